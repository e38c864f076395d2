// =============================================================================
// tb_secded.sv : SECDED encoder and decoder self-check
// =============================================================================

module tb_secded_case #(
    parameter int DATA_W  = 32,
    parameter int CHECK_W = 7,
    parameter int WORDS   = 300
) (
    output logic done,
    output int   errors,
    output int   checks
);

  localparam int HAM_W = CHECK_W - 1;
  localparam int CODE_W = DATA_W + CHECK_W;

  logic [ DATA_W-1:0] enc_data;
  logic [CHECK_W-1:0] enc_check;
  logic [ DATA_W-1:0] dec_data_in;
  logic [CHECK_W-1:0] dec_check_in;
  logic [ DATA_W-1:0] dec_data_out;
  logic               dec_single;
  logic               dec_double;

  dnb_secded_enc #(
      .DATA_W (DATA_W),
      .CHECK_W(CHECK_W)
  ) u_enc (
      .data_i (enc_data),
      .check_o(enc_check)
  );

  dnb_secded_dec #(
      .DATA_W (DATA_W),
      .CHECK_W(CHECK_W)
  ) u_dec (
      .data_i      (dec_data_in),
      .check_i     (dec_check_in),
      .data_o      (dec_data_out),
      .single_err_o(dec_single),
      .double_err_o(dec_double)
  );

  // Reference encoder, written from the code definition
  function automatic logic [CHECK_W-1:0] ref_check(input logic [DATA_W-1:0] data);
    int position;
    int index;
    logic [HAM_W-1:0] hamming;
    hamming  = '0;
    index    = 0;
    position = 1;
    while (index < DATA_W) begin
      position++;
      if ((position & (position - 1)) != 0) begin
        if (data[index]) hamming ^= position[HAM_W-1:0];
        index++;
      end
    end
    return {^data ^ ^hamming, hamming};
  endfunction

  function automatic logic [DATA_W-1:0] random_word();
    logic [DATA_W-1:0] word;
    for (int bit_index = 0; bit_index < DATA_W; bit_index += 32) begin
      word = (word << 32) | DATA_W'($urandom);
    end
    return word;
  endfunction

  task automatic expect_result(input string what, input logic [DATA_W-1:0] data,
                               input logic want_single, input logic want_double,
                               input bit check_data);
    checks++;
    if (dec_single !== want_single || dec_double !== want_double ||
        (check_data && dec_data_out !== data)) begin
      errors++;
      if (errors < 10) begin
        $error("(%0d,%0d) %s: data %h out %h single %b double %b", DATA_W, CHECK_W, what, data,
               dec_data_out, dec_single, dec_double);
      end
    end
  endtask

  // Apply a code word with the given bits flipped
  task automatic apply(input logic [DATA_W-1:0] data, input logic [CHECK_W-1:0] check,
                       input logic [CODE_W-1:0] flips);
    {dec_check_in, dec_data_in} = {check, data} ^ flips;
    #1;
  endtask

  logic [ DATA_W-1:0] data;
  logic [CHECK_W-1:0] check;
  logic [ CODE_W-1:0] flips;
  int                 first;
  int                 second;

  initial begin
    done = 1'b0;
    errors = 0;
    checks = 0;

    // All-zero word is a code word
    enc_data = '0;
    #1;
    checks++;
    if (enc_check !== '0) begin
      errors++;
      $error("(%0d,%0d) zero word gives check %h", DATA_W, CHECK_W, enc_check);
    end

    for (int word = 0; word < WORDS; word++) begin
      case (word)
        0: data = '0;
        1: data = '1;
        default: data = random_word();
      endcase
      enc_data = data;
      #1;
      check = enc_check;
      checks++;
      if (check !== ref_check(data)) begin
        errors++;
        $error("(%0d,%0d) check of %h is %h, reference %h", DATA_W, CHECK_W, data, check,
               ref_check(data));
      end

      // Clean
      apply(data, check, '0);
      expect_result("clean", data, 1'b0, 1'b0, 1'b1);

      // Every single-bit error
      for (int position = 0; position < CODE_W; position++) begin
        flips = '0;
        flips[position] = 1'b1;
        apply(data, check, flips);
        expect_result($sformatf("single at %0d", position), data, 1'b1, 1'b0, 1'b1);
      end

      // Every double-bit error on the first words, a sample on the rest
      if (word < 4) begin
        for (first = 0; first < CODE_W; first++) begin
          for (second = first + 1; second < CODE_W; second++) begin
            flips = '0;
            flips[first] = 1'b1;
            flips[second] = 1'b1;
            apply(data, check, flips);
            expect_result($sformatf("double at %0d,%0d", first, second), data, 1'b0, 1'b1, 1'b0);
          end
        end
      end else begin
        for (int sample = 0; sample < 24; sample ++) begin
          first  = $urandom_range(CODE_W - 1, 0);
          second = $urandom_range(CODE_W - 2, 0);
          if (second >= first) second++;
          flips = '0;
          flips[first] = 1'b1;
          flips[second] = 1'b1;
          apply(data, check, flips);
          expect_result($sformatf("double at %0d,%0d", first, second), data, 1'b0, 1'b1, 1'b0);
        end
      end
    end

    done = 1'b1;
  end

endmodule

module tb_secded;

  logic done_32;
  logic done_57;
  logic done_120;
  int   errors_32;
  int   errors_57;
  int   errors_120;
  int   checks_32;
  int   checks_57;
  int   checks_120;

  tb_secded_case #(
      .DATA_W (32),
      .CHECK_W(7)
  ) u_case_32 (
      .done  (done_32),
      .errors(errors_32),
      .checks(checks_32)
  );

  tb_secded_case #(
      .DATA_W (57),
      .CHECK_W(7)
  ) u_case_57 (
      .done  (done_57),
      .errors(errors_57),
      .checks(checks_57)
  );

  tb_secded_case #(
      .DATA_W (120),
      .CHECK_W(8),
      .WORDS  (100)
  ) u_case_120 (
      .done  (done_120),
      .errors(errors_120),
      .checks(checks_120)
  );

  initial begin
    wait (done_32 && done_57 && done_120);
    $display("secded (32,7): %0d checks, %0d errors", checks_32, errors_32);
    $display("secded (57,7): %0d checks, %0d errors", checks_57, errors_57);
    $display("secded (120,8): %0d checks, %0d errors", checks_120, errors_120);
    if (errors_32 + errors_57 + errors_120 != 0 || checks_32 == 0 || checks_57 == 0 ||
        checks_120 == 0) begin
      $error("secded test FAILED");
    end else begin
      $display("secded test PASSED");
    end
    $finish;
  end

  initial begin
    #10000000;
    $error("secded test timed out");
    $finish;
  end

endmodule
