// =============================================================================
// dnb_ue_entry.v : entry value and mask of one prefix pair
// =============================================================================

module dnb_ue_entry #(
    parameter KEY_W        = 160,
    parameter PORT_W       = 16,
    parameter K4_SRC_PORT  = 65,
    parameter K4_DST_PORT  = 81,
    parameter K4_SRC_CODE0 = 105,
    parameter K4_SRC_CODE1 = 112,
    parameter K4_DST_CODE0 = 119,
    parameter K4_DST_CODE1 = 126,
    parameter K6_SRC_PORT  = 257,
    parameter K6_DST_PORT  = 273,
    parameter K6_SRC_CODE0 = 297,
    parameter K6_DST_CODE0 = 304
) (
    ipv6,
    value,
    mask,
    src_mode,
    src_layer,
    src_code,
    dst_mode,
    dst_layer,
    dst_code,
    pfx_src_value,
    pfx_src_mask,
    pfx_dst_value,
    pfx_dst_mask,
    phase_pin,
    phase_value,
    fill4,
    fill6,
    entry_value,
    entry_mask
);

  `include "dnb_params.vh"
  `include "dnb_cmd_defs.vh"

  localparam VALUE_W = 2 * KEY_W;

  // ===========================================================================
  // Ports
  // ===========================================================================
  input wire ipv6;
  input wire [VALUE_W-1:0] value;
  input wire [VALUE_W-1:0] mask;
  input wire [1:0] src_mode;
  input wire src_layer;
  input wire [DNB_CODE_W-1:0] src_code;
  input wire [1:0] dst_mode;
  input wire dst_layer;
  input wire [DNB_CODE_W-1:0] dst_code;
  input wire [PORT_W-1:0] pfx_src_value;
  input wire [PORT_W-1:0] pfx_src_mask;
  input wire [PORT_W-1:0] pfx_dst_value;
  input wire [PORT_W-1:0] pfx_dst_mask;
  input wire phase_pin;
  input wire phase_value;
  output wire [VALUE_W-1:0] fill4;
  output wire [VALUE_W-1:0] fill6;
  output reg [VALUE_W-1:0] entry_value;
  output reg [VALUE_W-1:0] entry_mask;

  // ===========================================================================
  // Bits that the block fills in
  // ===========================================================================
  // Phase, ports and codes of each key format. The host leaves them zero in
  // VALUE and MASK, and an entry takes them from its prefix pair and codes.
  genvar bit_index;
  generate
    for (bit_index = 0; bit_index < VALUE_W; bit_index = bit_index + 1) begin : g_fill
      localparam I = bit_index;
      assign fill4[I] = (I < KEY_W) && ((I == 0)
          || (I >= K4_SRC_PORT && I < K4_SRC_PORT + PORT_W)
          || (I >= K4_DST_PORT && I < K4_DST_PORT + PORT_W)
          || (I >= K4_SRC_CODE0 && I < K4_SRC_CODE0 + DNB_CODE_W)
          || (I >= K4_SRC_CODE1 && I < K4_SRC_CODE1 + DNB_CODE_W)
          || (I >= K4_DST_CODE0 && I < K4_DST_CODE0 + DNB_CODE_W)
          || (I >= K4_DST_CODE1 && I < K4_DST_CODE1 + DNB_CODE_W));
      assign fill6[I] = (I == 0)
          || (I >= K6_SRC_PORT && I < K6_SRC_PORT + PORT_W)
          || (I >= K6_DST_PORT && I < K6_DST_PORT + PORT_W)
          || (I >= K6_SRC_CODE0 && I < K6_SRC_CODE0 + DNB_CODE_W)
          || (I >= K6_DST_CODE0 && I < K6_DST_CODE0 + DNB_CODE_W);
    end
  endgenerate

  // ===========================================================================
  // Assembly
  // ===========================================================================
  always @(*) begin
    entry_value = value;
    entry_mask  = mask | (ipv6 ? fill6 : fill4);
    if (ipv6) begin
      if (src_mode == DNB_PM_RANGE) begin
        entry_value[K6_SRC_PORT+:PORT_W] = pfx_src_value;
        entry_mask[K6_SRC_PORT+:PORT_W]  = pfx_src_mask;
      end
      if (dst_mode == DNB_PM_RANGE) begin
        entry_value[K6_DST_PORT+:PORT_W] = pfx_dst_value;
        entry_mask[K6_DST_PORT+:PORT_W]  = pfx_dst_mask;
      end
      if (src_mode == DNB_PM_CODED) begin
        entry_value[K6_SRC_CODE0+:DNB_CODE_W] = src_code;
        entry_mask[K6_SRC_CODE0+:DNB_CODE_W]  = {DNB_CODE_W{1'b0}};
      end
      if (dst_mode == DNB_PM_CODED) begin
        entry_value[K6_DST_CODE0+:DNB_CODE_W] = dst_code;
        entry_mask[K6_DST_CODE0+:DNB_CODE_W]  = {DNB_CODE_W{1'b0}};
      end
    end else begin
      if (src_mode == DNB_PM_RANGE) begin
        entry_value[K4_SRC_PORT+:PORT_W] = pfx_src_value;
        entry_mask[K4_SRC_PORT+:PORT_W]  = pfx_src_mask;
      end
      if (dst_mode == DNB_PM_RANGE) begin
        entry_value[K4_DST_PORT+:PORT_W] = pfx_dst_value;
        entry_mask[K4_DST_PORT+:PORT_W]  = pfx_dst_mask;
      end
      if (src_mode == DNB_PM_CODED && !src_layer) begin
        entry_value[K4_SRC_CODE0+:DNB_CODE_W] = src_code;
        entry_mask[K4_SRC_CODE0+:DNB_CODE_W]  = {DNB_CODE_W{1'b0}};
      end
      if (src_mode == DNB_PM_CODED && src_layer) begin
        entry_value[K4_SRC_CODE1+:DNB_CODE_W] = src_code;
        entry_mask[K4_SRC_CODE1+:DNB_CODE_W]  = {DNB_CODE_W{1'b0}};
      end
      if (dst_mode == DNB_PM_CODED && !dst_layer) begin
        entry_value[K4_DST_CODE0+:DNB_CODE_W] = dst_code;
        entry_mask[K4_DST_CODE0+:DNB_CODE_W]  = {DNB_CODE_W{1'b0}};
      end
      if (dst_mode == DNB_PM_CODED && dst_layer) begin
        entry_value[K4_DST_CODE1+:DNB_CODE_W] = dst_code;
        entry_mask[K4_DST_CODE1+:DNB_CODE_W]  = {DNB_CODE_W{1'b0}};
      end
      entry_mask[VALUE_W-1:KEY_W] = {KEY_W{1'b0}};
    end

    // A re-encoded entry matches in one phase only
    if (phase_pin) begin
      entry_value[0] = phase_value;
      entry_mask[0]  = 1'b0;
    end
    entry_value = entry_value & ~entry_mask;
  end

endmodule
