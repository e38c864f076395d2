// =============================================================================
// dnb_hu_ring_fetch.v : command fetch and buffer reads over AXI4 read
// =============================================================================

module dnb_hu_ring_fetch (
    clk,
    rst_n,
    fetch_start,
    fetch_addr,
    fetch_busy,
    fetch_beat_error,
    fetch_ok,
    fetch_record,
    halted,
    rs_hu_rd_req,
    rs_hu_rd_addr,
    hu_rs_rd_done,
    hu_rs_rd_data,
    hu_rs_rd_err,
    reencode_beat_error,
    axi_arid,
    axi_araddr,
    axi_arlen,
    axi_arsize,
    axi_arburst,
    axi_arvalid,
    axi_arready,
    axi_rid,
    axi_rdata,
    axi_rresp,
    axi_rlast,
    axi_rvalid,
    axi_rready
);

  `include "dnb_params.vh"
  `include "dnb_cmd_defs.vh"

  localparam BEAT_AW = 4;
  localparam [7:0] BURST_LEN = DNB_CMD_BEATS - 1;
  localparam [BEAT_AW-1:0] LAST_BEAT = BURST_LEN[BEAT_AW-1:0];
  localparam [1:0] BURST_INCR = 2'b01;
  localparam [2:0] SIZE_8_BYTES = 3'd3;

  input wire clk;
  input wire rst_n;

  // Command fetch
  input wire fetch_start;
  input wire [DNB_AXI_AW-1:0] fetch_addr;
  output wire fetch_busy;
  output wire fetch_beat_error;
  output wire fetch_ok;
  output reg [DNB_CMD_W-1:0] fetch_record;

  // Buffer read port
  input wire halted;
  input wire rs_hu_rd_req;
  input wire [DNB_RE_BUF_W-1:0] rs_hu_rd_addr;
  output reg hu_rs_rd_done;
  output reg [DNB_CMD_W-1:0] hu_rs_rd_data;
  output reg hu_rs_rd_err;
  output wire reencode_beat_error;

  // AXI4 read address
  output wire [DNB_AXI_IDW-1:0] axi_arid;
  output reg [DNB_AXI_AW-1:0] axi_araddr;
  output wire [7:0] axi_arlen;
  output wire [2:0] axi_arsize;
  output wire [1:0] axi_arburst;
  output reg axi_arvalid;
  input wire axi_arready;

  // AXI4 read data
  input wire [DNB_AXI_IDW-1:0] axi_rid;
  input wire [DNB_AXI_DW-1:0] axi_rdata;
  input wire [1:0] axi_rresp;
  input wire axi_rlast;
  input wire axi_rvalid;
  output reg axi_rready;

  // ===========================================================================
  // Burst selection
  // ===========================================================================

  // A buffer read is open from the cycle its request is seen until its done
  // pulse, and one asked for while the rings are halted ends at once with the
  // error flag. It takes the channel from a command fetch that asks in the
  // same cycle, which asks again once the channel is free.
  reg buffer_burst;

  wire buffer_open = rs_hu_rd_req && !(buffer_burst && axi_rready) && !hu_rs_rd_done;
  wire buffer_start = buffer_open && !halted && !axi_rready;
  wire buffer_refused = buffer_open && halted;
  wire burst_start = buffer_start || fetch_start;

  // ===========================================================================
  // Read address
  // ===========================================================================

  assign axi_arid    = {DNB_AXI_IDW{1'b0}};
  assign axi_arlen   = BURST_LEN;
  assign axi_arsize  = SIZE_8_BYTES;
  assign axi_arburst = BURST_INCR;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      axi_arvalid  <= 1'b0;
      axi_araddr   <= {DNB_AXI_AW{1'b0}};
      buffer_burst <= 1'b0;
    end else begin
      if (burst_start) begin
        axi_arvalid  <= 1'b1;
        axi_araddr   <= buffer_start ? rs_hu_rd_addr : fetch_addr;
        buffer_burst <= buffer_start;
      end else if (axi_arready) begin
        axi_arvalid <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // Read data
  // ===========================================================================

  // The burst ends on the sixteenth beat by count. RLAST is left to the
  // checker, so that a late or early RLAST cannot leave a burst open.
  reg [BEAT_AW-1:0] beat;
  reg error_seen;

  wire beat_taken = axi_rvalid && axi_rready;
  wire beat_last = beat_taken && (beat == LAST_BEAT);
  wire beat_bad = beat_taken && axi_rresp[1];
  wire burst_failed = error_seen || axi_rresp[1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      axi_rready <= 1'b0;
      beat       <= {BEAT_AW{1'b0}};
      error_seen <= 1'b0;
    end else begin
      if (burst_start) begin
        axi_rready <= 1'b1;
        beat       <= {BEAT_AW{1'b0}};
        error_seen <= 1'b0;
      end else if (beat_taken) begin
        beat <= beat + 1'b1;
        if (beat_bad) error_seen <= 1'b1;
        if (beat_last) axi_rready <= 1'b0;
      end
    end
  end

  // Record and buffer data, data only. A buffer burst leaves a fetched
  // record that waits for its hand-off as it is. Each beat of either buffer
  // is clocked through its own clock gate.
  genvar slice;
  generate
    for (slice = 0; slice < DNB_CMD_BEATS; slice = slice + 1) begin : g_beat
      localparam [BEAT_AW-1:0] SLICE = slice;

      wire beat_here = beat_taken && (beat == SLICE);
      wire record_clk;
      wire buffer_clk;

      dnb_clk_gate u_record_gate (
          .clk      (clk),
          .en_i     (beat_here && !buffer_burst),
          .test_en_i(1'b0),
          .gclk_o   (record_clk)
      );

      dnb_clk_gate u_buffer_gate (
          .clk      (clk),
          .en_i     (beat_here && buffer_burst),
          .test_en_i(1'b0),
          .gclk_o   (buffer_clk)
      );

      always @(posedge record_clk) begin
        fetch_record[slice*DNB_AXI_DW+:DNB_AXI_DW] <= axi_rdata;
      end

      always @(posedge buffer_clk) begin
        hu_rs_rd_data[slice*DNB_AXI_DW+:DNB_AXI_DW] <= axi_rdata;
      end
    end
  endgenerate

  // ===========================================================================
  // Buffer read completion
  // ===========================================================================

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hu_rs_rd_done <= 1'b0;
      hu_rs_rd_err  <= 1'b0;
    end else begin
      hu_rs_rd_done <= buffer_refused || (beat_last && buffer_burst);
      hu_rs_rd_err  <= buffer_refused || (beat_last && buffer_burst && burst_failed);
    end
  end

  assign fetch_busy          = axi_rready;
  assign fetch_beat_error    = beat_bad && !error_seen && !buffer_burst;
  assign fetch_ok            = beat_last && !burst_failed && !buffer_burst;
  assign reencode_beat_error = beat_bad && !error_seen && buffer_burst;

  wire unused_inputs = ^{axi_rid, axi_rlast, axi_rresp[0]};

endmodule
