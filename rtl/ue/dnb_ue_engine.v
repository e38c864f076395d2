// =============================================================================
// dnb_ue_engine.v : rule command decode, checks and sequencing
// =============================================================================

module dnb_ue_engine #(
    parameter BANKS        = 8,
    parameter ROWS         = 128,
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
    clk,
    rst_n,
    ms_init_done,
    hu_bank_bind,
    hu_ue_cmd_valid,
    hu_ue_cmd,
    ue_hu_cmd_ready,
    ue_hu_cpl_valid,
    ue_hu_cpl_status,
    ue_hu_cpl_reason,
    ue_hu_cpl_rule_id,
    ue_hu_cpl_entries,
    ue_hu_cpl_moves,
    hu_ue_cpl_ready,
    ue_hu_hard_fault,
    ue_hu_idle,
    ue_ms_req,
    ue_ms_op,
    ue_ms_row,
    ue_ms_src_row,
    ue_ms_value,
    ue_ms_mask,
    ue_ms_priority,
    ue_ms_rule_id,
    ue_ms_version,
    ue_ms_poison,
    ue_ms_state,
    ue_ms_bank_en,
    ue_ms_pair,
    ms_ue_gnt,
    ms_ue_rsp_valid,
    ta_ovl_hit,
    ta_ovl_prec,
    ta_ovl_err,
    ta_err_any,
    ta_row_free,
    ta_row_rule_id,
    ta_row_error,
    ue_ss_req,
    ue_ss_we,
    ue_ss_addr,
    ue_ss_wdata,
    ss_ue_ack,
    ss_ue_rvalid,
    ss_ue_rdata,
    ss_ue_corrected,
    ss_ue_uncorrectable,
    ue_as_req,
    ue_as_we,
    ue_as_addr,
    ue_as_wdata,
    as_ue_ack,
    as_ue_rdata,
    as_ue_corrected,
    as_ue_uncorrectable,
    ue_re_field,
    ue_re_layer,
    ue_re_slot,
    re_ue_lo,
    re_ue_hi,
    re_ue_valid,
    re_ue_parity_err,
    ue_rt_req,
    ue_rt_we,
    ue_rt_addr,
    ue_rt_wdata,
    rt_ue_ack,
    rt_ue_rvalid,
    rt_ue_rdata,
    rt_ue_corrected,
    rt_ue_uncorrectable,
    ue_hc_clear_req,
    ue_hc_clear_id,
    hc_ue_clear_ack,
    ue_sc_repair_wait,
    ue_sc_cmd_active,
    ue_sc_cmd_rule_id,
    ue_sc_cmd_version,
    sc_ue_hard_fault
);

  `include "dnb_params.vh"
  `include "dnb_entry_defs.vh"
  `include "dnb_key_defs.vh"
  `include "dnb_cmd_defs.vh"

  localparam ENTRIES = BANKS * ROWS;
  localparam ENTRY_AW = $clog2(ENTRIES);
  localparam VALUE_W = 2 * KEY_W;
  localparam CONTENT_W = 2 * KEY_W + DNB_PRI_W + DNB_RID_W + 1;
  localparam FREE_W = 11;
  localparam COUNT_W = 10;
  localparam DRAIN_W = $clog2(DNB_DRAIN_CYCLES + 1);
  localparam [DRAIN_W-1:0] DRAIN_LAST = DNB_DRAIN_CYCLES - 1;
  localparam [6:0] CODE_MAX = DNB_SLOTS;

  // Placement results
  localparam [1:0] PL_OK = 2'd0;
  localparam [1:0] PL_NO_SLOT = 2'd1;
  localparam [1:0] PL_BAD_SHADOW = 2'd2;
  localparam [1:0] PL_HARD_FAULT = 2'd3;

  // Command states
  localparam [4:0] ST_IDLE = 5'd0;
  localparam [4:0] ST_CHECK = 5'd1;
  localparam [4:0] ST_CODE_SRC = 5'd2;
  localparam [4:0] ST_CODE_DST = 5'd3;
  localparam [4:0] ST_TABLE_READ = 5'd4;
  localparam [4:0] ST_TABLE_WAIT = 5'd5;
  localparam [4:0] ST_TABLE_CHECK = 5'd6;
  localparam [4:0] ST_COUNT = 5'd7;
  localparam [4:0] ST_NEXT = 5'd8;
  localparam [4:0] ST_PLACE = 5'd9;
  localparam [4:0] ST_PLACE_WAIT = 5'd10;
  localparam [4:0] ST_FINISH = 5'd11;
  localparam [4:0] ST_BCAST = 5'd12;
  localparam [4:0] ST_BCAST_WAIT = 5'd13;
  localparam [4:0] ST_TABLE_WRITE = 5'd14;
  localparam [4:0] ST_CPL = 5'd15;
  localparam [4:0] ST_PURGE = 5'd16;
  localparam [4:0] ST_PURGE_WAIT = 5'd17;

  // What follows a broadcast
  localparam [1:0] THEN_CPL = 2'd0;
  localparam [1:0] THEN_TABLE = 2'd1;

  // ===========================================================================
  // Ports
  // ===========================================================================
  input wire clk;
  input wire rst_n;
  input wire ms_init_done;
  input wire [2*BANKS-1:0] hu_bank_bind;

  // Command ring
  input wire hu_ue_cmd_valid;
  input wire [DNB_CMD_W-1:0] hu_ue_cmd;
  output wire ue_hu_cmd_ready;
  output wire ue_hu_cpl_valid;
  output reg [3:0] ue_hu_cpl_status;
  output reg [7:0] ue_hu_cpl_reason;
  output reg [DNB_RID_W-1:0] ue_hu_cpl_rule_id;
  output reg [COUNT_W-1:0] ue_hu_cpl_entries;
  output wire [15:0] ue_hu_cpl_moves;
  input wire hu_ue_cpl_ready;
  output wire ue_hu_hard_fault;
  output wire ue_hu_idle;

  // Scheduler
  output wire ue_ms_req;
  output wire [DNB_OP_W-1:0] ue_ms_op;
  output wire [ENTRY_AW-1:0] ue_ms_row;
  output wire [ENTRY_AW-1:0] ue_ms_src_row;
  output wire [VALUE_W-1:0] ue_ms_value;
  output wire [VALUE_W-1:0] ue_ms_mask;
  output wire [DNB_PRI_W-1:0] ue_ms_priority;
  output wire [DNB_RID_W-1:0] ue_ms_rule_id;
  output wire ue_ms_version;
  output wire ue_ms_poison;
  output wire [DNB_STATE_W-1:0] ue_ms_state;
  output wire [BANKS-1:0] ue_ms_bank_en;
  output wire ue_ms_pair;
  input wire ms_ue_gnt;
  input wire ms_ue_rsp_valid;

  // Array
  input wire [ENTRIES-1:0] ta_ovl_hit;
  input wire [ENTRIES-1:0] ta_ovl_prec;
  input wire ta_ovl_err;
  input wire ta_err_any;
  input wire [ENTRIES-1:0] ta_row_free;
  input wire [ENTRIES*DNB_RID_W-1:0] ta_row_rule_id;
  input wire [ENTRIES-1:0] ta_row_error;

  // Shadow store
  output wire ue_ss_req;
  output wire ue_ss_we;
  output wire [ENTRY_AW-1:0] ue_ss_addr;
  output wire [CONTENT_W-1:0] ue_ss_wdata;
  input wire ss_ue_ack;
  input wire ss_ue_rvalid;
  input wire [CONTENT_W-1:0] ss_ue_rdata;
  // Single-bit corrections are the store's own business
  // verilator lint_off UNUSEDSIGNAL
  input wire ss_ue_corrected;
  // verilator lint_on UNUSEDSIGNAL
  input wire ss_ue_uncorrectable;

  // Action store, written only
  output reg ue_as_req;
  output wire ue_as_we;
  output wire [DNB_ACT_AW-1:0] ue_as_addr;
  output wire [DNB_ACT_W-1:0] ue_as_wdata;
  input wire as_ue_ack;
  // verilator lint_off UNUSEDSIGNAL
  input wire [DNB_ACT_W-1:0] as_ue_rdata;
  input wire as_ue_corrected;
  input wire as_ue_uncorrectable;
  // verilator lint_on UNUSEDSIGNAL

  // Active code bank
  output wire ue_re_field;
  output wire ue_re_layer;
  output wire [DNB_SLOT_AW-1:0] ue_re_slot;
  input wire [15:0] re_ue_lo;
  input wire [15:0] re_ue_hi;
  input wire re_ue_valid;
  input wire re_ue_parity_err;

  // Rule table
  output reg ue_rt_req;
  output reg ue_rt_we;
  output wire [DNB_RID_W-1:0] ue_rt_addr;
  output reg [DNB_RT_DATA_W-1:0] ue_rt_wdata;
  input wire rt_ue_ack;
  input wire rt_ue_rvalid;
  input wire [DNB_RT_DATA_W-1:0] rt_ue_rdata;
  // verilator lint_off UNUSEDSIGNAL
  input wire rt_ue_corrected;
  // verilator lint_on UNUSEDSIGNAL
  input wire rt_ue_uncorrectable;

  // Hit counters
  output reg ue_hc_clear_req;
  output wire [DNB_RID_W-1:0] ue_hc_clear_id;
  input wire hc_ue_clear_ack;

  // Error manager
  output wire ue_sc_repair_wait;
  output reg ue_sc_cmd_active;
  output wire [DNB_RID_W-1:0] ue_sc_cmd_rule_id;
  output wire ue_sc_cmd_version;
  input wire sc_ue_hard_fault;

  // ===========================================================================
  // Reserved bits of the entry fields
  // ===========================================================================
  // Bits that the block fills in (phase, ports, codes) must be zero in
  // VALUE and MASK and are written don't-care.
  wire [VALUE_W-1:0] fill4;
  wire [VALUE_W-1:0] fill6;
  wire [VALUE_W-1:0] rsvd4;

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
      assign rsvd4[I] = fill4[I] || (I >= KEY_W);
    end
  endgenerate

  // ===========================================================================
  // Command intake
  // ===========================================================================
  reg [4:0] state;

  wire [3:0] cmd_opcode = hu_ue_cmd[DNB_CMDF_OPCODE+:4];
  wire [1:0] cmd_profile = hu_ue_cmd[DNB_CMDF_PROFILE+:2];
  wire [63:0] cmd_w0 = hu_ue_cmd[63:0];
  wire [63:0] cmd_src = hu_ue_cmd[DNB_CMDF_SRC_FIELD+:64];
  wire [63:0] cmd_dst = hu_ue_cmd[DNB_CMDF_DST_FIELD+:64];
  wire [VALUE_W-1:0] cmd_value = hu_ue_cmd[DNB_CMDF_VALUE+:VALUE_W];
  wire [VALUE_W-1:0] cmd_mask = hu_ue_cmd[DNB_CMDF_MASK+:VALUE_W];
  wire [VALUE_W-1:0] cmd_rsvd_fields = (cmd_profile == DNB_PROF_IPV6) ? fill6 : rsvd4;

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
                           cmd_dst[DNB_PF_HI+PORT_W+:SPARE], cmd_dst[DNB_PF_LO+PORT_W+:SPARE],
                           cmd_src[DNB_PF_HI+PORT_W+:SPARE], cmd_src[DNB_PF_LO+PORT_W+:SPARE]};
    end else begin : g_full_port
      assign bound_rsvd = 64'd0;
    end
  endgenerate

  wire take = hu_ue_cmd_valid && ue_hu_cmd_ready;
  wire take_rsvd_w0 = |(cmd_w0 & DNB_CMD_W0_RSVD);
  wire take_rsvd_other = |hu_ue_cmd[DNB_CMDF_ACTION+32+:32]
                       | |(cmd_src & DNB_PF_RSVD) | |(cmd_dst & DNB_PF_RSVD)
                       | |(hu_ue_cmd & tail_mask) | |bound_rsvd
                       | |(cmd_value & cmd_rsvd_fields) | |(cmd_mask & cmd_rsvd_fields);

  reg [3:0] opcode_q;
  reg [1:0] profile_q;
  reg [DNB_RID_W-1:0] rule_id_q;
  reg [DNB_PRI_W-1:0] priority_q;
  reg [DNB_ACT_W-1:0] action_q;
  reg [63:0] src_q;
  reg [63:0] dst_q;
  reg [VALUE_W-1:0] value_q;
  reg [VALUE_W-1:0] mask_q;
  reg rsvd_w0_q;
  reg rsvd_other_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      opcode_q     <= 4'd0;
      profile_q    <= 2'd0;
      rule_id_q    <= {DNB_RID_W{1'b0}};
      priority_q   <= {DNB_PRI_W{1'b0}};
      action_q     <= {DNB_ACT_W{1'b0}};
      src_q        <= 64'd0;
      dst_q        <= 64'd0;
      value_q      <= {VALUE_W{1'b0}};
      mask_q       <= {VALUE_W{1'b0}};
      rsvd_w0_q    <= 1'b0;
      rsvd_other_q <= 1'b0;
    end else if (take) begin
      opcode_q     <= cmd_opcode;
      profile_q    <= cmd_profile;
      rule_id_q    <= hu_ue_cmd[DNB_CMDF_RULE_ID+:DNB_RID_W];
      priority_q   <= hu_ue_cmd[DNB_CMDF_PRIORITY+:DNB_PRI_W];
      action_q     <= hu_ue_cmd[DNB_CMDF_ACTION+:DNB_ACT_W];
      src_q        <= cmd_src;
      dst_q        <= cmd_dst;
      value_q      <= cmd_value;
      mask_q       <= cmd_mask;
      rsvd_w0_q    <= take_rsvd_w0;
      rsvd_other_q <= take_rsvd_other;
    end
  end

  // ===========================================================================
  // Field decode and checks 1 to 9
  // ===========================================================================
  wire is_insert = (opcode_q == DNB_CMD_INSERT);
  wire is_delete = (opcode_q == DNB_CMD_DELETE);
  wire is_modify = (opcode_q == DNB_CMD_MODIFY);
  wire is_ipv6 = (profile_q == DNB_PROF_IPV6);

  wire [15:0] src_lo = src_q[DNB_PF_LO+:16];
  wire [15:0] src_hi = src_q[DNB_PF_HI+:16];
  wire [1:0] src_mode = src_q[DNB_PF_MODE+:2];
  wire src_layer = src_q[DNB_PF_LAYER];
  wire [6:0] src_code = src_q[DNB_PF_CODE+:7];
  wire [15:0] dst_lo = dst_q[DNB_PF_LO+:16];
  wire [15:0] dst_hi = dst_q[DNB_PF_HI+:16];
  wire [1:0] dst_mode = dst_q[DNB_PF_MODE+:2];
  wire dst_layer = dst_q[DNB_PF_LAYER];
  wire [6:0] dst_code = dst_q[DNB_PF_CODE+:7];

  wire src_coded = (src_mode == DNB_PM_CODED);
  wire dst_coded = (dst_mode == DNB_PM_CODED);
  wire src_bounded = (src_mode == DNB_PM_RANGE) || src_coded;
  wire dst_bounded = (dst_mode == DNB_PM_RANGE) || dst_coded;

  wire bad_mode = (src_mode == DNB_PM_BAD) || (dst_mode == DNB_PM_BAD);
  wire bad_order = (src_bounded && src_lo > src_hi) || (dst_bounded && dst_lo > dst_hi);
  wire bad_layer = is_ipv6 && ((src_coded && src_layer) || (dst_coded && dst_layer));
  wire bad_code = (src_coded && (src_code == 7'd0 || src_code > CODE_MAX))
                || (dst_coded && (dst_code == 7'd0 || dst_code > CODE_MAX));
  wire bad_value_mask = |(value_q & mask_q);

  reg [7:0] check_reason;

  always @(*) begin
    if (!is_insert && !is_delete && !is_modify) begin
      check_reason = DNB_CR_OPCODE;
    end else if (rsvd_w0_q) begin
      check_reason = DNB_CR_RESERVED;
    end else if (is_delete) begin
      check_reason = DNB_CR_NONE;
    end else if (profile_q == 2'd3) begin
      check_reason = DNB_CR_PROFILE;
    end else if (rsvd_other_q) begin
      check_reason = DNB_CR_RESERVED;
    end else if (bad_mode) begin
      check_reason = DNB_CR_FIELD_MODE;
    end else if (bad_order) begin
      check_reason = DNB_CR_RANGE_ORDER;
    end else if (bad_layer) begin
      check_reason = DNB_CR_LAYER;
    end else if (bad_code) begin
      check_reason = DNB_CR_CODE;
    end else if (bad_value_mask) begin
      check_reason = DNB_CR_VALUE_MASK;
    end else begin
      check_reason = DNB_CR_NONE;
    end
  end

  // ===========================================================================
  // Code table entries, check 10
  // ===========================================================================
  wire code_dst = (state == ST_CODE_DST);
  wire [DNB_SLOT_AW-1:0] code_sel = code_dst ? dst_code[DNB_SLOT_AW-1:0] : src_code[DNB_SLOT_AW-1:0];

  assign ue_re_field = code_dst;
  assign ue_re_layer = code_dst ? dst_layer : src_layer;
  assign ue_re_slot  = code_sel - 1'b1;

  wire code_entry_ok = re_ue_valid && !re_ue_parity_err
                     && re_ue_lo == (code_dst ? dst_lo : src_lo)
                     && re_ue_hi == (code_dst ? dst_hi : src_hi);

  // ===========================================================================
  // Rule table word, checks 11 to 14
  // ===========================================================================
  reg [DNB_RT_DATA_W-1:0] table_q;
  reg table_bad_q;

  wire table_in_use = table_q[DNB_RT_IN_USE];
  wire table_version = table_q[DNB_RT_VERSION];
  wire [1:0] table_profile = table_q[DNB_RT_PROFILE+:2];

  // ===========================================================================
  // Expansion and free rows, check 15
  // ===========================================================================
  wire expand_start = (state == ST_CHECK) && (check_reason == DNB_CR_NONE) && !is_delete;
  wire count_valid;
  // Only the product of the two counts is used
  // verilator lint_off UNUSEDSIGNAL
  wire [4:0] src_count;
  wire [4:0] dst_count;
  // verilator lint_on UNUSEDSIGNAL
  wire [COUNT_W-1:0] expand_count;
  wire pfx_valid;
  wire [PORT_W-1:0] pfx_src_value;
  wire [PORT_W-1:0] pfx_src_mask;
  wire [PORT_W-1:0] pfx_dst_value;
  wire [PORT_W-1:0] pfx_dst_mask;
  wire pfx_last;
  wire pfx_next;

  dnb_ue_expand #(
      .PORT_W(PORT_W)
  ) u_expand (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (expand_start),
      .src_lo     (src_lo[PORT_W-1:0]),
      .src_hi     (src_hi[PORT_W-1:0]),
      .dst_lo     (dst_lo[PORT_W-1:0]),
      .dst_hi     (dst_hi[PORT_W-1:0]),
      .src_range  (src_mode == DNB_PM_RANGE),
      .dst_range  (dst_mode == DNB_PM_RANGE),
      .count_valid(count_valid),
      .src_count  (src_count),
      .dst_count  (dst_count),
      .count      (expand_count),
      .pfx_valid  (pfx_valid),
      .src_value  (pfx_src_value),
      .src_mask   (pfx_src_mask),
      .dst_value  (pfx_dst_value),
      .dst_mask   (pfx_dst_mask),
      .pfx_last   (pfx_last),
      .next       (pfx_next)
  );

  wire [FREE_W-1:0] free_ipv4;
  wire [FREE_W-1:0] free_ipv6;
  wire [FREE_W-1:0] free_egress;

  dnb_ue_free #(
      .BANKS(BANKS),
      .ROWS (ROWS)
  ) u_free (
      .clk         (clk),
      .rst_n       (rst_n),
      .ta_row_free (ta_row_free),
      .hu_bank_bind(hu_bank_bind),
      .free_ipv4   (free_ipv4),
      .free_ipv6   (free_ipv6),
      .free_egress (free_egress)
  );

  wire [FREE_W-1:0] free_rows = is_ipv6 ? free_ipv6
                              : (profile_q == DNB_PROF_EGRESS) ? free_egress : free_ipv4;
  wire table_full = {{(FREE_W - COUNT_W) {1'b0}}, expand_count} > free_rows;

  // Banks of the profile, IPv6 only where both banks of a pair are bound
  wire [BANKS-1:0] profile_banks;

  genvar bank;
  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
      localparam PARTNER = bank ^ 1;
      wire [1:0] binding = hu_bank_bind[2*bank+:2];
      if (PARTNER < BANKS) begin : g_pair
        wire [1:0] partner_binding = hu_bank_bind[2*PARTNER+:2];
        assign profile_banks[bank] = is_ipv6 ? (binding == DNB_BIND_IPV6 && partner_binding == DNB_BIND_IPV6)
                                   : (profile_q == DNB_PROF_EGRESS) ? (binding == DNB_BIND_EGRESS)
                                   : (binding == DNB_BIND_IPV4);
      end else begin : g_alone
        assign profile_banks[bank] = !is_ipv6 && ((profile_q == DNB_PROF_EGRESS) ? (binding == DNB_BIND_EGRESS)
                                                                               : (binding == DNB_BIND_IPV4));
      end
    end
  endgenerate

  // ===========================================================================
  // Entry assembly
  // ===========================================================================
  reg [VALUE_W-1:0] entry_value;
  reg [VALUE_W-1:0] entry_mask;

  always @(*) begin
    entry_value = value_q;
    entry_mask  = mask_q | (is_ipv6 ? fill6 : fill4);
    if (is_ipv6) begin
      if (src_mode == DNB_PM_RANGE) begin
        entry_value[K6_SRC_PORT+:PORT_W] = pfx_src_value;
        entry_mask[K6_SRC_PORT+:PORT_W]  = pfx_src_mask;
      end
      if (dst_mode == DNB_PM_RANGE) begin
        entry_value[K6_DST_PORT+:PORT_W] = pfx_dst_value;
        entry_mask[K6_DST_PORT+:PORT_W]  = pfx_dst_mask;
      end
      if (src_coded) begin
        entry_value[K6_SRC_CODE0+:DNB_CODE_W] = src_code;
        entry_mask[K6_SRC_CODE0+:DNB_CODE_W]  = {DNB_CODE_W{1'b0}};
      end
      if (dst_coded) begin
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
      if (src_coded && !src_layer) begin
        entry_value[K4_SRC_CODE0+:DNB_CODE_W] = src_code;
        entry_mask[K4_SRC_CODE0+:DNB_CODE_W]  = {DNB_CODE_W{1'b0}};
      end
      if (src_coded && src_layer) begin
        entry_value[K4_SRC_CODE1+:DNB_CODE_W] = src_code;
        entry_mask[K4_SRC_CODE1+:DNB_CODE_W]  = {DNB_CODE_W{1'b0}};
      end
      if (dst_coded && !dst_layer) begin
        entry_value[K4_DST_CODE0+:DNB_CODE_W] = dst_code;
        entry_mask[K4_DST_CODE0+:DNB_CODE_W]  = {DNB_CODE_W{1'b0}};
      end
      if (dst_coded && dst_layer) begin
        entry_value[K4_DST_CODE1+:DNB_CODE_W] = dst_code;
        entry_mask[K4_DST_CODE1+:DNB_CODE_W]  = {DNB_CODE_W{1'b0}};
      end
      entry_mask[VALUE_W-1:KEY_W] = {KEY_W{1'b0}};
    end
    entry_value = entry_value & ~entry_mask;
  end

  // ===========================================================================
  // Placement and broadcasts
  // ===========================================================================
  reg [VALUE_W-1:0] ent_value_q;
  reg [VALUE_W-1:0] ent_mask_q;
  reg ent_last_q;
  reg [BANKS-1:0] bank_en_q;
  reg version_q;
  reg [DNB_OP_W-1:0] bcast_op_q;
  reg bcast_version_q;
  reg [1:0] bcast_then_q;
  reg [COUNT_W-1:0] count_q;

  wire pl_done;
  wire [1:0] pl_status;
  wire pl_idle;
  wire pl_clear = take;
  wire pl_place = (state == ST_PLACE) && pl_idle;
  wire pl_bcast = (state == ST_BCAST) && pl_idle;
  wire pl_purge = (state == ST_PURGE) && pl_idle;

  dnb_ue_place #(
      .BANKS(BANKS),
      .ROWS (ROWS),
      .KEY_W(KEY_W)
  ) u_place (
      .clk                (clk),
      .rst_n              (rst_n),
      .pl_clear           (pl_clear),
      .pl_place           (pl_place),
      .pl_bcast           (pl_bcast),
      .pl_purge           (pl_purge),
      .pl_bcast_op        (bcast_op_q),
      .pl_bcast_version   (bcast_version_q),
      .pl_value           (ent_value_q),
      .pl_mask            (ent_mask_q),
      .pl_priority        (priority_q),
      .pl_rule_id         (rule_id_q),
      .pl_version         (version_q),
      .pl_pair            (is_ipv6),
      .pl_bank_en         (bank_en_q),
      .pl_done            (pl_done),
      .pl_status          (pl_status),
      .pl_moves           (ue_hu_cpl_moves),
      .pl_idle            (pl_idle),
      .ue_sc_repair_wait  (ue_sc_repair_wait),
      .sc_ue_hard_fault   (sc_ue_hard_fault),
      .ta_ovl_hit         (ta_ovl_hit),
      .ta_ovl_prec        (ta_ovl_prec),
      .ta_ovl_err         (ta_ovl_err),
      .ta_err_any         (ta_err_any),
      .ta_row_free        (ta_row_free),
      .ta_row_rule_id     (ta_row_rule_id),
      .ta_row_error       (ta_row_error),
      .ue_ms_req          (ue_ms_req),
      .ue_ms_op           (ue_ms_op),
      .ue_ms_row          (ue_ms_row),
      .ue_ms_src_row      (ue_ms_src_row),
      .ue_ms_value        (ue_ms_value),
      .ue_ms_mask         (ue_ms_mask),
      .ue_ms_priority     (ue_ms_priority),
      .ue_ms_rule_id      (ue_ms_rule_id),
      .ue_ms_version      (ue_ms_version),
      .ue_ms_poison       (ue_ms_poison),
      .ue_ms_state        (ue_ms_state),
      .ue_ms_bank_en      (ue_ms_bank_en),
      .ue_ms_pair         (ue_ms_pair),
      .ms_ue_gnt          (ms_ue_gnt),
      .ms_ue_rsp_valid    (ms_ue_rsp_valid),
      .ue_ss_req          (ue_ss_req),
      .ue_ss_we           (ue_ss_we),
      .ue_ss_addr         (ue_ss_addr),
      .ue_ss_wdata        (ue_ss_wdata),
      .ss_ue_ack          (ss_ue_ack),
      .ss_ue_rvalid       (ss_ue_rvalid),
      .ss_ue_rdata        (ss_ue_rdata),
      .ss_ue_uncorrectable(ss_ue_uncorrectable)
  );

  assign pfx_next = (state == ST_NEXT) && pfx_valid;

  // ===========================================================================
  // Rule table, action and counter requests
  // ===========================================================================
  wire [DNB_RTF_W-1:0] src_encoding = {src_code, src_layer, src_mode};
  wire [DNB_RTF_W-1:0] dst_encoding = {dst_code, dst_layer, dst_mode};

  reg [DNB_RT_DATA_W-1:0] table_word;

  always @(*) begin
    table_word = {DNB_RT_DATA_W{1'b0}};
    table_word[DNB_RT_IN_USE] = 1'b1;
    table_word[DNB_RT_VERSION] = version_q;
    table_word[DNB_RT_PROFILE+:2] = profile_q;
    table_word[DNB_RT_ENTRIES+:COUNT_W] = count_q;
    table_word[DNB_RT_SRC+:DNB_RTF_W] = src_encoding;
    table_word[DNB_RT_DST+:DNB_RTF_W] = dst_encoding;
  end

  reg as_done_q;
  reg hc_done_q;
  reg rt_done_q;

  assign ue_rt_addr     = rule_id_q;
  assign ue_as_we       = 1'b1;
  assign ue_as_addr     = {version_q, rule_id_q};
  assign ue_as_wdata    = action_q;
  assign ue_hc_clear_id = rule_id_q;

  assign ue_sc_cmd_rule_id = rule_id_q;
  assign ue_sc_cmd_version = version_q;

  // ===========================================================================
  // Completion
  // ===========================================================================
  reg hard_fault_q;
  reg [DRAIN_W-1:0] drain_q;

  assign ue_hu_cmd_ready  = ms_init_done && (state == ST_IDLE);
  assign ue_hu_cpl_valid  = (state == ST_CPL);
  assign ue_hu_hard_fault = ue_hu_cpl_valid && hu_ue_cpl_ready && hard_fault_q;
  assign ue_hu_idle       = (state == ST_IDLE);

  // ===========================================================================
  // Command sequence
  // ===========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state             <= ST_IDLE;
      table_q           <= {DNB_RT_DATA_W{1'b0}};
      table_bad_q       <= 1'b0;
      ent_value_q       <= {VALUE_W{1'b0}};
      ent_mask_q        <= {VALUE_W{1'b0}};
      ent_last_q        <= 1'b0;
      bank_en_q         <= {BANKS{1'b0}};
      version_q         <= 1'b0;
      bcast_op_q        <= DNB_OP_NOP;
      bcast_version_q   <= 1'b0;
      bcast_then_q      <= THEN_CPL;
      count_q           <= {COUNT_W{1'b0}};
      ue_rt_req         <= 1'b0;
      ue_rt_we          <= 1'b0;
      ue_rt_wdata       <= {DNB_RT_DATA_W{1'b0}};
      ue_as_req         <= 1'b0;
      ue_hc_clear_req   <= 1'b0;
      as_done_q         <= 1'b0;
      hc_done_q         <= 1'b0;
      rt_done_q         <= 1'b0;
      ue_sc_cmd_active  <= 1'b0;
      ue_hu_cpl_status  <= DNB_CS_OK;
      ue_hu_cpl_reason  <= DNB_CR_NONE;
      ue_hu_cpl_rule_id <= {DNB_RID_W{1'b0}};
      ue_hu_cpl_entries <= {COUNT_W{1'b0}};
      hard_fault_q      <= 1'b0;
      drain_q           <= {DRAIN_W{1'b0}};
    end else begin
      // Request handshakes
      if (ue_rt_req && rt_ue_ack) begin
        ue_rt_req <= 1'b0;
        rt_done_q <= ue_rt_we;
      end
      if (ue_as_req && as_ue_ack) begin
        ue_as_req <= 1'b0;
        as_done_q <= 1'b1;
      end
      if (ue_hc_clear_req && hc_ue_clear_ack) begin
        ue_hc_clear_req <= 1'b0;
        hc_done_q       <= 1'b1;
      end

      case (state)
        ST_IDLE: begin
          if (take) begin
            state             <= ST_CHECK;
            ue_hu_cpl_rule_id <= hu_ue_cmd[DNB_CMDF_RULE_ID+:DNB_RID_W];
            ue_hu_cpl_status  <= DNB_CS_OK;
            ue_hu_cpl_reason  <= DNB_CR_NONE;
            ue_hu_cpl_entries <= {COUNT_W{1'b0}};
            hard_fault_q      <= 1'b0;
          end
        end

        // Checks 1 to 9 on the registered record
        ST_CHECK: begin
          if (check_reason != DNB_CR_NONE) begin
            state            <= ST_CPL;
            ue_hu_cpl_status <= DNB_CS_MALFORMED;
            ue_hu_cpl_reason <= check_reason;
          end else if (is_delete) begin
            state <= ST_TABLE_READ;
          end else begin
            state <= ST_CODE_SRC;
          end
        end

        ST_CODE_SRC: begin
          if (src_coded && !code_entry_ok) begin
            state            <= ST_CPL;
            ue_hu_cpl_status <= DNB_CS_MALFORMED;
            ue_hu_cpl_reason <= DNB_CR_CODE_TABLE;
          end else begin
            state <= ST_CODE_DST;
          end
        end

        ST_CODE_DST: begin
          if (dst_coded && !code_entry_ok) begin
            state            <= ST_CPL;
            ue_hu_cpl_status <= DNB_CS_MALFORMED;
            ue_hu_cpl_reason <= DNB_CR_CODE_TABLE;
          end else begin
            state <= ST_TABLE_READ;
          end
        end

        ST_TABLE_READ: begin
          ue_rt_req <= 1'b1;
          ue_rt_we  <= 1'b0;
          state     <= ST_TABLE_WAIT;
        end

        ST_TABLE_WAIT: begin
          if (rt_ue_rvalid) begin
            table_q     <= rt_ue_rdata;
            table_bad_q <= rt_ue_uncorrectable;
            state       <= ST_TABLE_CHECK;
          end
        end

        ST_TABLE_CHECK: begin
          if (table_bad_q) begin
            state            <= ST_CPL;
            ue_hu_cpl_status <= DNB_CS_UNCORRECTABLE;
          end else if (is_insert && table_in_use) begin
            state            <= ST_CPL;
            ue_hu_cpl_status <= DNB_CS_EXISTS;
          end else if (!is_insert && !table_in_use) begin
            state            <= ST_CPL;
            ue_hu_cpl_status <= DNB_CS_NOT_FOUND;
          end else if (is_modify && table_profile != profile_q) begin
            state            <= ST_CPL;
            ue_hu_cpl_status <= DNB_CS_MALFORMED;
            ue_hu_cpl_reason <= DNB_CR_PROFILE_CHANGE;
          end else if (is_delete) begin
            state           <= ST_BCAST;
            version_q       <= table_version;
            bcast_op_q      <= DNB_OP_RETIRE;
            bcast_version_q <= table_version;
            bcast_then_q    <= THEN_TABLE;
          end else begin
            state     <= ST_COUNT;
            version_q <= ~table_version;
            bank_en_q <= profile_banks;
          end
        end

        // Check 15, the free counts have settled since the last slot
        ST_COUNT: begin
          if (count_valid) begin
            count_q <= expand_count;
            if (table_full) begin
              state            <= ST_CPL;
              ue_hu_cpl_status <= DNB_CS_TABLE_FULL;
            end else begin
              state            <= ST_NEXT;
              ue_sc_cmd_active <= 1'b1;
            end
          end
        end

        ST_NEXT: begin
          if (pfx_valid) begin
            ent_value_q <= entry_value;
            ent_mask_q  <= entry_mask;
            ent_last_q  <= pfx_last;
            state       <= ST_PLACE;
          end
        end

        ST_PLACE: begin
          if (pl_idle) begin
            state <= ST_PLACE_WAIT;
          end
        end

        ST_PLACE_WAIT: begin
          if (pl_done) begin
            case (pl_status)
              PL_OK: begin
                if (ent_last_q) begin
                  state           <= ST_FINISH;
                  ue_as_req       <= 1'b1;
                  ue_hc_clear_req <= is_insert;
                  as_done_q       <= 1'b0;
                  hc_done_q       <= !is_insert;
                end else begin
                  state <= ST_NEXT;
                end
              end
              PL_HARD_FAULT: begin
                state            <= ST_PURGE;
                ue_hu_cpl_status <= DNB_CS_UNCORRECTABLE;
                hard_fault_q     <= 1'b1;
              end
              PL_NO_SLOT, PL_BAD_SHADOW: begin
                // Rollback of the rule's own entries
                state            <= ST_BCAST;
                bcast_op_q       <= DNB_OP_RETIRE;
                bcast_version_q  <= version_q;
                bcast_then_q     <= THEN_CPL;
                ue_hu_cpl_status <= (pl_status == PL_NO_SLOT) ? DNB_CS_NO_SLOT : DNB_CS_UNCORRECTABLE;
              end
              default: begin
                state <= ST_CPL;
              end
            endcase
          end
        end

        // Action word and counter clear before the commit
        ST_FINISH: begin
          if (as_done_q && hc_done_q) begin
            state           <= ST_BCAST;
            bcast_op_q      <= is_insert ? DNB_OP_COMMIT : DNB_OP_SWAP;
            bcast_version_q <= version_q;
            bcast_then_q    <= THEN_TABLE;
          end
        end

        ST_BCAST: begin
          if (pl_idle) begin
            state <= ST_BCAST_WAIT;
          end
        end

        ST_BCAST_WAIT: begin
          if (pl_done) begin
            if (pl_status == PL_HARD_FAULT) begin
              // A DELETE that did not retire leaves the rule as it was. The
              // entries of an INSERT or MODIFY are freed row by row.
              state            <= is_delete ? ST_CPL : ST_PURGE;
              ue_hu_cpl_status <= DNB_CS_UNCORRECTABLE;
              hard_fault_q     <= 1'b1;
            end else if (bcast_then_q == THEN_TABLE) begin
              state       <= ST_TABLE_WRITE;
              ue_rt_req   <= 1'b1;
              ue_rt_we    <= 1'b1;
              ue_rt_wdata <= is_delete ? {{(DNB_RT_DATA_W - 2) {1'b0}}, version_q, 1'b0} : table_word;
              rt_done_q   <= 1'b0;
              drain_q     <= {DRAIN_W{1'b0}};
            end else begin
              state <= ST_CPL;
            end
          end
        end

        // Rule table word after the broadcast. A DELETE then waits until
        // every lookup accepted before its RETIRE has been counted.
        ST_TABLE_WRITE: begin
          if (drain_q != DRAIN_LAST) begin
            drain_q <= drain_q + 1'b1;
          end
          if (rt_done_q && (!is_delete || drain_q == DRAIN_LAST)) begin
            state             <= ST_CPL;
            ue_hu_cpl_entries <= is_delete ? {COUNT_W{1'b0}} : count_q;
          end
        end

        ST_PURGE: begin
          if (pl_idle) begin
            state <= ST_PURGE_WAIT;
          end
        end

        ST_PURGE_WAIT: begin
          if (pl_done) begin
            state <= ST_CPL;
          end
        end

        ST_CPL: begin
          if (hu_ue_cpl_ready) begin
            state            <= ST_IDLE;
            ue_sc_cmd_active <= 1'b0;
          end
        end

        default: begin
          state <= ST_IDLE;
        end
      endcase
    end
  end

endmodule
