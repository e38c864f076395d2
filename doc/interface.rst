.. ============================================================================
.. interface.rst : Danube-ACL interface specification
.. ============================================================================

=====================================
Danube-ACL Interface Specification
=====================================

1 Overview
==========

Danube-ACL classifies packet header fields against a table of 1,024 ternary
entries of 160 bits, or 512 double-width entries of 320 bits for IPv6. One key
is searched per cycle on a single clock of 64 MHz. The table is split into
eight banks of 128 rows, and each bank is bound at run time to one of three
profiles (IPv4 ACL, IPv6 ACL or egress ACL). A result leaves a fixed number of
cycles after its key was accepted, so results are always in key order.

The lookup pipeline runs in frames of eight cycles. Seven cycles of each frame
search a key and the eighth is a maintenance slot, in which one table write,
read or broadcast is executed. The key port accepts at most seven keys in
every eight cycles, which is 56 M lookups/s at 64 MHz.

Rules are managed by the block. The host places rule commands in a command
ring in system memory, and the block fetches them over its AXI4 manager port,
executes them one at a time in ring order while lookups go on at full rate,
and writes a completion record for each into a completion ring (section 8).
APB4 carries configuration, status, the hit counters, the error queue and a
direct access path to entries, action words and code tables for bring-up.

2 Ports
=======

Every port is synchronous to ``clk`` and sampled on its rising edge.

2.1 Clock and reset
-------------------

The clock and reset ports are listed below.

.. csv-table::
   :header: Port, Dir, Width, Description

   clk, in, 1, "Block clock, 64 MHz nominal"
   rst_n, in, 1, "Asynchronous reset, active low, released through an internal two-flop synchronizer"
   irq, out, 1, "Level interrupt, high while any enabled INT_STATUS bit is set"

2.2 Key input
-------------

The parser presents one header-field bundle per key with a valid/ready
handshake. A key is accepted on a rising edge where ``key_valid`` and
``key_ready`` are both high. ``key_valid`` may be asserted and dropped freely,
and the bundle is sampled only on the accepting edge.

.. csv-table::
   :header: Port, Dir, Width, Description

   key_valid, in, 1, "Bundle valid"
   key_ready, out, 1, "Key accepted on this edge if valid"
   key_ip_version, in, 1, "0 IPv4, 1 IPv6"
   key_direction, in, 1, "0 ingress, 1 egress"
   key_src_addr, in, 128, "Source address, IPv4 in bits 31:0"
   key_dst_addr, in, 128, "Destination address, IPv4 in bits 31:0"
   key_src_port, in, 16, "Source port"
   key_dst_port, in, 16, "Destination port"
   key_protocol, in, 8, "Protocol or IPv6 next header"
   key_tcp_flags, in, 6, "TCP flags in header order, URG ACK PSH RST SYN FIN from bit 5 to bit 0"
   key_frag_flags, in, 2, "Fragment flags, copied into the key"
   key_ingress_port, in, 4, "Ingress port number"
   key_egress_port, in, 4, "Egress port number"
   key_vlan_id, in, 12, "VLAN ID"
   key_vlan_pri, in, 3, "VLAN priority"
   key_frame_len, in, 16, "Frame length in bytes (carried for later use, not part of any key)"
   key_tag, in, 16, "Returned unchanged with the result"

``key_ready`` is low while the block is in reset, while the initialization
sweep runs (section 7), and in one cycle of every eight. That cycle is the one
whose key would reach the array in the maintenance slot. It is otherwise high
and does not depend on ``key_valid``.

2.3 Result output
-----------------

A result is presented for one cycle with ``res_valid`` high. There is no ready,
because a result cannot be held back.

.. csv-table::
   :header: Port, Dir, Width, Description

   res_valid, out, 1, "Result valid"
   res_tag, out, 16, "Tag of the key"
   res_profile, out, 2, "Profile of the key (0 IPv4, 1 IPv6, 2 egress)"
   res_hit, out, 1, "An entry matched"
   res_rule_id, out, 10, "Rule ID of the winning entry, zero on a miss"
   res_action, out, 32, "Action word"
   res_error, out, 1, "An error was detected on this lookup and res_action is the fail-safe action"

A key accepted on rising edge n produces ``res_valid`` high at rising edge
n + 10. The key is registered on edge n and passes nine pipeline stages
(S1 to S9), the last of which is the result register loaded on edge n + 9.
The latency L = 10 is fixed, independent of traffic, table contents or
maintenance activity, and results leave in the order of their keys.

2.4 APB4 completer
------------------

The configuration port is an APB4 completer with a 12-bit byte address and
32-bit data. Only aligned word accesses are decoded and ``paddr[1:0]`` is
ignored. ``pprot`` is ignored.

.. csv-table::
   :header: Port, Dir, Width, Description

   apb_psel, in, 1, "Select"
   apb_penable, in, 1, "Access phase"
   apb_pwrite, in, 1, "Write"
   apb_paddr, in, 12, "Byte address"
   apb_pwdata, in, 32, "Write data"
   apb_pstrb, in, 4, "Write byte strobes"
   apb_pprot, in, 3, "Protection, ignored"
   apb_prdata, out, 32, "Read data"
   apb_pready, out, 1, "Transfer complete"
   apb_pslverr, out, 1, "Transfer refused or address unmapped"

Register accesses complete in the first access cycle. A write to a command
register or to BANK_BIND completes no earlier than the second access cycle,
also when it is refused, and a command register holds ``apb_pready`` low until
its command has finished (section 5.3). While the
block is in reset ``apb_pready`` is low.

2.5 AXI4 manager
----------------

The AXI4 manager port has 40-bit addresses, 64-bit data and 4-bit IDs, with the
five standard channels (``axi_aw*``, ``axi_w*``, ``axi_b*``, ``axi_ar*``,
``axi_r*``). It carries the command fetches, completion writes and re-encode
buffer reads of section 8, and nothing else.

The transactions are listed below. Every burst is INCR with 8-byte beats
(``axsize`` 3) and ID 0, and is aligned to its own length, so no burst crosses
a 4 KB boundary.

.. csv-table::
   :header: Transaction, Channel, Length, Address

   Command fetch, "AR, R", "16 beats (``arlen`` 15)", "CMD_BASE + 128 x index"
   Completion write, "AW, W, B", "2 beats (``awlen`` 1), ``wstrb`` 0xFF", "CPL_BASE + 16 x index"
   Re-encode buffer read, "AR, R", "16 beats (``arlen`` 15)", "BUF_ADDR + 128 x n (section 8.7)"

At most one read burst and one write burst are outstanding at a time. The
block follows the AXI4 handshake rules on every channel and accepts any delay
of ``awready``, ``wready``, ``arready``, ``rvalid`` and ``bvalid``. Write data
may be offered before or after the address is accepted. ``rready`` and
``bready`` are low while the reset is asserted (section 7), and every beat of
a started burst is eventually accepted. A response of OKAY or EXOKAY is a
success, and SLVERR or DECERR is an error (section 8.6). An error on any beat
of a read burst fails the whole burst, and the remaining beats are still
accepted. A buffer read waiting for the read channel goes ahead of a command
fetch waiting for it.

A completion write offers its address and its first data beat on the same
edge. ``rready`` is high from the edge on which ``arvalid`` rises until the
sixteenth beat is accepted, and ``bready`` from the edge on which ``awvalid``
rises until the response is accepted. A read burst ends on its sixteenth
beat, so ``rlast`` is not used. ``rid`` and ``bid`` are not checked, because
only ID 0 is issued.

3 Classification
================

3.1 Profiles and banks
----------------------

The profile of a key is fixed by its bundle. Ingress IPv4 keys (version 0,
direction 0) use the IPv4 profile, ingress IPv6 keys the IPv6 profile, and all
egress keys the egress profile.

Each bank is bound to one profile or to none by BANK_BIND. IPv6 entries are
double width and use the same row of an even bank 2k and the odd bank 2k + 1,
which must both be bound to the IPv6 profile. A key whose profile is disabled
in PROFILE_EN, or which has no bank, misses and returns the profile's miss
action with ``res_error`` low.

