// =============================================================================
// dnb_tb_counters.svh : counter ledger, error queue and upset judge
// =============================================================================

// =============================================================================
// Counter ledger
// =============================================================================
// Counted results of each rule ID, taken from the model's answers at the
// handshake. Each step holds the accepting edge and the byte total up to it.
typedef struct {
  longint accept_edge;
  longint bytes;
} dnb_count_step_t;

localparam longint COUNT_BYTE_MOD = 64'd1 << 48;

class dnb_count_ledger;
  dnb_count_step_t steps[1024][$];
  int              taken[1024];
  int              seen[1024];
  int unsigned     counted;

  function new();
    reset();
  endfunction

  function void reset();
    for (int id = 0; id < 1024; id++) forget(id);
    counted = 0;
  endfunction

  // History dropped, as after a read with CLEAR at a quiet moment
  function void forget(int id);
    steps[id].delete();
    taken[id] = 0;
    seen[id]  = 0;
  endfunction

  function void add(int id, bit [15:0] frame_len, longint accept_edge);
    dnb_count_step_t s;
    s.accept_edge = accept_edge;
    s.bytes       = bytes_upto(id, steps[id].size()) + longint'(frame_len);
    steps[id].push_back(s);
    counted++;
  endfunction

  function longint bytes_upto(int id, int n);
    if (n <= 0) return 0;
    return steps[id][n-1].bytes;
  endfunction

  // Counted results of the ID whose keys were accepted on or before an edge
  function int count_by(int id, longint accept_edge);
    int n;
    n = steps[id].size();
    while (n > 0 && steps[id][n-1].accept_edge > accept_edge) n--;
    return n;
  endfunction

  // Counts not yet taken by a read with CLEAR
  function longint packets_left(int id);
    return longint'(steps[id].size() - taken[id]);
  endfunction

  function longint bytes_left(int id);
    return bytes_upto(id, steps[id].size()) - bytes_upto(id, taken[id]);
  endfunction

  // A read must return the counts of one prefix of the ID's results, no
  // shorter than the last one seen. The prefix holds every result presented
  // up to and including the first access cycle of the CNT_CMD write, which
  // ends on the edge two after start_edge, and no result presented in the
  // completing cycle, which ends on end_edge. A result presented in the cycle
  // that ends on edge e is seen there and was accepted on e - RESULT_LATENCY.
  // A read with CLEAR takes the prefix. Returns an empty string when the
  // read fits.
  function string check_read(int id, longint packets, longint bytes, bit clear,
                             longint start_edge, longint end_edge);
    int k;
    int lower;
    int upper;
    longint want_bytes;
    k = taken[id] + int'(packets);
    lower = count_by(id, start_edge + 2 - RESULT_LATENCY);
    if (lower < seen[id]) lower = seen[id];
    upper = count_by(id, end_edge - 1 - RESULT_LATENCY);
    if (k < lower || k > upper)
      return $sformatf("rule %0d: %0d packets read is prefix %0d, outside [%0d, %0d] (%0d taken)",
                       id, packets, k, lower, upper, taken[id]);
    want_bytes = (bytes_upto(id, k) - bytes_upto(id, taken[id])) % COUNT_BYTE_MOD;
    if (bytes != want_bytes)
      return $sformatf("rule %0d: %0d bytes read with %0d packets, the model's %0d", id, bytes,
                       packets, want_bytes);
    seen[id] = k;
    if (clear) taken[id] = k;
    return "";
  endfunction
endclass

