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
   Host unit, hu\_, "dnb_hu_regs, dnb_hu_stage, dnb_hu_direct", "APB4 registers, direct access staging and sequencing, interrupt, register windows"
   Ring unit, hu\_, "dnb_hu_ring, dnb_hu_ring_fetch, dnb_hu_ring_cpl", "Ring registers, command fetch and completion write over AXI4"
   Hit counters, hc\_, dnb_hc_counters, "1,024 packet and byte counters, read-modify-write pipeline, read-and-clear"
   Update engine, ue\_, "dnb_ue_engine, dnb_ue_intake, dnb_ue_control, dnb_ue_check, dnb_ue_fields, dnb_ue_entry, dnb_ue_place, dnb_ue_sets, dnb_ue_chain, dnb_ue_bounds, dnb_ue_rank, dnb_ue_near, dnb_ue_pin, dnb_ue_find, dnb_ue_tree, dnb_ue_expand, dnb_ue_free", "Command checks, range expansion, overlap search, placement and moves, commit and rollback, re-encode service operations"
   Re-encode sequencer, rs\_, "dnb_rs_seq, dnb_rs_place, dnb_rs_list, dnb_rs_check, dnb_rs_finish, dnb_rs_vec", "REENCODE buffer reads, code table load and checks, list checks against the rule table, rule vectors, engine operations, phase flip"
   Command dispatch, top\_, dnb_top_arb, "Ring records to the engine or the sequencer, completion select, shared rule table and code table ports"
   Rule table, rt\_, dnb_ue_rtab, "1,024 x 128 SRAM with SECDED, initialization sweep, background scrub"
   Array scrubber, sc\_, "dnb_sc_scrub, dnb_sc_scrub_decide, dnb_sc_scrub_faults, dnb_sc_mirror, dnb_sc_scrub_find", "Row state mirror, row check against the shadow store, repair, poisoning"
   Error manager, sc\_, "dnb_sc_errq, dnb_sc_sram_scrub, dnb_re_backing", "Error queue, action and shadow store scrub, code table backing copy"
   Shared, none, "dnb_secded_enc, dnb_secded_dec, dnb_ram_1p, dnb_ram_2p, dnb_rst_sync, dnb_clk_gate, dnb_fifo, dnb_prio_enc", "Building blocks"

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
   kb_side_s3, out, 37, "Sideband (valid, lookup, code error, profile, tag, frame length) aligned with ta_hit_s3"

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
   hu_re_copy, in, 1, "Read the backing copy instead of the table (reads only)"
   "hu_re_field, hu_re_layer, hu_re_slot", in, "1, 1, 6", "Entry address"
   "hu_re_lo, hu_re_hi, hu_re_valid", in, "16, 16, 1", "Write data (idle bank only)"
   re_hu_ack, out, 1, "Pulse, access done, read data valid. One cycle after the access starts, three for a copy read"
   "re_hu_lo, re_hu_hi, re_hu_valid, re_hu_parity_err", out, "16, 16, 1, 1", "Read data. On a copy read, the corrected copy, and re_hu_parity_err flags its double-bit error"
   hu_re_flip_req, in, 1, "Check the idle bank and flip, held until done"
   "re_hu_flip_done, re_hu_flip_ok", out, 1 each, "Pulse at the end of the check, ok when flipped"

The flip check reads one slot of the four idle layers per cycle through the
table read port that the host shares. The slot's entries are registered
before they are checked, because the host address would otherwise time
through the read mux and the checks into the phase. The done pulse therefore
comes in the second cycle after the last slot is read.

3.3 Ternary array
-----------------

Parameters BANKS, ROWS and KEY_W. The maintenance port carries one operation
in the cycle ``ms_slot_vec[3]`` (or any cycle during the sweep). Writes take
effect on the edge that ends that cycle. Read and overlap results are
registered on the same edge and held until the next operation. A row in an
illegal state takes part in an overlap search as it does in a search, so it
is reported in ``ta_ovl_hit`` as well as in ``ta_ovl_err``. ``ta_ovl_prec`` is
given for every row in scope and is meaningful only where ``ta_ovl_hit`` is
set. A COMMIT, RETIRE or SWAP in a slot in which ``ta_err_any`` is high
changes no row, so that a row upset in the broadcast slot cannot leave the
rule partly committed or retired. MOVE, STATE and row writes are applied as
usual in such a slot.

The compare key of a bank is the overlap key where ``ms_ta_ovl_bank`` is set
and the search key elsewhere. Both the key and its select come from the
scheduler's registers, so no operation decode, half select or OR gate lies
between them and the rows of each bank. A bank outside the overlap scope
compares the search key in an overlap slot, and its result is dropped with
every other search of that slot.

.. csv-table::
   :header: Port, Dir, Width, Description

   "kb_ta_key_s2, kb_ta_bank_en_s2, kb_ta_pair_s2", in, "BANKS*KEY_W, BANKS, 1", "Search key"
   ta_hit_s3, out, BANKS*ROWS, "Qualified matches. Pair hits at the even row only"
   ta_pair_s3, out, 1, "Key of ta_hit_s3 was a pair key"
   ta_row_rule_id, out, BANKS*ROWS*10, "Rule ID of every row"
   ta_row_version, out, BANKS*ROWS, "Version of every row"
   ta_row_error, out, BANKS*ROWS, "Parity error, illegal state code or poison of every row"
   ta_bank_empty, out, BANKS, "Every row of the bank is FREE"
   ta_err_any, out, 1, "Some row has a parity error or an illegal state. Combinational from the rows, and holds a broadcast in its own slot"
   ms_ta_op, in, 4, "DNB_OP_* code, NOP outside the slot"
   "ms_ta_row, ms_ta_src_row", in, "10, 10", "Row, and source row of MOVE"
   "ms_ta_value, ms_ta_mask", in, "2*KEY_W each", "Contents, high half for the odd row of a pair"
   "ms_ta_priority, ms_ta_rule_id, ms_ta_version, ms_ta_poison", in, "16, 10, 1, 1", "Row fields, also the broadcast tag and the overlap precedence"
   ms_ta_state, in, 3, "State code for WRITE and STATE"
   "ms_ta_bank_en, ms_ta_pair", in, "BANKS, 1", "Overlap scope, pair write or pair overlap"
   "ms_ta_ovl_one, ms_ta_ovl_zero", in, "2*KEY_W each", "Dual-rail overlap key, value | mask and ~value | mask, the even banks' in the low half and the odd banks' in the high half"
   ms_ta_ovl_bank, in, BANKS, "Banks that compare the overlap key in this slot, zero outside an overlap"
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
   "pr_hit_s7, pr_entry_s7, pr_rule_id_s7, pr_version_s7, pr_error_s7, pr_side_s7", out, "1, 10, 10, 1, 1, 37", "Winner"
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
   as_res_frame_len, out, 16, "Frame length of the result, registered with res_*"
   "res_valid .. res_error", out, , "Result ports"
   "as_evt_row_error, as_evt_code_error, as_evt_act_corrected, as_evt_act_uncorrectable", out, 1 each, "Pulses for INT_STATUS, lookups and direct reads"

3.6 Shadow rule store
---------------------

Three identical ports with prefixes ``ue_ss_`` (update engine), ``sc_ss_``
(array scrubber) and ``hu_ss_`` (host). ``ss_err_lanes`` gives the lanes in
error of the read whose result pulse is on ``ss_xx_rvalid`` in the same
cycle, and the array scrubber takes them from there. The ports are served in
the order engine, host, array scrubber, except in a cycle that the store's
own scrub claims (section 4.2). An engine request therefore waits one cycle
at most. A shadow write that completes after the slot of its row write does
no harm, because the array scrubber drops a check on the row write itself
and its own read of the word is served after the engine's waiting write.

.. csv-table::
   :header: Port, Dir, Width, Description

   "xx_ss_req, xx_ss_we, xx_ss_addr, xx_ss_wdata", in, "1, 1, 10, 347", "Access, held until ack. Data in DNB_CT_* layout"
   ss_xx_ack, out, 1, "Pulse, access accepted. The engine's comes in the request cycle or the next"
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
same register. For an overlap search it also registers the dual-rail key of
each bank parity (the high half for the odd banks of a pair) and the banks in
scope, which the array uses directly as its compare key and key select.

.. csv-table::
   :header: Port, Dir, Width, Description

   ms_slot_vec, out, 10, "Bubble position"
   "ms_xx_gnt, ms_xx_rsp_valid", out, 1 each, "Granted in the cycle before the slot, when the bundle is registered. The response pulse follows the slot, with the result on ta_rd_* and ta_ovl_*"
   "ms_ta_*", out, , "Operation to the array"
   "as_init_done, ss_init_done, rt_init_done, hc_init_done", in, 1 each, "SRAM sweeps of the action store, shadow store, rule table and counters"
   ms_init_done, out, 1, "Array sweep and both SRAM sweeps finished"

3.8 Host unit
-------------

