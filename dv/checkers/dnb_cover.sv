// =============================================================================
// dnb_cover.sv : cover points of the test plan
// =============================================================================

module dnb_cover #(
    parameter int BANKS   = 8,
    parameter int ROWS    = 128,
    parameter int LATENCY = 10
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        rst_sync_n,
    input logic                        ms_init_done,

    // Ports
    input logic                        key_valid,
    input logic                        key_ready,
    input logic                        res_valid,
    input logic                        res_hit,
    input logic                        res_error,
    input logic [9:0]                  res_rule_id,
    input logic                        apb_psel,
    input logic                        apb_penable,
    input logic                        apb_pwrite,
    input logic                        apb_pready,
    input logic                        axi_rvalid,
    input logic                        axi_rready,
    input logic [1:0]                  axi_rresp,
    input logic                        axi_bvalid,
    input logic                        axi_bready,
    input logic [1:0]                  axi_bresp,

    // Array operations and search
    input logic [3:0]                  ms_ta_op,
    input logic [$clog2(BANKS*ROWS)-1:0] ms_ta_row,
    input logic [$clog2(BANKS*ROWS)-1:0] ms_ta_src_row,
    input logic                        ms_hu_gnt,
    input logic                        hu_ms_req,
    input logic                        pr_hit_s7,
    input logic [$clog2(BANKS*ROWS)-1:0] pr_entry_s7,
    input logic                        pr_error_s7,
    input logic [1:0]                  pr_profile_s7,
    input logic [BANKS-1:0]            winner_mask_all_ones,
    input logic                        re_phase,

    // Action store and error queue
    input logic                        as_evt_code_error,
    input logic                        as_evt_act_uncorrectable,
    input logic                        errq_drop,

    // Counters
    input logic                        hc_valid_p2,
    input logic [1:0]                  hc_op_p2,
    input logic [2:0]                  hc_match_p2,
    input logic                        hc_clear_p2,

    // Engine and rings
    input logic                        ue_cpl_valid,
    input logic                        ue_cpl_ready,
    input logic [3:0]                  ue_cpl_status,
    input logic [7:0]                  ue_cpl_reason,
    input logic [9:0]                  ue_expand_count,
    input logic                        ue_cmd_active,
    input logic [9:0]                  ue_cmd_rule_id,
    input logic                        ring_cpl_ok,
    input logic                        ring_cpl_phase,
    input logic                        ring_cpl_wait,

    // Array scrubber
    input logic                        sc_interfere_array,
    input logic [2:0]                  sc_seq_state
);

  `include "dnb_params.vh"
  `include "dnb_entry_defs.vh"
  `include "dnb_cmd_defs.vh"
  `include "dnb_key_defs.vh"

  localparam int ROW_AW = $clog2(ROWS);

  // Scrubber sequence states between the decision and the correction write
  localparam logic [2:0] SEQ_DECIDE = 3'd3;
  localparam logic [2:0] SEQ_WRITE  = 3'd6;

  // Counter pipeline operation codes
  localparam logic [1:0] HC_OP_COUNT = 2'd0;
  localparam logic [1:0] HC_OP_HOST  = 2'd2;

  wire accept = key_valid && key_ready;
  wire apb_wait = apb_psel && apb_penable && !apb_pready;
  wire cpl_taken = ue_cpl_valid && ue_cpl_ready;
  wire winner_bank_all_ones = winner_mask_all_ones[pr_entry_s7[ROW_AW+:$clog2(BANKS)]];

  // ===========================================================================
  // Helpers
  // ===========================================================================
  // A write held through the sweep, answered once the sweep has ended
  logic held_in_sweep;
  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) held_in_sweep <= 1'b0;
    else if (apb_pready) held_in_sweep <= 1'b0;
    else if (apb_wait && apb_pwrite && !ms_init_done) held_in_sweep <= 1'b1;
  end

  // Cycles since the last direct write of a row, and that row
  logic [2:0]                      direct_age;
  logic [$clog2(BANKS*ROWS)-1:0]   direct_row;
  logic                            hu_slot;
  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      hu_slot    <= 1'b0;
      direct_age <= '1;
      direct_row <= '0;
    end else begin
      hu_slot <= ms_hu_gnt;
      if (hu_slot && ms_ta_op == DNB_OP_WRITE) begin
        direct_age <= '0;
        direct_row <= ms_ta_row;
      end else if (direct_age != '1) begin
        direct_age <= direct_age + 3'd1;
      end
    end
  end

  // Ready cycles without a key over the pipeline depth
  logic [LATENCY-1:0] idle_history;
  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) idle_history <= '1;
    else idle_history <= {idle_history[LATENCY-2:0], (key_ready && !key_valid) || !ms_init_done};
  end

  // ===========================================================================
  // Hit counters, scrubber and error queue
  // ===========================================================================
  c_count_forward :
  cover property (@(posedge clk) disable iff (!rst_sync_n)
                  hc_valid_p2 && hc_op_p2 == HC_OP_COUNT && hc_match_p2 != 3'b000);

  c_clear_meets_count :
  cover property (@(posedge clk) disable iff (!rst_sync_n)
                  hc_valid_p2 && hc_op_p2 == HC_OP_HOST && hc_clear_p2 && hc_match_p2 != 3'b000);

  c_all_dont_care_wins_flagged :
  cover property (@(posedge clk) disable iff (!rst_sync_n)
                  pr_hit_s7 && pr_error_s7 && winner_bank_all_ones);

  c_code_error_flagged :
  cover property (@(posedge clk) disable iff (!rst_sync_n) res_valid && res_error && as_evt_code_error);

  c_errq_drop :
  cover property (@(posedge clk) disable iff (!rst_sync_n) errq_drop);

  // ===========================================================================
  // Corner cases
  // ===========================================================================
  c_move_across_banks :
  cover property (@(posedge clk) disable iff (!rst_sync_n)
                  ms_ta_op == DNB_OP_MOVE
                  && ms_ta_row[ROW_AW+:$clog2(BANKS)] != ms_ta_src_row[ROW_AW+:$clog2(BANKS)]);

  c_table_full_900 :
  cover property (@(posedge clk) disable iff (!rst_sync_n)
                  cpl_taken && ue_cpl_status == DNB_CS_TABLE_FULL && ue_expand_count == 10'd900);

  c_retire_under_correction :
  cover property (@(posedge clk) disable iff (!rst_sync_n)
                  sc_interfere_array && ms_ta_op == DNB_OP_RETIRE
                  && sc_seq_state >= SEQ_DECIDE && sc_seq_state <= SEQ_WRITE);

  c_flip_pipeline_full :
  cover property (@(posedge clk) disable iff (!rst_sync_n)
                  ms_init_done && re_phase != $past(re_phase) && idle_history == '0);

  // ===========================================================================
  // Features of this release
  // ===========================================================================
  c_write_held_in_sweep :
  cover property (@(posedge clk) disable iff (!rst_sync_n) held_in_sweep && apb_pready && ms_init_done);

  c_reset_while_waiting :
  cover property (@(posedge clk) (rst_sync_n && ms_init_done && apb_wait && hu_ms_req) ##1 !rst_n);

  // The open simulator merges the instances of a generate loop into one cover
  // point, so each bank and bank pair has its own property.
  wire [$clog2(BANKS)-1:0] winner_bank = pr_entry_s7[ROW_AW+:$clog2(BANKS)];
  wire [$clog2(BANKS)-2:0] winner_pair = winner_bank[$clog2(BANKS)-1:1];
  wire winner_ipv6 = pr_hit_s7 && pr_profile_s7 == DNB_PROF_IPV6;

  c_win_bank0 :
  cover property (@(posedge clk) disable iff (!rst_sync_n) pr_hit_s7 && winner_bank == 0);
  c_win_bank1 :
  cover property (@(posedge clk) disable iff (!rst_sync_n) pr_hit_s7 && winner_bank == 1);
  c_win_bank2 :
  cover property (@(posedge clk) disable iff (!rst_sync_n) pr_hit_s7 && winner_bank == 2);
  c_win_bank3 :
  cover property (@(posedge clk) disable iff (!rst_sync_n) pr_hit_s7 && winner_bank == 3);
  c_win_bank4 :
  cover property (@(posedge clk) disable iff (!rst_sync_n) pr_hit_s7 && winner_bank == 4);
  c_win_bank5 :
  cover property (@(posedge clk) disable iff (!rst_sync_n) pr_hit_s7 && winner_bank == 5);
  c_win_bank6 :
  cover property (@(posedge clk) disable iff (!rst_sync_n) pr_hit_s7 && winner_bank == 6);
  c_win_bank7 :
  cover property (@(posedge clk) disable iff (!rst_sync_n) pr_hit_s7 && winner_bank == 7);

  c_win_pair0 :
  cover property (@(posedge clk) disable iff (!rst_sync_n) winner_ipv6 && winner_pair == 0);
  c_win_pair1 :
  cover property (@(posedge clk) disable iff (!rst_sync_n) winner_ipv6 && winner_pair == 1);
  c_win_pair2 :
  cover property (@(posedge clk) disable iff (!rst_sync_n) winner_ipv6 && winner_pair == 2);
  c_win_pair3 :
  cover property (@(posedge clk) disable iff (!rst_sync_n) winner_ipv6 && winner_pair == 3);

  c_direct_write_in_flight :
  cover property (@(posedge clk) disable iff (!rst_sync_n)
                  direct_age <= 3'd3 && pr_hit_s7 && pr_entry_s7 == direct_row);

  c_action_double_error :
  cover property (@(posedge clk) disable iff (!rst_sync_n)
                  res_valid && res_hit && as_evt_act_uncorrectable);

  c_rule_in_window :
  cover property (@(posedge clk) disable iff (!rst_sync_n)
                  res_valid && res_hit && !res_error && ue_cmd_active && res_rule_id == ue_cmd_rule_id);

  c_move :
  cover property (@(posedge clk) disable iff (!rst_sync_n) ms_ta_op == DNB_OP_MOVE);

  wire malformed = cpl_taken && ue_cpl_status == DNB_CS_MALFORMED;

  c_malformed_opcode :
  cover property (@(posedge clk) disable iff (!rst_sync_n) malformed && ue_cpl_reason == DNB_CR_OPCODE);
  c_malformed_reserved :
  cover property (@(posedge clk) disable iff (!rst_sync_n) malformed && ue_cpl_reason == DNB_CR_RESERVED);
  c_malformed_profile :
  cover property (@(posedge clk) disable iff (!rst_sync_n) malformed && ue_cpl_reason == DNB_CR_PROFILE);
  c_malformed_field_mode :
  cover property (@(posedge clk) disable iff (!rst_sync_n) malformed && ue_cpl_reason == DNB_CR_FIELD_MODE);
  c_malformed_range_order :
  cover property (@(posedge clk) disable iff (!rst_sync_n) malformed && ue_cpl_reason == DNB_CR_RANGE_ORDER);
  c_malformed_layer :
  cover property (@(posedge clk) disable iff (!rst_sync_n) malformed && ue_cpl_reason == DNB_CR_LAYER);
  c_malformed_code :
  cover property (@(posedge clk) disable iff (!rst_sync_n) malformed && ue_cpl_reason == DNB_CR_CODE);
  c_malformed_value_mask :
  cover property (@(posedge clk) disable iff (!rst_sync_n) malformed && ue_cpl_reason == DNB_CR_VALUE_MASK);
  c_malformed_code_table :
  cover property (@(posedge clk) disable iff (!rst_sync_n) malformed && ue_cpl_reason == DNB_CR_CODE_TABLE);
  c_malformed_profile_change :
  cover property (@(posedge clk) disable iff (!rst_sync_n) malformed && ue_cpl_reason == DNB_CR_PROFILE_CHANGE);

  c_cpl_wrapped :
  cover property (@(posedge clk) disable iff (!rst_sync_n) ring_cpl_ok && !ring_cpl_phase);

  c_cpl_wait :
  cover property (@(posedge clk) disable iff (!rst_sync_n) ring_cpl_wait);

  c_fetch_error :
  cover property (@(posedge clk) disable iff (!rst_sync_n) axi_rvalid && axi_rready && axi_rresp != 2'b00);

  c_cpl_write_error :
  cover property (@(posedge clk) disable iff (!rst_sync_n) axi_bvalid && axi_bready && axi_bresp != 2'b00);

endmodule

bind dnb_acl_top dnb_cover #(
    .BANKS  (DNB_BANKS),
    .ROWS   (DNB_ROWS),
    .LATENCY(10)
) u_cover (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .rst_sync_n              (rst_sync_n),
    .ms_init_done            (ms_init_done),
    .key_valid               (key_valid),
    .key_ready               (key_ready),
    .res_valid               (res_valid),
    .res_hit                 (res_hit),
    .res_error               (res_error),
    .res_rule_id             (res_rule_id),
    .apb_psel                (apb_psel),
    .apb_penable             (apb_penable),
    .apb_pwrite              (apb_pwrite),
    .apb_pready              (apb_pready),
    .axi_rvalid              (axi_rvalid),
    .axi_rready              (axi_rready),
    .axi_rresp               (axi_rresp),
    .axi_bvalid              (axi_bvalid),
    .axi_bready              (axi_bready),
    .axi_bresp               (axi_bresp),
    .ms_ta_op                (ms_ta_op),
    .ms_ta_row               (ms_ta_row),
    .ms_ta_src_row           (ms_ta_src_row),
    .ms_hu_gnt               (ms_hu_gnt),
    .hu_ms_req               (hu_ms_req),
    .pr_hit_s7               (pr_hit_s7),
    .pr_entry_s7             (pr_entry_s7),
    .pr_error_s7             (pr_error_s7),
    .pr_profile_s7           (pr_side_s7[DNB_SIDE_PROF+:2]),
    .winner_mask_all_ones    ({&u_ta.g_bank[7].u_bank.ta_mask_q[pr_entry_s7[6:0]],
                               &u_ta.g_bank[6].u_bank.ta_mask_q[pr_entry_s7[6:0]],
                               &u_ta.g_bank[5].u_bank.ta_mask_q[pr_entry_s7[6:0]],
                               &u_ta.g_bank[4].u_bank.ta_mask_q[pr_entry_s7[6:0]],
                               &u_ta.g_bank[3].u_bank.ta_mask_q[pr_entry_s7[6:0]],
                               &u_ta.g_bank[2].u_bank.ta_mask_q[pr_entry_s7[6:0]],
                               &u_ta.g_bank[1].u_bank.ta_mask_q[pr_entry_s7[6:0]],
                               &u_ta.g_bank[0].u_bank.ta_mask_q[pr_entry_s7[6:0]]}),
    .re_phase                (re_phase),
    .as_evt_code_error       (as_evt_code_error),
    .as_evt_act_uncorrectable(as_evt_act_uncorrectable),
    .errq_drop               (|u_errq.drop),
    .hc_valid_p2             (u_hc.valid_p2),
    .hc_op_p2                (u_hc.op_p2),
    .hc_match_p2             (u_hc.match_p2),
    .hc_clear_p2             (u_hc.clear_p2),
    .ue_cpl_valid            (ue_hu_cpl_valid),
    .ue_cpl_ready            (hu_ue_cpl_ready),
    .ue_cpl_status           (ue_hu_cpl_status),
    .ue_cpl_reason           (ue_hu_cpl_reason),
    .ue_expand_count         (u_ue.expand_count),
    .ue_cmd_active           (ue_sc_cmd_active),
    .ue_cmd_rule_id          (ue_sc_cmd_rule_id),
    .ring_cpl_ok             (u_ring.cpl_ok),
    .ring_cpl_phase          (u_ring.cpl_phase),
    .ring_cpl_wait           (u_ring.cpl_wait),
    .sc_interfere_array      (u_sc.interfere_array),
    .sc_seq_state            (u_sc.seq_state)
);
