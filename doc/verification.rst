.. ============================================================================
.. verification.rst : test plan, environment and cover points
.. ============================================================================

============================
Danube-ACL Verification Plan
============================

1 Environment
=============

1.1 Structure
-------------

The block is verified at two levels. Top-level tests run the whole block in
a SystemVerilog testbench against a C reference model called over DPI. The
ternary array and the priority resolver also have unit testbenches, because
much of their row-level behaviour cannot be reached from the ports.
Concurrent assertions sit in checkers bound to the RTL. Every test runs in
the simulator on fixed seeds with assertions on, and fails on any $error,
failed assertion or expiry of its cycle watchdog.

A test builds the case that it checks from the model's answers, whatever
the seed. Keys meant to hit a rule are taken only where the model gives them
to that rule, and rule sets are drawn again where the model finds none. A
test that counts its cases (keys that a rule wins, counted hits, flagged
results of a row in error) fails with a message when it finds none.

The parts of the environment are listed below.

.. csv-table::
   :header: Part, Role

   Reference model, "C over DPI. Classifies each key by rule semantics and gives the expected result"
   Rule loader, "Expands port ranges to prefixes, places the entries in precedence order and writes rows, actions and code tables by direct access"
   Key driver, "Drives the parser bundle with random gaps on key_valid. Keys are random or built to hit a chosen rule or a range bound"
   APB driver, "Drives APB4 transfers with random idle cycles and checks PREADY, PSLVERR and read data against a register model"
   Scoreboard, "Pairs each result with its key in key order and compares it with the model. In update mode it compares each result with the model's tables of the commands in flight at its key (section 1.5)"
   AXI4 memory model, "Subordinate on the manager port with a byte memory, random ready and response delays on every channel, long stalls, error responses on chosen addresses, and assertions on the manager's side of the protocol (section 1.4)"
   Ring host, "Configures both rings over APB, writes command records into the memory model, advances CMD_PROD, finds completions by their phase tag, checks every field against the model and advances CPL_CONS"
   Bound checkers, "Concurrent assertions and cover properties under dv/checkers, bound to the RTL"
   Unit testbenches, "dv/unit/ta/tb_ta.sv for the array and dv/unit/pr/tb_pr.sv for the resolver, each with its own model"

1.2 Reference model
-------------------

The model is written from the Danube-ACL Interface Specification, without
reference to the RTL. It holds the rules of each profile as fields with
address prefixes, exact or wildcard values and port ranges, with a priority,
a rule ID and an action word. For each key it returns the rule of highest
precedence whose fields and ranges contain the key, or the profile's miss
action. It never sees prefixes, codes or row positions. A fault in expansion,
placement, key assembly or range encoding therefore shows as a mismatch.
The model also computes an MSIS layering of the ranges used by coded rules,
which the testbench writes into the code tables. Profile enables, bank
binding, miss actions and fail-safe verdicts are given to the model by the
testbench as it writes them.

For rule commands the model takes the 1,024-bit record and applies the
checks of the Danube-ACL Interface Specification, section 8.4, in their
order, with the status and reason of the first that fails. It counts the
expansion as the product of the minimal prefix covers of the RANGE fields,
counts free rows per profile from the bank binding (row pairs for IPv6) and
alternates each rule ID's version. A rule matches a key when every key bit
that its VALUE and MASK care about matches the key that the model builds
from the packet fields, and each RANGE or CODED port lies in [LO, HI]. The
model keeps one table per completed command, so that a lookup can be
answered under the table before or after any command still in flight.
NO_SLOT depends on placement, which this model does not see. In the tests
that run the placement model (section 1.7) a command is NO_SLOT exactly when
the placement model refuses it. In the other tests a NO_SLOT completion of a
command that the model would accept is taken as no change and counted. For the move check the model also counts the existing entries
that share a point with the new rule, entry by entry, from both rules'
expansions as ternary words.

Where upsets are forced, the expected result depends on which row wins, which
the model cannot know. The upset test therefore keeps its own mirror of the
rows it has written and the bits it has flipped, and finds the winner by
position order itself. Expected values come from the model or from these
independent row models, never from the design.

1.3 Bound checkers
------------------

The checkers of this release are listed below.

.. csv-table::
   :header: Checker, Checks

   dnb_top_chk, "key_ready low before the sweep ends and in the blocked cycle of each frame and high otherwise, one blocked cycle per frame, a result exactly 10 cycles after each key and never without one, no search in the maintenance slot, array operations only in the slot, AXI4 valids low, key_ready, apb_pready, res_valid and irq low in reset"
   dnb_kb_chk, "Bundle loaded only on an accepting edge and held otherwise, sideband valid, tag, profile, lookup and code error flags, bank enables only for an accepted key, pair keys only for IPv6, IPv6 enables and bindings in bank pairs"
   dnb_re_chk, "Table access and flip handshakes, no table access during the flip check, the phase changing only on a successful flip, writes to the idle bank only, codes within range and zero in a cycle without a key"
   dnb_ta_chk, "No search in the slot, defined operation codes, pair operations on even rows, legal state codes in the rows that an operation writes, no row changed by a broadcast in a slot with ta_err_any high, a response after each operation only, pair hits at the even row"
   dnb_pr_chk, "Sideband delayed by exactly four stages, a winner only after a hit and for every hit, the winner equal to the first hit in position order with that row's payload"
   dnb_as_chk, "Result latency and origin, known results, rule ID zero on a miss, the fail-safe action with its cause on every flagged result, sweep writes and length, host SRAM access only in the free cycle with its handshake"
   dnb_ms_chk, "Slot vector one-hot and advancing one stage per cycle with period 8, at most one grant and only in the slot, none before the sweep ends, grants only on request, responses one cycle after grants, host progress, the scrubber's share, every row swept before INIT_DONE"
   dnb_fifo_chk, "No push when full, no pop when empty, count bounds and flags"
   dnb_scrub_race_chk, "No COMMIT, RETIRE or SWAP granted while ta_err_any is high, no shadow write-back of the array scrubber after the engine or direct access wrote the word since the scrubber read it, and the counts that the tests of sections 2.4 and 2.5 read: broadcasts landing between a scrubber read and its correction, engine shadow writes and direct shadow writes, each counted apart, landing between a scrubber read that found a single-bit error and its write-back, broadcasts followed by ta_err_any, counter scrubs meeting an increment and slots by requester"
   dnb_rules_chk, "Overlapping VALID entries of a profile in precedence order, checked for every entry that a COMMIT, SWAP or MOVE makes VALID and, by ``a_order_rewrite``, for every entry that a WRITE of the engine finds VALID and leaves VALID with another value, mask or priority (the phase pin and unpin of a REENCODE), each rule holding exactly its expansion count of entries whenever the engine or the sequencer ends a command, the engine's free counts equal to the FREE rows of each profile, and no row of a tag left PENDING after its COMMIT or SWAP, or made VALID by one held by ``ta_err_any``. A direct row write is software's placement and is not checked, and neither is a scrub correction, which puts back the contents last written. The rewrite check first also took scrub corrections, and it then failed scrub_target, whose egress rows are written directly out of precedence order across their banks. The counts of checks and failures are printed at the end of every run"
   dnb_move_probe, "Bound to the array. Passes every operation of the maintenance port in its slot to the move watch of the testbench (section 1.7), which makes the checks"
   dnb_sram_scrub_chk, "Bound to each SRAM scrub. Requests held until granted, no grant without a request or in a cycle that another port writes, the wait bounded by the claim, a write-back only of a corrected word and never after another port wrote the word since the read, and the count that the tests of section 2.5 read: writes of another port landing between a scrub read that found a single-bit error and its write-back"

1.4 AXI4 memory model
---------------------

The memory model offers each ready and each response valid in a set share
of cycles and can stall every channel for up to a set number of cycles. It
answers a chosen burst with SLVERR or DECERR, on one random beat of a read
burst or on the B response of a write burst, and a failed write leaves the
memory unchanged. A test can hold back every B response until it releases
them, which places a failing completion write at a chosen point of the next
command. It can also rewrite a word once a set number of read
bursts at a watched address have taken their data, as a host would that
changes a buffer between two reads. The ring host then gives the model
that word both as the first read saw it and as later reads see it. Its
assertions check the manager side of the port, as listed below.

.. csv-table::
   :header: Assertion, Rule

   "a_ar_hold, a_aw_hold, a_w_hold", "Valid held until ready, with a stable payload"
   "a_ar_shape, a_aw_shape", "ID 0, INCR, 8-byte beats, 16 beats for a fetch and 2 for a completion, each aligned to its own length"
   "a_ar_4k, a_aw_4k", "No burst crosses a 4 KB boundary"
   "a_w_strb, a_wlast", "wstrb 0xFF, wlast on the second beat only"
   "a_one_read, a_one_write_address, a_one_write_data", "At most one read and one write burst outstanding"
   a_reset_quiet, "No valid while rst_n is low"

1.5 Update scoreboard
---------------------

The window of a command runs from the address handshake of its record's
first fetch to the address handshake of its completion's first write. A
result whose key was accepted at edge c may equal the model's answer under
the table after any command whose window had opened by c, down to the last
command whose window had closed before c. It is held until those commands
have completed, and then compared. Once a result has matched only a newer
table, no later result may match an older one. The latency check of 10
cycles stays exact. The move check counts the cycles in which the top's
``ms_ta_op`` net carries DNB_OP_MOVE between two completions, which is the
only internal net that the rule tests observe besides the array's
maintenance port, which the move watch of section 1.7 reads through
dnb_move_probe.

1.6 Unit testbenches
--------------------

tb_ta builds the array at eight banks of eight rows with the full key width.
Each cycle it checks every output against its own row model under random
searches, random maintenance operations in the slot, bursts of back-to-back
operations and random single-bit upsets of each row field. It checks hits,
pair merge, row payload and error, bank empty, ``ta_err_any``, row reads,
overlap hits, precedence and ``ta_ovl_err``, and the state changes of COMMIT,
RETIRE, SWAP, MOVE and STATE.

tb_pr drives random hit vectors, pair keys and row payloads into the
resolver and compares the winner, its rule ID, version, error flag and
sideband, four stages later, with a model that scans the positions in bank
order and then row order.

tb_rs runs the re-encode sequencer against models of the engine's service
operations, the ring unit's buffer reads, the code table port and the rule
table, and checks the sequence of operations and the completion of each case
against its own model of the Danube-ACL Interface Specification, section
8.7: accepted lists of two to six rules and an empty list in both phases,
every MALFORMED reason, UNCORRECTABLE on check 4 and in the sweep,
TABLE_FULL, NO_SLOT on the second rule with its rollback, a hard fault,
BUS_ERROR on a table, check and placement read, a failed flip, uncorrectable
words after the flip and a reset in mid sequence. Its read port model can
return a changed list record from the second read on. A field changed, an
entry renamed to an unlisted rule, to an already placed rule or on the first
entry, two entries swapped, E3 set and one bit of the second list record
changed must each end in LIST_CHANGED with the rollback of what was placed.
A record rewritten with its own bytes, and an entry past LIST_LEN
changed, must leave the command OK. Its code table model marks
entries whose table copy reads back with a flipped bit and a parity error,
and entries whose backing copy has a double-bit error. Such entries are read
by check 9 in the idle bank and by check 10 in both banks, alone, in pairs
with both copies bad, behind a field that fails first, and in every entry at
once, and each case must end as the bench's model gives it, with a copy read
seen wherever the model needs one. tb_rebacking also reads the backing copy
through the encoder's host port at random, right after a single-bit upset
of either copy, and on an entry bad in both copies, and checks the corrected
value or the double-bit flag against its own SECDED model. tb_uesvc builds the engine
with the array, scheduler and stores and checks PLACE, RETIRE, UNPIN and
SETTLE against its own row model: pinned and unpinned rows, PENDING and
VALID new rows, the copied action word, the rule table's pending and live
fields, NO_SLOT with its rollback, IPv6 pairs, changed expansion counts,
uncorrectable shadow, action and rule table words, and hard faults. tb_ue
also checks move chains (down chains of four and eight, one past the depth
limit, an up chain after a blocked down chain, an IPv6 chain and an upset
on a stacked candidate) against its own placement model. The two benches
take their placement model calls, repair model, upsets and host port read
from the includes in ``dv/unit/include``.

tb_rank drives the rank unit alone at eight banks of 128 rows. Every
profile size of one to eight banks and of one to four IPv6 pairs is run
with no free position and E of 1, with every position free and E of 1, and
with every position free and E of 1,023, and 600 random profiles follow,
some with lone halves of a pair. Each case starts the scale, loads a rank r
from a random count vector and the extra count, and loads the target. r is
0, 2,047, the smallest rank that the clamp takes, the rank below it, a rank
below USED + E or any rank. The bench computes
t = min(floor((2r + 1) x SCALE / 131,072), PSIZE - 1) with
SCALE = floor(PSIZE x 65,536 / (USED + E)) in 64-bit arithmetic. With
every position of the profile free the picked row must be the row of t.
Three more windows, two free positions a short way either side of t and
two random fillings of the profile, must give the free position nearest to t
in position order, the lower one on a tie. The bench fails on any
difference and when no case was clamped. Seed 1 runs 636 cases and 2,544
targets, 288 of them clamped, in 3 s of processor time
(``make unit-rank``). The rank position is not a port of the unit, and
its position, as against its row, only decides between two free positions
around it, so the bench does not see M99 (section 8).

1.7 Placement model
-------------------

The placement model (``dv/model/dnb_place.c``) follows the placement rules of
the Danube-ACL Rule Management Specification, section 3.2, row by row, with
chains of up to 32 candidates. It is compiled into every testbench build and
called over DPI. The ring host replays every command into it when the
command's completion is taken, in ring order, as the engine runs it. The
replay of each kind of command is listed below.

.. csv-table::
   :header: Command, Replay

   INSERT, "The rule's entries under the version that the rule ID did not last use, source prefixes outer and destination prefixes inner, then COMMIT"
   MODIFY, "The new entries in the same way, then SWAP"
   DELETE, "RETIRE of the live version"
   NO_SLOT of a placement, "RETIRE of the new version, the moves made being kept"
   REENCODE, "For each listed rule in list order, the old entries pinned to the active phase and the new entries placed under the other version pinned to the opposite phase, then COMMIT. After a refused placement, the new version of every committed rule is retired and the old version of every rule placed so far unpinned, and a test can have the same rollback made before a list entry that it names, as the block makes it after a buffer read error. Otherwise the old versions are retired and then the new versions unpinned"

Commands that the reference model refuses (MALFORMED, EXISTS, NOT_FOUND,
TABLE_FULL) are not replayed. For every placed command the completion's
STATUS and MOVES must equal the placement model's, and the reference model
applies the command with the placement model's outcome. A NO_SLOT that the
placement model does not give fails the test, and so does an insert that it
refuses and the block places.

The testbench samples the state, rule ID and version of every array row
(``ta_row_state``, ``ta_row_rule_id`` and ``ta_row_version``) on the edge
that passes a completion from the engine or the re-encode sequencer to the
ring unit. At the completion every row must hold the state that the model
gives, and a row that is not FREE its rule ID and version as well. The
status carried at the sampled handoff must equal the completion's, which
keeps the samples in step with the commands. The comparison runs in
rules_random, move_limit, move_chain_bank, traffic_target, reencode_random,
reencode_flip_full and the tests of sections 2.6 and 2.8. It cannot run on
the gate-level netlist.

In the same tests the testbench keeps its own copy of every array row, built
only from the operations at the array's maintenance port (row writes, state
writes, MOVE and the broadcasts, with the broadcast rules of the Danube-ACL
Rule Management Specification, section 2.2), and checks every MOVE against
it. The checks are listed below.

.. csv-table::
   :header: Check, Rule

   Profile, "Source and destination rows lie in banks bound to the same profile, both even rows of a pair for IPv6 and single rows otherwise"
   Rows, "The source holds a VALID entry and the destination is FREE, both rows of a pair"
   Order, "No PENDING or VALID entry of another rule that the moved entry overlaps lies between source and destination in position order"
   Chain link, "Between two overlap searches, each MOVE after the first takes the row that the MOVE before it freed, and its entry overlaps the entry that left that row"
   First candidate, "The last MOVE of a chain moved an entry that overlaps the next entry written into a free row, or, when the command ends first, the key of the last overlap search under the command's rule ID"
   Precedence order, "In a test that gives the precedence of its rules, every row that a row write, state write, MOVE, COMMIT or SWAP leaves VALID is compared with every other VALID row of its profile that it overlaps, phase bit included, and the two must lie in precedence order. Rows of rules without a given precedence and poisoned rows are left out"

For every INSERT and MODIFY the ring host also counts, from the records of
the live rules as the host sent them, the entries of other rules of the
profile that share a key with some entry of the new rule. For an INSERT the
count must equal the model's, which counts the same entries in C, and for a
MODIFY it may be smaller, because the model also counts the rule's own old
entries. A completion's MOVES above this count fails the test.

A REENCODE keeps one move budget over the whole command, so its MOVES must
not exceed the number of distinct entries that the new entries of its listed
rules overlap. The ring host counts them at every REENCODE completion, in
every test, from its own records of the rules in use (the records that the
host sent, with the new port fields of every re-encoded rule once the phase
has flipped) and the list in the buffer. It takes the PLACEs as step 4 runs
them, from the list as read the second time and up to an entry whose rule
the checks did not list or an earlier entry named. The new entries of the
rule of each PLACE are pinned to the new phase and meet the entries of its
profile as they stand when the earlier rules have been committed and its own
old entries pinned to the active phase. These are the entries of unlisted
rules, the new entries and pinned old entries of earlier listed rules and
the unpinned old entries of later ones, and never the rule's own. An entry
is named by its rule, old or new version and expansion index, so an entry
that is moved or found again is counted once. The count covers every listed
rule, also after a refusal that stopped at an earlier one, so it bounds the
moves of a refused command from above. A list that the checks of the first
read refuse for an unknown or repeated rule or a refused field ends the
command before its first PLACE, and its count is zero. MOVES above the count
fails the test. Each test that posts a REENCODE prints how many completions
were checked, and fails when none was. A completion is left unchecked, with
its reason printed, where a field was changed after the checks into one that
checks 7 and 8 of the Danube-ACL Interface Specification, section 8.7,
refuse, because the entries that the engine makes of it are not specified,
or where the model holds rules written by direct access, which the records
lack. No test runs a REENCODE beside such rules.

2 Tests of This Release
=======================

The top-level tests are listed below. With the unit
testbenches they make up ``make test``, which reports their results.

