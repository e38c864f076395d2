// =============================================================================
// dnb_ue_place_chk.sv : placement scale, rank position and move checks
// =============================================================================

module dnb_ue_place_chk #(
    parameter int BANKS = 8,
    parameter int ROWS  = 128
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic                          pl_clear,
    input logic                          pl_budget_clear,
    input logic                          pl_place,
    input logic                          pl_pair,
    input logic [             BANKS-1:0] pl_bank_en,
    input logic                          pl_scale_start,
    input logic                          pl_idle,
    input logic                          scale_ready,
    input logic                          decision,
    input logic                          read_start,
    input logic [$clog2(BANKS*ROWS)-1:0] read_row,
    input logic                          read_late,
    input logic [$clog2(BANKS*ROWS)-1:0] read_alt_row,
    input logic                          pick_alt,
    input logic                          loading,
    input logic [$clog2(BANKS*ROWS)-1:0] candidate,
    input logic [                   9:0] pl_rule_id,
    input logic                          ue_ms_req,
    input logic [                   3:0] ue_ms_op,
    input logic [                   9:0] ue_ms_rule_id,
    input logic [$clog2(BANKS*ROWS)-1:0] ue_ms_row,
    input logic [$clog2(BANKS*ROWS)-1:0] ue_ms_src_row,
    input logic                          ms_ue_gnt,
    input logic                          ms_ue_rsp_valid,
    input logic [        BANKS*ROWS-1:0] ta_ovl_hit,
    input logic                          ta_ovl_err,
    input logic [        BANKS*ROWS-1:0] ta_row_free,
    input logic [     BANKS*ROWS*10-1:0] ta_row_rule_id,
    input logic [        BANKS*ROWS-1:0] budget_vec,
    input logic [  $clog2(BANKS*ROWS):0] budget_count,
    input logic [                  15:0] command_moves
);

  `include "dnb_entry_defs.vh"
  `include "dnb_place_defs.vh"

  localparam int ENTRIES = BANKS * ROWS;

  // ===========================================================================
  // Scale of the command
  // ===========================================================================
  logic scaled;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scaled <= 1'b0;
    end else if (pl_clear) begin
      scaled <= 1'b0;
    end else if (pl_scale_start) begin
      scaled <= 1'b1;
    end
  end

  a_scale_once :
  assert property (@(posedge clk) disable iff (!rst_n) pl_scale_start |-> !scaled && pl_idle)
  else $error("scale divider restarted within a command or while a placement runs");

  a_scale_no_clear :
  assert property (@(posedge clk) disable iff (!rst_n) pl_scale_start |-> !pl_clear)
  else $error("scale started in the cycle of a new command");

  a_scale_before_place :
  assert property (@(posedge clk) disable iff (!rst_n) pl_place |-> scaled || pl_scale_start)
  else $error("entry placed without a scale for its command");

  a_scale_ready :
  assert property (@(posedge clk) disable iff (!rst_n) decision |-> scale_ready)
  else $error("placement decision before the scale was ready");

  // ===========================================================================
  // Candidate reads
  // ===========================================================================
  // A candidate's search is loaded from the words read ahead for it. A read
  // started with a late choice takes the other row when it is picked in the
  // next cycle.
  logic [$clog2(BANKS*ROWS)-1:0] last_read;
  logic [$clog2(BANKS*ROWS)-1:0] alt_read;
  logic                          late_read;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_read <= '0;
      alt_read  <= '0;
      late_read <= 1'b0;
    end else if (read_start) begin
      last_read <= read_row;
      alt_read  <= read_alt_row;
      late_read <= read_late;
    end else begin
      late_read <= 1'b0;
      if (late_read && pick_alt) last_read <= alt_read;
    end
  end

  a_candidate_read :
  assert property (@(posedge clk) disable iff (!rst_n) loading |-> last_read == candidate)
  else $error("search of candidate row %0d loaded from the words of row %0d", candidate, last_read);

  // ===========================================================================
  // Moves
  // ===========================================================================
  // Rows that hold an entry moved by the command, kept apart from the
  // placement's own vector
  logic [ENTRIES-1:0] moved;
  wire move_granted = ue_ms_req && ms_ue_gnt && ue_ms_op == DNB_OP_MOVE;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      moved <= '0;
    end else if (pl_budget_clear) begin
      moved <= '0;
    end else if (move_granted) begin
      moved[ue_ms_row] <= 1'b1;
    end
  end

  a_move_once :
  assert property (@(posedge clk) disable iff (!rst_n) move_granted && !PL_MOVE_AGAIN |-> !moved[ue_ms_src_row])
  else $error("entry at row %0d moved twice in one command", ue_ms_src_row);

  // ===========================================================================
  // Profile of every move
  // ===========================================================================
  // Source and destination are positions of the command's profile, the even
  // row of an enabled bank pair for IPv6.
  function automatic bit in_profile(input int row);
    int bank = row / ROWS;
    if (!pl_bank_en[bank]) return 1'b0;
    if (!pl_pair) return 1'b1;
    return (bank % 2 == 0) && (bank + 1 < BANKS) && pl_bank_en[bank+1];
  endfunction

  a_move_in_profile :
  assert property (@(posedge clk) disable iff (!rst_n)
                   move_granted |-> in_profile(ue_ms_src_row) && in_profile(ue_ms_row))
  else $error("move from row %0d to row %0d leaves the profile", ue_ms_src_row, ue_ms_row);

  // ===========================================================================
  // Move budget
  // ===========================================================================
  // The checker keeps its own budget vector from the array's answers to the
  // searches of the rule's own entries that reported no row in error, and
  // carries it with every granted move. A candidate's search carries the
  // candidate's rule ID, which is never the placed rule's. Vector and move
  // count last the whole command, every placement of a REENCODE included.
  logic [ENTRIES-1:0] budget;
  logic               own_search;
  logic [ENTRIES-1:0] own_rows;
  logic [ENTRIES-1:0] scope;
  int                 moves;

  always_comb begin
    for (int row = 0; row < ENTRIES; row++) begin
      own_rows[row] = !ta_row_free[row] && (ta_row_rule_id[row*10+:10] == pl_rule_id);
      scope[row]    = in_profile(row);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      budget     <= '0;
      own_search <= 1'b0;
      moves      <= 0;
    end else if (pl_budget_clear) begin
      budget     <= '0;
      own_search <= 1'b0;
      moves      <= 0;
    end else if (pl_clear) begin
      own_search <= 1'b0;
    end else begin
      if (ue_ms_req && ms_ue_gnt) begin
        own_search <= (ue_ms_op == DNB_OP_OVERLAP) && (ue_ms_rule_id == pl_rule_id);
      end
      if (ms_ue_rsp_valid && own_search && !ta_ovl_err) begin
        budget <= budget | (ta_ovl_hit & scope & ~own_rows);
      end
      if (move_granted) begin
        budget[ue_ms_src_row] <= 1'b0;
        budget[ue_ms_row]     <= budget[ue_ms_src_row];
        moves                 <= moves + 1;
      end
    end
  end

  a_move_budget :
  assert property (@(posedge clk) disable iff (!rst_n) move_granted |-> moves < $countones(budget))
  else $error("move %0d of the command exceeds its budget of %0d", moves + 1, $countones(budget));

  a_budget_with_take :
  assert property (@(posedge clk) disable iff (!rst_n) pl_budget_clear |-> pl_clear)
  else $error("move budget cleared outside the take of a command");

  a_budget_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
                   pl_clear && !pl_budget_clear |=> budget_vec == $past(budget_vec))
  else $error("move budget changed by the take of a placement within its command");

  // At a decision every move has been granted and every search answered
  a_budget_vector :
  assert property (@(posedge clk) disable iff (!rst_n) decision |-> budget_vec == budget)
  else $error("budget vector of %0d positions, the command's searches and moves give %0d",
              $countones($sampled(budget_vec)), $countones($sampled(budget)));

  a_command_moves :
  assert property (@(posedge clk) disable iff (!rst_n) decision |-> int'(command_moves) == moves)
  else $error("move count %0d at a decision, the command has made %0d", $sampled(command_moves),
              $sampled(moves));

  a_moves_within_budget :
  assert property (@(posedge clk) disable iff (!rst_n)
                   decision |-> int'(command_moves) <= int'(budget_count))
  else $error("move count %0d over the budget of %0d at a decision", $sampled(command_moves),
              $sampled(budget_count));

  a_move_to_new_row :
  assert property (@(posedge clk) disable iff (!rst_n) move_granted |-> ue_ms_row != ue_ms_src_row)
  else $error("move of row %0d onto itself", ue_ms_src_row);

endmodule

bind dnb_ue_place dnb_ue_place_chk #(
    .BANKS(BANKS),
    .ROWS (ROWS)
) u_place_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .pl_clear       (pl_clear),
    .pl_budget_clear(pl_budget_clear),
    .pl_place       (pl_place),
    .pl_pair        (pl_pair),
    .pl_bank_en     (pl_bank_en),
    .pl_scale_start (pl_scale_start),
    .pl_idle        (pl_idle),
    .scale_ready    (scale_ready),
    .decision       (step4),
    .read_start     (read_start),
    .read_row       (read_row),
    .read_late      (search_read && read_late),
    .read_alt_row   (first_index),
    .pick_alt       (pick_lo),
    .loading        (state == ST_LOAD),
    .candidate      (cand_q),
    .pl_rule_id     (pl_rule_id),
    .ue_ms_req      (ue_ms_req),
    .ue_ms_op       (ue_ms_op),
    .ue_ms_rule_id  (ue_ms_rule_id),
    .ue_ms_row      (ue_ms_row),
    .ue_ms_src_row  (ue_ms_src_row),
    .ms_ue_gnt      (ms_ue_gnt),
    .ms_ue_rsp_valid(ms_ue_rsp_valid),
    .ta_ovl_hit     (ta_ovl_hit),
    .ta_ovl_err     (ta_ovl_err),
    .ta_row_free    (ta_row_free),
    .ta_row_rule_id (ta_row_rule_id),
    .budget_vec     (budget_vec),
    .budget_count   (budget_count),
    .command_moves  (command_moves_q)
);
