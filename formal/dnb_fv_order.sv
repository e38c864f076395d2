// =============================================================================
// dnb_fv_order.sv : proof of precedence order of overlapping entries
// =============================================================================

module dnb_fv_order #(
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

  // Reset in the first cycle only
  logic first_q;

  initial first_q = 1'b1;

  always @(posedge clk) first_q <= 1'b0;

  always @(*) assume (rst_n == !first_q);

  always @(posedge clk) begin
    if (rst_n && u_env.ms_init_done) begin
      f_order : assert (u_env.order_ok);
    end
  end

`else

  a_order :
  assert property (@(posedge clk) disable iff (!rst_n) u_env.ms_init_done |-> u_env.order_ok);

`endif

endmodule
