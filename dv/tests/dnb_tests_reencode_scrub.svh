// =============================================================================
// dnb_tests_reencode_scrub.svh : scrub corrections cancelled during a REENCODE
// =============================================================================

// =============================================================================
// reencode_r29
// =============================================================================
// The list is R, then W of 30 entries, so that W's PLACE keeps the old
// entries in place long after R's COMMIT. Once R's PLACE has pinned R's old
// entry and written its new one, the old row is held in error as in
// scrub_races, and at the scrubber's read after the hold a second bit is
// inverted. R's COMMIT, waiting for ta_err_any, then lands between that read
// and its correction, which it cancels, and the row is left with two bits
// that parity cannot see. The scrubber must read the row again at once and
// repair it, well within 2 ms of the upset and while the entry is still in
// use.
localparam int     R29_LIMIT        = 128000;
localparam longint R29_RETIRE_WAIT  = 400000;

// Scrubber reads and writes of array rows, recorded at their edge
longint r29_scrub_cycle[$];
int     r29_scrub_row[$];
bit     r29_scrub_write[$];
longint r29_race_cycle;
int     r29_race_row;
bit     r29_race_version;
bit     r29_watching = 1'b0;
int     r29_rule;
int     r29_row;

always @(posedge clk) begin
  if (rst_n && r29_watching) begin
    if (dut.u_scrub_race_chk.read_done) begin
      r29_scrub_cycle.push_back(kif.cycle);
      r29_scrub_row.push_back(int'(dut.u_scrub_race_chk.read_row));
      r29_scrub_write.push_back(1'b0);
    end
    if (dut.u_scrub_race_chk.slot_owner == S2_OWNER_SCRUBBER &&
        (dut.ms_ta_op === DNB_OP_WRITE || dut.ms_ta_op === DNB_OP_STATE)) begin
      r29_scrub_cycle.push_back(kif.cycle);
      r29_scrub_row.push_back(int'(dut.ms_ta_row));
      r29_scrub_write.push_back(1'b1);
    end
    if (r29_race_cycle < 0 && dut.u_scrub_race_chk.race_now && dut.ms_ta_op === DNB_OP_COMMIT &&
        int'(dut.ms_ta_rule_id) == r29_rule && int'(dut.u_scrub_race_chk.item_row) == r29_row) begin
      r29_race_cycle = kif.cycle;
      r29_race_row = int'(dut.u_scrub_race_chk.item_row);
      r29_race_version = dut.ms_ta_version;
    end
  end
end

function automatic dnb_reencode_plan r29_plan(dnb_rule_t list[$]);
  dnb_reencode_plan plan;
  plan = new();
  foreach (list[i])
    plan.add(int'(list[i].rule_id),
             rule_port_field(list[i].src_lo, list[i].src_hi, list[i].src_layer, list[i].src_code),
             rule_port_field(list[i].dst_lo, list[i].dst_hi, list[i].dst_layer, list[i].dst_code));
  plan.buf_addr = re_buffer_address(plan.bytes());
  return plan;
endfunction

// The row's contents as before the upset, or FREE, whichever comes first
task automatic r29_wait_repair(int position, s2_row_t saved, longint from, output longint repaired,
                               output longint freed);
  repaired = -1;
  freed = -1;
  while (kif.cycle - from < R29_RETIRE_WAIT) begin
    s2_row_t now;
    @(posedge clk);
    #1;
    s2_row_snapshot(position, now);
    if (now.value == saved.value && now.mask == saved.mask && now.prio == saved.prio &&
        now.rule_id == saved.rule_id && now.version == saved.version &&
        now.poison == saved.poison && now.parity == saved.parity && now.state == saved.state) begin
      repaired = kif.cycle;
      return;
    end
    if (now.state == DNB_ST_FREE) begin
      freed = kif.cycle;
      return;
    end
  end
endtask

task automatic test_reencode_r29();
  dnb_stimulus stim;
  dnb_rule_t r;
  dnb_rule_t w;
  dnb_rule_t list[$];
  dnb_rule_t all[$];
  dnb_reencode_plan plan;
  int positions[$];
  int hold;
  int attempts;
  int attempt;
  int cmd;
  int status;
  int reason;
  bit raced;
  longint upset_edge;
  longint release_edge;
  longint repair_edge;
  longint freed_edge;
  longint commit_edge;
  int restart_row;
  bit restart_write;
  int reads_between;

  stim = new();
  shuffle_rule_ids();
  hold = plusarg_int("HOLD", 600);
  attempts = plusarg_int("ATTEMPTS", 4);
  s2_start(16'h0005);
  s2_race_rows.delete();
  rules_traffic_start(stim);
  r = rule_any(DNB_PROF_IPV4, 12, take_rule_id(), 1'b0, 32'h0290_0001);
  r.proto_value = 8'd6;
  r.proto_mask = 8'h00;
  w = s2_wide_rule(take_rule_id(), 20, 8'd17);
  s2_other_rules(stim, 4, '{int'(r.rule_id), int'(w.rule_id)});
  rules_command(DNB_CMD_INSERT, r, cmd);
  rules_expect(cmd, DNB_CS_OK, DNB_CR_NONE, "INSERT of R");
  rules_command(DNB_CMD_INSERT, w, cmd);
  rules_expect(cmd, DNB_CS_OK, DNB_CR_NONE, "INSERT of W");
  list = '{r, w};
  foreach (rules_known[id]) all.push_back(rules_known[id]);

  raced = 1'b0;
  upset_edge = -1;
  release_edge = -1;
  repair_edge = -1;
  freed_edge = -1;
  for (attempt = 0; attempt < attempts && !raced; attempt++) begin
    int from;
    int profile;
    int version;
    int entries;
    int position;
    int bit_a;
    int bit_b;
    bit released;
    s2_op_t found[$];
    s2_row_t saved;

    // The REENCODE of R and W, and R's pinned old row once its new entry
    // is written
    void'(dnb_model_rule_state(int'(r.rule_id), profile, version, entries));
    plan = r29_plan(list);
    status = re_model_status(plan, reason);
    check(status == DNB_CS_OK, $sformatf("reencode_r29: the model accepts the REENCODE (status %0d reason %0d)",
                                         status, reason));
    from = s2_ops.size();
    ring.post_reencode(plan, cmd);
    s2_wait_writes(cmd, int'(r.rule_id), DNB_ST_PENDING, 1, from, found);
    check(found.size() == 1 && int'(found[0].version) == 1 - version,
          "reencode_r29: R's new entry written PENDING under its other version");
    position = -1;
    for (int i = from; i < s2_ops.size(); i++)
      if (s2_ops[i].owner == S2_OWNER_ENGINE && s2_ops[i].op == DNB_OP_WRITE &&
          s2_ops[i].rule_id == int'(r.rule_id) && int'(s2_ops[i].version) == version &&
          s2_ops[i].state == DNB_ST_VALID && !s2_ops[i].mask[0])
        position = s2_ops[i].position;
    if (position < 0 || found.size() != 1) begin
      check(0, "reencode_r29: R's old entry was not seen pinned before its new entry was written, so there is no case to check");
      ring.collect(cmd + 1, 200000);
      break;
    end

    // Hold, release and the race
    s2_row_snapshot(position, saved);
    s2_dont_care_bits(stim, saved.mask, bit_a, bit_b);
    s2_race_rows.push_back(position);
    r29_rule = int'(r.rule_id);
    r29_row = position;
    r29_race_cycle = -1;
    r29_scrub_cycle.delete();
    r29_scrub_row.delete();
    r29_scrub_write.delete();
    r29_watching = 1'b1;
    void'(s2_allow(int'(r.rule_id)));
    upset_edge = kif.cycle;
    s2_hold_release(position, bit_a, bit_b, hold, released);
    release_edge = kif.cycle;
    check(released, $sformatf("reencode_r29: row %0d read by the scrubber after the hold", position));
    r29_wait_repair(position, saved, release_edge, repair_edge, freed_edge);
    r29_watching = 1'b0;
    repeat (RESULT_LATENCY + 4) @(posedge clk);
    s2_allow_close();
    ring.collect(cmd + 1, 200000);
    rules_expect(cmd, DNB_CS_OK, DNB_CR_NONE, $sformatf("REENCODE of R and W, attempt %0d", attempt));
    raced = r29_race_cycle >= 0;
    commit_edge = -1;
    for (int i = from; i < s2_ops.size(); i++)
      if (s2_ops[i].op == DNB_OP_COMMIT && s2_ops[i].rule_id == int'(r.rule_id) && commit_edge < 0)
        commit_edge = s2_ops[i].slot_edge;
    $display("reencode_r29: attempt %0d: row %0d bits %0d and %0d held for %0d cycles from edge %0d, released on edge %0d, R's COMMIT on edge %0d, race %0s",
             attempt, position, bit_a, bit_b, hold, upset_edge, release_edge, commit_edge,
             raced ? $sformatf("on edge %0d", r29_race_cycle) : "missed");
    if (!raced) begin
      hold = 2 * hold;
      continue;
    end

    // The correction cancelled, the row read again at once and repaired
    check(r29_race_version != 1'(version),
          "reencode_r29: the COMMIT in the race is that of R's new version");
    restart_row = -1;
    restart_write = 1'b0;
    reads_between = 0;
    foreach (r29_scrub_cycle[i]) begin
      if (r29_scrub_cycle[i] <= r29_race_cycle) continue;
      if (r29_scrub_row[i] == position && r29_scrub_write[i]) begin
        restart_write = 1'b1;
        break;
      end
      if (!r29_scrub_write[i]) begin
        restart_row = r29_scrub_row[i];
        break;
      end
    end
    foreach (r29_scrub_cycle[i])
      if (r29_scrub_cycle[i] > r29_race_cycle && (repair_edge < 0 || r29_scrub_cycle[i] <= repair_edge) &&
          !r29_scrub_write[i])
        reads_between++;
    check(!restart_write, $sformatf("reencode_r29: the scrubber wrote row %0d after the COMMIT without reading it again",
                                    position));
    check(restart_row == position,
          $sformatf("reencode_r29: the scrubber's first read after the COMMIT is of row %0d, not of the cancelled row %0d",
                    restart_row, position));
    if (repair_edge < 0) begin
      check(0, freed_edge >= 0 ?
            $sformatf("reencode_r29: row %0d retired on edge %0d with its two upset bits, before any repair",
                      position, freed_edge) :
            $sformatf("reencode_r29: row %0d not repaired within %0d cycles of the release", position,
                      R29_RETIRE_WAIT));
    end else begin
      $display("reencode_r29: row %0d repaired on edge %0d, %0d cycles after the first upset, %0d after the release, %0d after the race, with %0d scrubber reads between race and repair",
               position, repair_edge, repair_edge - upset_edge, repair_edge - release_edge,
               repair_edge - r29_race_cycle, reads_between);
      check(repair_edge - upset_edge <= R29_LIMIT,
            $sformatf("reencode_r29: row %0d repaired %0d cycles after the upset, beyond %0d cycles (2 ms)",
                      position, repair_edge - upset_edge, R29_LIMIT));
    end
  end
  check(raced, $sformatf("reencode_r29: no COMMIT of R landed between a scrubber read of its old row and the correction in %0d attempts",
                         attempts));

  // Every rule in one version, unpinned, and only corrections of the held rows
  repeat (3000) @(posedge clk);
  s2_records(s2_race_rows, "reencode_r29");
  rules_traffic_stop();
  sb.settle();
  check(sb.held_count() == 0, "reencode_r29: every result checked");
  rve_expect_rows(8'h03, all, "reencode_r29: after the REENCODE");
  $display("reencode_r29: COMMIT races %0d, %0d flagged results of R taken while its row was in error",
           dut.u_scrub_race_chk.races_commit, s2_taken);
  rules_report("reencode_r29");
endtask
