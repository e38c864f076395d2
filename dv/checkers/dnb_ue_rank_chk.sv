// =============================================================================
// dnb_ue_rank_chk.sv : scale divider and rank position checks
// =============================================================================

module dnb_ue_rank_chk #(
    parameter int BANKS = 8,
    parameter int ROWS  = 128
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic [             BANKS-1:0] bank_en_i,
    input logic                          pair_i,
    input logic                          scale_start_i,
    input logic                          busy_q,
    input logic                          ready_q,
    input logic                          target_load_i,
    input logic [$clog2(BANKS*ROWS)-1:0] target_pos,
    input logic [2*$clog2(BANKS*ROWS)+1:0] product_q
);

  // Quotient bits of PSIZE x 65,536
  localparam int STEPS = $clog2(BANKS * ROWS) + 17;

  // Positions of the profile, counted from the bank enables
  function automatic int profile_size(logic [BANKS-1:0] bank_en, logic pair);
    int banks = 0;
    for (int b = 0; b < BANKS; b++) begin
      if (pair) begin
        if (b % 2 == 0 && b + 1 < BANKS && bank_en[b] && bank_en[b+1]) banks++;
      end else if (bank_en[b]) begin
        banks++;
      end
    end
    return banks * ROWS;
  endfunction

  a_divider_alone :
  assert property (@(posedge clk) disable iff (!rst_n) scale_start_i |-> !busy_q)
  else $error("scale divider restarted before its quotient was ready");

  a_divider_steps :
  assert property (@(posedge clk) disable iff (!rst_n) scale_start_i |=> !ready_q ##1 busy_q [* STEPS] ##1 ready_q)
  else $error("scale divider did not finish %0d cycles after its start", STEPS + 1);

  a_target_loaded_ready :
  assert property (@(posedge clk) disable iff (!rst_n) target_load_i && !ready_q |=> $stable(product_q))
  else $error("rank position taken before the scale was ready");

  a_target_in_profile :
  assert property (@(posedge clk) disable iff (!rst_n) $past(target_load_i && ready_q) |->
      int'(target_pos) < profile_size(bank_en_i, pair_i))
  else $error("rank position %0d outside the profile of %0d positions", target_pos,
              profile_size(bank_en_i, pair_i));

endmodule

bind dnb_ue_rank dnb_ue_rank_chk #(
    .BANKS(BANKS),
    .ROWS (ROWS)
) u_rank_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .bank_en_i    (bank_en_i),
    .pair_i       (pair_i),
    .scale_start_i(scale_start_i),
    .busy_q       (busy_q),
    .ready_q      (ready_q),
    .target_load_i(target_load_i),
    .target_pos   (target_pos),
    .product_q    (product_q)
);
