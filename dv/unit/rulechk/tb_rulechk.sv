// =============================================================================
// tb_rulechk.sv : rule invariant checker on the real array and scheduler
// =============================================================================

// Stand-in for the engine, holding only its free counts
module tb_rulechk_engine (
    input  logic          clk,
    input  logic          rst_n,
    input  logic [1023:0] ta_row_free,
    input  logic [  15:0] hu_bank_bind,
    output logic [  10:0] free_ipv4,
    output logic [  10:0] free_ipv6,
    output logic [  10:0] free_egress
);

  dnb_ue_free #(
      .BANKS(8),
      .ROWS (128)
  ) u_free (
      .clk         (clk),
      .rst_n       (rst_n),
      .ta_row_free (ta_row_free),
      .hu_bank_bind(hu_bank_bind),
      .free_ipv4   (free_ipv4),
      .free_ipv6   (free_ipv6),
      .free_egress (free_egress)
  );

endmodule

// Array, scheduler and rule table under the names they have at the top level
module tb_rulechk_dut (
    input  logic         clk,
    input  logic         rst_n,
    input  logic [ 15:0] hu_bank_bind,
    input  logic         hu_ms_req,
    input  logic [  3:0] hu_ms_op,
    input  logic [  9:0] hu_ms_row,
    input  logic [  9:0] hu_ms_src_row,
    input  logic [319:0] hu_ms_value,
    input  logic [319:0] hu_ms_mask,
    input  logic [ 15:0] hu_ms_priority,
    input  logic [  9:0] hu_ms_rule_id,
    input  logic         hu_ms_version,
    input  logic         hu_ms_poison,
    input  logic [  2:0] hu_ms_state,
    input  logic         hu_ms_pair,
    input  logic         engine_port,
    output logic         ms_hu_gnt,
    output logic         ms_init_done,
    input  logic         ue_rt_req,
    input  logic [  9:0] ue_rt_addr,
    input  logic [119:0] ue_rt_wdata,
    output logic         rt_ue_ack,
    input  logic         ue_hu_idle
);

  localparam int BANKS = 8;
  localparam int ROWS = 128;
  localparam int KEY_W = 160;
  localparam int ENTRIES = BANKS * ROWS;

  logic [           3:0] ms_ta_op;
  logic [           9:0] ms_ta_row;
  logic [           9:0] ms_ta_src_row;
  logic [   2*KEY_W-1:0] ms_ta_value;
  logic [   2*KEY_W-1:0] ms_ta_mask;
  logic [          15:0] ms_ta_priority;
  logic [           9:0] ms_ta_rule_id;
  logic                  ms_ta_version;
  logic                  ms_ta_poison;
  logic [           2:0] ms_ta_state;
  logic [     BANKS-1:0] ms_ta_bank_en;
  logic                  ms_ta_pair;
  logic [   2*KEY_W-1:0] ms_ta_ovl_one;
  logic [   2*KEY_W-1:0] ms_ta_ovl_zero;
  logic [     BANKS-1:0] ms_ta_ovl_bank;
  logic [           9:0] ms_slot_vec;
  logic [   ENTRIES-1:0] ta_hit_s3;
  logic                  ta_pair_s3;
  logic [ENTRIES*10-1:0] ta_row_rule_id;
  logic [   ENTRIES-1:0] ta_row_version;
  logic [   ENTRIES-1:0] ta_row_error;
  logic [   ENTRIES-1:0] ta_row_fault;
  logic [   ENTRIES-1:0] ta_row_free;
  logic [ ENTRIES*3-1:0] ta_row_state;
  logic                  ms_ue_gnt;
  logic                  ms_host_gnt;

  // The bench's operations reach the scheduler as the host's or, with
  // engine_port set, as the engine's
  assign ms_hu_gnt = ms_host_gnt | ms_ue_gnt;
  logic [     BANKS-1:0] ta_bank_empty;
  logic                  ta_err_any;
  logic                  ta_rsp_valid;
  logic [     KEY_W-1:0] ta_rd_value;
  logic [     KEY_W-1:0] ta_rd_mask;
  logic [          15:0] ta_rd_priority;
  logic [           9:0] ta_rd_rule_id;
  logic                  ta_rd_version;
  logic                  ta_rd_poison;
  logic [           2:0] ta_rd_state;
  logic                  ta_rd_parity_err;
  logic [   ENTRIES-1:0] ta_ovl_hit;
  logic [   ENTRIES-1:0] ta_ovl_prec;
  logic                  ta_ovl_err;
  logic                  rt_init_done;
  logic [          10:0] free_ipv4;
  logic [          10:0] free_ipv6;
  logic [          10:0] free_egress;

  dnb_ms_sched #(
      .BANKS(BANKS),
      .ROWS (ROWS),
      .KEY_W(KEY_W)
  ) u_ms (
      .clk            (clk),
      .rst_n          (rst_n),
      .ue_ms_req      (hu_ms_req & engine_port),
      .ue_ms_op       (hu_ms_op),
      .ue_ms_row      (hu_ms_row),
      .ue_ms_src_row  (hu_ms_src_row),
      .ue_ms_value    (hu_ms_value),
      .ue_ms_mask     (hu_ms_mask),
      .ue_ms_priority (hu_ms_priority),
      .ue_ms_rule_id  (hu_ms_rule_id),
      .ue_ms_version  (hu_ms_version),
      .ue_ms_poison   (hu_ms_poison),
      .ue_ms_state    (hu_ms_state),
      .ue_ms_bank_en  ('1),
      .ue_ms_pair     (hu_ms_pair),
      .ms_ue_gnt      (ms_ue_gnt),
      .ms_ue_rsp_valid(),
      .sc_ms_req      (1'b0),
      .sc_ms_op       (4'd0),
      .sc_ms_row      (10'd0),
      .sc_ms_src_row  (10'd0),
      .sc_ms_value    ('0),
      .sc_ms_mask     ('0),
      .sc_ms_priority (16'd0),
      .sc_ms_rule_id  (10'd0),
      .sc_ms_version  (1'b0),
      .sc_ms_poison   (1'b0),
      .sc_ms_state    (3'd0),
      .sc_ms_bank_en  ('0),
      .sc_ms_pair     (1'b0),
      .ms_sc_gnt      (),
      .ms_sc_rsp_valid(),
      .hu_ms_req      (hu_ms_req & ~engine_port),
      .hu_ms_op       (hu_ms_op),
      .hu_ms_row      (hu_ms_row),
      .hu_ms_src_row  (hu_ms_src_row),
      .hu_ms_value    (hu_ms_value),
      .hu_ms_mask     (hu_ms_mask),
      .hu_ms_priority (hu_ms_priority),
      .hu_ms_rule_id  (hu_ms_rule_id),
      .hu_ms_version  (hu_ms_version),
      .hu_ms_poison   (hu_ms_poison),
      .hu_ms_state    (hu_ms_state),
      .hu_ms_bank_en  ('1),
      .hu_ms_pair     (hu_ms_pair),
      .ms_hu_gnt      (ms_host_gnt),
      .ms_hu_rsp_valid(),
      .ms_ta_op       (ms_ta_op),
      .ms_ta_row      (ms_ta_row),
      .ms_ta_src_row  (ms_ta_src_row),
      .ms_ta_value    (ms_ta_value),
      .ms_ta_mask     (ms_ta_mask),
      .ms_ta_priority (ms_ta_priority),
      .ms_ta_rule_id  (ms_ta_rule_id),
      .ms_ta_version  (ms_ta_version),
      .ms_ta_poison   (ms_ta_poison),
      .ms_ta_state    (ms_ta_state),
      .ms_ta_bank_en  (ms_ta_bank_en),
      .ms_ta_pair     (ms_ta_pair),
      .ms_ta_ovl_one  (ms_ta_ovl_one),
      .ms_ta_ovl_zero (ms_ta_ovl_zero),
      .ms_ta_ovl_bank (ms_ta_ovl_bank),
      .ms_slot_vec    (ms_slot_vec),
      .as_init_done   (1'b1),
      .ss_init_done   (1'b1),
      .rt_init_done   (rt_init_done),
      .hc_init_done   (1'b1),
      .ms_init_done   (ms_init_done)
  );

  dnb_ta_array #(
      .BANKS(BANKS),
      .ROWS (ROWS),
      .KEY_W(KEY_W)
  ) u_ta (
      .clk             (clk),
      .rst_n           (rst_n),
      .kb_ta_key_s2    ('0),
      .kb_ta_bank_en_s2('0),
      .kb_ta_pair_s2   (1'b0),
      .ta_hit_s3       (ta_hit_s3),
      .ta_pair_s3      (ta_pair_s3),
      .ta_row_rule_id  (ta_row_rule_id),
      .ta_row_version  (ta_row_version),
      .ta_row_error    (ta_row_error),
      .ta_row_fault    (ta_row_fault),
      .ta_row_free     (ta_row_free),
      .ta_row_state    (ta_row_state),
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

  dnb_ue_rtab u_rt (
      .clk                 (clk),
      .rst_n               (rst_n),
      .ue_rt_req           (ue_rt_req),
      .ue_rt_we            (1'b1),
      .ue_rt_addr          (ue_rt_addr),
      .ue_rt_wdata         (ue_rt_wdata),
      .rt_ue_ack           (rt_ue_ack),
      .rt_ue_rvalid        (),
      .rt_ue_rdata         (),
      .rt_ue_corrected     (),
      .rt_ue_uncorrectable (),
      .sc_rt_req           (1'b0),
      .sc_rt_addr          (10'd0),
      .rt_sc_ack           (),
      .rt_sc_rvalid        (),
      .rt_sc_rdata         (),
      .rt_sc_uncorrectable (),
      .rt_init_done        (rt_init_done),
      .rt_err_valid        (),
      .rt_err_uncorrectable(),
      .rt_err_addr         ()
  );

  tb_rulechk_engine u_ue (
      .clk         (clk),
      .rst_n       (rst_n),
      .ta_row_free (ta_row_free),
      .hu_bank_bind(hu_bank_bind),
      .free_ipv4   (free_ipv4),
      .free_ipv6   (free_ipv6),
      .free_egress (free_egress)
  );

endmodule

bind tb_rulechk_dut dnb_rules_chk #(
    .FATAL(1'b0)
) u_rules_chk (
    .clk           (clk),
    .rst_n         (rst_n),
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
    .ue_hu_idle    (ue_hu_idle)
);

// =============================================================================
// Bench
// =============================================================================
module tb_rulechk;

  `include "dnb_entry_defs.vh"
  `include "dnb_cmd_defs.vh"

  localparam int ROWS = 128;
  localparam int KINDS = 5;
  localparam string KIND_NAME[KINDS] = '{"order", "count", "free", "half commit", "rewrite order"};

  logic         clk;
  logic         rst_n;
  logic [ 15:0] hu_bank_bind;
  logic         hu_ms_req;
  logic [  3:0] hu_ms_op;
  logic [  9:0] hu_ms_row;
  logic [  9:0] hu_ms_src_row;
  logic [319:0] hu_ms_value;
  logic [319:0] hu_ms_mask;
  logic [ 15:0] hu_ms_priority;
  logic [  9:0] hu_ms_rule_id;
  logic         hu_ms_version;
  logic         hu_ms_poison;
  logic [  2:0] hu_ms_state;
  logic         hu_ms_pair;
  logic         engine_port;
  logic         ms_hu_gnt;
  logic         ms_init_done;
  logic         ue_rt_req;
  logic [  9:0] ue_rt_addr;
  logic [119:0] ue_rt_wdata;
  logic         rt_ue_ack;
  logic         ue_hu_idle;

  tb_rulechk_dut u_dut (.*);

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // ===========================================================================
  // Host operations through the scheduler
  // ===========================================================================
  // Entries care about the low 16 key bits named by care, every other bit is
  // don't-care. The high half of a pair uses the same rule in bits 160 up.
  function automatic logic [319:0] value_of(input logic [15:0] low, input logic [15:0] high);
    logic [319:0] value;
    value          = '0;
    value[15:0]    = low;
    value[175:160] = high;
    return value;
  endfunction

  function automatic logic [319:0] mask_of(input logic [15:0] low, input logic [15:0] high);
    logic [319:0] mask;
    mask          = '1;
    mask[15:0]    = ~low;
    mask[175:160] = ~high;
    return mask;
  endfunction

  task automatic host_op(input logic [3:0] op, input int row, input int src_row,
                         input logic [319:0] value, input logic [319:0] mask, input int rank,
                         input int rule, input bit version, input logic [2:0] state,
                         input bit poison, input bit pair);
    @(negedge clk);
    hu_ms_req      = 1'b1;
    hu_ms_op       = op;
    hu_ms_row      = 10'(row);
    hu_ms_src_row  = 10'(src_row);
    hu_ms_value    = value;
    hu_ms_mask     = mask;
    hu_ms_priority = 16'(rank);
    hu_ms_rule_id  = 10'(rule);
    hu_ms_version  = version;
    hu_ms_poison   = poison;
    hu_ms_state    = state;
    hu_ms_pair     = pair;
    do @(posedge clk); while (!ms_hu_gnt);
    @(negedge clk);
    hu_ms_req = 1'b0;
    repeat (3) @(negedge clk);
  endtask

  // Row write of one entry, cared bits care with value low (and high for a pair)
  task automatic write_entry(input int row, input logic [15:0] low, input logic [15:0] care,
                             input int rank, input int rule, input logic [2:0] state,
                             input bit poison = 1'b0, input bit pair = 1'b0,
                             input logic [15:0] high = '0, input logic [15:0] high_care = '0);
    host_op(DNB_OP_WRITE, row, 0, value_of(low, high), mask_of(care, high_care), rank, rule, 1'b0,
            state, poison, pair);
  endtask

  task automatic commit(input int rule, input bit version = 1'b0);
    host_op(DNB_OP_COMMIT, 0, 0, '0, '0, 0, rule, version, DNB_ST_FREE, 1'b0, 1'b0);
  endtask

  task automatic move(input int row, input int src_row, input logic [15:0] low,
                      input logic [15:0] care, input int rank, input int rule);
    host_op(DNB_OP_MOVE, row, src_row, value_of(low, 0), mask_of(care, 0), rank, rule, 1'b0,
            DNB_ST_VALID, 1'b0, 1'b0);
  endtask

  // Rule table word through the rule table's engine port
  task automatic table_word(input int rule, input bit version, input int entries);
    logic [119:0] word;
    word                     = '0;
    word[DNB_RT_IN_USE]      = 1'b1;
    word[DNB_RT_VERSION]     = version;
    word[DNB_RT_ENTRIES+:10] = 10'(entries);
    @(negedge clk);
    ue_rt_req   = 1'b1;
    ue_rt_addr  = 10'(rule);
    ue_rt_wdata = word;
    do @(posedge clk); while (!rt_ue_ack);
    @(negedge clk);
    ue_rt_req = 1'b0;
  endtask

  task automatic engine_done();
    @(negedge clk);
    ue_hu_idle = 1'b0;
    repeat (4) @(negedge clk);
    ue_hu_idle = 1'b1;
    repeat (4) @(negedge clk);
  endtask

  // ===========================================================================
  // Expected firings per case
  // ===========================================================================
  int errors;
  int last_fails [KINDS];
  int last_checks[KINDS];

  task automatic expect_case(input string name, input int kind = -1, input int count = 0,
                             input int checked = -1);
    repeat (4) @(negedge clk);
    for (int index = 0; index < KINDS; index++) begin
      int fired;
      int ran;
      fired = u_dut.u_rules_chk.fails[index] - last_fails[index];
      ran   = u_dut.u_rules_chk.checks[index] - last_checks[index];
      if (fired != ((index == kind) ? count : 0)) begin
        errors++;
        $error("%s: %s check fired %0d times, expected %0d", name, KIND_NAME[index], fired,
               (index == kind) ? count : 0);
      end
      if (index == checked && ran == 0) begin
        errors++;
        $error("%s: %s check never ran", name, KIND_NAME[index]);
      end
      last_fails[index]  = u_dut.u_rules_chk.fails[index];
      last_checks[index] = u_dut.u_rules_chk.checks[index];
    end
    $display("%s: %s", name, (kind < 0) ? "quiet" : $sformatf("%s check fired %0d times",
                                                              KIND_NAME[kind], count));
  endtask

  // ===========================================================================
  // Random placement in precedence order
  // ===========================================================================
  // Rules of random priority and random overlap on four key bits are placed in
  // banks 2 and 3 in precedence order and committed in random order.
  localparam int RANDOM_RULES = 40;
  localparam int RANDOM_FIRST_ID = 100;
  localparam int RANDOM_FIRST_ROW = 2 * ROWS;

  int          random_rank [RANDOM_RULES];
  logic [15:0] random_value[RANDOM_RULES];
  logic [15:0] random_care [RANDOM_RULES];
  int          random_row  [RANDOM_RULES];

  function automatic bit random_overlap(input int first, input int second);
    logic [15:0] both;
    both = random_care[first] & random_care[second];
    return ((random_value[first] ^ random_value[second]) & both) == '0;
  endfunction

  function automatic bit random_before(input int first, input int second);
    int first_id;
    int second_id;
    first_id  = RANDOM_FIRST_ID + first;
    second_id = RANDOM_FIRST_ID + second;
    if (random_rank[first] != random_rank[second]) return random_rank[first] < random_rank[second];
    return first_id < second_id;
  endfunction

  task automatic place_random_rules();
    int order[$];
    for (int rule = 0; rule < RANDOM_RULES; rule++) begin
      logic [3:0] low_value;
      logic [3:0] low_care;
      low_value          = 4'($urandom);
      low_care           = 4'($urandom);
      random_rank[rule]  = $urandom_range(7);
      random_value[rule] = 16'h9000 | 16'(low_value & low_care);
      random_care[rule]  = 16'hFF00 | 16'(low_care);
      order.push_back(rule);
    end

    // Rows in precedence order, by insertion into a sorted list
    for (int index = 1; index < RANDOM_RULES; index++) begin
      for (int back = index; back > 0 && random_before(order[back], order[back-1]); back--) begin
        int held;
        held          = order[back];
        order[back]   = order[back-1];
        order[back-1] = held;
      end
    end
    foreach (order[index]) random_row[order[index]] = RANDOM_FIRST_ROW + 3 * index;

    for (int rule = 0; rule < RANDOM_RULES; rule++) begin
      write_entry(random_row[rule], random_value[rule], random_care[rule], random_rank[rule],
                  RANDOM_FIRST_ID + rule, DNB_ST_PENDING);
    end
    order.shuffle();
    foreach (order[index]) commit(RANDOM_FIRST_ID + order[index]);
  endtask

  // Violations that a move of one rule to a new row makes, counted here
  function automatic int moved_violations(input int moved, input int row);
    int count;
    count = 0;
    for (int other = 0; other < RANDOM_RULES; other++) begin
      if (other == moved || !random_overlap(moved, other)) continue;
      if ((random_row[other] < row) != random_before(other, moved)) count++;
    end
    return count;
  endfunction

  // ===========================================================================
  // Sequence
  // ===========================================================================
  localparam int ORDER = 0;
  localparam int COUNT = 1;
  localparam int FREE = 2;
  localparam int HALF = 3;
  localparam int REWRITE = 4;

  initial begin
    errors         = 0;
    engine_port    = 1'b0;
    hu_ms_req      = 1'b0;
    hu_ms_op       = '0;
    hu_ms_row      = '0;
    hu_ms_src_row  = '0;
    hu_ms_value    = '0;
    hu_ms_mask     = '0;
    hu_ms_priority = '0;
    hu_ms_rule_id  = '0;
    hu_ms_version  = 1'b0;
    hu_ms_poison   = 1'b0;
    hu_ms_state    = '0;
    hu_ms_pair     = 1'b0;
    ue_rt_req      = 1'b0;
    ue_rt_addr     = '0;
    ue_rt_wdata    = '0;
    ue_hu_idle     = 1'b1;
    foreach (last_fails[index]) begin
      last_fails[index]  = 0;
      last_checks[index] = 0;
    end

    // Banks 0 to 3 IPv4, 4 and 5 an IPv6 pair, 6 egress, 7 unbound
    hu_bank_bind = {2'd0, 2'd3, 2'd2, 2'd2, 2'd1, 2'd1, 2'd1, 2'd1};
    rst_n        = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    wait (ms_init_done);
    expect_case("initialization sweep", -1, 0, FREE);

    // Precedence order
    write_entry(5, 16'h0100, 16'hFF00, 1, 10, DNB_ST_PENDING);
    write_entry(9, 16'h0105, 16'hFFFF, 2, 11, DNB_ST_PENDING);
    commit(10);
    commit(11);
    expect_case("overlapping rules committed in precedence order", -1, 0, ORDER);

    write_entry(ROWS, 16'h0200, 16'hFF00, 0, 12, DNB_ST_PENDING);
    commit(12);
    expect_case("disjoint rule committed after a lower precedence one");

    write_entry(20, 16'h0300, 16'hFF00, 5, 20, DNB_ST_PENDING);
    commit(20);
    write_entry(30, 16'h0301, 16'hFFFF, 3, 21, DNB_ST_PENDING);
    commit(21);
    expect_case("planted: higher priority committed behind an overlapping rule", ORDER, 1);

    write_entry(40, 16'h0400, 16'hFF00, 7, 31, DNB_ST_PENDING);
    commit(31);
    write_entry(41, 16'h0400, 16'hFFFF, 7, 30, DNB_ST_PENDING);
    commit(30);
    expect_case("planted: equal priority, lower rule ID behind", ORDER, 1);

    write_entry(6 * ROWS, 16'h0100, 16'hFF00, 9, 40, DNB_ST_PENDING);
    commit(40);
    write_entry(6 * ROWS + 2, 16'h0300, 16'hFF00, 0, 42, DNB_ST_PENDING);
    commit(42);
    expect_case("overlap across profiles out of order");

    write_entry(60, 16'h0500, 16'hFF00, 4, 50, DNB_ST_PENDING);
    commit(50);
    write_entry(70, 16'h0501, 16'hFFFF, 6, 51, DNB_ST_PENDING);
    commit(51);
    move(80, 70, 16'h0501, 16'hFFFF, 6, 51);
    expect_case("move that keeps the order", -1, 0, ORDER);
    move(55, 80, 16'h0501, 16'hFFFF, 6, 51);
    expect_case("planted: move in front of a higher priority rule", ORDER, 1);
    move(85, 55, 16'h0501, 16'hFFFF, 6, 51);
    expect_case("move back behind it", -1, 0, ORDER);

    write_entry(90, 16'h0600, 16'hFF00, 9, 60, DNB_ST_VALID, 1'b1);
    write_entry(100, 16'h0601, 16'hFFFF, 1, 61, DNB_ST_PENDING);
    commit(61);
    expect_case("rule behind a poisoned row out of order");

    write_entry(4 * ROWS + 10, 16'h0700, 16'hFF00, 5, 70, DNB_ST_PENDING, 1'b0, 1'b1, 16'h0070,
                16'h00F0);
    commit(70);
    write_entry(4 * ROWS + 30, 16'h0701, 16'hFFFF, 1, 72, DNB_ST_PENDING, 1'b0, 1'b1, 16'h0080,
                16'h00F0);
    commit(72);
    expect_case("IPv6 pair overlapping in one half only");
    write_entry(4 * ROWS + 20, 16'h0701, 16'hFFFF, 2, 71, DNB_ST_PENDING, 1'b0, 1'b1, 16'h0071,
                16'h00FF);
    commit(71);
    expect_case("planted: IPv6 pair out of order", ORDER, 1);

    // In-place rewrites of VALID rows, as a phase unpin makes them
    write_entry(ROWS + 40, 16'h0A00, 16'hFFFF, 5, 90, DNB_ST_PENDING);
    commit(90);
    write_entry(ROWS + 50, 16'h0A01, 16'hFFFF, 3, 91, DNB_ST_PENDING);
    commit(91);
    write_entry(ROWS + 60, 16'h0B00, 16'hFFFF, 7, 92, DNB_ST_PENDING);
    commit(92);
    write_entry(ROWS + 70, 16'h0B01, 16'hFFFF, 8, 93, DNB_ST_PENDING);
    commit(93);
    expect_case("disjoint rules committed");
    engine_port = 1'b1;
    write_entry(ROWS + 70, 16'h0B00, 16'hFFFE, 8, 93, DNB_ST_VALID);
    expect_case("rewrite to overlap a rule ahead of it in order", -1, 0, REWRITE);
    write_entry(ROWS + 70, 16'h0B00, 16'hFFFE, 8, 93, DNB_ST_VALID);
    expect_case("rewrite with the same contents");
    write_entry(ROWS + 50, 16'h0A00, 16'hFFFE, 3, 91, DNB_ST_VALID);
    expect_case("planted: rewrite to overlap a lower priority rule ahead of it", REWRITE, 1);
    write_entry(ROWS + 50, 16'h0A01, 16'hFFFF, 3, 91, DNB_ST_VALID);
    expect_case("rewrite back", -1, 0, REWRITE);
    engine_port = 1'b0;
    write_entry(ROWS + 50, 16'h0A00, 16'hFFFE, 3, 91, DNB_ST_VALID);
    expect_case("host rewrite out of order, which is software's placement");
    write_entry(ROWS + 50, 16'h0A01, 16'hFFFF, 3, 91, DNB_ST_VALID);
    expect_case("host rewrite back");
    write_entry(ROWS + 80, 16'h0A00, 16'hFFFE, 3, 94, DNB_ST_PENDING);
    write_entry(ROWS + 80, 16'h0A00, 16'hFFFE, 4, 94, DNB_ST_PENDING);
    expect_case("PENDING row out of order rewritten");
    write_entry(ROWS + 80, 16'h0000, 16'h0000, 0, 0, DNB_ST_FREE);

    write_entry(4 * ROWS + 50, 16'h0702, 16'hFFFF, 0, 76, DNB_ST_PENDING, 1'b0, 1'b1, 16'h0095,
                16'h00FF);
    commit(76);
    expect_case("IPv6 pair committed apart from the others");
    engine_port = 1'b1;
    write_entry(5 * ROWS + 50, 16'h0075, 16'h00F0, 0, 76, DNB_ST_VALID);
    expect_case("planted: high half of an IPv6 pair rewritten out of order", REWRITE, 1);
    engine_port = 1'b0;
    write_entry(4 * ROWS + 50, 16'h0000, 16'h0000, 0, 0, DNB_ST_FREE, 1'b0, 1'b1);

    place_random_rules();
    expect_case("random rules placed in precedence order", -1, 0, ORDER);

    // Moves of random rules, in front of the first row or behind the last
    for (int round = 0; round < 8; round++) begin
      int moved;
      int row;
      int want;
      moved = $urandom_range(RANDOM_RULES - 1);
      if (round % 2 == 0) row = RANDOM_FIRST_ROW - 1 - round;
      else row = RANDOM_FIRST_ROW + 3 * RANDOM_RULES + round;
      want = moved_violations(moved, row);
      move(row, random_row[moved], random_value[moved], random_care[moved], random_rank[moved],
           RANDOM_FIRST_ID + moved);
      random_row[moved] = row;
      expect_case($sformatf("random move of rule %0d to row %0d", RANDOM_FIRST_ID + moved, row),
                  (want == 0) ? -1 : ORDER, want);
    end

    // Commit of every row of a rule
    write_entry(110, 16'h0800, 16'hFFFF, 3, 80, DNB_ST_PENDING);
    write_entry(111, 16'h0801, 16'hFFFF, 3, 80, DNB_ST_PENDING);
    commit(80);
    expect_case("rule committed whole", -1, 0, HALF);

    write_entry(112, 16'h0810, 16'hFFFF, 3, 81, DNB_ST_PENDING);
    write_entry(113, 16'h0811, 16'hFFFF, 3, 81, DNB_ST_PENDING);
    fork
      commit(81);
      begin
        wait (u_dut.ms_ta_op == DNB_OP_COMMIT);
        @(posedge clk);
        #1;
        u_dut.u_ta.g_bank[0].u_bank.ta_state_q[113] = DNB_ST_PENDING;
      end
    join
    expect_case("planted: row left PENDING after its commit", HALF, 1);
    commit(81);
    expect_case("commit repeated", -1, 0, HALF);

    // Free counts
    @(negedge clk);
    force u_dut.u_ue.u_free.free_ipv4 = 11'd5;
    @(negedge clk);
    release u_dut.u_ue.u_free.free_ipv4;
    expect_case("planted: free count off for one cycle", FREE, 2);

    // Expansion counts, with the poisoned row cleared first
    write_entry(90, 16'h0000, 16'h0000, 0, 0, DNB_ST_FREE);
    table_word(10, 1'b0, 1);
    table_word(11, 1'b0, 1);
    table_word(51, 1'b0, 1);
    table_word(71, 1'b0, 1);
    table_word(80, 1'b0, 2);
    table_word(81, 1'b0, 2);
    u_dut.u_rt.u_ram.mem[11][17] = ~u_dut.u_rt.u_ram.mem[11][17];
    engine_done();
    expect_case("rules holding their expansion counts", -1, 0, COUNT);

    table_word(81, 1'b0, 3);
    engine_done();
    expect_case("planted: rule one entry short", COUNT, 1);

    table_word(81, 1'b0, 2);
    table_word(12, 1'b1, 1);
    engine_done();
    expect_case("planted: rule entries under the other version", COUNT, 2);

    $display("rulechk: order %0d, count %0d, free %0d, half commit %0d, rewrite %0d checks",
             u_dut.u_rules_chk.checks[ORDER], u_dut.u_rules_chk.checks[COUNT],
             u_dut.u_rules_chk.checks[FREE], u_dut.u_rules_chk.checks[HALF],
             u_dut.u_rules_chk.checks[REWRITE]);
    if (errors != 0) begin
      $error("rulechk test FAILED");
    end else begin
      $display("rulechk test PASSED");
    end
    $finish;
  end

  initial begin
    #2000000;
    $error("rulechk test timed out");
    $finish;
  end

endmodule
