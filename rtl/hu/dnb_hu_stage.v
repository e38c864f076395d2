// =============================================================================
// dnb_hu_stage.v : direct access staging registers and commands
// =============================================================================

module dnb_hu_stage (
    clk,
    rst_n,
    apb_pwdata,
    apb_pstrb,
    simple_write,
    sel_value,
    sel_mask,
    sel_entry_meta,
    sel_entry_status,
    sel_action_data,
    sel_action_status,
    sel_code_bounds,
    sel_code_status,
    stage_rdata,
    meta_state,
    cmd_start,
    sel_entry_cmd,
    sel_action_cmd,
    sel_code_cmd,
    sel_phase_ctrl,
    cmd_taken,
    cmd_busy,
    cmd_finished,
    cmd_flip_failed,
    hu_ms_req,
    hu_ms_op,
    hu_ms_row,
    hu_ms_src_row,
    hu_ms_value,
    hu_ms_mask,
    hu_ms_priority,
    hu_ms_rule_id,
    hu_ms_version,
    hu_ms_poison,
    hu_ms_state,
    hu_ms_bank_en,
    hu_ms_pair,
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
    hu_ss_req,
    hu_ss_we,
    hu_ss_addr,
    hu_ss_wdata,
    ss_hu_ack,
    ss_hu_rvalid,
    ss_hu_rdata,
    ss_hu_corrected,
    ss_hu_uncorrectable,
    hu_as_req,
    hu_as_we,
    hu_as_addr,
    hu_as_wdata,
    as_hu_ack,
    as_hu_rdata,
    as_hu_corrected,
    as_hu_uncorrectable,
    hu_re_req,
    hu_re_we,
    hu_re_active,
    hu_re_field,
    hu_re_layer,
    hu_re_slot,
    hu_re_lo,
    hu_re_hi,
    hu_re_valid,
    re_hu_ack,
    re_hu_lo,
    re_hu_hi,
    re_hu_valid,
    re_hu_parity_err,
    hu_re_flip_req,
    re_hu_flip_done,
    re_hu_flip_ok
);

  `include "dnb_params.vh"
  `include "dnb_entry_defs.vh"
  `include "dnb_key_defs.vh"
  `include "dnb_regs.vh"
  `include "dnb_apb_merge.vh"

  localparam STAGE_WORDS = DNB_KEY_W / DNB_APB_DW;

  input wire clk;
  input wire rst_n;

  // Register writes and reads from the address decode
  input wire [DNB_APB_DW-1:0] apb_pwdata;
  input wire [DNB_APB_DW/8-1:0] apb_pstrb;
  input wire simple_write;
  input wire [STAGE_WORDS-1:0] sel_value;
  input wire [STAGE_WORDS-1:0] sel_mask;
  input wire sel_entry_meta;
  input wire sel_entry_status;
  input wire sel_action_data;
  input wire sel_action_status;
  input wire sel_code_bounds;
  input wire sel_code_status;
  output reg [DNB_APB_DW-1:0] stage_rdata;
  output reg [1:0] meta_state;

  // Commands accepted by the register file
  input wire cmd_start;
  input wire sel_entry_cmd;
  input wire sel_action_cmd;
  input wire sel_code_cmd;
  input wire sel_phase_ctrl;
  input wire cmd_taken;
  output wire cmd_busy;
  output wire cmd_finished;
  output wire cmd_flip_failed;

  // Maintenance scheduler requester
  output wire hu_ms_req;
  output wire [DNB_OP_W-1:0] hu_ms_op;
  output wire [DNB_ENTRY_AW-1:0] hu_ms_row;
  output wire [DNB_ENTRY_AW-1:0] hu_ms_src_row;
  output wire [DNB_KEY6_W-1:0] hu_ms_value;
  output wire [DNB_KEY6_W-1:0] hu_ms_mask;
  output wire [DNB_PRI_W-1:0] hu_ms_priority;
  output wire [DNB_RID_W-1:0] hu_ms_rule_id;
  output wire hu_ms_version;
  output wire hu_ms_poison;
  output wire [DNB_STATE_W-1:0] hu_ms_state;
  output wire [DNB_BANKS-1:0] hu_ms_bank_en;
  output wire hu_ms_pair;
  input wire ms_hu_gnt;
  input wire ms_hu_rsp_valid;

  // Array row read
  input wire [DNB_KEY_W-1:0] ta_rd_value;
  input wire [DNB_KEY_W-1:0] ta_rd_mask;
  input wire [DNB_PRI_W-1:0] ta_rd_priority;
  input wire [DNB_RID_W-1:0] ta_rd_rule_id;
  input wire ta_rd_version;
  input wire ta_rd_poison;
  input wire [DNB_STATE_W-1:0] ta_rd_state;
  input wire ta_rd_parity_err;

  // Shadow store port
  output wire hu_ss_req;
  output wire hu_ss_we;
  output wire [DNB_ENTRY_AW-1:0] hu_ss_addr;
  output wire [DNB_CONTENT_W-1:0] hu_ss_wdata;
  input wire ss_hu_ack;
  input wire ss_hu_rvalid;
  input wire [DNB_CONTENT_W-1:0] ss_hu_rdata;
  input wire ss_hu_corrected;
  input wire ss_hu_uncorrectable;

  // Action store port
  output wire hu_as_req;
  output wire hu_as_we;
  output wire [DNB_ACT_AW-1:0] hu_as_addr;
  output wire [DNB_ACT_W-1:0] hu_as_wdata;
  input wire as_hu_ack;
  input wire [DNB_ACT_W-1:0] as_hu_rdata;
  input wire as_hu_corrected;
  input wire as_hu_uncorrectable;

  // Range encoder port
  output wire hu_re_req;
  output wire hu_re_we;
  output wire hu_re_active;
  output wire hu_re_field;
  output wire hu_re_layer;
  output wire [DNB_SLOT_AW-1:0] hu_re_slot;
  output wire [DNB_PORT_W-1:0] hu_re_lo;
  output wire [DNB_PORT_W-1:0] hu_re_hi;
  output wire hu_re_valid;
  input wire re_hu_ack;
  input wire [DNB_PORT_W-1:0] re_hu_lo;
  input wire [DNB_PORT_W-1:0] re_hu_hi;
  input wire re_hu_valid;
  input wire re_hu_parity_err;
  output wire hu_re_flip_req;
  input wire re_hu_flip_done;
  input wire re_hu_flip_ok;

  // ===========================================================================
  // Registers
  // ===========================================================================
  reg [DNB_APB_DW-1:0] entry_value[0:STAGE_WORDS-1];
  reg [DNB_APB_DW-1:0] entry_mask[0:STAGE_WORDS-1];
  reg [DNB_PRI_W-1:0] meta_priority;
  reg [DNB_RID_W-1:0] meta_rule_id;
  reg meta_version;
  reg meta_poison;
  reg estat_parity_err;
  reg estat_ecc_corrected;
  reg estat_ecc_uncorrectable;
  reg [DNB_STATE_W-1:0] estat_state_code;
  reg [DNB_ACT_W-1:0] action_data;
  reg astat_corrected;
  reg astat_uncorrectable;
  reg [DNB_PORT_W-1:0] code_lo;
  reg [DNB_PORT_W-1:0] code_hi;
  reg cstat_valid;
  reg cstat_parity_err;

  wire row_loaded;
  wire shadow_loaded;
  wire action_loaded;
  wire code_loaded;

  wire [DNB_APB_DW-1:0] meta_word = {
    2'b00, meta_state, meta_poison, meta_version, meta_rule_id, meta_priority
  };

  // ===========================================================================
  // Read data
  // ===========================================================================
  integer read_word;
  always @(*) begin
    stage_rdata = {DNB_APB_DW{1'b0}};
    for (read_word = 0; read_word < STAGE_WORDS; read_word = read_word + 1) begin
      if (sel_value[read_word]) stage_rdata = entry_value[read_word];
      if (sel_mask[read_word]) stage_rdata = entry_mask[read_word];
    end
    if (sel_entry_meta) stage_rdata = meta_word;
    if (sel_entry_status) begin
      stage_rdata[DNB_ESTAT_PARITY_ERR]              = estat_parity_err;
      stage_rdata[DNB_ESTAT_ECC_CORRECTED]           = estat_ecc_corrected;
      stage_rdata[DNB_ESTAT_ECC_UNCORRECTABLE]       = estat_ecc_uncorrectable;
      stage_rdata[DNB_ESTAT_STATE_CODE+:DNB_STATE_W] = estat_state_code;
    end
    if (sel_action_data) stage_rdata = action_data;
    if (sel_action_status) begin
      stage_rdata[DNB_ASTAT_CORRECTED]     = astat_corrected;
      stage_rdata[DNB_ASTAT_UNCORRECTABLE] = astat_uncorrectable;
    end
    if (sel_code_bounds) stage_rdata = {code_hi, code_lo};
    if (sel_code_status) begin
      stage_rdata[DNB_CSTAT_VALID]      = cstat_valid;
      stage_rdata[DNB_CSTAT_PARITY_ERR] = cstat_parity_err;
    end
  end

  // ===========================================================================
  // Staging registers
  // ===========================================================================

  wire meta_write = simple_write && sel_entry_meta;
  wire [DNB_APB_DW-1:0] meta_merged = merge_bytes(meta_word, apb_pwdata, apb_pstrb);
  reg [1:0] state_decoded;
  always @(*) begin
    case (ta_rd_state)
      DNB_ST_FREE: state_decoded = DNB_SW_FREE;
      DNB_ST_PENDING: state_decoded = DNB_SW_PENDING;
      DNB_ST_VALID: state_decoded = DNB_SW_VALID;
      default: state_decoded = DNB_SW_ILLEGAL;
    endcase
  end

  integer index;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (index = 0; index < STAGE_WORDS; index = index + 1) begin
        entry_value[index] <= {DNB_APB_DW{1'b0}};
        entry_mask[index]  <= {DNB_APB_DW{1'b0}};
      end
      meta_priority           <= {DNB_PRI_W{1'b0}};
      meta_rule_id            <= {DNB_RID_W{1'b0}};
      meta_version            <= 1'b0;
      meta_poison             <= 1'b0;
      meta_state              <= 2'd0;
      estat_parity_err        <= 1'b0;
      estat_ecc_corrected     <= 1'b0;
      estat_ecc_uncorrectable <= 1'b0;
      estat_state_code        <= {DNB_STATE_W{1'b0}};
      action_data             <= {DNB_ACT_W{1'b0}};
      astat_corrected         <= 1'b0;
      astat_uncorrectable     <= 1'b0;
      code_lo                 <= {DNB_PORT_W{1'b0}};
      code_hi                 <= {DNB_PORT_W{1'b0}};
      cstat_valid             <= 1'b0;
      cstat_parity_err        <= 1'b0;
    end else begin

      // Value and mask
      for (index = 0; index < STAGE_WORDS; index = index + 1) begin
        if (simple_write && sel_value[index]) begin
          entry_value[index] <= merge_bytes(entry_value[index], apb_pwdata, apb_pstrb);
        end
        if (simple_write && sel_mask[index]) begin
          entry_mask[index] <= merge_bytes(entry_mask[index], apb_pwdata, apb_pstrb);
        end
        if (row_loaded) begin
          entry_value[index] <= ta_rd_value[index*DNB_APB_DW+:DNB_APB_DW];
          entry_mask[index]  <= ta_rd_mask[index*DNB_APB_DW+:DNB_APB_DW];
        end
        if (shadow_loaded) begin
          entry_value[index] <= ss_hu_rdata[DNB_CT_VALUE+index*DNB_APB_DW+:DNB_APB_DW];
          entry_mask[index]  <= ss_hu_rdata[DNB_CT_MASK+index*DNB_APB_DW+:DNB_APB_DW];
        end
      end

      // Meta
      if (meta_write) begin
        meta_priority <= meta_merged[DNB_META_PRIORITY+:DNB_PRI_W];
        meta_rule_id  <= meta_merged[DNB_META_RULE_ID+:DNB_RID_W];
        meta_version  <= meta_merged[DNB_META_VERSION];
        meta_poison   <= meta_merged[DNB_META_POISON];
        meta_state    <= meta_merged[DNB_META_STATE+:2];
      end
      if (row_loaded) begin
        meta_priority <= ta_rd_priority;
        meta_rule_id  <= ta_rd_rule_id;
        meta_version  <= ta_rd_version;
        meta_poison   <= ta_rd_poison;
        meta_state    <= state_decoded;
      end
      if (shadow_loaded) begin
        meta_priority <= ss_hu_rdata[DNB_CT_PRIORITY+:DNB_PRI_W];
        meta_rule_id  <= ss_hu_rdata[DNB_CT_RULE_ID+:DNB_RID_W];
        meta_version  <= ss_hu_rdata[DNB_CT_VERSION];
      end

      // Entry read outcome
      if (row_loaded) begin
        estat_parity_err        <= ta_rd_parity_err;
        estat_ecc_corrected     <= 1'b0;
        estat_ecc_uncorrectable <= 1'b0;
        estat_state_code        <= ta_rd_state;
      end
      if (shadow_loaded) begin
        estat_parity_err        <= 1'b0;
        estat_ecc_corrected     <= ss_hu_corrected;
        estat_ecc_uncorrectable <= ss_hu_uncorrectable;
        estat_state_code        <= {DNB_STATE_W{1'b0}};
      end

      // Action word
      if (simple_write && sel_action_data) begin
        action_data <= merge_bytes(action_data, apb_pwdata, apb_pstrb);
      end
      if (action_loaded) begin
        action_data         <= as_hu_rdata;
        astat_corrected     <= as_hu_corrected;
        astat_uncorrectable <= as_hu_uncorrectable;
      end

      // Code table entry
      if (simple_write && sel_code_bounds) begin
        {code_hi, code_lo} <= merge_bytes({code_hi, code_lo}, apb_pwdata, apb_pstrb);
      end
      if (code_loaded) begin
        code_lo          <= re_hu_lo;
        code_hi          <= re_hu_hi;
        cstat_valid      <= re_hu_valid;
        cstat_parity_err <= re_hu_parity_err;
      end
    end
  end

  // ===========================================================================
  // Direct command sequencing
  // ===========================================================================

  wire [DNB_KEY_W-1:0] staged_value;
  wire [DNB_KEY_W-1:0] staged_mask;

  genvar stage_word;

  generate
    for (stage_word = 0; stage_word < STAGE_WORDS; stage_word = stage_word + 1) begin : g_stage
      assign staged_value[stage_word*DNB_APB_DW+:DNB_APB_DW] = entry_value[stage_word];
      assign staged_mask[stage_word*DNB_APB_DW+:DNB_APB_DW]  = entry_mask[stage_word];
    end
  endgenerate

  dnb_hu_direct u_direct (
      .clk            (clk),
      .rst_n          (rst_n),
      .cmd_start      (cmd_start),
      .cmd_entry      (sel_entry_cmd),
      .cmd_action     (sel_action_cmd),
      .cmd_code       (sel_code_cmd),
      .cmd_flip       (sel_phase_ctrl),
      .cmd_word_d     (apb_pwdata),
      .cmd_taken      (cmd_taken),
      .cmd_busy       (cmd_busy),
      .cmd_finished   (cmd_finished),
      .cmd_flip_failed(cmd_flip_failed),
      .staged_value   (staged_value),
      .staged_mask    (staged_mask),
      .meta_priority  (meta_priority),
      .meta_rule_id   (meta_rule_id),
      .meta_version   (meta_version),
      .meta_poison    (meta_poison),
      .meta_state     (meta_state),
      .action_data    (action_data),
      .code_lo        (code_lo),
      .code_hi        (code_hi),
      .row_loaded     (row_loaded),
      .shadow_loaded  (shadow_loaded),
      .action_loaded  (action_loaded),
      .code_loaded    (code_loaded),
      .hu_ms_req      (hu_ms_req),
      .hu_ms_op       (hu_ms_op),
      .hu_ms_row      (hu_ms_row),
      .hu_ms_src_row  (hu_ms_src_row),
      .hu_ms_value    (hu_ms_value),
      .hu_ms_mask     (hu_ms_mask),
      .hu_ms_priority (hu_ms_priority),
      .hu_ms_rule_id  (hu_ms_rule_id),
      .hu_ms_version  (hu_ms_version),
      .hu_ms_poison   (hu_ms_poison),
      .hu_ms_state    (hu_ms_state),
      .hu_ms_bank_en  (hu_ms_bank_en),
      .hu_ms_pair     (hu_ms_pair),
      .ms_hu_gnt      (ms_hu_gnt),
      .ms_hu_rsp_valid(ms_hu_rsp_valid),
      .hu_ss_req      (hu_ss_req),
      .hu_ss_we       (hu_ss_we),
      .hu_ss_addr     (hu_ss_addr),
      .hu_ss_wdata    (hu_ss_wdata),
      .ss_hu_ack      (ss_hu_ack),
      .ss_hu_rvalid   (ss_hu_rvalid),
      .hu_as_req      (hu_as_req),
      .hu_as_we       (hu_as_we),
      .hu_as_addr     (hu_as_addr),
      .hu_as_wdata    (hu_as_wdata),
      .as_hu_ack      (as_hu_ack),
      .hu_re_req      (hu_re_req),
      .hu_re_we       (hu_re_we),
      .hu_re_active   (hu_re_active),
      .hu_re_field    (hu_re_field),
      .hu_re_layer    (hu_re_layer),
      .hu_re_slot     (hu_re_slot),
      .hu_re_lo       (hu_re_lo),
      .hu_re_hi       (hu_re_hi),
      .hu_re_valid    (hu_re_valid),
      .re_hu_ack      (re_hu_ack),
      .hu_re_flip_req (hu_re_flip_req),
      .re_hu_flip_done(re_hu_flip_done),
      .re_hu_flip_ok  (re_hu_flip_ok)
  );

endmodule
