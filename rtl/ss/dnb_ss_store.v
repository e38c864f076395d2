// =============================================================================
// dnb_ss_store.v : shadow rule store, seven SECDED lanes
// =============================================================================

module dnb_ss_store #(
    parameter WORDS = 1024
) (
    clk,
    rst_n,
    ue_ss_req,
    ue_ss_we,
    ue_ss_addr,
    ue_ss_wdata,
    ss_ue_ack,
    ss_ue_rvalid,
    ss_ue_rdata,
    ss_ue_corrected,
    ss_ue_uncorrectable,
    sc_ss_req,
    sc_ss_we,
    sc_ss_addr,
    sc_ss_wdata,
    ss_sc_ack,
    ss_sc_rvalid,
    ss_sc_rdata,
    ss_sc_corrected,
    ss_sc_uncorrectable,
    hu_ss_req,
    hu_ss_we,
    hu_ss_addr,
    hu_ss_wdata,
    ss_hu_ack,
    ss_hu_rvalid,
    ss_hu_rdata,
    ss_hu_corrected,
    ss_hu_uncorrectable,
    ss_init_done,
    sc_scrub_en,
    ss_err_valid,
    ss_err_uncorrectable,
    ss_err_addr,
    ss_err_lanes
);

  `include "dnb_params.vh"
  `include "dnb_entry_defs.vh"

  localparam RAM_AW = $clog2(WORDS);
  localparam LANES = DNB_SHADOW_LANES;
  localparam LANE_D = DNB_SHADOW_LANE_D;
  localparam LANE_W = DNB_SHADOW_LANE_W;
  localparam CHECK_W = LANE_W - LANE_D;
  localparam PAD_W = DNB_SHADOW_DATA_W - DNB_CONTENT_W;
  localparam [31:0] LAST_WORD = WORDS - 1;

  input wire clk;
  input wire rst_n;

  // Update engine port
  input wire ue_ss_req;
  input wire ue_ss_we;
  input wire [DNB_ENTRY_AW-1:0] ue_ss_addr;
  input wire [DNB_CONTENT_W-1:0] ue_ss_wdata;
  output wire ss_ue_ack;
  output reg ss_ue_rvalid;
  output wire [DNB_CONTENT_W-1:0] ss_ue_rdata;
  output wire ss_ue_corrected;
  output wire ss_ue_uncorrectable;

  // Scrubber port
  input wire sc_ss_req;
  input wire sc_ss_we;
  input wire [DNB_ENTRY_AW-1:0] sc_ss_addr;
  input wire [DNB_CONTENT_W-1:0] sc_ss_wdata;
  output wire ss_sc_ack;
  output reg ss_sc_rvalid;
  output wire [DNB_CONTENT_W-1:0] ss_sc_rdata;
  output wire ss_sc_corrected;
  output wire ss_sc_uncorrectable;

  // Host port
  input wire hu_ss_req;
  input wire hu_ss_we;
  input wire [DNB_ENTRY_AW-1:0] hu_ss_addr;
  input wire [DNB_CONTENT_W-1:0] hu_ss_wdata;
  output wire ss_hu_ack;
  output reg ss_hu_rvalid;
  output wire [DNB_CONTENT_W-1:0] ss_hu_rdata;
  output wire ss_hu_corrected;
  output wire ss_hu_uncorrectable;

  output reg ss_init_done;

  // Background scrub and error queue events
  input wire sc_scrub_en;
  output reg ss_err_valid;
  output reg ss_err_uncorrectable;
  output reg [DNB_ENTRY_AW-1:0] ss_err_addr;
  output reg [DNB_SHADOW_LANES-1:0] ss_err_lanes;

  // ===========================================================================
  // Initialization sweep
  // ===========================================================================

  reg [RAM_AW-1:0] sweep_addr;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_addr   <= {RAM_AW{1'b0}};
      ss_init_done <= 1'b0;
    end else if (!ss_init_done) begin
      sweep_addr <= sweep_addr + 1'b1;
      if (sweep_addr == LAST_WORD[RAM_AW-1:0]) begin
        ss_init_done <= 1'b1;
      end
    end
  end

  // ===========================================================================
  // Port arbitration
  // ===========================================================================

  // Fixed priority engine, host, scrubber, background scrub. The host is
  // never starved while the engine is idle, and direct access only runs with
  // the engine paused. A background access refused for a frame takes the
  // next cycle from all three ports.
  wire scrub_req;
  wire scrub_first;
  wire scrub_we;
  wire [RAM_AW-1:0] scrub_addr;
  wire [DNB_CONTENT_W-1:0] scrub_wdata;

  assign ss_ue_ack = ss_init_done && ue_ss_req && !scrub_first;
  assign ss_hu_ack = ss_init_done && hu_ss_req && !ue_ss_req && !scrub_first;
  assign ss_sc_ack = ss_init_done && sc_ss_req && !ue_ss_req && !hu_ss_req && !scrub_first;

  wire scrub_gnt = ss_init_done && scrub_req
                && (scrub_first || (!ue_ss_req && !hu_ss_req && !sc_ss_req));

  wire access = !ss_init_done || ss_ue_ack || ss_hu_ack || ss_sc_ack || scrub_gnt;

  wire write = !ss_init_done
             || (ss_ue_ack && ue_ss_we)
             || (ss_hu_ack && hu_ss_we)
             || (ss_sc_ack && sc_ss_we)
             || (scrub_gnt && scrub_we);

  wire [RAM_AW-1:0] address = !ss_init_done ? sweep_addr
                            : ({RAM_AW{ss_ue_ack}} & ue_ss_addr[RAM_AW-1:0])
                            | ({RAM_AW{ss_hu_ack}} & hu_ss_addr[RAM_AW-1:0])
                            | ({RAM_AW{ss_sc_ack}} & sc_ss_addr[RAM_AW-1:0])
                            | ({RAM_AW{scrub_gnt}} & scrub_addr);

  // The sweep writes the all-zero word, which is a valid code word.
  wire [DNB_CONTENT_W-1:0] write_data = ({DNB_CONTENT_W{ss_ue_ack}} & ue_ss_wdata)
                                      | ({DNB_CONTENT_W{ss_hu_ack}} & hu_ss_wdata)
                                      | ({DNB_CONTENT_W{ss_sc_ack}} & sc_ss_wdata)
                                      | ({DNB_CONTENT_W{scrub_gnt}} & scrub_wdata);

  // ===========================================================================
  // Read tracking
  // ===========================================================================

  reg ue_read_s1;
  reg hu_read_s1;
  reg sc_read_s1;
  reg scrub_read_s1;
  reg scrub_rvalid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ue_read_s1   <= 1'b0;
      hu_read_s1   <= 1'b0;
      sc_read_s1   <= 1'b0;
      ss_ue_rvalid <= 1'b0;
      ss_hu_rvalid <= 1'b0;
      ss_sc_rvalid <= 1'b0;
      scrub_read_s1 <= 1'b0;
      scrub_rvalid  <= 1'b0;
    end else begin
      ue_read_s1   <= ss_ue_ack && !ue_ss_we;
      hu_read_s1   <= ss_hu_ack && !hu_ss_we;
      sc_read_s1   <= ss_sc_ack && !sc_ss_we;
      ss_ue_rvalid <= ue_read_s1;
      ss_hu_rvalid <= hu_read_s1;
      ss_sc_rvalid <= sc_read_s1;
      scrub_read_s1 <= scrub_gnt && !scrub_we;
      scrub_rvalid  <= scrub_read_s1;
    end
  end

  wire read_s1 = ue_read_s1 || hu_read_s1 || sc_read_s1 || scrub_read_s1;

  // ===========================================================================
  // Lanes
  // ===========================================================================

  wire [DNB_SHADOW_DATA_W-1:0] write_padded = {{PAD_W{1'b0}}, write_data};
  wire [DNB_SHADOW_DATA_W-1:0] read_corrected;
  wire [LANES-1:0] lane_single;
  wire [LANES-1:0] lane_double;

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      wire [ LANE_D-1:0] lane_wdata = write_padded[lane*LANE_D+:LANE_D];
      wire [CHECK_W-1:0] lane_wcheck;
      wire [ LANE_W-1:0] lane_rword;

      dnb_secded_enc #(
          .DATA_W (LANE_D),
          .CHECK_W(CHECK_W)
      ) u_enc (
          .data_i (lane_wdata),
          .check_o(lane_wcheck)
      );

      dnb_ram_1p #(
          .WORDS(WORDS),
          .WIDTH(LANE_W),
          .AW   (RAM_AW)
      ) u_ram (
          .clk    (clk),
          .en_i   (access),
          .we_i   (write),
          .addr_i (address),
          .wdata_i({lane_wcheck, lane_wdata}),
          .rdata_o(lane_rword)
      );

      dnb_secded_dec #(
          .DATA_W (LANE_D),
          .CHECK_W(CHECK_W)
      ) u_dec (
          .data_i      (lane_rword[LANE_D-1:0]),
          .check_i     (lane_rword[LANE_W-1:LANE_D]),
          .data_o      (read_corrected[lane*LANE_D+:LANE_D]),
          .single_err_o(lane_single[lane]),
          .double_err_o(lane_double[lane])
      );
    end
  endgenerate

  // ===========================================================================
  // Read result
  // ===========================================================================

  // Pad bits are written zero, so a one there after correction is a
  // miscorrected multi-bit upset and is reported as uncorrectable.
  wire pad_error = |read_corrected[DNB_SHADOW_DATA_W-1:DNB_CONTENT_W];

  reg [DNB_CONTENT_W-1:0] rdata_s2;
  reg corrected_s2;
  reg uncorrectable_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      corrected_s2     <= 1'b0;
      uncorrectable_s2 <= 1'b0;
    end else if (read_s1) begin
      corrected_s2     <= |lane_single;
      uncorrectable_s2 <= (|lane_double) || pad_error;
    end
  end

  always @(posedge clk) begin
    if (read_s1) begin
      rdata_s2 <= read_corrected[DNB_CONTENT_W-1:0];
    end
  end

  assign ss_ue_rdata         = rdata_s2;
  assign ss_hu_rdata         = rdata_s2;
  assign ss_sc_rdata         = rdata_s2;
  assign ss_ue_corrected     = corrected_s2;
  assign ss_hu_corrected     = corrected_s2;
  assign ss_sc_corrected     = corrected_s2;
  assign ss_ue_uncorrectable = uncorrectable_s2;
  assign ss_hu_uncorrectable = uncorrectable_s2;
  assign ss_sc_uncorrectable = uncorrectable_s2;

  // ===========================================================================
  // Scrub sequencer and error queue events
  // ===========================================================================

  // One read per frame at most, so a pass of 1,024 words takes about 8,200
  // cycles with idle ports and at most twice that with saturated ones.
  dnb_sc_sram_scrub #(
      .WORDS     (WORDS),
      .AW        (RAM_AW),
      .DATA_W    (DNB_CONTENT_W),
      .GAP       (DNB_FRAME),
      .WAIT_LIMIT(DNB_FRAME)
  ) u_scrub (
      .clk             (clk),
      .rst_n           (rst_n),
      .sc_en           (sc_scrub_en && ss_init_done),
      .sc_req          (scrub_req),
      .sc_first        (scrub_first),
      .sc_we           (scrub_we),
      .sc_addr         (scrub_addr),
      .sc_wdata        (scrub_wdata),
      .sc_gnt          (scrub_gnt),
      .sc_rvalid       (scrub_rvalid),
      .sc_rdata        (rdata_s2),
      .sc_corrected    (corrected_s2),
      .sc_uncorrectable(uncorrectable_s2),
      .sc_wr_seen      (ss_init_done && write && !scrub_gnt),
      .sc_wr_addr      (address)
  );

  reg [DNB_ENTRY_AW-1:0] read_addr_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_addr_s1         <= {DNB_ENTRY_AW{1'b0}};
      ss_err_valid         <= 1'b0;
      ss_err_uncorrectable <= 1'b0;
      ss_err_addr          <= {DNB_ENTRY_AW{1'b0}};
      ss_err_lanes         <= {LANES{1'b0}};
    end else begin
      if (access && !write) begin
        read_addr_s1             <= {DNB_ENTRY_AW{1'b0}};
        read_addr_s1[RAM_AW-1:0] <= address;
      end
      ss_err_valid         <= read_s1 && ((|lane_single) || (|lane_double) || pad_error);
      ss_err_uncorrectable <= read_s1 && ((|lane_double) || pad_error);
      ss_err_addr          <= read_addr_s1;
      ss_err_lanes         <= {LANES{read_s1}} & (lane_single | lane_double);
    end
  end

endmodule
