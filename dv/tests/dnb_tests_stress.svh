// =============================================================================
// dnb_tests_stress.svh : phase flip under traffic, upsets and bank order
// =============================================================================

// =============================================================================
// Shared steps
// =============================================================================
function automatic dnb_expect_t stress_answer(dnb_packet_t p);
  dnb_expect_t x;
  int profile;
  int hit;
  int rule_id;
  int action;
  int error;
  x.handle = dnb_model_lookup(
      int'(p.ip_version), int'(p.direction), p.src_addr, p.dst_addr, int'(p.src_port),
      int'(p.dst_port), int'(p.protocol), int'(p.tcp_flags), int'(p.frag_flags),
      int'(p.ingress_port), int'(p.egress_port), int'(p.vlan_id), int'(p.vlan_pri), profile, hit,
      rule_id, action, error);
  x.tag          = p.tag;
  x.profile      = profile[1:0];
  x.hit          = hit[0];
  x.rule_id      = rule_id[9:0];
  x.action       = action;
  x.error        = error[0];
  x.accept_cycle = 0;
  return x;
endfunction

function automatic bit stress_same(dnb_expect_t a, dnb_expect_t b);
  return a.profile == b.profile && a.hit == b.hit && a.rule_id == b.rule_id &&
      a.action == b.action && a.error == b.error;
endfunction

// Keys of one profile only, half of them built from the rules
function automatic void stress_profile_keys(dnb_stimulus stim, dnb_rule_t rules[$], int profile,
                                            int count, ref dnb_packet_t packets[$]);
  dnb_rule_t own[$];
  foreach (rules[i]) if (rules[i].profile == profile) own.push_back(rules[i]);
  for (int n = 0; n < count; n++) begin
    if (own.size() > 0 && stim.chance(50))
      packets.push_back(stim.packet_from_rule(own[stim.pick(own.size())], stim.chance(30)));
    else packets.push_back(stim.random_packet(profile));
  end
endfunction

task automatic stress_send(dnb_packet_t packets[$]);
  drv.drive(packets, 100, 1, 0);
  drain();
endtask

