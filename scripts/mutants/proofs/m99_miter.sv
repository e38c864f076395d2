// =============================================================================
// m99_miter.sv : rank unit against its M99 mutant
// =============================================================================

module m99_miter (
    clk,
    rst_n,
    bank_en_i,
    pair_i,
    scale_start_i,
    scale_entries_i,
    scale_free_i,
    count_vec_i,
    rank_load_i,
    extra_i,
    budget_vec_i,
    target_load_i,
    entry_mode_i,
    keep_entry_i,
    ab_found_i,
    ab_row_i,
    af_found_i,
    af_row_i,
    down_i,
    window_i,
    window_load_i,
    free_i,
    lo_row_i,
    hi_row_i,
    product_q
);

  // Proof size, as set for both copies in m99_miter.ys
  localparam BANKS = 4;
  localparam ROWS = 4;
  localparam ENTRIES = BANKS * ROWS;
  localparam AW = 4;
  localparam RANK_W = AW + 1;
  localparam PRODUCT_W = RANK_W + AW;

  input wire clk;
  input wire rst_n;
  input wire [BANKS-1:0] bank_en_i;
  input wire pair_i;
  input wire scale_start_i;
  input wire [10-1:0] scale_entries_i;
  input wire [11-1:0] scale_free_i;
  input wire [ENTRIES-1:0] count_vec_i;
  input wire rank_load_i;
  input wire [RANK_W-1:0] extra_i;
  input wire [ENTRIES-1:0] budget_vec_i;
  input wire target_load_i;
  input wire entry_mode_i;
  input wire keep_entry_i;
  input wire ab_found_i;
  input wire [AW-1:0] ab_row_i;
  input wire af_found_i;
  input wire [AW-1:0] af_row_i;
  input wire down_i;
  input wire [ENTRIES-1:0] window_i;
  input wire window_load_i;
  input wire [ENTRIES-1:0] free_i;
  input wire [AW-1:0] lo_row_i;
  input wire [AW-1:0] hi_row_i;
  input wire [PRODUCT_W-1:0] product_q;

  wire gold_scale_ready;
  wire [RANK_W-1:0] gold_budget;
  wire gold_room;
  wire [AW-1:0] gold_pick_row;
  wire gold_down_first;
  wire gold_far_after_found;
  wire [AW-1:0] gold_far_after_row;
  wire gold_over;
  wire gold_far_before_found;
  wire [AW-1:0] gold_far_before_row;

  wire gate_scale_ready;
  wire [RANK_W-1:0] gate_budget;
  wire gate_room;
  wire [AW-1:0] gate_pick_row;
  wire gate_down_first;
  wire gate_far_after_found;
  wire [AW-1:0] gate_far_after_row;
  wire gate_over;
  wire gate_far_before_found;
  wire [AW-1:0] gate_far_before_row;

  dnb_ue_rank_gold u_gold (
      .clk(clk),
      .rst_n(rst_n),
      .bank_en_i(bank_en_i),
      .pair_i(pair_i),
      .scale_start_i(scale_start_i),
      .scale_entries_i(scale_entries_i),
      .scale_free_i(scale_free_i),
      .count_vec_i(count_vec_i),
      .rank_load_i(rank_load_i),
      .extra_i(extra_i),
      .budget_vec_i(budget_vec_i),
      .target_load_i(target_load_i),
      .entry_mode_i(entry_mode_i),
      .keep_entry_i(keep_entry_i),
      .ab_found_i(ab_found_i),
      .ab_row_i(ab_row_i),
      .af_found_i(af_found_i),
      .af_row_i(af_row_i),
      .down_i(down_i),
      .window_i(window_i),
      .window_load_i(window_load_i),
      .free_i(free_i),
      .lo_row_i(lo_row_i),
      .hi_row_i(hi_row_i),
      .scale_ready_o(gold_scale_ready),
      .budget_o(gold_budget),
      .room_o(gold_room),
      .pick_row_o(gold_pick_row),
      .down_first_o(gold_down_first),
      .far_after_found_o(gold_far_after_found),
      .far_after_row_o(gold_far_after_row),
      .far_before_found_o(gold_far_before_found),
      .far_before_row_o(gold_far_before_row),
      .product_q(product_q),
      .over(gold_over)
  );

  dnb_ue_rank_gate u_gate (
      .clk(clk),
      .rst_n(rst_n),
      .bank_en_i(bank_en_i),
      .pair_i(pair_i),
      .scale_start_i(scale_start_i),
      .scale_entries_i(scale_entries_i),
      .scale_free_i(scale_free_i),
      .count_vec_i(count_vec_i),
      .rank_load_i(rank_load_i),
      .extra_i(extra_i),
      .budget_vec_i(budget_vec_i),
      .target_load_i(target_load_i),
      .entry_mode_i(entry_mode_i),
      .keep_entry_i(keep_entry_i),
      .ab_found_i(ab_found_i),
      .ab_row_i(ab_row_i),
      .af_found_i(af_found_i),
      .af_row_i(af_row_i),
      .down_i(down_i),
      .window_i(window_i),
      .window_load_i(window_load_i),
      .free_i(free_i),
      .lo_row_i(lo_row_i),
      .hi_row_i(hi_row_i),
      .scale_ready_o(gate_scale_ready),
      .budget_o(gate_budget),
      .room_o(gate_room),
      .pick_row_o(gate_pick_row),
      .down_first_o(gate_down_first),
      .far_after_found_o(gate_far_after_found),
      .far_after_row_o(gate_far_after_row),
      .far_before_found_o(gate_far_before_found),
      .far_before_row_o(gate_far_before_row),
      .product_q(product_q),
      .over(gate_over)
  );

  // Reset in the first cycle
  reg first;

  initial first = 1'b1;

  always @(posedge clk) first <= 1'b0;

  // Profile of the last scale start, and its position rows
  reg [BANKS-1:0] profile_q;
  reg pair_q;
  reg fresh_seen_q;
  reg start_q;
  wire [ENTRIES-1:0] scope;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      profile_q    <= {BANKS{1'b0}};
      pair_q       <= 1'b0;
      fresh_seen_q <= 1'b0;
      start_q      <= 1'b0;
    end else begin
      start_q <= scale_start_i;
      if (scale_start_i) begin
        profile_q    <= bank_en_i;
        pair_q       <= pair_i;
        fresh_seen_q <= 1'b0;
      end else if (window_load_i && entry_mode_i && !keep_entry_i) begin
        fresh_seen_q <= 1'b1;
      end
    end
  end

  genvar r;
  generate
    for (r = 0; r < ENTRIES; r = r + 1) begin : g_scope
      if ((r / ROWS) % 2 == 0) begin : g_even
        assign scope[r] = profile_q[r/ROWS] & (~pair_q | profile_q[r/ROWS+1]);
      end else begin : g_odd
        assign scope[r] = profile_q[r/ROWS] & ~pair_q;
      end
    end
  endgenerate

  // The engine's window holds free positions of the command's profile
  // (dnb_ue_bounds), a window load of an entry waits for the scale, so never
  // falls in the cycle after its start, and an entry is evaluated again only
  // after its first evaluation in the same command (dnb_ue_place). The
  // assumptions below hold to that.
  always @(*) begin
    if (first) assume (!rst_n);
    assume ((window_i & ~scope) == {ENTRIES{1'b0}});
    if (window_load_i && entry_mode_i) assume (!start_q);
    if (window_load_i && entry_mode_i && keep_entry_i) assume (fresh_seen_q);
  end

  // Every output equal in every cycle
  always @(*) begin
    if (!first) begin
      assert (gold_scale_ready == gate_scale_ready);
      assert (gold_budget == gate_budget);
      assert (gold_room == gate_room);
      assert (gold_pick_row == gate_pick_row);
      assert (gold_down_first == gate_down_first);
      assert (gold_far_after_found == gate_far_after_found);
      assert (gold_far_after_row == gate_far_after_row);
      assert (gold_far_before_found == gate_far_before_found);
      assert (gold_far_before_row == gate_far_before_row);
    end
  end

  // A clamped rank position reaches the nearest target of a window in a
  // profile, with every bank enabled too, where the mutant wraps
  reg clamped_q;
  reg clamped_full_q;

  always @(posedge clk) begin
    clamped_q <= window_load_i && entry_mode_i && ab_found_i && af_found_i && gold_over && |scope;
    clamped_full_q <= window_load_i && entry_mode_i && ab_found_i && af_found_i && gold_over
                      && profile_q == {BANKS{1'b1}} && !pair_q;
  end

  always @(posedge clk) begin
    if (!first) begin
      cover (clamped_q && gold_room && !keep_entry_i);
      cover (clamped_full_q && gold_room);
      cover (window_load_i && entry_mode_i && keep_entry_i && ab_found_i && af_found_i && gold_over
             && |scope);
    end
  end

endmodule