The host unit holds the APB4 completer, the registers of the interface
specification below 0x200, the sequencing of direct commands over the ports
above and the interrupt. It forwards accesses to the windows 0x200 to 0x2FF
(ring unit), 0x300 to 0x37F (hit counters) and 0x380 to 0x3FF (error queue)
on one window bus each, and ORs their answers into the APB response.

The unit is built from the three modules below.

.. csv-table::
   :header: Module, Contents

   ``dnb_hu_regs``, "Address decode, control, status, configuration and interrupt registers, command acceptance and refusal, APB response and read data, register windows"
   ``dnb_hu_stage``, "Entry, action and code table staging registers and their status, loaded by the register writes and by the direct reads, and the read data of these registers"
   ``dnb_hu_direct``, "Sequencing of an accepted direct command over the scheduler, shadow store, action store and range encoder ports"

``dnb_hu_regs`` instantiates ``dnb_hu_stage``, which instantiates
``dnb_hu_direct``. The decode passes the register selects and a qualified
write strobe to ``dnb_hu_stage``, and takes back its read data, which is zero
unless one of its selects is set. ``dnb_hu_stage`` returns ``meta_state``,
because a WRITE of an entry with an illegal state is refused by the decode.

3.9 Ring unit
-------------

The ring unit (``dnb_hu_ring``) holds the ring registers of the interface
specification, section 8.1, and is the only user of the AXI4 manager port. It
answers the APB window 0x200 to 0x2FF on the window bus of ``dnb_hu_regs``. Two
submodules drive the AXI4 channels from flip-flops. ``dnb_hu_ring_fetch`` issues
the 16-beat read of one command record and loads the beats into a 1,024-bit
record buffer, which is also the record offered to the update engine.
``dnb_hu_ring_cpl`` offers the address and both data beats of a completion
from the same edge and takes the B response.

The unit keeps at most one record buffered, one command in execution and two
completions to write. The buffer is refilled while the engine works on the
command handed over before, so a fetch overlaps every command but the first.
A record is offered only when fewer than two completions are held and the
completion ring has a free slot for its completion and for every one held,
which is checked against CPL_PROD and CPL_CONS in the same cycle. The
completion record is built from the TAG and ring index kept at the hand-off
and the fields posted by the engine. Its phase tag is taken from CPL_PROD
when the write starts.

The held completions form a queue of two registers. A completion posted by
the engine or the sequencer is taken in the cycle it is posted, into the head
when the queue is empty or the head is written on that edge, and behind the
head otherwise. Because no command starts while two are held, a command
never ends with the queue full, so the executor returns to idle after every
command, also while the rings are halted. The head is written whenever the
rings run and a slot is free, and an OKAY response shifts the second
completion into the head. A failed write leaves both in place. A write of
CPL_BASE_LO, CPL_BASE_HI or CPL_SIZE clears both valid bits. RESTART loads
``resume_count`` with the number held, less one written on the same edge,
and each OKAY response counts it down. Fetches and hand-offs wait while it is
not zero, so both held completions are written, in order, before the next
command starts. A halt clears it, and the next RESTART counts again.

The ports are listed below.

.. csv-table::
   :header: Port, Dir, Width, Description

   "axi_*", , , "AXI4 manager port of the block, every valid and ready from flip-flops"
   "hu_rb_ring_valid, hu_rb_write, hu_rb_addr, hu_rb_wdata, hu_rb_strb", in, "1, 1, 12, 32, 4", "Window bus, valid in the APB access phase"
   "ring_hu_rb_ready, ring_hu_rb_rdata, ring_hu_rb_err", out, "1, 32, 1", "Answer in the first access cycle. Size and index writes are answered in the second, with the check registered"
   ms_init_done, in, 1, "No fetch before the sweep has ended"
   "hu_pause, hu_paused", in, 1 each, "CTRL.PAUSE stops fetches and hand-offs. Base and size writes need STATUS.PAUSED"
   ring_hu_idle, out, 1, "No burst open and no completion to write, except those held by a halt"
   "ring_evt_cpl, ring_evt_error", out, 1 each, "Registered pulses for INT_STATUS.CPL and INT_STATUS.RING_ERROR"
   "hu_ue_cmd_valid, hu_ue_cmd", out, "1, 1024", "Buffered record, bit n is bit n % 64 of beat n / 64. Valid may drop without a hand-off when the unit pauses or halts"
   ue_hu_cmd_ready, in, 1, "Record taken on valid and ready"
   "ue_hu_cpl_valid, ue_hu_cpl_status, ue_hu_cpl_reason", in, "1, 4, 8", "Completion of the command in execution"
   "ue_hu_cpl_rule_id, ue_hu_cpl_entries, ue_hu_cpl_moves", in, "10, 10, 16", "Completion fields"
   hu_ue_cpl_ready, out, 1, "High while a command is in execution and fewer than two completions are held"
   ue_hu_hard_fault, in, 1, "Sampled with the completion. The rings halt once that completion is written"

The unit's state that verification reads through the bound checker is listed
below.

.. csv-table::
   :header: Signal, Meaning

   "cmd_prod, cmd_cons, cpl_prod, cpl_cons, cpl_phase", "Ring indices and phase tag as in the registers"
   buffer_valid, "A fetched record waits in the buffer"
   exec_busy, "A command has been handed over and its completion not yet taken"
   cpl_pending, "A completion has been taken and not yet written with OKAY (the head)"
   cpl_behind, "A second completion waits behind the head"
   halted, "RING_STATUS.HALTED"
   resume_count, "Completions held at RESTART and not yet written, so fetches and hand-offs wait"

3.10 Hit counters
-----------------

``dnb_hc_counters`` keeps the packet and byte counts of every rule ID in one
two-port SRAM of 1,024 words of 96 bits (three 2P 1024x32 macros). Port A
writes and port B reads, so one read and one write can take place in every
cycle. A word holds the fields below, with SECDED over bits 87:0 from the
shared encoder and decoder.

.. csv-table::
   :header: Bits, Field

   39:0, Packet count
   87:40, Byte count
   95:88, SECDED check bits

Every access to a word passes one read-modify-write pipeline of four stages,
one access per cycle. The stages are listed below.

.. csv-table::
   :header: Stage, Work, Registers at the end

   P0, "Access select, SRAM read address", "SRAM read, op_p1, addr_p1, len_p1"
   P1, "SRAM access, SECDED correction, address compare with the three accesses ahead", "ram_data_p2 and its error flags, match_p2"
   P2, "Forward select, add to the low half of each count, or clear", "Both halves of each count, the low half's carry, we_p3"
   P3, "Carry into the high halves, check bits of the new word, SRAM write", "SRAM write, data_p4, then data_p5"

An access reads the SRAM at the end of P0, but the three accesses ahead of it
write their words at the end of their P3, in the same cycle as that read or
later. An access therefore takes its value from the newest of them with the
same address (data_p3, data_p4 or data_p5) and ignores the SRAM word, which
also covers the macro's undefined read of an address written on the same
edge. The address compare is registered in P1, and only the write enable of
the access one ahead is added in P2, where it is known. The SECDED check is
made in P1 behind the SRAM output, so that P2 holds only the forward select
and the adds.

Two accesses to one address in consecutive cycles form a loop from the P3
registers through the forward select and the add back into P3, which must
close in one cycle. P2 therefore adds only to the low half of each count
(bits 19:0 of the packet count and 23:0 of the byte count) and registers the
carry out of it. P3 adds that carry to the high half. The completed word
(data_p3) is the one that is encoded, written, forwarded and read by the
host, so the split is never seen at the ports. The loop holds a 24-bit add in
the low half and a 24-bit increment in the high half, side by side.
Synthesized alone at the slow corner (``make synth-unit
UNIT_TOP=dnb_hc_counters UNIT_LIST=rtl/hc/dnb_hc.f``), the loop has 4.35 ns
of slack before repair, and the latest register path of the unit is the SRAM
read through the decoder into ram_data_p2, with 2.99 ns.

A counted result (``res_valid`` and ``res_hit`` high, ``res_error`` low)
enters P0 in the cycle in which it is on the result ports and adds one packet
and ``as_res_frame_len`` bytes. A cycle without a counted result is free.
At least one cycle in eight is free because of the maintenance bubble. Free
cycles serve three other accesses in turn, so none waits for more than three
free cycles.

.. csv-table::
   :header: Access, Source, Effect

   Host read, "CNT_CMD write, held on the window bus", "Loads CNT_PKT, CNT_BYTE and CNT_STATUS from the value in P2, and writes zero with CLEAR or the corrected value without"
   Engine clear, "ue_hc_clear_req, held until ack", "Writes zero. ``hc_ue_clear_ack`` rises on the edge that writes the word"
   Scrub, "One word every 64 cycles, in address order", "Writes the corrected value back"

