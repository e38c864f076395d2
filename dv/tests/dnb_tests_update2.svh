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
// Placement model of the rule management rules, section 3.2, for IPv4 rules
// whose fields other than the destination address and the port ranges are
// don't-care, and whose entries all overlap the same rules. Rows are the
// positions of one profile from its first bank on.
int place_owner[$];
dnb_rule_t place_rules[int];
bit place_ov[int];
bit place_mv[int];
int place_moves;

function automatic bit place_overlap(dnb_rule_t a, dnb_rule_t b);
  int length;
  bit [31:0] mask;
  length = a.dst_len < b.dst_len ? a.dst_len : b.dst_len;
  mask = (length == 0) ? 32'h0 : ~32'h0 << (32 - length);
  return ((a.dst_addr[31:0] ^ b.dst_addr[31:0]) & mask) == 32'h0 &&
      a.src_lo <= b.src_hi && b.src_lo <= a.src_hi && a.dst_lo <= b.dst_hi && b.dst_lo <= a.dst_hi;
endfunction

function automatic void place_reset(int rows);
  place_owner.delete();
  place_rules.delete();
  for (int row = 0; row < rows; row++) place_owner.push_back(-1);
endfunction

// First free row from start to last, else the last free row before start
function automatic int place_pick(int first, int last, int start);
  for (int q = start; q <= last; q++) if (place_owner[q] < 0) return q;
  for (int q = (start <= last) ? start - 1 : last; q >= first; q--) if (place_owner[q] < 0) return q;
  return -1;
endfunction

function automatic bit place_movable(int row);
  return place_ov.exists(row) && !place_mv.exists(row);
endfunction

function automatic void place_move(int source, int destination);
  place_owner[destination] = place_owner[source];
  place_owner[source] = -1;
  place_ov.delete(source);
  place_mv[destination] = 1'b1;
  place_moves++;
endfunction

function automatic bit place_chain(int row, int inner, bit down, int level);
  dnb_rule_t candidate;
  int bound;
  int destination;
  int first;
  candidate = place_rules[place_owner[row]];
  bound = -1;
  if (down) begin
    for (int q = row + 1; q < place_owner.size() && bound < 0; q++)
      if (place_owner[q] >= 0 && place_owner[q] != int'(candidate.rule_id) &&
          place_overlap(candidate, place_rules[place_owner[q]])) bound = q;
    destination = place_pick(inner + 1, (bound < 0) ? place_owner.size() - 1 : bound - 1, place_owner.size());
  end else begin
    for (int q = row - 1; q >= 0 && bound < 0; q--)
      if (place_owner[q] >= 0 && place_owner[q] != int'(candidate.rule_id) &&
          place_overlap(candidate, place_rules[place_owner[q]])) bound = q;
    first = (bound < 0) ? 0 : bound + 1;
    destination = place_pick(first, inner - 1, first);
  end
  if (destination >= 0) begin
    place_move(row, destination);
    return 1'b1;
  end
  if (bound >= 0 && level < 8 && place_movable(bound) && (down ? bound > inner : bound < inner)) begin
    if (place_chain(bound, bound, down, level + 1)) begin
      place_move(row, bound);
      return 1'b1;
    end
  end
  return 1'b0;
endfunction

