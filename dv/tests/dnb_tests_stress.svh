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
// Upset repair checks
// =============================================================================
// Scrub passes of the action store, shadow store and code table copy, and the
// specification's limit of 2 ms on any repair. A direct access or a
// write-back can hold a scrub for one frame, so each adds a frame to the
// bound. REPAIR_SLACK covers the read, compare and write-back of the word
// found in error.
localparam int REPAIR_LIMIT       = 128000;
localparam int CODE_PASS_CYCLES   = 4096;
localparam int ACTION_PASS_CYCLES = 16384;
localparam int SHADOW_PASS_CYCLES = 8192;
localparam int REPAIR_SLACK       = 16;

// Code table flip-flops and backing copy words
localparam int CODE_ENTRY_VALID   = 32;
localparam int CODE_ENTRY_PARITY  = 33;
localparam int CODE_COPY_W        = 40;

// Repeat memory of each error queue source, and the margin on TIME, whose
// count starts at the end of reset within the first 32 edges
localparam int ERRQ_FILTER        = 4;
localparam int ERRQ_PERIOD        = 524288;
localparam int ERRQ_TIME_SLACK    = 40;

function automatic longint repair_bound(int pass, int accesses);
  longint bound;
  bound = longint'(pass) + longint'(DNB_FRAME) * accesses + REPAIR_SLACK;
  return bound < REPAIR_LIMIT ? bound : longint'(REPAIR_LIMIT);
endfunction

// INT_STATUS bits under the mask against their expected values, then all
// bits cleared
task automatic repair_int_check(bit [31:0] mask, bit [31:0] expected, string what);
  bit [31:0] status;
  apb.read_ok(DNB_REG_INT_STATUS, status);
  check((status & mask) == (expected & mask), $sformatf(
        "%s: INT_STATUS 0x%08h, expected 0x%08h under mask 0x%08h", what, status, expected,
        mask));
  apb.write_ok(DNB_REG_INT_STATUS, 32'h3ff);
endtask

// -----------------------------------------------------------------------------
// Error queue
// -----------------------------------------------------------------------------
typedef struct {
  bit [3:0]  source;
  bit [1:0]  kind;
  bit [15:0] location;
  bit [15:0] info;
  bit [15:0] stamp;
} errq_record_t;

// Last records logged by each source. The tests that use it end inside the
// first period of the repeat memory, which is therefore never cleared under
// them.
bit [17:0] errq_recent[7][$];

// Whether an event is logged, or is a repeat of a recent record of its source
function automatic bit errq_logs(bit [3:0] source, bit [1:0] kind, bit [15:0] location);
  bit [17:0] key;
  bit [17:0] recent[$];
  check(kif.cycle < ERRQ_PERIOD, "repeat memory of the error queue used past its first period");
  key = {kind, location};
  recent = errq_recent[source];
  foreach (recent[i]) if (recent[i] == key) return 1'b0;
  recent.push_back(key);
  if (recent.size() > ERRQ_FILTER) void'(recent.pop_front());
  errq_recent[source] = recent;
  return 1'b1;
endfunction

// Records as the queue delivered them, by source. A record must not equal
// one of the last four of its source, which would have been a repeat.
bit [17:0] errq_logged[7][$];

function automatic void errq_repeat_check(errq_record_t record, string what);
  bit [17:0] key;
  bit [17:0] logged[$];
  if (record.source >= 7) return;
  key = {record.kind, record.location};
  logged = errq_logged[record.source];
  foreach (logged[i])
    check(logged[i] != key, $sformatf(
          "%s: record source %0d kind %0d location 0x%04h info 0x%04h repeats one of the last %0d of its source",
          what, record.source, record.kind, record.location, record.info, ERRQ_FILTER));
  logged.push_back(key);
  if (logged.size() > ERRQ_FILTER) void'(logged.pop_front());
  errq_logged[record.source] = logged;
endfunction

// Every record, oldest first, each popped after it was read
task automatic errq_drain(output errq_record_t records[$], input string what);
  bit [31:0] status;
  bit [31:0] word0;
  bit [31:0] word1;
  int count;
  errq_record_t record;
  records.delete();
  apb.read_ok(DNB_REG_ERRQ_STATUS, status);
  count = int'(status[DNB_EQSTAT_COUNT+:6]);
  check(!status[DNB_EQSTAT_OVERFLOW] && status[DNB_EQSTAT_DROPPED+:16] == 16'h0,
        $sformatf("%s: ERRQ_STATUS 0x%08h shows dropped events", what, status));
  for (int n = 0; n <= DNB_ERRQ_DEPTH; n++) begin
    apb.read_ok(DNB_REG_ERRQ_DATA0, word0);
    if (!word0[DNB_EQREC_VALID]) break;
    apb.read_ok(DNB_REG_ERRQ_DATA1, word1);
    check(word0[15:8] == 8'h0 && word0[6] == 1'b0,
          $sformatf("%s: ERRQ_DATA0 0x%08h has reserved bits set", what, word0));
    record.source   = word0[DNB_EQREC_SOURCE+:4];
    record.kind     = word0[DNB_EQREC_KIND+:2];
    record.location = word0[DNB_EQREC_LOCATION+:16];
    record.info     = word1[DNB_EQREC_INFO+:16];
    record.stamp    = word1[DNB_EQREC_TIME+:16];
    records.push_back(record);
    errq_repeat_check(record, what);
    apb.write_ok(DNB_REG_ERRQ_POP, 32'h1 << DNB_EQPOP_POP);
  end
  check(records.size() >= count, $sformatf("%s: ERRQ_STATUS.COUNT %0d, %0d records popped", what,
                                           count, records.size()));
  apb.read_ok(DNB_REG_ERRQ_DATA0, word0);
  apb.read_ok(DNB_REG_ERRQ_DATA1, word1);
  apb.read_ok(DNB_REG_ERRQ_STATUS, status);
  check(word0 == 32'h0 && word1 == 32'h0 && status[DNB_EQSTAT_COUNT+:6] == 6'h0, $sformatf(
        "%s: emptied queue reads DATA0 0x%08h DATA1 0x%08h STATUS 0x%08h", what, word0, word1,
        status));
endtask

// The record of one event, taken out of the list. It must be there unless
// it repeats a recent record of its source, and its TIME must fall between
// the upset and now.
task automatic errq_expect(ref errq_record_t records[$], input bit [3:0] source,
                           input bit [1:0] kind, input bit [15:0] location,
                           input longint upset_cycle, input string what, output bit found,
                           output errq_record_t record);
  bit logged;
  int position;
  logged = errq_logs(source, kind, location);
  position = -1;
  foreach (records[i])
    if (position < 0 && records[i].source == source && records[i].kind == kind &&
        records[i].location == location)
      position = i;
  found = position >= 0;
  if (logged)
    check(found, $sformatf("%s: no error queue record of source %0d kind %0d location 0x%04h",
                           what, source, kind, location));
  else
    check(!found, $sformatf("%s: repeat logged, source %0d kind %0d location 0x%04h", what,
                            source, kind, location));
  if (!found) return;
  record = records[position];
  records.delete(position);
  check(longint'(record.stamp) * 8 <= kif.cycle &&
        longint'(record.stamp) * 8 + ERRQ_TIME_SLACK >= upset_cycle, $sformatf(
        "%s: record TIME %0d outside the edges %0d to %0d", what, record.stamp, upset_cycle,
        kif.cycle));
endtask

// Further records of one source, kind and location, taken out of the list
function automatic void errq_take(ref errq_record_t records[$], input bit [3:0] source,
                                  input bit [1:0] kind, input bit [15:0] location,
                                  ref errq_record_t taken[$]);
  errq_record_t rest[$];
  taken.delete();
  foreach (records[i])
    if (records[i].source == source && records[i].kind == kind &&
        records[i].location == location)
      taken.push_back(records[i]);
    else rest.push_back(records[i]);
  records = rest;
endfunction

task automatic errq_none(errq_record_t records[$], string what);
  foreach (records[i])
    check(0, $sformatf("%s: unexpected error queue record source %0d kind %0d location 0x%04h info 0x%04h",
                       what, records[i].source, records[i].kind, records[i].location,
                       records[i].info));
endtask

// -----------------------------------------------------------------------------
// Results around a repair
// -----------------------------------------------------------------------------
// A key that uses the upset entry expects the answer of the repaired table,
// and the answer before the repair (flagged with the fail-safe action) is
// taken instead as long as no such key has yet been answered from the
// repaired table.
bit          repair_watch_on = 1'b0;
bit          repair_watch_started = 1'b0;
dnb_expect_t repair_before[int];
int unsigned repair_flagged;
int unsigned repair_clean;
int unsigned repair_order_errors;
longint      repair_last_flagged;
longint      repair_first_clean;

