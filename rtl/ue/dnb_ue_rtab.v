// =============================================================================
// dnb_ue_rtab.v : rule table SRAM with SECDED and scrub
// =============================================================================

module dnb_ue_rtab (
    clk,
    rst_n,
    ue_rt_req,
    ue_rt_we,
    ue_rt_addr,
    ue_rt_wdata,
    rt_ue_ack,
    rt_ue_rvalid,
    rt_ue_rdata,
    rt_ue_corrected,
    rt_ue_uncorrectable,
    sc_rt_req,
    sc_rt_addr,
    rt_sc_ack,
    rt_sc_rvalid,
    rt_sc_rdata,
    rt_sc_uncorrectable,
    rt_init_done,
    rt_err_valid,
    rt_err_uncorrectable,
    rt_err_addr
);

  `include "dnb_params.vh"
  `include "dnb_cmd_defs.vh"

  localparam WORDS = 1 << DNB_RID_W;
  localparam AW = DNB_RID_W;
  localparam DATA_W = DNB_RT_DATA_W;
  localparam CHECK_W = DNB_RT_CHECK_W;
  localparam WORD_W = DNB_RT_WORD_W;
  localparam [AW-1:0] LAST_WORD = {AW{1'b1}};

  // The background scrub owns one cycle in TURN_CYCLES whenever it has work
  localparam TURN_W = 4;

  localparam [1:0] SRC_ENGINE = 2'd0;
  localparam [1:0] SRC_SCRUBBER = 2'd1;
  localparam [1:0] SRC_BACKGROUND = 2'd2;

  // ===========================================================================
  // Ports
  // ===========================================================================
  input wire clk;
  input wire rst_n;

  // Engine
  input wire ue_rt_req;
  input wire ue_rt_we;
  input wire [AW-1:0] ue_rt_addr;
  input wire [DATA_W-1:0] ue_rt_wdata;
  output wire rt_ue_ack;
  output reg rt_ue_rvalid;
  output reg [DATA_W-1:0] rt_ue_rdata;
  output reg rt_ue_corrected;
  output reg rt_ue_uncorrectable;

  // Scrubber, read only
  input wire sc_rt_req;
  input wire [AW-1:0] sc_rt_addr;
  output wire rt_sc_ack;
  output reg rt_sc_rvalid;
  output reg [DATA_W-1:0] rt_sc_rdata;
  output reg rt_sc_uncorrectable;

  // Status and detections
  output reg rt_init_done;
  output reg rt_err_valid;
  output reg rt_err_uncorrectable;
  output reg [AW-1:0] rt_err_addr;

  // ===========================================================================
  // Initialization sweep
  // ===========================================================================
  reg [AW-1:0] sweep_addr;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_addr   <= {AW{1'b0}};
      rt_init_done <= 1'b0;
    end else if (!rt_init_done) begin
      sweep_addr <= sweep_addr + 1'b1;
      if (sweep_addr == LAST_WORD) begin
        rt_init_done <= 1'b1;
      end
    end
  end

  // ===========================================================================
  // Background scrub state
  // ===========================================================================
  reg  [    AW-1:0] bg_addr;
  reg               bg_wait;
  reg  [TURN_W-1:0] bg_cycle;
  reg               wb_pending;
  reg  [    AW-1:0] wb_addr;
  reg  [DATA_W-1:0] wb_data;
  wire              bg_want;
  wire              bg_turn;

  assign bg_want = wb_pending | ~bg_wait;
  assign bg_turn = (bg_cycle == {TURN_W{1'b0}});

  // ===========================================================================
  // Port arbitration
  // ===========================================================================
  wire               bg_first;
  wire               bg_go;
  wire               bg_write;
  wire               access;
  wire               write;
  reg  [     AW-1:0] address;
  reg  [ DATA_W-1:0] write_data;
  wire [CHECK_W-1:0] write_check;

  assign bg_first  = rt_init_done & bg_turn & bg_want;
  assign rt_ue_ack = rt_init_done & ~bg_first & ue_rt_req;
  assign rt_sc_ack = rt_init_done & ~bg_first & ~ue_rt_req & sc_rt_req;
  assign bg_go     = bg_first | (rt_init_done & bg_want & ~ue_rt_req & ~sc_rt_req);
  assign bg_write  = bg_go & wb_pending;
  assign access    = ~rt_init_done | rt_ue_ack | rt_sc_ack | bg_go;
  assign write     = ~rt_init_done | (rt_ue_ack & ue_rt_we) | bg_write;

  always @(*) begin
    if (!rt_init_done) begin
      address    = sweep_addr;
      write_data = {DATA_W{1'b0}};
    end else if (rt_ue_ack) begin
      address    = ue_rt_addr;
      write_data = ue_rt_wdata;
    end else if (rt_sc_ack) begin
      address    = sc_rt_addr;
      write_data = {DATA_W{1'b0}};
    end else if (bg_write) begin
      address    = wb_addr;
      write_data = wb_data;
    end else begin
      address    = bg_addr;
      write_data = {DATA_W{1'b0}};
    end
  end

  dnb_secded_enc #(
      .DATA_W (DATA_W),
      .CHECK_W(CHECK_W)
  ) u_enc (
      .data_i (write_data),
      .check_o(write_check)
  );

  wire [WORD_W-1:0] ram_rdata;

  dnb_ram_1p #(
      .WORDS(WORDS),
      .WIDTH(WORD_W),
      .AW   (AW)
  ) u_ram (
      .clk    (clk),
      .en_i   (access),
      .we_i   (write),
      .addr_i (address),
      .wdata_i({write_check, write_data}),
      .rdata_o(ram_rdata)
  );

  // ===========================================================================
  // Read tracking
  // ===========================================================================
  reg          read_s1;
  reg [   1:0] source_s1;
  reg [AW-1:0] addr_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_s1   <= 1'b0;
      source_s1 <= SRC_ENGINE;
      addr_s1   <= {AW{1'b0}};
    end else begin
      read_s1 <= access & ~write;
      if (access & ~write) begin
        addr_s1 <= address;
        if (rt_ue_ack) begin
          source_s1 <= SRC_ENGINE;
        end else if (rt_sc_ack) begin
          source_s1 <= SRC_SCRUBBER;
        end else begin
          source_s1 <= SRC_BACKGROUND;
        end
      end
    end
  end

  // ===========================================================================
  // Decode, one cycle after the access
  // ===========================================================================
  wire [DATA_W-1:0] read_data;
  wire              read_single;
  wire              read_double;
  wire              detect;
  wire              stale;
  wire              known_bad;
  reg  [ WORDS-1:0] reported;
  reg               mark_valid;
  reg  [    AW-1:0] mark_addr;

  dnb_secded_dec #(
      .DATA_W (DATA_W),
      .CHECK_W(CHECK_W)
  ) u_dec (
      .data_i      (ram_rdata[DATA_W-1:0]),
      .check_i     (ram_rdata[WORD_W-1:DATA_W]),
      .data_o      (read_data),
      .single_err_o(read_single),
      .double_err_o(read_double)
  );

  // A write to the address in the decode cycle makes the read stale, so its
  // repair is dropped and its uncorrectable word is not marked as reported.
  assign stale  = write & (address == addr_s1);
  assign detect = read_s1 & (read_single | (read_double & ~known_bad));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rt_ue_rvalid         <= 1'b0;
      rt_ue_rdata          <= {DATA_W{1'b0}};
      rt_ue_corrected      <= 1'b0;
      rt_ue_uncorrectable  <= 1'b0;
      rt_sc_rvalid         <= 1'b0;
      rt_sc_rdata          <= {DATA_W{1'b0}};
      rt_sc_uncorrectable  <= 1'b0;
      rt_err_valid         <= 1'b0;
      rt_err_uncorrectable <= 1'b0;
      rt_err_addr          <= {AW{1'b0}};
    end else begin
      rt_ue_rvalid <= read_s1 & (source_s1 == SRC_ENGINE);
      rt_sc_rvalid <= read_s1 & (source_s1 == SRC_SCRUBBER);
      if (read_s1 && source_s1 == SRC_ENGINE) begin
        rt_ue_rdata         <= read_data;
        rt_ue_corrected     <= read_single;
        rt_ue_uncorrectable <= read_double;
      end
      if (read_s1 && source_s1 == SRC_SCRUBBER) begin
        rt_sc_rdata         <= read_data;
        rt_sc_uncorrectable <= read_double;
      end
      rt_err_valid <= detect;
      if (read_s1) begin
        rt_err_uncorrectable <= read_double;
        rt_err_addr          <= addr_s1;
      end
    end
  end

  // ===========================================================================
  // Reported uncorrectable words
  // ===========================================================================
  // The mark is set one cycle after the decode, to keep the 1,024 flag enables
  // off the path from the SRAM output. A decode in that cycle sees the mark
  // through the address compare.
  assign known_bad = reported[addr_s1] | (mark_valid & (mark_addr == addr_s1));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mark_valid <= 1'b0;
      mark_addr  <= {AW{1'b0}};
      reported   <= {WORDS{1'b0}};
    end else begin
      mark_valid <= read_s1 & read_double & ~stale;
      mark_addr  <= addr_s1;
      if (mark_valid) begin
        reported[mark_addr] <= 1'b1;
      end
      if (write) begin
        reported[address] <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // Background scrub and repair
  // ===========================================================================
  // The turn counter runs through the sweep and starts at one, so that it is
  // one again when the sweep ends and a request waiting then is served first.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bg_cycle <= {{(TURN_W - 1) {1'b0}}, 1'b1};
    end else begin
      bg_cycle <= bg_cycle + 1'b1;
    end
  end

  // A single-bit error found by any reader is repaired by the background
  // write-back. A write to the address between the read and the write-back
  // drops the repair, so the newer word is never overwritten.
  // A background read whose repair finds the write-back busy is read again.
  wire bg_done;
  wire bg_retry;
  wire repair;
  wire cancel;

  assign bg_done  = read_s1 & (source_s1 == SRC_BACKGROUND);
  assign bg_retry = read_single & ~stale & wb_pending;
  assign repair   = read_s1 & read_single & ~stale & ~wb_pending;
  assign cancel   = wb_pending & write & ~bg_write & (address == wb_addr);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bg_addr    <= {AW{1'b0}};
      bg_wait    <= 1'b0;
      wb_pending <= 1'b0;
      wb_addr    <= {AW{1'b0}};
      wb_data    <= {DATA_W{1'b0}};
    end else if (rt_init_done) begin
      if (bg_go && !wb_pending) begin
        bg_wait <= 1'b1;
      end
      if (bg_done) begin
        bg_wait <= 1'b0;
        if (!bg_retry) begin
          bg_addr <= bg_addr + 1'b1;
        end
      end
      if (repair) begin
        wb_pending <= 1'b1;
        wb_addr    <= addr_s1;
        wb_data    <= read_data;
      end else if (bg_write || cancel) begin
        wb_pending <= 1'b0;
      end
    end
  end

endmodule
