// =============================================================================
// dnb_sc_sram_scrub.v : SRAM scrub sequencer, read and write back
// =============================================================================

module dnb_sc_sram_scrub #(
    parameter WORDS      = 2048,
    parameter AW         = 11,
    parameter DATA_W     = 32,
    parameter GAP        = 1,
    parameter WAIT_LIMIT = 8
) (
    clk,
    rst_n,
    sc_en,
    sc_req,
    sc_first,
    sc_we,
    sc_addr,
    sc_wdata,
    sc_gnt,
    sc_rvalid,
    sc_rdata,
    sc_corrected,
    sc_uncorrectable,
    sc_wr_seen,
    sc_wr_addr
);

  localparam [31:0] LAST_ADDR = WORDS - 1;
  localparam GAP_W = (GAP > 1) ? $clog2(GAP) : 1;
  localparam WAIT_W = $clog2(WAIT_LIMIT + 1);
  localparam [31:0] WAIT_LAST = WAIT_LIMIT;
  // The gap counts from a read grant, and IDLE and READ take one cycle each
  localparam [31:0] GAP_START = (GAP > 2) ? GAP - 2 : 0;

  localparam [1:0] ST_IDLE = 2'd0;
  localparam [1:0] ST_READ = 2'd1;
  localparam [1:0] ST_WAIT = 2'd2;
  localparam [1:0] ST_WRITE = 2'd3;

  // ===========================================================================
  // Ports
  // ===========================================================================
  input wire clk;
  input wire rst_n;
  input wire sc_en;
  output wire sc_req;
  output wire sc_first;
  output wire sc_we;
  output wire [AW-1:0] sc_addr;
  output wire [DATA_W-1:0] sc_wdata;
  input wire sc_gnt;
  input wire sc_rvalid;
  input wire [DATA_W-1:0] sc_rdata;
  input wire sc_corrected;
  input wire sc_uncorrectable;
  input wire sc_wr_seen;
  input wire [AW-1:0] sc_wr_addr;

  // ===========================================================================
  // Sequencer
  // ===========================================================================
  reg [1:0] sc_state;
  reg [AW-1:0] sc_addr_q;
  reg [GAP_W-1:0] sc_gap;
  reg sc_stale;
  reg [DATA_W-1:0] sc_data_q;

  wire gap_over = (sc_gap == {GAP_W{1'b0}});
  wire last_addr = (sc_addr_q == LAST_ADDR[AW-1:0]);
  wire written = sc_wr_seen & (sc_wr_addr == sc_addr_q);
  wire repair = ~sc_uncorrectable & sc_corrected & ~sc_stale & ~written;
  wire word_done = ((sc_state == ST_WAIT) & sc_rvalid & ~repair) |
                   ((sc_state == ST_WRITE) & (sc_gnt | sc_stale));

  assign sc_req   = (sc_state == ST_READ) | ((sc_state == ST_WRITE) & ~sc_stale);
  assign sc_we    = (sc_state == ST_WRITE);
  assign sc_addr  = sc_addr_q;
  assign sc_wdata = sc_data_q;

  // A write by another port after the read makes the held word stale, so
  // its write-back is dropped and the newer contents stay.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sc_state  <= ST_IDLE;
      sc_addr_q <= {AW{1'b0}};
      sc_gap    <= {GAP_W{1'b0}};
      sc_stale  <= 1'b0;
    end else begin
      if (!gap_over) begin
        sc_gap <= sc_gap - 1'b1;
      end

      if (written && sc_state != ST_IDLE && sc_state != ST_READ) begin
        sc_stale <= 1'b1;
      end

      case (sc_state)
        ST_IDLE: begin
          if (sc_en && gap_over) begin
            sc_state <= ST_READ;
          end
        end
        ST_READ: begin
          if (sc_gnt) begin
            sc_state <= ST_WAIT;
            sc_stale <= 1'b0;
            sc_gap   <= GAP_START[GAP_W-1:0];
          end
        end
        ST_WAIT: begin
          if (sc_rvalid) begin
            sc_state <= repair ? ST_WRITE : ST_IDLE;
          end
        end
        default: begin
          if (sc_gnt || sc_stale) begin
            sc_state <= ST_IDLE;
          end
        end
      endcase

      if (word_done) begin
        sc_addr_q <= last_addr ? {AW{1'b0}} : sc_addr_q + 1'b1;
      end
    end
  end

  // ===========================================================================
  // Guaranteed share
  // ===========================================================================
  // A request refused for WAIT_LIMIT cycles goes ahead of every other port
  // until it is granted, so steady traffic on those ports cannot hold the
  // pass off.
  reg [WAIT_W-1:0] sc_refused;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sc_refused <= {WAIT_W{1'b0}};
    end else if (!sc_req || sc_gnt) begin
      sc_refused <= {WAIT_W{1'b0}};
    end else if (sc_refused != WAIT_LAST[WAIT_W-1:0]) begin
      sc_refused <= sc_refused + 1'b1;
    end
  end

  assign sc_first = sc_req & (sc_refused == WAIT_LAST[WAIT_W-1:0]);

  // Corrected word held for the write-back
  always @(posedge clk) begin
    if (sc_state == ST_WAIT && sc_rvalid) begin
      sc_data_q <= sc_rdata;
    end
  end

endmodule
