// =============================================================================
// dnb_ue_place.v : entry placement, moves and broadcasts
// =============================================================================

module dnb_ue_place #(
    parameter BANKS = 8,
    parameter ROWS  = 128,
    parameter KEY_W = 160,
    parameter CHAIN_DEPTH = 8
) (
    clk,
    rst_n,
    pl_clear,
    pl_place,
    pl_bcast,
    pl_purge,
    pl_bcast_op,
    pl_bcast_version,
    pl_value,
    pl_mask,
    pl_priority,
    pl_rule_id,
    pl_version,
    pl_pair,
    pl_bank_en,
    pl_done,
    pl_status,
    pl_moves,
    pl_idle,
    ue_sc_repair_wait,
    sc_ue_hard_fault,
    ta_ovl_hit,
    ta_ovl_prec,
    ta_ovl_err,
    ta_err_any,
    ta_row_free,
    ta_row_rule_id,
    ta_row_error,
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
    ue_ss_req,
    ue_ss_we,
    ue_ss_addr,
    ue_ss_wdata,
    ss_ue_ack,
    ss_ue_rvalid,
    ss_ue_rdata,
    ss_ue_uncorrectable
);

  `include "dnb_params.vh"
  `include "dnb_entry_defs.vh"

  localparam ENTRIES = BANKS * ROWS;
  localparam ENTRY_AW = $clog2(ENTRIES);
  localparam VALUE_W = 2 * KEY_W;

  // Shadow word, the DNB_CT_* layout for any key width
  localparam CT_VALUE = 0;
  localparam CT_MASK = KEY_W;
  localparam CT_PRIORITY = 2 * KEY_W;
  localparam CT_RULE_ID = CT_PRIORITY + DNB_PRI_W;
  localparam CT_VERSION = CT_RULE_ID + DNB_RID_W;
  localparam CONTENT_W = CT_VERSION + 1;

  localparam [31:0] ROWS_WORD = ROWS;
  localparam [ENTRY_AW-1:0] PAIR_STEP = ROWS_WORD[ENTRY_AW-1:0];

  // Completion of a placement or broadcast
  localparam [1:0] PL_OK = 2'd0;
  localparam [1:0] PL_NO_SLOT = 2'd1;
  localparam [1:0] PL_BAD_SHADOW = 2'd2;
  localparam [1:0] PL_HARD_FAULT = 2'd3;

  // Controller states
  localparam [3:0] ST_IDLE = 4'd0;
  localparam [3:0] ST_REQ = 4'd1;
  localparam [3:0] ST_SLOT = 4'd2;
  localparam [3:0] ST_EVAL = 4'd3;
  localparam [3:0] ST_LOAD = 4'd4;
  localparam [3:0] ST_REPAIR = 4'd5;
  localparam [3:0] ST_PURGE_SCAN = 4'd6;
  localparam [3:0] ST_PURGE_PICK = 4'd7;
  localparam [3:0] ST_UNWIND = 4'd8;

  // Slot kinds
  localparam [2:0] KIND_SEARCH_E = 3'd0;
  localparam [2:0] KIND_SEARCH_DOWN = 3'd1;
  localparam [2:0] KIND_SEARCH_UP = 3'd2;
  localparam [2:0] KIND_WRITE = 3'd3;
  localparam [2:0] KIND_MOVE = 3'd4;
  localparam [2:0] KIND_BCAST = 3'd5;
  localparam [2:0] KIND_PURGE = 3'd6;

  // Evaluation modes
  localparam [1:0] MODE_ENTRY = 2'd0;
  localparam [1:0] MODE_DOWN = 2'd1;
  localparam [1:0] MODE_UP = 2'd2;

  // ===========================================================================
  // Ports
  // ===========================================================================
  input wire clk;
  input wire rst_n;

  // Engine control
  input wire pl_clear;
  input wire pl_place;
  input wire pl_bcast;
  input wire pl_purge;
  input wire [DNB_OP_W-1:0] pl_bcast_op;
  input wire pl_bcast_version;
  input wire [VALUE_W-1:0] pl_value;
  input wire [VALUE_W-1:0] pl_mask;
  input wire [DNB_PRI_W-1:0] pl_priority;
  input wire [DNB_RID_W-1:0] pl_rule_id;
  input wire pl_version;
  input wire pl_pair;
  input wire [BANKS-1:0] pl_bank_en;
  output reg pl_done;
  output reg [1:0] pl_status;
  output reg [15:0] pl_moves;
  output wire pl_idle;

  // Error manager
  output wire ue_sc_repair_wait;
  input wire sc_ue_hard_fault;

  // Array
  input wire [ENTRIES-1:0] ta_ovl_hit;
  input wire [ENTRIES-1:0] ta_ovl_prec;
  input wire ta_ovl_err;
  input wire ta_err_any;
  input wire [ENTRIES-1:0] ta_row_free;
  input wire [ENTRIES*DNB_RID_W-1:0] ta_row_rule_id;
  input wire [ENTRIES-1:0] ta_row_error;

  // Scheduler
  output wire ue_ms_req;
  output reg [DNB_OP_W-1:0] ue_ms_op;
  output reg [ENTRY_AW-1:0] ue_ms_row;
  output reg [ENTRY_AW-1:0] ue_ms_src_row;
  output reg [VALUE_W-1:0] ue_ms_value;
  output reg [VALUE_W-1:0] ue_ms_mask;
  output reg [DNB_PRI_W-1:0] ue_ms_priority;
  output reg [DNB_RID_W-1:0] ue_ms_rule_id;
  output reg ue_ms_version;
  output wire ue_ms_poison;
  output reg [DNB_STATE_W-1:0] ue_ms_state;
  output reg [BANKS-1:0] ue_ms_bank_en;
  output reg ue_ms_pair;
  input wire ms_ue_gnt;
  input wire ms_ue_rsp_valid;

  // Shadow store
  output wire ue_ss_req;
  output wire ue_ss_we;
  output wire [ENTRY_AW-1:0] ue_ss_addr;
  output wire [CONTENT_W-1:0] ue_ss_wdata;
  input wire ss_ue_ack;
  input wire ss_ue_rvalid;
  input wire [CONTENT_W-1:0] ss_ue_rdata;
  input wire ss_ue_uncorrectable;

  // ===========================================================================
  // Controller registers
  // ===========================================================================
  reg [3:0] state;
  reg [2:0] kind;
  reg [1:0] mode;
  reg [2:0] step;
  reg req_q;

  // Command vectors: rows the rule overlaps, rows holding moved entries, and
  // the entry's own precedence sets as moves change them
  reg [ENTRIES-1:0] overlap_q;
  reg [ENTRIES-1:0] moved_q;
  reg [ENTRIES-1:0] prec_q;
  reg [ENTRIES-1:0] foll_q;

  // Rows written by the command, freed one by one when a hard fault forbids
  // the RETIRE
  reg [ENTRIES-1:0] written_q;

  // Boundaries of the entry, rows numbered in position order
  reg [ENTRY_AW-1:0] hi_q;
  reg hi_found_q;
  reg hi_movable_q;
  reg [ENTRY_AW-1:0] lo_q;
  reg lo_found_q;
  reg lo_movable_q;
  reg [ENTRY_AW-1:0] wide_q;
  reg [ENTRY_AW-1:0] narrow_q;

  // Move candidate, its window and the entry that bounds it
  reg [ENTRY_AW-1:0] cand_q;
  reg [ENTRY_AW-1:0] inner_q;
  reg [ENTRY_AW-1:0] bound_q;
  reg bound_found_q;
  reg chain_ok_q;
  reg [DNB_RID_W-1:0] cand_rule_id_q;
  reg unwind_read_q;

  // Search start of the window and its results
  reg [ENTRY_AW-1:0] start_q;
  reg [ENTRY_AW-1:0] win_start_q;
  reg win_start_found_q;
  reg [ENTRY_AW-1:0] win_last_q;
  reg win_last_found_q;

  // ===========================================================================
  // Row vectors
  // ===========================================================================
  wire [ENTRIES-1:0] overlap;
  wire [ENTRIES-1:0] overlap_prec;
  wire [ENTRIES-1:0] overlap_foll;
  wire [ENTRIES-1:0] error_pos;
  wire [ENTRIES-1:0] above_bound;
  wire [ENTRIES-1:0] below_bound;
  wire [DNB_RID_W-1:0] own_id;
  wire [ENTRY_AW-1:0] lower_index;
  wire lower_valid;
  wire [ENTRY_AW-1:0] upper_index;
  wire upper_valid;

  // ===========================================================================
  // Stage A, boundary vectors
  // ===========================================================================
  // A search result enters in the cycle of its response, and the entry's own
  // sets after a move enter in the cycle of the move's response.
  wire result_in = (state == ST_SLOT) && ms_ue_rsp_valid;
  wire search_e_in = result_in && (kind == KIND_SEARCH_E) && !ta_ovl_err;
  wire search_down_in = result_in && (kind == KIND_SEARCH_DOWN) && !ta_ovl_err;
  wire search_up_in = result_in && (kind == KIND_SEARCH_UP) && !ta_ovl_err;
  wire move_in = result_in && (kind == KIND_MOVE);

  assign own_id = (kind == KIND_SEARCH_E) ? pl_rule_id : cand_rule_id_q;

  // Rows that may be moved, each entry at most once
  wire [ENTRIES-1:0] movable = (overlap_q | (overlap & {ENTRIES{search_e_in}}))
                             & ~moved_q & ~error_pos;

  // The candidate's own neighbors bound its move, so every overlapping row
  // past it counts, not only its followers.
  reg [ENTRIES-1:0] first_vec;
  reg [ENTRIES-1:0] last_vec;

  always @(*) begin
    first_vec = {ENTRIES{1'b0}};
    last_vec  = {ENTRIES{1'b0}};
    if (search_e_in) begin
      first_vec = overlap_foll;
      last_vec  = overlap_prec;
    end else if (move_in) begin
      first_vec = foll_q;
      last_vec  = prec_q;
    end else if (search_down_in) begin
      first_vec = overlap & above_bound;
    end else if (search_up_in) begin
      last_vec = overlap & below_bound;
    end else if (state == ST_PURGE_SCAN) begin
      first_vec = written_q;
    end
  end

  // ===========================================================================
  // Stage C, bounds of the window
  // ===========================================================================
  // The bound inputs serve stage A of a candidate (its own row) and stage C
  // (the window), which never fall in the same cycle.
  wire stage_c = (state == ST_EVAL) && (step == 3'd2);

  assign lower_valid = stage_c ? ((mode == MODE_ENTRY) ? hi_found_q
                                : (mode == MODE_DOWN) ? 1'b1 : bound_found_q)
                               : 1'b1;
  assign lower_index = stage_c ? ((mode == MODE_ENTRY) ? hi_q
                                : (mode == MODE_DOWN) ? inner_q : bound_q)
                               : cand_q;
  assign upper_valid = stage_c ? ((mode == MODE_ENTRY) ? lo_found_q
                                : (mode == MODE_DOWN) ? bound_found_q : 1'b1)
                               : 1'b1;
  assign upper_index = stage_c ? ((mode == MODE_ENTRY) ? lo_q
                                : (mode == MODE_DOWN) ? bound_q : inner_q)
                               : cand_q;

  wire first_found;
  wire [ENTRY_AW-1:0] first_index;
  wire first_movable;
  wire last_found;
  wire [ENTRY_AW-1:0] last_index;
  wire last_movable;
  wire [ENTRY_AW-1:0] profile_first;
  wire [ENTRY_AW-1:0] profile_last;
  wire win_start_found;
  wire [ENTRY_AW-1:0] win_start_index;
  wire win_last_found;
  wire [ENTRY_AW-1:0] win_last_index;

  dnb_ue_bounds #(
      .BANKS(BANKS),
      .ROWS (ROWS),
      .RID_W(DNB_RID_W)
  ) u_bounds (
      .clk              (clk),
      .rst_n            (rst_n),
      .bank_en_i        (pl_bank_en),
      .pair_i           (pl_pair),
      .own_id_i         (own_id),
      .ovl_hit_i        (ta_ovl_hit),
      .ovl_prec_i       (ta_ovl_prec),
      .row_free_i       (ta_row_free),
      .row_rule_id_i    (ta_row_rule_id),
      .row_error_i      (ta_row_error),
      .overlap_o        (overlap),
      .overlap_prec_o   (overlap_prec),
      .overlap_foll_o   (overlap_foll),
      .error_pos_o      (error_pos),
      .lower_valid_i    (lower_valid),
      .lower_index_i    (lower_index),
      .upper_valid_i    (upper_valid),
      .upper_index_i    (upper_index),
      .above_o          (above_bound),
      .below_o          (below_bound),
      .first_vec_i      (first_vec),
      .last_vec_i       (last_vec),
      .movable_i        (movable),
      .first_found_o    (first_found),
      .first_index_o    (first_index),
      .first_movable_o  (first_movable),
      .last_found_o     (last_found),
      .last_index_o     (last_index),
      .last_movable_o   (last_movable),
      .profile_first_o  (profile_first),
      .profile_last_o   (profile_last),
      .window_en_i      (stage_c),
      .start_index_i    (start_q),
      .win_start_found_o(win_start_found),
      .win_start_index_o(win_start_index),
      .win_last_found_o (win_last_found),
      .win_last_index_o (win_last_index)
  );

  // ===========================================================================
  // Search start in the window
  // ===========================================================================
  // The window runs from span_low to span_end - 1, where a missing bound
  // gives the profile's end, and its middle rounds up. The search starts at
  // the middle for an entry with a neighbor, and at the window's start for an
  // entry without one and for an up move. It is set in step 1, as soon as the
  // bounds are known. An empty window can give any start, because no free
  // position is found in it.
  wire [ENTRY_AW:0] span_low = (mode == MODE_DOWN) ? {1'b0, inner_q} + 1'b1
                             : last_found ? {1'b0, last_index} + 1'b1
                             : {1'b0, profile_first};
  wire [ENTRY_AW:0] span_end = (mode == MODE_UP) ? {1'b0, inner_q}
                             : first_found ? {1'b0, first_index}
                             : {1'b0, profile_last} + 1'b1;
  wire [ENTRY_AW-1:0] span_middle = span_low[ENTRY_AW:1] + span_end[ENTRY_AW:1]
                                  + {{(ENTRY_AW - 1) {1'b0}}, span_low[0] & span_end[0]};
  wire start_at_low = (mode == MODE_UP) || ((mode == MODE_ENTRY) && !first_found && !last_found);

  // ===========================================================================
  // Decision
  // ===========================================================================
  wire step1 = (state == ST_EVAL) && (step == 3'd1);
  wire step4 = (state == ST_EVAL) && (step == 3'd4);

  // A new entry takes the first free position from the search start on, or
  // the window's last free position when none lies there. A down move takes
  // the last free position and an up move the first.
  wire [ENTRY_AW-1:0] win_pick = ((mode != MODE_DOWN) && win_start_found_q) ? win_start_q : win_last_q;

  wire place_here = (mode == MODE_ENTRY) && win_last_found_q;
  wire try_down = (mode == MODE_ENTRY) && !win_last_found_q && lo_found_q && lo_movable_q;
  wire try_up = ((mode == MODE_ENTRY) && !win_last_found_q && !(lo_found_q && lo_movable_q)
              || (mode == MODE_DOWN) && !win_last_found_q && !chain_ok_q) && hi_found_q && hi_movable_q;

  wire decide_down = step4 && (mode == MODE_DOWN);
  wire decide_up = step4 && (mode == MODE_UP);
  wire room = win_last_found_q;
  wire move_room = (decide_down || decide_up) && room;
  wire chain_push = (decide_down || decide_up) && !room && chain_ok_q;

  // A chain starts empty from the entry, and an up chain that follows a
  // failed down chain drops the down candidates.
  wire chain_start = step4 && ((mode == MODE_ENTRY) || try_up);

  // ===========================================================================
  // Chain of move candidates
  // ===========================================================================
  wire chain_empty;
  wire chain_room;
  wire [ENTRY_AW-1:0] chain_top;
  wire read_idle;
  wire read_complete;
  wire read_bad;
  wire [CONTENT_W-1:0] word0;
  wire [VALUE_W-1:0] word1;
  wire rd_ss_req;
  wire [ENTRY_AW-1:0] rd_ss_addr;

  reg wr_req_q;
  reg [ENTRY_AW-1:0] wr_addr_q;
  reg wr_second_q;

  // The bound of a candidate becomes the next candidate when the candidate
  // has no room, the bound may be moved, and the row it frees lies beyond
  // the window's inner limit.
  wire chain_down_d = first_found && first_movable && chain_room && (first_index > inner_q);
  wire chain_up_d = last_found && last_movable && chain_room && (last_index < inner_q);

  // The next candidate is read while the window is still being searched. A
  // down candidate without a successor reads the entry's hi instead, which
  // the up move that follows a failed chain needs.
  wire read_lo_d = first_found && first_movable;
  wire read_hi_d = last_found && last_movable;
  wire search_read = step1 && ((mode == MODE_ENTRY) ? (read_lo_d || read_hi_d)
                             : (mode == MODE_DOWN) ? (chain_down_d || (hi_found_q && hi_movable_q))
                             : chain_up_d);
  wire [ENTRY_AW-1:0] search_row = (mode == MODE_ENTRY) ? (read_lo_d ? first_index : last_index)
                                 : (mode == MODE_DOWN) ? (chain_down_d ? first_index : hi_q)
                                 : last_index;

  // The candidate that moves next on the way back is read while the move
  // ahead of it waits for its slot.
  wire unwind_busy = (state == ST_REQ) || (state == ST_SLOT) || (state == ST_UNWIND);
  wire unwind_read = unwind_busy && (kind == KIND_MOVE) && !chain_empty && !unwind_read_q
                   && !wr_req_q && read_idle;

  wire read_start = search_read || unwind_read;
  wire [ENTRY_AW-1:0] read_row = unwind_read ? chain_top : search_row;

  // A candidate whose row has gone into error since its search waits for the
  // repair. A row that stays in error is poisoned and is not moved.
  wire unwind_ready = (state == ST_UNWIND) && unwind_read_q && read_complete;
  wire unwind_error = error_pos[chain_top];
  wire unwind_move = unwind_ready && !read_bad && !unwind_error;
  wire unwind_wait = unwind_ready && !read_bad && unwind_error && ta_err_any;

  dnb_ue_chain #(
      .ENTRY_AW (ENTRY_AW),
      .VALUE_W  (VALUE_W),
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
      .top_row_o         (chain_top),
      .read_start_i      (read_start),
      .read_row_i        (read_row),
      .pair_i            (pl_pair),
      .write_busy_i      (wr_req_q),
      .read_idle_o       (read_idle),
      .read_complete_o   (read_complete),
      .read_bad_o        (read_bad),
      .word0_o           (word0),
      .word1_o           (word1),
      .ss_req_o          (rd_ss_req),
      .ss_addr_o         (rd_ss_addr),
      .ss_ack_i          (ss_ue_ack),
      .ss_rvalid_i       (ss_ue_rvalid),
      .ss_rdata_i        (ss_ue_rdata),
      .ss_uncorrectable_i(ss_ue_uncorrectable)
  );

  // ===========================================================================
  // Shadow writes ahead of a row write or move
  // ===========================================================================
  // The engine has the first claim on the store, so both words are written
  // before the granted slot executes.
  wire [KEY_W-1:0] wr_value_half = wr_second_q ? ue_ms_value[KEY_W+:KEY_W] : ue_ms_value[0+:KEY_W];
  wire [KEY_W-1:0] wr_mask_half = wr_second_q ? ue_ms_mask[KEY_W+:KEY_W] : ue_ms_mask[0+:KEY_W];

  assign ue_ss_req   = rd_ss_req | wr_req_q;
  assign ue_ss_we    = wr_req_q;
  assign ue_ss_addr  = wr_req_q ? wr_addr_q : rd_ss_addr;
  assign ue_ss_wdata = {ue_ms_version, ue_ms_rule_id, ue_ms_priority, wr_mask_half, wr_value_half};

  // ===========================================================================
  // Moves
  // ===========================================================================
  // Every move, from the decision or on the way back along the chain. The
  // entry's precedence sets follow the moved entry.
  wire move_issue = (step4 && move_room) || unwind_move;
  wire [ENTRY_AW-1:0] move_src = unwind_move ? chain_top : cand_q;
  wire [ENTRY_AW-1:0] move_dst = unwind_move ? ue_ms_src_row : win_pick;

  wire [ENTRIES-1:0] src_bit = {{(ENTRIES - 1) {1'b0}}, 1'b1} << move_src;
  wire [ENTRIES-1:0] dst_bit = {{(ENTRIES - 1) {1'b0}}, 1'b1} << move_dst;
  wire src_foll = |(foll_q & src_bit);
  wire src_prec = |(prec_q & src_bit);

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
  assign pl_idle = (state == ST_IDLE) && read_idle && !wr_req_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state             <= ST_IDLE;
      kind              <= KIND_SEARCH_E;
      mode              <= MODE_ENTRY;
      step              <= 3'd0;
      req_q             <= 1'b0;
      pl_done           <= 1'b0;
      pl_status         <= PL_OK;
      pl_moves          <= 16'd0;
      wr_req_q          <= 1'b0;
      wr_addr_q         <= {ENTRY_AW{1'b0}};
      wr_second_q       <= 1'b0;
      ue_ms_op          <= DNB_OP_NOP;
      ue_ms_row         <= {ENTRY_AW{1'b0}};
      ue_ms_src_row     <= {ENTRY_AW{1'b0}};
      ue_ms_value       <= {VALUE_W{1'b0}};
      ue_ms_mask        <= {VALUE_W{1'b0}};
      ue_ms_priority    <= {DNB_PRI_W{1'b0}};
      ue_ms_rule_id     <= {DNB_RID_W{1'b0}};
      ue_ms_version     <= 1'b0;
      ue_ms_state       <= DNB_ST_FREE;
      ue_ms_bank_en     <= {BANKS{1'b0}};
      ue_ms_pair        <= 1'b0;
      overlap_q         <= {ENTRIES{1'b0}};
      moved_q           <= {ENTRIES{1'b0}};
      prec_q            <= {ENTRIES{1'b0}};
      foll_q            <= {ENTRIES{1'b0}};
      written_q         <= {ENTRIES{1'b0}};
      hi_q              <= {ENTRY_AW{1'b0}};
      hi_found_q        <= 1'b0;
      hi_movable_q      <= 1'b0;
      lo_q              <= {ENTRY_AW{1'b0}};
      lo_found_q        <= 1'b0;
      lo_movable_q      <= 1'b0;
      wide_q            <= {ENTRY_AW{1'b0}};
      narrow_q          <= {ENTRY_AW{1'b0}};
      cand_q            <= {ENTRY_AW{1'b0}};
      inner_q           <= {ENTRY_AW{1'b0}};
      bound_q           <= {ENTRY_AW{1'b0}};
      bound_found_q     <= 1'b0;
      chain_ok_q        <= 1'b0;
      cand_rule_id_q    <= {DNB_RID_W{1'b0}};
      unwind_read_q     <= 1'b0;
      start_q           <= {ENTRY_AW{1'b0}};
      win_start_q       <= {ENTRY_AW{1'b0}};
      win_start_found_q <= 1'b0;
      win_last_q        <= {ENTRY_AW{1'b0}};
      win_last_found_q  <= 1'b0;
    end else begin
      pl_done <= 1'b0;

      // Shadow write words
      if (wr_req_q && ss_ue_ack) begin
        if (ue_ms_pair && !wr_second_q) begin
          wr_second_q <= 1'b1;
          wr_addr_q   <= wr_addr_q + PAIR_STEP;
        end else begin
          wr_req_q <= 1'b0;
        end
      end

      if (unwind_read) begin
        unwind_read_q <= 1'b1;
      end

      if (pl_clear) begin
        overlap_q <= {ENTRIES{1'b0}};
        moved_q   <= {ENTRIES{1'b0}};
        written_q <= {ENTRIES{1'b0}};
        pl_moves  <= 16'd0;
      end

      // Move request with the destination's shadow words first. The source
      // leaves the rule's overlap set, so an entry written there later is
      // never taken for a candidate, and the destination joins the moved set.
      if (move_issue) begin
        kind          <= KIND_MOVE;
        req_q         <= 1'b1;
        state         <= ST_REQ;
        ue_ms_op      <= DNB_OP_MOVE;
        ue_ms_row     <= move_dst;
        ue_ms_src_row <= move_src;
        ue_ms_state   <= DNB_ST_VALID;
        wr_req_q      <= 1'b1;
        wr_addr_q     <= move_dst;
        wr_second_q   <= 1'b0;
        unwind_read_q <= 1'b0;
        overlap_q     <= overlap_q & ~src_bit;
        moved_q       <= moved_q | dst_bit;
        foll_q        <= (foll_q & ~src_bit) | (dst_bit & {ENTRIES{src_foll}});
        prec_q        <= (prec_q & ~src_bit) | (dst_bit & {ENTRIES{src_prec}});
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
            ue_ms_priority <= {DNB_PRI_W{1'b0}};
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
              step  <= 3'd1;
              mode  <= (kind == KIND_SEARCH_DOWN) ? MODE_DOWN
                     : (kind == KIND_SEARCH_UP) ? MODE_UP : MODE_ENTRY;
              if (search_e_in) begin
                prec_q    <= overlap_prec;
                foll_q    <= overlap_foll;
                overlap_q <= overlap_q | overlap;
              end
            end
          end
        end

        ST_EVAL: begin
          step <= step + 3'd1;

          // Step 1, boundaries
          if (step == 3'd1) begin
            start_q <= start_at_low ? span_low[ENTRY_AW-1:0] : span_middle;
            if (mode == MODE_ENTRY) begin
              lo_q         <= first_index;
              lo_found_q   <= first_found;
              lo_movable_q <= first_movable;
              hi_q         <= last_index;
              hi_found_q   <= last_found;
              hi_movable_q <= last_movable;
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

          // Step 2, the entry's outer and inner bounds for a later move
          if (step == 3'd2 && mode == MODE_ENTRY) begin
            wide_q   <= (hi_found_q && hi_q > lo_q) ? hi_q : lo_q;
            narrow_q <= (lo_found_q && lo_q < hi_q) ? lo_q : hi_q;
          end

          // Step 3, window rows
          if (step == 3'd3) begin
            win_start_q       <= win_start_index;
            win_start_found_q <= win_start_found;
            win_last_q        <= win_last_index;
            win_last_found_q  <= win_last_found;
          end

          // Step 4, decision
          if (step4) begin
            if (place_here) begin
              kind           <= KIND_WRITE;
              req_q          <= 1'b1;
              state          <= ST_REQ;
              ue_ms_op       <= DNB_OP_WRITE;
              ue_ms_row      <= win_pick;
              ue_ms_state    <= DNB_ST_PENDING;
              ue_ms_value    <= pl_value;
              ue_ms_mask     <= pl_mask;
              ue_ms_priority <= pl_priority;
              ue_ms_rule_id  <= pl_rule_id;
              ue_ms_version  <= pl_version;
              ue_ms_bank_en  <= pl_bank_en;
              ue_ms_pair     <= pl_pair;
              wr_req_q       <= 1'b1;
              wr_addr_q      <= win_pick;
              wr_second_q    <= 1'b0;
              written_q      <= written_q | ({{(ENTRIES - 1) {1'b0}}, 1'b1} << win_pick);
            end else if (chain_push) begin
              kind    <= (mode == MODE_DOWN) ? KIND_SEARCH_DOWN : KIND_SEARCH_UP;
              state   <= ST_LOAD;
              cand_q  <= bound_q;
              inner_q <= bound_q;
            end else if (try_down) begin
              kind    <= KIND_SEARCH_DOWN;
              state   <= ST_LOAD;
              cand_q  <= lo_q;
              inner_q <= wide_q;
            end else if (try_up) begin
              kind    <= KIND_SEARCH_UP;
              state   <= ST_LOAD;
              cand_q  <= hi_q;
              inner_q <= narrow_q;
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
              ue_ms_value    <= {word1[CT_VALUE+:KEY_W] & {KEY_W{pl_pair}}, word0[CT_VALUE+:KEY_W]};
              ue_ms_mask     <= {word1[CT_MASK+:KEY_W] & {KEY_W{pl_pair}}, word0[CT_MASK+:KEY_W]};
              ue_ms_priority <= word0[CT_PRIORITY+:DNB_PRI_W];
              ue_ms_rule_id  <= word0[CT_RULE_ID+:DNB_RID_W];
              ue_ms_version  <= word0[CT_VERSION];
              ue_ms_bank_en  <= pl_bank_en;
              ue_ms_pair     <= pl_pair;
              cand_rule_id_q <= word0[CT_RULE_ID+:DNB_RID_W];
            end
          end
        end

        // Move the next candidate back along the chain into the row that the
        // move before it freed. That row bounded its window, so no search is
        // needed.
        ST_UNWIND: begin
          if (unwind_ready) begin
            if (read_bad) begin
              state     <= ST_IDLE;
              pl_done   <= 1'b1;
              pl_status <= PL_BAD_SHADOW;
            end else if (unwind_error) begin
              if (sc_ue_hard_fault) begin
                state     <= ST_IDLE;
                pl_done   <= 1'b1;
                pl_status <= PL_HARD_FAULT;
              end else if (!ta_err_any) begin
                state     <= ST_IDLE;
                pl_done   <= 1'b1;
                pl_status <= PL_NO_SLOT;
              end
            end else begin
              ue_ms_value    <= {word1[CT_VALUE+:KEY_W] & {KEY_W{pl_pair}}, word0[CT_VALUE+:KEY_W]};
              ue_ms_mask     <= {word1[CT_MASK+:KEY_W] & {KEY_W{pl_pair}}, word0[CT_MASK+:KEY_W]};
              ue_ms_priority <= word0[CT_PRIORITY+:DNB_PRI_W];
              ue_ms_rule_id  <= word0[CT_RULE_ID+:DNB_RID_W];
              ue_ms_version  <= word0[CT_VERSION];
              ue_ms_bank_en  <= pl_bank_en;
              ue_ms_pair     <= pl_pair;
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
            written_q   <= written_q & ~({{(ENTRIES - 1) {1'b0}}, 1'b1} << first_index);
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