3.2 Key formats
---------------

The key builder copies the bundle into one of three key formats and adds the
phase bit and the range codes. The IPv4 and egress keys are 160 bits and are
searched in every bank of their profile. The IPv6 key is 320 bits. Its bits
159:0 are searched in the even bank of a pair and bits 319:160 in the odd bank.

The IPv4 and egress keys are laid out as below. Fields are given by their
lowest bit.

.. csv-table::
   :header: Bits, IPv4 key, Egress key

   0, Phase, Phase
   32:1, Source address 31:0, "Source address 31:0, zero for IPv6 packets"
   64:33, Destination address 31:0, "Destination address 31:0, zero for IPv6 packets"
   80:65, Source port, Source port
   96:81, Destination port, Destination port
   104:97, Protocol, Protocol
   111:105, Source port code layer 0, Source port code layer 0
   118:112, Source port code layer 1, Source port code layer 1
   125:119, Destination port code layer 0, Destination port code layer 0
   132:126, Destination port code layer 1, Destination port code layer 1
   138:133, TCP flags, TCP flags
   140:139, Fragment flags, Fragment flags
   144:141, Ingress port, Egress port
   156:145, VLAN ID, VLAN ID
   159:157, VLAN priority, "IP version at bit 157, bits 159:158 zero"

The IPv6 key is laid out as below.

.. csv-table::
   :header: Bits, IPv6 key

   0, Phase
   128:1, Source address
   256:129, Destination address
   272:257, Source port
   288:273, Destination port
   296:289, Next header
   303:297, Source port code layer 0
   310:304, Destination port code layer 0
   314:311, Ingress port
   315, TCP SYN
   316, TCP ACK
   317, TCP RST
   319:318, Fragment flags

3.3 Entries and matching
------------------------

An entry holds a value and a mask of the key's width. A mask bit of one makes
the bit don't-care, and a mask bit of zero requires the key bit to equal the
value bit. Besides value and mask, each row holds a 16-bit priority, a 10-bit
rule ID, a version bit, a poison bit, a parity bit and a state (FREE, PENDING
or VALID). Only VALID rows and rows whose state code is illegal take part in
a search. A double-width entry matches when both of its rows match their half
of the key, and it is reported at the even row. The parity bit covers value,
mask, priority, rule ID, version and poison. The state is protected by its own
code, in which a single upset always gives an illegal code. An error in either
row of a double-width entry counts as an error of the entry.

Among the matching entries of the key's profile the one at the earliest
position wins. Position order is bank order (the profile's banks in ascending
index) and then row order. Software must place entries so that position order
is precedence order wherever entries overlap. Precedence is priority 0 first,
and among equal priorities the lower rule ID first.

3.4 Range codes
---------------

The source and destination ports each have two layers of range codes. A layer
holds up to 64 disjoint ranges in slots 0 to 63. The code of a port in a
layer is j + 1 for the range in slot j that contains it, and 0 when no range
of the layer contains it. The code tables have two banks, one per phase. A
key is built in S1 with the tables of the phase active in that cycle, and its
phase bit is set to that phase. An entry that uses a coded range leaves the
port bits don't-care and cares about the 7 code bits of its layer. Entries
normally leave the phase bit don't-care.

A layer is well formed when its valid slots are slots 0 to n - 1 for some n,
each valid slot has lo <= hi, and hi of slot j is below lo of slot j + 1.
Every code table entry carries a parity bit. A key whose profile is enabled
and has a bank, and for which any entry of a layer that its key format
carries (both layers for IPv4 and egress, layer 0 for IPv6) in the active bank
has a parity error, is flagged (section 3.5).

3.5 Results and errors
----------------------

The result action is chosen as below, from the first matching line.

.. csv-table::
   :header: Condition, res_hit, res_rule_id, res_action, res_error

   "Profile disabled or without a bank", 0, 0, Miss action of the profile, 0
   "Code table parity error in a used layer", as searched, "as searched, 0 on a miss", Fail-safe action, 1
   "Winner has a parity error, an illegal state or poison", 1, as stored, Fail-safe action, 1
   "Winner's action word has an uncorrectable error", 1, rule ID, Fail-safe action, 1
   "Hit", 1, rule ID, "Action word at {version, rule ID}, single-bit errors corrected", 0
   "Miss", 0, 0, Miss action of the profile, 0

A rule field that a key format does not carry (VLAN fields and the TCP flags
other than SYN, ACK and RST for IPv6, VLAN priority for egress) cannot be
matched in that profile and must be written don't-care. An egress key of an
IPv6 packet carries zero in its address fields.

The action word's bits 1:0 hold the verdict (0 permit, 1 deny, 2 punt to the
CPU). Bits 31:2 are not interpreted by the block. The fail-safe action of a
profile is the action word whose verdict is the profile's FAILSAFE field and
whose other bits are zero.

The action store holds 2,048 words at address {version, rule ID}, with the
version in bit 10. Each word carries SECDED. A single-bit error is corrected
in the result and a double-bit error flags the lookup.

4 Register Map
==============

4.1 Summary
-----------

Registers are 32 bits wide at the offsets below. An access to an offset not
listed completes with PSLVERR, returns zero and changes nothing. A write to a
read-only register completes with PSLVERR and changes nothing. A read of a
write-only register returns zero without error. Writes to read/write
registers honour ``apb_pstrb`` byte by byte. INT_STATUS bits 7:0 are cleared
only by a write whose ``apb_pstrb[0]`` is set, and bits 9:8 only by one whose
``apb_pstrb[1]`` is set. A write to a command register (ENTRY_CMD,
ACTION_CMD, CODE_CMD, PHASE_CTRL) must set all four strobes, and is otherwise
refused with PSLVERR. CNT_CMD is a command register as well. RING_CTRL is not
a command register, and its RESTART bit acts when ``apb_pstrb[0]`` is set.
Bits not listed read as zero and ignore writes.

A write of CMD_SIZE, CPL_SIZE, CMD_PROD or CPL_CONS completes in the second
access cycle, also when it is refused, because its check depends on the data.
The strobes are applied first, and the merged value of the register's field
is the one checked (section 8.1).