Because every access writes back in P3, a read with CLEAR takes exactly the
increments ahead of it in the pipeline and the ones behind it find zero. The
scrub is the same zero increment, so its write-back never drops a count. A
full scrub pass takes 1,024 x 64 = 65,536 cycles (1.02 ms at 64 MHz), since a
scrub request waits less than 64 cycles for its free cycle. The scrub's share
comes from the bubble and not from a claim, because a counted result cannot
wait. The checker asserts that the results leave a free cycle in every frame
and that a pending scrub is granted within four frames.

The unit testbench (``make test-one TEST=unit/hc``, seed 1) measures the
figures below from single-bit upsets in every word outside the busy set.

.. csv-table::
   :header: Figure, Measured, Limit

   "Pass, results in 95% of the lookup cycles", "65,531 cycles", "128,000 cycles (2 ms)"
   "Pass, results in every lookup cycle, host reads and engine clears back to back", "65,488 cycles", "128,000 cycles (2 ms)"
   "Scrubs made inside a burst of counts to the same word, 0 to 11 cycles of lead", "12 of 12, no count lost", ""

A word whose check finds a double-bit error is not written, unless the access
is a clear, so it keeps its error and its increments are dropped. A forwarded
value never saw the SRAM word and reports nothing. Every other detection gives
one pulse on ``hc_err_valid``. A host read is issued only once
``ms_init_done`` is high, and results and engine clears are taken only once
``hc_init_done`` is high. A CNT_CMD write waits one cycle for its registered
checks, at most three free cycles of 8 and three pipeline stages, so it
completes within 28 access cycles.

After reset the unit writes zero words with good check bits from address 0
to 1,023, one a cycle, and then sets ``hc_init_done``. The ports are listed
below.

.. csv-table::
   :header: Port, Dir, Width, Description

   "res_valid, res_hit, res_error, res_rule_id", in, "1, 1, 1, 10", "Result ports"
   as_res_frame_len, in, 16, "Frame length of the result, registered with res_*"
   ms_slot_vec, in, 10, "Bubble position, not used"
   ms_init_done, in, 1, "CNT_CMD is held until it rises"
   "hu_rb_cnt_valid, hu_rb_write, hu_rb_addr, hu_rb_wdata, hu_rb_strb", in, "1, 1, 12, 32, 4", "Window bus for 0x300 to 0x37F"
   "hc_hu_rb_ready, hc_hu_rb_rdata, hc_hu_rb_err", out, "1, 32, 1", "Window response, zero outside an access"
   "ue_hc_clear_req, ue_hc_clear_id", in, "1, 10", "Engine clear, held until ack"
   hc_ue_clear_ack, out, 1, "Pulse, the zero word has been written"
   hc_init_done, out, 1, "1,024 words swept"
   "hc_err_valid, hc_err_uncorrectable, hc_err_addr", out, "1, 1, 10", "Detection event, one pulse per access that found an error"

3.11 Array scrubber
-------------------

Parameters BANKS and ROWS (powers of two). ``dnb_sc_scrub`` holds the state
mirror (``dnb_sc_mirror``), two first-one finders (``dnb_sc_scrub_find``) and
the sequencer that checks and repairs one row at a time. The compare of a row
with its shadow word and the choice of repair are combinational in
``dnb_sc_scrub_decide``. The hard fault record, the mirror repair and the
event register are in ``dnb_sc_scrub_faults``. The error queue, the SRAM
scrubs and the code table scrub are separate units, which take the events
below.

The mirror holds the 3-bit state code and two copies of the poison bit of
every row in flip-flops. It decodes ``ms_ta_*`` in the slot cycle and
applies WRITE, STATE, MOVE and the broadcasts with the array's own rules, so
a broadcast skips a row whose ``ta_row_error`` is set and is held whole in a
slot in which ``ta_err_any`` is high. The mirror takes the array's
``ta_err_any`` rather than an OR of ``ta_row_error``, which includes poison,
because the two copies diverge if the conditions differ. An entry with an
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
the same row, so the request stays up until it is granted. A touched shadow
write-back that is still waiting for its ack becomes a read of the same word
in the same way.

The races that the touch rule settles are listed below with the checker
property that guards each (``dnb_sc_chk``).

.. csv-table::
   :header: Race, Outcome, Property

   "COMMIT, RETIRE or SWAP on the rule ID of the item in a slot between its read and its correction", "Correction becomes a read, broadcast result stands", "a_no_cancelled_write, c_commit_before_correction, c_retire_before_correction, c_swap_before_correction"
   "Row write, state write or MOVE of the item in that interval", "Correction becomes a read", "a_no_cancelled_write, c_cancelled"
   "Engine or host shadow write of the item's word between the scrubber's shadow read and its write-back", "Write-back becomes a read", "a_no_stale_write_back, c_shadow_write_before_decision, c_shadow_write_over_write_back"

The unit testbench places each race in its exact slot or cycle. A broadcast
is requested in the cycle of the scrubber's READ grant of a row whose two
flipped bits keep its parity. With the engine model otherwise idle it takes
the first slot after the read, for which the correction is already waiting.
With the model asking for every slot it takes the second, and the correction
waits for the scrubber's turn. An engine shadow write is made 0 to 3 cycles
after the scrubber's shadow read and in its decision cycle.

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
   ta_err_any, in, 1, "Array row error flag, holds a broadcast in the mirror in its own slot"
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

3.12 Update engine
------------------

The update engine ``dnb_ue_engine`` executes the rule commands of the
interface specification, section 8, and the service operations of the
re-encode sequencer, one at a time. It takes a record from the ring unit,
makes checks 1 to 15 of section 8.4 in their order, and then writes the rule
through the scheduler's ``ue_ms_`` port, the shadow store, the action store,
the hit counters and the rule table ``dnb_ue_rtab``. It contains the command
checks ``dnb_ue_check``, the range expander ``dnb_ue_expand``, the entry
assembly ``dnb_ue_entry``, the free row counts ``dnb_ue_free``, the placement
unit ``dnb_ue_place``, which runs the placement of the Danube-ACL Rule
Management Specification, section 3.2, and every broadcast, and the in-place
rewrite unit ``dnb_ue_pin``. The scheduler and shadow store ports belong to
the rewrite unit while it is busy and to the placement unit otherwise, and
the two are never busy together.

The engine's own logic is held in the three modules below.

.. csv-table::
   :header: Module, Contents

   ``dnb_ue_engine``, "Ports, range expander, free row counts and check 15, profile banks, entry assembly and entry register, placement and rewrite units, scheduler and shadow store port select"
   ``dnb_ue_intake``, "Record and service operation registers, checks 1 to 9 in ``dnb_ue_check``, port fields, check 10 on the code bank port"
   ``dnb_ue_control``, "Command states, rule table words, action store, counter clear and rule table requests, completion and ``ue_rs_`` reports"

A command or service operation passes the states below.

.. csv-table::
   :header: State, Work

   CHECK, "Checks 1 to 9 on the registered record, reserved bits reduced on the accepting edge"
   "CODE_SRC, CODE_DST", "Check 10, one cycle a field on the combinational read port of the active code bank"
   "TABLE_READ, TABLE_WAIT, TABLE_CHECK", "Rule table word read, checks 11 to 14. DELETE continues with its RETIRE, PLACE with PIN, SETTLE with TABLE_WRITE"
   "PIN, PIN_WAIT", "In-place rewrite of a rule's rows, for PLACE and UNPIN"
   EXPAND, "PLACE only, the expander started on the new port fields"
   COUNT, "Check 15 once the expansion count is known (not for PLACE). The expander was started in CHECK"
   "NEXT, PLACE, PLACE_WAIT", "One prefix pair a placement, the entry assembled from the record and the pair"
   COPY, "PLACE only, the live action word read"
   FINISH, "Action word and counter clear (INSERT only), in parallel"
   PEND_WRITE, "PLACE only, the rule table word with the pending fields, before the COMMIT"
   "BCAST, BCAST_WAIT", "COMMIT, SWAP or RETIRE, also the RETIRE of a rollback and of the RETIRE operation"
   TABLE_WRITE, "Rule table word. A DELETE then waits DNB_DRAIN_CYCLES after its RETIRE"
   "PURGE, PURGE_WAIT", "After a hard fault, every row that the command wrote is set FREE by a single-row state write"
   CPL, "Completion held until the ring unit takes it, or the one-cycle ``ue_rs_done``"

The rule table word of a command is written after the broadcast, so a
command that ends with a hard fault leaves it unchanged. A hard fault forbids
the RETIRE of a rollback, so the rows written by the command are kept in a
1,024-bit vector and freed one slot each by a state write, which is allowed
while rows are in error. The scrubber's rule 7 of the Danube-ACL Rule
Management Specification sees the rule and version being written on
``ue_sc_cmd_*`` from the first entry to the completion.

The engine reports every rule table write that sets live fields (INSERT,
MODIFY, DELETE and SETTLE) on ``ue_rs_rule_upd`` in the cycle after the
write is acknowledged. ``ue_rs_rule_upd_coded`` is high when the word written
has IN_USE set and a CODED port field. The sequencer keeps its vector of
coded rules from these reports.

