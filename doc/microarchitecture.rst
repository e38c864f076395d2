.. ============================================================================
.. microarchitecture.rst : unit partitioning and unit interfaces
.. ============================================================================

================================
Danube-ACL Microarchitecture
================================

1 Partitioning
==============

The block is split into the units below. Module names start with ``dnb_``,
signals carry the unit prefix and a stage suffix. A signal named ``x_sN`` is
held in the register at the end of stage N. The combinational value that is
loaded into that register is ``x_sN_d``. The bundle register loaded on the
accepting edge is stage 0.

.. csv-table::
   :header: Unit, Prefix, Module, Contents

   Key builder, kb\_, dnb_kb_builder, "Input register, profile select, key assembly, per-bank key registers, sideband"
   Range encoder, re\_, dnb_re_encoder, "Two banks of code tables in flip-flops with parity, S1 compare, S2 encode, phase, flip check"
   Ternary array, ta\_, "dnb_ta_array, dnb_ta_bank", "Rows, search, overlap, row write and read, broadcasts, parity, state"
   Priority resolver, pr\_, dnb_pr_resolver, "Four stages, group encode with payload, bank encode, two merge stages"
   Action store, as\_, dnb_as_store, "2,048 x 39 SRAM, SECDED, miss and fail-safe selection, result register"
   Shadow rule store, ss\_, dnb_ss_store, "1,024 x 7 x 64 SRAM, SECDED per lane, three access ports"
   Maintenance scheduler, ms\_, dnb_ms_sched, "Frame counter, slot strobes, array port arbitration, initialization sweep"
   Host unit, hu\_, dnb_hu_regs, "APB4 registers, direct access sequencing, interrupt, idle AXI4 manager"
   Shared, none, "dnb_secded_enc, dnb_secded_dec, dnb_ram_1p, dnb_ram_2p, dnb_rst_sync, dnb_fifo, dnb_prio_enc", "Building blocks"

2 Frame and Stages
==================

The maintenance scheduler runs a free frame counter from the end of reset.
``ms_slot_vec[n]`` is high in the cycle in which the maintenance bubble sits in
stage n. Bit 0 is the cycle in which ``key_ready`` is low for the frame, bit 3
is the array's maintenance slot and bit 7 is the action store's free SRAM
cycle. A key accepted on edge n is in stage k during the cycle after edge
n + k - 1, so ``ms_slot_vec[k]`` is high exactly k cycles after
``ms_slot_vec[0]``.

.. csv-table::
   :header: Stage, Unit, Work, Registers at the end

   S1, "Key builder, range encoder", "Profile select, 4 x 64 bound compares in the active bank", "kb bundle and profile _s1, re one-hot matches _s1, phase _s1, layer parity errors _s1"
   S2, Key builder, "Code encode, key assembly, bank enables", "kb_ta_key_s2 (one register per bank), kb_ta_bank_en_s2, kb_ta_pair_s2, sideband _s2"
   S3, Ternary array, "Match, pair merge, state and bank qualification", "ta_hit_s3, ta_pair_s3, kb_side_s3"
   S4, Priority resolver, "First hit of each 16-row group, payload mux from the rows", "group hit, index and payload"
   S5, Priority resolver, "First group of each bank", "bank hit, row and payload"
   S6, Priority resolver, "Merge banks 0 to 3 and 4 to 7", "two candidates"
   S7, Priority resolver, "Final merge, SRAM address", "pr winner _s7, SRAM address register in the macro"
   S8, Action store, "SRAM access", "as_word_s8"
   S9, Action store, "SECDED correction, miss, fail-safe", "res_* outputs"

3 Unit Interfaces
=================

Every unit has ``clk`` and ``rst_n`` (the synchronized reset). Widths refer to
``dnb_params.vh``. Busses of per-row values are flat, with row e (bank
e / ROWS, row e % ROWS) at bits [e*W +: W].

3.1 Key builder
---------------

.. csv-table::
   :header: Port, Dir, Width, Description

   "key_* bundle, key_valid", in, see interface, "Parser bundle"
   key_ready, out, 1, "ms_init_done registered once (so the port opens on the edge that sets the host's INIT_DONE bits) and not ms_slot_vec[0]"
   ms_init_done, in, 1, "Sweep finished"
   ms_slot_vec, in, 10, "Bubble position"
   hu_profile_en, in, 3, "Profile enables"
   hu_bank_bind, in, 16, "Bank binding codes"
   kb_src_port_s0, out, 16, "Bundle source port for the S1 compare"
   kb_dst_port_s0, out, 16, "Bundle destination port for the S1 compare"
   kb_valid_s0, out, 1, "Stage 0 holds a key"
   re_phase_s1, in, 1, "Phase sampled in S1"
   "re_src_code0_s2_d, re_src_code1_s2_d, re_dst_code0_s2_d, re_dst_code1_s2_d", in, 7 each, "Codes in S2"
   re_layer_err_s1, in, 4, "Parity error in the active bank's layer (src0, src1, dst0, dst1)"
   kb_ta_key_s2, out, BANKS*160, "Key per bank. IPv6 keys give the low half to even banks and the high half to odd banks"
   kb_ta_bank_en_s2, out, BANKS, "Bank searched: key valid, profile enabled, bank bound to the key's profile"
   kb_ta_pair_s2, out, 1, "Key is IPv6"
   kb_side_s3, out, 21, "Sideband (valid, lookup, code error, profile, tag) aligned with ta_hit_s3"

