// =============================================================================
// tb_rank.sv : rank position and nearest target of the rank unit
// =============================================================================

module tb_rank;

  localparam int BANKS = 8;
  localparam int ROWS = 128;
  localparam int ENTRIES = BANKS * ROWS;
  localparam int AW = $clog2(ENTRIES);
  localparam int RANK_W = AW + 1;
  localparam int RANDOM_CASES = 600;
  localparam int WINDOWS = 3;
  localparam int WATCHDOG_CYCLES = 2000000;

  logic               clk = 1'b0;
  logic               rst_n = 1'b0;

  logic [  BANKS-1:0] bank_en;
  logic               pair;
  logic               scale_start;
  logic [        9:0] scale_entries;
  logic [       10:0] scale_free;
  logic               scale_ready;
  logic [ENTRIES-1:0] count_vec;
  logic               rank_load;
  logic [ RANK_W-1:0] extra;
  logic [ RANK_W-1:0] budget_unused;
  logic               target_load;
  logic [ENTRIES-1:0] window;
  logic               window_load;
  logic               room;
  logic [     AW-1:0] pick_row;
  logic               down_first_unused;
  logic               far_after_found_unused;
  logic [     AW-1:0] far_after_row_unused;
  logic               far_before_found_unused;
  logic [     AW-1:0] far_before_row_unused;

  always #5 clk = ~clk;

  dnb_ue_rank #(
      .BANKS(BANKS),
      .ROWS (ROWS)
  ) u_rank (
      .clk               (clk),
      .rst_n             (rst_n),
      .bank_en_i         (bank_en),
      .pair_i            (pair),
      .scale_start_i     (scale_start),
      .scale_entries_i   (scale_entries),
      .scale_free_i      (scale_free),
      .scale_ready_o     (scale_ready),
      .count_vec_i       (count_vec),
      .rank_load_i       (rank_load),
      .extra_i           (extra),
      .budget_vec_i      ('0),
      .budget_o          (budget_unused),
      .target_load_i     (target_load),
      .entry_mode_i      (1'b1),
      .keep_entry_i      (1'b0),
      .ab_found_i        (1'b1),
      .ab_row_i          ('0),
      .af_found_i        (1'b1),
      .af_row_i          ('0),
      .down_i            (1'b0),
      .window_i          (window),
      .window_load_i     (window_load),
      .room_o            (room),
      .pick_row_o        (pick_row),
      .free_i            ('0),
      .lo_row_i          ('0),
      .hi_row_i          ('0),
      .down_first_o      (down_first_unused),
      .far_after_found_o (far_after_found_unused),
      .far_after_row_o   (far_after_row_unused),
      .far_before_found_o(far_before_found_unused),
      .far_before_row_o  (far_before_row_unused)
  );

  int errors = 0;
  int checks = 0;
  int cases = 0;
  int clamped = 0;
  int beyond_used = 0;
  int profiles_seen[int];

  // ===========================================================================
  // Reference
  // ===========================================================================
  // Position banks of a profile in position order
  function automatic void position_banks(input logic [BANKS-1:0] enables, input logic is_pair,
                                         output int banks[$]);
    banks = {};
    for (int b = 0; b < BANKS; b++) begin
      if (!is_pair && enables[b]) banks.push_back(b);
      if (is_pair && b % 2 == 0 && b + 1 < BANKS && enables[b] && enables[b+1]) banks.push_back(b);
    end
  endfunction

  // t = min(floor((2r + 1) x SCALE / 131,072), PSIZE - 1)
  function automatic longint rank_position(input longint psize, input longint used,
                                           input longint entries, input longint rank,
                                           output bit over);
    longint scale;
    longint product;
    scale   = (psize * 65536) / (used + entries);
    product = ((2 * rank + 1) * scale) / 131072;
    over    = (product > psize - 1);
    return over ? psize - 1 : product;
  endfunction

  // ===========================================================================
  // Driving
  // ===========================================================================
  task automatic step();
    @(posedge clk);
    #1;
  endtask

  // One command's scale, then one rank and its target in several windows
  task automatic run_case(input logic [BANKS-1:0] enables, input logic is_pair, input int free,
                          input int entries, input int rank);
    int banks[$];
    int psize;
    int used;
    int counted;
    int indices[$];
    longint expect_pos;
    bit over;

    position_banks(enables, is_pair, banks);
    psize = banks.size() * ROWS;
    used  = psize - free;
    cases++;
    profiles_seen[banks.size()*2+int'(is_pair)] = 1;

    // Scale
    bank_en                                     = enables;
    pair                                        = is_pair;
    scale_entries                               = 10'(entries);
    scale_free                                  = 11'(free);
    scale_start                                 = 1'b1;
    step();
    scale_start = 1'b0;
    step();
    begin
      int wait_cycles = 0;
      while (!scale_ready) begin
        step();
        wait_cycles++;
        if (wait_cycles > 100) begin
          $error("scale never ready: banks %b pair %b free %0d entries %0d", enables, is_pair,
                 free, entries);
          errors++;
          return;
        end
      end
    end

    // Rank from a random count vector and the extra count
    counted = $urandom_range(rank < ENTRIES ? rank : ENTRIES);
    indices = {};
    for (int i = 0; i < ENTRIES; i++) indices.push_back(i);
    indices.shuffle();
    count_vec = '0;
    for (int i = 0; i < counted; i++) count_vec[indices[i]] = 1'b1;
    extra = RANK_W'(rank - counted);
    step();
    rank_load = 1'b1;
    step();
    rank_load   = 1'b0;
    count_vec   = '0;
    target_load = 1'b1;
    step();
    target_load = 1'b0;

    expect_pos  = rank_position(psize, used, entries, rank, over);
    if (over) clamped++;
    if (rank >= used + entries) beyond_used++;

    // Every position free gives the rank position itself, then random
    // windows the nearest free position to it, the lower one on a tie
    for (int w = 0; w <= WINDOWS; w++) begin
      int free_positions[$];
      int after_pos;
      int before_pos;
      int expect_at;
      int expect_row;

      window = '0;
      free_positions = {};
      if (w == 0) begin
        for (int p = 0; p < psize; p++) free_positions.push_back(p);
      end else if (w == 1) begin
        // Both sides of t, a short way off
        int below = int'(expect_pos) - $urandom_range(1, 40);
        int above = int'(expect_pos) + $urandom_range(0, 40);
        if (below >= 0) free_positions.push_back(below);
        if (above < psize) free_positions.push_back(above);
        if (free_positions.size() == 0) free_positions.push_back($urandom_range(psize - 1));
      end else begin
        int density = $urandom_range(1, 60);
        for (int p = 0; p < psize; p++)
        if ($urandom_range(999) < density) free_positions.push_back(p);
        if (free_positions.size() == 0) free_positions.push_back($urandom_range(psize - 1));
      end
      foreach (free_positions[i]) begin
        int p = free_positions[i];
        window[banks[p/ROWS]*ROWS+p%ROWS] = 1'b1;
      end

      after_pos  = -1;
      before_pos = -1;
      foreach (free_positions[i]) begin
        int p = free_positions[i];
        if (p >= expect_pos && after_pos < 0) after_pos = p;
        if (p <= expect_pos) before_pos = p;
      end
      if (before_pos >= 0 && (after_pos < 0 || expect_pos - before_pos <= after_pos - expect_pos))
        expect_at = before_pos;
      else expect_at = after_pos;
      expect_row = banks[expect_at/ROWS] * ROWS + expect_at % ROWS;

      step();
      window_load = 1'b1;
      step();
      window_load = 1'b0;
      window      = '0;

      checks++;
      if (!room || pick_row !== AW'(expect_row)) begin
        errors++;
        $error({"banks %b pair %b PSIZE %0d USED %0d E %0d r %0d: rank position %0d%s, ",
                "window %0d expects row %0d, got row %0d room %b"}, enables, is_pair, psize, used,
                 entries, rank, expect_pos, over ? " (clamped)" : "", w, expect_row, pick_row,
                 room);
      end
    end
  endtask

  // ===========================================================================
  // Profiles and inputs
  // ===========================================================================
  function automatic logic [BANKS-1:0] random_profile(input logic is_pair, input int count);
    logic [BANKS-1:0] enables;
    int slots[$];
    enables = '0;
    slots   = {};
    for (int b = 0; b < (is_pair ? BANKS / 2 : BANKS); b++) slots.push_back(b);
    slots.shuffle();
    for (int i = 0; i < count; i++) begin
      if (is_pair) enables[2*slots[i]+:2] = 2'b11;
      else enables[slots[i]] = 1'b1;
    end

    // A lone half of a pair is no position bank
    if (is_pair && $urandom_range(3) == 0) begin
      for (int b = 0; b < BANKS; b++)
      if ($urandom_range(3) == 0 && !enables[b^1]) enables[b] = 1'b1;
    end
    return enables;
  endfunction

  // Smallest rank whose product reaches PSIZE
  function automatic int clamp_rank(input int psize, input int used, input int entries);
    bit over;
    longint unused;
    for (int r = 0; r < 2 ** RANK_W; r++) begin
      unused = rank_position(psize, used, entries, r, over);
      if (over) return r;
    end
    return 2 ** RANK_W - 1;
  endfunction

  task automatic run_profile(input logic is_pair, input int count, input int kind);
    logic [BANKS-1:0] enables = random_profile(is_pair, count);
    int psize = count * ROWS;
    int free;
    int entries;
    int used;
    int rank;
    int edge_rank;

    case (kind)
      0: begin
        free    = 0;
        entries = 1;
      end
      1: begin
        free    = psize;
        entries = 1;
      end
      2: begin
        free    = psize;
        entries = 1023;
      end
      default: begin
        free = $urandom_range(psize);
        entries = ($urandom_range(3) == 0) ? $urandom_range(1, 1023) :
            $urandom_range(1, (free > 0 ? free : 1));
      end
    endcase
    used = psize - free;
    edge_rank = clamp_rank(psize, used, entries);

    case ($urandom_range(
        5
    ))
      0: rank = 0;
      1: rank = 2 ** RANK_W - 1;
      2: rank = edge_rank;
      3: rank = (edge_rank > 0) ? edge_rank - 1 : 0;
      4: rank = $urandom_range(used + entries - 1);
      default: rank = $urandom_range(2 ** RANK_W - 1);
    endcase
    run_case(enables, is_pair, free, entries, rank);
  endtask

  initial begin
    bank_en       = '0;
    pair          = 1'b0;
    scale_start   = 1'b0;
    scale_entries = '0;
    scale_free    = '0;
    count_vec     = '0;
    rank_load     = 1'b0;
    extra         = '0;
    target_load   = 1'b0;
    window        = '0;
    window_load   = 1'b0;
    repeat (3) step();
    rst_n = 1'b1;
    step();

    // Corners of every profile size
    for (int is_pair = 0; is_pair < 2; is_pair++) begin
      for (int count = 1; count <= (is_pair ? BANKS / 2 : BANKS); count++) begin
        for (int kind = 0; kind < 3; kind++) run_profile(1'(is_pair), count, kind);
      end
    end

    // Random profiles and inputs
    for (int i = 0; i < RANDOM_CASES; i++) begin
      automatic logic is_pair = 1'($urandom_range(1));
      run_profile(is_pair, $urandom_range(1, is_pair ? BANKS / 2 : BANKS), 3);
    end

    $display(
        "rank: %0d cases, %0d targets checked, %0d clamped, %0d with r >= USED + E, %0d errors",
        cases, checks, clamped, beyond_used, errors);
    if (clamped == 0) begin
      $error("rank test drove no clamped rank position");
      errors++;
    end
    if (profiles_seen.size() != BANKS + BANKS / 2) begin
      $error("rank test drove %0d of %0d profile sizes", profiles_seen.size(), BANKS + BANKS / 2);
      errors++;
    end
    if (errors != 0 || checks == 0) $error("rank test FAILED");
    else $display("rank test PASSED");
    $finish;
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $error("rank test timed out");
    $finish;
  end

endmodule