3.12.1 Service operations
~~~~~~~~~~~~~~~~~~~~~~~~~

The re-encode sequencer holds ``rs_ue_req`` and the operation's fields until
the one-cycle ``ue_rs_done``. An operation is taken only in the idle state
and only while no ring record is offered, and the engine takes no ring record
until the operation is done. The four operations are listed below.

.. csv-table::
   :header: Operation, Steps, Status

   PLACE, "Rule table word read. The rows of the live version are pinned to ``rs_ue_phase`` in place, and the first usable shadow word gives value, mask and priority, with every bit that the block fills in made don't-care. The new port fields are expanded and placed as for an INSERT, each entry pinned to the opposite phase, PENDING under the other version, under the move budget of the REENCODE (section 3.12.3). The live action word is copied to the new version, the pending fields are written and the new version is committed", "OK with ENTRIES and MOVES. NO_SLOT or UNCORRECTABLE after a RETIRE of the new version, with the live rows left pinned"
   RETIRE, "One RETIRE broadcast of ``rs_ue_rule_id`` and ``rs_ue_version``", "OK, or UNCORRECTABLE at a hard fault"
   UNPIN, "The rows of ``rs_ue_rule_id`` and ``rs_ue_version`` rewritten in place with the phase bit don't-care", "OK, or UNCORRECTABLE when a row's shadow word was unusable (that row is skipped) or at a hard fault"
   SETTLE, "Rule table word read and written back with the pending fields as live fields and the pending fields zero", "OK, or UNCORRECTABLE for an uncorrectable word, which is left as it is"

An uncorrectable rule table word ends a PLACE before any row is changed. An
uncorrectable action word ends it after its entries are placed, with the
RETIRE of the new version. A PLACE changes no hit counter. The RETIRE
operation does not wait for the pipeline to drain, which the sequencer does
after the flip.

3.12.2 In-place rewrite
~~~~~~~~~~~~~~~~~~~~~~~

``dnb_ue_pin`` finds the rows of a rule and version in the per-row exports
of the array. A row is taken when its rule ID and version match and it is
not FREE. In an IPv6 bank pair only the even bank's rows are taken, and the
pair is read and written as one. The rows are registered in a 1,024-bit
vector at the start and taken one at a time through a ``dnb_ue_find``
encoder. Each row goes through the steps below.

1. Its shadow word (both words of a pair) is read. A word that is
   uncorrectable, or whose rule ID or version differs from the operation's,
   is unusable. A PLACE then ends, an UNPIN skips the row.
2. The low word is written back with the phase bit (key bit 0) changed: value
   ``rs_ue_phase`` and mask 0 for a PLACE, value 0 and mask 1 for an UNPIN.
   The high word of a pair does not change.
3. The unit waits until ``ta_err_any`` is low, with ``ue_sc_repair_wait``
   high, and ends with a hard fault when ``sc_ue_hard_fault`` rises.
4. The row (pair) is written with OP WRITE from the shadow words, with the
   state read from ``ta_row_state`` and the poison bit from ``ta_row_error``
   in that cycle. Because no row has a fault then, a row error can only be
   poison, which the rewrite keeps.

The shadow word is written before the row write is requested, as rule 8 of
the Danube-ACL Rule Management Specification requires. A scrubber check
between the two writes finds the row's contents differing from the new word
and rewrites the row from it with the mirror's state, which is the same
rewrite. Each row takes one maintenance slot.

3.12.3 Placement timing and ports
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The placement unit ``dnb_ue_place`` holds the controller. Its datapath is
split into the modules below.

.. csv-table::
   :header: Module, Contents

   dnb_ue_sets, "The budget vector BV and MV of the command, the rows of the placed rule, the entry's P and F as moves change them, the rows written by the placement, and the inputs of the boundary encoders"
   dnb_ue_bounds, "Overlap vectors less the own rule's rows, boundary encoders, rows counted for the rank, the encoders of ab and af, free positions of the window and of the profile"
   dnb_ue_rank, "Rank count, budget count, scale divider, rank position, the map between positions and rows, the target in the window and the chain side and limits"
   dnb_ue_near, "Two-stage encoder of the first one at or after a pivot, the last one at or before another, and the first and last ones of the vector"
   dnb_ue_find, "Two-stage first-one or last-one encoder (groups of 32 rows, then 32 groups)"
   dnb_ue_chain, "Chain stack of CHAIN_DEPTH - 1 rows as a shift register, candidate shadow reads, shadow writes ahead of a row write or move"

Positions count only the profile's banks (the even bank of each pair for
IPv6), so the row of position p lies in the (p / ROWS)-th position bank.
``dnb_ue_rank`` derives the index of every position bank from
``pl_bank_en`` and ``pl_pair``, registers the table when the command's
scale is started, and maps positions to rows and rows to positions with it.
Every distance is taken between positions.

The command's scale is divided once, after the free-row check. The engine
pulses ``pl_scale_start`` with the expansion count E and the profile's free
positions. They are registered with the profile, and a restoring divider
then produces one quotient bit a cycle, so the scale is ready 28 cycles
after the pulse. Beside the quotient it keeps 3 x SCALE, shifted and added
with each quotient bit. The product (2r + 1) x SCALE takes one multiple of
SCALE (0, 1, 2 or 3 times) for each of the six base-4 digits of 2r + 1,
reduces the six shifted multiples to two words with carry-save adders and
adds those once, which fits the cycle where a plain 12 by 27 bit multiply
did not. A first entry whose rank position is due before the scale
is ready waits at R + 2, which delays that entry by up to four frames once
per command.

Every decision is made in the six cycles between a response and the next
grant. The cycles after the response R of an overlap search or a move are
listed below.

.. csv-table::
   :header: Cycle, Work

   R, "Overlap result less the rule's own rows, split into P and F, first boundary stage. Rows of other rules that precede the searched entry counted in groups of 32, and the first stage of ab (last of them) and af (first row of another rule that follows). Free positions of the profile registered"
   R + 1, "Boundaries registered, and ab and af for a new entry. Rank of a new entry summed, plus the rule's entries written so far. First free position after lo and last before hi, registered for the side choice, and first free position after hi and last before lo, the chain limits when hi lies after lo. The shadow read of the next candidate starts"
   R + 2, "Free positions strictly between the bounds, first stage. The product (2r + 1) x SCALE of a new entry registered. Nearer chain side of a new entry chosen, which gives the row of its candidate read"
   R + 3, "Rank position t = min(product >> 17, PSIZE - 1) mapped to its row. Second stage of the window, registered: the first free position at or after a pivot and the last at or before another, and the first and last free positions"
   R + 4, "Target chosen by the table below. A row write or move is requested with its shadow words, or a chain starts or grows within the budget"
   R + 5, "The candidate's overlap search is loaded from its shadow words and requested"
   R + 6, "Next grant"

The pivots of the second stage and the target taken at R + 4 depend on the
slot, as listed below.

.. csv-table::
   :header: Slot, Pivots, Target

   "New entry, ab and af found", "t for both", "Nearer of the two around t, the lower on a tie"
   "New entry, only ab found", "ab + 1", "First free position at or after ab + 1, else the first free position"
   "New entry, only af found", "af - 1", "Last free position at or before af - 1, else the last free position"
   "New entry, neither found", "none", "First free position"
   "Candidate of a down chain", "none", "Last free position"
   "Candidate of an up chain", "none", "First free position"

The pivots are one past ab and one short of af because the entry at either
can have moved away in a chain. An ab in the last row of the array wraps the
pivot to row 0, which returns the first free position, and likewise for af in
row 0. Candidates have no rank, so their searches leave the rank count, the
multiplier and the rank position unused.

The rank position is clamped by comparing the product in whole position
banks (product >> 24 against the number of position banks), and the bank of
the product is looked up beside the compare, with the last position bank
registered beside the tables for a clamped position. The pivot row feeds the
window encoder at R + 3, and with the compare in series in front of the bank
lookup that path missed the clock in the full-size synthesis. The product
keeps no bit at QUOT_W + RANK_W (bit 38 at full size), because SCALE is at
most PSIZE x 65,536 and 2r + 1 is below 2^(RANK_W + 1), which shortens the
carry of the multiply. The rank checker asserts that the bit left out is
zero. With both changes the full-size synthesis (``make synth``) meets the
clock before repair with the product and the pivot paths outside the 200
worst endpoints (above 0.68 ns of slack on the RTL of release 1.0), where
the two had missed it by 0.11 ns and 0.06 ns in the runs before each
change.

The nearer chain side of an entry is chosen at R + 2, because the boundary
encoders, the side encoders behind them and the distance compare did not fit
one cycle in front of the candidate's read address (``make synth``). The
entry's read is started at R + 1 at hi, with lo held beside it. At R + 2,
the first cycle in which the shadow store is addressed, lo takes the place
of hi when the down side is ready and is either nearer or the only side
ready. The read and the decision therefore keep their cycles. The side is
down when after - lo is at most hi - before, in positions. Where the choice
is used both distances lie between 0 and ENTRIES - 1, so the test is taken
as the sign of lo + hi - after - before. In the full-size synthesis at the
slow corner (``make synth``), neither the read address nor the registered
side choice is among the 200 worst endpoints before repair, whose slack
reaches 1.42 ns, where the read address had missed the clock by 1.72 ns with
the choice at R + 1.

