// =============================================================================
// dnb_tests_reencode_err.svh : re-encode refusals, errors, reset and exclusion
// =============================================================================

// =============================================================================
// Tables and buffers
// =============================================================================
// Tables in buffer order: source layer 0, source layer 1, destination layer
// 0, destination layer 1. Table t is field t / 2 and layer t % 2.
localparam int RVE_TABLES       = 4;
localparam int RVE_SLOTS        = 64;
localparam int RVE_TABLE_BYTES  = 1024;
localparam int RVE_ENTRY_BYTES  = 32;
localparam int RVE_RECORD_BYTES = 128;

// Buffers take 8 KB places below 4 GB, where the rings, based above it,
// never lie
localparam bit [39:0] RVE_BUF_BASE   = 40'h00_4000_0000;
localparam int        RVE_BUF_STRIDE = 8192;
localparam int        RVE_BUF_PLACES = 8;

localparam int       RVE_TAKE_CYCLES = 200000;
localparam bit [1:0] RVE_RESP_SLVERR = 2'b10;
localparam bit [1:0] RVE_RESP_DECERR = 2'b11;

typedef struct {
  int lo[RVE_TABLES][RVE_SLOTS];
  int hi[RVE_TABLES][RVE_SLOTS];
  int count[RVE_TABLES];
} rve_tables_t;

typedef bit [DNB_RE_ENTRY_W-1:0] rve_entry_t;

rve_tables_t            rve_active;
rve_tables_t            rve_idle;
bit                     rve_idle_known;
int                     rve_buf_uses;
bit                     rve_watch_started = 1'b0;
int unsigned            rve_hits[int];

// Read fault and upset triggers
bit                     rve_fault_armed;
bit                     rve_upset_done;
int                     rve_upset_id;
bit [DNB_RT_WORD_W-1:0] rve_upset_saved;
bit [DNB_RT_WORD_W-1:0] rve_upset_word;

// Starting tables, six ranges in each layer
function automatic rve_tables_t rve_start_tables();
  rve_tables_t t;
  int ranges[RVE_TABLES][6][2] = '{
      '{'{0, 1023}, '{1024, 4095}, '{8080, 8080}, '{20000, 30000}, '{40000, 40999}, '{50000, 59999}},
      '{'{80, 80}, '{443, 443}, '{1000, 2000}, '{5000, 5999}, '{45000, 46000}, '{60000, 65535}},
      '{'{0, 0}, '{53, 53}, '{100, 199}, '{6000, 6999}, '{7000, 7999}, '{30000, 39999}},
      '{'{22, 22}, '{23, 1023}, '{1024, 1024}, '{2000, 2999}, '{40000, 40100}, '{65000, 65535}}};
  for (int i = 0; i < RVE_TABLES; i++) begin
    t.count[i] = 6;
    for (int s = 0; s < RVE_SLOTS; s++) begin
      t.lo[i][s] = s < 6 ? ranges[i][s][0] : 0;
      t.hi[i][s] = s < 6 ? ranges[i][s][1] : 0;
    end
  end
  return t;
endfunction

function automatic rve_tables_t rve_empty_tables();
  rve_tables_t t;
  for (int i = 0; i < RVE_TABLES; i++) begin
    t.count[i] = 0;
    for (int s = 0; s < RVE_SLOTS; s++) begin
      t.lo[i][s] = 0;
      t.hi[i][s] = 0;
    end
  end
  return t;
endfunction

// Slot as a bank holds it: bounds of a valid slot, zero otherwise
function automatic void rve_slot(rve_tables_t t, int table_index, int slot, output bit valid,
                                output int lo, output int hi);
  valid = slot < t.count[table_index];
  lo = valid ? t.lo[table_index][slot] : 0;
  hi = valid ? t.hi[table_index][slot] : 0;
endfunction

// Coded field on slot j of a table, code j + 1
function automatic bit [63:0] rve_coded(rve_tables_t t, int table_index, int slot);
  return port_field_word(DNB_PM_CODED, 16'(t.lo[table_index][slot]), 16'(t.hi[table_index][slot]),
                         1'(table_index % 2), 7'(slot + 1));
endfunction

function automatic void rve_code_rule_field(ref dnb_rule_t r, input rve_tables_t t,
                                           input int table_index, input int slot);
  if (table_index / 2 == 0) begin
    r.src_lo    = 16'(t.lo[table_index][slot]);
    r.src_hi    = 16'(t.hi[table_index][slot]);
    r.src_layer = table_index % 2;
    r.src_code  = slot + 1;
  end else begin
    r.dst_lo    = 16'(t.lo[table_index][slot]);
    r.dst_hi    = 16'(t.hi[table_index][slot]);
    r.dst_layer = table_index % 2;
    r.dst_code  = slot + 1;
  end
endfunction

// List entry of a rule with its present fields
function automatic rve_entry_t rve_entry(int rule_id, bit [63:0] src, bit [63:0] dst);
  rve_entry_t e;
  e = '0;
  e[DNB_REL_RULE_ID+:10] = 10'(rule_id);
  e[DNB_REL_SRC+:64]     = src;
  e[DNB_REL_DST+:64]     = dst;
  return e;
endfunction

function automatic rve_entry_t rve_entry_of(dnb_rule_t r);
  return rve_entry(int'(r.rule_id), rule_port_field(r.src_lo, r.src_hi, r.src_layer, r.src_code),
                  rule_port_field(r.dst_lo, r.dst_hi, r.dst_layer, r.dst_code));
endfunction

function automatic dnb_record_t rve_record(bit [39:0] addr, rve_tables_t t, int list_len);
  dnb_record_t rec;
  rec = '0;
  rec[DNB_CMDF_OPCODE+:4]                  = DNB_CMD_REENCODE;
  rec[DNB_CMDF_RE_BUF+:DNB_RE_BUF_W]       = addr;
  for (int i = 0; i < RVE_TABLES; i++)
    rec[DNB_CMDF_RE_COUNT+8*i+:DNB_RE_COUNT_W] = 7'(t.count[i]);
  rec[DNB_CMDF_RE_LIST_LEN+:DNB_RE_LIST_LEN_W] = 11'(list_len);
  return rec;
endfunction

// A rule of one profile with an exact protocol, so that rules of different
// protocols never overlap
function automatic dnb_rule_t rve_rule(int profile, int prio, int rule_id, int protocol);
  dnb_rule_t r;
  r = rule_any(profile, prio, rule_id, 1'b0, 32'h0001_0000 | 32'(rule_id << 2) | 32'(prio % 3));
  r.proto_value = 8'(protocol);
  r.proto_mask  = 8'h00;
  return r;
endfunction

// =============================================================================
// Environment
// =============================================================================
task automatic rve_abort(string what);
  check(0, what);
  $display("TEST FAILED: %s (%0d errors)", test_name, tb_errors);
  $finish;
endtask

