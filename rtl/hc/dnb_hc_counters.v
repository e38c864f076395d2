// =============================================================================
// dnb_hc_counters.v : hit counter SRAM and read-modify-write pipeline
// =============================================================================

module dnb_hc_counters (
    clk,
    rst_n,
    res_valid,
    res_hit,
    res_error,
    res_rule_id,
    as_res_frame_len,
    ms_slot_vec,
    ms_init_done,
    hu_rb_cnt_valid,
    hu_rb_write,
    hu_rb_addr,
    hu_rb_wdata,
    hu_rb_strb,
    hc_hu_rb_ready,
    hc_hu_rb_rdata,
    hc_hu_rb_err,
    ue_hc_clear_req,
    ue_hc_clear_id,
    hc_ue_clear_ack,
    hc_init_done,
    hc_err_valid,
    hc_err_uncorrectable,
    hc_err_addr
);

  `include "dnb_params.vh"
  `include "dnb_cmd_defs.vh"
  `include "dnb_regs.vh"

  localparam WORDS = DNB_ENTRIES;
  localparam AW = DNB_RID_W;
  localparam LEN_W = 16;
  localparam SLOT_W = DNB_STAGES + 1;
  localparam REG_AW = DNB_APB_AW - 2;
  localparam [31:0] LAST_WORD = WORDS - 1;

  // Count halves, the carry between them taken one stage late
  localparam PKT_LOW_W = DNB_HC_PKT_W / 2;
  localparam PKT_HIGH_W = DNB_HC_PKT_W - PKT_LOW_W;
  localparam BYTE_LOW_W = DNB_HC_BYTE_W / 2;
  localparam BYTE_HIGH_W = DNB_HC_BYTE_W - BYTE_LOW_W;

  // Scrub pacing, one word every SCRUB_INTERVAL cycles
  localparam SCRUB_INTERVAL = 64;
  localparam SCRUB_TIMER_W = 6;
  localparam [31:0] LAST_TICK = SCRUB_INTERVAL - 1;

  // Access kinds
  localparam [1:0] OP_COUNT = 2'd0;
  localparam [1:0] OP_SCRUB = 2'd1;
  localparam [1:0] OP_HOST = 2'd2;
  localparam [1:0] OP_CLEAR = 2'd3;

  // Round-robin owners of the free cycles
  localparam [1:0] RR_HOST = 2'd0;
  localparam [1:0] RR_ENGINE = 2'd1;
  localparam [1:0] RR_SCRUB = 2'd2;

  // ===========================================================================
  // Ports
  // ===========================================================================
  input wire clk;
  input wire rst_n;

  // Results
  input wire res_valid;
  input wire res_hit;
  input wire res_error;
  input wire [DNB_RID_W-1:0] res_rule_id;
  input wire [LEN_W-1:0] as_res_frame_len;

  // Scheduler
  // Free cycles are found from the results themselves, so the bubble
  // position is not needed.
  // verilator lint_off UNUSEDSIGNAL
  input wire [SLOT_W-1:0] ms_slot_vec;
  // verilator lint_on UNUSEDSIGNAL
  input wire ms_init_done;

  // Register window
  input wire hu_rb_cnt_valid;
  input wire hu_rb_write;
  // Only the word offset and the CNT_CMD fields are decoded
  // verilator lint_off UNUSEDSIGNAL
  input wire [DNB_APB_AW-1:0] hu_rb_addr;
  input wire [DNB_APB_DW-1:0] hu_rb_wdata;
  // verilator lint_on UNUSEDSIGNAL
  input wire [3:0] hu_rb_strb;
  output wire hc_hu_rb_ready;
  output reg [DNB_APB_DW-1:0] hc_hu_rb_rdata;
  output wire hc_hu_rb_err;

  // Engine clear
  input wire ue_hc_clear_req;
  input wire [DNB_RID_W-1:0] ue_hc_clear_id;
  output reg hc_ue_clear_ack;

  // Initialization and error events
  output reg hc_init_done;
  output reg hc_err_valid;
  output reg hc_err_uncorrectable;
  output reg [DNB_RID_W-1:0] hc_err_addr;

  // ===========================================================================
  // Initialization sweep
  // ===========================================================================
  reg [AW-1:0] sweep_addr;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_addr   <= {AW{1'b0}};
      hc_init_done <= 1'b0;
    end else if (!hc_init_done) begin
      sweep_addr <= sweep_addr + 1'b1;
      if (sweep_addr == LAST_WORD[AW-1:0]) begin
        hc_init_done <= 1'b1;
      end
    end
  end

  // ===========================================================================
  // Register window decode
  // ===========================================================================
  wire [REG_AW-1:0] reg_addr;
  wire              reg_cmd;
  wire              reg_pkt_lo;
  wire              reg_pkt_hi;
  wire              reg_byte_lo;
  wire              reg_byte_hi;
  wire              reg_status;
  wire              reg_read_only;
  wire              reg_mapped;

  assign reg_addr      = hu_rb_addr[DNB_APB_AW-1:2];
  assign reg_cmd       = reg_addr == DNB_REG_CNT_CMD[DNB_APB_AW-1:2];
  assign reg_pkt_lo    = reg_addr == DNB_REG_CNT_PKT_LO[DNB_APB_AW-1:2];
  assign reg_pkt_hi    = reg_addr == DNB_REG_CNT_PKT_HI[DNB_APB_AW-1:2];
  assign reg_byte_lo   = reg_addr == DNB_REG_CNT_BYTE_LO[DNB_APB_AW-1:2];
  assign reg_byte_hi   = reg_addr == DNB_REG_CNT_BYTE_HI[DNB_APB_AW-1:2];
  assign reg_status    = reg_addr == DNB_REG_CNT_STATUS[DNB_APB_AW-1:2];
  assign reg_read_only = reg_pkt_lo | reg_pkt_hi | reg_byte_lo | reg_byte_hi | reg_status;
  assign reg_mapped    = reg_cmd | reg_read_only;

  // ===========================================================================
  // CNT_CMD command
  // ===========================================================================
  reg           cmd_open;
  reg           cmd_strobe_ok;
  reg  [AW-1:0] cmd_rule_id;
  reg           cmd_clear;
  reg           cmd_issued;
  reg           cmd_done;
  wire          cmd_start;
  wire          cmd_refuse;
  wire          cmd_answer;
  wire          reg_simple;
  wire          host_want;
  wire          grant_host;

  // The strobe check is registered, so a CNT_CMD write is answered from its
  // second access cycle on and its response never depends on the strobes.
  assign cmd_start  = hu_rb_cnt_valid & hu_rb_write & reg_cmd & ~cmd_open;
  assign cmd_refuse = cmd_open & ms_init_done & ~cmd_strobe_ok;
  assign cmd_answer = cmd_refuse | cmd_done;
  assign host_want  = cmd_open & cmd_strobe_ok & ms_init_done & ~cmd_issued;
  assign reg_simple = ~(hu_rb_write & reg_cmd);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_open      <= 1'b0;
      cmd_strobe_ok <= 1'b0;
      cmd_rule_id   <= {AW{1'b0}};
      cmd_clear     <= 1'b0;
      cmd_issued    <= 1'b0;
    end else begin
      if (cmd_start) begin
        cmd_open      <= 1'b1;
        cmd_strobe_ok <= hu_rb_strb == 4'hF;
        cmd_rule_id   <= hu_rb_wdata[DNB_CCNT_RULE_ID+:AW];
        cmd_clear     <= hu_rb_wdata[DNB_CCNT_CLEAR];
      end else if (hu_rb_cnt_valid && cmd_open && cmd_answer) begin
        cmd_open <= 1'b0;
      end
      if (grant_host) begin
        cmd_issued <= 1'b1;
      end else if (hu_rb_cnt_valid && cmd_open && cmd_answer) begin
        cmd_issued <= 1'b0;
      end
    end
  end

  // Window response
  assign hc_hu_rb_ready = hu_rb_cnt_valid & (reg_simple | (cmd_open & cmd_answer));
  assign hc_hu_rb_err = hu_rb_cnt_valid &
      ((reg_simple & (~reg_mapped | (hu_rb_write & reg_read_only))) |
       (~reg_simple & cmd_open & cmd_refuse));

  // ===========================================================================
  // Engine clear and scrub requests
  // ===========================================================================
  reg                      engine_busy;
  reg                      scrub_pending;
  reg  [SCRUB_TIMER_W-1:0] scrub_timer;
  reg  [           AW-1:0] scrub_addr;
  wire                     engine_want;
  wire                     grant_engine;
  wire                     grant_scrub;

  assign engine_want = hc_init_done & ue_hc_clear_req & ~engine_busy;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      engine_busy <= 1'b0;
    end else if (grant_engine) begin
      engine_busy <= 1'b1;
    end else if (hc_ue_clear_ack) begin
      engine_busy <= 1'b0;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_timer   <= {SCRUB_TIMER_W{1'b0}};
      scrub_pending <= 1'b0;
      scrub_addr    <= {AW{1'b0}};
    end else if (hc_init_done) begin
      scrub_timer <= scrub_timer + 1'b1;
      if (scrub_timer == LAST_TICK[SCRUB_TIMER_W-1:0]) begin
        scrub_pending <= 1'b1;
      end else if (grant_scrub) begin
        scrub_pending <= 1'b0;
      end
      if (grant_scrub) begin
        scrub_addr <= scrub_addr + 1'b1;
      end
    end
  end

  // ===========================================================================
  // P0: access select and SRAM read
  // ===========================================================================
  reg  [   1:0] rr_last;
  reg           grant_host_d;
  reg           grant_engine_d;
  reg           grant_scrub_d;
  reg  [   1:0] op_p0;
  reg  [AW-1:0] addr_p0;
  wire          count_p0;
  wire          free_p0;
  wire          access_p0;

  assign count_p0 = hc_init_done & res_valid & res_hit & ~res_error;
  assign free_p0  = hc_init_done & ~count_p0;

  // Free cycles go round the host, the engine and the scrub in turn
  always @(*) begin
    grant_host_d   = 1'b0;
    grant_engine_d = 1'b0;
    grant_scrub_d  = 1'b0;
    case (rr_last)
      RR_HOST: begin
        if (engine_want) begin
          grant_engine_d = 1'b1;
        end else if (scrub_pending) begin
          grant_scrub_d = 1'b1;
        end else begin
          grant_host_d = host_want;
        end
      end
      RR_ENGINE: begin
        if (scrub_pending) begin
          grant_scrub_d = 1'b1;
        end else if (host_want) begin
          grant_host_d = 1'b1;
        end else begin
          grant_engine_d = engine_want;
        end
      end
      default: begin
        if (host_want) begin
          grant_host_d = 1'b1;
        end else if (engine_want) begin
          grant_engine_d = 1'b1;
        end else begin
          grant_scrub_d = scrub_pending;
        end
      end
    endcase
  end

  assign grant_host   = free_p0 & grant_host_d;
  assign grant_engine = free_p0 & grant_engine_d;
  assign grant_scrub  = free_p0 & grant_scrub_d;
  assign access_p0    = count_p0 | grant_host | grant_engine | grant_scrub;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rr_last <= RR_SCRUB;
    end else if (grant_host) begin
      rr_last <= RR_HOST;
    end else if (grant_engine) begin
      rr_last <= RR_ENGINE;
    end else if (grant_scrub) begin
      rr_last <= RR_SCRUB;
    end
  end

  always @(*) begin
    if (count_p0) begin
      op_p0   = OP_COUNT;
      addr_p0 = res_rule_id;
    end else if (grant_host) begin
      op_p0   = OP_HOST;
      addr_p0 = cmd_rule_id;
    end else if (grant_engine) begin
      op_p0   = OP_CLEAR;
      addr_p0 = ue_hc_clear_id;
    end else begin
      op_p0   = OP_SCRUB;
      addr_p0 = scrub_addr;
    end
  end

  // ===========================================================================
  // Counter SRAM
  // ===========================================================================
  reg                       we_p3;
  reg  [            AW-1:0] addr_p3;
  wire [ DNB_HC_DATA_W-1:0] data_p3;
  wire [DNB_HC_CHECK_W-1:0] check_p3;
  wire                      ram_we;
  wire [            AW-1:0] ram_wr_addr;
  wire [ DNB_HC_WORD_W-1:0] ram_wr_data;
  wire [ DNB_HC_WORD_W-1:0] ram_rd_data;

  dnb_secded_enc #(
      .DATA_W (DNB_HC_DATA_W),
      .CHECK_W(DNB_HC_CHECK_W)
  ) u_enc (
      .data_i (data_p3),
      .check_o(check_p3)
  );

  // The all-zero word carries good check bits, so the sweep writes zeros
  assign ram_we      = ~hc_init_done | we_p3;
  assign ram_wr_addr = hc_init_done ? addr_p3 : sweep_addr;
  assign ram_wr_data = hc_init_done ? {check_p3, data_p3} : {DNB_HC_WORD_W{1'b0}};

  dnb_ram_2p #(
      .WORDS(WORDS),
      .WIDTH(DNB_HC_WORD_W),
      .AW   (AW)
  ) u_ram (
      .clk      (clk),
      .rd_en_i  (access_p0),
      .rd_addr_i(addr_p0),
      .rd_data_o(ram_rd_data),
      .wr_en_i  (ram_we),
      .wr_addr_i(ram_wr_addr),
      .wr_data_i(ram_wr_data)
  );

  // ===========================================================================
  // P1: SRAM access, forwarding compare
  // ===========================================================================
  reg                      valid_p1;
  reg  [              1:0] op_p1;
  reg  [           AW-1:0] addr_p1;
  reg  [        LEN_W-1:0] len_p1;
  reg                      clear_p1;
  reg                      valid_p2;
  reg  [              1:0] op_p2;
  reg  [           AW-1:0] addr_p2;
  reg  [        LEN_W-1:0] len_p2;
  reg                      clear_p2;
  wire [DNB_HC_DATA_W-1:0] ram_data_p1;
  wire                     ram_single_p1;
  wire                     ram_double_p1;
  reg  [DNB_HC_DATA_W-1:0] ram_data_p2;
  reg                      ram_single_p2;
  reg                      ram_double_p2;
  reg  [              2:0] match_p2;
  reg                      we_p4;
  reg  [           AW-1:0] addr_p4;
  reg  [DNB_HC_DATA_W-1:0] data_p4;
  reg  [DNB_HC_DATA_W-1:0] data_p5;
  wire [              2:0] match_p1_d;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_p1 <= 1'b0;
      op_p1    <= OP_COUNT;
      addr_p1  <= {AW{1'b0}};
      len_p1   <= {LEN_W{1'b0}};
      clear_p1 <= 1'b0;
    end else begin
      valid_p1 <= access_p0;
      op_p1    <= op_p0;
      addr_p1  <= addr_p0;
      len_p1   <= count_p0 ? as_res_frame_len : {LEN_W{1'b0}};
      clear_p1 <= grant_host & cmd_clear;
    end
  end

  // An access reads the SRAM before the three accesses ahead of it have
  // written, so it takes its value from the newest of them that has the same
  // address. The address compare is made here and the write enables of P2
  // are added in P2, where they are known.
  assign match_p1_d[0] = valid_p2 & (addr_p2 == addr_p1);
  assign match_p1_d[1] = we_p3 & (addr_p3 == addr_p1);
  assign match_p1_d[2] = we_p4 & (addr_p4 == addr_p1);

  // The check is made behind the SRAM output in P1, which leaves P2 to the
  // forward select and the adds.
  dnb_secded_dec #(
      .DATA_W (DNB_HC_DATA_W),
      .CHECK_W(DNB_HC_CHECK_W)
  ) u_dec (
      .data_i      (ram_rd_data[DNB_HC_DATA_W-1:0]),
      .check_i     (ram_rd_data[DNB_HC_DATA_W+:DNB_HC_CHECK_W]),
      .data_o      (ram_data_p1),
      .single_err_o(ram_single_p1),
      .double_err_o(ram_double_p1)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_p2 <= 1'b0;
      op_p2    <= OP_COUNT;
      addr_p2  <= {AW{1'b0}};
      len_p2   <= {LEN_W{1'b0}};
      clear_p2 <= 1'b0;
      match_p2 <= 3'b000;
      ram_data_p2   <= {DNB_HC_DATA_W{1'b0}};
      ram_single_p2 <= 1'b0;
      ram_double_p2 <= 1'b0;
    end else begin
      valid_p2 <= valid_p1;
      op_p2    <= op_p1;
      addr_p2  <= addr_p1;
      len_p2   <= len_p1;
      clear_p2 <= clear_p1;
      match_p2 <= valid_p1 ? match_p1_d : 3'b000;
      if (valid_p1) begin
        ram_data_p2   <= ram_data_p1;
        ram_single_p2 <= ram_single_p1;
        ram_double_p2 <= ram_double_p1;
      end
    end
  end

  // ===========================================================================
  // P2: correction, forwarding and update of the low halves
  // ===========================================================================
  wire                     fwd_p3;
  wire                     fwd_p4;
  wire                     fwd_p5;
  wire                     fwd_any_p2;
  reg  [DNB_HC_DATA_W-1:0] base_data_p2;
  wire                     single_p2;
  wire                     double_p2;
  wire [ DNB_HC_PKT_W-1:0] base_pkt_p2;
  wire [DNB_HC_BYTE_W-1:0] base_byte_p2;
  wire [    PKT_LOW_W-1:0] pkt_step_p2;
  wire [   BYTE_LOW_W-1:0] byte_step_p2;
  wire [      PKT_LOW_W:0] pkt_low_sum_p2;
  wire [     BYTE_LOW_W:0] byte_low_sum_p2;
  wire                     zero_p2;
  wire                     we_p3_d;

  assign fwd_p3     = match_p2[0] & we_p3;
  assign fwd_p4     = match_p2[1];
  assign fwd_p5     = match_p2[2];
  assign fwd_any_p2 = fwd_p3 | fwd_p4 | fwd_p5;

  always @(*) begin
    if (fwd_p3) begin
      base_data_p2 = data_p3;
    end else if (fwd_p4) begin
      base_data_p2 = data_p4;
    end else if (fwd_p5) begin
      base_data_p2 = data_p5;
    end else begin
      base_data_p2 = ram_data_p2;
    end
  end

  // A forwarded value never saw the SRAM word, so its check is not reported
  assign single_p2       = valid_p2 & ~fwd_any_p2 & ram_single_p2;
  assign double_p2       = valid_p2 & ~fwd_any_p2 & ram_double_p2;

  assign base_pkt_p2     = base_data_p2[0+:DNB_HC_PKT_W];
  assign base_byte_p2    = base_data_p2[DNB_HC_PKT_W+:DNB_HC_BYTE_W];

  // Only the low half of each count is added here. Its carry is registered
  // and added to the high half in P3, so that the loop through the forward
  // select holds a half-width adder.
  assign pkt_step_p2     = {{(PKT_LOW_W - 1) {1'b0}}, op_p2 == OP_COUNT};
  assign byte_step_p2    = {{(BYTE_LOW_W - LEN_W) {1'b0}}, len_p2};
  assign pkt_low_sum_p2  = {1'b0, base_pkt_p2[PKT_LOW_W-1:0]} + {1'b0, pkt_step_p2};
  assign byte_low_sum_p2 = {1'b0, base_byte_p2[BYTE_LOW_W-1:0]} + {1'b0, byte_step_p2};

  // An uncorrectable word is left as it is, so that it keeps reporting,
  // until a clear rewrites it.
  assign zero_p2         = (op_p2 == OP_CLEAR) | ((op_p2 == OP_HOST) & clear_p2);
  assign we_p3_d         = valid_p2 & (zero_p2 | ~double_p2);

  // ===========================================================================
  // P3: carry into the high halves and write
  // ===========================================================================
  reg  [  PKT_LOW_W-1:0] pkt_low_p3;
  reg  [ PKT_HIGH_W-1:0] pkt_high_p3;
  reg                    pkt_carry_p3;
  reg  [ BYTE_LOW_W-1:0] byte_low_p3;
  reg  [BYTE_HIGH_W-1:0] byte_high_p3;
  reg                    byte_carry_p3;
  wire [ PKT_HIGH_W-1:0] pkt_high_sum_p3;
  wire [BYTE_HIGH_W-1:0] byte_high_sum_p3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      we_p3         <= 1'b0;
      addr_p3       <= {AW{1'b0}};
      pkt_low_p3    <= {PKT_LOW_W{1'b0}};
      pkt_high_p3   <= {PKT_HIGH_W{1'b0}};
      pkt_carry_p3  <= 1'b0;
      byte_low_p3   <= {BYTE_LOW_W{1'b0}};
      byte_high_p3  <= {BYTE_HIGH_W{1'b0}};
      byte_carry_p3 <= 1'b0;
    end else begin
      we_p3   <= we_p3_d;
      addr_p3 <= addr_p2;
      if (zero_p2) begin
        pkt_low_p3    <= {PKT_LOW_W{1'b0}};
        pkt_high_p3   <= {PKT_HIGH_W{1'b0}};
        pkt_carry_p3  <= 1'b0;
        byte_low_p3   <= {BYTE_LOW_W{1'b0}};
        byte_high_p3  <= {BYTE_HIGH_W{1'b0}};
        byte_carry_p3 <= 1'b0;
      end else begin
        pkt_low_p3    <= pkt_low_sum_p2[PKT_LOW_W-1:0];
        pkt_high_p3   <= base_pkt_p2[PKT_LOW_W+:PKT_HIGH_W];
        pkt_carry_p3  <= pkt_low_sum_p2[PKT_LOW_W];
        byte_low_p3   <= byte_low_sum_p2[BYTE_LOW_W-1:0];
        byte_high_p3  <= base_byte_p2[BYTE_LOW_W+:BYTE_HIGH_W];
        byte_carry_p3 <= byte_low_sum_p2[BYTE_LOW_W];
      end
    end
  end

  assign pkt_high_sum_p3  = pkt_high_p3 + {{(PKT_HIGH_W - 1) {1'b0}}, pkt_carry_p3};
  assign byte_high_sum_p3 = byte_high_p3 + {{(BYTE_HIGH_W - 1) {1'b0}}, byte_carry_p3};
  assign data_p3          = {byte_high_sum_p3, byte_low_p3, pkt_high_sum_p3, pkt_low_p3};

  // ===========================================================================
  // P4 and P5: write history for forwarding
  // ===========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      we_p4   <= 1'b0;
      addr_p4 <= {AW{1'b0}};
      data_p4 <= {DNB_HC_DATA_W{1'b0}};
      data_p5 <= {DNB_HC_DATA_W{1'b0}};
    end else begin
      we_p4   <= we_p3;
      addr_p4 <= addr_p3;
      data_p4 <= data_p3;
      data_p5 <= data_p4;
    end
  end

  // ===========================================================================
  // Completions and error events
  // ===========================================================================
  reg [ DNB_HC_PKT_W-1:0] cnt_pkt;
  reg [DNB_HC_BYTE_W-1:0] cnt_byte;
  reg                     cnt_corrected;
  reg                     cnt_uncorrectable;
  reg                     op_clear_p3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cnt_pkt           <= {DNB_HC_PKT_W{1'b0}};
      cnt_byte          <= {DNB_HC_BYTE_W{1'b0}};
      cnt_corrected     <= 1'b0;
      cnt_uncorrectable <= 1'b0;
      cmd_done          <= 1'b0;
    end else begin
      if (valid_p2 && op_p2 == OP_HOST) begin
        cnt_pkt           <= base_pkt_p2;
        cnt_byte          <= base_byte_p2;
        cnt_corrected     <= single_p2;
        cnt_uncorrectable <= double_p2;
        cmd_done          <= 1'b1;
      end else if (hu_rb_cnt_valid && cmd_open && cmd_answer) begin
        cmd_done <= 1'b0;
      end
    end
  end

  // The clear is acknowledged on the edge that writes its zero word
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_clear_p3     <= 1'b0;
      hc_ue_clear_ack <= 1'b0;
    end else begin
      op_clear_p3     <= valid_p2 & (op_p2 == OP_CLEAR);
      hc_ue_clear_ack <= op_clear_p3;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hc_err_valid         <= 1'b0;
      hc_err_uncorrectable <= 1'b0;
      hc_err_addr          <= {AW{1'b0}};
    end else begin
      hc_err_valid         <= single_p2 | double_p2;
      hc_err_uncorrectable <= double_p2;
      hc_err_addr          <= addr_p2;
    end
  end

  // ===========================================================================
  // Read data
  // ===========================================================================
  always @(*) begin
    hc_hu_rb_rdata = {DNB_APB_DW{1'b0}};
    if (hu_rb_cnt_valid && !hu_rb_write) begin
      if (reg_pkt_lo) begin
        hc_hu_rb_rdata = cnt_pkt[31:0];
      end else if (reg_pkt_hi) begin
        hc_hu_rb_rdata[DNB_HC_PKT_W-33:0] = cnt_pkt[DNB_HC_PKT_W-1:32];
      end else if (reg_byte_lo) begin
        hc_hu_rb_rdata = cnt_byte[31:0];
      end else if (reg_byte_hi) begin
        hc_hu_rb_rdata[DNB_HC_BYTE_W-33:0] = cnt_byte[DNB_HC_BYTE_W-1:32];
      end else if (reg_status) begin
        hc_hu_rb_rdata[DNB_CNTSTAT_CORRECTED]     = cnt_corrected;
        hc_hu_rb_rdata[DNB_CNTSTAT_UNCORRECTABLE] = cnt_uncorrectable;
      end
    end
  end

endmodule
