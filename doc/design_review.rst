.. ============================================================================
.. design_review.rst : review findings on the architecture and their cover
.. ============================================================================

==========================
Danube-ACL Design Review
==========================

1 Design
========

1.1 Description
---------------

Danube-ACL is a ternary packet classifier for multi-field access control
lists. It holds 1,024 entries of 160 bits in eight banks of 128 rows, or 512
double-width entries of 320 bits for IPv6, and searches one key per cycle on a
single 64 MHz clock in IHP SG13G2. Each bank is bound at run time to the
IPv4, IPv6 or egress profile, and each profile has its own miss action and
fail-safe verdict.

Port ranges are either expanded to prefixes or matched through layered
interval codes carried in extra key bits. Two banks of code tables are
selected by a phase bit, which lets codes change while traffic runs. Rules
are managed on chip. The entries of a rule are written PENDING and made
visible together by one tag broadcast, and an entry that has to move is
written at its destination before its source is freed. Every array row
carries parity and a three-bit state code in which any single upset is
illegal, and every SRAM word carries SECDED.

1.2 Key figures
---------------

The figures below are those of the Danube-ACL Interface Specification and
the Danube-ACL Architecture that the review worked against.

.. csv-table::
   :header: Item, Value

   Entries, "1,024 x 160 bits, or 512 x 320 bits for IPv6"
   Banks, "8 x 128 rows, bound to three profiles"
   Clock, 64 MHz
   Lookup rate, "7 keys in every frame of 8 cycles, 56 M lookups/s (53.6 M lookups/s required)"
   Latency, "10 cycles from the accepting edge to the result edge, fixed (10 cycles allowed), through nine pipeline stages"
   Maintenance, "One array operation per frame, at least one slot in twelve for the scrubber when it has work"
   Scrub pass, "At most 98,304 cycles, 1.54 ms (2 ms required)"
   Update rate, "50,000 single-range inserts/s at 90% occupancy, with deletes at the same rate (required)"
   Action store, "2,048 x 32 bits with SECDED, addressed by version and rule ID"

1.3 Units in this release
-------------------------

The state of each unit in this release is given below.

.. csv-table::
   :header: Unit, State

   "Key builder, range encoder, ternary array, priority resolver, action store", Built
   Maintenance scheduler and initialization sweep, Built
   "Host unit (APB4 registers, direct entry, action and code table access)", Built
   Shadow rule store, Built
   "Command and completion rings, DMA over AXI4", Built
   Update engine and rule table, Built
   Hit counters, Built
   "Scrubber and error manager, code table backing copy", Built
   Re-encode sequencer, Built

2 Review
========

2.1 Method and severity
-----------------------

The architecture was reviewed before design work by engineers who had no
part in it and who had only the requirements and the plan. They worked
concrete cases through the plan step by step and reported only faults that
they could show with a failing case. The plan was corrected for findings R1
to R9 before RTL was written. A second review of the corrected plan worked
further cases through the rule-management units and the reset sweep, and
gave findings R10 to R14. Nothing was simulated in either review. A third
review worked cases through the rank placement rules and gave findings R16
to R21, and it also lists R15, the placement fault of the plan that those
rules replaced. A fourth review worked cases through the change that lets a
chain continue through entries that the rule does not overlap, under a move
budget, and gave findings R22 to R25 before the change was designed. A
fifth review worked cases through the placement of re-encoded entries and
the passes after the flip, and gave findings R26 to R29 before the change to
a budget over the whole REENCODE was designed. Finding R30 was found in a
top-level case after release 1.0, and a sixth review worked cases through
its fix, the holding of two completions by the ring unit, alongside its
design and gave finding R31.

Findings R10 to R13 are settled as rules in the Danube-ACL Rule Management
Specification, which binds the rule-management units. Finding R14 is settled
in the Danube-ACL Interface Specification, section 5.3.

Severity is graded as below.

.. csv-table::
   :header: Severity, Meaning

   High, "A lookup can return a wrong or stale answer without its error flag, a rule can be lost or revived, the block can hang, or a required figure is missed"
   Medium, "A command that must be refused is accepted, statistics are lost or table space is wasted, while all lookup results stay correct or flagged"

2.2 Coverage terms
------------------

The last column of each table names the test that checks the fix. A name
stands only where that test, as written, checks the failing case. "Planned
in" marks a test of this release whose check of the case is still to be
confirmed. "No test yet" means that no test checks the case as written,
either because the unit holding the fix is not built or because the test is
still planned.
The tests are described in the Danube-ACL Verification Plan.

