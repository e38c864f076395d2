// =============================================================================
// dnb_acl_top.v : Danube-ACL classifier top level
// =============================================================================

module dnb_acl_top #(
    // Rows per bank, fewer only in the reduced-size layout build
    parameter ROWS = 128
) (
    input  wire          clk,
    input  wire          rst_n,
    output wire          irq,

    // Parser bundle
    input  wire          key_valid,
    output wire          key_ready,
    input  wire          key_ip_version,
    input  wire          key_direction,
    input  wire [127:0]  key_src_addr,
    input  wire [127:0]  key_dst_addr,
    input  wire [15:0]   key_src_port,
    input  wire [15:0]   key_dst_port,
    input  wire [7:0]    key_protocol,
    input  wire [5:0]    key_tcp_flags,
    input  wire [1:0]    key_frag_flags,
    input  wire [3:0]    key_ingress_port,
    input  wire [3:0]    key_egress_port,
    input  wire [11:0]   key_vlan_id,
    input  wire [2:0]    key_vlan_pri,
    input  wire [15:0]   key_frame_len,
    input  wire [15:0]   key_tag,

    // Results
    output wire          res_valid,
    output wire [15:0]   res_tag,
    output wire [1:0]    res_profile,
    output wire          res_hit,
    output wire [9:0]    res_rule_id,
    output wire [31:0]   res_action,
    output wire          res_error,

    // APB4 completer
    input  wire          apb_psel,
    input  wire          apb_penable,
    input  wire          apb_pwrite,
    input  wire [11:0]   apb_paddr,
    input  wire [31:0]   apb_pwdata,
    input  wire [3:0]    apb_pstrb,
    input  wire [2:0]    apb_pprot,
    output wire [31:0]   apb_prdata,
    output wire          apb_pready,
    output wire          apb_pslverr,

    // AXI4 manager
    output wire [3:0]    axi_awid,
    output wire [39:0]   axi_awaddr,
    output wire [7:0]    axi_awlen,
    output wire [2:0]    axi_awsize,
    output wire [1:0]    axi_awburst,
    output wire          axi_awvalid,
    input  wire          axi_awready,
    output wire [63:0]   axi_wdata,
    output wire [7:0]    axi_wstrb,
    output wire          axi_wlast,
    output wire          axi_wvalid,
    input  wire          axi_wready,
    input  wire [3:0]    axi_bid,
    input  wire [1:0]    axi_bresp,
    input  wire          axi_bvalid,
    output wire          axi_bready,
    output wire [3:0]    axi_arid,
    output wire [39:0]   axi_araddr,
    output wire [7:0]    axi_arlen,
    output wire [2:0]    axi_arsize,
    output wire [1:0]    axi_arburst,
    output wire          axi_arvalid,
    input  wire          axi_arready,
    input  wire [3:0]    axi_rid,
    input  wire [63:0]   axi_rdata,
    input  wire [1:0]    axi_rresp,
    input  wire          axi_rlast,
    input  wire          axi_rvalid,
    output wire          axi_rready
);

