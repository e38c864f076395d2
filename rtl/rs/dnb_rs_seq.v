// =============================================================================
// dnb_rs_seq.v : re-encode sequencer, checks, vectors and passes
// =============================================================================

module dnb_rs_seq (
    clk,
    rst_n,
    ms_init_done,
    hu_bank_bind,
    re_phase,
    hu_rs_cmd_valid,
    hu_ue_cmd,
    rs_hu_cmd_ready,
    rs_hu_cpl_valid,
    hu_ue_cpl_ready,
    rs_hu_cpl_status,
    rs_hu_cpl_reason,
    rs_hu_cpl_rule_id,
    rs_hu_cpl_entries,
    rs_hu_cpl_moves,
    rs_hu_hard_fault,
    rs_hu_idle,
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
    rs_hu_rd_req,
    rs_hu_rd_addr,
    hu_rs_rd_done,
    hu_rs_rd_data,
    hu_rs_rd_err,
    rs_re_req,
    rs_re_we,
    rs_re_copy,
    rs_re_active,
    rs_re_field,
    rs_re_layer,
    rs_re_slot,
    rs_re_lo,
    rs_re_hi,
    rs_re_valid,
    re_hu_ack,
    re_hu_lo,
    re_hu_hi,
    re_hu_valid,
    re_hu_parity_err,
    rs_re_flip_req,
    re_hu_flip_done,
    re_hu_flip_ok,
    rs_rt_req,
    rs_rt_addr,
    rt_ue_ack,
    rt_ue_rvalid,
    rt_ue_rdata,
    rt_ue_uncorrectable,
    sc_rs_rule_id,
    rs_sc_listed,
    rs_sc_version
);

  // Shared constants, only a few of them used here
  // verilator lint_off UNUSEDPARAM
  `include "dnb_params.vh"
  `include "dnb_key_defs.vh"
  `include "dnb_cmd_defs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam FREE_W = 11;

  // Walk source of the check of unlisted rules
  localparam [1:0] WALK_UNLISTED = 2'd0;

  // ===========================================================================
  // Ports
  // ===========================================================================
  input wire clk;
  input wire rst_n;

  // Top level
  input wire ms_init_done;
  // The engine applies the binding to its free counts, so the sequencer
  // needs none of it
  // verilator lint_off UNUSEDSIGNAL
  input wire [2*DNB_BANKS-1:0] hu_bank_bind;
  // verilator lint_on UNUSEDSIGNAL
  input wire re_phase;

  // Command and completion
  input wire hu_rs_cmd_valid;
  input wire [DNB_CMD_W-1:0] hu_ue_cmd;
  output wire rs_hu_cmd_ready;
  output wire rs_hu_cpl_valid;
  input wire hu_ue_cpl_ready;
  output wire [3:0] rs_hu_cpl_status;
  output wire [7:0] rs_hu_cpl_reason;
  output wire [DNB_RID_W-1:0] rs_hu_cpl_rule_id;
  output wire [DNB_RID_W-1:0] rs_hu_cpl_entries;
  output wire [15:0] rs_hu_cpl_moves;
  output wire rs_hu_hard_fault;
  output wire rs_hu_idle;

  // Engine service operations
  output wire rs_ue_req;
  output wire [1:0] rs_ue_op;
  output wire rs_ue_first;
  output wire [DNB_RID_W-1:0] rs_ue_rule_id;
  output wire rs_ue_version;
  output wire rs_ue_phase;
  output wire [63:0] rs_ue_src;
  output wire [63:0] rs_ue_dst;
  input wire ue_rs_done;
  input wire [3:0] ue_rs_status;
  input wire ue_rs_hard_fault;
  input wire [DNB_RID_W-1:0] ue_rs_entries;
  input wire [15:0] ue_rs_moves;
  input wire [FREE_W-1:0] ue_rs_free_ipv4;
  input wire [FREE_W-1:0] ue_rs_free_ipv6;
  input wire [FREE_W-1:0] ue_rs_free_egress;
  input wire ue_rs_rule_upd;
  input wire [DNB_RID_W-1:0] ue_rs_rule_upd_id;
  input wire ue_rs_rule_upd_coded;

  // Buffer reads
  output wire rs_hu_rd_req;
  output wire [DNB_RE_BUF_W-1:0] rs_hu_rd_addr;
  input wire hu_rs_rd_done;
  input wire [DNB_CMD_W-1:0] hu_rs_rd_data;
  input wire hu_rs_rd_err;

  // Code tables
  output wire rs_re_req;
  output wire rs_re_we;
  output wire rs_re_copy;
  output wire rs_re_active;
  output wire rs_re_field;
  output wire rs_re_layer;
  output wire [DNB_SLOT_AW-1:0] rs_re_slot;
  output wire [DNB_PORT_W-1:0] rs_re_lo;
  output wire [DNB_PORT_W-1:0] rs_re_hi;
  output wire rs_re_valid;
  input wire re_hu_ack;
  input wire [DNB_PORT_W-1:0] re_hu_lo;
  input wire [DNB_PORT_W-1:0] re_hu_hi;
  input wire re_hu_valid;
  input wire re_hu_parity_err;
  output wire rs_re_flip_req;
  input wire re_hu_flip_done;
  input wire re_hu_flip_ok;

  // Rule table reads
  output wire rs_rt_req;
  output wire [DNB_RID_W-1:0] rs_rt_addr;
  input wire rt_ue_ack;
  input wire rt_ue_rvalid;
  input wire [DNB_RT_DATA_W-1:0] rt_ue_rdata;
  input wire rt_ue_uncorrectable;

  // Scrubber
  input wire [DNB_RID_W-1:0] sc_rs_rule_id;
  output wire rs_sc_listed;
  output wire rs_sc_version;

  // ===========================================================================
  // Table load, checks and placement
  // ===========================================================================
  wire rs_fin_flip;
  wire rs_fin_end;
  wire rs_fin_placing;
  wire [3:0] rs_fin_status;
  wire [7:0] rs_fin_reason;
  wire rs_fin_hard_fault;
  wire [DNB_RID_W-1:0] rs_fin_entries;
  wire [15:0] rs_fin_moves;
  wire rs_fin_taken;
  wire rs_fin_active;
  wire rs_place_ue_req;
  wire rs_place_first;
  wire [DNB_RID_W-1:0] rs_place_rule_id;
  wire [DNB_RID_W-1:0] rs_vec_id;
  wire rs_vec_set_listed;
  wire rs_vec_new_version;
  wire rs_vec_set_placed;
  wire rs_vec_set_committed;
  wire rs_vec_listed_bit;
  wire rs_vec_placed_bit;
  wire rs_vec_clear;
  wire rs_place_walk_load;
  wire rs_place_walk_clear;
  wire rs_walk_found;
  wire [DNB_RID_W-1:0] rs_walk_index;
  wire rs_walk_version;

  dnb_rs_place u_place (
      .clk                 (clk),
      .rst_n               (rst_n),
      .ms_init_done        (ms_init_done),
      .hu_rs_cmd_valid     (hu_rs_cmd_valid),
      .hu_ue_cmd           (hu_ue_cmd),
      .rs_hu_cmd_ready     (rs_hu_cmd_ready),
      .rs_hu_idle          (rs_hu_idle),
      .rs_hu_cpl_rule_id   (rs_hu_cpl_rule_id),
      .rs_fin_flip         (rs_fin_flip),
      .rs_fin_end          (rs_fin_end),
      .rs_fin_placing      (rs_fin_placing),
      .rs_fin_status       (rs_fin_status),
      .rs_fin_reason       (rs_fin_reason),
      .rs_fin_hard_fault   (rs_fin_hard_fault),
      .rs_fin_entries      (rs_fin_entries),
      .rs_fin_moves        (rs_fin_moves),
      .rs_fin_taken        (rs_fin_taken),
      .rs_place_ue_req     (rs_place_ue_req),
      .rs_place_first      (rs_place_first),
      .rs_place_rule_id    (rs_place_rule_id),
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
      .rs_hu_rd_req        (rs_hu_rd_req),
      .rs_hu_rd_addr       (rs_hu_rd_addr),
      .hu_rs_rd_done       (hu_rs_rd_done),
      .hu_rs_rd_data       (hu_rs_rd_data),
      .hu_rs_rd_err        (hu_rs_rd_err),
      .rs_re_req           (rs_re_req),
      .rs_re_we            (rs_re_we),
      .rs_re_copy          (rs_re_copy),
      .rs_re_active        (rs_re_active),
      .rs_re_field         (rs_re_field),
      .rs_re_layer         (rs_re_layer),
      .rs_re_slot          (rs_re_slot),
      .rs_re_lo            (rs_re_lo),
      .rs_re_hi            (rs_re_hi),
      .rs_re_valid         (rs_re_valid),
      .re_hu_ack           (re_hu_ack),
      .re_hu_lo            (re_hu_lo),
      .re_hu_hi            (re_hu_hi),
      .re_hu_valid         (re_hu_valid),
      .re_hu_parity_err    (re_hu_parity_err),
      .rs_rt_req           (rs_rt_req),
      .rs_rt_addr          (rs_rt_addr),
      .rt_ue_ack           (rt_ue_ack),
      .rt_ue_rvalid        (rt_ue_rvalid),
      .rt_ue_rdata         (rt_ue_rdata),
      .rt_ue_uncorrectable (rt_ue_uncorrectable),
      .rs_vec_id           (rs_vec_id),
      .rs_vec_set_listed   (rs_vec_set_listed),
      .rs_vec_new_version  (rs_vec_new_version),
      .rs_vec_set_placed   (rs_vec_set_placed),
      .rs_vec_set_committed(rs_vec_set_committed),
      .rs_vec_listed_bit   (rs_vec_listed_bit),
      .rs_vec_placed_bit   (rs_vec_placed_bit),
      .rs_place_walk_load  (rs_place_walk_load),
      .rs_place_walk_clear (rs_place_walk_clear),
      .rs_walk_found       (rs_walk_found),
      .rs_walk_index       (rs_walk_index)
  );

  // ===========================================================================
  // Flip, passes and completion
  // ===========================================================================
  wire rs_fin_ue_req;
  wire [1:0] rs_fin_ue_op;
  wire [DNB_RID_W-1:0] rs_fin_rule_id;
  wire rs_fin_version;
  wire rs_fin_walk_load;
  wire [1:0] rs_fin_walk_source;
  wire rs_fin_walk_clear;

  dnb_rs_finish u_finish (
      .clk               (clk),
      .rst_n             (rst_n),
      .rs_fin_flip       (rs_fin_flip),
      .rs_fin_end        (rs_fin_end),
      .rs_fin_placing    (rs_fin_placing),
      .rs_fin_status     (rs_fin_status),
      .rs_fin_reason     (rs_fin_reason),
      .rs_fin_hard_fault (rs_fin_hard_fault),
      .rs_fin_entries    (rs_fin_entries),
      .rs_fin_moves      (rs_fin_moves),
      .rs_fin_active     (rs_fin_active),
      .rs_fin_taken      (rs_fin_taken),
      .rs_hu_cpl_valid   (rs_hu_cpl_valid),
      .hu_ue_cpl_ready   (hu_ue_cpl_ready),
      .rs_hu_cpl_status  (rs_hu_cpl_status),
      .rs_hu_cpl_reason  (rs_hu_cpl_reason),
      .rs_hu_cpl_entries (rs_hu_cpl_entries),
      .rs_hu_cpl_moves   (rs_hu_cpl_moves),
      .rs_hu_hard_fault  (rs_hu_hard_fault),
      .rs_fin_ue_req     (rs_fin_ue_req),
      .rs_fin_ue_op      (rs_fin_ue_op),
      .rs_fin_rule_id    (rs_fin_rule_id),
      .rs_fin_version    (rs_fin_version),
      .ue_rs_done        (ue_rs_done),
      .ue_rs_status      (ue_rs_status),
      .ue_rs_hard_fault  (ue_rs_hard_fault),
      .rs_re_flip_req    (rs_re_flip_req),
      .re_hu_flip_done   (re_hu_flip_done),
      .re_hu_flip_ok     (re_hu_flip_ok),
      .rs_fin_walk_load  (rs_fin_walk_load),
      .rs_fin_walk_source(rs_fin_walk_source),
      .rs_fin_walk_clear (rs_fin_walk_clear),
      .rs_walk_found     (rs_walk_found),
      .rs_walk_index     (rs_walk_index),
      .rs_walk_version   (rs_walk_version),
      .rs_vec_clear      (rs_vec_clear)
  );

  // ===========================================================================
  // Engine port
  // ===========================================================================

  // PLACE runs before the hand-over and the passes after it, never together
  assign rs_ue_req     = rs_place_ue_req | rs_fin_ue_req;
  assign rs_ue_op      = rs_fin_active ? rs_fin_ue_op : DNB_RS_OP_PLACE;
  assign rs_ue_first   = rs_place_first;
  assign rs_ue_rule_id = rs_fin_active ? rs_fin_rule_id : rs_place_rule_id;
  assign rs_ue_version = rs_fin_active & rs_fin_version;
  assign rs_ue_phase   = re_phase;

  // ===========================================================================
  // Rule vectors
  // ===========================================================================
  dnb_rs_vec u_vec (
      .clk                 (clk),
      .rst_n               (rst_n),
      .rs_vec_id           (rs_vec_id),
      .rs_vec_set_listed   (rs_vec_set_listed),
      .rs_vec_new_version  (rs_vec_new_version),
      .rs_vec_set_placed   (rs_vec_set_placed),
      .rs_vec_set_committed(rs_vec_set_committed),
      .rs_vec_clear        (rs_vec_clear),
      .rs_vec_listed_bit   (rs_vec_listed_bit),
      .rs_vec_placed_bit   (rs_vec_placed_bit),
      .ue_rs_rule_upd      (ue_rs_rule_upd),
      .ue_rs_rule_upd_id   (ue_rs_rule_upd_id),
      .ue_rs_rule_upd_coded(ue_rs_rule_upd_coded),
      .rs_walk_load        (rs_place_walk_load | rs_fin_walk_load),
      .rs_walk_source      (rs_place_walk_load ? WALK_UNLISTED : rs_fin_walk_source),
      .rs_walk_clear       (rs_place_walk_clear | rs_fin_walk_clear),
      .rs_walk_found       (rs_walk_found),
      .rs_walk_index       (rs_walk_index),
      .rs_walk_version     (rs_walk_version),
      .sc_rs_rule_id       (sc_rs_rule_id),
      .rs_sc_listed        (rs_sc_listed),
      .rs_sc_version       (rs_sc_version)
  );

endmodule
