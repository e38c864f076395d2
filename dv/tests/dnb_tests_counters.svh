// =============================================================================
// dnb_tests_counters.svh : hit counter tests
// =============================================================================

// =============================================================================
// Shared steps
// =============================================================================
// 2 ms at 64 MHz
localparam int SCRUB_LIMIT_CYCLES = 128000;

// Longest counter scrub pass of the interface specification
localparam int COUNTER_SCRUB_PASS = 65536;

// Counter word of 88 data and 8 check bits
localparam int CNT_WORD_BITS = 96;

dnb_count_ledger cnt_ledger;
dnb_counter_host cnt_host;
dnb_errq_host    cnt_errq;
dnb_count_driver cnt_drv;
int unsigned     cnt_reads_checked = 0;

function automatic void cnt_env();
  if (cnt_ledger != null) return;
  cnt_ledger = new();
  cnt_host   = new(apb, kif);
  cnt_errq   = new(apb, kif);
  cnt_drv    = new(kif, sb, cnt_ledger);
endfunction

// Counts of one ID after traffic has drained, which must equal the ledger
task automatic cnt_expect_exact(int id, bit clear, string what);
  longint packets;
  longint bytes;
  bit [31:0] status;
  longint start_edge;
  longint end_edge;
  cnt_host.read(id, clear, packets, bytes, status, start_edge, end_edge);
  cnt_reads_checked++;
  check(packets == cnt_ledger.packets_left(id) && bytes == cnt_ledger.bytes_left(id),
        $sformatf("%s: rule %0d counts %0d packets %0d bytes, the model's %0d and %0d", what, id,
                  packets, bytes, cnt_ledger.packets_left(id), cnt_ledger.bytes_left(id)));
  check(status == 32'h0, $sformatf("%s: rule %0d CNT_STATUS 0x%08h", what, id, status));
  if (clear) cnt_ledger.taken[id] = cnt_ledger.steps[id].size();
  cnt_ledger.seen[id] = cnt_ledger.steps[id].size();
endtask

// Counts of one ID under traffic, checked as a prefix of its results
task automatic cnt_expect_prefix(int id, bit clear, output longint packets, output longint bytes,
                                 input string what);
  bit [31:0] status;
  longint start_edge;
  longint end_edge;
  string problem;
  cnt_host.read(id, clear, packets, bytes, status, start_edge, end_edge);
  cnt_reads_checked++;
  problem = cnt_ledger.check_read(id, packets, bytes, clear, start_edge, end_edge);
  check(problem == "", {what, ": ", problem});
  check(status == 32'h0, $sformatf("%s: rule %0d CNT_STATUS 0x%08h", what, id, status));
endtask

// Traffic drained and the counter pipeline given time to finish
task automatic cnt_settle();
  drain();
  repeat (64) @(posedge clk);
endtask

// A key that the model says the rule wins
function automatic bit cnt_key_for(dnb_stimulus stim, dnb_rule_t r, output dnb_packet_t p);
  for (int attempt = 0; attempt < 300; attempt++) begin
    int profile;
    int hit;
    int rule_id;
    int action;
    int error;
    p = stim.packet_from_rule(r, 1'b0);
    void'(dnb_model_lookup(int'(p.ip_version), int'(p.direction), p.src_addr, p.dst_addr,
                           int'(p.src_port), int'(p.dst_port), int'(p.protocol),
                           int'(p.tcp_flags), int'(p.frag_flags), int'(p.ingress_port),
                           int'(p.egress_port), int'(p.vlan_id), int'(p.vlan_pri), profile, hit,
                           rule_id, action, error));
    if (hit != 0 && rule_id == int'(r.rule_id) && error == 0) return 1'b1;
  end
  return 1'b0;
endfunction

// Single-entry rules, each narrowed to its own destination prefix of 16 to
// 32 bits so that every rule wins keys of its own
function automatic void cnt_rules(dnb_stimulus stim, int count, ref dnb_rule_t rules[$]);
  single_entry_rules(stim, DNB_PROF_IPV4, count, rules);
  foreach (rules[i]) begin
    rules[i].dst_addr = {96'h0, $urandom};
    rules[i].dst_len  = 16 + stim.pick(17);
  end
endfunction

// A rule other than the one excluded, with a key that the model says it wins
function automatic int cnt_hit_rule(dnb_stimulus stim, dnb_rule_t rules[$], int exclude_id,
                                    output dnb_packet_t p);
  int order[$];
  for (int i = 0; i < rules.size(); i++) order.push_back(i);
  order.shuffle();
  foreach (order[n])
    if (int'(rules[order[n]].rule_id) != exclude_id && cnt_key_for(stim, rules[order[n]], p))
      return order[n];
  return -1;
endfunction

// Model winners of sample keys, by handle: keys drawn from every rule and
// random IPv4 keys. Returns the number of sample keys that hit.
function automatic int cnt_tally(dnb_stimulus stim, dnb_rule_t rules[$], int keys,
                                 ref int wins[int]);
  int sampled;
  wins.delete();
  sampled = 0;
  for (int n = 0; n < keys; n++) begin
    dnb_packet_t p;
    int handle;
    int profile;
    int hit;
    int rule_id;
    int action;
    int error;
    p = n % 2 == 0 ? stim.packet_from_rule(rules[stim.pick(rules.size())], 1'b0) :
                     stim.random_packet(DNB_PROF_IPV4);
    handle = dnb_model_lookup(int'(p.ip_version), int'(p.direction), p.src_addr, p.dst_addr,
                              int'(p.src_port), int'(p.dst_port), int'(p.protocol),
                              int'(p.tcp_flags), int'(p.frag_flags), int'(p.ingress_port),
                              int'(p.egress_port), int'(p.vlan_id), int'(p.vlan_pri), profile,
                              hit, rule_id, action, error);
    if (hit == 0) continue;
    sampled++;
    if (!wins.exists(handle)) wins[handle] = 0;
    wins[handle]++;
  end
  return sampled;
endfunction

// Rules that contain every sample key are taken out of the set, because
// they would win every key that no rule before them takes. Each rule is put
// alone into the model while it is judged.
function automatic int cnt_drop_sweepers(dnb_stimulus stim, ref dnb_rule_t rules[$]);
  dnb_rule_t single[$];
  int wins[int];
  int dropped;
  dropped = 0;
  dnb_model_config(int'(cfg_profile_en | 3'b001), int'(cfg_bank_bind), int'(cfg_failsafe));
  for (int i = rules.size() - 1; i >= 0; i--) begin
    single.delete();
    single.push_back(rules[i]);
    single[0].handle = model_add_rule(single[0]);
    if (cnt_tally(stim, rules, 16 * rules.size(), wins) == 16 * rules.size()) begin
      rules.delete(i);
      dropped++;
    end
    dnb_model_rule_remove(single[0].handle);
  end
  dnb_model_config(int'(cfg_profile_en), int'(cfg_bank_bind), int'(cfg_failsafe));
  return dropped;
endfunction

task automatic cnt_pause(bit pause);
  bit [31:0] status;
  int polls;
  apb.write_ok(DNB_REG_CTRL, {31'h0, pause});
  if (!pause) return;
  polls = 0;
  do begin
    apb.read_ok(DNB_REG_STATUS, status);
    polls++;
  end while (!status[DNB_STATUS_PAUSED] && polls < 200);
  check(status[DNB_STATUS_PAUSED], "STATUS.PAUSED after CTRL.PAUSE is set again");
endtask

// Window registers: access types, strobes and unmapped offsets. A CNT_CMD
// without all four strobes is refused in its second access cycle, reads and
// clears nothing, and leaves the read registers as they were.
task automatic cnt_registers(int id);
  longint start;
  longint packets;
  longint bytes;
  bit [31:0] status;
  longint start_edge;
  longint end_edge;
  bit [31:0] kept[4];
  bit [3:0] refused_strobes[4] = '{4'h0, 4'h1, 4'h7, 4'he};
  reg_expect_read(DNB_REG_CNT_CMD, 32'h0, 1'b0, "CNT_CMD read");
  reg_expect_write(DNB_REG_CNT_PKT_LO, 32'h1, 4'hf, 1'b1, "CNT_PKT_LO write");
  reg_expect_write(DNB_REG_CNT_STATUS, 32'h3, 4'hf, 1'b1, "CNT_STATUS write");
  reg_expect_read(12'h318, 32'h0, 1'b1, "unmapped 0x318 read");
  reg_expect_write(12'h318, 32'hffff_ffff, 4'hf, 1'b1, "unmapped 0x318 write");
  reg_expect_read(12'h37C, 32'h0, 1'b1, "unmapped 0x37C read");

  cnt_host.read(id, 1'b0, packets, bytes, status, start_edge, end_edge);
  apb.read_ok(DNB_REG_CNT_PKT_LO, kept[0]);
  apb.read_ok(DNB_REG_CNT_PKT_HI, kept[1]);
  apb.read_ok(DNB_REG_CNT_BYTE_LO, kept[2]);
  apb.read_ok(DNB_REG_CNT_BYTE_HI, kept[3]);
  foreach (refused_strobes[n]) begin
    start = kif.cycle;
    reg_expect_write(DNB_REG_CNT_CMD, dnb_counter_host::cmd_word(id, 1'b1), refused_strobes[n],
                     1'b1, $sformatf("CNT_CMD with strobes %04b", refused_strobes[n]));
    check(kif.cycle - start == 3, $sformatf(
          "CNT_CMD with strobes %04b completed %0d edges after its setup, 3 expected",
          refused_strobes[n], kif.cycle - start));
  end
  reg_expect_read(DNB_REG_CNT_PKT_LO, kept[0], 1'b0, "CNT_PKT_LO kept after refused CNT_CMDs");
  reg_expect_read(DNB_REG_CNT_PKT_HI, kept[1], 1'b0, "CNT_PKT_HI kept after refused CNT_CMDs");
  reg_expect_read(DNB_REG_CNT_BYTE_LO, kept[2], 1'b0, "CNT_BYTE_LO kept after refused CNT_CMDs");
  reg_expect_read(DNB_REG_CNT_BYTE_HI, kept[3], 1'b0, "CNT_BYTE_HI kept after refused CNT_CMDs");
  reg_expect_read(DNB_REG_CNT_STATUS, status, 1'b0, "CNT_STATUS kept after refused CNT_CMDs");
endtask

// =============================================================================
// counters_random
// =============================================================================
// Random IPv4 rules on all banks, a key offered in every cycle, runs of one
// key back to back, and lengths 0 and 65535. Rules that contain every key
// are kept out of the set, every rule that the model finds a winning key for
// is sent such keys, and one of them has a double-bit error in its action
// word. The counts of every rule ID are then read and must equal the ledger
// built from the model's answers.
task automatic test_counters_random();
  dnb_stimulus stim;
  dnb_rule_t rules[$];
  dnb_packet_t packets[$];
  dnb_packet_t won[int][$];
  int winners[$];
  int wins[int];
  dnb_rule_t flagged_rule;
  int flagged_index;
  int written;
  int dropped;
  int sampled;
  int most;
  int keys;
  int sent;
  int runs;
  int longest_run;
  int uncounted;
  bit [10:0] flagged_addr;
  bit [38:0] flagged_word;

  cnt_env();
  stim = new();
  keys = plusarg_int("KEYS", 12000);
  shuffle_rule_ids();
  reg_expect_read(DNB_REG_CNT_PKT_LO, 32'h0, 1'b0, "CNT_PKT_LO after reset");
  reg_expect_read(DNB_REG_CNT_PKT_HI, 32'h0, 1'b0, "CNT_PKT_HI after reset");
  reg_expect_read(DNB_REG_CNT_BYTE_LO, 32'h0, 1'b0, "CNT_BYTE_LO after reset");
  reg_expect_read(DNB_REG_CNT_BYTE_HI, 32'h0, 1'b0, "CNT_BYTE_HI after reset");
  reg_expect_read(DNB_REG_CNT_STATUS, 32'h0, 1'b0, "CNT_STATUS after reset");

  // Swept counts start at zero
  for (int n = 0; n < 16; n++) cnt_expect_exact(stim.pick(1024), 1'b0, "after the sweep");

  random_result_words();
  set_bank_bind(16'h5555);
  random_rules(stim, DNB_PROF_IPV4, 50 + stim.pick(31), 260, 31, 12, rules);
  dropped = cnt_drop_sweepers(stim, rules);
  writer.place_rules(rules, banks_of(DNB_PROF_IPV4), written);
  set_profile_en(3'b001);
  $display("counters_random: %0d rules, %0d entries, %0d rules that contain every sample key left out",
           rules.size(), written, dropped);

  // Keys that each rule wins, by the model
  foreach (rules[i]) begin
    for (int n = 0; n < 4; n++) begin
      dnb_packet_t p;
      if (!cnt_key_for(stim, rules[i], p)) break;
      won[i].push_back(p);
    end
    if (won.exists(i) && won[i].size() > 0) winners.push_back(i);
  end
  sampled = cnt_tally(stim, rules, 2000, wins);
  most = 0;
  foreach (wins[h]) if (wins[h] > most) most = wins[h];
  $display("counters_random: %0d of %0d rules win keys, %0d of 2000 sample keys hit, at most %0d won by one rule",
           winners.size(), rules.size(), sampled, most);
  if (winners.size() < 2) begin
    check(0, $sformatf("nothing to check: %0d rules win keys, at least 2 needed", winners.size()));
    return;
  end

  // Flagged results are not counted: a double-bit error in the action word
  // of a rule that wins some keys, while the other winners take the rest
  flagged_index = winners[stim.pick(winners.size())];
  flagged_rule = rules[flagged_index];
  flagged_addr = {flagged_rule.version, flagged_rule.rule_id};
  flagged_word = dut.u_as.u_ram.mem[flagged_addr];
  dut.u_as.u_ram.mem[flagged_addr] = flagged_word ^ 39'h1 ^ (39'h1 << 20);
  dnb_model_action_fault(int'(flagged_addr), FAULT_DOUBLE);

  // Keys of every winner first, in random order
  packets.delete();
  foreach (winners[n]) begin
    dnb_packet_t own[$];
    own = won[winners[n]];
    foreach (own[k]) packets.push_back(own[k]);
  end
  packets.shuffle();
  foreach (packets[i]) packets[i].frame_len = dnb_count_driver::random_length();
  cnt_drv.drive_all(packets);
  sent = packets.size();

  // Traffic, opening with a run of one key
  runs = 0;
  longest_run = 0;
  while (sent < keys) begin
    packets.delete();
    if (runs == 0 || stim.chance(35)) begin
      dnb_packet_t p;
      dnb_packet_t choices[$];
      int length;
      choices = won[winners[stim.pick(winners.size())]];
      p = choices[stim.pick(choices.size())];
      length = 20 + stim.pick(stim.chance(20) ? 400 : 60);
      for (int n = 0; n < length; n++) begin
        p.frame_len = dnb_count_driver::random_length();
        packets.push_back(p);
      end
      runs++;
      if (length > longest_run) longest_run = length;
    end else begin
      stim.mixed_keys(rules, 100 + stim.pick(200), 3'b101, packets);
      foreach (packets[i]) packets[i].frame_len = dnb_count_driver::random_length();
    end
    cnt_drv.drive_all(packets);
    sent += packets.size();
  end
  cnt_settle();
  $display("counters_random: %0d keys, %0d counted, %0d flagged, %0d runs of one key, longest %0d",
           cnt_drv.accepted, cnt_ledger.counted, sb.flagged, runs, longest_run);
  check(runs > 0 && cnt_ledger.counted > 0, "counted hits and runs of one key");
  check(sb.flagged > 0, "flagged results of the rule with the uncorrectable action word");
  check(cnt_ledger.steps[flagged_rule.rule_id].size() == 0,
        "the rule with the uncorrectable action word is never counted by the model");

  // Every winner but the flagged one is counted
  uncounted = 0;
  foreach (winners[n]) begin
    int id;
    if (winners[n] == flagged_index) continue;
    id = int'(rules[winners[n]].rule_id);
    if (cnt_ledger.steps[id].size() == 0) uncounted++;
    check(cnt_ledger.steps[id].size() > 0,
          $sformatf("rule %0d wins keys by the model but none was counted", id));
  end
  $display("counters_random: %0d winning rules counted, %0d not counted, rule %0d flagged",
           winners.size() - 1 - uncounted, uncounted, flagged_rule.rule_id);

  // Every rule ID, then a read without CLEAR twice, then with CLEAR
  for (int id = 0; id < 1024; id++) cnt_expect_exact(id, 1'b0, "after traffic");
  cnt_registers(int'(rules[0].rule_id));
  cnt_expect_exact(int'(rules[0].rule_id), 1'b0, "after refused CNT_CMDs with CLEAR");
  foreach (rules[i]) begin
    if (i >= 8) break;
    cnt_expect_exact(int'(rules[i].rule_id), 1'b0, "second read without CLEAR");
    cnt_expect_exact(int'(rules[i].rule_id), 1'b1, "read with CLEAR");
    cnt_expect_exact(int'(rules[i].rule_id), 1'b0, "read after CLEAR");
  end

  // CNT_CMD while the engine is not paused
  cnt_pause(1'b0);
  cnt_expect_exact(int'(rules[rules.size()-1].rule_id), 1'b0, "read while not paused");
  cnt_pause(1'b1);
  $display("counters_random: %0d counter reads checked, longest CNT_CMD %0d cycles",
           cnt_reads_checked, cnt_host.longest_wait);
  check(cnt_host.longest_wait <= 32 + 2, $sformatf("CNT_CMD took %0d cycles, 32 allowed",
                                                   cnt_host.longest_wait));

  dut.u_as.u_ram.mem[flagged_addr] = flagged_word;
  dnb_model_action_fault(int'(flagged_addr), FAULT_NONE);
endtask

// =============================================================================
// counters_clear
// =============================================================================
// One rule is hit by a key in every accepted cycle while it is read, with
// and without CLEAR, at random moments. Every read must be a prefix of the
// rule's results, the reads with CLEAR must take disjoint parts, and their sum
// with the final count must equal the model's total.
task automatic test_counters_clear();
  dnb_stimulus stim;
  dnb_rule_t rules[$];
  dnb_packet_t templates[$];
  dnb_packet_t p;
  dnb_rule_t target;
  int written;
  int reads;
  int reads_done;
  int clears;
  longint sum_packets;
  longint sum_bytes;
  longint packets;
  longint bytes;
  int id;

  cnt_env();
  stim = new();
  reads = plusarg_int("READS", 150);
  shuffle_rule_ids();
  set_bank_bind(16'h0055);
  random_result_words();
  cnt_rules(stim, 24, rules);
  writer.place_rules(rules, 8'h0f, written);
  set_profile_en(3'b001);

  begin
    int index;
    index = cnt_hit_rule(stim, rules, -1, p);
    check(index >= 0, "a rule with a key that it wins");
    target = rules[index];
  end
  id = int'(target.rule_id);
  templates.push_back(p);
  $display("counters_clear: rule %0d hit in every accepted cycle", id);

  sum_packets = 0;
  sum_bytes = 0;
  clears = 0;
  reads_done = 0;
  cnt_drv.stop = 1'b0;
  fork
    cnt_drv.stream(templates, 0);
    begin
      longint started;
      started = kif.cycle;
      for (int n = 0; n < reads || kif.cycle - started <= COUNTER_SCRUB_PASS; n++) begin
        bit clear;
        repeat (stim.pick(stim.chance(30) ? 8 : 150)) @(posedge clk);
        clear = !stim.chance(25);
        cnt_expect_prefix(id, clear, packets, bytes, $sformatf("read %0d under traffic", n));
        reads_done++;
        if (clear) begin
          sum_packets += packets;
          sum_bytes += bytes;
          clears++;
        end
      end
      cnt_drv.stop = 1'b1;
    end
  join
  cnt_settle();

  // Final count, then nothing left
  cnt_expect_prefix(id, 1'b1, packets, bytes, "final read with CLEAR");
  sum_packets += packets;
  sum_bytes += bytes;
  check(sum_packets == longint'(cnt_ledger.steps[id].size()) &&
        sum_bytes == cnt_ledger.bytes_upto(id, cnt_ledger.steps[id].size()),
        $sformatf("sum of reads %0d packets %0d bytes, the model's total %0d and %0d",
                  sum_packets, sum_bytes, cnt_ledger.steps[id].size(),
                  cnt_ledger.bytes_upto(id, cnt_ledger.steps[id].size())));
  cnt_expect_exact(id, 1'b0, "after the final CLEAR");
  $display("counters_clear: %0d reads (%0d with CLEAR) over %0d hits, %0d packets and %0d bytes read",
           reads_done, clears, cnt_ledger.steps[id].size(), sum_packets, sum_bytes);
  check(clears > 0, "reads with CLEAR under traffic");
  check(cnt_ledger.steps[id].size() > 0, $sformatf("nothing to check: rule %0d was never hit", id));
  $display("counters_clear: longest CNT_CMD %0d cycles from setup to completion",
           cnt_host.longest_wait);
  check(cnt_host.longest_wait <= 32 + 2, $sformatf("CNT_CMD took %0d cycles, 32 allowed",
                                                   cnt_host.longest_wait));
endtask

// =============================================================================
// counters_upset
// =============================================================================
// Bits of one counter word inverted in the counter SRAM
task automatic cnt_word_flip(int id, int bit_a, int bit_b);
  bit [CNT_WORD_BITS-1:0] word;
  word = dut.u_hc.u_ram.mem[id];
  word[bit_a] = ~word[bit_a];
  if (bit_b >= 0) word[bit_b] = ~word[bit_b];
  dut.u_hc.u_ram.mem[id] = word;
endtask

// Records of one counter word, popped from the queue
function automatic int cnt_records(int id, int kind);
  return cnt_errq.seen(DNB_ES_COUNTER, id, kind);
endfunction

// Single-bit upsets are corrected and counting goes on, in a word that keys
// hit and in one that only the scrub reads. A double-bit upset is read as
// uncorrectable and recorded, and a read with CLEAR makes the word count
// again from zero. Then a reset in mid traffic, with a CNT_CMD and a key
// held through the sweep and served in the first cycle after it.
task automatic test_counters_upset();
  dnb_stimulus stim;
  dnb_rule_t rules[$];
  dnb_packet_t templates[$];
  dnb_packet_t p_single;
  dnb_packet_t p_double;
  int written;
  int single_id;
  int double_id;
  int idle_id;
  int popped;
  longint packets;
  longint bytes;
  bit [31:0] status;
  bit [31:0] int_status;
  longint start_edge;
  longint end_edge;
  longint start;
  longint accepted;
  int index;

  cnt_env();
  stim = new();
  shuffle_rule_ids();
  set_bank_bind(16'h0055);
  random_result_words();
  cnt_rules(stim, 24, rules);
  writer.place_rules(rules, 8'h0f, written);
  set_profile_en(3'b001);
  apb.write_ok(DNB_REG_INT_STATUS, 32'hffff_ffff);

  // Two rules that keys hit, and an ID that no rule uses
  index = cnt_hit_rule(stim, rules, -1, p_single);
  check(index >= 0, "a rule with a key that it wins");
  single_id = int'(rules[index].rule_id);
  index = cnt_hit_rule(stim, rules, single_id, p_double);
  check(index >= 0, "a second rule with a key that it wins");
  double_id = int'(rules[index].rule_id);
  idle_id = take_rule_id();
  templates.push_back(p_single);
  templates.push_back(p_double);
  stim.mixed_keys(rules, 200, 3'b001, templates);
  $display("counters_upset: single-bit upsets in rules %0d and %0d, double-bit in rule %0d",
           single_id, idle_id, double_id);

  cnt_drv.stop = 1'b0;
  cnt_drv.stream(templates, 3000);
  cnt_settle();
  cnt_expect_exact(single_id, 1'b0, "before the upsets");
  cnt_expect_exact(double_id, 1'b0, "before the upsets");
  check(cnt_ledger.steps[single_id].size() > 0 && cnt_ledger.steps[double_id].size() > 0,
        $sformatf("nothing to check: rules %0d and %0d counted %0d and %0d hits before the upsets",
                  single_id, double_id, cnt_ledger.steps[single_id].size(),
                  cnt_ledger.steps[double_id].size()));

  // Single-bit upsets, then traffic
  cnt_word_flip(single_id, stim.pick(CNT_WORD_BITS), -1);
  cnt_word_flip(idle_id, stim.pick(CNT_WORD_BITS), -1);
  cnt_drv.stream(templates, 3000);
  cnt_settle();
  cnt_expect_exact(single_id, 1'b0, "counting on after a single-bit upset");
  cnt_expect_exact(single_id, 1'b0, "second read after a single-bit upset");

  // The idle word is corrected by the scrub within its pass
  start = kif.cycle;
  do begin
    repeat (512) @(posedge clk);
    cnt_errq.pop_all(16, popped);
  end while (cnt_records(idle_id, DNB_EK_CORRECTED) == 0 &&
             kif.cycle - start < 2 * SCRUB_LIMIT_CYCLES);
  $display("counters_upset: idle word recorded %0d cycles after its upset", kif.cycle - start);
  check(kif.cycle - start <= SCRUB_LIMIT_CYCLES, $sformatf(
        "idle counter word recorded %0d cycles after its upset, limit %0d", kif.cycle - start,
        SCRUB_LIMIT_CYCLES));
  cnt_expect_exact(idle_id, 1'b0, "idle word after the scrub");
  check(cnt_records(single_id, DNB_EK_CORRECTED) > 0, "corrected counter record of the hit word");
  check(cnt_records(idle_id, DNB_EK_CORRECTED) > 0, "corrected counter record of the idle word");

  // Double-bit upset, then traffic that hits the word
  begin
    int bit_a;
    int bit_b;
    bit_a = stim.pick(CNT_WORD_BITS);
    do bit_b = stim.pick(CNT_WORD_BITS); while (bit_b == bit_a);
    cnt_word_flip(double_id, bit_a, bit_b);
  end
  cnt_drv.stream(templates, 2000);
  cnt_settle();
  cnt_host.read(double_id, 1'b0, packets, bytes, status, start_edge, end_edge);
  check(status[DNB_CNTSTAT_UNCORRECTABLE], $sformatf(
        "CNT_STATUS 0x%08h after a double-bit upset", status));
  cnt_errq.pop_all(32, popped);
  check(cnt_records(double_id, DNB_EK_UNCORRECTABLE) > 0, "uncorrectable counter record");
  apb.read_ok(DNB_REG_INT_STATUS, int_status);
  check(int_status[DNB_INT_ERR_UNCORRECTABLE], "INT_STATUS.ERR_UNCORRECTABLE after the double-bit upset");

  // A read with CLEAR rewrites the word, which then counts from zero
  cnt_host.read(double_id, 1'b1, packets, bytes, status, start_edge, end_edge);
  cnt_ledger.forget(double_id);
  cnt_host.read(double_id, 1'b0, packets, bytes, status, start_edge, end_edge);
  check(packets == 0 && bytes == 0 && status == 0, $sformatf(
        "after CLEAR of an uncorrectable word: %0d packets %0d bytes CNT_STATUS 0x%08h", packets,
        bytes, status));
  cnt_drv.stream(templates, 3000);
  cnt_settle();
  cnt_expect_exact(double_id, 1'b0, "counting again after CLEAR");
  cnt_expect_exact(single_id, 1'b0, "the other word after the double-bit upset");

  // Reset in mid traffic
  fork
    begin : counters_upset_traffic
      cnt_drv.stream(templates, 0);
    end
    begin
      repeat (300 + stim.pick(300)) @(posedge clk);
      #3;
      disable counters_upset_traffic;
    end
  join
  reset_quiet(4, "reset in mid traffic");
  cnt_ledger.reset();
  cnt_drv.stop = 1'b0;

  // CNT_CMD and a key during the sweep, both served when it ends
  watch_first_ready();
  fork
    sweep_key(stim, accepted);
  join_none
  @(posedge clk);
  cnt_host.read(single_id, 1'b0, packets, bytes, status, start_edge, end_edge);
  check(packets == 0 && bytes == 0 && status == 0, $sformatf(
        "CNT_CMD held through the sweep: %0d packets %0d bytes CNT_STATUS 0x%08h", packets, bytes,
        status));
  check(end_edge - start_edge > 1000, $sformatf("CNT_CMD during the sweep waited only %0d edges",
                                                end_edge - start_edge));
  wait (first_ready_edge > 0);
  check(end_edge >= first_ready_edge - 1, $sformatf(
        "CNT_CMD written during the sweep completed on edge %0d, key_ready first high on edge %0d",
        end_edge, first_ready_edge));
  wait (drv != null && drv.accepted > 0 && drv.first_accept >= 0);
  check(drv.first_accept == first_ready_edge, $sformatf(
        "key held through the sweep accepted on edge %0d, key_ready first high on edge %0d",
        drv.first_accept, first_ready_edge));
  drain();
  wait_init();

  // Counting from zero after the reset
  rules.delete();
  set_bank_bind(16'h0055);
  cnt_rules(stim, 24, rules);
  writer.place_rules(rules, 8'h0f, written);
  set_profile_en(3'b001);
  templates.delete();
  stim.mixed_keys(rules, 300, 3'b001, templates);
  cnt_drv.stream(templates, 2000);
  cnt_settle();
  foreach (rules[i]) cnt_expect_exact(int'(rules[i].rule_id), 1'b0, "after the reset");
endtask
