// =============================================================================
// dnb_tests_place.svh : placement guarantee tests against the placement model
// =============================================================================

// =============================================================================
// Common steps
// =============================================================================
// Array row of each position of a profile, the even row for IPv6
function automatic void place_position_rows(int profile, ref int rows[$]);
  rows.delete();
  for (int b = 0; b < DNB_BANKS; b++) begin
    if (cfg_bank_bind[2*b+:2] != 2'(profile + 1)) continue;
    if (profile == DNB_PROF_IPV6 && b % 2 == 1) continue;
    for (int r = 0; r < DNB_ROWS; r++) rows.push_back(b * DNB_ROWS + r);
  end
endfunction

// Rule ID at each position in the placement model, -1 where free
function automatic void place_owners(int profile, ref int owners[$]);
  int rows[$];
  place_position_rows(profile, rows);
  owners.delete();
  foreach (rows[p]) begin
    int rule_id;
    int version;
    int owner;
    owner = -1;
    if (dnb_pm_row(rows[p], rule_id, version) != PLACE_FREE) owner = rule_id;
    if (profile == DNB_PROF_IPV6 && dnb_pm_row(rows[p] + DNB_ROWS, rule_id, version) != PLACE_FREE)
      owner = rule_id;
    owners.push_back(owner);
  end
endfunction

function automatic bit place_entries_overlap(bit [319:0] value_a, bit [319:0] mask_a,
                                             bit [319:0] value_b, bit [319:0] mask_b);
  return ((value_a ^ value_b) & ~mask_a & ~mask_b) == '0;
endfunction

// Whether a live rule has an entry that overlaps the given one
function automatic bit place_rule_overlaps(int rule_id, bit [319:0] value, bit [319:0] mask);
  bit [319:0] values[$];
  bit [319:0] masks[$];
  dnb_record_t rec;
  rec = ring.pm.live_record[rule_id];
  dnb_place_mirror::record_entries(rec, rec[DNB_CMDF_SRC_FIELD+:64], rec[DNB_CMDF_DST_FIELD+:64],
                                   -1, values, masks);
  foreach (values[i]) if (place_entries_overlap(value, mask, values[i], masks[i])) return 1'b1;
  return 1'b0;
endfunction

// Fewest free positions in the window of any entry of an INSERT record,
// from the model's rows. A position counts as overlapping when the rule
// there has any entry that overlaps, which can only narrow a window, so a
// count of at least E means that every entry finds a free position without
// a move. bounded is set when some window has entries at both ends, and
// touched when some entry overlaps a live rule.
function automatic int place_window_free(dnb_record_t rec, output bit bounded,
                                         output bit touched);
  bit [319:0] values[$];
  bit [319:0] masks[$];
  int owners[$];
  int profile;
  int rule_id;
  int prio;
  int fewest;
  bit precede[int];

  profile = int'(rec[DNB_CMDF_PROFILE+:2]);
  rule_id = int'(rec[DNB_CMDF_RULE_ID+:10]);
  prio = int'(rec[DNB_CMDF_PRIORITY+:16]);
  dnb_place_mirror::record_entries(rec, rec[DNB_CMDF_SRC_FIELD+:64], rec[DNB_CMDF_DST_FIELD+:64],
                                   -1, values, masks);
  place_owners(profile, owners);
  bounded = 1'b0;
  touched = 1'b0;
  fewest = owners.size();
  foreach (owners[p]) begin
    int other;
    other = owners[p];
    if (other < 0 || precede.exists(other)) continue;
    if (!ring.pm.live_record.exists(other)) begin
      check(0, $sformatf("rule %0d in the model is not live", other));
      precede[other] = 1'b0;
      continue;
    end
    precede[other] = int'(ring.pm.live_record[other][DNB_CMDF_PRIORITY+:16]) < prio ||
        (int'(ring.pm.live_record[other][DNB_CMDF_PRIORITY+:16]) == prio && other < rule_id);
  end

  foreach (values[i]) begin
    bit overlap[int];
    int hi;
    int lo;
    int free;
    hi = -1;
    lo = owners.size();
    foreach (owners[p]) begin
      int other;
      other = owners[p];
      if (other < 0 || other == rule_id) continue;
      if (!overlap.exists(other)) overlap[other] = place_rule_overlaps(other, values[i], masks[i]);
      if (!overlap[other]) continue;
      touched = 1'b1;
      if (precede[other]) hi = p;
      else if (lo == owners.size()) lo = p;
    end
    free = 0;
    for (int p = hi + 1; p < lo; p++) if (owners[p] < 0) free++;
    if (hi >= 0 && lo < owners.size() && free > 0) bounded = 1'b1;
    if (free < fewest) fewest = free;
  end
  return fewest;
endfunction

// One INSERT, completed, with its status, ENTRIES and MOVES
task automatic place_insert(dnb_rule_t r, output int cmd);
  rules_command(DNB_CMD_INSERT, r, cmd);
  if (!re_live(int'(r.rule_id))) rules_known.delete(int'(r.rule_id));
endtask

// A rule whose destination is one /16 of the given first octet, so that
// rules of another octet never overlap it
function automatic dnb_rule_t place_rule_in(dnb_stimulus stim, int profile, int rule_id,
                                            int octet, int pool, int max_entries);
  dnb_rule_t r;
  do begin
    r = rules_random_rule(stim, profile, rule_id, stim.pick(3), 1'b0);
  end while (rule_expansion(r) > max_entries);
  r.dst_addr = '0;
  if (profile == DNB_PROF_IPV6) begin
    r.dst_addr[127:112] = {8'(octet), 8'(stim.pick(pool))};
    r.dst_len = 16;
  end else begin
    r.dst_addr[31:16] = {8'(octet), 8'(stim.pick(pool))};
    r.dst_len = 16;
  end
  // The egress key carries no address of an IPv6 packet
  r.ipver_value = 1'b0;
  r.ipver_mask = profile == DNB_PROF_EGRESS ? 1'b0 : 1'b1;
  return r;
endfunction

// =============================================================================
// place_window
// =============================================================================
// A rule between two rules that it overlaps, with a free position between
// them, then random rules into two banks. Every insert whose entries' windows
// each hold at least E free positions must be placed without a move, and
// every command is compared with the placement model.
task automatic test_place_window();
  dnb_stimulus stim;
  dnb_rule_t first;
  dnb_rule_t spacer;
  dnb_rule_t last;
  dnb_rule_t middle;
  int rules;
  int cmd;
  int cases;
  int bounded_cases;
  int fewest;
  bit bounded;
  bit touched;

  stim = new();
  shuffle_rule_ids();
  rules = plusarg_int("RULES", 80);
  rules_setup(16'h0005);
  rules_place_check();
  rules_traffic_start(stim);
  cases = 0;
  bounded_cases = 0;

  // Two rules on the same keys with a spacer between them in precedence,
  // which overlaps neither and is deleted again, so that a free position
  // is left between them, then a rule between them on the same keys
  first = rule_any(DNB_PROF_IPV4, 10, take_rule_id(), 1'b0, 32'h0000_0a01);
  first.proto_value = 8'd6;
  first.proto_mask = 8'h00;
  spacer = first;
  spacer.rule_id = 10'(take_rule_id());
  spacer.prio = 16'd20;
  spacer.proto_value = 8'd17;
  spacer.action = 32'h0000_0a04;
  last = first;
  last.rule_id = 10'(take_rule_id());
  last.prio = 16'd30;
  last.action = 32'h0000_0a03;
  middle = first;
  middle.rule_id = 10'(take_rule_id());
  middle.prio = 16'd20;
  middle.action = 32'h0000_0a02;
  place_insert(first, cmd);
  rules_expect(cmd, DNB_CS_OK, DNB_CR_NONE, "first rule");
  place_insert(spacer, cmd);
  rules_expect(cmd, DNB_CS_OK, DNB_CR_NONE, "spacer rule");
  place_insert(last, cmd);
  rules_expect(cmd, DNB_CS_OK, DNB_CR_NONE, "last rule");
  rules_command(DNB_CMD_DELETE, spacer, cmd);
  rules_known.delete(int'(spacer.rule_id));
  rules_expect(cmd, DNB_CS_OK, DNB_CR_NONE, "DELETE of the spacer rule");
  fewest = place_window_free(rule_record(DNB_CMD_INSERT, middle), bounded, touched);
  check(bounded && fewest >= rule_expansion(middle),
        $sformatf("the middle rule's window lies between both rules with %0d free positions (bounded %0b)",
                  fewest, bounded));
  place_insert(middle, cmd);
  rules_expect(cmd, DNB_CS_OK, DNB_CR_NONE, "middle rule");
  check(ring.result[cmd].moves == 0, $sformatf("middle rule placed with %0d moves",
                                               ring.result[cmd].moves));
  check(ring.model_status[cmd] == DNB_CS_OK && ring.pm.moves == 0,
        $sformatf("middle rule: the placement model gives status %0d with %0d moves",
                  ring.model_status[cmd], ring.pm.moves));
  if (bounded && fewest >= rule_expansion(middle)) begin
    cases++;
    bounded_cases++;
  end

  // Random rules, each checked where its windows hold room
  for (int n = 0; n < rules; n++) begin
    dnb_rule_t r;
    dnb_record_t rec;
    int entries;
    do r = rules_random_rule(stim, DNB_PROF_IPV4, take_rule_id(), stim.pick(3), 1'b0);
    while (rule_expansion(r) > 8);
    entries = rule_expansion(r);
    if (entries > dnb_model_free_rows(DNB_PROF_IPV4)) break;
    rec = rule_record(DNB_CMD_INSERT, r);
    fewest = place_window_free(rec, bounded, touched);
    place_insert(r, cmd);
    if (fewest < entries) continue;
    cases++;
    if (bounded) bounded_cases++;
    check(ring.result[cmd].status == DNB_CS_OK && ring.result[cmd].moves == 0,
          $sformatf("rule %0d of %0d entries with %0d free positions in each window: status %0d, %0d moves",
                    r.rule_id, entries, fewest, ring.result[cmd].status, ring.result[cmd].moves));
    check(ring.model_status[cmd] == DNB_CS_OK && ring.pm.moves == 0,
          $sformatf("rule %0d of %0d entries with %0d free positions in each window: the placement model gives status %0d with %0d moves",
                    r.rule_id, entries, fewest, ring.model_status[cmd], ring.pm.moves));
  end
  rules_traffic_stop();
  sb.settle();
  rules_report("place_window");
  $display("place_window: %0d inserts with room in every window, %0d of them between two overlapping entries",
           cases, bounded_cases);
  check(cases > rules / 4, $sformatf("only %0d inserts had room in every window", cases));
  check(bounded_cases >= 2, $sformatf("only %0d inserts had a window between two overlapping entries",
                                      bounded_cases));
endtask

// =============================================================================
// place_no_overlap
// =============================================================================
// A profile filled until it has exactly E free positions, then a rule of E
// entries that overlaps none of its rules, which must be placed without a
// move. IPv4 in one bank with four free positions, and IPv6 in one pair
// with one free pair.
task automatic place_fill_to(dnb_stimulus stim, int profile, int free_left, int octet);
  int cmd;
  int filler;
  filler = 0;

  // Random rules that overlap each other, then single entries of their own
  while (dnb_model_free_rows(profile) > free_left + 8) begin
    dnb_rule_t r;
    r = place_rule_in(stim, profile, take_rule_id(), octet, 4, 8);
    place_insert(r, cmd);
  end
  while (dnb_model_free_rows(profile) > free_left) begin
    dnb_rule_t r;
    r = rule_any(profile, 100 + stim.pick(100), take_rule_id(), 1'b0, $urandom);
    r.dst_addr = '0;
    if (profile == DNB_PROF_IPV6) r.dst_addr[127:104] = {8'(octet + 1), 16'(filler)};
    else r.dst_addr[31:8] = {8'(octet + 1), 16'(filler)};
    r.dst_len = 24;
    filler++;
    place_insert(r, cmd);
    check(ring.result[cmd].status == DNB_CS_OK,
          $sformatf("filler of one entry that overlaps nothing: status %0d", ring.result[cmd].status));
    if (ring.result[cmd].status != DNB_CS_OK) break;
  end
endtask

task automatic place_lone_rule(dnb_stimulus stim, int profile, int entries, int octet,
                               string what);
  dnb_rule_t r;
  dnb_record_t rec;
  bit bounded;
  bit touched;
  int cmd;
  r = rule_any(profile, stim.pick(200), take_rule_id(), 1'b0, 32'h0000_0e00 + 32'(profile));
  r.dst_addr = '0;
  if (profile == DNB_PROF_IPV6) r.dst_addr[127:112] = {8'(octet), 8'd0};
  else r.dst_addr[31:16] = {8'(octet), 8'd0};
  r.dst_len = 16;
  if (entries == 4) begin
    r.src_lo = 16'd1;
    r.src_hi = 16'd6;
  end
  check(rule_expansion(r) == entries, $sformatf("%s: %0d entries", what, rule_expansion(r)));
  rec = rule_record(DNB_CMD_INSERT, r);
  void'(place_window_free(rec, bounded, touched));
  check(!touched, $sformatf("%s: the rule overlaps no live rule", what));
  check(dnb_model_free_rows(profile) == entries,
        $sformatf("%s: %0d free positions before the insert, %0d wanted", what,
                  dnb_model_free_rows(profile), entries));
  place_insert(r, cmd);
  rules_expect(cmd, DNB_CS_OK, DNB_CR_NONE, what);
  check(ring.model_status[cmd] == DNB_CS_OK && ring.pm.moves == 0,
        $sformatf("%s: the placement model gives status %0d with %0d moves", what,
                  ring.model_status[cmd], ring.pm.moves));
  check(ring.result[cmd].entries == 10'(entries) && ring.result[cmd].moves == 0,
        $sformatf("%s: ENTRIES %0d MOVES %0d", what, ring.result[cmd].entries,
                  ring.result[cmd].moves));
  check(dnb_model_free_rows(profile) == 0, $sformatf("%s: profile full afterwards", what));
endtask

task automatic test_place_no_overlap();
  dnb_stimulus stim;
  stim = new();
  shuffle_rule_ids();

  // Banks 0 and 1 an IPv6 pair, bank 2 IPv4
  rules_setup(16'h001a);
  rules_place_check();
  rules_traffic_start(stim);
  place_fill_to(stim, DNB_PROF_IPV4, 4, 20);
  place_lone_rule(stim, DNB_PROF_IPV4, 4, 10, "IPv4 rule of four entries into four free positions");
  place_fill_to(stim, DNB_PROF_IPV6, 1, 40);
  place_lone_rule(stim, DNB_PROF_IPV6, 1, 30, "IPv6 rule into the one free pair");
  rules_traffic_stop();
  sb.settle();
  rules_report("place_no_overlap");
endtask

// =============================================================================
// place_fill
// =============================================================================
// Random rules whose expansions add up to the profile's size, inserted in
// precedence order and in reverse order into an empty profile of one bank
// and of eight banks. Every position must be filled before the first
// refusal, which must be TABLE_FULL.
// INSERTs played into a fresh placement model bound as given, with no
// block. Returns the index of the first rule that the model refuses, or -1,
// with the free positions at that point.
function automatic int place_model_play(dnb_rule_t order[$], bit [15:0] binding,
                                        output int free_then, output int moves);
  dnb_pm_init(DNB_BANKS, TB_ROWS, PLACE_CHAIN_DEPTH);
  for (int b = 0; b < DNB_BANKS; b++) dnb_pm_bind(b, int'(binding[2*b+:2]));
  moves = 0;
  foreach (order[i]) begin
    bit [319:0] values[$];
    bit [319:0] masks[$];
    dnb_record_t rec;
    int moved;
    rec = rule_record(DNB_CMD_INSERT, order[i]);
    dnb_place_mirror::record_entries(rec, rec[DNB_CMDF_SRC_FIELD+:64], rec[DNB_CMDF_DST_FIELD+:64],
                                     -1, values, masks);
    dnb_pm_command();
    if (!ring.pm.place(order[i].profile, int'(order[i].rule_id), 1, int'(order[i].prio), values,
                       masks, moved)) begin
      moves += moved;
      free_then = dnb_pm_free(order[i].profile + 1);
      return i;
    end
    moves += moved;
    dnb_pm_commit(int'(order[i].rule_id), 1);
  end
  free_then = dnb_pm_free(order.size() > 0 ? order[0].profile + 1 : 1);
  return -1;
endfunction

task automatic place_fill_run(dnb_stimulus stim, bit [15:0] binding, bit reverse, string what);
  dnb_rule_t rules[$];
  dnb_rule_t extra;
  int size;
  int left;
  int cmd;
  int inserted;
  int refused_at;
  int refusal;

  reset_dut();
  wait_init();
  rules_setup(binding);
  size = rules_profile_size(DNB_PROF_IPV4);

  // Rules to fill the profile exactly, in precedence order
  left = size;
  while (left > 0) begin
    dnb_rule_t r;
    r = rules_random_rule(stim, DNB_PROF_IPV4, take_rule_id(), stim.pick(3), 1'b0);
    if (rule_expansion(r) > left || rule_expansion(r) > 30) continue;
    rules.push_back(r);
    left -= rule_expansion(r);
  end
  sort_rules(rules);
  if (reverse) rules.reverse();

  // The model alone first
  begin
    int model_refused;
    int model_free;
    int model_moves;
    model_refused = place_model_play(rules, binding, model_free, model_moves);
    $display("place_fill: %s: the placement model alone places %0d of %0d rules with %0d moves, %0d of %0d positions free at %0s",
             what, model_refused < 0 ? rules.size() : model_refused, rules.size(), model_moves,
             model_free, size, model_refused < 0 ? "the end" : "its first NO_SLOT");
    check(model_refused < 0, $sformatf("%s: the placement model refuses rule %0d of %0d with NO_SLOT and %0d positions free",
                                       what, model_refused, rules.size(), model_free));
  end
  rules_place_check();

  rules_traffic_start(stim);
  inserted = 0;
  refused_at = -1;
  refusal = DNB_CS_OK;
  foreach (rules[i]) begin
    rules_command(DNB_CMD_INSERT, rules[i], cmd);
    if (ring.result[cmd].status != DNB_CS_OK) begin
      refused_at = i;
      refusal = ring.result[cmd].status;
      rules_known.delete(int'(rules[i].rule_id));
      break;
    end
    inserted++;
  end

  // One more rule once the profile is full
  if (refused_at < 0) begin
    extra = rules_random_rule(stim, DNB_PROF_IPV4, take_rule_id(), 0, 1'b0);
    rules_command(DNB_CMD_INSERT, extra, cmd);
    refusal = ring.result[cmd].status;
    rules_known.delete(int'(extra.rule_id));
  end
  rules_traffic_stop();
  sb.settle();
  $display("place_fill: %s: %0d of %0d rules placed, %0d of %0d positions free at the first refusal (status %0d), %0d moves",
           what, inserted, rules.size(), dnb_model_free_rows(DNB_PROF_IPV4), size, refusal,
           ring.moves_total);
  check(refused_at < 0, $sformatf("%s: rule %0d of %0d refused with status %0d and %0d positions free",
                                  what, refused_at, rules.size(), refusal,
                                  dnb_model_free_rows(DNB_PROF_IPV4)));
  check(refusal == DNB_CS_TABLE_FULL, $sformatf("%s: the first refusal is status %0d, not TABLE_FULL",
                                                what, refusal));
  rules_report($sformatf("place_fill %s", what));
  check(ring.errors == 0, $sformatf("%s: %0d ring or completion errors", what, ring.errors));
endtask

task automatic test_place_fill();
  dnb_stimulus stim;
  stim = new();
  shuffle_rule_ids();
  place_fill_run(stim, 16'h0001, 1'b0, "one bank in precedence order");
  place_fill_run(stim, 16'h0001, 1'b1, "one bank in reverse order");
  place_fill_run(stim, 16'h5555, 1'b0, "eight banks in precedence order");
  place_fill_run(stim, 16'h5555, 1'b1, "eight banks in reverse order");
endtask
