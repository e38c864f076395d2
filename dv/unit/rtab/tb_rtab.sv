// =============================================================================
// tb_rtab.sv : rule table SRAM, SECDED and scrub self-check
// =============================================================================

module tb_rtab;

  localparam int WORDS = 1024;
  localparam int AW = 10;
  localparam int DATA_W = 120;
  localparam int CHECK_W = 8;
  localparam int WORD_W = DATA_W + CHECK_W;

  // Stated scrub figures: two cycles a word and one more for a repair when the
  // ports are idle, at most 32 cycles a word with both ports busy in every
  // cycle. The idle limit allows for the eight upsets of that phase.
  localparam int IDLE_UPSETS = 8;
  localparam int IDLE_PASS = 2 * WORDS + IDLE_UPSETS + 3;
  localparam int BUSY_PASS = 32 * WORDS;

  logic              clk;
  logic              rst_n;
  logic              ue_rt_req;
  logic              ue_rt_we;
  logic [    AW-1:0] ue_rt_addr;
  logic [DATA_W-1:0] ue_rt_wdata;
  logic              rt_ue_ack;
  logic              rt_ue_rvalid;
  logic [DATA_W-1:0] rt_ue_rdata;
  logic              rt_ue_corrected;
  logic              rt_ue_uncorrectable;
  logic              sc_rt_req;
  logic [    AW-1:0] sc_rt_addr;
  logic              rt_sc_ack;
  logic              rt_sc_rvalid;
  logic [DATA_W-1:0] rt_sc_rdata;
  logic              rt_sc_uncorrectable;
  logic              rt_init_done;
  logic              rt_err_valid;
  logic              rt_err_uncorrectable;
  logic [    AW-1:0] rt_err_addr;

  dnb_ue_rtab u_dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .ue_rt_req           (ue_rt_req),
      .ue_rt_we            (ue_rt_we),
      .ue_rt_addr          (ue_rt_addr),
      .ue_rt_wdata         (ue_rt_wdata),
      .rt_ue_ack           (rt_ue_ack),
      .rt_ue_rvalid        (rt_ue_rvalid),
      .rt_ue_rdata         (rt_ue_rdata),
      .rt_ue_corrected     (rt_ue_corrected),
      .rt_ue_uncorrectable (rt_ue_uncorrectable),
      .sc_rt_req           (sc_rt_req),
      .sc_rt_addr          (sc_rt_addr),
      .rt_sc_ack           (rt_sc_ack),
      .rt_sc_rvalid        (rt_sc_rvalid),
      .rt_sc_rdata         (rt_sc_rdata),
      .rt_sc_uncorrectable (rt_sc_uncorrectable),
      .rt_init_done        (rt_init_done),
      .rt_err_valid        (rt_err_valid),
      .rt_err_uncorrectable(rt_err_uncorrectable),
      .rt_err_addr         (rt_err_addr)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // ===========================================================================
  // Reference code and bench model
  // ===========================================================================
  // Check bits from the code definition: Hamming positions that skip the
  // powers of two, then overall parity over data and Hamming bits
  function automatic logic [CHECK_W-1:0] ref_check(input logic [DATA_W-1:0] data);
    int position;
    int index;
    logic [CHECK_W-2:0] hamming;
    hamming  = '0;
    index    = 0;
    position = 1;
    while (index < DATA_W) begin
      position++;
      if ((position & (position - 1)) != 0) begin
        if (data[index]) hamming ^= position[CHECK_W-2:0];
        index++;
      end
    end
    return {^data ^ ^hamming, hamming};
  endfunction

  function automatic logic [WORD_W-1:0] code_word(input logic [DATA_W-1:0] data);
    return {ref_check(data), data};
  endfunction

  function automatic logic [DATA_W-1:0] random_data();
    return {$urandom, $urandom, $urandom, $urandom};
  endfunction

  logic [DATA_W-1:0] model   [WORDS];
  bit                reported[WORDS];

  function automatic int distance(input int addr);
    return $countones(u_dut.u_ram.mem[addr] ^ code_word(model[addr]));
  endfunction

  int errors;
  int checks;
  int cycle;

  // Scrub passes that start and end with both ports busy in every cycle
  int busy_start = -1;
  int busy_passes = 0;
  int busy_pass_max = 0;
  int pass_start = -1;
  logic [AW-1:0] last_bg_addr;
  bit saturated;

  task automatic fail(input string what);
    errors++;
    if (errors <= 30) $error("cycle %0d: %s", cycle, what);
  endtask

  // ===========================================================================
  // Upsets
  // ===========================================================================
  typedef struct {
    int addr;
    int cycle;
  } upset_t;

  upset_t single_upsets[$];
  int     repaired;
  int     worst_repair;
  int     upset_limit;

  // Upsets are planned and applied at the next falling edge, before that
  // cycle's access is recorded
  typedef struct {
    int addr;
    int bits;
  } plan_t;

  plan_t upset_plan[$];

  task automatic plan_upset(input int addr, input int bits);
    upset_plan.push_back('{addr, bits});
  endtask

  task automatic upset(input int addr, input int bits);
    int first;
    int second;
    first = $urandom_range(WORD_W - 1);
    second = (first + 1 + $urandom_range(WORD_W - 2)) % WORD_W;
    u_dut.u_ram.mem[addr][first] = ~u_dut.u_ram.mem[addr][first];
    if (bits == 2) u_dut.u_ram.mem[addr][second] = ~u_dut.u_ram.mem[addr][second];
    if (bits == 1) single_upsets.push_back('{addr, cycle});
  endtask

  // ===========================================================================
  // Port drivers
  // ===========================================================================
  // Inputs change at the falling edge, acks are sampled just after it.
  int ue_busy_percent;
  int sc_busy_percent;
  int ue_lo_addr;
  int ue_hi_addr;
  int sc_lo_addr;
  int sc_hi_addr;
  bit drivers_on;
  int engine_reads;
  int engine_writes;
  int race_decode;
  int race_pending;
  int scrubber_reads;

  typedef struct {
    int due;
    int addr;
    logic [DATA_W-1:0] data;
    int flips;
  } read_t;

  read_t ue_reads[$];
  read_t sc_reads[$];

  // RAM port reads awaiting their decode, and expected error events
  typedef struct {
    int decode;
    int addr;
    int flips;
  } probe_t;

  typedef struct {
    int due;
    int addr;
    bit uncorrectable;
  } event_t;

  probe_t probes      [$];
  event_t events      [$];
  int     event_count;

  bit     ue_taken;
  bit     sc_taken;

  task automatic drive_ports();
    if (!drivers_on) return;
    if (!ue_rt_req && $urandom_range(99) < ue_busy_percent) begin
      ue_rt_req   = 1'b1;
      ue_rt_we    = $urandom_range(1);
      ue_rt_addr  = AW'($urandom_range(ue_hi_addr, ue_lo_addr));
      ue_rt_wdata = random_data();
    end
    if (!sc_rt_req && $urandom_range(99) < sc_busy_percent) begin
      sc_rt_req  = 1'b1;
      sc_rt_addr = AW'($urandom_range(sc_hi_addr, sc_lo_addr));
    end
  endtask

  // Everything seen in one cycle, between its falling edge and its rising edge
  task automatic observe();
    event_t expect_event;
    int     write_addr;
    bit     write_seen;

    // Result ports
    if (ue_reads.size() != 0 && ue_reads[0].due == cycle) begin
      read_t read;
      read = ue_reads.pop_front();
      checks++;
      if (!rt_ue_rvalid) fail("engine read data missing");
      else if (read.flips >= 2 && !rt_ue_uncorrectable) fail("engine double error not flagged");
      else if (read.flips < 2 && (rt_ue_rdata !== read.data || rt_ue_uncorrectable ||
                                 rt_ue_corrected !== (read.flips == 1))) begin
        errors++;
        $error("engine read %0d: data %h corrected %b, expected %h after %0d upsets", read.addr,
               rt_ue_rdata, rt_ue_corrected, read.data, read.flips);
      end
    end else if (rt_ue_rvalid) begin
      fail("engine read data without a read");
    end
    if (sc_reads.size() != 0 && sc_reads[0].due == cycle) begin
      read_t read;
      read = sc_reads.pop_front();
      checks++;
      if (!rt_sc_rvalid) fail("scrubber read data missing");
      else if (read.flips >= 2 && !rt_sc_uncorrectable) fail("scrubber double error not flagged");
      else if (read.flips < 2 && (rt_sc_rdata !== read.data || rt_sc_uncorrectable)) begin
        errors++;
        $error("scrubber read %0d: data %h, expected %h", read.addr, rt_sc_rdata, read.data);
      end
    end else if (rt_sc_rvalid) begin
      fail("scrubber read data without a read");
    end

    // Error events
    if (events.size() != 0 && events[0].due == cycle) begin
      expect_event = events.pop_front();
      checks++;
      if (!rt_err_valid || rt_err_addr != expect_event.addr ||
          rt_err_uncorrectable != expect_event.uncorrectable) begin
        errors++;
        $error("error event %b addr %0d unc %b, expected addr %0d unc %b", rt_err_valid,
               rt_err_addr, rt_err_uncorrectable, expect_event.addr, expect_event.uncorrectable);
      end
    end else if (rt_err_valid) begin
      errors++;
      $error("error event at %0d without a detection", rt_err_addr);
    end

    // This cycle's RAM write, which clears a report after this cycle's decode
    write_seen = u_dut.access && u_dut.write && rt_init_done;
    write_addr = u_dut.address;

    // Decode of last cycle's read
    if (probes.size() != 0 && probes[0].decode == cycle) begin
      probe_t probe;
      probe = probes.pop_front();
      if (probe.flips == 1 || (probe.flips >= 2 && !reported[probe.addr])) begin
        events.push_back('{cycle + 1, probe.addr, probe.flips >= 2});
        event_count++;
      end
      if (probe.flips >= 2 && !(write_seen && write_addr == probe.addr)) begin
        reported[probe.addr] = 1'b1;
      end
    end
    if (write_seen) reported[write_addr] = 1'b0;

    // This cycle's RAM read
    if (u_dut.access && !u_dut.write) begin
      probes.push_back('{cycle + 1, u_dut.address, distance(u_dut.address)});
    end

    // Accepted requests
    ue_taken = ue_rt_req && rt_ue_ack;
    sc_taken = sc_rt_req && rt_sc_ack;
    if (ue_rt_req && rt_ue_ack) begin
      if (ue_rt_we) begin
        model[ue_rt_addr] = ue_rt_wdata;
        engine_writes++;
      end else begin
        ue_reads.push_back('{cycle + 2, ue_rt_addr, model[ue_rt_addr], distance(ue_rt_addr)});
        engine_reads++;
      end
    end
    if (sc_rt_req && rt_sc_ack) begin
      sc_reads.push_back('{cycle + 2, sc_rt_addr, model[sc_rt_addr], distance(sc_rt_addr)});
      scrubber_reads++;
    end
  endtask

  // Single upsets must be gone, or the word rewritten, within the limit
  task automatic check_upsets();
    for (int index = single_upsets.size() - 1; index >= 0; index--) begin
      int addr;
      addr = single_upsets[index].addr;
      if (distance(addr) == 0) begin
        repaired++;
        if (cycle - single_upsets[index].cycle > worst_repair) begin
          worst_repair = cycle - single_upsets[index].cycle;
        end
        single_upsets.delete(index);
      end else if (cycle - single_upsets[index].cycle > upset_limit) begin
        errors++;
        $error("single upset of word %0d not corrected in %0d cycles", addr, upset_limit);
        single_upsets.delete(index);
      end
    end
  endtask

  // An engine write given here is driven in this cycle
  task automatic step_write(input bit engine_write, input int addr, input logic [DATA_W-1:0] data);
    @(negedge clk);
    cycle++;
    if (ue_taken) ue_rt_req = 1'b0;
    if (sc_taken) sc_rt_req = 1'b0;
    ue_taken = 1'b0;
    sc_taken = 1'b0;
    while (upset_plan.size() != 0) begin
      plan_t plan;
      plan = upset_plan.pop_front();
      if (distance(plan.addr) == 0) upset(plan.addr, plan.bits);
    end
    if (engine_write) begin
      ue_rt_req   = 1'b1;
      ue_rt_we    = 1'b1;
      ue_rt_addr  = AW'(addr);
      ue_rt_wdata = data;
    end
    drive_ports();
    #1;
    if (engine_write && rt_ue_ack) begin
      if (u_dut.read_s1 && u_dut.addr_s1 == addr) race_decode++;
      if (u_dut.wb_pending && u_dut.wb_addr == addr) race_pending++;
    end
    observe();
    check_upsets();
  endtask

  task automatic step();
    step_write(1'b0, 0, '0);
    if (u_dut.bg_addr == '0 && last_bg_addr == AW'(WORDS - 1)) begin
      if (saturated && pass_start >= busy_start && busy_start >= 0 && pass_start >= 0) begin
        busy_passes++;
        if (cycle - pass_start > busy_pass_max) busy_pass_max = cycle - pass_start;
      end
      pass_start = cycle;
    end
    last_bg_addr = u_dut.bg_addr;
  endtask

  task automatic run(input int cycles);
    repeat (cycles) step();
  endtask

  task automatic drain();
    drivers_on = 1'b0;
    while (ue_rt_req || sc_rt_req) step();
    run(4);
  endtask

  // ===========================================================================
  // Reset and sweep
  // ===========================================================================
  task automatic reset_block(input bit hold_requests);
    rst_n = 1'b0;
    #3;
    ue_reads.delete();
    sc_reads.delete();
    ue_taken = 1'b0;
    sc_taken = 1'b0;
    probes.delete();
    events.delete();
    single_upsets.delete();
    foreach (model[addr]) begin
      model[addr]    = '0;
      reported[addr] = 1'b0;
    end
    if (hold_requests) begin
      ue_rt_req  = 1'b1;
      ue_rt_we   = 1'b0;
      ue_rt_addr = AW'($urandom);
      sc_rt_req  = 1'b1;
      sc_rt_addr = AW'($urandom);
    end
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
  endtask

  task automatic check_sweep();
    int sweep_cycles;
    sweep_cycles = 0;
    while (!rt_init_done) begin
      @(negedge clk);
      #1;
      cycle++;
      sweep_cycles++;
      if (!rt_init_done && (rt_ue_ack || rt_sc_ack)) fail("ack during the sweep");
      if (sweep_cycles > WORDS + 2) begin
        fail("sweep did not end");
        break;
      end
    end
    checks++;
    if (sweep_cycles != WORDS) begin
      errors++;
      $error("sweep took %0d cycles, expected %0d", sweep_cycles, WORDS);
    end
    for (int addr = 0; addr < WORDS; addr++) begin
      if (u_dut.u_ram.mem[addr] !== code_word('0)) begin
        errors++;
        $error("word %0d is %h after the sweep", addr, u_dut.u_ram.mem[addr]);
      end
    end
  endtask

  // ===========================================================================
  // Race of a repair with an engine write
  // ===========================================================================
  task automatic race(input bit in_decode);
    int                addr;
    logic [DATA_W-1:0] data;
    int                guard;
    drain();
    addr = $urandom_range(WORDS - 1);
    plan_upset(addr, 1);
    step();

    // Wait until the background read of the word is issued at the end of
    // this cycle, then write in its decode cycle or while its repair waits
    guard = 0;
    while (!(u_dut.bg_go && !u_dut.wb_pending && !u_dut.write && u_dut.address == addr)) begin
      step();
      if (++guard > 3 * IDLE_PASS) begin
        fail("background never read the upset word");
        return;
      end
    end
    if (!in_decode) step();
    data = random_data();
    step_write(1'b1, addr, data);
    while (ue_rt_req) step();
    run(40);
    checks++;
    if (u_dut.u_ram.mem[addr] !== code_word(data)) begin
      errors++;
      $error("word %0d lost the engine write to a scrub write-back", addr);
    end
    single_upsets.delete();
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================
  initial begin
    int addr;
    errors          = 0;
    checks          = 0;
    cycle           = 0;
    repaired        = 0;
    worst_repair    = 0;
    event_count     = 0;
    engine_reads    = 0;
    engine_writes   = 0;
    scrubber_reads  = 0;
    race_decode     = 0;
    race_pending    = 0;
    drivers_on      = 1'b0;
    ue_rt_req       = 1'b0;
    ue_rt_we        = 1'b0;
    ue_rt_addr      = '0;
    ue_rt_wdata     = '0;
    sc_rt_req       = 1'b0;
    sc_rt_addr      = '0;
    ue_taken        = 1'b0;
    sc_taken        = 1'b0;
    ue_busy_percent = 50;
    sc_busy_percent = 30;
    ue_lo_addr      = 0;
    ue_hi_addr      = WORDS - 1;
    sc_lo_addr      = 0;
    sc_hi_addr      = WORDS - 1;
    upset_limit     = BUSY_PASS;

    // Power-on with random RAM contents
    foreach (u_dut.u_ram.mem[index]) u_dut.u_ram.mem[index] = {random_data(), 8'($urandom)};
    reset_block(1'b0);
    check_sweep();

    // Random traffic on a small address set, with upsets
    ue_hi_addr = 63;
    sc_hi_addr = 63;
    drivers_on = 1'b1;
    for (int round = 0; round < 20000; round++) begin
      step();
      if ($urandom_range(49) == 0) begin
        plan_upset($urandom_range(63), ($urandom_range(3) == 0) ? 2 : 1);
      end
    end
    drain();

    // Uncorrectable words stay reported once until written
    for (addr = 0; addr < 64; addr++) begin
      if (distance(addr) >= 2) begin
        step_write(1'b1, addr, random_data());
        while (ue_rt_req) step();
      end
    end
    run(4);

    // Scrub pass with both ports busy in every cycle on other words
    ue_busy_percent = 100;
    sc_busy_percent = 100;
    ue_lo_addr      = 0;
    ue_hi_addr      = WORDS / 2 - 1;
    sc_lo_addr      = 0;
    sc_hi_addr      = WORDS / 2 - 1;
    drivers_on      = 1'b1;
    saturated       = 1'b1;
    busy_start      = cycle;
    for (int round = 0; round < 16; round++) begin
      plan_upset(WORDS / 2 + $urandom_range(WORDS / 2 - 1), 1);
      run($urandom_range(BUSY_PASS / 8));
    end
    while (single_upsets.size() != 0 || (busy_passes < 2 && cycle - busy_start < 4 * BUSY_PASS))
      step();
    saturated = 1'b0;
    drain();
    $display("busy scrub: %0d repairs, slowest %0d cycles, limit %0d", repaired, worst_repair,
             BUSY_PASS);
    $display("busy scrub: pass %0d cycles (%0.3f ms at 64 MHz) over %0d passes, limit %0d",
             busy_pass_max, busy_pass_max / 64000.0, busy_passes, BUSY_PASS);
    checks++;
    if (busy_passes < 2 || busy_pass_max > BUSY_PASS)
      fail($sformatf("%0d busy passes, longest %0d cycles, limit %0d", busy_passes, busy_pass_max,
                     BUSY_PASS));

    // Scrub pass with idle ports
    upset_limit  = IDLE_PASS;
    repaired     = 0;
    worst_repair = 0;
    for (int round = 0; round < IDLE_UPSETS; round++) begin
      plan_upset($urandom_range(WORDS - 1), 1);
      run($urandom_range(IDLE_PASS));
    end
    while (single_upsets.size() != 0) step();
    $display("idle scrub: %0d repairs, slowest %0d cycles, limit %0d", repaired, worst_repair,
             IDLE_PASS);

    // A write between the scrub read and its write-back wins
    upset_limit = BUSY_PASS;
    repeat (10) race(1'b1);
    repeat (10) race(1'b0);
    checks++;
    if (race_decode < 5 || race_pending < 5) begin
      errors++;
      $error("race cases hit %0d in the decode cycle and %0d while pending", race_decode,
             race_pending);
    end

    // Reset in mid traffic, requests held through it and waiting at its end
    ue_busy_percent = 60;
    sc_busy_percent = 60;
    ue_hi_addr      = WORDS - 1;
    sc_hi_addr      = WORDS - 1;
    drivers_on      = 1'b1;
    run(500);
    @(negedge clk);
    reset_block(1'b1);
    drivers_on = 1'b0;
    check_sweep();
    #1;
    checks++;
    if (!rt_ue_ack || rt_sc_ack)
      fail("held requests not served in the first cycle after the sweep");
    observe();
    drivers_on = 1'b1;
    run(3000);
    drain();

    // Every word holds its last written data with good check bits
    for (addr = 0; addr < WORDS; addr++) begin
      checks++;
      if (u_dut.u_ram.mem[addr] !== code_word(model[addr])) begin
        errors++;
        $error("word %0d is %h, expected %h", addr, u_dut.u_ram.mem[addr], code_word(model[addr]));
      end
    end

    $display("rtab: %0d engine reads, %0d engine writes, %0d scrubber reads, %0d error events",
             engine_reads, engine_writes, scrubber_reads, event_count);
    $display("rtab: races %0d in the decode cycle, %0d while pending", race_decode, race_pending);
    $display("rtab: %0d checks, %0d errors", checks, errors);
    if (errors != 0 || checks < 1000 || event_count == 0) begin
      $error("rtab test FAILED");
    end else begin
      $display("rtab test PASSED");
    end
    $finish;
  end

  initial begin
    #20000000;
    $error("rtab test timed out");
    $finish;
  end

endmodule
