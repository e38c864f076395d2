// =============================================================================
// dnb_tests_update2.svh : counters across DELETE and moves across banks
// =============================================================================

// =============================================================================
// Counted key stream
// =============================================================================
typedef struct {
  bit [15:0] tag;
  bit [1:0]  profile;
  bit        hit;
  bit [9:0]  rule_id;
  bit [31:0] action;
  bit        error;
} update_result_t;

// A counter read, or the counter clear of an INSERT, kept in order and
// checked once the ledger has been built
localparam int UPDATE_READ         = 0;
localparam int UPDATE_INSERT_CLEAR = 1;

typedef struct {
  int        kind;
  int        id;
  bit        clear;
  bit        exact;
  longint    packets;
  longint    bytes;
  bit [31:0] status;
  longint    start_edge;
  longint    end_edge;
  string     what;
} update_event_t;

dnb_packet_t    update_templates[$];
dnb_packet_t    update_keys[$];
longint         update_accept[$];
update_result_t update_results[$];
update_event_t  update_events[$];
bit             update_stop;
bit             update_running;
bit             update_watching;

// Results as presented, in order
task automatic update_watch();
  while (update_watching) begin
    @(posedge clk);
    if (rif.rst_n === 1'b1 && rif.valid === 1'b1) begin
      update_result_t r;
      r.tag     = rif.tag;
      r.profile = rif.profile;
      r.hit     = rif.hit;
      r.rule_id = rif.rule_id;
      r.action  = rif.action;
      r.error   = rif.error;
      update_results.push_back(r);
    end
  end
endtask