.. csv-table::
   :header: Offset, Name, Access, Reset, Description

   0x000, ID, RO, 0x444E4241, "Block identifier"
   0x004, VERSION, RO, 0x00010000, "Major version in 31:16, minor in 15:0"
   0x008, CTRL, RW, 0x00000001, "Bit 0 PAUSE: engine paused"
   0x00C, STATUS, RO, 0x00000002, "Bit 0 INIT_DONE, bit 1 PAUSED, bit 2 PHASE"
   0x010, PROFILE_EN, RW, 0x00000000, "Bit p enables profile p (0 IPv4, 1 IPv6, 2 egress)"
   0x014, BANK_BIND, RW, 0x00000000, "Bits 2b+1:2b bind bank b (0 none, 1 IPv4, 2 IPv6, 3 egress)"
   0x018, FAILSAFE, RW, 0x00000015, "Bits 2p+1:2p fail-safe verdict of profile p"
   0x020, MISS_ACTION0, RW, 0x00000001, "Miss action word of the IPv4 profile"
   0x024, MISS_ACTION1, RW, 0x00000001, "Miss action word of the IPv6 profile"
   0x028, MISS_ACTION2, RW, 0x00000001, "Miss action word of the egress profile"
   0x030, INT_STATUS, RW1C, 0x00000000, "Interrupt causes, write one to clear"
   0x034, INT_ENABLE, RW, 0x00000000, "Interrupt enables, same bits as INT_STATUS"
   0x100 to 0x110, ENTRY_VALUE0 to 4, RW, 0, "Staging value, word i holds bits 32i+31:32i"
   0x120 to 0x130, ENTRY_MASK0 to 4, RW, 0, "Staging mask, one means don't-care"
   0x140, ENTRY_META, RW, 0, "Staging priority, rule ID, version, poison and state"
   0x144, ENTRY_CMD, WO, \-, "Direct entry command"
   0x148, ENTRY_STATUS, RO, 0, "Outcome of the last entry read"
   0x150, ACTION_DATA, RW, 0, "Action word to write, or the word last read"
   0x154, ACTION_CMD, WO, \-, "Direct action command"
   0x158, ACTION_STATUS, RO, 0, "Outcome of the last action read"
   0x160, CODE_BOUNDS, RW, 0, "Range bounds, lo in 15:0, hi in 31:16"
   0x164, CODE_CMD, WO, \-, "Direct code table command"
   0x168, CODE_STATUS, RO, 0, "Outcome of the last code table read"
   0x16C, PHASE_CTRL, WO, \-, "Bit 0 FLIP: make the idle code bank active"
   0x200, CMD_BASE_LO, RW, 0, "Command ring base, address bits 31:7 in bits 31:7"
   0x204, CMD_BASE_HI, RW, 0, "Command ring base, address bits 39:32 in bits 7:0"
   0x208, CMD_SIZE, RW, 0, "Records in the command ring, 0 (off) or 2 to 1,024, in bits 10:0"
   0x20C, CMD_PROD, RW, 0, "Command producer index, written by the host, bits 9:0"
   0x210, CMD_CONS, RO, 0, "Command consumer index, the next record to fetch, bits 9:0"
   0x220, CPL_BASE_LO, RW, 0, "Completion ring base, address bits 31:4 in bits 31:4"
   0x224, CPL_BASE_HI, RW, 0, "Completion ring base, address bits 39:32 in bits 7:0"
   0x228, CPL_SIZE, RW, 0, "Records in the completion ring, 0 (off) or 2 to 1,024, in bits 10:0"
   0x22C, CPL_PROD, RO, 0x00010000, "Completion producer index in bits 9:0, phase tag of the next record in bit 16"
   0x230, CPL_CONS, RW, 0, "Completion consumer index, written by the host, bits 9:0"
   0x240, RING_STATUS, RO, 0, "Bit 0 HALTED, bit 1 FETCHING, bit 2 CPL_WAIT"
   0x244, RING_CTRL, WO, \-, "Bit 0 RESTART: leave the halted state"
   0x248, RING_ERR_INFO, RO, 0, "Last AXI error: bits 1:0 CHANNEL (0 fetch, 1 completion, 2 re-encode buffer), bits 3:2 RESP, bits 25:16 ring index (the completion ring slot for CHANNEL 1, the command ring index otherwise)"
   0x24C, RING_ERR_ADDR_LO, RO, 0, "Start address of the failed burst, bits 31:0"
   0x250, RING_ERR_ADDR_HI, RO, 0, "Start address of the failed burst, bits 39:32 in bits 7:0"
   0x300, CNT_CMD, WO, \-, "Counter read, RULE_ID in bits 9:0, bit 16 CLEAR"
   0x304, CNT_PKT_LO, RO, 0, "Packet count read, bits 31:0"
   0x308, CNT_PKT_HI, RO, 0, "Packet count read, bits 39:32 in bits 7:0"
   0x30C, CNT_BYTE_LO, RO, 0, "Byte count read, bits 31:0"
   0x310, CNT_BYTE_HI, RO, 0, "Byte count read, bits 47:32 in bits 15:0"
   0x314, CNT_STATUS, RO, 0, "ECC outcome of the last counter read, bit 0 CORRECTED, bit 1 UNCORRECTABLE"
   0x380, ERRQ_STATUS, RO, 0, "Bits 5:0 COUNT, bit 8 OVERFLOW, bits 31:16 DROPPED"
   0x384, ERRQ_DATA0, RO, 0, "Oldest error record, word 0"
   0x388, ERRQ_DATA1, RO, 0, "Oldest error record, word 1"
   0x38C, ERRQ_POP, WO, \-, "Bit 0 POP the oldest record, bit 1 CLEAR_OVERFLOW"

A write of PROFILE_EN, BANK_BIND, FAILSAFE or MISS_ACTION0 to 2 applies to
every key accepted after the cycle in which the write completes. A key in
flight may use the old or the new value of each of these registers.

4.2 Control and status
----------------------

CTRL.PAUSE holds the update engine. While it is set the block starts no
command fetch and no command. STATUS.PAUSED is set once CTRL.PAUSE is set, no
command is being executed, no AXI burst is outstanding and no completion waits
to be written. Completions held by a halt (section 8.6), one or two, do not
count, and a command whose completion is held has ended. PAUSED is set on the
edge after these conditions first hold together, and clears on the edge after
any of them stops holding (CTRL.PAUSE cleared among them). A RING_CTRL.RESTART written while PAUSED is set and
completions are held by the halt writes them as soon as slots are free. PAUSED
is then clear from the edge after the RESTART completes until the edge after
the one that accepts the last of their B responses, so a direct command
written in that time is refused. A command that waits for a completion slot
(section 8.1) has not started, so it does not hold PAUSED off. A command
fetched before the pause stays buffered and is executed after it. Direct
commands (ENTRY_CMD, ACTION_CMD, CODE_CMD, PHASE_CTRL), BANK_BIND writes and
writes of the ring base and size registers are accepted only while
STATUS.PAUSED is set, and are refused with PSLVERR otherwise.

STATUS.INIT_DONE is set when the initialization sweep ends and stays set until
the next reset. STATUS.PHASE is the active code bank.

4.3 Bank binding
----------------

A write to BANK_BIND completes with PSLVERR and changes nothing when any of
the following holds:

* STATUS.PAUSED is clear.
* A bank whose binding would change holds a row that is not FREE.
* The new value binds bank 2k to IPv6 without bank 2k + 1, or the reverse.

A write that does not change any binding is always accepted while paused.
The strobes are applied first and the merged value is the one checked.

4.4 Interrupts
--------------

INT_STATUS collects the causes below. A bit is set by its event and cleared by
writing one to it. When an event and a clearing write meet in one cycle the
bit stays set. ``irq`` is high while (INT_STATUS AND INT_ENABLE) is not zero,
and follows a change of either register on the same edge as the register.
RING_ERROR is set one edge after the edge that accepts the first failing beat
of a read burst, a failing B response or the OKAY response of a hard-fault
completion. One halt can therefore set it more than once when bursts in flight
fail as well. CPL is set one edge after each accepted OKAY response. ROW_ERROR
and CODE_ERROR are set one edge after the result register presents the flagged
result, on edge n + 10 for a key accepted on edge n (section 2.3).

.. csv-table::
   :header: Bit, Name, Set when

   0, INIT_DONE, "The initialization sweep has ended"
   1, ROW_ERROR, "A result was flagged because its winning row had a parity error, an illegal state or poison"
   2, ACT_CORRECTED, "A single-bit error was corrected in an action word (lookup or direct read)"
   3, ACT_UNCORRECTABLE, "A double-bit error was found in an action word (lookup or direct read)"
   4, CODE_ERROR, "A result was flagged because of a code table parity error"
   5, SHADOW_ERROR, "A direct shadow read found an ECC error, corrected or not"
   6, CPL, "A completion record has been written (B response OKAY)"
   7, RING_ERROR, "An AXI error response was received or a hard row fault was reported (section 8.6)"
   8, ERR_UNCORRECTABLE, "The error manager logged an uncorrectable error"
   9, ERRQ_OVERFLOW, "An error record was dropped because the error queue was full"

4.5 Hit counters
----------------

Each rule ID has a 40-bit packet count and a 48-bit byte count. A result adds
one packet and the key's ``key_frame_len`` to the counts of ``res_rule_id``
when ``res_valid``, ``res_hit`` are high and ``res_error`` is low. Misses and
flagged results are not counted. Counts wrap modulo 2^40 and 2^48.

A write to CNT_CMD reads the two counts of RULE_ID into CNT_PKT and CNT_BYTE,
and with CLEAR set it also sets both counts to zero in the same access of the
counter pipeline. The write holds ``apb_pready`` low until the values are
loaded, at most 32 cycles, and CNT_STATUS then holds the ECC outcome. CNT_CMD
is accepted whatever the state of CTRL.PAUSE. Every result counted by the
block is either in a value read with CLEAR or in the counts that remain after
it, and never in both, whichever cycles the results and the clear take.

