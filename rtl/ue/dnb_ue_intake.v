// =============================================================================
// dnb_ue_intake.v : engine command registers and checks 1 to 10
// =============================================================================

module dnb_ue_intake #(
    parameter KEY_W  = 160,
    parameter PORT_W = 16
) (
    clk,
    rst_n,
    take,
    svc_take,
    hu_ue_cmd,
    rs_ue_op,
    rs_ue_rule_id,
    rs_ue_version,
    rs_ue_phase,
    rs_ue_src,
    rs_ue_dst,
    place_read,
    table_profile,
    pn_base_take,
    pn_base_value,
    pn_base_mask,
    pn_base_priority,
    action_copy,
    as_ue_rdata,
    svc_q,
    svc_version_q,
    phase_q,
    profile_q,
    rule_id_q,
    priority_q,
    action_q,
    value_q,
    mask_q,
    value_seen_q,
    is_insert,
    is_delete,
    is_modify,
    is_place,
    is_retire,
    is_unpin,
    is_settle,
    is_ipv6,
    fill4,
    fill6,
    check_reason,
    src_lo,
    src_hi,
    src_mode,
    src_layer,
    src_code,
    dst_lo,
    dst_hi,
    dst_mode,
    dst_layer,
    dst_code,
    src_coded,
    dst_coded,
    src_encoding,
    dst_encoding,
    code_dst,
    code_entry_ok,
    ue_re_field,
    ue_re_layer,
    ue_re_slot,
    re_ue_lo,
    re_ue_hi,
    re_ue_valid,
    re_ue_parity_err
);

  `include "dnb_params.vh"
  `include "dnb_key_defs.vh"
  `include "dnb_cmd_defs.vh"

  localparam VALUE_W = 2 * KEY_W;

  // ===========================================================================
  // Ports
  // ===========================================================================
  input wire clk;
  input wire rst_n;

  // Accepting edges from the sequence
  input wire take;
  input wire svc_take;

  // Ring record and service operation
  input wire [DNB_CMD_W-1:0] hu_ue_cmd;
  input wire [1:0] rs_ue_op;
  input wire [DNB_RID_W-1:0] rs_ue_rule_id;
  input wire rs_ue_version;
  input wire rs_ue_phase;
  input wire [63:0] rs_ue_src;
  input wire [63:0] rs_ue_dst;

  // Later loads of a PLACE
  input wire place_read;
  input wire [1:0] table_profile;
  input wire pn_base_take;
  input wire [VALUE_W-1:0] pn_base_value;
  input wire [VALUE_W-1:0] pn_base_mask;
  input wire [DNB_PRI_W-1:0] pn_base_priority;
  input wire action_copy;
  input wire [DNB_ACT_W-1:0] as_ue_rdata;

  // Registered command
  output reg svc_q;
  output reg svc_version_q;
  output reg phase_q;
  output reg [1:0] profile_q;
  output reg [DNB_RID_W-1:0] rule_id_q;
  output reg [DNB_PRI_W-1:0] priority_q;
  output reg [DNB_ACT_W-1:0] action_q;
  output reg [VALUE_W-1:0] value_q;
  output reg [VALUE_W-1:0] mask_q;
  output reg value_seen_q;

  // Command kind
  output wire is_insert;
  output wire is_delete;
  output wire is_modify;
  output wire is_place;
  output wire is_retire;
  output wire is_unpin;
  output wire is_settle;
  output wire is_ipv6;

  // Fill bits of both key formats, from the entry assembly
  input wire [VALUE_W-1:0] fill4;
  input wire [VALUE_W-1:0] fill6;

  // Checks 1 to 9
  output wire [7:0] check_reason;

  // Port fields
  output wire [15:0] src_lo;
  output wire [15:0] src_hi;
  output wire [1:0] src_mode;
  output wire src_layer;
  output wire [6:0] src_code;
  output wire [15:0] dst_lo;
  output wire [15:0] dst_hi;
  output wire [1:0] dst_mode;
  output wire dst_layer;
  output wire [6:0] dst_code;
  output wire src_coded;
  output wire dst_coded;
  output wire [DNB_RTF_W-1:0] src_encoding;
  output wire [DNB_RTF_W-1:0] dst_encoding;

  // Check 10 on the active code bank
  input wire code_dst;
  output wire code_entry_ok;
  output wire ue_re_field;
  output wire ue_re_layer;
  output wire [DNB_SLOT_AW-1:0] ue_re_slot;
  input wire [15:0] re_ue_lo;
  input wire [15:0] re_ue_hi;
  input wire re_ue_valid;
  input wire re_ue_parity_err;

  // ===========================================================================
  // Command and service intake
  // ===========================================================================
  reg [1:0] svc_op_q;
  reg [3:0] opcode_q;
  reg [63:0] src_q;
  reg [63:0] dst_q;
  reg rsvd_w0_q;
  reg rsvd_other_q;

  assign is_insert = !svc_q && (opcode_q == DNB_CMD_INSERT);
  assign is_delete = !svc_q && (opcode_q == DNB_CMD_DELETE);
  assign is_modify = !svc_q && (opcode_q == DNB_CMD_MODIFY);
  assign is_place  = svc_q && (svc_op_q == DNB_RS_OP_PLACE);
  assign is_retire = svc_q && (svc_op_q == DNB_RS_OP_RETIRE);
  assign is_unpin  = svc_q && (svc_op_q == DNB_RS_OP_UNPIN);
  assign is_settle = svc_q && (svc_op_q == DNB_RS_OP_SETTLE);
  assign is_ipv6   = (profile_q == DNB_PROF_IPV6);

  wire take_rsvd_w0;
  wire take_rsvd_other;
  wire [VALUE_W-1:0] base_fill = is_ipv6 ? fill6 : (fill4 | {{KEY_W{1'b1}}, {KEY_W{1'b0}}});

  // A PLACE takes the rule's value, mask and priority from its first
  // shadow word, with the bits that the block fills in cleared.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      svc_q         <= 1'b0;
      svc_op_q      <= DNB_RS_OP_PLACE;
      svc_version_q <= 1'b0;
      phase_q       <= 1'b0;
      opcode_q      <= 4'd0;
      profile_q     <= 2'd0;
      rule_id_q     <= {DNB_RID_W{1'b0}};
      priority_q    <= {DNB_PRI_W{1'b0}};
      action_q      <= {DNB_ACT_W{1'b0}};
      src_q         <= 64'd0;
      dst_q         <= 64'd0;
      value_q       <= {VALUE_W{1'b0}};
      mask_q        <= {VALUE_W{1'b0}};
      rsvd_w0_q     <= 1'b0;
      rsvd_other_q  <= 1'b0;
      value_seen_q  <= 1'b0;
    end else if (take) begin
      svc_q        <= 1'b0;
      opcode_q     <= hu_ue_cmd[DNB_CMDF_OPCODE+:4];
      profile_q    <= hu_ue_cmd[DNB_CMDF_PROFILE+:2];
      rule_id_q    <= hu_ue_cmd[DNB_CMDF_RULE_ID+:DNB_RID_W];
      priority_q   <= hu_ue_cmd[DNB_CMDF_PRIORITY+:DNB_PRI_W];
      action_q     <= hu_ue_cmd[DNB_CMDF_ACTION+:DNB_ACT_W];
      src_q        <= hu_ue_cmd[DNB_CMDF_SRC_FIELD+:64];
      dst_q        <= hu_ue_cmd[DNB_CMDF_DST_FIELD+:64];
      value_q      <= hu_ue_cmd[DNB_CMDF_VALUE+:VALUE_W];
      mask_q       <= hu_ue_cmd[DNB_CMDF_MASK+:VALUE_W];
      rsvd_w0_q    <= take_rsvd_w0;
      rsvd_other_q <= take_rsvd_other;
    end else if (svc_take) begin
      svc_q         <= 1'b1;
      svc_op_q      <= rs_ue_op;
      svc_version_q <= rs_ue_version;
      phase_q       <= rs_ue_phase;
      opcode_q      <= DNB_CMD_NOP;
      rule_id_q     <= rs_ue_rule_id;
      src_q         <= rs_ue_src;
      dst_q         <= rs_ue_dst;
      rsvd_w0_q     <= 1'b0;
      rsvd_other_q  <= 1'b0;
      value_seen_q  <= 1'b0;
    end else begin
      if (place_read) begin
        profile_q <= table_profile;
      end
      if (pn_base_take) begin
        value_q      <= pn_base_value & ~base_fill;
        mask_q       <= pn_base_mask & ~base_fill;
        priority_q   <= pn_base_priority;
        value_seen_q <= 1'b1;
      end
      if (action_copy) begin
        action_q <= as_ue_rdata;
      end
    end
  end

  // ===========================================================================
  // Checks 1 to 9
  // ===========================================================================
  dnb_ue_check #(
      .KEY_W (KEY_W),
      .PORT_W(PORT_W)
  ) u_check (
      .fill4            (fill4),
      .fill6            (fill6),
      .record           (hu_ue_cmd),
      .record_rsvd_w0   (take_rsvd_w0),
      .record_rsvd_other(take_rsvd_other),
      .opcode           (opcode_q),
      .profile          (profile_q),
      .src              (src_q),
      .dst              (dst_q),
      .value            (value_q),
      .mask             (mask_q),
      .rsvd_w0          (rsvd_w0_q),
      .rsvd_other       (rsvd_other_q),
      .reason           (check_reason)
  );

  // ===========================================================================
  // Port fields
  // ===========================================================================
  assign src_lo    = src_q[DNB_PF_LO+:16];
  assign src_hi    = src_q[DNB_PF_HI+:16];
  assign src_mode  = src_q[DNB_PF_MODE+:2];
  assign src_layer = src_q[DNB_PF_LAYER];
  assign src_code  = src_q[DNB_PF_CODE+:7];
  assign dst_lo    = dst_q[DNB_PF_LO+:16];
  assign dst_hi    = dst_q[DNB_PF_HI+:16];
  assign dst_mode  = dst_q[DNB_PF_MODE+:2];
  assign dst_layer = dst_q[DNB_PF_LAYER];
  assign dst_code  = dst_q[DNB_PF_CODE+:7];

  assign src_coded = (src_mode == DNB_PM_CODED);
  assign dst_coded = (dst_mode == DNB_PM_CODED);

  // Rule table form
  assign src_encoding = {src_code, src_layer, src_mode};
  assign dst_encoding = {dst_code, dst_layer, dst_mode};

  // ===========================================================================
  // Code table entries, check 10
  // ===========================================================================
  wire [DNB_SLOT_AW-1:0] code_sel = code_dst ? dst_code[DNB_SLOT_AW-1:0] : src_code[DNB_SLOT_AW-1:0];

  assign ue_re_field = code_dst;
  assign ue_re_layer = code_dst ? dst_layer : src_layer;
  assign ue_re_slot  = code_sel - 1'b1;

  assign code_entry_ok = re_ue_valid && !re_ue_parity_err
                       && re_ue_lo == (code_dst ? dst_lo : src_lo)
                       && re_ue_hi == (code_dst ? dst_hi : src_hi);

endmodule
