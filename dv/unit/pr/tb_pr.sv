// =============================================================================
// tb_pr.sv : priority resolver unit testbench
// =============================================================================
module tb_pr_bench #(
    parameter int BANKS = 8,
    parameter int ROWS  = 128,
    parameter int STEPS = 6000
) (
    output logic done
);

  `include "dnb_params.vh"
  `include "dnb_key_defs.vh"

  localparam int ENTRIES = BANKS * ROWS;
  localparam int ENTRY_AW = $clog2(ENTRIES);
  localparam int DEPTH = 4;
  localparam int WATCHDOG = STEPS + 200;
  localparam int MAX_REPORT = 30;

  // ===========================================================================
  // Clock, reset and DUT
  // ===========================================================================
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  always #5 clk = ~clk;

  logic [ENTRIES-1:0] ta_hit_s3;
  logic ta_pair_s3;
  logic [ENTRIES*DNB_RID_W-1:0] ta_row_rule_id;
  logic [ENTRIES-1:0] ta_row_version;
  logic [ENTRIES-1:0] ta_row_error;
  logic [DNB_SIDE_W-1:0] kb_side_s3;
  logic pr_hit_s7;
  logic [ENTRY_AW-1:0] pr_entry_s7;
  logic [DNB_RID_W-1:0] pr_rule_id_s7;
  logic pr_version_s7;
  logic pr_error_s7;
  logic [DNB_SIDE_W-1:0] pr_side_s7;
  logic pr_hit_s7_d;
  logic [DNB_RID_W-1:0] pr_rule_id_s7_d;
  logic pr_version_s7_d;

  dnb_pr_resolver #(
      .BANKS(BANKS),
      .ROWS (ROWS)
  ) dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .ta_hit_s3      (ta_hit_s3),
      .ta_pair_s3     (ta_pair_s3),
      .ta_row_rule_id (ta_row_rule_id),
      .ta_row_version (ta_row_version),
      .ta_row_error   (ta_row_error),
      .kb_side_s3     (kb_side_s3),
      .pr_hit_s7      (pr_hit_s7),
      .pr_entry_s7    (pr_entry_s7),
      .pr_rule_id_s7  (pr_rule_id_s7),
      .pr_version_s7  (pr_version_s7),
      .pr_error_s7    (pr_error_s7),
      .pr_side_s7     (pr_side_s7),
      .pr_hit_s7_d    (pr_hit_s7_d),
      .pr_rule_id_s7_d(pr_rule_id_s7_d),
      .pr_version_s7_d(pr_version_s7_d)
  );

  // ===========================================================================
  // Expected winner per presented cycle
  // ===========================================================================
  typedef struct packed {
    logic pair;
    logic hit;
    logic [ENTRY_AW-1:0] entry;
    logic [DNB_RID_W-1:0] rule_id;
    logic version;
    logic error;
    logic [DNB_SIDE_W-1:0] side;
  } winner_t;

  winner_t expected[$];

  function automatic winner_t resolve();
    winner_t w;
    w.pair    = ta_pair_s3;
    w.hit     = 1'b0;
    w.entry   = '0;
    w.rule_id = '0;
    w.version = 1'b0;
    w.error   = 1'b0;
    w.side    = kb_side_s3;
    for (int e = 0; e < ENTRIES; e++) begin
      if (ta_hit_s3[e]) begin
        w.hit     = 1'b1;
        w.entry   = ENTRY_AW'(e);
        w.rule_id = ta_row_rule_id[e*DNB_RID_W+:DNB_RID_W];
        w.version = ta_row_version[e];
        w.error   = ta_row_error[e];
        if (ta_pair_s3) w.error = w.error | ta_row_error[e+ROWS];
        break;
      end
    end
    return w;
  endfunction

  // ===========================================================================
  // Checks
  // ===========================================================================
  int checks = 0;
  int errors = 0;
  int cycle = 0;
  int hits_checked = 0;
  int pair_hits_checked = 0;
  int errors_seen = 0;

  task automatic fail(string what);
    errors++;
    if (errors <= MAX_REPORT) $error("tb_pr %m cycle %0d time %0t: %s", cycle, $time, what);
  endtask

  task automatic check_s7(winner_t w);
    checks++;
    if (pr_hit_s7 !== w.hit || pr_side_s7 !== w.side) begin
      fail($sformatf("pr_hit_s7 %b side %h, expected %b %h", pr_hit_s7, pr_side_s7, w.hit, w.side));
    end else if (w.hit && (pr_entry_s7 !== w.entry || pr_rule_id_s7 !== w.rule_id ||
                           pr_version_s7 !== w.version || pr_error_s7 !== w.error)) begin
      fail($sformatf(
           "winner entry %0d rule %0d version %b error %b, expected %0d %0d %b %b",
           pr_entry_s7,
           pr_rule_id_s7,
           pr_version_s7,
           pr_error_s7,
           w.entry,
           w.rule_id,
           w.version,
           w.error
           ));
    end
    if (w.hit) begin
      hits_checked++;
      if (w.pair) pair_hits_checked++;
      if (w.error) errors_seen++;
    end
  endtask

  task automatic check_s7_d(winner_t w);
    checks++;
    if (pr_hit_s7_d !== w.hit) begin
      fail($sformatf("pr_hit_s7_d %b, expected %b", pr_hit_s7_d, w.hit));
    end else if (w.hit && (pr_rule_id_s7_d !== w.rule_id || pr_version_s7_d !== w.version)) begin
      fail($sformatf(
           "pr_rule_id_s7_d %0d version %b, expected %0d %b",
           pr_rule_id_s7_d,
           pr_version_s7_d,
           w.rule_id,
           w.version
           ));
    end
  endtask

  // ===========================================================================
  // Stimulus
  // ===========================================================================
  function automatic int random_entry(logic pair);
    int b = $urandom_range(BANKS - 1);
    if (pair) b = b & ~1;
    return b * ROWS + $urandom_range(ROWS - 1);
  endfunction

  task automatic random_payload();
    for (int i = 0; i < ENTRIES * DNB_RID_W; i += 32) begin
      logic [31:0] word = $urandom;
      for (int j = 0; j < 32 && i + j < ENTRIES * DNB_RID_W; j++) ta_row_rule_id[i+j] = word[j];
    end
    for (int e = 0; e < ENTRIES; e++) begin
      ta_row_version[e] = 1'($urandom);
      ta_row_error[e]   = ($urandom_range(5) == 0);
    end
    kb_side_s3 = DNB_SIDE_W'($urandom);
  endtask

  task automatic random_hits(logic pair);
    int pick = $urandom_range(99);
    ta_hit_s3 = '0;
    if (pick < 15) begin
      ta_hit_s3 = '0;
    end else if (pick < 35) begin
      ta_hit_s3[random_entry(pair)] = 1'b1;
    end else if (pick < 60) begin
      repeat ($urandom_range(2, 8)) ta_hit_s3[random_entry(pair)] = 1'b1;
    end else if (pick < 70) begin
      for (int e = 0; e < ENTRIES; e++) ta_hit_s3[e] = 1'($urandom);
    end else if (pick < 75) begin
      ta_hit_s3 = '1;
    end else if (pick < 85) begin
      // one hit per bank, later banks only
      int first = $urandom_range(BANKS - 1);
      for (int b = first; b < BANKS; b++) ta_hit_s3[b*ROWS+$urandom_range(ROWS-1)] = 1'b1;
    end else if (pick < 95) begin
      // group and bank edges
      int b = $urandom_range(BANKS - 1);
      int r = (ROWS >= 16) ? 16 * $urandom_range(ROWS / 16 - 1) : 0;
      if ($urandom_range(1)) r = r + ((ROWS >= 16) ? 15 : ROWS - 1);
      ta_hit_s3[b*ROWS+r] = 1'b1;
      if (b + 1 < BANKS) ta_hit_s3[(b+1)*ROWS] = 1'b1;
      if (b + 1 < BANKS) ta_hit_s3[(b+1)*ROWS+ROWS-1] = 1'b1;
    end else begin
      // the last row alone
      ta_hit_s3[ENTRIES-1] = 1'b1;
    end
    if (pair) begin
      for (int b = 1; b < BANKS; b += 2) ta_hit_s3[b*ROWS+:ROWS] = '0;
    end
  endtask

  // ===========================================================================
  // Handshake-free properties
  // ===========================================================================
  logic checking = 1'b0;

  a_s7_follows_s7_d :
  assert property (@(posedge clk) disable iff (!checking) 1'b1 |=> pr_hit_s7 == $past(pr_hit_s7_d));
  a_s7_payload_follows_s7_d :
  assert property (@(posedge clk) disable iff (!checking) pr_hit_s7_d |=> pr_rule_id_s7 == $past(
      pr_rule_id_s7_d
  ) && pr_version_s7 == $past(
      pr_version_s7_d
  ));
  a_hit_after_four :
  assert property (@(posedge clk) disable iff (!checking) ##4 pr_hit_s7 == $past(|ta_hit_s3, 4));
  a_side_after_four :
  assert property (@(posedge clk) disable iff (!checking) ##4 pr_side_s7 == $past(kb_side_s3, 4));

  // ===========================================================================
  // Sequence
  // ===========================================================================
  task automatic step(logic drive_hits);
    logic pair;
    pair = (BANKS >= 2) && ($urandom_range(3) == 0);
    random_payload();
    ta_pair_s3 = pair;
    if (drive_hits) random_hits(pair);
    else ta_hit_s3 = '0;
    expected.push_back(resolve());
  endtask

  initial begin
    done = 1'b0;
    ta_hit_s3 = '0;
    ta_pair_s3 = 1'b0;
    random_payload();
    #1 rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // fill the pipeline before the first check
    for (int i = 0; i < DEPTH; i++) begin
      step(1'b1);
      @(negedge clk);
      cycle++;
    end
    checking = 1'b1;

    for (int i = 0; i < STEPS; i++) begin
      // pr_*_s7_d shows the winner of the key presented three cycles ago
      check_s7_d(expected[1]);
      check_s7(expected[0]);
      void'(expected.pop_front());

      // A reset in mid-traffic drops every result in flight.
      if (i == STEPS / 2) begin
        checking = 1'b0;
        #1 rst_n = 1'b0;
        ta_hit_s3  = '0;
        kb_side_s3 = '0;
        @(posedge clk);
        #1;
        checks++;
        if (pr_hit_s7 !== 1'b0 || pr_side_s7[DNB_SIDE_VALID] !== 1'b0)
          fail($sformatf(
               "in reset pr_hit_s7 %b side valid %b", pr_hit_s7, pr_side_s7[DNB_SIDE_VALID]));
        @(negedge clk);
        rst_n = 1'b1;
        expected.delete();
        for (int k = 0; k < DEPTH; k++) begin
          checks++;
          if (pr_hit_s7 !== 1'b0 || pr_side_s7[DNB_SIDE_VALID] !== 1'b0)
            fail($sformatf(
                 "after reset pr_hit_s7 %b side valid %b", pr_hit_s7, pr_side_s7[DNB_SIDE_VALID]));
          if (k == DEPTH - 1) break;
          step(1'b1);
          @(negedge clk);
          cycle++;
        end
        checking = 1'b1;
      end

      step(1'b1);
      @(negedge clk);
      cycle++;
      if (cycle > WATCHDOG) $fatal(1, "tb_pr %m: watchdog at cycle %0d", cycle);
    end

    $display("tb_pr %m: BANKS=%0d ROWS=%0d, %0d cycles, %0d hits checked (%0d pair, %0d flagged)",
             BANKS, ROWS, cycle, hits_checked, pair_hits_checked, errors_seen);
    $display("tb_pr %m: %0d checks, %0d errors", checks, errors);
    done = 1'b1;
  end

endmodule

// =============================================================================
// Full and tiny resolver side by side
// =============================================================================
module tb_pr;

  logic full_done;
  logic tiny_done;

  tb_pr_bench #(
      .BANKS(8),
      .ROWS (128)
  ) u_full (
      .done(full_done)
  );

  tb_pr_bench #(
      .BANKS(2),
      .ROWS (4)
  ) u_tiny (
      .done(tiny_done)
  );

  initial begin
    int checks;
    int errors;
    wait (full_done === 1'b1 && tiny_done === 1'b1);
    checks = u_full.checks + u_tiny.checks;
    errors = u_full.errors + u_tiny.errors;
    $display("tb_pr: %0d checks, %0d errors", checks, errors);
    if (errors != 0) $fatal(1, "tb_pr: %0d mismatches against the model", errors);
    $finish;
  end

endmodule
