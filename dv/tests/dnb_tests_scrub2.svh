// =============================================================================
// dnb_tests_scrub2.svh : scrubber races, broadcast slots and scrub at load
// =============================================================================

// =============================================================================
// Shared steps
// =============================================================================
localparam int S2_OWNER_ENGINE   = 1;
localparam int S2_OWNER_SCRUBBER = 2;
localparam int S2_RULE_ENTRIES   = 30;

// Array operations seen at the scheduler's output, recorded at the edge that
// ends their slot
typedef struct {
  longint     slot_edge;
  int         owner;
  bit [3:0]   op;
  int         position;
  int         rule_id;
  bit         version;
  bit [2:0]   state;
  bit [159:0] value;
  bit [159:0] mask;
} s2_op_t;

s2_op_t      s2_ops[$];
bit          s2_recording;
bit          s2_scrubber_wrote[int];

always @(posedge clk) begin
  if (rst_n && s2_recording && dut.ms_ta_op !== DNB_OP_NOP) begin
    s2_op_t o;
    o.slot_edge = kif.cycle;
    o.owner     = dut.u_scrub_race_chk.slot_owner;
    o.op        = dut.ms_ta_op;
    o.position  = int'(dut.ms_ta_row);
    o.rule_id   = int'(dut.ms_ta_rule_id);
    o.version   = dut.ms_ta_version;
    o.state     = dut.ms_ta_state;
    o.value     = dut.ms_ta_value[159:0];
    o.mask      = dut.ms_ta_mask[159:0];
    if (o.owner == S2_OWNER_SCRUBBER && (o.op == DNB_OP_WRITE || o.op == DNB_OP_STATE))
      s2_scrubber_wrote[o.position] = 1'b1;
    if (o.owner != S2_OWNER_SCRUBBER && o.op != DNB_OP_OVERLAP && o.op != DNB_OP_READ)
      s2_ops.push_back(o);
  end
end

// Stored contents of a row, read through the array's storage
typedef struct {
  bit [159:0] value;
  bit [159:0] mask;
  bit [15:0]  prio;
  bit [9:0]   rule_id;
  bit         version;
  bit         poison;
  bit         parity;
  bit [2:0]   state;
} s2_row_t;

event    s2_snap_event;
int      s2_snap_position;
s2_row_t s2_snap_row;

for (genvar b = 0; b < DNB_BANKS; b++) begin : g_s2_snap
  always @(s2_snap_event) begin
    if (s2_snap_position / DNB_ROWS == b) begin
      s2_snap_row.value    = dut.u_ta.g_bank[b].u_bank.ta_value_q[s2_snap_position%DNB_ROWS];
      s2_snap_row.mask     = dut.u_ta.g_bank[b].u_bank.ta_mask_q[s2_snap_position%DNB_ROWS];
      s2_snap_row.prio     = dut.u_ta.g_bank[b].u_bank.ta_priority_q[s2_snap_position%DNB_ROWS];
      s2_snap_row.rule_id  = dut.u_ta.g_bank[b].u_bank.ta_rule_id_q[s2_snap_position%DNB_ROWS];
      s2_snap_row.version  = dut.u_ta.g_bank[b].u_bank.ta_version_q[s2_snap_position%DNB_ROWS];
      s2_snap_row.poison   = dut.u_ta.g_bank[b].u_bank.ta_poison_q[s2_snap_position%DNB_ROWS];
      s2_snap_row.parity   = dut.u_ta.g_bank[b].u_bank.ta_parity_q[s2_snap_position%DNB_ROWS];
      s2_snap_row.state    = dut.u_ta.g_bank[b].u_bank.ta_state_q[s2_snap_position%DNB_ROWS];
    end
  end
end

task automatic s2_row_snapshot(int position, output s2_row_t row);
  s2_snap_position = position;
  ->s2_snap_event;
  #0;
  row = s2_snap_row;
endtask

// Engine row writes of a rule in the given state since an index of s2_ops
function automatic int s2_writes_of(int rule_id, bit [2:0] state, int from, ref s2_op_t found[$]);
  found.delete();
  for (int i = from; i < s2_ops.size(); i++)
    if (s2_ops[i].owner == S2_OWNER_ENGINE && s2_ops[i].op == DNB_OP_WRITE &&
        s2_ops[i].rule_id == rule_id && s2_ops[i].state == state)
      found.push_back(s2_ops[i]);
  return found.size();
endfunction

// Broadcasts of one operation and rule since an index of s2_ops
function automatic int s2_broadcasts_of(bit [3:0] op, int rule_id, int from);
  int n;
  n = 0;
  for (int i = from; i < s2_ops.size(); i++)
    if (s2_ops[i].op == op && s2_ops[i].rule_id == rule_id) n++;
  return n;
endfunction

// Flagged results allowed while a row is in error. A result is taken out of
// the held results of a command window when it has a hit, the fail-safe
// action of its profile, an allowed rule ID and an accepting edge inside the
// allowance.
int          s2_allow_id[$];
longint      s2_allow_from[$];
longint      s2_allow_until[$];
bit [5:0]    s2_failsafe;
int unsigned s2_taken;

function automatic bit s2_allowed(int rule_id, longint accept_edge);
  foreach (s2_allow_id[i])
    if (s2_allow_id[i] == rule_id && accept_edge >= s2_allow_from[i] - RESULT_LATENCY &&
        (s2_allow_until[i] < 0 || accept_edge <= s2_allow_until[i]))
      return 1'b1;
  return 1'b0;
endfunction

function automatic int s2_allow(int rule_id);
  s2_allow_id.push_back(rule_id);
  s2_allow_from.push_back(kif.cycle);
  s2_allow_until.push_back(-1);
  return s2_allow_id.size() - 1;
endfunction

function automatic void s2_allow_close();
  foreach (s2_allow_until[i]) if (s2_allow_until[i] < 0) s2_allow_until[i] = kif.cycle;
endfunction