.. csv-table::
   :header: Test, Location, Checks
   :widths: 14, 10, 76

   rand_ipv4, dv/tb, "IPv4 profile on all eight banks. Random rules with address prefixes, exact and wildcard fields and port ranges are loaded with their actions, then random keys, half of them built to hit a chosen rule, are offered with random gaps. Every result (hit, rule ID, action, error, tag and profile) must equal the model's."
   formats, dv/tb, "All three profiles with mixed bindings, IPv6 rules in bank pairs, and egress keys from IPv4 and IPv6 packets. Rules that each care about one key field check each field position of the three key formats. A disabled profile and a profile without a bank return the miss action without the error flag."
   range_prefix, dv/tb, "Port ranges expanded to prefixes on the IPv4 profile. [1, 6] gives the four prefixes 001, 01*, 10* and 110, read back from their rows, [1, 65534] gives 30 prefixes and a rule on two such ranges 900 entries, each count checked against an independent cover check. Keys fall on each bound and on the ports next to it."
   range_coded, dv/tb, "Code tables loaded from the model's layering, rules with coded port fields in both layers (layer 0 only for IPv6) and keys on and next to each bound. The tables are loaded into the idle bank and made active by a flip. A flip to a bank with overlapping slots is refused with PSLVERR and the phase stays."
   throughput, dv/tb, "A key offered in each cycle for many frames. Exactly seven keys must be accepted in every frame of eight (56 M lookups/s at 64 MHz against the required 53.6 M lookups/s), with a fixed latency of 10 cycles and results in key order."
   regs, dv/tests, "Reset values and access types of all registers, the ring, counter and error queue windows included, byte strobes, PSLVERR for unmapped offsets and writes to read-only registers, RW1C and the event-and-clear collision in INT_STATUS, irq against INT_ENABLE, refusal of direct commands, BANK_BIND and ring base and size writes while not paused, the three BANK_BIND refusals, refused ring sizes and indices, and the error queue records of a corrected and an uncorrectable action word read."
   direct, dv/tests, "Entry WRITE, READ_ROW and READ_SHADOW on single and paired rows, action and code table reads and writes, refusal of STATE 3 and OP 3, and the order of a direct row write against the lookups around it and of an action write against a lookup of the same word. The keys sent across each write must include keys that the model gives to the written rule."
   sweep_access, dv/tests, "Writes to each command register and to BANK_BIND made during the initialization sweep hold apb_pready low until the sweep ends, then execute, and their effect is still present afterwards. Other registers answer at once during the sweep. A key and an APB access in the first cycle after the sweep are served."
   reset_mid, dv/tests, "rst_n asserted in mid traffic and while an APB command waits. Outputs stay quiet through the reset and the synchronizer cycles, registers return to their reset values, the sweep runs again, no result of a key in flight appears, and a key and an APB access in the first cycle after the sweep are served."
   random_init, dv/tests, "Every flip-flop starts from random values before reset, then random traffic runs against the model, which shows that no behaviour relies on initial values."
   reset_known, dv/tests, "Every flip-flop starts unknown. From the second clock edge of the first reset on, key_ready, res_valid, irq, apb_pready, apb_pslverr and the AXI valids and readies must be 0 or 1 at every edge, through the reset, the sweep and 200 keys. It also runs on the gate-level netlist (section 7)."
   gate_ipv4, dv/tests, "rand_ipv4 sized to the rows of the block under test: random IPv4 rules fill about three quarters of the eight banks, then random keys are checked against the model, with the control outputs watched as in reset_known. It also runs on the gate-level netlist (section 7)."
   upsets, dv/tests, "Single-bit upsets of the value, priority, rule ID, version, poison, parity and state of a winning row, a different row each time, and a mask upset that turns an entry all don't-care, each forced while a key is offered in every cycle. Until the first key is answered as the model gives for the repaired row, a key may instead take the model's answer for the upset row, which is flagged with the profile's fail-safe action where that row wins, and no key may do so afterwards. The last such key, the corrected array record of the row and the repair must come within the bound of Interface Specification section 4.6, taken as three of the scrubber's guaranteed shares of one slot in twelve frames (288 cycles) plus a frame for each direct access made meanwhile. A READ_ROW issued at the upset may see the upset only before the record of the repair, and the row then reads back as written. At least one of the upsets must be seen flagged by a lookup. An action word with one bit upset gives corrected, unflagged results, reads back CORRECTED until the scrub rewrites it and clean from then on, and leaves one CORRECTED record in the error queue. With two bits upset it flags every lookup of the word, stays UNCORRECTABLE through a scrub pass with one record, and is repaired by a direct write. A code table upset in the active bank flags the IPv4 lookups until the entry is rewritten from its copy, and no lookup after the first unflagged one may be flagged again. A repair must come within the pass of its store given in the Interface Specification, section 4.7, plus one frame for each direct access made meanwhile, and never later than 2 ms. INT_STATUS, ENTRY_STATUS, ACTION_STATUS, CODE_STATUS and the source, kind, location, INFO and TIME of every record are checked, and the error queue must hold no other record."
   upsets_more, dv/tests, "Single-bit upsets of shadow words in every lane, at most four words at a time, read back by READ_SHADOW as corrected until a scrubber rewrites them and clean afterwards within the shadow scrub pass. Each is logged with its row and lane, and logged again only where the repeat memory of its source allows. Double-bit upsets in the shadow words of VALID rows read uncorrectable until the array scrubber rebuilds them from their rows within its pass of 8,192 cycles, plus a frame per direct access and per rebuild. Each is logged as uncorrectable and once as corrected, both naming its lane, and reads clean with the written contents afterwards and after a direct WRITE. A code table upset in layer 0 flags IPv6 and IPv4 lookups, and one in layer 1 IPv4 lookups only, until the entry is rewritten from its copy. An idle bank entry that is bad in both copies flags nothing, is left by the compare with an UNCORRECTABLE record, and makes a flip fail until software writes it again. An illegal state on a losing row flags nothing and is repaired, and the same upset flags the row's keys once the row wins, until the repair. A value or parity upset on the odd row of a winning IPv6 pair and a poison bit upset are judged as the row upsets of upsets. A poison bit written by direct WRITE flags every key that its row wins until the row is written again. A parity upset on a winning row whose shadow word takes a double-bit upset at the same moment must leave the row poisoned with good parity within the row bound, logged once as an uncorrectable shadow word and once as a poisoned row, with its shadow word rebuilt. The row must flag every key it wins, also after a full scrub pass, until software writes it again. Every record drained is checked against the repeat memory of its source. Other bounds and checks are those of upsets."
   flip_traffic, dv/tests, "Two code sets from the model's layering, rules with coded fields pinned to a phase where their codes differ, and six flips while a key is offered in every cycle. Keys accepted before a flip write get the old answer, keys after its completion the new one, and no key after a new answer gets an old one. A flip to a malformed bank under traffic is refused and changes nothing."
   bank_order, dv/tests, "The IPv4 profile on three non-adjacent banks with the other profiles on the rest, entries placed so that only bank order picks the right winner. The IPv4 and egress rules are drawn again, up to 8 times, until the model gives keys to a rule of each of their banks, and up to eight such keys of every bank are sent besides the mixed keys, so that every bank wins keys whatever the draws. The test fails when no draw gives every bank a key. Every result must equal the model's, and no other profile's bank may answer."
   sweep_check, dv/tests, "After power-on and after a reset in mid run, every array row reads FREE and zero with good parity, every shadow and action word reads zero with no ECC error, both code banks are invalid, and keys miss with the miss action."
   rules_random, dv/tests, "Random INSERT, DELETE and MODIFY of IPv4, IPv6 and egress rules with zero, one or two port fields, RANGE or CODED, up to three commands in flight, a key offered in every cycle and random AXI delays. Every completion field is checked against the model and every result against the update scoreboard. Status, MOVES and rows are compared with the placement model (section 1.7)."
   move_limit, dv/tests, "90 mutually overlapping IPv4 rules in random priority order into bank 0, then a 30-entry rule ahead of all of them. Then 100 egress rules into bank 1, each caring about a few of protocol, port ID, fragment bits and VLAN ID with values drawn from two, so that each overlaps a few others and chains pass through entries that the new rule does not overlap. The MOVE operations seen on ms_ta_op must equal each completion's MOVES and stay within the entries that its rule overlaps, as the model and the testbench count them (section 1.7). Status, MOVES and rows are compared with the placement model, and the NO_SLOT count and the moves of entries that the rule does not overlap are printed. Some egress insert must move entries."
   cmd_checks, dv/tests, "One record for each MALFORMED reason, for EXISTS and for NOT_FOUND, several of them failing two checks at once to show the order, and a DELETE whose words after W0 are not zero. Status and reason are checked against the test's own expectation and the model's, and lookups against the live rules throughout. UNCORRECTABLE needs an upset of a rule table word and is not run."
   review_r6, dv/tests, "An IPv6 rule coded in layer 1 is MALFORMED LAYER in INSERT and in MODIFY, while an IPv4 rule coded in layer 1 is accepted."
   review_r8, dv/tests, "A 60-entry rule in a bank of 128 rows is modified twelve times. Each MODIFY must be OK, and another 60-entry rule must fit afterwards."
   traffic_target, dv/tests, "Eight IPv4 banks filled to 90% with single-range rules, then 100 rounds on each of three seeds (500 by ``make test-long``) while a key is offered in every cycle. A round deletes a live rule and inserts single-range rules from the generator until at least 90% of the positions are used again, a refused rule being followed by another. Every command is compared with the placement model. The test prints lookups per second, inserts completed with OK per second over the whole measured interval (refused inserts included in the time), moves per insert, the NO_SLOT count and rate, the lowest occupancy at the end of a round and the engine's maintenance slots per completed insert. It fails below 53.6 M lookups/s, below 50,000 inserts/s or below 90% occupancy at the end of any round, in 64 MHz cycles of simulation. It also fails when it sees no engine slot, when an engine slot carries another operation than the one granted, when the engine's slots are fewer than two per entry of the completed inserts plus one per completed command, or when its MOVE slots differ from the MOVES of the completions."
   ring_errors, dv/tests, "An error response on a fetch leaves CMD_CONS on the record, which is not executed, and sets HALTED, RING_ERROR, irq and the error registers. An error on a completion write keeps the command's effect and CPL_PROD on its slot. While halted nothing is fetched or written, and after RESTART the waiting completion is written first and fetching resumes. Each rule is drawn again until the model accepts it and it overlaps no entry of its profile, so that every INSERT must end OK whatever the draws, and every command is compared with the placement model."
   ring_wrap, dv/tests, "Rings of three and two records wrap many times with random delays and the phase tag toggles at each wrap. A completion ring whose records are not consumed stalls the block with CPL_WAIT set, the slot before CPL_CONS is never written, and each record consumed lets exactly one more completion in."
   reset_cmd, dv/tests, "rst_n asserted while a 900-entry INSERT runs and keys are in flight. Outputs and AXI valids stay low, a key and an APB access in the first cycle after the sweep are served, the rings read as unconfigured and the rule table is empty."
   ring_halt_two_cpl, dv/tests, "Two INSERTs of 30 entries posted with one CMD_PROD write on rings of eight records, every completion write answered with DECERR. The first completion write fails while the second INSERT runs, the rings halt with RING_ERROR and the error registers set, and the second INSERT ends while halted. PAUSED must be set at the first STATUS poll after CTRL.PAUSE, 3,000 cycles after the halt. After a move of the completion ring and RESTART neither held completion is written anywhere, and the next completion lands in slot 0 of the new ring with phase tag 1. After a reset the same halt is restarted in place, the two held completions are written in order at the failed slot and the next one, and the next record is fetched only after the second OKAY. After a second reset the halt is restarted in place with CTRL.PAUSE set, and each held B response is held back 200 cycles after its address. STATUS.PAUSED must read clear at every poll from the RESTART to the edge after the last held response and set at the next poll. Writes of CPL_SIZE and CPL_BASE_LO, an ENTRY_CMD READ_ROW and a CODE_CMD read made in that time must be refused with PSLVERR and change no register. Both completions must then be written in order at slots 0 and 1, nothing may be fetched while paused, and the third INSERT must complete at slot 2 once CTRL.PAUSE is cleared. Keys built from each INSERT must hit it as the model gives, while halted and after recovery."
   ring_halt_reencode, dv/tests, "The same halt with a REENCODE of the first INSERT's rule as the second command. The first B response is held until the REENCODE has read its list twice, so that at the halt it has read its buffer and not yet flipped. It flips and ends while halted, PAUSED must be set as in ring_halt_two_cpl, and a CODE_CMD read of each bank and a PHASE_CTRL flip must complete without PSLVERR within 2,000 cycles. The completion ring is then moved as in ring_halt_two_cpl and a second REENCODE completes in slot 0 of the new ring. Keys on the old and new bounds of the source range are checked against the model."
   delete_counters, dv/tests, "(R13) A rule R of four entries takes about half of the keys, offered in every cycle, while it is read and cleared, deleted, refused with MALFORMED and EXISTS, and inserted again, twice. Counts are checked against a ledger built from the model's answer for each key under the first table of its window that gives its result. Right after each DELETE completes, R must read the counts of every lookup that matched it, those accepted inside the DELETE's window included, and a MALFORMED INSERT must leave them. An INSERT over unread counts reads zero before the first hit, and reads under traffic must be a prefix of the ledger. Some counted results of R must be accepted inside the first DELETE's window. The background rules and the address of R are drawn again, up to 40 times, until R wins at least 12 of 48 keys built from it by the model, and keys that R wins must be counted in the ledger."
   move_chain_bank, dv/tests, "An IPv4 profile of banks 0 and 2, filled with single-entry rules that overlap nothing, a head rule and eight group rules that a new 4-entry rule overlaps, its precedence between them. Candidate fills are played into the placement model alone until one makes the new rule move a group entry from one bank to the other, and that fill then runs on the block with every command compared with the placement model. The new rule, inserted with a key offered in every cycle, must be OK with MOVES equal to the model's and to the MOVE operations seen on ms_ta_op. Keys of every group rule must then return the new rule."
   broadcast_upset, dv/tests, "(R10) Rules 4 and 5 overlap on two IPv4 banks with a key offered in every cycle. A single-bit upset turns a row of rule 5 into one that claims rule 4 under the same version, forced after the fetch of DELETE 5 has started and again, on another row, after that of DELETE 4, while the record is still arriving. After DELETE 5 no row of rule 5 is left and no key matches it over a full scrub pass of 100,000 cycles, while rule 4 keeps all its rows and wins keys. After DELETE 4 rule 5 keeps all 30 rows. In three rounds a row of rule 5 is upset to rule 7 at 16 to 43 cycles before the expected completion of INSERT 7, and every entry of rule 7 must be VALID with rule 5 whole. Each completion must be OK, each upset row must have a corrected ARRAY record, and the error queue may hold no other record. Rows are read by READ_ROW with the engine paused. Inside a command window a result may also be flagged with the fail-safe action when it names the rule ID of the upset row. The time of the COMMIT or RETIRE is not visible, so the test does not show that an upset came before the broadcast."

2.1 Update figures
------------------

traffic_target prints the figures below for each seed, measured over its
rounds in 64 MHz cycles of simulation, and fails where a figure with a
requirement misses it. ``make test`` runs 100 rounds on each seed and ``make
test-long TEST=traffic_target`` 500 (section 5.5).

.. csv-table::
   :header: Figure, Required

   Lookups per second, "53.6 M lookups/s or more"
   "Inserts completed with OK per second, over the whole interval with refused inserts included", "50,000 inserts/s or more"
   Lowest occupancy at the end of a round, "90% or more"
   Moves per completed insert, \-
   "NO_SLOT completions, their share of the inserts and their rate", \-
   TABLE_FULL completions, \-
   "Engine slots per completed insert, those of the DELETEs, refused INSERTs and failed chains included", "About 146 available, not checked"

Engine slots are counted by a probe bound to the block, which takes the
owner of each maintenance slot from the scheduler's grant (``ms_ue_gnt``)
in the cycle before the slot and the operation from ``ms_ta_op`` in the
slot. The placement model replays the same commands and counts its overlap
searches, row writes and moves and one broadcast for each command, as its
traffic load does in the Danube-ACL Rule Management Specification,
section 3.3. The test prints both figures. The slot count is not a pass
criterion of its own, because the insert rate that is checked already
contains every slot that the engine spends, and the budget of about 146
slots follows from that rate.

The figures measured on this release by ``make test-long TEST=traffic_target``
are listed below. Every command's status, MOVES and the rows of all 1,024
entries equalled the placement model's, and on every seed the engine's slot
count equalled the placement model's for the same commands.

.. csv-table::
   :header: Seed, Lookups, Inserts OK, Moves per insert, NO_SLOT, Lowest occupancy, Engine slots, Slots per insert

   1, 56.00 M/s, "194,669/s (461 of 514)", 2.86, "53 (10.3%)", 90.0%, "11,402", 24.7
   2, 56.00 M/s, "174,438/s (479 of 547)", 4.24, "68 (12.4%)", 90.0%, "13,939", 29.1
   3, 56.00 M/s, "192,168/s (476 of 529)", 3.06, "53 (10.0%)", 90.0%, "12,135", 25.5

The 500-round run of seed 3 was made with the simulator command that
``make test-long`` gives it, because the 100-round row of the same seed
writes the same log file. The draws of the test differ from those of the
earlier release, whose testbench consumed its random numbers in another
order. The testbench of the earlier release, run for 100 rounds on seeds
1 and 2 against the RTL of this release, gives the same figures as against
the earlier RTL, with every command equal to the placement model. The engine's slots of seed 1 split into 5,313 overlap searches,
3,757 row writes, 1,318 moves and 1,014 broadcasts. The slots per insert lie close to
the 24.2 of the placement model's own traffic load in the Danube-ACL Rule
Management Specification, section 3.3, and far below the budget of about
146.

2.2 Hit counters, scrubber and error queue
------------------------------------------

These tests run at the top level with rules written by direct access, and
the engine stays paused. A key is offered in every cycle while they run.

Expected counts come from the reference model. At each accepted key the
testbench takes the model's answer, and a hit without error adds one packet
and the key's ``key_frame_len`` to the ledger of its rule ID, stamped with
the accepting edge. A count read under traffic must equal a prefix of the
ledger of its rule ID. The prefix must hold every result presented up to
and including the first access cycle of the CNT_CMD write, and no result
presented in its completing cycle or later, as the Danube-ACL Interface
Specification gives in section 4.5. Each read with CLEAR takes its prefix,
so the reads with CLEAR must cover disjoint parts and add up, with the final
count, to the ledger's total.

Upsets are forced on storage bits by hierarchical reference. While a row is
corrupt, a result may differ from the model only when it is flagged, has a
hit and the fail-safe action of the key's profile, names the rule ID stored
in a corrupt row, and its key was accepted between the upset and the poll
that saw the row repaired. Upset bits of rows that keys reach are chosen so
that no upset narrows what an entry matches. A row or word is polled over APB only after the error
queue has delivered its record, so that a poll never starts a repair. The
time to repair is taken from the upset to the first poll that reads the row
or word clean, and must not exceed 128,000 cycles (2 ms at 64 MHz). The rule
table has no host read, so its word is compared in the SRAM with the word
before the upset.

The tests are listed below.

.. csv-table::
   :header: Test, Checks
   :widths: 16, 84

   counters_random, "Random IPv4 rules on all banks, runs of up to 419 identical keys back to back, mixed hits, misses and egress keys of a disabled profile, and frame lengths 0 and 65535. A rule that contains every key of a sample, judged alone in the model, is left out of the set. Every rule that the model gives a key is first sent up to four keys that it wins, and runs use these keys. A rule whose action word has a double-bit error is chosen among them, so it wins some keys and not all, is hit and must not be counted. Every other such rule must be counted, and a set in which fewer than two rules win keys fails. Every rule ID is then read through CNT_CMD and must equal the ledger with CNT_STATUS zero. A read without CLEAR is repeated, then a read with CLEAR and a read of zero follow. CNT_CMD is also written while CTRL.PAUSE is clear. The counter window's access types, strobes and unmapped offsets are checked."
   counters_clear, "One rule is hit by a key in every accepted cycle while it is read at random moments, three in four reads with CLEAR, at least 300 times and for longer than one counter scrub pass of 65,536 cycles. Each read must be a prefix of the ledger, and the sum of the reads with CLEAR and the final count must equal the model's total. The rule must have counted hits."
   counters_upset, "Both words that keys hit must have counted hits before the upsets. A single-bit upset in a counter word that keys hit is corrected and counting goes on with no increment lost. One in a word that no key hits is recorded by the counter scrub within the limit and then reads clean. A double-bit upset reads UNCORRECTABLE in CNT_STATUS, is recorded as uncorrectable with ERR_UNCORRECTABLE, and after a read with CLEAR the word counts from zero again. A reset in mid traffic follows, with a CNT_CMD written during the sweep that completes at its end with zero counts and a key held through the sweep that is accepted in the first cycle after it."
   scrub_rows, "Single-bit upsets of value, mask, priority, poison, parity and state bits on winning IPv4 rows, of all eight kinds on egress rows that no key reaches and on FREE rows, and the mask upset of an entry whose one cared bit is the phase bit, which then matches every key. Two-bit upsets, which keep parity good, of a value and of a rule ID in egress rows are found by the pass. Each row must be recorded, repaired within the limit and read back as written, except that the row whose rule ID no longer names the rule of its shadow word must end FREE with the shadow contents, because direct writes leave the rule table without the rule. After the repairs every result must equal the model's."
   scrub_target, "24 two-bit upsets, which keep parity good, at random times over 120,000 cycles in egress rows that no key reaches, so that only the compare of the scrub pass finds them, while back-to-back READ_ROW commands take most maintenance slots in place of the engine. Reports the longest time from upset to record and to repair and the share of slots that the commands took, and fails beyond the limit."
   scrub_sram, "Single-bit upsets in action words (unused and hit by keys), in shadow words (VALID and FREE rows) and in rule table words must be repaired within the limit. A double-bit upset in a rule table word must be recorded as uncorrectable. A double-bit upset in an action word must be recorded as uncorrectable and still read uncorrectable. A double-bit upset in a shadow word of a VALID row must be recorded as uncorrectable by the read that finds it, then rebuilt with the row's contents and recorded as corrected."
   errq, "Register access types, a POP of an empty queue, and records of the array, shadow, action and code table sources with their location and kind. An uncorrectable action word read by lookups raises ERR_UNCORRECTABLE and irq. A corrupt winning row hit by 300 lookups and an active code table upset that flags every IPv4 lookup are each recorded once, and the code table entry is repaired from its backing copy. 40 corrected action words overflow the 32-record queue: COUNT, OVERFLOW, DROPPED, ERRQ_OVERFLOW and irq are checked, every record is popped with COUNT falling by one, and CLEAR_OVERFLOW clears OVERFLOW."
   reset_scrub, "Reset under traffic within 100 cycles of the first record of 24 upsets in FREE rows, while the scrubber repairs them. The error queue reads empty during the sweep, a CNT_CMD written during the sweep completes at its end with zero counts, a key held through the sweep is accepted in the first cycle after it, the old rows read FREE, no record appears in the next 5,000 cycles, and new upsets are repaired within the limit."

With seed 1, scrub_target measured a longest time from upset to record of
44,977 cycles (0.70 ms) and to repair of 44,993 cycles, while the READ_ROW
commands took 82% of the maintenance slots (``make test-one
TEST=scrub_target``). This is below the pass bound of 98,304 cycles because
the commands leave the scrubber more than its guaranteed share.

The cover points of these tests are listed below. Each is a count that its
test prints and requires to be nonzero.

.. csv-table::
   :header: Cover point, Test

   "A run of one key back to back, so that increments of one counter word meet in the pipeline", counters_random
   "A read with CLEAR while the rule is hit in every cycle", counters_clear
   "A flagged result won by the all-don't-care entry before its repair", scrub_rows
   "A lookup flagged by an active code table upset, recorded once", errq
   "A full error queue with dropped records", errq

2.3 Re-encode refusals and errors
---------------------------------

These tests post REENCODE commands through the rings while a key is offered
in every cycle. Each completion and every result are checked against the
model, which is told the status of the completion and whether STATUS.PHASE
toggled. Each test also states the status and reason it expects, and the
model must agree with it before the command is posted. The code banks are
read by CODE_CMD while the engine is paused. The active bank must hold the
tables in force, and the idle bank the new tables after a refusal by checks
3 to 11 of the Danube-ACL Interface Specification, section 8.7. After a
refusal by check 2 the idle bank holds the new tables only up to the failing
slot, and it is not compared until a later command loads it again. Rows of a
rule are counted by READ_ROW, and after every command each rule must hold
its entries in one version with the phase bit don't-care.

The tests write their own buffers, which can hold reserved bits and slots
that a check must refuse, below 4 GB where no ring lies, and give the ring
host their extent. Upsets of rule table words are forced by hierarchical
reference as in scrub_sram. Every test below passes on its seed in
``make test``.

.. csv-table::
   :header: Test, Checks
   :widths: 16, 84

   reencode_malformed, "Refusals for each check of section 8.7 that gives MALFORMED: reserved bits of W0 to W3 and W15, COUNT above 64 and LIST_LEN above 1,024, a slot with LO above HI and one whose LO equals the HI before it, reserved bits of E0 to E3, an unknown rule ID, a repeated rule ID, MODE 3, LO above HI in RANGE and CODED fields, an IPv6 field coded in layer 1, CODE 0 and 65, a coded range other than the new table's and a slot past the count, and a changed coded rule left out (also with an empty list and with its slot turned invalid). Three cases fail two checks at once to show the order. Slots past a count and list entries past LIST_LEN in its last record hold words that would fail a check if read. After each refusal STATUS.PHASE and the active bank are unchanged. The base command is then accepted and flips the phase."
   review_r3, "(R3) The codes of coded rules A and B change. A list that names A twice is LIST_REPEAT and one that leaves B out is LIST_MISSING. After each, keys built from B must still hit B. A list of both is accepted and B hits with its new range."
   review_r6_reencode, "(R6) An IPv6 rule listed with its source or destination field coded in layer 1 is MALFORMED LAYER, also with CODE 0 and with a range other than the table's, which LAYER precedes. An IPv4 rule moved to layer 1 is accepted with ENTRIES 1."
   review_r9, "(R9) Four coded rules of 30 entries and fillers take 230 of 256 IPv4 rows. One coded range widens, and the model confirms that only its rule must be listed. The REENCODE of that rule is TABLE_FULL with 26 rows free, with no row, phase or bank changed, and OK with ENTRIES 30 once 34 rows are free, after which no row of the old version is left."
   reencode_axi_error, "(R3, R12) An error response on the second read of the second list record, while entries are written: the rings halt with RING_ERR_INFO CHANNEL 2, the command's index and the burst address, the phase is unchanged, nothing completes while halted, and after RESTART the completion is BUS_ERROR with every rule in its old rows, unpinned. An error response on the completion write of the next REENCODE: the rings halt with CHANNEL 1, STATUS.PHASE has toggled, no buffer read follows the first STATUS poll that shows the flip, and after RESTART the completion is written with OK. A DELETE of each listed rule then leaves no row. A buffer read issued between the flip and the poll that sees it is not caught."
   reencode_uncorrectable, "A double-bit upset of the rule table word of a listed rule before the command gives UNCORRECTABLE from check 4 with nothing changed. The same upset forced at the second read of the first list record, with the rule last in the list, gives UNCORRECTABLE from check 14 with the earlier rules rolled back and the phase unchanged. Once the word is restored the command is accepted. The test assumes that the sequencer reads the word again in step 4."
   reencode_reset, "Reset at a random time after the first buffer read of a REENCODE with a 30-entry rule, under traffic. Outputs stay quiet, a STATUS read started in the first cycle after the reset reads phase 0, a key held through the sweep is accepted on the first edge of key_ready, an ID read in the first cycle after the sweep completes in two cycles, and both code banks read invalid. The rule and the same REENCODE then succeed."
   reencode_random, "(R3, R4, R9) Random coded and prefix rules in the IPv4, IPv6 and egress profiles, then rounds of REENCODE commands whose tables come from the model's MSIS layering, some fields moving between CODED and RANGE, with refused variants (a repeated rule, an omitted rule, too few free rows) taking turns, while a key is offered in every cycle. Completions are checked against the model, results against the old or the new table, and counters are unchanged in the last round. Every command, each PLACE of a REENCODE included, is compared with the placement model, and a NO_SLOT passes only where the placement model gives it. At least half of the accepted plans must complete OK. Seeds 1 to 4 run as drawn. Seed 5 (+OCCUPANCY=85) brings every profile to 85%, the smallest count of positions at or above it, before each round's plan, because an OK REENCODE retires old entries for new ones of another count and the INSERT behind it adds a rule. It inserts one-entry rules whose port fields are ANY where a profile is below that count, and deletes such rules that it inserted where a profile is above it. It draws fewer new ranges, lists about 2% of the rules besides those that must be listed, requires each profile to be at 85% or more at every REENCODE, and requires every REENCODE to complete OK. A drawn plan whose new entries exceed the free positions of a profile is cut down from the expansions of the new forms: listed rules of that profile take their smallest new form one at a time, then rules listed by choice are left out. After 20 plans that do not fit, the ranges of the active tables are laid out again with one new range in each field, and in the last 4 of 40 plans with none, so that fewer codes change. The test fails when no plan of the 40 fits and is accepted by the model."
   reencode_flip_full, "Phase flips of REENCODE commands with at least four keys of the old phase in flight at each flip, every result checked against the old or the new table, and every command compared with the placement model."
   review_r4, "(R4) A REENCODE of two coded rules whose other action version holds a stale word left by an earlier MODIFY. Every hit after the flip must return the rule's own action, and the action word of the new version must read back as the rule's action."
   reencode_list_changed, "(Interface Specification, section 8.7, check 15) Five listed rules in two list records, and a sixth rule that is never listed. The memory rewrites one list word right after the checks have read its record: the destination field of the second entry turned RANGE, which the CRC finds after the last PLACE, the last entry renamed to the unlisted rule and the first entry renamed to the second entry's rule, both found before the PLACE of the entry, and the destination field of the second entry turned into a RANGE with LO above HI, which the engine places unchecked before the CRC compare. Each must end in MALFORMED LIST_CHANGED with ENTRIES 0, MOVES within the model's bound, STATUS.PHASE unchanged, the new tables in the idle bank, every result equal to the old table and every rule in its old rows, unpinned. The unchanged command is then accepted, and so are a command whose word is rewritten with its own value and one whose entry past LIST_LEN is rewritten. An INSERT of a listed rule ID is EXISTS, and a DELETE of every rule and an INSERT then complete as the model gives."
   reencode_check_order, "(Interface Specification, section 8.7, checks 10 and 11) The coded rule A changes and is left out of a list whose only entry gives rule B two fields of [1, 65534], 900 entries, with 256 IPv4 rows. The model, given the new tables, must require A alone, and none under the active tables. The command must end in MALFORMED LIST_MISSING, and with A listed in TABLE_FULL, each with no row or phase changed. With B given [1, 6] it is accepted."
   reencode_exclusion, "CODE_CMD writes (table write and active bank read) and a PHASE_CTRL flip during a REENCODE are refused with PSLVERR, first with CTRL.PAUSE clear and then with it set, when STATUS.PAUSED must stay clear until the command completes. The command then completes with OK after one flip and the refused writes, and PAUSED sets once it has ended."

