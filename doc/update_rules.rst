.. ============================================================================
.. update_rules.rst : rule management rules for the update units
.. ============================================================================

=========================================
Danube-ACL Rule Management Specification
=========================================

1 Rule State
============

Rules are managed on chip by the update engine, the re-encode sequencer, the
scrubber and error manager, and the hit counters, which are built to the
rules given here. The engine executes rule commands one at a time and in
ring order, and every array operation it needs takes one maintenance slot.
The re-encode sequencer executes REENCODE commands in the same order and has
the engine carry out each array operation that it needs (section 4).

A rule is held in the stores below.

.. csv-table::
   :header: Store, Contents per rule, Changed by

   Array rows, "One row (or row pair) per entry with value, mask, priority, rule ID, version, poison, parity and state", "Row write, MOVE, COMMIT, RETIRE, SWAP"
   Shadow rule store, "Value, mask, priority, rule ID and version of each row, with SECDED", "Row write, MOVE destination"
   State mirror, "A copy of every row state in the same three-bit code", "The same operation as the array, in the same cycle"
   Rule table, "Live version, priority, expansion count and encoding of both port fields, plus pending fields for a re-encode", "Engine and sequencer"
   Action store, "Action word at {version, rule ID}", "Engine, sequencer, direct access"
   Hit counters, "40-bit packet and 48-bit byte count per rule ID", "Lookups, host read-and-clear, INSERT"

A tag broadcast (COMMIT, RETIRE or SWAP) acts in one slot on every row whose
rule ID and version equal its tag. Because the tag is stored in every row, an
upset of a row's rule ID or version changes which rule the row answers to.
Section 2 keeps broadcasts to the rule's own rows.

2 Broadcasts and Row Errors
===========================

2.1 Host view
-------------

Every command acts on exactly the rows of its own rule, also while rows of the
array are in error. When rows are in error at the moment a command needs a
broadcast, the command completes later by the time taken to repair them, and
otherwise as it would without the error. Each repair is logged in the
error queue as a corrected row error.

2.2 Design rules
----------------

The engine and the sequencer follow these rules for every COMMIT, RETIRE and
SWAP, including the RETIRE of a rollback. The scrubber follows the rules on
repair, which it applies whether a broadcast waits or not.

1. A broadcast is issued only in a slot in which ``ta_err_any`` is low.
2. Every row whose ``ta_row_fault`` is set, and which is not a recorded hard
   fault, is repaired ahead of the scrub pass, the lowest row first. The
   contents come from the shadow word, the state from the mirror and the
   poison bit from the mirror's two copies. The scrubber is granted every
   slot that the engine leaves idle, so a waiting broadcast is delayed by
   about two slots per row in error.
3. The array applies no broadcast in a slot in which ``ta_err_any`` is
   high, and the mirror holds it under the same condition, so a rule is
   never partly committed or retired. Despite rule 1 this happens when an
   upset lands in the broadcast slot itself. If ``ta_err_any`` is high in
   the cycle after the broadcast slot, the rows in error are repaired and
   the same broadcast is issued again. A held broadcast always meets this
   condition, because its slot carried no repair. Repeating is safe because
   COMMIT, RETIRE and SWAP leave a row that they have already changed as it
   is.
4. The array applies no broadcast to a row whose ``ta_row_error`` is set,
   and the mirror follows the same rule. Together with rules 1 and 3 this
   affects only poisoned rows (rule 5). Poison does not raise
   ``ta_err_any``, so a poisoned row never holds a broadcast.
5. A PENDING or VALID row with a parity error whose shadow word is
   uncorrectable is poisoned. It is rewritten with its present contents,
   poison set, good parity and its mirror state, and the shadow word is
   rebuilt from the same contents. It flags every lookup that it wins, no
   broadcast changes it, and the error queue records it as poisoned with its
   row number. It stays until the host rewrites the row by direct access
   while the engine is paused. A FREE row in the same case is rewritten
   with its present contents and good parity, without poison.
6. A row that is still in error one cycle after its correction has been
   written is poisoned. If it is still in error after the poison write, it
   is recorded as a hard fault, logged once and left out of the repair
   order until its contents are written again. ``sc_ue_hard_fault`` is high
   while some row has a fault and every such row is a recorded hard fault.
   The engine then completes the waiting command with UNCORRECTABLE, without
   its broadcast, and halts the rings with the interrupt raised. The engine
   therefore never waits without bound.
7. When the scrubber finds a PENDING or VALID row with good parity whose
   rule ID or version differs from its shadow word, it reads the rule table
   word of the shadow's rule ID. The correction keeps the row's state only
   if that word has IN_USE set and the shadow's version as its live
   version, or if ``ue_sc_cmd_active`` names the shadow's rule ID and
   version. Otherwise it writes the row FREE with the shadow contents. An
   uncorrectable rule table word poisons the row instead. The correction
   also keeps the row's state when the sequencer reports the shadow's rule
   ID as listed (``rs_sc_listed``) with the shadow's version as its new
   version (``rs_sc_version``). A tag upset of two bits, which parity cannot
   see, then cannot bring back a deleted rule. The engine must clear IN_USE
   no later than the slot of a delete's RETIRE, and must drive
   ``ue_sc_cmd_*`` for every rule that it writes under its pending version,
   the PLACE of a re-encode included.
