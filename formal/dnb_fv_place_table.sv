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

  // Two commands that completed OK after moving entries, which the depth of
  // the bounded tasks must cover
  always @(*) begin
    c_two_moved : cover (u_env.moved_done_q == 2'd2 && u_env.between);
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

`endif

endmodule