The move budget is the population count of BV, counted like the rank in
groups of 32 positions and then summed, one registered stage each. A search of
the rule's own entry sets BV at R, the count is registered at R + 2, and two
flags are registered from it at R + 3: a chain may start while the moves of
the command are fewer than the count, and a candidate may be pushed while the
moves, the candidates on the stack and two more (the candidate and its bound)
stay within it. Both flags are registered every cycle, because a move carries
its BV bit and leaves the count unchanged, so they are steady from R + 4 of
the entry's search until its next search. A candidate's bound is taken at
R + 1 only with the push flag set, so the read that starts there is the one
that the decision at R + 4 uses.

The budget belongs to the command. BV, MV and the command's move count M
are cleared by ``pl_budget_clear``, which the engine raises at the take of a
ring command and at the take of a PLACE with ``rs_ue_first``. The sequencer
raises ``rs_ue_first`` with the first PLACE of a REENCODE only, so the
listed rules share one BV and one M, across profiles too, and each PLACE
after the first starts from the BV and M that the one before it left
(Danube-ACL Rule Management Specification, section 4.4, rule 10). Every take
raises ``pl_clear``, which clears the state of one placement: the own rule's
rows, the written rows, the count of written entries that the rank adds, and
``pl_moves``. The flags compare M with the count, and ``pl_moves`` only
reports the moves of the placement, which the sequencer sums into its
completion. M changes only with a move, so at the first decision of a PLACE
it already holds every move of the earlier ones, and the count and both
flags follow the entry's search with the timing above.

A bound may be moved when its row holds no error (both rows for a pair), was
not the destination of a move of the command (MV), and does not carry the
command's own rule ID. The rows of the own rule are registered from the
search of each entry and grow with every row write, because a MOVE writes its
destination VALID and must never take a PENDING entry of the rule. Whether
the rule overlaps the bound does not matter. The localparam
``PL_MOVE_AGAIN`` of the placement definitions drops the MV term, so that an
entry may move again within the command, as the Danube-ACL Rule Management
Specification chooses in section 3.3. It is set in this release, and MV then
serves only the build with one move per entry.

An entry evaluated again after a move has no new search and keeps the rank
position, ab and af of its own search. The candidate read at R + 1 is the
start of the nearer side for a new entry, the bound for a chain that continues, and the
start of the other side for a chain that cannot continue, so the shadow
words of every candidate are in by R + 5.

The placement unit's ports towards the engine are listed below.

.. csv-table::
   :header: Port, Dir, Width, Description

   "pl_clear", in, 1, "Start of a command or service operation, clears the own rule's rows, the written rows, the written count and pl_moves"
   "pl_budget_clear", in, 1, "Start of a move budget, with pl_clear, clears BV, MV and M"
   "pl_place, pl_bcast, pl_purge", in, 1 each, "Place one entry, issue a broadcast, or free the written rows one by one"
   "pl_value, pl_mask, pl_priority, pl_rule_id, pl_version, pl_pair, pl_bank_en", in, "2 x KEY_W, 2 x KEY_W, 16, 10, 1, 1, BANKS", "Entry and profile"
   "pl_scale_start, pl_scale_entries, pl_scale_free", in, "1, 10, 11", "Pulse after the free-row check with E and the free positions of the profile (pairs for IPv6)"
   "pl_done, pl_status, pl_moves, pl_idle", out, "1, 2, 16, 1", "Entry or broadcast finished (OK, NO_SLOT, bad shadow word, hard fault), moves since pl_clear, ready for the next request"

The engine's ports are listed below. ENTRIES is BANKS x ROWS and AW is its
address width. The engine has the parameters BANKS, ROWS, KEY_W and PORT_W,
and the bit positions of the port and code fields in both key formats
(K4_SRC_PORT to K6_DST_CODE0), which default to the positions of the
interface specification, section 3.2.

.. csv-table::
   :header: Port, Dir, Width, Description

   "ms_init_done, hu_bank_bind", in, "1, 2 x BANKS", "No command before the sweep ends. Bank binding, read at the start of a command"
   "hu_ue_cmd_valid, hu_ue_cmd", in, "1, 1,024", "Command record from the ring unit"
   ue_hu_cmd_ready, out, 1, "High only while no command or operation is held"
   "ue_hu_cpl_valid, ue_hu_cpl_status, ue_hu_cpl_reason, ue_hu_cpl_rule_id, ue_hu_cpl_entries, ue_hu_cpl_moves", out, "1, 4, 8, 10, 10, 16", "Completion, held until hu_ue_cpl_ready"
   hu_ue_cpl_ready, in, 1, "Ring unit takes the completion"
   ue_hu_hard_fault, out, 1, "Pulse with an UNCORRECTABLE completion caused by a hard row fault"
   ue_hu_idle, out, 1, "No command or operation held"
   "rs_ue_req, rs_ue_op, rs_ue_rule_id, rs_ue_version, rs_ue_phase", in, "1, 2, 10, 1, 1", "Service operation (0 PLACE, 1 RETIRE, 2 UNPIN, 3 SETTLE), held until ue_rs_done. The version is that of RETIRE and UNPIN, the phase that of PLACE"
   rs_ue_first, in, 1, "With a PLACE, the first of its REENCODE, which starts the move budget"
   "rs_ue_src, rs_ue_dst", in, "64 each", "New port fields of a PLACE, in the format of the interface specification, section 8.3, already checked"
   "ue_rs_done, ue_rs_status, ue_rs_hard_fault", out, "1, 4, 1", "Operation finished, its status (OK, NO_SLOT or UNCORRECTABLE) and hard fault, for one cycle"
   "ue_rs_entries, ue_rs_moves", out, "10, 16", "New entries (pairs for IPv6) and moves of a PLACE, with ue_rs_done"
   "ue_rs_free_ipv4, ue_rs_free_ipv6, ue_rs_free_egress", out, "11 each", "Free rows of each profile (row pairs for IPv6), from dnb_ue_free"
   "ue_rs_rule_upd, ue_rs_rule_upd_id, ue_rs_rule_upd_coded", out, "1, 10, 1", "A rule table write that set live fields, its rule ID and whether the rule now has a CODED field"
   "ue_ms_req .. ue_ms_pair", out, "as section 3.7", "Scheduler request, held until ms_ue_gnt. A broadcast is withdrawn while ta_err_any is high"
   "ms_ue_gnt, ms_ue_rsp_valid", in, 1 each, "Grant and response"
   "ta_ovl_hit, ta_ovl_prec, ta_ovl_err", in, "ENTRIES, ENTRIES, 1", "Overlap result"
   "ta_err_any, ta_row_free, ta_row_rule_id, ta_row_version, ta_row_state, ta_row_error", in, "1, ENTRIES, 10 x ENTRIES, ENTRIES, 3 x ENTRIES, ENTRIES", "Array state. ta_row_error keeps poisoned and faulty rows from being moved"
   "ue_ss_req, ue_ss_we, ue_ss_addr, ue_ss_wdata", out, "1, 1, AW, 2 x KEY_W + 27", "Shadow store, first claim on the store"
   "ss_ue_ack, ss_ue_rvalid, ss_ue_rdata, ss_ue_corrected, ss_ue_uncorrectable", in, , "Shadow store response"
   "ue_as_req, ue_as_we, ue_as_addr, ue_as_wdata", out, "1, 1, 11, 32", "Action word at {version, rule ID}, held until ack. A PLACE reads the live word and writes it under the new version"
   "as_ue_ack, as_ue_rdata, as_ue_corrected, as_ue_uncorrectable", in, "1, 32, 1, 1", "Action store response"
   "ue_re_field, ue_re_layer, ue_re_slot", out, "1, 1, 6", "Entry of the active code bank"
   "re_ue_lo, re_ue_hi, re_ue_valid, re_ue_parity_err", in, "16, 16, 1, 1", "Combinational answer"
   "ue_rt_req, ue_rt_we, ue_rt_addr, ue_rt_wdata", out, "1, 1, 10, 120", "Rule table word, held until ack"
   "rt_ue_ack, rt_ue_rvalid, rt_ue_rdata, rt_ue_corrected, rt_ue_uncorrectable", in, "1, 1, 120, 1, 1", "Rule table response"
   "ue_hc_clear_req, ue_hc_clear_id", out, "1, 10", "Clear both counters of the rule ID, held until ack"
   hc_ue_clear_ack, in, 1, "Zero word written"
   ue_sc_repair_wait, out, 1, "The engine waits for rows in error to be repaired"
   "ue_sc_cmd_active, ue_sc_cmd_rule_id, ue_sc_cmd_version", out, "1, 10, 1", "Rule and version being written, from the first placement to the completion"
   sc_ue_hard_fault, in, 1, "Every row still in error is a known hard fault"

