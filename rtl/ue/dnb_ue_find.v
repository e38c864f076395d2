// =============================================================================
// dnb_ue_find.v : two-stage first-one or last-one row encoder
// =============================================================================

module dnb_ue_find #(
    parameter N    = 1024,
    parameter LAST = 0
) (
    input  wire                 clk,
    input  wire                 rst_n,
    input  wire [        N-1:0] vec_i,
    input  wire [        N-1:0] flag_i,
    output wire                 found_o,
    output wire [$clog2(N)-1:0] index_o,
    output wire                 flag_o
);

  localparam IW = $clog2(N);
  localparam GROUP = (N >= 1024) ? 32 : (N >= 64) ? 16 : (N >= 8) ? N / 4 : 2;
  localparam GW = $clog2(GROUP);
  localparam GROUPS = (N + GROUP - 1) / GROUP;
  localparam SW = (GROUPS > 1) ? $clog2(GROUPS) : 1;
  localparam PAD = GROUPS * GROUP;

  wire [PAD-1:0] vec_pad = {{(PAD - N) {1'b0}}, vec_i};
  wire [PAD-1:0] flag_pad = {{(PAD - N) {1'b0}}, flag_i};

  // ===========================================================================
  // Stage 1, one tree per group, registered
  // ===========================================================================
  wire [GROUPS-1:0] group_any_d;
  wire [GROUPS*(GW+1)-1:0] group_pick_d;
  reg [GROUPS-1:0] group_any_q;
  reg [GROUPS*(GW+1)-1:0] group_pick_q;

  genvar g;
  generate
    for (g = 0; g < GROUPS; g = g + 1) begin : g_group
      wire [GW-1:0] index;
      wire flag;

      dnb_ue_tree #(
          .W   (GROUP),
          .PW  (1),
          .LAST(LAST)
      ) u_tree (
          .vec_i    (vec_pad[g*GROUP+:GROUP]),
          .payload_i(flag_pad[g*GROUP+:GROUP]),
          .any_o    (group_any_d[g]),
          .index_o  (index),
          .payload_o(flag)
      );

      assign group_pick_d[g*(GW+1)+:GW+1] = {flag, index};
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_any_q  <= {GROUPS{1'b0}};
      group_pick_q <= {(GROUPS * (GW + 1)) {1'b0}};
    end else begin
      group_any_q  <= group_any_d;
      group_pick_q <= group_pick_d;
    end
  end

  // ===========================================================================
  // Stage 2, tree over the groups
  // ===========================================================================
  wire [    SW-1:0] group_index;
  wire [GW:0] pick;

  generate
    if (GROUPS > 1) begin : g_merge
      dnb_ue_tree #(
          .W   (GROUPS),
          .PW  (GW + 1),
          .LAST(LAST)
      ) u_tree (
          .vec_i    (group_any_q),
          .payload_i(group_pick_q),
          .any_o    (found_o),
          .index_o  (group_index),
          .payload_o(pick)
      );
    end else begin : g_single
      assign found_o     = group_any_q[0];
      assign group_index = 1'b0;
      assign pick        = group_pick_q;
    end
  endgenerate

  wire [SW+GW-1:0] full_index = {group_index, pick[GW-1:0]};

  assign index_o = full_index[IW-1:0];
  assign flag_o  = pick[GW];

endmodule
