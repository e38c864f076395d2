// =============================================================================
// dnb_rules_chk.sv : rule placement, count and commit invariants
// =============================================================================

// Hierarchy of the units read by reference, from the bound module
`ifndef DNB_RULES_TA
`define DNB_RULES_TA u_ta
`endif
`ifndef DNB_RULES_RT_MEM
`define DNB_RULES_RT_MEM u_rt.u_ram.mem
`endif
`ifndef DNB_RULES_FREE
`define DNB_RULES_FREE u_ue.u_free
`endif
// A build with the re-encode sequencer names its instance in DNB_RULES_RS
// (u_rs at the top level). Without it no rule counts as listed, so a
// re-encode in execution fails the count check rather than passing it.

module dnb_rules_chk #(
    parameter int BANKS        = 8,
    parameter int ROWS         = 128,
    parameter int KEY_W        = 160,
    parameter int FREE_LATENCY = 2,
    parameter bit FATAL        = 1'b1
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic [      2*BANKS-1:0] hu_bank_bind,
    input logic [   BANKS*ROWS-1:0] ta_row_free,
    input logic [ BANKS*ROWS*3-1:0] ta_row_state,
    input logic [BANKS*ROWS*10-1:0] ta_row_rule_id,
    input logic [   BANKS*ROWS-1:0] ta_row_version,
    input logic [   BANKS*ROWS-1:0] ta_row_error,
    input logic                     ta_err_any,
    input logic [              3:0] ms_ta_op,
    input logic [              9:0] ms_ta_row,
    input logic [              9:0] ms_ta_rule_id,
    input logic                     ms_ta_version,
    input logic                     ms_ue_gnt,
    input logic                     ue_hu_idle
);

  `include "dnb_params.vh"
  `include "dnb_entry_defs.vh"
  `include "dnb_cmd_defs.vh"

  localparam int ENTRIES = BANKS * ROWS;
  localparam int ROW_AW = $clog2(ROWS);
  localparam int RULES = 1 << DNB_RID_W;

  localparam logic [1:0] BIND_NONE = 2'd0;
  localparam logic [1:0] BIND_IPV6 = 2'd2;

  // ===========================================================================
  // Failure counts and reporting
  // ===========================================================================
  localparam int K_ORDER = 0;
  localparam int K_COUNT = 1;
  localparam int K_FREE = 2;
  localparam int K_HALF = 3;
  localparam int K_REWRITE = 4;
  localparam int KINDS = 5;

  int fails [KINDS];
  int checks[KINDS];

  initial begin
    foreach (fails[kind]) begin
      fails[kind]  = 0;
      checks[kind] = 0;
    end
  end

  // A bench that plants violations on purpose clears FATAL and reads the counts.
  function automatic void report(input int kind, input string what);
    fails[kind]++;
    if (FATAL) $error("rules check: %s", what);
    else $display("%t rules check (planted): %s", $time, what);
  endfunction

  final begin
    int failures;
    failures = 0;
    foreach (fails[kind]) failures += fails[kind];
    $display("rules check: %0d order pairs, %0d rewrites, %0d commits checked, %0d failures",
             checks[K_ORDER], checks[K_REWRITE], checks[K_HALF], failures);
  end

  // ===========================================================================
  // Row contents, copied after every operation that writes them
  // ===========================================================================
  logic [ KEY_W-1:0] row_value      [ENTRIES];
  logic [ KEY_W-1:0] row_mask       [ENTRIES];
  logic [      15:0] row_priority   [ENTRIES];
  logic              content_op_q;
  logic [ROW_AW-1:0] content_row_q;
  logic              copy_all;
  bit                content_changed[  BANKS];

  initial copy_all = 1'b1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      content_op_q  <= 1'b0;
      content_row_q <= '0;
    end else begin
      content_op_q  <= (ms_ta_op == DNB_OP_WRITE) || (ms_ta_op == DNB_OP_MOVE);
      content_row_q <= ms_ta_row[ROW_AW-1:0];
    end
  end

  // A write or move reaches the same row of every bank it touches, so the
  // row of that number is copied from each bank, and each bank notes whether
  // the copy changed.
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_copy
    always @(negedge clk) begin
      content_changed[bank] = 1'b0;
      if (copy_all) begin
        for (int row = 0; row < ROWS; row++) begin
          row_value[bank*ROWS+row]    = `DNB_RULES_TA.g_bank[bank].u_bank.ta_value_q[row];
          row_mask[bank*ROWS+row]     = `DNB_RULES_TA.g_bank[bank].u_bank.ta_mask_q[row];
          row_priority[bank*ROWS+row] = `DNB_RULES_TA.g_bank[bank].u_bank.ta_priority_q[row];
        end
      end else if (content_op_q) begin
        content_changed[bank] =
            row_value[bank*ROWS+content_row_q] !==
            `DNB_RULES_TA.g_bank[bank].u_bank.ta_value_q[content_row_q] ||
            row_mask[bank*ROWS+content_row_q] !==
            `DNB_RULES_TA.g_bank[bank].u_bank.ta_mask_q[content_row_q] ||
            row_priority[bank*ROWS+content_row_q] !==
            `DNB_RULES_TA.g_bank[bank].u_bank.ta_priority_q[content_row_q];
        row_value[bank*ROWS+content_row_q] =
            `DNB_RULES_TA.g_bank[bank].u_bank.ta_value_q[content_row_q];
        row_mask[bank*ROWS+content_row_q] =
            `DNB_RULES_TA.g_bank[bank].u_bank.ta_mask_q[content_row_q];
        row_priority[bank*ROWS+content_row_q] =
            `DNB_RULES_TA.g_bank[bank].u_bank.ta_priority_q[content_row_q];
      end
    end
  end

  always @(negedge clk) begin
    if (copy_all) begin
      @(posedge clk);
      copy_all = 1'b0;
    end
  end

  // ===========================================================================
  // Entry helpers
  // ===========================================================================
  function automatic logic [2:0] state_of(input int entry);
    return ta_row_state[entry*3+:3];
  endfunction

  function automatic logic [9:0] rule_of(input int entry);
    return ta_row_rule_id[entry*10+:10];
  endfunction

  function automatic logic [1:0] bind_of(input int entry);
    return hu_bank_bind[2*(entry/ROWS)+:2];
  endfunction

  // An entry is a row of a bound bank, or the even row of an IPv6 pair
  function automatic bit is_entry(input int entry);
    int bank;
    bank = entry / ROWS;
    if (bind_of(entry) == BIND_NONE) return 1'b0;
    if (bind_of(entry) == BIND_IPV6) begin
      return (bank % 2 == 0) && (bank + 1 < BANKS) && (hu_bank_bind[2*(bank+1)+:2] == BIND_IPV6);
    end
    return 1'b1;
  endfunction

  function automatic bit is_pair(input int entry);
    return bind_of(entry) == BIND_IPV6;
  endfunction

  function automatic bit has_error(input int entry);
    return ta_row_error[entry] || (is_pair(entry) && ta_row_error[entry+ROWS]);
  endfunction

  function automatic bit halves_overlap(input int first, input int second);
    return ((row_value[first] ^ row_value[second]) & ~row_mask[first] & ~row_mask[second]) == '0;
  endfunction

  function automatic bit overlaps(input int first, input int second);
    if (!halves_overlap(first, second)) return 1'b0;
    if (is_pair(first)) return halves_overlap(first + ROWS, second + ROWS);
    return 1'b1;
  endfunction

  // ===========================================================================
  // Overlapping VALID entries sit in precedence order
  // ===========================================================================
  // Checked for every entry that became VALID by COMMIT, SWAP or MOVE, against
  // every other VALID entry of its profile. A direct row write into a row
  // that was not VALID is software's placement and is not checked.
  logic [          3:0] op_q;
  logic [ENTRIES*3-1:0] state_q;
  logic [          9:0] tag_rule_q;
  logic                 tag_version_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_q          <= DNB_OP_NOP;
      state_q       <= '0;
      tag_rule_q    <= '0;
      tag_version_q <= 1'b0;
    end else begin
      op_q          <= ms_ta_op;
      state_q       <= ta_row_state;
      tag_rule_q    <= ms_ta_rule_id;
      tag_version_q <= ms_ta_version;
    end
  end

  // Another rule's VALID entry of the same profile that overlaps the entry
  function automatic bit order_pair(input int entry, input int other);
    if (other == entry || !is_entry(other) || state_of(other) != DNB_ST_VALID) return 1'b0;
    if (bind_of(other) != bind_of(entry) || has_error(other)) return 1'b0;
    if (rule_of(other) == rule_of(entry)) return 1'b0;
    return overlaps(entry, other);
  endfunction

  // Position order against precedence (priority, then rule ID)
  function automatic bit in_order(input int entry, input int other);
    logic [25:0] key;
    logic [25:0] other_key;
    key = {row_priority[entry], rule_of(entry)};
    other_key = {row_priority[other], rule_of(other)};
    return (other < entry) == (other_key < key);
  endfunction

  task automatic check_order(input int entry);
    for (int other = 0; other < ENTRIES; other++) begin
      if (!order_pair(entry, other)) continue;
      checks[K_ORDER]++;
      if (!in_order(entry, other)) begin
        report(K_ORDER, $sformatf("rows %0d and %0d overlap out of order", entry, other));
      end
    end
  endtask

  always @(posedge clk) begin
    if (rst_n && (op_q == DNB_OP_COMMIT || op_q == DNB_OP_SWAP || op_q == DNB_OP_MOVE)) begin
      for (int entry = 0; entry < ENTRIES; entry++) begin
        bit now_valid;
        bit was_valid;
        now_valid = state_of(entry) == DNB_ST_VALID;
        was_valid = state_q[entry*3+:3] == DNB_ST_VALID;
        if (now_valid && !was_valid && is_entry(entry) && !has_error(entry)) check_order(entry);
      end
    end
  end

  // ===========================================================================
  // Overlapping VALID entries stay in order across in-place rewrites
  // ===========================================================================
  // An engine WRITE that finds a row VALID and leaves it VALID with another
  // value, mask or priority (the phase pin and unpin of a re-encode) can make
  // it overlap entries that it did not overlap before. The rewritten entry is
  // compared with every other VALID entry of its profile on the edge after
  // the write, and the result is asserted on the edge after that. A direct
  // row write is software's placement, and a scrub correction puts back the
  // contents last written, so neither is checked here.
  logic [9:0] write_row_q;
  logic       engine_slot_q;
  logic       engine_op_q;
  logic       rewrite_q;
  logic       rewrite_bad_q;
  int         rewrite_entry_q;
  int         rewrite_other_q;

  // The grant comes one cycle ahead of the operation at the array
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_row_q   <= '0;
      engine_slot_q <= 1'b0;
      engine_op_q   <= 1'b0;
    end else begin
      write_row_q   <= ms_ta_row;
      engine_slot_q <= ms_ue_gnt;
      engine_op_q   <= engine_slot_q;
    end
  end

  // The entry of a written row, the even row where the bank is half of a pair
  function automatic int written_entry(input logic [9:0] row);
    int entry;
    entry = int'(row);
    if (is_pair(entry) && (entry / ROWS) % 2 == 1) entry -= ROWS;
    return entry;
  endfunction

  function automatic bit rewritten(input int entry);
    bit changed;
    bit valid;
    changed = content_changed[entry/ROWS];
    valid   = state_of(entry) == DNB_ST_VALID && state_q[entry*3+:3] == DNB_ST_VALID;
    if (is_pair(entry)) begin
      changed |= content_changed[entry/ROWS+1];
      valid &= state_of(entry + ROWS) == DNB_ST_VALID && state_q[(entry+ROWS)*3+:3] == DNB_ST_VALID;
    end
    return changed && valid && is_entry(entry) && !has_error(entry);
  endfunction

  // First VALID entry of the profile that overlaps the given one out of
  // order, or -1
  function automatic int out_of_order(input int entry);
    for (int other = 0; other < ENTRIES; other++) begin
      if (order_pair(entry, other) && !in_order(entry, other)) return other;
    end
    return -1;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rewrite_q       <= 1'b0;
      rewrite_bad_q   <= 1'b0;
      rewrite_entry_q <= 0;
      rewrite_other_q <= -1;
    end else begin
      int entry;
      int other;
      bit rewrite;
      entry   = written_entry(write_row_q);
      rewrite = op_q == DNB_OP_WRITE && engine_op_q && rewritten(entry);
      other   = -1;
      if (rewrite) begin
        checks[K_REWRITE]++;
        other = out_of_order(entry);
      end
      rewrite_q       <= rewrite;
      rewrite_bad_q   <= other >= 0;
      rewrite_entry_q <= entry;
      rewrite_other_q <= other;
    end
  end

  task automatic report_rewrite();
    int entry;
    int other;
    entry = $sampled(rewrite_entry_q);
    other = $sampled(rewrite_other_q);
    report(K_REWRITE, $sformatf("row %0d rewritten out of order with row %0d", entry, other));
  endtask

  a_order_rewrite :
  assert property (@(posedge clk) disable iff (!rst_n) rewrite_q |-> !rewrite_bad_q)
  else report_rewrite();

  // ===========================================================================
  // No rule half committed
  // ===========================================================================
  // A broadcast in a slot with a row fault is held whole, so after it no
  // row of the rule may have gone VALID.
  logic commit_q;
  logic held_q;
  logic pending_left;
  logic valid_new;

  assign commit_q = (op_q == DNB_OP_COMMIT) || (op_q == DNB_OP_SWAP);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) held_q <= 1'b0;
    else held_q <= ta_err_any;
  end

  always_comb begin
    pending_left = 1'b0;
    valid_new = 1'b0;
    for (int entry = 0; entry < ENTRIES; entry++) begin
      bit same_tag;
      same_tag = rule_of(entry) == tag_rule_q && ta_row_version[entry] == tag_version_q;
      if (same_tag && state_of(entry) == DNB_ST_PENDING && !ta_row_error[entry]) begin
        pending_left = 1'b1;
      end
      if (same_tag && state_of(entry) == DNB_ST_VALID && state_q[entry*3+:3] == DNB_ST_PENDING) begin
        valid_new = 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && commit_q) checks[K_HALF]++;
  end

  task automatic report_half();
    logic [9:0] rule;
    logic       version;
    rule    = $sampled(tag_rule_q);
    version = $sampled(tag_version_q);
    report(K_HALF, $sformatf("rule %0d version %0d PENDING after its commit", rule, version));
  endtask

  a_no_half_commit :
  assert property (@(posedge clk) disable iff (!rst_n) (commit_q && !held_q) |-> !pending_left)
  else report_half();

  task automatic report_held();
    logic [9:0] rule;
    logic       version;
    rule    = $sampled(tag_rule_q);
    version = $sampled(tag_version_q);
    report(K_HALF, $sformatf("rule %0d version %0d partly committed in a slot with a row fault",
                             rule, version));
  endtask

  a_no_commit_when_held :
  assert property (@(posedge clk) disable iff (!rst_n) (commit_q && held_q) |-> !valid_new)
  else report_held();

`ifndef DNB_RULES_NO_ENGINE

  // ===========================================================================
  // Free counts equal the FREE rows of each profile
  // ===========================================================================
  // Counts of the FREE rows seen at each edge, aged to the unit's latency
  localparam int LAST = FREE_LATENCY - 1;

  logic [10:0] want_ipv4  [FREE_LATENCY];
  logic [10:0] want_ipv6  [FREE_LATENCY];
  logic [10:0] want_egress[FREE_LATENCY];
  int          warm;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      warm <= 0;
    end else begin
      int ipv4;
      int ipv6;
      int egress;
      ipv4   = 0;
      ipv6   = 0;
      egress = 0;
      for (int entry = 0; entry < ENTRIES; entry++) begin
        logic [1:0] binding;
        binding = bind_of(entry);
        case (binding)
          2'd1: ipv4 += ta_row_free[entry];
          2'd3: egress += ta_row_free[entry];
          2'd2: if (is_entry(entry)) ipv6 += ta_row_free[entry] & ta_row_free[entry+ROWS];
          default: ;
        endcase
      end
      for (int stage = LAST; stage > 0; stage--) begin
        want_ipv4[stage]   <= want_ipv4[stage-1];
        want_ipv6[stage]   <= want_ipv6[stage-1];
        want_egress[stage] <= want_egress[stage-1];
      end
      want_ipv4[0]   <= 11'(ipv4);
      want_ipv6[0]   <= 11'(ipv6);
      want_egress[0] <= 11'(egress);
      if (warm < FREE_LATENCY) warm <= warm + 1;
    end
  end

  task automatic report_free();
    logic [10:0] have[3];
    logic [10:0] want[3];
    string message;
    have[0] = $sampled(`DNB_RULES_FREE.free_ipv4);
    have[1] = $sampled(`DNB_RULES_FREE.free_ipv6);
    have[2] = $sampled(`DNB_RULES_FREE.free_egress);
    want[0] = $sampled(want_ipv4[LAST]);
    want[1] = $sampled(want_ipv6[LAST]);
    want[2] = $sampled(want_egress[LAST]);
    message = $sformatf("free counts %p, FREE rows %p", have, want);
    report(K_FREE, message);
  endtask

  a_free_counts :
  assert property (@(posedge clk) disable iff (!rst_n)
      warm == FREE_LATENCY |-> `DNB_RULES_FREE.free_ipv4 == want_ipv4[LAST] &&
                               `DNB_RULES_FREE.free_ipv6 == want_ipv6[LAST] &&
                               `DNB_RULES_FREE.free_egress == want_egress[LAST])
    checks[K_FREE]++;
  else report_free();

  // ===========================================================================
  // Each rule holds exactly its expansion count when the engine is idle
  // ===========================================================================
  // The rule table word is decoded here from the RAM contents. Hamming
  // positions skip the powers of two, and the top check bit is overall parity.
  function automatic int data_position(input int index);
    int position;
    int count;
    position = 2;
    count    = -1;
    while (count < index) begin
      position++;
      if ((position & (position - 1)) != 0) count++;
    end
    return position;
  endfunction

  function automatic bit decode_rule(input logic [DNB_RT_WORD_W-1:0] word,
                                     output logic [DNB_RT_DATA_W-1:0] data);
    logic [DNB_RT_CHECK_W-2:0] syndrome;
    logic                      parity;
    data     = word[DNB_RT_DATA_W-1:0];
    syndrome = word[DNB_RT_WORD_W-2:DNB_RT_DATA_W];
    parity   = ^word;
    for (int index = 0; index < DNB_RT_DATA_W; index++) begin
      if (data[index]) syndrome ^= data_position(index);
    end
    if (syndrome == 0) return 1'b1;
    if (!parity) return 1'b0;
    for (int index = 0; index < DNB_RT_DATA_W; index++) begin
      if (data_position(index) == syndrome) data[index] = ~data[index];
    end
    return 1'b1;
  endfunction

  int rows_live[RULES];
  int rows_pend[RULES];
  int rows_other[RULES];
  int error_rows;
  logic idle_q;
  logic rs_idle_q;
  logic rs_idle;

  // Listed rules of a re-encode in execution and their new versions
  logic [RULES-1:0] rs_listed;
  logic [RULES-1:0] rs_version;

