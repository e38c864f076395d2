// =============================================================================
// dnb_tests_reencode.svh : re-encode command tests
// =============================================================================

// =============================================================================
// Common steps
// =============================================================================
dnb_reencode_plan re_active;
dnb_counter_host  re_counters;
dnb_rule_t        re_next[int];
int unsigned      re_listed_total;
int unsigned      re_recoded;
int unsigned      re_to_range;
int unsigned      re_to_coded;
int unsigned      re_reranged;

// A buffer address clear of the rings and of every earlier buffer
function automatic bit [39:0] re_buffer_address(int bytes);
  longint unsigned addr;
  longint unsigned cmd_lo;
  longint unsigned cmd_hi;
  longint unsigned cpl_lo;
  longint unsigned cpl_hi;
  bit clash;
  cmd_lo = longint'(ring.cmd_base);
  cmd_hi = cmd_lo + longint'(DNB_CMD_BYTES * ring.cmd_size);
  cpl_lo = longint'(ring.cpl_base);
  cpl_hi = cpl_lo + longint'(DNB_CPL_BYTES * ring.cpl_size);
  do begin
    addr = {24'h0, 8'($urandom_range(1, 254)), $urandom} & ~64'h7f;
    clash = addr < cmd_hi && cmd_lo < addr + longint'(bytes);
    clash |= addr < cpl_hi && cpl_lo < addr + longint'(bytes);
    foreach (ring.buffer_first[i])
      if (addr <= longint'(ring.buffer_last[i]) && longint'(ring.buffer_first[i]) < addr + longint'(bytes))
        clash = 1'b1;
  end while (clash);
  return 40'(addr);
endfunction

// Port field of a rule by index, 0 source and 1 destination
function automatic void re_get(dnb_rule_t r, int field, output bit [15:0] lo,
                               output bit [15:0] hi, output int layer, output int code);
  if (field == 0) begin
    lo = r.src_lo;
    hi = r.src_hi;
    layer = r.src_layer;
    code = r.src_code;
  end else begin
    lo = r.dst_lo;
    hi = r.dst_hi;
    layer = r.dst_layer;
    code = r.dst_code;
  end
endfunction

function automatic dnb_rule_t re_put(dnb_rule_t r, int field, bit [15:0] lo, bit [15:0] hi,
                                     int layer, int code);
  if (field == 0) begin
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
  return r;
endfunction

function automatic int re_max_layer(int profile);
  return profile == DNB_PROF_IPV6 ? 0 : 1;
endfunction

function automatic bit re_live(int id);
  int profile;
  int version;
  int entries;
  return dnb_model_rule_state(id, profile, version, entries) != 0;
endfunction

// Tables of a plan from the model's layering of the live coded ranges and
// the given extra ranges of each field
function automatic void re_layering(dnb_reencode_plan plan, int extra_lo[2][$],
                                    int extra_hi[2][$]);
  int lo[256];
  int hi[256];
  int table_words[128];
  int counts[2];
  for (int f = 0; f < 2; f++) begin
    int n;
    n = 0;
    for (int i = 0; i < extra_lo[f].size() && n < 256; i++) begin
      lo[n] = extra_lo[f][i];
      hi[n] = extra_hi[f][i];
      n++;
    end
    void'(dnb_model_re_layering(f, n, lo, hi, table_words, counts));
    plan.set_field(f, table_words, counts);
  end
endfunction

// Tables loaded into the idle bank by direct access and flipped, with every
// slot written so that none is left from before
task automatic re_direct_tables(dnb_reencode_plan plan);
  bit [31:0] status;
  ring.pause();
  for (int t = 0; t < 4; t++)
    for (int j = 0; j < DNB_SLOTS; j++)
      write_code(t / 2, t % 2, j, j < plan.count[t] ? int'(plan.lo[t][j]) : 0,
                 j < plan.count[t] ? int'(plan.hi[t][j]) : 0, j < plan.count[t]);
  apb.write_ok(DNB_REG_PHASE_CTRL, 32'h1);
  dnb_model_code_flip();
  for (int t = 0; t < 4; t++)
    for (int j = 0; j < DNB_SLOTS; j++)
      dnb_model_code_entry(t / 2, t % 2, j, j < plan.count[t], int'(plan.lo[t][j]),
                           int'(plan.hi[t][j]));
  apb.read_ok(DNB_REG_STATUS, status);
  check(status[DNB_STATUS_PHASE] == 1'(dnb_model_phase()), "STATUS.PHASE after the direct flip");
  ring.phase_tracked = status[DNB_STATUS_PHASE] == 1'(dnb_model_phase());
  re_active = plan;
  ring.resume();
endtask

// Random ranges, a few of them shared by both fields
function automatic void re_random_ranges(dnb_stimulus stim, int count, ref int lo[2][$],
                                         ref int hi[2][$]);
  for (int f = 0; f < 2; f++) begin
    lo[f].delete();
    hi[f].delete();
    for (int i = 0; i < count; i++) begin
      bit [15:0] range_lo;
      bit [15:0] range_hi;
      stim.random_range(range_lo, range_hi);
      lo[f].push_back(int'(range_lo));
      hi[f].push_back(int'(range_hi));
    end
  end
endfunction

// A rule whose port fields are each CODED from the active tables, RANGE or
// ANY, with at most max_entries entries
function automatic dnb_rule_t re_random_rule(dnb_stimulus stim, int profile, int rule_id,
                                             int max_entries, int coded_percent = 45);
  dnb_rule_t r;
  do begin
    r = stim.random_rule(profile, stim.pick(64), rule_id);
    for (int f = 0; f < 2; f++) begin
      int choice;
      choice = stim.pick(100);
      r = re_put(r, f, 16'h0000, 16'hffff, -1, 0);
      if (choice < coded_percent) begin
        int layer;
        int slots;
        layer = stim.pick(re_max_layer(profile) + 1);
        slots = re_active.count[2*f+layer];
        if (slots > 0) begin
          int slot;
          slot = stim.pick(slots);
          r = re_put(r, f, re_active.lo[2*f+layer][slot], re_active.hi[2*f+layer][slot], layer,
                     slot + 1);
        end
      end else if (choice < coded_percent + 35) begin
        bit [15:0] lo;
        bit [15:0] hi;
        do stim.random_range(lo, hi); while (lo == 16'h0000 && hi == 16'hffff);
        r = re_put(r, f, lo, hi, -1, 0);
      end
    end
  end while (rule_expansion(r) > max_entries);
  return r;
endfunction

// INSERT through the ring, the rule kept for traffic only when it is in
task automatic re_insert(dnb_rule_t r);
  int cmd;
  rules_command(DNB_CMD_INSERT, r, cmd);
  if (!re_live(int'(r.rule_id))) rules_known.delete(int'(r.rule_id));
endtask

// New port fields of a listed rule. A CODED field is coded again where the
// new tables hold its range in a layer of its profile, and otherwise or at
// random turns RANGE. A RANGE field turns CODED where its range is in the
// new tables, or at random takes another range.
function automatic dnb_rule_t re_recode(dnb_stimulus stim, dnb_reencode_plan plan, dnb_rule_t r,
                                        int to_coded_percent, int rerange_percent,
                                        int max_entries);
  dnb_rule_t next;
  int attempts;
  attempts = 0;
  do begin
    next = r;
    for (int f = 0; f < 2; f++) begin
      bit [15:0] lo;
      bit [15:0] hi;
      int layer;
      int code;
      int new_layer;
      int new_code;
      bit found;
      re_get(r, f, lo, hi, layer, code);
      found = plan.find(f, lo, hi, re_max_layer(r.profile), new_layer, new_code);
      if (layer >= 0) begin
        if (found && !stim.chance(25)) next = re_put(next, f, lo, hi, new_layer, new_code);
        else next = re_put(next, f, lo, hi, -1, 0);
      end else if (!(lo == 16'h0000 && hi == 16'hffff)) begin
        if (found && stim.chance(to_coded_percent)) begin
          next = re_put(next, f, lo, hi, new_layer, new_code);
        end else if (stim.chance(rerange_percent)) begin
          bit [15:0] new_lo;
          bit [15:0] new_hi;
          do stim.random_range(new_lo, new_hi); while (new_lo == 16'h0000 && new_hi == 16'hffff);
          next = re_put(next, f, new_lo, new_hi, -1, 0);
        end
      end
    end
    attempts++;
  end while (rule_expansion(next) > max_entries && attempts < 20);

  if (rule_expansion(next) > max_entries) next = re_compact(plan, r);
  return next;
endfunction

// Smallest new form of a listed rule: coded fields stay coded where the new
// tables hold their range, and turn RANGE over the same range otherwise
function automatic dnb_rule_t re_compact(dnb_reencode_plan plan, dnb_rule_t r);
  dnb_rule_t next;
  next = r;
  for (int f = 0; f < 2; f++) begin
    bit [15:0] lo;
    bit [15:0] hi;
    int layer;
    int code;
    int new_layer;
    int new_code;
    re_get(r, f, lo, hi, layer, code);
    if (layer < 0) continue;
    if (plan.find(f, lo, hi, re_max_layer(r.profile), new_layer, new_code))
      next = re_put(next, f, lo, hi, new_layer, new_code);
    else next = re_put(next, f, lo, hi, -1, 0);
  end
  return next;
endfunction

// A REENCODE plan: new tables from the model's layering of the live coded
// ranges, new ranges and the ranges of some RANGE fields, then every rule
// that the model says must be listed and a share of the others. re_next
// gets the new form of each listed rule. With keep_tables the ranges of the
// active tables are laid out again as well, so that fewer codes change.
function automatic dnb_reencode_plan re_make_plan(dnb_stimulus stim, int new_ranges,
                                                  int list_percent, int to_coded_percent,
                                                  int rerange_percent, int max_entries,
                                                  bit keep_tables = 1'b0);
  dnb_reencode_plan plan;
  int extra_lo[2][$];
  int extra_hi[2][$];
  int required[1024];
  int required_count;
  bit must[int];
  int ids[$];
  plan = new();
  re_random_ranges(stim, new_ranges, extra_lo, extra_hi);
  if (keep_tables)
    for (int t = 0; t < 4; t++)
      for (int j = 0; j < re_active.count[t]; j++) begin
        extra_lo[t/2].push_back(int'(re_active.lo[t][j]));
        extra_hi[t/2].push_back(int'(re_active.hi[t][j]));
      end
  foreach (rules_known[id]) begin
    if (!re_live(id)) continue;
    for (int f = 0; f < 2; f++) begin
      bit [15:0] lo;
      bit [15:0] hi;
      int layer;
      int code;
      re_get(rules_known[id], f, lo, hi, layer, code);
      if (layer < 0 && !(lo == 16'h0000 && hi == 16'hffff) && stim.chance(to_coded_percent)) begin
        extra_lo[f].push_back(int'(lo));
        extra_hi[f].push_back(int'(hi));
      end
    end
  end
  re_layering(plan, extra_lo, extra_hi);

  // Required rules by the model, from the new tables and their counts. The
  // model reads the tables from its buffer image, which still holds the
  // previous plan's until this one is given to it.
  re_model_buffer(plan);
  required_count = dnb_model_re_required(plan.record(), required);
  for (int i = 0; i < required_count; i++) must[required[i]] = 1'b1;

  re_next.delete();
  foreach (rules_known[id]) begin
    if (!re_live(id)) continue;
    if (must.exists(id) || stim.chance(list_percent)) ids.push_back(id);
  end
  for (int i = 0; i < required_count; i++)
    check(rules_known.exists(required[i]),
          $sformatf("rule %0d that must be listed is known to the test", required[i]));
  ids.shuffle();
  foreach (ids[i]) begin
    dnb_rule_t next;
    next = re_recode(stim, plan, rules_known[ids[i]], to_coded_percent, rerange_percent,
                     max_entries);
    plan.add(ids[i], rule_port_field(next.src_lo, next.src_hi, next.src_layer, next.src_code),
             rule_port_field(next.dst_lo, next.dst_hi, next.dst_layer, next.dst_code));
    re_next[ids[i]] = next;
  end
  plan.buf_addr = re_buffer_address(plan.bytes());
  return plan;
endfunction

// New entries of the listed rules of each profile
function automatic void re_new_entries(dnb_reencode_plan plan, output int need[3]);
  need = '{default: 0};
  foreach (plan.list_id[i])
    need[rules_known[plan.list_id[i]].profile] += rule_expansion(re_next[plan.list_id[i]]);
endfunction

// A plan cut down until the new entries of its listed rules fit the free
// positions of each profile, from the expansion of each new form. In a
// profile over its free positions, listed rules take their smallest new form
// one at a time, then rules listed by choice are left out. Returns 0 when
// the rules that must be listed do not fit even in their smallest forms.
function automatic bit re_fit_plan(dnb_stimulus stim, dnb_reencode_plan plan);
  int need[3];
  int room[3];
  int required[1024];
  int required_count;
  bit must[int];
  int ids[$];
  bit fits;

  for (int profile = 0; profile < 3; profile++) room[profile] = dnb_model_free_rows(profile);
  re_new_entries(plan, need);
  if (need[0] <= room[0] && need[1] <= room[1] && need[2] <= room[2]) return 1'b1;
  re_model_buffer(plan);
  required_count = dnb_model_re_required(plan.record(), required);
  for (int i = 0; i < required_count; i++) must[required[i]] = 1'b1;

  // Smallest forms first
  ids = plan.list_id;
  ids.shuffle();
  foreach (ids[i]) begin
    dnb_rule_t smallest;
    int profile;
    profile = rules_known[ids[i]].profile;
    if (need[profile] <= room[profile]) continue;
    smallest = re_compact(plan, rules_known[ids[i]]);
    if (rule_expansion(smallest) < rule_expansion(re_next[ids[i]])) begin
      need[profile] -= rule_expansion(re_next[ids[i]]) - rule_expansion(smallest);
      re_next[ids[i]] = smallest;
    end
  end

  // Then fewer rules listed by choice
  foreach (ids[i]) begin
    int profile;
    profile = rules_known[ids[i]].profile;
    if (need[profile] <= room[profile] || must.exists(ids[i])) continue;
    need[profile] -= rule_expansion(re_next[ids[i]]);
    re_next.delete(ids[i]);
  end

  // List rebuilt in its order with the forms kept
  ids = plan.list_id;
  plan.list_id.delete();
  plan.list_src.delete();
  plan.list_dst.delete();
  foreach (ids[i]) begin
    dnb_rule_t next;
    if (!re_next.exists(ids[i])) continue;
    next = re_next[ids[i]];
    plan.add(ids[i], rule_port_field(next.src_lo, next.src_hi, next.src_layer, next.src_code),
             rule_port_field(next.dst_lo, next.dst_hi, next.dst_layer, next.dst_code));
  end
  plan.buf_addr = re_buffer_address(plan.bytes());
  fits = need[0] <= room[0] && need[1] <= room[1] && need[2] <= room[2];
  return fits;
endfunction

// Counts of the ways in which listed rules change, for the report
function automatic void re_count_changes(dnb_reencode_plan plan);
  foreach (plan.list_id[i]) begin
    dnb_rule_t old_rule;
    dnb_rule_t new_rule;
    int id;
    id = plan.list_id[i];
    if (!rules_known.exists(id) || !re_next.exists(id)) continue;
    old_rule = rules_known[id];
    new_rule = re_next[id];
    re_listed_total++;
    for (int f = 0; f < 2; f++) begin
      bit [15:0] old_lo;
      bit [15:0] old_hi;
      bit [15:0] new_lo;
      bit [15:0] new_hi;
      int old_layer;
      int new_layer;
      int old_code;
      int new_code;
      re_get(old_rule, f, old_lo, old_hi, old_layer, old_code);
      re_get(new_rule, f, new_lo, new_hi, new_layer, new_code);
      if (old_layer >= 0 && new_layer < 0) re_to_range++;
      else if (old_layer < 0 && new_layer >= 0) re_to_coded++;
      else if (old_layer >= 0 && (old_layer != new_layer || old_code != new_code)) re_recoded++;
      if (old_lo != new_lo || old_hi != new_hi) re_reranged++;
    end
  end
endfunction

// Rules of an OK REENCODE take their new form, and its tables become active
function automatic void re_accept(dnb_reencode_plan plan, int cmd);
  if (cmd < 0 || cmd >= ring.completed) return;
  if (ring.result[cmd].status != DNB_CS_OK) return;
  re_count_changes(plan);
  foreach (plan.list_id[i])
    if (re_next.exists(plan.list_id[i])) rules_known[plan.list_id[i]] = re_next[plan.list_id[i]];
  re_active = plan;
endfunction

// Buffer image of a plan into the model
function automatic void re_model_buffer(dnb_reencode_plan plan);
  for (int t = 0; t < 4; t++)
    for (int j = 0; j < DNB_SLOTS; j += 2)
      dnb_model_re_buffer(32 * t + j / 2, {16'(plan.hi[t][j+1]), 16'(plan.lo[t][j+1]),
                                          16'(plan.hi[t][j]), 16'(plan.lo[t][j])});
  foreach (plan.list_id[i]) begin
    dnb_model_re_buffer(128 + 4 * i, 64'(plan.list_id[i]));
    dnb_model_re_buffer(128 + 4 * i + 1, plan.list_src[i]);
    dnb_model_re_buffer(128 + 4 * i + 2, plan.list_dst[i]);
    dnb_model_re_buffer(128 + 4 * i + 3, 64'h0);
  end
endfunction

// Status of the model for a plan before it is posted, from its buffer image
function automatic int re_model_status(dnb_reencode_plan plan, output int reason);
  int entries;
  re_model_buffer(plan);
  return dnb_model_reencode_check(plan.record(), reason, entries);
endfunction

// Counts of every live rule, read without CLEAR
task automatic re_read_counts(ref longint packets[int], ref longint bytes[int]);
  packets.delete();
  bytes.delete();
  foreach (rules_known[id]) begin
    longint p;
    longint b;
    bit [31:0] status;
    longint start_edge;
    longint end_edge;
    if (!re_live(id)) continue;
    re_counters.read(id, 1'b0, p, b, status, start_edge, end_edge);
    check(status == 0, $sformatf("CNT_STATUS 0x%08h for rule %0d", status, id));
    packets[id] = p;
    bytes[id] = b;
  end
endtask

function automatic void re_report(string name);
  rules_report(name);
  $display("%s: %0d rules listed in OK re-encodes, %0d fields coded again under another code, %0d CODED to RANGE, %0d RANGE to CODED, %0d given another range",
           name, re_listed_total, re_recoded, re_to_range, re_to_coded, re_reranged);
endfunction

function automatic void re_clear_counts();
  re_listed_total = 0;
  re_recoded = 0;
  re_to_range = 0;
  re_to_coded = 0;
  re_reranged = 0;
endfunction

// Each profile brought to the given occupancy, the smallest count of
// positions at or above it. Fillers are rules of one entry whose port fields
// are ANY, so that no new table requires them to be listed and they add no
// range to the tables. A profile above the count loses fillers, and one
// below it gains new ones.
int re_fillers[int];

task automatic re_fill_profiles(dnb_stimulus stim, int occupancy, int max_entries);
  for (int profile = 0; profile < 3; profile++) begin
    int size;
    int attempts;
    int added;
    int removed;
    int ids[$];
    size = rules_profile_size(profile);
    attempts = 0;
    added = 0;
    removed = 0;

    // Trim
    foreach (re_fillers[id]) if (re_fillers[id] == profile && re_live(id)) ids.push_back(id);
    ids.shuffle();
    foreach (ids[i]) begin
      dnb_rule_t r;
      int cmd;
      if (100 * (size - dnb_model_free_rows(profile) - 1) < occupancy * size) break;
      r = rule_any(profile, 0, ids[i], 1'b0, 32'h0);
      rules_command(DNB_CMD_DELETE, r, cmd);
      rules_expect(cmd, DNB_CS_OK, DNB_CR_NONE, $sformatf("DELETE of filler %0d", ids[i]));
      rules_known.delete(ids[i]);
      re_fillers.delete(ids[i]);
      removed++;
    end

    // Fill
    while (100 * (size - dnb_model_free_rows(profile)) < occupancy * size && attempts < 4 * size) begin
      dnb_rule_t r;
      r = re_random_rule(stim, profile, take_rule_id(), max_entries, 0);
      r = re_put(re_put(r, 0, 16'h0000, 16'hffff, -1, 0), 1, 16'h0000, 16'hffff, -1, 0);
      attempts++;
      re_insert(r);
      if (re_live(int'(r.rule_id))) begin
        re_fillers[int'(r.rule_id)] = profile;
        added++;
      end
    end
    $display("reencode_random: profile %0d at %0d of %0d positions, %0d fillers added and %0d deleted",
             profile, size - dnb_model_free_rows(profile), size, added, removed);
  end
endtask

// =============================================================================
// reencode_random
// =============================================================================
// Random rules of every profile, then rounds of one REENCODE each, with a
// refused variant of the list first in some rounds, and a rule command
// posted behind the REENCODE so that its fetch meets the sequence. The last
// round runs without traffic so that the counters can be compared.
task automatic test_reencode_random();
  dnb_stimulus stim;
  dnb_reencode_plan plan;
  int lo[2][$];
  int hi[2][$];
  int rounds;
  int rules;
  int max_entries;
  int ok_rounds;
  int no_slot_rounds;
  int variants;
  int cmd;
  longint packets_before[int];
  longint bytes_before[int];
  longint packets_after[int];
  longint bytes_after[int];
  int counted;
  int occupancy;
  bit fitted;

  stim = new();
  shuffle_rule_ids();
  re_clear_counts();
  rounds = plusarg_int("ROUNDS", 5);
  rules = plusarg_int("RULES", 36);
  max_entries = plusarg_int("MAX_ENTRIES", 8);
  occupancy = plusarg_int("OCCUPANCY", 0);
  re_counters = new(apb, kif);
  rules_setup(16'hfa55);
  rules_place_check();
  axi.ready_percent = 70;
  axi.valid_percent = 70;
  axi.stall_percent = 1;
  axi.stall_max = 100;

  // Tables from the model's layering of random ranges
  plan = new();
  re_random_ranges(stim, 24, lo, hi);
  re_layering(plan, lo, hi);
  re_direct_tables(plan);
  rules_traffic_start(stim);

  // Rules of the three profiles
  for (int n = 0; n < rules; n++) begin
    int profile;
    profile = n % 3;
    re_insert(re_random_rule(stim, profile, take_rule_id(), max_entries));
  end
  check(rules_known.size() >= rules / 2, $sformatf("%0d of %0d rules inserted", rules_known.size(), rules));
  re_fillers.delete();

  ok_rounds = 0;
  no_slot_rounds = 0;
  variants = stim.pick(4);
  for (int round = 0; round < rounds; round++) begin
    int status;
    int reason;
    int behind;
    int attempts;
    bit quiet;
    quiet = round == rounds - 1;
    attempts = 0;

    // Every round at the occupancy, since an OK REENCODE retires old entries
    // for new ones of another count and the command behind it may add a rule
    if (occupancy > 0) re_fill_profiles(stim, occupancy, max_entries);

    // At occupancy, after 20 plans that do not fit, the active ranges are
    // laid out again with one new range in each field, and in the last 4 with
    // none, so that fewer rules must be listed
    do begin
      if (occupancy > 0) begin
        if (attempts < 20)
          plan = re_make_plan(stim, 1 + stim.pick(3), 2, 10, 20, max_entries);
        else plan = re_make_plan(stim, attempts < 36 ? 1 : 0, 2, 0, 20, max_entries, 1'b1);
        fitted = re_fit_plan(stim, plan);
      end else begin
        plan = re_make_plan(stim, 6 + stim.pick(10), 30, 40, 20, max_entries);
      end
      status = re_model_status(plan, reason);
      attempts++;
    end while (status != DNB_CS_OK && attempts < (occupancy > 0 ? 40 : 5));
    if (occupancy > 0) begin
      int need[3];
      re_new_entries(plan, need);
      $display("reencode_random: round %0d, new entries %0d %0d %0d for free positions %0d %0d %0d after %0d plans",
               round, need[0], need[1], need[2], dnb_model_free_rows(0), dnb_model_free_rows(1),
               dnb_model_free_rows(2), attempts);
      check(fitted, $sformatf("round %0d: no plan whose new entries fit in %0d draws", round,
                              attempts));
      check(status == DNB_CS_OK, $sformatf("round %0d: no plan whose new entries fit (status %0d)",
                                          round, status));
      for (int profile = 0; profile < 3; profile++)
        check(100 * (rules_profile_size(profile) - dnb_model_free_rows(profile)) >=
              occupancy * rules_profile_size(profile),
              $sformatf("round %0d: profile %0d at %0d of %0d positions, below %0d%%", round,
                        profile, rules_profile_size(profile) - dnb_model_free_rows(profile),
                        rules_profile_size(profile), occupancy));
    end
    $display("reencode_random: round %0d, %0d listed, layer counts %0d %0d %0d %0d, model status %0d reason %0d",
             round, plan.list_id.size(), plan.count[0], plan.count[1], plan.count[2],
             plan.count[3], status, reason);

    // A refused variant first: a required rule left out, a repeat, an
    // unknown rule ID, or a listed rule given 900 entries, more than any
    // profile has free rows. Each variant is made from a plan that the model
    // accepts, so that the refusal is the one that the variant builds.
    if (stim.chance(60) && plan.list_id.size() > 0 && status == DNB_CS_OK) begin
      dnb_reencode_plan bad;
      int kind;
      int unknown;
      int bad_status;
      int bad_reason;
      int want_status;
      int want_reason;
      bad = plan.copy();
      kind = variants % 4;
      variants++;
      if (kind == 0) begin
        int required[1024];
        int n;
        n = dnb_model_re_required(bad.record(), required);
        if (n > 0) begin
          foreach (bad.list_id[i])
            if (bad.list_id[i] == required[0]) begin
              bad.list_id.delete(i);
              bad.list_src.delete(i);
              bad.list_dst.delete(i);
              break;
            end
        end else kind = 1;
      end
      if (kind == 1) begin
        bad.add(bad.list_id[0], bad.list_src[0], bad.list_dst[0]);
      end else if (kind == 2) begin
        do unknown = stim.pick(DNB_ENTRIES); while (re_live(unknown));
        bad.add(unknown, port_field_word(DNB_PM_ANY, '0, '0, 1'b0, '0),
                port_field_word(DNB_PM_ANY, '0, '0, 1'b0, '0));
      end else if (kind == 3) begin
        bad.list_src[0] = port_field_word(DNB_PM_RANGE, 16'd1, 16'd65534, 1'b0, '0);
        bad.list_dst[0] = port_field_word(DNB_PM_RANGE, 16'd1, 16'd65534, 1'b0, '0);
      end
      bad.buf_addr = re_buffer_address(bad.bytes());
      bad_status = re_model_status(bad, bad_reason);
      want_status = kind == 3 ? DNB_CS_TABLE_FULL : DNB_CS_MALFORMED;
      want_reason = kind == 3 ? DNB_CR_NONE : kind == 0 ? DNB_CR_LIST_MISSING :
          kind == 1 ? DNB_CR_LIST_REPEAT : DNB_CR_LIST_UNKNOWN;
      check(bad_status == want_status && bad_reason == want_reason,
            $sformatf("round %0d variant %0d: model status %0d reason %0d, the variant is built for %0d reason %0d",
                      round, kind, bad_status, bad_reason, want_status, want_reason));
      ring.post_reencode(bad, cmd);
      ring.collect(cmd + 1);
      rules_expect(cmd, 4'(bad_status), 8'(bad_reason),
                   $sformatf("round %0d refused variant %0d", round, kind));
    end

    if (quiet) begin
      rules_traffic_stop();
      re_read_counts(packets_before, bytes_before);
    end

    // The REENCODE with a command behind it
    ring.post_reencode(plan, cmd);
    behind = -1;
    if (!quiet && stim.chance(60)) begin
      dnb_rule_t r;
      r = re_random_rule(stim, stim.pick(3), take_rule_id(), max_entries, 0);
      ring.post(rule_record(DNB_CMD_INSERT, r), behind);
      rules_known[int'(r.rule_id)] = r;
    end
    ring.collect(behind >= 0 ? behind + 1 : cmd + 1);
    if (behind >= 0 && !re_live(int'(ring.record[behind][DNB_CMDF_RULE_ID+:10])))
      rules_known.delete(int'(ring.record[behind][DNB_CMDF_RULE_ID+:10]));
    // A NO_SLOT is compared with the placement model's by the ring host
    if (status == DNB_CS_OK && cmd < ring.completed && ring.model_status[cmd] == DNB_CS_NO_SLOT)
      no_slot_rounds++;
    else rules_expect(cmd, 4'(status), 8'(reason), $sformatf("round %0d REENCODE", round));
    if (occupancy > 0)
      rules_expect(cmd, DNB_CS_OK, DNB_CR_NONE, $sformatf("round %0d REENCODE at %0d%% occupancy",
                                                           round, occupancy));
    if (ring.result[cmd].status == DNB_CS_OK) ok_rounds++;
    re_accept(plan, cmd);

    // No counter cleared or counted by the sequence
    if (quiet) begin
      re_read_counts(packets_after, bytes_after);
      counted = 0;
      foreach (packets_before[id]) begin
        if (packets_before[id] > 0) counted++;
        check(packets_after.exists(id) && packets_after[id] == packets_before[id] &&
              bytes_after[id] == bytes_before[id],
              $sformatf("rule %0d counts %0d packets %0d bytes before the REENCODE, %0d and %0d after",
                        id, packets_before[id], bytes_before[id],
                        packets_after.exists(id) ? packets_after[id] : -1,
                        bytes_after.exists(id) ? bytes_after[id] : -1));
      end
      check(counted > 0, "some rule had counted hits before the quiet REENCODE");
      rules_traffic_start(stim);
      repeat (500) @(posedge clk);
    end
  end

  // Every rule deleted, after which every key misses, so no entry of an
  // old or new version may be left behind
  begin
    int ids[$];
    foreach (rules_known[id]) if (re_live(id)) ids.push_back(id);
    foreach (ids[i]) begin
      dnb_rule_t r;
      r = rule_any(rules_known[ids[i]].profile, 0, ids[i], 1'b0, 32'h0);
      rules_command(DNB_CMD_DELETE, r, cmd);
      rules_expect(cmd, DNB_CS_OK, DNB_CR_NONE, $sformatf("DELETE of rule %0d", ids[i]));
    end
    repeat (500) @(posedge clk);
    foreach (ids[i]) rules_known.delete(ids[i]);
  end

  ring.collect_all();
  ring.check_cpl_prod();
  rules_traffic_stop();
  sb.settle();
  re_report("reencode_random");
  $display("reencode_random: %0d of %0d REENCODE commands OK, %0d NO_SLOT", ok_rounds, rounds,
           no_slot_rounds);
  check(2 * ok_rounds >= rounds, $sformatf("%0d of %0d REENCODE commands completed with OK, at least half must",
                                          ok_rounds, rounds));
  check(re_to_range > 0 || re_to_coded > 0, "some field changed between CODED and RANGE");
  check(re_recoded > 0, "some CODED field took another code");
  check(sb.window_keys > 0, "keys were accepted inside command windows");
endtask

// =============================================================================
// reencode_flip_full
// =============================================================================
// Coded IPv4 rules on ranges that keep their bounds while their codes move,
// so that every key has the same answer under both tables, and a few rules
// that take another range, so that the old and new answers differ. A key is
// offered in every cycle. STATUS.PHASE is polled through each REENCODE to
// find the flip, and the keys accepted before it that were still in the
// pipeline are counted.
task automatic test_reencode_flip_full();
  dnb_stimulus stim;
  dnb_reencode_plan plan;
  int lo[2][$];
  int hi[2][$];
  int flips;
  int ok_flips;
  int min_in_flight;
  int cmd;

  stim = new();
  shuffle_rule_ids();
  re_clear_counts();
  flips = plusarg_int("FLIPS", 4);
  re_counters = new(apb, kif);
  rules_setup(16'h0055);
  rules_place_check();
  drv.log_accepts = 1'b1;

  plan = new();
  re_random_ranges(stim, 12, lo, hi);
  re_layering(plan, lo, hi);
  re_direct_tables(plan);
  rules_traffic_start(stim);

  for (int n = 0; n < 24; n++)
    re_insert(re_random_rule(stim, DNB_PROF_IPV4, take_rule_id(), 6, n < 18 ? 90 : 0));

  ok_flips = 0;
  min_in_flight = 1 << 30;
  for (int round = 0; round < flips; round++) begin
    bit [31:0] status;
    longint start;
    longint previous;
    longint now;
    bit phase_before;
    bit seen;
    int in_flight;
    int attempts;
    bit no_slot;
    int model_status;
    int reason;

    // New ranges shift the codes of the live ones. RANGE fields stay RANGE,
    // and one listed RANGE field in four takes another range.
    attempts = 0;
    do begin
      plan = re_make_plan(stim, 4 + stim.pick(6), 40, 0, 25, 6);
      model_status = re_model_status(plan, reason);
      attempts++;
    end while (model_status != DNB_CS_OK && attempts < 5);
    apb.read_ok(DNB_REG_STATUS, status);
    phase_before = status[DNB_STATUS_PHASE];
    check(phase_before == 1'(dnb_model_phase()),
          $sformatf("flip %0d: STATUS.PHASE %0b before the REENCODE, model phase %0d", round,
                    phase_before, dnb_model_phase()));
    ring.post_reencode(plan, cmd);

    // Poll until the phase toggles or the completion is in
    seen = 1'b0;
    start = kif.cycle;
    previous = kif.cycle;
    now = kif.cycle;
    while (!ring.completion_ready() && kif.cycle - start < 200000) begin
      apb.read_ok(DNB_REG_STATUS, status);
      if (status[DNB_STATUS_PHASE] != phase_before) begin
        seen = 1'b1;
        now = kif.cycle;
        break;
      end
      previous = kif.cycle;
    end
    ring.collect(cmd + 1);
    no_slot = model_status == DNB_CS_OK && cmd < ring.completed &&
              ring.model_status[cmd] == DNB_CS_NO_SLOT;
    if (!no_slot) rules_expect(cmd, 4'(model_status), 8'(reason), $sformatf("flip %0d REENCODE", round));
    if (ring.result[cmd].status == DNB_CS_OK) ok_flips++;
    re_accept(plan, cmd);

    // A read completed on edge e shows the register as edges before e left
    // it, so the flip lies on an edge from previous to now - 1. Keys
    // accepted before previous whose results come after now were in the
    // pipeline at the flip.
    check(seen == !no_slot, $sformatf("flip %0d: STATUS.PHASE %0s before the completion", round,
                                      seen ? "toggled" : "did not toggle"));
    if (seen) begin
      in_flight = drv.accepted_between(now - RESULT_LATENCY + 1, previous - 1);
      $display("reencode_flip_full: flip %0d between edges %0d and %0d, %0d keys of the old phase in flight",
               round, previous, now, in_flight);
      if (in_flight < min_in_flight) min_in_flight = in_flight;
    end
    drv.accept_log.delete();
  end

  ring.collect_all();
  rules_traffic_stop();
  sb.settle();
  re_report("reencode_flip_full");
  check(2 * ok_flips >= flips, $sformatf("%0d of %0d REENCODE commands completed with OK, at least half must",
                                        ok_flips, flips));
  check(min_in_flight >= 4 && min_in_flight < (1 << 30),
        $sformatf("at least four keys of the old phase in flight at every flip (fewest %0d)",
                  min_in_flight));
  check(re_reranged > 0, "some listed rule took another range, so the old and new answers differ");
  check(sb.new_answers > 0, "some key inside a window showed the new table");
endtask

// =============================================================================
// review_r4
// =============================================================================
// Rule A is modified, which leaves its first action word at the other
// version, and rule B is deleted and inserted again with another action,
// which leaves B's old action word at the version that it gets next. A
// REENCODE that lists both must give each its own action at the new
// version. Keys that hit A and B are offered throughout, and the action
// words are then read back at the versions that the model gives.
task automatic test_review_r4();
  dnb_stimulus stim;
  dnb_reencode_plan plan;
  dnb_rule_t rule_a;
  dnb_rule_t rule_b;
  int lo[2][$];
  int hi[2][$];
  int cmd;
  int id_a;
  int id_b;

  stim = new();
  shuffle_rule_ids();
  re_clear_counts();
  rules_setup(16'h5555);

  // One source range at slot 0 of layer 0
  plan = new();
  lo[0] = '{1000};
  hi[0] = '{1999};
  lo[1].delete();
  hi[1].delete();
  re_layering(plan, lo, hi);
  re_direct_tables(plan);
  rules_traffic_start(stim);

  id_a = take_rule_id();
  id_b = take_rule_id();
  rule_a = rule_any(DNB_PROF_IPV4, 10, id_a, 1'b0, 32'hA000_0001);
  rule_a = re_put(rule_a, 0, 16'd1000, 16'd1999, 0, 1);
  rule_a.proto_value = 8'd6;
  rule_a.proto_mask = 8'h00;
  rule_b = rule_any(DNB_PROF_IPV4, 20, id_b, 1'b0, 32'hB000_0001);
  rule_b = re_put(rule_b, 0, 16'd1000, 16'd1999, 0, 1);
  rule_b.proto_value = 8'd17;
  rule_b.proto_mask = 8'h00;

  rules_command(DNB_CMD_INSERT, rule_a, cmd);
  rules_expect(cmd, DNB_CS_OK, DNB_CR_NONE, "INSERT A");
  rule_a.action = 32'hA000_0002;
  rules_command(DNB_CMD_MODIFY, rule_a, cmd);
  rules_expect(cmd, DNB_CS_OK, DNB_CR_NONE, "MODIFY A with a new action");

  rules_command(DNB_CMD_INSERT, rule_b, cmd);
  rules_expect(cmd, DNB_CS_OK, DNB_CR_NONE, "INSERT B");
  rules_command(DNB_CMD_DELETE, rule_b, cmd);
  rules_expect(cmd, DNB_CS_OK, DNB_CR_NONE, "DELETE B");
  rule_b.action = 32'hB000_0002;
  rules_command(DNB_CMD_INSERT, rule_b, cmd);
  rules_expect(cmd, DNB_CS_OK, DNB_CR_NONE, "INSERT B again with a new action");
  repeat (500) @(posedge clk);

  // A new range ahead of the old one moves its code to 2
  for (int round = 0; round < 2; round++) begin
    int status;
    int reason;
    plan = new();
    if (round == 0) begin
      lo[0] = '{100, 1000};
      hi[0] = '{199, 1999};
    end else begin
      lo[0] = '{1000};
      hi[0] = '{1999};
    end
    re_layering(plan, lo, hi);
    rule_a = re_put(rules_known[id_a], 0, 16'd1000, 16'd1999, 0, round == 0 ? 2 : 1);
    rule_b = re_put(rules_known[id_b], 0, 16'd1000, 16'd1999, 0, round == 0 ? 2 : 1);
    re_next.delete();
    re_next[id_a] = rule_a;
    re_next[id_b] = rule_b;
    plan.add(id_a, rule_port_field(rule_a.src_lo, rule_a.src_hi, rule_a.src_layer, rule_a.src_code),
             rule_port_field(rule_a.dst_lo, rule_a.dst_hi, rule_a.dst_layer, rule_a.dst_code));
    plan.add(id_b, rule_port_field(rule_b.src_lo, rule_b.src_hi, rule_b.src_layer, rule_b.src_code),
             rule_port_field(rule_b.dst_lo, rule_b.dst_hi, rule_b.dst_layer, rule_b.dst_code));
    plan.buf_addr = re_buffer_address(plan.bytes());
    status = re_model_status(plan, reason);
    check(status == DNB_CS_OK, $sformatf("round %0d: the model accepts the REENCODE (status %0d reason %0d)",
                                         round, status, reason));
    ring.post_reencode(plan, cmd);
    ring.collect(cmd + 1);
    rules_expect(cmd, DNB_CS_OK, DNB_CR_NONE, $sformatf("round %0d REENCODE of A and B", round));
    re_accept(plan, cmd);
    repeat (500) @(posedge clk);

    // Action words at the versions that the model gives, read with the
    // engine paused
    rules_traffic_stop();
    ring.pause();
    for (int k = 0; k < 2; k++) begin
      int id;
      int profile;
      int version;
      int entries;
      bit [31:0] cmd_word;
      bit [31:0] data;
      id = k == 0 ? id_a : id_b;
      void'(dnb_model_rule_state(id, profile, version, entries));
      cmd_word = '0;
      cmd_word[DNB_ACMD_ADDR+:11] = {1'(version), 10'(id)};
      apb.write_ok(DNB_REG_ACTION_CMD, cmd_word);
      apb.read_ok(DNB_REG_ACTION_DATA, data);
      check(data == rules_known[id].action,
            $sformatf("round %0d: action word of rule %0d at version %0d is 0x%08h, the rule's action 0x%08h",
                      round, id, version, data, rules_known[id].action));
    end
    ring.resume();
    rules_traffic_start(stim);
    repeat (500) @(posedge clk);
  end

  ring.collect_all();
  rules_traffic_stop();
  sb.settle();
  re_report("review_r4");
  check(sb.hits > 0, "keys hit the rules");
endtask