The values read include every result presented on the result ports up to
and including the first access cycle of the CNT_CMD write, and no result
presented in the cycle in which ``apb_pready`` completes it or later. A result
presented between those cycles is either in the values read or in the counts
that remain. A CNT_CMD write without all four strobes completes with PSLVERR
in its second access cycle and reads and clears nothing. A CNT_CMD write
during the initialization sweep waits as given in section 5.3. CNT_PKT,
CNT_BYTE and CNT_STATUS keep their values until the next CNT_CMD write
completes without error.

A single-bit error in a counter word is corrected in the value read and in
the word, and reported to the error manager. A double-bit error sets
CNT_STATUS.UNCORRECTABLE, and the values read are undefined. The word then
keeps its error and drops increments until it is rewritten by a read with
CLEAR, which writes zero counts with good ECC. Each detection is reported to
the error manager, so a word with a double-bit error is reported again by
every access to it, counted results included, until it is cleared.

Every counter word is also read, corrected and rewritten by a background
scrub at least once in every 65,536 cycles (1.02 ms at 64 MHz), whatever the
traffic, so a single-bit upset is corrected within the specification's 2 ms
even in a counter that takes no hits. The scrub passes the counting pipeline
as an increment of zero, so a scrub that meets counted results or a
read-and-clear of the same rule ID never loses or repeats an increment.

Counts of a rule ID that is deleted and inserted again follow the Danube-ACL
Rule Management Specification, section 5. DELETE keeps the counts, and an
INSERT that completes with OK starts from zero.

4.6 Error detection and repair
------------------------------

Every array row is checked against its shadow word and against a second
copy of its state, which the block keeps in flip-flops and updates with the
same operations as the row. Rows are checked in a pass in ascending row
order, one row in each maintenance slot granted to the scrubber. The
scrubber is granted one slot in twelve while it requests and every slot that
the rule commands and direct access leave idle. A full pass of 1,024 rows
therefore takes at most 98,304 cycles (1.54 ms) while rule commands use
every other slot, and 8,192 cycles while they are idle. Each correction
written takes one further slot. The pass starts at row 0 three cycles after
the initialization sweep ends, and no row is checked before.

A row with a parity error or an illegal state code does not wait for the
pass. It is repaired in the next scrubber slot once the row in progress is
done, the lowest such row first. Rows waiting for a broadcast of a rule
command are repaired in the same way (Danube-ACL Rule Management
Specification, section 2.2). Every repair written is logged once. A row
that turns out to be a hard fault gives three records: its correction, its
poisoning and the hard fault.

Each repair is given below with the error queue record that it writes. The
record carries source, kind and the row number as location. A shadow
record names the row whose shadow word it concerns.

.. csv-table::
   :header: Error found, Repair, "Record (source, kind)"

   "Parity error or illegal state of a row", "Contents from the shadow word, state from the state copy, poison as last written", "ARRAY, CORRECTED"
   "Row differs from its shadow word with good parity (upset of an even number of bits)", "As above, found by the pass. FREE rows are compared on parity and state only", "ARRAY, CORRECTED"
   "Row state differs from the state copy", "State written from the copy", "ARRAY, CORRECTED"
   "Rule ID or version of a PENDING or VALID row differs from its shadow word, and the rule table does not show that rule and version in use", "Written FREE with the shadow contents", "ARRAY, CORRECTED"
   "As above, and the rule table word is uncorrectable", "Poisoned, contents from the shadow word", "ARRAY, POISONED"
   "Shadow word with a single-bit error", "Corrected word written back", "SHADOW, CORRECTED"
   "Shadow word uncorrectable, row parity good", "Shadow word rebuilt from the row", "SHADOW, CORRECTED"
   "Shadow word uncorrectable and a PENDING or VALID row with a parity error", "Row poisoned with its present contents, shadow word rebuilt from them", "SHADOW, UNCORRECTABLE and ARRAY, POISONED"
   "Row still in error after it was rewritten", "Row poisoned", "ARRAY, POISONED"
   "Row still in error after it was poisoned", "None, the row is a hard fault", "ARRAY, HARD_FAULT"
   "Illegal code in the state copy, row without error", "Copy written from the row", "MIRROR, CORRECTED"

A poisoned row keeps its state and has good parity. It flags every lookup that
it wins as in section 3.5, no broadcast changes it, and it stays until the
host rewrites it by direct access while the engine is paused. A rule command
that needs a broadcast while only hard faults are in error completes with
UNCORRECTABLE and halts the rings (section 8.6). A broadcast acts on each row
of an IPv6 pair alone. A RETIRE of a pair with one poisoned row therefore
leaves that row VALID and frees the other, so the pair matches no key, and its
position stays taken until the host rewrites the poisoned row. The record of
hard faults forgets a row when its contents are rewritten. If the row is still
in error then, it is repaired, poisoned and recorded again.

Requests on one row meet the scrubber as listed below. The scrubber never
changes a row after one of these without reading it again.

.. csv-table::
   :header: Meeting, Outcome

   "Row write, state write or MOVE of the row between the scrubber's read and its correction", "The command's row stands. The scrubber reads the row again and checks it anew"
   "COMMIT, RETIRE or SWAP on the rule ID that the row or its shadow word holds, in the same interval", "The broadcast's result stands, so a DELETE that lands on a row under correction leaves it FREE and a COMMIT leaves it VALID. The row is checked anew"
   "Shadow word written by a command or direct access after the scrubber read it", "The scrubber's write-back is dropped and the row is checked anew"
   "Direct READ_ROW or READ_SHADOW of a row under repair", "Either the old or the repaired contents, order free"

4.7 Error queue
---------------

Every memory error that the block detects is logged as a record in the error
queue, which holds 32 records. The oldest record is read from ERRQ_DATA0 and
ERRQ_DATA1 and is then removed by a write of one to ERRQ_POP.POP. Both words
read zero while the queue is empty, so ERRQ_DATA0.VALID tells whether a record
is present. Reads change nothing, and a record stays at the head until it is
popped.

Word 0 of a record (ERRQ_DATA0) has the fields below.

.. csv-table::
   :header: Bits, Field, Description

   3:0, SOURCE, "Store or table in error, listed below"
   5:4, KIND, "0 CORRECTED, 1 UNCORRECTABLE, 2 POISONED, 3 HARD_FAULT"
   7, VALID, "1 when the word holds a record"
   31:16, LOCATION, "Address of the word, row or entry in error"

Word 1 (ERRQ_DATA1) has the fields below.

.. csv-table::
   :header: Bits, Field, Description

   15:0, INFO, "Detail that depends on the source, listed below"
   31:16, TIME, "Bits 18:3 of a count of clock cycles since the end of reset, taken in the cycle in which the event arrived"

The sources and what they report are listed below. A field that the table
does not name reads zero.

.. csv-table::
   :header: SOURCE, Name, Reported when, LOCATION, INFO

   0, ARRAY, "The array scrubber finds a row in error or repairs it (Danube-ACL Rule Management Specification, section 2.2)", "Row, bank in 9:7", "As given by the array scrubber"
   1, SHADOW, "Any read of the shadow store (engine, array scrubber, direct access or scrub) finds an ECC error", Row, "Bits 6:0, lanes with an error"
   2, ACTION, "A lookup, a direct read or the scrub finds an ECC error in an action word", "{version, rule ID}, version in bit 10", "Bit 0, found by the scrub"
   3, RULE_TABLE, "A read or the scrub of the rule table finds an ECC error", Rule ID, "Zero"
   4, COUNTER, "A counter access or the scrub finds an ECC error", Rule ID, "Zero"
   5, CODE_TABLE, "The compare of a code table entry with its backing copy finds an error", "Bank in bit 8, field in bit 7, layer in bit 6, slot in 5:0", "Bit 0 parity error in the table, bit 1 table differs from the copy, bit 2 single-bit error in the copy, bit 3 double-bit error in the copy"
   6, MIRROR, "The array scrubber finds an illegal row state copy", Row, "As given by the array scrubber"

A SHADOW, ACTION, RULE_TABLE or COUNTER record has KIND CORRECTED for a
single-bit error and UNCORRECTABLE for a double-bit error. A CODE_TABLE
record is UNCORRECTABLE when the table entry has a parity error and its copy
a double-bit error, because neither copy can then be trusted. It is CORRECTED
otherwise, and the bad copy is rewritten from the good one.

