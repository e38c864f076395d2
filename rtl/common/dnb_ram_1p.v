// =============================================================================
// dnb_ram_1p.v : one-port synchronous RAM wrapper
// =============================================================================

module dnb_ram_1p #(
    parameter WORDS = 2048,
    parameter WIDTH = 39,
    parameter AW    = 11
) (
    input  wire             clk,
    input  wire             en_i,
    input  wire             we_i,
    input  wire [   AW-1:0] addr_i,
    input  wire [WIDTH-1:0] wdata_i,
    output wire [WIDTH-1:0] rdata_o
);

`ifndef DNB_SRAM_MACROS

  // ===========================================================================
  // Behavioural model
  // ===========================================================================
  reg [WIDTH-1:0] mem   [0:WORDS-1];
  reg [WIDTH-1:0] rdata;

  always @(posedge clk) begin
    if (en_i) begin
      if (we_i) begin
        mem[addr_i] <= wdata_i;
      end else begin
        rdata <= mem[addr_i];
      end
    end
  end

  assign rdata_o = rdata;

`else

  localparam USE_MACRO = (WORDS * WIDTH > 4096);

  generate
    if (!USE_MACRO) begin : g_model

      // Arrays of 4,096 bits or less stay in flip-flops
      reg [WIDTH-1:0] mem   [0:WORDS-1];
      reg [WIDTH-1:0] rdata;

      always @(posedge clk) begin
        if (en_i) begin
          if (we_i) begin
            mem[addr_i] <= wdata_i;
          end else begin
            rdata <= mem[addr_i];
          end
        end
      end

      assign rdata_o = rdata;

    end else begin : g_macro

      // ======================================================================
      // IHP SG13G2 macros, 64 bits per macro
      // ======================================================================
      localparam MACRO_W = 64;
      localparam TILES = (WIDTH + MACRO_W - 1) / MACRO_W;
      localparam PAD_W = TILES * MACRO_W;

      wire [PAD_W-1:0] din_pad;
      wire [PAD_W-1:0] dout_pad;

      assign din_pad = {{(PAD_W - WIDTH) {1'b0}}, wdata_i};
      assign rdata_o = dout_pad[WIDTH-1:0];

      // Reads only on a read cycle, so the output holds across writes
      genvar tile;
      for (tile = 0; tile < TILES; tile = tile + 1) begin : g_tile
        if (WORDS == 2048 && AW == 11) begin : g_2048
          RM_IHPSG13_1P_2048x64_c2_bm_bist u_macro (
              .A_CLK      (clk),
              .A_MEN      (en_i),
              .A_WEN      (we_i),
              .A_REN      (~we_i),
              .A_ADDR     (addr_i),
              .A_DIN      (din_pad[tile*MACRO_W+:MACRO_W]),
              .A_DLY      (1'b1),
              .A_DOUT     (dout_pad[tile*MACRO_W+:MACRO_W]),
              .A_BM       ({MACRO_W{1'b1}}),
              .A_BIST_CLK (1'b0),
              .A_BIST_EN  (1'b0),
              .A_BIST_MEN (1'b0),
              .A_BIST_WEN (1'b0),
              .A_BIST_REN (1'b0),
              .A_BIST_ADDR({AW{1'b0}}),
              .A_BIST_DIN ({MACRO_W{1'b0}}),
              .A_BIST_BM  ({MACRO_W{1'b0}})
          );
        end else if (WORDS == 1024 && AW == 10) begin : g_1024
          RM_IHPSG13_1P_1024x64_c2_bm_bist u_macro (
              .A_CLK      (clk),
              .A_MEN      (en_i),
              .A_WEN      (we_i),
              .A_REN      (~we_i),
              .A_ADDR     (addr_i),
              .A_DIN      (din_pad[tile*MACRO_W+:MACRO_W]),
              .A_DLY      (1'b1),
              .A_DOUT     (dout_pad[tile*MACRO_W+:MACRO_W]),
              .A_BM       ({MACRO_W{1'b1}}),
              .A_BIST_CLK (1'b0),
              .A_BIST_EN  (1'b0),
              .A_BIST_MEN (1'b0),
              .A_BIST_WEN (1'b0),
              .A_BIST_REN (1'b0),
              .A_BIST_ADDR({AW{1'b0}}),
              .A_BIST_DIN ({MACRO_W{1'b0}}),
              .A_BIST_BM  ({MACRO_W{1'b0}})
          );
        end else if (WORDS == 512 && AW == 9) begin : g_512
          RM_IHPSG13_1P_512x64_c2_bm_bist u_macro (
              .A_CLK      (clk),
              .A_MEN      (en_i),
              .A_WEN      (we_i),
              .A_REN      (~we_i),
              .A_ADDR     (addr_i),
              .A_DIN      (din_pad[tile*MACRO_W+:MACRO_W]),
              .A_DLY      (1'b1),
              .A_DOUT     (dout_pad[tile*MACRO_W+:MACRO_W]),
              .A_BM       ({MACRO_W{1'b1}}),
              .A_BIST_CLK (1'b0),
              .A_BIST_EN  (1'b0),
              .A_BIST_MEN (1'b0),
              .A_BIST_WEN (1'b0),
              .A_BIST_REN (1'b0),
              .A_BIST_ADDR({AW{1'b0}}),
              .A_BIST_DIN ({MACRO_W{1'b0}}),
              .A_BIST_BM  ({MACRO_W{1'b0}})
          );
        end else begin : g_unsupported
          dnb_ram_1p_shape_not_mapped u_shape_not_mapped ();
        end
      end

    end
  endgenerate

`endif

endmodule
