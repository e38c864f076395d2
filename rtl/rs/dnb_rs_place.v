// =============================================================================
// dnb_rs_place.v : re-encode table load, checks and placement
// =============================================================================

module dnb_rs_place (
    clk,
    rst_n,
    ms_init_done,
    hu_rs_cmd_valid,
    hu_ue_cmd,
    rs_hu_cmd_ready,
    rs_hu_idle,
    rs_hu_cpl_rule_id,
    rs_fin_flip,
    rs_fin_end,
    rs_fin_placing,
    rs_fin_status,
    rs_fin_reason,
    rs_fin_hard_fault,
    rs_fin_entries,
    rs_fin_moves,
    rs_fin_taken,
    rs_place_ue_req,
    rs_place_first,
    rs_place_rule_id,
    rs_ue_src,
    rs_ue_dst,
    ue_rs_done,
    ue_rs_status,
    ue_rs_hard_fault,
    ue_rs_entries,
    ue_rs_moves,
    ue_rs_free_ipv4,
    ue_rs_free_ipv6,
    ue_rs_free_egress,
    rs_hu_rd_req,
    rs_hu_rd_addr,
    hu_rs_rd_done,
    hu_rs_rd_data,
    hu_rs_rd_err,
    rs_re_req,
    rs_re_we,
    rs_re_copy,
    rs_re_active,
    rs_re_field,
    rs_re_layer,
    rs_re_slot,
    rs_re_lo,
    rs_re_hi,
    rs_re_valid,
    re_hu_ack,
    re_hu_lo,
    re_hu_hi,
    re_hu_valid,
    re_hu_parity_err,
    rs_rt_req,
    rs_rt_addr,
    rt_ue_ack,
    rt_ue_rvalid,
    rt_ue_rdata,
    rt_ue_uncorrectable,
    rs_vec_id,
    rs_vec_set_listed,
    rs_vec_new_version,
    rs_vec_set_placed,
    rs_vec_set_committed,
    rs_vec_listed_bit,
    rs_vec_placed_bit,
    rs_place_walk_load,
    rs_place_walk_clear,
    rs_walk_found,
    rs_walk_index
);

  // Shared constants, only a few of them used here
  // verilator lint_off UNUSEDPARAM
  `include "dnb_params.vh"
  `include "dnb_key_defs.vh"
  `include "dnb_cmd_defs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam FREE_W = 11;
  localparam RECORD_W = 9;
  localparam SLOT_IN_RECORD_W = 5;
  localparam [RECORD_W-1:0] LIST_RECORD = DNB_RE_TABLE_RECORDS;
  localparam [RECORD_W-1:0] LAST_TABLE_RECORD = DNB_RE_TABLE_RECORDS - 1;

  // States
  localparam [4:0] ST_IDLE = 5'd0;
  localparam [4:0] ST_RECORD = 5'd1;
  localparam [4:0] ST_READ = 5'd2;
  localparam [4:0] ST_LOAD = 5'd3;
  localparam [4:0] ST_ENTRY = 5'd4;
  localparam [4:0] ST_RULE = 5'd5;
  localparam [4:0] ST_ENTRY_WORD = 5'd6;
  localparam [4:0] ST_CODE = 5'd7;
  localparam [4:0] ST_COUNT = 5'd8;
  localparam [4:0] ST_SUM = 5'd9;
  localparam [4:0] ST_NEXT = 5'd10;
  localparam [4:0] ST_SWEEP_LOAD = 5'd11;
  localparam [4:0] ST_SWEEP_WAIT = 5'd12;
  localparam [4:0] ST_SWEEP_PICK = 5'd13;
  localparam [4:0] ST_SWEEP_WORD = 5'd14;
  localparam [4:0] ST_FREE = 5'd15;
  localparam [4:0] ST_PLACE = 5'd16;
  localparam [4:0] ST_OP = 5'd17;
  localparam [4:0] ST_END = 5'd18;
  localparam [4:0] ST_FINISH = 5'd19;
  localparam [4:0] ST_PLACE_CHECK = 5'd20;

  // Steps, which decide where a shared read or request state returns to
  localparam [2:0] STEP_LOAD = 3'd0;
  localparam [2:0] STEP_CHECK = 3'd1;
  localparam [2:0] STEP_SWEEP = 3'd2;
  localparam [2:0] STEP_PLACE = 3'd3;

  // ===========================================================================
  // Ports
  // ===========================================================================
  input wire clk;
  input wire rst_n;
  input wire ms_init_done;

  // Command
  input wire hu_rs_cmd_valid;
  input wire [DNB_CMD_W-1:0] hu_ue_cmd;
  output wire rs_hu_cmd_ready;
  output wire rs_hu_idle;
  output reg [DNB_RID_W-1:0] rs_hu_cpl_rule_id;

  // Hand-over to the flip, the passes and the completion
  output wire rs_fin_flip;
  output wire rs_fin_end;
  output wire rs_fin_placing;
  output wire [3:0] rs_fin_status;
  output wire [7:0] rs_fin_reason;
  output wire rs_fin_hard_fault;
  output wire [DNB_RID_W-1:0] rs_fin_entries;
  output wire [15:0] rs_fin_moves;
  input wire rs_fin_taken;

  // Engine PLACE operations
  output wire rs_place_ue_req;
  output wire rs_place_first;
  output wire [DNB_RID_W-1:0] rs_place_rule_id;
  output wire [63:0] rs_ue_src;
  output wire [63:0] rs_ue_dst;
  input wire ue_rs_done;
  input wire [3:0] ue_rs_status;
  input wire ue_rs_hard_fault;
  input wire [DNB_RID_W-1:0] ue_rs_entries;
  input wire [15:0] ue_rs_moves;
  input wire [FREE_W-1:0] ue_rs_free_ipv4;
  input wire [FREE_W-1:0] ue_rs_free_ipv6;
  input wire [FREE_W-1:0] ue_rs_free_egress;

  // Buffer reads
  output wire rs_hu_rd_req;
  output wire [DNB_RE_BUF_W-1:0] rs_hu_rd_addr;
  input wire hu_rs_rd_done;
  input wire [DNB_CMD_W-1:0] hu_rs_rd_data;
  input wire hu_rs_rd_err;

  // Code tables
  output reg rs_re_req;
  output reg rs_re_we;
  output reg rs_re_copy;
  output reg rs_re_active;
  output reg rs_re_field;
  output reg rs_re_layer;
  output reg [DNB_SLOT_AW-1:0] rs_re_slot;
  output reg [DNB_PORT_W-1:0] rs_re_lo;
  output reg [DNB_PORT_W-1:0] rs_re_hi;
  output reg rs_re_valid;
  input wire re_hu_ack;
  input wire [DNB_PORT_W-1:0] re_hu_lo;
  input wire [DNB_PORT_W-1:0] re_hu_hi;
  input wire re_hu_valid;
  input wire re_hu_parity_err;

  // Rule table reads
  output wire rs_rt_req;
  output wire [DNB_RID_W-1:0] rs_rt_addr;
  input wire rt_ue_ack;
  input wire rt_ue_rvalid;
  input wire [DNB_RT_DATA_W-1:0] rt_ue_rdata;
  input wire rt_ue_uncorrectable;

  // Rule vectors
  output wire [DNB_RID_W-1:0] rs_vec_id;
  output wire rs_vec_set_listed;
  output wire rs_vec_new_version;
  output wire rs_vec_set_placed;
  output wire rs_vec_set_committed;
  input wire rs_vec_listed_bit;
  input wire rs_vec_placed_bit;
  output wire rs_place_walk_load;
  output wire rs_place_walk_clear;
  input wire rs_walk_found;
  input wire [DNB_RID_W-1:0] rs_walk_index;

  // ===========================================================================
  // Registers
  // ===========================================================================
  reg [4:0] state;
  reg [2:0] step;

  // Command
  reg [DNB_RE_BUF_W-1:0] buf_addr;
  reg [DNB_RE_LIST_LEN_W-1:0] list_len;

  // Buffer position
  reg [RECORD_W-1:0] record;
  reg [SLOT_IN_RECORD_W-1:0] slot_index;
  reg [1:0] entry_sel;
  reg [DNB_RE_LIST_LEN_W-1:0] entry_num;

  // Rule in work
  reg [DNB_RID_W-1:0] rule_id;
  reg rt_acked;
  reg field_sel;
  reg bank_sel;
  reg from_copy;

  // Results
  reg [DNB_RID_W-1:0] entries;
  reg [15:0] moves;
  reg [3:0] status;
  reg [7:0] reason;
  reg hard_fault;
  reg placing;

  // ===========================================================================
  // Buffer record, list entry and sums
  // ===========================================================================
  wire take = hu_rs_cmd_valid & rs_hu_cmd_ready;
  wire [7:0] cmd_reason;
  wire slot_bad;
  wire [DNB_RID_W-1:0] entry_rule;
  wire [63:0] entry_src;
  wire [63:0] entry_dst;
  wire entry_rsvd;
  wire src_coded;
  wire dst_coded;
  wire [7:0] field_reason;
  wire word_uncorrectable;
  wire word_in_use;
  wire word_version;
  wire word_src_coded;
  wire word_dst_coded;
  wire code_match;
  wire code_same;
  wire more_fields;
  wire count_valid;
  wire over_free;
  wire list_same;

  // Table loads write the idle bank. Checks read the entry of a coded field
  // in the idle bank, and the sweep reads it in the active bank first.
  wire loading = (step == STEP_LOAD);
  wire sweeping = (step == STEP_SWEEP);
  wire active_load = (state == ST_CODE) & re_hu_ack & ~re_hu_parity_err & sweeping & ~bank_sel;
  wire re_active_d;
  wire re_field_d;
  wire re_layer_d;
  wire [DNB_SLOT_AW-1:0] re_slot_d;
  wire [DNB_PORT_W-1:0] re_lo_d;
  wire [DNB_PORT_W-1:0] re_hi_d;
  wire re_valid_d;

  dnb_rs_list u_list (
      .clk                  (clk),
      .rst_n                (rst_n),
      .hu_ue_cmd            (hu_ue_cmd),
      .rs_cmd_take          (take),
      .rs_cmd_reason        (cmd_reason),
      .rs_record_load       ((state == ST_READ) & hu_rs_rd_done),
      .hu_rs_rd_data        (hu_rs_rd_data),
      .rs_record            (record[2:0]),
      .rs_slot_index        (slot_index),
      .rs_slot_step         ((state == ST_LOAD) & ~slot_bad & re_hu_ack),
      .rs_slot_bad          (slot_bad),
      .rs_entry_sel         (entry_sel),
      .rs_entry_rule        (entry_rule),
      .rs_entry_src         (entry_src),
      .rs_entry_dst         (entry_dst),
      .rs_entry_rsvd        (entry_rsvd),
      .rs_entry_src_coded   (src_coded),
      .rs_entry_dst_coded   (dst_coded),
      .rs_field_reason      (field_reason),
      .rs_word_load         ((state == ST_RULE) & rt_acked & rt_ue_rvalid),
      .rt_ue_rdata          (rt_ue_rdata),
      .rt_ue_uncorrectable  (rt_ue_uncorrectable),
      .rs_word_uncorrectable(word_uncorrectable),
      .rs_word_in_use       (word_in_use),
      .rs_word_version      (word_version),
      .rs_word_src_coded    (word_src_coded),
      .rs_word_dst_coded    (word_dst_coded),
      .rs_loading           (loading),
      .rs_sweeping          (sweeping),
      .rs_field_sel         (field_sel),
      .rs_bank_sel          (bank_sel),
      .rs_active_load       (active_load),
      .rs_re_active         (re_active_d),
      .rs_re_field          (re_field_d),
      .rs_re_layer          (re_layer_d),
      .rs_re_slot           (re_slot_d),
      .rs_re_lo             (re_lo_d),
      .rs_re_hi             (re_hi_d),
      .rs_re_valid          (re_valid_d),
      .re_hu_lo             (re_hu_lo),
      .re_hu_hi             (re_hu_hi),
      .re_hu_valid          (re_hu_valid),
      .rs_code_match        (code_match),
      .rs_code_same         (code_same),
      .rs_more_fields       (more_fields),
      .rs_count_start       (state == ST_COUNT),
      .rs_count_valid       (count_valid),
      .rs_sum_add           ((state == ST_SUM) & count_valid),
      .ue_rs_free_ipv4      (ue_rs_free_ipv4),
      .ue_rs_free_ipv6      (ue_rs_free_ipv6),
      .ue_rs_free_egress    (ue_rs_free_egress),
      .rs_over_free         (over_free),
      .rs_crc_first         (state == ST_ENTRY),
      .rs_crc_second        (state == ST_PLACE),
      .rs_list_same         (list_same)
  );

  // ===========================================================================
  // Vectors and walk
  // ===========================================================================
  wire place_op = (state == ST_OP);

  assign rs_vec_id = rule_id;
  assign rs_vec_set_listed = (state == ST_SUM) & count_valid;
  assign rs_vec_new_version = ~word_version;
  assign rs_vec_set_placed = place_op;
  assign rs_vec_set_committed = place_op & ue_rs_done & (ue_rs_status == DNB_CS_OK);
  assign rs_place_walk_load = (state == ST_SWEEP_LOAD);
  assign rs_place_walk_clear = (state == ST_SWEEP_PICK) & rs_walk_found;

  // ===========================================================================
  // Requests
  // ===========================================================================
  assign rs_hu_cmd_ready = (state == ST_IDLE) & ms_init_done;
  assign rs_hu_idle = (state == ST_IDLE);

  assign rs_hu_rd_req = (state == ST_READ);
  assign rs_hu_rd_addr = buf_addr + {{(DNB_RE_BUF_W - RECORD_W - DNB_RE_BUF_ALIGN) {1'b0}},
                                     record, {DNB_RE_BUF_ALIGN{1'b0}}};

  assign rs_rt_req = (state == ST_RULE) & ~rt_acked;
  assign rs_rt_addr = rule_id;

  assign rs_place_ue_req = (state == ST_OP);
  assign rs_place_first = (state == ST_OP) & (entry_num == {DNB_RE_LIST_LEN_W{1'b0}});
  assign rs_place_rule_id = rule_id;
  assign rs_ue_src = entry_src;
  assign rs_ue_dst = entry_dst;

  wire [16:0] moves_sum = {1'b0, moves} + {1'b0, ue_rs_moves};
  wire last_entry = (entry_num + 1'b1 == list_len);
  wire op_failed = ue_rs_status != DNB_CS_OK;

  // The flip follows the last PLACE once both list CRCs agree, or the free
  // check when the list is empty. A refusal before anything was placed ends
  // the command at once.
  assign rs_fin_flip = ((state == ST_NEXT) & last_entry & (step != STEP_CHECK) & list_same) |
      ((state == ST_FREE) & ~over_free & (list_len == {DNB_RE_LIST_LEN_W{1'b0}}));
  assign rs_fin_end = (state == ST_END) | ((state == ST_RECORD) & (status != DNB_CS_OK));
  assign rs_fin_placing = placing;
  assign rs_fin_status = status;
  assign rs_fin_reason = reason;
  assign rs_fin_hard_fault = hard_fault;
  assign rs_fin_entries = entries;
  assign rs_fin_moves = moves;

  // ===========================================================================
  // Code table port register
  // ===========================================================================

  // A table access leaves from registers, which keeps the slot and field
  // decode out of the encoder's read and flip check paths. The request drops
  // for the cycle after each ack, so that the next access carries the address
  // that the ack moved on to.
  wire re_req_d = ((state == ST_LOAD) & ~slot_bad) | (state == ST_CODE);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rs_re_req    <= 1'b0;
      rs_re_we     <= 1'b0;
      rs_re_copy   <= 1'b0;
      rs_re_active <= 1'b0;
      rs_re_field  <= 1'b0;
      rs_re_layer  <= 1'b0;
      rs_re_slot   <= {DNB_SLOT_AW{1'b0}};
      rs_re_lo     <= {DNB_PORT_W{1'b0}};
      rs_re_hi     <= {DNB_PORT_W{1'b0}};
      rs_re_valid  <= 1'b0;
    end else begin
      rs_re_req    <= re_req_d & ~re_hu_ack;
      rs_re_we     <= loading;
      rs_re_copy   <= from_copy;
      rs_re_active <= re_active_d;
      rs_re_field  <= re_field_d;
      rs_re_layer  <= re_layer_d;
      rs_re_slot   <= re_slot_d;
      rs_re_lo     <= re_lo_d;
      rs_re_hi     <= re_hi_d;
      rs_re_valid  <= re_valid_d;
    end
  end

  // ===========================================================================
  // Sequence
  // ===========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state             <= ST_IDLE;
      step              <= STEP_LOAD;
      buf_addr          <= {DNB_RE_BUF_W{1'b0}};
      list_len          <= {DNB_RE_LIST_LEN_W{1'b0}};
      record            <= {RECORD_W{1'b0}};
      slot_index        <= {SLOT_IN_RECORD_W{1'b0}};
      entry_sel         <= 2'd0;
      entry_num         <= {DNB_RE_LIST_LEN_W{1'b0}};
      rule_id           <= {DNB_RID_W{1'b0}};
      rt_acked          <= 1'b0;
      field_sel         <= 1'b0;
      bank_sel          <= 1'b0;
      from_copy         <= 1'b0;
      entries           <= {DNB_RID_W{1'b0}};
      moves             <= 16'd0;
      status            <= DNB_CS_OK;
      reason            <= DNB_CR_NONE;
      hard_fault        <= 1'b0;
      placing           <= 1'b0;
      rs_hu_cpl_rule_id <= {DNB_RID_W{1'b0}};
    end else begin
      case (state)

        // Command hand-over and check 1
        ST_IDLE: begin
          if (take) begin
            state             <= ST_RECORD;
            step              <= STEP_LOAD;
            buf_addr          <= hu_ue_cmd[DNB_CMDF_RE_BUF+:DNB_RE_BUF_W];
            rs_hu_cpl_rule_id <= hu_ue_cmd[DNB_CMDF_RULE_ID+:DNB_RID_W];
            list_len          <= hu_ue_cmd[DNB_CMDF_RE_LIST_LEN+:DNB_RE_LIST_LEN_W];
            status            <= (cmd_reason == DNB_CR_NONE) ? DNB_CS_OK : DNB_CS_MALFORMED;
            reason            <= cmd_reason;
            record            <= {RECORD_W{1'b0}};
            entries           <= {DNB_RID_W{1'b0}};
            moves             <= 16'd0;
            hard_fault        <= 1'b0;
            placing           <= 1'b0;
          end
        end

        ST_RECORD: begin
          state <= (status == DNB_CS_OK) ? ST_READ : ST_FINISH;
        end

        // One 128-byte record of the buffer
        ST_READ: begin
          if (hu_rs_rd_done) begin
            slot_index <= {SLOT_IN_RECORD_W{1'b0}};
            entry_sel  <= 2'd0;
            if (hu_rs_rd_err) begin
              status <= DNB_CS_BUS_ERROR;
              reason <= DNB_CR_NONE;
              state  <= ST_END;
            end else if (step == STEP_LOAD) begin
              state <= ST_LOAD;
            end else if (step == STEP_CHECK) begin
              state <= ST_ENTRY;
            end else begin
              state <= ST_PLACE;
            end
          end
        end

        // Check 2 and the write of one slot into the idle bank
        ST_LOAD: begin
          if (slot_bad) begin
            status <= DNB_CS_MALFORMED;
            reason <= DNB_CR_TABLE_ORDER;
            state  <= ST_END;
          end else if (re_hu_ack) begin
            slot_index <= slot_index + 1'b1;
            if (slot_index == {SLOT_IN_RECORD_W{1'b1}}) begin
              record <= record + 1'b1;
              if (record != LAST_TABLE_RECORD) begin
                state <= ST_READ;
              end else if (list_len == {DNB_RE_LIST_LEN_W{1'b0}}) begin
                step  <= STEP_SWEEP;
                state <= ST_SWEEP_LOAD;
              end else begin
                step      <= STEP_CHECK;
                entry_num <= {DNB_RE_LIST_LEN_W{1'b0}};
                state     <= ST_READ;
              end
            end
          end
        end

        // Check 3 of a list entry
        ST_ENTRY: begin
          rule_id <= entry_rule;
          if (entry_rsvd) begin
            status <= DNB_CS_MALFORMED;
            reason <= DNB_CR_RESERVED;
            state  <= ST_END;
          end else begin
            rt_acked <= 1'b0;
            state    <= ST_RULE;
          end
        end

        // Rule table word
        ST_RULE: begin
          if (rs_rt_req && rt_ue_ack) begin
            rt_acked <= 1'b1;
          end
          if (rt_acked && rt_ue_rvalid) begin
            rt_acked <= 1'b0;
            state    <= sweeping ? ST_SWEEP_WORD : ST_ENTRY_WORD;
          end
        end

        // Checks 4 to 8
        ST_ENTRY_WORD: begin
          field_sel <= ~src_coded;
          bank_sel  <= 1'b1;
          if (word_uncorrectable) begin
            status <= DNB_CS_UNCORRECTABLE;
            reason <= DNB_CR_NONE;
            state  <= ST_END;
          end else if (!word_in_use) begin
            status <= DNB_CS_MALFORMED;
            reason <= DNB_CR_LIST_UNKNOWN;
            state  <= ST_END;
          end else if (rs_vec_listed_bit) begin
            status <= DNB_CS_MALFORMED;
            reason <= DNB_CR_LIST_REPEAT;
            state  <= ST_END;
          end else if (field_reason != DNB_CR_NONE) begin
            status <= DNB_CS_MALFORMED;
            reason <= field_reason;
            state  <= ST_END;
          end else if (src_coded || dst_coded) begin
            state <= ST_CODE;
          end else begin
            state <= ST_COUNT;
          end
        end

        // Check 9 on the new tables, and check 10 on both banks. An entry
        // with a parity error is read again from its backing copy.
        ST_CODE: begin
          if (re_hu_ack) begin
            from_copy <= re_hu_parity_err & ~from_copy;
            if (re_hu_parity_err) begin
              if (from_copy) begin
                status <= DNB_CS_UNCORRECTABLE;
                reason <= DNB_CR_NONE;
                state  <= ST_END;
              end
            end else if (!sweeping) begin
              if (!code_match) begin
                status <= DNB_CS_MALFORMED;
                reason <= DNB_CR_CODE_TABLE;
                state  <= ST_END;
              end else if (more_fields) begin
                field_sel <= 1'b1;
              end else begin
                state <= ST_COUNT;
              end
            end else if (!bank_sel) begin
              bank_sel <= 1'b1;
            end else if (!code_same) begin
              status <= DNB_CS_MALFORMED;
              reason <= DNB_CR_LIST_MISSING;
              state  <= ST_END;
            end else if (more_fields) begin
              field_sel <= 1'b1;
              bank_sel  <= 1'b0;
            end else begin
              state <= ST_SWEEP_WAIT;
            end
          end
        end

        // New entries of the rule, summed per profile
        ST_COUNT: begin
          state <= ST_SUM;
        end

        ST_SUM: begin
          if (count_valid) begin
            state <= ST_NEXT;
          end
        end

        // Next list entry, of the check or of the placement
        ST_NEXT: begin
          entry_num <= entry_num + 1'b1;
          if (last_entry) begin
            if (step == STEP_CHECK) begin
              step  <= STEP_SWEEP;
              state <= ST_SWEEP_LOAD;
            end else if (!list_same) begin
              status <= DNB_CS_MALFORMED;
              reason <= DNB_CR_LIST_CHANGED;
              state  <= ST_END;
            end else begin
              state <= ST_FINISH;
            end
          end else if (entry_sel == 2'd3) begin
            record <= record + 1'b1;
            state  <= ST_READ;
          end else begin
            entry_sel <= entry_sel + 1'b1;
            state     <= (step == STEP_CHECK) ? ST_ENTRY : ST_PLACE;
          end
        end

        // Check 10, every coded rule that is not listed
        ST_SWEEP_LOAD: begin
          state <= ST_SWEEP_WAIT;
        end

        ST_SWEEP_WAIT: begin
          state <= ST_SWEEP_PICK;
        end

        ST_SWEEP_PICK: begin
          if (rs_walk_found) begin
            rule_id  <= rs_walk_index;
            rt_acked <= 1'b0;
            state    <= ST_RULE;
          end else begin
            state <= ST_FREE;
          end
        end

        ST_SWEEP_WORD: begin
          field_sel <= ~word_src_coded;
          bank_sel  <= 1'b0;
          if (word_uncorrectable) begin
            status <= DNB_CS_UNCORRECTABLE;
            reason <= DNB_CR_NONE;
            state  <= ST_END;
          end else if (word_in_use && (word_src_coded || word_dst_coded)) begin
            state <= ST_CODE;
          end else begin
            state <= ST_SWEEP_WAIT;
          end
        end

        // Check 11
        ST_FREE: begin
          if (over_free) begin
            status <= DNB_CS_TABLE_FULL;
            reason <= DNB_CR_NONE;
            state  <= ST_END;
          end else begin
            placing   <= 1'b1;
            step      <= STEP_PLACE;
            record    <= LIST_RECORD;
            entry_num <= {DNB_RE_LIST_LEN_W{1'b0}};
            state     <= (list_len == {DNB_RE_LIST_LEN_W{1'b0}}) ? ST_FINISH : ST_READ;
          end
        end

        // Step 4, one PLACE per list entry
        ST_PLACE: begin
          rule_id <= entry_rule;
          state   <= ST_PLACE_CHECK;
        end

        // Check 15 on the entry. A list changed since the checks could
        // otherwise place a rule that the rollback does not walk.
        ST_PLACE_CHECK: begin
          if (!rs_vec_listed_bit || rs_vec_placed_bit) begin
            status <= DNB_CS_MALFORMED;
            reason <= DNB_CR_LIST_CHANGED;
            state  <= ST_END;
          end else begin
            state <= ST_OP;
          end
        end

        // Engine operation
        ST_OP: begin
          if (ue_rs_done) begin
            hard_fault <= hard_fault | ue_rs_hard_fault;
            moves      <= moves_sum[16] ? 16'hFFFF : moves_sum[15:0];
            if (op_failed) begin
              status <= ue_rs_status;
              reason <= DNB_CR_NONE;
              state  <= ST_END;
            end else begin
              entries <= entries + ue_rs_entries;
              state   <= ST_NEXT;
            end
          end
        end

        // A refusal or failure before the flip
        ST_END: begin
          state <= ST_FINISH;
        end

        // Flip, passes and completion run in dnb_rs_finish
        ST_FINISH: begin
          if (rs_fin_taken) begin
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
