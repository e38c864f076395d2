// =============================================================================
// dnb_fv_bind.sv : bank binding taken once after reset
// =============================================================================

module dnb_fv_bind (
    input  logic       clk,
    input  logic       rst_n,
    input  logic [3:0] pick_bind,
    output logic [3:0] bind_q,
    output logic       bind_set_q
);

  `include "dnb_key_defs.vh"

  // An IPv6 code on one bank only becomes IPv4
  logic [3:0] bind_legal;

  always_comb begin
    bind_legal = pick_bind;
    if ((pick_bind[1:0] == DNB_BIND_IPV6) != (pick_bind[3:2] == DNB_BIND_IPV6)) begin
      if (pick_bind[1:0] == DNB_BIND_IPV6) bind_legal[1:0] = DNB_BIND_IPV4;
      if (pick_bind[3:2] == DNB_BIND_IPV6) bind_legal[3:2] = DNB_BIND_IPV4;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bind_set_q <= 1'b0;
      bind_q     <= '0;
    end else if (!bind_set_q) begin
      bind_set_q <= 1'b1;
      bind_q     <= bind_legal;
    end
  end

endmodule
