// =============================================================================
// dnb_ta_chk.sv : ternary array port and row state checks
// =============================================================================

module dnb_ta_chk #(
    parameter int BANKS = 8,
    parameter int ROWS  = 128
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic [             BANKS-1:0] kb_ta_bank_en_s2,
    input logic [        BANKS*ROWS-1:0] ta_hit_s3,
    input logic                          ta_pair_s3,
    input logic [     BANKS*ROWS*10-1:0] ta_row_rule_id,
    input logic [                   3:0] ms_ta_op,
    input logic [$clog2(BANKS*ROWS)-1:0] ms_ta_row,
    input logic [$clog2(BANKS*ROWS)-1:0] ms_ta_src_row,
    input logic [                   9:0] ms_ta_rule_id,
    input logic                          ms_ta_pair,
    input logic                          ta_rsp_valid,
    input logic                          ta_err_any,
    input logic [      BANKS*ROWS*3-1:0] row_state
);

  // Shared constants, only a few of them used here
  // verilator lint_off UNUSEDPARAM
  `include "dnb_params.vh"
  `include "dnb_entry_defs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam int ENTRIES = BANKS * ROWS;
  localparam int ROW_AW = $clog2(ROWS);

  // ===========================================================================
  // Operation classes
  // ===========================================================================
  wire op_row_write = ms_ta_op inside {DNB_OP_WRITE, DNB_OP_STATE, DNB_OP_MOVE};
  wire op_broadcast = ms_ta_op inside {DNB_OP_COMMIT, DNB_OP_RETIRE, DNB_OP_SWAP};
  wire op_update = op_row_write || op_broadcast;
  wire op_any = ms_ta_op != DNB_OP_NOP;

  wire dst_bank_odd = ms_ta_row[ROW_AW];
  wire src_bank_odd = ms_ta_src_row[ROW_AW];

  // ===========================================================================
  // Rows that the operation may change
  // ===========================================================================
  // A broadcast may change every live row of the rule, whatever its version.
  logic [ENTRIES-1:0] touched;
  logic [ENTRIES-1:0] illegal;
  logic [ENTRIES-1:0] pending;
  logic [ENTRIES-1:0] valid;
  logic [ENTRIES-1:0] free;

  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      logic [2:0] state;
      logic       live;
      logic       dst_hit;
      logic       src_hit;

      state = row_state[e*3+:3];
      live = state inside {DNB_ST_PENDING, DNB_ST_VALID};
      illegal[e] = !(state inside {DNB_ST_FREE, DNB_ST_PENDING, DNB_ST_VALID});
      pending[e] = state == DNB_ST_PENDING;
      valid[e] = state == DNB_ST_VALID;
      free[e] = state == DNB_ST_FREE;

      dst_hit = (e == int'(ms_ta_row)) || (ms_ta_pair && e == int'(ms_ta_row) + ROWS);
      src_hit = (e == int'(ms_ta_src_row)) || (ms_ta_pair && e == int'(ms_ta_src_row) + ROWS);

      touched[e] = (op_row_write && dst_hit)
                || (ms_ta_op == DNB_OP_MOVE && src_hit)
                || (op_broadcast && live && ta_row_rule_id[e*10+:10] == ms_ta_rule_id);
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // Maintenance slot
  a_no_search_in_slot :
  assert property (@(posedge clk) disable iff (!rst_n) op_any |-> kb_ta_bank_en_s2 == '0)
  else $error("search in the cycle of maintenance op %0d", ms_ta_op);

  a_op_defined :
  assert property (@(posedge clk) disable iff (!rst_n) ms_ta_op <= DNB_OP_STATE)
  else $error("undefined maintenance op %0d", ms_ta_op);

  // Pair addressing
  a_pair_dst_even :
  assert property (@(posedge clk) disable iff (!rst_n)
      (op_row_write && ms_ta_pair) |-> !dst_bank_odd)
  else $error("pair operation on odd-bank row %0d", ms_ta_row);

  a_pair_src_even :
  assert property (@(posedge clk) disable iff (!rst_n)
      (ms_ta_op == DNB_OP_MOVE && ms_ta_pair) |-> !src_bank_odd)
  else $error("pair move from odd-bank row %0d", ms_ta_src_row);

  // Row state after an update
  // The state is sampled at the edge after the update, so an upset that a
  // testbench deposits into such a row within that cycle also fires here.
  a_legal_after_update :
  assert property (@(posedge clk) disable iff (!rst_n) op_update |=> ~|(illegal & $past(touched)))
  else $error("illegal state code in a row written by op %0d", $past(ms_ta_op));

  // Broadcast hold
  // The codes of FREE, PENDING and VALID differ in two bits, so a single-bit
  // upset deposited in the same cycle cannot fire this check.
  a_bcast_held_on_error :
  assert property (@(posedge clk) disable iff (!rst_n)
      (op_broadcast && ta_err_any) |=>
      ~|(($past(pending) & valid) | ($past(pending | valid) & free)))
  else $error("row changed by broadcast op %0d in a cycle with a row error", $past(ms_ta_op));

  // Response strobe
  // The sampled reset in the antecedent skips the releasing edge, on which the
  // response register was still held in reset.
  a_rsp_after_op :
  assert property (@(posedge clk) disable iff (!rst_n) (rst_n && op_any) |=> ta_rsp_valid)
  else $error("no response after op %0d", $past(ms_ta_op));

  a_rsp_only_after_op :
  assert property (@(posedge clk) disable iff (!rst_n) !op_any |=> !ta_rsp_valid)
  else $error("response without an op");

  // Pair hits at even banks only
  a_pair_hit_even :
  assert property (@(posedge clk) disable iff (!rst_n)
      ta_pair_s3 |-> (ta_hit_s3 & odd_bank_rows()) == '0)
  else $error("pair search hit in an odd bank");

  function automatic logic [ENTRIES-1:0] odd_bank_rows();
    for (int e = 0; e < ENTRIES; e++) begin
      odd_bank_rows[e] = ((e / ROWS) % 2) == 1;
    end
  endfunction

  // ===========================================================================
  // Coverage
  // ===========================================================================
  c_write :
  cover property (@(posedge clk) disable iff (!rst_n) ms_ta_op == DNB_OP_WRITE);
  c_read :
  cover property (@(posedge clk) disable iff (!rst_n) ms_ta_op == DNB_OP_READ);
  c_overlap :
  cover property (@(posedge clk) disable iff (!rst_n) ms_ta_op == DNB_OP_OVERLAP);
  c_commit :
  cover property (@(posedge clk) disable iff (!rst_n) ms_ta_op == DNB_OP_COMMIT);
  c_retire :
  cover property (@(posedge clk) disable iff (!rst_n) ms_ta_op == DNB_OP_RETIRE);
  c_swap :
  cover property (@(posedge clk) disable iff (!rst_n) ms_ta_op == DNB_OP_SWAP);
  c_move :
  cover property (@(posedge clk) disable iff (!rst_n) ms_ta_op == DNB_OP_MOVE);
  c_state :
  cover property (@(posedge clk) disable iff (!rst_n) ms_ta_op == DNB_OP_STATE);

  c_write_pair :
  cover property (@(posedge clk) disable iff (!rst_n) ms_ta_op == DNB_OP_WRITE && ms_ta_pair);
  c_overlap_pair :
  cover property (@(posedge clk) disable iff (!rst_n) ms_ta_op == DNB_OP_OVERLAP && ms_ta_pair);
  c_move_in_place :
  cover property (@(posedge clk) disable iff (!rst_n)
      ms_ta_op == DNB_OP_MOVE && ms_ta_row == ms_ta_src_row);
  c_broadcast_held :
  cover property (@(posedge clk) disable iff (!rst_n) op_broadcast && ta_err_any && touched != '0);
  c_broadcast_hit :
  cover property (@(posedge clk) disable iff (!rst_n) op_broadcast && touched != '0);
  c_pair_search_hit :
  cover property (@(posedge clk) disable iff (!rst_n) ta_pair_s3 && ta_hit_s3 != '0);

endmodule

bind dnb_ta_array dnb_ta_chk #(
    .BANKS(BANKS),
    .ROWS (ROWS)
) u_ta_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .kb_ta_bank_en_s2(kb_ta_bank_en_s2),
    .ta_hit_s3       (ta_hit_s3),
    .ta_pair_s3      (ta_pair_s3),
    .ta_row_rule_id  (ta_row_rule_id),
    .ms_ta_op        (ms_ta_op),
    .ms_ta_row       (ms_ta_row),
    .ms_ta_src_row   (ms_ta_src_row),
    .ms_ta_rule_id   (ms_ta_rule_id),
    .ms_ta_pair      (ms_ta_pair),
    .ta_rsp_valid    (ta_rsp_valid),
    .ta_err_any      (ta_err_any),
    .row_state       (row_state)
);