Each source has a holding register for one record. The queue takes at most
one record per cycle from the holding registers, in round-robin order, so a
record enters the queue within six cycles of its event while the queue has
room. Records of one source stay in order. Records of different sources that
arrive close together may be queued in any order, and TIME orders them.

An event that equals, in SOURCE, KIND and LOCATION, one of the last four
records that its source logged is a repeat. A repeat is not logged and not
counted as dropped. This memory of logged records is cleared every 524,288
cycles (8.2 ms at 64 MHz), so an error that stays, such as a double-bit
action word that every lookup reads, is logged once and then again at most
once in each such period. Note that a source with more than four locations
in error at once can log the same location more often.

An event whose holding register still holds a record, because the queue is
full, is dropped. ERRQ_STATUS.DROPPED counts dropped events and stops at
65,535, ERRQ_STATUS.OVERFLOW is set, and INT_STATUS.ERRQ_OVERFLOW is set.
ERRQ_STATUS.COUNT is the number of records in the queue, from 0 to 32, and
does not count the holding registers.

A write to ERRQ_POP acts only when ``apb_pstrb[0]`` is set. POP removes the
oldest record, and a POP of an empty queue does nothing. CLEAR_OVERFLOW
clears OVERFLOW and DROPPED. Both bits may be written together. A drop in the
cycle of a CLEAR_OVERFLOW leaves OVERFLOW set and DROPPED equal to the events
dropped in that cycle. A record that enters the queue in the cycle of a POP
is kept. INT_STATUS.ERR_UNCORRECTABLE is set when a record whose KIND is not
CORRECTED is taken into a holding register, and not for a repeat. A reset
empties the queue and the holding registers, clears the repeat memory,
OVERFLOW and DROPPED, and restarts the TIME count.

The action store, the shadow store, the rule table and the code tables are
scrubbed in the background. A scrub read that finds a single-bit error writes
the corrected word back, unless the word was written after the scrub read, in
which case the newer word is kept. A double-bit error is logged and left for
software or the array scrubber. Each scrub has a guaranteed share of its
memory, so rule commands and direct access can slow a pass but never stop
it. A store scrub access that has waited one frame is served ahead of rule
commands and direct access, which wait for it. The scrub passes take the
times below, against the specification's limit of 2 ms (128,000 cycles). They
were measured by ``make test-one TEST=unit/srscrub``, ``make test-one
TEST=unit/rtab`` and ``make test-one TEST=unit/rebacking``, for the first
three stores with every other port requesting in every cycle that it can use.

.. csv-table::
   :header: Store, Words, Share, Longest pass, Measured pass

   Action store, "2,048", "One word per frame in the maintenance bubble, and one bubble in two at least while direct access or a command asks for every bubble", "16,384 cycles plus one frame per write-back or direct access, and never above 32,768 cycles plus one frame per write-back", "33,328 cycles"
   Shadow store, "1,024", "One word per frame, and one word in 16 cycles at least while the other ports ask for every cycle", "8,192 cycles while the other ports leave a cycle free in each frame, and never above 16,384 cycles plus one frame per write-back", "16,464 cycles"
   Rule table, "1,024", "One cycle in 16 whenever the scrub has work", "32,768 cycles", "16,528 cycles"
   Code table copy, 512, "One entry per frame", "4,096 cycles", "4,095 to 4,099 cycles"

A code table entry with a parity error flags the lookups that use its layer,
as section 3.5 gives, until the compare rewrites it from the copy, which
happens within one pass. The compare also rewrites an entry whose contents
differ from the copy with good parity, which a two-bit upset leaves.

5 Direct Access
===============

5.1 Entry staging and commands
------------------------------

ENTRY_VALUE, ENTRY_MASK and ENTRY_META stage one 160-bit row. ENTRY_META has
these fields.

.. csv-table::
   :header: Bits, Field, Description

   15:0, PRIORITY, "Priority, 0 highest"
   25:16, RULE_ID, "Rule ID"
   26, VERSION, "Version bit"
   27, POISON, "Poison bit"
   29:28, STATE, "0 FREE, 1 PENDING, 2 VALID, 3 illegal (read only)"

A write to ENTRY_CMD starts a command. Its fields are ROW in bits 9:0 and OP
in bits 17:16. With ROWS rows per bank (the ROWS parameter of
``dnb_acl_top``, 128 by default), ROW is bank x ROWS + row and must be below
8 x ROWS. With 128 rows the bank is in bits 9:7 and the row in bits 6:0.

.. csv-table::
   :header: OP, Command, Effect

   0, READ_ROW, "Loads the staging registers from the array row. ENTRY_STATUS gets the raw state code and the row's parity check"
   1, WRITE, "Writes the staged row into the array with its state, and its value, mask, priority, rule ID and version into the shadow store"
   2, READ_SHADOW, "Loads ENTRY_VALUE, ENTRY_MASK and the priority, rule ID and version fields of ENTRY_META from the shadow store, corrected. ENTRY_STATUS gets the ECC outcome"
   3, reserved, "Refused with PSLVERR"

A WRITE with STATE 3 is refused with PSLVERR, although STATE 3 can be staged
and read back. The parity bit is computed by the block. The row write takes effect in a maintenance slot. Every key accepted
after the cycle in which ``apb_pready`` completes the write sees the new row,
and keys in flight see either the old or the new row.

ENTRY_STATUS holds PARITY_ERR in bit 0, ECC_CORRECTED in bit 1,
ECC_UNCORRECTABLE in bit 2 and the raw 3-bit state code in bits 6:4 (FREE
000, PENDING 011, VALID 101, every other code illegal). A READ_ROW rewrites
the whole register with the ECC bits clear. A READ_SHADOW rewrites it with
PARITY_ERR and the state code clear, and leaves the POISON and STATE fields of
ENTRY_META unchanged. An uncorrectable shadow word is still loaded into the
staging registers, and the contents of its uncorrectable lane are undefined.
ECC_CORRECTED is set when any lane of the word was corrected and
ECC_UNCORRECTABLE when any lane was not. A WRITE leaves ENTRY_STATUS
unchanged. Any ECC error on a
READ_SHADOW sets INT_STATUS.SHADOW_ERROR.

5.2 Action and code table commands
----------------------------------

A write to ACTION_CMD with bit 16 set writes ACTION_DATA to the action word at
ADDR (bits 10:0, version in bit 10). With bit 16 clear it reads the word,
corrected, into ACTION_DATA, and ACTION_STATUS records CORRECTED (bit 0) and
UNCORRECTABLE (bit 1).

CODE_CMD addresses one code table entry by SLOT (bits 5:0), LAYER (bit 8) and
FIELD (bit 9, 0 source port, 1 destination port). With WRITE (bit 16) set it
writes CODE_BOUNDS and VALID (bit 12) into the idle bank. With WRITE clear it
reads the entry of the idle bank, or of the active bank when ACTIVE (bit 17) is
set, into CODE_BOUNDS, and CODE_STATUS records VALID (bit 0) and PARITY_ERR
(bit 1). Writes leave CODE_BOUNDS, CODE_STATUS and ACTION_STATUS unchanged,
and ACTIVE is ignored on a write.

A write of one to PHASE_CTRL.FLIP checks every layer of the idle bank. When all
are well formed (section 3.4) and free of parity errors, the idle bank becomes
active and STATUS.PHASE toggles before ``apb_pready`` rises. Otherwise the
write completes with PSLVERR and the phase is unchanged. The check takes about
70 cycles, and a code table command waits while it runs. A write with FLIP
clear does nothing and completes without error. Keys accepted after the
completing cycle use the new bank, and keys accepted before the PHASE_CTRL
write began use the old bank. A key accepted during the check uses one bank or
the other, and once a key has used the new bank no later key uses the old one.

5.3 Completion and collisions
-----------------------------