// One key offered in every cycle, drawn from the templates with random
// frame lengths, until stopped
task automatic update_stream();
  dnb_packet_t p;
  update_running = 1'b1;
  p = update_templates[0];
  while (!update_stop) begin
    p = update_templates[$urandom % update_templates.size()];
    p.frame_len = dnb_count_driver::random_length();
    p.tag = drv.next_tag;
    drv.put(p, 1'b1);
    @(posedge clk);
    if (kif.valid === 1'b1 && kif.ready === 1'b1) begin
      sb.expect_key(p, kif.cycle);
      update_keys.push_back(p);
      update_accept.push_back(kif.cycle);
      drv.accepted++;
      drv.next_tag++;
    end
  end
  drv.put(p, 1'b0);
  update_running = 1'b0;
endtask

task automatic update_stream_start();
  update_stop = 1'b0;
  update_running = 1'b1;
  fork
    update_stream();
  join_none
endtask

task automatic update_stream_stop();
  update_stop = 1'b1;
  wait (!update_running);
  drain();
endtask

task automatic update_read(int id, bit clear, bit exact, string what);
  update_event_t e;
  e.kind  = UPDATE_READ;
  e.id    = id;
  e.clear = clear;
  e.exact = exact;
  e.what  = what;
  cnt_host.read(id, clear, e.packets, e.bytes, e.status, e.start_edge, e.end_edge);
  update_events.push_back(e);
endtask

// The INSERT's clear takes every count of results accepted before its
// record was fetched, since no earlier key can see the new rule
function automatic void update_insert_clear(int id, int cmd, string what);
  update_event_t e;
  e.kind       = UPDATE_INSERT_CLEAR;
  e.id         = id;
  e.start_edge = sb.fetch_at[cmd];
  e.end_edge   = sb.fetch_at[cmd];
  e.what       = what;
  update_events.push_back(e);
endfunction

// Ledger from the model's answer for each key under the table that the
// scoreboard's window rule gives it, which is the first table of its
// window that yields the result presented. Returns the keys without one.
function automatic int update_build_ledger();
  int floor_table;
  int unmatched;
  floor_table = 0;
  unmatched = 0;
  cnt_ledger.reset();
  check(update_results.size() == update_keys.size(),
        $sformatf("%0d results watched for %0d keys", update_results.size(), update_keys.size()));
  foreach (update_keys[n]) begin
    dnb_expect_t x;
    update_result_t got;
    longint accept;
    int lo;
    int hi;
    int found;
    if (n >= update_results.size()) break;
    got = update_results[n];
    accept = update_accept[n];
    if (got.tag != update_keys[n].tag) begin
      unmatched++;
      continue;
    end
    lo = 0;
    hi = 0;
    foreach (sb.fetch_at[c]) if (sb.fetch_at[c] >= 0 && sb.fetch_at[c] <= accept) hi = c + 1;
    foreach (sb.cpl_aw_at[c]) if (sb.cpl_aw_at[c] >= 0 && sb.cpl_aw_at[c] < accept) lo = c + 1;
    if (lo < floor_table) lo = floor_table;
    if (hi < lo) hi = lo;
    found = -1;
    for (int j = lo; j <= hi && found < 0; j++) begin
      x = sb.answer_at(update_keys[n], j);
      if (x.profile == got.profile && x.hit == got.hit && x.rule_id == got.rule_id &&
          x.action == got.action && x.error == got.error)
        found = j;
    end
    if (found < 0) begin
      unmatched++;
      continue;
    end
    floor_table = found;
    if (x.hit && !x.error) cnt_ledger.add(int'(x.rule_id), update_keys[n].frame_len, accept);
  end
  return unmatched;
endfunction

// Every read against the ledger, in the order taken
function automatic void update_check_events();
  foreach (update_events[i]) begin
    update_event_t e;
    int id;
    e = update_events[i];
    id = e.id;
    if (e.kind == UPDATE_INSERT_CLEAR) begin
      cnt_ledger.taken[id] = cnt_ledger.count_by(id, e.end_edge);
      cnt_ledger.seen[id]  = cnt_ledger.taken[id];
      continue;
    end
    if (e.exact) begin
      longint want;
      want = longint'(cnt_ledger.count_by(id, e.end_edge) - cnt_ledger.taken[id]);
      check(e.packets == want, $sformatf("%s: rule %0d counts %0d packets, the model's %0d",
                                         e.what, id, e.packets, want));
    end
    begin
      string problem;
      problem = cnt_ledger.check_read(id, e.packets, e.bytes, e.clear, e.start_edge, e.end_edge);
      check(problem == "", {e.what, ": ", problem});
    end
    check(e.status == 32'h0, $sformatf("%s: rule %0d CNT_STATUS 0x%08h", e.what, id, e.status));
  end
endfunction

// Sample keys of the target that the model gives to it, with the rules
// held in the model only while they are judged
function automatic int update_target_wins(dnb_stimulus stim, dnb_rule_t others[$],
                                          dnb_rule_t target, int samples);
  int won;
  foreach (others[i]) others[i].handle = model_add_rule(others[i]);
  target.handle = model_add_rule(target);
  won = 0;
  for (int n = 0; n < samples; n++) begin
    dnb_packet_t p;
    int profile;
    int hit;
    int rule_id;
    int action;
    int error;
    p = stim.packet_from_rule(target, 1'b0);
    if (dnb_model_lookup(int'(p.ip_version), int'(p.direction), p.src_addr, p.dst_addr,
                         int'(p.src_port), int'(p.dst_port), int'(p.protocol),
                         int'(p.tcp_flags), int'(p.frag_flags), int'(p.ingress_port),
                         int'(p.egress_port), int'(p.vlan_id), int'(p.vlan_pri), profile, hit,
                         rule_id, action, error) == target.handle)
      won++;
  end
  foreach (others[i]) dnb_model_rule_remove(others[i].handle);
  dnb_model_rule_remove(target.handle);
  return won;
endfunction

// =============================================================================
// delete_counters
// =============================================================================
// Traffic hits a rule R in about half of the cycles while R is read and
// cleared, deleted, refused and inserted again. R and the background rules
// are drawn so that the model finds keys that R wins. Counts are checked
// against the ledger once every result has been judged by the scoreboard.
task automatic test_delete_counters();
  dnb_stimulus stim;
  dnb_rule_t others[$];
  dnb_rule_t target;
  dnb_record_t rec;
  dnb_packet_t hits[$];
  dnb_packet_t rest[$];
  int cmd;
  int first_delete;
  int id;
  int unmatched;
  int in_window;
  int cycles;
  longint packets;
  longint bytes;
  bit [31:0] status;
  longint start_edge;
  longint end_edge;
  int background_ids[$];
  int won;
  int draws;

  cnt_env();
  stim = new();
  shuffle_rule_ids();
  cycles = plusarg_int("TRAFFIC", 1500);
  rules_setup(16'h5555);
  update_templates.delete();
  update_keys.delete();
  update_accept.delete();
  update_results.delete();
  update_events.delete();

  // Rule set in precedence order, R last and with four entries. Inserts
  // are kept in that order because a rule that precedes a run of adjacent
  // overlapping entries may end in NO_SLOT by the placement rules. The
  // background set and the place of R are drawn again until the model
  // finds keys that R wins.
  for (int i = 0; i < 12; i++) background_ids.push_back(take_rule_id());
  id = take_rule_id();
  draws = 0;
  do begin
    others.delete();
    foreach (background_ids[i])
      others.push_back(rules_random_rule(stim, DNB_PROF_IPV4, background_ids[i], stim.pick(2),
                                         1'b0));
    target = rule_any(DNB_PROF_IPV4, 1000, id, 1'b0, 32'h0000_0d01);
    target.dst_addr = {96'h0, 8'd10, 8'(stim.pick(256)), 16'h0};
    target.dst_len = 16;
    target.src_lo = 16'd1;
    target.src_hi = 16'd6;
    won = update_target_wins(stim, others, target, 48);
    draws++;
  end while (won < 12 && draws < 40);
  $display("delete_counters: R wins %0d of 48 sample keys by the model after %0d draws", won,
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

  // Keys that R wins, and keys near the other rules
  for (int n = 0; n < 24; n++) begin
    dnb_packet_t p;
    if (cnt_key_for(stim, target, p)) hits.push_back(p);
  end
  check(hits.size() >= 8, $sformatf("%0d keys found that R wins", hits.size()));
  stim.mixed_keys(others, hits.size(), 3'b001, rest);
  foreach (hits[i]) update_templates.push_back(hits[i]);
  foreach (rest[i]) update_templates.push_back(rest[i]);

  update_watching = 1'b1;
  fork
    update_watch();
  join_none
  update_read(id, 1'b0, 1'b1, "R after its INSERT, before traffic");

  // Read-and-clear under traffic, then DELETE while keys still hit R
  update_stream_start();
  repeat (cycles) @(posedge clk);
  update_read(id, 1'b1, 1'b0, "read-and-clear of R under traffic");
  repeat (cycles / 2) @(posedge clk);
  ring.post(rule_record(DNB_CMD_DELETE, target), first_delete);
  ring.collect(first_delete + 1);
  rules_known.delete(id);
  rules_expect(first_delete, DNB_CS_OK, DNB_CR_NONE, "DELETE of R under traffic");

  // Final totals, kept by a refused INSERT, then taken by a read with CLEAR
  update_read(id, 1'b0, 1'b1, "R right after its DELETE");
  rec = rule_record(DNB_CMD_INSERT, target);
  rec[4] = 1'b1;
  rules_record(rec, cmd);
  rules_expect(cmd, DNB_CS_MALFORMED, DNB_CR_RESERVED, "INSERT of R with a reserved W0 bit");
  update_read(id, 1'b0, 1'b1, "deleted R after a MALFORMED INSERT");
  update_read(id, 1'b1, 1'b1, "read-and-clear of the deleted R");
  update_read(id, 1'b0, 1'b1, "deleted R after its read-and-clear");

  // INSERT again under traffic, own hits only, and a refused INSERT of a
  // live ID that must not clear them
  rules_command(DNB_CMD_INSERT, target, cmd);
  rules_expect(cmd, DNB_CS_OK, DNB_CR_NONE, "INSERT of R again");
  update_insert_clear(id, cmd, "INSERT of R again");
  update_read(id, 1'b0, 1'b0, "R inserted again, under traffic");
  repeat (cycles / 2) @(posedge clk);
  update_read(id, 1'b0, 1'b0, "R before an EXISTS");
  rules_record(rule_record(DNB_CMD_INSERT, target), cmd);
  rules_expect(cmd, DNB_CS_EXISTS, DNB_CR_NONE, "INSERT of the live R");
  update_read(id, 1'b0, 1'b0, "R after an EXISTS");
  repeat (cycles / 2) @(posedge clk);

  // DELETE with counts left unread, then INSERT in a quiet moment, which
  // must start from zero
  ring.post(rule_record(DNB_CMD_DELETE, target), cmd);
  ring.collect(cmd + 1);
  rules_known.delete(id);
  rules_expect(cmd, DNB_CS_OK, DNB_CR_NONE, "second DELETE of R");
  update_read(id, 1'b0, 1'b1, "R after its second DELETE");
  update_stream_stop();
  cnt_host.read(id, 1'b0, packets, bytes, status, start_edge, end_edge);
  check(packets > 0, "the deleted R holds counts that were never read");
  rec = rule_record(DNB_CMD_INSERT, target);
  rec[DNB_CMDF_RSVD_TAIL+3] = 1'b1;
  rules_record(rec, cmd);
  rules_expect(cmd, DNB_CS_MALFORMED, DNB_CR_RESERVED, "INSERT of R with a reserved tail bit");
  update_read(id, 1'b0, 1'b1, "deleted R after a second MALFORMED INSERT");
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

  // R hits accepted inside the first DELETE's window were counted
  in_window = cnt_ledger.count_by(id, sb.cpl_aw_at[first_delete]) -
              cnt_ledger.count_by(id, sb.fetch_at[first_delete] - 1);
  $display("delete_counters: %0d keys, %0d counted results of R in all, %0d inside the first DELETE's window, %0d reads",
           update_keys.size(), cnt_ledger.steps[id].size(), in_window, update_events.size());
  check(cnt_ledger.steps[id].size() > 0, "no key that R wins by the model was sent");
  check(in_window > 0, "some counted results of R were accepted inside the first DELETE's window");
  rules_report("delete_counters");
endtask

// =============================================================================
// move_chain_bank
// =============================================================================
// Banks 0 and 2 form the IPv4 profile, so that position 127 in bank 0 and
// position 128 in bank 2 are neighbours across the unbound bank 1. Fillers
// of one entry that overlap nothing take most of the profile, some ahead of
// and the rest behind a head rule (TCP only), a group of eight rules and a
// new rule of four entries. The head and the new rule overlap each other
// and every group rule, the group rules do not overlap one another, and no
// filler overlaps any of them. The new rule's precedence lies between the
// head and the group, so its entries need moves once no free position is
// left between them. The fill is chosen by playing candidate fills into the
// placement model until one makes the new rule move a group entry from one
// bank to the other, and is then run on the block with every command
// compared with the model.
localparam int CHAIN_GROUP = 8;

typedef struct {
  dnb_rule_t order[$];
  dnb_rule_t group[$];
  dnb_rule_t head;
  dnb_rule_t wide;
} chain_case_t;

// Fillers overlap nothing, and those ahead of the head precede it. The
// fillers go in by index or in reverse, with rising or falling rule IDs
// (bits 0 and 1 of order), and the head and group after filler number at.
function automatic chain_case_t chain_build(int fillers, int ahead, int at, int order);
  chain_case_t c;
  c.head = rule_any(DNB_PROF_IPV4, 298, 900, 1'b0, 32'h0000_0a00);
  c.head.dst_addr = {96'h0, 8'd10, 24'h0};
  c.head.dst_len = 8;
  c.head.proto_value = 8'd6;
  c.head.proto_mask = 8'h00;
  for (int k = 0; k < CHAIN_GROUP; k++) begin
    dnb_rule_t r;
    r = rule_any(DNB_PROF_IPV4, 300, 901 + k, 1'b0, 32'h0000_0b00 + 32'(k));
    r.dst_addr = {96'h0, 8'd10, 8'(k + 1), 16'h0};
    r.dst_len = 16;
    c.group.push_back(r);
  end
  c.wide = rule_any(DNB_PROF_IPV4, 299, 950, 1'b0, 32'h0000_0c00);
  c.wide.dst_addr = {96'h0, 8'd10, 24'h0};
  c.wide.dst_len = 8;
  c.wide.src_lo = 16'd1;
  c.wide.src_hi = 16'd6;

  for (int n = 0; n < fillers; n++) begin
    dnb_rule_t r;
    int i;
    i = order[0] ? fillers - 1 - n : n;
    r = rule_any(DNB_PROF_IPV4, i < ahead ? 200 : 400, order[1] ? 800 - n : 10 + n, 1'b0,
                 32'h0001_0000 + 32'(i));
    r.dst_addr = {96'h0, 8'd20 + 8'(i / 256), 8'(i % 256), 16'h0};
    r.dst_len = 16;
    c.order.push_back(r);
    if (n == at) begin
      c.order.push_back(c.head);
      foreach (c.group[k]) c.order.push_back(c.group[k]);
    end
  end
  c.order.push_back(c.wide);
  return c;
endfunction

// Row of each entry of a rule in the placement model
function automatic void chain_rows(int rule_id, ref int rows[$]);
  rows.delete();
  for (int row = 0; row < DNB_ENTRIES; row++) begin
    int id;
    int version;
    if (dnb_pm_row(row, id, version) != PLACE_FREE && id == rule_id) rows.push_back(row);
  end
endfunction

// Plays a case into a fresh placement model. Returns the new rule's moves,
// and crossed tells whether a group entry changed bank.
function automatic int chain_play(chain_case_t c, bit [15:0] binding, output bit crossed,
                                  output bit all_placed);
  dnb_rule_t order[$];
  int start_row[int];
  int moves;
  dnb_pm_init(DNB_BANKS, TB_ROWS, PLACE_CHAIN_DEPTH);
  for (int b = 0; b < DNB_BANKS; b++) dnb_pm_bind(b, int'(binding[2*b+:2]));
  order = c.order;
  crossed = 1'b0;
  all_placed = 1'b1;
  moves = 0;
  foreach (order[i]) begin
    bit [319:0] values[$];
    bit [319:0] masks[$];
    dnb_record_t rec;
    int moved;
    if (i == order.size() - 1) begin
      foreach (c.group[k]) begin
        int rows[$];
        chain_rows(int'(c.group[k].rule_id), rows);
        start_row[int'(c.group[k].rule_id)] = rows.size() > 0 ? rows[0] : -1;
      end
    end
    rec = rule_record(DNB_CMD_INSERT, order[i]);
    dnb_place_mirror::record_entries(rec, rec[DNB_CMDF_SRC_FIELD+:64], rec[DNB_CMDF_DST_FIELD+:64],
                                     -1, values, masks);
    dnb_pm_command();
    dnb_pm_begin(DNB_PROF_IPV4 + 1, int'(order[i].rule_id), 1, int'(order[i].prio), values.size());
    foreach (values[n]) if (dnb_pm_place(values[n], masks[n]) != 0) all_placed = 1'b0;
    moved = dnb_pm_moves();
    if (!all_placed) return moved;
    dnb_pm_commit(int'(order[i].rule_id), 1);
    if (i == order.size() - 1) moves = moved;
  end
  foreach (c.group[k]) begin
    int rows[$];
    chain_rows(int'(c.group[k].rule_id), rows);
    if (rows.size() > 0 && start_row[int'(c.group[k].rule_id)] >= 0 &&
        rows[0] / DNB_ROWS != start_row[int'(c.group[k].rule_id)] / DNB_ROWS)
      crossed = 1'b1;
  end
  return moves;
endfunction

task automatic test_move_chain_bank();
  dnb_stimulus stim;
  chain_case_t c;
  dnb_rule_t order[$];
  dnb_packet_t keys[$];
  bit [15:0] binding;
  bit found;
  int size;
  int model_moves;
  int tried;
  int cmd;
  int unsigned mismatches_before;

  stim = new();
  binding = 16'h0011;
  size = 2 * DNB_ROWS;

  // A fill that makes the new rule move a group entry across the banks
  found = 1'b0;
  tried = 0;
  while (!found && tried < 400) begin
    bit crossed;
    bit all_placed;
    int fillers;
    int ahead;
    fillers = size - CHAIN_GROUP - 1 - 4 - stim.pick(36);
    ahead = fillers / 2 - 30 + stim.pick(61);
    c = chain_build(fillers, ahead, stim.chance(50) ? 0 : fillers / 2, stim.pick(4));
    model_moves = chain_play(c, binding, crossed, all_placed);
    tried++;
    found = all_placed && model_moves > 0 && crossed;
  end
  $display("move_chain_bank: %0d fills played into the placement model, %0s", tried,
           found ? $sformatf("the last with %0d moves of the new rule across the banks", model_moves)
                 : "none moves a group entry across the banks");
  if (!found) begin
    check(0, "no fill found in which the new rule moves an entry from one bank to the other");
    return;
  end

  // The case on the block
  rules_setup(binding);
  rules_place_check();
  ring.check_moves = 1'b1;
  order = c.order;
  for (int i = 0; i < order.size() - 1; i++) begin
    ring.post(rule_record(DNB_CMD_INSERT, order[i]), cmd);
    rules_known[int'(order[i].rule_id)] = order[i];
    if (ring.outstanding() >= 8) ring.collect(ring.completed + 1);
  end
  ring.collect_all();
  check(ring.status_count[DNB_CS_OK] == order.size() - 1,
        $sformatf("%0d of %0d fill commands OK", ring.status_count[DNB_CS_OK], order.size() - 1));

  // The new rule under full traffic
  rules_traffic_start(stim);
  rules_command(DNB_CMD_INSERT, c.wide, cmd);
  rules_expect(cmd, DNB_CS_OK, DNB_CR_NONE, "INSERT of the new rule");
  check(int'(ring.result[cmd].moves) == model_moves,
        $sformatf("INSERT of the new rule: MOVES %0d, the placement model %0d", ring.result[cmd].moves,
                  model_moves));
  rules_traffic_stop();
  sb.settle();

  // Keys of every group entry now belong to the new rule
  mismatches_before = sb.mismatches;
  foreach (c.group[k]) begin
    dnb_packet_t p;
    int profile;
    int hit;
    int rule_id;
    int action;
    int error;
    p = stim.packet_from_rule(c.group[k], 1'b0);
    p.src_port = 16'd1 + 16'(stim.pick(6));
    p.protocol = 8'd17;
    void'(dnb_model_lookup(int'(p.ip_version), int'(p.direction), p.src_addr, p.dst_addr,
                           int'(p.src_port), int'(p.dst_port), int'(p.protocol),
                           int'(p.tcp_flags), int'(p.frag_flags), int'(p.ingress_port),
                           int'(p.egress_port), int'(p.vlan_id), int'(p.vlan_pri), profile,
                           hit, rule_id, action, error));
    check(hit != 0 && rule_id == int'(c.wide.rule_id),
          $sformatf("model: a key of rule %0d gives rule %0d, not the new rule %0d",
                    c.group[k].rule_id, rule_id, c.wide.rule_id));
    keys.push_back(p);
  end
  send(keys, 100);
  sb.settle();
  check(sb.mismatches == mismatches_before,
        $sformatf("%0d mismatches on keys that the new rule must win", sb.mismatches - mismatches_before));
  rules_report("move_chain_bank");
  $display("move_chain_bank: %0d MOVE operations probed, %0d moves reported, %0d rows free",
           ring.moves_probed, ring.moves_total, dnb_model_free_rows(DNB_PROF_IPV4));
  check(ring.moves_probed == ring.moves_total, "every reported move probed at the array");
endtask
