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
  localparam [6:0] CODE_MAX = DNB_SLOTS;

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

  wire [15:0] src_lo = src[DNB_PF_LO+:16];
  wire [15:0] src_hi = src[DNB_PF_HI+:16];
  wire [1:0] src_mode = src[DNB_PF_MODE+:2];
  wire src_layer = src[DNB_PF_LAYER];
  wire [6:0] src_code = src[DNB_PF_CODE+:7];
  wire [15:0] dst_lo = dst[DNB_PF_LO+:16];
  wire [15:0] dst_hi = dst[DNB_PF_HI+:16];
  wire [1:0] dst_mode = dst[DNB_PF_MODE+:2];
  wire dst_layer = dst[DNB_PF_LAYER];
  wire [6:0] dst_code = dst[DNB_PF_CODE+:7];

  wire src_coded = (src_mode == DNB_PM_CODED);
  wire dst_coded = (dst_mode == DNB_PM_CODED);
  wire src_bounded = (src_mode == DNB_PM_RANGE) || src_coded;
  wire dst_bounded = (dst_mode == DNB_PM_RANGE) || dst_coded;

  wire bad_mode = (src_mode == DNB_PM_BAD) || (dst_mode == DNB_PM_BAD);
  wire bad_order = (src_bounded && src_lo > src_hi) || (dst_bounded && dst_lo > dst_hi);
  wire bad_layer = is_ipv6 && ((src_coded && src_layer) || (dst_coded && dst_layer));
  wire bad_code = (src_coded && (src_code == 7'd0 || src_code > CODE_MAX))
                || (dst_coded && (dst_code == 7'd0 || dst_code > CODE_MAX));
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
    end else if (bad_mode) begin
      reason = DNB_CR_FIELD_MODE;
    end else if (bad_order) begin
      reason = DNB_CR_RANGE_ORDER;
    end else if (bad_layer) begin
      reason = DNB_CR_LAYER;
    end else if (bad_code) begin
      reason = DNB_CR_CODE;
    end else if (bad_value_mask) begin
      reason = DNB_CR_VALUE_MASK;
    end else begin
      reason = DNB_CR_NONE;
    end
  end

endmodule
