// =============================================================================
// tb_expand.sv : range expansion and free count self-check
// =============================================================================

module tb_expand_case #(
    parameter int PORT_W     = 16,
    parameter int EXHAUSTIVE = 0,
    parameter int RANDOM     = 1000
) (
    input  logic clk,
    input  logic rst_n,
    output logic done,
    output int   errors,
    output int   runs
);

  localparam int CNT_W = 5;
  localparam int COUNT_LIMIT = 2 * PORT_W + 2;
  localparam longint TOP = (64'd1 << PORT_W) - 1;
  localparam longint ONE_SIX_VALUE[4] = '{1, 2, 4, 6};
  localparam longint ONE_SIX_MASK[4] = '{0, 1, 1, 0};

  logic              start;
  logic [PORT_W-1:0] src_lo;
  logic [PORT_W-1:0] src_hi;
  logic [PORT_W-1:0] dst_lo;
  logic [PORT_W-1:0] dst_hi;
  logic              src_range;
  logic              dst_range;
  logic              count_valid;
  logic [ CNT_W-1:0] src_count;
  logic [ CNT_W-1:0] dst_count;
  logic [       9:0] count;
  logic              pfx_valid;
  logic [PORT_W-1:0] src_value;
  logic [PORT_W-1:0] src_mask;
  logic [PORT_W-1:0] dst_value;
  logic [PORT_W-1:0] dst_mask;
  logic              pfx_last;
  logic              next;

  dnb_ue_expand #(
      .PORT_W(PORT_W)
  ) u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (start),
      .src_lo     (src_lo),
      .src_hi     (src_hi),
      .dst_lo     (dst_lo),
      .dst_hi     (dst_hi),
      .src_range  (src_range),
      .dst_range  (dst_range),
      .count_valid(count_valid),
      .src_count  (src_count),
      .dst_count  (dst_count),
      .count      (count),
      .pfx_valid  (pfx_valid),
      .src_value  (src_value),
      .src_mask   (src_mask),
      .dst_value  (dst_value),
      .dst_mask   (dst_mask),
      .pfx_last   (pfx_last),
      .next       (next)
  );

  // ===========================================================================
  // Reference
  // ===========================================================================
  // Prefixes of the minimal cover, counted by splitting the trie node at
  // node_lo with 2**node_bits addresses until each part lies inside or outside
  function automatic int ref_count(longint lo, longint hi, longint node_lo, int node_bits);
    longint node_hi;
    longint half;
    int     low_part;
    int     high_part;
    node_hi = node_lo + (64'd1 << node_bits) - 1;
    if (node_hi < lo || node_lo > hi) return 0;
    if (node_lo >= lo && node_hi <= hi) return 1;
    half      = 64'd1 << (node_bits - 1);
    low_part  = ref_count(lo, hi, node_lo, node_bits - 1);
    high_part = ref_count(lo, hi, node_lo + half, node_bits - 1);
    return low_part + high_part;
  endfunction

  typedef struct {
    longint value;
    longint mask;
  } prefix_t;

  prefix_t pairs_src[$];
  prefix_t pairs_dst[$];

  task automatic fail(input string what);
    errors++;
    if (errors <= 20) begin
      $error("[%0d] %s", PORT_W, what);
    end
  endtask

  // Disjoint, ascending, aligned, covering exactly [lo, hi] and as many as the
  // minimal cover
  task automatic check_field(input string name, input prefix_t list[$], input longint lo,
                             input longint hi, input int want);
    longint expect_value;
    if (list.size() != want) begin
      errors++;
      $error("%s [%0d, %0d]: %0d prefixes, minimal cover has %0d", name, lo, hi, list.size(), want);
      return;
    end
    expect_value = lo;
    foreach (list[index]) begin
      if (list[index].value != expect_value) begin
        errors++;
        $error("%s [%0d, %0d]: prefix %0d starts at %0d, expected %0d", name, lo, hi, index,
               list[index].value, expect_value);
        return;
      end
      if ((list[index].mask & (list[index].mask + 1)) != 0 ||
          (list[index].value & list[index].mask) != 0) begin
        errors++;
        $error("%s [%0d, %0d]: prefix %0d value %h mask %h is not a prefix", name, lo, hi, index,
               list[index].value, list[index].mask);
        return;
      end
      expect_value = list[index].value + list[index].mask + 1;
    end
    if (expect_value != hi + 1) begin
      errors++;
      $error("%s [%0d, %0d]: cover ends at %0d", name, lo, hi, expect_value - 1);
    end
  endtask

  // ===========================================================================
  // One expansion
  // ===========================================================================
  task automatic expand(input bit src_is_range, input longint s_lo, input longint s_hi,
                        input bit dst_is_range, input longint d_lo, input longint d_hi,
                        input int next_gap, output prefix_t src_list[$],
                        output prefix_t dst_list[$]);
    int want_src;
    int want_dst;
    int want_total;
    int cycles;
    int taken;
    longint ref_lo[2];
    longint ref_hi[2];
    prefix_t held_src;
    prefix_t held_dst;
    bit take;

    ref_lo[0]  = src_is_range ? s_lo : 0;
    ref_hi[0]  = src_is_range ? s_hi : TOP;
    ref_lo[1]  = dst_is_range ? d_lo : 0;
    ref_hi[1]  = dst_is_range ? d_hi : TOP;
    want_src   = ref_count(ref_lo[0], ref_hi[0], 0, PORT_W);
    want_dst   = ref_count(ref_lo[1], ref_hi[1], 0, PORT_W);
    want_total = want_src * want_dst;
    src_list.delete();
    dst_list.delete();
    runs++;

    // Start pulse, with the other field's bounds left as noise when unused
    @(negedge clk);
    start     = 1'b1;
    src_range = src_is_range;
    dst_range = dst_is_range;
    src_lo    = src_is_range ? PORT_W'(s_lo) : PORT_W'($urandom);
    src_hi    = src_is_range ? PORT_W'(s_hi) : PORT_W'($urandom);
    dst_lo    = dst_is_range ? PORT_W'(d_lo) : PORT_W'($urandom);
    dst_hi    = dst_is_range ? PORT_W'(d_hi) : PORT_W'($urandom);
    @(negedge clk);
    start     = 1'b0;
    src_lo    = PORT_W'($urandom);
    src_hi    = PORT_W'($urandom);
    dst_lo    = PORT_W'($urandom);
    dst_hi    = PORT_W'($urandom);
    src_range = $urandom_range(1);
    dst_range = $urandom_range(1);

    // Count phase
    cycles    = 1;
    while (!count_valid) begin
      if (pfx_valid) fail("pfx_valid before count_valid");
      if (cycles > COUNT_LIMIT) begin
        errors++;
        $error("no count after %0d cycles", cycles);
        return;
      end
      @(negedge clk);
      cycles++;
    end
    if (src_count != want_src || dst_count != want_dst || count != want_total) begin
      errors++;
      $error("counts %0d x %0d = %0d, expected %0d x %0d = %0d", src_count, dst_count, count,
             want_src, want_dst, want_total);
    end

    // Pair phase
    taken = 0;
    while (1) begin
      if (!pfx_valid) begin
        errors++;
        $error("pfx_valid low after %0d of %0d pairs", taken, want_total);
        break;
      end
      if (!count_valid || count != want_total) fail("counts changed during the pairs");
      if (pfx_last !== (taken == want_total - 1)) begin
        errors++;
        $error("pfx_last %b at pair %0d of %0d", pfx_last, taken, want_total);
      end
      held_src = '{src_value, src_mask};
      held_dst = '{dst_value, dst_mask};
      take = (next_gap == 0) || ($urandom_range(next_gap) == 0);
      next = take;
      @(negedge clk);
      next = 1'b0;
      if (!take) begin
        if (!pfx_valid || src_value != held_src.value || src_mask != held_src.mask ||
            dst_value != held_dst.value || dst_mask != held_dst.mask) begin
          fail("pair changed without next");
        end
        continue;
      end

      // Source list from the first pair of each group, destinations from the first group
      if (taken % want_dst == 0) src_list.push_back(held_src);
      if (taken < want_dst) dst_list.push_back(held_dst);
      if (taken / want_dst < src_list.size() && taken % want_dst < dst_list.size()) begin
        if (src_list[taken/want_dst] != held_src || dst_list[taken%want_dst] != held_dst) begin
          errors++;
          $error("pair %0d breaks source-outer, destination-inner order", taken);
        end
      end
      taken++;
      if (taken == want_total) begin
        if (pfx_valid) fail("pfx_valid high after the last pair");
        if (!count_valid) fail("count_valid dropped after the last pair");
        break;
      end
      if (taken > want_total) break;
    end

    check_field("source", src_list, ref_lo[0], ref_hi[0], want_src);
    check_field("destination", dst_list, ref_lo[1], ref_hi[1], want_dst);
  endtask

  function automatic longint random_bound();
    int kind;
    kind = $urandom_range(3);
    case (kind)
      0: return longint'($urandom) & TOP;
      1: return longint'($urandom_range(15));
      2: return TOP - longint'($urandom_range(15));
      default: return (64'd1 << $urandom_range(PORT_W - 1)) + longint'($urandom_range(2)) - 1;
    endcase
  endfunction

  task automatic random_range(output longint lo, output longint hi);
    longint first;
    longint second;
    first  = random_bound();
    second = random_bound();
    lo     = (first < second) ? first : second;
    hi     = (first < second) ? second : first;
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================
  prefix_t src_got[$];
  prefix_t dst_got[$];

  initial begin
    longint lo_a;
    longint hi_a;
    longint lo_b;
    longint hi_b;
    done      = 1'b0;
    errors    = 0;
    runs      = 0;
    start     = 1'b0;
    next      = 1'b0;
    src_lo    = '0;
    src_hi    = '0;
    dst_lo    = '0;
    dst_hi    = '0;
    src_range = 1'b0;
    dst_range = 1'b0;
    wait (rst_n);

    // Named cases
    if (PORT_W == 16) begin
      expand(1, 1, 6, 0, 0, 0, 0, src_got, dst_got);
      if (src_got.size() != 4) begin
        fail("[1, 6] does not give four prefixes");
      end else begin
        foreach (src_got[index]) begin
          if (src_got[index].value != ONE_SIX_VALUE[index] ||
              src_got[index].mask != ONE_SIX_MASK[index]) begin
            fail("[1, 6] is not {001, 01*, 10*, 110}");
          end
        end
      end
      if (dst_got.size() != 1 || dst_got[0].value != 0 || dst_got[0].mask != 16'hFFFF) begin
        fail("a field that is not a range is not one all-ones mask");
      end
      expand(0, 0, 0, 1, 1, 65534, 0, src_got, dst_got);
      if (dst_got.size() != 30) fail("[1, 65534] does not give 30 prefixes");
      expand(1, 0, 65535, 0, 0, 0, 0, src_got, dst_got);
      if (src_got.size() != 1 || src_got[0].value != 0 || src_got[0].mask != 16'hFFFF) begin
        fail("[0, 65535] is not one prefix with the full mask");
      end
      expand(1, 1, 65534, 1, 1, 65534, 0, src_got, dst_got);
      if (count != 900) fail("[1, 65534] x [1, 65534] does not count 900");
      expand(1, 1, 65534, 1, 1, 6, 2, src_got, dst_got);
      expand(1, 0, 0, 1, 65535, 65535, 1, src_got, dst_got);
      expand(1, 32768, 32768, 1, 0, 65534, 1, src_got, dst_got);
      expand(1, 1, 65535, 1, 0, 32767, 1, src_got, dst_got);
    end

    // Every range of the field, each side alone
    if (EXHAUSTIVE != 0) begin
      for (longint lo = 0; lo <= TOP; lo++) begin
        for (longint hi = lo; hi <= TOP; hi++) begin
          expand(1, lo, hi, 0, 0, 0, 0, src_got, dst_got);
          expand(0, 0, 0, 1, lo, hi, 0, src_got, dst_got);
        end
      end
    end

    // Random pairs with a slow consumer
    repeat (RANDOM) begin
      bit src_is_range;
      bit dst_is_range;
      int gap;
      random_range(lo_a, hi_a);
      random_range(lo_b, hi_b);
      src_is_range = $urandom_range(3) != 0;
      dst_is_range = $urandom_range(3) != 0;
      gap          = $urandom_range(2);
      expand(src_is_range, lo_a, hi_a, dst_is_range, lo_b, hi_b, gap, src_got, dst_got);
    end

    // A new start in the middle of the pairs restarts cleanly
    repeat (20) begin
      int abandon;
      random_range(lo_a, hi_a);
      abandon = $urandom_range(COUNT_LIMIT + 10);
      @(negedge clk);
      src_lo    = PORT_W'(lo_a);
      src_hi    = PORT_W'(hi_a);
      src_range = 1'b1;
      dst_range = 1'b1;
      start     = 1'b1;
      @(negedge clk);
      start = 1'b0;
      repeat (abandon) begin
        @(negedge clk);
        next = $urandom_range(1);
      end
      next = 1'b0;
      random_range(lo_a, hi_a);
      random_range(lo_b, hi_b);
      expand(1, lo_a, hi_a, 1, lo_b, hi_b, 1, src_got, dst_got);
    end

    done = 1'b1;
  end

endmodule

// =============================================================================
// Free counts
// =============================================================================
module tb_free_case #(
    parameter int BANKS  = 8,
    parameter int ROWS   = 128,
    parameter int ROUNDS = 2000
) (
    input  logic clk,
    input  logic rst_n,
    output logic done,
    output int   errors,
    output int   runs
);

  localparam int ENTRIES = BANKS * ROWS;
  localparam int LATENCY = 2;

  logic [ENTRIES-1:0] ta_row_free;
  logic [2*BANKS-1:0] hu_bank_bind;
  logic [       10:0] free_ipv4;
  logic [       10:0] free_ipv6;
  logic [       10:0] free_egress;

  dnb_ue_free #(
      .BANKS(BANKS),
      .ROWS (ROWS)
  ) u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .ta_row_free (ta_row_free),
      .hu_bank_bind(hu_bank_bind),
      .free_ipv4   (free_ipv4),
      .free_ipv6   (free_ipv6),
      .free_egress (free_egress)
  );

  // Expected counts of the inputs applied LATENCY cycles earlier
  int want_ipv4  [$];
  int want_ipv6  [$];
  int want_egress[$];

  function automatic void expected(output int ipv4, output int ipv6, output int egress);
    ipv4   = 0;
    ipv6   = 0;
    egress = 0;
    for (int entry = 0; entry < ENTRIES; entry++) begin
      int bank;
      bank = entry / ROWS;
      case (hu_bank_bind[2*bank+:2])
        2'd1: ipv4 += ta_row_free[entry];
        2'd3: egress += ta_row_free[entry];
        2'd2: begin
          if (bank % 2 == 0 && hu_bank_bind[2*bank+2+:2] == 2'd2) begin
            ipv6 += ta_row_free[entry] & ta_row_free[entry+ROWS];
          end
        end
        default: ;
      endcase
    end
  endfunction

  function automatic logic [ENTRIES-1:0] random_rows(int density);
    logic [ENTRIES-1:0] rows;
    for (int entry = 0; entry < ENTRIES; entry++) begin
      rows[entry] = ($urandom_range(99) < density);
    end
    return rows;
  endfunction

  initial begin
    int ipv4;
    int ipv6;
    int egress;
    done         = 1'b0;
    errors       = 0;
    runs         = 0;
    ta_row_free  = '0;
    hu_bank_bind = '0;
    wait (rst_n);
    for (int round = 0; round < ROUNDS + LATENCY; round++) begin
      @(negedge clk);
      if (round >= LATENCY) begin
        runs++;
        if (free_ipv4 != want_ipv4[0] || free_ipv6 != want_ipv6[0] ||
            free_egress != want_egress[0]) begin
          errors++;
          if (errors <= 20) begin
            $error("free counts %0d %0d %0d, expected %0d %0d %0d", free_ipv4, free_ipv6,
                   free_egress, want_ipv4[0], want_ipv6[0], want_egress[0]);
          end
        end
        void'(want_ipv4.pop_front());
        void'(want_ipv6.pop_front());
        void'(want_egress.pop_front());
      end
      case (round % 8)
        0: ta_row_free = '1;
        1: ta_row_free = '0;
        default: ta_row_free = random_rows($urandom_range(100));
      endcase
      if (round % 16 == 0) hu_bank_bind = '1;
      else if (round % 16 == 1) hu_bank_bind = {BANKS{2'd2}};
      else if (round % 16 == 2) hu_bank_bind = {BANKS{2'd1}};
      else hu_bank_bind = (2 * BANKS)'({$urandom, $urandom});
      expected(ipv4, ipv6, egress);
      want_ipv4.push_back(ipv4);
      want_ipv6.push_back(ipv6);
      want_egress.push_back(egress);
    end
    done = 1'b1;
  end

endmodule

// =============================================================================
// Top
// =============================================================================
module tb_expand;

  logic clk;
  logic rst_n;
  logic done_8;
  logic done_16;
  logic done_free;
  logic done_small;
  int   errors_8;
  int   errors_16;
  int   errors_free;
  int   errors_small;
  int   runs_8;
  int   runs_16;
  int   runs_free;
  int   runs_small;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;
  end

  tb_expand_case #(
      .PORT_W    (8),
      .EXHAUSTIVE(1),
      .RANDOM    (2000)
  ) u_case_8 (
      .clk   (clk),
      .rst_n (rst_n),
      .done  (done_8),
      .errors(errors_8),
      .runs  (runs_8)
  );

  tb_expand_case #(
      .PORT_W    (16),
      .EXHAUSTIVE(0),
      .RANDOM    (2000)
  ) u_case_16 (
      .clk   (clk),
      .rst_n (rst_n),
      .done  (done_16),
      .errors(errors_16),
      .runs  (runs_16)
  );

  tb_free_case u_free (
      .clk   (clk),
      .rst_n (rst_n),
      .done  (done_free),
      .errors(errors_free),
      .runs  (runs_free)
  );

  tb_free_case #(
      .BANKS(2),
      .ROWS (4)
  ) u_free_small (
      .clk   (clk),
      .rst_n (rst_n),
      .done  (done_small),
      .errors(errors_small),
      .runs  (runs_small)
  );

  initial begin
    wait (done_8 && done_16 && done_free && done_small);
    $display("expand 8 bits: %0d expansions, %0d errors", runs_8, errors_8);
    $display("expand 16 bits: %0d expansions, %0d errors", runs_16, errors_16);
    $display("free counts: %0d checks, %0d errors", runs_free, errors_free);
    $display("free counts at 2 x 4: %0d checks, %0d errors", runs_small, errors_small);
    if (errors_8 + errors_16 + errors_free + errors_small != 0 || runs_8 < 65000 ||
        runs_16 == 0 || runs_free == 0 || runs_small == 0) begin
      $error("expand test FAILED");
    end else begin
      $display("expand test PASSED");
    end
    $finish;
  end

  initial begin
    repeat (5000000) @(posedge clk);
    $error("expand test timed out");
    $finish;
  end

endmodule
