// =============================================================================
// dnb_tests_races.svh : scrub write-backs against engine and direct writes
// =============================================================================

// =============================================================================
// Shared steps
// =============================================================================
localparam int RC_SHADOW = 0;
localparam int RC_ACTION = 1;

localparam int RC_PORT_NONE     = 0;
localparam int RC_PORT_ENGINE   = 1;
localparam int RC_PORT_HOST     = 2;
localparam int RC_PORT_SCRUBBER = 3;

// The engine writes a shadow word in the cycle before the grant of its row
// write (phase 7, counted from the grant cycle). A shadow store scrub read in
// phase 5 has its result two cycles later, so that write falls between the
// read and the write-back.
localparam int RC_SHADOW_PHASE = 5;

// Edge count of this file and the last grant cycle of the scheduler
longint rc_edge;
longint rc_grant_edge;

// Store scrub reads, and the target word of each store
longint rc_read_edge[2];
int     rc_read_addr[2];
int     rc_target[2];
longint rc_target_read[2];
bit     rc_target_corrected[2];
longint rc_target_write[2];
int     rc_target_port[2];
longint rc_target_write_back[2];

// Array scrubber shadow reads and its target row
longint rc_sc_read_edge;
int     rc_sc_read_row;
int     rc_sc_target;
longint rc_sc_target_read;
bit     rc_sc_target_corrected;
bit     rc_sc_target_pending;
longint rc_sc_target_write_back;
longint rc_sc_engine_write;

// Engine and host operations since the last arm
longint rc_ue_overlap_edge;
longint rc_ue_write_edge;
int     rc_ue_write_row;
longint rc_ue_shadow_edge;
int     rc_ue_shadow_addr;
longint rc_ue_action_edge;
int     rc_ue_action_addr;
longint rc_hu_shadow_edge;
longint rc_post_edge;
longint rc_ue_grants[$];
longint rc_sc_reads[$];
int     rc_sc_read_rows[$];
longint rc_ue_shadow_writes[$];
int     rc_ue_shadow_rows[$];

// Last slot granted to the scrubber while another requester waited
longint rc_turn_edge;

