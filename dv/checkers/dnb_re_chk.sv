// =============================================================================
// dnb_re_chk.sv : code table access, flip and phase checks
// =============================================================================

module dnb_re_chk #(
    parameter ACTIVE_W = 8704
) (
    input logic                clk,
    input logic                rst_n,
    input logic                kb_valid_s0,
    input logic                re_phase,
    input logic                re_phase_s1,
    input logic [         6:0] re_src_code0_s2_d,
    input logic [         6:0] re_src_code1_s2_d,
    input logic [         6:0] re_dst_code0_s2_d,
    input logic [         6:0] re_dst_code1_s2_d,
    input logic [         3:0] re_layer_err_s1,
    input logic                hu_re_req,
    input logic                hu_re_we,
    input logic                hu_re_copy,
    input logic                hu_re_active,
    input logic                re_hu_ack,
    input logic                re_hu_parity_err,
    input logic                hu_re_flip_req,
    input logic                re_hu_flip_done,
    input logic                re_hu_flip_ok,
    input logic                re_flip_busy,
    input logic [ACTIVE_W-1:0] re_active_entries,
    input logic                hu_re_field,
    input logic                hu_re_layer,
    input logic [         5:0] hu_re_slot,
    input logic [        15:0] re_hu_lo,
    input logic [        15:0] re_hu_hi,
    input logic                re_hu_valid,
    input logic                ue_re_field,
    input logic                ue_re_layer,
    input logic [         5:0] ue_re_slot,
    input logic [        15:0] re_ue_lo,
    input logic [        15:0] re_ue_hi,
    input logic                re_ue_valid,
    input logic                re_ue_parity_err
);

  // A flip walks 64 slots after its start cycle. An access may wait behind a
  // whole walk.
  localparam FLIP_CYCLES = 70;
  localparam ACCESS_CYCLES = FLIP_CYCLES + 2;
  localparam MAX_CODE = 64;

  logic live;
  logic write_done;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live <= 1'b0;
    end else begin
      live <= 1'b1;
    end
  end

  // The write took effect on the edge that raised the ack
  assign write_done = re_hu_ack && hu_re_we;

  // ===========================================================================
  // Host access handshake
  // ===========================================================================

  a_ack_needs_req :
  assert property (@(posedge clk) disable iff (!rst_n) re_hu_ack |-> hu_re_req)
  else $error("access ack without a held request");

  a_ack_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) re_hu_ack |=> !re_hu_ack)
  else $error("access ack longer than one cycle");

  a_ack_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      hu_re_req && !re_hu_ack |-> ##[0:ACCESS_CYCLES] re_hu_ack)
  else $error("access not acknowledged in time");

  a_done_needs_req :
  assert property (@(posedge clk) disable iff (!rst_n) re_hu_flip_done |-> hu_re_flip_req)
  else $error("flip done without a held request");

  a_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) re_hu_flip_done |=> !re_hu_flip_done)
  else $error("flip done longer than one cycle");

  a_flip_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      hu_re_flip_req && !re_hu_flip_done |-> ##[0:FLIP_CYCLES] re_hu_flip_done)
  else $error("flip check not finished in time");

  a_no_access_in_walk :
  assert property (@(posedge clk) disable iff (!rst_n) re_flip_busy |=> !re_hu_ack)
  else $error("table access served during the flip check");

  // ===========================================================================
  // Phase
  // ===========================================================================

  a_phase_only_on_flip :
  assert property (@(posedge clk) disable iff (!rst_n) live && re_phase != $past(
      re_phase
  ) |-> re_hu_flip_done && re_hu_flip_ok)
  else $error("phase changed without a successful flip");

  a_flip_ok_toggles :
  assert property (@(posedge clk) disable iff (!rst_n)
      live && re_hu_flip_done && re_hu_flip_ok |-> re_phase != $past(
      re_phase
  ))
  else $error("successful flip left the phase");

  a_phase_s1 :
  assert property (@(posedge clk) disable iff (!rst_n) live |-> re_phase_s1 == $past(re_phase))
  else $error("re_phase_s1 is not the phase of the previous cycle");

  // ===========================================================================
  // Writes and codes
  // ===========================================================================

  a_write_idle_only :
  assert property (@(posedge clk) disable iff (!rst_n) live && write_done && $stable(
      re_phase
  ) |-> $stable(
      re_active_entries
  ))
  else $error("table write changed the active bank");

  a_code_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      re_src_code0_s2_d <= MAX_CODE && re_src_code1_s2_d <= MAX_CODE &&
      re_dst_code0_s2_d <= MAX_CODE && re_dst_code1_s2_d <= MAX_CODE)
  else $error("code above the slot count");

  a_bubble_codes :
  assert property (@(posedge clk) disable iff (!rst_n) live && !$past(
      kb_valid_s0
  ) |-> (re_src_code0_s2_d | re_src_code1_s2_d | re_dst_code0_s2_d | re_dst_code1_s2_d) == '0)
  else $error("codes on a cycle without a key");

  // ===========================================================================
  // Engine read port
  // ===========================================================================

  // A host read of the active bank at the engine's address returns what the
  // engine port showed in the access cycle.
  logic        same_entry;
  logic [ 7:0] engine_address;
  logic [ 7:0] host_address;
  logic [33:0] engine_entry;
  logic [33:0] host_entry;

  assign engine_address = {ue_re_field, ue_re_layer, ue_re_slot};
  assign host_address   = {hu_re_field, hu_re_layer, hu_re_slot};
  assign same_entry     = engine_address == host_address;
  assign engine_entry   = {re_ue_lo, re_ue_hi, re_ue_valid, re_ue_parity_err};
  assign host_entry     = {re_hu_lo, re_hu_hi, re_hu_valid, re_hu_parity_err};

  a_engine_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      live && re_hu_ack && !hu_re_we && !hu_re_copy && hu_re_active && $stable(
      re_phase
  ) && $past(
      same_entry
  ) |-> host_entry == $past(
      engine_entry
  ))
  else $error("engine read port disagrees with the host read of the active bank");

  // ===========================================================================
  // Coverage
  // ===========================================================================

  c_write :
  cover property (@(posedge clk) disable iff (!rst_n) write_done);

  c_read_active :
  cover property (@(posedge clk) disable iff (!rst_n) re_hu_ack && !hu_re_we && hu_re_active);

  c_read_parity_err :
  cover property (@(posedge clk) disable iff (!rst_n) re_hu_ack && !hu_re_we && re_hu_parity_err);

  c_access_in_walk :
  cover property (@(posedge clk) disable iff (!rst_n) re_flip_busy && hu_re_req);

  c_flip_ok :
  cover property (@(posedge clk) disable iff (!rst_n) re_hu_flip_done && re_hu_flip_ok);

  c_flip_refused :
  cover property (@(posedge clk) disable iff (!rst_n) re_hu_flip_done && !re_hu_flip_ok);

  c_layer_err :
  cover property (@(posedge clk) disable iff (!rst_n) |re_layer_err_s1);

  c_last_slot :
  cover property (@(posedge clk) disable iff (!rst_n)
      re_src_code0_s2_d == MAX_CODE || re_dst_code1_s2_d == MAX_CODE);

  c_engine_read_checked :
  cover property (@(posedge clk) disable iff (!rst_n)
      re_hu_ack && !hu_re_we && hu_re_active && $past(
      same_entry
  ));

  c_key_at_flip :
  cover property (@(posedge clk) disable iff (!rst_n)
      kb_valid_s0 && re_hu_flip_done && re_hu_flip_ok);

