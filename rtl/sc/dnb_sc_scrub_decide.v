// =============================================================================
// dnb_sc_scrub_decide.v : compare of a row with its shadow word
// =============================================================================

module dnb_sc_scrub_decide (
    // Row as read
    input wire [159:0] row_value,
    input wire [159:0] row_mask,
    input wire [ 15:0] row_priority,
    input wire [  9:0] row_rule_id,
    input wire         row_version,
    input wire         row_poison,
    input wire [  2:0] row_state,
    input wire         row_parity_err,

    // Shadow word as read
    input wire [346:0] shadow_word,
    input wire         shadow_corrected,
    input wire         shadow_uncorrectable,

    // Mirror entry of the row
    input wire [2:0] item_mirror_state,
    input wire       item_mirror_poison,
    input wire       item_mirror_poison_ok,

    // Rule of the shadow word
    input wire       ue_sc_cmd_active,
    input wire [9:0] ue_sc_cmd_rule_id,
    input wire       ue_sc_cmd_version,
    input wire       rs_sc_listed,
    input wire       rs_sc_version,
    input wire       rt_in_use,
    input wire       rt_version,

    // Decision
    output wire [346:0] row_word,
    output wire [  9:0] shadow_rule_id,
    output wire [  2:0] restore_state,
    output wire         restore_poison,
    output wire         decide_poison,
    output wire         decide_content,
    output wire         decide_rule,
    output wire         decide_state,
    output wire         decide_shadow,
    output wire         rule_written,
    output wire         rule_live
);

  // Shared constants, only a few of them used here
  // verilator lint_off UNUSEDPARAM
  `include "dnb_params.vh"
  `include "dnb_entry_defs.vh"
  // verilator lint_on UNUSEDPARAM

  function legal_state;
    input [DNB_STATE_W-1:0] code;
    begin
      legal_state = (code == DNB_ST_FREE) | (code == DNB_ST_PENDING) | (code == DNB_ST_VALID);
    end
  endfunction

  // ===========================================================================
  // Fields
  // ===========================================================================
  wire [DNB_KEY_W-1:0] shadow_value = shadow_word[DNB_CT_VALUE+:DNB_KEY_W];
  wire [DNB_KEY_W-1:0] shadow_mask = shadow_word[DNB_CT_MASK+:DNB_KEY_W];
  wire [DNB_PRI_W-1:0] shadow_priority = shadow_word[DNB_CT_PRIORITY+:DNB_PRI_W];
  wire shadow_version = shadow_word[DNB_CT_VERSION];

  assign shadow_rule_id = shadow_word[DNB_CT_RULE_ID+:DNB_RID_W];
  assign row_word = {row_version, row_rule_id, row_priority, row_mask, row_value};

  // ===========================================================================
  // State and poison to restore
  // ===========================================================================
  // The mirror entry is used unless it is illegal, then the row's own code
  wire mirror_legal = legal_state(item_mirror_state);
  wire row_state_legal = legal_state(row_state);
  wire state_unknown = ~mirror_legal & ~row_state_legal;

  assign restore_state = mirror_legal    ? item_mirror_state
                       : row_state_legal ? row_state
                       :                   DNB_ST_VALID;
  assign restore_poison = item_mirror_poison_ok ? item_mirror_poison : row_poison;

  wire restore_live = (restore_state == DNB_ST_PENDING) | (restore_state == DNB_ST_VALID);

  // ===========================================================================
  // Differences
  // ===========================================================================
  wire tag_differs = (row_rule_id != shadow_rule_id) | (row_version != shadow_version);
  wire content_differs = (row_value != shadow_value) | (row_mask != shadow_mask)
                       | (row_priority != shadow_priority) | tag_differs;
  wire poison_differs = row_poison != restore_poison;

  // A bad shadow word is rebuilt from a row with good parity. A live row
  // with bad parity as well can only be poisoned.
  assign decide_poison = (shadow_uncorrectable & row_parity_err & restore_live) | state_unknown;
  assign decide_content = row_parity_err | poison_differs
                        | (restore_live & ~shadow_uncorrectable & content_differs);
  assign decide_rule = restore_live & ~shadow_uncorrectable & ~row_parity_err & tag_differs
                     & ~decide_poison;
  assign decide_state = row_state != restore_state;
  assign decide_shadow = shadow_uncorrectable | shadow_corrected;

  // ===========================================================================
  // Rule of a differing tag
  // ===========================================================================
  // A tag that differs keeps its state only for a live rule, for the rule
  // version that the engine is writing, or for the new version of a rule
  // listed by a re-encode. The last two are not live in the rule table yet.
  wire rule_command = ue_sc_cmd_active & (ue_sc_cmd_rule_id == shadow_rule_id)
                    & (ue_sc_cmd_version == shadow_version);
  wire rule_listed = rs_sc_listed & (rs_sc_version == shadow_version);

  assign rule_written = rule_command | rule_listed;
  assign rule_live = rt_in_use & (rt_version == shadow_version);

endmodule
