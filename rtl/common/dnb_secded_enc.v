// =============================================================================
// dnb_secded_enc.v : extended Hamming SECDED encoder
// =============================================================================

module dnb_secded_enc #(
    parameter DATA_W  = 32,
    parameter CHECK_W = 7
) (
    input  wire [ DATA_W-1:0] data_i,
    output wire [CHECK_W-1:0] check_o
);

  localparam HAM_W = CHECK_W - 1;

  // Data bit d sits at the d-th code position that is not a power of two,
  // counting from position 3. Check bit b covers the positions with bit b set.
  function [DATA_W-1:0] cover_mask;
    input integer check_bit;
    integer position;
    integer index;
    begin
      cover_mask = {DATA_W{1'b0}};
      index      = 0;
      for (position = 3; position < (1 << HAM_W); position = position + 1) begin
        if (((position & (position - 1)) != 0) && (index < DATA_W)) begin
          cover_mask[index] = ((position >> check_bit) & 1) != 0;
          index             = index + 1;
        end
      end
    end
  endfunction

  wire [HAM_W-1:0] hamming;

  // Width check
  generate
    if (DATA_W > (1 << HAM_W) - HAM_W - 1) begin : g_bad_width
      dnb_secded_width_too_large u_width_too_large ();
    end
  endgenerate

  // Hamming bits
  genvar bit_index;
  generate
    for (bit_index = 0; bit_index < HAM_W; bit_index = bit_index + 1) begin : g_check
      localparam [DATA_W-1:0] MASK = cover_mask(bit_index);
      assign hamming[bit_index] = ^(data_i & MASK);
    end
  endgenerate

  // Overall parity
  assign check_o = {^{data_i, hamming}, hamming};

endmodule
