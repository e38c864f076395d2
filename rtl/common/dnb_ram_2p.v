// =============================================================================
// dnb_ram_2p.v : two-port synchronous RAM wrapper
// =============================================================================

module dnb_ram_2p #(
    parameter WORDS = 1024,
    parameter WIDTH = 32,
    parameter AW    = 10
) (
    input  wire             clk,
    input  wire             rd_en_i,
    input  wire [   AW-1:0] rd_addr_i,
    output wire [WIDTH-1:0] rd_data_o,
    input  wire             wr_en_i,
    input  wire [   AW-1:0] wr_addr_i,
    input  wire [WIDTH-1:0] wr_data_i
);

`ifndef DNB_SRAM_MACROS

  // ===========================================================================
  // Behavioural model
  // ===========================================================================
  reg [WIDTH-1:0] mem     [0:WORDS-1];
  reg [WIDTH-1:0] rd_data;

  always @(posedge clk) begin
    if (wr_en_i) begin
      mem[wr_addr_i] <= wr_data_i;
    end
  end

  always @(posedge clk) begin
    if (rd_en_i) begin
      rd_data <= mem[rd_addr_i];
    end
  end

  assign rd_data_o = rd_data;

`else

  localparam USE_MACRO = (WORDS * WIDTH > 4096);

  generate
    if (!USE_MACRO) begin : g_model

      // Arrays of 4,096 bits or less stay in flip-flops
      reg [WIDTH-1:0] mem     [0:WORDS-1];
      reg [WIDTH-1:0] rd_data;

      always @(posedge clk) begin
        if (wr_en_i) begin
          mem[wr_addr_i] <= wr_data_i;
        end
      end

      always @(posedge clk) begin
        if (rd_en_i) begin
          rd_data <= mem[rd_addr_i];
        end
      end

      assign rd_data_o = rd_data;

    end else begin : g_macro

      // ======================================================================
      // IHP SG13G2 macros, 32 bits per macro
      // ======================================================================
      localparam MACRO_W = 32;
      localparam TILES = (WIDTH + MACRO_W - 1) / MACRO_W;
      localparam PAD_W = TILES * MACRO_W;

      wire [PAD_W-1:0] din_pad;
      wire [PAD_W-1:0] dout_pad;

      assign din_pad   = {{(PAD_W - WIDTH) {1'b0}}, wr_data_i};
      assign rd_data_o = dout_pad[WIDTH-1:0];

      // Port A writes and port B reads. The macro has no collision logic, so
      // read data for an address written on the same edge is undefined there.
      genvar tile;
      for (tile = 0; tile < TILES; tile = tile + 1) begin : g_tile
        if (WORDS == 1024 && AW == 10) begin : g_1024
          RM_IHPSG13_2P_1024x32_c2_bm_bist u_macro (
              .A_CLK      (clk),
              .A_MEN      (wr_en_i),
              .A_WEN      (1'b1),
              .A_REN      (1'b0),
              .A_ADDR     (wr_addr_i),
              .A_DIN      (din_pad[tile*MACRO_W+:MACRO_W]),
              .A_DLY      (1'b1),
              // verilator lint_off PINCONNECTEMPTY
              // Port A only writes, so its read data is left open
              .A_DOUT     (),
              // verilator lint_on PINCONNECTEMPTY
              .A_BM       ({MACRO_W{1'b1}}),
              .A_BIST_CLK (1'b0),
              .A_BIST_EN  (1'b0),
              .A_BIST_MEN (1'b0),
              .A_BIST_WEN (1'b0),
              .A_BIST_REN (1'b0),
              .A_BIST_ADDR({AW{1'b0}}),
              .A_BIST_DIN ({MACRO_W{1'b0}}),
              .A_BIST_BM  ({MACRO_W{1'b0}}),
              .B_CLK      (clk),
              .B_MEN      (rd_en_i),
              .B_WEN      (1'b0),
              .B_REN      (1'b1),
              .B_ADDR     (rd_addr_i),
              .B_DIN      ({MACRO_W{1'b0}}),
              .B_DLY      (1'b1),
              .B_DOUT     (dout_pad[tile*MACRO_W+:MACRO_W]),
              .B_BM       ({MACRO_W{1'b0}}),
              .B_BIST_CLK (1'b0),
              .B_BIST_EN  (1'b0),
              .B_BIST_MEN (1'b0),
              .B_BIST_WEN (1'b0),
              .B_BIST_REN (1'b0),
              .B_BIST_ADDR({AW{1'b0}}),
              .B_BIST_DIN ({MACRO_W{1'b0}}),
              .B_BIST_BM  ({MACRO_W{1'b0}})
          );
        end else if (WORDS == 512 && AW == 9) begin : g_512
          RM_IHPSG13_2P_512x32_c2_bm_bist u_macro (
              .A_CLK      (clk),
              .A_MEN      (wr_en_i),
              .A_WEN      (1'b1),
              .A_REN      (1'b0),
              .A_ADDR     (wr_addr_i),
              .A_DIN      (din_pad[tile*MACRO_W+:MACRO_W]),
              .A_DLY      (1'b1),
              // verilator lint_off PINCONNECTEMPTY
              // Port A only writes, so its read data is left open
              .A_DOUT     (),
              // verilator lint_on PINCONNECTEMPTY
              .A_BM       ({MACRO_W{1'b1}}),
              .A_BIST_CLK (1'b0),
              .A_BIST_EN  (1'b0),
              .A_BIST_MEN (1'b0),
              .A_BIST_WEN (1'b0),
              .A_BIST_REN (1'b0),
              .A_BIST_ADDR({AW{1'b0}}),
              .A_BIST_DIN ({MACRO_W{1'b0}}),
              .A_BIST_BM  ({MACRO_W{1'b0}}),
              .B_CLK      (clk),
              .B_MEN      (rd_en_i),
              .B_WEN      (1'b0),
              .B_REN      (1'b1),
              .B_ADDR     (rd_addr_i),
              .B_DIN      ({MACRO_W{1'b0}}),
              .B_DLY      (1'b1),
              .B_DOUT     (dout_pad[tile*MACRO_W+:MACRO_W]),
              .B_BM       ({MACRO_W{1'b0}}),
              .B_BIST_CLK (1'b0),
              .B_BIST_EN  (1'b0),
              .B_BIST_MEN (1'b0),
              .B_BIST_WEN (1'b0),
              .B_BIST_REN (1'b0),
              .B_BIST_ADDR({AW{1'b0}}),
              .B_BIST_DIN ({MACRO_W{1'b0}}),
              .B_BIST_BM  ({MACRO_W{1'b0}})
          );
        end else begin : g_unsupported
          dnb_ram_2p_shape_not_mapped u_shape_not_mapped ();
        end
      end

    end
  endgenerate

`endif

endmodule
