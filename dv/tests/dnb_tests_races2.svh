// =============================================================================
// dnb_tests_races2.svh : MODIFY and direct write scrub races
// =============================================================================

// =============================================================================
// Shared steps
// =============================================================================
// Action that the model gives a key built from a rule, or -1 where the rule
// does not win the key
function automatic longint rc_model_action(dnb_stimulus stim, dnb_rule_t r);
  for (int attempt = 0; attempt < 50; attempt++) begin
    dnb_packet_t p;
    int profile;
    int hit;
    int rule_id;
    int action;
    int error;
    p = stim.packet_from_rule(r, 1'b0);
    void'(dnb_model_lookup(int'(p.ip_version), int'(p.direction), p.src_addr, p.dst_addr,
                           int'(p.src_port), int'(p.dst_port), int'(p.protocol),
                           int'(p.tcp_flags), int'(p.frag_flags), int'(p.ingress_port),
                           int'(p.egress_port), int'(p.vlan_id), int'(p.vlan_pri), profile, hit,
                           rule_id, action, error));
    if (hit != 0 && rule_id == int'(r.rule_id) && error == 0) return longint'(action) & 64'hffff_ffff;
  end
  return -1;
endfunction

task automatic rc_post_modify_at(dnb_rule_t r, longint at, output int cmd);
  rc_wait_until(at);
  rc_arm();
  rc_post_edge = rc_edge;
  rules_known[int'(r.rule_id)] = r;
  ring.post(rule_record(DNB_CMD_MODIFY, r), cmd);
endtask

// =============================================================================
// modify_action_race
// =============================================================================
// A MODIFY writes its action at the rule's other version before the SWAP.
// The action store scrub reads one word in each maintenance bubble, and a
// write granted in the bubble after the read takes the bubble that the
// write-back would have taken. Each MODIFY is posted so that its action
// write comes one frame after the scrub read of its word, in which a
// single-bit upset was planted, and the write-back must be dropped.
task automatic test_modify_action_race();
  dnb_stimulus stim;
  dnb_rule_t r;
  int attempts;
  int cmd;
  int word;
  int profile;
  int version;
  int count;
  longint lead;
  longint expected;
  int races_before;
  bit seen;
  string what;
  bit [31:0] data;
  bit [31:0] status;

  stim = new();
  shuffle_rule_ids();
  attempts = plusarg_int("ATTEMPTS", 12);
  r = rc_rule(stim, take_rule_id(), 8'd29);
  rc_start(stim, int'(r.rule_id));
  rules_command(DNB_CMD_INSERT, r, cmd);
  rules_expect(cmd, DNB_CS_OK, DNB_CR_NONE, $sformatf("INSERT of rule %0d", r.rule_id));

  // Calibration MODIFY
  begin
    longint post_edge;
    r.action = r.action ^ 32'h0001_0000;
    post_edge = rc_next_phase(rc_edge + 16, 0);
    rc_post_modify_at(r, post_edge, cmd);
    rc_complete(cmd, "calibration MODIFY");
    check(rc_ue_action_edge > 0, "calibration MODIFY wrote an action word");
    word = rc_ue_action_addr;
    lead = rc_ue_action_edge - post_edge;
    void'(dnb_model_rule_state(int'(r.rule_id), profile, version, count));
    check(word == version * 1024 + int'(r.rule_id),
          $sformatf("calibration MODIFY wrote action word %0d, the model gives version %0d of rule %0d",
                    word, version, r.rule_id));
    $display("modify_action_race: calibration MODIFY of rule %0d wrote action word %0d, %0d cycles after the post",
             r.rule_id, word, lead);
  end

  // Each MODIFY writes the other version
  seen = 1'b0;
  for (int attempt = 0; attempt < attempts && !seen; attempt++) begin
    longint read_edge;
    longint post_edge;
    int frames;
    word = word ^ 1024;
    r.action = 32'h0300_0000 | 32'(stim.pick(1 << 16)) << 4 | 32'(attempt);
    races_before = dut.u_as.u_scrub.u_sram_scrub_chk.races;
    do begin
      rc_fresh_read(RC_ACTION);
      frames = rc_frames_to(rc_read_addr[RC_ACTION], word, RC_ACTION_WORDS);
    end while (frames * DNB_FRAME < lead + 4 * DNB_FRAME);
    read_edge = rc_read_edge[RC_ACTION] + longint'(frames) * DNB_FRAME;
    post_edge = read_edge - lead + DNB_FRAME;
    rc_wait_until(post_edge < read_edge - 3 * DNB_FRAME ? post_edge : read_edge - 3 * DNB_FRAME);
    rc_aim(RC_ACTION, word);
    rc_upset(stim, RC_ACTION, word, what);
    rc_post_modify_at(r, post_edge, cmd);
    rc_complete(cmd, $sformatf("MODIFY of attempt %0d", attempt));
    repeat (4 * DNB_FRAME) rc_step();
    seen = rc_race_seen(RC_ACTION, races_before, RC_PORT_ENGINE,
                        $sformatf("modify_action_race: MODIFY attempt %0d, %s", attempt, what));
    if (seen) break;

    // Missed: the shortest lead is kept, since a bubble taken by the host
    // or a claim of the scrub only delays the write
    if (rc_ue_action_edge > 0 && rc_ue_action_edge - post_edge < lead) lead = rc_ue_action_edge - post_edge;
    if (rc_ue_action_addr >= 0) word = rc_ue_action_addr;
  end
  check(seen, $sformatf("no MODIFY action write landed between the action store scrub's read and its write-back in %0d attempts",
                        attempts));

  // The word of the live version holds the model's action
  void'(dnb_model_rule_state(int'(r.rule_id), profile, version, count));
  expected = rc_model_action(stim, r);
  check(expected >= 0, $sformatf("a key built from rule %0d wins it in the model", r.rule_id));
  check(!seen || word == version * 1024 + int'(r.rule_id),
        $sformatf("race on action word %0d, the model gives version %0d of rule %0d", word, version, r.rule_id));
  ring.pause();
  rc_read_action(version * 1024 + int'(r.rule_id), data, status);
  ring.resume();
  check(longint'(data) == expected && status[1:0] == 2'b00,
        $sformatf("MODIFY race: action word %0d reads 0x%08h status %0b, the model gives 0x%08h clean",
                  version * 1024 + int'(r.rule_id), data, status[1:0], expected));

  repeat (RC_ACTION_WORDS * DNB_FRAME) @(posedge clk);
  rc_finish("modify_action_race");
  $display("modify_action_race: %0d races of a write before the action store scrub's write-back",
           dut.u_as.u_scrub.u_sram_scrub_chk.races);
endtask

// =============================================================================
// row_write_scrub_race
// =============================================================================
// A direct WRITE writes the shadow word as soon as it starts and the row in
// the next slot. It is started so that its shadow write comes a few cycles
// after the array scrubber's read of the word, in which a single-bit upset
// was planted, and the scrubber's write-back must be dropped. The rows are
// FREE rows of unbound banks, so lookups are not affected.
localparam int RC_HOST_GAP = 3;

task automatic test_row_write_scrub_race();
  dnb_stimulus stim;
  int attempts;
  int pitch;
  int latency;
  int word;
  int races_before;
  longint adjust;
  bit seen;
  string what;
  bit [159:0] value;
  bit [159:0] mask;
  bit [31:0] meta;

  stim = new();
  shuffle_rule_ids();
  attempts = plusarg_int("ATTEMPTS", 12);
  rc_start(stim, -1);
  ring.pause();
  rc_aim_scrubber(-1);
  rc_scrubber_pitch(pitch);
  check(pitch > 0, "scrubber read pitch measured");

  // Latency from the start of a WRITE to its shadow write
  begin
    longint start;
    value = {$urandom, $urandom, $urandom, $urandom, $urandom};
    mask = {$urandom, $urandom, $urandom, $urandom, $urandom};
    meta = dnb_entry_writer::meta_word(16'($urandom), 10'($urandom), 1'($urandom), 1'b0, DNB_SW_FREE);
    writer.stage(value, mask, meta);
    start = rc_next_phase(rc_edge + 2, 0);
    rc_wait_until(start);
    rc_arm();
    apb.write_ok(DNB_REG_ENTRY_CMD, entry_cmd_word(DNB_ENTRIES - 1, DNB_ECMD_WRITE));
    check(rc_hu_shadow_edge > 0, "calibration WRITE wrote its shadow word");
    latency = int'(rc_hu_shadow_edge - start);
    $display("row_write_scrub_race: scrubber reads %0d cycles apart, WRITE shadow write %0d cycles after its start",
             pitch, latency);
  end

  seen = 1'b0;
  adjust = 0;
  for (int attempt = 0; attempt < attempts && !seen; attempt++) begin
    longint read_edge;
    longint start;
    int frames;
    int waited;
    races_before = dut.u_scrub_race_chk.races_shadow_host;

    // New contents for the row
    value = {$urandom, $urandom, $urandom, $urandom, $urandom};
    mask = {$urandom, $urandom, $urandom, $urandom, $urandom};
    meta = dnb_entry_writer::meta_word(16'($urandom), 10'($urandom), 1'($urandom), 1'b0, DNB_SW_FREE);
    writer.stage(value, mask, meta);

    // A row of an unbound bank, taken when the scrubber is some frames
    // ahead of it and the shadow store scrub is clear of it. Another row is
    // drawn after a pass without that.
    waited = 0;
    forever begin
      int store_frames;
      if (waited % DNB_ENTRIES == 0) word = 2 * DNB_ROWS + stim.pick(DNB_ENTRIES - 2 * DNB_ROWS);
      do rc_step(); while (rc_sc_read_edge != rc_edge);
      frames = rc_frames_to(rc_sc_read_row, word, DNB_ENTRIES);
      store_frames = rc_frames_to(rc_read_addr[RC_SHADOW], word, DNB_ENTRIES);
      if (frames >= 8 && frames < 16 && (store_frames < frames - 4 || store_frames > frames + 4)) break;
      if (++waited > 4 * DNB_ENTRIES) break;
    end
    check(waited <= 4 * DNB_ENTRIES, "a scrubber pass over an unbound row clear of the shadow store scrub");
    if (waited > 4 * DNB_ENTRIES) break;
    read_edge = rc_sc_read_edge + longint'(frames) * pitch;
    start = read_edge + RC_HOST_GAP - latency + adjust;

    // Upset, then the WRITE
    rc_wait_until(read_edge - 3 * DNB_FRAME);
    rc_aim_scrubber(word);
    rc_upset(stim, RC_SHADOW, word, what);
    rc_wait_until(start);
    rc_arm();
    apb.write_ok(DNB_REG_ENTRY_CMD, entry_cmd_word(word, DNB_ECMD_WRITE));
    repeat (4 * DNB_FRAME) rc_step();

    seen = dut.u_scrub_race_chk.races_shadow_host > races_before;
    $display("row_write_scrub_race: attempt %0d, %s, scrubber read at %0d for %0d (corrected %0b), WRITE started at %0d, shadow write at %0d, scrubber write-back at %0d, race %0s",
             attempt, what, rc_sc_target_read, read_edge, rc_sc_target_corrected, start,
             rc_hu_shadow_edge, rc_sc_target_write_back, seen ? "seen" : "missed");
    if (seen) break;

    // Missed: the start moves by the error of the shadow write against the
    // scrubber's read
    if (rc_sc_target_read > 0 && rc_hu_shadow_edge > 0)
      adjust += RC_HOST_GAP - (rc_hu_shadow_edge - rc_sc_target_read);
  end
  check(seen, $sformatf("no direct shadow write landed between the scrubber's read of a word and its write-back in %0d attempts",
                        attempts));
  if (seen) begin
    dnb_entry_t e;
    check(dut.u_scrub_race_chk.race_shadow_host_addr == word,
          $sformatf("race counted on word %0d, expected %0d", dut.u_scrub_race_chk.race_shadow_host_addr, word));
    check(rc_sc_target_corrected, "the scrubber's read of the word found the upset");
    check(rc_hu_shadow_edge > rc_sc_target_read, "direct write after the scrubber's read");
    check(rc_sc_target_write_back < 0, "no scrubber write-back of the word after the read");

    // The row and its shadow word hold what the host wrote
    e.value = {160'h0, value};
    e.mask = {160'h0, mask};
    e.prio = meta[DNB_META_PRIORITY+:16];
    e.rule_id = meta[DNB_META_RULE_ID+:10];
    e.version = meta[DNB_META_VERSION];
    rc_check_position(word, e, DNB_SW_FREE, "direct WRITE race");
  end
  ring.resume();

  repeat (DNB_ENTRIES * DNB_FRAME) @(posedge clk);
  rc_finish("row_write_scrub_race");
  $display("row_write_scrub_race: %0d races of a direct shadow write before the scrubber's write-back",
           dut.u_scrub_race_chk.races_shadow_host);
endtask