3 Findings on the Architecture
==============================

The findings of the first review, with the correction made to the plan, are
listed below.

.. csv-table::
   :header: No., Severity, Failing case, Fix, Covered by
   :widths: 5, 8, 32, 32, 23

   R1, High, "A COMMIT turns a rule's rows VALID in one slot while their shadow words still hold PENDING. A scrub compare then writes PENDING back and the rule loses an entry for good. After a RETIRE the same race brings a deleted entry back.", "Row state is kept only in flip-flops. The scrubber holds a mirror of every row state that the same operation updates in the same cycle. A queued correction is dropped by any write to its row and by any broadcast that matches the rule ID read with it.", "unit/sc queues corrections of rows and lands a COMMIT and a RETIRE on them before the correction, and checks that the broadcast's state stands. It also grants a COMMIT, a RETIRE and a SWAP in the first slot after the scrubber's read of a row of the rule, for which the correction was waiting, and checks that the correction becomes a fresh read. scrub_races lands a COMMIT, a SWAP and a RETIRE between a scrubber read of one of the rule's rows and its correction at the top level, requires each to be seen by dnb_scrub_race_chk and checks every row afterwards. The shadow word of this release has no state field."
   R2, High, "An upset turns a don't-care bit of rule X into a cared bit. The overlap search for a new higher-priority rule Y misses X and places Y after X. Once X is scrubbed, X hides Y with no flag.", "An overlap search also reports any row of its scope with a parity error or an illegal state (ta_ovl_err). The engine has those rows repaired and searches again before it places the entry.", "tb_ta checks ta_ovl_err against its row model under random upsets. unit/ue places an entry whose overlap search meets a row in error and checks that the search is repeated after the repair."
   R3, High, "A REENCODE list names rule A twice and leaves out coded rule B. A count of rewrites still reaches the number of coded rules, the phase flips, and B never matches again under an OK completion. An AXI error halfway leaves rules committed under both versions.", "A 1,024-bit vector marks the listed rules. A repeated, unknown or wrongly coded entry is MALFORMED. The phase flips only when the marked set equals the set of changed rules, and a failure before the flip rolls back from the vector.", "review_r3 for the repeated and the omitted rule, reencode_axi_error for the rollback after an AXI error while entries are written, and unit/rs for the rollback after NO_SLOT on the second rule."
   R4, High, "REENCODE commits the new entries of a rule under its other version, where no action was written. The first hit reads the word left by an earlier modify or by a deleted rule.", "The action word is copied to the other version before the commit, and the new version is recorded in the rule table.", "review_r4 leaves a stale word at the rule's other action version by an earlier MODIFY and requires every hit after the REENCODE to return the rule's own action. unit/uesvc reads the copied word back after PLACE."
   R5, High, "One upset in a bound of the active code bank flags every IPv4 lookup with the fail-safe verdict. The only repair, a REENCODE, fails for lack of free rows. Traffic is then denied indefinitely and the error queue fills with one record per lookup.", "Both code banks get a SECDED backing copy in SRAM, which the scrubber compares with the flip-flop tables to rewrite bad entries. A location already waiting for repair is logged once. The idle bank is checked again before a flip.", "upsets and upsets_more check that a code table parity error flags exactly the lookups that use its layer, and upsets_more that a flip to a bank with a parity error is refused. errq upsets an entry of the active bank under full IPv4 traffic and checks that it is recorded once however many lookups it flags, and that the scrubber rewrites it from the backing copy within 2 ms, after which no lookup is flagged."
   R6, Medium, "An IPv6 rule coded in layer 1 passes the code table check, but the IPv6 key carries no layer-1 bits. The rule matches any port or cares about another field.", "A coded field that names a layer which the profile's key does not carry is MALFORMED, in INSERT, MODIFY and REENCODE.", "review_r6 for INSERT and MODIFY, and cmd_checks for the order of the LAYER check. review_r6_reencode and reencode_malformed for REENCODE."
   R7, Medium, "The scrubber reads and corrects shadow word X, the engine then writes a new entry into X, and the scrub write-back restores the old word. The same race loses a modified action word or counter increments.", "An SRAM scrub write-back is dropped when its address was written after the scrub read. Counter words are scrubbed through the read-modify-write pipeline as a zero increment.", "counters_clear hits one counter word in every accepted cycle for longer than a counter scrub pass while it is read with and without CLEAR, and finds every increment in exactly one read. unit/hc scrubs words inside bursts of counts to the same word at 12 lead times. unit/srscrub writes a word through the engine or direct port in each cycle between the store scrub's read and its write-back, and unit/sc does the same to the array scrubber's shadow write-back. scrub_races hits the counter word that the counter scrub reaches next until the scrub has passed it, requires the scrub to meet an increment of the word in the pipeline and finds every increment in one read. dnb_scrub_race_chk asserts in every top-level test that the array scrubber writes no shadow word back after an engine or direct write of it. scrub_shadow_race plants a single-bit upset in the shadow word of the second row that a two-entry INSERT takes, lands the INSERT's shadow write of that row between the array scrubber's read of the word and its write-back, requires dnb_scrub_race_chk to count it, and reads both rows and their shadow words back as the entries that the testbench builds for the rule under the model's version. row_write_scrub_race lands the shadow write of a direct WRITE of a FREE row in the same interval, requires dnb_scrub_race_chk to count it, and reads the row and its shadow word back as staged. shadow_store_race and action_store_race land a direct write (WRITE of a FREE row, ACTION_CMD write) and an INSERT's shadow or action write between the shadow or action store scrub's read of an upset word and its write-back, and modify_action_race lands a MODIFY's action write at the rule's other version there. Each race must be counted by the store's dnb_sram_scrub_chk, and the word must read back as written or as the action that the model gives for the rule. At the top level every write against the array scrubber lands before its decision, so the path that turns a write-back already requested into a read is run by unit/sc only."
   R8, High, "The slot budget gave the engine 160 slots per insert, leaving out the scrubber's share and the deletes that hold 90% occupancy. Rows left by RETIRE were never freed, and repeated modifies ended in TABLE_FULL with nothing added.", "RETIRE, SWAP and MOVE free rows at once, because S4 has already taken the payload of every lookup in flight. The scrubber is guaranteed one slot in twelve, which leaves the engine about 146 slots per insert with its delete. The throughput test reports moves per insert and NO_SLOT rejections.", "tb_ta checks that RETIRE, SWAP and MOVE leave their rows FREE. review_r8 modifies a 60-entry rule twelve times in 128 rows and requires every MODIFY to be OK. traffic_target measures the insert rate at 90% occupancy and reports moves per insert and NO_SLOT completions."
   R9, Medium, "A re-encode that duplicates all coded rules needs more free rows than 90% occupancy leaves (four 30-entry coded rules need 120 rows where 102 are free), even when only one range changes.", "Entries leave the phase bit don't-care in steady state. Only rules whose codes change are pinned, duplicated and retired. Free space is checked before anything is written, and a shortfall is TABLE_FULL.", "review_r9 lists only the rule whose range changes at 90% occupancy and requires TABLE_FULL with nothing changed, then OK once enough rows are free. flip_traffic checks that entries with the phase bit don't-care match in both phases and pinned entries in their own phase only, across flips under traffic."

