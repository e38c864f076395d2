// =============================================================================
// m44_miter.sv : host registers against their M44 mutant
// =============================================================================

module m44_miter (
    clk,
    rst_n,
    apb_psel,
    apb_penable,
    apb_pwrite,
    apb_paddr,
    apb_pwdata,
    apb_pstrb,
    apb_pprot,
    ms_init_done,
    re_phase,
    ta_bank_empty,
    ms_hu_gnt,
    ms_hu_rsp_valid,
    ta_rd_value,
    ta_rd_mask,
    ta_rd_priority,
    ta_rd_rule_id,
    ta_rd_version,
    ta_rd_poison,
    ta_rd_state,
    ta_rd_parity_err,
    ss_hu_ack,
    ss_hu_rvalid,
    ss_hu_rdata,
    ss_hu_corrected,
    ss_hu_uncorrectable,
    as_hu_ack,
    as_hu_rdata,
    as_hu_corrected,
    as_hu_uncorrectable,
    re_hu_ack,
    re_hu_lo,
    re_hu_hi,
    re_hu_valid,
    re_hu_parity_err,
    re_hu_flip_done,
    re_hu_flip_ok,
    as_evt_row_error,
    as_evt_code_error,
    as_evt_act_corrected,
    as_evt_act_uncorrectable,
    ring_evt_cpl,
    ring_evt_error,
    sc_evt_uncorrectable,
    sc_evt_overflow,
    ue_hu_idle,
    ring_hu_idle,
    ring_hu_rb_ready,
    ring_hu_rb_rdata,
    ring_hu_rb_err,
    hc_hu_rb_ready,
    hc_hu_rb_rdata,
    hc_hu_rb_err,
    sc_hu_rb_ready,
    sc_hu_rb_rdata,
    sc_hu_rb_err
);

  `include "dnb_params.vh"
  `include "dnb_entry_defs.vh"
  `include "dnb_key_defs.vh"

  localparam PROFILES = 3;
  localparam BIND_W = 2;

  input wire clk;
  input wire rst_n;
  input wire apb_psel;
  input wire apb_penable;
  input wire apb_pwrite;
  input wire [DNB_APB_AW-1:0] apb_paddr;
  input wire [DNB_APB_DW-1:0] apb_pwdata;
  input wire [DNB_APB_DW/8-1:0] apb_pstrb;
  input wire [2:0] apb_pprot;
  input wire ms_init_done;
  input wire re_phase;
  input wire [DNB_BANKS-1:0] ta_bank_empty;
  input wire ms_hu_gnt;
  input wire ms_hu_rsp_valid;
  input wire [DNB_KEY_W-1:0] ta_rd_value;
  input wire [DNB_KEY_W-1:0] ta_rd_mask;
  input wire [DNB_PRI_W-1:0] ta_rd_priority;
  input wire [DNB_RID_W-1:0] ta_rd_rule_id;
  input wire ta_rd_version;
  input wire ta_rd_poison;
  input wire [DNB_STATE_W-1:0] ta_rd_state;
  input wire ta_rd_parity_err;
  input wire ss_hu_ack;
  input wire ss_hu_rvalid;
  input wire [DNB_CONTENT_W-1:0] ss_hu_rdata;
  input wire ss_hu_corrected;
  input wire ss_hu_uncorrectable;
  input wire as_hu_ack;
  input wire [DNB_ACT_W-1:0] as_hu_rdata;
  input wire as_hu_corrected;
  input wire as_hu_uncorrectable;
  input wire re_hu_ack;
  input wire [DNB_PORT_W-1:0] re_hu_lo;
  input wire [DNB_PORT_W-1:0] re_hu_hi;
  input wire re_hu_valid;
  input wire re_hu_parity_err;
  input wire re_hu_flip_done;
  input wire re_hu_flip_ok;
  input wire as_evt_row_error;
  input wire as_evt_code_error;
  input wire as_evt_act_corrected;
  input wire as_evt_act_uncorrectable;
  input wire ring_evt_cpl;
  input wire ring_evt_error;
  input wire sc_evt_uncorrectable;
  input wire sc_evt_overflow;
  input wire ue_hu_idle;
  input wire ring_hu_idle;
  input wire ring_hu_rb_ready;
  input wire [DNB_APB_DW-1:0] ring_hu_rb_rdata;
  input wire ring_hu_rb_err;
  input wire hc_hu_rb_ready;
  input wire [DNB_APB_DW-1:0] hc_hu_rb_rdata;
  input wire hc_hu_rb_err;
  input wire sc_hu_rb_ready;
  input wire [DNB_APB_DW-1:0] sc_hu_rb_rdata;
  input wire sc_hu_rb_err;

  wire [DNB_APB_DW-1:0] gold_apb_prdata;
  wire gold_apb_pready;
  wire gold_apb_pslverr;
  wire gold_irq;
  wire [PROFILES-1:0] gold_hu_profile_en;
  wire [DNB_BANKS*BIND_W-1:0] gold_hu_bank_bind;
  wire [PROFILES*DNB_ACT_W-1:0] gold_hu_miss_action;
  wire [PROFILES*DNB_VERDICT_W-1:0] gold_hu_failsafe;
  wire gold_hu_ms_req;
  wire [DNB_OP_W-1:0] gold_hu_ms_op;
  wire [DNB_ENTRY_AW-1:0] gold_hu_ms_row;
  wire [DNB_ENTRY_AW-1:0] gold_hu_ms_src_row;
  wire [DNB_KEY6_W-1:0] gold_hu_ms_value;
  wire [DNB_KEY6_W-1:0] gold_hu_ms_mask;
  wire [DNB_PRI_W-1:0] gold_hu_ms_priority;
  wire [DNB_RID_W-1:0] gold_hu_ms_rule_id;
  wire gold_hu_ms_version;
  wire gold_hu_ms_poison;
  wire [DNB_STATE_W-1:0] gold_hu_ms_state;
  wire [DNB_BANKS-1:0] gold_hu_ms_bank_en;
  wire gold_hu_ms_pair;
  wire gold_hu_ss_req;
  wire gold_hu_ss_we;
  wire [DNB_ENTRY_AW-1:0] gold_hu_ss_addr;
  wire [DNB_CONTENT_W-1:0] gold_hu_ss_wdata;
  wire gold_hu_as_req;
  wire gold_hu_as_we;
  wire [DNB_ACT_AW-1:0] gold_hu_as_addr;
  wire [DNB_ACT_W-1:0] gold_hu_as_wdata;
  wire gold_hu_re_req;
  wire gold_hu_re_we;
  wire gold_hu_re_active;
  wire gold_hu_re_field;
  wire gold_hu_re_layer;
  wire [DNB_SLOT_AW-1:0] gold_hu_re_slot;
  wire [DNB_PORT_W-1:0] gold_hu_re_lo;
  wire [DNB_PORT_W-1:0] gold_hu_re_hi;
  wire gold_hu_re_valid;
  wire gold_hu_re_flip_req;
  wire gold_hu_pause;
  wire gold_hu_paused;
  wire gold_hu_rb_ring_valid;
  wire gold_hu_rb_cnt_valid;
  wire gold_hu_rb_errq_valid;
  wire gold_hu_rb_write;
  wire [DNB_APB_AW-1:0] gold_hu_rb_addr;
  wire [DNB_APB_DW-1:0] gold_hu_rb_wdata;
  wire [DNB_APB_DW/8-1:0] gold_hu_rb_strb;
  wire [DNB_APB_DW-1:0] gate_apb_prdata;
  wire gate_apb_pready;
  wire gate_apb_pslverr;
  wire gate_irq;
  wire [PROFILES-1:0] gate_hu_profile_en;
  wire [DNB_BANKS*BIND_W-1:0] gate_hu_bank_bind;
  wire [PROFILES*DNB_ACT_W-1:0] gate_hu_miss_action;
  wire [PROFILES*DNB_VERDICT_W-1:0] gate_hu_failsafe;
  wire gate_hu_ms_req;
  wire [DNB_OP_W-1:0] gate_hu_ms_op;
  wire [DNB_ENTRY_AW-1:0] gate_hu_ms_row;
  wire [DNB_ENTRY_AW-1:0] gate_hu_ms_src_row;
  wire [DNB_KEY6_W-1:0] gate_hu_ms_value;
  wire [DNB_KEY6_W-1:0] gate_hu_ms_mask;
  wire [DNB_PRI_W-1:0] gate_hu_ms_priority;
  wire [DNB_RID_W-1:0] gate_hu_ms_rule_id;
  wire gate_hu_ms_version;
  wire gate_hu_ms_poison;
  wire [DNB_STATE_W-1:0] gate_hu_ms_state;
  wire [DNB_BANKS-1:0] gate_hu_ms_bank_en;
  wire gate_hu_ms_pair;
  wire gate_hu_ss_req;
  wire gate_hu_ss_we;
  wire [DNB_ENTRY_AW-1:0] gate_hu_ss_addr;
  wire [DNB_CONTENT_W-1:0] gate_hu_ss_wdata;
  wire gate_hu_as_req;
  wire gate_hu_as_we;
  wire [DNB_ACT_AW-1:0] gate_hu_as_addr;
  wire [DNB_ACT_W-1:0] gate_hu_as_wdata;
  wire gate_hu_re_req;
  wire gate_hu_re_we;
  wire gate_hu_re_active;
  wire gate_hu_re_field;
  wire gate_hu_re_layer;
  wire [DNB_SLOT_AW-1:0] gate_hu_re_slot;
  wire [DNB_PORT_W-1:0] gate_hu_re_lo;
  wire [DNB_PORT_W-1:0] gate_hu_re_hi;
  wire gate_hu_re_valid;
  wire gate_hu_re_flip_req;
  wire gate_hu_pause;
  wire gate_hu_paused;
  wire gate_hu_rb_ring_valid;
  wire gate_hu_rb_cnt_valid;
  wire gate_hu_rb_errq_valid;
  wire gate_hu_rb_write;
  wire [DNB_APB_AW-1:0] gate_hu_rb_addr;
  wire [DNB_APB_DW-1:0] gate_hu_rb_wdata;
  wire [DNB_APB_DW/8-1:0] gate_hu_rb_strb;

  dnb_hu_regs_gold u_gold (
      .clk(clk),
      .rst_n(rst_n),
      .apb_psel(apb_psel),
      .apb_penable(apb_penable),
      .apb_pwrite(apb_pwrite),
      .apb_paddr(apb_paddr),
      .apb_pwdata(apb_pwdata),
      .apb_pstrb(apb_pstrb),
      .apb_pprot(apb_pprot),
      .ms_init_done(ms_init_done),
      .re_phase(re_phase),
      .ta_bank_empty(ta_bank_empty),
      .ms_hu_gnt(ms_hu_gnt),
      .ms_hu_rsp_valid(ms_hu_rsp_valid),
      .ta_rd_value(ta_rd_value),
      .ta_rd_mask(ta_rd_mask),
      .ta_rd_priority(ta_rd_priority),
      .ta_rd_rule_id(ta_rd_rule_id),
      .ta_rd_version(ta_rd_version),
      .ta_rd_poison(ta_rd_poison),
      .ta_rd_state(ta_rd_state),
      .ta_rd_parity_err(ta_rd_parity_err),
      .ss_hu_ack(ss_hu_ack),
      .ss_hu_rvalid(ss_hu_rvalid),
      .ss_hu_rdata(ss_hu_rdata),
      .ss_hu_corrected(ss_hu_corrected),
      .ss_hu_uncorrectable(ss_hu_uncorrectable),
      .as_hu_ack(as_hu_ack),
      .as_hu_rdata(as_hu_rdata),
      .as_hu_corrected(as_hu_corrected),
      .as_hu_uncorrectable(as_hu_uncorrectable),
      .re_hu_ack(re_hu_ack),
      .re_hu_lo(re_hu_lo),
      .re_hu_hi(re_hu_hi),
      .re_hu_valid(re_hu_valid),
      .re_hu_parity_err(re_hu_parity_err),
      .re_hu_flip_done(re_hu_flip_done),
      .re_hu_flip_ok(re_hu_flip_ok),
      .as_evt_row_error(as_evt_row_error),
      .as_evt_code_error(as_evt_code_error),
      .as_evt_act_corrected(as_evt_act_corrected),
      .as_evt_act_uncorrectable(as_evt_act_uncorrectable),
      .ring_evt_cpl(ring_evt_cpl),
      .ring_evt_error(ring_evt_error),
      .sc_evt_uncorrectable(sc_evt_uncorrectable),
      .sc_evt_overflow(sc_evt_overflow),
      .ue_hu_idle(ue_hu_idle),
      .ring_hu_idle(ring_hu_idle),
      .ring_hu_rb_ready(ring_hu_rb_ready),
      .ring_hu_rb_rdata(ring_hu_rb_rdata),
      .ring_hu_rb_err(ring_hu_rb_err),
      .hc_hu_rb_ready(hc_hu_rb_ready),
      .hc_hu_rb_rdata(hc_hu_rb_rdata),
      .hc_hu_rb_err(hc_hu_rb_err),
      .sc_hu_rb_ready(sc_hu_rb_ready),
      .sc_hu_rb_rdata(sc_hu_rb_rdata),
      .sc_hu_rb_err(sc_hu_rb_err),
      .apb_prdata(gold_apb_prdata),
      .apb_pready(gold_apb_pready),
      .apb_pslverr(gold_apb_pslverr),
      .irq(gold_irq),
      .hu_profile_en(gold_hu_profile_en),
      .hu_bank_bind(gold_hu_bank_bind),
      .hu_miss_action(gold_hu_miss_action),
      .hu_failsafe(gold_hu_failsafe),
      .hu_ms_req(gold_hu_ms_req),
      .hu_ms_op(gold_hu_ms_op),
      .hu_ms_row(gold_hu_ms_row),
      .hu_ms_src_row(gold_hu_ms_src_row),
      .hu_ms_value(gold_hu_ms_value),
      .hu_ms_mask(gold_hu_ms_mask),
      .hu_ms_priority(gold_hu_ms_priority),
      .hu_ms_rule_id(gold_hu_ms_rule_id),
      .hu_ms_version(gold_hu_ms_version),
      .hu_ms_poison(gold_hu_ms_poison),
      .hu_ms_state(gold_hu_ms_state),
      .hu_ms_bank_en(gold_hu_ms_bank_en),
      .hu_ms_pair(gold_hu_ms_pair),
      .hu_ss_req(gold_hu_ss_req),
      .hu_ss_we(gold_hu_ss_we),
      .hu_ss_addr(gold_hu_ss_addr),
      .hu_ss_wdata(gold_hu_ss_wdata),
      .hu_as_req(gold_hu_as_req),
      .hu_as_we(gold_hu_as_we),
      .hu_as_addr(gold_hu_as_addr),
      .hu_as_wdata(gold_hu_as_wdata),
      .hu_re_req(gold_hu_re_req),
      .hu_re_we(gold_hu_re_we),
      .hu_re_active(gold_hu_re_active),
      .hu_re_field(gold_hu_re_field),
      .hu_re_layer(gold_hu_re_layer),
      .hu_re_slot(gold_hu_re_slot),
      .hu_re_lo(gold_hu_re_lo),
      .hu_re_hi(gold_hu_re_hi),
      .hu_re_valid(gold_hu_re_valid),
      .hu_re_flip_req(gold_hu_re_flip_req),
      .hu_pause(gold_hu_pause),
      .hu_paused(gold_hu_paused),
      .hu_rb_ring_valid(gold_hu_rb_ring_valid),
      .hu_rb_cnt_valid(gold_hu_rb_cnt_valid),
      .hu_rb_errq_valid(gold_hu_rb_errq_valid),
      .hu_rb_write(gold_hu_rb_write),
      .hu_rb_addr(gold_hu_rb_addr),
      .hu_rb_wdata(gold_hu_rb_wdata),
      .hu_rb_strb(gold_hu_rb_strb)
  );

  dnb_hu_regs_gate u_gate (
      .clk(clk),
      .rst_n(rst_n),
      .apb_psel(apb_psel),
      .apb_penable(apb_penable),
      .apb_pwrite(apb_pwrite),
      .apb_paddr(apb_paddr),
      .apb_pwdata(apb_pwdata),
      .apb_pstrb(apb_pstrb),
      .apb_pprot(apb_pprot),
      .ms_init_done(ms_init_done),
      .re_phase(re_phase),
      .ta_bank_empty(ta_bank_empty),
      .ms_hu_gnt(ms_hu_gnt),
      .ms_hu_rsp_valid(ms_hu_rsp_valid),
      .ta_rd_value(ta_rd_value),
      .ta_rd_mask(ta_rd_mask),
      .ta_rd_priority(ta_rd_priority),
      .ta_rd_rule_id(ta_rd_rule_id),
      .ta_rd_version(ta_rd_version),
      .ta_rd_poison(ta_rd_poison),
      .ta_rd_state(ta_rd_state),
      .ta_rd_parity_err(ta_rd_parity_err),
      .ss_hu_ack(ss_hu_ack),
      .ss_hu_rvalid(ss_hu_rvalid),
      .ss_hu_rdata(ss_hu_rdata),
      .ss_hu_corrected(ss_hu_corrected),
      .ss_hu_uncorrectable(ss_hu_uncorrectable),
      .as_hu_ack(as_hu_ack),
      .as_hu_rdata(as_hu_rdata),
      .as_hu_corrected(as_hu_corrected),
      .as_hu_uncorrectable(as_hu_uncorrectable),
      .re_hu_ack(re_hu_ack),
      .re_hu_lo(re_hu_lo),
      .re_hu_hi(re_hu_hi),
      .re_hu_valid(re_hu_valid),
      .re_hu_parity_err(re_hu_parity_err),
      .re_hu_flip_done(re_hu_flip_done),
      .re_hu_flip_ok(re_hu_flip_ok),
      .as_evt_row_error(as_evt_row_error),
      .as_evt_code_error(as_evt_code_error),
      .as_evt_act_corrected(as_evt_act_corrected),
      .as_evt_act_uncorrectable(as_evt_act_uncorrectable),
      .ring_evt_cpl(ring_evt_cpl),
      .ring_evt_error(ring_evt_error),
      .sc_evt_uncorrectable(sc_evt_uncorrectable),
      .sc_evt_overflow(sc_evt_overflow),
      .ue_hu_idle(ue_hu_idle),
      .ring_hu_idle(ring_hu_idle),
      .ring_hu_rb_ready(ring_hu_rb_ready),
      .ring_hu_rb_rdata(ring_hu_rb_rdata),
      .ring_hu_rb_err(ring_hu_rb_err),
      .hc_hu_rb_ready(hc_hu_rb_ready),
      .hc_hu_rb_rdata(hc_hu_rb_rdata),
      .hc_hu_rb_err(hc_hu_rb_err),
      .sc_hu_rb_ready(sc_hu_rb_ready),
      .sc_hu_rb_rdata(sc_hu_rb_rdata),
      .sc_hu_rb_err(sc_hu_rb_err),
      .apb_prdata(gate_apb_prdata),
      .apb_pready(gate_apb_pready),
      .apb_pslverr(gate_apb_pslverr),
      .irq(gate_irq),
      .hu_profile_en(gate_hu_profile_en),
      .hu_bank_bind(gate_hu_bank_bind),
      .hu_miss_action(gate_hu_miss_action),
      .hu_failsafe(gate_hu_failsafe),
      .hu_ms_req(gate_hu_ms_req),
      .hu_ms_op(gate_hu_ms_op),
      .hu_ms_row(gate_hu_ms_row),
      .hu_ms_src_row(gate_hu_ms_src_row),
      .hu_ms_value(gate_hu_ms_value),
      .hu_ms_mask(gate_hu_ms_mask),
      .hu_ms_priority(gate_hu_ms_priority),
      .hu_ms_rule_id(gate_hu_ms_rule_id),
      .hu_ms_version(gate_hu_ms_version),
      .hu_ms_poison(gate_hu_ms_poison),
      .hu_ms_state(gate_hu_ms_state),
      .hu_ms_bank_en(gate_hu_ms_bank_en),
      .hu_ms_pair(gate_hu_ms_pair),
      .hu_ss_req(gate_hu_ss_req),
      .hu_ss_we(gate_hu_ss_we),
      .hu_ss_addr(gate_hu_ss_addr),
      .hu_ss_wdata(gate_hu_ss_wdata),
      .hu_as_req(gate_hu_as_req),
      .hu_as_we(gate_hu_as_we),
      .hu_as_addr(gate_hu_as_addr),
      .hu_as_wdata(gate_hu_as_wdata),
      .hu_re_req(gate_hu_re_req),
      .hu_re_we(gate_hu_re_we),
      .hu_re_active(gate_hu_re_active),
      .hu_re_field(gate_hu_re_field),
      .hu_re_layer(gate_hu_re_layer),
      .hu_re_slot(gate_hu_re_slot),
      .hu_re_lo(gate_hu_re_lo),
      .hu_re_hi(gate_hu_re_hi),
      .hu_re_valid(gate_hu_re_valid),
      .hu_re_flip_req(gate_hu_re_flip_req),
      .hu_pause(gate_hu_pause),
      .hu_paused(gate_hu_paused),
      .hu_rb_ring_valid(gate_hu_rb_ring_valid),
      .hu_rb_cnt_valid(gate_hu_rb_cnt_valid),
      .hu_rb_errq_valid(gate_hu_rb_errq_valid),
      .hu_rb_write(gate_hu_rb_write),
      .hu_rb_addr(gate_hu_rb_addr),
      .hu_rb_wdata(gate_hu_rb_wdata),
      .hu_rb_strb(gate_hu_rb_strb)
  );

  // Both copies start in reset, and rst_n stays free after that
  reg first = 1'b1;

  always @(posedge clk) first <= 1'b0;

  always @(*) begin
    if (first) assume (!rst_n);
  end

  // Every output equal in every cycle
  always @(*) begin
    if (!first) begin
      assert (gold_apb_prdata == gate_apb_prdata);
      assert (gold_apb_pready == gate_apb_pready);
      assert (gold_apb_pslverr == gate_apb_pslverr);
      assert (gold_irq == gate_irq);
      assert (gold_hu_profile_en == gate_hu_profile_en);
      assert (gold_hu_bank_bind == gate_hu_bank_bind);
      assert (gold_hu_miss_action == gate_hu_miss_action);
      assert (gold_hu_failsafe == gate_hu_failsafe);
      assert (gold_hu_ms_req == gate_hu_ms_req);
      assert (gold_hu_ms_op == gate_hu_ms_op);
      assert (gold_hu_ms_row == gate_hu_ms_row);
      assert (gold_hu_ms_src_row == gate_hu_ms_src_row);
      assert (gold_hu_ms_value == gate_hu_ms_value);
      assert (gold_hu_ms_mask == gate_hu_ms_mask);
      assert (gold_hu_ms_priority == gate_hu_ms_priority);
      assert (gold_hu_ms_rule_id == gate_hu_ms_rule_id);
      assert (gold_hu_ms_version == gate_hu_ms_version);
      assert (gold_hu_ms_poison == gate_hu_ms_poison);
      assert (gold_hu_ms_state == gate_hu_ms_state);
      assert (gold_hu_ms_bank_en == gate_hu_ms_bank_en);
      assert (gold_hu_ms_pair == gate_hu_ms_pair);
      assert (gold_hu_ss_req == gate_hu_ss_req);
      assert (gold_hu_ss_we == gate_hu_ss_we);
      assert (gold_hu_ss_addr == gate_hu_ss_addr);
      assert (gold_hu_ss_wdata == gate_hu_ss_wdata);
      assert (gold_hu_as_req == gate_hu_as_req);
      assert (gold_hu_as_we == gate_hu_as_we);
      assert (gold_hu_as_addr == gate_hu_as_addr);
      assert (gold_hu_as_wdata == gate_hu_as_wdata);
      assert (gold_hu_re_req == gate_hu_re_req);
      assert (gold_hu_re_we == gate_hu_re_we);
      assert (gold_hu_re_active == gate_hu_re_active);
      assert (gold_hu_re_field == gate_hu_re_field);
      assert (gold_hu_re_layer == gate_hu_re_layer);
      assert (gold_hu_re_slot == gate_hu_re_slot);
      assert (gold_hu_re_lo == gate_hu_re_lo);
      assert (gold_hu_re_hi == gate_hu_re_hi);
      assert (gold_hu_re_valid == gate_hu_re_valid);
      assert (gold_hu_re_flip_req == gate_hu_re_flip_req);
      assert (gold_hu_pause == gate_hu_pause);
      assert (gold_hu_paused == gate_hu_paused);
      assert (gold_hu_rb_ring_valid == gate_hu_rb_ring_valid);
      assert (gold_hu_rb_cnt_valid == gate_hu_rb_cnt_valid);
      assert (gold_hu_rb_errq_valid == gate_hu_rb_errq_valid);
      assert (gold_hu_rb_write == gate_hu_rb_write);
      assert (gold_hu_rb_addr == gate_hu_rb_addr);
      assert (gold_hu_rb_wdata == gate_hu_rb_wdata);
      assert (gold_hu_rb_strb == gate_hu_rb_strb);
    end
  end

  // A register write is answered
  always @(*) begin
    cover (gold_apb_pready && apb_pwrite);
  end

endmodule