The action store takes the engine's access in the bubble's S7 cycle when the
host does not request it, so a host access is never delayed by the engine.

3.13 Re-encode sequencer
------------------------

The sequencer executes REENCODE commands in the steps of the Danube-ACL Rule
Management Specification, section 4. It reads the buffer through the ring
unit in 128-byte bursts, loads the idle code bank through the host's code
table port and checks each layer as it is loaded, reads the rule table word of
each listed rule, and keeps five 1,024-bit vectors in flip-flops (listed,
version, placed, committed and coded). The vectors are walked by the two-stage
first-one encoder of the engine, one rule per pass step. The expansion count
of each listed rule comes from an instance of the engine's expander, and the
counts are summed per profile against the engine's free counts. Every array,
shadow, action and rule table write is made by the engine through its service
operations (section 3.12.1), so the engine's rules on broadcasts and row
errors apply unchanged.

The code table reads of checks 9 and 10 carry the parity error flag of the
entry. A read with the flag set is repeated as a copy read
(``rs_re_copy``), and its value takes the place of the entry. A copy read
that flags a double-bit error ends the command with UNCORRECTABLE before
anything is placed (Danube-ACL Rule Management Specification, section 4.4,
rule 8).

The list is read twice, and the second read is checked against the first
(Danube-ACL Interface Specification, section 8.7, check 15). ``dnb_rs_list``
keeps one CRC-32 register for each read. The state that starts the checks of
an entry and the state that starts its PLACE each fold the 256 bits of the
entry into their register in one cycle. These two states never coincide, so
one CRC network serves both registers and takes the register of the state in
work. Each CRC bit is one XOR of the entry and CRC bits that feed it, and
these taps are worked out at elaboration from the bit-serial form, which
left a chain of about 100 gates when it was synthesized as written.
``dnb_rs_place`` spends one cycle before each PLACE on the entry's bits in
``listed`` and ``placed``, and compares the two registers after the last
PLACE, before it hands the command over for the flip.

The sequencer is built from the modules below. ``dnb_rs_seq`` wires them
and multiplexes the engine port and the vector walk, which the two control
modules never use at the same time.

.. csv-table::
   :header: Module, Contents

   ``dnb_rs_place``, "Steps 1 to 4: command intake, buffer reads, table load, list checks, check of unlisted rules, free check and one PLACE per list entry"
   ``dnb_rs_list``, "Buffer record register, table slot and list entry fields, rule table word, expansion count and per-profile sums, code table port address and compares, CRC of each list read"
   ``dnb_rs_check``, "Record, slot order and port field checks, combinational"
   ``dnb_rs_finish``, "Steps 5 and 6, rollback passes, drain counter and completion"
   ``dnb_rs_vec``, "The five rule vectors and their walk encoder"

The code table access of the sequencer leaves from registers in
``dnb_rs_place``, so that the field and slot decode of ``dnb_rs_list`` stays
out of the encoder's read and flip check paths. The request drops for the
cycle after each ack and rises again with the next address, which costs one
cycle per table access (256 for the load of a REENCODE). The request and
address still hold until the ack, as the port requires.

``dnb_rs_place`` hands the command to ``dnb_rs_finish`` in the cycle in
which it would enter the flip (``rs_fin_flip``) or end the command
(``rs_fin_end``), and holds its results (status, reason, entries, moves,
hard fault and whether anything was placed) until the completion has been
taken. ``dnb_rs_finish`` turns an OK status into UNCORRECTABLE when the flip
check or an operation of its passes fails.

The ports of the sequencer are listed below.

.. csv-table::
   :header: Port, Dir, Width, Description

   "hu_rs_cmd_valid, hu_ue_cmd, rs_hu_cmd_ready", "in, in, out", "1, 1024, 1", "REENCODE record from the ring unit through the dispatch"
   "rs_hu_cpl_valid, rs_hu_cpl_status, rs_hu_cpl_reason, rs_hu_cpl_rule_id, rs_hu_cpl_entries, rs_hu_cpl_moves", out, "1, 4, 8, 10, 10, 16", "Completion, held until hu_ue_cpl_ready"
   "rs_hu_hard_fault, rs_hu_idle", out, "1, 1", "Completion ended on a hard fault, no REENCODE in execution"
   "rs_hu_rd_req, rs_hu_rd_addr", out, "1, 40", "Buffer burst, held until hu_rs_rd_done"
   "hu_rs_rd_done, hu_rs_rd_data, hu_rs_rd_err", in, "1, 1024, 1", "Burst data and error, valid with done"
   "rs_re_req, rs_re_we, rs_re_copy, rs_re_active, rs_re_field, rs_re_layer, rs_re_slot, rs_re_lo, rs_re_hi, rs_re_valid", out, "1 to 16", "Code table access, as the host's port"
   "rs_re_flip_req, re_hu_flip_done, re_hu_flip_ok", "out, in, in", "1 each", "Idle bank check and flip"
   "rs_rt_req, rs_rt_addr", out, "1, 10", "Rule table read, answered on the engine's read port"
   "rs_ue_req, rs_ue_op, rs_ue_rule_id, rs_ue_version, rs_ue_phase, rs_ue_src, rs_ue_dst", out, "1, 2, 10, 1, 1, 64, 64", "Engine service operation, held until ue_rs_done"
   rs_ue_first, out, 1, "High with the PLACE of the first list entry, held with it"
   "ue_rs_done, ue_rs_status, ue_rs_hard_fault, ue_rs_entries, ue_rs_moves", in, "1, 4, 1, 10, 16", "Operation result"
   "ue_rs_free_ipv4, ue_rs_free_ipv6, ue_rs_free_egress", in, 11 each, "Free rows (pairs for IPv6)"
   "ue_rs_rule_upd, ue_rs_rule_upd_id, ue_rs_rule_upd_coded", in, "1, 10, 1", "Rule table write of live fields, for the coded vector"
   "sc_rs_rule_id, rs_sc_listed, rs_sc_version", "in, out, out", "10, 1, 1", "Rule 7 lookup of the scrubber, combinational"

3.14 Command dispatch
---------------------

The dispatch hands a fetched record to the sequencer when its OPCODE is
REENCODE and to the engine otherwise, and only while both are idle, so the
two never run commands at the same time. It selects the completion of the one
that holds it, ORs the rule table requests of the two (the sequencer only
reads, and never while the engine serves it) and gives the host's code table
port to the sequencer while a REENCODE runs. The host cannot use that port
then, because STATUS.PAUSED is clear, and the dispatch ANDs the sequencer's
idle into the engine idle that STATUS.PAUSED uses.

4 Error Queue, SRAM Scrub and Code Table Copy
=============================================

4.1 Error queue
---------------

``dnb_sc_errq`` serves the register window 0x380 to 0x3FF and logs the events
of six ports. Each port has a holding register of one record and a repeat
memory of four entries (parameter FILTER_ENTRIES), replaced in turn and
cleared when the low EPOCH_W bits of the free-running cycle count are all
ones (EPOCH_W is 19, so every 524,288 cycles). An event that is not a repeat
is taken into its holding register if that register is empty or is drained in
the same cycle, and is dropped otherwise. A round-robin arbiter, which starts
after the port drained last, pushes one holding register per cycle into a
``dnb_fifo`` of 32 records of 54 bits ({TIME, INFO, LOCATION, KIND,
SOURCE}). The window answers in the first access cycle from the FIFO head and
the status registers, and its response depends on address and direction only.

The ports of ``dnb_sc_errq`` are listed below.

.. csv-table::
   :header: Port, Dir, Width, Description

   "hu_rb_errq_valid, hu_rb_write, hu_rb_addr, hu_rb_wdata, hu_rb_strb", in, "1, 1, 12, 32, 4", "Register window access"
   "sc_hu_rb_ready, sc_hu_rb_rdata, sc_hu_rb_err", out, "1, 32, 1", "Window response, ready equal to the access"
   "sc_err_valid, sc_err_source, sc_err_kind, sc_err_location, sc_err_info", in, "1, 4, 2, 16, 16", "Array scrubber event, which names its own source"
   "rt_err_valid, rt_err_uncorrectable, rt_err_addr", in, "1, 1, 10", "Rule table event"
   "hc_err_valid, hc_err_uncorrectable, hc_err_addr", in, "1, 1, 10", "Counter event"
   "as_err_valid, as_err_uncorrectable, as_err_addr, as_err_scrub", in, "1, 1, 11, 1", "Action store event"
   "ss_err_valid, ss_err_uncorrectable, ss_err_addr, ss_err_lanes", in, "1, 1, 10, 7", "Shadow store event"
   "re_err_valid, re_err_uncorrectable, re_err_addr, re_err_info", in, "1, 1, 9, 4", "Code table event"
   "sc_evt_uncorrectable, sc_evt_overflow", out, 1 each, "Pulses for INT_STATUS.ERR_UNCORRECTABLE and ERRQ_OVERFLOW"

