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

3.9 Update engine
-----------------

The update engine ``dnb_ue_engine`` executes the rule commands of the
interface specification, section 8, one at a time. It takes a record from the
ring unit, makes checks 1 to 15 of section 8.4 in their order, and then
writes the rule through the scheduler's ``ue_ms_`` port, the shadow store,
the action store, the hit counters and the rule table ``dnb_ue_rtab``. It
contains the range expander ``dnb_ue_expand``, the free row counts
``dnb_ue_free`` and the placement unit ``dnb_ue_place``, which owns the
scheduler and shadow store ports and runs the placement of the Danube-ACL
Rule Management Specification, section 3.2, and every broadcast.

A command passes the states below.

.. csv-table::
   :header: State, Work

   CHECK, "Checks 1 to 9 on the registered record, reserved bits reduced on the accepting edge"
   "CODE_SRC, CODE_DST", "Check 10, one cycle a field on the combinational read port of the active code bank"
   "TABLE_READ, TABLE_WAIT, TABLE_CHECK", "Rule table word read, checks 11 to 14. DELETE continues with its RETIRE"
   COUNT, "Check 15 once the expansion count is known. The expander was started in CHECK"
   "NEXT, PLACE, PLACE_WAIT", "One prefix pair a placement, the entry assembled from the record and the pair"
   FINISH, "Action word and counter clear (INSERT only), in parallel"
   "BCAST, BCAST_WAIT", "COMMIT, SWAP or RETIRE, also the RETIRE of a rollback"
   TABLE_WRITE, "Rule table word. A DELETE then waits DNB_DRAIN_CYCLES after its RETIRE"
   "PURGE, PURGE_WAIT", "After a hard fault, every row that the command wrote is set FREE by a single-row state write"
   CPL, "Completion held until the ring unit takes it"

The rule table word is written after the broadcast, so a command that ends
with a hard fault leaves it unchanged. A hard fault forbids the RETIRE of a
rollback, so the rows written by the command are kept in a 1,024-bit vector
and freed one slot each by a state write, which is allowed while rows are in
error. The scrubber's rule 7 of the Danube-ACL Rule Management Specification
sees the rule and version being written on ``ue_sc_cmd_*`` until the
completion.

Placement works on row vectors in flip-flops and on two-stage encoders
``dnb_ue_find`` (groups of 32 rows, then 32 groups), built from the
first-one and last-one tree ``dnb_ue_tree``. Every decision is made in the six
cycles between a response and the next grant. The cycles after the response
R of an overlap search or a move are listed below.

.. csv-table::
   :header: Cycle, Work

   R, "Overlap result less the rule's own rows, split into preceding and following rows, first encoder stage"
   R + 1, "Second stage, boundaries registered. The shadow read of the move candidate starts"
   R + 2, "Free rows strictly between the bounds, first stage"
   R + 3, "Second stage, first and last free row of the window registered"
   R + 4, "Decision. A row write or move is requested with its shadow words"
   R + 5, "The candidate's overlap search is loaded from its shadow words and requested"
   R + 6, "Next grant"

The engine's ports are listed below. ENTRIES is BANKS x ROWS and AW is its
address width. The engine has the parameters BANKS, ROWS, KEY_W and PORT_W,
and the bit positions of the port and code fields in both key formats
(K4_SRC_PORT to K6_DST_CODE0), which default to the positions of the
interface specification, section 3.2.

.. csv-table::
   :header: Port, Dir, Width, Description

   "ms_init_done, hu_bank_bind", in, "1, 2 x BANKS", "No command before the sweep ends. Bank binding, read at the start of a command"
   "hu_ue_cmd_valid, hu_ue_cmd", in, "1, 1,024", "Command record from the ring unit"
   ue_hu_cmd_ready, out, 1, "High only while no command is held"
   "ue_hu_cpl_valid, ue_hu_cpl_status, ue_hu_cpl_reason, ue_hu_cpl_rule_id, ue_hu_cpl_entries, ue_hu_cpl_moves", out, "1, 4, 8, 10, 10, 16", "Completion, held until hu_ue_cpl_ready"
   hu_ue_cpl_ready, in, 1, "Ring unit takes the completion"
   ue_hu_hard_fault, out, 1, "Pulse with an UNCORRECTABLE completion caused by a hard row fault"
   ue_hu_idle, out, 1, "No command held"
   "ue_ms_req .. ue_ms_pair", out, "as section 3.7", "Scheduler request, held until ms_ue_gnt. A broadcast is withdrawn while ta_err_any is high"
   "ms_ue_gnt, ms_ue_rsp_valid", in, 1 each, "Grant and response"
   "ta_ovl_hit, ta_ovl_prec, ta_ovl_err", in, "ENTRIES, ENTRIES, 1", "Overlap result"
   "ta_err_any, ta_row_free, ta_row_rule_id, ta_row_error", in, "1, ENTRIES, 10 x ENTRIES, ENTRIES", "Array state. ta_row_error keeps poisoned and faulty rows from being moved"
   "ue_ss_req, ue_ss_we, ue_ss_addr, ue_ss_wdata", out, "1, 1, AW, 2 x KEY_W + 27", "Shadow store, first claim on the store"
   "ss_ue_ack, ss_ue_rvalid, ss_ue_rdata, ss_ue_corrected, ss_ue_uncorrectable", in, , "Shadow store response"
   "ue_as_req, ue_as_we, ue_as_addr, ue_as_wdata", out, "1, 1, 11, 32", "Action word at {version, rule ID}, held until ack"
   "as_ue_ack, as_ue_rdata, as_ue_corrected, as_ue_uncorrectable", in, "1, 32, 1, 1", "Action store response, read data unused"
   "ue_re_field, ue_re_layer, ue_re_slot", out, "1, 1, 6", "Entry of the active code bank"
   "re_ue_lo, re_ue_hi, re_ue_valid, re_ue_parity_err", in, "16, 16, 1, 1", "Combinational answer"
   "ue_rt_req, ue_rt_we, ue_rt_addr, ue_rt_wdata", out, "1, 1, 10, 120", "Rule table word, held until ack"
   "rt_ue_ack, rt_ue_rvalid, rt_ue_rdata, rt_ue_corrected, rt_ue_uncorrectable", in, "1, 1, 120, 1, 1", "Rule table response"
   "ue_hc_clear_req, ue_hc_clear_id", out, "1, 10", "Clear both counters of the rule ID, held until ack"
   hc_ue_clear_ack, in, 1, "Zero word written"
   ue_sc_repair_wait, out, 1, "The engine waits for rows in error to be repaired"
   "ue_sc_cmd_active, ue_sc_cmd_rule_id, ue_sc_cmd_version", out, "1, 10, 1", "Rule and version being written, from the first placement to the completion"
   sc_ue_hard_fault, in, 1, "Every row still in error is a known hard fault"

The action store takes the engine's write in the bubble's S7 cycle when the
host does not request it, so a host access is never delayed by the engine.