always @(posedge clk) begin
  if (!rst_n) begin
    rc_edge = 0;
    rc_turn_edge = -1;
  end else begin
    rc_edge++;
    if (dut.ms_slot_vec[2]) rc_grant_edge = rc_edge;

    // Shadow store scrub
    if (dut.u_ss.u_scrub.u_sram_scrub_chk.sc_gnt) begin
      int addr;
      addr = int'(dut.u_ss.u_scrub.u_sram_scrub_chk.sc_addr);
      if (!dut.u_ss.u_scrub.u_sram_scrub_chk.sc_we) begin
        rc_read_edge[RC_SHADOW] = rc_edge;
        rc_read_addr[RC_SHADOW] = addr;
        if (addr == rc_target[RC_SHADOW] && rc_target_read[RC_SHADOW] < 0)
          rc_target_read[RC_SHADOW] = rc_edge;
      end else if (addr == rc_target[RC_SHADOW]) begin
        rc_target_write_back[RC_SHADOW] = rc_edge;
      end
    end
    if (dut.u_ss.u_scrub.u_sram_scrub_chk.sc_rvalid && rc_read_addr[RC_SHADOW] == rc_target[RC_SHADOW] &&
        rc_read_edge[RC_SHADOW] == rc_target_read[RC_SHADOW])
      rc_target_corrected[RC_SHADOW] = dut.u_ss.u_scrub.u_sram_scrub_chk.sc_corrected;
    if (dut.ss_ue_ack && dut.ue_ss_we && int'(dut.ue_ss_addr) == rc_target[RC_SHADOW]) begin
      rc_target_write[RC_SHADOW] = rc_edge;
      rc_target_port[RC_SHADOW] = RC_PORT_ENGINE;
    end
    if (dut.ss_hu_ack && dut.hu_ss_we && int'(dut.hu_ss_addr) == rc_target[RC_SHADOW]) begin
      rc_target_write[RC_SHADOW] = rc_edge;
      rc_target_port[RC_SHADOW] = RC_PORT_HOST;
    end
    if (dut.ss_sc_ack && dut.sc_ss_we && int'(dut.sc_ss_addr) == rc_target[RC_SHADOW]) begin
      rc_target_write[RC_SHADOW] = rc_edge;
      rc_target_port[RC_SHADOW] = RC_PORT_SCRUBBER;
    end

    // Action store scrub
    if (dut.u_as.u_scrub.u_sram_scrub_chk.sc_gnt) begin
      int addr;
      addr = int'(dut.u_as.u_scrub.u_sram_scrub_chk.sc_addr);
      if (!dut.u_as.u_scrub.u_sram_scrub_chk.sc_we) begin
        rc_read_edge[RC_ACTION] = rc_edge;
        rc_read_addr[RC_ACTION] = addr;
        if (addr == rc_target[RC_ACTION] && rc_target_read[RC_ACTION] < 0)
          rc_target_read[RC_ACTION] = rc_edge;
      end else if (addr == rc_target[RC_ACTION]) begin
        rc_target_write_back[RC_ACTION] = rc_edge;
      end
    end
    if (dut.u_as.u_scrub.u_sram_scrub_chk.sc_rvalid && rc_read_addr[RC_ACTION] == rc_target[RC_ACTION] &&
        rc_read_edge[RC_ACTION] == rc_target_read[RC_ACTION])
      rc_target_corrected[RC_ACTION] = dut.u_as.u_scrub.u_sram_scrub_chk.sc_corrected;
    if (dut.u_as.u_scrub.u_sram_scrub_chk.sc_wr_seen &&
        int'(dut.u_as.u_scrub.u_sram_scrub_chk.sc_wr_addr) == rc_target[RC_ACTION]) begin
      rc_target_write[RC_ACTION] = rc_edge;
      rc_target_port[RC_ACTION] = dut.ue_as_req && dut.ue_as_we &&
                                  int'(dut.ue_as_addr) == rc_target[RC_ACTION] ? RC_PORT_ENGINE :
                                  dut.u_as.hu_as_req && dut.u_as.hu_as_we ? RC_PORT_HOST : RC_PORT_NONE;
    end

    // Array scrubber
    if (dut.ss_sc_ack && !dut.sc_ss_we) begin
      rc_sc_reads.push_back(rc_edge);
      rc_sc_read_rows.push_back(int'(dut.sc_ss_addr));
      rc_sc_read_edge = rc_edge;
      rc_sc_read_row = int'(dut.sc_ss_addr);
      rc_sc_target_pending = rc_sc_read_row == rc_sc_target && rc_sc_target_read < 0;
      if (rc_sc_target_pending) rc_sc_target_read = rc_edge;
    end
    if (dut.ss_sc_rvalid && rc_sc_target_pending) begin
      rc_sc_target_corrected = dut.ss_sc_corrected;
      rc_sc_target_pending = 1'b0;
    end
    if (dut.ss_sc_ack && dut.sc_ss_we && int'(dut.sc_ss_addr) == rc_sc_target &&
        rc_sc_target_write_back < 0)
      rc_sc_target_write_back = rc_edge;
    if (dut.ss_ue_ack && dut.ue_ss_we && int'(dut.ue_ss_addr) == rc_sc_target &&
        rc_sc_engine_write < 0)
      rc_sc_engine_write = rc_edge;

    // Engine operations, the first of each kind after the arm
    if (dut.ms_ue_gnt && dut.ue_ms_op == DNB_OP_OVERLAP && rc_ue_overlap_edge < 0)
      rc_ue_overlap_edge = rc_edge;
    if (dut.ms_ue_gnt && dut.ue_ms_op == DNB_OP_WRITE && rc_ue_write_edge < 0) begin
      rc_ue_write_edge = rc_edge;
      rc_ue_write_row = int'(dut.ue_ms_row);
    end
    if (dut.ss_ue_ack && dut.ue_ss_we && rc_ue_shadow_edge < 0) begin
      rc_ue_shadow_edge = rc_edge;
      rc_ue_shadow_addr = int'(dut.ue_ss_addr);
    end
    if (dut.u_as.u_scrub.u_sram_scrub_chk.sc_wr_seen && dut.ue_as_req && dut.ue_as_we &&
        rc_ue_action_edge < 0) begin
      rc_ue_action_edge = rc_edge;
      rc_ue_action_addr = int'(dut.ue_as_addr);
    end
    if (dut.ss_hu_ack && rc_hu_shadow_edge < 0) rc_hu_shadow_edge = rc_edge;

    // Every engine slot and shadow write after the arm, and scrubber turns
    if (dut.ms_ue_gnt) rc_ue_grants.push_back(rc_edge);
    if (dut.ss_ue_ack && dut.ue_ss_we) begin
      rc_ue_shadow_writes.push_back(rc_edge);
      rc_ue_shadow_rows.push_back(int'(dut.ue_ss_addr));
    end
    if (dut.ms_sc_gnt && (dut.ue_ms_req || dut.hu_ms_req)) rc_turn_edge = rc_edge;
  end
end

function automatic void rc_arm();
  rc_ue_overlap_edge = -1;
  rc_ue_write_edge   = -1;
  rc_ue_write_row    = -1;
  rc_ue_shadow_edge  = -1;
  rc_ue_shadow_addr  = -1;
  rc_ue_action_edge  = -1;
  rc_ue_action_addr  = -1;
  rc_hu_shadow_edge  = -1;
  rc_ue_grants.delete();
  rc_sc_reads.delete();
  rc_sc_read_rows.delete();
  rc_ue_shadow_writes.delete();
  rc_ue_shadow_rows.delete();
endfunction

function automatic void rc_aim(int store, int word);
  rc_target[store]            = word;
  rc_target_read[store]       = -1;
  rc_target_corrected[store]  = 1'b0;
  rc_target_write[store]      = -1;
  rc_target_port[store]       = RC_PORT_NONE;
  rc_target_write_back[store] = -1;
endfunction

function automatic void rc_aim_scrubber(int row);
  rc_sc_target            = row;
  rc_sc_target_read       = -1;
  rc_sc_target_corrected  = 1'b0;
  rc_sc_target_pending    = 1'b0;
  rc_sc_target_write_back = -1;
  rc_sc_engine_write      = -1;
endfunction

// Phase of an edge in its frame, counted from the scheduler's grant cycle
function automatic int rc_phase(longint at);
  return int'(((at - rc_grant_edge) % DNB_FRAME + DNB_FRAME) % DNB_FRAME);
endfunction

task automatic rc_step();
  @(posedge clk);
  #1;
endtask

task automatic rc_wait_until(longint at);
  while (rc_edge < at) rc_step();
endtask

// Frames until a scrub that reads one word a frame in ascending order
// reaches a word
function automatic int rc_frames_to(int from, int word, int words);
  return ((word - from) % words + words) % words;
endfunction

// One bit of a shadow word or an action word inverted
task automatic rc_upset(dnb_stimulus stim, int store, int word, output string what);
  if (store == RC_SHADOW) begin
    int lane;
    int bit_index;
    lane = stim.pick(DNB_SHADOW_LANES);
    bit_index = stim.pick(DNB_SHADOW_LANE_W);
    shadow_upset(lane, word, 64'h1 << bit_index);
    what = $sformatf("shadow word %0d lane %0d bit %0d", word, lane, bit_index);
  end else begin
    int bit_index;
    bit_index = stim.pick(DNB_ACT_ECC_W);
    scr_action_flip(word[10:0], bit_index, -1);
    what = $sformatf("action word %0d bit %0d", word, bit_index);
  end
endtask

// A single-entry IPv4 rule on a protocol of its own
function automatic dnb_rule_t rc_rule(dnb_stimulus stim, int rule_id, bit [7:0] protocol);
  dnb_rule_t r;
  r = rule_any(DNB_PROF_IPV4, 8 + stim.pick(32), rule_id, 1'b0, 32'h0200_0000 | rule_id);
  r.dst_addr = {96'h0, 32'h0a00_0000 | 32'(stim.pick(1 << 16))};
  r.dst_len = 24;
  r.proto_value = protocol;
  r.proto_mask = 8'h00;
  return r;
endfunction

// The rule's one entry under the version that the model gives it
function automatic dnb_entry_t rc_model_entry(dnb_rule_t r);
  int profile;
  int version;
  int entries;
  void'(dnb_model_rule_state(int'(r.rule_id), profile, version, entries));
  r.version = version[0];
  return only_entry(r);
endfunction

// Shadow word and row of a position against an entry, by direct access
// while the engine is paused
task automatic rc_check_position(int position, dnb_entry_t e, bit [1:0] state, string what);
  bit [159:0] value;
  bit [159:0] mask;
  bit [31:0] meta;
  bit [31:0] status;
  bit [31:0] expected_meta;
  expected_meta = dnb_entry_writer::meta_word(e.prio, e.rule_id, e.version, 1'b0, state);
  entry_command(position, DNB_ECMD_READ_SHADOW, 1'b0, {what, ": READ_SHADOW"});
  read_staging(value, mask, meta);
  apb.read_ok(DNB_REG_ENTRY_STATUS, status);
  check(!status[DNB_ESTAT_ECC_CORRECTED] && !status[DNB_ESTAT_ECC_UNCORRECTABLE],
        $sformatf("%s: shadow word %0d read with ECC status 0x%0h", what, position, status));
  check(shadow_content(value, mask, meta) == shadow_content(e.value[159:0], e.mask[159:0], expected_meta),
        $sformatf("%s: shadow word %0d holds other contents than the entry written", what, position));
  entry_command(position, DNB_ECMD_READ_ROW, 1'b0, {what, ": READ_ROW"});
  read_staging(value, mask, meta);
  apb.read_ok(DNB_REG_ENTRY_STATUS, status);
  writer.staged_known = 1'b0;
  check(!status[DNB_ESTAT_PARITY_ERR] && status[DNB_ESTAT_STATE_CODE+:3] == state_code(state),
        $sformatf("%s: row %0d status 0x%0h", what, position, status));
  check(value == e.value[159:0] && mask == e.mask[159:0] &&
        meta[DNB_META_PRIORITY+:16] == e.prio && meta[DNB_META_RULE_ID+:10] == e.rule_id &&
        meta[DNB_META_VERSION] == e.version && meta[DNB_META_STATE+:2] == state,
        $sformatf("%s: row %0d holds other contents than the entry written", what, position));
endtask

// Entry of a list that a row holds, by direct access while the engine is
// paused, or -1
task automatic rc_entry_index(int position, dnb_entry_t entries[$], output int index);
  bit [159:0] value;
  bit [159:0] mask;
  bit [31:0] meta;
  entry_command(position, DNB_ECMD_READ_ROW, 1'b0, "READ_ROW");
  read_staging(value, mask, meta);
  writer.staged_known = 1'b0;
  index = -1;
  foreach (entries[i])
    if (value == entries[i].value[159:0] && mask == entries[i].mask[159:0] &&
        meta[DNB_META_PRIORITY+:16] == entries[i].prio && meta[DNB_META_RULE_ID+:10] == entries[i].rule_id &&
        meta[DNB_META_VERSION] == entries[i].version)
      index = i;
endtask

// INSERT posted in a cycle of the given phase, its completion awaited
task automatic rc_post_at(dnb_rule_t r, longint at, output int cmd);
  rc_wait_until(at);
  rc_arm();
  rc_post_edge = rc_edge;
  rules_known[int'(r.rule_id)] = r;
  ring.post(rule_record(DNB_CMD_INSERT, r), cmd);
endtask

task automatic rc_complete(int cmd, string what);
  ring.collect(cmd + 1);
  rules_expect(cmd, DNB_CS_OK, DNB_CR_NONE, what);
endtask

task automatic rc_delete(dnb_rule_t r, string what);
  int cmd;
  rules_command(DNB_CMD_DELETE, r, cmd);
  rules_expect(cmd, DNB_CS_OK, DNB_CR_NONE, what);
  rules_known.delete(int'(r.rule_id));
endtask

// First edge after from with the given phase
function automatic longint rc_next_phase(longint from, int phase);
  longint at;
  at = from;
  while (rc_phase(at) != phase) at++;
  return at;
endfunction

// Rules of the background, each on a protocol of its own
task automatic rc_background(dnb_stimulus stim, int count, int avoid);
  int cmd;
  for (int n = 0; n < count; n++) begin
    dnb_rule_t r;
    int id;
    do id = take_rule_id(); while (id == avoid);
    r = rc_rule(stim, id, 8'(70 + n));
    rules_command(DNB_CMD_INSERT, r, cmd);
    rules_expect(cmd, DNB_CS_OK, DNB_CR_NONE, $sformatf("INSERT of rule %0d", id));
  end
endtask

task automatic rc_start(dnb_stimulus stim, int avoid);
  rules_setup(16'h0005);
  rules_traffic_start(stim);
  rc_arm();
  rc_aim(RC_SHADOW, -1);
  rc_aim(RC_ACTION, -1);
  rc_aim_scrubber(-1);
  rc_background(stim, 4, avoid);
endtask

task automatic rc_finish(string name);
  rules_traffic_stop();
  sb.settle();
  check(sb.held_count() == 0, "every result of the commands checked");
  rules_report(name);
endtask

// =============================================================================
// scrub_shadow_race
// =============================================================================
// The array scrubber reads the shadow word of the next row of its pass in
// the cycle before the slot that it requests for the row, and a correction
// is written back a few cycles after that slot. While the engine holds every
// slot, the scrubber waits with the word read. The first placement of an
// INSERT waits for its scale with the slots left idle, so only a later entry
// of a rule is written inside such a wait. The rule therefore has two
// entries, and the scrubber is steered to read the word of the second one
// just before the run of engine slots that ends with its row write. A
// single-bit upset planted in the word gives the scrubber a write-back to
// make, which must be dropped.

// Scrubber read pitch, the least of a few gaps between its reads
task automatic rc_scrubber_pitch(output int pitch);
  longint last;
  pitch = 0;
  last = -1;
  for (int n = 0; n < 9; n++) begin
    do rc_step(); while (rc_sc_read_edge != rc_edge);
    if (last >= 0 && (pitch == 0 || rc_edge - last < pitch)) pitch = int'(rc_edge - last);
    last = rc_edge;
  end
endtask

// A scrubber turn is a slot granted to the scrubber while another requester
// waits. A long INSERT holds the slots long enough to show one.
task automatic rc_find_turn(dnb_stimulus stim, int rule_id);
  dnb_rule_t r;
  int cmd;
  r = rc_rule(stim, rule_id, 8'd18);
  r.dst_lo = 16'd1;
  r.dst_hi = 16'hfffe;
  rc_turn_edge = -1;
  rules_command(DNB_CMD_INSERT, r, cmd);
  rules_expect(cmd, DNB_CS_OK, DNB_CR_NONE, "INSERT of the 30-entry rule");
  rc_delete(r, "DELETE of the 30-entry rule");
  check(rc_turn_edge > 0, "a scrubber turn seen while the engine held the slots");
endtask

function automatic bit rc_is_turn(longint slot);
  return rc_turn_edge > 0 && (slot - rc_turn_edge) % (DNB_SCRUB_PERIOD * DNB_FRAME) == 0;
endfunction

// Plan of a race from the engine slots and shadow writes of one INSERT: the
// row of its last shadow write, the edge after the post at which the
// scrubber must read that word, the engine slots that come earlier and
// shift the scrubber by one read each, and the engine slots up to the write
int     rc_plan_row;
longint rc_plan_read_lead;
int     rc_plan_steals;
longint rc_plan_grants[$];

function automatic bit rc_plan(output string why);
  longint write_slot;
  longint run_start;
  bit found;
  int last;
  last = rc_ue_shadow_writes.size() - 1;
  if (last < 1) begin
    why = $sformatf("%0d engine shadow writes, two are needed", last + 1);
    return 1'b0;
  end
  write_slot = -1;
  foreach (rc_ue_grants[i])
    if (write_slot < 0 && rc_ue_grants[i] > rc_ue_shadow_writes[last]) write_slot = rc_ue_grants[i];
  if (write_slot < 0) begin
    why = "no engine slot after the last shadow write";
    return 1'b0;
  end

  // Engine slots in unbroken frames up to the row write
  run_start = write_slot;
  do begin
    found = 1'b0;
    foreach (rc_ue_grants[i]) if (rc_ue_grants[i] == run_start - DNB_FRAME) found = 1'b1;
    if (found) run_start -= DNB_FRAME;
  end while (found);
  if (run_start == write_slot) begin
    why = "no engine slot in the frame before the last row write";
    return 1'b0;
  end

  rc_plan_row = rc_ue_shadow_rows[last];
  rc_plan_read_lead = run_start - 1 - rc_post_edge;
  rc_plan_steals = 0;
  rc_plan_grants.delete();
  foreach (rc_ue_grants[i]) begin
    if (rc_ue_grants[i] < run_start) rc_plan_steals++;
    if (rc_ue_grants[i] <= write_slot) rc_plan_grants.push_back(rc_ue_grants[i] - rc_post_edge);
  end
  why = "";
  return 1'b1;
endfunction

function automatic string rc_list(longint items[$]);
  string text;
  text = "";
  foreach (items[i]) begin
    if (i > 0) text = {text, " "};
    text = {text, $sformatf("%0d", items[i])};
  end
  return text;
endfunction

function automatic string rc_rows(int items[$]);
  string text;
  text = "";
  foreach (items[i]) begin
    if (i > 0) text = {text, " "};
    text = {text, $sformatf("%0d", items[i])};
  end
  return text;
endfunction

task automatic test_scrub_shadow_race();
  dnb_stimulus stim;
  dnb_rule_t r;
  dnb_entry_t entries[$];
  int attempts;
  int cmd;
  int pitch;
  int post_phase;
  longint post_edge;
  longint read_edge;
  longint read_shift;
  int races_before;
  bit planned;
  bit seen;
  string why;
  string what;

  stim = new();
  shuffle_rule_ids();
  attempts = plusarg_int("ATTEMPTS", 12);
  r = rc_rule(stim, take_rule_id(), 8'd17);
  r.dst_lo = 16'd2;
  r.dst_hi = 16'd5;
  rc_start(stim, int'(r.rule_id));

  // Scrubber pitch and turn
  rc_scrubber_pitch(pitch);
  rc_find_turn(stim, take_rule_id());
  $display("scrub_shadow_race: scrubber reads %0d cycles apart, turn at %0d", pitch, rc_turn_edge);
  check(pitch > 0, "scrubber read pitch measured");

  // Calibration INSERT
  post_edge = rc_next_phase(rc_edge + 16, 0);
  post_phase = rc_phase(post_edge);
  rc_post_at(r, post_edge, cmd);
  rc_complete(cmd, "calibration INSERT");
  planned = rc_plan(why);
  check(planned, {"calibration INSERT: ", why});
  $display("scrub_shadow_race: calibration INSERT of rule %0d posted at %0d, engine slots at %s, shadow writes at %s to rows %s, scrubber read of word %0d aimed %0d cycles after the post, %0d engine slots before it",
           r.rule_id, rc_post_edge, rc_list(rc_ue_grants), rc_list(rc_ue_shadow_writes),
           rc_rows(rc_ue_shadow_rows), rc_plan_row,
           rc_plan_read_lead, rc_plan_steals);
  rc_delete(r, "calibration DELETE");

  seen = 1'b0;
  read_shift = 0;
  for (int attempt = 0; attempt < attempts && planned && !seen; attempt++) begin
    int waited;
    int frames;
    int store_frames;
    bit clear;
    races_before = dut.u_scrub_race_chk.races_shadow_corrected;

    // A pass of the scrubber over the row with room for the post, no
    // scrubber turn on an engine slot and the shadow store scrub clear
    waited = 0;
    forever begin
      rc_step();
      if (rc_sc_read_edge != rc_edge) continue;
      frames = rc_frames_to(rc_sc_read_row, rc_plan_row, DNB_ENTRIES);
      store_frames = rc_frames_to(rc_read_addr[RC_SHADOW], rc_plan_row, DNB_ENTRIES);
      read_edge = rc_sc_read_edge + longint'(frames + rc_plan_steals) * pitch + read_shift;
      post_edge = rc_next_phase(read_edge - rc_plan_read_lead - DNB_FRAME / 2, post_phase);
      clear = post_edge > rc_edge + 4 * DNB_FRAME &&
              (store_frames < frames - 4 || store_frames > frames + rc_plan_steals + 4);
      foreach (rc_plan_grants[i]) if (rc_is_turn(post_edge + rc_plan_grants[i])) clear = 1'b0;
      if (clear) break;
      if (++waited > 4 * DNB_ENTRIES) break;
    end
    check(waited <= 4 * DNB_ENTRIES, "a scrubber pass over the row clear of turns and of the shadow store scrub");
    if (waited > 4 * DNB_ENTRIES) break;

    // Upset a frame ahead of the post
    rc_wait_until(post_edge - DNB_FRAME);
    rc_aim_scrubber(rc_plan_row);
    rc_upset(stim, RC_SHADOW, rc_plan_row, what);
    rc_post_at(r, post_edge, cmd);
    rc_complete(cmd, $sformatf("INSERT of attempt %0d", attempt));
    repeat (4 * DNB_FRAME) rc_step();

    seen = dut.u_scrub_race_chk.races_shadow_corrected > races_before;
    $display("scrub_shadow_race: attempt %0d, %s, scrubber read at %0d for %0d (corrected %0b), post at %0d, engine slots at %s, shadow writes at %s to rows %s, word written at %0d, scrubber write-back at %0d, race %0s",
             attempt, what, rc_sc_target_read, read_edge, rc_sc_target_corrected, post_edge,
             rc_list(rc_ue_grants), rc_list(rc_ue_shadow_writes), rc_rows(rc_ue_shadow_rows),
             rc_sc_engine_write, rc_sc_target_write_back,
             seen ? "seen" : "missed");
    if (seen) break;

    // Missed: the aim moves by one pitch for each row that the scrubber
    // was short of the target row at the planned read, and the plan is
    // taken again from this INSERT. The target row's own read is no
    // measure, because a scrubber that waits through the engine's run
    // reaches it later by the length of the run.
    begin
      int behind;
      behind = 0;
      foreach (rc_sc_reads[i])
        if (rc_sc_reads[i] <= read_edge + 1)
          behind = (rc_plan_row - rc_sc_read_rows[i] + DNB_ENTRIES + DNB_ENTRIES / 2) % DNB_ENTRIES -
                   DNB_ENTRIES / 2;
      read_shift += longint'(behind) * pitch;
    end
    if (!rc_plan(why)) $display("scrub_shadow_race: attempt %0d kept the plan before it, %s", attempt, why);
    if (attempt < attempts - 1) rc_delete(r, "DELETE after a missed attempt");
  end
  check(seen, $sformatf("no engine shadow write landed between the scrubber's read of word %0d and its write-back in %0d attempts",
                        rc_plan_row, attempts));
  if (seen) begin
    int version;
    int profile;
    int count;
    int held[$];
    check(dut.u_scrub_race_chk.race_shadow_addr == rc_plan_row,
          $sformatf("race counted on word %0d, expected %0d", dut.u_scrub_race_chk.race_shadow_addr, rc_plan_row));
    check(rc_sc_target_corrected, "the scrubber's read of the word found the upset");
    check(rc_sc_engine_write > rc_sc_target_read, "engine write after the scrubber's read");
    check(rc_sc_target_write_back < 0, "no scrubber write-back of the word after the read");

    // Both entries of the rule, as the testbench builds them under the
    // model's version, in the rows and shadow words that the engine wrote
    void'(dnb_model_rule_state(int'(r.rule_id), profile, version, count));
    r.version = version[0];
    rule_entries(r, entries);
    check(count == entries.size() && rc_ue_shadow_rows.size() == entries.size(),
          $sformatf("rule %0d holds %0d entries in the model and %0d were written, expected %0d",
                    r.rule_id, count, rc_ue_shadow_rows.size(), entries.size()));
    ring.pause();
    foreach (rc_ue_shadow_rows[i]) begin
      int index;
      rc_entry_index(rc_ue_shadow_rows[i], entries, index);
      check(index >= 0, $sformatf("row %0d holds no entry of rule %0d", rc_ue_shadow_rows[i], r.rule_id));
      foreach (held[j]) check(held[j] != index, $sformatf("entry %0d of rule %0d held twice", index, r.rule_id));
      held.push_back(index);
      if (index >= 0) rc_check_position(rc_ue_shadow_rows[i], entries[index], DNB_SW_VALID, "after the race");
    end
    writer.staged_known = 1'b0;
    ring.resume();
  end

  // Keys of the rule against the model, then the pass over the row again
  repeat (2 * DNB_ENTRIES * DNB_FRAME) @(posedge clk);
  rc_finish("scrub_shadow_race");
  $display("scrub_shadow_race: %0d races of an engine shadow write before the scrubber's write-back, %0d with the write-back already requested",
           dut.u_scrub_race_chk.races_shadow_corrected, dut.u_scrub_race_chk.races_shadow);
endtask

// =============================================================================
// Store scrub steps
// =============================================================================
// Cycles from the start of a READ_SHADOW command to its shadow read, which
// is not tied to the slot
int rc_read_latency;

task automatic rc_read_shadow_at(longint at, int row);
  rc_wait_until(at);
  rc_arm();
  apb.write_ok(DNB_REG_ENTRY_CMD, entry_cmd_word(row, DNB_ECMD_READ_SHADOW));
  writer.staged_known = 1'b0;
endtask

task automatic rc_fresh_read(int store);
  do rc_step(); while (rc_read_edge[store] != rc_edge);
endtask

// The shadow store scrub moved to a phase of the frame by host reads that
// take the cycle of its next read, each of which delays it by one cycle.
// The engine must be paused.
task automatic rc_steer(int phase, string what);
  longint start;
  start = rc_edge + 1;
  rc_read_shadow_at(start, DNB_ENTRIES - 1);
  rc_read_latency = int'(rc_hu_shadow_edge - start);
  for (int n = 0; n < 24; n++) begin
    longint next;
    rc_fresh_read(RC_SHADOW);
    if (rc_phase(rc_read_edge[RC_SHADOW]) == phase) return;
    next = rc_read_edge[RC_SHADOW] + DNB_FRAME;
    while (next - rc_read_latency <= rc_edge + 1) next += DNB_FRAME;
    rc_read_shadow_at(next - rc_read_latency, DNB_ENTRIES - 1);
    if (rc_hu_shadow_edge > 0 && rc_hu_shadow_edge != next)
      rc_read_latency += int'(rc_hu_shadow_edge - next);
    repeat (2 * DNB_FRAME) rc_step();
  end
  check(0, $sformatf("%s: shadow store scrub not moved to phase %0d of the frame (at %0d, host read latency %0d)",
                     what, phase, rc_phase(rc_read_edge[RC_SHADOW]), rc_read_latency));
endtask

// Frames to a word of the store scrub, from a fresh read, with the array
// scrubber, whose pass would correct a shadow upset too, clear of it
function automatic bit rc_clear_of_scrubber(int word, int frames);
  int scrubber_frames;
  scrubber_frames = rc_frames_to(rc_sc_read_row, word, DNB_ENTRIES);
  return scrubber_frames < frames - 4 || scrubber_frames > frames + 2;
endfunction

// Race seen by the store's checker, with the write by the expected port
// after the scrub read that found the upset and no write-back since
function automatic bit rc_race_seen(int store, int races_before, int port, string what);
  int races;
  int addr;
  races = store == RC_SHADOW ? dut.u_ss.u_scrub.u_sram_scrub_chk.races :
                               dut.u_as.u_scrub.u_sram_scrub_chk.races;
  addr = store == RC_SHADOW ? dut.u_ss.u_scrub.u_sram_scrub_chk.race_addr :
                              dut.u_as.u_scrub.u_sram_scrub_chk.race_addr;
  $display("%s: scrub read of word %0d at %0d (corrected %0b), write by port %0d at %0d, write-back at %0d, %0d races counted before, %0d now",
           what, rc_target[store], rc_target_read[store], rc_target_corrected[store],
           rc_target_port[store], rc_target_write[store], rc_target_write_back[store], races_before,
           races);
  if (races <= races_before) return 1'b0;
  check(addr == rc_target[store], $sformatf("%s: race counted on word %0d", what, addr));
  check(rc_target_read[store] >= 0 && rc_target_corrected[store],
        $sformatf("%s: the scrub read found the upset", what));
  check(rc_target_port[store] == port && rc_target_write[store] > rc_target_read[store],
        $sformatf("%s: the expected port wrote the word after the scrub read", what));
  check(rc_target_write_back[store] < 0, $sformatf("%s: no write-back after the write", what));
  return 1'b1;
endfunction

// =============================================================================
// shadow_store_race
// =============================================================================
// A direct WRITE, whose shadow write follows the APB access by a fixed
// latency, is started so that its shadow write comes one cycle after the
// scrub read of the word. The scrub is then moved to phase 5, and an INSERT
// is posted so that the engine's shadow write of its row comes two cycles
// after the scrub read. A single-bit upset in the word gives the scrub a
// write-back to make, which must be dropped both times.
task automatic test_shadow_store_race();
  dnb_stimulus stim;
  dnb_rule_t r;
  int attempts;
  int cmd;
  int row;
  longint lead;
  int races_before;
  bit seen;
  string what;

  stim = new();
  shuffle_rule_ids();
  attempts = plusarg_int("ATTEMPTS", 12);
  r = rc_rule(stim, take_rule_id(), 8'd19);
  rc_start(stim, int'(r.rule_id));

  // Direct WRITE of a FREE row of an unbound bank
  ring.pause();
  rc_steer(RC_SHADOW_PHASE, "direct WRITE");
  begin
    bit [159:0] value;
    bit [159:0] mask;
    bit [31:0] meta;
    int write_latency;
    int word;
    longint start;
    value = {$urandom, $urandom, $urandom, $urandom, $urandom};
    mask = {$urandom, $urandom, $urandom, $urandom, $urandom};
    meta = dnb_entry_writer::meta_word(16'($urandom), 10'($urandom), 1'($urandom), 1'b0, DNB_SW_FREE);
    writer.stage(value, mask, meta);

    // Latency of the WRITE from a start at phase 0 to its shadow write
    start = rc_next_phase(rc_edge + 2, 0);
    rc_wait_until(start);
    rc_arm();
    apb.write_ok(DNB_REG_ENTRY_CMD, entry_cmd_word(2 * DNB_ROWS, DNB_ECMD_WRITE));
    write_latency = int'(rc_hu_shadow_edge - start);

    seen = 1'b0;
    for (int attempt = 0; attempt < attempts && !seen; attempt++) begin
      longint read_edge;
      int frames;
      races_before = dut.u_ss.u_scrub.u_sram_scrub_chk.races;
      do begin
        rc_fresh_read(RC_SHADOW);
        frames = (write_latency + 4 * DNB_FRAME) / DNB_FRAME + stim.pick(4);
        word = (rc_read_addr[RC_SHADOW] + frames) % DNB_ENTRIES;
      end while (word < 2 * DNB_ROWS || !rc_clear_of_scrubber(word, frames));
      read_edge = rc_read_edge[RC_SHADOW] + longint'(frames) * DNB_FRAME;
      rc_aim(RC_SHADOW, word);
      rc_upset(stim, RC_SHADOW, word, what);
      rc_wait_until(read_edge + 1 - write_latency);
      rc_arm();
      apb.write_ok(DNB_REG_ENTRY_CMD, entry_cmd_word(word, DNB_ECMD_WRITE));
      repeat (4 * DNB_FRAME) rc_step();
      seen = rc_race_seen(RC_SHADOW, races_before, RC_PORT_HOST,
                          $sformatf("shadow_store_race: direct WRITE attempt %0d, %s", attempt, what));
      if (!seen && rc_target_write[RC_SHADOW] > 0 && rc_target_read[RC_SHADOW] > 0)
        write_latency -= int'(rc_target_write[RC_SHADOW] - rc_target_read[RC_SHADOW] - 1);
    end
    check(seen, $sformatf("no direct shadow write landed between the shadow store scrub's read and its write-back in %0d attempts",
                          attempts));

    // The word and the row hold what the host wrote
    if (seen) begin
      dnb_entry_t e;
      e.value = {160'h0, value};
      e.mask = {160'h0, mask};
      e.prio = meta[DNB_META_PRIORITY+:16];
      e.rule_id = meta[DNB_META_RULE_ID+:10];
      e.version = meta[DNB_META_VERSION];
      rc_check_position(word, e, DNB_SW_FREE, "direct WRITE race");
    end
  end
  ring.resume();

  // Engine: the row of an INSERT, whose shadow write is made in the cycle
  // before the grant of the row write
  begin
    longint post_edge;
    post_edge = rc_next_phase(rc_edge + 16, 0);
    rc_post_at(r, post_edge, cmd);
    rc_complete(cmd, "calibration INSERT");
    check(rc_ue_shadow_edge > 0, "calibration INSERT wrote a shadow word");
    row = rc_ue_shadow_addr;
    lead = rc_ue_shadow_edge - post_edge;
    $display("shadow_store_race: calibration INSERT of rule %0d wrote shadow word %0d, %0d cycles after the post",
             r.rule_id, row, lead);
    rc_delete(r, "calibration DELETE");
  end

  seen = 1'b0;
  for (int attempt = 0; attempt < attempts && !seen; attempt++) begin
    longint read_edge;
    int frames;
    int waited;
    races_before = dut.u_ss.u_scrub.u_sram_scrub_chk.races;
    if (rc_phase(rc_read_edge[RC_SHADOW]) != RC_SHADOW_PHASE) begin
      ring.pause();
      rc_steer(RC_SHADOW_PHASE, "INSERT");
      ring.resume();
    end
    waited = 0;
    forever begin
      rc_fresh_read(RC_SHADOW);
      frames = rc_frames_to(rc_read_addr[RC_SHADOW], row, DNB_ENTRIES);
      if (frames * DNB_FRAME >= lead + 4 * DNB_FRAME && rc_clear_of_scrubber(row, frames)) break;
      if (++waited > 4 * DNB_ENTRIES) break;
    end
    check(waited <= 4 * DNB_ENTRIES, "a shadow store scrub pass over the row clear of the scrubber");
    read_edge = rc_read_edge[RC_SHADOW] + longint'(frames) * DNB_FRAME;
    rc_wait_until(read_edge - lead + 2 < read_edge - 3 * DNB_FRAME ?
                  read_edge - lead + 2 : read_edge - 3 * DNB_FRAME);
    rc_aim(RC_SHADOW, row);
    rc_upset(stim, RC_SHADOW, row, what);
    rc_post_at(r, read_edge - lead + 2, cmd);
    rc_complete(cmd, $sformatf("INSERT of attempt %0d", attempt));
    repeat (4 * DNB_FRAME) rc_step();
    seen = rc_race_seen(RC_SHADOW, races_before, RC_PORT_ENGINE,
                        $sformatf("shadow_store_race: INSERT attempt %0d, %s", attempt, what));
    if (seen) break;
    if (rc_ue_shadow_edge > 0 && rc_ue_shadow_edge - (read_edge - lead + 2) < lead)
      lead = rc_ue_shadow_edge - (read_edge - lead + 2);
    if (rc_ue_shadow_addr >= 0) row = rc_ue_shadow_addr;
    if (attempt < attempts - 1) rc_delete(r, "DELETE after a missed attempt");
  end
  check(seen, $sformatf("no engine shadow write landed between the shadow store scrub's read and its write-back in %0d attempts",
                        attempts));
  if (seen) begin
    ring.pause();
    rc_check_position(row, rc_model_entry(r), DNB_SW_VALID, "INSERT race");
    ring.resume();
  end

  repeat (DNB_ENTRIES * DNB_FRAME) @(posedge clk);
  rc_finish("shadow_store_race");
  $display("shadow_store_race: %0d races of a write before the shadow store scrub's write-back",
           dut.u_ss.u_scrub.u_sram_scrub_chk.races);
endtask

// =============================================================================
// action_store_race
// =============================================================================
// The action store grants its port once a frame, in the maintenance bubble,
// the host and the engine ahead of the scrub. A write granted in the bubble
// after the scrub read of the word takes the bubble that the write-back
// would have taken. A single-bit upset in the word gives the scrub a
// write-back to make, which must be dropped.
localparam int RC_ACTION_WORDS = 2048;

task automatic rc_read_action(int address, output bit [31:0] data, output bit [31:0] status);
  apb.write_ok(DNB_REG_ACTION_CMD, {21'h0, 11'(address)});
  apb.read_ok(DNB_REG_ACTION_STATUS, status);
  apb.read_ok(DNB_REG_ACTION_DATA, data);
endtask

task automatic test_action_store_race();
  dnb_stimulus stim;
  dnb_rule_t r;
  int attempts;
  int cmd;
  int word;
  longint lead;
  int races_before;
  bit seen;
  string what;
  bit [31:0] data;
  bit [31:0] status;

  stim = new();
  shuffle_rule_ids();
  attempts = plusarg_int("ATTEMPTS", 12);
  r = rc_rule(stim, take_rule_id(), 8'd23);
  rc_start(stim, int'(r.rule_id));

  // Direct write, started as soon as the scrub read of the word is seen,
  // so that its request waits for the next bubble
  ring.pause();
  begin
    bit [31:0] value;
    seen = 1'b0;
    value = $urandom;
    for (int attempt = 0; attempt < attempts && !seen; attempt++) begin
      races_before = dut.u_as.u_scrub.u_sram_scrub_chk.races;
      apb.write_ok(DNB_REG_ACTION_DATA, value);
      do begin
        rc_fresh_read(RC_ACTION);
        word = (rc_read_addr[RC_ACTION] + 4 + stim.pick(4)) % RC_ACTION_WORDS;
      end while (rules_known.exists(word % 1024));
      rc_aim(RC_ACTION, word);
      rc_upset(stim, RC_ACTION, word, what);
      while (rc_target_read[RC_ACTION] < 0 && rc_edge - rc_read_edge[RC_ACTION] < 16 * DNB_FRAME) rc_step();
      rc_arm();
      apb.write_ok(DNB_REG_ACTION_CMD, {15'h0, 1'b1, 5'h0, 11'(word)});
      dnb_model_action_write(word, int'(value));
      repeat (4 * DNB_FRAME) rc_step();
      seen = rc_race_seen(RC_ACTION, races_before, RC_PORT_HOST,
                          $sformatf("action_store_race: direct write attempt %0d, %s", attempt, what));
    end
    check(seen, $sformatf("no direct action write landed between the action store scrub's read and its write-back in %0d attempts",
                          attempts));
    rc_read_action(word, data, status);
    check(data == value && status[1:0] == 2'b00,
          $sformatf("direct write race: action word %0d reads 0x%08h status %0b, expected 0x%08h clean",
                    word, data, status[1:0], value));
  end
  ring.resume();

  // Engine: the action word of an INSERT, at the rule's new version
  begin
    longint post_edge;
    post_edge = rc_next_phase(rc_edge + 16, 0);
    rc_post_at(r, post_edge, cmd);
    rc_complete(cmd, "calibration INSERT");
    check(rc_ue_action_edge > 0, "calibration INSERT wrote an action word");
    word = rc_ue_action_addr;
    lead = rc_ue_action_edge - post_edge;
    $display("action_store_race: calibration INSERT of rule %0d wrote action word %0d, %0d cycles after the post",
             r.rule_id, word, lead);
    rc_delete(r, "calibration DELETE");
  end

  // Each INSERT of the rule takes the other version
  seen = 1'b0;
  for (int attempt = 0; attempt < attempts && !seen; attempt++) begin
    longint read_edge;
    int frames;
    word = word ^ 1024;
    races_before = dut.u_as.u_scrub.u_sram_scrub_chk.races;
    do begin
      rc_fresh_read(RC_ACTION);
      frames = rc_frames_to(rc_read_addr[RC_ACTION], word, RC_ACTION_WORDS);
    end while (frames * DNB_FRAME < lead + 4 * DNB_FRAME);
    read_edge = rc_read_edge[RC_ACTION] + longint'(frames) * DNB_FRAME;
    rc_wait_until(read_edge - lead + DNB_FRAME < read_edge - 3 * DNB_FRAME ?
                  read_edge - lead + DNB_FRAME : read_edge - 3 * DNB_FRAME);
    rc_aim(RC_ACTION, word);
    rc_upset(stim, RC_ACTION, word, what);
    rc_post_at(r, read_edge - lead + DNB_FRAME, cmd);
    rc_complete(cmd, $sformatf("INSERT of attempt %0d", attempt));
    repeat (4 * DNB_FRAME) rc_step();
    seen = rc_race_seen(RC_ACTION, races_before, RC_PORT_ENGINE,
                        $sformatf("action_store_race: INSERT attempt %0d, %s", attempt, what));
    if (seen) break;
    if (rc_ue_action_edge > 0 && rc_ue_action_edge - (read_edge - lead + DNB_FRAME) < lead)
      lead = rc_ue_action_edge - (read_edge - lead + DNB_FRAME);
    if (rc_ue_action_addr >= 0) word = rc_ue_action_addr;
    if (attempt < attempts - 1) rc_delete(r, "DELETE after a missed attempt");
  end
  check(seen, $sformatf("no engine action write landed between the action store scrub's read and its write-back in %0d attempts",
                        attempts));
  ring.pause();
  rc_read_action(word, data, status);
  ring.resume();
  check(data == r.action && status[1:0] == 2'b00,
        $sformatf("INSERT race: action word %0d reads 0x%08h status %0b, expected 0x%08h clean",
                  word, data, status[1:0], r.action));

  repeat (DNB_ENTRIES * DNB_FRAME) @(posedge clk);
  rc_finish("action_store_race");
  $display("action_store_race: %0d races of a write before the action store scrub's write-back",
           dut.u_as.u_scrub.u_sram_scrub_chk.races);
endtask
