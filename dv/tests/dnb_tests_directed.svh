// =============================================================================
// dnb_tests_directed.svh : direct access, sweep, reset and upset tests
// =============================================================================

// =============================================================================
// Results that may take either of two values
// =============================================================================
// Keys in flight across a direct write may see the old or the new contents.
// The scoreboard expects what the model said at the handshake. For keys
// accepted on or before either_until, a result equal to either_alt is also
// taken, by rewriting the expectation before the monitor reads it.
bit          either_on = 1'b0;
longint      either_until;
dnb_expect_t either_alt;
int unsigned either_taken = 0;
bit          either_started = 1'b0;

task automatic either_watch();
  forever begin
    @(negedge clk);
    if (either_on && rif.valid === 1'b1 && sb.pending.size() > 0 &&
        sb.pending[0].accept_cycle <= either_until && rif.hit === either_alt.hit &&
        rif.rule_id === either_alt.rule_id && rif.action === either_alt.action &&
        rif.error === either_alt.error) begin
      sb.pending[0].hit     = either_alt.hit;
      sb.pending[0].rule_id = either_alt.rule_id;
      sb.pending[0].action  = either_alt.action;
      sb.pending[0].error   = either_alt.error;
      either_taken++;
    end
  end
endtask

function automatic void either_start();
  if (either_started) return;
  either_started = 1'b1;
  fork
    either_watch();
  join_none
endfunction

// =============================================================================
// Shared steps
// =============================================================================
typedef struct {
  bit [159:0] value;
  bit [159:0] mask;
  bit [31:0]  meta;
} row_image_t;

// Single-entry rules of one profile with distinct priorities, so that the
// precedence order does not depend on rule IDs
function automatic void single_entry_rules(dnb_stimulus stim, int profile, int count,
                                           ref dnb_rule_t rules[$]);
  int prios[$];
  for (int i = 0; i < count; i++) prios.push_back(10 * i + stim.pick(10));
  prios.shuffle();
  for (int i = 0; i < count; i++) begin
    dnb_rule_t r;
    r = stim.random_rule(profile, prios[i], take_rule_id());
    r.src_lo = 16'h0000;
    r.src_hi = 16'hffff;
    r.dst_lo = 16'h0000;
    r.dst_hi = 16'hffff;
    rules.push_back(r);
  end
endfunction

