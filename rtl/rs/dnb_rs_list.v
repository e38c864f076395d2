// =============================================================================
// dnb_rs_list.v : re-encode buffer record, list entry and sums
// =============================================================================

module dnb_rs_list (
    clk,
    rst_n,
    hu_ue_cmd,
    rs_cmd_take,
    rs_cmd_reason,
    rs_record_load,
    hu_rs_rd_data,
    rs_record,
    rs_slot_index,
    rs_slot_step,
    rs_slot_bad,
    rs_entry_sel,
    rs_entry_rule,
    rs_entry_src,
    rs_entry_dst,
    rs_entry_rsvd,
    rs_entry_src_coded,
    rs_entry_dst_coded,
    rs_field_reason,
    rs_word_load,
    rt_ue_rdata,
    rt_ue_uncorrectable,
    rs_word_uncorrectable,
    rs_word_in_use,
    rs_word_version,
    rs_word_src_coded,
    rs_word_dst_coded,
    rs_loading,
    rs_sweeping,
    rs_field_sel,
    rs_bank_sel,
    rs_active_load,
    rs_re_active,
    rs_re_field,
    rs_re_layer,
    rs_re_slot,
    rs_re_lo,
    rs_re_hi,
    rs_re_valid,
    re_hu_lo,
    re_hu_hi,
    re_hu_valid,
    rs_code_match,
    rs_code_same,
    rs_more_fields,
    rs_count_start,
    rs_count_valid,
    rs_sum_add,
    ue_rs_free_ipv4,
    ue_rs_free_ipv6,
    ue_rs_free_egress,
    rs_over_free,
    rs_crc_first,
    rs_crc_second,
    rs_list_same
);

  // Shared constants, only a few of them used here
  // verilator lint_off UNUSEDPARAM
  `include "dnb_params.vh"
  `include "dnb_key_defs.vh"
  `include "dnb_cmd_defs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam CNT_W = 10;
  localparam SUM_W = 20;
  localparam FREE_W = 11;
  localparam SLOT_IN_RECORD_W = 5;
  localparam [31:0] CRC_POLY = 32'hEDB8_8320;
  localparam CRC_IN_W = 32 + DNB_RE_ENTRY_W;

  // ===========================================================================
  // Ports
  // ===========================================================================
  input wire clk;
  input wire rst_n;

  // Command record
  input wire [DNB_CMD_W-1:0] hu_ue_cmd;
  input wire rs_cmd_take;
  output wire [7:0] rs_cmd_reason;

  // Buffer record and the table slot in work
  input wire rs_record_load;
  input wire [DNB_CMD_W-1:0] hu_rs_rd_data;
  input wire [2:0] rs_record;
  input wire [SLOT_IN_RECORD_W-1:0] rs_slot_index;
  input wire rs_slot_step;
  output wire rs_slot_bad;

  // List entry in work
  input wire [1:0] rs_entry_sel;
  output wire [DNB_RID_W-1:0] rs_entry_rule;
  output wire [63:0] rs_entry_src;
  output wire [63:0] rs_entry_dst;
  output wire rs_entry_rsvd;
  output wire rs_entry_src_coded;
  output wire rs_entry_dst_coded;
  output wire [7:0] rs_field_reason;

  // Rule table word of the rule in work
  input wire rs_word_load;
  // Only the live fields are read
  // verilator lint_off UNUSEDSIGNAL
  input wire [DNB_RT_DATA_W-1:0] rt_ue_rdata;
  // verilator lint_on UNUSEDSIGNAL
  input wire rt_ue_uncorrectable;
  output reg rs_word_uncorrectable;
  output reg rs_word_in_use;
  output reg rs_word_version;
  output wire rs_word_src_coded;
  output wire rs_word_dst_coded;

  // Code table port and the compares of its read data
  input wire rs_loading;
  input wire rs_sweeping;
  input wire rs_field_sel;
  input wire rs_bank_sel;
  input wire rs_active_load;
  output wire rs_re_active;
  output wire rs_re_field;
  output wire rs_re_layer;
  output wire [DNB_SLOT_AW-1:0] rs_re_slot;
  output wire [DNB_PORT_W-1:0] rs_re_lo;
  output wire [DNB_PORT_W-1:0] rs_re_hi;
  output wire rs_re_valid;
  input wire [DNB_PORT_W-1:0] re_hu_lo;
  input wire [DNB_PORT_W-1:0] re_hu_hi;
  input wire re_hu_valid;
  output wire rs_code_match;
  output wire rs_code_same;
  output wire rs_more_fields;

  // New entries per profile against the free rows
  input wire rs_count_start;
  output wire rs_count_valid;
  input wire rs_sum_add;
  input wire [FREE_W-1:0] ue_rs_free_ipv4;
  input wire [FREE_W-1:0] ue_rs_free_ipv6;
  input wire [FREE_W-1:0] ue_rs_free_egress;
  output wire rs_over_free;

  // List CRC of the checks and of the placement
  input wire rs_crc_first;
  input wire rs_crc_second;
  output wire rs_list_same;

  // ===========================================================================
  // Registers
  // ===========================================================================
  reg [4*DNB_RE_COUNT_W-1:0] layer_counts;
  reg [DNB_CMD_W-1:0] record_data;
  reg [DNB_PORT_W-1:0] prev_hi;
  reg [DNB_PROF_W-1:0] word_profile;
  reg [DNB_RTF_W-1:0] word_src;
  reg [DNB_RTF_W-1:0] word_dst;
  reg active_valid;
  reg [DNB_PORT_W-1:0] active_lo;
  reg [DNB_PORT_W-1:0] active_hi;
  reg [SUM_W-1:0] sum_ipv4;
  reg [SUM_W-1:0] sum_ipv6;
  reg [SUM_W-1:0] sum_egress;
  reg [31:0] crc_first;
  reg [31:0] crc_second;

  // ===========================================================================
  // Record checks and the list entry in work
  // ===========================================================================
  wire [4*DNB_RE_COUNT_W-1:0] cmd_counts = {
    hu_ue_cmd[DNB_CMDF_RE_COUNT+24+:DNB_RE_COUNT_W],
    hu_ue_cmd[DNB_CMDF_RE_COUNT+16+:DNB_RE_COUNT_W],
    hu_ue_cmd[DNB_CMDF_RE_COUNT+8+:DNB_RE_COUNT_W],
    hu_ue_cmd[DNB_CMDF_RE_COUNT+:DNB_RE_COUNT_W]
  };
  wire [DNB_RE_ENTRY_W-1:0] entry = record_data[rs_entry_sel*DNB_RE_ENTRY_W+:DNB_RE_ENTRY_W];
  wire [63:0] entry_src = entry[DNB_REL_SRC+:64];
  wire [63:0] entry_dst = entry[DNB_REL_DST+:64];

  assign rs_entry_rule = entry[DNB_REL_RULE_ID+:DNB_RID_W];
  assign rs_entry_src  = entry_src;
  assign rs_entry_dst  = entry_dst;

  // Table slot in work
  wire [1:0] slot_table = rs_record[2:1];
  wire [DNB_SLOT_AW-1:0] slot_number = {rs_record[0], rs_slot_index};
  wire [DNB_RE_COUNT_W-1:0] slot_count = layer_counts[slot_table*DNB_RE_COUNT_W+:DNB_RE_COUNT_W];
  wire slot_valid = {1'b0, slot_number} < slot_count;
  wire [DNB_RE_SLOT_BITS-1:0] slot_word = record_data[rs_slot_index*DNB_RE_SLOT_BITS+:DNB_RE_SLOT_BITS];
  wire [DNB_PORT_W-1:0] slot_lo = slot_valid ? slot_word[0+:DNB_PORT_W] : {DNB_PORT_W{1'b0}};
  wire [DNB_PORT_W-1:0] slot_hi = slot_valid ? slot_word[DNB_PORT_W+:DNB_PORT_W] : {DNB_PORT_W{1'b0}};

  dnb_rs_check u_check (
      .hu_ue_cmd       (hu_ue_cmd),
      .rs_cmd_reason   (rs_cmd_reason),
      .rs_slot_valid   (slot_valid),
      .rs_slot_first   (slot_number == {DNB_SLOT_AW{1'b0}}),
      .rs_slot_lo      (slot_lo),
      .rs_slot_hi      (slot_hi),
      .rs_slot_prev_hi (prev_hi),
      .rs_slot_bad     (rs_slot_bad),
      .rs_entry        (entry),
      .rs_entry_profile(word_profile),
      .rs_entry_rsvd   (rs_entry_rsvd),
      .rs_field_reason (rs_field_reason)
  );

  // Port fields of the entry, and of the rule table word in the sweep. Codes
  // run from 1 to 64, so a code's slot is its low six bits less one.
  wire src_coded = entry_src[DNB_PF_MODE+:2] == DNB_PM_CODED;
  wire dst_coded = entry_dst[DNB_PF_MODE+:2] == DNB_PM_CODED;
  wire [63:0] entry_field = rs_field_sel ? entry_dst : entry_src;
  wire [DNB_SLOT_AW-1:0] entry_slot = entry_field[DNB_PF_CODE+:DNB_SLOT_AW] - 1'b1;

  wire word_src_coded = word_src[DNB_RTF_MODE+:2] == DNB_PM_CODED;
  wire word_dst_coded = word_dst[DNB_RTF_MODE+:2] == DNB_PM_CODED;
  wire [DNB_RTF_W-1:0] word_field = rs_field_sel ? word_dst : word_src;
  wire [DNB_SLOT_AW-1:0] word_slot = word_field[DNB_RTF_CODE+:DNB_SLOT_AW] - 1'b1;

  assign rs_entry_src_coded = src_coded;
  assign rs_entry_dst_coded = dst_coded;
  assign rs_word_src_coded  = word_src_coded;
  assign rs_word_dst_coded  = word_dst_coded;

  // ===========================================================================
  // Expansion counts of the listed rules
  // ===========================================================================
  wire [CNT_W-1:0] count;

  // verilator lint_off PINCONNECTEMPTY
  dnb_ue_expand #(
      .PORT_W(DNB_PORT_W)
  ) u_expand (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (rs_count_start),
      .src_lo     (entry_src[DNB_PF_LO+:DNB_PORT_W]),
      .src_hi     (entry_src[DNB_PF_HI+:DNB_PORT_W]),
      .dst_lo     (entry_dst[DNB_PF_LO+:DNB_PORT_W]),
      .dst_hi     (entry_dst[DNB_PF_HI+:DNB_PORT_W]),
      .src_range  (entry_src[DNB_PF_MODE+:2] == DNB_PM_RANGE),
      .dst_range  (entry_dst[DNB_PF_MODE+:2] == DNB_PM_RANGE),
      .count_valid(rs_count_valid),
      .src_count  (),
      .dst_count  (),
      .count      (count),
      .pfx_valid  (),
      .src_value  (),
      .src_mask   (),
      .dst_value  (),
      .dst_mask   (),
      .pfx_last   (),
      .next       (1'b0)
  );
  // verilator lint_on PINCONNECTEMPTY

  // ===========================================================================
  // Code table port
  // ===========================================================================

  // Table loads write the idle bank. Checks read the entry of a coded field
  // in the idle bank, and the sweep reads it in the active bank first.
  assign rs_re_active = rs_sweeping & ~rs_bank_sel;
  assign rs_re_field = rs_loading ? slot_table[1] : rs_field_sel;
  assign rs_re_layer = rs_loading ? slot_table[0] :
      (rs_sweeping ? word_field[DNB_RTF_LAYER] : entry_field[DNB_PF_LAYER]);
  assign rs_re_slot = rs_loading ? slot_number : (rs_sweeping ? word_slot : entry_slot);
  assign rs_re_lo = slot_lo;
  assign rs_re_hi = slot_hi;
  assign rs_re_valid = slot_valid;

  // ===========================================================================
  // Checks on read data
  // ===========================================================================
  assign rs_code_match = re_hu_valid & (re_hu_lo == entry_field[DNB_PF_LO+:DNB_PORT_W])
                  & (re_hu_hi == entry_field[DNB_PF_HI+:DNB_PORT_W]);
  assign rs_code_same = (re_hu_valid == active_valid) & (re_hu_lo == active_lo)
                 & (re_hu_hi == active_hi);
  assign rs_more_fields = ~rs_field_sel & (rs_sweeping ? word_dst_coded : dst_coded);

  wire [SUM_W-1:0] count_wide = {{(SUM_W - CNT_W) {1'b0}}, count};
  wire over_ipv4 = sum_ipv4 > {{(SUM_W - FREE_W) {1'b0}}, ue_rs_free_ipv4};
  wire over_ipv6 = sum_ipv6 > {{(SUM_W - FREE_W) {1'b0}}, ue_rs_free_ipv6};
  wire over_egress = sum_egress > {{(SUM_W - FREE_W) {1'b0}}, ue_rs_free_egress};

  assign rs_over_free = over_ipv4 | over_ipv6 | over_egress;

  // ===========================================================================
  // List CRC
  // ===========================================================================

  // CRC-32 of IEEE 802.3, reflected, one list entry per step. The taps of
  // each CRC bit over {entry, CRC} are worked out at elaboration by running
  // the bit-serial form on tap sets, so that each bit is one balanced XOR.
  // The serial loop itself left a chain of about 100 gates after synthesis.
  function [32*CRC_IN_W-1:0] crc_taps;
    input [31:0] poly;
    integer data_bit;
    integer out_bit;
    reg [32*CRC_IN_W-1:0] taps;
    reg [CRC_IN_W-1:0] feedback;
    begin
      for (out_bit = 0; out_bit < 32; out_bit = out_bit + 1) begin
        taps[out_bit*CRC_IN_W+:CRC_IN_W] = {{(CRC_IN_W - 1) {1'b0}}, 1'b1} << out_bit;
      end
      for (data_bit = 0; data_bit < DNB_RE_ENTRY_W; data_bit = data_bit + 1) begin
        feedback = taps[0+:CRC_IN_W] ^ ({{(CRC_IN_W - 1) {1'b0}}, 1'b1} << (32 + data_bit));
        for (out_bit = 0; out_bit < 31; out_bit = out_bit + 1) begin
          taps[out_bit*CRC_IN_W+:CRC_IN_W] = taps[(out_bit+1)*CRC_IN_W+:CRC_IN_W] ^
              (feedback & {CRC_IN_W{poly[out_bit]}});
        end
        taps[31*CRC_IN_W+:CRC_IN_W] = feedback & {CRC_IN_W{poly[31]}};
      end
      crc_taps = taps;
    end
  endfunction

  localparam [32*CRC_IN_W-1:0] CRC_TAPS = crc_taps(CRC_POLY);

  function [31:0] list_crc;
    input [31:0] crc;
    input [DNB_RE_ENTRY_W-1:0] data;
    integer out_bit;
    begin
      for (out_bit = 0; out_bit < 32; out_bit = out_bit + 1) begin
        list_crc[out_bit] = ^({data, crc} & CRC_TAPS[out_bit*CRC_IN_W+:CRC_IN_W]);
      end
    end
  endfunction

  // One tree serves both sums. The check pass and the placement pass never
  // step in the same cycle, so the running sum of the pass in work is fed in.
  wire [31:0] crc_state = rs_crc_second ? crc_second : crc_first;
  wire [31:0] crc_next = list_crc(crc_state, entry);

  assign rs_list_same = (crc_first == crc_second);

  // ===========================================================================
  // Capture
  // ===========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      layer_counts          <= {4 * DNB_RE_COUNT_W{1'b0}};
      record_data           <= {DNB_CMD_W{1'b0}};
      prev_hi               <= {DNB_PORT_W{1'b0}};
      rs_word_uncorrectable <= 1'b0;
      rs_word_in_use        <= 1'b0;
      rs_word_version       <= 1'b0;
      word_profile          <= {DNB_PROF_W{1'b0}};
      word_src              <= {DNB_RTF_W{1'b0}};
      word_dst              <= {DNB_RTF_W{1'b0}};
      active_valid          <= 1'b0;
      active_lo             <= {DNB_PORT_W{1'b0}};
      active_hi             <= {DNB_PORT_W{1'b0}};
      sum_ipv4              <= {SUM_W{1'b0}};
      sum_ipv6              <= {SUM_W{1'b0}};
      sum_egress            <= {SUM_W{1'b0}};
      crc_first             <= {32{1'b1}};
      crc_second            <= {32{1'b1}};
    end else begin
      if (rs_cmd_take) begin
        layer_counts <= cmd_counts;
        sum_ipv4     <= {SUM_W{1'b0}};
        sum_ipv6     <= {SUM_W{1'b0}};
        sum_egress   <= {SUM_W{1'b0}};
        crc_first    <= {32{1'b1}};
        crc_second   <= {32{1'b1}};
      end

      if (rs_crc_first) begin
        crc_first <= crc_next;
      end

      if (rs_crc_second) begin
        crc_second <= crc_next;
      end

      if (rs_record_load) begin
        record_data <= hu_rs_rd_data;
      end

      if (rs_slot_step) begin
        prev_hi <= slot_hi;
      end

      if (rs_word_load) begin
        rs_word_uncorrectable <= rt_ue_uncorrectable;
        rs_word_in_use        <= rt_ue_rdata[DNB_RT_IN_USE];
        rs_word_version       <= rt_ue_rdata[DNB_RT_VERSION];
        word_profile          <= rt_ue_rdata[DNB_RT_PROFILE+:DNB_PROF_W];
        word_src              <= rt_ue_rdata[DNB_RT_SRC+:DNB_RTF_W];
        word_dst              <= rt_ue_rdata[DNB_RT_DST+:DNB_RTF_W];
      end

      if (rs_active_load) begin
        active_valid <= re_hu_valid;
        active_lo    <= re_hu_lo;
        active_hi    <= re_hu_hi;
      end

      if (rs_sum_add) begin
        case (word_profile)
          DNB_PROF_IPV4:   sum_ipv4 <= sum_ipv4 + count_wide;
          DNB_PROF_IPV6:   sum_ipv6 <= sum_ipv6 + count_wide;
          DNB_PROF_EGRESS: sum_egress <= sum_egress + count_wide;
          default:         ;
        endcase
      end
    end
  end

endmodule
