// =============================================================================
// dnb_rs_finish.v : re-encode flip, vector passes and completion
// =============================================================================

module dnb_rs_finish (
    clk,
    rst_n,
    rs_fin_flip,
    rs_fin_end,
    rs_fin_placing,
    rs_fin_status,
    rs_fin_reason,
    rs_fin_hard_fault,
    rs_fin_entries,
    rs_fin_moves,
    rs_fin_active,
    rs_fin_taken,
    rs_hu_cpl_valid,
    hu_ue_cpl_ready,
    rs_hu_cpl_status,
    rs_hu_cpl_reason,
    rs_hu_cpl_entries,
    rs_hu_cpl_moves,
    rs_hu_hard_fault,
    rs_fin_ue_req,
    rs_fin_ue_op,
    rs_fin_rule_id,
    rs_fin_version,
    ue_rs_done,
    ue_rs_status,
    ue_rs_hard_fault,
    rs_re_flip_req,
    re_hu_flip_done,
    re_hu_flip_ok,
    rs_fin_walk_load,
    rs_fin_walk_source,
    rs_fin_walk_clear,
    rs_walk_found,
    rs_walk_index,
    rs_walk_version,
    rs_vec_clear
);

  // Shared constants, only a few of them used here
  // verilator lint_off UNUSEDPARAM
  `include "dnb_params.vh"
  `include "dnb_key_defs.vh"
  `include "dnb_cmd_defs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam DRAIN_W = 5;
  localparam [DRAIN_W-1:0] DRAIN = DNB_DRAIN_CYCLES;

  // States
  localparam [3:0] ST_IDLE = 4'd0;
  localparam [3:0] ST_FLIP = 4'd1;
  localparam [3:0] ST_DRAIN = 4'd2;
  localparam [3:0] ST_END = 4'd3;
  localparam [3:0] ST_PASS_LOAD = 4'd4;
  localparam [3:0] ST_PASS_WAIT = 4'd5;
  localparam [3:0] ST_PASS_PICK = 4'd6;
  localparam [3:0] ST_OP = 4'd7;
  localparam [3:0] ST_OP_GAP = 4'd8;
  localparam [3:0] ST_DONE = 4'd9;
  localparam [3:0] ST_CPL_WAIT = 4'd10;
  localparam [3:0] ST_CPL = 4'd11;

  // Passes over the vectors after the flip and in a rollback
  localparam [1:0] PASS_RETIRE_OLD = 2'd0;
  localparam [1:0] PASS_SETTLE = 2'd1;
  localparam [1:0] PASS_RETIRE_NEW = 2'd2;
  localparam [1:0] PASS_UNPIN_OLD = 2'd3;

  // Walk sources of dnb_rs_vec
  localparam [1:0] WALK_LISTED = 2'd1;
  localparam [1:0] WALK_COMMITTED = 2'd2;
  localparam [1:0] WALK_PLACED = 2'd3;

  // ===========================================================================
  // Ports
  // ===========================================================================
  input wire clk;
  input wire rst_n;

  // Hand-over from the checks and placement, whose results hold meanwhile
  input wire rs_fin_flip;
  input wire rs_fin_end;
  input wire rs_fin_placing;
  input wire [3:0] rs_fin_status;
  input wire [7:0] rs_fin_reason;
  input wire rs_fin_hard_fault;
  input wire [DNB_RID_W-1:0] rs_fin_entries;
  input wire [15:0] rs_fin_moves;
  output wire rs_fin_active;
  output wire rs_fin_taken;

  // Completion
  output wire rs_hu_cpl_valid;
  input wire hu_ue_cpl_ready;
  output reg [3:0] rs_hu_cpl_status;
  output reg [7:0] rs_hu_cpl_reason;
  output reg [DNB_RID_W-1:0] rs_hu_cpl_entries;
  output reg [15:0] rs_hu_cpl_moves;
  output wire rs_hu_hard_fault;

  // Engine operations of the passes
  output wire rs_fin_ue_req;
  output reg [1:0] rs_fin_ue_op;
  output reg [DNB_RID_W-1:0] rs_fin_rule_id;
  output reg rs_fin_version;
  input wire ue_rs_done;
  input wire [3:0] ue_rs_status;
  input wire ue_rs_hard_fault;

  // Phase flip
  output wire rs_re_flip_req;
  input wire re_hu_flip_done;
  input wire re_hu_flip_ok;

  // Walk over the rule vectors
  output wire rs_fin_walk_load;
  output reg [1:0] rs_fin_walk_source;
  output wire rs_fin_walk_clear;
  input wire rs_walk_found;
  input wire [DNB_RID_W-1:0] rs_walk_index;
  input wire rs_walk_version;
  output wire rs_vec_clear;

  // ===========================================================================
  // Registers
  // ===========================================================================
  reg [3:0] state;
  reg [1:0] pass;
  reg settle_next;
  reg flipped;
  reg failed;
  reg hard_fault;
  reg [DRAIN_W-1:0] drain;

  // ===========================================================================
  // Requests
  // ===========================================================================
  wire posted = rs_hu_cpl_valid & hu_ue_cpl_ready;
  wire op_failed = ue_rs_status != DNB_CS_OK;
  wire version_flip = (pass == PASS_RETIRE_OLD) | (pass == PASS_UNPIN_OLD);

  // A failure after the checks turns an OK status into UNCORRECTABLE
  wire [3:0] final_status = (rs_fin_status == DNB_CS_OK && failed) ?
      DNB_CS_UNCORRECTABLE : rs_fin_status;

  assign rs_fin_active = (state != ST_IDLE);
  assign rs_fin_taken = posted;
  assign rs_hu_cpl_valid = (state == ST_CPL);
  assign rs_hu_hard_fault = posted & (rs_fin_hard_fault | hard_fault);

  assign rs_fin_ue_req = (state == ST_OP);
  assign rs_re_flip_req = (state == ST_FLIP);

  assign rs_fin_walk_load = (state == ST_PASS_LOAD);
  assign rs_fin_walk_clear = (state == ST_PASS_PICK) & rs_walk_found;
  assign rs_vec_clear = (state == ST_DONE);

  always @(*) begin
    case (pass)
      PASS_RETIRE_OLD: rs_fin_walk_source = WALK_LISTED;
      PASS_SETTLE:     rs_fin_walk_source = WALK_LISTED;
      PASS_RETIRE_NEW: rs_fin_walk_source = WALK_COMMITTED;
      default:         rs_fin_walk_source = WALK_PLACED;
    endcase
  end

  always @(*) begin
    if (pass == PASS_RETIRE_OLD || pass == PASS_RETIRE_NEW) begin
      rs_fin_ue_op = DNB_RS_OP_RETIRE;
    end else if (pass == PASS_SETTLE && settle_next) begin
      rs_fin_ue_op = DNB_RS_OP_SETTLE;
    end else begin
      rs_fin_ue_op = DNB_RS_OP_UNPIN;
    end
  end

  // ===========================================================================
  // Sequence
  // ===========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state             <= ST_IDLE;
      pass              <= PASS_RETIRE_OLD;
      settle_next       <= 1'b0;
      flipped           <= 1'b0;
      failed            <= 1'b0;
      hard_fault        <= 1'b0;
      drain             <= {DRAIN_W{1'b0}};
      rs_fin_rule_id    <= {DNB_RID_W{1'b0}};
      rs_fin_version    <= 1'b0;
      rs_hu_cpl_status  <= DNB_CS_OK;
      rs_hu_cpl_reason  <= DNB_CR_NONE;
      rs_hu_cpl_entries <= {DNB_RID_W{1'b0}};
      rs_hu_cpl_moves   <= 16'd0;
    end else begin

      if (drain != {DRAIN_W{1'b0}}) begin
        drain <= drain - 1'b1;
      end

      case (state)

        // Hand-over, to the flip or to the end of the command
        ST_IDLE: begin
          flipped    <= 1'b0;
          failed     <= 1'b0;
          hard_fault <= 1'b0;
          if (rs_fin_flip) begin
            state <= ST_FLIP;
          end else if (rs_fin_end) begin
            if (rs_fin_placing) begin
              pass  <= PASS_RETIRE_NEW;
              state <= ST_PASS_LOAD;
            end else begin
              state <= ST_DONE;
            end
          end
        end

        // Engine operation
        ST_OP: begin
          if (ue_rs_done) begin
            hard_fault <= hard_fault | ue_rs_hard_fault;
            if (op_failed) begin
              failed <= 1'b1;
            end
            if (pass == PASS_RETIRE_OLD) begin
              drain <= DRAIN;
            end
            if (pass == PASS_SETTLE && !settle_next) begin
              settle_next <= 1'b1;
              state       <= ST_OP_GAP;
            end else begin
              state <= ST_PASS_WAIT;
            end
          end
        end

        ST_OP_GAP: begin
          state <= ST_OP;
        end

        // Step 5
        ST_FLIP: begin
          if (re_hu_flip_done) begin
            if (re_hu_flip_ok) begin
              flipped <= 1'b1;
              drain   <= DRAIN;
              state   <= ST_DRAIN;
            end else begin
              failed <= 1'b1;
              state  <= ST_END;
            end
          end
        end

        ST_DRAIN: begin
          if (drain == {DRAIN_W{1'b0}}) begin
            pass  <= PASS_RETIRE_OLD;
            state <= ST_PASS_LOAD;
          end
        end

        // Step 6 and the rollback, one rule of the walk at a time
        ST_PASS_LOAD: begin
          state <= ST_PASS_WAIT;
        end

        ST_PASS_WAIT: begin
          state <= ST_PASS_PICK;
        end

        ST_PASS_PICK: begin
          settle_next <= 1'b0;
          if (rs_walk_found) begin
            rs_fin_rule_id <= rs_walk_index;
            rs_fin_version <= rs_walk_version ^ version_flip;
            state          <= ST_OP;
          end else begin
            case (pass)
              PASS_RETIRE_OLD: begin
                pass  <= PASS_SETTLE;
                state <= ST_PASS_LOAD;
              end
              PASS_RETIRE_NEW: begin
                pass  <= PASS_UNPIN_OLD;
                state <= ST_PASS_LOAD;
              end
              default: begin
                state <= ST_DONE;
              end
            endcase
          end
        end

        // A failed flip rolls back what step 4 placed
        ST_END: begin
          pass  <= PASS_RETIRE_NEW;
          state <= ST_PASS_LOAD;
        end

        // Completion, once the keys that could match old entries have left
        ST_DONE: begin
          rs_hu_cpl_status  <= final_status;
          rs_hu_cpl_reason  <= rs_fin_reason;
          rs_hu_cpl_entries <= flipped ? rs_fin_entries : {DNB_RID_W{1'b0}};
          rs_hu_cpl_moves   <= rs_fin_moves;
          state             <= ST_CPL_WAIT;
        end

        ST_CPL_WAIT: begin
          if (drain == {DRAIN_W{1'b0}}) begin
            state <= ST_CPL;
          end
        end

        ST_CPL: begin
          if (hu_ue_cpl_ready) begin
            state <= ST_IDLE;
          end
        end

        default: begin
          state <= ST_IDLE;
        end

      endcase
    end
  end

endmodule
