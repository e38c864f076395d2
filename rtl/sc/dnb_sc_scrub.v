// =============================================================================
// dnb_sc_scrub.v : array scrub pass, row repair and state mirror
// =============================================================================

module dnb_sc_scrub #(
    parameter BANKS = 8,
    parameter ROWS  = 128
) (
    input wire clk,
    input wire rst_n,

    input wire ms_init_done,

    // Maintenance slot requester
    output wire                          sc_ms_req,
    output wire [                   3:0] sc_ms_op,
    output wire [$clog2(BANKS*ROWS)-1:0] sc_ms_row,
    output wire [$clog2(BANKS*ROWS)-1:0] sc_ms_src_row,
    output wire [                 319:0] sc_ms_value,
    output wire [                 319:0] sc_ms_mask,
    output wire [                  15:0] sc_ms_priority,
    output wire [                   9:0] sc_ms_rule_id,
    output wire                          sc_ms_version,
    output wire                          sc_ms_poison,
    output wire [                   2:0] sc_ms_state,
    output wire [             BANKS-1:0] sc_ms_bank_en,
    output wire                          sc_ms_pair,
    input  wire                          ms_sc_gnt,
    input  wire                          ms_sc_rsp_valid,

    // Array operation stream
    input wire [                   3:0] ms_ta_op,
    input wire [$clog2(BANKS*ROWS)-1:0] ms_ta_row,
    input wire [$clog2(BANKS*ROWS)-1:0] ms_ta_src_row,
    input wire [                   9:0] ms_ta_rule_id,
    input wire                          ms_ta_version,
    input wire                          ms_ta_poison,
    input wire [                   2:0] ms_ta_state,
    input wire                          ms_ta_pair,

    // Row read
    input wire [159:0] ta_rd_value,
    input wire [159:0] ta_rd_mask,
    input wire [ 15:0] ta_rd_priority,
    input wire [  9:0] ta_rd_rule_id,
    input wire         ta_rd_version,
    input wire         ta_rd_poison,
    input wire [  2:0] ta_rd_state,
    input wire         ta_rd_parity_err,

    // Per-row array outputs
    input wire [BANKS*ROWS*10-1:0] ta_row_rule_id,
    input wire [   BANKS*ROWS-1:0] ta_row_version,
    input wire [   BANKS*ROWS-1:0] ta_row_error,
    input wire                     ta_err_any,
    input wire [   BANKS*ROWS-1:0] ta_row_fault,
    input wire [ BANKS*ROWS*3-1:0] ta_row_state,

    // Shadow store port
    output wire                          sc_ss_req,
    output wire                          sc_ss_we,
    output wire [$clog2(BANKS*ROWS)-1:0] sc_ss_addr,
    output wire [                 346:0] sc_ss_wdata,
    input  wire                          ss_sc_ack,
    input  wire                          ss_sc_rvalid,
    input  wire [                 346:0] ss_sc_rdata,
    input  wire                          ss_sc_corrected,
    input  wire                          ss_sc_uncorrectable,
    input  wire [                   6:0] ss_err_lanes,

    // Shadow writes of the other ports
    input wire                          ss_ue_ack,
    input wire                          ue_ss_we,
    input wire [$clog2(BANKS*ROWS)-1:0] ue_ss_addr,
    input wire                          ss_hu_ack,
    input wire                          hu_ss_we,
    input wire [$clog2(BANKS*ROWS)-1:0] hu_ss_addr,

    // Rule table read port
    output wire         sc_rt_req,
    output wire [  9:0] sc_rt_addr,
    input  wire         rt_sc_ack,
    input  wire         rt_sc_rvalid,
    // Only the in-use flag and the live version are read from the word
    // verilator lint_off UNUSEDSIGNAL
    input  wire [119:0] rt_sc_rdata,
    // verilator lint_on UNUSEDSIGNAL
    input  wire         rt_sc_uncorrectable,

    // Update engine
    input  wire       ue_sc_cmd_active,
    input  wire [9:0] ue_sc_cmd_rule_id,
    input  wire       ue_sc_cmd_version,
    output wire       sc_ue_hard_fault,

    // Re-encode sequencer
    output wire [9:0] sc_rs_rule_id,
    input  wire       rs_sc_listed,
    input  wire       rs_sc_version,

    // Error events
    output wire        sc_err_valid,
    output wire [ 3:0] sc_err_source,
    output wire [ 1:0] sc_err_kind,
    output wire [15:0] sc_err_location,
    output wire [15:0] sc_err_info
);

  // Shared constants, only a few of them used here
  // verilator lint_off UNUSEDPARAM
  `include "dnb_params.vh"
  `include "dnb_entry_defs.vh"
  `include "dnb_cmd_defs.vh"
  `include "dnb_regs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam ENTRIES = BANKS * ROWS;
  localparam AW = $clog2(ENTRIES);
  localparam [AW-1:0] PAIR_BIT = ROWS;
  localparam [AW-1:0] LAST_ROW = ENTRIES - 1;
  localparam [ENTRIES-1:0] ONE_HOT = 1;

  // Sequencer states
  localparam [2:0] SEQ_IDLE = 3'd0;
  localparam [2:0] SEQ_SETTLE = 3'd1;
  localparam [2:0] SEQ_READ = 3'd2;
  localparam [2:0] SEQ_DECIDE = 3'd3;
  localparam [2:0] SEQ_SHADOW = 3'd4;
  localparam [2:0] SEQ_RULE = 3'd5;
  localparam [2:0] SEQ_WRITE = 3'd6;
  localparam [2:0] SEQ_VERIFY = 3'd7;

  // ===========================================================================
  // State mirror
  // ===========================================================================
  wire [ENTRIES*DNB_STATE_W-1:0] mr_state;
  wire [            ENTRIES-1:0] mr_poison;
  wire [            ENTRIES-1:0] mr_poison_ok;
  wire [            ENTRIES-1:0] mr_illegal;
  wire                           mr_repair;
  wire [                 AW-1:0] mr_repair_row;
  wire [        DNB_STATE_W-1:0] mr_repair_state;
  wire                           mr_repair_poison;

  dnb_sc_mirror #(
      .BANKS(BANKS),
      .ROWS (ROWS)
  ) u_mirror (
      .clk             (clk),
      .rst_n           (rst_n),
      .ms_ta_op        (ms_ta_op),
      .ms_ta_row       (ms_ta_row),
      .ms_ta_src_row   (ms_ta_src_row),
      .ms_ta_rule_id   (ms_ta_rule_id),
      .ms_ta_version   (ms_ta_version),
      .ms_ta_poison    (ms_ta_poison),
      .ms_ta_state     (ms_ta_state),
      .ms_ta_pair      (ms_ta_pair),
      .ta_row_rule_id  (ta_row_rule_id),
      .ta_row_version  (ta_row_version),
      .ta_row_error    (ta_row_error),
      .ta_err_any      (ta_err_any),
      .mr_repair       (mr_repair),
      .mr_repair_row   (mr_repair_row),
      .mr_repair_state (mr_repair_state),
      .mr_repair_poison(mr_repair_poison),
      .mr_state        (mr_state),
      .mr_poison       (mr_poison),
      .mr_poison_ok    (mr_poison_ok),
      .mr_illegal      (mr_illegal)
  );

  // ===========================================================================
  // Hard faults and the repair order
  // ===========================================================================
  wire [ENTRIES-1:0] hard_q;
  wire [ENTRIES-1:0] repair_candidate = ta_row_fault & ~hard_q;
  wire               fault_found;
  wire [     AW-1:0] fault_row;
  wire               mirror_found;
  wire [     AW-1:0] mirror_row;

  dnb_sc_scrub_find #(
      .N(ENTRIES)
  ) u_find_fault (
      .clk       (clk),
      .rst_n     (rst_n),
      .find_req  (repair_candidate),
      .find_valid(fault_found),
      .find_index(fault_row)
  );

  dnb_sc_scrub_find #(
      .N(ENTRIES)
  ) u_find_mirror (
      .clk       (clk),
      .rst_n     (rst_n),
      .find_req  (mr_illegal),
      .find_valid(mirror_found),
      .find_index(mirror_row)
  );

  // ===========================================================================
  // Operation stream decode
  // ===========================================================================
  reg own_slot;

  wire op_write = ms_ta_op == DNB_OP_WRITE;
  wire op_move = ms_ta_op == DNB_OP_MOVE;
  wire op_state = ms_ta_op == DNB_OP_STATE;
  wire op_broadcast = (ms_ta_op == DNB_OP_COMMIT) | (ms_ta_op == DNB_OP_RETIRE)
                    | (ms_ta_op == DNB_OP_SWAP);
  wire op_idle = ms_ta_op == DNB_OP_NOP;

  wire [ENTRIES-1:0] content_select = {ENTRIES{op_write | op_move}}
                                    & ((ONE_HOT << ms_ta_row)
                                    | ({ENTRIES{ms_ta_pair}} & (ONE_HOT << (ms_ta_row ^ PAIR_BIT))));

  // ===========================================================================
  // Start after the sweep
  // ===========================================================================
  // The finders are two stages behind the rows, so the sequencer starts when
  // they have seen every swept row and no stale index can reach it.
  reg [2:0] start_delay;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_delay <= 3'b000;
    end else begin
      start_delay <= {start_delay[1:0], ms_init_done};
    end
  end

  wire scrub_enable = start_delay[2];

  // ===========================================================================
  // Sequencer registers
  // ===========================================================================
  reg [2:0] seq_state;
  reg [AW-1:0] item_row;
  reg item_repair;
  reg [AW-1:0] pass_row;
  reg dirty;

  // Slot and SRAM requests
  reg ms_req_q;
  reg [DNB_OP_W-1:0] ms_op_q;
  reg ms_wait;
  reg ss_req_q;
  reg ss_we_q;
  reg [1:0] ss_read_track;
  reg rt_req_q;
  reg rt_wait;

  // Row as read
  reg [DNB_KEY_W-1:0] row_value;
  reg [DNB_KEY_W-1:0] row_mask;
  reg [DNB_PRI_W-1:0] row_priority;
  reg [DNB_RID_W-1:0] row_rule_id;
  reg row_version;
  reg row_poison;
  reg [DNB_STATE_W-1:0] row_state;
  reg row_parity_err;
  reg row_done;

  // Shadow word as read
  reg [DNB_CONTENT_W-1:0] shadow_word;
  reg shadow_corrected;
  reg shadow_uncorrectable;
  reg [DNB_SHADOW_LANES-1:0] shadow_lanes;
  reg shadow_done;

  // Correction
  reg fix_from_row;
  reg fix_poison;
  reg fix_poisons;
  reg [DNB_STATE_W-1:0] fix_state;
  reg [DNB_OP_W-1:0] fix_op;
  reg fix_rule;
  reg fix_row;

  // Entry of the item row, registered
  reg [DNB_STATE_W-1:0] item_mirror_state;
  reg item_mirror_poison;
  reg item_mirror_poison_ok;
  reg item_fault;
  reg item_hard;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      item_mirror_state     <= DNB_ST_FREE;
      item_mirror_poison    <= 1'b0;
      item_mirror_poison_ok <= 1'b1;
      item_fault            <= 1'b0;
      item_hard             <= 1'b0;
      own_slot              <= 1'b0;
    end else begin
      item_mirror_state     <= mr_state[item_row*DNB_STATE_W+:DNB_STATE_W];
      item_mirror_poison    <= mr_poison[item_row];
      item_mirror_poison_ok <= mr_poison_ok[item_row];
      item_fault            <= ta_row_fault[item_row];
      item_hard             <= hard_q[item_row];
      own_slot              <= ms_sc_gnt;
    end
  end

  // ===========================================================================
  // Interference with the item row
  // ===========================================================================
  // Any write, state write or MOVE of the row, any broadcast on the rule ID
  // read from the row or its shadow word, and any other shadow write of the
  // word cancel the check. It is then started again from the reads. A
  // broadcast before the row read needs no cancel, because the read and the
  // mirror already show its result.
  wire [DNB_RID_W-1:0] shadow_rule_id;

  wire hit_dst = (ms_ta_row == item_row) | (ms_ta_pair & ((ms_ta_row ^ PAIR_BIT) == item_row));
  wire hit_src = (ms_ta_src_row == item_row)
               | (ms_ta_pair & ((ms_ta_src_row ^ PAIR_BIT) == item_row));
  wire hit_tag = (row_done & (ms_ta_rule_id == row_rule_id))
               | (shadow_done & (ms_ta_rule_id == shadow_rule_id));

  wire interfere_array = ~own_slot
                       & (((op_write | op_state | op_move) & hit_dst)
                       | (op_move & hit_src)
                       | (op_broadcast & hit_tag));
  wire interfere_shadow = (ss_ue_ack & ue_ss_we & (ue_ss_addr == item_row))
                        | (ss_hu_ack & hu_ss_we & (hu_ss_addr == item_row));
  wire interfere_mirror = mr_repair & (mr_repair_row == item_row);
  wire interfere = interfere_array | interfere_shadow | interfere_mirror;

  // ===========================================================================
  // Decision
  // ===========================================================================
  wire [DNB_CONTENT_W-1:0] row_word;
  wire [DNB_STATE_W-1:0] restore_state;
  wire restore_poison;
  wire decide_poison;
  wire decide_content;
  wire decide_rule;
  wire decide_state;
  wire decide_shadow;
  wire rule_written;
  wire rule_live;

  dnb_sc_scrub_decide u_decide (
      .row_value            (row_value),
      .row_mask             (row_mask),
      .row_priority         (row_priority),
      .row_rule_id          (row_rule_id),
      .row_version          (row_version),
      .row_poison           (row_poison),
      .row_state            (row_state),
      .row_parity_err       (row_parity_err),
      .shadow_word          (shadow_word),
      .shadow_corrected     (shadow_corrected),
      .shadow_uncorrectable (shadow_uncorrectable),
      .item_mirror_state    (item_mirror_state),
      .item_mirror_poison   (item_mirror_poison),
      .item_mirror_poison_ok(item_mirror_poison_ok),
      .ue_sc_cmd_active     (ue_sc_cmd_active),
      .ue_sc_cmd_rule_id    (ue_sc_cmd_rule_id),
      .ue_sc_cmd_version    (ue_sc_cmd_version),
      .rs_sc_listed         (rs_sc_listed),
      .rs_sc_version        (rs_sc_version),
      .rt_in_use            (rt_sc_rdata[DNB_RT_IN_USE]),
      .rt_version           (rt_sc_rdata[DNB_RT_VERSION]),
      .row_word             (row_word),
      .shadow_rule_id       (shadow_rule_id),
      .restore_state        (restore_state),
      .restore_poison       (restore_poison),
      .decide_poison        (decide_poison),
      .decide_content       (decide_content),
      .decide_rule          (decide_rule),
      .decide_state         (decide_state),
      .decide_shadow        (decide_shadow),
      .rule_written         (rule_written),
      .rule_live            (rule_live)
  );

  // ===========================================================================
  // Sequencer
  // ===========================================================================
  wire ss_accept = ss_req_q & ss_sc_ack;
  wire shadow_written = ss_accept & ss_we_q & ~dirty;
  wire restart_write = (seq_state == SEQ_WRITE) & ms_req_q & dirty;
  wire row_granted = (seq_state == SEQ_WRITE) & ms_req_q & ms_sc_gnt & ~dirty;
  wire hard_found = (seq_state == SEQ_VERIFY) & item_fault & fix_poisons;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_state     <= SEQ_IDLE;
      item_row      <= {AW{1'b0}};
      item_repair   <= 1'b0;
      pass_row      <= {AW{1'b0}};
      dirty         <= 1'b0;
      ms_req_q      <= 1'b0;
      ms_op_q       <= DNB_OP_READ;
      ms_wait       <= 1'b0;
      ss_req_q      <= 1'b0;
      ss_we_q       <= 1'b0;
      ss_read_track <= 2'b00;
      rt_req_q      <= 1'b0;
      rt_wait       <= 1'b0;
      row_done      <= 1'b0;
      fix_from_row  <= 1'b0;
      fix_poison    <= 1'b0;
      fix_poisons   <= 1'b0;
      fix_state     <= DNB_ST_FREE;
      fix_op        <= DNB_OP_WRITE;
      fix_rule      <= 1'b0;
      fix_row       <= 1'b0;
    end else begin
      ss_read_track <= {ss_read_track[0], ss_accept & ~ss_we_q & (seq_state == SEQ_READ)};
      if (interfere) begin
        dirty <= 1'b1;
      end

      case (seq_state)

        // Next item, a faulty row ahead of the pass
        SEQ_IDLE: begin
          if (scrub_enable) begin
            item_row    <= fault_found ? fault_row : pass_row;
            item_repair <= fault_found;
            seq_state   <= SEQ_SETTLE;
          end
        end

        // Row entries of the new item reach their registers
        SEQ_SETTLE: begin
          ms_req_q  <= 1'b1;
          ms_op_q   <= DNB_OP_READ;
          ss_req_q  <= 1'b1;
          ss_we_q   <= 1'b0;
          row_done  <= 1'b0;
          dirty     <= 1'b0;
          seq_state <= SEQ_READ;
        end

        // Row and shadow word
        SEQ_READ: begin
          if (ms_req_q && ms_sc_gnt) begin
            ms_req_q <= 1'b0;
            ms_wait  <= 1'b1;
          end
          if (ms_wait && ms_sc_rsp_valid) begin
            ms_wait  <= 1'b0;
            row_done <= 1'b1;
          end
          if (ss_accept) begin
            ss_req_q <= 1'b0;
          end
          if (row_done && shadow_done) begin
            seq_state <= SEQ_DECIDE;
          end
        end

        SEQ_DECIDE: begin
          fix_from_row <= shadow_uncorrectable;
          fix_poison   <= decide_poison | restore_poison;
          fix_poisons  <= decide_poison;
          fix_state    <= restore_state;
          fix_op       <= (decide_content | decide_poison) ? DNB_OP_WRITE : DNB_OP_STATE;
          fix_rule     <= decide_rule;
          fix_row      <= decide_content | decide_poison | decide_state;
          if (dirty) begin
            seq_state <= SEQ_SETTLE;
          end else if (item_hard || !(decide_shadow || decide_content || decide_poison
                                      || decide_state)) begin
            seq_state <= SEQ_IDLE;
            if (!item_repair) begin
              pass_row <= (pass_row == LAST_ROW) ? {AW{1'b0}} : pass_row + 1'b1;
            end
          end else if (decide_shadow) begin
            ss_req_q  <= 1'b1;
            ss_we_q   <= 1'b1;
            seq_state <= SEQ_SHADOW;
          end else if (decide_rule) begin
            rt_req_q  <= 1'b1;
            seq_state <= SEQ_RULE;
          end else begin
            ms_req_q  <= 1'b1;
            ms_op_q   <= (decide_content | decide_poison) ? DNB_OP_WRITE : DNB_OP_STATE;
            seq_state <= SEQ_WRITE;
          end
        end

        // Shadow write-back, turned into a read if the word was written
        SEQ_SHADOW: begin
          if (ss_accept) begin
            ss_req_q <= 1'b0;
            ss_we_q  <= 1'b0;
            if (dirty) begin
              seq_state <= SEQ_SETTLE;
            end else if (fix_rule) begin
              rt_req_q  <= 1'b1;
              seq_state <= SEQ_RULE;
            end else if (fix_row) begin
              ms_req_q  <= 1'b1;
              ms_op_q   <= fix_op;
              seq_state <= SEQ_WRITE;
            end else begin
              seq_state <= SEQ_IDLE;
              if (!item_repair) begin
                pass_row <= (pass_row == LAST_ROW) ? {AW{1'b0}} : pass_row + 1'b1;
              end
            end
          end
        end

        // Rule table word of the shadow's rule ID
        SEQ_RULE: begin
          if (rt_req_q && rt_sc_ack) begin
            rt_req_q <= 1'b0;
            rt_wait  <= 1'b1;
          end
          if (rt_wait && rt_sc_rvalid) begin
            rt_wait <= 1'b0;
            if (dirty) begin
              seq_state <= SEQ_SETTLE;
            end else begin
              if (rt_sc_uncorrectable && !rule_written) begin
                fix_poison  <= 1'b1;
                fix_poisons <= 1'b1;
              end else if (!rule_live && !rule_written) begin
                fix_state <= DNB_ST_FREE;
              end
              ms_req_q  <= 1'b1;
              ms_op_q   <= DNB_OP_WRITE;
              seq_state <= SEQ_WRITE;
            end
          end
        end

        // Row correction, turned into a fresh read if the row was touched
        SEQ_WRITE: begin
          if (dirty && ms_req_q) begin
            ms_op_q   <= DNB_OP_READ;
            ss_req_q  <= 1'b1;
            ss_we_q   <= 1'b0;
            row_done  <= 1'b0;
            dirty     <= 1'b0;
            seq_state <= SEQ_READ;
            if (ms_sc_gnt) begin
              ms_req_q <= 1'b0;
              ms_wait  <= 1'b1;
            end
          end else begin
            if (ms_req_q && ms_sc_gnt) begin
              ms_req_q <= 1'b0;
              ms_wait  <= 1'b1;
            end
            if (ms_wait && ms_sc_rsp_valid) begin
              ms_wait   <= 1'b0;
              seq_state <= SEQ_VERIFY;
            end
          end
        end

        // A row still in error after its write is poisoned, and after that
        // it is a hard fault
        default: begin
          if (item_fault && !fix_poisons) begin
            fix_poison  <= 1'b1;
            fix_poisons <= 1'b1;
            fix_op      <= DNB_OP_WRITE;
            ms_req_q    <= 1'b1;
            ms_op_q     <= DNB_OP_WRITE;
            seq_state   <= SEQ_WRITE;
          end else begin
            seq_state <= SEQ_IDLE;
            if (!item_repair) begin
              pass_row <= (pass_row == LAST_ROW) ? {AW{1'b0}} : pass_row + 1'b1;
            end
          end
        end
      endcase
    end
  end

  // ===========================================================================
  // Read capture
  // ===========================================================================
  always @(posedge clk) begin
    if (seq_state == SEQ_READ && ms_wait && ms_sc_rsp_valid) begin
      row_value      <= ta_rd_value;
      row_mask       <= ta_rd_mask;
      row_priority   <= ta_rd_priority;
      row_rule_id    <= ta_rd_rule_id;
      row_version    <= ta_rd_version;
      row_poison     <= ta_rd_poison;
      row_state      <= ta_rd_state;
      row_parity_err <= ta_rd_parity_err;
    end
  end

  // Only the read of the current item is taken, two cycles after its accept
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_word          <= {DNB_CONTENT_W{1'b0}};
      shadow_corrected     <= 1'b0;
      shadow_uncorrectable <= 1'b0;
      shadow_lanes         <= {DNB_SHADOW_LANES{1'b0}};
    end else if (seq_state == SEQ_READ && ss_read_track[1] && ss_sc_rvalid) begin
      shadow_word          <= ss_sc_rdata;
      shadow_corrected     <= ss_sc_corrected;
      shadow_uncorrectable <= ss_sc_uncorrectable;
      shadow_lanes         <= ss_err_lanes;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_done <= 1'b0;
    end else if (seq_state == SEQ_SETTLE || restart_write) begin
      shadow_done <= 1'b0;
    end else if (seq_state == SEQ_READ && ss_read_track[1] && ss_sc_rvalid) begin
      shadow_done <= 1'b1;
    end
  end

  // ===========================================================================
  // Hard faults, mirror repair and events
  // ===========================================================================
  dnb_sc_scrub_faults #(
      .BANKS(BANKS),
      .ROWS (ROWS)
  ) u_faults (
      .clk             (clk),
      .rst_n           (rst_n),
      .scrub_enable    (scrub_enable),
      .ta_row_fault    (ta_row_fault),
      .ta_row_error    (ta_row_error),
      .ta_row_state    (ta_row_state),
      .content_select  (content_select),
      .op_idle         (op_idle),
      .mr_illegal      (mr_illegal),
      .mirror_found    (mirror_found),
      .mirror_row      (mirror_row),
      .item_row        (item_row),
      .shadow_written  (shadow_written),
      .row_granted     (row_granted),
      .hard_found      (hard_found),
      .fix_from_row    (fix_from_row),
      .fix_poisons     (fix_poisons),
      .shadow_lanes    (shadow_lanes),
      .hard_q          (hard_q),
      .sc_ue_hard_fault(sc_ue_hard_fault),
      .mr_repair       (mr_repair),
      .mr_repair_row   (mr_repair_row),
      .mr_repair_state (mr_repair_state),
      .mr_repair_poison(mr_repair_poison),
      .sc_err_valid    (sc_err_valid),
      .sc_err_source   (sc_err_source),
      .sc_err_kind     (sc_err_kind),
      .sc_err_location (sc_err_location),
      .sc_err_info     (sc_err_info)
  );

  // ===========================================================================
  // Request outputs
  // ===========================================================================
  wire [DNB_CONTENT_W-1:0] fix_word = fix_from_row ? row_word : shadow_word;

  assign sc_ms_req      = ms_req_q;
  assign sc_ms_op       = restart_write ? DNB_OP_READ : ms_op_q;
  assign sc_ms_row      = item_row;
  assign sc_ms_src_row  = item_row;
  assign sc_ms_value    = {{DNB_KEY_W{1'b0}}, fix_word[DNB_CT_VALUE+:DNB_KEY_W]};
  assign sc_ms_mask     = {{DNB_KEY_W{1'b0}}, fix_word[DNB_CT_MASK+:DNB_KEY_W]};
  assign sc_ms_priority = fix_word[DNB_CT_PRIORITY+:DNB_PRI_W];
  assign sc_ms_rule_id  = fix_word[DNB_CT_RULE_ID+:DNB_RID_W];
  assign sc_ms_version  = fix_word[DNB_CT_VERSION];
  assign sc_ms_poison   = fix_poison;
  assign sc_ms_state    = fix_state;
  assign sc_ms_bank_en  = {BANKS{1'b0}};
  assign sc_ms_pair     = 1'b0;

  assign sc_ss_req      = ss_req_q;
  assign sc_ss_we       = ss_we_q & ~dirty;
  assign sc_ss_addr     = item_row;
  assign sc_ss_wdata    = shadow_uncorrectable ? row_word : shadow_word;

  assign sc_rt_req      = rt_req_q;
  assign sc_rt_addr     = shadow_rule_id;

  assign sc_rs_rule_id  = shadow_rule_id;

endmodule
