// =============================================================================
// dnb_tests_top.svh : top-level classification tests
// =============================================================================

// =============================================================================
// Shared steps
// =============================================================================
int free_rule_ids[$];

function automatic void shuffle_rule_ids();
  free_rule_ids.delete();
  for (int i = 0; i < 1024; i++) free_rule_ids.push_back(i);
  free_rule_ids.shuffle();
endfunction

function automatic int take_rule_id();
  if (free_rule_ids.size() == 0) shuffle_rule_ids();
  return free_rule_ids.pop_front();
endfunction

// Random rules of one profile, at most max_rules and at most budget entries.
// A rule whose expansion does not fit is drawn again a few times before the
// set is closed.
function automatic void random_rules(dnb_stimulus stim, int profile, int max_rules, int budget,
                                     int max_prio, int max_expansion, ref dnb_rule_t rules[$]);
  int total;
  int misses;
  dnb_rule_t r;
  int n;
  total = 0;
  misses = 0;
  while (rules.size() < max_rules && misses < 50) begin
    r = stim.random_rule(profile, stim.pick(max_prio + 1), 0);
    n = rule_expansion(r);
    if (n > max_expansion || total + n > budget) begin
      misses++;
      continue;
    end
    r.rule_id = 10'(take_rule_id());
    rules.push_back(r);
    total += n;
  end
endfunction

function automatic int total_expansion(dnb_rule_t rules[$]);
  int n;
  n = 0;
  foreach (rules[i]) n += rule_expansion(rules[i]) * (rules[i].profile == DNB_PROF_IPV6 ? 2 : 1);
  return n;
endfunction

