// =============================================================================
// dnb_tests_reencode_order.svh : moves of pinned entries and the step 6 order
// =============================================================================

// =============================================================================
// Case
// =============================================================================
// One IPv4 bank, full but for three holes h1 < h2 < h3, with the group rules
// of dnb_tests_chain.svh in precedence order A, X, B, U, C and fillers that
// overlap nothing between A and B:
//
//   0: a | fillers, h1, fillers, h2, x, fillers, h3, fillers | 125: b | 126: u | 127: c
//
// A = (0, *, *), X = (0, 1, *), B = (*, 0, *), U = (1, 0, *), C = (1, *, *)
// overlap as A-X, A-B, B-U, B-C and U-C. The list is A, B, E, C, D, where E
// and D are egress rules of bank 1, so that C is the last entry of the first
// list record. A's PLACE puts a' at h2, the last free position before x. B's
// PLACE pins b to the active phase and puts b' at h3. C's PLACE finds its
// window full: the up chain from u reaches b, whose window runs down to a,
// and b moves to h1, ahead of a', which it does not overlap while the two
// are pinned to opposite phases. Unpinned, a' and b overlap, and b would
// sit ahead of a' although A precedes B.
localparam int RO_ROWS    = DNB_ROWS;
localparam int RO_AT_B    = RO_ROWS - 3;
localparam int RO_AT_U    = RO_ROWS - 2;
localparam int RO_AT_C    = RO_ROWS - 1;
localparam int RO_PRIO    = 100;
localparam int RO_C_INDEX = 3;

typedef struct {
  dnb_rule_t order[$];
  dnb_rule_t spacers[$];
  dnb_rule_t egress[$];
  dnb_rule_t a;
  dnb_rule_t b;
  dnb_rule_t u;
  dnb_rule_t c;
  dnb_rule_t x;
  int        holes[3];
} ro_case_t;

// Maintenance operations of the block, recorded at the edge of their slot
typedef struct {
  longint   cycle;
  int       owner;
  bit [3:0] op;
  int       row;
  int       source;
  int       rule_id;
  bit       version;
  bit [2:0] state;
} ro_op_t;

ro_op_t ro_ops[$];
bit     ro_recording = 1'b0;

always @(posedge clk) begin
  if (rst_n && ro_recording && dut.ms_ta_op !== DNB_OP_NOP) begin
    ro_op_t o;
    o.cycle   = kif.cycle;
    o.owner   = dut.u_scrub_race_chk.slot_owner;
    o.op      = dut.ms_ta_op;
    o.row     = int'(dut.ms_ta_row);
    o.source  = int'(dut.u_ta.ms_ta_src_row);
    o.rule_id = int'(dut.ms_ta_rule_id);
    o.version = dut.ms_ta_version;
    o.state   = dut.ms_ta_state;
    ro_ops.push_back(o);
  end
end

function automatic ro_case_t ro_build(dnb_stimulus stim);
  ro_case_t c;
  c.holes[0] = 8 + stim.pick(33);
  c.holes[1] = c.holes[0] + 4 + stim.pick(80 - c.holes[0] - 3);
  c.holes[2] = c.holes[1] + 4 + stim.pick(RO_AT_B - c.holes[1] - 6);
  c.a = chain_rule(DNB_PROF_IPV4, RO_PRIO, 0, CHAIN_ANY, CHAIN_ANY);
  c.order.push_back(c.a);
  for (int p = 1; p < RO_AT_B; p++) begin
    if (p == c.holes[1] + 1) begin
      c.x = chain_rule(DNB_PROF_IPV4, RO_PRIO + p, 0, 1, CHAIN_ANY);
      c.order.push_back(c.x);
    end else begin
      dnb_rule_t r;
      r = chain_filler(DNB_PROF_IPV4, RO_PRIO + p, p);
      c.order.push_back(r);
      if (p == c.holes[0] || p == c.holes[1] || p == c.holes[2]) c.spacers.push_back(r);
    end
  end
  c.b = chain_rule(DNB_PROF_IPV4, RO_PRIO + RO_AT_B, CHAIN_ANY, 0, CHAIN_ANY);
  c.u = chain_rule(DNB_PROF_IPV4, RO_PRIO + RO_AT_U, 1, 0, CHAIN_ANY);
  c.c = chain_rule(DNB_PROF_IPV4, RO_PRIO + RO_AT_C, 1, CHAIN_ANY, CHAIN_ANY);
  c.order.push_back(c.b);
  c.order.push_back(c.u);
  c.order.push_back(c.c);
  c.egress.push_back(chain_filler(DNB_PROF_EGRESS, 10, 1000));
  c.egress.push_back(chain_filler(DNB_PROF_EGRESS, 11, 1001));
  return c;
