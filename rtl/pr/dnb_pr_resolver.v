// =============================================================================
// dnb_pr_resolver.v : four-stage first-hit priority resolver
// =============================================================================

module dnb_pr_resolver #(
    parameter BANKS = 8,
    parameter ROWS  = 128
) (
    clk,
    rst_n,
    ta_hit_s3,
    ta_pair_s3,
    ta_row_rule_id,
    ta_row_version,
    ta_row_error,
    kb_side_s3,
    pr_hit_s7,
    pr_entry_s7,
    pr_rule_id_s7,
    pr_version_s7,
    pr_error_s7,
    pr_side_s7,
    pr_hit_s7_d,
    pr_rule_id_s7_d,
    pr_version_s7_d
);

  `include "dnb_params.vh"
  `include "dnb_key_defs.vh"

  // ===========================================================================
  // Geometry
  // ===========================================================================
  localparam ENTRIES = BANKS * ROWS;
  localparam BANK_AW = (BANKS > 1) ? $clog2(BANKS) : 1;
  localparam ROW_AW = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam ENTRY_AW = BANK_AW + ROW_AW;
  localparam GROUP = (ROWS < 16) ? ROWS : 16;
  localparam GROUP_AW = (GROUP > 1) ? $clog2(GROUP) : 1;
  localparam GROUPS = ROWS / GROUP;
  localparam GROUPS_AW = (GROUPS > 1) ? $clog2(GROUPS) : 1;
  localparam HALF = BANKS / 2;
  localparam HALF_AW = (HALF > 1) ? $clog2(HALF) : 1;

  // Payload fields
  localparam PAY_W = DNB_RID_W + 2;
  localparam PAY_ERROR = 0;
  localparam PAY_VERSION = 1;
  localparam PAY_RULE_ID = 2;

  // ===========================================================================
  // Ports
  // ===========================================================================
  input wire clk;
  input wire rst_n;
  input wire [ENTRIES-1:0] ta_hit_s3;
  input wire ta_pair_s3;
  input wire [ENTRIES*DNB_RID_W-1:0] ta_row_rule_id;
  input wire [ENTRIES-1:0] ta_row_version;
  input wire [ENTRIES-1:0] ta_row_error;
  input wire [DNB_SIDE_W-1:0] kb_side_s3;
  output reg pr_hit_s7;
  output reg [ENTRY_AW-1:0] pr_entry_s7;
  output reg [DNB_RID_W-1:0] pr_rule_id_s7;
  output reg pr_version_s7;
  output reg pr_error_s7;
  output reg [DNB_SIDE_W-1:0] pr_side_s7;
  output wire pr_hit_s7_d;
  output wire [DNB_RID_W-1:0] pr_rule_id_s7_d;
  output wire pr_version_s7_d;

  // ===========================================================================
  // S4: first hit of each group, payload from the rows
  // ===========================================================================
  wire [ENTRIES*PAY_W-1:0] row_payload;
  wire [BANKS*GROUPS-1:0] group_hit_s4_d;
  wire [BANKS*GROUPS*GROUP_AW-1:0] group_index_s4_d;
  wire [BANKS*GROUPS*PAY_W-1:0] group_payload_s4_d;
  reg [BANKS*GROUPS-1:0] group_hit_s4;
  reg [BANKS*GROUPS*GROUP_AW-1:0] group_index_s4;
  reg [BANKS*GROUPS*PAY_W-1:0] group_payload_s4;
  reg [DNB_SIDE_W-1:0] side_s4;

  // Row payload, with the odd row's error folded into a pair hit
  genvar entry;
  generate
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin : g_row
      wire row_error;
      if (((entry / ROWS) % 2 == 0) && (entry + ROWS < ENTRIES)) begin : g_even
        assign row_error = ta_row_error[entry] | (ta_pair_s3 & ta_row_error[entry+ROWS]);
      end else begin : g_single
        assign row_error = ta_row_error[entry];
      end
      assign row_payload[entry*PAY_W+:PAY_W] = {
        ta_row_rule_id[entry*DNB_RID_W+:DNB_RID_W], ta_row_version[entry], row_error
      };
    end
  endgenerate

  genvar group;
  generate
    for (group = 0; group < BANKS * GROUPS; group = group + 1) begin : g_group
      dnb_prio_enc #(
          .N        (GROUP),
          .PAYLOAD_W(PAY_W),
          .IDX_W    (GROUP_AW)
      ) u_group_enc (
          .req_i    (ta_hit_s3[group*GROUP+:GROUP]),
          .payload_i(row_payload[group*GROUP*PAY_W+:GROUP*PAY_W]),
          .any_o    (group_hit_s4_d[group]),
          .index_o  (group_index_s4_d[group*GROUP_AW+:GROUP_AW]),
          .payload_o(group_payload_s4_d[group*PAY_W+:PAY_W])
      );
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_hit_s4     <= {(BANKS * GROUPS) {1'b0}};
      group_index_s4   <= {(BANKS * GROUPS * GROUP_AW) {1'b0}};
      group_payload_s4 <= {(BANKS * GROUPS * PAY_W) {1'b0}};
      side_s4          <= {DNB_SIDE_W{1'b0}};
    end else begin
      group_hit_s4     <= group_hit_s4_d;
      group_index_s4   <= group_index_s4_d;
      group_payload_s4 <= group_payload_s4_d;
      side_s4          <= kb_side_s3;
    end
  end

  // ===========================================================================
  // S5: first group of each bank
  // ===========================================================================
  localparam GROUP_CAND_W = GROUP_AW + PAY_W;
  localparam CAND_W = ROW_AW + PAY_W;

  wire [BANKS-1:0] bank_hit_s5_d;
  wire [BANKS*CAND_W-1:0] bank_cand_s5_d;
  reg [BANKS-1:0] bank_hit_s5;
  reg [BANKS*CAND_W-1:0] bank_cand_s5;
  reg [DNB_SIDE_W-1:0] side_s5;

  genvar bank;
  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
      if (GROUPS > 1) begin : g_groups
        wire [GROUPS*GROUP_CAND_W-1:0] group_cand;
        wire [GROUPS_AW-1:0] first_group;
        wire [GROUP_CAND_W-1:0] first_cand;

        for (group = 0; group < GROUPS; group = group + 1) begin : g_cand
          assign group_cand[group*GROUP_CAND_W+:GROUP_CAND_W] = {
            group_index_s4[(bank*GROUPS+group)*GROUP_AW+:GROUP_AW],
            group_payload_s4[(bank*GROUPS+group)*PAY_W+:PAY_W]
          };
        end

        dnb_prio_enc #(
            .N        (GROUPS),
            .PAYLOAD_W(GROUP_CAND_W),
            .IDX_W    (GROUPS_AW)
        ) u_bank_enc (
            .req_i    (group_hit_s4[bank*GROUPS+:GROUPS]),
            .payload_i(group_cand),
            .any_o    (bank_hit_s5_d[bank]),
            .index_o  (first_group),
            .payload_o(first_cand)
        );

        // Row = {group, index within group}
        assign bank_cand_s5_d[bank*CAND_W+:CAND_W] = {first_group, first_cand};
      end else begin : g_one_group
        assign bank_hit_s5_d[bank] = group_hit_s4[bank];
        assign bank_cand_s5_d[bank*CAND_W+:CAND_W] = {
          group_index_s4[bank*GROUP_AW+:GROUP_AW], group_payload_s4[bank*PAY_W+:PAY_W]
        };
      end
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_hit_s5  <= {BANKS{1'b0}};
      bank_cand_s5 <= {(BANKS * CAND_W) {1'b0}};
      side_s5      <= {DNB_SIDE_W{1'b0}};
    end else begin
      bank_hit_s5  <= bank_hit_s5_d;
      bank_cand_s5 <= bank_cand_s5_d;
      side_s5      <= side_s4;
    end
  end

  // ===========================================================================
  // S6: merge each half of the banks
  // ===========================================================================
  localparam WIN_W = ENTRY_AW + PAY_W;

  wire [1:0] half_hit_s6_d;
  wire [2*WIN_W-1:0] half_win_s6_d;
  reg [1:0] half_hit_s6;
  reg [2*WIN_W-1:0] half_win_s6;
  reg [DNB_SIDE_W-1:0] side_s6;

  genvar half;
  generate
    for (half = 0; half < 2; half = half + 1) begin : g_half
      localparam [31:0] BASE_INDEX = half * HALF;
      localparam [BANK_AW-1:0] BASE = BASE_INDEX[BANK_AW-1:0];

      if (HALF > 1) begin : g_banks
        wire [HALF_AW-1:0] first_bank;
        wire [ CAND_W-1:0] first_cand;
        wire [BANK_AW-1:0] bank_index;

        dnb_prio_enc #(
            .N        (HALF),
            .PAYLOAD_W(CAND_W),
            .IDX_W    (HALF_AW)
        ) u_half_enc (
            .req_i    (bank_hit_s5[half*HALF+:HALF]),
            .payload_i(bank_cand_s5[half*HALF*CAND_W+:HALF*CAND_W]),
            .any_o    (half_hit_s6_d[half]),
            .index_o  (first_bank),
            .payload_o(first_cand)
        );

        assign bank_index = BASE + {{(BANK_AW - HALF_AW) {1'b0}}, first_bank};
        assign half_win_s6_d[half*WIN_W+:WIN_W] = {bank_index, first_cand};
      end else begin : g_one_bank
        assign half_hit_s6_d[half] = bank_hit_s5[half];
        assign half_win_s6_d[half*WIN_W+:WIN_W] = {BASE, bank_cand_s5[half*CAND_W+:CAND_W]};
      end
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      half_hit_s6 <= 2'b00;
      half_win_s6 <= {(2 * WIN_W) {1'b0}};
      side_s6     <= {DNB_SIDE_W{1'b0}};
    end else begin
      half_hit_s6 <= half_hit_s6_d;
      half_win_s6 <= half_win_s6_d;
      side_s6     <= side_s5;
    end
  end

  // ===========================================================================
  // S7: final merge, lower banks first
  // ===========================================================================
  wire [WIN_W-1:0] win_s7_d;

  assign win_s7_d = half_hit_s6[0] ? half_win_s6[0+:WIN_W] :
      half_hit_s6[1] ? half_win_s6[WIN_W+:WIN_W] : {WIN_W{1'b0}};

  assign pr_hit_s7_d = |half_hit_s6;
  assign pr_rule_id_s7_d = win_s7_d[PAY_RULE_ID+:DNB_RID_W];
  assign pr_version_s7_d = win_s7_d[PAY_VERSION];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pr_hit_s7     <= 1'b0;
      pr_entry_s7   <= {ENTRY_AW{1'b0}};
      pr_rule_id_s7 <= {DNB_RID_W{1'b0}};
      pr_version_s7 <= 1'b0;
      pr_error_s7   <= 1'b0;
      pr_side_s7    <= {DNB_SIDE_W{1'b0}};
    end else begin
      pr_hit_s7     <= pr_hit_s7_d;
      pr_entry_s7   <= win_s7_d[PAY_W+:ENTRY_AW];
      pr_rule_id_s7 <= pr_rule_id_s7_d;
      pr_version_s7 <= pr_version_s7_d;
      pr_error_s7   <= win_s7_d[PAY_ERROR];
      pr_side_s7    <= side_s6;
    end
  end

endmodule