2.4 Scrubber races, broadcast slots and scrub at load
-----------------------------------------------------

These tests run at the top level with rules managed by the engine through
the rings, while a key is offered in every cycle. The events that they place
in chosen slots are seen at the maintenance scheduler by the bound checker
``dnb_scrub_race_chk``: the owner of each slot, the scrubber's row reads and
their responses, and its correction requests. Each race that a test must
cause is counted by the checker, and the test fails when the count stays at
zero.

A broadcast is made to land between a scrubber read and the correction of
that read as follows. One don't-care value bit of a row of the rule is
inverted, which gives a parity error and holds every broadcast off (Danube-ACL
Rule Management Specification, section 2.2, rule 1). The bit is inverted
again after each correction that the scrubber writes, for a hold of 600
cycles. At the next scrubber read of the row a second don't-care bit is
inverted, which leaves parity good, so ta_err_any falls while the correction
of that read is still to be written, and the waiting broadcast is granted
ahead of it. An attempt whose broadcast comes after the correction counts as
missed and is repeated with twice the hold, at most four times.

The tests are listed below.

.. csv-table::
   :header: Test, Checks
   :widths: 16, 84

   scrub_races, "(R1, R7) Two IPv4 banks with a rule of 30 entries on a protocol of its own and six other rules. The COMMIT of its INSERT, held on a PENDING row, the SWAP of its MODIFY, held on a VALID row of the old version, and the RETIRE of its DELETE, held on a VALID row, must each land between a scrubber read of the held row and its correction. The rule must then hold 30 VALID rows of one version after the COMMIT and after the SWAP and none after the RETIRE, the held row must be VALID with the contents that the engine wrote after the COMMIT and FREE after the SWAP and the RETIRE, every result must pass the update scoreboard, with flagged results of the rule allowed while its row is in error, and the error queue may hold only corrected ARRAY records of the held rows. The live rule whose counter word the counter scrub reaches next, found from the scrub's address in the counter pipeline, is then hit by a key in every accepted cycle until the scrub has passed that word. The word must read the model's count exactly, and the scrub must have met an increment of the word in the pipeline."
   broadcast_slot, "(R10) The same table. In the slot cycle of the COMMIT of an INSERT of the 30-entry rule, of the SWAP of its MODIFY and of the RETIRE of its DELETE, found as the engine's operation on ms_ta_op, one rule ID bit of a row of the rule is inverted: a PENDING row for the COMMIT and a VALID row of the old version for the SWAP and the RETIRE. ta_err_any must be high in the cycle after the slot and the broadcast must be issued again. The rule must then hold 30 VALID rows after the COMMIT, all of the new version after the SWAP with the upset row FREE, and none after the RETIRE, and the error queue may hold only corrected ARRAY records of the upset rows."
   scrub_load, "The scrub target under load. IPv4 on banks 0 to 3 is filled to 90% with single-range rules, trying further rules after a NO_SLOT up to 64 refusals, and the fill must reach 90%. Egress takes banks 4 to 7. DELETE and INSERT commands then follow each other with up to eight outstanding while a key is offered in every cycle, for at least 130,000 cycles. Rules that upsets hit have protocols that no other rule uses, so no MOVE carries them. In the first 40,000 cycles 48 upsets are forced at random times: 16 two-bit upsets of value or priority bits of egress rows, which only the pass finds, a single-bit upset of each kind of row bit in an egress row and in an IPv4 row that keys win, and single-bit upsets of four action words, shadow words, rule table words, counter words and idle code table entries. Each upset row is probed by four keys that the model gives to its rule, offered ahead of the traffic from the cycle after the upset. The row is compared with its saved contents in every cycle for 64 cycles after its upset and once a frame afterwards. A probe accepted at least 4 cycles before the last edge on which its row was seen corrupt must come back flagged with the fail-safe action and the rule ID as stored where the upset shows in parity or state, and must equal the model's answer where two bits keep parity good. Every upset row needs at least one such probe. Each upset is polled in its storage once a frame, and the time to repair must not exceed 128,000 cycles. The scrubber's reads of each row are timed at the scheduler, and the longest time between two reads of one row must not exceed 128,000 cycles, nor may a row go unread in the last 128,000 cycles. Flagged results naming an upset row's rule are taken only while that row is in error, and at least one must be seen. Keys, inserts and deletes must complete under load, and the share of the maintenance slots taken by the engine and by the scrubber is reported."
   reencode_code_copy, "(Interface Specification, section 8.7, check 10) A rule coded on source layer 1 slot 2, whose range the new tables keep, and a rule coded on destination layer 1 slot 1, which they narrow. Bit 0 of LO in the first rule's active entry is inverted just after the compare with the backing copy has read the entry, and a REENCODE that lists only the second rule is posted. The entry must still be in error when the completion is written, and the completion must be OK with a flip, because the check takes the value of the backing copy. Within one compare pass the entry must be rewritten and logged once as a corrected CODE_TABLE record."
   reencode_code_uncorrectable, "(section 8.7, check 10) The same rules. The parity bit of the first rule's active entry and two bits of its backing copy are inverted, and the model is told that the entry cannot be read. The REENCODE must end in UNCORRECTABLE without a flip, with both copies unchanged and the active entry still reading a parity error. Within one compare pass the entry must be logged once as an uncorrectable CODE_TABLE record and left as it is. Once the testbench has restored both copies, the same command must complete OK and every rule must hold its entries."

The figures below were measured in 64 MHz cycles of simulation on seed 1
by ``make test-one TEST=scrub_load`` and on seeds 2 to 4 by ``make test-long
TEST=scrub_load``.

.. csv-table::
   :header: Figure, Seed 1, Seed 2, Seed 3, Seed 4, Required

   IPv4 occupancy at the start of the load, "90.0% (51 of 512 rows free)", "90.6% (48 free)", "90.2% (50 free)", "90.8% (47 free)", "90%"
   Inserts refused while filling, 3, 8, 1, 7, \-
   Lookups, "56.00 M lookups/s", "56.00 M lookups/s", "56.00 M lookups/s", "56.00 M lookups/s", "53.6 M lookups/s"
   Inserts and deletes completed with OK in 130,000 cycles, "450 and 465 (221,538 inserts/s)", "469 and 476 (230,892 inserts/s)", "446 and 455 (219,569 inserts/s)", "445 and 451 (219,077 inserts/s)", "50,000 inserts/s"
   NO_SLOT completions, 150, 178, 153, 132, \-
   "Maintenance slots taken by the engine, by the scrubber", "71%, 28%", "70%, 29%", "71%, 28%", "72%, 27%", \-
   Longest time between two scrubber reads of one row, "31,104 cycles (0.49 ms)", "30,120 cycles (0.47 ms)", "30,712 cycles (0.48 ms)", "32,048 cycles (0.50 ms)", "128,000 cycles (2 ms)"
   Longest time from upset to repair, "41,637 cycles, a counter word", "53,646 cycles, a counter word", "61,046 cycles, a counter word", "37,426 cycles, a counter word", "128,000 cycles (2 ms)"
   "Probe keys sent, met their row corrupt, flagged", "128, 128, 64", "128, 128, 64", "128, 128, 64", "128, 128, 64", "at least one met per upset row"
   Flagged results of rows in error, 65, 66, 65, 69, "at least 1"

Under back-to-back commands the engine took about 71% of the slots, not
the 11 in 12 that it may take, because it did not request every slot. The
pass at the scrubber's guaranteed share alone (98,304 cycles) is therefore
measured by unit/sc only. A run took 187 s to 301 s of wall-clock time on a
loaded machine, against the limit of 600 s for one run in ``dv/run_tests.sh``.

2.5 Scrub write-back races
--------------------------

These tests land a write of an engine command or of direct access on a
word between a scrub read that found a single-bit error in it and the
write-back of the corrected word. The write must win and the write-back
must be dropped (Danube-ACL Rule Management Specification, section 2.2,
rule 8, and Danube-ACL Interface Specification, sections 4.6 and 4.7). Each
test plants the upset by hierarchical reference a few frames before the
scrub reaches the word, and times the write from the scrub's position, read
from the scrub ports that the bound checkers watch. Rules are written by
INSERT, MODIFY and DELETE through the rings on two IPv4 banks with four
other rules, each on a protocol of its own, while a key is offered in every
cycle and every result is compared with the model's table through the
update scoreboard (section 1.5). Direct access runs with the engine paused.

The write is timed from what the test measures itself. A calibration
command is run once to find the row or word that it writes and the cycles
from its CMD_PROD write (or from the start of the direct access) to its
slots and writes. Each attempt then plants the upset, starts the command so
that its write comes at the planned point after the scrub read, and
requires the race to be counted by the checker. A missed attempt corrects
the timing from what it measured and is repeated up to 12 times (plusarg
ATTEMPTS), after which the test fails. The correction is the shortest lead
seen in shadow_store_race, action_store_race and modify_action_race, one
read pitch for each row that the array scrubber was short of the target
row at the planned read in scrub_shadow_race, and the error of the shadow
write against the scrubber's read in row_write_scrub_race. Every race must be counted on the
target word, after a scrub read of it that found the upset, with the write
made by the expected port after that read and no write-back of the word
after it.

The array scrubber reads the shadow word of the next row of its pass in the
cycle before the slot that it requests for the row, and writes a correction
back about six cycles after that slot. It keeps the word read while the
engine holds the slots, except for its turn of one slot in twelve. The
first placement of an INSERT waits for its scale with the slots idle, so
the scrubber is granted the slots of that wait and writes back before the
rule's first row write. A row write that takes the very slot that the
scrubber requested makes its shadow write in the cycle of the scrubber's
read, and the shadow store serves the engine first, so the scrubber reads
the new word. scrub_shadow_race therefore takes the second row write of a
two-entry rule, which follows the first row write and the second overlap
search in consecutive slots. The test measures the scrubber's read pitch,
finds a turn of the scrubber (a slot granted to it while the engine
requests) during the INSERT and DELETE of a 30-entry rule, and takes the
engine's slots and shadow writes from a calibration INSERT. The scrubber's
read of the second entry's word is aimed at the cycle before the first row
write's slot, one read later for each engine slot before it, and no attempt
is started whose engine slots would meet a scrubber turn. On copies of the
design whose scale wait was made two and nine cycles longer, seed 1 raced
in its first attempt, and with the aim put one pitch early or late on
purpose, seed 2 raced in its second.

The tests are listed below.

.. csv-table::
   :header: Test, Checks
   :widths: 16, 84

   scrub_shadow_race, "(R7) A rule whose destination port range [2, 5] expands to two entries is inserted so that the array scrubber reads the shadow word of the second entry's row just before the run of engine slots that ends with that row's write. ``races_shadow_corrected`` of dnb_scrub_race_chk must count the race on that word. With the engine paused, READ_SHADOW and READ_ROW of both rows must then give the two entries that the testbench builds for the rule under the model's version, one in each row, clean and VALID."
   row_write_scrub_race, "(R7) With the engine paused, a direct WRITE of a FREE row of an unbound bank, drawn at random, is started so that its shadow write, which does not wait for the slot, comes three cycles after the array scrubber's read of the word. ``races_shadow_host`` of dnb_scrub_race_chk must count the race on that word. READ_SHADOW and READ_ROW must give the staged row, clean and FREE."
   shadow_store_race, "(R7) A direct WRITE of a FREE row of an unbound bank is started so that its shadow write comes one cycle after the shadow store scrub's read of the word. READ_SHADOW and READ_ROW must give the staged row. Host READ_SHADOW commands, each of which takes the cycle of the scrub's next read, then move the scrub to phase 5 of the frame, counted from the grant cycle, so that the engine's shadow write of an INSERT, made in phase 7, comes two cycles after the read. The shadow word and row must then hold the rule's entry that the testbench builds under the model's version. ``races`` of the shadow store's dnb_sram_scrub_chk must count both."
   action_store_race, "(R7) The action store grants its port once a frame in the maintenance bubble. An ACTION_CMD write of an unused word is started as soon as the scrub read of the word is seen, so that it takes the next bubble, which the write-back would have taken. The INSERT's action write at the rule's new version is posted to take the bubble after the scrub read of that word. ``races`` of the action store's dnb_sram_scrub_chk must count both, and ACTION_CMD reads must give the written word and the rule's action, clean."
   modify_action_race, "(R7) A single-entry rule is inserted, and each attempt posts a MODIFY with a new action so that its action write at the rule's other version takes the bubble after the action store scrub's read of that word. ``races`` of the action store's dnb_sram_scrub_chk must count a write of the engine port on that word, which must be the word of the version that the model gives after the MODIFY. An ACTION_CMD read of it must give the action that the model returns for a key built from the rule, clean."

The races seen by ``make test-one TEST=NAME`` for each test are listed below,
with the attempt in which each race was counted.

.. csv-table::
   :header: Test, Seed, Race, Attempt, Counted

   scrub_shadow_race, 1, "INSERT against the array scrubber", 1, 1
   scrub_shadow_race, 2, "INSERT against the array scrubber", 1, 1
   row_write_scrub_race, 1, "Direct WRITE against the array scrubber", 1, 1
   row_write_scrub_race, 2, "Direct WRITE against the array scrubber", 1, 1
   shadow_store_race, 1, "Direct WRITE, then INSERT, against the shadow store scrub", "1, 1", 2
   shadow_store_race, 2, "Direct WRITE, then INSERT, against the shadow store scrub", "1, 1", 2
   action_store_race, 1, "ACTION_CMD write, then INSERT, against the action store scrub", "1, 1", 2
   action_store_race, 2, "ACTION_CMD write, then INSERT, against the action store scrub", "1, 1", 2
   modify_action_race, 1, "MODIFY against the action store scrub", 1, 1
   modify_action_race, 2, "MODIFY against the action store scrub", 1, 1

The rows and words that the engine writes, and the rows of
row_write_scrub_race, differ between the seeds, because rule IDs,
priorities and rows are drawn from the seed. The direct writes of
shadow_store_race and action_store_race take the same word on both seeds.
In every race against the array scrubber the write came before the
scrubber had decided, so ``races_shadow``, which counts an engine write
made while the write-back is already requested, stayed at zero, and that
path is run by unit/sc only.

Four one-line faults were applied to copies of the RTL and run on seed 1.
An array scrubber that never marks its item as touched was caught by
scrub_shadow_race and row_write_scrub_race, and an action store scrub that
never marks its word stale by modify_action_race, each by the checker
assertions, the read-back and the update scoreboard. An array scrubber that
ignores only shadow writes when it marks its item was caught by
row_write_scrub_race alone, because the engine's row write in
scrub_shadow_race reaches the array before the scrubber decides and marks
the item as well. An array scrubber that no longer turns a write-back
already requested into a read passed scrub_shadow_race, for the reason
given above.

2.6 Placement guarantees
------------------------

These tests build the cases of the guarantees of the Danube-ACL Rule
Management Specification, section 3.2, through the rings while a key is
offered in every cycle, and compare every command with the placement model
(section 1.7). Each test builds its case whatever the seed and fails with a
message when it finds nothing to check.

A test that needs the window of an entry takes it from the placement model's
rows. A position counts as overlapping when the rule that it holds has any
entry that overlaps the new entry. This can only narrow a window, so a
window that holds at least E free positions, E being the rule's entry count,
is certain to leave one free for each entry of the rule.

.. csv-table::
   :header: Test, Checks
   :widths: 16, 84

   place_window, "Two rules on the same keys with a spacer rule between them in precedence, which is deleted again to leave a free position between them, and then a rule on the same keys whose precedence lies between them, which must be placed with MOVES 0. Then 80 random IPv4 rules of up to eight entries into two banks. Every insert whose entries' windows each hold at least E free positions must complete OK with MOVES 0, in the block and in the placement model, and its rows must be where the model puts them. At least a quarter of the inserts and two windows between overlapping entries must be found."
   place_no_overlap, "Bank 2 as the IPv4 profile is filled with random rules and then single-entry rules until exactly four positions are free, and a 4-entry rule that overlaps no rule of the profile must complete OK with MOVES 0, in the block and in the placement model, and fill the profile. Banks 0 and 1 as an IPv6 pair are filled in the same way to one free pair, which an IPv6 rule that overlaps nothing must take."
   place_fill, "Random IPv4 rules of up to 30 entries whose expansions add up to the profile's size, sorted by precedence, are inserted in precedence order and in reverse order into an empty profile of one bank and of eight banks, the block being reset between the four runs. Each sequence is first played into the placement model alone, which must place every rule. On the block every insert must complete OK, and one more rule must then be refused with TABLE_FULL. The first refusal must be that TABLE_FULL."

2.7 Gated registers at their loading edge
-----------------------------------------

The array rows and the beat slices of the ring unit's fetch buffers are
clocked through clock gates, whose gated edge comes a delta after the clock
edge in simulation. The cells load the value that the data held before the
edge. A simulator that ran a gated register after the edge's other updates
would load the new value instead. The unit testbench tb_gated
(``make unit-gated``) drives the array and the ring fetch from registers
written at the rising edge, so that the next operation's fields or the next
beat arrive on the edge that loads the current one, and expects the value
from before the edge, computed by the bench.

On the array it runs back-to-back writes of every entry, writes followed by
a read, an idle slot and a second write of the same row, a pair write, a
move, and COMMIT, SWAP and RETIRE with row writes on either side. After
every slot it checks the state, rule ID, version and error of every row,
and it reads every row back three times. On the ring unit it runs two
command fetches and two buffer reads of 16 back-to-back beats. After each
beat the slices taken must hold their own beats and the others their
previous burst, and a buffer read must leave the fetched record alone. The
bench also releases reset through the reset synchronizer, and a register on
the clock and one behind a clock gate, both cleared by the synchronized
reset, must stay clear at the release edge and count from the next one.

The bench passes in the main simulator on seeds 1 to 3 and, built by hand
with the options of the coverage builds, in the open simulator, with 826
array and 1,298 ring checks. The bench is not among the unit benches of
``make coverage``. A copy of the clock gate model whose gated clock is
written with a nonblocking assignment, so that it rises after the edge's
other updates, failed 651 array and 1,296 ring checks in the main
simulator and 621 and 1,296 in the open simulator, together with the
release-edge check. That copy was run by hand and is not part of the
repository.

2.8 Chains through overlapping neighbours
-----------------------------------------

These tests build the cases of the move budget and the chain rules of the
Danube-ACL Rule Management Specification, section 3.2, through the rings,
and compare every command with the placement model and the move watch
(section 1.7). Each rule of a case is a single entry on one destination /16
that cares about up to three fields (protocol, port ID and fragment bits),
each with one of two values or none, so that two rules overlap exactly where
no field differs. Fillers on /24 prefixes of their own overlap nothing. Each
test first checks that every pair of its rules overlaps exactly as the case
says, and that the rules inserted in precedence order sit in the positions
that the case needs, and fails with a message otherwise. The expected
status and MOVES of the new rule come from the case and must also be the
placement model's.

reencode_r26 and reencode_r26_shared build the case of design review
finding R26 in a REENCODE. Their listed rules code the source port on
[1000, 1999], which takes another code when the new tables put [100, 199]
ahead of it, so each must be listed, and the other rules have ANY ports.
Each test checks the overlaps of the new entries, pinned to the new phase,
against the entries that their searches meet, the positions in both the
placement model and the row copy, and the ring host's count of the entries
that the new entries overlap (section 1.7).

.. csv-table::
   :header: Test, Case, Expected
   :widths: 16, 54, 30

   chain_smallest, "q, p, f and g in positions 0 to 3 of one IPv4 bank with position 4 free. X overlaps p and f only, q only p and g only f, and X's precedence lies between p and f", "OK with MOVES 2 (g, then f), one of them of an entry that X does not overlap, p, X, f and g in order, keys of every rule as the model gives"
   chain_budget, "Four fillers in positions 0 to 3, f at 4 and g at 5, the rest free. X overlaps only f and precedes it", "NO_SLOT with MOVES 0 and ENTRIES 0, no row of X in the row copy, f and g in place, and the keys of every rule answered as before"
   chain_budget_ipv6, "The case of chain_budget in an IPv6 profile of banks 0 and 1", "As chain_budget, the budget being one position"
   chain_r22, "Position 0 free (a spacer deleted), e at 1, a filler m at 2, f at 3 and g at 4. X has entries x1 and x2 (source ports 01* and 10*), each overlapping e and f, and e overlaps f and g", "NO_SLOT with MOVES 1: e moves to position 0 for x1, and x2's chain f, g would take the moves to three against a budget of two entries"
   chain_bank, "IPv4 on banks 0 and 2 and egress on bank 1, whose four rules overlap every IPv4 row of the case as array rows. Fillers take positions 0 to 125, p 126, f 127 (the last row of bank 0) and g 128 (the first row of bank 2). X overlaps p and f only", "OK with MOVES 2, f moved into bank 2, X at position 127, every row of bank 1 unchanged in the row copy, and egress keys answered as before"
   chain_upset, "The case of chain_budget with a rule m at position 2 that differs from X in one cared fragment bit. That bit of m's mask is inverted in the slot of X's first overlap search, so m overlaps X in it. Lookups are stopped meanwhile", "NO_SLOT with MOVES 0, X searched at least twice, a corrected ARRAY record for m's row and m read back by READ_ROW as written"
   reencode_r26, "Fillers n1 to n3 in positions 0 to 2, X's old entry at 3, f at 4 and g at 5, the rest free. X is listed alone, and its new entry overlaps only f and precedes it", "NO_SLOT with MOVES 0 and ENTRIES 0, a count of one overlapped entry, every row of the bank unchanged in the row copy and rows 0 to 7 read back by READ_ROW as before, X at its old version with no row of the new one, STATUS.PHASE unchanged and the keys of every rule answered as before"
   reencode_r26_shared, "Position 0 free (a spacer deleted), n1 at 1, A's old entry at 2, X's old entry at 3, f at 4 and g at 5. The list is A, X. A's new entry overlaps f and g and precedes them, X's new entry only f", "OK with MOVES 2 and ENTRIES 2, a count of two overlapped entries (f and g), A's new entry at 0 without a move, X's at 4, f at 5 and g at the last position, keys answered as before"

