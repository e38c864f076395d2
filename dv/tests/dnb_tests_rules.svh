// =============================================================================
// dnb_tests_rules.svh : rule command tests through the rings
// =============================================================================

// =============================================================================
// Common setup
// =============================================================================
bit        rules_stop;
bit        rules_running;
dnb_rule_t rules_known[int];
int        rules_coded_field[$];
int        rules_coded_layer[$];
int        rules_coded_lo[$];
int        rules_coded_hi[$];

// Both rings at random bases in the upper address space
task automatic rules_rings(int cmd_size, int cpl_size, bit release_pause = 1'b1);
  bit [39:0] cmd_base;
  bit [39:0] cpl_base;
  cmd_base = {8'($urandom_range(1, 255)), $urandom} & ~40'h7f;
  cpl_base = {8'($urandom_range(1, 255)), $urandom} & ~40'hf;
  if (cpl_base < cmd_base + 40'(DNB_CMD_BYTES * cmd_size) &&
      cmd_base < cpl_base + 40'(DNB_CPL_BYTES * cpl_size))
    cpl_base = cmd_base + 40'(DNB_CMD_BYTES * cmd_size);
  ring.configure(cmd_base, cmd_size, cpl_base, cpl_size, release_pause);
endtask

// Profiles, bindings and rings, with every result checked against the old or
// the new table of the commands in flight
task automatic rules_setup(bit [15:0] binding, int cmd_size = 16, int cpl_size = 16);
  set_profile_en(3'b111);
  set_bank_bind(binding);
  mon.axi_idle = 1'b0;
  sb.deferred = 1'b1;
  sb.reset_windows();
  rules_known.delete();
  rules_rings(cmd_size, cpl_size);

  // Without the ring registers every command would wait for the watchdog
  if (!ring.usable) begin
    check(0, "the ring registers refused their configuration");
    $display("TEST FAILED: %s (%0d errors)", test_name, tb_errors);
    $finish;
  end
endtask

// Placement model beside the array, bound as the block is. Every later
// command is compared with it, so the array must still be empty.
task automatic rules_place_check();
  ring.pm.start(cfg_bank_bind);
endtask

// Positions of a profile, the even bank of each pair for IPv6
function automatic int rules_profile_size(int profile);
  int banks;
  banks = 0;
  for (int b = 0; b < DNB_BANKS; b++) if (cfg_bank_bind[2*b+:2] == 2'(profile + 1)) banks++;
  return (profile == DNB_PROF_IPV6 ? banks / 2 : banks) * DNB_ROWS;
endfunction

// Code tables with a few ranges in each layer, made active by a flip and
// given to the model
task automatic rules_code_tables();
  int ranges[2][2][4][2] = '{
      '{'{'{0, 1023}, '{1024, 4095}, '{8080, 8080}, '{20000, 30000}},
        '{'{80, 80}, '{443, 443}, '{1000, 2000}, '{50000, 65535}}},
      '{'{'{0, 0}, '{53, 53}, '{100, 199}, '{6000, 6999}},
        '{'{22, 22}, '{23, 1023}, '{1024, 1024}, '{40000, 40100}}}};
  bit [31:0] status;
  ring.pause();
  rules_coded_field.delete();
  rules_coded_layer.delete();
  rules_coded_lo.delete();
  rules_coded_hi.delete();
  for (int f = 0; f < 2; f++)
    for (int l = 0; l < 2; l++)
      for (int s = 0; s < 4; s++) write_code(f, l, s, ranges[f][l][s][0], ranges[f][l][s][1], 1'b1);
  apb.write_ok(DNB_REG_PHASE_CTRL, 32'h1);
  apb.read_ok(DNB_REG_STATUS, status);
  check(status[DNB_STATUS_PHASE] == 1'b1, "phase 1 after the flip");
  dnb_model_code_flip();
  for (int f = 0; f < 2; f++)
    for (int l = 0; l < 2; l++)
      for (int s = 0; s < 4; s++) begin
        dnb_model_code_entry(f, l, s, 1, ranges[f][l][s][0], ranges[f][l][s][1]);
        rules_coded_field.push_back(f);
        rules_coded_layer.push_back(l);
        rules_coded_lo.push_back(ranges[f][l][s][0]);
        rules_coded_hi.push_back(ranges[f][l][s][1]);
      end
  ring.resume();
endtask

// A rule with each port field ANY, RANGE or CODED. The code of a CODED
// field is its slot plus one, slots being written in order above.
function automatic dnb_rule_t rules_random_rule(dnb_stimulus stim, int profile, int rule_id,
                                                int ranges, bit allow_coded = 1'b1);
  dnb_rule_t r;
  r = stim.random_rule(profile, stim.pick(64), rule_id);
  r.src_lo = 16'h0000;
  r.src_hi = 16'hffff;
  r.dst_lo = 16'h0000;
  r.dst_hi = 16'hffff;
  for (int f = 0; f < 2; f++) begin
    bit [15:0] lo;
    bit [15:0] hi;
    int layer;
    int code;
    if (ranges == 0 || (ranges == 1 && f != stim.pick(2))) continue;
    layer = -1;
    code = 0;
    if (allow_coded && stim.chance(35)) begin
      int choices[$];
      foreach (rules_coded_field[i])
        if (rules_coded_field[i] == f && (profile != DNB_PROF_IPV6 || rules_coded_layer[i] == 0))
          choices.push_back(i);
      if (choices.size() > 0) begin
        int i;
        i = choices[stim.pick(choices.size())];
        layer = rules_coded_layer[i];
        code = 1 + (i % 4);
        lo = 16'(rules_coded_lo[i]);
        hi = 16'(rules_coded_hi[i]);
      end
    end
    if (layer < 0) begin
      do stim.random_range(lo, hi); while (lo == 16'h0000 && hi == 16'hffff);
    end
    if (f == 0) begin
      r.src_lo = lo;
      r.src_hi = hi;
      r.src_layer = layer;
      r.src_code = code;
    end else begin
      r.dst_lo = lo;
      r.dst_hi = hi;
      r.dst_layer = layer;
      r.dst_code = code;
    end
  end
  return r;
endfunction

// Keys near the known rules of every profile, and random keys
task automatic rules_traffic(dnb_stimulus stim, int valid_percent = 100);
  dnb_packet_t packets[$];
  dnb_rule_t known[$];
  rules_running = 1'b1;
  while (!rules_stop) begin
    known.delete();
    foreach (rules_known[id]) known.push_back(rules_known[id]);
    packets.delete();
    stim.mixed_keys(known, 64, 3'b111, packets);
    drv.drive(packets, valid_percent, 16, 4);
  end
  rules_running = 1'b0;
endtask

task automatic rules_traffic_start(dnb_stimulus stim, int valid_percent = 100);
  rules_stop = 1'b0;
  rules_running = 1'b1;
  fork
    rules_traffic(stim, valid_percent);
  join_none
endtask

task automatic rules_traffic_stop();
  rules_stop = 1'b1;
  wait (!rules_running);
  drain();
endtask

// One command, posted and completed
task automatic rules_command(bit [3:0] opcode, dnb_rule_t r, output int cmd);
  dnb_record_t rec;
  rec = rule_record(opcode, r);
  if (opcode != DNB_CMD_DELETE) rules_known[int'(r.rule_id)] = r;
  ring.post(rec, cmd);
  ring.collect(cmd + 1);
endtask

task automatic rules_record(dnb_record_t rec, output int cmd);
  ring.post(rec, cmd);
  ring.collect(cmd + 1);
endtask

// Status and reason of a completed command against the test's own
// expectation, besides the model's
function automatic void rules_expect(int cmd, bit [3:0] status, bit [7:0] reason, string what);
  check(cmd >= 0 && cmd < ring.completed, {what, ": command completed"});
  if (cmd < 0 || cmd >= ring.completed) return;
  check(ring.result[cmd].status == status && ring.result[cmd].reason == reason, $sformatf(
        "%s: status %0d reason %0d, expected %0d reason %0d", what, ring.result[cmd].status,
        ring.result[cmd].reason, status, reason));
endfunction

function automatic void rules_report(string name);
  ring.report(name);
  $display("%s: %0d keys in command windows, of which %0d showed the new table and %0d the old one where the two differ",
           name, sb.window_keys, sb.new_answers, sb.old_answers);
endfunction

// =============================================================================
// rules_random
// =============================================================================
task automatic test_rules_random();
  dnb_stimulus stim;
  int commands;
  int depth;
  int live[$];
  int cmd;

  stim = new();
  shuffle_rule_ids();
  commands = plusarg_int("CMDS", 60);
  depth = plusarg_int("DEPTH", 3);
  rules_setup(16'hfa55);
  rules_place_check();
  rules_code_tables();
  axi.ready_percent = 70;
  axi.valid_percent = 70;
  axi.stall_percent = 1;
  axi.stall_max = 150;
  rules_traffic_start(stim);

  for (int n = 0; n < commands; n++) begin
    dnb_rule_t r;
    bit [3:0] opcode;
    int profile;
    int id;
    int choice;
    profile = stim.pick(3);
    choice = stim.pick(100);

    // Live IDs as the model has them so far
    live.delete();
    foreach (rules_known[k]) begin
      int p;
      int v;
      int e;
      if (dnb_model_rule_state(k, p, v, e)) live.push_back(k);
    end

    if (live.size() == 0 || choice < 45) begin
      opcode = DNB_CMD_INSERT;
      id = stim.chance(5) && live.size() > 0 ? live[stim.pick(live.size())] : take_rule_id();
      r = rules_random_rule(stim, profile, id, stim.pick(3));
    end else if (choice < 75) begin
      opcode = DNB_CMD_DELETE;
      id = stim.chance(5) ? take_rule_id() : live[stim.pick(live.size())];
      r = rule_any(profile, 0, id, 1'b0, 32'h0);
    end else begin
      opcode = DNB_CMD_MODIFY;
      id = stim.chance(5) ? take_rule_id() : live[stim.pick(live.size())];
      if (rules_known.exists(id)) profile = rules_known[id].profile;
      r = rules_random_rule(stim, profile, id, stim.pick(3));
    end
    ring.post(rule_record(opcode, r), cmd);
    if (opcode != DNB_CMD_DELETE) rules_known[id] = r;

    // Keep a few commands in flight, so that fetches overlap execution
    if (ring.outstanding() >= depth) ring.collect(ring.completed + 1);
  end
  ring.collect_all();
  ring.check_cpl_prod();
  rules_traffic_stop();
  sb.settle();
  rules_report("rules_random");
  check(ring.status_count[DNB_CS_OK] > commands / 4, "at least a quarter of the commands succeed");
  check(sb.new_answers > 0, "some result inside a command window showed the new table");
endtask

// =============================================================================
// cmd_checks
// =============================================================================
// One refused record per check of the specification, each expected with its
// own status and reason, while lookups run against a few live rules
task automatic cmd_case(dnb_record_t rec, bit [3:0] status, bit [7:0] reason, string what);
  int cmd;
  rules_record(rec, cmd);
  rules_expect(cmd, status, reason, what);
endtask

task automatic test_cmd_checks();
  dnb_stimulus stim;
  dnb_rule_t base4;
  dnb_rule_t base6;
  dnb_rule_t r;
  dnb_record_t rec;
  int cmd;
  int id4;
  int id6;
  int free_id;
  int w0_bits[$];
  int other_bits[$];

  w0_bits = '{4, 11, 26, 31};
  other_bits = '{100, DNB_CMDF_SRC_FIELD + 34, DNB_CMDF_DST_FIELD + 63, DNB_CMDF_SRC_FIELD + 47,
                 DNB_CMDF_VALUE, DNB_CMDF_MASK + DNB_K4_SRC_PORT + 3,
                 DNB_CMDF_VALUE + DNB_K4_DST_CODE1 + 6, DNB_CMDF_MASK + 200,
                 DNB_CMDF_RSVD_TAIL + 127};
  stim = new();
  shuffle_rule_ids();
  rules_setup(16'hfa55);
  rules_code_tables();
  rules_traffic_start(stim);

  // Live rules that the refused commands name or overlap
  id4 = take_rule_id();
  id6 = take_rule_id();
  free_id = take_rule_id();
  base4 = rules_random_rule(stim, DNB_PROF_IPV4, id4, 1, 1'b0);
  base6 = rules_random_rule(stim, DNB_PROF_IPV6, id6, 1, 1'b0);
  rules_command(DNB_CMD_INSERT, base4, cmd);
  rules_expect(cmd, DNB_CS_OK, DNB_CR_NONE, "first IPv4 rule");
  rules_command(DNB_CMD_INSERT, base6, cmd);
  rules_expect(cmd, DNB_CS_OK, DNB_CR_NONE, "first IPv6 rule");
  r = base4;
  r.rule_id = 10'(free_id);

  // Check 1
  rec = rule_record(DNB_CMD_INSERT, r);
  rec[DNB_CMDF_OPCODE+:4] = DNB_CMD_NOP;
  cmd_case(rec, DNB_CS_MALFORMED, DNB_CR_OPCODE, "opcode 0");
  rec[DNB_CMDF_OPCODE+:4] = 4'd5;
  cmd_case(rec, DNB_CS_MALFORMED, DNB_CR_OPCODE, "opcode 5");
  // A rule record sent as REENCODE sets bits that a REENCODE reserves
  rec[DNB_CMDF_OPCODE+:4] = DNB_CMD_REENCODE;
  cmd_case(rec, DNB_CS_MALFORMED, DNB_CR_RESERVED, "opcode 4 with rule fields");
  rec[DNB_CMDF_OPCODE+:4] = 4'hf;
  rec[5] = 1'b1;
  cmd_case(rec, DNB_CS_MALFORMED, DNB_CR_OPCODE, "opcode 15 with a reserved bit");

  // Check 2
  foreach (w0_bits[i]) begin
    int b;
    b = w0_bits[i];
    rec = rule_record(DNB_CMD_INSERT, r);
    rec[b] = 1'b1;
    cmd_case(rec, DNB_CS_MALFORMED, DNB_CR_RESERVED, $sformatf("INSERT with W0 bit %0d", b));
  end
  rec = rule_record(DNB_CMD_DELETE, base4);
  rec[12] = 1'b1;
  cmd_case(rec, DNB_CS_MALFORMED, DNB_CR_RESERVED, "DELETE with W0 bit 12");
  rec = rule_record(DNB_CMD_INSERT, r);
  rec[DNB_CMDF_PROFILE+:2] = 2'd3;
  rec[28] = 1'b1;
  cmd_case(rec, DNB_CS_MALFORMED, DNB_CR_RESERVED, "reserved W0 bit before PROFILE 3");

  // Check 3
  rec = rule_record(DNB_CMD_INSERT, r);
  rec[DNB_CMDF_PROFILE+:2] = 2'd3;
  rec[DNB_CMDF_RSVD_TAIL+5] = 1'b1;
  cmd_case(rec, DNB_CS_MALFORMED, DNB_CR_PROFILE, "PROFILE 3 before other reserved bits");

  // Check 4
  foreach (other_bits[i]) begin
    int b;
    b = other_bits[i];
    rec = rule_record(DNB_CMD_INSERT, r);
    rec[b] = 1'b1;
    rec[DNB_CMDF_SRC_FIELD+DNB_PF_MODE+:2] = DNB_PM_BAD;
    cmd_case(rec, DNB_CS_MALFORMED, DNB_CR_RESERVED, $sformatf("record bit %0d before MODE 3", b));
  end
  rec = rule_record(DNB_CMD_INSERT, base6);
  rec[DNB_CMDF_RULE_ID+:10] = 10'(free_id);
  rec[DNB_CMDF_MASK+DNB_K6_DST_CODE0+2] = 1'b1;
  cmd_case(rec, DNB_CS_MALFORMED, DNB_CR_RESERVED, "IPv6 MASK bit in a code field");
  rec = rule_record(DNB_CMD_DELETE, base4);
  rec[DNB_CMDF_RSVD_TAIL+1] = 1'b1;
  rec[DNB_CMDF_SRC_FIELD+DNB_PF_MODE+:2] = DNB_PM_BAD;
  rec[200] = 1'b1;
  cmd_case(rec, DNB_CS_OK, DNB_CR_NONE, "DELETE reads only W0");
  rules_known.delete(id4);
  rules_command(DNB_CMD_INSERT, base4, cmd);
  rules_expect(cmd, DNB_CS_OK, DNB_CR_NONE, "IPv4 rule again");

  // Check 5
  rec = rule_record(DNB_CMD_INSERT, r);
  rec[DNB_CMDF_DST_FIELD+DNB_PF_MODE+:2] = DNB_PM_BAD;
  rec[DNB_CMDF_SRC_FIELD+DNB_PF_MODE+:2] = DNB_PM_RANGE;
  rec[DNB_CMDF_SRC_FIELD+DNB_PF_LO+:16] = 16'd9;
  rec[DNB_CMDF_SRC_FIELD+DNB_PF_HI+:16] = 16'd8;
  cmd_case(rec, DNB_CS_MALFORMED, DNB_CR_FIELD_MODE, "destination MODE 3 before LO above HI");

  // Check 6
  rec[DNB_CMDF_DST_FIELD+:64] = port_field_word(DNB_PM_ANY, '0, '0, 1'b0, '0);
  cmd_case(rec, DNB_CS_MALFORMED, DNB_CR_RANGE_ORDER, "RANGE with LO above HI");
  rec = rule_record(DNB_CMD_INSERT, r);
  rec[DNB_CMDF_DST_FIELD+:64] = port_field_word(DNB_PM_CODED, 16'd2000, 16'd1000, 1'b1, 7'd3);
  cmd_case(rec, DNB_CS_MALFORMED, DNB_CR_RANGE_ORDER, "CODED with LO above HI");

  // Check 7
  rec = rule_record(DNB_CMD_INSERT, base6);
  rec[DNB_CMDF_RULE_ID+:10] = 10'(free_id);
  rec[DNB_CMDF_SRC_FIELD+:64] = port_field_word(DNB_PM_CODED, 16'd80, 16'd80, 1'b1, 7'd0);
  cmd_case(rec, DNB_CS_MALFORMED, DNB_CR_LAYER, "IPv6 layer 1 before CODE 0");

  // Check 8
  rec = rule_record(DNB_CMD_INSERT, r);
  rec[DNB_CMDF_SRC_FIELD+:64] = port_field_word(DNB_PM_CODED, 16'd0, 16'd1023, 1'b0, 7'd0);
  cmd_case(rec, DNB_CS_MALFORMED, DNB_CR_CODE, "CODE 0");
  rec[DNB_CMDF_SRC_FIELD+:64] = port_field_word(DNB_PM_CODED, 16'd0, 16'd1023, 1'b0, 7'd65);
  rec[DNB_CMDF_VALUE+DNB_K4_PROTO] = 1'b1;
  rec[DNB_CMDF_MASK+DNB_K4_PROTO] = 1'b1;
  cmd_case(rec, DNB_CS_MALFORMED, DNB_CR_CODE, "CODE 65 before VALUE under MASK");

  // Check 9
  rec = rule_record(DNB_CMD_INSERT, r);
  rec[DNB_CMDF_VALUE+DNB_K4_VLAN_ID+3] = 1'b1;
  rec[DNB_CMDF_MASK+DNB_K4_VLAN_ID+3] = 1'b1;
  rec[DNB_CMDF_SRC_FIELD+:64] = port_field_word(DNB_PM_CODED, 16'd5, 16'd6, 1'b0, 7'd1);
  cmd_case(rec, DNB_CS_MALFORMED, DNB_CR_VALUE_MASK, "VALUE under MASK before the code table");

  // Check 10
  rec = rule_record(DNB_CMD_INSERT, r);
  rec[DNB_CMDF_SRC_FIELD+:64] = port_field_word(DNB_PM_CODED, 16'd0, 16'd1000, 1'b0, 7'd1);
  cmd_case(rec, DNB_CS_MALFORMED, DNB_CR_CODE_TABLE, "CODED range other than the table's");
  rec[DNB_CMDF_SRC_FIELD+:64] = port_field_word(DNB_PM_CODED, 16'd0, 16'd1023, 1'b0, 7'd9);
  cmd_case(rec, DNB_CS_MALFORMED, DNB_CR_CODE_TABLE, "CODED slot that is not valid");
  rec[DNB_CMDF_SRC_FIELD+:64] = port_field_word(DNB_PM_CODED, 16'd80, 16'd80, 1'b0, 7'd1);
  cmd_case(rec, DNB_CS_MALFORMED, DNB_CR_CODE_TABLE, "layer 1 range named in layer 0");

  // Checks 12 to 14
  rec = rule_record(DNB_CMD_INSERT, base6);
  rec[DNB_CMDF_RULE_ID+:10] = 10'(id4);
  cmd_case(rec, DNB_CS_EXISTS, DNB_CR_NONE, "INSERT of a rule ID in use");
  rec = rule_record(DNB_CMD_DELETE, r);
  cmd_case(rec, DNB_CS_NOT_FOUND, DNB_CR_NONE, "DELETE of a free rule ID");
  rec = rule_record(DNB_CMD_MODIFY, r);
  cmd_case(rec, DNB_CS_NOT_FOUND, DNB_CR_NONE, "MODIFY of a free rule ID");
  rec = rule_record(DNB_CMD_MODIFY, base6);
  rec[DNB_CMDF_RULE_ID+:10] = 10'(id4);
  cmd_case(rec, DNB_CS_MALFORMED, DNB_CR_PROFILE_CHANGE, "MODIFY to another profile");
  rec = rule_record(DNB_CMD_INSERT, base4);
  rec[DNB_CMDF_RSVD_TAIL] = 1'b1;
  cmd_case(rec, DNB_CS_MALFORMED, DNB_CR_RESERVED, "malformed INSERT of a rule ID in use");

  // The rules are unchanged, which the lookups checked throughout, and a
  // valid MODIFY still works
  r = rules_random_rule(stim, DNB_PROF_IPV4, id4, 1);
  rules_command(DNB_CMD_MODIFY, r, cmd);
  rules_expect(cmd, DNB_CS_OK, DNB_CR_NONE, "MODIFY after the refused commands");
  rules_traffic_stop();
  sb.settle();
  rules_report("cmd_checks");
  $display("cmd_checks: UNCORRECTABLE (check 11) needs an upset of a rule table word and is not run");
endtask

// =============================================================================
// range_expand
// =============================================================================
typedef struct {
  bit [159:0] value;
  bit [159:0] mask;
  bit [31:0]  meta;
} rules_row_t;

// Every VALID row of a rule, read by READ_ROW while paused
task automatic rules_read_rule(int rule_id, output rules_row_t rows[$]);
  bit [31:0] status;
  bit [31:0] meta;
  rows.delete();
  ring.pause();
  for (int row = 0; row < DNB_ENTRIES; row++) begin
    apb.write_ok(DNB_REG_ENTRY_CMD, entry_cmd_word(row, DNB_ECMD_READ_ROW));
    apb.read_ok(DNB_REG_ENTRY_META, meta);
    if (meta[DNB_META_STATE+:2] != DNB_SW_VALID || meta[DNB_META_RULE_ID+:10] != 10'(rule_id))
      continue;
    begin
      rules_row_t image;
      bit [31:0] word;
      image.meta = meta;
      for (int w = 0; w < 5; w++) begin
        apb.read_ok(DNB_REG_ENTRY_VALUE0 + 12'(4 * w), word);
        image.value[32*w+:32] = word;
        apb.read_ok(DNB_REG_ENTRY_MASK0 + 12'(4 * w), word);
        image.mask[32*w+:32] = word;
      end
      apb.read_ok(DNB_REG_ENTRY_STATUS, status);
      check(!status[DNB_ESTAT_PARITY_ERR], $sformatf("row %0d parity", row));
      rows.push_back(image);
    end
  end
  writer.staged_known = 1'b0;
  ring.resume();
endtask

// Rows of a one-range IPv4 rule against the prefixes the test expects on the
// source port, and against the record everywhere else
function automatic void rules_check_rows(rules_row_t rows[$], dnb_rule_t r, int field,
                                         int prefix_value[$], int prefix_mask[$], string what);
  bit [319:0] fill;
  dnb_record_t rec;
  int port;
  bit [159:0] other_value;
  bit [159:0] other_mask;
  int found[$];
  bit version;

  rec = rule_record(DNB_CMD_INSERT, r);
  fill = fill_bits(DNB_PROF_IPV4);
  port = field == 0 ? DNB_K4_SRC_PORT : DNB_K4_DST_PORT;
  check(rows.size() == prefix_value.size(), $sformatf("%s: %0d rows, expected %0d", what,
                                                       rows.size(), prefix_value.size()));
  foreach (rows[i]) begin
    bit [159:0] value;
    bit [159:0] mask;
    int hit;
    value = rows[i].value;
    mask = rows[i].mask;

    // Everything but the filled-in bits as the record gave it, those
    // don't-care with zero value
    other_value = rec[DNB_CMDF_VALUE+:160];
    other_mask = rec[DNB_CMDF_MASK+:160] | fill[159:0];
    other_mask[port+:16] = mask[port+:16];
    other_value[port+:16] = value[port+:16];
    check((value & ~mask) == (other_value & ~other_mask) && mask == other_mask,
          $sformatf("%s: row %0d outside the port field: value ^ 0x%040h, mask ^ 0x%040h", what,
                    i, (value ^ other_value) & ~mask, mask ^ other_mask));
    check(rows[i].meta[DNB_META_PRIORITY+:16] == r.prio,
          $sformatf("%s: row %0d priority %0d", what, i, rows[i].meta[DNB_META_PRIORITY+:16]));
    if (i == 0) version = rows[i].meta[DNB_META_VERSION];
    check(rows[i].meta[DNB_META_VERSION] == version, $sformatf("%s: one version in all rows", what));
    hit = -1;
    foreach (prefix_value[p])
      if ((value[port+:16] & ~mask[port+:16]) == 16'(prefix_value[p] & ~prefix_mask[p]) &&
          mask[port+:16] == 16'(prefix_mask[p]))
        hit = p;
    check(hit >= 0, $sformatf("%s: row %0d port value 0x%04h mask 0x%04h is no expected prefix",
                              what, i, value[port+:16], mask[port+:16]));
    foreach (found[f]) check(found[f] != hit, $sformatf("%s: prefix %0d written twice", what, hit));
    found.push_back(hit);
  end
endfunction

function automatic bit rules_version(rules_row_t rows[$]);
  return rows.size() > 0 ? rows[0].meta[DNB_META_VERSION] : 1'b0;
endfunction

task automatic test_range_expand();
  dnb_stimulus stim;
  dnb_rule_t a;
  dnb_rule_t b;
  rules_row_t rows[$];
  int pv[$];
  int pm[$];
  int value[32];
  int mask[32];
  int cmd;
  bit first_version;

  stim = new();
  shuffle_rule_ids();
  rules_setup(16'h5555);
  rules_traffic_start(stim);

  // [1, 6] on the source port, [1, 65534] on the destination port
  a = rule_any(DNB_PROF_IPV4, 7, take_rule_id(), 1'b0, 32'h0000_0a01);
  a.src_lo = 16'd1;
  a.src_hi = 16'd6;
  a.proto_value = 8'd17;
  a.proto_mask = 8'h00;
  b = rule_any(DNB_PROF_IPV4, 9, take_rule_id(), 1'b0, 32'h0000_0b02);
  b.dst_lo = 16'd1;
  b.dst_hi = 16'd65534;
  rules_command(DNB_CMD_INSERT, a, cmd);
  rules_expect(cmd, DNB_CS_OK, DNB_CR_NONE, "[1, 6]");
  check(ring.result[cmd].entries == 4, $sformatf("[1, 6] ENTRIES %0d", ring.result[cmd].entries));
  rules_command(DNB_CMD_INSERT, b, cmd);
  rules_expect(cmd, DNB_CS_OK, DNB_CR_NONE, "[1, 65534]");
  check(ring.result[cmd].entries == 30,
        $sformatf("[1, 65534] ENTRIES %0d", ring.result[cmd].entries));
  rules_traffic_stop();

  // {001, 01*, 10*, 110} on the low bits, the upper bits cared as zero
  pv = '{1, 2, 4, 6};
  pm = '{0, 1, 1, 0};
  rules_read_rule(int'(a.rule_id), rows);
  rules_check_rows(rows, a, 0, pv, pm, "[1, 6]");
  first_version = rules_version(rows);

  // 30 prefixes that cover [1, 65534] exactly once, by the C cover check
  rules_read_rule(int'(b.rule_id), rows);
  pv.delete();
  pm.delete();
  foreach (rows[i]) begin
    pv.push_back(int'(rows[i].value[DNB_K4_DST_PORT+:16]));
    pm.push_back(int'(rows[i].mask[DNB_K4_DST_PORT+:16]));
  end
  check(rows.size() == 30, $sformatf("[1, 65534] in %0d rows", rows.size()));
  for (int i = 0; i < 32; i++) begin
    value[i] = i < pv.size() ? pv[i] : 0;
    mask[i] = i < pm.size() ? pm[i] : 0;
  end
  check(rows.size() <= 32 && dnb_prefix_cover_check(1, 65534, 16, rows.size(), value, mask) == 0,
        "[1, 65534] rows cover the range exactly once");
  rules_check_rows(rows, b, 1, pv, pm, "[1, 65534]");

  // MODIFY writes the other version and frees the old rows
  rules_traffic_start(stim);
  a.prio = 16'd3;
  a.action = 32'h0000_0a05;
  rules_command(DNB_CMD_MODIFY, a, cmd);
  rules_expect(cmd, DNB_CS_OK, DNB_CR_NONE, "MODIFY of [1, 6]");
  rules_traffic_stop();
  rules_read_rule(int'(a.rule_id), rows);
  pv = '{1, 2, 4, 6};
  pm = '{0, 1, 1, 0};
  rules_check_rows(rows, a, 0, pv, pm, "[1, 6] after MODIFY");
  check(rules_version(rows) != first_version, "MODIFY alternates the version");
  sb.settle();
  rules_report("range_expand");
endtask

// =============================================================================
// table_full
// =============================================================================
task automatic test_table_full();
  dnb_stimulus stim;
  dnb_rule_t big;
  dnb_rule_t fill[$];
  int cmd;

  stim = new();
  shuffle_rule_ids();
  rules_setup(16'h5555);
  rules_traffic_start(stim);

  // 240 entries in place, then a rule of 30 x 30 = 900
  for (int i = 0; i < 2; i++) begin
    dnb_rule_t r;
    r = rule_any(DNB_PROF_IPV4, 20 + i, take_rule_id(), 1'b0, 32'h100 + 32'(i));
    r.src_lo = 16'd1;
    r.src_hi = 16'd65534;
    r.dst_lo = 16'd1;
    r.dst_hi = 16'd6;
    rules_command(DNB_CMD_INSERT, r, cmd);
    rules_expect(cmd, DNB_CS_OK, DNB_CR_NONE, "rule of 120 entries");
    fill.push_back(r);
  end
  big = rule_any(DNB_PROF_IPV4, 0, take_rule_id(), 1'b0, 32'h0000_0902);
  big.src_lo = 16'd1;
  big.src_hi = 16'd65534;
  big.dst_lo = 16'd1;
  big.dst_hi = 16'd65534;
  rules_command(DNB_CMD_INSERT, big, cmd);
  rules_expect(cmd, DNB_CS_TABLE_FULL, DNB_CR_NONE, "900 entries against 784 free rows");
  rules_known.delete(int'(big.rule_id));

  // Accepted once the profile is empty
  foreach (fill[i]) begin
    rules_command(DNB_CMD_DELETE, fill[i], cmd);
    rules_known.delete(int'(fill[i].rule_id));
    rules_expect(cmd, DNB_CS_OK, DNB_CR_NONE, "delete of a rule of 120 entries");
  end
  check(dnb_model_free_rows(DNB_PROF_IPV4) == DNB_ENTRIES, "profile empty");
  rules_command(DNB_CMD_INSERT, big, cmd);
  rules_expect(cmd, DNB_CS_OK, DNB_CR_NONE, "900 entries into an empty profile of eight banks");
  check(ring.result[cmd].entries == 900, $sformatf("ENTRIES %0d", ring.result[cmd].entries));
  rules_command(DNB_CMD_DELETE, big, cmd);
  rules_known.delete(int'(big.rule_id));
  rules_expect(cmd, DNB_CS_OK, DNB_CR_NONE, "delete of the 900-entry rule");
  rules_traffic_stop();
  sb.settle();
  rules_report("table_full");
endtask

// =============================================================================
// move_limit
// =============================================================================
// A bank nearly full of rules that all overlap, inserted in random priority
// order, and last a 30-entry rule ahead of all of them. Then the egress
// profile on the next bank takes rules of a small field space that overlap
// a few others each, so that chains pass through entries that the new rule
// does not overlap and the move budget decides. Every command's MOVE
// operations at the array must equal its MOVES and stay within the entries
// that its rule overlaps, counted by the testbench from the rule records and
// by the model, and its status, MOVES and rows must equal the placement
// model's.
function automatic dnb_rule_t move_limit_sparse(dnb_stimulus stim, int prio);
  dnb_rule_t r;
  r = chain_rule(DNB_PROF_EGRESS, prio, stim.pick(3) - 1, stim.pick(3) - 1, stim.pick(3) - 1);
  if (stim.chance(50)) begin
    r.vlan_value = 12'(1 + stim.pick(2));
    r.vlan_mask = 12'h000;
  end
  if (stim.chance(20)) begin
    r.src_lo = 16'h4000;
    r.src_hi = 16'hbfff;
  end
  return r;
endfunction

task automatic test_move_limit();
  dnb_stimulus stim;
  int count;
  int sparse;
  int cmd;
  int first_sparse;
  int moved_sparse;
  int unsigned moves_before;
  int unsigned foreign_before;
  int unsigned counted_before;
  int unsigned no_slot_before;

  stim = new();
  shuffle_rule_ids();
  count = plusarg_int("RULES", 90);
  sparse = plusarg_int("SPARSE_RULES", 100);
  rules_setup(16'h000d);
  rules_place_check();
  ring.check_moves = 1'b1;
  rules_traffic_start(stim);

  for (int i = 0; i < count; i++) begin
    dnb_rule_t r;
    r = rule_any(DNB_PROF_IPV4, 100 + stim.pick(900), take_rule_id(), 1'b0, $urandom);
    if (stim.chance(50)) begin
      r.dst_lo = 16'(stim.pick(4096));
      r.dst_hi = r.dst_lo;
    end
    ring.post(rule_record(DNB_CMD_INSERT, r), cmd);
    rules_known[int'(r.rule_id)] = r;
    if (ring.outstanding() >= 2) ring.collect(ring.completed + 1);
  end
  ring.collect_all();
  begin
    dnb_rule_t r;
    r = rule_any(DNB_PROF_IPV4, 0, take_rule_id(), 1'b0, 32'h0000_0bad);
    r.src_lo = 16'd1;
    r.src_hi = 16'd65534;
    rules_command(DNB_CMD_INSERT, r, cmd);
  end
  $display("move_limit: %0d MOVE operations probed, %0d entries free, %0d NO_SLOT of %0d inserts",
           ring.moves_probed, dnb_model_free_rows(DNB_PROF_IPV4),
           ring.status_count[DNB_CS_NO_SLOT], count + 1);
  check(ring.moves_probed > 0, "some command moved entries");

  // Sparse overlaps in the egress bank
  first_sparse = ring.completed;
  moves_before = ring.moves_probed;
  foreign_before = move_watch.foreign;
  counted_before = ring.own_counts;
  no_slot_before = ring.status_count[DNB_CS_NO_SLOT];
  for (int i = 0; i < sparse; i++) begin
    dnb_rule_t r;
    r = move_limit_sparse(stim, stim.pick(1000));
    if (rule_expansion(r) > dnb_model_free_rows(DNB_PROF_EGRESS)) break;
    ring.post(rule_record(DNB_CMD_INSERT, r), cmd);
    rules_known[int'(r.rule_id)] = r;
    if (ring.outstanding() >= 2) ring.collect(ring.completed + 1);
  end
  ring.collect_all();
  moved_sparse = 0;
  for (int c = first_sparse; c < ring.completed; c++) if (ring.result[c].moves > 0) moved_sparse++;
  rules_traffic_stop();
  sb.settle();
  rules_report("move_limit");
  $display("move_limit: egress rules: %0d inserts, %0d with moves, %0d MOVE operations probed, %0d of them of entries that the rule does not overlap, %0d NO_SLOT, %0d positions free",
           ring.completed - first_sparse, moved_sparse, ring.moves_probed - moves_before,
           move_watch.foreign - foreign_before, ring.status_count[DNB_CS_NO_SLOT] - no_slot_before,
           dnb_model_free_rows(DNB_PROF_EGRESS));
  check(ring.own_counts - counted_before == ring.completed - first_sparse,
        $sformatf("the testbench counted the overlaps of %0d of %0d egress inserts",
                  ring.own_counts - counted_before, ring.completed - first_sparse));
  check(moved_sparse > 0, "some egress insert moved entries");
endtask

// =============================================================================
// review_r6
// =============================================================================
task automatic test_review_r6();
  dnb_stimulus stim;
  dnb_rule_t r6;
  dnb_rule_t r4;
  dnb_record_t rec;
  int cmd;

  stim = new();
  shuffle_rule_ids();
  rules_setup(16'hfa55);
  rules_code_tables();
  rules_traffic_start(stim);

  // Layer 1 is carried by the IPv4 key, not by the IPv6 key
  r4 = rule_any(DNB_PROF_IPV4, 5, take_rule_id(), 1'b0, 32'h0000_0401);
  r4.src_lo = 16'd80;
  r4.src_hi = 16'd80;
  r4.src_layer = 1;
  r4.src_code = 1;
  rules_command(DNB_CMD_INSERT, r4, cmd);
  rules_expect(cmd, DNB_CS_OK, DNB_CR_NONE, "IPv4 rule coded in layer 1");

  r6 = rule_any(DNB_PROF_IPV6, 5, take_rule_id(), 1'b0, 32'h0000_0601);
  r6.src_lo = 16'd80;
  r6.src_hi = 16'd80;
  r6.src_layer = 1;
  r6.src_code = 1;
  ring.post(rule_record(DNB_CMD_INSERT, r6), cmd);
  ring.collect(cmd + 1);
  rules_expect(cmd, DNB_CS_MALFORMED, DNB_CR_LAYER, "IPv6 INSERT coded in layer 1");

  // The same through MODIFY of a live IPv6 rule, on the destination field
  r6.src_layer = 0;
  r6.src_lo = 16'd0;
  r6.src_hi = 16'd1023;
  rules_command(DNB_CMD_INSERT, r6, cmd);
  rules_expect(cmd, DNB_CS_OK, DNB_CR_NONE, "IPv6 rule coded in layer 0");
  rec = rule_record(DNB_CMD_MODIFY, r6);
  rec[DNB_CMDF_DST_FIELD+:64] = port_field_word(DNB_PM_CODED, 16'd22, 16'd22, 1'b1, 7'd1);
  rules_record(rec, cmd);
  rules_expect(cmd, DNB_CS_MALFORMED, DNB_CR_LAYER, "IPv6 MODIFY coded in layer 1");
  rules_traffic_stop();
  sb.settle();
  rules_report("review_r6");
endtask

// =============================================================================
// review_r8
// =============================================================================
// A 60-entry rule in a bank of 128 rows is modified again and again. Each
// MODIFY needs 60 free rows beside the old entries, so rows left behind by
// an earlier MODIFY would end it in TABLE_FULL.
task automatic test_review_r8();
  dnb_stimulus stim;
  dnb_rule_t r;
  dnb_rule_t other;
  int cmd;
  int rounds;

  stim = new();
  shuffle_rule_ids();
  rounds = plusarg_int("ROUNDS", 12);
  rules_setup(16'h0001);
  rules_traffic_start(stim);

  r = rule_any(DNB_PROF_IPV4, 10, take_rule_id(), 1'b0, 32'h0000_0801);
  r.src_lo = 16'd1;
  r.src_hi = 16'd65534;
  r.dst_lo = 16'd1;
  r.dst_hi = 16'd2;
  rules_command(DNB_CMD_INSERT, r, cmd);
  rules_expect(cmd, DNB_CS_OK, DNB_CR_NONE, "rule of 60 entries");
  for (int i = 0; i < rounds; i++) begin
    r.prio = 16'(stim.pick(50));
    r.action = $urandom;
    r.dst_lo = i % 2 ? 16'd1 : 16'd5;
    r.dst_hi = i % 2 ? 16'd2 : 16'd6;
    rules_command(DNB_CMD_MODIFY, r, cmd);
    check(ring.result[cmd].status != DNB_CS_TABLE_FULL,
          $sformatf("MODIFY %0d of the 60-entry rule ended in TABLE_FULL", i));
    rules_expect(cmd, DNB_CS_OK, DNB_CR_NONE, $sformatf("MODIFY %0d", i));
  end

  // The rows left over still take another rule of 60 entries
  other = r;
  other.rule_id = 10'(take_rule_id());
  other.proto_value = 8'd6;
  other.proto_mask = 8'h00;
  rules_command(DNB_CMD_INSERT, other, cmd);
  rules_expect(cmd, DNB_CS_OK, DNB_CR_NONE, "second rule of 60 entries after the modifies");
  rules_traffic_stop();
  sb.settle();
  rules_report("review_r8");
endtask


// =============================================================================
// traffic_target
// =============================================================================
// The IPv4 profile of eight banks is filled to 90% with single-range rules.
// Each round then deletes a live rule and inserts single-range rules until
// the profile is back at 90% or more, a refused rule being followed by
// another, while a key is offered in every cycle. Rates are measured in
// 64 MHz cycles over all rounds, so the time of refused inserts counts.
// The engine's maintenance slots are counted at the array over the same
// rounds, those of refused inserts and failed chains included.
localparam real RULES_CLOCK_HZ          = 64.0e6;
localparam real RULES_LOOKUP_TARGET     = 53.6e6;
localparam real RULES_INSERT_TARGET     = 50000.0;
localparam real RULES_SLOT_BUDGET       = 146.0;
localparam int  RULES_OCCUPANCY_PERCENT = 90;
localparam int  RULES_ROUND_INSERTS     = 200;

function automatic dnb_rule_t rules_single_range(dnb_stimulus stim, int rule_id);
  dnb_rule_t r;
  r = stim.random_rule(DNB_PROF_IPV4, stim.pick(1000), rule_id);
  r.src_lo = 16'h0000;
  r.src_hi = 16'hffff;
  do stim.random_range(r.dst_lo, r.dst_hi); while (r.dst_lo == 16'h0000 && r.dst_hi == 16'hffff);
  return r;
endfunction

// IDs that the model holds live and that no posted DELETE names yet
function automatic void rules_live_ids(int deleting[int], ref int live[$]);
  live.delete();
  foreach (rules_known[k]) begin
    int p;
    int v;
    int e;
    if (dnb_model_rule_state(k, p, v, e) && !deleting.exists(k)) live.push_back(k);
  end
endfunction

task automatic test_traffic_target();
  dnb_stimulus stim;
  int rounds;
  int size;
  int target_free;
  int cmd;
  int live[$];
  int deleting[int];
  int inserted[$];
  longint start_cycle;
  longint end_cycle;
  int unsigned keys_before;
  int unsigned inserts_before;
  int unsigned deletes_before;
  int unsigned no_slot_before;
  int unsigned table_full_before;
  int unsigned moves_before;
  longint unsigned slots_before;
  longint unsigned ops_before[16];
  int unsigned model_slots_before;
  longint unsigned engine_slots;
  longint unsigned engine_ops[16];
  longint unsigned least_slots;
  longint unsigned entries_done;
  int unsigned deletes_done;
  int unsigned model_slots;
  int attempts;
  int inserts_done;
  int low_rounds;
  int lowest_used;
  real seconds;
  real lookups_rate;
  real insert_rate;

  stim = new();
  shuffle_rule_ids();
  rounds = plusarg_int("ROUNDS", 500);
  rules_setup(16'h5555, 32, 32);
  rules_place_check();
  size = rules_profile_size(DNB_PROF_IPV4);
  target_free = size - (RULES_OCCUPANCY_PERCENT * size + 99) / 100;

  // Fill to 90% occupancy, in bulk and then one small rule at a time
  while (dnb_model_free_rows(DNB_PROF_IPV4) - 12 * ring.outstanding() > target_free + 24) begin
    dnb_rule_t r;
    r = rules_single_range(stim, take_rule_id());
    if (rule_expansion(r) > 12) continue;
    ring.post(rule_record(DNB_CMD_INSERT, r), cmd);
    rules_known[int'(r.rule_id)] = r;
    if (ring.outstanding() >= 4) ring.collect(ring.completed + 1);
  end
  ring.collect_all();
  while (dnb_model_free_rows(DNB_PROF_IPV4) > target_free) begin
    dnb_rule_t r;
    r = rules_single_range(stim, take_rule_id());
    if (rule_expansion(r) > dnb_model_free_rows(DNB_PROF_IPV4) - target_free + 4) continue;
    rules_command(DNB_CMD_INSERT, r, cmd);
  end
  $display("traffic_target: %0d rules, %0d of %0d rows free before the measurement",
           rules_known.size(), dnb_model_free_rows(DNB_PROF_IPV4), size);

  // Rounds under full traffic
  rules_traffic_start(stim, 100);
  repeat (64) @(posedge clk);
  keys_before = drv.accepted;
  inserts_before = ring.ok_by_opcode[DNB_CMD_INSERT];
  deletes_before = ring.ok_by_opcode[DNB_CMD_DELETE];
  no_slot_before = ring.status_count[DNB_CS_NO_SLOT];
  table_full_before = ring.status_count[DNB_CS_TABLE_FULL];
  moves_before = ring.moves_total;
  // Without the slot probe the watch stays empty and the slot checks fail
  if (slot_watch == null) slot_watch = new();
  slots_before = slot_watch.engine;
  ops_before = slot_watch.engine_ops;
  model_slots_before = ring.pm.rule_slots;
  entries_done = 0;
  attempts = 0;
  low_rounds = 0;
  lowest_used = size;
  start_cycle = kif.cycle;
  for (int i = 0; i < rounds; i++) begin
    int projected;
    int posted;
    int used;

    // DELETE of a live rule
    deleting.delete();
    rules_live_ids(deleting, live);
    if (live.size() == 0) begin
      check(0, $sformatf("round %0d: no live rule to delete", i));
      break;
    end
    begin
      int id;
      int p;
      int v;
      int e;
      id = live[stim.pick(live.size())];
      void'(dnb_model_rule_state(id, p, v, e));
      ring.post(rule_record(DNB_CMD_DELETE, rules_known[id]), cmd);
      deleting[id] = 1;
      projected = dnb_model_free_rows(DNB_PROF_IPV4) + e;
    end

    // Inserts until the profile is back at the occupancy, counted as if
    // each one is placed, then again for those refused
    posted = 0;
    inserted.delete();
    forever begin
      while (projected > target_free && posted < RULES_ROUND_INSERTS) begin
        dnb_rule_t r;
        r = rules_single_range(stim, take_rule_id());
        ring.post(rule_record(DNB_CMD_INSERT, r), cmd);
        rules_known[int'(r.rule_id)] = r;
        inserted.push_back(int'(r.rule_id));
        projected -= rule_expansion(r);
        posted++;
        if (ring.outstanding() >= 3) ring.collect(ring.completed + 1);
      end
      ring.collect_all();
      projected = dnb_model_free_rows(DNB_PROF_IPV4);
      if (projected <= target_free || posted >= RULES_ROUND_INSERTS) break;
    end
    attempts += posted;
    foreach (deleting[id]) rules_known.delete(id);

    // Entries of the inserts that completed, for the least slot count
    foreach (inserted[k]) begin
      int p;
      int v;
      int e;
      if (dnb_model_rule_state(inserted[k], p, v, e)) entries_done += longint'(e);
    end

    // Occupancy at the end of the round
    used = size - dnb_model_free_rows(DNB_PROF_IPV4);
    if (used < lowest_used) lowest_used = used;
    if (100 * used < RULES_OCCUPANCY_PERCENT * size) begin
      low_rounds++;
      $display("traffic_target: round %0d ends with %0d of %0d positions used after %0d inserts",
               i, used, size, posted);
    end
  end
  end_cycle = kif.cycle;
  rules_stop = 1'b1;

  // Rates over the measured interval
  inserts_done = ring.ok_by_opcode[DNB_CMD_INSERT] - inserts_before;
  deletes_done = ring.ok_by_opcode[DNB_CMD_DELETE] - deletes_before;
  engine_slots = slot_watch.engine - slots_before;
  foreach (engine_ops[op]) engine_ops[op] = slot_watch.engine_ops[op] - ops_before[op];
  model_slots = ring.pm.rule_slots - model_slots_before;
  seconds = real'(end_cycle - start_cycle) / RULES_CLOCK_HZ;
  lookups_rate = real'(drv.accepted - keys_before) / seconds;
  insert_rate = real'(inserts_done) / seconds;
  rules_traffic_stop();
  sb.settle();
  rules_report("traffic_target");
  $display("traffic_target: %0d rounds in %0d cycles, %0.2f M lookups/s (target %0.1f M), %0.0f inserts/s (target %0.0f) from %0d inserts OK of %0d posted, %0d deletes OK",
           rounds, end_cycle - start_cycle, lookups_rate / 1.0e6, RULES_LOOKUP_TARGET / 1.0e6,
           insert_rate, RULES_INSERT_TARGET, inserts_done, attempts,
           ring.ok_by_opcode[DNB_CMD_DELETE] - deletes_before);
  $display("traffic_target: %0.2f moves per insert, %0d NO_SLOT (%0.2f%% of inserts, %0.0f per second), %0d TABLE_FULL, lowest occupancy at a round's end %0.1f%% (target %0d%%), %0d rounds below",
           inserts_done > 0 ? real'(ring.moves_total - moves_before) / real'(inserts_done) : 0.0,
           ring.status_count[DNB_CS_NO_SLOT] - no_slot_before,
           attempts > 0 ? 100.0 * real'(ring.status_count[DNB_CS_NO_SLOT] - no_slot_before) / real'(attempts) : 0.0,
           real'(ring.status_count[DNB_CS_NO_SLOT] - no_slot_before) / seconds,
           ring.status_count[DNB_CS_TABLE_FULL] - table_full_before,
           100.0 * real'(lowest_used) / real'(size), RULES_OCCUPANCY_PERCENT, low_rounds);

  // Engine slots at the array, and as the placement model spends them
  $display("traffic_target: %0d engine slots, %0.1f slots per completed insert (budget about %0.0f): %0d overlap searches, %0d row writes, %0d moves, %0d broadcasts, %0d other",
           engine_slots, inserts_done > 0 ? real'(engine_slots) / real'(inserts_done) : 0.0,
           RULES_SLOT_BUDGET, engine_ops[TA_OP_OVERLAP], engine_ops[TA_OP_WRITE], engine_ops[TA_OP_MOVE],
           engine_ops[TA_OP_COMMIT] + engine_ops[TA_OP_RETIRE] + engine_ops[TA_OP_SWAP],
           engine_slots - engine_ops[TA_OP_OVERLAP] - engine_ops[TA_OP_WRITE] - engine_ops[TA_OP_MOVE] -
           engine_ops[TA_OP_COMMIT] - engine_ops[TA_OP_RETIRE] - engine_ops[TA_OP_SWAP]);
  if (ring.pm.enabled)
    $display("traffic_target: placement model %0d slots, %0.1f slots per completed insert, for the same commands",
             model_slots, inserts_done > 0 ? real'(model_slots) / real'(inserts_done) : 0.0);

  // Each completed insert searches and writes each of its entries and
  // commits once, and each delete retires once
  least_slots = 2 * entries_done + longint'(inserts_done) + longint'(deletes_done);
  check(engine_slots > 0, "the engine was seen in at least one maintenance slot of the measured rounds");
  check(slot_watch.errors == 0, $sformatf("%0d engine slots carried another operation than granted",
                                          slot_watch.errors));
  check(engine_slots >= least_slots,
        $sformatf("%0d engine slots against at least %0d for %0d entries of %0d inserts and %0d deletes",
                  engine_slots, least_slots, entries_done, inserts_done, deletes_done));
  check(engine_ops[TA_OP_WRITE] >= entries_done,
        $sformatf("%0d engine row writes for %0d entries of completed inserts", engine_ops[TA_OP_WRITE],
                  entries_done));
  check(engine_ops[TA_OP_MOVE] == longint'(ring.moves_total - moves_before),
        $sformatf("%0d MOVE slots of the engine, %0d moves in the completions", engine_ops[TA_OP_MOVE],
                  ring.moves_total - moves_before));
  check(attempts > 0, "inserts were posted in the measured rounds");
  check(dnb_pm_free(DNB_PROF_IPV4 + 1) == dnb_model_free_rows(DNB_PROF_IPV4),
        $sformatf("free positions: placement model %0d, reference model %0d",
                  dnb_pm_free(DNB_PROF_IPV4 + 1), dnb_model_free_rows(DNB_PROF_IPV4)));
  check(lookups_rate >= RULES_LOOKUP_TARGET, "lookup rate at or above the specification's");
  check(insert_rate >= RULES_INSERT_TARGET, "insert rate at or above the specification's");
  check(low_rounds == 0, $sformatf("%0d rounds ended below the specification's %0d%% occupancy",
                                   low_rounds, RULES_OCCUPANCY_PERCENT));
endtask
