// =============================================================================
// dnb_as_store.v : action SRAM, SECDED, result selection
// =============================================================================

module dnb_as_store (
    clk,
    rst_n,
    pr_hit_s7,
    pr_entry_s7,
    pr_rule_id_s7,
    pr_version_s7,
    pr_error_s7,
    pr_side_s7,
    pr_hit_s7_d,
    pr_rule_id_s7_d,
    pr_version_s7_d,
    ms_slot_vec,
    hu_miss_action,
    hu_failsafe,
    hu_as_req,
    hu_as_we,
    hu_as_addr,
    hu_as_wdata,
    as_hu_ack,
    as_hu_rdata,
    as_hu_corrected,
    as_hu_uncorrectable,
    ue_as_req,
    ue_as_we,
    ue_as_addr,
    ue_as_wdata,
    as_ue_ack,
    as_ue_rdata,
    as_ue_corrected,
    as_ue_uncorrectable,
    as_init_done,
    res_valid,
    res_tag,
    res_profile,
    res_hit,
    res_rule_id,
    res_action,
    res_error,
    as_res_frame_len,
    as_evt_row_error,
    as_evt_code_error,
    as_evt_act_corrected,
    as_evt_act_uncorrectable,
    sc_scrub_en,
    as_err_valid,
    as_err_uncorrectable,
    as_err_addr,
    as_err_scrub
);

  `include "dnb_params.vh"
  `include "dnb_key_defs.vh"

  localparam SLOT_W = DNB_STAGES + 1;
  localparam CHECK_W = DNB_ACT_ECC_W - DNB_ACT_W;
  localparam PROFILES = 3;
  localparam HOST_SLOT = 7;
  localparam FRAME_LEN_W = DNB_SIDE_W - DNB_SIDE_LEN;
  localparam [31:0] LAST_WORD = DNB_ACT_WORDS - 1;

  // ===========================================================================
  // Ports
  // ===========================================================================
  input wire clk;
  input wire rst_n;
  input wire pr_hit_s7;
  // The winner's entry and version are not needed after the SRAM address
  // verilator lint_off UNUSEDSIGNAL
  input wire [DNB_ENTRY_AW-1:0] pr_entry_s7;
  // verilator lint_on UNUSEDSIGNAL
  input wire [DNB_RID_W-1:0] pr_rule_id_s7;
  // verilator lint_off UNUSEDSIGNAL
  input wire pr_version_s7;
  // verilator lint_on UNUSEDSIGNAL
  input wire pr_error_s7;
  input wire [DNB_SIDE_W-1:0] pr_side_s7;
  input wire pr_hit_s7_d;
  input wire [DNB_RID_W-1:0] pr_rule_id_s7_d;
  input wire pr_version_s7_d;
  input wire [SLOT_W-1:0] ms_slot_vec;
  input wire [PROFILES*DNB_ACT_W-1:0] hu_miss_action;
  input wire [PROFILES*DNB_VERDICT_W-1:0] hu_failsafe;
  input wire hu_as_req;
  input wire hu_as_we;
  input wire [DNB_ACT_AW-1:0] hu_as_addr;
  input wire [DNB_ACT_W-1:0] hu_as_wdata;
  output reg as_hu_ack;
  output reg [DNB_ACT_W-1:0] as_hu_rdata;
  output reg as_hu_corrected;
  output reg as_hu_uncorrectable;
  input wire ue_as_req;
  input wire ue_as_we;
  input wire [DNB_ACT_AW-1:0] ue_as_addr;
  input wire [DNB_ACT_W-1:0] ue_as_wdata;
  output reg as_ue_ack;
  output wire [DNB_ACT_W-1:0] as_ue_rdata;
  output wire as_ue_corrected;
  output wire as_ue_uncorrectable;
  output reg as_init_done;
  output reg res_valid;
  output reg [DNB_TAG_W-1:0] res_tag;
  output reg [DNB_PROF_W-1:0] res_profile;
  output reg res_hit;
  output reg [DNB_RID_W-1:0] res_rule_id;
  output reg [DNB_ACT_W-1:0] res_action;
  output reg res_error;
  output reg [FRAME_LEN_W-1:0] as_res_frame_len;
  output reg as_evt_row_error;
  output reg as_evt_code_error;
  output reg as_evt_act_corrected;
  output reg as_evt_act_uncorrectable;

  // Background scrub and error queue events
  input wire sc_scrub_en;
  output reg as_err_valid;
  output reg as_err_uncorrectable;
  output reg [DNB_ACT_AW-1:0] as_err_addr;
  output reg as_err_scrub;

  // ===========================================================================
  // Initialization sweep
  // ===========================================================================
  reg [DNB_ACT_AW-1:0] sweep_addr;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_addr   <= {DNB_ACT_AW{1'b0}};
      as_init_done <= 1'b0;
    end else if (!as_init_done) begin
      sweep_addr <= sweep_addr + 1'b1;
      if (sweep_addr == LAST_WORD[DNB_ACT_AW-1:0]) begin
        as_init_done <= 1'b1;
      end
    end
  end

  // ===========================================================================
  // SRAM port, sampled at the end of S7
  // ===========================================================================
  reg                      port_busy;
  wire                     host_issue;
  wire                     engine_issue;
  wire                     port_issue;
  wire                     port_we;
  wire [   DNB_ACT_AW-1:0] port_addr;
  wire [    DNB_ACT_W-1:0] port_wdata;
  wire [      CHECK_W-1:0] port_check;
  wire                     lookup_read;
  reg                      ram_en;
  reg                      ram_we;
  reg  [   DNB_ACT_AW-1:0] ram_addr;
  reg  [DNB_ACT_ECC_W-1:0] ram_wdata;
  wire [DNB_ACT_ECC_W-1:0] ram_rdata;

  // The host and then the engine own the port only in the bubble's S7 cycle.
  // A scrub access refused for a frame takes the next bubble from both.
  wire                     scrub_first;

  assign host_issue   = as_init_done & hu_as_req & ms_slot_vec[HOST_SLOT] & ~port_busy
                      & ~scrub_first;
  assign engine_issue = as_init_done & ue_as_req & ~hu_as_req & ms_slot_vec[HOST_SLOT] & ~port_busy
                      & ~scrub_first;
  assign port_issue   = host_issue | engine_issue;
  assign port_we      = host_issue ? hu_as_we : ue_as_we;
  assign port_addr    = host_issue ? hu_as_addr : ue_as_addr;
  assign port_wdata   = host_issue ? hu_as_wdata : ue_as_wdata;
  assign lookup_read = as_init_done & pr_hit_s7_d;

  // ===========================================================================
  // Background scrub, bubble cycles the ports leave free
  // ===========================================================================
  wire                     scrub_req;
  wire                     scrub_we;
  wire [   DNB_ACT_AW-1:0] scrub_addr;
  wire [    DNB_ACT_W-1:0] scrub_wdata;
  wire [      CHECK_W-1:0] scrub_check;
  wire                     scrub_issue;
  wire                     other_write;
  reg                      scrub_read_s7;
  reg                      scrub_read_s8;
  reg  [   DNB_ACT_AW-1:0] read_addr_s7;
  reg  [   DNB_ACT_AW-1:0] read_addr_s8;
  wire [    DNB_ACT_W-1:0] word_data_s9;
  wire                     word_single_s9;
  wire                     word_double_s9;

  // The bubble carries no lookup, so a scrub read in it leaves every result
  // alone even though it passes the lookup's S8 register and decoder.
  assign scrub_issue = as_init_done & scrub_req & ms_slot_vec[HOST_SLOT] & ~port_issue;
  assign other_write = ram_en & ram_we & as_init_done & ~scrub_issue;

  dnb_sc_sram_scrub #(
      .WORDS     (DNB_ACT_WORDS),
      .AW        (DNB_ACT_AW),
      .DATA_W    (DNB_ACT_W),
      .GAP       (1),
      .WAIT_LIMIT(DNB_FRAME)
  ) u_scrub (
      .clk             (clk),
      .rst_n           (rst_n),
      .sc_en           (sc_scrub_en & as_init_done),
      .sc_req          (scrub_req),
      .sc_first        (scrub_first),
      .sc_we           (scrub_we),
      .sc_addr         (scrub_addr),
      .sc_wdata        (scrub_wdata),
      .sc_gnt          (scrub_issue),
      .sc_rvalid       (scrub_read_s8),
      .sc_rdata        (word_data_s9),
      .sc_corrected    (word_single_s9),
      .sc_uncorrectable(word_double_s9),
      .sc_wr_seen      (other_write),
      .sc_wr_addr      (ram_addr)
  );

  dnb_secded_enc #(
      .DATA_W (DNB_ACT_W),
      .CHECK_W(CHECK_W)
  ) u_scrub_enc (
      .data_i (scrub_wdata),
      .check_o(scrub_check)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_read_s7 <= 1'b0;
      scrub_read_s8 <= 1'b0;
      read_addr_s7  <= {DNB_ACT_AW{1'b0}};
      read_addr_s8  <= {DNB_ACT_AW{1'b0}};
    end else begin
      scrub_read_s7 <= scrub_issue & ~scrub_we;
      scrub_read_s8 <= scrub_read_s7;
      if (ram_en && !ram_we) begin
        read_addr_s7 <= ram_addr;
      end
      read_addr_s8 <= read_addr_s7;
    end
  end

  dnb_secded_enc #(
      .DATA_W (DNB_ACT_W),
      .CHECK_W(CHECK_W)
  ) u_host_enc (
      .data_i (port_wdata),
      .check_o(port_check)
  );

  always @(*) begin
    if (!as_init_done) begin
      ram_en    = 1'b1;
      ram_we    = 1'b1;
      ram_addr  = sweep_addr;
      ram_wdata = {DNB_ACT_ECC_W{1'b0}};
    end else if (port_issue) begin
      ram_en    = 1'b1;
      ram_we    = port_we;
      ram_addr  = port_addr;
      ram_wdata = {port_check, port_wdata};
    end else if (scrub_issue) begin
      ram_en    = 1'b1;
      ram_we    = scrub_we;
      ram_addr  = scrub_addr;
      ram_wdata = {scrub_check, scrub_wdata};
    end else begin
      ram_en    = lookup_read;
      ram_we    = 1'b0;
      ram_addr  = {pr_version_s7_d, pr_rule_id_s7_d};
      ram_wdata = {DNB_ACT_ECC_W{1'b0}};
    end
  end

  dnb_ram_1p #(
      .WORDS(DNB_ACT_WORDS),
      .WIDTH(DNB_ACT_ECC_W),
      .AW   (DNB_ACT_AW)
  ) u_ram (
      .clk    (clk),
      .en_i   (ram_en),
      .we_i   (ram_we),
      .addr_i (ram_addr),
      .wdata_i(ram_wdata),
      .rdata_o(ram_rdata)
  );

  // ===========================================================================
  // Stage tracking of port accesses and lookup reads
  // ===========================================================================
  reg                     port_s7;
  reg                     port_read_s7;
  reg                     port_s8;
  reg                     port_read_s8;
  reg                     engine_s7;
  reg                     engine_s8;
  reg                     lookup_read_s7;
  reg                     lookup_read_s8;
  reg [DNB_ACT_ECC_W-1:0] as_word_s8;
  reg                     hit_s8;
  reg [    DNB_RID_W-1:0] rule_id_s8;
  reg                     row_error_s8;
  reg [   DNB_SIDE_W-1:0] side_s8;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_busy      <= 1'b0;
      port_s7        <= 1'b0;
      port_read_s7   <= 1'b0;
      engine_s7      <= 1'b0;
      lookup_read_s7 <= 1'b0;
    end else begin
      if (port_issue) begin
        port_busy <= 1'b1;
      end else if (as_hu_ack || as_ue_ack) begin
        port_busy <= 1'b0;
      end
      port_s7        <= port_issue;
      port_read_s7   <= port_issue & ~port_we;
      engine_s7      <= engine_issue;
      lookup_read_s7 <= lookup_read & ~port_issue;
    end
  end

  // S8: SRAM access, read data registered
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      as_word_s8     <= {DNB_ACT_ECC_W{1'b0}};
      port_s8        <= 1'b0;
      port_read_s8   <= 1'b0;
      engine_s8      <= 1'b0;
      lookup_read_s8 <= 1'b0;
      hit_s8         <= 1'b0;
      rule_id_s8     <= {DNB_RID_W{1'b0}};
      row_error_s8   <= 1'b0;
      side_s8        <= {DNB_SIDE_W{1'b0}};
    end else begin
      if (port_read_s7 || lookup_read_s7 || scrub_read_s7) begin
        as_word_s8 <= ram_rdata;
      end
      port_s8        <= port_s7;
      port_read_s8   <= port_read_s7;
      engine_s8      <= engine_s7;
      lookup_read_s8 <= lookup_read_s7;
      hit_s8         <= pr_hit_s7;
      rule_id_s8     <= pr_rule_id_s7;
      row_error_s8   <= pr_hit_s7 & pr_error_s7;
      side_s8        <= pr_side_s7;
    end
  end

  // ===========================================================================
  // S9: correction and result selection
  // ===========================================================================
  wire [DNB_PROF_W-1:0] profile_s9;
  wire [DNB_ACT_W-1:0] miss_action_s9;
  wire [DNB_ACT_W-1:0] failsafe_action_s9;
  wire lookup_s9;
  wire code_error_s9;
  wire flag_code_s9;
  wire flag_row_s9;
  wire flag_word_s9;
  reg res_hit_s9_d;
  reg [DNB_RID_W-1:0] res_rule_id_s9_d;
  reg [DNB_ACT_W-1:0] res_action_s9_d;
  reg res_error_s9_d;

  dnb_secded_dec #(
      .DATA_W (DNB_ACT_W),
      .CHECK_W(CHECK_W)
  ) u_dec (
      .data_i      (as_word_s8[DNB_ACT_W-1:0]),
      .check_i     (as_word_s8[DNB_ACT_W+:CHECK_W]),
      .data_o      (word_data_s9),
      .single_err_o(word_single_s9),
      .double_err_o(word_double_s9)
  );

  // Per-profile actions
  assign profile_s9 = side_s8[DNB_SIDE_PROF+:DNB_PROF_W];

  assign miss_action_s9 = (profile_s9 == DNB_PROF_IPV6) ? hu_miss_action[1*DNB_ACT_W+:DNB_ACT_W] :
      (profile_s9 == DNB_PROF_EGRESS) ? hu_miss_action[2*DNB_ACT_W+:DNB_ACT_W] :
      hu_miss_action[0+:DNB_ACT_W];

  assign failsafe_action_s9[DNB_ACT_W-1:DNB_VERDICT_W] = {(DNB_ACT_W - DNB_VERDICT_W) {1'b0}};
  assign failsafe_action_s9[DNB_VERDICT_W-1:0] = (profile_s9 == DNB_PROF_IPV6) ?
      hu_failsafe[1*DNB_VERDICT_W+:DNB_VERDICT_W] :
      (profile_s9 == DNB_PROF_EGRESS) ? hu_failsafe[2*DNB_VERDICT_W+:DNB_VERDICT_W] :
      hu_failsafe[0+:DNB_VERDICT_W];

  // Result table, first matching line wins
  assign lookup_s9 = side_s8[DNB_SIDE_LOOKUP];
  assign code_error_s9 = side_s8[DNB_SIDE_CODE_ERR];
  assign flag_code_s9 = lookup_s9 & code_error_s9;
  assign flag_row_s9 = lookup_s9 & ~code_error_s9 & row_error_s8;
  assign flag_word_s9 = lookup_s9 & ~code_error_s9 & ~row_error_s8 & hit_s8 & word_double_s9;

  always @(*) begin
    if (!lookup_s9) begin
      res_hit_s9_d     = 1'b0;
      res_rule_id_s9_d = {DNB_RID_W{1'b0}};
      res_action_s9_d  = miss_action_s9;
      res_error_s9_d   = 1'b0;
    end else if (flag_code_s9 || flag_row_s9 || flag_word_s9) begin
      res_hit_s9_d     = hit_s8;
      res_rule_id_s9_d = rule_id_s8;
      res_action_s9_d  = failsafe_action_s9;
      res_error_s9_d   = 1'b1;
    end else if (hit_s8) begin
      res_hit_s9_d     = 1'b1;
      res_rule_id_s9_d = rule_id_s8;
      res_action_s9_d  = word_data_s9;
      res_error_s9_d   = 1'b0;
    end else begin
      res_hit_s9_d     = 1'b0;
      res_rule_id_s9_d = {DNB_RID_W{1'b0}};
      res_action_s9_d  = miss_action_s9;
      res_error_s9_d   = 1'b0;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      res_valid                <= 1'b0;
      res_tag                  <= {DNB_TAG_W{1'b0}};
      res_profile              <= {DNB_PROF_W{1'b0}};
      res_hit                  <= 1'b0;
      res_rule_id              <= {DNB_RID_W{1'b0}};
      res_action               <= {DNB_ACT_W{1'b0}};
      res_error                <= 1'b0;
      as_res_frame_len         <= {FRAME_LEN_W{1'b0}};
      as_evt_row_error         <= 1'b0;
      as_evt_code_error        <= 1'b0;
      as_evt_act_corrected     <= 1'b0;
      as_evt_act_uncorrectable <= 1'b0;
    end else begin
      res_valid                <= side_s8[DNB_SIDE_VALID];
      res_tag                  <= side_s8[DNB_SIDE_TAG+:DNB_TAG_W];
      res_profile              <= profile_s9;
      res_hit                  <= res_hit_s9_d;
      res_rule_id              <= res_rule_id_s9_d;
      res_action               <= res_action_s9_d;
      res_error                <= res_error_s9_d;
      as_res_frame_len         <= side_s8[DNB_SIDE_LEN+:FRAME_LEN_W];
      as_evt_row_error         <= side_s8[DNB_SIDE_VALID] & flag_row_s9;
      as_evt_code_error        <= side_s8[DNB_SIDE_VALID] & flag_code_s9;
      as_evt_act_corrected     <= (lookup_read_s8 | port_read_s8) & word_single_s9;
      as_evt_act_uncorrectable <= (lookup_read_s8 | port_read_s8) & word_double_s9;
    end
  end

  // ===========================================================================
  // Direct access completion
  // ===========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      as_hu_ack           <= 1'b0;
      as_ue_ack           <= 1'b0;
      as_hu_rdata         <= {DNB_ACT_W{1'b0}};
      as_hu_corrected     <= 1'b0;
      as_hu_uncorrectable <= 1'b0;
    end else begin
      as_hu_ack <= port_s8 & ~engine_s8;
      as_ue_ack <= port_s8 & engine_s8;
      if (port_read_s8) begin
        as_hu_rdata         <= word_data_s9;
        as_hu_corrected     <= word_single_s9;
        as_hu_uncorrectable <= word_double_s9;
      end
    end
  end

  // Both requesters read the one completion register
  assign as_ue_rdata         = as_hu_rdata;
  assign as_ue_corrected     = as_hu_corrected;
  assign as_ue_uncorrectable = as_hu_uncorrectable;

  // ===========================================================================
  // Error queue events
  // ===========================================================================

  // Every detection of the decoder, lookup, direct or scrub, with its address
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      as_err_valid         <= 1'b0;
      as_err_uncorrectable <= 1'b0;
      as_err_addr          <= {DNB_ACT_AW{1'b0}};
      as_err_scrub         <= 1'b0;
    end else begin
      as_err_valid         <= (lookup_read_s8 | port_read_s8 | scrub_read_s8) &
                              (word_single_s9 | word_double_s9);
      as_err_uncorrectable <= word_double_s9;
      as_err_addr          <= read_addr_s8;
      as_err_scrub         <= scrub_read_s8;
    end
  end

endmodule