8. The engine and direct access have a row's shadow word written no later
   than the grant of the row write or MOVE that fills the row. A correction
   is made only from reads taken after the last change of its row. Any write, state write or MOVE of the row by another requester, any
   broadcast on the rule ID in the row or in its shadow word, and any other
   write of its shadow word make the scrubber read the row and the word
   again. A shadow write-back of the scrubber is dropped in the same way.
9. An illegal entry of the mirror is rewritten from the array in a cycle
   without an array operation, when the row has no fault. When both copies
   of a state are illegal, the row is poisoned with state VALID.

A two-bit upset that turns a row's tag into the tag of another rule can still
let a broadcast for that other rule act on the row before the scrub pass
reaches it. This is a known limit of row parity.

3 Placement and Moves
=====================

3.1 Host view
-------------

An INSERT or MODIFY moves existing entries of its own profile only. Every
moved entry overlaps the entry whose row it frees, which is either an entry
of the new rule or another moved entry, and no command makes more moves than
there are existing entries that its rule overlaps. A moved entry stays
searchable throughout its move. A rule that cannot be placed within these
limits is rejected with NO_SLOT and leaves none of its own entries behind.
Moves already made keep every lookup result and are not undone.

With single-range inserts and deletes at the same rate at 90% occupancy, the
engine must sustain 50,000 inserts per second while lookups run at
53.6 M lookups/s. This gives 1,280 cycles per insert, of which about 146
slots are the engine's. A 30-prefix insert uses 30 overlap searches, 30 row
writes and one COMMIT, and its delete one RETIRE, which leaves about 84
slots, or 42 moves at one overlap search and one MOVE each.

3.2 Design rules
----------------

Positions are numbered from 0 to PSIZE - 1 through the profile's banks in
ascending bank order and then row order, so position p lies in row p mod ROWS
of the profile's (p / ROWS)-th bank. For IPv6 the positions are the rows of
the even bank of each pair, and a position is free only when both of its rows
are FREE. A position whose even row is FREE and whose odd row is not counts as
an entry of another rule, with the priority and rule ID held in its even row.
It is never moved, because no overlap search reports it. PSIZE is ROWS times
the number of the profile's banks (pairs for IPv6). Distances between
positions are counted in positions, so a bank that belongs to another profile
lies between two neighbouring positions without adding to their distance.

The moves of a command are limited by its budget vector BV, which holds one
bit per row of the array. A position's bit is that of its row (the even row
for an IPv6 pair). BV is cleared when an INSERT, a MODIFY or a REENCODE
starts, and the PLACEs of a REENCODE share it (section 4.4, rule 10). The
rules below set and move its bits.

* A step 1 search that reported no row in error sets the bit of every
  position that it reported, in P and in F alike. No other search sets a
  bit.
* A MOVE writes the bit of its source position into its destination
  position and clears the bit of the source.
* A row write of the rule's own entry clears the bit of its position.

The budget B is the population count of BV over the whole array. A moved
entry carries its bit, so B counts every entry once, however often it is
reported or moved, and B never exceeds the number of entries of other rules
that the command's entries overlap. M is the number of MOVE operations that
the command has made.

An entry may be moved when all of the conditions below hold.

* Its position is not free, and its rule ID differs from that of the rule
  being placed. The rule's PENDING entries, and during a MODIFY or a PLACE
  the rows of its other version, therefore never move. The pinned old
  entries of the other rules of a REENCODE are VALID and may move.
* Its row has no parity error, no illegal state and no poison, and for IPv6
  neither row of its pair has.

An entry that the command has already moved may be moved again, and each of
its moves counts in M. This choice is made in section 3.3. Whether the rule
overlaps the entry does not matter, except for the first candidate of a
chain, which is hi or lo and so always overlaps the entry being placed.

A new entry is placed by rank. Its rank r is the number of the
profile's positions that are not free, hold an entry of another rule and
precede it in precedence (priority, then rule ID), found from the
precedence output of its own overlap search. For the entries of the rule
being placed, r also counts the entries of the rule already written by the
command. The command's scale is fixed when its first entry is placed:

* USED is the number of positions of the profile that are not free at that
  moment, and E the number of entries of the rule (pairs for IPv6). For a
  PLACE of a re-encode, E is the number of its new entries.
* SCALE = floor(PSIZE x 65,536 / (USED + E)), found by a divider that steps
  one quotient bit a cycle. USED + E never exceeds PSIZE after the free-row
  check, and is at least 1.

The rank position of an entry of rank r is
t = min(floor((2r + 1) x SCALE / 131,072), PSIZE - 1), the middle of the
r-th of USED + E equal shares of the profile. The precedence output of the
entry's own search also gives ab, the last position that holds an entry of
another rule preceding the entry, and af, the first position that holds an
entry of another rule following it. The target of a new entry in its window
is chosen as follows.

* When ab and af both exist, the free position of the window nearest t, and
  the lower of two positions at the same distance.
* When only ab exists, the first free position of the window after ab, or
  the first free position of the window when none lies after ab.
* When only af exists, the last free position of the window before af, or
  the last free position of the window when none lies before af.
