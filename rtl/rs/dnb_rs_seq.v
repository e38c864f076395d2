// =============================================================================
// dnb_rs_seq.v : re-encode sequencer
// =============================================================================

module dnb_rs_seq (
    clk,
    rst_n,
    ms_init_done,
    hu_bank_bind,
    re_phase,
    hu_rs_cmd_valid,
    hu_ue_cmd,
    rs_hu_cmd_ready,
    rs_hu_cpl_valid,
    hu_ue_cpl_ready,
    rs_hu_cpl_status,
    rs_hu_cpl_reason,
    rs_hu_cpl_rule_id,
    rs_hu_cpl_entries,
    rs_hu_cpl_moves,
    rs_hu_hard_fault,
    rs_hu_idle,
    rs_ue_req,
    rs_ue_op,
    rs_ue_rule_id,
    rs_ue_version,
    rs_ue_phase,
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
    ue_rs_rule_upd,
    ue_rs_rule_upd_id,
    ue_rs_rule_upd_coded,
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
    rs_re_flip_req,
    re_hu_flip_done,
    re_hu_flip_ok,
    rs_rt_req,
    rs_rt_addr,
    rt_ue_ack,
    rt_ue_rvalid,
    rt_ue_rdata,
    rt_ue_uncorrectable,
    sc_rs_rule_id,
    rs_sc_listed,
    rs_sc_version
);

  // Shared constants, only a few of them used here
  // verilator lint_off UNUSEDPARAM
  `include "dnb_params.vh"
  `include "dnb_key_defs.vh"
  `include "dnb_cmd_defs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam CNT_W = 10;
  localparam SUM_W = 20;
  localparam FREE_W = 11;
  localparam RECORD_W = 9;
  localparam SLOT_IN_RECORD_W = 5;
  localparam DRAIN_W = 5;
  localparam [RECORD_W-1:0] LIST_RECORD = DNB_RE_TABLE_RECORDS;
  localparam [RECORD_W-1:0] LAST_TABLE_RECORD = DNB_RE_TABLE_RECORDS - 1;
  localparam [DRAIN_W-1:0] DRAIN = DNB_DRAIN_CYCLES;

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
  localparam [4:0] ST_OP_GAP = 5'd18;
  localparam [4:0] ST_FLIP = 5'd19;
  localparam [4:0] ST_DRAIN = 5'd20;
  localparam [4:0] ST_PASS_LOAD = 5'd21;
  localparam [4:0] ST_PASS_WAIT = 5'd22;
  localparam [4:0] ST_PASS_PICK = 5'd23;
  localparam [4:0] ST_END = 5'd24;
  localparam [4:0] ST_DONE = 5'd25;
  localparam [4:0] ST_CPL_WAIT = 5'd26;
  localparam [4:0] ST_CPL = 5'd27;

  // Steps, which decide where a shared read or request state returns to
  localparam [2:0] STEP_LOAD = 3'd0;
  localparam [2:0] STEP_CHECK = 3'd1;
  localparam [2:0] STEP_SWEEP = 3'd2;
  localparam [2:0] STEP_PLACE = 3'd3;
  localparam [2:0] STEP_PASS = 3'd4;

  // Passes over the vectors after the flip and in a rollback
  localparam [1:0] PASS_RETIRE_OLD = 2'd0;
  localparam [1:0] PASS_SETTLE = 2'd1;
  localparam [1:0] PASS_RETIRE_NEW = 2'd2;
  localparam [1:0] PASS_UNPIN_OLD = 2'd3;

  // Walk sources of dnb_rs_vec
  localparam [1:0] WALK_UNLISTED = 2'd0;
  localparam [1:0] WALK_LISTED = 2'd1;
  localparam [1:0] WALK_COMMITTED = 2'd2;
  localparam [1:0] WALK_PLACED = 2'd3;

  // ===========================================================================
  // Ports
  // ===========================================================================
  input wire clk;
  input wire rst_n;

  // Top level
  input wire ms_init_done;
  // The engine applies the binding to its free counts, so the sequencer
  // needs none of it
  // verilator lint_off UNUSEDSIGNAL
  input wire [2*DNB_BANKS-1:0] hu_bank_bind;
  // verilator lint_on UNUSEDSIGNAL
  input wire re_phase;

  // Command and completion
  input wire hu_rs_cmd_valid;
  input wire [DNB_CMD_W-1:0] hu_ue_cmd;
  output wire rs_hu_cmd_ready;
  output wire rs_hu_cpl_valid;
  input wire hu_ue_cpl_ready;
  output reg [3:0] rs_hu_cpl_status;
  output reg [7:0] rs_hu_cpl_reason;
  output reg [DNB_RID_W-1:0] rs_hu_cpl_rule_id;
  output reg [DNB_RID_W-1:0] rs_hu_cpl_entries;
  output reg [15:0] rs_hu_cpl_moves;
  output wire rs_hu_hard_fault;
  output wire rs_hu_idle;

  // Engine service operations
  output wire rs_ue_req;
  output reg [1:0] rs_ue_op;
  output wire [DNB_RID_W-1:0] rs_ue_rule_id;
  output wire rs_ue_version;
  output wire rs_ue_phase;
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
  input wire ue_rs_rule_upd;
  input wire [DNB_RID_W-1:0] ue_rs_rule_upd_id;
  input wire ue_rs_rule_upd_coded;

  // Buffer reads
  output wire rs_hu_rd_req;
  output wire [DNB_RE_BUF_W-1:0] rs_hu_rd_addr;
  input wire hu_rs_rd_done;
  input wire [DNB_CMD_W-1:0] hu_rs_rd_data;
  input wire hu_rs_rd_err;

  // Code tables
  output wire rs_re_req;
  output wire rs_re_we;
  output wire rs_re_copy;
  output wire rs_re_active;
  output wire rs_re_field;
  output wire rs_re_layer;
  output wire [DNB_SLOT_AW-1:0] rs_re_slot;
  output wire [DNB_PORT_W-1:0] rs_re_lo;
  output wire [DNB_PORT_W-1:0] rs_re_hi;
  output wire rs_re_valid;
  input wire re_hu_ack;
  input wire [DNB_PORT_W-1:0] re_hu_lo;
  input wire [DNB_PORT_W-1:0] re_hu_hi;
  input wire re_hu_valid;
  input wire re_hu_parity_err;
  output wire rs_re_flip_req;
  input wire re_hu_flip_done;
  input wire re_hu_flip_ok;

  // Rule table reads
  output wire rs_rt_req;
  output wire [DNB_RID_W-1:0] rs_rt_addr;
  input wire rt_ue_ack;
  input wire rt_ue_rvalid;
  // Only the live fields are read
  // verilator lint_off UNUSEDSIGNAL
  input wire [DNB_RT_DATA_W-1:0] rt_ue_rdata;
  // verilator lint_on UNUSEDSIGNAL
  input wire rt_ue_uncorrectable;

  // Scrubber
  input wire [DNB_RID_W-1:0] sc_rs_rule_id;
  output wire rs_sc_listed;
  output wire rs_sc_version;

  // ===========================================================================
  // Registers
  // ===========================================================================
  reg [4:0] state;
  reg [2:0] step;
  reg [1:0] pass;

  // Command
  reg [DNB_RE_BUF_W-1:0] buf_addr;
  reg [4*DNB_RE_COUNT_W-1:0] layer_counts;
  reg [DNB_RE_LIST_LEN_W-1:0] list_len;

  // Buffer position
  reg [RECORD_W-1:0] record;
  reg [DNB_CMD_W-1:0] record_data;
  reg [SLOT_IN_RECORD_W-1:0] slot_index;
  reg [DNB_PORT_W-1:0] prev_hi;
  reg [1:0] entry_sel;
  reg [DNB_RE_LIST_LEN_W-1:0] entry_num;

  // Rule in work
  reg [DNB_RID_W-1:0] rule_id;
  reg rule_version;
  reg word_uncorrectable;
  reg word_in_use;
  reg word_version;
  reg [DNB_PROF_W-1:0] word_profile;
  reg [DNB_RTF_W-1:0] word_src;
  reg [DNB_RTF_W-1:0] word_dst;
  reg rt_acked;
  reg field_sel;
  reg bank_sel;
  reg active_valid;
  reg [DNB_PORT_W-1:0] active_lo;
  reg [DNB_PORT_W-1:0] active_hi;
  reg from_copy;
  reg settle_next;

  // Results
  reg [SUM_W-1:0] sum_ipv4;
  reg [SUM_W-1:0] sum_ipv6;
  reg [SUM_W-1:0] sum_egress;
  reg [DNB_RID_W-1:0] entries;
  reg [15:0] moves;
  reg [3:0] status;
  reg [7:0] reason;
  reg hard_fault;
  reg placing;
  reg flipped;
  reg [DRAIN_W-1:0] drain;

  // ===========================================================================
  // Record checks and the list entry in work
  // ===========================================================================
  wire [7:0] cmd_reason;
  wire [4*DNB_RE_COUNT_W-1:0] cmd_counts = {
    hu_ue_cmd[DNB_CMDF_RE_COUNT+24+:DNB_RE_COUNT_W],
    hu_ue_cmd[DNB_CMDF_RE_COUNT+16+:DNB_RE_COUNT_W],
    hu_ue_cmd[DNB_CMDF_RE_COUNT+8+:DNB_RE_COUNT_W],
    hu_ue_cmd[DNB_CMDF_RE_COUNT+:DNB_RE_COUNT_W]
  };
  wire [DNB_RE_ENTRY_W-1:0] entry = record_data[entry_sel*DNB_RE_ENTRY_W+:DNB_RE_ENTRY_W];
  wire [63:0] entry_src = entry[DNB_REL_SRC+:64];
  wire [63:0] entry_dst = entry[DNB_REL_DST+:64];
  wire [DNB_RID_W-1:0] entry_rule = entry[DNB_REL_RULE_ID+:DNB_RID_W];
  wire entry_rsvd;
  wire [7:0] field_reason;

  // Table slot in work
  wire [1:0] slot_table = record[2:1];
  wire [DNB_SLOT_AW-1:0] slot_number = {record[0], slot_index};
  wire [DNB_RE_COUNT_W-1:0] slot_count = layer_counts[slot_table*DNB_RE_COUNT_W+:DNB_RE_COUNT_W];
  wire slot_valid = {1'b0, slot_number} < slot_count;
  wire [DNB_RE_SLOT_BITS-1:0] slot_word = record_data[slot_index*DNB_RE_SLOT_BITS+:DNB_RE_SLOT_BITS];
  wire [DNB_PORT_W-1:0] slot_lo = slot_valid ? slot_word[0+:DNB_PORT_W] : {DNB_PORT_W{1'b0}};
  wire [DNB_PORT_W-1:0] slot_hi = slot_valid ? slot_word[DNB_PORT_W+:DNB_PORT_W] : {DNB_PORT_W{1'b0}};
  wire slot_bad;

  dnb_rs_check u_check (
      .hu_ue_cmd       (hu_ue_cmd),
      .rs_cmd_reason   (cmd_reason),
      .rs_slot_valid   (slot_valid),
      .rs_slot_first   (slot_number == {DNB_SLOT_AW{1'b0}}),
      .rs_slot_lo      (slot_lo),
      .rs_slot_hi      (slot_hi),
      .rs_slot_prev_hi (prev_hi),
      .rs_slot_bad     (slot_bad),
      .rs_entry        (entry),
      .rs_entry_profile(word_profile),
      .rs_entry_rsvd   (entry_rsvd),
      .rs_field_reason (field_reason)
  );

  // Port fields of the entry, and of the rule table word in the sweep. Codes
  // run from 1 to 64, so a code's slot is its low six bits less one.
  wire src_coded = entry_src[DNB_PF_MODE+:2] == DNB_PM_CODED;
  wire dst_coded = entry_dst[DNB_PF_MODE+:2] == DNB_PM_CODED;
  wire [63:0] entry_field = field_sel ? entry_dst : entry_src;
  wire [DNB_SLOT_AW-1:0] entry_slot = entry_field[DNB_PF_CODE+:DNB_SLOT_AW] - 1'b1;

  wire word_src_coded = word_src[DNB_RTF_MODE+:2] == DNB_PM_CODED;
  wire word_dst_coded = word_dst[DNB_RTF_MODE+:2] == DNB_PM_CODED;
  wire [DNB_RTF_W-1:0] word_field = field_sel ? word_dst : word_src;
  wire [DNB_SLOT_AW-1:0] word_slot = word_field[DNB_RTF_CODE+:DNB_SLOT_AW] - 1'b1;

  // ===========================================================================
  // Vectors and walk
  // ===========================================================================
  wire listed_bit;
  wire walk_found;
  wire [DNB_RID_W-1:0] walk_index;
  wire walk_version;
  wire count_valid;
  wire [CNT_W-1:0] count;
  reg [1:0] walk_source;

  always @(*) begin
    if (state == ST_SWEEP_LOAD) begin
      walk_source = WALK_UNLISTED;
    end else begin
      case (pass)
        PASS_RETIRE_OLD: walk_source = WALK_LISTED;
        PASS_SETTLE:     walk_source = WALK_LISTED;
        PASS_RETIRE_NEW: walk_source = WALK_COMMITTED;
        default:         walk_source = WALK_PLACED;
      endcase
    end
  end

  wire place_op = (state == ST_OP) & (step == STEP_PLACE);

  dnb_rs_vec u_vec (
      .clk                 (clk),
      .rst_n               (rst_n),
      .rs_vec_id           (rule_id),
      .rs_vec_set_listed   ((state == ST_SUM) & count_valid),
      .rs_vec_new_version  (~word_version),
      .rs_vec_set_placed   (place_op),
      .rs_vec_set_committed(place_op & ue_rs_done & (ue_rs_status == DNB_CS_OK)),
      .rs_vec_clear        (state == ST_DONE),
      .rs_vec_listed_bit   (listed_bit),
      .ue_rs_rule_upd      (ue_rs_rule_upd),
      .ue_rs_rule_upd_id   (ue_rs_rule_upd_id),
      .ue_rs_rule_upd_coded(ue_rs_rule_upd_coded),
      .rs_walk_load        ((state == ST_SWEEP_LOAD) | (state == ST_PASS_LOAD)),
      .rs_walk_source      (walk_source),
      .rs_walk_clear       (((state == ST_SWEEP_PICK) | (state == ST_PASS_PICK)) & walk_found),
      .rs_walk_found       (walk_found),
      .rs_walk_index       (walk_index),
      .rs_walk_version     (walk_version),
      .sc_rs_rule_id       (sc_rs_rule_id),
      .rs_sc_listed        (rs_sc_listed),
      .rs_sc_version       (rs_sc_version)
  );

  // ===========================================================================
  // Expansion counts of the listed rules
  // ===========================================================================
  // verilator lint_off PINCONNECTEMPTY
  dnb_ue_expand #(
      .PORT_W(DNB_PORT_W)
  ) u_expand (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (state == ST_COUNT),
      .src_lo     (entry_src[DNB_PF_LO+:DNB_PORT_W]),
      .src_hi     (entry_src[DNB_PF_HI+:DNB_PORT_W]),
      .dst_lo     (entry_dst[DNB_PF_LO+:DNB_PORT_W]),
      .dst_hi     (entry_dst[DNB_PF_HI+:DNB_PORT_W]),
      .src_range  (entry_src[DNB_PF_MODE+:2] == DNB_PM_RANGE),
      .dst_range  (entry_dst[DNB_PF_MODE+:2] == DNB_PM_RANGE),
      .count_valid(count_valid),
      .src_count  (),
      .dst_count  (),
      .count      (count),
      .pfx_valid  (),
      .src_value  (),
      .src_mask   (),
      .dst_value  (),
      .dst_mask   (),
      .pfx_last   (),
      .next       (1'b0)
  );
  // verilator lint_on PINCONNECTEMPTY

  // ===========================================================================
  // Requests
  // ===========================================================================
  wire take = hu_rs_cmd_valid & rs_hu_cmd_ready;
  wire posted = rs_hu_cpl_valid & hu_ue_cpl_ready;

  assign rs_hu_cmd_ready = (state == ST_IDLE) & ms_init_done;
  assign rs_hu_idle = (state == ST_IDLE);
  assign rs_hu_cpl_valid = (state == ST_CPL);
  assign rs_hu_hard_fault = posted & hard_fault;

  assign rs_hu_rd_req = (state == ST_READ);
  assign rs_hu_rd_addr = buf_addr + {{(DNB_RE_BUF_W - RECORD_W - DNB_RE_BUF_ALIGN) {1'b0}},
                                     record, {DNB_RE_BUF_ALIGN{1'b0}}};

  assign rs_rt_req = (state == ST_RULE) & ~rt_acked;
  assign rs_rt_addr = rule_id;

  assign rs_ue_req = (state == ST_OP);
  assign rs_ue_rule_id = rule_id;
  assign rs_ue_version = rule_version;
  assign rs_ue_phase = re_phase;
  assign rs_ue_src = entry_src;
  assign rs_ue_dst = entry_dst;

  always @(*) begin
    if (step == STEP_PLACE) begin
      rs_ue_op = DNB_RS_OP_PLACE;
    end else if (pass == PASS_RETIRE_OLD || pass == PASS_RETIRE_NEW) begin
      rs_ue_op = DNB_RS_OP_RETIRE;
    end else if (pass == PASS_SETTLE && settle_next) begin
      rs_ue_op = DNB_RS_OP_SETTLE;
    end else begin
      rs_ue_op = DNB_RS_OP_UNPIN;
    end
  end

  assign rs_re_flip_req = (state == ST_FLIP);

  // Table loads write the idle bank. Checks read the entry of a coded field
  // in the idle bank, and the sweep reads it in the active bank first.
  wire loading = (step == STEP_LOAD);
  wire sweeping = (step == STEP_SWEEP);

  assign rs_re_req = ((state == ST_LOAD) & ~slot_bad) | (state == ST_CODE);
  assign rs_re_we = loading;
  assign rs_re_copy = from_copy;
  assign rs_re_active = sweeping & ~bank_sel;
  assign rs_re_field = loading ? slot_table[1] : field_sel;
  assign rs_re_layer = loading ? slot_table[0] :
      (sweeping ? word_field[DNB_RTF_LAYER] : entry_field[DNB_PF_LAYER]);
  assign rs_re_slot = loading ? slot_number : (sweeping ? word_slot : entry_slot);
  assign rs_re_lo = slot_lo;
  assign rs_re_hi = slot_hi;
  assign rs_re_valid = slot_valid;

  // ===========================================================================
  // Checks on read data
  // ===========================================================================
  wire code_match = re_hu_valid & (re_hu_lo == entry_field[DNB_PF_LO+:DNB_PORT_W])
                  & (re_hu_hi == entry_field[DNB_PF_HI+:DNB_PORT_W]);
  wire code_same = (re_hu_valid == active_valid) & (re_hu_lo == active_lo)
                 & (re_hu_hi == active_hi);
  wire more_fields = ~field_sel & (sweeping ? word_dst_coded : dst_coded);

  wire [SUM_W-1:0] count_wide = {{(SUM_W - CNT_W) {1'b0}}, count};
  wire over_ipv4 = sum_ipv4 > {{(SUM_W - FREE_W) {1'b0}}, ue_rs_free_ipv4};
  wire over_ipv6 = sum_ipv6 > {{(SUM_W - FREE_W) {1'b0}}, ue_rs_free_ipv6};
  wire over_egress = sum_egress > {{(SUM_W - FREE_W) {1'b0}}, ue_rs_free_egress};

  wire [16:0] moves_sum = {1'b0, moves} + {1'b0, ue_rs_moves};
  wire last_entry = (entry_num + 1'b1 == list_len);
  wire op_failed = ue_rs_status != DNB_CS_OK;

  // ===========================================================================
  // Sequence
  // ===========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state              <= ST_IDLE;
      step               <= STEP_LOAD;
      pass               <= PASS_RETIRE_OLD;
      buf_addr           <= {DNB_RE_BUF_W{1'b0}};
      layer_counts       <= {4 * DNB_RE_COUNT_W{1'b0}};
      list_len           <= {DNB_RE_LIST_LEN_W{1'b0}};
      record             <= {RECORD_W{1'b0}};
      record_data        <= {DNB_CMD_W{1'b0}};
      slot_index         <= {SLOT_IN_RECORD_W{1'b0}};
      prev_hi            <= {DNB_PORT_W{1'b0}};
      entry_sel          <= 2'd0;
      entry_num          <= {DNB_RE_LIST_LEN_W{1'b0}};
      rule_id            <= {DNB_RID_W{1'b0}};
      rule_version       <= 1'b0;
      word_uncorrectable <= 1'b0;
      word_in_use        <= 1'b0;
      word_version       <= 1'b0;
      word_profile       <= {DNB_PROF_W{1'b0}};
      word_src           <= {DNB_RTF_W{1'b0}};
      word_dst           <= {DNB_RTF_W{1'b0}};
      rt_acked           <= 1'b0;
      field_sel          <= 1'b0;
      bank_sel           <= 1'b0;
      active_valid       <= 1'b0;
      active_lo          <= {DNB_PORT_W{1'b0}};
      active_hi          <= {DNB_PORT_W{1'b0}};
      from_copy          <= 1'b0;
      settle_next        <= 1'b0;
      sum_ipv4           <= {SUM_W{1'b0}};
      sum_ipv6           <= {SUM_W{1'b0}};
      sum_egress         <= {SUM_W{1'b0}};
      entries            <= {DNB_RID_W{1'b0}};
      moves              <= 16'd0;
      status             <= DNB_CS_OK;
      reason             <= DNB_CR_NONE;
      hard_fault         <= 1'b0;
      placing            <= 1'b0;
      flipped            <= 1'b0;
      drain              <= {DRAIN_W{1'b0}};
      rs_hu_cpl_status   <= DNB_CS_OK;
      rs_hu_cpl_reason   <= DNB_CR_NONE;
      rs_hu_cpl_entries  <= {DNB_RID_W{1'b0}};
      rs_hu_cpl_rule_id  <= {DNB_RID_W{1'b0}};
      rs_hu_cpl_moves    <= 16'd0;
    end else begin

      if (drain != {DRAIN_W{1'b0}}) begin
        drain <= drain - 1'b1;
      end

      case (state)

        // Command hand-over and check 1
        ST_IDLE: begin
          if (take) begin
            state        <= ST_RECORD;
            step         <= STEP_LOAD;
            buf_addr     <= hu_ue_cmd[DNB_CMDF_RE_BUF+:DNB_RE_BUF_W];
            rs_hu_cpl_rule_id <= hu_ue_cmd[DNB_CMDF_RULE_ID+:DNB_RID_W];
            layer_counts <= cmd_counts;
            list_len     <= hu_ue_cmd[DNB_CMDF_RE_LIST_LEN+:DNB_RE_LIST_LEN_W];
            status       <= (cmd_reason == DNB_CR_NONE) ? DNB_CS_OK : DNB_CS_MALFORMED;
            reason       <= cmd_reason;
            record       <= {RECORD_W{1'b0}};
            sum_ipv4     <= {SUM_W{1'b0}};
            sum_ipv6     <= {SUM_W{1'b0}};
            sum_egress   <= {SUM_W{1'b0}};
            entries      <= {DNB_RID_W{1'b0}};
            moves        <= 16'd0;
            hard_fault   <= 1'b0;
            placing      <= 1'b0;
            flipped      <= 1'b0;
          end
        end

        ST_RECORD: begin
          state <= (status == DNB_CS_OK) ? ST_READ : ST_DONE;
        end

        // One 128-byte record of the buffer
        ST_READ: begin
          if (hu_rs_rd_done) begin
            record_data <= hu_rs_rd_data;
            slot_index  <= {SLOT_IN_RECORD_W{1'b0}};
            entry_sel   <= 2'd0;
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
            prev_hi    <= slot_hi;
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
            rt_acked           <= 1'b0;
            word_uncorrectable <= rt_ue_uncorrectable;
            word_in_use        <= rt_ue_rdata[DNB_RT_IN_USE];
            word_version       <= rt_ue_rdata[DNB_RT_VERSION];
            word_profile       <= rt_ue_rdata[DNB_RT_PROFILE+:DNB_PROF_W];
            word_src           <= rt_ue_rdata[DNB_RT_SRC+:DNB_RTF_W];
            word_dst           <= rt_ue_rdata[DNB_RT_DST+:DNB_RTF_W];
            state              <= sweeping ? ST_SWEEP_WORD : ST_ENTRY_WORD;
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
          end else if (listed_bit) begin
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
              bank_sel     <= 1'b1;
              active_valid <= re_hu_valid;
              active_lo    <= re_hu_lo;
              active_hi    <= re_hu_hi;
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
            case (word_profile)
              DNB_PROF_IPV4:   sum_ipv4 <= sum_ipv4 + count_wide;
              DNB_PROF_IPV6:   sum_ipv6 <= sum_ipv6 + count_wide;
              DNB_PROF_EGRESS: sum_egress <= sum_egress + count_wide;
              default:         ;
            endcase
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
            end else begin
              state <= ST_FLIP;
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
          if (walk_found) begin
            rule_id  <= walk_index;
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
          if (over_ipv4 || over_ipv6 || over_egress) begin
            status <= DNB_CS_TABLE_FULL;
            reason <= DNB_CR_NONE;
            state  <= ST_END;
          end else begin
            placing   <= 1'b1;
            step      <= STEP_PLACE;
            record    <= LIST_RECORD;
            entry_num <= {DNB_RE_LIST_LEN_W{1'b0}};
            state     <= (list_len == {DNB_RE_LIST_LEN_W{1'b0}}) ? ST_FLIP : ST_READ;
          end
        end

        // Step 4, one PLACE per list entry
        ST_PLACE: begin
          rule_id      <= entry_rule;
          rule_version <= 1'b0;
          state        <= ST_OP;
        end

        // Engine operation
        ST_OP: begin
          if (ue_rs_done) begin
            hard_fault <= hard_fault | ue_rs_hard_fault;
            if (step == STEP_PLACE) begin
              moves <= moves_sum[16] ? 16'hFFFF : moves_sum[15:0];
              if (op_failed) begin
                status <= ue_rs_status;
                reason <= DNB_CR_NONE;
                state  <= ST_END;
              end else begin
                entries <= entries + ue_rs_entries;
                state   <= ST_NEXT;
              end
            end else begin
              if (op_failed && status == DNB_CS_OK) begin
                status <= DNB_CS_UNCORRECTABLE;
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
              status <= DNB_CS_UNCORRECTABLE;
              reason <= DNB_CR_NONE;
              state  <= ST_END;
            end
          end
        end

        ST_DRAIN: begin
          if (drain == {DRAIN_W{1'b0}}) begin
            step  <= STEP_PASS;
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
          if (walk_found) begin
            rule_id      <= walk_index;
            rule_version <= walk_version ^ ((pass == PASS_RETIRE_OLD) | (pass == PASS_UNPIN_OLD));
            state        <= ST_OP;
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

        // A failure before the flip rolls back what step 4 placed
        ST_END: begin
          if (placing) begin
            step  <= STEP_PASS;
            pass  <= PASS_RETIRE_NEW;
            state <= ST_PASS_LOAD;
          end else begin
            state <= ST_DONE;
          end
        end

        // Completion, once the keys that could match old entries have left
        ST_DONE: begin
          rs_hu_cpl_status  <= status;
          rs_hu_cpl_reason  <= reason;
          rs_hu_cpl_entries <= flipped ? entries : {DNB_RID_W{1'b0}};
          rs_hu_cpl_moves   <= moves;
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
