// =============================================================================
// dnb_ue_bounds.v : row vectors and encoders of a placement
// =============================================================================

module dnb_ue_bounds #(
    parameter BANKS = 8,
    parameter ROWS  = 128,
    parameter RID_W = 10
) (
    input wire clk,
    input wire rst_n,

    // Profile and the rule whose rows are left out
    input wire [BANKS-1:0] bank_en_i,
    input wire             pair_i,
    input wire [RID_W-1:0] own_id_i,

    // Array
    input wire [      BANKS*ROWS-1:0] ovl_hit_i,
    input wire [      BANKS*ROWS-1:0] ovl_prec_i,
    input wire [      BANKS*ROWS-1:0] row_free_i,
    input wire [BANKS*ROWS*RID_W-1:0] row_rule_id_i,
    input wire [      BANKS*ROWS-1:0] row_error_i,

    // Overlap result by position
    output wire [BANKS*ROWS-1:0] overlap_o,
    output wire [BANKS*ROWS-1:0] overlap_prec_o,
    output wire [BANKS*ROWS-1:0] overlap_foll_o,
    output wire [BANKS*ROWS-1:0] error_pos_o,
    output wire [BANKS*ROWS-1:0] own_o,

    // Rows strictly between the bounds
    input  wire                          lower_valid_i,
    input  wire [$clog2(BANKS*ROWS)-1:0] lower_index_i,
    input  wire                          upper_valid_i,
    input  wire [$clog2(BANKS*ROWS)-1:0] upper_index_i,
    output wire [        BANKS*ROWS-1:0] above_o,
    output wire [        BANKS*ROWS-1:0] below_o,

    // Boundary encoders
    input  wire [        BANKS*ROWS-1:0] first_vec_i,
    input  wire [        BANKS*ROWS-1:0] last_vec_i,
    input  wire [        BANKS*ROWS-1:0] movable_i,
    output wire                          first_found_o,
    output wire [$clog2(BANKS*ROWS)-1:0] first_index_o,
    output wire                          first_movable_o,
    output wire                          last_found_o,
    output wire [$clog2(BANKS*ROWS)-1:0] last_index_o,
    output wire                          last_movable_o,

    // Rows that count towards the rank, the last of them (ab) and the first
    // entry of another rule that follows (af)
    output wire [        BANKS*ROWS-1:0] count_o,
    output wire                          ab_found_o,
    output wire [$clog2(BANKS*ROWS)-1:0] ab_index_o,
    output wire                          af_found_o,
    output wire [$clog2(BANKS*ROWS)-1:0] af_index_o,

    // Free positions of the window and of the profile
    output wire [BANKS*ROWS-1:0] window_o,
    output wire [BANKS*ROWS-1:0] free_o
);

  localparam ENTRIES = BANKS * ROWS;
  localparam ENTRY_AW = $clog2(ENTRIES);

  // ===========================================================================
  // Row vectors
  // ===========================================================================
  wire [ENTRIES-1:0] scope;
  wire [ENTRIES-1:0] free_pos;
  wire [ENTRIES-1:0] own;

  // A pair position is the even bank's row and needs both rows
  genvar r;
  generate
    for (r = 0; r < ENTRIES; r = r + 1) begin : g_row
      localparam BANK = r / ROWS;
      localparam [ENTRY_AW-1:0] INDEX = r;

      if (BANK % 2 == 0 && BANK + 1 < BANKS) begin : g_even
        assign scope[r]       = bank_en_i[BANK] & (~pair_i | bank_en_i[BANK+1]);
        assign free_pos[r]    = row_free_i[r] & (~pair_i | row_free_i[r+ROWS]);
        assign error_pos_o[r] = row_error_i[r] | (pair_i & row_error_i[r+ROWS]);
      end else begin : g_odd
        assign scope[r]       = bank_en_i[BANK] & ~pair_i;
        assign free_pos[r]    = row_free_i[r];
        assign error_pos_o[r] = row_error_i[r];
      end

      assign own[r] = (row_rule_id_i[r*RID_W+:RID_W] == own_id_i) & ~row_free_i[r];

      // The first and last rows compare against a constant
      // verilator lint_off UNSIGNED
      // verilator lint_off CMPCONST
      assign above_o[r] = ~lower_valid_i | (INDEX > lower_index_i);
      assign below_o[r] = ~upper_valid_i | (INDEX < upper_index_i);
      // verilator lint_on CMPCONST
      // verilator lint_on UNSIGNED
    end
  endgenerate

  assign own_o          = own;
  assign overlap_o      = ovl_hit_i & scope & ~own;
  assign overlap_prec_o = overlap_o & ovl_prec_i;
  assign overlap_foll_o = overlap_o & ~ovl_prec_i;
  assign count_o        = scope & ~free_pos & ~own & ovl_prec_i;

  wire [ENTRIES-1:0] follow = scope & ~free_pos & ~own & ~ovl_prec_i;

  // ===========================================================================
  // Boundaries
  // ===========================================================================
  dnb_ue_find #(
      .N   (ENTRIES),
      .LAST(0)
  ) u_find_first (
      .clk    (clk),
      .rst_n  (rst_n),
      .vec_i  (first_vec_i),
      .flag_i (movable_i),
      .found_o(first_found_o),
      .index_o(first_index_o),
      .flag_o (first_movable_o)
  );

  dnb_ue_find #(
      .N   (ENTRIES),
      .LAST(1)
  ) u_find_last (
      .clk    (clk),
      .rst_n  (rst_n),
      .vec_i  (last_vec_i),
      .flag_i (movable_i),
      .found_o(last_found_o),
      .index_o(last_index_o),
      .flag_o (last_movable_o)
  );

  // ===========================================================================
  // Nearest entries of other rules, ab and af
  // ===========================================================================
  wire ab_flag_unused;
  wire af_flag_unused;

  dnb_ue_find #(
      .N   (ENTRIES),
      .LAST(1)
  ) u_find_ab (
      .clk    (clk),
      .rst_n  (rst_n),
      .vec_i  (count_o),
      .flag_i ({ENTRIES{1'b0}}),
      .found_o(ab_found_o),
      .index_o(ab_index_o),
      .flag_o (ab_flag_unused)
  );

  dnb_ue_find #(
      .N   (ENTRIES),
      .LAST(0)
  ) u_find_af (
      .clk    (clk),
      .rst_n  (rst_n),
      .vec_i  (follow),
      .flag_i ({ENTRIES{1'b0}}),
      .found_o(af_found_o),
      .index_o(af_index_o),
      .flag_o (af_flag_unused)
  );

  // ===========================================================================
  // Free positions of the window and of the profile
  // ===========================================================================
  assign free_o   = free_pos & scope;
  assign window_o = free_o & above_o & below_o;

endmodule
