// =============================================================================
// dnb_tests_scrub.svh : scrubber and error queue tests
// =============================================================================

// =============================================================================
// Shared steps
// =============================================================================
dnb_upset_judge scr_judge;

// One forced row upset. A FREE row has rule_id -1.
typedef struct {
  int         position;
  int         field;
  int         bit_index;
  int         bit_second;
  int         rule_id;
  bit         judged;
  bit [2:0]   code_after;
  bit         check_image;
  row_image_t image;
  longint     apply_edge;
  longint     upset_edge;
  longint     record_edge;
  longint     repaired_edge;
  string      what;
} scr_upset_t;

scr_upset_t scr_upsets[$];
int         scr_rows_taken[int];
longint     scr_longest;
int         scr_longest_index;
longint     scr_longest_record;
int unsigned scr_polls;
int          scr_load_row;
int unsigned scr_load_commands;

localparam int SRAM_ACTION     = 0;
localparam int SRAM_SHADOW     = 1;
localparam int SRAM_RULE_TABLE = 2;

// Rule table word of 120 data and 8 check bits
localparam int RULE_WORD_BITS  = 128;

typedef struct {
  int         store;
  int         address;
  int         lane;
  bit         double_bit;
  bit [31:0]  data;
  bit         check_content;
  bit [DNB_CONTENT_W-1:0] content;
  bit [RULE_WORD_BITS-1:0] stored;
  longint     upset_edge;
  longint     record_edge;
  longint     repaired_edge;
  string      what;
} scr_sram_t;

scr_sram_t scr_words[$];

function automatic void scr_env();
  cnt_env();
  if (scr_judge == null) scr_judge = new(rif, sb);
  scr_judge.start();
  scr_judge.clear_all();
  scr_upsets.delete();
  scr_words.delete();
  scr_rows_taken.delete();
  scr_longest = 0;
  scr_longest_index = -1;
  scr_longest_record = 0;
  cnt_errq.records.delete();
  scr_polls = 0;
  scr_load_row = -1;
  scr_load_commands = 0;
endfunction

function automatic string scr_field_name(int field);
  string names[8] = '{"value", "mask", "priority", "rule ID", "version", "poison", "parity",
                      "state"};
  return names[field];
endfunction

