// =============================================================================
// dnb_ue_chain.v : move candidate stack and shadow store access
// =============================================================================

module dnb_ue_chain #(
    parameter                ENTRY_AW  = 10,
    parameter                KEY_W     = 160,
    parameter                PRI_W     = 16,
    parameter                RID_W     = 10,
    parameter                CONTENT_W = 347,
    parameter                DEPTH     = 32,
    parameter [ENTRY_AW-1:0] PAIR_STEP = 128
) (
    input wire clk,
    input wire rst_n,

    // Stack of the candidates that wait for room
    input  wire                     clear_i,
    input  wire                     push_i,
    input  wire                     pop_i,
    input  wire [     ENTRY_AW-1:0] push_row_i,
    output wire                     empty_o,
    output wire                     room_o,
    output wire [$clog2(DEPTH)-1:0] count_o,
    output wire [     ENTRY_AW-1:0] top_row_o,

    // Candidate reads
    input  wire                read_start_i,
    input  wire [ENTRY_AW-1:0] read_row_i,
    input  wire [ENTRY_AW-1:0] read_alt_row_i,
    input  wire                read_late_i,
    input  wire                pick_alt_i,
    input  wire                pair_i,
    output wire                read_idle_o,
    output wire                read_complete_o,
    output wire                read_bad_o,
    output wire [ 2*KEY_W-1:0] value_o,
    output wire [ 2*KEY_W-1:0] mask_o,
    output wire [   PRI_W-1:0] priority_o,
    output wire [   RID_W-1:0] rule_id_o,
    output wire                version_o,

    // Shadow writes ahead of a row write or move
    input  wire                write_start_i,
    input  wire [ENTRY_AW-1:0] write_row_i,
    input  wire [ 2*KEY_W-1:0] write_value_i,
    input  wire [ 2*KEY_W-1:0] write_mask_i,
    input  wire [   PRI_W-1:0] write_priority_i,
    input  wire [   RID_W-1:0] write_rule_id_i,
    input  wire                write_version_i,
    output wire                write_busy_o,

    // Shadow store
    output wire                 ss_req_o,
    output wire                 ss_we_o,
    output wire [ ENTRY_AW-1:0] ss_addr_o,
    output wire [CONTENT_W-1:0] ss_wdata_o,
    input  wire                 ss_ack_i,
    input  wire                 ss_rvalid_i,
    input  wire [CONTENT_W-1:0] ss_rdata_i,
    input  wire                 ss_uncorrectable_i
);

  // The candidate being searched is held by the placement, so the stack keeps
  // one row fewer than a chain holds.
  localparam VALUE_W = 2 * KEY_W;
  localparam SLOTS = DEPTH - 1;
  localparam COUNT_W = $clog2(DEPTH);
  localparam [31:0] SLOTS_WORD = SLOTS;
  localparam [COUNT_W-1:0] SLOTS_COUNT = SLOTS_WORD[COUNT_W-1:0];

  // ===========================================================================
  // Stack
  // ===========================================================================
  // A shift register with its top at the low end, so no row is selected by an
  // index.
  reg [SLOTS*ENTRY_AW-1:0] stack_q;
  reg [       COUNT_W-1:0] count_q;

  generate
    if (SLOTS > 1) begin : g_deep
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          stack_q <= {(SLOTS * ENTRY_AW) {1'b0}};
        end else if (push_i) begin
          stack_q <= {stack_q[(SLOTS-1)*ENTRY_AW-1:0], push_row_i};
        end else if (pop_i) begin
          stack_q <= {{ENTRY_AW{1'b0}}, stack_q[SLOTS*ENTRY_AW-1:ENTRY_AW]};
        end
      end
    end else begin : g_single
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          stack_q <= {ENTRY_AW{1'b0}};
        end else if (push_i) begin
          stack_q <= push_row_i;
        end
      end
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= {COUNT_W{1'b0}};
    end else if (clear_i) begin
      count_q <= {COUNT_W{1'b0}};
    end else if (push_i) begin
      count_q <= count_q + {{(COUNT_W - 1) {1'b0}}, 1'b1};
    end else if (pop_i) begin
      count_q <= count_q - {{(COUNT_W - 1) {1'b0}}, 1'b1};
    end
  end

  assign empty_o   = (count_q == {COUNT_W{1'b0}});
  assign room_o    = (count_q < SLOTS_COUNT);
  assign count_o   = count_q;
  assign top_row_o = stack_q[ENTRY_AW-1:0];

  // ===========================================================================
  // Shadow reads
  // ===========================================================================
  // A read is granted only while no shadow write of the placement is pending,
  // because the write takes the store first.
  reg                  rd_req_q;
  reg  [ ENTRY_AW-1:0] rd_addr_q;
  reg  [ ENTRY_AW-1:0] rd_alt_q;
  reg                  rd_late_q;
  reg                  rd_second_q;
  reg  [          1:0] rd_expect_q;
  reg                  rd_got_first_q;
  reg  [CONTENT_W-1:0] rd_word0_q;
  reg  [  VALUE_W-1:0] rd_word1_q;
  reg                  rd_bad_q;

  reg                  wr_req_q;
  wire                 rd_ack = rd_req_q && ss_ack_i && !wr_req_q;

  // A read started with a late choice takes the other row when pick_alt_i
  // is high in the next cycle, the first in which the store is addressed.
  wire [ ENTRY_AW-1:0] rd_row = (rd_late_q && pick_alt_i) ? rd_alt_q : rd_addr_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_req_q       <= 1'b0;
      rd_addr_q      <= {ENTRY_AW{1'b0}};
      rd_alt_q       <= {ENTRY_AW{1'b0}};
      rd_late_q      <= 1'b0;
      rd_second_q    <= 1'b0;
      rd_expect_q    <= 2'd0;
      rd_got_first_q <= 1'b0;
      rd_bad_q       <= 1'b0;
    end else begin
      rd_late_q <= 1'b0;
      if (read_start_i) begin
        rd_req_q       <= 1'b1;
        rd_addr_q      <= read_row_i;
        rd_alt_q       <= read_alt_row_i;
        rd_late_q      <= read_late_i;
        rd_second_q    <= 1'b0;
        rd_expect_q    <= pair_i ? 2'd2 : 2'd1;
        rd_got_first_q <= 1'b0;
        rd_bad_q       <= 1'b0;
      end else begin
        if (rd_late_q) begin
          rd_addr_q <= rd_row;
        end
        if (rd_ack) begin
          if (pair_i && !rd_second_q) begin
            rd_second_q <= 1'b1;
            rd_addr_q   <= rd_row + PAIR_STEP;
          end else begin
            rd_req_q <= 1'b0;
          end
        end
        if (ss_rvalid_i && rd_expect_q != 2'd0) begin
          rd_expect_q    <= rd_expect_q - 2'd1;
          rd_got_first_q <= 1'b1;
          rd_bad_q       <= rd_bad_q | ss_uncorrectable_i;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (ss_rvalid_i && rd_expect_q != 2'd0) begin
      if (!rd_got_first_q) begin
        rd_word0_q <= ss_rdata_i;
      end else begin
        rd_word1_q <= ss_rdata_i[0+:VALUE_W];
      end
    end
  end

  // The second word of a pair arrives in the cycle in which it is used, so it
  // is taken from the store's output directly.
  wire last_word_now = ss_rvalid_i && (rd_expect_q == 2'd1);

  assign read_idle_o     = !rd_req_q && (rd_expect_q == 2'd0);
  assign read_complete_o = !rd_req_q && ((rd_expect_q == 2'd0) || last_word_now);
  assign read_bad_o      = rd_bad_q || (last_word_now && ss_uncorrectable_i);
  wire [CONTENT_W-1:0] word0 = (last_word_now && !rd_got_first_q) ? ss_rdata_i : rd_word0_q;
  wire [  VALUE_W-1:0] word1 = last_word_now ? ss_rdata_i[0+:VALUE_W] : rd_word1_q;

  // Candidate fields, the high half from the odd row's word of a pair
  assign value_o    = {word1[0+:KEY_W] & {KEY_W{pair_i}}, word0[0+:KEY_W]};
  assign mask_o     = {word1[KEY_W+:KEY_W] & {KEY_W{pair_i}}, word0[KEY_W+:KEY_W]};
  assign priority_o = word0[2*KEY_W+:PRI_W];
  assign rule_id_o  = word0[2*KEY_W+PRI_W+:RID_W];
  assign version_o  = word0[2*KEY_W+PRI_W+RID_W];

  // ===========================================================================
  // Shadow writes
  // ===========================================================================
  // The engine has the first claim on the store, so both words are written
  // before the granted slot executes.
  reg [ENTRY_AW-1:0] wr_addr_q;
  reg wr_second_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_req_q    <= 1'b0;
      wr_addr_q   <= {ENTRY_AW{1'b0}};
      wr_second_q <= 1'b0;
    end else if (write_start_i) begin
      wr_req_q    <= 1'b1;
      wr_addr_q   <= write_row_i;
      wr_second_q <= 1'b0;
    end else if (wr_req_q && ss_ack_i) begin
      if (pair_i && !wr_second_q) begin
        wr_second_q <= 1'b1;
        wr_addr_q   <= wr_addr_q + PAIR_STEP;
      end else begin
        wr_req_q <= 1'b0;
      end
    end
  end

  wire [KEY_W-1:0] wr_value_half = wr_second_q ? write_value_i[KEY_W+:KEY_W] : write_value_i[0+:KEY_W];
  wire [KEY_W-1:0] wr_mask_half = wr_second_q ? write_mask_i[KEY_W+:KEY_W] : write_mask_i[0+:KEY_W];

  assign write_busy_o = wr_req_q;
  assign ss_req_o = rd_req_q | wr_req_q;
  assign ss_we_o = wr_req_q;
  assign ss_addr_o = wr_req_q ? wr_addr_q : rd_row;
  assign ss_wdata_o = {
    write_version_i, write_rule_id_i, write_priority_i, wr_mask_half, wr_value_half
  };

endmodule
