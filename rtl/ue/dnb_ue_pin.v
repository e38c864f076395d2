// =============================================================================
// dnb_ue_pin.v : in-place phase pin and unpin of a rule's rows
// =============================================================================

module dnb_ue_pin #(
    parameter BANKS = 8,
    parameter ROWS  = 128,
    parameter KEY_W = 160
) (
    clk,
    rst_n,
    pn_start,
    pn_set,
    pn_phase,
    pn_rule_id,
    pn_version,
    pn_done,
    pn_status,
    pn_idle,
    pn_repair_wait,
    pn_base_take,
    pn_base_value,
    pn_base_mask,
    pn_base_priority,
    hu_bank_bind,
    ta_err_any,
    ta_row_free,
    ta_row_rule_id,
    ta_row_version,
    ta_row_state,
    ta_row_error,
    sc_ue_hard_fault,
    pn_ms_req,
    pn_ms_row,
    pn_ms_value,
    pn_ms_mask,
    pn_ms_priority,
    pn_ms_rule_id,
    pn_ms_version,
    pn_ms_poison,
    pn_ms_state,
    pn_ms_pair,
    ms_ue_gnt,
    pn_ss_req,
    pn_ss_we,
    pn_ss_addr,
    pn_ss_wdata,
    ss_ue_ack,
    ss_ue_rvalid,
    ss_ue_rdata,
    ss_ue_uncorrectable
);

  `include "dnb_params.vh"
  `include "dnb_entry_defs.vh"
  `include "dnb_key_defs.vh"

  localparam ENTRIES = BANKS * ROWS;
  localparam ENTRY_AW = $clog2(ENTRIES);
  localparam VALUE_W = 2 * KEY_W;

  // Shadow word, the DNB_CT_* layout for any key width
  localparam CT_VALUE = 0;
  localparam CT_MASK = KEY_W;
  localparam CT_PRIORITY = 2 * KEY_W;
  localparam CT_RULE_ID = CT_PRIORITY + DNB_PRI_W;
  localparam CT_VERSION = CT_RULE_ID + DNB_RID_W;
  localparam CONTENT_W = CT_VERSION + 1;

  localparam [31:0] ROWS_WORD = ROWS;
  localparam [ENTRY_AW-1:0] PAIR_STEP = ROWS_WORD[ENTRY_AW-1:0];

  // Completion
  localparam [1:0] PN_OK = 2'd0;
  localparam [1:0] PN_BAD_SHADOW = 2'd1;
  localparam [1:0] PN_HARD_FAULT = 2'd2;

  // Walk states
  localparam [3:0] ST_IDLE = 4'd0;
  localparam [3:0] ST_LOAD = 4'd1;
  localparam [3:0] ST_FIND = 4'd2;
  localparam [3:0] ST_PICK = 4'd3;
  localparam [3:0] ST_READ = 4'd4;
  localparam [3:0] ST_CHECK = 4'd5;
  localparam [3:0] ST_WRITE = 4'd6;
  localparam [3:0] ST_CLEAN = 4'd7;
  localparam [3:0] ST_REQ = 4'd8;

  // ===========================================================================
  // Ports
  // ===========================================================================
  input wire clk;
  input wire rst_n;

  // Engine control
  input wire pn_start;
  input wire pn_set;
  input wire pn_phase;
  input wire [DNB_RID_W-1:0] pn_rule_id;
  input wire pn_version;
  output reg pn_done;
  output reg [1:0] pn_status;
  output wire pn_idle;
  output wire pn_repair_wait;
  output wire pn_base_take;
  output wire [VALUE_W-1:0] pn_base_value;
  output wire [VALUE_W-1:0] pn_base_mask;
  output wire [DNB_PRI_W-1:0] pn_base_priority;

  // Array and error manager
  input wire [2*BANKS-1:0] hu_bank_bind;
  input wire ta_err_any;
  input wire [ENTRIES-1:0] ta_row_free;
  input wire [ENTRIES*DNB_RID_W-1:0] ta_row_rule_id;
  input wire [ENTRIES-1:0] ta_row_version;
  input wire [ENTRIES*DNB_STATE_W-1:0] ta_row_state;
  input wire [ENTRIES-1:0] ta_row_error;
  input wire sc_ue_hard_fault;

  // Scheduler, row writes only
  output reg pn_ms_req;
  output wire [ENTRY_AW-1:0] pn_ms_row;
  output wire [VALUE_W-1:0] pn_ms_value;
  output wire [VALUE_W-1:0] pn_ms_mask;
  output wire [DNB_PRI_W-1:0] pn_ms_priority;
  output wire [DNB_RID_W-1:0] pn_ms_rule_id;
  output wire pn_ms_version;
  output reg pn_ms_poison;
  output reg [DNB_STATE_W-1:0] pn_ms_state;
  output wire pn_ms_pair;
  input wire ms_ue_gnt;

  // Shadow store
  output wire pn_ss_req;
  output wire pn_ss_we;
  output wire [ENTRY_AW-1:0] pn_ss_addr;
  output wire [CONTENT_W-1:0] pn_ss_wdata;
  input wire ss_ue_ack;
  input wire ss_ue_rvalid;
  input wire [CONTENT_W-1:0] ss_ue_rdata;
  input wire ss_ue_uncorrectable;

  // ===========================================================================
  // Registers
  // ===========================================================================
  reg [3:0] state;
  reg set_q;
  reg phase_q;
  reg [DNB_RID_W-1:0] rule_id_q;
  reg version_q;
  reg bad_seen_q;
  reg base_seen_q;

  reg [ENTRIES-1:0] todo_q;
  reg [ENTRY_AW-1:0] row_q;
  reg pair_q;

  reg rd_req_q;
  reg rd_second_q;
  reg [1:0] rd_count_q;
  reg rd_bad_q;
  reg [CONTENT_W-1:0] word0_q;
  reg [CONTENT_W-1:0] word1_q;
  reg wr_req_q;

  // ===========================================================================
  // Rows of the rule and version
  // ===========================================================================
  // A row of an IPv6 bank pair is walked at its even row and rewritten as a
  // pair. Rows of the odd bank of a pair are left to their even row.
  wire [ENTRIES-1:0] match;
  wire [ENTRIES-1:0] row_pair;

  genvar r;
  generate
    for (r = 0; r < ENTRIES; r = r + 1) begin : g_row
      localparam BANK = r / ROWS;
      localparam PARTNER = BANK ^ 1;
      wire even_pair;
      wire odd_pair;

      if (PARTNER < BANKS && BANK % 2 == 0) begin : g_even
        assign even_pair = (hu_bank_bind[2*BANK+:2] == DNB_BIND_IPV6)
                         && (hu_bank_bind[2*PARTNER+:2] == DNB_BIND_IPV6);
        assign odd_pair = 1'b0;
      end else if (PARTNER < BANKS) begin : g_odd
        assign even_pair = 1'b0;
        assign odd_pair = (hu_bank_bind[2*BANK+:2] == DNB_BIND_IPV6)
                        && (hu_bank_bind[2*PARTNER+:2] == DNB_BIND_IPV6);
      end else begin : g_alone
        assign even_pair = 1'b0;
        assign odd_pair = 1'b0;
      end

      assign row_pair[r] = even_pair;
      assign match[r] = (ta_row_rule_id[r*DNB_RID_W+:DNB_RID_W] == rule_id_q)
                      && (ta_row_version[r] == version_q) && !ta_row_free[r] && !odd_pair;
    end
  endgenerate

  wire found;
  wire [ENTRY_AW-1:0] found_row;
  wire found_unused;

  dnb_ue_find #(
      .N   (ENTRIES),
      .LAST(0)
  ) u_find (
      .clk    (clk),
      .rst_n  (rst_n),
      .vec_i  (todo_q),
      .flag_i ({ENTRIES{1'b0}}),
      .found_o(found),
      .index_o(found_row),
      .flag_o (found_unused)
  );

  // ===========================================================================
  // Shadow words of the row
  // ===========================================================================
  wire [DNB_RID_W-1:0] word0_rule_id = word0_q[CT_RULE_ID+:DNB_RID_W];
  wire [DNB_RID_W-1:0] word1_rule_id = word1_q[CT_RULE_ID+:DNB_RID_W];
  wire tag_differs = (word0_rule_id != rule_id_q) || (word0_q[CT_VERSION] != version_q)
                   || (pair_q && ((word1_rule_id != rule_id_q) || (word1_q[CT_VERSION] != version_q)));
  wire word_bad = rd_bad_q || tag_differs;
  wire [1:0] rd_words = pair_q ? 2'd2 : 2'd1;

  // Phase bit of the low word: pinned to the phase, or don't-care
  wire [KEY_W-1:0] new_value = {word0_q[CT_VALUE+1+:KEY_W-1], set_q & phase_q};
  wire [KEY_W-1:0] new_mask = {word0_q[CT_MASK+1+:KEY_W-1], ~set_q};

  assign pn_base_take     = (state == ST_CHECK) && !word_bad && !base_seen_q;
  assign pn_base_value    = {word1_q[CT_VALUE+:KEY_W] & {KEY_W{pair_q}}, word0_q[CT_VALUE+:KEY_W]};
  assign pn_base_mask     = {word1_q[CT_MASK+:KEY_W] & {KEY_W{pair_q}}, word0_q[CT_MASK+:KEY_W]};
  assign pn_base_priority = word0_q[CT_PRIORITY+:DNB_PRI_W];

  // The pair's high word does not change
  assign pn_ss_req   = rd_req_q || wr_req_q;
  assign pn_ss_we    = wr_req_q;
  assign pn_ss_addr  = (rd_req_q && rd_second_q) ? row_q + PAIR_STEP : row_q;
  assign pn_ss_wdata = {word0_q[CONTENT_W-1:CT_PRIORITY], new_mask, new_value};

  // ===========================================================================
  // Row write
  // ===========================================================================
  assign pn_ms_row      = row_q;
  assign pn_ms_value    = {word1_q[CT_VALUE+:KEY_W] & {KEY_W{pair_q}}, new_value};
  assign pn_ms_mask     = {word1_q[CT_MASK+:KEY_W] & {KEY_W{pair_q}}, new_mask};
  assign pn_ms_priority = word0_q[CT_PRIORITY+:DNB_PRI_W];
  assign pn_ms_rule_id  = word0_rule_id;
  assign pn_ms_version  = word0_q[CT_VERSION];
  assign pn_ms_pair     = pair_q;

  // State and poison of the row once no row has a fault, so that the row
  // error flag can only be poison
  wire [DNB_STATE_W-1:0] row_state = ta_row_state[row_q*DNB_STATE_W+:DNB_STATE_W];
  wire [ENTRY_AW-1:0] high_row = row_q + PAIR_STEP;
  wire row_poison = ta_row_error[row_q] || (pair_q && ta_row_error[high_row]);

  assign pn_idle = (state == ST_IDLE);
  assign pn_repair_wait = (state == ST_CLEAN) && ta_err_any;

  // ===========================================================================
  // Walk
  // ===========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state        <= ST_IDLE;
      set_q        <= 1'b0;
      phase_q      <= 1'b0;
      rule_id_q    <= {DNB_RID_W{1'b0}};
      version_q    <= 1'b0;
      bad_seen_q   <= 1'b0;
      base_seen_q  <= 1'b0;
      todo_q       <= {ENTRIES{1'b0}};
      row_q        <= {ENTRY_AW{1'b0}};
      pair_q       <= 1'b0;
      rd_req_q     <= 1'b0;
      rd_second_q  <= 1'b0;
      rd_count_q   <= 2'd0;
      rd_bad_q     <= 1'b0;
      wr_req_q     <= 1'b0;
      pn_ms_req    <= 1'b0;
      pn_ms_poison <= 1'b0;
      pn_ms_state  <= DNB_ST_FREE;
      pn_done      <= 1'b0;
      pn_status    <= PN_OK;
    end else begin
      pn_done <= 1'b0;

      case (state)
        ST_IDLE: begin
          if (pn_start) begin
            state       <= ST_LOAD;
            set_q       <= pn_set;
            phase_q     <= pn_phase;
            rule_id_q   <= pn_rule_id;
            version_q   <= pn_version;
            bad_seen_q  <= 1'b0;
            base_seen_q <= 1'b0;
          end
        end

        // Rows are taken once, at the start
        ST_LOAD: begin
          todo_q <= match;
          state  <= ST_FIND;
        end

        ST_FIND: begin
          state <= ST_PICK;
        end

        ST_PICK: begin
          if (found) begin
            state       <= ST_READ;
            row_q       <= found_row;
            pair_q      <= row_pair[found_row];
            todo_q      <= todo_q & ~({{(ENTRIES - 1) {1'b0}}, 1'b1} << found_row);
            rd_req_q    <= 1'b1;
            rd_second_q <= 1'b0;
            rd_count_q  <= 2'd0;
            rd_bad_q    <= 1'b0;
          end else begin
            state     <= ST_IDLE;
            pn_done   <= 1'b1;
            pn_status <= bad_seen_q ? PN_BAD_SHADOW : PN_OK;
          end
        end

        ST_READ: begin
          if (rd_req_q && ss_ue_ack) begin
            if (pair_q && !rd_second_q) begin
              rd_second_q <= 1'b1;
            end else begin
              rd_req_q <= 1'b0;
            end
          end
          if (ss_ue_rvalid) begin
            rd_count_q <= rd_count_q + 2'd1;
            rd_bad_q   <= rd_bad_q || ss_ue_uncorrectable;
          end
          if (!rd_req_q && rd_count_q == rd_words) begin
            state <= ST_CHECK;
          end
        end

        // A PLACE stops at the first unusable word, an UNPIN skips the row
        ST_CHECK: begin
          if (word_bad) begin
            bad_seen_q <= 1'b1;
            if (set_q) begin
              state     <= ST_IDLE;
              pn_done   <= 1'b1;
              pn_status <= PN_BAD_SHADOW;
            end else begin
              state <= ST_FIND;
            end
          end else begin
            state       <= ST_WRITE;
            wr_req_q    <= 1'b1;
            base_seen_q <= 1'b1;
          end
        end

        ST_WRITE: begin
          if (ss_ue_ack) begin
            wr_req_q <= 1'b0;
            state    <= ST_CLEAN;
          end
        end

        ST_CLEAN: begin
          if (ta_err_any) begin
            if (sc_ue_hard_fault) begin
              state     <= ST_IDLE;
              pn_done   <= 1'b1;
              pn_status <= PN_HARD_FAULT;
            end
          end else begin
            state        <= ST_REQ;
            pn_ms_req    <= 1'b1;
            pn_ms_state  <= row_state;
            pn_ms_poison <= row_poison;
          end
        end

        ST_REQ: begin
          if (ms_ue_gnt) begin
            pn_ms_req <= 1'b0;
            state     <= ST_FIND;
          end
        end

        default: begin
          state <= ST_IDLE;
        end
      endcase
    end
  end

  // Words of the row, in the order read
  always @(posedge clk) begin
    if (state == ST_READ && ss_ue_rvalid) begin
      if (rd_count_q == 2'd0) begin
        word0_q <= ss_ue_rdata;
      end else begin
        word1_q <= ss_ue_rdata;
      end
    end
  end

endmodule
