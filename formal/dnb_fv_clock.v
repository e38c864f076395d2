// =============================================================================
// dnb_fv_clock.v : prover clock and input hold for the proofs
// =============================================================================

// Read by the prover's own Verilog reader, which knows the global clock.

module dnb_fv_clock (
    output reg clock
);

  initial clock = 1'b0;

  always @($global_clock) begin
    clock <= !clock;
  end

endmodule

module dnb_fv_hold (
    input  wire [127:0] value,
    output reg  [127:0] held
);

  always @($global_clock) begin
    held <= value;
  end

endmodule
