// =============================================================================
// dnb_tb_moves.svh : MOVE chains against the testbench's own row copy
// =============================================================================

// =============================================================================
// Operations seen at the array's maintenance port
// =============================================================================
// Codes of the maintenance operations, kept apart from the design's constants
localparam bit [3:0] TA_OP_NOP     = 4'd0;
localparam bit [3:0] TA_OP_WRITE   = 4'd1;
localparam bit [3:0] TA_OP_OVERLAP = 4'd3;
localparam bit [3:0] TA_OP_COMMIT  = 4'd4;
localparam bit [3:0] TA_OP_RETIRE  = 4'd5;
localparam bit [3:0] TA_OP_SWAP    = 4'd6;
localparam bit [3:0] TA_OP_MOVE    = 4'd7;
localparam bit [3:0] TA_OP_STATE   = 4'd8;

typedef struct {
  bit [3:0]   op;
  int         row;
  int         source;
  bit [319:0] value;
  bit [319:0] mask;
  bit [9:0]   rule_id;
  bit         version;
  bit         poison;
  bit [2:0]   state;
  bit         pair;
  bit [319:0] ovl_one;
  bit [319:0] ovl_zero;
  bit [7:0]   ovl_bank;
  bit         err_any;
  longint     cycle;
} dnb_ta_op_t;

typedef struct {
  int         source;
  int         destination;
  bit [319:0] value;
  bit [319:0] mask;
  int         rule_id;
  int         command;
  longint     cycle;
} dnb_move_t;

