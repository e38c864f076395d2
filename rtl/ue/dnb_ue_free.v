// =============================================================================
// dnb_ue_free.v : free row counts per profile
// =============================================================================

module dnb_ue_free #(
    parameter BANKS = 8,
    parameter ROWS  = 128
) (
    clk,
    rst_n,
    ta_row_free,
    hu_bank_bind,
    free_ipv4,
    free_ipv6,
    free_egress
);

  localparam ENTRIES = BANKS * ROWS;
  localparam PAIRS = BANKS / 2;
  localparam ROW_CNT_W = $clog2(ROWS + 1);
  localparam FREE_W = 11;

  localparam [1:0] BIND_IPV4 = 2'd1;
  localparam [1:0] BIND_IPV6 = 2'd2;
  localparam [1:0] BIND_EGRESS = 2'd3;

  // ===========================================================================
  // Ports
  // ===========================================================================
  input wire clk;
  input wire rst_n;
  input wire [ENTRIES-1:0] ta_row_free;
  input wire [2*BANKS-1:0] hu_bank_bind;
  output reg [FREE_W-1:0] free_ipv4;
  output reg [FREE_W-1:0] free_ipv6;
  output reg [FREE_W-1:0] free_egress;

  function [ROW_CNT_W-1:0] popcount;
    input [ROWS-1:0] rows;
    integer row;
    begin
      popcount = {ROW_CNT_W{1'b0}};
      for (row = 0; row < ROWS; row = row + 1) begin
        popcount = popcount + {{(ROW_CNT_W - 1) {1'b0}}, rows[row]};
      end
    end
  endfunction

  function [FREE_W-1:0] widen;
    input [ROW_CNT_W-1:0] rows;
    begin
      widen = {{(FREE_W - ROW_CNT_W) {1'b0}}, rows};
    end
  endfunction

  // ===========================================================================
  // Stage 1, per-bank and per-pair popcounts
  // ===========================================================================
  reg     [BANKS*ROW_CNT_W-1:0] bank_free_q;
  reg     [PAIRS*ROW_CNT_W-1:0] pair_free_q;
  reg     [        2*BANKS-1:0] bind_q;

  integer                       bank;
  integer                       pair;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_free_q <= {(BANKS * ROW_CNT_W) {1'b0}};
      pair_free_q <= {(PAIRS * ROW_CNT_W) {1'b0}};
      bind_q      <= {(2 * BANKS) {1'b0}};
    end else begin
      for (bank = 0; bank < BANKS; bank = bank + 1) begin
        bank_free_q[bank*ROW_CNT_W+:ROW_CNT_W] <= popcount(ta_row_free[bank*ROWS+:ROWS]);
      end
      for (pair = 0; pair < PAIRS; pair = pair + 1) begin
        pair_free_q[pair*ROW_CNT_W+:ROW_CNT_W] <=
            popcount(ta_row_free[2*pair*ROWS+:ROWS] & ta_row_free[(2*pair+1)*ROWS+:ROWS]);
      end
      bind_q <= hu_bank_bind;
    end
  end

  // ===========================================================================
  // Stage 2, sums over the banks of each profile
  // ===========================================================================
  reg [FREE_W-1:0] ipv4_sum;
  reg [FREE_W-1:0] ipv6_sum;
  reg [FREE_W-1:0] egress_sum;

  // A pair counts for IPv6 only when both of its banks are bound to IPv6
  always @(*) begin
    ipv4_sum   = {FREE_W{1'b0}};
    ipv6_sum   = {FREE_W{1'b0}};
    egress_sum = {FREE_W{1'b0}};
    for (bank = 0; bank < BANKS; bank = bank + 1) begin
      if (bind_q[2*bank+:2] == BIND_IPV4) begin
        ipv4_sum = ipv4_sum + widen(bank_free_q[bank*ROW_CNT_W+:ROW_CNT_W]);
      end
      if (bind_q[2*bank+:2] == BIND_EGRESS) begin
        egress_sum = egress_sum + widen(bank_free_q[bank*ROW_CNT_W+:ROW_CNT_W]);
      end
    end
    for (pair = 0; pair < PAIRS; pair = pair + 1) begin
      if (bind_q[4*pair+:2] == BIND_IPV6 && bind_q[4*pair+2+:2] == BIND_IPV6) begin
        ipv6_sum = ipv6_sum + widen(pair_free_q[pair*ROW_CNT_W+:ROW_CNT_W]);
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_ipv4   <= {FREE_W{1'b0}};
      free_ipv6   <= {FREE_W{1'b0}};
      free_egress <= {FREE_W{1'b0}};
    end else begin
      free_ipv4   <= ipv4_sum;
      free_ipv6   <= ipv6_sum;
      free_egress <= egress_sum;
    end
  end

endmodule
