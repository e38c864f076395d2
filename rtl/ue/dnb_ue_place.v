// =============================================================================
// dnb_ue_place.v : entry placement, moves and broadcasts
// =============================================================================

module dnb_ue_place #(
    parameter BANKS       = 8,
    parameter ROWS        = 128,
    parameter KEY_W       = 160,
    parameter CHAIN_DEPTH = 32,
    parameter OP_W        = 4,
    parameter PRI_W       = 16,
    parameter RID_W       = 10,
    parameter STATE_W     = 3
) (
    input wire clk,
    input wire rst_n,

    // Engine control
    input  wire               pl_clear,
    input  wire               pl_budget_clear,
    input  wire               pl_place,
    input  wire               pl_bcast,
    input  wire               pl_purge,
    input  wire [   OP_W-1:0] pl_bcast_op,
    input  wire               pl_bcast_version,
    input  wire [2*KEY_W-1:0] pl_value,
    input  wire [2*KEY_W-1:0] pl_mask,
    input  wire [  PRI_W-1:0] pl_priority,
    input  wire [  RID_W-1:0] pl_rule_id,
    input  wire               pl_version,
    input  wire               pl_pair,
    input  wire [  BANKS-1:0] pl_bank_en,
    input  wire               pl_scale_start,
    input  wire [        9:0] pl_scale_entries,
    input  wire [       10:0] pl_scale_free,
    output reg                pl_done,
    output reg  [        1:0] pl_status,
    output reg  [       15:0] pl_moves,
    output wire               pl_idle,

    // Error manager
    output wire ue_sc_repair_wait,
    input  wire sc_ue_hard_fault,

    // Array
    input wire [      BANKS*ROWS-1:0] ta_ovl_hit,
    input wire [      BANKS*ROWS-1:0] ta_ovl_prec,
    input wire                        ta_ovl_err,
    input wire                        ta_err_any,
    input wire [      BANKS*ROWS-1:0] ta_row_free,
    input wire [BANKS*ROWS*RID_W-1:0] ta_row_rule_id,
    input wire [      BANKS*ROWS-1:0] ta_row_error,

    // Scheduler
    output wire                          ue_ms_req,
    output reg  [              OP_W-1:0] ue_ms_op,
    output reg  [$clog2(BANKS*ROWS)-1:0] ue_ms_row,
    output reg  [$clog2(BANKS*ROWS)-1:0] ue_ms_src_row,
    output reg  [           2*KEY_W-1:0] ue_ms_value,
    output reg  [           2*KEY_W-1:0] ue_ms_mask,
    output reg  [             PRI_W-1:0] ue_ms_priority,
    output reg  [             RID_W-1:0] ue_ms_rule_id,
    output reg                           ue_ms_version,
    output wire                          ue_ms_poison,
    output reg  [           STATE_W-1:0] ue_ms_state,
    output reg  [             BANKS-1:0] ue_ms_bank_en,
    output reg                           ue_ms_pair,
    input  wire                          ms_ue_gnt,
    input  wire                          ms_ue_rsp_valid,

    // Shadow store
    output wire                             ue_ss_req,
    output wire                             ue_ss_we,
    output wire [   $clog2(BANKS*ROWS)-1:0] ue_ss_addr,
    output wire [2*KEY_W+PRI_W+RID_W+1-1:0] ue_ss_wdata,
    input  wire                             ss_ue_ack,
    input  wire                             ss_ue_rvalid,
    input  wire [2*KEY_W+PRI_W+RID_W+1-1:0] ss_ue_rdata,
    input  wire                             ss_ue_uncorrectable
);

  `include "dnb_entry_defs.vh"
  `include "dnb_place_defs.vh"

  localparam ENTRIES = BANKS * ROWS;
  localparam ENTRY_AW = $clog2(ENTRIES);
  localparam RANK_W = ENTRY_AW + 1;
  localparam CHAIN_W = $clog2(CHAIN_DEPTH);
  localparam VALUE_W = 2 * KEY_W;
  localparam CONTENT_W = 2 * KEY_W + PRI_W + RID_W + 1;

  localparam [31:0] ROWS_WORD = ROWS;
  localparam [ENTRY_AW-1:0] PAIR_STEP = ROWS_WORD[ENTRY_AW-1:0];

  // ===========================================================================
  // Controller registers
  // ===========================================================================
  reg [3:0] state;
  reg [2:0] kind;
  reg [1:0] mode;
  reg [2:0] step;
  reg req_q;
  reg fresh_q;
  reg [RANK_W-1:0] written_count_q;

  // Boundaries of the entry and the chain sides tried
  reg [ENTRY_AW-1:0] hi_q;
  reg hi_found_q;
  reg up_ready_q;
  reg [ENTRY_AW-1:0] lo_q;
  reg lo_found_q;
  reg down_ready_q;
  reg [ENTRY_AW-1:0] wide_q;
  reg [ENTRY_AW-1:0] narrow_q;
  reg down_first_q;
  reg side_late_q;
  reg [ENTRY_AW-1:0] ab_q;
  reg ab_found_q;
  reg [ENTRY_AW-1:0] af_q;
  reg af_found_q;
  reg tried_down_q;
  reg tried_up_q;

  // Move candidate, its window and the entry that bounds it
  reg [ENTRY_AW-1:0] cand_q;
  reg [ENTRY_AW-1:0] inner_q;
  reg [ENTRY_AW-1:0] bound_q;
  reg bound_found_q;
  reg chain_ok_q;
  reg [RID_W-1:0] cand_rule_id_q;
  reg unwind_read_q;

  // ===========================================================================
  // Row sets and boundary vectors
  // ===========================================================================
  // A search result enters in the cycle of its response, and the entry's own
  // sets after a move enter in the cycle of the move's response.
  wire result_in = (state == ST_SLOT) && ms_ue_rsp_valid;
  wire search_e_in = result_in && (kind == KIND_SEARCH_E) && !ta_ovl_err;
  wire search_down_in = result_in && (kind == KIND_SEARCH_DOWN) && !ta_ovl_err;
  wire search_up_in = result_in && (kind == KIND_SEARCH_UP) && !ta_ovl_err;
  wire move_in = result_in && (kind == KIND_MOVE);

  wire step1 = (state == ST_EVAL) && (step == 3'd1);
  wire step2 = (state == ST_EVAL) && (step == 3'd2);
  wire step3 = (state == ST_EVAL) && (step == 3'd3);
  wire step4 = (state == ST_EVAL) && (step == 3'd4);

  wire [ENTRIES-1:0] overlap;
  wire [ENTRIES-1:0] overlap_prec;
  wire [ENTRIES-1:0] overlap_foll;
  wire [ENTRIES-1:0] error_pos;
  wire [ENTRIES-1:0] own_rows;
  wire [ENTRIES-1:0] budget_vec;
  wire [ENTRIES-1:0] above_bound;
  wire [ENTRIES-1:0] below_bound;
  wire [ENTRIES-1:0] count_vec;
  wire ab_found;
  wire [ENTRY_AW-1:0] ab_index;
  wire af_found;
  wire [ENTRY_AW-1:0] af_index;
  wire [ENTRIES-1:0] first_vec;
  wire [ENTRIES-1:0] last_vec;
  wire [ENTRIES-1:0] movable;
  wire [RID_W-1:0] own_id = (kind == KIND_SEARCH_E) ? pl_rule_id : cand_rule_id_q;

  wire room;
  wire [ENTRY_AW-1:0] win_pick;
  wire place_here = (mode == MODE_ENTRY) && room;
  wire place_write = step4 && place_here;
  wire move_issue;
  wire [ENTRY_AW-1:0] move_src;
  wire [ENTRY_AW-1:0] move_dst;
  wire first_found;
  wire [ENTRY_AW-1:0] first_index;

  dnb_ue_sets #(
      .ENTRIES   (ENTRIES),
      .MOVE_AGAIN(PL_MOVE_AGAIN)
  ) u_sets (
      .clk           (clk),
      .rst_n         (rst_n),
      .budget_clear_i(pl_budget_clear),
      .clear_i       (pl_clear),
      .search_i      (search_e_in),
      .overlap_i     (overlap),
      .overlap_prec_i(overlap_prec),
      .overlap_foll_i(overlap_foll),
      .error_pos_i   (error_pos),
      .own_i         (own_rows),
      .move_i        (move_issue),
      .move_src_i    (move_src),
      .move_dst_i    (move_dst),
      .write_i       (place_write),
      .write_row_i   (win_pick),
      .purge_i       ((state == ST_PURGE_PICK) && first_found),
      .purge_row_i   (first_index),
      .sel_entry_i   (search_e_in),
      .sel_moved_i   (move_in),
      .sel_down_i    (search_down_in),
      .sel_up_i      (search_up_in),
      .sel_purge_i   (state == ST_PURGE_SCAN),
      .above_i       (above_bound),
      .below_i       (below_bound),
      .first_vec_o   (first_vec),
      .last_vec_o    (last_vec),
      .movable_o     (movable),
      .budget_o      (budget_vec)
  );

  // ===========================================================================
  // Window bounds and encoders
  // ===========================================================================
  // The bound inputs serve the candidate's own row at its response and the
  // window in step 2, which never fall in the same cycle.
  wire lower_valid = !step2 || ((mode == MODE_ENTRY) ? hi_found_q : (mode == MODE_DOWN) || bound_found_q);
  wire [ENTRY_AW-1:0] lower_index = !step2 ? cand_q
                                  : (mode == MODE_ENTRY) ? hi_q : (mode == MODE_DOWN) ? inner_q : bound_q;
  wire upper_valid = !step2 || ((mode == MODE_ENTRY) ? lo_found_q : (mode == MODE_UP) || bound_found_q);
  wire [ENTRY_AW-1:0] upper_index = !step2 ? cand_q
                                  : (mode == MODE_ENTRY) ? lo_q : (mode == MODE_DOWN) ? bound_q : inner_q;

  wire [ENTRIES-1:0] window;
  wire [ENTRIES-1:0] free_scope;
  wire first_movable;
  wire last_found;
  wire [ENTRY_AW-1:0] last_index;
  wire last_movable;

  dnb_ue_bounds #(
      .BANKS(BANKS),
      .ROWS (ROWS),
      .RID_W(RID_W)
  ) u_bounds (
      .clk            (clk),
      .rst_n          (rst_n),
      .bank_en_i      (pl_bank_en),
      .pair_i         (pl_pair),
      .own_id_i       (own_id),
      .ovl_hit_i      (ta_ovl_hit),
      .ovl_prec_i     (ta_ovl_prec),
      .row_free_i     (ta_row_free),
      .row_rule_id_i  (ta_row_rule_id),
      .row_error_i    (ta_row_error),
      .overlap_o      (overlap),
      .overlap_prec_o (overlap_prec),
      .overlap_foll_o (overlap_foll),
      .error_pos_o    (error_pos),
      .own_o          (own_rows),
      .lower_valid_i  (lower_valid),
      .lower_index_i  (lower_index),
      .upper_valid_i  (upper_valid),
      .upper_index_i  (upper_index),
      .above_o        (above_bound),
      .below_o        (below_bound),
      .first_vec_i    (first_vec),
      .last_vec_i     (last_vec),
      .movable_i      (movable),
      .first_found_o  (first_found),
      .first_index_o  (first_index),
      .first_movable_o(first_movable),
      .last_found_o   (last_found),
      .last_index_o   (last_index),
      .last_movable_o (last_movable),
      .count_o        (count_vec),
      .ab_found_o     (ab_found),
      .ab_index_o     (ab_index),
      .af_found_o     (af_found),
      .af_index_o     (af_index),
      .window_o       (window),
      .free_o         (free_scope)
  );

  // ===========================================================================
  // Rank, scale and target
  // ===========================================================================
  // The rank sum of a new entry is taken in step 1 and multiplied in step 2.
  // A first entry whose scale is still being divided waits in step 2.
  wire scale_ready;
  wire [RANK_W-1:0] budget_count;
  wire down_first;
  wire far_after_found;
  wire [ENTRY_AW-1:0] far_after_row;
  wire far_before_found;
  wire [ENTRY_AW-1:0] far_before_row;
  wire entry_fresh = (mode == MODE_ENTRY) && fresh_q;
  wire target_load = step2 && entry_fresh;
  wire scale_wait = target_load && !scale_ready;

  dnb_ue_rank #(
      .BANKS(BANKS),
      .ROWS (ROWS)
  ) u_rank (
      .clk               (clk),
      .rst_n             (rst_n),
      .bank_en_i         (pl_bank_en),
      .pair_i            (pl_pair),
      .scale_start_i     (pl_scale_start),
      .scale_entries_i   (pl_scale_entries),
      .scale_free_i      (pl_scale_free),
      .scale_ready_o     (scale_ready),
      .count_vec_i       (count_vec),
      .rank_load_i       (step1 && entry_fresh),
      .extra_i           (written_count_q),
      .budget_vec_i      (budget_vec),
      .budget_o          (budget_count),
      .target_load_i     (target_load),
      .entry_mode_i      (mode == MODE_ENTRY),
      .keep_entry_i      ((mode == MODE_ENTRY) && !fresh_q),
      .ab_found_i        (ab_found_q),
      .ab_row_i          (ab_q),
      .af_found_i        (af_found_q),
      .af_row_i          (af_q),
      .down_i            (mode == MODE_DOWN),
      .window_i          (window),
      .window_load_i     (step3),
      .room_o            (room),
      .pick_row_o        (win_pick),
      .free_i            (free_scope),
      .lo_row_i          (first_index),
      .hi_row_i          (last_index),
      .down_first_o      (down_first),
      .far_after_found_o (far_after_found),
      .far_after_row_o   (far_after_row),
      .far_before_found_o(far_before_found),
      .far_before_row_o  (far_before_row)
  );

  // ===========================================================================
  // Move budget
  // ===========================================================================
  // A chain starts while one more move fits the budget, and a candidate is
  // pushed while the moves made plus every candidate of the chain, the next
  // one included, fit it. The budget changes only with a search of the
  // rule's own entries, and both flags are ready by its step 4.
  //
  // BV and the move count M last the whole command, so a REENCODE clears
  // them only with its first placement. pl_moves counts one placement.

  // Width of the budget compares, a move count and its carry
  localparam NEED_W = 17;

  reg [15:0] command_moves_q;
  wire [CHAIN_W-1:0] chain_count;
  wire [NEED_W-1:0] budget_wide = {{(NEED_W - RANK_W) {1'b0}}, budget_count};
  wire [NEED_W-1:0] chain_wide = {{(NEED_W - CHAIN_W) {1'b0}}, chain_count};
  wire [NEED_W-1:0] moves_wide = {1'b0, command_moves_q};
  wire [NEED_W-1:0] push_need = moves_wide + chain_wide + {{(NEED_W - 2) {1'b0}}, 2'd2};
  reg start_ok_q;
  reg push_ok_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      command_moves_q <= 16'd0;
    end else if (pl_budget_clear) begin
      command_moves_q <= 16'd0;
    end else if (move_issue) begin
      command_moves_q <= command_moves_q + 16'd1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_ok_q <= 1'b0;
      push_ok_q  <= 1'b0;
    end else begin
      start_ok_q <= (budget_wide > moves_wide);
      push_ok_q  <= (budget_wide >= push_need);
    end
  end

  // ===========================================================================
  // Decision
  // ===========================================================================
  wire can_down = down_ready_q && start_ok_q;
  wire can_up = up_ready_q && start_ok_q;
  wire down_chosen = can_down && (down_first_q || !can_up);

  wire decide_chain = step4 && (mode != MODE_ENTRY);
  wire move_room = decide_chain && room;
  wire chain_push = decide_chain && !room && chain_ok_q;
  wire chain_fail = decide_chain && !room && !chain_ok_q;

  // The nearer side first, the other side when it fails or cannot start
  wire start_down = step4 && ((mode == MODE_ENTRY) && !room && down_chosen
                            || chain_fail && (mode == MODE_UP) && !tried_down_q && can_down);
  wire start_up = step4 && ((mode == MODE_ENTRY) && !room && can_up && !down_chosen
                          || chain_fail && (mode == MODE_DOWN) && !tried_up_q && can_up);

  // A chain starts empty, also the second side after a failed first
  wire chain_start = step4 && (mode == MODE_ENTRY) || start_down || start_up;

  // ===========================================================================
  // Chain of move candidates
  // ===========================================================================
  wire chain_empty;
  wire chain_room;
  wire [ENTRY_AW-1:0] chain_top;
  wire read_idle;
  wire read_complete;
  wire read_bad;
  wire write_busy;
  wire [VALUE_W-1:0] cand_value;
  wire [VALUE_W-1:0] cand_mask;
  wire [PRI_W-1:0] cand_priority;
  wire [RID_W-1:0] cand_rule_id;
  wire cand_version;

  // The bound of a candidate becomes the next candidate when the candidate
  // has no room, the bound may be moved, whether the rule overlaps it or
  // not, the row it frees lies beyond the window's inner limit, and the
  // budget takes one more candidate.
  wire chain_down_d = first_found && first_movable && chain_room && push_ok_q && (first_index > inner_q);
  wire chain_up_d = last_found && last_movable && chain_room && push_ok_q && (last_index < inner_q);

  // With hi after lo, a chain stops short of the free position past the
  // far neighbour and leaves it for the entry, and does not start without
  // one.
  wire crossed = first_found && last_found && (last_index > first_index);
  wire down_ready = first_found && first_movable && (!crossed || far_after_found);
  wire up_ready = last_found && last_movable && (!crossed || far_before_found);

  // The next candidate is read while the window is searched. The entry
  // reads the start of its nearer side, and a chain without a successor
  // reads the start of the other side. The entry's read starts at hi, and
  // lo takes its place in the next cycle, before the store is addressed,
  // when the down side is chosen. The side encoders and the distance
  // compare did not fit the cycle of the boundary encoders in front of the
  // read address.
  wire read_late = (mode == MODE_ENTRY);
  wire pick_lo = down_ready_q && (down_first || !up_ready_q);
  wire search_read = step1 && ((mode == MODE_ENTRY) ? (down_ready || up_ready)
                             : (mode == MODE_DOWN) ? (chain_down_d || !tried_up_q && can_up)
                             : (chain_up_d || !tried_down_q && can_down));
  wire [ENTRY_AW-1:0] search_row = (mode == MODE_ENTRY) ? last_index
                                 : (mode == MODE_DOWN) ? (chain_down_d ? first_index : hi_q)
                                 : (chain_up_d ? last_index : lo_q);

  // The candidate that moves next on the way back is read while the move
  // ahead of it waits for its slot.
  wire unwind_busy = (state == ST_REQ) || (state == ST_SLOT) || (state == ST_UNWIND);
  wire unwind_read = unwind_busy && (kind == KIND_MOVE) && !chain_empty && !unwind_read_q
                   && !write_busy && read_idle;

  wire read_start = search_read || unwind_read;
  wire [ENTRY_AW-1:0] read_row = unwind_read ? chain_top : search_row;

  // A candidate whose row has gone into error since its search waits for the
  // repair. A row that stays in error is poisoned and is not moved.
  wire unwind_ready = (state == ST_UNWIND) && unwind_read_q && read_complete;
  wire unwind_error = error_pos[chain_top];
  wire unwind_move = unwind_ready && !read_bad && !unwind_error;
  wire unwind_wait = unwind_ready && !read_bad && unwind_error && ta_err_any;
  wire cand_load = (state == ST_LOAD) && read_complete && !read_bad || unwind_move;

  // Every move, from the decision or on the way back along the chain
  assign move_issue = move_room || unwind_move;
  assign move_src   = unwind_move ? chain_top : cand_q;
  assign move_dst   = unwind_move ? ue_ms_src_row : win_pick;

  dnb_ue_chain #(
      .ENTRY_AW (ENTRY_AW),
      .KEY_W    (KEY_W),
      .PRI_W    (PRI_W),
      .RID_W    (RID_W),
      .CONTENT_W(CONTENT_W),
      .DEPTH    (CHAIN_DEPTH),
      .PAIR_STEP(PAIR_STEP)
  ) u_chain (
      .clk               (clk),
      .rst_n             (rst_n),
      .clear_i           (chain_start || (state == ST_IDLE)),
      .push_i            (chain_push),
      .pop_i             (unwind_move),
      .push_row_i        (cand_q),
      .empty_o           (chain_empty),
      .room_o            (chain_room),
      .count_o           (chain_count),
      .top_row_o         (chain_top),
      .read_start_i      (read_start),
      .read_row_i        (read_row),
      .read_alt_row_i    (first_index),
      .read_late_i       (search_read && read_late),
      .pick_alt_i        (pick_lo),
      .pair_i            (pl_pair),
      .read_idle_o       (read_idle),
      .read_complete_o   (read_complete),
      .read_bad_o        (read_bad),
      .value_o           (cand_value),
      .mask_o            (cand_mask),
      .priority_o        (cand_priority),
      .rule_id_o         (cand_rule_id),
      .version_o         (cand_version),
      .write_start_i     (move_issue || place_write),
      .write_row_i       (move_issue ? move_dst : win_pick),
      .write_value_i     (ue_ms_value),
      .write_mask_i      (ue_ms_mask),
      .write_priority_i  (ue_ms_priority),
      .write_rule_id_i   (ue_ms_rule_id),
      .write_version_i   (ue_ms_version),
      .write_busy_o      (write_busy),
      .ss_req_o          (ue_ss_req),
      .ss_we_o           (ue_ss_we),
      .ss_addr_o         (ue_ss_addr),
      .ss_wdata_o        (ue_ss_wdata),
      .ss_ack_i          (ss_ue_ack),
      .ss_rvalid_i       (ss_ue_rvalid),
      .ss_rdata_i        (ss_ue_rdata),
      .ss_uncorrectable_i(ss_ue_uncorrectable)
  );

  // ===========================================================================
  // Controller
  // ===========================================================================
  wire is_bcast = (kind == KIND_BCAST);
  wire bcast_blocked = is_bcast && ta_err_any;

  // A broadcast is withdrawn in any cycle in which a row is in error, so it
  // is never granted into such a slot.
  assign ue_ms_req = req_q && !bcast_blocked;
  assign ue_ms_poison = 1'b0;
  assign ue_sc_repair_wait = (state == ST_REPAIR) || ((state == ST_REQ) && bcast_blocked) || unwind_wait;
  assign pl_idle = (state == ST_IDLE) && read_idle && !write_busy;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state           <= ST_IDLE;
      kind            <= KIND_SEARCH_E;
      mode            <= MODE_ENTRY;
      step            <= 3'd0;
      req_q           <= 1'b0;
      fresh_q         <= 1'b0;
      written_count_q <= {RANK_W{1'b0}};
      pl_done         <= 1'b0;
      pl_status       <= PL_OK;
      pl_moves        <= 16'd0;
      ue_ms_op        <= DNB_OP_NOP;
      ue_ms_row       <= {ENTRY_AW{1'b0}};
      ue_ms_src_row   <= {ENTRY_AW{1'b0}};
      ue_ms_value     <= {VALUE_W{1'b0}};
      ue_ms_mask      <= {VALUE_W{1'b0}};
      ue_ms_priority  <= {PRI_W{1'b0}};
      ue_ms_rule_id   <= {RID_W{1'b0}};
      ue_ms_version   <= 1'b0;
      ue_ms_state     <= DNB_ST_FREE;
      ue_ms_bank_en   <= {BANKS{1'b0}};
      ue_ms_pair      <= 1'b0;
      hi_q            <= {ENTRY_AW{1'b0}};
      hi_found_q      <= 1'b0;
      up_ready_q      <= 1'b0;
      lo_q            <= {ENTRY_AW{1'b0}};
      lo_found_q      <= 1'b0;
      down_ready_q    <= 1'b0;
      wide_q          <= {ENTRY_AW{1'b0}};
      narrow_q        <= {ENTRY_AW{1'b0}};
      down_first_q    <= 1'b0;
      side_late_q     <= 1'b0;
      ab_q            <= {ENTRY_AW{1'b0}};
      ab_found_q      <= 1'b0;
      af_q            <= {ENTRY_AW{1'b0}};
      af_found_q      <= 1'b0;
      tried_down_q    <= 1'b0;
      tried_up_q      <= 1'b0;
      cand_q          <= {ENTRY_AW{1'b0}};
      inner_q         <= {ENTRY_AW{1'b0}};
      bound_q         <= {ENTRY_AW{1'b0}};
      bound_found_q   <= 1'b0;
      chain_ok_q      <= 1'b0;
      cand_rule_id_q  <= {RID_W{1'b0}};
      unwind_read_q   <= 1'b0;
    end else begin
      pl_done <= 1'b0;
      side_late_q <= step1 && (mode == MODE_ENTRY);

      if (side_late_q) begin
        down_first_q <= down_first;
      end

      if (unwind_read) begin
        unwind_read_q <= 1'b1;
      end

      if (pl_clear) begin
        written_count_q <= {RANK_W{1'b0}};
        pl_moves        <= 16'd0;
      end

      // Candidate fields for its search or for its move on the way back
      if (cand_load) begin
        ue_ms_value    <= cand_value;
        ue_ms_mask     <= cand_mask;
        ue_ms_priority <= cand_priority;
        ue_ms_rule_id  <= cand_rule_id;
        ue_ms_version  <= cand_version;
        ue_ms_bank_en  <= pl_bank_en;
        ue_ms_pair     <= pl_pair;
      end

      // Move request, with the destination's shadow words first
      if (move_issue) begin
        kind          <= KIND_MOVE;
        req_q         <= 1'b1;
        state         <= ST_REQ;
        ue_ms_op      <= DNB_OP_MOVE;
        ue_ms_row     <= move_dst;
        ue_ms_src_row <= move_src;
        ue_ms_state   <= DNB_ST_VALID;
        unwind_read_q <= 1'b0;
        pl_moves      <= pl_moves + 16'd1;
      end

      case (state)
        ST_IDLE: begin
          unwind_read_q <= 1'b0;
          if (pl_place) begin
            kind           <= KIND_SEARCH_E;
            req_q          <= 1'b1;
            state          <= ST_REQ;
            ue_ms_op       <= DNB_OP_OVERLAP;
            ue_ms_value    <= pl_value;
            ue_ms_mask     <= pl_mask;
            ue_ms_priority <= pl_priority;
            ue_ms_rule_id  <= pl_rule_id;
            ue_ms_version  <= pl_version;
            ue_ms_bank_en  <= pl_bank_en;
            ue_ms_pair     <= pl_pair;
          end else if (pl_purge) begin
            state <= ST_PURGE_SCAN;
          end else if (pl_bcast) begin
            kind           <= KIND_BCAST;
            req_q          <= 1'b1;
            state          <= ST_REQ;
            ue_ms_op       <= pl_bcast_op;
            ue_ms_value    <= {VALUE_W{1'b0}};
            ue_ms_mask     <= {VALUE_W{1'b0}};
            ue_ms_priority <= {PRI_W{1'b0}};
            ue_ms_rule_id  <= pl_rule_id;
            ue_ms_version  <= pl_bcast_version;
            ue_ms_bank_en  <= {BANKS{1'b0}};
            ue_ms_pair     <= 1'b0;
          end
        end

        ST_REQ: begin
          if (ue_ms_req && ms_ue_gnt) begin
            req_q <= 1'b0;
            if (kind == KIND_WRITE) begin
              state     <= ST_IDLE;
              pl_done   <= 1'b1;
              pl_status <= PL_OK;
            end else if (kind == KIND_PURGE) begin
              state <= ST_PURGE_SCAN;
            end else begin
              state <= ST_SLOT;
            end
          end else if (bcast_blocked) begin
            req_q <= 1'b0;
            state <= ST_REPAIR;
          end
        end

        ST_SLOT: begin
          if (ms_ue_rsp_valid) begin
            if (is_bcast) begin
              // An upset in the slot itself is repaired and the broadcast
              // repeated, which leaves rows it already changed as they are.
              if (ta_err_any) begin
                state <= ST_REPAIR;
              end else begin
                state     <= ST_IDLE;
                pl_done   <= 1'b1;
                pl_status <= PL_OK;
              end
            end else if (kind != KIND_MOVE && ta_ovl_err) begin
              // A row in error can hide an overlap, so the search is
              // repeated once the rows are repaired.
              state <= ST_REPAIR;
            end else if (kind == KIND_MOVE && !chain_empty) begin
              state <= ST_UNWIND;
            end else begin
              state <= ST_EVAL;
              step <= 3'd1;
              fresh_q <= (kind != KIND_MOVE);
              mode    <= (kind == KIND_SEARCH_DOWN) ? MODE_DOWN
                       : (kind == KIND_SEARCH_UP) ? MODE_UP : MODE_ENTRY;
            end
          end
        end

        ST_EVAL: begin
          if (!scale_wait) begin
            step <= step + 3'd1;
          end

          // Step 1, boundaries, chain limits and the nearer chain side
          if (step == 3'd1) begin
            if (mode == MODE_ENTRY) begin
              lo_q         <= first_index;
              lo_found_q   <= first_found;
              down_ready_q <= down_ready;
              hi_q         <= last_index;
              hi_found_q   <= last_found;
              up_ready_q   <= up_ready;
              wide_q       <= crossed ? far_after_row : first_index;
              narrow_q     <= crossed ? far_before_row : last_index;
              if (fresh_q) begin
                ab_q       <= ab_index;
                ab_found_q <= ab_found;
                af_q       <= af_index;
                af_found_q <= af_found;
              end
            end else if (mode == MODE_DOWN) begin
              bound_q       <= first_index;
              bound_found_q <= first_found;
              chain_ok_q    <= chain_down_d;
            end else begin
              bound_q       <= last_index;
              bound_found_q <= last_found;
              chain_ok_q    <= chain_up_d;
            end
          end

          // Step 4, decision
          if (step4) begin
            if (place_here) begin
              kind            <= KIND_WRITE;
              req_q           <= 1'b1;
              state           <= ST_REQ;
              ue_ms_op        <= DNB_OP_WRITE;
              ue_ms_row       <= win_pick;
              ue_ms_state     <= DNB_ST_PENDING;
              ue_ms_value     <= pl_value;
              ue_ms_mask      <= pl_mask;
              ue_ms_priority  <= pl_priority;
              ue_ms_rule_id   <= pl_rule_id;
              ue_ms_version   <= pl_version;
              ue_ms_bank_en   <= pl_bank_en;
              ue_ms_pair      <= pl_pair;
              written_count_q <= written_count_q + 1'b1;
            end else if (chain_push) begin
              kind    <= (mode == MODE_DOWN) ? KIND_SEARCH_DOWN : KIND_SEARCH_UP;
              state   <= ST_LOAD;
              cand_q  <= bound_q;
              inner_q <= bound_q;
            end else if (start_down) begin
              kind         <= KIND_SEARCH_DOWN;
              state        <= ST_LOAD;
              cand_q       <= lo_q;
              inner_q      <= wide_q;
              tried_down_q <= 1'b1;
              tried_up_q   <= tried_up_q && (mode != MODE_ENTRY);
            end else if (start_up) begin
              kind         <= KIND_SEARCH_UP;
              state        <= ST_LOAD;
              cand_q       <= hi_q;
              inner_q      <= narrow_q;
              tried_up_q   <= 1'b1;
              tried_down_q <= tried_down_q && (mode != MODE_ENTRY);
            end else if (!move_room) begin
              state     <= ST_IDLE;
              pl_done   <= 1'b1;
              pl_status <= PL_NO_SLOT;
            end
          end
        end

        // Load the candidate's search once its shadow words are in
        ST_LOAD: begin
          if (read_complete) begin
            if (read_bad) begin
              state     <= ST_IDLE;
              pl_done   <= 1'b1;
              pl_status <= PL_BAD_SHADOW;
            end else begin
              req_q          <= 1'b1;
              state          <= ST_REQ;
              ue_ms_op       <= DNB_OP_OVERLAP;
              cand_rule_id_q <= cand_rule_id;
            end
          end
        end

        // Move the next candidate back along the chain into the row that the
        // move before it freed. That row bounded its window, so no search is
        // needed.
        ST_UNWIND: begin
          if (unwind_ready && read_bad) begin
            state     <= ST_IDLE;
            pl_done   <= 1'b1;
            pl_status <= PL_BAD_SHADOW;
          end else if (unwind_ready && unwind_error) begin
            if (sc_ue_hard_fault) begin
              state     <= ST_IDLE;
              pl_done   <= 1'b1;
              pl_status <= PL_HARD_FAULT;
            end else if (!ta_err_any) begin
              state     <= ST_IDLE;
              pl_done   <= 1'b1;
              pl_status <= PL_NO_SLOT;
            end
          end
        end

        ST_REPAIR: begin
          if (sc_ue_hard_fault) begin
            state     <= ST_IDLE;
            pl_done   <= 1'b1;
            pl_status <= PL_HARD_FAULT;
          end else if (!ta_err_any) begin
            req_q <= 1'b1;
            state <= ST_REQ;
          end
        end

        // The written rows go FREE by single-row state writes, which are
        // allowed while rows are in error
        ST_PURGE_SCAN: begin
          state <= ST_PURGE_PICK;
        end

        ST_PURGE_PICK: begin
          if (first_found) begin
            kind        <= KIND_PURGE;
            req_q       <= 1'b1;
            state       <= ST_REQ;
            ue_ms_op    <= DNB_OP_STATE;
            ue_ms_row   <= first_index;
            ue_ms_state <= DNB_ST_FREE;
            ue_ms_pair  <= pl_pair;
          end else begin
            state     <= ST_IDLE;
            pl_done   <= 1'b1;
            pl_status <= PL_OK;
          end
        end

        default: begin
          state <= ST_IDLE;
        end
      endcase
    end
  end

endmodule