// Row image as written by the entry writer
function automatic row_image_t scr_image(dnb_entry_t e);
  row_image_t image;
  image.value = e.value[159:0];
  image.mask  = e.mask[159:0];
  image.meta  = dnb_entry_writer::meta_word(e.prio, e.rule_id, e.version, 1'b0, DNB_SW_VALID);
  return image;
endfunction

function automatic row_image_t scr_free_image();
  row_image_t image;
  image.value = '0;
  image.mask  = '0;
  image.meta  = '0;
  return image;
endfunction

// A bit of the field whose upset does not narrow what the entry matches: a
// don't-care value bit, or a cared mask bit, which becomes don't-care
function automatic int scr_pick_bit(dnb_stimulus stim, int field, row_image_t image);
  int b;
  case (field)
    UPSET_VALUE: begin
      for (int attempt = 0; attempt < 1000; attempt++) begin
        b = stim.pick(DNB_KEY_W);
        if (image.mask[b]) return b;
      end
      return stim.pick(DNB_KEY_W);
    end
    UPSET_MASK: begin
      for (int attempt = 0; attempt < 1000; attempt++) begin
        b = stim.pick(DNB_KEY_W);
        if (!image.mask[b]) return b;
      end
      return stim.pick(DNB_KEY_W);
    end
    UPSET_PRIORITY: return stim.pick(DNB_PRI_W);
    UPSET_RULE_ID:  return stim.pick(DNB_RID_W);
    UPSET_STATE:    return stim.pick(3);
    default:        return 0;
  endcase
endfunction

// A planned upset of a row that nothing else touches
function automatic void scr_plan(int position, int field, int bit_index, int rule_id, bit judged,
                                 bit [2:0] code_after, bit check_image, row_image_t image,
                                 longint apply_edge, string what);
  scr_upset_t u;
  u.position      = position;
  u.field         = field;
  u.bit_index     = bit_index;
  u.bit_second    = -1;
  u.rule_id       = rule_id;
  u.judged        = judged;
  u.code_after    = code_after;
  u.check_image   = check_image;
  u.image         = image;
  u.apply_edge    = apply_edge;
  u.upset_edge    = -1;
  u.record_edge   = -1;
  u.repaired_edge = -1;
  u.what          = $sformatf("%s upset of %s row %0d bit %0d", scr_field_name(field), what,
                              position, bit_index);
  scr_upsets.push_back(u);
  scr_rows_taken[position] = 1;
endfunction

// The last planned upset gets a second bit of the same field, which leaves
// the row's parity good so that only the compare with the shadow finds it
function automatic void scr_plan_second(dnb_stimulus stim);
  int last;
  int width;
  last = scr_upsets.size() - 1;
  case (scr_upsets[last].field)
    UPSET_PRIORITY: width = DNB_PRI_W;
    UPSET_RULE_ID:  width = DNB_RID_W;
    default:        width = DNB_KEY_W;
  endcase
  do scr_upsets[last].bit_second = stim.pick(width);
  while (scr_upsets[last].bit_second == scr_upsets[last].bit_index);
  scr_upsets[last].what = $sformatf("two-bit %s and %0d", scr_upsets[last].what,
                                    scr_upsets[last].bit_second);
endfunction

// An IPv4 rule in bank 1 whose row the plan has not used, one that wins a
// key of its own where there is one
function automatic int scr_winning_ipv4(dnb_stimulus stim, dnb_rule_t rules4[$]);
  int order[$];
  dnb_packet_t p;
  for (int i = 0; i < rules4.size(); i++)
    if (!scr_rows_taken.exists(DNB_ROWS + i)) order.push_back(i);
  order.shuffle();
  foreach (order[n]) if (cnt_key_for(stim, rules4[order[n]], p)) return order[n];
  return order[0];
endfunction

// A row not yet used by the plan, from a list of candidates
function automatic int scr_free_position(dnb_stimulus stim, int candidates[$]);
  for (int attempt = 0; attempt < 10000; attempt++) begin
    int position;
    position = candidates[stim.pick(candidates.size())];
    if (!scr_rows_taken.exists(position)) return position;
  end
  return -1;
endfunction

// Parity check and raw state code of a row by READ_ROW
task automatic scr_row_status(int position, output bit parity_err, output bit [2:0] code);
  bit [31:0] status;
  apb.write_ok(DNB_REG_ENTRY_CMD, entry_cmd_word(position, DNB_ECMD_READ_ROW));
  apb.read_ok(DNB_REG_ENTRY_STATUS, status);
  writer.staged_known = 1'b0;
  parity_err = status[DNB_ESTAT_PARITY_ERR];
  code = status[DNB_ESTAT_STATE_CODE+:3];
  scr_polls++;
endtask

// Upsets applied at their planned edges
task automatic scr_apply_all();
  int order[$];
  for (int i = 0; i < scr_upsets.size(); i++) order.push_back(i);
  order.sort() with (scr_upsets[item].apply_edge);
  foreach (order[n]) begin
    int i;
    i = order[n];
    while (kif.cycle < scr_upsets[i].apply_edge) @(posedge clk);
    #1;
    row_flip(scr_upsets[i].position, scr_upsets[i].field, scr_upsets[i].bit_index);
    if (scr_upsets[i].bit_second >= 0)
      row_flip(scr_upsets[i].position, scr_upsets[i].field, scr_upsets[i].bit_second);
    scr_upsets[i].upset_edge = kif.cycle;
    if (scr_upsets[i].judged) scr_judge.open(scr_upsets[i].rule_id, kif.cycle);
  end
endtask

// The error queue is emptied in a loop. A row is polled by READ_ROW only once
// a record of it has arrived, so that the poll never starts the repair, and
// until it reads clean. Ends when every upset is repaired or has waited past
// twice the limit.
task automatic scr_poll_all();
  int done;
  int popped;
  done = 0;
  while (done < scr_upsets.size()) begin
    done = 0;
    cnt_errq.pop_all(16, popped);
    foreach (scr_upsets[i]) begin
      bit parity_err;
      bit [2:0] code;
      if (scr_upsets[i].repaired_edge >= 0) begin
        done++;
        continue;
      end
      if (scr_upsets[i].upset_edge < 0) continue;
      if (scr_upsets[i].record_edge < 0 &&
          cnt_errq.seen(DNB_ES_ARRAY, scr_upsets[i].position) > 0)
        scr_upsets[i].record_edge = kif.cycle;
      if (scr_upsets[i].record_edge >= 0) begin
        scr_row_status(scr_upsets[i].position, parity_err, code);
        if (!parity_err && code == scr_upsets[i].code_after) begin
          scr_upsets[i].repaired_edge = kif.cycle;
          if (scr_upsets[i].judged) scr_judge.close(scr_upsets[i].rule_id, kif.cycle);
          done++;
          continue;
        end
      end
      if (kif.cycle - scr_upsets[i].upset_edge > 2 * SCRUB_LIMIT_CYCLES) begin
        check(0, $sformatf("%s: %0s %0d cycles after the upset", scr_upsets[i].what,
                           scr_upsets[i].record_edge < 0 ? "no error record" : "not repaired",
                           kif.cycle - scr_upsets[i].upset_edge));
        scr_upsets[i].repaired_edge = 64'h7fff_ffff_ffff_ffff;
        if (scr_upsets[i].judged) scr_judge.close(scr_upsets[i].rule_id, kif.cycle);
        done++;
      end
    end

    // With a load row, READ_ROW commands follow each other without a gap,
    // so that the host asks for every maintenance slot as the engine would
    if (scr_load_row >= 0) begin
      repeat (8) apb.write_ok(DNB_REG_ENTRY_CMD, entry_cmd_word(scr_load_row, DNB_ECMD_READ_ROW));
      writer.staged_known = 1'b0;
      scr_load_commands += 8;
    end else begin
      repeat (8) @(posedge clk);
    end
  end
endtask

// Upset-to-repair times against the limit, and the rows read back in full
task automatic scr_judge_times(string test);
  foreach (scr_upsets[i]) begin
    longint took;
    if (scr_upsets[i].repaired_edge == 64'h7fff_ffff_ffff_ffff) continue;
    took = scr_upsets[i].repaired_edge - scr_upsets[i].upset_edge;
    if (scr_upsets[i].record_edge - scr_upsets[i].upset_edge > scr_longest_record)
      scr_longest_record = scr_upsets[i].record_edge - scr_upsets[i].upset_edge;
    if (took > scr_longest) begin
      scr_longest = took;
      scr_longest_index = i;
    end
    check(took <= SCRUB_LIMIT_CYCLES, $sformatf("%s: repaired after %0d cycles, limit %0d",
                                                scr_upsets[i].what, took, SCRUB_LIMIT_CYCLES));
    if (scr_upsets[i].check_image)
      expect_row(scr_upsets[i].position, scr_upsets[i].image, 1'b0, scr_upsets[i].code_after,
                 {scr_upsets[i].what, " repaired"});
  end
  if (scr_longest_index >= 0)
    $display("%s: longest upset-to-repair time %0d cycles (%0.3f ms at 64 MHz, limit %0d), %s",
             test, scr_longest, real'(scr_longest) / 64000.0, SCRUB_LIMIT_CYCLES,
             scr_upsets[scr_longest_index].what);
  $display("%s: longest upset-to-record time %0d cycles (%0.3f ms), %0d rows polled by READ_ROW",
           test, scr_longest_record, real'(scr_longest_record) / 64000.0, scr_polls);
endtask

// Table used by the row tests: IPv4 on banks 0 to 3 with key traffic and
// its rules from bank 1 on, and egress on banks 4 to 7, 24 rules each from
// row 0, without traffic. Egress positions are kept in scr_eg_positions.
int scr_eg_positions[$];

task automatic scr_load(dnb_stimulus stim, ref dnb_rule_t rules4[$], ref dnb_rule_t rules_eg[$]);
  int written;
  set_bank_bind(16'hFF55);
  random_result_words();
  scr_judge.failsafe = cfg_failsafe;
  cnt_rules(stim, 40, rules4);
  writer.place_rules(rules4, 8'h0e, written);
  scr_eg_positions.delete();
  for (int b = 4; b < DNB_BANKS; b++) begin
    dnb_rule_t group[$];
    single_entry_rules(stim, DNB_PROF_EGRESS, 24, group);
    writer.place_rules(group, 8'(1 << b), written);
    foreach (group[i]) begin
      rules_eg.push_back(group[i]);
      scr_eg_positions.push_back(b * DNB_ROWS + i);
    end
  end
  set_profile_en(3'b101);
endtask

// Rows that are FREE in the table of scr_load, bank 0 row 0 left out
function automatic void scr_free_rows(int used4, ref int rows[$]);
  for (int position = 1; position < DNB_ROWS; position++) rows.push_back(position);
  for (int position = DNB_ROWS + used4; position < 4 * DNB_ROWS; position++)
    rows.push_back(position);
  for (int b = 4; b < DNB_BANKS; b++)
    for (int row = 24; row < DNB_ROWS; row++) rows.push_back(b * DNB_ROWS + row);
endfunction

// An egress rule whose row the plan has not used
function automatic int scr_free_egress(dnb_stimulus stim);
  int index;
  do index = stim.pick(scr_eg_positions.size());
  while (scr_rows_taken.exists(scr_eg_positions[index]));
  return index;
endfunction

// Full traffic of IPv4 keys against the rules, until stopped
task automatic scr_traffic(dnb_stimulus stim, dnb_rule_t rules4[$], ref dnb_packet_t templates[$]);
  templates.delete();
  stim.mixed_keys(rules4, 600, 3'b001, templates);
endtask

// =============================================================================
// scrub_rows
// =============================================================================
// Every kind of row bit is upset while a key is offered in every cycle, in
// winning IPv4 rows, in egress rows that no key reaches and in FREE rows. A
// result differs from the model only where the judge finds it flagged for a
// corrupt row.
task automatic test_scrub_rows();
  dnb_stimulus stim;
  dnb_rule_t rules4[$];
  dnb_rule_t rules_eg[$];
  int free_rows[$];
  dnb_packet_t templates[$];
  dnb_rule_t one_bit;
  dnb_entry_t one_bit_entry;
  int fields4[$];
  int fields_eg[$];
  longint base;
  int flagged_before;
  int flagged_one_bit;
  bit [31:0] int_status;

  scr_env();
  stim = new();
  shuffle_rule_ids();
  scr_load(stim, rules4, rules_eg);

  // An entry ahead of every rule whose one cared bit is the phase bit, set to
  // the idle phase, so that it matches no key. Its mask upset makes it match
  // every key. The model has no rule for it.
  one_bit = rule_any(DNB_PROF_IPV4, 0, take_rule_id(), 1'b0, $urandom);
  one_bit_entry = only_entry(one_bit);
  one_bit_entry.value[DNB_K4_PHASE] = 1'b1;
  one_bit_entry.mask[DNB_K4_PHASE]  = 1'b0;
  check(one_bit_entry.mask[159:0] == {{159{1'b1}}, 1'b0}, "the phase entry cares about one bit");
  writer.write_action({one_bit.version, one_bit.rule_id}, one_bit.action);
  writer.write_entry(one_bit_entry, 0, 0);
  scr_free_rows(rules4.size(), free_rows);
  scr_traffic(stim, rules4, templates);

  // Plan, spread over the first 20,000 cycles of traffic
  base = kif.cycle + 200;
  fields4 = '{UPSET_VALUE, UPSET_MASK, UPSET_PRIORITY, UPSET_POISON, UPSET_PARITY, UPSET_STATE};
  foreach (fields4[n]) begin
    int index;
    row_image_t image;
    index = scr_winning_ipv4(stim, rules4);
    image = scr_image(only_entry(rules4[index]));
    scr_plan(DNB_ROWS + index, fields4[n], scr_pick_bit(stim, fields4[n], image), int'(rules4[index].rule_id),
             1'b1, DNB_ST_VALID, 1'b1, image, base + stim.pick(20000), "winning IPv4");
  end
  begin
    row_image_t image;
    image = scr_image(one_bit_entry);
    scr_plan(0, UPSET_MASK, DNB_K4_PHASE, int'(one_bit.rule_id), 1'b1, DNB_ST_VALID, 1'b1, image,
             base + stim.pick(20000), "one-care-bit IPv4");
  end
  fields_eg = '{UPSET_VALUE, UPSET_MASK, UPSET_PRIORITY, UPSET_RULE_ID, UPSET_VERSION,
                UPSET_POISON, UPSET_PARITY, UPSET_STATE};
  foreach (fields_eg[n]) begin
    int index;
    row_image_t image;
    index = scr_free_egress(stim);
    image = scr_image(only_entry(rules_eg[index]));
    scr_plan(scr_eg_positions[index], fields_eg[n], scr_pick_bit(stim, fields_eg[n], image),
             int'(rules_eg[index].rule_id), 1'b0, DNB_ST_VALID, 1'b1, image,
             base + stim.pick(20000), "egress");
  end

  // Two-bit upsets with good parity, found by the pass. A rule ID that no
  // longer names the rule of the shadow word makes the row FREE, with the
  // shadow contents, because direct writes leave the rule table empty.
  begin
    int index;
    row_image_t image;
    index = scr_free_egress(stim);
    image = scr_image(only_entry(rules_eg[index]));
    scr_plan(scr_eg_positions[index], UPSET_VALUE, stim.pick(DNB_KEY_W),
             int'(rules_eg[index].rule_id), 1'b0, DNB_ST_VALID, 1'b1, image,
             base + stim.pick(20000), "egress");
    scr_plan_second(stim);
    index = scr_free_egress(stim);
    image = scr_image(only_entry(rules_eg[index]));
    image.meta[DNB_META_STATE+:2] = DNB_SW_FREE;
    scr_plan(scr_eg_positions[index], UPSET_RULE_ID, stim.pick(DNB_RID_W),
             int'(rules_eg[index].rule_id), 1'b0, DNB_ST_FREE, 1'b1, image,
             base + stim.pick(20000), "egress");
    scr_plan_second(stim);
  end
  for (int field = UPSET_VALUE; field <= UPSET_STATE; field++) begin
    int position;
    position = scr_free_position(stim, free_rows);
    scr_plan(position, field, scr_pick_bit(stim, field, scr_free_image()), -1, 1'b0, DNB_ST_FREE,
             1'b1, scr_free_image(), base + stim.pick(20000), "FREE");
  end

  // Traffic with upsets and polls
  apb.write_ok(DNB_REG_INT_STATUS, 32'hffff_ffff);
  flagged_before = sb.flagged;
  cnt_drv.stop = 1'b0;
  fork
    cnt_drv.stream(templates, 0);
    begin
      fork
        scr_apply_all();
        scr_poll_all();
      join
      cnt_drv.stop = 1'b1;
    end
  join
  drain();
  scr_judge_times("scrub_rows");
  flagged_one_bit = scr_judge.taken_of.exists(int'(one_bit.rule_id)) ?
                    scr_judge.taken_of[int'(one_bit.rule_id)] : 0;
  $display("scrub_rows: %0d keys, %0d flagged results taken, %0d of them by the one-care-bit entry, %0d row polls",
           cnt_drv.accepted, scr_judge.taken, flagged_one_bit, scr_polls);
  check(scr_judge.taken > 0, "flagged results while winning rows were corrupt");
  check(flagged_one_bit > 0, "flagged results won by the all-don't-care entry");
  apb.read_ok(DNB_REG_INT_STATUS, int_status);
  check(int_status[DNB_INT_ROW_ERROR], "INT_STATUS.ROW_ERROR after flagged results");

  // After the repairs every result equals the model's
  scr_judge.clear_all();
  for (int n = 0; n < 3; n++) begin
    dnb_packet_t packets[$];
    packets = templates[n*200:n*200+199];
    cnt_drv.drive_all(packets);
  end
  drain();
endtask

// =============================================================================
// scrub_target
// =============================================================================
// Two-bit upsets, which leave parity good, in egress rows that no key
// reaches, so that only the compare of the scrub pass finds them, at random
// rows and random times under full IPv4 traffic. READ_ROW commands ask for
// the maintenance slot without pause in place of the engine. The longest
// time to record bounds the time in which every row is checked.
task automatic test_scrub_target();
  dnb_stimulus stim;
  dnb_rule_t rules4[$];
  dnb_rule_t rules_eg[$];
  int free_rows[$];
  dnb_packet_t templates[$];
  int upsets;
  int window;
  longint base;
  int fields[$];

  scr_env();
  stim = new();
  upsets = plusarg_int("UPSETS", 24);
  window = plusarg_int("WINDOW", 120000);
  shuffle_rule_ids();
  scr_load(stim, rules4, rules_eg);
  scr_free_rows(rules4.size(), free_rows);
  scr_traffic(stim, rules4, templates);
  scr_load_row = 8 * DNB_ROWS - 1;
  scr_rows_taken[scr_load_row] = 1;

  fields = '{UPSET_VALUE, UPSET_MASK, UPSET_PRIORITY};
  base = kif.cycle + 200;
  for (int n = 0; n < upsets; n++) begin
    int index;
    int field;
    row_image_t image;
    field = fields[stim.pick(fields.size())];
    index = scr_free_egress(stim);
    image = scr_image(only_entry(rules_eg[index]));
    scr_plan(scr_eg_positions[index], field,
             stim.pick(field == UPSET_PRIORITY ? DNB_PRI_W : DNB_KEY_W),
             int'(rules_eg[index].rule_id), 1'b0, DNB_ST_VALID, 1'b1, image,
             base + stim.pick(window), "egress");
    scr_plan_second(stim);
  end

  cnt_drv.stop = 1'b0;
  fork
    cnt_drv.stream(templates, 0);
    begin
      fork
        scr_apply_all();
        begin
          while (kif.cycle < base) @(posedge clk);
          scr_poll_all();
        end
      join
      cnt_drv.stop = 1'b1;
    end
  join
  drain();
  scr_judge_times("scrub_target");
  $display("scrub_target: %0d upsets over %0d cycles, %0d keys, %0d READ_ROW commands of the load and %0d polls in %0d frames (%0d%% of the maintenance slots)",
           upsets, window, cnt_drv.accepted, scr_load_commands, scr_polls, (kif.cycle - base) / 8,
           100 * (scr_load_commands + scr_polls) / ((kif.cycle - base) / 8));
  check(scr_longest > 0, "upset-to-repair times measured");
endtask

// =============================================================================
// SRAM upsets
// =============================================================================
function automatic int scr_store_source(int store);
  case (store)
    SRAM_ACTION: return int'(DNB_ES_ACTION);
    SRAM_SHADOW: return int'(DNB_ES_SHADOW);
    default:     return int'(DNB_ES_RULE_TABLE);
  endcase
endfunction

// One or two bits of an action word inverted
task automatic scr_action_flip(bit [10:0] address, int bit_a, int bit_b);
  bit [DNB_ACT_ECC_W-1:0] word;
  word = dut.u_as.u_ram.mem[address];
  word[bit_a] = ~word[bit_a];
  if (bit_b >= 0) word[bit_b] = ~word[bit_b];
  dut.u_as.u_ram.mem[address] = word;
endtask

task automatic scr_word_upset(dnb_stimulus stim, int store, int address, bit double_bit,
                              bit [31:0] data, bit check_content,
                              bit [DNB_CONTENT_W-1:0] content, string what);
  scr_sram_t w;
  int bit_a;
  int bit_b;
  w.store         = store;
  w.address       = address;
  w.double_bit    = double_bit;
  w.data          = data;
  w.check_content = check_content;
  w.content       = content;
  w.record_edge   = -1;
  w.repaired_edge = -1;
  w.stored        = '0;
  if (store == SRAM_ACTION) begin
    bit_a = stim.pick(DNB_ACT_ECC_W);
    do bit_b = stim.pick(DNB_ACT_ECC_W); while (bit_b == bit_a);
    w.lane = 0;
    scr_action_flip(address[10:0], bit_a, double_bit ? bit_b : -1);
  end else if (store == SRAM_RULE_TABLE) begin
    bit [RULE_WORD_BITS-1:0] word;
    w.lane = 0;
    w.stored = dut.u_rt.u_ram.mem[address];
    bit_a = stim.pick(RULE_WORD_BITS);
    do bit_b = stim.pick(RULE_WORD_BITS); while (bit_b == bit_a);
    word = w.stored;
    word[bit_a] = ~word[bit_a];
    if (double_bit) word[bit_b] = ~word[bit_b];
    dut.u_rt.u_ram.mem[address] = word;
  end else begin
    bit [63:0] bits;
    w.lane = stim.pick(DNB_SHADOW_LANES);
    bit_a = stim.pick(DNB_SHADOW_LANE_W);
    do bit_b = stim.pick(DNB_SHADOW_LANE_W); while (bit_b == bit_a);
    bits = 64'h1 << bit_a;
    if (double_bit) bits |= 64'h1 << bit_b;
    shadow_upset(w.lane, address, bits);
  end
  w.upset_edge = kif.cycle;
  w.what = $sformatf("%s upset of %s word %0d", double_bit ? "double-bit" : "single-bit", what,
                     address);
  scr_words.push_back(w);
endtask

// Outcome of a host read of the word: 0 clean, 1 corrected, 2 uncorrectable.
// The rule table has no host read, so its word is compared in the SRAM with
// the word before the upset.
task automatic scr_word_read(scr_sram_t w, output int outcome, output bit data_ok);
  bit [31:0] status;
  bit [31:0] data;
  if (w.store == SRAM_RULE_TABLE) begin
    outcome = dut.u_rt.u_ram.mem[w.address] == w.stored ? 0 : 1;
    data_ok = 1'b1;
  end else if (w.store == SRAM_ACTION) begin
    apb.write_ok(DNB_REG_ACTION_CMD, {21'h0, w.address[10:0]});
    apb.read_ok(DNB_REG_ACTION_STATUS, status);
    apb.read_ok(DNB_REG_ACTION_DATA, data);
    outcome = status[DNB_ASTAT_UNCORRECTABLE] ? 2 : status[DNB_ASTAT_CORRECTED] ? 1 : 0;
    data_ok = data == w.data;
  end else begin
    bit [159:0] value;
    bit [159:0] mask;
    bit [31:0] meta;
    apb.write_ok(DNB_REG_ENTRY_CMD, entry_cmd_word(w.address, DNB_ECMD_READ_SHADOW));
    apb.read_ok(DNB_REG_ENTRY_STATUS, status);
    writer.staged_known = 1'b0;
    outcome = status[DNB_ESTAT_ECC_UNCORRECTABLE] ? 2 : status[DNB_ESTAT_ECC_CORRECTED] ? 1 : 0;
    data_ok = 1'b1;
    if (w.check_content) begin
      read_staging(value, mask, meta);
      data_ok = shadow_content(value, mask, meta) == w.content;
    end
  end
endtask

// Words polled once their record has arrived. A single-bit upset must read
// clean with its data within the limit. A double-bit upset must be recorded
// as uncorrectable, and for the action store still read uncorrectable.
task automatic scr_words_poll();
  int done;
  int popped;
  done = 0;
  while (done < scr_words.size()) begin
    done = 0;
    cnt_errq.pop_all(16, popped);
    foreach (scr_words[i]) begin
      int outcome;
      bit data_ok;
      if (scr_words[i].repaired_edge >= 0) begin
        done++;
        continue;
      end
      if (scr_words[i].record_edge < 0 &&
          cnt_errq.seen(scr_store_source(scr_words[i].store), scr_words[i].address) > 0)
        scr_words[i].record_edge = kif.cycle;
      if (scr_words[i].record_edge >= 0) begin
        scr_word_read(scr_words[i], outcome, data_ok);
        if (!scr_words[i].double_bit && outcome == 0) begin
          check(data_ok, {scr_words[i].what, ": wrong data after the repair"});
          scr_words[i].repaired_edge = kif.cycle;
          done++;
          continue;
        end
        if (scr_words[i].double_bit && scr_words[i].store != SRAM_SHADOW) begin
          check(outcome != 0, $sformatf("%s: read clean, its double-bit error must stay",
                                        scr_words[i].what));
          if (scr_words[i].store == SRAM_ACTION)
            check(outcome == 2, $sformatf("%s: host read outcome %0d, uncorrectable expected",
                                          scr_words[i].what, outcome));
          check(cnt_errq.seen(scr_store_source(scr_words[i].store), scr_words[i].address,
                              DNB_EK_UNCORRECTABLE) > 0,
                {scr_words[i].what, ": not recorded as uncorrectable"});
          scr_words[i].repaired_edge = kif.cycle;
          done++;
          continue;
        end
        if (scr_words[i].double_bit && outcome == 0) begin
          check(data_ok, {scr_words[i].what, ": wrong contents after the rebuild"});
          check(cnt_errq.seen(DNB_ES_SHADOW, scr_words[i].address, DNB_EK_UNCORRECTABLE) > 0,
                {scr_words[i].what, ": no uncorrectable record of the read that found it"});
          cnt_errq.pop_all(16, popped);
          check(cnt_errq.seen(DNB_ES_SHADOW, scr_words[i].address, DNB_EK_CORRECTED) > 0,
                {scr_words[i].what, ": no corrected record of the rebuild"});
          scr_words[i].repaired_edge = kif.cycle;
          done++;
          continue;
        end
      end
      if (kif.cycle - scr_words[i].upset_edge > 2 * SCRUB_LIMIT_CYCLES) begin
        check(0, $sformatf("%s: %0s %0d cycles after the upset", scr_words[i].what,
                           scr_words[i].record_edge < 0 ? "no error record" : "not repaired",
                           kif.cycle - scr_words[i].upset_edge));
        scr_words[i].repaired_edge = 64'h7fff_ffff_ffff_ffff;
        done++;
      end
    end
    repeat (8) @(posedge clk);
  end
endtask

task automatic scr_words_times(string test);
  longint longest;
  longint longest_record;
  longest = 0;
  longest_record = 0;
  foreach (scr_words[i]) begin
    longint took;
    if (scr_words[i].repaired_edge == 64'h7fff_ffff_ffff_ffff) continue;
    if (scr_words[i].record_edge - scr_words[i].upset_edge > longest_record)
      longest_record = scr_words[i].record_edge - scr_words[i].upset_edge;
    if (scr_words[i].double_bit && scr_words[i].store != SRAM_SHADOW) continue;
    took = scr_words[i].repaired_edge - scr_words[i].upset_edge;
    if (took > longest) longest = took;
    $display("%s: %s repaired after %0d cycles", test, scr_words[i].what, took);
    check(took <= SCRUB_LIMIT_CYCLES, $sformatf("%s: repaired after %0d cycles, limit %0d",
                                                scr_words[i].what, took, SCRUB_LIMIT_CYCLES));
  end
  $display("%s: longest word upset-to-repair time %0d cycles (%0.3f ms), upset-to-record %0d cycles",
           test, longest, real'(longest) / 64000.0, longest_record);
endtask

// =============================================================================
// scrub_sram
// =============================================================================
// Single-bit upsets in action, shadow and rule table words are corrected
// within the limit under full IPv4 traffic, and double-bit ones are
// recorded. Action words of unused rule IDs and of rules that keys hit are
// both upset.
task automatic test_scrub_sram();
  dnb_stimulus stim;
  dnb_rule_t rules4[$];
  dnb_rule_t rules_eg[$];
  dnb_packet_t templates[$];
  int index;

  scr_env();
  stim = new();
  shuffle_rule_ids();
  scr_load(stim, rules4, rules_eg);
  scr_traffic(stim, rules4, templates);

  cnt_drv.stop = 1'b0;
  fork
    cnt_drv.stream(templates, 0);
    begin
      repeat (500) @(posedge clk);

      // Action words
      for (int n = 0; n < 3; n++) begin
        scr_word_upset(stim, SRAM_ACTION, {1'($urandom), 10'(take_rule_id())}, 1'b0, 32'h0,
                       1'b0, '0, "unused action");
        repeat (stim.pick(3000)) @(posedge clk);
      end
      index = winning_rule(stim, rules4);
      scr_word_upset(stim, SRAM_ACTION, {rules4[index].version, rules4[index].rule_id}, 1'b0,
                     rules4[index].action, 1'b0, '0, "hit action");
      scr_word_upset(stim, SRAM_ACTION, {1'($urandom), 10'(take_rule_id())}, 1'b1, 32'h0, 1'b0,
                     '0, "unused action");

      // Shadow words of VALID rows and FREE rows
      for (int n = 0; n < 3; n++) begin
        row_image_t image;
        index = stim.pick(rules4.size());
        image = scr_image(only_entry(rules4[index]));
        scr_word_upset(stim, SRAM_SHADOW, DNB_ROWS + index, n == 2, 32'h0, 1'b1,
                       shadow_content(image.value, image.mask, image.meta), "VALID shadow");
        repeat (stim.pick(3000)) @(posedge clk);
      end
      scr_word_upset(stim, SRAM_SHADOW, 6 * DNB_ROWS + 24 + stim.pick(DNB_ROWS - 24), 1'b0, 32'h0, 1'b1,
                     '0, "FREE shadow");

      // Rule table words
      for (int n = 0; n < 3; n++) begin
        scr_word_upset(stim, SRAM_RULE_TABLE, stim.pick(1024), n == 2, 32'h0, 1'b0, '0,
                       "rule table");
        repeat (stim.pick(3000)) @(posedge clk);
      end

      scr_words_poll();
      cnt_drv.stop = 1'b1;
    end
  join
  drain();
  scr_words_times("scrub_sram");
  foreach (scr_words[i]) begin
    if (scr_words[i].double_bit && scr_words[i].store == SRAM_ACTION)
      writer.write_action(scr_words[i].address[10:0], 32'h0);
    if (scr_words[i].double_bit && scr_words[i].store == SRAM_RULE_TABLE)
      dut.u_rt.u_ram.mem[scr_words[i].address] = scr_words[i].stored;
  end
endtask

// =============================================================================
// errq
// =============================================================================
// Records of the array, shadow, action and code table sources, an
// uncorrectable action word under lookups with its interrupt, one record for
// a corrupt winning row that many lookups hit, and an overflow with its count
// and interrupt.
task automatic test_errq();
  dnb_stimulus stim;
  dnb_rule_t rules4[$];
  dnb_rule_t rules_eg[$];
  dnb_rule_t hits[$];
  dnb_packet_t templates[$];
  int count;
  bit overflow;
  int dropped;
  int popped;
  int index;
  int position;
  int code_index;
  int code_field;
  int code_layer;
  int code_slot;
  bit [31:0] word;
  bit [31:0] int_status;
  longint start;
  dnb_rule_t r;
  bit [10:0] addresses[$];

  scr_env();
  stim = new();
  shuffle_rule_ids();

  // Registers after reset
  reg_expect_read(DNB_REG_ERRQ_STATUS, 32'h0, 1'b0, "ERRQ_STATUS after reset");
  reg_expect_read(DNB_REG_ERRQ_DATA0, 32'h0, 1'b0, "ERRQ_DATA0 after reset");
  reg_expect_read(DNB_REG_ERRQ_DATA1, 32'h0, 1'b0, "ERRQ_DATA1 after reset");
  reg_expect_read(DNB_REG_ERRQ_POP, 32'h0, 1'b0, "ERRQ_POP read");
  reg_expect_write(DNB_REG_ERRQ_STATUS, 32'h1, 4'hf, 1'b1, "ERRQ_STATUS write");
  reg_expect_write(DNB_REG_ERRQ_DATA0, 32'h1, 4'hf, 1'b1, "ERRQ_DATA0 write");
  reg_expect_write(DNB_REG_ERRQ_POP, 32'h1, 4'hf, 1'b0, "ERRQ_POP of an empty queue");
  reg_expect_read(DNB_REG_ERRQ_STATUS, 32'h0, 1'b0, "ERRQ_STATUS after a POP of an empty queue");
  reg_expect_read(12'h390, 32'h0, 1'b1, "unmapped 0x390 read");
  reg_expect_read(12'h3FC, 32'h0, 1'b1, "unmapped 0x3FC read");

  scr_load(stim, rules4, rules_eg);
  apb.write_ok(DNB_REG_INT_STATUS, 32'hffff_ffff);

  // One record of each source found by the scrubber, without traffic
  position = 6 * DNB_ROWS + 24 + stim.pick(DNB_ROWS - 24);
  row_flip(position, UPSET_VALUE, stim.pick(DNB_KEY_W));
  scr_word_upset(stim, SRAM_SHADOW, 7 * DNB_ROWS + 24 + stim.pick(DNB_ROWS - 24), 1'b0, 32'h0, 1'b1, '0,
                 "FREE shadow");
  scr_word_upset(stim, SRAM_ACTION, {1'($urandom), 10'(take_rule_id())}, 1'b0, 32'h0, 1'b0, '0,
                 "unused action");
  errq_code_upset(stim, 1'b0, 1'b0, code_index, code_field, code_layer, code_slot);
  start = kif.cycle;
  while (kif.cycle - start < 2 * SCRUB_LIMIT_CYCLES &&
         (cnt_errq.seen(DNB_ES_ARRAY, position) == 0 ||
          cnt_errq.seen(DNB_ES_SHADOW, scr_words[0].address) == 0 ||
          cnt_errq.seen(DNB_ES_ACTION, scr_words[1].address) == 0 ||
          cnt_errq.seen(DNB_ES_CODE_TABLE, errq_code_location(1, code_field, code_layer,
                                                              code_slot)) == 0)) begin
    cnt_errq.pop_all(16, popped);
    repeat (64) @(posedge clk);
  end
  check(cnt_errq.seen(DNB_ES_ARRAY, position, DNB_EK_CORRECTED) > 0,
        $sformatf("corrected array record of row %0d", position));
  check(cnt_errq.seen(DNB_ES_SHADOW, scr_words[0].address, DNB_EK_CORRECTED) > 0,
        $sformatf("corrected shadow record of row %0d", scr_words[0].address));
  check(cnt_errq.seen(DNB_ES_ACTION, scr_words[1].address, DNB_EK_CORRECTED) > 0,
        $sformatf("corrected action record of word %0d", scr_words[1].address));
  check(cnt_errq.seen(DNB_ES_CODE_TABLE, errq_code_location(1, code_field, code_layer, code_slot),
                      DNB_EK_CORRECTED) > 0,
        $sformatf("corrected code table record of idle bank field %0d layer %0d slot %0d",
                  code_field, code_layer, code_slot));
  foreach (cnt_errq.records[i]) begin
    check(cnt_errq.records[i].word0[DNB_EQREC_VALID],
          {"record VALID bit: ", dnb_errq_host::describe(cnt_errq.records[i])});
    $display("errq: %s", dnb_errq_host::describe(cnt_errq.records[i]));
  end
  apb.read_ok(DNB_REG_INT_STATUS, int_status);
  check(!int_status[DNB_INT_ERR_UNCORRECTABLE] && !int_status[DNB_INT_ERRQ_OVERFLOW],
        $sformatf("INT_STATUS 0x%08h after corrected records only", int_status));

  // The code table entry is repaired from its backing copy
  begin
    bit [31:0] status;
    apb.write_ok(DNB_REG_CODE_CMD, errq_code_read(1'b0, code_field, code_layer, code_slot));
    apb.read_ok(DNB_REG_CODE_STATUS, status);
    if (status[DNB_CSTAT_PARITY_ERR]) begin
      repeat (2000) @(posedge clk);
      apb.write_ok(DNB_REG_CODE_CMD, errq_code_read(1'b0, code_field, code_layer, code_slot));
      apb.read_ok(DNB_REG_CODE_STATUS, status);
    end
    check(!status[DNB_CSTAT_PARITY_ERR], "idle code table entry repaired after its record");
  end

  // An uncorrectable action word of a rule that keys hit, with its interrupt
  apb.write_ok(DNB_REG_INT_ENABLE, 32'h1 << DNB_INT_ERR_UNCORRECTABLE);
  expect_irq(1'b0, "irq before the uncorrectable error");
  index = winning_rule(stim, rules4);
  r = rules4[index];
  scr_action_flip({r.version, r.rule_id}, 3, 17);
  dnb_model_action_fault(int'({r.version, r.rule_id}), FAULT_DOUBLE);
  hits.push_back(r);
  send_mixed(stim, hits, 200, 3'b001, 100);
  cnt_errq.pop_all(64, popped);
  check(cnt_errq.seen(DNB_ES_ACTION, int'({r.version, r.rule_id}), DNB_EK_UNCORRECTABLE) > 0,
        "uncorrectable action record of a word that lookups read");
  apb.read_ok(DNB_REG_INT_STATUS, int_status);
  check(int_status[DNB_INT_ERR_UNCORRECTABLE], "INT_STATUS.ERR_UNCORRECTABLE");
  expect_irq(1'b1, "irq on ERR_UNCORRECTABLE");
  apb.write_ok(DNB_REG_INT_STATUS, 32'h1 << DNB_INT_ERR_UNCORRECTABLE);
  expect_irq(1'b0, "irq after ERR_UNCORRECTABLE is cleared");
  writer.write_action({r.version, r.rule_id}, r.action);
  dnb_model_action_fault(int'({r.version, r.rule_id}), FAULT_NONE);

  // A corrupt winning row hit by many keys is recorded once
  scr_judge.failsafe = cfg_failsafe;
  index = winning_rule(stim, rules4);
  r = rules4[index];
  hits.delete();
  hits.push_back(r);
  cnt_errq.pop_all(64, popped);
  cnt_errq.records.delete();
  row_flip(DNB_ROWS + index, UPSET_PARITY, 0);
  scr_judge.open(int'(r.rule_id), kif.cycle);
  send_mixed(stim, hits, 300, 3'b001, 100);
  scr_judge.close(int'(r.rule_id), kif.cycle);
  repeat (200) @(posedge clk);
  cnt_errq.pop_all(64, popped);
  check(cnt_errq.seen(DNB_ES_ARRAY, DNB_ROWS + index) == 1, $sformatf(
        "one record of row %0d hit by %0d flagged lookups, %0d seen", DNB_ROWS + index,
        scr_judge.taken_of[int'(r.rule_id)], cnt_errq.seen(DNB_ES_ARRAY, DNB_ROWS + index)));
  expect_row(DNB_ROWS + index, scr_image(only_entry(r)), 1'b0, DNB_ST_VALID,
             "corrupt winning row after its repair");
  scr_judge.clear_all();

  // An upset in the active code bank flags every IPv4 lookup until the
  // scrubber rewrites it from the backing copy, and is recorded once
  errq_active_code(stim, rules4);

  // Overflow: more corrected action words than the queue holds
  cnt_errq.pop_all(64, popped);
  apb.write_ok(DNB_REG_INT_STATUS, 32'hffff_ffff);
  apb.write_ok(DNB_REG_INT_ENABLE, 32'h1 << DNB_INT_ERRQ_OVERFLOW);
  for (int n = 0; n < DNB_ERRQ_DEPTH + 8; n++) begin
    bit [10:0] address;
    address = {1'($urandom), 10'(take_rule_id())};
    addresses.push_back(address);
    scr_action_flip(address, stim.pick(DNB_ACT_ECC_W), -1);
  end
  // Every word is found within one pass of the action store scrub
  start = kif.cycle;
  do begin
    repeat (256) @(posedge clk);
    cnt_errq.status(count, overflow, dropped);
  end while (!overflow && kif.cycle - start < 2 * SCRUB_LIMIT_CYCLES);
  while (kif.cycle - start < 40000) @(posedge clk);
  cnt_errq.status(count, overflow, dropped);
  $display("errq: overflow within %0d cycles, COUNT %0d DROPPED %0d", kif.cycle - start, count,
           dropped);

  // 32 records queued, one in the holding register of the action store, the
  // rest dropped and counted
  check(overflow && count == DNB_ERRQ_DEPTH && dropped == addresses.size() - DNB_ERRQ_DEPTH - 1,
        $sformatf("ERRQ_STATUS after %0d detections: COUNT %0d OVERFLOW %0b DROPPED %0d",
                  addresses.size(), count, overflow, dropped));
  apb.read_ok(DNB_REG_INT_STATUS, int_status);
  check(int_status[DNB_INT_ERRQ_OVERFLOW], "INT_STATUS.ERRQ_OVERFLOW");
  expect_irq(1'b1, "irq on ERRQ_OVERFLOW");

  // A POP without strobe 0 does nothing
  reg_expect_write(DNB_REG_ERRQ_POP, 32'h1 << DNB_EQPOP_POP, 4'he, 1'b0, "ERRQ_POP without strobe 0");
  cnt_errq.status(count, overflow, dropped);
  check(count == DNB_ERRQ_DEPTH, $sformatf("COUNT %0d after a POP without strobe 0", count));

  // Every record popped, the held one entering behind them
  cnt_errq.records.delete();
  for (int n = 0; n < DNB_ERRQ_DEPTH + 4 && count > 0; n++) begin
    dnb_errq_record_t rec;
    cnt_errq.pop(rec);
    cnt_errq.status(count, overflow, dropped);
    check(rec.word0[DNB_EQREC_VALID], $sformatf("record %0d of a full queue valid", n));
  end
  reg_expect_read(DNB_REG_ERRQ_DATA0, 32'h0, 1'b0, "ERRQ_DATA0 of an empty queue");
  reg_expect_read(DNB_REG_ERRQ_DATA1, 32'h0, 1'b0, "ERRQ_DATA1 of an empty queue");
  check(cnt_errq.records.size() + dropped == addresses.size(), $sformatf(
        "%0d records popped and %0d dropped for %0d detections", cnt_errq.records.size(), dropped,
        addresses.size()));
  foreach (cnt_errq.records[i]) begin
    int location;
    location = dnb_errq_host::location(cnt_errq.records[i]);
    check(dnb_errq_host::source(cnt_errq.records[i]) == DNB_ES_ACTION &&
          dnb_errq_host::kind(cnt_errq.records[i]) == DNB_EK_CORRECTED &&
          location inside {addresses},
          {"record of the overflow: ", dnb_errq_host::describe(cnt_errq.records[i])});
  end
  check(overflow, "OVERFLOW stays until it is cleared");
  apb.write_ok(DNB_REG_ERRQ_POP, 32'h1 << DNB_EQPOP_CLEAR_OVERFLOW);
  cnt_errq.status(count, overflow, dropped);
  check(!overflow && dropped == 0, $sformatf("OVERFLOW %0b DROPPED %0d after CLEAR_OVERFLOW",
                                             overflow, dropped));
  apb.write_ok(DNB_REG_INT_STATUS, 32'h1 << DNB_INT_ERRQ_OVERFLOW);
  expect_irq(1'b0, "irq after ERRQ_OVERFLOW is cleared");
  apb.write_ok(DNB_REG_INT_ENABLE, 32'h0);
endtask

task automatic errq_active_code(dnb_stimulus stim, dnb_rule_t rules4[$]);
  dnb_packet_t templates[$];
  int index;
  int field;
  int layer;
  int slot;
  int popped;
  int flagged_before;
  longint upset_edge;
  longint repaired_edge;
  bit [31:0] status;
  bit [31:0] int_status;

  cnt_errq.pop_all(64, popped);
  cnt_errq.records.delete();
  apb.write_ok(DNB_REG_INT_STATUS, 32'hffff_ffff);
  scr_traffic(stim, rules4, templates);
  scr_judge.alternatives = cnt_drv;
  errq_code_upset(stim, 1'b1, 1'b1, index, field, layer, slot);
  flagged_before = sb.flagged;
  repaired_edge = -1;
  cnt_drv.stop = 1'b0;
  fork
    cnt_drv.stream(templates, 0);
    begin
      repeat (200) @(posedge clk);
      if (field >= 0) begin
        // The model's answer with the fault is expected from a little before
        // the upset, and the one without it is taken as well until the end
        dnb_model_code_fault(field, layer, 1);
        cnt_drv.alt_field = field;
        cnt_drv.alt_layer = layer;
        repeat (RESULT_LATENCY + 10) @(posedge clk);
        #1;
        dut.u_re.re_code_table[index][0] = ~dut.u_re.re_code_table[index][0];
        upset_edge = kif.cycle;
        while (repaired_edge < 0 && kif.cycle - upset_edge < 2 * SCRUB_LIMIT_CYCLES) begin
          repeat (32) @(posedge clk);
          cnt_errq.pop_all(16, popped);
          if (errq_seen_source(DNB_ES_CODE_TABLE) > 0) begin
            apb.write_ok(DNB_REG_CODE_CMD, errq_code_read(1'b1, field, layer, slot));
            apb.read_ok(DNB_REG_CODE_STATUS, status);
            if (!status[DNB_CSTAT_PARITY_ERR]) repaired_edge = kif.cycle;
          end
        end
        repeat (2 * RESULT_LATENCY) @(posedge clk);
        dnb_model_code_fault(field, layer, 0);
        cnt_drv.alt_field = -1;
        repeat (2000) @(posedge clk);
        cnt_errq.pop_all(16, popped);
      end
      cnt_drv.stop = 1'b1;
    end
  join
  drain();
  scr_judge.alternatives = null;
  check(repaired_edge >= 0, "active code table entry repaired after its record");
  $display("errq: active code table upset field %0d layer %0d slot %0d, %0d flagged results, repaired after %0d cycles, %0d code table records",
           field, layer, slot, sb.flagged - flagged_before, repaired_edge - upset_edge,
           errq_seen_source(DNB_ES_CODE_TABLE));
  check(sb.flagged - flagged_before > 100, "lookups flagged by the active code table upset");
  check(errq_seen_source(DNB_ES_CODE_TABLE) == 1 &&
        cnt_errq.seen(DNB_ES_CODE_TABLE, errq_code_location(0, field, layer, slot)) == 1,
        $sformatf("one code table record of the active entry for %0d flagged lookups, %0d seen",
                  sb.flagged - flagged_before, errq_seen_source(DNB_ES_CODE_TABLE)));
  check(repaired_edge - upset_edge <= SCRUB_LIMIT_CYCLES, $sformatf(
        "code table entry repaired after %0d cycles, limit %0d", repaired_edge - upset_edge,
        SCRUB_LIMIT_CYCLES));
  apb.read_ok(DNB_REG_INT_STATUS, int_status);
  check(int_status[DNB_INT_CODE_ERROR], "INT_STATUS.CODE_ERROR after flagged lookups");
endtask

// Code table record location: bank, field, layer and slot
function automatic int errq_code_location(int bank, int field, int layer, int slot);
  return (bank << 8) | (field << 7) | (layer << 6) | slot;
endfunction

function automatic int errq_seen_source(int src);
  int n;
  n = 0;
  foreach (cnt_errq.records[i]) if (dnb_errq_host::source(cnt_errq.records[i]) == src) n++;
  return n;
endfunction

// A parity upset in an entry of the idle or the active code bank, found
// through CODE_CMD reads of that bank
function automatic bit [31:0] errq_code_read(bit active, int field, int layer, int slot);
  return (32'(active) << DNB_CCMD_ACTIVE) | (field << DNB_CCMD_FIELD) |
         (layer << DNB_CCMD_LAYER) | slot;
endfunction

task automatic errq_code_upset(dnb_stimulus stim, bit active, bit restore, output int index,
                               output int field, output int layer, output int slot);
  bit [31:0] status;
  slot  = stim.pick(64);
  field = -1;
  layer = -1;
  for (int top = 0; top < 2 && field < 0; top++) begin
    for (int table_index = 0; table_index < 4 && field < 0; table_index++) begin
      index = top * 256 + table_index * 64 + slot;
      dut.u_re.re_code_table[index][0] = ~dut.u_re.re_code_table[index][0];
      for (int f = 0; f < 2 && field < 0; f++) begin
        for (int l = 0; l < 2 && field < 0; l++) begin
          apb.write_ok(DNB_REG_CODE_CMD, errq_code_read(active, f, l, slot));
          apb.read_ok(DNB_REG_CODE_STATUS, status);
          if (status[DNB_CSTAT_PARITY_ERR]) begin
            field = f;
            layer = l;
          end
        end
      end
      if (field < 0) dut.u_re.re_code_table[index][0] = ~dut.u_re.re_code_table[index][0];
    end
  end
  check(field >= 0, "a parity upset in the code bank is seen in CODE_STATUS");
  if (field >= 0 && restore) dut.u_re.re_code_table[index][0] = ~dut.u_re.re_code_table[index][0];
endtask

// =============================================================================
// reset_scrub
// =============================================================================
// Reset while the scrubber has found upsets and corrections may be pending,
// under traffic. The error queue must be empty after the reset, an ERRQ
// read and a held CNT_CMD must be served at the end of the sweep, no record
// of the old upsets may appear, and a new upset must still be repaired.
task automatic test_reset_scrub();
  dnb_stimulus stim;
  dnb_rule_t rules4[$];
  dnb_rule_t rules_eg[$];
  dnb_packet_t templates[$];
  int free_rows[$];
  int old_rows[$];
  int popped;
  int count;
  bit overflow;
  int dropped;
  longint start;
  longint finished;
  longint accepted;
  longint packets;
  longint bytes;
  bit [31:0] status;
  bit [31:0] int_status;
  int counted_id;

  scr_env();
  stim = new();
  shuffle_rule_ids();
  scr_load(stim, rules4, rules_eg);
  scr_free_rows(rules4.size(), free_rows);
  scr_traffic(stim, rules4, templates);

  // Upsets in FREE rows, enough to keep the scrubber repairing for several
  // hundred cycles, and traffic until the first of them is recorded
  for (int n = 0; n < 24; n++) begin
    int position;
    position = scr_free_position(stim, free_rows);
    scr_rows_taken[position] = 1;
    old_rows.push_back(position);
    row_flip(position, UPSET_VALUE, stim.pick(DNB_KEY_W));
  end
  cnt_drv.stop = 1'b0;
  fork
    begin : reset_scrub_traffic
      cnt_drv.stream(templates, 0);
    end
    begin
      start = kif.cycle;
      do begin
        cnt_errq.pop_all(4, popped);
        repeat (16) @(posedge clk);
      end while (cnt_errq.records.size() == 0 && kif.cycle - start < 2 * SCRUB_LIMIT_CYCLES);
      check(cnt_errq.records.size() > 0, "a record of the upsets before the reset");
      repeat (stim.pick(100)) @(posedge clk);
      #3;
      disable reset_scrub_traffic;
    end
  join
  counted_id = 0;
  for (int id = 0; id < 1024; id++)
    if (cnt_ledger.steps[id].size() > 0) counted_id = id;
  reset_quiet(4, "reset while the scrubber repairs");
  cnt_ledger.reset();
  cnt_drv.stop = 1'b0;

  // During the sweep: the queue reads empty at once, CNT_CMD waits
  watch_first_ready();
  fork
    sweep_key(stim, accepted);
  join_none
  @(posedge clk);
  reg_expect_read(DNB_REG_ERRQ_STATUS, 32'h0, 1'b0, "ERRQ_STATUS during the sweep");
  reg_expect_read(DNB_REG_ERRQ_DATA0, 32'h0, 1'b0, "ERRQ_DATA0 during the sweep");
  start = kif.cycle;
  cnt_host.read(counted_id, 1'b0, packets, bytes, status, start, finished);
  check(packets == 0 && bytes == 0 && status == 0, $sformatf(
        "CNT_CMD held through the sweep: rule %0d %0d packets %0d bytes status 0x%08h",
        counted_id, packets, bytes, status));
  check(finished - start > 1000, $sformatf("CNT_CMD during the sweep waited only %0d edges",
                                           finished - start));
  wait (first_ready_edge > 0);
  check(finished >= first_ready_edge - 1, $sformatf(
        "CNT_CMD written during the sweep completed on edge %0d, key_ready first high on edge %0d",
        finished, first_ready_edge));
  reg_expect_read(DNB_REG_ERRQ_STATUS, 32'h0, 1'b0, "ERRQ_STATUS after the sweep");
  wait (drv != null && drv.accepted > 0 && drv.first_accept >= 0);
  check(drv.first_accept == first_ready_edge, $sformatf(
        "key held through the sweep accepted on edge %0d, key_ready first high on edge %0d",
        drv.first_accept, first_ready_edge));
  drain();
  wait_init();
  apb.read_ok(DNB_REG_INT_STATUS, int_status);
  check(int_status == (32'h1 << DNB_INT_INIT_DONE), $sformatf("INT_STATUS 0x%08h after the reset",
                                                              int_status));

  // The old rows were swept, and their repairs leave no record
  foreach (old_rows[i]) expect_row(old_rows[i], scr_free_image(), 1'b0, DNB_ST_FREE,
                                   "row upset before the reset");
  repeat (5000) @(posedge clk);
  cnt_errq.records.delete();
  cnt_errq.pop_all(64, popped);
  check(popped == 0, $sformatf("%0d records after the reset without upsets", popped));

  // The scrubber runs again after the reset
  scr_rows_taken.delete();
  scr_upsets.delete();
  rules4.delete();
  rules_eg.delete();
  scr_load(stim, rules4, rules_eg);
  free_rows.delete();
  scr_free_rows(rules4.size(), free_rows);
  scr_traffic(stim, rules4, templates);
  for (int n = 0; n < 3; n++) begin
    int position;
    position = scr_free_position(stim, free_rows);
    scr_plan(position, UPSET_PARITY, 0, -1, 1'b0, DNB_ST_FREE, 1'b1, scr_free_image(),
             kif.cycle + 100 + stim.pick(5000), "FREE");
  end
  fork
    cnt_drv.stream(templates, 0);
    begin
      fork
        scr_apply_all();
        scr_poll_all();
      join
      cnt_drv.stop = 1'b1;
    end
  join
  drain();
  scr_judge_times("reset_scrub");
endtask