`ifdef DNB_RULES_RS
  assign rs_listed  = `DNB_RULES_RS.u_vec.rs_listed;
  assign rs_version = `DNB_RULES_RS.u_vec.rs_version;
  assign rs_idle    = `DNB_RULES_RS.rs_hu_idle;
`else
  assign rs_listed  = '0;
  assign rs_version = '0;
  assign rs_idle    = 1'b1;
`endif

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idle_q    <= 1'b1;
      rs_idle_q <= 1'b1;
    end else begin
      idle_q    <= ue_hu_idle;
      rs_idle_q <= rs_idle;
    end
  end

  // Rows of a rule within the rows in error: never more than the count, and
  // short of it by no more than the rows that could not be counted
  function automatic bit holds(input int rows, input int want);
    return rows <= want && rows + error_rows >= want;
  endfunction

  task automatic check_counts();
    logic  [DNB_RT_DATA_W-1:0] word;
    logic  [DNB_RT_DATA_W-1:0] words   [RULES];
    bit                        good    [RULES];
    string                     message;
    foreach (rows_live[rule]) begin
      rows_live[rule]  = 0;
      rows_pend[rule]  = 0;
      rows_other[rule] = 0;
      good[rule]       = decode_rule(`DNB_RULES_RT_MEM[rule], words[rule]);
    end
    error_rows = 0;
    for (int entry = 0; entry < ENTRIES; entry++) begin
      if (!is_entry(entry) || state_of(entry) == DNB_ST_FREE) continue;
      if (has_error(entry)) begin
        error_rows++;
        continue;
      end
      word = words[rule_of(entry)];
      if (!word[DNB_RT_IN_USE]) continue;
      if (state_of(entry) != DNB_ST_VALID) begin
        rows_other[rule_of(entry)]++;
      end else if (ta_row_version[entry] == word[DNB_RT_VERSION]) begin
        rows_live[rule_of(entry)]++;
      end else begin
        rows_pend[rule_of(entry)]++;
      end
    end
    for (int rule = 0; rule < RULES; rule++) begin
      int want;
      int pend_want;
      bit unsettled;
      bit live_ok;
      word = words[rule];
      if (!good[rule] || !word[DNB_RT_IN_USE]) continue;
      want = int'(word[DNB_RT_ENTRIES+:10]);
      checks[K_COUNT]++;

      // A listed rule whose rule table word does not yet name its new version
      // holds its live entries, until they are retired after the flip, and
      // PEND_ENTRIES of the new version once its PLACE has committed.
      unsettled = rs_listed[rule] && rs_version[rule] != word[DNB_RT_VERSION];
      if (unsettled) begin
        pend_want = (word[DNB_RT_PEND_VERSION] == rs_version[rule]) ?
            int'(word[DNB_RT_PEND_ENTRIES+:10]) : 0;
        if (!holds(rows_pend[rule], 0) && !holds(rows_pend[rule], pend_want)) begin
          message = $sformatf(
              "listed rule %0d holds %0d entries of version %0d, PEND_ENTRIES %0d",
              rule,
              rows_pend[rule],
              rs_version[rule],
              pend_want
          );
          report(K_COUNT, message);
        end
        live_ok = holds(rows_live[rule], want) ||
            (rows_live[rule] == 0 && pend_want != 0 && holds(rows_pend[rule], pend_want));
        if (!live_ok) begin
          message = $sformatf(
              "listed rule %0d holds %0d live entries, expansion count %0d",
              rule,
              rows_live[rule],
              want
          );
          report(K_COUNT, message);
        end
      end else begin
        if (!holds(rows_live[rule], want)) begin
          message = $sformatf("rule %0d holds %0d VALID entries, expansion count %0d", rule,
                              rows_live[rule], want);
          report(K_COUNT, message);
        end
        if (rows_pend[rule] != 0) begin
          message = $sformatf("rule %0d holds %0d entries not VALID in its live version", rule,
                              rows_pend[rule]);
          report(K_COUNT, message);
        end
      end
      if (rows_other[rule] != 0) begin
        message = $sformatf("rule %0d holds %0d entries not VALID", rule, rows_other[rule]);
        report(K_COUNT, message);
      end
    end
  endtask

  // Checked when the engine ends a command or a service operation, and when
  // the sequencer ends a re-encode
  always @(posedge clk) begin
    if (rst_n && ue_hu_idle && (!idle_q || (rs_idle && !rs_idle_q))) check_counts();
  end

`endif

endmodule

`ifndef DNB_RULES_CHK_UNIT
bind dnb_acl_top dnb_rules_chk #(
    .BANKS(DNB_BANKS),
    .ROWS (DNB_ROWS),
    .KEY_W(DNB_KEY_W)
) u_rules_chk (
    .clk           (clk),
    .rst_n         (rst_sync_n),
    .hu_bank_bind  (hu_bank_bind),
    .ta_row_free   (ta_row_free),
    .ta_row_state  (ta_row_state),
    .ta_row_rule_id(ta_row_rule_id),
    .ta_row_version(ta_row_version),
    .ta_row_error  (ta_row_error),
    .ta_err_any    (ta_err_any),
    .ms_ta_op      (ms_ta_op),
    .ms_ta_row     (ms_ta_row),
    .ms_ta_rule_id (ms_ta_rule_id),
    .ms_ta_version (ms_ta_version),
    .ms_ue_gnt     (ms_ue_gnt),
`ifdef DNB_RULES_NO_ENGINE
    .ue_hu_idle    (1'b1)
`else
    .ue_hu_idle    (ue_hu_idle)
`endif
);
`endif
