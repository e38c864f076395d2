// =============================================================================
// dnb_rs_check.v : re-encode record, table slot and list checks
// =============================================================================

module dnb_rs_check (
    hu_ue_cmd,
    rs_cmd_reason,
    rs_slot_valid,
    rs_slot_first,
    rs_slot_lo,
    rs_slot_hi,
    rs_slot_prev_hi,
    rs_slot_bad,
    rs_entry,
    rs_entry_profile,
    rs_entry_rsvd,
    rs_field_reason
);

  // Shared constants, only a few of them used here
  // verilator lint_off UNUSEDPARAM
  `include "dnb_params.vh"
  `include "dnb_key_defs.vh"
  `include "dnb_cmd_defs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam [DNB_CODE_W-1:0] CODE_MAX = DNB_SLOTS;
  localparam [DNB_RE_LIST_LEN_W-1:0] LIST_MAX = 1 << DNB_RID_W;
  localparam TAIL = 3 * 64;

  // ===========================================================================
  // Ports
  // ===========================================================================

  // Command record
  // Only the first three words hold fields, the rest must be zero
  input wire [DNB_CMD_W-1:0] hu_ue_cmd;
  output reg [7:0] rs_cmd_reason;

  // Table slot against the previous valid slot of its layer
  input wire rs_slot_valid;
  input wire rs_slot_first;
  input wire [DNB_PORT_W-1:0] rs_slot_lo;
  input wire [DNB_PORT_W-1:0] rs_slot_hi;
  input wire [DNB_PORT_W-1:0] rs_slot_prev_hi;
  output wire rs_slot_bad;

  // List entry
  input wire [DNB_RE_ENTRY_W-1:0] rs_entry;
  input wire [DNB_PROF_W-1:0] rs_entry_profile;
  output wire rs_entry_rsvd;
  output wire [7:0] rs_field_reason;

  // ===========================================================================
  // Check 1, record
  // ===========================================================================
  wire [63:0] cmd_w0 = hu_ue_cmd[0+:64];
  wire [63:0] cmd_w1 = hu_ue_cmd[64+:64];
  wire [63:0] cmd_w2 = hu_ue_cmd[128+:64];
  wire cmd_rsvd;
  reg cmd_size;

  assign cmd_rsvd = |(cmd_w0 & DNB_RE_W0_RSVD) | |(cmd_w1 & DNB_RE_W1_RSVD)
                  | |(cmd_w2 & DNB_RE_W2_RSVD) | |hu_ue_cmd[DNB_CMD_W-1:TAIL];

  integer layer;
  always @(*) begin
    cmd_size = hu_ue_cmd[DNB_CMDF_RE_LIST_LEN+:DNB_RE_LIST_LEN_W] > LIST_MAX;
    for (layer = 0; layer < DNB_RE_TABLES; layer = layer + 1) begin
      cmd_size = cmd_size | (hu_ue_cmd[DNB_CMDF_RE_COUNT+8*layer+:DNB_RE_COUNT_W] > CODE_MAX);
    end
  end

  always @(*) begin
    if (cmd_rsvd) begin
      rs_cmd_reason = DNB_CR_RESERVED;
    end else if (cmd_size) begin
      rs_cmd_reason = DNB_CR_SIZE;
    end else begin
      rs_cmd_reason = DNB_CR_NONE;
    end
  end

  // ===========================================================================
  // Check 2, slot order
  // ===========================================================================
  // Valid slots are the first COUNT slots of a layer, so the previous slot of
  // a valid slot is always valid.
  assign rs_slot_bad = rs_slot_valid & ((rs_slot_lo > rs_slot_hi) |
                                        (~rs_slot_first & ~(rs_slot_lo > rs_slot_prev_hi)));

  // ===========================================================================
  // Checks 3, 7 and 8, list entry
  // ===========================================================================
  wire [63:0] entry_e0 = rs_entry[0+:64];
  wire [63:0] entry_src = rs_entry[DNB_REL_SRC+:64];
  wire [63:0] entry_dst = rs_entry[DNB_REL_DST+:64];
  wire [63:0] entry_e3 = rs_entry[DNB_REL_DST+64+:64];

  assign rs_entry_rsvd = |(entry_e0 & DNB_REL_E0_RSVD) | |(entry_src & DNB_PF_RSVD)
                       | |(entry_dst & DNB_PF_RSVD) | |entry_e3;

  dnb_ue_fields u_fields (
      .src    (entry_src),
      .dst    (entry_dst),
      .is_ipv6(rs_entry_profile == DNB_PROF_IPV6),
      .reason (rs_field_reason)
  );

endmodule
