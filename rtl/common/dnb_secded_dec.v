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

  // Data bit d sits at the d-th code position that is not a power of two,
  // the position map of the encoder.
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

  wire [  HAM_W-1:0] syndrome;
  wire               parity_odd;
  wire [ DATA_W-1:0] data_flip;
  wire               syndrome_zero;
  wire               syndrome_check;
  wire               syndrome_known;

  // Syndrome, from the encoder's check bits of the received data
  wire [CHECK_W-1:0] check_expected;

  dnb_secded_enc #(
      .DATA_W (DATA_W),
      .CHECK_W(CHECK_W)
  ) u_enc (
      .data_i (data_i),
      .check_o(check_expected)
  );

  assign syndrome = check_expected[HAM_W-1:0] ^ check_i[HAM_W-1:0];

  // The overall parity is taken over the received word below
  wire unused_parity = check_expected[HAM_W];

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
