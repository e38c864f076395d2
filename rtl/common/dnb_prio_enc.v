// =============================================================================
// dnb_prio_enc.v : first-one encoder with payload select
// =============================================================================

module dnb_prio_enc #(
    parameter N         = 16,
    parameter PAYLOAD_W = 12,
    parameter IDX_W     = 4
) (
    input  wire [          N-1:0] req_i,
    input  wire [N*PAYLOAD_W-1:0] payload_i,
    output wire                   any_o,
    output reg  [      IDX_W-1:0] index_o,
    output reg  [  PAYLOAD_W-1:0] payload_o
);

  wire [N-1:0] first;

  // Lowest request only
  assign first = req_i & (~req_i + 1'b1);
  assign any_o = |req_i;

  // AND-OR select on the one-hot first request
  integer request;
  always @(*) begin
    index_o   = {IDX_W{1'b0}};
    payload_o = {PAYLOAD_W{1'b0}};
    for (request = 0; request < N; request = request + 1) begin
      index_o = index_o | ({IDX_W{first[request]}} & request[IDX_W-1:0]);
      payload_o = payload_o | ({PAYLOAD_W{first[request]}} & payload_i[request*PAYLOAD_W+:PAYLOAD_W]);
    end
  end

endmodule
