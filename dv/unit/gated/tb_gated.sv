// =============================================================================
// tb_gated.sv : gated registers loading data of their own edge
// =============================================================================

// =============================================================================
// Array rows
// =============================================================================
module tb_gated_rows #(
    parameter int BANKS = 2,
    parameter int ROWS  = 4,
    parameter int KEY_W = 160
) (
    output logic done,
    output int   errors,
    output int   checks,
    output int   writes_changed
);

  `include "dnb_params.vh"
  `include "dnb_entry_defs.vh"

  localparam int ENTRIES = BANKS * ROWS;
  localparam int ROW_AW = $clog2(ENTRIES);
  localparam int MAX_REPORT = 20;

  // ===========================================================================
  // Clock, reset and DUT
  // ===========================================================================
  logic clk = 1'b0;
  logic rst_in_n = 1'b0;
  wire  rst_n;
  always #5 clk = ~clk;

  dnb_rst_sync u_rst_sync (
      .clk    (clk),
      .rst_n_i(rst_in_n),
      .rst_n_o(rst_n)
  );

  // Operation registers, as the scheduler drives them
  // Each is written with a nonblocking assignment at the rising edge, so the
  // next slot's fields arrive on the edge that ends the current slot. A row
  // must take the fields from before that edge, as the cells do.
  logic [           DNB_OP_W-1:0] op_q;
  logic [             ROW_AW-1:0] row_q;
  logic [             ROW_AW-1:0] src_row_q;
  logic [            2*KEY_W-1:0] value_q;
  logic [            2*KEY_W-1:0] mask_q;
  logic [          DNB_PRI_W-1:0] priority_q;
  logic [          DNB_RID_W-1:0] rule_id_q;
  logic                           version_q;
  logic                           poison_q;
  logic [        DNB_STATE_W-1:0] state_q;
  logic                           pair_q;

  logic [            ENTRIES-1:0] ta_hit_s3;
  logic                           ta_pair_s3;
  logic [  ENTRIES*DNB_RID_W-1:0] ta_row_rule_id;
  logic [            ENTRIES-1:0] ta_row_version;
  logic [            ENTRIES-1:0] ta_row_error;
  logic [            ENTRIES-1:0] ta_row_fault;
  logic [            ENTRIES-1:0] ta_row_free;
  logic [ENTRIES*DNB_STATE_W-1:0] ta_row_state;
  logic [              BANKS-1:0] ta_bank_empty;
  logic                           ta_err_any;
  logic                           ta_rsp_valid;
  logic [              KEY_W-1:0] ta_rd_value;
  logic [              KEY_W-1:0] ta_rd_mask;
  logic [          DNB_PRI_W-1:0] ta_rd_priority;
  logic [          DNB_RID_W-1:0] ta_rd_rule_id;
  logic                           ta_rd_version;
  logic                           ta_rd_poison;
  logic [        DNB_STATE_W-1:0] ta_rd_state;
  logic                           ta_rd_parity_err;
  logic [            ENTRIES-1:0] ta_ovl_hit;
  logic [            ENTRIES-1:0] ta_ovl_prec;
  logic                           ta_ovl_err;

  dnb_ta_array #(
      .BANKS(BANKS),
      .ROWS (ROWS),
      .KEY_W(KEY_W)
  ) dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .kb_ta_key_s2    ({(BANKS * KEY_W) {1'b0}}),
      .kb_ta_bank_en_s2({BANKS{1'b0}}),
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
      .ms_ta_op        (op_q),
      .ms_ta_row       (row_q),
      .ms_ta_src_row   (src_row_q),
      .ms_ta_value     (value_q),
      .ms_ta_mask      (mask_q),
      .ms_ta_priority  (priority_q),
      .ms_ta_rule_id   (rule_id_q),
      .ms_ta_version   (version_q),
      .ms_ta_poison    (poison_q),
      .ms_ta_state     (state_q),
      .ms_ta_bank_en   ({BANKS{1'b0}}),
      .ms_ta_pair      (pair_q),
      .ms_ta_ovl_one   ({(2 * KEY_W) {1'b0}}),
      .ms_ta_ovl_zero  ({(2 * KEY_W) {1'b0}}),
      .ms_ta_ovl_bank  ({BANKS{1'b0}}),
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
  // Slots and reference rows
  // ===========================================================================
  typedef struct {
    logic [DNB_OP_W-1:0]    op;
    logic [ROW_AW-1:0]      row;
    logic [ROW_AW-1:0]      src_row;
    logic [2*KEY_W-1:0]     value;
    logic [2*KEY_W-1:0]     mask;
    logic [DNB_PRI_W-1:0]   rule_priority;
    logic [DNB_RID_W-1:0]   rule_id;
    logic                   version;
    logic                   poison;
    logic [DNB_STATE_W-1:0] state;
    logic                   pair;
  } slot_t;

  slot_t                   slots      [      $];

  logic  [      KEY_W-1:0] m_value    [ENTRIES];
  logic  [      KEY_W-1:0] m_mask     [ENTRIES];
  logic  [  DNB_PRI_W-1:0] m_priority [ENTRIES];
  logic  [  DNB_RID_W-1:0] m_rule_id  [ENTRIES];
  logic                    m_version  [ENTRIES];
  logic                    m_poison   [ENTRIES];
  logic  [DNB_STATE_W-1:0] m_state    [ENTRIES];
  logic                    m_written  [ENTRIES];

  // Last read, due after the edge that ends the read slot
  logic                    read_due;
  int                      read_entry;

  task automatic fail(input string what);
    errors++;
    if (errors <= MAX_REPORT) $error("tb_gated rows at %0t: %s", $time, what);
  endtask

  function automatic logic [KEY_W*2-1:0] random_wide();
    logic [KEY_W*2-1:0] word;
    word = '0;
    for (int part = 0; part < 2 * KEY_W; part += 32) word = (word << 32) | (2 * KEY_W)'($urandom);
    return word;
  endfunction

  function automatic slot_t idle_slot();
    slot_t slot;
    slot.op            = DNB_OP_NOP;
    slot.row           = '0;
    slot.src_row       = '0;
    slot.value         = random_wide();
    slot.mask          = random_wide();
    slot.rule_priority = DNB_PRI_W'($urandom);
    slot.rule_id       = DNB_RID_W'($urandom);
    slot.version       = 1'($urandom);
    slot.poison        = 1'($urandom);
    slot.state         = DNB_ST_FREE;
    slot.pair          = 1'b0;
    return slot;
  endfunction

  // A write with fresh fields, distinct from those of the slot before
  function automatic slot_t write_slot(input int entry, input logic [DNB_STATE_W-1:0] state,
                                       input logic [DNB_RID_W-1:0] rule_id, input logic version,
                                       input logic pair);
    slot_t slot;
    slot         = idle_slot();
    slot.op      = DNB_OP_WRITE;
    slot.row     = ROW_AW'(entry);
    slot.rule_id = rule_id;
    slot.version = version;
    slot.poison  = 1'b0;
    slot.state   = state;
    slot.pair    = pair;
    return slot;
  endfunction

  function automatic slot_t tag_slot(input logic [DNB_OP_W-1:0] op,
                                     input logic [DNB_RID_W-1:0] rule_id, input logic version);
    slot_t slot;
    slot         = idle_slot();
    slot.op      = op;
    slot.rule_id = rule_id;
    slot.version = version;
    return slot;
  endfunction

  function automatic slot_t read_slot(input int entry);
    slot_t slot;
    slot     = idle_slot();
    slot.op  = DNB_OP_READ;
    slot.row = ROW_AW'(entry);
    return slot;
  endfunction

  function automatic logic row_error(input int entry);
    logic legal;
    legal = m_state[entry] == DNB_ST_FREE || m_state[entry] == DNB_ST_PENDING ||
            m_state[entry] == DNB_ST_VALID;
    return !legal || (m_written[entry] && m_poison[entry]);
  endfunction

  // Contents of one row as the row write defines them
  task automatic model_store(input int entry, input slot_t slot, input logic high_half);
    m_value[entry]    = high_half ? slot.value[KEY_W+:KEY_W] : slot.value[0+:KEY_W];
    m_mask[entry]     = high_half ? slot.mask[KEY_W+:KEY_W] : slot.mask[0+:KEY_W];
    m_priority[entry] = slot.rule_priority;
    m_rule_id[entry]  = slot.rule_id;
    m_version[entry]  = slot.version;
    m_poison[entry]   = slot.poison;
    m_written[entry]  = 1'b1;
  endtask

  // Effect of one slot at the edge that ends it, from the slot's own fields
  task automatic model_slot(input slot_t slot);
    int bank;
    int row;
    int even;
    logic [DNB_STATE_W-1:0] next_state[ENTRIES];
    logic any_error;

    bank = int'(slot.row) / ROWS;
    row = int'(slot.row) % ROWS;
    even = bank & ~1;
    any_error = 1'b0;
    for (int entry = 0; entry < ENTRIES; entry++) any_error |= row_error(entry);
    for (int entry = 0; entry < ENTRIES; entry++) next_state[entry] = m_state[entry];

    case (slot.op)
      DNB_OP_WRITE: begin
        if (slot.pair) begin
          model_store(even * ROWS + row, slot, 1'b0);
          model_store((even + 1) * ROWS + row, slot, 1'b1);
          next_state[even*ROWS+row]     = slot.state;
          next_state[(even+1)*ROWS+row] = slot.state;
        end else begin
          model_store(int'(slot.row), slot, 1'b0);
          next_state[slot.row] = slot.state;
        end
      end
      DNB_OP_MOVE: begin
        model_store(int'(slot.row), slot, 1'b0);
        next_state[slot.src_row] = DNB_ST_FREE;
        next_state[slot.row]     = DNB_ST_VALID;
      end
      DNB_OP_COMMIT, DNB_OP_RETIRE, DNB_OP_SWAP: begin
        for (int entry = 0; entry < ENTRIES && !any_error; entry++) begin
          logic tag_hit;
          logic same;
          tag_hit = m_written[entry] && m_rule_id[entry] == slot.rule_id && !row_error(entry);
          same    = m_version[entry] == slot.version;
          if (tag_hit && (m_state[entry] == DNB_ST_PENDING || m_state[entry] == DNB_ST_VALID) &&
              ((same && slot.op == DNB_OP_RETIRE) || (!same && slot.op == DNB_OP_SWAP))) begin
            next_state[entry] = DNB_ST_FREE;
          end else if (tag_hit && same && m_state[entry] == DNB_ST_PENDING &&
                       slot.op != DNB_OP_RETIRE) begin
            next_state[entry] = DNB_ST_VALID;
          end
        end
      end
      DNB_OP_READ: begin
        read_due   = 1'b1;
        read_entry = int'(slot.row);
      end
      default: ;
    endcase

    for (int entry = 0; entry < ENTRIES; entry++) m_state[entry] = next_state[entry];
  endtask

  // Every row's tag, version and state outputs, and the read port when due
  task automatic check_rows(input string after);
    for (int entry = 0; entry < ENTRIES; entry++) begin
      logic [DNB_STATE_W-1:0] state;
      state = ta_row_state[entry*DNB_STATE_W+:DNB_STATE_W];
      checks++;
      if (state !== m_state[entry]) begin
        fail($sformatf("%s: entry %0d state %b, expected %b", after, entry, state, m_state[entry]));
      end
      if (m_written[entry]) begin
        checks++;
        if (ta_row_rule_id[entry*DNB_RID_W+:DNB_RID_W] !== m_rule_id[entry] ||
            ta_row_version[entry] !== m_version[entry] || ta_row_error[entry] !== row_error(
                entry
            )) begin
          fail($sformatf(
               "%s: entry %0d rule %0d version %b error %b, expected %0d %b %b",
               after,
               entry,
               ta_row_rule_id[entry*DNB_RID_W+:DNB_RID_W],
               ta_row_version[entry],
               ta_row_error[entry],
               m_rule_id[entry],
               m_version[entry],
               row_error(
                   entry
               )
               ));
        end
      end
    end
    if (read_due) begin
      read_due = 1'b0;
      checks++;
      if (ta_rd_value !== m_value[read_entry] || ta_rd_mask !== m_mask[read_entry] ||
          ta_rd_priority !== m_priority[read_entry] || ta_rd_rule_id !== m_rule_id[read_entry] ||
          ta_rd_version !== m_version[read_entry] || ta_rd_poison !== m_poison[read_entry] ||
          ta_rd_state !== m_state[read_entry] || ta_rd_parity_err !== 1'b0) begin
        fail($sformatf(
             {
               "%s: read of entry %0d gives value %h mask %h priority %h rule %0d state %b ",
               "parity error %b, expected value %h mask %h priority %h rule %0d state %b"
             },
             after,
             read_entry,
             ta_rd_value,
             ta_rd_mask,
             ta_rd_priority,
             ta_rd_rule_id,
             ta_rd_state,
             ta_rd_parity_err,
             m_value[read_entry],
             m_mask[read_entry],
             m_priority[read_entry],
             m_rule_id[read_entry],
             m_state[read_entry]
             ));
      end
    end
  endtask

  // Loads the slot's fields at the rising edge, as the scheduler's registers
  task automatic present(input slot_t slot);
    op_q       <= slot.op;
    row_q      <= slot.row;
    src_row_q  <= slot.src_row;
    value_q    <= slot.value;
    mask_q     <= slot.mask;
    priority_q <= slot.rule_priority;
    rule_id_q  <= slot.rule_id;
    version_q  <= slot.version;
    poison_q   <= slot.poison;
    state_q    <= slot.state;
    pair_q     <= slot.pair;
  endtask

  // ===========================================================================
  // Reset release counters
  // ===========================================================================
  // An ungated and a gated counter, both cleared by the synchronized reset,
  // count the edges after the release edge. The release edge itself must
  // leave both at zero, because the flops see the reset still asserted there.
  logic [7:0] plain_count_q;
  logic [7:0] gated_count_q;
  wire        count_clk;

  dnb_clk_gate u_count_gate (
      .clk      (clk),
      .en_i     (1'b1),
      .test_en_i(1'b0),
      .gclk_o   (count_clk)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) plain_count_q <= 8'd0;
    else plain_count_q <= plain_count_q + 8'd1;
  end

  always @(posedge count_clk or negedge rst_n) begin
    if (!rst_n) gated_count_q <= 8'd0;
    else gated_count_q <= gated_count_q + 8'd1;
  end

  // ===========================================================================
  // Sequence
  // ===========================================================================
  task automatic build_slots();
    logic [DNB_STATE_W-1:0] states[2];
    states[0] = DNB_ST_VALID;
    states[1] = DNB_ST_PENDING;

    // Back-to-back writes of every entry, each followed on its loading edge
    // by the next write's fields
    for (int entry = 0; entry < ENTRIES; entry++) begin
      slots.push_back(write_slot(
                      entry, states[entry%2], DNB_RID_W'(entry % 3 + 1), 1'(entry / 3), 1'b0));
    end

    // A write ended by other operations, and reads of every entry
    slots.push_back(write_slot(1, DNB_ST_PENDING, 10'd7, 1'b1, 1'b0));
    slots.push_back(read_slot(0));
    begin
      slot_t poisoned;
      poisoned = write_slot(2, DNB_ST_VALID, 10'd8, 1'b0, 1'b0);
      poisoned.poison = 1'b1;
      slots.push_back(poisoned);
    end
    slots.push_back(idle_slot());
    for (int entry = 0; entry < ENTRIES; entry++) slots.push_back(read_slot(entry));

    // The same row twice in a row, then a pair write, then a move
    slots.push_back(write_slot(3, DNB_ST_PENDING, 10'd5, 1'b0, 1'b0));
    slots.push_back(write_slot(3, DNB_ST_VALID, 10'd6, 1'b1, 1'b0));
    slots.push_back(write_slot(ROWS + 2, DNB_ST_PENDING, 10'd4, 1'b1, 1'b1));
    slots.push_back(write_slot(ROWS + 3, DNB_ST_VALID, 10'd4, 1'b0, 1'b1));
    begin
      slot_t move;
      move         = write_slot(0, DNB_ST_FREE, 10'd9, 1'b0, 1'b0);
      move.op      = DNB_OP_MOVE;
      move.src_row = ROW_AW'(ROWS + 1);
      slots.push_back(move);
    end
    slots.push_back(write_slot(ROWS, DNB_ST_PENDING, 10'd2, 1'b1, 1'b0));
    for (int entry = 0; entry < ENTRIES; entry++) slots.push_back(read_slot(entry));

    // Broadcasts ended by a write of a row that they change, and the reverse
    slots.push_back(write_slot(5, DNB_ST_PENDING, 10'd1, 1'b0, 1'b0));
    slots.push_back(write_slot(6, DNB_ST_PENDING, 10'd1, 1'b0, 1'b0));
    slots.push_back(tag_slot(DNB_OP_COMMIT, 10'd1, 1'b0));
    slots.push_back(write_slot(7, DNB_ST_PENDING, 10'd1, 1'b1, 1'b0));
    slots.push_back(tag_slot(DNB_OP_SWAP, 10'd1, 1'b1));
    slots.push_back(write_slot(5, DNB_ST_PENDING, 10'd2, 1'b0, 1'b0));
    slots.push_back(tag_slot(DNB_OP_RETIRE, 10'd2, 1'b1));
    slots.push_back(tag_slot(DNB_OP_RETIRE, 10'd2, 1'b0));
    for (int entry = 0; entry < ENTRIES; entry++) slots.push_back(read_slot(entry));
    slots.push_back(idle_slot());
  endtask

  initial begin
    done = 1'b0;
    errors = 0;
    checks = 0;
    writes_changed = 0;
    read_due = 1'b0;
    for (int entry = 0; entry < ENTRIES; entry++) begin
      m_state[entry]   = DNB_ST_FREE;
      m_written[entry] = 1'b0;
      m_poison[entry]  = 1'b0;
    end
    present(idle_slot());
    build_slots();

    // Reset released between edges, then two edges through the synchronizer
    repeat (3) @(posedge clk);
    #2 rst_in_n = 1'b1;
    @(posedge clk);
    #1;
    checks++;
    if (rst_n !== 1'b0) fail("synchronized reset released one edge after the input");
    @(posedge clk);
    #1;
    checks++;
    if (rst_n !== 1'b1 || plain_count_q !== 8'd0 || gated_count_q !== 8'd0) begin
      fail($sformatf(
           "release edge: reset %b, counters %0d and %0d, expected 1, 0 and 0",
           rst_n,
           plain_count_q,
           gated_count_q
           ));
    end
    for (int edge_count = 1; edge_count <= 3; edge_count++) begin
      @(posedge clk);
      #1;
      checks++;
      if (plain_count_q !== 8'(edge_count) || gated_count_q !== 8'(edge_count)) begin
        fail($sformatf(
             "%0d edges after release: counters %0d and %0d",
             edge_count,
             plain_count_q,
             gated_count_q
             ));
      end
    end
    @(negedge clk);
    check_rows("after reset");

    // One slot per cycle. The edge that loads slot i ends slot i-1.
    for (int index = 0; index <= slots.size(); index++) begin
      @(posedge clk);
      if (index < slots.size()) present(slots[index]);
      else present(idle_slot());
      @(negedge clk);
      if (index > 0) begin
        slot_t ended;
        ended = slots[index-1];
        if (ended.op == DNB_OP_WRITE || ended.op == DNB_OP_MOVE) begin
          slot_t next;
          next = index < slots.size() ? slots[index] : ended;
          if (next.value != ended.value || next.rule_id != ended.rule_id) writes_changed++;
        end
        model_slot(ended);
        check_rows($sformatf("slot %0d (op %0d, entry %0d)", index - 1, ended.op, ended.row));
      end
    end
    done = 1'b1;
  end

endmodule

// =============================================================================
// Ring fetch buffers
// =============================================================================
module tb_gated_fetch (
    output logic done,
    output int   errors,
    output int   checks,
    output int   beats_back_to_back
);

  `include "dnb_params.vh"
  `include "dnb_cmd_defs.vh"

  localparam int BURSTS = 4;
  localparam int MAX_REPORT = 20;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  logic                    fetch_start;
  logic [  DNB_AXI_AW-1:0] fetch_addr;
  wire                     fetch_busy;
  wire                     fetch_beat_error;
  wire                     fetch_ok;
  wire  [   DNB_CMD_W-1:0] fetch_record;
  logic                    rd_req;
  logic [DNB_RE_BUF_W-1:0] rd_addr;
  wire                     rd_done;
  wire  [   DNB_CMD_W-1:0] rd_data;
  wire                     rd_err;
  wire                     reencode_beat_error;
  wire  [ DNB_AXI_IDW-1:0] axi_arid;
  wire  [  DNB_AXI_AW-1:0] axi_araddr;
  wire  [             7:0] axi_arlen;
  wire  [             2:0] axi_arsize;
  wire  [             1:0] axi_arburst;
  wire                     axi_arvalid;
  logic                    axi_arready;
  logic [  DNB_AXI_DW-1:0] axi_rdata;
  logic                    axi_rlast;
  logic                    axi_rvalid;
  wire                     axi_rready;

  dnb_hu_ring_fetch dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .fetch_start        (fetch_start),
      .fetch_addr         (fetch_addr),
      .fetch_busy         (fetch_busy),
      .fetch_beat_error   (fetch_beat_error),
      .fetch_ok           (fetch_ok),
      .fetch_record       (fetch_record),
      .halted             (1'b0),
      .rs_hu_rd_req       (rd_req),
      .rs_hu_rd_addr      (rd_addr),
      .hu_rs_rd_done      (rd_done),
      .hu_rs_rd_data      (rd_data),
      .hu_rs_rd_err       (rd_err),
      .reencode_beat_error(reencode_beat_error),
      .axi_arid           (axi_arid),
      .axi_araddr         (axi_araddr),
      .axi_arlen          (axi_arlen),
      .axi_arsize         (axi_arsize),
      .axi_arburst        (axi_arburst),
      .axi_arvalid        (axi_arvalid),
      .axi_arready        (axi_arready),
      .axi_rid            ({DNB_AXI_IDW{1'b0}}),
      .axi_rdata          (axi_rdata),
      .axi_rresp          (2'b00),
      .axi_rlast          (axi_rlast),
      .axi_rvalid         (axi_rvalid),
      .axi_rready         (axi_rready)
  );

  // ===========================================================================
  // Read slave
  // ===========================================================================
  // Beats of one burst follow each other with no gap, so the data register
  // moves to the next beat at the edge that loads the current one.
  logic [DNB_AXI_DW-1:0] beat_word[BURSTS][DNB_CMD_BEATS];
  int burst_q;
  int beat_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      axi_arready <= 1'b0;
      axi_rvalid  <= 1'b0;
      axi_rdata   <= '0;
      axi_rlast   <= 1'b0;
      beat_q      <= 0;
    end else begin
      axi_arready <= 1'b1;
      if (axi_arvalid && axi_arready) begin
        axi_rvalid <= 1'b1;
        axi_rdata  <= beat_word[burst_q][0];
        axi_rlast  <= 1'b0;
        beat_q     <= 0;
      end else if (axi_rvalid && axi_rready) begin
        if (beat_q == DNB_CMD_BEATS - 1) begin
          axi_rvalid <= 1'b0;
          axi_rdata  <= ~axi_rdata;
        end else begin
          axi_rdata <= beat_word[burst_q][beat_q+1];
          axi_rlast <= beat_q + 1 == DNB_CMD_BEATS - 1;
          beat_q    <= beat_q + 1;
        end
      end
    end
  end

  // ===========================================================================
  // Checks
  // ===========================================================================
  task automatic fail(input string what);
    errors++;
    if (errors <= MAX_REPORT) $error("tb_gated fetch at %0t: %s", $time, what);
  endtask

  // After each taken beat, the slices taken so far hold their own beats and
  // the rest still hold the previous burst of the same buffer
  task automatic check_buffer(input string name, input logic [DNB_CMD_W-1:0] actual,
                              input int burst, input int previous, input int taken);
    for (int slice = 0; slice < DNB_CMD_BEATS; slice++) begin
      logic [DNB_AXI_DW-1:0] want;
      logic [DNB_AXI_DW-1:0] have;
      if (slice >= taken && previous < 0) continue;
      want = slice < taken ? beat_word[burst][slice] : beat_word[previous][slice];
      have = actual[slice*DNB_AXI_DW+:DNB_AXI_DW];
      checks++;
      if (have !== want) begin
        fail($sformatf(
             "%s burst %0d after %0d beats: slice %0d holds %h, expected %h",
             name,
             burst,
             taken,
             slice,
             have,
             want
             ));
      end
    end
  endtask

  task automatic run_burst(input int burst, input bit buffer, input int previous_same,
                           input int previous_other);
    int taken;
    bit was_taken;
    bit last_taken;
    @(posedge clk);
    burst_q <= burst;
    if (buffer) begin
      rd_req  <= 1'b1;
      rd_addr <= DNB_RE_BUF_W'(burst * 128);
    end else begin
      fetch_start <= 1'b1;
      fetch_addr  <= DNB_AXI_AW'(burst * 128);
    end
    @(posedge clk);
    fetch_start <= 1'b0;

    taken = 0;
    last_taken = 1'b0;
    while (taken < DNB_CMD_BEATS) begin
      @(negedge clk);
      was_taken = axi_rvalid && axi_rready;
      if (was_taken && last_taken) beats_back_to_back++;
      last_taken = was_taken;
      @(posedge clk);
      #1;
      if (was_taken) begin
        taken++;
        if (buffer) begin
          check_buffer("buffer", rd_data, burst, previous_same, taken);
          check_buffer("record left alone by a buffer read", fetch_record, previous_other,
                       previous_other, DNB_CMD_BEATS);
        end else begin
          check_buffer("record", fetch_record, burst, previous_same, taken);
        end
      end
    end
    if (buffer) begin
      @(negedge clk);
      checks++;
      if (!rd_done || rd_err)
        fail($sformatf("buffer burst %0d: done %b error %b", burst, rd_done, rd_err));
      @(posedge clk);
      rd_req <= 1'b0;
    end
    repeat (2) @(posedge clk);
  endtask

  initial begin
    done = 1'b0;
    errors = 0;
    checks = 0;
    beats_back_to_back = 0;
    fetch_start = 1'b0;
    fetch_addr = '0;
    rd_req = 1'b0;
    rd_addr = '0;
    burst_q = 0;
    for (int burst = 0; burst < BURSTS; burst++) begin
      for (int beat = 0; beat < DNB_CMD_BEATS; beat++) begin
        beat_word[burst][beat] = {$urandom, $urandom};
      end
    end
    repeat (3) @(posedge clk);
    rst_n = 1'b1;

    run_burst(0, 1'b0, -1, -1);
    run_burst(1, 1'b1, -1, 0);
    run_burst(2, 1'b0, 0, -1);
    run_burst(3, 1'b1, 1, 2);
    done = 1'b1;
  end

endmodule

// =============================================================================
// Top
// =============================================================================
module tb_gated;

  logic rows_done;
  int   rows_errors;
  int   rows_checks;
  int   rows_writes_changed;
  logic fetch_done;
  int   fetch_errors;
  int   fetch_checks;
  int   fetch_back_to_back;

  tb_gated_rows u_rows (
      .done          (rows_done),
      .errors        (rows_errors),
      .checks        (rows_checks),
      .writes_changed(rows_writes_changed)
  );

  tb_gated_fetch u_fetch (
      .done              (fetch_done),
      .errors            (fetch_errors),
      .checks            (fetch_checks),
      .beats_back_to_back(fetch_back_to_back)
  );

  initial begin
    wait (rows_done === 1'b1 && fetch_done === 1'b1);
    $display("tb_gated rows: %0d checks, %0d errors, %0d writes whose data changed on their edge",
             rows_checks, rows_errors, rows_writes_changed);
    $display("tb_gated fetch: %0d checks, %0d errors, %0d beats back to back", fetch_checks,
             fetch_errors, fetch_back_to_back);

    // The case must have been built, whatever the seed
    if (rows_writes_changed < 10)
      $error("tb_gated: only %0d row writes met changing data", rows_writes_changed);
    if (fetch_back_to_back < 4 * 14)
      $error("tb_gated: only %0d back-to-back beats", fetch_back_to_back);
    if (rows_errors + fetch_errors != 0 || rows_checks == 0 || fetch_checks == 0 ||
        rows_writes_changed < 10 || fetch_back_to_back < 4 * 14) begin
      $fatal(1, "tb_gated: FAILED");
    end
    $display("TEST PASSED: tb_gated");
    $finish;
  end

  initial begin
    #1000000;
    $fatal(1, "tb_gated: watchdog");
  end

endmodule
