// =============================================================================
// dnb_fv_check.sv : table invariant checks shared by the harnesses
// =============================================================================

module dnb_fv_check #(
    parameter int BANKS         = 2,
    parameter int ROWS          = 4,
    parameter int KEY_W         = 8,
    parameter int RULES         = 4,
    parameter int COUNT_W       = 10,
    parameter bit SHADOW        = 1'b1,
    parameter bit RULE_PRIORITY = 1'b0,
    parameter int PRI_W         = 16,
    parameter int RID_W         = 10,
    parameter int STATE_W       = 3,
    parameter int OP_W          = 4
) (
    input logic clk,
    input logic [2*BANKS-1:0] bind_codes,

    // Rows
    input logic [                  BANKS*ROWS*KEY_W-1:0] row_value,
    input logic [                  BANKS*ROWS*KEY_W-1:0] row_mask,
    input logic [                  BANKS*ROWS*PRI_W-1:0] row_priority,
    input logic [                        BANKS*ROWS-1:0] row_poison,
    input logic [                        BANKS*ROWS-1:0] row_parity,
    input logic [                BANKS*ROWS*STATE_W-1:0] row_state,
    input logic [                  BANKS*ROWS*RID_W-1:0] row_rule_id,
    input logic [                        BANKS*ROWS-1:0] row_version,
    input logic [                        BANKS*ROWS-1:0] row_free,
    input logic [                        BANKS*ROWS-1:0] row_error,
    input logic [BANKS*ROWS*(2*KEY_W+PRI_W+RID_W+1)-1:0] shadow_words,

    // Rules
    input logic [        RULES-1:0] rule_live,
    input logic [        RULES-1:0] rule_version,
    input logic [      2*RULES-1:0] rule_profile,
    input logic [  RULES*PRI_W-1:0] rule_priority,
    input logic [RULES*COUNT_W-1:0] rule_count,

    // Array operation
    input logic                          op_check,
    input logic [              OP_W-1:0] op,
    input logic [$clog2(BANKS*ROWS)-1:0] op_row,
    input logic [$clog2(BANKS*ROWS)-1:0] op_src_row,
    input logic                          op_pair,

    // Results
    output logic [                     BANKS*ROWS*BANKS*ROWS-1:0] pair_ok,
    output logic                                                  order_ok,
    output logic                                                  order_changed_ok,
    output logic [                                     RULES-1:0] count_ok,
    output logic [                                BANKS*ROWS-1:0] partition_ok,
    output logic [                                BANKS*ROWS-1:0] shadow_row_ok,
    output logic                                                  shadow_ok,
    output logic                                                  health_ok,
    output logic                                                  slot_ok,
    output logic [                    4*$clog2(BANKS*ROWS+1)-1:0] free_count,
    output logic [BANKS*ROWS*(2*KEY_W+PRI_W+RID_W+3+STATE_W)-1:0] row_views
);

  `include "dnb_params.vh"
  `include "dnb_entry_defs.vh"
  `include "dnb_key_defs.vh"

  localparam int ENTRIES = BANKS * ROWS;
  localparam int SHADOW_W = 2 * KEY_W + PRI_W + RID_W + 1;
  localparam int ROW_VIEW_W = 2 * KEY_W + PRI_W + RID_W + 3 + STATE_W;

  // ===========================================================================
  // Entry helpers
  // ===========================================================================
  function automatic logic [1:0] bind_of(input int entry);
    return bind_codes[2*(entry/ROWS)+:2];
  endfunction

  function automatic logic [STATE_W-1:0] state_of(input int entry);
    return row_state[entry*STATE_W+:STATE_W];
  endfunction

  function automatic logic [RID_W-1:0] rule_of(input int entry);
    return row_rule_id[entry*RID_W+:RID_W];
  endfunction

  function automatic logic [KEY_W-1:0] value_of(input int entry);
    return row_value[entry*KEY_W+:KEY_W];
  endfunction

  function automatic logic [KEY_W-1:0] mask_of(input int entry);
    return row_mask[entry*KEY_W+:KEY_W];
  endfunction

  function automatic logic [PRI_W-1:0] priority_of(input int entry);
    return row_priority[entry*PRI_W+:PRI_W];
  endfunction

  // An entry is a row of a bound bank, or the even row of an IPv6 pair
  function automatic logic is_entry(input int entry);
    if (bind_of(entry) == DNB_BIND_NONE) return 1'b0;
    if (bind_of(entry) == DNB_BIND_IPV6) return (entry / ROWS) % 2 == 0;
    return 1'b1;
  endfunction

  function automatic logic halves_overlap(input int first, input int second);
    return ((value_of(first) ^ value_of(second)) & ~mask_of(first) & ~mask_of(second)) == '0;
  endfunction

  function automatic logic overlaps(input int first, input int second);
    if (bind_of(first) == DNB_BIND_IPV6) begin
      return halves_overlap(first, second) && halves_overlap(first + ROWS, second + ROWS);
    end
    return halves_overlap(first, second);
  endfunction

  // ===========================================================================
  // Free positions of each binding code, a pair counting once
  // ===========================================================================
  localparam int FREE_W = $clog2(ENTRIES + 1);

  always_comb begin
    free_count = '0;
    for (int entry = 0; entry < ENTRIES; entry++) begin
      if (bind_of(entry) != DNB_BIND_IPV6) begin
        free_count[bind_of(entry)*FREE_W+:FREE_W] += FREE_W'(row_free[entry]);
      end else if (is_entry(entry)) begin
        free_count[bind_of(entry)*FREE_W+:FREE_W] +=
            FREE_W'(row_free[entry] & row_free[(entry+ROWS)%ENTRIES]);
      end
    end
  end

  // ===========================================================================
  // Invariant 1, overlapping VALID entries in precedence order
  // ===========================================================================
  // Rows of a profile are numbered in position order, so of two overlapping
  // VALID entries of different rules the upper row must hold the lower
  // {priority, rule ID}. Each pair has its own result, upper row first.
  always_comb begin
    order_ok = 1'b1;
    pair_ok  = '1;
    for (int upper = 0; upper < ENTRIES; upper++) begin
      for (int lower = upper + 1; lower < ENTRIES; lower++) begin
        if (is_entry(
                upper
            ) && is_entry(
                lower
            ) && bind_of(
                upper
            ) == bind_of(
                lower
            ) && state_of(
                upper
            ) == DNB_ST_VALID && state_of(
                lower
            ) == DNB_ST_VALID && rule_of(
                upper
            ) != rule_of(
                lower
            ) && overlaps(
                upper, lower
            ) && {priority_of(
                upper
            ), rule_of(
                upper
            )} >= {priority_of(
                lower
            ), rule_of(
                lower
            )}) begin
          pair_ok[upper*ENTRIES+lower] = 1'b0;
          order_ok = 1'b0;
        end
      end
    end
  end

  // Everything that a row check reads of one row
  logic [ROW_VIEW_W-1:0] row_last_q   [ENTRIES];
  logic [   ENTRIES-1:0] row_changed;
  logic [   ENTRIES-1:0] entry_changed;

  for (genvar entry = 0; entry < ENTRIES; entry++) begin : g_row_view
    assign row_views[entry*ROW_VIEW_W+:ROW_VIEW_W] = {
      value_of(entry),
      mask_of(entry),
      priority_of(entry),
      rule_of(entry),
      row_version[entry],
      row_poison[entry],
      row_parity[entry],
      state_of(entry)
    };
    assign row_changed[entry] = row_views[entry*ROW_VIEW_W+:ROW_VIEW_W] != row_last_q[entry];
    assign entry_changed[entry] = row_changed[entry] || row_changed[(entry+ROWS)%ENTRIES];
  end

  always_ff @(posedge clk) begin
    for (int entry = 0; entry < ENTRIES; entry++) begin
      row_last_q[entry] <= row_views[entry*ROW_VIEW_W+:ROW_VIEW_W];
    end
  end

  // A pair's result depends on its two entries alone, both rows of each for
  // IPv6, and on the binding. With the binding fixed, the order holds in
  // every cycle when it holds at the start and, in every later cycle, for
  // each pair with a row that changed since the cycle before.
  always_comb begin
    order_changed_ok = 1'b1;
    for (int upper = 0; upper < ENTRIES; upper++) begin
      for (int lower = upper + 1; lower < ENTRIES; lower++) begin
        if ((entry_changed[upper] || entry_changed[lower]) && !pair_ok[upper*ENTRIES+lower]) begin
          order_changed_ok = 1'b0;
        end
      end
    end
  end

  // ===========================================================================
  // Invariant 2, entry counts and slot ownership
  // ===========================================================================
  // A rule in use holds exactly its count of VALID entries in its live
  // version and no other row, a rule not in use holds no row, and every row
  // of a bound bank is FREE or owned by a rule of the bank's profile. The
  // profile codes are the binding codes less one. The odd row of an IPv6
  // pair repeats its even row, and unbound banks are FREE.
  always_comb begin
    for (int rule = 0; rule < RULES; rule++) begin
      logic [COUNT_W-1:0] live;
      logic               stray;
      live  = '0;
      stray = 1'b0;
      for (int entry = 0; entry < ENTRIES; entry++) begin
        if (is_entry(entry) && rule_of(entry) == RID_W'(rule) && !row_free[entry]) begin
          if (rule_live[rule] && state_of(
                  entry
              ) == DNB_ST_VALID && row_version[entry] == rule_version[rule]) begin
            live = live + 1'b1;
          end else begin
            stray = 1'b1;
          end
        end
      end
      count_ok[rule] = !stray && (!rule_live[rule] || live == rule_count[rule*COUNT_W+:COUNT_W]);
    end

    for (int entry = 0; entry < ENTRIES; entry++) begin
      int   rule;
      logic owned;
      rule = int'(rule_of(entry)) % RULES;
      owned = state_of(entry) == DNB_ST_VALID && int'(rule_of(entry)) < RULES && rule_live[rule] &&
          row_version[entry] == rule_version[rule] && rule_profile[2*rule+:2] == bind_of(entry) -
          2'd1 && (!RULE_PRIORITY || priority_of(entry) == rule_priority[rule*PRI_W+:PRI_W]);
      if (bind_of(entry) == DNB_BIND_NONE) begin
        partition_ok[entry] = row_free[entry];
      end else if (!is_entry(entry)) begin
        partition_ok[entry] = state_of(entry) == state_of(entry - ROWS) &&
            (row_free[entry] || rule_of(entry) == rule_of(entry - ROWS) && row_version[entry] ==
             row_version[entry-ROWS] && priority_of(entry) == priority_of(entry - ROWS));
      end else begin
        partition_ok[entry] = row_free[entry] || owned;
      end
    end
  end

  // Every row that is not FREE has its own shadow word, and no row has a
  // parity error, an illegal state or poison, since no error is injected.
  always_comb begin
    for (int entry = 0; entry < ENTRIES; entry++) begin
      shadow_row_ok[entry] = SHADOW && (row_free[entry]
                          || shadow_words[entry*SHADOW_W+:SHADOW_W] == {row_version[entry],
          rule_of(entry), priority_of(entry), mask_of(entry), value_of(entry)});
    end
  end

  assign shadow_ok = &shadow_row_ok;
  assign health_ok = row_error == '0;

  // A row write or MOVE lands only on FREE rows and a MOVE takes a VALID
  // source, so no slot is handed out twice and none is lost.
  always_comb begin
    int dst;
    int src;
    dst     = int'(op_row);
    src     = int'(op_src_row);
    slot_ok = 1'b1;
    if (op_check && (op == DNB_OP_WRITE || op == DNB_OP_MOVE)) begin
      if (!row_free[dst] || op_pair && (dst / ROWS % 2 != 0 || !row_free[(dst+ROWS)%ENTRIES])) begin
        slot_ok = 1'b0;
      end
    end
    if (op_check && op == DNB_OP_MOVE) begin
      if (state_of(
              src
          ) != DNB_ST_VALID || op_pair && state_of(
              (src + ROWS) % ENTRIES
          ) != DNB_ST_VALID) begin
        slot_ok = 1'b0;
      end
    end
  end

endmodule