Every event input is a one-cycle pulse with its fields valid in that cycle. A
source may send an event in every cycle.

4.2 SRAM scrub
--------------

``dnb_sc_sram_scrub`` walks the words of one SRAM. It requests a read, takes
the corrected word and its flags from the store's own decoder, and requests a
write-back of the corrected word when the read found a single-bit error. It
watches every write of the store by other ports from the cycle after its read
grant, and a write to the scrubbed address drops the write-back. A new read is
requested no earlier than GAP cycles after the last read grant. The store
grants the scrub in a cycle that no other requester takes, and encodes the
write-back data with its own encoder. A request that has been refused for
WAIT_LIMIT cycles raises ``sc_first``, and the store then grants it ahead of
every other port in the next cycle in which it may grant the scrub at all.
Both stores set WAIT_LIMIT to one frame (8 cycles).

.. csv-table::
   :header: Port, Dir, Width, Description

   sc_en, in, 1, "Start new reads"
   "sc_req, sc_we, sc_addr, sc_wdata", out, "1, 1, AW, DATA_W", "Request, held until granted. A write-back request is withdrawn when the word goes stale"
   sc_first, out, 1, "The request has waited WAIT_LIMIT cycles and must be granted first"
   sc_gnt, in, 1, "The store performs the access in this cycle"
   "sc_rvalid, sc_rdata, sc_corrected, sc_uncorrectable", in, "1, DATA_W, 1, 1", "Read result from the store's decoder"
   "sc_wr_seen, sc_wr_addr", in, "1, AW", "Another port wrote the store in this cycle"

The action store grants its scrub in the maintenance bubble of stage S7
(``ms_slot_vec[7]``) when neither the host nor the engine takes it, and in
the next bubble ahead of both once ``sc_first`` is raised. Under steady
direct or engine traffic the scrub thus takes one bubble in two. The scrub
read passes the S8 register and the S9 decoder of the lookup path in bubble
cycles, so no lookup is affected. The shadow store grants its scrub after
the engine, host and array scrubber ports, with GAP = 8, and in the next
cycle ahead of all three once ``sc_first`` is raised, so a word takes at most
16 cycles. It feeds the scrub from its shared read register. Both stores
report every decoder detection to the error queue, whichever port read the
word.

Every port that loses a cycle to the claim holds its request until its ack,
as its handshake requires. Lookups never meet the claim, since the action
store claims only the bubble and the shadow store serves no lookup.

The store scrub testbench (``make test-one TEST=unit/srscrub``, seed 1)
measures the passes below. In the saturated case every shadow store port
requests in every cycle, or the direct port of the action store requests in
every bubble, for three passes.

.. csv-table::
   :header: Store, "Pass, ports as in other tests", "Pass, ports saturated", Limit

   Action store, "16,384 to 16,768 cycles", "33,328 cycles (0.52 ms)", "128,000 cycles (2 ms)"
   Shadow store, "8,192 to 8,640 cycles", "16,464 cycles (0.26 ms)", "128,000 cycles (2 ms)"

The ports that the SRAM scrub adds to ``dnb_as_store`` and ``dnb_ss_store``
are listed below.

.. csv-table::
   :header: Port, Dir, Width, Description

   sc_scrub_en, in, 1, "Background scrub runs"
   "as_err_valid, as_err_uncorrectable, as_err_addr, as_err_scrub", out, "1, 1, 11, 1", "Action store event, registered after S9, with the word address and whether the scrub read it"
   "ss_err_valid, ss_err_uncorrectable, ss_err_addr, ss_err_lanes", out, "1, 1, 10, 7", "Shadow store event, with the cycle of ``ss_xx_rvalid``, lanes with an error"

4.3 Code table backing copy
---------------------------

``dnb_re_backing`` inside ``dnb_re_encoder`` holds both code table banks in a
``dnb_ram_1p`` of 512 words of 40 bits ({check 7, valid, hi, lo}, SECDED
over 33 bits), which maps to one 1P 512x64 macro. It sweeps the all-zero word
into every address after reset (512 cycles), which equals the reset state of
the flip-flop tables, and the encoder holds host table accesses until that
sweep ends. Every table write also writes the copy in the same cycle.

The compare takes one index per frame. It reads the copy, then reads the
table entry through the encoder's read port in a cycle that the host and the
flip check leave free, and decodes and compares in the next cycle. A table
entry with a parity error or other contents than the corrected copy is
rewritten from the copy, and a copy with a single-bit error is rewritten with
the corrected word. A copy with a double-bit error is rewritten from a table
entry of good parity. Both are left when both are bad. A table write to the
compared index after the copy read drops the repair, because both copies then
hold the new entry. Repairs of the table wait for host writes and for the
flip check.

A copy read of the host port (``hu_re_copy``) reads the SRAM in the cycle of
its grant, registers the word in the next and decodes it in the one after,
when the encoder loads its read data. It has the SRAM port after table
writes and before the compare, whose read and repair of the copy wait for it.
While a compare read waits for the table read port, a copy read waits as
well, because it would replace the SRAM output before the compare takes it.
The copy read leaves the table read port to the compare, so the two cannot
block each other.

The ports of ``dnb_re_backing`` are listed below.

.. csv-table::
   :header: Port, Dir, Width, Description

   sc_scrub_en, in, 1, "Compare runs"
   re_bk_init_done, out, 1, "Sweep finished"
   "re_bk_wr_en, re_bk_wr_index, re_bk_wr_data", in, "1, 9, 33", "Table write, taken in the same cycle"
   "re_bk_rd_req, re_bk_rd_index, re_bk_rd_gnt, re_bk_rd_entry", "out, out, in, in", "1, 9, 1, 34", "Table read through the encoder's read port"
   "re_bk_fix_req, re_bk_fix_index, re_bk_fix_entry, re_bk_fix_gnt", "out, out, out, in", "1, 9, 34, 1", "Table repair write, with parity"
   "re_bk_host_req, re_bk_host_index, re_bk_host_gnt", "in, in, out", "1, 9, 1", "Copy read of the host port, taken when granted"
   "re_bk_host_valid, re_bk_host_data, re_bk_host_double", out, "1, 33, 1", "Corrected copy and double-bit flag, two cycles after the grant"
   "re_err_valid, re_err_uncorrectable, re_err_addr, re_err_info", out, "1, 1, 9, 4", "Code table event"

``dnb_re_encoder`` passes ``sc_scrub_en`` and the four ``re_err_*`` outputs to
its ports.

4.4 Checks and limits
---------------------

The bound checkers ``dnb_errq_chk``, ``dnb_sram_scrub_chk`` and
``dnb_re_backing_chk`` hold the rules above as assertions. The testbenches
``tb_errq``, ``tb_srscrub`` and ``tb_rebacking`` under ``dv/unit`` test the
three blocks against bench models (``make test-one TEST=unit/errq``,
``unit/srscrub`` and ``unit/rebacking``).

The top level ties ``sc_scrub_en`` high, so the scrubs run whenever the
initialization sweep has ended. The unit testbenches of the engine and the
array scrubber turn them off, to keep their own checks free of scrub
traffic.

5 Engine Building Blocks
========================

The update engine is built around three blocks of its own, the range
expansion, the free row counts and the rule table, and it reads the active
code tables through a port of the range encoder. Every block has ``clk`` and
``rst_n`` (the synchronized reset).

5.1 Range expansion
-------------------

``dnb_ue_expand`` turns the two port ranges of a rule into the minimal set of
prefix pairs. Parameter PORT_W is the port width (16, and 8 for the small
builds). A start pulse latches both fields. A field that is not a range is
taken as the whole port space, which gives exactly one prefix of value zero
and an all-ones mask.

Each step takes the largest aligned block that starts at the current low
bound and does not pass the high bound. Its size is limited by the trailing
zeros of the low bound and by the largest power of two not above the remaining
length. The next low bound is the block's end plus one. [1, 6] gives 001, 01*,
10* and 110, and [1, 65534] gives 30 prefixes, the most for 16 bits. A range
needs at most 2 x PORT_W - 2 prefixes, so the counts fit in 5 bits and their
product in 10 bits (900 at most).

The count phase steps both fields together, one prefix per cycle, and then
forms the product in one more cycle. ``count_valid`` rises 2 + max(source
count, destination count) cycles after the start edge, which is at most 32
cycles at 16 bits. The pairs follow at once, source prefixes outer and
destination prefixes inner, each in ascending address order. A pair is held
until ``next`` and the following pair is presented in the next cycle. The
low bound of a range field must not exceed its high bound, because such a
range has no cover and its counts are not meaningful. A new start abandons
the expansion in progress.

One step is a 17-bit subtraction, an OR prefix over 17 bits, an AND and a
16-bit increment in series, which fits the 15.6 ns cycle with a wide margin.

The ports of the range expansion are listed below.