Command registers hold ``apb_pready`` low until the command has finished.
An entry command completes at the latest in its 21st access cycle. READ_ROW
and WRITE wait for a maintenance slot, and the slot that falls to the
scrubber, one in twelve (section 4.6), can make them wait a second frame.
During the initialization sweep every write to a command register, and every
write to BANK_BIND, holds ``apb_pready`` low until the sweep has ended. The
write is then checked (pause, strobes, fields, binding rules) and executed. A
command accepted during the sweep is therefore never undone by it. Reads of
these registers answer at once. Other registers
(ID, STATUS, INT_STATUS and the staging registers among them) answer at once
during the sweep.

Only one APB transfer is in progress at a time, so direct commands never meet
each other. Direct access and the update engine never meet, because commands
are accepted only while the engine is paused. A direct row write and the
lookups around it are ordered as given in section 5.1. A direct action write
and a lookup that reads the same word in the same cycle are ordered with the
write first. A code table write goes to the idle bank only, so it never
affects a lookup.

6 Timing and Throughput
=======================

The block runs at 64 MHz (15.625 ns). A key accepted on edge n gives its
result at edge n + 10, which is the specification's limit of 10 cycles. The key port accepts at most seven keys in each frame of
eight cycles, which is 56 M lookups/s at 64 MHz. Every key offered while
``key_ready`` is high is accepted without loss.

7 Reset and Initialization
==========================

``rst_n`` is the block's only reset and the block has a single clock domain.
Asserting ``rst_n`` clears all control state at once. ``key_ready``,
``apb_pready``, ``res_valid``, ``irq``, ``axi_rready``, ``axi_bready`` and
every AXI valid are low while the reset is asserted and while the internal
synchronizer holds it, which is two cycles after ``rst_n`` rises. Results of
keys in flight are lost.

After reset the block sweeps every storage location. Each array row is written
FREE with zero value, mask, priority, rule ID, version and poison, and every
action, shadow, rule table and counter word is written to the all-zero word,
which is a valid SECDED code word. The sweep ends on the 2,052nd rising edge
of ``clk`` after ``rst_n`` rises, whatever the number of rows per bank. During
it ``key_ready`` is low, STATUS.INIT_DONE is clear and command registers wait
as given in section 5.3. When the sweep ends, STATUS.INIT_DONE and
INT_STATUS.INIT_DONE are set on the same edge on which ``key_ready`` starts to
follow its frame pattern. The code tables are cleared by the reset itself to
invalid entries with zero bounds and good parity, and the phase is 0.

Register values return to their reset values and the staging registers to
zero. A reset abandons any AXI burst in flight, so the memory side must be
reset with the block. The rings start empty and unconfigured, and the engine
fetches no command before the sweep has ended. A CMD_PROD written during the
sweep is kept. A key or an APB access in the first cycle after the sweep ends is served
normally.

8 Rule Commands
===============

8.1 Rings
---------

The command ring holds CMD_SIZE records of 128 bytes from CMD_BASE, and the
completion ring CPL_SIZE records of 16 bytes from CPL_BASE. A ring whose size
is 0 is off. The host writes command records from index CMD_PROD on and then
advances CMD_PROD, modulo CMD_SIZE. The block fetches the record at CMD_CONS
whenever CMD_CONS differs from CMD_PROD, CTRL.PAUSE is clear, INIT_DONE is set
and the rings are not halted, and it advances CMD_CONS once the last beat has
arrived without error. It fetches at most one record ahead of the command in
execution, so a fetch overlaps the execution of the previous command. The
host must leave one record of the ring unused, because CMD_PROD equal to
CMD_CONS means that the ring is empty. A fetched record waits in the block
until it is started, so a fetch begins only when no fetched record is
waiting. RING_STATUS.FETCHING is set while a read burst (a command fetch or
a re-encode buffer read) is outstanding.

The block writes the completion of each command at CPL_PROD and advances
CPL_PROD once the B response is OKAY. The phase tag in each record is the
value of CPL_PROD bit 16 when it is written. It is 1 after reset and after a
write of CPL_BASE_LO, CPL_BASE_HI or CPL_SIZE, and toggles each time CPL_PROD
wraps to 0, so the host finds new records by their phase tag or by CPL_PROD.
The host advances CPL_CONS as it consumes records. The block never writes the
slot before CPL_CONS, so at most CPL_SIZE - 1 completions are unconsumed. It
starts a command only when a slot is free for its completion as well as for
every completion still waiting to be written. The free slots are
(CPL_CONS - CPL_PROD - 1) modulo CPL_SIZE, and none while CPL_SIZE is 0, so a
command waits while the completion ring is off. A command starts only after
the completion of the previous one has been posted. A completion is written
only while a slot is free, so a completion waits as well when the host moves
CPL_CONS back. RING_STATUS.CPL_WAIT is set, one cycle after the fact, while a
fetched command or a completion waits for a slot for these reasons and the
rings are not halted.

An accepted write of CMD_BASE_LO, CMD_BASE_HI or CMD_SIZE, whatever its
strobes, sets CMD_PROD and CMD_CONS to zero and drops a record fetched but not
yet started. An accepted write of CPL_BASE_LO, CPL_BASE_HI or CPL_SIZE,
whatever its strobes, sets CPL_PROD and CPL_CONS to zero, sets the phase tag
to 1 and drops every completion held by a halt, both when two are held. A
RESTART after such a write therefore writes no completion, and fetching
resumes at once when CTRL.PAUSE is clear. The commands whose completions were
dropped keep their effect. They are the commands whose INDEX lies between
that of the last completion read from the old ring and that of the first one
written to the new ring. These writes are accepted only while
STATUS.PAUSED is set. A size other than 0 or 2 to 1,024, and an index write of
a value not below the ring's size, are refused with PSLVERR. Index registers
may be written at any time. The size is taken from bits 10:0 and the index
from bits 9:0 after the strobes are applied, and higher bits are ignored.
While a ring's size is 0 every write of its index register is refused. A
refused write changes nothing.

8.2 Command record
------------------

A command record is sixteen 64-bit little-endian words W0 to W15. Bit n of
the record is bit n mod 64 of word n / 64. The fields are listed below.

.. csv-table::
   :header: Bits, Field, Description

   3:0, OPCODE, "1 INSERT, 2 DELETE, 3 MODIFY, 4 REENCODE (section 8.7). Every other value is refused"
   9:8, PROFILE, "0 IPv4, 1 IPv6, 2 egress. Ignored by DELETE"
   25:16, RULE_ID, "Rule ID, 0 to 1,023"
   47:32, PRIORITY, "Priority, 0 highest. Ignored by DELETE"
   63:48, TAG, "Returned in the completion"
   95:64, ACTION, "Action word of the rule"
   191:128, SRC_FIELD, "Source port field (section 8.3)"
   255:192, DST_FIELD, "Destination port field"
   575:256, VALUE, "Entry value in the profile's key format (section 3.2)"
   895:576, MASK, "Entry mask, one means don't-care"

Every other bit is reserved and must be zero. DELETE reads only W0, whose
reserved bits must still be zero. For the IPv4 and egress profiles bits
319:160 of VALUE and MASK are reserved. The key bits that the block fills in
are reserved in VALUE and MASK as well: the phase bit, the source and
destination port fields and every range code field of the profile's key
format.

8.3 Port fields and expansion
-----------------------------

Each port field word has LO in bits 15:0, HI in bits 31:16, MODE in bits
33:32, LAYER in bit 36 and CODE in bits 46:40. Its other bits are reserved.

.. csv-table::
   :header: MODE, Name, Entries written

   0, ANY, "The port and its code fields are don't-care. LO, HI, LAYER and CODE must be zero"
   1, RANGE, "The range [LO, HI] is expanded to its minimal prefix cover on the port bits, and the code fields are don't-care. LAYER and CODE must be zero"
   2, CODED, "The port bits are don't-care and the code field of LAYER holds CODE, whose range in the active code bank must be [LO, HI]. The other layer's code field is don't-care"
   3, \-, Refused

A rule is written as one entry for each combination of a source prefix and a
destination prefix, where an ANY or CODED field counts as one prefix. The
expansion count is therefore the product of the two fields' counts, at most
30 x 30 = 900. [1, 6] expands to 001, 01*, 10* and 110 on the low bits, and
[1, 65534] to 30 prefixes. An IPv6 entry takes a row pair. The phase bit of
every entry is don't-care.

