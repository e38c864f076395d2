// =============================================================================
// m35_miter.sv : hit counter pipeline against its M35 mutant
// =============================================================================

module m35_miter (
    clk,
    rst_n,
    res_valid,
    res_hit,
    res_error,
    res_rule_id,
    as_res_frame_len,
    ms_slot_vec,
    ms_init_done,
    hu_rb_cnt_valid,
    hu_rb_write,
    hu_rb_addr,
    hu_rb_wdata,
    hu_rb_strb,
    ue_hc_clear_req,
    ue_hc_clear_id,
    ram_rd_data
);

  `include "dnb_params.vh"
  `include "dnb_cmd_defs.vh"

  localparam AW = DNB_RID_W;
  localparam LEN_W = 16;
  localparam SLOT_W = DNB_STAGES + 1;

  input wire clk;
  input wire rst_n;
  input wire res_valid;
  input wire res_hit;
  input wire res_error;
  input wire [DNB_RID_W-1:0] res_rule_id;
  input wire [LEN_W-1:0] as_res_frame_len;
  input wire [SLOT_W-1:0] ms_slot_vec;
  input wire ms_init_done;
  input wire hu_rb_cnt_valid;
  input wire hu_rb_write;
  input wire [DNB_APB_AW-1:0] hu_rb_addr;
  input wire [DNB_APB_DW-1:0] hu_rb_wdata;
  input wire [3:0] hu_rb_strb;
  input wire ue_hc_clear_req;
  input wire [DNB_RID_W-1:0] ue_hc_clear_id;

  // Read data of the counter SRAM, free in every cycle and the same for both
  input wire [DNB_HC_WORD_W-1:0] ram_rd_data;

  // ===========================================================================
  // Both copies on shared inputs
  // ===========================================================================

  // m35_miter.ys cuts the SRAM instance of each copy out to ports, so that
  // its ports are compared here instead of two 1,024-word arrays. Equal port
  // streams give equal contents, so a shared read word that is free in every
  // cycle covers the real SRAM. The registers are exposed as ports too.
  wire gold_rb_ready, gate_rb_ready;
  wire [DNB_APB_DW-1:0] gold_rb_rdata, gate_rb_rdata;
  wire gold_rb_err, gate_rb_err;
  wire gold_clear_ack, gate_clear_ack;
  wire gold_init_done, gate_init_done;
  wire gold_err_valid, gate_err_valid;
  wire gold_err_uncorrectable, gate_err_uncorrectable;
  wire [DNB_RID_W-1:0] gold_err_addr, gate_err_addr;

  wire gold_ram_clk, gate_ram_clk;
  wire gold_ram_rd_en, gate_ram_rd_en;
  wire [AW-1:0] gold_ram_rd_addr, gate_ram_rd_addr;
  wire gold_ram_we, gate_ram_we;
  wire [AW-1:0] gold_ram_wr_addr, gate_ram_wr_addr;
  wire [DNB_HC_WORD_W-1:0] gold_ram_wr_data, gate_ram_wr_data;

  // Registers
  wire [AW-1:0] gold_sweep_addr, gate_sweep_addr;
  wire gold_cmd_open, gate_cmd_open;
  wire gold_cmd_strobe_ok, gate_cmd_strobe_ok;
  wire [AW-1:0] gold_cmd_rule_id, gate_cmd_rule_id;
  wire gold_cmd_clear, gate_cmd_clear;
  wire gold_cmd_issued, gate_cmd_issued;
  wire gold_cmd_done, gate_cmd_done;
  wire gold_engine_busy, gate_engine_busy;
  wire gold_scrub_pending, gate_scrub_pending;
  wire [6-1:0] gold_scrub_timer, gate_scrub_timer;
  wire [AW-1:0] gold_scrub_addr, gate_scrub_addr;
  wire [2-1:0] gold_rr_last, gate_rr_last;
  wire gold_valid_p1, gate_valid_p1;
  wire [2-1:0] gold_op_p1, gate_op_p1;
  wire [AW-1:0] gold_addr_p1, gate_addr_p1;
  wire [LEN_W-1:0] gold_len_p1, gate_len_p1;
  wire gold_clear_p1, gate_clear_p1;
  wire gold_valid_p2, gate_valid_p2;
  wire [2-1:0] gold_op_p2, gate_op_p2;
  wire [AW-1:0] gold_addr_p2, gate_addr_p2;
  wire [LEN_W-1:0] gold_len_p2, gate_len_p2;
  wire gold_clear_p2, gate_clear_p2;
  wire [DNB_HC_DATA_W-1:0] gold_ram_data_p2, gate_ram_data_p2;
  wire gold_ram_single_p2, gate_ram_single_p2;
  wire gold_ram_double_p2, gate_ram_double_p2;
  wire [3-1:0] gold_match_p2, gate_match_p2;
  wire gold_we_p3, gate_we_p3;
  wire [AW-1:0] gold_addr_p3, gate_addr_p3;
  wire [DNB_HC_PKT_W/2-1:0] gold_pkt_low_p3, gate_pkt_low_p3;
  wire [DNB_HC_PKT_W-DNB_HC_PKT_W/2-1:0] gold_pkt_high_p3, gate_pkt_high_p3;
  wire gold_pkt_carry_p3, gate_pkt_carry_p3;
  wire [DNB_HC_BYTE_W/2-1:0] gold_byte_low_p3, gate_byte_low_p3;
  wire [DNB_HC_BYTE_W-DNB_HC_BYTE_W/2-1:0] gold_byte_high_p3, gate_byte_high_p3;
  wire gold_byte_carry_p3, gate_byte_carry_p3;
  wire gold_we_p4, gate_we_p4;
  wire [AW-1:0] gold_addr_p4, gate_addr_p4;
  wire [DNB_HC_DATA_W-1:0] gold_data_p4, gate_data_p4;
  wire [DNB_HC_DATA_W-1:0] gold_data_p5, gate_data_p5;
  wire [DNB_HC_PKT_W-1:0] gold_cnt_pkt, gate_cnt_pkt;
  wire [DNB_HC_BYTE_W-1:0] gold_cnt_byte, gate_cnt_byte;
  wire gold_cnt_corrected, gate_cnt_corrected;
  wire gold_cnt_uncorrectable, gate_cnt_uncorrectable;
  wire gold_op_clear_p3, gate_op_clear_p3;

  dnb_hc_counters_gold gold (
      .clk                  (clk),
      .rst_n                (rst_n),
      .res_valid            (res_valid),
      .res_hit              (res_hit),
      .res_error            (res_error),
      .res_rule_id          (res_rule_id),
      .as_res_frame_len     (as_res_frame_len),
      .ms_slot_vec          (ms_slot_vec),
      .ms_init_done         (ms_init_done),
      .hu_rb_cnt_valid      (hu_rb_cnt_valid),
      .hu_rb_write          (hu_rb_write),
      .hu_rb_addr           (hu_rb_addr),
      .hu_rb_wdata          (hu_rb_wdata),
      .hu_rb_strb           (hu_rb_strb),
      .hc_hu_rb_ready       (gold_rb_ready),
      .hc_hu_rb_rdata       (gold_rb_rdata),
      .hc_hu_rb_err         (gold_rb_err),
      .ue_hc_clear_req      (ue_hc_clear_req),
      .ue_hc_clear_id       (ue_hc_clear_id),
      .hc_ue_clear_ack      (gold_clear_ack),
      .hc_init_done         (gold_init_done),
      .hc_err_valid         (gold_err_valid),
      .hc_err_uncorrectable(gold_err_uncorrectable),
      .hc_err_addr          (gold_err_addr),
      .sweep_addr           (gold_sweep_addr),
      .cmd_open             (gold_cmd_open),
      .cmd_strobe_ok        (gold_cmd_strobe_ok),
      .cmd_rule_id          (gold_cmd_rule_id),
      .cmd_clear            (gold_cmd_clear),
      .cmd_issued           (gold_cmd_issued),
      .cmd_done             (gold_cmd_done),
      .engine_busy          (gold_engine_busy),
      .scrub_pending        (gold_scrub_pending),
      .scrub_timer          (gold_scrub_timer),
      .scrub_addr           (gold_scrub_addr),
      .rr_last              (gold_rr_last),
      .valid_p1             (gold_valid_p1),
      .op_p1                (gold_op_p1),
      .addr_p1              (gold_addr_p1),
      .len_p1               (gold_len_p1),
      .clear_p1             (gold_clear_p1),
      .valid_p2             (gold_valid_p2),
      .op_p2                (gold_op_p2),
      .addr_p2              (gold_addr_p2),
      .len_p2               (gold_len_p2),
      .clear_p2             (gold_clear_p2),
      .ram_data_p2          (gold_ram_data_p2),
      .ram_single_p2        (gold_ram_single_p2),
      .ram_double_p2        (gold_ram_double_p2),
      .match_p2             (gold_match_p2),
      .we_p3                (gold_we_p3),
      .addr_p3              (gold_addr_p3),
      .pkt_low_p3           (gold_pkt_low_p3),
      .pkt_high_p3          (gold_pkt_high_p3),
      .pkt_carry_p3         (gold_pkt_carry_p3),
      .byte_low_p3          (gold_byte_low_p3),
      .byte_high_p3         (gold_byte_high_p3),
      .byte_carry_p3        (gold_byte_carry_p3),
      .we_p4                (gold_we_p4),
      .addr_p4              (gold_addr_p4),
      .data_p4              (gold_data_p4),
      .data_p5              (gold_data_p5),
      .cnt_pkt              (gold_cnt_pkt),
      .cnt_byte             (gold_cnt_byte),
      .cnt_corrected        (gold_cnt_corrected),
      .cnt_uncorrectable    (gold_cnt_uncorrectable),
      .op_clear_p3          (gold_op_clear_p3),
      .\u_ram.clk           (gold_ram_clk),
      .\u_ram.rd_en_i       (gold_ram_rd_en),
      .\u_ram.rd_addr_i     (gold_ram_rd_addr),
      .\u_ram.rd_data_o     (ram_rd_data),
      .\u_ram.wr_en_i       (gold_ram_we),
      .\u_ram.wr_addr_i     (gold_ram_wr_addr),
      .\u_ram.wr_data_i     (gold_ram_wr_data)
  );

  dnb_hc_counters_gate gate (
      .clk                  (clk),
      .rst_n                (rst_n),
      .res_valid            (res_valid),
      .res_hit              (res_hit),
      .res_error            (res_error),
      .res_rule_id          (res_rule_id),
      .as_res_frame_len     (as_res_frame_len),
      .ms_slot_vec          (ms_slot_vec),
      .ms_init_done         (ms_init_done),
      .hu_rb_cnt_valid      (hu_rb_cnt_valid),
      .hu_rb_write          (hu_rb_write),
      .hu_rb_addr           (hu_rb_addr),
      .hu_rb_wdata          (hu_rb_wdata),
      .hu_rb_strb           (hu_rb_strb),
      .hc_hu_rb_ready       (gate_rb_ready),
      .hc_hu_rb_rdata       (gate_rb_rdata),
      .hc_hu_rb_err         (gate_rb_err),
      .ue_hc_clear_req      (ue_hc_clear_req),
      .ue_hc_clear_id       (ue_hc_clear_id),
      .hc_ue_clear_ack      (gate_clear_ack),
      .hc_init_done         (gate_init_done),
      .hc_err_valid         (gate_err_valid),
      .hc_err_uncorrectable(gate_err_uncorrectable),
      .hc_err_addr          (gate_err_addr),
      .sweep_addr           (gate_sweep_addr),
      .cmd_open             (gate_cmd_open),
      .cmd_strobe_ok        (gate_cmd_strobe_ok),
      .cmd_rule_id          (gate_cmd_rule_id),
      .cmd_clear            (gate_cmd_clear),
      .cmd_issued           (gate_cmd_issued),
      .cmd_done             (gate_cmd_done),
      .engine_busy          (gate_engine_busy),
      .scrub_pending        (gate_scrub_pending),
      .scrub_timer          (gate_scrub_timer),
      .scrub_addr           (gate_scrub_addr),
      .rr_last              (gate_rr_last),
      .valid_p1             (gate_valid_p1),
      .op_p1                (gate_op_p1),
      .addr_p1              (gate_addr_p1),
      .len_p1               (gate_len_p1),
      .clear_p1             (gate_clear_p1),
      .valid_p2             (gate_valid_p2),
      .op_p2                (gate_op_p2),
      .addr_p2              (gate_addr_p2),
      .len_p2               (gate_len_p2),
      .clear_p2             (gate_clear_p2),
      .ram_data_p2          (gate_ram_data_p2),
      .ram_single_p2        (gate_ram_single_p2),
      .ram_double_p2        (gate_ram_double_p2),
      .match_p2             (gate_match_p2),
      .we_p3                (gate_we_p3),
      .addr_p3              (gate_addr_p3),
      .pkt_low_p3           (gate_pkt_low_p3),
      .pkt_high_p3          (gate_pkt_high_p3),
      .pkt_carry_p3         (gate_pkt_carry_p3),
      .byte_low_p3          (gate_byte_low_p3),
      .byte_high_p3         (gate_byte_high_p3),
      .byte_carry_p3        (gate_byte_carry_p3),
      .we_p4                (gate_we_p4),
      .addr_p4              (gate_addr_p4),
      .data_p4              (gate_data_p4),
      .data_p5              (gate_data_p5),
      .cnt_pkt              (gate_cnt_pkt),
      .cnt_byte             (gate_cnt_byte),
      .cnt_corrected        (gate_cnt_corrected),
      .cnt_uncorrectable    (gate_cnt_uncorrectable),
      .op_clear_p3          (gate_op_clear_p3),
      .\u_ram.clk           (gate_ram_clk),
      .\u_ram.rd_en_i       (gate_ram_rd_en),
      .\u_ram.rd_addr_i     (gate_ram_rd_addr),
      .\u_ram.rd_data_o     (ram_rd_data),
      .\u_ram.wr_en_i       (gate_ram_we),
      .\u_ram.wr_addr_i     (gate_ram_wr_addr),
      .\u_ram.wr_data_i     (gate_ram_wr_data)
  );

  // ===========================================================================
  // Reset
  // ===========================================================================

  // Both copies start in reset, and rst_n stays free after that.
  reg first = 1'b1;

  always @(posedge clk) first <= 1'b0;

  always @(*) begin
    if (first) assume (!rst_n);
  end

  // ===========================================================================
  // Outputs and SRAM ports
  // ===========================================================================

  // SRAM addresses and write data count only while their enable is high.
  wire outputs_equal = (gold_rb_ready == gate_rb_ready) && (gold_rb_rdata == gate_rb_rdata)
                    && (gold_rb_err == gate_rb_err) && (gold_clear_ack == gate_clear_ack)
                    && (gold_init_done == gate_init_done) && (gold_err_valid == gate_err_valid)
                    && (gold_err_uncorrectable == gate_err_uncorrectable)
                    && (gold_err_addr == gate_err_addr);

  wire ram_equal = (gold_ram_rd_en == gate_ram_rd_en) && (gold_ram_we == gate_ram_we)
                && (!gold_ram_rd_en || gold_ram_rd_addr == gate_ram_rd_addr)
                && (!gold_ram_we || gold_ram_wr_addr == gate_ram_wr_addr)
                && (!gold_ram_we || gold_ram_wr_data == gate_ram_wr_data);

  // ===========================================================================
  // Invariant
  // ===========================================================================

  // Every register but the forward selects and the write history is equal.
  // Those are equal while their access or write is valid, and only then are
  // they used. A write two cycles back has no register of its own. The
  // whole is one assertion, so that the invariant helps prove the ports.
  reg gold_we_p5;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) gold_we_p5 <= 1'b0;
    else gold_we_p5 <= gold_we_p4;
  end

  wire matched_equal = {gold_sweep_addr, gold_cmd_open, gold_cmd_strobe_ok, gold_cmd_rule_id,
                       gold_cmd_clear, gold_cmd_issued, gold_cmd_done, gold_engine_busy,
                       gold_scrub_pending, gold_scrub_timer, gold_scrub_addr, gold_rr_last,
                       gold_valid_p1, gold_op_p1, gold_addr_p1, gold_len_p1, gold_clear_p1,
                       gold_valid_p2, gold_op_p2, gold_addr_p2, gold_len_p2, gold_clear_p2,
                       gold_ram_data_p2, gold_ram_single_p2, gold_ram_double_p2, gold_we_p3, gold_addr_p3, gold_we_p4, gold_addr_p4,
                       gold_cnt_pkt, gold_cnt_byte, gold_cnt_corrected, gold_cnt_uncorrectable,
                       gold_op_clear_p3}
                    == {gate_sweep_addr, gate_cmd_open, gate_cmd_strobe_ok, gate_cmd_rule_id,
                       gate_cmd_clear, gate_cmd_issued, gate_cmd_done, gate_engine_busy,
                       gate_scrub_pending, gate_scrub_timer, gate_scrub_addr, gate_rr_last,
                       gate_valid_p1, gate_op_p1, gate_addr_p1, gate_len_p1, gate_clear_p1,
                       gate_valid_p2, gate_op_p2, gate_addr_p2, gate_len_p2, gate_clear_p2,
                       gate_ram_data_p2, gate_ram_single_p2, gate_ram_double_p2, gate_we_p3, gate_addr_p3, gate_we_p4, gate_addr_p4,
                       gate_cnt_pkt, gate_cnt_byte, gate_cnt_corrected, gate_cnt_uncorrectable,
                       gate_op_clear_p3};

  wire history_equal = (!gold_valid_p2 || gold_match_p2 == gate_match_p2)
                    && (!(gold_valid_p2 && gold_match_p2[1]) || gold_we_p4)
                    && (!(gold_valid_p2 && gold_match_p2[2]) || gold_we_p5)
                    && (!gold_we_p3 || {gold_pkt_low_p3, gold_pkt_high_p3, gold_pkt_carry_p3,
                                        gold_byte_low_p3, gold_byte_high_p3, gold_byte_carry_p3}
                                       == {gate_pkt_low_p3, gate_pkt_high_p3, gate_pkt_carry_p3,
                                           gate_byte_low_p3, gate_byte_high_p3, gate_byte_carry_p3})
                    && (!gold_we_p4 || gold_data_p4 == gate_data_p4)
                    && (!gold_we_p5 || gold_data_p5 == gate_data_p5);

  always @(*) begin
    assert (outputs_equal && ram_equal && matched_equal && history_equal);
  end

  // ===========================================================================
  // Reachability
  // ===========================================================================

  // The initialization sweep takes 1,024 cycles, beyond the cover depth, so
  // only the sweep writes and a reset in mid-run are covered here.
  always @(*) begin
    cover (rst_n && gold_ram_we);
    cover (!first && !rst_n);
  end

endmodule