2.9 Re-encode order and cancelled corrections
---------------------------------------------

These tests build the cases of findings R28 and R29 of the Danube-ACL Design
Review through the rings while a key is offered in every cycle. Each builds
its case whatever the seed and fails with a message when the case was not
built.

In R28 a chain of a later listed rule moves an old entry of an earlier
listed rule, pinned to the active phase, past the new entry of another
listed rule, which is pinned to the opposite phase and which it therefore
does not overlap. Once the new entry is unpinned the two overlap, and they
are out of precedence order while the old entry is still VALID. The
Danube-ACL Rule Management Specification, section 4.4, rules 5 and 6,
therefore has step 6 retire every old entry before it unpins any new one,
and the rollback retire every new entry before it unpins any old one. An
UNPIN rewrites a VALID row in place. dnb_rules_chk checks the order after
every such rewrite of the engine in every test (section 1.3), and these tests check it
also with the precedence order check of the move watch (section 1.7) after
every operation of the array.

The case lies in one IPv4 bank, full but for three free positions
h1 < h2 < h3, with the group rules of section 2.8 in precedence order A, X,
B, U and C and fillers that overlap nothing between A and B. A is at
position 0, X right after h2, B at 125, U at 126 and C at 127, and the
positions of the holes are drawn from the seed. A overlaps X and B, B
overlaps U and C, and U overlaps C. The list is A, B, E, C, D, where E and
D are egress rules of bank 1, so that C is the last entry of the first list
record. A's PLACE puts a' at h2 and B's PLACE b' at h3. C's window holds no
free position, and the up chain from U reaches b, whose window runs down to
a, so b moves to h1, ahead of a'. Each test plays the case into the
placement model alone first and requires this outcome of C's PLACE, and
then requires the same MOVE of b at the array between the COMMITs of E and
C, with a' written to the row that the model gives.

.. csv-table::
   :header: Test, Checks
   :widths: 16, 84

   reencode_r28, "(R28) The REENCODE of the case must complete OK with a flip, MOVES 2 and ENTRIES 5, as the placement model gives, with b moved ahead of a' in C's PLACE. At the array every RETIRE of an old version must come before the first UNPIN write of a new version, an UNPIN of every listed rule must be seen, the precedence order check must hold after every operation and check some overlapping pair, and dnb_rules_chk must check some rewrite of a VALID row during the command. Every rule must then hold its entries in one version with the phase bit don't-care, the rows must equal the placement model's, and keys of every rule of the case must be answered as the model gives, which is as before because no field changes."
   reencode_r28_rollback, "(R28) The same case, with an error response on the second read of the second list record, which follows C's PLACE. The rings must halt with CHANNEL 2, the command's index and the burst address, STATUS.PHASE must stay, and after RESTART the completion must be BUS_ERROR with ENTRIES 0 and MOVES 2, as the placement model gives when it rolls the command back before D's PLACE. D must not be placed, every RETIRE of a new version must come before the first UNPIN write of an old one, and the order check must hold as in reencode_r28. Every listed rule must then have its version and entry count of before the command in the model, every rule its entries in one version with the phase bit don't-care, and keys of every rule answered as before the command."
   reencode_r29, "(R29) The list is a single-entry rule R and a 30-entry rule W, so that W's PLACE follows R's COMMIT. Once R's new entry is written, R's pinned old row is held in error as in scrub_races, and at the scrubber's read after the hold a second don't-care bit is inverted, so that R's COMMIT lands between that read and its correction. ``race_now`` of dnb_scrub_race_chk must be seen with R's COMMIT of its new version on that row, otherwise the attempt is repeated with twice the hold, at most four times. The scrubber must not write the row after the COMMIT before it has read it again, its first row read after the COMMIT must be of that row, and the row must then hold again what it held before the first upset, within 128,000 cycles (2 ms) of that upset and before step 6 retires it. Only corrected ARRAY records of the held rows may be logged, and every rule must end in one version, unpinned."

The runs of ``make test-one TEST=NAME`` (seed 1) and ``make test-long
TEST=NAME`` (seed 2) gave the results below.

.. csv-table::
   :header: Test, Seed, Result
   :widths: 18, 8, 74

   reencode_r28, 1, "Passed. Holes at 32, 72 and 104, a' at row 72, b moved from row 125 to row 32 with MOVES 2, the first of 5 UNPIN writes 24 cycles after the last RETIRE, 27 overlapping pairs checked during the REENCODE, 10 rewrites of VALID rows (5 pins and 5 unpins) checked by dnb_rules_chk, 1,848 keys with no mismatch"
   reencode_r28, 2, "Passed. Holes at 11, 55 and 110, a' at row 55, b moved from row 125 to row 11, otherwise as seed 1, 1,848 keys with no mismatch"
   reencode_r28_rollback, 1, "Passed. The case of seed 1 above, BUS_ERROR with MOVES 2, the first of 4 UNPIN writes 24 cycles after the last RETIRE, 27 overlapping pairs checked, 8 rewrites of VALID rows checked by dnb_rules_chk, 1,592 keys with no mismatch"
   reencode_r28_rollback, 2, "Passed. The case of seed 2 above, otherwise as seed 1"
   reencode_r29, 1, "Passed. The first attempt missed: R's COMMIT came 15 cycles after the release and was not counted as a race. In the second, with a hold of 1,200 cycles, the COMMIT came 7 cycles after the release, the row was read again first and repaired 17 cycles after the COMMIT and 1,240 cycles after the first upset"
   reencode_r29, 2, "Passed. The first attempt raced, and the row was repaired 17 cycles after the COMMIT and 640 cycles after the first upset"

To show that the order check sees the case, each R28 test was run on seed 1
in a copy of the tree whose testbench unpinned a' (reencode_r28) or b
(reencode_r28_rollback) in the move watch's row copy on the edge after C's
COMMIT, as a block that unpinned too early would. Both runs failed with the
two rows reported out of precedence order. The RTL was not changed, and no
copy of the block whose scrubber waits for the next pass after a cancelled
correction was run against reencode_r29.

3 Cover Points
==============

Each cover point of the test plan is a cover property in a bound checker
(``dv/checkers/dnb_cover.sv`` and ``dnb_top_chk``), listed with its status in
``dv/coverage/cover_points.txt``. ``make coverage`` counts each property in
the open simulator and names the runs that hit it. A required point that no
passing run hits fails the target. A planned point waits for its test and is
only listed.

The corner cases of the requirements are listed below with their cover
points and the tests written to reach them.

.. csv-table::
   :header: Corner case, Cover point, Test
   :widths: 30, 30, 40

   Move chain that crosses a bank boundary, "A move chain of one command with source and destination in different banks, all entries searchable throughout (c_move_across_banks)", "move_chain_bank"
   Two-range rule whose expansion of 900 entries exceeds the free space, "INSERT rejected with TABLE_FULL, with no lookup changed (c_table_full_900)", table_full
   Delete that lands on a row under scrub correction, "RETIRE of a rule in the slots between the scrub read of one of its rows and the correction write, which must be dropped (c_retire_under_correction)", "scrub_races, which requires the count of such RETIREs to be nonzero"
   Phase flip with the pipeline full, "The cycle in which STATUS.PHASE changes has a key in each stage that does not hold the maintenance bubble (c_flip_pipeline_full)", "flip_traffic, and reencode_flip_full for the flip of a REENCODE"
   Mask upset that turns an entry all don't-care, "An entry with one cared bit loses it and then wins a lookup, which must be flagged, and the entry is repaired (c_all_dont_care_wins_flagged)", "upsets for the flag, scrub_rows for the flag and the repair"

The cover points of this release's own features are listed below.

.. csv-table::
   :header: Cover point, Test

   "A command register write held during the sweep and executed at its end", sweep_access
   "A key accepted in the first cycle after the sweep (c_key_after_init)", "sweep_access, reset_mid"
   "Reset asserted while an APB command waits for its slot", cover_reset_wait
   "A winning entry in each of the eight banks, and a pair winner in each bank pair", "rand_ipv4, formats, and cover_pair0 for the pair of banks 0 and 1"
   "A direct row write in the slot while keys that match the row are in flight", direct
   "A double-bit action error on a winning lookup", upsets
   "A result inside a command's window that shows the new table (new_answers)", "rules_random"
   "A command whose MOVE operations are seen on ms_ta_op (moves_probed)", move_limit
   "Each MALFORMED reason of the command checks", cmd_checks
   "Each MALFORMED reason of the REENCODE checks", reencode_malformed
   "A REENCODE list changed between its two reads (c_list_changed)", reencode_list_changed
   "A completion written into a wrapped ring with the phase tag toggled", ring_wrap
   "RING_STATUS.CPL_WAIT set by an unconsumed completion ring", ring_wrap
   "An error response on a fetch and on a completion write", ring_errors

Each cover point is written as a cover property in a bound checker, or as a
count that its test prints and requires to be nonzero.

4 Planned Tests
===============

The two tests that earlier releases planned for the scrubber and the engine
are now written. They are listed below with the section that describes them.

.. csv-table::
   :header: Test, Units, State

   broadcast_slot, "Engine, scrubber", "Written, section 2.4"
   scrub_races, "Scrubber, engine, counters", "Written, section 2.4"

The formal proofs of the invariants and what they leave out are given in
section 6.

5 Regression
============

5.1 Simulators
--------------

``make test`` runs the unit testbenches and the tests of section 2 in the
main simulator, which builds every top-level test into one testbench. The
same testbench also runs in the open simulator, which measures line and
branch coverage. That simulator inlines the test tasks into one coroutine,
and the front end of a build of every test had not finished after 11
minutes of processor time, so a build of the open simulator takes only the
tests that it runs.

The tests of each file under ``dv/tests`` form a group, dispatched in
``dnb_tests.svh`` under the define ``DNB_TESTS_<FILE>``. A coverage build
defines ``DNB_TEST_BUILD`` and the groups it runs. The open simulator drops
test tasks that no dispatch line calls, so each build compiles the helper
tasks of every file but only its own tests. The main simulator defines no
group and compiles every test. A new test file joins in ``dnb_tests.svh``
with its include, its define in the list of all groups and its own dispatch
block, and the coverage script finds it there.

5.2 Coverage builds and runs
----------------------------

``make coverage`` builds the top-level testbench once, with the test groups
of the runs of ``COV_RUNS``, and builds the unit testbenches of
``COV_UNITS``. It then runs every selected top-level run and each unit
testbench once, merges the data of the passing runs and reports the figures.
Its variables are listed below.

.. csv-table::
   :header: Variable, Default, Use
   :widths: 18, 22, 60

   COV_RUNS, ``dv/coverage/runs.txt``, "Top-level runs, each given as a test, a seed and plusargs that replace those of ``tests.list``. Empty for every run of ``tests.list``"
   COV_UNITS, "ring rtab", "Unit testbenches built and run"
   COV_BUILDS, 1, "Top-level builds that share the groups of the runs"
   COV_JOBS, all cores, "Cores held by the builds and runs together"
   COV_BUILD_JOBS, 2, "Build steps at once"
   VL_JOBS, 2, "Compiler processes of a top-level build"
   VL_TOP_OPT, -O1, "Optimization of the fast C++ of a top-level build"
   VL_GROUPS, 4, "Files of the C++ of a unit testbench"
   COV_BUILD_MEM, 0, "Free memory in GB that each build step waits for"
   COV_TIMEOUT, 1800, "Wall-clock limit of a run in seconds"

A build runs in two steps, so that the memory of the front end is freed
before the C++ compiler starts. The front end holds one core, the compiler
holds ``VL_JOBS`` cores for the top-level build and one for a unit
testbench, and a run holds one core. ``COV_LOCK`` names a lock file that is
held while a top-level build runs, so that it does not overlap another job
of the host that needs several gigabytes.

The C++ of the top-level build is compiled file by file. Its fast files are
compiled at ``VL_TOP_OPT``, because a run of cover_reset_wait (seed 1) took
51 s of processor time at -O0 and 6.8 s at -O1, with the same coverage data.
The fast files that define coroutines hold the test tasks. They make up a
third of the fast C++ of the build and little of a run's time, so they are
compiled without optimization, as are the slow files. The unit testbenches
run for seconds, so their C++ is compiled at -O0 as ``VL_GROUPS`` files.

``dv/coverage/runs.txt`` holds the runs of section 5.4. Its plusargs cut
the key traffic of formats, range_coded, cover_pair0 and flip_traffic to
between 600 and 1,500 keys and the counter reads of counters_clear to 150,
and every check of these tests is kept. bank_order and ring_errors run on
both seeds of ``tests.list`` with its plusargs. They reach nothing that the
other runs miss, and they run because they once failed in this simulator's
builds (section 5.4). ``COV_RUNS=`` takes every run of
``tests.list`` except those that need a random start state, which is an
option of the main simulator only (random_init seeds 1 and 2, sweep_check
seed 3).

The unit testbenches that are not built are listed below with the reason.

.. csv-table::
   :header: Testbench, Reason
   :widths: 20, 80

   unit/sc, "Its full-size array pass had not ended after 25 minutes of processor time in the open simulator"
   unit/ue, "The front end had not finished it after 19 minutes of processor time and 2.3 GB (``dv/coverage/unit_builds.txt``)"
   "unit/expand, unit/pr, unit/rulechk, unit/secded, unit/ta", "They reached no line, branch or cover point that the other runs missed"
   "unit/errq, unit/hc, unit/rebacking, unit/srscrub", "The figures and the required cover points of section 5.4 are reached without them. Their builds and runs took 135 s of processor time"
   "unit/rs, unit/uesvc", "The same, and their builds took 505 s and 624 s of processor time when last measured"
   unit/rank, "Not yet run in a coverage build"

The engine's logic is reached through the top-level rule tests, and the
scrubber's through the top-level scrub tests.

Only the data of passing runs is merged. A run that fails as its row of
``dv/tests/known_issues.txt`` gives is reported with its reason and is not
merged (section 5.6). A top-level run goes on past a failed check, as in the
main simulator, because this simulator otherwise stops at the first one and
a listed run would never reach the closing line of the testbench. The
target fails on a failed build or run, on a test of ``tests.list`` that
no group dispatches, on an exclusion that matches no point, below 90% of the
lines or of the branches of ``rtl/``, and on a missed required cover point. A
figure below 90% or a missed cover point passes only while it is listed in
``dv/coverage/known_misses.txt`` with its reason, and a figure only while it
stays at or above the listed one. The last line of the report gives both
figures and names every listed miss.

``scripts/coverage/unique.py`` reads the list of runs and data files that
the target writes (``data.txt`` in its build directory) and gives, for each
run, the lines, branches and cover points that no other run reached. A run
with none adds nothing to the figures.

``make test-vl`` runs every run of ``tests.list`` in ``TEST_VL_BUILDS``
builds (four by default) of every group, without the figures, and
``make test-vl TEST=name`` runs one test. It reuses the builds of its last
run that were made by the same command.

The figures count the RTL files of ``rtl/dnb_acl.f`` only. Points are merged
over instances, parameter sets and benches by file, line and kind, and a
line counts as covered when every point on it was reached. Branches are the
arms of if, case and conditional operators in procedural code.

5.3 Exclusions
--------------

Lines and branches that no test can reach, or that are not the design's,
are listed with their reasons in ``dv/coverage/exclusions.txt``. They are
given below. The state machines are reset to a named state and assign only
named states, so the default arm of their case statement is reached only by
a code that names no state.

.. csv-table::
   :header: File, Lines, Reason

   dnb_secded_dec.v, 20 to 36, "Constant function of the position map, evaluated at elaboration only"
   dnb_secded_enc.v, 17 to 31, "Constant function of the check masks, evaluated at elaboration only"
   dnb_rs_list.v, 300 to 318, "Constant function of the CRC taps, evaluated at elaboration only"
   dnb_ue_control.v, 660 to 661, "Default arm of the case on the placement status, whose four 2-bit values are all named arms"
   dnb_ue_control.v, 778 to 779, "Default arm of the state machine (nine unused 5-bit codes)"
   dnb_ue_place.v, 767 to 768, "Default arm of the state machine (seven unused 4-bit codes)"
   dnb_ue_pin.v, 395 to 396, "Default arm of the state machine (seven unused 4-bit codes)"
   dnb_rs_place.v, 719 to 720, "Default arm of the state machine (eleven unused 5-bit codes)"
   dnb_rs_finish.v, 328 to 329, "Default arm of the state machine (four unused 4-bit codes)"

The exclusions name lines, so they must be checked again whenever one of
these files changes. An exclusion that no longer matches a point fails the
target, but one that has moved onto other code does not.

5.4 Coverage results
--------------------

The figures below were measured by ``make coverage`` with ``COV_JOBS=2
VL_JOBS=2 COV_BUILD_JOBS=1 COV_BUILD_MEM=7``, on two jobs of a host shared
with other work, on the tree of this release. The target built the
top-level testbench with 12 test groups and the unit testbenches ring and
rtab, and ran them with the 25 top-level runs of ``dv/coverage/runs.txt``.
Every run passed. It took 1,492 s of wall time, of which the top-level
build took 1,014 s. The processor time of each step is given below.

.. csv-table::
   :header: Step, Processor time, Peak memory
   :widths: 50, 25, 25

   "Front end of the top-level build (12 test groups)", "538 s", "1.5 GB"
   "C++ of the top-level build, two compiler processes", "941 s", "6.3 GB"
   "Builds of unit/ring and unit/rtab", "85 s", "0.3 GB"
   "25 top-level runs and the runs of unit/ring and unit/rtab", "846 s", "0.1 GB each"
   "Total", "2,411 s", ""

The peak memory of all jobs together was 6.6 GB. The largest compiler
process compiles the file that holds the test coroutines, at -O0. The data
of these runs gives the figures below. The files below 90% of lines or of
branches are listed as well.

.. csv-table::
   :header: File, Lines, Branches

   dnb_sc_scrub.v, "138 of 193 (71.5%)", "47 of 68 (69.1%)"
   dnb_sc_scrub_faults.v, "38 of 54 (70.4%)", "11 of 14 (78.6%)"
   dnb_sc_scrub_decide.v, "5 of 7 (71.4%)", "3 of 6 (50.0%)"
   dnb_sc_mirror.v, "14 of 16 (87.5%)", "14 of 16 (87.5%)"
   dnb_re_backing.v, "89 of 104 (85.6%)", "29 of 34 (85.3%)"
   dnb_rs_place.v, "188 of 243 (77.4%)", "41 of 48 (85.4%)"
   dnb_rs_check.v, "9 of 11 (81.8%)", "no branch"
   dnb_rs_finish.v, "98 of 108 (90.7%)", "27 of 32 (84.4%)"
   dnb_ue_pin.v, "84 of 104 (80.8%)", "24 of 36 (66.7%)"
   dnb_ue_place.v, "223 of 267 (83.5%)", "74 of 82 (90.2%)"
   dnb_ue_control.v, "258 of 297 (86.9%)", "61 of 76 (80.3%)"
   dnb_ue_sets.v, "39 of 44 (88.6%)", "3 of 6 (50.0%)"
   Total of ``rtl/``, "3,638 of 3,924 (92.7%)", "1,265 of 1,354 (93.4%)"

Every required cover point of the test plan was hit, and 125 of the 174
other cover points of the checkers. The scrubber's rare paths and the
engine's placement faults stay uncovered, as the unit testbenches sc, rs
and uesvc that reach them are not built (section 5.2).

In an earlier measurement, on a tree whose RTL gave 3,887 lines and 1,342
branches, the four unit testbenches errq, hc, rebacking and srscrub took
106 s in their builds and 29 s in their runs, and raised the totals to
3,630 lines (93.4%) and 1,261 branches (94.0%). They have not been run in
a coverage build of this tree.

The runs were chosen from the 26 of the earlier list, all measured on a
build of the same command. ``scripts/coverage/unique.py`` gave for each run what no other
run reached, and the merged figures were checked again without the runs
left out. The runs kept and the required cover points that need them are
listed below, with the processor time of each in the measurement above.

.. csv-table::
   :header: Run, Processor time, Needed for
   :widths: 28, 14, 58

   reencode_list_changed, 132 s, "c_list_changed"
   counters_clear seed 2, 84 s, "c_clear_meets_count"
   reencode_axi_error, 68 s, "c_fetch_error, c_cpl_write_error"
   errq, 78 s, "c_errq_drop"
   scrub_races, 61 s, "c_retire_under_correction and the other scrub races"
   upsets, 49 s, "c_all_dont_care_wins_flagged"
   table_full, 27 s, "c_table_full_900"
   direct, 34 s, "c_direct_write_in_flight"
   range_coded, 29 s, "c_win_pair3"
   cover_pair0, 25 s, "c_win_pair0"
   formats, 22 s, "c_win_pair1, which bank_order now reaches as well"
   sweep_access, 22 s, "c_write_held_in_sweep"
   ring_wrap, 13 s, "c_cpl_wait, c_win_bank7"
   review_r3, 14 s, "Lines of the engine's read check"
   move_limit, 29 s, "Lines of the move limit"
   cmd_checks, 6 s, "The ten MALFORMED reasons"
   cover_reset_wait, 9 s, "c_reset_while_waiting"
   review_r6, 4 s, "Lines of the re-encode checks"
   "regs, move_chain_bank, flip_traffic", "11 s, 22 s, 14 s", "Nothing that the others miss. They keep their test groups in the build"
   "bank_order seeds 1 and 2", "34 s, 35 s", "Nothing that the others miss. They run because they once failed in this build"
   "ring_errors seeds 1 and 2", "9 s, 10 s", "The same"

The runs left out reached no point that the runs above missed (rand_ipv4,
reset_mid), or lines and branches that the figures do not need (upsets_more
seed 2 with 21 lines and 6 branches, scrub_rows with 17 lines and 8
branches, 147 s together in the first measurement). With them and the six
unit testbenches the figures were 94.4% of lines and 95.0% of branches on
the earlier tree.

bank_order and ring_errors once failed in a build of this simulator,
because their cases followed random draws, which differ between builds of
other test groups and from the main simulator's. ring_errors seeds 1 and 2
ended a rule posted before the errors in NO_SLOT where the test requires
OK, and on bank_order seed 1 egress bank 5 won no key. Both tests were then
changed to build their cases on every seed (section 2). On this tree
``make test-vl TEST=bank_order`` and ``make test-vl TEST=ring_errors``, with
the job counts given above, passed both seeds of each. That target builds
four shares of the test groups and makes only the shares that a run needs.
bank_order ran in the build of the groups COVER, RACES, RACES2,
STRESS and UPDATE2 (33 s and 31 s of processor time) and ring_errors in
that of COUNTERS, DIRECTED, NETLIST, REENCODE_ERR, RING and TOP (7 s and
9 s). Both seeds of each passed again in the single build of ``make
coverage`` above. In each of these runs the first draw of bank_order gave
eight keys to every IPv4 and egress bank, and all seven INSERT commands of
ring_errors ended OK, equal to the placement model.

The CI runs of section 5.5 were made before these four runs joined the
target, and CI has not been run since.

5.5 Continuous integration
--------------------------

CI runs ``.ci/run``, which installs the Debian packages it uses, checks that
every tool is on PATH and starts every step at once: ``make lint``, ``make
elab``, ``make test``, ``make coverage``, ``make formal`` and ``make
mutants``. Each step takes half of the cores for its jobs, so that on two
cores the tests, the coverage runs, the proofs and the mutants each hold one
job and no proof is squeezed to a fraction of a core. The wall-clock limits
are set for a two-core host (30 minutes a top-level run, 110 minutes for the
suite, an hour a proof and an hour a coverage build or run), and a run that
reaches its limit still fails its step. Each step's log is printed when it
ends, with its wall time and the CPU time of its processes. The run closes
with the wall time, the core count, the CPU time of all steps, an estimate
for two cores of half that CPU time, the coverage figures and the closing
line of the top-level suite. It exits non-zero if any step failed.

