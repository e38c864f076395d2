// =============================================================================
// tb_hc.sv : hit counter unit testbench
// =============================================================================
module tb_hc;

  `include "dnb_params.vh"
  `include "dnb_cmd_defs.vh"
  `include "dnb_regs.vh"

  localparam int WORDS = DNB_ENTRIES;
  localparam int SAMPLE = 4;
  localparam int BUBBLE_PHASE = 2;
  localparam int HOT = 4;
  localparam int CMD_LIMIT = 32;
  localparam int SCRUB_LIMIT = 128000;
  localparam int SWEEP_CYCLES = WORDS;
  localparam int BUS_TIMEOUT = 4000;
  localparam int WATCHDOG = 1_500_000;
  localparam int MAX_REPORT = 40;
  localparam longint unsigned PKT_MASK = (64'd1 << DNB_HC_PKT_W) - 1;
  localparam longint unsigned BYTE_MASK = (64'd1 << DNB_HC_BYTE_W) - 1;

  // ===========================================================================
  // Clock, reset and DUT
  // ===========================================================================
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  logic res_valid = 1'b0;
  logic res_hit = 1'b0;
  logic res_error = 1'b0;
  logic [DNB_RID_W-1:0] res_rule_id = '0;
  logic [15:0] as_res_frame_len = '0;
  logic [9:0] ms_slot_vec;
  logic ms_init_done;
  logic rb_valid = 1'b0;
  logic rb_write = 1'b0;
  logic [11:0] rb_addr = '0;
  logic [31:0] rb_wdata = '0;
  logic [3:0] rb_strb = '0;
  logic rb_ready;
  logic [31:0] rb_rdata;
  logic rb_err;
  logic ue_req = 1'b0;
  logic [DNB_RID_W-1:0] ue_id = '0;
  logic clear_ack;
  logic hc_init_done;
  logic err_valid;
  logic err_uncorrectable;
  logic [DNB_RID_W-1:0] err_addr;

  dnb_hc_counters dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .res_valid           (res_valid),
      .res_hit             (res_hit),
      .res_error           (res_error),
      .res_rule_id         (res_rule_id),
      .as_res_frame_len    (as_res_frame_len),
      .ms_slot_vec         (ms_slot_vec),
      .ms_init_done        (ms_init_done),
      .hu_rb_cnt_valid     (rb_valid),
      .hu_rb_write         (rb_write),
      .hu_rb_addr          (rb_addr),
      .hu_rb_wdata         (rb_wdata),
      .hu_rb_strb          (rb_strb),
      .hc_hu_rb_ready      (rb_ready),
      .hc_hu_rb_rdata      (rb_rdata),
      .hc_hu_rb_err        (rb_err),
      .ue_hc_clear_req     (ue_req),
      .ue_hc_clear_id      (ue_id),
      .hc_ue_clear_ack     (clear_ack),
      .hc_init_done        (hc_init_done),
      .hc_err_valid        (err_valid),
      .hc_err_uncorrectable(err_uncorrectable),
      .hc_err_addr         (err_addr)
  );

  // ===========================================================================
  // Frame and scheduler stand-in
  // ===========================================================================
  // The other sweeps of the block end up to about a thousand cycles after
  // the counters' own, so ms_init_done follows hc_init_done by a random lag.
  int frame_phase;
  logic frame_wrapped;
  int init_lag;
  int lag_count;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_phase   <= 0;
      frame_wrapped <= 1'b0;
      ms_init_done  <= 1'b0;
      lag_count     <= 0;
      init_lag      <= ($urandom_range(3) == 0) ? 1 : $urandom_range(1100, 1);
    end else begin
      frame_phase <= (frame_phase + 1) % DNB_FRAME;
      if (frame_phase == DNB_FRAME - 1) frame_wrapped <= 1'b1;
      if (hc_init_done) lag_count <= lag_count + 1;
      if (hc_init_done && lag_count + 1 >= init_lag) ms_init_done <= 1'b1;
    end
  end

  always_comb begin
    for (int stage = 0; stage < 10; stage++) begin
      ms_slot_vec[stage] = (frame_phase == stage % DNB_FRAME) && (stage < DNB_FRAME || frame_wrapped);
    end
  end

  // ===========================================================================
  // Bookkeeping
  // ===========================================================================
  int checks = 0;
  int errors = 0;
  int cycle = 0;

  task automatic fail(string what);
    errors++;
    if (errors <= MAX_REPORT) $error("tb_hc cycle %0d time %0t: %s", cycle, $time, what);
  endtask

  task automatic check(bit condition, string what);
    checks++;
    if (!condition) fail(what);
  endtask

  always @(posedge clk) begin
    cycle++;
    if (cycle > WATCHDOG) $fatal(1, "tb_hc: watchdog at cycle %0d", cycle);
  end

  // ===========================================================================
  // Reference model
  // ===========================================================================
  // The count of a rule ID is base + counted - cleared, modulo the width.
  // base is the value at the start of its epoch (reset, engine clear or
  // preload), counted the sum of results presented since, and cleared the sum
  // of values read with CLEAR since.
  longint unsigned base_pkt[WORDS];
  longint unsigned base_byte[WORDS];
  longint unsigned counted_pkt[WORDS];
  longint unsigned counted_byte[WORDS];
  longint unsigned cleared_pkt[WORDS];
  longint unsigned cleared_byte[WORDS];
  bit quarantine[WORDS];
  bit host_active[WORDS];
  bit sec_allowed[WORDS];
  bit ded_allowed[WORDS];
  int corr_reports[WORDS];
  int unc_reports[WORDS];
  int total_results = 0;
  longint unsigned total_bytes = 0;

  task automatic model_reset();
    for (int id = 0; id < WORDS; id++) begin
      base_pkt[id]     = 0;
      base_byte[id]    = 0;
      counted_pkt[id]  = 0;
      counted_byte[id] = 0;
      cleared_pkt[id]  = 0;
      cleared_byte[id] = 0;
      quarantine[id]   = 1'b0;
      host_active[id]  = 1'b0;
    end
  endtask

  task automatic model_epoch(int id, longint unsigned pkt, longint unsigned bytes);
    base_pkt[id]     = pkt;
    base_byte[id]    = bytes;
    counted_pkt[id]  = 0;
    counted_byte[id] = 0;
    cleared_pkt[id]  = 0;
    cleared_byte[id] = 0;
  endtask

  function automatic longint unsigned model_pkt(int id, longint unsigned counted);
    return (base_pkt[id] + counted - cleared_pkt[id]) & PKT_MASK;
  endfunction

  function automatic longint unsigned model_byte(int id, longint unsigned counted);
    return (base_byte[id] + counted - cleared_byte[id]) & BYTE_MASK;
  endfunction

  // ===========================================================================
  // Independent SECDED encoder for preloads
  // ===========================================================================
  // Extended Hamming code: data bit d at the d-th code position from 3 that
  // is not a power of two, check bit b the parity of the positions with bit
  // b set, the top check bit the parity of data and check bits.
  function automatic logic [DNB_HC_WORD_W-1:0] encode_word(logic [DNB_HC_DATA_W-1:0] data);
    logic [DNB_HC_CHECK_W-2:0] hamming = '0;
    int position = 3;
    for (int d = 0; d < DNB_HC_DATA_W; d++) begin
      while ((position & (position - 1)) == 0) position++;
      for (int b = 0; b < DNB_HC_CHECK_W - 1; b++) begin
        if (position & (1 << b)) hamming[b] ^= data[d];
      end
      position++;
    end
    return {^{data, hamming}, hamming, data};
  endfunction

  function automatic logic [DNB_HC_WORD_W-1:0] peek(int id);
    return dut.u_ram.mem[id];
  endfunction

  task automatic poke(int id, logic [DNB_HC_WORD_W-1:0] word);
    dut.u_ram.mem[id] = word;
  endtask

  // An access in flight can write a word back over a poke, so the poke is
  // repeated until the word has held it for eight cycles.
  task automatic poke_settled(int id, logic [DNB_HC_WORD_W-1:0] word);
    for (int attempt = 0; attempt < 8; attempt++) begin
      @(negedge clk);
      poke(id, word);
      repeat (8) @(negedge clk);
      if (peek(id) === word) return;
    end
    fail($sformatf("word %0d does not keep a poked value", id));
  endtask

  // ===========================================================================
  // Error event monitor
  // ===========================================================================
  always begin
    @(negedge clk);
    #SAMPLE;
    if (rst_n && err_valid) begin
      checks++;
      if (err_uncorrectable) begin
        unc_reports[err_addr]++;
        if (!ded_allowed[err_addr]) fail($sformatf("uncorrectable report at clean word %0d", err_addr));
      end else begin
        corr_reports[err_addr]++;
        if (!sec_allowed[err_addr]) fail($sformatf("corrected report at clean word %0d", err_addr));
      end
    end
  end

  // ===========================================================================
  // Pipeline collision coverage
  // ===========================================================================
  // Counted only, from the select stage, to show that the stimulus reaches
  // every forwarding distance. Expected values never come from here.
  int count_addr_hist[4];
  bit count_hist[4];
  int host_after[4];
  int host_addr_after[4];
  int cover_before[4];
  int cover_after[4];
  int cover_fwd[3];

  always begin
    @(negedge clk);
    #SAMPLE;
    if (!rst_n) begin
      for (int k = 0; k < 4; k++) begin
        count_hist[k] = 1'b0;
        host_after[k] = 0;
      end
    end else begin
      if (dut.valid_p2 && dut.fwd_p3) cover_fwd[0]++;
      if (dut.valid_p2 && !dut.fwd_p3 && dut.fwd_p4) cover_fwd[1]++;
      if (dut.valid_p2 && !dut.fwd_p3 && !dut.fwd_p4 && dut.fwd_p5) cover_fwd[2]++;
      for (int k = 1; k < 4; k++) begin
        if (host_after[k] && dut.count_p0 && dut.addr_p0 == host_addr_after[k]) cover_after[k]++;
      end
      for (int k = 3; k > 1; k--) begin
        host_after[k]      = host_after[k-1];
        host_addr_after[k] = host_addr_after[k-1];
      end
      host_after[1]      = dut.grant_host;
      host_addr_after[1] = dut.addr_p0;
      if (dut.grant_host) begin
        for (int k = 1; k < 4; k++) begin
          if (count_hist[k] && count_addr_hist[k] == dut.addr_p0) cover_before[k]++;
        end
      end
      for (int k = 3; k > 1; k--) begin
        count_hist[k]      = count_hist[k-1];
        count_addr_hist[k] = count_addr_hist[k-1];
      end
      count_hist[1]      = dut.count_p0;
      count_addr_hist[1] = dut.addr_p0;
    end
  end

  // ===========================================================================
  // Result driver
  // ===========================================================================
  bit traffic_on = 1'b0;
  bit saturate = 1'b0;
  bit restricted = 1'b0;
  bit in_set[WORDS];
  int set_list[$];
  int hot_id[HOT];
  int burst_id;
  int burst_left = 0;
  int directed_id = -1;
  int directed_left = 0;
  int directed_len = -1;
  bit directed_counts = 1'b1;

  function automatic int random_len();
    int pick = $urandom_range(99);
    if (pick < 10) return 0;
    if (pick < 20) return 65535;
    return $urandom_range(65535);
  endfunction

  function automatic int pick_id();
    int pick;
    if (restricted) return set_list[$urandom_range(set_list.size() - 1)];
    if (burst_left > 0) begin
      burst_left--;
      return burst_id;
    end
    pick = $urandom_range(99);
    if (pick < 2) begin
      burst_id   = $urandom_range(WORDS - 1);
      burst_left = $urandom_range(200, 30);
      return burst_id;
    end
    if (pick < 45) return hot_id[$urandom_range(HOT - 1)];
    return $urandom_range(WORDS - 1);
  endfunction

  bit wrapped_pkt[WORDS];
  bit wrapped_byte[WORDS];

  task automatic count_result(int id, int len);
    counted_pkt[id]  += 1;
    counted_byte[id] += len;
    if (((base_pkt[id] + counted_pkt[id]) & PKT_MASK) == 0) wrapped_pkt[id] = 1'b1;
    if (((base_byte[id] + counted_byte[id]) & BYTE_MASK) < len) wrapped_byte[id] = 1'b1;
    total_results++;
    total_bytes += len;
  endtask

  always begin
    int len;
    int id;
    int pick;
    @(negedge clk);
    res_valid        = 1'b0;
    res_hit          = 1'b0;
    res_error        = 1'b0;
    res_rule_id      = '0;
    as_res_frame_len = 16'($urandom);
    if (rst_n && ms_init_done && frame_phase != BUBBLE_PHASE) begin
      if (directed_left > 0) begin
        len              = (directed_len >= 0) ? directed_len : random_len();
        res_valid        = 1'b1;
        res_hit          = 1'b1;
        res_rule_id      = DNB_RID_W'(directed_id);
        as_res_frame_len = 16'(len);
        if (directed_counts) count_result(directed_id, len);
        directed_left--;
      end else if (traffic_on && (saturate || $urandom_range(19) != 0)) begin
        id        = pick_id();
        pick      = saturate ? 99 : $urandom_range(99);
        res_valid = 1'b1;
        if (pick < 10) begin
          res_hit = 1'b0;
        end else if (pick < 15) begin
          res_hit     = 1'b1;
          res_error   = 1'b1;
          res_rule_id = DNB_RID_W'(id);
        end else if (!quarantine[id]) begin
          len              = random_len();
          res_hit          = 1'b1;
          res_rule_id      = DNB_RID_W'(id);
          as_res_frame_len = 16'(len);
          count_result(id, len);
        end
      end
    end
  end

  task automatic directed_results(int id, int count, int len, bit counts);
    directed_id     = id;
    directed_len    = len;
    directed_counts = counts;
    directed_left   = count;
    wait (directed_left == 0);
    repeat (8) @(negedge clk);
  endtask

  // ===========================================================================
  // Register window
  // ===========================================================================
  int max_cmd_cycles = 0;
  int cmd_count = 0;
  int clear_count = 0;

  // One access. The caller is at a negedge when skip_wait is set.
  task automatic bus(input bit write, input logic [11:0] addr, input logic [31:0] wdata,
                     input logic [3:0] strb, input bit skip_wait, output logic [31:0] rdata,
                     output bit err, output int cycles);
    if (!skip_wait) @(negedge clk);
    rb_valid = 1'b1;
    rb_write = write;
    rb_addr  = addr;
    rb_wdata = wdata;
    rb_strb  = strb;
    cycles   = 0;
    rdata    = '0;
    err      = 1'b0;
    forever begin
      #SAMPLE;
      cycles++;
      if (!write) check(rb_rdata == '0 || rb_ready, "read data before ready");
      if (rb_ready) begin
        rdata = rb_rdata;
        err   = rb_err;
        break;
      end
      check(!rb_err, "PSLVERR without ready");
      if (cycles > BUS_TIMEOUT) begin
        fail($sformatf("no ready for address %h", addr));
        break;
      end
      @(negedge clk);
    end
    @(negedge clk);
    rb_valid = 1'b0;
    rb_write = 1'b0;
    rb_strb  = '0;
  endtask

  task automatic bus_read(logic [11:0] addr, output logic [31:0] rdata);
    bit err;
    int cycles;
    bus(1'b0, addr, '0, '0, 1'b0, rdata, err, cycles);
    check(!err && cycles == 1, $sformatf("read of %h: err %0b after %0d cycles", addr, err, cycles));
  endtask

  // CNT_CMD and the five result registers, with the value checked to lie
  // between the counts before the command and before its completion.
  task automatic counter_cmd(int id, bit clear, bit skip_wait, output longint unsigned pkt,
                             output longint unsigned bytes, output logic [1:0] status);
    logic [31:0] word;
    logic [31:0] rdata;
    bit err;
    int cycles;
    longint unsigned low_pkt, low_byte, high_pkt, high_byte;
    longint unsigned span_pkt, span_byte;
    bit after_sweep;
    host_active[id] = 1'b1;
    word = '0;
    word[DNB_CCNT_RULE_ID+:DNB_RID_W] = DNB_RID_W'(id);
    word[DNB_CCNT_CLEAR] = clear;

    if (!skip_wait) @(negedge clk);
    rb_valid = 1'b1;
    rb_write = 1'b1;
    rb_addr  = DNB_REG_CNT_CMD;
    rb_wdata = word;
    rb_strb  = 4'hF;
    cycles   = 0;
    #SAMPLE;
    after_sweep = ms_init_done;
    low_pkt   = counted_pkt[id];
    low_byte  = counted_byte[id];
    high_pkt  = low_pkt;
    high_byte = low_byte;
    forever begin
      cycles++;
      if (rb_ready) break;
      check(!rb_err, "PSLVERR without ready");
      if (cycles > BUS_TIMEOUT) begin
        fail($sformatf("CNT_CMD for %0d not answered", id));
        break;
      end
      high_pkt  = counted_pkt[id];
      high_byte = counted_byte[id];
      @(negedge clk);
      #SAMPLE;
    end
    err = rb_err;
    check(!err, $sformatf("CNT_CMD for %0d refused", id));
    check(cycles >= 2, "CNT_CMD answered in its first access cycle");
    if (after_sweep && cycles > max_cmd_cycles) max_cmd_cycles = cycles;
    @(negedge clk);
    rb_valid = 1'b0;
    rb_write = 1'b0;
    rb_strb  = '0;

    bus_read(DNB_REG_CNT_PKT_LO, word);
    pkt = word;
    bus_read(DNB_REG_CNT_PKT_HI, word);
    check(word[31:8] == '0, "CNT_PKT_HI upper bits set");
    pkt |= longint'(word[7:0]) << 32;
    bus_read(DNB_REG_CNT_BYTE_LO, word);
    bytes = word;
    bus_read(DNB_REG_CNT_BYTE_HI, word);
    check(word[31:16] == '0, "CNT_BYTE_HI upper bits set");
    bytes |= longint'(word[15:0]) << 32;
    bus_read(DNB_REG_CNT_STATUS, word);
    check(word[31:2] == '0, "CNT_STATUS upper bits set");
    status = word[1:0];

    if (!ded_allowed[id]) begin
      span_pkt  = high_pkt - low_pkt;
      span_byte = high_byte - low_byte;
      check(((pkt - model_pkt(id, low_pkt)) & PKT_MASK) <= span_pkt,
            $sformatf("rule %0d packets %0d outside %0d + %0d", id, pkt, model_pkt(id, low_pkt),
                      span_pkt));
      check(((bytes - model_byte(id, low_byte)) & BYTE_MASK) <= span_byte,
            $sformatf("rule %0d bytes %0d outside %0d + %0d", id, bytes, model_byte(id, low_byte),
                      span_byte));
      check(!status[DNB_CNTSTAT_UNCORRECTABLE], $sformatf("rule %0d read uncorrectable", id));
      check(!status[DNB_CNTSTAT_CORRECTED] || sec_allowed[id],
            $sformatf("rule %0d read corrected without an upset", id));
      if (clear) begin
        cleared_pkt[id]  = (cleared_pkt[id] + pkt) & PKT_MASK;
        cleared_byte[id] = (cleared_byte[id] + bytes) & BYTE_MASK;
      end
    end
    cmd_count++;
    if (clear) clear_count++;
    host_active[id] = 1'b0;
  endtask

  task automatic counter_exact(int id, bit clear, logic [1:0] want_status, bit any_corrected = 1'b0);
    longint unsigned pkt, bytes;
    logic [1:0] status;
    longint unsigned want_pkt = model_pkt(id, counted_pkt[id]);
    longint unsigned want_byte = model_byte(id, counted_byte[id]);
    counter_cmd(id, clear, 1'b0, pkt, bytes, status);
    check(pkt == want_pkt && bytes == want_byte,
          $sformatf("rule %0d read %0d/%0d, expected %0d/%0d", id, pkt, bytes, want_pkt, want_byte));
    check(status == want_status || (any_corrected && status == 2'b01),
          $sformatf("rule %0d status %b, expected %b", id, status, want_status));
  endtask

  // ===========================================================================
  // Engine clear
  // ===========================================================================
  int clear_cycles_max = 0;
  int engine_clears = 0;

  // The rule ID takes no results from two cycles before the request, as the
  // engine's clear comes while no entry of the rule can match.
  task automatic engine_clear(int id, bit skip_wait);
    int cycles = 0;
    bit after_sweep;
    quarantine[id] = 1'b1;
    if (!skip_wait) repeat (2) @(negedge clk);
    after_sweep = ms_init_done;
    ue_req = 1'b1;
    ue_id  = DNB_RID_W'(id);
    model_epoch(id, 0, 0);
    forever begin
      #SAMPLE;
      cycles++;
      if (clear_ack) break;
      if (cycles > BUS_TIMEOUT) begin
        fail($sformatf("engine clear of %0d not acknowledged", id));
        break;
      end
      @(negedge clk);
    end
    check(peek(id) === '0, $sformatf("word %0d not zero at the clear ack", id));
    if (after_sweep && cycles > clear_cycles_max) clear_cycles_max = cycles;
    @(negedge clk);
    ue_req = 1'b0;
    #SAMPLE;
    check(!clear_ack, "clear ack longer than one cycle");
    quarantine[id] = 1'b0;
    engine_clears++;
  endtask

  // ===========================================================================
  // Upsets
  // ===========================================================================
  int sec_injected = 0;

  task automatic inject_single(int id);
    logic [DNB_HC_WORD_W-1:0] word = peek(id);
    word[$urandom_range(DNB_HC_WORD_W - 1)] ^= 1'b1;
    sec_allowed[id] = 1'b1;
    poke(id, word);
    sec_injected++;
  endtask

  function automatic logic [DNB_HC_WORD_W-1:0] double_flip(logic [DNB_HC_WORD_W-1:0] word);
    int first = $urandom_range(DNB_HC_WORD_W - 1);
    int second = (first + $urandom_range(DNB_HC_WORD_W - 1, 1)) % DNB_HC_WORD_W;
    word[first]  ^= 1'b1;
    word[second] ^= 1'b1;
    return word;
  endfunction

  // ===========================================================================
  // Background threads for the random phases
  // ===========================================================================
  bit threads_run = 1'b0;

  // The engine leaves the two hot IDs preloaded for the wrap alone
  function automatic int free_id(bit engine);
    int id;
    do id = (($urandom_range(2) == 0) ? hot_id[$urandom_range(HOT - 1)] : $urandom_range(WORDS - 1));
    while (quarantine[id] || host_active[id] || ded_allowed[id] ||
           (engine && (id == hot_id[0] || id == hot_id[1])));
    return id;
  endfunction

  task automatic host_thread();
    longint unsigned pkt, bytes;
    logic [1:0] status;
    while (threads_run) begin
      counter_cmd(free_id(1'b0), $urandom_range(2) != 0, 1'b0, pkt, bytes, status);
      repeat ($urandom_range(20)) @(negedge clk);
    end
  endtask

  task automatic engine_thread();
    while (threads_run) begin
      repeat ($urandom_range(400, 50)) @(negedge clk);
      if (threads_run) engine_clear(free_id(1'b1), 1'b0);
    end
  endtask

  task automatic upset_thread();
    while (threads_run) begin
      int id;
      repeat ($urandom_range(600, 100)) @(negedge clk);
      id = free_id(1'b0);
      if (threads_run && !sec_allowed[id]) inject_single(id);
    end
  endtask

  task automatic random_phase(int cycles, bit with_upsets);
    traffic_on  = 1'b1;
    threads_run = 1'b1;
    fork
      host_thread();
      engine_thread();
      if (with_upsets) upset_thread();
      begin
        repeat (cycles) @(negedge clk);
        threads_run = 1'b0;
      end
    join
  endtask

  // Host and engine grants while saturated
  int saturated_grants[2];

  always begin
    @(negedge clk);
    #SAMPLE;
    if (saturate && dut.grant_host) saturated_grants[0]++;
    if (saturate && dut.grant_engine) saturated_grants[1]++;
  end

  // ===========================================================================
  // Directed parts
  // ===========================================================================
  task automatic test_window_rules();
    logic [31:0] rdata;
    bit err;
    int cycles;

    // Read-only, write-only and unmapped offsets
    for (int offset = 'h300; offset < 'h380; offset += 4) begin
      bit mapped = offset <= 'h314;
      bus(1'b0, 12'(offset), '0, '0, 1'b0, rdata, err, cycles);
      check(cycles == 1, $sformatf("read of %h took %0d cycles", offset, cycles));
      check(err == !mapped, $sformatf("read of %h err %0b", offset, err));
      if (!mapped || offset == 'h300) check(rdata == '0, $sformatf("read of %h gave %h", offset, rdata));
      if (offset != 'h300) begin
        bus(1'b1, 12'(offset), 32'hFFFF_FFFF, 4'hF, 1'b0, rdata, err, cycles);
        check(cycles == 1 && err, $sformatf("write of %h: err %0b after %0d cycles", offset, err, cycles));
      end
    end

    // CNT_CMD without all four strobes is refused and changes nothing
    quarantine[hot_id[0]] = 1'b1;
    directed_results(hot_id[0], 3, -1, 1'b1);
    for (int strb = 0; strb < 15; strb++) begin
      logic [31:0] word = '0;
      word[DNB_CCNT_RULE_ID+:DNB_RID_W] = DNB_RID_W'(hot_id[0]);
      word[DNB_CCNT_CLEAR] = 1'b1;
      bus(1'b1, DNB_REG_CNT_CMD, word, 4'(strb), 1'b0, rdata, err, cycles);
      check(err && cycles == 2, $sformatf("CNT_CMD with strobes %h: err %0b after %0d cycles",
                                          strb, err, cycles));
    end
    counter_exact(hot_id[0], 1'b0, 2'b00);
    quarantine[hot_id[0]] = 1'b0;
  endtask

  task automatic test_lengths(int id);
    quarantine[id] = 1'b1;
    directed_results(id, 5, 0, 1'b1);
    counter_exact(id, 1'b0, 2'b00);
    directed_results(id, 3, 65535, 1'b1);
    counter_exact(id, 1'b0, 2'b00);
    directed_results(id, 40, -1, 1'b1);
    counter_exact(id, 1'b1, 2'b00);
    counter_exact(id, 1'b0, 2'b00);
    quarantine[id] = 1'b0;
  endtask

  task automatic preload(int id, longint unsigned pkt, longint unsigned bytes);
    logic [DNB_HC_DATA_W-1:0] data;
    quarantine[id] = 1'b1;
    repeat (2) @(negedge clk);
    data = {DNB_HC_BYTE_W'(bytes), DNB_HC_PKT_W'(pkt)};
    poke_settled(id, encode_word(data));
    model_epoch(id, pkt, bytes);
    quarantine[id] = 1'b0;
  endtask

  task automatic test_wrap(int id);
    preload(id, PKT_MASK - 2, BYTE_MASK - 70000);
    quarantine[id] = 1'b1;
    directed_results(id, 8, 65535, 1'b1);
    counter_exact(id, 1'b0, 2'b00);
    check(wrapped_pkt[id] && wrapped_byte[id], "wrap test did not wrap");
    quarantine[id] = 1'b0;
  endtask

  task automatic test_single(int id);
    int reports_before;
    quarantine[id] = 1'b1;
    repeat (8) @(negedge clk);
    reports_before = corr_reports[id];
    sec_allowed[id] = 1'b1;
    begin
      logic [DNB_HC_WORD_W-1:0] word = peek(id);
      word[$urandom_range(DNB_HC_WORD_W - 1)] ^= 1'b1;
      poke_settled(id, word);
    end
    counter_exact(id, 1'b0, 2'b00, 1'b1);
    check(corr_reports[id] == reports_before + 1,
          $sformatf("single upset of %0d reported %0d times", id, corr_reports[id] - reports_before));
    counter_exact(id, 1'b0, 2'b00);
    quarantine[id] = 1'b0;
  endtask

  task automatic test_double(int id, bit engine);
    longint unsigned pkt, bytes;
    logic [1:0] status;
    logic [DNB_HC_WORD_W-1:0] bad;
    int reports_before;
    quarantine[id] = 1'b1;
    repeat (8) @(negedge clk);
    ded_allowed[id] = 1'b1;
    reports_before = unc_reports[id];
    bad = double_flip(peek(id));
    poke_settled(id, bad);

    // Increments are dropped and the word keeps its error
    directed_results(id, 20, -1, 1'b0);
    counter_cmd(id, 1'b0, 1'b0, pkt, bytes, status);
    check(status == 2'b10, $sformatf("double upset of %0d read with status %b", id, status));
    check(unc_reports[id] > reports_before, $sformatf("double upset of %0d not reported", id));
    check(peek(id) === bad, $sformatf("word %0d lost its error before a clear", id));

    // A clear rewrites it
    if (engine) begin
      engine_clear(id, 1'b0);
      quarantine[id] = 1'b1;
    end else begin
      counter_cmd(id, 1'b1, 1'b0, pkt, bytes, status);
      check(status == 2'b10, $sformatf("clear of %0d read with status %b", id, status));
      model_epoch(id, 0, 0);
    end
    ded_allowed[id] = 1'b0;
    counter_exact(id, 1'b0, 2'b00);
    directed_results(id, 4, -1, 1'b1);
    counter_exact(id, 1'b0, 2'b00);
    quarantine[id] = 1'b0;
  endtask

  // Scrub pass: single upsets in every word outside a busy set, each of
  // which must be reported within the specification's 2 ms.
  int scrub_pass_cycles = 0;

  // With saturate set, results are counted in every cycle but the bubble on
  // two hot IDs, the host reads a third back to back and the engine clears
  // the fourth back to back.
  task automatic test_scrub_pass(bit saturated);
    bit pending[WORDS];
    int base_reports[WORDS];
    int left = 0;
    int start;
    restricted = 1'b0;
    set_list.delete();
    for (int k = 0; k < HOT; k++) begin
      if (!saturated || k < 2) set_list.push_back(hot_id[k]);
      in_set[hot_id[k]] = 1'b1;
    end
    restricted = 1'b1;
    traffic_on = 1'b1;
    saturate   = saturated;
    threads_run = saturated;
    if (saturated) begin
      fork
        while (threads_run) begin
          longint unsigned pkt, bytes;
          logic [1:0] status;
          counter_cmd(hot_id[2], $urandom_range(1), 1'b0, pkt, bytes, status);
        end
        while (threads_run) engine_clear(hot_id[3], 1'b1);
      join_none
    end
    repeat (16) @(negedge clk);
    for (int id = 0; id < WORDS; id++) begin
      logic [DNB_HC_WORD_W-1:0] word = peek(id);
      pending[id] = !in_set[id];

      // A word still holding an upset of the random phase is left as it is
      if (pending[id] && encode_word(word[DNB_HC_DATA_W-1:0]) === word) begin
        sec_allowed[id] = 1'b1;
        poke(id, word ^ (96'd1 << $urandom_range(DNB_HC_WORD_W - 1)));
      end
    end

    // Words that an access in flight rewrote get their upset again
    for (int attempt = 0; attempt < 4; attempt++) begin
      logic [DNB_HC_WORD_W-1:0] word[WORDS];
      for (int id = 0; id < WORDS; id++) word[id] = peek(id);
      repeat (8) @(negedge clk);
      for (int id = 0; id < WORDS; id++) begin
        if (pending[id] && peek(id) !== word[id]) poke(id, word[id]);
      end
    end
    for (int id = 0; id < WORDS; id++) begin
      base_reports[id] = corr_reports[id];
      if (pending[id]) left++;
    end
    start = cycle;
    while (left > 0 && cycle - start <= SCRUB_LIMIT + 1000) begin
      @(negedge clk);
      #SAMPLE;
      for (int id = 0; id < WORDS; id++) begin
        if (pending[id] && corr_reports[id] > base_reports[id]) begin
          pending[id] = 1'b0;
          left--;
        end
      end
    end
    scrub_pass_cycles = cycle - start;
    check(left == 0, $sformatf("%0d words not scrubbed after %0d cycles", left, scrub_pass_cycles));
    check(scrub_pass_cycles <= SCRUB_LIMIT,
          $sformatf("scrub pass took %0d cycles, limit %0d", scrub_pass_cycles, SCRUB_LIMIT));
    if (saturated) begin
      check(saturated_grants[0] > 0 && saturated_grants[1] > 0,
            $sformatf("host and engine not served while saturated (%0d, %0d)", saturated_grants[0],
                      saturated_grants[1]));
      threads_run = 1'b0;
      wait fork;
    end
    saturate = 1'b0;
    traffic_on = 1'b0;
    restricted = 1'b0;
    for (int k = 0; k < HOT; k++) in_set[hot_id[k]] = 1'b0;
  endtask

  // Reset in mid-traffic, with a CNT_CMD write and an engine clear in the
  // first cycle after it.
  // Review case R7 for the counters: a word is scrubbed while results for
  // it are counted in every cycle but the bubble, which is where the scrub
  // goes. The burst starts a given number of cycles before the scrub comes
  // due, so that counts sit on both sides of the scrub in the pipeline at
  // every distance. Every count must survive, by the bench model.
  task automatic test_scrub_under_counts();
    int landed = 0;
    for (int lead = 0; lead < 12; lead++) begin
      int id;
      int burst_start;
      int scrub_at = -1;
      do id = (int'(dut.scrub_addr) + 1 + $urandom_range(2)) % WORDS;
      while (in_set[id] || quarantine[id] || host_active[id] || ded_allowed[id]);
      if (lead % 2 == 0) inject_single(id);
      while (!(dut.scrub_addr == DNB_RID_W'(id) && int'(dut.scrub_timer) == 63 - lead)) begin
        @(negedge clk);
        if (dut.scrub_addr == DNB_RID_W'((id + 1) % WORDS)) break;
      end
      burst_start = cycle;
      fork
        directed_results(id, 28, -1, 1'b1);
        while (directed_left > 0 || scrub_at < 0) begin
          @(negedge clk);
          #SAMPLE;
          if (dut.grant_scrub && dut.addr_p0 == DNB_RID_W'(id)) scrub_at = cycle;
          if (cycle - burst_start > 200) break;
        end
      join
      if (scrub_at > burst_start && directed_left == 0) landed++;
      counter_exact(id, 1'b0, 2'b00, 1'b1);
      sec_allowed[id] = 1'b0;
    end
    check(landed >= 8, $sformatf("only %0d of 12 scrubs landed inside their burst", landed));
    $display("tb_hc: %0d of 12 counter scrubs made inside a burst of counts to the same word",
             landed);
  endtask

  task automatic test_reset(int run_cycles);
    longint unsigned pkt, bytes;
    logic [1:0] status;
    int sweep_start;
    traffic_on  = 1'b1;
    threads_run = 1'b1;
    fork
      begin
        fork
          host_thread();
          engine_thread();
        join
      end
      begin
        repeat (run_cycles) @(negedge clk);
        #2;
        rst_n = 1'b0;
      end
    join_any
    disable fork;
    threads_run = 1'b0;
    traffic_on  = 1'b0;
    rb_valid    = 1'b0;
    rb_write    = 1'b0;
    ue_req      = 1'b0;
    directed_left = 0;
    model_reset();
    repeat (3) @(negedge clk);
    check(!rb_ready && !clear_ack && !hc_init_done && !err_valid, "outputs active in reset");

    rst_n = 1'b1;
    sweep_start = cycle;
    fork
      counter_cmd(hot_id[2], 1'b1, 1'b1, pkt, bytes, status);
      engine_clear(hot_id[3], 1'b1);
      begin
        while (!hc_init_done) @(negedge clk);
        check(cycle - sweep_start == SWEEP_CYCLES,
              $sformatf("sweep ended after %0d cycles", cycle - sweep_start));
      end
    join
    check(pkt == 0 && bytes == 0 && status == 0, "count after reset not zero");
  endtask

  task automatic final_check();
    int mismatches = 0;
    traffic_on = 1'b0;
    repeat (16) @(negedge clk);
    for (int id = 0; id < WORDS; id++) begin
      longint unsigned pkt, bytes;
      logic [1:0] status;
      longint unsigned want_pkt = (base_pkt[id] + counted_pkt[id]) & PKT_MASK;
      longint unsigned want_byte = (base_byte[id] + counted_byte[id]) & BYTE_MASK;
      counter_cmd(id, 1'b1, 1'b0, pkt, bytes, status);
      check(status == 2'b00 || (status == 2'b01 && sec_allowed[id]),
            $sformatf("rule %0d final status %b", id, status));
      if (((cleared_pkt[id] + 0) & PKT_MASK) != want_pkt ||
          ((cleared_byte[id] + 0) & BYTE_MASK) != want_byte) begin
        mismatches++;
        fail($sformatf("rule %0d: cleared %0d/%0d, model total %0d/%0d", id, cleared_pkt[id],
                       cleared_byte[id], want_pkt, want_byte));
      end
      checks++;
    end
    $display("tb_hc: final read-and-clear of %0d rule IDs, %0d mismatches", WORDS, mismatches);
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================
  initial begin
    logic [31:0] rdata;
    int sweep_start;

    model_reset();
    for (int id = 0; id < WORDS; id++) begin
      wrapped_pkt[id]  = 1'b0;
      wrapped_byte[id] = 1'b0;
      sec_allowed[id] = 1'b0;
      ded_allowed[id] = 1'b0;
      in_set[id]      = 1'b0;
    end
    for (int k = 0; k < HOT; k++) hot_id[k] = 16 * k + 5;

    // Power-on, with a CNT_CMD write and a read during the sweep
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    sweep_start = cycle;
    repeat (20) @(negedge clk);
    bus_read(DNB_REG_CNT_STATUS, rdata);
    check(rdata == '0, "CNT_STATUS not zero after reset");
    counter_exact(7, 1'b1, 2'b00);
    check(ms_init_done, "CNT_CMD completed before the sweep ended");
    $display("tb_hc: sweep done, CNT_CMD of the sweep answered at cycle %0d", cycle - sweep_start);

    test_window_rules();
    test_lengths(100);
    test_wrap(101);
    preload(hot_id[0], PKT_MASK - 40, 0);
    preload(hot_id[1], 1000, BYTE_MASK - 3_000_000);

    random_phase(20000, 1'b1);
    repeat (16) @(negedge clk);
    check(wrapped_pkt[hot_id[0]] && wrapped_byte[hot_id[1]], "hot counts did not wrap");

    traffic_on = 1'b1;
    test_single(200);
    test_double(201, 1'b0);
    test_double(202, 1'b1);
    random_phase(10000, 1'b1);

    test_scrub_pass(1'b0);
    $display("tb_hc: scrub pass of %0d words took %0d cycles (%0.2f ms at 64 MHz, limit 2 ms)",
             WORDS, scrub_pass_cycles, scrub_pass_cycles / 64000.0);
    test_scrub_pass(1'b1);
    $display("tb_hc: saturated scrub pass took %0d cycles (%0.2f ms at 64 MHz, limit 2 ms), %0d host and %0d engine grants",
             scrub_pass_cycles, scrub_pass_cycles / 64000.0, saturated_grants[0],
             saturated_grants[1]);
    test_scrub_under_counts();

    test_reset($urandom_range(3000, 500));
    random_phase(8000, 1'b0);
    final_check();

    // Coverage of the pipeline distances
    for (int k = 1; k < 4; k++) begin
      check(cover_before[k] > 0, $sformatf("no result %0d cycles before a host read of its ID", k));
      check(cover_after[k] > 0, $sformatf("no result %0d cycles after a host read of its ID", k));
    end
    for (int k = 0; k < 3; k++) check(cover_fwd[k] > 0, $sformatf("no forward from P%0d", k + 3));

    $display("tb_hc: %0d results (%0d bytes), %0d CNT_CMD (%0d with CLEAR), %0d engine clears",
             total_results, total_bytes, cmd_count, clear_count, engine_clears);
    $display("tb_hc: CNT_CMD took at most %0d cycles (limit %0d), engine clear at most %0d",
             max_cmd_cycles, CMD_LIMIT, clear_cycles_max);
    $display("tb_hc: %0d single upsets in traffic, forwards P3 %0d P4 %0d P5 %0d",
             sec_injected, cover_fwd[0], cover_fwd[1], cover_fwd[2]);
    $display("tb_hc: results 1..3 cycles before a host read of their ID %0d %0d %0d, after %0d %0d %0d",
             cover_before[1], cover_before[2], cover_before[3], cover_after[1], cover_after[2],
             cover_after[3]);
    check(max_cmd_cycles <= CMD_LIMIT, $sformatf("CNT_CMD took %0d cycles", max_cmd_cycles));
    $display("tb_hc: %0d checks, %0d errors", checks, errors);
    if (errors != 0) $fatal(1, "tb_hc: %0d errors", errors);
    $finish;
  end

endmodule