// One command of the given entries, 1 when every entry is placed
function automatic bit place_command(dnb_rule_t r, int entries);
  place_rules[int'(r.rule_id)] = r;
  place_ov.delete();
  place_mv.delete();
  for (int n = 0; n < entries; n++) begin
    forever begin
      int hi;
      int lo;
      int first;
      int last;
      int row;
      hi = -1;
      lo = -1;
      foreach (place_owner[q]) begin
        if (place_owner[q] < 0 || place_owner[q] == int'(r.rule_id) ||
            !place_overlap(r, place_rules[place_owner[q]])) continue;
        place_ov[q] = 1'b1;
        if (precedes(place_rules[place_owner[q]], r)) hi = q;
        else if (lo < 0) lo = q;
      end
      first = (hi < 0) ? 0 : hi + 1;
      last = (lo < 0) ? place_owner.size() - 1 : lo - 1;
      row = place_pick(first, last, (hi < 0 && lo < 0) ? first : (first + last + 1) / 2);
      if (row >= 0) begin
        place_owner[row] = int'(r.rule_id);
        break;
      end
      if (lo >= 0 && place_movable(lo) && place_chain(lo, (hi > lo) ? hi : lo, 1'b1, 1)) continue;
      if (hi >= 0 && place_movable(hi) && place_chain(hi, (lo >= 0 && lo < hi) ? lo : hi, 1'b0, 1)) continue;
      foreach (place_owner[q]) if (place_owner[q] == int'(r.rule_id)) place_owner[q] = -1;
      return 1'b0;
    end
  end
  return 1'b1;
endfunction

// Rule ID of every VALID row of the first banks, read by READ_ROW while
// paused, -1 elsewhere
task automatic update_row_map(int rows, output int owner[$]);
  bit [31:0] meta;
  owner.delete();
  ring.pause();
  for (int row = 0; row < rows; row++) begin
    apb.write_ok(DNB_REG_ENTRY_CMD, entry_cmd_word(row, DNB_ECMD_READ_ROW));
    apb.read_ok(DNB_REG_ENTRY_META, meta);
    owner.push_back(meta[DNB_META_STATE+:2] == DNB_SW_VALID ? int'(meta[DNB_META_RULE_ID+:10]) : -1);
  end
  writer.staged_known = 1'b0;
  ring.resume();
endtask

// Rows of a rule against the placement model
function automatic void update_expect_rows(int owner[$], int id, string what);
  int found;
  int expected;
  found = 0;
  expected = 0;
  foreach (owner[row]) if (owner[row] == id) found++;
  foreach (place_owner[row]) begin
    if (place_owner[row] != id) continue;
    expected++;
    check(row < owner.size() && owner[row] == id,
          $sformatf("%s: row %0d holds rule %0d, rule %0d expected", what, row,
                    row < owner.size() ? owner[row] : -2, id));
  end
  check(found == expected, $sformatf("%s: rule %0d in %0d rows, %0d expected", what, id, found, expected));
endfunction

// Single-entry rules of disjoint /16 destinations fill banks 0 and 1 of a
// three-bank profile. The last rows of each full bank hold a group that only
// the new rule overlaps, after a rule that precedes it, so every entry of
// the new rule needs one down move and each move crosses into bank 2.
task automatic test_move_chain_bank();
  dnb_stimulus stim;
  dnb_rule_t head[2];
  dnb_rule_t group[2][$];
  dnb_rule_t wide[2];
  dnb_packet_t keys[$];
  int owner[$];
  int width[2];
  int filler;
  int cmd;
  int placed;
  int model_moves[2];
  int unsigned mismatches_before;

  stim = new();
  shuffle_rule_ids();
  rules_setup(16'h0015);
  ring.check_moves = 1'b1;

  // New rules of 4 and 30 entries
  for (int g = 0; g < 2; g++) begin
    wide[g] = rule_any(DNB_PROF_IPV4, 1, take_rule_id(), 1'b0, 32'h0000_0c00 + 32'(g));
    wide[g].dst_addr = {96'h0, 8'(10 + g), 24'h0};
    wide[g].dst_len = 8;
    wide[g].src_lo = 16'd1;
    wide[g].src_hi = g == 0 ? 16'd6 : 16'd65534;
    width[g] = rule_expansion(wide[g]);
  end
  check(width[0] == 4 && width[1] == 30, $sformatf("expansions %0d and %0d", width[0], width[1]));

  // Fill in row order, each rule at the first free position
  place_reset(3 * DNB_ROWS);
  filler = 0;
  placed = 0;
  for (int g = 0; g < 2; g++) begin
    head[g] = rule_any(DNB_PROF_IPV4, 0, take_rule_id(), 1'b0, 32'h0000_0a00 + 32'(g));
    head[g].dst_addr = {96'h0, 8'(10 + g), 8'd255, 16'h0};
    head[g].dst_len = 16;
    while (placed < (g + 1) * DNB_ROWS - width[g] - 1) begin
      dnb_rule_t r;
      r = rule_any(DNB_PROF_IPV4, 200, take_rule_id(), 1'b0, 32'h0001_0000 + 32'(filler));
      r.dst_addr = {96'h0, 8'd20 + 8'(filler / 256), 8'(filler % 256), 16'h0};
      r.dst_len = 16;
      ring.post(rule_record(DNB_CMD_INSERT, r), cmd);
      void'(place_command(r, 1));
      if (ring.outstanding() >= 8) ring.collect(ring.completed + 1);
      filler++;
      placed++;
    end
    ring.post(rule_record(DNB_CMD_INSERT, head[g]), cmd);
    void'(place_command(head[g], 1));
    rules_known[int'(head[g].rule_id)] = head[g];
    placed++;
    for (int k = 1; k <= width[g]; k++) begin
      dnb_rule_t r;
      r = rule_any(DNB_PROF_IPV4, 300, take_rule_id(), 1'b0, 32'h0000_0b00 + 32'(k));
      r.dst_addr = {96'h0, 8'(10 + g), 8'(k), 16'h0};
      r.dst_len = 16;
      ring.post(rule_record(DNB_CMD_INSERT, r), cmd);
      void'(place_command(r, 1));
      rules_known[int'(r.rule_id)] = r;
      group[g].push_back(r);
      if (ring.outstanding() >= 8) ring.collect(ring.completed + 1);
      placed++;
    end
  end
  ring.collect_all();
  check(ring.status_count[DNB_CS_OK] == 2 * DNB_ROWS,
        $sformatf("%0d of %0d fill commands OK", ring.status_count[DNB_CS_OK], 2 * DNB_ROWS));
  check(dnb_model_free_rows(DNB_PROF_IPV4) == DNB_ROWS,
        $sformatf("%0d rows free after the fill", dnb_model_free_rows(DNB_PROF_IPV4)));
  update_row_map(3 * DNB_ROWS, owner);
  for (int g = 0; g < 2; g++) begin
    update_expect_rows(owner, int'(head[g].rule_id), "before the move");
    foreach (group[g][k]) update_expect_rows(owner, int'(group[g][k].rule_id), "before the move");
  end
  foreach (place_owner[row])
    if (place_owner[row] < 0)
      check(owner[row] < 0, $sformatf("row %0d holds rule %0d before the moves, the model leaves it free", row,
                                      owner[row]));

  // Each new rule under full traffic
  rules_traffic_start(stim);
  for (int g = 0; g < 2; g++) begin
    place_moves = 0;
    check(place_command(wide[g], width[g]), $sformatf("the model places the %0d-entry rule", width[g]));
    model_moves[g] = place_moves;
    rules_command(DNB_CMD_INSERT, wide[g], cmd);
    rules_expect(cmd, DNB_CS_OK, DNB_CR_NONE, $sformatf("INSERT of the %0d-entry rule", width[g]));
    if (ring.result[cmd].status == DNB_CS_NO_SLOT)
      $display("move_chain_bank: NO_SLOT with %0d free rows in bank 2 and free positions reachable by down moves",
               dnb_model_free_rows(DNB_PROF_IPV4));
    check(int'(ring.result[cmd].moves) == model_moves[g],
          $sformatf("INSERT of the %0d-entry rule: MOVES %0d, section 3.2 gives %0d", width[g],
                    ring.result[cmd].moves, model_moves[g]));
  end
  rules_traffic_stop();
  sb.settle();

  // New rules and moved groups where the model puts them
  update_row_map(3 * DNB_ROWS, owner);
  for (int g = 0; g < 2; g++) begin
    update_expect_rows(owner, int'(wide[g].rule_id), "after the moves");
    foreach (group[g][k]) update_expect_rows(owner, int'(group[g][k].rule_id), "after the moves");
  end

  // Keys of every moved entry now belong to the new rules
  mismatches_before = sb.mismatches;
  for (int g = 0; g < 2; g++)
    foreach (group[g][k]) begin
      dnb_packet_t p;
      int profile;
      int hit;
      int rule_id;
      int action;
      int error;
      p = stim.packet_from_rule(group[g][k], 1'b0);
      p.src_port = 16'd1 + 16'(stim.pick(6));
      void'(dnb_model_lookup(int'(p.ip_version), int'(p.direction), p.src_addr, p.dst_addr,
                             int'(p.src_port), int'(p.dst_port), int'(p.protocol),
                             int'(p.tcp_flags), int'(p.frag_flags), int'(p.ingress_port),
                             int'(p.egress_port), int'(p.vlan_id), int'(p.vlan_pri), profile,
                             hit, rule_id, action, error));
      check(hit != 0 && rule_id == int'(wide[g].rule_id),
            $sformatf("model: a key of rule %0d gives rule %0d, not the new rule %0d",
                      group[g][k].rule_id, rule_id, wide[g].rule_id));
      keys.push_back(p);
    end
  send(keys, 100);
  sb.settle();
  check(sb.mismatches == mismatches_before,
        $sformatf("%0d mismatches on keys that the new rules must win", sb.mismatches - mismatches_before));
  rules_report("move_chain_bank");
  $display("move_chain_bank: %0d MOVE operations probed, %0d moves reported, %0d rows free",
           ring.moves_probed, ring.moves_total, dnb_model_free_rows(DNB_PROF_IPV4));
  check(ring.moves_probed == model_moves[0] + model_moves[1], "MOVE operations of both inserts probed");
endtask
