// =============================================================================
// dnb_sc_scrub_find.v : two-stage first-one finder over row flags
// =============================================================================

module dnb_sc_scrub_find #(
    parameter N = 1024
) (
    input wire clk,
    input wire rst_n,

    input  wire [        N-1:0] find_req,
    output reg                  find_valid,
    output reg  [$clog2(N)-1:0] find_index
);

  localparam IDX_W = $clog2(N);
  localparam LOW_W = IDX_W / 2;
  localparam HIGH_W = IDX_W - LOW_W;
  localparam GROUP = 1 << LOW_W;
  localparam GROUPS = 1 << HIGH_W;

  // ===========================================================================
  // Stage 1, first flag of every group
  // ===========================================================================
  reg [      GROUPS-1:0] group_any_d;
  reg [GROUPS*LOW_W-1:0] group_index_d;
  reg [      GROUPS-1:0] group_any_q;
  reg [GROUPS*LOW_W-1:0] group_index_q;

  always @* begin : p_group
    integer group;
    integer bit_index;
    reg [GROUP-1:0] flags;
    reg [GROUP-1:0] first;
    reg [LOW_W-1:0] index;
    for (group = 0; group < GROUPS; group = group + 1) begin
      flags = find_req[group*GROUP+:GROUP];
      first = flags & (~flags + 1'b1);
      index = {LOW_W{1'b0}};
      for (bit_index = 0; bit_index < GROUP; bit_index = bit_index + 1) begin
        index = index | ({LOW_W{first[bit_index]}} & bit_index[LOW_W-1:0]);
      end
      group_any_d[group] = |flags;
      group_index_d[group*LOW_W+:LOW_W] = index;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_any_q   <= {GROUPS{1'b0}};
      group_index_q <= {(GROUPS * LOW_W) {1'b0}};
    end else begin
      group_any_q   <= group_any_d;
      group_index_q <= group_index_d;
    end
  end

  // ===========================================================================
  // Stage 2, first group
  // ===========================================================================
  reg  [ IDX_W-1:0] index_d;
  wire [GROUPS-1:0] group_first = group_any_q & (~group_any_q + 1'b1);

  always @* begin : p_select
    integer group;
    index_d = {IDX_W{1'b0}};
    for (group = 0; group < GROUPS; group = group + 1) begin
      index_d = index_d | ({IDX_W{group_first[group]}}
                         & {group[HIGH_W-1:0], group_index_q[group*LOW_W+:LOW_W]});
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      find_valid <= 1'b0;
      find_index <= {IDX_W{1'b0}};
    end else begin
      find_valid <= |group_any_q;
      find_index <= index_d;
    end
  end

endmodule
