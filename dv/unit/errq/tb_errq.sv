// =============================================================================
// tb_errq.sv : error queue unit testbench
// =============================================================================

module tb_errq;

  `include "dnb_params.vh"
  `include "dnb_regs.vh"

  localparam int PORTS = 6;
  localparam int FILTER_ENTRIES = 4;
  localparam int EPOCH_W = 10;
  localparam int DEPTH = DNB_ERRQ_DEPTH;
  localparam int STEPS = 60000;
  localparam int FLOOD_STEPS = 12000;
  localparam int WATCHDOG = 2 * (STEPS + FLOOD_STEPS) + 5000;
  localparam int MAX_REPORT = 30;

  // ===========================================================================
  // Clock, reset and DUT
  // ===========================================================================
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  logic        hu_rb_errq_valid;
  logic        hu_rb_write;
  logic [11:0] hu_rb_addr;
  logic [31:0] hu_rb_wdata;
  logic [ 3:0] hu_rb_strb;
  logic        sc_hu_rb_ready;
  logic [31:0] sc_hu_rb_rdata;
  logic        sc_hu_rb_err;
  logic        sc_err_valid;
  logic [ 3:0] sc_err_source;
  logic [ 1:0] sc_err_kind;
  logic [15:0] sc_err_location;
  logic [15:0] sc_err_info;
  logic        rt_err_valid;
  logic        rt_err_uncorrectable;
  logic [ 9:0] rt_err_addr;
  logic        hc_err_valid;
  logic        hc_err_uncorrectable;
  logic [ 9:0] hc_err_addr;
  logic        as_err_valid;
  logic        as_err_uncorrectable;
  logic [10:0] as_err_addr;
  logic        as_err_scrub;
  logic        ss_err_valid;
  logic        ss_err_uncorrectable;
  logic [ 9:0] ss_err_addr;
  logic [ 6:0] ss_err_lanes;
  logic        re_err_valid;
  logic        re_err_uncorrectable;
  logic [ 8:0] re_err_addr;
  logic [ 3:0] re_err_info;
  logic        sc_evt_uncorrectable;
  logic        sc_evt_overflow;

  dnb_sc_errq #(
      .FILTER_ENTRIES(FILTER_ENTRIES),
      .EPOCH_W       (EPOCH_W)
  ) u_dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .hu_rb_errq_valid    (hu_rb_errq_valid),
      .hu_rb_write         (hu_rb_write),
      .hu_rb_addr          (hu_rb_addr),
      .hu_rb_wdata         (hu_rb_wdata),
      .hu_rb_strb          (hu_rb_strb),
      .sc_hu_rb_ready      (sc_hu_rb_ready),
      .sc_hu_rb_rdata      (sc_hu_rb_rdata),
      .sc_hu_rb_err        (sc_hu_rb_err),
      .sc_err_valid        (sc_err_valid),
      .sc_err_source       (sc_err_source),
      .sc_err_kind         (sc_err_kind),
      .sc_err_location     (sc_err_location),
      .sc_err_info         (sc_err_info),
      .rt_err_valid        (rt_err_valid),
      .rt_err_uncorrectable(rt_err_uncorrectable),
      .rt_err_addr         (rt_err_addr),
      .hc_err_valid        (hc_err_valid),
      .hc_err_uncorrectable(hc_err_uncorrectable),
      .hc_err_addr         (hc_err_addr),
      .as_err_valid        (as_err_valid),
      .as_err_uncorrectable(as_err_uncorrectable),
      .as_err_addr         (as_err_addr),
      .as_err_scrub        (as_err_scrub),
      .ss_err_valid        (ss_err_valid),
      .ss_err_uncorrectable(ss_err_uncorrectable),
      .ss_err_addr         (ss_err_addr),
      .ss_err_lanes        (ss_err_lanes),
      .re_err_valid        (re_err_valid),
      .re_err_uncorrectable(re_err_uncorrectable),
      .re_err_addr         (re_err_addr),
      .re_err_info         (re_err_info),
      .sc_evt_uncorrectable(sc_evt_uncorrectable),
      .sc_evt_overflow     (sc_evt_overflow)
  );

  // ===========================================================================
  // Reference model of the error queue, from the interface specification
  // ===========================================================================
  typedef struct packed {
    logic [3:0]  source;
    logic [1:0]  kind;
    logic [15:0] location;
    logic [15:0] info;
    logic [15:0] stamp;
  } record_t;

  typedef struct {
    bit      valid;
    record_t rec;
  } event_t;

  bit         filter_valid[PORTS][FILTER_ENTRIES];
  logic [21:0] filter_key[PORTS][FILTER_ENTRIES];
  int         filter_ptr[PORTS];
  bit         hold_valid[PORTS];
  record_t    hold_rec[PORTS];
  int         arb_last;
  record_t    queue[$];
  bit         overflow;
  int         dropped;
  bit         exp_evt_overflow;
  bit         exp_evt_uncorrectable;
  longint     clock_count;

  int checks = 0;
  int errors = 0;
  int cycle = 0;
  int logged = 0;
  int repeats = 0;
  int drops = 0;
  int popped = 0;

  task automatic fail(string what);
    errors++;
    if (errors <= MAX_REPORT) $error("tb_errq cycle %0d: %s", cycle, what);
  endtask

  function automatic logic [21:0] key_of(record_t r);
    return {r.location, r.kind, r.source};
  endfunction

  task automatic model_reset();
    for (int p = 0; p < PORTS; p++) begin
      for (int e = 0; e < FILTER_ENTRIES; e++) filter_valid[p][e] = 1'b0;
      filter_ptr[p] = 0;
      hold_valid[p] = 1'b0;
    end
    arb_last              = PORTS - 1;
    queue                 = {};
    overflow              = 1'b0;
    dropped               = 0;
    exp_evt_overflow      = 1'b0;
    exp_evt_uncorrectable = 1'b0;
    clock_count           = 0;
  endtask

  // Events as the ports present them in this cycle
  function automatic void port_events(output event_t ev[PORTS]);
    ev[0].valid = sc_err_valid;
    ev[0].rec   = '{sc_err_source, sc_err_kind, sc_err_location, sc_err_info, 16'h0};
    ev[1].valid = rt_err_valid;
    ev[1].rec   = '{DNB_ES_RULE_TABLE, {1'b0, rt_err_uncorrectable}, 16'(rt_err_addr), 16'h0, 16'h0};
    ev[2].valid = hc_err_valid;
    ev[2].rec   = '{DNB_ES_COUNTER, {1'b0, hc_err_uncorrectable}, 16'(hc_err_addr), 16'h0, 16'h0};
    ev[3].valid = as_err_valid;
    ev[3].rec   = '{DNB_ES_ACTION, {1'b0, as_err_uncorrectable}, 16'(as_err_addr),
                    16'(as_err_scrub), 16'h0};
    ev[4].valid = ss_err_valid;
    ev[4].rec   = '{DNB_ES_SHADOW, {1'b0, ss_err_uncorrectable}, 16'(ss_err_addr),
                    16'(ss_err_lanes), 16'h0};
    ev[5].valid = re_err_valid;
    ev[5].rec   = '{DNB_ES_CODE_TABLE, {1'b0, re_err_uncorrectable}, 16'(re_err_addr),
                    16'(re_err_info), 16'h0};
  endfunction

  // One clock edge of the model, with the inputs of the cycle that it ends
  task automatic model_edge();
    event_t ev[PORTS];
    int grant;
    bit do_pop;
    bit do_clear;
    bit any_drop;
    bit any_severe;
    int ndrop;
    bit epoch_end;

    port_events(ev);

    // Round-robin drain, the port after the last granted first
    grant = -1;
    if (queue.size() < DEPTH) begin
      for (int k = 1; k <= PORTS; k++) begin
        int p = (arb_last + k) % PORTS;
        if (hold_valid[p]) begin
          grant = p;
          break;
        end
      end
    end

    do_pop = hu_rb_errq_valid && hu_rb_write && hu_rb_addr == DNB_REG_ERRQ_POP &&
        hu_rb_strb[0] && hu_rb_wdata[DNB_EQPOP_POP];
    do_clear = hu_rb_errq_valid && hu_rb_write && hu_rb_addr == DNB_REG_ERRQ_POP &&
        hu_rb_strb[0] && hu_rb_wdata[DNB_EQPOP_CLEAR_OVERFLOW];

    if (do_pop && queue.size() > 0) begin
      void'(queue.pop_front());
      popped++;
    end
    if (grant >= 0) begin
      queue.push_back(hold_rec[grant]);
      arb_last = grant;
    end

    epoch_end = (clock_count & ((64'd1 << EPOCH_W) - 1)) == ((64'd1 << EPOCH_W) - 1);
    any_drop = 1'b0;
    any_severe = 1'b0;
    ndrop = 0;
    for (int p = 0; p < PORTS; p++) begin
      bit is_repeat = 1'b0;
      bit drained = (grant == p);
      for (int e = 0; e < FILTER_ENTRIES; e++)
        if (filter_valid[p][e] && filter_key[p][e] == key_of(ev[p].rec)) is_repeat = 1'b1;

      if (epoch_end) for (int e = 0; e < FILTER_ENTRIES; e++) filter_valid[p][e] = 1'b0;
      if (drained) hold_valid[p] = 1'b0;

      if (ev[p].valid && is_repeat) begin
        repeats++;
      end else if (ev[p].valid && hold_valid[p]) begin
        any_drop = 1'b1;
        ndrop++;
        drops++;
      end else if (ev[p].valid) begin
        hold_valid[p]            = 1'b1;
        hold_rec[p]              = ev[p].rec;
        hold_rec[p].stamp        = 16'(clock_count >> 3);
        filter_valid[p][filter_ptr[p]] = 1'b1;
        filter_key[p][filter_ptr[p]]   = key_of(ev[p].rec);
        filter_ptr[p]            = (filter_ptr[p] + 1) % FILTER_ENTRIES;
        if (ev[p].rec.kind != DNB_EK_CORRECTED) any_severe = 1'b1;
        logged++;
      end
    end

    overflow = (overflow && !do_clear) || any_drop;
    dropped = (do_clear ? 0 : dropped) + ndrop;
    if (dropped > 65535) dropped = 65535;
    exp_evt_overflow = any_drop;
    exp_evt_uncorrectable = any_severe;
    clock_count++;
  endtask

  function automatic logic [31:0] model_status();
    return (32'(dropped) << DNB_EQSTAT_DROPPED) | (32'(overflow) << DNB_EQSTAT_OVERFLOW) |
        (32'(queue.size()) << DNB_EQSTAT_COUNT);
  endfunction

  function automatic logic [31:0] model_data0();
    if (queue.size() == 0) return 32'h0;
    return (32'(queue[0].location) << DNB_EQREC_LOCATION) | (32'h1 << DNB_EQREC_VALID) |
        (32'(queue[0].kind) << DNB_EQREC_KIND) | (32'(queue[0].source) << DNB_EQREC_SOURCE);
  endfunction

  function automatic logic [31:0] model_data1();
    if (queue.size() == 0) return 32'h0;
    return {queue[0].stamp, queue[0].info};
  endfunction

  always @(posedge clk) begin
    if (rst_n) model_edge();
  end

  // Interrupt cause pulses follow the edge
  always @(negedge clk) begin
    if (rst_n) begin
      checks++;
      if (sc_evt_overflow !== exp_evt_overflow || sc_evt_uncorrectable !== exp_evt_uncorrectable)
        fail($sformatf("evt overflow %b uncorrectable %b, expected %b %b", sc_evt_overflow,
                       sc_evt_uncorrectable, exp_evt_overflow, exp_evt_uncorrectable));
    end
  end

  // ===========================================================================
  // Stimulus
  // ===========================================================================
  int event_rate;
  int location_span;
  int pop_rate;

  task automatic idle_ports();
    sc_err_valid = 1'b0;
    rt_err_valid = 1'b0;
    hc_err_valid = 1'b0;
    as_err_valid = 1'b0;
    ss_err_valid = 1'b0;
    re_err_valid = 1'b0;
  endtask

  function automatic bit chance(int percent);
    return $urandom_range(99) < percent;
  endfunction

  function automatic logic [15:0] pick_location();
    return (location_span == 0) ? 16'($urandom) : 16'($urandom_range(location_span - 1));
  endfunction

  task automatic random_ports();
    sc_err_valid         = chance(event_rate);
    sc_err_source        = 4'($urandom_range(6));
    sc_err_kind          = 2'($urandom);
    sc_err_location      = pick_location();
    sc_err_info          = 16'($urandom);
    rt_err_valid         = chance(event_rate);
    rt_err_uncorrectable = chance(30);
    rt_err_addr          = 10'(pick_location());
    hc_err_valid         = chance(event_rate);
    hc_err_uncorrectable = chance(30);
    hc_err_addr          = 10'(pick_location());
    as_err_valid         = chance(event_rate);
    as_err_uncorrectable = chance(30);
    as_err_addr          = 11'(pick_location());
    as_err_scrub         = 1'($urandom);
    ss_err_valid         = chance(event_rate);
    ss_err_uncorrectable = chance(30);
    ss_err_addr          = 10'(pick_location());
    ss_err_lanes         = 7'($urandom);
    re_err_valid         = chance(event_rate);
    re_err_uncorrectable = chance(30);
    re_err_addr          = 9'(pick_location());
    re_err_info          = 4'($urandom);
  endtask

  // Register access of one cycle, as the window bus presents it
  task automatic access(logic write, logic [11:0] addr, logic [31:0] wdata, logic [3:0] strb);
    hu_rb_errq_valid = 1'b1;
    hu_rb_write      = write;
    hu_rb_addr       = addr;
    hu_rb_wdata      = wdata;
    hu_rb_strb       = strb;
  endtask

  task automatic no_access();
    hu_rb_errq_valid = 1'b0;
    hu_rb_write      = 1'b0;
    hu_rb_addr       = 12'h0;
    hu_rb_wdata      = 32'h0;
    hu_rb_strb       = 4'h0;
  endtask

  // Expected response of the access driven in this cycle
  task automatic check_response();
    logic [31:0] want_rdata;
    logic want_err;
    if (!hu_rb_errq_valid) return;
    want_rdata = 32'h0;
    want_err   = 1'b0;
    case (hu_rb_addr)
      DNB_REG_ERRQ_STATUS: begin
        want_err = hu_rb_write;
        if (!hu_rb_write) want_rdata = model_status();
      end
      DNB_REG_ERRQ_DATA0: begin
        want_err = hu_rb_write;
        if (!hu_rb_write) want_rdata = model_data0();
      end
      DNB_REG_ERRQ_DATA1: begin
        want_err = hu_rb_write;
        if (!hu_rb_write) want_rdata = model_data1();
      end
      DNB_REG_ERRQ_POP: ;
      default: want_err = 1'b1;
    endcase
    checks++;
    if (sc_hu_rb_ready !== 1'b1 || sc_hu_rb_err !== want_err || sc_hu_rb_rdata !== want_rdata)
      fail($sformatf("%s 0x%03h: ready %b err %b rdata %h, expected err %b rdata %h",
                     hu_rb_write ? "write" : "read", hu_rb_addr, sc_hu_rb_ready, sc_hu_rb_err,
                     sc_hu_rb_rdata, want_err, want_rdata));
  endtask

  task automatic random_access();
    int pick = $urandom_range(99);
    if (pick < pop_rate) begin
      access(1'b1, DNB_REG_ERRQ_POP, chance(5) ? 32'h3 : 32'h1, chance(10) ? 4'he : 4'hf);
    end else if (pick < pop_rate + 10) begin
      access(1'b0, DNB_REG_ERRQ_STATUS, 32'h0, 4'h0);
    end else if (pick < pop_rate + 20) begin
      access(1'b0, DNB_REG_ERRQ_DATA0, 32'h0, 4'h0);
    end else if (pick < pop_rate + 28) begin
      access(1'b0, DNB_REG_ERRQ_DATA1, 32'h0, 4'h0);
    end else if (pick < pop_rate + 30) begin
      access(1'b1, DNB_REG_ERRQ_POP, 32'h2, 4'h1);
    end else if (pick < pop_rate + 32) begin
      // RO writes, WO read, unmapped offsets in the window
      case ($urandom_range(5))
        0: access(1'b1, DNB_REG_ERRQ_STATUS, 32'hffff_ffff, 4'hf);
        1: access(1'b1, DNB_REG_ERRQ_DATA0, 32'h1, 4'hf);
        2: access(1'b1, DNB_REG_ERRQ_DATA1, 32'h1, 4'hf);
        3: access(1'b0, DNB_REG_ERRQ_POP, 32'h0, 4'h0);
        4: access($urandom_range(1), 12'h390 + 12'(4 * $urandom_range(27)), 32'h3, 4'hf);
        default: access(1'b0, 12'h3FC, 32'h0, 4'h0);
      endcase
    end else begin
      no_access();
    end
  endtask

  task automatic step();
    @(negedge clk);
    cycle++;
    if (cycle > WATCHDOG) $fatal(1, "tb_errq: watchdog at cycle %0d", cycle);
    random_ports();
    random_access();
    #1 check_response();
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================
  int max_count;
  int saw_overflow_clear_race;

  initial begin
    idle_ports();
    no_access();
    random_ports();
    idle_ports();
    model_reset();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // Random bursts from every port at once, with pops, repeats and overflow
    max_count = 0;
    for (int i = 0; i < STEPS; i++) begin
      if (i % 2000 == 0) begin
        event_rate    = (i % 6000 == 0) ? 60 : $urandom_range(2, 25);
        location_span = (i % 4000 == 0) ? 0 : $urandom_range(2, 12);
        pop_rate      = (i % 6000 == 0) ? 5 : $urandom_range(20, 60);
      end
      step();
      if (queue.size() > max_count) max_count = queue.size();

      // A reset in mid-traffic empties the queue and clears every register
      if (i == STEPS / 2) begin
        @(negedge clk);
        rst_n = 1'b0;
        idle_ports();
        no_access();
        @(negedge clk);
        rst_n = 1'b1;
        model_reset();
        access(1'b0, DNB_REG_ERRQ_STATUS, 32'h0, 4'h0);
        #1 check_response();
        checks++;
        if (sc_hu_rb_rdata !== 32'h0) fail("STATUS not zero after reset");
      end
    end

    // Flood with distinct locations and no pops until DROPPED saturates
    event_rate    = 100;
    location_span = 0;
    pop_rate      = 0;
    for (int i = 0; i < FLOOD_STEPS; i++) begin
      @(negedge clk);
      cycle++;
      random_ports();
      if (i % 500 == 0) access(1'b0, DNB_REG_ERRQ_STATUS, 32'h0, 4'h0);
      else no_access();
      #1 check_response();
    end
    checks++;
    if (dropped != 65535) fail($sformatf("DROPPED model at %0d after the flood", dropped));

    // A clear that meets a drop keeps OVERFLOW and restarts DROPPED at one
    saw_overflow_clear_race = 0;
    @(negedge clk);
    cycle++;
    idle_ports();
    as_err_valid = 1'b1;
    as_err_addr  = 11'h7ff - 11'(cycle % 100);
    access(1'b1, DNB_REG_ERRQ_POP, 32'h2, 4'h1);
    #1 check_response();
    @(negedge clk);
    cycle++;
    idle_ports();
    access(1'b0, DNB_REG_ERRQ_STATUS, 32'h0, 4'h0);
    #1 check_response();
    if (sc_hu_rb_rdata[DNB_EQSTAT_OVERFLOW] && sc_hu_rb_rdata[31:16] == 16'd1)
      saw_overflow_clear_race = 1;
    checks++;
    if (!saw_overflow_clear_race) fail("drop in the cycle of CLEAR_OVERFLOW was lost");

    // Drain and clear
    pop_rate = 100;
    while (queue.size() > 0) begin
      @(negedge clk);
      cycle++;
      idle_ports();
      if (cycle % 2 == 0) access(1'b0, DNB_REG_ERRQ_DATA0, 32'h0, 4'h0);
      else access(1'b1, DNB_REG_ERRQ_POP, 32'h3, 4'h1);
      #1 check_response();
    end
    repeat (20) begin
      @(negedge clk);
      cycle++;
      idle_ports();
      access(1'b1, DNB_REG_ERRQ_POP, 32'h3, 4'h1);
      #1 check_response();
    end
    @(negedge clk);
    cycle++;
    access(1'b0, DNB_REG_ERRQ_STATUS, 32'h0, 4'h0);
    #1 check_response();
    checks++;
    if (sc_hu_rb_rdata !== 32'h0) fail($sformatf("STATUS %h after drain and clear", sc_hu_rb_rdata));
    @(negedge clk);
    no_access();

    $display("tb_errq: %0d cycles, %0d logged, %0d repeats filtered, %0d dropped, %0d popped",
             cycle, logged, repeats, drops, popped);
    $display("tb_errq: deepest queue %0d of %0d", max_count, DEPTH);
    $display("tb_errq: %0d checks, %0d errors", checks, errors);
    checks++;
    if (max_count != DEPTH) fail("the queue never filled");
    if (logged == 0 || repeats == 0 || drops == 0 || popped == 0)
      fail("a class of event outcome was never seen");
    if (errors != 0) $fatal(1, "tb_errq: %0d mismatches against the model", errors);
    $finish;
  end

endmodule
