// =============================================================================
// dnb_fv_count.sv : proof of entry counts and slot ownership
// =============================================================================

module dnb_fv_count #(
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

  wire idle = u_env.ms_init_done && u_env.ue_hu_idle;

`ifdef FORMAL

  // Reset in the first cycle only
  logic first_q;

  initial first_q = 1'b1;

  always @(posedge clk) first_q <= 1'b0;

  always @(*) assume (rst_n == !first_q);

  always @(posedge clk) begin
    if (rst_n && idle) begin
      f_count : assert (&u_env.count_ok);
      f_partition : assert (&u_env.partition_ok);
    end
  end

`else

  a_count :
  assert property (@(posedge clk) disable iff (!rst_n) idle |-> &u_env.count_ok);

  a_partition :
  assert property (@(posedge clk) disable iff (!rst_n) idle |-> &u_env.partition_ok);

`endif

endmodule