task automatic repair_watch();
  forever begin
    @(negedge clk);
    if (repair_watch_on && rif.valid === 1'b1 && sb.pending.size() > 0 &&
        repair_before.exists(int'(sb.pending[0].tag))) begin
      dnb_expect_t unrepaired;
      int tag;
      tag = int'(sb.pending[0].tag);
      unrepaired = repair_before[tag];
      if (rif.hit === unrepaired.hit && rif.rule_id === unrepaired.rule_id &&
          rif.action === unrepaired.action && rif.error === unrepaired.error) begin
        if (repair_clean > 0) begin
          repair_order_errors++;
          $error("edge %0d tag 0x%04h: flagged result after a result from the repaired table",
                 kif.cycle, tag);
        end
        sb.pending[0].hit     = unrepaired.hit;
        sb.pending[0].rule_id = unrepaired.rule_id;
        sb.pending[0].action  = unrepaired.action;
        sb.pending[0].error   = unrepaired.error;
        repair_flagged++;
        repair_last_flagged = sb.pending[0].accept_cycle;
      end else if (rif.hit === sb.pending[0].hit && rif.rule_id === sb.pending[0].rule_id &&
                   rif.action === sb.pending[0].action && rif.error === sb.pending[0].error) begin
        if (repair_clean == 0) repair_first_clean = sb.pending[0].accept_cycle;
        repair_clean++;
      end
      repair_before.delete(tag);
    end
  end
endtask

// A key offered in every cycle until the given edge, cycling through the
// packets. repaired holds the answer of each packet after the repair and
// unrepaired its answer until then.
task automatic repair_drive(dnb_packet_t packets[$], dnb_expect_t repaired[$],
                            dnb_expect_t unrepaired[$], longint until_cycle);
  int index;
  bit [15:0] tag;
  dnb_packet_t p;
  if (!repair_watch_started) begin
    repair_watch_started = 1'b1;
    fork
      repair_watch();
    join_none
  end
  repair_before.delete();
  repair_flagged = 0;
  repair_clean = 0;
  repair_order_errors = 0;
  repair_last_flagged = -1;
  repair_first_clean = -1;
  repair_watch_on = 1'b1;

  index = 0;
  tag = 16'h0;
  while (kif.cycle < until_cycle) begin
    int k;
    k = index % packets.size();
    p = packets[k];
    p.tag = tag;
    drv.put(p, 1'b1);
    @(posedge clk);
    if (kif.valid === 1'b1 && kif.ready === 1'b1) begin
      dnb_expect_t x;
      x = repaired[k];
      x.tag = tag;
      x.accept_cycle = kif.cycle;
      if (!stress_same(repaired[k], unrepaired[k])) repair_before[int'(tag)] = unrepaired[k];
      sb.pending.push_back(x);
      sb.keys++;
      index++;
      tag++;
    end
  end
  drv.put(p, 1'b0);
  drain();
  repair_watch_on = 1'b0;
endtask

// -----------------------------------------------------------------------------
// Code table upsets
// -----------------------------------------------------------------------------
// One bit of an active code table entry inverted under traffic. Keys whose
// profile carries the layer are flagged until the compare rewrites the entry
// from its copy, which the specification bounds by one pass, and are
// answered from the repaired table afterwards. A valid entry takes the upset
// on its parity bit, so that the search does not change, and an invalid one
// on any bit but VALID.
task automatic code_upset_window(dnb_stimulus stim, dnb_rule_t rules[$], int field, int layer,
                                 int slot, bit [2:0] profiles, string what);
  dnb_packet_t packets[$];
  dnb_expect_t repaired[$];
  dnb_expect_t unrepaired[$];
  errq_record_t records[$];
  errq_record_t record;
  bit phase;
  bit found;
  bit valid;
  bit valid_now;
  bit parity_err;
  bit parity_err_now;
  int lo;
  int hi;
  int lo_now;
  int hi_now;
  int lo_upset;
  int hi_upset;
  int index;
  int bit_index;
  int using_entry;
  longint upset_cycle;
  longint read_cycle;
  longint bound;

  stress_phase(phase);
  index = int'(phase) * 256 + field * 128 + layer * 64 + slot;
  read_code(field, layer, slot, 1'b1, lo, hi, valid, parity_err);
  check(!parity_err, $sformatf("%s: parity error before the upset", what));
  if (valid) bit_index = CODE_ENTRY_PARITY;
  else do bit_index = stim.pick(CODE_ENTRY_PARITY + 1); while (bit_index == CODE_ENTRY_VALID);
  lo_upset = bit_index < 16 ? lo ^ (1 << bit_index) : lo;
  hi_upset = bit_index >= 16 && bit_index < 32 ? hi ^ (1 << (bit_index - 16)) : hi;

  // Both answers of every key, over one pass and a margin
  bound = repair_bound(CODE_PASS_CYCLES, 1);
  stim.mixed_keys(rules, int'(bound) + 512, profiles, packets);
  using_entry = 0;
  foreach (packets[n]) begin
    dnb_model_code_fault(field, layer, 1);
    unrepaired.push_back(stress_answer(packets[n]));
    dnb_model_code_fault(field, layer, 0);
    repaired.push_back(stress_answer(packets[n]));
    if (!stress_same(unrepaired[n], repaired[n])) using_entry++;
  end
  check(using_entry > 0, $sformatf("%s: no key uses the layer", what));

  // Upset, a direct read and the traffic
  dut.u_re.re_code_table[index][bit_index] = ~dut.u_re.re_code_table[index][bit_index];
  upset_cycle = kif.cycle;
  read_code(field, layer, slot, 1'b1, lo_now, hi_now, valid_now, parity_err_now);
  read_cycle = kif.cycle;
  if (parity_err_now)
    check(lo_now == lo_upset && hi_now == hi_upset && valid_now == valid, $sformatf(
          "%s: upset entry reads [%0d, %0d] valid %0b, expected [%0d, %0d] valid %0b", what,
          lo_now, hi_now, valid_now, lo_upset, hi_upset, valid));
  else
    check(lo_now == lo && hi_now == hi && valid_now == valid, $sformatf(
          "%s: entry read clean as [%0d, %0d] valid %0b, expected [%0d, %0d] valid %0b", what,
          lo_now, hi_now, valid_now, lo, hi, valid));
  repair_drive(packets, repaired, unrepaired, upset_cycle + bound + 256);
  $display("%s: field %0d layer %0d slot %0d bit %0d, direct read %0s, %0d flagged and %0d repaired results, last flagged key %0d and first repaired key %0d edges after the upset",
           what, field, layer, slot, bit_index, parity_err_now ? "upset" : "clean",
           repair_flagged, repair_clean,
           repair_flagged > 0 ? repair_last_flagged - upset_cycle : -1,
           repair_clean > 0 ? repair_first_clean - upset_cycle : -1);
  check(repair_order_errors == 0, $sformatf("%s: %0d flagged results after a repaired one", what,
                                            repair_order_errors));
  check(repair_clean > 0, $sformatf("%s: no result from the repaired table within %0d edges",
                                    what, bound + 256));
  if (repair_flagged > 0)
    check(repair_last_flagged - upset_cycle <= bound, $sformatf(
          "%s: key accepted %0d edges after the upset still flagged, bound %0d", what,
          repair_last_flagged - upset_cycle, bound));
  if (!parity_err_now)
    check(repair_flagged == 0, $sformatf("%s: flagged results after a clean direct read", what));
  repair_int_check((32'h1 << DNB_INT_CODE_ERROR) | (32'h1 << DNB_INT_ERR_UNCORRECTABLE),
                   32'(repair_flagged > 0) << DNB_INT_CODE_ERROR, what);

  // One record, with a parity error, and a difference from the copy when a
  // field bit was hit
  errq_drain(records, what);
  errq_expect(records, DNB_ES_CODE_TABLE, DNB_EK_CORRECTED, 16'(index), upset_cycle, what, found,
              record);
  if (found) begin
    check(record.info == (bit_index == CODE_ENTRY_PARITY ? 16'h0001 : 16'h0003), $sformatf(
          "%s: record INFO 0x%04h for bit %0d", what, record.info, bit_index));
    if (!parity_err_now)
      check(longint'(record.stamp) * 8 <= read_cycle, $sformatf(
            "%s: entry read clean on edge %0d before the compare found it (TIME %0d)", what,
            read_cycle, record.stamp));
    if (repair_clean > 0)
      check(repair_first_clean + REPAIR_SLACK >= longint'(record.stamp) * 8, $sformatf(
            "%s: key of edge %0d answered from the repaired table before the record (TIME %0d)",
            what, repair_first_clean, record.stamp));
  end
  errq_none(records, what);

  read_code(field, layer, slot, 1'b1, lo_now, hi_now, valid_now, parity_err_now);
  check(!parity_err_now && lo_now == lo && hi_now == hi && valid_now == valid, $sformatf(
        "%s: entry after the repair reads [%0d, %0d] valid %0b parity error %0b", what, lo_now,
        hi_now, valid_now, parity_err_now));
endtask

// -----------------------------------------------------------------------------
// Array row upsets
// -----------------------------------------------------------------------------
// A row with a parity error or an illegal state is repaired in the next slot
// of the scrubber once the row in progress is done. That row can still need
// its read and its correction, and the scrubber is granted at least one slot
// in twelve frames, so three such shares bound the repair. Each direct access
// made meanwhile adds a frame.
localparam int ROW_REPAIR_SHARES = 3;
localparam int ROW_WINDOW_MARGIN = 256;

function automatic longint row_repair_bound(int accesses);
  return longint'(ROW_REPAIR_SHARES * DNB_SCRUB_PERIOD * DNB_FRAME) +
      longint'(DNB_FRAME) * accesses + REPAIR_SLACK;
endfunction

// Image, parity check and state code that READ_ROW gives for a row of the
// image with one bit upset. Parity covers every field but the state.
function automatic row_image_t row_upset_image(row_image_t image, int field, int bit_index,
                                              output bit parity_err, output bit [2:0] code);
  row_image_t upset;
  upset = image;
  parity_err = field != UPSET_STATE;
  code = state_code(image.meta[DNB_META_STATE+:2]);
  case (field)
    UPSET_VALUE:    upset.value[bit_index] = ~upset.value[bit_index];
    UPSET_MASK:     upset.mask[bit_index] = ~upset.mask[bit_index];
    UPSET_PRIORITY: upset.meta[DNB_META_PRIORITY+bit_index] = ~upset.meta[DNB_META_PRIORITY+bit_index];
    UPSET_RULE_ID:  upset.meta[DNB_META_RULE_ID+bit_index] = ~upset.meta[DNB_META_RULE_ID+bit_index];
    UPSET_VERSION:  upset.meta[DNB_META_VERSION] = ~upset.meta[DNB_META_VERSION];
    UPSET_POISON:   upset.meta[DNB_META_POISON] = ~upset.meta[DNB_META_POISON];
    UPSET_STATE: begin
      code[bit_index] = ~code[bit_index];
      upset.meta[DNB_META_STATE+:2] = DNB_SW_ILLEGAL;
    end
    default: ;
  endcase
  return upset;
endfunction

function automatic row_image_t row_entry_image(dnb_entry_t e, int half, bit poison);
  row_image_t image;
  image.value = e.value[160*half+:160];
  image.mask  = e.mask[160*half+:160];
  image.meta  = dnb_entry_writer::meta_word(e.prio, e.rule_id, e.version, poison, DNB_SW_VALID);
  return image;
endfunction

// READ_ROW that may see either of two images. The edges bound the command.
task automatic row_read_either(int position, row_image_t first, bit first_parity,
                               bit [2:0] first_code, row_image_t second, bit second_parity,
                               bit [2:0] second_code, string what, output bit saw_first,
                               output longint start_edge, output longint end_edge);
  bit [159:0] value;
  bit [159:0] mask;
  bit [31:0] meta;
  bit [31:0] status;
  bit [31:0] noise;
  bit is_first;
  bit is_second;
  clobber_staging(noise);
  start_edge = kif.cycle;
  entry_command(position, DNB_ECMD_READ_ROW, 1'b0, {what, " READ_ROW"});
  end_edge = kif.cycle;
  read_staging(value, mask, meta);
  apb.read_ok(DNB_REG_ENTRY_STATUS, status);
  is_first = value == first.value && mask == first.mask && meta == first.meta &&
      status[DNB_ESTAT_PARITY_ERR] == first_parity && status[DNB_ESTAT_STATE_CODE+:3] == first_code;
  is_second = value == second.value && mask == second.mask && meta == second.meta &&
      status[DNB_ESTAT_PARITY_ERR] == second_parity &&
      status[DNB_ESTAT_STATE_CODE+:3] == second_code;
  check(is_first || is_second, $sformatf(
        "%s: row %0d reads meta 0x%08h status 0x%08h value %0s mask %0s, expected meta 0x%08h or 0x%08h",
        what, position, meta, status, value == first.value ? "as upset" :
        value == second.value ? "as repaired" : "neither", mask == first.mask ? "as upset" :
        mask == second.mask ? "as repaired" : "neither", first.meta, second.meta));
  check(status[DNB_ESTAT_ECC_CORRECTED] == 1'b0 && status[DNB_ESTAT_ECC_UNCORRECTABLE] == 1'b0,
        $sformatf("%s: row %0d READ_ROW sets ECC bits, ENTRY_STATUS 0x%08h", what, position,
                  status));
  saw_first = is_first && !is_second;
endtask

// One bit of a row inverted while keys run. repair_watch takes the answer
// with the upset row (flagged where the row wins) until the first key is
// answered from the repaired table, which is the table before the upset.
// A READ_ROW made at once may see the upset only before the repair. The
// repair is logged as a corrected row and must land within the bound.
task automatic row_upset_window(int position, int field, int bit_index, row_image_t image,
                                dnb_packet_t packets[$], dnb_expect_t repaired[$],
                                dnb_expect_t unrepaired[$], string what,
                                output int flagged);
  errq_record_t records[$];
  errq_record_t record;
  row_image_t upset;
  bit parity_err;
  bit [2:0] code;
  bit saw_upset;
  bit found;
  int using_row;
  longint upset_cycle;
  longint read_start;
  longint read_end;
  longint bound;
  longint repair_edge;

  using_row = 0;
  foreach (packets[n]) if (!stress_same(repaired[n], unrepaired[n])) using_row++;
  upset = row_upset_image(image, field, bit_index, parity_err, code);
  bound = row_repair_bound(1);
  apb.write_ok(DNB_REG_INT_STATUS, 32'h3ff);

  row_flip(position, field, bit_index);
  upset_cycle = kif.cycle;
  fork
    repair_drive(packets, repaired, unrepaired, upset_cycle + bound + ROW_WINDOW_MARGIN);
    row_read_either(position, upset, parity_err, code, image, 1'b0,
                    state_code(image.meta[DNB_META_STATE+:2]), what, saw_upset, read_start,
                    read_end);
  join
  flagged = int'(repair_flagged);
  $display("%s: row %0d bit %0d, READ_ROW %0s, %0d keys use the row, %0d flagged and %0d repaired results, last flagged key %0d edges after the upset",
           what, position, bit_index, saw_upset ? "upset" : "repaired", using_row,
           repair_flagged, repair_clean, repair_flagged > 0 ? repair_last_flagged - upset_cycle : -1);

  check(repair_order_errors == 0, $sformatf("%s: %0d flagged results after a repaired one", what,
                                            repair_order_errors));
  if (using_row > 0)
    check(repair_clean > 0, $sformatf("%s: no result from the repaired row", what));
  if (repair_flagged > 0)
    check(repair_last_flagged - upset_cycle <= bound, $sformatf(
          "%s: key accepted %0d edges after the upset still flagged, bound %0d", what,
          repair_last_flagged - upset_cycle, bound));
  repair_int_check((32'h1 << DNB_INT_ROW_ERROR) | (32'h1 << DNB_INT_ERR_UNCORRECTABLE),
                   32'(repair_flagged > 0) << DNB_INT_ROW_ERROR, what);

  errq_drain(records, what);
  errq_expect(records, DNB_ES_ARRAY, DNB_EK_CORRECTED, 16'(position), upset_cycle, what, found,
              record);
  if (found) begin
    repair_edge = longint'(record.stamp) * 8;
    check(repair_edge - upset_cycle <= bound, $sformatf(
          "%s: row repaired %0d edges after the upset (TIME %0d), bound %0d", what,
          repair_edge - upset_cycle, record.stamp, bound));
    if (saw_upset)
      check(read_start <= repair_edge + ERRQ_TIME_SLACK, $sformatf(
            "%s: READ_ROW from edge %0d saw the upset after the repair (TIME %0d)", what,
            read_start, record.stamp));
    else
      check(repair_edge <= read_end, $sformatf(
            "%s: READ_ROW ending on edge %0d saw the row repaired before the record (TIME %0d)",
            what, read_end, record.stamp));
  end
  errq_none(records, what);

  row_read_either(position, image, 1'b0, state_code(image.meta[DNB_META_STATE+:2]), image, 1'b0,
                  state_code(image.meta[DNB_META_STATE+:2]), {what, ", repaired"}, saw_upset,
                  read_start, read_end);
endtask

// Answers of the keys under the model as it stands
function automatic void row_answers(dnb_packet_t packets[$], ref dnb_expect_t answers[$]);
  answers.delete();
  foreach (packets[n]) answers.push_back(stress_answer(packets[n]));
endfunction

// Keys of a rule and of the whole table, in random order
function automatic void row_window_keys(dnb_stimulus stim, dnb_rule_t winner, dnb_rule_t rules[$],
                                        bit [2:0] profiles, ref dnb_packet_t packets[$]);
  packets.delete();
  for (int n = 0; n < 200; n++) packets.push_back(stim.packet_from_rule(winner, 1'b0));
  stim.mixed_keys(rules, 200, profiles, packets);
  packets.shuffle();
endfunction

// A single-bit upset of one field of a winning single-entry rule's row. The
// model holds the upset row as a faulty rule while the unrepaired answers
// are taken. A rule ID upset makes the row report the upset ID.
task automatic row_field_upset(dnb_stimulus stim, ref dnb_rule_t rules[$], input int index,
                               input int position, input int half, input int field,
                               input int bit_index, input bit [2:0] profiles, input string what,
                               output int flagged);
  dnb_rule_t r;
  dnb_rule_t upset;
  dnb_packet_t packets[$];
  dnb_expect_t repaired[$];
  dnb_expect_t unrepaired[$];
  int using_row;
  r = rules[index];
  row_window_keys(stim, r, rules, profiles, packets);
  row_answers(packets, repaired);
  if (field == UPSET_RULE_ID) begin
    upset = r;
    upset.rule_id[bit_index] = ~upset.rule_id[bit_index];
    dnb_model_rule_remove(r.handle);
    upset.handle = model_add_rule(upset);
    dnb_model_rule_fault(upset.handle, FAULT_ROW);
    row_answers(packets, unrepaired);
    dnb_model_rule_remove(upset.handle);
    r.handle = model_add_rule(r);
    rules[index] = r;
  end else begin
    dnb_model_rule_fault(r.handle, FAULT_ROW);
    row_answers(packets, unrepaired);
    dnb_model_rule_fault(r.handle, FAULT_NONE);
  end
  using_row = 0;
  foreach (packets[n]) if (!stress_same(repaired[n], unrepaired[n])) using_row++;
  check(using_row > 0, $sformatf("%s: no key is won by the upset row", what));
  row_upset_window(position, field, bit_index, row_entry_image(only_entry(r), half, 1'b0),
                   packets, repaired, unrepaired, what, flagged);
endtask

// =============================================================================
// upsets: action words and code tables
// =============================================================================
// Interval between direct reads of an action word waiting for its scrub
localparam int ACTION_POLL = 256;

// Direct read of an action word. ACTION_DATA is first loaded with the
// complement of the expected word, so that a read that loads nothing shows.
task automatic action_read(bit [10:0] addr, bit [31:0] expected, output bit [31:0] data,
                           output bit [1:0] ecc);
  bit [31:0] status;
  apb.write_ok(DNB_REG_ACTION_DATA, ~expected);
  apb.write_ok(DNB_REG_ACTION_CMD, {21'h0, addr});
  apb.read_ok(DNB_REG_ACTION_DATA, data);
  apb.read_ok(DNB_REG_ACTION_STATUS, status);
  check(status[31:2] == 30'h0, $sformatf("ACTION_STATUS 0x%08h has reserved bits set", status));
  ecc = status[DNB_ASTAT_UNCORRECTABLE:DNB_ASTAT_CORRECTED];
endtask

// A single-bit error is corrected in every result and rewritten by the
// scrub. A double-bit error flags every lookup of the word, stays through a
// scrub pass and is repaired by a direct write.
task automatic upset_action(dnb_stimulus stim, ref dnb_rule_t rules[$]);
  dnb_rule_t r;
  dnb_rule_t hits[$];
  errq_record_t records[$];
  errq_record_t record;
  bit [10:0] addr;
  bit [38:0] word;
  bit [31:0] data;
  bit [1:0] ecc;
  bit first_clean;
  bit error_seen;
  bit found;
  bit [31:0] status;
  int bit_a;
  int bit_b;
  int flagged_before;
  int accesses;
  longint upset_cycle;
  longint first_read;
  longint clean_cycle;
  longint last_error;
  longint bound;

  r = rules[winning_rule(stim, rules)];
  hits.push_back(r);
  addr = {r.version, r.rule_id};
  word = dut.u_as.u_ram.mem[addr];
  apb.write_ok(DNB_REG_INT_STATUS, 32'h3ff);
  errq_drain(records, "before the action upsets");
  errq_none(records, "before the action upsets");

  // One bit, data or check
  bit_a = stim.pick(DNB_ACT_ECC_W);
  dut.u_as.u_ram.mem[addr] = word ^ (39'h1 << bit_a);
  upset_cycle = kif.cycle;
  dnb_model_action_fault(int'(addr), FAULT_SINGLE);
  action_read(addr, r.action, data, ecc);
  accesses = 1;
  first_read = kif.cycle;
  check(data == r.action && (ecc == 2'b01 || ecc == 2'b00), $sformatf(
        "single-bit action error: first read 0x%08h status %02b", data, ecc));
  first_clean = ecc == 2'b00;
  error_seen = ecc == 2'b01;
  clean_cycle = first_clean ? kif.cycle : -1;
  last_error = first_clean ? -1 : upset_cycle;
  flagged_before = sb.flagged;
  send_mixed(stim, hits, 150, 3'b001, 100);
  check(sb.flagged == flagged_before, "single-bit action error flagged a lookup");

  // Direct reads until the scrub has rewritten the word
  while (clean_cycle < 0 &&
         kif.cycle - upset_cycle <= repair_bound(ACTION_PASS_CYCLES, accesses + 1) + 1024) begin
    longint start;
    repeat (ACTION_POLL) @(posedge clk);
    start = kif.cycle;
    action_read(addr, r.action, data, ecc);
    accesses++;
    check(data == r.action && (ecc == 2'b01 || ecc == 2'b00), $sformatf(
          "single-bit action error: read 0x%08h status %02b", data, ecc));
    if (ecc == 2'b00) clean_cycle = kif.cycle;
    else last_error = start;
  end
  bound = repair_bound(ACTION_PASS_CYCLES, accesses + 1);
  $display("upsets: single-bit action upset at 0x%03h bit %0d, last seen %0d and gone %0d edges after the upset",
           addr, bit_a, last_error < 0 ? -1 : last_error - upset_cycle,
           clean_cycle < 0 ? -1 : clean_cycle - upset_cycle);
  check(clean_cycle >= 0, "single-bit action error not rewritten by the scrub");
  check(last_error - upset_cycle <= bound, $sformatf(
        "single-bit action error still read %0d edges after the upset, bound %0d",
        last_error - upset_cycle, bound));
  dnb_model_action_fault(int'(addr), FAULT_NONE);
  expect_action(addr, r.action, 2'b00, "scrubbed action word");
  flagged_before = sb.flagged;
  send_mixed(stim, hits, 100, 3'b001, 100);
  check(sb.flagged == flagged_before, "scrubbed action word flagged a lookup");

  // One record. The scrub found the error first when the first read was
  // clean, and a lookup or the read found it first otherwise, which sets
  // ACT_CORRECTED.
  errq_drain(records, "single-bit action error");
  errq_expect(records, DNB_ES_ACTION, DNB_EK_CORRECTED, 16'(addr), upset_cycle,
              "single-bit action error", found, record);
  if (found) begin
    check(record.info[15:1] == 15'h0, $sformatf("single-bit action error: record INFO 0x%04h",
                                                record.info));
    if (first_clean)
      check(record.info[0] && longint'(record.stamp) * 8 <= first_read, $sformatf(
            "single-bit action error: read clean on edge %0d, record INFO 0x%04h TIME %0d",
            first_read, record.info, record.stamp));
    if (!record.info[0]) error_seen = 1'b1;
  end
  errq_none(records, "single-bit action error");
  apb.read_ok(DNB_REG_INT_STATUS, status);
  if (error_seen)
    check(status[DNB_INT_ACT_CORRECTED], $sformatf(
          "single-bit action error seen by a read or lookup: INT_STATUS 0x%08h", status));
  check(!status[DNB_INT_ACT_UNCORRECTABLE] && !status[DNB_INT_ERR_UNCORRECTABLE], $sformatf(
        "single-bit action error: INT_STATUS 0x%08h", status));
  apb.write_ok(DNB_REG_INT_STATUS, 32'h3ff);

  // Two bits
  do bit_b = stim.pick(DNB_ACT_ECC_W); while (bit_b == bit_a);
  dut.u_as.u_ram.mem[addr] = word ^ (39'h1 << bit_a) ^ (39'h1 << bit_b);
  upset_cycle = kif.cycle;
  dnb_model_action_fault(int'(addr), FAULT_DOUBLE);
  expect_action(addr, r.action, 2'b10, "double-bit action error");
  accesses = 1;
  flagged_before = sb.flagged;
  send_mixed(stim, hits, 150, 3'b001, 100);
  check(sb.flagged > flagged_before, "double-bit action error: no flagged result");
  while (kif.cycle - upset_cycle <= repair_bound(ACTION_PASS_CYCLES, accesses) + 64) begin
    repeat (4096) @(posedge clk);
    expect_action(addr, r.action, 2'b10, "double-bit action error left by the scrub");
    accesses++;
  end
  flagged_before = sb.flagged;
  send_mixed(stim, hits, 100, 3'b001, 100);
  check(sb.flagged > flagged_before, "double-bit action error after a scrub pass: no flagged result");
  repair_int_check((32'h1 << DNB_INT_ACT_UNCORRECTABLE) | (32'h1 << DNB_INT_ERR_UNCORRECTABLE),
                   (32'h1 << DNB_INT_ACT_UNCORRECTABLE) | (32'h1 << DNB_INT_ERR_UNCORRECTABLE),
                   "double-bit action error");
  errq_drain(records, "double-bit action error");
  errq_expect(records, DNB_ES_ACTION, DNB_EK_UNCORRECTABLE, 16'(addr), upset_cycle,
              "double-bit action error", found, record);
  if (found)
    check(record.info[15:1] == 15'h0, $sformatf("double-bit action error: record INFO 0x%04h",
                                                record.info));
  errq_none(records, "double-bit action error");

  // Rewritten by software
  writer.write_action(addr, r.action);
  dnb_model_action_fault(int'(addr), FAULT_NONE);
  expect_action(addr, r.action, 2'b00, "rewritten action word");
  flagged_before = sb.flagged;
  send_mixed(stim, rules, 150, 3'b101, 100);
  check(sb.flagged == flagged_before, "action rewritten: flagged results");
  errq_drain(records, "action rewritten");
  errq_none(records, "action rewritten");
endtask

// An upset code table entry of the active bank flags the IPv4 lookups until
// it is rewritten from its copy
task automatic upset_code_table(dnb_stimulus stim, ref dnb_rule_t rules[$]);
  code_upset_window(stim, rules, stim.pick(2), stim.pick(2), stim.pick(DNB_SLOTS), 3'b101,
                    "upsets code table upset");
  $display("upsets: ended on edge %0d", kif.cycle);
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

// Bits of one lane word inverted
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

// READ_SHADOW against the written contents, with its ECC outcome. Content
// bits of the lane given by skip_lane are not compared, since an
// uncorrectable word has no defined data there.
task automatic shadow_read(int row, bit [DNB_CONTENT_W-1:0] expected, int skip_lane,
                           string what, output bit corrected, output bit uncorrectable);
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
  check(status[DNB_ESTAT_PARITY_ERR] == 1'b0 && status[DNB_ESTAT_STATE_CODE+:3] == 3'b000,
        $sformatf("%s: row %0d ENTRY_STATUS 0x%08h has row bits set", what, row, status));
  corrected     = status[DNB_ESTAT_ECC_CORRECTED];
  uncorrectable = status[DNB_ESTAT_ECC_UNCORRECTABLE];
endtask

task automatic shadow_expect(int row, bit [DNB_CONTENT_W-1:0] expected, bit corrected,
                             bit uncorrectable, int skip_lane, string what);
  bit got_corrected;
  bit got_uncorrectable;
  shadow_read(row, expected, skip_lane, what, got_corrected, got_uncorrectable);
  check(got_corrected == corrected && got_uncorrectable == uncorrectable, $sformatf(
        "%s: row %0d ECC outcome corrected %0b uncorrectable %0b, expected %0b %0b", what, row,
        got_corrected, got_uncorrectable, corrected, uncorrectable));
endtask

// Results flagged by the row upsets of upsets_more before their repair
int unsigned more_row_flagged = 0;

task automatic test_upsets_more();
  dnb_stimulus stim;
  dnb_rule_t rules4[$];
  dnb_rule_t rules6[$];
  dnb_rule_t all_rules[$];
  errq_record_t records[$];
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
  apb.write_ok(DNB_REG_INT_STATUS, 32'h3ff);
  errq_drain(records, "before the upsets");
  errq_none(records, "before the upsets");

  more_shadow(stim, rules4, rules6);
  more_code_table(stim, all_rules);
  more_illegal_loser(stim, rules4, rules6);
  more_pair_parity(stim, rules6, all_rules);
  more_poison(stim, rules4, all_rules);
  $display("upsets_more: %0d results flagged by row upsets before their repair",
           more_row_flagged);
  check(more_row_flagged > 0, "no row upset was seen by a lookup before its repair");
  $display("upsets_more: ended on edge %0d", kif.cycle);
endtask

// -----------------------------------------------------------------------------
// Shadow store upsets
// -----------------------------------------------------------------------------
// Interval between direct reads of words waiting for their scrub
localparam int SHADOW_POLL = 128;

typedef struct {
  int                     row;
  bit [159:0]             value;
  bit [159:0]             mask;
  bit [31:0]              meta;
  bit [DNB_CONTENT_W-1:0] content;
  int                     lane;
  bit [63:0]              bits;
} shadow_upset_t;

// Single-bit upsets of up to four words at once, so that the repeat memory
// holds every location in error. Each word reads back corrected, or clean
// once the scrub has rewritten it, and clean from then on. No read may still
// find the error after the bound, and each word is logged once.
task automatic shadow_single_batch(shadow_upset_t words[$], ref int upsets_read);
  errq_record_t records[$];
  errq_record_t record;
  longint upset_cycle;
  longint first_read[$];
  longint clean_cycle[$];
  longint last_error[$];
  bit first_clean[$];
  bit error_seen;
  bit waiting;
  bit found;
  int accesses;
  string what;

  foreach (words[k]) shadow_upset(words[k].lane, words[k].row, words[k].bits);
  upset_cycle = kif.cycle;
  accesses = 0;
  error_seen = 1'b0;
  foreach (words[k]) begin
    bit corrected;
    bit uncorrectable;
    longint start;
    what = $sformatf("lane %0d single-bit upset 0x%016h", words[k].lane, words[k].bits);
    start = kif.cycle;
    shadow_read(words[k].row, words[k].content, -1, what, corrected, uncorrectable);
    accesses++;
    check(!uncorrectable, $sformatf("%s: row %0d read uncorrectable", what, words[k].row));
    first_read.push_back(kif.cycle);
    first_clean.push_back(!corrected);
    clean_cycle.push_back(corrected ? -1 : kif.cycle);
    last_error.push_back(corrected ? start : -1);
    error_seen |= corrected;
  end

  // Direct reads until every word reads clean
  do begin
    waiting = 1'b0;
    foreach (clean_cycle[k]) if (clean_cycle[k] < 0) waiting = 1'b1;
    if (!waiting) break;
    repeat (SHADOW_POLL) @(posedge clk);
    foreach (words[k]) begin
      bit corrected;
      bit uncorrectable;
      longint start;
      what = $sformatf("lane %0d single-bit upset 0x%016h", words[k].lane, words[k].bits);
      start = kif.cycle;
      shadow_read(words[k].row, words[k].content, -1, what, corrected, uncorrectable);
      accesses++;
      check(!uncorrectable, $sformatf("%s: row %0d read uncorrectable", what, words[k].row));
      if (clean_cycle[k] >= 0)
        check(!corrected, $sformatf("%s: row %0d in error again after a clean read", what,
                                    words[k].row));
      else if (!corrected) clean_cycle[k] = kif.cycle;
      else last_error[k] = start;
      error_seen |= corrected;
    end
  end while (kif.cycle - upset_cycle <= repair_bound(SHADOW_PASS_CYCLES, accesses) + 1024);

  foreach (words[k]) begin
    what = $sformatf("lane %0d single-bit upset 0x%016h", words[k].lane, words[k].bits);
    check(clean_cycle[k] >= 0, $sformatf("%s: row %0d not rewritten by the scrub", what,
                                         words[k].row));
    check(last_error[k] - upset_cycle <= repair_bound(SHADOW_PASS_CYCLES, accesses), $sformatf(
          "%s: row %0d still in error %0d edges after the upset, bound %0d", what, words[k].row,
          last_error[k] - upset_cycle, repair_bound(SHADOW_PASS_CYCLES, accesses)));
    $display("upsets_more: %s of row %0d, last seen %0d and gone %0d edges after the upset",
             what, words[k].row, last_error[k] < 0 ? -1 : last_error[k] - upset_cycle,
             clean_cycle[k] < 0 ? -1 : clean_cycle[k] - upset_cycle);
    upsets_read++;
  end
  repair_int_check((32'h1 << DNB_INT_SHADOW_ERROR) | (32'h1 << DNB_INT_ERR_UNCORRECTABLE),
                   32'(error_seen) << DNB_INT_SHADOW_ERROR, "single-bit shadow upsets");

  // A record per word. A word whose first read was clean was found by a
  // scrubber before that read. The array scrubber reads the word as well, and
  // a further record of it is allowed where the repeat memory lets it through.
  errq_drain(records, "single-bit shadow upsets");
  foreach (words[k]) begin
    errq_record_t more[$];
    what = $sformatf("lane %0d single-bit upset 0x%016h", words[k].lane, words[k].bits);
    errq_expect(records, DNB_ES_SHADOW, DNB_EK_CORRECTED, 16'(words[k].row), upset_cycle, what,
                found, record);
    if (!found) continue;
    errq_take(records, DNB_ES_SHADOW, DNB_EK_CORRECTED, 16'(words[k].row), more);
    more.push_front(record);
    foreach (more[i])
      check(more[i].info == 16'(1 << words[k].lane), $sformatf("%s: record INFO 0x%04h", what,
                                                               more[i].info));
    if (first_clean[k])
      check(longint'(record.stamp) * 8 <= first_read[k], $sformatf(
            "%s: row %0d read clean on edge %0d before the scrub found it (TIME %0d)", what,
            words[k].row, first_read[k], record.stamp));
  end
  errq_none(records, "single-bit shadow upsets");
endtask

// Double-bit upsets of words whose rows are VALID with good parity. The
// shadow scrub leaves them, and the array scrubber rebuilds each word from
// its row within its pass, so every word reads uncorrectable until then and
// clean with its written contents afterwards. A direct WRITE of the row
// leaves the word clean as well.
localparam int ARRAY_PASS_IDLE = 8192;

task automatic shadow_double_batch(shadow_upset_t words[$], ref int upsets_read);
  errq_record_t records[$];
  errq_record_t more[$];
  longint upset_cycle;
  longint clean_cycle[$];
  longint last_error[$];
  longint bound;
  bit error_seen;
  bit waiting;
  int accesses;
  string what;

  foreach (words[k]) shadow_upset(words[k].lane, words[k].row, words[k].bits);
  upset_cycle = kif.cycle;
  accesses = 0;
  error_seen = 1'b0;
  foreach (words[k]) begin
    clean_cycle.push_back(-1);
    last_error.push_back(-1);
  end

  // Direct reads until every word reads clean
  do begin
    foreach (words[k]) begin
      bit corrected;
      bit uncorrectable;
      longint start;
      what = $sformatf("lane %0d double-bit upset 0x%016h", words[k].lane, words[k].bits);
      start = kif.cycle;
      shadow_read(words[k].row, words[k].content, uncorrectable_lane(clean_cycle[k], words[k].lane),
                  what, corrected, uncorrectable);
      accesses++;
      check(!corrected, $sformatf("%s: row %0d read as corrected", what, words[k].row));
      if (clean_cycle[k] >= 0)
        check(!uncorrectable, $sformatf("%s: row %0d in error again after a clean read", what,
                                        words[k].row));
      else if (!uncorrectable) clean_cycle[k] = kif.cycle;
      else last_error[k] = start;
      error_seen |= uncorrectable;
    end
    waiting = 1'b0;
    foreach (clean_cycle[k]) if (clean_cycle[k] < 0) waiting = 1'b1;
    if (!waiting) break;
    repeat (SHADOW_POLL) @(posedge clk);
    bound = repair_bound(ARRAY_PASS_IDLE, accesses + words.size());
  end while (kif.cycle - upset_cycle <= bound + 1024);
  bound = repair_bound(ARRAY_PASS_IDLE, accesses + words.size());

  foreach (words[k]) begin
    what = $sformatf("lane %0d double-bit upset 0x%016h", words[k].lane, words[k].bits);
    check(clean_cycle[k] >= 0, $sformatf("%s: row %0d not rebuilt from its row", what,
                                         words[k].row));
    check(last_error[k] - upset_cycle <= bound, $sformatf(
          "%s: row %0d still in error %0d edges after the upset, bound %0d", what, words[k].row,
          last_error[k] - upset_cycle, bound));
    $display("upsets_more: %s of row %0d, last seen %0d and gone %0d edges after the upset",
             what, words[k].row, last_error[k] < 0 ? -1 : last_error[k] - upset_cycle,
             clean_cycle[k] < 0 ? -1 : clean_cycle[k] - upset_cycle);
  end
  repair_int_check((32'h1 << DNB_INT_SHADOW_ERROR) | (32'h1 << DNB_INT_ERR_UNCORRECTABLE),
                   (32'(error_seen) << DNB_INT_SHADOW_ERROR) |
                   (32'h1 << DNB_INT_ERR_UNCORRECTABLE), "double-bit shadow upsets");

  // Each word is logged uncorrectable by the read that found it, repeats
  // aside, and corrected once by its rebuild
  errq_drain(records, "double-bit shadow upsets");
  foreach (words[k]) begin
    what = $sformatf("lane %0d double-bit upset 0x%016h", words[k].lane, words[k].bits);
    errq_take(records, DNB_ES_SHADOW, DNB_EK_UNCORRECTABLE, 16'(words[k].row), more);
    check(more.size() > 0, $sformatf("%s: row %0d has no uncorrectable record", what,
                                     words[k].row));
    foreach (more[i]) begin
      check(more[i].info == 16'(1 << words[k].lane), $sformatf(
            "%s: uncorrectable record INFO 0x%04h", what, more[i].info));
      check(longint'(more[i].stamp) * 8 + ERRQ_TIME_SLACK >= upset_cycle, $sformatf(
            "%s: uncorrectable record TIME %0d before the upset", what, more[i].stamp));
    end
    errq_take(records, DNB_ES_SHADOW, DNB_EK_CORRECTED, 16'(words[k].row), more);
    check(more.size() == 1, $sformatf("%s: row %0d has %0d corrected records, expected one",
                                      what, words[k].row, more.size()));
    foreach (more[i]) begin
      check(more[i].info == 16'(1 << words[k].lane), $sformatf(
            "%s: rebuild record INFO 0x%04h", what, more[i].info));
      check(longint'(more[i].stamp) * 8 - upset_cycle <= bound &&
            longint'(more[i].stamp) * 8 <= clean_cycle[k], $sformatf(
            "%s: rebuild record TIME %0d, upset on edge %0d and clean read on edge %0d", what,
            more[i].stamp, upset_cycle, clean_cycle[k]));
    end
  end
  errq_none(records, "double-bit shadow upsets");
  foreach (words[k])
    shadow_expect(words[k].row, words[k].content, 1'b0, 1'b0, -1, "rebuilt shadow");
  repair_int_check(32'h1 << DNB_INT_SHADOW_ERROR, 32'h0, "rebuilt shadow");

  // Rewritten by software
  foreach (words[k]) begin
    writer.write_row(words[k].row / DNB_ROWS, words[k].row % DNB_ROWS, words[k].value,
                     words[k].mask, words[k].meta);
    shadow_expect(words[k].row, words[k].content, 1'b0, 1'b0, -1, "rewritten shadow");
    upsets_read++;
  end
  repair_int_check(32'h1 << DNB_INT_SHADOW_ERROR, 32'h0, "rewritten shadow");
  errq_drain(records, "rewritten shadow");
  errq_none(records, "rewritten shadow");
endtask

// Lane whose data is not compared: the upset lane until the word reads clean
function automatic int uncorrectable_lane(longint clean_cycle, int lane);
  return clean_cycle < 0 ? lane : -1;
endfunction

// Single-bit upsets in every lane are corrected and scrubbed, two bits in one
// lane are not
task automatic more_shadow(dnb_stimulus stim, dnb_rule_t rules4[$], dnb_rule_t rules6[$]);
  shadow_upset_t pool[$];
  shadow_upset_t words[$];
  dnb_entry_t e;
  int upsets_read;
  int lane;

  // Rows with known contents: the IPv4 rows and both rows of each IPv6 pair
  foreach (rules4[i]) begin
    shadow_upset_t w;
    e = only_entry(rules4[i]);
    w.row   = i;
    w.value = e.value[159:0];
    w.mask  = e.mask[159:0];
    w.meta  = dnb_entry_writer::meta_word(e.prio, e.rule_id, e.version, 1'b0, DNB_SW_VALID);
    pool.push_back(w);
  end
  foreach (rules6[i]) begin
    shadow_upset_t w;
    e = only_entry(rules6[i]);
    w.meta  = dnb_entry_writer::meta_word(e.prio, e.rule_id, e.version, 1'b0, DNB_SW_VALID);
    w.row   = 4 * DNB_ROWS + i;
    w.value = e.value[159:0];
    w.mask  = e.mask[159:0];
    pool.push_back(w);
    w.row   = 5 * DNB_ROWS + i;
    w.value = e.value[319:160];
    w.mask  = e.mask[319:160];
    pool.push_back(w);
  end
  foreach (pool[i]) pool[i].content = shadow_content(pool[i].value, pool[i].mask, pool[i].meta);
  pool.shuffle();

  for (int i = 0; i < 3; i++)
    shadow_expect(pool[i].row, pool[i].content, 1'b0, 1'b0, -1, "clean shadow");
  repair_int_check(32'h1 << DNB_INT_SHADOW_ERROR, 32'h0, "clean shadow reads");

  // Every lane, in batches of four words
  upsets_read = 0;
  lane = 0;
  while (lane < DNB_SHADOW_LANES) begin
    words.delete();
    for (int k = 0; k < 4 && lane < DNB_SHADOW_LANES; k++) begin
      shadow_upset_t w;
      w = pool.pop_front();
      w.lane = lane;
      w.bits = 64'h1 << stim.pick(DNB_SHADOW_LANE_W);
      words.push_back(w);
      lane++;
    end
    shadow_single_batch(words, upsets_read);
  end

  // Three words with two bits in one lane
  words.delete();
  for (int k = 0; k < 3; k++) begin
    shadow_upset_t w;
    int a;
    int b;
    w = pool.pop_front();
    w.lane = stim.pick(DNB_SHADOW_LANES);
    a = stim.pick(DNB_SHADOW_LANE_W);
    do b = stim.pick(DNB_SHADOW_LANE_W); while (b == a);
    w.bits = (64'h1 << a) | (64'h1 << b);
    words.push_back(w);
  end
  shadow_double_batch(words, upsets_read);

  $display("upsets_more: %0d shadow upsets read back", upsets_read);
  check(upsets_read == DNB_SHADOW_LANES + 3, "every shadow upset was read");
endtask

// -----------------------------------------------------------------------------
// Code table upsets
// -----------------------------------------------------------------------------
// Layer 0 upsets flag IPv4 and IPv6 keys and layer 1 upsets IPv4 keys only,
// until the entry is rewritten from its copy. An entry of the idle bank that
// is bad in both copies flags nothing, stays, and refuses the flip until
// software writes it again.
task automatic more_code_table(dnb_stimulus stim, dnb_rule_t rules[$]);
  errq_record_t records[$];
  errq_record_t record;
  bit phase;
  bit now;
  bit slverr;
  bit found;
  bit valid;
  bit valid_now;
  bit parity_err;
  int index;
  int field;
  int layer;
  int slot;
  int lo;
  int hi;
  int lo_now;
  int hi_now;
  int copy_a;
  int copy_b;
  int flagged_before;
  longint upset_cycle;

  // Active bank, egress disabled
  code_upset_window(stim, rules, stim.pick(2), 0, stim.pick(DNB_SLOTS), 3'b111,
                    "upsets_more layer 0 upset");
  code_upset_window(stim, rules, stim.pick(2), 1, stim.pick(DNB_SLOTS), 3'b011,
                    "upsets_more layer 1 upset");

  // Idle bank, with a double-bit error in the copy as well
  stress_phase(phase);
  field = stim.pick(2);
  layer = stim.pick(2);
  slot  = stim.pick(DNB_SLOTS);
  index = int'(!phase) * 256 + field * 128 + layer * 64 + slot;
  read_code(field, layer, slot, 1'b0, lo, hi, valid, parity_err);
  check(!parity_err, "idle entry clean before the upset");
  copy_a = stim.pick(CODE_COPY_W);
  do copy_b = stim.pick(CODE_COPY_W); while (copy_b == copy_a);
  dut.u_re.re_code_table[index][CODE_ENTRY_PARITY] =
      ~dut.u_re.re_code_table[index][CODE_ENTRY_PARITY];
  dut.u_re.u_backing.u_ram.mem[index][copy_a] = ~dut.u_re.u_backing.u_ram.mem[index][copy_a];
  dut.u_re.u_backing.u_ram.mem[index][copy_b] = ~dut.u_re.u_backing.u_ram.mem[index][copy_b];
  upset_cycle = kif.cycle;
  read_code(field, layer, slot, 1'b0, lo_now, hi_now, valid_now, parity_err);
  check(parity_err && lo_now == lo && hi_now == hi && valid_now == valid,
        "idle bank upset seen in CODE_STATUS of the idle bank");

  flagged_before = sb.flagged;
  send_mixed(stim, rules, 300, 3'b011, 100);
  check(sb.flagged == flagged_before, "idle bank upset: no lookup flagged");
  apb.write(DNB_REG_PHASE_CTRL, 32'h1, slverr);
  check(slverr, "flip onto an idle bank with a parity error refused");
  stress_phase(now);
  check(now == phase, "phase unchanged after the refused flip");

  // Still there after a pass of the compare
  while (kif.cycle - upset_cycle <= repair_bound(CODE_PASS_CYCLES, 8) + 64) @(posedge clk);
  read_code(field, layer, slot, 1'b0, lo_now, hi_now, valid_now, parity_err);
  check(parity_err, "idle entry bad in both copies left by the compare");
  apb.write(DNB_REG_PHASE_CTRL, 32'h1, slverr);
  check(slverr, "flip refused again after a pass of the compare");
  repair_int_check((32'h1 << DNB_INT_CODE_ERROR) | (32'h1 << DNB_INT_ERR_UNCORRECTABLE),
                   32'h1 << DNB_INT_ERR_UNCORRECTABLE, "idle bank upset");

  // Bit 1 is not compared, because with both copies bad it is not defined
  // whether the entry differs from its copy
  errq_drain(records, "idle bank upset");
  errq_expect(records, DNB_ES_CODE_TABLE, DNB_EK_UNCORRECTABLE, 16'(index), upset_cycle,
              "idle bank upset", found, record);
  if (found)
    check((record.info & 16'hfffd) == 16'h0009, $sformatf("idle bank upset: record INFO 0x%04h",
                                                          record.info));
  errq_none(records, "idle bank upset");

  // Written again by software, the flip goes through and the twin tables
  // keep the results
  write_code(field, layer, slot, lo, hi, valid);
  read_code(field, layer, slot, 1'b0, lo_now, hi_now, valid_now, parity_err);
  check(!parity_err && lo_now == lo && hi_now == hi && valid_now == valid,
        "idle entry written again reads clean");
  apb.write(DNB_REG_PHASE_CTRL, 32'h1, slverr);
  check(!slverr, "flip accepted after the idle entry was written again");
  stress_phase(now);
  check(now != phase, "phase toggled by the flip");
  flagged_before = sb.flagged;
  send_mixed(stim, rules, 300, 3'b011, 100);
  check(sb.flagged == flagged_before, "code tables rewritten: flagged results");

  // A compare that read the copy before the write and the entry after it
  // may still log the bad copy, once, as corrected
  errq_drain(records, "idle entry written again");
  foreach (records[i])
    if (records[i].source == DNB_ES_CODE_TABLE && records[i].kind == DNB_EK_CORRECTED &&
        records[i].location == 16'(index) && records[i].info == 16'h0008) begin
      records.delete(i);
      break;
    end
  errq_none(records, "idle entry written again");
endtask

// An illegal state on a row that matches but never wins flags nothing
task automatic more_illegal_loser(dnb_stimulus stim, ref dnb_rule_t rules4[$],
                                  ref dnb_rule_t rules6[$]);
  dnb_rule_t outer;
  dnb_rule_t inner;
  dnb_rule_t set[$];
  dnb_entry_t e;
  dnb_packet_t packets[$];
  dnb_expect_t repaired[$];
  dnb_expect_t unrepaired[$];
  int position_outer;
  int position_inner;
  int written;
  int covered;
  int state_bit;
  int flagged;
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

  // Illegal state on the inner row, which every key of it loses to the outer
  // one, so no answer changes while it is upset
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
  row_answers(packets, repaired);
  dnb_model_rule_fault(inner.handle, FAULT_ROW);
  row_answers(packets, unrepaired);
  dnb_model_rule_fault(inner.handle, FAULT_NONE);
  foreach (packets[n])
    check(stress_same(repaired[n], unrepaired[n]), "a key of the losing row changes its answer");
  state_bit = stim.pick(3);
  row_upset_window(position_inner, UPSET_STATE, state_bit, row_entry_image(only_entry(inner), 0,
                   1'b0), packets, repaired, unrepaired, "illegal losing row", flagged);
  check(flagged == 0, $sformatf("illegal losing row: %0d results flagged", flagged));

  // Control: with the outer row FREE the inner row wins and is flagged until
  // its repair
  e = only_entry(outer);
  writer.write_row(position_outer / DNB_ROWS, position_outer % DNB_ROWS, e.value[159:0],
                   e.mask[159:0], dnb_entry_writer::meta_word(e.prio, e.rule_id, e.version,
                                                              1'b0, DNB_SW_FREE));
  dnb_model_rule_remove(outer.handle);
  outer.handle = -1;
  rules4[position_outer] = outer;
  state_bit = stim.pick(3);
  row_field_upset(stim, rules4, position_inner, position_inner, 0, UPSET_STATE, state_bit, 3'b001,
                  "illegal row winning", flagged);
  more_row_flagged += flagged;

  // Restore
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
task automatic more_pair_parity(dnb_stimulus stim, ref dnb_rule_t rules6[$],
                                input dnb_rule_t all_rules[$]);
  dnb_entry_t e;
  int index;
  int position;
  int value_bit;
  int upset_field;
  int flagged;
  int flagged_before;
  bit used[int];

  index = upset_fresh_winner(stim, rules6, used);
  e = only_entry(rules6[index]);
  position = 5 * DNB_ROWS + index;
  // A don't-care value bit keeps the match, and the parity bit serves when
  // the odd row has none
  upset_field = e.mask[319:160] != '0 ? UPSET_VALUE : UPSET_PARITY;
  value_bit = 0;
  if (upset_field == UPSET_VALUE)
    do value_bit = stim.pick(DNB_KEY_W); while (!e.mask[DNB_KEY_W+value_bit]);
  row_field_upset(stim, rules6, index, position, 1, upset_field, value_bit, 3'b010,
                  "odd row of an IPv6 pair", flagged);
  more_row_flagged += flagged;

  flagged_before = sb.flagged;
  send_mixed(stim, all_rules, 200, 3'b011, 100);
  check(sb.flagged == flagged_before, "odd row repaired: flagged results");
endtask

// POISON written by a direct WRITE on a winning row stays, and an upset of
// the poison bit is repaired
task automatic more_poison(dnb_stimulus stim, ref dnb_rule_t rules4[$],
                           input dnb_rule_t all_rules[$]);
  dnb_rule_t w;
  dnb_rule_t hits[$];
  dnb_entry_t e;
  row_image_t image;
  int index;
  int other;
  int flagged;
  int flagged_before;
  int results_before;
  bit used[int];

  index = upset_fresh_winner(stim, rules4, used);
  used[index] = 1'b1;
  w = rules4[index];
  e = only_entry(w);
  image = row_entry_image(e, 0, 1'b1);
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
  expect_row(index, image, 1'b0, DNB_ST_VALID, "poison cleared");

  // Poison bit upset on another winning row
  other = upset_fresh_winner(stim, rules4, used);
  used[other] = 1'b1;
  row_field_upset(stim, rules4, other, other, 0, UPSET_POISON, 0, 3'b001, "poison upset",
                  flagged);
  more_row_flagged += flagged;
  flagged_before = sb.flagged;
  send_mixed(stim, all_rules, 200, 3'b011, 100);
  check(sb.flagged == flagged_before, "poison upset repaired: flagged results");

  more_poisoning(stim, rules4, all_rules, used);
endtask

// A parity upset on a winning row whose shadow word has a double-bit error at
// the same moment. The row is poisoned with its present contents, which the
// parity upset leaves as written, and the shadow word is rebuilt from them.
// Every key that the row wins is flagged from the upset on, also after a
// full pass of the scrubber, until software writes the row again.
task automatic more_poisoning(dnb_stimulus stim, dnb_rule_t rules4[$], dnb_rule_t all_rules[$],
                              bit used[int]);
  dnb_rule_t w;
  dnb_entry_t e;
  dnb_packet_t packets[$];
  errq_record_t records[$];
  errq_record_t record;
  row_image_t image;
  row_image_t poisoned;
  bit [DNB_CONTENT_W-1:0] content;
  bit [63:0] bits;
  bit saw_upset;
  bit found;
  int index;
  int lane;
  int bit_a;
  int bit_b;
  int flagged_before;
  longint upset_cycle;
  longint read_start;
  longint read_end;
  longint bound;
  string what;

  what = "row poisoned for an uncorrectable shadow word";
  index = upset_fresh_winner(stim, rules4, used);
  w = rules4[index];
  e = only_entry(w);
  image = row_entry_image(e, 0, 1'b0);
  poisoned = row_entry_image(e, 0, 1'b1);
  content = shadow_content(image.value, image.mask, image.meta);
  lane = stim.pick(DNB_SHADOW_LANES);
  bit_a = stim.pick(DNB_SHADOW_LANE_W);
  do bit_b = stim.pick(DNB_SHADOW_LANE_W); while (bit_b == bit_a);
  bits = (64'h1 << bit_a) | (64'h1 << bit_b);
  row_window_keys(stim, w, rules4, 3'b001, packets);
  bound = row_repair_bound(1);
  apb.write_ok(DNB_REG_INT_STATUS, 32'h3ff);

  dnb_model_rule_fault(w.handle, FAULT_ROW);
  shadow_upset(lane, index, bits);
  row_flip(index, UPSET_PARITY, 0);
  upset_cycle = kif.cycle;
  flagged_before = sb.flagged;
  fork
    stress_send(packets);
    row_read_either(index, image, 1'b1, DNB_ST_VALID, poisoned, 1'b0, DNB_ST_VALID, what,
                    saw_upset, read_start, read_end);
  join
  $display("upsets_more: %s, row %0d lane %0d bits 0x%016h, READ_ROW %0s, %0d results flagged",
           what, index, lane, bits, saw_upset ? "upset" : "poisoned", sb.flagged - flagged_before);
  check(sb.flagged > flagged_before, {what, ": no flagged result"});
  repair_int_check((32'h1 << DNB_INT_ROW_ERROR) | (32'h1 << DNB_INT_ERR_UNCORRECTABLE) |
                   (32'h1 << DNB_INT_SHADOW_ERROR),
                   (32'h1 << DNB_INT_ROW_ERROR) | (32'h1 << DNB_INT_ERR_UNCORRECTABLE), what);

  errq_drain(records, what);
  errq_expect(records, DNB_ES_SHADOW, DNB_EK_UNCORRECTABLE, 16'(index), upset_cycle, what, found,
              record);
  if (found)
    check(record.info == 16'(1 << lane), $sformatf("%s: shadow record INFO 0x%04h", what,
                                                  record.info));
  errq_expect(records, DNB_ES_ARRAY, DNB_EK_POISONED, 16'(index), upset_cycle, what, found,
              record);
  if (found) begin
    check(longint'(record.stamp) * 8 - upset_cycle <= bound, $sformatf(
          "%s: row poisoned %0d edges after the upset (TIME %0d), bound %0d", what,
          longint'(record.stamp) * 8 - upset_cycle, record.stamp, bound));
    if (saw_upset)
      check(read_start <= longint'(record.stamp) * 8 + ERRQ_TIME_SLACK, $sformatf(
            "%s: READ_ROW from edge %0d saw the upset after the poisoning (TIME %0d)", what,
            read_start, record.stamp));
  end
  errq_none(records, what);
  expect_row(index, poisoned, 1'b0, DNB_ST_VALID, {what, ", poisoned"});
  shadow_expect(index, content, 1'b0, 1'b0, -1, {what, ", rebuilt shadow"});

  // Still poisoned after a full pass, with no further record
  repeat (ARRAY_PASS_IDLE + 512) @(posedge clk);
  flagged_before = sb.flagged;
  stress_send(packets);
  check(sb.flagged > flagged_before, {what, ": no flagged result after a scrub pass"});
  expect_row(index, poisoned, 1'b0, DNB_ST_VALID, {what, ", after a scrub pass"});
  repair_int_check((32'h1 << DNB_INT_ROW_ERROR) | (32'h1 << DNB_INT_ERR_UNCORRECTABLE) |
                   (32'h1 << DNB_INT_SHADOW_ERROR), 32'h1 << DNB_INT_ROW_ERROR,
                   {what, ", after a scrub pass"});
  errq_drain(records, {what, ", after a scrub pass"});
  errq_none(records, {what, ", after a scrub pass"});

  // Written again by software
  writer.write_row(index / DNB_ROWS, index % DNB_ROWS, image.value, image.mask, image.meta);
  dnb_model_rule_fault(w.handle, FAULT_NONE);
  flagged_before = sb.flagged;
  send_mixed(stim, all_rules, 300, 3'b011, 100);
  check(sb.flagged == flagged_before, {what, ", rewritten: flagged results"});
  expect_row(index, image, 1'b0, DNB_ST_VALID, {what, ", rewritten"});
  shadow_expect(index, content, 1'b0, 1'b0, -1, {what, ", rewritten"});
  repair_int_check((32'h1 << DNB_INT_ROW_ERROR) | (32'h1 << DNB_INT_ERR_UNCORRECTABLE) |
                   (32'h1 << DNB_INT_SHADOW_ERROR), 32'h0, {what, ", rewritten"});
  errq_drain(records, {what, ", rewritten"});
  errq_none(records, {what, ", rewritten"});
endtask

// =============================================================================
// bank_order
// =============================================================================
localparam int ORDER_BANK_KEYS = 8;
localparam int ORDER_DRAWS     = 8;

// Rule ranges per bank of sorted rules, roughly equal in entries. cut gets
// the end of each bank's range.
function automatic void order_cuts(dnb_rule_t rules[$], int banks, ref int cut[$]);
  int sizes[$];
  int total;
  int bank_index;
  int filled;
  cut.delete();
  total = 0;
  foreach (rules[i]) begin
    sizes.push_back(rule_expansion(rules[i]));
    total += sizes[i];
  end
  bank_index = 0;
  filled = 0;
  foreach (rules[i]) begin
    if (bank_index < banks - 1 && (filled + sizes[i] > DNB_ROWS || filled >= total / banks)) begin
      cut.push_back(i);
      bank_index++;
      filled = 0;
    end
    filled += sizes[i];
  end
  cut.push_back(rules.size());
endfunction

// Keys that the model gives to a rule of each bank's range, the rules alone
// in the model with every profile enabled. Returns 0 when a bank gets none.
function automatic bit order_bank_keys(dnb_stimulus stim, ref dnb_rule_t rules[$],
                                       input int banks, ref dnb_packet_t keys[$],
                                       ref int built[$]);
  int cut[$];
  int handles[$];
  int index_of[int];
  int start;
  bit every_bank;

  sort_rules(rules);
  order_cuts(rules, banks, cut);
  dnb_model_config(3'b111, cfg_bank_bind, cfg_failsafe);
  foreach (rules[i]) begin
    handles.push_back(model_add_rule(rules[i]));
    index_of[handles[i]] = i;
  end
  every_bank = 1'b1;
  built.delete();
  start = 0;
  foreach (cut[k]) begin
    int order[$];
    int count;
    count = 0;
    for (int i = start; i < cut[k]; i++) order.push_back(i);
    order.shuffle();
    foreach (order[n]) begin
      if (count >= ORDER_BANK_KEYS) break;
      for (int attempt = 0; attempt < 20; attempt++) begin
        dnb_packet_t p;
        dnb_expect_t x;
        p = stim.packet_from_rule(rules[order[n]], 1'b0);
        x = stress_answer(p);
        if (x.hit && index_of.exists(x.handle) && index_of[x.handle] >= start &&
            index_of[x.handle] < cut[k]) begin
          keys.push_back(p);
          count++;
          break;
        end
      end
    end
    built.push_back(count);
    if (count == 0) every_bank = 1'b0;
    start = cut[k];
  end
  foreach (handles[i]) dnb_model_rule_remove(handles[i]);
  dnb_model_config(cfg_profile_en, cfg_bank_bind, cfg_failsafe);
  return every_bank;
endfunction

// Rules drawn until the model gives keys to a rule of every bank, with the
// IDs of a refused draw given back
function automatic void order_draw(dnb_stimulus stim, int profile, int max_rules, int banks,
                                   ref dnb_rule_t rules[$], ref dnb_packet_t keys[$]);
  int built[$];
  for (int draw = 0; draw < ORDER_DRAWS; draw++) begin
    dnb_packet_t drawn_keys[$];
    rules.delete();
    random_rules(stim, profile, max_rules, 3 * DNB_ROWS - 40, 60, 24, rules);
    // IPv4 rules that care about no address or protocol would leave no misses
    if (profile == DNB_PROF_IPV4) begin
      for (int i = rules.size() - 1; i >= 0; i--)
        if (rules[i].src_len == 0 && rules[i].dst_len == 0 && rules[i].proto_mask == 8'hff)
          rules.delete(i);
    end else begin
      rules.push_back(rule_any(profile, 16'hffff, take_rule_id(), 1'b0, $urandom));
    end
    if (order_bank_keys(stim, rules, banks, drawn_keys, built)) begin
      $display("bank_order: profile %0d, draw %0d, keys built for its banks %p", profile, draw,
               built);
      keys = {keys, drawn_keys};
      return;
    end
    $display("bank_order: profile %0d, draw %0d leaves a bank without a key, keys built %p",
             profile, draw, built);
    foreach (rules[i]) free_rule_ids.push_back(int'(rules[i].rule_id));
  end
  check(0, $sformatf("bank_order: no draw of profile %0d rules in %0d gives every bank a key",
                     profile, ORDER_DRAWS));
endfunction

// Rules of one profile in precedence order over its banks. A rule stays in
// one bank. The first bank takes high rows and later banks low rows, so that
// only bank order, not row order across banks, gives precedence.
task automatic order_place(ref dnb_rule_t rules[$], input int banks[$], ref int rule_bank[int],
                           output int written);
  int start;
  int cut[$];
  dnb_entry_t entries[$];

  sort_rules(rules);
  order_cuts(rules, banks.size(), cut);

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

  // Overlapping random rules, and a catch-all last in the egress and IPv6
  // profiles, so that a search of another profile's banks would turn misses
  // into hits. IPv4 and egress rules are drawn again until the model gives
  // keys to a rule of each of their banks.
  order_draw(stim, DNB_PROF_IPV4, 120, banks4.size(), rules4, packets);
  order_draw(stim, DNB_PROF_EGRESS, 80, banks_e.size(), rules_e, packets);
  random_rules(stim, DNB_PROF_IPV6, 40, DNB_ROWS - 8, 60, 6, rules6);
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

  // Keys built for the banks, then mixed keys
  check(packets.size() < keys, $sformatf("%0d keys built for the banks, fewer than the %0d keys",
                                         packets.size(), keys));
  stim.mixed_keys(all_rules, keys - packets.size(), 3'b111, packets);
  packets.shuffle();

  // Keys whose winner has a later match in another bank of its profile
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
