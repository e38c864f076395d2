// =============================================================================
// dnb_ue_check.v : rule command checks 1 to 9
// =============================================================================

module dnb_ue_check #(
    parameter KEY_W  = 160,
    parameter PORT_W = 16
) (
    fill4,
    fill6,
    record,
    record_rsvd_w0,
    record_rsvd_other,
    opcode,
    profile,
    src,
    dst,
    value,
    mask,
    rsvd_w0,
    rsvd_other,
    reason
);

  `include "dnb_params.vh"
  `include "dnb_key_defs.vh"
  `include "dnb_cmd_defs.vh"

  localparam VALUE_W = 2 * KEY_W;

  // ===========================================================================
  // Ports
  // ===========================================================================
  input wire [VALUE_W-1:0] fill4;
  input wire [VALUE_W-1:0] fill6;

  // Reserved bits of the record as it is taken
  input wire [DNB_CMD_W-1:0] record;
  output wire record_rsvd_w0;
  output wire record_rsvd_other;

  // Registered record
  input wire [3:0] opcode;
  input wire [1:0] profile;
  input wire [63:0] src;
  input wire [63:0] dst;
  input wire [VALUE_W-1:0] value;
  input wire [VALUE_W-1:0] mask;
  input wire rsvd_w0;
  input wire rsvd_other;
  output reg [7:0] reason;

  // ===========================================================================
  // Reserved bits, reduced on the accepting edge
  // ===========================================================================
  wire [1:0] record_profile = record[DNB_CMDF_PROFILE+:2];
  wire [63:0] record_src = record[DNB_CMDF_SRC_FIELD+:64];
  wire [63:0] record_dst = record[DNB_CMDF_DST_FIELD+:64];
  wire [VALUE_W-1:0] record_value = record[DNB_CMDF_VALUE+:VALUE_W];
  wire [VALUE_W-1:0] record_mask = record[DNB_CMDF_MASK+:VALUE_W];

  // Fill bits of the profile, and for IPv4 and egress the upper half
  wire [VALUE_W-1:0] rsvd4 = fill4 | {{KEY_W{1'b1}}, {KEY_W{1'b0}}};
  wire [VALUE_W-1:0] rsvd_fields = (record_profile == DNB_PROF_IPV6) ? fill6 : rsvd4;

  // Record bits outside every field, and port bounds wider than the port
  wire [DNB_CMD_W-1:0] tail_mask;
  wire [63:0] bound_rsvd;

  genvar record_bit;
  generate
    for (record_bit = 0; record_bit < DNB_CMD_W; record_bit = record_bit + 1) begin : g_tail
      localparam N = record_bit;
      assign tail_mask[N] = (N >= DNB_CMDF_RSVD_TAIL)
          || (N >= DNB_CMDF_VALUE + VALUE_W && N < DNB_CMDF_MASK)
          || (N >= DNB_CMDF_MASK + VALUE_W && N < DNB_CMDF_RSVD_TAIL);
    end

    if (PORT_W < 16) begin : g_short_port
      localparam SPARE = 16 - PORT_W;
      assign bound_rsvd = {{(64 - 4 * SPARE) {1'b0}},
                           record_dst[DNB_PF_HI+PORT_W+:SPARE], record_dst[DNB_PF_LO+PORT_W+:SPARE],
                           record_src[DNB_PF_HI+PORT_W+:SPARE], record_src[DNB_PF_LO+PORT_W+:SPARE]};
    end else begin : g_full_port
      assign bound_rsvd = 64'd0;
    end
  endgenerate

  assign record_rsvd_w0 = |(record[63:0] & DNB_CMD_W0_RSVD);
  assign record_rsvd_other = |record[DNB_CMDF_ACTION+32+:32]
                           | |(record_src & DNB_PF_RSVD) | |(record_dst & DNB_PF_RSVD)
                           | |(record & tail_mask) | |bound_rsvd
                           | |(record_value & rsvd_fields) | |(record_mask & rsvd_fields);

  // ===========================================================================
  // Field checks in the order of the check table
  // ===========================================================================
  wire is_insert = (opcode == DNB_CMD_INSERT);
  wire is_delete = (opcode == DNB_CMD_DELETE);
  wire is_modify = (opcode == DNB_CMD_MODIFY);
  wire is_ipv6 = (profile == DNB_PROF_IPV6);

  wire [7:0] field_reason;

  dnb_ue_fields u_fields (
      .src    (src),
      .dst    (dst),
      .is_ipv6(is_ipv6),
      .reason (field_reason)
  );

  wire bad_value_mask = |(value & mask);

  always @(*) begin
    if (!is_insert && !is_delete && !is_modify) begin
      reason = DNB_CR_OPCODE;
    end else if (rsvd_w0) begin
      reason = DNB_CR_RESERVED;
    end else if (is_delete) begin
      reason = DNB_CR_NONE;
    end else if (profile == 2'd3) begin
      reason = DNB_CR_PROFILE;
    end else if (rsvd_other) begin
      reason = DNB_CR_RESERVED;
    end else if (field_reason != DNB_CR_NONE) begin
      reason = field_reason;
    end else if (bad_value_mask) begin
      reason = DNB_CR_VALUE_MASK;
    end else begin
      reason = DNB_CR_NONE;
    end
  end

endmodule
