// =============================================================================
// dnb_ue_rank_chk.sv : scale divider, rank position and target checks
// =============================================================================

module dnb_ue_rank_chk #(
    parameter int BANKS = 8,
    parameter int ROWS  = 128
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic [             BANKS-1:0] bank_en_i,
    input logic                          pair_i,
    input logic                          scale_start_i,
    input logic                          busy_q,
    input logic                          ready_q,
    input logic                          target_load_i,
    input logic [  $clog2(BANKS*ROWS):0] rank_q,
    input logic [$clog2(BANKS*ROWS)+16:0] quotient_q,
    input logic [$clog2(BANKS*ROWS)-1:0] target_pos,
    input logic [  2*$clog2(BANKS*ROWS):0] product_q,
    input logic                          entry_mode_i,
    input logic                          down_i,
    input logic                          ab_found_i,
    input logic [$clog2(BANKS*ROWS)-1:0] ab_row_i,
    input logic                          af_found_i,
    input logic [$clog2(BANKS*ROWS)-1:0] af_row_i,
    input logic [        BANKS*ROWS-1:0] window_i,
    input logic                          window_load_i,
    input logic                          room_o,
    input logic [$clog2(BANKS*ROWS)-1:0] pick_row_o,
    input logic [        BANKS*ROWS-1:0] free_i,
    input logic                          rank_load_i,
    input logic                          keep_entry_i,
    input logic [$clog2(BANKS*ROWS)-1:0] lo_row_i,
    input logic [$clog2(BANKS*ROWS)-1:0] hi_row_i,
    input logic                          side_after_found,
    input logic [$clog2(BANKS*ROWS)-1:0] side_after_row,
    input logic                          side_before_found,
    input logic [$clog2(BANKS*ROWS)-1:0] side_before_row,
    input logic                          far_after_found_o,
    input logic [$clog2(BANKS*ROWS)-1:0] far_after_row_o,
    input logic                          far_before_found_o,
    input logic [$clog2(BANKS*ROWS)-1:0] far_before_row_o,
    input logic                          down_first_o,
    input logic [        BANKS*ROWS-1:0] budget_vec_i,
    input logic [  $clog2(BANKS*ROWS):0] budget_o
);

  localparam int ENTRIES = BANKS * ROWS;

  // Quotient bits of PSIZE x 65,536
  localparam int STEPS = $clog2(BANKS * ROWS) + 17;

  // Positions of the profile, counted from the bank enables
  function automatic int profile_size(logic [BANKS-1:0] bank_en, logic pair);
    int banks = 0;
    for (int b = 0; b < BANKS; b++) begin
      if (pair) begin
        if (b % 2 == 0 && b + 1 < BANKS && bank_en[b] && bank_en[b+1]) banks++;
      end else if (bank_en[b]) begin
        banks++;
      end
    end
    return banks * ROWS;
  endfunction

  a_divider_alone :
  assert property (@(posedge clk) disable iff (!rst_n) scale_start_i |-> !busy_q)
  else $error("scale divider restarted before its quotient was ready");

  a_divider_steps :
  assert property (@(posedge clk) disable iff (!rst_n) scale_start_i |=> !ready_q ##1 busy_q [* STEPS] ##1 ready_q)
  else $error("scale divider did not finish %0d cycles after its start", STEPS + 1);

  a_target_loaded_ready :
  assert property (@(posedge clk) disable iff (!rst_n) target_load_i && !ready_q |=> $stable(product_q))
  else $error("rank position taken before the scale was ready");

  // The product is formed here by a plain multiply, apart from the unit's
  // digit selection, and compared bit for bit.
  logic [2*$clog2(BANKS*ROWS)+18:0] whole_product;
  assign whole_product = {rank_q, 1'b1} * quotient_q;

  a_target_exact :
  assert property (@(posedge clk) disable iff (!rst_n) target_load_i && ready_q |=>
      product_q == $past(whole_product[2*$clog2(BANKS*ROWS)+17:17]))
  else $error("rank product %0d where (2r + 1) x SCALE / 2^17 gives %0d", product_q,
              $past(whole_product[2*$clog2(BANKS*ROWS)+17:17]));

  // The unit keeps no product bit above these, which the scale's range
  // allows
  a_product_width :
  assert property (@(posedge clk) disable iff (!rst_n) target_load_i && ready_q |->
      !whole_product[2*$clog2(BANKS*ROWS)+18])
  else $error("rank product %0d needs a bit that the unit does not keep", whole_product);

  a_target_in_profile :
  assert property (@(posedge clk) disable iff (!rst_n) $past(target_load_i && ready_q) |->
      int'(target_pos) < profile_size(bank_en_i, pair_i))
  else $error("rank position %0d outside the profile of %0d positions", target_pos,
              profile_size(bank_en_i, pair_i));

  // The budget is the population count of BV two cycles earlier
  a_budget_count :
  assert property (@(posedge clk) disable iff (!rst_n) ##2 1'b1 |->
      int'(budget_o) == $countones($past(budget_vec_i, 2)))
  else $error("budget %0d where BV two cycles earlier holds %0d positions", budget_o,
              $countones($past(budget_vec_i, 2)));

  // ===========================================================================
  // Target in the window
  // ===========================================================================
  // The window enters the second encoder stage a cycle before it is loaded,
  // and the target is read in the cycle after the load.
  logic [ENTRIES-1:0] window_prev;
  logic [ENTRIES-1:0] window_held;
  logic               loaded;
  logic               held_entry;
  logic               held_down;
  logic               held_ab_found;
  int                 held_ab;
  logic               held_af_found;
  int                 held_af;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_prev <= '0;
      window_held <= '0;
      loaded      <= 1'b0;
    end else begin
      window_prev <= window_i;
      loaded      <= window_load_i;
      if (window_load_i) begin
        window_held   <= window_prev;
        held_entry    <= entry_mode_i;
        held_down     <= down_i;
        held_ab_found <= ab_found_i;
        held_ab       <= int'(ab_row_i);
        held_af_found <= af_found_i;
        held_af       <= int'(af_row_i);
      end
    end
  end

  // Expected target by the placement rules, or -1 where only the rank
  // decides (ab and af both found)
  int first_free;
  int last_free;
  int after_ab;
  int before_af;
  int expected;

  always_comb begin
    first_free = -1;
    last_free  = -1;
    after_ab   = -1;
    before_af  = -1;
    for (int r = 0; r < ENTRIES; r++) begin
      if (window_held[r]) begin
        if (first_free < 0) first_free = r;
        last_free = r;
        if (r > held_ab && after_ab < 0) after_ab = r;
        if (r < held_af) before_af = r;
      end
    end
    if (!held_entry) expected = held_down ? last_free : first_free;
    else if (held_ab_found && held_af_found) expected = -1;
    else if (held_ab_found) expected = (after_ab >= 0) ? after_ab : first_free;
    else if (held_af_found) expected = (before_af >= 0) ? before_af : last_free;
    else expected = first_free;
  end

  a_room :
  assert property (@(posedge clk) disable iff (!rst_n) loaded |-> room_o == (first_free >= 0))
  else $error("room %0b for a window whose first free position is %0d", room_o, first_free);

  a_target_free :
  assert property (@(posedge clk) disable iff (!rst_n) loaded && room_o |-> window_held[pick_row_o])
  else $error("target row %0d is not a free position of the window", pick_row_o);

  a_target_rule :
  assert property (@(posedge clk) disable iff (!rst_n) loaded && room_o && expected >= 0 |->
      int'(pick_row_o) == expected)
  else $error("target row %0d where the rules give %0d (entry %0b, down %0b, ab %0b:%0d, af %0b:%0d)",
              pick_row_o, expected, held_entry, held_down, held_ab_found, held_ab, held_af_found,
              held_af);

  // ===========================================================================
  // Chain sides around lo and hi
  // ===========================================================================
  // The free positions of one cycle and lo and hi of the next give the side
  // results of that cycle, and the side choice follows a cycle later. They
  // are compared in the entry's first step and in every step of an entry
  // evaluated again.
  logic [ENTRIES-1:0] free_prev;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_prev <= '0;
    end else begin
      free_prev <= free_i;
    end
  end

  logic side_check;
  assign side_check = entry_mode_i && (rank_load_i || keep_entry_i);

  // Position of a row, counting only the profile's position banks
  function automatic int position(int row, logic [BANKS-1:0] bank_en, logic pair);
    int below = 0;
    for (int b = 0; b < row / ROWS; b++) begin
      if (pair) begin
        if (b % 2 == 0 && b + 1 < BANKS && bank_en[b] && bank_en[b+1]) below++;
      end else if (bank_en[b]) begin
        below++;
      end
    end
    return below * ROWS + row % ROWS;
  endfunction

  int   side_lo;
  int   side_hi;
  int   lo_after;
  int   lo_before;
  int   hi_after;
  int   hi_before;
  int   lo_distance;
  int   hi_distance;
  logic side_valid;
  logic down_expected;

  always_comb begin
    side_lo   = int'(lo_row_i);
    side_hi   = int'(hi_row_i);
    lo_after  = -1;
    lo_before = -1;
    hi_after  = -1;
    hi_before = -1;
    if (side_check) begin
      for (int r = 0; r < ENTRIES; r++) begin
        if (free_prev[r]) begin
          if (r >= side_lo && lo_after < 0) lo_after = r;
          if (r <= side_lo) lo_before = r;
          if (r >= side_hi && hi_after < 0) hi_after = r;
          if (r <= side_hi) hi_before = r;
        end
      end
    end
    lo_distance = position(lo_after, bank_en_i, pair_i) - position(side_lo, bank_en_i, pair_i);
    hi_distance = position(side_hi, bank_en_i, pair_i) - position(hi_before, bank_en_i, pair_i);
    // The choice is compared where both distances lie in 0 to ENTRIES - 1,
    // as they do for every lo and hi that the boundary encoders find
    side_valid = side_check && lo_after >= 0 && hi_before >= 0 && lo_distance >= 0
              && lo_distance < ENTRIES && hi_distance >= 0 && hi_distance < ENTRIES;
    down_expected = lo_distance <= hi_distance;
  end

  a_side_lo_after :
  assert property (@(posedge clk) disable iff (!rst_n) side_check |->
      side_after_found == (lo_after >= 0) && (lo_after < 0 || int'(side_after_row) == lo_after))
  else $error("first free position at or after lo %0d is %0b:%0d where the vectors give %0d",
              $sampled(side_lo), $sampled(side_after_found),
              $sampled(side_after_row), $sampled(lo_after));

  a_side_hi_before :
  assert property (@(posedge clk) disable iff (!rst_n) side_check |->
      side_before_found == (hi_before >= 0)
      && (hi_before < 0 || int'(side_before_row) == hi_before))
  else $error("last free position at or before hi %0d is %0b:%0d where the vectors give %0d",
              $sampled(side_hi), $sampled(side_before_found),
              $sampled(side_before_row), $sampled(hi_before));

  a_side_hi_after :
  assert property (@(posedge clk) disable iff (!rst_n) side_check |->
      far_after_found_o == (hi_after >= 0) && (hi_after < 0 || int'(far_after_row_o) == hi_after))
  else $error("first free position at or after hi %0d is %0b:%0d where the vectors give %0d",
              $sampled(side_hi), $sampled(far_after_found_o),
              $sampled(far_after_row_o), $sampled(hi_after));

  a_side_lo_before :
  assert property (@(posedge clk) disable iff (!rst_n) side_check |->
      far_before_found_o == (lo_before >= 0)
      && (lo_before < 0 || int'(far_before_row_o) == lo_before))
  else $error("last free position at or before lo %0d is %0b:%0d where the vectors give %0d",
              $sampled(side_lo), $sampled(far_before_found_o),
              $sampled(far_before_row_o), $sampled(lo_before));

  // The profile's position banks are registered at the scale start, so the
  // side choice is compared only once a scale is ready.
  a_side_down_first :
  assert property (@(posedge clk) disable iff (!rst_n) side_valid && ready_q |=>
      down_first_o == $past(down_expected))
  else $error("down side first %0b where the distances from lo %0d and hi %0d gave %0b",
              $sampled(down_first_o), $past(side_lo),
              $past(side_hi), $past(down_expected));

endmodule

bind dnb_ue_rank dnb_ue_rank_chk #(
    .BANKS(BANKS),
    .ROWS (ROWS)
) u_rank_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .bank_en_i         (bank_en_i),
    .pair_i            (pair_i),
    .scale_start_i     (scale_start_i),
    .busy_q            (busy_q),
    .ready_q           (ready_q),
    .target_load_i     (target_load_i),
    .rank_q            (rank_q),
    .quotient_q        (quotient_q),
    .target_pos        (target_pos),
    .product_q         (product_q),
    .entry_mode_i      (entry_mode_i),
    .down_i            (down_i),
    .ab_found_i        (ab_found_i),
    .ab_row_i          (ab_row_i),
    .af_found_i        (af_found_i),
    .af_row_i          (af_row_i),
    .window_i          (window_i),
    .window_load_i     (window_load_i),
    .room_o            (room_o),
    .pick_row_o        (pick_row_o),
    .free_i            (free_i),
    .rank_load_i       (rank_load_i),
    .keep_entry_i      (keep_entry_i),
    .lo_row_i          (lo_row_i),
    .hi_row_i          (hi_row_i),
    .side_after_found  (side_after_found),
    .side_after_row    (side_after_row),
    .side_before_found (side_before_found),
    .side_before_row   (side_before_row),
    .far_after_found_o (far_after_found_o),
    .far_after_row_o   (far_after_row_o),
    .far_before_found_o(far_before_found_o),
    .far_before_row_o  (far_before_row_o),
    .down_first_o      (down_first_o),
    .budget_vec_i      (budget_vec_i),
    .budget_o          (budget_o)
);
