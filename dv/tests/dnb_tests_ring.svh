// =============================================================================
// dnb_tests_ring.svh : ring errors, wrap, backpressure and reset
// =============================================================================

// =============================================================================
// Helpers
// =============================================================================
localparam bit [1:0] RING_RESP_SLVERR = 2'b10;
localparam bit [1:0] RING_RESP_DECERR = 2'b11;

task automatic ring_status(output bit [31:0] status);
  apb.read_ok(DNB_REG_RING_STATUS, status);
endtask

// Poll RING_STATUS until HALTED is as wanted
task automatic ring_wait_halted(bit halted, string what, int max_cycles = 20000);
  bit [31:0] status;
  longint start;
  start = kif.cycle;
  do begin
    ring_status(status);
    if (kif.cycle - start > max_cycles) begin
      check(0, $sformatf("%s: RING_STATUS.HALTED not %0b after %0d cycles", what, halted,
                         max_cycles));
      return;
    end
  end while (status[DNB_RSTAT_HALTED] != halted);
endtask

task automatic ring_expect_error(bit channel, bit [1:0] resp, int ring_index, bit [39:0] addr,
                                 string what);
  bit [31:0] info;
  bit [31:0] lo;
  bit [31:0] hi;
  bit [31:0] expected;
  expected = '0;
  expected[DNB_RERR_CHANNEL]    = channel;
  expected[DNB_RERR_RESP+:2]    = resp;
  expected[DNB_RERR_INDEX+:10]  = 10'(ring_index);
  apb.read_ok(DNB_REG_RING_ERR_INFO, info);
  apb.read_ok(DNB_REG_RING_ERR_ADDR_LO, lo);
  apb.read_ok(DNB_REG_RING_ERR_ADDR_HI, hi);
  check(info == expected, $sformatf("%s: RING_ERR_INFO 0x%08h, expected 0x%08h", what, info,
                                    expected));
  check({hi[7:0], lo} == addr && hi[31:8] == '0, $sformatf(
        "%s: RING_ERR_ADDR 0x%02h_%08h, expected 0x%010h", what, hi, lo, addr));
endtask