3.2 Range encoder
-----------------

.. csv-table::
   :header: Port, Dir, Width, Description

   "kb_src_port_s0, kb_dst_port_s0, kb_valid_s0", in, "16, 16, 1", "Ports to compare in S1"
   re_phase, out, 1, "Active bank"
   re_phase_s1, out, 1, "Phase of the key in S1"
   "re_src_code0_s2_d .. re_dst_code1_s2_d", out, 7 each, "Slot + 1 of the first matching slot, 0 for none"
   re_layer_err_s1, out, 4, "Any parity error in the layer of the key's bank"
   "hu_re_req, hu_re_we, hu_re_active", in, 1 each, "Table access, held until ack"
   "hu_re_field, hu_re_layer, hu_re_slot", in, "1, 1, 6", "Entry address"
   "hu_re_lo, hu_re_hi, hu_re_valid", in, "16, 16, 1", "Write data (idle bank only)"
   re_hu_ack, out, 1, "Pulse, access done, read data valid"
   "re_hu_lo, re_hu_hi, re_hu_valid, re_hu_parity_err", out, "16, 16, 1, 1", "Read data"
   hu_re_flip_req, in, 1, "Check the idle bank and flip, held until done"
   "re_hu_flip_done, re_hu_flip_ok", out, 1 each, "Pulse at the end of the check, ok when flipped"

3.3 Ternary array
-----------------

Parameters BANKS, ROWS and KEY_W. The maintenance port carries one operation
in the cycle ``ms_slot_vec[3]`` (or any cycle during the sweep). Writes take
effect on the edge that ends that cycle. Read and overlap results are
registered on the same edge and held until the next operation. A row in an
illegal state takes part in an overlap search as it does in a search, so it
is reported in ``ta_ovl_hit`` as well as in ``ta_ovl_err``. ``ta_ovl_prec`` is
given for every row in scope and is meaningful only where ``ta_ovl_hit`` is
set.

.. csv-table::
   :header: Port, Dir, Width, Description

   "kb_ta_key_s2, kb_ta_bank_en_s2, kb_ta_pair_s2", in, "BANKS*KEY_W, BANKS, 1", "Search key"
   ta_hit_s3, out, BANKS*ROWS, "Qualified matches. Pair hits at the even row only"
   ta_pair_s3, out, 1, "Key of ta_hit_s3 was a pair key"
   ta_row_rule_id, out, BANKS*ROWS*10, "Rule ID of every row"
   ta_row_version, out, BANKS*ROWS, "Version of every row"
   ta_row_error, out, BANKS*ROWS, "Parity error, illegal state code or poison of every row"
   ta_bank_empty, out, BANKS, "Every row of the bank is FREE"
   ta_err_any, out, 1, "Some row has a parity error or an illegal state"
   ms_ta_op, in, 4, "DNB_OP_* code, NOP outside the slot"
   "ms_ta_row, ms_ta_src_row", in, "10, 10", "Row, and source row of MOVE"
   "ms_ta_value, ms_ta_mask", in, "2*KEY_W each", "Contents, high half for the odd row of a pair"
   "ms_ta_priority, ms_ta_rule_id, ms_ta_version, ms_ta_poison", in, "16, 10, 1, 1", "Row fields, also the broadcast tag and the overlap precedence"
   ms_ta_state, in, 3, "State code for WRITE and STATE"
   "ms_ta_bank_en, ms_ta_pair", in, "BANKS, 1", "Overlap scope, pair write or pair overlap"
   ta_rsp_valid, out, 1, "Pulse the cycle after an operation"
   "ta_rd_value, ta_rd_mask", out, "KEY_W each", "Row read"
   "ta_rd_priority, ta_rd_rule_id, ta_rd_version, ta_rd_poison, ta_rd_state, ta_rd_parity_err", out, "16, 10, 1, 1, 3, 1", "Row read"
   "ta_ovl_hit, ta_ovl_prec", out, "BANKS*ROWS each", "Overlapping rows in VALID, PENDING or an illegal state, and rows that precede the key in precedence"
   ta_ovl_err, out, 1, "A row in the overlap scope has a parity error or an illegal state"

3.4 Priority resolver
---------------------