``make test`` runs the unit benches and then the top-level runs of
``dv/tests/tests.list``, TEST_JOBS at a time in both cases, and prints the
CPU time of every run and the sum of the top-level runs. Each run builds and
simulates on one thread, because at the simulator's default threads a short
run (regs) took about 60% more CPU time for the same wall time. The build of
the top-level testbench costs 6 to 8 s of CPU time in every run, since the
simulator keeps nothing between runs. The list is kept longest first, so
that the runs on two cores end close together.

Several runs are shorter in CI than at their full length, or run on fewer
seeds. The full lengths and the further seeds stay in the list as
``#long`` rows, each with its reason, and run by name only with ``make
test-long`` (``TEST=NAME`` for one test). A figure taken from such a run
names that target. Where a test and seed stand on two rows, as
traffic_target seed 3 does among the ``#long`` rows, the run of the later
row has the row's line number in the name of its log. The main ones are given in the table below. Every test
of the list runs in CI on at least one seed.

.. csv-table::
   :header: Test, In make test, By name only (make test-long)

   traffic_target, "100 rounds on seeds 1 and 2", "500 rounds on seeds 1 to 3, and 100 rounds on seed 3"
   scrub_load, "Seed 1", "Seeds 2 to 4"
   counters_random, "Seed 1", "Seeds 2 to 4"
   rand_ipv4, "Seeds 1 and 2", "Seeds 3 and 4"
   delete_counters, "Seeds 1 and 2", "Seeds 3 and 4"
   reencode_flip_full, "Seeds 1 and 2", "Seeds 3 and 4"
   sweep_check, "Seeds 1 and 3", "Seed 2"
   "38 other tests, the six chain tests, reencode_r26, reencode_r26_shared and the three of section 2.9 among them", "Seed 1", "Seed 2"

Every run of CI builds and checks its whole scenario. traffic_target still
measures and checks lookups per second, inserts completed with OK per second
with the time of refused inserts included, the occupancy at the end of every
round, the NO_SLOT count and rate and the engine's slots per completed
insert. scrub_load keeps its 130,000 cycles of load, so the scrub pass
within 2 ms is measured at full load on seed 1, and the unit benches sc,
srscrub, rtab and hc time their passes as before.

``make coverage`` builds one top-level testbench with the test groups of its
runs, whose largest compiler process holds about 6.4 GB, so each step of a
build waits for 7 GB of available memory (section 5.2). ``make formal`` runs
each proof task and each simulation seed as one job, longest first, and
``make mutants`` proves the mutants claimed equivalent first and runs each
other mutant against its shortest killing run (section 8).

The CI runs of this release are listed below. Both ran in fresh clones with
an empty HOME, at the same time on one host of 8 cores, the first pinned to
two cores (``taskset -c 0,1``, so that ``nproc`` gives 2) and the second to
the other six. Both were made on the tree before the restart-while-paused
phase of ring_halt_two_cpl was added, which adds about 4 s of processor
time and which passed alone on the final tree, with ring_halt_reencode and
unit/ring. No 8-core run was made. Six cores give each step three jobs
where eight give four, so the time on 8 cores is expected to be shorter
than the 6-core figure, which is within the aim of half an hour.

.. csv-table::
   :header: Step, "2 cores, wall", "2 cores, CPU", "6 cores, wall", "6 cores, CPU"

   make lint, 800 s, 109 s, 439 s, 108 s
   make elab, 81 s, 12 s, 54 s, 12 s
   make test, "4,610 s", "3,677 s", "1,623 s", "3,387 s"
   make coverage, "2,008 s", "2,209 s", "1,238 s", "2,221 s"
   make formal, "3,963 s", "1,879 s", "1,622 s", "1,672 s"
   make mutants, "2,881 s", "1,187 s", "1,100 s", "1,226 s"
   .ci/run, "4,610 s", "9,073 s", "1,624 s", "8,626 s"

On both core counts every step passed. The top-level suite gave 112 passed
runs and the 2 runs of the listed known issues failed as listed
(reencode_random seed 5, place_fill seed 2). Coverage gave 92.7% of lines
and 93.5% of branches with every required cover point hit, and the mutants
68 killed, 6 proved equivalent and 2 waived of 76. Of the proofs on six
cores, place_count_short took 429 s of processor time, place_order_short
425 s, slot_bmc 291 s, decide_short 245 s, grant_prove 86 s, free_prove 85
s, count_prove 51 s and exec_prove 43 s. The whole run took 4,610 s (77
minutes) on two cores, within the 120 minutes that CI is allowed. The test step, with one job on
two cores, took the whole of that time and ended last, after the proofs
(3,963 s), the mutants (2,881 s) and the coverage step (2,008 s).

5.6 Known issues
----------------

Runs that fail for a known reason stay in ``tests.list`` and are listed in
``dv/tests/known_issues.txt``, one row each. A row names exactly one run of
``tests.list``, ``#long`` rows included, and gives the failure that the run
is expected to report. Its columns are listed below.

.. csv-table::
   :header: Column, Content
   :widths: 18, 82

   test, "Test name as in ``tests.list``"
   seed, "One seed"
   plusargs, "Plusargs words of the run's row, separated by commas, that must all be among the run's plusargs, or ``-`` for none. They are needed where a test and seed stand on more than one row"
   expected failure, "An extended regular expression between slashes (``\/`` for a slash) that every failure report of the run must contain. It names the test's own check messages and the completion status, and leaves the figures of the draw as ``[0-9]+``"
   reason, "The cause of the failure and how it was found, to the end of the line"

A failure report is a line of the log that matches ``SIM_FAILURE`` of the
tool include, that is, the simulator's report of a failed check, a failed
assertion or a fatal error. In the coverage runs it is a ``%Error`` or
``%Fatal`` line of the open simulator. A failed run counts as its known
issue only if all of the following hold:

* The run ended with exit code 0 or 1. The wall-clock limit (124), a kill
  and a crash of the simulator therefore never match.
* The log holds the closing line of the testbench, ``TEST FAILED: NAME (N
  errors)``. The cycle watchdog ends a run without it.
* The log holds at least one failure report, and every failure report
  contains the expected failure.

A listed run that fails in any other way fails the suite. Its line gives the
row and the reason for the mismatch, followed by up to five failure reports
that are not the expected failure. A listed run that passes is printed as
``listed but passed: NAME seed N — correct dv/tests/known_issues.txt`` and
is counted as failed, so the suite fails until the row is removed. This is
chosen because a test that has passed must keep passing, and a row left in
the list would let the same failure come back unnoticed. Above the closing
line ``N passed, N failed``, the summary gives ``known issues: N runs failed
as listed`` and ``listed but passed: N runs, counted as failed``. A row that
cannot be read, or that names no run or more than one run of ``tests.list``,
fails the suite before any run starts. ``make coverage`` and ``make
test-vl`` judge their top-level runs by the same rules.

The listed runs are given below.

.. csv-table::
   :header: Test, Seed, Plusargs, Expected failure
   :widths: 16, 6, 16, 62

   reencode_random, 5, +OCCUPANCY=85, "Each REENCODE at 85% occupancy ends in NO_SLOT (status 3), and fewer than half of the REENCODE commands complete with OK"
   place_fill, 2, ``-``, "In reverse order, in one bank and in eight banks, the placement model and the block first refuse a rule with NO_SLOT (status 3) where TABLE_FULL is required"

The reencode_random run on seed 5 also fails the checks that some field
changed between CODED and RANGE and that some CODED field took another code.
With every REENCODE refused these checks find nothing to check, which is a
fault of the test and not part of the known issue. They are left out of the
expected failure, so the run fails the suite until the test builds those
cases on that seed. On the final tree the suite run by name
(``dv/run_tests.sh reencode_random``) passed seeds 1 to 4 and failed seed 5
on these two reports. ``make test-one TEST=place_fill`` passed seed 1 and
counted seed 2 as its known issue. That target itself fails, because it
requires every run of the test to pass.

6 Formal Proofs
===============

6.1 Harnesses
-------------

The table invariants are checked with SymbiYosys at 8 entries (two banks of
four rows) and 8-bit fields. Two environments under ``formal/`` serve the
tasks. ``dnb_fv_env`` holds the whole update engine with its scheduler and
stores, with the engine's small key layout of 48 bits per bank and 8-bit
port fields. ``dnb_fv_place_env`` holds the placement unit and the array
alone, with 8-bit keys in each half of a row pair, under a driver that
stands for the engine. Both environments compute the table invariants in
one checker module, ``dnb_fv_check``, from the array's rows, the shadow
words, the binding and each rule's state (the rule table words in
``dnb_fv_env``, the driver's ledger in ``dnb_fv_place_env``). Every harness
states its properties twice, as immediate assertions for the prover and as
concurrent assertions for the simulator. ``make formal`` runs the tasks of
``formal/dnb_fv.sby`` named in ``FORMAL_TASKS`` and the simulation seeds of
section 6.6, each on a core of its own, ``FORMAL_JOBS`` at once (the core
count by default). The tasks start longest first, and the shorter tasks and
the seeds fill the other cores. It fails on any task that does not end in
PASS, so a time-out, an undecided induction or a bound not reached fails it.

The array rows are clocked through clock gates, so the prover runs with
its clock model (``multiclock on``). Each prover step is half a clock
period, clk toggles on every step, and the task depths in
``formal/dnb_fv.sby`` are twice the cycle counts given below. The harnesses
change the stimulus only with the rising edge, as a register would. Under
``FORMAL`` the clock gate wrapper takes its enable at the falling edge
instead of through an open latch, which would close a loop from the gated
registers through their own enable. With inputs that change only at the
rising edge, both give the same gated clock.

The parts of the two environments are listed below.

.. csv-table::
   :header: Part, dnb_fv_env, dnb_fv_place_env
   :widths: 22, 39, 39

   "Update engine", "RTL with placement, expander and free counts", "Placement unit only (``dnb_ue_place``), driven by the command driver of section 6.2"
   Ternary array, "RTL, no lookups", "RTL, no lookups"
   Maintenance scheduler, "RTL, the engine is the only requester", "Slot model of section 6.2"
   Shadow rule store, "RTL with 8 words in the induction tasks. In dnb_fv_table a model of its engine port: ack in the request cycle, read data two cycles later, no check bits", "Model of its engine port: ack in any cycle that the stimulus picks, read data two cycles after the ack, no check bits"
   Rule table, "Model of the engine port of dnb_ue_rtab: ack in the access cycle or one cycle later, read data two cycles after the ack, four words, no check bits", "The driver's ledger of each rule (in use, live version, profile, priority, entry count)"
   Action store, "Engine write acknowledged in the bubble's S7 cycle", Absent
   Hit counters, "Clear acknowledged within 16 cycles of its request", Absent
   Code table read, "Free inputs in every cycle", Absent
   "Scrubber, host, ring unit, re-encode sequencer", "Absent. No error is injected and sc_ue_hard_fault is low", "Absent. No error is injected and sc_ue_hard_fault is low"

The rule table is modelled because ``dnb_ue_rtab`` has 1,024 words and a
1,024-cycle sweep with no size parameter.

In ``dnb_fv_env`` the prover picks a free stimulus vector in every cycle,
which the environment turns into a command record and handshake delays.
Commands are INSERT, DELETE, MODIFY or REENCODE (refused as MALFORMED) with
any profile code, rule IDs 0 to 3, priorities 0 to 3, any 8-bit bounds, any
of the four field modes, layer and code values 0 to 3, and value and mask
bits in three key bits of each half, the other bits zero. The bank binding
is chosen once after reset among the legal bindings. The ring side takes a
completion whenever the stimulus says so.

The invariants are also proved by parts, in two more harnesses whose tasks
are in ``formal/dnb_fv_parts.sby`` and run in ``make formal`` when named in
``FORMAL_PARTS``. ``dnb_fv_decide`` holds the placement unit alone, with the
array and the shadow store replaced by a table model whose rows the
operations of the slot model of section 6.2 change as the array changes
them. The placement's row vectors, overlap results and shadow words are
formed from that table, and the harness computes the window of every entry
that is written or moved from the same table. ``dnb_fv_exec`` holds the
scheduler and the array, and a command driver stands for the engine with
the placement decision cut. Its requests are free, apart from what the
decision proof guarantees of the placement's port. The parts of the two
harnesses are listed below.

.. csv-table::
   :header: Part, dnb_fv_decide, dnb_fv_exec
   :widths: 22, 39, 39

   Placement, "RTL (``dnb_ue_place`` and the units it instantiates), driven by a command driver", "Cut. The driver issues its requests"
   Command driver, "Any rule ID 0 to 3, priority 0 to 3, version and profile with a bank, then placements and COMMIT, SWAP or RETIRE broadcasts of that rule in any order and number. A command ends only when no row is PENDING", "INSERT, DELETE and MODIFY as the engine sequences them, with up to four entries, searches, moves and a refusal in any order, and the driver's ledger of each rule"
   Ternary array, "Table model: state, three key bits of each half, priority, rule ID and version of each row", "RTL, no lookups"
   Maintenance scheduler, "Slot model of section 6.2", "RTL with its sweep, the engine the only requester"
   Shadow store, "The table model's words, read data two cycles after an ack in any cycle. The placement's shadow writes are dropped", Absent
   Start, "Any table that meets the order and pair conditions of section 6.3, with no PENDING row, in the proof. Reset in the simulation", Reset and the sweep
   "Scrubber, host, errors", "Absent. No error is injected", "Absent. No error is injected"

6.2 Placement harness
---------------------

