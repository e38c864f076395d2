// =============================================================================
// dnb_move_probe.sv : array maintenance operations to the move watch
// =============================================================================

module dnb_move_probe
  import dnb_tb_pkg::*;
#(
    parameter int BANKS = 8,
    parameter int ROWS  = 128,
    parameter int KEY_W = 160
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic [                   3:0] ms_ta_op,
    input logic [$clog2(BANKS*ROWS)-1:0] ms_ta_row,
    input logic [$clog2(BANKS*ROWS)-1:0] ms_ta_src_row,
    input logic [           2*KEY_W-1:0] ms_ta_value,
    input logic [           2*KEY_W-1:0] ms_ta_mask,
    input logic [                   9:0] ms_ta_rule_id,
    input logic                          ms_ta_version,
    input logic                          ms_ta_poison,
    input logic [                   2:0] ms_ta_state,
    input logic                          ms_ta_pair,
    input logic [           2*KEY_W-1:0] ms_ta_ovl_one,
    input logic [           2*KEY_W-1:0] ms_ta_ovl_zero,
    input logic [             BANKS-1:0] ms_ta_ovl_bank,
    input logic                          ta_err_any
);

  longint cycle = 0;

  initial if (move_watch == null) move_watch = new();

  // The operation in its slot cycle, as the array takes it on the edge
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (move_watch != null) begin
      if (rst_n !== 1'b1) begin
        move_watch.reset();
      end else if (ms_ta_op !== TA_OP_NOP) begin
        dnb_ta_op_t o;
        o.op       = ms_ta_op;
        o.row      = int'(ms_ta_row);
        o.source   = int'(ms_ta_src_row);
        o.value    = 320'(ms_ta_value);
        o.mask     = 320'(ms_ta_mask);
        o.rule_id  = ms_ta_rule_id;
        o.version  = ms_ta_version;
        o.poison   = ms_ta_poison;
        o.state    = ms_ta_state;
        o.pair     = ms_ta_pair;
        o.ovl_one  = 320'(ms_ta_ovl_one);
        o.ovl_zero = 320'(ms_ta_ovl_zero);
        o.ovl_bank = 8'(ms_ta_ovl_bank);
        o.err_any  = ta_err_any;
        o.cycle    = cycle;
        move_watch.op(o);
      end
    end
  end

endmodule

bind dnb_ta_array dnb_move_probe #(
    .BANKS(BANKS),
    .ROWS (ROWS),
    .KEY_W(KEY_W)
) u_move_probe (
    .clk           (clk),
    .rst_n         (rst_n),
    .ms_ta_op      (ms_ta_op),
    .ms_ta_row     (ms_ta_row),
    .ms_ta_src_row (ms_ta_src_row),
    .ms_ta_value   (ms_ta_value),
    .ms_ta_mask    (ms_ta_mask),
    .ms_ta_rule_id (ms_ta_rule_id),
    .ms_ta_version (ms_ta_version),
    .ms_ta_poison  (ms_ta_poison),
    .ms_ta_state   (ms_ta_state),
    .ms_ta_pair    (ms_ta_pair),
    .ms_ta_ovl_one (ms_ta_ovl_one),
    .ms_ta_ovl_zero(ms_ta_ovl_zero),
    .ms_ta_ovl_bank(ms_ta_ovl_bank),
    .ta_err_any    (ta_err_any)
);