// =============================================================================
// Counter access over APB
// =============================================================================
class dnb_counter_host;
  dnb_apb_requester  apb;
  virtual dnb_key_if kif;
  int unsigned       reads;
  int                longest_wait;

  function new(dnb_apb_requester apb, virtual dnb_key_if kif);
    this.apb = apb;
    this.kif = kif;
    reads = 0;
    longest_wait = 0;
  endfunction

  static function bit [31:0] cmd_word(int id, bit clear);
    bit [31:0] w;
    w = '0;
    w[DNB_CCNT_RULE_ID+:10] = id[9:0];
    w[DNB_CCNT_CLEAR]       = clear;
    return w;
  endfunction

  // The edges returned bound the command: start_edge is the edge before the
  // setup phase, end_edge the edge on which apb_pready completed it
  task read(int id, bit clear, output longint packets, output longint bytes,
            output bit [31:0] status, output longint start_edge, output longint end_edge);
    bit [31:0] lo;
    bit [31:0] hi;
    start_edge = kif.cycle;
    apb.write_ok(DNB_REG_CNT_CMD, cmd_word(id, clear));
    end_edge = kif.cycle;
    if (int'(end_edge - start_edge) > longest_wait) longest_wait = int'(end_edge - start_edge);
    apb.read_ok(DNB_REG_CNT_PKT_LO, lo);
    apb.read_ok(DNB_REG_CNT_PKT_HI, hi);
    packets = {hi[7:0], lo};
    apb.read_ok(DNB_REG_CNT_BYTE_LO, lo);
    apb.read_ok(DNB_REG_CNT_BYTE_HI, hi);
    bytes = {hi[15:0], lo};
    apb.read_ok(DNB_REG_CNT_STATUS, status);
    reads++;
  endtask
endclass

// =============================================================================
// Error queue access over APB
// =============================================================================
typedef struct {
  bit [31:0] word0;
  bit [31:0] word1;
  longint    read_edge;
} dnb_errq_record_t;

class dnb_errq_host;
  dnb_apb_requester  apb;
  virtual dnb_key_if kif;
  dnb_errq_record_t  records[$];

  function new(dnb_apb_requester apb, virtual dnb_key_if kif);
    this.apb = apb;
    this.kif = kif;
  endfunction

  static function int source(dnb_errq_record_t r);
    return int'(r.word0[DNB_EQREC_SOURCE+:4]);
  endfunction

  static function int kind(dnb_errq_record_t r);
    return int'(r.word0[DNB_EQREC_KIND+:2]);
  endfunction

  static function int location(dnb_errq_record_t r);
    return int'(r.word0[DNB_EQREC_LOCATION+:16]);
  endfunction

  static function string describe(dnb_errq_record_t r);
    string sources[7] = '{"array", "shadow", "action", "rule table", "counter", "code table",
                          "mirror"};
    string kinds[4] = '{"corrected", "uncorrectable", "poisoned", "hard fault"};
    return $sformatf("%s %s at %0d (0x%08h 0x%08h)",
                     source(r) < 7 ? sources[source(r)] : "unknown", kinds[kind(r)],
                     location(r), r.word0, r.word1);
  endfunction

  task status(output int count, output bit overflow, output int dropped);
    bit [31:0] word;
    apb.read_ok(DNB_REG_ERRQ_STATUS, word);
    count    = int'(word[DNB_EQSTAT_COUNT+:6]);
    overflow = word[DNB_EQSTAT_OVERFLOW];
    dropped  = int'(word[DNB_EQSTAT_DROPPED+:16]);
  endtask

  // Oldest record read and popped, kept in records
  task pop(output dnb_errq_record_t r);
    apb.read_ok(DNB_REG_ERRQ_DATA0, r.word0);
    apb.read_ok(DNB_REG_ERRQ_DATA1, r.word1);
    r.read_edge = kif.cycle;
    apb.write_ok(DNB_REG_ERRQ_POP, 32'h1 << DNB_EQPOP_POP);
    records.push_back(r);
  endtask

  // Every record waiting, at most limit. Returns the number popped.
  task pop_all(int limit, output int popped);
    int count;
    bit overflow;
    int dropped;
    dnb_errq_record_t r;
    popped = 0;
    status(count, overflow, dropped);
    while (count > 0 && popped < limit) begin
      pop(r);
      popped++;
      status(count, overflow, dropped);
    end
  endtask

  // Records of a source and location seen so far, optionally of one kind
  function int seen(int src, int loc, int knd = -1);
    int n;
    n = 0;
    foreach (records[i])
      if (source(records[i]) == src && location(records[i]) == loc &&
          (knd < 0 || kind(records[i]) == knd))
        n++;
    return n;
  endfunction
endclass

// =============================================================================
// Key driver with counter bookkeeping
// =============================================================================
// Offers a key in every cycle. The model's answer for each accepted key is
// taken from the scoreboard entry that expect_key has just pushed, and a hit
// without error adds the key's frame length to the ledger.
class dnb_count_driver extends dnb_key_driver;
  dnb_count_ledger ledger;
  bit              stop;
  int              alt_field;
  int              alt_layer;
  dnb_expect_t     alt_by_tag[int];

  function new(virtual dnb_key_if vif, dnb_scoreboard sb, dnb_count_ledger ledger);
    super.new(vif, sb);
    this.ledger = ledger;
    stop = 1'b0;
    alt_field = -1;
    alt_layer = -1;
  endfunction

  // While a code table fault is set in the model, the answer without it is
  // kept by tag as well, for the moment between its repair and the test
  // clearing the fault
  function void note_alternative(dnb_packet_t p, dnb_expect_t x);
    dnb_expect_t y;
    int profile;
    int hit;
    int rule_id;
    int action;
    int error;
    dnb_model_code_fault(alt_field, alt_layer, 0);
    y = x;
    y.handle = dnb_model_lookup(
        int'(p.ip_version), int'(p.direction), p.src_addr, p.dst_addr, int'(p.src_port),
        int'(p.dst_port), int'(p.protocol), int'(p.tcp_flags), int'(p.frag_flags),
        int'(p.ingress_port), int'(p.egress_port), int'(p.vlan_id), int'(p.vlan_pri), profile,
        hit, rule_id, action, error);
    dnb_model_code_fault(alt_field, alt_layer, 1);
    y.hit     = hit[0];
    y.rule_id = rule_id[9:0];
    y.action  = action;
    y.error   = error[0];
    alt_by_tag[int'(p.tag)] = y;
  endfunction

  function void note(dnb_packet_t p, longint cycle);
    dnb_expect_t x;
    sb.expect_key(p, cycle);
    x = sb.pending[sb.pending.size()-1];
    if (alt_field >= 0) note_alternative(p, x);
    if (x.hit && !x.error) ledger.add(int'(x.rule_id), p.frame_len, cycle);
    if (first_accept < 0) first_accept = cycle;
    last_accept = cycle;
    accepted++;
    next_tag++;
  endfunction

  // Each packet once and in order, until stop
  task drive_all(dnb_packet_t packets[$]);
    int index;
    dnb_packet_t p;
    index = 0;
    first_accept = -1;
    while (index < packets.size() && !stop) begin
      p = packets[index];
      p.tag = next_tag;
      put(p, 1'b1);
      @(posedge vif.clk);
      if (vif.valid === 1'b1 && vif.ready === 1'b1) begin
        note(p, vif.cycle);
        index++;
      end
    end
    put(p, 1'b0);
  endtask

  // Packets drawn from the templates with random frame lengths, one offered
  // in every cycle, until stop or max_keys
  task stream(dnb_packet_t templates[$], int max_keys);
    int sent;
    dnb_packet_t p;
    sent = 0;
    p = templates[0];
    first_accept = -1;
    while (!stop && (max_keys <= 0 || sent < max_keys)) begin
      p = templates[$urandom % templates.size()];
      p.frame_len = random_length();
      p.tag = next_tag;
      put(p, 1'b1);
      @(posedge vif.clk);
      if (vif.valid === 1'b1 && vif.ready === 1'b1) begin
        note(p, vif.cycle);
        sent++;
      end
    end
    put(p, 1'b0);
  endtask

  // Both extreme lengths often, otherwise any
  static function bit [15:0] random_length();
    case ($urandom % 10)
      0: return 16'd0;
      1: return 16'hffff;
      default: return 16'($urandom);
    endcase
  endfunction
endclass

// =============================================================================
// Upset judge
// =============================================================================
// While a row is corrupt, a lookup that it wins is flagged. The judge lets a
// result replace the model's answer only when it is flagged, with a hit and
// the fail-safe action of the key's profile, names the rule ID stored in a
// row known to be corrupt, and its key was accepted while that row was.
// A result may also take the answer kept by the count driver for its tag.
// Any other difference is left to the scoreboard.
class dnb_upset_judge;
  virtual dnb_res_if rif;
  dnb_scoreboard     sb;
  dnb_count_driver   alternatives;
  int unsigned       taken_alternative;
  bit [5:0]          failsafe;
  longint            open_from[int];
  longint            open_until[int];
  int unsigned       taken;
  int unsigned       taken_of[int];
  bit                started;

  function new(virtual dnb_res_if rif, dnb_scoreboard sb);
    this.rif = rif;
    this.sb = sb;
    failsafe = DNB_FAILSAFE_RESET[5:0];
    taken = 0;
    taken_alternative = 0;
    started = 1'b0;
  endfunction

  function bit [31:0] failsafe_word(int profile);
    return {30'h0, failsafe[2*profile+:2]};
  endfunction

  // Flags naming the rule ID are taken for keys accepted from the edge given
  function void open(int rule_id, longint from_edge);
    open_from[rule_id]  = from_edge - RESULT_LATENCY;
    open_until[rule_id] = -1;
    if (!taken_of.exists(rule_id)) taken_of[rule_id] = 0;
  endfunction

  // and up to the edge on which the row was seen repaired
  function void close(int rule_id, longint until_edge);
    if (open_until.exists(rule_id)) open_until[rule_id] = until_edge;
  endfunction

  function void clear_all();
    open_from.delete();
    open_until.delete();
  endfunction

  function bit allowed(int rule_id, longint accept_edge);
    if (!open_from.exists(rule_id)) return 1'b0;
    if (accept_edge < open_from[rule_id]) return 1'b0;
    return open_until[rule_id] < 0 || accept_edge <= open_until[rule_id];
  endfunction

  task run();
    dnb_expect_t x;
    forever begin
      @(negedge rif.clk);
      if (rif.rst_n === 1'b1 && rif.valid === 1'b1 && sb.pending.size() > 0) begin
        x = sb.pending[0];
        if (rif.error === 1'b1 && rif.hit === 1'b1 && rif.action === failsafe_word(x.profile) &&
            !(x.error && x.hit && x.rule_id === rif.rule_id) &&
            allowed(int'(rif.rule_id), x.accept_cycle)) begin
          sb.pending[0].hit     = 1'b1;
          sb.pending[0].rule_id = rif.rule_id;
          sb.pending[0].action  = rif.action;
          sb.pending[0].error   = 1'b1;
          taken++;
          taken_of[int'(rif.rule_id)]++;
        end else if (alternatives != null && alternatives.alt_by_tag.exists(int'(x.tag))) begin
          dnb_expect_t y;
          y = alternatives.alt_by_tag[int'(x.tag)];
          if (rif.hit === y.hit && rif.rule_id === y.rule_id && rif.action === y.action &&
              rif.error === y.error && !(rif.hit === x.hit && rif.rule_id === x.rule_id &&
                                         rif.action === x.action && rif.error === x.error)) begin
            sb.pending[0] = y;
            taken_alternative++;
          end
        end
        if (alternatives != null) alternatives.alt_by_tag.delete(int'(x.tag));
      end
    end
  endtask

  function void start();
    if (started) return;
    started = 1'b1;
    fork
      run();
    join_none
  endfunction
endclass
