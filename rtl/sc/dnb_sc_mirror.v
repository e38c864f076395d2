// =============================================================================
// dnb_sc_mirror.v : flip-flop copy of every row state and poison bit
// =============================================================================

module dnb_sc_mirror #(
    parameter BANKS = 8,
    parameter ROWS  = 128
) (
    input wire clk,
    input wire rst_n,

    // Array operation stream
    input wire [                   3:0] ms_ta_op,
    input wire [$clog2(BANKS*ROWS)-1:0] ms_ta_row,
    input wire [$clog2(BANKS*ROWS)-1:0] ms_ta_src_row,
    input wire [                   9:0] ms_ta_rule_id,
    input wire                          ms_ta_version,
    input wire                          ms_ta_poison,
    input wire [                   2:0] ms_ta_state,
    input wire                          ms_ta_pair,

    // Row tags and errors as the array holds them
    input wire [BANKS*ROWS*10-1:0] ta_row_rule_id,
    input wire [   BANKS*ROWS-1:0] ta_row_version,
    input wire [   BANKS*ROWS-1:0] ta_row_error,
    input wire                     ta_err_any,

    // Repair of one entry
    input wire                          mr_repair,
    input wire [$clog2(BANKS*ROWS)-1:0] mr_repair_row,
    input wire [                   2:0] mr_repair_state,
    input wire                          mr_repair_poison,

    // Entries
    output wire [BANKS*ROWS*3-1:0] mr_state,
    output wire [  BANKS*ROWS-1:0] mr_poison,
    output wire [  BANKS*ROWS-1:0] mr_poison_ok,
    output wire [  BANKS*ROWS-1:0] mr_illegal
);

  // Shared constants, only a few of them used here
  // verilator lint_off UNUSEDPARAM
  `include "dnb_params.vh"
  `include "dnb_entry_defs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam ENTRIES = BANKS * ROWS;
  localparam AW = $clog2(ENTRIES);
  localparam [ENTRIES-1:0] ONE_HOT = 1;
  localparam [AW-1:0] PAIR_BIT = ROWS;

  // ===========================================================================
  // Storage
  // ===========================================================================
  // The poison bit is held twice, so that a single upset of the copy is seen
  // as illegal and repaired instead of poisoning or clearing a row.
  reg [ENTRIES*DNB_STATE_W-1:0] mr_state_q;
  reg [ENTRIES*2-1:0] mr_poison_q;
  wire [ENTRIES*DNB_STATE_W-1:0] state_d;
  wire [ENTRIES*2-1:0] poison_d;

  // ===========================================================================
  // Operation decode
  // ===========================================================================
  wire op_write = ms_ta_op == DNB_OP_WRITE;
  wire op_commit = ms_ta_op == DNB_OP_COMMIT;
  wire op_retire = ms_ta_op == DNB_OP_RETIRE;
  wire op_swap = ms_ta_op == DNB_OP_SWAP;
  wire op_move = ms_ta_op == DNB_OP_MOVE;
  wire op_state = ms_ta_op == DNB_OP_STATE;
  wire state_op = op_write | op_move | op_state;
  wire content_op = op_write | op_move;
  wire [DNB_STATE_W-1:0] write_code = op_move ? DNB_ST_VALID : ms_ta_state;

  // Broadcasts are held on the array's own condition, so the copies agree
  wire bcast_en = ~ta_err_any;

  // A pair operation covers the same row of both banks of the pair
  wire [ENTRIES-1:0] dst_select = (ONE_HOT << ms_ta_row)
                                | ({ENTRIES{ms_ta_pair}} & (ONE_HOT << (ms_ta_row ^ PAIR_BIT)));
  wire [ENTRIES-1:0] src_select = (ONE_HOT << ms_ta_src_row)
                                | ({ENTRIES{ms_ta_pair}} & (ONE_HOT << (ms_ta_src_row ^ PAIR_BIT)));
  wire [ENTRIES-1:0] repair_select = {ENTRIES{mr_repair}} & (ONE_HOT << mr_repair_row);

  // ===========================================================================
  // Per-entry update, the array's own rules
  // ===========================================================================
  genvar e;
  generate
    for (e = 0; e < ENTRIES; e = e + 1) begin : g_entry
      wire [DNB_STATE_W-1:0] state = mr_state_q[e*DNB_STATE_W+:DNB_STATE_W];
      wire [1:0] poison = mr_poison_q[e*2+:2];
      wire is_free = state == DNB_ST_FREE;
      wire is_pending = state == DNB_ST_PENDING;
      wire is_valid = state == DNB_ST_VALID;

      // Broadcasts skip rows in error, as the array does
      wire tag_hit = (ta_row_rule_id[e*DNB_RID_W+:DNB_RID_W] == ms_ta_rule_id) & ~ta_row_error[e];
      wire same_version = ta_row_version[e] == ms_ta_version;
      wire to_valid = (op_commit | op_swap) & bcast_en & tag_hit & same_version & is_pending;
      wire retire = bcast_en & (same_version ? op_retire : op_swap);
      wire to_free = (op_move & src_select[e]) | (tag_hit & (is_pending | is_valid) & retire);
      wire write_state = state_op & dst_select[e];

      assign state_d[e*DNB_STATE_W+:DNB_STATE_W] = write_state      ? write_code
                                                 : to_free          ? DNB_ST_FREE
                                                 : to_valid         ? DNB_ST_VALID
                                                 : repair_select[e] ? mr_repair_state
                                                 :                    state;

      assign poison_d[e*2+:2] = (content_op & dst_select[e]) ? {2{ms_ta_poison}}
                              : repair_select[e]             ? {2{mr_repair_poison}}
                              :                                poison;

      assign mr_state[e*DNB_STATE_W+:DNB_STATE_W] = state;
      assign mr_poison[e] = poison[0];
      assign mr_poison_ok[e] = poison[0] == poison[1];
      assign mr_illegal[e] = ~(is_free | is_pending | is_valid) | (poison[0] ^ poison[1]);
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mr_state_q  <= {ENTRIES{DNB_ST_FREE}};
      mr_poison_q <= {(ENTRIES * 2) {1'b0}};
    end else begin
      mr_state_q  <= state_d;
      mr_poison_q <= poison_d;
    end
  end

endmodule