// No fetch and no completion write for a while. A fetch of one record ahead
// may be allowed.
task automatic ring_expect_quiet(int cycles, string what, bit allow_fetch = 1'b0);
  int unsigned fetches;
  int unsigned writes;
  ring.observe();
  fetches = ring.fetches;
  writes = ring.cpl_writes;
  repeat (cycles) @(posedge clk);
  ring.observe();
  check((allow_fetch || (ring.fetches == fetches && axi.arvalid !== 1'b1)) &&
        ring.cpl_writes == writes && axi.awvalid !== 1'b1, $sformatf("%s: %0d fetches and %0d completion writes", what,
                                        ring.fetches - fetches, ring.cpl_writes - writes));
endtask

// A random rule that overlaps no entry of its profile, drawn again until it
// does. Such a rule is placed whenever its entries fit the free positions,
// so its INSERT must end OK whatever the layout.
function automatic dnb_rule_t ring_clear_rule(dnb_stimulus stim, int profile, int ranges,
                                              string what);
  dnb_rule_t r;
  int rule_id;
  int reason;
  int entries;
  rule_id = take_rule_id();
  for (int attempt = 0; attempt < 500; attempt++) begin
    r = rules_random_rule(stim, profile, rule_id, ranges, 1'b0);
    if (dnb_model_cmd_check(rule_record(DNB_CMD_INSERT, r), reason, entries) == DNB_CS_OK &&
        dnb_model_cmd_overlaps(rule_record(DNB_CMD_INSERT, r)) == 0)
      return r;
  end
  check(0, $sformatf("%s: no rule of profile %0d drawn in 500 tries that the model accepts and that overlaps no entry",
                     what, profile));
  return r;
endfunction

// =============================================================================
// ring_errors
// =============================================================================
task automatic test_ring_errors();
  dnb_stimulus stim;
  bit [39:0] addr;
  bit [31:0] data;
  int cmd;
  int slot;
  int first;

  stim = new();
  shuffle_rule_ids();
  rules_setup(16'hfa55, 8, 8);
  rules_place_check();
  rules_traffic_start(stim);
  apb.write_ok(DNB_REG_INT_ENABLE, 32'h1 << DNB_INT_RING_ERROR);
  for (int i = 0; i < 3; i++) begin
    dnb_rule_t r;
    r = ring_clear_rule(stim, stim.pick(3), 1, "rule before the errors");
    rules_command(DNB_CMD_INSERT, r, cmd);
    rules_expect(cmd, DNB_CS_OK, DNB_CR_NONE, "rule before the errors");
  end
  apb.read_ok(DNB_REG_INT_STATUS, data);
  check(data[DNB_INT_CPL] && !data[DNB_INT_RING_ERROR], "INT_STATUS.CPL set by the completions");

  // Error on a fetch: the record is not executed and CMD_CONS stays on it
  slot = ring.cmd_prod;
  addr = ring.cmd_base + 40'(DNB_CMD_BYTES * slot);
  axi.add_fault(1'b0, addr, addr, RING_RESP_SLVERR, 1);
  first = ring.record.size();
  begin
    dnb_rule_t r;
    r = ring_clear_rule(stim, DNB_PROF_IPV4, 1, "command of the failed fetch");
    ring.post(rule_record(DNB_CMD_INSERT, r), cmd);
    rules_known[int'(r.rule_id)] = r;
  end
  ring_wait_halted(1'b1, "fetch error");
  ring_expect_error(1'b0, RING_RESP_SLVERR, slot, addr, "fetch error");
  apb.read_ok(DNB_REG_CMD_CONS, data);
  check(data == 32'(slot), $sformatf("CMD_CONS %0d after the failed fetch, expected %0d", data,
                                     slot));
  apb.read_ok(DNB_REG_INT_STATUS, data);
  check(data[DNB_INT_RING_ERROR], "INT_STATUS.RING_ERROR after the fetch error");
  check(rif.irq === 1'b1, "irq with RING_ERROR enabled");

  // Halted: a command posted now is not fetched and nothing completes
  begin
    dnb_rule_t r;
    r = ring_clear_rule(stim, DNB_PROF_EGRESS, 1, "command posted after the fetch error");
    ring.post(rule_record(DNB_CMD_INSERT, r), cmd);
    rules_known[int'(r.rule_id)] = r;
  end
  ring_expect_quiet(600, "halted after a fetch error");
  check(ring.completed == first && !ring.completion_ready(), "no completion while halted");
  apb.read_ok(DNB_REG_CMD_CONS, data);
  check(data == 32'(slot), "CMD_CONS stays while halted");

  // RESTART fetches again from CMD_CONS
  apb.write_ok(DNB_REG_INT_STATUS, 32'h1 << DNB_INT_RING_ERROR);
  apb.write_ok(DNB_REG_RING_CTRL, 32'h1 << DNB_RCTRL_RESTART);
  ring_status(data);
  check(!data[DNB_RSTAT_HALTED], "HALTED clear after RESTART");
  ring.collect_all();
  rules_expect(first, DNB_CS_OK, DNB_CR_NONE, "command of the failed fetch, after RESTART");
  rules_expect(first + 1, DNB_CS_OK, DNB_CR_NONE, "command posted while halted");
  ring_expect_error(1'b0, RING_RESP_SLVERR, slot, addr, "error information after RESTART");
  check(rif.irq === 1'b0, "irq low after RING_ERROR was cleared");

  // Error on a completion write: the effect stays and the record is written
  // again after RESTART. RING_ERR_INFO is taken to name the completion slot.
  slot = ring.cpl_cons;
  addr = ring.cpl_base + 40'(DNB_CPL_BYTES * slot);
  axi.add_fault(1'b1, addr, addr, RING_RESP_DECERR, 1);
  first = ring.record.size();
  begin
    dnb_rule_t r;
    r = ring_clear_rule(stim, DNB_PROF_IPV4, 2, "command of the failed completion write");
    r.prio = 0;
    ring.post(rule_record(DNB_CMD_INSERT, r), cmd);
    rules_known[int'(r.rule_id)] = r;
  end
  ring_wait_halted(1'b1, "completion write error");
  ring_expect_error(1'b1, RING_RESP_DECERR, slot, addr, "completion write error");
  apb.read_ok(DNB_REG_CPL_PROD, data);
  check(data[9:0] == 10'(slot), $sformatf("CPL_PROD %0d stays on the failed slot %0d", data[9:0],
                                          slot));
  check(!ring.completion_ready(), "failed completion not in memory");
  begin
    dnb_rule_t r;
    r = ring_clear_rule(stim, DNB_PROF_IPV6, 1, "command posted after the completion error");
    ring.post(rule_record(DNB_CMD_INSERT, r), cmd);
    rules_known[int'(r.rule_id)] = r;
  end
  ring_expect_quiet(600, "halted after a completion write error");
  apb.write_ok(DNB_REG_RING_CTRL, 32'h1 << DNB_RCTRL_RESTART);
  ring.collect_all();
  rules_expect(first, DNB_CS_OK, DNB_CR_NONE, "command whose completion write failed");
  rules_expect(first + 1, DNB_CS_OK, DNB_CR_NONE, "command posted while halted");
  ring.check_cpl_prod();
  apb.read_ok(DNB_REG_INT_STATUS, data);
  check(data[DNB_INT_RING_ERROR], "INT_STATUS.RING_ERROR after the completion error");

  // RESTART while not halted does nothing
  apb.write_ok(DNB_REG_RING_CTRL, 32'h1 << DNB_RCTRL_RESTART);
  ring_status(data);
  check(!data[DNB_RSTAT_HALTED], "RESTART while running");
  apb.write_ok(DNB_REG_INT_STATUS, 32'h3ff);
  apb.write_ok(DNB_REG_INT_ENABLE, 32'h0);
  rules_traffic_stop();
  sb.settle();
  rules_report("ring_errors");
  check(ring.fetch_errors == 1 && ring.write_errors == 1, "one fetch and one write error seen");
endtask

// =============================================================================
// ring_wrap
// =============================================================================
task automatic test_ring_wrap();
  dnb_stimulus stim;
  bit [127:0] taken[$];
  bit [31:0] data;
  int commands;
  int cmd;
  int writes;

  stim = new();
  shuffle_rule_ids();
  commands = plusarg_int("CMDS", 24);
  rules_setup(16'hfa55, 3, 2);
  axi.ready_percent = 60;
  axi.valid_percent = 60;
  rules_traffic_start(stim);

  // Rings of three and two records wrap many times
  for (int i = 0; i < commands; i++) begin
    dnb_rule_t r;
    r = rules_random_rule(stim, stim.pick(3), take_rule_id(), stim.pick(2), 1'b0);
    ring.post(rule_record(stim.chance(70) || rules_known.size() == 0 ? DNB_CMD_INSERT :
                          DNB_CMD_MODIFY, r), cmd);
    rules_known[int'(r.rule_id)] = r;
    if (ring.outstanding() >= 2) ring.collect(ring.completed + 1);
  end
  ring.collect_all();
  ring.check_cpl_prod();

  // A full completion ring stalls the block until the host consumes
  rules_rings(8, 4);
  ring.auto_consume = 1'b0;
  for (int i = 0; i < 6; i++) begin
    dnb_rule_t r;
    r = rules_random_rule(stim, DNB_PROF_IPV4, take_rule_id(), 1, 1'b0);
    ring.post(rule_record(DNB_CMD_INSERT, r), cmd);
    rules_known[int'(r.rule_id)] = r;
  end
  ring.collect(ring.completed + 3);
  for (int s = 0; s < 3; s++) taken.push_back(ring.cpl_word(s));
  ring_expect_quiet(1500, "completion ring full", 1'b1);
  writes = ring.cpl_writes;
  ring_status(data);
  check(data[DNB_RSTAT_CPL_WAIT], "RING_STATUS.CPL_WAIT while the completion ring is full");
  check(ring.cpl_word(3) == '0, "slot before CPL_CONS not written");
  foreach (taken[s]) check(ring.cpl_word(s) == taken[s], $sformatf("completion %0d kept", s));

  // One record consumed lets exactly one more completion in
  apb.write_ok(DNB_REG_CPL_CONS, 32'd1);
  ring.collect(ring.completed + 1);
  ring_expect_quiet(800, "completion ring full again", 1'b1);
  check(ring.cpl_writes == writes + 1, "one completion after one record was consumed");
  check(ring.cpl_word(1) == taken[1] && ring.cpl_word(2) == taken[2],
        "unconsumed completions kept");
  ring_status(data);
  check(data[DNB_RSTAT_CPL_WAIT], "CPL_WAIT again");

  // Release the rest
  ring.auto_consume = 1'b1;
  apb.write_ok(DNB_REG_CPL_CONS, 32'(ring.cpl_cons));
  ring.collect_all();
  ring.check_cpl_prod();
  ring_status(data);
  check(!data[DNB_RSTAT_CPL_WAIT], "CPL_WAIT clear once the ring drained");
  rules_traffic_stop();
  sb.settle();
  rules_report("ring_wrap");
endtask

// =============================================================================
// reset_cmd
// =============================================================================
// Reset while a 900-entry INSERT runs, with keys in flight. After the sweep
// a key and an APB access are served in the first cycle, the rings are off
// and the rule table is empty.
task automatic test_reset_cmd();
  dnb_stimulus stim;
  dnb_rule_t big;
  dnb_rule_t first_rule;
  bit [31:0] data;
  bit slverr;
  longint accepted;
  longint apb_start;
  int cmd;
  int bad;

  stim = new();
  shuffle_rule_ids();
  rules_setup(16'h5555, 8, 8);
  rules_traffic_start(stim);
  first_rule = rules_random_rule(stim, DNB_PROF_IPV4, take_rule_id(), 1, 1'b0);
  rules_command(DNB_CMD_INSERT, first_rule, cmd);
  rules_expect(cmd, DNB_CS_OK, DNB_CR_NONE, "rule before the reset");

  big = rule_any(DNB_PROF_IPV4, 1, take_rule_id(), 1'b0, 32'h0000_0777);
  big.src_lo = 16'd1;
  big.src_hi = 16'd65534;
  big.dst_lo = 16'd1;
  big.dst_hi = 16'd65534;
  ring.post(rule_record(DNB_CMD_INSERT, big), cmd);
  while (sb.fetch_at[cmd] < 0) @(posedge clk);
  repeat (2000 + stim.pick(2000)) @(posedge clk);
  check(ring.completed == cmd, "the 900-entry INSERT still runs at the reset");

  // Reset with keys in flight
  rules_stop = 1'b1;
  wait (!rules_running);
  rst_n = 1'b0;
  apb.idle();
  bad = 0;
  for (int n = 0; n < 8; n++) begin
    @(posedge clk);
    if (n == 5) rst_n <= 1'b1;
    #1;
    if (kif.ready !== 1'b0 || aif.pready !== 1'b0 || rif.valid !== 1'b0 || axi.arvalid !== 1'b0 ||
        axi.awvalid !== 1'b0 || axi.wvalid !== 1'b0)
      bad++;
  end
  check(bad == 0, $sformatf("outputs not quiet in %0d cycles of reset", bad));
  dnb_model_reset();
  sb.reset_windows();
  ring.reset_state();
  rules_known.delete();
  cfg_profile_en = '0;
  cfg_bank_bind  = '0;
  cfg_failsafe   = DNB_FAILSAFE_RESET[5:0];
  writer.staged_known = 1'b0;

  // A key held through the sweep and an APB read in the first cycle after it
  watch_first_ready();
  fork
    sweep_key(stim, accepted);
  join_none
  wait (first_ready_edge > 0);
  apb_start = kif.cycle;
  apb.read(DNB_REG_ID, data, slverr);
  check(!slverr && data == DNB_ID_VALUE && kif.cycle == apb_start + 2, $sformatf(
        "ID read started on the first edge after the sweep: 0x%08h pslverr %0b in %0d cycles",
        data, slverr, kif.cycle - apb_start));
  wait (drv != null && drv.accepted > 0 && drv.first_accept >= 0);
  check(drv.first_accept == first_ready_edge, $sformatf(
        "key held through the sweep accepted on edge %0d, key_ready first high on edge %0d",
        drv.first_accept, first_ready_edge));
  drain();

  // Rings off and empty, rule table swept
  apb.read_ok(DNB_REG_CMD_SIZE, data);
  check(data == 0, "CMD_SIZE 0 after reset");
  apb.read_ok(DNB_REG_CPL_PROD, data);
  check(data == 32'h1 << DNB_CPL_PROD_PHASE, "CPL_PROD after reset");
  apb.read_ok(DNB_REG_RING_STATUS, data);
  check(data == 0, "RING_STATUS after reset");
  apb.read_ok(DNB_REG_CMD_CONS, data);
  check(data == 0, "CMD_CONS after reset");
  rules_setup(16'h5555, 8, 8);
  rules_traffic_start(stim);
  rules_command(DNB_CMD_INSERT, first_rule, cmd);
  rules_expect(cmd, DNB_CS_OK, DNB_CR_NONE, "rule inserted again after the reset");
  first_rule.rule_id = big.rule_id;
  rules_command(DNB_CMD_INSERT, first_rule, cmd);
  rules_expect(cmd, DNB_CS_OK, DNB_CR_NONE, "ID of the INSERT cut by the reset is free");
  rules_traffic_stop();
  sb.settle();
  rules_report("reset_cmd");
endtask
