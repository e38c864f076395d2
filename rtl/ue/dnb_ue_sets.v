// =============================================================================
// dnb_ue_sets.v : row sets of a placement command
// =============================================================================

module dnb_ue_sets #(
    parameter ENTRIES    = 1024,
    parameter MOVE_AGAIN = 0
) (
    input wire clk,
    input wire rst_n,

    // Command and placement starts, and the entry's own search
    input wire               budget_clear_i,
    input wire               clear_i,
    input wire               search_i,
    input wire [ENTRIES-1:0] overlap_i,
    input wire [ENTRIES-1:0] overlap_prec_i,
    input wire [ENTRIES-1:0] overlap_foll_i,
    input wire [ENTRIES-1:0] error_pos_i,
    input wire [ENTRIES-1:0] own_i,

    // Moves, row writes and purge writes
    input wire                       move_i,
    input wire [$clog2(ENTRIES)-1:0] move_src_i,
    input wire [$clog2(ENTRIES)-1:0] move_dst_i,
    input wire                       write_i,
    input wire [$clog2(ENTRIES)-1:0] write_row_i,
    input wire                       purge_i,
    input wire [$clog2(ENTRIES)-1:0] purge_row_i,

    // Encoder inputs
    input  wire               sel_entry_i,
    input  wire               sel_moved_i,
    input  wire               sel_down_i,
    input  wire               sel_up_i,
    input  wire               sel_purge_i,
    input  wire [ENTRIES-1:0] above_i,
    input  wire [ENTRIES-1:0] below_i,
    output reg  [ENTRIES-1:0] first_vec_o,
    output reg  [ENTRIES-1:0] last_vec_o,
    output wire [ENTRIES-1:0] movable_o,

    // Budget vector
    output wire [ENTRIES-1:0] budget_o
);

  localparam [ENTRIES-1:0] ONE_ROW = {{(ENTRIES - 1) {1'b0}}, 1'b1};

  // BV and MV of the command, then the own, P, F and written rows of a placement
  reg [ENTRIES-1:0] budget_q;
  reg [ENTRIES-1:0] moved_q;
  reg [ENTRIES-1:0] rule_q;
  reg [ENTRIES-1:0] prec_q;
  reg [ENTRIES-1:0] foll_q;
  reg [ENTRIES-1:0] written_q;

  wire [ENTRIES-1:0] src_bit = ONE_ROW << move_src_i;
  wire [ENTRIES-1:0] dst_bit = ONE_ROW << move_dst_i;
  wire src_foll = |(foll_q & src_bit);
  wire src_prec = |(prec_q & src_bit);
  wire src_budget = |(budget_q & src_bit);

  // Rows that may be moved. A chain may reach an entry that the rule does
  // not overlap, but never a row of the rule itself, because a MOVE writes
  // its destination VALID and would expose a PENDING entry.
  wire [ENTRIES-1:0] moved_block = MOVE_AGAIN ? {ENTRIES{1'b0}} : moved_q;

  assign movable_o = ~moved_block & ~rule_q & ~error_pos_i;
  assign budget_o  = budget_q;

  // The candidate's own neighbors bound its move, so every overlapping row
  // past it counts, not only its followers.
  always @(*) begin
    first_vec_o = {ENTRIES{1'b0}};
    last_vec_o  = {ENTRIES{1'b0}};
    if (sel_entry_i) begin
      first_vec_o = overlap_foll_i;
      last_vec_o  = overlap_prec_i;
    end else if (sel_moved_i) begin
      first_vec_o = foll_q;
      last_vec_o  = prec_q;
    end else if (sel_down_i) begin
      first_vec_o = overlap_i & above_i;
    end else if (sel_up_i) begin
      last_vec_o = overlap_i & below_i;
    end else if (sel_purge_i) begin
      first_vec_o = written_q;
    end
  end

  // BV and MV last the whole command. A move carries its BV bit along, so
  // an entry that a later search finds again at its new row counts once.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      budget_q  <= {ENTRIES{1'b0}};
      moved_q   <= {ENTRIES{1'b0}};
      rule_q    <= {ENTRIES{1'b0}};
      prec_q    <= {ENTRIES{1'b0}};
      foll_q    <= {ENTRIES{1'b0}};
      written_q <= {ENTRIES{1'b0}};
    end else if (budget_clear_i) begin
      budget_q  <= {ENTRIES{1'b0}};
      moved_q   <= {ENTRIES{1'b0}};
      rule_q    <= {ENTRIES{1'b0}};
      written_q <= {ENTRIES{1'b0}};
    end else if (clear_i) begin
      rule_q    <= {ENTRIES{1'b0}};
      written_q <= {ENTRIES{1'b0}};
    end else if (search_i) begin
      budget_q <= budget_q | overlap_i;
      rule_q   <= own_i;
      prec_q   <= overlap_prec_i;
      foll_q   <= overlap_foll_i;
    end else if (move_i) begin
      budget_q <= (budget_q & ~src_bit) | (dst_bit & {ENTRIES{src_budget}});
      moved_q  <= moved_q | dst_bit;
      prec_q   <= (prec_q & ~src_bit) | (dst_bit & {ENTRIES{src_prec}});
      foll_q   <= (foll_q & ~src_bit) | (dst_bit & {ENTRIES{src_foll}});
    end else if (write_i) begin
      rule_q    <= rule_q | (ONE_ROW << write_row_i);
      written_q <= written_q | (ONE_ROW << write_row_i);
    end else if (purge_i) begin
      written_q <= written_q & ~(ONE_ROW << purge_row_i);
    end
  end

endmodule