4 Findings of the Second Review
===============================

The findings of the second review, with the rule that settles each, are
listed below.

.. csv-table::
   :header: No., Severity, Failing case, Fix, Covered by
   :widths: 5, 8, 32, 32, 23

   R10, High, "An upset changes the rule ID of a row of rule 5 to 4. DELETE 5 then retires nothing in that row, and the scrubber restores it as rule 5 VALID. The deleted rule is back. Deleting rule 4 instead frees a row of rule 5, and a COMMIT that misses an upset row leaves that prefix PENDING for good.", "No broadcast is issued while ta_err_any is high. The rows in error are first repaired from the shadow store and the state mirror. The array and the scrubber's mirror hold the whole broadcast in a slot in which ta_err_any is high, so the rule is never partly committed or retired, and the broadcast is repeated after the repair, which is safe because COMMIT, RETIRE and SWAP are idempotent. Rule Management Specification, section 2.", "tb_ta checks ta_err_any against its row model under random upsets. scrub_rows checks that single-bit rule ID and version upsets of a VALID row are restored from the shadow word, and that a two-bit rule ID upset, which parity misses, leaves the row FREE when the rule table does not hold the shadow's rule. unit/ue holds a COMMIT while a row is in error and repeats a COMMIT in whose slot an error rises. broadcast_upset checks at the top level that DELETE 5 and DELETE 4 act on their own rows only when a row of rule 5 claims rule 4 under the same version, and that no key matches rule 5 over a full scrub pass after its DELETE. Its COMMIT case upsets a row of another rule, not a PENDING row of the inserted rule. broadcast_slot forces the rule ID upset in the slot cycle of a COMMIT (on a PENDING row of the inserted rule), a SWAP and a RETIRE, found at the scheduler's output, and requires the broadcast to be repeated and every row to end as the model gives. dnb_scrub_race_chk asserts in every top-level test that no broadcast is granted while ta_err_any is high, and dnb_ta_chk and dnb_sc_chk that no row of the array or the mirror changes by a broadcast in a slot with ta_err_any high. tb_ta models the hold under random upsets."
   R11, High, "Placing a rule one prefix at a time moves the same blocking entries again for each prefix. At 90% occupancy a rule that overlaps three entries takes 60 moves, and an insert with its delete needs 182 slots against the 146 available, which breaks both the move limit and the insert rate.", "Only entries that overlap the new rule are moved, each at most once per command, because a moved entry leaves the set of rows that the command's overlap searches reported and joins the set of rows it has moved. A blocked candidate hands over to the entry that bounds it, in chains of up to eight. A placement that would break either limit ends in NO_SLOT. Rule Management Specification, section 3.", "move_limit counts the MOVE operations of each command at the array and requires them to equal MOVES and to stay within the existing entries that the rule overlaps. That a row moves at most once is not checked, because the test sees the operation but not its rows. The insert rate is measured by traffic_target."
   R12, High, "After the phase flip the sequencer still reads the list in system memory to finish the rule table and retire old entries. An AXI error there strands the re-encode with the old entries in place and a rule table that names the old version. A later DELETE then retires the stale version and leaves the live entries matching.", "Step 4 stores the new version and encoding of each listed rule in pending fields of its rule table word. The steps after the flip use on-chip state only and issue no AXI read. Rule Management Specification, section 4.", "reencode_axi_error fails the completion write after the flip and requires the flip, an OK completion after RESTART and DELETEs that remove every listed rule. It counts buffer reads only from the STATUS poll that shows the flip, so a read in the cycles before that poll is missed. The sequencer's bound checker asserts that no buffer read is requested after the flip, in unit/rs and in every top-level test."
   R13, Medium, "DELETE clears the rule's counters after the drain, and hits that the host has not yet read are lost.", "DELETE keeps the counters and completes only after the last increment of a lookup that matched the rule. INSERT clears the counters of its rule ID before its COMMIT. Rule Management Specification, section 5.", "delete_counters, which also reads zero after an INSERT over unread counts. A clear made after the COMMIT instead of before it is caught only when a hit falls between the two and before the next read."
   R14, High, "A direct entry write accepted while the reset sweep runs is erased when the sweep reaches its row. The entry is then missing with no error reported.", "The command registers and BANK_BIND hold apb_pready low until the sweep ends, and the command then executes (Interface Specification, section 5.3).", "sweep_access, and sweep_check for the sweep itself"