endmodule

bind dnb_re_encoder dnb_re_chk #(
    .ACTIVE_W(BANK_ENTRIES * ENTRY_W)
) u_re_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .kb_valid_s0      (kb_valid_s0),
    .re_phase         (re_phase),
    .re_phase_s1      (re_phase_s1),
    .re_src_code0_s2_d(re_src_code0_s2_d),
    .re_src_code1_s2_d(re_src_code1_s2_d),
    .re_dst_code0_s2_d(re_dst_code0_s2_d),
    .re_dst_code1_s2_d(re_dst_code1_s2_d),
    .re_layer_err_s1  (re_layer_err_s1),
    .hu_re_req        (hu_re_req),
    .hu_re_we         (hu_re_we),
    .hu_re_copy       (hu_re_copy),
    .hu_re_active     (hu_re_active),
    .re_hu_ack        (re_hu_ack),
    .re_hu_parity_err (re_hu_parity_err),
    .hu_re_flip_req   (hu_re_flip_req),
    .re_hu_flip_done  (re_hu_flip_done),
    .re_hu_flip_ok    (re_hu_flip_ok),
    .re_flip_busy     (re_flip_busy),
    .re_active_entries(re_active_entries),
    .hu_re_field      (hu_re_field),
    .hu_re_layer      (hu_re_layer),
    .hu_re_slot       (hu_re_slot),
    .re_hu_lo         (re_hu_lo),
    .re_hu_hi         (re_hu_hi),
    .re_hu_valid      (re_hu_valid),
    .ue_re_field      (ue_re_field),
    .ue_re_layer      (ue_re_layer),
    .ue_re_slot       (ue_re_slot),
    .re_ue_lo         (re_ue_lo),
    .re_ue_hi         (re_ue_hi),
    .re_ue_valid      (re_ue_valid),
    .re_ue_parity_err (re_ue_parity_err)
);
