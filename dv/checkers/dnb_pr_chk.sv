// =============================================================================
// dnb_pr_chk.sv : resolver latency, winner and payload checks
// =============================================================================

module dnb_pr_chk #(
    parameter BANKS = 8,
    parameter ROWS  = 128
) (
    input logic                                  clk,
    input logic                                  rst_n,
    input logic [                BANKS*ROWS-1:0] ta_hit_s3,
    input logic                                  ta_pair_s3,
    input logic [             BANKS*ROWS*10-1:0] ta_row_rule_id,
    input logic [                BANKS*ROWS-1:0] ta_row_version,
    input logic [                BANKS*ROWS-1:0] ta_row_error,
    input logic [                          20:0] kb_side_s3,
    input logic                                  pr_hit_s7,
    input logic [$clog2(BANKS)+$clog2(ROWS)-1:0] pr_entry_s7,
    input logic [                           9:0] pr_rule_id_s7,
    input logic                                  pr_version_s7,
    input logic                                  pr_error_s7,
    input logic [                          20:0] pr_side_s7,
    input logic                                  pr_hit_s7_d,
    input logic [                           9:0] pr_rule_id_s7_d,
    input logic                                  pr_version_s7_d
);

  `include "dnb_params.vh"
  `include "dnb_key_defs.vh"

  localparam int ENTRIES = BANKS * ROWS;
  localparam int DEPTH = 4;

  // ===========================================================================
  // History of the S4 inputs
  // ===========================================================================
  logic [          ENTRIES-1:0] hit_hist    [DEPTH];
  logic [ENTRIES*DNB_RID_W-1:0] rule_id_hist[DEPTH];
  logic [          ENTRIES-1:0] version_hist[DEPTH];
  logic [          ENTRIES-1:0] error_hist  [DEPTH];
  logic                         pair_hist   [DEPTH];
  logic [       DNB_SIDE_W-1:0] side_hist   [DEPTH];
  int                           cycles;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycles <= 0;
    end else begin
      if (cycles < DEPTH) cycles <= cycles + 1;
      hit_hist[0]     <= ta_hit_s3;
      rule_id_hist[0] <= ta_row_rule_id;
      version_hist[0] <= ta_row_version;
      error_hist[0]   <= ta_row_error;
      pair_hist[0]    <= ta_pair_s3;
      side_hist[0]    <= kb_side_s3;
      for (int stage = 1; stage < DEPTH; stage++) begin
        hit_hist[stage]     <= hit_hist[stage-1];
        rule_id_hist[stage] <= rule_id_hist[stage-1];
        version_hist[stage] <= version_hist[stage-1];
        error_hist[stage]   <= error_hist[stage-1];
        pair_hist[stage]    <= pair_hist[stage-1];
        side_hist[stage]    <= side_hist[stage-1];
      end
    end
  end

  // ===========================================================================
  // Reference winner of the lookup now in S7
  // ===========================================================================
  logic                 ref_hit;
  int                   ref_entry;
  logic [DNB_RID_W-1:0] ref_rule_id;
  logic                 ref_version;
  logic                 ref_error;
  logic                 history_full;

  assign history_full = (cycles == DEPTH);

  always_comb begin
    ref_hit     = 1'b0;
    ref_entry   = 0;
    ref_rule_id = '0;
    ref_version = 1'b0;
    ref_error   = 1'b0;
    for (int entry = ENTRIES - 1; entry >= 0; entry--) begin
      if (hit_hist[DEPTH-1][entry]) begin
        ref_hit     = 1'b1;
        ref_entry   = entry;
        ref_rule_id = rule_id_hist[DEPTH-1][entry*DNB_RID_W+:DNB_RID_W];
        ref_version = version_hist[DEPTH-1][entry];
        ref_error   = error_hist[DEPTH-1][entry];
        if (pair_hist[DEPTH-1] && ((entry / ROWS) % 2 == 0) && (entry + ROWS < ENTRIES)) begin
          ref_error = ref_error | error_hist[DEPTH-1][entry+ROWS];
        end
      end
    end
  end

  // ===========================================================================
  // Latency and sideband
  // ===========================================================================
  a_side_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      kb_side_s3[DNB_SIDE_VALID] |-> ##4 pr_side_s7[DNB_SIDE_VALID])
  else $error("lookup valid in S3 did not reach S7 after four cycles");

  a_side_origin :
  assert property (@(posedge clk) disable iff (!rst_n)
      history_full |-> pr_side_s7 == side_hist[DEPTH-1])
  else $error("sideband %h in S7, %h four cycles earlier", pr_side_s7, side_hist[DEPTH-1]);

  // ===========================================================================
  // Winner
  // ===========================================================================
  a_winner_had_hit :
  assert property (@(posedge clk) disable iff (!rst_n) history_full |-> pr_hit_s7 == ref_hit)
  else $error("winner flag %b, hits four cycles earlier %b", pr_hit_s7, ref_hit);

  a_hit_reported :
  assert property (@(posedge clk) disable iff (!rst_n) |ta_hit_s3 |-> ##4 pr_hit_s7)
  else $error("hit in S3 gave no winner");

  a_winner_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      history_full && pr_hit_s7 |-> int'(pr_entry_s7) == ref_entry)
  else $error("winner entry %0d, first hit was %0d", pr_entry_s7, ref_entry);

  a_winner_payload :
  assert property (@(posedge clk) disable iff (!rst_n)
      history_full && pr_hit_s7 |-> pr_rule_id_s7 == ref_rule_id &&
          pr_version_s7 == ref_version && pr_error_s7 == ref_error)
  else
    $error(
        "winner payload %h/%b/%b, rows held %h/%b/%b",
        pr_rule_id_s7,
        pr_version_s7,
        pr_error_s7,
        ref_rule_id,
        ref_version,
        ref_error
    );

  a_next_state :
  assert property (@(posedge clk) disable iff (!rst_n) history_full |-> pr_hit_s7 == $past(
      pr_hit_s7_d
  ) && (!pr_hit_s7 || (pr_rule_id_s7 == $past(
      pr_rule_id_s7_d
  ) && pr_version_s7 == $past(
      pr_version_s7_d
  ))))
  else $error("S7 register differs from the value loaded into it");

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {pr_hit_s7, pr_side_s7[DNB_SIDE_VALID], pr_hit_s7_d}
  ))
  else $error("unknown winner flag");

  // ===========================================================================
  // Coverage
  // ===========================================================================
  c_hit :
  cover property (@(posedge clk) disable iff (!rst_n) pr_hit_s7);
  c_many_hits :
  cover property (@(posedge clk) disable iff (!rst_n) $countones(ta_hit_s3) > 1);
  c_upper_half_wins :
  cover property (@(posedge clk) disable iff (!rst_n) pr_hit_s7 && int'(pr_entry_s7) >= ENTRIES / 2);
  c_error_winner :
  cover property (@(posedge clk) disable iff (!rst_n) pr_hit_s7 && pr_error_s7);
  c_pair_error :
  cover property (@(posedge clk) disable iff (!rst_n)
      history_full && pr_hit_s7 && pr_error_s7 && pair_hist[DEPTH-1] &&
          !error_hist[DEPTH-1][ref_entry]);
  c_back_to_back :
  cover property (@(posedge clk) disable iff (!rst_n) pr_hit_s7 ##1 pr_hit_s7);

endmodule

bind dnb_pr_resolver dnb_pr_chk #(
    .BANKS(BANKS),
    .ROWS (ROWS)
) u_pr_chk (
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
