// =============================================================================
// dnb_clk_gate.v : integrated clock gate wrapper
// =============================================================================

module dnb_clk_gate (
    input  wire clk,
    input  wire en_i,
    input  wire test_en_i,
    output wire gclk_o
);

`ifdef DNB_CLOCK_GATE_CELLS

  // ===========================================================================
  // IHP SG13G2 clock gate, test enable ahead of the latch
  // ===========================================================================
  sg13g2_slgcp_1 u_cell (
      .CLK (clk),
      .GATE(en_i),
      .SCE (test_en_i),
      .GCLK(gclk_o)
  );

`elsif FORMAL

  // ===========================================================================
  // Prover model
  // ===========================================================================
  // The enable is taken at the falling edge. The proof harnesses change their
  // inputs only with the rising edge, so it is the value that the latch holds
  // at the next rising edge. An open latch would close a loop from the gated
  // registers through their own enable, which the prover refuses.
  reg en_latched;

  always @(negedge clk) begin
    en_latched <= en_i | test_en_i;
  end

  assign gclk_o = clk & en_latched;

`else

  // ===========================================================================
  // Behavioural model
  // ===========================================================================
  // The latch is open while the clock is low, so an enable that settles late
  // in the cycle can't cut or stretch the high phase.
  reg en_latched;

  always @(clk or en_i or test_en_i) begin
    if (!clk) begin
      en_latched <= en_i | test_en_i;
    end
  end

  assign gclk_o = clk & en_latched;

`endif

endmodule