`include "dnb_params.vh"
`include "dnb_key_defs.vh"
`include "dnb_entry_defs.vh"
`include "dnb_cmd_defs.vh"

  localparam ENTRY_BITS = DNB_BANKS * ROWS;

  // ===========================================================================
  // Reset
  // ===========================================================================
  wire                              rst_sync_n;

  dnb_rst_sync u_rst_sync (
      .clk     (clk),
      .rst_n_i (rst_n),
      .rst_n_o (rst_sync_n)
  );

  // ===========================================================================
  // Interconnect
  // ===========================================================================

  // Scheduler
  wire [9:0]                        ms_slot_vec;
  wire                              ms_init_done;
  wire [DNB_OP_W-1:0]               ms_ta_op;
  wire [DNB_ENTRY_AW-1:0]           ms_ta_row;
  wire [DNB_ENTRY_AW-1:0]           ms_ta_src_row;
  wire [DNB_KEY6_W-1:0]             ms_ta_value;
  wire [DNB_KEY6_W-1:0]             ms_ta_mask;
  wire [DNB_PRI_W-1:0]              ms_ta_priority;
  wire [DNB_RID_W-1:0]              ms_ta_rule_id;
  wire                              ms_ta_version;
  wire                              ms_ta_poison;
  wire [DNB_STATE_W-1:0]            ms_ta_state;
  wire [DNB_BANKS-1:0]              ms_ta_bank_en;
  wire                              ms_ta_pair;
  wire [DNB_KEY6_W-1:0]             ms_ta_ovl_one;
  wire [DNB_KEY6_W-1:0]             ms_ta_ovl_zero;
  wire [DNB_BANKS-1:0]              ms_ta_ovl_bank;
  wire                              ms_hu_gnt;
  wire                              ms_hu_rsp_valid;
  wire                              ms_ue_gnt;
  wire                              ms_ue_rsp_valid;
  wire                              ms_sc_gnt;
  wire                              ms_sc_rsp_valid;

  // Key builder and range encoder
  wire [DNB_PORT_W-1:0]             kb_src_port_s0;
  wire [DNB_PORT_W-1:0]             kb_dst_port_s0;
  wire                              kb_valid_s0;
  wire [DNB_BANKS*DNB_KEY_W-1:0]    kb_ta_key_s2;
  wire [DNB_BANKS-1:0]              kb_ta_bank_en_s2;
  wire                              kb_ta_pair_s2;
  wire [DNB_SIDE_W-1:0]             kb_side_s3;
  wire                              re_phase;
  wire                              re_phase_s1;
  wire [DNB_CODE_W-1:0]             re_src_code0_s2_d;
  wire [DNB_CODE_W-1:0]             re_src_code1_s2_d;
  wire [DNB_CODE_W-1:0]             re_dst_code0_s2_d;
  wire [DNB_CODE_W-1:0]             re_dst_code1_s2_d;
  wire [3:0]                        re_layer_err_s1;

  // Array
  wire [ENTRY_BITS-1:0]             ta_hit_s3;
  wire                              ta_pair_s3;
  wire [ENTRY_BITS*DNB_RID_W-1:0]   ta_row_rule_id;
  wire [ENTRY_BITS-1:0]             ta_row_version;
  wire [ENTRY_BITS-1:0]             ta_row_error;
  wire [ENTRY_BITS-1:0]             ta_row_fault;
  wire [ENTRY_BITS-1:0]             ta_row_free;
  wire [ENTRY_BITS*DNB_STATE_W-1:0] ta_row_state;
  wire [DNB_BANKS-1:0]              ta_bank_empty;
  wire                              ta_err_any;
  wire                              ta_rsp_valid;
  wire [DNB_KEY_W-1:0]              ta_rd_value;
  wire [DNB_KEY_W-1:0]              ta_rd_mask;
  wire [DNB_PRI_W-1:0]              ta_rd_priority;
  wire [DNB_RID_W-1:0]              ta_rd_rule_id;
  wire                              ta_rd_version;
  wire                              ta_rd_poison;
  wire [DNB_STATE_W-1:0]            ta_rd_state;
  wire                              ta_rd_parity_err;
  wire [ENTRY_BITS-1:0]             ta_ovl_hit;
  wire [ENTRY_BITS-1:0]             ta_ovl_prec;
  wire                              ta_ovl_err;

  // Resolver
  wire                              pr_hit_s7;
  wire [DNB_ENTRY_AW-1:0]           pr_entry_s7;
  wire [DNB_RID_W-1:0]              pr_rule_id_s7;
  wire                              pr_version_s7;
  wire                              pr_error_s7;
  wire [DNB_SIDE_W-1:0]             pr_side_s7;
  wire                              pr_hit_s7_d;
  wire [DNB_RID_W-1:0]              pr_rule_id_s7_d;
  wire                              pr_version_s7_d;

  // Action store
  wire                              as_init_done;
  wire                              as_hu_ack;
  wire [DNB_ACT_W-1:0]              as_hu_rdata;
  wire                              as_hu_corrected;
  wire                              as_hu_uncorrectable;
  wire                              as_ue_ack;
  wire [DNB_ACT_W-1:0]              as_ue_rdata;
  wire                              as_ue_corrected;
  wire                              as_ue_uncorrectable;
  wire                              as_evt_row_error;
  wire                              as_evt_code_error;
  wire                              as_evt_act_corrected;
  wire                              as_evt_act_uncorrectable;
  wire [15:0]                       as_res_frame_len;

  // Hit counters
  // The window bus, the engine clear and the error events have no other end
  // until the register windows, the engine and the error queue are wired.
  wire                              hc_init_done;
  wire                              hc_hu_rb_ready;
  wire [31:0]                       hc_hu_rb_rdata;
  wire                              hc_hu_rb_err;
  wire                              hc_ue_clear_ack;
  wire                              hc_err_valid;
  wire                              hc_err_uncorrectable;
  wire [DNB_RID_W-1:0]              hc_err_addr;

  // Shadow store
  wire                              ss_init_done;
  wire                              ss_hu_ack;
  wire                              ss_hu_rvalid;
  wire [DNB_CONTENT_W-1:0]          ss_hu_rdata;
  wire                              ss_hu_corrected;
  wire                              ss_hu_uncorrectable;
  wire                              ss_ue_ack;
  wire                              ss_ue_rvalid;
  wire [DNB_CONTENT_W-1:0]          ss_ue_rdata;
  wire                              ss_ue_corrected;
  wire                              ss_ue_uncorrectable;
  wire                              ss_sc_ack;
  wire                              ss_sc_rvalid;
  wire [DNB_CONTENT_W-1:0]          ss_sc_rdata;
  wire                              ss_sc_corrected;
  wire                              ss_sc_uncorrectable;

  // Rings
  wire                              ring_hu_rb_ready;
  wire [DNB_APB_DW-1:0]             ring_hu_rb_rdata;
  wire                              ring_hu_rb_err;
  wire                              ring_hu_idle;
  wire                              ring_evt_cpl;
  wire                              ring_evt_error;
  wire                              hu_ue_cmd_valid;
  wire [DNB_CMD_W-1:0]              hu_ue_cmd;
  wire                              hu_ue_cpl_ready;

  // Host unit
  wire [2:0]                        hu_profile_en;
  wire [2*DNB_BANKS-1:0]            hu_bank_bind;
  wire [3*DNB_ACT_W-1:0]            hu_miss_action;
  wire [3*DNB_VERDICT_W-1:0]        hu_failsafe;
  wire                              hu_ms_req;
  wire [DNB_OP_W-1:0]               hu_ms_op;
  wire [DNB_ENTRY_AW-1:0]           hu_ms_row;
  wire [DNB_ENTRY_AW-1:0]           hu_ms_src_row;
  wire [DNB_KEY6_W-1:0]             hu_ms_value;
  wire [DNB_KEY6_W-1:0]             hu_ms_mask;
  wire [DNB_PRI_W-1:0]              hu_ms_priority;
  wire [DNB_RID_W-1:0]              hu_ms_rule_id;
  wire                              hu_ms_version;
  wire                              hu_ms_poison;
  wire [DNB_STATE_W-1:0]            hu_ms_state;
  wire [DNB_BANKS-1:0]              hu_ms_bank_en;
  wire                              hu_ms_pair;
  wire                              hu_pause;
  wire                              hu_paused;
  wire                              hu_rb_ring_valid;
  wire                              hu_rb_cnt_valid;
  wire                              hu_rb_errq_valid;
  wire                              hu_rb_write;
  wire [DNB_APB_AW-1:0]             hu_rb_addr;
  wire [DNB_APB_DW-1:0]             hu_rb_wdata;
  wire [DNB_APB_DW/8-1:0]           hu_rb_strb;
  wire                              hu_ss_req;
  wire                              hu_ss_we;
  wire [DNB_ENTRY_AW-1:0]           hu_ss_addr;
  wire [DNB_CONTENT_W-1:0]          hu_ss_wdata;
  wire                              hu_as_req;
  wire                              hu_as_we;
  wire [DNB_ACT_AW-1:0]             hu_as_addr;
  wire [DNB_ACT_W-1:0]              hu_as_wdata;
  wire                              hu_re_req;
  wire                              hu_re_we;
  wire                              hu_re_active;
  wire                              hu_re_field;
  wire                              hu_re_layer;
  wire [DNB_SLOT_AW-1:0]            hu_re_slot;
  wire [DNB_PORT_W-1:0]             hu_re_lo;
  wire [DNB_PORT_W-1:0]             hu_re_hi;
  wire                              hu_re_valid;
  wire                              re_hu_ack;
  wire [DNB_PORT_W-1:0]             re_hu_lo;
  wire [DNB_PORT_W-1:0]             re_hu_hi;
  wire                              re_hu_valid;
  wire                              re_hu_parity_err;
  wire                              hu_re_flip_req;
  wire                              re_hu_flip_done;
  wire                              re_hu_flip_ok;

  // Error events and the error queue
  wire                              sc_scrub_en    = 1'b1;
  wire                              as_err_valid;
  wire                              as_err_uncorrectable;
  wire [DNB_ACT_AW-1:0]             as_err_addr;
  wire                              as_err_scrub;
  wire                              ss_err_valid;
  wire                              ss_err_uncorrectable;
  wire [DNB_ENTRY_AW-1:0]           ss_err_addr;
  wire [DNB_SHADOW_LANES-1:0]       ss_err_lanes;
  wire                              re_err_valid;
  wire                              re_err_uncorrectable;
  wire [DNB_SLOT_AW+2:0]            re_err_addr;
  wire [3:0]                        re_err_info;
  // verilator lint_off UNUSEDSIGNAL
  wire                              sc_hu_rb_ready;
  wire [DNB_APB_DW-1:0]             sc_hu_rb_rdata;
  wire                              sc_hu_rb_err;
  wire                              sc_evt_uncorrectable;
  wire                              sc_evt_overflow;
  // verilator lint_on UNUSEDSIGNAL

  // Array scrubber
  wire                              sc_ms_req;
  wire [DNB_OP_W-1:0]               sc_ms_op;
  wire [DNB_ENTRY_AW-1:0]           sc_ms_row;
  wire [DNB_ENTRY_AW-1:0]           sc_ms_src_row;
  wire [DNB_KEY6_W-1:0]             sc_ms_value;
  wire [DNB_KEY6_W-1:0]             sc_ms_mask;
  wire [DNB_PRI_W-1:0]              sc_ms_priority;
  wire [DNB_RID_W-1:0]              sc_ms_rule_id;
  wire                              sc_ms_version;
  wire                              sc_ms_poison;
  wire [DNB_STATE_W-1:0]            sc_ms_state;
  wire [DNB_BANKS-1:0]              sc_ms_bank_en;
  wire                              sc_ms_pair;
  wire                              sc_ss_req;
  wire                              sc_ss_we;
  wire [DNB_ENTRY_AW-1:0]           sc_ss_addr;
  wire [DNB_CONTENT_W-1:0]          sc_ss_wdata;
  wire                              sc_rt_req;
  wire [DNB_RID_W-1:0]              sc_rt_addr;
  wire                              sc_ue_hard_fault;
  wire                              sc_err_valid;
  wire [3:0]                        sc_err_source;
  wire [1:0]                        sc_err_kind;
  wire [15:0]                       sc_err_location;
  wire [15:0]                       sc_err_info;

  // Rule table
  wire                              rt_init_done;
  wire                              rt_ue_ack;
  wire                              rt_ue_rvalid;
  wire [DNB_RT_DATA_W-1:0]          rt_ue_rdata;
  wire                              rt_ue_corrected;
  wire                              rt_ue_uncorrectable;
  wire                              rt_sc_ack;
  wire                              rt_sc_rvalid;
  wire [DNB_RT_DATA_W-1:0]          rt_sc_rdata;
  wire                              rt_sc_uncorrectable;
  wire                              rt_err_valid;
  wire                              rt_err_uncorrectable;
  wire [DNB_RID_W-1:0]              rt_err_addr;

  // Update engine
  wire                              ue_hu_cmd_ready;
  wire                              ue_hu_cpl_valid;
  wire [3:0]                        ue_hu_cpl_status;
  wire [7:0]                        ue_hu_cpl_reason;
  wire [DNB_RID_W-1:0]              ue_hu_cpl_rule_id;
  wire [DNB_ENTRY_AW-1:0]           ue_hu_cpl_entries;
  wire [15:0]                       ue_hu_cpl_moves;
  wire                              ue_hu_hard_fault;
  wire                              ue_hu_idle;
  wire                              ue_ms_req;
  wire [DNB_OP_W-1:0]               ue_ms_op;
  wire [DNB_ENTRY_AW-1:0]           ue_ms_row;
  wire [DNB_ENTRY_AW-1:0]           ue_ms_src_row;
  wire [DNB_KEY6_W-1:0]             ue_ms_value;
  wire [DNB_KEY6_W-1:0]             ue_ms_mask;
  wire [DNB_PRI_W-1:0]              ue_ms_priority;
  wire [DNB_RID_W-1:0]              ue_ms_rule_id;
  wire                              ue_ms_version;
  wire                              ue_ms_poison;
  wire [DNB_STATE_W-1:0]            ue_ms_state;
  wire [DNB_BANKS-1:0]              ue_ms_bank_en;
  wire                              ue_ms_pair;
  wire                              ue_ss_req;
  wire                              ue_ss_we;
  wire [DNB_ENTRY_AW-1:0]           ue_ss_addr;
  wire [DNB_CONTENT_W-1:0]          ue_ss_wdata;
  wire                              ue_as_req;
  wire                              ue_as_we;
  wire [DNB_ACT_AW-1:0]             ue_as_addr;
  wire [DNB_ACT_W-1:0]              ue_as_wdata;
  wire                              ue_re_field;
  wire                              ue_re_layer;
  wire [DNB_SLOT_AW-1:0]            ue_re_slot;
  wire [DNB_PORT_W-1:0]             re_ue_lo;
  wire [DNB_PORT_W-1:0]             re_ue_hi;
  wire                              re_ue_valid;
  wire                              re_ue_parity_err;
  wire                              ue_rt_req;
  wire                              ue_rt_we;
  wire [DNB_RID_W-1:0]              ue_rt_addr;
  wire [DNB_RT_DATA_W-1:0]          ue_rt_wdata;
  wire                              ue_hc_clear_req;
  wire [DNB_RID_W-1:0]              ue_hc_clear_id;
  wire                              ue_sc_repair_wait;
  wire                              ue_sc_cmd_active;
  wire [DNB_RID_W-1:0]              ue_sc_cmd_rule_id;
  wire                              ue_sc_cmd_version;
  wire                               ue_rs_done;
  wire [3:0]                         ue_rs_status;
  wire                               ue_rs_hard_fault;
  wire [DNB_ENTRY_AW-1:0]            ue_rs_entries;
  wire [15:0]                        ue_rs_moves;
  wire [DNB_ENTRY_AW:0]              ue_rs_free_ipv4;
  wire [DNB_ENTRY_AW:0]              ue_rs_free_ipv6;
  wire [DNB_ENTRY_AW:0]              ue_rs_free_egress;
  wire                               ue_rs_rule_upd;
  wire [DNB_RID_W-1:0]               ue_rs_rule_upd_id;
  wire                               ue_rs_rule_upd_coded;

  // Re-encode sequencer
  wire                               rs_hu_cmd_ready;
  wire                               rs_hu_cpl_valid;
  wire [3:0]                         rs_hu_cpl_status;
  wire [7:0]                         rs_hu_cpl_reason;
  wire [DNB_RID_W-1:0]               rs_hu_cpl_rule_id;
  wire [DNB_ENTRY_AW-1:0]            rs_hu_cpl_entries;
  wire [15:0]                        rs_hu_cpl_moves;
  wire                               rs_hu_hard_fault;
  wire                               rs_hu_idle;
  wire                               rs_hu_rd_req;
  wire [DNB_RE_BUF_W-1:0]            rs_hu_rd_addr;
  wire                               hu_rs_rd_done;
  wire [DNB_CMD_W-1:0]               hu_rs_rd_data;
  wire                               hu_rs_rd_err;
  wire                               rs_re_req;
  wire                               rs_re_we;
  wire                               rs_re_copy;
  wire                               rs_re_active;
  wire                               rs_re_field;
  wire                               rs_re_layer;
  wire [DNB_SLOT_AW-1:0]             rs_re_slot;
  wire [DNB_PORT_W-1:0]              rs_re_lo;
  wire [DNB_PORT_W-1:0]              rs_re_hi;
  wire                               rs_re_valid;
  wire                               rs_re_flip_req;
  wire                               rs_rt_req;
  wire [DNB_RID_W-1:0]               rs_rt_addr;
  wire                               rs_ue_req;
  wire [1:0]                         rs_ue_op;
  wire                               rs_ue_first;
  wire [DNB_RID_W-1:0]               rs_ue_rule_id;
  wire                               rs_ue_version;
  wire                               rs_ue_phase;
  wire [63:0]                        rs_ue_src;
  wire [63:0]                        rs_ue_dst;
  wire [DNB_RID_W-1:0]               sc_rs_rule_id;
  wire                               rs_sc_listed;
  wire                               rs_sc_version;

  // Dispatch and shared ports
  wire                               top_cmd_ready;
  wire                               top_ue_cmd_valid;
  wire                               top_rs_cmd_valid;
  wire                               top_idle;
  wire                               top_cpl_valid;
  wire [3:0]                         top_cpl_status;
  wire [7:0]                         top_cpl_reason;
  wire [DNB_RID_W-1:0]               top_cpl_rule_id;
  wire [DNB_ENTRY_AW-1:0]            top_cpl_entries;
  wire [15:0]                        top_cpl_moves;
  wire                               top_hard_fault;
  wire                               top_rt_req;
  wire                               top_rt_we;
  wire [DNB_RID_W-1:0]               top_rt_addr;
  wire [DNB_RT_DATA_W-1:0]           top_rt_wdata;
  wire                               top_re_req;
  wire                               top_re_we;
  wire                               top_re_copy;
  wire                               top_re_active;
  wire                               top_re_field;
  wire                               top_re_layer;
  wire [DNB_SLOT_AW-1:0]             top_re_slot;
  wire [DNB_PORT_W-1:0]              top_re_lo;
  wire [DNB_PORT_W-1:0]              top_re_hi;
  wire                               top_re_valid;
  wire                               top_re_flip_req;

  // ===========================================================================
  // Key builder
  // ===========================================================================
  dnb_kb_builder #(
      .BANKS (DNB_BANKS)
  ) u_kb (
      .clk               (clk),
      .rst_n             (rst_sync_n),
      .key_valid         (key_valid),
      .key_ready         (key_ready),
      .key_ip_version    (key_ip_version),
      .key_direction     (key_direction),
      .key_src_addr      (key_src_addr),
      .key_dst_addr      (key_dst_addr),
      .key_src_port      (key_src_port),
      .key_dst_port      (key_dst_port),
      .key_protocol      (key_protocol),
      .key_tcp_flags     (key_tcp_flags),
      .key_frag_flags    (key_frag_flags),
      .key_ingress_port  (key_ingress_port),
      .key_egress_port   (key_egress_port),
      .key_vlan_id       (key_vlan_id),
      .key_vlan_pri      (key_vlan_pri),
      .key_frame_len     (key_frame_len),
      .key_tag           (key_tag),
      .ms_init_done      (ms_init_done),
      .ms_slot_vec       (ms_slot_vec),
      .hu_profile_en     (hu_profile_en),
      .hu_bank_bind      (hu_bank_bind),
      .kb_src_port_s0    (kb_src_port_s0),
      .kb_dst_port_s0    (kb_dst_port_s0),
      .kb_valid_s0       (kb_valid_s0),
      .re_phase_s1       (re_phase_s1),
      .re_src_code0_s2_d (re_src_code0_s2_d),
      .re_src_code1_s2_d (re_src_code1_s2_d),
      .re_dst_code0_s2_d (re_dst_code0_s2_d),
      .re_dst_code1_s2_d (re_dst_code1_s2_d),
      .re_layer_err_s1   (re_layer_err_s1),
      .kb_ta_key_s2      (kb_ta_key_s2),
      .kb_ta_bank_en_s2  (kb_ta_bank_en_s2),
      .kb_ta_pair_s2     (kb_ta_pair_s2),
      .kb_side_s3        (kb_side_s3)
  );

  // ===========================================================================
  // Range encoder
  // ===========================================================================
  dnb_re_encoder u_re (
      .clk               (clk),
      .rst_n             (rst_sync_n),
      .kb_src_port_s0    (kb_src_port_s0),
      .kb_dst_port_s0    (kb_dst_port_s0),
      .kb_valid_s0       (kb_valid_s0),
      .re_phase          (re_phase),
      .re_phase_s1       (re_phase_s1),
      .re_src_code0_s2_d (re_src_code0_s2_d),
      .re_src_code1_s2_d (re_src_code1_s2_d),
      .re_dst_code0_s2_d (re_dst_code0_s2_d),
      .re_dst_code1_s2_d (re_dst_code1_s2_d),
      .re_layer_err_s1   (re_layer_err_s1),
      .hu_re_req         (top_re_req),
      .hu_re_we          (top_re_we),
      .hu_re_copy        (top_re_copy),
      .hu_re_active      (top_re_active),
      .hu_re_field       (top_re_field),
      .hu_re_layer       (top_re_layer),
      .hu_re_slot        (top_re_slot),
      .hu_re_lo          (top_re_lo),
      .hu_re_hi          (top_re_hi),
      .hu_re_valid       (top_re_valid),
      .re_hu_ack         (re_hu_ack),
      .re_hu_lo          (re_hu_lo),
      .re_hu_hi          (re_hu_hi),
      .re_hu_valid       (re_hu_valid),
      .re_hu_parity_err  (re_hu_parity_err),
      .hu_re_flip_req    (top_re_flip_req),
      .re_hu_flip_done   (re_hu_flip_done),
      .re_hu_flip_ok     (re_hu_flip_ok),
      .sc_scrub_en       (sc_scrub_en),
      .re_err_valid      (re_err_valid),
      .re_err_uncorrectable (re_err_uncorrectable),
      .re_err_addr       (re_err_addr),
      .re_err_info       (re_err_info),
      .ue_re_field       (ue_re_field),
      .ue_re_layer       (ue_re_layer),
      .ue_re_slot        (ue_re_slot),
      .re_ue_lo          (re_ue_lo),
      .re_ue_hi          (re_ue_hi),
      .re_ue_valid       (re_ue_valid),
      .re_ue_parity_err  (re_ue_parity_err)
  );

  // ===========================================================================
  // Ternary array
  // ===========================================================================
  dnb_ta_array #(
      .BANKS (DNB_BANKS),
      .ROWS  (ROWS),
      .KEY_W (DNB_KEY_W)
  ) u_ta (
      .clk              (clk),
      .rst_n            (rst_sync_n),
      .kb_ta_key_s2     (kb_ta_key_s2),
      .kb_ta_bank_en_s2 (kb_ta_bank_en_s2),
      .kb_ta_pair_s2    (kb_ta_pair_s2),
      .ta_hit_s3        (ta_hit_s3),
      .ta_pair_s3       (ta_pair_s3),
      .ta_row_rule_id   (ta_row_rule_id),
      .ta_row_version   (ta_row_version),
      .ta_row_error     (ta_row_error),
      .ta_row_fault     (ta_row_fault),
      .ta_row_free      (ta_row_free),
      .ta_row_state     (ta_row_state),
      .ta_bank_empty    (ta_bank_empty),
      .ta_err_any       (ta_err_any),
      .ms_ta_op         (ms_ta_op),
      .ms_ta_row        (ms_ta_row),
      .ms_ta_src_row    (ms_ta_src_row),
      .ms_ta_value      (ms_ta_value),
      .ms_ta_mask       (ms_ta_mask),
      .ms_ta_priority   (ms_ta_priority),
      .ms_ta_rule_id    (ms_ta_rule_id),
      .ms_ta_version    (ms_ta_version),
      .ms_ta_poison     (ms_ta_poison),
      .ms_ta_state      (ms_ta_state),
      .ms_ta_bank_en    (ms_ta_bank_en),
      .ms_ta_pair       (ms_ta_pair),
      .ms_ta_ovl_one    (ms_ta_ovl_one),
      .ms_ta_ovl_zero   (ms_ta_ovl_zero),
      .ms_ta_ovl_bank   (ms_ta_ovl_bank),
      .ta_rsp_valid     (ta_rsp_valid),
      .ta_rd_value      (ta_rd_value),
      .ta_rd_mask       (ta_rd_mask),
      .ta_rd_priority   (ta_rd_priority),
      .ta_rd_rule_id    (ta_rd_rule_id),
      .ta_rd_version    (ta_rd_version),
      .ta_rd_poison     (ta_rd_poison),
      .ta_rd_state      (ta_rd_state),
      .ta_rd_parity_err (ta_rd_parity_err),
      .ta_ovl_hit       (ta_ovl_hit),
      .ta_ovl_prec      (ta_ovl_prec),
      .ta_ovl_err       (ta_ovl_err)
  );

  // ===========================================================================
  // Priority resolver
  // ===========================================================================
  dnb_pr_resolver #(
      .BANKS (DNB_BANKS),
      .ROWS  (ROWS)
  ) u_pr (
      .clk             (clk),
      .rst_n           (rst_sync_n),
      .ta_hit_s3       (ta_hit_s3),
      .ta_pair_s3      (ta_pair_s3),
      .ta_row_rule_id  (ta_row_rule_id),
      .ta_row_version  (ta_row_version),
      .ta_row_error    (ta_row_error),
      .kb_side_s3      (kb_side_s3),
      .pr_hit_s7       (pr_hit_s7),
      .pr_entry_s7     (pr_entry_s7),
      .pr_rule_id_s7   (pr_rule_id_s7),
      .pr_version_s7   (pr_version_s7),
      .pr_error_s7     (pr_error_s7),
      .pr_side_s7      (pr_side_s7),
      .pr_hit_s7_d     (pr_hit_s7_d),
      .pr_rule_id_s7_d (pr_rule_id_s7_d),
      .pr_version_s7_d (pr_version_s7_d)
  );

  // ===========================================================================
  // Action store
  // ===========================================================================
  dnb_as_store u_as (
      .clk                      (clk),
      .rst_n                    (rst_sync_n),
      .pr_hit_s7                (pr_hit_s7),
      .pr_entry_s7              (pr_entry_s7),
      .pr_rule_id_s7            (pr_rule_id_s7),
      .pr_version_s7            (pr_version_s7),
      .pr_error_s7              (pr_error_s7),
      .pr_side_s7               (pr_side_s7),
      .pr_hit_s7_d              (pr_hit_s7_d),
      .pr_rule_id_s7_d          (pr_rule_id_s7_d),
      .pr_version_s7_d          (pr_version_s7_d),
      .ms_slot_vec              (ms_slot_vec),
      .hu_miss_action           (hu_miss_action),
      .hu_failsafe              (hu_failsafe),
      .hu_as_req                (hu_as_req),
      .hu_as_we                 (hu_as_we),
      .hu_as_addr               (hu_as_addr),
      .hu_as_wdata              (hu_as_wdata),
      .as_hu_ack                (as_hu_ack),
      .as_hu_rdata              (as_hu_rdata),
      .as_hu_corrected          (as_hu_corrected),
      .as_hu_uncorrectable      (as_hu_uncorrectable),
      .ue_as_req                (ue_as_req),
      .ue_as_we                 (ue_as_we),
      .ue_as_addr               (ue_as_addr),
      .ue_as_wdata              (ue_as_wdata),
      .as_ue_ack                (as_ue_ack),
      .as_ue_rdata              (as_ue_rdata),
      .as_ue_corrected          (as_ue_corrected),
      .as_ue_uncorrectable      (as_ue_uncorrectable),
      .as_init_done             (as_init_done),
      .res_valid                (res_valid),
      .res_tag                  (res_tag),
      .res_profile              (res_profile),
      .res_hit                  (res_hit),
      .res_rule_id              (res_rule_id),
      .res_action               (res_action),
      .res_error                (res_error),
      .as_res_frame_len         (as_res_frame_len),
      .as_evt_row_error         (as_evt_row_error),
      .as_evt_code_error        (as_evt_code_error),
      .as_evt_act_corrected     (as_evt_act_corrected),
      .as_evt_act_uncorrectable (as_evt_act_uncorrectable),
      .sc_scrub_en              (sc_scrub_en),
      .as_err_valid             (as_err_valid),
      .as_err_uncorrectable     (as_err_uncorrectable),
      .as_err_addr              (as_err_addr),
      .as_err_scrub             (as_err_scrub)
  );

  // ===========================================================================
  // Hit counters
  // ===========================================================================
  dnb_hc_counters u_hc (
      .clk                  (clk),
      .rst_n                (rst_sync_n),
      .res_valid            (res_valid),
      .res_hit              (res_hit),
      .res_error            (res_error),
      .res_rule_id          (res_rule_id),
      .as_res_frame_len     (as_res_frame_len),
      .ms_slot_vec          (ms_slot_vec),
      .ms_init_done         (ms_init_done),
      .hu_rb_cnt_valid      (hu_rb_cnt_valid),
      .hu_rb_write          (hu_rb_write),
      .hu_rb_addr           (hu_rb_addr),
      .hu_rb_wdata          (hu_rb_wdata),
      .hu_rb_strb           (hu_rb_strb),
      .hc_hu_rb_ready       (hc_hu_rb_ready),
      .hc_hu_rb_rdata       (hc_hu_rb_rdata),
      .hc_hu_rb_err         (hc_hu_rb_err),
      .ue_hc_clear_req      (ue_hc_clear_req),
      .ue_hc_clear_id       (ue_hc_clear_id),
      .hc_ue_clear_ack      (hc_ue_clear_ack),
      .hc_init_done         (hc_init_done),
      .hc_err_valid         (hc_err_valid),
      .hc_err_uncorrectable (hc_err_uncorrectable),
      .hc_err_addr          (hc_err_addr)
  );

  // ===========================================================================
  // Shadow rule store
  // ===========================================================================
  dnb_ss_store u_ss (
      .clk                 (clk),
      .rst_n               (rst_sync_n),
      .ue_ss_req           (ue_ss_req),
      .ue_ss_we            (ue_ss_we),
      .ue_ss_addr          (ue_ss_addr),
      .ue_ss_wdata         (ue_ss_wdata),
      .ss_ue_ack           (ss_ue_ack),
      .ss_ue_rvalid        (ss_ue_rvalid),
      .ss_ue_rdata         (ss_ue_rdata),
      .ss_ue_corrected     (ss_ue_corrected),
      .ss_ue_uncorrectable (ss_ue_uncorrectable),
      .sc_ss_req           (sc_ss_req),
      .sc_ss_we            (sc_ss_we),
      .sc_ss_addr          (sc_ss_addr),
      .sc_ss_wdata         (sc_ss_wdata),
      .ss_sc_ack           (ss_sc_ack),
      .ss_sc_rvalid        (ss_sc_rvalid),
      .ss_sc_rdata         (ss_sc_rdata),
      .ss_sc_corrected     (ss_sc_corrected),
      .ss_sc_uncorrectable (ss_sc_uncorrectable),
      .hu_ss_req           (hu_ss_req),
      .hu_ss_we            (hu_ss_we),
      .hu_ss_addr          (hu_ss_addr),
      .hu_ss_wdata         (hu_ss_wdata),
      .ss_hu_ack           (ss_hu_ack),
      .ss_hu_rvalid        (ss_hu_rvalid),
      .ss_hu_rdata         (ss_hu_rdata),
      .ss_hu_corrected     (ss_hu_corrected),
      .ss_hu_uncorrectable (ss_hu_uncorrectable),
      .ss_init_done        (ss_init_done),
      .sc_scrub_en         (sc_scrub_en),
      .ss_err_valid        (ss_err_valid),
      .ss_err_uncorrectable (ss_err_uncorrectable),
      .ss_err_addr         (ss_err_addr),
      .ss_err_lanes        (ss_err_lanes)
  );

  // ===========================================================================
  // Error queue
  // ===========================================================================
  dnb_sc_errq u_errq (
      .clk                  (clk),
      .rst_n                (rst_sync_n),
      .hu_rb_errq_valid     (hu_rb_errq_valid),
      .hu_rb_write          (hu_rb_write),
      .hu_rb_addr           (hu_rb_addr),
      .hu_rb_wdata          (hu_rb_wdata),
      .hu_rb_strb           (hu_rb_strb),
      .sc_hu_rb_ready       (sc_hu_rb_ready),
      .sc_hu_rb_rdata       (sc_hu_rb_rdata),
      .sc_hu_rb_err         (sc_hu_rb_err),
      .sc_err_valid         (sc_err_valid),
      .sc_err_source        (sc_err_source),
      .sc_err_kind          (sc_err_kind),
      .sc_err_location      (sc_err_location),
      .sc_err_info          (sc_err_info),
      .rt_err_valid         (rt_err_valid),
      .rt_err_uncorrectable (rt_err_uncorrectable),
      .rt_err_addr          (rt_err_addr),
      .hc_err_valid         (hc_err_valid),
      .hc_err_uncorrectable (hc_err_uncorrectable),
      .hc_err_addr          (hc_err_addr),
      .as_err_valid         (as_err_valid),
      .as_err_uncorrectable (as_err_uncorrectable),
      .as_err_addr          (as_err_addr),
      .as_err_scrub         (as_err_scrub),
      .ss_err_valid         (ss_err_valid),
      .ss_err_uncorrectable (ss_err_uncorrectable),
      .ss_err_addr          (ss_err_addr),
      .ss_err_lanes         (ss_err_lanes),
      .re_err_valid         (re_err_valid),
      .re_err_uncorrectable (re_err_uncorrectable),
      .re_err_addr          (re_err_addr),
      .re_err_info          (re_err_info),
      .sc_evt_uncorrectable (sc_evt_uncorrectable),
      .sc_evt_overflow      (sc_evt_overflow)
  );

  // ===========================================================================
  // Rule table
  // ===========================================================================
  dnb_ue_rtab u_rt (
      .clk                  (clk),
      .rst_n                (rst_sync_n),
      .ue_rt_req            (top_rt_req),
      .ue_rt_we             (top_rt_we),
      .ue_rt_addr           (top_rt_addr),
      .ue_rt_wdata          (top_rt_wdata),
      .rt_ue_ack            (rt_ue_ack),
      .rt_ue_rvalid         (rt_ue_rvalid),
      .rt_ue_rdata          (rt_ue_rdata),
      .rt_ue_corrected      (rt_ue_corrected),
      .rt_ue_uncorrectable  (rt_ue_uncorrectable),
      .sc_rt_req            (sc_rt_req),
      .sc_rt_addr           (sc_rt_addr),
      .rt_sc_ack            (rt_sc_ack),
      .rt_sc_rvalid         (rt_sc_rvalid),
      .rt_sc_rdata          (rt_sc_rdata),
      .rt_sc_uncorrectable  (rt_sc_uncorrectable),
      .rt_init_done         (rt_init_done),
      .rt_err_valid         (rt_err_valid),
      .rt_err_uncorrectable (rt_err_uncorrectable),
      .rt_err_addr          (rt_err_addr)
  );

  // ===========================================================================
  // Array scrubber
  // ===========================================================================
  dnb_sc_scrub #(
      .BANKS (DNB_BANKS),
      .ROWS  (ROWS)
  ) u_sc (
      .clk                 (clk),
      .rst_n               (rst_sync_n),
      .ms_init_done        (ms_init_done),
      .sc_ms_req           (sc_ms_req),
      .sc_ms_op            (sc_ms_op),
      .sc_ms_row           (sc_ms_row),
      .sc_ms_src_row       (sc_ms_src_row),
      .sc_ms_value         (sc_ms_value),
      .sc_ms_mask          (sc_ms_mask),
      .sc_ms_priority      (sc_ms_priority),
      .sc_ms_rule_id       (sc_ms_rule_id),
      .sc_ms_version       (sc_ms_version),
      .sc_ms_poison        (sc_ms_poison),
      .sc_ms_state         (sc_ms_state),
      .sc_ms_bank_en       (sc_ms_bank_en),
      .sc_ms_pair          (sc_ms_pair),
      .ms_sc_gnt           (ms_sc_gnt),
      .ms_sc_rsp_valid     (ms_sc_rsp_valid),
      .ms_ta_op            (ms_ta_op),
      .ms_ta_row           (ms_ta_row),
      .ms_ta_src_row       (ms_ta_src_row),
      .ms_ta_rule_id       (ms_ta_rule_id),
      .ms_ta_version       (ms_ta_version),
      .ms_ta_poison        (ms_ta_poison),
      .ms_ta_state         (ms_ta_state),
      .ms_ta_pair          (ms_ta_pair),
      .ta_rd_value         (ta_rd_value),
      .ta_rd_mask          (ta_rd_mask),
      .ta_rd_priority      (ta_rd_priority),
      .ta_rd_rule_id       (ta_rd_rule_id),
      .ta_rd_version       (ta_rd_version),
      .ta_rd_poison        (ta_rd_poison),
      .ta_rd_state         (ta_rd_state),
      .ta_rd_parity_err    (ta_rd_parity_err),
      .ta_row_rule_id      (ta_row_rule_id),
      .ta_row_version      (ta_row_version),
      .ta_row_error        (ta_row_error),
      .ta_err_any          (ta_err_any),
      .ta_row_fault        (ta_row_fault),
      .ta_row_state        (ta_row_state),
      .sc_ss_req           (sc_ss_req),
      .sc_ss_we            (sc_ss_we),
      .sc_ss_addr          (sc_ss_addr),
      .sc_ss_wdata         (sc_ss_wdata),
      .ss_sc_ack           (ss_sc_ack),
      .ss_sc_rvalid        (ss_sc_rvalid),
      .ss_sc_rdata         (ss_sc_rdata),
      .ss_sc_corrected     (ss_sc_corrected),
      .ss_sc_uncorrectable (ss_sc_uncorrectable),
      .ss_err_lanes        (ss_err_lanes),
      .ss_ue_ack           (ss_ue_ack),
      .ue_ss_we            (ue_ss_we),
      .ue_ss_addr          (ue_ss_addr),
      .ss_hu_ack           (ss_hu_ack),
      .hu_ss_we            (hu_ss_we),
      .hu_ss_addr          (hu_ss_addr),
      .sc_rt_req           (sc_rt_req),
      .sc_rt_addr          (sc_rt_addr),
      .rt_sc_ack           (rt_sc_ack),
      .rt_sc_rvalid        (rt_sc_rvalid),
      .rt_sc_rdata         (rt_sc_rdata),
      .rt_sc_uncorrectable (rt_sc_uncorrectable),
      .ue_sc_cmd_active    (ue_sc_cmd_active),
      .ue_sc_cmd_rule_id   (ue_sc_cmd_rule_id),
      .ue_sc_cmd_version   (ue_sc_cmd_version),
      .sc_rs_rule_id       (sc_rs_rule_id),
      .rs_sc_listed        (rs_sc_listed),
      .rs_sc_version       (rs_sc_version),
      .sc_ue_hard_fault    (sc_ue_hard_fault),
      .sc_err_valid        (sc_err_valid),
      .sc_err_source       (sc_err_source),
      .sc_err_kind         (sc_err_kind),
      .sc_err_location     (sc_err_location),
      .sc_err_info         (sc_err_info)
  );

  // ===========================================================================
  // Maintenance scheduler
  // ===========================================================================
  dnb_ms_sched #(
      .BANKS (DNB_BANKS),
      .ROWS  (ROWS),
      .KEY_W (DNB_KEY_W)
  ) u_ms (
      .clk             (clk),
      .rst_n           (rst_sync_n),
      .ms_slot_vec     (ms_slot_vec),
      .ue_ms_req       (ue_ms_req),
      .ue_ms_op        (ue_ms_op),
      .ue_ms_row       (ue_ms_row),
      .ue_ms_src_row   (ue_ms_src_row),
      .ue_ms_value     (ue_ms_value),
      .ue_ms_mask      (ue_ms_mask),
      .ue_ms_priority  (ue_ms_priority),
      .ue_ms_rule_id   (ue_ms_rule_id),
      .ue_ms_version   (ue_ms_version),
      .ue_ms_poison    (ue_ms_poison),
      .ue_ms_state     (ue_ms_state),
      .ue_ms_bank_en   (ue_ms_bank_en),
      .ue_ms_pair      (ue_ms_pair),
      .ms_ue_gnt       (ms_ue_gnt),
      .ms_ue_rsp_valid (ms_ue_rsp_valid),
      .sc_ms_req       (sc_ms_req),
      .sc_ms_op        (sc_ms_op),
      .sc_ms_row       (sc_ms_row),
      .sc_ms_src_row   (sc_ms_src_row),
      .sc_ms_value     (sc_ms_value),
      .sc_ms_mask      (sc_ms_mask),
      .sc_ms_priority  (sc_ms_priority),
      .sc_ms_rule_id   (sc_ms_rule_id),
      .sc_ms_version   (sc_ms_version),
      .sc_ms_poison    (sc_ms_poison),
      .sc_ms_state     (sc_ms_state),
      .sc_ms_bank_en   (sc_ms_bank_en),
      .sc_ms_pair      (sc_ms_pair),
      .ms_sc_gnt       (ms_sc_gnt),
      .ms_sc_rsp_valid (ms_sc_rsp_valid),
      .hu_ms_req       (hu_ms_req),
      .hu_ms_op        (hu_ms_op),
      .hu_ms_row       (hu_ms_row),
      .hu_ms_src_row   (hu_ms_src_row),
      .hu_ms_value     (hu_ms_value),
      .hu_ms_mask      (hu_ms_mask),
      .hu_ms_priority  (hu_ms_priority),
      .hu_ms_rule_id   (hu_ms_rule_id),
      .hu_ms_version   (hu_ms_version),
      .hu_ms_poison    (hu_ms_poison),
      .hu_ms_state     (hu_ms_state),
      .hu_ms_bank_en   (hu_ms_bank_en),
      .hu_ms_pair      (hu_ms_pair),
      .ms_hu_gnt       (ms_hu_gnt),
      .ms_hu_rsp_valid (ms_hu_rsp_valid),
      .ms_ta_op        (ms_ta_op),
      .ms_ta_row       (ms_ta_row),
      .ms_ta_src_row   (ms_ta_src_row),
      .ms_ta_value     (ms_ta_value),
      .ms_ta_mask      (ms_ta_mask),
      .ms_ta_priority  (ms_ta_priority),
      .ms_ta_rule_id   (ms_ta_rule_id),
      .ms_ta_version   (ms_ta_version),
      .ms_ta_poison    (ms_ta_poison),
      .ms_ta_state     (ms_ta_state),
      .ms_ta_bank_en   (ms_ta_bank_en),
      .ms_ta_pair      (ms_ta_pair),
      .ms_ta_ovl_one   (ms_ta_ovl_one),
      .ms_ta_ovl_zero  (ms_ta_ovl_zero),
      .ms_ta_ovl_bank  (ms_ta_ovl_bank),
      .as_init_done    (as_init_done),
      .ss_init_done    (ss_init_done),
      .rt_init_done    (rt_init_done),
      .hc_init_done    (hc_init_done),
      .ms_init_done    (ms_init_done)
  );

  // ===========================================================================
  // Host unit
  // ===========================================================================
  dnb_hu_regs u_hu (
      .clk                      (clk),
      .rst_n                    (rst_sync_n),
      .apb_psel                 (apb_psel),
      .apb_penable              (apb_penable),
      .apb_pwrite               (apb_pwrite),
      .apb_paddr                (apb_paddr),
      .apb_pwdata               (apb_pwdata),
      .apb_pstrb                (apb_pstrb),
      .apb_pprot                (apb_pprot),
      .apb_prdata               (apb_prdata),
      .apb_pready               (apb_pready),
      .apb_pslverr              (apb_pslverr),
      .irq                      (irq),
      .ms_init_done             (ms_init_done),
      .re_phase                 (re_phase),
      .ta_bank_empty            (ta_bank_empty),
      .hu_profile_en            (hu_profile_en),
      .hu_bank_bind             (hu_bank_bind),
      .hu_miss_action           (hu_miss_action),
      .hu_failsafe              (hu_failsafe),
      .hu_ms_req                (hu_ms_req),
      .hu_ms_op                 (hu_ms_op),
      .hu_ms_row                (hu_ms_row),
      .hu_ms_src_row            (hu_ms_src_row),
      .hu_ms_value              (hu_ms_value),
      .hu_ms_mask               (hu_ms_mask),
      .hu_ms_priority           (hu_ms_priority),
      .hu_ms_rule_id            (hu_ms_rule_id),
      .hu_ms_version            (hu_ms_version),
      .hu_ms_poison             (hu_ms_poison),
      .hu_ms_state              (hu_ms_state),
      .hu_ms_bank_en            (hu_ms_bank_en),
      .hu_ms_pair               (hu_ms_pair),
      .ms_hu_gnt                (ms_hu_gnt),
      .ms_hu_rsp_valid          (ms_hu_rsp_valid),
      .ta_rd_value              (ta_rd_value),
      .ta_rd_mask               (ta_rd_mask),
      .ta_rd_priority           (ta_rd_priority),
      .ta_rd_rule_id            (ta_rd_rule_id),
      .ta_rd_version            (ta_rd_version),
      .ta_rd_poison             (ta_rd_poison),
      .ta_rd_state              (ta_rd_state),
      .ta_rd_parity_err         (ta_rd_parity_err),
      .hu_ss_req                (hu_ss_req),
      .hu_ss_we                 (hu_ss_we),
      .hu_ss_addr               (hu_ss_addr),
      .hu_ss_wdata              (hu_ss_wdata),
      .ss_hu_ack                (ss_hu_ack),
      .ss_hu_rvalid             (ss_hu_rvalid),
      .ss_hu_rdata              (ss_hu_rdata),
      .ss_hu_corrected          (ss_hu_corrected),
      .ss_hu_uncorrectable      (ss_hu_uncorrectable),
      .hu_as_req                (hu_as_req),
      .hu_as_we                 (hu_as_we),
      .hu_as_addr               (hu_as_addr),
      .hu_as_wdata              (hu_as_wdata),
      .as_hu_ack                (as_hu_ack),
      .as_hu_rdata              (as_hu_rdata),
      .as_hu_corrected          (as_hu_corrected),
      .as_hu_uncorrectable      (as_hu_uncorrectable),
      .hu_re_req                (hu_re_req),
      .hu_re_we                 (hu_re_we),
      .hu_re_active             (hu_re_active),
      .hu_re_field              (hu_re_field),
      .hu_re_layer              (hu_re_layer),
      .hu_re_slot               (hu_re_slot),
      .hu_re_lo                 (hu_re_lo),
      .hu_re_hi                 (hu_re_hi),
      .hu_re_valid              (hu_re_valid),
      .re_hu_ack                (re_hu_ack),
      .re_hu_lo                 (re_hu_lo),
      .re_hu_hi                 (re_hu_hi),
      .re_hu_valid              (re_hu_valid),
      .re_hu_parity_err         (re_hu_parity_err),
      .hu_re_flip_req           (hu_re_flip_req),
      .re_hu_flip_done          (re_hu_flip_done),
      .re_hu_flip_ok            (re_hu_flip_ok),
      .as_evt_row_error         (as_evt_row_error),
      .as_evt_code_error        (as_evt_code_error),
      .as_evt_act_corrected     (as_evt_act_corrected),
      .as_evt_act_uncorrectable (as_evt_act_uncorrectable),
      .ring_evt_cpl             (ring_evt_cpl),
      .ring_evt_error           (ring_evt_error),
      .sc_evt_uncorrectable     (sc_evt_uncorrectable),
      .sc_evt_overflow          (sc_evt_overflow),
      .hu_pause                 (hu_pause),
      .hu_paused                (hu_paused),
      .ue_hu_idle               (top_idle),
      .ring_hu_idle             (ring_hu_idle),
      .hu_rb_ring_valid         (hu_rb_ring_valid),
      .hu_rb_cnt_valid          (hu_rb_cnt_valid),
      .hu_rb_errq_valid         (hu_rb_errq_valid),
      .hu_rb_write              (hu_rb_write),
      .hu_rb_addr               (hu_rb_addr),
      .hu_rb_wdata              (hu_rb_wdata),
      .hu_rb_strb               (hu_rb_strb),
      .ring_hu_rb_ready         (ring_hu_rb_ready),
      .ring_hu_rb_rdata         (ring_hu_rb_rdata),
      .ring_hu_rb_err           (ring_hu_rb_err),
      .hc_hu_rb_ready           (hc_hu_rb_ready),
      .hc_hu_rb_rdata           (hc_hu_rb_rdata),
      .hc_hu_rb_err             (hc_hu_rb_err),
      .sc_hu_rb_ready           (sc_hu_rb_ready),
      .sc_hu_rb_rdata           (sc_hu_rb_rdata),
      .sc_hu_rb_err             (sc_hu_rb_err)
  );

  // ===========================================================================
  // Command and completion rings
  // ===========================================================================
  // The update engine is not built yet, so its side of the ring unit is tied
  // off: no command is taken and no completion is posted.
  dnb_hu_ring u_ring (
      .clk              (clk),
      .rst_n            (rst_sync_n),
      .axi_awid         (axi_awid),
      .axi_awaddr       (axi_awaddr),
      .axi_awlen        (axi_awlen),
      .axi_awsize       (axi_awsize),
      .axi_awburst      (axi_awburst),
      .axi_awvalid      (axi_awvalid),
      .axi_awready      (axi_awready),
      .axi_wdata        (axi_wdata),
      .axi_wstrb        (axi_wstrb),
      .axi_wlast        (axi_wlast),
      .axi_wvalid       (axi_wvalid),
      .axi_wready       (axi_wready),
      .axi_bid          (axi_bid),
      .axi_bresp        (axi_bresp),
      .axi_bvalid       (axi_bvalid),
      .axi_bready       (axi_bready),
      .axi_arid         (axi_arid),
      .axi_araddr       (axi_araddr),
      .axi_arlen        (axi_arlen),
      .axi_arsize       (axi_arsize),
      .axi_arburst      (axi_arburst),
      .axi_arvalid      (axi_arvalid),
      .axi_arready      (axi_arready),
      .axi_rid          (axi_rid),
      .axi_rdata        (axi_rdata),
      .axi_rresp        (axi_rresp),
      .axi_rlast        (axi_rlast),
      .axi_rvalid       (axi_rvalid),
      .axi_rready       (axi_rready),
      .hu_rb_ring_valid (hu_rb_ring_valid),
      .hu_rb_write      (hu_rb_write),
      .hu_rb_addr       (hu_rb_addr),
      .hu_rb_wdata      (hu_rb_wdata),
      .hu_rb_strb       (hu_rb_strb),
      .ring_hu_rb_ready (ring_hu_rb_ready),
      .ring_hu_rb_rdata (ring_hu_rb_rdata),
      .ring_hu_rb_err   (ring_hu_rb_err),
      .ms_init_done     (ms_init_done),
      .hu_pause         (hu_pause),
      .hu_paused        (hu_paused),
      .ring_hu_idle     (ring_hu_idle),
      .ring_evt_cpl     (ring_evt_cpl),
      .ring_evt_error   (ring_evt_error),
      .hu_ue_cmd_valid  (hu_ue_cmd_valid),
      .hu_ue_cmd        (hu_ue_cmd),
      .ue_hu_cmd_ready  (top_cmd_ready),
      .ue_hu_cpl_valid  (top_cpl_valid),
      .ue_hu_cpl_status (top_cpl_status),
      .ue_hu_cpl_reason (top_cpl_reason),
      .ue_hu_cpl_rule_id(top_cpl_rule_id),
      .ue_hu_cpl_entries(top_cpl_entries),
      .ue_hu_cpl_moves  (top_cpl_moves),
      .hu_ue_cpl_ready  (hu_ue_cpl_ready),
      .ue_hu_hard_fault (top_hard_fault),
      .rs_hu_rd_req     (rs_hu_rd_req),
      .rs_hu_rd_addr    (rs_hu_rd_addr),
      .hu_rs_rd_done    (hu_rs_rd_done),
      .hu_rs_rd_data    (hu_rs_rd_data),
      .hu_rs_rd_err     (hu_rs_rd_err)
  );

  // ===========================================================================
  // Command dispatch and shared ports
  // ===========================================================================
  dnb_top_arb u_arb (
      .hu_ue_cmd_valid   (hu_ue_cmd_valid),
      .hu_ue_cmd_opcode  (hu_ue_cmd[DNB_CMDF_OPCODE+:4]),
      .top_cmd_ready     (top_cmd_ready),
      .top_ue_cmd_valid  (top_ue_cmd_valid),
      .ue_hu_cmd_ready   (ue_hu_cmd_ready),
      .top_rs_cmd_valid  (top_rs_cmd_valid),
      .rs_hu_cmd_ready   (rs_hu_cmd_ready),
      .ue_hu_idle        (ue_hu_idle),
      .rs_hu_idle        (rs_hu_idle),
      .top_idle          (top_idle),
      .ue_hu_cpl_valid   (ue_hu_cpl_valid),
      .ue_hu_cpl_status  (ue_hu_cpl_status),
      .ue_hu_cpl_reason  (ue_hu_cpl_reason),
      .ue_hu_cpl_rule_id (ue_hu_cpl_rule_id),
      .ue_hu_cpl_entries (ue_hu_cpl_entries),
      .ue_hu_cpl_moves   (ue_hu_cpl_moves),
      .ue_hu_hard_fault  (ue_hu_hard_fault),
      .rs_hu_cpl_valid   (rs_hu_cpl_valid),
      .rs_hu_cpl_status  (rs_hu_cpl_status),
      .rs_hu_cpl_reason  (rs_hu_cpl_reason),
      .rs_hu_cpl_rule_id (rs_hu_cpl_rule_id),
      .rs_hu_cpl_entries (rs_hu_cpl_entries),
      .rs_hu_cpl_moves   (rs_hu_cpl_moves),
      .rs_hu_hard_fault  (rs_hu_hard_fault),
      .top_cpl_valid     (top_cpl_valid),
      .top_cpl_status    (top_cpl_status),
      .top_cpl_reason    (top_cpl_reason),
      .top_cpl_rule_id   (top_cpl_rule_id),
      .top_cpl_entries   (top_cpl_entries),
      .top_cpl_moves     (top_cpl_moves),
      .top_hard_fault    (top_hard_fault),
      .ue_rt_req         (ue_rt_req),
      .ue_rt_we          (ue_rt_we),
      .ue_rt_addr        (ue_rt_addr),
      .ue_rt_wdata       (ue_rt_wdata),
      .rs_rt_req         (rs_rt_req),
      .rs_rt_addr        (rs_rt_addr),
      .top_rt_req        (top_rt_req),
      .top_rt_we         (top_rt_we),
      .top_rt_addr       (top_rt_addr),
      .top_rt_wdata      (top_rt_wdata),
      .hu_re_req         (hu_re_req),
      .hu_re_we          (hu_re_we),
      .hu_re_active      (hu_re_active),
      .hu_re_field       (hu_re_field),
      .hu_re_layer       (hu_re_layer),
      .hu_re_slot        (hu_re_slot),
      .hu_re_lo          (hu_re_lo),
      .hu_re_hi          (hu_re_hi),
      .hu_re_valid       (hu_re_valid),
      .hu_re_flip_req    (hu_re_flip_req),
      .rs_re_req         (rs_re_req),
      .rs_re_we          (rs_re_we),
      .rs_re_copy        (rs_re_copy),
      .rs_re_active      (rs_re_active),
      .rs_re_field       (rs_re_field),
      .rs_re_layer       (rs_re_layer),
      .rs_re_slot        (rs_re_slot),
      .rs_re_lo          (rs_re_lo),
      .rs_re_hi          (rs_re_hi),
      .rs_re_valid       (rs_re_valid),
      .rs_re_flip_req    (rs_re_flip_req),
      .top_re_req        (top_re_req),
      .top_re_we         (top_re_we),
      .top_re_copy       (top_re_copy),
      .top_re_active     (top_re_active),
      .top_re_field      (top_re_field),
      .top_re_layer      (top_re_layer),
      .top_re_slot       (top_re_slot),
      .top_re_lo         (top_re_lo),
      .top_re_hi         (top_re_hi),
      .top_re_valid      (top_re_valid),
      .top_re_flip_req   (top_re_flip_req)
  );

  // ===========================================================================
  // Re-encode sequencer
  // ===========================================================================
  dnb_rs_seq u_rs (
      .clk                  (clk),
      .rst_n                (rst_sync_n),
      .ms_init_done         (ms_init_done),
      .hu_bank_bind         (hu_bank_bind),
      .re_phase             (re_phase),
      .hu_rs_cmd_valid      (top_rs_cmd_valid),
      .hu_ue_cmd            (hu_ue_cmd),
      .rs_hu_cmd_ready      (rs_hu_cmd_ready),
      .rs_hu_cpl_valid      (rs_hu_cpl_valid),
      .rs_hu_cpl_status     (rs_hu_cpl_status),
      .rs_hu_cpl_reason     (rs_hu_cpl_reason),
      .rs_hu_cpl_rule_id    (rs_hu_cpl_rule_id),
      .rs_hu_cpl_entries    (rs_hu_cpl_entries),
      .rs_hu_cpl_moves      (rs_hu_cpl_moves),
      .hu_ue_cpl_ready      (hu_ue_cpl_ready),
      .rs_hu_hard_fault     (rs_hu_hard_fault),
      .rs_hu_idle           (rs_hu_idle),
      .rs_hu_rd_req         (rs_hu_rd_req),
      .rs_hu_rd_addr        (rs_hu_rd_addr),
      .hu_rs_rd_done        (hu_rs_rd_done),
      .hu_rs_rd_data        (hu_rs_rd_data),
      .hu_rs_rd_err         (hu_rs_rd_err),
      .rs_re_req            (rs_re_req),
      .rs_re_we             (rs_re_we),
      .rs_re_copy           (rs_re_copy),
      .rs_re_active         (rs_re_active),
      .rs_re_field          (rs_re_field),
      .rs_re_layer          (rs_re_layer),
      .rs_re_slot           (rs_re_slot),
      .rs_re_lo             (rs_re_lo),
      .rs_re_hi             (rs_re_hi),
      .rs_re_valid          (rs_re_valid),
      .re_hu_ack            (re_hu_ack),
      .re_hu_lo             (re_hu_lo),
      .re_hu_hi             (re_hu_hi),
      .re_hu_valid          (re_hu_valid),
      .re_hu_parity_err     (re_hu_parity_err),
      .rs_re_flip_req       (rs_re_flip_req),
      .re_hu_flip_done      (re_hu_flip_done),
      .re_hu_flip_ok        (re_hu_flip_ok),
      .rs_rt_req            (rs_rt_req),
      .rs_rt_addr           (rs_rt_addr),
      .rt_ue_ack            (rt_ue_ack),
      .rt_ue_rvalid         (rt_ue_rvalid),
      .rt_ue_rdata          (rt_ue_rdata),
      .rt_ue_uncorrectable  (rt_ue_uncorrectable),
      .rs_ue_req            (rs_ue_req),
      .rs_ue_op             (rs_ue_op),
      .rs_ue_first          (rs_ue_first),
      .rs_ue_rule_id        (rs_ue_rule_id),
      .rs_ue_version        (rs_ue_version),
      .rs_ue_phase          (rs_ue_phase),
      .rs_ue_src            (rs_ue_src),
      .rs_ue_dst            (rs_ue_dst),
      .ue_rs_done           (ue_rs_done),
      .ue_rs_status         (ue_rs_status),
      .ue_rs_hard_fault     (ue_rs_hard_fault),
      .ue_rs_entries        (ue_rs_entries),
      .ue_rs_moves          (ue_rs_moves),
      .ue_rs_free_ipv4      (ue_rs_free_ipv4),
      .ue_rs_free_ipv6      (ue_rs_free_ipv6),
      .ue_rs_free_egress    (ue_rs_free_egress),
      .ue_rs_rule_upd       (ue_rs_rule_upd),
      .ue_rs_rule_upd_id    (ue_rs_rule_upd_id),
      .ue_rs_rule_upd_coded (ue_rs_rule_upd_coded),
      .sc_rs_rule_id        (sc_rs_rule_id),
      .rs_sc_listed         (rs_sc_listed),
      .rs_sc_version        (rs_sc_version)
  );

  // ===========================================================================
  // Update engine
  // ===========================================================================
  dnb_ue_engine #(
      .BANKS (DNB_BANKS),
      .ROWS  (ROWS),
      .KEY_W (DNB_KEY_W)
  ) u_ue (
      .clk                 (clk),
      .rst_n               (rst_sync_n),
      .ms_init_done        (ms_init_done),
      .hu_bank_bind        (hu_bank_bind),
      .hu_ue_cmd_valid     (top_ue_cmd_valid),
      .hu_ue_cmd           (hu_ue_cmd),
      .ue_hu_cmd_ready     (ue_hu_cmd_ready),
      .ue_hu_cpl_valid     (ue_hu_cpl_valid),
      .ue_hu_cpl_status    (ue_hu_cpl_status),
      .ue_hu_cpl_reason    (ue_hu_cpl_reason),
      .ue_hu_cpl_rule_id   (ue_hu_cpl_rule_id),
      .ue_hu_cpl_entries   (ue_hu_cpl_entries),
      .ue_hu_cpl_moves     (ue_hu_cpl_moves),
      .hu_ue_cpl_ready     (hu_ue_cpl_ready),
      .ue_hu_hard_fault    (ue_hu_hard_fault),
      .ue_hu_idle          (ue_hu_idle),
      .ue_ms_req           (ue_ms_req),
      .ue_ms_op            (ue_ms_op),
      .ue_ms_row           (ue_ms_row),
      .ue_ms_src_row       (ue_ms_src_row),
      .ue_ms_value         (ue_ms_value),
      .ue_ms_mask          (ue_ms_mask),
      .ue_ms_priority      (ue_ms_priority),
      .ue_ms_rule_id       (ue_ms_rule_id),
      .ue_ms_version       (ue_ms_version),
      .ue_ms_poison        (ue_ms_poison),
      .ue_ms_state         (ue_ms_state),
      .ue_ms_bank_en       (ue_ms_bank_en),
      .ue_ms_pair          (ue_ms_pair),
      .ms_ue_gnt           (ms_ue_gnt),
      .ms_ue_rsp_valid     (ms_ue_rsp_valid),
      .ta_ovl_hit          (ta_ovl_hit),
      .ta_ovl_prec         (ta_ovl_prec),
      .ta_ovl_err          (ta_ovl_err),
      .ta_err_any          (ta_err_any),
      .ta_row_free         (ta_row_free),
      .ta_row_rule_id      (ta_row_rule_id),
      .ta_row_version      (ta_row_version),
      .ta_row_state        (ta_row_state),
      .ta_row_error        (ta_row_error),
      .ue_ss_req           (ue_ss_req),
      .ue_ss_we            (ue_ss_we),
      .ue_ss_addr          (ue_ss_addr),
      .ue_ss_wdata         (ue_ss_wdata),
      .ss_ue_ack           (ss_ue_ack),
      .ss_ue_rvalid        (ss_ue_rvalid),
      .ss_ue_rdata         (ss_ue_rdata),
      .ss_ue_corrected     (ss_ue_corrected),
      .ss_ue_uncorrectable (ss_ue_uncorrectable),
      .ue_as_req           (ue_as_req),
      .ue_as_we            (ue_as_we),
      .ue_as_addr          (ue_as_addr),
      .ue_as_wdata         (ue_as_wdata),
      .as_ue_ack           (as_ue_ack),
      .as_ue_rdata         (as_ue_rdata),
      .as_ue_corrected     (as_ue_corrected),
      .as_ue_uncorrectable (as_ue_uncorrectable),
      .ue_re_field         (ue_re_field),
      .ue_re_layer         (ue_re_layer),
      .ue_re_slot          (ue_re_slot),
      .re_ue_lo            (re_ue_lo),
      .re_ue_hi            (re_ue_hi),
      .re_ue_valid         (re_ue_valid),
      .re_ue_parity_err    (re_ue_parity_err),
      .ue_rt_req           (ue_rt_req),
      .ue_rt_we            (ue_rt_we),
      .ue_rt_addr          (ue_rt_addr),
      .ue_rt_wdata         (ue_rt_wdata),
      .rt_ue_ack           (rt_ue_ack),
      .rt_ue_rvalid        (rt_ue_rvalid),
      .rt_ue_rdata         (rt_ue_rdata),
      .rt_ue_corrected     (rt_ue_corrected),
      .rt_ue_uncorrectable (rt_ue_uncorrectable),
      .ue_hc_clear_req     (ue_hc_clear_req),
      .ue_hc_clear_id      (ue_hc_clear_id),
      .hc_ue_clear_ack     (hc_ue_clear_ack),
      .ue_sc_repair_wait   (ue_sc_repair_wait),
      .ue_sc_cmd_active    (ue_sc_cmd_active),
      .ue_sc_cmd_rule_id   (ue_sc_cmd_rule_id),
      .ue_sc_cmd_version   (ue_sc_cmd_version),
      .sc_ue_hard_fault    (sc_ue_hard_fault),
      .rs_ue_req           (rs_ue_req),
      .rs_ue_op            (rs_ue_op),
      .rs_ue_first         (rs_ue_first),
      .rs_ue_rule_id       (rs_ue_rule_id),
      .rs_ue_version       (rs_ue_version),
      .rs_ue_phase         (rs_ue_phase),
      .rs_ue_src           (rs_ue_src),
      .rs_ue_dst           (rs_ue_dst),
      .ue_rs_done          (ue_rs_done),
      .ue_rs_status        (ue_rs_status),
      .ue_rs_hard_fault    (ue_rs_hard_fault),
      .ue_rs_entries       (ue_rs_entries),
      .ue_rs_moves         (ue_rs_moves),
      .ue_rs_free_ipv4     (ue_rs_free_ipv4),
      .ue_rs_free_ipv6     (ue_rs_free_ipv6),
      .ue_rs_free_egress   (ue_rs_free_egress),
      .ue_rs_rule_upd      (ue_rs_rule_upd),
      .ue_rs_rule_upd_id   (ue_rs_rule_upd_id),
      .ue_rs_rule_upd_coded(ue_rs_rule_upd_coded)
  );

endmodule