.. csv-table::
   :header: Port, Dir, Width, Description

   start, in, 1, "Pulse, latch the fields and begin"
   "src_lo, src_hi, dst_lo, dst_hi", in, PORT_W each, "Range bounds"
   "src_range, dst_range", in, 1 each, "1 expand the range, 0 one don't-care prefix"
   count_valid, out, 1, "Counts are known, held until the next start"
   "src_count, dst_count", out, 5 each, "Prefixes of each field"
   count, out, 10, "src_count x dst_count"
   pfx_valid, out, 1, "A pair is presented, from count_valid until the last pair is taken"
   "src_value, src_mask, dst_value, dst_mask", out, PORT_W each, "The pair, mask bit one is don't-care"
   pfx_last, out, 1, "The pair presented is the last"
   next, in, 1, "Pulse, take the presented pair"

5.2 Free row counts
-------------------

``dnb_ue_free`` counts the FREE rows of each profile from ``ta_row_free`` and
the bank binding (0 none, 1 IPv4, 2 IPv6, 3 egress). Parameters BANKS and
ROWS give the array size. The first stage registers a popcount of every bank
and, for every bank pair, a popcount of the rows that are FREE in both banks.
The second stage adds the counts of the banks bound to each profile. A pair
counts for IPv6 only when both of its banks are bound to IPv6, and it counts
row pairs. The outputs of cycle n + 2 give the inputs of cycle n, so the
latency is two cycles.

The ports of the free row counts are listed below.

.. csv-table::
   :header: Port, Dir, Width, Description

   ta_row_free, in, BANKS*ROWS, "Row state is FREE"
   hu_bank_bind, in, 2*BANKS, "Bank binding codes"
   "free_ipv4, free_egress", out, 11 each, "FREE rows of the banks bound to the profile"
   free_ipv6, out, 11, "Row pairs FREE in both banks of an IPv6 pair"

5.3 Rule table
--------------

``dnb_ue_rtab`` holds one word per rule ID, 120 data bits in the layout of
``dnb_cmd_defs.vh`` and 8 SECDED check bits, in a one-port 1,024 x 128 RAM
(two 1,024 x 64 macros). The engine port reads and writes, the scrubber port
only reads, and the table scrubs itself in the cycles that neither uses.

After reset the table writes every word to zero with good check bits, one
word per cycle. ``rt_init_done`` rises 1,024 cycles after reset, and no port
is acknowledged before it. An engine request waiting at that moment is
acknowledged in the first cycle after the sweep.

A request is held until its ack, which is given in the access cycle, as on
the shadow store. Read data, corrected, follows two cycles after the ack.
The engine port goes first, then the scrubber port, then the background
scrub. To bound the scrub pass, the background scrub takes one cycle in
every 16 whenever it has work, and the port waiting in that cycle is
acknowledged one cycle later.

The background scrub reads one word at a time. A single-bit error found by
any read, background or port, is repaired by writing the corrected word back
in a later free cycle. The write-back is dropped when the word is written in
the decode cycle of the read or while the write-back waits, so a newer word
from the engine is never overwritten. A background read whose repair finds
another write-back waiting is read again later.

With both ports idle a word takes two cycles, or three when it is repaired,
and a pass 2,048 cycles (32 us) and one more for each repair.
With both ports requesting in every cycle a word takes at most 16 cycles, or
32 when it is repaired, and a pass at most 32,768 cycles (0.51 ms). In the
unit test (``make test-one TEST=unit/rtab``, seed 1) a pass with both ports
busy in every cycle took 16,528 cycles (0.26 ms), and the slowest correction
of an upset took 15,475 cycles with both ports busy and 1,375 cycles with
both idle.

Every detection of any read gives one ``rt_err_valid`` pulse, in the cycle of
the read data. A double-bit error at an address already reported as
uncorrectable is not reported again until the address is written. A read
whose address is written in its decode cycle does not mark the address as
reported.

The ports of the rule table are listed below.

.. csv-table::
   :header: Port, Dir, Width, Description

   "ue_rt_req, ue_rt_we, ue_rt_addr, ue_rt_wdata", in, "1, 1, 10, 120", "Engine access, held until ack"
   rt_ue_ack, out, 1, "Access taken in this cycle"
   "rt_ue_rvalid, rt_ue_rdata", out, "1, 120", "Read data, two cycles after ack"
   "rt_ue_corrected, rt_ue_uncorrectable", out, 1 each, "Single-bit error corrected, double-bit error found"
   "sc_rt_req, sc_rt_addr", in, "1, 10", "Scrubber read, held until ack"
   rt_sc_ack, out, 1, "Read taken in this cycle"
   "rt_sc_rvalid, rt_sc_rdata, rt_sc_uncorrectable", out, "1, 120, 1", "Read data, two cycles after ack"
   rt_init_done, out, 1, "Sweep finished"
   "rt_err_valid, rt_err_uncorrectable, rt_err_addr", out, "1, 1, 10", "Detection pulse, its kind and address"

5.4 Code table read
-------------------

The engine reads the active bank of the range encoder through a port of its
own, without a handshake. The entry is selected from the table flip-flops
combinationally, and the parity error is the parity of the whole stored
entry. Host writes reach only the idle bank, so the value read changes only
at a phase flip.

The engine read port of the range encoder is listed below.

.. csv-table::
   :header: Port, Dir, Width, Description

   "ue_re_field, ue_re_layer, ue_re_slot", in, "1, 1, 6", "Entry of the active bank"
   "re_ue_lo, re_ue_hi, re_ue_valid", out, "16, 16, 1", "Entry contents"
   re_ue_parity_err, out, 1, "Stored parity does not match"

6 Clock Gating
==============

Every array row is clocked through clock gates of its own, so a row that is
not loaded takes no clock edge and its registers hold without a multiplexer.
A row has two gates. The content gate clocks the value, mask, priority, rule
ID, version, poison and parity registers (349 bits at KEY_W = 160) and is
enabled by a WRITE or MOVE to the row. The state gate clocks the three state
bits and is enabled by every state change of the row, which is a WRITE,
STATE or MOVE to the row, the MOVE that frees it as source, and a COMMIT,
RETIRE or SWAP that its tag matches. A broadcast held on a row fault enables
no gate. Scrub repairs and the initialization sweep reach the rows as
WRITE and STATE operations, so they need no term of their own. The state
gate is also held open while rst_n is asserted. A reset that is low from
the start of a simulation has no falling edge, and the state registers would
then be cleared only by a clock edge. The state registers keep their
asynchronous reset, and the contents have none, as before.

Each gate is an instance of dnb_clk_gate. Synthesis maps it to the kit's
integrated clock gate sg13g2_slgcp_1, whose test enable is placed ahead of
the latch. In simulation, lint and the proofs it is a latch that is open
while clk is low and an AND of its output with clk. The wrapper ports are
listed below.

.. csv-table::
   :header: Port, Dir, Width, Description

   clk, in, 1, "Free-running clock"
   en_i, in, 1, "Load enable, sampled while clk is low"
   test_en_i, in, 1, "Test enable, ORed with en_i ahead of the latch. Tied low in the block"
   gclk_o, out, 1, "Gated clock"

At 8 rows per bank (``make pnr-synth``) the block holds 160 gate cells,
128 for the array rows and 32 for the ring buffers, and synthesis gives
371,015 cells, against 423,344 with the hold multiplexers. At full size
(``make synth``) it holds 2,080 gate cells in 2,120,958 cells, against
3,008,516.

The enable must settle before the rising edge like any register input. The
setup and hold checks on the enable are the gate cell's clock gating checks,
which synthesis and the router time from the cell's library, so the
constraints hold no clock gating command.

The ring unit's command record and REENCODE buffer registers load one
64-bit beat at a time, and only while a record or a buffer line is fetched,
so each beat of each of them has a gate of its own. Every RAM wrapper
instance of the block holds more than 4,096 bits and maps to SRAM macros, so
the wrappers' flip-flop storage is not built and needs no gate. The other
wide registers that load rarely are listed below with the decision taken for
each.

.. csv-table::
   :header: Register, Bits, Loaded by, Gated

   "Array rows, contents", "349 per row, 357,376 in all", "WRITE, MOVE", Yes
   "Array rows, state", "3 per row, 3,072 in all", "State changes, reset", Yes
   "fetch_record, hu_rs_rd_data", "1,024 each, 16 gates each", "A beat of a command or buffer fetch", Yes
   "ta_ovl_hit, ta_ovl_prec, ta_ovl_err", "2,049", OVERLAP, "No, not yet"
   "ta_rd_value to ta_rd_parity_err", 353, READ, "No, not yet"
   Range encoder code tables, "512 entries of 34 bits", "Host writes, code table repair, reset", "No, not yet"
   Re-encode sequencer record (record_data), "1,024", "A REENCODE buffer record", "No, not yet"
   Error queue storage (dnb_fifo), "32 words of 54 bits", "A queued error record", "No, not yet"