8.4 Checks and status
---------------------

A command is checked in the order below, and the first failing check gives
its status. A refused command changes nothing that a lookup or a register can
see, and its completion reports ENTRIES and MOVES as zero. A NO_SLOT
completion reports ENTRIES as zero and MOVES as the moves made before the
placement failed, which are kept.

.. csv-table::
   :header: Order, Check, Status, REASON

   1, "OPCODE is not INSERT, DELETE, MODIFY or REENCODE", MALFORMED, "1 OPCODE"
   2, "A reserved bit of W0 is set", MALFORMED, "2 RESERVED"
   3, "PROFILE is 3 (INSERT, MODIFY)", MALFORMED, "3 PROFILE"
   4, "Any other reserved bit is set (INSERT, MODIFY)", MALFORMED, "2 RESERVED"
   5, "A field's MODE is 3", MALFORMED, "4 FIELD_MODE"
   6, "A RANGE or CODED field has LO above HI", MALFORMED, "5 RANGE_ORDER"
   7, "A CODED field names layer 1 in the IPv6 profile", MALFORMED, "6 LAYER"
   8, "A CODED field's CODE is 0 or above 64", MALFORMED, "7 CODE"
   9, "A VALUE bit is set where its MASK bit is set", MALFORMED, "8 VALUE_MASK"
   10, "A CODED field's entry in the active code bank is not valid, not [LO, HI] or has a parity error", MALFORMED, "9 CODE_TABLE"
   11, "The rule table word of RULE_ID is uncorrectable", UNCORRECTABLE, 0
   12, "INSERT of a rule ID in use", EXISTS, 0
   13, "DELETE or MODIFY of a rule ID not in use", NOT_FOUND, 0
   14, "MODIFY with another profile than the rule's", MALFORMED, "10 PROFILE_CHANGE"
   15, "The expansion count is above the profile's free rows (row pairs for IPv6)", TABLE_FULL, 0
   16, "An entry cannot be placed (section 8.5)", NO_SLOT, 0

Checks 1 to 15 are made before anything is written. The free rows of a
profile are the FREE rows of its banks, or for IPv6 the row pairs of its bank
pairs with both rows FREE. A MODIFY needs free rows for all its new entries,
because the old entries stay until the swap.

8.5 Execution and ordering
--------------------------

An INSERT writes its entries PENDING under the version that the rule ID did
not last use (version 1 for the first INSERT of a rule ID after reset), writes
the action word at {version, rule ID}, clears the rule ID's counters and makes
every entry VALID in one maintenance slot. A MODIFY writes the new entries and
action word in the same way under the other version and swaps the two versions
in one slot. A DELETE retires every entry of the rule in one slot and
completes once every lookup accepted before that slot has been counted.
Lookups run at full rate throughout, and the latency stays 10 cycles.

Each lookup sees every command either not at all or entirely. A key accepted
before the command's record was fetched sees the old table, a key accepted
after the completion's AW handshake sees the new table, and once a key has
seen the new table no later key sees the old one. A command with a status
other than OK leaves every lookup result as before.

Entries are placed so that overlapping entries keep precedence order. To make
room the block may move existing entries, each within the range of positions
where it keeps its order against every entry that it overlaps, and a moved
entry matches throughout its move. A command makes no more moves than the
number of existing entries that its rule overlaps. A rule that cannot be
placed within these limits completes with NO_SLOT. Its own entries are then
removed in one slot, and moves already made are kept. An INSERT or MODIFY that
ends in NO_SLOT leaves the action word at the unused version unchanged,
because the word is written after the last entry has been placed. The
completion's MOVES field counts the moves of the command.

8.6 Completion record and errors
--------------------------------

A completion record is two 64-bit words. Its fields are listed below, and
every other bit is zero.

.. csv-table::
   :header: Bits, Field, Description

   15:0, TAG, "TAG of the command"
   25:16, INDEX, "Command ring index of the command"
   35:32, STATUS, "0 OK, 1 MALFORMED, 2 TABLE_FULL, 3 NO_SLOT, 4 NOT_FOUND, 5 EXISTS, 6 UNCORRECTABLE, 7 BUS_ERROR"
   47:40, REASON, "MALFORMED reason, otherwise 0"
   73:64, RULE_ID, "RULE_ID of the command"
   89:80, ENTRIES, "Entries written (row pairs for IPv6), 0 for DELETE and refused commands"
   111:96, MOVES, "MOVE operations of the command"
   127, PHASE, "Phase tag"

An error response on a command fetch, a completion write or a re-encode buffer
read halts both rings. RING_STATUS.HALTED and INT_STATUS.RING_ERROR are set,
and RING_ERR_INFO and RING_ERR_ADDR record the channel, response, ring index
and burst address. A read burst halts the rings on its first failing beat,
records that beat's response and accepts the rest of the burst. When a read
burst and a completion write fail on the same edge, the completion write is
the one recorded. A buffer read is not issued while the rings are halted, and
counts as failed (section 8.7). A record whose fetch failed is not executed
and CMD_CONS stays on it. A command whose completion write failed keeps its
effect, and CPL_PROD stays on its slot. The completion is kept and written
again to that slot after the restart, unless a write of the completion ring
registers drops it first (section 8.1). While the rings are halted the block
fetches nothing, starts no command and writes no completion. The completion
of a command is taken from the update engine or the re-encode sequencer as
soon as the command ends, halted or not, so neither of them waits for a
completion slot. Up to two completions are held by the halt: the one whose write failed or waited when
the rings halted, and the one of the command in execution then, which runs to
its end. A burst whose ``arvalid`` or ``awvalid`` rises on or before the edge
that halts the rings has started, and runs to its end. A completion write that
then succeeds advances CPL_PROD as usual, and one that fails is recorded as a
further error.

Software restarts the rings by writing RING_CTRL.RESTART while HALTED is set.
HALTED clears and the held completions are written in order, one after the
other, the older at CPL_PROD and the other at the next slot, each only while a
slot is free.
Fetching resumes at CMD_CONS, and commands start again, once the B response of
the last of them has been OKAY. If one of these writes fails, the rings halt
again with the failed completion and any later one still held. A record
fetched before the halt is kept and started as usual. RING_ERR_INFO and
RING_ERR_ADDR keep their values until the next error. A RESTART while HALTED
is clear does nothing.

A row whose parity error stays after it has been poisoned (Danube-ACL Rule
Management Specification, section 2.2) is a hard fault. A command that waits
for it completes with UNCORRECTABLE and halts the rings in the same way, with
CHANNEL and RESP zero and the command's index. The rings halt on the edge that
accepts that completion's OKAY response, and RING_ERR_ADDR holds the address
of the command record (CMD_BASE + 128 x INDEX). A completion behind it stays
held.

8.7 Re-encode command
---------------------

A REENCODE command replaces both code banks' contents as seen by lookups,
while lookups run at full rate. It loads new code tables into the idle bank,
rewrites the entries of the rules whose encoding changes under the opposite
phase, flips the phase and then removes the old entries. Each key is
classified either entirely by the old tables and rules or entirely by the new
ones, and once a key has used the new tables no later key uses the old ones.
Rules that are not listed keep their entries, which match in both phases.
The layering (for example MSIS) is computed by host software.

The command record holds the fields below. Every other bit of the record is
reserved and must be zero, including PROFILE, RULE_ID and PRIORITY of W0.

.. csv-table::
   :header: Bits, Field, Description

   3:0, OPCODE, "4 REENCODE"
   63:48, TAG, "Returned in the completion"
   103:64, BUF_ADDR, "Byte address of the buffer, bits 6:0 zero"
   134:128, COUNT_SRC0, "Ranges in source layer 0, 0 to 64"
   142:136, COUNT_SRC1, "Ranges in source layer 1"
   150:144, COUNT_DST0, "Ranges in destination layer 0"
   158:152, COUNT_DST1, "Ranges in destination layer 1"
   170:160, LIST_LEN, "Entries in the list of changed rules, 0 to 1,024"