* When neither exists, the first free position of the window.

An entry that precedes or follows every entry of the other rules is
therefore packed next to them, and the others are spread by rank.

The engine places the rule's entries one at a time, in the order of the
expansion, with source prefixes in the outer loop and destination prefixes in
the inner loop, each in ascending order. Each entry is placed as follows.

1. The entry is searched in overlap mode with its value and mask, the rule's
   priority and rule ID as precedence, the profile's banks and the pair flag
   for IPv6. Rows that carry the rule's own ID and are not FREE (the old
   version during a MODIFY, its poisoned rows included, and the entries
   already written) are left out.
   The rows left are split into P, those that precede the entry, and F,
   those that follow it, and their positions are set in BV.
2. hi is the last position in P and lo the first position in F. A missing
   hi lies before position 0 and a missing lo after position PSIZE - 1. The
   window of the entry is the positions strictly between hi and lo.
3. If the window holds a free position, the entry is written PENDING at its
   target, its shadow word first (for a pair the even row's word holds the low half and the odd
   row's word the high half).
4. Otherwise the engine tries chains. No chain starts unless M + 1 <= B. A
   down chain starts from the entry at
   lo when lo exists and may be moved, with the larger of lo and hi as its
   inner limit. An up chain starts from the entry at hi when hi exists and
   may be moved, with the smaller of hi and lo as its inner limit. The side
   tried first is the nearer one: with dd the distance from lo to the first
   free position after lo and du the distance from hi to the last free
   position before hi (unbounded where there is none), the down chain comes
   first when dd <= du. When the first chain fails or cannot start, the
   other is tried.
   When hi lies after lo, the inner limit of a down chain is instead the
   first free position after hi and that of an up chain the last free
   position before lo. Such a chain does not start when that position does
   not exist, and it leaves that position free for the entry.
5. A candidate's shadow words are read and it is searched in overlap mode
   with its own priority and rule ID, the profile's banks and the pair flag
   for IPv6, as the rule's own entries are searched. The rows of the
   candidate's own rule are left out, and the rows of the rule being placed
   are not. The search sets nothing in BV, P or F. The candidate's bound is
   the first row after it that it overlaps in a down chain, or the last row
   before it in an up chain, and its window is the free positions strictly
   between its inner limit and its bound. Where it has no bound, the window
   runs to the end of the profile on that side. With k the number of
   candidates in the chain, this one included, the engine goes on as
   follows.

   a. If the window holds a free position, the candidate moves to the
      farthest free position of its window, the last one in a down chain and
      the first one in an up chain.
   b. Otherwise, if the bound is a position of the profile, holds an entry
      that may be moved, lies beyond the inner limit (after it in a down
      chain, before it in an up chain), k < CHAIN_DEPTH and
      M + k + 1 <= B, the candidate is pushed on the chain stack. The entry
      at the bound is the next candidate, whether or not the rule overlaps
      it, with its own position as inner limit.
   c. Otherwise the chain fails. No entry of it has moved, and the stack is
      emptied. A bound that is not a position of the profile (a row of
      another profile's bank, or the odd row of a pair) therefore ends the
      chain, so no chain moves an entry of another profile or half of a
      pair.

   Once a candidate has moved, the candidates on the stack move in the reverse
   order of their search, each into the row that the move before it freed.
   That row was its bound, so the rows between are free of entries that it
   overlaps and no further search is needed. Step 2 is then repeated without a
   new search, and ab, af and t keep the values of the entry's own search. If
   the window holds a free position, the entry is placed by step 3, and
   otherwise step 4 is applied again to the new hi and lo.
6. When neither chain finds room, the command ends with NO_SLOT. One RETIRE
   of the new version frees the entries already written, and moves made are
   kept.
7. A MOVE writes the destination VALID and frees the source in one slot,
   after the destination's shadow words. The bit of BV goes from the source
   to the destination, and M is incremented. P or F, whichever holds the
   source, loses it and gains the destination. Because every destination
   lies inside the moved entry's own window, every row that it passes holds
   no entry of another rule that it overlaps, so the move keeps every
   lookup result.
8. BV takes positions only from a step 1 search that reported no row in
   error, because an upset row can appear to overlap the rule. An
   overlap search whose result reports a row in error in the profile's
   banks is repeated once ``ta_err_any`` is low, with ``ue_sc_repair_wait``
   held high while the engine waits. An uncorrectable shadow word of a
   candidate ends the command with UNCORRECTABLE after the RETIRE of step 6.
   A stacked candidate whose row has gone into error by the time it is to
   move waits in the same way. If its row is still in error once
   ``ta_err_any`` is low, it is poisoned and the command ends with NO_SLOT,
   and a hard fault ends it as in section 2.2, rule 6.
9. Every decision is made between two slots, in the cycles given by the
   Danube-ACL Microarchitecture, section 3.12.3, and no step searches a RAM.
   The rank is a population count in two registered stages, and B is a
   second population count of the same form over BV beside it, ready for
   the decision of step 4 that follows the search which set its bits. A
   MOVE does not change B. Whether an entry carries the rule's own ID is
   read from a vector of the rows that do, taken from the step 1 search and
   joined by every row that the command writes. The rank
   position one multiply by SCALE, ab and af come from a last-one and a
   first-one encoder on the precedence output of the search, and the target
   comes from two-stage first-one and last-one encoders on the window. The chain stack
   is a shift register of CHAIN_DEPTH - 1 rows.

The chain parameters and slot costs are listed below.

.. csv-table::
   :header: Item, Value

   CHAIN_DEPTH, "32 candidates in one chain (parameter of ``dnb_ue_place``)"
   Placement without moves, "2 slots (search and row write)"
   Chain of k candidates that finds room, "2k slots (k searches and k moves)"
   Chain of k candidates that fails, "k slots (searches only)"
   SCALE, "27 cycles of the divider before the first placement of a command"

A chain of k candidates that finds room makes k moves, and it was started
or grown only while M + k <= B, so M never exceeds B at any point of the
command, however deep its chains are or how often an entry moves. B never
exceeds the number of entries of other rules that the command's entries
overlap (for a REENCODE, the new entries of every listed rule), so neither
does M. The first candidate of a chain overlaps the entry being
placed, and each later candidate is the bound of the one before, which
overlaps it. Every moved entry therefore overlaps the entry whose row it
frees. A NO_SLOT completion reports ENTRIES as zero and MOVES as the moves
made.

The guarantees below follow from these rules.

1. An entry whose window holds a free position is placed without a move.
2. A rule that overlaps no entry of the profile is placed whenever the
   profile has as many free positions as the rule has entries, because the
   window of each of its entries is the whole profile.
3. A NO_SLOT leaves none of the rule's entries in the array, and the moves
   that it made keep every lookup result.
4. No command makes more moves than B, and no chain moves an entry of
   another profile, half of a pair or an entry of the rule itself.

Rank placement keeps the profile close to precedence order with the free
positions spread through it, so a later rule whose precedence falls between
two entries finds a free position between them without a move more often
than with packing. Because the budget limits the moves, an insert can still
end in NO_SLOT while the profile has free positions. The smallest such case
has X overlapping only f at position 5, which follows it, entries that X
does not overlap at positions 0 to 4, g overlapping f at position 6 and
positions 7 onwards free. B is 1 and X has no hi. The window of f holds no
free position, and pushing f to take g as the next candidate would give the
chain two candidates against B = 1, so the insert ends with NO_SLOT and no
partial state. The same layout in an IPv6
profile gives the same refusal, because f is counted once as a position.
In the smallest case refused by the earlier rules, X also overlaps p at
position 4, which precedes it, and q at position 3 overlaps p but not X. B
is then 2, the down chain moves g to the last free position and f to 6, and
X is placed at 5 with two moves.

3.3 Choice of the rules
-----------------------

The rules were chosen with the placement model of the testbench, which is
written from this section and runs alone under ``make place-model``. The
target makes its self-checks first, among them the smallest refusal of
section 3.2 in an IPv4 and an IPv6 profile, the case refused by the earlier
rules and now placed with two moves, the R22 case of the Danube-ACL Design
Review, a chain across an egress bank and an entry moved twice. For
re-encoding it checks the R26 case of the same review as a single listed
rule, which is refused with NO_SLOT and leaves every row as it was, the
same rule placed with two moves after an earlier listed rule of the egress
profile has added to the command's budget, and the pinned old entry of one
listed rule moved by the chain of the next. The figures below were measured
by ``make place-model PLACE_ARGS=large`` over the loads listed below.

.. csv-table::
   :header: Load, Contents

   Fill, "Rules inserted in precedence order and in reverse order into an empty profile of one bank and of eight banks until the first refusal, for five rule sets (random rules as the testbench draws them, the same with at most eight entries and with one entry, rules that all overlap one another and rules that overlap nothing), 20 seeds. The figure is the number of the 20 cases whose first refusal is TABLE_FULL in every seed"
   Re-encode, "5,000 REENCODE commands, five on each of 1,000 seeds, on 36 rules spread over the three profiles"
   Dense re-encode, "1,500 REENCODE commands, five on each of 300 seeds, with every profile filled to 85% to 88% before each and only rules listed whose new entries fit"
   Completion, "For each occupancy of 70%, 80%, 85% and 90% and each list of 4, 12 and 36 rules, 500 REENCODE commands, five on each of 100 seeds. Every profile is filled to the occupancy with rules of at most eight entries before each command. The listed rules are drawn at random from the live rules and recoded against the active tables, as in the dense load, and a rule is kept only while the new entries of its profile fit the free positions"
   Traffic, "5,000 rounds, 200 on each of 25 seeds, of one DELETE and single-range INSERTs back to 90% occupancy of eight banks"
   Move, "A 30-entry rule inserted ahead of 90 rules in one bank, 500 seeds with the testbench's rules and 500 with rules that all overlap"

Slots per insert counts every slot of the traffic rounds, the DELETE, the
refused INSERTs and the searches of failed chains included, and divides it
by the INSERTs that completed OK. It is held against the budget of about
146 slots of section 3.1. Moves per insert is taken over the same INSERTs.
Every re-encode load was run under three budgets (per listed rule, one
budget in list order and one budget with a search pass), which are compared
further below. Each re-encode figure of the first two tables gives the
three in that order.

The chain rules were compared with the targets of section 3.2, as listed
below. The move load gives the rules placed with the testbench's rules and
with rules that all overlap.

.. csv-table::
   :header: Chains, Fills to TABLE_FULL, Re-encode NO_SLOT, Dense re-encode NO_SLOT, Traffic NO_SLOT, Moves per insert, Slots per insert, Move load placed

   "Earlier rules, only entries that the rule's searches reported, each once", 17 of 20, "2,175, 2,359, 2,359", "1,500, 1,500, 1,500", 18.1%, 1.39, 22.7, 6 and 0
   "Through each bound under the budget, each entry once", 17 of 20, "1,776, 2,047, 2,039", "1,479, 1,496, 1,496", 14.3%, 1.98, 23.5, 6 and 0
   "Through each bound under the budget, moved again (chosen)", 17 of 20, "1,150, 349, 259", "904, 268, 197", 9.5%, 2.60, 24.2, 25 and 11
   "The same with CHAIN_DEPTH 64", 17 of 20, "1,150, 349, 259", "855, 147, 64", 9.5%, 2.60, 24.2, 23 and 8

An entry that the command has moved may move again, with every move
counted in M. When one move per entry is allowed, a chain that leaves the
window full has to start again from the entry that it has just moved,
which may not move again, so the entry is refused. Under the budget of
each listed rule, allowing the second move saves 626 of the 1,776
re-encode refusals and 575 of the 1,479 dense re-encode refusals. Under
the budget of the whole command, which also keeps the moved entries of
every listed rule from moving again, it saves 1,698 of 2,047 and 1,228 of
1,496. It also lowers the traffic NO_SLOT rate from 14.3% to 9.5% and
places 19 and 11 more rules of the move load, at a cost of 0.6 moves and
0.7 slots per insert. The limit of section 3.1 holds in either case,
because every move counts against the budget. A CHAIN_DEPTH of 64 saves
49 dense re-encode refusals under the budget of each listed rule and 121
of 268 under the budget of the command, but no refusal of the re-encode
or traffic loads, and it places fewer rules of the move load. The chain
stack keeps 32 candidates.

The targets chosen with the earlier rules were measured again under the
chosen chains, as listed below.

.. csv-table::
   :header: Targets, Fills to TABLE_FULL, Re-encode NO_SLOT, Dense re-encode NO_SLOT, Traffic NO_SLOT, Moves per insert, Slots per insert, Move load placed

   "Rank targets, candidates to their rank position", 4 of 20, "645, 145, 86", "862, 296, 226", 8.5%, 3.05, 24.9, 0 and 0
   "Targets by window shape, candidates to their rank position", 14 of 20, "2,557, 992, 671", "820, 254, 194", 17.7%, 3.64, 28.1, 39 and 0
   "Rank targets, candidates to the farthest position", 4 of 20, "608, 124, 81", "869, 306, 249", 10.3%, 2.83, 25.0, 19 and 9
   "Targets by window shape, candidates to the farthest position", 15 of 20, "2,701, 1,085, 748", "867, 301, 242", 19.0%, 3.52, 28.1, 44 and 11
   "Rank targets skewed towards an open side", 17 of 20, "2,085, 721, 448", "839, 244, 188", 10.9%, 2.97, 25.6, 37 and 0
   "Ends packed, candidates to their rank position", 17 of 20, "1,135, 355, 258", "840, 199, 134", 9.0%, 2.74, 24.4, 13 and 0
   "Ends packed, candidates to the farthest position (chosen)", 17 of 20, "1,150, 349, 259", "904, 268, 197", 9.5%, 2.60, 24.2, 25 and 11
   "Ends packed, rank position for the first rule of a profile", 4 of 20, "674, 178, 124", "962, 406, 337", 9.8%, 2.71, 24.5, 22 and 6
   "Middle of the window, CHAIN_DEPTH 8", 4 of 20, "834, 264, 167", "1,491, 1,486, 1,486", 18.7%, 3.87, 28.9, 144 and 89

The targets are kept. Rank targets refuse fewer sparse re-encodes but give
up 13 of the fill cases, because rules loaded in precedence order crowd the
end of the profile (finding R21 of the Danube-ACL Design Review). Ends
packed with candidates at their rank position refuses slightly fewer
commands of the traffic load and 199 against 268 dense re-encodes under
the command budget, but places fewer rules of the move load. Candidates
keep the farthest position, which needs no rank for their searches.

The budget of a REENCODE was then chosen under the chosen chains and
targets. Under a budget per listed rule, as before, BV and M are cleared
at every PLACE, and the refusals of the listed rules compound over the
list. The other two budgets keep BV and M over the whole command (section
4.4, rule 10). In list order each PLACE sets the bits of its own new
entries, so a listed rule may spend the bits of the rules ahead of it but
not of those behind it. A search pass would instead search every new entry
of every listed rule once before the first PLACE, at one slot each, and set
BV from every clean search. The pass runs before any listed rule is pinned.
Its search of a new entry, pinned to the opposite phase, leaves out the
rows of the entry's own rule and sees every other entry as it is then, the
old entries of the other listed rules unpinned and no new entry of any
rule. It therefore counts the old entries of the other listed rules that
the entry overlaps but for the phase bit, as the step 1 searches of a
listed rule do for the rules behind it. The model has no row errors, so
every search of the pass is clean.

The three budgets are compared below. Slots per completed REENCODE counts
the searches, row writes and moves of every command of the load, refused
commands included, and divides them by the commands that completed OK. The
pins, broadcasts and list reads are the same under every budget and are
left out.

.. csv-table::
   :header: Budget, Re-encode NO_SLOT, Slots per completed re-encode, Dense re-encode NO_SLOT, Slots per completed dense re-encode

   "Each listed rule, cleared at every PLACE", "1,150 of 5,000", 262.9, "904 of 1,500", 576.7
   "The command, set in list order (chosen)", "349 of 5,000", 242.7, "268 of 1,500", 416.4
   "The command, set by a search pass first", "259 of 5,000", 361.5, "197 of 1,500", 460.3

The completion rate, the share of the REENCODE commands of the completion
load that ended OK, is listed below with the slots per completed REENCODE.
Each cell gives the budget of each listed rule, the command's budget in
list order and the command's budget with a search pass, in that order.

.. csv-table::
   :header: Occupancy, Listed rules, Completion rate, Slots per completed REENCODE

   70%, 4, "92.4%, 97.8%, 99.4%", "65.0, 66.8, 77.6"
   70%, 12, "78.2%, 93.8%, 96.2%", "211.0, 199.8, 231.3"
   70%, 36, "42.8%, 87.6%, 88.8%", "910.9, 605.3, 715.9"
   80%, 4, "86.2%, 94.6%, 98.0%", "85.2, 84.7, 97.6"
   80%, 12, "65.2%, 91.0%, 95.2%", "290.6, 258.1, 284.6"
   80%, 36, "24.8%, 82.4%, 83.8%", "1,638.6, 816.4, 927.7"
   85%, 4, "83.4%, 93.4%, 96.6%", "103.9, 101.2, 111.9"
   85%, 12, "59.4%, 87.6%, 90.8%", "362.6, 296.9, 330.6"
   85%, 36, "14.6%, 65.5%, 67.9%", "2,738.1, 1,170.5, 1,320.0"
   90%, 4, "75.6%, 90.2%, 95.0%", "131.9, 126.1, 139.6"
   90%, 12, "45.8%, 82.2%, 86.6%", "486.1, 376.1, 411.0"
   90%, 36, "7.5%, 35.9%, 37.0%", "5,363.1, 2,211.8, 2,484.4"

At 90% occupancy a list of 36 rules whose new entries fit could not be
drawn in 165, 216 and 219 of the 500 rounds, so that row covers 335, 284
and 281 commands. At 85% the same happened in 1, 7 and 8 rounds.

The budget of the command in list order is chosen. Against a budget per
listed rule it removes 801 of the 1,150 re-encode refusals and 636 of the
904 dense ones, raises the completion rate in every cell of the completion
load, for a list of 36 rules at 85% from 14.6% to 65.5%, and spends fewer
slots per completed REENCODE in both re-encode loads and in every cell of
the completion load but one (70% and four rules, 66.8 against 65.0). The
search pass saves a further 90 re-encode and 71 dense re-encode refusals and
raises the completion rate by 1.1 to 4.8 points, but its searches cost more
than the refused commands that it saves. It spends 361.5 against 242.7 slots
per completed re-encode, 460.3 against 416.4 per completed dense re-encode,
and more in every cell of the completion load. Each refusal that it saves
costs about 6,400 extra slots in the re-encode load and 1,200 in the dense
load, where a completed command takes 243 and 416. A REENCODE holds off
every other rule command while it runs (section 4.1), so these slots are
time in which no insert is served. The pass would also need the sequencer to
expand and search every new entry before step 4. The engine therefore places
the listed rules in list order under one budget, with no search pass.

The chosen rules place every rule before TABLE_FULL in both orders for
single-entry rules, for rules that all overlap one another and for rules
that overlap nothing, and in precedence order for every rule set. Slots per
insert stay at 24.2 against the budget of about 146, of which 2.5 are spent
on refused INSERTs and failed chains. The refusals below remain.

* Reverse-order loads of multi-entry rules end in NO_SLOT as under the
  earlier rules, with up to 982 of 1,024 positions free on eight banks and
  98 of 128 on one bank. The first rule has no other rule to pack against,
  so its entries take the first free positions from position 0. A later
  rule that overlaps only the first of them finds no free position ahead
  of it, and the chain through its neighbour needs two moves against a
  budget of one, which is the smallest refusal of section 3.2. Placing the
  first rule at its rank position does not remove these refusals and loses
  the fills in precedence order.
* 349 of 5,000 re-encodes and 268 of 1,500 dense re-encodes end in
  NO_SLOT. In the dense load the 491 failed chains end 152 times at the end
  of the profile, 140 times at CHAIN_DEPTH, 130 times at the budget and 69
  times at a bound that does not lie beyond the inner limit. No completion
  of a REENCODE is promised, and the rate falls with occupancy and list
  length to 35.9% for 36 rules at 90%.
* 9.5% of traffic INSERTs end in NO_SLOT. The host refills the profile with
  further rules, and 90% occupancy is held at every round end.
* Only 25 and 11 of the 500 runs of each move load place the 30-entry
  rule. The
  30-entry INSERT makes 66 and 61 moves on average, within the 84 and 90
  entries that it overlaps on average, and a refusal keeps its moves.

4 Re-encoding
=============

4.1 Host view
-------------

A REENCODE command loads new code tables into the idle bank and rewrites
the entries of the rules that it lists under the opposite phase, flips the
phase and then removes the old entries, as the Danube-ACL Interface
Specification gives in section 8.7. Lookups run at full rate throughout, and
rules that are not listed keep their entries.

Once STATUS.PHASE has toggled, a REENCODE always runs to its end, whatever
happens on the AXI4 port. An error before the flip rolls the command back
and leaves the phase unchanged. The command buffer must stay unchanged until
the completion is posted. If the completion write itself fails, the rings
halt with the interrupt raised as for any AXI error, the re-encode still
ends, and STATUS.PHASE shows that the flip took place.

A REENCODE excludes every other change of the tables. The block starts a
command only while both the engine and the sequencer are idle, so no rule
command runs beside a REENCODE. STATUS.PAUSED stays clear while a REENCODE
runs, so CODE_CMD and PHASE_CTRL writes are refused and a manual flip never
meets a re-encode.

4.2 Sequence
------------

The sequencer runs the six steps below in order. The checks are made in the
order of the Danube-ACL Interface Specification, section 8.7, and the first
one that fails ends the command with its status.

1. The eight table records of the buffer are read, and all 256 slots are
   written to the idle bank and its SECDED backing copy through the code
   table port. A valid slot is checked against the previous valid slot
   of its layer before it is written (TABLE_ORDER).
2. The list is read one record at a time. For each entry the reserved bits
   are checked, the rule table word of its rule ID is read, and the fields
   are checked against the rule's profile. The entry of each coded field is
   read back from the idle bank and must equal the field's range. The
   rule's expansion count is added to the sum of its profile, and the rule
   is marked in ``listed`` with its new version in ``version``. Every rule
   of ``coded`` that is not listed is then read. The entries of its coded
   fields in the active bank and in the idle bank must be equal in valid,
   LO and HI, or the command ends with LIST_MISSING. A code table entry
   read in this step that has a parity error is read again from its
   backing copy (design rule 8).
3. Each profile's sum is compared with the engine's free count of that
   profile (row pairs for IPv6), and a larger sum ends the command with
   TABLE_FULL. Nothing has been written to the array yet.
4. The list is read again and one PLACE is issued for each entry in list
   order. PLACE pins the rule's entries to the active phase, writes the new
   entries under the opposite phase and the rule's other version, copies
   the action word, writes the pending fields of the rule table word and
   commits the new version. Before its PLACE each entry's rule must be
   marked in ``listed`` and not in ``placed``, and after the last PLACE the
   CRC-32 of the list entries read in this step must equal that of step 2.
   Either failure ends the command with LIST_CHANGED (design rule 9).
5. The flip is requested from the range encoder, which checks the idle bank
   first. The sequencer then waits 16 cycles (DNB_DRAIN_CYCLES), so that
   every key of the old phase has left the lookup pipeline.
6. Pass A issues a RETIRE of the old version of every listed rule. Pass B
   then issues an UNPIN of the new version and a SETTLE for every listed
   rule. The vectors are cleared, and the completion is posted no earlier
   than 16 cycles after the last RETIRE.

The engine serves one of these operations at a time. The request is held
until the engine answers it, and a new request starts only in a later cycle.

4.3 Vectors
-----------

The sequencer keeps five 1,024-bit vectors in flip-flops, one bit per rule
ID. The rules of a vector are walked in ascending rule ID with a two-stage
priority encoder, and no list or table in RAM is searched. The vectors are
listed below.

.. csv-table::
   :header: Vector, Set, Cleared

   ``listed``, "Step 2, when an entry passes its checks", "At the completion"
   ``version``, "Step 2, with the opposite of the rule's live version", "At the completion"
   ``placed``, "Step 4, when the rule's PLACE is requested", "At the completion"
   ``committed``, "Step 4, when the rule's PLACE ends with OK", "At the completion"
   ``coded``, "Every rule table write of the engine, to whether the rule is in use with a CODED field", "The same write, and reset"

4.4 Design rules
----------------

1. Each rule table word has pending fields for the new version and the new
   encoding of both port fields. They have meaning only while the rule's
   bit is set in ``listed``. A rollback therefore needs no clean-up of them.
2. Step 4 writes the pending fields of a listed rule together with its new
   entries, before its commit. The new version of each listed rule is also
   kept in ``version``.
3. After the flip the sequencer reads only on-chip state (the vectors, the
   rule table, the shadow store and the array) and issues no AXI read.
   Step 6 retires the version opposite to the one in ``version``, copies
   the pending fields into the live fields of the rule table word, and
   unpins the new entries in place from their shadow words.
4. An uncorrectable rule table word or shadow word found after the flip is
   logged, the operations of the other rules and of that rule still run from
   the vectors, and the completion reports UNCORRECTABLE with the phase
   flipped and ENTRIES as the new entries written.
5. Every old entry is retired before the first new entry is unpinned. A new
   entry was placed while it was pinned to the opposite phase, where it
   overlaps no pinned old entry of another listed rule, so its position
   says nothing of its order against those entries. Once unpinned, it would
   overlap them, possibly in the wrong order. This holds also for an old
   entry that a chain has moved. With the list A, B, C, a chain of C can
   move b, an old entry of B, past a', a new entry of A that b does not
   overlap while a' is pinned. Were a' unpinned before B's old version is
   retired, a' and b would overlap out of priority order. Retiring all old
   entries in pass A leaves none of them when pass B starts.
6. A failure before the flip rolls back in two passes for the same reason.
   Pass A retires the new version of every rule in ``committed``. Pass B
   then unpins the old version of every rule in ``placed``, because a PLACE
   that failed may already have pinned the old entries of its rule. The
   completion reports ENTRIES as zero and MOVES as the moves made, which
   are kept. A failed flip check counts as such a failure and gives
   UNCORRECTABLE.
7. A failure of steps 1 to 3 leaves nothing in the array to roll back, and
   the vectors are cleared at its completion. Tables already written to the
   idle bank stay there, where no lookup uses them.
8. Every code table read of step 2 returns the entry with its parity error
   flag. When the flag is set, the sequencer repeats the read from the SECDED
   backing copy, which returns the corrected value and flags a double-bit
   error. Without a flag the copy's value takes the place of the entry, and
   with one the command ends with UNCORRECTABLE under rule 7. The sequencer
   writes neither copy and logs nothing, because the compare of the backing
   copy logs and repairs the entry within its pass (Danube-ACL Interface
   Specification, section 4.6). A read
   that ignored the flag would turn one upset of an active entry into a
   LIST_MISSING refusal of a correct list.
9. Step 4 issues a PLACE only for a rule that step 2 marked in ``listed``
   and that is not yet in ``placed``. The rollback of rule 6 finds new
   entries only through ``committed`` and ``placed`` and the versions in
   ``version``, which step 2 sets for listed rules alone. A PLACE of a rule
   that a changed list named in step 4 only would leave its new entries
   pinned to the opposite phase after the rollback, where the next flip
   would make them visible. The CRC compare after the last PLACE then finds
   every other change within 32 consecutive bits, and a rule placed from a
   changed field is removed by the same rollback.
10. Every PLACE is placed under the rules of section 3.2, and the PLACEs of
    one REENCODE share a single budget. BV and M are cleared when the
    REENCODE starts and never between listed rules. BV is set by the clean
    step 1 searches of the new entries of every listed rule placed so far
    and carried by every MOVE, and M counts every MOVE of the command, so a
    chain of a later rule may spend the bits set by an earlier one, also
    when the two rules lie in different profiles. The command therefore
    moves no more entries than the distinct entries that its new entries
    overlap. No search pass sets BV ahead of the first PLACE (section 3.3).
    The rows of the rule being placed, its PENDING new entries and its old
    entries pinned to the active phase under its live version, carry its
    rule ID and never move. A pinned old entry of another listed rule is
    VALID in the active phase and may be moved like any VALID entry. MOVES
    of the completion is M, the sum of the moves of every PLACE.
11. CHAIN_DEPTH bounds every chain of a PLACE, as for an INSERT. A REENCODE
    whose new entries pass the free-row check of step 3 can still end in
    NO_SLOT, because the old entries keep their rows until step 6 and the
    last new entries of a long list meet a nearly full profile. No
    completion is promised, and the completion rate against occupancy and
    list size is given in section 3.3.

5 Counters of a Deleted Rule
============================

5.1 Host view
-------------

A DELETE does not clear the counters of its rule. The counts that the host
reads for a rule ID in each case are listed below.

.. csv-table::
   :header: After, Counts read for the rule ID

   DELETE completed, "Final totals of the deleted rule, including every lookup that matched it, until they are read and cleared or the ID is inserted again"
   Read-and-clear of a deleted ID, "The final totals, which are then zero"
   INSERT of the ID completed with OK, "Zero when the rule becomes visible, then its own hits only"
   "INSERT rejected with MALFORMED, EXISTS, TABLE_FULL or NO_SLOT", Unchanged
   MODIFY or REENCODE of the rule, "Unchanged, counting goes on"

The host that needs the final totals of a deleted rule must read them before
it inserts a rule with the same ID.

5.2 Design rules
----------------

1. DELETE retires the rule and posts its completion only after every lookup
   accepted before the RETIRE slot has written its counter increment. That
   is the lookup latency plus the depth of the counter pipeline.
2. INSERT clears both counters of its rule ID through the counter pipeline
   after its entries and action word are written and before its COMMIT. No
   lookup can match the ID between the clear and the COMMIT, because its
   entries are still PENDING. The new rule therefore starts from zero.
3. An INSERT rejected with MALFORMED, EXISTS, TABLE_FULL or NO_SLOT clears
   nothing, because the clear comes after the last check that can give
   these.

6 Commands During Initialization
================================

Direct commands and BANK_BIND writes that arrive during the initialization
sweep wait and then execute, as the Danube-ACL Interface Specification gives
in section 5.3. The rule-management units follow the same order. The engine
fetches no command and the scrubber starts no pass before the sweep ends. A
command producer index written during the sweep is kept, and its commands
are fetched once the sweep has ended.
