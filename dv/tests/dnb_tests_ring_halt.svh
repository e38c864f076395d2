// =============================================================================
// dnb_tests_ring_halt.svh : completions held by a ring halt
// =============================================================================

// =============================================================================
// Constants and bus log
// =============================================================================
localparam int       RHT_RECORDS      = 8;
localparam int       RHT_ENTRIES      = 30;
localparam int       RHT_AFTER_HALT   = 3000;
localparam int       RHT_WAIT_CYCLES  = 20000;
localparam int       RHT_PAUSE_CYCLES = 64;
localparam int       RHT_APB_CYCLES   = 2000;
localparam int       RHT_QUIET_CYCLES = 600;
localparam int       RHT_PROBE_KEYS   = 48;
localparam bit [1:0] RHT_OKAY         = 2'b00;
localparam bit [1:0] RHT_DECERR       = 2'b11;

// The B response of the first completion is held this long, so that the
// second command has surely started when the write fails
localparam int       RHT_B_HOLD       = 64;

// In a RESTART while paused, each held completion's B response is held this
// long after its write address, so that the refused accesses fall between
// the RESTART and the last response
localparam int       RHT_RESTART_HOLD = 200;

// Recoveries of ring_halt_two_cpl
localparam int       RHT_RING_MOVED   = 0;
localparam int       RHT_IN_PLACE     = 1;
localparam int       RHT_PAUSED       = 2;

// Bursts on the AXI4 port since the case began, in handshake order
longint    rht_aw_cycle[$];
bit [39:0] rht_aw_addr[$];
bit [15:0] rht_w_tag[$];
longint    rht_b_cycle[$];
bit [1:0]  rht_b_resp[$];
longint    rht_ar_cycle[$];
bit [39:0] rht_ar_addr[$];
longint    rht_r_end[$];
bit        rht_watching = 1'b0;

