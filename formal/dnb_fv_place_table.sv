// =============================================================================
// dnb_fv_place_table.sv : placement invariants from any legal table
// =============================================================================

module dnb_fv_place_table #(
    parameter int STIM_W     = 64,
    parameter bit FREE_START = 1'b1
) (
    input logic              clk,
    input logic              rst_n,
    input logic [STIM_W-1:0] stim
);

  dnb_fv_place_env #(
      .STIM_W    (STIM_W),
      .FREE_START(FREE_START)
  ) u_env (
      .clk  (clk),
      .rst_n(rst_n),
      .stim (stim)
  );

  `include "dnb_params.vh"
  `include "dnb_entry_defs.vh"

  // ===========================================================================
  // Scale ready rule
  // ===========================================================================
  // The proof tasks cut the rank unit's ready flag and the product of the
  // rank multiply, so the target is any position of the profile, held from
  // the cycle that loads it. The flag is low after reset and for two cycles
  // after a scale start, may rise once a division has begun, and stays up
  // until the next scale start, which covers a divider of any length. The
  // proof assumes the rule and the simulation checks it on the RTL.
  wire  scale_start = u_env.u_place.u_rank.scale_start_i;
  wire  scale_begun = u_env.u_place.u_rank.start_q;
  wire  scale_ready = u_env.u_place.u_rank.ready_q;
  logic scale_clear_q;
  logic scale_armed_q;
  logic scale_ready_q;
  logic scale_rule_ok;

  initial begin
    scale_clear_q = 1'b1;
    scale_armed_q = 1'b0;
    scale_ready_q = 1'b0;
  end

  always @(posedge clk) begin
    scale_clear_q <= !rst_n || scale_start || scale_begun;
    scale_armed_q <= rst_n && (scale_armed_q || scale_begun);
    scale_ready_q <= scale_ready;
  end

  always @(*) begin
    if (scale_clear_q) begin
      scale_rule_ok = !scale_ready;
    end else if (scale_ready_q) begin
      scale_rule_ok = scale_ready;
    end else begin
      scale_rule_ok = scale_armed_q || !scale_ready;
    end
  end

`ifdef FORMAL

  // Clock and inputs
  // The row clock gates make clk one of several clocks to the prover, so each
  // prover step is half a period. The stimulus changes only with the rising
  // edge, as a register would drive it.
  logic         prover_clock;
  logic [127:0] stim_held;

  dnb_fv_clock u_clock (.clock(prover_clock));

  dnb_fv_hold u_hold (
      .value({{(128 - STIM_W) {1'b0}}, stim}),
      .held (stim_held)
  );

  always @(*) assume (clk == prover_clock);

  always @(*) if (!clk) assume (stim == stim_held[STIM_W-1:0]);

  // Reset in the first cycle only
  logic first_q;

  initial first_q = 1'b1;

  always @(posedge clk) first_q <= 1'b0;

  always @(*) assume (rst_n == !first_q);

  // Start table
  // Rows, shadow words and ledger hold the prover's values, which nothing
  // changes before the first command, and together with the binding they
  // must meet the whole table invariant.
  always @(*) begin
    if (u_env.ready && !u_env.started_q) assume (u_env.table_ok);
  end

`ifdef SCALE_CUT
  // Scale cut
  always @(*) assume (scale_rule_ok);
`endif

  // ORDER_ONLY and COUNT_ONLY split the checks between two tasks. The
  // checks are combinational, so each holds in the cycle that it describes.
  always @(*) begin
    if (u_env.ready) begin
`ifndef COUNT_ONLY
      if (u_env.started_q) begin
        f_order : assert (u_env.order_changed_ok);
      end
`endif
`ifndef ORDER_ONLY
      f_slot : assert (u_env.slot_ok);
      f_status : assert (u_env.status_ok);
      if (u_env.settled) begin
        f_count : assert (u_env.count_all_ok);
        f_shadow : assert (u_env.shadow_ok);
        f_health : assert (u_env.health_ok);
      end
`endif
    end
  end

  // Commands that completed OK, with and without moves, which show what the
  // depth of the bounded tasks covers
  always @(*) begin
    if (u_env.between) begin
      c_one_ok : cover (u_env.ok_done_q == 2'd1);
      c_one_placed : cover (u_env.insert_done_q == 2'd1);
      c_two_placed : cover (u_env.insert_done_q == 2'd2);
      c_one_moved : cover (u_env.moved_done_q == 2'd1);
      c_two_moved : cover (u_env.moved_done_q == 2'd2);
    end
  end

  // The first MOVE that reaches the array
  always @(*) begin
    c_move : cover (u_env.ready && u_env.ms_ta_op == DNB_OP_MOVE);
  end

`else

  a_order :
  assert property (@(posedge clk) disable iff (!rst_n) u_env.ready |-> u_env.order_ok);

  a_order_changed :
  assert property (@(posedge clk) disable iff (!rst_n) u_env.started_q |-> u_env.order_changed_ok);

  a_slot :
  assert property (@(posedge clk) disable iff (!rst_n) u_env.ready |-> u_env.slot_ok);

  a_status :
  assert property (@(posedge clk) disable iff (!rst_n) u_env.status_ok);

  a_count :
  assert property (@(posedge clk) disable iff (!rst_n) u_env.between |-> u_env.count_all_ok);

  a_shadow :
  assert property (@(posedge clk) disable iff (!rst_n) u_env.between |-> u_env.shadow_ok);

  a_health :
  assert property (@(posedge clk) disable iff (!rst_n) u_env.ready |-> u_env.health_ok);

  a_scale_rule :
  assert property (@(posedge clk) disable iff (!rst_n) scale_rule_ok);

`endif

endmodule
