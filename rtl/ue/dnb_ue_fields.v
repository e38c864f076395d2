// =============================================================================
// dnb_ue_fields.v : port field checks of a rule
// =============================================================================

module dnb_ue_fields (
    src,
    dst,
    is_ipv6,
    reason
);

  `include "dnb_params.vh"
  `include "dnb_cmd_defs.vh"

  localparam [6:0] CODE_MAX = DNB_SLOTS;

  // ===========================================================================
  // Ports
  // ===========================================================================
  input wire [63:0] src;
  input wire [63:0] dst;
  input wire is_ipv6;
  output reg [7:0] reason;

  // ===========================================================================
  // Field decode
  // ===========================================================================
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

  // ===========================================================================
  // Checks in the order of the check table
  // ===========================================================================
  wire bad_mode = (src_mode == DNB_PM_BAD) || (dst_mode == DNB_PM_BAD);
  wire bad_order = (src_bounded && src_lo > src_hi) || (dst_bounded && dst_lo > dst_hi);
  wire bad_layer = is_ipv6 && ((src_coded && src_layer) || (dst_coded && dst_layer));
  wire bad_code = (src_coded && (src_code == 7'd0 || src_code > CODE_MAX))
                || (dst_coded && (dst_code == 7'd0 || dst_code > CODE_MAX));

  always @(*) begin
    if (bad_mode) begin
      reason = DNB_CR_FIELD_MODE;
    end else if (bad_order) begin
      reason = DNB_CR_RANGE_ORDER;
    end else if (bad_layer) begin
      reason = DNB_CR_LAYER;
    end else if (bad_code) begin
      reason = DNB_CR_CODE;
    end else begin
      reason = DNB_CR_NONE;
    end
  end

endmodule
