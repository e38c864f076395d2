// =============================================================================
// dnb_tests_broadcast.svh : tag broadcasts against rows with rule ID upsets
// =============================================================================

// =============================================================================
// Shared steps
// =============================================================================
localparam int BC_RULE_KEPT    = 4;
localparam int BC_RULE_UPSET   = 5;
localparam int BC_RULE_NEW     = 7;
localparam int BC_BANKS        = 2;

// Result allowance for the row in error
int          bc_flag_id = -1;
int          bc_flag_profile;
longint      bc_flag_from;
longint      bc_flag_until;
bit [5:0]    bc_failsafe;
int unsigned bc_taken;
int unsigned bc_taken_case;

// Results per rule ID for keys accepted from bc_count_from
longint      bc_count_from;
int unsigned bc_hits[int];
bit          bc_watching;

// Array image from READ_ROW, one entry per PENDING or VALID row
int          bc_row_position[$];
int          bc_row_rule[$];
bit          bc_row_version[$];
int          bc_used_positions[int];
int unsigned bc_records_seen;

// A flagged result is taken out of the held results of a command window when
// it has a hit, the fail-safe action of its profile, the rule ID now stored in
// the upset row, and its key was accepted while that row could be in error.
// Any other result is left to the scoreboard.
task automatic bc_watch();
  forever begin
    @(negedge clk);
    if (bc_flag_id >= 0)
      for (int i = sb.held.size() - 1; i >= 0; i--) begin
        dnb_held_t h;
        h = sb.held[i];
        if (h.error && h.hit && int'(h.rule_id) == bc_flag_id && int'(h.profile) == bc_flag_profile &&
            h.action == {30'h0, bc_failsafe[2*h.profile+:2]} &&
            h.accept_cycle >= bc_flag_from - RESULT_LATENCY &&
            (bc_flag_until < 0 || h.accept_cycle <= bc_flag_until)) begin
          sb.held.delete(i);
          bc_taken++;
          bc_taken_case++;
        end
      end
    if (rif.rst_n === 1'b1 && rif.valid === 1'b1 && rif.hit === 1'b1 &&
        kif.cycle - RESULT_LATENCY >= bc_count_from) begin
      if (!bc_hits.exists(int'(rif.rule_id))) bc_hits[int'(rif.rule_id)] = 0;
      bc_hits[int'(rif.rule_id)]++;
    end
  end
endtask

function automatic int unsigned bc_hits_of(int rule_id);
  return bc_hits.exists(rule_id) ? bc_hits[rule_id] : 0;
endfunction

// Every PENDING or VALID row of the bound banks by READ_ROW, with the engine
// paused
task automatic bc_scan(string what);
  bit [31:0] meta;
  bit [31:0] status;
  bc_row_position.delete();
  bc_row_rule.delete();
  bc_row_version.delete();
  ring.pause();
  for (int row = 0; row < BC_BANKS * DNB_ROWS; row++) begin
    apb.write_ok(DNB_REG_ENTRY_CMD, entry_cmd_word(row, DNB_ECMD_READ_ROW));
    apb.read_ok(DNB_REG_ENTRY_META, meta);
    apb.read_ok(DNB_REG_ENTRY_STATUS, status);
    check(!status[DNB_ESTAT_PARITY_ERR], $sformatf("%s: row %0d parity error", what, row));
    if (meta[DNB_META_STATE+:2] == DNB_SW_FREE) continue;
    check(meta[DNB_META_STATE+:2] == DNB_SW_VALID, $sformatf(
          "%s: row %0d of rule %0d in state %0d with no command in flight", what, row,
          meta[DNB_META_RULE_ID+:10], meta[DNB_META_STATE+:2]));
    bc_row_position.push_back(row);
    bc_row_rule.push_back(int'(meta[DNB_META_RULE_ID+:10]));
    bc_row_version.push_back(meta[DNB_META_VERSION]);
  end
  writer.staged_known = 1'b0;
  ring.resume();
endtask

function automatic int bc_count(int rule_id);
  int n;
  n = 0;
  foreach (bc_row_rule[i]) if (bc_row_rule[i] == rule_id) n++;
  return n;
endfunction

// A row of the rule that no earlier case has upset, so that its error
// record cannot be taken as a repeat
function automatic int bc_fresh_row(dnb_stimulus stim, int rule_id, output bit version);
  int choices[$];
  foreach (bc_row_rule[i])
    if (bc_row_rule[i] == rule_id && !bc_used_positions.exists(bc_row_position[i]))
      choices.push_back(i);
  version = 1'b0;
  if (choices.size() == 0) return -1;
  begin
    int i;
    i = choices[stim.pick(choices.size())];
    version = bc_row_version[i];
    bc_used_positions[bc_row_position[i]] = 1;
    return bc_row_position[i];
  end
endfunction

function automatic bit bc_version_of(int rule_id);
  foreach (bc_row_rule[i]) if (bc_row_rule[i] == rule_id) return bc_row_version[i];
  return 1'b0;
endfunction

// The rule ID bit of a row is inverted once the command's record fetch has
// started and every key already in the pipeline has passed the array, so
// that every key that can see the row in error lies in the command's window
// and is held until its completion is taken.
task automatic bc_upset_in_window(int cmd, int position, int bit_index, int delay, string what,
                                  output longint upset_edge);
  longint start;
  upset_edge = -1;
  start = kif.cycle;
  while (sb.fetch_at[cmd] < 0 && kif.cycle - start < 200000) @(posedge clk);
  check(sb.fetch_at[cmd] >= 0, {what, ": record fetched"});
  if (sb.fetch_at[cmd] < 0) return;
  while (kif.cycle < sb.fetch_at[cmd] + RESULT_LATENCY + 1 + delay) @(posedge clk);
  #1;
  check(sb.cpl_aw_at[cmd] < 0, {what, ": upset forced before the completion was written"});
  row_flip(position, UPSET_RULE_ID, bit_index);
  upset_edge = kif.cycle;
  bc_taken_case = 0;
  bc_flag_id = BC_RULE_UPSET ^ (1 << bit_index);
  bc_flag_profile = DNB_PROF_IPV4;
  bc_flag_from = upset_edge;
  bc_flag_until = -1;
endtask

// The completion is taken only after every result of a key accepted before
// its write has passed the watch
task automatic bc_finish(int cmd, longint upset_edge, string what, output longint cpl_edge);
  longint start;
  start = kif.cycle;
  while (sb.cpl_aw_at[cmd] < 0 && kif.cycle - start < 200000) @(posedge clk);
  cpl_edge = sb.cpl_aw_at[cmd];
  check(cpl_edge >= 0, {what, ": completion written"});
  repeat (RESULT_LATENCY + 4) @(posedge clk);
  bc_flag_until = cpl_edge;
  @(negedge clk);
  bc_flag_id = -1;
  ring.collect(cmd + 1);
  rules_expect(cmd, DNB_CS_OK, DNB_CR_NONE, what);
  $display("broadcast_upset: %s: fetch on edge %0d, upset on edge %0d, completion on edge %0d, %0d flagged results taken",
           what, sb.fetch_at[cmd], upset_edge, cpl_edge, bc_taken_case);
endtask

// Error records so far, each an ARRAY correction of an upset row, and at
// least one for the row given
task automatic bc_records(int position, string what);
  int popped;
  cnt_errq.pop_all(64, popped);
  for (int i = bc_records_seen; i < cnt_errq.records.size(); i++) begin
    dnb_errq_record_t r;
    r = cnt_errq.records[i];
    check(dnb_errq_host::source(r) == DNB_ES_ARRAY && dnb_errq_host::kind(r) == DNB_EK_CORRECTED &&
          bc_used_positions.exists(dnb_errq_host::location(r)),
          $sformatf("%s: unexpected error record %s", what, dnb_errq_host::describe(r)));
  end
  bc_records_seen = cnt_errq.records.size();
  if (position >= 0)
    check(cnt_errq.seen(DNB_ES_ARRAY, position, DNB_EK_CORRECTED) > 0,
          $sformatf("%s: no corrected ARRAY record for row %0d", what, position));
endtask

// A MODIFY alternates the version of rule 4, so that the upset row carries
// exactly the tag of rule 4
task automatic bc_align(ref dnb_rule_t kept, input int kept_rows, input string what);
  int cmd;
  if (bc_version_of(BC_RULE_KEPT) != bc_version_of(BC_RULE_UPSET)) begin
    kept.action = kept.action + 32'h4;
    rules_command(DNB_CMD_MODIFY, kept, cmd);
    rules_expect(cmd, DNB_CS_OK, DNB_CR_NONE, {what, ": MODIFY 4"});
    bc_scan({what, ": rule 4 modified"});
  end
  check(bc_version_of(BC_RULE_KEPT) == bc_version_of(BC_RULE_UPSET),
        {what, ": rules 4 and 5 under one version"});
  check(bc_count(BC_RULE_KEPT) == kept_rows, $sformatf("%s: rule 4 in %0d rows, expected %0d",
                                                       what, bc_count(BC_RULE_KEPT), kept_rows));
endtask

// Traffic alone for the given number of cycles
task automatic bc_run(int cycles);
  repeat (cycles) @(posedge clk);
endtask

// =============================================================================
// broadcast_upset
// =============================================================================
// Rules 4 and 5 overlap. A single-bit upset turns a row of rule 5 into a row
// that claims rule 4 (or the rule being inserted), and a broadcast for one of
// them must still act on the rule's own rows only.
task automatic test_broadcast_upset();
  dnb_stimulus stim;
  dnb_rule_t kept;
  dnb_rule_t upset;
  dnb_rule_t added;
  int others;
  int scrub_cycles;
  int after_cycles;
  int shortest;
  int rounds;
  int cmd;
  int position;
  int kept_rows;
  int upset_rows;
  int added_rows;
  bit row_version;
  longint upset_edge;
  longint cpl_edge;
  longint calibration;
  bit [31:0] word;

  cnt_env();
  stim = new();
  shuffle_rule_ids();
  others = plusarg_int("OTHERS", 6);
  scrub_cycles = plusarg_int("SCRUB_CYCLES", 100000);
  after_cycles = plusarg_int("AFTER_CYCLES", 5000);
  rounds = plusarg_int("ROUNDS", 3);
  rules_setup(16'h0005);
  apb.read_ok(DNB_REG_FAILSAFE, word);
  bc_failsafe = word[5:0];
  bc_taken = 0;
  bc_used_positions.delete();
  cnt_errq.records.delete();
  bc_records_seen = 0;
  bc_count_from = 64'h7fff_ffff_ffff_ffff;
  bc_hits.delete();
  fork
    bc_watch();
  join_none
  rules_traffic_start(stim);

  // Rules 4 and 5 overlap. Rule 7 and each other rule have a protocol of
  // their own, so that rule 7 is placed without moves and no insert meets
  // the adjacent overlapping entries that end in NO_SLOT.
  kept = rule_any(DNB_PROF_IPV4, 20, BC_RULE_KEPT, 1'b0, 32'h0000_0404);
  kept.dst_lo = 16'd1;
  kept.dst_hi = 16'd6;
  kept.proto_value = 8'd6;
  kept.proto_mask = 8'h00;
  upset = rule_any(DNB_PROF_IPV4, 10, BC_RULE_UPSET, 1'b0, 32'h0000_0508);
  upset.src_lo = 16'd1;
  upset.src_hi = 16'd65534;
  upset.proto_value = 8'd6;
  upset.proto_mask = 8'h00;
  added = rule_any(DNB_PROF_IPV4, 15, BC_RULE_NEW, 1'b0, 32'h0000_070c);
  added.dst_lo = 16'd100;
  added.dst_hi = 16'd199;
  added.proto_value = 8'd17;
  added.proto_mask = 8'h00;
  rules_command(DNB_CMD_INSERT, kept, cmd);
  rules_expect(cmd, DNB_CS_OK, DNB_CR_NONE, "INSERT 4");
  rules_command(DNB_CMD_INSERT, upset, cmd);
  rules_expect(cmd, DNB_CS_OK, DNB_CR_NONE, "INSERT 5");
  for (int n = 0; n < others; n++) begin
    dnb_rule_t r;
    int id;
    do id = take_rule_id(); while (id == BC_RULE_KEPT || id == BC_RULE_UPSET || id == BC_RULE_NEW);
    do r = rules_random_rule(stim, DNB_PROF_IPV4, id, stim.pick(3), 1'b0);
    while (rule_expansion(r) > 8);
    r.proto_value = 8'(40 + n);
    r.proto_mask = 8'h00;
    rules_command(DNB_CMD_INSERT, r, cmd);
    rules_expect(cmd, DNB_CS_OK, DNB_CR_NONE, $sformatf("INSERT of rule %0d", id));
  end
  bc_scan("after the inserts");
  kept_rows = bc_count(BC_RULE_KEPT);
  upset_rows = bc_count(BC_RULE_UPSET);
  check(kept_rows == 4 && upset_rows == 30,
        $sformatf("rule 4 in %0d rows and rule 5 in %0d rows, expected 4 and 30", kept_rows, upset_rows));

  // -------------------------------------------------------------------------
  // Case 1: a row of rule 5 claims rule 4, then DELETE 5
  // -------------------------------------------------------------------------
  bc_align(kept, kept_rows, "case 1");

  // The record is returned slowly, so the upset lands before the engine has
  // decoded the command.
  position = bc_fresh_row(stim, BC_RULE_UPSET, row_version);
  $display("broadcast_upset: case 1 upsets row %0d (version %0b, rule 4 version %0b)", position,
           row_version, bc_version_of(BC_RULE_KEPT));
  axi.valid_percent = 30;
  ring.post(rule_record(DNB_CMD_DELETE, upset), cmd);
  bc_upset_in_window(cmd, position, 0, stim.pick(20), "DELETE 5 with a row of 5 upset to 4",
                     upset_edge);
  bc_finish(cmd, upset_edge, "DELETE 5 with a row of 5 upset to 4", cpl_edge);
  axi.valid_percent = 100;

  // A full scrub pass of traffic, in which no key may match rule 5
  bc_hits.delete();
  bc_count_from = cpl_edge;
  bc_run(scrub_cycles);
  bc_records(position, "case 1");
  bc_scan("case 1 after a scrub pass");
  check(bc_count(BC_RULE_UPSET) == 0,
        $sformatf("case 1: %0d rows of deleted rule 5 left", bc_count(BC_RULE_UPSET)));
  check(bc_count(BC_RULE_KEPT) == kept_rows,
        $sformatf("case 1: rule 4 in %0d rows, expected %0d", bc_count(BC_RULE_KEPT), kept_rows));
  check(bc_hits_of(BC_RULE_UPSET) == 0,
        $sformatf("case 1: %0d results named rule 5 after its DELETE", bc_hits_of(BC_RULE_UPSET)));
  check(bc_hits_of(BC_RULE_KEPT) > 0, "case 1: rule 4 still wins keys");
  $display("broadcast_upset: case 1: %0d hits on rule 4 and %0d on rule 5 over %0d cycles after the completion",
           bc_hits_of(BC_RULE_KEPT), bc_hits_of(BC_RULE_UPSET), scrub_cycles);

  // -------------------------------------------------------------------------
  // Case 2: the same upset, then DELETE 4
  // -------------------------------------------------------------------------
  bc_count_from = 64'h7fff_ffff_ffff_ffff;
  rules_command(DNB_CMD_INSERT, upset, cmd);
  rules_expect(cmd, DNB_CS_OK, DNB_CR_NONE, "INSERT 5 again");
  bc_scan("rule 5 inserted again");
  upset_rows = bc_count(BC_RULE_UPSET);
  check(upset_rows == 30, $sformatf("rule 5 in %0d rows, expected 30", upset_rows));

  bc_align(kept, kept_rows, "case 2");
  position = bc_fresh_row(stim, BC_RULE_UPSET, row_version);
  $display("broadcast_upset: case 2 upsets row %0d (version %0b, rule 4 version %0b)", position,
           row_version, bc_version_of(BC_RULE_KEPT));
  axi.valid_percent = 30;
  ring.post(rule_record(DNB_CMD_DELETE, kept), cmd);
  bc_upset_in_window(cmd, position, 0, stim.pick(20), "DELETE 4 with a row of 5 upset to 4",
                     upset_edge);
  bc_finish(cmd, upset_edge, "DELETE 4 with a row of 5 upset to 4", cpl_edge);
  axi.valid_percent = 100;
  bc_hits.delete();
  bc_count_from = cpl_edge;
  bc_run(after_cycles);
  bc_records(position, "case 2");
  bc_scan("case 2 after a scrub pass");
  check(bc_count(BC_RULE_KEPT) == 0,
        $sformatf("case 2: %0d rows of deleted rule 4 left", bc_count(BC_RULE_KEPT)));
  check(bc_count(BC_RULE_UPSET) == upset_rows,
        $sformatf("case 2: rule 5 in %0d rows, expected %0d", bc_count(BC_RULE_UPSET), upset_rows));
  check(bc_hits_of(BC_RULE_KEPT) == 0,
        $sformatf("case 2: %0d results named rule 4 after its DELETE", bc_hits_of(BC_RULE_KEPT)));
  check(bc_hits_of(BC_RULE_UPSET) > 0, "case 2: rule 5 still wins keys");
  $display("broadcast_upset: case 2: %0d hits on rule 5 and %0d on rule 4 over %0d cycles after the completion",
           bc_hits_of(BC_RULE_UPSET), bc_hits_of(BC_RULE_KEPT), after_cycles);

  // -------------------------------------------------------------------------
  // Case 3: a row of rule 5 claims rule 7 just before the COMMIT of INSERT 7
  // -------------------------------------------------------------------------
  // The COMMIT cannot be seen from outside. An INSERT without an upset gives
  // the time from fetch to completion, and the rounds force the upset at a
  // few offsets ahead of the shortest time seen. Rule 7 overlaps no other
  // rule, so it needs no moves and its time varies little.
  bc_count_from = 64'h7fff_ffff_ffff_ffff;
  rules_command(DNB_CMD_INSERT, added, cmd);
  rules_expect(cmd, DNB_CS_OK, DNB_CR_NONE, "INSERT 7 without an upset");
  calibration = sb.cpl_aw_at[cmd] - sb.fetch_at[cmd];
  shortest = int'(calibration);
  check(ring.result[cmd].moves == 0, "rule 7 placed without moves");
  added_rows = int'(ring.result[cmd].entries);
  rules_command(DNB_CMD_DELETE, added, cmd);
  rules_expect(cmd, DNB_CS_OK, DNB_CR_NONE, "DELETE 7 without an upset");
  $display("broadcast_upset: INSERT 7 of %0d entries took %0d cycles from fetch to completion",
           added_rows, calibration);
  for (int n = 0; n < rounds; n++) begin
    int lead;
    int delay;
    string what;
    lead = 16 + (n * 24) / (rounds > 1 ? rounds - 1 : 1) + stim.pick(4);
    delay = shortest - RESULT_LATENCY - 1 - lead;
    if (delay < 0) delay = 0;
    upset_rows = bc_count(BC_RULE_UPSET);
    position = bc_fresh_row(stim, BC_RULE_UPSET, row_version);
    what = $sformatf("INSERT 7 with row %0d of 5 upset to 7 about %0d cycles before the completion",
                     position, lead);
    check(position >= 0, "case 3: a row of rule 5 not upset before");
    if (position < 0) break;
    ring.post(rule_record(DNB_CMD_INSERT, added), cmd);
    rules_known[BC_RULE_NEW] = added;
    bc_upset_in_window(cmd, position, 1, delay, what, upset_edge);
    bc_finish(cmd, upset_edge, what, cpl_edge);
    if (int'(cpl_edge - sb.fetch_at[cmd]) < shortest) shortest = int'(cpl_edge - sb.fetch_at[cmd]);
    check(int'(ring.result[cmd].entries) == added_rows,
          $sformatf("case 3 round %0d: ENTRIES %0d, expected %0d", n, ring.result[cmd].entries,
                    added_rows));
    bc_run(500);
    bc_records(position, $sformatf("case 3 round %0d", n));
    bc_scan($sformatf("case 3 round %0d after the INSERT", n));
    check(bc_count(BC_RULE_NEW) == added_rows, $sformatf("case 3 round %0d: rule 7 in %0d rows, expected %0d",
                                                         n, bc_count(BC_RULE_NEW), added_rows));
    check(bc_count(BC_RULE_UPSET) == upset_rows, $sformatf("case 3 round %0d: rule 5 in %0d rows, expected %0d",
                                                           n, bc_count(BC_RULE_UPSET), upset_rows));
    $display("broadcast_upset: case 3 round %0d: rule 7 under version %0b, rule 5 under version %0b",
             n, bc_version_of(BC_RULE_NEW), bc_version_of(BC_RULE_UPSET));
    if (n == rounds - 1) break;
    rules_command(DNB_CMD_DELETE, added, cmd);
    rules_expect(cmd, DNB_CS_OK, DNB_CR_NONE, "DELETE 7 between rounds");
  end

  // Rule 7 and rule 5 under traffic after the last round
  bc_hits.delete();
  bc_count_from = kif.cycle;
  bc_run(after_cycles);
  bc_records(-1, "case 3 at the end");
  check(bc_hits_of(BC_RULE_NEW) > 0 && bc_hits_of(BC_RULE_UPSET) > 0,
        $sformatf("case 3: %0d hits on rule 7 and %0d on rule 5", bc_hits_of(BC_RULE_NEW),
                  bc_hits_of(BC_RULE_UPSET)));

  rules_traffic_stop();
  ring.collect_all();
  ring.check_cpl_prod();
  sb.settle();
  rules_report("broadcast_upset");
  $display("broadcast_upset: %0d flagged results taken for rows in error, %0d error records",
           bc_taken, cnt_errq.records.size());
endtask
