// =============================================================================
// dnb_hu_regs.v : APB registers, address decode and register windows
// =============================================================================

module dnb_hu_regs (
    clk,
    rst_n,
    apb_psel,
    apb_penable,
    apb_pwrite,
    apb_paddr,
    apb_pwdata,
    apb_pstrb,
    apb_pprot,
    apb_prdata,
    apb_pready,
    apb_pslverr,
    irq,
    ms_init_done,
    re_phase,
    ta_bank_empty,
    hu_profile_en,
    hu_bank_bind,
    hu_miss_action,
    hu_failsafe,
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
    ta_rd_value,
    ta_rd_mask,
    ta_rd_priority,
    ta_rd_rule_id,
    ta_rd_version,
    ta_rd_poison,
    ta_rd_state,
    ta_rd_parity_err,
    hu_ss_req,
    hu_ss_we,
    hu_ss_addr,
    hu_ss_wdata,
    ss_hu_ack,
    ss_hu_rvalid,
    ss_hu_rdata,
    ss_hu_corrected,
    ss_hu_uncorrectable,
    hu_as_req,
    hu_as_we,
    hu_as_addr,
    hu_as_wdata,
    as_hu_ack,
    as_hu_rdata,
    as_hu_corrected,
    as_hu_uncorrectable,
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
    re_hu_lo,
    re_hu_hi,
    re_hu_valid,
    re_hu_parity_err,
    hu_re_flip_req,
    re_hu_flip_done,
    re_hu_flip_ok,
    as_evt_row_error,
    as_evt_code_error,
    as_evt_act_corrected,
    as_evt_act_uncorrectable,
    ring_evt_cpl,
    ring_evt_error,
    sc_evt_uncorrectable,
    sc_evt_overflow,
    hu_pause,
    hu_paused,
    ue_hu_idle,
    ring_hu_idle,
    hu_rb_ring_valid,
    hu_rb_cnt_valid,
    hu_rb_errq_valid,
    hu_rb_write,
    hu_rb_addr,
    hu_rb_wdata,
    hu_rb_strb,
    ring_hu_rb_ready,
    ring_hu_rb_rdata,
    ring_hu_rb_err,
    hc_hu_rb_ready,
    hc_hu_rb_rdata,
    hc_hu_rb_err,
    sc_hu_rb_ready,
    sc_hu_rb_rdata,
    sc_hu_rb_err
);

  `include "dnb_params.vh"
  `include "dnb_entry_defs.vh"
  `include "dnb_key_defs.vh"
  `include "dnb_regs.vh"
  `include "dnb_apb_merge.vh"

  localparam PROFILES = 3;
  localparam BIND_W = 2;
  localparam STAGE_WORDS = DNB_KEY_W / DNB_APB_DW;

  input wire clk;
  input wire rst_n;

  // APB4 completer
  input wire apb_psel;
  input wire apb_penable;
  input wire apb_pwrite;
  input wire [DNB_APB_AW-1:0] apb_paddr;
  input wire [DNB_APB_DW-1:0] apb_pwdata;
  input wire [DNB_APB_DW/8-1:0] apb_pstrb;
  input wire [2:0] apb_pprot;
  output reg [DNB_APB_DW-1:0] apb_prdata;
  output wire apb_pready;
  output wire apb_pslverr;
  output reg irq;

  // Block status
  input wire ms_init_done;
  input wire re_phase;
  input wire [DNB_BANKS-1:0] ta_bank_empty;

  // Configuration to the lookup path
  output wire [PROFILES-1:0] hu_profile_en;
  output wire [DNB_BANKS*BIND_W-1:0] hu_bank_bind;
  output wire [PROFILES*DNB_ACT_W-1:0] hu_miss_action;
  output wire [PROFILES*DNB_VERDICT_W-1:0] hu_failsafe;

  // Maintenance scheduler requester
  output wire hu_ms_req;
  output wire [DNB_OP_W-1:0] hu_ms_op;
  output wire [DNB_ENTRY_AW-1:0] hu_ms_row;
  output wire [DNB_ENTRY_AW-1:0] hu_ms_src_row;
  output wire [DNB_KEY6_W-1:0] hu_ms_value;
  output wire [DNB_KEY6_W-1:0] hu_ms_mask;
  output wire [DNB_PRI_W-1:0] hu_ms_priority;
  output wire [DNB_RID_W-1:0] hu_ms_rule_id;
  output wire hu_ms_version;
  output wire hu_ms_poison;
  output wire [DNB_STATE_W-1:0] hu_ms_state;
  output wire [DNB_BANKS-1:0] hu_ms_bank_en;
  output wire hu_ms_pair;
  input wire ms_hu_gnt;
  input wire ms_hu_rsp_valid;

  // Array row read
  input wire [DNB_KEY_W-1:0] ta_rd_value;
  input wire [DNB_KEY_W-1:0] ta_rd_mask;
  input wire [DNB_PRI_W-1:0] ta_rd_priority;
  input wire [DNB_RID_W-1:0] ta_rd_rule_id;
  input wire ta_rd_version;
  input wire ta_rd_poison;
  input wire [DNB_STATE_W-1:0] ta_rd_state;
  input wire ta_rd_parity_err;

  // Shadow store port
  output wire hu_ss_req;
  output wire hu_ss_we;
  output wire [DNB_ENTRY_AW-1:0] hu_ss_addr;
  output wire [DNB_CONTENT_W-1:0] hu_ss_wdata;
  input wire ss_hu_ack;
  input wire ss_hu_rvalid;
  input wire [DNB_CONTENT_W-1:0] ss_hu_rdata;
  input wire ss_hu_corrected;
  input wire ss_hu_uncorrectable;

  // Action store port
  output wire hu_as_req;
  output wire hu_as_we;
  output wire [DNB_ACT_AW-1:0] hu_as_addr;
  output wire [DNB_ACT_W-1:0] hu_as_wdata;
  input wire as_hu_ack;
  input wire [DNB_ACT_W-1:0] as_hu_rdata;
  input wire as_hu_corrected;
  input wire as_hu_uncorrectable;

  // Range encoder port
  output wire hu_re_req;
  output wire hu_re_we;
  output wire hu_re_active;
  output wire hu_re_field;
  output wire hu_re_layer;
  output wire [DNB_SLOT_AW-1:0] hu_re_slot;
  output wire [DNB_PORT_W-1:0] hu_re_lo;
  output wire [DNB_PORT_W-1:0] hu_re_hi;
  output wire hu_re_valid;
  input wire re_hu_ack;
  input wire [DNB_PORT_W-1:0] re_hu_lo;
  input wire [DNB_PORT_W-1:0] re_hu_hi;
  input wire re_hu_valid;
  input wire re_hu_parity_err;
  output wire hu_re_flip_req;
  input wire re_hu_flip_done;
  input wire re_hu_flip_ok;

  // Interrupt events
  input wire as_evt_row_error;
  input wire as_evt_code_error;
  input wire as_evt_act_corrected;
  input wire as_evt_act_uncorrectable;
  input wire ring_evt_cpl;
  input wire ring_evt_error;
  input wire sc_evt_uncorrectable;
  input wire sc_evt_overflow;

  // Pause
  output wire hu_pause;
  output wire hu_paused;
  input wire ue_hu_idle;
  input wire ring_hu_idle;

  // Register windows of the ring, counter and error queue units
  output wire hu_rb_ring_valid;
  output wire hu_rb_cnt_valid;
  output wire hu_rb_errq_valid;
  output wire hu_rb_write;
  output wire [DNB_APB_AW-1:0] hu_rb_addr;
  output wire [DNB_APB_DW-1:0] hu_rb_wdata;
  output wire [DNB_APB_DW/8-1:0] hu_rb_strb;
  input wire ring_hu_rb_ready;
  input wire [DNB_APB_DW-1:0] ring_hu_rb_rdata;
  input wire ring_hu_rb_err;
  input wire hc_hu_rb_ready;
  input wire [DNB_APB_DW-1:0] hc_hu_rb_rdata;
  input wire hc_hu_rb_err;
  input wire sc_hu_rb_ready;
  input wire [DNB_APB_DW-1:0] sc_hu_rb_rdata;
  input wire sc_hu_rb_err;

  // ===========================================================================
  // Reset release
  // ===========================================================================

  // Low while the synchronized reset is asserted, so PREADY stays low in reset
  reg live;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live <= 1'b0;
    end else begin
      live <= 1'b1;
    end
  end

  // ===========================================================================
  // Address decode
  // ===========================================================================

  // The address is registered while the requester selects the block, so that
  // the response in the access phase is decoded from a register and not from
  // the port. The bus holds it stable through the transfer, and live is still
  // low in the first cycle after reset, when a setup phase may have been missed.
  reg [DNB_APB_AW-1:0] address;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      address <= {DNB_APB_AW{1'b0}};
    end else if (apb_psel) begin
      address <= {apb_paddr[DNB_APB_AW-1:2], 2'b00};
    end
  end

  wire access = live && apb_psel && apb_penable;
  wire write_access = access && apb_pwrite;

  wire sel_id = (address == DNB_REG_ID);
  wire sel_version = (address == DNB_REG_VERSION);
  wire sel_ctrl = (address == DNB_REG_CTRL);
  wire sel_status = (address == DNB_REG_STATUS);
  wire sel_profile_en = (address == DNB_REG_PROFILE_EN);
  wire sel_bank_bind = (address == DNB_REG_BANK_BIND);
  wire sel_failsafe = (address == DNB_REG_FAILSAFE);
  wire sel_miss0 = (address == DNB_REG_MISS_ACTION0);
  wire sel_miss1 = (address == DNB_REG_MISS_ACTION1);
  wire sel_miss2 = (address == DNB_REG_MISS_ACTION2);
  wire sel_int_status = (address == DNB_REG_INT_STATUS);
  wire sel_int_enable = (address == DNB_REG_INT_ENABLE);
  wire sel_entry_meta = (address == DNB_REG_ENTRY_META);
  wire sel_entry_cmd = (address == DNB_REG_ENTRY_CMD);
  wire sel_entry_status = (address == DNB_REG_ENTRY_STATUS);
  wire sel_action_data = (address == DNB_REG_ACTION_DATA);
  wire sel_action_cmd = (address == DNB_REG_ACTION_CMD);
  wire sel_action_status = (address == DNB_REG_ACTION_STATUS);
  wire sel_code_bounds = (address == DNB_REG_CODE_BOUNDS);
  wire sel_code_cmd = (address == DNB_REG_CODE_CMD);
  wire sel_code_status = (address == DNB_REG_CODE_STATUS);
  wire sel_phase_ctrl = (address == DNB_REG_PHASE_CTRL);

  wire [STAGE_WORDS-1:0] sel_value;
  wire [STAGE_WORDS-1:0] sel_mask;

  genvar stage_word;
  generate
    for (stage_word = 0; stage_word < STAGE_WORDS; stage_word = stage_word + 1) begin : g_select
      localparam [DNB_APB_AW-1:0] VALUE_OFFSET = DNB_REG_ENTRY_VALUE0 + 4 * stage_word;
      localparam [DNB_APB_AW-1:0] MASK_OFFSET = DNB_REG_ENTRY_MASK0 + 4 * stage_word;
      assign sel_value[stage_word] = (address == VALUE_OFFSET);
      assign sel_mask[stage_word]  = (address == MASK_OFFSET);
    end
  endgenerate

  wire sel_read_only = sel_id || sel_version || sel_status || sel_entry_status
                     || sel_action_status || sel_code_status;

  wire sel_command = sel_entry_cmd || sel_action_cmd || sel_code_cmd || sel_phase_ctrl;

  wire sel_mapped = sel_read_only || sel_command || sel_ctrl || sel_profile_en
                  || sel_bank_bind || sel_failsafe || sel_miss0 || sel_miss1
                  || sel_miss2 || sel_int_status || sel_int_enable || (|sel_value)
                  || (|sel_mask) || sel_entry_meta || sel_action_data || sel_code_bounds;

  wire sel_stage = (|sel_value) || (|sel_mask) || sel_entry_meta || sel_entry_status
                 || sel_action_data || sel_action_status || sel_code_bounds || sel_code_status;

  // Register windows
  wire [4:0] window = address[DNB_APB_AW-1:7];
  wire sel_win_ring = (window == DNB_WIN_RING_0) || (window == DNB_WIN_RING_1);
  wire sel_win_cnt = (window == DNB_WIN_CNT);
  wire sel_win_errq = (window == DNB_WIN_ERRQ);
  wire sel_window = sel_win_ring || sel_win_cnt || sel_win_errq;

  assign hu_rb_ring_valid = access && sel_win_ring;
  assign hu_rb_cnt_valid  = access && sel_win_cnt;
  assign hu_rb_errq_valid = access && sel_win_errq;
  assign hu_rb_write      = apb_pwrite;
  assign hu_rb_addr       = address;
  assign hu_rb_wdata      = apb_pwdata;
  assign hu_rb_strb       = apb_pstrb;

  // A window unit answers only while its own access is valid
  wire window_ready = (hu_rb_ring_valid && ring_hu_rb_ready) || (hu_rb_cnt_valid && hc_hu_rb_ready)
                    || (hu_rb_errq_valid && sc_hu_rb_ready);
  wire window_err = (hu_rb_ring_valid && ring_hu_rb_ready && ring_hu_rb_err)
                  || (hu_rb_cnt_valid && hc_hu_rb_ready && hc_hu_rb_err)
                  || (hu_rb_errq_valid && sc_hu_rb_ready && sc_hu_rb_err);

  // ===========================================================================
  // Register file
  // ===========================================================================

  reg ctrl_pause;
  reg status_paused;
  reg status_init_done;
  reg [PROFILES-1:0] profile_en;
  reg [DNB_BANKS*BIND_W-1:0] bank_bind;
  reg [PROFILES*DNB_VERDICT_W-1:0] failsafe;
  reg [DNB_ACT_W-1:0] miss_action[0:PROFILES-1];
  reg [DNB_INT_W-1:0] int_status;
  reg [DNB_INT_W-1:0] int_enable;

  // ===========================================================================
  // Bank binding check
  // ===========================================================================

  wire [DNB_BANKS*BIND_W-1:0] bind_new = {
    apb_pstrb[1] ? apb_pwdata[15:8] : bank_bind[15:8],
    apb_pstrb[0] ? apb_pwdata[7:0] : bank_bind[7:0]
  };

  reg bind_legal;
  integer bank;
  always @(*) begin
    bind_legal = 1'b1;
    for (bank = 0; bank < DNB_BANKS; bank = bank + 1) begin
      if ((bind_new[bank*BIND_W+:BIND_W] != bank_bind[bank*BIND_W+:BIND_W])
          && !ta_bank_empty[bank]) begin
        bind_legal = 1'b0;
      end
      if ((bank % 2 == 0) && ((bind_new[bank*BIND_W+:BIND_W] == DNB_BIND_IPV6)
          != (bind_new[(bank+1)*BIND_W+:BIND_W] == DNB_BIND_IPV6))) begin
        bind_legal = 1'b0;
      end
    end
  end

  // ===========================================================================
  // Command acceptance
  // ===========================================================================

  wire cmd_busy;
  wire cmd_finished;
  wire cmd_flip_failed;
  wire [1:0] meta_state;
  wire [DNB_APB_DW-1:0] stage_rdata;

  wire [1:0] entry_op = apb_pwdata[DNB_ECMD_OP+:2];

  // Command registers and BANK_BIND wait for the end of the sweep, so that
  // the sweep never erases what they write. Their checks are made then.
  wire held_write = write_access && (sel_command || sel_bank_bind);

  wire cmd_refused = !status_paused
                   || (sel_command && (apb_pstrb != 4'hF))
                   || (sel_entry_cmd && (entry_op == 2'd3))
                   || (sel_entry_cmd && (entry_op == DNB_ECMD_WRITE) && (meta_state == DNB_SW_ILLEGAL))
                   || (sel_bank_bind && !bind_legal);

  wire flip_write = apb_pwdata[DNB_PHASE_FLIP];

  // The checks of a held write are registered, and the write is answered from
  // the second cycle of its access phase on, so that no write data or strobe
  // reaches PREADY or PSLVERR in the same cycle.
  reg held_seen;
  reg cmd_refused_q;
  reg flip_write_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_seen     <= 1'b0;
      cmd_refused_q <= 1'b0;
      flip_write_q  <= 1'b0;
    end else begin
      held_seen     <= held_write && !apb_pready;
      cmd_refused_q <= cmd_refused;
      flip_write_q  <= flip_write;
    end
  end

  wire held_ready = held_write && held_seen && ms_init_done && !cmd_busy;

  // Accepted commands that run over a unit port
  wire cmd_start = held_ready && !cmd_refused_q && sel_command && !(sel_phase_ctrl && !flip_write_q);
  wire bind_update = held_ready && !cmd_refused_q && sel_bank_bind;

  wire cmd_taken = access && cmd_finished;

  // ===========================================================================
  // APB response
  // ===========================================================================

  wire simple_ready = access && !sel_window && !(apb_pwrite && (sel_command || sel_bank_bind));
  wire held_immediate = held_ready && (cmd_refused_q || sel_bank_bind
                                       || (sel_phase_ctrl && !flip_write_q));

  assign apb_pready = simple_ready || held_immediate || cmd_taken || window_ready;

  assign apb_pslverr = (simple_ready && (!sel_mapped || (apb_pwrite && sel_read_only)))
                     || (held_immediate && cmd_refused_q)
                     || (cmd_taken && cmd_flip_failed) || window_err;

  wire simple_write = simple_ready && apb_pwrite && sel_mapped && !sel_read_only;

  // Read data
  always @(*) begin
    // Read data follows the registered address alone, because the requester
    // samples it only with PREADY in a read access.
    apb_prdata = {DNB_APB_DW{1'b0}};
    if (sel_id) apb_prdata = DNB_ID_VALUE;
    if (sel_version) apb_prdata = DNB_VERSION_VALUE;
    if (sel_ctrl) apb_prdata[DNB_CTRL_PAUSE] = ctrl_pause;
    if (sel_status) begin
      apb_prdata[DNB_STATUS_INIT_DONE] = status_init_done;
      apb_prdata[DNB_STATUS_PAUSED]    = status_paused;
      apb_prdata[DNB_STATUS_PHASE]     = re_phase;
    end
    if (sel_profile_en) apb_prdata[PROFILES-1:0] = profile_en;
    if (sel_bank_bind) apb_prdata[DNB_BANKS*BIND_W-1:0] = bank_bind;
    if (sel_failsafe) apb_prdata[PROFILES*DNB_VERDICT_W-1:0] = failsafe;
    if (sel_miss0) apb_prdata = miss_action[0];
    if (sel_miss1) apb_prdata = miss_action[1];
    if (sel_miss2) apb_prdata = miss_action[2];
    if (sel_int_status) apb_prdata[DNB_INT_W-1:0] = int_status;
    if (sel_int_enable) apb_prdata[DNB_INT_W-1:0] = int_enable;
    if (sel_stage) apb_prdata = stage_rdata;
    if (sel_win_ring) apb_prdata = ring_hu_rb_rdata;
    if (sel_win_cnt) apb_prdata = hc_hu_rb_rdata;
    if (sel_win_errq) apb_prdata = sc_hu_rb_rdata;
  end

  // ===========================================================================
  // Control, status and configuration
  // ===========================================================================

  // Fields of these registers sit in byte 0
  wire byte0_write = simple_write && apb_pstrb[0];

  integer profile;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_pause       <= DNB_CTRL_RESET[DNB_CTRL_PAUSE];
      status_paused    <= DNB_CTRL_RESET[DNB_CTRL_PAUSE];
      status_init_done <= 1'b0;
      profile_en       <= {PROFILES{1'b0}};
      bank_bind        <= {(DNB_BANKS * BIND_W) {1'b0}};
      failsafe         <= DNB_FAILSAFE_RESET[PROFILES*DNB_VERDICT_W-1:0];
      for (profile = 0; profile < PROFILES; profile = profile + 1) begin
        miss_action[profile] <= DNB_MISS_ACTION_RESET;
      end
    end else begin
      status_paused    <= ctrl_pause && ue_hu_idle && ring_hu_idle;
      status_init_done <= ms_init_done;
      if (byte0_write && sel_ctrl) ctrl_pause <= apb_pwdata[DNB_CTRL_PAUSE];
      if (byte0_write && sel_profile_en) profile_en <= apb_pwdata[PROFILES-1:0];
      if (byte0_write && sel_failsafe) failsafe <= apb_pwdata[PROFILES*DNB_VERDICT_W-1:0];
      if (simple_write && sel_miss0) begin
        miss_action[0] <= merge_bytes(miss_action[0], apb_pwdata, apb_pstrb);
      end
      if (simple_write && sel_miss1) begin
        miss_action[1] <= merge_bytes(miss_action[1], apb_pwdata, apb_pstrb);
      end
      if (simple_write && sel_miss2) begin
        miss_action[2] <= merge_bytes(miss_action[2], apb_pwdata, apb_pstrb);
      end
      if (bind_update) bank_bind <= bind_new;
    end
  end

  assign hu_pause       = ctrl_pause;
  assign hu_paused      = status_paused;
  assign hu_profile_en  = profile_en;
  assign hu_bank_bind   = bank_bind;
  assign hu_miss_action = {miss_action[2], miss_action[1], miss_action[0]};
  assign hu_failsafe    = failsafe;

  // ===========================================================================
  // Interrupts
  // ===========================================================================

  wire shadow_error = ss_hu_rvalid && (ss_hu_corrected || ss_hu_uncorrectable);

  reg [DNB_INT_W-1:0] int_event;
  always @(*) begin
    int_event                            = {DNB_INT_W{1'b0}};
    int_event[DNB_INT_INIT_DONE]         = ms_init_done && !status_init_done;
    int_event[DNB_INT_ROW_ERROR]         = as_evt_row_error;
    int_event[DNB_INT_ACT_CORRECTED]     = as_evt_act_corrected;
    int_event[DNB_INT_ACT_UNCORRECTABLE] = as_evt_act_uncorrectable;
    int_event[DNB_INT_CODE_ERROR]        = as_evt_code_error;
    int_event[DNB_INT_SHADOW_ERROR]      = shadow_error;
    int_event[DNB_INT_CPL]               = ring_evt_cpl;
    int_event[DNB_INT_RING_ERROR]        = ring_evt_error;
    int_event[DNB_INT_ERR_UNCORRECTABLE] = sc_evt_uncorrectable;
    int_event[DNB_INT_ERRQ_OVERFLOW]     = sc_evt_overflow;
  end

  // Both registers span two bytes, each written under its own strobe
  wire [DNB_APB_DW-1:0] int_strobe_bits = {
    {8{apb_pstrb[3]}}, {8{apb_pstrb[2]}}, {8{apb_pstrb[1]}}, {8{apb_pstrb[0]}}
  };
  wire [DNB_INT_W-1:0] int_write_bits = apb_pwdata[DNB_INT_W-1:0] & int_strobe_bits[DNB_INT_W-1:0];

  wire [DNB_INT_W-1:0] int_clear = (simple_write && sel_int_status)
                                 ? int_write_bits : {DNB_INT_W{1'b0}};
  wire [DNB_INT_W-1:0] int_status_d = (int_status & ~int_clear) | int_event;
  wire [DNB_INT_W-1:0] int_enable_d = (simple_write && sel_int_enable)
                                    ? (int_enable & ~int_strobe_bits[DNB_INT_W-1:0]) | int_write_bits
                                    : int_enable;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      int_status <= {DNB_INT_W{1'b0}};
      int_enable <= {DNB_INT_W{1'b0}};
      irq        <= 1'b0;
    end else begin
      int_status <= int_status_d;
      int_enable <= int_enable_d;
      irq        <= |(int_status_d & int_enable_d);
    end
  end

  // ===========================================================================
  // Direct access staging and commands
  // ===========================================================================
  dnb_hu_stage u_stage (
      .clk                (clk),
      .rst_n              (rst_n),
      .apb_pwdata         (apb_pwdata),
      .apb_pstrb          (apb_pstrb),
      .simple_write       (simple_write),
      .sel_value          (sel_value),
      .sel_mask           (sel_mask),
      .sel_entry_meta     (sel_entry_meta),
      .sel_entry_status   (sel_entry_status),
      .sel_action_data    (sel_action_data),
      .sel_action_status  (sel_action_status),
      .sel_code_bounds    (sel_code_bounds),
      .sel_code_status    (sel_code_status),
      .stage_rdata        (stage_rdata),
      .meta_state         (meta_state),
      .cmd_start          (cmd_start),
      .sel_entry_cmd      (sel_entry_cmd),
      .sel_action_cmd     (sel_action_cmd),
      .sel_code_cmd       (sel_code_cmd),
      .sel_phase_ctrl     (sel_phase_ctrl),
      .cmd_taken          (cmd_taken),
      .cmd_busy           (cmd_busy),
      .cmd_finished       (cmd_finished),
      .cmd_flip_failed    (cmd_flip_failed),
      .hu_ms_req          (hu_ms_req),
      .hu_ms_op           (hu_ms_op),
      .hu_ms_row          (hu_ms_row),
      .hu_ms_src_row      (hu_ms_src_row),
      .hu_ms_value        (hu_ms_value),
      .hu_ms_mask         (hu_ms_mask),
      .hu_ms_priority     (hu_ms_priority),
      .hu_ms_rule_id      (hu_ms_rule_id),
      .hu_ms_version      (hu_ms_version),
      .hu_ms_poison       (hu_ms_poison),
      .hu_ms_state        (hu_ms_state),
      .hu_ms_bank_en      (hu_ms_bank_en),
      .hu_ms_pair         (hu_ms_pair),
      .ms_hu_gnt          (ms_hu_gnt),
      .ms_hu_rsp_valid    (ms_hu_rsp_valid),
      .ta_rd_value        (ta_rd_value),
      .ta_rd_mask         (ta_rd_mask),
      .ta_rd_priority     (ta_rd_priority),
      .ta_rd_rule_id      (ta_rd_rule_id),
      .ta_rd_version      (ta_rd_version),
      .ta_rd_poison       (ta_rd_poison),
      .ta_rd_state        (ta_rd_state),
      .ta_rd_parity_err   (ta_rd_parity_err),
      .hu_ss_req          (hu_ss_req),
      .hu_ss_we           (hu_ss_we),
      .hu_ss_addr         (hu_ss_addr),
      .hu_ss_wdata        (hu_ss_wdata),
      .ss_hu_ack          (ss_hu_ack),
      .ss_hu_rvalid       (ss_hu_rvalid),
      .ss_hu_rdata        (ss_hu_rdata),
      .ss_hu_corrected    (ss_hu_corrected),
      .ss_hu_uncorrectable(ss_hu_uncorrectable),
      .hu_as_req          (hu_as_req),
      .hu_as_we           (hu_as_we),
      .hu_as_addr         (hu_as_addr),
      .hu_as_wdata        (hu_as_wdata),
      .as_hu_ack          (as_hu_ack),
      .as_hu_rdata        (as_hu_rdata),
      .as_hu_corrected    (as_hu_corrected),
      .as_hu_uncorrectable(as_hu_uncorrectable),
      .hu_re_req          (hu_re_req),
      .hu_re_we           (hu_re_we),
      .hu_re_active       (hu_re_active),
      .hu_re_field        (hu_re_field),
      .hu_re_layer        (hu_re_layer),
      .hu_re_slot         (hu_re_slot),
      .hu_re_lo           (hu_re_lo),
      .hu_re_hi           (hu_re_hi),
      .hu_re_valid        (hu_re_valid),
      .re_hu_ack          (re_hu_ack),
      .re_hu_lo           (re_hu_lo),
      .re_hu_hi           (re_hu_hi),
      .re_hu_valid        (re_hu_valid),
      .re_hu_parity_err   (re_hu_parity_err),
      .hu_re_flip_req     (hu_re_flip_req),
      .re_hu_flip_done    (re_hu_flip_done),
      .re_hu_flip_ok      (re_hu_flip_ok)
  );

  wire unused_inputs = ^{apb_paddr[1:0], apb_pprot, int_strobe_bits[DNB_APB_DW-1:DNB_INT_W]};

endmodule