The driver of ``dnb_fv_place_env`` takes a command from the stimulus when it
is idle and drives the placement unit as the engine does. It pulses
``pl_clear`` when it takes the command, starts the command's scale in the
next cycle with ``pl_scale_start`` (the profile's banks, the rule's entry
count and the profile's free positions), places the rule's entries one at a
time with ``pl_place`` from the cycle after that, and ends with one
broadcast: COMMIT for an INSERT, SWAP for a MODIFY, and RETIRE of the new
version when a placement ends in NO_SLOT. A DELETE is one RETIRE of the
live version. Each INSERT and MODIFY takes the version opposite to the rule's last one. The commands that the
driver takes are listed below.

.. csv-table::
   :header: Field, Values
   :widths: 30, 70

   Command, "INSERT of a rule not in use, MODIFY or DELETE of a rule in use"
   Rule ID, 0 to 3
   Priority, "0 to 3, new with each INSERT and MODIFY"
   Profile, "Any profile with a bank, fixed for a rule until it is deleted"
   Entries, "1 to 4, each with any value and mask of 8 bits (16 bits for an IPv6 pair, whose high half goes to the odd bank)"
   Refused, "As the engine refuses them: an unknown rule, a rule in use for INSERT, a profile without a bank, and fewer free positions than entries (TABLE_FULL). A refused command is not started"

The driver waits any number of cycles, zero included, before each placement
and broadcast, as the engine's own steps take a varying number of cycles
between them. The bank binding is taken once after reset and may be any
legal binding.

The slot model grants the placement's request in any cycle that the
stimulus picks, the cycle of the request included. The operation reaches the
array from a register one cycle after the grant and the response follows
one cycle later, which is the timing of the scheduler. The scheduler grants
only in the grant slot of each frame and may give a slot to the scrubber or
the host first, so every sequence of grants that it makes is one that the
model can make, and a property that holds with the model holds with the
scheduler. The model lets a command run at the pace of the placement alone,
so in simulation the shortest command that moves an entry ends 47 cycles
after its hand-off, against 64 cycles with the scheduler in the engine
harness (section 6.6).

In the proof tasks the rank unit's scale is cut (``SCALE_CUT``). The
script makes the divider's ready flag (``u_rank.ready_q``) and the product
of the rank multiply (``u_rank.product``) free inputs, and stops with an
error if either name is missing. The product is still registered in the
cycle that loads a target, so the target of each new entry is any position
of the profile, clamped to the last one by the RTL, and it is held until
the next load, as in the RTL. The flag is low after reset and in the two
cycles after a scale start. It may rise in any later cycle once a division
has begun, and it then stays high until the next scale start. Every trace
of the RTL, with its divider or with a longer pipeline, is therefore a
trace of the cut model, so a safety property that holds in the cut model
holds in the RTL. A
failure in the cut model could be one that the RTL cannot show, and it
would have to be replayed on the RTL before it counts. The cut takes the
divider's 20 cycles (at 8 entries) and the multiply out of every command.
The simulation runs the RTL uncut and checks the flag's rule on it
(``a_scale_rule``).

The harness rests on the assumptions below.

.. csv-table::
   :header: Assumption, Reason, Where it is checked
   :widths: 36, 34, 30

   "The start table meets the table invariant (section 6.3)", "A bounded run from any legal table covers the commands after every table that earlier commands can leave", "From reset by the simulation of section 6.6"
   "The shadow store returns read data two cycles after it acknowledges an engine request", "The store's engine port has this latency. The ack may come in any cycle, because the store gives a cycle to its background scrub now and then", "The engine reads the RTL store through the same port in the engine harness's induction tasks and in the top-level tests"
   "No row has an upset, and no hard fault is reported", "Errors and their repair are outside these tasks", "Top-level error tests"
   "The driver issues commands as listed above", "It stands for the engine's command sequence", "The engine harness of section 6.6 and the top-level tests with ``dnb_rules_chk``"
   "The scale's ready flag follows the rule above, and the target is any position of the profile (proof tasks only)", "Over-approximation of the rank unit, which takes the divider and the multiply out of the proof", "By ``a_scale_rule`` on the uncut rank unit in the simulation of section 6.6. A copy of ``dnb_ue_rank`` that raises the flag in the cycle after a division begins fails it (seed 1)"

6.3 Start from any legal table
------------------------------

The table tasks (``dnb_fv_table`` and ``dnb_fv_place_table``) do not start
from an empty table. The array is never reset and no sweep reaches it, and
the rows, the shadow words and the rule table words (the ledger in the
placement harness) keep the values that the prover picks until the first
command is taken. Everything else is reset in the first cycle. The harness
assumes that the start table meets every condition below, so a bounded run
covers the commands that follow any table that earlier commands can leave,
and not only the first command after the sweep. slot_bmc uses the engine
harness from reset (FROM_RESET).

The start table must meet the conditions below, which must hold again
between commands.

.. csv-table::
   :header: Condition, Check
   :widths: 70, 30

   "Overlapping VALID entries of different rules in one profile sit in precedence order", order_ok
   "A rule in use holds exactly its entry count of VALID rows in its live version and no other row, and a rule not in use holds no row", count_ok
   "Every row of a bound bank is FREE or owned by a rule of the bank's profile, every row of an unbound bank is FREE, and the odd row of an IPv6 pair has the state, rule ID, version and priority of its even row. In the placement harness an owned row also has its rule's priority, and the ledger gives a rule in use at least one entry and a rule not in use none", "partition_ok (with ledger_ok, count_all_ok in the placement harness)"
   "Every row that is not FREE has a shadow word equal to its contents, rule ID, priority and version", shadow_ok
   "No row has a parity error, an illegal state or poison", health_ok

Non-reset registers of the engine and placement start free as well. The
engine harness also assumes facts that hold by construction and narrow no
trace of the design: a check whose inputs did not change since the last
cycle gives the same result, and in the order task the order held in the
last cycle, which is either the start assumption or the check that passed
there. Without them the solver spent minutes proving two copies of a check
equal.

The placement harness instead checks the order in the form below. The
result of a pair of entries depends only on the two entries (both rows of
each for IPv6) and on the binding, which is fixed. The order therefore holds
in every cycle if it holds at the start and if, in every later cycle, every
pair with a row that changed since the cycle before is in order
(order_changed_ok). The table between commands is checked in the first
cycle after each command (``settled``), because no operation reaches the
array while the driver is idle.

6.4 Properties and results
--------------------------

The properties, their tasks and their results are listed below. Each task
was run alone with the command that ``make formal`` uses, and the target was
not run as a whole. A k-induction proof holds for every reachable state. A
bounded proof holds for every stimulus up to its depth in cycles from its
start and says nothing beyond it. Times are the processor times that
SymbiYosys reports (ABC's own count for the engine's table tasks). The runs
shared a machine whose load average was about 50 on 8 cores, so their wall
times were about three times longer. The figures marked alone were taken on
this release, each task run alone with the same command on a host at a load
average of 5 to 39, with the peak resident memory of its largest process
where it was recorded.

.. csv-table::
   :header: Property, Task, Mode, Result
   :widths: 44, 16, 16, 24

   "Overlapping VALID entries in precedence order, every pair with a changed row in every cycle after the first command is taken (f_order)", place_order_short, "Bounded, 16 cycles, from any legal table, scale cut", "Passed in .ci/run, 788 s (2,139 s of wall time beside the tests). Alone, 463 s (2,095 s of wall time at a load average of about 35). In make formal"
   "Rule counts, ownership, ledger, shadow words and row health after every command, every WRITE or MOVE on FREE rows from a VALID source, and no completion other than OK and NO_SLOT (f_count, f_shadow, f_health, f_slot, f_status)", place_count_short, "Bounded, 16 cycles, from any legal table, scale cut", "Passed in .ci/run, 781 s (2,139 s of wall time beside the tests). Alone, 524 s (3,000 s of wall time at a load average of about 35). In make formal"
   "As place_order_short", place_order_mid, "Bounded, 20 cycles, from any legal table, scale cut", "Passed, 1,883 s (2,060 s of wall time). By name"
   "As place_count_short", place_count_mid, "Bounded, 20 cycles, from any legal table, scale cut", "Passed, 1,684 s (1,844 s of wall time). By name"
   "As place_order_short", place_order, "Bounded, 70 cycles, from any legal table, scale cut", "Not proved. Cycles 0 to 19 passed in place_order_mid, which checks the same model. Not run to its depth. Not in make formal"
   "As place_count_short", place_count, "Bounded, 70 cycles, from any legal table, scale cut", "Not proved. Cycles 0 to 19 passed in place_count_mid, which checks the same model. Not run to its depth. Not in make formal"
   "Completed commands from any legal table (c_one_ok, c_one_placed, c_two_placed, c_one_moved, c_two_moved) and the first MOVE at the array (c_move)", place_reach, "Cover, depth 80, from any legal table, scale cut", "All reached, 1,102 s: c_one_ok in cycle 8, c_one_placed in 19, c_move in 21, c_one_moved in 34, c_two_placed in 36 and c_two_moved in 66. Not in make formal"
   "Overlapping VALID entries in precedence order, in every cycle after the first command is taken (f_order)", table_order, "Bounded, depth 120, from any legal table", "Not proved. Cycles 0 to 13 passed in 400 s, and the run was stopped by a time-out of 700 s of wall time in cycle 14. Run before the merge of the registered overlap key and the carry-save rank product. Not in make formal"
   "Rule counts, partition, shadow words and row health in every idle cycle after the first command, and every engine WRITE or MOVE lands on FREE rows from a VALID source (f_count, f_partition, f_shadow, f_health, f_slot)", table_count, "Bounded, depth 120, from any legal table", "Not proved. Cycles 0 to 15 passed in 493 s, and the run was stopped by a time-out of 700 s of wall time in cycle 16. Run before the merge of the registered overlap key and the carry-save rank product. Not in make formal"
   "Every engine WRITE or MOVE lands on FREE rows from a VALID source (f_slot)", slot_bmc, "Bounded, 60 cycles, from reset", "Passed, 466 s. Alone, 391 s (2,423 s of wall time at a load average of about 35, 0.76 GB). In make formal"
   "The engine's free counts equal the FREE rows of each profile two cycles earlier", free_prove, "k-induction, k = 12", "Proved, 150 s. Alone, 88 s (100 s of wall time, 0.42 GB). In make formal"
   "Every slot request of the engine is granted within 8 cycles", grant_prove, "k-induction, k = 12", "Proved, 128 s. Alone, 89 s (100 s of wall time, 0.42 GB). In make formal"
   "A command completes within 448 cycles of its hand-off", none, "Simulation only", "Not proved"
   "Every WRITE of the placement puts the command's rule ID, priority and version PENDING on a free position of the command's profile (both rows of a pair) strictly inside the entry's window, after every overlapping entry of another rule that precedes it and before every one that it precedes (f_write)", "decide_prove, decide_pair, decide_single", "PDR, from any legal table, scale cut", "Not proved. Undecided after 1,613 s (below). By name"
   "Every MOVE puts its entry on such a position for the moved entry, takes a VALID row that the placement read and then searched with that row's words, and carries those words (f_move)", "decide_prove, decide_pair, decide_single", "PDR, from any legal table, scale cut", "Not proved. Undecided after 1,613 s (below). By name"
   "f_write and f_move with the table's order and pairs assumed in every cycle", decide_window, "PDR, from any legal table, scale cut", "Not proved. Undecided after 34 minutes of wall time (below). By name"
   "f_write, f_move, f_order and f_rows", decide_short, "Bounded, 25 cycles, from any legal table, scale cut", "Passed, 314 s (471 s of wall time). In make formal"
   "The table model keeps overlapping entries of different rules in one profile in precedence order, and every pair whole (f_order, f_rows)", "decide_prove, decide_pair, decide_single", "PDR, from any legal table, scale cut", "Not proved. Undecided after 1,613 s (below). By name"
   "Each slot carries exactly the granted request. One cycle after it, a MOVE has written its destination VALID with its words and freed its source, a WRITE has written its destination with its state and words, COMMIT, SWAP and RETIRE have changed the state of rows of their rule ID only, as the operation gives for each version, and no other row has changed state or contents (f_exec_slot, f_exec_rows). Every broadcast carries the command's rule ID and version (f_exec_bcast)", exec_prove, "k-induction, k = 4 cycles, from reset, with the helper, sweep and count invariants", "Proved, 71 s (122 s of wall time). In make formal"
   "In every cycle each rule holds exactly its ledger count of VALID entries in its live version and profile and no other row, and the running command's rule one PENDING entry of its new version for each of its writes at the array (f_count). Between commands the FREE positions and the rules' entries add up to the positions of each profile (f_between)", count_prove, "k-induction, k = 4 cycles, from reset, with the helper and sweep invariants", "Proved, 79 s (157 s of wall time). In make formal"

The row clock gates of section 6.1 need the prover's clock model, in which
every step is half a period, so the depths in the task file are twice the
cycles given here. Under that model the 20-cycle placement tasks
(place_order_mid and place_count_mid), slot_bmc, free_prove and grant_prove
were run together by ``make formal``, the 20-cycle tasks under the names
that the 16-cycle tasks now hold and at their own depth, three at a time and a time-out of 2,400 s, on the tree before the late
candidate choice of the placement, and all passed. Their processor times are
given in the table, and the five simulation seeds gave the figures of
section 6.6. The 20-cycle tasks took about half an hour each, longer than
the 1,800 s that ``make formal`` gives a task in CI, so CI runs the same
properties for 16 cycles (place_order_short and place_count_short). That
depth covers every DELETE (complete in cycle 8) and the first 16 cycles of
every other command. The cover task, place_reach, and the table tasks of the
engine harness were not run under the clock model, so their figures are
those of the single-clock model before the gates.

The engines of the CI tasks were compared by running each candidate alone
on place_order_short, on a host shared with other work at a load average of
5 to 37 on 8 cores, so the times below are wall times of uneven load.
smtbmc with bitwuzla, the engine of the task file, passed at full depth in
463 s of processor time, and had reached step 6 after 19 s and step 19
after 2 minutes. Every other candidate was stopped once it was far behind:
abc bmc3 had reached frame 11 of 32 after 173 s, each frame taking about
twice the one before, smtbmc with yices was at step 6 after 206 s and with
boolector at step 6 after 148 s, and btormc took 64 to 162 s for each of
bounds 17 to 19. smtbmc with ``--stbv`` ended in an engine error. For
slot_bmc, smtbmc with bitwuzla was at step 7 of 120 after 280 s, where
abc bmc3 had reached frame 118 of 120 after about 15 minutes. The engines
are therefore unchanged.

Alone, the five CI tasks took 1,555 s of processor time and the five
simulation seeds about 7 s, so ``make formal`` needs about 1,560 s. On two
cores of its own (``FORMAL_JOBS=2``) the longest lane is place_order_short
then slot_bmc, about 850 s at the processor times above, and on one core
the tasks run one after the other in about 1,560 s. The target was not run
as a whole on this release.

The tasks at the depth of two commands with moves run
only when named (``make formal FORMAL_TASKS=place_order``). Each cycle in
which the placement searches, chains or moves costs the solver more than
the one before. With the scale cut and a single clock, the last of the 20
cycles of the order task took more than a third of its 522 s, so neither task would reach its
depth of 70 within the time that CI can give it. Before rank
placement the order task ran slower with yices, boolector, and ABC's bmc3
and pdr than with bitwuzla. With the scale cut, yices and ABC's bmc3 were
tried again on the order task in runs of a few minutes beside bitwuzla and
reached fewer cycles, so the bounded tasks keep bitwuzla and the cover task
yices.

The proofs by parts give the order invariant over every command, whatever
its length, by induction over the slots. The execution proof shows that a
row changes only in the cycle after a slot, and only as that slot's
operation gives, and that the operation is the one the engine's port was
granted. The decision proof shows, against the table as it stands in that
slot, that a WRITE lands on a free position of the profile after every
overlapping entry of another rule that precedes the new entry and before
every one that follows it, and that a MOVE lands on such a position for
the moved entry and frees the entry's own row in the same slot. Neither
step puts an overlapping pair of different rules out of order, and COMMIT,
SWAP and RETIRE change only the state of rows of the command's rule, which
the order does not depend on, since PENDING rows count in it. A legal table
therefore stays legal after every slot and so after every command. The
decision harness checks the conclusion directly as well (f_order), because
its table model executes the decided operations as the execution proof
shows the array does. The counting proof rests on the same two parts: with
every WRITE and MOVE of the placement on a free position and every MOVE
from a VALID entry of another rule, as the decision proof gives, each rule
keeps exactly its count and no row is lost or held twice.

The execution and counting tasks prove their properties by k-induction over
four cycles from reset, with the row clock gates under the prover's clock
model. The induction holds only with invariants that tie the driver, the
scheduler's slot pipeline and its sweep to the rows, and both tasks assert
and so prove them: one request at a time from request to response, a
request that has not reached the array still meeting the decision's
guarantees against the rows as they are, the driver's command consistent
with its ledger, every row healthy and every pair whole, the rows below the
sweep's count FREE, and the rule counts of f_count in every cycle. Both
tasks use bitwuzla. On an earlier version of the harness with fewer
invariants, yices had not finished the third step of the induction after 9
minutes of wall time, where bitwuzla gave the missing invariant's
counterexample in under 2 minutes. Their figures in the table are those of
one run of ``make formal FORMAL_TASKS=``, which ran the two side by side on
a machine whose load average was about 33 on 8 cores. The decision tasks
use ABC's PDR, which needs no hand-written invariants.

The unbounded decision proof was tried four times and did not finish. The
whole harness (decide_prove) was stopped undecided after 1,613 s of ABC's
processor time and 45 minutes of wall time, in the 105th frame of its last
pass, with one of its five assertions proved. The harness split by
binding, the IPv6 pair (decide_pair) and the bindings without it
(decide_single), was stopped undecided after 20 minutes of wall time each,
at 388 s and 496 s of ABC's time. These two attempts ran before the chain
rules were merged. On the tree with the chain rules decide_prove was
stopped undecided after 1,425 s of ABC's time and 40 minutes of wall
time, and decide_window after 34 minutes of wall time, whose longest pass
of ABC took 750 s. decide_window assumes the table's order and pairs in
every cycle and asserts f_write and f_move only. The assumption is sound
for those two,
because a WRITE or MOVE inside its window and on its profile keeps the
table legal, as every broadcast does, so the first WRITE or MOVE that fails
falls in a cycle whose table is still legal. CI runs the same properties
bounded instead (decide_short), for every WRITE and MOVE within 25 cycles
of any legal table, which takes in the first MOVE at the array in cycle 21.
The cover task decide_cover reaches that MOVE in cycle 21 and a second
move of one command in cycle 34 from a legal table, on the tree with the
chain rules.

6.5 Depth
---------

Two depths are used in the placement tasks. The cover task place_reach
gives the length of each kind of command with the scale cut, from any legal
table, as the cycle in which the driver is idle after it. A DELETE
completes in cycle 8 (c_one_ok) and an INSERT or MODIFY of one entry
without moves in cycle 19 (c_one_placed). The first MOVE reaches the array
in cycle 21 (c_move), and a command with a move completes in cycle 34 (c_one_moved). In that
trace the command is taken in cycle 2, its MOVE reaches the array in cycle
21, the write of its entry in cycle 28 and its COMMIT in cycle 31. Two
commands without moves complete in cycle 36 (c_two_placed). Two
commands with moves complete in cycle 66 (c_two_moved). In that trace an
INSERT is taken in cycle 2 and a MODIFY in cycle 34, and each moves one
entry. The depth of 70 of place_order and place_count therefore covers two
complete commands with moves, against 98 without the scale cut.

The 20-cycle tasks cover, from any legal table, every DELETE and every
INSERT or MODIFY of one entry without moves that completes within 20
cycles, as the shortest of each kind does, and the first 20 cycles of
every other command. In the shortest case these include the overlap
search, the rank target, the chain decision and the chain search. They
cover no MOVE, and a second command only after a DELETE.

In the engine harness the sweep ends about 10 cycles after reset, and in
simulation the shortest command that moved an entry took 64 cycles from its
hand-off to its completion (50 before rank placement). Two such commands in
a row therefore need about 140 cycles, more than the 120 of the table
tasks, which were set before rank placement. The engine harness has no
scale cut. slot_bmc starts from reset, so its 60 cycles cover the first
command after the sweep only, and no MOVE, since a MOVE needs an entry
placed by an earlier command.

The grant proof holds its own helpers as assertions: bank bindings are legal,
the engine and the placement unit stay idle until the sweep ends, a waiting
request has seen no grant slot since it was raised, and no service operation
of the re-encode sequencer, which the harness does not have, is ever
started.

The completion bound allows 24 slot operations (a search and a write for one
new entry, three slots for each of the seven other rows moved, and the
broadcast), each within two frames, and 64 cycles for the checks, the action
write, the counter clear and the rule table write. It is checked by the
simulation of section 6.6 only.

6.6 The same properties in simulation
-------------------------------------

``formal/tb_fv.sv`` drives every harness in the simulator. The engine
harnesses share one random stimulus, biased towards legal records, narrow
overlapping ranges and bound profiles. The placement harness has its own,
with entries whose value and mask bits are about two thirds don't-care, so
that most entries overlap and moves are common, and its binding is drawn
from IPv4 on bank 0, IPv4 on both banks, the IPv6 pair, and IPv4 with
egress. Both table harnesses start from reset here, behind a sweep that
writes every row FREE, with the shadow store model. Their concurrent
assertions check the order in every cycle (the placement harness checks both
the whole order and the changed pairs), the slot rule in every cycle and the
other conditions of section 6.3 between commands. The placement harness
also checks the rule that the scale cut assumes (``a_scale_rule``) on the
uncut rank unit in every cycle. A run fails if no rule was
inserted and deleted in the engine harness, if any completion is
UNCORRECTABLE, or if no placement command completed OK after a move. The
runs of ``make formal`` are listed below, each of 50,000 cycles, run one by
one with the target's command.

The engine harness gave the figures below. The shortest command with a move
is counted in cycles after its hand-off.

.. csv-table::
   :header: Seed, Binding, Commands, OK (INSERT / DELETE / MODIFY), NO_SLOT, Moves, Longest command, Shortest with a move

   1, "Egress, IPv4", "2,773", "450 (218 / 218 / 14)", 0, 11, 112 cycles, 64 cycles
   2, "IPv6 pair", "3,511", "268 (132 / 131 / 5)", 0, 5, 114 cycles, 69 cycles
   3, "Egress, IPv4", "2,783", "432 (210 / 209 / 13)", 0, 9, 108 cycles, 64 cycles
   4, "IPv4 on both", "2,644", "404 (188 / 185 / 31)", 3, 27, 170 cycles, 64 cycles
   5, "IPv6 pair", "3,442", "265 (129 / 129 / 7)", 0, 5, 115 cycles, 64 cycles

The placement harness, in the same runs, gave the figures below. A command
here is one that the driver took, and the shortest command with a move is
counted from its hand-off to the completion of its broadcast.

.. csv-table::
   :header: Seed, Binding, Commands, OK, NO_SLOT, Moves, Commands OK with a move, Shortest with a move

   1, "IPv4 on bank 0", "1,197", "1,181", 16, 185, 171, 47 cycles
   2, "IPv4 on both", "1,137", "1,096", 41, 261, 197, 47 cycles
   3, "IPv6 pair", "1,232", "1,224", 8, 129, 120, 47 cycles
   4, "IPv6 pair", "1,222", "1,216", 6, 119, 113, 48 cycles
   5, "IPv4 on both", "1,189", "1,151", 38, 212, 166, 47 cycles

None of these seeds drew IPv4 with egress for the placement harness.

The two harnesses by parts run in the same simulation from reset, the
decision harness with the RTL rank unit and no cut, on the placement
harness's binding. Their concurrent assertions check every WRITE and MOVE
against its window and the table model's order and pairs in every cycle
(``a_write``, ``a_move``, ``a_order_table``, ``a_rows``), the rule of the
scale cut (``a_decide_scale_rule``), each slot and the rows after it
(``a_exec_slot``, ``a_exec_rows``, ``a_exec_bcast``), the rule counts in
every cycle (``a_count_rules``) and the profile totals between commands
(``a_count_between``). A run fails if the decision harness wrote or moved
no entry or the execution harness ran no command, write or move. The runs
of ``make formal FORMAL_TASKS=`` on the tree with the chain rules merged
gave the figures below, with every assertion holding.

.. csv-table::
   :header: Seed, Binding, Decision writes, Decision moves, Execution commands, Execution writes, Execution moves

   1, "IPv6 pair", 406, 27, 678, 597, 47
   2, "IPv4 on bank 0", 339, 46, 659, 545, 33
   3, "IPv6 pair", 361, 4, 701, 626, 48
   4, "IPv6 pair", 354, 7, 642, 567, 37
   5, "IPv6 pair", 245, 12, 651, 553, 33

Deliberate test bugs, each applied to a copy outside the tree, show that
these assertions can fail (seed 1, 20,000 cycles, before the chain rules
were merged). A copy of ``dnb_ta_array`` whose MOVE never frees its source
fails ``a_exec_rows``, ``a_count_rules`` and ``a_count_between``. A copy of
``dnb_ue_place`` that writes a new entry one row past the row it picked
fails ``a_write``.

Every assertion held in every run. Deliberate test bugs, each applied to a
copy outside the tree, show that the assertions can fail. A copy of the
engine environment that hands the engine the inverted precedence vector of
the overlap search failed ``a_order`` (seed 1, before rank placement). A
copy of the placement environment that hands the placement the overlapping
rows that follow in place of those that precede fails ``a_order`` and
``a_order_changed`` (seed 1). A copy of the array's bank whose MOVE leaves
its source row VALID fails ``a_count`` and ``a_order`` in both table
harnesses, and ``a_slot`` in the placement harness (seed 1). Since both
harnesses use ``dnb_fv_check``, a copy of ``dnb_ta_array`` that never frees
a MOVE's source row failed ``a_count`` and ``a_order`` in both table
harnesses and ``a_order_changed`` and ``a_slot`` in the placement harness
(seed 1).

6.7 Not proved
--------------

The limits of the proofs are listed below.

* Neither invariant of the table is proved to the depth of two commands
  with moves. The 20-cycle placement tasks prove both, from any legal table, for
  every DELETE and every INSERT or MODIFY of one entry without moves that
  completes within 20 cycles, and for the first 20 cycles of every other
  command, which end before the earliest MOVE reaches the array in cycle
  21. The 70-cycle tasks, which cover two commands with moves, were not run to their depth. The engine's
  table tasks passed cycles 0 to 13 (order) and 0 to 15 (count) of 120. The precedence order, the rule
  counts and the free rows under moves are checked by the simulation of
  section 6.6 and by the bound checker ``dnb_rules_chk`` in the top-level
  tests. slot_bmc proves the slot rule for the first command after the
  sweep only.
* Had the placement tasks reached their depth, they would hold for every
  command sequence that fits in their depth after any legal table, and a
  longer command only as far as it gets within it.
* The placement tasks prove the invariants of the cut model, which holds
  every trace of the RTL (section 6.2). A counterexample found in them would
  have to be replayed on the uncut RTL before it is counted.
* No k-induction proof of either invariant was attempted. It needs
  strengthening invariants that tie the placement's overlap, moved,
  precedence and chain registers to the array.
* The start table is legal by assumption. That the empty table left by the
  sweep is legal, and that the engine keeps it so from reset, is checked by
  the simulation of section 6.6 only.
* In the table harnesses the shadow store is a model of its engine port, so
  its check bits, arbitration and sweep are outside them. The rule table is
  a model in every engine task and a ledger in the placement tasks, so its
  check bits, sweep and scrub are outside the proofs.
* The placement tasks stand a driver in for the engine. That the engine
  places exactly the expansion of a rule, records that count in the rule
  table and sequences the placement as the driver does is checked by the
  engine harness in simulation and by ``dnb_rules_chk`` in the top-level
  tests.
* The re-encode sequencer's service operations (PLACE, RETIRE, UNPIN,
  SETTLE), the scrubber, the host's direct access and injected errors are
  not in the harnesses.
* Lookups do not run in the harnesses. A lookup in flight never seeing a
  half-committed rule, the third invariant, is checked by ``dnb_rules_chk``
  in the top-level tests. After a COMMIT or SWAP no row of its tag outside
  error is left PENDING, and after one held by ``ta_err_any`` in its slot
  no row of the tag has gone VALID.
* The completion bound is checked in simulation only.
* The unbounded decision proof did not finish (section 6.4), so the window
  of every WRITE and MOVE, the source of every MOVE and the order of the
  table model are proved for the first 25 cycles from any legal table
  (decide_short) and checked beyond them by the simulation of section 6.6
  only. The execution and counting proofs assume what the decision proof
  guarantees of the placement's port, so the argument of section 6.4 for
  the order invariant and the rule counts over every command is complete
  only as far as that depth, and rests on the simulation beyond it.
* The decision harness's driver is looser than the engine in its order of
  placements and broadcasts, but it gives the placement three key bits of
  each half and no error, purge, repair or hard fault. Its table model
  stands for the array and the shadow store, so the placement's shadow
  writes are not checked there, and that the store's words equal the rows
  is the shadow condition of section 6.3. The rank unit's scale is cut as
  in section 6.2.
* The execution and counting harness has no engine. Its driver stands for
  the engine's sequence of placements and broadcasts, and the entry count of
  each command is the driver's ledger count. That the engine places exactly
  the expansion of a rule and records that count in the rule table is
  checked by ``dnb_rules_chk`` in the top-level tests and by the engine
  harness in simulation, not proved. That the placement's broadcasts carry
  the rule ID and version that the engine hands it is not proved either,
  and the decision harness proves it for entry writes only (f_write).
* The proofs by parts use two banks of four rows. The argument of section
  6.4 that they give the order invariant over every command is a paper
  argument over the two harnesses, and no single proof holds the engine,
  the placement and the array together beyond the bounded tasks above.

7 Gate-Level Runs and Layout
============================

7.1 Reduced size and units
--------------------------

The full array is about 3 million cells, so the block is laid out at a
reduced size and unit by unit. At 8 rows per bank the whole block has
435,430 cells and 67,761 registers, of which the array holds 23,074 and the
code tables of the re-encoder 18,115. At 2 rows per bank (16 entries) it has
307,268 cells and 49,699 registers (``make pnr-synth PNR_ROWS=8`` and
``PNR_ROWS=2``). The array alone is 41,453 cells at 2 rows, so the units
outside the array hold about 266,000 cells at any row count, and the
re-encoder (129,386 cells) is the largest of them. A smaller row count
therefore cannot bring the whole block near 40,000 cells. On an
earlier release the whole block at 8 rows reached global routing only with
overflow allowed, at -5.36 ns setup (slow corner) and -1.67 ns hold (fast
corner), and detailed routing still had 13,606 violations when it was
stopped.

Every unit that the top level instantiates is laid out on its own
from the same ``pnr/config.mk`` and the unit constraints ``syn/dnb_unit.sdc``.
The five units with a ``ROWS`` parameter (``dnb_ta_array``,
``dnb_pr_resolver``, ``dnb_sc_scrub``, ``dnb_ms_sched`` and
``dnb_ue_engine``) are built with 2 rows per bank (``PNR_ROWS``), the smallest
size that was tried. Every other unit is at full size, so the 14 SRAM macros
are all laid out, in the five units that hold them, with the macro power grid
of ``pnr/pdn.tcl``. Two units stay above 40,000 cells and are laid out
whole: the re-encode sequencer ``dnb_rs_seq`` (47,876 cells) and the
re-encoder ``dnb_re_encoder``, whose code tables have no size parameter. The
array at 2 rows fell from 41,453 to 31,404 cells with the row clock gates,
which replace the hold multiplexers, before the port drive and load were
added. The top level holds no logic of its own apart from the two-flop
reset synchronizer ``dnb_rst_sync``, which is not laid out.

The die of each unit follows from a core utilization of 35%, with a 20 um
margin for the power ring. The unit constraints give every port the block's
budget (40% of the period outside the unit, minimum delay zero). Two groups
of ports differ, as the table below gives.

.. csv-table::
   :header: Ports, Constraint, Reason
   :widths: 30, 35, 35

   "Engine read of the code tables (``ue_re_*``, ``re_ue_*``)", "20% of the period at the engine's end of each port, 60% for the table read", "The read is combinational across ``dnb_ue_engine`` and ``dnb_re_encoder``, and 40% at each port would leave the table read 20%"
   "``rst_n``", "Timed as an input in the layout, recovery and removal included, and cut in synthesis", "The block's synchronizer releases it on clk, and its net has no buffer tree before placement"

``dnb_top_arb`` has no register and no clock port, so its ports are timed
against a virtual clock of 15.625 ns.

The unit constraints and the block constraints ``syn/dnb_acl.sdc`` give the
clock the same uncertainty and the ports the same drive and load. The values
were chosen for a 64 MHz clock from an on-chip PLL before any run with them,
and are given in the table below.

.. csv-table::
   :header: Constraint, Value, Reason
   :widths: 20, 20, 60

   "Setup uncertainty of clk", 0.20 ns, "Period jitter of the PLL (0.10 ns) and 0.10 ns of skew. In the block constraints the skew stands for the clock tree, which synthesis does not build. In the unit constraints it stands for the skew between the clock roots of units laid out alone, each with its own tree from its own clk pin"
   "Hold uncertainty of clk", 0.10 ns, "The skew alone, because launch and capture share one edge and its jitter cancels"
   "Drive of every input but clk", "``sg13g2_buf_2``, pin X", "A small buffer of the kit's library at the neighbour's edge"
   "Load of every output", 0.02 pF, "About four cell inputs of 2.5 fF and 60 um of wire at 0.17 fF/um"

In a unit the uncertainty also applies to paths whose tree the layout has
built and timed, where it only adds margin. The final timing report of each
layout (``6_finish.rpt``) shows it as a ``clock uncertainty`` line of
-0.20 ns on setup paths and 0.10 ns on hold paths, so the slacks of section
7.4 include it. Hold repair still aims 0.2 ns above every check
(``HOLD_SLACK_MARGIN``), now counted after the uncertainty.

The port pins of a unit are placed two tracks apart, which leaves a free
track between neighbours (``PLACE_PINS_ARGS`` in ``pnr/config.mk``). The
spacing was one track until the engine's layout on the final RTL failed in
detailed routing. Its pin placer had put 1,214 of the 3,411 pins on the
bottom edge of the die, and the router left 1,292 violations among them
(1,115 spacing and 141 shorts on Metal2, and 12 each of spacing, minimum
area and NS metal on Metal3). Three units keep one track, because their
dies hold fewer pin positions at two tracks than they have pins: the
arbiter (575 ports on a 132 um die), ``dnb_hu_regs`` (2,084 positions for
2,319 pins) and ``dnb_ms_sched`` (2,654 positions for 3,490 pins). The two
latter failed at pin placement when they were first run with two tracks.

