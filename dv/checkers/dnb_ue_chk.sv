// =============================================================================
// dnb_ue_chk.sv : update engine handshake and broadcast checks
// =============================================================================

module dnb_ue_chk #(
    parameter int BANKS = 8,
    parameter int ROWS  = 128,
    parameter int KEY_W = 160
) (
    input logic                            clk,
    input logic                            rst_n,
    input logic                            hu_ue_cmd_valid,
    input logic                            ue_hu_cmd_ready,
    input logic                            ue_hu_cpl_valid,
    input logic [                     3:0] ue_hu_cpl_status,
    input logic [                     7:0] ue_hu_cpl_reason,
    input logic [                     9:0] ue_hu_cpl_rule_id,
    input logic [                     9:0] ue_hu_cpl_entries,
    input logic [                    15:0] ue_hu_cpl_moves,
    input logic                            hu_ue_cpl_ready,
    input logic                            ue_hu_hard_fault,
    input logic                            ue_hu_idle,
    input logic                            rs_ue_req,
    input logic [                     1:0] rs_ue_op,
    input logic                            rs_ue_first,
    input logic                            svc_take,
    input logic                            ue_rs_done,
    input logic [                     3:0] ue_rs_status,
    input logic                            ue_rs_hard_fault,
    input logic                            ue_rs_rule_upd,
    input logic [                     9:0] ue_rs_rule_upd_id,
    input logic                            ue_ms_req,
    input logic [                     3:0] ue_ms_op,
    input logic [$clog2(BANKS*ROWS)-1:0]   ue_ms_row,
    input logic [$clog2(BANKS*ROWS)-1:0]   ue_ms_src_row,
    input logic [           2*KEY_W-1:0]   ue_ms_value,
    input logic [           2*KEY_W-1:0]   ue_ms_mask,
    input logic [                    15:0] ue_ms_priority,
    input logic [                     9:0] ue_ms_rule_id,
    input logic                            ue_ms_version,
    input logic [                     2:0] ue_ms_state,
    input logic [             BANKS-1:0]   ue_ms_bank_en,
    input logic                            ue_ms_pair,
    input logic                            ms_ue_gnt,
    input logic                            pin_owns,
    input logic [         BANKS*ROWS-1:0]  ta_row_error,
    input logic [       BANKS*ROWS*3-1:0]  ta_row_state,
    input logic                            ta_err_any,
    input logic                            ue_ss_req,
    input logic                            ue_ss_we,
    input logic [$clog2(BANKS*ROWS)-1:0]   ue_ss_addr,
    input logic                            ss_ue_ack,
    input logic                            ue_as_req,
    input logic                            ue_as_we,
    input logic [                    10:0] ue_as_addr,
    input logic [                    31:0] ue_as_wdata,
    input logic                            as_ue_ack,
    input logic                            ue_rt_req,
    input logic                            ue_rt_we,
    input logic [                     9:0] ue_rt_addr,
    input logic [                   119:0] ue_rt_wdata,
    input logic                            rt_ue_ack,
    input logic                            ue_hc_clear_req,
    input logic [                     9:0] ue_hc_clear_id,
    input logic                            hc_ue_clear_ack,
    input logic                            ue_sc_repair_wait,
    input logic                            ue_sc_cmd_active,
    input logic [         BANKS*ROWS-1:0]  budget_vec,
    input logic [                    15:0] command_moves
);

  `include "dnb_entry_defs.vh"
  `include "dnb_cmd_defs.vh"

  wire take = hu_ue_cmd_valid && ue_hu_cmd_ready;
  wire posted = ue_hu_cpl_valid && hu_ue_cpl_ready;
  wire bcast_op = (ue_ms_op == DNB_OP_COMMIT) || (ue_ms_op == DNB_OP_RETIRE) || (ue_ms_op == DNB_OP_SWAP);
  wire row_op = (ue_ms_op == DNB_OP_WRITE) || (ue_ms_op == DNB_OP_MOVE);

  // Command in execution, from its hand-over to its completion, and
  // service operation from its start to its done
  logic busy;
  logic svc_busy;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy <= 1'b0;
    end else if (take) begin
      busy <= 1'b1;
    end else if (posted) begin
      busy <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      svc_busy <= 1'b0;
    end else if (svc_take) begin
      svc_busy <= 1'b1;
    end else if (ue_rs_done) begin
      svc_busy <= 1'b0;
    end
  end

  // Last shadow word written, including a write accepted in this cycle
  localparam int AW = $clog2(BANKS * ROWS);
  logic [AW-1:0] shadow_last;
  logic [AW-1:0] shadow_now;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_last <= '0;
    end else if (ue_ss_req && ue_ss_we && ss_ue_ack) begin
      shadow_last <= ue_ss_addr;
    end
  end

  assign shadow_now = (ue_ss_req && ue_ss_we && ss_ue_ack) ? ue_ss_addr : shadow_last;

  // ===========================================================================
  // Command ring
  // ===========================================================================
  a_one_command :
  assert property (@(posedge clk) disable iff (!rst_n) ue_hu_cmd_ready |-> !busy && ue_hu_idle)
  else $error("engine offered to take a command while one is in execution");

  a_cpl_in_command :
  assert property (@(posedge clk) disable iff (!rst_n) ue_hu_cpl_valid |-> busy)
  else $error("completion without a command");

  a_cpl_held :
  assert property (@(posedge clk) disable iff (!rst_n) ue_hu_cpl_valid && !hu_ue_cpl_ready |=>
      ue_hu_cpl_valid && $stable(
      {ue_hu_cpl_status, ue_hu_cpl_reason, ue_hu_cpl_rule_id, ue_hu_cpl_entries, ue_hu_cpl_moves}
  ))
  else $error("completion dropped or changed before it was taken");

  a_hard_fault_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) ue_hu_hard_fault |->
      posted && ue_hu_cpl_status == DNB_CS_UNCORRECTABLE)
  else $error("hard fault pulse outside an UNCORRECTABLE completion");

  a_idle :
  assert property (@(posedge clk) disable iff (!rst_n) ue_hu_idle |-> !busy)
  else $error("engine reports idle while it holds a command");

  a_quiet_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !busy && !svc_busy |->
      !ue_ms_req && !ue_as_req && !ue_rt_req && !ue_hc_clear_req && !ue_sc_cmd_active)
  else $error("engine requests a unit without a command or service operation");

  // ===========================================================================
  // Service port
  // ===========================================================================
  a_svc_alone :
  assert property (@(posedge clk) disable iff (!rst_n) svc_take |-> !busy && !svc_busy && rs_ue_req)
  else $error("service operation started beside a command or another operation");

  a_svc_no_cmd :
  assert property (@(posedge clk) disable iff (!rst_n) svc_busy |-> !ue_hu_cmd_ready && !ue_hu_cpl_valid)
  else $error("ring command port active during a service operation");

  a_svc_req_held :
  assert property (@(posedge clk) disable iff (!rst_n) svc_busy && !ue_rs_done |-> rs_ue_req)
  else $error("service request dropped before its done");

  a_done_in_op :
  assert property (@(posedge clk) disable iff (!rst_n) ue_rs_done |-> svc_busy)
  else $error("done without a service operation");

  a_done_status :
  assert property (@(posedge clk) disable iff (!rst_n) ue_rs_done |->
      ue_rs_status inside {DNB_CS_OK, DNB_CS_NO_SLOT, DNB_CS_UNCORRECTABLE})
  else $error("service operation ended with status %0d", ue_rs_status);

  a_svc_hard_fault :
  assert property (@(posedge clk) disable iff (!rst_n) ue_rs_hard_fault |->
      ue_rs_done && ue_rs_status == DNB_CS_UNCORRECTABLE)
  else $error("hard fault outside an UNCORRECTABLE done");

  a_first_with_place :
  assert property (@(posedge clk) disable iff (!rst_n) rs_ue_first |->
      rs_ue_req && rs_ue_op == DNB_RS_OP_PLACE)
  else $error("first-operation flag without a PLACE request");

  // ===========================================================================
  // Move budget of a command
  // ===========================================================================
  // A ring command and the first PLACE of a REENCODE start a budget, and
  // every other service operation keeps the one of its REENCODE.
  wire budget_start = take || (svc_take && rs_ue_op == DNB_RS_OP_PLACE && rs_ue_first);

  a_budget_start :
  assert property (@(posedge clk) disable iff (!rst_n) budget_start |=>
      budget_vec == '0 && command_moves == '0)
  else $error("command started with %0d budget positions and %0d moves", $countones(budget_vec),
              command_moves);

  a_budget_carried :
  assert property (@(posedge clk) disable iff (!rst_n) svc_take && !budget_start |=>
      budget_vec == $past(budget_vec) && command_moves == $past(command_moves))
  else $error("service operation %0d within a REENCODE changed its move budget", $past(rs_ue_op));

  a_rule_upd :
  assert property (@(posedge clk) disable iff (!rst_n) ue_rs_rule_upd |->
      $past(ue_rt_req && rt_ue_ack && ue_rt_we) && ue_rs_rule_upd_id == $past(ue_rt_addr))
  else $error("rule update reported without its rule table write");

  // ===========================================================================
  // Scheduler port
  // ===========================================================================
  a_ms_held :
  assert property (@(posedge clk) disable iff (!rst_n) ue_ms_req && !ms_ue_gnt && !bcast_op |=>
      ue_ms_req && $stable(
      {ue_ms_op, ue_ms_row, ue_ms_src_row, ue_ms_value, ue_ms_mask, ue_ms_priority,
       ue_ms_rule_id, ue_ms_version, ue_ms_state, ue_ms_bank_en, ue_ms_pair}
  ))
  else $error("array operation dropped or changed before its grant");

  // A broadcast may only be withdrawn because a row is in error
  a_bcast_held :
  assert property (@(posedge clk) disable iff (!rst_n) ue_ms_req && !ms_ue_gnt && bcast_op |=>
      (ue_ms_req || ta_err_any) && $stable(
      {ue_ms_op, ue_ms_rule_id, ue_ms_version}
  ))
  else $error("broadcast dropped or changed before its grant");

  a_bcast_no_error :
  assert property (@(posedge clk) disable iff (!rst_n) ue_ms_req && bcast_op |-> !ta_err_any)
  else $error("broadcast requested while a row is in error");

  a_bcast_wait :
  assert property (@(posedge clk) disable iff (!rst_n) ue_sc_repair_wait |-> !(ue_ms_req && bcast_op))
  else $error("broadcast requested while waiting for repair");

  a_ms_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      ue_ms_req
  ) && (!ue_ms_req || !$isunknown(
      {ue_ms_op, ue_ms_row, ue_ms_src_row, ue_ms_priority, ue_ms_rule_id, ue_ms_version,
       ue_ms_state, ue_ms_bank_en, ue_ms_pair}
  )))
  else $error("array request or its fields unknown");

  a_gnt_requested :
  assert property (@(posedge clk) disable iff (!rst_n) ms_ue_gnt |-> ue_ms_req)
  else $error("grant without a request");

  // The shadow word goes in before the row that it describes
  a_shadow_first :
  assert property (@(posedge clk) disable iff (!rst_n) ms_ue_gnt && row_op |->
      !(ue_ss_req && ue_ss_we && !ss_ue_ack))
  else $error("row write granted before its shadow word was written");

  // The last shadow word written belongs to the row (pair) being written
  a_shadow_of_row :
  assert property (@(posedge clk) disable iff (!rst_n) ms_ue_gnt && row_op |->
      shadow_now == ue_ms_row || (ue_ms_pair && shadow_now == ue_ms_row + AW'(ROWS)))
  else $error("row %0d granted, last shadow word written is %0d", ue_ms_row, shadow_now);

  // An in-place rewrite keeps the row's state, unless the row is in error
  a_pin_state :
  assert property (@(posedge clk) disable iff (!rst_n) ms_ue_gnt && pin_owns |->
      ue_ms_op == DNB_OP_WRITE
      && (ta_row_error[ue_ms_row] || ue_ms_state == ta_row_state[ue_ms_row*3+:3]))
  else $error("in-place rewrite of row %0d changes its state", ue_ms_row);

  // ===========================================================================
  // Store, table and counter ports
  // ===========================================================================
  a_ss_held :
  assert property (@(posedge clk) disable iff (!rst_n) ue_ss_req && !ss_ue_ack |=>
      ue_ss_req && $stable(
      {ue_ss_we, ue_ss_addr}
  ))
  else $error("shadow request dropped or changed before its ack");

  a_as_held :
  assert property (@(posedge clk) disable iff (!rst_n) ue_as_req && !as_ue_ack |=>
      ue_as_req && $stable(
      {ue_as_we, ue_as_addr, ue_as_wdata}
  ))
  else $error("action request dropped or changed before its ack");

  a_rt_held :
  assert property (@(posedge clk) disable iff (!rst_n) ue_rt_req && !rt_ue_ack |=>
      ue_rt_req && $stable(
      {ue_rt_we, ue_rt_addr, ue_rt_wdata}
  ))
  else $error("rule table request dropped or changed before its ack");

  a_hc_held :
  assert property (@(posedge clk) disable iff (!rst_n) ue_hc_clear_req && !hc_ue_clear_ack |=>
      ue_hc_clear_req && $stable(
      ue_hc_clear_id
  ))
  else $error("counter clear dropped or changed before its ack");

endmodule

bind dnb_ue_engine dnb_ue_chk #(
    .BANKS(BANKS),
    .ROWS (ROWS),
    .KEY_W(KEY_W)
) u_ue_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .hu_ue_cmd_valid  (hu_ue_cmd_valid),
    .ue_hu_cmd_ready  (ue_hu_cmd_ready),
    .ue_hu_cpl_valid  (ue_hu_cpl_valid),
    .ue_hu_cpl_status (ue_hu_cpl_status),
    .ue_hu_cpl_reason (ue_hu_cpl_reason),
    .ue_hu_cpl_rule_id(ue_hu_cpl_rule_id),
    .ue_hu_cpl_entries(ue_hu_cpl_entries),
    .ue_hu_cpl_moves  (ue_hu_cpl_moves),
    .hu_ue_cpl_ready  (hu_ue_cpl_ready),
    .ue_hu_hard_fault (ue_hu_hard_fault),
    .ue_hu_idle       (ue_hu_idle),
    .rs_ue_req        (rs_ue_req),
    .rs_ue_op         (rs_ue_op),
    .rs_ue_first      (rs_ue_first),
    .svc_take         (svc_take),
    .ue_rs_done       (ue_rs_done),
    .ue_rs_status     (ue_rs_status),
    .ue_rs_hard_fault (ue_rs_hard_fault),
    .ue_rs_rule_upd   (ue_rs_rule_upd),
    .ue_rs_rule_upd_id(ue_rs_rule_upd_id),
    .ue_ms_req        (ue_ms_req),
    .ue_ms_op         (ue_ms_op),
    .ue_ms_row        (ue_ms_row),
    .ue_ms_src_row    (ue_ms_src_row),
    .ue_ms_value      (ue_ms_value),
    .ue_ms_mask       (ue_ms_mask),
    .ue_ms_priority   (ue_ms_priority),
    .ue_ms_rule_id    (ue_ms_rule_id),
    .ue_ms_version    (ue_ms_version),
    .ue_ms_state      (ue_ms_state),
    .ue_ms_bank_en    (ue_ms_bank_en),
    .ue_ms_pair       (ue_ms_pair),
    .ms_ue_gnt        (ms_ue_gnt),
    .pin_owns         (pin_owns),
    .ta_row_error     (ta_row_error),
    .ta_row_state     (ta_row_state),
    .ta_err_any       (ta_err_any),
    .ue_ss_req        (ue_ss_req),
    .ue_ss_we         (ue_ss_we),
    .ue_ss_addr       (ue_ss_addr),
    .ss_ue_ack        (ss_ue_ack),
    .ue_as_req        (ue_as_req),
    .ue_as_we         (ue_as_we),
    .ue_as_addr       (ue_as_addr),
    .ue_as_wdata      (ue_as_wdata),
    .as_ue_ack        (as_ue_ack),
    .ue_rt_req        (ue_rt_req),
    .ue_rt_we         (ue_rt_we),
    .ue_rt_addr       (ue_rt_addr),
    .ue_rt_wdata      (ue_rt_wdata),
    .rt_ue_ack        (rt_ue_ack),
    .ue_hc_clear_req  (ue_hc_clear_req),
    .ue_hc_clear_id   (ue_hc_clear_id),
    .hc_ue_clear_ack  (hc_ue_clear_ack),
    .ue_sc_repair_wait(ue_sc_repair_wait),
    .ue_sc_cmd_active (ue_sc_cmd_active),
    .budget_vec       (u_place.budget_vec),
    .command_moves    (u_place.command_moves_q)
);