// Hits per rule ID of every result
task automatic rve_watch();
  forever begin
    @(negedge clk);
    if (rif.rst_n === 1'b1 && rif.valid === 1'b1 && rif.hit === 1'b1 && rif.error === 1'b0) begin
      if (!rve_hits.exists(int'(rif.rule_id))) rve_hits[int'(rif.rule_id)] = 0;
      rve_hits[int'(rif.rule_id)]++;
    end
  end
endtask

// Profiles, bindings, a command ring with room for the buffers, the starting
// code tables made active, and traffic
task automatic rve_setup(dnb_stimulus stim, bit [15:0] binding);
  if (!rve_watch_started) begin
    rve_watch_started = 1'b1;
    fork
      rve_watch();
    join_none
  end
  rve_hits.delete();
  rve_buf_uses = 0;
  rve_active = rve_empty_tables();
  rve_idle = rve_empty_tables();
  rve_idle_known = 1'b1;
  rules_setup(binding);
  rve_load_active(rve_start_tables());
  rules_traffic_start(stim);
endtask

task automatic rve_phase(output bit phase);
  bit [31:0] status;
  apb.read_ok(DNB_REG_STATUS, status);
  phase = status[DNB_STATUS_PHASE];
endtask

// New tables into the idle bank by CODE_CMD, made active by PHASE_CTRL
task automatic rve_load_active(rve_tables_t t);
  bit old_phase;
  bit new_phase;
  ring.pause();
  rve_phase(old_phase);
  for (int i = 0; i < RVE_TABLES; i++)
    for (int s = 0; s < RVE_SLOTS; s++) begin
      bit valid;
      int lo;
      int hi;
      rve_slot(t, i, s, valid, lo, hi);
      write_code(i / 2, i % 2, s, lo, hi, valid);
    end
  apb.write_ok(DNB_REG_PHASE_CTRL, 32'h1 << DNB_PHASE_FLIP);
  rve_phase(new_phase);
  check(new_phase != old_phase, "PHASE_CTRL flip to the starting tables");
  dnb_model_code_flip();
  for (int i = 0; i < RVE_TABLES; i++)
    for (int s = 0; s < RVE_SLOTS; s++) begin
      bit valid;
      int lo;
      int hi;
      rve_slot(t, i, s, valid, lo, hi);
      dnb_model_code_entry(i / 2, i % 2, s, int'(valid), lo, hi);
    end
  rve_idle = rve_active;
  rve_idle_known = 1'b1;
  rve_active = t;
  ring.resume();
endtask

// Active bank, and the idle bank where known, read by CODE_CMD while paused.
// Slots up to two past the larger count are read.
task automatic rve_expect_banks(string what);
  int errors;
  errors = 0;
  ring.pause();
  for (int bank = 0; bank < 2; bank++) begin
    rve_tables_t t;
    if (bank == 1 && !rve_idle_known) continue;
    t = bank == 0 ? rve_active : rve_idle;
    for (int i = 0; i < RVE_TABLES; i++) begin
      int last;
      last = rve_active.count[i] > rve_idle.count[i] ? rve_active.count[i] : rve_idle.count[i];
      last = last + 2 > RVE_SLOTS ? RVE_SLOTS : last + 2;
      for (int s = 0; s < last; s++) begin
        bit valid;
        int lo;
        int hi;
        bit got_valid;
        bit got_parity;
        int got_lo;
        int got_hi;
        rve_slot(t, i, s, valid, lo, hi);
        read_code(i / 2, i % 2, s, bank == 0, got_lo, got_hi, got_valid, got_parity);
        if (got_valid != valid || got_parity || (valid && (got_lo != lo || got_hi != hi))) begin
          errors++;
          if (errors <= 4)
            check(0, $sformatf("%s: %s bank table %0d slot %0d reads valid %0b [%0d, %0d] parity %0b, expected valid %0b [%0d, %0d]",
                               what, bank == 0 ? "active" : "idle", i, s, got_valid, got_lo,
                               got_hi, got_parity, valid, lo, hi));
        end
      end
    end
  end
  if (errors > 4) check(0, $sformatf("%s: %0d code table entries differ", what, errors));
  ring.resume();
endtask

// =============================================================================
// Commands
// =============================================================================
// Buffer for the next command: tables, list and, past the list in its last
// record, copies of the first entry that the block must ignore. The ring
// host is told its extent, so that it takes its reads for buffer reads.
task automatic rve_write_buffer(rve_tables_t t, rve_entry_t list[$], output bit [39:0] addr);
  int entries;
  addr = RVE_BUF_BASE + 40'(RVE_BUF_STRIDE * (rve_buf_uses % RVE_BUF_PLACES));
  rve_buf_uses++;

  // Tables, two slots to a word
  for (int k = 0; k < RVE_TABLES * RVE_SLOTS / 2; k++) begin
    int i;
    int s;
    i = k / (RVE_SLOTS / 2);
    s = 2 * (k % (RVE_SLOTS / 2));
    axi.store.write_word(addr + 40'(8 * k), {16'(t.hi[i][s+1]), 16'(t.lo[i][s+1]),
                                             16'(t.hi[i][s]), 16'(t.lo[i][s])});
  end

  // List and the ignored rest of its last record
  entries = list.size();
  if (entries % DNB_RE_LIST_PER_RECORD != 0)
    entries += DNB_RE_LIST_PER_RECORD - entries % DNB_RE_LIST_PER_RECORD;
  for (int n = 0; n < entries; n++) begin
    rve_entry_t e;
    e = n < list.size() ? list[n] : list[0];
    for (int w = 0; w < 4; w++)
      axi.store.write_word(addr + 40'(RVE_TABLE_BYTES + RVE_ENTRY_BYTES * n + 8 * w), e[64*w+:64]);
  end
  ring.buffer_first.push_back(addr);
  ring.buffer_last.push_back(addr + 40'(RVE_BUF_STRIDE - 1));
endtask

// Completion of a REENCODE, checked by the ring host against the model, and
// whether STATUS.PHASE toggled since the command was posted
task automatic rve_take(int cmd, bit phase_before, output dnb_cpl_t c, output bit flipped);
  bit phase_after;
  ring.collect(cmd + 1, RVE_TAKE_CYCLES);
  c = ring.result[cmd];
  rve_phase(phase_after);
  flipped = phase_after != phase_before;
endtask

// Status and reason against the test's own expectation
function automatic void rve_expect(dnb_cpl_t c, bit [3:0] status, bit [7:0] reason, string what);
  check(c.status == status && c.reason == reason, $sformatf(
        "%s: status %0d reason %0d, expected %0d reason %0d", what, c.status, c.reason, status,
        reason));
endfunction

// The model's verdict on a record against the test's own expectation
function automatic void rve_model_agrees(dnb_record_t rec, bit [3:0] status, bit [7:0] reason,
                                        string what);
  int model_reason;
  int model_entries;
  int model_status;
  ring.model_buffer(rec);
  model_status = dnb_model_reencode_check(rec, model_reason, model_entries);
  check(model_status == int'(status) && model_reason == int'(reason), $sformatf(
        "%s: the model gives status %0d reason %0d, the test expects %0d reason %0d", what,
        model_status, model_reason, status, reason));
endfunction

// One REENCODE of the given tables and list. set_bits are set in the record,
// and list_len below zero gives the list's own length. The model must give
// the status and reason that the test expects before the command is posted.
task automatic rve_command(rve_tables_t t, rve_entry_t list[$], dnb_record_t set_bits, int list_len,
                          bit [3:0] status, bit [7:0] reason, string what, output int cmd,
                          output dnb_cpl_t c, output bit flipped);
  bit [39:0] addr;
  dnb_record_t rec;
  bit phase_before;
  rve_phase(phase_before);
  rve_write_buffer(t, list, addr);
  rec = rve_record(addr, t, list_len < 0 ? list.size() : list_len) | set_bits;
  rve_model_agrees(rec, status, reason, what);
  ring.post(rec, cmd);
  rve_take(cmd, phase_before, c, flipped);
endtask

// A command that must be refused. A refusal after check 2 leaves the new
// tables in the idle bank, and one by check 2 leaves them loaded only up to
// the failing slot. Nothing else may change, which the scoreboard shows for
// lookups and the bank reads for the code tables.
task automatic rve_refused(rve_tables_t t, rve_entry_t list[$], dnb_record_t set_bits, int list_len,
                          bit [3:0] status, bit [7:0] reason, bit loaded, string what);
  dnb_cpl_t c;
  bit flipped;
  int cmd;
  rve_command(t, list, set_bits, list_len, status, reason, what, cmd, c, flipped);
  rve_expect(c, status, reason, what);
  check(!flipped, {what, ": STATUS.PHASE unchanged"});
  if (loaded && reason == DNB_CR_TABLE_ORDER) begin
    rve_idle_known = 1'b0;
  end else if (loaded) begin
    rve_idle = t;
    rve_idle_known = 1'b1;
  end
  rve_expect_banks(what);
endtask

// A command that must complete with OK and flip the phase
task automatic rve_accepted(rve_tables_t t, rve_entry_t list[$], string what, output dnb_cpl_t c);
  bit flipped;
  int cmd;
  rve_command(t, list, '0, -1, DNB_CS_OK, DNB_CR_NONE, what, cmd, c, flipped);
  rve_expect(c, DNB_CS_OK, DNB_CR_NONE, what);
  check(flipped, {what, ": STATUS.PHASE toggled"});
  if (flipped) begin
    rve_idle = rve_active;
    rve_idle_known = 1'b1;
    rve_active = t;
  end
  rve_expect_banks(what);
endtask

// Rules whose new fields an accepted REENCODE gave them, for the keys
function automatic void rve_known(dnb_rule_t rules[$]);
  foreach (rules[i]) rules_known[int'(rules[i].rule_id)] = rules[i];
endfunction

// Keys built from one rule in place of the traffic, then their hits of that
// rule counted
task automatic rve_hits_of(dnb_stimulus stim, dnb_rule_t r, int count, output int unsigned hits);
  dnb_packet_t packets[$];
  int unsigned earlier;
  rules_traffic_stop();
  earlier = rve_hits.exists(int'(r.rule_id)) ? rve_hits[int'(r.rule_id)] : 0;
  for (int n = 0; n < count; n++) packets.push_back(stim.packet_from_rule(r, 1'b0));
  drv.drive(packets, 100, 16, 2);
  drain();
  hits = (rve_hits.exists(int'(r.rule_id)) ? rve_hits[int'(r.rule_id)] : 0) - earlier;
  rules_traffic_start(stim);
endtask

// Rows of the given banks that are not FREE, per rule ID, with the rows whose
// phase bit is cared for (pinned) and the rows of version 1. The odd bank
// of an IPv6 pair is left out, so that each entry counts once.
task automatic rve_scan(bit [7:0] banks, ref int rows_of[int], ref int pinned_of[int],
                       ref int version1_of[int], output int total);
  bit [31:0] meta;
  bit [31:0] mask0;
  rows_of.delete();
  pinned_of.delete();
  version1_of.delete();
  total = 0;
  ring.pause();
  for (int row = 0; row < DNB_ENTRIES; row++) begin
    int bank;
    int id;
    bank = row / DNB_ROWS;
    if (!banks[bank]) continue;
    if (cfg_bank_bind[2*bank+:2] == 2'(DNB_PROF_IPV6 + 1) && bank % 2 == 1) continue;
    apb.write_ok(DNB_REG_ENTRY_CMD, entry_cmd_word(row, DNB_ECMD_READ_ROW));
    apb.read_ok(DNB_REG_ENTRY_META, meta);
    if (meta[DNB_META_STATE+:2] == DNB_SW_FREE) continue;
    apb.read_ok(DNB_REG_ENTRY_MASK0, mask0);
    id = int'(meta[DNB_META_RULE_ID+:10]);
    if (!rows_of.exists(id)) begin
      rows_of[id] = 0;
      pinned_of[id] = 0;
      version1_of[id] = 0;
    end
    rows_of[id]++;
    if (!mask0[0]) pinned_of[id]++;
    if (meta[DNB_META_VERSION]) version1_of[id]++;
    total++;
  end
  writer.staged_known = 1'b0;
  ring.resume();
endtask

// The entries of each rule as the model holds them, in one version, with the
// phase bit don't-care, and no other rows
task automatic rve_expect_rows(bit [7:0] banks, dnb_rule_t rules[$], string what);
  int rows_of[int];
  int pinned_of[int];
  int version1_of[int];
  int total;
  int expected;
  rve_scan(banks, rows_of, pinned_of, version1_of, total);
  expected = 0;
  foreach (rules[i]) begin
    int id;
    int profile;
    int version;
    int entries;
    id = int'(rules[i].rule_id);
    if (!dnb_model_rule_state(id, profile, version, entries)) entries = 0;
    expected += entries;
    if (!rows_of.exists(id)) begin
      check(entries == 0, $sformatf("%s: rule %0d has no rows, model %0d entries", what, id, entries));
      continue;
    end
    check(rows_of[id] == entries, $sformatf("%s: rule %0d holds %0d rows, model %0d entries", what,
                                            id, rows_of[id], entries));
    check(pinned_of[id] == 0, $sformatf("%s: rule %0d has %0d rows pinned to a phase", what, id,
                                        pinned_of[id]));
    check(version1_of[id] == 0 || version1_of[id] == rows_of[id],
          $sformatf("%s: rule %0d has rows of both versions (%0d of %0d in version 1)", what, id,
                    version1_of[id], rows_of[id]));
  end
  check(total == expected, $sformatf("%s: %0d rows not FREE, the rules hold %0d entries", what,
                                     total, expected));
endtask

// =============================================================================
// Faults during a command
// =============================================================================
// An error response on the nth read burst at addr. The fault is armed once
// the read before it has ended, so that earlier reads of the address pass.
task automatic rve_fault_nth_read(bit [39:0] addr, int nth, bit [1:0] resp);
  rve_fault_armed = 1'b0;
  fork
    begin
      int seen;
      seen = 0;
      while (seen < nth - 1) begin
        @(posedge clk);
        if (axi.arvalid === 1'b1 && axi.arready === 1'b1 && axi.araddr == addr) seen++;
      end
      if (nth > 1) do @(posedge clk); while (!(axi.rvalid === 1'b1 && axi.rready === 1'b1 &&
                                               axi.rlast === 1'b1));
      axi.add_fault(1'b0, addr, addr, resp, 1);
      rve_fault_armed = 1'b1;
    end
  join_none
endtask

// Two data bits of a rule table word inverted, which SECDED cannot correct
task automatic rve_rt_upset(int rule_id);
  bit [DNB_RT_WORD_W-1:0] word;
  rve_upset_id = rule_id;
  rve_upset_saved = dut.u_rt.u_ram.mem[rule_id];
  word = rve_upset_saved;
  word[3] = ~word[3];
  word[70] = ~word[70];
  rve_upset_word = word;
  dut.u_rt.u_ram.mem[rule_id] = word;
  dnb_model_rule_table_fault(rule_id, 1);
  rve_upset_done = 1'b1;
endtask

// The word as it was, where the block has not written it since
task automatic rve_rt_restore();
  if (dut.u_rt.u_ram.mem[rve_upset_id] == rve_upset_word) dut.u_rt.u_ram.mem[rve_upset_id] = rve_upset_saved;
  else $display("%s: rule table word %0d was rewritten after the upset", test_name, rve_upset_id);
  dnb_model_rule_table_fault(rve_upset_id, 0);
endtask

// Upset of a rule table word at the nth address handshake of a read at addr
task automatic rve_upset_at_read(bit [39:0] addr, int nth, int rule_id);
  rve_upset_done = 1'b0;
  fork
    begin
      int seen;
      seen = 0;
      while (seen < nth) begin
        @(posedge clk);
        if (axi.arvalid === 1'b1 && axi.arready === 1'b1 && axi.araddr == addr) seen++;
      end
      rve_rt_upset(rule_id);
    end
  join_none
endtask

// =============================================================================
// reencode_malformed
// =============================================================================
// One refused REENCODE for each MALFORMED reason of its checks, some failing
// two checks to show the order, then the base command accepted
task automatic test_reencode_malformed();
  dnb_stimulus stim;
  rve_tables_t base;
  rve_tables_t t;
  rve_entry_t list[$];
  rve_entry_t a_new;
  rve_entry_t d_new;
  rve_entry_t e;
  rve_entry_t none[$];
  dnb_record_t bits;
  dnb_rule_t a;
  dnb_rule_t b;
  dnb_rule_t c6;
  dnb_rule_t d;
  dnb_rule_t x;
  dnb_cpl_t cpl;
  int record_bits[$];
  int free_id;
  int cmd;

  stim = new();
  shuffle_rule_ids();
  rve_setup(stim, 16'hfa55);

  // Coded rules in each table, a RANGE rule and an unrelated one
  a = rve_rule(DNB_PROF_IPV4, 5, take_rule_id(), 6);
  rve_code_rule_field(a, rve_active, 0, 1);
  b = rve_rule(DNB_PROF_IPV4, 6, take_rule_id(), 17);
  rve_code_rule_field(b, rve_active, 3, 1);
  c6 = rve_rule(DNB_PROF_IPV6, 7, take_rule_id(), 6);
  rve_code_rule_field(c6, rve_active, 0, 3);
  d = rve_rule(DNB_PROF_EGRESS, 8, take_rule_id(), 17);
  d.src_lo = 16'd100;
  d.src_hi = 16'd200;
  x = rve_rule(DNB_PROF_IPV4, 9, take_rule_id(), 1);
  rve_code_rule_field(x, rve_active, 2, 2);
  rules_command(DNB_CMD_INSERT, a, cmd);
  rules_expect(cmd, DNB_CS_OK, DNB_CR_NONE, "coded IPv4 rule A");
  rules_command(DNB_CMD_INSERT, b, cmd);
  rules_expect(cmd, DNB_CS_OK, DNB_CR_NONE, "coded IPv4 rule B");
  rules_command(DNB_CMD_INSERT, c6, cmd);
  rules_expect(cmd, DNB_CS_OK, DNB_CR_NONE, "coded IPv6 rule C");
  rules_command(DNB_CMD_INSERT, d, cmd);
  rules_expect(cmd, DNB_CS_OK, DNB_CR_NONE, "egress RANGE rule D");
  rules_command(DNB_CMD_INSERT, x, cmd);
  rules_expect(cmd, DNB_CS_OK, DNB_CR_NONE, "coded IPv4 rule X");
  free_id = take_rule_id();

  // Base: slot 1 of source layer 0 widens, so A must be listed. D turns
  // CODED. Slots past a count hold words that the block must ignore.
  base = rve_active;
  base.hi[0][1] = 5000;
  base.lo[1][6] = 9;
  base.hi[1][6] = 12;
  base.lo[2][7] = 700;
  base.hi[2][7] = 600;
  a_new = rve_entry(int'(a.rule_id), rve_coded(base, 0, 1), rule_port_field(a.dst_lo, a.dst_hi,
                   a.dst_layer, a.dst_code));
  d_new = rve_entry(int'(d.rule_id), rve_coded(base, 0, 4), rule_port_field(d.dst_lo, d.dst_hi,
                   d.dst_layer, d.dst_code));
  list = '{a_new, d_new};

  // Check 1, reserved bits of the record
  record_bits = '{8, 20, 40, 47, DNB_CMDF_RE_BUF + 3, DNB_CMDF_RE_BUF + 45,
                  DNB_CMDF_RE_COUNT + 7, DNB_CMDF_RE_COUNT + 31, DNB_CMDF_RE_COUNT + 45,
                  192, 600, DNB_CMD_W - 1};
  foreach (record_bits[i]) begin
    bits = '0;
    bits[record_bits[i]] = 1'b1;
    rve_refused(base, list, bits, -1, DNB_CS_MALFORMED, DNB_CR_RESERVED, 1'b0,
               $sformatf("record bit %0d", record_bits[i]));
  end

  // Check 1, sizes
  t = base;
  t.count[3] = 65;
  rve_refused(t, list, '0, -1, DNB_CS_MALFORMED, DNB_CR_SIZE, 1'b0, "COUNT_DST1 65");
  rve_refused(base, list, '0, 1025, DNB_CS_MALFORMED, DNB_CR_SIZE, 1'b0, "LIST_LEN 1025");

  // Check 2
  t = base;
  t.lo[2][3] = 7000;
  t.hi[2][3] = 6999;
  rve_refused(t, list, '0, -1, DNB_CS_MALFORMED, DNB_CR_TABLE_ORDER, 1'b1, "LO above HI in a slot");
  t = base;
  t.lo[1][2] = t.hi[1][1];
  rve_refused(t, list, '0, -1, DNB_CS_MALFORMED, DNB_CR_TABLE_ORDER, 1'b1,
             "LO equal to the previous slot's HI");
  t = base;
  t.lo[3][5] = 40100;
  e = a_new;
  e[DNB_REL_RULE_ID+12] = 1'b1;
  rve_refused(t, '{e}, '0, -1, DNB_CS_MALFORMED, DNB_CR_TABLE_ORDER, 1'b1,
             "overlapping slots before a reserved list bit");

  // Check 3
  e = a_new;
  e[DNB_REL_RULE_ID+10] = 1'b1;
  rve_refused(base, '{e, d_new}, '0, -1, DNB_CS_MALFORMED, DNB_CR_RESERVED, 1'b1, "E0 bit 10");
  e = a_new;
  e[3*64+5] = 1'b1;
  rve_refused(base, '{d_new, e}, '0, -1, DNB_CS_MALFORMED, DNB_CR_RESERVED, 1'b1, "E3 bit 5");
  e = a_new;
  e[DNB_REL_SRC+34] = 1'b1;
  rve_refused(base, '{e}, '0, -1, DNB_CS_MALFORMED, DNB_CR_RESERVED, 1'b1, "E1 bit 34");
  e = a_new;
  e[DNB_REL_DST+63] = 1'b1;
  rve_refused(base, '{e}, '0, -1, DNB_CS_MALFORMED, DNB_CR_RESERVED, 1'b1, "E2 bit 63");

  // Check 5
  e = rve_entry(free_id, rve_coded(base, 0, 1), 64'h0);
  rve_refused(base, '{a_new, e}, '0, -1, DNB_CS_MALFORMED, DNB_CR_LIST_UNKNOWN, 1'b1,
             "rule ID not in use");
  e[DNB_REL_SRC+DNB_PF_MODE+:2] = DNB_PM_BAD;
  rve_refused(base, '{e, a_new}, '0, -1, DNB_CS_MALFORMED, DNB_CR_LIST_UNKNOWN, 1'b1,
             "unknown rule ID before MODE 3");

  // Check 6
  rve_refused(base, '{a_new, d_new, a_new}, '0, -1, DNB_CS_MALFORMED, DNB_CR_LIST_REPEAT, 1'b1,
             "A listed twice");

  // Check 7
  e = a_new;
  e[DNB_REL_DST+DNB_PF_MODE+:2] = DNB_PM_BAD;
  rve_refused(base, '{e}, '0, -1, DNB_CS_MALFORMED, DNB_CR_FIELD_MODE, 1'b1, "MODE 3");
  e = rve_entry(int'(a.rule_id), rve_coded(base, 0, 1),
               port_field_word(DNB_PM_RANGE, 16'd9, 16'd8, 1'b0, 7'd0));
  rve_refused(base, '{e}, '0, -1, DNB_CS_MALFORMED, DNB_CR_RANGE_ORDER, 1'b1,
             "RANGE with LO above HI");
  e = rve_entry(int'(a.rule_id), port_field_word(DNB_PM_CODED, 16'd5000, 16'd1024, 1'b0, 7'd2),
               64'h0);
  rve_refused(base, '{e}, '0, -1, DNB_CS_MALFORMED, DNB_CR_RANGE_ORDER, 1'b1,
             "CODED with LO above HI");

  // Check 8
  e = rve_entry(int'(c6.rule_id), port_field_word(DNB_PM_CODED, 16'd80, 16'd80, 1'b1, 7'd1),
               64'h0);
  rve_refused(base, '{a_new, e}, '0, -1, DNB_CS_MALFORMED, DNB_CR_LAYER, 1'b1,
             "IPv6 rule coded in layer 1");
  e = rve_entry(int'(a.rule_id), port_field_word(DNB_PM_CODED, 16'd1024, 16'd5000, 1'b0, 7'd0),
               64'h0);
  rve_refused(base, '{e}, '0, -1, DNB_CS_MALFORMED, DNB_CR_CODE, 1'b1, "CODE 0");
  e = rve_entry(int'(a.rule_id), port_field_word(DNB_PM_CODED, 16'd1024, 16'd5000, 1'b0, 7'd65),
               64'h0);
  rve_refused(base, '{e}, '0, -1, DNB_CS_MALFORMED, DNB_CR_CODE, 1'b1, "CODE 65");

  // Check 9
  e = rve_entry(int'(a.rule_id), port_field_word(DNB_PM_CODED, 16'd1024, 16'd4095, 1'b0, 7'd2),
               64'h0);
  rve_refused(base, '{e, rve_entry(free_id, 64'h0, 64'h0)}, '0, -1, DNB_CS_MALFORMED,
             DNB_CR_CODE_TABLE, 1'b1, "old range of a changed slot, before an unknown rule ID");
  e = rve_entry(int'(a.rule_id), port_field_word(DNB_PM_CODED, 16'd9, 16'd12, 1'b1, 7'd7), 64'h0);
  rve_refused(base, '{e}, '0, -1, DNB_CS_MALFORMED, DNB_CR_CODE_TABLE, 1'b1,
             "slot past the count, holding a word");

  // Check 10
  rve_refused(base, '{d_new}, '0, -1, DNB_CS_MALFORMED, DNB_CR_LIST_MISSING, 1'b1,
             "A left out");
  rve_refused(base, none, '0, -1, DNB_CS_MALFORMED, DNB_CR_LIST_MISSING, 1'b1, "empty list");
  t = base;
  t.count[3] = 1;
  rve_refused(t, '{a_new}, '0, -1, DNB_CS_MALFORMED, DNB_CR_LIST_MISSING, 1'b1,
             "B's slot turned invalid");

  // The base command, then the new fields in force
  rve_accepted(base, list, "base REENCODE after the refusals", cpl);
  rve_code_rule_field(a, base, 0, 1);
  rve_code_rule_field(d, base, 0, 4);
  rve_known('{a, d});
  rules_traffic_stop();
  sb.settle();
  rules_report("reencode_malformed");
endtask

// =============================================================================
// review_r3
// =============================================================================
// Both A's and B's codes change. A list that names A twice and leaves B out
// is refused, and so is one that leaves B out. B keeps matching.
task automatic test_review_r3();
  dnb_stimulus stim;
  rve_tables_t t;
  dnb_rule_t a;
  dnb_rule_t b;
  dnb_rule_t other;
  dnb_cpl_t cpl;
  rve_entry_t a_new;
  rve_entry_t b_new;
  int unsigned hits;
  int cmd;

  stim = new();
  shuffle_rule_ids();
  rve_setup(stim, 16'hfa55);
  a = rve_rule(DNB_PROF_IPV4, 3, take_rule_id(), 6);
  rve_code_rule_field(a, rve_active, 0, 1);
  b = rve_rule(DNB_PROF_IPV4, 4, take_rule_id(), 17);
  rve_code_rule_field(b, rve_active, 3, 1);
  other = rve_rule(DNB_PROF_IPV4, 9, take_rule_id(), 17);
  other.dst_lo = 16'd20;
  other.dst_hi = 16'd2000;
  rules_command(DNB_CMD_INSERT, a, cmd);
  rules_expect(cmd, DNB_CS_OK, DNB_CR_NONE, "coded rule A");
  rules_command(DNB_CMD_INSERT, b, cmd);
  rules_expect(cmd, DNB_CS_OK, DNB_CR_NONE, "coded rule B");
  rules_command(DNB_CMD_INSERT, other, cmd);
  rules_expect(cmd, DNB_CS_OK, DNB_CR_NONE, "RANGE rule under B");

  t = rve_active;
  t.hi[0][1] = 5000;
  t.hi[3][1] = 1000;
  a_new = rve_entry(int'(a.rule_id), rve_coded(t, 0, 1), 64'h0);
  b_new = rve_entry(int'(b.rule_id), 64'h0, rve_coded(t, 3, 1));
  rve_refused(t, '{a_new, a_new}, '0, -1, DNB_CS_MALFORMED, DNB_CR_LIST_REPEAT, 1'b1,
             "A twice, B left out");
  rve_hits_of(stim, b, 200, hits);
  check(hits > 0, "B matches after the refused list that repeats A");
  rve_refused(t, '{a_new}, '0, -1, DNB_CS_MALFORMED, DNB_CR_LIST_MISSING, 1'b1, "B left out");
  rve_hits_of(stim, b, 200, hits);
  check(hits > 0, "B matches after the refused list that leaves it out");

  // Both listed, both take their new ranges
  rve_accepted(t, '{b_new, a_new}, "A and B listed", cpl);
  rve_code_rule_field(a, t, 0, 1);
  rve_code_rule_field(b, t, 3, 1);
  rve_known('{a, b});
  rve_hits_of(stim, b, 200, hits);
  check(hits > 0, "B matches with its new range");
  rules_traffic_stop();
  sb.settle();
  rules_report("review_r3");
endtask

// =============================================================================
// review_r6_reencode
// =============================================================================
// The IPv6 key carries layer 0 only, so an IPv6 rule listed with a field
// coded in layer 1 is refused, while an IPv4 rule may move to layer 1
task automatic test_review_r6_reencode();
  dnb_stimulus stim;
  rve_tables_t t;
  dnb_rule_t c6;
  dnb_rule_t r4;
  dnb_cpl_t cpl;
  rve_entry_t e;
  int cmd;

  stim = new();
  shuffle_rule_ids();
  rve_setup(stim, 16'hfa55);
  c6 = rve_rule(DNB_PROF_IPV6, 5, take_rule_id(), 6);
  rve_code_rule_field(c6, rve_active, 0, 3);
  r4 = rve_rule(DNB_PROF_IPV4, 5, take_rule_id(), 6);
  rve_code_rule_field(r4, rve_active, 0, 2);
  rules_command(DNB_CMD_INSERT, c6, cmd);
  rules_expect(cmd, DNB_CS_OK, DNB_CR_NONE, "IPv6 rule coded in layer 0");
  rules_command(DNB_CMD_INSERT, r4, cmd);
  rules_expect(cmd, DNB_CS_OK, DNB_CR_NONE, "IPv4 rule coded in layer 0");
  t = rve_active;

  e = rve_entry(int'(c6.rule_id), rve_coded(t, 1, 0), 64'h0);
  rve_refused(t, '{e}, '0, -1, DNB_CS_MALFORMED, DNB_CR_LAYER, 1'b1,
             "IPv6 source field coded in layer 1");
  e = rve_entry(int'(c6.rule_id), rve_coded(t, 0, 3), rve_coded(t, 3, 0));
  rve_refused(t, '{e}, '0, -1, DNB_CS_MALFORMED, DNB_CR_LAYER, 1'b1,
             "IPv6 destination field coded in layer 1");
  e = rve_entry(int'(c6.rule_id), port_field_word(DNB_PM_CODED, 16'd80, 16'd80, 1'b1, 7'd0),
               64'h0);
  rve_refused(t, '{e}, '0, -1, DNB_CS_MALFORMED, DNB_CR_LAYER, 1'b1, "layer 1 before CODE 0");
  e = rve_entry(int'(c6.rule_id), port_field_word(DNB_PM_CODED, 16'd81, 16'd90, 1'b1, 7'd1),
               64'h0);
  rve_refused(t, '{e}, '0, -1, DNB_CS_MALFORMED, DNB_CR_LAYER, 1'b1,
             "layer 1 before a range other than the table's");

  // The IPv4 rule moves to layer 1 and the IPv6 rule stays in layer 0
  e = rve_entry(int'(r4.rule_id), rve_coded(t, 1, 0), 64'h0);
  rve_accepted(t, '{e}, "IPv4 rule moved to layer 1", cpl);
  check(cpl.entries == 1, $sformatf("ENTRIES %0d for one coded rule", cpl.entries));
  rve_code_rule_field(r4, t, 1, 0);
  rve_known('{r4});
  rules_traffic_stop();
  sb.settle();
  rules_report("review_r6_reencode");
endtask

// =============================================================================
// review_r9
// =============================================================================
// Four coded rules of 30 entries and fillers take 230 of 256 IPv4 rows. One
// range changes, so only its rule is listed and needs 30 rows: TABLE_FULL
// with 26 free, OK once 34 are free.
task automatic test_review_r9();
  dnb_stimulus stim;
  rve_tables_t t;
  dnb_rule_t coded[$];
  dnb_rule_t fillers[$];
  dnb_rule_t all[$];
  dnb_record_t rec;
  dnb_cpl_t cpl;
  rve_entry_t e;
  bit [39:0] addr;
  int required[1024];
  int needed;
  int cmd;

  stim = new();
  shuffle_rule_ids();
  rve_setup(stim, 16'h0005);

  // Coded source, 30 prefixes of [1, 65534] on the destination
  for (int k = 0; k < 4; k++) begin
    dnb_rule_t r;
    r = rve_rule(DNB_PROF_IPV4, 10 + k, take_rule_id(), 100 + k);
    rve_code_rule_field(r, rve_active, 0, k);
    r.dst_lo = 16'd1;
    r.dst_hi = 16'd65534;
    rules_command(DNB_CMD_INSERT, r, cmd);
    rules_expect(cmd, DNB_CS_OK, DNB_CR_NONE, $sformatf("coded rule %0d of 30 entries", k));
    coded.push_back(r);
  end
  for (int k = 0; k < 8; k++) begin
    dnb_rule_t r;
    r = rve_rule(DNB_PROF_IPV4, 20 + k, take_rule_id(), 110 + k);
    r.dst_lo = 16'd1;
    r.dst_hi = k < 3 ? 16'd65534 : 16'd6;
    rules_command(DNB_CMD_INSERT, r, cmd);
    rules_expect(cmd, DNB_CS_OK, DNB_CR_NONE, $sformatf("filler %0d", k));
    fillers.push_back(r);
  end
  check(dnb_model_free_rows(DNB_PROF_IPV4) == 26,
        $sformatf("%0d free IPv4 rows, 26 intended", dnb_model_free_rows(DNB_PROF_IPV4)));

  // The third coded range widens. Only its rule must be listed.
  t = rve_active;
  t.hi[0][2] = 8090;
  e = rve_entry(int'(coded[2].rule_id), rve_coded(t, 0, 2),
               port_field_word(DNB_PM_RANGE, 16'd1, 16'd65534, 1'b0, 7'd0));
  rve_write_buffer(t, '{e}, addr);
  rec = rve_record(addr, t, 1);
  ring.model_buffer(rec);
  needed = dnb_model_re_required(rec, required);
  check(needed == 1 && required[0] == int'(coded[2].rule_id),
        $sformatf("%0d rules must be listed, the first %0d, expected rule %0d only", needed,
                  required[0], coded[2].rule_id));
  rve_refused(t, '{e}, '0, -1, DNB_CS_TABLE_FULL, DNB_CR_NONE, 1'b1, "30 new entries, 26 rows free");
  all = coded;
  foreach (fillers[i]) all.push_back(fillers[i]);
  rve_expect_rows(8'h03, all, "after TABLE_FULL");

  // Two fillers of four entries deleted, 34 rows free
  for (int k = 3; k < 5; k++) begin
    rules_command(DNB_CMD_DELETE, fillers[k], cmd);
    rules_expect(cmd, DNB_CS_OK, DNB_CR_NONE, "delete of a filler");
    rules_known.delete(int'(fillers[k].rule_id));
  end
  rve_accepted(t, '{e}, "30 new entries, 34 rows free", cpl);
  check(cpl.entries == 30, $sformatf("ENTRIES %0d, 30 expected", cpl.entries));
  rve_code_rule_field(coded[2], t, 0, 2);
  rve_known('{coded[2]});
  rve_expect_rows(8'h03, all, "after the accepted REENCODE");
  check(dnb_model_free_rows(DNB_PROF_IPV4) == 34, "old entries retired");
  rules_traffic_stop();
  sb.settle();
  rules_report("review_r9");
endtask

// =============================================================================
// reencode_axi_error
// =============================================================================
// Rules for the error tests: A of 30 entries with a coded source, B with a
// coded destination and three unchanged rules that are listed as well, so
// that the list takes two records
task automatic rve_error_rules(ref dnb_rule_t rules[$]);
  int cmd;
  dnb_rule_t r;
  rules.delete();
  r = rve_rule(DNB_PROF_IPV4, 3, take_rule_id(), 6);
  rve_code_rule_field(r, rve_active, 0, 1);
  r.dst_lo = 16'd1;
  r.dst_hi = 16'd65534;
  rules.push_back(r);
  r = rve_rule(DNB_PROF_IPV4, 4, take_rule_id(), 17);
  rve_code_rule_field(r, rve_active, 3, 1);
  rules.push_back(r);
  for (int k = 0; k < 3; k++) begin
    r = rve_rule(k == 2 ? DNB_PROF_EGRESS : DNB_PROF_IPV4, 20 + k, take_rule_id(), 40 + k);
    r.src_lo = 16'(1000 * k);
    r.src_hi = 16'(1000 * k + 999);
    rules.push_back(r);
  end
  foreach (rules[i]) begin
    rules_command(DNB_CMD_INSERT, rules[i], cmd);
    rules_expect(cmd, DNB_CS_OK, DNB_CR_NONE, $sformatf("rule %0d for the error cases", i));
  end
endtask

// New tables for the rules: A's and B's slots widen by the given amount
function automatic rve_tables_t rve_error_tables(rve_tables_t from, int widen);
  rve_tables_t t;
  t = from;
  t.hi[0][1] = 4095 + widen;
  t.hi[3][1] = 1023 - widen;
  return t;
endfunction

function automatic void rve_error_list(rve_tables_t t, dnb_rule_t rules[$], ref rve_entry_t list[$],
                                      ref dnb_rule_t updated[$]);
  list.delete();
  updated = rules;
  rve_code_rule_field(updated[0], t, 0, 1);
  rve_code_rule_field(updated[1], t, 3, 1);
  foreach (updated[i]) list.push_back(rve_entry_of(updated[i]));
endfunction

task automatic rve_ring_error(bit [1:0] channel, bit [1:0] resp, int ring_index, bit [39:0] addr,
                             string what);
  bit [31:0] info;
  bit [31:0] lo;
  bit [31:0] hi;
  bit [31:0] expected;
  expected = '0;
  expected[DNB_RERR_CHANNEL+:2] = channel;
  expected[DNB_RERR_RESP+:2]    = resp;
  expected[DNB_RERR_INDEX+:10]  = 10'(ring_index);
  apb.read_ok(DNB_REG_RING_ERR_INFO, info);
  apb.read_ok(DNB_REG_RING_ERR_ADDR_LO, lo);
  apb.read_ok(DNB_REG_RING_ERR_ADDR_HI, hi);
  check(info == expected, $sformatf("%s: RING_ERR_INFO 0x%08h, expected 0x%08h", what, info,
                                    expected));
  check({hi[7:0], lo} == addr && hi[31:8] == '0, $sformatf(
        "%s: RING_ERR_ADDR 0x%02h_%08h, expected 0x%010h", what, hi, lo, addr));
endtask

// Poll RING_STATUS until the rings halt. A completion of the command instead
// ends the test, since the error cases that follow depend on the halt.
task automatic rve_wait_halted(int cmd, string what);
  bit [31:0] state;
  longint start;
  start = kif.cycle;
  do begin
    ring_status(state);
    if (!state[DNB_RSTAT_HALTED] && ring.completion_ready()) begin
      dnb_cpl_t c;
      c = cpl_fields(ring.cpl_word(ring.cpl_cons));
      rve_abort($sformatf("%s: command %0d completed with status %0d reason %0d and the rings did not halt",
                         what, cmd, c.status, c.reason));
    end
    if (kif.cycle - start > RVE_TAKE_CYCLES)
      rve_abort($sformatf("%s: rings not halted after %0d cycles", what, RVE_TAKE_CYCLES));
  end while (!state[DNB_RSTAT_HALTED]);
endtask

task automatic test_reencode_axi_error();
  dnb_stimulus stim;
  rve_tables_t t;
  dnb_rule_t rules[$];
  dnb_rule_t updated[$];
  rve_entry_t list[$];
  dnb_record_t rec;
  dnb_cpl_t c;
  bit [39:0] addr;
  bit [39:0] fail_addr;
  bit [31:0] data;
  bit phase_before;
  bit phase_now;
  bit flipped;
  longint flip_seen;
  bit halted_seen;
  int reads_after_flip;
  int cpl_slot;
  int cmd;

  stim = new();
  shuffle_rule_ids();
  rve_setup(stim, 16'hf005);
  apb.write_ok(DNB_REG_INT_ENABLE, 32'h1 << DNB_INT_RING_ERROR);
  rve_error_rules(rules);

  // Error on the second read of the second list record, while the entries
  // of the first record are written
  t = rve_error_tables(rve_active, 500);
  rve_error_list(t, rules, list, updated);
  rve_phase(phase_before);
  rve_write_buffer(t, list, addr);
  fail_addr = addr + 40'(RVE_TABLE_BYTES + RVE_RECORD_BYTES);
  rve_fault_nth_read(fail_addr, 2, RVE_RESP_SLVERR);
  rec = rve_record(addr, t, list.size());
  rve_model_agrees(rec, DNB_CS_OK, DNB_CR_NONE, "REENCODE as posted");
  ring.post(rec, cmd);
  rve_wait_halted(cmd, "buffer read error");
  check(rve_fault_armed, "the second read of the second list record was issued");
  rve_ring_error(2'd2, RVE_RESP_SLVERR, ring.index[cmd], fail_addr, "buffer read error");
  apb.read_ok(DNB_REG_INT_STATUS, data);
  check(data[DNB_INT_RING_ERROR] && rif.irq === 1'b1, "RING_ERROR and irq after the buffer read error");
  ring_expect_quiet(600, "halted after the buffer read error");
  check(!ring.completion_ready(), "no completion while halted");
  rve_phase(phase_now);
  check(phase_now == phase_before, "STATUS.PHASE unchanged after the buffer read error");

  // The completion after RESTART, and the rollback
  apb.write_ok(DNB_REG_INT_STATUS, 32'h1 << DNB_INT_RING_ERROR);
  apb.write_ok(DNB_REG_RING_CTRL, 32'h1 << DNB_RCTRL_RESTART);
  rve_take(cmd, phase_before, c, flipped);
  rve_expect(c, DNB_CS_BUS_ERROR, DNB_CR_NONE, "buffer read error before the flip");
  check(!flipped, "no flip after the buffer read error");
  rve_idle_known = 1'b0;
  rve_expect_banks("after the buffer read error");
  rve_expect_rows(8'hc3, rules, "rolled back after the buffer read error");

  // The same command without the error
  rve_accepted(t, list, "REENCODE after the rollback", c);
  rve_known(updated);
  rules = updated;
  rve_expect_rows(8'hc3, rules, "after the REENCODE that followed the rollback");

  // Error on the completion write after the flip. No buffer read may follow
  // the flip, as far as STATUS polls can place it.
  t = rve_error_tables(rve_active, 700);
  rve_error_list(t, rules, list, updated);
  cpl_slot = ring.cpl_cons;
  axi.add_fault(1'b1, ring.cpl_base + 40'(DNB_CPL_BYTES * cpl_slot),
                ring.cpl_base + 40'(DNB_CPL_BYTES * cpl_slot), RVE_RESP_DECERR, 1);
  rve_phase(phase_before);
  rve_write_buffer(t, list, addr);
  rec = rve_record(addr, t, list.size());
  rve_model_agrees(rec, DNB_CS_OK, DNB_CR_NONE, "REENCODE as posted");
  ring.post(rec, cmd);
  flip_seen = -1;
  reads_after_flip = 0;
  halted_seen = 1'b0;
  fork
    begin
      bit [31:0] state;
      longint start;
      start = kif.cycle;
      do begin
        rve_phase(phase_now);
        if (phase_now != phase_before && flip_seen < 0) flip_seen = kif.cycle;
        ring_status(state);
        if (!state[DNB_RSTAT_HALTED] && ring.completion_ready()) begin
          c = cpl_fields(ring.cpl_word(ring.cpl_cons));
          rve_abort($sformatf("completion write error: command %0d completed with status %0d reason %0d",
                             cmd, c.status, c.reason));
        end
        if (kif.cycle - start > RVE_TAKE_CYCLES)
          rve_abort($sformatf("completion write error: rings not halted after %0d cycles",
                             RVE_TAKE_CYCLES));
      end while (!state[DNB_RSTAT_HALTED]);
      halted_seen = 1'b1;
    end
    begin
      while (!halted_seen) begin
        @(posedge clk);
        if (flip_seen >= 0 && axi.arvalid === 1'b1 && axi.arready === 1'b1 &&
            axi.araddr >= addr && axi.araddr < addr + 40'(RVE_BUF_STRIDE))
          reads_after_flip++;
      end
    end
  join
  rve_ring_error(2'd1, RVE_RESP_DECERR, cpl_slot, ring.cpl_base + 40'(DNB_CPL_BYTES * cpl_slot),
                "completion write error");
  rve_phase(phase_now);
  check(phase_now != phase_before, "STATUS.PHASE toggled before the completion write");
  check(flip_seen >= 0, "the flip was seen by a STATUS poll");
  check(reads_after_flip == 0, $sformatf("%0d buffer reads after the flip", reads_after_flip));
  ring_expect_quiet(600, "halted after the completion write error");
  apb.write_ok(DNB_REG_INT_STATUS, 32'h1 << DNB_INT_RING_ERROR);
  apb.write_ok(DNB_REG_RING_CTRL, 32'h1 << DNB_RCTRL_RESTART);
  rve_take(cmd, phase_before, c, flipped);
  rve_expect(c, DNB_CS_OK, DNB_CR_NONE, "completion written again after RESTART");
  check(flipped, "REENCODE took effect although its completion write failed");
  if (flipped) begin
    rve_idle = rve_active;
    rve_idle_known = 1'b1;
    rve_active = t;
  end
  rve_expect_banks("after the completion write error");
  rve_known(updated);
  rules = updated;
  rve_expect_rows(8'hc3, rules, "after the completion write error");
  ring.check_cpl_prod();

  // DELETE removes every listed rule, which needs the rule table current
  foreach (rules[i]) begin
    rules_command(DNB_CMD_DELETE, rules[i], cmd);
    rules_expect(cmd, DNB_CS_OK, DNB_CR_NONE, $sformatf("DELETE of listed rule %0d", i));
    rules_known.delete(int'(rules[i].rule_id));
  end
  rve_expect_rows(8'hc3, rules, "after the DELETEs");
  apb.write_ok(DNB_REG_INT_ENABLE, 32'h0);
  apb.write_ok(DNB_REG_INT_STATUS, 32'h3ff);
  rules_traffic_stop();
  sb.settle();
  rules_report("reencode_axi_error");
endtask

// =============================================================================
// reencode_uncorrectable
// =============================================================================
// An uncorrectable rule table word of a listed rule, found by check 4 before
// anything is written, and found once the entries of earlier list entries
// have been written, which rolls them back
task automatic test_reencode_uncorrectable();
  dnb_stimulus stim;
  rve_tables_t t;
  dnb_rule_t rules[$];
  dnb_rule_t updated[$];
  dnb_rule_t b;
  rve_entry_t list[$];
  dnb_record_t rec;
  dnb_cpl_t c;
  bit [39:0] addr;
  bit phase_before;
  bit flipped;
  int cmd;

  stim = new();
  shuffle_rule_ids();
  rve_setup(stim, 16'hf005);
  rve_error_rules(rules);
  t = rve_error_tables(rve_active, 500);
  rve_error_list(t, rules, list, updated);

  // Check 4, upset before the command
  rve_rt_upset(int'(rules[1].rule_id));
  rve_refused(t, list, '0, -1, DNB_CS_UNCORRECTABLE, DNB_CR_NONE, 1'b1,
             "listed rule with an uncorrectable rule table word");
  rve_rt_restore();
  rve_expect_rows(8'hc3, rules, "after the refusal by check 4");

  // B last in the list, its word upset when the list is read the second time
  b = updated[1];
  updated.delete(1);
  updated.push_back(b);
  list.delete();
  foreach (updated[i]) list.push_back(rve_entry_of(updated[i]));
  rve_phase(phase_before);
  rve_write_buffer(t, list, addr);
  rve_upset_at_read(addr + 40'(RVE_TABLE_BYTES), 2, int'(b.rule_id));
  rec = rve_record(addr, t, list.size());
  rve_model_agrees(rec, DNB_CS_OK, DNB_CR_NONE, "REENCODE as posted");
  ring.post(rec, cmd);
  rve_take(cmd, phase_before, c, flipped);
  check(rve_upset_done, "the second read of the first list record was issued");
  rve_expect(c, DNB_CS_UNCORRECTABLE, DNB_CR_NONE, "rule table word upset after the checks");
  check(!flipped, "no flip after the uncorrectable word");
  rve_idle_known = 1'b0;
  rve_expect_banks("after the uncorrectable word");
  rve_expect_rows(8'hc3, rules, "rolled back after the uncorrectable word");
  if (rve_upset_done) rve_rt_restore();

  // The same command once the word is good
  rve_accepted(t, list, "REENCODE after the word was restored", c);
  rve_known(updated);
  rve_expect_rows(8'hc3, updated, "after the accepted REENCODE");
  rules_traffic_stop();
  sb.settle();
  rules_report("reencode_uncorrectable");
endtask

// =============================================================================
// reencode_reset
// =============================================================================
// Reset while a REENCODE runs, a STATUS read started in the first cycle after
// the reset, a key held through the sweep, and then a fresh start
task automatic test_reencode_reset();
  dnb_stimulus stim;
  rve_tables_t t;
  dnb_rule_t a;
  dnb_rule_t rules[$];
  rve_entry_t list[$];
  dnb_record_t rec;
  dnb_cpl_t c;
  bit [39:0] addr;
  bit [31:0] data;
  bit slverr;
  bit phase;
  longint accepted;
  longint apb_start;
  longint seen;
  int bad;
  int cmd;

  stim = new();
  shuffle_rule_ids();
  rve_setup(stim, 16'h0005);
  a = rve_rule(DNB_PROF_IPV4, 3, take_rule_id(), 6);
  rve_code_rule_field(a, rve_active, 0, 1);
  a.dst_lo = 16'd1;
  a.dst_hi = 16'd65534;
  rules_command(DNB_CMD_INSERT, a, cmd);
  rules_expect(cmd, DNB_CS_OK, DNB_CR_NONE, "rule of 30 entries");
  t = rve_active;
  t.hi[0][1] = 6000;
  rve_code_rule_field(a, t, 0, 1);
  list = '{rve_entry_of(a)};
  rve_write_buffer(t, list, addr);
  rec = rve_record(addr, t, 1);
  rve_model_agrees(rec, DNB_CS_OK, DNB_CR_NONE, "REENCODE as posted");
  ring.post(rec, cmd);

  // Reset some time after the first buffer read
  seen = -1;
  while (seen < 0) begin
    @(posedge clk);
    if (axi.arvalid === 1'b1 && axi.arready === 1'b1 && axi.araddr == addr) seen = kif.cycle;
    if (sb.fetch_at[cmd] >= 0 && kif.cycle > sb.fetch_at[cmd] + 20000)
      rve_abort("no read of the REENCODE buffer within 20,000 cycles of the fetch");
    if (ring.completion_ready()) begin
      c = cpl_fields(ring.cpl_word(ring.cpl_cons));
      rve_abort($sformatf("the REENCODE completed with status %0d reason %0d before its buffer was read",
                         c.status, c.reason));
    end
  end
  repeat (50 + stim.pick(600)) @(posedge clk);
  check(!ring.completion_ready(), "the REENCODE still runs at the reset");
  rules_stop = 1'b1;
  wait (!rules_running);
  rst_n = 1'b0;
  apb.idle();
  bad = 0;
  for (int n = 0; n < 6; n++) begin
    @(posedge clk);
    if (n == 5) rst_n <= 1'b1;
    #1;
    if (kif.ready !== 1'b0 || aif.pready !== 1'b0 || rif.valid !== 1'b0 || axi.arvalid !== 1'b0 ||
        axi.awvalid !== 1'b0 || axi.wvalid !== 1'b0)
      bad++;
  end
  check(bad == 0, $sformatf("outputs not quiet in %0d cycles of reset", bad));
  dnb_model_reset();
  sb.reset_windows();
  ring.reset_state();
  rules_known.delete();
  cfg_profile_en = '0;
  cfg_bank_bind  = '0;
  cfg_failsafe   = DNB_FAILSAFE_RESET[5:0];
  writer.staged_known = 1'b0;

  // STATUS read from the first cycle after the reset, answered once the
  // synchronizer has let go, with phase 0
  apb_start = kif.cycle;
  apb.read(DNB_REG_STATUS, data, slverr);
  check(!slverr && !data[DNB_STATUS_PHASE] && !data[DNB_STATUS_INIT_DONE], $sformatf(
        "STATUS read right after the reset: 0x%08h pslverr %0b", data, slverr));
  check(kif.cycle - apb_start <= 6, $sformatf("STATUS read took %0d cycles during the sweep",
                                              kif.cycle - apb_start));

  // Key held through the sweep and an ID read in the first cycle after it
  watch_first_ready();
  fork
    sweep_key(stim, accepted);
  join_none
  wait (first_ready_edge > 0);
  apb_start = kif.cycle;
  apb.read(DNB_REG_ID, data, slverr);
  check(!slverr && data == DNB_ID_VALUE && kif.cycle == apb_start + 2, $sformatf(
        "ID read started on the first edge after the sweep: 0x%08h pslverr %0b in %0d cycles",
        data, slverr, kif.cycle - apb_start));
  wait (drv != null && drv.accepted > 0 && drv.first_accept >= 0);
  check(drv.first_accept == first_ready_edge, $sformatf(
        "key held through the sweep accepted on edge %0d, key_ready first high on edge %0d",
        drv.first_accept, first_ready_edge));
  drain();

  // Phase 0, both banks invalid, rings off
  rve_phase(phase);
  check(!phase, "STATUS.PHASE 0 after the reset");
  apb.read_ok(DNB_REG_CMD_SIZE, data);
  check(data == 0, "CMD_SIZE 0 after the reset");
  apb.read_ok(DNB_REG_RING_STATUS, data);
  check(data == 0, "RING_STATUS 0 after the reset");
  rve_active = rve_empty_tables();
  rve_idle = rve_empty_tables();
  rve_idle_known = 1'b1;
  rve_expect_banks("after the reset");

  // The bank binding below needs the pause that the reset had set
  ring.pause();

  // Fresh start: tables, the rule again and the same REENCODE
  rve_buf_uses = 0;
  rules_setup(16'h0005);
  rve_load_active(rve_start_tables());
  rules_traffic_start(stim);
  rve_code_rule_field(a, rve_active, 0, 1);
  rules_command(DNB_CMD_INSERT, a, cmd);
  rules_expect(cmd, DNB_CS_OK, DNB_CR_NONE, "rule inserted again after the reset");
  rve_code_rule_field(a, t, 0, 1);
  rve_accepted(t, '{rve_entry_of(a)}, "REENCODE after the reset", c);
  check(c.entries == 30, $sformatf("ENTRIES %0d, 30 expected", c.entries));
  rve_known('{a});
  rules.push_back(a);
  rve_expect_rows(8'h03, rules, "after the REENCODE that followed the reset");
  rules_traffic_stop();
  sb.settle();
  rules_report("reencode_reset");
endtask

// =============================================================================
// reencode_exclusion
// =============================================================================
// PHASE_CTRL and CODE_CMD writes while a REENCODE runs, with and without
// CTRL.PAUSE, are refused, and STATUS.PAUSED stays clear until it completes
task automatic test_reencode_exclusion();
  dnb_stimulus stim;
  rve_tables_t t;
  dnb_rule_t a;
  rve_entry_t list[$];
  dnb_record_t rec;
  dnb_cpl_t c;
  bit [39:0] addr;
  bit [31:0] data;
  bit [31:0] code_write;
  bit [31:0] code_read;
  bit slverr;
  bit phase_before;
  bit flipped;
  longint last_refused;
  int refusals;
  int cmd;

  stim = new();
  shuffle_rule_ids();
  rve_setup(stim, 16'h0005);
  a = rve_rule(DNB_PROF_IPV4, 3, take_rule_id(), 6);
  rve_code_rule_field(a, rve_active, 0, 1);
  a.dst_lo = 16'd1;
  a.dst_hi = 16'd65534;
  rules_command(DNB_CMD_INSERT, a, cmd);
  rules_expect(cmd, DNB_CS_OK, DNB_CR_NONE, "rule of 30 entries");
  code_write = '0;
  code_write[DNB_CCMD_SLOT+:6] = 6'd1;
  code_write[DNB_CCMD_VALID]   = 1'b1;
  code_write[DNB_CCMD_WRITE]   = 1'b1;
  code_read = '0;
  code_read[DNB_CCMD_SLOT+:6] = 6'd1;
  code_read[DNB_CCMD_ACTIVE]  = 1'b1;

  for (int round = 0; round < 2; round++) begin
    t = rve_active;
    t.hi[0][1] = round == 0 ? 6000 : 7000;
    rve_code_rule_field(a, t, 0, 1);
    list = '{rve_entry_of(a)};
    rve_phase(phase_before);
    rve_write_buffer(t, list, addr);
    rec = rve_record(addr, t, 1);
    rve_model_agrees(rec, DNB_CS_OK, DNB_CR_NONE, "REENCODE as posted");
    ring.post(rec, cmd);

    // Wait for the first buffer read, so that the command runs
    begin
      longint start;
      bit seen;
      start = kif.cycle;
      seen = 1'b0;
      while (!seen) begin
        @(posedge clk);
        seen = axi.arvalid === 1'b1 && axi.arready === 1'b1 && axi.araddr == addr;
        if (ring.completion_ready()) begin
          c = cpl_fields(ring.cpl_word(ring.cpl_cons));
          rve_abort($sformatf("the REENCODE completed with status %0d reason %0d before its buffer was read",
                             c.status, c.reason));
        end
        if (kif.cycle - start > 40000) rve_abort("no read of the REENCODE buffer in 40,000 cycles");
      end
    end

    // Round 1 sets CTRL.PAUSE as well, which must not set PAUSED meanwhile
    if (round == 1) apb.write_ok(DNB_REG_CTRL, 32'h1 << DNB_CTRL_PAUSE);
    refusals = 0;
    apb.write(DNB_REG_CODE_BOUNDS, {16'd9, 16'd5}, slverr);
    check(!slverr, "CODE_BOUNDS written during a REENCODE");
    apb.write(DNB_REG_CODE_CMD, code_write, slverr);
    refusals += slverr;
    apb.write(DNB_REG_CODE_CMD, code_read, slverr);
    refusals += slverr;
    apb.write(DNB_REG_PHASE_CTRL, 32'h1 << DNB_PHASE_FLIP, slverr);
    refusals += slverr;
    apb.read_ok(DNB_REG_STATUS, data);
    last_refused = kif.cycle;
    check(refusals == 3, $sformatf("round %0d: %0d of 3 direct code table writes refused during a REENCODE",
                                   round, refusals));
    check(!data[DNB_STATUS_PAUSED], $sformatf("round %0d: STATUS.PAUSED clear during a REENCODE",
                                              round));
    rve_take(cmd, phase_before, c, flipped);
    rve_expect(c, DNB_CS_OK, DNB_CR_NONE, $sformatf("round %0d: REENCODE", round));
    check(flipped, $sformatf("round %0d: exactly one flip", round));
    check(sb.cpl_aw_at[cmd] > last_refused, $sformatf(
          "round %0d: the refused writes came before the completion (edge %0d, completion %0d)",
          round, last_refused, sb.cpl_aw_at[cmd]));
    if (flipped) begin
      rve_idle = rve_active;
      rve_idle_known = 1'b1;
      rve_active = t;
    end
    rve_known('{a});

    // PAUSED follows once the command has ended, and the writes are taken
    if (round == 1) begin
      int polls;
      polls = 0;
      do begin
        apb.read_ok(DNB_REG_STATUS, data);
        polls++;
      end while (!data[DNB_STATUS_PAUSED] && polls < 2000);
      check(data[DNB_STATUS_PAUSED], "STATUS.PAUSED set after the REENCODE completed");
      apb.write(DNB_REG_CODE_CMD, code_read, slverr);
      check(!slverr, "CODE_CMD read accepted once paused");
      ring.resume();
    end
    rve_expect_banks($sformatf("round %0d", round));
  end
  rules_traffic_stop();
  sb.settle();
  rules_report("reencode_exclusion");
endtask

// =============================================================================
// reencode_list_changed
// =============================================================================
// A REENCODE whose list word at entry_index, word_index is replaced by the
// memory once the checks have read its record, so that step 4 reads the new
// word. The list as first written must be one that the model accepts, and
// the model then sees both reads.
task automatic rve_rewritten(rve_tables_t t, rve_entry_t list[$], int entry_index, int word_index,
                            bit [63:0] word, bit [3:0] status, bit [7:0] reason, string what,
                            output dnb_cpl_t c, output bit flipped);
  bit [39:0] addr;
  bit [39:0] word_addr;
  dnb_record_t rec;
  bit phase_before;
  int done_before;
  int cmd;
  rve_phase(phase_before);
  rve_write_buffer(t, list, addr);
  word_addr = addr + 40'(RVE_TABLE_BYTES + RVE_ENTRY_BYTES * entry_index + 8 * word_index);
  rec = rve_record(addr, t, list.size());
  rve_model_agrees(rec, DNB_CS_OK, DNB_CR_NONE, {what, ", list as first written"});
  done_before = axi.store.rewrites_done;
  axi.store.add_rewrite({word_addr[39:7], 7'd0}, 1, word_addr, word);
  ring.post(rec, cmd);
  rve_take(cmd, phase_before, c, flipped);
  check(axi.store.rewrites_done == done_before + 1,
        {what, ": the list word was rewritten between the two reads"});
  check(ring.model_status[cmd] == int'(status), $sformatf(
        "%s: the model gives status %0d for both reads, the test expects %0d", what,
        ring.model_status[cmd], status));
  rve_expect(c, status, reason, what);
endtask

// A list changed between its two reads is refused with LIST_CHANGED and
// rolled back, whether the change is found by the CRC after the last PLACE
// or at an entry that names a rule the checks did not list. A rewrite that
// leaves the listed bytes as they were is no change.
task automatic test_reencode_list_changed();
  dnb_stimulus stim;
  rve_tables_t t;
  dnb_rule_t rules[$];
  dnb_rule_t updated[$];
  dnb_rule_t other;
  dnb_rule_t all[$];
  rve_entry_t list[$];
  dnb_cpl_t c;
  bit flipped;
  int cmd;

  stim = new();
  shuffle_rule_ids();
  rve_setup(stim, 16'hf005);
  rve_error_rules(rules);
  other = rve_rule(DNB_PROF_IPV4, 30, take_rule_id(), 50);
  other.src_lo = 16'd7;
  other.src_hi = 16'd9;
  rules_command(DNB_CMD_INSERT, other, cmd);
  rules_expect(cmd, DNB_CS_OK, DNB_CR_NONE, "rule left out of every list");
  all = rules;
  all.push_back(other);

  // B's destination turned RANGE over its new bounds, found by the CRC after
  // the last PLACE
  t = rve_error_tables(rve_active, 500);
  rve_error_list(t, rules, list, updated);
  rve_rewritten(t, list, 1, 2, port_field_word(DNB_PM_RANGE, 16'(t.lo[3][1]), 16'(t.hi[3][1]),
                                               1'b0, 7'd0), DNB_CS_MALFORMED,
               DNB_CR_LIST_CHANGED, "B's field rewritten", c, flipped);
  check(!flipped, "STATUS.PHASE unchanged after B's field was rewritten");
  check(c.entries == 0, $sformatf("ENTRIES %0d after B's field was rewritten", c.entries));
  rve_idle = t;
  rve_idle_known = 1'b1;
  rve_expect_banks("after B's field was rewritten");
  rve_expect_rows(8'hc3, all, "rolled back after B's field was rewritten");

  // The last entry, alone in the second record, turned into a rule that the
  // checks did not list, found before its PLACE
  rve_rewritten(t, list, 4, 0, 64'(other.rule_id), DNB_CS_MALFORMED, DNB_CR_LIST_CHANGED,
               "last entry renamed to an unlisted rule", c, flipped);
  check(!flipped, "STATUS.PHASE unchanged after the last entry was renamed");
  rve_expect_banks("after the last entry was renamed");
  rve_expect_rows(8'hc3, all, "rolled back after the last entry was renamed");

  // The first entry renamed to the second one's rule, found at the second
  // entry, which names a rule placed already
  rve_rewritten(t, list, 0, 0, 64'(rules[1].rule_id), DNB_CS_MALFORMED, DNB_CR_LIST_CHANGED,
               "first entry renamed to the second one's rule", c, flipped);
  check(!flipped, "STATUS.PHASE unchanged after the first entry was renamed");
  rve_expect_rows(8'hc3, all, "rolled back after the first entry was renamed");

  // B's destination rewritten as a RANGE with LO above HI, which the checks
  // would refuse. The engine places what it makes of it, pinned to the idle
  // phase, and the CRC compare refuses the command.
  rve_rewritten(t, list, 1, 2, port_field_word(DNB_PM_RANGE, 16'd9, 16'd8, 1'b0, 7'd0),
               DNB_CS_MALFORMED, DNB_CR_LIST_CHANGED, "B's field rewritten with LO above HI", c,
               flipped);
  check(!flipped, "STATUS.PHASE unchanged after B's field was rewritten with LO above HI");
  rve_expect_rows(8'hc3, all, "rolled back after B's field was rewritten with LO above HI");

  // The same command unchanged
  rve_accepted(t, list, "REENCODE after the changed lists", c);
  rve_known(updated);
  rules = updated;
  all = rules;
  all.push_back(other);
  rve_expect_rows(8'hc3, all, "after the REENCODE that followed the changed lists");

  // A word rewritten with its own value
  t = rve_error_tables(rve_active, 600);
  rve_error_list(t, rules, list, updated);
  rve_rewritten(t, list, 2, 1, list[2][64+:64], DNB_CS_OK, DNB_CR_NONE,
               "a word rewritten with its own value", c, flipped);
  check(flipped, "STATUS.PHASE toggled after a word was rewritten with its own value");
  if (flipped) begin
    rve_idle = rve_active;
    rve_idle_known = 1'b1;
    rve_active = t;
    rve_known(updated);
    rules = updated;
  end
  rve_expect_banks("after a word was rewritten with its own value");
  all = rules;
  all.push_back(other);
  rve_expect_rows(8'hc3, all, "after a word was rewritten with its own value");

  // An entry past LIST_LEN in the last record, which is not part of the list
  t = rve_error_tables(rve_active, 700);
  rve_error_list(t, rules, list, updated);
  rve_rewritten(t, list, 6, 0, 64'(other.rule_id), DNB_CS_OK, DNB_CR_NONE,
               "an entry past LIST_LEN rewritten", c, flipped);
  check(flipped, "STATUS.PHASE toggled after an entry past LIST_LEN was rewritten");
  if (flipped) begin
    rve_idle = rve_active;
    rve_idle_known = 1'b1;
    rve_active = t;
    rve_known(updated);
    rules = updated;
  end
  rve_expect_banks("after an entry past LIST_LEN was rewritten");
  all = rules;
  all.push_back(other);
  rve_expect_rows(8'hc3, all, "after an entry past LIST_LEN was rewritten");

  // Rule commands against the rule table that the refusals left
  rules_command(DNB_CMD_INSERT, rules[1], cmd);
  rules_expect(cmd, DNB_CS_EXISTS, DNB_CR_NONE, "INSERT of a listed rule ID");
  foreach (all[i]) begin
    rules_command(DNB_CMD_DELETE, all[i], cmd);
    rules_expect(cmd, DNB_CS_OK, DNB_CR_NONE, $sformatf("DELETE of rule %0d", all[i].rule_id));
    rules_known.delete(int'(all[i].rule_id));
  end
  rules_command(DNB_CMD_INSERT, rules[0], cmd);
  rules_expect(cmd, DNB_CS_OK, DNB_CR_NONE, "INSERT of A again");
  rve_expect_rows(8'hc3, all, "after the DELETEs and the INSERT");
  ring.check_cpl_prod();
  rules_traffic_stop();
  sb.settle();
  rules_report("reencode_list_changed");
  $display("reencode_list_changed: %0d list words rewritten between reads", axi.store.rewrites_done);
endtask

// =============================================================================
// reencode_check_order
// =============================================================================
// A changed coded rule A left out of a list whose one entry gives rule B
// two fields of [1, 65534], 900 entries, more than its profile's free rows.
// Check 10 comes before check 11, so the command is refused with
// LIST_MISSING. With A listed it is refused with TABLE_FULL, and with B's
// fields small it is accepted.
task automatic test_reencode_check_order();
  dnb_stimulus stim;
  rve_tables_t t;
  dnb_rule_t a;
  dnb_rule_t b;
  rve_entry_t a_new;
  rve_entry_t b_big;
  rve_entry_t b_small;
  dnb_record_t rec;
  dnb_cpl_t c;
  bit [39:0] addr;
  int required[1024];
  int needed;
  int cmd;

  stim = new();
  shuffle_rule_ids();
  rve_setup(stim, 16'hf005);
  a = rve_rule(DNB_PROF_IPV4, 4, take_rule_id(), 6);
  rve_code_rule_field(a, rve_active, 0, 1);
  b = rve_rule(DNB_PROF_IPV4, 5, take_rule_id(), 17);
  b.src_lo = 16'd100;
  b.src_hi = 16'd200;
  rules_command(DNB_CMD_INSERT, a, cmd);
  rules_expect(cmd, DNB_CS_OK, DNB_CR_NONE, "coded rule A");
  rules_command(DNB_CMD_INSERT, b, cmd);
  rules_expect(cmd, DNB_CS_OK, DNB_CR_NONE, "RANGE rule B");
  check(dnb_model_free_rows(DNB_PROF_IPV4) < 900, $sformatf(
        "%0d free IPv4 rows, fewer than 900 intended", dnb_model_free_rows(DNB_PROF_IPV4)));

  // A's slot widens, so A must be listed. The model takes the tables from
  // the buffer image that it was last given.
  t = rve_active;
  t.hi[0][1] = 5000;
  a_new = rve_entry(int'(a.rule_id), rve_coded(t, 0, 1),
                   rule_port_field(a.dst_lo, a.dst_hi, a.dst_layer, a.dst_code));
  b_big = rve_entry(int'(b.rule_id), port_field_word(DNB_PM_RANGE, 16'd1, 16'd65534, 1'b0, 7'd0),
                   port_field_word(DNB_PM_RANGE, 16'd1, 16'd65534, 1'b0, 7'd0));
  b_small = rve_entry(int'(b.rule_id), port_field_word(DNB_PM_RANGE, 16'd1, 16'd6, 1'b0, 7'd0),
                     64'h0);
  rve_write_buffer(rve_active, '{b_big}, addr);
  rec = rve_record(addr, rve_active, 1);
  ring.model_buffer(rec);
  needed = dnb_model_re_required(rec, required);
  check(needed == 0, $sformatf("%0d rules must be listed under the active tables, none expected",
                               needed));
  rve_write_buffer(t, '{b_big}, addr);
  rec = rve_record(addr, t, 1);
  ring.model_buffer(rec);
  needed = dnb_model_re_required(rec, required);
  check(needed == 1 && required[0] == int'(a.rule_id), $sformatf(
        "%0d rules must be listed under the new tables, the first %0d, expected rule %0d only",
        needed, required[0], a.rule_id));

  rve_refused(t, '{b_big}, '0, -1, DNB_CS_MALFORMED, DNB_CR_LIST_MISSING, 1'b1,
             "A left out and B given 900 entries");
  rve_expect_rows(8'h03, '{a, b}, "after LIST_MISSING");
  rve_refused(t, '{b_big, a_new}, '0, -1, DNB_CS_TABLE_FULL, DNB_CR_NONE, 1'b1,
             "A listed and B given 900 entries");
  rve_expect_rows(8'h03, '{a, b}, "after TABLE_FULL");
  rve_accepted(t, '{b_small, a_new}, "A listed and B given [1, 6]", c);
  rve_code_rule_field(a, t, 0, 1);
  b.src_lo = 16'd1;
  b.src_hi = 16'd6;
  rve_known('{a, b});
  rve_expect_rows(8'h03, '{a, b}, "after the accepted REENCODE");
  rules_traffic_stop();
  sb.settle();
  rules_report("reencode_check_order");
endtask
