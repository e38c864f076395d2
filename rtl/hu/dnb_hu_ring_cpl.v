// =============================================================================
// dnb_hu_ring_cpl.v : completion record write over the AXI4 write channels
// =============================================================================

module dnb_hu_ring_cpl (
    clk,
    rst_n,
    cpl_start,
    cpl_addr,
    cpl_record,
    cpl_busy,
    cpl_done,
    cpl_resp,
    axi_awid,
    axi_awaddr,
    axi_awlen,
    axi_awsize,
    axi_awburst,
    axi_awvalid,
    axi_awready,
    axi_wdata,
    axi_wstrb,
    axi_wlast,
    axi_wvalid,
    axi_wready,
    axi_bid,
    axi_bresp,
    axi_bvalid,
    axi_bready
);

  `include "dnb_params.vh"
  `include "dnb_cmd_defs.vh"

  localparam [7:0] LAST_BEAT = DNB_CPL_BEATS - 1;
  localparam [1:0] BURST_INCR = 2'b01;
  localparam [2:0] SIZE_8_BYTES = 3'd3;

  input wire clk;
  input wire rst_n;

  // Control
  input wire cpl_start;
  input wire [DNB_AXI_AW-1:0] cpl_addr;
  input wire [DNB_CPL_W-1:0] cpl_record;
  output wire cpl_busy;
  output wire cpl_done;
  output wire [1:0] cpl_resp;

  // AXI4 write address
  output wire [DNB_AXI_IDW-1:0] axi_awid;
  output reg [DNB_AXI_AW-1:0] axi_awaddr;
  output wire [7:0] axi_awlen;
  output wire [2:0] axi_awsize;
  output wire [1:0] axi_awburst;
  output reg axi_awvalid;
  input wire axi_awready;

  // AXI4 write data
  output reg [DNB_AXI_DW-1:0] axi_wdata;
  output wire [DNB_AXI_DW/8-1:0] axi_wstrb;
  output reg axi_wlast;
  output reg axi_wvalid;
  input wire axi_wready;

  // AXI4 write response
  input wire [DNB_AXI_IDW-1:0] axi_bid;
  input wire [1:0] axi_bresp;
  input wire axi_bvalid;
  output reg axi_bready;

  // ===========================================================================
  // Write address
  // ===========================================================================

  assign axi_awid    = {DNB_AXI_IDW{1'b0}};
  assign axi_awlen   = LAST_BEAT;
  assign axi_awsize  = SIZE_8_BYTES;
  assign axi_awburst = BURST_INCR;
  assign axi_wstrb   = {(DNB_AXI_DW / 8) {1'b1}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      axi_awvalid <= 1'b0;
      axi_awaddr  <= {DNB_AXI_AW{1'b0}};
    end else begin
      if (cpl_start) begin
        axi_awvalid <= 1'b1;
        axi_awaddr  <= cpl_addr;
      end else if (axi_awready) begin
        axi_awvalid <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // Write data
  // ===========================================================================

  // Both beats are offered from registers as soon as the burst starts, so the
  // data does not wait for the address handshake.
  reg [DNB_AXI_DW-1:0] upper_word;

  wire beat_taken = axi_wvalid && axi_wready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      axi_wvalid <= 1'b0;
      axi_wlast  <= 1'b0;
      axi_wdata  <= {DNB_AXI_DW{1'b0}};
      upper_word <= {DNB_AXI_DW{1'b0}};
    end else begin
      if (cpl_start) begin
        axi_wvalid <= 1'b1;
        axi_wlast  <= 1'b0;
        axi_wdata  <= cpl_record[DNB_AXI_DW-1:0];
        upper_word <= cpl_record[DNB_CPL_W-1:DNB_AXI_DW];
      end else if (beat_taken) begin
        if (axi_wlast) begin
          axi_wvalid <= 1'b0;
          axi_wlast  <= 1'b0;
        end else begin
          axi_wlast <= 1'b1;
          axi_wdata <= upper_word;
        end
      end
    end
  end

  // ===========================================================================
  // Write response
  // ===========================================================================

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      axi_bready <= 1'b0;
    end else begin
      if (cpl_start) begin
        axi_bready <= 1'b1;
      end else if (axi_bvalid) begin
        axi_bready <= 1'b0;
      end
    end
  end

  assign cpl_busy = axi_bready;
  assign cpl_done = axi_bvalid && axi_bready;
  assign cpl_resp = axi_bresp;

  wire unused_inputs = ^axi_bid;

endmodule
