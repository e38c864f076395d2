// =============================================================================
// tb_ue.sv : update engine unit testbench
// =============================================================================

module tb_ue;

  `include "dnb_params.vh"
  `include "dnb_entry_defs.vh"
  `include "dnb_key_defs.vh"
  `include "dnb_cmd_defs.vh"

  localparam int BANKS = 8;
  localparam int ROWS = 128;
  localparam int KEY_W = 160;
  localparam int ENTRIES = BANKS * ROWS;
  localparam int AW = 10;
  localparam int VALUE_W = 2 * KEY_W;
  localparam int CONTENT_W = 2 * KEY_W + 27;
  localparam int CMD_TIMEOUT = 100000;
  localparam int HARD_FAULT_WAIT = 300;
  localparam int CMD_OVERHEAD = 110;

  // Completion of one command as the bench sees it
  typedef struct {
    bit [3:0]  status;
    bit [7:0]  reason;
    bit [9:0]  rule_id;
    bit [9:0]  entries;
    bit [15:0] moves;
    int        slots;
    int        cycles;
    int        clears;
    int        commits;
    bit        hard_fault;
  } result_t;

  // A port field as the host writes it
  typedef struct {
    bit [1:0]  mode;
    bit [15:0] lo;
    bit [15:0] hi;
    bit        layer;
    bit [6:0]  code;
  } field_t;

  // A rule command as the host writes it
  typedef struct {
    bit [3:0]         opcode;
    bit [1:0]         profile;
    bit [9:0]         rule_id;
    bit [15:0]        prio;
    bit [15:0]        tag;
    bit [31:0]        action;
    field_t           src;
    field_t           dst;
    bit [VALUE_W-1:0] value;
    bit [VALUE_W-1:0] mask;
  } rule_t;

  // ===========================================================================
  // Clock, reset and bench state
  // ===========================================================================
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  int errors = 0;
  longint cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  logic [2*BANKS-1:0] hu_bank_bind = '0;

  // ===========================================================================
  // Units around the engine
  // ===========================================================================
  logic                  hu_ue_cmd_valid = 1'b0;
  logic [DNB_CMD_W-1:0]  hu_ue_cmd = '0;
  logic                  ue_hu_cmd_ready;
  logic                  ue_hu_cpl_valid;
  logic [3:0]            ue_hu_cpl_status;
  logic [7:0]            ue_hu_cpl_reason;
  logic [9:0]            ue_hu_cpl_rule_id;
  logic [9:0]            ue_hu_cpl_entries;
  logic [15:0]           ue_hu_cpl_moves;
  logic                  hu_ue_cpl_ready = 1'b0;
  logic                  ue_hu_hard_fault;
  logic                  ue_hu_idle;

  logic                  ue_ms_req;
  logic [3:0]            ue_ms_op;
  logic [AW-1:0]         ue_ms_row;
  logic [AW-1:0]         ue_ms_src_row;
  logic [VALUE_W-1:0]    ue_ms_value;
  logic [VALUE_W-1:0]    ue_ms_mask;
  logic [15:0]           ue_ms_priority;
  logic [9:0]            ue_ms_rule_id;
  logic                  ue_ms_version;
  logic                  ue_ms_poison;
  logic [2:0]            ue_ms_state;
  logic [BANKS-1:0]      ue_ms_bank_en;
  logic                  ue_ms_pair;
  logic                  ms_ue_gnt;
  logic                  ms_ue_rsp_valid;

  logic                  sc_ms_req = 1'b0;
  logic [3:0]            sc_ms_op = DNB_OP_NOP;
  logic [AW-1:0]         sc_ms_row = '0;
  logic [VALUE_W-1:0]    sc_ms_value = '0;
  logic [VALUE_W-1:0]    sc_ms_mask = '0;
  logic [15:0]           sc_ms_priority = '0;
  logic [9:0]            sc_ms_rule_id = '0;
  logic                  sc_ms_version = 1'b0;
  logic [2:0]            sc_ms_state = '0;
  logic                  ms_sc_gnt;
  logic                  ms_sc_rsp_valid;

  logic [3:0]            ms_ta_op;
  logic [AW-1:0]         ms_ta_row;
  logic [AW-1:0]         ms_ta_src_row;
  logic [VALUE_W-1:0]    ms_ta_value;
  logic [VALUE_W-1:0]    ms_ta_mask;
  logic [15:0]           ms_ta_priority;
  logic [9:0]            ms_ta_rule_id;
  logic                  ms_ta_version;
  logic                  ms_ta_poison;
  logic [2:0]            ms_ta_state;
  logic [BANKS-1:0]      ms_ta_bank_en;
  logic                  ms_ta_pair;
  logic [VALUE_W-1:0]    ms_ta_ovl_one;
  logic [VALUE_W-1:0]    ms_ta_ovl_zero;
  logic [BANKS-1:0]      ms_ta_ovl_bank;
  logic [9:0]            ms_slot_vec;
  logic                  ms_init_done;
  logic                  as_init_done;
  logic                  ss_init_done;
  logic                  rt_init_done;

  logic [BANKS*KEY_W-1:0] kb_ta_key_s2 = '0;
  logic [BANKS-1:0]       kb_ta_bank_en_s2 = '0;
  logic                   kb_ta_pair_s2 = 1'b0;
  logic [ENTRIES-1:0]     ta_hit_s3;
  logic                   ta_pair_s3;
  logic [ENTRIES*10-1:0]  ta_row_rule_id;
  logic [ENTRIES-1:0]     ta_row_version;
  logic [ENTRIES-1:0]     ta_row_error;
  logic [ENTRIES-1:0]     ta_row_fault;
  logic [ENTRIES-1:0]     ta_row_free;
  logic [ENTRIES*3-1:0]   ta_row_state;
  logic [BANKS-1:0]       ta_bank_empty;
  logic                   ta_err_any;
  logic                   ta_rsp_valid;
  logic [KEY_W-1:0]       ta_rd_value;
  logic [KEY_W-1:0]       ta_rd_mask;
  logic [15:0]            ta_rd_priority;
  logic [9:0]             ta_rd_rule_id;
  logic                   ta_rd_version;
  logic                   ta_rd_poison;
  logic [2:0]             ta_rd_state;
  logic                   ta_rd_parity_err;
  logic [ENTRIES-1:0]     ta_ovl_hit;
  logic [ENTRIES-1:0]     ta_ovl_prec;
  logic                   ta_ovl_err;

  logic                  ue_ss_req;
  logic                  ue_ss_we;
  logic [AW-1:0]         ue_ss_addr;
  logic [CONTENT_W-1:0]  ue_ss_wdata;
  logic                  ss_ue_ack;
  logic                  ss_ue_rvalid;
  logic [CONTENT_W-1:0]  ss_ue_rdata;
  logic                  ss_ue_corrected;
  logic                  ss_ue_uncorrectable;
  logic                  sc_ss_req = 1'b0;
  logic [AW-1:0]         sc_ss_addr = '0;
  logic                  ss_sc_ack;
  logic                  ss_sc_rvalid;
  logic [CONTENT_W-1:0]  ss_sc_rdata;
  logic                  ss_sc_corrected;
  logic                  ss_sc_uncorrectable;
  logic                  ss_hu_ack;
  logic                  ss_hu_rvalid;
  logic [CONTENT_W-1:0]  ss_hu_rdata;
  logic                  ss_hu_corrected;
  logic                  ss_hu_uncorrectable;

  logic                  hu_as_req = 1'b0;
  logic [10:0]           hu_as_addr = '0;
  logic                  as_hu_ack;
  logic [31:0]           as_hu_rdata;
  logic                  as_hu_corrected;
  logic                  as_hu_uncorrectable;
  logic                  ue_as_req;
  logic                  ue_as_we;
  logic [10:0]           ue_as_addr;
  logic [31:0]           ue_as_wdata;
  logic                  as_ue_ack;
  logic [31:0]           as_ue_rdata;
  logic                  as_ue_corrected;
  logic                  as_ue_uncorrectable;
  logic                  res_valid;
  logic [15:0]           res_tag;
  logic [1:0]            res_profile;
  logic                  res_hit;
  logic [9:0]            res_rule_id;
  logic [31:0]           res_action;
  logic                  res_error;
  logic                  as_evt_row_error;
  logic                  as_evt_code_error;
  logic                  as_evt_act_corrected;
  logic                  as_evt_act_uncorrectable;

  logic                  ue_re_field;
  logic                  ue_re_layer;
  logic [5:0]            ue_re_slot;
  logic [15:0]           re_ue_lo;
  logic [15:0]           re_ue_hi;
  logic                  re_ue_valid;
  logic                  re_ue_parity_err;

  logic                  ue_rt_req;
  logic                  ue_rt_we;
  logic [9:0]            ue_rt_addr;
  logic [119:0]          ue_rt_wdata;
  logic                  rt_ue_ack;
  logic                  rt_ue_rvalid;
  logic [119:0]          rt_ue_rdata;
  logic                  rt_ue_corrected;
  logic                  rt_ue_uncorrectable;
  logic                  rt_sc_ack;
  logic                  rt_sc_rvalid;
  logic [119:0]          rt_sc_rdata;
  logic                  rt_sc_uncorrectable;
  logic                  rt_err_valid;
  logic                  rt_err_uncorrectable;
  logic [9:0]            rt_err_addr;

  logic                  ue_hc_clear_req;
  logic [9:0]            ue_hc_clear_id;
  logic                  hc_ue_clear_ack = 1'b0;
  logic                  ue_sc_repair_wait;
  logic                  ue_sc_cmd_active;
  logic [9:0]            ue_sc_cmd_rule_id;
  logic                  ue_sc_cmd_version;
  logic                  sc_ue_hard_fault = 1'b0;

  dnb_ms_sched #(
      .BANKS(BANKS),
      .ROWS (ROWS),
      .KEY_W(KEY_W)
  ) u_ms (
      .clk            (clk),
      .rst_n          (rst_n),
      .ue_ms_req      (ue_ms_req),
      .ue_ms_op       (ue_ms_op),
      .ue_ms_row      (ue_ms_row),
      .ue_ms_src_row  (ue_ms_src_row),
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
      .sc_ms_req      (sc_ms_req),
      .sc_ms_op       (sc_ms_op),
      .sc_ms_row      (sc_ms_row),
      .sc_ms_src_row  ('0),
      .sc_ms_value    (sc_ms_value),
      .sc_ms_mask     (sc_ms_mask),
      .sc_ms_priority (sc_ms_priority),
      .sc_ms_rule_id  (sc_ms_rule_id),
      .sc_ms_version  (sc_ms_version),
      .sc_ms_poison   (1'b0),
      .sc_ms_state    (sc_ms_state),
      .sc_ms_bank_en  ('0),
      .sc_ms_pair     (1'b0),
      .ms_sc_gnt      (ms_sc_gnt),
      .ms_sc_rsp_valid(ms_sc_rsp_valid),
      .hu_ms_req      (1'b0),
      .hu_ms_op       (DNB_OP_NOP),
      .hu_ms_row      ('0),
      .hu_ms_src_row  ('0),
      .hu_ms_value    ('0),
      .hu_ms_mask     ('0),
      .hu_ms_priority ('0),
      .hu_ms_rule_id  ('0),
      .hu_ms_version  (1'b0),
      .hu_ms_poison   (1'b0),
      .hu_ms_state    ('0),
      .hu_ms_bank_en  ('0),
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
      .as_init_done   (as_init_done),
      .ss_init_done   (ss_init_done),
      .rt_init_done   (rt_init_done),
      .hc_init_done   (1'b1),
      .ms_init_done   (ms_init_done)
  );

  dnb_ta_array #(
      .BANKS(BANKS),
      .ROWS (ROWS),
      .KEY_W(KEY_W)
  ) u_ta (
      .clk             (clk),
      .rst_n           (rst_n),
      .kb_ta_key_s2    (kb_ta_key_s2),
      .kb_ta_bank_en_s2(kb_ta_bank_en_s2),
      .kb_ta_pair_s2   (kb_ta_pair_s2),
      .ta_hit_s3       (ta_hit_s3),
      .ta_pair_s3      (ta_pair_s3),
      .ta_row_rule_id  (ta_row_rule_id),
      .ta_row_version  (ta_row_version),
      .ta_row_error    (ta_row_error),
      .ta_row_fault    (ta_row_fault),
      .ta_row_free     (ta_row_free),
      .ta_row_state    (ta_row_state),
      .ta_bank_empty   (ta_bank_empty),
      .ta_err_any      (ta_err_any),
      .ms_ta_op        (ms_ta_op),
      .ms_ta_row       (ms_ta_row),
      .ms_ta_src_row   (ms_ta_src_row),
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
      .ta_rsp_valid    (ta_rsp_valid),
      .ta_rd_value     (ta_rd_value),
      .ta_rd_mask      (ta_rd_mask),
      .ta_rd_priority  (ta_rd_priority),
      .ta_rd_rule_id   (ta_rd_rule_id),
      .ta_rd_version   (ta_rd_version),
      .ta_rd_poison    (ta_rd_poison),
      .ta_rd_state     (ta_rd_state),
      .ta_rd_parity_err(ta_rd_parity_err),
      .ta_ovl_hit      (ta_ovl_hit),
      .ta_ovl_prec     (ta_ovl_prec),
      .ta_ovl_err      (ta_ovl_err)
  );

  dnb_ss_store u_ss (
      .clk                (clk),
      .rst_n              (rst_n),
      .ue_ss_req          (ue_ss_req),
      .ue_ss_we           (ue_ss_we),
      .ue_ss_addr         (ue_ss_addr),
      .ue_ss_wdata        (ue_ss_wdata),
      .ss_ue_ack          (ss_ue_ack),
      .ss_ue_rvalid       (ss_ue_rvalid),
      .ss_ue_rdata        (ss_ue_rdata),
      .ss_ue_corrected    (ss_ue_corrected),
      .ss_ue_uncorrectable(ss_ue_uncorrectable),
      .sc_ss_req          (sc_ss_req),
      .sc_ss_we           (1'b0),
      .sc_ss_addr         (sc_ss_addr),
      .sc_ss_wdata        ('0),
      .ss_sc_ack          (ss_sc_ack),
      .ss_sc_rvalid       (ss_sc_rvalid),
      .ss_sc_rdata        (ss_sc_rdata),
      .ss_sc_corrected    (ss_sc_corrected),
      .ss_sc_uncorrectable(ss_sc_uncorrectable),
      .hu_ss_req          (1'b0),
      .hu_ss_we           (1'b0),
      .hu_ss_addr         ('0),
      .hu_ss_wdata        ('0),
      .ss_hu_ack          (ss_hu_ack),
      .ss_hu_rvalid       (ss_hu_rvalid),
      .ss_hu_rdata        (ss_hu_rdata),
      .ss_hu_corrected    (ss_hu_corrected),
      .ss_hu_uncorrectable(ss_hu_uncorrectable),
      .ss_init_done       (ss_init_done),
      .sc_scrub_en        (1'b0),
      .ss_err_valid       (),
      .ss_err_uncorrectable(),
      .ss_err_addr        (),
      .ss_err_lanes       ()
  );

  dnb_as_store u_as (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .pr_hit_s7               (1'b0),
      .pr_entry_s7             ('0),
      .pr_rule_id_s7           ('0),
      .pr_version_s7           (1'b0),
      .pr_error_s7             (1'b0),
      .pr_side_s7              ('0),
      .pr_hit_s7_d             (1'b0),
      .pr_rule_id_s7_d         ('0),
      .pr_version_s7_d         (1'b0),
      .ms_slot_vec             (ms_slot_vec),
      .hu_miss_action          ('0),
      .hu_failsafe             ('0),
      .hu_as_req               (hu_as_req),
      .hu_as_we                (1'b0),
      .hu_as_addr              (hu_as_addr),
      .hu_as_wdata             ('0),
      .as_hu_ack               (as_hu_ack),
      .as_hu_rdata             (as_hu_rdata),
      .as_hu_corrected         (as_hu_corrected),
      .as_hu_uncorrectable     (as_hu_uncorrectable),
      .ue_as_req               (ue_as_req),
      .ue_as_we                (ue_as_we),
      .ue_as_addr              (ue_as_addr),
      .ue_as_wdata             (ue_as_wdata),
      .as_ue_ack               (as_ue_ack),
      .as_ue_rdata             (as_ue_rdata),
      .as_ue_corrected         (as_ue_corrected),
      .as_ue_uncorrectable     (as_ue_uncorrectable),
      .as_init_done            (as_init_done),
      .res_valid               (res_valid),
      .res_tag                 (res_tag),
      .res_profile             (res_profile),
      .res_hit                 (res_hit),
      .res_rule_id             (res_rule_id),
      .res_action              (res_action),
      .res_error               (res_error),
      .as_evt_row_error        (as_evt_row_error),
      .as_evt_code_error       (as_evt_code_error),
      .as_evt_act_corrected    (as_evt_act_corrected),
      .as_evt_act_uncorrectable(as_evt_act_uncorrectable),
      .as_res_frame_len        (),
      .sc_scrub_en             (1'b0),
      .as_err_valid            (),
      .as_err_uncorrectable    (),
      .as_err_addr             (),
      .as_err_scrub            ()
  );

  dnb_ue_rtab u_rt (
      .clk                 (clk),
      .rst_n               (rst_n),
      .ue_rt_req           (ue_rt_req),
      .ue_rt_we            (ue_rt_we),
      .ue_rt_addr          (ue_rt_addr),
      .ue_rt_wdata         (ue_rt_wdata),
      .rt_ue_ack           (rt_ue_ack),
      .rt_ue_rvalid        (rt_ue_rvalid),
      .rt_ue_rdata         (rt_ue_rdata),
      .rt_ue_corrected     (rt_ue_corrected),
      .rt_ue_uncorrectable (rt_ue_uncorrectable),
      .sc_rt_req           (1'b0),
      .sc_rt_addr          ('0),
      .rt_sc_ack           (rt_sc_ack),
      .rt_sc_rvalid        (rt_sc_rvalid),
      .rt_sc_rdata         (rt_sc_rdata),
      .rt_sc_uncorrectable (rt_sc_uncorrectable),
      .rt_init_done        (rt_init_done),
      .rt_err_valid        (rt_err_valid),
      .rt_err_uncorrectable(rt_err_uncorrectable),
      .rt_err_addr         (rt_err_addr)
  );

  dnb_ue_engine #(
      .BANKS(BANKS),
      .ROWS (ROWS),
      .KEY_W(KEY_W)
  ) dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .ms_init_done       (ms_init_done),
      .hu_bank_bind       (hu_bank_bind),
      .hu_ue_cmd_valid    (hu_ue_cmd_valid),
      .hu_ue_cmd          (hu_ue_cmd),
      .ue_hu_cmd_ready    (ue_hu_cmd_ready),
      .ue_hu_cpl_valid    (ue_hu_cpl_valid),
      .ue_hu_cpl_status   (ue_hu_cpl_status),
      .ue_hu_cpl_reason   (ue_hu_cpl_reason),
      .ue_hu_cpl_rule_id  (ue_hu_cpl_rule_id),
      .ue_hu_cpl_entries  (ue_hu_cpl_entries),
      .ue_hu_cpl_moves    (ue_hu_cpl_moves),
      .hu_ue_cpl_ready    (hu_ue_cpl_ready),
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
      .ss_ue_rdata        (ss_ue_rdata),
      .ss_ue_corrected    (ss_ue_corrected),
      .ss_ue_uncorrectable(ss_ue_uncorrectable),
      .ue_as_req          (ue_as_req),
      .ue_as_we           (ue_as_we),
      .ue_as_addr         (ue_as_addr),
      .ue_as_wdata        (ue_as_wdata),
      .as_ue_ack          (as_ue_ack),
      .as_ue_rdata        (as_ue_rdata),
      .as_ue_corrected    (as_ue_corrected),
      .as_ue_uncorrectable(as_ue_uncorrectable),
      .ue_re_field        (ue_re_field),
      .ue_re_layer        (ue_re_layer),
      .ue_re_slot         (ue_re_slot),
      .re_ue_lo           (re_ue_lo),
      .re_ue_hi           (re_ue_hi),
      .re_ue_valid        (re_ue_valid),
      .re_ue_parity_err   (re_ue_parity_err),
      .ue_rt_req          (ue_rt_req),
      .ue_rt_we           (ue_rt_we),
      .ue_rt_addr         (ue_rt_addr),
      .ue_rt_wdata        (ue_rt_wdata),
      .rt_ue_ack          (rt_ue_ack),
      .rt_ue_rvalid       (rt_ue_rvalid),
      .rt_ue_rdata        (rt_ue_rdata),
      .rt_ue_corrected    (rt_ue_corrected),
      .rt_ue_uncorrectable(rt_ue_uncorrectable),
      .ue_hc_clear_req    (ue_hc_clear_req),
      .ue_hc_clear_id     (ue_hc_clear_id),
      .hc_ue_clear_ack    (hc_ue_clear_ack),
      .ue_sc_repair_wait  (ue_sc_repair_wait),
      .ue_sc_cmd_active   (ue_sc_cmd_active),
      .ue_sc_cmd_rule_id  (ue_sc_cmd_rule_id),
      .ue_sc_cmd_version  (ue_sc_cmd_version),
      .sc_ue_hard_fault   (sc_ue_hard_fault),
      .rs_ue_req          (1'b0),
      .rs_ue_op           (2'd0),
      .rs_ue_first        (1'b0),
      .rs_ue_rule_id      ('0),
      .rs_ue_version      (1'b0),
      .rs_ue_phase        (1'b0),
      .rs_ue_src          ('0),
      .rs_ue_dst          ('0),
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

  // The engine at the proof size, 8 entries and 8-bit port fields, built so
  // that every run elaborates it. Its inputs are held idle.
  dnb_ue_engine #(
      .BANKS       (2),
      .ROWS        (4),
      .KEY_W       (48),
      .PORT_W      (8),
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
  ) u_small (
      .clk                (clk),
      .rst_n              (rst_n),
      .ms_init_done       (1'b0),
      .hu_bank_bind       (4'b0101),
      .hu_ue_cmd_valid    (1'b0),
      .hu_ue_cmd          ('0),
      .ue_hu_cmd_ready    (),
      .ue_hu_cpl_valid    (),
      .ue_hu_cpl_status   (),
      .ue_hu_cpl_reason   (),
      .ue_hu_cpl_rule_id  (),
      .ue_hu_cpl_entries  (),
      .ue_hu_cpl_moves    (),
      .hu_ue_cpl_ready    (1'b0),
      .ue_hu_hard_fault   (),
      .ue_hu_idle         (),
      .ue_ms_req          (),
      .ue_ms_op           (),
      .ue_ms_row          (),
      .ue_ms_src_row      (),
      .ue_ms_value        (),
      .ue_ms_mask         (),
      .ue_ms_priority     (),
      .ue_ms_rule_id      (),
      .ue_ms_version      (),
      .ue_ms_poison       (),
      .ue_ms_state        (),
      .ue_ms_bank_en      (),
      .ue_ms_pair         (),
      .ms_ue_gnt          (1'b0),
      .ms_ue_rsp_valid    (1'b0),
      .ta_ovl_hit         ('0),
      .ta_ovl_prec        ('0),
      .ta_ovl_err         (1'b0),
      .ta_err_any         (1'b0),
      .ta_row_free        ('1),
      .ta_row_rule_id     ('0),
      .ta_row_version     ('0),
      .ta_row_state       ('0),
      .ta_row_error       ('0),
      .ue_ss_req          (),
      .ue_ss_we           (),
      .ue_ss_addr         (),
      .ue_ss_wdata        (),
      .ss_ue_ack          (1'b0),
      .ss_ue_rvalid       (1'b0),
      .ss_ue_rdata        ('0),
      .ss_ue_corrected    (1'b0),
      .ss_ue_uncorrectable(1'b0),
      .ue_as_req          (),
      .ue_as_we           (),
      .ue_as_addr         (),
      .ue_as_wdata        (),
      .as_ue_ack          (1'b0),
      .as_ue_rdata        ('0),
      .as_ue_corrected    (1'b0),
      .as_ue_uncorrectable(1'b0),
      .ue_re_field        (),
      .ue_re_layer        (),
      .ue_re_slot         (),
      .re_ue_lo           ('0),
      .re_ue_hi           ('0),
      .re_ue_valid        (1'b0),
      .re_ue_parity_err   (1'b0),
      .ue_rt_req          (),
      .ue_rt_we           (),
      .ue_rt_addr         (),
      .ue_rt_wdata        (),
      .rt_ue_ack          (1'b0),
      .rt_ue_rvalid       (1'b0),
      .rt_ue_rdata        ('0),
      .rt_ue_corrected    (1'b0),
      .rt_ue_uncorrectable(1'b0),
      .ue_hc_clear_req    (),
      .ue_hc_clear_id     (),
      .hc_ue_clear_ack    (1'b0),
      .ue_sc_repair_wait  (),
      .ue_sc_cmd_active   (),
      .ue_sc_cmd_rule_id  (),
      .ue_sc_cmd_version  (),
      .sc_ue_hard_fault   (1'b0),
      .rs_ue_req          (1'b0),
      .rs_ue_op           (2'd0),
      .rs_ue_first        (1'b0),
      .rs_ue_rule_id      ('0),
      .rs_ue_version      (1'b0),
      .rs_ue_phase        (1'b0),
      .rs_ue_src          ('0),
      .rs_ue_dst          ('0),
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
  // Behavioural code table and counter clear
  // ===========================================================================
  bit [15:0] ct_lo[2][2][64];
  bit [15:0] ct_hi[2][2][64];
  bit        ct_valid[2][2][64];
  bit        ct_perr[2][2][64];

  assign re_ue_lo         = ct_lo[ue_re_field][ue_re_layer][ue_re_slot];
  assign re_ue_hi         = ct_hi[ue_re_field][ue_re_layer][ue_re_slot];
  assign re_ue_valid      = ct_valid[ue_re_field][ue_re_layer][ue_re_slot];
  assign re_ue_parity_err = ct_perr[ue_re_field][ue_re_layer][ue_re_slot];

  // Counter clear, acknowledged a few cycles after the request
  int clear_log = 0;
  bit [9:0] clear_last_id;

  always @(posedge clk) begin
    hc_ue_clear_ack <= 1'b0;
    if (ue_hc_clear_req && !hc_ue_clear_ack && ($urandom % 3 == 0)) begin
      hc_ue_clear_ack <= 1'b1;
      clear_log++;
      clear_last_id = ue_hc_clear_id;
    end
  end

  `include "dnb_ue_bench.svh"

  // ===========================================================================
  // Row snapshots
  // ===========================================================================
  bit [KEY_W-1:0] row_value[ENTRIES];
  bit [KEY_W-1:0] row_mask[ENTRIES];
  bit [15:0]      row_priority[ENTRIES];
  event snapshot_event;

  for (genvar b = 0; b < BANKS; b++) begin : g_rows
    always @(snapshot_event) begin
      for (int r = 0; r < ROWS; r++) begin
        row_value[b*ROWS+r]    = u_ta.g_bank[b].u_bank.ta_value_q[r];
        row_mask[b*ROWS+r]     = u_ta.g_bank[b].u_bank.ta_mask_q[r];
        row_priority[b*ROWS+r] = u_ta.g_bank[b].u_bank.ta_priority_q[r];
      end
    end
  end

  task automatic snapshot();
    ->snapshot_event;
    #0;
    #0;
  endtask

  // ===========================================================================
  // Reference model of the rule commands
  // ===========================================================================
  bit        m_in_use[1024];
  bit        m_version[1024];
  bit [1:0]  m_profile[1024];
  int        m_count[1024];
  rule_t     m_rule[1024];
  bit        m_rt_bad[1024];

  // Prefixes of the minimal cover of [lo, hi]
  function automatic int prefix_count(int lo, int hi);
    int count = 0;
    longint start = lo;
    while (start <= hi) begin
      int size = 1;
      while ((start % (size * 2)) == 0 && start + size * 2 - 1 <= hi && size < 65536) size *= 2;
      start += size;
      count++;
    end
    return count;
  endfunction

  // Does a ternary port pattern meet a field of a rule
  function automatic bit field_meets(field_t f, bit [15:0] value, bit [15:0] mask);
    longint start = f.lo;
    if (f.mode != DNB_PM_RANGE) return 1;
    while (start <= f.hi) begin
      int size = 1;
      bit [15:0] prefix_mask;
      while ((start % (size * 2)) == 0 && start + size * 2 - 1 <= f.hi && size < 65536) size *= 2;
      prefix_mask = 16'(size - 1);
      if (((16'(start) ^ value) & ~prefix_mask & ~mask) == 0) return 1;
      start += size;
    end
    return 0;
  endfunction

  function automatic int field_count(field_t f);
    return (f.mode == DNB_PM_RANGE) ? prefix_count(f.lo, f.hi) : 1;
  endfunction

  function automatic int banks_of(bit [1:0] profile);
    int n = 0;
    for (int b = 0; b < BANKS; b++) begin
      bit [1:0] bind_code = hu_bank_bind[2*b+:2];
      if (profile == DNB_PROF_IPV6) begin
        if (b % 2 == 0 && bind_code == DNB_BIND_IPV6 && hu_bank_bind[2*(b+1)+:2] == DNB_BIND_IPV6) n++;
      end else if (bind_code == ((profile == DNB_PROF_IPV4) ? DNB_BIND_IPV4 : DNB_BIND_EGRESS)) begin
        n++;
      end
    end
    return n;
  endfunction

  function automatic int free_of(bit [1:0] profile);
    int used = 0;
    for (int id = 0; id < 1024; id++) begin
      if (m_in_use[id] && m_profile[id] == profile) used += m_count[id];
    end
    return banks_of(profile) * ROWS - used;
  endfunction

  // Record of a rule command, bit n in bit n mod 64 of word n / 64
  function automatic bit [DNB_CMD_W-1:0] record_of(rule_t r);
    bit [DNB_CMD_W-1:0] rec = '0;
    rec[3:0]     = r.opcode;
    rec[9:8]     = r.profile;
    rec[25:16]   = r.rule_id;
    rec[47:32]   = r.prio;
    rec[63:48]   = r.tag;
    rec[95:64]   = r.action;
    rec[128+:64] = {17'd0, r.src.code, 3'd0, r.src.layer, 2'd0, r.src.mode, r.src.hi, r.src.lo};
    rec[192+:64] = {17'd0, r.dst.code, 3'd0, r.dst.layer, 2'd0, r.dst.mode, r.dst.hi, r.dst.lo};
    rec[256+:320] = r.value;
    rec[576+:320] = r.mask;
    return rec;
  endfunction

  // Expected status from the record alone, in the order of the check table.
  // NO_SLOT cannot be foreseen, so a command that passes every check may
  // also end with it.
  function automatic void expect_of(bit [DNB_CMD_W-1:0] rec, output bit [3:0] status,
                                    output bit [7:0] reason, output int count);
    bit [3:0] opcode = rec[3:0];
    bit [1:0] profile = rec[9:8];
    bit [9:0] id = rec[25:16];
    bit [63:0] w0 = rec[63:0];
    bit [63:0] fields[2];
    bit reserved = 1'b0;
    bit bad_mode = 1'b0, bad_order = 1'b0, bad_layer = 1'b0, bad_code = 1'b0, bad_table = 1'b0;
    fields[0] = rec[128+:64];
    fields[1] = rec[192+:64];
    status = DNB_CS_OK;
    reason = 0;
    count = 0;

    if (opcode != 1 && opcode != 2 && opcode != 3) begin
      status = DNB_CS_MALFORMED; reason = 1; return;
    end
    if (|w0[7:4] || |w0[15:10] || |w0[31:26]) begin
      status = DNB_CS_MALFORMED; reason = 2; return;
    end
    if (opcode != 2) begin
      if (profile == 3) begin
        status = DNB_CS_MALFORMED; reason = 3; return;
      end
      reserved = |rec[127:96] || |rec[1023:896];
      for (int f = 0; f < 2; f++) begin
        reserved |= |fields[f][35:34] || |fields[f][39:37] || |fields[f][63:47];
      end
      for (int i = 0; i < 320; i++) begin
        if ((profile != DNB_PROF_IPV6 && i >= 160) || filled_bit(profile, i)) begin
          reserved |= rec[256+i] | rec[576+i];
        end
      end
      if (reserved) begin
        status = DNB_CS_MALFORMED; reason = 2; return;
      end
      for (int f = 0; f < 2; f++) begin
        bit [1:0] mode = fields[f][33:32];
        bit [15:0] lo = fields[f][15:0];
        bit [15:0] hi = fields[f][31:16];
        bit [6:0] code = fields[f][46:40];
        bit layer = fields[f][36];
        if (mode == 3) bad_mode = 1;
        if ((mode == 1 || mode == 2) && lo > hi) bad_order = 1;
        if (mode == 2 && layer && profile == DNB_PROF_IPV6) bad_layer = 1;
        if (mode == 2 && (code == 0 || code > 64)) bad_code = 1;
        if (mode == 2 && code >= 1 && code <= 64) begin
          if (!ct_valid[f][layer][code-1] || ct_perr[f][layer][code-1]
              || ct_lo[f][layer][code-1] != lo || ct_hi[f][layer][code-1] != hi) bad_table = 1;
        end
      end
      if (bad_mode) begin status = DNB_CS_MALFORMED; reason = 4; return; end
      if (bad_order) begin status = DNB_CS_MALFORMED; reason = 5; return; end
      if (bad_layer) begin status = DNB_CS_MALFORMED; reason = 6; return; end
      if (bad_code) begin status = DNB_CS_MALFORMED; reason = 7; return; end
      if (|(rec[256+:320] & rec[576+:320])) begin status = DNB_CS_MALFORMED; reason = 8; return; end
      if (bad_table) begin status = DNB_CS_MALFORMED; reason = 9; return; end
    end
    if (m_rt_bad[id]) begin status = DNB_CS_UNCORRECTABLE; return; end
    if (opcode == 1 && m_in_use[id]) begin status = DNB_CS_EXISTS; return; end
    if (opcode != 1 && !m_in_use[id]) begin status = DNB_CS_NOT_FOUND; return; end
    if (opcode == 3 && m_profile[id] != profile) begin status = DNB_CS_MALFORMED; reason = 10; return; end
    if (opcode == 2) return;
    begin
      field_t s, d;
      s.mode = fields[0][33:32]; s.lo = fields[0][15:0]; s.hi = fields[0][31:16];
      d.mode = fields[1][33:32]; d.lo = fields[1][15:0]; d.hi = fields[1][31:16];
      count = field_count(s) * field_count(d);
      if (count > free_of(profile)) begin
        status = DNB_CS_TABLE_FULL;
        count = 0;
      end
    end
  endfunction

  function automatic rule_t rule_from(bit [DNB_CMD_W-1:0] rec);
    rule_t r;
    r.opcode    = rec[3:0];
    r.profile   = rec[9:8];
    r.rule_id   = rec[25:16];
    r.prio  = rec[47:32];
    r.tag       = rec[63:48];
    r.action    = rec[95:64];
    r.src.lo    = rec[128+:16];
    r.src.hi    = rec[144+:16];
    r.src.mode  = rec[160+:2];
    r.src.layer = rec[164];
    r.src.code  = rec[168+:7];
    r.dst.lo    = rec[192+:16];
    r.dst.hi    = rec[208+:16];
    r.dst.mode  = rec[224+:2];
    r.dst.layer = rec[228];
    r.dst.code  = rec[232+:7];
    r.value     = rec[256+:320];
    r.mask      = rec[576+:320];
    return r;
  endfunction

  // Precedence, prio 0 first and then the lower rule ID
  function automatic bit precedes(bit [9:0] a, bit [9:0] b);
    return {m_rule[a].prio, a} < {m_rule[b].prio, b};
  endfunction

  // ===========================================================================
  // Command driver
  // ===========================================================================
  int slot_count = 0;
  int commit_count = 0;
  always @(posedge clk) begin
    if (ms_ue_gnt) slot_count++;
    if (ms_ue_gnt && (ue_ms_op == DNB_OP_COMMIT || ue_ms_op == DNB_OP_SWAP)) commit_count++;
  end

  int retire_cycle = 0;
  always @(posedge clk) begin
    if (ms_ue_gnt && ue_ms_op == DNB_OP_RETIRE) retire_cycle = int'(cycle);
  end

  task automatic send(bit [DNB_CMD_W-1:0] rec, output result_t res);
    int start_slots;
    int start_clears;
    int start_commits;
    int start_cycle;
    int guard = 0;
    repeat ($urandom % 12) @(posedge clk);
    hu_ue_cmd_valid <= 1'b1;
    hu_ue_cmd       <= rec;
    do @(posedge clk); while (!ue_hu_cmd_ready);
    start_slots   = slot_count;
    start_clears  = clear_log;
    start_commits = commit_count;
    start_cycle   = int'(cycle);
    hu_ue_cmd_valid <= 1'b0;
    hu_ue_cmd       <= '0;
    res.hard_fault = 1'b0;
    forever begin
      @(posedge clk);
      guard++;
      if (guard > CMD_TIMEOUT) begin
        $error("watchdog: no completion after %0d cycles, engine state %0d, placement state %0d, repair wait %0d, faults %0d",
               CMD_TIMEOUT, dut.u_control.state, dut.u_place.state, ue_sc_repair_wait, $countones(ta_row_fault));
        $finish;
      end
      if (ue_hu_cpl_valid) begin
        if ($urandom % 4 == 0) hu_ue_cpl_ready <= 1'b1;
        if (hu_ue_cpl_ready) begin
          res.status     = ue_hu_cpl_status;
          res.reason     = ue_hu_cpl_reason;
          res.rule_id    = ue_hu_cpl_rule_id;
          res.entries    = ue_hu_cpl_entries;
          res.moves      = ue_hu_cpl_moves;
          res.hard_fault = ue_hu_hard_fault;
          hu_ue_cpl_ready <= 1'b0;
          break;
        end
      end
    end
    res.slots   = slot_count - start_slots;
    res.cycles  = int'(cycle) - start_cycle;
    res.clears  = clear_log - start_clears;
    res.commits = commit_count - start_commits;
  endtask

  // ===========================================================================
  // Table checks after a command
  // ===========================================================================
  // Rows of every rule against its expansion count, no PENDING row, every
  // VALID row owned by a live rule under its live version
  task automatic check_rows();
    int valid_count[1024];
    for (int id = 0; id < 1024; id++) valid_count[id] = 0;
    for (int row = 0; row < ENTRIES; row++) begin
      bit [2:0] st = state_of(row);
      bit [9:0] id = rule_of(row);
      if (st == DNB_ST_PENDING) fail($sformatf("row %0d left PENDING (rule %0d)", row, id));
      else if (st == DNB_ST_VALID) begin
        if (!m_in_use[id]) begin
          fail($sformatf("row %0d VALID for rule %0d, which is not in use", row, id));
        end else if (ta_row_version[row] != m_version[id]) begin
          fail($sformatf("row %0d of rule %0d has version %0d, live is %0d", row, id,
                         ta_row_version[row], m_version[id]));
        end else if (!in_scope(m_profile[id], row)) begin
          if (!(m_profile[id] == DNB_PROF_IPV6 && in_scope(DNB_PROF_IPV6, row - ROWS)
                && state_of(row - ROWS) == DNB_ST_VALID && rule_of(row - ROWS) == id)) begin
            fail($sformatf("row %0d of rule %0d outside its profile's banks", row, id));
          end
        end else begin
          valid_count[id]++;
        end
      end else if (st != DNB_ST_FREE) begin
        fail($sformatf("row %0d in illegal state %b", row, st));
      end
    end
    for (int id = 0; id < 1024; id++) begin
      int expected = m_in_use[id] ? m_count[id] : 0;
      if (valid_count[id] != expected) begin
        fail($sformatf("rule %0d holds %0d VALID entries, its expansion is %0d", id, valid_count[id],
                       expected));
      end
    end
  endtask

  // Overlapping VALID entries of different rules in precedence order
  task automatic check_order(bit [1:0] profile);
    int pos[$];
    snapshot();
    for (int row = 0; row < ENTRIES; row++) begin
      if (in_scope(profile, row) && state_of(row) == DNB_ST_VALID) pos.push_back(row);
    end
    for (int i = 0; i < pos.size(); i++) begin
      for (int j = i + 1; j < pos.size(); j++) begin
        int a = pos[i], b = pos[j];
        bit [9:0] ra = rule_of(a), rb = rule_of(b);
        bit overlap;
        if (ra == rb) continue;
        overlap = ((row_value[a] ^ row_value[b]) & ~row_mask[a] & ~row_mask[b]) == '0;
        if (overlap && profile == DNB_PROF_IPV6) begin
          overlap = ((row_value[a+ROWS] ^ row_value[b+ROWS]) & ~row_mask[a+ROWS] & ~row_mask[b+ROWS]) == '0;
        end
        if (overlap && !precedes(ra, rb)) begin
          fail($sformatf("row %0d (rule %0d) overlaps row %0d (rule %0d) but follows it in precedence",
                         a, ra, b, rb));
        end
      end
    end
  endtask

  // VALID rows of other rules that overlap some entry of a rule, the bound
  // on the moves of its command
  function automatic int overlapped_rows(rule_t r);
    int n = 0;
    bit pair = (r.profile == DNB_PROF_IPV6);
    int sport = pair ? 257 : 65;
    int dport = pair ? 273 : 81;
    for (int row = 0; row < ENTRIES; row++) begin
      bit [VALUE_W-1:0] value, mask;
      bit meets = 1;
      if (!in_scope(r.profile, row) || state_of(row) != DNB_ST_VALID || rule_of(row) == r.rule_id) continue;
      value = {pair ? row_value[row+ROWS] : {KEY_W{1'b0}}, row_value[row]};
      mask  = {pair ? row_mask[row+ROWS] : {KEY_W{1'b1}}, row_mask[row]};
      for (int i = 1; i < VALUE_W; i++) begin
        if (!filled_bit(r.profile, i) && !mask[i] && !r.mask[i] && value[i] != r.value[i]) meets = 0;
      end
      meets &= field_meets(r.src, value[sport+:16], mask[sport+:16]);
      meets &= field_meets(r.dst, value[dport+:16], mask[dport+:16]);
      if (r.src.mode == DNB_PM_CODED) begin
        int at = pair ? 297 : (r.src.layer ? 112 : 105);
        if (((value[at+:7] ^ r.src.code) & ~mask[at+:7]) != 0) meets = 0;
      end
      if (r.dst.mode == DNB_PM_CODED) begin
        int at = pair ? 304 : (r.dst.layer ? 126 : 119);
        if (((value[at+:7] ^ r.dst.code) & ~mask[at+:7]) != 0) meets = 0;
      end
      if (meets) n++;
    end
    return n;
  endfunction

  // ===========================================================================
  // Placement model
  // ===========================================================================
  `include "dnb_ue_place_model.svh"

  // Prefixes of a port field, one don't-care pattern for a field that is
  // not expanded
  function automatic void field_prefixes(field_t f, ref bit [15:0] values[$], ref bit [15:0] masks[$]);
    longint start = f.lo;
    values.delete();
    masks.delete();
    if (f.mode != DNB_PM_RANGE) begin
      values.push_back(16'h0000);
      masks.push_back(16'hFFFF);
      return;
    end
    while (start <= f.hi) begin
      int size = 1;
      while ((start % (size * 2)) == 0 && start + size * 2 - 1 <= f.hi && size < 65536) size *= 2;
      values.push_back(16'(start));
      masks.push_back(16'(size - 1));
      start += size;
    end
  endfunction

  // One entry of a rule by the key formats: the phase bit and unused code
  // layers don't-care, a port field as a prefix or as its code
  function automatic void entry_of(rule_t r, bit [15:0] sv, bit [15:0] sm, bit [15:0] dv, bit [15:0] dm,
                                   output bit [VALUE_W-1:0] value, output bit [VALUE_W-1:0] mask);
    bit pair = (r.profile == DNB_PROF_IPV6);
    int sport = pair ? 257 : 65;
    int dport = pair ? 273 : 81;
    value = '0;
    mask = '0;
    for (int i = 0; i < (pair ? VALUE_W : KEY_W); i++) begin
      mask[i]  = filled_bit(r.profile, i) ? 1'b1 : r.mask[i];
      value[i] = filled_bit(r.profile, i) ? 1'b0 : r.value[i] & ~r.mask[i];
    end
    if (r.src.mode == DNB_PM_CODED) begin
      int at = pair ? 297 : (r.src.layer ? 112 : 105);
      value[at+:7] = r.src.code;
      mask[at+:7]  = '0;
    end else begin
      value[sport+:16] = sv & ~sm;
      mask[sport+:16]  = sm;
    end
    if (r.dst.mode == DNB_PM_CODED) begin
      int at = pair ? 304 : (r.dst.layer ? 126 : 119);
      value[at+:7] = r.dst.code;
      mask[at+:7]  = '0;
    end else begin
      value[dport+:16] = dv & ~dm;
      mask[dport+:16]  = dm;
    end
  endfunction

  // The rule's entries placed one at a time, source prefixes outer, then
  // the COMMIT or SWAP, or the RETIRE after a NO_SLOT. Returns the status.
  function automatic bit [3:0] pm_command(rule_t r, bit version, int count, output int moves);
    bit [15:0] sv[$], sm[$], dv[$], dm[$];
    bit [VALUE_W-1:0] value, mask;
    bit placed = 1'b1;
    field_prefixes(r.src, sv, sm);
    field_prefixes(r.dst, dv, dm);
    dnb_pm_command();
    pm_begin(r, version, count);
    foreach (sv[i]) begin
      foreach (dv[j]) begin
        if (!placed) break;
        entry_of(r, sv[i], sm[i], dv[j], dm[j], value, mask);
        placed = (dnb_pm_place(value, mask) == PM_PLACED);
      end
    end
    return pm_end(r, version, placed, r.opcode == DNB_CMD_MODIFY, moves);
  endfunction

  // Semantic match of a rule against a key, fields and ranges
  function automatic bit key_matches(bit [9:0] id, bit [VALUE_W-1:0] key);
    rule_t r = m_rule[id];
    bit [15:0] sport, dport;
    int width = (r.profile == DNB_PROF_IPV6) ? VALUE_W : KEY_W;
    for (int i = 1; i < width; i++) begin
      if (!filled_bit(r.profile, i) && !r.mask[i] && key[i] != r.value[i]) return 0;
    end
    sport = (r.profile == DNB_PROF_IPV6) ? key[257+:16] : key[65+:16];
    dport = (r.profile == DNB_PROF_IPV6) ? key[273+:16] : key[81+:16];
    if (r.src.mode != DNB_PM_ANY && !(sport >= r.src.lo && sport <= r.src.hi)) return 0;
    if (r.dst.mode != DNB_PM_ANY && !(dport >= r.dst.lo && dport <= r.dst.hi)) return 0;
    return 1;
  endfunction

  // Code of a port in a layer of the bench's active table
  function automatic bit [6:0] code_of(int field, int layer, bit [15:0] port);
    for (int s = 0; s < 64; s++) begin
      if (ct_valid[field][layer][s] && port >= ct_lo[field][layer][s] && port <= ct_hi[field][layer][s]) begin
        return 7'(s + 1);
      end
    end
    return 0;
  endfunction

  // Random keys against the first matching VALID row in position order
  task automatic check_lookups(bit [1:0] profile, int keys);
    int live[$];
    for (int id = 0; id < 1024; id++) if (m_in_use[id] && m_profile[id] == profile) live.push_back(id);
    for (int k = 0; k < keys; k++) begin
      bit [VALUE_W-1:0] key;
      bit [15:0] sport, dport;
      int best = -1;
      int first_row = -1;
      bit pair = (profile == DNB_PROF_IPV6);
      for (int w = 0; w < VALUE_W / 32; w++) key[w*32+:32] = $urandom;
      if (live.size() > 0 && ($urandom % 4 != 0)) begin
        rule_t r = m_rule[live[$urandom%live.size()]];
        key = (key & r.mask) | (r.value & ~r.mask);
        sport = (r.src.mode != DNB_PM_ANY) ? 16'(r.src.lo + $urandom % (r.src.hi - r.src.lo + 1)) : 16'($urandom);
        dport = (r.dst.mode != DNB_PM_ANY) ? 16'(r.dst.lo + $urandom % (r.dst.hi - r.dst.lo + 1)) : 16'($urandom);
      end else begin
        sport = $urandom;
        dport = $urandom;
      end
      if (pair) begin
        key[257+:16] = sport;
        key[273+:16] = dport;
        key[297+:7]  = code_of(0, 0, sport);
        key[304+:7]  = code_of(1, 0, dport);
      end else begin
        key[65+:16]  = sport;
        key[81+:16]  = dport;
        key[105+:7]  = code_of(0, 0, sport);
        key[112+:7]  = code_of(0, 1, sport);
        key[119+:7]  = code_of(1, 0, dport);
        key[126+:7]  = code_of(1, 1, dport);
        key[VALUE_W-1:KEY_W] = '0;
      end

      // Model winner
      foreach (live[i]) begin
        if (key_matches(10'(live[i]), key) && (best < 0 || precedes(10'(live[i]), 10'(best)))) best = live[i];
      end

      // Array winner, the engine idle
      @(negedge clk);
      for (int b = 0; b < BANKS; b++) begin
        kb_ta_key_s2[b*KEY_W+:KEY_W] = (pair && b % 2 == 1) ? key[KEY_W+:KEY_W] : key[0+:KEY_W];
        kb_ta_bank_en_s2[b] = in_scope(profile, b * ROWS) || (pair && b % 2 == 1 && in_scope(profile, (b - 1) * ROWS));
      end
      kb_ta_pair_s2 = pair;
      @(negedge clk);
      for (int row = 0; row < ENTRIES; row++) begin
        if (ta_hit_s3[row] && in_scope(profile, row) && first_row < 0) first_row = row;
      end
      kb_ta_bank_en_s2 = '0;
      kb_ta_pair_s2 = 1'b0;
      if (best < 0 && first_row >= 0) begin
        fail($sformatf("key matches row %0d (rule %0d) but no rule by semantics", first_row, rule_of(first_row)));
      end else if (best >= 0 && first_row < 0) begin
        fail($sformatf("key matches rule %0d by semantics but no row", best));
      end else if (best >= 0 && rule_of(first_row) != best) begin
        fail($sformatf("key: first row %0d holds rule %0d, semantics give rule %0d", first_row,
                       rule_of(first_row), best));
      end
    end
  endtask

  // ===========================================================================
  // Command with model update and checks
  // ===========================================================================
  int ok_inserts = 0;
  int max_moves_seen = 0;
  int no_slots = 0;
  bit allow_no_slot = 1'b1;
  bit check_order_each = 1'b1;
  int lookups_each = 8;

  task automatic run(bit [DNB_CMD_W-1:0] rec, output result_t res, input int forced = -1);
    bit [3:0] status;
    bit [7:0] reason;
    int count;
    rule_t r = rule_from(rec);
    bit [9:0] id = r.rule_id;
    bit [2:0] before_state[ENTRIES];
    bit [31:0] word;

    int repairs_before = repairs;
    int bound = 0;
    int model_moves = 0;
    expect_of(rec, status, reason, count);
    for (int row = 0; row < ENTRIES; row++) before_state[row] = state_of(row);
    if (r.opcode != DNB_CMD_DELETE) begin
      snapshot();
      bound = overlapped_rows(r);
    end
    send(rec, res);
    if (res.moves > bound) fail($sformatf("rule %0d: %0d moves, it overlaps %0d entries", id, res.moves, bound));

    // The model places the rule once the command passes its checks
    if (forced >= 0 || res.hard_fault || res.status == DNB_CS_UNCORRECTABLE) pm_sync = 1'b0;
    if (pm_sync && status == DNB_CS_OK) begin
      if (r.opcode == DNB_CMD_DELETE) begin
        dnb_pm_retire(int'(id), int'(m_version[id]));
      end else begin
        status = pm_command(r, ~m_version[id], count, model_moves);
        if (res.moves != model_moves) begin
          fail($sformatf("rule %0d: %0d moves, the model gives %0d", id, res.moves, model_moves));
        end
      end
    end
    max_moves_seen = (res.moves > max_moves_seen) ? res.moves : max_moves_seen;

    if (res.rule_id != id) fail($sformatf("completion rule ID %0d, command %0d", res.rule_id, id));
    if (forced >= 0 && status == DNB_CS_OK) status = 4'(forced);
    if (!pm_sync && status == DNB_CS_OK && res.status == DNB_CS_NO_SLOT && allow_no_slot) status = DNB_CS_NO_SLOT;
    if (res.status != status || res.reason != reason) begin
      fail($sformatf("rule %0d opcode %0d: status %0d reason %0d, model %0d reason %0d", id, r.opcode,
                     res.status, res.reason, status, reason));
      pm_sync = 1'b0;
      return;
    end

    // Counter clear only with an accepted INSERT. An INSERT that meets a
    // hard fault at its COMMIT has cleared them already.
    if (status != DNB_CS_UNCORRECTABLE && res.clears != ((status == DNB_CS_OK && r.opcode == DNB_CMD_INSERT) ? 1 : 0)) begin
      fail($sformatf("rule %0d: %0d counter clears for status %0d opcode %0d", id, res.clears, status, r.opcode));
    end
    if (res.clears == 1 && clear_last_id != id) fail("counter clear of another rule ID");

    if (status == DNB_CS_OK) begin
      if (r.opcode == DNB_CMD_DELETE) begin
        m_in_use[id] = 0;
        if (res.entries != 0) fail("DELETE reports entries");
        if (int'(cycle) - retire_cycle < DNB_DRAIN_CYCLES) fail("DELETE completed before the drain");
      end else begin
        m_in_use[id]  = 1;
        m_version[id] = ~m_version[id];
        m_profile[id] = r.profile;
        m_count[id]   = count;
        m_rule[id]    = r;
        if (res.entries != count) fail($sformatf("rule %0d: %0d entries reported, expansion %0d", id, res.entries, count));
        // A broadcast is repeated only after an upset in its own slot
        if (res.commits != 1 && repairs == repairs_before) fail($sformatf("rule %0d: %0d commits", id, res.commits));
        read_action({m_version[id], id}, word);
        if (word != r.action) fail($sformatf("rule %0d: action word %h, command %h", id, word, r.action));
        if (r.opcode == DNB_CMD_INSERT) ok_inserts++;

        // Every frame of the placement carries one of the engine's slots;
        // the checks, the expansion count and the action write add a fixed
        // number of cycles
        if (repairs == repairs_before && res.cycles > DNB_FRAME * res.slots + CMD_OVERHEAD) begin
          fail($sformatf("rule %0d: %0d cycles for %0d slots", id, res.cycles, res.slots));
        end
      end
    end else begin
      if (res.entries != 0) fail($sformatf("refused command reports %0d entries", res.entries));
      if (status != DNB_CS_NO_SLOT && forced < 0 && res.moves != 0) fail("refused command reports moves");
      if (status == DNB_CS_NO_SLOT) no_slots++;

      // Nothing visible changed, except the moves of a placement that failed
      if (status != DNB_CS_NO_SLOT && !(forced >= 0 && res.moves != 0)) begin
        for (int row = 0; row < ENTRIES; row++) begin
          if (state_of(row) != before_state[row]) begin
            fail($sformatf("refused command changed row %0d", row));
            break;
          end
        end
      end
    end
    check_rows();
    if (pm_sync) pm_compare($sformatf("rule %0d opcode %0d", id, r.opcode));
    if (check_order_each) begin
      check_order(DNB_PROF_IPV4);
      check_order(DNB_PROF_IPV6);
      check_order(DNB_PROF_EGRESS);
    end
    if (lookups_each > 0) begin
      check_lookups(DNB_PROF_IPV4, lookups_each);
      check_lookups(DNB_PROF_IPV6, lookups_each);
      check_lookups(DNB_PROF_EGRESS, lookups_each);
    end
  endtask

  // ===========================================================================
  // Rule builders
  // ===========================================================================
  function automatic field_t any_field();
    field_t f;
    f.mode = DNB_PM_ANY; f.lo = 0; f.hi = 0; f.layer = 0; f.code = 0;
    return f;
  endfunction

  function automatic field_t range_field(int lo, int hi);
    field_t f = any_field();
    f.mode = DNB_PM_RANGE; f.lo = lo; f.hi = hi;
    return f;
  endfunction

  function automatic rule_t base_rule(bit [3:0] opcode, bit [1:0] profile, int id, int prio);
    rule_t r;
    r.opcode = opcode; r.profile = profile; r.rule_id = id; r.prio = prio;
    r.tag = $urandom; r.action = $urandom;
    r.src = any_field(); r.dst = any_field();
    r.value = '0; r.mask = '0;
    // Every carried field don't-care unless a test cares
    for (int i = 0; i < ((profile == DNB_PROF_IPV6) ? VALUE_W : KEY_W); i++) begin
      if (!filled_bit(profile, i)) r.mask[i] = 1'b1;
    end
    return r;
  endfunction

  // Care about some bits of a field, from a small pool so that rules overlap
  function automatic void care(inout rule_t r, input int lsb, int width, bit [31:0] value);
    for (int i = 0; i < width; i++) begin
      r.mask[lsb+i]  = 1'b0;
      r.value[lsb+i] = value[i];
    end
  endfunction

  function automatic rule_t random_rule(bit [3:0] opcode, bit [1:0] profile, int id);
    rule_t r = base_rule(opcode, profile, id, $urandom % 64);
    int addr = (profile == DNB_PROF_IPV6) ? 1 : 1;
    int proto = (profile == DNB_PROF_IPV6) ? 289 : 97;
    if ($urandom % 2) care(r, addr + 24, 8, $urandom % 4);
    if ($urandom % 3 == 0) care(r, proto, 8, ($urandom % 2) ? 6 : 17);
    case ($urandom % 4)
      0: r.src = any_field();
      default: begin
        int lo = $urandom % 1024;
        r.src = range_field(lo, lo + $urandom % 300);
      end
    endcase
    if ($urandom % 3 == 0) begin
      int lo = $urandom % 2048;
      r.dst = range_field(lo, lo + $urandom % 64);
    end
    return r;
  endfunction

  // Rules of a gateway ACL: a destination /24 from a pool of 32, a source port
  // range and a priority from a wide range, so that a rule overlaps a few
  // others
  function automatic rule_t sparse_rule(int id);
    rule_t r = base_rule(DNB_CMD_INSERT, DNB_PROF_IPV4, id, $urandom % 4096);
    int lo = $urandom % 4096;
    care(r, 33 + 8, 24, 32'h0A0000 + $urandom % 32);
    r.src = range_field(lo, lo + $urandom % 512);
    return r;
  endfunction

  // ===========================================================================
  // Scenarios
  // ===========================================================================
  task automatic restart(bit [2*BANKS-1:0] binding);
    rst_n = 1'b0;
    ok_inserts = 0;
    no_slots = 0;
    hu_bank_bind = binding;
    hu_ue_cmd_valid = 1'b0;
    hu_ue_cpl_ready = 1'b0;
    repair_enable = 1'b1;
    for (int id = 0; id < 1024; id++) begin
      m_in_use[id] = 0; m_version[id] = 0; m_count[id] = 0; m_rt_bad[id] = 0;
    end
    repeat (3) @(posedge clk);
    rst_n = 1'b1;
    do @(posedge clk); while (!ms_init_done);
    pm_restart();
  endtask

  localparam bit [15:0] ALL_IPV4 = 16'h5555;
  localparam bit [15:0] MIXED = 16'hFA55;  // banks 0-3 IPv4, 4-5 IPv6, 6-7 egress
  localparam bit [15:0] TWO_IPV4 = 16'h0005;
  localparam bit [15:0] TWO_IPV6 = 16'hAA00;  // banks 4-7, two pairs

  result_t res;

  // Two-range rule of 900 entries
  task automatic scenario_large();
    rule_t r;
    $display("scenario: 900-entry rule into an empty profile of eight banks");
    restart(ALL_IPV4);
    check_order_each = 0;
    r = base_rule(DNB_CMD_INSERT, DNB_PROF_IPV4, 7, 100);
    r.src = range_field(1, 65534);
    r.dst = range_field(1, 65534);
    run(record_of(r), res);
    if (res.status != DNB_CS_OK || res.entries != 900) fail("900-entry rule not accepted");
    $display("  900 entries in %0d slots and %0d cycles, %0d moves", res.slots, res.cycles, res.moves);
    check_lookups(DNB_PROF_IPV4, 40);
    r.opcode = DNB_CMD_DELETE;
    run(record_of(r), res);
    check_order_each = 1;
  endtask

  // The prefixes of [1, 6] and [1, 65534]
  task automatic scenario_prefixes();
    rule_t r;
    bit [31:0] seen[$];
    $display("scenario: [1, 6] and [1, 65534]");
    restart(ALL_IPV4);
    r = base_rule(DNB_CMD_INSERT, DNB_PROF_IPV4, 21, 5);
    r.src = range_field(1, 6);
    run(record_of(r), res);
    if (res.entries != 4) fail($sformatf("[1, 6] gave %0d entries", res.entries));
    snapshot();
    for (int row = 0; row < ENTRIES; row++) begin
      if (state_of(row) == DNB_ST_VALID && rule_of(row) == 21) begin
        seen.push_back({row_mask[row][65+:16], row_value[row][65+:16]});
      end
    end
    // 001, 01*, 10*, 110 on the low bits, the other port bits cared zero
    foreach (seen[i]) begin
      if (!(seen[i] inside {{16'h0000, 16'h0001}, {16'h0001, 16'h0002}, {16'h0001, 16'h0004},
                            {16'h0000, 16'h0006}})) begin
        fail($sformatf("[1, 6] entry mask %h value %h", seen[i][31:16], seen[i][15:0]));
      end
    end
    r = base_rule(DNB_CMD_INSERT, DNB_PROF_IPV4, 22, 6);
    r.dst = range_field(1, 65534);
    run(record_of(r), res);
    if (res.entries != 30) fail($sformatf("[1, 65534] gave %0d entries", res.entries));
  endtask

  // Every refusal of the check table
  task automatic scenario_refusals();
    rule_t r, good;
    bit [DNB_CMD_W-1:0] rec;
    $display("scenario: refusals");
    restart(MIXED);
    ct_valid[0][0][4] = 1; ct_lo[0][0][4] = 100; ct_hi[0][0][4] = 200; ct_perr[0][0][4] = 0;
    ct_valid[1][1][9] = 1; ct_lo[1][1][9] = 300; ct_hi[1][1][9] = 400; ct_perr[1][1][9] = 1;
    good = base_rule(DNB_CMD_INSERT, DNB_PROF_IPV4, 40, 9);
    good.src = range_field(10, 20);
    run(record_of(good), res);

    // Check 15 before anything else: 900 entries against 512 rows
    r = base_rule(DNB_CMD_INSERT, DNB_PROF_IPV4, 41, 3);
    r.src = range_field(1, 65534);
    r.dst = range_field(1, 65534);
    run(record_of(r), res);
    if (res.status != DNB_CS_TABLE_FULL) fail("900-entry rule into 512 rows not TABLE_FULL");

    r = good; r.rule_id = 42;
    rec = record_of(r); rec[3:0] = 4'd0; run(rec, res);
    rec = record_of(r); rec[3:0] = 4'd4; run(rec, res);
    rec = record_of(r); rec[5] = 1'b1; run(rec, res);
    rec = record_of(r); rec[29] = 1'b1; rec[3:0] = DNB_CMD_DELETE; run(rec, res);
    rec = record_of(r); rec[9:8] = 2'd3; run(rec, res);
    rec = record_of(r); rec[100] = 1'b1; run(rec, res);
    rec = record_of(r); rec[1000] = 1'b1; run(rec, res);
    rec = record_of(r); rec[128+50] = 1'b1; run(rec, res);
    rec = record_of(r); rec[256+0] = 1'b1; run(rec, res);
    rec = record_of(r); rec[576+70] = 1'b1; run(rec, res);
    rec = record_of(r); rec[256+200] = 1'b1; run(rec, res);
    r = good; r.rule_id = 42; r.dst.mode = 3; run(record_of(r), res);
    r = good; r.rule_id = 42; r.src = range_field(30, 20); run(record_of(r), res);
    r = base_rule(DNB_CMD_INSERT, DNB_PROF_IPV6, 43, 1);
    r.src.mode = DNB_PM_CODED; r.src.layer = 1; r.src.code = 5; r.src.lo = 100; r.src.hi = 200;
    run(record_of(r), res);
    r = good; r.rule_id = 42; r.src.mode = DNB_PM_CODED; r.src.code = 0; run(record_of(r), res);
    r = good; r.rule_id = 42; r.src.mode = DNB_PM_CODED; r.src.code = 65; run(record_of(r), res);
    r = good; r.rule_id = 42; r.value[33] = 1'b1; r.mask[33] = 1'b1; run(record_of(r), res);
    r = good; r.rule_id = 42; r.src.mode = DNB_PM_CODED; r.src.code = 5; r.src.lo = 100; r.src.hi = 201;
    run(record_of(r), res);
    r = good; r.rule_id = 42; r.dst.mode = DNB_PM_CODED; r.dst.layer = 1; r.dst.code = 10;
    r.dst.lo = 300; r.dst.hi = 400; run(record_of(r), res);
    r = good; r.rule_id = 42; r.src.mode = DNB_PM_CODED; r.src.code = 7; r.src.lo = 1; r.src.hi = 2;
    run(record_of(r), res);

    // Accepted coded field
    r = good; r.rule_id = 44; r.src.mode = DNB_PM_CODED; r.src.code = 5; r.src.lo = 100; r.src.hi = 200;
    run(record_of(r), res);
    if (res.status != DNB_CS_OK) fail("coded rule refused");

    // Rule table checks
    r = good; run(record_of(r), res);
    r = good; r.rule_id = 45; r.opcode = DNB_CMD_DELETE; run(record_of(r), res);
    r = good; r.rule_id = 45; r.opcode = DNB_CMD_MODIFY; run(record_of(r), res);
    r = good; r.opcode = DNB_CMD_MODIFY; r.profile = DNB_PROF_EGRESS; run(record_of(r), res);
    if (res.reason != DNB_CR_PROFILE_CHANGE) fail("PROFILE_CHANGE not reported");

    // Uncorrectable rule table word
    begin
      bit [127:0] word = u_rt.u_ram.mem[46];
      m_rt_bad[46] = 1;
      u_rt.u_ram.mem[46] = word ^ 128'h3;
      r = good; r.rule_id = 46; run(record_of(r), res);
      u_rt.u_ram.mem[46] = word;
      m_rt_bad[46] = 0;
    end
    if (res.status != DNB_CS_UNCORRECTABLE) fail("uncorrectable rule table word not reported");
  endtask

  // Random insert, modify and delete over the three profiles
  task automatic scenario_random(int commands);
    $display("scenario: %0d random commands over three profiles", commands);
    restart(MIXED);
    for (int f = 0; f < 2; f++) begin
      for (int l = 0; l < 2; l++) begin
        for (int s = 0; s < 64; s++) begin
          ct_valid[f][l][s] = s < 8; ct_lo[f][l][s] = 1000 * s + 500 * l; ct_hi[f][l][s] = 1000 * s + 500 * l + 300;
          ct_perr[f][l][s] = 0;
        end
      end
    end
    for (int n = 0; n < commands; n++) begin
      int id = $urandom % 48;
      bit [1:0] profile = ($urandom % 4 == 0) ? DNB_PROF_IPV6 : ($urandom % 3 == 0) ? DNB_PROF_EGRESS : DNB_PROF_IPV4;
      rule_t r;
      if (m_in_use[id]) begin
        r = random_rule(($urandom % 2) ? DNB_CMD_MODIFY : DNB_CMD_DELETE, m_profile[id], id);
      end else begin
        r = random_rule(DNB_CMD_INSERT, profile, id);
      end
      if ($urandom % 6 == 0 && r.profile != DNB_PROF_IPV6) begin
        int slot = $urandom % 8;
        r.dst.mode = DNB_PM_CODED; r.dst.layer = $urandom % 2; r.dst.code = slot + 1;
        r.dst.lo = ct_lo[1][r.dst.layer][slot]; r.dst.hi = ct_hi[1][r.dst.layer][slot];
      end
      run(record_of(r), res);
    end
    $display("  %0d inserts accepted, %0d NO_SLOT, at most %0d moves in a command", ok_inserts, no_slots, max_moves_seen);
  endtask

  // A two-entry rule above 128 disjoint rules that fill bank 0 moves two of
  // them into bank 1
  task automatic scenario_cross_bank(bit bad_shadow, bit [1:0] profile = DNB_PROF_IPV4);
    rule_t r;
    rule_t fill[$];
    bit pair = (profile == DNB_PROF_IPV6);
    int first = pair ? 4 * ROWS : 0;
    $display("scenario: move chain across a bank boundary%s%s", pair ? ", IPv6 pairs" : "",
             bad_shadow ? ", bad shadow word" : "");
    restart(pair ? TWO_IPV6 : TWO_IPV4);
    for (int k = 0; k < ROWS; k++) begin
      r = base_rule(DNB_CMD_INSERT, profile, 100 + k, 10 + k);
      care(r, pair ? 129 : 33, 32, 32'h0A00_0000 + k);
      if (pair) care(r, 161 + 32, 32, 32'h2001_0DB8);
      fill.push_back(r);
    end
    insert_in_order(profile, fill);
    for (int row = first; row < first + ROWS; row++) begin
      if (state_of(row) != DNB_ST_VALID) fail($sformatf("row %0d not filled", row));
    end
    if (bad_shadow) begin
      u_ss.g_lane[0].u_ram.mem[0] = u_ss.g_lane[0].u_ram.mem[0] ^ 64'h5;
    end
    r = base_rule(DNB_CMD_INSERT, profile, 300, 0);
    r.src = range_field(1, 2);
    run(record_of(r), res, bad_shadow ? int'(DNB_CS_UNCORRECTABLE) : -1);
    if (bad_shadow) begin
      if (res.status != DNB_CS_UNCORRECTABLE) fail("bad shadow word on a move source not UNCORRECTABLE");
    end else begin
      if (res.status != DNB_CS_OK || res.moves != 2) begin
        fail($sformatf("cross-bank insert: status %0d, %0d moves", res.status, res.moves));
      end
      for (int row = first + (pair ? 2 : 1) * ROWS; row < first + (pair ? 3 : 2) * ROWS; row++) begin
        if (state_of(row) == DNB_ST_VALID && rule_of(row) >= 100 && rule_of(row) < 100 + ROWS) begin
          $display("  rule %0d moved to row %0d", rule_of(row), row);
        end
      end
    end
  endtask

  // A reset in the middle of a command, then a command right after the sweep
  task automatic scenario_reset();
    rule_t r;
    int wait_for;
    $display("scenario: reset in the middle of a command");
    restart(ALL_IPV4);
    r = base_rule(DNB_CMD_INSERT, DNB_PROF_IPV4, 9, 9);
    r.src = range_field(1, 65534);
    r.dst = range_field(1, 1000);
    hu_ue_cmd_valid <= 1'b1;
    hu_ue_cmd       <= record_of(r);
    do @(posedge clk); while (!ue_hu_cmd_ready);
    hu_ue_cmd_valid <= 1'b0;
    wait_for = 200 + $urandom % 2000;
    repeat (wait_for) @(posedge clk);
    $display("  reset %0d cycles after the hand-over, engine state %0d", wait_for, dut.u_control.state);
    rst_n = 1'b0;
    repeat (2) @(posedge clk);
    if (ue_hu_cmd_ready || ue_hu_cpl_valid || ue_ms_req || ue_ss_req || ue_rt_req || ue_as_req) begin
      fail("engine ports active in reset");
    end
    rst_n = 1'b1;
    for (int id = 0; id < 1024; id++) m_in_use[id] = 0;
    pm_restart();
    while (!ms_init_done) begin
      @(posedge clk);
      if (ue_hu_cmd_ready && !ms_init_done) fail("command taken before the sweep ended");
    end
    r.rule_id = 10;
    r.dst = range_field(5, 5);
    run(record_of(r), res);
    if (res.status != DNB_CS_OK) fail("command after a reset refused");
  endtask

  // A predecessor moves up when the follower below it has no room to move,
  // because the entry that bounds the follower does not overlap the new rule
  // and so cannot start a chain
  task automatic scenario_up_move();
    rule_t r;
    rule_t fill[$];
    int row_a;
    $display("scenario: move up");
    restart(TWO_IPV4);
    for (int k = 0; k < 10; k++) begin
      r = base_rule(DNB_CMD_INSERT, DNB_PROF_IPV4, 400 + k, 1000 + k);
      care(r, 33, 32, 32'h0A00_0000 + k);
      fill.push_back(r);
    end
    r = base_rule(DNB_CMD_INSERT, DNB_PROF_IPV4, 410, 10);
    care(r, 33, 32, 32'h0B00_0000);
    r.src = range_field(5, 5);
    fill.push_back(r);
    r = base_rule(DNB_CMD_INSERT, DNB_PROF_IPV4, 411, 30);
    care(r, 33, 32, 32'h0B00_0000);
    fill.push_back(r);
    r = base_rule(DNB_CMD_INSERT, DNB_PROF_IPV4, 412, 40);
    care(r, 33, 32, 32'h0B00_0000);
    r.src = range_field(6, 6);
    fill.push_back(r);
    insert_in_order(DNB_PROF_IPV4, fill);
    for (int k = 0; k < 10; k++) begin
      r = m_rule[400+k];
      r.opcode = DNB_CMD_DELETE;
      run(record_of(r), res);
    end
    if (rule_of(10) != 410 || rule_of(11) != 411 || rule_of(12) != 412) fail("up-move layout not built");
    r = base_rule(DNB_CMD_INSERT, DNB_PROF_IPV4, 413, 20);
    care(r, 33, 32, 32'h0B00_0000);
    r.src = range_field(5, 5);
    run(record_of(r), res);
    row_a = -1;
    for (int row = 0; row < ENTRIES; row++) if (state_of(row) == DNB_ST_VALID && rule_of(row) == 410) row_a = row;
    if (res.status != DNB_CS_OK || res.moves != 1 || row_a >= 10) begin
      fail($sformatf("up move: status %0d, %0d moves, rule 410 at row %0d", res.status, res.moves, row_a));
    end
  endtask

  // One insert of a single-entry rule, checked against the placement model
  // by run
  task automatic chain_case(rule_t r, string what, input int forced = -1);
    bit synced = pm_sync;
    run(record_of(r), res, forced);
    $display("  %s: status %0d, %0d moves", what, res.status, res.moves);
    if (forced < 0 && !synced) fail($sformatf("%s: the placement model is out of step", what));
  endtask

  // Layout builder
  // The placement spreads entries over the free rows, so a scenario that
  // needs its rules in the first free positions, in order, builds that
  // layout by hand. Every free position is taken by a filler rule that
  // overlaps none of the scenario's rules, then each rule replaces the
  // filler at its position, which is the only free one when it is inserted,
  // and the fillers are deleted.
  localparam int FILLER_ID = 700;

  task automatic insert_in_order(bit [1:0] profile, rule_t rules[$]);
    rule_t r;
    int targets[$];
    int fillers;
    int saved_lookups = lookups_each;
    bit saved_order = check_order_each;
    lookups_each = 0;
    check_order_each = 0;

    for (int row = 0; row < ENTRIES && targets.size() < rules.size(); row++) begin
      if (in_scope(profile, row) && state_of(row) == DNB_ST_FREE) targets.push_back(row);
    end
    if (targets.size() < rules.size()) fail("layout: fewer free positions than rules");

    fillers = free_of(profile);
    for (int n = 0; n < fillers; n++) begin
      r = base_rule(DNB_CMD_INSERT, profile, FILLER_ID + n, 5000);
      care(r, (profile == DNB_PROF_IPV6) ? 129 : 33, 32, 32'hF000_0000 + n);
      run(record_of(r), res);
    end
    if (free_of(profile) != 0) fail("layout: profile not filled");

    foreach (targets[k]) begin
      if (k >= rules.size()) break;
      r = m_rule[rule_of(targets[k])];
      r.opcode = DNB_CMD_DELETE;
      run(record_of(r), res);
      run(record_of(rules[k]), res);
      if (state_of(targets[k]) == DNB_ST_FREE || rule_of(targets[k]) != rules[k].rule_id) begin
        fail($sformatf("layout: rule %0d not at row %0d", rules[k].rule_id, targets[k]));
      end
    end

    for (int n = 0; n < fillers; n++) begin
      if (!m_in_use[FILLER_ID + n]) continue;
      r = m_rule[FILLER_ID + n];
      r.opcode = DNB_CMD_DELETE;
      run(record_of(r), res);
    end
    lookups_each = saved_lookups;
    check_order_each = saved_order;
  endtask

  // Rules that all overlap at one address, in adjacent rows
  task automatic fill_block(bit [1:0] profile, int first_id, int count, int prio_step, bit [31:0] address);
    rule_t r;
    rule_t rules[$];
    for (int k = 0; k < count; k++) begin
      r = base_rule(DNB_CMD_INSERT, profile, first_id + k, prio_step * (k + 1));
      care(r, (profile == DNB_PROF_IPV6) ? 129 : 33, 32, address);
      rules.push_back(r);
    end
    insert_in_order(profile, rules);
  endtask

  function automatic rule_t block_rule(bit [1:0] profile, int id, int prio, bit [31:0] address);
    rule_t r = base_rule(DNB_CMD_INSERT, profile, id, prio);
    care(r, (profile == DNB_PROF_IPV6) ? 129 : 33, 32, address);
    return r;
  endfunction

  // Chains of moves down and up, the depth limit, IPv6 pairs, and a row
  // upset on a candidate while the chain unwinds
  task automatic scenario_chains();
    rule_t r;
    rule_t fill[$];
    int victim;
    $display("scenario: move chains");
    restart(TWO_IPV4);

    // Down chain of four from the top of a block
    fill_block(DNB_PROF_IPV4, 500, 5, 100, 32'h0B00_0000);
    chain_case(block_rule(DNB_PROF_IPV4, 520, 150, 32'h0B00_0000), "down chain of four");
    if (res.moves != 4) fail($sformatf("down chain of four: %0d moves", res.moves));

    // One candidate past the limit, then CHAIN_DEPTH after a delete
    fill_block(DNB_PROF_IPV4, 530, CHAIN_DEPTH + 2, 100, 32'h0C00_0000);
    chain_case(block_rule(DNB_PROF_IPV4, 990, 150, 32'h0C00_0000), "a candidate past the limit");
    if (res.status != DNB_CS_NO_SLOT) fail("a chain past the depth limit was made");
    r = m_rule[530+CHAIN_DEPTH+1];
    r.opcode = DNB_CMD_DELETE;
    run(record_of(r), res);
    chain_case(block_rule(DNB_PROF_IPV4, 991, 150, 32'h0C00_0000), "CHAIN_DEPTH candidates");
    if (res.moves != CHAIN_DEPTH) fail($sformatf("CHAIN_DEPTH candidates: %0d moves", res.moves));

    // Up chain once the down chain meets an entry that the rule does not
    // overlap
    restart(TWO_IPV4);
    for (int k = 0; k < 10; k++) fill.push_back(block_rule(DNB_PROF_IPV4, 560 + k, 50, 32'h0A00_0000 + k));
    for (int k = 0; k < 5; k++) fill.push_back(block_rule(DNB_PROF_IPV4, 570 + k, 100 * (k + 1), 32'h0B00_0000));
    r = block_rule(DNB_PROF_IPV4, 575, 600, 32'h0B00_0000);
    r.src = range_field(6, 6);
    fill.push_back(r);
    insert_in_order(DNB_PROF_IPV4, fill);
    for (int k = 0; k < 10; k++) begin
      r = m_rule[560+k];
      r.opcode = DNB_CMD_DELETE;
      run(record_of(r), res);
    end
    r = block_rule(DNB_PROF_IPV4, 576, 250, 32'h0B00_0000);
    r.src = range_field(5, 5);
    chain_case(r, "up chain of two");
    if (res.moves != 2) fail($sformatf("up chain of two: %0d moves", res.moves));

    // Pairs
    restart(TWO_IPV6);
    fill_block(DNB_PROF_IPV6, 580, 4, 100, 32'h2001_0DB8);
    chain_case(block_rule(DNB_PROF_IPV6, 590, 50, 32'h2001_0DB8), "IPv6 chain of four");
    if (res.moves != 4) fail($sformatf("IPv6 chain of four: %0d moves", res.moves));

    // An upset on the next candidate while the first move waits for its
    // slot holds the chain for the repair
    restart(TWO_IPV4);
    fill_block(DNB_PROF_IPV4, 600, 6, 100, 32'h0D00_0000);
    repairs = 0;
    fork
      begin
        @(posedge clk iff ((ms_ue_gnt && ue_ms_op == DNB_OP_MOVE) || ue_hu_cpl_valid));
        victim = int'(ue_ms_src_row) - 1;
        upset(victim, 150);
      end
      chain_case(block_rule(DNB_PROF_IPV4, 620, 150, 32'h0D00_0000), "upset while the chain unwinds");
    join
    if (repairs == 0 || res.moves != 5) fail($sformatf("upset while the chain unwinds: %0d repairs, %0d moves", repairs, res.moves));

    // The same with the row left in error ends the command as a hard fault
    fill_block(DNB_PROF_IPV4, 630, 4, 1000, 32'h0E00_0000);
    repair_enable = 1'b0;
    fork
      begin
        @(posedge clk iff ((ms_ue_gnt && ue_ms_op == DNB_OP_MOVE) || ue_hu_cpl_valid));
        upset(int'(ue_ms_src_row) - 1, 150);
      end
      chain_case(block_rule(DNB_PROF_IPV4, 640, 1500, 32'h0E00_0000), "hard fault while the chain unwinds",
                 int'(DNB_CS_UNCORRECTABLE));
    join
    if (res.status != DNB_CS_UNCORRECTABLE || !res.hard_fault || res.moves != 1) begin
      fail($sformatf("hard fault while the chain unwinds: status %0d, %0d moves", res.status, res.moves));
    end
    repair_enable = 1'b1;
    run(record_of(last_rule(641)), res);
    if (res.status != DNB_CS_OK) fail("insert after the hard fault refused");
  endtask

  // ===========================================================================
  // Chains through entries that the rule does not overlap, and the budget
  // ===========================================================================
  // Four address bits of a pattern such as "0*0*", bit 0 leftmost, with the
  // rest of the address fixed away from the fillers of the layout builder
  function automatic rule_t pattern_rule(bit [1:0] profile, int id, int prio, string bits);
    rule_t r = base_rule(DNB_CMD_INSERT, profile, id, prio);
    int lsb = (profile == DNB_PROF_IPV6) ? 129 : 33;
    care(r, lsb + 4, 28, 32'h00B0_0000);
    for (int i = 0; i < 4; i++) begin
      if (bits[i] != "*") care(r, lsb + i, 1, (bits[i] == "1") ? 32'd1 : 32'd0);
    end
    return r;
  endfunction

  // q 00**, p 0*0*, f *1*0 and g 111* in the first four positions, in that
  // order of precedence. X *100 overlaps p and f but neither q nor g, so the
  // window between p and f is empty, and the only way in is the down chain
  // f, g, where g does not overlap X. Its budget is two (p and f), which
  // takes both moves. X alone with f and g, f first, has a budget of one and
  // is refused, in IPv4 and in IPv6, where the budget counts pairs.
  task automatic scenario_budget();
    rule_t layout[$];
    int row_x;
    $display("scenario: chains through other entries and the move budget");
    restart(TWO_IPV4);
    layout.push_back(pattern_rule(DNB_PROF_IPV4, 650, 10, "00**"));
    layout.push_back(pattern_rule(DNB_PROF_IPV4, 651, 20, "0*0*"));
    layout.push_back(pattern_rule(DNB_PROF_IPV4, 653, 40, "*1*0"));
    layout.push_back(pattern_rule(DNB_PROF_IPV4, 654, 50, "111*"));
    insert_in_order(DNB_PROF_IPV4, layout);
    if (overlapped_rows(pattern_rule(DNB_PROF_IPV4, 652, 30, "*100")) != 2) fail("smallest case: X overlaps other than p and f");
    chain_case(pattern_rule(DNB_PROF_IPV4, 652, 30, "*100"), "chain through an entry that X does not overlap");
    row_x = -1;
    for (int row = 0; row < ENTRIES; row++) if (state_of(row) == DNB_ST_VALID && rule_of(row) == 652) row_x = row;
    if (res.status != DNB_CS_OK || res.moves != 2 || row_x != 2) begin
      fail($sformatf("smallest case: status %0d, %0d moves, X at row %0d", res.status, res.moves, row_x));
    end

    budget_refusal(DNB_PROF_IPV4);
    budget_refusal(DNB_PROF_IPV6);
  endtask

  task automatic budget_refusal(bit [1:0] profile);
    rule_t layout[$];
    rule_t x;
    string what = (profile == DNB_PROF_IPV6) ? "budget of one pair" : "budget of one entry";
    restart((profile == DNB_PROF_IPV6) ? TWO_IPV6 : TWO_IPV4);
    layout.push_back(pattern_rule(profile, 660, 40, "*1*0"));
    layout.push_back(pattern_rule(profile, 661, 50, "111*"));
    insert_in_order(profile, layout);
    x = pattern_rule(profile, 662, 30, "*100");
    if (overlapped_rows(x) != 1) fail($sformatf("%s: X overlaps %0d entries", what, overlapped_rows(x)));
    chain_case(x, what);
    if (res.status != DNB_CS_NO_SLOT || res.moves != 0) fail($sformatf("%s: status %0d, %0d moves", what, res.status, res.moves));
    for (int row = 0; row < ENTRIES; row++) begin
      if (state_of(row) != DNB_ST_FREE && rule_of(row) == 662) fail($sformatf("%s: X left at row %0d", what, row));
    end
  endtask

  // A rule whose second entry has no room is removed with one RETIRE
  task automatic scenario_no_slot();
    rule_t r;
    rule_t fill[$];
    bit [31:0] word;
    $display("scenario: NO_SLOT and rollback");
    restart(TWO_IPV4);
    for (int k = 0; k < 2 * ROWS - 20; k++) begin
      r = base_rule(DNB_CMD_INSERT, DNB_PROF_IPV4, 200 + k, 10 + 2 * k);
      r.src = range_field(2, 2);
      fill.push_back(r);
    end
    insert_in_order(DNB_PROF_IPV4, fill);
    r = base_rule(DNB_CMD_INSERT, DNB_PROF_IPV4, 50, 10 + 2 * 100 + 1);
    r.src = range_field(1, 2);
    run(record_of(r), res, DNB_CS_NO_SLOT);
    if (res.status != DNB_CS_NO_SLOT) fail("NO_SLOT not reported");
    read_action({1'b1, 10'd50}, word);
    if (word != 0) fail("NO_SLOT wrote the action word");
  endtask

  // A rule after every other, which always has room
  function automatic rule_t last_rule(int id);
    rule_t r = base_rule(DNB_CMD_INSERT, DNB_PROF_IPV4, id, 16'hFFFF);
    r.src = range_field(100, 120);
    return r;
  endfunction

  // Row errors during commands
  task automatic scenario_errors();
    rule_t r;
    int victim;
    $display("scenario: row errors");
    restart(MIXED);
    for (int k = 0; k < 6; k++) begin
      r = sparse_rule(60 + k);
      run(record_of(r), res);
      r = base_rule(DNB_CMD_INSERT, DNB_PROF_EGRESS, 70 + k, k);
      care(r, 33, 32, 32'h0C00_0000 + k);
      run(record_of(r), res);
    end

    // An overlap search meets a row in error and is repeated after repair
    victim = -1;
    for (int row = 0; row < 4 * ROWS; row++) if (state_of(row) == DNB_ST_VALID && victim < 0) victim = row;
    upset(victim, 40);
    $display("  row %0d upset before an insert", victim);
    if (!ta_err_any) fail("upset not seen");
    repairs = 0;
    r = last_rule(80);
    run(record_of(r), res);
    if (repairs == 0 || res.status != DNB_CS_OK) begin
      fail($sformatf("overlap search with a row in error: status %0d, %0d repairs", res.status, repairs));
    end

    // A broadcast held while a row of another profile is in error
    victim = 6 * ROWS + 3;
    repairs = 0;
    fork
      begin
        @(posedge clk iff ((ms_ue_gnt && ue_ms_op == DNB_OP_WRITE) || ue_hu_cpl_valid));
        upset(victim, 7);
      end
      begin
        r = last_rule(81);
        run(record_of(r), res);
      end
    join
    if (repairs == 0) fail("COMMIT did not wait for the repair");
    $display("  broadcast held for a repair: %0d repairs", repairs);

    // An upset in the broadcast slot repeats the broadcast
    repairs = 0;
    fork
      begin
        @(posedge clk iff ((ms_ue_gnt && ue_ms_op == DNB_OP_COMMIT) || ue_hu_cpl_valid));
        @(posedge clk);
        upset(5 * ROWS + 9, 3);
      end
      begin
        r = last_rule(82);
        run(record_of(r), res);
      end
    join
    if (res.commits != 2 || repairs == 0) fail($sformatf("upset in the COMMIT slot: %0d commits", res.commits));

    $display("  upset in the COMMIT slot: %0d commits", res.commits);

    // A hard fault while an overlap search waits frees the entries written
    // so far and ends the command with UNCORRECTABLE
    repair_enable = 1'b0;
    fork
      begin
        @(posedge clk iff ((ms_ue_gnt && ue_ms_op == DNB_OP_WRITE) || ue_hu_cpl_valid));
        upset(2 * ROWS + 5, 11);
      end
      begin
        r = last_rule(83);
        run(record_of(r), res, DNB_CS_UNCORRECTABLE);
      end
    join
    if (res.status != DNB_CS_UNCORRECTABLE || !res.hard_fault) fail("hard fault in an overlap search not reported");
    repair_enable = 1'b1;
    r = last_rule(84);
    run(record_of(r), res);

    // A hard fault while the COMMIT waits does the same
    repair_enable = 1'b0;
    upset(6 * ROWS + 1, 9);
    r = last_rule(85);
    run(record_of(r), res, DNB_CS_UNCORRECTABLE);
    if (res.status != DNB_CS_UNCORRECTABLE || !res.hard_fault) fail("hard fault at the COMMIT not reported");
    repair_enable = 1'b1;

    // The same rule ID then inserts cleanly under the same version
    r = last_rule(85);
    run(record_of(r), res);
    $display("  hard faults: entries freed, rule 85 inserted afterwards with status %0d", res.status);
  endtask

  // Inserts and deletes at about 90% occupancy
  task automatic scenario_throughput(int pairs);
    int slots = 0;
    int moves = 0;
    int inserts = 0;
    int cycles = 0;
    int id_pool[$];
    rule_t r;
    $display("scenario: single-range inserts and deletes at about 90%% occupancy");
    restart(ALL_IPV4);
    lookups_each = 0;
    check_order_each = 0;
    for (int id = 0; free_of(DNB_PROF_IPV4) > ENTRIES / 10 + 20 && id < 1000; id++) begin
      r = sparse_rule(id);
      run(record_of(r), res);
      if (res.status == DNB_CS_OK) id_pool.push_back(id);
    end
    $display("  filled to %0d of %0d rows, %0d NO_SLOT on the way", ENTRIES - free_of(DNB_PROF_IPV4), ENTRIES, no_slots);
    no_slots = 0;
    for (int n = 0; n < pairs && id_pool.size() > 0; n++) begin
      int pick = $urandom % id_pool.size();
      int id = id_pool[pick];
      r = m_rule[id];
      r.opcode = DNB_CMD_DELETE;
      run(record_of(r), res);
      slots += res.slots;
      r = sparse_rule(id);
      run(record_of(r), res);
      slots += res.slots;
      inserts++;
      moves += res.moves;
      cycles += res.cycles;
      if (res.status != DNB_CS_OK) id_pool.delete(pick);
    end

    // The worst single range, 30 prefixes, at the same occupancy
    begin
      int wide_slots = 0;
      int wide_moves = 0;
      int wide = 0;
      for (int n = 0; n < 10 && id_pool.size() > 0; n++) begin
        int pick = $urandom % id_pool.size();
        int id = id_pool[pick];
        r = m_rule[id];
        r.opcode = DNB_CMD_DELETE;
        run(record_of(r), res);
        begin
          rule_t big = sparse_rule(1020);
          big.src = range_field(1, 65534);
          run(record_of(big), res);
          wide_slots += res.slots;
          wide_moves += res.moves;
          wide += (res.status == DNB_CS_OK);
          if (res.status == DNB_CS_OK) begin
            big.opcode = DNB_CMD_DELETE;
            run(record_of(big), res);
            wide_slots += res.slots;
          end
        end
        r = sparse_rule(id);
        run(record_of(r), res);
        if (res.status != DNB_CS_OK) id_pool.delete(pick);
      end
      $display("  30-prefix inserts: %0d of 10 accepted, %0.1f engine slots and %0.2f moves per attempt with its delete",
               wide, real'(wide_slots) / 10, real'(wide_moves) / 10);
      if (wide == 0) fail("no 30-prefix insert accepted at 90% occupancy");
    end
    check_order(DNB_PROF_IPV4);
    check_lookups(DNB_PROF_IPV4, 100);
    $display("  %0d inserts with deletes ending at %0d of %0d rows: %0.1f engine slots per insert with its delete, %0.2f moves per insert, %0.0f cycles per insert, %0d NO_SLOT in all",
             inserts, ENTRIES - free_of(DNB_PROF_IPV4), ENTRIES, real'(slots) / (inserts > 0 ? inserts : 1),
             real'(moves) / (inserts > 0 ? inserts : 1), real'(cycles) / (inserts > 0 ? inserts : 1), no_slots);
    lookups_each = 8;
    check_order_each = 1;
  endtask

  initial begin
    automatic int commands = 150;
    automatic string only = "";
    void'($value$plusargs("COMMANDS=%d", commands));
    if ($value$plusargs("ONLY=%s", only)) begin
      if (only == "errors") scenario_errors();
      if (only == "random") scenario_random(commands);
      if (only == "chains") scenario_chains();
      if (only == "budget") scenario_budget();
      $display("%s", errors == 0 ? "TEST PASSED: tb_ue" : "TEST FAILED: tb_ue");
      $finish;
    end
    scenario_prefixes();
    scenario_large();
    scenario_refusals();
    scenario_cross_bank(1'b0);
    scenario_cross_bank(1'b1);
    scenario_cross_bank(1'b0, DNB_PROF_IPV6);
    scenario_reset();
    scenario_no_slot();
    scenario_up_move();
    scenario_chains();
    scenario_budget();
    scenario_random(commands);
    scenario_errors();
    scenario_throughput(40);
    if (errors == 0) $display("TEST PASSED: tb_ue");
    else $error("TEST FAILED: tb_ue, %0d errors", errors);
    $finish;
  end

endmodule
