// =============================================================================
// dnb_fv_grant.sv : proof that every slot request is granted in time
// =============================================================================

module dnb_fv_grant #(
    parameter int STIM_W = 96
) (
    input logic              clk,
    input logic              rst_n,
    input logic [STIM_W-1:0] stim
);

  dnb_fv_env #(
      .STIM_W(STIM_W)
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

  always @(posedge clk) begin
    if (rst_n) begin
      f_bind : assert (u_env.bind_ok);
      f_init_quiet : assert (u_env.init_quiet);
      f_wait : assert (u_env.wait_ok);
      f_grant : assert (u_env.req_wait_q < 4'd8);
      // The harness has no re-encode sequencer, so no service operation and
      // no in-place rewrite ever starts
      f_no_service : assert (!u_env.u_ue.u_intake.svc_q && u_env.u_ue.u_control.state < 5'd18 && u_env.u_ue.pn_idle);
    end
  end

`else

  a_grant :
  assert property (@(posedge clk) disable iff (!rst_n) u_env.ue_ms_req |-> ##[0:7] u_env.ms_ue_gnt);

  a_init_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) u_env.init_quiet);

  a_wait :
  assert property (@(posedge clk) disable iff (!rst_n) u_env.wait_ok);

  a_bind :
  assert property (@(posedge clk) disable iff (!rst_n) u_env.bind_ok);

  a_no_service :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !u_env.u_ue.u_intake.svc_q && u_env.u_ue.u_control.state < 5'd18 && u_env.u_ue.pn_idle);

`endif

endmodule
