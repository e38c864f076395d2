// =============================================================================
// dnb_tests_init.svh : initialization sweep test
// =============================================================================

// =============================================================================
// Sweep observation
// =============================================================================
// Rising edge of rst_n to the first key_ready high: two synchronizer cycles
// and a sweep of about 2,050 cycles, taken with a tolerance of 10 %
localparam int SWEEP_NOMINAL   = 2052;
localparam int SWEEP_TOLERANCE = 205;

localparam int SWEEP_REPORTS   = 5;

typedef struct {
  longint release_edge;
  longint ready_edge;
  longint irq_edge;
  longint status_last_clear;
  longint status_first_set;
  longint int_last_clear;
  longint int_first_set;
  int     status_clear;
  int     status_set;
  int     int_clear;
  int     int_set;
  int     disorder;
  int     odd;
  int     unknown;
  int     clear_with_ready;
  bit     done;
} sweep_watch_t;

sweep_watch_t sweep_watches[2];
int unsigned  sweep_unknown_reads = 0;

// Completed APB reads, edges and irq from the rise of rst_n until the sweep
// has ended and STATUS has been read with INIT_DONE set. Reads are watched
// on the port because the power-on sweep is polled by tb_top itself.
task automatic sweep_watch(int index);
  sweep_watch_t w;
  w.release_edge      = -1;
  w.ready_edge        = -1;
  w.irq_edge          = -1;
  w.status_last_clear = -1;
  w.status_first_set  = -1;
  w.int_last_clear    = -1;
  w.int_first_set     = -1;
  w.status_clear      = 0;
  w.status_set        = 0;
  w.int_clear         = 0;
  w.int_set           = 0;
  w.disorder          = 0;
  w.odd               = 0;
  w.unknown           = 0;
  w.clear_with_ready  = 0;
  w.done              = 1'b0;
  sweep_watches[index] = w;

  wait (rst_n === 1'b0);
  wait (rst_n === 1'b1);
  do begin
    @(posedge clk);
    if (w.release_edge < 0) w.release_edge = kif.cycle;
    if (w.ready_edge < 0 && kif.ready === 1'b1) w.ready_edge = kif.cycle;
    if (w.irq_edge < 0 && rif.irq === 1'b1) w.irq_edge = kif.cycle;
    if (aif.psel === 1'b1 && aif.penable === 1'b1 && aif.pready === 1'b1 &&
        aif.pwrite === 1'b0) begin
      if ($isunknown({aif.prdata, aif.pslverr})) begin
        w.unknown++;
      end else if (aif.paddr == DNB_REG_STATUS) begin
        if (aif.prdata == 32'h2) begin
          w.status_clear++;
          if (kif.ready === 1'b1) w.clear_with_ready++;
          w.status_last_clear = kif.cycle;
          if (w.status_first_set >= 0) w.disorder++;
        end else if (aif.prdata == 32'h3) begin
          w.status_set++;
          if (w.status_first_set < 0) w.status_first_set = kif.cycle;
        end else begin
          w.odd++;
        end
      end else if (aif.paddr == DNB_REG_INT_STATUS) begin
        if (aif.prdata == 32'h0) begin
          w.int_clear++;
          if (kif.ready === 1'b1) w.clear_with_ready++;
          w.int_last_clear = kif.cycle;
          if (w.int_first_set >= 0) w.disorder++;
        end else if (aif.prdata == 32'h1) begin
          w.int_set++;
          if (w.int_first_set < 0) w.int_first_set = kif.cycle;
        end else begin
          w.odd++;
        end
      end
    end
    sweep_watches[index] = w;
  end while (!(w.ready_edge >= 0 && w.status_set > 0 && kif.cycle - w.ready_edge > 16) &&
             kif.cycle - w.release_edge < 4 * SWEEP_NOMINAL);
  w.done = 1'b1;
  sweep_watches[index] = w;
endtask

// Every completed read whose data is not known, which the requester would
// turn into zero
task automatic sweep_unknown_watch();
  forever begin
    @(posedge clk);
    if (rst_n === 1'b1 && aif.psel === 1'b1 && aif.penable === 1'b1 && aif.pready === 1'b1 &&
        aif.pwrite === 1'b0 && $isunknown({aif.prdata, aif.pslverr})) begin
      sweep_unknown_reads++;
      if (sweep_unknown_reads <= SWEEP_REPORTS)
        $error("edge %0d: read of 0x%03h returned %h", kif.cycle, aif.paddr, aif.prdata);
    end
  end
endtask

initial begin
  string name;
  if ($value$plusargs("TEST=%s", name) && name == "sweep_check") sweep_watch(0);
end

// INIT_DONE against key_ready, irq and the sweep length
task automatic sweep_judge(int index, bit irq_enabled, string what);
  sweep_watch_t w;
  longint length;
  wait (sweep_watches[index].done);
  w = sweep_watches[index];
  length = w.ready_edge - w.release_edge;
  $display("%s: rst_n seen high on edge %0d, key_ready on edge %0d, irq on edge %0d", what,
           w.release_edge, w.ready_edge, w.irq_edge);
  $display("%s: STATUS read %0d times clear (last edge %0d), %0d times set (first edge %0d)",
           what, w.status_clear, w.status_last_clear, w.status_set, w.status_first_set);

  check(w.ready_edge >= 0, $sformatf("%s: key_ready high after the sweep", what));
  check(w.ready_edge >= 0 && length >= SWEEP_NOMINAL - SWEEP_TOLERANCE &&
        length <= SWEEP_NOMINAL + SWEEP_TOLERANCE, $sformatf(
        "%s: key_ready first high %0d edges after reset, expected %0d +/- %0d", what, length,
        SWEEP_NOMINAL, SWEEP_TOLERANCE));
  check(w.unknown == 0 && w.odd == 0 && w.disorder == 0, $sformatf(
        "%s: %0d unknown, %0d unexpected and %0d out-of-order STATUS or INT_STATUS reads", what,
        w.unknown, w.odd, w.disorder));
  check(w.status_clear > 0 && w.status_set > 0, $sformatf(
        "%s: STATUS.INIT_DONE read clear %0d times and set %0d times", what, w.status_clear,
        w.status_set));
  check(w.clear_with_ready == 0, $sformatf(
        "%s: %0d reads with INIT_DONE clear in a cycle with key_ready high", what,
        w.clear_with_ready));
  check(w.status_last_clear < w.ready_edge && w.status_first_set >= w.ready_edge - 1,
        $sformatf("%s: STATUS.INIT_DONE last read clear on edge %0d, first set on edge %0d, key_ready first high on edge %0d",
                  what, w.status_last_clear, w.status_first_set, w.ready_edge));

  if (irq_enabled) begin
    check(w.int_clear > 0 && w.int_set > 0, $sformatf(
          "%s: INT_STATUS.INIT_DONE read clear %0d times and set %0d times", what, w.int_clear,
          w.int_set));
    check(w.irq_edge >= 0 && w.irq_edge >= w.ready_edge - 1 && w.irq_edge <= w.ready_edge,
          $sformatf("%s: irq first high on edge %0d, key_ready on edge %0d", what, w.irq_edge,
                    w.ready_edge));
    check(w.status_last_clear < w.irq_edge && w.irq_edge <= w.status_first_set, $sformatf(
          "%s: irq rose on edge %0d, STATUS.INIT_DONE clear until edge %0d and set from edge %0d",
          what, w.irq_edge, w.status_last_clear, w.status_first_set));
    check(w.int_last_clear < w.irq_edge && w.irq_edge <= w.int_first_set, $sformatf(
          "%s: irq rose on edge %0d, INT_STATUS.INIT_DONE clear until edge %0d and set from edge %0d",
          what, w.irq_edge, w.int_last_clear, w.int_first_set));
  end else begin
    check(w.irq_edge < 0, $sformatf("%s: irq rose on edge %0d with INT_ENABLE clear", what,
                                    w.irq_edge));
  end
endtask

// =============================================================================
// Contents after the sweep
// =============================================================================
// Staging registers loaded with noise that has every word nonzero, POISON
// set and STATE 3, so that a command that loads nothing is seen
task automatic sweep_noise(output bit [31:0] meta);
  for (int w = 0; w < 5; w++) begin
    apb.write_ok(DNB_REG_ENTRY_VALUE0 + 12'(4 * w), $urandom | 32'h1);
    apb.write_ok(DNB_REG_ENTRY_MASK0 + 12'(4 * w), $urandom | 32'h1);
  end
  meta = ($urandom | 32'h3800_0001) & 32'h3fff_ffff;
  apb.write_ok(DNB_REG_ENTRY_META, meta);
  writer.staged_known = 1'b0;
endtask

task automatic sweep_rows(string what);
  bit [159:0] value;
  bit [159:0] mask;
  bit [31:0] meta;
  bit [31:0] status;
  bit [31:0] noise;
  int bad_rows;
  int bad_shadows;
  bad_rows = 0;
  bad_shadows = 0;
  for (int row = 0; row < DNB_ENTRIES; row++) begin
    // Array row
    sweep_noise(noise);
    entry_command(row, DNB_ECMD_READ_ROW, 1'b0, {what, " READ_ROW"});
    read_staging(value, mask, meta);
    apb.read_ok(DNB_REG_ENTRY_STATUS, status);
    if (value != '0 || mask != '0 || meta != '0 || status != '0) begin
      bad_rows++;
      if (bad_rows <= SWEEP_REPORTS)
        check(0, $sformatf(
              "%s: READ_ROW %0d gave value %h mask %h meta 0x%08h ENTRY_STATUS 0x%08h", what,
              row, value, mask, meta, status));
    end

    // Shadow word, which leaves POISON and STATE as staged
    sweep_noise(noise);
    entry_command(row, DNB_ECMD_READ_SHADOW, 1'b0, {what, " READ_SHADOW"});
    read_staging(value, mask, meta);
    apb.read_ok(DNB_REG_ENTRY_STATUS, status);
    if (value != '0 || mask != '0 || meta != (noise & 32'h3800_0000) || status != '0) begin
      bad_shadows++;
      if (bad_shadows <= SWEEP_REPORTS)
        check(0, $sformatf(
              "%s: READ_SHADOW %0d gave value %h mask %h meta 0x%08h ENTRY_STATUS 0x%08h, expected meta 0x%08h",
              what, row, value, mask, meta, status, noise & 32'h3800_0000));
    end
  end
  check(bad_rows == 0, $sformatf("%s: %0d of %0d rows not FREE and zero", what, bad_rows,
                                 DNB_ENTRIES));
  check(bad_shadows == 0, $sformatf("%s: %0d of %0d shadow words not zero and clean", what,
                                    bad_shadows, DNB_ENTRIES));
endtask

task automatic sweep_actions(string what);
  bit [31:0] data;
  bit [31:0] status;
  int bad;
  bad = 0;
  for (int addr = 0; addr < DNB_ACT_WORDS; addr++) begin
    apb.write_ok(DNB_REG_ACTION_DATA, $urandom | 32'h1);
    reg_expect_write(DNB_REG_ACTION_CMD, 32'(addr), 4'hf, 1'b0, {what, " ACTION_CMD read"});
    apb.read_ok(DNB_REG_ACTION_DATA, data);
    apb.read_ok(DNB_REG_ACTION_STATUS, status);
    if (data != '0 || status != '0) begin
      bad++;
      if (bad <= SWEEP_REPORTS)
        check(0, $sformatf("%s: action %0d read 0x%08h ACTION_STATUS 0x%08h", what, addr, data,
                           status));
    end
  end
  check(bad == 0, $sformatf("%s: %0d of %0d action words not zero and clean", what, bad,
                            DNB_ACT_WORDS));
endtask

task automatic sweep_codes(string what);
  int lo;
  int hi;
  bit valid;
  bit parity_err;
  int bad;
  bad = 0;
  for (int active = 0; active < 2; active++)
    for (int field = 0; field < DNB_FIELDS; field++)
      for (int layer = 0; layer < DNB_LAYERS; layer++)
        for (int slot = 0; slot < DNB_SLOTS; slot++) begin
          apb.write_ok(DNB_REG_CODE_BOUNDS, $urandom | 32'h0001_0001);
          read_code(field, layer, slot, 1'(active), lo, hi, valid, parity_err);
          if (lo != 0 || hi != 0 || valid || parity_err) begin
            bad++;
            if (bad <= SWEEP_REPORTS)
              check(0, $sformatf(
                    "%s: code entry active %0d field %0d layer %0d slot %0d read lo %0d hi %0d valid %0b parity %0b",
                    what, active, field, layer, slot, lo, hi, valid, parity_err));
          end
        end
  check(bad == 0, $sformatf("%s: %0d code table entries not invalid and zero", what, bad));
endtask

task automatic sweep_contents(string what);
  int unsigned unknown_before;
  unknown_before = sweep_unknown_reads;
  reg_expect_read(DNB_REG_STATUS, 32'h3, 1'b0, {what, ": STATUS with phase 0"});
  sweep_rows(what);
  sweep_actions(what);
  sweep_codes(what);
  reg_expect_read(DNB_REG_INT_STATUS, 32'h1, 1'b0, {what, ": INT_STATUS after every read"});
  check(sweep_unknown_reads == unknown_before, $sformatf("%s: %0d reads with unknown data", what,
                                                         sweep_unknown_reads - unknown_before));
endtask

// Keys of every profile with every bank bound, which must all miss
task automatic sweep_keys(dnb_stimulus stim, int count, string what);
  dnb_packet_t packets[$];
  bit [31:0] miss[3];
  int unsigned results;
  int unsigned mismatches;
  int unsigned seen;
  int unsigned wrong;

  set_profile_en(3'b111);
  set_bank_bind(16'hfaa5);
  for (int p = 0; p < 3; p++) begin
    miss[p] = $urandom;
    set_miss_action(p, miss[p]);
  end
  for (int i = 0; i < count; i++) packets.push_back(stim.random_packet(stim.pick(3)));

  // Results are also checked here against the miss actions alone
  results    = sb.results;
  mismatches = sb.mismatches;
  seen       = 0;
  wrong      = 0;
  fork
    begin : miss_watch
      forever begin
        @(posedge clk);
        if (rif.valid === 1'b1) begin
          seen++;
          if (rif.hit !== 1'b0 || rif.error !== 1'b0 || rif.rule_id !== '0 ||
              rif.profile > 2'd2 || rif.action !== miss[rif.profile])
            wrong++;
        end
      end
    end
  join_none
  send(packets, 85, 16, 4);
  disable miss_watch;
  check(seen == count && wrong == 0, $sformatf(
        "%s: %0d results for %0d keys, %0d not a clean miss with the miss action", what, seen,
        count, wrong));
  check(sb.results - results == count && sb.mismatches == mismatches, $sformatf(
        "%s: scoreboard took %0d results, %0d mismatches", what, sb.results - results,
        sb.mismatches - mismatches));
  reg_expect_read(DNB_REG_INT_STATUS, 32'h1, 1'b0, {what, ": INT_STATUS after the keys"});

  set_profile_en(3'b000);
  set_bank_bind(16'h0000);
endtask

// =============================================================================
// Contents before the reset
// =============================================================================
task automatic sweep_load_row(int row, bit [1:0] state, bit poison, output row_image_t image);
  image.value = {$urandom, $urandom, $urandom, $urandom, $urandom};
  image.mask  = {$urandom, $urandom, $urandom, $urandom, $urandom};
  image.meta  = dnb_entry_writer::meta_word(16'($urandom), 10'($urandom), 1'($urandom), poison,
                                            state);
  writer.write_row(row / DNB_ROWS, row % DNB_ROWS, image.value, image.mask, image.meta);
endtask

// IPv4 rules at the start of bank 0, rows of every state elsewhere, action
// words, both code banks and result words, then lookups that hit
task automatic sweep_load(dnb_stimulus stim, ref dnb_rule_t rules[$]);
  row_image_t image;
  int addresses[$];
  int written;
  int slots;
  int lo;
  int hi;
  bit valid;
  bit parity_err;
  bit [31:0] actions[int];

  // Rows
  set_bank_bind(16'h0055);
  sweep_load_row(127, DNB_SW_PENDING, 1'b0, image);
  sweep_load_row(128, DNB_SW_FREE, 1'b1, image);
  sweep_load_row(511, DNB_SW_PENDING, 1'b1, image);
  sweep_load_row(512, DNB_SW_VALID, 1'b0, image);
  sweep_load_row(1022, DNB_SW_VALID, 1'b1, image);
  sweep_load_row(1023, DNB_SW_VALID, 1'b0, image);
  expect_row(1023, image, 1'b0, DNB_ST_VALID, "row 1023 before the reset");
  expect_shadow(1023, image, "row 1023 before the reset");
  // VALID rows only in the unbound banks, so that the rules below decide
  for (int i = 0; i < 60; i++) begin
    int row;
    row = DNB_ROWS + stim.pick(DNB_ENTRIES - DNB_ROWS);
    if (row < 4 * DNB_ROWS) sweep_load_row(row, 2'(stim.pick(2)), 1'($urandom), image);
    else sweep_load_row(row, 2'(stim.pick(3)), 1'($urandom), image);
  end

  // Action words
  addresses = '{0, 1, 1023, 1024, 2046, 2047};
  for (int i = 0; i < 60; i++) addresses.push_back(stim.pick(DNB_ACT_WORDS));
  foreach (addresses[i]) begin
    actions[addresses[i]] = $urandom | 32'h1;
    writer.write_action(11'(addresses[i]), actions[addresses[i]]);
  end
  expect_action(11'd2047, actions[2047], 2'b00, "action 2047 before the reset");

  // Rules
  random_result_words();
  single_entry_rules(stim, DNB_PROF_IPV4, 30, rules);
  writer.place_rules(rules, 8'h01, written);
  check(written == rules.size(), "rules placed before the reset");
  set_profile_en(3'b001);

  // Code tables: a well formed idle bank made active, then the new idle bank
  for (int field = 0; field < DNB_FIELDS; field++)
    for (int layer = 0; layer < DNB_LAYERS; layer++) begin
      lo = 1 + stim.pick(1000);
      slots = 2 + stim.pick(6);
      for (int slot = 0; slot < slots; slot++) begin
        hi = lo + stim.pick(500);
        write_code(field, layer, slot, lo, hi, 1'b1);
        lo = hi + 1 + stim.pick(100);
      end
    end
  reg_expect_write(DNB_REG_PHASE_CTRL, 32'h1, 4'hf, 1'b0, "flip before the reset");
  reg_expect_read(DNB_REG_STATUS, 32'h7, 1'b0, "STATUS with phase 1 before the reset");
  for (int i = 0; i < 40; i++)
    write_code(stim.pick(2), stim.pick(2), stim.pick(DNB_SLOTS), stim.pick(65536),
               stim.pick(65536), 1'($urandom));
  write_code(1, 1, 63, 16'h1234, 16'h5678, 1'b1);
  read_code(1, 1, 63, 1'b0, lo, hi, valid, parity_err);
  check(lo == 16'h1234 && hi == 16'h5678 && valid && !parity_err,
        "idle code entry written before the reset");
  read_code(0, 0, 0, 1'b1, lo, hi, valid, parity_err);
  check(lo != 0 && valid && !parity_err, "active code entry written before the reset");

  // Lookups that find the rules
  begin
    int unsigned hits;
    hits = sb.hits;
    send_mixed(stim, rules, 300, 3'b001, 100);
    check(sb.hits > hits, "lookups hit the rules before the reset");
  end
  apb.write_ok(DNB_REG_INT_STATUS, 32'h3f);
endtask

// =============================================================================
// sweep_check
// =============================================================================
// Contents after the power-on reset and after a reset in mid traffic on a
// loaded block
task automatic test_sweep_check();
  dnb_stimulus stim;
  dnb_rule_t rules[$];
  dnb_packet_t packets[$];
  bit [31:0] data;
  bit slverr;

  stim = new();
  shuffle_rule_ids();
  fork
    sweep_unknown_watch();
  join_none

  // Power-on
  sweep_judge(0, 1'b0, "power-on");
  reg_expect_read(DNB_REG_INT_STATUS, 32'h1, 1'b0, "power-on: INT_STATUS.INIT_DONE");
  sweep_contents("power-on");
  sweep_keys(stim, plusarg_int("KEYS", 600), "power-on");

  // Loaded block, reset in mid traffic
  sweep_load(stim, rules);
  stim.mixed_keys(rules, 400, 3'b001, packets);
  fork
    begin : traffic
      drv.drive(packets, 100, 1, 0);
    end
    begin
      repeat (30 + stim.pick(40)) @(posedge clk);
      #3;
      disable traffic;
    end
  join
  fork
    sweep_watch(1);
  join_none
  reset_quiet(5, "reset in mid traffic");

  // Sweep polled with the INIT_DONE interrupt enabled
  apb.write_ok(DNB_REG_INT_ENABLE, 32'(1 << DNB_INT_INIT_DONE));
  do begin
    apb.read(DNB_REG_STATUS, data, slverr);
    apb.read(DNB_REG_INT_STATUS, data, slverr);
  end while (!sweep_watches[1].done);
  sweep_judge(1, 1'b1, "reset in mid traffic");
  check(rif.irq === 1'b1, "irq high after the sweep with INIT_DONE enabled");
  apb.write_ok(DNB_REG_INT_ENABLE, 32'h0);

  sweep_contents("reset in mid traffic");
  sweep_keys(stim, plusarg_int("KEYS", 600), "reset in mid traffic");
  check(sweep_unknown_reads == 0, $sformatf("%0d reads with unknown data", sweep_unknown_reads));
endtask
