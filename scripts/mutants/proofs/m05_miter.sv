// =============================================================================
// m05_miter.sv : direct sequencer against its M05 mutant
// =============================================================================

module m05_miter (
    clk,
    rst_n,
    cmd_start,
    cmd_entry,
    cmd_action,
    cmd_code,
    cmd_flip,
    cmd_word_d,
    cmd_taken,
    staged_value,
    staged_mask,
    meta_priority,
    meta_rule_id,
    meta_version,
    meta_poison,
    meta_state,
    action_data,
    code_lo,
    code_hi,
    ms_hu_gnt,
    ms_hu_rsp_valid,
    ss_hu_ack,
    ss_hu_rvalid,
    as_hu_ack,
    re_hu_ack,
    re_hu_flip_done,
    re_hu_flip_ok
);

  `include "dnb_params.vh"
  `include "dnb_entry_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire cmd_start;
  input wire cmd_entry;
  input wire cmd_action;
  input wire cmd_code;
  input wire cmd_flip;
  input wire [DNB_APB_DW-1:0] cmd_word_d;
  input wire cmd_taken;
  input wire [DNB_KEY_W-1:0] staged_value;
  input wire [DNB_KEY_W-1:0] staged_mask;
  input wire [DNB_PRI_W-1:0] meta_priority;
  input wire [DNB_RID_W-1:0] meta_rule_id;
  input wire meta_version;
  input wire meta_poison;
  input wire [1:0] meta_state;
  input wire [DNB_ACT_W-1:0] action_data;
  input wire [DNB_PORT_W-1:0] code_lo;
  input wire [DNB_PORT_W-1:0] code_hi;
  input wire ms_hu_gnt;
  input wire ms_hu_rsp_valid;
  input wire ss_hu_ack;
  input wire ss_hu_rvalid;
  input wire as_hu_ack;
  input wire re_hu_ack;
  input wire re_hu_flip_done;
  input wire re_hu_flip_ok;

  // ===========================================================================
  // Both copies on shared inputs
  // ===========================================================================

  wire gold_cmd_busy, gate_cmd_busy;
  wire gold_cmd_finished, gate_cmd_finished;
  wire gold_cmd_flip_failed, gate_cmd_flip_failed;
  wire gold_row_loaded, gate_row_loaded;
  wire gold_shadow_loaded, gate_shadow_loaded;
  wire gold_action_loaded, gate_action_loaded;
  wire gold_code_loaded, gate_code_loaded;

  wire gold_hu_ms_req, gate_hu_ms_req;
  wire [DNB_OP_W-1:0] gold_hu_ms_op, gate_hu_ms_op;
  wire [DNB_ENTRY_AW-1:0] gold_hu_ms_row, gate_hu_ms_row;
  wire [DNB_ENTRY_AW-1:0] gold_hu_ms_src_row, gate_hu_ms_src_row;
  wire [DNB_KEY6_W-1:0] gold_hu_ms_value, gate_hu_ms_value;
  wire [DNB_KEY6_W-1:0] gold_hu_ms_mask, gate_hu_ms_mask;
  wire [DNB_PRI_W-1:0] gold_hu_ms_priority, gate_hu_ms_priority;
  wire [DNB_RID_W-1:0] gold_hu_ms_rule_id, gate_hu_ms_rule_id;
  wire gold_hu_ms_version, gate_hu_ms_version;
  wire gold_hu_ms_poison, gate_hu_ms_poison;
  wire [DNB_STATE_W-1:0] gold_hu_ms_state, gate_hu_ms_state;
  wire [DNB_BANKS-1:0] gold_hu_ms_bank_en, gate_hu_ms_bank_en;
  wire gold_hu_ms_pair, gate_hu_ms_pair;

  wire gold_hu_ss_req, gate_hu_ss_req;
  wire gold_hu_ss_we, gate_hu_ss_we;
  wire [DNB_ENTRY_AW-1:0] gold_hu_ss_addr, gate_hu_ss_addr;
  wire [DNB_CONTENT_W-1:0] gold_hu_ss_wdata, gate_hu_ss_wdata;

  wire gold_hu_as_req, gate_hu_as_req;
  wire gold_hu_as_we, gate_hu_as_we;
  wire [DNB_ACT_AW-1:0] gold_hu_as_addr, gate_hu_as_addr;
  wire [DNB_ACT_W-1:0] gold_hu_as_wdata, gate_hu_as_wdata;

  wire gold_hu_re_req, gate_hu_re_req;
  wire gold_hu_re_we, gate_hu_re_we;
  wire gold_hu_re_active, gate_hu_re_active;
  wire gold_hu_re_field, gate_hu_re_field;
  wire gold_hu_re_layer, gate_hu_re_layer;
  wire [DNB_SLOT_AW-1:0] gold_hu_re_slot, gate_hu_re_slot;
  wire [DNB_PORT_W-1:0] gold_hu_re_lo, gate_hu_re_lo;
  wire [DNB_PORT_W-1:0] gold_hu_re_hi, gate_hu_re_hi;
  wire gold_hu_re_valid, gate_hu_re_valid;
  wire gold_hu_re_flip_req, gate_hu_re_flip_req;

  dnb_hu_direct_gold gold (
      .clk            (clk),
      .rst_n          (rst_n),
      .cmd_start      (cmd_start),
      .cmd_entry      (cmd_entry),
      .cmd_action     (cmd_action),
      .cmd_code       (cmd_code),
      .cmd_flip       (cmd_flip),
      .cmd_word_d     (cmd_word_d),
      .cmd_taken      (cmd_taken),
      .cmd_busy       (gold_cmd_busy),
      .cmd_finished   (gold_cmd_finished),
      .cmd_flip_failed(gold_cmd_flip_failed),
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
      .row_loaded     (gold_row_loaded),
      .shadow_loaded  (gold_shadow_loaded),
      .action_loaded  (gold_action_loaded),
      .code_loaded    (gold_code_loaded),
      .hu_ms_req      (gold_hu_ms_req),
      .hu_ms_op       (gold_hu_ms_op),
      .hu_ms_row      (gold_hu_ms_row),
      .hu_ms_src_row  (gold_hu_ms_src_row),
      .hu_ms_value    (gold_hu_ms_value),
      .hu_ms_mask     (gold_hu_ms_mask),
      .hu_ms_priority (gold_hu_ms_priority),
      .hu_ms_rule_id  (gold_hu_ms_rule_id),
      .hu_ms_version  (gold_hu_ms_version),
      .hu_ms_poison   (gold_hu_ms_poison),
      .hu_ms_state    (gold_hu_ms_state),
      .hu_ms_bank_en  (gold_hu_ms_bank_en),
      .hu_ms_pair     (gold_hu_ms_pair),
      .ms_hu_gnt      (ms_hu_gnt),
      .ms_hu_rsp_valid(ms_hu_rsp_valid),
      .hu_ss_req      (gold_hu_ss_req),
      .hu_ss_we       (gold_hu_ss_we),
      .hu_ss_addr     (gold_hu_ss_addr),
      .hu_ss_wdata    (gold_hu_ss_wdata),
      .ss_hu_ack      (ss_hu_ack),
      .ss_hu_rvalid   (ss_hu_rvalid),
      .hu_as_req      (gold_hu_as_req),
      .hu_as_we       (gold_hu_as_we),
      .hu_as_addr     (gold_hu_as_addr),
      .hu_as_wdata    (gold_hu_as_wdata),
      .as_hu_ack      (as_hu_ack),
      .hu_re_req      (gold_hu_re_req),
      .hu_re_we       (gold_hu_re_we),
      .hu_re_active   (gold_hu_re_active),
      .hu_re_field    (gold_hu_re_field),
      .hu_re_layer    (gold_hu_re_layer),
      .hu_re_slot     (gold_hu_re_slot),
      .hu_re_lo       (gold_hu_re_lo),
      .hu_re_hi       (gold_hu_re_hi),
      .hu_re_valid    (gold_hu_re_valid),
      .re_hu_ack      (re_hu_ack),
      .hu_re_flip_req (gold_hu_re_flip_req),
      .re_hu_flip_done(re_hu_flip_done),
      .re_hu_flip_ok  (re_hu_flip_ok)
  );

  dnb_hu_direct_gate gate (
      .clk            (clk),
      .rst_n          (rst_n),
      .cmd_start      (cmd_start),
      .cmd_entry      (cmd_entry),
      .cmd_action     (cmd_action),
      .cmd_code       (cmd_code),
      .cmd_flip       (cmd_flip),
      .cmd_word_d     (cmd_word_d),
      .cmd_taken      (cmd_taken),
      .cmd_busy       (gate_cmd_busy),
      .cmd_finished   (gate_cmd_finished),
      .cmd_flip_failed(gate_cmd_flip_failed),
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
      .row_loaded     (gate_row_loaded),
      .shadow_loaded  (gate_shadow_loaded),
      .action_loaded  (gate_action_loaded),
      .code_loaded    (gate_code_loaded),
      .hu_ms_req      (gate_hu_ms_req),
      .hu_ms_op       (gate_hu_ms_op),
      .hu_ms_row      (gate_hu_ms_row),
      .hu_ms_src_row  (gate_hu_ms_src_row),
      .hu_ms_value    (gate_hu_ms_value),
      .hu_ms_mask     (gate_hu_ms_mask),
      .hu_ms_priority (gate_hu_ms_priority),
      .hu_ms_rule_id  (gate_hu_ms_rule_id),
      .hu_ms_version  (gate_hu_ms_version),
      .hu_ms_poison   (gate_hu_ms_poison),
      .hu_ms_state    (gate_hu_ms_state),
      .hu_ms_bank_en  (gate_hu_ms_bank_en),
      .hu_ms_pair     (gate_hu_ms_pair),
      .ms_hu_gnt      (ms_hu_gnt),
      .ms_hu_rsp_valid(ms_hu_rsp_valid),
      .hu_ss_req      (gate_hu_ss_req),
      .hu_ss_we       (gate_hu_ss_we),
      .hu_ss_addr     (gate_hu_ss_addr),
      .hu_ss_wdata    (gate_hu_ss_wdata),
      .ss_hu_ack      (ss_hu_ack),
      .ss_hu_rvalid   (ss_hu_rvalid),
      .hu_as_req      (gate_hu_as_req),
      .hu_as_we       (gate_hu_as_we),
      .hu_as_addr     (gate_hu_as_addr),
      .hu_as_wdata    (gate_hu_as_wdata),
      .as_hu_ack      (as_hu_ack),
      .hu_re_req      (gate_hu_re_req),
      .hu_re_we       (gate_hu_re_we),
      .hu_re_active   (gate_hu_re_active),
      .hu_re_field    (gate_hu_re_field),
      .hu_re_layer    (gate_hu_re_layer),
      .hu_re_slot     (gate_hu_re_slot),
      .hu_re_lo       (gate_hu_re_lo),
      .hu_re_hi       (gate_hu_re_hi),
      .hu_re_valid    (gate_hu_re_valid),
      .re_hu_ack      (re_hu_ack),
      .hu_re_flip_req (gate_hu_re_flip_req),
      .re_hu_flip_done(re_hu_flip_done),
      .re_hu_flip_ok  (re_hu_flip_ok)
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
  // Command word fields by request
  // ===========================================================================

  wire [DNB_ACT_AW:0] gold_as_word = {gold_hu_as_we, gold_hu_as_addr};
  wire [DNB_ACT_AW:0] gate_as_word = {gate_hu_as_we, gate_hu_as_addr};

  wire [DNB_SLOT_AW+4:0] gold_re_word = {gold_hu_re_we, gold_hu_re_active, gold_hu_re_field,
                                         gold_hu_re_layer, gold_hu_re_valid, gold_hu_re_slot};
  wire [DNB_SLOT_AW+4:0] gate_re_word = {gate_hu_re_we, gate_hu_re_active, gate_hu_re_field,
                                         gate_hu_re_layer, gate_hu_re_valid, gate_hu_re_slot};

  wire word_equal = (gold_hu_ms_row == gate_hu_ms_row) && (gold_hu_ss_addr == gate_hu_ss_addr)
                 && (gold_as_word == gate_as_word) && (gold_re_word == gate_re_word);

  wire gold_any_req = gold_hu_ms_req || gold_hu_ss_req || gold_hu_as_req || gold_hu_re_req
                   || gold_hu_re_flip_req;

  // ===========================================================================
  // Command started since reset
  // ===========================================================================

  reg started;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) started <= 1'b0;
    else if (gold_cmd_busy) started <= 1'b1;
  end

  wire loaded = started || gold_cmd_busy;

  // ===========================================================================
  // Outputs outside the command word
  // ===========================================================================

  always @(*) begin
    assert (gold_cmd_busy == gate_cmd_busy);
    assert (gold_cmd_finished == gate_cmd_finished);
    assert (gold_cmd_flip_failed == gate_cmd_flip_failed);
    assert (gold_row_loaded == gate_row_loaded);
    assert (gold_shadow_loaded == gate_shadow_loaded);
    assert (gold_action_loaded == gate_action_loaded);
    assert (gold_code_loaded == gate_code_loaded);

    assert (gold_hu_ms_req == gate_hu_ms_req);
    assert (gold_hu_ss_req == gate_hu_ss_req);
    assert (gold_hu_as_req == gate_hu_as_req);
    assert (gold_hu_re_req == gate_hu_re_req);
    assert (gold_hu_re_flip_req == gate_hu_re_flip_req);

    assert (gold_hu_ms_op == gate_hu_ms_op);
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
    assert (gold_hu_ss_we == gate_hu_ss_we);
    assert (gold_hu_ss_wdata == gate_hu_ss_wdata);
    assert (gold_hu_as_wdata == gate_hu_as_wdata);
    assert (gold_hu_re_lo == gate_hu_re_lo);
    assert (gold_hu_re_hi == gate_hu_re_hi);
  end

  // ===========================================================================
  // Command word fields while their request is high
  // ===========================================================================

  always @(*) begin
    if (gold_hu_ms_req) assert (gold_hu_ms_row == gate_hu_ms_row);
    if (gold_hu_ss_req) assert (gold_hu_ss_addr == gate_hu_ss_addr);
    if (gold_hu_as_req) assert (gold_as_word == gate_as_word);
    if (gold_hu_re_req) assert (gold_re_word == gate_re_word);
  end

  // ===========================================================================
  // Invariant
  // ===========================================================================

  // The reset words differ only until the first command loads both copies
  // from cmd_word_d, and no request can be high before that.
  always @(*) begin
    if (loaded) assert (word_equal);
    else assert (!gold_any_req);
  end

  // ===========================================================================
  // Reachability
  // ===========================================================================

  // The mutant must be visible on the unqualified fields, and every request
  // must be reachable, so that the proof above is not vacuous.
  always @(*) begin
    cover (!word_equal);
    cover (gold_hu_ms_req);
    cover (gold_hu_ss_req);
    cover (gold_hu_as_req);
    cover (gold_hu_re_req);
    cover (gold_hu_re_flip_req);
  end

endmodule