endfunction

// List A, B, E, C, D
function automatic void ro_list(ro_case_t c, ref dnb_rule_t list[$]);
  list = '{c.a, c.b, c.egress[0], c.c, c.egress[1]};
endfunction

// Row of the entry of a rule and version in the placement model, -1 if none
function automatic int ro_model_row(int rule_id, int version);
  for (int row = 0; row < DNB_ENTRIES; row++) begin
    int id;
    int v;
    if (dnb_pm_row(row, id, v) != PLACE_FREE && id == rule_id && v == version) return row;
  end
  return -1;
endfunction

// The case played into the placement model alone: the fill, the spacers
// deleted and the PLACEs of the list up to C's. Gives the rows of b and a'
// after C's PLACE and C's moves.
function automatic void ro_play(ro_case_t c, bit [15:0] binding, int phase, output int b_row,
                                output int a_row, output int moves);
  dnb_rule_t list[$];
  dnb_rule_t fill[$];
  dnb_pm_init(DNB_BANKS, TB_ROWS, PLACE_CHAIN_DEPTH);
  for (int b = 0; b < DNB_BANKS; b++) dnb_pm_bind(b, int'(binding[2*b+:2]));
  fill = c.egress;
  foreach (c.order[i]) fill.push_back(c.order[i]);
  foreach (fill[i]) begin
    bit [319:0] values[$];
    bit [319:0] masks[$];
    dnb_record_t rec;
    rec = rule_record(DNB_CMD_INSERT, fill[i]);
    dnb_place_mirror::record_entries(rec, rec[DNB_CMDF_SRC_FIELD+:64], rec[DNB_CMDF_DST_FIELD+:64],
                                     -1, values, masks);
    dnb_pm_command();
    dnb_pm_begin(fill[i].profile + 1, int'(fill[i].rule_id), 1, int'(fill[i].prio), values.size());
    foreach (values[n]) void'(dnb_pm_place(values[n], masks[n]));
    dnb_pm_commit(int'(fill[i].rule_id), 1);
  end
  foreach (c.spacers[i]) dnb_pm_retire(int'(c.spacers[i].rule_id), 1);

  ro_list(c, list);
  moves = -1;
  dnb_pm_command();
  for (int i = 0; i <= RO_C_INDEX; i++) begin
    bit [319:0] values[$];
    bit [319:0] masks[$];
    dnb_record_t rec;
    rec = rule_record(DNB_CMD_INSERT, list[i]);
    dnb_pm_pin(int'(list[i].rule_id), 1, phase);
    dnb_place_mirror::record_entries(rec, rec[DNB_CMDF_SRC_FIELD+:64], rec[DNB_CMDF_DST_FIELD+:64],
                                     1 - phase, values, masks);
    dnb_pm_begin(list[i].profile + 1, int'(list[i].rule_id), 0, int'(list[i].prio), values.size());
    foreach (values[n]) void'(dnb_pm_place(values[n], masks[n]));
    dnb_pm_commit(int'(list[i].rule_id), 0);
    moves = dnb_pm_moves();
  end
  b_row = ro_model_row(int'(c.b.rule_id), 1);
  a_row = ro_model_row(int'(c.a.rule_id), 0);
endfunction

// =============================================================================
// Common steps
// =============================================================================
// The fill on the block, a few commands in flight, then the spacers deleted.
// Returns 0 when the rows are not those of the case.
task automatic ro_fill(ro_case_t c, string name, output bit ok);
  int cmd;
  int total;
  ok = 1'b0;
  total = 0;
  foreach (c.egress[i]) begin
    ring.post(rule_record(DNB_CMD_INSERT, c.egress[i]), cmd);
    rules_known[int'(c.egress[i].rule_id)] = c.egress[i];
    total++;
  end
  foreach (c.order[i]) begin
    ring.post(rule_record(DNB_CMD_INSERT, c.order[i]), cmd);
    rules_known[int'(c.order[i].rule_id)] = c.order[i];
    total++;
    if (ring.outstanding() >= 8) ring.collect(ring.completed + 1);
  end
  foreach (c.spacers[i]) begin
    ring.post(rule_record(DNB_CMD_DELETE, c.spacers[i]), cmd);
    rules_known.delete(int'(c.spacers[i].rule_id));
    total++;
  end
  ring.collect_all();
  check(ring.status_count[DNB_CS_OK] == total,
        $sformatf("%s: %0d of %0d fill commands OK", name, ring.status_count[DNB_CS_OK], total));

  $display("%s: a, x, b, u and c at positions %0d, %0d, %0d, %0d and %0d, holes at %0d, %0d and %0d",
           name, chain_position(DNB_PROF_IPV4, int'(c.a.rule_id)),
           chain_position(DNB_PROF_IPV4, int'(c.x.rule_id)),
           chain_position(DNB_PROF_IPV4, int'(c.b.rule_id)),
           chain_position(DNB_PROF_IPV4, int'(c.u.rule_id)),
           chain_position(DNB_PROF_IPV4, int'(c.c.rule_id)), c.holes[0], c.holes[1], c.holes[2]);
  if (!(chain_position(DNB_PROF_IPV4, int'(c.a.rule_id)) == 0 &&
        chain_position(DNB_PROF_IPV4, int'(c.x.rule_id)) == c.holes[1] + 1 &&
        chain_position(DNB_PROF_IPV4, int'(c.b.rule_id)) == RO_AT_B &&
        chain_position(DNB_PROF_IPV4, int'(c.u.rule_id)) == RO_AT_U &&
        chain_position(DNB_PROF_IPV4, int'(c.c.rule_id)) == RO_AT_C &&
        chain_free(DNB_PROF_IPV4, c.holes[0]) && chain_free(DNB_PROF_IPV4, c.holes[1]) &&
        chain_free(DNB_PROF_IPV4, c.holes[2]) && dnb_pm_free(DNB_PROF_IPV4 + 1) == 3)) begin
    check(0, $sformatf("%s: the rows are not those of the case, so there is no case to check", name));
    return;
  end
  ok = 1'b1;
endtask

// Rules and overlaps of the case, the model's forecast of C's PLACE, and the
// fill on the block
task automatic ro_start(dnb_stimulus stim, string name, output ro_case_t c, output bit ok,
                        output int forecast_b, output int forecast_a, output int forecast_moves);
  bit [31:0] status;
  int phase;
  ok = 1'b0;
  shuffle_rule_ids();
  c = ro_build(stim);
  if (!chain_graph('{c.a, c.x, c.b, c.u, c.c, c.order[1], c.spacers[0], c.order[RO_AT_B - 1]},
                   '{"A", "X", "B", "U", "C", "n1", "s1", "n2"},
                   '{"A-X", "A-B", "B-U", "B-C", "U-C"}, name))
    return;

  // The forecast, made before the placement model follows the block
  apb.read_ok(DNB_REG_STATUS, status);
  phase = int'(status[DNB_STATUS_PHASE]);
  ro_play(c, 16'h000d, phase, forecast_b, forecast_a, forecast_moves);
  $display("%s: the placement model alone moves b to row %0d with a' at row %0d and %0d moves in C's PLACE",
           name, forecast_b, forecast_a, forecast_moves);
  if (!(forecast_b >= 0 && forecast_a >= 0 && forecast_b < forecast_a && forecast_moves == 2)) begin
    check(0, $sformatf("%s: the placement model does not move b ahead of a' in C's PLACE, so there is no case to check",
                       name));
    return;
  end

  rules_setup(16'h000d);
  rules_place_check();
  ring.check_moves = 1'b1;
  move_watch.order_prio.delete();
  foreach (c.order[i]) move_watch.order_prio[int'(c.order[i].rule_id)] = int'(c.order[i].prio);
  foreach (c.egress[i]) move_watch.order_prio[int'(c.egress[i].rule_id)] = int'(c.egress[i].prio);
  move_watch.order_on = 1'b1;
  ro_fill(c, name, ok);
endtask

// REENCODE of the list with every field as it is, so that the tables are
// empty and every result stays as before
function automatic dnb_reencode_plan ro_plan(ro_case_t c);
  dnb_reencode_plan plan;
  dnb_rule_t list[$];
  plan = new();
  ro_list(c, list);
  foreach (list[i])
    plan.add(int'(list[i].rule_id),
             rule_port_field(list[i].src_lo, list[i].src_hi, list[i].src_layer, list[i].src_code),
             rule_port_field(list[i].dst_lo, list[i].dst_hi, list[i].dst_layer, list[i].dst_code));
  plan.buf_addr = re_buffer_address(plan.bytes());
  return plan;
endfunction

// Edges of the first and last operation of a kind on a rule and version
function automatic longint ro_edge(bit [3:0] op, int rule_id, int version, bit last);
  longint found;
  found = -1;
  foreach (ro_ops[i])
    if (ro_ops[i].op == op && ro_ops[i].rule_id == rule_id && int'(ro_ops[i].version) == version &&
        ro_ops[i].owner == S2_OWNER_ENGINE) begin
      found = ro_ops[i].cycle;
      if (!last) return found;
    end
  return found;
endfunction

// The case on the block: a' written at the row the model gave, and b moved
// from its row during C's PLACE, between the COMMIT of E and that of C, to
// the row the model gave, which lies on the wrong side of a' for the order
// of the two once unpinned
function automatic void ro_case_built(ro_case_t c, int versions_new[int], int forecast_b,
                                      int forecast_a, string name);
  int a_row;
  int b_from;
  int b_to;
  longint after_e;
  longint c_commit;
  int moves_in_c;
  a_row = -1;
  foreach (ro_ops[i])
    if (ro_ops[i].op == DNB_OP_WRITE && ro_ops[i].rule_id == int'(c.a.rule_id) &&
        ro_ops[i].state == DNB_ST_PENDING && a_row < 0)
      a_row = ro_ops[i].row;
  after_e = ro_edge(DNB_OP_COMMIT, int'(c.egress[0].rule_id), versions_new[int'(c.egress[0].rule_id)], 1'b0);
  c_commit = ro_edge(DNB_OP_COMMIT, int'(c.c.rule_id), versions_new[int'(c.c.rule_id)], 1'b0);
  b_from = RO_AT_B;
  b_to = -1;
  moves_in_c = 0;
  foreach (ro_ops[i])
    if (ro_ops[i].op == DNB_OP_MOVE && ro_ops[i].cycle > after_e && ro_ops[i].cycle < c_commit) begin
      moves_in_c++;
      if (ro_ops[i].source == b_from) b_to = ro_ops[i].row;
    end
  $display("%s: a' written to row %0d, C's PLACE between edges %0d and %0d made %0d moves, b moved from row %0d to row %0d",
           name, a_row, after_e, c_commit, moves_in_c, b_from, b_to);
  check(after_e >= 0 && c_commit > after_e, $sformatf("%s: the COMMITs of E and C were seen in list order", name));
  check(a_row == forecast_a, $sformatf("%s: a' written to row %0d, the placement model %0d", name, a_row, forecast_a));
  if (b_to < 0) begin
    check(0, $sformatf("%s: no MOVE of b from row %0d during C's PLACE, so the case was not built", name, b_from));
    return;
  end
  check(b_to == forecast_b, $sformatf("%s: b moved to row %0d, the placement model %0d", name, b_to, forecast_b));
  check(chain_overlap(c.a, c.b) && precedes(c.a, c.b) && a_row >= 0 && b_to < a_row,
        $sformatf("%s: b moved to row %0d, which is not ahead of a' at row %0d, so the case was not built",
                  name, b_to, a_row));
endfunction

// Every RETIRE of the first pass must come before the first UNPIN of the
// second. retired and unpinned give the version of each rule, and only the
// operations after the given edge count.
function automatic void ro_passes(int retired[int], int unpinned[int], longint from, string what);
  longint last_retire;
  longint first_unpin;
  int unpins;
  last_retire = -1;
  first_unpin = -1;
  unpins = 0;
  foreach (retired[id]) begin
    longint e;
    e = ro_edge(DNB_OP_RETIRE, id, retired[id], 1'b1);
    check(e > from, $sformatf("%s: RETIRE of rule %0d version %0d seen", what, id, retired[id]));
    if (e > last_retire) last_retire = e;
  end
  foreach (ro_ops[i])
    if (ro_ops[i].cycle > from && ro_ops[i].op == DNB_OP_WRITE && ro_ops[i].owner == S2_OWNER_ENGINE &&
        unpinned.exists(ro_ops[i].rule_id) && int'(ro_ops[i].version) == unpinned[ro_ops[i].rule_id] &&
        ro_ops[i].state == DNB_ST_VALID) begin
      unpins++;
      if (first_unpin < 0) first_unpin = ro_ops[i].cycle;
    end
  $display("%s: last RETIRE on edge %0d, first of %0d UNPIN writes on edge %0d", what, last_retire,
           unpins, first_unpin);
  check(unpins >= unpinned.size(), $sformatf("%s: %0d UNPIN writes seen for %0d rules", what, unpins,
                                             unpinned.size()));
  check(last_retire >= 0 && first_unpin > last_retire,
        $sformatf("%s: an entry was unpinned on edge %0d before the last RETIRE on edge %0d", what,
                  first_unpin, last_retire));
endfunction

// Rewrites of VALID rows that the bound rule checker has compared with the
// rows around them, its check kind 4
function automatic int ro_rewrites();
  return dut.u_rules_chk.checks[4];
endfunction

function automatic void ro_order_report(string name, int unsigned checks_before, int rewrites_before);
  $display("%s: order watch: %0d overlapping VALID pairs checked during the REENCODE, %0d out of order in all",
           name, move_watch.order_checks - checks_before, move_watch.order_faults);
  $display("%s: rule checker: %0d rewrites of VALID rows checked during the REENCODE", name,
           ro_rewrites() - rewrites_before);
  check(move_watch.order_checks > checks_before,
        $sformatf("%s: the order watch checked no overlapping pair during the REENCODE", name));
  check(ro_rewrites() > rewrites_before,
        $sformatf("%s: the rule checker checked no rewrite of a VALID row during the REENCODE", name));
endfunction

// =============================================================================
// reencode_r28
// =============================================================================
// Step 6 must retire every old entry before it unpins any new one, since b
// lies ahead of a' once C's PLACE has moved it. The order watch checks every
// overlapping pair after each operation of the command.
task automatic test_reencode_r28();
  dnb_stimulus stim;
  ro_case_t c;
  dnb_reencode_plan plan;
  dnb_rule_t list[$];
  dnb_rule_t all[$];
  dnb_packet_t keys[$];
  int answers[$];
  int versions_old[int];
  int versions_new[int];
  int forecast_b;
  int forecast_a;
  int forecast_moves;
  int status;
  int reason;
  int cmd;
  int unsigned checks_before;
  int rewrites_before;
  longint last_place;
  bit ok;

  stim = new();
  ro_start(stim, "reencode_r28", c, ok, forecast_b, forecast_a, forecast_moves);
  if (!ok) return;
  ro_list(c, list);
  foreach (list[i]) begin
    int profile;
    int version;
    int entries;
    void'(dnb_model_rule_state(int'(list[i].rule_id), profile, version, entries));
    versions_old[int'(list[i].rule_id)] = version;
    versions_new[int'(list[i].rule_id)] = 1 - version;
  end
  all = c.order;
  foreach (c.egress[i]) all.push_back(c.egress[i]);
  chain_keys(stim, '{c.a, c.x, c.b, c.u, c.c, c.egress[0], c.egress[1]}, 8, keys, answers);

  // The REENCODE under traffic
  plan = ro_plan(c);
  status = re_model_status(plan, reason);
  check(status == DNB_CS_OK, $sformatf("reencode_r28: the model accepts the REENCODE (status %0d reason %0d)",
                                       status, reason));
  checks_before = move_watch.order_checks;
  rewrites_before = ro_rewrites();
  ro_ops.delete();
  ro_recording = 1'b1;
  rules_traffic_start(stim);
  ring.post_reencode(plan, cmd);
  ring.collect(cmd + 1, 200000);
  ro_recording = 1'b0;
  rules_expect(cmd, DNB_CS_OK, DNB_CR_NONE, "REENCODE of A, B, E, C and D");
  check(int'(ring.result[cmd].moves) == forecast_moves && ring.pm.moves == forecast_moves,
        $sformatf("REENCODE: MOVES %0d, the placement model %0d, forecast %0d", ring.result[cmd].moves,
                  ring.pm.moves, forecast_moves));
  check(ring.reencode_flips == 1, "REENCODE: STATUS.PHASE toggled");

  // The case, and the two passes of step 6
  ro_case_built(c, versions_new, forecast_b, forecast_a, "reencode_r28");
  last_place = ro_edge(DNB_OP_COMMIT, int'(c.egress[1].rule_id), versions_new[int'(c.egress[1].rule_id)],
                       1'b1);
  check(last_place >= 0, "reencode_r28: the COMMIT of D, the last PLACE, was seen");
  ro_passes(versions_old, versions_new, last_place, "reencode_r28 step 6");
  ro_order_report("reencode_r28", checks_before, rewrites_before);

  // Every rule in one version, unpinned, and every key answered as before
  rules_traffic_stop();
  sb.settle();
  rve_expect_rows(8'h03, all, "reencode_r28: after the REENCODE");
  chain_keys_unchanged(keys, answers, "reencode_r28: after the REENCODE");
  move_watch.order_on = 1'b0;
  rules_report("reencode_r28");
endtask

// =============================================================================
// reencode_r28_rollback
// =============================================================================
// The same case, with an error response on the second read of the second
// list record, which follows C's PLACE. The rollback must retire every new
// entry before it unpins any old one, since b lies ahead of a'.
task automatic test_reencode_r28_rollback();
  dnb_stimulus stim;
  ro_case_t c;
  dnb_reencode_plan plan;
  dnb_rule_t list[$];
  dnb_rule_t all[$];
  dnb_packet_t keys[$];
  int answers[$];
  int versions_old[int];
  int versions_new[int];
  int placed_old[int];
  int placed_new[int];
  int entries_before[int];
  int forecast_b;
  int forecast_a;
  int forecast_moves;
  int status;
  int reason;
  int cmd;
  int unsigned checks_before;
  int rewrites_before;
  longint c_commit;
  bit [39:0] fail_addr;
  bit phase_before;
  bit phase_after;
  bit flipped;
  bit ok;
  dnb_cpl_t cpl;

  stim = new();
  ro_start(stim, "reencode_r28_rollback", c, ok, forecast_b, forecast_a, forecast_moves);
  if (!ok) return;
  ro_list(c, list);
  foreach (list[i]) begin
    int profile;
    int version;
    int entries;
    void'(dnb_model_rule_state(int'(list[i].rule_id), profile, version, entries));
    versions_old[int'(list[i].rule_id)] = version;
    versions_new[int'(list[i].rule_id)] = 1 - version;
    entries_before[int'(list[i].rule_id)] = entries;
    if (i <= RO_C_INDEX) begin
      placed_old[int'(list[i].rule_id)] = version;
      placed_new[int'(list[i].rule_id)] = 1 - version;
    end
  end
  all = c.order;
  foreach (c.egress[i]) all.push_back(c.egress[i]);
  chain_keys(stim, '{c.a, c.x, c.b, c.u, c.c, c.egress[0], c.egress[1]}, 8, keys, answers);

  // The error on the read of the record that holds D, after C's PLACE
  plan = ro_plan(c);
  status = re_model_status(plan, reason);
  check(status == DNB_CS_OK, $sformatf("reencode_r28_rollback: the model accepts the REENCODE (status %0d reason %0d)",
                                       status, reason));
  fail_addr = plan.buf_addr + 40'(DNB_RE_TABLE_RECORDS * DNB_CMD_BYTES + DNB_CMD_BYTES);
  rve_fault_nth_read(fail_addr, 2, RVE_RESP_SLVERR);
  rve_phase(phase_before);
  checks_before = move_watch.order_checks;
  rewrites_before = ro_rewrites();
  ro_ops.delete();
  ro_recording = 1'b1;
  rules_traffic_start(stim);
  ring.pm.rollback_at = RO_C_INDEX + 1;
  ring.post_reencode(plan, cmd);
  rve_wait_halted(cmd, "reencode_r28_rollback");
  check(rve_fault_armed, "reencode_r28_rollback: the second read of the second list record was issued");
  rve_ring_error(2'd2, RVE_RESP_SLVERR, ring.index[cmd], fail_addr, "reencode_r28_rollback");
  rve_phase(phase_after);
  check(phase_after == phase_before, "reencode_r28_rollback: STATUS.PHASE unchanged while halted");
  apb.write_ok(DNB_REG_INT_STATUS, 32'h1 << DNB_INT_RING_ERROR);
  apb.write_ok(DNB_REG_RING_CTRL, 32'h1 << DNB_RCTRL_RESTART);
  rve_take(cmd, phase_before, cpl, flipped);
  ro_recording = 1'b0;
  rve_expect(cpl, DNB_CS_BUS_ERROR, DNB_CR_NONE, "reencode_r28_rollback: REENCODE");
  check(!flipped, "reencode_r28_rollback: no flip after the buffer read error");
  check(cpl.entries == 0, $sformatf("reencode_r28_rollback: ENTRIES %0d after the rollback", cpl.entries));
  check(int'(cpl.moves) == forecast_moves && ring.pm.moves == forecast_moves,
        $sformatf("reencode_r28_rollback: MOVES %0d, the placement model %0d, forecast %0d", cpl.moves,
                  ring.pm.moves, forecast_moves));
  check(ring.pm.rolled_back, "reencode_r28_rollback: the placement model rolled the command back");

  // The case, and the two passes of the rollback after C's COMMIT
  ro_case_built(c, versions_new, forecast_b, forecast_a, "reencode_r28_rollback");
  c_commit = ro_edge(DNB_OP_COMMIT, int'(c.c.rule_id), versions_new[int'(c.c.rule_id)], 1'b1);
  check(ro_edge(DNB_OP_COMMIT, int'(c.egress[1].rule_id), versions_new[int'(c.egress[1].rule_id)], 1'b0) < 0,
        "reencode_r28_rollback: no PLACE of D");
  ro_passes(placed_new, placed_old, c_commit, "reencode_r28_rollback rollback");
  ro_order_report("reencode_r28_rollback", checks_before, rewrites_before);

  // The table as before: rules, versions, rows unpinned and every key
  rules_traffic_stop();
  sb.settle();
  foreach (list[i]) begin
    int profile;
    int version;
    int entries;
    void'(dnb_model_rule_state(int'(list[i].rule_id), profile, version, entries));
    check(version == versions_old[int'(list[i].rule_id)] && entries == entries_before[int'(list[i].rule_id)],
          $sformatf("reencode_r28_rollback: rule %0d in version %0d with %0d entries, before %0d with %0d",
                    list[i].rule_id, version, entries, versions_old[int'(list[i].rule_id)],
                    entries_before[int'(list[i].rule_id)]));
  end
  rve_expect_rows(8'h03, all, "reencode_r28_rollback: after the rollback");
  chain_keys_unchanged(keys, answers, "reencode_r28_rollback: after the rollback");
  move_watch.order_on = 1'b0;
  rules_report("reencode_r28_rollback");
endtask