task automatic s2_watch();
  forever begin
    @(negedge clk);
    for (int i = sb.held.size() - 1; i >= 0; i--) begin
      dnb_held_t h;
      h = sb.held[i];
      if (h.error && h.hit && h.action == {30'h0, s2_failsafe[2*h.profile+:2]} &&
          s2_allowed(int'(h.rule_id), h.accept_cycle)) begin
        sb.held.delete(i);
        s2_taken++;
      end
    end
  end
endtask

task automatic s2_start(bit [15:0] binding, int cmd_size = 16, int cpl_size = 16);
  bit [31:0] word;
  cnt_env();
  rules_setup(binding, cmd_size, cpl_size);
  apb.read_ok(DNB_REG_FAILSAFE, word);
  s2_failsafe = word[5:0];
  s2_taken = 0;
  s2_allow_id.delete();
  s2_allow_from.delete();
  s2_allow_until.delete();
  s2_ops.delete();
  s2_scrubber_wrote.delete();
  s2_recording = 1'b1;
  cnt_errq.records.delete();
  fork
    s2_watch();
  join_none
endtask

// Rows of the bound banks by READ_ROW while paused: the state of every row
// and the VALID rows of each rule
int s2_row_rule[int];
int s2_row_state[int];
bit s2_row_version[int];

task automatic s2_scan(bit [7:0] banks, string what);
  bit [31:0] meta;
  bit [31:0] status;
  s2_row_rule.delete();
  s2_row_state.delete();
  s2_row_version.delete();
  ring.pause();
  for (int position = 0; position < DNB_ENTRIES; position++) begin
    if (!banks[position/DNB_ROWS]) continue;
    apb.write_ok(DNB_REG_ENTRY_CMD, entry_cmd_word(position, DNB_ECMD_READ_ROW));
    apb.read_ok(DNB_REG_ENTRY_META, meta);
    apb.read_ok(DNB_REG_ENTRY_STATUS, status);
    check(!status[DNB_ESTAT_PARITY_ERR], $sformatf("%s: row %0d parity error", what, position));
    check(status[DNB_ESTAT_STATE_CODE+:3] == state_code(meta[DNB_META_STATE+:2]),
          $sformatf("%s: row %0d state code %03b", what, position,
                    status[DNB_ESTAT_STATE_CODE+:3]));
    s2_row_state[position] = int'(meta[DNB_META_STATE+:2]);
    s2_row_rule[position] = int'(meta[DNB_META_RULE_ID+:10]);
    s2_row_version[position] = meta[DNB_META_VERSION];
    check(meta[DNB_META_STATE+:2] != DNB_SW_PENDING,
          $sformatf("%s: row %0d of rule %0d PENDING with no command in flight", what, position,
                    meta[DNB_META_RULE_ID+:10]));
  end
  writer.staged_known = 1'b0;
  ring.resume();
endtask

function automatic int s2_rows_of(int rule_id, ref int positions[$]);
  positions.delete();
  foreach (s2_row_state[p])
    if (s2_row_state[p] == DNB_SW_VALID && s2_row_rule[p] == rule_id) positions.push_back(p);
  return positions.size();
endfunction

// Two distinct don't-care bits of an entry, whose value upset changes
// nothing that the entry matches
function automatic void s2_dont_care_bits(dnb_stimulus stim, bit [159:0] mask, output int bit_a,
                                          output int bit_b);
  do bit_a = stim.pick(DNB_KEY_W); while (!mask[bit_a]);
  do bit_b = stim.pick(DNB_KEY_W); while (!mask[bit_b] || bit_b == bit_a);
endfunction

// A row of 30 entries: a source range of [1, 65534] on the IPv4 profile,
// with a protocol of its own so that no other rule of the test overlaps it
function automatic dnb_rule_t s2_wide_rule(int rule_id, int prio, bit [7:0] protocol);
  dnb_rule_t r;
  r = rule_any(DNB_PROF_IPV4, prio, rule_id, 1'b0, 32'h0100_0000 | rule_id);
  r.src_lo = 16'd1;
  r.src_hi = 16'd65534;
  r.proto_value = protocol;
  r.proto_mask = 8'h00;
  return r;
endfunction

// Command posted and its record fetch awaited, so that every key that can
// see a row in error lies in the command's window
task automatic s2_post(dnb_record_t rec, output int cmd);
  longint start;
  ring.post(rec, cmd);
  start = kif.cycle;
  while (sb.fetch_at[cmd] < 0 && kif.cycle - start < 100000) @(posedge clk);
  check(sb.fetch_at[cmd] >= 0, "command record fetched");
  while (kif.cycle < sb.fetch_at[cmd] + RESULT_LATENCY + 1) @(posedge clk);
endtask

// The engine's row writes of a rule in one state, up to a count, or the
// command's completion
task automatic s2_wait_writes(int cmd, int rule_id, bit [2:0] state, int count, int from,
                              ref s2_op_t found[$]);
  longint start;
  start = kif.cycle;
  while (s2_writes_of(rule_id, state, from, found) < count && sb.cpl_aw_at[cmd] < 0 &&
         kif.cycle - start < 200000)
    @(posedge clk);
endtask

// The row is kept in error by one upset bit, which is set again after every
// correction that the scrubber writes, until hold cycles have passed. At the
// scrubber's next read of the row a second bit is inverted, which leaves
// parity good, so that ta_err_any falls while the correction of the first
// read is still to be written. A broadcast that waited for ta_err_any then
// lands between that read and its correction.
task automatic s2_hold_release(int position, int bit_a, int bit_b, int hold, output bit released);
  longint start;
  released = 1'b0;
  start = kif.cycle;
  row_flip(position, UPSET_VALUE, bit_a);
  s2_scrubber_wrote.delete(position);
  while (kif.cycle - start < hold + 20000) begin
    @(posedge clk);
    #1;
    if (s2_scrubber_wrote.exists(position)) begin
      // The scrubber checks the row one cycle after the write's response
      s2_scrubber_wrote.delete(position);
      repeat (3) @(posedge clk);
      #1;
      row_flip(position, UPSET_VALUE, bit_a);
      continue;
    end
    if (kif.cycle - start >= hold && dut.u_scrub_race_chk.read_done &&
        int'(dut.u_scrub_race_chk.read_row) == position) begin
      row_flip(position, UPSET_VALUE, bit_b);
      released = 1'b1;
      return;
    end
  end
endtask

// Completion of a command, with the allowances closed once every key
// accepted before its write has its result
task automatic s2_finish(int cmd, bit [3:0] status, string what);
  longint start;
  start = kif.cycle;
  while (sb.cpl_aw_at[cmd] < 0 && kif.cycle - start < 300000) @(posedge clk);
  repeat (RESULT_LATENCY + 4) @(posedge clk);
  s2_allow_close();
  ring.collect(cmd + 1);
  rules_expect(cmd, status, DNB_CR_NONE, what);
endtask

// Error records so far must be ARRAY corrections of the rows given
task automatic s2_records(int positions[$], string what);
  int popped;
  cnt_errq.pop_all(64, popped);
  foreach (cnt_errq.records[i]) begin
    dnb_errq_record_t r;
    bit known;
    r = cnt_errq.records[i];
    known = 1'b0;
    foreach (positions[p]) if (dnb_errq_host::location(r) == positions[p]) known = 1'b1;
    check(dnb_errq_host::source(r) == DNB_ES_ARRAY && dnb_errq_host::kind(r) == DNB_EK_CORRECTED &&
          known, $sformatf("%s: unexpected error record %s", what, dnb_errq_host::describe(r)));
  end
  foreach (positions[p])
    check(cnt_errq.seen(DNB_ES_ARRAY, positions[p], DNB_EK_CORRECTED) > 0,
          $sformatf("%s: no corrected ARRAY record of row %0d", what, positions[p]));
endtask

// Other rules beside the wide one, each with a protocol of its own
task automatic s2_other_rules(dnb_stimulus stim, int count, int avoid[$]);
  int cmd;
  for (int n = 0; n < count; n++) begin
    dnb_rule_t r;
    int id;
    bit clash;
    do begin
      id = take_rule_id();
      clash = 1'b0;
      foreach (avoid[a]) if (id == avoid[a] || (id ^ avoid[a]) inside {1, 2, 4, 8, 16, 32, 64, 128, 256, 512})
        clash = 1'b1;
    end while (clash);
    do r = rules_random_rule(stim, DNB_PROF_IPV4, id, stim.pick(2), 1'b0);
    while (rule_expansion(r) > 8);
    r.proto_value = 8'(60 + n);
    r.proto_mask = 8'h00;
    rules_command(DNB_CMD_INSERT, r, cmd);
    rules_expect(cmd, DNB_CS_OK, DNB_CR_NONE, $sformatf("INSERT of rule %0d", id));
  end
endtask

// =============================================================================
// scrub_races
// =============================================================================
// COMMIT, RETIRE and SWAP land between a scrubber read of one of the rule's
// rows and the correction of that read. The correction must be dropped and
// the row checked again, so that every row ends as the model's table has it.
// A counter word is then counted in every cycle over a counter scrub pass.
localparam int S2_RULE_RACE = 300;

// Counter scrub: one word every 64 cycles in address order
localparam int COUNTER_SCRUB_WORDS = 1024;
localparam int COUNTER_SCRUB_GAP   = 64;

// Every row that an attempt upset, for the error records, and the contents
// that the engine wrote into the last held row of an INSERT
int         s2_race_rows[$];
bit [159:0] s2_race_value;
bit [159:0] s2_race_mask;

task automatic s2_race_case(dnb_stimulus stim, bit [3:0] opcode, dnb_rule_t r, int hold,
                            int attempts, string what, output int position);
  int cmd;
  int from;
  int races_before;
  int positions[$];
  s2_op_t found[$];
  bit released;
  int bit_a;
  int bit_b;
  bit [159:0] mask;
  bit [3:0] broadcast_op;
  position = -1;
  broadcast_op = opcode == DNB_CMD_INSERT ? DNB_OP_COMMIT :
                 opcode == DNB_CMD_DELETE ? DNB_OP_RETIRE : DNB_OP_SWAP;
  for (int attempt = 0; attempt < attempts; attempt++) begin
    races_before = broadcast_op == DNB_OP_COMMIT ? dut.u_scrub_race_chk.races_commit :
             broadcast_op == DNB_OP_RETIRE ? dut.u_scrub_race_chk.races_retire :
                                             dut.u_scrub_race_chk.races_swap;

    // Rows of the rule before the command
    s2_scan(8'h03, {what, ": rows before the command"});
    void'(s2_rows_of(int'(r.rule_id), positions));
    from = s2_ops.size();
    if (opcode != DNB_CMD_DELETE) rules_known[int'(r.rule_id)] = r;
    s2_post(rule_record(opcode, r), cmd);

    // COMMIT holds a new PENDING row, RETIRE and SWAP an old VALID row
    if (opcode == DNB_CMD_DELETE) begin
      position = positions[stim.pick(positions.size())];
    end else begin
      s2_wait_writes(cmd, int'(r.rule_id), DNB_ST_PENDING, rule_expansion(r), from, found);
      check(found.size() == rule_expansion(r), $sformatf(
            "%s: %0d PENDING writes of rule %0d seen before the completion, expected %0d", what,
            found.size(), r.rule_id, rule_expansion(r)));
      if (opcode == DNB_CMD_INSERT && found.size() > 0) position = found[found.size()/2].position;
      else if (positions.size() > 0) position = positions[stim.pick(positions.size())];
    end
    if (position < 0) break;
    mask = '1;
    if (opcode == DNB_CMD_INSERT) begin
      mask = found[found.size()/2].mask;
      s2_race_value = found[found.size()/2].value;
      s2_race_mask = mask;
    end
    else begin
      // The mask of an old row is taken from the model's entries, which all
      // share the bits outside the port field
      dnb_entry_t entries[$];
      rule_entries(r, entries);
      mask = entries[0].mask[159:0];
      mask[DNB_K4_SRC_PORT+:16] = '0;
    end
    s2_dont_care_bits(stim, mask, bit_a, bit_b);
    s2_race_rows.push_back(position);
    void'(s2_allow(int'(r.rule_id)));
    s2_hold_release(position, bit_a, bit_b, hold, released);
    check(released, $sformatf("%s: row %0d read by the scrubber after the hold", what, position));
    s2_finish(cmd, DNB_CS_OK, what);
    repeat (2000) @(posedge clk);
    $display("scrub_races: %s attempt %0d: row %0d bits %0d and %0d held for %0d cycles, %0d broadcasts, race %0s",
             what, attempt, position, bit_a, bit_b, hold,
             s2_broadcasts_of(broadcast_op, int'(r.rule_id), from),
             (broadcast_op == DNB_OP_COMMIT ? dut.u_scrub_race_chk.races_commit :
              broadcast_op == DNB_OP_RETIRE ? dut.u_scrub_race_chk.races_retire :
                                              dut.u_scrub_race_chk.races_swap) > races_before ?
                 "seen" : "missed");
    if ((broadcast_op == DNB_OP_COMMIT ? dut.u_scrub_race_chk.races_commit :
         broadcast_op == DNB_OP_RETIRE ? dut.u_scrub_race_chk.races_retire :
                                         dut.u_scrub_race_chk.races_swap) > races_before)
      return;

    // Missed: undo and try again with a longer hold
    if (attempt == attempts - 1) break;
    if (opcode == DNB_CMD_DELETE) begin
      rules_command(DNB_CMD_INSERT, r, cmd);
      rules_expect(cmd, DNB_CS_OK, DNB_CR_NONE, {what, ": INSERT again"});
    end else if (opcode == DNB_CMD_INSERT) begin
      rules_command(DNB_CMD_DELETE, r, cmd);
      rules_expect(cmd, DNB_CS_OK, DNB_CR_NONE, {what, ": DELETE again"});
    end
    hold = 2 * hold;
  end
endtask

task automatic test_scrub_races();
  dnb_stimulus stim;
  dnb_rule_t r;
  dnb_rule_t counted;
  int hold;
  int attempts;
  int position;
  int cmd;
  int positions[$];
  int meets_before;
  int cycles;
  dnb_packet_t p;
  dnb_packet_t templates[$];

  stim = new();
  shuffle_rule_ids();
  hold = plusarg_int("HOLD", 600);
  attempts = plusarg_int("ATTEMPTS", 4);
  s2_start(16'h0005);
  rules_traffic_start(stim);
  s2_other_rules(stim, 6, '{S2_RULE_RACE});
  r = s2_wide_rule(S2_RULE_RACE, 12, 8'd6);

  // COMMIT after the scrubber has read a PENDING row of the rule
  s2_race_rows.delete();
  s2_race_case(stim, DNB_CMD_INSERT, r, hold, attempts, "COMMIT", position);
  check(dut.u_scrub_race_chk.races_commit > 0, "COMMIT landed between a scrub read and its correction");
  s2_scan(8'h03, "after the COMMIT race");
  check(s2_rows_of(S2_RULE_RACE, positions) == S2_RULE_ENTRIES,
        $sformatf("COMMIT race: rule in %0d VALID rows, expected %0d", positions.size(), S2_RULE_ENTRIES));
  check(position >= 0 && s2_row_state[position] == DNB_SW_VALID && s2_row_rule[position] == S2_RULE_RACE,
        $sformatf("COMMIT race: row %0d left in state %0d", position, s2_row_state[position]));
  begin
    s2_row_t row;
    s2_row_snapshot(position, row);
    check(row.value == s2_race_value && row.mask == s2_race_mask,
          $sformatf("COMMIT race: row %0d holds other contents than the engine wrote", position));
  end

  // SWAP of a MODIFY after the scrubber has read an old row
  r.action = r.action + 32'h10;
  s2_race_case(stim, DNB_CMD_MODIFY, r, hold, attempts, "SWAP", position);
  check(dut.u_scrub_race_chk.races_swap > 0, "SWAP landed between a scrub read and its correction");
  s2_scan(8'h03, "after the SWAP race");
  check(s2_rows_of(S2_RULE_RACE, positions) == S2_RULE_ENTRIES,
        $sformatf("SWAP race: rule in %0d VALID rows, expected %0d", positions.size(), S2_RULE_ENTRIES));
  foreach (positions[i])
    check(s2_row_version[positions[i]] == s2_row_version[positions[0]],
          "SWAP race: every row of the rule under one version");
  check(position >= 0 && s2_row_state[position] == DNB_SW_FREE,
        $sformatf("SWAP race: old row %0d left in state %0d", position, s2_row_state[position]));

  // DELETE whose RETIRE lands on a row under correction
  s2_race_case(stim, DNB_CMD_DELETE, r, hold, attempts, "RETIRE", position);
  rules_known.delete(S2_RULE_RACE);
  check(dut.u_scrub_race_chk.races_retire > 0, "RETIRE landed between a scrub read and its correction");
  s2_scan(8'h03, "after the RETIRE race");
  check(s2_rows_of(S2_RULE_RACE, positions) == 0,
        $sformatf("RETIRE race: %0d rows of the deleted rule left", positions.size()));
  check(position >= 0 && s2_row_state[position] == DNB_SW_FREE,
        $sformatf("RETIRE race: row %0d left in state %0d", position, s2_row_state[position]));
  repeat (3000) @(posedge clk);
  s2_records(s2_race_rows, "races");
  rules_traffic_stop();
  sb.settle();
  check(sb.held_count() == 0, "every result of the rule commands checked");

  // Counter scrubs under increments: the live rule whose counter word the
  // scrub reaches first is hit in every accepted cycle until the scrub has
  // passed its word, and every increment must be counted once
  sb.deferred = 1'b0;
  begin
    int ahead;
    int best;
    best = COUNTER_SCRUB_WORDS + 1;
    while (dut.u_scrub_race_chk.counter_scrub_addr < 0) @(posedge clk);
    foreach (rules_known[id]) begin
      ahead = (id - dut.u_scrub_race_chk.counter_scrub_addr + COUNTER_SCRUB_WORDS) % COUNTER_SCRUB_WORDS;
      if (ahead > 8 && ahead < best && cnt_key_for(stim, rules_known[id], p)) begin
        best = ahead;
        counted = rules_known[id];
      end
    end
    check(best <= COUNTER_SCRUB_WORDS, "a key that a live rule wins");
    cycles = COUNTER_SCRUB_GAP * (best + 8);
  end
  check(cnt_key_for(stim, counted, p), "a key that the counted rule wins");
  templates = '{p};
  begin
    longint packets;
    longint bytes;
    bit [31:0] status;
    longint start_edge;
    longint end_edge;
    cnt_host.read(int'(counted.rule_id), 1'b1, packets, bytes, status, start_edge, end_edge);
  end
  cnt_ledger.forget(int'(counted.rule_id));
  meets_before = dut.u_scrub_race_chk.counter_meets;
  cnt_drv.stop = 1'b0;
  fork
    cnt_drv.stream(templates, 0);
    begin
      repeat (cycles) @(posedge clk);
      cnt_drv.stop = 1'b1;
    end
  join
  cnt_settle();
  cnt_expect_exact(int'(counted.rule_id), 1'b1, "counter after a scrub pass under increments");
  check(dut.u_scrub_race_chk.counter_meets > meets_before,
        "a counter scrub met an increment of its word in the pipeline");
  $display("scrub_races: races COMMIT %0d SWAP %0d RETIRE %0d, shadow write-back races %0d, counter scrubs meeting an increment %0d, %0d flagged results taken",
           dut.u_scrub_race_chk.races_commit, dut.u_scrub_race_chk.races_swap,
           dut.u_scrub_race_chk.races_retire, dut.u_scrub_race_chk.races_shadow,
           dut.u_scrub_race_chk.counter_meets - meets_before, s2_taken);
  rules_report("scrub_races");
endtask

// =============================================================================
// broadcast_slot
// =============================================================================
// A rule ID upset is forced in the slot cycle of a COMMIT, SWAP or RETIRE,
// found at the scheduler's output. The array skips the row in error, so the
// broadcast must be repeated once the row is repaired.
localparam int S2_RULE_SLOT = 400;

task automatic s2_slot_case(dnb_stimulus stim, bit [3:0] opcode, dnb_rule_t r, string what,
                            output int position);
  int cmd;
  int from;
  int positions[$];
  int bit_index;
  int errors_before;
  int repeats;
  bit [3:0] broadcast_op;
  s2_op_t found[$];
  longint start;
  longint slot_edge;
  position = -1;
  broadcast_op = opcode == DNB_CMD_INSERT ? DNB_OP_COMMIT :
                 opcode == DNB_CMD_DELETE ? DNB_OP_RETIRE : DNB_OP_SWAP;
  s2_scan(8'h03, {what, ": rows before the command"});
  void'(s2_rows_of(int'(r.rule_id), positions));
  from = s2_ops.size();
  errors_before = dut.u_scrub_race_chk.broadcasts_hit_by_error;
  if (opcode != DNB_CMD_DELETE) rules_known[int'(r.rule_id)] = r;
  s2_post(rule_record(opcode, r), cmd);

  // The slot cycle: the broadcast sits in the scheduler's output register
  start = kif.cycle;
  slot_edge = -1;
  while (kif.cycle - start < 200000 && sb.cpl_aw_at[cmd] < 0) begin
    @(posedge clk);
    #1;
    if (dut.ms_ta_op === broadcast_op && int'(dut.ms_ta_rule_id) == int'(r.rule_id) &&
        dut.u_scrub_race_chk.slot_owner == S2_OWNER_ENGINE) begin
      if (opcode == DNB_CMD_INSERT) begin
        void'(s2_writes_of(int'(r.rule_id), DNB_ST_PENDING, from, found));
        if (found.size() > 0) position = found[stim.pick(found.size())].position;
      end else if (positions.size() > 0) begin
        position = positions[stim.pick(positions.size())];
      end
      bit_index = stim.pick(DNB_RID_W);
      if (position >= 0) begin
        row_flip(position, UPSET_RULE_ID, bit_index);
        void'(s2_allow(int'(r.rule_id) ^ (1 << bit_index)));
        void'(s2_allow(int'(r.rule_id)));
      end
      slot_edge = kif.cycle;
      break;
    end
  end
  check(slot_edge >= 0 && position >= 0, {what, ": broadcast slot seen at the scheduler"});
  s2_finish(cmd, DNB_CS_OK, what);
  repeats = s2_broadcasts_of(broadcast_op, int'(r.rule_id), from) - 1;
  $display("broadcast_slot: %s: rule ID bit %0d of row %0d inverted in the slot on edge %0d, the broadcast issued %0d times more",
           what, bit_index, position, slot_edge, repeats);
  check(dut.u_scrub_race_chk.broadcasts_hit_by_error > errors_before,
        {what, ": ta_err_any high in the cycle after the broadcast slot"});
  check(repeats >= 1, {what, ": broadcast repeated after the repair"});
endtask

task automatic test_broadcast_slot();
  dnb_stimulus stim;
  dnb_rule_t r;
  int positions[$];
  int upset_rows[$];
  int position;
  bit version;

  stim = new();
  shuffle_rule_ids();
  s2_start(16'h0005);
  rules_traffic_start(stim);
  s2_other_rules(stim, 6, '{S2_RULE_SLOT});
  r = s2_wide_rule(S2_RULE_SLOT, 12, 8'd6);

  s2_slot_case(stim, DNB_CMD_INSERT, r, "COMMIT", position);
  upset_rows.push_back(position);
  repeat (500) @(posedge clk);
  s2_scan(8'h03, "after the COMMIT");
  check(s2_rows_of(S2_RULE_SLOT, positions) == S2_RULE_ENTRIES,
        $sformatf("COMMIT: rule in %0d VALID rows, expected %0d", positions.size(), S2_RULE_ENTRIES));
  check(position >= 0 && s2_row_rule[position] == S2_RULE_SLOT && s2_row_state[position] == DNB_SW_VALID,
        $sformatf("COMMIT: upset row %0d holds rule %0d in state %0d", position, s2_row_rule[position],
                  s2_row_state[position]));
  version = s2_row_version[positions[0]];

  r.action = r.action + 32'h10;
  s2_slot_case(stim, DNB_CMD_MODIFY, r, "SWAP", position);
  upset_rows.push_back(position);
  repeat (500) @(posedge clk);
  s2_scan(8'h03, "after the SWAP");
  check(s2_rows_of(S2_RULE_SLOT, positions) == S2_RULE_ENTRIES,
        $sformatf("SWAP: rule in %0d VALID rows, expected %0d", positions.size(), S2_RULE_ENTRIES));
  foreach (positions[i])
    check(s2_row_version[positions[i]] != version,
          $sformatf("SWAP: row %0d left under the old version", positions[i]));
  check(position >= 0 && s2_row_state[position] == DNB_SW_FREE,
        $sformatf("SWAP: old row %0d upset in the slot left in state %0d", position,
                  s2_row_state[position]));

  s2_slot_case(stim, DNB_CMD_DELETE, r, "RETIRE", position);
  upset_rows.push_back(position);
  rules_known.delete(S2_RULE_SLOT);
  repeat (500) @(posedge clk);
  s2_scan(8'h03, "after the RETIRE");
  check(s2_rows_of(S2_RULE_SLOT, positions) == 0,
        $sformatf("RETIRE: %0d rows of the deleted rule left", positions.size()));
  repeat (3000) @(posedge clk);
  s2_records(upset_rows, "broadcast slots");
  rules_traffic_stop();
  sb.settle();
  $display("broadcast_slot: %0d broadcasts seen, %0d with ta_err_any high in the next cycle, %0d flagged results taken",
           dut.u_scrub_race_chk.broadcasts, dut.u_scrub_race_chk.broadcasts_hit_by_error, s2_taken);
  rules_report("broadcast_slot");
endtask

// =============================================================================
// scrub_load
// =============================================================================
// The scrub target measured with the engine taking its share of the slots:
// the IPv4 profile filled to 90%, DELETE and INSERT commands back to back on
// it while a key is offered in every cycle, and upsets of every kind of row
// bit, of the SRAMs and of the code tables forced meanwhile. Every upset row
// is probed by keys that its rule wins. Rules that the upsets hit never
// overlap the rules that come and go, so that no MOVE carries them.

event            s2_lane_event;
int              s2_lane_row;
bit [63:0]       s2_lane_words[DNB_SHADOW_LANES];

for (genvar i = 0; i < DNB_SHADOW_LANES; i++) begin : g_s2_lane
  always @(s2_lane_event) s2_lane_words[i] = dut.u_ss.g_lane[i].u_ram.mem[s2_lane_row];
end

task automatic s2_shadow_word(int position, output bit [DNB_SHADOW_LANES*64-1:0] word);
  s2_lane_row = position;
  ->s2_lane_event;
  #0;
  for (int i = 0; i < DNB_SHADOW_LANES; i++) word[64*i+:64] = s2_lane_words[i];
endtask

// One planned upset and its repair
localparam int S2_KIND_ROW      = 0;
localparam int S2_KIND_ACTION   = 1;
localparam int S2_KIND_SHADOW   = 2;
localparam int S2_KIND_RULE     = 3;
localparam int S2_KIND_CODE     = 4;
localparam int S2_KIND_COUNTER  = 5;

typedef struct {
  int         kind;
  int         address;
  int         field;
  int         bit_a;
  int         bit_b;
  int         rule_id;
  bit         judged;
  int         allow_a;
  int         allow_b;
  longint     apply_edge;
  longint     upset_edge;
  longint     repaired_edge;
  longint     corrupt_edge;
  bit         clean_seen;
  s2_row_t    row;
  bit [447:0] word;
  string      what;
} s2_upset_t;

s2_upset_t s2_upsets[$];

// Whether the storage holds again what it held before the upset
task automatic s2_restored(s2_upset_t u, output bit restored);
  case (u.kind)
    S2_KIND_ROW: begin
      s2_row_t now;
      s2_row_snapshot(u.address, now);
      restored = now.value == u.row.value && now.mask == u.row.mask &&
                 now.prio == u.row.prio && now.rule_id == u.row.rule_id &&
                 now.version == u.row.version && now.poison == u.row.poison &&
                 now.parity == u.row.parity && now.state == u.row.state;
    end
    S2_KIND_ACTION:  restored = dut.u_as.u_ram.mem[u.address] == u.word[DNB_ACT_ECC_W-1:0];
    S2_KIND_RULE:    restored = dut.u_rt.u_ram.mem[u.address] == u.word[RULE_WORD_BITS-1:0];
    S2_KIND_COUNTER: restored = dut.u_hc.u_ram.mem[u.address] == u.word[CNT_WORD_BITS-1:0];
    S2_KIND_CODE:    restored = dut.u_re.re_code_table[u.address] == u.word[CODE_ENTRY_PARITY:0];
    default: begin
      bit [DNB_SHADOW_LANES*64-1:0] now;
      s2_shadow_word(u.address, now);
      restored = now == u.word[DNB_SHADOW_LANES*64-1:0];
    end
  endcase
endtask

// Keys sent at row upsets. Each upset row is probed right after its upset
// by keys that the model gives to its rule, which the traffic offers ahead
// of its own keys. Their results are judged against the last edge on which
// the row was seen corrupt.
localparam int S2_PROBES        = 4;
localparam int S2_PROBE_MARGIN  = 4;
localparam int S2_FILL_REFUSALS = 64;

typedef struct {
  int        upset;
  bit [15:0] tag;
  longint    accept_edge;
  bit [1:0]  profile;
  bit        hit;
  bit [9:0]  rule_id;
  bit [31:0] action;
  bit        error;
  bit [31:0] model_action;
} s2_probe_t;

dnb_stimulus s2_probe_stim;
dnb_packet_t s2_probe_keys[$];
s2_probe_t   s2_probe_waiting[$];
s2_probe_t   s2_probes[$];
s2_probe_t   s2_probes_sent[$];
int unsigned s2_probes_lost;
bit          s2_probe_watching;

// A key of the rule that the model says the rule wins, with its action
function automatic bit s2_probe_key(int rule_id, output dnb_packet_t p, output bit [31:0] action);
  for (int attempt = 0; attempt < 300; attempt++) begin
    int profile;
    int hit;
    int winner;
    int model_action;
    int error;
    p = s2_probe_stim.packet_from_rule(rules_known[rule_id], 1'b0);
    void'(dnb_model_lookup(int'(p.ip_version), int'(p.direction), p.src_addr, p.dst_addr,
                           int'(p.src_port), int'(p.dst_port), int'(p.protocol),
                           int'(p.tcp_flags), int'(p.frag_flags), int'(p.ingress_port),
                           int'(p.egress_port), int'(p.vlan_id), int'(p.vlan_pri), profile, hit,
                           winner, model_action, error));
    if (hit != 0 && winner == rule_id && error == 0) begin
      action = model_action;
      return 1'b1;
    end
  end
  return 1'b0;
endfunction

function automatic void s2_probe(int index, int rule_id, int count);
  for (int n = 0; n < count; n++) begin
    dnb_packet_t p;
    s2_probe_t w;
    if (!s2_probe_key(rule_id, p, w.model_action)) begin
      check(0, $sformatf("%s: the model gives rule %0d no key", s2_upsets[index].what, rule_id));
      return;
    end
    w.upset = index;
    s2_probe_keys.push_back(p);
    s2_probe_waiting.push_back(w);
  end
endfunction

// One key in every cycle, probes first, then keys near the known rules of
// every profile and random keys
bit s2_traffic_stop;
bit s2_traffic_running;

task automatic s2_traffic(dnb_stimulus stim);
  dnb_packet_t buffer[$];
  dnb_packet_t p;
  bit probe;
  s2_traffic_running = 1'b1;
  while (!s2_traffic_stop) begin
    probe = s2_probe_keys.size() > 0;
    if (probe) begin
      p = s2_probe_keys[0];
    end else begin
      if (buffer.size() == 0) begin
        dnb_rule_t known[$];
        foreach (rules_known[id]) known.push_back(rules_known[id]);
        stim.mixed_keys(known, 64, 3'b111, buffer);
      end
      p = buffer[0];
    end
    p.tag = drv.next_tag;
    drv.put(p, 1'b1);
    @(posedge clk);
    if (kif.valid === 1'b1 && kif.ready === 1'b1) begin
      sb.expect_key(p, kif.cycle);
      drv.accepted++;
      drv.next_tag++;
      if (probe) begin
        s2_probe_t w;
        void'(s2_probe_keys.pop_front());
        w = s2_probe_waiting.pop_front();
        w.tag = p.tag;
        w.accept_edge = kif.cycle;
        s2_probes_sent.push_back(w);
      end else begin
        void'(buffer.pop_front());
      end
    end
  end
  drv.put(p, 1'b0);
  s2_traffic_running = 1'b0;
endtask

// Results of the probes, which come back in key order
always @(posedge clk) begin
  if (rst_n && s2_probe_watching && rif.valid === 1'b1) begin
    while (s2_probes_sent.size() > 0 &&
           kif.cycle - s2_probes_sent[0].accept_edge > 2 * RESULT_LATENCY) begin
      void'(s2_probes_sent.pop_front());
      s2_probes_lost++;
    end
    if (s2_probes_sent.size() > 0 && rif.tag === s2_probes_sent[0].tag) begin
      s2_probe_t w;
      w = s2_probes_sent.pop_front();
      w.profile = rif.profile;
      w.hit     = rif.hit;
      w.rule_id = rif.rule_id;
      w.action  = rif.action;
      w.error   = rif.error;
      s2_probes.push_back(w);
    end
  end
end

// Every probe whose key met its row corrupt: flagged with the fail-safe
// action where the row parity or state shows the upset, the model's answer
// where two bits of good parity hide it. Each upset row needs one such probe.
function automatic void s2_probe_check(output int judged, output int flagged);
  int judged_of[int];
  judged = 0;
  flagged = 0;
  foreach (s2_probes[i]) begin
    s2_probe_t w;
    s2_upset_t u;
    w = s2_probes[i];
    u = s2_upsets[w.upset];
    if (w.accept_edge + S2_PROBE_MARGIN > u.corrupt_edge) continue;
    judged++;
    if (!judged_of.exists(w.upset)) judged_of[w.upset] = 0;
    judged_of[w.upset]++;
    if (u.bit_b < 0) begin
      bit named;
      named = w.rule_id == 10'(u.rule_id) ||
              (u.field == UPSET_RULE_ID && w.rule_id == 10'(u.rule_id ^ (1 << u.bit_a)));
      check(w.hit && w.error && named && w.action == {30'h0, s2_failsafe[2*w.profile+:2]},
            $sformatf("%s: key accepted on edge %0d gave hit %0b rule %0d action 0x%08h error %0b, the fail-safe action flagged expected",
                      u.what, w.accept_edge, w.hit, w.rule_id, w.action, w.error));
      if (w.error) flagged++;
    end else begin
      check(w.hit && !w.error && w.rule_id == 10'(u.rule_id) && w.action == w.model_action,
            $sformatf("%s: key accepted on edge %0d gave hit %0b rule %0d action 0x%08h error %0b, the model's rule %0d action 0x%08h expected",
                      u.what, w.accept_edge, w.hit, w.rule_id, w.action, w.error, u.rule_id,
                      w.model_action));
    end
  end
  foreach (s2_upsets[i])
    if (s2_upsets[i].kind == S2_KIND_ROW)
      check(judged_of.exists(i), $sformatf("%s: no probe key met the row before its repair",
                                           s2_upsets[i].what));
  check(s2_probes_lost == 0 && s2_probe_keys.size() == 0,
        $sformatf("%0d probe results lost, %0d probe keys never accepted", s2_probes_lost,
                  s2_probe_keys.size()));
endfunction

// Saves the contents and inverts the planned bits
task automatic s2_apply(int index);
  s2_upset_t u;
  u = s2_upsets[index];
  case (u.kind)
    S2_KIND_ROW: begin
      s2_row_snapshot(u.address, u.row);
      row_flip(u.address, u.field, u.bit_a);
      if (u.bit_b >= 0) row_flip(u.address, u.field, u.bit_b);
    end
    S2_KIND_ACTION: begin
      u.word = '0;
      u.word[DNB_ACT_ECC_W-1:0] = dut.u_as.u_ram.mem[u.address];
      scr_action_flip(u.address[10:0], u.bit_a, -1);
    end
    S2_KIND_RULE: begin
      bit [RULE_WORD_BITS-1:0] word;
      word = dut.u_rt.u_ram.mem[u.address];
      u.word = '0;
      u.word[RULE_WORD_BITS-1:0] = word;
      word[u.bit_a] = ~word[u.bit_a];
      dut.u_rt.u_ram.mem[u.address] = word;
    end
    S2_KIND_COUNTER: begin
      u.word = '0;
      u.word[CNT_WORD_BITS-1:0] = dut.u_hc.u_ram.mem[u.address];
      cnt_word_flip(u.address, u.bit_a, -1);
    end
    S2_KIND_CODE: begin
      u.word = '0;
      u.word[CODE_ENTRY_PARITY:0] = dut.u_re.re_code_table[u.address];
      dut.u_re.re_code_table[u.address][u.bit_a] = ~dut.u_re.re_code_table[u.address][u.bit_a];
    end
    default: begin
      bit [DNB_SHADOW_LANES*64-1:0] word;
      s2_shadow_word(u.address, word);
      u.word = '0;
      u.word[DNB_SHADOW_LANES*64-1:0] = word;
      shadow_upset(u.field, u.address, 64'h1 << u.bit_a);
    end
  endcase
  u.upset_edge = kif.cycle;
  u.corrupt_edge = kif.cycle;
  if (u.kind == S2_KIND_ROW) s2_probe(index, u.rule_id, S2_PROBES);
  if (u.judged) begin
    u.allow_a = s2_allow(u.rule_id);
    if (u.kind == S2_KIND_ROW && u.field == UPSET_RULE_ID) u.allow_b = s2_allow(u.rule_id ^ (1 << u.bit_a));
  end
  s2_upsets[index] = u;
endtask

function automatic void s2_plan(int kind, int address, int field, int bit_a, int bit_b,
                                int rule_id, bit judged, longint apply_edge, string what);
  s2_upset_t u;
  u.kind          = kind;
  u.address       = address;
  u.field         = field;
  u.bit_a         = bit_a;
  u.bit_b         = bit_b;
  u.rule_id       = rule_id;
  u.judged        = judged;
  u.allow_a       = -1;
  u.allow_b       = -1;
  u.apply_edge    = apply_edge;
  u.upset_edge    = -1;
  u.repaired_edge = -1;
  u.corrupt_edge  = -1;
  u.clean_seen    = 1'b0;
  u.what          = what;
  s2_upsets.push_back(u);
endfunction

// Upsets applied at their edges, and each polled once a frame until its
// storage holds its contents again, for at least the given cycles
task automatic s2_run_upsets(longint until_edge);
  int done;
  int order[$];
  int next;
  for (int i = 0; i < s2_upsets.size(); i++) order.push_back(i);
  order.sort() with (s2_upsets[item].apply_edge);
  next = 0;
  done = 0;
  while (done < s2_upsets.size() || kif.cycle < until_edge) begin
    @(posedge clk);
    #1;
    while (next < order.size() && kif.cycle >= s2_upsets[order[next]].apply_edge) begin
      s2_apply(order[next]);
      next++;
    end

    // Rows checked in every cycle while their probes are in flight
    foreach (s2_upsets[i]) begin
      bit restored;
      if (s2_upsets[i].kind != S2_KIND_ROW || s2_upsets[i].upset_edge < 0 ||
          s2_upsets[i].clean_seen || kif.cycle - s2_upsets[i].upset_edge > 64)
        continue;
      s2_restored(s2_upsets[i], restored);
      if (restored) s2_upsets[i].clean_seen = 1'b1;
      else s2_upsets[i].corrupt_edge = kif.cycle;
    end
    if (kif.cycle % DNB_FRAME != 0) continue;
    done = 0;
    foreach (s2_upsets[i]) begin
      bit restored;
      if (s2_upsets[i].repaired_edge >= 0) begin
        done++;
        continue;
      end
      if (s2_upsets[i].upset_edge < 0) continue;
      s2_restored(s2_upsets[i], restored);
      if (restored) s2_upsets[i].clean_seen = 1'b1;
      else if (!s2_upsets[i].clean_seen) s2_upsets[i].corrupt_edge = kif.cycle;
      if (restored) begin
        s2_upsets[i].repaired_edge = kif.cycle;
        if (s2_upsets[i].allow_a >= 0) s2_allow_until[s2_upsets[i].allow_a] = kif.cycle;
        if (s2_upsets[i].allow_b >= 0) s2_allow_until[s2_upsets[i].allow_b] = kif.cycle;
        done++;
      end else if (kif.cycle - s2_upsets[i].upset_edge > 2 * SCRUB_LIMIT_CYCLES) begin
        check(0, $sformatf("%s: not repaired %0d cycles after the upset", s2_upsets[i].what,
                           kif.cycle - s2_upsets[i].upset_edge));
        s2_upsets[i].repaired_edge = 64'h7fff_ffff_ffff_ffff;
        done++;
      end
    end
  end
  s2_allow_close();
endtask

// Scrubber reads of every row: the longest time between two reads of one
// row, and the last read of each
longint s2_last_read[int];
longint s2_longest_gap;
int     s2_longest_gap_row;
bit     s2_gap_armed;

always @(posedge clk) begin
  if (rst_n && s2_gap_armed && dut.u_scrub_race_chk.read_done) begin
    int row;
    row = int'(dut.u_scrub_race_chk.read_row);
    if (s2_last_read.exists(row) && kif.cycle - s2_last_read[row] > s2_longest_gap) begin
      s2_longest_gap = kif.cycle - s2_last_read[row];
      s2_longest_gap_row = row;
    end
    s2_last_read[row] = kif.cycle;
  end
end

// Rule commands back to back: a DELETE of a random rule of the churn set
// and an INSERT of a new one, up to eight commands outstanding
bit          s2_churn_stop;
bit          s2_churn_running;
int          s2_churn_live[$];

task automatic s2_churn(dnb_stimulus stim);
  int cmd;
  s2_churn_running = 1'b1;
  while (!s2_churn_stop) begin
    dnb_rule_t r;
    if (s2_churn_live.size() > 0) begin
      int index;
      index = stim.pick(s2_churn_live.size());
      ring.post(rule_record(DNB_CMD_DELETE, rules_known[s2_churn_live[index]]), cmd);
      s2_churn_live.delete(index);
    end
    r = rules_single_range(stim, take_rule_id());
    r.proto_value = 8'd6;
    r.proto_mask = 8'h00;
    ring.post(rule_record(DNB_CMD_INSERT, r), cmd);
    rules_known[int'(r.rule_id)] = r;
    s2_churn_live.push_back(int'(r.rule_id));
    while (ring.outstanding() > 8) ring.collect(ring.completed + 1);
  end
  ring.collect_all();
  s2_churn_running = 1'b0;
endtask

task automatic test_scrub_load();
  dnb_stimulus stim;
  int window;
  int load_cycles;
  int target_free;
  int cmd;
  int anchors4[$];
  int anchors_eg[$];
  int rows4[$];
  int rows_eg[$];
  int positions[$];
  int fields[$];
  longint base;
  longint start_cycle;
  longint end_cycle;
  int unsigned keys_before;
  int unsigned inserts_before;
  int unsigned deletes_before;
  int unsigned engine_before;
  int unsigned scrubber_before;
  int unsigned host_before;
  int unsigned keys_end;
  int unsigned inserts_end;
  int unsigned deletes_end;
  int unsigned engine_end;
  int unsigned scrubber_end;
  int unsigned host_end;
  longint longest;
  int longest_index;
  int unsigned frames;
  int never_read;
  int refused;
  int probes_judged;
  int probes_flagged;

  stim = new();
  shuffle_rule_ids();
  window = plusarg_int("WINDOW", 40000);
  load_cycles = plusarg_int("LOAD_CYCLES", SCRUB_LIMIT_CYCLES + 8000);
  s2_start(16'hff55, 32, 32);
  target_free = 4 * DNB_ROWS / 10;

  // Rules that the upsets hit: single entries, IPv4 on protocol 17 and
  // egress on protocols of their own
  for (int n = 0; n < 12; n++) begin
    dnb_rule_t r;
    r = rule_any(DNB_PROF_IPV4, 100 + n, take_rule_id(), 1'b0, 32'h0200_0000 | n);
    r.dst_addr = 128'($urandom);
    r.dst_len = 32;
    r.proto_value = 8'd17;
    r.proto_mask = 8'h00;
    ring.post(rule_record(DNB_CMD_INSERT, r), cmd);
    rules_known[int'(r.rule_id)] = r;
    if (ring.outstanding() >= 4) ring.collect(ring.completed + 1);
    anchors4.push_back(int'(r.rule_id));
  end
  for (int n = 0; n < 40; n++) begin
    dnb_rule_t r;
    r = rule_any(DNB_PROF_EGRESS, 100 + n, take_rule_id(), 1'b0, 32'h0300_0000 | n);
    r.proto_value = 8'(150 + n);
    r.proto_mask = 8'h00;
    ring.post(rule_record(DNB_CMD_INSERT, r), cmd);
    rules_known[int'(r.rule_id)] = r;
    if (ring.outstanding() >= 4) ring.collect(ring.completed + 1);
    anchors_eg.push_back(int'(r.rule_id));
  end
  ring.collect_all();
  $display("scrub_load: %0d rules for the upsets inserted by edge %0d", ring.completed, kif.cycle);

  // The IPv4 profile filled to 90% with single-range rules
  while (dnb_model_free_rows(DNB_PROF_IPV4) - 12 * ring.outstanding() > target_free + 24) begin
    dnb_rule_t r;
    r = rules_single_range(stim, take_rule_id());
    r.proto_value = 8'd6;
    r.proto_mask = 8'h00;
    if (rule_expansion(r) > 12) continue;
    ring.post(rule_record(DNB_CMD_INSERT, r), cmd);
    rules_known[int'(r.rule_id)] = r;
    s2_churn_live.push_back(int'(r.rule_id));
    if (ring.outstanding() >= 4) ring.collect(ring.completed + 1);
  end
  ring.collect_all();
  refused = 0;
  while (dnb_model_free_rows(DNB_PROF_IPV4) > target_free && refused < S2_FILL_REFUSALS) begin
    dnb_rule_t r;
    r = rules_single_range(stim, take_rule_id());
    r.proto_value = 8'd6;
    r.proto_mask = 8'h00;
    if (rule_expansion(r) > dnb_model_free_rows(DNB_PROF_IPV4) - target_free + 4) continue;
    rules_command(DNB_CMD_INSERT, r, cmd);
    if (ring.result[cmd].status == DNB_CS_OK) begin
      s2_churn_live.push_back(int'(r.rule_id));
    end else begin
      rules_known.delete(int'(r.rule_id));
      refused++;
    end
  end
  $display("scrub_load: IPv4 profile filled to %0.1f%% (%0d of %0d rows), target 90%%, %0d inserts refused on the way",
           100.0 * real'(4 * DNB_ROWS - dnb_model_free_rows(DNB_PROF_IPV4)) / real'(4 * DNB_ROWS),
           4 * DNB_ROWS - dnb_model_free_rows(DNB_PROF_IPV4), 4 * DNB_ROWS, refused);
  check(dnb_model_free_rows(DNB_PROF_IPV4) <= target_free,
        $sformatf("IPv4 profile filled to %0d of %0d rows, 90%% (%0d) not reached after %0d refused inserts",
                  4 * DNB_ROWS - dnb_model_free_rows(DNB_PROF_IPV4), 4 * DNB_ROWS,
                  4 * DNB_ROWS - target_free, refused));

  // Rows of the rules that the upsets hit
  s2_scan(8'hff, "before the measurement");
  foreach (anchors4[i]) begin
    void'(s2_rows_of(anchors4[i], positions));
    check(positions.size() == 1, $sformatf("IPv4 rule %0d in %0d rows", anchors4[i], positions.size()));
    rows4.push_back(positions.size() > 0 ? positions[0] : -1);
  end
  foreach (anchors_eg[i]) begin
    void'(s2_rows_of(anchors_eg[i], positions));
    check(positions.size() == 1, $sformatf("egress rule %0d in %0d rows", anchors_eg[i], positions.size()));
    rows_eg.push_back(positions.size() > 0 ? positions[0] : -1);
  end
  $display("scrub_load: %0d rules, %0d IPv4 rows free of %0d on edge %0d",
           rules_known.size(), dnb_model_free_rows(DNB_PROF_IPV4), 4 * DNB_ROWS, kif.cycle);

  // Load: keys in every cycle and commands back to back
  s2_probe_stim = stim;
  s2_probe_keys.delete();
  s2_probe_waiting.delete();
  s2_probes.delete();
  s2_probes_sent.delete();
  s2_probes_lost = 0;
  s2_probe_watching = 1'b1;
  s2_traffic_stop = 1'b0;
  s2_traffic_running = 1'b1;
  fork
    s2_traffic(stim);
  join_none
  s2_churn_stop = 1'b0;
  fork
    s2_churn(stim);
  join_none
  repeat (2000) @(posedge clk);
  keys_before = drv.accepted;
  inserts_before = ring.ok_by_opcode[DNB_CMD_INSERT];
  deletes_before = ring.ok_by_opcode[DNB_CMD_DELETE];
  engine_before = dut.u_scrub_race_chk.slots_engine;
  scrubber_before = dut.u_scrub_race_chk.slots_scrubber;
  host_before = dut.u_scrub_race_chk.slots_host;
  s2_last_read.delete();
  s2_longest_gap = 0;
  s2_longest_gap_row = -1;
  s2_gap_armed = 1'b1;
  start_cycle = kif.cycle;
  base = kif.cycle + 100;

  // Two-bit upsets with good parity in egress rows, found by the pass only
  fields = '{UPSET_VALUE, UPSET_PRIORITY};
  for (int n = 0; n < 16; n++) begin
    int field;
    int bit_a;
    int bit_b;
    int width;
    bit [159:0] mask;
    field = fields[n % 2];
    width = field == UPSET_PRIORITY ? DNB_PRI_W : DNB_KEY_W;
    mask = only_entry(rules_known[anchors_eg[n]]).mask[159:0];
    do begin
      bit_a = stim.pick(width);
      bit_b = stim.pick(width);
    end while (bit_a == bit_b || (field == UPSET_VALUE && !(mask[bit_a] && mask[bit_b])));
    s2_plan(S2_KIND_ROW, rows_eg[n], field, bit_a, bit_b, anchors_eg[n], 1'b1,
            base + stim.pick(window), $sformatf("two-bit %s upset of egress row %0d bits %0d and %0d",
                                                scr_field_name(field), rows_eg[n], bit_a, bit_b));
  end

  // Single-bit upsets of every kind of row bit, in egress rows and in IPv4
  // rows that keys win
  for (int field = UPSET_VALUE; field <= UPSET_STATE; field++) begin
    int bit_index;
    row_image_t image;
    image = scr_image(only_entry(rules_known[anchors_eg[16+field]]));
    bit_index = scr_pick_bit(stim, field, image);
    s2_plan(S2_KIND_ROW, rows_eg[16+field], field, bit_index, -1, anchors_eg[16+field], 1'b1,
            base + stim.pick(window), $sformatf("%s upset of egress row %0d bit %0d",
                                                scr_field_name(field), rows_eg[16+field], bit_index));
    image = scr_image(only_entry(rules_known[anchors4[field]]));
    bit_index = scr_pick_bit(stim, field, image);
    s2_plan(S2_KIND_ROW, rows4[field], field, bit_index, -1, anchors4[field], 1'b1,
            base + stim.pick(window), $sformatf("%s upset of winning IPv4 row %0d bit %0d",
                                                scr_field_name(field), rows4[field], bit_index));
  end

  // Words of the SRAMs and the code tables
  for (int n = 0; n < 4; n++) begin
    dnb_rule_t r;
    r = rules_known[anchors_eg[24+n]];
    s2_plan(S2_KIND_ACTION, int'({r.version, r.rule_id}), 0, stim.pick(DNB_ACT_ECC_W), -1,
            int'(r.rule_id), 1'b0, base + stim.pick(window),
            $sformatf("single-bit upset of action word %0d", {r.version, r.rule_id}));
    s2_plan(S2_KIND_SHADOW, rows_eg[28+n], stim.pick(DNB_SHADOW_LANES), stim.pick(DNB_SHADOW_LANE_W),
            -1, -1, 1'b0, base + stim.pick(window),
            $sformatf("single-bit upset of the shadow word of row %0d", rows_eg[28+n]));
    s2_plan(S2_KIND_RULE, anchors_eg[32+n], 0, stim.pick(RULE_WORD_BITS), -1, -1, 1'b0,
            base + stim.pick(window),
            $sformatf("single-bit upset of the rule table word of rule %0d", anchors_eg[32+n]));
    // Keys count against the words of rules in use, so the counter upsets
    // go to words of rule IDs that no rule takes, which only the scrub reads
    begin
      int unused_id;
      unused_id = take_rule_id();
      s2_plan(S2_KIND_COUNTER, unused_id, 0, stim.pick(CNT_WORD_BITS), -1, -1, 1'b0,
              base + stim.pick(window),
              $sformatf("single-bit upset of the counter word of unused rule ID %0d", unused_id));
    end
    begin
      int index;
      index = 256 + stim.pick(256);
      s2_plan(S2_KIND_CODE, index, 0, stim.pick(CODE_ENTRY_PARITY + 1), -1, -1, 1'b0,
              base + stim.pick(window),
              $sformatf("single-bit upset of idle code table entry %0d", index));
    end
  end

  s2_run_upsets(start_cycle + longint'(load_cycles));
  end_cycle = kif.cycle;
  keys_end = drv.accepted;
  inserts_end = ring.ok_by_opcode[DNB_CMD_INSERT];
  deletes_end = ring.ok_by_opcode[DNB_CMD_DELETE];
  engine_end = dut.u_scrub_race_chk.slots_engine;
  scrubber_end = dut.u_scrub_race_chk.slots_scrubber;
  host_end = dut.u_scrub_race_chk.slots_host;
  s2_gap_armed = 1'b0;
  s2_churn_stop = 1'b1;
  wait (!s2_churn_running);
  s2_traffic_stop = 1'b1;
  wait (!s2_traffic_running);
  drain();
  repeat (2) @(posedge clk);
  s2_probe_watching = 1'b0;
  sb.settle();

  // Figures
  longest = 0;
  longest_index = -1;
  foreach (s2_upsets[i]) begin
    longint took;
    if (s2_upsets[i].repaired_edge == 64'h7fff_ffff_ffff_ffff) continue;
    took = s2_upsets[i].repaired_edge - s2_upsets[i].upset_edge;
    check(took <= SCRUB_LIMIT_CYCLES, $sformatf("%s: repaired after %0d cycles, limit %0d",
                                                s2_upsets[i].what, took, SCRUB_LIMIT_CYCLES));
    if (took > longest) begin
      longest = took;
      longest_index = i;
    end
  end
  never_read = 0;
  for (int row = 0; row < DNB_ENTRIES; row++)
    if (!s2_last_read.exists(row) || end_cycle - s2_last_read[row] > SCRUB_LIMIT_CYCLES)
      never_read++;
  frames = int'((end_cycle - start_cycle) / DNB_FRAME);
  $display("scrub_load: %0d cycles under load, %0.2f M lookups/s, %0d inserts and %0d deletes OK (%0.0f inserts/s), slots: engine %0d%%, scrubber %0d%%, host %0d%%, idle %0d%%",
           end_cycle - start_cycle,
           real'(keys_end - keys_before) * RULES_CLOCK_HZ / real'(end_cycle - start_cycle) / 1.0e6,
           inserts_end - inserts_before, deletes_end - deletes_before,
           real'(inserts_end - inserts_before) * RULES_CLOCK_HZ / real'(end_cycle - start_cycle),
           100 * (engine_end - engine_before) / frames, 100 * (scrubber_end - scrubber_before) / frames,
           100 * (host_end - host_before) / frames,
           100 - 100 * (engine_end - engine_before + scrubber_end - scrubber_before +
                        host_end - host_before) / frames);
  $display("scrub_load: longest time between two scrubber reads of one row %0d cycles (%0.3f ms, row %0d), %0d rows not read in the last %0d cycles",
           s2_longest_gap, real'(s2_longest_gap) / 64000.0, s2_longest_gap_row, never_read,
           SCRUB_LIMIT_CYCLES);
  if (longest_index >= 0)
    $display("scrub_load: %0d upsets, longest upset-to-repair time %0d cycles (%0.3f ms, limit %0d), %s",
             s2_upsets.size(), longest, real'(longest) / 64000.0, SCRUB_LIMIT_CYCLES,
             s2_upsets[longest_index].what);
  s2_probe_check(probes_judged, probes_flagged);
  $display("scrub_load: %0d flagged results of corrupt rows taken, %0d probe keys sent, %0d met their row corrupt, %0d of them flagged",
           s2_taken, s2_probes.size(), probes_judged, probes_flagged);
  check(keys_end > keys_before && inserts_end > inserts_before && deletes_end > deletes_before,
        "keys, inserts and deletes completed under load");
  check(end_cycle - start_cycle > SCRUB_LIMIT_CYCLES, "load held for longer than the limit");
  check(s2_longest_gap > 0 && s2_longest_gap <= SCRUB_LIMIT_CYCLES,
        "every row read again by the scrubber within the limit");
  check(never_read == 0, "every row read by the scrubber within the limit before the end");
  check(s2_taken > 0, "corrupt winning rows returned flagged results");
  rules_report("scrub_load");
endtask

// =============================================================================
// reencode_code_copy, reencode_code_uncorrectable
// =============================================================================
// Code table entries read back by the re-encode checks. An entry of the
// active bank with a parity error is taken from its backing copy, so a rule
// whose range is unchanged needs no listing. With the copy bad as well the
// command is refused with UNCORRECTABLE and nothing changes.
localparam int S2_CODE_TABLE = 1;
localparam int S2_CODE_SLOT  = 2;

function automatic int s2_code_index(int bank, int table_index, int slot);
  return bank * 256 + table_index * 64 + slot;
endfunction

// The compare of the backing copy reads the table entry once a pass. The
// upset follows that read, so that the compare comes back to the entry only
// a pass later.
task automatic s2_after_compare(int index);
  longint start;
  start = kif.cycle;
  do @(posedge clk);
  while (!(dut.u_re.u_backing.re_bk_rd_req === 1'b1 && dut.u_re.u_backing.re_bk_rd_gnt === 1'b1 &&
           int'(dut.u_re.u_backing.re_bk_rd_index) == index) && kif.cycle - start < 3 * CODE_PASS_CYCLES);
  check(kif.cycle - start < 3 * CODE_PASS_CYCLES, $sformatf("compare read of code table entry %0d", index));
  repeat (2) @(posedge clk);
  #1;
endtask

// Code table records drained: exactly one, of the given kind and entry
// INFO is compared under a mask, because whether a table entry with a parity
// error also counts as differing from its copy is left open.
task automatic s2_code_records(int index, bit [1:0] kind, bit [15:0] info, bit [15:0] info_mask,
                               string what);
  errq_record_t records[$];
  int found;
  errq_drain(records, what);
  found = 0;
  foreach (records[i]) begin
    if (records[i].source == DNB_ES_CODE_TABLE && records[i].kind == kind &&
        int'(records[i].location) == index && (records[i].info & info_mask) == info)
      found++;
    else
      check(0, $sformatf("%s: record source %0d kind %0d location 0x%04h info 0x%04h", what,
                         records[i].source, records[i].kind, records[i].location, records[i].info));
  end
  check(found == 1, $sformatf("%s: %0d records of code table entry %0d, expected one", what, found,
                              index));
endtask

// Rules and tables shared by both tests: a rule coded on source layer 1
// slot 2, whose range no new table changes, and a rule coded on destination
// layer 1 slot 1, which each new table narrows
dnb_rule_t s2_coded;
dnb_rule_t s2_listed;

task automatic s2_code_setup(dnb_stimulus stim);
  int cmd;
  shuffle_rule_ids();
  rve_setup(stim, 16'h0005);
  s2_coded = rve_rule(DNB_PROF_IPV4, 5, take_rule_id(), 6);
  rve_code_rule_field(s2_coded, rve_active, S2_CODE_TABLE, S2_CODE_SLOT);
  s2_listed = rve_rule(DNB_PROF_IPV4, 6, take_rule_id(), 17);
  rve_code_rule_field(s2_listed, rve_active, 3, 1);
  rules_command(DNB_CMD_INSERT, s2_coded, cmd);
  rules_expect(cmd, DNB_CS_OK, DNB_CR_NONE, "coded rule left out of the lists");
  rules_command(DNB_CMD_INSERT, s2_listed, cmd);
  rules_expect(cmd, DNB_CS_OK, DNB_CR_NONE, "coded rule in the lists");
  repeat (200) @(posedge clk);
  rules_traffic_stop();
endtask

task automatic test_reencode_code_copy();
  dnb_stimulus stim;
  dnb_rule_t coded;
  dnb_rule_t listed;
  dnb_rule_t listed_new;
  dnb_rule_t both[$];
  rve_tables_t t;
  rve_entry_t list[$];
  dnb_record_t rec;
  dnb_cpl_t c;
  bit [39:0] addr;
  bit phase;
  bit phase_before;
  bit flipped;
  int index;
  int cmd;
  int copy_a;
  int copy_b;
  int lo;
  int hi;
  bit valid;
  bit parity_err;
  bit [CODE_ENTRY_PARITY:0] saved_entry;
  bit [CODE_COPY_W-1:0] saved_copy;
  longint start;


  stim = new();
  s2_code_setup(stim);
  coded = s2_coded;
  listed = s2_listed;

  // -------------------------------------------------------------------------
  // Active entry with a parity error, backing copy good
  // -------------------------------------------------------------------------
  // Bit 0 of LO turns the entry's range into [1001, 2000]. Taken as read,
  // it would differ from the new table and the command would end in
  // LIST_MISSING.
  t = rve_active;
  t.hi[3][1] = 1023 - 100;
  listed_new = listed;
  rve_code_rule_field(listed_new, t, 3, 1);
  list = '{rve_entry_of(listed_new)};
  rve_phase(phase);
  index = s2_code_index(int'(phase), S2_CODE_TABLE, S2_CODE_SLOT);
  saved_entry = dut.u_re.re_code_table[index];
  s2_after_compare(index);
  dut.u_re.re_code_table[index][0] = ~dut.u_re.re_code_table[index][0];
  $display("reencode_code_copy: active entry %0d upset on edge %0d", index, kif.cycle);
  rve_phase(phase_before);
  rve_write_buffer(t, list, addr);
  rec = rve_record(addr, t, list.size());
  rve_model_agrees(rec, DNB_CS_OK, DNB_CR_NONE, "REENCODE over a bad active entry");
  ring.post(rec, cmd);
  start = kif.cycle;
  while (sb.cpl_aw_at[cmd] < 0 && kif.cycle - start < RVE_TAKE_CYCLES) @(posedge clk);
  check(dut.u_re.re_code_table[index] != saved_entry,
        "the entry was still in error when the completion was written");
  $display("reencode_code_copy: completion written on edge %0d, entry %0s", kif.cycle,
           dut.u_re.re_code_table[index] != saved_entry ? "still in error" : "already repaired");
  rve_take(cmd, phase_before, c, flipped);
  rve_expect(c, DNB_CS_OK, DNB_CR_NONE, "REENCODE over a bad active entry");
  check(flipped, "phase flipped after the REENCODE over a bad active entry");
  $display("reencode_code_copy: coded rule %0d, listed rule %0d, completion status %0d reason %0d",
           coded.rule_id, listed.rule_id, c.status, c.reason);
  if (c.status != DNB_CS_OK || !flipped) return;
  rve_idle = rve_active;
  rve_idle_known = 1'b1;
  rve_active = t;

  // The entry, now in the idle bank, is rewritten by the compare in its pass
  repeat (CODE_PASS_CYCLES + 2 * DNB_FRAME) @(posedge clk);
  check(dut.u_re.re_code_table[index] == saved_entry, "bad entry rewritten from its copy");
  rve_expect_banks("after the REENCODE over a bad active entry");
  s2_code_records(index, DNB_EK_CORRECTED, 16'h0001, 16'hfffd, "entry repaired from its copy");
  both = {coded, listed_new};
  rve_known(both);
  rules_traffic_start(stim);
  repeat (2000) @(posedge clk);
  rules_traffic_stop();

  sb.settle();
  rules_report("reencode_code_copy");
endtask

task automatic test_reencode_code_uncorrectable();
  dnb_stimulus stim;
  dnb_rule_t coded;
  dnb_rule_t listed;
  dnb_rule_t listed_new;
  dnb_rule_t both[$];
  rve_tables_t t;
  rve_entry_t list[$];
  dnb_record_t rec;
  dnb_cpl_t c;
  bit [39:0] addr;
  bit phase;
  bit phase_before;
  bit flipped;
  int index;
  int cmd;
  int copy_a;
  int copy_b;
  int lo;
  int hi;
  bit valid;
  bit parity_err;
  bit [CODE_ENTRY_PARITY:0] saved_entry;
  bit [CODE_COPY_W-1:0] saved_copy;
  longint start;


  stim = new();
  s2_code_setup(stim);
  coded = s2_coded;
  listed = s2_listed;

  // -------------------------------------------------------------------------
  // Active entry and backing copy both bad
  // -------------------------------------------------------------------------
  t = rve_active;
  t.hi[3][1] = 1023 - 200;
  listed_new = listed;
  rve_code_rule_field(listed_new, t, 3, 1);
  list = '{rve_entry_of(listed_new)};
  rve_phase(phase);
  index = s2_code_index(int'(phase), S2_CODE_TABLE, S2_CODE_SLOT);
  saved_entry = dut.u_re.re_code_table[index];
  saved_copy = dut.u_re.u_backing.u_ram.mem[index];
  copy_a = stim.pick(CODE_COPY_W);
  do copy_b = stim.pick(CODE_COPY_W); while (copy_b == copy_a);
  dut.u_re.re_code_table[index][CODE_ENTRY_PARITY] = ~dut.u_re.re_code_table[index][CODE_ENTRY_PARITY];
  dut.u_re.u_backing.u_ram.mem[index][copy_a] = ~dut.u_re.u_backing.u_ram.mem[index][copy_a];
  dut.u_re.u_backing.u_ram.mem[index][copy_b] = ~dut.u_re.u_backing.u_ram.mem[index][copy_b];
  dnb_model_code_entry_fault(0, S2_CODE_TABLE % 2, S2_CODE_SLOT, 1);
  $display("reencode_code_uncorrectable: active entry %0d and its copy bits %0d and %0d upset on edge %0d",
           index, copy_a, copy_b, kif.cycle);
  rve_phase(phase_before);
  rve_write_buffer(t, list, addr);
  rec = rve_record(addr, t, list.size());
  rve_model_agrees(rec, DNB_CS_UNCORRECTABLE, DNB_CR_NONE, "REENCODE over an entry bad in both copies");
  ring.post(rec, cmd);
  rve_take(cmd, phase_before, c, flipped);
  rve_expect(c, DNB_CS_UNCORRECTABLE, DNB_CR_NONE, "REENCODE over an entry bad in both copies");
  check(!flipped, "phase unchanged after the refusal");
  $display("reencode_code_uncorrectable: coded rule %0d, listed rule %0d, completion written on edge %0d with status %0d reason %0d",
           coded.rule_id, listed.rule_id, sb.cpl_aw_at[cmd], c.status, c.reason);
  if (c.status != DNB_CS_UNCORRECTABLE || flipped) return;
  check(dut.u_re.re_code_table[index] != saved_entry && dut.u_re.u_backing.u_ram.mem[index] != saved_copy,
        "both copies left as they were by the refused command");
  // Direct code table reads are taken only while the engine is paused
  ring.pause();
  read_code(0, S2_CODE_TABLE % 2, S2_CODE_SLOT, 1'b1, lo, hi, valid, parity_err);
  ring.resume();
  check(parity_err, "active entry still reads with a parity error");

  // The compare leaves both copies and logs the entry as uncorrectable
  repeat (CODE_PASS_CYCLES + 2 * DNB_FRAME) @(posedge clk);
  check(dut.u_re.re_code_table[index] != saved_entry, "an entry bad in both copies is left by the compare");
  s2_code_records(index, DNB_EK_UNCORRECTABLE, 16'h0009, 16'hfffd, "entry bad in both copies");

  // Both copies restored by the testbench, then the same command is accepted
  dut.u_re.re_code_table[index] = saved_entry;
  dut.u_re.u_backing.u_ram.mem[index] = saved_copy;
  dnb_model_code_entry_fault(0, S2_CODE_TABLE % 2, S2_CODE_SLOT, 0);
  rve_idle = t;
  rve_idle_known = 1'b1;
  rve_expect_banks("after the refusal, both copies restored");
  rve_accepted(t, list, "REENCODE once the entry is good", c);
  both = {coded, listed_new};
  rve_known(both);
  rve_expect_rows(8'h03, both, "after the accepted REENCODE");
  rules_traffic_start(stim);
  repeat (2000) @(posedge clk);
  rules_traffic_stop();
  sb.settle();
  rules_report("reencode_code_uncorrectable");
endtask