// =============================================================================
// Move watch
// =============================================================================
// Keeps a copy of every row from the operations at the maintenance port
// alone, and checks each MOVE of a command that is compared with the
// placement model: source and destination in one profile, a VALID source
// and a free destination, no overlapping entry of another rule passed, and
// the moved entry overlapping the entry that it makes room for. Within one
// chain that is the next candidate, which moves into the row just freed.
// The first candidate of a chain makes room for the rule's own entry, which
// is the next entry written into a free row, or, when the command ends
// first, the key of the rule's last overlap search.
class dnb_move_watch;
  dnb_ring_host ring;

  // Row copy
  bit [159:0]  value[DNB_ENTRIES];
  bit [159:0]  mask[DNB_ENTRIES];
  bit [9:0]    rule_id[DNB_ENTRIES];
  bit          version[DNB_ENTRIES];
  bit [2:0]    state[DNB_ENTRIES];
  bit          poison[DNB_ENTRIES];

  // Chain being unwound, and first candidates waiting for their entry
  dnb_move_t   run[$];
  dnb_move_t   heads[$];
  bit [319:0]  key_value[int];
  bit [319:0]  key_mask[int];
  int          command;

  // Per command and in all
  int          moves_of[int];
  int          foreign_of[int];
  int          searches_of[int][int];
  int unsigned moves;
  int unsigned links;
  int unsigned heads_checked;
  int unsigned heads_by_key;
  int unsigned heads_unchecked;
  int unsigned foreign;
  int unsigned crossed;
  int unsigned errors;

  // Order watch: precedence of the rules that a test gives, and the checks
  // made after each operation that can make an entry VALID or change it
  bit          order_on;
  int          order_prio[int];
  int unsigned order_checks;
  int unsigned order_faults;
  longint      order_first_fault;

  // The ring host is given once the testbench has made it. The watch is
  // made by the probe, so that the test thread draws no random seed for it.
  function new();
    ring = null;
    errors = 0;
    order_on = 1'b0;
    order_checks = 0;
    order_faults = 0;
    order_first_fault = -1;
    reset();
  endfunction

  function void reset();
    for (int row = 0; row < DNB_ENTRIES; row++) begin
      value[row] = '0;
      mask[row] = '0;
      rule_id[row] = '0;
      version[row] = 1'b0;
      state[row] = ROW_FREE;
      poison[row] = 1'b0;
    end
    run.delete();
    heads.delete();
    key_value.delete();
    key_mask.delete();
    command = 0;
    moves_of.delete();
    foreign_of.delete();
    searches_of.delete();
    moves = 0;
    links = 0;
    heads_checked = 0;
    heads_by_key = 0;
    heads_unchecked = 0;
    foreign = 0;
    crossed = 0;
  endfunction

  function void error(string what);
    errors++;
    $error("move watch: %s", what);
  endfunction

  function bit watching();
    return ring != null && ring.pm.enabled;
  endfunction

  // ---------------------------------------------------------------------------
  // Rows and positions
  // ---------------------------------------------------------------------------
  static function bit entries_overlap(bit [319:0] value_a, bit [319:0] mask_a,
                                      bit [319:0] value_b, bit [319:0] mask_b);
    return ((value_a ^ value_b) & ~mask_a & ~mask_b) == '0;
  endfunction

  function bit live(int row);
    return state[row] == ROW_PENDING || state[row] == ROW_VALID;
  endfunction

  // Entry at a row, both rows for a pair
  function void entry(int row, bit pair, output bit [319:0] v, output bit [319:0] m);
    v = {160'h0, value[row]};
    m = {160'h0, mask[row]};
    if (pair) begin
      v[319:160] = value[row+DNB_ROWS];
      m[319:160] = mask[row+DNB_ROWS];
    end
  endfunction

  function int binding_of(int row);
    return int'(ring.pm.binding[2*(row/DNB_ROWS)+:2]);
  endfunction

  // Position of a row in its profile, -1 where the row is no position
  function int position(int row);
    int profile_bind;
    int p;
    profile_bind = binding_of(row);
    if (profile_bind == 0) return -1;
    if (profile_bind == DNB_PROF_IPV6 + 1 && (row / DNB_ROWS) % 2 == 1) return -1;
    p = 0;
    for (int b = 0; b < row / DNB_ROWS; b++)
      if (int'(ring.pm.binding[2*b+:2]) == profile_bind && (profile_bind != DNB_PROF_IPV6 + 1 || b % 2 == 0)) p++;
    return p * DNB_ROWS + row % DNB_ROWS;
  endfunction

  function int row_at(int profile_bind, int p);
    int n;
    n = 0;
    for (int b = 0; b < DNB_BANKS; b++) begin
      if (int'(ring.pm.binding[2*b+:2]) != profile_bind || (profile_bind == DNB_PROF_IPV6 + 1 && b % 2 == 1)) continue;
      if (p / DNB_ROWS == n) return b * DNB_ROWS + p % DNB_ROWS;
      n++;
    end
    return -1;
  endfunction

  // Command that the engine or the sequencer is running: every earlier one
  // has handed its completion over
  function int running();
    return ring == null ? 0 : ring.handoffs;
  endfunction

  function bit rule_entries_of(int cmd, ref bit [319:0] values[$], ref bit [319:0] masks[$]);
    dnb_record_t rec;
    int opcode;
    values.delete();
    masks.delete();
    if (cmd < 0 || cmd >= ring.record.size()) return 1'b0;
    rec = ring.record[cmd];
    opcode = int'(rec[DNB_CMDF_OPCODE+:4]);
    if (opcode != DNB_CMD_INSERT && opcode != DNB_CMD_MODIFY) return 1'b0;
    dnb_place_mirror::record_entries(rec, rec[DNB_CMDF_SRC_FIELD+:64], rec[DNB_CMDF_DST_FIELD+:64],
                                     -1, values, masks);
    return 1'b1;
  endfunction

  // ---------------------------------------------------------------------------
  // Chains
  // ---------------------------------------------------------------------------
  // The last move of a chain is its first candidate
  function void close_run();
    if (run.size() > 0) heads.push_back(run[run.size()-1]);
    run.delete();
  endfunction

  function void check_heads(bit [319:0] v, bit [319:0] m, string against);
    foreach (heads[i]) begin
      heads_checked++;
      if (!entries_overlap(heads[i].value, heads[i].mask, v, m))
        error($sformatf("command %0d: rule %0d moved from row %0d to row %0d on edge %0d to make room for %s, which it does not overlap",
                        heads[i].command, heads[i].rule_id, heads[i].source, heads[i].destination,
                        heads[i].cycle, against));
    end
    heads.delete();
  endfunction

  // A command has ended. First candidates that no entry followed are
  // checked against the last search key of the command's rule.
  function void end_command(int cmd);
    dnb_record_t rec;
    int id;
    close_run();
    if (heads.size() == 0) return;
    id = -1;
    if (ring != null && cmd >= 0 && cmd < ring.record.size()) begin
      rec = ring.record[cmd];
      if (rec[DNB_CMDF_OPCODE+:4] != DNB_CMD_REENCODE) id = int'(rec[DNB_CMDF_RULE_ID+:10]);
    end
    if (id >= 0 && key_value.exists(id)) begin
      heads_by_key += heads.size();
      check_heads(key_value[id], key_mask[id], $sformatf("the last search key of rule %0d", id));
    end else begin
      heads_unchecked += heads.size();
      heads.delete();
    end
  endfunction

  function void check_move(dnb_ta_op_t o, bit [319:0] v, bit [319:0] m, int cmd);
    int source_bind;
    int from;
    int to;
    bit pair;
    pair = o.pair;
    source_bind = binding_of(o.source);

    // Profile and rows
    if (source_bind == 0 || binding_of(o.row) != source_bind)
      error($sformatf("command %0d: MOVE from row %0d (binding %0d) to row %0d (binding %0d)", cmd,
                      o.source, source_bind, o.row, binding_of(o.row)));
    if (pair != (source_bind == DNB_PROF_IPV6 + 1) || position(o.source) < 0 || position(o.row) < 0)
      error($sformatf("command %0d: MOVE from row %0d to row %0d with pair %0b in a profile of binding %0d",
                      cmd, o.source, o.row, pair, source_bind));
    if (state[o.source] != ROW_VALID || (pair && state[o.source+DNB_ROWS] != ROW_VALID))
      error($sformatf("command %0d: MOVE from row %0d, which holds state %03b", cmd, o.source,
                      state[o.source]));
    if (state[o.row] != ROW_FREE || (pair && state[o.row+DNB_ROWS] != ROW_FREE))
      error($sformatf("command %0d: MOVE to row %0d, which holds state %03b", cmd, o.row, state[o.row]));
    if (o.row / DNB_ROWS != o.source / DNB_ROWS) crossed++;

    // No entry of another rule that it overlaps lies between
    from = position(o.source);
    to = position(o.row);
    if (from >= 0 && to >= 0)
      for (int p = (from < to ? from : to) + 1; p < (from < to ? to : from); p++) begin
        int row;
        bit [319:0] ev;
        bit [319:0] em;
        row = row_at(source_bind, p);
        if (row < 0 || !live(row) || rule_id[row] == rule_id[o.source]) continue;
        entry(row, pair, ev, em);
        if (entries_overlap(v, m, ev, em))
          error($sformatf("command %0d: MOVE of rule %0d from row %0d to row %0d passes row %0d of rule %0d, which it overlaps",
                          cmd, rule_id[o.source], o.source, o.row, row, rule_id[row]));
      end
  endfunction

  // ---------------------------------------------------------------------------
  // Order of overlapping VALID entries
  // ---------------------------------------------------------------------------
  // A row that an operation has made VALID, or rewritten while VALID, is
  // checked against every other VALID row of its profile. Rows of rules
  // without a given precedence and poisoned rows are left out.
  function bit order_precedes(int id_a, int id_b);
    if (order_prio[id_a] != order_prio[id_b]) return order_prio[id_a] < order_prio[id_b];
    return id_a < id_b;
  endfunction

  function void order_row(int row, longint cycle);
    int bind_row;
    int at;
    bit pair;
    bit [319:0] v;
    bit [319:0] m;
    if (state[row] != ROW_VALID || poison[row] || !order_prio.exists(int'(rule_id[row]))) return;
    bind_row = binding_of(row);
    at = position(row);
    if (at < 0) return;
    pair = bind_row == DNB_PROF_IPV6 + 1;
    entry(row, pair, v, m);
    for (int other = 0; other < DNB_ENTRIES; other++) begin
      int there;
      bit [319:0] ov;
      bit [319:0] om;
      if (other == row || state[other] != ROW_VALID || poison[other]) continue;
      if (binding_of(other) != bind_row || rule_id[other] == rule_id[row]) continue;
      if (!order_prio.exists(int'(rule_id[other]))) continue;
      there = position(other);
      if (there < 0) continue;
      entry(other, pair, ov, om);
      if (!entries_overlap(v, m, ov, om)) continue;
      order_checks++;
      if ((there < at) != order_precedes(int'(rule_id[other]), int'(rule_id[row]))) begin
        order_faults++;
        if (order_first_fault < 0) order_first_fault = cycle;
        error($sformatf("edge %0d: VALID rows %0d (rule %0d, position %0d) and %0d (rule %0d, position %0d) overlap out of precedence order",
                        cycle, row, rule_id[row], at, other, rule_id[other], there));
      end
    end
  endfunction

  function void order_after(dnb_ta_op_t o);
    case (o.op)
      TA_OP_WRITE, TA_OP_MOVE, TA_OP_STATE: order_row(o.row, o.cycle);
      TA_OP_COMMIT, TA_OP_SWAP:
      for (int row = 0; row < DNB_ENTRIES; row++)
        if (rule_id[row] == o.rule_id && version[row] == o.version) order_row(row, o.cycle);
      default: ;
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Operations
  // ---------------------------------------------------------------------------
  function void op(dnb_ta_op_t o);
    int cmd;
    cmd = running();
    if (watching() && cmd != command) begin
      for (int c = command; c < cmd; c++) end_command(c);
      command = cmd;
    end

    case (o.op)
      TA_OP_WRITE: begin
        bit fresh;
        fresh = o.state == ROW_PENDING && state[o.row] == ROW_FREE &&
                (!o.pair || state[o.row+DNB_ROWS] == ROW_FREE);
        if (watching() && fresh) begin
          bit [319:0] v;
          bit [319:0] m;
          v = o.pair ? o.value : {160'h0, o.value[159:0]};
          m = o.pair ? o.mask : {160'h0, o.mask[159:0]};
          close_run();
          check_heads(v, m, $sformatf("the entry of rule %0d written into row %0d", o.rule_id, o.row));
        end
        write_row(o.row, o.value[159:0], o.mask[159:0], o);
        if (o.pair) write_row(o.row + DNB_ROWS, o.value[319:160], o.mask[319:160], o);
      end

      TA_OP_STATE: begin
        state[o.row] = o.state;
        if (o.pair) state[o.row+DNB_ROWS] = o.state;
      end

      TA_OP_OVERLAP: begin
        bit [319:0] one;
        bit [319:0] zero;
        bit [319:0] v;
        bit [319:0] m;
        one = o.ovl_one;
        zero = o.ovl_zero;
        // A single-row key sits in the half of the banks in scope
        if (!o.pair && (o.ovl_bank & 8'h55) == '0) begin
          one = {160'h0, one[319:160]};
          zero = {160'h0, zero[319:160]};
        end else if (!o.pair) begin
          one[319:160] = '0;
          zero[319:160] = '0;
        end
        m = one & zero;
        v = one & ~zero;
        key_value[int'(o.rule_id)] = v;
        key_mask[int'(o.rule_id)] = m;
        if (watching()) begin
          close_run();
          if (!searches_of.exists(cmd) || !searches_of[cmd].exists(int'(o.rule_id)))
            searches_of[cmd][int'(o.rule_id)] = 0;
          searches_of[cmd][int'(o.rule_id)]++;
        end
      end

      TA_OP_MOVE: begin
        bit [319:0] v;
        bit [319:0] m;
        entry(o.source, o.pair, v, m);
        if (watching()) begin
          dnb_move_t mv;
          bit [319:0] rv[$];
          bit [319:0] rm[$];
          check_move(o, v, m, cmd);
          mv.source = o.source;
          mv.destination = o.row;
          mv.value = v;
          mv.mask = m;
          mv.rule_id = int'(rule_id[o.source]);
          mv.command = cmd;
          mv.cycle = o.cycle;

          // Within a chain each candidate moves into the row that the move
          // before it freed, the row of the entry that bounds it
          if (run.size() > 0) begin
            dnb_move_t last;
            last = run[run.size()-1];
            if (last.source != o.row)
              error($sformatf("command %0d: MOVE to row %0d after the MOVE before it in the chain freed row %0d",
                              cmd, o.row, last.source));
            else if (!entries_overlap(v, m, last.value, last.mask))
              error($sformatf("command %0d: rule %0d moved from row %0d into row %0d, freed by rule %0d, which it does not overlap",
                              cmd, mv.rule_id, o.source, o.row, last.rule_id));
            links++;
          end
          run.push_back(mv);

          moves++;
          if (!moves_of.exists(cmd)) moves_of[cmd] = 0;
          moves_of[cmd]++;
          if (rule_entries_of(cmd, rv, rm)) begin
            bit touches;
            touches = 1'b0;
            foreach (rv[i]) if (entries_overlap(v, m, rv[i], rm[i])) touches = 1'b1;
            if (!touches) begin
              foreign++;
              if (!foreign_of.exists(cmd)) foreign_of[cmd] = 0;
              foreign_of[cmd]++;
            end
          end
        end
        for (int half = 0; half < (o.pair ? 2 : 1); half++) begin
          int s;
          int d;
          s = o.source + half * DNB_ROWS;
          d = o.row + half * DNB_ROWS;
          value[d] = value[s];
          mask[d] = mask[s];
          rule_id[d] = rule_id[s];
          version[d] = version[s];
          poison[d] = poison[s];
          state[d] = ROW_VALID;
          state[s] = ROW_FREE;
        end
      end

      TA_OP_COMMIT, TA_OP_RETIRE, TA_OP_SWAP: begin
        // A broadcast in a slot with a row in error changes no row, and a
        // poisoned row takes no broadcast
        if (!o.err_any)
          for (int row = 0; row < DNB_ENTRIES; row++) begin
            if (!live(row) || poison[row] || rule_id[row] != o.rule_id) continue;
            case (o.op)
              TA_OP_COMMIT: if (version[row] == o.version && state[row] == ROW_PENDING) state[row] = ROW_VALID;
              TA_OP_RETIRE: if (version[row] == o.version) state[row] = ROW_FREE;
              default: begin
                if (version[row] == o.version && state[row] == ROW_PENDING) state[row] = ROW_VALID;
                else if (version[row] != o.version) state[row] = ROW_FREE;
              end
            endcase
          end
      end

      default: ;
    endcase
    if (order_on) order_after(o);
  endfunction

  function void write_row(int row, bit [159:0] v, bit [159:0] m, dnb_ta_op_t o);
    value[row] = v;
    mask[row] = m;
    rule_id[row] = o.rule_id;
    version[row] = o.version;
    poison[row] = o.poison;
    state[row] = o.state;
  endfunction

  // ---------------------------------------------------------------------------
  // Queries for the tests
  // ---------------------------------------------------------------------------
  function int rows_of(int id);
    int n;
    n = 0;
    for (int row = 0; row < DNB_ENTRIES; row++) if (live(row) && int'(rule_id[row]) == id) n++;
    return n;
  endfunction

  function int searches(int cmd, int id);
    if (!searches_of.exists(cmd) || !searches_of[cmd].exists(id)) return 0;
    return searches_of[cmd][id];
  endfunction

  function int foreign_moves(int cmd);
    return foreign_of.exists(cmd) ? foreign_of[cmd] : 0;
  endfunction

  function void report(string name);
    end_command(command);
    if (moves == 0 && errors == 0) return;
    $display("%s: move watch: %0d MOVE operations, %0d chain links, %0d first candidates checked against the entry that followed and %0d against the rule's search key, %0d unchecked, %0d moves of entries that the rule does not overlap, %0d across banks, %0d errors",
             name, moves, links, heads_checked - heads_by_key, heads_by_key, heads_unchecked, foreign,
             crossed, errors);
  endfunction
endclass

dnb_move_watch move_watch;

// =============================================================================
// Slot watch
// =============================================================================
// Counts the maintenance slots by owner, the owner taken from the grant in
// the cycle before the slot, and the engine's slots by the operation that
// the array received. An engine slot must carry the operation that was
// granted.
class dnb_slot_watch;
  longint unsigned engine;
  longint unsigned scrubber;
  longint unsigned host;
  longint unsigned engine_ops[16];
  int unsigned     errors;

  function new();
    errors = 0;
    reset();
  endfunction

  function void reset();
    engine = 0;
    scrubber = 0;
    host = 0;
    foreach (engine_ops[i]) engine_ops[i] = 0;
  endfunction

  function void engine_slot(bit [3:0] granted, bit [3:0] op, longint cycle);
    engine++;
    engine_ops[op]++;
    if (op == TA_OP_NOP || op != granted) begin
      errors++;
      $error("slot watch: engine slot on edge %0d carries operation %0d to the array, granted %0d", cycle,
             op, granted);
    end
  endfunction

  function longint unsigned broadcasts();
    return engine_ops[TA_OP_COMMIT] + engine_ops[TA_OP_RETIRE] + engine_ops[TA_OP_SWAP];
  endfunction
endclass

dnb_slot_watch slot_watch;