5 Findings on Rank Placement
============================

The findings on the placement rules of the Danube-ACL Rule Management
Specification, section 3.2, were worked by hand, and the fill counts of R21
were taken from a placement model of those rules written for the review and
kept out of the project.

.. csv-table::
   :header: No., Severity, Failing case, Fix, Covered by
   :widths: 5, 8, 32, 32, 23

   R15, Medium, "X overlaps only p at position 4, which precedes it, and f at position 5, which follows it. q at position 3 overlaps p and g at position 6 overlaps f, and neither q nor g overlaps X. p cannot pass q, f cannot pass g, and q and g may not move because X does not overlap them. The insert is refused while the profile has free positions.", "Rank placement with spread free rows and deeper two-way chains, refusal a designed outcome, every command compared with a placement model.", "traffic_target, rules_random, move_limit and move_chain_bank compare the status, MOVES and rows of every command with the placement model, so a NO_SLOT passes only where the rules give it. make place-model checks the minimal case in the model. Under the chain rules of section 6 the case is placed with two moves, which chain_smallest builds and checks."
   R16, High, "An upset in a row of rule Y turns a cared bit into a don't-care bit, so the overlap search of an entry of X reports the row as overlapping, together with the row error. If OV took the row, the scrubber would repair it and a later chain could move it, although X does not overlap Y. The command would then move more entries than X overlaps.", "OV takes rows only from an overlap search that reported no row in error, and such a search is repeated after the repair. Section 3.2, rule 8 states this.", "No test yet. unit/ue repeats a search that meets a row in error, but no test checks that the row stays out of OV."
   R17, Medium, "During a MODIFY of rule 7 a row of its old version is poisoned and stays VALID, because no broadcast changes it. If the search of a new entry of rule 7 took the row, the row could be lo of an empty window. A poisoned row may not move, so the MODIFY would end with NO_SLOT on a row of the version that it replaces.", "Rows of the rule's own ID that are not FREE, poisoned rows included, are left out of the search, of P and F, of OV and of the rank. Section 3.2, step 1 states this for every own row that is not FREE. The step should name poisoned rows.", No test yet
   R18, High, "A profile has 16 positions. f is inserted first and placed at 8. a1, a2 and a3, each of higher precedence than the one before and none overlapping another rule, follow at 4, 7 and 10. X, between a3 and f in precedence, overlaps only a3 and f, so hi is 10 and lo is 8. SCALE is 209,715 and dd and du are both 1, so the down chain runs with inner limit 10. f overlaps no other entry and has rank 3, so it moves to its rank position 11. Step 2 then gives hi 10 and lo 11, and step 3 finds no free position, a case that the rules do not cover. The up chain fails in the same way, because a3 moves to 6 and position 7 holds a2. X fits if f moves to 12. One chain also cannot help when two entries of F lie before hi.", "When hi lies after lo, the inner limit of a down chain is the first free position after hi and that of an up chain the last free position before lo, and the chain does not start when that position does not exist. The chain then leaves that position free for the entry. When the window still holds no free position after a chain, step 4 is applied again to the new hi and lo.", "make place-model checks the case in the placement model. traffic_target, rules_random and move_limit compare every command with the model, crossed windows included, but how many crossed windows the block met is not counted."
   R19, High, "Section 3.2 defines OV as the rows that any overlap search of the command reported, which includes the searches of candidates in step 5. Positions 0 to 4 hold entries that X does not overlap, f at 5 follows X and overlaps it, g at 6 overlaps f but not X, and positions 7 to 15 are free. The search of f puts g into OV, so g may move. The chain pushes f, moves g to 13 and f to 6, and X takes 5. The INSERT moves two entries while X overlaps one, and g does not overlap X at all.", "OV holds only the rows that the searches of the rule's own entries (step 1) reported. The search of a candidate adds no row to OV.", "move_limit requires the MOVE operations of every command to stay within the entries that its rule overlaps, and the comparison with the placement model checks which entries move. dnb_ue_place_chk asserts in every test that no row's entry moves twice in one command."
   R20, Medium, "Positions 0 to 4 hold entries that X does not overlap, f at 5 follows X and overlaps it, and positions 6 to 15 are free. The search of X reports no row in error, and an upset then lands in the row of f before step 4 decides. f has a parity error and may not be moved, no up chain exists because hi is missing, and the INSERT ends with NO_SLOT. The scrubber would have repaired f within about two slots, after which f moves to 6 and X takes 5. A stacked candidate in the same state is waited for under rule 8.", "No change. The refusal leaves no partial state and the host can repeat the command once the row is repaired. The upset must land in the few cycles between the entry's search and its decision, in the row of the chain's first candidate. Waiting would add a repeat of the search at every decision that meets a row in error. The case is listed in the README's known issues.", No test yet
   R21, Medium, "Rules that all overlap one another are inserted in precedence order into an empty profile of 1,024 positions. Each must follow every earlier entry and takes the free position nearest its rank position (512, 768, 853, 896, 921 and onwards), so the entries crowd the end of the profile. Inserts 46 to 49 move 27, 29, 32 and 32 entries. The 50th ends with NO_SLOT with 975 positions free, because positions 989 to 1,023 hold 35 entries in a row and a chain of 32 candidates up from position 1,023 finds no free position. In reverse order the 49th insert is refused in the same way at the start of the profile. The first refusal is NO_SLOT and not TABLE_FULL, although every entry overlaps the new rule and may move.", "An entry that precedes or follows every entry of the other rules is packed next to them (after the last preceding entry, or before the first following one), and an entry with no other rule in the profile takes the first free position. Chain candidates move to the farthest free position of their window. The rank position is kept for every other entry. The policy was chosen with the placement model over loads in precedence order, reverse order and random order (Rule Management Specification, section 3.3). Reverse-order loads of multi-entry rules still end in NO_SLOT, which the README lists.", "place_fill loads rules in precedence order and in reverse order into one bank and eight banks. It is listed as a known issue, because reverse order still ends in NO_SLOT, as the model gives."