7.2 Gate-level tests
--------------------

``make gls`` runs reset_known and gate_ipv4 of section 2 on the synthesized
netlist of the whole block at the layout's rows per bank (``PNR_ROWS``), with
the kit's cell and SRAM models and without their timing. The testbench is
built with ``dv/tb/dnb_tb_gate.f``, which leaves out the bound checkers and
every test that reads or forces an internal net, and sets the rows per bank
of the testbench to those of the netlist. Every flip-flop of the netlist
starts unknown.

7.3 Sign-off checks
-------------------

``make pnr`` runs the steps below for every unit in turn (``PNR_UNIT`` names
one unit for a single step), goes on with the next unit after a failure, and
fails if any unit failed.

.. csv-table::
   :header: Target, Step, Pass condition
   :widths: 16, 44, 40

   pnr-synth, "Synthesis of the unit, with the stage files for the equivalence check", "The synthesis reports are complete. A missed layout estimate is reported, and the layout's own timing decides"
   pnr-layout, "Floorplan, macro placement, power grid, placement, clock tree, routing and fill under the stock flow, at the slow and fast corners", "The flow ends without error"
   pnr-check, "``pnr/check.sh`` on the per-corner report of ``pnr/signoff.tcl`` and the router's DRC report", "Every net routed, no router DRC violation, every input with a delay and every endpoint timed, no negative setup or hold slack at either corner, recovery and removal included"
   lec, "The routed netlist of the unit against its RTL at the same size", "A proof (exit 0) within the budget"

7.4 Results
-----------