task automatic rht_watch();
  bit first_beat;
  first_beat = 1'b1;
  forever begin
    @(posedge clk);
    if (rst_n !== 1'b1) begin
      first_beat = 1'b1;
      continue;
    end
    if (axi.awvalid === 1'b1 && axi.awready === 1'b1) begin
      rht_aw_cycle.push_back(kif.cycle);
      rht_aw_addr.push_back(axi.awaddr);
    end
    if (axi.wvalid === 1'b1 && axi.wready === 1'b1) begin
      if (first_beat) rht_w_tag.push_back(axi.wdata[DNB_CPLF_TAG+:16]);
      first_beat = axi.wlast === 1'b1;
    end
    if (axi.bvalid === 1'b1 && axi.bready === 1'b1) begin
      rht_b_cycle.push_back(kif.cycle);
      rht_b_resp.push_back(axi.bresp);
    end
    if (axi.arvalid === 1'b1 && axi.arready === 1'b1) begin
      rht_ar_cycle.push_back(kif.cycle);
      rht_ar_addr.push_back(axi.araddr);
    end
    if (axi.rvalid === 1'b1 && axi.rready === 1'b1 && axi.rlast === 1'b1)
      rht_r_end.push_back(kif.cycle);
  end
endtask

function automatic void rht_clear_log();
  rht_aw_cycle.delete();
  rht_aw_addr.delete();
  rht_w_tag.delete();
  rht_b_cycle.delete();
  rht_b_resp.delete();
  rht_ar_cycle.delete();
  rht_ar_addr.delete();
  rht_r_end.delete();
endfunction

function automatic int rht_reads_since(longint from);
  int n;
  n = 0;
  foreach (rht_ar_cycle[i]) if (rht_ar_cycle[i] > from) n++;
  return n;
endfunction

// =============================================================================
// Steps
// =============================================================================
// Rings of eight records, every bank on IPv4, a key offered in every cycle,
// and every write burst to the completion ring answered with DECERR
task automatic rht_setup(dnb_stimulus stim, bit code_tables);
  if (!rht_watching) begin
    rht_watching = 1'b1;
    fork
      rht_watch();
    join_none
  end
  if (!rve_watch_started) begin
    rve_watch_started = 1'b1;
    fork
      rve_watch();
    join_none
  end
  rve_hits.delete();
  rve_buf_uses = 0;
  rve_active = rve_empty_tables();
  rve_idle = rve_empty_tables();
  rve_idle_known = 1'b1;
  axi.hold_b = 1'b0;
  axi.store.faults.delete();
  rules_setup(16'h5555, RHT_RECORDS, RHT_RECORDS);
  if (code_tables) rve_load_active(rve_start_tables());
  apb.write_ok(DNB_REG_INT_ENABLE, 32'h1 << DNB_INT_RING_ERROR);
  rules_traffic_start(stim);
  axi.add_fault(1'b1, ring.cpl_base, ring.cpl_base + 40'(DNB_CPL_BYTES * RHT_RECORDS - 1),
                RHT_DECERR, 1 << 20);
  rht_clear_log();
endtask

// IPv4 rule with its source port [1, 65534], kept apart from the others by
// its protocol
function automatic dnb_rule_t rht_rule(int protocol, string what);
  dnb_rule_t r;
  int reason;
  int entries;
  int status;
  r = rve_rule(DNB_PROF_IPV4, 8 + protocol % 8, take_rule_id(), protocol);
  r.src_lo = 16'd1;
  r.src_hi = 16'd65534;
  status = dnb_model_cmd_check(rule_record(DNB_CMD_INSERT, r), reason, entries);
  check(status == DNB_CS_OK && entries == RHT_ENTRIES && rule_expansion(r) == RHT_ENTRIES,
        $sformatf("%s: the model gives status %0d and %0d entries, the testbench %0d entries",
                  what, status, entries, rule_expansion(r)));
  return r;
endfunction

// Command register access with a cycle bound. A transfer that never ends
// stops the test, because the APB port stays taken.
task automatic rht_apb(bit write, bit [11:0] addr, bit [31:0] wdata, string what,
                       output bit [31:0] rdata, output bit slverr);
  bit done;
  bit [31:0] got;
  bit refused;
  longint start;
  done = 1'b0;
  fork
    begin
      apb.transfer(write, addr, wdata, 4'hf, got, refused);
      done = 1'b1;
    end
  join_none
  start = kif.cycle;
  while (!done && kif.cycle - start < RHT_APB_CYCLES) @(posedge clk);
  if (!done) rve_abort($sformatf("%s: apb_pready still low %0d cycles into the access", what,
                                 RHT_APB_CYCLES));
  rdata = got;
  slverr = refused;
endtask

task automatic rht_wait_first_write(string what);
  longint start;
  start = kif.cycle;
  while (rht_aw_cycle.size() == 0 || rht_w_tag.size() == 0) begin
    @(posedge clk);
    if (kif.cycle - start > RHT_WAIT_CYCLES)
      rve_abort($sformatf("%s: no completion write %0d cycles after CMD_PROD", what,
                          RHT_WAIT_CYCLES));
  end
endtask

task automatic rht_wait_halted(string what);
  bit [31:0] status;
  longint start;
  start = kif.cycle;
  do begin
    ring_status(status);
    if (kif.cycle - start > RHT_WAIT_CYCLES)
      rve_abort($sformatf("%s: RING_STATUS.HALTED not set %0d cycles after the B response was released",
                          what, RHT_WAIT_CYCLES));
  end while (!status[DNB_RSTAT_HALTED]);
endtask

// The halt of the first completion write, at slot 0 of the ring
task automatic rht_expect_halt(int cmd, string what);
  bit [31:0] data;
  check(rht_aw_cycle.size() == 1 && rht_b_cycle.size() == 1, $sformatf(
        "%s: %0d completion writes and %0d B responses at the halt, expected one", what,
        rht_aw_cycle.size(), rht_b_cycle.size()));
  check(rht_aw_addr[0] == ring.cpl_base && rht_w_tag[0] == ring.tag[cmd] &&
        rht_b_resp[0] == RHT_DECERR, $sformatf(
        "%s: first completion write at 0x%010h with tag 0x%04h and response %0d, expected 0x%010h, 0x%04h and DECERR",
        what, rht_aw_addr[0], rht_w_tag[0], rht_b_resp[0], ring.cpl_base, ring.tag[cmd]));
  apb.read_ok(DNB_REG_INT_STATUS, data);
  check(data[DNB_INT_RING_ERROR] && rif.irq === 1'b1, {what, ": INT_STATUS.RING_ERROR and irq set"});
  ring_expect_error(1'b1, RHT_DECERR, 0, ring.cpl_base, what);
  apb.read_ok(DNB_REG_CPL_PROD, data);
  check(data == 32'h1 << DNB_CPL_PROD_PHASE, $sformatf("%s: CPL_PROD 0x%08h, expected slot 0 phase 1",
                                                      what, data));
endtask

// Nothing outstanding and nothing issued since the halt
task automatic rht_expect_idle_bus(longint halt, string what);
  bit [31:0] status;
  ring_status(status);
  check(axi.reads_open == 0 && axi.aw_accepted == axi.b_accepted && axi.arvalid !== 1'b1 &&
        axi.awvalid !== 1'b1 && !status[DNB_RSTAT_FETCHING], $sformatf(
        "%s: a burst outstanding %0d cycles after the halt (%0d reads open, %0d AW and %0d B, FETCHING %0b)",
        what, RHT_AFTER_HALT, axi.reads_open, axi.aw_accepted, axi.b_accepted,
        status[DNB_RSTAT_FETCHING]));
  check(rht_aw_cycle.size() == 1 && rht_reads_since(halt) == 0, $sformatf(
        "%s: %0d completion writes and %0d reads issued while halted", what,
        rht_aw_cycle.size() - 1, rht_reads_since(halt)));
  check(status[DNB_RSTAT_HALTED], {what, ": still HALTED"});
endtask

// CTRL.PAUSE, then STATUS polled. PAUSED is set on the edge after its
// conditions first hold, and here only CTRL.PAUSE is missing, so the first
// poll must see it. The later polls only tell a late PAUSED from one that
// never sets.
task automatic rht_pause(string what, output bit paused, output longint seen);
  bit [31:0] status;
  longint start;
  int polls;
  apb.write_ok(DNB_REG_CTRL, 32'h1 << DNB_CTRL_PAUSE);
  start = kif.cycle;
  polls = 0;
  do begin
    apb.read_ok(DNB_REG_STATUS, status);
    polls++;
  end while (!status[DNB_STATUS_PAUSED] && kif.cycle - start < RHT_PAUSE_CYCLES);
  paused = status[DNB_STATUS_PAUSED];
  seen = kif.cycle;
  check(paused, $sformatf("%s: STATUS.PAUSED not set %0d cycles after CTRL.PAUSE (STATUS 0x%08h)",
                          what, kif.cycle - start, status));
  check(!paused || polls == 1, $sformatf(
        "%s: STATUS.PAUSED set only at poll %0d, %0d cycles after CTRL.PAUSE", what, polls,
        kif.cycle - start));
endtask

// A command whose completion the ring move dropped, given to the model as
// ended with OK. Its window of the scoreboard closes where PAUSED showed
// that no command was being executed.
task automatic rht_apply_dropped(int cmd, bit flipped, longint ended, string what);
  dnb_record_t rec;
  int status;
  int reason;
  int entries;
  rec = ring.record[cmd];
  if (rec[DNB_CMDF_OPCODE+:4] == DNB_CMD_REENCODE) begin
    ring.model_buffer(rec);
    status = dnb_model_reencode_check(rec, reason, entries);
    check(status == DNB_CS_OK, $sformatf("%s: the model refuses the REENCODE with status %0d reason %0d",
                                         what, status, reason));
    void'(dnb_model_reencode_apply(rec, int'(DNB_CS_OK) | (flipped ? 32'h10 : 32'h0), status,
                                   reason, entries));
    if (flipped) ring.hold_reencoded(rec);
    ring.reencodes++;
    if (flipped) ring.reencode_flips++;
  end else begin
    void'(dnb_model_cmd_apply(rec, 0, status, reason, entries));
    if (status == DNB_CS_OK) ring.held[int'(rec[DNB_CMDF_RULE_ID+:10])] = rec;
  end
  check(status == DNB_CS_OK, $sformatf("%s: command %0d ends with status %0d in the model", what,
                                       cmd, status));
  ring.model_status[cmd] = status;
  if (sb.cpl_aw_at[cmd] < 0) sb.cpl_aw_at[cmd] = ended;
  sb.applied = cmd + 1;
  ring.completed = cmd + 1;
endtask

// Keys built from a rule in place of the traffic, all with the source port
// given, or drawn from the rule where it is negative. Each result goes to
// the scoreboard, and the hits of the rule without error are counted.
task automatic rht_probe(dnb_stimulus stim, dnb_rule_t r, int src_ports[$],
                         ref dnb_packet_t packets[$], output int unsigned hits);
  int unsigned earlier;
  int id;
  id = int'(r.rule_id);
  rules_traffic_stop();
  earlier = rve_hits.exists(id) ? rve_hits[id] : 0;
  packets.delete();
  for (int n = 0; n < RHT_PROBE_KEYS; n++) begin
    dnb_packet_t p;
    p = stim.packet_from_rule(r, 1'b0);
    if (src_ports.size() > 0 && src_ports[n % src_ports.size()] >= 0)
      p.src_port = 16'(src_ports[n % src_ports.size()]);
    packets.push_back(p);
  end
  drv.drive(packets, 100, 16, 2);
  drain();
  hits = (rve_hits.exists(id) ? rve_hits[id] : 0) - earlier;
  rules_traffic_start(stim);
endtask

// Probe hits against those of the model's table after the given number of
// the case's commands
function automatic void rht_expect_hits(dnb_packet_t packets[$], dnb_rule_t r, int table_index,
                                        int unsigned hits, string what);
  int expected;
  expected = 0;
  foreach (packets[i]) begin
    dnb_expect_t x;
    x = sb.answer_at(packets[i], table_index);
    if (x.hit && !x.error && x.rule_id == r.rule_id) expected++;
  end
  check(expected > 0 && int'(hits) == expected, $sformatf(
        "%s: %0d of %0d keys hit rule %0d, the model's table %0d gives %0d", what, hits,
        packets.size(), r.rule_id, table_index, expected));
endfunction

// A completion ring of eight records at a new base that the memory accepts,
// written while paused
task automatic rht_move_ring(string what);
  bit [39:0] base;
  bit [39:0] old_base;
  bit [31:0] data;
  bit slverr;
  old_base = ring.cpl_base;
  do begin
    base = {8'($urandom_range(1, 254)), $urandom} & ~40'hf;
  end while ((base < ring.cmd_base + 40'(DNB_CMD_BYTES * ring.cmd_size) &&
              ring.cmd_base < base + 40'(DNB_CPL_BYTES * RHT_RECORDS)) ||
             (base < old_base + 40'(DNB_CPL_BYTES * RHT_RECORDS) &&
              old_base < base + 40'(DNB_CPL_BYTES * RHT_RECORDS)));
  for (int i = 0; i < 2 * RHT_RECORDS; i++) axi.store.write_word(base + 40'(8 * i), 64'h0);
  apb.write(DNB_REG_CPL_BASE_LO, base[31:0], slverr);
  check(!slverr, {what, ": CPL_BASE_LO write refused with PSLVERR"});
  apb.write(DNB_REG_CPL_BASE_HI, {24'h0, base[39:32]}, slverr);
  check(!slverr, {what, ": CPL_BASE_HI write refused with PSLVERR"});
  apb.write(DNB_REG_CPL_SIZE, 32'(RHT_RECORDS), slverr);
  check(!slverr, {what, ": CPL_SIZE write refused with PSLVERR"});
  apb.read_ok(DNB_REG_CPL_PROD, data);
  check(data == 32'h1 << DNB_CPL_PROD_PHASE, $sformatf(
        "%s: CPL_PROD 0x%08h after the ring move, expected slot 0 phase 1", what, data));
  apb.read_ok(DNB_REG_CPL_CONS, data);
  check(data == 0, $sformatf("%s: CPL_CONS %0d after the ring move", what, data));
  ring.cpl_base = base;
  ring.cpl_cons = 0;
  ring.phase = 1'b1;
endtask

// RESTART after the ring move. Nothing may be written until the next
// command, which must land in slot 0 of the new ring with phase tag 1.
task automatic rht_restart_moved(string what);
  bit [31:0] data;
  apb.write_ok(DNB_REG_CTRL, 32'h0);
  apb.write_ok(DNB_REG_RING_CTRL, 32'h1 << DNB_RCTRL_RESTART);
  ring_status(data);
  check(!data[DNB_RSTAT_HALTED], {what, ": HALTED clear after RESTART"});
  repeat (RHT_QUIET_CYCLES) @(posedge clk);
  check(rht_aw_cycle.size() == 1, $sformatf("%s: %0d completion writes after RESTART with nothing held",
                                            what, rht_aw_cycle.size() - 1));
endtask

task automatic rht_expect_moved_completion(int cmd, int dropped[2], string what);
  check(rht_aw_cycle.size() == 2, $sformatf("%s: %0d completion writes after the ring move, expected one",
                                            what, rht_aw_cycle.size() - 1));
  if (rht_aw_cycle.size() >= 2)
    check(rht_aw_addr[1] == ring.cpl_base && rht_w_tag[1] == ring.tag[cmd] &&
          rht_b_resp[1] == RHT_OKAY, $sformatf(
          "%s: completion written at 0x%010h with tag 0x%04h and response %0d, expected slot 0 at 0x%010h with tag 0x%04h",
          what, rht_aw_addr[1], rht_w_tag[1], rht_b_resp[1], ring.cpl_base, ring.tag[cmd]));
  foreach (rht_w_tag[i])
    if (i > 0)
      foreach (dropped[k])
        check(rht_w_tag[i] != ring.tag[dropped[k]], $sformatf(
              "%s: the dropped completion of command %0d written at 0x%010h", what, dropped[k],
              rht_aw_addr[i]));
  check(ring.completed == cmd + 1 && ring.result[cmd].phase == 1'b1, $sformatf(
        "%s: completion in slot 0 of the new ring with phase tag %0b", what,
        ring.result[cmd].phase));
  rules_expect(cmd, DNB_CS_OK, DNB_CR_NONE, what);
  ring.check_cpl_prod();
endtask

// STATUS.PAUSED with the edge that completed the read
task automatic rht_poll_paused(ref longint at[$], ref bit seen[$]);
  bit [31:0] status;
  apb.read_ok(DNB_REG_STATUS, status);
  at.push_back(kif.cycle);
  seen.push_back(status[DNB_STATUS_PAUSED]);
endtask

// A write that must be refused while PAUSED is clear
task automatic rht_expect_refused(bit [11:0] addr, bit [31:0] wdata, string name, string what,
                                  ref longint at[$], ref string names[$]);
  bit [31:0] unused;
  bit slverr;
  rht_apb(1'b1, addr, wdata, {what, ": ", name}, unused, slverr);
  at.push_back(kif.cycle);
  names.push_back(name);
  check(slverr, $sformatf("%s: %s accepted with PAUSED clear during the restart, expected PSLVERR",
                          what, name));
endtask

// Each held completion's B response kept back for RHT_RESTART_HOLD cycles
// after its write address. hold_b changes on the falling edge, because the
// memory samples it on the rising one, and it is set again as soon as the
// first response is offered, so that only that one goes out.
task automatic rht_hold_responses(int first_write, string what);
  longint start;
  for (int k = 0; k < 2; k++) begin
    start = kif.cycle;
    while (rht_aw_cycle.size() <= first_write + k) begin
      @(negedge clk);
      if (kif.cycle - start > RHT_WAIT_CYCLES) begin
        axi.hold_b = 1'b0;
        rve_abort($sformatf("%s: held completion %0d not written %0d cycles after %s", what, k,
                            RHT_WAIT_CYCLES, k == 0 ? "the RESTART" : "the first OKAY"));
      end
    end
    while (kif.cycle < rht_aw_cycle[first_write+k] + RHT_RESTART_HOLD) @(negedge clk);
    axi.hold_b = 1'b0;
    start = kif.cycle;
    while (axi.bvalid !== 1'b1) begin
      @(negedge clk);
      if (kif.cycle - start > RHT_WAIT_CYCLES)
        rve_abort($sformatf("%s: no B response offered for held completion %0d %0d cycles after its release",
                            what, k, RHT_WAIT_CYCLES));
    end
    axi.hold_b = k == 0;
  end
endtask

// =============================================================================
// ring_halt_two_cpl
// =============================================================================
// Two INSERTs posted together. The first completion write fails while the
// second INSERT runs, which ends while the rings are halted. Recovered once
// by moving the completion ring and, after a reset each, once in place and
// once in place with the engine paused.
task automatic rht_two_cpl_case(dnb_stimulus stim, int recovery);
  dnb_rule_t first;
  dnb_rule_t second;
  dnb_rule_t third;
  dnb_packet_t probe[$];
  bit [31:0] data;
  bit paused;
  longint halt;
  longint pause_seen;
  int unsigned hits;
  int cmd[3];
  int no_ports[$];
  int dropped[2];
  string what;

  case (recovery)
    RHT_RING_MOVED: what = "ring moved";
    RHT_IN_PLACE:   what = "restart in place";
    default:        what = "restart while paused";
  endcase
  rht_setup(stim, 1'b0);
  first = rht_rule(6, {what, ": first INSERT"});
  second = rht_rule(17, {what, ": second INSERT"});
  third = rht_rule(1, {what, ": third INSERT"});
  rules_known[int'(first.rule_id)] = first;
  rules_known[int'(second.rule_id)] = second;

  // Both records with one CMD_PROD write, the first B response held back
  axi.hold_b = 1'b1;
  ring.write_record(rule_record(DNB_CMD_INSERT, first), cmd[0]);
  ring.write_record(rule_record(DNB_CMD_INSERT, second), cmd[1]);
  ring.advance_prod();
  rht_wait_first_write(what);
  repeat (RHT_B_HOLD) @(posedge clk);
  axi.hold_b = 1'b0;

  // Halt on the DECERR
  rht_wait_halted(what);
  halt = rht_b_cycle[0];
  rht_expect_halt(cmd[0], what);
  check(rht_ar_addr.size() >= 2 && rht_ar_addr[1] == ring.cmd_base + 40'(DNB_CMD_BYTES) &&
        rht_ar_cycle[1] < halt, {what, ": second record fetched before the halt"});

  // The second INSERT ends while halted, then the pause
  while (kif.cycle < halt + RHT_AFTER_HALT) @(posedge clk);
  rht_expect_idle_bus(halt, what);
  rht_pause(what, paused, pause_seen);
  $display("%s: %s: first completion written on edge %0d, rings halted on edge %0d, PAUSED %0s on edge %0d",
           test_name, what, rht_aw_cycle[0], halt, paused ? "seen" : "not seen", pause_seen);

  if (recovery == RHT_RING_MOVED) begin
    if (!paused) begin
      apb.write_ok(DNB_REG_CTRL, 32'h0);
      $display("%s: %s: recovery not run, because the ring registers need PAUSED", test_name,
               what);
      rules_traffic_stop();
      sb.settle();
      return;
    end

    // Both commands ended, so the model takes them now
    rht_apply_dropped(cmd[0], 1'b0, pause_seen, what);
    rht_apply_dropped(cmd[1], 1'b0, pause_seen, what);
    rht_probe(stim, second, no_ports, probe, hits);
    rht_expect_hits(probe, second, 2, hits, {what, ": second INSERT while halted"});

    // New ring, RESTART, then a third command
    dropped = '{cmd[0], cmd[1]};
    rht_move_ring(what);
    rht_restart_moved(what);
    rules_known[int'(third.rule_id)] = third;
    ring.post(rule_record(DNB_CMD_INSERT, third), cmd[2]);
    ring.collect(cmd[2] + 1, RHT_WAIT_CYCLES);
    rht_expect_moved_completion(cmd[2], dropped, {what, ": third INSERT"});
    rht_probe(stim, first, no_ports, probe, hits);
    rht_expect_hits(probe, first, 3, hits, {what, ": first INSERT after recovery"});
    rht_probe(stim, second, no_ports, probe, hits);
    rht_expect_hits(probe, second, 3, hits, {what, ": second INSERT after recovery"});
  end else if (recovery == RHT_IN_PLACE) begin
    bit [39:0] fetch_addr;
    longint fetch_at;
    int first_write;

    // The second INSERT has ended, which keys from it show once the model has it
    rht_probe(stim, second, no_ports, probe, hits);
    apb.write_ok(DNB_REG_CTRL, 32'h0);

    // A third command waits while halted
    rules_known[int'(third.rule_id)] = third;
    ring.post(rule_record(DNB_CMD_INSERT, third), cmd[2]);
    ring_expect_quiet(RHT_QUIET_CYCLES, {what, ": halted with a command posted"});

    // RESTART with the memory accepting again
    axi.store.faults.delete();
    first_write = rht_aw_cycle.size();
    apb.write_ok(DNB_REG_RING_CTRL, 32'h1 << DNB_RCTRL_RESTART);
    ring_status(data);
    check(!data[DNB_RSTAT_HALTED], {what, ": HALTED clear after RESTART"});
    ring.collect(cmd[2] + 1, RHT_WAIT_CYCLES);
    rht_expect_hits(probe, second, 2, hits, {what, ": second INSERT while halted"});

    // Held completions in order at slots 0 and 1, then the third at slot 2
    check(rht_aw_cycle.size() == first_write + 3, $sformatf(
          "%s: %0d completion writes after RESTART, expected 3", what,
          rht_aw_cycle.size() - first_write));
    for (int k = 0; k < 3 && first_write + k < rht_aw_cycle.size(); k++)
      check(rht_aw_addr[first_write+k] == ring.cpl_base + 40'(DNB_CPL_BYTES * k) &&
            rht_w_tag[first_write+k] == ring.tag[cmd[k]] && rht_b_resp[first_write+k] == RHT_OKAY,
            $sformatf("%s: write %0d after RESTART at 0x%010h with tag 0x%04h and response %0d, expected slot %0d (0x%010h) with tag 0x%04h",
                      what, k, rht_aw_addr[first_write+k], rht_w_tag[first_write+k],
                      rht_b_resp[first_write+k], k, ring.cpl_base + 40'(DNB_CPL_BYTES * k),
                      ring.tag[cmd[k]]));
    for (int k = 0; k < 2; k++) begin
      rules_expect(cmd[k], DNB_CS_OK, DNB_CR_NONE, $sformatf("%s: held completion %0d", what, k));
      check(ring.result[cmd[k]].entries == 10'(RHT_ENTRIES) &&
            ring.result[cmd[k]].index == 10'(k) && ring.result[cmd[k]].phase == 1'b1,
            $sformatf("%s: held completion %0d with ENTRIES %0d, INDEX %0d and phase tag %0b", what,
                      k, ring.result[cmd[k]].entries, ring.result[cmd[k]].index,
                      ring.result[cmd[k]].phase));
    end
    rules_expect(cmd[2], DNB_CS_OK, DNB_CR_NONE, {what, ": third INSERT"});

    // Fetching resumed only after the last held completion's OKAY
    fetch_addr = ring.cmd_base + 40'(DNB_CMD_BYTES * ring.index[cmd[2]]);
    fetch_at = -1;
    foreach (rht_ar_addr[i])
      if (rht_ar_addr[i] == fetch_addr && rht_ar_cycle[i] > halt && fetch_at < 0)
        fetch_at = rht_ar_cycle[i];
    check(rht_b_cycle.size() >= first_write + 2 && fetch_at > rht_b_cycle[first_write+1],
          $sformatf("%s: third record fetched on edge %0d, the OKAY of the second held completion on edge %0d",
                    what, fetch_at, rht_b_cycle.size() >= first_write + 2 ? rht_b_cycle[first_write+1] : -1));
    ring.check_cpl_prod();
  end else begin
    bit [39:0] fetch_addr;
    bit [31:0] cmd_word;
    bit [31:0] staged_meta;
    bit [31:0] staged_bounds;
    bit [31:0] entry_status;
    bit [31:0] code_status;
    bit [31:0] cpl_base_lo;
    longint restart_at;
    longint resume_at;
    longint last_b;
    longint fetch_at;
    longint start;
    longint poll_at[$];
    bit poll_seen[$];
    longint refused_at[$];
    string refused_name[$];
    int first_write;
    int in_window;
    int first_after;
    int first_set;
    int set_in_window;
    bit timed_out;

    if (!paused) rve_abort({what, ": case not built, because RESTART must be written while PAUSED is set"});

    // The second INSERT has ended, which keys from it show once the model has it
    rht_probe(stim, second, no_ports, probe, hits);

    // A third command waits while halted and paused
    rules_known[int'(third.rule_id)] = third;
    ring.post(rule_record(DNB_CMD_INSERT, third), cmd[2]);
    ring_expect_quiet(RHT_QUIET_CYCLES, {what, ": halted and paused with a command posted"});

    // Registers that a direct read would load
    staged_meta = 32'h1abc_5a5a;
    staged_bounds = 32'hbeef_1234;
    apb.write_ok(DNB_REG_ENTRY_META, staged_meta);
    apb.write_ok(DNB_REG_CODE_BOUNDS, staged_bounds);
    apb.read_ok(DNB_REG_ENTRY_STATUS, entry_status);
    apb.read_ok(DNB_REG_CODE_STATUS, code_status);

    // RESTART with the memory accepting again and the responses held back
    axi.store.faults.delete();
    first_write = rht_aw_cycle.size();
    axi.hold_b = 1'b1;
    fork
      rht_hold_responses(first_write, what);
    join_none
    apb.write_ok(DNB_REG_RING_CTRL, 32'h1 << DNB_RCTRL_RESTART);
    restart_at = kif.cycle;

    // Polls and refused accesses while the held completions are written
    rht_poll_paused(poll_at, poll_seen);
    ring_status(data);
    check(!data[DNB_RSTAT_HALTED], {what, ": HALTED clear after RESTART"});
    rht_expect_refused(DNB_REG_CPL_SIZE, 32'(RHT_RECORDS / 2), "CPL_SIZE write", what,
                       refused_at, refused_name);
    rht_poll_paused(poll_at, poll_seen);
    rht_expect_refused(DNB_REG_CPL_BASE_LO, ring.cpl_base[31:0] ^ 32'h0000_1000,
                       "CPL_BASE_LO write", what, refused_at, refused_name);
    rht_poll_paused(poll_at, poll_seen);
    cmd_word = '0;
    cmd_word[DNB_ECMD_OP+:2] = DNB_ECMD_READ_ROW;
    rht_expect_refused(DNB_REG_ENTRY_CMD, cmd_word, "ENTRY_CMD READ_ROW", what, refused_at,
                       refused_name);
    rht_poll_paused(poll_at, poll_seen);
    cmd_word = '0;
    cmd_word[DNB_CCMD_ACTIVE] = 1'b1;
    rht_expect_refused(DNB_REG_CODE_CMD, cmd_word, "CODE_CMD read", what, refused_at,
                       refused_name);

    // Polled on until one poll falls after the edge that sets PAUSED again.
    // Without the last response every poll counts as made before it, and
    // the polls are checked before the run ends.
    start = kif.cycle;
    timed_out = 1'b0;
    do begin
      rht_poll_paused(poll_at, poll_seen);
      timed_out = kif.cycle - start > RHT_WAIT_CYCLES;
    end while (!timed_out && (rht_b_cycle.size() < first_write + 2 ||
                              poll_at[$] < rht_b_cycle[first_write+1] + 2));
    last_b = timed_out ? kif.cycle : rht_b_cycle[first_write+1];
    if (!timed_out)
      $display("%s: %s: RESTART on edge %0d, held completions answered on edges %0d and %0d",
               test_name, what, restart_at, rht_b_cycle[first_write], last_b);

    // PAUSED clear up to the edge after the last response, then set
    in_window = 0;
    set_in_window = 0;
    first_set = -1;
    first_after = -1;
    foreach (poll_at[i]) begin
      if (poll_at[i] <= last_b + 1) begin
        in_window++;
        if (poll_seen[i]) begin
          set_in_window++;
          if (first_set < 0) first_set = i;
        end
      end else if (first_after < 0) begin
        first_after = i;
        check(poll_seen[i], $sformatf(
              "%s: STATUS.PAUSED clear at the poll on edge %0d, the first after the last held B response on edge %0d",
              what, poll_at[i], last_b));
      end
    end
    check(set_in_window == 0, $sformatf(
          "%s: STATUS.PAUSED set at %0d of %0d polls after the RESTART on edge %0d, the first on edge %0d, with %0d of 2 held B responses accepted by edge %0d",
          what, set_in_window, in_window, restart_at, first_set >= 0 ? poll_at[first_set] : -1,
          rht_b_cycle.size() - first_write, last_b));
    if (first_after >= 0)
      $display("%s: %s: %0d STATUS polls up to edge %0d, %0d with PAUSED set, then PAUSED %0s at the poll on edge %0d",
               test_name, what, in_window, last_b + 1, set_in_window,
               poll_seen[first_after] ? "set" : "clear", poll_at[first_after]);
    check(in_window >= 5, $sformatf("%s: %0d STATUS polls before the last held B response, expected at least 5",
                                    what, in_window));
    foreach (refused_at[i])
      check(refused_at[i] <= last_b, $sformatf(
            "%s: %s ended on edge %0d, after the last held B response on edge %0d", what,
            refused_name[i], refused_at[i], last_b));
    if (timed_out)
      rve_abort($sformatf("%s: %0d of 2 held completions answered %0d cycles after the RESTART",
                          what, rht_b_cycle.size() - first_write, kif.cycle - restart_at));

    // Held completions in order at slots 0 and 1, each held back
    check(rht_aw_cycle.size() == first_write + 2 && rht_b_cycle.size() == first_write + 2,
          $sformatf("%s: %0d completion writes and %0d B responses after RESTART, expected 2",
                    what, rht_aw_cycle.size() - first_write, rht_b_cycle.size() - first_write));
    for (int k = 0; k < 2 && first_write + k < rht_aw_cycle.size(); k++) begin
      check(rht_aw_addr[first_write+k] == ring.cpl_base + 40'(DNB_CPL_BYTES * k) &&
            rht_w_tag[first_write+k] == ring.tag[cmd[k]] && rht_b_resp[first_write+k] == RHT_OKAY,
            $sformatf("%s: write %0d after RESTART at 0x%010h with tag 0x%04h and response %0d, expected slot %0d (0x%010h) with tag 0x%04h",
                      what, k, rht_aw_addr[first_write+k], rht_w_tag[first_write+k],
                      rht_b_resp[first_write+k], k, ring.cpl_base + 40'(DNB_CPL_BYTES * k),
                      ring.tag[cmd[k]]));
      check(rht_b_cycle[first_write+k] - rht_aw_cycle[first_write+k] >= RHT_RESTART_HOLD,
            $sformatf("%s: held completion %0d answered %0d cycles after its address, expected %0d or more",
                      what, k, rht_b_cycle[first_write+k] - rht_aw_cycle[first_write+k],
                      RHT_RESTART_HOLD));
    end
    ring.collect(cmd[1] + 1, RHT_WAIT_CYCLES);
    for (int k = 0; k < 2; k++) begin
      rules_expect(cmd[k], DNB_CS_OK, DNB_CR_NONE, $sformatf("%s: held completion %0d", what, k));
      check(ring.result[cmd[k]].entries == 10'(RHT_ENTRIES) &&
            ring.result[cmd[k]].index == 10'(k) && ring.result[cmd[k]].phase == 1'b1,
            $sformatf("%s: held completion %0d with ENTRIES %0d, INDEX %0d and phase tag %0b", what,
                      k, ring.result[cmd[k]].entries, ring.result[cmd[k]].index,
                      ring.result[cmd[k]].phase));
    end
    rht_expect_hits(probe, second, 2, hits, {what, ": second INSERT while halted"});

    // Nothing changed by the refused accesses
    apb.read_ok(DNB_REG_CPL_SIZE, data);
    check(data == 32'(RHT_RECORDS), $sformatf("%s: CPL_SIZE %0d after the refused write, expected %0d",
                                              what, data, RHT_RECORDS));
    cpl_base_lo = {ring.cpl_base[31:4], 4'h0};
    apb.read_ok(DNB_REG_CPL_BASE_LO, data);
    check(data == cpl_base_lo, $sformatf("%s: CPL_BASE_LO 0x%08h after the refused write, expected 0x%08h",
                                         what, data, cpl_base_lo));
    apb.read_ok(DNB_REG_ENTRY_META, data);
    check(data == staged_meta, $sformatf("%s: ENTRY_META 0x%08h after the refused READ_ROW, expected 0x%08h",
                                         what, data, staged_meta));
    apb.read_ok(DNB_REG_ENTRY_STATUS, data);
    check(data == entry_status, $sformatf("%s: ENTRY_STATUS 0x%08h after the refused READ_ROW, was 0x%08h",
                                          what, data, entry_status));
    apb.read_ok(DNB_REG_CODE_BOUNDS, data);
    check(data == staged_bounds, $sformatf("%s: CODE_BOUNDS 0x%08h after the refused read, expected 0x%08h",
                                           what, data, staged_bounds));
    apb.read_ok(DNB_REG_CODE_STATUS, data);
    check(data == code_status, $sformatf("%s: CODE_STATUS 0x%08h after the refused read, was 0x%08h",
                                         what, data, code_status));

    // Fetching stays held by the pause
    ring_expect_quiet(RHT_QUIET_CYCLES, {what, ": paused after the held completions"});
    apb.read_ok(DNB_REG_STATUS, data);
    check(data[DNB_STATUS_PAUSED], {what, ": STATUS.PAUSED set with CTRL.PAUSE after the held completions"});
    apb.read_ok(DNB_REG_CMD_CONS, data);
    check(data[9:0] == 10'(ring.index[cmd[2]]), $sformatf(
          "%s: CMD_CONS %0d while paused, expected %0d", what, data[9:0], ring.index[cmd[2]]));

    // Released, the third command runs
    apb.write_ok(DNB_REG_CTRL, 32'h0);
    resume_at = kif.cycle;
    ring.collect(cmd[2] + 1, RHT_WAIT_CYCLES);
    rules_expect(cmd[2], DNB_CS_OK, DNB_CR_NONE, {what, ": third INSERT"});
    check(rht_aw_cycle.size() == first_write + 3 &&
          rht_aw_addr[rht_aw_addr.size()-1] == ring.cpl_base + 40'(2 * DNB_CPL_BYTES) &&
          rht_w_tag[rht_w_tag.size()-1] == ring.tag[cmd[2]], $sformatf(
          "%s: %0d completion writes after RESTART, the last at 0x%010h, expected the third at slot 2 (0x%010h)",
          what, rht_aw_cycle.size() - first_write, rht_aw_addr[rht_aw_addr.size()-1],
          ring.cpl_base + 40'(2 * DNB_CPL_BYTES)));
    fetch_addr = ring.cmd_base + 40'(DNB_CMD_BYTES * ring.index[cmd[2]]);
    fetch_at = -1;
    foreach (rht_ar_addr[i])
      if (rht_ar_addr[i] == fetch_addr && rht_ar_cycle[i] > halt && fetch_at < 0)
        fetch_at = rht_ar_cycle[i];
    check(fetch_at > resume_at, $sformatf(
          "%s: third record fetched on edge %0d, CTRL.PAUSE cleared on edge %0d", what, fetch_at,
          resume_at));
    ring.check_cpl_prod();
  end
  rules_traffic_stop();
  sb.settle();
endtask

task automatic test_ring_halt_two_cpl();
  dnb_stimulus stim;
  stim = new();
  shuffle_rule_ids();
  rht_two_cpl_case(stim, RHT_RING_MOVED);
  rules_report("ring_halt_two_cpl, ring moved");

  // Reset between the recoveries
  axi.hold_b = 1'b0;
  axi.store.faults.delete();
  reset_dut();
  wait_init();
  rht_two_cpl_case(stim, RHT_IN_PLACE);
  apb.write_ok(DNB_REG_INT_STATUS, 32'h3ff);
  apb.write_ok(DNB_REG_INT_ENABLE, 32'h0);
  rules_report("ring_halt_two_cpl, restart in place");

  axi.hold_b = 1'b0;
  axi.store.faults.delete();
  reset_dut();
  wait_init();
  rht_two_cpl_case(stim, RHT_PAUSED);
  apb.write_ok(DNB_REG_INT_STATUS, 32'h3ff);
  apb.write_ok(DNB_REG_INT_ENABLE, 32'h0);
  rules_report("ring_halt_two_cpl, restart while paused");
endtask

// =============================================================================
// ring_halt_reencode
// =============================================================================
// An INSERT and a REENCODE of its rule posted together. The first completion
// write fails once the REENCODE has read its list twice, before the flip,
// and the REENCODE runs to its end while the rings are halted.
task automatic rht_code_read(int table_index, int slot, bit active, string what);
  bit [31:0] cmd;
  bit [31:0] data;
  bit [31:0] unused;
  bit slverr;
  bit valid;
  int lo;
  int hi;
  cmd = '0;
  cmd[DNB_CCMD_SLOT+:6] = 6'(slot);
  cmd[DNB_CCMD_LAYER]   = 1'(table_index % 2);
  cmd[DNB_CCMD_FIELD]   = 1'(table_index / 2);
  cmd[DNB_CCMD_ACTIVE]  = active;
  rht_apb(1'b1, DNB_REG_CODE_CMD, cmd, {what, ": CODE_CMD read"}, unused, slverr);
  check(!slverr, {what, ": CODE_CMD read refused with PSLVERR while paused"});
  rve_slot(active ? rve_active : rve_idle, table_index, slot, valid, lo, hi);
  apb.read_ok(DNB_REG_CODE_BOUNDS, data);
  check(data == {16'(hi), 16'(lo)}, $sformatf(
        "%s: CODE_BOUNDS 0x%08h from the %s bank, expected [%0d, %0d]", what, data,
        active ? "active" : "idle", lo, hi));
  apb.read_ok(DNB_REG_CODE_STATUS, data);
  check(data[DNB_CSTAT_VALID] == valid && !data[DNB_CSTAT_PARITY_ERR], $sformatf(
        "%s: CODE_STATUS 0x%08h from the %s bank, expected VALID %0b", what, data,
        active ? "active" : "idle", valid));
endtask

task automatic test_ring_halt_reencode();
  dnb_stimulus stim;
  dnb_rule_t rule;
  dnb_rule_t recoded;
  dnb_packet_t probe[$];
  rve_tables_t t;
  rve_tables_t swap;
  rve_entry_t list[$];
  dnb_record_t rec;
  bit [39:0] buffer;
  bit [39:0] list_addr;
  bit [31:0] data;
  bit [31:0] unused;
  bit slverr;
  bit phase_before;
  bit phase_now;
  bit paused;
  longint halt;
  longint pause_seen;
  longint start;
  longint list_end;
  longint flip_seen;
  int unsigned hits;
  int cmd[3];
  int dropped[2];
  int edge_ports[$];
  int list_reads;
  int reads_before_halt;
  string what;

  what = "REENCODE at the halt";
  stim = new();
  shuffle_rule_ids();
  rht_setup(stim, 1'b1);
  rule = rht_rule(6, {what, ": INSERT"});
  rules_known[int'(rule.rule_id)] = rule;

  // The same tables again, with the rule's source port [2, 65533]
  t = rve_active;
  recoded = rule;
  recoded.src_lo = 16'd2;
  recoded.src_hi = 16'd65533;
  list = '{rve_entry_of(recoded)};
  rve_write_buffer(t, list, buffer);
  list_addr = buffer + 40'(RVE_TABLE_BYTES);
  rve_phase(phase_before);

  // Both records with one CMD_PROD write, the first B response held back
  // until the REENCODE has read its list the second time
  axi.hold_b = 1'b1;
  ring.write_record(rule_record(DNB_CMD_INSERT, rule), cmd[0]);
  ring.write_record(rve_record(buffer, t, 1), cmd[1]);
  ring.advance_prod();
  rht_wait_first_write(what);
  start = kif.cycle;
  do begin
    longint second_read;
    @(posedge clk);
    list_reads = 0;
    second_read = -1;
    foreach (rht_ar_addr[i]) begin
      if (rht_ar_addr[i] == list_addr) list_reads++;
      if (rht_ar_addr[i] == list_addr && list_reads == 2) second_read = rht_ar_cycle[i];
    end
    if (second_read >= 0 && rht_r_end.size() > 0 && rht_r_end[$] > second_read) begin
      list_end = rht_r_end[$];
      break;
    end
    if (kif.cycle - start > RHT_WAIT_CYCLES) begin
      axi.hold_b = 1'b0;
      rve_abort($sformatf("%s: %0d reads of the list record in %0d cycles with the first completion's B response held, expected two",
                          what, list_reads, RHT_WAIT_CYCLES));
    end
  end while (1);
  axi.hold_b = 1'b0;

  // In execution at the halt: it had read its buffer and had not flipped
  rht_wait_halted(what);
  rve_phase(phase_now);
  halt = rht_b_cycle[0];
  reads_before_halt = 0;
  foreach (rht_ar_addr[i])
    if (ring.in_buffer(rht_ar_addr[i]) && rht_ar_cycle[i] < halt) reads_before_halt++;
  check(reads_before_halt >= 2 && phase_now == phase_before, $sformatf(
        "%s: not in execution at the halt (%0d buffer reads before it, STATUS.PHASE %0s)", what,
        reads_before_halt, phase_now == phase_before ? "unchanged" : "already toggled"));
  rht_expect_halt(cmd[0], what);

  // The flip comes while halted, and the command ends
  start = kif.cycle;
  do begin
    rve_phase(phase_now);
    if (kif.cycle - start > RHT_WAIT_CYCLES)
      rve_abort($sformatf("%s: STATUS.PHASE not toggled %0d cycles after the halt", what,
                          RHT_WAIT_CYCLES));
  end while (phase_now == phase_before);
  flip_seen = kif.cycle;
  while (kif.cycle < halt + RHT_AFTER_HALT) @(posedge clk);
  rht_expect_idle_bus(halt, what);
  rht_pause(what, paused, pause_seen);
  $display("%s: list read twice by edge %0d, rings halted on edge %0d, flip seen on edge %0d, PAUSED %0s on edge %0d",
           test_name, list_end, halt, flip_seen, paused ? "seen" : "not seen", pause_seen);
  if (!paused) rve_abort({what, ": recovery not run, because the ring registers and the code table commands need PAUSED"});

  // Both commands ended, so the model takes them now
  rht_apply_dropped(cmd[0], 1'b0, pause_seen, what);
  rht_apply_dropped(cmd[1], 1'b1, pause_seen, what);
  rve_idle = rve_active;
  rve_active = t;
  rules_known[int'(rule.rule_id)] = recoded;
  edge_ports = '{1, 2, 65533, 65534, -1, -1};
  rht_probe(stim, rule, edge_ports, probe, hits);
  rht_expect_hits(probe, rule, 2, hits, {what, ": rule re-encoded while halted"});

  // Code table port while paused
  rht_code_read(0, 1, 1'b1, what);
  rht_code_read(3, 4, 1'b0, what);
  rht_apb(1'b1, DNB_REG_PHASE_CTRL, 32'h1 << DNB_PHASE_FLIP, {what, ": PHASE_CTRL flip"}, unused,
          slverr);
  check(!slverr, {what, ": PHASE_CTRL flip refused with PSLVERR while paused"});
  rve_phase(phase_now);
  check(phase_now == phase_before, {what, ": STATUS.PHASE toggled by the PHASE_CTRL flip"});
  if (!slverr) begin
    dnb_model_code_flip();
    swap = rve_active;
    rve_active = rve_idle;
    rve_idle = swap;
  end

  // Recovery by a new completion ring, then a REENCODE back to [1, 65534]
  dropped = '{cmd[0], cmd[1]};
  rht_move_ring(what);
  rht_restart_moved(what);
  t = rve_active;
  rve_write_buffer(t, '{rve_entry_of(rule)}, buffer);
  rec = rve_record(buffer, t, 1);
  rve_model_agrees(rec, DNB_CS_OK, DNB_CR_NONE, {what, ": third command"});
  rve_phase(phase_before);
  ring.post(rec, cmd[2]);
  ring.collect(cmd[2] + 1, RVE_TAKE_CYCLES);
  rht_expect_moved_completion(cmd[2], dropped, {what, ": third command"});
  rve_phase(phase_now);
  check(phase_now != phase_before, {what, ": third command toggled STATUS.PHASE"});
  if (phase_now != phase_before) begin
    rve_idle = rve_active;
    rve_active = t;
  end
  rules_known[int'(rule.rule_id)] = rule;
  rht_probe(stim, rule, edge_ports, probe, hits);
  rht_expect_hits(probe, rule, 3, hits, {what, ": rule after the third command"});
  rve_expect_banks(what);
  rve_expect_rows(8'hff, '{rule}, what);

  apb.write_ok(DNB_REG_INT_STATUS, 32'h3ff);
  apb.write_ok(DNB_REG_INT_ENABLE, 32'h0);
  rules_traffic_stop();
  sb.settle();
  rules_report("ring_halt_reencode");
endtask