6 Findings on Chains Through Overlapping Neighbours
===================================================

Chains now continue through the entry that bounds each candidate, whether or
not the rule overlaps it, and the moves of a command are limited by the
population count of the budget vector BV (Rule Management Specification,
section 3.2). This replaces OV and MV, on which the fixes of R11, R16 and
R19 rest. The case of R15 is now placed with two moves, which chain_smallest
checks. The order of overlapping pairs, the rule's own pending
entries, loops and NO_SLOT without partial state held in every case that the
review worked. The findings are listed below.

.. csv-table::
   :header: No., Severity, Failing case, Fix, Covered by
   :widths: 5, 8, 32, 32, 23

   R22, High, "The budget is taken as the distinct rows that the searches reported. X = {01**, 10**} overlaps e and f. The search of x1 reports rows 1 and 3, and e moves from row 1 to row 0. The search of x2 reports e again at row 0, so the budget reads 3, and the chain f, g runs. X makes three moves while it overlaps two entries.", "The budget is the population count of BV, one bit per position. Each clean step 1 search sets the positions that it reported, and every MOVE carries the bit from source to destination, so e is counted once.", "chain_r22 builds the case, in which x1's chain moves e and the budget of x2 counts e once. make place-model checks the case in the placement model, and also a case in which the carried bit of e, which x2 does not report, lets x2's chain run."
   R23, High, "A chain candidate c in the IPv4 profile (banks 0 and 2) is searched over every bank. Its bound is an egress entry d in bank 1, which may now move because OV no longer guards it. d moves into bank 2 and c into bank 1, so IPv4 lookups lose c and egress lookups lose d.", "A candidate is searched with the profile's banks and pair flag, as the rule's own entries are, and a bound that is not a position of the profile ends the chain.", "chain_bank runs a chain through an entry that the rule does not overlap from bank 0 into bank 2 with an egress bank between them and requires every egress row to stay in place. make place-model checks the same chain in the placement model."
   R24, Medium, "An IPv6 rule that overlaps only f counts both rows of f's pair, so the designed refusal (two moves against one overlapped entry) completes in an IPv6 profile.", "BV holds one bit per position, the even row of a pair.", "chain_budget for the IPv4 refusal and chain_budget_ipv6 for the same layout in an IPv6 profile, each requiring NO_SLOT with no partial state. make place-model checks both in the placement model."
   R25, Medium, "X overlaps only f, and an upset makes m overlap X. The search that reported the row in error is repeated after the repair, but a budget fed by every search reads 2 and lets the chain f, g run.", "BV takes positions only from step 1 searches that reported no row in error, as OV did.", "chain_upset forces the upset during the search of X, has the row repaired and requires the outcome that the budget of the clean search gives. The placement model has no row errors, so make place-model does not check it."