Every unit of section 7.1 was laid out again on the RTL of this release,
under the clock uncertainty and the port drive and load of section 7.1 and
with the pin spacing given there, and every unit passed all four steps of
section 7.3. The RTL of every unit is the same as that of the earlier
layouts without these constraints. The table below gives, for each unit,
the rows per bank, the cells after synthesis, the SRAM macros, the die edge,
the flow's closing core utilization, the worst slack at the slow and fast
corners (reset recovery and removal included), the router's DRC count, the
routed nets, and the wall time of the layout and of the equivalence proof.
Cells are from ``make pnr-synth``, setup, hold and DRC from ``make
pnr-check`` and the proof times from ``make lec``. The die (from the
floorplan log), the utilization (from the final report) and the routed nets
(from the router's metrics) were written by ``make pnr-layout``. Each unit
ran ``make pnr-synth pnr-layout pnr-check lec`` in one make call with
``PNR_UNIT`` set to the unit, ``PNR_CORES=2`` and ``SYNTH_THREADS=2``. The
arbiter ran first and alone, and the other 15 units three at a time, the
largest first, on a shared host of 8 cores at a load average of up to about
6, so the times are not repeatable.

.. csv-table::
   :header: Unit, Rows, Cells, Macros, Die (um), Utilization, "Setup slack, slow / fast (ns)", "Hold slack, slow / fast (ns)", DRC, Routed nets, Layout (s), Proof (s)
   :widths: 14, 5, 8, 6, 9, 7, 11, 11, 5, 8, 7, 7

   ``dnb_top_arb``, full, "370", 0, "131 x 131", 94%, "+0.992 / +2.114", "+0.588 / +0.196", 0, "1,049", "38", "under 1"
   ``dnb_pr_resolver``, 2, "812", 0, "301 x 301", 54%, "+6.797 / +8.181", "+0.593 / +0.186", 0, "2,110", "31", "1"
   ``dnb_as_store``, full, "1,427", 1, "1257 x 1257", 36%, "+3.900 / +6.963", "+0.420 / +0.145", 0, "3,134", "38", "1"
   ``dnb_hc_counters``, full, "2,896", 3, "1594 x 1594", 36%, "+1.259 / +2.235", "+0.412 / +0.143", 0, "5,182", "44", "under 1"
   ``dnb_kb_builder``, full, "3,693", 0, "616 x 616", 49%, "+1.923 / +2.500", "+0.600 / +0.189", 0, "8,166", "39", "1"
   ``dnb_hu_regs``, full, "4,414", 0, "469 x 469", 50%, "+0.304 / +1.828", "+0.610 / +0.193", 0, "8,255", "40", "1"
   ``dnb_hu_ring``, full, "5,131", 0, "697 x 697", 47%, "+0.596 / +1.966", "+0.555 / +0.169", 0, "10,210", "37", "1"
   ``dnb_ms_sched``, 2, "6,076", 0, "597 x 597", 55%, "+1.769 / +2.437", "+0.593 / +0.169", 0, "14,340", "43", "1"
   ``dnb_sc_scrub``, 2, "6,642", 0, "565 x 565", 51%, "+5.737 / +7.762", "+0.596 / +0.177", 0, "11,682", "41", "1"
   ``dnb_ss_store``, full, "7,854", 7, "2404 x 2404", 36%, "+1.562 / +2.348", "+0.590 / +0.182", 0, "16,465", "68", "1"
   ``dnb_ue_rtab``, full, "7,758", 2, "1412 x 1412", 37%, "+1.091 / +2.140", "+0.450 / +0.155", 0, "11,877", "46", "3"
   ``dnb_sc_errq``, full, "10,138", 0, "778 x 778", 44%, "+1.141 / +2.171", "+0.595 / +0.194", 0, "14,253", "44", "2"
   ``dnb_ue_engine``, 2, "26,707", 0, "1152 x 1152", 47%, "+0.171 / +1.831", "+0.583 / +0.180", 0, "42,007", "64", "6"
   ``dnb_ta_array``, 2, "31,370", 0, "1311 x 1311", 43%, "+1.953 / +6.221", "+0.575 / +0.182", 0, "44,892", "74", "6"
   ``dnb_rs_seq``, full, "47,876", 0, "1519 x 1519", 43%, "+0.207 / +1.786", "+0.566 / +0.180", 0, "67,286", "91", "11"
   ``dnb_re_encoder``, full, "129,175", 1, "2489 x 2489", 41%, "+1.228 / +5.945", "+0.602 / +0.182", 0, "164,486", "188", "195"

The worst setup slack at the slow corner is that of the engine, +0.171 ns
from ``re_ue_lo[0]`` to ``u_control.state[2]`` (24 cells, the input buffer
included), which is the code table read of section 7.1 at the engine's
end. The sequencer follows with +0.207 ns from ``sc_rs_rule_id[6]`` to
``rs_sc_listed`` (20 cells), a path through the unit from port to port, and
the register unit with +0.304 ns from ``apb_psel`` to ``apb_pready``. The
worst hold slack at the fast corner is +0.143 ns in the hit counters, from
``byte_low_p3[16]`` into the data pins of a counter SRAM macro. The worst
hold slack of every unit at the fast corner lies between 0.143 ns and
0.196 ns, below the repair margin of section 7.1, where it lay between
0.118 ns and 0.203 ns before the uncertainty. During clock tree
synthesis hold repair stopped at its buffer limit in the arbiter, the
action store, the key builder, the scheduler, the resolver, the error queue
and the engine, and every hold slack at sign-off is positive all the
same.

The ring unit's row is its layout on the RTL that holds two completions,
made alone after the other 15 units with the same settings. The other
units were laid out on RTL that the ring unit's change does not touch.
Against the layouts of the same RTL without the uncertainty and the port
drive and load, the setup slack at the slow corner moved by -0.817 ns
(``dnb_hu_regs``) to +0.343 ns (the ring unit before its change), more
than the 0.20 ns of setup uncertainty in ten units. Hold repair places delay cells on port
paths whose minimum delay is zero, and some of these also lie on the
latest path (a delay cell of 0.62 ns on the engine's path above). The
synthesized cell counts changed by up to 1.4%, because synthesis times the
ports with their drive and load. The array at 2 rows holds 32 clock gates
and the ring unit 32.

Synthesized alone, the engine misses the clock before repair by 0.025 ns
from ``re_ue_hi[2]`` to ``u_control.state[2]`` (15 levels) and meets the
synthesizer's layout estimate with 0.06 ns. The sequencer meets the clock
before repair with 0.397 ns (``sc_rs_rule_id[6]`` to ``rs_sc_listed``, 13
levels) and misses the estimate by 0.04 ns. ``make pnr-synth`` passes such a
unit on to the layout, whose own timing met the clock in both.

``dnb_hu_regs`` and ``dnb_ms_sched`` failed in ``make pnr-layout`` at pin
placement when they were first laid out with two tracks between pins,
because the pin placer asked for 2,226 um and 3,350 um of die perimeter
where their dies have 1,878 um and 2,388 um, so they keep one track.

The arbiter's closing utilization of 94% comes from the 471 buffers that
the flow placed at its 575 ports (223 at inputs, 112 at outputs, 120 for
hold and 16 from setup repair), which fill most of its 91 um core. The
table below gives the remaining results, each with the target that
measured it.

.. csv-table::
   :header: Target, Result
   :widths: 16, 84

   make pnr-synth, "Whole block at 2 rows per bank (``PNR_ROWS=2``, no ``PNR_UNIT``), synthesized by make gls on the final RTL under the clock uncertainty and the port drive and load of ``syn/dnb_acl.sdc``: 290,043 cells, 49,836 registers and 64 clock gates, worst slack +0.072 ns before repair (``apb_pwrite`` to the error queue's ``errq_dropped``, 29 levels) and +0.08 ns by the synthesizer's layout estimate. At 8 rows per bank (``PNR_ROWS=8``), on the earlier RTL without the row clock gates: 435,430 cells and 67,761 registers, +0.170 ns before repair and +0.06 ns by the estimate"
   make pnr, "Not run as one target. Its four steps were run for each of the 16 units in one make call per unit (``make pnr-synth pnr-layout pnr-check lec PNR_UNIT=MODULE PNR_CORES=2 SYNTH_THREADS=2``), three units side by side after the arbiter alone, in 431 s of wall time in all (38 s for the arbiter and 393 s for the other 15), and then the ring unit again on its changed RTL. Every unit passed. The aggregate target fails when any unit fails"
   make gls, "On the whole block at 2 rows per bank, on the final RTL under the present constraints, reset_known passed in 1 s (10 edges in reset and 2,498 after it watched, no unknown control output) and gate_ipv4 in 3 s (6 rules, 6 entries in 16 rows, 600 keys, 321 hits and 279 misses, no mismatch), with the synthesis of the netlist on three cores"

Only the router's own DRC is checked. KLayout's DRC and LVS of the merged GDS
are not run, and the units are not assembled into one layout, so the paths
between units are timed only against the port budgets of section 7.1.


8 Mutants
=========

Each mutant of ``scripts/mutants/mutants.tsv`` is applied to its own copy of
the tree and run once, on the seed and plusargs of its row's run column. A
run of ``-`` is the first seed of the first line of the row's test in
``dv/tests/tests.list``, with that line's plusargs. A run that begins with
the name of another test or unit bench runs that one instead, and the
row's test column keeps the test it was drawn for. The rows are deliberate
test bugs, and no switch of the product selects them. ``make mutants`` runs
them side by side, ``MUTANT_JOBS`` at once (the core count by default), and
every run builds the testbench on one thread.

Every run named by a row first runs on the unmodified copy and must pass
there, and a mutant is given 20 times that run's time, or five minutes if
that is longer. A mutant is killed only when its run reports a failure, a
failed check, an assertion or the testbench's cycle watchdog. The runs stop
at their first failure report, because the rest of the run cannot undo a
kill. A build error, a run that ends without a verdict, a line that is gone
and a time-out are never kills. The mutants of
``scripts/mutants/equivalent.tsv`` are proved equal to the design by
``scripts/mutants/prove.sh`` on every run, before any simulation, and a
mutant whose proof fails is run like the others. A proof has 1,800 s of wall
time. A survivor that is not proved equivalent needs a waiver with its
reason, and at most two are waived.

The run of a row is the shortest one measured to kill the mutant on its
mutated copy, with the command of ``make mutants``. The rows below were
given a run of their own.

.. csv-table::
   :header: Mutant, Run, "Processor time, this run", "Processor time, the test's first line"
   :widths: 14, 30, 28, 28

   M01, "unit/srscrub 1 (the bench's watchdog)", 2.4 s, 10.1 s
   M02, "unit/srscrub 1", 0.1 s, 6.5 s
   M03, "unit/srscrub 1", 0.1 s, 7.7 s
   M18, "unit/srscrub 1", 0.2 s, 6.6 s
   M31, "unit/srscrub 1 (the bench's watchdog)", 2.2 s, 8.3 s
   M70, "unit/srscrub 1", 0.7 s, 7.9 s
   M71, "unit/srscrub 1 (the bench's watchdog)", 2.0 s, 8.4 s
   M42, "1 +ONLY=random", 12.2 s, 48.8 s
   M92, "1 +ONLY=random", 3.5 s, 20.0 s
   M93, "1 +ONLY=random", 5.9 s, 25.4 s
   M97, "1 +ONLY=errors", 4.6 s, 67.4 s
   M98, "1 +ONLY=errors (the bench's watchdog)", 19.5 s, 68.3 s
   M102, "1 +ONLY=random", 4.4 s, not run
   M103, "1 +ONLY=random", 11.9 s, not run
   M104, "1 +ONLY=random", 11.3 s, not run
   M107, "1 +ONLY=random", 7.1 s, 45.0 s
   M108, "reencode_r26_shared 1 +CYCLES=600000", 10.7 s, "survives, 80.1 s"

The store mutants that unit/srscrub kills no longer need sweep_check, whose
unmodified run took 74.6 s for M02 alone, and sweep_check with 60 keys in
place of 600 took as long. unit/srscrub did not kill M04, M19 or M20, and
the unit/ue random scenario did not kill M25 or M26. M96 survives the
random, chains and errors scenarios of unit/ue alone and keeps the whole
bench. The unit/sc bench has no shorter run. Stopped at their first
failure, the other top-level runs kill within 41 s of processor time, so
they keep the test's first line. A smaller key count does not shorten
rand_ipv4 or range_coded much, because setting up their rules takes most of
a run (28.6 s with 300 keys against 29.9 s with 5,000 for rand_ipv4).

M99 to M104 were drawn by ``UNITS=ue CHANGED_SINCE=a4329f4
scripts/mutants/draw.sh 6``, on the lines that the chains through the bound
of each candidate and the move budget changed, and were committed before
any run. Each was run on the budget, chains, random and errors scenarios
of unit/ue, and a survivor of all four on the whole bench. The random
scenario kills M102, M103 and M104 soonest. The budget scenario kills
M102 in 21.3 s and M103 in 35.0 s, the chains scenario kills M102 in
18.5 s and M104 in 24.4 s, and the errors scenario kills none of the six.
M99, M100 and M101 survive every scenario and the whole bench, so they
keep the whole bench. M99 is proved equivalent before any run (below), so
its run is taken only if the proof fails.

M105 to M108 were drawn by ``CHANGED_SINCE=f0bc079 UNITS="ue rs"
scripts/mutants/draw.sh 6``, on the lines that the command move budget and
the first-PLACE flag changed, with the default seed of the earlier draws,
and were committed before any run. The changed lines gave four of the six
rows asked for. The re-encode sequencer has one changed line that an
operator of the list fits (the first-PLACE flag in dnb_rs_place), and a draw
does not pass the shortfall of one unit to another. The other changed lines
are declarations, port connections, reset values of datapath registers and
lines that no operator fits, and the top level is no unit of a draw. The
table now holds 72 rows, 37 of them in control logic.

Each new row was run on its test's first line, the unit/ue rows also on the
random, chains, budget and errors scenarios, and a survivor of unit/ue on
the top-level re-encode tests. M105 marks every PLACE as the first, and also
the sequencer outside a PLACE while its entry count is zero, and
``dnb_rs_chk`` reports the flag without a PLACE request just after reset
(0.1 to 0.2 s on the first line of unit/rs). M106 takes the placement clear
in every cycle, which clears the rule's own and written rows and blocks
every search and move update, and ``dnb_ue_place_chk`` finds the budget
vector short at the first decision of the whole bench (2.7 to 4.6 s in four
runs). The errors scenario took 4.0 to 7.4 s in three runs, so M106 keeps
the whole bench. M107 never clears the move count of a command, and
``dnb_ue_chk`` finds a command started with the moves of earlier ones. The
chains scenario kills it in 14.8 s, and the budget and errors scenarios do
not.

M108 sets the rule's own rows to all ones at the take of every service
operation but the first PLACE of a REENCODE. The boundary encoders take the
movable flag of a bound in the cycle of the entry's search response, before
the own rows are loaded, so, as read from the RTL, the first entry of any
later PLACE cannot start a chain, and a REENCODE whose later rule needs one
is refused. No unit bench reaches it, because unit/ue ties the first-PLACE
flag low and sends no service operation, and unit/uesvc marks every PLACE as
the first. It survived unit/uesvc (8.6 s), the random scenario of unit/ue
(16.9 s) and reencode_r26 (9.5 s), whose REENCODE lists one rule.
reencode_r26_shared kills it when the phase does not flip after the REENCODE
of A and X, which the model completes, and reencode_flip_full seed 1
(15.7 s) and reencode_random seed 2 (25.8 s) kill it in the same way. These
times were measured one row at a time with the command of ``make mutants``
at a load average of 5 to 10 on 8 cores.

M109 to M112 were drawn by ``CHANGED_SINCE=926bf6a UNITS=hu
scripts/mutants/draw.sh 4 held-completions``, on the lines of the ring unit
that hold two completions, and were committed before any run. The table
now holds 76 rows, 39 of them in control logic. unit/ring seed 1 kills
M110 (a completion ring register write that leaves a completion held, found
by ``dnb_ring_chk``), M111 (a fetch error that does not halt the rings) and
M112 (a RESTART that leaves them halted). M109 starts the restart count at
all ones after reset, which holds fetching off until a completion ring
register is written. It survived the first run of unit/ring, whose setup
writes those registers first, and the bench's case of a command ring set up
alone after a reset, added for it, kills it within 32 cycles of the posted
record. Each run took under 2 s.

The processor time of each part of ``make mutants`` is listed below, from a
run of every row with the test's first line and the runs above measured
apart. Each figure is the user and system time of one run on a host shared
with other work at a load average of 20 to 39 on 8 cores, where the same
run varied by up to a third between repeats.

.. csv-table::
   :header: Test and run, Mutants, "Unmodified run", "Mutant runs, each"
   :widths: 28, 34, 16, 22

   "unit/srscrub, 1", "M01, M02, M03, M18, M31, M70, M71, M72", 1.6 s, 0.1 to 2.4 s
   "direct, -", M47, 23.7 s, 24.1 s
   "rand_ipv4, -", "M19, M21, M24, M25, M26", 29.9 s, 7.3 to 40.3 s
   "range_coded, -", "M09, M10, M12", 31.0 s, 6.8 to 29.6 s
   "regs, -", M08, 8.9 s, 11.3 s
   "upsets, -", M20, 27.8 s, 11.7 s
   "upsets_more, -", "M04, M16, M23", 39.3 s, 19.1 to 31.8 s
   "unit/sc, -", "M36, M37, M39, M73, M75", 69.7 s, 1.6 to 35.5 s
   "unit/ue, -", M96, 39.0 s, 37.0 s
   "unit/ue, -, measured apart", "M99 (before its proof), M100, M101", 52.6 s, 63.7 to 97.2 s
   "unit/ue, +ONLY=random", "M42, M92, M93", 16.0 s, 3.5 to 12.2 s
   "unit/ue, +ONLY=random, measured apart", "M102, M103, M104", 17.0 s, 4.4 to 11.9 s
   "unit/ue, +ONLY=errors", "M97, M98", 5.6 s, 4.6 to 19.5 s
   "Eight other unit benches, -", "24 mutants", 10.6 s in all, 0.0 to 1.7 s
   "unit/rs, -, the last run below", M105, 1.1 s, 0.1 s
   "unit/ue, -, the last run below", M106, 82.7 s, 2.7 s
   "unit/ue, +ONLY=random, the last run below", M107, 18.3 s, 7.4 s
   "reencode_r26_shared, 1 +CYCLES=600000, the last run below", M108, 14.4 s, 12.3 s
   "Proofs, by prove.sh", "M05, M27, M35, M44, M81, M99", "", "1.7, 3.1, 81.7, 32.3, 103.3 and 15.6 s (M99 in the fourth run below)"

These parts add up to about 1,020 s of processor time, and the whole
target measured 1,176 s (below), because the unmodified runs took 435 s
there against 356 s in the run before. In the run of
every row with the test's first line, which took 1,445 s in all, the build
checks, copies and scripts took 23 s more, and the five proofs took 267 s
beside the runs against 222 s alone. Before
this release every mutant ran its whole test, and its test's first line ran
whole on the unmodified copy. A killed run then took about as long as the
unmodified run of its test, or longer where the mutant slowed the test. Run
whole, M36 took 75 s, and M37 and M39 had not ended after 172 and 135 s of
processor time. The survivors also ran their whole tests before their
proofs (24.5 s for M05, 39.1 s for M27 and 10.9 s for M44).

The survivors are listed below.

.. csv-table::
   :header: Mutant, Outcome
   :widths: 12, 88

   M05, "Proved equal at the ports of dnb_hu_direct by its miter (abc pdr)"
   M27, "Proved at the ports of dnb_ms_sched at 2 banks of 4 rows (abc pdr): every output and register equal, and the source row equal in every MOVE. The premises that the host unit drives a zero source row and issues only NOP, WRITE and READ, and that the array, the scrubber's mirror and its row check read the source row only in a MOVE, are read from the RTL and not proved. The top has no size parameters, and a miter of the whole block at full size is out of reach"
   M35, "Proved equal at the ports of dnb_hc_counters by its miter (abc pdr)"
   M44, "Proved equal at the ports of dnb_hu_regs by its miter (abc pdr)"
   M81, "Proved at the ports of dnb_rs_place by its miter (smtbmc k-induction at depth 2): every output and register equal, slot_index from the end of the first buffer read on. The compare of the two list CRCs is cut into an input that the miter drives alike in both copies. That they are alike, because both copies have the same CRC logic fed by registers that the invariant matches, is read from the RTL and not proved"
   M99, "Proved at the ports of dnb_ue_rank at 4 banks of 4 rows by its miter (abc pdr): every output equal. The mutant moves the clamped position of the pivot one position bank on, which only decides between the free positions found after and before the pivot row. With the clamp the pivot row is the last row of the profile, so in a window of the profile the search after it finds that row or nothing, and the search before it finds that row first. The registered rank product is cut to a port shared by both copies, because its logic reads neither changed register. The premises that the window holds only rows of the profile of the last scale start, that a window load of an entry never falls in the cycle after a scale start, and that an entry is evaluated again only after its first evaluation since that start are read from dnb_ue_bounds and dnb_ue_place and not proved. Without the first premise the miter finds a difference. unit/rank does not kill it (section 1.6)"
   M100, "Waived. push_ok_q is loaded in every cycle after reset and read only in steps 1 and 4 of the controller, which leaves reset idle. Read from the RTL and not proved"
   M101, "Waived. start_ok_q is loaded in every cycle after reset and read only in steps 1 and 4 of the controller, which leaves reset idle. Read from the RTL and not proved"

M16 was killed by upsets_more, its test since it survived unit/pr. With a
code table upset a missed key returns all-ones winner fields, and
dnb_as_chk finds the rule ID of a miss non-zero. M100 and M101 are waived
with the reasons of ``scripts/mutants/waivers.tsv``. A miter of
dnb_ue_place at 2 banks of 4 rows, with every output compared and no
premise on the inputs, was tried for M100 and not kept. With the registers
that have no reset free in each copy, abc pdr found a difference of
``ue_ms_mask`` in cycle 27, while push_ok_q and start_ok_q were equal from
the second cycle on. With those registers starting at zero in both copies it
found none up to cycle 33, and was stopped by its limit of 500 s of wall
time. A miter whose registers without reset start equal but free, and a
longer run, remain to be tried, so the waivers stand.

The runs of ``make mutants`` on this release are listed below, two
mutants at a time (``MUTANT_JOBS=2``) on the shared host at a load average
of 25 to 39 (15 to 20 for the third, 8 to 14 for the fourth and 5 to 10
for the last), not bound to two cores.

.. csv-table::
   :header: Run, Result, "Wall time (processor time)"

   "make mutants-all, every row on its test's first line, the survivors run before their proofs", "57 killed, M05, M27, M44 and M81 proved equivalent. M35's proof was stopped by the former limit of 600 s of wall time at a load average of 38, after 87 s of processor time, so the run failed", "2,998 s (1,445 s)"
   "make mutants with the table as it stands, the proofs first", "57 killed, M05, M27, M35, M44 and M81 proved equivalent. None survived, none waived", "922 s (1,176 s: 435 s in the 19 unmodified runs, 497 s in the mutant runs, 222 s in the proofs and 22 s in build checks, copies and scripts)"
   "make mutants with M99 to M104 added and M100 and M101 waived", "60 killed, M05, M27, M35, M44 and M81 proved equivalent, M100 and M101 waived. M99 survived, so the run failed", "1,035 s (1,409 s: 356 s in the 19 unmodified runs, 700 s in the mutant runs, 325 s in the proofs and 28 s in build checks, copies and scripts)"
   "make mutants with M99 proved equivalent", "60 killed, M05, M27, M35, M44, M81 and M99 proved equivalent, M100 and M101 waived. None survived, and the run passed", "366 s (1,165 s: 343 s in the 19 unmodified runs, 554 s in the mutant runs, 243 s in the proofs and 25 s in build checks, copies and scripts)"
   "make mutants with M105 to M108 added", "64 killed, M05, M27, M35, M44, M81 and M99 proved equivalent, M100 and M101 waived. None survived, and the run passed", "512 s (1,435 s: 412 s in the 20 unmodified runs, 755 s in the mutant runs, 238 s in the proofs and 31 s in build checks, copies and scripts)"

A time-out is not a kill and not a proof, so the limit of a proof was
raised to 1,800 s of wall time. The third run took 233 s more processor
time than the second. The three survivors of the whole unit/ue bench
took 184 s of it (64.6 s for M99, 65.7 s for M100 and 53.9 s for M101), and
the proofs took 103 s more than in the second. In the fourth run M99's
proof took 15.6 s of processor time in place of its run of the whole unit/ue
bench, and the run passed, so ``make mutants`` is no longer listed in
``dv/tests/known_issues.txt``. The last run added M105 to M108 and the
unmodified run of reencode_r26_shared, and it passed with the same proofs
and waivers.

9 Features and Their Tests
==========================

9.1 Method
----------

Every feature and figure of the customer's requirements and of the
specifications (Interface Specification, Rule Management Specification and
Microarchitecture) is listed below with the top-level tests that check it
against the reference model. The table was built from the requirements, the
specifications, the test plan of section 2 and the test sources under
``dv/tests``. The RTL was not read. A check counts only where its expected
values come from the model, from the placement model or from the test's own
row model, and where a wrong block would give a different value. The sources
of counters_random, delete_counters, throughput, ring_errors,
reencode_uncorrectable, the counter ledger and driver, and the counter check
of reencode_random were read in full for this table, as was the part of
upsets that chooses and flags its rows. For the other tests the
descriptions of section 2 and the places where each takes its fail-safe
verdict and miss actions were compared with their sources, and their
assertions were not traced line by line.

9.2 Features
------------

The features and figures of this release are listed below with their tests
and what each test compares with the model.

.. csv-table::
   :header: Feature, Requirement, Tests, Compared with the model
   :widths: 18, 24, 22, 36

   "Table size and widths", "1,024 entries of 160 bits, or 512 double-width IPv6 entries in bank pairs", "rand_ipv4, formats, cover_pair0, bank_order, place_no_overlap", "Every result (hit, rule ID, action, error, tag, profile) of random and rule-built keys, with IPv4 on all eight banks and IPv6 on every bank pair"
   "Lookup rate", "One search per cycle, 53.6 M lookups/s needed, 56 M lookups/s at 64 MHz with one slot in eight for maintenance", "throughput, traffic_target, scrub_load", "Keys accepted per frame against seven of eight. traffic_target and scrub_load measured 56.00 M lookups/s under updates (sections 2.1 and 2.4)"
   "Latency", "Fixed, 10 cycles or less, unchanged by updates", "dnb_top_chk in every test, throughput", "A result exactly 10 cycles after each key and never without one. Not a model comparison, the bound is the specification's"
   "Key formats and profiles", "IPv4, IPv6 and egress keys, fixed profile selection, miss action of a disabled profile or one without a bank", "formats, rand_ipv4, counters_random", "Rules that care about one field each, egress keys of IPv6 packets, miss actions drawn at random"
   "Bank binding and order", "Eight banks of 128 rows bound at run time, precedence by bank then row", "bank_order, regs, formats", "Results where only bank order picks the winner. BANK_BIND refusals against the register model"
   "Range-to-prefix conversion", "[1, 6] gives 001, 01*, 10*, 110, the worst 16-bit range 30 prefixes, a two-range rule 900", "range_prefix, range_expand, table_full", "Rows read back against an independent cover check, results against the model"
   "Layered range codes", "Two port fields, two layers, up to 64 disjoint ranges per layer, MSIS layering from the model", "range_coded, flip_traffic, rules_random, upsets_more", "Results of keys on and next to every bound, code tables loaded from the model's layering"
   "Phase re-encoding", "REENCODE loads the idle bank, rewrites changed rules in the opposite phase, flips, retires", "reencode_random, reencode_flip_full, review_r3, review_r4, review_r9, reencode_malformed, reencode_axi_error, reencode_uncorrectable, reencode_reset, reencode_exclusion, reencode_list_changed, reencode_check_order, reencode_code_copy, reencode_code_uncorrectable, reencode_r26, reencode_r26_shared, reencode_r28, reencode_r28_rollback", "Completion status and reason against the model, every result against the old or the new table, placement against the placement model, and MOVES of every REENCODE against the testbench's count of the entries that its new entries overlap (section 1.7). dnb_rules_chk checks the order of overlapping VALID rows after every in-place rewrite of a VALID row by the engine, the UNPIN writes of step 6 and of the rollback included, in every test, and reencode_r28 and reencode_r28_rollback also check it after every array operation (section 2.9). reencode_random fails on seed 5 at 85% occupancy (known issue)"
   "Hitless rule updates", "INSERT, DELETE, MODIFY with up to two range fields under full traffic, every result the old or the new table, a lookup never sees a half-committed rule", "rules_random, delete_counters, traffic_target, modify_counters", "Every result against the model's tables of the commands in flight (section 1.5), completions against the model"
   "Location-boundary placement", "A new entry between its overlapping neighbours, every moved entry overlapping the entry whose room it makes, never more moves than entries it overlaps, chains across banks", "move_limit, move_chain_bank, place_window, place_no_overlap, place_fill, rules_random, chain_smallest, chain_budget, chain_budget_ipv6, chain_r22, chain_bank, chain_upset, reencode_r26, reencode_r26_shared", "Status, MOVES and every row against the placement model, MOVE operations on ms_ta_op against MOVES and against the testbench's own count of overlapped entries, every MOVE against the testbench's row copy (section 1.7). place_fill fails in reverse order (known issue)"
   "Refusal with no partial state", "A rule that does not fit is rejected with TABLE_FULL or NO_SLOT and leaves nothing", "table_full, review_r8, place_fill, traffic_target, modify_counters", "Status against the model, results unchanged, rows against the placement model"
   "Command checks", "MALFORMED reasons in order, EXISTS, NOT_FOUND, UNCORRECTABLE", "cmd_checks, review_r6, reencode_malformed, reencode_uncorrectable, cmd_uncorrectable", "Status and reason against the model and the test's own expectation. UNCORRECTABLE of INSERT, DELETE and MODIFY was not run before this release, and cmd_uncorrectable now runs it"
   "Hard faults", "A row still in error after it was poisoned is a hard fault, flags every key that it wins, and a command that needs a broadcast then ends in UNCORRECTABLE and halts the rings", "hard_fault_cmd, hard_fault_lookup", "Flagged results against the model's answer for a faulty rule, error queue records against the specification and its repeat memory, status, RING_ERR_INFO and RING_ERR_ADDR against the specification. Not run at the top level before this release"
   "Update rate", "50,000 single-range inserts/s at 90% occupancy under 53.6 M lookups/s", "traffic_target, scrub_load", "Inserts completed OK per second, counted by the test, 174,438 to 194,669 inserts/s, 24.7 to 29.1 engine slots per insert (section 2.1)"
   "Winner error check", "Parity and state of every row, the winning entry checked before use, a corrupted winner never returns its action unflagged", "upsets, upsets_more, scrub_rows, scrub_load, failsafe_profiles", "Flagged results against the model's answer for the faulty row, or the test's own row model"
   "Fail-safe verdict per profile", "Each profile has its own fail-safe action, deny, permit or punt", "failsafe_profiles, upsets, upsets_more", "Before this release flagged results were compared with a random FAILSAFE value, one per run, for IPv4 and IPv6 keys only (upsets, upsets_more). Flagged egress results were compared only in scrub_load, with the verdict read from the block at its reset value, which is the same for every profile. failsafe_profiles gives the three profiles three different verdicts in each of three rounds, and flags every profile by a poisoned winner, an uncorrectable action word and a code table entry bad in both copies"
   "SECDED stores", "Shadow store, action store, rule table, counters and code table backing copy", "upsets, upsets_more, scrub_sram, errq, counters_upset, reencode_code_copy", "Read-back values, ECC outcomes and error queue records against the upset that the test forced"
   "Scrub period", "Every entry checked once per 2 ms at full load, a single-bit upset corrected within 2 ms", "scrub_target, scrub_load, scrub_rows, upsets", "Time from upset to repair and between two scrubber reads of a row against 128,000 cycles. scrub_load measured at most 32,048 cycles between reads and 61,046 cycles to repair (section 2.4). The engine took about 71% of the slots there, so the pass at the scrubber's guaranteed share alone is measured by unit/sc only"
   "Scrub races", "A delete on a row under correction wins, a scrub write-back never overwrites a newer word", "scrub_races, broadcast_slot, shadow_store_race, action_store_race, scrub_shadow_race, reencode_r29", "Rows, shadow words and action words after the race against the testbench's images. reencode_r29 measures the time from upset to repair of a row whose correction a COMMIT of a re-encode cancelled, against 128,000 cycles (section 2.9)"
   "Error queue", "32 records, repeat memory, overflow, drop count", "errq, regs, upsets, upsets_more, hard_fault_lookup", "Records against the upsets forced, counts and flags against the test's expectation"
   "Hit counters", "1,024 packet and byte counters, one update per cycle with forwarding, read-and-clear with no lost increment", "counters_random, counters_clear, counters_upset, delete_counters, counters_profiles", "Counts against a ledger of the model's answers. Before this release only IPv4 hits were counted against the model. counters_profiles counts IPv4, IPv6 and egress hits, with flagged results of a poisoned IPv6 pair and of an uncorrectable egress action word left uncounted"
   "Counters across rule commands", "DELETE keeps the counts, a refused INSERT leaves them, an INSERT with OK starts from zero, MODIFY and REENCODE keep them", "delete_counters, modify_counters, reencode_counters, noslot_counters, reencode_random", "Ledger of the model's answers. MODIFY, REENCODE and INSERTs refused with TABLE_FULL or NO_SLOT were not compared with the model before this release (reencode_random compares the block's counts before and after a quiet REENCODE)"
   "APB4 registers and direct access", "Register map, access types, strobes, PSLVERR, entry, action and code table commands", "regs, direct, sweep_access", "Register model of the test, rows and words read back against what was written"
   "Rings and AXI4 manager", "Command and completion rings in system memory over a 64-bit AXI4 port, phase tags, halts and restart", "ring_wrap, ring_errors, reset_cmd, rules_random", "Completion records against the model, AXI4 rules by the memory model's assertions"
   "Interrupt", "One level line from INT_STATUS and INT_ENABLE", "regs, ring_errors, errq, upsets, sweep_check, failsafe_profiles, cmd_uncorrectable, hard_fault_cmd", "INT_STATUS bits against the events that the test causes, irq against INT_ENABLE"
   "Reset under traffic", "Reset in mid traffic, quiet outputs, an access in the first cycle after reset", "reset_mid, reset_cmd, reset_scrub, reencode_reset, counters_upset, cover_reset_wait, sweep_access, random_init, reset_known", "Register values, swept contents and results after the reset against the model"
   "Backpressure", "Keys on valid and ready, AXI4 ready and response delays, a full completion ring", "All key tests, ring_wrap, rules_random", "Random gaps on key_valid, random AXI4 delays and stalls by the memory model, CPL_WAIT with unconsumed records"
   "Per-bank search gating", "Later work in the requirements", none, "Not built. The specifications define no register or port for it, so no test is possible"
   "Packet-length range, multi-match, policers, second IPv6 lookup", "Later work in the requirements", none, "Not built. key_frame_len is carried for the byte counts only"

9.3 Tests added by the audit
----------------------------

The tests below were written for the gaps of section 9.2, in
``dv/tests/dnb_tests_release.svh`` under the group ``DNB_TESTS_RELEASE``,
each on seeds 1 and 2 of ``tests.list``. Their rules are written by direct
access unless the test uses the rings. The group passes the open
simulator's front end (``--lint-only`` with ``DNB_TEST_BUILD`` and the
group defined), and its coverage build and runs have not been made.

.. csv-table::
   :header: Test, Checks
   :widths: 16, 84

   failsafe_profiles, "IPv4 on banks 0 and 1, IPv6 on the pairs 2 and 3 and 6 and 7, egress on banks 4 and 5, with single-entry rules on each. In three rounds FAILSAFE gives the profiles permit, deny and punt in turn, so no two profiles share a verdict and each profile has each verdict once. In each round a winning row of each profile is written poisoned (the odd row of the IPv6 pair in rounds 0 and 2, the even row in round 1), then a winning action word of each profile has two bits upset, then one entry of the active code bank has its parity bit and two bits of its backing copy upset, which the compare cannot repair. Keys of all three profiles are offered in every cycle, and every result must equal the model's answer, which carries the fail-safe verdict of the key's own profile. A code table upset of layer 1 must flag IPv4 and egress keys and no IPv6 key. Each case must have flagged keys by the model in every profile that it reaches, and ROW_ERROR, ACT_UNCORRECTABLE and CODE_ERROR must be set."
   counters_profiles, "The same binding, with random miss actions and fail-safe verdicts. Keys that each rule wins by the model, runs of one key and mixed keys of all three profiles, with frame lengths 0, 65535 and random, are offered in every cycle. A poisoned odd row of an IPv6 winner and a double-bit error in an egress winner's action word give flagged results, which must not be counted. Every rule ID is read and must equal the ledger of the model's answers, and three rules of each profile are read with CLEAR and again. At least one rule of each profile must be counted."
   cmd_uncorrectable, "All three profiles through the rings, with a key offered in every cycle. The rule table word of a live rule has two bits upset, and DELETE, MODIFY and INSERT of its ID must end in UNCORRECTABLE with nothing changed, while a MODIFY with a reserved bit set keeps MALFORMED RESERVED. The word of an unused ID is then upset, and INSERT, DELETE and MODIFY of it must end in UNCORRECTABLE. Once each word is restored, the commands complete with OK. Each word must be logged as an uncorrectable RULE_TABLE record, no record of another source may appear, and ERR_UNCORRECTABLE must be set."
   hard_fault_cmd, "Six IPv4 rules through the rings, each on a protocol of its own. One priority bit of a rule's row is held at the value that it was not written with, by the testbench in every cycle, so that the correction and the poisoning leave the parity error. The row must be logged exactly once as corrected, once as poisoned and once as a hard fault, with no other record. An INSERT posted then must complete with UNCORRECTABLE, and the rings must halt with RING_ERROR, CHANNEL and RESP zero, the command's ring index and the address of its record. The model does not see hard faults, so it is told the outcome through an uncorrectable rule table word of the new ID. The bit is then freed, the host writes the row again by direct access, RESTART clears HALTED, the same INSERT completes with OK, and every result under traffic equals the model's."
   hard_fault_lookup, "The binding of failsafe_profiles with direct-access rules. One priority bit of an IPv4 winner's row and of the odd row of an IPv6 winner is held stuck, and keys of all three profiles are offered in every cycle. Every key that either rule wins must be flagged with its profile's fail-safe verdict, through the correction, the poisoning and the hard fault, and each row must be logged once of each kind. Both rows are then written again with the bits still stuck, and each must read back poisoned with its parity error. Each of its three records must be logged again, or be missing only where an equal record was among the last four ARRAY records, and no record may repeat one of those. Once the bits are free and the rows are written again, the rows read back clean and no result is flagged. No record of another row or source may appear."
   reencode_counters, "A coded IPv4 rule C on source layer 0 and a coded rule D on destination layer 1, with rules of other protocols, through the rings and with a key offered in every cycle. A REENCODE widens C's slot from [1024, 4095] to [1024, 5000] and lists C, while D is left unlisted with its range. Reads of both under traffic before, right after and well after the command, one with CLEAR, and exact reads at the end are checked against the ledger built as in delete_counters. Both rules must be counted before and after the command, and C must win keys on the ports that its new range adds."
   noslot_counters, "IPv4 on bank 0 with the placement model. Rule W, on a protocol of its own, is inserted, hit by about half of the keys offered in every cycle and deleted. Random rules that fill the bank are drawn in reverse precedence order until the placement model alone refuses one with NO_SLOT before the bank is full. The rules ahead of it are inserted, and the refused rule goes in under W's ID and must end in NO_SLOT as the placement model gives. The deleted W's totals must read the same after the refusal, and a read with CLEAR must take them, against the ledger built as in delete_counters."
   modify_counters, "An IPv6 rule R on a bank pair beside IPv4 rules, through the rings, with R winning about half of the keys offered in every cycle. Two MODIFY commands under traffic, the second widening R's source range from [1, 6] to [1, 9], must keep the counts and go on counting. After a DELETE, an INSERT of R's ID with two ranges of [1, 65534] (900 row pairs) must end in TABLE_FULL and leave the final totals, and an INSERT with OK must read zero before its first hit. Every read is checked against the ledger built as in delete_counters, and counted results of R must lie before and inside both MODIFY windows."

The runs of ``make test-one TEST=NAME`` for these tests gave the results
below.

.. csv-table::
   :header: Test, Seed, Result
   :widths: 18, 8, 74

   failsafe_profiles, 1, "Passed. 4,500 keys, 1,409 flagged results, no mismatch"
   failsafe_profiles, 2, "Passed. 4,500 keys, 1,416 flagged results, no mismatch"
   counters_profiles, 1, "Passed. 8,010 keys, 5,721 counted and 123 flagged results, 63 rules counted (22 IPv4, 19 IPv6, 22 egress), 1,042 counter reads"
   counters_profiles, 2, "Passed. 8,023 keys, 5,215 counted and 127 flagged results, 63 rules counted (24 IPv4, 19 IPv6, 20 egress), 1,042 counter reads"
   modify_counters, 1, "Passed. 4,338 keys, 1,918 counted results of R, 488 before the first MODIFY and 43 and 37 inside the two MODIFY windows, 10 reads"
   modify_counters, 2, "Passed. 4,331 keys, 1,900 counted results of R, 466 before the first MODIFY and 49 and 38 inside the two MODIFY windows, 10 reads"
   cmd_uncorrectable, 1, "Passed. 19 commands, 6 UNCORRECTABLE, one uncorrectable RULE_TABLE record for each of the two words"
   cmd_uncorrectable, 2, "Passed. 19 commands, 6 UNCORRECTABLE, one uncorrectable RULE_TABLE record for each of the two words"
   reencode_counters, 1, "Passed. 5,020 keys, C counted 1,295 times (232 before the REENCODE, 209 inside its window, 392 results on the added ports), D 785 times"
   reencode_counters, 2, "Passed. 5,024 keys, C counted 1,285 times (198 before the REENCODE, 196 inside its window, 468 results on the added ports), D 837 times"
   noslot_counters, 1, "Passed. Rule 8 of 35 refused with NO_SLOT and 94 of 128 positions free, W counted 692 times"
   noslot_counters, 2, "Passed. Rule 3 of 27 refused with NO_SLOT and 122 of 128 positions free, W counted 662 times"
   hard_fault_cmd, 1, "Passed. Row 5 logged as corrected, poisoned and a hard fault within 226 cycles of the stuck bit, the INSERT UNCORRECTABLE with the rings halted, and OK after RESTART"
   hard_fault_lookup, 1, "Passed. 979 flagged results while the bits were stuck, one record of each kind per row before and after the rows were written again, 5,700 keys with no mismatch"
   hard_fault_lookup, 2, "Passed. 987 flagged results while the bits were stuck, one record of each kind per row before and after the rows were written again, 5,700 keys with no mismatch"
   hard_fault_cmd, 2, "Passed. Row 3 logged as corrected, poisoned and a hard fault within 226 cycles of the stuck bit, the INSERT UNCORRECTABLE with the rings halted, and OK after RESTART"

To show that the new checks can fail, five of the tests were run on seed 1
in a copy of the tree whose testbench was changed as listed below. Each
run failed. The RTL was not changed.

.. csv-table::
   :header: Test, Change to the copy, Outcome
   :widths: 18, 50, 32

   failsafe_profiles, "The model is given the IPv6 and egress fail-safe verdicts swapped, as a block that took the wrong profile's verdict would act", "Result mismatches from the first round of poisoned rows"
   counters_profiles, "The ledger leaves out IPv6 hits, as a block that did not count them would", "Every IPv6 rule's read differs from the ledger"
   modify_counters, "A read with CLEAR that the ledger does not see follows the first MODIFY, as a block that cleared the counts on MODIFY would", "The reads after the MODIFY fall outside the ledger's bounds"
   reencode_counters, "The same hidden read with CLEAR of D follows the REENCODE", "The reads of D after the REENCODE fall outside the ledger's bounds"
   noslot_counters, "A hidden read with CLEAR follows the NO_SLOT INSERT, as a block that cleared the counts before placing would", "The reads after the refusal give 0 packets where the ledger holds 692"

cmd_uncorrectable, hard_fault_cmd and hard_fault_lookup were not run this
way. Their status, record and halt checks compare with fixed expectations
of the specification, and their results with the model.

9.4 Weaknesses of the earlier checks
------------------------------------

The weaknesses below were found while the table was built. Each is either
closed by a test of section 9.3 or still open, as stated.

.. csv-table::
   :header: Weakness, State
   :widths: 60, 40

   "broadcast_upset and the tests of section 2.4 (scrub_races, broadcast_slot, scrub_load) read the fail-safe verdict that they expect from the FAILSAFE register of the block, at its reset value, which gives deny to every profile. A block that took the verdict of the wrong profile would pass them", "Closed by failsafe_profiles"
   "Flagged egress results were compared only in scrub_load, with the verdict of the block's register, and no code table error on an egress key was compared with the model", "Closed by failsafe_profiles"
   "Hit counts of IPv6 and egress rules were never compared with the model", "Closed by counters_profiles"
   "reencode_random compares the counts that the block gives before and after a quiet REENCODE, so its expected values come from the block", "Closed by reencode_counters for one listed and one unlisted coded rule. reencode_random keeps its own check"
   "Counter wrap at 2^40 packets and 2^48 bytes", "Open at the top level. unit/hc checks it. A top-level test would need a counter word preset with check bits, whose code the specifications do not give"
   "An INSERT refused with NO_SLOT over unread counts was not run", "Closed by noslot_counters"
   "A hard fault in a row that lookups win, and the UNCORRECTABLE completion and halt that it causes, were not run at the top level", "Closed by hard_fault_lookup and hard_fault_cmd"
   "UNCORRECTABLE of INSERT, DELETE and MODIFY from a rule table word was not run", "Closed by cmd_uncorrectable"

