// =============================================================================
// dnb_fv_progress.sv : proof of the command completion bound
// =============================================================================

module dnb_fv_progress #(
    parameter int STIM_W = 96,
    parameter int BOUND  = 448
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

  wire in_time = !u_env.cmd_busy_q || u_env.cmd_age_q < BOUND;

`ifdef FORMAL

  // Reset in the first cycle only
  logic first_q;

  initial first_q = 1'b1;

  always @(posedge clk) first_q <= 1'b0;

  always @(*) assume (rst_n == !first_q);

  always @(posedge clk) begin
    if (rst_n) begin
      f_in_time : assert (in_time);
    end
  end

`else

  a_in_time :
  assert property (@(posedge clk) disable iff (!rst_n) in_time);

`endif

endmodule
