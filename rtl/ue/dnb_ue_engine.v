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
    rs_ue_first,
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
  localparam COUNT_W = DNB_UE_COUNT_W;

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
  output wire [DNB_RID_W-1:0] ue_hu_cpl_rule_id;
  output wire [COUNT_W-1:0] ue_hu_cpl_entries;
  output wire [15:0] ue_hu_cpl_moves;
  input wire hu_ue_cpl_ready;
  output wire ue_hu_hard_fault;
  output wire ue_hu_idle;

  // Re-encode sequencer
  input wire rs_ue_req;
  input wire [1:0] rs_ue_op;
  input wire rs_ue_first;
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
  output wire ue_rs_rule_upd;
  output wire [DNB_RID_W-1:0] ue_rs_rule_upd_id;
  output wire ue_rs_rule_upd_coded;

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
  output wire ue_as_req;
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
  output wire ue_rt_req;
  output wire ue_rt_we;
  output wire [DNB_RID_W-1:0] ue_rt_addr;
  output wire [DNB_RT_DATA_W-1:0] ue_rt_wdata;
  input wire rt_ue_ack;
  input wire rt_ue_rvalid;
  input wire [DNB_RT_DATA_W-1:0] rt_ue_rdata;
  // verilator lint_off UNUSEDSIGNAL
  input wire rt_ue_corrected;
  // verilator lint_on UNUSEDSIGNAL
  input wire rt_ue_uncorrectable;

  // Hit counters
  output wire ue_hc_clear_req;
  output wire [DNB_RID_W-1:0] ue_hc_clear_id;
  input wire hc_ue_clear_ack;

  // Error manager
  output wire ue_sc_repair_wait;
  output wire ue_sc_cmd_active;
  output wire [DNB_RID_W-1:0] ue_sc_cmd_rule_id;
  output wire ue_sc_cmd_version;
  input wire sc_ue_hard_fault;

  // ===========================================================================
  // Command registers, checks 1 to 10
  // ===========================================================================
  wire take;
  wire svc_take;
  wire place_read;
  wire [1:0] table_profile;
  wire action_copy;
  wire code_dst;
  wire code_entry_ok;

  wire svc_q;
  wire svc_version_q;
  wire phase_q;
  wire [1:0] profile_q;
  wire [DNB_RID_W-1:0] rule_id_q;
  wire [DNB_PRI_W-1:0] priority_q;
  wire [DNB_ACT_W-1:0] action_q;
  wire [VALUE_W-1:0] value_q;
  wire [VALUE_W-1:0] mask_q;
  wire value_seen_q;
  wire is_insert;
  wire is_delete;
  wire is_modify;
  wire is_place;
  wire is_retire;
  wire is_unpin;
  wire is_settle;
  wire is_ipv6;

  wire [VALUE_W-1:0] fill4;
  wire [VALUE_W-1:0] fill6;
  wire [7:0] check_reason;
  wire [15:0] src_lo;
  wire [15:0] src_hi;
  wire [1:0] src_mode;
  wire src_layer;
  wire [6:0] src_code;
  wire [15:0] dst_lo;
  wire [15:0] dst_hi;
  wire [1:0] dst_mode;
  wire dst_layer;
  wire [6:0] dst_code;
  wire src_coded;
  wire dst_coded;
  wire [DNB_RTF_W-1:0] src_encoding;
  wire [DNB_RTF_W-1:0] dst_encoding;

  wire pn_base_take;
  wire [VALUE_W-1:0] pn_base_value;
  wire [VALUE_W-1:0] pn_base_mask;
  wire [DNB_PRI_W-1:0] pn_base_priority;

  dnb_ue_intake #(
      .KEY_W (KEY_W),
      .PORT_W(PORT_W)
  ) u_intake (
      .clk             (clk),
      .rst_n           (rst_n),
      .take            (take),
      .svc_take        (svc_take),
      .hu_ue_cmd       (hu_ue_cmd),
      .rs_ue_op        (rs_ue_op),
      .rs_ue_rule_id   (rs_ue_rule_id),
      .rs_ue_version   (rs_ue_version),
      .rs_ue_phase     (rs_ue_phase),
      .rs_ue_src       (rs_ue_src),
      .rs_ue_dst       (rs_ue_dst),
      .place_read      (place_read),
      .table_profile   (table_profile),
      .pn_base_take    (pn_base_take),
      .pn_base_value   (pn_base_value),
      .pn_base_mask    (pn_base_mask),
      .pn_base_priority(pn_base_priority),
      .action_copy     (action_copy),
      .as_ue_rdata     (as_ue_rdata),
      .svc_q           (svc_q),
      .svc_version_q   (svc_version_q),
      .phase_q         (phase_q),
      .profile_q       (profile_q),
      .rule_id_q       (rule_id_q),
      .priority_q      (priority_q),
      .action_q        (action_q),
      .value_q         (value_q),
      .mask_q          (mask_q),
      .value_seen_q    (value_seen_q),
      .is_insert       (is_insert),
      .is_delete       (is_delete),
      .is_modify       (is_modify),
      .is_place        (is_place),
      .is_retire       (is_retire),
      .is_unpin        (is_unpin),
      .is_settle       (is_settle),
      .is_ipv6         (is_ipv6),
      .fill4           (fill4),
      .fill6           (fill6),
      .check_reason    (check_reason),
      .src_lo          (src_lo),
      .src_hi          (src_hi),
      .src_mode        (src_mode),
      .src_layer       (src_layer),
      .src_code        (src_code),
      .dst_lo          (dst_lo),
      .dst_hi          (dst_hi),
      .dst_mode        (dst_mode),
      .dst_layer       (dst_layer),
      .dst_code        (dst_code),
      .src_coded       (src_coded),
      .dst_coded       (dst_coded),
      .src_encoding    (src_encoding),
      .dst_encoding    (dst_encoding),
      .code_dst        (code_dst),
      .code_entry_ok   (code_entry_ok),
      .ue_re_field     (ue_re_field),
      .ue_re_layer     (ue_re_layer),
      .ue_re_slot      (ue_re_slot),
      .re_ue_lo        (re_ue_lo),
      .re_ue_hi        (re_ue_hi),
      .re_ue_valid     (re_ue_valid),
      .re_ue_parity_err(re_ue_parity_err)
  );

  // ===========================================================================
  // Expansion and free rows, check 15
  // ===========================================================================
  wire expand_start;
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

  // Entry of the next placement, taken with its prefix pair
  reg [VALUE_W-1:0] ent_value_q;
  reg [VALUE_W-1:0] ent_mask_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ent_value_q <= {VALUE_W{1'b0}};
      ent_mask_q  <= {VALUE_W{1'b0}};
    end else if (pfx_next) begin
      ent_value_q <= entry_value;
      ent_mask_q  <= entry_mask;
    end
  end

  // ===========================================================================
  // Command sequence, requests and completion
  // ===========================================================================
  wire [BANKS-1:0] bank_en_q;
  wire version_q;
  wire [DNB_OP_W-1:0] bcast_op_q;
  wire bcast_version_q;

  wire pl_done;
  wire [1:0] pl_status;
  wire [15:0] pl_moves;
  wire pl_idle;
  wire pl_place;
  wire pl_bcast;
  wire pl_purge;
  wire pl_scale_start;

  wire pn_done;
  wire [1:0] pn_status;
  wire pn_idle;
  wire pn_start;

  dnb_ue_control #(
      .BANKS(BANKS)
  ) u_control (
      .clk                 (clk),
      .rst_n               (rst_n),
      .ms_init_done        (ms_init_done),
      .hu_ue_cmd_valid     (hu_ue_cmd_valid),
      .cmd_rule_id         (hu_ue_cmd[DNB_CMDF_RULE_ID+:DNB_RID_W]),
      .ue_hu_cmd_ready     (ue_hu_cmd_ready),
      .ue_hu_cpl_valid     (ue_hu_cpl_valid),
      .ue_hu_cpl_status    (ue_hu_cpl_status),
      .ue_hu_cpl_reason    (ue_hu_cpl_reason),
      .ue_hu_cpl_rule_id   (ue_hu_cpl_rule_id),
      .ue_hu_cpl_entries   (ue_hu_cpl_entries),
      .hu_ue_cpl_ready     (hu_ue_cpl_ready),
      .ue_hu_hard_fault    (ue_hu_hard_fault),
      .ue_hu_idle          (ue_hu_idle),
      .rs_ue_req           (rs_ue_req),
      .rs_ue_op            (rs_ue_op),
      .rs_ue_version       (rs_ue_version),
      .ue_rs_done          (ue_rs_done),
      .ue_rs_status        (ue_rs_status),
      .ue_rs_hard_fault    (ue_rs_hard_fault),
      .ue_rs_entries       (ue_rs_entries),
      .ue_rs_rule_upd      (ue_rs_rule_upd),
      .ue_rs_rule_upd_id   (ue_rs_rule_upd_id),
      .ue_rs_rule_upd_coded(ue_rs_rule_upd_coded),
      .take                (take),
      .svc_take            (svc_take),
      .svc_q               (svc_q),
      .profile_q           (profile_q),
      .rule_id_q           (rule_id_q),
      .action_q            (action_q),
      .value_seen_q        (value_seen_q),
      .is_insert           (is_insert),
      .is_delete           (is_delete),
      .is_modify           (is_modify),
      .is_place            (is_place),
      .is_retire           (is_retire),
      .is_unpin            (is_unpin),
      .is_settle           (is_settle),
      .check_reason        (check_reason),
      .src_coded           (src_coded),
      .dst_coded           (dst_coded),
      .src_encoding        (src_encoding),
      .dst_encoding        (dst_encoding),
      .code_dst            (code_dst),
      .code_entry_ok       (code_entry_ok),
      .place_read          (place_read),
      .table_profile       (table_profile),
      .action_copy         (action_copy),
      .expand_start        (expand_start),
      .count_valid         (count_valid),
      .expand_count        (expand_count),
      .table_full          (table_full),
      .pfx_valid           (pfx_valid),
      .pfx_last            (pfx_last),
      .pfx_next            (pfx_next),
      .profile_banks       (profile_banks),
      .bank_en_q           (bank_en_q),
      .version_q           (version_q),
      .bcast_op_q          (bcast_op_q),
      .bcast_version_q     (bcast_version_q),
      .pl_place            (pl_place),
      .pl_bcast            (pl_bcast),
      .pl_purge            (pl_purge),
      .pl_scale_start      (pl_scale_start),
      .pl_done             (pl_done),
      .pl_status           (pl_status),
      .pl_idle             (pl_idle),
      .pn_start            (pn_start),
      .pn_done             (pn_done),
      .pn_status           (pn_status),
      .pn_idle             (pn_idle),
      .ue_as_req           (ue_as_req),
      .ue_as_we            (ue_as_we),
      .ue_as_addr          (ue_as_addr),
      .ue_as_wdata         (ue_as_wdata),
      .as_ue_ack           (as_ue_ack),
      .as_ue_uncorrectable (as_ue_uncorrectable),
      .ue_rt_req           (ue_rt_req),
      .ue_rt_we            (ue_rt_we),
      .ue_rt_addr          (ue_rt_addr),
      .ue_rt_wdata         (ue_rt_wdata),
      .rt_ue_ack           (rt_ue_ack),
      .rt_ue_rvalid        (rt_ue_rvalid),
      .rt_ue_rdata         (rt_ue_rdata),
      .rt_ue_uncorrectable (rt_ue_uncorrectable),
      .ue_hc_clear_req     (ue_hc_clear_req),
      .ue_hc_clear_id      (ue_hc_clear_id),
      .hc_ue_clear_ack     (hc_ue_clear_ack),
      .ue_sc_cmd_active    (ue_sc_cmd_active),
      .ue_sc_cmd_rule_id   (ue_sc_cmd_rule_id),
      .ue_sc_cmd_version   (ue_sc_cmd_version)
  );

  assign ue_hu_cpl_moves = pl_moves;
  assign ue_rs_moves     = pl_moves;

  // ===========================================================================
  // Placement and broadcasts
  // ===========================================================================
  // Every take starts a placement. The move budget lasts the command, which
  // for a REENCODE spans its PLACE operations from the first.
  wire pl_clear = take || svc_take;
  wire pl_budget_clear = take || (svc_take && (rs_ue_op == DNB_RS_OP_PLACE) && rs_ue_first);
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
      .pl_budget_clear    (pl_budget_clear),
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

  // ===========================================================================
  // Phase pin and unpin in place
  // ===========================================================================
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

endmodule
