// =============================================================================
// dnb_secded_dec.v : extended Hamming SECDED decoder and corrector
// =============================================================================

module dnb_secded_dec #(
    parameter DATA_W  = 32,
    parameter CHECK_W = 7
) (
    input  wire [ DATA_W-1:0] data_i,
    input  wire [CHECK_W-1:0] check_i,
    output wire [ DATA_W-1:0] data_o,
    output wire               single_err_o,
    output wire               double_err_o
);

  localparam HAM_W = CHECK_W - 1;

  // Same position map as the encoder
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

  function [HAM_W-1:0] data_position;
    input integer data_index;
    integer position;
    integer index;
    begin
      data_position = {HAM_W{1'b0}};
      index         = 0;
      for (position = 3; position < (1 << HAM_W); position = position + 1) begin
        if ((position & (position - 1)) != 0) begin
          if (index == data_index) begin
            data_position = position[HAM_W-1:0];
          end
          index = index + 1;
        end
      end
    end
  endfunction

  wire [ HAM_W-1:0] syndrome;
  wire              parity_odd;
  wire [DATA_W-1:0] data_flip;
  wire              syndrome_zero;
  wire              syndrome_check;
  wire              syndrome_known;

  // Width check
  generate
    if (DATA_W > (1 << HAM_W) - HAM_W - 1) begin : g_bad_width
      dnb_secded_width_too_large u_width_too_large ();
    end
  endgenerate

  // Syndrome
  genvar bit_index;
  generate
    for (bit_index = 0; bit_index < HAM_W; bit_index = bit_index + 1) begin : g_syndrome
      localparam [DATA_W-1:0] MASK = cover_mask(bit_index);
      assign syndrome[bit_index] = ^(data_i & MASK) ^ check_i[bit_index];
    end
  endgenerate

  assign parity_odd = ^{data_i, check_i};

  // Data bit selection
  genvar data_index;
  generate
    for (data_index = 0; data_index < DATA_W; data_index = data_index + 1) begin : g_flip
      localparam [HAM_W-1:0] POSITION = data_position(data_index);
      assign data_flip[data_index] = (syndrome == POSITION);
    end
  endgenerate

  // Classification
  assign syndrome_zero = (syndrome == {HAM_W{1'b0}});
  assign syndrome_check = ((syndrome & (syndrome - 1'b1)) == {HAM_W{1'b0}});
  assign syndrome_known = syndrome_check | (|data_flip);

  assign data_o = data_i ^ (data_flip & {DATA_W{parity_odd}});

  // A syndrome that names no code position with odd parity is three or more
  // flipped bits, so it is reported as uncorrectable rather than corrected.
  assign single_err_o = parity_odd & syndrome_known;
  assign double_err_o = (~parity_odd & ~syndrome_zero) | (parity_odd & ~syndrome_known);

endmodule