The buffer starts with the four code tables, each 64 slots of 32 bits in the
order source layer 0, source layer 1, destination layer 0, destination layer
1, which is 1,024 bytes. A slot word holds LO in bits 15:0 and HI in bits
31:16. Slot j of a layer is loaded valid with its bounds when j is below the
layer's count, and loaded invalid with zero bounds otherwise, whatever its
word holds. The list follows at byte 1,024, LIST_LEN entries of 32 bytes in
four 64-bit words. E0 holds the RULE_ID in bits 9:0, E1 and E2 the new source
and destination port fields in the format of section 8.3, and E3 is zero.
Unused bits of E0 are reserved. Entries past LIST_LEN in the last 128-byte
record of the list are ignored. The block reads the buffer in 128-byte
bursts, the list twice (once to check it and once to write the entries), and
the buffer must stay unchanged until the completion has been posted. A list
that changes between the two reads is refused by check 15.

A rule must be listed when one of its fields is CODED and the range of its
code in the new tables differs from the range in the active bank (an entry
that turns invalid differs as well). Any rule in use may be listed, also one
whose fields change between ANY, RANGE and CODED, or one that does not change.
A listed rule keeps its rule ID, profile, priority, action, counters and the
rest of its entry value and mask, and takes the new port fields.

The command is checked in the order below, and the first failing check gives
its status. Checks 1 to 9 are made for each list entry in list order, before
check 10. Within check 1, RESERVED is checked before SIZE, and check 10
takes the unlisted coded rules in ascending rule ID. A command refused by
check 1 changes nothing. Check 2 is made while the tables are loaded, in
buffer order, and loading stops at the first slot that fails it. A command
refused by check 2 therefore leaves the new tables in the idle bank up to
that slot, and one that ends before the flip with any later status leaves
all of them there, except after a BUS_ERROR on a table record. No lookup uses the idle bank, and nothing else that a
lookup can see changes.

.. csv-table::
   :header: Order, Check, Status, REASON

   1, "A reserved bit of the record is set", MALFORMED, "2 RESERVED"
   1, "A layer count is above 64 or LIST_LEN above 1,024", MALFORMED, "11 SIZE"
   2, "A layer's valid slots are not ascending and disjoint (LO above HI in a slot, or LO not above the previous slot's HI)", MALFORMED, "12 TABLE_ORDER"
   3, "A reserved bit of a list entry or of its port fields is set", MALFORMED, "2 RESERVED"
   4, "The rule table word of the listed RULE_ID is uncorrectable", UNCORRECTABLE, 0
   5, "The listed RULE_ID is not in use", MALFORMED, "13 LIST_UNKNOWN"
   6, "The RULE_ID was listed before", MALFORMED, "14 LIST_REPEAT"
   7, "A field's MODE is 3, or a RANGE or CODED field has LO above HI", MALFORMED, "4 FIELD_MODE or 5 RANGE_ORDER"
   8, "A CODED field names layer 1 in the IPv6 profile, or its CODE is 0 or above 64", MALFORMED, "6 LAYER or 7 CODE"
   9, "A CODED field's entry in the new tables has a parity error and its backing copy a double-bit error", UNCORRECTABLE, 0
   9, "A CODED field's entry in the new tables is not valid or not [LO, HI]", MALFORMED, "9 CODE_TABLE"
   10, "The rule table word of an unlisted rule is uncorrectable, or a code table entry read for it has a parity error and its backing copy a double-bit error", UNCORRECTABLE, 0
   10, "A rule that must be listed is not", MALFORMED, "15 LIST_MISSING"
   11, "The new entries of the listed rules of a profile are more than its free rows (row pairs for IPv6)", TABLE_FULL, 0
   12, "An entry cannot be placed (section 8.5)", NO_SLOT, 0
   13, "A buffer read before the flip ends with an error response", BUS_ERROR, 0
   14, "An uncorrectable word of a listed rule, or a parity error in the idle bank at the flip", UNCORRECTABLE, 0
   15, "The list as read the second time differs from the list as read by checks 3 to 9", MALFORMED, "16 LIST_CHANGED"

Checks 7 to 9 are those of INSERT in section 8.4 and give the same reasons in
the same order.

The new entries are placed rule by rule in list order, with the moves of
section 8.5 under one limit for the whole command. A REENCODE makes no more
moves than the number of distinct existing entries that the new entries of
its listed rules overlap. A new entry is compared with the table as it is
when its rule is placed, so the entries counted are those of unlisted
rules, the new entries of the rules listed before it and the old entries of
the rules listed after it, all in its own profile. A command that passes
check 11 can still end with NO_SLOT, and the share of such commands grows
with occupancy and with the length of the list.

Checks 9 and 10 read code table entries. Check 9 reads the entry of each
CODED field of the list entry in the idle bank. Check 10 reads the rule
table word of each unlisted rule that has a CODED field, and then for each
of its CODED fields the entry in the active bank followed by the entry in
the idle bank. Within a rule the source field comes before the destination
field, and each field is compared as soon as its entries have been read.
Every one of these entries is checked for parity. An entry with a parity
error is replaced by the value of its SECDED backing copy, corrected when the
copy has a single-bit error, and the check goes on with that value. When the
backing copy has a double-bit error as well, the command ends at that read
with UNCORRECTABLE. A source field that fails check 9 or 10 therefore ends
the command before the destination field is read.

These reads change neither the tables nor the backing copy, and they log
nothing in the error queue. The entry in error stays as it is until the
compare with the backing copy reaches it, as section 4.6 gives. The compare
then rewrites it from the copy and logs a CODE_TABLE record with KIND
CORRECTED, or, where the copy has a double-bit error too, leaves both copies
and logs the record with KIND UNCORRECTABLE (section 4.7). An UNCORRECTABLE
of check 9 or 10 comes before anything is written to the array, so nothing is
rolled back. As for every refusal after check 2, the new tables stay in the
idle bank and the phase is unchanged.

Checks 12, 13 and 15 and the first part of check 14 are made while the list
is read the second time, and the first of them to fail ends the command. A
list record is read before its entries are checked, and each entry is
checked before its PLACE. The compare of check 15 follows the last PLACE,
and the flip check of check 14 follows that compare.

Check 15 finds a list that the host changed between the two reads. The
block takes the CRC-32 of IEEE 802.3 over the bytes of the LIST_LEN list
entries in address order, once as checks 3 to 9 read them and once as the
second read returns them, and compares the two after the last PLACE. In the
second read each entry must also name a rule that checks 3 to 9 listed and
that no earlier entry of that read named, or the command ends at that entry,
before its PLACE. Entries
past LIST_LEN in the last list record are not covered, and a write that
leaves the listed bytes as they were is not a change. A change that leaves
the CRC equal is not found. Every change within 32 consecutive bits of the
list is found. An entry of a listed rule is placed with the fields of the
second read, which checks 7 to 9 have not seen, so a changed list can also end
in NO_SLOT before the compare. It is rolled back in the same way.

A failure of checks 12 to 15 can come after entries have been
written. The command is then rolled back before the flip: the new entries
are removed, the old entries match as before and the phase is unchanged. The
completion reports ENTRIES as zero and MOVES as the moves made, which are
kept. A buffer read that fails halts the rings as in section 8.6, with
CHANNEL 2, the index of the REENCODE and the address of the failed burst, and
the completion waits for the restart.

Once STATUS.PHASE has toggled, the command runs to its end and reads nothing
more over AXI4. An uncorrectable rule table word or shadow word found then is
logged, the command ends as far as the on-chip state allows, and the
completion reports UNCORRECTABLE with the phase flipped. A completion after
the flip reports ENTRIES as the new entries written (row pairs for IPv6) and
MOVES as the moves made to place them, whatever its status. The completion is posted once every
key accepted before the old entries were removed has left the pipeline.

While a REENCODE runs STATUS.PAUSED stays clear, so CODE_CMD and PHASE_CTRL
writes are refused (section 4.2), and the block starts no other command. A
manual flip through PHASE_CTRL and a REENCODE therefore never meet. A REENCODE
command with LIST_LEN zero reloads the tables and flips the phase when no
rule needs to be listed.