Parameters BANKS and ROWS.

.. csv-table::
   :header: Port, Dir, Width, Description

   "ta_hit_s3, ta_pair_s3", in, "BANKS*ROWS, 1", "Matches"
   "ta_row_rule_id, ta_row_version, ta_row_error", in, per row, "Read in S4"
   kb_side_s3, in, 21, "Sideband"
   "pr_hit_s7, pr_entry_s7, pr_rule_id_s7, pr_version_s7, pr_error_s7, pr_side_s7", out, "1, 10, 10, 1, 1, 21", "Winner"
   "pr_hit_s7_d, pr_rule_id_s7_d, pr_version_s7_d", out, "1, 10, 1", "Winner before the S7 register, for the SRAM address"

3.5 Action store
----------------

.. csv-table::
   :header: Port, Dir, Width, Description

   "pr_* of the resolver", in, , "Winner and its SRAM address"
   ms_slot_vec, in, 10, "Bit 7 frees the SRAM port for direct access"
   "hu_miss_action, hu_failsafe", in, "96, 6", "Per profile"
   "hu_as_req, hu_as_we, hu_as_addr, hu_as_wdata", in, "1, 1, 11, 32", "Direct access, held until ack"
   "as_hu_ack, as_hu_rdata, as_hu_corrected, as_hu_uncorrectable", out, "1, 32, 1, 1", "Pulse with read data"
   as_init_done, out, 1, "2,048 words swept"
   "res_valid .. res_error", out, , "Result ports"
   "as_evt_row_error, as_evt_code_error, as_evt_act_corrected, as_evt_act_uncorrectable", out, 1 each, "Pulses for INT_STATUS, lookups and direct reads"

3.6 Shadow rule store
---------------------

Three identical ports with prefixes ``ue_ss_`` (update engine), ``sc_ss_``
(scrubber) and ``hu_ss_`` (host). The engine and scrubber ports are tied off
in this release.

.. csv-table::
   :header: Port, Dir, Width, Description

   "xx_ss_req, xx_ss_we, xx_ss_addr, xx_ss_wdata", in, "1, 1, 10, 347", "Access, held until ack. Data in DNB_CT_* layout"
   ss_xx_ack, out, 1, "Pulse, access accepted"
   "ss_xx_rvalid, ss_xx_rdata, ss_xx_corrected, ss_xx_uncorrectable", out, "1, 347, 1, 1", "Read result, two cycles after ack"
   ss_init_done, out, 1, "1,024 words swept"

3.7 Maintenance scheduler
-------------------------

Three requester ports with prefixes ``ue_ms_``, ``sc_ms_`` and ``hu_ms_``
carry the operation bundle of section 3.3 (op, row, src_row, value, mask,
priority, rule_id, version, poison, state, bank_en, pair) with a request held
until granted. The scrubber owns one slot in twelve whenever it requests, and
otherwise the order is host, engine, scrubber. The grant is made in the cycle
``ms_slot_vec[2]``, and the granted bundle is registered on that edge, so the
array receives its operation from flip-flops in the slot cycle
``ms_slot_vec[3]``. During the sweep the scheduler's own row writes pass the
same register.

.. csv-table::
   :header: Port, Dir, Width, Description

   ms_slot_vec, out, 10, "Bubble position"
   "ms_xx_gnt, ms_xx_rsp_valid", out, 1 each, "Granted in the cycle before the slot, when the bundle is registered. The response pulse follows the slot, with the result on ta_rd_* and ta_ovl_*"
   "ms_ta_*", out, , "Operation to the array"
   "as_init_done, ss_init_done", in, 1 each, "SRAM sweeps"
   ms_init_done, out, 1, "Array sweep and both SRAM sweeps finished"

3.8 Host unit
-------------

The host unit holds the APB4 completer, the registers of the interface
specification, the sequencing of direct commands over the ports above, the
interrupt and the idle AXI4 manager.

3.9 Array scrubber
------------------

Parameters BANKS and ROWS (powers of two). ``dnb_sc_scrub`` holds the state
mirror (``dnb_sc_mirror``), two first-one finders (``dnb_sc_scrub_find``) and
the sequencer that checks and repairs one row at a time. The error queue,
the SRAM scrubs and the code table scrub are separate units, which take the
events below.

The mirror holds the 3-bit state code and two copies of the poison bit of
every row in flip-flops. It decodes ``ms_ta_*`` in the slot cycle and
applies WRITE, STATE, MOVE and the broadcasts with the array's own rules, so
a broadcast skips a row whose ``ta_row_error`` is set. An entry with an
illegal code is looked up in ``ta_row_state`` and ``ta_row_error`` in a
cycle without an array operation and rewritten in the next such cycle,
provided the row itself has no fault. The lookup is registered because the
row select comes from the finder and the row's fault flag is a parity tree.

