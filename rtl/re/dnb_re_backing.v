// =============================================================================
// dnb_re_backing.v : SECDED backing copy of both code table banks
// =============================================================================

module dnb_re_backing #(
    parameter GAP = 8
) (
    clk,
    rst_n,
    sc_scrub_en,
    re_bk_init_done,
    re_bk_wr_en,
    re_bk_wr_index,
    re_bk_wr_data,
    re_bk_rd_req,
    re_bk_rd_index,
    re_bk_rd_gnt,
    re_bk_rd_entry,
    re_bk_fix_req,
    re_bk_fix_index,
    re_bk_fix_entry,
    re_bk_fix_gnt,
    re_bk_host_req,
    re_bk_host_index,
    re_bk_host_gnt,
    re_bk_host_valid,
    re_bk_host_data,
    re_bk_host_double,
    re_err_valid,
    re_err_uncorrectable,
    re_err_addr,
    re_err_info
);

  `include "dnb_params.vh"

  // Index {bank, field, layer, slot} and entry {parity, valid, hi, lo}, as in
  // the flip-flop tables
  localparam INDEX_W = 1 + 2 + DNB_SLOT_AW;
  localparam WORDS = 1 << INDEX_W;
  localparam DATA_W = 2 * DNB_PORT_W + 1;
  localparam ENTRY_W = DATA_W + 1;
  localparam CHECK_W = 7;
  localparam WORD_W = DATA_W + CHECK_W;
  localparam GAP_W = (GAP > 1) ? $clog2(GAP) : 1;
  // The gap counts from a copy read, and IDLE and READ take one cycle each
  localparam [31:0] GAP_START = (GAP > 2) ? GAP - 2 : 0;
  localparam [INDEX_W-1:0] LAST_INDEX = WORDS - 1;

  // Event detail bits
  localparam INFO_PARITY = 0;
  localparam INFO_MISMATCH = 1;
  localparam INFO_COPY_SINGLE = 2;
  localparam INFO_COPY_DOUBLE = 3;
  localparam INFO_W = 4;

  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_READ = 3'd1;
  localparam [2:0] ST_FETCH = 3'd2;
  localparam [2:0] ST_CHECK = 3'd3;
  localparam [2:0] ST_FIX_TABLE = 3'd4;
  localparam [2:0] ST_FIX_COPY = 3'd5;

  // ===========================================================================
  // Ports
  // ===========================================================================
  input wire clk;
  input wire rst_n;
  input wire sc_scrub_en;
  output reg re_bk_init_done;

  // Every write of the flip-flop tables
  input wire re_bk_wr_en;
  input wire [INDEX_W-1:0] re_bk_wr_index;
  input wire [DATA_W-1:0] re_bk_wr_data;

  // Table read, granted when the host and the flip check leave it free
  output wire re_bk_rd_req;
  output wire [INDEX_W-1:0] re_bk_rd_index;
  input wire re_bk_rd_gnt;
  input wire [ENTRY_W-1:0] re_bk_rd_entry;

  // Table repair write, granted when no host write takes the cycle
  output wire re_bk_fix_req;
  output wire [INDEX_W-1:0] re_bk_fix_index;
  output wire [ENTRY_W-1:0] re_bk_fix_entry;
  input wire re_bk_fix_gnt;

  // Host read of the copy, data two cycles after the grant
  input wire re_bk_host_req;
  input wire [INDEX_W-1:0] re_bk_host_index;
  output wire re_bk_host_gnt;
  output reg re_bk_host_valid;
  output wire [DATA_W-1:0] re_bk_host_data;
  output wire re_bk_host_double;

  // Error queue events
  output reg re_err_valid;
  output reg re_err_uncorrectable;
  output reg [INDEX_W-1:0] re_err_addr;
  output reg [INFO_W-1:0] re_err_info;

  // ===========================================================================
  // Initialization sweep
  // ===========================================================================
  reg [INDEX_W-1:0] sweep_index;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_index     <= {INDEX_W{1'b0}};
      re_bk_init_done <= 1'b0;
    end else if (!re_bk_init_done) begin
      sweep_index <= sweep_index + 1'b1;
      if (sweep_index == LAST_INDEX) begin
        re_bk_init_done <= 1'b1;
      end
    end
  end

  // ===========================================================================
  // SRAM port
  // ===========================================================================
  reg [2:0] bk_state;
  reg [INDEX_W-1:0] bk_index;
  reg [DATA_W-1:0] bk_fix_data;
  wire copy_read;
  wire copy_fix;
  wire host_read;
  wire [CHECK_W-1:0] wr_check;
  wire [CHECK_W-1:0] fix_check;
  reg ram_en;
  reg ram_we;
  reg [INDEX_W-1:0] ram_addr;
  reg [WORD_W-1:0] ram_wdata;
  wire [WORD_W-1:0] ram_rdata;

  // Table writes always take the port, then host reads, and the compare
  // waits. A host read is held off while a compare read waits for the table
  // port, because it would overwrite the read data before the compare takes
  // it.
  assign re_bk_host_gnt = re_bk_init_done & ~re_bk_wr_en &
      ((bk_state != ST_FETCH) | re_bk_rd_gnt);
  assign host_read = re_bk_host_req & re_bk_host_gnt;
  assign copy_read = re_bk_init_done & ~re_bk_wr_en & ~host_read & (bk_state == ST_READ);
  assign copy_fix = re_bk_init_done & ~re_bk_wr_en & ~host_read & (bk_state == ST_FIX_COPY);

  dnb_secded_enc #(
      .DATA_W (DATA_W),
      .CHECK_W(CHECK_W)
  ) u_wr_enc (
      .data_i (re_bk_wr_data),
      .check_o(wr_check)
  );

  dnb_secded_enc #(
      .DATA_W (DATA_W),
      .CHECK_W(CHECK_W)
  ) u_fix_enc (
      .data_i (bk_fix_data),
      .check_o(fix_check)
  );

  // The all-zero word is a code word and matches the reset tables
  always @(*) begin
    if (!re_bk_init_done) begin
      ram_en    = 1'b1;
      ram_we    = 1'b1;
      ram_addr  = sweep_index;
      ram_wdata = {WORD_W{1'b0}};
    end else if (re_bk_wr_en) begin
      ram_en    = 1'b1;
      ram_we    = 1'b1;
      ram_addr  = re_bk_wr_index;
      ram_wdata = {wr_check, re_bk_wr_data};
    end else if (host_read) begin
      ram_en    = 1'b1;
      ram_we    = 1'b0;
      ram_addr  = re_bk_host_index;
      ram_wdata = {WORD_W{1'b0}};
    end else begin
      ram_en    = copy_read | copy_fix;
      ram_we    = copy_fix;
      ram_addr  = bk_index;
      ram_wdata = {fix_check, bk_fix_data};
    end
  end

  dnb_ram_1p #(
      .WORDS(WORDS),
      .WIDTH(WORD_W),
      .AW   (INDEX_W)
  ) u_ram (
      .clk    (clk),
      .en_i   (ram_en),
      .we_i   (ram_we),
      .addr_i (ram_addr),
      .wdata_i(ram_wdata),
      .rdata_o(ram_rdata)
  );

  // ===========================================================================
  // Compare
  // ===========================================================================
  reg [GAP_W-1:0] bk_gap;
  reg bk_stale;
  reg [ENTRY_W-1:0] bk_table_q;
  reg [WORD_W-1:0] bk_word_q;
  reg bk_fix_copy_q;
  wire [DATA_W-1:0] copy_data;
  wire copy_single;
  wire copy_double;

  dnb_secded_dec #(
      .DATA_W (DATA_W),
      .CHECK_W(CHECK_W)
  ) u_dec (
      .data_i      (bk_word_q[DATA_W-1:0]),
      .check_i     (bk_word_q[DATA_W+:CHECK_W]),
      .data_o      (copy_data),
      .single_err_o(copy_single),
      .double_err_o(copy_double)
  );

  wire gap_over = (bk_gap == {GAP_W{1'b0}});
  wire written = re_bk_wr_en & (re_bk_wr_index == bk_index);
  wire table_parity = ^bk_table_q;
  wire mismatch = ~copy_double & (bk_table_q[DATA_W-1:0] != copy_data);
  wire fix_table = ~copy_double & (table_parity | mismatch);
  wire fix_copy = copy_single | (copy_double & ~table_parity);
  wire detected = table_parity | mismatch | copy_single | copy_double;
  wire checking = (bk_state == ST_CHECK) & ~bk_stale & ~written;
  wire word_done = ((bk_state == ST_CHECK) & ~(checking & (fix_table | fix_copy))) |
                   ((bk_state == ST_FIX_TABLE) & (bk_stale | (re_bk_fix_gnt & ~bk_fix_copy_q))) |
                   ((bk_state == ST_FIX_COPY) & (bk_stale | copy_fix));

  assign re_bk_rd_req    = (bk_state == ST_FETCH);
  assign re_bk_rd_index  = bk_index;
  assign re_bk_fix_req   = (bk_state == ST_FIX_TABLE) & ~bk_stale;
  assign re_bk_fix_index = bk_index;
  assign re_bk_fix_entry = {^bk_fix_data, bk_fix_data};

  // A table write after the copy was read makes the compare stale. Both
  // copies then hold the new entry, so the repair of this index is dropped.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bk_state      <= ST_IDLE;
      bk_index      <= {INDEX_W{1'b0}};
      bk_gap        <= {GAP_W{1'b0}};
      bk_stale      <= 1'b0;
      bk_fix_copy_q <= 1'b0;
      bk_fix_data   <= {DATA_W{1'b0}};
    end else begin
      if (!gap_over) begin
        bk_gap <= bk_gap - 1'b1;
      end

      if (written && bk_state != ST_IDLE && bk_state != ST_READ) begin
        bk_stale <= 1'b1;
      end

      case (bk_state)
        ST_IDLE: begin
          if (sc_scrub_en && re_bk_init_done && gap_over) begin
            bk_state <= ST_READ;
          end
        end
        ST_READ: begin
          if (copy_read) begin
            bk_state <= ST_FETCH;
            bk_stale <= 1'b0;
            bk_gap   <= GAP_START[GAP_W-1:0];
          end
        end
        ST_FETCH: begin
          if (re_bk_rd_gnt) begin
            bk_state <= ST_CHECK;
          end
        end
        ST_CHECK: begin
          bk_fix_copy_q <= fix_copy;
          bk_fix_data   <= (copy_double | (~fix_table & ~copy_single)) ?
              bk_table_q[DATA_W-1:0] : copy_data;
          if (!checking) begin
            bk_state <= ST_IDLE;
          end else if (fix_table) begin
            bk_state <= ST_FIX_TABLE;
          end else if (fix_copy) begin
            bk_state <= ST_FIX_COPY;
          end else begin
            bk_state <= ST_IDLE;
          end
        end
        ST_FIX_TABLE: begin
          if (bk_stale) begin
            bk_state <= ST_IDLE;
          end else if (re_bk_fix_gnt) begin
            bk_state <= bk_fix_copy_q ? ST_FIX_COPY : ST_IDLE;
          end
        end
        default: begin
          if (bk_stale || copy_fix) begin
            bk_state <= ST_IDLE;
          end
        end
      endcase

      if (word_done) begin
        bk_index <= bk_index + 1'b1;
      end
    end
  end

  // Both copies of one index, taken in the same cycle
  always @(posedge clk) begin
    if (bk_state == ST_FETCH && re_bk_rd_gnt) begin
      bk_table_q <= re_bk_rd_entry;
      bk_word_q  <= ram_rdata;
    end
  end

  // ===========================================================================
  // Host read
  // ===========================================================================
  reg host_read_q;
  reg [WORD_W-1:0] host_word_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_read_q      <= 1'b0;
      re_bk_host_valid <= 1'b0;
    end else begin
      host_read_q      <= host_read;
      re_bk_host_valid <= host_read_q;
    end
  end

  always @(posedge clk) begin
    if (host_read_q) begin
      host_word_q <= ram_rdata;
    end
  end

  // verilator lint_off PINCONNECTEMPTY
  dnb_secded_dec #(
      .DATA_W (DATA_W),
      .CHECK_W(CHECK_W)
  ) u_host_dec (
      .data_i      (host_word_q[DATA_W-1:0]),
      .check_i     (host_word_q[DATA_W+:CHECK_W]),
      .data_o      (re_bk_host_data),
      .single_err_o(),
      .double_err_o(re_bk_host_double)
  );
  // verilator lint_on PINCONNECTEMPTY

  // ===========================================================================
  // Error queue events
  // ===========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      re_err_valid         <= 1'b0;
      re_err_uncorrectable <= 1'b0;
      re_err_addr          <= {INDEX_W{1'b0}};
      re_err_info          <= {INFO_W{1'b0}};
    end else begin
      re_err_valid                  <= checking & detected;
      re_err_uncorrectable          <= checking & copy_double & table_parity;
      re_err_addr                   <= bk_index;
      re_err_info[INFO_PARITY]      <= checking & table_parity;
      re_err_info[INFO_MISMATCH]    <= checking & mismatch;
      re_err_info[INFO_COPY_SINGLE] <= checking & copy_single;
      re_err_info[INFO_COPY_DOUBLE] <= checking & copy_double;
    end
  end

endmodule