// A rule that the model says wins at least one key built from it. A set in
// which none is found leaves the caller nothing to check and fails.
function automatic int winning_rule(dnb_stimulus stim, dnb_rule_t rules[$]);
  for (int attempt = 0; attempt < 200; attempt++) begin
    int index;
    dnb_packet_t p;
    int profile;
    int hit;
    int rule_id;
    int action;
    int error;
    index = stim.pick(rules.size());
    p = stim.packet_from_rule(rules[index], 1'b0);
    if (dnb_model_lookup(int'(p.ip_version), int'(p.direction), p.src_addr, p.dst_addr,
                         int'(p.src_port), int'(p.dst_port), int'(p.protocol),
                         int'(p.tcp_flags), int'(p.frag_flags), int'(p.ingress_port),
                         int'(p.egress_port), int'(p.vlan_id), int'(p.vlan_pri), profile, hit,
                         rule_id, action, error) == rules[index].handle)
      return index;
  end
  check(0, $sformatf("nothing to check: none of %0d rules won a key built from it", rules.size()));
  return stim.pick(rules.size());
endfunction

// The one entry of a single-entry rule
function automatic dnb_entry_t only_entry(dnb_rule_t r);
  dnb_entry_t entries[$];
  rule_entries(r, entries);
  return entries[0];
endfunction

task automatic entry_command(int row, bit [1:0] op, bit expect_error, string what);
  reg_expect_write(DNB_REG_ENTRY_CMD, entry_cmd_word(row, op), 4'hf, expect_error, what);
endtask

// Staging registers overwritten with noise
task automatic clobber_staging(output bit [31:0] meta);
  for (int w = 0; w < 5; w++) begin
    apb.write_ok(DNB_REG_ENTRY_VALUE0 + 12'(4 * w), $urandom);
    apb.write_ok(DNB_REG_ENTRY_MASK0 + 12'(4 * w), $urandom);
  end
  meta = $urandom & 32'h3fff_ffff;
  apb.write_ok(DNB_REG_ENTRY_META, meta);
  writer.staged_known = 1'b0;
endtask

task automatic read_staging(output bit [159:0] value, output bit [159:0] mask,
                            output bit [31:0] meta);
  for (int w = 0; w < 5; w++) begin
    apb.read_ok(DNB_REG_ENTRY_VALUE0 + 12'(4 * w), value[32*w+:32]);
    apb.read_ok(DNB_REG_ENTRY_MASK0 + 12'(4 * w), mask[32*w+:32]);
  end
  apb.read_ok(DNB_REG_ENTRY_META, meta);
endtask

function automatic bit [2:0] state_code(bit [1:0] sw_state);
  case (sw_state)
    DNB_SW_FREE:    return DNB_ST_FREE;
    DNB_SW_PENDING: return DNB_ST_PENDING;
    default:        return DNB_ST_VALID;
  endcase
endfunction

// READ_ROW of a row against its image
task automatic expect_row(int row, row_image_t image, bit parity_err, bit [2:0] code,
                          string what);
  bit [159:0] value;
  bit [159:0] mask;
  bit [31:0] meta;
  bit [31:0] status;
  bit [31:0] noise;
  clobber_staging(noise);
  entry_command(row, DNB_ECMD_READ_ROW, 1'b0, {what, " READ_ROW"});
  read_staging(value, mask, meta);
  apb.read_ok(DNB_REG_ENTRY_STATUS, status);
  check(value == image.value && mask == image.mask && meta == image.meta, $sformatf(
        "%s: row %0d read back meta 0x%08h value %0s mask %0s, expected meta 0x%08h", what, row,
        meta, value == image.value ? "equal" : "differs", mask == image.mask ? "equal" : "differs",
        image.meta));
  check(status[DNB_ESTAT_PARITY_ERR] == parity_err && status[DNB_ESTAT_STATE_CODE+:3] == code,
        $sformatf("%s: row %0d ENTRY_STATUS 0x%08h, expected parity %0b state code %03b", what,
                  row, status, parity_err, code));
endtask

// READ_SHADOW of a row against its image. POISON and STATE keep the noise.
task automatic expect_shadow(int row, row_image_t image, string what);
  bit [159:0] value;
  bit [159:0] mask;
  bit [31:0] meta;
  bit [31:0] status;
  bit [31:0] noise;
  bit [31:0] expected_meta;
  clobber_staging(noise);
  entry_command(row, DNB_ECMD_READ_SHADOW, 1'b0, {what, " READ_SHADOW"});
  read_staging(value, mask, meta);
  apb.read_ok(DNB_REG_ENTRY_STATUS, status);
  expected_meta = {noise[31:27], image.meta[26:0]};
  check(value == image.value && mask == image.mask && meta == expected_meta, $sformatf(
        "%s: row %0d shadow meta 0x%08h value %0s mask %0s, expected meta 0x%08h", what, row,
        meta, value == image.value ? "equal" : "differs", mask == image.mask ? "equal" : "differs",
        expected_meta));
  check(status[DNB_ESTAT_ECC_CORRECTED] == 1'b0 && status[DNB_ESTAT_ECC_UNCORRECTABLE] == 1'b0,
        $sformatf("%s: row %0d shadow ENTRY_STATUS 0x%08h", what, row, status));
endtask

task automatic expect_action(bit [10:0] addr, bit [31:0] data, bit [1:0] ecc, string what);
  apb.write_ok(DNB_REG_ACTION_DATA, ~data);
  reg_expect_write(DNB_REG_ACTION_CMD, {21'h0, addr}, 4'hf, 1'b0, {what, " ACTION_CMD read"});
  if (ecc != 2'b10) reg_expect_read(DNB_REG_ACTION_DATA, data, 1'b0, {what, " ACTION_DATA"});
  reg_expect_read(DNB_REG_ACTION_STATUS, {30'h0, ecc}, 1'b0, {what, " ACTION_STATUS"});
endtask

// The first edge after the present one on which key_ready is high
longint first_ready_edge;

task automatic watch_first_ready();
  first_ready_edge = -1;
  fork
    begin
      do begin
        @(posedge clk);
        if (kif.ready === 1'b1 && rst_n === 1'b1) first_ready_edge = kif.cycle;
      end while (first_ready_edge < 0);
    end
  join_none
endtask

// Reset for a number of cycles, checking the quiet outputs in reset and in
// the two synchronizer cycles after it
task automatic reset_quiet(int cycles, string what);
  int bad;
  bad = 0;
  rst_n = 1'b0;
  apb.idle();
  drv.idle();
  for (int n = 0; n < cycles + 2; n++) begin
    @(posedge clk);
    if (n == cycles) rst_n <= 1'b1;
    #1;
    if (kif.ready !== 1'b0 || aif.pready !== 1'b0 || rif.valid !== 1'b0 || rif.irq !== 1'b0)
      bad++;
  end
  check(bad == 0, $sformatf("%s: key_ready, apb_pready, res_valid or irq not low in %0d cycles",
                            what, bad));
  sb.pending.delete();
  dnb_model_reset();
  cfg_profile_en = '0;
  cfg_bank_bind  = '0;
  cfg_failsafe   = DNB_FAILSAFE_RESET[5:0];
  writer.staged_known = 1'b0;
endtask

// =============================================================================
// direct
// =============================================================================
task automatic test_direct();
  dnb_stimulus stim;
  row_image_t images[int];
  bit [31:0] actions[int];
  bit [31:0] noise;
  dnb_rule_t rules[$];
  int written;

  stim = new();
  shuffle_rule_ids();

  // Rows written and read back, single and paired
  for (int n = 0; n < 48; n++) begin
    row_image_t image;
    int row;
    bit [1:0] state;
    row = $urandom_range(DNB_ENTRIES - 1);
    if (n % 3 == 0) row = row & ~DNB_ROWS;
    state = 2'($urandom_range(2));
    image.value = {$urandom, $urandom, $urandom, $urandom, $urandom};
    image.mask  = {$urandom, $urandom, $urandom, $urandom, $urandom};
    image.meta  = dnb_entry_writer::meta_word(16'($urandom), 10'($urandom), 1'($urandom),
                                              ($urandom_range(7) == 0), state);
    writer.write_row(row / DNB_ROWS, row % DNB_ROWS, image.value, image.mask, image.meta);
    images[row] = image;
    if (n % 3 == 0) begin
      image.value = {$urandom, $urandom, $urandom, $urandom, $urandom};
      image.mask  = {$urandom, $urandom, $urandom, $urandom, $urandom};
      writer.write_row(row / DNB_ROWS + 1, row % DNB_ROWS, image.value, image.mask, image.meta);
      images[row+DNB_ROWS] = image;
      expect_row(row, images[row], 1'b0, state_code(state), "even row of a pair");
      expect_row(row + DNB_ROWS, image, 1'b0, state_code(state), "odd row of a pair");
      expect_shadow(row, images[row], "even row of a pair");
      expect_shadow(row + DNB_ROWS, image, "odd row of a pair");
    end else begin
      expect_row(row, image, 1'b0, state_code(state), "single row");
      expect_shadow(row, image, "single row");
    end
  end
  foreach (images[row]) begin
    expect_row(row, images[row], 1'b0, state_code(images[row].meta[DNB_META_STATE+:2]),
               "after all writes");
    expect_shadow(row, images[row], "after all writes");
  end

  // STATE 3 and OP 3 are refused and leave the row
  begin
    int row;
    row_image_t image;
    void'(images.first(row));
    image = images[row];
    clobber_staging(noise);
    apb.write_ok(DNB_REG_ENTRY_META, image.meta | (32'h3 << DNB_META_STATE));
    entry_command(row, DNB_ECMD_WRITE, 1'b1, "WRITE with STATE 3");
    reg_expect_write(DNB_REG_ENTRY_CMD, {14'h0, 2'd3, 6'h0, 10'(row)}, 4'hf, 1'b1, "OP 3");
    expect_row(row, image, 1'b0, state_code(image.meta[DNB_META_STATE+:2]), "after refusals");
  end

  // Free every row again, so that the banks can be bound
  foreach (images[row]) begin
    row_image_t image;
    image = images[row];
    image.meta[DNB_META_STATE+:2] = DNB_SW_FREE;
    writer.write_row(row / DNB_ROWS, row % DNB_ROWS, image.value, image.mask, image.meta);
    images[row] = image;
  end
  foreach (images[row]) expect_row(row, images[row], 1'b0, DNB_ST_FREE, "freed");

  // Action words
  for (int n = 0; n < 40; n++) begin
    bit [10:0] addr;
    addr = 11'($urandom);
    actions[addr] = $urandom;
    writer.write_action(addr, actions[addr]);
    expect_action(addr, actions[addr], 2'b00, "action word");
  end
  foreach (actions[addr]) expect_action(11'(addr), actions[addr], 2'b00, "after all writes");

  // Code table entries in the idle bank
  for (int n = 0; n < 16; n++) begin
    bit [31:0] bounds;
    bit [31:0] cmd;
    bit valid;
    bounds = $urandom;
    valid  = 1'($urandom);
    cmd = '0;
    cmd[DNB_CCMD_SLOT+:6] = 6'($urandom);
    cmd[DNB_CCMD_LAYER]   = 1'($urandom);
    cmd[DNB_CCMD_FIELD]   = 1'($urandom);
    cmd[DNB_CCMD_VALID]   = valid;
    apb.write_ok(DNB_REG_CODE_BOUNDS, bounds);
    cmd[DNB_CCMD_WRITE] = 1'b1;
    reg_expect_write(DNB_REG_CODE_CMD, cmd, 4'hf, 1'b0, "CODE_CMD write");
    apb.write_ok(DNB_REG_CODE_BOUNDS, ~bounds);
    cmd[DNB_CCMD_WRITE] = 1'b0;
    cmd[DNB_CCMD_VALID] = 1'b0;
    reg_expect_write(DNB_REG_CODE_CMD, cmd, 4'hf, 1'b0, "CODE_CMD read idle");
    reg_expect_read(DNB_REG_CODE_BOUNDS, bounds, 1'b0, "idle bank bounds");
    reg_expect_read(DNB_REG_CODE_STATUS, {31'h0, valid}, 1'b0, "idle bank CODE_STATUS");
    cmd[DNB_CCMD_ACTIVE] = 1'b1;
    reg_expect_write(DNB_REG_CODE_CMD, cmd, 4'hf, 1'b0, "CODE_CMD read active");
    reg_expect_read(DNB_REG_CODE_STATUS, 32'h0, 1'b0, "active bank entry still invalid");
  end

  // Lookups against rules written by direct access
  set_profile_en(3'b001);
  set_bank_bind(16'h0055);
  single_entry_rules(stim, DNB_PROF_IPV4, 40, rules);
  writer.place_rules(rules, 8'h0f, written);
  send_mixed(stim, rules, 600, 3'b001, 100);
  direct_write_in_flight(stim, rules);
  direct_action_in_flight(stim, rules);
  $display("direct: %0d rows, %0d action words, %0d in-flight results took the other value",
           images.num(), actions.num(), either_taken);
endtask

// Keys that the model gives to a rule
function automatic int direct_keys_won(dnb_packet_t packets[$], int rule_id);
  int won;
  won = 0;
  foreach (packets[n]) begin
    dnb_packet_t p;
    int profile;
    int hit;
    int winner;
    int action;
    int error;
    p = packets[n];
    void'(dnb_model_lookup(int'(p.ip_version), int'(p.direction), p.src_addr, p.dst_addr,
                           int'(p.src_port), int'(p.dst_port), int'(p.protocol),
                           int'(p.tcp_flags), int'(p.frag_flags), int'(p.ingress_port),
                           int'(p.egress_port), int'(p.vlan_id), int'(p.vlan_pri), profile, hit,
                           winner, action, error));
    if (hit != 0 && winner == rule_id) won++;
  end
  return won;
endfunction

// A row rewritten with the rule's other version and a new action, under a
// stream of keys that hit it
task automatic direct_write_in_flight(dnb_stimulus stim, ref dnb_rule_t rules[$]);
  dnb_packet_t packets[$];
  dnb_rule_t old_rule;
  dnb_rule_t new_rule;
  dnb_entry_t entry;
  int index;
  int taken_before;

  either_start();
  index = winning_rule(stim, rules);
  old_rule = rules[index];
  new_rule = old_rule;
  new_rule.version = ~old_rule.version;
  new_rule.action = ~old_rule.action;
  writer.write_action({new_rule.version, new_rule.rule_id}, new_rule.action);
  for (int n = 0; n < 120; n++) packets.push_back(stim.packet_from_rule(old_rule, 1'b0));
  check(direct_keys_won(packets, int'(old_rule.rule_id)) > 0,
        $sformatf("nothing to check: rule %0d wins none of the keys sent across its row write",
                  old_rule.rule_id));

  // Keys that hit another rule first are not part of the race
  either_alt.hit     = 1'b1;
  either_alt.rule_id = new_rule.rule_id;
  either_alt.action  = new_rule.action;
  either_alt.error   = 1'b0;
  either_until       = 64'h7fff_ffff_ffff_ffff;
  either_on          = 1'b1;
  taken_before       = either_taken;
  entry = only_entry(new_rule);
  fork
    drv.drive(packets, 100, 1, 0);
    begin
      repeat (30) @(posedge clk);
      writer.write_row(index / DNB_ROWS, index % DNB_ROWS, entry.value[159:0],
                       entry.mask[159:0],
                       dnb_entry_writer::meta_word(entry.prio, entry.rule_id, entry.version,
                                                   1'b0, DNB_SW_VALID));
      either_until = kif.cycle;
      dnb_model_rule_remove(old_rule.handle);
      new_rule.handle = model_add_rule(new_rule);
      rules[index] = new_rule;
    end
  join
  drain();
  either_on = 1'b0;
  $display("direct: row write under traffic, %0d keys in flight took the new row",
           either_taken - taken_before);
endtask

// The action word of a rule rewritten under a stream of keys that hit it
task automatic direct_action_in_flight(dnb_stimulus stim, ref dnb_rule_t rules[$]);
  dnb_packet_t packets[$];
  dnb_rule_t r;
  bit [31:0] new_action;
  int index;
  int taken_before;

  index = winning_rule(stim, rules);
  r = rules[index];
  new_action = $urandom;
  for (int n = 0; n < 120; n++) packets.push_back(stim.packet_from_rule(r, 1'b0));
  check(direct_keys_won(packets, int'(r.rule_id)) > 0,
        $sformatf("nothing to check: rule %0d wins none of the keys sent across its action write",
                  r.rule_id));
  either_alt.hit     = 1'b1;
  either_alt.rule_id = r.rule_id;
  either_alt.action  = new_action;
  either_alt.error   = 1'b0;
  either_until       = 64'h7fff_ffff_ffff_ffff;
  either_on          = 1'b1;
  taken_before       = either_taken;
  fork
    drv.drive(packets, 100, 1, 0);
    begin
      repeat (30) @(posedge clk);
      writer.write_action({r.version, r.rule_id}, new_action);
      either_until = kif.cycle;
    end
  join
  drain();
  either_on = 1'b0;
  rules[index].action = new_action;
  $display("direct: action write under traffic, %0d keys in flight took the new word",
           either_taken - taken_before);
endtask

// =============================================================================
// sweep_access
// =============================================================================
// Each command register and BANK_BIND is written in the first cycles after
// reset, during the sweep, in a reset of its own.
task automatic test_sweep_access();
  dnb_stimulus stim;
  stim = new();
  shuffle_rule_ids();
  sweep_command(stim, 0);
  sweep_command(stim, 1);
  sweep_command(stim, 2);
  sweep_command(stim, 3);
  sweep_command(stim, 4);
  sweep_status_poll(stim, 0);
  sweep_status_poll(stim, 1);
endtask

// A miss key held valid through the sweep
task automatic sweep_key(dnb_stimulus stim, output longint accepted);
  dnb_packet_t packets[$];
  packets.push_back(stim.random_packet(DNB_PROF_IPV4));
  drv.drive(packets, 100, 1, 0);
  accepted = drv.first_accept;
endtask

task automatic sweep_command(dnb_stimulus stim, int kind);
  longint started;
  longint finished;
  longint accepted;
  bit [31:0] data;
  bit slverr;
  dnb_rule_t r;
  dnb_entry_t entry;
  dnb_rule_t rules[$];
  string names[5] = '{"ENTRY_CMD", "ACTION_CMD", "CODE_CMD", "PHASE_CTRL", "BANK_BIND"};

  reset_quiet(6, {"reset before ", names[kind]});
  watch_first_ready();
  fork
    sweep_key(stim, accepted);
  join_none

  // Registers that answer at once
  started = kif.cycle;
  reg_expect_read(DNB_REG_ID, DNB_ID_VALUE, 1'b0, "ID during the sweep");
  reg_expect_read(DNB_REG_STATUS, 32'h2, 1'b0, "STATUS during the sweep");
  reg_expect_read(DNB_REG_INT_STATUS, 32'h0, 1'b0, "INT_STATUS during the sweep");
  check(kif.cycle - started == 6, $sformatf("three reads during the sweep took %0d edges",
                                            kif.cycle - started));

  r = rule_any(DNB_PROF_IPV4, 3, take_rule_id(), 1'b1, $urandom);
  r.dst_lo = 16'd4000;
  r.dst_hi = 16'd4000;
  r.proto_value = 8'd17;
  r.proto_mask = 8'h00;
  entry = only_entry(r);
  started = kif.cycle;
  case (kind)
    0: begin
      writer.stage(entry.value[159:0], entry.mask[159:0],
                   dnb_entry_writer::meta_word(entry.prio, entry.rule_id, entry.version, 1'b0,
                                               DNB_SW_VALID));
      started = kif.cycle;
      reg_expect_write(DNB_REG_ENTRY_CMD, entry_cmd_word(2 * DNB_ROWS + 9, DNB_ECMD_WRITE), 4'hf,
                       1'b0, "ENTRY_CMD WRITE during the sweep");
    end
    1: begin
      apb.write_ok(DNB_REG_ACTION_DATA, r.action);
      started = kif.cycle;
      reg_expect_write(DNB_REG_ACTION_CMD, {15'h0, 1'b1, 5'h0, r.version, r.rule_id}, 4'hf,
                       1'b0, "ACTION_CMD write during the sweep");
    end
    2: begin
      apb.write_ok(DNB_REG_CODE_BOUNDS, 32'h2000_1000);
      started = kif.cycle;
      reg_expect_write(DNB_REG_CODE_CMD, 32'h0001_1000 | 32'h205, 4'hf, 1'b0,
                       "CODE_CMD write during the sweep");
    end
    3: begin
      reg_expect_write(DNB_REG_PHASE_CTRL, 32'h1, 4'hf, 1'b0, "PHASE_CTRL during the sweep");
    end
    default: begin
      reg_expect_write(DNB_REG_BANK_BIND, 32'h0000_0030, 4'hf, 1'b0,
                       "BANK_BIND during the sweep");
    end
  endcase
  finished = kif.cycle;
  check(finished - started > 1000, $sformatf("%s waited only %0d edges", names[kind],
                                             finished - started));
  wait (first_ready_edge > 0);
  check(finished >= first_ready_edge - 1, $sformatf(
        "%s written during the sweep completed on edge %0d, key_ready first high on edge %0d",
        names[kind], finished, first_ready_edge));
  // The conditions of waits in tasks not yet called are evaluated by Verilator
  // too, at time 0 before drv is constructed, so each of them tests it first.
  wait (drv != null && drv.accepted > 0 && drv.first_accept >= 0);
  check(drv.first_accept == first_ready_edge, $sformatf(
        "key held through the sweep accepted on edge %0d, key_ready first high on edge %0d",
        drv.first_accept, first_ready_edge));
  drain();

  // The effect is still present
  case (kind)
    // The bank of the entry cannot be bound any more while it holds the
    // entry, so the entry is read back instead of looked up.
    0: begin
      row_image_t image;
      image.value = entry.value[159:0];
      image.mask  = entry.mask[159:0];
      image.meta  = dnb_entry_writer::meta_word(entry.prio, entry.rule_id, entry.version, 1'b0,
                                                DNB_SW_VALID);
      expect_row(2 * DNB_ROWS + 9, image, 1'b0, DNB_ST_VALID, "entry written during the sweep");
      expect_shadow(2 * DNB_ROWS + 9, image, "entry written during the sweep");
      reg_expect_write(DNB_REG_BANK_BIND, 32'h0000_0010, 4'hf, 1'b1,
                       "binding the bank of the entry written during the sweep");
    end
    1: begin
      expect_action({r.version, r.rule_id}, r.action, 2'b00, "action written during the sweep");
      set_bank_bind(16'h0010);
      set_profile_en(3'b001);
      writer.write_entry(entry, 2, 9);
      r.handle = model_add_rule(r);
      dnb_model_action_write(int'({r.version, r.rule_id}), int'(r.action));
      rules.push_back(r);
      send_mixed(stim, rules, 200, 3'b001, 100);
    end
    2: begin
      reg_expect_write(DNB_REG_CODE_CMD, 32'h0000_0205, 4'hf, 1'b0, "CODE_CMD read");
      reg_expect_read(DNB_REG_CODE_BOUNDS, 32'h2000_1000, 1'b0, "code bounds written in sweep");
      reg_expect_read(DNB_REG_CODE_STATUS, 32'h1, 1'b0, "code entry valid");
    end
    3: reg_expect_read(DNB_REG_STATUS, 32'h7, 1'b0, "phase flipped after the sweep");
    default: begin
      int hits_before;
      reg_expect_read(DNB_REG_BANK_BIND, 32'h0000_0030, 1'b0, "binding after the sweep");
      r.profile = DNB_PROF_EGRESS;
      r.rule_id = 10'(take_rule_id());
      entry = only_entry(r);
      cfg_bank_bind = 16'h0030;
      set_profile_en(3'b100);
      writer.write_action({r.version, r.rule_id}, r.action);
      writer.write_entry(entry, 2, 9);
      r.handle = model_add_rule(r);
      rules.push_back(r);
      hits_before = sb.hits;
      send_mixed(stim, rules, 200, 3'b100, 100);
      check(sb.hits > hits_before, "lookups hit an entry of the bank bound during the sweep");
    end
  endcase
endtask

// STATUS read back to back across the end of the sweep, on both cycle phases
task automatic sweep_status_poll(dnb_stimulus stim, int phase);
  bit [31:0] status;
  bit slverr;
  longint done_edge;
  longint accepted;
  longint started;
  int changes;
  bit [31:0] previous;

  reset_quiet(6 + phase, "reset before STATUS polling");
  watch_first_ready();
  fork
    sweep_key(stim, accepted);
  join_none
  previous = 32'h2;
  changes = 0;
  done_edge = -1;
  started = kif.cycle;
  do begin
    apb.read(DNB_REG_STATUS, status, slverr);
    check(!slverr && (status == 32'h2 || status == 32'h3),
          $sformatf("STATUS 0x%08h pslverr %0b while polling", status, slverr));
    if (status != previous) begin
      changes++;
      done_edge = kif.cycle;
    end
    previous = status;
  end while (status != 32'h3 && kif.cycle - started < 10000);
  check(changes == 1, "STATUS.INIT_DONE rises once");
  wait (first_ready_edge > 0);
  check(done_edge >= first_ready_edge - 1 && done_edge <= first_ready_edge + 2, $sformatf(
        "first read with INIT_DONE on edge %0d, key_ready first high on edge %0d", done_edge,
        first_ready_edge));
  reg_expect_read(DNB_REG_INT_STATUS, 32'h1, 1'b0, "INT_STATUS.INIT_DONE after the sweep");
  wait (drv != null && drv.accepted > 0 && drv.first_accept >= 0);
  check(drv.first_accept == first_ready_edge, $sformatf(
        "key held through the sweep accepted on edge %0d, key_ready first high on edge %0d",
        drv.first_accept, first_ready_edge));
  drain();
endtask

// =============================================================================
// reset_mid
// =============================================================================
task automatic test_reset_mid();
  dnb_stimulus stim;
  dnb_rule_t rules[$];
  dnb_packet_t packets[$];
  int written;
  int row;
  bit waiting;

  stim = new();
  shuffle_rule_ids();
  reg_build_map();

  // Traffic on a loaded table
  set_profile_en(3'b101);
  set_bank_bind(16'h3055);
  single_entry_rules(stim, DNB_PROF_IPV4, 30, rules);
  writer.place_rules(rules, 8'h0f, written);
  send_mixed(stim, rules, 300, 3'b101, 100);

  // Reset in mid traffic, in the middle of a clock cycle
  stim.mixed_keys(rules, 400, 3'b101, packets);
  fork
    begin : traffic
      drv.drive(packets, 100, 1, 0);
    end
    begin
      repeat (40 + stim.pick(40)) @(posedge clk);
      #3;
      disable traffic;
    end
  join
  reset_quiet(5, "reset in mid traffic");
  reset_after(stim, rules);

  // Reset while an entry command waits for its slot
  set_profile_en(3'b001);
  set_bank_bind(16'h0055);
  row = DNB_ROWS + 33;
  writer.stage({5{32'h5a5a_a5a5}}, '0,
               dnb_entry_writer::meta_word(16'h1, 10'h3c, 1'b0, 1'b0, DNB_SW_VALID));
  // A command that happens to meet its slot at once is let finish and retried
  waiting = 1'b0;
  for (int attempt = 0; attempt < 8 && !waiting; attempt++) begin
    @(posedge clk);
    aif.psel    <= 1'b1;
    aif.penable <= 1'b0;
    aif.pwrite  <= 1'b1;
    aif.paddr   <= DNB_REG_ENTRY_CMD;
    aif.pwdata  <= entry_cmd_word(row, DNB_ECMD_WRITE);
    aif.pstrb   <= 4'hf;
    @(posedge clk);
    aif.penable <= 1'b1;
    @(posedge clk);
    #2;
    waiting = aif.pready === 1'b0;
    if (!waiting) apb.idle();
  end
  check(waiting, "ENTRY_CMD waiting for its slot when reset is asserted");
  reset_quiet(4, "reset during a waiting ENTRY_CMD");
  reset_after(stim, rules);
  begin
    row_image_t image;
    image.value = '0;
    image.mask  = '0;
    image.meta  = '0;
    expect_row(row, image, 1'b0, DNB_ST_FREE, "row of the command cut by reset");
  end
endtask

// After a reset: quiet outputs checked by reset_quiet, a key held through the
// sweep, reset values, empty tables and misses
task automatic reset_after(dnb_stimulus stim, dnb_rule_t rules[$]);
  longint accepted;
  dnb_rule_t none[$];
  watch_first_ready();
  fork
    sweep_key(stim, accepted);
  join_none
  wait_init();
  wait (drv != null && drv.accepted > 0 && drv.first_accept >= 0);
  check(drv.first_accept == first_ready_edge, $sformatf(
        "key after reset accepted on edge %0d, key_ready first high on edge %0d",
        drv.first_accept, first_ready_edge));
  drain();
  reg_build_map();
  reg_check_all("after reset");
  for (int i = 0; i < 6 && i < rules.size(); i++) begin
    row_image_t image;
    image.value = '0;
    image.mask  = '0;
    image.meta  = '0;
    expect_row(i, image, 1'b0, DNB_ST_FREE, "row after reset");
    expect_action({rules[i].version, rules[i].rule_id}, 32'h0, 2'b00, "action after reset");
  end
  set_profile_en(3'b101);
  set_bank_bind(16'h3055);
  send_mixed(stim, rules, 300, 3'b101, 100);
  check(sb.results > 0, "lookups after reset");
  set_profile_en(3'b000);
  set_bank_bind(16'h0000);
endtask

// =============================================================================
// random_init
// =============================================================================
// Run from a random start of every register, which the test list asks of the
// simulator. The first reset comes from tb_top.
task automatic test_random_init();
  dnb_stimulus stim;
  dnb_rule_t v4[$];
  dnb_rule_t eg[$];
  int written;
  stim = new();
  shuffle_rule_ids();
  reg_build_map();
  reg_check_all("after reset from a random start");
  set_profile_en(3'b101);
  set_bank_bind(16'hf055);
  random_result_words();
  random_rules(stim, DNB_PROF_IPV4, 60, 4 * DNB_ROWS, 40, 60, v4);
  random_rules(stim, DNB_PROF_EGRESS, 30, 2 * DNB_ROWS, 40, 60, eg);
  writer.place_rules(v4, 8'h0f, written);
  writer.place_rules(eg, 8'hc0, written);
  v4 = {v4, eg};
  send_mixed(stim, v4, plusarg_int("KEYS", 3000), 3'b101, 85);
endtask

// =============================================================================
// upsets
// =============================================================================
localparam int UPSET_VALUE    = 0;
localparam int UPSET_MASK     = 1;
localparam int UPSET_PRIORITY = 2;
localparam int UPSET_RULE_ID  = 3;
localparam int UPSET_VERSION  = 4;
localparam int UPSET_POISON   = 5;
localparam int UPSET_PARITY   = 6;
localparam int UPSET_STATE    = 7;

// One bit of one row field inverted; calling it again restores the row. The
// bank index of the storage path must be a constant, so each bank has its
// own process.
event flip_event;
int   flip_bank;
int   flip_row;
int   flip_field;
int   flip_bit;

for (genvar b = 0; b < DNB_BANKS; b++) begin : g_row_flip
  always @(flip_event) begin
    if (flip_bank == b) begin
      case (flip_field)
        UPSET_VALUE:
        dut.u_ta.g_bank[b].u_bank.ta_value_q[flip_row][flip_bit] =
            ~dut.u_ta.g_bank[b].u_bank.ta_value_q[flip_row][flip_bit];
        UPSET_MASK:
        dut.u_ta.g_bank[b].u_bank.ta_mask_q[flip_row][flip_bit] =
            ~dut.u_ta.g_bank[b].u_bank.ta_mask_q[flip_row][flip_bit];
        UPSET_PRIORITY:
        dut.u_ta.g_bank[b].u_bank.ta_priority_q[flip_row][flip_bit] =
            ~dut.u_ta.g_bank[b].u_bank.ta_priority_q[flip_row][flip_bit];
        UPSET_RULE_ID:
        dut.u_ta.g_bank[b].u_bank.ta_rule_id_q[flip_row][flip_bit] =
            ~dut.u_ta.g_bank[b].u_bank.ta_rule_id_q[flip_row][flip_bit];
        UPSET_VERSION:
        dut.u_ta.g_bank[b].u_bank.ta_version_q[flip_row] =
            ~dut.u_ta.g_bank[b].u_bank.ta_version_q[flip_row];
        UPSET_POISON:
        dut.u_ta.g_bank[b].u_bank.ta_poison_q[flip_row] =
            ~dut.u_ta.g_bank[b].u_bank.ta_poison_q[flip_row];
        UPSET_PARITY:
        dut.u_ta.g_bank[b].u_bank.ta_parity_q[flip_row] =
            ~dut.u_ta.g_bank[b].u_bank.ta_parity_q[flip_row];
        default:
        dut.u_ta.g_bank[b].u_bank.ta_state_q[flip_row][flip_bit] =
            ~dut.u_ta.g_bank[b].u_bank.ta_state_q[flip_row][flip_bit];
      endcase
    end
  end
end

task automatic row_flip(int position, int field, int bit_index);
  flip_bank  = position / DNB_ROWS;
  flip_row   = position % DNB_ROWS;
  flip_field = field;
  flip_bit   = bit_index;
  ->flip_event;
  #0;
endtask

int unsigned upset_flagged_seen = 0;
bit          upset_used[int];

task automatic upset_int_check(int bit_index, bit expected, string what);
  bit [31:0] status;
  apb.read_ok(DNB_REG_INT_STATUS, status);
  check(status[bit_index] == expected, $sformatf("%s: INT_STATUS 0x%08h, bit %0d expected %0b",
                                                 what, status, bit_index, expected));
  apb.write_ok(DNB_REG_INT_STATUS, 32'h3f);
endtask

// A rule that wins a key built from it, one not yet upset where there is one.
// A row upset again may have its record taken as a repeat.
function automatic int upset_fresh_winner(dnb_stimulus stim, dnb_rule_t rules[$],
                                          bit used[int]);
  int fallback;
  fallback = -1;
  for (int attempt = 0; attempt < 400; attempt++) begin
    int index;
    dnb_packet_t p;
    index = stim.pick(rules.size());
    p = stim.packet_from_rule(rules[index], 1'b0);
    if (stress_answer(p).handle != rules[index].handle) continue;
    if (!used.exists(index)) return index;
    fallback = index;
  end
  check(fallback >= 0, "no rule wins a key of its own");
  return fallback < 0 ? 0 : fallback;
endfunction

task automatic test_upsets();
  dnb_stimulus stim;
  dnb_rule_t rules[$];
  int written;
  string field_names[8] = '{"value", "mask", "priority", "rule ID", "version", "poison",
                            "parity", "state"};

  stim = new();
  shuffle_rule_ids();
  set_profile_en(3'b101);
  set_bank_bind(16'h0055);
  random_result_words();
  single_entry_rules(stim, DNB_PROF_IPV4, 48, rules);
  writer.place_rules(rules, 8'h0f, written);
  send_mixed(stim, rules, 300, 3'b101, 100);
  upset_int_check(DNB_INT_ROW_ERROR, 1'b0, "no row error before upsets");

  // Each row field of a winning row, a different row each time
  for (int field = UPSET_VALUE; field <= UPSET_STATE; field++) begin
    int index;
    int bit_index;
    int flagged;
    int flagged_before;
    dnb_entry_t entry;
    if (field == UPSET_MASK) continue;
    index = upset_fresh_winner(stim, rules, upset_used);
    upset_used[index] = 1'b1;
    entry = only_entry(rules[index]);
    case (field)
      UPSET_VALUE: begin
        do bit_index = stim.pick(DNB_KEY_W); while (!entry.mask[bit_index]);
      end
      UPSET_PRIORITY: bit_index = stim.pick(DNB_PRI_W);
      UPSET_RULE_ID:  bit_index = stim.pick(DNB_RID_W);
      UPSET_STATE:    bit_index = stim.pick(3);
      default:        bit_index = 0;
    endcase
    row_field_upset(stim, rules, index, index, 0, field, bit_index, 3'b101,
                    {field_names[field], " upset"}, flagged);
    upset_flagged_seen += flagged;

    flagged_before = sb.flagged;
    send_mixed(stim, rules, 100, 3'b101, 100);
    check(sb.flagged == flagged_before, {field_names[field], " repaired: flagged results"});
  end
  $display("upsets: %0d results flagged by row upsets before their repair", upset_flagged_seen);
  check(upset_flagged_seen > 0, "no row upset was seen by a lookup before its repair");

  upset_mask_all_dont_care(stim, rules);
  upset_action(stim, rules);
  upset_code_table(stim, rules);
endtask

// A one-care-bit entry whose care bit is upset matches every key, so it wins
// every key that no earlier entry takes, and each such result is flagged
// until the repair.
task automatic upset_mask_all_dont_care(dnb_stimulus stim, ref dnb_rule_t rules[$]);
  dnb_rule_t one_bit;
  dnb_rule_t anything;
  dnb_rule_t set[$];
  dnb_packet_t packets[$];
  dnb_expect_t repaired[$];
  dnb_expect_t unrepaired[$];
  int position;
  int flagged;
  int flagged_before;
  int care_bit;
  int prio;
  int winner_prios[$];

  // Keys without SYN, which the entry does not match before the upset
  for (int n = 0; n < 300; n++) begin
    dnb_packet_t p;
    p = stim.random_packet(DNB_PROF_IPV4);
    p.tcp_flags[DNB_TCP_SYN] = 1'b0;
    packets.push_back(p);
  end

  // Ahead of the median winner of such keys, so that the rules ahead of the
  // entry keep their keys and the keys of the later ones move to it
  winner_prios.delete();
  foreach (packets[n]) begin
    dnb_packet_t p;
    int winner;
    int profile;
    int hit;
    int rule_id;
    int action;
    int error;
    p = packets[n];
    winner = dnb_model_lookup(int'(p.ip_version), int'(p.direction), p.src_addr, p.dst_addr,
                              int'(p.src_port), int'(p.dst_port), int'(p.protocol),
                              int'(p.tcp_flags), int'(p.frag_flags), int'(p.ingress_port),
                              int'(p.egress_port), int'(p.vlan_id), int'(p.vlan_pri), profile,
                              hit, rule_id, action, error);
    foreach (rules[i]) if (hit != 0 && rules[i].handle == winner) winner_prios.push_back(rules[i].prio);
  end
  winner_prios.sort();
  prio = winner_prios.size() > 0 ? int'(winner_prios[winner_prios.size()/2]) - 1 : 0;
  if (prio < 0) prio = 0;
  one_bit = rule_any(DNB_PROF_IPV4, prio, take_rule_id(), 1'b0, 32'h0000_0a01);
  one_bit.flags_value = 6'h02;
  one_bit.flags_mask  = 6'h3d;
  care_bit = DNB_K4_TCP_FLAGS + DNB_TCP_SYN;

  // Rebuild the table with the new rule in its place
  set = rules;
  set.push_back(one_bit);
  sort_rules(set);
  foreach (set[i]) if (set[i].handle >= 0) dnb_model_rule_remove(set[i].handle);
  foreach (set[i]) set[i].handle = -1;
  writer.place_rules(set, 8'h0f, position);
  foreach (set[i]) if (set[i].rule_id == one_bit.rule_id) position = i;
  one_bit = set[position];
  send_mixed(stim, set, 200, 3'b001, 100);

  // The upset entry matches every key without SYN that no earlier entry takes
  anything = one_bit;
  anything.flags_mask = 6'h3f;
  row_answers(packets, repaired);
  dnb_model_rule_remove(one_bit.handle);
  anything.handle = model_add_rule(anything);
  dnb_model_rule_fault(anything.handle, FAULT_ROW);
  row_answers(packets, unrepaired);
  dnb_model_rule_remove(anything.handle);
  one_bit.handle = model_add_rule(one_bit);
  set[position] = one_bit;
  rules = set;
  row_upset_window(position, UPSET_MASK, care_bit, row_entry_image(only_entry(one_bit), 0, 1'b0),
                   packets, repaired, unrepaired, "mask upset", flagged);
  $display("upsets: all-don't-care entry at position %0d flagged %0d of %0d keys without SYN",
           position, flagged, packets.size());

  flagged_before = sb.flagged;
  send_mixed(stim, rules, 200, 3'b001, 100);
  check(sb.flagged == flagged_before, "mask repaired: flagged results");
endtask