The finders take ``ta_row_fault`` less the recorded hard faults, and the
illegal mirror entries. Each is two register stages deep (groups of 32 rows,
then the first group). The sequencer starts three cycles after
``ms_init_done``, so that neither finder can give a row of the sweep.

One item is a row of the repair order or, when no row is in error, the
next row of the pass. The sequencer reads the row in a slot and its shadow
word in parallel, decides in one cycle, writes the shadow word back or
reads the rule table word when needed, and then requests the correcting
row write. One cycle after the write's response it checks the row's fault
flag. A row still in error is poisoned, and after a poison write it is
recorded as a hard fault. Any write, state write or MOVE of the item row by
another requester, any broadcast on the rule ID read from the row or its
shadow word, any other shadow write of the word and a mirror repair of the
entry mark the item as touched. A touched item starts again from its reads.
A touched row write that is still waiting for its grant becomes a READ of
the same row, so the request stays up until it is granted.

The ports are listed below. Rows are ``$clog2(BANKS*ROWS)`` bits wide.

.. csv-table::
   :header: Port, Dir, Width, Description

   ms_init_done, in, 1, "Sweep finished, no request before it"
   "sc_ms_req, sc_ms_op, sc_ms_row, sc_ms_src_row", out, "1, 4, row, row", "Slot request, held until ms_sc_gnt. READ, WRITE or STATE"
   "sc_ms_value, sc_ms_mask", out, "320 each", "Contents of a WRITE in the low half, high half zero"
   "sc_ms_priority, sc_ms_rule_id, sc_ms_version, sc_ms_poison, sc_ms_state", out, "16, 10, 1, 1, 3", "Row fields of a WRITE, state of WRITE and STATE"
   "sc_ms_bank_en, sc_ms_pair", out, "BANKS, 1", "Zero, the scrubber works on single rows"
   "ms_sc_gnt, ms_sc_rsp_valid", in, "1 each", "Grant, response two cycles later"
   "ms_ta_op, ms_ta_row, ms_ta_src_row, ms_ta_rule_id, ms_ta_version, ms_ta_poison, ms_ta_state, ms_ta_pair", in, "4, row, row, 10, 1, 1, 3, 1", "Array operation stream, for the mirror and for cancelling"
   "ta_rd_value .. ta_rd_parity_err", in, "160, 160, 16, 10, 1, 1, 3, 1", "Row read, taken with ms_sc_rsp_valid"
   "ta_row_rule_id, ta_row_version, ta_row_error, ta_row_fault, ta_row_state", in, "per row 10, 1, 1, 1, 3", "Per-row array outputs"
   "sc_ss_req, sc_ss_we, sc_ss_addr, sc_ss_wdata", out, "1, 1, row, 347", "Shadow store port, held until ss_sc_ack. A write turns into a read if the word was written since it was read"
   "ss_sc_ack, ss_sc_rvalid, ss_sc_rdata, ss_sc_corrected, ss_sc_uncorrectable", in, "1, 1, 347, 1, 1", "Shadow read result"
   "ss_ue_ack, ue_ss_we, ue_ss_addr, ss_hu_ack, hu_ss_we, hu_ss_addr", in, "1, 1, row each", "Shadow writes of the engine and host ports"
   "sc_rt_req, sc_rt_addr", out, "1, 10", "Rule table read, held until rt_sc_ack"
   "rt_sc_ack, rt_sc_rvalid, rt_sc_rdata, rt_sc_uncorrectable", in, "1, 1, 120, 1", "Rule table word, IN_USE and VERSION are used"
   "ue_sc_cmd_active, ue_sc_cmd_rule_id, ue_sc_cmd_version", in, "1, 10, 1", "Rule and version that the command in progress writes"
   sc_ue_hard_fault, out, 1, "Registered, high while some row has a fault and every such row is a recorded hard fault"
   "sc_err_valid, sc_err_source, sc_err_kind, sc_err_location", out, "1, 4, 2, 16", "Event pulse with DNB_ES_* source, DNB_EK_* kind and the row number"

The storage added by the scrubber is 5 flip-flops per row for the mirror,
one per row for the hard fault record, and about 760 for the row and shadow
word of the item.

The unit testbench measures the figures below on the full 1,024-row array
with the scheduler, the array and the shadow store (``make test-one
TEST=unit/sc``, seed 1). The engine model asks for every slot, so the
scrubber gets one slot in twelve, except in the second line.

.. csv-table::
   :header: Figure, Measured, Limit

   "Pass of 1,024 rows, one slot in twelve, no correction", "98,304 cycles", "98,304 cycles"
   "Pass of 1,024 rows, every slot", "8,192 cycles", ""
   "Upset of an even number of bits just behind the pass, to its correction", "98,205 cycles", "128,000 cycles (2 ms)"
   "Row in error, from the upset to its repair", "285 cycles at most", ""
