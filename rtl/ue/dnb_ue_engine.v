// =============================================================================
// dnb_ue_engine.v : rule commands and re-encode service operations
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
    rs_ue_req,
    rs_ue_op,
    rs_ue_rule_id,
    rs_ue_version,
    rs_ue_phase,
    rs_ue_src,
    rs_ue_dst,
    ue_rs_done,
    ue_rs_status,
    ue_rs_hard_fault,
    ue_rs_entries,
    ue_rs_moves,
    ue_rs_free_ipv4,
    ue_rs_free_ipv6,
    ue_rs_free_egress,
    ue_rs_rule_upd,
    ue_rs_rule_upd_id,
    ue_rs_rule_upd_coded,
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
    ta_row_version,
    ta_row_state,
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

  // Placement results
  localparam [1:0] PL_OK = 2'd0;
  localparam [1:0] PL_NO_SLOT = 2'd1;
  localparam [1:0] PL_BAD_SHADOW = 2'd2;
  localparam [1:0] PL_HARD_FAULT = 2'd3;

  // Pin results
  localparam [1:0] PN_OK = 2'd0;
  localparam [1:0] PN_BAD_SHADOW = 2'd1;
  localparam [1:0] PN_HARD_FAULT = 2'd2;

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
  localparam [4:0] ST_PIN = 5'd18;
  localparam [4:0] ST_PIN_WAIT = 5'd19;
  localparam [4:0] ST_EXPAND = 5'd20;
  localparam [4:0] ST_COPY = 5'd21;
  localparam [4:0] ST_PEND_WRITE = 5'd22;

  // What follows a broadcast
  localparam [1:0] THEN_CPL = 2'd0;
  localparam [1:0] THEN_TABLE = 2'd1;
  localparam [1:0] THEN_PLACED = 2'd2;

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
  output wire [3:0] ue_hu_cpl_status;
  output wire [7:0] ue_hu_cpl_reason;
  output reg [DNB_RID_W-1:0] ue_hu_cpl_rule_id;
  output wire [COUNT_W-1:0] ue_hu_cpl_entries;
  output wire [15:0] ue_hu_cpl_moves;
  input wire hu_ue_cpl_ready;
  output wire ue_hu_hard_fault;
  output wire ue_hu_idle;

  // Re-encode sequencer
  input wire rs_ue_req;
  input wire [1:0] rs_ue_op;
  input wire [DNB_RID_W-1:0] rs_ue_rule_id;
  input wire rs_ue_version;
  input wire rs_ue_phase;
  input wire [63:0] rs_ue_src;
  input wire [63:0] rs_ue_dst;
  output wire ue_rs_done;
  output wire [3:0] ue_rs_status;
  output wire ue_rs_hard_fault;
  output wire [COUNT_W-1:0] ue_rs_entries;
  output wire [15:0] ue_rs_moves;
  output wire [FREE_W-1:0] ue_rs_free_ipv4;
  output wire [FREE_W-1:0] ue_rs_free_ipv6;
  output wire [FREE_W-1:0] ue_rs_free_egress;
  output reg ue_rs_rule_upd;
  output reg [DNB_RID_W-1:0] ue_rs_rule_upd_id;
  output reg ue_rs_rule_upd_coded;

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
  input wire [ENTRIES-1:0] ta_row_version;
  input wire [ENTRIES*DNB_STATE_W-1:0] ta_row_state;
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

  // Action store
  output reg ue_as_req;
  output wire ue_as_we;
  output wire [DNB_ACT_AW-1:0] ue_as_addr;
  output wire [DNB_ACT_W-1:0] ue_as_wdata;
  input wire as_ue_ack;
  input wire [DNB_ACT_W-1:0] as_ue_rdata;
  // verilator lint_off UNUSEDSIGNAL
  input wire as_ue_corrected;
  // verilator lint_on UNUSEDSIGNAL
  input wire as_ue_uncorrectable;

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
  // Command and service intake
  // ===========================================================================
  reg [4:0] state;

  // A ring command goes first. The sequencer only asks while a REENCODE is
  // in execution, when no ring command is offered.
  wire take = hu_ue_cmd_valid && ue_hu_cmd_ready;
  wire svc_take = ms_init_done && (state == ST_IDLE) && rs_ue_req && !hu_ue_cmd_valid;

  reg svc_q;
  reg [1:0] svc_op_q;
  reg svc_version_q;
  reg phase_q;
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
  reg copy_read_q;
  reg value_seen_q;

  wire is_insert = !svc_q && (opcode_q == DNB_CMD_INSERT);
  wire is_delete = !svc_q && (opcode_q == DNB_CMD_DELETE);
  wire is_modify = !svc_q && (opcode_q == DNB_CMD_MODIFY);
  wire is_place = svc_q && (svc_op_q == DNB_RS_OP_PLACE);
  wire is_retire = svc_q && (svc_op_q == DNB_RS_OP_RETIRE);
  wire is_unpin = svc_q && (svc_op_q == DNB_RS_OP_UNPIN);
  wire is_settle = svc_q && (svc_op_q == DNB_RS_OP_SETTLE);
  wire is_ipv6 = (profile_q == DNB_PROF_IPV6);

  // Rule table word, checks 11 to 14
  reg [DNB_RT_DATA_W-1:0] table_q;
  reg table_bad_q;

  wire table_in_use = table_q[DNB_RT_IN_USE];
  wire table_version = table_q[DNB_RT_VERSION];
  wire [1:0] table_profile = table_q[DNB_RT_PROFILE+:2];
  wire place_read = (state == ST_TABLE_CHECK) && is_place && !table_bad_q;

  wire [VALUE_W-1:0] fill4;
  wire [VALUE_W-1:0] fill6;
  wire take_rsvd_w0;
  wire take_rsvd_other;
  wire pn_base_take;
  wire [VALUE_W-1:0] pn_base_value;
  wire [VALUE_W-1:0] pn_base_mask;
  wire [DNB_PRI_W-1:0] pn_base_priority;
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
      if (ue_as_req && as_ue_ack && copy_read_q) begin
        action_q <= as_ue_rdata;
      end
    end
  end

  // ===========================================================================
  // Checks 1 to 9
  // ===========================================================================
  wire [7:0] check_reason;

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
  // Expansion and free rows, check 15
  // ===========================================================================
  wire expand_start = ((state == ST_CHECK) && (check_reason == DNB_CR_NONE) && !is_delete)
                    || (state == ST_EXPAND);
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

  assign ue_rs_free_ipv4   = free_ipv4;
  assign ue_rs_free_ipv6   = free_ipv6;
  assign ue_rs_free_egress = free_egress;

  // The sequencer has compared its sums with the free counts before a PLACE
  wire [FREE_W-1:0] free_rows = is_ipv6 ? free_ipv6
                              : (profile_q == DNB_PROF_EGRESS) ? free_egress : free_ipv4;
  wire table_full = !svc_q && ({{(FREE_W - COUNT_W) {1'b0}}, expand_count} > free_rows);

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
  wire [VALUE_W-1:0] entry_value;
  wire [VALUE_W-1:0] entry_mask;

  dnb_ue_entry #(
      .KEY_W       (KEY_W),
      .PORT_W      (PORT_W),
      .K4_SRC_PORT (K4_SRC_PORT),
      .K4_DST_PORT (K4_DST_PORT),
      .K4_SRC_CODE0(K4_SRC_CODE0),
      .K4_SRC_CODE1(K4_SRC_CODE1),
      .K4_DST_CODE0(K4_DST_CODE0),
      .K4_DST_CODE1(K4_DST_CODE1),
      .K6_SRC_PORT (K6_SRC_PORT),
      .K6_DST_PORT (K6_DST_PORT),
      .K6_SRC_CODE0(K6_SRC_CODE0),
      .K6_DST_CODE0(K6_DST_CODE0)
  ) u_entry (
      .ipv6         (is_ipv6),
      .value        (value_q),
      .mask         (mask_q),
      .src_mode     (src_mode),
      .src_layer    (src_layer),
      .src_code     (src_code),
      .dst_mode     (dst_mode),
      .dst_layer    (dst_layer),
      .dst_code     (dst_code),
      .pfx_src_value(pfx_src_value),
      .pfx_src_mask (pfx_src_mask),
      .pfx_dst_value(pfx_dst_value),
      .pfx_dst_mask (pfx_dst_mask),
      .phase_pin    (is_place),
      .phase_value  (~phase_q),
      .fill4        (fill4),
      .fill6        (fill6),
      .entry_value  (entry_value),
      .entry_mask   (entry_mask)
  );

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
  wire [15:0] pl_moves;
  wire pl_idle;
  wire pl_clear = take || svc_take;
  wire pl_place = (state == ST_PLACE) && pl_idle;
  wire pl_bcast = (state == ST_BCAST) && pl_idle;
  wire pl_purge = (state == ST_PURGE) && pl_idle;
  wire pl_scale_start = (state == ST_COUNT) && count_valid && !table_full;
  wire pl_repair_wait;

  wire pl_ms_req;
  wire [DNB_OP_W-1:0] pl_ms_op;
  wire [ENTRY_AW-1:0] pl_ms_row;
  wire [ENTRY_AW-1:0] pl_ms_src_row;
  wire [VALUE_W-1:0] pl_ms_value;
  wire [VALUE_W-1:0] pl_ms_mask;
  wire [DNB_PRI_W-1:0] pl_ms_priority;
  wire [DNB_RID_W-1:0] pl_ms_rule_id;
  wire pl_ms_version;
  wire pl_ms_poison;
  wire [DNB_STATE_W-1:0] pl_ms_state;
  wire [BANKS-1:0] pl_ms_bank_en;
  wire pl_ms_pair;
  wire pl_ss_req;
  wire pl_ss_we;
  wire [ENTRY_AW-1:0] pl_ss_addr;
  wire [CONTENT_W-1:0] pl_ss_wdata;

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
      .pl_scale_start     (pl_scale_start),
      .pl_scale_entries   (expand_count),
      .pl_scale_free      (free_rows),
      .pl_done            (pl_done),
      .pl_status          (pl_status),
      .pl_moves           (pl_moves),
      .pl_idle            (pl_idle),
      .ue_sc_repair_wait  (pl_repair_wait),
      .sc_ue_hard_fault   (sc_ue_hard_fault),
      .ta_ovl_hit         (ta_ovl_hit),
      .ta_ovl_prec        (ta_ovl_prec),
      .ta_ovl_err         (ta_ovl_err),
      .ta_err_any         (ta_err_any),
      .ta_row_free        (ta_row_free),
      .ta_row_rule_id     (ta_row_rule_id),
      .ta_row_error       (ta_row_error),
      .ue_ms_req          (pl_ms_req),
      .ue_ms_op           (pl_ms_op),
      .ue_ms_row          (pl_ms_row),
      .ue_ms_src_row      (pl_ms_src_row),
      .ue_ms_value        (pl_ms_value),
      .ue_ms_mask         (pl_ms_mask),
      .ue_ms_priority     (pl_ms_priority),
      .ue_ms_rule_id      (pl_ms_rule_id),
      .ue_ms_version      (pl_ms_version),
      .ue_ms_poison       (pl_ms_poison),
      .ue_ms_state        (pl_ms_state),
      .ue_ms_bank_en      (pl_ms_bank_en),
      .ue_ms_pair         (pl_ms_pair),
      .ms_ue_gnt          (ms_ue_gnt),
      .ms_ue_rsp_valid    (ms_ue_rsp_valid),
      .ue_ss_req          (pl_ss_req),
      .ue_ss_we           (pl_ss_we),
      .ue_ss_addr         (pl_ss_addr),
      .ue_ss_wdata        (pl_ss_wdata),
      .ss_ue_ack          (ss_ue_ack),
      .ss_ue_rvalid       (ss_ue_rvalid),
      .ss_ue_rdata        (ss_ue_rdata),
      .ss_ue_uncorrectable(ss_ue_uncorrectable)
  );

  assign pfx_next = (state == ST_NEXT) && pfx_valid;

  // ===========================================================================
  // Phase pin and unpin in place
  // ===========================================================================
  wire pn_done;
  wire [1:0] pn_status;
  wire pn_idle;
  wire pn_start = (state == ST_PIN) && pn_idle;
  wire pn_repair_wait;

  wire pn_ms_req;
  wire [ENTRY_AW-1:0] pn_ms_row;
  wire [VALUE_W-1:0] pn_ms_value;
  wire [VALUE_W-1:0] pn_ms_mask;
  wire [DNB_PRI_W-1:0] pn_ms_priority;
  wire [DNB_RID_W-1:0] pn_ms_rule_id;
  wire pn_ms_version;
  wire pn_ms_poison;
  wire [DNB_STATE_W-1:0] pn_ms_state;
  wire pn_ms_pair;
  wire pn_ss_req;
  wire pn_ss_we;
  wire [ENTRY_AW-1:0] pn_ss_addr;
  wire [CONTENT_W-1:0] pn_ss_wdata;

  // A PLACE pins the live version, an UNPIN releases the version it names
  dnb_ue_pin #(
      .BANKS(BANKS),
      .ROWS (ROWS),
      .KEY_W(KEY_W)
  ) u_pin (
      .clk                (clk),
      .rst_n              (rst_n),
      .pn_start           (pn_start),
      .pn_set             (is_place),
      .pn_phase           (phase_q),
      .pn_rule_id         (rule_id_q),
      .pn_version         (is_place ? ~version_q : svc_version_q),
      .pn_done            (pn_done),
      .pn_status          (pn_status),
      .pn_idle            (pn_idle),
      .pn_repair_wait     (pn_repair_wait),
      .pn_base_take       (pn_base_take),
      .pn_base_value      (pn_base_value),
      .pn_base_mask       (pn_base_mask),
      .pn_base_priority   (pn_base_priority),
      .hu_bank_bind       (hu_bank_bind),
      .ta_err_any         (ta_err_any),
      .ta_row_free        (ta_row_free),
      .ta_row_rule_id     (ta_row_rule_id),
      .ta_row_version     (ta_row_version),
      .ta_row_state       (ta_row_state),
      .ta_row_error       (ta_row_error),
      .sc_ue_hard_fault   (sc_ue_hard_fault),
      .pn_ms_req          (pn_ms_req),
      .pn_ms_row          (pn_ms_row),
      .pn_ms_value        (pn_ms_value),
      .pn_ms_mask         (pn_ms_mask),
      .pn_ms_priority     (pn_ms_priority),
      .pn_ms_rule_id      (pn_ms_rule_id),
      .pn_ms_version      (pn_ms_version),
      .pn_ms_poison       (pn_ms_poison),
      .pn_ms_state        (pn_ms_state),
      .pn_ms_pair         (pn_ms_pair),
      .ms_ue_gnt          (ms_ue_gnt),
      .pn_ss_req          (pn_ss_req),
      .pn_ss_we           (pn_ss_we),
      .pn_ss_addr         (pn_ss_addr),
      .pn_ss_wdata        (pn_ss_wdata),
      .ss_ue_ack          (ss_ue_ack),
      .ss_ue_rvalid       (ss_ue_rvalid),
      .ss_ue_rdata        (ss_ue_rdata),
      .ss_ue_uncorrectable(ss_ue_uncorrectable)
  );

  // ===========================================================================
  // Scheduler and shadow store ports
  // ===========================================================================
  // The pin unit and the placement unit never work at the same time.
  wire pin_owns = !pn_idle;

  assign ue_ms_req      = pin_owns ? pn_ms_req : pl_ms_req;
  assign ue_ms_op       = pin_owns ? DNB_OP_WRITE : pl_ms_op;
  assign ue_ms_row      = pin_owns ? pn_ms_row : pl_ms_row;
  assign ue_ms_src_row  = pin_owns ? {ENTRY_AW{1'b0}} : pl_ms_src_row;
  assign ue_ms_value    = pin_owns ? pn_ms_value : pl_ms_value;
  assign ue_ms_mask     = pin_owns ? pn_ms_mask : pl_ms_mask;
  assign ue_ms_priority = pin_owns ? pn_ms_priority : pl_ms_priority;
  assign ue_ms_rule_id  = pin_owns ? pn_ms_rule_id : pl_ms_rule_id;
  assign ue_ms_version  = pin_owns ? pn_ms_version : pl_ms_version;
  assign ue_ms_poison   = pin_owns ? pn_ms_poison : pl_ms_poison;
  assign ue_ms_state    = pin_owns ? pn_ms_state : pl_ms_state;
  assign ue_ms_bank_en  = pin_owns ? {BANKS{1'b0}} : pl_ms_bank_en;
  assign ue_ms_pair     = pin_owns ? pn_ms_pair : pl_ms_pair;

  assign ue_ss_req   = pin_owns ? pn_ss_req : pl_ss_req;
  assign ue_ss_we    = pin_owns ? pn_ss_we : pl_ss_we;
  assign ue_ss_addr  = pin_owns ? pn_ss_addr : pl_ss_addr;
  assign ue_ss_wdata = pin_owns ? pn_ss_wdata : pl_ss_wdata;

  assign ue_sc_repair_wait = pl_repair_wait || pn_repair_wait;

  // ===========================================================================
  // Rule table words
  // ===========================================================================
  wire [DNB_RTF_W-1:0] src_encoding = {src_code, src_layer, src_mode};
  wire [DNB_RTF_W-1:0] dst_encoding = {dst_code, dst_layer, dst_mode};

  reg [DNB_RT_DATA_W-1:0] table_word;
  reg [DNB_RT_DATA_W-1:0] pend_word;
  reg [DNB_RT_DATA_W-1:0] settle_word;

  always @(*) begin
    // INSERT and MODIFY
    table_word = {DNB_RT_DATA_W{1'b0}};
    table_word[DNB_RT_IN_USE] = 1'b1;
    table_word[DNB_RT_VERSION] = version_q;
    table_word[DNB_RT_PROFILE+:2] = profile_q;
    table_word[DNB_RT_ENTRIES+:COUNT_W] = count_q;
    table_word[DNB_RT_SRC+:DNB_RTF_W] = src_encoding;
    table_word[DNB_RT_DST+:DNB_RTF_W] = dst_encoding;

    // PLACE, live fields as read
    pend_word = table_q;
    pend_word[DNB_RT_PEND_VERSION] = version_q;
    pend_word[DNB_RT_PEND_SRC+:DNB_RTF_W] = src_encoding;
    pend_word[DNB_RT_PEND_DST+:DNB_RTF_W] = dst_encoding;
    pend_word[DNB_RT_PEND_ENTRIES+:COUNT_W] = count_q;

    // SETTLE
    settle_word = table_q;
    settle_word[DNB_RT_VERSION] = table_q[DNB_RT_PEND_VERSION];
    settle_word[DNB_RT_SRC+:DNB_RTF_W] = table_q[DNB_RT_PEND_SRC+:DNB_RTF_W];
    settle_word[DNB_RT_DST+:DNB_RTF_W] = table_q[DNB_RT_PEND_DST+:DNB_RTF_W];
    settle_word[DNB_RT_ENTRIES+:COUNT_W] = table_q[DNB_RT_PEND_ENTRIES+:COUNT_W];
    settle_word[DNB_RT_PEND_VERSION] = 1'b0;
    settle_word[DNB_RT_PEND_SRC+:DNB_RTF_W] = {DNB_RTF_W{1'b0}};
    settle_word[DNB_RT_PEND_DST+:DNB_RTF_W] = {DNB_RTF_W{1'b0}};
    settle_word[DNB_RT_PEND_ENTRIES+:COUNT_W] = {COUNT_W{1'b0}};
  end

  // ===========================================================================
  // Action, counter and rule table requests
  // ===========================================================================
  reg as_done_q;
  reg as_bad_q;
  reg hc_done_q;
  reg rt_done_q;
  reg live_write_q;

  // A PLACE reads the live action word and writes it under the new version
  assign ue_rt_addr     = rule_id_q;
  assign ue_as_we       = !copy_read_q;
  assign ue_as_addr     = {version_q ^ copy_read_q, rule_id_q};
  assign ue_as_wdata    = action_q;
  assign ue_hc_clear_id = rule_id_q;

  assign ue_sc_cmd_rule_id = rule_id_q;
  assign ue_sc_cmd_version = version_q;

  // Rule table writes that set live fields, reported to the sequencer
  wire rt_written = ue_rt_req && rt_ue_ack && ue_rt_we;
  wire [1:0] upd_src_mode = ue_rt_wdata[DNB_RT_SRC+DNB_RTF_MODE+:2];
  wire [1:0] upd_dst_mode = ue_rt_wdata[DNB_RT_DST+DNB_RTF_MODE+:2];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ue_rs_rule_upd       <= 1'b0;
      ue_rs_rule_upd_id    <= {DNB_RID_W{1'b0}};
      ue_rs_rule_upd_coded <= 1'b0;
    end else begin
      ue_rs_rule_upd <= rt_written && live_write_q;
      if (rt_written && live_write_q) begin
        ue_rs_rule_upd_id    <= rule_id_q;
        ue_rs_rule_upd_coded <= ue_rt_wdata[DNB_RT_IN_USE]
                              && (upd_src_mode == DNB_PM_CODED || upd_dst_mode == DNB_PM_CODED);
      end
    end
  end

  // ===========================================================================
  // Completion
  // ===========================================================================
  reg [3:0] status_q;
  reg [7:0] reason_q;
  reg [COUNT_W-1:0] entries_q;
  reg hard_fault_q;
  reg [DRAIN_W-1:0] drain_q;

  assign ue_hu_cmd_ready   = ms_init_done && (state == ST_IDLE);
  assign ue_hu_cpl_valid   = (state == ST_CPL) && !svc_q;
  assign ue_hu_cpl_status  = status_q;
  assign ue_hu_cpl_reason  = reason_q;
  assign ue_hu_cpl_entries = entries_q;
  assign ue_hu_cpl_moves   = pl_moves;
  assign ue_hu_hard_fault  = ue_hu_cpl_valid && hu_ue_cpl_ready && hard_fault_q;
  assign ue_hu_idle        = (state == ST_IDLE);

  assign ue_rs_done       = (state == ST_CPL) && svc_q;
  assign ue_rs_status     = status_q;
  assign ue_rs_hard_fault = ue_rs_done && hard_fault_q;
  assign ue_rs_entries    = entries_q;
  assign ue_rs_moves      = pl_moves;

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
      live_write_q      <= 1'b0;
      ue_as_req         <= 1'b0;
      copy_read_q       <= 1'b0;
      ue_hc_clear_req   <= 1'b0;
      as_done_q         <= 1'b0;
      as_bad_q          <= 1'b0;
      hc_done_q         <= 1'b0;
      rt_done_q         <= 1'b0;
      ue_sc_cmd_active  <= 1'b0;
      status_q          <= DNB_CS_OK;
      reason_q          <= DNB_CR_NONE;
      ue_hu_cpl_rule_id <= {DNB_RID_W{1'b0}};
      entries_q         <= {COUNT_W{1'b0}};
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
        as_bad_q  <= copy_read_q && as_ue_uncorrectable;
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
            status_q          <= DNB_CS_OK;
            reason_q          <= DNB_CR_NONE;
            entries_q         <= {COUNT_W{1'b0}};
            hard_fault_q      <= 1'b0;
          end else if (svc_take) begin
            status_q     <= DNB_CS_OK;
            reason_q     <= DNB_CR_NONE;
            entries_q    <= {COUNT_W{1'b0}};
            hard_fault_q <= 1'b0;
            count_q      <= {COUNT_W{1'b0}};
            case (rs_ue_op)
              DNB_RS_OP_RETIRE: begin
                state           <= ST_BCAST;
                bcast_op_q      <= DNB_OP_RETIRE;
                bcast_version_q <= rs_ue_version;
                bcast_then_q    <= THEN_CPL;
              end
              DNB_RS_OP_UNPIN: begin
                state <= ST_PIN;
              end
              default: begin
                state <= ST_TABLE_READ;
              end
            endcase
          end
        end

        // Checks 1 to 9 on the registered record
        ST_CHECK: begin
          if (check_reason != DNB_CR_NONE) begin
            state    <= ST_CPL;
            status_q <= DNB_CS_MALFORMED;
            reason_q <= check_reason;
          end else if (is_delete) begin
            state <= ST_TABLE_READ;
          end else begin
            state <= ST_CODE_SRC;
          end
        end

        ST_CODE_SRC: begin
          if (src_coded && !code_entry_ok) begin
            state    <= ST_CPL;
            status_q <= DNB_CS_MALFORMED;
            reason_q <= DNB_CR_CODE_TABLE;
          end else begin
            state <= ST_CODE_DST;
          end
        end

        ST_CODE_DST: begin
          if (dst_coded && !code_entry_ok) begin
            state    <= ST_CPL;
            status_q <= DNB_CS_MALFORMED;
            reason_q <= DNB_CR_CODE_TABLE;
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
            state    <= ST_CPL;
            status_q <= DNB_CS_UNCORRECTABLE;
          end else if (is_settle) begin
            state        <= ST_TABLE_WRITE;
            ue_rt_req    <= 1'b1;
            ue_rt_we     <= 1'b1;
            ue_rt_wdata  <= settle_word;
            live_write_q <= 1'b1;
            rt_done_q    <= 1'b0;
          end else if (is_place) begin
            state     <= ST_PIN;
            version_q <= ~table_version;
          end else if (is_insert && table_in_use) begin
            state    <= ST_CPL;
            status_q <= DNB_CS_EXISTS;
          end else if (!is_insert && !table_in_use) begin
            state    <= ST_CPL;
            status_q <= DNB_CS_NOT_FOUND;
          end else if (is_modify && table_profile != profile_q) begin
            state    <= ST_CPL;
            status_q <= DNB_CS_MALFORMED;
            reason_q <= DNB_CR_PROFILE_CHANGE;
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

        // Old rows of a PLACE pinned, or the rows of an UNPIN released
        ST_PIN: begin
          if (pn_idle) begin
            state <= ST_PIN_WAIT;
          end
        end

        ST_PIN_WAIT: begin
          if (pn_done) begin
            if (pn_status == PN_HARD_FAULT) begin
              state        <= ST_CPL;
              status_q     <= DNB_CS_UNCORRECTABLE;
              hard_fault_q <= 1'b1;
            end else if (is_unpin) begin
              state    <= ST_CPL;
              status_q <= (pn_status == PN_BAD_SHADOW) ? DNB_CS_UNCORRECTABLE : DNB_CS_OK;
            end else if (pn_status == PN_OK && value_seen_q) begin
              state <= ST_EXPAND;
            end else begin
              // No usable shadow word, nothing of the new version written
              state           <= ST_BCAST;
              status_q        <= DNB_CS_UNCORRECTABLE;
              bcast_op_q      <= DNB_OP_RETIRE;
              bcast_version_q <= version_q;
              bcast_then_q    <= THEN_CPL;
            end
          end
        end

        ST_EXPAND: begin
          state     <= ST_COUNT;
          bank_en_q <= profile_banks;
        end

        // Check 15, the free counts have settled since the last slot
        ST_COUNT: begin
          if (count_valid) begin
            count_q <= expand_count;
            if (table_full) begin
              state    <= ST_CPL;
              status_q <= DNB_CS_TABLE_FULL;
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
                  state           <= is_place ? ST_COPY : ST_FINISH;
                  ue_as_req       <= 1'b1;
                  copy_read_q     <= is_place;
                  ue_hc_clear_req <= is_insert;
                  as_done_q       <= 1'b0;
                  hc_done_q       <= !is_insert;
                end else begin
                  state <= ST_NEXT;
                end
              end
              PL_HARD_FAULT: begin
                state        <= ST_PURGE;
                status_q     <= DNB_CS_UNCORRECTABLE;
                hard_fault_q <= 1'b1;
              end
              PL_NO_SLOT, PL_BAD_SHADOW: begin
                // Rollback of the rule's own entries
                state           <= ST_BCAST;
                bcast_op_q      <= DNB_OP_RETIRE;
                bcast_version_q <= version_q;
                bcast_then_q    <= THEN_CPL;
                status_q        <= (pl_status == PL_NO_SLOT) ? DNB_CS_NO_SLOT : DNB_CS_UNCORRECTABLE;
              end
              default: begin
                state <= ST_CPL;
              end
            endcase
          end
        end

        // Live action word read, then written under the new version
        ST_COPY: begin
          if (as_done_q) begin
            if (as_bad_q) begin
              state           <= ST_BCAST;
              status_q        <= DNB_CS_UNCORRECTABLE;
              bcast_op_q      <= DNB_OP_RETIRE;
              bcast_version_q <= version_q;
              bcast_then_q    <= THEN_CPL;
            end else begin
              state       <= ST_FINISH;
              ue_as_req   <= 1'b1;
              copy_read_q <= 1'b0;
              as_done_q   <= 1'b0;
            end
          end
        end

        // Action word and counter clear before the commit
        ST_FINISH: begin
          if (as_done_q && hc_done_q) begin
            if (is_place) begin
              state        <= ST_PEND_WRITE;
              ue_rt_req    <= 1'b1;
              ue_rt_we     <= 1'b1;
              ue_rt_wdata  <= pend_word;
              live_write_q <= 1'b0;
              rt_done_q    <= 1'b0;
            end else begin
              state           <= ST_BCAST;
              bcast_op_q      <= is_insert ? DNB_OP_COMMIT : DNB_OP_SWAP;
              bcast_version_q <= version_q;
              bcast_then_q    <= THEN_TABLE;
            end
          end
        end

        // Pending fields of a PLACE, written before its commit
        ST_PEND_WRITE: begin
          if (rt_done_q) begin
            state           <= ST_BCAST;
            bcast_op_q      <= DNB_OP_COMMIT;
            bcast_version_q <= version_q;
            bcast_then_q    <= THEN_PLACED;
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
              // A DELETE or RETIRE that did not retire leaves the rows as
              // they were. The entries written by the command are freed row
              // by row.
              state        <= (is_delete || is_retire) ? ST_CPL : ST_PURGE;
              status_q     <= DNB_CS_UNCORRECTABLE;
              hard_fault_q <= 1'b1;
            end else if (bcast_then_q == THEN_TABLE) begin
              state        <= ST_TABLE_WRITE;
              ue_rt_req    <= 1'b1;
              ue_rt_we     <= 1'b1;
              ue_rt_wdata  <= is_delete ? {{(DNB_RT_DATA_W - 2) {1'b0}}, version_q, 1'b0} : table_word;
              live_write_q <= 1'b1;
              rt_done_q    <= 1'b0;
              drain_q      <= {DRAIN_W{1'b0}};
            end else begin
              state <= ST_CPL;
              if (bcast_then_q == THEN_PLACED) begin
                entries_q <= count_q;
              end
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
            state     <= ST_CPL;
            entries_q <= (is_delete || svc_q) ? {COUNT_W{1'b0}} : count_q;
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

        // A service operation ends with the one-cycle done
        ST_CPL: begin
          if (svc_q || hu_ue_cpl_ready) begin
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
