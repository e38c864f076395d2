// =============================================================================
// dnb_tests_release.svh : fail-safe, counter and hard fault tests
// =============================================================================

// =============================================================================
// Shared steps
// =============================================================================
// IPv4 on banks 0 and 1, IPv6 on the pairs 2 and 3 and 6 and 7, egress on
// banks 4 and 5
localparam bit [15:0] RELEASE_BINDING = 16'hafa5;

localparam string RELEASE_PROFILES[3] = '{"IPv4", "IPv6", "egress"};

// Position of the entry written at index n by place_rules for the banks given
function automatic int release_position(int profile, bit [7:0] banks, int index);
  int seen;
  seen = 0;
  for (int b = 0; b < DNB_BANKS; b++) begin
    if (!banks[b]) continue;
    if (profile == DNB_PROF_IPV6 && (b % 2) != 0) continue;
    if (index < seen + TB_ROWS) return b * TB_ROWS + (index - seen);
    seen += TB_ROWS;
  end
  return -1;
endfunction

// Single-entry rules of every profile, each narrowed to a destination
// prefix of its own, written by direct access
task automatic release_rules(dnb_stimulus stim, ref dnb_rule_t rules[3][$]);
  int counts[3] = '{24, 20, 24};
  int written;
  for (int profile = 0; profile < 3; profile++) begin
    dnb_rule_t set[$];
    single_entry_rules(stim, profile, counts[profile], set);
    foreach (set[i]) begin
      if (set[i].dst_len == 0 && set[i].ipver_value == 1'b0) begin
        set[i].dst_addr = profile == DNB_PROF_IPV6 ? {$urandom, $urandom, $urandom, $urandom} :
                                                     {96'h0, $urandom};
        set[i].dst_len  = 16 + stim.pick(17);
      end
    end
    writer.place_rules(set, banks_of(profile), written);
    rules[profile] = set;
    check(written == counts[profile], $sformatf("%s: %0d entries written, %0d expected",
                                                RELEASE_PROFILES[profile], written,
                                                counts[profile]));
  end
endtask

// Model answers of a batch counted by profile, flagged ones apart
function automatic void release_tally(dnb_packet_t packets[$], ref int flagged[3],
                                      ref int keys[3]);
  for (int p = 0; p < 3; p++) begin
    flagged[p] = 0;
    keys[p] = 0;
  end
  foreach (packets[n]) begin
    dnb_expect_t x;
    x = stress_answer(packets[n]);
    keys[x.profile]++;
    if (x.error) flagged[x.profile]++;
  end
endfunction

// Keys that the chosen rules win, mixed with keys of every profile
function automatic void release_keys(dnb_stimulus stim, dnb_rule_t chosen[$], dnb_rule_t all[$],
                                     int per_rule, int mixed, ref dnb_packet_t packets[$]);
  packets.delete();
  foreach (chosen[i])
    for (int n = 0; n < per_rule; n++) packets.push_back(stim.packet_from_rule(chosen[i], 1'b0));
  stim.mixed_keys(all, mixed, 3'b111, packets);
  packets.shuffle();
endfunction

// Every profile must have flagged results by the model in the batch, and the
// scoreboard compares each result with the model's answer
task automatic release_send_flagged(dnb_packet_t packets[$], bit [2:0] profiles, string what);
  int flagged[3];
  int keys[3];
  int flagged_before;
  release_tally(packets, flagged, keys);
  for (int p = 0; p < 3; p++) begin
    if (profiles[p])
      check(flagged[p] > 0, $sformatf("nothing to check: %s gives no %s key a flagged answer",
                                      what, RELEASE_PROFILES[p]));
    else
      check(flagged[p] == 0, $sformatf("%s: %0d %s keys flagged by the model", what,
                                       flagged[p], RELEASE_PROFILES[p]));
  end
  flagged_before = sb.flagged;
  send(packets, 100, 64, 1);
  $display("failsafe_profiles: %s, flagged keys by profile %0d of %0d, %0d of %0d, %0d of %0d, %0d flagged results compared",
           what, flagged[0], keys[0], flagged[1], keys[1], flagged[2], keys[2],
           sb.flagged - flagged_before);
endtask

// =============================================================================
// failsafe_profiles
// =============================================================================
// Each profile has its own fail-safe verdict. In three rounds the verdicts
// rotate, so that each profile gives deny, permit and punt once and no two
// profiles share one. In each round a poisoned winning row, a double-bit
// error in a winning action word and a code table entry bad in both copies
// flag lookups of every profile that they reach, and every result must equal
// the model's answer with the verdict of its own profile.
task automatic test_failsafe_profiles();
  dnb_stimulus stim;
  dnb_rule_t rules[3][$];
  dnb_rule_t all[$];
  dnb_rule_t chosen[$];
  dnb_packet_t packets[$];
  int offset;
  int flagged_before;
  bit phase;
  // Tables of the code upsets: source layer 0, destination layer 1, source layer 1
  int code_field[3] = '{0, 1, 0};
  int code_layer[3] = '{0, 1, 1};

  stim = new();
  shuffle_rule_ids();
  set_bank_bind(RELEASE_BINDING);
  set_profile_en(3'b111);
  for (int p = 0; p < 3; p++) set_miss_action(p, $urandom);
  release_rules(stim, rules);
  all.delete();
  for (int p = 0; p < 3; p++) all = {all, rules[p]};
  offset = stim.pick(3);

  packets.delete();
  stim.mixed_keys(all, 600, 3'b111, packets);
  flagged_before = sb.flagged;
  send(packets, 100, 64, 1);
  check(sb.flagged == flagged_before, "no flagged result before any error");
  upset_int_check(DNB_INT_ROW_ERROR, 1'b0, "no row error before the upsets");

  for (int round = 0; round < 3; round++) begin
    bit [5:0] verdicts;
    int winners[3];
    int positions[3];
    dnb_entry_t entries[3];
    bit [10:0] addrs[3];
    bit [38:0] words[3];
    int table_index;
    int index;
    int copy_a;
    int copy_b;
    bit [CODE_ENTRY_PARITY:0] saved_entry;
    bit [CODE_COPY_W-1:0] saved_copy;

    // Permit, deny and punt, one to each profile
    for (int p = 0; p < 3; p++) verdicts[2*p+:2] = 2'((p + round + offset) % 3);
    set_failsafe(verdicts);
    $display("failsafe_profiles: round %0d, FAILSAFE 0x%02h", round, verdicts);

    // Poisoned winning rows. The IPv6 pair is poisoned in its odd row in
    // rounds 0 and 2 and in its even row in round 1.
    chosen.delete();
    for (int p = 0; p < 3; p++) begin
      bit [31:0] meta;
      int bank;
      int row;
      winners[p] = winning_rule(stim, rules[p]);
      positions[p] = release_position(p, banks_of(p), winners[p]);
      entries[p] = only_entry(rules[p][winners[p]]);
      bank = positions[p] / TB_ROWS;
      row = positions[p] % TB_ROWS;
      meta = dnb_entry_writer::meta_word(entries[p].prio, entries[p].rule_id, entries[p].version,
                                         1'b1, 2'd2);
      if (p == DNB_PROF_IPV6 && round != 1)
        writer.write_row(bank + 1, row, entries[p].value[319:160], entries[p].mask[319:160], meta);
      else writer.write_row(bank, row, entries[p].value[159:0], entries[p].mask[159:0], meta);
      dnb_model_rule_fault(rules[p][winners[p]].handle, FAULT_ROW);
      chosen.push_back(rules[p][winners[p]]);
    end
    release_keys(stim, chosen, all, 40, 200, packets);
    release_send_flagged(packets, 3'b111, $sformatf("round %0d poisoned rows", round));
    upset_int_check(DNB_INT_ROW_ERROR, 1'b1, "ROW_ERROR after poisoned winners");

    // Rows written again without poison
    for (int p = 0; p < 3; p++) begin
      writer.write_entry(entries[p], positions[p] / TB_ROWS, positions[p] % TB_ROWS);
      dnb_model_rule_fault(rules[p][winners[p]].handle, FAULT_NONE);
    end
    release_keys(stim, chosen, all, 20, 100, packets);
    flagged_before = sb.flagged;
    send(packets, 100, 64, 1);
    check(sb.flagged == flagged_before, "no flagged result once the rows are written again");

    // Double-bit errors in winning action words
    chosen.delete();
    for (int p = 0; p < 3; p++) begin
      int bit_a;
      int bit_b;
      winners[p] = winning_rule(stim, rules[p]);
      addrs[p] = {rules[p][winners[p]].version, rules[p][winners[p]].rule_id};
      words[p] = dut.u_as.u_ram.mem[addrs[p]];
      bit_a = stim.pick(39);
      do bit_b = stim.pick(39); while (bit_b == bit_a);
      dut.u_as.u_ram.mem[addrs[p]] = words[p] ^ (39'h1 << bit_a) ^ (39'h1 << bit_b);
      dnb_model_action_fault(int'(addrs[p]), FAULT_DOUBLE);
      chosen.push_back(rules[p][winners[p]]);
    end
    release_keys(stim, chosen, all, 40, 200, packets);
    release_send_flagged(packets, 3'b111, $sformatf("round %0d uncorrectable action words", round));
    upset_int_check(DNB_INT_ACT_UNCORRECTABLE, 1'b1, "ACT_UNCORRECTABLE after flagged actions");
    for (int p = 0; p < 3; p++) writer.write_action(addrs[p], rules[p][winners[p]].action);

    // A code table entry of the active bank bad in both copies, which the
    // compare cannot repair. Layer 0 reaches every profile and layer 1 the
    // IPv4 and egress keys only.
    stress_phase(phase);
    table_index = 2 * code_field[round] + code_layer[round];
    index = s2_code_index(int'(phase), table_index, stim.pick(64));
    saved_entry = dut.u_re.re_code_table[index];
    saved_copy = dut.u_re.u_backing.u_ram.mem[index];
    copy_a = stim.pick(CODE_COPY_W);
    do copy_b = stim.pick(CODE_COPY_W); while (copy_b == copy_a);
    dut.u_re.re_code_table[index][CODE_ENTRY_PARITY] =
        ~dut.u_re.re_code_table[index][CODE_ENTRY_PARITY];
    dut.u_re.u_backing.u_ram.mem[index][copy_a] = ~dut.u_re.u_backing.u_ram.mem[index][copy_a];
    dut.u_re.u_backing.u_ram.mem[index][copy_b] = ~dut.u_re.u_backing.u_ram.mem[index][copy_b];
    dnb_model_code_fault(code_field[round], code_layer[round], 1);
    repeat (2) @(posedge clk);
    packets.delete();
    stim.mixed_keys(all, 300, 3'b111, packets);
    release_send_flagged(packets, code_layer[round] == 0 ? 3'b111 : 3'b101,
                         $sformatf("round %0d code table field %0d layer %0d", round,
                                   code_field[round], code_layer[round]));
    upset_int_check(DNB_INT_CODE_ERROR, 1'b1, "CODE_ERROR after flagged code lookups");
    dut.u_re.re_code_table[index] = saved_entry;
    dut.u_re.u_backing.u_ram.mem[index] = saved_copy;
    dnb_model_code_fault(code_field[round], code_layer[round], 0);
    repeat (2) @(posedge clk);
  end

  // Clean again
  packets.delete();
  stim.mixed_keys(all, 600, 3'b111, packets);
  flagged_before = sb.flagged;
  send(packets, 100, 64, 1);
  check(sb.flagged == flagged_before, "no flagged result after the errors are gone");
endtask

// =============================================================================
// counters_profiles
// =============================================================================
// Hit counters of IPv4, IPv6 and egress rules, keys of all three profiles
// offered in every cycle with random frame lengths. A poisoned IPv6 winner
// and an egress winner with an uncorrectable action word give flagged
// results, which must not be counted. Every rule ID is then read and must
// equal the ledger built from the model's answers.
task automatic test_counters_profiles();
  dnb_stimulus stim;
  dnb_rule_t rules[3][$];
  dnb_rule_t all[$];
  dnb_packet_t won[int][$];
  dnb_packet_t packets[$];
  int winners[3][$];
  int flagged_ids[$];
  int keys;
  int sent;
  int counted_rules[3];
  dnb_entry_t poisoned;
  int poisoned_position;
  int poisoned_index;
  int action_index;
  bit [10:0] action_addr;
  bit [38:0] action_word;

  cnt_env();
  stim = new();
  keys = plusarg_int("KEYS", 8000);
  shuffle_rule_ids();
  set_bank_bind(RELEASE_BINDING);
  set_profile_en(3'b111);
  random_result_words();
  release_rules(stim, rules);
  all.delete();
  for (int p = 0; p < 3; p++) all = {all, rules[p]};

  // Keys that each rule wins, by the model
  for (int p = 0; p < 3; p++) begin
    for (int i = 0; i < rules[p].size(); i++) begin
      dnb_packet_t key;
      int slot;
      slot = p * 1024 + i;
      for (int n = 0; n < 4; n++) begin
        if (!cnt_key_for(stim, rules[p][i], key)) break;
        won[slot].push_back(key);
      end
      if (won.exists(slot) && won[slot].size() > 0) winners[p].push_back(i);
    end
    $display("counters_profiles: %0d of %0d %s rules win keys of their own", winners[p].size(),
             rules[p].size(), RELEASE_PROFILES[p]);
    check(winners[p].size() >= 3, $sformatf("nothing to check: %0d %s rules win keys",
                                            winners[p].size(), RELEASE_PROFILES[p]));
    if (winners[p].size() < 3) return;
  end

  // A poisoned IPv6 winner, odd row, and an uncorrectable egress action word
  poisoned_index = winners[DNB_PROF_IPV6][stim.pick(winners[DNB_PROF_IPV6].size())];
  poisoned = only_entry(rules[DNB_PROF_IPV6][poisoned_index]);
  poisoned_position = release_position(DNB_PROF_IPV6, banks_of(DNB_PROF_IPV6), poisoned_index);
  writer.write_row(poisoned_position / TB_ROWS + 1, poisoned_position % TB_ROWS,
                   poisoned.value[319:160], poisoned.mask[319:160],
                   dnb_entry_writer::meta_word(poisoned.prio, poisoned.rule_id, poisoned.version,
                                               1'b1, 2'd2));
  dnb_model_rule_fault(rules[DNB_PROF_IPV6][poisoned_index].handle, FAULT_ROW);
  flagged_ids.push_back(int'(poisoned.rule_id));
  action_index = winners[DNB_PROF_EGRESS][stim.pick(winners[DNB_PROF_EGRESS].size())];
  action_addr = {rules[DNB_PROF_EGRESS][action_index].version,
                 rules[DNB_PROF_EGRESS][action_index].rule_id};
  action_word = dut.u_as.u_ram.mem[action_addr];
  dut.u_as.u_ram.mem[action_addr] = action_word ^ 39'h2 ^ (39'h1 << 30);
  dnb_model_action_fault(int'(action_addr), FAULT_DOUBLE);
  flagged_ids.push_back(int'(rules[DNB_PROF_EGRESS][action_index].rule_id));

  // Traffic: the winners' keys, runs of one key, and mixed keys
  sent = 0;
  while (sent < keys) begin
    packets.delete();
    if (stim.chance(30)) begin
      dnb_packet_t p;
      int profile;
      int length;
      profile = stim.pick(3);
      p = won[profile * 1024 + winners[profile][stim.pick(winners[profile].size())]][0];
      length = 10 + stim.pick(60);
      for (int n = 0; n < length; n++) packets.push_back(p);
    end else if (stim.chance(60)) begin
      for (int p = 0; p < 3; p++)
        for (int k = 0; k < winners[p].size(); k++) begin
          dnb_packet_t own[$];
          own = won[p * 1024 + winners[p][k]];
          packets.push_back(own[stim.pick(own.size())]);
        end
      packets.shuffle();
    end else begin
      stim.mixed_keys(all, 100 + stim.pick(100), 3'b111, packets);
    end
    foreach (packets[i]) packets[i].frame_len = dnb_count_driver::random_length();
    cnt_drv.drive_all(packets);
    sent += packets.size();
  end
  cnt_settle();
  $display("counters_profiles: %0d keys, %0d counted, %0d flagged", cnt_drv.accepted,
           cnt_ledger.counted, sb.flagged);

  // Every winner counted by the model but the flagged ones
  for (int p = 0; p < 3; p++) begin
    counted_rules[p] = 0;
    for (int k = 0; k < winners[p].size(); k++) begin
      int id;
      id = int'(rules[p][winners[p][k]].rule_id);
      if (id inside {flagged_ids}) continue;
      if (cnt_ledger.steps[id].size() > 0) counted_rules[p]++;
    end
    check(counted_rules[p] > 0, $sformatf("nothing to check: no %s rule counted by the model",
                                          RELEASE_PROFILES[p]));
  end
  foreach (flagged_ids[i])
    check(cnt_ledger.steps[flagged_ids[i]].size() == 0,
          $sformatf("rule %0d with flagged results counted by the model", flagged_ids[i]));
  check(sb.flagged > 0, "flagged results of the poisoned row and the uncorrectable action word");
  $display("counters_profiles: counted rules IPv4 %0d, IPv6 %0d, egress %0d", counted_rules[0],
           counted_rules[1], counted_rules[2]);

  // Every rule ID, then reads with CLEAR of a few rules of each profile
  for (int id = 0; id < 1024; id++) cnt_expect_exact(id, 1'b0, "after traffic");
  for (int p = 0; p < 3; p++)
    for (int k = 0; k < 3 && k < winners[p].size(); k++) begin
      int id;
      id = int'(rules[p][winners[p][k]].rule_id);
      cnt_expect_exact(id, 1'b1, $sformatf("%s read with CLEAR", RELEASE_PROFILES[p]));
      cnt_expect_exact(id, 1'b0, $sformatf("%s read after CLEAR", RELEASE_PROFILES[p]));
    end
  $display("counters_profiles: %0d counter reads checked", cnt_reads_checked);

  dut.u_as.u_ram.mem[action_addr] = action_word;
  dnb_model_action_fault(int'(action_addr), FAULT_NONE);
endtask

// =============================================================================
// modify_counters
// =============================================================================
// Counts of an IPv6 rule R through the rings, under traffic that hits R in
// about half of the cycles. Two MODIFY commands, one of them widening R's
// source range, must keep the counts and go on counting. After a DELETE an
// INSERT of R's ID refused with TABLE_FULL must leave the final totals, and
// an INSERT that completes OK starts from zero. Reads are checked against a
// ledger built from the model's answer for each key under the first table
// of its window that gives its result.
task automatic test_modify_counters();
  dnb_stimulus stim;
  dnb_rule_t others[$];
  dnb_rule_t target;
  dnb_rule_t changed;
  dnb_rule_t huge;
  dnb_packet_t hits[$];
  dnb_packet_t rest[$];
  int cmd;
  int first_modify;
  int second_modify;
  int id;
  int unmatched;
  int in_first;
  int in_second;
  int cycles;
  int background_ids[$];
  int won;
  int draws;
  longint packets;
  longint bytes;
  bit [31:0] status;
  longint start_edge;
  longint end_edge;

  cnt_env();
  stim = new();
  shuffle_rule_ids();
  cycles = plusarg_int("TRAFFIC", 1500);

  // IPv4 on banks 0 and 1, IPv6 on the pair 2 and 3 (128 row pairs)
  rules_setup(16'h00a5);
  update_templates.delete();
  update_keys.delete();
  update_accept.delete();
  update_results.delete();
  update_events.delete();

  // Background rules of both profiles ahead of R in precedence, of at most
  // eight entries so that a MODIFY of R finds free row pairs, drawn again
  // until the model finds keys that R wins
  for (int i = 0; i < 10; i++) background_ids.push_back(take_rule_id());
  id = take_rule_id();
  draws = 0;
  do begin
    others.delete();
    foreach (background_ids[i]) begin
      dnb_rule_t r;
      do
        r = rules_random_rule(stim, i < 6 ? DNB_PROF_IPV6 : DNB_PROF_IPV4, background_ids[i],
                              stim.pick(2), 1'b0);
      while (rule_expansion(r) > 8);
      others.push_back(r);
    end
    target = rule_any(DNB_PROF_IPV6, 1000, id, 1'b0, 32'h0000_0e02);
    target.dst_addr = {$urandom, $urandom, $urandom, $urandom};
    target.dst_len = 24;
    target.src_lo = 16'd1;
    target.src_hi = 16'd6;
    won = update_target_wins(stim, others, target, 48);
    draws++;
  end while (won < 12 && draws < 40);
  $display("modify_counters: R wins %0d of 48 sample keys by the model after %0d draws", won,
           draws);
  check(won >= 12, $sformatf("nothing to check: R wins %0d of 48 sample keys after %0d draws",
                             won, draws));
  sort_rules(others);
  foreach (others[i]) begin
    rules_command(DNB_CMD_INSERT, others[i], cmd);
    rules_expect(cmd, DNB_CS_OK, DNB_CR_NONE, "rule of the background set");
  end
  rules_command(DNB_CMD_INSERT, target, cmd);
  rules_expect(cmd, DNB_CS_OK, DNB_CR_NONE, "INSERT of R");

  // Keys that R wins, keys on the ports that the second MODIFY adds, and
  // keys near the other rules
  for (int n = 0; n < 24; n++) begin
    dnb_packet_t p;
    if (cnt_key_for(stim, target, p)) hits.push_back(p);
  end
  check(hits.size() >= 8, $sformatf("%0d keys found that R wins", hits.size()));
  foreach (hits[i]) begin
    dnb_packet_t p;
    update_templates.push_back(hits[i]);
    p = hits[i];
    p.src_port = 16'(7 + stim.pick(3));
    update_templates.push_back(p);
  end
  stim.mixed_keys(others, hits.size(), 3'b011, rest);
  foreach (rest[i]) update_templates.push_back(rest[i]);

  update_watching = 1'b1;
  fork
    update_watch();
  join_none
  update_read(id, 1'b0, 1'b1, "R after its INSERT, before traffic");

  // Two MODIFY commands under traffic
  update_stream_start();
  repeat (cycles) @(posedge clk);
  update_read(id, 1'b0, 1'b0, "R before the first MODIFY");
  changed = target;
  changed.action = 32'h0000_0f01;
  rules_command(DNB_CMD_MODIFY, changed, first_modify);
  rules_expect(first_modify, DNB_CS_OK, DNB_CR_NONE, "MODIFY of R's action under traffic");
  update_read(id, 1'b0, 1'b0, "R right after the first MODIFY");
  repeat (cycles / 2) @(posedge clk);
  changed.action = 32'h0000_1002;
  changed.src_hi = 16'd9;
  rules_command(DNB_CMD_MODIFY, changed, second_modify);
  rules_expect(second_modify, DNB_CS_OK, DNB_CR_NONE, "MODIFY of R's range under traffic");
  update_read(id, 1'b0, 1'b0, "R right after the second MODIFY");
  repeat (cycles / 2) @(posedge clk);
  update_read(id, 1'b1, 1'b0, "read-and-clear of R after the MODIFY commands");
  repeat (cycles / 2) @(posedge clk);

  // DELETE, then an INSERT of the ID refused with TABLE_FULL
  rules_command(DNB_CMD_DELETE, changed, cmd);
  rules_known.delete(id);
  rules_expect(cmd, DNB_CS_OK, DNB_CR_NONE, "DELETE of R under traffic");
  update_read(id, 1'b0, 1'b1, "R right after its DELETE");
  update_stream_stop();
  cnt_host.read(id, 1'b0, packets, bytes, status, start_edge, end_edge);
  check(packets > 0, "the deleted R holds counts that were never read");
  huge = target;
  huge.src_lo = 16'd1;
  huge.src_hi = 16'd65534;
  huge.dst_lo = 16'd1;
  huge.dst_hi = 16'd65534;
  rules_record(rule_record(DNB_CMD_INSERT, huge), cmd);
  rules_expect(cmd, DNB_CS_TABLE_FULL, DNB_CR_NONE, "INSERT of R's ID with 900 entries");
  update_read(id, 1'b0, 1'b1, "deleted R after a TABLE_FULL INSERT");

  // INSERT with OK starts from zero, then its own hits
  rules_command(DNB_CMD_INSERT, target, cmd);
  rules_expect(cmd, DNB_CS_OK, DNB_CR_NONE, "INSERT of R over unread counts");
  update_insert_clear(id, cmd, "INSERT of R over unread counts");
  update_read(id, 1'b0, 1'b1, "R inserted over unread counts, before any hit");
  cnt_host.read(id, 1'b0, packets, bytes, status, start_edge, end_edge);
  check(packets == 0 && bytes == 0,
        $sformatf("R inserted over unread counts reads %0d packets %0d bytes before its first hit",
                  packets, bytes));
  update_stream_start();
  repeat (cycles / 2) @(posedge clk);
  update_stream_stop();
  update_read(id, 1'b1, 1'b1, "read-and-clear of R with its own hits");
  repeat (4) @(posedge clk);
  update_watching = 1'b0;
  repeat (2) @(posedge clk);

  // Judge every result, then the reads
  sb.settle();
  check(sb.held_count() == 0, $sformatf("%0d results not yet judged", sb.held_count()));
  unmatched = update_build_ledger();
  check(unmatched == 0, $sformatf("%0d keys whose result no table of their window gives", unmatched));
  update_check_events();

  // Counted results of R before and inside each MODIFY's window
  in_first = cnt_ledger.count_by(id, sb.cpl_aw_at[first_modify]) -
             cnt_ledger.count_by(id, sb.fetch_at[first_modify] - 1);
  in_second = cnt_ledger.count_by(id, sb.cpl_aw_at[second_modify]) -
              cnt_ledger.count_by(id, sb.fetch_at[second_modify] - 1);
  $display("modify_counters: %0d keys, %0d counted results of R, %0d before the first MODIFY, %0d and %0d inside the MODIFY windows, %0d reads",
           update_keys.size(), cnt_ledger.steps[id].size(),
           cnt_ledger.count_by(id, sb.fetch_at[first_modify] - 1), in_first, in_second,
           update_events.size());
  check(cnt_ledger.count_by(id, sb.fetch_at[first_modify] - 1) > 0,
        "no counted result of R before the first MODIFY");
  check(in_first > 0 && in_second > 0,
        "counted results of R accepted inside both MODIFY windows");
  rules_report("modify_counters");
endtask

// =============================================================================
// cmd_uncorrectable
// =============================================================================
// Check 11 of the command checks: a rule table word with a double-bit error
// makes every INSERT, DELETE and MODIFY of its rule ID complete with
// UNCORRECTABLE and change nothing, while a record that fails an earlier
// check keeps its MALFORMED reason. The word of a live rule and that of an
// unused ID are upset in turn, under traffic, and each is logged as an
// uncorrectable RULE_TABLE record. Once the word is restored, the commands
// complete as the model gives.
task automatic test_cmd_uncorrectable();
  dnb_stimulus stim;
  dnb_rule_t live[$];
  dnb_rule_t target;
  dnb_rule_t spare;
  dnb_rule_t changed;
  dnb_record_t rec;
  int cmd;
  int popped;
  int records;
  bit [31:0] status;

  cnt_env();
  stim = new();
  shuffle_rule_ids();
  rules_setup(16'hf0a5);
  cnt_errq.records.delete();
  apb.write_ok(DNB_REG_INT_STATUS, 32'h3ff);

  // Live rules of all three profiles
  for (int i = 0; i < 9; i++) begin
    dnb_rule_t r;
    do r = rules_random_rule(stim, i % 3, take_rule_id(), stim.pick(2), 1'b0);
    while (rule_expansion(r) > 8);
    live.push_back(r);
  end
  sort_rules(live);
  foreach (live[i]) begin
    rules_command(DNB_CMD_INSERT, live[i], cmd);
    rules_expect(cmd, DNB_CS_OK, DNB_CR_NONE, "INSERT of a live rule");
  end
  rules_traffic_start(stim);

  // -------------------------------------------------------------------------
  // Word of a live rule
  // -------------------------------------------------------------------------
  target = live[stim.pick(live.size())];
  rve_rt_upset(int'(target.rule_id));
  $display("cmd_uncorrectable: rule table word of live rule %0d upset on edge %0d",
           target.rule_id, kif.cycle);
  rules_record(rule_record(DNB_CMD_DELETE, target), cmd);
  rules_expect(cmd, DNB_CS_UNCORRECTABLE, DNB_CR_NONE, "DELETE of the live rule");
  changed = target;
  changed.action = ~target.action;
  rules_record(rule_record(DNB_CMD_MODIFY, changed), cmd);
  rules_expect(cmd, DNB_CS_UNCORRECTABLE, DNB_CR_NONE, "MODIFY of the live rule");
  rules_record(rule_record(DNB_CMD_INSERT, target), cmd);
  rules_expect(cmd, DNB_CS_UNCORRECTABLE, DNB_CR_NONE, "INSERT of the live rule's ID");
  rec = rule_record(DNB_CMD_MODIFY, changed);
  rec[DNB_CMDF_RSVD_TAIL+5] = 1'b1;
  rules_record(rec, cmd);
  rules_expect(cmd, DNB_CS_MALFORMED, DNB_CR_RESERVED, "MODIFY with a reserved bit, word upset");
  rules_traffic_stop();
  rve_rt_restore();
  rules_traffic_start(stim);
  rules_record(rule_record(DNB_CMD_MODIFY, changed), cmd);
  rules_expect(cmd, DNB_CS_OK, DNB_CR_NONE, "MODIFY of the live rule, word restored");
  rules_known[int'(changed.rule_id)] = changed;

  // -------------------------------------------------------------------------
  // Word of an unused rule ID
  // -------------------------------------------------------------------------
  spare = rules_random_rule(stim, DNB_PROF_IPV6, take_rule_id(), 1, 1'b0);
  rve_rt_upset(int'(spare.rule_id));
  $display("cmd_uncorrectable: rule table word of unused ID %0d upset on edge %0d",
           spare.rule_id, kif.cycle);
  rules_record(rule_record(DNB_CMD_INSERT, spare), cmd);
  rules_expect(cmd, DNB_CS_UNCORRECTABLE, DNB_CR_NONE, "INSERT of the unused ID");
  rules_record(rule_record(DNB_CMD_DELETE, spare), cmd);
  rules_expect(cmd, DNB_CS_UNCORRECTABLE, DNB_CR_NONE, "DELETE of the unused ID");
  rules_record(rule_record(DNB_CMD_MODIFY, spare), cmd);
  rules_expect(cmd, DNB_CS_UNCORRECTABLE, DNB_CR_NONE, "MODIFY of the unused ID");
  rules_traffic_stop();
  rve_rt_restore();
  rules_traffic_start(stim);
  rules_command(DNB_CMD_INSERT, spare, cmd);
  rules_expect(cmd, DNB_CS_OK, DNB_CR_NONE, "INSERT of the unused ID, word restored");
  rules_command(DNB_CMD_DELETE, target, cmd);
  rules_known.delete(int'(target.rule_id));
  rules_expect(cmd, DNB_CS_OK, DNB_CR_NONE, "DELETE of the live rule, word restored");
  repeat (2000) @(posedge clk);
  rules_traffic_stop();

  // Error queue and interrupt
  cnt_errq.pop_all(64, popped);
  records = 0;
  foreach (cnt_errq.records[i]) $display("cmd_uncorrectable: record %s",
                                         dnb_errq_host::describe(cnt_errq.records[i]));
  check(cnt_errq.seen(DNB_ES_RULE_TABLE, int'(target.rule_id), DNB_EK_UNCORRECTABLE) > 0,
        $sformatf("no uncorrectable RULE_TABLE record of rule %0d", target.rule_id));
  check(cnt_errq.seen(DNB_ES_RULE_TABLE, int'(spare.rule_id), DNB_EK_UNCORRECTABLE) > 0,
        $sformatf("no uncorrectable RULE_TABLE record of rule %0d", spare.rule_id));
  foreach (cnt_errq.records[i])
    if (dnb_errq_host::source(cnt_errq.records[i]) != DNB_ES_RULE_TABLE) records++;
  check(records == 0, $sformatf("%0d error queue records of another source", records));
  apb.read_ok(DNB_REG_INT_STATUS, status);
  check(status[DNB_INT_ERR_UNCORRECTABLE], $sformatf(
        "INT_STATUS 0x%08h without ERR_UNCORRECTABLE after the uncorrectable words", status));
  sb.settle();
  rules_report("cmd_uncorrectable");
endtask

// =============================================================================
// hard_fault_cmd
// =============================================================================
// One priority bit of a row is held stuck at the value that it was not
// written with, so that neither the correction nor the poisoning clears the
// parity error. The row must be logged as corrected, poisoned and a hard
// fault. An INSERT posted then needs a COMMIT while only the hard fault is
// in error, so it must complete with UNCORRECTABLE and halt the rings with
// CHANNEL and RESP zero, its ring index and its record address. Once the bit
// is free and the host has written the row again, RESTART lets the same
// INSERT complete with OK, and every result matches the model.

// Up to two rows, each with one priority bit held stuck
bit       hard_stuck_on[2] = '{1'b0, 1'b0};
int       hard_stuck_position[2];
int       hard_stuck_bit[2];
bit       hard_stuck_value[2];
event     hard_snap_event;
bit [2:0] hard_row_state[DNB_ENTRIES];
bit [9:0] hard_row_rule[DNB_ENTRIES];
bit [15:0] hard_row_priority[DNB_ENTRIES];

for (genvar b = 0; b < DNB_BANKS; b++) begin : g_hard_stuck
  always @(negedge clk) begin
    for (int k = 0; k < 2; k++)
      if (hard_stuck_on[k] && hard_stuck_position[k] / DNB_ROWS == b)
        dut.u_ta.g_bank[b].u_bank.ta_priority_q[hard_stuck_position[k]%DNB_ROWS][hard_stuck_bit[k]] =
            hard_stuck_value[k];
  end

  always @(hard_snap_event) begin
    for (int r = 0; r < DNB_ROWS; r++) begin
      hard_row_state[b*DNB_ROWS+r]    = dut.u_ta.g_bank[b].u_bank.ta_state_q[r];
      hard_row_rule[b*DNB_ROWS+r]     = dut.u_ta.g_bank[b].u_bank.ta_rule_id_q[r];
      hard_row_priority[b*DNB_ROWS+r] = dut.u_ta.g_bank[b].u_bank.ta_priority_q[r];
    end
  end
end

task automatic hard_snapshot();
  ->hard_snap_event;
  #0;
endtask

// A priority bit of a row held at the value that it does not hold now
task automatic hard_stick(int k, int position, int bit_index);
  hard_snapshot();
  hard_stuck_position[k] = position;
  hard_stuck_bit[k] = bit_index;
  hard_stuck_value[k] = ~hard_row_priority[position][bit_index];
  hard_stuck_on[k] = 1'b1;
endtask

task automatic test_hard_fault_cmd();
  dnb_stimulus stim;
  dnb_rule_t live[$];
  dnb_rule_t faulty;
  dnb_rule_t added;
  int positions[$];
  int cmd;
  int first;
  int popped;
  int kinds[4];
  int elsewhere;
  longint start;
  bit [39:0] addr;
  bit [31:0] data;
  bit [159:0] value;
  bit [159:0] mask;
  bit [31:0] meta;
  bit [31:0] status;

  cnt_env();
  stim = new();
  shuffle_rule_ids();
  rules_setup(16'h0055);
  cnt_errq.records.delete();
  apb.write_ok(DNB_REG_INT_STATUS, 32'h3ff);

  // Single-entry rules, each on a protocol of its own
  for (int i = 0; i < 6; i++) begin
    dnb_rule_t r;
    r = rule_any(DNB_PROF_IPV4, 10 * i + 5, take_rule_id(), 1'b0, 32'h0000_0400 | 32'(i));
    r.proto_value = 8'(60 + i);
    r.proto_mask = 8'h00;
    r.dst_addr = {96'h0, $urandom};
    r.dst_len = 16 + stim.pick(9);
    live.push_back(r);
  end
  foreach (live[i]) begin
    rules_command(DNB_CMD_INSERT, live[i], cmd);
    rules_expect(cmd, DNB_CS_OK, DNB_CR_NONE, "INSERT of a live rule");
  end
  rules_traffic_start(stim);
  repeat (1000) @(posedge clk);
  rules_traffic_stop();

  // The stuck bit, on the row of one rule
  faulty = live[stim.pick(live.size())];
  hard_snapshot();
  positions.delete();
  foreach (hard_row_state[p])
    if (hard_row_state[p] == DNB_ST_VALID && hard_row_rule[p] == faulty.rule_id)
      positions.push_back(p);
  check(positions.size() == 1, $sformatf("rule %0d holds %0d VALID rows, 1 expected",
                                         faulty.rule_id, positions.size()));
  if (positions.size() != 1) return;
  hard_stick(0, positions[0], stim.pick(DNB_PRI_W));
  $display("hard_fault_cmd: priority bit %0d of row %0d (rule %0d) stuck at %0b from edge %0d",
           hard_stuck_bit[0], hard_stuck_position[0], faulty.rule_id, hard_stuck_value[0], kif.cycle);

  // Corrected, poisoned and a hard fault, each logged at the row
  start = kif.cycle;
  do begin
    repeat (200) @(posedge clk);
    cnt_errq.pop_all(64, popped);
  end while (cnt_errq.seen(DNB_ES_ARRAY, hard_stuck_position[0], DNB_EK_HARD_FAULT) == 0 &&
             kif.cycle - start < 40000);
  foreach (kinds[k]) kinds[k] = cnt_errq.seen(DNB_ES_ARRAY, hard_stuck_position[0], k);
  elsewhere = cnt_errq.records.size() - kinds[0] - kinds[1] - kinds[2] - kinds[3];
  $display("hard_fault_cmd: row %0d logged %0d corrected, %0d poisoned, %0d hard fault records by edge %0d, %0d other records",
           hard_stuck_position[0], kinds[DNB_EK_CORRECTED], kinds[DNB_EK_POISONED],
           kinds[DNB_EK_HARD_FAULT], kif.cycle, elsewhere);
  foreach (cnt_errq.records[i]) $display("hard_fault_cmd: record %s",
                                         dnb_errq_host::describe(cnt_errq.records[i]));
  check(kinds[DNB_EK_CORRECTED] == 1 && kinds[DNB_EK_POISONED] == 1 &&
        kinds[DNB_EK_HARD_FAULT] == 1 && kinds[DNB_EK_UNCORRECTABLE] == 0,
        "the stuck row logged once as corrected, once as poisoned and once as a hard fault");
  check(elsewhere == 0, $sformatf("%0d records of other rows or sources", elsewhere));

  // An INSERT that needs a COMMIT while only the hard fault is in error. The
  // model does not see hard faults, so it is told that the command ends in
  // UNCORRECTABLE by an uncorrectable rule table word of the new ID.
  added = rule_any(DNB_PROF_IPV4, 200, take_rule_id(), 1'b0, 32'h0000_0501);
  added.proto_value = 8'd90;
  added.proto_mask = 8'h00;
  added.src_lo = 16'd1;
  added.src_hi = 16'd6;
  dnb_model_rule_table_fault(int'(added.rule_id), 1);
  first = ring.record.size();
  ring.post(rule_record(DNB_CMD_INSERT, added), cmd);
  ring.collect(cmd + 1);
  dnb_model_rule_table_fault(int'(added.rule_id), 0);
  rules_expect(cmd, DNB_CS_UNCORRECTABLE, DNB_CR_NONE, "INSERT while a hard fault is in error");
  ring_wait_halted(1'b1, "UNCORRECTABLE of a hard fault");
  addr = ring.cmd_base + 40'(DNB_CMD_BYTES * ring.index[cmd]);
  ring_expect_error(1'b0, 2'b00, ring.index[cmd], addr, "UNCORRECTABLE of a hard fault");
  apb.read_ok(DNB_REG_INT_STATUS, data);
  check(data[DNB_INT_RING_ERROR], $sformatf("INT_STATUS 0x%08h without RING_ERROR", data));

  // The host frees the bit, writes the row again and restarts the rings
  hard_stuck_on[0] = 1'b0;
  ring.pause();
  writer.read_row(hard_stuck_position[0] / TB_ROWS, hard_stuck_position[0] % TB_ROWS, value, mask,
                  meta, status);
  check(meta[DNB_META_POISON], $sformatf("row %0d not poisoned (meta 0x%08h)", hard_stuck_position[0],
                                         meta));
  meta[DNB_META_PRIORITY+hard_stuck_bit[0]] = ~hard_stuck_value[0];
  meta[DNB_META_POISON] = 1'b0;
  writer.write_row(hard_stuck_position[0] / TB_ROWS, hard_stuck_position[0] % TB_ROWS, value, mask, meta);
  ring.resume();
  apb.write_ok(DNB_REG_INT_STATUS, 32'h3ff);
  apb.write_ok(DNB_REG_RING_CTRL, 32'h1 << DNB_RCTRL_RESTART);
  ring_status(data);
  check(!data[DNB_RSTAT_HALTED], "HALTED clear after RESTART");

  // The same INSERT, then traffic over every rule
  rules_traffic_start(stim);
  rules_command(DNB_CMD_INSERT, added, cmd);
  rules_expect(cmd, DNB_CS_OK, DNB_CR_NONE, "INSERT after the row was written again");
  repeat (3000) @(posedge clk);
  rules_traffic_stop();
  sb.settle();
  rules_report("hard_fault_cmd");
endtask

// =============================================================================
// hard_fault_lookup
// =============================================================================
// A priority bit held stuck in the row of an IPv4 winner and in the odd row
// of an IPv6 winner, with keys offered in every cycle. Every key that either
// rule wins must be flagged with its profile's fail-safe verdict, through
// the correction, the poisoning and the hard fault, each logged once per
// row. A direct write of a row whose bit is still stuck makes the block
// forget the hard fault, so the row must be repaired and poisoned again, and
// logged again where the repeat memory of the error queue lets the record
// through. Once the bits are free and the rows are written again, no result
// may be flagged.
function automatic bit hard_same(dnb_errq_record_t a, dnb_errq_record_t b);
  return dnb_errq_host::kind(a) == dnb_errq_host::kind(b) &&
         dnb_errq_host::location(a) == dnb_errq_host::location(b);
endfunction

// ARRAY records from index first on, against the memory of the last four
// ARRAY records before each. None may repeat one of them. Each kind of each
// row may be logged once, and may be missing only where an equal record was
// in that memory at some point.
function automatic void hard_repeat_check(int positions[2], int first, string what);
  dnb_errq_record_t array[$];
  int kinds[3] = '{DNB_EK_CORRECTED, DNB_EK_POISONED, DNB_EK_HARD_FAULT};
  foreach (cnt_errq.records[i])
    if (dnb_errq_host::source(cnt_errq.records[i]) == DNB_ES_ARRAY) array.push_back(cnt_errq.records[i]);
  for (int i = first; i < array.size(); i++)
    for (int j = (i >= 4 ? i - 4 : 0); j < i; j++)
      check(!hard_same(array[i], array[j]), $sformatf("%s: repeat logged, %s", what,
                                                      dnb_errq_host::describe(array[i])));
  for (int k = 0; k < 2; k++)
    foreach (kinds[n]) begin
      int logged;
      bit remembered;
      logged = 0;
      remembered = 1'b0;
      for (int i = first; i < array.size(); i++)
        if (dnb_errq_host::location(array[i]) == positions[k] &&
            dnb_errq_host::kind(array[i]) == kinds[n])
          logged++;
      for (int i = first; i <= array.size(); i++)
        for (int j = (i >= 4 ? i - 4 : 0); j < i; j++)
          if (dnb_errq_host::location(array[j]) == positions[k] &&
              dnb_errq_host::kind(array[j]) == kinds[n])
            remembered = 1'b1;
      $display("hard_fault_lookup: %s, row %0d kind %0d logged %0d times, %0sin the repeat memory",
               what, positions[k], kinds[n], logged, remembered ? "" : "never ");
      check(logged == 1 || (logged == 0 && remembered), $sformatf(
            "%s: row %0d kind %0d logged %0d times", what, positions[k], kinds[n], logged));
    end
endfunction

task automatic hard_lookup_records(int positions[2], string what);
  longint start;
  int popped;
  int kinds[4];
  start = kif.cycle;
  do begin
    repeat (100) @(posedge clk);
    cnt_errq.pop_all(64, popped);
  end while ((cnt_errq.seen(DNB_ES_ARRAY, positions[0], DNB_EK_HARD_FAULT) == 0 ||
              cnt_errq.seen(DNB_ES_ARRAY, positions[1], DNB_EK_HARD_FAULT) == 0) &&
             kif.cycle - start < 40000);
  for (int k = 0; k < 2; k++) begin
    foreach (kinds[n]) kinds[n] = cnt_errq.seen(DNB_ES_ARRAY, positions[k], n);
    $display("hard_fault_lookup: %s, row %0d logged %0d corrected, %0d poisoned, %0d hard fault records by edge %0d",
             what, positions[k], kinds[DNB_EK_CORRECTED], kinds[DNB_EK_POISONED],
             kinds[DNB_EK_HARD_FAULT], kif.cycle);
    check(kinds[DNB_EK_CORRECTED] == 1 && kinds[DNB_EK_POISONED] == 1 &&
          kinds[DNB_EK_HARD_FAULT] == 1 && kinds[DNB_EK_UNCORRECTABLE] == 0,
          $sformatf("%s: row %0d logged %0d corrected, %0d poisoned and %0d hard fault records, one of each expected",
                    what, positions[k], kinds[DNB_EK_CORRECTED], kinds[DNB_EK_POISONED],
                    kinds[DNB_EK_HARD_FAULT]));
  end
endtask

// READ_ROW until the row is poisoned, while keys of the chosen rules run
task automatic hard_wait_poisoned(int position, dnb_stimulus stim, dnb_rule_t chosen[$],
                                  dnb_rule_t all[$], string what);
  bit [159:0] value;
  bit [159:0] mask;
  bit [31:0] meta;
  bit [31:0] status;
  dnb_packet_t packets[$];
  longint start;
  start = kif.cycle;
  do begin
    release_keys(stim, chosen, all, 10, 30, packets);
    send(packets, 100, 64, 1);
    writer.read_row(position / TB_ROWS, position % TB_ROWS, value, mask, meta, status);
  end while (!meta[DNB_META_POISON] && kif.cycle - start < 20000);
  $display("hard_fault_lookup: %s, row %0d meta 0x%08h ENTRY_STATUS 0x%08h on edge %0d", what,
           position, meta, status, kif.cycle);
  check(meta[DNB_META_POISON] && status[DNB_ESTAT_PARITY_ERR],
        $sformatf("%s: row %0d not poisoned with its parity error after %0d cycles", what,
                  position, kif.cycle - start));
endtask

task automatic test_hard_fault_lookup();
  dnb_stimulus stim;
  dnb_rule_t rules[3][$];
  dnb_rule_t all[$];
  dnb_rule_t chosen[$];
  dnb_packet_t packets[$];
  dnb_entry_t entries[2];
  int winners[2];
  int positions[2];
  int banks[2];
  int flagged_before;
  int other;
  int first;
  longint start;
  bit [159:0] value;
  bit [159:0] mask;
  bit [31:0] meta;
  bit [31:0] status;

  cnt_env();
  stim = new();
  shuffle_rule_ids();
  set_bank_bind(RELEASE_BINDING);
  set_profile_en(3'b111);
  random_result_words();
  release_rules(stim, rules);
  for (int p = 0; p < 3; p++) all = {all, rules[p]};
  cnt_errq.records.delete();
  apb.write_ok(DNB_REG_INT_STATUS, 32'h3ff);

  // The IPv4 row and the odd row of the IPv6 pair
  for (int k = 0; k < 2; k++) begin
    int profile;
    profile = k == 0 ? DNB_PROF_IPV4 : DNB_PROF_IPV6;
    winners[k] = winning_rule(stim, rules[profile]);
    entries[k] = only_entry(rules[profile][winners[k]]);
    positions[k] = release_position(profile, banks_of(profile), winners[k]);
    if (k == 1) positions[k] += TB_ROWS;
    chosen.push_back(rules[profile][winners[k]]);
  end

  // Bits stuck and the rules marked in the model, with no key in flight
  for (int k = 0; k < 2; k++) begin
    hard_stick(k, positions[k], stim.pick(DNB_PRI_W));
    dnb_model_rule_fault(chosen[k].handle, FAULT_ROW);
    $display("hard_fault_lookup: priority bit %0d of row %0d (rule %0d) stuck at %0b from edge %0d",
             hard_stuck_bit[k], positions[k], chosen[k].rule_id, hard_stuck_value[k], kif.cycle);
  end
  flagged_before = sb.flagged;
  start = kif.cycle;
  while (kif.cycle - start < 3000) begin
    release_keys(stim, chosen, all, 30, 100, packets);
    send(packets, 100, 64, 1);
  end
  hard_lookup_records(positions, "stuck bits");
  $display("hard_fault_lookup: %0d flagged results while the bits were stuck",
           sb.flagged - flagged_before);
  check(sb.flagged > flagged_before, "no flagged result of the stuck rows");
  upset_int_check(DNB_INT_ROW_ERROR, 1'b1, "ROW_ERROR after flagged hard faults");

  // Written again with the bits still stuck: repaired and poisoned again
  first = 0;
  foreach (cnt_errq.records[i])
    if (dnb_errq_host::source(cnt_errq.records[i]) == DNB_ES_ARRAY) first++;
  for (int k = 0; k < 2; k++) begin
    bit [31:0] row_meta;
    row_meta = dnb_entry_writer::meta_word(entries[k].prio, entries[k].rule_id,
                                           entries[k].version, 1'b0, 2'd2);
    if (k == 0)
      writer.write_row(positions[k] / TB_ROWS, positions[k] % TB_ROWS, entries[k].value[159:0],
                       entries[k].mask[159:0], row_meta);
    else
      writer.write_row(positions[k] / TB_ROWS, positions[k] % TB_ROWS, entries[k].value[319:160],
                       entries[k].mask[319:160], row_meta);
  end
  for (int k = 0; k < 2; k++)
    hard_wait_poisoned(positions[k], stim, chosen, all, "written again with the bits stuck");
  start = kif.cycle;
  while (kif.cycle - start < 3000) begin
    release_keys(stim, chosen, all, 30, 100, packets);
    send(packets, 100, 64, 1);
  end
  begin
    int popped;
    cnt_errq.pop_all(64, popped);
  end
  hard_repeat_check(positions, first, "written again with the bits stuck");

  // Bits freed and rows written again
  for (int k = 0; k < 2; k++) hard_stuck_on[k] = 1'b0;
  writer.write_entry(entries[0], positions[0] / TB_ROWS, positions[0] % TB_ROWS);
  writer.write_entry(entries[1], (positions[1] - TB_ROWS) / TB_ROWS, positions[1] % TB_ROWS);
  for (int k = 0; k < 2; k++) dnb_model_rule_fault(chosen[k].handle, FAULT_NONE);
  for (int k = 0; k < 2; k++) begin
    writer.read_row(positions[k] / TB_ROWS, positions[k] % TB_ROWS, value, mask, meta, status);
    check(status[DNB_ESTAT_PARITY_ERR] == 1'b0 && !meta[DNB_META_POISON] &&
          meta[DNB_META_PRIORITY+:16] == entries[k].prio,
          $sformatf("row %0d after the bits were freed: meta 0x%08h, ENTRY_STATUS 0x%08h",
                    positions[k], meta, status));
  end
  release_keys(stim, chosen, all, 40, 400, packets);
  flagged_before = sb.flagged;
  send(packets, 100, 64, 1);
  check(sb.flagged == flagged_before, "no flagged result once the rows are written again");

  // Records of other rows or sources
  other = 0;
  foreach (cnt_errq.records[i])
    if (dnb_errq_host::source(cnt_errq.records[i]) != DNB_ES_ARRAY ||
        !(dnb_errq_host::location(cnt_errq.records[i]) inside {positions[0], positions[1]}))
      other++;
  check(other == 0, $sformatf("%0d records of other rows or sources", other));
endtask

// =============================================================================
// reencode_counters
// =============================================================================
// Counts across a REENCODE, with keys offered in every cycle. Rule C is
// coded on source layer 0 and listed with the new tables, which widen its
// range, and rule D, coded on destination layer 1, keeps its range and is
// not listed. Both must keep their counts through the command and go on
// counting, C also on the ports that the new range adds. Reads are checked
// against a ledger built from the model's answer for each key under the
// first table of its window that gives its result.
task automatic test_reencode_counters();
  dnb_stimulus stim;
  rve_tables_t t;
  dnb_rule_t coded;
  dnb_rule_t kept;
  dnb_rule_t others[$];
  dnb_rule_t updated;
  dnb_packet_t hits[$];
  dnb_packet_t rest[$];
  dnb_cpl_t c;
  int cmd;
  int reencode;
  int unmatched;
  int cycles;
  int in_window;
  int widened;

  cnt_env();
  stim = new();
  shuffle_rule_ids();
  cycles = plusarg_int("TRAFFIC", 1500);
  rve_setup(stim, 16'hfa55);
  rules_traffic_stop();
  update_templates.delete();
  update_keys.delete();
  update_accept.delete();
  update_results.delete();
  update_events.delete();

  // C on source layer 0 slot 1, D on destination layer 1 slot 3, and rules
  // of other protocols
  coded = rve_rule(DNB_PROF_IPV4, 5, take_rule_id(), 6);
  rve_code_rule_field(coded, rve_active, 0, 1);
  kept = rve_rule(DNB_PROF_IPV4, 7, take_rule_id(), 17);
  rve_code_rule_field(kept, rve_active, 3, 3);
  for (int k = 0; k < 4; k++) begin
    dnb_rule_t r;
    r = rve_rule(k == 3 ? DNB_PROF_EGRESS : DNB_PROF_IPV4, 20 + k, take_rule_id(), 40 + k);
    r.src_lo = 16'(1000 * k);
    r.src_hi = 16'(1000 * k + 999);
    others.push_back(r);
  end
  rules_command(DNB_CMD_INSERT, coded, cmd);
  rules_expect(cmd, DNB_CS_OK, DNB_CR_NONE, "coded rule C");
  rules_command(DNB_CMD_INSERT, kept, cmd);
  rules_expect(cmd, DNB_CS_OK, DNB_CR_NONE, "coded rule D");
  foreach (others[i]) begin
    rules_command(DNB_CMD_INSERT, others[i], cmd);
    rules_expect(cmd, DNB_CS_OK, DNB_CR_NONE, "rule of another protocol");
  end

  // Keys of C, of D, of the ports that C's new range adds, and of the rest
  for (int n = 0; n < 16; n++) begin
    dnb_packet_t p;
    if (cnt_key_for(stim, coded, p)) begin
      hits.push_back(p);
      p.src_port = 16'(4096 + stim.pick(905));
      hits.push_back(p);
    end
    if (cnt_key_for(stim, kept, p)) hits.push_back(p);
  end
  check(hits.size() >= 16, $sformatf("%0d keys found that C and D win", hits.size()));
  stim.mixed_keys(others, hits.size(), 3'b101, rest);
  foreach (hits[i]) update_templates.push_back(hits[i]);
  foreach (rest[i]) update_templates.push_back(rest[i]);

  update_watching = 1'b1;
  fork
    update_watch();
  join_none
  update_read(int'(coded.rule_id), 1'b0, 1'b1, "C before traffic");
  update_read(int'(kept.rule_id), 1'b0, 1'b1, "D before traffic");

  // The REENCODE under traffic, C's slot widened to [1024, 5000]
  update_stream_start();
  repeat (cycles) @(posedge clk);
  update_read(int'(coded.rule_id), 1'b0, 1'b0, "C before the REENCODE");
  update_read(int'(kept.rule_id), 1'b0, 1'b0, "D before the REENCODE");
  t = rve_active;
  t.hi[0][1] = 5000;
  updated = coded;
  rve_code_rule_field(updated, t, 0, 1);
  reencode = ring.record.size();
  rve_accepted(t, '{rve_entry_of(updated)}, "C listed with its widened range", c);
  rve_known('{updated});
  update_read(int'(coded.rule_id), 1'b0, 1'b0, "C right after the REENCODE");
  update_read(int'(kept.rule_id), 1'b0, 1'b0, "D right after the REENCODE");
  repeat (cycles) @(posedge clk);
  update_read(int'(coded.rule_id), 1'b1, 1'b0, "read-and-clear of C after the REENCODE");
  repeat (cycles / 2) @(posedge clk);
  update_stream_stop();
  update_read(int'(coded.rule_id), 1'b0, 1'b1, "C at the end");
  update_read(int'(kept.rule_id), 1'b0, 1'b1, "D at the end");
  repeat (4) @(posedge clk);
  update_watching = 1'b0;
  repeat (2) @(posedge clk);

  // Judge every result, then the reads
  sb.settle();
  check(sb.held_count() == 0, $sformatf("%0d results not yet judged", sb.held_count()));
  unmatched = update_build_ledger();
  check(unmatched == 0, $sformatf("%0d keys whose result no table of their window gives", unmatched));
  update_check_events();

  // C and D counted on both sides of the REENCODE, C on its new ports too
  in_window = cnt_ledger.count_by(int'(coded.rule_id), sb.cpl_aw_at[reencode]) -
              cnt_ledger.count_by(int'(coded.rule_id), sb.fetch_at[reencode] - 1);
  widened = 0;
  foreach (update_keys[n])
    if (update_keys[n].src_port > 16'd4095 && update_keys[n].src_port <= 16'd5000 &&
        update_accept[n] > sb.cpl_aw_at[reencode] && update_results[n].hit &&
        update_results[n].rule_id == coded.rule_id)
      widened++;
  $display("reencode_counters: %0d keys, C counted %0d (%0d before the REENCODE, %0d inside its window), D counted %0d (%0d before), %0d results of C on the added ports",
           update_keys.size(), cnt_ledger.steps[coded.rule_id].size(),
           cnt_ledger.count_by(int'(coded.rule_id), sb.fetch_at[reencode] - 1), in_window,
           cnt_ledger.steps[kept.rule_id].size(),
           cnt_ledger.count_by(int'(kept.rule_id), sb.fetch_at[reencode] - 1), widened);
  check(cnt_ledger.count_by(int'(coded.rule_id), sb.fetch_at[reencode] - 1) > 0 &&
        cnt_ledger.count_by(int'(kept.rule_id), sb.fetch_at[reencode] - 1) > 0,
        "C and D counted before the REENCODE");
  check(cnt_ledger.steps[coded.rule_id].size() >
        cnt_ledger.count_by(int'(coded.rule_id), sb.cpl_aw_at[reencode]) &&
        cnt_ledger.steps[kept.rule_id].size() >
        cnt_ledger.count_by(int'(kept.rule_id), sb.cpl_aw_at[reencode]),
        "C and D counted after the REENCODE");
  check(widened > 0, "no result of C on the ports that its new range adds");
  rules_report("reencode_counters");
endtask

// =============================================================================
// noslot_counters
// =============================================================================
// An INSERT refused with NO_SLOT must leave the counts of its rule ID. Rule
// W, on a protocol of its own, is inserted, counted under traffic and
// deleted. Random rules that fill one bank are then inserted in reverse
// precedence order, drawn again until the placement model alone refuses one
// of them with NO_SLOT, and that rule goes in under W's ID. The deleted W's
// totals must read the same after the refusal, and a read with CLEAR then
// takes them.
task automatic test_noslot_counters();
  dnb_stimulus stim;
  dnb_rule_t rules[$];
  dnb_rule_t target;
  dnb_rule_t counted;
  dnb_packet_t hits[$];
  int size;
  int found;
  int attempts;
  int free_then;
  int moves;
  int cmd;
  int id;
  int unmatched;
  int cycles;

  cnt_env();
  stim = new();
  shuffle_rule_ids();
  cycles = plusarg_int("TRAFFIC", 1500);
  rules_setup(16'h0001);
  size = rules_profile_size(DNB_PROF_IPV4);
  update_templates.delete();
  update_keys.delete();
  update_accept.delete();
  update_results.delete();
  update_events.delete();

  // A fill that the placement model refuses before the profile is full
  found = -1;
  attempts = 0;
  while (found <= 0 && attempts < 40) begin
    int left;
    rules.delete();
    left = size;
    while (left > 0) begin
      dnb_rule_t r;
      r = rules_random_rule(stim, DNB_PROF_IPV4, take_rule_id(), stim.pick(3), 1'b0);
      if (rule_expansion(r) > left || rule_expansion(r) > 30) continue;
      rules.push_back(r);
      left -= rule_expansion(r);
    end
    sort_rules(rules);
    rules.reverse();
    found = place_model_play(rules, cfg_bank_bind, free_then, moves);
    attempts++;
  end
  $display("noslot_counters: the placement model refuses rule %0d of %0d with %0d of %0d positions free, after %0d draws",
           found, rules.size(), free_then, size, attempts);
  check(found > 0, $sformatf("nothing to check: no fill refused before the profile was full in %0d draws",
                             attempts));
  if (found <= 0) return;
  while (rules.size() > found + 1) void'(rules.pop_back());
  target = rules[found];
  id = int'(target.rule_id);
  counted = rule_any(DNB_PROF_IPV4, 5, id, 1'b0, 32'h0000_0d02);
  counted.proto_value = 8'd253;
  counted.proto_mask = 8'h00;
  rules_place_check();

  // W counted under traffic, then deleted
  rules_command(DNB_CMD_INSERT, counted, cmd);
  rules_expect(cmd, DNB_CS_OK, DNB_CR_NONE, "INSERT of W");
  for (int n = 0; n < 16; n++) begin
    dnb_packet_t p;
    if (cnt_key_for(stim, counted, p)) hits.push_back(p);
  end
  check(hits.size() >= 8, $sformatf("%0d keys found that W wins", hits.size()));
  foreach (hits[i]) begin
    dnb_packet_t p;
    update_templates.push_back(hits[i]);
    p = stim.random_packet(DNB_PROF_IPV4);
    update_templates.push_back(p);
  end
  update_watching = 1'b1;
  fork
    update_watch();
  join_none
  update_stream_start();
  repeat (cycles) @(posedge clk);
  update_read(id, 1'b0, 1'b0, "W under traffic");
  rules_command(DNB_CMD_DELETE, counted, cmd);
  rules_known.delete(id);
  rules_expect(cmd, DNB_CS_OK, DNB_CR_NONE, "DELETE of W under traffic");
  update_stream_stop();
  update_read(id, 1'b0, 1'b1, "W after its DELETE");

  // The fill, then the refused rule under W's ID
  for (int i = 0; i < found; i++) begin
    rules_command(DNB_CMD_INSERT, rules[i], cmd);
    rules_expect(cmd, DNB_CS_OK, DNB_CR_NONE, $sformatf("INSERT %0d of the fill", i));
  end
  rules_command(DNB_CMD_INSERT, target, cmd);
  rules_known.delete(id);
  rules_expect(cmd, DNB_CS_NO_SLOT, DNB_CR_NONE, "INSERT under W's ID that cannot be placed");
  update_read(id, 1'b0, 1'b1, "deleted W after the NO_SLOT INSERT of its ID");
  update_read(id, 1'b1, 1'b1, "read-and-clear of the deleted W");
  update_read(id, 1'b0, 1'b1, "deleted W after its read-and-clear");
  repeat (4) @(posedge clk);
  update_watching = 1'b0;
  repeat (2) @(posedge clk);

  // Judge every result, then the reads
  sb.settle();
  check(sb.held_count() == 0, $sformatf("%0d results not yet judged", sb.held_count()));
  unmatched = update_build_ledger();
  check(unmatched == 0, $sformatf("%0d keys whose result no table of their window gives", unmatched));
  update_check_events();
  $display("noslot_counters: %0d keys, W counted %0d times, NO_SLOT completion with MOVES %0d",
           update_keys.size(), cnt_ledger.steps[id].size(), ring.result[cmd].moves);
  check(cnt_ledger.steps[id].size() > 0, "no counted result of W");
  rules_report("noslot_counters");
endtask
