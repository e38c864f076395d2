// =============================================================================
// dnb_ue_rank.v : rank, scale, target position and chain side
// =============================================================================

module dnb_ue_rank #(
    parameter BANKS = 8,
    parameter ROWS  = 128
) (
    input wire clk,
    input wire rst_n,

    // Profile
    input wire [BANKS-1:0] bank_en_i,
    input wire             pair_i,

    // Scale of the command
    input  wire        scale_start_i,
    input  wire [ 9:0] scale_entries_i,
    input  wire [10:0] scale_free_i,
    output wire        scale_ready_o,

    // Rank of the searched entry
    input wire [      BANKS*ROWS-1:0] count_vec_i,
    input wire                        rank_load_i,
    input wire [$clog2(BANKS*ROWS):0] extra_i,

    // Move budget, the population count of BV two cycles after it
    input  wire [      BANKS*ROWS-1:0] budget_vec_i,
    output reg  [$clog2(BANKS*ROWS):0] budget_o,

    // Rank position, a new one or the entry's own
    input wire target_load_i,
    input wire entry_mode_i,
    input wire keep_entry_i,

    // Nearest entries of other rules around the entry, and the chain side of
    // a candidate
    input wire                          ab_found_i,
    input wire [$clog2(BANKS*ROWS)-1:0] ab_row_i,
    input wire                          af_found_i,
    input wire [$clog2(BANKS*ROWS)-1:0] af_row_i,
    input wire                          down_i,

    // Target in the window
    input  wire [        BANKS*ROWS-1:0] window_i,
    input  wire                          window_load_i,
    output wire                          room_o,
    output wire [$clog2(BANKS*ROWS)-1:0] pick_row_o,

    // Nearer chain side, from the free positions past lo and before hi, a
    // cycle after lo and hi
    input  wire [        BANKS*ROWS-1:0] free_i,
    input  wire [$clog2(BANKS*ROWS)-1:0] lo_row_i,
    input  wire [$clog2(BANKS*ROWS)-1:0] hi_row_i,
    output wire                          down_first_o,

    // Free positions past hi and before lo, the inner limits of the chains
    // when hi lies after lo
    output wire                          far_after_found_o,
    output wire [$clog2(BANKS*ROWS)-1:0] far_after_row_o,
    output wire                          far_before_found_o,
    output wire [$clog2(BANKS*ROWS)-1:0] far_before_row_o
);

  localparam ENTRIES = BANKS * ROWS;
  localparam ENTRY_AW = $clog2(ENTRIES);
  localparam ROW_AW = $clog2(ROWS);
  localparam BANK_W = (BANKS > 1) ? $clog2(BANKS) : 1;
  localparam RANK_W = ENTRY_AW + 1;
  localparam GROUP = (ENTRIES >= 1024) ? 32 : (ENTRIES >= 64) ? 16 : (ENTRIES >= 8) ? ENTRIES / 4 : 2;
  localparam GROUPS = ENTRIES / GROUP;
  localparam GCOUNT_W = $clog2(GROUP) + 1;
  localparam PSIZE_W = ENTRY_AW + 1;
  localparam DEN_W = 13;
  localparam QUOT_W = PSIZE_W + 16;
  localparam STEP_W = $clog2(QUOT_W + 1);
  // SCALE is at most PSIZE x 65,536, below 2^(QUOT_W - 1), because USED + E
  // is at least 1, and 2r + 1 is below 2^(RANK_W + 1), so the product has no
  // bit at QUOT_W + RANK_W. Leaving that bit out shortens the carry of the
  // multiply at full size (make synth).
  localparam PROD_W = QUOT_W + RANK_W;
  localparam [31:0] QUOT_WORD = QUOT_W;
  localparam [STEP_W-1:0] STEPS = QUOT_WORD[STEP_W-1:0];

  // ===========================================================================
  // Profile of the command
  // ===========================================================================
  // The profile and the counts are registered with the start of the scale,
  // so the tables and the divider work one cycle later on registers.
  reg start_q;
  reg [BANKS-1:0] bank_en_q;
  reg pair_q;
  reg [9:0] entries_q;
  reg [10:0] free_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_q   <= 1'b0;
      bank_en_q <= {BANKS{1'b0}};
      pair_q    <= 1'b0;
      entries_q <= 10'd0;
      free_q    <= 11'd0;
    end else begin
      start_q <= scale_start_i;
      if (scale_start_i) begin
        bank_en_q <= bank_en_i;
        pair_q    <= pair_i;
        entries_q <= scale_entries_i;
        free_q    <= scale_free_i;
      end
    end
  end

  // ===========================================================================
  // Position banks
  // ===========================================================================
  // A position bank is a bank of the profile, or the even bank of a pair for
  // IPv6. Its index among them places its rows in position order.
  wire [BANKS-1:0] pos_bank;
  reg [BANKS*BANK_W-1:0] bank_pos;
  reg [BANKS*BANK_W-1:0] pos_to_bank;
  reg [BANK_W:0] pos_banks;
  reg [BANK_W-1:0] last_bank;
  integer b;

  genvar k;
  generate
    for (k = 0; k < BANKS; k = k + 1) begin : g_bank
      if (k % 2 == 0 && k + 1 < BANKS) begin : g_even
        assign pos_bank[k] = bank_en_q[k] & (~pair_q | bank_en_q[k+1]);
      end else begin : g_odd
        assign pos_bank[k] = bank_en_q[k] & ~pair_q;
      end
    end
  endgenerate

  // Each position bank's index is the count of position banks below it, and
  // the reverse table is an OR of exact matches, so neither uses a
  // computed index.
  integer k_pos;

  always @(*) begin
    pos_banks   = {(BANK_W + 1) {1'b0}};
    bank_pos    = {(BANKS * BANK_W) {1'b0}};
    pos_to_bank = {(BANKS * BANK_W) {1'b0}};
    last_bank   = {BANK_W{1'b0}};
    for (b = 0; b < BANKS; b = b + 1) begin
      bank_pos[b*BANK_W+:BANK_W] = pos_banks[BANK_W-1:0];
      pos_banks = pos_banks + {{BANK_W{1'b0}}, pos_bank[b]};
      if (pos_bank[b]) begin
        last_bank = b[BANK_W-1:0];
      end
    end
    for (k_pos = 0; k_pos < BANKS; k_pos = k_pos + 1) begin
      for (b = 0; b < BANKS; b = b + 1) begin
        if (pos_bank[b] && bank_pos[b*BANK_W+:BANK_W] == k_pos[BANK_W-1:0]) begin
          pos_to_bank[k_pos*BANK_W+:BANK_W] = pos_to_bank[k_pos*BANK_W+:BANK_W] | b[BANK_W-1:0];
        end
      end
    end
  end

  // Position of a row, from the position bank of its bank
  function [ENTRY_AW-1:0] position_of;
    input [ENTRY_AW-1:0] row;
    input [BANKS*BANK_W-1:0] banks;
    begin
      position_of = {banks[row[ENTRY_AW-1:ROW_AW]*BANK_W+:BANK_W], row[ROW_AW-1:0]};
    end
  endfunction

  wire [PSIZE_W-1:0] psize = {{(PSIZE_W - BANK_W - 1) {1'b0}}, pos_banks} << ROW_AW;

  // Tables of the command
  reg [BANKS*BANK_W-1:0] bank_pos_q;
  reg [BANKS*BANK_W-1:0] pos_to_bank_q;
  reg [ENTRY_AW-1:0] last_pos_q;
  reg [BANK_W:0] pos_banks_q;
  reg [BANK_W-1:0] last_bank_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_pos_q    <= {(BANKS * BANK_W) {1'b0}};
      pos_to_bank_q <= {(BANKS * BANK_W) {1'b0}};
      last_pos_q    <= {ENTRY_AW{1'b0}};
      pos_banks_q   <= {(BANK_W + 1) {1'b0}};
      last_bank_q   <= {BANK_W{1'b0}};
    end else if (start_q) begin
      bank_pos_q    <= bank_pos;
      pos_to_bank_q <= pos_to_bank;
      last_pos_q    <= {pos_banks[BANK_W-1:0] - 1'b1, {ROW_AW{1'b1}}};
      pos_banks_q   <= pos_banks;
      last_bank_q   <= last_bank;
    end
  end

  // ===========================================================================
  // Rank, per-group counts then their sum
  // ===========================================================================
  reg [GROUPS*GCOUNT_W-1:0] group_count_d;
  reg [GROUPS*GCOUNT_W-1:0] group_count_q;
  reg [RANK_W-1:0] rank_sum;
  reg [RANK_W-1:0] rank_q;
  integer g;
  integer i;

  always @(*) begin
    group_count_d = {(GROUPS * GCOUNT_W) {1'b0}};
    for (g = 0; g < GROUPS; g = g + 1) begin
      for (i = 0; i < GROUP; i = i + 1) begin
        group_count_d[g*GCOUNT_W+:GCOUNT_W] = group_count_d[g*GCOUNT_W+:GCOUNT_W]
                                            + {{(GCOUNT_W - 1) {1'b0}}, count_vec_i[g*GROUP+i]};
      end
    end
    rank_sum = extra_i;
    for (g = 0; g < GROUPS; g = g + 1) begin
      rank_sum = rank_sum + {{(RANK_W - GCOUNT_W) {1'b0}}, group_count_q[g*GCOUNT_W+:GCOUNT_W]};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_count_q <= {(GROUPS * GCOUNT_W) {1'b0}};
      rank_q        <= {RANK_W{1'b0}};
    end else begin
      group_count_q <= group_count_d;
      if (rank_load_i) begin
        rank_q <= rank_sum;
      end
    end
  end

  // ===========================================================================
  // Move budget, per-group counts then their sum
  // ===========================================================================
  reg [GROUPS*GCOUNT_W-1:0] budget_group_d;
  reg [GROUPS*GCOUNT_W-1:0] budget_group_q;
  reg [RANK_W-1:0] budget_sum;
  integer bg;
  integer bi;

  always @(*) begin
    budget_group_d = {(GROUPS * GCOUNT_W) {1'b0}};
    for (bg = 0; bg < GROUPS; bg = bg + 1) begin
      for (bi = 0; bi < GROUP; bi = bi + 1) begin
        budget_group_d[bg*GCOUNT_W+:GCOUNT_W] = budget_group_d[bg*GCOUNT_W+:GCOUNT_W]
                                              + {{(GCOUNT_W - 1) {1'b0}}, budget_vec_i[bg*GROUP+bi]};
      end
    end
    budget_sum = {RANK_W{1'b0}};
    for (bg = 0; bg < GROUPS; bg = bg + 1) begin
      budget_sum = budget_sum + {{(RANK_W - GCOUNT_W) {1'b0}}, budget_group_q[bg*GCOUNT_W+:GCOUNT_W]};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      budget_group_q <= {(GROUPS * GCOUNT_W) {1'b0}};
      budget_o       <= {RANK_W{1'b0}};
    end else begin
      budget_group_q <= budget_group_d;
      budget_o       <= budget_sum;
    end
  end

  // ===========================================================================
  // Scale divider
  // ===========================================================================
  // Restoring division of PSIZE x 65,536 by USED + E, one quotient bit a
  // cycle from the top
  reg [QUOT_W-1:0] dividend_q;
  reg [QUOT_W-1:0] quotient_q;
  reg [QUOT_W+1:0] triple_q;
  reg [DEN_W-1:0] divisor_q;
  reg [DEN_W-2:0] remainder_q;
  reg [STEP_W-1:0] step_q;
  reg busy_q;
  reg ready_q;

  wire [DEN_W-1:0] divisor_d = {{(DEN_W - PSIZE_W) {1'b0}}, psize}
                             + {{(DEN_W - 10) {1'b0}}, entries_q}
                             - {{(DEN_W - 11) {1'b0}}, free_q};
  wire [DEN_W-1:0] partial = {remainder_q, dividend_q[QUOT_W-1]};
  wire [DEN_W-2:0] reduced = partial[DEN_W-2:0] - divisor_q[DEN_W-2:0];
  wire fits = (partial >= divisor_q);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dividend_q  <= {QUOT_W{1'b0}};
      quotient_q  <= {QUOT_W{1'b0}};
      triple_q    <= {(QUOT_W + 2) {1'b0}};
      divisor_q   <= {DEN_W{1'b0}};
      remainder_q <= {(DEN_W - 1) {1'b0}};
      step_q      <= {STEP_W{1'b0}};
      busy_q      <= 1'b0;
      ready_q     <= 1'b0;
    end else if (scale_start_i) begin
      ready_q <= 1'b0;
    end else if (start_q) begin
      dividend_q  <= {psize, 16'd0};
      quotient_q  <= {QUOT_W{1'b0}};
      triple_q    <= {(QUOT_W + 2) {1'b0}};
      divisor_q   <= divisor_d;
      remainder_q <= {(DEN_W - 1) {1'b0}};
      step_q      <= {STEP_W{1'b0}};
      busy_q      <= 1'b1;
      ready_q     <= 1'b0;
    end else if (busy_q) begin
      dividend_q  <= {dividend_q[QUOT_W-2:0], 1'b0};
      quotient_q  <= {quotient_q[QUOT_W-2:0], fits};
      triple_q    <= {triple_q[QUOT_W:0], 1'b0} + {{QUOT_W{1'b0}}, fits, fits};
      remainder_q <= fits ? reduced : partial[DEN_W-2:0];
      step_q      <= step_q + 1'b1;
      if (step_q == STEPS - 1'b1) begin
        busy_q  <= 1'b0;
        ready_q <= 1'b1;
      end
    end
  end

  assign scale_ready_o = ready_q;

  // ===========================================================================
  // Rank position
  // ===========================================================================
  // t = (2r + 1) x SCALE / 2^17, at most PSIZE - 1. The divider keeps
  // 3 x SCALE beside the quotient, so each base-4 digit of 2r + 1 selects a
  // multiple of SCALE without an adder. The six multiples are reduced by
  // carry-save adders to two words and added once. A plain multiply took the
  // whole cycle at the slow corner.
  // Six digits hold 2r + 1 for up to 1,024 rows.
  localparam DIGITS = 6;
  localparam TERM_W = QUOT_W + 2;

  // Fraction bits of the product, 16 of SCALE and one of 2r + 1
  localparam FRACTION_W = 17;

  wire [PROD_W-1:0] odd_rank = {{(PROD_W - RANK_W - 1) {1'b0}}, rank_q, 1'b1};
  wire [TERM_W-1:0] single = {2'b00, quotient_q};
  wire [TERM_W-1:0] double = {1'b0, quotient_q, 1'b0};
  reg [DIGITS*PROD_W-1:0] terms;
  integer d;

  // Multiple of SCALE by each digit, at its weight
  always @(*) begin
    terms = {(DIGITS * PROD_W) {1'b0}};
    for (d = 0; d < DIGITS; d = d + 1) begin
      case (odd_rank[2*d+:2])
        2'd1:    terms[d*PROD_W+:PROD_W] = {{(PROD_W - TERM_W) {1'b0}}, single} << (2 * d);
        2'd2:    terms[d*PROD_W+:PROD_W] = {{(PROD_W - TERM_W) {1'b0}}, double} << (2 * d);
        2'd3:    terms[d*PROD_W+:PROD_W] = {{(PROD_W - TERM_W) {1'b0}}, triple_q} << (2 * d);
        default: terms[d*PROD_W+:PROD_W] = {PROD_W{1'b0}};
      endcase
    end
  end

  // Carry-save reduction, six terms to two
  wire [PROD_W-1:0] term0 = terms[0*PROD_W+:PROD_W];
  wire [PROD_W-1:0] term1 = terms[1*PROD_W+:PROD_W];
  wire [PROD_W-1:0] term2 = terms[2*PROD_W+:PROD_W];
  wire [PROD_W-1:0] term3 = terms[3*PROD_W+:PROD_W];
  wire [PROD_W-1:0] term4 = terms[4*PROD_W+:PROD_W];
  wire [PROD_W-1:0] term5 = terms[5*PROD_W+:PROD_W];

  wire [PROD_W-1:0] sum_a = term0 ^ term1 ^ term2;
  wire [PROD_W-1:0] carry_a = ((term0 & term1) | (term0 & term2) | (term1 & term2)) << 1;
  wire [PROD_W-1:0] sum_b = term3 ^ term4 ^ term5;
  wire [PROD_W-1:0] carry_b = ((term3 & term4) | (term3 & term5) | (term4 & term5)) << 1;
  wire [PROD_W-1:0] sum_c = sum_a ^ carry_a ^ sum_b;
  wire [PROD_W-1:0] carry_c = ((sum_a & carry_a) | (sum_a & sum_b) | (carry_a & sum_b)) << 1;
  wire [PROD_W-1:0] sum_d = sum_c ^ carry_c ^ carry_b;
  wire [PROD_W-1:0] carry_d = ((sum_c & carry_c) | (sum_c & carry_b) | (carry_c & carry_b)) << 1;

  wire [PROD_W-1:0] product = sum_d + carry_d;
  wire [FRACTION_W-1:0] product_fraction_unused = product[FRACTION_W-1:0];
  reg [PROD_W-FRACTION_W-1:0] product_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      product_q <= {(PROD_W - FRACTION_W) {1'b0}};
    end else if (target_load_i && ready_q) begin
      product_q <= product[PROD_W-1:FRACTION_W];
    end
  end

  // The clamp compares whole position banks, and the bank of the product is
  // looked up beside it rather than after it, because the pivot row feeds
  // the window encoder in the same cycle (make synth).
  localparam PBANK_W = PROD_W - FRACTION_W - ROW_AW;

  wire [PBANK_W-1:0] product_banks = product_q[PROD_W-FRACTION_W-1:ROW_AW];
  wire over = (product_banks >= {{(PBANK_W - BANK_W - 1) {1'b0}}, pos_banks_q});
  wire [ENTRY_AW-1:0] target_pos = over ? last_pos_q : product_q[ENTRY_AW-1:0];
  wire [BANK_W-1:0] product_bank = pos_to_bank_q[product_q[ENTRY_AW-1:ROW_AW]*BANK_W+:BANK_W];
  wire [BANK_W-1:0] target_bank = over ? last_bank_q : product_bank;
  wire [ROW_AW-1:0] target_index = over ? {ROW_AW{1'b1}} : product_q[ROW_AW-1:0];
  wire [ENTRY_AW-1:0] target_row = {target_bank, target_index};

  // An entry evaluated again after a move keeps its own rank position
  reg [ENTRY_AW-1:0] pivot_pos_q;
  reg [ENTRY_AW-1:0] pivot_row_q;
  wire [ENTRY_AW-1:0] pivot_pos = keep_entry_i ? pivot_pos_q : target_pos;
  wire [ENTRY_AW-1:0] pivot_row = keep_entry_i ? pivot_row_q : target_row;

  // ===========================================================================
  // Target rule
  // ===========================================================================
  localparam [2:0] PICK_NEAR = 3'd0;
  localparam [2:0] PICK_AFTER = 3'd1;
  localparam [2:0] PICK_BEFORE = 3'd2;
  localparam [2:0] PICK_FIRST = 3'd3;
  localparam [2:0] PICK_LAST = 3'd4;

  wire both_sides = ab_found_i && af_found_i;
  wire [2:0] pick = !entry_mode_i ? (down_i ? PICK_LAST : PICK_FIRST)
                  : both_sides ? PICK_NEAR
                  : ab_found_i ? PICK_AFTER
                  : af_found_i ? PICK_BEFORE : PICK_FIRST;

  // The search starts one past ab and one short of af, since an entry at
  // either may have moved away. At the ends of the array the pivot wraps and
  // the search returns the first or last free position of the window, which
  // is then the target anyway.
  wire [ENTRY_AW-1:0] after_pivot = both_sides ? pivot_row : ab_row_i + 1'b1;
  wire [ENTRY_AW-1:0] before_pivot = both_sides ? pivot_row : af_row_i - 1'b1;

  // ===========================================================================
  // Free positions of the window around the pivots
  // ===========================================================================
  wire after_found;
  wire [ENTRY_AW-1:0] after_row;
  wire before_found;
  wire [ENTRY_AW-1:0] before_row;
  wire first_found;
  wire [ENTRY_AW-1:0] first_row;
  wire [ENTRY_AW-1:0] last_row;
  wire side_after_found;
  wire [ENTRY_AW-1:0] side_after_row;
  wire side_before_found;
  wire [ENTRY_AW-1:0] side_before_row;
  wire side_first_unused;
  wire [ENTRY_AW-1:0] side_first_row_unused;
  wire [ENTRY_AW-1:0] side_last_row_unused;
  wire far_first_unused;
  wire [ENTRY_AW-1:0] far_first_row_unused;
  wire [ENTRY_AW-1:0] far_last_row_unused;

  dnb_ue_near #(
      .N(ENTRIES)
  ) u_near_window (
      .clk           (clk),
      .rst_n         (rst_n),
      .vec_i         (window_i),
      .after_pivot_i (after_pivot),
      .before_pivot_i(before_pivot),
      .after_found_o (after_found),
      .after_index_o (after_row),
      .before_found_o(before_found),
      .before_index_o(before_row),
      .first_found_o (first_found),
      .first_index_o (first_row),
      .last_index_o  (last_row)
  );

  // Free positions are registered at the response, and lo and hi come from
  // the boundary encoders a cycle later.
  dnb_ue_near #(
      .N(ENTRIES)
  ) u_near_side (
      .clk           (clk),
      .rst_n         (rst_n),
      .vec_i         (free_i),
      .after_pivot_i (lo_row_i),
      .before_pivot_i(hi_row_i),
      .after_found_o (side_after_found),
      .after_index_o (side_after_row),
      .before_found_o(side_before_found),
      .before_index_o(side_before_row),
      .first_found_o (side_first_unused),
      .first_index_o (side_first_row_unused),
      .last_index_o  (side_last_row_unused)
  );

  dnb_ue_near #(
      .N(ENTRIES)
  ) u_near_far (
      .clk           (clk),
      .rst_n         (rst_n),
      .vec_i         (free_i),
      .after_pivot_i (hi_row_i),
      .before_pivot_i(lo_row_i),
      .after_found_o (far_after_found_o),
      .after_index_o (far_after_row_o),
      .before_found_o(far_before_found_o),
      .before_index_o(far_before_row_o),
      .first_found_o (far_first_unused),
      .first_index_o (far_first_row_unused),
      .last_index_o  (far_last_row_unused)
  );

  reg [2:0] pick_q;
  reg after_found_q;
  reg [ENTRY_AW-1:0] after_row_q;
  reg before_found_q;
  reg [ENTRY_AW-1:0] before_row_q;
  reg first_found_q;
  reg [ENTRY_AW-1:0] first_row_q;
  reg [ENTRY_AW-1:0] last_row_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pivot_pos_q    <= {ENTRY_AW{1'b0}};
      pivot_row_q    <= {ENTRY_AW{1'b0}};
      pick_q         <= PICK_NEAR;
      after_found_q  <= 1'b0;
      after_row_q    <= {ENTRY_AW{1'b0}};
      before_found_q <= 1'b0;
      before_row_q   <= {ENTRY_AW{1'b0}};
      first_found_q  <= 1'b0;
      first_row_q    <= {ENTRY_AW{1'b0}};
      last_row_q     <= {ENTRY_AW{1'b0}};
    end else if (window_load_i) begin
      if (entry_mode_i) begin
        pivot_pos_q <= pivot_pos;
        pivot_row_q <= pivot_row;
      end
      pick_q         <= pick;
      after_found_q  <= after_found;
      after_row_q    <= after_row;
      before_found_q <= before_found;
      before_row_q   <= before_row;
      first_found_q  <= first_found;
      first_row_q    <= first_row;
      last_row_q     <= last_row;
    end
  end

  // ===========================================================================
  // Target
  // ===========================================================================
  // Between ab and af the nearer of the two around t, the lower one on a tie
  wire [ENTRY_AW-1:0] after_dist = position_of(after_row_q, bank_pos_q) - pivot_pos_q;
  wire [ENTRY_AW-1:0] before_dist = pivot_pos_q - position_of(before_row_q, bank_pos_q);
  wire take_before = before_found_q && (!after_found_q || (before_dist <= after_dist));
  reg [ENTRY_AW-1:0] pick_row;

  always @(*) begin
    case (pick_q)
      PICK_NEAR:   pick_row = take_before ? before_row_q : after_row_q;
      PICK_AFTER:  pick_row = after_found_q ? after_row_q : first_row_q;
      PICK_BEFORE: pick_row = before_found_q ? before_row_q : last_row_q;
      PICK_LAST:   pick_row = last_row_q;
      default:     pick_row = first_row_q;
    endcase
  end

  assign room_o     = first_found_q;
  assign pick_row_o = pick_row;

  // The nearer chain side, down on a tie or when neither side has room. The
  // side results and the boundaries are registered, and the choice is made
  // in the next cycle, because the encoders and the distance compare did not
  // fit one cycle. Where the choice is used both distances lie in 0 to
  // ENTRIES - 1, so after - lo <= hi - before is tested as the sign of
  // lo + hi - after - before.
  reg [ENTRY_AW-1:0] lo_row_q;
  reg [ENTRY_AW-1:0] hi_row_q;
  reg side_after_found_q;
  reg [ENTRY_AW-1:0] side_after_row_q;
  reg side_before_found_q;
  reg [ENTRY_AW-1:0] side_before_row_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lo_row_q            <= {ENTRY_AW{1'b0}};
      hi_row_q            <= {ENTRY_AW{1'b0}};
      side_after_found_q  <= 1'b0;
      side_after_row_q    <= {ENTRY_AW{1'b0}};
      side_before_found_q <= 1'b0;
      side_before_row_q   <= {ENTRY_AW{1'b0}};
    end else begin
      lo_row_q            <= lo_row_i;
      hi_row_q            <= hi_row_i;
      side_after_found_q  <= side_after_found;
      side_after_row_q    <= side_after_row;
      side_before_found_q <= side_before_found;
      side_before_row_q   <= side_before_row;
    end
  end

  wire [ENTRY_AW-1:0] lo_pos = position_of(lo_row_q, bank_pos_q);
  wire [ENTRY_AW-1:0] hi_pos = position_of(hi_row_q, bank_pos_q);
  wire [ENTRY_AW-1:0] lo_after_pos = position_of(side_after_row_q, bank_pos_q);
  wire [ENTRY_AW-1:0] hi_before_pos = position_of(side_before_row_q, bank_pos_q);
  wire [  ENTRY_AW:0] bound_sum = {1'b0, lo_pos} + {1'b0, hi_pos};
  wire [  ENTRY_AW:0] side_margin = bound_sum - {1'b0, lo_after_pos} - {1'b0, hi_before_pos};

  assign down_first_o = !side_before_found_q || (side_after_found_q && !side_margin[ENTRY_AW]);

endmodule
