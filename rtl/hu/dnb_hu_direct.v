// =============================================================================
// dnb_hu_direct.v : direct command sequencing over unit ports
// =============================================================================

module dnb_hu_direct (
    clk,
    rst_n,
    cmd_start,
    cmd_entry,
    cmd_action,
    cmd_code,
    cmd_flip,
    cmd_word_d,
    cmd_taken,
    cmd_busy,
    cmd_finished,
    cmd_flip_failed,
    staged_value,
    staged_mask,
    meta_priority,
    meta_rule_id,
    meta_version,
    meta_poison,
    meta_state,
    action_data,
    code_lo,
    code_hi,
    row_loaded,
    shadow_loaded,
    action_loaded,
    code_loaded,
    hu_ms_req,
    hu_ms_op,
    hu_ms_row,
    hu_ms_src_row,
    hu_ms_value,
    hu_ms_mask,
    hu_ms_priority,
    hu_ms_rule_id,
    hu_ms_version,
    hu_ms_poison,
    hu_ms_state,
    hu_ms_bank_en,
    hu_ms_pair,
    ms_hu_gnt,
    ms_hu_rsp_valid,
    hu_ss_req,
    hu_ss_we,
    hu_ss_addr,
    hu_ss_wdata,
    ss_hu_ack,
    ss_hu_rvalid,
    hu_as_req,
    hu_as_we,
    hu_as_addr,
    hu_as_wdata,
    as_hu_ack,
    hu_re_req,
    hu_re_we,
    hu_re_active,
    hu_re_field,
    hu_re_layer,
    hu_re_slot,
    hu_re_lo,
    hu_re_hi,
    hu_re_valid,
    re_hu_ack,
    hu_re_flip_req,
    re_hu_flip_done,
    re_hu_flip_ok
);

  `include "dnb_params.vh"
  `include "dnb_entry_defs.vh"
  `include "dnb_regs.vh"

  localparam [1:0] CMD_IDLE = 2'd0;
  localparam [1:0] CMD_BUSY = 2'd1;

  input wire clk;
  input wire rst_n;

  // Command from the register file
  input wire cmd_start;
  input wire cmd_entry;
  input wire cmd_action;
  input wire cmd_code;
  input wire cmd_flip;
  input wire [DNB_APB_DW-1:0] cmd_word_d;
  input wire cmd_taken;
  output wire cmd_busy;
  output wire cmd_finished;
  output reg cmd_flip_failed;

  // Staging contents
  input wire [DNB_KEY_W-1:0] staged_value;
  input wire [DNB_KEY_W-1:0] staged_mask;
  input wire [DNB_PRI_W-1:0] meta_priority;
  input wire [DNB_RID_W-1:0] meta_rule_id;
  input wire meta_version;
  input wire meta_poison;
  input wire [1:0] meta_state;
  input wire [DNB_ACT_W-1:0] action_data;
  input wire [DNB_PORT_W-1:0] code_lo;
  input wire [DNB_PORT_W-1:0] code_hi;

  // Read data strobes to the register file
  output wire row_loaded;
  output wire shadow_loaded;
  output wire action_loaded;
  output wire code_loaded;

  // Maintenance scheduler requester
  output reg hu_ms_req;
  output reg [DNB_OP_W-1:0] hu_ms_op;
  output wire [DNB_ENTRY_AW-1:0] hu_ms_row;
  output wire [DNB_ENTRY_AW-1:0] hu_ms_src_row;
  output wire [DNB_KEY6_W-1:0] hu_ms_value;
  output wire [DNB_KEY6_W-1:0] hu_ms_mask;
  output wire [DNB_PRI_W-1:0] hu_ms_priority;
  output wire [DNB_RID_W-1:0] hu_ms_rule_id;
  output wire hu_ms_version;
  output wire hu_ms_poison;
  output reg [DNB_STATE_W-1:0] hu_ms_state;
  output wire [DNB_BANKS-1:0] hu_ms_bank_en;
  output wire hu_ms_pair;
  input wire ms_hu_gnt;
  input wire ms_hu_rsp_valid;

  // Shadow store port
  output reg hu_ss_req;
  output reg hu_ss_we;
  output wire [DNB_ENTRY_AW-1:0] hu_ss_addr;
  output wire [DNB_CONTENT_W-1:0] hu_ss_wdata;
  input wire ss_hu_ack;
  input wire ss_hu_rvalid;

  // Action store port
  output reg hu_as_req;
  output wire hu_as_we;
  output wire [DNB_ACT_AW-1:0] hu_as_addr;
  output wire [DNB_ACT_W-1:0] hu_as_wdata;
  input wire as_hu_ack;

  // Range encoder port
  output reg hu_re_req;
  output wire hu_re_we;
  output wire hu_re_active;
  output wire hu_re_field;
  output wire hu_re_layer;
  output wire [DNB_SLOT_AW-1:0] hu_re_slot;
  output wire [DNB_PORT_W-1:0] hu_re_lo;
  output wire [DNB_PORT_W-1:0] hu_re_hi;
  output wire hu_re_valid;
  input wire re_hu_ack;
  output reg hu_re_flip_req;
  input wire re_hu_flip_done;
  input wire re_hu_flip_ok;

  // ===========================================================================
  // Sequencing
  // ===========================================================================

  reg [1:0] cmd_state;
  reg [DNB_APB_DW-1:0] cmd_word;
  reg cmd_row_read;
  reg cmd_shadow_read;
  reg ms_rsp_wait;
  reg ss_rsp_wait;

  wire [1:0] entry_op = cmd_word_d[DNB_ECMD_OP+:2];

  wire outstanding = hu_ms_req || ms_rsp_wait || hu_ss_req || ss_rsp_wait || hu_as_req
                   || hu_re_req || hu_re_flip_req;

  assign cmd_busy     = (cmd_state == CMD_BUSY);
  assign cmd_finished = cmd_busy && !outstanding;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_state       <= CMD_IDLE;
      cmd_word        <= {DNB_APB_DW{1'b0}};
      cmd_row_read    <= 1'b0;
      cmd_shadow_read <= 1'b0;
      cmd_flip_failed <= 1'b0;
      hu_ms_req       <= 1'b0;
      hu_ms_op        <= DNB_OP_NOP;
      hu_ms_state     <= DNB_ST_FREE;
      ms_rsp_wait     <= 1'b0;
      hu_ss_req       <= 1'b0;
      hu_ss_we        <= 1'b0;
      ss_rsp_wait     <= 1'b0;
      hu_as_req       <= 1'b0;
      hu_re_req       <= 1'b0;
      hu_re_flip_req  <= 1'b0;
    end else begin
      case (cmd_state)
        CMD_IDLE: begin
          if (cmd_start) begin
            cmd_state       <= CMD_BUSY;
            cmd_word        <= cmd_word_d;
            cmd_row_read    <= cmd_entry && (entry_op == DNB_ECMD_READ_ROW);
            cmd_shadow_read <= cmd_entry && (entry_op == DNB_ECMD_READ_SHADOW);
            cmd_flip_failed <= 1'b0;
            if (cmd_entry) begin
              hu_ms_req <= (entry_op != DNB_ECMD_READ_SHADOW);
              hu_ms_op  <= (entry_op == DNB_ECMD_WRITE) ? DNB_OP_WRITE : DNB_OP_READ;
              hu_ss_req <= (entry_op != DNB_ECMD_READ_ROW);
              hu_ss_we  <= (entry_op == DNB_ECMD_WRITE);
              case (meta_state)
                DNB_SW_PENDING: hu_ms_state <= DNB_ST_PENDING;
                DNB_SW_VALID: hu_ms_state <= DNB_ST_VALID;
                default: hu_ms_state <= DNB_ST_FREE;
              endcase
            end
            hu_as_req      <= cmd_action;
            hu_re_req      <= cmd_code;
            hu_re_flip_req <= cmd_flip;
          end
        end
        default: begin
          if (ms_hu_gnt) begin
            hu_ms_req   <= 1'b0;
            ms_rsp_wait <= 1'b1;
          end
          if (ms_hu_rsp_valid) begin
            ms_rsp_wait <= 1'b0;
          end
          if (ss_hu_ack) begin
            hu_ss_req   <= 1'b0;
            ss_rsp_wait <= !hu_ss_we;
          end
          if (ss_hu_rvalid) begin
            ss_rsp_wait <= 1'b0;
          end
          if (as_hu_ack) begin
            hu_as_req <= 1'b0;
          end
          if (re_hu_ack) begin
            hu_re_req <= 1'b0;
          end
          if (re_hu_flip_done) begin
            hu_re_flip_req  <= 1'b0;
            cmd_flip_failed <= !re_hu_flip_ok;
          end
          if (cmd_taken) begin
            cmd_state <= CMD_IDLE;
          end
        end
      endcase
    end
  end

  assign row_loaded     = ms_rsp_wait && ms_hu_rsp_valid && cmd_row_read;
  assign shadow_loaded  = ss_rsp_wait && ss_hu_rvalid && cmd_shadow_read;
  assign action_loaded  = hu_as_req && as_hu_ack && !hu_as_we;
  assign code_loaded    = hu_re_req && re_hu_ack && !hu_re_we;

  // ===========================================================================
  // Request bundles
  // ===========================================================================

  assign hu_ms_row      = cmd_word[DNB_ECMD_ROW+:DNB_ENTRY_AW];
  assign hu_ms_src_row  = {DNB_ENTRY_AW{1'b0}};
  assign hu_ms_value    = {{DNB_KEY_W{1'b0}}, staged_value};
  assign hu_ms_mask     = {{DNB_KEY_W{1'b0}}, staged_mask};
  assign hu_ms_priority = meta_priority;
  assign hu_ms_rule_id  = meta_rule_id;
  assign hu_ms_version  = meta_version;
  assign hu_ms_poison   = meta_poison;
  assign hu_ms_bank_en  = {DNB_BANKS{1'b0}};
  assign hu_ms_pair     = 1'b0;

  assign hu_ss_addr     = cmd_word[DNB_ECMD_ROW+:DNB_ENTRY_AW];
  assign hu_ss_wdata    = {meta_version, meta_rule_id, meta_priority, staged_mask, staged_value};

  assign hu_as_we       = cmd_word[DNB_ACMD_WRITE];
  assign hu_as_addr     = cmd_word[DNB_ACMD_ADDR+:DNB_ACT_AW];
  assign hu_as_wdata    = action_data;

  // Writes always go to the idle bank, so ACTIVE only applies to reads.
  assign hu_re_we       = cmd_word[DNB_CCMD_WRITE];
  assign hu_re_active   = cmd_word[DNB_CCMD_ACTIVE] && !cmd_word[DNB_CCMD_WRITE];
  assign hu_re_field    = cmd_word[DNB_CCMD_FIELD];
  assign hu_re_layer    = cmd_word[DNB_CCMD_LAYER];
  assign hu_re_slot     = cmd_word[DNB_CCMD_SLOT+:DNB_SLOT_AW];
  assign hu_re_lo       = code_lo;
  assign hu_re_hi       = code_hi;
  assign hu_re_valid    = cmd_word[DNB_CCMD_VALID];

  wire unused_word = ^{cmd_word[DNB_APB_DW-1:DNB_CCMD_ACTIVE+1], cmd_word[15:13], cmd_word[11]};

endmodule
