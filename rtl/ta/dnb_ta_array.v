// =============================================================================
// dnb_ta_array.v : ternary array banks, pair merge and maintenance port
// =============================================================================

module dnb_ta_array #(
    parameter BANKS = 8,
    parameter ROWS  = 128,
    parameter KEY_W = 160
) (
    input wire clk,
    input wire rst_n,

    // Search key
    input wire [BANKS*KEY_W-1:0] kb_ta_key_s2,
    input wire [      BANKS-1:0] kb_ta_bank_en_s2,
    input wire                   kb_ta_pair_s2,

    // Search result and row payload
    output reg  [   BANKS*ROWS-1:0] ta_hit_s3,
    output reg                      ta_pair_s3,
    output wire [BANKS*ROWS*10-1:0] ta_row_rule_id,
    output wire [   BANKS*ROWS-1:0] ta_row_version,
    output wire [   BANKS*ROWS-1:0] ta_row_error,
    output wire [   BANKS*ROWS-1:0] ta_row_fault,
    output wire [   BANKS*ROWS-1:0] ta_row_free,
    output wire [ BANKS*ROWS*3-1:0] ta_row_state,
    output wire [        BANKS-1:0] ta_bank_empty,
    output wire                     ta_err_any,

    // Maintenance operation
    input wire [                   3:0] ms_ta_op,
    input wire [$clog2(BANKS*ROWS)-1:0] ms_ta_row,
    input wire [$clog2(BANKS*ROWS)-1:0] ms_ta_src_row,
    input wire [           2*KEY_W-1:0] ms_ta_value,
    input wire [           2*KEY_W-1:0] ms_ta_mask,
    input wire [                  15:0] ms_ta_priority,
    input wire [                   9:0] ms_ta_rule_id,
    input wire                          ms_ta_version,
    input wire                          ms_ta_poison,
    input wire [                   2:0] ms_ta_state,
    input wire [             BANKS-1:0] ms_ta_bank_en,
    input wire                          ms_ta_pair,
    input wire [           2*KEY_W-1:0] ms_ta_ovl_one,
    input wire [           2*KEY_W-1:0] ms_ta_ovl_zero,
    input wire [             BANKS-1:0] ms_ta_ovl_bank,

    // Maintenance results
    output reg                  ta_rsp_valid,
    output reg [     KEY_W-1:0] ta_rd_value,
    output reg [     KEY_W-1:0] ta_rd_mask,
    output reg [          15:0] ta_rd_priority,
    output reg [           9:0] ta_rd_rule_id,
    output reg                  ta_rd_version,
    output reg                  ta_rd_poison,
    output reg [           2:0] ta_rd_state,
    output reg                  ta_rd_parity_err,
    output reg [BANKS*ROWS-1:0] ta_ovl_hit,
    output reg [BANKS*ROWS-1:0] ta_ovl_prec,
    output reg                  ta_ovl_err
);

  // Shared constants, only a few of them used here
  // verilator lint_off UNUSEDPARAM
  `include "dnb_params.vh"
  `include "dnb_entry_defs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam ENTRIES = BANKS * ROWS;
  localparam ENTRY_AW = $clog2(ENTRIES);
  localparam ROW_AW = $clog2(ROWS);
  localparam BANK_AW = ENTRY_AW - ROW_AW;

  localparam [BANK_AW-1:0] BANK_LSB = 1;

  // ===========================================================================
  // Operation decode
  // ===========================================================================
  wire                   op_write;
  wire                   op_read;
  wire                   op_overlap;
  wire                   op_commit;
  wire                   op_retire;
  wire                   op_swap;
  wire                   op_move;
  wire                   op_state;
  wire                   bcast_en;
  wire [    BANK_AW-1:0] dst_bank;
  wire [     ROW_AW-1:0] dst_row;
  wire [    BANK_AW-1:0] src_bank;
  wire [     ROW_AW-1:0] src_row;
  wire [DNB_STATE_W-1:0] wr_state_code;
  wire                   field_parity;
  wire                   parity_low;
  wire                   parity_high;

  assign op_write      = ms_ta_op == DNB_OP_WRITE;
  assign op_read       = ms_ta_op == DNB_OP_READ;
  assign op_overlap    = ms_ta_op == DNB_OP_OVERLAP;
  assign op_commit     = ms_ta_op == DNB_OP_COMMIT;
  assign op_retire     = ms_ta_op == DNB_OP_RETIRE;
  assign op_swap       = ms_ta_op == DNB_OP_SWAP;
  assign op_move       = ms_ta_op == DNB_OP_MOVE;
  assign op_state      = ms_ta_op == DNB_OP_STATE;

  // Broadcast hold
  // A broadcast is held whole in a slot that sees a row fault, because the
  // faulted row would miss the tag and leave its rule partly committed. The
  // engine repeats the broadcast after the repair.
  assign bcast_en      = ~ta_err_any;

  assign dst_bank      = ms_ta_row[ENTRY_AW-1:ROW_AW];
  assign dst_row       = ms_ta_row[ROW_AW-1:0];
  assign src_bank      = ms_ta_src_row[ENTRY_AW-1:ROW_AW];
  assign src_row       = ms_ta_src_row[ROW_AW-1:0];
  assign wr_state_code = op_move ? DNB_ST_VALID : ms_ta_state;

  // Write parity per half
  assign field_parity  = ^{ms_ta_priority, ms_ta_rule_id, ms_ta_version, ms_ta_poison};
  assign parity_low    = ^{ms_ta_value[KEY_W-1:0], ms_ta_mask[KEY_W-1:0], field_parity};
  assign parity_high   = ^{ms_ta_value[2*KEY_W-1:KEY_W], ms_ta_mask[2*KEY_W-1:KEY_W], field_parity};

  // ===========================================================================
  // Banks
  // ===========================================================================
  wire [            ENTRIES-1:0] search_row;
  wire [            ENTRIES-1:0] overlap_row;
  wire [            ENTRIES-1:0] precedes;
  wire [ENTRIES*DNB_STATE_W-1:0] row_state;
  wire [              BANKS-1:0] bank_err;

  wire [        BANKS*KEY_W-1:0] bank_rd_value;
  wire [        BANKS*KEY_W-1:0] bank_rd_mask;
  wire [    BANKS*DNB_PRI_W-1:0] bank_rd_priority;
  wire [    BANKS*DNB_RID_W-1:0] bank_rd_rule_id;
  wire [              BANKS-1:0] bank_rd_version;
  wire [              BANKS-1:0] bank_rd_poison;
  wire [  BANKS*DNB_STATE_W-1:0] bank_rd_state;
  wire [              BANKS-1:0] bank_rd_parity_err;

  reg  [              KEY_W-1:0] rd_value_d;
  reg  [              KEY_W-1:0] rd_mask_d;
  reg  [          DNB_PRI_W-1:0] rd_priority_d;
  reg  [          DNB_RID_W-1:0] rd_rule_id_d;
  reg                            rd_version_d;
  reg                            rd_poison_d;
  reg  [        DNB_STATE_W-1:0] rd_state_d;
  reg                            rd_parity_err_d;

  genvar b;
  generate
    for (b = 0; b < BANKS; b = b + 1) begin : g_bank
      localparam [BANK_AW-1:0] BANK = b;
      localparam ODD = b % 2;

      // Pair operations take the high half into the odd bank
      wire high_half = (ODD == 1) && ms_ta_pair;
      wire [KEY_W-1:0] value = high_half ? ms_ta_value[KEY_W+:KEY_W] : ms_ta_value[0+:KEY_W];
      wire [KEY_W-1:0] mask = high_half ? ms_ta_mask[KEY_W+:KEY_W] : ms_ta_mask[0+:KEY_W];
      wire parity = high_half ? parity_high : parity_low;

      // Row select, a pair covers both banks of the aligned pair
      wire dst_here = ms_ta_pair ? (dst_bank | BANK_LSB) == (BANK | BANK_LSB) : dst_bank == BANK;
      wire src_here = ms_ta_pair ? (src_bank | BANK_LSB) == (BANK | BANK_LSB) : src_bank == BANK;

      // Compare key
      // A bank outside the overlap's profile compares the search key, whose
      // result the overlap slot drops.
      wire [KEY_W-1:0] search_key = kb_ta_key_s2[b*KEY_W+:KEY_W];
      wire [KEY_W-1:0] overlap_one = ms_ta_ovl_one[ODD*KEY_W+:KEY_W];
      wire [KEY_W-1:0] overlap_zero = ms_ta_ovl_zero[ODD*KEY_W+:KEY_W];
      wire [KEY_W-1:0] key_one = ms_ta_ovl_bank[b] ? overlap_one : search_key;
      wire [KEY_W-1:0] key_zero = ms_ta_ovl_bank[b] ? overlap_zero : ~search_key;

      dnb_ta_bank #(
          .ROWS (ROWS),
          .KEY_W(KEY_W)
      ) u_bank (
          .clk             (clk),
          .rst_n           (rst_n),
          .ta_key_one      (key_one),
          .ta_key_zero     (key_zero),
          .ta_row          (dst_row),
          .ta_wr_content   ((op_write | op_move) & dst_here),
          .ta_wr_state     ((op_write | op_move | op_state) & dst_here),
          .ta_wr_state_code(wr_state_code),
          .ta_wr_value     (value),
          .ta_wr_mask      (mask),
          .ta_wr_parity    (parity),
          .ta_free         (op_move & src_here),
          .ta_free_row     (src_row),
          .ms_ta_priority  (ms_ta_priority),
          .ms_ta_rule_id   (ms_ta_rule_id),
          .ms_ta_version   (ms_ta_version),
          .ms_ta_poison    (ms_ta_poison),
          .ta_commit       ((op_commit | op_swap) & bcast_en),
          .ta_retire_same  (op_retire & bcast_en),
          .ta_retire_other (op_swap & bcast_en),
          .ta_search_match (search_row[b*ROWS+:ROWS]),
          .ta_overlap_match(overlap_row[b*ROWS+:ROWS]),
          .ta_precedes     (precedes[b*ROWS+:ROWS]),
          .ta_row_rule_id  (ta_row_rule_id[b*ROWS*DNB_RID_W+:ROWS*DNB_RID_W]),
          .ta_row_version  (ta_row_version[b*ROWS+:ROWS]),
          .ta_row_error    (ta_row_error[b*ROWS+:ROWS]),
          .ta_row_state    (row_state[b*ROWS*DNB_STATE_W+:ROWS*DNB_STATE_W]),
          .ta_row_fault    (ta_row_fault[b*ROWS+:ROWS]),
          .ta_bank_err     (bank_err[b]),
          .ta_rd           (op_read & (dst_bank == BANK)),
          .ta_rd_value     (bank_rd_value[b*KEY_W+:KEY_W]),
          .ta_rd_mask      (bank_rd_mask[b*KEY_W+:KEY_W]),
          .ta_rd_priority  (bank_rd_priority[b*DNB_PRI_W+:DNB_PRI_W]),
          .ta_rd_rule_id   (bank_rd_rule_id[b*DNB_RID_W+:DNB_RID_W]),
          .ta_rd_version   (bank_rd_version[b]),
          .ta_rd_poison    (bank_rd_poison[b]),
          .ta_rd_state     (bank_rd_state[b*DNB_STATE_W+:DNB_STATE_W]),
          .ta_rd_parity_err(bank_rd_parity_err[b])
      );

      assign ta_bank_empty[b] = ~|row_state[b*ROWS*DNB_STATE_W+:ROWS*DNB_STATE_W];
    end
  endgenerate

  assign ta_err_any = |bank_err;
  assign ta_row_state = row_state;

  // Free rows, for the engine's placement and free counts
  genvar e;
  generate
    for (e = 0; e < ENTRIES; e = e + 1) begin : g_free
      assign ta_row_free[e] = row_state[e*DNB_STATE_W+:DNB_STATE_W] == DNB_ST_FREE;
    end
  endgenerate

  // ===========================================================================
  // Qualification and pair merge
  // ===========================================================================
  wire [ENTRIES-1:0] ta_hit_s3_d;
  wire [ENTRIES-1:0] ovl_hit_d;
  wire [ENTRIES-1:0] ovl_prec_d;

  // The key mux serves the overlap key in an overlap slot, so a search there
  // is dropped rather than compared against the maintenance key.
  wire [  BANKS-1:0] search_en = kb_ta_bank_en_s2 & {BANKS{~op_overlap}};

  generate
    for (b = 0; b < BANKS; b = b + 1) begin : g_merge
      wire [ROWS-1:0] search_own = search_row[b*ROWS+:ROWS] & {ROWS{search_en[b]}};
      wire [ROWS-1:0] overlap_own = overlap_row[b*ROWS+:ROWS] & {ROWS{ms_ta_bank_en[b]}};

      if (b % 2 == 0 && b + 1 < BANKS) begin : g_even
        wire [ROWS-1:0] search_odd = search_row[(b+1)*ROWS+:ROWS] & {ROWS{search_en[b+1]}};
        wire [ROWS-1:0] overlap_odd = overlap_row[(b+1)*ROWS+:ROWS] & {ROWS{ms_ta_bank_en[b+1]}};

        assign ta_hit_s3_d[b*ROWS+:ROWS] = kb_ta_pair_s2 ? search_own & search_odd : search_own;
        assign ovl_hit_d[b*ROWS+:ROWS]   = ms_ta_pair ? overlap_own & overlap_odd : overlap_own;
      end else begin : g_odd
        assign ta_hit_s3_d[b*ROWS+:ROWS] = kb_ta_pair_s2 ? {ROWS{1'b0}} : search_own;
        assign ovl_hit_d[b*ROWS+:ROWS]   = ms_ta_pair ? {ROWS{1'b0}} : overlap_own;
      end

      assign ovl_prec_d[b*ROWS+:ROWS] = precedes[b*ROWS+:ROWS] & {ROWS{ms_ta_bank_en[b]}};
    end
  endgenerate

  // ===========================================================================
  // Result registers
  // ===========================================================================

  // Search
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ta_hit_s3  <= {ENTRIES{1'b0}};
      ta_pair_s3 <= 1'b0;
    end else begin
      ta_hit_s3  <= ta_hit_s3_d;
      ta_pair_s3 <= kb_ta_pair_s2;
    end
  end

  // Response strobe
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ta_rsp_valid <= 1'b0;
    end else begin
      ta_rsp_valid <= ms_ta_op != DNB_OP_NOP;
    end
  end

  // Row read, banks not read give zero
  always @* begin : p_read_merge
    integer i;
    rd_value_d      = {KEY_W{1'b0}};
    rd_mask_d       = {KEY_W{1'b0}};
    rd_priority_d   = {DNB_PRI_W{1'b0}};
    rd_rule_id_d    = {DNB_RID_W{1'b0}};
    rd_version_d    = 1'b0;
    rd_poison_d     = 1'b0;
    rd_state_d      = {DNB_STATE_W{1'b0}};
    rd_parity_err_d = 1'b0;
    for (i = 0; i < BANKS; i = i + 1) begin
      rd_value_d      = rd_value_d | bank_rd_value[i*KEY_W+:KEY_W];
      rd_mask_d       = rd_mask_d | bank_rd_mask[i*KEY_W+:KEY_W];
      rd_priority_d   = rd_priority_d | bank_rd_priority[i*DNB_PRI_W+:DNB_PRI_W];
      rd_rule_id_d    = rd_rule_id_d | bank_rd_rule_id[i*DNB_RID_W+:DNB_RID_W];
      rd_version_d    = rd_version_d | bank_rd_version[i];
      rd_poison_d     = rd_poison_d | bank_rd_poison[i];
      rd_state_d      = rd_state_d | bank_rd_state[i*DNB_STATE_W+:DNB_STATE_W];
      rd_parity_err_d = rd_parity_err_d | bank_rd_parity_err[i];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ta_rd_value      <= {KEY_W{1'b0}};
      ta_rd_mask       <= {KEY_W{1'b0}};
      ta_rd_priority   <= {DNB_PRI_W{1'b0}};
      ta_rd_rule_id    <= {DNB_RID_W{1'b0}};
      ta_rd_version    <= 1'b0;
      ta_rd_poison     <= 1'b0;
      ta_rd_state      <= DNB_ST_FREE;
      ta_rd_parity_err <= 1'b0;
    end else if (op_read) begin
      ta_rd_value      <= rd_value_d;
      ta_rd_mask       <= rd_mask_d;
      ta_rd_priority   <= rd_priority_d;
      ta_rd_rule_id    <= rd_rule_id_d;
      ta_rd_version    <= rd_version_d;
      ta_rd_poison     <= rd_poison_d;
      ta_rd_state      <= rd_state_d;
      ta_rd_parity_err <= rd_parity_err_d;
    end
  end

  // Overlap
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ta_ovl_hit  <= {ENTRIES{1'b0}};
      ta_ovl_prec <= {ENTRIES{1'b0}};
      ta_ovl_err  <= 1'b0;
    end else if (op_overlap) begin
      ta_ovl_hit  <= ovl_hit_d;
      ta_ovl_prec <= ovl_prec_d;
      ta_ovl_err  <= |(bank_err & ms_ta_bank_en);
    end
  end

endmodule