// Miss actions and fail-safe verdicts drawn at random
task automatic random_result_words();
  set_failsafe(6'($urandom));
  for (int p = 0; p < 3; p++) set_miss_action(p, $urandom);
endtask

function automatic int plusarg_int(string name, int default_value);
  int value;
  if ($value$plusargs({name, "=%d"}, value)) return value;
  return default_value;
endfunction

// Keys in chunks so that the model is asked about each one at its handshake
task automatic send_mixed(dnb_stimulus stim, dnb_rule_t rules[$], int count, bit [2:0] profiles,
                          int valid_percent = 70);
  dnb_packet_t packets[$];
  while (count > 0) begin
    packets.delete();
    stim.mixed_keys(rules, count > 500 ? 500 : count, profiles, packets);
    count -= packets.size();
    drv.drive(packets, valid_percent, 16, 4);
  end
  drain();
endtask

// =============================================================================
// rand_ipv4
// =============================================================================
// IPv4 profile on all eight banks, random overlapping rules with random
// actions, and random keys against the model.
task automatic test_rand_ipv4();
  dnb_stimulus stim;
  dnb_rule_t rules[$];
  int keys;
  int written;
  int max_rules;
  int budget;
  int rows_before;
  longint start;

  stim = new();
  keys = plusarg_int("KEYS", 5000);
  max_rules = 150 + stim.pick(51);
  budget = 700 + stim.pick(251);
  shuffle_rule_ids();

  random_result_words();
  set_bank_bind(16'h5555);
  random_rules(stim, DNB_PROF_IPV4, max_rules, budget, 31, 30, rules);
  $display("rand_ipv4: %0d rules, %0d entries", rules.size(), total_expansion(rules));

  start = kif.cycle;
  rows_before = writer.rows_written;
  writer.place_rules(rules, banks_of(DNB_PROF_IPV4), written);
  check(written == total_expansion(rules), "every entry written");
  check(writer.rows_written - rows_before == written, "row count equals the expansion count");
  $display("rand_ipv4: table written in %0d cycles", kif.cycle - start);
  set_profile_en(3'b001);

  start = kif.cycle;
  send_mixed(stim, rules, keys, 3'b111);
  $display("rand_ipv4: %0d keys in %0d cycles", keys, kif.cycle - start);
  check(sb.keys == keys, $sformatf("%0d keys accepted, %0d sent", sb.keys, keys));
  check(sb.hits > keys / 4, $sformatf("enough hits (%0d)", sb.hits));
  check(sb.misses > keys / 10, $sformatf("enough misses (%0d)", sb.misses));
endtask

// =============================================================================
// formats
// =============================================================================
// Rules that each care about one field of a key format, so that a field in
// the wrong key bits is seen as a wrong hit or miss.
function automatic void single_field_rules(dnb_stimulus stim, int profile,
                                           ref dnb_rule_t rules[$]);
  dnb_rule_t r;
  int fields;
  fields = 11;
  for (int f = 0; f < fields; f++) begin
    r = rule_any(profile, 100 + f, take_rule_id(), 1'($urandom), $urandom);
    case (f)
      0: begin
        r.src_addr = stim.pool_address(profile);
        r.src_len  = addr_width(profile);
      end
      1: begin
        r.dst_addr = stim.pool_address(profile);
        r.dst_len  = addr_width(profile);
      end
      2: begin
        r.src_lo = stim.port_pool[stim.pick(8)];
        r.src_hi = r.src_lo;
      end
      3: begin
        r.dst_lo = stim.port_pool[stim.pick(8)];
        r.dst_hi = r.dst_lo;
      end
      4: begin
        r.proto_value = stim.proto_pool[stim.pick(4)];
        r.proto_mask  = 8'h00;
      end
      5: begin
        r.flags_value = 6'($urandom);
        r.flags_mask  = profile == DNB_PROF_IPV6 ? 6'h29 : 6'h00;
      end
      6: begin
        r.frag_value = 2'($urandom);
        r.frag_mask  = 2'h0;
      end
      7: begin
        r.port_value = 4'($urandom);
        r.port_mask  = 4'h0;
      end
      8: begin
        if (profile == DNB_PROF_IPV6) continue;
        r.vlan_value = 12'($urandom);
        r.vlan_mask  = 12'h000;
      end
      9: begin
        if (profile != DNB_PROF_IPV4) continue;
        r.pri_value = 3'($urandom);
        r.pri_mask  = 3'h0;
      end
      default: begin
        if (profile != DNB_PROF_EGRESS) continue;
        r.ipver_value = 1'($urandom);
        r.ipver_mask  = 1'b0;
      end
    endcase
    rules.push_back(r);
  end
endfunction

task automatic test_formats();
  dnb_stimulus stim;
  dnb_rule_t rules4[$];
  dnb_rule_t rules6[$];
  dnb_rule_t rulese[$];
  dnb_rule_t all_rules[$];
  int written;
  int keys;
  bit slverr;
  bit [31:0] data;

  stim = new();
  keys = plusarg_int("KEYS", 1500);
  shuffle_rule_ids();
  random_result_words();

  // Profiles enabled without a bank
  set_profile_en(3'b111);
  send_mixed(stim, all_rules, 300, 3'b111);

  // IPv4 on banks 0 and 1, IPv6 on the pair 2 and 3, egress on 4 and 5
  set_bank_bind(16'h0FA5);

  // An IPv6 binding of one bank of a pair is refused
  apb.write(DNB_REG_BANK_BIND, 32'h0000_2FA5, slverr);
  check(slverr, "BANK_BIND with IPv6 on bank 6 alone refused");
  apb.read_ok(DNB_REG_BANK_BIND, data);
  check(data == 32'h0000_0FA5, $sformatf("BANK_BIND unchanged after refusal (0x%08h)", data));

  // Rules
  single_field_rules(stim, DNB_PROF_IPV4, rules4);
  single_field_rules(stim, DNB_PROF_IPV6, rules6);
  single_field_rules(stim, DNB_PROF_EGRESS, rulese);
  random_rules(stim, DNB_PROF_IPV4, rules4.size() + 30, 200, 120, 16, rules4);
  random_rules(stim, DNB_PROF_IPV6, rules6.size() + 30, 100, 120, 8, rules6);
  random_rules(stim, DNB_PROF_EGRESS, rulese.size() + 30, 200, 120, 16, rulese);
  writer.place_rules(rules4, banks_of(DNB_PROF_IPV4), written);
  check(written == total_expansion(rules4), "IPv4 entries written");
  writer.place_rules(rules6, banks_of(DNB_PROF_IPV6), written);
  check(2 * written == total_expansion(rules6), "IPv6 entries written");
  writer.place_rules(rulese, banks_of(DNB_PROF_EGRESS), written);
  check(written == total_expansion(rulese), "egress entries written");
  $display("formats: %0d IPv4, %0d IPv6, %0d egress rules", rules4.size(), rules6.size(),
           rulese.size());
  foreach (rules4[i]) all_rules.push_back(rules4[i]);
  foreach (rules6[i]) all_rules.push_back(rules6[i]);
  foreach (rulese[i]) all_rules.push_back(rulese[i]);

  // Every profile enabled
  send_mixed(stim, all_rules, keys, 3'b111);

  // IPv6 disabled, then all disabled
  set_profile_en(3'b101);
  send_mixed(stim, all_rules, keys / 3, 3'b111);
  set_profile_en(3'b000);
  send_mixed(stim, all_rules, keys / 5, 3'b111);

  // Back on, with new miss actions and fail-safe verdicts
  set_profile_en(3'b111);
  random_result_words();
  send_mixed(stim, all_rules, keys / 3, 3'b111);
  check(sb.hits > keys / 4, $sformatf("enough hits (%0d)", sb.hits));
  for (int p = 0; p < 3; p++)
    check(sb.profile_hits[p] > keys / 20,
          $sformatf("profile %0d hit %0d times", p, sb.profile_hits[p]));
endtask

// =============================================================================
// range_prefix
// =============================================================================
// Independent cover check, point by point over the field
function automatic int cover_errors(int lo, int hi, int width, int count, int value[32],
                                    int mask[32]);
  int errors;
  int covered;
  errors = 0;
  for (int x = 0; x < (1 << width); x++) begin
    covered = 0;
    for (int i = 0; i < count; i++)
      if (((x ^ value[i]) & ~mask[i] & ((1 << width) - 1)) == 0) covered++;
    if (covered != ((x >= lo && x <= hi) ? 1 : 0)) errors++;
  end
  return errors;
endfunction

// Ports at and around every bound of every prefix of a range
function automatic void range_probe_ports(bit [15:0] lo, bit [15:0] hi, ref int ports[$]);
  int value[32];
  int mask[32];
  int n;
  n = dnb_range_prefixes(int'(lo), int'(hi), 16, value, mask);
  for (int i = 0; i < n; i++) begin
    for (int d = -1; d <= 1; d++) begin
      ports.push_back(value[i] + d);
      ports.push_back(value[i] + mask[i] + d);
    end
  end
  ports.push_back(0);
  ports.push_back(65535);
endfunction

task automatic test_range_prefix();
  dnb_stimulus stim;
  dnb_rule_t rules[$];
  dnb_rule_t r;
  dnb_packet_t packets[$];
  dnb_packet_t p;
  int value[32];
  int mask[32];
  int n;
  int written;
  int src_ports[$];
  int dst_ports[$];
  int expect_value[4];
  int expect_mask[4];
  bit worst_pair;

  stim = new();
  shuffle_rule_ids();
  worst_pair = plusarg_int("WORST_PAIR", 1) != 0;

  // [1, 6] over 3 bits is {001, 01*, 10*, 110}
  expect_value = '{1, 2, 4, 6};
  expect_mask  = '{0, 1, 1, 0};
  n = dnb_range_prefixes(1, 6, 3, value, mask);
  check(n == 4, $sformatf("[1, 6] over 3 bits gives %0d prefixes, 4 expected", n));
  for (int i = 0; i < 4 && i < n; i++)
    check(value[i] == expect_value[i] && mask[i] == expect_mask[i],
          $sformatf("prefix %0d of [1, 6] is %03b/%03b", i, value[i], mask[i]));
  check(cover_errors(1, 6, 3, n, value, mask) == 0, "[1, 6] covered exactly");

  // The same range over 16 bits and the worst 16-bit range
  n = dnb_range_prefixes(1, 6, 16, value, mask);
  check(n == 4, $sformatf("[1, 6] over 16 bits gives %0d prefixes, 4 expected", n));
  n = dnb_range_prefixes(1, 65534, 16, value, mask);
  check(n == 30, $sformatf("[1, 65534] gives %0d prefixes, 30 expected", n));
  check(cover_errors(1, 65534, 16, n, value, mask) == 0, "[1, 65534] covered exactly");
  check(dnb_prefix_cover_check(1, 65534, 16, n, value, mask) == 0, "model cover check");

  // Random ranges, at most 30 prefixes and an exact cover
  for (int t = 0; t < 40; t++) begin
    bit [15:0] lo;
    bit [15:0] hi;
    stim.random_range(lo, hi);
    n = dnb_range_prefixes(int'(lo), int'(hi), 16, value, mask);
    check(n >= 1 && n <= 30, $sformatf("[%0d, %0d] gives %0d prefixes", lo, hi, n));
    if (t < 8) check(cover_errors(int'(lo), int'(hi), 16, n, value, mask) == 0,
                     $sformatf("[%0d, %0d] covered exactly", lo, hi));
  end

  // Rules on all eight banks
  random_result_words();
  set_bank_bind(16'h5555);
  r = rule_any(DNB_PROF_IPV4, 1, take_rule_id(), 1'b0, $urandom);
  r.dst_lo = 16'd1;
  r.dst_hi = 16'd6;
  check(rule_expansion(r) == 4, "rule on [1, 6] holds 4 entries");
  rules.push_back(r);
  r = rule_any(DNB_PROF_IPV4, 2, take_rule_id(), 1'b1, $urandom);
  r.src_lo = 16'd1;
  r.src_hi = 16'd65534;
  check(rule_expansion(r) == 30, "rule on [1, 65534] holds 30 entries");
  rules.push_back(r);
  r = rule_any(DNB_PROF_IPV4, 3, take_rule_id(), 1'b0, $urandom);
  r.src_lo = 16'd1;
  r.src_hi = 16'd65534;
  r.dst_lo = 16'd1;
  r.dst_hi = 16'd65534;
  if (worst_pair) begin
    check(rule_expansion(r) == 900, "rule on two worst ranges holds 900 entries");
    rules.push_back(r);
  end
  for (int i = 0; i < 4; i++) begin
    r = rule_any(DNB_PROF_IPV4, 4 + i, take_rule_id(), 1'($urandom), $urandom);
    stim.random_range(r.src_lo, r.src_hi);
    stim.random_range(r.dst_lo, r.dst_hi);
    if (rule_expansion(r) > 20) r.src_hi = r.src_lo;
    if (total_expansion(rules) + rule_expansion(r) <= 1024) rules.push_back(r);
  end
  n = writer.rows_written;
  writer.place_rules(rules, banks_of(DNB_PROF_IPV4), written);
  check(writer.rows_written - n == total_expansion(rules),
        $sformatf("%0d rows written for %0d entries", writer.rows_written - n,
                  total_expansion(rules)));
  set_profile_en(3'b001);

  // The first rule sits in rows 0 to 3 as {001, 01*, 10*, 110} in the
  // destination port, and the next one in the 30 rows after them
  for (int row = 0; row < 34; row++) begin
    bit [159:0] rvalue;
    bit [159:0] rmask;
    bit [31:0] meta;
    bit [31:0] status;
    dnb_entry_t e;
    dnb_entry_t expected[$];
    writer.read_row(0, row, rvalue, rmask, meta, status);
    rule_entries(rules[row < 4 ? 0 : 1], expected);
    e = expected[row < 4 ? row : row - 4];
    check(rvalue == e.value[159:0] && rmask == e.mask[159:0],
          $sformatf("row %0d holds prefix %0d of rule %0d", row, row < 4 ? row : row - 4,
                    rules[row < 4 ? 0 : 1].rule_id));
    check(meta[DNB_META_RULE_ID+:10] == rules[row < 4 ? 0 : 1].rule_id &&
          meta[DNB_META_STATE+:2] == 2'd2, $sformatf("row %0d META 0x%08h", row, meta));
    check(status[DNB_ESTAT_STATE_CODE+:3] == 3'b101 && !status[DNB_ESTAT_PARITY_ERR],
          $sformatf("row %0d ENTRY_STATUS 0x%08h", row, status));
    if (row < 4)
      check(rvalue[DNB_K4_DST_PORT+:16] == 16'(expect_value[row]) &&
            rmask[DNB_K4_DST_PORT+:16] == 16'(expect_mask[row]),
            $sformatf("row %0d destination port %0d/%0h", row, rvalue[DNB_K4_DST_PORT+:16],
                      rmask[DNB_K4_DST_PORT+:16]));
  end

  // Ports at every bound, each against random and bound ports of the other field
  foreach (rules[i]) begin
    range_probe_ports(rules[i].src_lo, rules[i].src_hi, src_ports);
    range_probe_ports(rules[i].dst_lo, rules[i].dst_hi, dst_ports);
  end
  foreach (src_ports[i]) begin
    if (src_ports[i] < 0 || src_ports[i] > 65535) continue;
    for (int k = 0; k < 3; k++) begin
      p = stim.random_packet(DNB_PROF_IPV4);
      p.src_port = 16'(src_ports[i]);
      p.dst_port = k == 0 ? 16'($urandom) : 16'(dst_ports[stim.pick(dst_ports.size())]);
      packets.push_back(p);
    end
  end
  foreach (dst_ports[i]) begin
    if (dst_ports[i] < 0 || dst_ports[i] > 65535) continue;
    for (int k = 0; k < 2; k++) begin
      p = stim.random_packet(DNB_PROF_IPV4);
      p.dst_port = 16'(dst_ports[i]);
      p.src_port = k == 0 ? 16'($urandom) : 16'(src_ports[stim.pick(src_ports.size())]);
      packets.push_back(p);
    end
  end
  $display("range_prefix: %0d rules, %0d entries, %0d keys", rules.size(),
           total_expansion(rules), packets.size());
  send(packets);
  check(sb.hits > 0 && sb.misses > 0, "hits and misses seen");
endtask

// =============================================================================
// range_coded
// =============================================================================
// Ranges of one port field, overlapping heavily so that both layers fill
function automatic void coded_ranges(dnb_stimulus stim, int count, ref int lo[256],
                                     ref int hi[256]);
  bit [15:0] l;
  bit [15:0] h;
  for (int i = 0; i < 256; i++) begin
    lo[i] = 0;
    hi[i] = 0;
  end
  for (int i = 0; i < count; i++) begin
    stim.random_range(l, h);
    lo[i] = int'(l);
    hi[i] = int'(h);
  end
endfunction

// Layers well formed, ranges in their slot, and a range left out only when
// it meets a member of every layer or the layer is full
task automatic check_layering(string name, int count, int lo[256], int hi[256],
                              int layer[256], int slot[256], ref int slot_lo[2][64],
                              ref int slot_hi[2][64], ref int used[2]);
  bit overlaps;
  used = '{0, 0};
  for (int l = 0; l < 2; l++)
    for (int s = 0; s < 64; s++) begin
      slot_lo[l][s] = -1;
      slot_hi[l][s] = -1;
    end
  for (int i = 0; i < count; i++) begin
    if (layer[i] < 0) continue;
    check(layer[i] <= 1 && slot[i] >= 0 && slot[i] < 64,
          $sformatf("%s range %0d in layer %0d slot %0d", name, i, layer[i], slot[i]));
    if (slot_lo[layer[i]][slot[i]] >= 0)
      check(slot_lo[layer[i]][slot[i]] == lo[i] && slot_hi[layer[i]][slot[i]] == hi[i],
            $sformatf("%s slot %0d.%0d shared by different ranges", name, layer[i], slot[i]));
    slot_lo[layer[i]][slot[i]] = lo[i];
    slot_hi[layer[i]][slot[i]] = hi[i];
  end
  for (int l = 0; l < 2; l++) begin
    while (used[l] < 64 && slot_lo[l][used[l]] >= 0) used[l]++;
    for (int s = used[l]; s < 64; s++)
      check(slot_lo[l][s] < 0, $sformatf("%s layer %0d has a gap at slot %0d", name, l, s));
    for (int s = 0; s + 1 < used[l]; s++)
      check(slot_hi[l][s] < slot_lo[l][s+1],
            $sformatf("%s layer %0d slots %0d and %0d not disjoint and ascending", name, l, s,
                      s + 1));
  end
  for (int i = 0; i < count; i++) begin
    if (layer[i] >= 0) continue;
    for (int l = 0; l < 2; l++) begin
      overlaps = used[l] == 64;
      for (int s = 0; s < used[l]; s++)
        if (lo[i] <= slot_hi[l][s] && slot_lo[l][s] <= hi[i]) overlaps = 1'b1;
      check(overlaps, $sformatf("%s range [%0d, %0d] left out though layer %0d has room", name,
                                lo[i], hi[i], l));
    end
  end
endtask

task automatic write_code(int field, int layer, int slot, int lo, int hi, bit valid,
                          bit expect_ok = 1'b1);
  bit [31:0] cmd;
  apb.write_ok(DNB_REG_CODE_BOUNDS, {16'(hi), 16'(lo)});
  cmd = '0;
  cmd[DNB_CCMD_SLOT+:6] = 6'(slot);
  cmd[DNB_CCMD_LAYER]   = 1'(layer);
  cmd[DNB_CCMD_FIELD]   = 1'(field);
  cmd[DNB_CCMD_VALID]   = valid;
  cmd[DNB_CCMD_WRITE]   = 1'b1;
  apb.write_ok(DNB_REG_CODE_CMD, cmd);
endtask

task automatic read_code(int field, int layer, int slot, bit active, output int lo,
                         output int hi, output bit valid, output bit parity_err);
  bit [31:0] cmd;
  bit [31:0] data;
  cmd = '0;
  cmd[DNB_CCMD_SLOT+:6] = 6'(slot);
  cmd[DNB_CCMD_LAYER]   = 1'(layer);
  cmd[DNB_CCMD_FIELD]   = 1'(field);
  cmd[DNB_CCMD_ACTIVE]  = active;
  apb.write_ok(DNB_REG_CODE_CMD, cmd);
  apb.read_ok(DNB_REG_CODE_BOUNDS, data);
  lo = int'(data[15:0]);
  hi = int'(data[31:16]);
  apb.read_ok(DNB_REG_CODE_STATUS, data);
  valid = data[DNB_CSTAT_VALID];
  parity_err = data[DNB_CSTAT_PARITY_ERR];
endtask

task automatic test_range_coded();
  dnb_stimulus stim;
  int lo[2][256];
  int hi[2][256];
  int layer[2][256];
  int slot[2][256];
  int slot_lo[2][2][64];
  int slot_hi[2][2][64];
  int used[2][2];
  int count;
  int layers;
  int pick;
  int written;
  int keys;
  int rlo;
  int rhi;
  bit rvalid;
  bit rperr;
  bit slverr;
  bit [31:0] status;
  dnb_rule_t rules4[$];
  dnb_rule_t rules6[$];
  dnb_rule_t all_rules[$];
  dnb_rule_t r;
  dnb_packet_t packets[$];
  dnb_packet_t p;

  stim = new();
  shuffle_rule_ids();
  keys = plusarg_int("KEYS", 2500);
  count = plusarg_int("RANGES", 120);

  // Layering of each port field
  for (int f = 0; f < 2; f++) begin
    int flo[256];
    int fhi[256];
    int flayer[256];
    int fslot[256];
    int fslot_lo[2][64];
    int fslot_hi[2][64];
    int fused[2];
    coded_ranges(stim, count, flo, fhi);
    layers = dnb_msis_layering(count, flo, fhi, flayer, fslot);
    check_layering(f == 0 ? "source" : "destination", count, flo, fhi, flayer, fslot, fslot_lo,
                   fslot_hi, fused);
    $display("range_coded: field %0d, %0d ranges, %0d layers, %0d + %0d slots", f, count, layers,
             fused[0], fused[1]);
    lo[f] = flo;
    hi[f] = fhi;
    layer[f] = flayer;
    slot[f] = fslot;
    slot_lo[f] = fslot_lo;
    slot_hi[f] = fslot_hi;
    used[f] = fused;
  end

  // Code tables into the idle bank, then flip
  apb.read_ok(DNB_REG_STATUS, status);
  check(status[DNB_STATUS_PHASE] == 1'b0, "phase 0 after reset");
  for (int f = 0; f < 2; f++)
    for (int l = 0; l < 2; l++)
      for (int s = 0; s < used[f][l]; s++)
        write_code(f, l, s, slot_lo[f][l][s], slot_hi[f][l][s], 1'b1);
  for (int i = 0; i < 6; i++) begin
    int f;
    int l;
    int s;
    f = stim.pick(2);
    l = stim.pick(2);
    if (used[f][l] == 0) continue;
    s = stim.pick(used[f][l]);
    read_code(f, l, s, 1'b0, rlo, rhi, rvalid, rperr);
    check(rvalid && !rperr && rlo == slot_lo[f][l][s] && rhi == slot_hi[f][l][s],
          $sformatf("idle code entry %0d.%0d.%0d reads back", f, l, s));
  end
  apb.write_ok(DNB_REG_PHASE_CTRL, 32'h1);
  apb.read_ok(DNB_REG_STATUS, status);
  check(status[DNB_STATUS_PHASE] == 1'b1, "phase 1 after the flip");
  read_code(0, 0, 0, 1'b1, rlo, rhi, rvalid, rperr);
  check(used[0][0] == 0 || (rvalid && rlo == slot_lo[0][0][0] && rhi == slot_hi[0][0][0]),
        "active code entry 0.0.0 reads back");

  // IPv4 on banks 0 to 5, IPv6 on the pair 6 and 7
  random_result_words();
  set_bank_bind(16'hA555);
  for (int i = 0; i < 60; i++) begin
    r = stim.random_rule(DNB_PROF_IPV4, stim.pick(40), take_rule_id());
    for (int f = 0; f < 2; f++) begin
      pick = stim.pick(count);
      if (stim.chance(25)) continue;
      if (f == 0) begin
        r.src_lo    = 16'(lo[f][pick]);
        r.src_hi    = 16'(hi[f][pick]);
        r.src_layer = layer[f][pick];
        r.src_code  = slot[f][pick] + 1;
      end else begin
        r.dst_lo    = 16'(lo[f][pick]);
        r.dst_hi    = 16'(hi[f][pick]);
        r.dst_layer = layer[f][pick];
        r.dst_code  = slot[f][pick] + 1;
      end
    end
    if (total_expansion(rules4) + rule_expansion(r) <= 700) rules4.push_back(r);
  end
  for (int i = 0; i < 40; i++) begin
    r = stim.random_rule(DNB_PROF_IPV6, stim.pick(40), take_rule_id());
    for (int f = 0; f < 2; f++) begin
      pick = stim.pick(count);
      if (stim.chance(25)) continue;
      // The IPv6 key carries layer 0 only, so layer 1 ranges are expanded
      if (f == 0) begin
        r.src_lo    = 16'(lo[f][pick]);
        r.src_hi    = 16'(hi[f][pick]);
        r.src_layer = layer[f][pick] == 0 ? 0 : -1;
        r.src_code  = slot[f][pick] + 1;
      end else begin
        r.dst_lo    = 16'(lo[f][pick]);
        r.dst_hi    = 16'(hi[f][pick]);
        r.dst_layer = layer[f][pick] == 0 ? 0 : -1;
        r.dst_code  = slot[f][pick] + 1;
      end
    end
    if (total_expansion(rules6) + 2 * rule_expansion(r) <= 240) rules6.push_back(r);
  end
  writer.place_rules(rules4, banks_of(DNB_PROF_IPV4), written);
  check(written == total_expansion(rules4), "IPv4 entries written");
  writer.place_rules(rules6, banks_of(DNB_PROF_IPV6), written);
  check(2 * written == total_expansion(rules6), "IPv6 entries written");
  $display("range_coded: %0d IPv4 rules (%0d entries), %0d IPv6 rules (%0d rows)",
           rules4.size(), total_expansion(rules4), rules6.size(), total_expansion(rules6));
  foreach (rules4[i]) all_rules.push_back(rules4[i]);
  foreach (rules6[i]) all_rules.push_back(rules6[i]);
  set_profile_en(3'b011);

  // Keys from rules, and ports at the bounds of every range
  send_mixed(stim, all_rules, keys, 3'b011);
  for (int i = 0; i < count; i++) begin
    for (int k = 0; k < 4; k++) begin
      p = stim.packet_from_rule(all_rules[stim.pick(all_rules.size())], stim.chance(30));
      case (k)
        0: p.src_port = 16'(lo[0][i] - 1);
        1: p.src_port = 16'(hi[0][i] + 1);
        2: p.dst_port = 16'(lo[1][i]);
        default: p.dst_port = 16'(hi[1][i]);
      endcase
      packets.push_back(p);
    end
  end
  send(packets);

  // A malformed idle bank is refused and the phase stays
  write_code(0, 0, 0, 100, 200, 1'b1);
  write_code(0, 0, 1, 150, 300, 1'b1);
  apb.write(DNB_REG_PHASE_CTRL, 32'h1, slverr);
  check(slverr, "flip onto overlapping slots refused");
  apb.read_ok(DNB_REG_STATUS, status);
  check(status[DNB_STATUS_PHASE] == 1'b1, "phase unchanged after a refused flip");
  send_mixed(stim, all_rules, keys / 5, 3'b011);
  check(sb.hits > keys / 4, $sformatf("enough hits (%0d)", sb.hits));
  check(sb.profile_hits[DNB_PROF_IPV6] > keys / 20,
        $sformatf("IPv6 profile hit %0d times", sb.profile_hits[DNB_PROF_IPV6]));
endtask

// =============================================================================
// throughput
// =============================================================================
// Keys offered in every cycle. Exactly one cycle in eight refuses a key.
task automatic test_throughput();
  dnb_stimulus stim;
  dnb_rule_t rules[$];
  dnb_packet_t packets[$];
  int written;
  int keys;
  int bad_spacing;
  longint span;
  real rate;

  stim = new();
  shuffle_rule_ids();
  keys = plusarg_int("KEYS", 8000);
  random_result_words();
  set_bank_bind(16'h5555);
  random_rules(stim, DNB_PROF_IPV4, 24, 200, 15, 16, rules);
  writer.place_rules(rules, banks_of(DNB_PROF_IPV4), written);
  set_profile_en(3'b001);

  stim.mixed_keys(rules, keys, 3'b001, packets);
  drv.drive(packets, 100, 1, 0);
  drain();

  // Ready low exactly once per frame while keys were offered
  bad_spacing = 0;
  for (int i = 1; i < drv.ready_low_edges.size(); i++)
    if (drv.ready_low_edges[i] - drv.ready_low_edges[i-1] != DNB_FRAME) bad_spacing++;
  check(bad_spacing == 0, $sformatf("%0d refusals not one frame apart", bad_spacing));
  check(drv.offered_cycles == drv.accepted + drv.ready_low_cycles, "every offer counted");
  check(drv.ready_low_cycles >= (drv.offered_cycles - 1) / DNB_FRAME &&
        drv.ready_low_cycles <= (drv.offered_cycles + DNB_FRAME - 1) / DNB_FRAME,
        $sformatf("%0d refusals in %0d offered cycles", drv.ready_low_cycles,
                  drv.offered_cycles));
  span = drv.last_accept - drv.first_accept + 1;
  rate = real'(drv.accepted) / (real'(drv.offered_cycles) * 15.625e-9);
  $display("throughput: %0d keys accepted in %0d offered cycles (%0d refused), %.2f M lookups/s at 64 MHz",
           drv.accepted, drv.offered_cycles, drv.ready_low_cycles, rate / 1.0e6);
  check(drv.accepted == keys, "every key accepted");
  check(span * 7 <= longint'(drv.accepted) * 8 + 7, "at least 7 keys in 8 cycles");
  check(rate >= 53.6e6, "at least 53.6 M lookups/s");
endtask
