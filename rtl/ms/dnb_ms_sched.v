// =============================================================================
// dnb_ms_sched.v : frame counter, slot arbitration, array sweep
// =============================================================================

module dnb_ms_sched #(
    parameter BANKS = 8,
    parameter ROWS  = 128,
    parameter KEY_W = 160
) (
    clk,
    rst_n,
    ue_ms_req,
    ue_ms_op,
    ue_ms_row,
    ue_ms_src_row,
    ue_ms_value,
    ue_ms_mask,
    ue_ms_priority,
    ue_ms_rule_id,
    ue_ms_version,
    ue_ms_poison,
    ue_ms_state,
    ue_ms_bank_en,
    ue_ms_pair,
    ms_ue_gnt,
    ms_ue_rsp_valid,
    sc_ms_req,
    sc_ms_op,
    sc_ms_row,
    sc_ms_src_row,
    sc_ms_value,
    sc_ms_mask,
    sc_ms_priority,
    sc_ms_rule_id,
    sc_ms_version,
    sc_ms_poison,
    sc_ms_state,
    sc_ms_bank_en,
    sc_ms_pair,
    ms_sc_gnt,
    ms_sc_rsp_valid,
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
    ms_ta_op,
    ms_ta_row,
    ms_ta_src_row,
    ms_ta_value,
    ms_ta_mask,
    ms_ta_priority,
    ms_ta_rule_id,
    ms_ta_version,
    ms_ta_poison,
    ms_ta_state,
    ms_ta_bank_en,
    ms_ta_pair,
    ms_ta_ovl_one,
    ms_ta_ovl_zero,
    ms_ta_ovl_bank,
    ms_slot_vec,
    as_init_done,
    ss_init_done,
    rt_init_done,
    hc_init_done,
    ms_init_done
);

  `include "dnb_params.vh"
  `include "dnb_entry_defs.vh"

  localparam VALUE_W = 2 * KEY_W;
  localparam SLOT_W = DNB_STAGES + 1;
  localparam [31:0] LAST_ROW = BANKS * ROWS - 1;
  localparam [DNB_FRAME_AW-1:0] GRANT_SLOT = 3'd2;
  localparam [31:0] LAST_PHASE = DNB_FRAME - 1;
  localparam [3:0] LAST_SCRUB_SLOT = DNB_SCRUB_PERIOD - 1;

  // Initialization states
  localparam [1:0] INIT_SWEEP = 2'd0;
  localparam [1:0] INIT_WAIT = 2'd1;
  localparam [1:0] INIT_DONE = 2'd2;

  input wire clk;
  input wire rst_n;

  // Update engine requester
  input wire ue_ms_req;
  input wire [DNB_OP_W-1:0] ue_ms_op;
  input wire [DNB_ENTRY_AW-1:0] ue_ms_row;
  input wire [DNB_ENTRY_AW-1:0] ue_ms_src_row;
  input wire [VALUE_W-1:0] ue_ms_value;
  input wire [VALUE_W-1:0] ue_ms_mask;
  input wire [DNB_PRI_W-1:0] ue_ms_priority;
  input wire [DNB_RID_W-1:0] ue_ms_rule_id;
  input wire ue_ms_version;
  input wire ue_ms_poison;
  input wire [DNB_STATE_W-1:0] ue_ms_state;
  input wire [BANKS-1:0] ue_ms_bank_en;
  input wire ue_ms_pair;
  output wire ms_ue_gnt;
  output reg ms_ue_rsp_valid;

  // Scrubber requester
  input wire sc_ms_req;
  input wire [DNB_OP_W-1:0] sc_ms_op;
  input wire [DNB_ENTRY_AW-1:0] sc_ms_row;
  input wire [DNB_ENTRY_AW-1:0] sc_ms_src_row;
  input wire [VALUE_W-1:0] sc_ms_value;
  input wire [VALUE_W-1:0] sc_ms_mask;
  input wire [DNB_PRI_W-1:0] sc_ms_priority;
  input wire [DNB_RID_W-1:0] sc_ms_rule_id;
  input wire sc_ms_version;
  input wire sc_ms_poison;
  input wire [DNB_STATE_W-1:0] sc_ms_state;
  input wire [BANKS-1:0] sc_ms_bank_en;
  input wire sc_ms_pair;
  output wire ms_sc_gnt;
  output reg ms_sc_rsp_valid;

  // Host requester
  input wire hu_ms_req;
  input wire [DNB_OP_W-1:0] hu_ms_op;
  input wire [DNB_ENTRY_AW-1:0] hu_ms_row;
  input wire [DNB_ENTRY_AW-1:0] hu_ms_src_row;
  input wire [VALUE_W-1:0] hu_ms_value;
  input wire [VALUE_W-1:0] hu_ms_mask;
  input wire [DNB_PRI_W-1:0] hu_ms_priority;
  input wire [DNB_RID_W-1:0] hu_ms_rule_id;
  input wire hu_ms_version;
  input wire hu_ms_poison;
  input wire [DNB_STATE_W-1:0] hu_ms_state;
  input wire [BANKS-1:0] hu_ms_bank_en;
  input wire hu_ms_pair;
  output wire ms_hu_gnt;
  output reg ms_hu_rsp_valid;

  // Array maintenance port
  output reg [DNB_OP_W-1:0] ms_ta_op;
  output reg [DNB_ENTRY_AW-1:0] ms_ta_row;
  output reg [DNB_ENTRY_AW-1:0] ms_ta_src_row;
  output reg [VALUE_W-1:0] ms_ta_value;
  output reg [VALUE_W-1:0] ms_ta_mask;
  output reg [DNB_PRI_W-1:0] ms_ta_priority;
  output reg [DNB_RID_W-1:0] ms_ta_rule_id;
  output reg ms_ta_version;
  output reg ms_ta_poison;
  output reg [DNB_STATE_W-1:0] ms_ta_state;
  output reg [BANKS-1:0] ms_ta_bank_en;
  output reg ms_ta_pair;

  // Overlap compare key, even banks in the low half and odd banks in the high
  output reg [VALUE_W-1:0] ms_ta_ovl_one;
  output reg [VALUE_W-1:0] ms_ta_ovl_zero;
  output reg [BANKS-1:0] ms_ta_ovl_bank;

  // Frame and initialization
  output wire [SLOT_W-1:0] ms_slot_vec;
  input wire as_init_done;
  input wire ss_init_done;
  input wire rt_init_done;
  input wire hc_init_done;
  output wire ms_init_done;

  // ===========================================================================
  // Frame counter and slot strobes
  // ===========================================================================

  reg [DNB_FRAME_AW-1:0] frame_phase;
  reg frame_wrapped;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_phase   <= {DNB_FRAME_AW{1'b0}};
      frame_wrapped <= 1'b0;
    end else begin
      frame_phase <= frame_phase + 1'b1;
      if (frame_phase == LAST_PHASE[DNB_FRAME_AW-1:0]) begin
        frame_wrapped <= 1'b1;
      end
    end
  end

  // Bits 8 and 9 repeat bits 0 and 1 one frame later, so they stay low
  // until the first frame has passed.
  genvar stage;
  generate
    for (stage = 0; stage < SLOT_W; stage = stage + 1) begin : g_slot
      localparam [31:0] PHASE = stage % DNB_FRAME;
      if (stage < DNB_FRAME) begin : g_first
        assign ms_slot_vec[stage] = (frame_phase == PHASE[DNB_FRAME_AW-1:0]);
      end else begin : g_later
        assign ms_slot_vec[stage] = frame_wrapped && (frame_phase == PHASE[DNB_FRAME_AW-1:0]);
      end
    end
  endgenerate

  // ===========================================================================
  // Initialization sweep
  // ===========================================================================

  reg [1:0] init_state;
  reg [DNB_ENTRY_AW-1:0] sweep_row;

  wire sweep_active = (init_state == INIT_SWEEP);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_state <= INIT_SWEEP;
      sweep_row  <= {DNB_ENTRY_AW{1'b0}};
    end else begin
      case (init_state)
        INIT_SWEEP: begin
          sweep_row <= sweep_row + 1'b1;
          if (sweep_row == LAST_ROW[DNB_ENTRY_AW-1:0]) begin
            init_state <= INIT_WAIT;
          end
        end
        INIT_WAIT: begin
          if (as_init_done && ss_init_done && rt_init_done && hc_init_done) begin
            init_state <= INIT_DONE;
          end
        end
        default: begin
          init_state <= INIT_DONE;
        end
      endcase
    end
  end

  assign ms_init_done = (init_state == INIT_DONE);

  // ===========================================================================
  // Slot arbitration
  // ===========================================================================

  reg [3:0] scrub_slot;

  // Grants are made one cycle ahead of the array slot, so that the operation
  // reaches the array from a register.
  wire slot_open = ms_init_done && (frame_phase == GRANT_SLOT);
  wire scrub_turn = (scrub_slot == 4'd0) && sc_ms_req;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_slot <= 4'd0;
    end else if (slot_open) begin
      scrub_slot <= (scrub_slot == LAST_SCRUB_SLOT) ? 4'd0 : scrub_slot + 1'b1;
    end
  end

  assign ms_hu_gnt = slot_open && hu_ms_req && !scrub_turn;
  assign ms_ue_gnt = slot_open && ue_ms_req && !hu_ms_req && !scrub_turn;
  assign ms_sc_gnt = slot_open && sc_ms_req && (scrub_turn || (!hu_ms_req && !ue_ms_req));

  // Responses, the cycle after the slot
  reg ue_slot;
  reg sc_slot;
  reg hu_slot;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ue_slot         <= 1'b0;
      sc_slot         <= 1'b0;
      hu_slot         <= 1'b0;
      ms_ue_rsp_valid <= 1'b0;
      ms_sc_rsp_valid <= 1'b0;
      ms_hu_rsp_valid <= 1'b0;
    end else begin
      ue_slot         <= ms_ue_gnt;
      sc_slot         <= ms_sc_gnt;
      hu_slot         <= ms_hu_gnt;
      ms_ue_rsp_valid <= ue_slot;
      ms_sc_rsp_valid <= sc_slot;
      ms_hu_rsp_valid <= hu_slot;
    end
  end

  // ===========================================================================
  // Operation to the array
  // ===========================================================================

  // The sweep writes a zero FREE row, which is the all-zero bundle with a
  // WRITE opcode, so only op and row need the sweep term.
  wire [DNB_OP_W-1:0] op_code_d = sweep_active ? DNB_OP_WRITE
                  : ({DNB_OP_W{ms_ue_gnt}} & ue_ms_op)
                  | ({DNB_OP_W{ms_sc_gnt}} & sc_ms_op)
                  | ({DNB_OP_W{ms_hu_gnt}} & hu_ms_op);

  wire [DNB_ENTRY_AW-1:0] op_row_d = sweep_active ? sweep_row
                   : ({DNB_ENTRY_AW{ms_ue_gnt}} & ue_ms_row)
                   | ({DNB_ENTRY_AW{ms_sc_gnt}} & sc_ms_row)
                   | ({DNB_ENTRY_AW{ms_hu_gnt}} & hu_ms_row);

  wire [DNB_ENTRY_AW-1:0] op_src_row_d = ({DNB_ENTRY_AW{ms_ue_gnt}} & ue_ms_src_row)
                       | ({DNB_ENTRY_AW{ms_sc_gnt}} & sc_ms_src_row)
                       | ({DNB_ENTRY_AW{ms_hu_gnt}} & hu_ms_src_row);

  wire [VALUE_W-1:0] op_value_d = ({VALUE_W{ms_ue_gnt}} & ue_ms_value)
                     | ({VALUE_W{ms_sc_gnt}} & sc_ms_value)
                     | ({VALUE_W{ms_hu_gnt}} & hu_ms_value);

  wire [VALUE_W-1:0] op_mask_d = ({VALUE_W{ms_ue_gnt}} & ue_ms_mask)
                    | ({VALUE_W{ms_sc_gnt}} & sc_ms_mask)
                    | ({VALUE_W{ms_hu_gnt}} & hu_ms_mask);

  wire [DNB_PRI_W-1:0] op_priority_d = ({DNB_PRI_W{ms_ue_gnt}} & ue_ms_priority)
                        | ({DNB_PRI_W{ms_sc_gnt}} & sc_ms_priority)
                        | ({DNB_PRI_W{ms_hu_gnt}} & hu_ms_priority);

  wire [DNB_RID_W-1:0] op_rule_id_d = ({DNB_RID_W{ms_ue_gnt}} & ue_ms_rule_id)
                       | ({DNB_RID_W{ms_sc_gnt}} & sc_ms_rule_id)
                       | ({DNB_RID_W{ms_hu_gnt}} & hu_ms_rule_id);

  wire op_version_d = (ms_ue_gnt & ue_ms_version)
                       | (ms_sc_gnt & sc_ms_version)
                       | (ms_hu_gnt & hu_ms_version);

  wire op_poison_d = (ms_ue_gnt & ue_ms_poison)
                      | (ms_sc_gnt & sc_ms_poison)
                      | (ms_hu_gnt & hu_ms_poison);

  wire [DNB_STATE_W-1:0] op_state_d = ({DNB_STATE_W{ms_ue_gnt}} & ue_ms_state)
                     | ({DNB_STATE_W{ms_sc_gnt}} & sc_ms_state)
                     | ({DNB_STATE_W{ms_hu_gnt}} & hu_ms_state);

  wire [BANKS-1:0] op_bank_en_d = ({BANKS{ms_ue_gnt}} & ue_ms_bank_en)
                       | ({BANKS{ms_sc_gnt}} & sc_ms_bank_en)
                       | ({BANKS{ms_hu_gnt}} & hu_ms_bank_en);

  wire op_pair_d = (ms_ue_gnt & ue_ms_pair) | (ms_sc_gnt & sc_ms_pair) | (ms_hu_gnt & hu_ms_pair);

  // Overlap key
  // The dual-rail key of an overlap search and its bank selects are formed
  // here, one cycle ahead, so the array's compare starts from registers. The
  // odd banks take the high half of a pair and the low half otherwise.
  wire op_overlap_d = op_code_d == DNB_OP_OVERLAP;
  wire [KEY_W-1:0] even_value_d = op_value_d[0+:KEY_W];
  wire [KEY_W-1:0] even_mask_d = op_mask_d[0+:KEY_W];
  wire [KEY_W-1:0] odd_value_d = op_pair_d ? op_value_d[KEY_W+:KEY_W] : op_value_d[0+:KEY_W];
  wire [KEY_W-1:0] odd_mask_d = op_pair_d ? op_mask_d[KEY_W+:KEY_W] : op_mask_d[0+:KEY_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ms_ta_ovl_one  <= {VALUE_W{1'b0}};
      ms_ta_ovl_zero <= {VALUE_W{1'b0}};
      ms_ta_ovl_bank <= {BANKS{1'b0}};
    end else begin
      ms_ta_ovl_bank <= op_bank_en_d & {BANKS{op_overlap_d}};
      if (op_overlap_d) begin
        ms_ta_ovl_one  <= {odd_value_d | odd_mask_d, even_value_d | even_mask_d};
        ms_ta_ovl_zero <= {~odd_value_d | odd_mask_d, ~even_value_d | even_mask_d};
      end
    end
  end

  // Registered operation, NOP outside the slot
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ms_ta_op       <= DNB_OP_NOP;
      ms_ta_row      <= {DNB_ENTRY_AW{1'b0}};
      ms_ta_src_row  <= {DNB_ENTRY_AW{1'b0}};
      ms_ta_value    <= {VALUE_W{1'b0}};
      ms_ta_mask     <= {VALUE_W{1'b0}};
      ms_ta_priority <= {DNB_PRI_W{1'b0}};
      ms_ta_rule_id  <= {DNB_RID_W{1'b0}};
      ms_ta_version  <= 1'b0;
      ms_ta_poison   <= 1'b0;
      ms_ta_state    <= DNB_ST_FREE;
      ms_ta_bank_en  <= {BANKS{1'b0}};
      ms_ta_pair     <= 1'b0;
    end else begin
      ms_ta_op       <= op_code_d;
      ms_ta_row      <= op_row_d;
      ms_ta_src_row  <= op_src_row_d;
      ms_ta_value    <= op_value_d;
      ms_ta_mask     <= op_mask_d;
      ms_ta_priority <= op_priority_d;
      ms_ta_rule_id  <= op_rule_id_d;
      ms_ta_version  <= op_version_d;
      ms_ta_poison   <= op_poison_d;
      ms_ta_state    <= op_state_d;
      ms_ta_bank_en  <= op_bank_en_d;
      ms_ta_pair     <= op_pair_d;
    end
  end

endmodule
