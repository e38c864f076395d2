// =============================================================================
// tb_ta.sv : ternary array unit testbench
// =============================================================================
module tb_ta_bench #(
    parameter int BANKS = 8,
    parameter int ROWS  = 8,
    parameter int KEY_W = 160,
    parameter int STEPS = 20000
) (
    output logic done
);

  `include "dnb_params.vh"
  `include "dnb_entry_defs.vh"

  localparam int ENTRIES = BANKS * ROWS;
  localparam int ROW_AW = $clog2(ENTRIES);
  localparam int WATCHDOG = 4 * STEPS + 10 * ENTRIES + 1000;
  localparam int HOT = 8;
  localparam int MAX_REPORT = 30;

  // ===========================================================================
  // Clock, reset and DUT
  // ===========================================================================
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  always #5 clk = ~clk;

  logic [BANKS*KEY_W-1:0] kb_ta_key_s2;
  logic [BANKS-1:0] kb_ta_bank_en_s2;
  logic kb_ta_pair_s2;
  logic [ENTRIES-1:0] ta_hit_s3;
  logic ta_pair_s3;
  logic [ENTRIES*DNB_RID_W-1:0] ta_row_rule_id;
  logic [ENTRIES-1:0] ta_row_version;
  logic [ENTRIES-1:0] ta_row_error;
  logic [BANKS-1:0] ta_bank_empty;
  logic ta_err_any;
  logic [DNB_OP_W-1:0] ms_ta_op;
  logic [ROW_AW-1:0] ms_ta_row;
  logic [ROW_AW-1:0] ms_ta_src_row;
  logic [2*KEY_W-1:0] ms_ta_value;
  logic [2*KEY_W-1:0] ms_ta_mask;
  logic [DNB_PRI_W-1:0] ms_ta_priority;
  logic [DNB_RID_W-1:0] ms_ta_rule_id;
  logic ms_ta_version;
  logic ms_ta_poison;
  logic [DNB_STATE_W-1:0] ms_ta_state;
  logic [BANKS-1:0] ms_ta_bank_en;
  logic ms_ta_pair;
  logic [2*KEY_W-1:0] ms_ta_ovl_one;
  logic [2*KEY_W-1:0] ms_ta_ovl_zero;
  logic [BANKS-1:0] ms_ta_ovl_bank;
  logic ta_rsp_valid;
  logic [KEY_W-1:0] ta_rd_value;
  logic [KEY_W-1:0] ta_rd_mask;
  logic [DNB_PRI_W-1:0] ta_rd_priority;
  logic [DNB_RID_W-1:0] ta_rd_rule_id;
  logic ta_rd_version;
  logic ta_rd_poison;
  logic [DNB_STATE_W-1:0] ta_rd_state;
  logic ta_rd_parity_err;
  logic [ENTRIES-1:0] ta_ovl_hit;
  logic [ENTRIES-1:0] ta_ovl_prec;
  logic ta_ovl_err;

  dnb_ta_array #(
      .BANKS(BANKS),
      .ROWS (ROWS),
      .KEY_W(KEY_W)
  ) dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .kb_ta_key_s2    (kb_ta_key_s2),
      .kb_ta_bank_en_s2(kb_ta_bank_en_s2),
      .kb_ta_pair_s2   (kb_ta_pair_s2),
      .ta_hit_s3       (ta_hit_s3),
      .ta_pair_s3      (ta_pair_s3),
      .ta_row_rule_id  (ta_row_rule_id),
      .ta_row_version  (ta_row_version),
      .ta_row_error    (ta_row_error),
      .ta_bank_empty   (ta_bank_empty),
      .ta_err_any      (ta_err_any),
      .ms_ta_op        (ms_ta_op),
      .ms_ta_row       (ms_ta_row),
      .ms_ta_src_row   (ms_ta_src_row),
      .ms_ta_value     (ms_ta_value),
      .ms_ta_mask      (ms_ta_mask),
      .ms_ta_priority  (ms_ta_priority),
      .ms_ta_rule_id   (ms_ta_rule_id),
      .ms_ta_version   (ms_ta_version),
      .ms_ta_poison    (ms_ta_poison),
      .ms_ta_state     (ms_ta_state),
      .ms_ta_bank_en   (ms_ta_bank_en),
      .ms_ta_pair      (ms_ta_pair),
      .ms_ta_ovl_one   (ms_ta_ovl_one),
      .ms_ta_ovl_zero  (ms_ta_ovl_zero),
      .ms_ta_ovl_bank  (ms_ta_ovl_bank),
      .ta_rsp_valid    (ta_rsp_valid),
      .ta_rd_value     (ta_rd_value),
      .ta_rd_mask      (ta_rd_mask),
      .ta_rd_priority  (ta_rd_priority),
      .ta_rd_rule_id   (ta_rd_rule_id),
      .ta_rd_version   (ta_rd_version),
      .ta_rd_poison    (ta_rd_poison),
      .ta_rd_state     (ta_rd_state),
      .ta_rd_parity_err(ta_rd_parity_err),
      .ta_ovl_hit      (ta_ovl_hit),
      .ta_ovl_prec     (ta_ovl_prec),
      .ta_ovl_err      (ta_ovl_err)
  );

  // ===========================================================================
  // Reference model of the rows
  // ===========================================================================
  logic [KEY_W-1:0] m_value[ENTRIES];
  logic [KEY_W-1:0] m_mask[ENTRIES];
  logic [DNB_PRI_W-1:0] m_priority[ENTRIES];
  logic [DNB_RID_W-1:0] m_rule_id[ENTRIES];
  logic m_version[ENTRIES];
  logic m_poison[ENTRIES];
  logic m_parity[ENTRIES];
  logic [2:0] m_state[ENTRIES];

  function automatic logic legal_state(logic [2:0] state);
    return state == DNB_ST_FREE || state == DNB_ST_PENDING || state == DNB_ST_VALID;
  endfunction

  function automatic logic searchable(logic [2:0] state);
    return state == DNB_ST_VALID || !legal_state(state);
  endfunction

  function automatic logic live(logic [2:0] state);
    return state == DNB_ST_VALID || state == DNB_ST_PENDING;
  endfunction

  // Overlap search reports every row that is not FREE, illegal codes included
  function automatic logic overlap_candidate(logic [2:0] state);
    return state != DNB_ST_FREE;
  endfunction

  function automatic logic parity_of(int e);
    return ^{m_value[e], m_mask[e], m_priority[e], m_rule_id[e], m_version[e], m_poison[e]};
  endfunction

  function automatic logic parity_bad(int e);
    return parity_of(e) != m_parity[e];
  endfunction

  function automatic logic row_error(int e);
    return parity_bad(e) || !legal_state(m_state[e]) || m_poison[e];
  endfunction

  // A row fault anywhere, poison left out
  function automatic logic any_fault();
    for (int e = 0; e < ENTRIES; e++) begin
      if (parity_bad(e) || !legal_state(m_state[e])) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic logic ternary_match(logic [KEY_W-1:0] key, int e);
    return ((key ^ m_value[e]) & ~m_mask[e]) == '0;
  endfunction

  function automatic logic ternary_overlap(logic [KEY_W-1:0] value, logic [KEY_W-1:0] mask, int e);
    return ((value ^ m_value[e]) & ~mask & ~m_mask[e]) == '0;
  endfunction

  function automatic logic precedes(int e, logic [DNB_PRI_W-1:0] row_priority,
                                    logic [DNB_RID_W-1:0] rule_id);
    return m_priority[e] < row_priority || (m_priority[e] == row_priority && m_rule_id[e] < rule_id);
  endfunction

  task automatic model_write(int e, logic [KEY_W-1:0] value, logic [KEY_W-1:0] mask,
                             logic [DNB_PRI_W-1:0] row_priority, logic [DNB_RID_W-1:0] rule_id,
                             logic version, logic poison, logic [2:0] state);
    m_value[e]    = value;
    m_mask[e]     = mask;
    m_priority[e] = row_priority;
    m_rule_id[e]  = rule_id;
    m_version[e]  = version;
    m_poison[e]   = poison;
    m_state[e]    = state;
    m_parity[e]   = parity_of(e);
  endtask

  // ===========================================================================
  // Search expectation
  // ===========================================================================
  function automatic logic [ENTRIES-1:0] expect_hits(logic [BANKS*KEY_W-1:0] key,
                                                     logic [BANKS-1:0] bank_en, logic pair);
    logic [ENTRIES-1:0] qualified;
    logic [ENTRIES-1:0] hits;
    for (int b = 0; b < BANKS; b++) begin
      for (int r = 0; r < ROWS; r++) begin
        int e = b * ROWS + r;
        qualified[e] = bank_en[b] && searchable(m_state[e]) &&
            ternary_match(key[b*KEY_W+:KEY_W], e);
      end
    end
    if (!pair) return qualified;
    hits = '0;
    for (int b = 0; b + 1 < BANKS; b += 2) begin
      for (int r = 0; r < ROWS; r++) begin
        hits[b*ROWS+r] = qualified[b*ROWS+r] && qualified[(b+1)*ROWS+r];
      end
    end
    return hits;
  endfunction

  // ===========================================================================
  // Overlap expectation
  // ===========================================================================
  logic [ENTRIES-1:0] x_ovl_hit;
  logic [ENTRIES-1:0] x_ovl_prec;
  logic x_ovl_err;
  logic x_ovl_pair;
  logic [BANKS-1:0] x_ovl_bank_en;

  task automatic expect_overlap(logic [2*KEY_W-1:0] value, logic [2*KEY_W-1:0] mask,
                                logic [DNB_PRI_W-1:0] row_priority, logic [DNB_RID_W-1:0] rule_id,
                                logic [BANKS-1:0] bank_en, logic pair);
    logic [ENTRIES-1:0] single;
    logic [ENTRIES-1:0] high;
    x_ovl_err = 1'b0;
    x_ovl_pair = pair;
    x_ovl_bank_en = bank_en;
    for (int b = 0; b < BANKS; b++) begin
      for (int r = 0; r < ROWS; r++) begin
        int e = b * ROWS + r;
        single[e] = bank_en[b] && overlap_candidate(m_state[e]) &&
            ternary_overlap(value[KEY_W-1:0], mask[KEY_W-1:0], e);
        high[e] = bank_en[b] && overlap_candidate(m_state[e]) &&
            ternary_overlap(value[2*KEY_W-1:KEY_W], mask[2*KEY_W-1:KEY_W], e);
        if (bank_en[b] && (parity_bad(e) || !legal_state(m_state[e]))) x_ovl_err = 1'b1;
        x_ovl_prec[e] = precedes(e, row_priority, rule_id);
      end
    end
    if (!pair) begin
      x_ovl_hit = single;
    end else begin
      x_ovl_hit = '0;
      for (int b = 0; b + 1 < BANKS; b += 2) begin
        for (int r = 0; r < ROWS; r++) begin
          x_ovl_hit[b*ROWS+r] = single[b*ROWS+r] && high[(b+1)*ROWS+r];
        end
      end
    end
  endtask

  // ===========================================================================
  // Check bookkeeping
  // ===========================================================================
  int checks = 0;
  int errors = 0;
  int cycle = 0;
  int hit_cycles = 0;
  int hit_bits = 0;
  int ovl_bits = 0;
  int inject_count = 0;
  int clean_cycles = 0;
  int op_count[16];
  int held_count[16];

  task automatic fail(string what);
    errors++;
    if (errors <= MAX_REPORT) $error("tb_ta %m cycle %0d time %0t: %s", cycle, $time, what);
  endtask

  task automatic check_bit(string what, logic observed, logic expected);
    checks++;
    if (observed !== expected)
      fail($sformatf("%s observed %b expected %b", what, observed, expected));
  endtask

  task automatic check_vec(string what, logic [ENTRIES-1:0] observed, logic [ENTRIES-1:0] expected);
    checks++;
    if (observed !== expected) begin
      string rows = "";
      for (int e = 0; e < ENTRIES; e++) begin
        if (observed[e] !== expected[e])
          rows = {rows, $sformatf(" %0d:%b/%b(state %b)", e, observed[e], expected[e], m_state[e])};
      end
      fail($sformatf("%s differs at row:observed/expected%s", what, rows));
    end
  endtask

  // ===========================================================================
  // Stimulus helpers
  // ===========================================================================
  int hot_bit[HOT];

  function automatic logic [KEY_W-1:0] random_word();
    logic [KEY_W+31:0] word;
    for (int i = 0; i < KEY_W; i += 32) word[i+:32] = $urandom;
    return word[KEY_W-1:0];
  endfunction

  function automatic logic [KEY_W-1:0] sparse_mask(int cares);
    logic [KEY_W-1:0] mask = '1;
    for (int i = 0; i < cares; i++) mask[hot_bit[$urandom_range(HOT-1)]] = 1'b0;
    return mask;
  endfunction

  function automatic logic [KEY_W-1:0] dense_mask();
    logic [KEY_W-1:0] mask;
    for (int i = 0; i < KEY_W; i++) mask[i] = ($urandom_range(7) != 0);
    return mask;
  endfunction

  function automatic int random_row();
    return $urandom_range(ENTRIES - 1);
  endfunction

  // one half of a written or overlap entry, value and mask
  task automatic random_half(output logic [KEY_W-1:0] value, output logic [KEY_W-1:0] mask,
                             input int like_row);
    int pick = $urandom_range(9);
    value = random_word();
    if (pick < 6) begin
      mask = sparse_mask($urandom_range(5));
    end else if (pick < 8) begin
      mask  = dense_mask();
      value = (m_value[like_row] & ~mask) | (value & mask);
    end else begin
      mask = dense_mask();
    end
  endtask

  function automatic logic [KEY_W-1:0] key_for_bank(int b);
    logic [KEY_W-1:0] key = random_word();
    if ($urandom_range(1)) begin
      int e = b * ROWS + $urandom_range(ROWS - 1);
      key = (m_value[e] & ~m_mask[e]) | (key & m_mask[e]);
      if ($urandom_range(4) == 0) key[$urandom_range(KEY_W-1)] ^= 1'b1;
    end
    return key;
  endfunction

  function automatic logic [DNB_RID_W-1:0] random_rule_id();
    return ($urandom_range(9) == 0) ? DNB_RID_W'($urandom) : DNB_RID_W'($urandom_range(5));
  endfunction

  function automatic logic [DNB_PRI_W-1:0] random_priority();
    return ($urandom_range(9) == 0) ? DNB_PRI_W'($urandom) : DNB_PRI_W'($urandom_range(5));
  endfunction

  // Upsets come in phases. Between them the testbench rewrites every faulty row
  // so that the table-wide flags (ta_err_any, ta_ovl_err) also see a clean table.
  logic upset_phase = 1'b1;

  function automatic int faulty_row();
    for (int e = 0; e < ENTRIES; e++) if (parity_bad(e) || !legal_state(m_state[e])) return e;
    return -1;
  endfunction

  function automatic logic [2:0] random_write_state();
    int pick = $urandom_range(upset_phase ? 19 : 18);
    if (pick < 5) return DNB_ST_FREE;
    if (pick < 11) return DNB_ST_PENDING;
    if (pick < 19) return DNB_ST_VALID;
    return 3'($urandom);
  endfunction

  // ===========================================================================
  // Upsets by hierarchical reference
  // ===========================================================================
  event inject_event;
  int   inject_bank;
  int   inject_row;
  int   inject_field;
  int   inject_bit;

  for (genvar b = 0; b < BANKS; b++) begin : g_inject
    always @(inject_event) begin
      if (inject_bank == b) begin
        case (inject_field)
          0:
          dut.g_bank[b].u_bank.ta_value_q[inject_row][inject_bit] =
              ~dut.g_bank[b].u_bank.ta_value_q[inject_row][inject_bit];
          1:
          dut.g_bank[b].u_bank.ta_mask_q[inject_row][inject_bit] =
              ~dut.g_bank[b].u_bank.ta_mask_q[inject_row][inject_bit];
          2:
          dut.g_bank[b].u_bank.ta_priority_q[inject_row][inject_bit] =
              ~dut.g_bank[b].u_bank.ta_priority_q[inject_row][inject_bit];
          3:
          dut.g_bank[b].u_bank.ta_rule_id_q[inject_row][inject_bit] =
              ~dut.g_bank[b].u_bank.ta_rule_id_q[inject_row][inject_bit];
          4:
          dut.g_bank[b].u_bank.ta_version_q[inject_row] =
              ~dut.g_bank[b].u_bank.ta_version_q[inject_row];
          5:
          dut.g_bank[b].u_bank.ta_poison_q[inject_row] =
              ~dut.g_bank[b].u_bank.ta_poison_q[inject_row];
          6:
          dut.g_bank[b].u_bank.ta_parity_q[inject_row] =
              ~dut.g_bank[b].u_bank.ta_parity_q[inject_row];
          default:
          dut.g_bank[b].u_bank.ta_state_q[inject_row][inject_bit] =
              ~dut.g_bank[b].u_bank.ta_state_q[inject_row][inject_bit];
        endcase
      end
    end
  end

  task automatic inject_upset();
    int e = random_row();
    inject_bank  = e / ROWS;
    inject_row   = e % ROWS;
    inject_field = $urandom_range(7);
    case (inject_field)
      0: begin
        inject_bit = $urandom_range(KEY_W - 1);
        m_value[e][inject_bit] ^= 1'b1;
      end
      1: begin
        inject_bit = $urandom_range(KEY_W - 1);
        m_mask[e][inject_bit] ^= 1'b1;
      end
      2: begin
        inject_bit = $urandom_range(DNB_PRI_W - 1);
        m_priority[e][inject_bit] ^= 1'b1;
      end
      3: begin
        inject_bit = $urandom_range(DNB_RID_W - 1);
        m_rule_id[e][inject_bit] ^= 1'b1;
      end
      4: m_version[e] ^= 1'b1;
      5: m_poison[e] ^= 1'b1;
      6: m_parity[e] ^= 1'b1;
      default: begin
        inject_bit = $urandom_range(2);
        m_state[e][inject_bit] ^= 1'b1;
      end
    endcase
    inject_count++;
    ->inject_event;
    #1;
  endtask

  // ===========================================================================
  // Driving one cycle
  // ===========================================================================
  logic [ENTRIES-1:0] x_hit;
  logic x_pair;
  logic x_rsp;
  logic rd_expected = 1'b0;
  logic ovl_expected = 1'b0;
  logic [KEY_W-1:0] x_rd_value;
  logic [KEY_W-1:0] x_rd_mask;
  logic [DNB_PRI_W-1:0] x_rd_priority;
  logic [DNB_RID_W-1:0] x_rd_rule_id;
  logic x_rd_version;
  logic x_rd_poison;
  logic [2:0] x_rd_state;
  logic x_rd_parity_err;

  task automatic drive_idle();
    ms_ta_op         = DNB_OP_NOP;
    ms_ta_row        = ROW_AW'($urandom);
    ms_ta_src_row    = ROW_AW'($urandom);
    ms_ta_value      = {random_word(), random_word()};
    ms_ta_mask       = {random_word(), random_word()};
    ms_ta_priority   = DNB_PRI_W'($urandom);
    ms_ta_rule_id    = DNB_RID_W'($urandom);
    ms_ta_version    = 1'($urandom);
    ms_ta_poison     = 1'($urandom);
    ms_ta_state      = 3'($urandom);
    ms_ta_bank_en    = BANKS'($urandom);
    ms_ta_pair       = 1'b0;
    ms_ta_ovl_one    = {random_word(), random_word()};
    ms_ta_ovl_zero   = {random_word(), random_word()};
    ms_ta_ovl_bank   = '0;
    kb_ta_bank_en_s2 = '0;
    kb_ta_pair_s2    = 1'($urandom);
    for (int b = 0; b < BANKS; b++) kb_ta_key_s2[b*KEY_W+:KEY_W] = random_word();
    x_hit  = '0;
    x_pair = kb_ta_pair_s2;
    x_rsp  = 1'b0;
  endtask

  task automatic drive_search();
    logic [BANKS-1:0] bank_en;
    logic pair;
    drive_idle();
    pair = (BANKS >= 2) && ($urandom_range(3) == 0);
    bank_en = BANKS'($urandom);
    if ($urandom_range(3) == 0) bank_en = '1;
    if (pair) begin
      for (int b = 0; b + 1 < BANKS; b += 2) bank_en[b+1] = bank_en[b];
      if (BANKS % 2 == 1) bank_en[BANKS-1] = 1'b0;
    end
    for (int b = 0; b < BANKS; b++) kb_ta_key_s2[b*KEY_W+:KEY_W] = key_for_bank(b);
    kb_ta_bank_en_s2 = bank_en;
    kb_ta_pair_s2    = pair;
    x_hit            = expect_hits(kb_ta_key_s2, bank_en, pair);
    x_pair           = pair;
  endtask

  task automatic fill_contents(int like_row);
    logic [KEY_W-1:0] value;
    logic [KEY_W-1:0] mask;
    random_half(value, mask, like_row);
    ms_ta_value[KEY_W-1:0] = value;
    ms_ta_mask[KEY_W-1:0]  = mask;
    random_half(value, mask, like_row < ENTRIES - ROWS ? like_row + ROWS : like_row);
    ms_ta_value[2*KEY_W-1:KEY_W] = value;
    ms_ta_mask[2*KEY_W-1:KEY_W] = mask;
    ms_ta_priority = random_priority();
    ms_ta_rule_id = random_rule_id();
    ms_ta_version = 1'($urandom);
    ms_ta_poison = ($urandom_range(15) == 0);
  endtask

  // Overlap key as the scheduler registers it, the odd banks on the high half
  // of a pair
  task automatic form_overlap_key();
    logic [KEY_W-1:0] odd_value;
    logic [KEY_W-1:0] odd_mask;
    odd_value = ms_ta_pair ? ms_ta_value[2*KEY_W-1:KEY_W] : ms_ta_value[KEY_W-1:0];
    odd_mask = ms_ta_pair ? ms_ta_mask[2*KEY_W-1:KEY_W] : ms_ta_mask[KEY_W-1:0];
    ms_ta_ovl_one = {odd_value | odd_mask, ms_ta_value[KEY_W-1:0] | ms_ta_mask[KEY_W-1:0]};
    ms_ta_ovl_zero = {~odd_value | odd_mask, ~ms_ta_value[KEY_W-1:0] | ms_ta_mask[KEY_W-1:0]};
    ms_ta_ovl_bank = ms_ta_bank_en;
  endtask

  // even row of a pair
  function automatic int random_pair_row();
    int b = 2 * $urandom_range(BANKS / 2 - 1);
    return b * ROWS + $urandom_range(ROWS - 1);
  endfunction

  task automatic drive_op(logic [3:0] op);
    int e;
    int src;
    logic held;
    drive_idle();
    ms_ta_op = op;
    x_rsp = 1'b1;
    op_count[op]++;
    case (op)
      DNB_OP_WRITE: begin
        ms_ta_pair = (BANKS >= 2) && ($urandom_range(2) == 0);
        e = ms_ta_pair ? random_pair_row() : random_row();
        if (!upset_phase && faulty_row() >= 0 && $urandom_range(3) != 0) begin
          ms_ta_pair = 1'b0;
          e = faulty_row();
        end
        fill_contents(random_row());
        ms_ta_row   = ROW_AW'(e);
        ms_ta_state = random_write_state();
        model_write(e, ms_ta_value[KEY_W-1:0], ms_ta_mask[KEY_W-1:0], ms_ta_priority, ms_ta_rule_id,
                    ms_ta_version, ms_ta_poison, ms_ta_state);
        if (ms_ta_pair) begin
          model_write(e + ROWS, ms_ta_value[2*KEY_W-1:KEY_W], ms_ta_mask[2*KEY_W-1:KEY_W],
                      ms_ta_priority, ms_ta_rule_id, ms_ta_version, ms_ta_poison, ms_ta_state);
        end
      end

      DNB_OP_READ: begin
        e               = random_row();
        ms_ta_row       = ROW_AW'(e);
        x_rd_value      = m_value[e];
        x_rd_mask       = m_mask[e];
        x_rd_priority   = m_priority[e];
        x_rd_rule_id    = m_rule_id[e];
        x_rd_version    = m_version[e];
        x_rd_poison     = m_poison[e];
        x_rd_state      = m_state[e];
        x_rd_parity_err = parity_bad(e);
      end

      DNB_OP_OVERLAP: begin
        logic [KEY_W-1:0] value;
        logic [KEY_W-1:0] mask;
        ms_ta_pair = (BANKS >= 2) && ($urandom_range(2) == 0);
        e = random_row();
        random_half(value, mask, e);
        ms_ta_value[KEY_W-1:0] = value;
        ms_ta_mask[KEY_W-1:0]  = mask;
        random_half(value, mask, e < ENTRIES - ROWS ? e + ROWS : e);
        ms_ta_value[2*KEY_W-1:KEY_W] = value;
        ms_ta_mask[2*KEY_W-1:KEY_W]  = mask;
        if ($urandom_range(7) == 0) ms_ta_mask = '1;
        ms_ta_priority = random_priority();
        ms_ta_rule_id  = random_rule_id();
        if ($urandom_range(2) == 0) ms_ta_bank_en = '1;
        if (ms_ta_pair) begin
          for (int b = 0; b + 1 < BANKS; b += 2) ms_ta_bank_en[b+1] = ms_ta_bank_en[b];
          if (BANKS % 2 == 1) ms_ta_bank_en[BANKS-1] = 1'b0;
        end
        form_overlap_key();
        expect_overlap(ms_ta_value, ms_ta_mask, ms_ta_priority, ms_ta_rule_id, ms_ta_bank_en,
                       ms_ta_pair);
      end

      DNB_OP_COMMIT, DNB_OP_RETIRE, DNB_OP_SWAP: begin
        ms_ta_rule_id = random_rule_id();
        ms_ta_version = 1'($urandom);
        held = any_fault();
        if (held) held_count[op]++;
        for (int i = 0; i < ENTRIES; i++) begin
          // Rows in error keep their state under a broadcast, and a slot
          // with a row fault anywhere holds the whole broadcast
          if (!held && m_rule_id[i] == ms_ta_rule_id && !row_error(i)) begin
            logic same = (m_version[i] == ms_ta_version);
            if (op == DNB_OP_COMMIT && same && m_state[i] == DNB_ST_PENDING)
              m_state[i] = DNB_ST_VALID;
            else if (op == DNB_OP_RETIRE && same && live(m_state[i])) m_state[i] = DNB_ST_FREE;
            else if (op == DNB_OP_SWAP && same && m_state[i] == DNB_ST_PENDING)
              m_state[i] = DNB_ST_VALID;
            else if (op == DNB_OP_SWAP && !same && live(m_state[i])) m_state[i] = DNB_ST_FREE;
          end
        end
      end

      DNB_OP_MOVE: begin
        e   = random_row();
        src = random_row();
        while (src == e) src = random_row();
        fill_contents(src);
        ms_ta_row     = ROW_AW'(e);
        ms_ta_src_row = ROW_AW'(src);
        model_write(e, ms_ta_value[KEY_W-1:0], ms_ta_mask[KEY_W-1:0], ms_ta_priority, ms_ta_rule_id,
                    ms_ta_version, ms_ta_poison, DNB_ST_VALID);
        m_state[src] = DNB_ST_FREE;
      end

      DNB_OP_STATE: begin
        ms_ta_pair  = (BANKS >= 2) && ($urandom_range(2) == 0);
        e           = ms_ta_pair ? random_pair_row() : random_row();
        ms_ta_row   = ROW_AW'(e);
        ms_ta_state = random_write_state();
        m_state[e]  = ms_ta_state;
        if (ms_ta_pair) m_state[e+ROWS] = ms_ta_state;
      end

      default: x_rsp = 1'b0;
    endcase
    rd_expected  = (op == DNB_OP_READ) ? 1'b1 : (op == DNB_OP_NOP ? rd_expected : 1'b0);
    ovl_expected = (op == DNB_OP_OVERLAP) ? 1'b1 : (op == DNB_OP_NOP ? ovl_expected : 1'b0);
  endtask

  task automatic random_op();
    int pick = $urandom_range(99);
    if (!upset_phase && faulty_row() >= 0 && pick < 50) pick = 0;
    if (pick < 30) drive_op(DNB_OP_WRITE);
    else if (pick < 40) drive_op(DNB_OP_READ);
    else if (pick < 55) drive_op(DNB_OP_OVERLAP);
    else if (pick < 64) drive_op(DNB_OP_COMMIT);
    else if (pick < 71) drive_op(DNB_OP_RETIRE);
    else if (pick < 78) drive_op(DNB_OP_SWAP);
    else if (pick < 87) drive_op(DNB_OP_MOVE);
    else if (pick < 95) drive_op(DNB_OP_STATE);
    else drive_op(DNB_OP_NOP);
  endtask

  // ===========================================================================
  // Checks after each edge
  // ===========================================================================
  task automatic check_outputs();
    check_vec("ta_hit_s3", ta_hit_s3, x_hit);
    check_bit("ta_pair_s3", ta_pair_s3, x_pair);
    check_bit("ta_rsp_valid", ta_rsp_valid, x_rsp);
    if (x_hit != '0) hit_cycles++;
    hit_bits += $countones(x_hit);

    for (int e = 0; e < ENTRIES; e++) begin
      checks++;
      if (ta_row_rule_id[e*DNB_RID_W+:DNB_RID_W] !== m_rule_id[e] ||
          ta_row_version[e] !== m_version[e] || ta_row_error[e] !== row_error(
              e
          )) begin
        fail($sformatf(
             "row %0d payload observed rule %0d version %b error %b expected %0d %b %b (state %b)",
             e,
             ta_row_rule_id[e*DNB_RID_W+:DNB_RID_W],
             ta_row_version[e],
             ta_row_error[e],
             m_rule_id[e],
             m_version[e],
             row_error(
                 e
             ),
             m_state[e]
             ));
      end
    end

    begin
      logic [BANKS-1:0] empty;
      logic err_any = 1'b0;
      for (int b = 0; b < BANKS; b++) begin
        empty[b] = 1'b1;
        for (int r = 0; r < ROWS; r++) begin
          int e = b * ROWS + r;
          if (m_state[e] != DNB_ST_FREE) empty[b] = 1'b0;
          if (parity_bad(e) || !legal_state(m_state[e])) err_any = 1'b1;
        end
      end
      checks++;
      if (ta_bank_empty !== empty)
        fail($sformatf("ta_bank_empty observed %b expected %b", ta_bank_empty, empty));
      check_bit("ta_err_any", ta_err_any, err_any);
      if (!err_any) clean_cycles++;
    end

    if (rd_expected) begin
      checks++;
      if (ta_rd_value !== x_rd_value || ta_rd_mask !== x_rd_mask ||
          ta_rd_priority !== x_rd_priority || ta_rd_rule_id !== x_rd_rule_id ||
          ta_rd_version !== x_rd_version || ta_rd_poison !== x_rd_poison ||
          ta_rd_state !== x_rd_state || ta_rd_parity_err !== x_rd_parity_err) begin
        fail($sformatf(
             {
               "read observed priority %0d rule %0d version %b poison %b state %b",
               " parity_err %b value %0s mask %0s, expected %0d %0d %b %b %b %b"
             },
             ta_rd_priority,
             ta_rd_rule_id,
             ta_rd_version,
             ta_rd_poison,
             ta_rd_state,
             ta_rd_parity_err,
             ta_rd_value === x_rd_value ? "equal" : "differs",
             ta_rd_mask === x_rd_mask ? "equal" : "differs",
             x_rd_priority,
             x_rd_rule_id,
             x_rd_version,
             x_rd_poison,
             x_rd_state,
             x_rd_parity_err
             ));
      end
    end

    if (ovl_expected) begin
      ovl_bits += $countones(x_ovl_hit);
      check_vec($sformatf("ta_ovl_hit (pair %b, scope %b)", x_ovl_pair, x_ovl_bank_en), ta_ovl_hit,
                x_ovl_hit);
      check_vec("ta_ovl_prec (overlapping rows)", ta_ovl_prec & x_ovl_hit, x_ovl_prec & x_ovl_hit);
      check_bit("ta_ovl_err", ta_ovl_err, x_ovl_err);
    end
  endtask

  // ===========================================================================
  // Handshake-free properties
  // ===========================================================================
  function automatic logic [ENTRIES-1:0] odd_rows();
    logic [ENTRIES-1:0] rows = '0;
    for (int b = 1; b < BANKS; b += 2) rows[b*ROWS+:ROWS] = '1;
    return rows;
  endfunction

  function automatic logic [ENTRIES-1:0] bank_rows(logic [BANKS-1:0] bank_en);
    logic [ENTRIES-1:0] rows;
    for (int b = 0; b < BANKS; b++) rows[b*ROWS+:ROWS] = {ROWS{bank_en[b]}};
    return rows;
  endfunction

  logic checking = 1'b0;

  a_rsp_after_op :
  assert property (@(posedge clk) disable iff (!checking) ms_ta_op != DNB_OP_NOP |=> ta_rsp_valid);
  a_no_rsp_after_nop :
  assert property (@(posedge clk) disable iff (!checking) ms_ta_op == DNB_OP_NOP |=> !ta_rsp_valid);
  a_pair_odd_quiet :
  assert property (@(posedge clk) disable iff (!checking)
                   ta_pair_s3 |-> (ta_hit_s3 & odd_rows()) == '0);
  a_hit_in_enabled_bank :
  assert property (@(posedge clk) disable iff (!checking) 1'b1 |=> (ta_hit_s3 & ~bank_rows(
      $past(kb_ta_bank_en_s2)
  )) == '0);
  a_rsp_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> !ta_rsp_valid);

  // ===========================================================================
  // Sequence
  // ===========================================================================
  initial begin
    int frame_slot;
    int gap;
    done = 1'b0;
    for (int i = 0; i < HOT; i++) hot_bit[i] = $urandom_range(KEY_W - 1);
    hot_bit[0] = 0;
    hot_bit[1] = KEY_W - 1;
    drive_idle();
    #1 rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    // clearing sweep, one write per cycle
    for (int e = 0; e < ENTRIES; e++) begin
      drive_idle();
      ms_ta_op    = DNB_OP_WRITE;
      ms_ta_row   = ROW_AW'(e);
      ms_ta_value = '0;
      ms_ta_mask  = '0;
      ms_ta_priority = '0;
      ms_ta_rule_id = '0;
      ms_ta_version = 1'b0;
      ms_ta_poison = 1'b0;
      ms_ta_state = DNB_ST_FREE;
      model_write(e, '0, '0, '0, '0, 1'b0, 1'b0, DNB_ST_FREE);
      @(negedge clk);
      cycle++;
      check_bit("ta_rsp_valid in sweep", ta_rsp_valid, 1'b1);
    end
    drive_idle();
    @(negedge clk);
    cycle++;
    checking = 1'b1;

    // random traffic in frames, with bursts of back-to-back operations
    frame_slot = 0;
    gap = 0;
    for (int step = 0; step < STEPS; step++) begin
      check_outputs();
      if (step % 800 == 0) upset_phase = !upset_phase || (step == 0);
      if (upset_phase && $urandom_range(39) == 0) inject_upset();
      if (gap > 0) begin
        gap--;
        random_op();
      end else if (frame_slot == 3) begin
        random_op();
        if ($urandom_range(4) == 0) gap = $urandom_range(6);
      end else if ($urandom_range(9) != 0) begin
        drive_search();
      end else begin
        drive_idle();
      end
      frame_slot = (frame_slot + 1) % DNB_FRAME;
      @(negedge clk);
      cycle++;
      if (cycle > WATCHDOG) $fatal(1, "tb_ta %m: watchdog at cycle %0d", cycle);
    end
    check_outputs();

    $display(
        "tb_ta %m: BANKS=%0d ROWS=%0d KEY_W=%0d, %0d cycles, %0d upsets, %0d searches with hits, %0d hit bits, %0d overlap bits, %0d cycles without row faults",
        BANKS, ROWS, KEY_W, cycle, inject_count, hit_cycles, hit_bits, ovl_bits, clean_cycles);
    $display(
        "tb_ta %m: ops write %0d read %0d overlap %0d commit %0d retire %0d swap %0d move %0d state %0d nop %0d",
        op_count[DNB_OP_WRITE], op_count[DNB_OP_READ], op_count[DNB_OP_OVERLAP],
        op_count[DNB_OP_COMMIT], op_count[DNB_OP_RETIRE], op_count[DNB_OP_SWAP],
        op_count[DNB_OP_MOVE], op_count[DNB_OP_STATE], op_count[DNB_OP_NOP]);
    $display("tb_ta %m: broadcasts held on a row fault, commit %0d retire %0d swap %0d",
             held_count[DNB_OP_COMMIT], held_count[DNB_OP_RETIRE], held_count[DNB_OP_SWAP]);
    $display("tb_ta %m: %0d checks, %0d errors", checks, errors);
    done = 1'b1;
  end

endmodule

// =============================================================================
// Two array sizes side by side
// =============================================================================
module tb_ta;

  logic wide_done;
  logic tiny_done;

  tb_ta_bench #(
      .BANKS(8),
      .ROWS (8),
      .KEY_W(160)
  ) u_wide (
      .done(wide_done)
  );

  tb_ta_bench #(
      .BANKS(2),
      .ROWS (4),
      .KEY_W(16)
  ) u_tiny (
      .done(tiny_done)
  );

  initial begin
    int checks;
    int errors;
    wait (wide_done === 1'b1 && tiny_done === 1'b1);
    checks = u_wide.checks + u_tiny.checks;
    errors = u_wide.errors + u_tiny.errors;
    $display("tb_ta: %0d checks, %0d errors", checks, errors);
    if (errors != 0) $fatal(1, "tb_ta: %0d mismatches against the model", errors);
    $finish;
  end

endmodule
