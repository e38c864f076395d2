// =============================================================================
// m81_miter.sv : re-encode placement control against its M81 mutant
// =============================================================================

module m81_miter (
    clk,
    rst_n,
    ms_init_done,
    hu_rs_cmd_valid,
    hu_ue_cmd,
    rs_fin_taken,
    ue_rs_done,
    ue_rs_status,
    ue_rs_hard_fault,
    ue_rs_entries,
    ue_rs_moves,
    ue_rs_free_ipv4,
    ue_rs_free_ipv6,
    ue_rs_free_egress,
    hu_rs_rd_done,
    hu_rs_rd_data,
    hu_rs_rd_err,
    re_hu_ack,
    re_hu_lo,
    re_hu_hi,
    re_hu_valid,
    re_hu_parity_err,
    rt_ue_ack,
    rt_ue_rvalid,
    rt_ue_rdata,
    rt_ue_uncorrectable,
    rs_vec_listed_bit,
    rs_vec_placed_bit,
    rs_walk_found,
    rs_walk_index,
    list_same
);

  `include "dnb_params.vh"
  `include "dnb_key_defs.vh"
  `include "dnb_cmd_defs.vh"

  localparam FREE_W = 11;

  input wire clk;
  input wire rst_n;
  input wire ms_init_done;
  input wire hu_rs_cmd_valid;
  input wire [DNB_CMD_W-1:0] hu_ue_cmd;
  input wire rs_fin_taken;
  input wire ue_rs_done;
  input wire [3:0] ue_rs_status;
  input wire ue_rs_hard_fault;
  input wire [DNB_RID_W-1:0] ue_rs_entries;
  input wire [15:0] ue_rs_moves;
  input wire [FREE_W-1:0] ue_rs_free_ipv4;
  input wire [FREE_W-1:0] ue_rs_free_ipv6;
  input wire [FREE_W-1:0] ue_rs_free_egress;
  input wire hu_rs_rd_done;
  input wire [DNB_CMD_W-1:0] hu_rs_rd_data;
  input wire hu_rs_rd_err;
  input wire re_hu_ack;
  input wire [DNB_PORT_W-1:0] re_hu_lo;
  input wire [DNB_PORT_W-1:0] re_hu_hi;
  input wire re_hu_valid;
  input wire re_hu_parity_err;
  input wire rt_ue_ack;
  input wire rt_ue_rvalid;
  input wire [DNB_RT_DATA_W-1:0] rt_ue_rdata;
  input wire rt_ue_uncorrectable;
  input wire rs_vec_listed_bit;
  input wire rs_vec_placed_bit;
  input wire rs_walk_found;
  input wire [DNB_RID_W-1:0] rs_walk_index;

  // The compare of the two list CRCs, cut free by m81_miter.ys and shared
  input wire list_same;

  wire gold_rs_hu_cmd_ready, gate_rs_hu_cmd_ready;
  wire gold_rs_hu_idle, gate_rs_hu_idle;
  wire [DNB_RID_W-1:0] gold_rs_hu_cpl_rule_id, gate_rs_hu_cpl_rule_id;
  wire gold_rs_fin_flip, gate_rs_fin_flip;
  wire gold_rs_fin_end, gate_rs_fin_end;
  wire gold_rs_fin_placing, gate_rs_fin_placing;
  wire [3:0] gold_rs_fin_status, gate_rs_fin_status;
  wire [7:0] gold_rs_fin_reason, gate_rs_fin_reason;
  wire gold_rs_fin_hard_fault, gate_rs_fin_hard_fault;
  wire [DNB_RID_W-1:0] gold_rs_fin_entries, gate_rs_fin_entries;
  wire [15:0] gold_rs_fin_moves, gate_rs_fin_moves;
  wire gold_rs_place_ue_req, gate_rs_place_ue_req;
  wire gold_rs_place_first, gate_rs_place_first;
  wire [DNB_RID_W-1:0] gold_rs_place_rule_id, gate_rs_place_rule_id;
  wire [63:0] gold_rs_ue_src, gate_rs_ue_src;
  wire [63:0] gold_rs_ue_dst, gate_rs_ue_dst;
  wire gold_rs_hu_rd_req, gate_rs_hu_rd_req;
  wire [DNB_RE_BUF_W-1:0] gold_rs_hu_rd_addr, gate_rs_hu_rd_addr;
  wire gold_rs_re_req, gate_rs_re_req;
  wire gold_rs_re_we, gate_rs_re_we;
  wire gold_rs_re_copy, gate_rs_re_copy;
  wire gold_rs_re_active, gate_rs_re_active;
  wire gold_rs_re_field, gate_rs_re_field;
  wire gold_rs_re_layer, gate_rs_re_layer;
  wire [DNB_SLOT_AW-1:0] gold_rs_re_slot, gate_rs_re_slot;
  wire [DNB_PORT_W-1:0] gold_rs_re_lo, gate_rs_re_lo;
  wire [DNB_PORT_W-1:0] gold_rs_re_hi, gate_rs_re_hi;
  wire gold_rs_re_valid, gate_rs_re_valid;
  wire gold_rs_rt_req, gate_rs_rt_req;
  wire [DNB_RID_W-1:0] gold_rs_rt_addr, gate_rs_rt_addr;
  wire [DNB_RID_W-1:0] gold_rs_vec_id, gate_rs_vec_id;
  wire gold_rs_vec_set_listed, gate_rs_vec_set_listed;
  wire gold_rs_vec_new_version, gate_rs_vec_new_version;
  wire gold_rs_vec_set_placed, gate_rs_vec_set_placed;
  wire gold_rs_vec_set_committed, gate_rs_vec_set_committed;
  wire gold_rs_place_walk_load, gate_rs_place_walk_load;
  wire gold_rs_place_walk_clear, gate_rs_place_walk_clear;

  // Registers exposed by m81_miter.ys
  wire [4:0] gold_r_state, gate_r_state;
  wire [2:0] gold_r_step, gate_r_step;
  wire [39:0] gold_r_buf_addr, gate_r_buf_addr;
  wire [10:0] gold_r_list_len, gate_r_list_len;
  wire [8:0] gold_r_record, gate_r_record;
  wire [4:0] gold_r_slot_index, gate_r_slot_index;
  wire [1:0] gold_r_entry_sel, gate_r_entry_sel;
  wire [10:0] gold_r_entry_num, gate_r_entry_num;
  wire [9:0] gold_r_rule_id, gate_r_rule_id;
  wire gold_r_rt_acked, gate_r_rt_acked;
  wire gold_r_field_sel, gate_r_field_sel;
  wire gold_r_bank_sel, gate_r_bank_sel;
  wire gold_r_from_copy, gate_r_from_copy;
  wire [9:0] gold_r_entries, gate_r_entries;
  wire [15:0] gold_r_moves, gate_r_moves;
  wire [3:0] gold_r_status, gate_r_status;
  wire [7:0] gold_r_reason, gate_r_reason;
  wire gold_r_hard_fault, gate_r_hard_fault;
  wire gold_r_placing, gate_r_placing;
  wire gold_r_expand_count_valid, gate_r_expand_count_valid;
  wire [4:0] gold_r_expand_src_count, gate_r_expand_src_count;
  wire [4:0] gold_r_expand_dst_count, gate_r_expand_dst_count;
  wire [9:0] gold_r_expand_count, gate_r_expand_count;
  wire [15:0] gold_r_expand_src_value, gate_r_expand_src_value;
  wire [15:0] gold_r_expand_src_mask, gate_r_expand_src_mask;
  wire [15:0] gold_r_expand_dst_value, gate_r_expand_dst_value;
  wire [15:0] gold_r_expand_dst_mask, gate_r_expand_dst_mask;
  wire [15:0] gold_r_expand_src_first, gate_r_expand_src_first;
  wire [15:0] gold_r_expand_src_bound, gate_r_expand_src_bound;
  wire [15:0] gold_r_expand_dst_first, gate_r_expand_dst_first;
  wire [15:0] gold_r_expand_dst_bound, gate_r_expand_dst_bound;
  wire [15:0] gold_r_expand_src_first_mask, gate_r_expand_src_first_mask;
  wire [15:0] gold_r_expand_dst_first_mask, gate_r_expand_dst_first_mask;
  wire [2:0] gold_r_expand_state, gate_r_expand_state;
  wire gold_r_expand_src_done, gate_r_expand_src_done;
  wire gold_r_expand_dst_done, gate_r_expand_dst_done;
  wire [19:0] gold_r_list_sum_egress, gate_r_list_sum_egress;
  wire [19:0] gold_r_list_sum_ipv6, gate_r_list_sum_ipv6;
  wire [19:0] gold_r_list_sum_ipv4, gate_r_list_sum_ipv4;
  wire [15:0] gold_r_list_active_hi, gate_r_list_active_hi;
  wire [15:0] gold_r_list_active_lo, gate_r_list_active_lo;
  wire gold_r_list_active_valid, gate_r_list_active_valid;
  wire [9:0] gold_r_list_word_dst, gate_r_list_word_dst;
  wire [9:0] gold_r_list_word_src, gate_r_list_word_src;
  wire [1:0] gold_r_list_word_profile, gate_r_list_word_profile;
  wire [15:0] gold_r_list_prev_hi, gate_r_list_prev_hi;
  wire [1023:0] gold_r_list_record_data, gate_r_list_record_data;
  wire [27:0] gold_r_list_layer_counts, gate_r_list_layer_counts;
  wire gold_r_list_rs_word_version, gate_r_list_rs_word_version;
  wire gold_r_list_rs_word_in_use, gate_r_list_rs_word_in_use;
  wire gold_r_list_rs_word_uncorrectable, gate_r_list_rs_word_uncorrectable;

  dnb_rs_place_gold gold (
      .clk                             (clk),
      .rst_n                           (rst_n),
      .ms_init_done                    (ms_init_done),
      .hu_rs_cmd_valid                 (hu_rs_cmd_valid),
      .hu_ue_cmd                       (hu_ue_cmd),
      .rs_fin_taken                    (rs_fin_taken),
      .ue_rs_done                      (ue_rs_done),
      .ue_rs_status                    (ue_rs_status),
      .ue_rs_hard_fault                (ue_rs_hard_fault),
      .ue_rs_entries                   (ue_rs_entries),
      .ue_rs_moves                     (ue_rs_moves),
      .ue_rs_free_ipv4                 (ue_rs_free_ipv4),
      .ue_rs_free_ipv6                 (ue_rs_free_ipv6),
      .ue_rs_free_egress               (ue_rs_free_egress),
      .hu_rs_rd_done                   (hu_rs_rd_done),
      .hu_rs_rd_data                   (hu_rs_rd_data),
      .hu_rs_rd_err                    (hu_rs_rd_err),
      .re_hu_ack                       (re_hu_ack),
      .re_hu_lo                        (re_hu_lo),
      .re_hu_hi                        (re_hu_hi),
      .re_hu_valid                     (re_hu_valid),
      .re_hu_parity_err                (re_hu_parity_err),
      .rt_ue_ack                       (rt_ue_ack),
      .rt_ue_rvalid                    (rt_ue_rvalid),
      .rt_ue_rdata                     (rt_ue_rdata),
      .rt_ue_uncorrectable             (rt_ue_uncorrectable),
      .rs_vec_listed_bit               (rs_vec_listed_bit),
      .rs_vec_placed_bit               (rs_vec_placed_bit),
      .rs_walk_found                   (rs_walk_found),
      .rs_walk_index                   (rs_walk_index),
      .rs_hu_cmd_ready                 (gold_rs_hu_cmd_ready),
      .rs_hu_idle                      (gold_rs_hu_idle),
      .rs_hu_cpl_rule_id               (gold_rs_hu_cpl_rule_id),
      .rs_fin_flip                     (gold_rs_fin_flip),
      .rs_fin_end                      (gold_rs_fin_end),
      .rs_fin_placing                  (gold_rs_fin_placing),
      .rs_fin_status                   (gold_rs_fin_status),
      .rs_fin_reason                   (gold_rs_fin_reason),
      .rs_fin_hard_fault               (gold_rs_fin_hard_fault),
      .rs_fin_entries                  (gold_rs_fin_entries),
      .rs_fin_moves                    (gold_rs_fin_moves),
      .rs_place_ue_req                 (gold_rs_place_ue_req),
      .rs_place_first                  (gold_rs_place_first),
      .rs_place_rule_id                (gold_rs_place_rule_id),
      .rs_ue_src                       (gold_rs_ue_src),
      .rs_ue_dst                       (gold_rs_ue_dst),
      .rs_hu_rd_req                    (gold_rs_hu_rd_req),
      .rs_hu_rd_addr                   (gold_rs_hu_rd_addr),
      .rs_re_req                       (gold_rs_re_req),
      .rs_re_we                        (gold_rs_re_we),
      .rs_re_copy                      (gold_rs_re_copy),
      .rs_re_active                    (gold_rs_re_active),
      .rs_re_field                     (gold_rs_re_field),
      .rs_re_layer                     (gold_rs_re_layer),
      .rs_re_slot                      (gold_rs_re_slot),
      .rs_re_lo                        (gold_rs_re_lo),
      .rs_re_hi                        (gold_rs_re_hi),
      .rs_re_valid                     (gold_rs_re_valid),
      .rs_rt_req                       (gold_rs_rt_req),
      .rs_rt_addr                      (gold_rs_rt_addr),
      .rs_vec_id                       (gold_rs_vec_id),
      .rs_vec_set_listed               (gold_rs_vec_set_listed),
      .rs_vec_new_version              (gold_rs_vec_new_version),
      .rs_vec_set_placed               (gold_rs_vec_set_placed),
      .rs_vec_set_committed            (gold_rs_vec_set_committed),
      .rs_place_walk_load              (gold_rs_place_walk_load),
      .rs_place_walk_clear             (gold_rs_place_walk_clear),
      .state                           (gold_r_state),
      .step                            (gold_r_step),
      .buf_addr                        (gold_r_buf_addr),
      .list_len                        (gold_r_list_len),
      .record                          (gold_r_record),
      .slot_index                      (gold_r_slot_index),
      .entry_sel                       (gold_r_entry_sel),
      .entry_num                       (gold_r_entry_num),
      .rule_id                         (gold_r_rule_id),
      .rt_acked                        (gold_r_rt_acked),
      .field_sel                       (gold_r_field_sel),
      .bank_sel                        (gold_r_bank_sel),
      .from_copy                       (gold_r_from_copy),
      .entries                         (gold_r_entries),
      .moves                           (gold_r_moves),
      .status                          (gold_r_status),
      .reason                          (gold_r_reason),
      .hard_fault                      (gold_r_hard_fault),
      .placing                         (gold_r_placing),
      .\u_list.u_expand.count_valid    (gold_r_expand_count_valid),
      .\u_list.u_expand.src_count      (gold_r_expand_src_count),
      .\u_list.u_expand.dst_count      (gold_r_expand_dst_count),
      .\u_list.u_expand.count          (gold_r_expand_count),
      .\u_list.u_expand.src_value      (gold_r_expand_src_value),
      .\u_list.u_expand.src_mask       (gold_r_expand_src_mask),
      .\u_list.u_expand.dst_value      (gold_r_expand_dst_value),
      .\u_list.u_expand.dst_mask       (gold_r_expand_dst_mask),
      .\u_list.u_expand.src_first      (gold_r_expand_src_first),
      .\u_list.u_expand.src_bound      (gold_r_expand_src_bound),
      .\u_list.u_expand.dst_first      (gold_r_expand_dst_first),
      .\u_list.u_expand.dst_bound      (gold_r_expand_dst_bound),
      .\u_list.u_expand.src_first_mask (gold_r_expand_src_first_mask),
      .\u_list.u_expand.dst_first_mask (gold_r_expand_dst_first_mask),
      .\u_list.u_expand.state          (gold_r_expand_state),
      .\u_list.u_expand.src_done       (gold_r_expand_src_done),
      .\u_list.u_expand.dst_done       (gold_r_expand_dst_done),
      .\u_list.sum_egress              (gold_r_list_sum_egress),
      .\u_list.sum_ipv6                (gold_r_list_sum_ipv6),
      .\u_list.sum_ipv4                (gold_r_list_sum_ipv4),
      .\u_list.active_hi               (gold_r_list_active_hi),
      .\u_list.active_lo               (gold_r_list_active_lo),
      .\u_list.active_valid            (gold_r_list_active_valid),
      .\u_list.word_dst                (gold_r_list_word_dst),
      .\u_list.word_src                (gold_r_list_word_src),
      .\u_list.word_profile            (gold_r_list_word_profile),
      .\u_list.prev_hi                 (gold_r_list_prev_hi),
      .\u_list.record_data             (gold_r_list_record_data),
      .\u_list.layer_counts            (gold_r_list_layer_counts),
      .\u_list.rs_word_version         (gold_r_list_rs_word_version),
      .\u_list.rs_word_in_use          (gold_r_list_rs_word_in_use),
      .\u_list.rs_word_uncorrectable   (gold_r_list_rs_word_uncorrectable),
      .list_same                       (list_same)
  );

  dnb_rs_place_gate gate (
      .clk                             (clk),
      .rst_n                           (rst_n),
      .ms_init_done                    (ms_init_done),
      .hu_rs_cmd_valid                 (hu_rs_cmd_valid),
      .hu_ue_cmd                       (hu_ue_cmd),
      .rs_fin_taken                    (rs_fin_taken),
      .ue_rs_done                      (ue_rs_done),
      .ue_rs_status                    (ue_rs_status),
      .ue_rs_hard_fault                (ue_rs_hard_fault),
      .ue_rs_entries                   (ue_rs_entries),
      .ue_rs_moves                     (ue_rs_moves),
      .ue_rs_free_ipv4                 (ue_rs_free_ipv4),
      .ue_rs_free_ipv6                 (ue_rs_free_ipv6),
      .ue_rs_free_egress               (ue_rs_free_egress),
      .hu_rs_rd_done                   (hu_rs_rd_done),
      .hu_rs_rd_data                   (hu_rs_rd_data),
      .hu_rs_rd_err                    (hu_rs_rd_err),
      .re_hu_ack                       (re_hu_ack),
      .re_hu_lo                        (re_hu_lo),
      .re_hu_hi                        (re_hu_hi),
      .re_hu_valid                     (re_hu_valid),
      .re_hu_parity_err                (re_hu_parity_err),
      .rt_ue_ack                       (rt_ue_ack),
      .rt_ue_rvalid                    (rt_ue_rvalid),
      .rt_ue_rdata                     (rt_ue_rdata),
      .rt_ue_uncorrectable             (rt_ue_uncorrectable),
      .rs_vec_listed_bit               (rs_vec_listed_bit),
      .rs_vec_placed_bit               (rs_vec_placed_bit),
      .rs_walk_found                   (rs_walk_found),
      .rs_walk_index                   (rs_walk_index),
      .rs_hu_cmd_ready                 (gate_rs_hu_cmd_ready),
      .rs_hu_idle                      (gate_rs_hu_idle),
      .rs_hu_cpl_rule_id               (gate_rs_hu_cpl_rule_id),
      .rs_fin_flip                     (gate_rs_fin_flip),
      .rs_fin_end                      (gate_rs_fin_end),
      .rs_fin_placing                  (gate_rs_fin_placing),
      .rs_fin_status                   (gate_rs_fin_status),
      .rs_fin_reason                   (gate_rs_fin_reason),
      .rs_fin_hard_fault               (gate_rs_fin_hard_fault),
      .rs_fin_entries                  (gate_rs_fin_entries),
      .rs_fin_moves                    (gate_rs_fin_moves),
      .rs_place_ue_req                 (gate_rs_place_ue_req),
      .rs_place_first                  (gate_rs_place_first),
      .rs_place_rule_id                (gate_rs_place_rule_id),
      .rs_ue_src                       (gate_rs_ue_src),
      .rs_ue_dst                       (gate_rs_ue_dst),
      .rs_hu_rd_req                    (gate_rs_hu_rd_req),
      .rs_hu_rd_addr                   (gate_rs_hu_rd_addr),
      .rs_re_req                       (gate_rs_re_req),
      .rs_re_we                        (gate_rs_re_we),
      .rs_re_copy                      (gate_rs_re_copy),
      .rs_re_active                    (gate_rs_re_active),
      .rs_re_field                     (gate_rs_re_field),
      .rs_re_layer                     (gate_rs_re_layer),
      .rs_re_slot                      (gate_rs_re_slot),
      .rs_re_lo                        (gate_rs_re_lo),
      .rs_re_hi                        (gate_rs_re_hi),
      .rs_re_valid                     (gate_rs_re_valid),
      .rs_rt_req                       (gate_rs_rt_req),
      .rs_rt_addr                      (gate_rs_rt_addr),
      .rs_vec_id                       (gate_rs_vec_id),
      .rs_vec_set_listed               (gate_rs_vec_set_listed),
      .rs_vec_new_version              (gate_rs_vec_new_version),
      .rs_vec_set_placed               (gate_rs_vec_set_placed),
      .rs_vec_set_committed            (gate_rs_vec_set_committed),
      .rs_place_walk_load              (gate_rs_place_walk_load),
      .rs_place_walk_clear             (gate_rs_place_walk_clear),
      .state                           (gate_r_state),
      .step                            (gate_r_step),
      .buf_addr                        (gate_r_buf_addr),
      .list_len                        (gate_r_list_len),
      .record                          (gate_r_record),
      .slot_index                      (gate_r_slot_index),
      .entry_sel                       (gate_r_entry_sel),
      .entry_num                       (gate_r_entry_num),
      .rule_id                         (gate_r_rule_id),
      .rt_acked                        (gate_r_rt_acked),
      .field_sel                       (gate_r_field_sel),
      .bank_sel                        (gate_r_bank_sel),
      .from_copy                       (gate_r_from_copy),
      .entries                         (gate_r_entries),
      .moves                           (gate_r_moves),
      .status                          (gate_r_status),
      .reason                          (gate_r_reason),
      .hard_fault                      (gate_r_hard_fault),
      .placing                         (gate_r_placing),
      .\u_list.u_expand.count_valid    (gate_r_expand_count_valid),
      .\u_list.u_expand.src_count      (gate_r_expand_src_count),
      .\u_list.u_expand.dst_count      (gate_r_expand_dst_count),
      .\u_list.u_expand.count          (gate_r_expand_count),
      .\u_list.u_expand.src_value      (gate_r_expand_src_value),
      .\u_list.u_expand.src_mask       (gate_r_expand_src_mask),
      .\u_list.u_expand.dst_value      (gate_r_expand_dst_value),
      .\u_list.u_expand.dst_mask       (gate_r_expand_dst_mask),
      .\u_list.u_expand.src_first      (gate_r_expand_src_first),
      .\u_list.u_expand.src_bound      (gate_r_expand_src_bound),
      .\u_list.u_expand.dst_first      (gate_r_expand_dst_first),
      .\u_list.u_expand.dst_bound      (gate_r_expand_dst_bound),
      .\u_list.u_expand.src_first_mask (gate_r_expand_src_first_mask),
      .\u_list.u_expand.dst_first_mask (gate_r_expand_dst_first_mask),
      .\u_list.u_expand.state          (gate_r_expand_state),
      .\u_list.u_expand.src_done       (gate_r_expand_src_done),
      .\u_list.u_expand.dst_done       (gate_r_expand_dst_done),
      .\u_list.sum_egress              (gate_r_list_sum_egress),
      .\u_list.sum_ipv6                (gate_r_list_sum_ipv6),
      .\u_list.sum_ipv4                (gate_r_list_sum_ipv4),
      .\u_list.active_hi               (gate_r_list_active_hi),
      .\u_list.active_lo               (gate_r_list_active_lo),
      .\u_list.active_valid            (gate_r_list_active_valid),
      .\u_list.word_dst                (gate_r_list_word_dst),
      .\u_list.word_src                (gate_r_list_word_src),
      .\u_list.word_profile            (gate_r_list_word_profile),
      .\u_list.prev_hi                 (gate_r_list_prev_hi),
      .\u_list.record_data             (gate_r_list_record_data),
      .\u_list.layer_counts            (gate_r_list_layer_counts),
      .\u_list.rs_word_version         (gate_r_list_rs_word_version),
      .\u_list.rs_word_in_use          (gate_r_list_rs_word_in_use),
      .\u_list.rs_word_uncorrectable   (gate_r_list_rs_word_uncorrectable),
      .list_same                       (list_same)
  );

  // ===========================================================================
  // Reset
  // ===========================================================================

  // Both copies start in reset, and rst_n stays free after that.
  reg first = 1'b1;

  always @(posedge clk) first <= 1'b0;

  always @(*) begin
    if (first) assume (!rst_n);
  end

  // ===========================================================================
  // First buffer read since reset
  // ===========================================================================

  // The slot index is loaded on every buffer read before a table access uses
  // it, so its reset value differs only until the first read ends, and the
  // code table address and data registers only until one cycle later. A
  // table request needs a further cycle, so it never sees the difference.
  reg loaded;
  reg loaded_late;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loaded      <= 1'b0;
      loaded_late <= 1'b0;
    end else begin
      loaded      <= loaded | (gold_rs_hu_rd_req & hu_rs_rd_done);
      loaded_late <= loaded;
    end
  end

  // ===========================================================================
  // Equality
  // ===========================================================================

  wire outputs_equal = (gold_rs_hu_cmd_ready == gate_rs_hu_cmd_ready)
      && (gold_rs_hu_idle == gate_rs_hu_idle)
      && (gold_rs_hu_cpl_rule_id == gate_rs_hu_cpl_rule_id)
      && (gold_rs_fin_flip == gate_rs_fin_flip)
      && (gold_rs_fin_end == gate_rs_fin_end)
      && (gold_rs_fin_placing == gate_rs_fin_placing)
      && (gold_rs_fin_status == gate_rs_fin_status)
      && (gold_rs_fin_reason == gate_rs_fin_reason)
      && (gold_rs_fin_hard_fault == gate_rs_fin_hard_fault)
      && (gold_rs_fin_entries == gate_rs_fin_entries)
      && (gold_rs_fin_moves == gate_rs_fin_moves)
      && (gold_rs_place_ue_req == gate_rs_place_ue_req)
      && (gold_rs_place_first == gate_rs_place_first)
      && (gold_rs_place_rule_id == gate_rs_place_rule_id)
      && (gold_rs_ue_src == gate_rs_ue_src)
      && (gold_rs_ue_dst == gate_rs_ue_dst)
      && (gold_rs_hu_rd_req == gate_rs_hu_rd_req)
      && (gold_rs_hu_rd_addr == gate_rs_hu_rd_addr)
      && (gold_rs_re_req == gate_rs_re_req)
      && (gold_rs_re_we == gate_rs_re_we)
      && (gold_rs_re_copy == gate_rs_re_copy)
      && (gold_rs_rt_req == gate_rs_rt_req)
      && (gold_rs_rt_addr == gate_rs_rt_addr)
      && (gold_rs_vec_id == gate_rs_vec_id)
      && (gold_rs_vec_set_listed == gate_rs_vec_set_listed)
      && (gold_rs_vec_new_version == gate_rs_vec_new_version)
      && (gold_rs_vec_set_placed == gate_rs_vec_set_placed)
      && (gold_rs_vec_set_committed == gate_rs_vec_set_committed)
      && (gold_rs_place_walk_load == gate_rs_place_walk_load)
      && (gold_rs_place_walk_clear == gate_rs_place_walk_clear);

  wire bundle_equal = (gold_rs_re_active == gate_rs_re_active)
      && (gold_rs_re_field == gate_rs_re_field)
      && (gold_rs_re_layer == gate_rs_re_layer)
      && (gold_rs_re_slot == gate_rs_re_slot)
      && (gold_rs_re_lo == gate_rs_re_lo)
      && (gold_rs_re_hi == gate_rs_re_hi)
      && (gold_rs_re_valid == gate_rs_re_valid);

  wire matched_equal = (gold_r_state == gate_r_state)
      && (gold_r_step == gate_r_step)
      && (gold_r_buf_addr == gate_r_buf_addr)
      && (gold_r_list_len == gate_r_list_len)
      && (gold_r_record == gate_r_record)
      && (gold_r_entry_sel == gate_r_entry_sel)
      && (gold_r_entry_num == gate_r_entry_num)
      && (gold_r_rule_id == gate_r_rule_id)
      && (gold_r_rt_acked == gate_r_rt_acked)
      && (gold_r_field_sel == gate_r_field_sel)
      && (gold_r_bank_sel == gate_r_bank_sel)
      && (gold_r_from_copy == gate_r_from_copy)
      && (gold_r_entries == gate_r_entries)
      && (gold_r_moves == gate_r_moves)
      && (gold_r_status == gate_r_status)
      && (gold_r_reason == gate_r_reason)
      && (gold_r_hard_fault == gate_r_hard_fault)
      && (gold_r_placing == gate_r_placing)
      && (gold_r_expand_count_valid == gate_r_expand_count_valid)
      && (gold_r_expand_src_count == gate_r_expand_src_count)
      && (gold_r_expand_dst_count == gate_r_expand_dst_count)
      && (gold_r_expand_count == gate_r_expand_count)
      && (gold_r_expand_src_value == gate_r_expand_src_value)
      && (gold_r_expand_src_mask == gate_r_expand_src_mask)
      && (gold_r_expand_dst_value == gate_r_expand_dst_value)
      && (gold_r_expand_dst_mask == gate_r_expand_dst_mask)
      && (gold_r_expand_src_first == gate_r_expand_src_first)
      && (gold_r_expand_src_bound == gate_r_expand_src_bound)
      && (gold_r_expand_dst_first == gate_r_expand_dst_first)
      && (gold_r_expand_dst_bound == gate_r_expand_dst_bound)
      && (gold_r_expand_src_first_mask == gate_r_expand_src_first_mask)
      && (gold_r_expand_dst_first_mask == gate_r_expand_dst_first_mask)
      && (gold_r_expand_state == gate_r_expand_state)
      && (gold_r_expand_src_done == gate_r_expand_src_done)
      && (gold_r_expand_dst_done == gate_r_expand_dst_done)
      && (gold_r_list_sum_egress == gate_r_list_sum_egress)
      && (gold_r_list_sum_ipv6 == gate_r_list_sum_ipv6)
      && (gold_r_list_sum_ipv4 == gate_r_list_sum_ipv4)
      && (gold_r_list_active_hi == gate_r_list_active_hi)
      && (gold_r_list_active_lo == gate_r_list_active_lo)
      && (gold_r_list_active_valid == gate_r_list_active_valid)
      && (gold_r_list_word_dst[8:0] == gate_r_list_word_dst[8:0])
      && (gold_r_list_word_src[8:0] == gate_r_list_word_src[8:0])
      && (gold_r_list_word_profile == gate_r_list_word_profile)
      && (gold_r_list_prev_hi == gate_r_list_prev_hi)
      && (gold_r_list_record_data == gate_r_list_record_data)
      && (gold_r_list_layer_counts == gate_r_list_layer_counts)
      && (gold_r_list_rs_word_version == gate_r_list_rs_word_version)
      && (gold_r_list_rs_word_in_use == gate_r_list_rs_word_in_use)
      && (gold_r_list_rs_word_uncorrectable == gate_r_list_rs_word_uncorrectable);

  wire slot_equal = gold_r_slot_index == gate_r_slot_index;

  // Bit 9 of the rule table fields (the top bit of the code) reaches no
  // logic, so its register is removed and the exposed bit is left undriven.
  wire unused_field_bits = ^{gold_r_list_word_dst[9], gate_r_list_word_dst[9],
                             gold_r_list_word_src[9], gate_r_list_word_src[9]};

  // Before the first buffer read ends, the control is in IDLE, RECORD, READ
  // or FINISH, and no table request is high until the cycle after.
  wire early_state = (gold_r_state == 5'd0) || (gold_r_state == 5'd1) || (gold_r_state == 5'd2)
      || (gold_r_state == 5'd19);

  // The ports and the registers form one assertion, so that the invariant
  // helps prove the ports.
  always @(*) begin
    assert (outputs_equal && (!gold_rs_re_req || bundle_equal) && matched_equal
            && (!loaded || slot_equal) && (!loaded_late || bundle_equal)
            && (loaded || early_state) && (loaded_late || !gold_rs_re_req));
  end

  // ===========================================================================
  // Reachability
  // ===========================================================================

  // The mutant must show on the unqualified address, and a table access must
  // be reachable, so that the proof above is not vacuous.
  always @(*) begin
    cover (gold_rs_re_slot != gate_rs_re_slot);
    cover (gold_rs_re_req);
  end

endmodule
