// =============================================================================
// dnb_tests_chain.svh : move chains through entries the rule does not overlap
// =============================================================================

// =============================================================================
// Common steps
// =============================================================================
// Group rules on one destination /16 care about up to three fields, each 0,
// 1 or any (-1): the protocol (6 or 17), the port ID and the fragment bits.
// Two of them overlap exactly when no field holds 0 in one and 1 in the
// other, so a case is drawn as a small table of such triples.
localparam int CHAIN_ANY = -1;

function automatic dnb_rule_t chain_rule(int profile, int prio, int a, int b, int c);
  dnb_rule_t r;
  r = rule_any(profile, prio, take_rule_id(), 1'b0, 32'h0000_c000 + 32'(prio));
  r.dst_addr = '0;
  if (profile == DNB_PROF_IPV6) r.dst_addr[127:112] = 16'h0a2a;
  else r.dst_addr[31:16] = 16'h0a2a;
  r.dst_len = 16;
  if (a != CHAIN_ANY) begin
    r.proto_value = a != 0 ? 8'd17 : 8'd6;
    r.proto_mask = 8'h00;
  end
  if (b != CHAIN_ANY) begin
    r.port_value = 4'(b);
    r.port_mask = 4'h0;
  end
  if (c != CHAIN_ANY) begin
    r.frag_value = 2'(c);
    r.frag_mask = 2'b00;
  end
  // The egress key carries no address of an IPv6 packet
  r.ipver_value = 1'b0;
  r.ipver_mask = profile == DNB_PROF_EGRESS ? 1'b0 : 1'b1;
  return r;
endfunction

// A rule of one entry on a /24 of its own, which overlaps no other rule of
// the tests
function automatic dnb_rule_t chain_filler(int profile, int prio, int index);
  dnb_rule_t r;
  r = rule_any(profile, prio, take_rule_id(), 1'b0, 32'h0001_0000 + 32'(index));
  r.dst_addr = '0;
  if (profile == DNB_PROF_IPV6) r.dst_addr[127:104] = {8'd20, 16'(index)};
  else r.dst_addr[31:8] = {8'd20, 16'(index)};
  r.dst_len = 24;
  r.ipver_value = 1'b0;
  r.ipver_mask = profile == DNB_PROF_EGRESS ? 1'b0 : 1'b1;
  return r;
endfunction

function automatic bit chain_overlap(dnb_rule_t a, dnb_rule_t b);
  dnb_entry_t ea[$];
  dnb_entry_t eb[$];
  rule_entries(a, ea);
  rule_entries(b, eb);
  foreach (ea[i])
    foreach (eb[j]) if (dnb_move_watch::entries_overlap(ea[i].value, ea[i].mask, eb[j].value, eb[j].mask))
      return 1'b1;
  return 1'b0;
endfunction

// The test's own case: every pair of rules overlaps exactly where the case
// says. names and wanted list the pairs that must overlap, as "a-b".
function automatic bit chain_graph(dnb_rule_t rules[$], string names[$], string wanted[$],
                                   string what);
  bit ok;
  ok = 1'b1;
  for (int i = 0; i < rules.size(); i++)
    for (int j = i + 1; j < rules.size(); j++) begin
      bit want;
      bit seen;
      want = 1'b0;
      foreach (wanted[k])
        if (wanted[k] == {names[i], "-", names[j]} || wanted[k] == {names[j], "-", names[i]})
          want = 1'b1;
      seen = chain_overlap(rules[i], rules[j]);
      if (seen != want) begin
        check(0, $sformatf("%s: rules %s and %s %0s", what, names[i], names[j],
                           seen ? "overlap, which the case does not allow" : "do not overlap"));
        ok = 1'b0;
      end
    end
  return ok;
endfunction

// Position of the first entry of a rule in the placement model, -1 if none
function automatic int chain_position(int profile, int rule_id);
  int owners[$];
  place_owners(profile, owners);
  foreach (owners[p]) if (owners[p] == rule_id) return p;
  return -1;
endfunction

function automatic int chain_free(int profile, int position);
  int owners[$];
  place_owners(profile, owners);
  if (position < 0 || position >= owners.size()) return 0;
  return owners[position] < 0;
endfunction

// One INSERT that must complete as given, MOVES included
task automatic chain_insert(dnb_rule_t r, bit [3:0] status, int moves, string what,
                            output int cmd);
  rules_command(DNB_CMD_INSERT, r, cmd);
  if (status != DNB_CS_OK) rules_known.delete(int'(r.rule_id));
  rules_expect(cmd, status, DNB_CR_NONE, what);
  if (moves >= 0)
    check(int'(ring.result[cmd].moves) == moves,
          $sformatf("%s: MOVES %0d, the case gives %0d", what, ring.result[cmd].moves, moves));
endtask

// The placement model's outcome against the case's own
function automatic void chain_model_agrees(int cmd, bit [3:0] status, int moves, string what);
  check(ring.model_status[cmd] == status && ring.pm.moves == moves,
        $sformatf("%s: the placement model gives status %0d with %0d moves, the case status %0d with %0d",
                  what, ring.model_status[cmd], ring.pm.moves, status, moves));
endfunction

function automatic int chain_answer(dnb_packet_t p);
  int profile;
  int hit;
  int rule_id;
  int action;
  int error;
  void'(dnb_model_lookup(int'(p.ip_version), int'(p.direction), p.src_addr, p.dst_addr,
                         int'(p.src_port), int'(p.dst_port), int'(p.protocol), int'(p.tcp_flags),
                         int'(p.frag_flags), int'(p.ingress_port), int'(p.egress_port),
                         int'(p.vlan_id), int'(p.vlan_pri), profile, hit, rule_id, action, error));
  return hit != 0 ? rule_id : -1;
endfunction

// Keys built from the given rules, with the model's answer to each
function automatic void chain_keys(dnb_stimulus stim, dnb_rule_t rules[$], int per_rule,
                                   ref dnb_packet_t keys[$], ref int answers[$]);
  keys.delete();
  answers.delete();
  foreach (rules[i])
    for (int n = 0; n < per_rule; n++) begin
      dnb_packet_t p;
      p = stim.packet_from_rule(rules[i], 1'b0);
      keys.push_back(p);
      answers.push_back(chain_answer(p));
    end
endfunction

// The keys again through the block, each checked by the scoreboard, with
// the model's answers as they were
task automatic chain_keys_unchanged(dnb_packet_t keys[$], int answers[$], string what);
  int unsigned mismatches_before;
  int changed;
  if (rules_running) begin
    rules_traffic_stop();
    sb.settle();
  end
  changed = 0;
  foreach (keys[i]) if (chain_answer(keys[i]) != answers[i]) changed++;
  check(changed == 0, $sformatf("%s: the model answers %0d of %0d keys otherwise than before",
                                what, changed, keys.size()));
  mismatches_before = sb.mismatches;
  send(keys, 100);
  sb.settle();
  check(sb.mismatches == mismatches_before,
        $sformatf("%s: %0d mismatches on the keys of the case", what, sb.mismatches - mismatches_before));
endtask

task automatic chain_start(bit [15:0] binding, dnb_stimulus stim);
  shuffle_rule_ids();
  rules_setup(binding);
  rules_place_check();
  ring.check_moves = 1'b1;
  rules_traffic_start(stim);
endtask

task automatic chain_finish(string name);
  rules_traffic_stop();
  sb.settle();
  rules_report(name);
endtask

// =============================================================================
// chain_smallest
// =============================================================================
// q, p, f and g take four positions in a row with the next one free. X
// overlaps only p and f and goes between them, q overlaps only p and g only
// f. No position lies between p and f, and the only chain opens one by
// moving g, which X does not overlap, and then f into g's row: two moves,
// within the budget of the two entries that X overlaps.
task automatic test_chain_smallest();
  dnb_stimulus stim;
  dnb_rule_t q;
  dnb_rule_t p;
  dnb_rule_t x;
  dnb_rule_t f;
  dnb_rule_t g;
  dnb_packet_t keys[$];
  int answers[$];
  int cmd;
  int at[string];

  stim = new();
  chain_start(16'h0001, stim);
  q = chain_rule(DNB_PROF_IPV4, 10, 0, CHAIN_ANY, CHAIN_ANY);
  p = chain_rule(DNB_PROF_IPV4, 20, CHAIN_ANY, 0, CHAIN_ANY);
  x = chain_rule(DNB_PROF_IPV4, 30, 1, CHAIN_ANY, 0);
  f = chain_rule(DNB_PROF_IPV4, 40, 1, 1, CHAIN_ANY);
  g = chain_rule(DNB_PROF_IPV4, 50, 1, 1, 1);
  if (!chain_graph('{q, p, x, f, g}, '{"q", "p", "X", "f", "g"}, '{"q-p", "p-X", "X-f", "f-g"},
                   "chain_smallest")) return;

  // In precedence order each rule is packed after the one before
  chain_insert(q, DNB_CS_OK, 0, "INSERT q", cmd);
  chain_insert(p, DNB_CS_OK, 0, "INSERT p", cmd);
  chain_insert(f, DNB_CS_OK, 0, "INSERT f", cmd);
  chain_insert(g, DNB_CS_OK, 0, "INSERT g", cmd);
  at["q"] = chain_position(DNB_PROF_IPV4, int'(q.rule_id));
  at["p"] = chain_position(DNB_PROF_IPV4, int'(p.rule_id));
  at["f"] = chain_position(DNB_PROF_IPV4, int'(f.rule_id));
  at["g"] = chain_position(DNB_PROF_IPV4, int'(g.rule_id));
  $display("chain_smallest: q, p, f and g at positions %0d, %0d, %0d and %0d", at["q"], at["p"],
           at["f"], at["g"]);
  if (!(at["p"] == at["q"] + 1 && at["f"] == at["p"] + 1 && at["g"] == at["f"] + 1 &&
        chain_free(DNB_PROF_IPV4, at["g"] + 1))) begin
    check(0, "chain_smallest: q, p, f and g are not in four positions in a row with a free one after g, so there is no case to check");
    return;
  end

  // X needs the chain f, g
  chain_insert(x, DNB_CS_OK, 2, "INSERT X", cmd);
  chain_model_agrees(cmd, DNB_CS_OK, 2, "INSERT X");
  check(ring.own_overlap[cmd] == 2, $sformatf("INSERT X: the testbench counts %0d overlapped entries, the case 2",
                                              ring.own_overlap[cmd]));
  check(move_watch.foreign_moves(cmd) == 1,
        $sformatf("INSERT X: %0d moved entries that X does not overlap, the case has one (g)",
                  move_watch.foreign_moves(cmd)));
  at["X"] = chain_position(DNB_PROF_IPV4, int'(x.rule_id));
  at["f2"] = chain_position(DNB_PROF_IPV4, int'(f.rule_id));
  at["g2"] = chain_position(DNB_PROF_IPV4, int'(g.rule_id));
  check(at["p"] < at["X"] && at["X"] < at["f2"] && at["f2"] < at["g2"],
        $sformatf("INSERT X: p, X, f and g at positions %0d, %0d, %0d and %0d, out of order", at["p"],
                  at["X"], at["f2"], at["g2"]));

  // Keys of every rule of the case, X's among them
  chain_keys(stim, '{q, p, x, f, g}, 8, keys, answers);
  chain_keys_unchanged(keys, answers, "after INSERT X");
  chain_finish("chain_smallest");
endtask

// =============================================================================
// chain_budget, chain_budget_ipv6
// =============================================================================
// Four rules that X does not overlap take the positions from the start of
// the profile to f, which X overlaps, and g overlaps f in the next position,
// with the next free position after g. X's window holds no free position,
// no chain starts above it, and the chain f, g needs two moves against a
// budget of one entry, one position for an IPv6 pair as well: NO_SLOT with
// no move and no entry of X left, and every lookup as before.
task automatic chain_budget_case(int profile, bit [15:0] binding, string name);
  dnb_stimulus stim;
  dnb_rule_t fill[$];
  dnb_rule_t x;
  dnb_rule_t f;
  dnb_rule_t g;
  dnb_rule_t all[$];
  dnb_packet_t keys[$];
  int answers[$];
  int cmd;
  int at_f;
  int at_g;

  stim = new();
  chain_start(binding, stim);
  for (int i = 0; i < 4; i++) fill.push_back(chain_filler(profile, 10 + i, i));
  x = chain_rule(profile, 30, 1, CHAIN_ANY, 0);
  f = chain_rule(profile, 40, 1, 1, CHAIN_ANY);
  g = chain_rule(profile, 50, 1, 1, 1);
  all = fill;
  all.push_back(x);
  all.push_back(f);
  all.push_back(g);
  if (!chain_graph(all, '{"n1", "n2", "n3", "n4", "X", "f", "g"}, '{"X-f", "f-g"}, name)) return;

  foreach (fill[i]) chain_insert(fill[i], DNB_CS_OK, 0, $sformatf("INSERT n%0d", i + 1), cmd);
  chain_insert(f, DNB_CS_OK, 0, "INSERT f", cmd);
  chain_insert(g, DNB_CS_OK, 0, "INSERT g", cmd);
  at_f = chain_position(profile, int'(f.rule_id));
  at_g = chain_position(profile, int'(g.rule_id));
  $display("%s: f and g at positions %0d and %0d", name, at_f, at_g);
  if (!(at_f == 4 && at_g == 5 && chain_free(profile, 6))) begin
    check(0, $sformatf("%s: f and g are not in positions 4 and 5 behind the four fillers with position 6 free, so there is no case to check",
                       name));
    return;
  end

  // Lookups before, then X refused
  chain_keys(stim, all, 8, keys, answers);
  chain_insert(x, DNB_CS_NO_SLOT, 0, "INSERT X", cmd);
  chain_model_agrees(cmd, DNB_CS_NO_SLOT, 0, "INSERT X");
  check(ring.result[cmd].entries == 0, $sformatf("INSERT X: ENTRIES %0d after NO_SLOT",
                                                 ring.result[cmd].entries));
  check(ring.own_overlap[cmd] == 1, $sformatf("INSERT X: the testbench counts %0d overlapped entries, the case 1",
                                              ring.own_overlap[cmd]));
  check(move_watch.rows_of(int'(x.rule_id)) == 0,
        $sformatf("INSERT X: %0d rows of X left in the array", move_watch.rows_of(int'(x.rule_id))));
  check(chain_position(profile, int'(f.rule_id)) == at_f && chain_position(profile, int'(g.rule_id)) == at_g,
        "INSERT X: f and g stay where they were");
  chain_keys_unchanged(keys, answers, "after the NO_SLOT of X");
  chain_finish(name);
endtask

task automatic test_chain_budget();
  chain_budget_case(DNB_PROF_IPV4, 16'h0001, "chain_budget");
endtask

// Banks 0 and 1 as one IPv6 pair
task automatic test_chain_budget_ipv6();
  chain_budget_case(DNB_PROF_IPV6, 16'h000a, "chain_budget_ipv6");
endtask

// =============================================================================
// chain_r22
// =============================================================================
// X = {01**, 10**} on the source port, as entries x1 and x2, overlaps e and
// f, and neither m between them nor g after f. With position 0 free, e at
// 1, m at 2, f at 3 and g at 4, x1 is placed by moving e up to position 0.
// x2 then finds e again at 0 and f at 3 with no free position between, and
// the chain f, g would take the moves to three against the two entries that
// X overlaps, because e is counted once although both searches found it.
// The insert ends in NO_SLOT with the one move of e.
task automatic test_chain_r22();
  dnb_stimulus stim;
  dnb_rule_t s;
  dnb_rule_t e;
  dnb_rule_t m;
  dnb_rule_t x;
  dnb_rule_t f;
  dnb_rule_t g;
  dnb_packet_t keys[$];
  int answers[$];
  int cmd;
  int at_e;
  int at_m;
  int at_f;
  int at_g;

  stim = new();
  chain_start(16'h0001, stim);
  s = chain_filler(DNB_PROF_IPV4, 10, 0);
  e = chain_rule(DNB_PROF_IPV4, 20, CHAIN_ANY, CHAIN_ANY, CHAIN_ANY);
  m = chain_filler(DNB_PROF_IPV4, 35, 1);
  x = chain_rule(DNB_PROF_IPV4, 30, 1, CHAIN_ANY, 0);
  x.src_lo = 16'h4000;
  x.src_hi = 16'hbfff;
  f = chain_rule(DNB_PROF_IPV4, 40, 1, 1, CHAIN_ANY);
  g = chain_rule(DNB_PROF_IPV4, 50, 1, 1, 1);
  check(rule_expansion(x) == 2, $sformatf("chain_r22: X has %0d entries, the case two", rule_expansion(x)));
  if (!chain_graph('{s, e, m, x, f, g}, '{"s", "e", "m", "X", "f", "g"},
                   '{"e-X", "e-f", "e-g", "X-f", "f-g"}, "chain_r22")) return;
  begin
    dnb_entry_t xe[$];
    dnb_entry_t ee[$];
    dnb_entry_t fe[$];
    rule_entries(x, xe);
    rule_entries(e, ee);
    rule_entries(f, fe);
    foreach (xe[i])
      check(dnb_move_watch::entries_overlap(xe[i].value, xe[i].mask, ee[0].value, ee[0].mask) &&
            dnb_move_watch::entries_overlap(xe[i].value, xe[i].mask, fe[0].value, fe[0].mask),
            $sformatf("chain_r22: entry x%0d overlaps both e and f", i + 1));
  end

  chain_insert(s, DNB_CS_OK, 0, "INSERT s", cmd);
  chain_insert(e, DNB_CS_OK, 0, "INSERT e", cmd);
  chain_insert(m, DNB_CS_OK, 0, "INSERT m", cmd);
  chain_insert(f, DNB_CS_OK, 0, "INSERT f", cmd);
  chain_insert(g, DNB_CS_OK, 0, "INSERT g", cmd);
  rules_command(DNB_CMD_DELETE, s, cmd);
  rules_known.delete(int'(s.rule_id));
  rules_expect(cmd, DNB_CS_OK, DNB_CR_NONE, "DELETE s");
  at_e = chain_position(DNB_PROF_IPV4, int'(e.rule_id));
  at_m = chain_position(DNB_PROF_IPV4, int'(m.rule_id));
  at_f = chain_position(DNB_PROF_IPV4, int'(f.rule_id));
  at_g = chain_position(DNB_PROF_IPV4, int'(g.rule_id));
  $display("chain_r22: e, m, f and g at positions %0d, %0d, %0d and %0d", at_e, at_m, at_f, at_g);
  if (!(chain_free(DNB_PROF_IPV4, 0) && at_e == 1 && at_m == 2 && at_f == 3 && at_g == 4 &&
        chain_free(DNB_PROF_IPV4, 5))) begin
    check(0, "chain_r22: the rows are not free, e, m, f, g, free from position 0, so there is no case to check");
    return;
  end

  chain_keys(stim, '{e, m, x, f, g}, 8, keys, answers);
  chain_insert(x, DNB_CS_NO_SLOT, 1, "INSERT X", cmd);
  chain_model_agrees(cmd, DNB_CS_NO_SLOT, 1, "INSERT X");
  check(ring.own_overlap[cmd] == 2, $sformatf("INSERT X: the testbench counts %0d overlapped entries, the case 2",
                                              ring.own_overlap[cmd]));
  check(int'(ring.result[cmd].moves) <= ring.own_overlap[cmd],
        $sformatf("INSERT X: %0d moves for a rule that overlaps %0d entries", ring.result[cmd].moves,
                  ring.own_overlap[cmd]));
  check(move_watch.searches(cmd, int'(x.rule_id)) >= 2,
        $sformatf("INSERT X: %0d overlap searches of X's entries seen, both entries must be searched",
                  move_watch.searches(cmd, int'(x.rule_id))));
  check(chain_position(DNB_PROF_IPV4, int'(e.rule_id)) == 0,
        $sformatf("INSERT X: e at position %0d, the case moves it to 0",
                  chain_position(DNB_PROF_IPV4, int'(e.rule_id))));
  check(move_watch.rows_of(int'(x.rule_id)) == 0,
        $sformatf("INSERT X: %0d rows of X left in the array", move_watch.rows_of(int'(x.rule_id))));
  chain_keys_unchanged(keys, answers, "after the NO_SLOT of X");
  chain_finish("chain_r22");
endtask

// =============================================================================
// chain_bank
// =============================================================================
// The IPv4 profile takes banks 0 and 2 and the egress profile bank 1 between
// them. Fillers take positions 0 to 125, p 126 and f 127, the last row of
// bank 0, and g position 128, the first row of bank 2. X overlaps p and f
// only and goes between them, so the chain f, g moves g, which X does not
// overlap, further into bank 2 and f across into g's row. The egress rules
// of bank 1 overlap f as array rows, so a chain that searched outside the
// profile would take one of them for f's bound. Every egress row must stay
// as it was and answer its lookups as before.
localparam int CHAIN_EGRESS_RULES = 4;

task automatic test_chain_bank();
  dnb_stimulus stim;
  dnb_rule_t order[$];
  dnb_rule_t egress[$];
  dnb_rule_t p;
  dnb_rule_t x;
  dnb_rule_t f;
  dnb_rule_t g;
  dnb_packet_t keys[$];
  int answers[$];
  bit [159:0] before_value[$];
  bit [159:0] before_mask[$];
  bit [2:0] before_state[$];
  bit [9:0] before_rule[$];
  int changed;
  int cmd;
  int at_p;
  int at_f;
  int at_g;
  int fillers;

  stim = new();
  shuffle_rule_ids();
  rules_setup(16'h001d);
  rules_place_check();
  ring.check_moves = 1'b1;
  fillers = DNB_ROWS - 2;
  for (int i = 0; i < fillers; i++) order.push_back(chain_filler(DNB_PROF_IPV4, 10 + i, i));
  p = chain_rule(DNB_PROF_IPV4, 200, CHAIN_ANY, 0, CHAIN_ANY);
  x = chain_rule(DNB_PROF_IPV4, 250, 1, CHAIN_ANY, 0);
  f = chain_rule(DNB_PROF_IPV4, 300, 1, 1, CHAIN_ANY);
  g = chain_rule(DNB_PROF_IPV4, 400, 1, 1, 1);
  if (!chain_graph('{p, x, f, g}, '{"p", "X", "f", "g"}, '{"p-X", "X-f", "f-g"}, "chain_bank")) return;
  order.push_back(p);
  order.push_back(f);
  order.push_back(g);

  // Egress rules that care only about the IP version, so that their rows
  // overlap every IPv4 row of the case
  for (int i = 0; i < CHAIN_EGRESS_RULES; i++) begin
    dnb_rule_t r;
    r = rule_any(DNB_PROF_EGRESS, 100 + i, take_rule_id(), 1'b0, 32'h0000_e000 + 32'(i));
    r.ipver_value = 1'b0;
    r.ipver_mask = 1'b0;
    egress.push_back(r);
  end
  begin
    dnb_entry_t ee[$];
    dnb_entry_t fe[$];
    rule_entries(egress[0], ee);
    rule_entries(f, fe);
    check(dnb_move_watch::entries_overlap(ee[0].value, ee[0].mask, fe[0].value, fe[0].mask),
          "chain_bank: the egress rows overlap f as array rows");
  end

  // The fill, a few commands in flight
  foreach (egress[i]) begin
    ring.post(rule_record(DNB_CMD_INSERT, egress[i]), cmd);
    rules_known[int'(egress[i].rule_id)] = egress[i];
  end
  foreach (order[i]) begin
    ring.post(rule_record(DNB_CMD_INSERT, order[i]), cmd);
    rules_known[int'(order[i].rule_id)] = order[i];
    if (ring.outstanding() >= 8) ring.collect(ring.completed + 1);
  end
  ring.collect_all();
  check(ring.status_count[DNB_CS_OK] == order.size() + egress.size(),
        $sformatf("chain_bank: %0d of %0d fill commands OK", ring.status_count[DNB_CS_OK],
                  order.size() + egress.size()));
  at_p = chain_position(DNB_PROF_IPV4, int'(p.rule_id));
  at_f = chain_position(DNB_PROF_IPV4, int'(f.rule_id));
  at_g = chain_position(DNB_PROF_IPV4, int'(g.rule_id));
  $display("chain_bank: p, f and g at positions %0d, %0d and %0d", at_p, at_f, at_g);
  if (!(at_p == DNB_ROWS - 2 && at_f == DNB_ROWS - 1 && at_g == DNB_ROWS &&
        chain_free(DNB_PROF_IPV4, 2 * DNB_ROWS - 1))) begin
    check(0, "chain_bank: p and f are not the last rows of bank 0 with g in the first row of bank 2, so there is no case to check");
    return;
  end

  // Egress rows and answers before X
  for (int row = DNB_ROWS; row < 2 * DNB_ROWS; row++) begin
    before_value.push_back(move_watch.value[row]);
    before_mask.push_back(move_watch.mask[row]);
    before_state.push_back(move_watch.state[row]);
    before_rule.push_back(move_watch.rule_id[row]);
  end
  check(move_watch.rows_of(int'(egress[0].rule_id)) == 1, "chain_bank: the first egress rule holds a row");
  chain_keys(stim, egress, 12, keys, answers);

  // X across the banks, under traffic
  rules_traffic_start(stim);
  chain_insert(x, DNB_CS_OK, 2, "INSERT X", cmd);
  chain_model_agrees(cmd, DNB_CS_OK, 2, "INSERT X");
  check(ring.own_overlap[cmd] == 2, $sformatf("INSERT X: the testbench counts %0d overlapped entries, the case 2",
                                              ring.own_overlap[cmd]));
  check(move_watch.foreign_moves(cmd) == 1,
        $sformatf("INSERT X: %0d moved entries that X does not overlap, the case has one (g)",
                  move_watch.foreign_moves(cmd)));
  check(chain_position(DNB_PROF_IPV4, int'(x.rule_id)) == DNB_ROWS - 1 &&
        chain_position(DNB_PROF_IPV4, int'(f.rule_id)) == DNB_ROWS &&
        chain_position(DNB_PROF_IPV4, int'(g.rule_id)) > DNB_ROWS,
        $sformatf("INSERT X: X, f and g at positions %0d, %0d and %0d, the case puts X at %0d and f at %0d in bank 2",
                  chain_position(DNB_PROF_IPV4, int'(x.rule_id)),
                  chain_position(DNB_PROF_IPV4, int'(f.rule_id)),
                  chain_position(DNB_PROF_IPV4, int'(g.rule_id)), DNB_ROWS - 1, DNB_ROWS));
  rules_traffic_stop();
  sb.settle();

  // Bank 1 untouched
  changed = 0;
  for (int row = DNB_ROWS; row < 2 * DNB_ROWS; row++) begin
    int i;
    i = row - DNB_ROWS;
    if (move_watch.value[row] != before_value[i] || move_watch.mask[row] != before_mask[i] ||
        move_watch.state[row] != before_state[i] || move_watch.rule_id[row] != before_rule[i])
      changed++;
  end
  check(changed == 0, $sformatf("chain_bank: %0d rows of the egress bank changed", changed));
  chain_keys_unchanged(keys, answers, "egress keys after INSERT X");
  chain_keys(stim, '{p, x, f, g}, 8, keys, answers);
  chain_keys_unchanged(keys, answers, "IPv4 keys after INSERT X");
  rules_report("chain_bank");
  check(move_watch.crossed > 0, "chain_bank: some MOVE crossed from one bank to another");
endtask

// =============================================================================
// chain_upset
// =============================================================================
// The case of chain_budget with m among the rules before f: m differs from X
// in one fragment bit that both care about. While X's first search is in
// its slot, that bit of m's mask is upset, so m overlaps X in that search,
// which also reports the row in error. The block repairs m and searches
// again, and the budget comes from the clean search: one entry, so the
// chain f, g is refused and the insert ends in NO_SLOT with no move.
task automatic test_chain_upset();
  dnb_stimulus stim;
  dnb_rule_t fill[$];
  dnb_rule_t m;
  dnb_rule_t x;
  dnb_rule_t f;
  dnb_rule_t g;
  dnb_rule_t all[$];
  dnb_packet_t keys[$];
  int answers[$];
  int cmd;
  int at_m;
  int at_f;
  int at_g;
  int row_m;
  int popped;
  longint start;
  longint upset_edge;

  stim = new();
  cnt_env();
  chain_start(16'h0001, stim);
  fill.push_back(chain_filler(DNB_PROF_IPV4, 10, 0));
  fill.push_back(chain_filler(DNB_PROF_IPV4, 11, 1));
  m = chain_rule(DNB_PROF_IPV4, 12, 1, 0, 1);
  fill.push_back(m);
  fill.push_back(chain_filler(DNB_PROF_IPV4, 13, 2));
  x = chain_rule(DNB_PROF_IPV4, 30, 1, CHAIN_ANY, 0);
  f = chain_rule(DNB_PROF_IPV4, 40, 1, 1, CHAIN_ANY);
  g = chain_rule(DNB_PROF_IPV4, 50, 1, 1, 1);
  all = fill;
  all.push_back(x);
  all.push_back(f);
  all.push_back(g);
  if (!chain_graph(all, '{"n1", "n2", "m", "n3", "X", "f", "g"}, '{"X-f", "f-g"}, "chain_upset")) return;
  begin
    dnb_entry_t me[$];
    dnb_entry_t xe[$];
    bit [319:0] upset_mask;
    rule_entries(m, me);
    rule_entries(x, xe);
    upset_mask = me[0].mask;
    upset_mask[DNB_K4_FRAG] = 1'b1;
    if (!dnb_move_watch::entries_overlap(me[0].value, upset_mask, xe[0].value, xe[0].mask)) begin
      check(0, "chain_upset: the upset of m's mask bit does not make m overlap X");
      return;
    end
  end

  foreach (fill[i]) chain_insert(fill[i], DNB_CS_OK, 0, $sformatf("INSERT rule %0d before f", i + 1), cmd);
  chain_insert(f, DNB_CS_OK, 0, "INSERT f", cmd);
  chain_insert(g, DNB_CS_OK, 0, "INSERT g", cmd);
  at_m = chain_position(DNB_PROF_IPV4, int'(m.rule_id));
  at_f = chain_position(DNB_PROF_IPV4, int'(f.rule_id));
  at_g = chain_position(DNB_PROF_IPV4, int'(g.rule_id));
  $display("chain_upset: m, f and g at positions %0d, %0d and %0d", at_m, at_f, at_g);
  if (!(at_m == 2 && at_f == 4 && at_g == 5 && chain_free(DNB_PROF_IPV4, 6))) begin
    check(0, "chain_upset: m, f and g are not at positions 2, 4 and 5 with position 6 free, so there is no case to check");
    return;
  end
  row_m = at_m;

  // No lookup runs while m is in error, since a key that m wins would be
  // flagged
  rules_traffic_stop();
  sb.settle();
  chain_keys(stim, all, 8, keys, answers);
  cnt_errq.pop_all(64, popped);
  rules_known[int'(x.rule_id)] = x;
  ring.post(rule_record(DNB_CMD_INSERT, x), cmd);

  // The upset in the slot of X's first overlap search
  start = kif.cycle;
  upset_edge = -1;
  while (kif.cycle - start < 200000 && sb.cpl_aw_at[cmd] < 0) begin
    @(posedge clk);
    #1;
    if (dut.ms_ta_op === DNB_OP_OVERLAP && int'(dut.ms_ta_rule_id) == int'(x.rule_id)) begin
      row_flip(row_m, UPSET_MASK, DNB_K4_FRAG);
      upset_edge = kif.cycle;
      break;
    end
  end
  check(upset_edge >= 0, "chain_upset: the slot of X's overlap search was seen and m upset in it");
  ring.collect(cmd + 1);
  rules_known.delete(int'(x.rule_id));
  rules_expect(cmd, DNB_CS_NO_SLOT, DNB_CR_NONE, "INSERT X");
  check(ring.result[cmd].moves == 0, $sformatf("INSERT X: MOVES %0d, the case gives 0", ring.result[cmd].moves));
  chain_model_agrees(cmd, DNB_CS_NO_SLOT, 0, "INSERT X");
  check(ring.own_overlap[cmd] == 1, $sformatf("INSERT X: the testbench counts %0d overlapped entries on the clean table, the case 1",
                                              ring.own_overlap[cmd]));
  check(move_watch.searches(cmd, int'(x.rule_id)) >= 2,
        $sformatf("INSERT X: %0d overlap searches of X seen, the search in error must be repeated",
                  move_watch.searches(cmd, int'(x.rule_id))));
  check(move_watch.rows_of(int'(x.rule_id)) == 0,
        $sformatf("INSERT X: %0d rows of X left in the array", move_watch.rows_of(int'(x.rule_id))));

  // m repaired: logged as corrected and read back as written
  repeat (2000) @(posedge clk);
  cnt_errq.pop_all(64, popped);
  check(cnt_errq.seen(DNB_ES_ARRAY, row_m, DNB_EK_CORRECTED) > 0,
        $sformatf("chain_upset: no corrected ARRAY record for row %0d of m", row_m));
  begin
    bit [159:0] v;
    bit [159:0] mk;
    bit [31:0] meta;
    bit [31:0] status;
    ring.pause();
    writer.read_row(row_m / DNB_ROWS, row_m % DNB_ROWS, v, mk, meta, status);
    ring.resume();
    check(v == move_watch.value[row_m] && mk == move_watch.mask[row_m] && !status[DNB_ESTAT_PARITY_ERR],
          $sformatf("chain_upset: row %0d of m reads mask bit %0d as %0b after the repair", row_m,
                    DNB_K4_FRAG, mk[DNB_K4_FRAG]));
  end
  chain_keys_unchanged(keys, answers, "after the NO_SLOT of X");
  sb.settle();
  rules_report("chain_upset");
  $display("chain_upset: m's mask bit %0d upset on edge %0d in the slot of X's search, %0d searches of X",
           DNB_K4_FRAG, upset_edge, move_watch.searches(cmd, int'(x.rule_id)));
endtask

// =============================================================================
// reencode_r26, reencode_r26_shared
// =============================================================================
// The listed rules of these REENCODE cases code their source port on one
// range, code 1 of source layer 0 before the command. The new tables put a
// range ahead of it, so its code changes and each coded rule must be listed.
// The other rules have ANY ports, so a coded rule overlaps them through its
// other fields alone, in either encoding.
localparam bit [15:0] R26_LO = 16'd1000;
localparam bit [15:0] R26_HI = 16'd1999;

// Active tables with the coded range, then traffic
task automatic r26_start(dnb_stimulus stim, int profile, output int code);
  dnb_reencode_plan plan;
  int lo[2][$];
  int hi[2][$];
  int layer;
  shuffle_rule_ids();
  re_clear_counts();
  rules_setup(16'h0001);
  rules_place_check();
  ring.check_moves = 1'b1;
  plan = new();
  lo[0] = '{int'(R26_LO)};
  hi[0] = '{int'(R26_HI)};
  re_layering(plan, lo, hi);
  re_direct_tables(plan);
  if (!re_active.find(0, R26_LO, R26_HI, re_max_layer(profile), layer, code) || layer != 0)
    code = 0;
  rules_traffic_start(stim);
endtask

function automatic dnb_rule_t r26_coded(dnb_rule_t r, int code);
  return re_put(r, 0, R26_LO, R26_HI, 0, code);
endfunction

// New tables with a range ahead of the coded one, and every listed rule
// coded on it again, in list order
function automatic dnb_reencode_plan r26_plan(dnb_rule_t listed[$], ref dnb_rule_t next[$]);
  dnb_reencode_plan plan;
  int lo[2][$];
  int hi[2][$];
  int layer;
  int code;
  plan = new();
  lo[0] = '{100, int'(R26_LO)};
  hi[0] = '{199, int'(R26_HI)};
  re_layering(plan, lo, hi);
  if (!plan.find(0, R26_LO, R26_HI, 0, layer, code)) code = 0;
  next.delete();
  foreach (listed[i]) begin
    dnb_rule_t r;
    r = re_put(listed[i], 0, R26_LO, R26_HI, layer, code);
    plan.add(int'(r.rule_id), rule_port_field(r.src_lo, r.src_hi, r.src_layer, r.src_code),
             rule_port_field(r.dst_lo, r.dst_hi, r.dst_layer, r.dst_code));
    next.push_back(r);
  end
  plan.buf_addr = re_buffer_address(plan.bytes());
  return plan;
endfunction

// Whether two rules share a key, each entry's phase bit pinned to the given
// phase, or don't-care for -1
function automatic bit r26_overlap(dnb_rule_t a, int phase_a, dnb_rule_t b, int phase_b);
  dnb_record_t rec_a;
  dnb_record_t rec_b;
  bit [319:0] values_a[$];
  bit [319:0] masks_a[$];
  bit [319:0] values_b[$];
  bit [319:0] masks_b[$];
  rec_a = rule_record(DNB_CMD_INSERT, a);
  rec_b = rule_record(DNB_CMD_INSERT, b);
  dnb_place_mirror::record_entries(rec_a, rec_a[DNB_CMDF_SRC_FIELD+:64],
                                   rec_a[DNB_CMDF_DST_FIELD+:64], phase_a, values_a, masks_a);
  dnb_place_mirror::record_entries(rec_b, rec_b[DNB_CMDF_SRC_FIELD+:64],
                                   rec_b[DNB_CMDF_DST_FIELD+:64], phase_b, values_b, masks_b);
  foreach (values_a[i])
    foreach (values_b[j])
      if (dnb_move_watch::entries_overlap(values_a[i], masks_a[i], values_b[j], masks_b[j]))
        return 1'b1;
  return 1'b0;
endfunction

// Owner of each position of bank 0 in the row copy, -1 where free
function automatic void r26_row_owners(ref int owners[$]);
  owners.delete();
  for (int row = 0; row < DNB_ROWS; row++)
    owners.push_back(move_watch.live(row) ? int'(move_watch.rule_id[row]) : -1);
endfunction

// The rules at the given positions of bank 0, the rest free, in both the
// placement model and the row copy
function automatic bit r26_layout(dnb_rule_t rules[$], int at[$], string what);
  int model[$];
  int copy[$];
  int want[$];
  bit ok;
  place_owners(DNB_PROF_IPV4, model);
  r26_row_owners(copy);
  for (int p = 0; p < DNB_ROWS; p++) want.push_back(-1);
  foreach (rules[i]) want[at[i]] = int'(rules[i].rule_id);
  ok = 1'b1;
  for (int p = 0; p < DNB_ROWS; p++)
    if (model[p] != want[p] || copy[p] != want[p]) begin
      check(0, $sformatf("%s: position %0d holds rule %0d in the placement model and %0d in the row copy, the case %0d",
                         what, p, model[p], copy[p], want[p]));
      ok = 1'b0;
    end
  return ok;
endfunction

// =============================================================================
// reencode_r26
// =============================================================================
// The smallest case of design review finding R26 as a REENCODE of one rule.
// Fillers n1 to n3 take positions 0 to 2 and X's old entry 3, f 4 and g 5,
// and the rest is free. X's new entry overlaps only f and precedes it, so
// its window holds positions 0 to 3, every one taken. No chain starts above
// it, and the chain f, g needs two moves against a budget of the one entry
// that X's new entry overlaps. The REENCODE ends in NO_SLOT with no move and
// is rolled back: every row as before, X's old entry unpinned and no row of
// its new version, the phase unchanged and every lookup as before.
task automatic test_reencode_r26();
  dnb_stimulus stim;
  dnb_reencode_plan plan;
  dnb_rule_t fill[$];
  dnb_rule_t x;
  dnb_rule_t f;
  dnb_rule_t g;
  dnb_rule_t all[$];
  dnb_rule_t next[$];
  dnb_packet_t keys[$];
  int answers[$];
  bit [159:0] before_value[$];
  bit [159:0] before_mask[$];
  bit [9:0] before_rule[$];
  bit before_version[$];
  bit [2:0] before_state[$];
  bit [31:0] status;
  bit phase_before;
  int version_before;
  int version_after;
  int profile;
  int entries;
  int code;
  int cmd;
  int status_model;
  int reason;
  int changed;
  int active;

  stim = new();
  r26_start(stim, DNB_PROF_IPV4, code);
  if (code == 0) begin
    check(0, "reencode_r26: the active tables do not code the range in source layer 0, so there is no case to check");
    return;
  end
  for (int i = 0; i < 3; i++) fill.push_back(chain_filler(DNB_PROF_IPV4, 10 + i, i));
  x = r26_coded(chain_rule(DNB_PROF_IPV4, 30, 1, CHAIN_ANY, 0), code);
  f = chain_rule(DNB_PROF_IPV4, 40, 1, 1, CHAIN_ANY);
  g = chain_rule(DNB_PROF_IPV4, 50, 1, 1, 1);
  all = fill;
  all.push_back(x);
  all.push_back(f);
  all.push_back(g);
  if (!chain_graph(all, '{"n1", "n2", "n3", "X", "f", "g"}, '{"X-f", "f-g"}, "reencode_r26")) return;

  // In precedence order each rule is packed after the one before
  foreach (fill[i]) chain_insert(fill[i], DNB_CS_OK, 0, $sformatf("INSERT n%0d", i + 1), cmd);
  chain_insert(x, DNB_CS_OK, 0, "INSERT X", cmd);
  chain_insert(f, DNB_CS_OK, 0, "INSERT f", cmd);
  chain_insert(g, DNB_CS_OK, 0, "INSERT g", cmd);
  if (!r26_layout(all, '{0, 1, 2, 3, 4, 5}, "reencode_r26 before the REENCODE")) begin
    check(0, "reencode_r26: n1, n2, n3, X, f and g are not in positions 0 to 5 with the rest free, so there is no case to check");
    return;
  end

  // X's new entry against every entry that its search meets
  plan = r26_plan('{x}, next);
  status_model = re_model_status(plan, reason);
  if (status_model != DNB_CS_OK || next[0].src_code == code) begin
    check(0, $sformatf("reencode_r26: the model gives status %0d reason %0d for the REENCODE of X, whose code goes from %0d to %0d, so there is no case to check",
                       status_model, reason, code, next[0].src_code));
    return;
  end
  active = dnb_model_phase();
  foreach (all[i]) begin
    bit want;
    bit seen;
    if (all[i].rule_id == x.rule_id) continue;
    want = all[i].rule_id == f.rule_id;
    seen = r26_overlap(next[0], 1 - active, all[i], -1);
    check(seen == want, $sformatf("reencode_r26: X's new entry %0s rule %0d, the case has it overlap f alone",
                                  seen ? "overlaps" : "does not overlap", all[i].rule_id));
  end
  check(rule_expansion(next[0]) == 1, $sformatf("reencode_r26: X has %0d new entries, the case one",
                                                rule_expansion(next[0])));

  // Rows, lookups, phase and X's version before
  chain_keys(stim, all, 8, keys, answers);
  for (int row = 0; row < DNB_ROWS; row++) begin
    before_value.push_back(move_watch.value[row]);
    before_mask.push_back(move_watch.mask[row]);
    before_rule.push_back(move_watch.rule_id[row]);
    before_version.push_back(move_watch.version[row]);
    before_state.push_back(move_watch.state[row]);
  end
  apb.read_ok(DNB_REG_STATUS, status);
  phase_before = status[DNB_STATUS_PHASE];
  void'(dnb_model_rule_state(int'(x.rule_id), profile, version_before, entries));

  // The REENCODE of X under traffic
  ring.post_reencode(plan, cmd);
  ring.collect(cmd + 1);
  rules_expect(cmd, DNB_CS_NO_SLOT, DNB_CR_NONE, "REENCODE of X");
  chain_model_agrees(cmd, DNB_CS_NO_SLOT, 0, "REENCODE of X");
  check(int'(ring.result[cmd].moves) == ring.pm.moves && ring.result[cmd].moves == 0,
        $sformatf("REENCODE of X: MOVES %0d, the placement model %0d and the case 0",
                  ring.result[cmd].moves, ring.pm.moves));
  check(ring.result[cmd].entries == 0, $sformatf("REENCODE of X: ENTRIES %0d after NO_SLOT",
                                                 ring.result[cmd].entries));
  check(ring.own_overlap[cmd] == 1,
        $sformatf("REENCODE of X: the testbench counts %0d entries that the new entries overlap, the case 1 (f)",
                  ring.own_overlap[cmd]));
  rules_traffic_stop();
  sb.settle();

  // No partial state: rows in the row copy and read back, the version, the
  // phase and the lookups
  changed = 0;
  for (int row = 0; row < DNB_ROWS; row++)
    if (move_watch.value[row] != before_value[row] || move_watch.mask[row] != before_mask[row] ||
        move_watch.rule_id[row] != before_rule[row] ||
        move_watch.version[row] != before_version[row] ||
        move_watch.state[row] != before_state[row]) begin
      changed++;
      if (changed <= 4)
        $display("reencode_r26: row %0d holds rule %0d version %0d state %03b, before rule %0d version %0d state %03b",
                 row, move_watch.rule_id[row], move_watch.version[row], move_watch.state[row],
                 before_rule[row], before_version[row], before_state[row]);
    end
  check(changed == 0, $sformatf("reencode_r26: %0d rows of the row copy changed by the refused REENCODE",
                                changed));
  check(r26_layout(all, '{0, 1, 2, 3, 4, 5}, "reencode_r26 after the REENCODE"),
        "reencode_r26: every rule in its position after the REENCODE");
  ring.pause();
  changed = 0;
  for (int row = 0; row < 8; row++) begin
    bit [159:0] v;
    bit [159:0] m;
    bit [31:0] meta;
    bit [31:0] row_status;
    writer.read_row(0, row, v, m, meta, row_status);
    if (row_status[DNB_ESTAT_PARITY_ERR] || row_status[DNB_ESTAT_STATE_CODE+:3] != before_state[row] ||
        (before_state[row] != ROW_FREE &&
         (v != before_value[row] || m != before_mask[row] ||
          meta[DNB_META_RULE_ID+:10] != before_rule[row] ||
          meta[DNB_META_VERSION] != before_version[row]))) begin
      changed++;
      check(0, $sformatf("reencode_r26: row %0d reads rule %0d version %0d state %03b parity error %0b, before rule %0d version %0d state %03b",
                         row, meta[DNB_META_RULE_ID+:10], meta[DNB_META_VERSION],
                         row_status[DNB_ESTAT_STATE_CODE+:3], row_status[DNB_ESTAT_PARITY_ERR],
                         before_rule[row], before_version[row], before_state[row]));
    end
  end
  ring.resume();
  void'(dnb_model_rule_state(int'(x.rule_id), profile, version_after, entries));
  check(version_after == version_before,
        $sformatf("reencode_r26: X at version %0d after the REENCODE, %0d before", version_after,
                  version_before));
  check(move_watch.rows_of(int'(x.rule_id)) == 1 && move_watch.rule_id[3] == x.rule_id &&
        move_watch.version[3] == 1'(version_before),
        $sformatf("reencode_r26: %0d rows of X, the case leaves its old entry alone in row 3",
                  move_watch.rows_of(int'(x.rule_id))));
  apb.read_ok(DNB_REG_STATUS, status);
  check(status[DNB_STATUS_PHASE] == phase_before && int'(status[DNB_STATUS_PHASE]) == dnb_model_phase(),
        $sformatf("reencode_r26: STATUS.PHASE %0b after the REENCODE, %0b before, model phase %0d",
                  status[DNB_STATUS_PHASE], phase_before, dnb_model_phase()));
  chain_keys_unchanged(keys, answers, "after the NO_SLOT of the REENCODE");
  chain_finish("reencode_r26");
endtask

// =============================================================================
// reencode_r26_shared
// =============================================================================
// X of reencode_r26 placed with two moves because an earlier listed rule
// has set the budget. A spacer s at position 0 is deleted, n1 takes 1, A's
// old entry 2, X's old entry 3, f 4 and g 5, and the rest is free. The list
// is A, X. A's new entry overlaps f and g and precedes them, and neither
// entry of X, so its window holds position 0 alone, free: it is placed there
// without a move, and its search leaves the positions of f and g in the
// budget. X's new entry overlaps only f, its window 0 to 3 is full, and the
// chain f, g takes two moves within the budget of two entries: g to the last
// position, then f to 5, and X's new entry to 4.
task automatic test_reencode_r26_shared();
  dnb_stimulus stim;
  dnb_reencode_plan plan;
  dnb_rule_t s;
  dnb_rule_t n1;
  dnb_rule_t a;
  dnb_rule_t x;
  dnb_rule_t f;
  dnb_rule_t g;
  dnb_rule_t all[$];
  dnb_rule_t next[$];
  string names[$];
  dnb_packet_t keys[$];
  int answers[$];
  int code;
  int cmd;
  int status_model;
  int reason;
  int active;
  int last;

  stim = new();
  r26_start(stim, DNB_PROF_IPV4, code);
  if (code == 0) begin
    check(0, "reencode_r26_shared: the active tables do not code the range in source layer 0, so there is no case to check");
    return;
  end
  s = chain_filler(DNB_PROF_IPV4, 5, 0);
  n1 = chain_filler(DNB_PROF_IPV4, 10, 1);
  a = r26_coded(chain_rule(DNB_PROF_IPV4, 15, CHAIN_ANY, CHAIN_ANY, 1), code);
  x = r26_coded(chain_rule(DNB_PROF_IPV4, 30, 1, CHAIN_ANY, 0), code);
  f = chain_rule(DNB_PROF_IPV4, 40, 1, 1, CHAIN_ANY);
  g = chain_rule(DNB_PROF_IPV4, 50, 1, 1, 1);
  if (!chain_graph('{s, n1, a, x, f, g}, '{"s", "n1", "A", "X", "f", "g"},
                   '{"A-f", "A-g", "X-f", "f-g"}, "reencode_r26_shared")) return;
  all = '{n1, a, x, f, g};
  names = '{"n1", "A", "X", "f", "g"};

  chain_insert(s, DNB_CS_OK, 0, "INSERT s", cmd);
  foreach (all[i]) chain_insert(all[i], DNB_CS_OK, 0, {"INSERT ", names[i]}, cmd);
  rules_command(DNB_CMD_DELETE, s, cmd);
  rules_known.delete(int'(s.rule_id));
  rules_expect(cmd, DNB_CS_OK, DNB_CR_NONE, "DELETE s");
  if (!r26_layout(all, '{1, 2, 3, 4, 5}, "reencode_r26_shared before the REENCODE")) begin
    check(0, "reencode_r26_shared: position 0 is not free with n1, A, X, f and g in positions 1 to 5 and the rest free, so there is no case to check");
    return;
  end

  // The new entries against every entry that their searches meet: A's
  // before any PLACE, X's after A's
  plan = r26_plan('{a, x}, next);
  status_model = re_model_status(plan, reason);
  if (status_model != DNB_CS_OK || next[1].src_code == code) begin
    check(0, $sformatf("reencode_r26_shared: the model gives status %0d reason %0d for the REENCODE of A and X, whose code goes from %0d to %0d, so there is no case to check",
                       status_model, reason, code, next[1].src_code));
    return;
  end
  active = dnb_model_phase();
  check(r26_overlap(next[0], 1 - active, g, -1) && r26_overlap(next[0], 1 - active, f, -1) &&
        !r26_overlap(next[0], 1 - active, n1, -1) && !r26_overlap(next[0], 1 - active, x, -1),
        "reencode_r26_shared: A's new entry overlaps f and g, and neither n1 nor X's old entry");
  check(r26_overlap(next[1], 1 - active, f, -1) && !r26_overlap(next[1], 1 - active, g, -1) &&
        !r26_overlap(next[1], 1 - active, n1, -1) && !r26_overlap(next[1], 1 - active, next[0], 1 - active) &&
        !r26_overlap(next[1], 1 - active, a, active),
        "reencode_r26_shared: X's new entry overlaps f, and not g, n1, A's new entry or A's pinned old entry");
  check(rule_expansion(next[0]) == 1 && rule_expansion(next[1]) == 1,
        "reencode_r26_shared: A and X have one new entry each");

  // The REENCODE of A and X under traffic
  chain_keys(stim, all, 8, keys, answers);
  ring.post_reencode(plan, cmd);
  ring.collect(cmd + 1);
  rules_expect(cmd, DNB_CS_OK, DNB_CR_NONE, "REENCODE of A and X");
  chain_model_agrees(cmd, DNB_CS_OK, 2, "REENCODE of A and X");
  check(ring.result[cmd].moves == 2 && ring.result[cmd].entries == 2,
        $sformatf("REENCODE of A and X: MOVES %0d ENTRIES %0d, the case 2 and 2",
                  ring.result[cmd].moves, ring.result[cmd].entries));
  check(ring.own_overlap[cmd] == 2,
        $sformatf("REENCODE of A and X: the testbench counts %0d entries that the new entries overlap, the case 2 (f and g)",
                  ring.own_overlap[cmd]));
  if (ring.result[cmd].status == DNB_CS_OK) begin
    rules_known[int'(a.rule_id)] = next[0];
    rules_known[int'(x.rule_id)] = next[1];
    re_active = plan;
  end

  // A at 0 without a move, X at 4 and only f and g moved
  last = rules_profile_size(DNB_PROF_IPV4) - 1;
  void'(r26_layout('{next[0], n1, next[1], f, g}, '{0, 1, 4, 5, last},
                   "reencode_r26_shared after the REENCODE"));
  check(move_watch.rows_of(int'(a.rule_id)) == 1 && move_watch.rows_of(int'(x.rule_id)) == 1,
        $sformatf("reencode_r26_shared: %0d rows of A and %0d of X after the REENCODE, one each",
                  move_watch.rows_of(int'(a.rule_id)), move_watch.rows_of(int'(x.rule_id))));
  chain_keys_unchanged(keys, answers, "after the REENCODE of A and X");
  chain_finish("reencode_r26_shared");
endtask