7 Findings on Re-encode Placement
=================================

The new entries of a REENCODE are placed by one PLACE of the update engine
per listed rule. A budget of each listed rule's own makes the refusals of the
rules compound over the list, so the budget is now kept over the whole
command (Rule Management Specification, section 4.4, rule 10). The order of
a pinned entry against a new one, the rollback, IPv6 pairs, the counters and
action words of moved entries, lookups at the flip and the scrub pass time
held in every case that the review worked. The findings are listed below.

.. csv-table::
   :header: No., Severity, Failing case, Fix, Covered by
   :widths: 5, 8, 32, 32, 23

   R26, High, "The new entries are placed without a budget. A listed rule X has one new entry, which overlaps only f. Every position between X's upper bound and f holds an entry that X does not overlap, g overlaps f in the next position and the position after g is free. The REENCODE moves g and f, two moves for one overlapped entry, where an INSERT of the same rule ends in NO_SLOT. A listed rule of 30 entries could make 30 chains of full depth.", "A REENCODE keeps one budget over the whole command. BV and M are cleared when the command starts and never between listed rules, BV is set by the clean step 1 searches of every new entry and carried by every MOVE, and BV holds one bit per row of the array, so it serves listed rules of every profile. The command moves no more entries than the distinct entries that its new entries overlap. A search pass over every new entry before the first placement was measured and not taken (Rule Management Specification, section 3.3).", "reencode_r26 lists X alone and requires NO_SLOT with no partial state, and reencode_r26_shared lists a rule ahead of X whose search adds budget and requires X to be placed with two moves. Every test that runs a REENCODE checks its MOVES against the testbench's count of the entries that its new entries overlap. make place-model checks both cases in the placement model, the second with the earlier rule in another profile, and a pinned old entry of a listed rule moved by the chain of a later one."
   R27, Medium, "The chain depth that bounds a chain of a re-encode was not named, and the plan claimed that a REENCODE whose new entries fit the free rows would complete. The old entries stay until step 6, so a list that nearly fills the free rows leaves the last new entries with long chains.", "CHAIN_DEPTH, the engine's candidate store, bounds every chain of a PLACE. No completion is promised. The completion rate of REENCODE against occupancy and list size is measured with the placement model and published in the Rule Management Specification, section 3.3.", "make place-model, whose completion table (occupancy 70% to 90%, lists of 4, 12 and 36 rules) gives the published rates with ``PLACE_ARGS=large``."
   R28, Medium, "The list is A, B, C. A chain of C moves b, B's old entry pinned to phase 0, past a', A's new entry, which b does not overlap while a' is pinned. If step 6 retired A's old version and unpinned a' while b is still VALID, a' and b would overlap out of priority order until B is retired. No lookup is wrong, but the order assertion and the proof fail. The rollback has the same order.", "Step 6 retires the old version of every listed rule before it unpins any new entry, and the rollback retires every new version before it unpins any old entry (Rule Management Specification, section 4.4, rules 5 and 6). The passes of section 4.2 of that specification already run in this order.", "reencode_r28 builds the case and checks the order of overlapping VALID entries after every array operation of step 6, and reencode_r28_rollback builds it for the rollback after an AXI error on a read of the buffer. dnb_rules_chk checks the same order at every in-place rewrite of a VALID row by the engine, the UNPIN writes included, in every test."
   R29, Medium, "A COMMIT of the new version of a listed rule R cancels a scrub correction pending on R's pinned old entry, which the COMMIT does not change. If the row waited for the next scrub pass, the upset would be corrected about 3.1 ms after it occurred, beyond the required 2 ms.", "The scrubber restarts a cancelled check at once from new reads of the same row, so the correction is delayed by a few slots and not by a pass.", "reencode_r29 cancels a correction of a pinned old entry by the COMMIT of the rule's new version, requires the scrubber's next read to be that row and the upset to be repaired within 2 ms."

