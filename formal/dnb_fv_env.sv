// =============================================================================
// dnb_fv_env.sv : engine, array, scheduler and stores at proof size
// =============================================================================

module dnb_fv_env #(
    parameter int STIM_W       = 96,
    parameter bit FREE_START   = 1'b0,
    parameter bit SHADOW_MODEL = 1'b0
) (
    input logic              clk,
    input logic              rst_n,
    input logic [STIM_W-1:0] stim
);

  `include "dnb_params.vh"
  `include "dnb_entry_defs.vh"
  `include "dnb_key_defs.vh"
  `include "dnb_cmd_defs.vh"

  // ===========================================================================
  // Proof size
  // ===========================================================================
  localparam int BANKS = 2;
  localparam int ROWS = 4;
  localparam int KEY_W = 48;
  localparam int PORT_W = 8;
  localparam int ENTRIES = BANKS * ROWS;
  localparam int AW = $clog2(ENTRIES);
  localparam int VALUE_W = 2 * KEY_W;
  localparam int CONTENT_W = 2 * KEY_W + DNB_PRI_W + DNB_RID_W + 1;

  // Rule IDs 0 to 3 and priorities 0 to 3
  localparam int RULES = 4;
  localparam int RULE_AW = 2;
  localparam int PRI_USED = 2;

  // Key bits outside the port, code and phase fields, in each half
  localparam int FREE_LO = 45;
  localparam int FREE_HI = 93;
  localparam int FREE_BITS = 3;

  // Longest wait of a counter clear
  localparam int STALL_MAX = 15;

  // ===========================================================================
  // Stimulus fields
  // ===========================================================================
  // The prover leaves the stimulus free and the simulation drives it at
  // random. Records are built from it below and need no assumptions.
  wire                 pick_valid = stim[0];
  wire [          1:0] pick_opcode = stim[2:1];
  wire [          1:0] pick_profile = stim[4:3];
  wire [  RULE_AW-1:0] pick_rule = stim[6:5];
  wire [ PRI_USED-1:0] pick_priority = stim[8:7];
  wire [         20:0] pick_src = stim[29:9];
  wire [         20:0] pick_dst = stim[50:30];
  wire [2*FREE_BITS-1:0] pick_value = stim[56:51];
  wire [2*FREE_BITS-1:0] pick_mask = stim[62:57];
  wire [   PORT_W-1:0] pick_code_lo = stim[70:63];
  wire [   PORT_W-1:0] pick_code_hi = stim[78:71];
  wire                 pick_code_valid = stim[79];
  wire                 pick_code_parity = stim[80];
  wire                 pick_rt_go = stim[81];
  wire                 pick_hc_go = stim[82];
  wire                 pick_cpl_ready = stim[83];
  wire [          3:0] pick_bind = stim[87:84];

  // verilator lint_off UNUSEDSIGNAL
  wire [STIM_W-1:0] stim_unused = stim;
  // verilator lint_on UNUSEDSIGNAL

  // ===========================================================================
  // Bank binding, fixed after reset
  // ===========================================================================
  // An IPv6 code on one bank of the pair only is illegal, so it becomes IPv4.
  logic [      3:0] bind_q;
  logic             bind_set_q;
  logic [      3:0] bind_legal;

  always_comb begin
    bind_legal = pick_bind;
    if ((pick_bind[1:0] == DNB_BIND_IPV6) != (pick_bind[3:2] == DNB_BIND_IPV6)) begin
      if (pick_bind[1:0] == DNB_BIND_IPV6) bind_legal[1:0] = DNB_BIND_IPV4;
      if (pick_bind[3:2] == DNB_BIND_IPV6) bind_legal[3:2] = DNB_BIND_IPV4;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bind_q     <= 4'd0;
      bind_set_q <= 1'b0;
    end else if (!bind_set_q) begin
      bind_q     <= bind_legal;
      bind_set_q <= 1'b1;
    end
  end

  // Both banks of a pair or neither are bound to IPv6
  wire bind_ok = (bind_q[1:0] == DNB_BIND_IPV6) == (bind_q[3:2] == DNB_BIND_IPV6);

  // ===========================================================================
  // Command record
  // ===========================================================================
  logic [DNB_CMD_W-1:0] cmd_record;

  function automatic logic [63:0] port_field(input logic [20:0] pick);
    logic [63:0] field;
    field = 64'd0;
    field[DNB_PF_LO+:PORT_W] = pick[7:0];
    field[DNB_PF_HI+:PORT_W] = pick[15:8];
    field[DNB_PF_MODE+:2] = pick[17:16];
    field[DNB_PF_LAYER] = pick[18];
    field[DNB_PF_CODE+:2] = pick[20:19];
    return field;
  endfunction

  always_comb begin
    cmd_record = '0;
    case (pick_opcode)
      2'd0: cmd_record[DNB_CMDF_OPCODE+:4] = DNB_CMD_INSERT;
      2'd1: cmd_record[DNB_CMDF_OPCODE+:4] = DNB_CMD_DELETE;
      2'd2: cmd_record[DNB_CMDF_OPCODE+:4] = DNB_CMD_MODIFY;
      default: cmd_record[DNB_CMDF_OPCODE+:4] = DNB_CMD_REENCODE;
    endcase
    cmd_record[DNB_CMDF_PROFILE+:2] = pick_profile;
    cmd_record[DNB_CMDF_RULE_ID+:RULE_AW] = pick_rule;
    cmd_record[DNB_CMDF_PRIORITY+:PRI_USED] = pick_priority;
    cmd_record[DNB_CMDF_SRC_FIELD+:64] = port_field(pick_src);
    cmd_record[DNB_CMDF_DST_FIELD+:64] = port_field(pick_dst);
    cmd_record[DNB_CMDF_VALUE+FREE_LO+:FREE_BITS] = pick_value[0+:FREE_BITS];
    cmd_record[DNB_CMDF_VALUE+FREE_HI+:FREE_BITS] = pick_value[FREE_BITS+:FREE_BITS];
    cmd_record[DNB_CMDF_MASK+FREE_LO+:FREE_BITS] = pick_mask[0+:FREE_BITS];
    cmd_record[DNB_CMDF_MASK+FREE_HI+:FREE_BITS] = pick_mask[FREE_BITS+:FREE_BITS];
  end

  // ===========================================================================
  // Nets
  // ===========================================================================
  logic                   ms_init_done;
  logic [            9:0] ms_slot_vec;
  logic                   ue_hu_cmd_ready;
  logic                   ue_hu_cpl_valid;
  logic [            3:0] ue_hu_cpl_status;
  logic [            7:0] ue_hu_cpl_reason;
  logic [  DNB_RID_W-1:0] ue_hu_cpl_rule_id;
  logic [            9:0] ue_hu_cpl_entries;
  logic [           15:0] ue_hu_cpl_moves;
  logic                   ue_hu_hard_fault;
  logic                   ue_hu_idle;

  logic                   ue_ms_req;
  logic [   DNB_OP_W-1:0] ue_ms_op;
  logic [         AW-1:0] ue_ms_row;
  logic [         AW-1:0] ue_ms_src_row;
  logic [    VALUE_W-1:0] ue_ms_value;
  logic [    VALUE_W-1:0] ue_ms_mask;
  logic [  DNB_PRI_W-1:0] ue_ms_priority;
  logic [  DNB_RID_W-1:0] ue_ms_rule_id;
  logic                   ue_ms_version;
  logic                   ue_ms_poison;
  logic [DNB_STATE_W-1:0] ue_ms_state;
  logic [      BANKS-1:0] ue_ms_bank_en;
  logic                   ue_ms_pair;
  logic                   ms_ue_gnt;
  logic                   ms_ue_rsp_valid;

  logic [   DNB_OP_W-1:0] ms_ta_op;
  logic [DNB_ENTRY_AW-1:0] ms_ta_row;
  logic [DNB_ENTRY_AW-1:0] ms_ta_src_row;
  logic [    VALUE_W-1:0] ms_ta_value;
  logic [    VALUE_W-1:0] ms_ta_mask;
  logic [  DNB_PRI_W-1:0] ms_ta_priority;
  logic [  DNB_RID_W-1:0] ms_ta_rule_id;
  logic                   ms_ta_version;
  logic                   ms_ta_poison;
  logic [DNB_STATE_W-1:0] ms_ta_state;
  logic [      BANKS-1:0] ms_ta_bank_en;
  logic                   ms_ta_pair;
  logic [    VALUE_W-1:0] ms_ta_ovl_one;
  logic [    VALUE_W-1:0] ms_ta_ovl_zero;
  logic [      BANKS-1:0] ms_ta_ovl_bank;

  logic [    ENTRIES-1:0] ta_ovl_hit;
  logic [    ENTRIES-1:0] ta_ovl_prec;
  logic                   ta_ovl_err;
  logic                   ta_err_any;
  logic [    ENTRIES-1:0] ta_row_free;
  logic [ENTRIES*DNB_RID_W-1:0] ta_row_rule_id;
  logic [    ENTRIES-1:0] ta_row_version;
  logic [    ENTRIES-1:0] ta_row_error;
  logic [ENTRIES*DNB_STATE_W-1:0] ta_row_state;

  logic                   ue_ss_req;
  logic                   ue_ss_we;
  logic [         AW-1:0] ue_ss_addr;
  logic [  CONTENT_W-1:0] ue_ss_wdata;
  logic                   ss_ue_ack;
  logic                   ss_ue_rvalid;
  logic [DNB_CONTENT_W-1:0] ss_ue_rdata;
  logic                   ss_ue_corrected;
  logic                   ss_ue_uncorrectable;
  logic                   ss_init_done;

  logic                   ue_as_req;
  logic                   ue_as_we;
  logic [ DNB_ACT_AW-1:0] ue_as_addr;
  logic [  DNB_ACT_W-1:0] ue_as_wdata;
  logic                   as_ue_ack;

  logic                   ue_re_field;
  logic                   ue_re_layer;
  logic [DNB_SLOT_AW-1:0] ue_re_slot;

  logic                   ue_rt_req;
  logic                   ue_rt_we;
  logic [  DNB_RID_W-1:0] ue_rt_addr;
  logic [DNB_RT_DATA_W-1:0] ue_rt_wdata;
  logic                   rt_ue_ack;
  logic                   rt_ue_rvalid;
  logic [DNB_RT_DATA_W-1:0] rt_ue_rdata;

  logic                   ue_hc_clear_req;
  logic [  DNB_RID_W-1:0] ue_hc_clear_id;
  logic                   hc_ue_clear_ack;

  logic                   ue_sc_repair_wait;
  logic                   ue_sc_cmd_active;
  logic [  DNB_RID_W-1:0] ue_sc_cmd_rule_id;
  logic                   ue_sc_cmd_version;

  // ===========================================================================
  // Update engine
  // ===========================================================================
  dnb_ue_engine #(
      .BANKS       (BANKS),
      .ROWS        (ROWS),
      .KEY_W       (KEY_W),
      .PORT_W      (PORT_W),
      .K4_SRC_PORT (1),
      .K4_DST_PORT (9),
      .K4_SRC_CODE0(17),
      .K4_SRC_CODE1(24),
      .K4_DST_CODE0(31),
      .K4_DST_CODE1(38),
      .K6_SRC_PORT (49),
      .K6_DST_PORT (57),
      .K6_SRC_CODE0(65),
      .K6_DST_CODE0(72)
  ) u_ue (
      .clk                (clk),
      .rst_n              (rst_n),
      .ms_init_done       (ms_init_done),
      .hu_bank_bind       (bind_q),
      .hu_ue_cmd_valid    (pick_valid),
      .hu_ue_cmd          (cmd_record),
      .ue_hu_cmd_ready    (ue_hu_cmd_ready),
      .ue_hu_cpl_valid    (ue_hu_cpl_valid),
      .ue_hu_cpl_status   (ue_hu_cpl_status),
      .ue_hu_cpl_reason   (ue_hu_cpl_reason),
      .ue_hu_cpl_rule_id  (ue_hu_cpl_rule_id),
      .ue_hu_cpl_entries  (ue_hu_cpl_entries),
      .ue_hu_cpl_moves    (ue_hu_cpl_moves),
      .hu_ue_cpl_ready    (pick_cpl_ready),
      .ue_hu_hard_fault   (ue_hu_hard_fault),
      .ue_hu_idle         (ue_hu_idle),
      .ue_ms_req          (ue_ms_req),
      .ue_ms_op           (ue_ms_op),
      .ue_ms_row          (ue_ms_row),
      .ue_ms_src_row      (ue_ms_src_row),
      .ue_ms_value        (ue_ms_value),
      .ue_ms_mask         (ue_ms_mask),
      .ue_ms_priority     (ue_ms_priority),
      .ue_ms_rule_id      (ue_ms_rule_id),
      .ue_ms_version      (ue_ms_version),
      .ue_ms_poison       (ue_ms_poison),
      .ue_ms_state        (ue_ms_state),
      .ue_ms_bank_en      (ue_ms_bank_en),
      .ue_ms_pair         (ue_ms_pair),
      .ms_ue_gnt          (ms_ue_gnt),
      .ms_ue_rsp_valid    (ms_ue_rsp_valid),
      .ta_ovl_hit         (ta_ovl_hit),
      .ta_ovl_prec        (ta_ovl_prec),
      .ta_ovl_err         (ta_ovl_err),
      .ta_err_any         (ta_err_any),
      .ta_row_free        (ta_row_free),
      .ta_row_rule_id     (ta_row_rule_id),
      .ta_row_version     (ta_row_version),
      .ta_row_state       (ta_row_state),
      .ta_row_error       (ta_row_error),
      .ue_ss_req          (ue_ss_req),
      .ue_ss_we           (ue_ss_we),
      .ue_ss_addr         (ue_ss_addr),
      .ue_ss_wdata        (ue_ss_wdata),
      .ss_ue_ack          (ss_ue_ack),
      .ss_ue_rvalid       (ss_ue_rvalid),
      .ss_ue_rdata        (ss_ue_rdata[CONTENT_W-1:0]),
      .ss_ue_corrected    (ss_ue_corrected),
      .ss_ue_uncorrectable(ss_ue_uncorrectable),
      .ue_as_req          (ue_as_req),
      .ue_as_we           (ue_as_we),
      .ue_as_addr         (ue_as_addr),
      .ue_as_wdata        (ue_as_wdata),
      .as_ue_ack          (as_ue_ack),
      .as_ue_rdata        ({DNB_ACT_W{1'b0}}),
      .as_ue_corrected    (1'b0),
      .as_ue_uncorrectable(1'b0),
      .ue_re_field        (ue_re_field),
      .ue_re_layer        (ue_re_layer),
      .ue_re_slot         (ue_re_slot),
      .re_ue_lo           ({{(16 - PORT_W) {1'b0}}, pick_code_lo}),
      .re_ue_hi           ({{(16 - PORT_W) {1'b0}}, pick_code_hi}),
      .re_ue_valid        (pick_code_valid),
      .re_ue_parity_err   (pick_code_parity),
      .ue_rt_req          (ue_rt_req),
      .ue_rt_we           (ue_rt_we),
      .ue_rt_addr         (ue_rt_addr),
      .ue_rt_wdata        (ue_rt_wdata),
      .rt_ue_ack          (rt_ue_ack),
      .rt_ue_rvalid       (rt_ue_rvalid),
      .rt_ue_rdata        (rt_ue_rdata),
      .rt_ue_corrected    (1'b0),
      .rt_ue_uncorrectable(1'b0),
      .ue_hc_clear_req    (ue_hc_clear_req),
      .ue_hc_clear_id     (ue_hc_clear_id),
      .hc_ue_clear_ack    (hc_ue_clear_ack),
      .ue_sc_repair_wait  (ue_sc_repair_wait),
      .ue_sc_cmd_active   (ue_sc_cmd_active),
      .ue_sc_cmd_rule_id  (ue_sc_cmd_rule_id),
      .ue_sc_cmd_version  (ue_sc_cmd_version),
      .sc_ue_hard_fault   (1'b0),
      // No re-encode sequencer in the proofs
      .rs_ue_req          (1'b0),
      .rs_ue_op           (2'd0),
      .rs_ue_first        (1'b0),
      .rs_ue_rule_id      ({DNB_RID_W{1'b0}}),
      .rs_ue_version      (1'b0),
      .rs_ue_phase        (1'b0),
      .rs_ue_src          (64'd0),
      .rs_ue_dst          (64'd0),
      .ue_rs_done         (),
      .ue_rs_status       (),
      .ue_rs_hard_fault   (),
      .ue_rs_entries      (),
      .ue_rs_moves        (),
      .ue_rs_free_ipv4    (),
      .ue_rs_free_ipv6    (),
      .ue_rs_free_egress  (),
      .ue_rs_rule_upd     (),
      .ue_rs_rule_upd_id  (),
      .ue_rs_rule_upd_coded()
  );

  // ===========================================================================
  // Maintenance scheduler, engine only
  // ===========================================================================
  dnb_ms_sched #(
      .BANKS(BANKS),
      .ROWS (ROWS),
      .KEY_W(KEY_W)
  ) u_ms (
      .clk            (clk),
      .rst_n          (rst_n),
      .ue_ms_req      (ue_ms_req),
      .ue_ms_op       (ue_ms_op),
      .ue_ms_row      ({{(DNB_ENTRY_AW - AW) {1'b0}}, ue_ms_row}),
      .ue_ms_src_row  ({{(DNB_ENTRY_AW - AW) {1'b0}}, ue_ms_src_row}),
      .ue_ms_value    (ue_ms_value),
      .ue_ms_mask     (ue_ms_mask),
      .ue_ms_priority (ue_ms_priority),
      .ue_ms_rule_id  (ue_ms_rule_id),
      .ue_ms_version  (ue_ms_version),
      .ue_ms_poison   (ue_ms_poison),
      .ue_ms_state    (ue_ms_state),
      .ue_ms_bank_en  (ue_ms_bank_en),
      .ue_ms_pair     (ue_ms_pair),
      .ms_ue_gnt      (ms_ue_gnt),
      .ms_ue_rsp_valid(ms_ue_rsp_valid),
      .sc_ms_req      (1'b0),
      .sc_ms_op       (DNB_OP_NOP),
      .sc_ms_row      ({DNB_ENTRY_AW{1'b0}}),
      .sc_ms_src_row  ({DNB_ENTRY_AW{1'b0}}),
      .sc_ms_value    ({VALUE_W{1'b0}}),
      .sc_ms_mask     ({VALUE_W{1'b0}}),
      .sc_ms_priority ({DNB_PRI_W{1'b0}}),
      .sc_ms_rule_id  ({DNB_RID_W{1'b0}}),
      .sc_ms_version  (1'b0),
      .sc_ms_poison   (1'b0),
      .sc_ms_state    (DNB_ST_FREE),
      .sc_ms_bank_en  ({BANKS{1'b0}}),
      .sc_ms_pair     (1'b0),
      .ms_sc_gnt      (),
      .ms_sc_rsp_valid(),
      .hu_ms_req      (1'b0),
      .hu_ms_op       (DNB_OP_NOP),
      .hu_ms_row      ({DNB_ENTRY_AW{1'b0}}),
      .hu_ms_src_row  ({DNB_ENTRY_AW{1'b0}}),
      .hu_ms_value    ({VALUE_W{1'b0}}),
      .hu_ms_mask     ({VALUE_W{1'b0}}),
      .hu_ms_priority ({DNB_PRI_W{1'b0}}),
      .hu_ms_rule_id  ({DNB_RID_W{1'b0}}),
      .hu_ms_version  (1'b0),
      .hu_ms_poison   (1'b0),
      .hu_ms_state    (DNB_ST_FREE),
      .hu_ms_bank_en  ({BANKS{1'b0}}),
      .hu_ms_pair     (1'b0),
      .ms_hu_gnt      (),
      .ms_hu_rsp_valid(),
      .ms_ta_op       (ms_ta_op),
      .ms_ta_row      (ms_ta_row),
      .ms_ta_src_row  (ms_ta_src_row),
      .ms_ta_value    (ms_ta_value),
      .ms_ta_mask     (ms_ta_mask),
      .ms_ta_priority (ms_ta_priority),
      .ms_ta_rule_id  (ms_ta_rule_id),
      .ms_ta_version  (ms_ta_version),
      .ms_ta_poison   (ms_ta_poison),
      .ms_ta_state    (ms_ta_state),
      .ms_ta_bank_en  (ms_ta_bank_en),
      .ms_ta_pair     (ms_ta_pair),
      .ms_ta_ovl_one  (ms_ta_ovl_one),
      .ms_ta_ovl_zero (ms_ta_ovl_zero),
      .ms_ta_ovl_bank (ms_ta_ovl_bank),
      .ms_slot_vec    (ms_slot_vec),
      .as_init_done   (1'b1),
      .ss_init_done   (ss_init_done),
      .rt_init_done   (1'b1),
      .hc_init_done   (1'b1),
      .ms_init_done   (ms_init_done)
  );

  // ===========================================================================
  // Ternary array, no lookups
  // ===========================================================================
  // With a free start the rows keep the contents that the prover chose, so
  // the array is never reset and the scheduler's sweep does not reach it.
  wire                ta_rst_n = FREE_START ? 1'b1 : rst_n;
  wire [DNB_OP_W-1:0] ta_op = (FREE_START && !ms_init_done) ? DNB_OP_NOP : ms_ta_op;

  // verilator lint_off PINCONNECTEMPTY
  dnb_ta_array #(
      .BANKS(BANKS),
      .ROWS (ROWS),
      .KEY_W(KEY_W)
  ) u_ta (
      .clk             (clk),
      .rst_n           (ta_rst_n),
      .kb_ta_key_s2    ({BANKS * KEY_W{1'b0}}),
      .kb_ta_bank_en_s2({BANKS{1'b0}}),
      .kb_ta_pair_s2   (1'b0),
      .ta_hit_s3       (),
      .ta_pair_s3      (),
      .ta_row_rule_id  (ta_row_rule_id),
      .ta_row_version  (ta_row_version),
      .ta_row_error    (ta_row_error),
      .ta_row_fault    (),
      .ta_row_free     (ta_row_free),
      .ta_row_state    (ta_row_state),
      .ta_bank_empty   (),
      .ta_err_any      (ta_err_any),
      .ms_ta_op        (ta_op),
      .ms_ta_row       (ms_ta_row[AW-1:0]),
      .ms_ta_src_row   (ms_ta_src_row[AW-1:0]),
      .ms_ta_value     (ms_ta_value),
      .ms_ta_mask      (ms_ta_mask),
      .ms_ta_priority  (ms_ta_priority),
      .ms_ta_rule_id   (ms_ta_rule_id),
      .ms_ta_version   (ms_ta_version),
      .ms_ta_poison    (ms_ta_poison),
      .ms_ta_state     (ms_ta_state),
      .ms_ta_bank_en   (ms_ta_bank_en),
      .ms_ta_pair      (ms_ta_pair),
      .ms_ta_ovl_one   (ms_ta_ovl_one),
      .ms_ta_ovl_zero  (ms_ta_ovl_zero),
      .ms_ta_ovl_bank  (ms_ta_ovl_bank),
      .ta_rsp_valid    (),
      .ta_rd_value     (),
      .ta_rd_mask      (),
      .ta_rd_priority  (),
      .ta_rd_rule_id   (),
      .ta_rd_version   (),
      .ta_rd_poison    (),
      .ta_rd_state     (),
      .ta_rd_parity_err(),
      .ta_ovl_hit      (ta_ovl_hit),
      .ta_ovl_prec     (ta_ovl_prec),
      .ta_ovl_err      (ta_ovl_err)
  );

  // ===========================================================================
  // Shadow store, engine port only, scrub off
  // ===========================================================================
  // The model has the store's engine port timing: ack in the request cycle,
  // read data two cycles later, no ECC. Its words start free with FREE_START
  // and zero otherwise, as the sweep leaves them.
  if (SHADOW_MODEL) begin : g_shadow_model
    logic [CONTENT_W-1:0] word_q      [ENTRIES];
    logic [          1:0] read_q;
    logic [CONTENT_W-1:0] data_q      [2];

    wire                  word_rst_n = FREE_START ? 1'b1 : rst_n;

    assign ss_ue_ack           = ue_ss_req;
    assign ss_ue_rvalid        = read_q[1];
    assign ss_ue_rdata         = {{(DNB_CONTENT_W - CONTENT_W) {1'b0}}, data_q[1]};
    assign ss_ue_corrected     = 1'b0;
    assign ss_ue_uncorrectable = 1'b0;
    assign ss_init_done        = 1'b1;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        read_q    <= 2'b00;
        data_q[0] <= '0;
        data_q[1] <= '0;
      end else begin
        read_q    <= {read_q[0], ue_ss_req && !ue_ss_we};
        data_q[0] <= word_q[ue_ss_addr];
        if (read_q[0]) data_q[1] <= data_q[0];
      end
    end

    always_ff @(posedge clk or negedge word_rst_n) begin
      if (!word_rst_n) begin
        for (int entry = 0; entry < ENTRIES; entry++) word_q[entry] <= '0;
      end else if (ue_ss_req && ue_ss_we) begin
        word_q[ue_ss_addr] <= ue_ss_wdata;
      end
    end
  end else begin : g_shadow_rtl
    dnb_ss_store #(
        .WORDS(ENTRIES)
    ) u_ss (
        .clk                 (clk),
        .rst_n               (rst_n),
        .ue_ss_req           (ue_ss_req),
        .ue_ss_we            (ue_ss_we),
        .ue_ss_addr          ({{(DNB_ENTRY_AW - AW) {1'b0}}, ue_ss_addr}),
        .ue_ss_wdata         ({{(DNB_CONTENT_W - CONTENT_W) {1'b0}}, ue_ss_wdata}),
        .ss_ue_ack           (ss_ue_ack),
        .ss_ue_rvalid        (ss_ue_rvalid),
        .ss_ue_rdata         (ss_ue_rdata),
        .ss_ue_corrected     (ss_ue_corrected),
        .ss_ue_uncorrectable (ss_ue_uncorrectable),
        .sc_ss_req           (1'b0),
        .sc_ss_we            (1'b0),
        .sc_ss_addr          ({DNB_ENTRY_AW{1'b0}}),
        .sc_ss_wdata         ({DNB_CONTENT_W{1'b0}}),
        .ss_sc_ack           (),
        .ss_sc_rvalid        (),
        .ss_sc_rdata         (),
        .ss_sc_corrected     (),
        .ss_sc_uncorrectable (),
        .hu_ss_req           (1'b0),
        .hu_ss_we            (1'b0),
        .hu_ss_addr          ({DNB_ENTRY_AW{1'b0}}),
        .hu_ss_wdata         ({DNB_CONTENT_W{1'b0}}),
        .ss_hu_ack           (),
        .ss_hu_rvalid        (),
        .ss_hu_rdata         (),
        .ss_hu_corrected     (),
        .ss_hu_uncorrectable (),
        .ss_init_done        (ss_init_done),
        .sc_scrub_en         (1'b0),
        .ss_err_valid        (),
        .ss_err_uncorrectable(),
        .ss_err_addr         (),
        .ss_err_lanes        ()
    );
  end
  // verilator lint_on PINCONNECTEMPTY

  // ===========================================================================
  // Action store port
  // ===========================================================================
  // The store takes an engine write in the bubble's S7 cycle, and the host
  // is idle here.
  assign as_ue_ack = ue_as_req && ms_slot_vec[7];

  // ===========================================================================
  // Rule table port
  // ===========================================================================
  // Words of the rule IDs in use, with the engine port's timing: ack in the
  // access cycle, read data two cycles later. The table's own scrub may hold
  // the port for one cycle in sixteen.
  logic [DNB_RT_DATA_W-1:0] rt_word_q[RULES];
  logic                     rt_held_q;
  logic [              1:0] rt_read_q;
  logic [DNB_RT_DATA_W-1:0] rt_data_q[2];

  wire [RULE_AW-1:0] rt_index = ue_rt_addr[RULE_AW-1:0];

  assign rt_ue_ack    = ue_rt_req && (pick_rt_go || rt_held_q);
  assign rt_ue_rvalid = rt_read_q[1];
  assign rt_ue_rdata  = rt_data_q[1];

  // Words start free with FREE_START and zero otherwise
  wire rt_word_rst_n = FREE_START ? 1'b1 : rst_n;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rt_held_q    <= 1'b0;
      rt_read_q    <= 2'b00;
      rt_data_q[0] <= '0;
      rt_data_q[1] <= '0;
    end else begin
      rt_held_q    <= ue_rt_req && !rt_ue_ack;
      rt_read_q    <= {rt_read_q[0], rt_ue_ack && !ue_rt_we};
      rt_data_q[0] <= rt_word_q[rt_index];
      rt_data_q[1] <= rt_data_q[0];
    end
  end

  always_ff @(posedge clk or negedge rt_word_rst_n) begin
    if (!rt_word_rst_n) begin
      for (int rule = 0; rule < RULES; rule++) rt_word_q[rule] <= '0;
    end else if (rt_ue_ack && ue_rt_we) begin
      rt_word_q[rt_index] <= ue_rt_wdata;
    end
  end

  // ===========================================================================
  // Counter clear port
  // ===========================================================================
  // The clear is acknowledged within STALL_MAX cycles of its request.
  logic [3:0] hc_wait_q;

  assign hc_ue_clear_ack = ue_hc_clear_req && (pick_hc_go || hc_wait_q == STALL_MAX[3:0]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hc_wait_q <= 4'd0;
    end else if (!ue_hc_clear_req || hc_ue_clear_ack) begin
      hc_wait_q <= 4'd0;
    end else begin
      hc_wait_q <= hc_wait_q + 4'd1;
    end
  end

  // ===========================================================================
  // Table checks
  // ===========================================================================
  localparam int ROW_VIEW_W = 2 * KEY_W + DNB_PRI_W + DNB_RID_W + 3 + DNB_STATE_W;
  localparam int FREE_W = $clog2(ENTRIES + 1);

  logic [    ENTRIES*KEY_W-1:0] row_values;
  logic [    ENTRIES*KEY_W-1:0] row_masks;
  logic [ENTRIES*DNB_PRI_W-1:0] row_priorities;
  logic [          ENTRIES-1:0] row_poison;
  logic [          ENTRIES-1:0] row_parity;
  logic [ENTRIES*CONTENT_W-1:0] shadow_words;
  logic [      CONTENT_W-1:0]   shadow_word   [ENTRIES];
  logic [            RULES-1:0] rule_live;
  logic [            RULES-1:0] rule_version;
  logic [          2*RULES-1:0] rule_profiles;
  logic [         RULES*10-1:0] rule_counts;

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_view
    for (genvar row = 0; row < ROWS; row++) begin : g_row
      localparam int E = bank * ROWS + row;
      assign row_values[E*KEY_W+:KEY_W]             = u_ta.g_bank[bank].u_bank.ta_value_q[row];
      assign row_masks[E*KEY_W+:KEY_W]              = u_ta.g_bank[bank].u_bank.ta_mask_q[row];
      assign row_priorities[E*DNB_PRI_W+:DNB_PRI_W] = u_ta.g_bank[bank].u_bank.ta_priority_q[row];
      assign row_poison[E]                          = u_ta.g_bank[bank].u_bank.ta_poison_q[row];
      assign row_parity[E]                          = u_ta.g_bank[bank].u_bank.ta_parity_q[row];
    end
  end

  for (genvar entry = 0; entry < ENTRIES; entry++) begin : g_shadow_view
    if (SHADOW_MODEL) begin : g_model
      assign shadow_word[entry] = g_shadow_model.word_q[entry];
    end else begin : g_none
      assign shadow_word[entry] = '0;
    end
    assign shadow_words[entry*CONTENT_W+:CONTENT_W] = shadow_word[entry];
  end

  for (genvar rule = 0; rule < RULES; rule++) begin : g_rule_view
    assign rule_live[rule]             = rt_word_q[rule][DNB_RT_IN_USE];
    assign rule_version[rule]          = rt_word_q[rule][DNB_RT_VERSION];
    assign rule_profiles[2*rule+:2]    = rt_word_q[rule][DNB_RT_PROFILE+:2];
    assign rule_counts[rule*10+:10]    = rt_word_q[rule][DNB_RT_ENTRIES+:10];
  end

  logic [ENTRIES*ENTRIES-1:0]    pair_oks;
  logic [        ENTRIES-1:0]    pair_ok       [ENTRIES];
  logic                          order_ok;
  logic [          RULES-1:0]    count_ok;
  logic [        ENTRIES-1:0]    partition_ok;
  logic [        ENTRIES-1:0]    shadow_row_ok;
  logic                          shadow_ok;
  logic                          health_ok;
  logic                          slot_ok;
  logic [     4*FREE_W-1:0]      free_count;
  logic [ENTRIES*ROW_VIEW_W-1:0] row_views;
  logic [     ROW_VIEW_W-1:0]    row_view      [ENTRIES];

  // verilator lint_off PINCONNECTEMPTY
  dnb_fv_check #(
      .BANKS        (BANKS),
      .ROWS         (ROWS),
      .KEY_W        (KEY_W),
      .RULES        (RULES),
      .COUNT_W      (10),
      .SHADOW       (SHADOW_MODEL),
      .RULE_PRIORITY(1'b0),
      .PRI_W        (DNB_PRI_W),
      .RID_W        (DNB_RID_W),
      .STATE_W      (DNB_STATE_W),
      .OP_W         (DNB_OP_W)
  ) u_check (
      .clk             (clk),
      .bind_codes      (bind_q),
      .row_value       (row_values),
      .row_mask        (row_masks),
      .row_priority    (row_priorities),
      .row_poison      (row_poison),
      .row_parity      (row_parity),
      .row_state       (ta_row_state),
      .row_rule_id     (ta_row_rule_id),
      .row_version     (ta_row_version),
      .row_free        (ta_row_free),
      .row_error       (ta_row_error),
      .shadow_words    (shadow_words),
      .rule_live       (rule_live),
      .rule_version    (rule_version),
      .rule_profile    (rule_profiles),
      .rule_priority   ({RULES * DNB_PRI_W{1'b0}}),
      .rule_count      (rule_counts),
      .op_check        (1'b1),
      .op              (ms_ta_op),
      .op_row          (ms_ta_row[AW-1:0]),
      .op_src_row      (ms_ta_src_row[AW-1:0]),
      .op_pair         (ms_ta_pair),
      .pair_ok         (pair_oks),
      .order_ok        (order_ok),
      .order_changed_ok(),
      .count_ok        (count_ok),
      .partition_ok    (partition_ok),
      .shadow_row_ok   (shadow_row_ok),
      .shadow_ok       (shadow_ok),
      .health_ok       (health_ok),
      .slot_ok         (slot_ok),
      .free_count      (free_count),
      .row_views       (row_views)
  );
  // verilator lint_on PINCONNECTEMPTY

  for (genvar entry = 0; entry < ENTRIES; entry++) begin : g_check_view
    assign pair_ok[entry]  = pair_oks[entry*ENTRIES+:ENTRIES];
    assign row_view[entry] = row_views[entry*ROW_VIEW_W+:ROW_VIEW_W];
  end

  // The whole table invariant, which a free start assumes and every idle
  // cycle must show again
  wire table_ok = order_ok && &count_ok && &partition_ok && shadow_ok && health_ok;

  // The engine's free counts equal the FREE rows of two cycles before
  logic [10:0] free_ipv4_now;
  logic [10:0] free_ipv6_now;
  logic [10:0] free_egress_now;
  logic [10:0] free_ipv4_want[2];
  logic [10:0] free_ipv6_want[2];
  logic [10:0] free_egress_want[2];
  logic [ 1:0] free_warm_q;
  logic        free_count_ok;

  assign free_ipv4_now   = 11'(free_count[DNB_BIND_IPV4*FREE_W+:FREE_W]);
  assign free_ipv6_now   = 11'(free_count[DNB_BIND_IPV6*FREE_W+:FREE_W]);
  assign free_egress_now = 11'(free_count[DNB_BIND_EGRESS*FREE_W+:FREE_W]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_warm_q <= 2'd0;
      for (int stage = 0; stage < 2; stage++) begin
        free_ipv4_want[stage]   <= 11'd0;
        free_ipv6_want[stage]   <= 11'd0;
        free_egress_want[stage] <= 11'd0;
      end
    end else begin
      free_ipv4_want[0]   <= free_ipv4_now;
      free_ipv6_want[0]   <= free_ipv6_now;
      free_egress_want[0] <= free_egress_now;
      free_ipv4_want[1]   <= free_ipv4_want[0];
      free_ipv6_want[1]   <= free_ipv6_want[0];
      free_egress_want[1] <= free_egress_want[0];
      if (free_warm_q != 2'd2) free_warm_q <= free_warm_q + 2'd1;
    end
  end

  assign free_count_ok = free_warm_q != 2'd2
                      || u_ue.u_free.free_ipv4 == free_ipv4_want[1]
                      && u_ue.u_free.free_ipv6 == free_ipv6_want[1]
                      && u_ue.u_free.free_egress == free_egress_want[1];

  // ===========================================================================
  // Progress
  // ===========================================================================
  // Cycles that a slot request has waited for its grant
  logic [3:0] req_wait_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_wait_q <= 4'd0;
    end else if (ue_ms_req && !ms_ue_gnt && req_wait_q != 4'hF) begin
      req_wait_q <= req_wait_q + 4'd1;
    end else if (!ue_ms_req || ms_ue_gnt) begin
      req_wait_q <= 4'd0;
    end
  end

  // Induction helpers. Nothing moves before the sweep ends, and a waiting
  // request has seen no grant slot since it was raised.
  wire [2:0] since_slot = u_ms.frame_phase - 3'd3;
  wire init_quiet = ms_init_done || ue_hu_idle && u_ue.u_place.state == 3'd0 && !u_ue.u_place.req_q;
  wire wait_ok = !ue_ms_req || !ms_init_done || req_wait_q <= {1'b0, since_slot};

  // Cycles from the hand-off of a command to its completion
  logic       cmd_take;
  logic       cmd_busy_q;
  logic [9:0] cmd_age_q;

  assign cmd_take = pick_valid && ue_hu_cmd_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_busy_q <= 1'b0;
      cmd_age_q  <= 10'd0;
    end else if (cmd_take) begin
      cmd_busy_q <= 1'b1;
      cmd_age_q  <= 10'd0;
    end else if (ue_hu_cpl_valid) begin
      cmd_busy_q <= 1'b0;
    end else if (cmd_busy_q && cmd_age_q != 10'h3FF) begin
      cmd_age_q <= cmd_age_q + 10'd1;
    end
  end

  // Unused outputs
  // verilator lint_off UNUSEDSIGNAL
  wire unused = ^{ue_hu_cpl_reason, ue_hu_cpl_rule_id, ue_hu_cpl_entries, ue_hu_cpl_moves,
                  ue_hu_hard_fault, ue_as_we, ue_as_addr, ue_as_wdata, ue_re_field,
                  ue_re_layer, ue_re_slot, ue_hc_clear_id, ue_sc_repair_wait,
                  ue_sc_cmd_active, ue_sc_cmd_rule_id, ue_sc_cmd_version,
                  ss_ue_rdata[DNB_CONTENT_W-1:CONTENT_W], ue_hu_cpl_status};
  // verilator lint_on UNUSEDSIGNAL

endmodule