// INT_STATUS bit against its expected value, then cleared
task automatic stress_int_check(int bit_index, bit expected, string what);
  bit [31:0] status;
  apb.read_ok(DNB_REG_INT_STATUS, status);
  check(status[bit_index] == expected, $sformatf("%s: INT_STATUS 0x%08h, bit %0d expected %0b",
                                                 what, status, bit_index, expected));
  apb.write_ok(DNB_REG_INT_STATUS, 32'h3f);
endtask

task automatic stress_phase(output bit phase);
  bit [31:0] status;
  apb.read_ok(DNB_REG_STATUS, status);
  phase = status[DNB_STATUS_PHASE];
endtask

// =============================================================================
// flip_traffic
// =============================================================================
// Each port field has 24 ranges shared by both phases and 8 ranges of its
// own in each phase. Index i < 24 of a phase's list is a shared range and
// index 24 + k the phase's own range k.
localparam int FLIP_SHARED = 24;
localparam int FLIP_OWN    = 8;
localparam int FLIP_LIST   = FLIP_SHARED + FLIP_OWN;

typedef struct {
  dnb_rule_t rule;
  int        phase;     // -1 for both phases
  int        choice[2]; // index into the phase list per field, -1 for any port
} flip_rule_t;

int flip_range_lo[2][2][FLIP_LIST];
int flip_range_hi[2][2][FLIP_LIST];
int flip_layer[2][2][FLIP_LIST];
int flip_slot[2][2][FLIP_LIST];

// Scoreboard side of the flip: keys in flight across a flip expect the new
// phase's answer, and the old phase's answer is taken instead when the
// result equals it
bit          flip_watch_on = 1'b0;
bit          flip_watch_started = 1'b0;
dnb_expect_t flip_alt[int];
int          flip_alt_window[int];
int          flip_new_window = -1;
int unsigned flip_took_old = 0;
int unsigned flip_took_new = 0;
int unsigned flip_order_errors = 0;

// Flip state shared by the driver and the flipper
bit          flip_cur;
bit          flip_busy;
longint      flip_start;
longint      flip_done;
int          flip_window;

task automatic flip_watch();
  forever begin
    @(negedge clk);
    if (flip_watch_on && rif.valid === 1'b1 && sb.pending.size() > 0 &&
        flip_alt.exists(int'(sb.pending[0].tag))) begin
      dnb_expect_t old_answer;
      int tag;
      int window;
      tag = int'(sb.pending[0].tag);
      old_answer = flip_alt[tag];
      window = flip_alt_window[tag];
      if (rif.hit === old_answer.hit && rif.rule_id === old_answer.rule_id &&
          rif.action === old_answer.action && rif.error === old_answer.error) begin
        sb.pending[0].hit     = old_answer.hit;
        sb.pending[0].rule_id = old_answer.rule_id;
        sb.pending[0].action  = old_answer.action;
        sb.pending[0].error   = old_answer.error;
        flip_took_old++;
        // The phase is one register sampled in S1, so once a key of this
        // flip has seen the new bank no later key may see the old one
        if (flip_new_window == window) begin
          flip_order_errors++;
          $error("edge %0d tag 0x%04h: old-phase result after a new-phase result of flip %0d",
                 kif.cycle, tag, window);
        end
      end else if (rif.hit === sb.pending[0].hit && rif.rule_id === sb.pending[0].rule_id &&
                   rif.action === sb.pending[0].action && rif.error === sb.pending[0].error) begin
        flip_took_new++;
        flip_new_window = window;
      end
      flip_alt.delete(tag);
      flip_alt_window.delete(tag);
    end
  end
endtask

function automatic void flip_range(dnb_stimulus stim, output int lo, output int hi);
  int span;
  case (stim.pick(4))
    0: span = 1 + stim.pick(8);
    1: span = 1 + stim.pick(64);
    2: span = 1 + stim.pick(1024);
    default: span = 1 + stim.pick(8192);
  endcase
  lo = stim.pick(65536 - span + 1);
  hi = lo + span - 1;
endfunction

// Rule with the coding of one phase. The IPv6 key has no layer 1, and a
// range left out of both layers is expanded.
function automatic dnb_rule_t flip_coded(flip_rule_t fr, int phase);
  dnb_rule_t r;
  int layer;
  r = fr.rule;
  for (int f = 0; f < 2; f++) begin
    if (fr.choice[f] < 0) continue;
    layer = flip_layer[f][phase][fr.choice[f]];
    if (r.profile == DNB_PROF_IPV6 && layer == 1) layer = -1;
    if (f == 0) begin
      r.src_layer = layer;
      r.src_code  = layer < 0 ? 0 : flip_slot[f][phase][fr.choice[f]] + 1;
    end else begin
      r.dst_layer = layer;
      r.dst_code  = layer < 0 ? 0 : flip_slot[f][phase][fr.choice[f]] + 1;
    end
  end
  return r;
endfunction

// Entries of a rule. A shared rule whose codes are the same in both phases
// keeps the phase bit don't-care, every other entry is pinned to its phase.
function automatic void flip_entries(flip_rule_t fr, ref dnb_entry_t entries[$],
                                     output bit moved);
  dnb_rule_t coded[2];
  int first;
  coded[0] = flip_coded(fr, 0);
  coded[1] = flip_coded(fr, 1);
  moved = coded[0].src_layer != coded[1].src_layer || coded[0].src_code != coded[1].src_code ||
      coded[0].dst_layer != coded[1].dst_layer || coded[0].dst_code != coded[1].dst_code;
  if (fr.phase < 0 && !moved) begin
    rule_entries(coded[0], entries);
    return;
  end
  for (int p = 0; p < 2; p++) begin
    if (fr.phase >= 0 && fr.phase != p) continue;
    first = entries.size();
    rule_entries(coded[p], entries);
    for (int i = first; i < entries.size(); i++) begin
      entries[i].value[DNB_K4_PHASE] = 1'(p);
      entries[i].mask[DNB_K4_PHASE]  = 1'b0;
    end
  end
endfunction

// Port field of a rule set to a range of the phase list, or left any
function automatic flip_rule_t flip_choose(flip_rule_t fr, int field, int choice);
  int phase;
  fr.choice[field] = choice;
  if (choice < 0) return fr;
  phase = fr.phase < 0 ? 0 : fr.phase;
  if (field == 0) begin
    fr.rule.src_lo = 16'(flip_range_lo[0][phase][choice]);
    fr.rule.src_hi = 16'(flip_range_hi[0][phase][choice]);
  end else begin
    fr.rule.dst_lo = 16'(flip_range_lo[1][phase][choice]);
    fr.rule.dst_hi = 16'(flip_range_hi[1][phase][choice]);
  end
  return fr;
endfunction

function automatic flip_rule_t flip_new_rule(dnb_stimulus stim, int profile, int phase);
  flip_rule_t fr;
  fr.phase = phase;
  if (phase < 0) begin
    fr.rule = stim.random_rule(profile, 16 + stim.pick(48), take_rule_id());
  end else begin
    // Broad, early rules, so that many keys tell the phases apart
    fr.rule = rule_any(profile, stim.pick(16), take_rule_id(), 1'($urandom), $urandom);
    if (stim.chance(30)) begin
      fr.rule.proto_value = stim.proto_pool[stim.pick(4)];
      fr.rule.proto_mask  = 8'h00;
    end
  end
  fr.rule.src_lo = 16'h0000;
  fr.rule.src_hi = 16'hffff;
  fr.rule.dst_lo = 16'h0000;
  fr.rule.dst_hi = 16'hffff;
  if (phase < 0) begin
    fr = flip_choose(fr, 0, stim.chance(60) ? stim.pick(FLIP_SHARED) : -1);
    fr = flip_choose(fr, 1, stim.chance(60) ? stim.pick(FLIP_SHARED) : -1);
  end else begin
    fr = flip_choose(fr, 1, FLIP_SHARED + stim.pick(FLIP_OWN));
    case (stim.pick(5))
      0, 1: fr = flip_choose(fr, 0, stim.pick(FLIP_SHARED));
      2: fr = flip_choose(fr, 0, FLIP_SHARED + stim.pick(FLIP_OWN));
      default: fr = flip_choose(fr, 0, -1);
    endcase
  end
  return fr;
endfunction

// Rules of one profile in precedence order at consecutive positions
task automatic flip_place(ref flip_rule_t rules[$], input int first_bank, input bit pair,
                          output int written, output int moved_rules);
  dnb_entry_t entries[$];
  bit moved;
  int position;
  for (int i = 1; i < rules.size(); i++) begin
    flip_rule_t r;
    int j;
    r = rules[i];
    j = i - 1;
    while (j >= 0 && precedes(r.rule, rules[j].rule)) begin
      rules[j+1] = rules[j];
      j--;
    end
    rules[j+1] = r;
  end
  moved_rules = 0;
  foreach (rules[i]) begin
    flip_entries(rules[i], entries, moved);
    if (moved && rules[i].phase < 0) moved_rules++;
    writer.write_action({rules[i].rule.version, rules[i].rule.rule_id}, rules[i].rule.action);
  end
  position = 0;
  foreach (entries[i]) begin
    writer.write_entry(entries[i], first_bank + (pair ? 0 : position / DNB_ROWS),
                       position % DNB_ROWS);
    position++;
  end
  written = entries.size();
endtask

function automatic int flip_rule_size(flip_rule_t fr);
  dnb_entry_t entries[$];
  bit moved;
  flip_entries(fr, entries, moved);
  return entries.size();
endfunction

// Code tables of one phase into the idle bank
task automatic flip_write_tables(int phase, ref int used[2][2][2], ref int lo[2][2][2][64],
                                 ref int hi[2][2][2][64]);
  for (int f = 0; f < 2; f++)
    for (int l = 0; l < 2; l++)
      for (int s = 0; s < used[f][phase][l]; s++)
        write_code(f, l, s, lo[f][phase][l][s], hi[f][phase][l][s], 1'b1);
endtask

// Keys offered in every cycle while the flipper works. Each key's
// expectation is the answer of the phase it must see, or the new phase's
// answer with the old one as the alternative while a flip is in progress.
task automatic flip_drive(dnb_packet_t packets[$], dnb_expect_t answers[2][$], int flips,
                          dnb_stimulus stim, bit refuse, ref int unsigned strict_split[2],
                          ref int unsigned window_split);
  int index;
  bit [15:0] tag;
  bit done;
  dnb_packet_t p;
  index = 0;
  tag = 16'h0;
  done = 1'b0;
  fork
    begin : driver
      while (index < packets.size()) begin
        p = packets[index];
        p.tag = tag;
        drv.put(p, 1'b1);
        @(posedge clk);
        if (kif.valid === 1'b1 && kif.ready === 1'b1) begin
          dnb_expect_t x;
          longint c;
          bit differ;
          c = kif.cycle;
          differ = !stress_same(answers[0][index], answers[1][index]);
          if (flip_busy && c > flip_start) begin
            x = answers[!flip_cur][index];
            if (differ) begin
              flip_alt[int'(tag)] = answers[flip_cur][index];
              flip_alt_window[int'(tag)] = flip_window;
              window_split++;
            end
          end else if (!flip_busy && c <= flip_done) begin
            x = answers[flip_cur][index];
            if (differ) begin
              flip_alt[int'(tag)] = answers[!flip_cur][index];
              flip_alt_window[int'(tag)] = flip_window;
              window_split++;
            end
          end else begin
            x = answers[flip_cur][index];
            if (differ) strict_split[flip_cur]++;
          end
          x.tag = tag;
          x.accept_cycle = c;
          sb.pending.push_back(x);
          sb.keys++;
          index++;
          tag++;
        end
      end
      drv.put(p, 1'b0);
      done = 1'b1;
    end
    begin : flipper
      for (int k = 0; k < flips && !done; k++) begin
        bit slverr;
        bit phase;
        repeat (150 + stim.pick(250)) @(posedge clk);
        if (done) break;
        if (refuse) begin
          // Overlapping slots in the idle bank, written under traffic
          write_code(1, 1, 0, 100, 200, 1'b1);
          write_code(1, 1, 1, 150, 300, 1'b1);
          apb.write(DNB_REG_PHASE_CTRL, 32'h1, slverr);
          check(slverr, "flip onto overlapping idle slots refused under traffic");
          stress_phase(phase);
          check(phase == flip_cur, "phase unchanged after a refused flip");
        end else begin
          flip_start = kif.cycle;
          flip_window++;
          flip_busy = 1'b1;
          apb.write(DNB_REG_PHASE_CTRL, 32'h1, slverr);
          check(!slverr, $sformatf("flip %0d under traffic accepted", flip_window));
          if (!slverr) begin
            flip_done = kif.cycle;
            flip_cur = !flip_cur;
          end
          flip_busy = 1'b0;
          $display("flip_traffic: flip %0d from write edge %0d to completing edge %0d",
                   flip_window, flip_start + 1, flip_done);
          stress_phase(phase);
          check(phase == flip_cur, $sformatf("STATUS.PHASE %0b after flip %0d", phase,
                                              flip_window));
        end
      end
    end
  join
  drain();
endtask

task automatic test_flip_traffic();
  dnb_stimulus stim;
  flip_rule_t rules4[$];
  flip_rule_t rules6[$];
  dnb_rule_t base[$];
  dnb_packet_t packets[$];
  dnb_expect_t answers[2][$];
  int slot_lo[2][2][2][64];
  int slot_hi[2][2][2][64];
  int used[2][2][2];
  int handles[$];
  int written4;
  int written6;
  int moved4;
  int moved6;
  int keys;
  int flips;
  int split;
  int rlo;
  int rhi;
  bit rvalid;
  bit rperr;
  bit phase;
  int unsigned strict_split[2];
  int unsigned window_split;
  int unsigned strict_refused[2];
  int unsigned window_refused;
  int flips_before;

  stim = new();
  shuffle_rule_ids();
  keys = plusarg_int("KEYS", 3000);
  flips = plusarg_int("FLIPS", 6);
  if (!flip_watch_started) begin
    flip_watch_started = 1'b1;
    fork
      flip_watch();
    join_none
  end

  // Ranges and the layering of each phase
  for (int f = 0; f < 2; f++) begin
    for (int i = 0; i < FLIP_LIST; i++) begin
      int lo;
      int hi;
      flip_range(stim, lo, hi);
      flip_range_lo[f][0][i] = lo;
      flip_range_hi[f][0][i] = hi;
      if (i >= FLIP_SHARED) flip_range(stim, lo, hi);
      flip_range_lo[f][1][i] = lo;
      flip_range_hi[f][1][i] = hi;
    end
    for (int p = 0; p < 2; p++) begin
      int lo[256];
      int hi[256];
      int layer[256];
      int slot[256];
      int table_lo[2][64];
      int table_hi[2][64];
      int table_used[2];
      for (int i = 0; i < 256; i++) begin
        lo[i] = i < FLIP_LIST ? flip_range_lo[f][p][i] : 0;
        hi[i] = i < FLIP_LIST ? flip_range_hi[f][p][i] : 0;
      end
      void'(dnb_msis_layering(FLIP_LIST, lo, hi, layer, slot));
      check_layering($sformatf("field %0d phase %0d", f, p), FLIP_LIST, lo, hi, layer, slot,
                     table_lo, table_hi, table_used);
      for (int i = 0; i < FLIP_LIST; i++) begin
        flip_layer[f][p][i] = layer[i];
        flip_slot[f][p][i]  = slot[i];
      end
      slot_lo[f][p] = table_lo;
      slot_hi[f][p] = table_hi;
      used[f][p]    = table_used;
      $display("flip_traffic: field %0d phase %0d, %0d + %0d slots", f, p, table_used[0],
               table_used[1]);
    end
  end

  // Phase 1 tables go in first, because the idle bank after reset is bank 1
  stress_phase(phase);
  check(phase == 1'b0, "phase 0 after reset");
  flip_write_tables(1, used, slot_lo, slot_hi);
  apb.write_ok(DNB_REG_PHASE_CTRL, 32'h1);
  stress_phase(phase);
  check(phase == 1'b1, "phase 1 after the first flip");
  flip_write_tables(0, used, slot_lo, slot_hi);
  for (int f = 0; f < 2; f++)
    for (int p = 0; p < 2; p++)
      if (used[f][p][0] > 0) begin
        read_code(f, 0, 0, p == 1, rlo, rhi, rvalid, rperr);
        check(rvalid && !rperr && rlo == slot_lo[f][p][0][0] && rhi == slot_hi[f][p][0][0],
              $sformatf("code entry field %0d layer 0 slot 0 of phase %0d reads back", f, p));
      end

  // Rules: shared ones, then those of one phase only
  random_result_words();
  set_bank_bind(16'h0a55);
  while (rules4.size() < 48) begin
    flip_rule_t fr;
    fr = flip_new_rule(stim, DNB_PROF_IPV4, rules4.size() < 32 ? -1 : (rules4.size() % 2));
    if (flip_rule_size(fr) <= 12) rules4.push_back(fr);
  end
  while (rules6.size() < 24) begin
    flip_rule_t fr;
    fr = flip_new_rule(stim, DNB_PROF_IPV6, rules6.size() < 14 ? -1 : (rules6.size() % 2));
    if (flip_rule_size(fr) <= 4) rules6.push_back(fr);
  end
  flip_place(rules4, 0, 1'b0, written4, moved4);
  flip_place(rules6, 4, 1'b1, written6, moved6);
  check(written4 <= 4 * DNB_ROWS && written6 <= DNB_ROWS, "entries fit their banks");
  $display("flip_traffic: %0d IPv4 rules in %0d entries, %0d IPv6 rules in %0d pairs, %0d + %0d shared rules changed codes",
           rules4.size(), written4, rules6.size(), written6, moved4, moved6);
  check(moved4 + moved6 > 0, "some shared range sits in another slot in the other phase");
  set_profile_en(3'b011);

  // Model answers of both phases
  foreach (rules4[i]) base.push_back(rules4[i].rule);
  foreach (rules6[i]) base.push_back(rules6[i].rule);
  stim.mixed_keys(base, keys, 3'b011, packets);
  foreach (packets[i]) begin
    if (stim.chance(20)) begin
      int p;
      int k;
      p = stim.pick(2);
      k = FLIP_SHARED + stim.pick(FLIP_OWN);
      case (stim.pick(4))
        0: packets[i].dst_port = 16'(flip_range_lo[1][p][k]);
        1: packets[i].dst_port = 16'(flip_range_hi[1][p][k]);
        2: packets[i].dst_port = 16'(flip_range_lo[1][p][k] - 1);
        default: packets[i].dst_port = 16'(flip_range_hi[1][p][k] + 1);
      endcase
    end
  end
  foreach (rules4[i]) if (rules4[i].phase < 0) void'(model_add_rule(rules4[i].rule));
  foreach (rules6[i]) if (rules6[i].phase < 0) void'(model_add_rule(rules6[i].rule));
  for (int p = 0; p < 2; p++) begin
    handles.delete();
    foreach (rules4[i]) if (rules4[i].phase == p) handles.push_back(model_add_rule(rules4[i].rule));
    foreach (rules6[i]) if (rules6[i].phase == p) handles.push_back(model_add_rule(rules6[i].rule));
    foreach (packets[i]) answers[p].push_back(stress_answer(packets[i]));
    foreach (handles[i]) dnb_model_rule_remove(handles[i]);
  end
  split = 0;
  foreach (packets[i]) if (!stress_same(answers[0][i], answers[1][i])) split++;
  $display("flip_traffic: %0d of %0d keys have different answers in the two phases", split,
           keys);
  check(split > keys / 10, $sformatf("enough keys tell the phases apart (%0d)", split));

  // Flips under a full pipeline
  flip_cur     = 1'b1;
  flip_busy    = 1'b0;
  flip_start   = -1;
  flip_done    = -1;
  flip_window  = 0;
  strict_split = '{0, 0};
  window_split = 0;
  flip_watch_on = 1'b1;
  flip_drive(packets, answers, flips, stim, 1'b0, strict_split, window_split);
  flips_before = flip_window;
  $display("flip_traffic: %0d flips, split keys %0d strict in phase 0, %0d strict in phase 1, %0d in flight (%0d took the old phase, %0d the new)",
           flip_window, strict_split[0], strict_split[1], window_split, flip_took_old,
           flip_took_new);
  check(flip_window >= 2, $sformatf("at least two flips under traffic (%0d)", flip_window));
  check(strict_split[0] > 0 && strict_split[1] > 0, "split keys checked strictly in both phases");
  check(window_split > 0, "split keys in flight across a flip");
  check(flip_took_old + flip_took_new == window_split,
        $sformatf("%0d of %0d in-flight split keys matched neither phase",
                  window_split - flip_took_old - flip_took_new, window_split));
  check(flip_order_errors == 0, "no old-phase result after a new-phase result of one flip");
  check(flip_alt.num() == 0, "every in-flight split key got its result");

  // A refused flip under traffic leaves every key on the active phase
  strict_refused = '{0, 0};
  window_refused = 0;
  flip_drive(packets, answers, 1, stim, 1'b1, strict_refused, window_refused);
  check(flip_window == flips_before && window_refused == 0, "no flip window when refused");
  check(strict_refused[flip_cur] > 0, "split keys checked across the refused flip");
  flip_watch_on = 1'b0;
  check(sb.keys == 2 * keys, $sformatf("%0d keys accepted, %0d sent", sb.keys, 2 * keys));
endtask

// =============================================================================
// upsets_more
// =============================================================================
event stress_shadow_event;
int        stress_shadow_lane;
int        stress_shadow_row;
bit [63:0] stress_shadow_bits;

for (genvar i = 0; i < DNB_SHADOW_LANES; i++) begin : g_shadow_flip
  always @(stress_shadow_event) begin
    if (stress_shadow_lane == i)
      dut.u_ss.g_lane[i].u_ram.mem[stress_shadow_row] =
          dut.u_ss.g_lane[i].u_ram.mem[stress_shadow_row] ^ stress_shadow_bits;
  end
end

// Bits of one lane word inverted; a second call restores them
task automatic shadow_upset(int lane, int row, bit [63:0] bits);
  stress_shadow_lane = lane;
  stress_shadow_row  = row;
  stress_shadow_bits = bits;
  ->stress_shadow_event;
  #0;
endtask

function automatic bit [DNB_CONTENT_W-1:0] shadow_content(bit [159:0] value, bit [159:0] mask,
                                                          bit [31:0] meta);
  bit [DNB_CONTENT_W-1:0] c;
  c = '0;
  c[DNB_CT_VALUE+:160]   = value;
  c[DNB_CT_MASK+:160]    = mask;
  c[DNB_CT_PRIORITY+:16] = meta[DNB_META_PRIORITY+:16];
  c[DNB_CT_RULE_ID+:10]  = meta[DNB_META_RULE_ID+:10];
  c[DNB_CT_VERSION]      = meta[DNB_META_VERSION];
  return c;
endfunction

// READ_SHADOW against the written contents. Content bits of the lane given
// by skip_lane are not compared, since an uncorrectable word has no defined
// data there.
task automatic shadow_expect(int row, bit [DNB_CONTENT_W-1:0] expected, bit corrected,
                             bit uncorrectable, int skip_lane, string what);
  bit [159:0] value;
  bit [159:0] mask;
  bit [31:0] meta;
  bit [31:0] status;
  bit [31:0] noise;
  bit [DNB_CONTENT_W-1:0] got;
  int wrong;
  clobber_staging(noise);
  entry_command(row, DNB_ECMD_READ_SHADOW, 1'b0, {what, " READ_SHADOW"});
  read_staging(value, mask, meta);
  apb.read_ok(DNB_REG_ENTRY_STATUS, status);
  got = shadow_content(value, mask, meta);
  wrong = 0;
  for (int b = 0; b < DNB_CONTENT_W; b++)
    if (b / DNB_SHADOW_LANE_D != skip_lane && got[b] != expected[b]) wrong++;
  check(wrong == 0, $sformatf("%s: row %0d shadow read has %0d wrong content bits", what, row,
                              wrong));
  check(meta[31:27] == noise[31:27], $sformatf("%s: POISON and STATE kept (0x%08h, 0x%08h)",
                                               what, meta, noise));
  check(status[DNB_ESTAT_ECC_CORRECTED] == corrected &&
        status[DNB_ESTAT_ECC_UNCORRECTABLE] == uncorrectable &&
        status[DNB_ESTAT_PARITY_ERR] == 1'b0 && status[DNB_ESTAT_STATE_CODE+:3] == 3'b000,
        $sformatf("%s: row %0d ENTRY_STATUS 0x%08h, expected corrected %0b uncorrectable %0b",
                  what, row, status, corrected, uncorrectable));
endtask

task automatic test_upsets_more();
  dnb_stimulus stim;
  dnb_rule_t rules4[$];
  dnb_rule_t rules6[$];
  dnb_rule_t all_rules[$];
  int lo[256];
  int hi[256];
  int layer[256];
  int slot[256];
  int table_lo[2][64];
  int table_hi[2][64];
  int used[2];
  int written;
  int prios[$];
  bit phase;

  stim = new();
  shuffle_rule_ids();

  // One layering for both port fields, in both code banks
  for (int i = 0; i < 256; i++) begin
    lo[i] = 0;
    hi[i] = 0;
  end
  for (int i = 0; i < 40; i++) flip_range(stim, lo[i], hi[i]);
  void'(dnb_msis_layering(40, lo, hi, layer, slot));
  check_layering("upsets_more", 40, lo, hi, layer, slot, table_lo, table_hi, used);
  for (int copy = 0; copy < 2; copy++) begin
    for (int f = 0; f < 2; f++)
      for (int l = 0; l < 2; l++)
        for (int s = 0; s < used[l]; s++) write_code(f, l, s, table_lo[l][s], table_hi[l][s], 1'b1);
    if (copy == 0) apb.write_ok(DNB_REG_PHASE_CTRL, 32'h1);
  end
  stress_phase(phase);
  check(phase == 1'b1, "phase 1 after loading both banks");

  // Single-entry rules with coded or any ports, distinct priorities
  random_result_words();
  set_bank_bind(16'h0a55);
  for (int i = 0; i < 60; i++) prios.push_back(10 * i + 10 + stim.pick(10));
  prios.shuffle();
  for (int i = 0; i < 60; i++) begin
    dnb_rule_t r;
    int profile;
    profile = i < 40 ? DNB_PROF_IPV4 : DNB_PROF_IPV6;
    r = stim.random_rule(profile, prios[i], take_rule_id());
    r.src_lo = 16'h0000;
    r.src_hi = 16'hffff;
    r.dst_lo = 16'h0000;
    r.dst_hi = 16'hffff;
    for (int f = 0; f < 2; f++) begin
      int k;
      k = stim.pick(40);
      if (stim.chance(50) || layer[k] < 0) continue;
      if (profile == DNB_PROF_IPV6 && layer[k] != 0) continue;
      if (f == 0) begin
        r.src_lo    = 16'(lo[k]);
        r.src_hi    = 16'(hi[k]);
        r.src_layer = layer[k];
        r.src_code  = slot[k] + 1;
      end else begin
        r.dst_lo    = 16'(lo[k]);
        r.dst_hi    = 16'(hi[k]);
        r.dst_layer = layer[k];
        r.dst_code  = slot[k] + 1;
      end
    end
    if (profile == DNB_PROF_IPV4) rules4.push_back(r);
    else rules6.push_back(r);
  end
  writer.place_rules(rules4, 8'h0f, written);
  check(written == rules4.size(), "one entry per IPv4 rule");
  writer.place_rules(rules6, 8'h30, written);
  check(written == rules6.size(), "one pair per IPv6 rule");
  all_rules = {rules4, rules6};
  set_profile_en(3'b011);
  send_mixed(stim, all_rules, 400, 3'b111, 100);
  check(sb.flagged == 0, "no flagged result before upsets");
  apb.write_ok(DNB_REG_INT_STATUS, 32'h3f);

  more_shadow(stim, rules4, rules6);
  more_code_table(stim, all_rules);
  more_illegal_loser(stim, rules4, rules6);
  more_pair_parity(stim, rules6, all_rules);
  more_poison(stim, rules4, all_rules);
endtask

// Single-bit upsets in every lane are corrected, two bits in one lane are not
task automatic more_shadow(dnb_stimulus stim, dnb_rule_t rules4[$], dnb_rule_t rules6[$]);
  int rows[$];
  bit [DNB_CONTENT_W-1:0] content[$];
  dnb_entry_t e;
  bit [31:0] meta;
  int shadow_reads;

  // An IPv4 row, and both rows of an IPv6 pair
  e = only_entry(rules4[0]);
  meta = dnb_entry_writer::meta_word(e.prio, e.rule_id, e.version, 1'b0, DNB_SW_VALID);
  rows.push_back(0);
  content.push_back(shadow_content(e.value[159:0], e.mask[159:0], meta));
  e = only_entry(rules6[0]);
  meta = dnb_entry_writer::meta_word(e.prio, e.rule_id, e.version, 1'b0, DNB_SW_VALID);
  rows.push_back(4 * DNB_ROWS);
  content.push_back(shadow_content(e.value[159:0], e.mask[159:0], meta));
  rows.push_back(5 * DNB_ROWS);
  content.push_back(shadow_content(e.value[319:160], e.mask[319:160], meta));

  shadow_reads = 0;
  foreach (rows[i]) shadow_expect(rows[i], content[i], 1'b0, 1'b0, -1, "clean shadow");
  stress_int_check(DNB_INT_SHADOW_ERROR, 1'b0, "clean shadow reads");

  for (int lane = 0; lane < DNB_SHADOW_LANES; lane++) begin
    int pick;
    bit [63:0] bits;
    pick = stim.pick(rows.size());
    bits = 64'h1 << stim.pick(DNB_SHADOW_LANE_W);
    shadow_upset(lane, rows[pick], bits);
    shadow_expect(rows[pick], content[pick], 1'b1, 1'b0, -1,
                  $sformatf("lane %0d single-bit upset 0x%016h", lane, bits));
    stress_int_check(DNB_INT_SHADOW_ERROR, 1'b1, $sformatf("lane %0d single-bit upset", lane));
    shadow_upset(lane, rows[pick], bits);
    shadow_reads++;
  end

  for (int n = 0; n < 3; n++) begin
    int lane;
    int pick;
    int a;
    int b;
    bit [63:0] bits;
    lane = stim.pick(DNB_SHADOW_LANES);
    pick = stim.pick(rows.size());
    a = stim.pick(DNB_SHADOW_LANE_W);
    do b = stim.pick(DNB_SHADOW_LANE_W); while (b == a);
    bits = (64'h1 << a) | (64'h1 << b);
    shadow_upset(lane, rows[pick], bits);
    shadow_expect(rows[pick], content[pick], 1'b0, 1'b1, lane,
                  $sformatf("lane %0d double-bit upset 0x%016h", lane, bits));
    stress_int_check(DNB_INT_SHADOW_ERROR, 1'b1, $sformatf("lane %0d double-bit upset", lane));
    shadow_upset(lane, rows[pick], bits);
    shadow_expect(rows[pick], content[pick], 1'b0, 1'b0, -1, "restored shadow");
    stress_int_check(DNB_INT_SHADOW_ERROR, 1'b0, "restored shadow");
    shadow_reads++;
  end
  $display("upsets_more: %0d shadow upsets read back", shadow_reads);
  check(shadow_reads == DNB_SHADOW_LANES + 3, "every shadow upset was read");
endtask

// Parity upsets of code table entries, by layer and bank
task automatic more_code_table(dnb_stimulus stim, dnb_rule_t rules[$]);
  dnb_packet_t packets[$];
  bit phase;
  bit slverr;
  int index;
  int field;
  int slot;
  int flagged_before;
  int rlo;
  int rhi;
  bit rvalid;
  bit rperr;

  stress_phase(phase);

  // Layer 0 of the active bank flags IPv6 and IPv4 lookups
  field = stim.pick(2);
  slot  = stim.pick(DNB_SLOTS);
  index = int'(phase) * 256 + field * 128 + slot;
  dut.u_re.re_code_table[index][33] = ~dut.u_re.re_code_table[index][33];
  read_code(field, 0, slot, 1'b1, rlo, rhi, rvalid, rperr);
  check(rperr, "layer 0 upset seen in CODE_STATUS of the active bank");
  dnb_model_code_fault(field, 0, 1);
  flagged_before = sb.flagged;
  packets.delete();
  stress_profile_keys(stim, rules, DNB_PROF_IPV6, 200, packets);
  stress_send(packets);
  check(sb.flagged - flagged_before == 200, $sformatf(
        "layer 0 upset: %0d of 200 IPv6 lookups flagged", sb.flagged - flagged_before));
  stress_int_check(DNB_INT_CODE_ERROR, 1'b1, "layer 0 upset, IPv6 keys");
  flagged_before = sb.flagged;
  packets.delete();
  stress_profile_keys(stim, rules, DNB_PROF_IPV4, 200, packets);
  stress_send(packets);
  check(sb.flagged - flagged_before == 200, $sformatf(
        "layer 0 upset: %0d of 200 IPv4 lookups flagged", sb.flagged - flagged_before));
  stress_int_check(DNB_INT_CODE_ERROR, 1'b1, "layer 0 upset, IPv4 keys");
  flagged_before = sb.flagged;
  packets.delete();
  stress_profile_keys(stim, rules, DNB_PROF_EGRESS, 50, packets);
  stress_send(packets);
  check(sb.flagged == flagged_before, "layer 0 upset: disabled egress profile not flagged");
  dut.u_re.re_code_table[index][33] = ~dut.u_re.re_code_table[index][33];
  dnb_model_code_fault(field, 0, 0);
  stress_int_check(DNB_INT_CODE_ERROR, 1'b0, "layer 0 restored");

  // Layer 1 of the active bank, which the IPv6 key does not carry
  field = stim.pick(2);
  slot  = stim.pick(DNB_SLOTS);
  index = int'(phase) * 256 + field * 128 + 64 + slot;
  dut.u_re.re_code_table[index][33] = ~dut.u_re.re_code_table[index][33];
  dnb_model_code_fault(field, 1, 1);
  flagged_before = sb.flagged;
  packets.delete();
  stress_profile_keys(stim, rules, DNB_PROF_IPV6, 200, packets);
  stress_send(packets);
  check(sb.flagged == flagged_before, $sformatf(
        "layer 1 upset: %0d IPv6 lookups flagged", sb.flagged - flagged_before));
  stress_int_check(DNB_INT_CODE_ERROR, 1'b0, "layer 1 upset, IPv6 keys");
  packets.delete();
  stress_profile_keys(stim, rules, DNB_PROF_IPV4, 200, packets);
  stress_send(packets);
  check(sb.flagged - flagged_before == 200, $sformatf(
        "layer 1 upset: %0d of 200 IPv4 lookups flagged", sb.flagged - flagged_before));
  stress_int_check(DNB_INT_CODE_ERROR, 1'b1, "layer 1 upset, IPv4 keys");
  dut.u_re.re_code_table[index][33] = ~dut.u_re.re_code_table[index][33];
  dnb_model_code_fault(field, 1, 0);

  // The idle bank flags nothing, and refuses the flip
  field = stim.pick(2);
  slot  = stim.pick(DNB_SLOTS);
  index = int'(!phase) * 256 + field * 128 + stim.pick(2) * 64 + slot;
  dut.u_re.re_code_table[index][33] = ~dut.u_re.re_code_table[index][33];
  read_code(field, (index / 64) % 2, slot, 1'b0, rlo, rhi, rvalid, rperr);
  check(rperr, "idle bank upset seen in CODE_STATUS of the idle bank");
  flagged_before = sb.flagged;
  packets.delete();
  stress_profile_keys(stim, rules, DNB_PROF_IPV4, 150, packets);
  stress_profile_keys(stim, rules, DNB_PROF_IPV6, 150, packets);
  packets.shuffle();
  stress_send(packets);
  check(sb.flagged == flagged_before, "idle bank upset: no lookup flagged");
  stress_int_check(DNB_INT_CODE_ERROR, 1'b0, "idle bank upset");
  apb.write(DNB_REG_PHASE_CTRL, 32'h1, slverr);
  check(slverr, "flip onto an idle bank with a parity error refused");
  begin
    bit now;
    stress_phase(now);
    check(now == phase, "phase unchanged after the refused flip");
  end

  // Restored, the flip goes through and the twin tables keep the results
  dut.u_re.re_code_table[index][33] = ~dut.u_re.re_code_table[index][33];
  apb.write(DNB_REG_PHASE_CTRL, 32'h1, slverr);
  check(!slverr, "flip accepted after the idle bank was restored");
  begin
    bit now;
    stress_phase(now);
    check(now != phase, "phase toggled by the flip");
  end
  flagged_before = sb.flagged;
  send_mixed(stim, rules, 300, 3'b011, 100);
  check(sb.flagged == flagged_before, "code tables restored: flagged results");
endtask

// An illegal state on a row that matches but never wins flags nothing
task automatic more_illegal_loser(dnb_stimulus stim, ref dnb_rule_t rules4[$],
                                  ref dnb_rule_t rules6[$]);
  dnb_rule_t outer;
  dnb_rule_t inner;
  dnb_rule_t set[$];
  dnb_entry_t e;
  dnb_packet_t packets[$];
  row_image_t image;
  int position_outer;
  int position_inner;
  int written;
  int covered;
  int state_bit;
  int flagged_before;

  // Inner is contained in outer and comes after it
  outer = rule_any(DNB_PROF_IPV4, 3, take_rule_id(), 1'($urandom), $urandom);
  outer.dst_addr = stim.pool_address(DNB_PROF_IPV4);
  outer.dst_len  = 16;
  outer.proto_value = 8'd17;
  outer.proto_mask  = 8'h00;
  inner = outer;
  inner.rule_id  = 10'(take_rule_id());
  inner.prio     = 16'd4;
  inner.action   = $urandom;
  inner.dst_len  = 24;
  inner.vlan_value = 12'($urandom);
  inner.vlan_mask  = 12'h000;

  set = rules4;
  set.push_back(outer);
  set.push_back(inner);
  foreach (set[i]) if (set[i].handle >= 0) dnb_model_rule_remove(set[i].handle);
  foreach (set[i]) set[i].handle = -1;
  writer.place_rules(set, 8'h0f, written);
  check(written == set.size(), "rules with the nested pair written");
  rules4 = set;
  position_outer = -1;
  position_inner = -1;
  foreach (set[i]) begin
    if (set[i].rule_id == outer.rule_id) position_outer = i;
    if (set[i].rule_id == inner.rule_id) position_inner = i;
  end
  check(position_outer >= 0 && position_outer < position_inner, "outer placed before inner");
  outer = set[position_outer];
  inner = set[position_inner];

  // Illegal state on the inner row
  state_bit = stim.pick(3);
  row_flip(position_inner, UPSET_STATE, state_bit);
  dnb_model_rule_fault(inner.handle, FAULT_ROW);
  e = only_entry(inner);
  image.value = e.value[159:0];
  image.mask  = e.mask[159:0];
  image.meta  = dnb_entry_writer::meta_word(e.prio, e.rule_id, e.version, 1'b0, DNB_SW_ILLEGAL);
  begin
    bit [159:0] value;
    bit [159:0] mask;
    bit [31:0] meta;
    bit [31:0] status;
    // Whether parity covers the state code is not specified, so PARITY_ERR
    // is not compared here
    writer.read_row(position_inner / DNB_ROWS, position_inner % DNB_ROWS, value, mask, meta,
                    status);
    check(value == image.value && mask == image.mask && meta == image.meta &&
          status[DNB_ESTAT_STATE_CODE+:3] == (DNB_ST_VALID ^ (3'b001 << state_bit)),
          $sformatf("illegal losing row reads back meta 0x%08h status 0x%08h", meta, status));
  end

  covered = 0;
  for (int n = 0; n < 200; n++) begin
    dnb_packet_t p;
    p = stim.packet_from_rule(inner, 1'b0);
    if (stress_answer(p).handle == outer.handle) covered++;
    packets.push_back(p);
  end
  check(covered == 200, $sformatf("outer rule wins %0d of 200 keys inside the inner rule",
                                  covered));
  stress_profile_keys(stim, rules4, DNB_PROF_IPV4, 200, packets);
  packets.shuffle();
  flagged_before = sb.flagged;
  stress_send(packets);
  check(sb.flagged == flagged_before, $sformatf("illegal losing row: %0d results flagged",
                                                sb.flagged - flagged_before));
  stress_int_check(DNB_INT_ROW_ERROR, 1'b0, "illegal losing row");

  // Control: with the outer row FREE the illegal row wins and is flagged
  e = only_entry(outer);
  writer.write_row(position_outer / DNB_ROWS, position_outer % DNB_ROWS, e.value[159:0],
                   e.mask[159:0], dnb_entry_writer::meta_word(e.prio, e.rule_id, e.version,
                                                              1'b0, DNB_SW_FREE));
  dnb_model_rule_remove(outer.handle);
  packets.delete();
  for (int n = 0; n < 100; n++) packets.push_back(stim.packet_from_rule(inner, 1'b0));
  flagged_before = sb.flagged;
  stress_send(packets);
  check(sb.flagged > flagged_before, "illegal row flagged once it wins");
  stress_int_check(DNB_INT_ROW_ERROR, 1'b1, "illegal row winning");

  // Restore
  row_flip(position_inner, UPSET_STATE, state_bit);
  dnb_model_rule_fault(inner.handle, FAULT_NONE);
  writer.write_row(position_outer / DNB_ROWS, position_outer % DNB_ROWS, e.value[159:0],
                   e.mask[159:0], dnb_entry_writer::meta_word(e.prio, e.rule_id, e.version,
                                                              1'b0, DNB_SW_VALID));
  outer.handle = model_add_rule(outer);
  rules4[position_outer] = outer;
  flagged_before = sb.flagged;
  send_mixed(stim, {rules4, rules6}, 200, 3'b011, 100);
  check(sb.flagged == flagged_before, "nested pair restored: flagged results");
endtask

// A parity upset in the odd row of a winning IPv6 pair
task automatic more_pair_parity(dnb_stimulus stim, dnb_rule_t rules6[$], dnb_rule_t all_rules[$]);
  dnb_rule_t w;
  dnb_rule_t hits[$];
  dnb_entry_t e;
  row_image_t image;
  int index;
  int position;
  int value_bit;
  int upset_field;
  int flagged_before;

  index = winning_rule(stim, rules6);
  w = rules6[index];
  e = only_entry(w);
  position = 5 * DNB_ROWS + index;
  // A don't-care value bit keeps the match, and the parity bit serves when
  // the odd row has none
  upset_field = e.mask[319:160] != '0 ? UPSET_VALUE : UPSET_PARITY;
  value_bit = 0;
  if (upset_field == UPSET_VALUE)
    do value_bit = stim.pick(DNB_KEY_W); while (!e.mask[DNB_KEY_W+value_bit]);
  row_flip(position, upset_field, value_bit);
  dnb_model_rule_fault(w.handle, FAULT_ROW);
  image.value = e.value[319:160];
  if (upset_field == UPSET_VALUE) image.value[value_bit] = ~image.value[value_bit];
  image.mask  = e.mask[319:160];
  image.meta  = dnb_entry_writer::meta_word(e.prio, e.rule_id, e.version, 1'b0, DNB_SW_VALID);
  expect_row(position, image, 1'b1, DNB_ST_VALID, "odd row of an IPv6 pair");

  hits.push_back(w);
  flagged_before = sb.flagged;
  send_mixed(stim, hits, 200, 3'b010, 100);
  check(sb.flagged > flagged_before, "odd-row parity upset: no flagged result");
  stress_int_check(DNB_INT_ROW_ERROR, 1'b1, "odd-row parity upset");
  $display("upsets_more: odd row %0d, upset field %0d bit %0d of rule %0d, flagged %0d results",
           position, upset_field, value_bit, w.rule_id, sb.flagged - flagged_before);

  row_flip(position, upset_field, value_bit);
  dnb_model_rule_fault(w.handle, FAULT_NONE);
  flagged_before = sb.flagged;
  send_mixed(stim, all_rules, 200, 3'b011, 100);
  check(sb.flagged == flagged_before, "odd row restored: flagged results");
endtask

// POISON written by a direct WRITE on a winning row
task automatic more_poison(dnb_stimulus stim, dnb_rule_t rules4[$], dnb_rule_t all_rules[$]);
  dnb_rule_t w;
  dnb_rule_t hits[$];
  dnb_entry_t e;
  row_image_t image;
  int index;
  int flagged_before;
  int results_before;

  index = winning_rule(stim, rules4);
  w = rules4[index];
  e = only_entry(w);
  image.value = e.value[159:0];
  image.mask  = e.mask[159:0];
  image.meta  = dnb_entry_writer::meta_word(e.prio, e.rule_id, e.version, 1'b1, DNB_SW_VALID);
  writer.write_row(index / DNB_ROWS, index % DNB_ROWS, image.value, image.mask, image.meta);
  dnb_model_rule_fault(w.handle, FAULT_ROW);
  expect_row(index, image, 1'b0, DNB_ST_VALID, "poisoned row");

  hits.push_back(w);
  flagged_before = sb.flagged;
  results_before = sb.results;
  send_mixed(stim, hits, 200, 3'b001, 100);
  check(sb.flagged > flagged_before, "poisoned winner: no flagged result");
  stress_int_check(DNB_INT_ROW_ERROR, 1'b1, "poisoned winner");
  $display("upsets_more: poisoned rule %0d flagged %0d of %0d results", w.rule_id,
           sb.flagged - flagged_before, sb.results - results_before);

  image.meta[DNB_META_POISON] = 1'b0;
  writer.write_row(index / DNB_ROWS, index % DNB_ROWS, image.value, image.mask, image.meta);
  dnb_model_rule_fault(w.handle, FAULT_NONE);
  flagged_before = sb.flagged;
  send_mixed(stim, all_rules, 200, 3'b011, 100);
  check(sb.flagged == flagged_before, "poison cleared: flagged results");
endtask

// =============================================================================
// bank_order
// =============================================================================
// Rules of one profile in precedence order over its banks. A rule stays in
// one bank. The first bank takes high rows and later banks low rows, so that
// only bank order, not row order across banks, gives precedence.
task automatic order_place(ref dnb_rule_t rules[$], input int banks[$], ref int rule_bank[int],
                           output int written);
  int sizes[$];
  int total;
  int bank_index;
  int filled;
  int start;
  int cut[$];
  dnb_entry_t entries[$];

  sort_rules(rules);
  total = 0;
  foreach (rules[i]) begin
    sizes.push_back(rule_expansion(rules[i]));
    total += sizes[i];
  end

  // Rule ranges per bank, roughly equal in entries
  bank_index = 0;
  filled = 0;
  foreach (rules[i]) begin
    if (bank_index < banks.size() - 1 &&
        (filled + sizes[i] > DNB_ROWS || filled >= total / banks.size())) begin
      cut.push_back(i);
      bank_index++;
      filled = 0;
    end
    filled += sizes[i];
  end
  cut.push_back(rules.size());

  written = 0;
  start = 0;
  foreach (cut[k]) begin
    int rows[$];
    int first_row;
    entries.delete();
    for (int i = start; i < cut[k]; i++) begin
      rule_entries(rules[i], entries);
      writer.write_action({rules[i].version, rules[i].rule_id}, rules[i].action);
      rules[i].handle = model_add_rule(rules[i]);
      rule_bank[rules[i].handle] = banks[k];
    end
    if (entries.size() > DNB_ROWS) begin
      check(0, $sformatf("%0d entries do not fit bank %0d", entries.size(), banks[k]));
      return;
    end
    first_row = k == 0 ? DNB_ROWS - entries.size() : 0;
    foreach (entries[i]) writer.write_entry(entries[i], banks[k], first_row + i);
    written += entries.size();
    start = cut[k];
  end
endtask

task automatic test_bank_order();
  dnb_stimulus stim;
  dnb_rule_t rules4[$];
  dnb_rule_t rules6[$];
  dnb_rule_t rules_e[$];
  dnb_rule_t all_rules[$];
  dnb_rule_t any_rule;
  dnb_packet_t packets[$];
  int banks4[$];
  int banks_e[$];
  int rule_bank[int];
  int handle_rule[int];
  int keys;
  int written;
  int swap;
  int across;
  int same_bank;
  int winners[8];
  int misses4;
  bit [15:0] binding;

  stim = new();
  shuffle_rule_ids();
  keys = plusarg_int("KEYS", 4000);

  // IPv4 and egress share banks 0, 1 and 4 to 7, IPv6 has the pair 2 and 3
  swap = stim.pick(2);
  if (swap) begin
    banks4  = '{0, 5, 7};
    banks_e = '{1, 4, 6};
  end else begin
    banks4  = '{1, 4, 6};
    banks_e = '{0, 5, 7};
  end
  binding = '0;
  foreach (banks4[i]) binding[2*banks4[i]+:2] = DNB_BIND_IPV4;
  foreach (banks_e[i]) binding[2*banks_e[i]+:2] = DNB_BIND_EGRESS;
  binding[5:4] = DNB_BIND_IPV6;
  binding[7:6] = DNB_BIND_IPV6;
  random_result_words();
  set_bank_bind(binding);
  $display("bank_order: BANK_BIND 0x%04h, IPv4 banks %p, egress banks %p", binding, banks4,
           banks_e);

  // Overlapping random rules, and a catch-all last in every profile, so that
  // a search of another profile's banks would turn misses into hits
  random_rules(stim, DNB_PROF_IPV4, 120, 3 * DNB_ROWS - 40, 60, 24, rules4);
  // IPv4 rules that care about no address or protocol would leave no misses
  for (int i = rules4.size() - 1; i >= 0; i--)
    if (rules4[i].src_len == 0 && rules4[i].dst_len == 0 && rules4[i].proto_mask == 8'hff)
      rules4.delete(i);
  random_rules(stim, DNB_PROF_EGRESS, 80, 3 * DNB_ROWS - 40, 60, 24, rules_e);
  random_rules(stim, DNB_PROF_IPV6, 40, DNB_ROWS - 8, 60, 6, rules6);
  any_rule = rule_any(DNB_PROF_EGRESS, 16'hffff, take_rule_id(), 1'b0, $urandom);
  rules_e.push_back(any_rule);
  any_rule = rule_any(DNB_PROF_IPV6, 16'hffff, take_rule_id(), 1'b1, $urandom);
  rules6.push_back(any_rule);
  order_place(rules4, banks4, rule_bank, written);
  $display("bank_order: %0d IPv4 rules in %0d entries", rules4.size(), written);
  order_place(rules_e, banks_e, rule_bank, written);
  $display("bank_order: %0d egress rules in %0d entries", rules_e.size(), written);
  writer.place_rules(rules6, 8'h0c, written);
  check(written == total_expansion(rules6) / 2, "IPv6 entries written");
  foreach (rules6[i]) rule_bank[rules6[i].handle] = 2;
  set_profile_en(3'b111);
  all_rules = {rules4, rules_e, rules6};
  foreach (all_rules[i]) handle_rule[all_rules[i].handle] = i;

  // Keys whose winner has a later match in another bank of its profile
  stim.mixed_keys(all_rules, keys, 3'b111, packets);
  across = 0;
  same_bank = 0;
  misses4 = 0;
  winners = '{default: 0};
  foreach (packets[n]) begin
    dnb_expect_t first;
    dnb_expect_t second;
    int index;
    first = stress_answer(packets[n]);
    if (!first.hit) begin
      if (first.profile == DNB_PROF_IPV4) misses4++;
      continue;
    end
    winners[rule_bank[first.handle]]++;
    if (first.profile == DNB_PROF_IPV6) continue;
    index = handle_rule[first.handle];
    dnb_model_rule_remove(first.handle);
    second = stress_answer(packets[n]);
    all_rules[index].handle = model_add_rule(all_rules[index]);
    if (all_rules[index].handle != first.handle) begin
      rule_bank[all_rules[index].handle] = rule_bank[first.handle];
      handle_rule[all_rules[index].handle] = index;
    end
    if (second.hit && rule_bank[second.handle] != rule_bank[first.handle]) across++;
    else if (second.hit) same_bank++;
  end
  $display("bank_order: %0d keys, %0d won over a match in a later bank, %0d over one in the same bank, %0d IPv4 misses",
           keys, across, same_bank, misses4);
  $display("bank_order: winners per bank %p", winners);
  check(across > keys / 20, $sformatf("enough keys decided by bank order (%0d)", across));
  check(misses4 > 0, "IPv4 misses that a foreign catch-all would turn into hits");
  foreach (banks4[i])
    check(winners[banks4[i]] > 0, $sformatf("IPv4 bank %0d wins some keys", banks4[i]));
  foreach (banks_e[i])
    check(winners[banks_e[i]] > 0, $sformatf("egress bank %0d wins some keys", banks_e[i]));

  drv.drive(packets, 85, 16, 4);
  drain();
  check(sb.keys == keys, $sformatf("%0d keys accepted, %0d sent", sb.keys, keys));
  for (int p = 0; p < 3; p++)
    check(sb.profile_hits[p] > 0, $sformatf("profile %0d hits (%0d)", p, sb.profile_hits[p]));
endtask
