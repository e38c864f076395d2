// =============================================================================
// dnb_ta_bank.v : one bank of ternary rows
// =============================================================================

module dnb_ta_bank #(
    parameter ROWS  = 128,
    parameter KEY_W = 160
) (
    input wire clk,
    input wire rst_n,

    // Compare key, dual rail
    input wire [KEY_W-1:0] ta_key_one,
    input wire [KEY_W-1:0] ta_key_zero,

    // Row write and read
    input wire [$clog2(ROWS)-1:0] ta_row,
    input wire                    ta_wr_content,
    input wire                    ta_wr_state,
    input wire [             2:0] ta_wr_state_code,
    input wire [       KEY_W-1:0] ta_wr_value,
    input wire [       KEY_W-1:0] ta_wr_mask,
    input wire                    ta_wr_parity,
    input wire                    ta_free,
    input wire [$clog2(ROWS)-1:0] ta_free_row,

    // Row fields, broadcast tag and precedence key
    input wire [15:0] ms_ta_priority,
    input wire [ 9:0] ms_ta_rule_id,
    input wire        ms_ta_version,
    input wire        ms_ta_poison,

    // Broadcasts
    input wire ta_commit,
    input wire ta_retire_same,
    input wire ta_retire_other,

    // Per-row results
    output wire [   ROWS-1:0] ta_search_match,
    output wire [   ROWS-1:0] ta_overlap_match,
    output wire [   ROWS-1:0] ta_precedes,
    output wire [ROWS*10-1:0] ta_row_rule_id,
    output wire [   ROWS-1:0] ta_row_version,
    output wire [   ROWS-1:0] ta_row_error,
    output wire [ ROWS*3-1:0] ta_row_state,
    output wire [   ROWS-1:0] ta_row_fault,
    output wire               ta_bank_err,

    // Row read
    input  wire             ta_rd,
    output reg  [KEY_W-1:0] ta_rd_value,
    output reg  [KEY_W-1:0] ta_rd_mask,
    output reg  [     15:0] ta_rd_priority,
    output reg  [      9:0] ta_rd_rule_id,
    output reg              ta_rd_version,
    output reg              ta_rd_poison,
    output reg  [      2:0] ta_rd_state,
    output reg              ta_rd_parity_err
);

  // Shared constants, only a few of them used here
  // verilator lint_off UNUSEDPARAM
  `include "dnb_params.vh"
  `include "dnb_entry_defs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam PREC_W = DNB_PRI_W + DNB_RID_W;

  // ===========================================================================
  // Row storage
  // ===========================================================================
  reg  [           KEY_W-1:0] ta_value_q   [0:ROWS-1];
  reg  [           KEY_W-1:0] ta_mask_q    [0:ROWS-1];
  reg  [       DNB_PRI_W-1:0] ta_priority_q[0:ROWS-1];
  reg  [       DNB_RID_W-1:0] ta_rule_id_q [0:ROWS-1];
  reg                         ta_version_q [0:ROWS-1];
  reg                         ta_poison_q  [0:ROWS-1];
  reg                         ta_parity_q  [0:ROWS-1];
  reg  [     DNB_STATE_W-1:0] ta_state_q   [0:ROWS-1];

  // ===========================================================================
  // Row decode
  // ===========================================================================
  wire [            ROWS-1:0] row_select;
  wire [            ROWS-1:0] free_select;
  wire [            ROWS-1:0] read_select;
  wire [          PREC_W-1:0] prec_key;
  wire [            ROWS-1:0] content_we;
  wire [            ROWS-1:0] state_we;
  wire [ROWS*DNB_STATE_W-1:0] state_d;
  wire [            ROWS-1:0] parity_err;
  wire [            ROWS-1:0] illegal;

  assign row_select  = {{(ROWS - 1) {1'b0}}, 1'b1} << ta_row;
  assign free_select = {{(ROWS - 1) {1'b0}}, 1'b1} << ta_free_row;
  assign read_select = row_select & {ROWS{ta_rd}};
  assign prec_key    = {ms_ta_priority, ms_ta_rule_id};

  // ===========================================================================
  // Per-row compare, checks and state update
  // ===========================================================================
  genvar r;
  generate
    for (r = 0; r < ROWS; r = r + 1) begin : g_row
      wire [DNB_STATE_W-1:0] state = ta_state_q[r];
      wire is_free = state == DNB_ST_FREE;
      wire is_pending = state == DNB_ST_PENDING;
      wire is_valid = state == DNB_ST_VALID;

      // Ternary compare
      // A cared bit passes when the key allows the stored value, which covers
      // search (one rail set) and overlap (both rails set on a don't-care).
      wire [      KEY_W-1:0] bit_pass = ta_mask_q[r]
                                      | (ta_value_q[r] & ta_key_one)
                                      | (~ta_value_q[r] & ta_key_zero);
      wire match = &bit_pass;

      assign ta_search_match[r] = match & ~is_free & ~is_pending;
      assign ta_overlap_match[r] = match & ~is_free;
      assign ta_precedes[r] = {ta_priority_q[r], ta_rule_id_q[r]} < prec_key;

      // Parity and state checks
      assign parity_err[r] = ^{ta_value_q[r],
                               ta_mask_q[r],
                               ta_priority_q[r],
                               ta_rule_id_q[r],
                               ta_version_q[r],
                               ta_poison_q[r],
                               ta_parity_q[r]};
      assign illegal[r] = ~is_free & ~is_pending & ~is_valid;

      assign ta_row_rule_id[r*DNB_RID_W+:DNB_RID_W] = ta_rule_id_q[r];
      assign ta_row_version[r] = ta_version_q[r];
      assign ta_row_error[r] = parity_err[r] | illegal[r] | ta_poison_q[r];
      assign ta_row_state[r*DNB_STATE_W+:DNB_STATE_W] = state;
      assign ta_row_fault[r] = parity_err[r] | illegal[r];

      // Broadcast match
      // A row in error is left alone, because its stored tag cannot be trusted.
      wire tag_hit = (ta_rule_id_q[r] == ms_ta_rule_id) & ~ta_row_error[r];
      wire same_version = ta_version_q[r] == ms_ta_version;
      wire to_valid = ta_commit & tag_hit & same_version & is_pending;
      wire retire = same_version ? ta_retire_same : ta_retire_other;
      wire to_free = (free_select[r] & ta_free) | (tag_hit & (is_pending | is_valid) & retire);

      // Next state, row write first
      wire write_state = row_select[r] & ta_wr_state;

      assign content_we[r] = row_select[r] & ta_wr_content;
      assign state_we[r] = write_state | to_free | to_valid;
      assign state_d[r*DNB_STATE_W+:DNB_STATE_W] = write_state ? ta_wr_state_code
                                                 : to_free     ? DNB_ST_FREE
                                                 :               DNB_ST_VALID;
    end
  endgenerate

  assign ta_bank_err = |ta_row_fault;

  // ===========================================================================
  // Storage update
  // ===========================================================================

  // Row clock gates
  generate
    for (r = 0; r < ROWS; r = r + 1) begin : g_store
      wire content_clk;
      wire state_clk;

      // The state gate stays open in reset. A reset that is low from the
      // start has no falling edge, and a simulator then clears the state
      // only on a clock edge.
      wire state_load = state_we[r] | ~rst_n;

      dnb_clk_gate u_content_gate (
          .clk      (clk),
          .en_i     (content_we[r]),
          .test_en_i(1'b0),
          .gclk_o   (content_clk)
      );

      dnb_clk_gate u_state_gate (
          .clk      (clk),
          .en_i     (state_load),
          .test_en_i(1'b0),
          .gclk_o   (state_clk)
      );

      // Contents, no reset
      always @(posedge content_clk) begin
        ta_value_q[r]    <= ta_wr_value;
        ta_mask_q[r]     <= ta_wr_mask;
        ta_priority_q[r] <= ms_ta_priority;
        ta_rule_id_q[r]  <= ms_ta_rule_id;
        ta_version_q[r]  <= ms_ta_version;
        ta_poison_q[r]   <= ms_ta_poison;
        ta_parity_q[r]   <= ta_wr_parity;
      end

      // State
      always @(posedge state_clk or negedge rst_n) begin
        if (!rst_n) begin
          ta_state_q[r] <= DNB_ST_FREE;
        end else begin
          ta_state_q[r] <= state_d[r*DNB_STATE_W+:DNB_STATE_W];
        end
      end
    end
  endgenerate

  // ===========================================================================
  // Row read
  // ===========================================================================
  // The read is an AND-OR over the rows and gives zero when the bank is not
  // read. The array then only ORs the banks, and every bank keeps its own
  // select tree instead of sharing one row decode across the die.
  always @* begin : p_read
    integer i;
    ta_rd_value      = {KEY_W{1'b0}};
    ta_rd_mask       = {KEY_W{1'b0}};
    ta_rd_priority   = {DNB_PRI_W{1'b0}};
    ta_rd_rule_id    = {DNB_RID_W{1'b0}};
    ta_rd_version    = 1'b0;
    ta_rd_poison     = 1'b0;
    ta_rd_state      = {DNB_STATE_W{1'b0}};
    ta_rd_parity_err = 1'b0;
    for (i = 0; i < ROWS; i = i + 1) begin
      ta_rd_value      = ta_rd_value | (ta_value_q[i] & {KEY_W{read_select[i]}});
      ta_rd_mask       = ta_rd_mask | (ta_mask_q[i] & {KEY_W{read_select[i]}});
      ta_rd_priority   = ta_rd_priority | (ta_priority_q[i] & {DNB_PRI_W{read_select[i]}});
      ta_rd_rule_id    = ta_rd_rule_id | (ta_rule_id_q[i] & {DNB_RID_W{read_select[i]}});
      ta_rd_version    = ta_rd_version | (ta_version_q[i] & read_select[i]);
      ta_rd_poison     = ta_rd_poison | (ta_poison_q[i] & read_select[i]);
      ta_rd_state      = ta_rd_state | (ta_state_q[i] & {DNB_STATE_W{read_select[i]}});
      ta_rd_parity_err = ta_rd_parity_err | (parity_err[i] & read_select[i]);
    end
  end

endmodule
