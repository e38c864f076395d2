// =============================================================================
// dnb_ue_tree.v : first-one or last-one tree with payload
// =============================================================================

module dnb_ue_tree #(
    parameter W    = 32,
    parameter PW   = 1,
    parameter LAST = 0
) (
    input  wire [        W-1:0] vec_i,
    input  wire [     W*PW-1:0] payload_i,
    output wire                 any_o,
    output wire [$clog2(W)-1:0] index_o,
    output wire [       PW-1:0] payload_o
);

  localparam IW = $clog2(W);
  localparam LEAVES = 1 << IW;
  localparam NODES = 2 * LEAVES;

  // Heap layout, node k has children 2k and 2k + 1 and the leaves sit at
  // LEAVES + i. Every node keeps the index inside its own subtree.
  wire [NODES-1:1] node_any;
  wire [NODES*IW-1:IW] node_index;
  wire [NODES*PW-1:PW] node_payload;

  genvar k;
  generate
    // Leaves
    for (k = 0; k < LEAVES; k = k + 1) begin : g_leaf
      if (k < W) begin : g_used
        assign node_any[LEAVES+k] = vec_i[k];
        assign node_payload[(LEAVES+k)*PW+:PW] = payload_i[k*PW+:PW];
      end else begin : g_pad
        assign node_any[LEAVES+k] = 1'b0;
        assign node_payload[(LEAVES+k)*PW+:PW] = {PW{1'b0}};
      end
      assign node_index[(LEAVES+k)*IW+:IW] = {IW{1'b0}};
    end

    // Inner nodes, the root at 1
    for (k = 1; k < LEAVES; k = k + 1) begin : g_node
      localparam HEIGHT = IW - $clog2(k + 1) + 1;
      localparam [IW-1:0] STEP = 1 << (HEIGHT - 1);

      wire left_any = node_any[2*k];
      wire right_any = node_any[2*k+1];
      wire take_right = (LAST != 0) ? right_any : ~left_any;

      assign node_any[k] = left_any | right_any;
      assign node_index[k*IW+:IW] = take_right ? node_index[(2*k+1)*IW+:IW] | STEP
                                               : node_index[2*k*IW+:IW];
      assign node_payload[k*PW+:PW] = take_right ? node_payload[(2*k+1)*PW+:PW]
                                                 : node_payload[2*k*PW+:PW];
    end
  endgenerate

  assign any_o     = node_any[1];
  assign index_o   = node_index[IW+:IW];
  assign payload_o = node_payload[PW+:PW];

endmodule
