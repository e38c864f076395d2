// =============================================================================
// tb_rebacking.sv : code table backing copy unit testbench
// =============================================================================

module tb_rebacking;

  `include "dnb_params.vh"

  localparam int INDEXES = 512;
  localparam int DATA_W = 33;
  localparam int CHECK_W = 7;
  localparam int WORD_W = DATA_W + CHECK_W;
  localparam int LIMIT_CYCLES = 128000;
  localparam int STEPS = 40000;
  localparam int WATCHDOG = 4 * STEPS + 8 * LIMIT_CYCLES;
  localparam int MAX_REPORT = 30;

  // Upset kinds
  localparam int NONE = 0;
  localparam int TABLE_ONE = 1;
  localparam int TABLE_TWO = 2;
  localparam int COPY_ONE = 3;
  localparam int COPY_TWO = 4;
  localparam int BOTH = 5;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  logic [15:0] kb_src_port_s0;
  logic [15:0] kb_dst_port_s0;
  logic kb_valid_s0;
  logic re_phase;
  logic re_phase_s1;
  logic [6:0] re_src_code0_s2_d;
  logic [6:0] re_src_code1_s2_d;
  logic [6:0] re_dst_code0_s2_d;
  logic [6:0] re_dst_code1_s2_d;
  logic [3:0] re_layer_err_s1;
  logic hu_re_req;
  logic hu_re_we;
  logic hu_re_copy;
  logic hu_re_active;
  logic hu_re_field;
  logic hu_re_layer;
  logic [5:0] hu_re_slot;
  logic [15:0] hu_re_lo;
  logic [15:0] hu_re_hi;
  logic hu_re_valid;
  logic re_hu_ack;
  logic [15:0] re_hu_lo;
  logic [15:0] re_hu_hi;
  logic re_hu_valid;
  logic re_hu_parity_err;
  logic hu_re_flip_req;
  logic re_hu_flip_done;
  logic re_hu_flip_ok;
  logic sc_scrub_en;
  logic re_err_valid;
  logic re_err_uncorrectable;
  logic [8:0] re_err_addr;
  logic [3:0] re_err_info;

  dnb_re_encoder u_re (
      .clk                 (clk),
      .rst_n               (rst_n),
      .kb_src_port_s0      (kb_src_port_s0),
      .kb_dst_port_s0      (kb_dst_port_s0),
      .kb_valid_s0         (kb_valid_s0),
      .re_phase            (re_phase),
      .re_phase_s1         (re_phase_s1),
      .re_src_code0_s2_d   (re_src_code0_s2_d),
      .re_src_code1_s2_d   (re_src_code1_s2_d),
      .re_dst_code0_s2_d   (re_dst_code0_s2_d),
      .re_dst_code1_s2_d   (re_dst_code1_s2_d),
      .re_layer_err_s1     (re_layer_err_s1),
      .hu_re_req           (hu_re_req),
      .hu_re_we            (hu_re_we),
      .hu_re_copy          (hu_re_copy),
      .hu_re_active        (hu_re_active),
      .hu_re_field         (hu_re_field),
      .hu_re_layer         (hu_re_layer),
      .hu_re_slot          (hu_re_slot),
      .hu_re_lo            (hu_re_lo),
      .hu_re_hi            (hu_re_hi),
      .hu_re_valid         (hu_re_valid),
      .re_hu_ack           (re_hu_ack),
      .re_hu_lo            (re_hu_lo),
      .re_hu_hi            (re_hu_hi),
      .re_hu_valid         (re_hu_valid),
      .re_hu_parity_err    (re_hu_parity_err),
      .hu_re_flip_req      (hu_re_flip_req),
      .re_hu_flip_done     (re_hu_flip_done),
      .re_hu_flip_ok       (re_hu_flip_ok),
      .sc_scrub_en         (sc_scrub_en),
      .re_err_valid        (re_err_valid),
      .re_err_uncorrectable(re_err_uncorrectable),
      .re_err_addr         (re_err_addr),
      .re_err_info         (re_err_info)
  );

  // ===========================================================================
  // Bench model
  // ===========================================================================

  // Entry {valid, hi, lo} of each index {bank, field, layer, slot}, and the
  // backing word with its SECDED check bits from the code definition
  logic [DATA_W-1:0] golden[INDEXES];
  int upset_kind[INDEXES];
  int upset_bit[INDEXES];
  int upset_cycle[INDEXES];
  int clean_cycle[INDEXES];
  bit event_seen[INDEXES];
  int cycle = 0;
  int checks = 0;
  int errors = 0;
  int count_kind[6];
  int repaired = 0;
  int max_repair = 0;
  int passes = 0;
  int pass_start = -1;
  int pass_max = 0;
  int pass_min = 0;
  int races = 0;
  int layer_clear_cycles = 0;

  task automatic fail(string what);
    errors++;
    if (errors <= MAX_REPORT) $error("tb_rebacking cycle %0d: %s", cycle, what);
  endtask

  function automatic logic [CHECK_W-1:0] ref_check(logic [DATA_W-1:0] data);
    int position = 2;
    int index = 0;
    logic [CHECK_W-2:0] hamming = '0;
    logic parity = 1'b0;
    while (index < DATA_W) begin
      position++;
      if ((position & (position - 1)) != 0) begin
        if (data[index]) begin
          hamming ^= position[CHECK_W-2:0];
          parity ^= 1'b1;
        end
        index++;
      end
    end
    return {parity ^ (^hamming), hamming};
  endfunction

  function automatic logic [WORD_W-1:0] copy_word(logic [DATA_W-1:0] data);
    return {ref_check(data), data};
  endfunction

  function automatic logic [DATA_W:0] table_entry(logic [DATA_W-1:0] data);
    return {^data, data};
  endfunction

  function automatic bit index_clean(int i);
    return u_re.re_code_table[i] === table_entry(golden[i]) &&
        u_re.u_backing.u_ram.mem[i] === copy_word(golden[i]);
  endfunction

  function automatic int make_index(bit bank, bit field, bit layer, int slot);
    return int'(bank) * 256 + int'(field) * 128 + int'(layer) * 64 + slot;
  endfunction

  always @(negedge clk) begin
    if (rst_n) cycle++;
  end

  // Random keys through the compare
  always @(negedge clk) begin
    kb_valid_s0    = $urandom_range(7) != 0;
    kb_src_port_s0 = 16'($urandom);
    kb_dst_port_s0 = 16'($urandom);
  end

  // ===========================================================================
  // Events, repairs and pass time
  // ===========================================================================
  function automatic logic [3:0] expected_info(int i);
    case (upset_kind[i])
      TABLE_ONE: return (upset_bit[i] < DATA_W) ? 4'b0011 : 4'b0001;
      TABLE_TWO: return 4'b0010;
      COPY_ONE:  return 4'b0100;
      COPY_TWO:  return 4'b1000;
      default:   return 4'b1001;
    endcase
  endfunction

  always @(posedge clk) begin
    if (rst_n && re_err_valid) begin
      automatic int i = int'(re_err_addr);
      checks++;
      if (upset_kind[i] == NONE) begin
        if (cycle - clean_cycle[i] > 8) fail($sformatf("event for clean index %0d", i));
      end else if (re_err_uncorrectable != (upset_kind[i] == BOTH) ||
                   re_err_info != expected_info(i)) begin
        fail($sformatf("event for index %0d: uncorrectable %b info %b, upset kind %0d", i,
                       re_err_uncorrectable, re_err_info, upset_kind[i]));
      end else begin
        event_seen[i] = 1'b1;
      end
    end
  end

  logic [8:0] last_index;
  always @(posedge clk) begin
    if (rst_n && u_re.re_bk_init_done) begin
      if (u_re.u_backing.bk_index == '0 && last_index == 9'h1ff) begin
        if (pass_start >= 0) begin
          automatic int length = cycle - pass_start;
          passes++;
          if (length > pass_max) pass_max = length;
          if (pass_min == 0 || length < pass_min) pass_min = length;
        end
        pass_start = cycle;
      end
      last_index = u_re.u_backing.bk_index;
    end
  end

  task automatic check_repairs(bit final_check);
    for (int i = 0; i < INDEXES; i++) begin
      if (upset_kind[i] != NONE && upset_kind[i] != BOTH) begin
        if (index_clean(i)) begin
          checks++;
          if (!event_seen[i]) fail($sformatf("index %0d repaired without an event", i));
          if (cycle - upset_cycle[i] > max_repair) max_repair = cycle - upset_cycle[i];
          upset_kind[i]  = NONE;
          clean_cycle[i] = cycle;
          repaired++;
        end else if (cycle - upset_cycle[i] > LIMIT_CYCLES || final_check) begin
          checks++;
          fail($sformatf("index %0d (upset kind %0d) not repaired after %0d cycles", i,
                         upset_kind[i], cycle - upset_cycle[i]));
          upset_kind[i] = NONE;
        end
      end
    end
  endtask

  bit repair_watch = 1'b0;
  initial begin
    forever begin
      repeat (16) @(negedge clk);
      if (repair_watch) check_repairs(1'b0);
    end
  end

  // ===========================================================================
  // Host access
  // ===========================================================================
  task automatic host_write(bit field, bit layer, int slot, logic [15:0] lo, logic [15:0] hi,
                            logic valid);
    int i;
    @(negedge clk);
    hu_re_req   = 1'b1;
    hu_re_we    = 1'b1;
    hu_re_field = field;
    hu_re_layer = layer;
    hu_re_slot  = 6'(slot);
    hu_re_lo    = lo;
    hu_re_hi    = hi;
    hu_re_valid = valid;
    do @(posedge clk); while (!re_hu_ack);
    i = make_index(!re_phase, field, layer, slot);
    golden[i]      = {valid, hi, lo};
    upset_kind[i]  = NONE;
    clean_cycle[i] = cycle;
    event_seen[i]  = 1'b0;
    @(negedge clk);
    hu_re_req = 1'b0;
    hu_re_we  = 1'b0;
  endtask

  task automatic host_read_check(bit active, bit field, bit layer, int slot);
    int i;
    @(negedge clk);
    hu_re_req    = 1'b1;
    hu_re_we     = 1'b0;
    hu_re_active = active;
    hu_re_field  = field;
    hu_re_layer  = layer;
    hu_re_slot   = 6'(slot);
    do @(posedge clk); while (!re_hu_ack);
    i = make_index(active ? re_phase : !re_phase, field, layer, slot);
    #1;
    checks++;
    if (upset_kind[i] == NONE &&
        ({re_hu_valid, re_hu_hi, re_hu_lo} !== golden[i] || re_hu_parity_err))
      fail($sformatf("read of index %0d: %h parity %b, expected %h", i,
                     {re_hu_valid, re_hu_hi, re_hu_lo}, re_hu_parity_err, golden[i]));
    @(negedge clk);
    hu_re_req    = 1'b0;
    hu_re_active = 1'b0;
  endtask

  // A read of the backing copy returns the corrected word, or flags a
  // double-bit error. A repair of the copy between the two samples of its
  // error count leaves the read unchecked.
  int copy_checks = 0;
  int copy_flags = 0;

  function automatic int copy_errors(int i);
    return $countones(u_re.u_backing.u_ram.mem[i] ^ copy_word(golden[i]));
  endfunction

  task automatic host_copy_check(bit active, bit field, bit layer, int slot);
    int i;
    int errors_before;
    @(negedge clk);
    i             = make_index(active ? re_phase : !re_phase, field, layer, slot);
    errors_before = copy_errors(i);
    hu_re_req     = 1'b1;
    hu_re_copy    = 1'b1;
    hu_re_we      = 1'b0;
    hu_re_active  = active;
    hu_re_field   = field;
    hu_re_layer   = layer;
    hu_re_slot    = 6'(slot);
    do @(posedge clk); while (!re_hu_ack);
    #1;
    if (copy_errors(i) == errors_before) begin
      checks++;
      copy_checks++;
      if (errors_before > 1) begin
        copy_flags++;
        if (!re_hu_parity_err) fail($sformatf("copy read of index %0d: double-bit error not flagged", i));
      end else if ({re_hu_valid, re_hu_hi, re_hu_lo} !== golden[i] || re_hu_parity_err) begin
        fail($sformatf("copy read of index %0d: %h flag %b, expected %h", i,
                       {re_hu_valid, re_hu_hi, re_hu_lo}, re_hu_parity_err, golden[i]));
      end
    end
    @(negedge clk);
    hu_re_req    = 1'b0;
    hu_re_copy   = 1'b0;
    hu_re_active = 1'b0;
  endtask

  task automatic flip(output bit ok);
    @(negedge clk);
    hu_re_flip_req = 1'b1;
    do @(posedge clk); while (!re_hu_flip_done);
    ok = re_hu_flip_ok;
    @(negedge clk);
    hu_re_flip_req = 1'b0;
  endtask

  // Ascending, disjoint ranges in every layer of the idle bank
  task automatic load_idle_layers();
    for (int t = 0; t < 4; t++) begin
      int lo = 0;
      for (int slot = 0; slot < 64; slot++) begin
        if (slot < 40) begin
          int width = $urandom_range(1, 1000);
          host_write(t / 2, t % 2, slot, 16'(lo), 16'(lo + width - 1), 1'b1);
          lo = lo + width + $urandom_range(0, 300);
        end else begin
          host_write(t / 2, t % 2, slot, 16'($urandom), 16'($urandom), 1'b0);
        end
      end
    end
  endtask

  // ===========================================================================
  // Upsets
  // ===========================================================================
  function automatic int clean_index();
    int i;
    do i = $urandom_range(INDEXES - 1); while (upset_kind[i] != NONE);
    return i;
  endfunction

  task automatic upset(int i, int kind);
    int bit_a;
    int bit_b;
    case (kind)
      TABLE_ONE: begin
        bit_a = $urandom_range(DATA_W);
        u_re.re_code_table[i][bit_a] = ~u_re.re_code_table[i][bit_a];
      end
      TABLE_TWO: begin
        bit_a = $urandom_range(DATA_W - 1);
        do bit_b = $urandom_range(DATA_W - 1); while (bit_b == bit_a);
        u_re.re_code_table[i][bit_a] = ~u_re.re_code_table[i][bit_a];
        u_re.re_code_table[i][bit_b] = ~u_re.re_code_table[i][bit_b];
      end
      COPY_ONE: begin
        bit_a = $urandom_range(WORD_W - 1);
        u_re.u_backing.u_ram.mem[i][bit_a] = ~u_re.u_backing.u_ram.mem[i][bit_a];
      end
      COPY_TWO: begin
        bit_a = $urandom_range(WORD_W - 1);
        do bit_b = $urandom_range(WORD_W - 1); while (bit_b == bit_a);
        u_re.u_backing.u_ram.mem[i][bit_a] = ~u_re.u_backing.u_ram.mem[i][bit_a];
        u_re.u_backing.u_ram.mem[i][bit_b] = ~u_re.u_backing.u_ram.mem[i][bit_b];
      end
      default: begin
        bit_a = DATA_W;
        u_re.re_code_table[i][bit_a] = ~u_re.re_code_table[i][bit_a];
        bit_b = $urandom_range(WORD_W - 1);
        u_re.u_backing.u_ram.mem[i][bit_b] = ~u_re.u_backing.u_ram.mem[i][bit_b];
        bit_b = (bit_b + 1) % WORD_W;
        u_re.u_backing.u_ram.mem[i][bit_b] = ~u_re.u_backing.u_ram.mem[i][bit_b];
      end
    endcase
    upset_kind[i]  = kind;
    upset_bit[i]   = bit_a;
    upset_cycle[i] = cycle;
    event_seen[i]  = 1'b0;
    count_kind[kind]++;
  endtask

  // A host write lands on an index that the compare has just read, with an
  // upset waiting in its table entry. The repair must be dropped.
  task automatic race();
    bit field = 1'($urandom);
    bit layer = 1'($urandom);
    int slot = $urandom_range(63);
    int i = make_index(!re_phase, field, layer, slot);
    logic [15:0] lo = 16'($urandom);
    logic [15:0] hi = 16'($urandom);
    upset(i, TABLE_TWO);
    count_kind[TABLE_TWO]--;
    wait (u_re.u_backing.copy_read && u_re.u_backing.bk_index == 9'(i));
    @(posedge clk);
    host_write(field, layer, slot, lo, hi, 1'b1);
    repeat (32) @(negedge clk);
    checks++;
    if (!index_clean(i))
      fail($sformatf("race on index %0d: table %h copy %h, expected the host's %h", i,
                     u_re.re_code_table[i], u_re.u_backing.u_ram.mem[i], golden[i]));
    races++;
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================
  initial begin
    bit ok;
    hu_re_req      = 1'b0;
    hu_re_we       = 1'b0;
    hu_re_copy     = 1'b0;
    hu_re_active   = 1'b0;
    hu_re_field    = 1'b0;
    hu_re_layer    = 1'b0;
    hu_re_slot     = '0;
    hu_re_lo       = '0;
    hu_re_hi       = '0;
    hu_re_valid    = 1'b0;
    hu_re_flip_req = 1'b0;
    sc_scrub_en    = 1'b1;
    for (int i = 0; i < INDEXES; i++) begin
      golden[i]      = '0;
      upset_kind[i]  = NONE;
      clean_cycle[i] = -100;
      event_seen[i]  = 1'b0;
    end
    for (int k = 0; k < 6; k++) count_kind[k] = 0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // The copy's own sweep matches the reset tables
    wait (u_re.re_bk_init_done === 1'b1);
    for (int i = 0; i < INDEXES; i++) begin
      checks++;
      if (!index_clean(i)) fail($sformatf("index %0d differs after reset", i));
    end
    repair_watch = 1'b1;

    // Well-formed layers made active, random entries in the idle bank
    load_idle_layers();
    flip(ok);
    checks++;
    if (!ok) fail("flip onto well-formed layers refused");
    for (int i = 0; i < 64; i++)
      host_write(1'($urandom), 1'($urandom), $urandom_range(63), 16'($urandom), 16'($urandom),
                 1'($urandom));

    // Upsets of every kind but the uncorrectable one, with host traffic
    for (int s = 0; s < STEPS; s += 50) begin
      automatic int pick = $urandom_range(99);
      if (pick < 8) upset(clean_index(), TABLE_ONE);
      else if (pick < 12) upset(clean_index(), TABLE_TWO);
      else if (pick < 18) upset(clean_index(), COPY_ONE);
      else if (pick < 21) upset(clean_index(), COPY_TWO);
      else if (pick < 30) begin
        automatic int i = make_index(!re_phase, 1'($urandom), 1'($urandom), $urandom_range(63));
        if (upset_kind[i] == NONE)
          host_write(i[7], i[6], i % 64, 16'($urandom), 16'($urandom), 1'($urandom));
      end else if (pick < 40) begin
        host_read_check(1'($urandom), 1'($urandom), 1'($urandom), $urandom_range(63));
      end else if (pick < 50) begin
        host_copy_check(1'($urandom), 1'($urandom), 1'($urandom), $urandom_range(63));
      end
      repeat (50) @(negedge clk);
    end

    // An active-bank upset flags its layer until the entry is rewritten
    repeat (LIMIT_CYCLES / 16) @(negedge clk);
    for (int n = 0; n < 4; n++) begin
      automatic int t = n;
      automatic int i = make_index(re_phase, t / 2, t % 2, $urandom_range(63));
      automatic int start;
      upset(i, TABLE_ONE);
      repeat (2) @(negedge clk);
      checks++;
      if (!re_layer_err_s1[t]) fail($sformatf("layer %0d not flagged after its upset", t));
      start = cycle;
      while (!index_clean(i) && cycle - start < LIMIT_CYCLES) @(negedge clk);
      repeat (2) @(negedge clk);
      checks++;
      if (re_layer_err_s1[t]) fail($sformatf("layer %0d still flagged after the rewrite", t));
      if (cycle - start > layer_clear_cycles) layer_clear_cycles = cycle - start;
    end

    // An entry bad in both copies is reported uncorrectable and left alone
    begin
      automatic int i = make_index(!re_phase, 1'($urandom), 1'($urandom), $urandom_range(63));
      upset(i, BOTH);
      repeat (2 * INDEXES * DNB_FRAME) @(negedge clk);
      checks++;
      if (!event_seen[i]) fail("uncorrectable index never reported");
      if (index_clean(i) || u_re.re_code_table[i] === table_entry(golden[i]))
        fail("uncorrectable index changed");
      begin
        automatic int flags_before = copy_flags;
        host_copy_check(i[8] == re_phase, i[7], i[6], i % 64);
        if (copy_flags == flags_before) fail("copy read of the uncorrectable index not flagged");
      end
      host_write(i[7], i[6], i % 64, 16'h1234, 16'h5678, 1'b1);
      checks++;
      if (!index_clean(i)) fail("host rewrite did not clear the uncorrectable index");
    end

    // Copy reads right after an upset of the table entry or of the copy
    for (int n = 0; n < 8; n++) begin
      automatic int i = clean_index();
      upset(i, (n % 2) ? COPY_ONE : TABLE_ONE);
      host_copy_check(i[8] == re_phase, i[7], i[6], i % 64);
    end

    // Races of a host write with a repair
    for (int n = 0; n < 3; n++) race();

    // Everything repaired and both copies equal
    repeat (2 * INDEXES * DNB_FRAME) @(negedge clk);
    check_repairs(1'b1);
    for (int i = 0; i < INDEXES; i++) begin
      checks++;
      if (!index_clean(i)) fail($sformatf("index %0d left wrong", i));
    end

    $display("tb_rebacking: upsets table single %0d, table double %0d, copy single %0d, copy double %0d, both %0d",
             count_kind[TABLE_ONE], count_kind[TABLE_TWO], count_kind[COPY_ONE],
             count_kind[COPY_TWO], count_kind[BOTH]);
    $display("tb_rebacking: %0d repaired within %0d cycles, pass %0d to %0d cycles over %0d passes",
             repaired, max_repair, pass_min, pass_max, passes);
    $display("tb_rebacking: active layer flag cleared within %0d cycles, %0d races", layer_clear_cycles,
             races);
    $display("tb_rebacking: %0d copy reads checked, %0d of them flagged", copy_checks, copy_flags);
    $display("tb_rebacking: %0d checks, %0d errors", checks, errors);
    checks++;
    if (passes < 2 || pass_max > LIMIT_CYCLES) fail("pass time above the limit or not measured");
    if (races != 3 || repaired == 0) fail("a case was not exercised");
    if (errors != 0) $fatal(1, "tb_rebacking: %0d mismatches against the bench model", errors);
    $finish;
  end

  initial begin
    wait (cycle > WATCHDOG);
    $fatal(1, "tb_rebacking: watchdog at cycle %0d", cycle);
  end

endmodule