8 Findings on Completions Held by a Ring Halt
=============================================

The ring unit holds up to two completions, so the update engine and the
re-encode sequencer always return to idle after their command (Interface
Specification, sections 4.2, 8.1 and 8.6). The review worked a completion
write failing on the same edge as a fetch or buffer read error, a hard-fault
completion ahead of a held one, the three completion ring register writes in
a row, CPL_CONS moved back at the restart, a command ring write while
completions are held, a REENCODE in execution at the halt, a reset while
completions are held and a completion ring of two records. The findings are
listed below.

.. csv-table::
   :header: No., Severity, Failing case, Fix, Covered by
   :widths: 5, 8, 32, 32, 23

   R30, High, "A completion write fails while the next command runs. The ring unit held one completion, so the command's completion waited in the update engine (or the re-encode sequencer), STATUS.PAUSED never set, the completion ring registers could not be rewritten and a RESTART wrote the held completion to the same failing address. Only a reset recovered, and a waiting sequencer kept the code table port.", "The ring unit holds up to two completions and takes a command's completion as soon as it ends. No command starts while two are held. A write of the completion ring registers drops both, and a RESTART writes both in order before fetching resumes.", "ring_halt_two_cpl with an INSERT and ring_halt_reencode with a REENCODE as the second command, each recovering by a new completion ring and, in the first, also in place. unit/ring builds both recoveries and a second completion held without a halt, and dnb_ring_chk bounds the wait of a posted completion."
   R31, Medium, "The specification cleared STATUS.PAUSED only when CTRL.PAUSE was cleared. A RESTART while PAUSED is set makes the held completions pending again, so a host could rewrite the completion ring while they are written and find an old completion in the new ring.", "PAUSED clears on the edge after any of its conditions stops holding, as the register unit computes it in every cycle (Interface Specification, section 4.2).", "The restart while paused in ring_halt_two_cpl, which polls PAUSED clear until the last held B response and has ring register writes and direct commands refused in that time."
