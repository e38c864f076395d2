// =============================================================================
// tb_uesvc.sv : update engine service operations testbench
// =============================================================================

module tb_uesvc;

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
  localparam int OP_TIMEOUT = 100000;
  localparam int HARD_FAULT_WAIT = 300;

  // Service operations as the sequencer codes them
  localparam bit [1:0] OP_PLACE = 2'd0;
  localparam bit [1:0] OP_RETIRE = 2'd1;
  localparam bit [1:0] OP_UNPIN = 2'd2;
  localparam bit [1:0] OP_SETTLE = 2'd3;

  // Bank bindings: banks 0-3 IPv4, 4-5 IPv6, 6 egress, 7 unbound
  localparam bit [15:0] BIND = 16'h3A55;

  // A port field as the host writes it
  typedef struct {
    bit [1:0]  mode;
    bit [15:0] lo;
    bit [15:0] hi;
    bit        layer;
    bit [6:0]  code;
  } field_t;

  // A rule as the bench keeps it
  typedef struct {
    bit [1:0]         profile;
    bit [9:0]         rule_id;
    bit [15:0]        prio;
    bit [31:0]        action;
    field_t           src;
    field_t           dst;
    bit [VALUE_W-1:0] value;
    bit [VALUE_W-1:0] mask;
  } rule_t;

  // One entry, value and mask of a row or row pair
  typedef struct {
    bit [VALUE_W-1:0] value;
    bit [VALUE_W-1:0] mask;
  } entry_t;

  typedef struct {
    bit [3:0]  status;
    bit        hard_fault;
    bit [9:0]  entries;
    bit [15:0] moves;
    int        cycles;
  } svc_res_t;

  typedef struct {
    bit [3:0]  status;
    bit [7:0]  reason;
    bit [9:0]  entries;
  } cmd_res_t;

  // ===========================================================================
  // Clock, reset and bench state
  // ===========================================================================
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  int errors = 0;
  longint cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  logic [2*BANKS-1:0] hu_bank_bind = BIND;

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

  logic                  rs_ue_req = 1'b0;
  logic [1:0]            rs_ue_op = '0;
  logic                  rs_ue_first = 1'b0;
  logic [9:0]            rs_ue_rule_id = '0;
  logic                  rs_ue_version = 1'b0;
  logic                  rs_ue_phase = 1'b0;
  logic [63:0]           rs_ue_src = '0;
  logic [63:0]           rs_ue_dst = '0;
  logic                  ue_rs_done;
  logic [3:0]            ue_rs_status;
  logic                  ue_rs_hard_fault;
  logic [9:0]            ue_rs_entries;
  logic [15:0]           ue_rs_moves;
  logic [10:0]           ue_rs_free_ipv4;
  logic [10:0]           ue_rs_free_ipv6;
  logic [10:0]           ue_rs_free_egress;
  logic                  ue_rs_rule_upd;
  logic [9:0]            ue_rs_rule_upd_id;
  logic                  ue_rs_rule_upd_coded;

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
  logic                  sc_rt_req = 1'b0;
  logic [9:0]            sc_rt_addr = '0;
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
      .kb_ta_key_s2    ('0),
      .kb_ta_bank_en_s2('0),
      .kb_ta_pair_s2   (1'b0),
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
      .clk                 (clk),
      .rst_n               (rst_n),
      .ue_ss_req           (ue_ss_req),
      .ue_ss_we            (ue_ss_we),
      .ue_ss_addr          (ue_ss_addr),
      .ue_ss_wdata         (ue_ss_wdata),
      .ss_ue_ack           (ss_ue_ack),
      .ss_ue_rvalid        (ss_ue_rvalid),
      .ss_ue_rdata         (ss_ue_rdata),
      .ss_ue_corrected     (ss_ue_corrected),
      .ss_ue_uncorrectable (ss_ue_uncorrectable),
      .sc_ss_req           (sc_ss_req),
      .sc_ss_we            (1'b0),
      .sc_ss_addr          (sc_ss_addr),
      .sc_ss_wdata         ('0),
      .ss_sc_ack           (ss_sc_ack),
      .ss_sc_rvalid        (ss_sc_rvalid),
      .ss_sc_rdata         (ss_sc_rdata),
      .ss_sc_corrected     (ss_sc_corrected),
      .ss_sc_uncorrectable (ss_sc_uncorrectable),
      .hu_ss_req           (1'b0),
      .hu_ss_we            (1'b0),
      .hu_ss_addr          ('0),
      .hu_ss_wdata         ('0),
      .ss_hu_ack           (ss_hu_ack),
      .ss_hu_rvalid        (ss_hu_rvalid),
      .ss_hu_rdata         (ss_hu_rdata),
      .ss_hu_corrected     (ss_hu_corrected),
      .ss_hu_uncorrectable (ss_hu_uncorrectable),
      .ss_init_done        (ss_init_done),
      .sc_scrub_en         (1'b0),
      .ss_err_valid        (),
      .ss_err_uncorrectable(),
      .ss_err_addr         (),
      .ss_err_lanes        ()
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
      .sc_rt_req           (sc_rt_req),
      .sc_rt_addr          (sc_rt_addr),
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
      .clk                 (clk),
      .rst_n               (rst_n),
      .ms_init_done        (ms_init_done),
      .hu_bank_bind        (hu_bank_bind),
      .hu_ue_cmd_valid     (hu_ue_cmd_valid),
      .hu_ue_cmd           (hu_ue_cmd),
      .ue_hu_cmd_ready     (ue_hu_cmd_ready),
      .ue_hu_cpl_valid     (ue_hu_cpl_valid),
      .ue_hu_cpl_status    (ue_hu_cpl_status),
      .ue_hu_cpl_reason    (ue_hu_cpl_reason),
      .ue_hu_cpl_rule_id   (ue_hu_cpl_rule_id),
      .ue_hu_cpl_entries   (ue_hu_cpl_entries),
      .ue_hu_cpl_moves     (ue_hu_cpl_moves),
      .hu_ue_cpl_ready     (hu_ue_cpl_ready),
      .ue_hu_hard_fault    (ue_hu_hard_fault),
      .ue_hu_idle          (ue_hu_idle),
      .rs_ue_req           (rs_ue_req),
      .rs_ue_op            (rs_ue_op),
      .rs_ue_first         (rs_ue_first),
      .rs_ue_rule_id       (rs_ue_rule_id),
      .rs_ue_version       (rs_ue_version),
      .rs_ue_phase         (rs_ue_phase),
      .rs_ue_src           (rs_ue_src),
      .rs_ue_dst           (rs_ue_dst),
      .ue_rs_done          (ue_rs_done),
      .ue_rs_status        (ue_rs_status),
      .ue_rs_hard_fault    (ue_rs_hard_fault),
      .ue_rs_entries       (ue_rs_entries),
      .ue_rs_moves         (ue_rs_moves),
      .ue_rs_free_ipv4     (ue_rs_free_ipv4),
      .ue_rs_free_ipv6     (ue_rs_free_ipv6),
      .ue_rs_free_egress   (ue_rs_free_egress),
      .ue_rs_rule_upd      (ue_rs_rule_upd),
      .ue_rs_rule_upd_id   (ue_rs_rule_upd_id),
      .ue_rs_rule_upd_coded(ue_rs_rule_upd_coded),
      .ue_ms_req           (ue_ms_req),
      .ue_ms_op            (ue_ms_op),
      .ue_ms_row           (ue_ms_row),
      .ue_ms_src_row       (ue_ms_src_row),
      .ue_ms_value         (ue_ms_value),
      .ue_ms_mask          (ue_ms_mask),
      .ue_ms_priority      (ue_ms_priority),
      .ue_ms_rule_id       (ue_ms_rule_id),
      .ue_ms_version       (ue_ms_version),
      .ue_ms_poison        (ue_ms_poison),
      .ue_ms_state         (ue_ms_state),
      .ue_ms_bank_en       (ue_ms_bank_en),
      .ue_ms_pair          (ue_ms_pair),
      .ms_ue_gnt           (ms_ue_gnt),
      .ms_ue_rsp_valid     (ms_ue_rsp_valid),
      .ta_ovl_hit          (ta_ovl_hit),
      .ta_ovl_prec         (ta_ovl_prec),
      .ta_ovl_err          (ta_ovl_err),
      .ta_err_any          (ta_err_any),
      .ta_row_free         (ta_row_free),
      .ta_row_rule_id      (ta_row_rule_id),
      .ta_row_version      (ta_row_version),
      .ta_row_state        (ta_row_state),
      .ta_row_error        (ta_row_error),
      .ue_ss_req           (ue_ss_req),
      .ue_ss_we            (ue_ss_we),
      .ue_ss_addr          (ue_ss_addr),
      .ue_ss_wdata         (ue_ss_wdata),
      .ss_ue_ack           (ss_ue_ack),
      .ss_ue_rvalid        (ss_ue_rvalid),
      .ss_ue_rdata         (ss_ue_rdata),
      .ss_ue_corrected     (ss_ue_corrected),
      .ss_ue_uncorrectable (ss_ue_uncorrectable),
      .ue_as_req           (ue_as_req),
      .ue_as_we            (ue_as_we),
      .ue_as_addr          (ue_as_addr),
      .ue_as_wdata         (ue_as_wdata),
      .as_ue_ack           (as_ue_ack),
      .as_ue_rdata         (as_ue_rdata),
      .as_ue_corrected     (as_ue_corrected),
      .as_ue_uncorrectable (as_ue_uncorrectable),
      .ue_re_field         (ue_re_field),
      .ue_re_layer         (ue_re_layer),
      .ue_re_slot          (ue_re_slot),
      .re_ue_lo            (re_ue_lo),
      .re_ue_hi            (re_ue_hi),
      .re_ue_valid         (re_ue_valid),
      .re_ue_parity_err    (re_ue_parity_err),
      .ue_rt_req           (ue_rt_req),
      .ue_rt_we            (ue_rt_we),
      .ue_rt_addr          (ue_rt_addr),
      .ue_rt_wdata         (ue_rt_wdata),
      .rt_ue_ack           (rt_ue_ack),
      .rt_ue_rvalid        (rt_ue_rvalid),
      .rt_ue_rdata         (rt_ue_rdata),
      .rt_ue_corrected     (rt_ue_corrected),
      .rt_ue_uncorrectable (rt_ue_uncorrectable),
      .ue_hc_clear_req     (ue_hc_clear_req),
      .ue_hc_clear_id      (ue_hc_clear_id),
      .hc_ue_clear_ack     (hc_ue_clear_ack),
      .ue_sc_repair_wait   (ue_sc_repair_wait),
      .ue_sc_cmd_active    (ue_sc_cmd_active),
      .ue_sc_cmd_rule_id   (ue_sc_cmd_rule_id),
      .ue_sc_cmd_version   (ue_sc_cmd_version),
      .sc_ue_hard_fault    (sc_ue_hard_fault)
  );

  // The engine at the proof size, 8 entries and 8-bit port fields, so that
  // every run elaborates it with the pin unit. Its inputs are held idle.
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
      .clk                 (clk),
      .rst_n               (rst_n),
      .ms_init_done        (1'b0),
      .hu_bank_bind        (4'b1010),
      .hu_ue_cmd_valid     (1'b0),
      .hu_ue_cmd           ('0),
      .ue_hu_cmd_ready     (),
      .ue_hu_cpl_valid     (),
      .ue_hu_cpl_status    (),
      .ue_hu_cpl_reason    (),
      .ue_hu_cpl_rule_id   (),
      .ue_hu_cpl_entries   (),
      .ue_hu_cpl_moves     (),
      .hu_ue_cpl_ready     (1'b0),
      .ue_hu_hard_fault    (),
      .ue_hu_idle          (),
      .rs_ue_req           (1'b0),
      .rs_ue_op            (2'd0),
      .rs_ue_first         (1'b0),
      .rs_ue_rule_id       ('0),
      .rs_ue_version       (1'b0),
      .rs_ue_phase         (1'b0),
      .rs_ue_src           ('0),
      .rs_ue_dst           ('0),
      .ue_rs_done          (),
      .ue_rs_status        (),
      .ue_rs_hard_fault    (),
      .ue_rs_entries       (),
      .ue_rs_moves         (),
      .ue_rs_free_ipv4     (),
      .ue_rs_free_ipv6     (),
      .ue_rs_free_egress   (),
      .ue_rs_rule_upd      (),
      .ue_rs_rule_upd_id   (),
      .ue_rs_rule_upd_coded(),
      .ue_ms_req           (),
      .ue_ms_op            (),
      .ue_ms_row           (),
      .ue_ms_src_row       (),
      .ue_ms_value         (),
      .ue_ms_mask          (),
      .ue_ms_priority      (),
      .ue_ms_rule_id       (),
      .ue_ms_version       (),
      .ue_ms_poison        (),
      .ue_ms_state         (),
      .ue_ms_bank_en       (),
      .ue_ms_pair          (),
      .ms_ue_gnt           (1'b0),
      .ms_ue_rsp_valid     (1'b0),
      .ta_ovl_hit          ('0),
      .ta_ovl_prec         ('0),
      .ta_ovl_err          (1'b0),
      .ta_err_any          (1'b0),
      .ta_row_free         ('1),
      .ta_row_rule_id      ('0),
      .ta_row_version      ('0),
      .ta_row_state        ('0),
      .ta_row_error        ('0),
      .ue_ss_req           (),
      .ue_ss_we            (),
      .ue_ss_addr          (),
      .ue_ss_wdata         (),
      .ss_ue_ack           (1'b0),
      .ss_ue_rvalid        (1'b0),
      .ss_ue_rdata         ('0),
      .ss_ue_corrected     (1'b0),
      .ss_ue_uncorrectable (1'b0),
      .ue_as_req           (),
      .ue_as_we            (),
      .ue_as_addr          (),
      .ue_as_wdata         (),
      .as_ue_ack           (1'b0),
      .as_ue_rdata         ('0),
      .as_ue_corrected     (1'b0),
      .as_ue_uncorrectable (1'b0),
      .ue_re_field         (),
      .ue_re_layer         (),
      .ue_re_slot          (),
      .re_ue_lo            ('0),
      .re_ue_hi            ('0),
      .re_ue_valid         (1'b0),
      .re_ue_parity_err    (1'b0),
      .ue_rt_req           (),
      .ue_rt_we            (),
      .ue_rt_addr          (),
      .ue_rt_wdata         (),
      .rt_ue_ack           (1'b0),
      .rt_ue_rvalid        (1'b0),
      .rt_ue_rdata         ('0),
      .rt_ue_corrected     (1'b0),
      .rt_ue_uncorrectable (1'b0),
      .ue_hc_clear_req     (),
      .ue_hc_clear_id      (),
      .hc_ue_clear_ack     (1'b0),
      .ue_sc_repair_wait   (),
      .ue_sc_cmd_active    (),
      .ue_sc_cmd_rule_id   (),
      .ue_sc_cmd_version   (),
      .sc_ue_hard_fault    (1'b0)
  );

  // ===========================================================================
  // Code table and counter clear models
  // ===========================================================================
  bit [15:0] ct_lo[2][2][64];
  bit [15:0] ct_hi[2][2][64];
  bit        ct_valid[2][2][64];

  assign re_ue_lo         = ct_lo[ue_re_field][ue_re_layer][ue_re_slot];
  assign re_ue_hi         = ct_hi[ue_re_field][ue_re_layer][ue_re_slot];
  assign re_ue_valid      = ct_valid[ue_re_field][ue_re_layer][ue_re_slot];
  assign re_ue_parity_err = 1'b0;

  int clear_log = 0;
  always @(posedge clk) begin
    hc_ue_clear_ack <= 1'b0;
    if (ue_hc_clear_req && !hc_ue_clear_ack && ($urandom % 3 == 0)) begin
      hc_ue_clear_ack <= 1'b1;
      clear_log++;
    end
  end

  `include "dnb_ue_bench.svh"

  // Cycles spent waiting for repair
  int repair_wait_seen = 0;
  always @(posedge clk) begin
    if (ue_sc_repair_wait) repair_wait_seen++;
  end

  // ===========================================================================
  // Row snapshots
  // ===========================================================================
  bit [KEY_W-1:0] row_value[ENTRIES];
  bit [KEY_W-1:0] row_mask[ENTRIES];
  bit [15:0]      row_priority[ENTRIES];
  bit             row_poison[ENTRIES];
  event snapshot_event;

  for (genvar b = 0; b < BANKS; b++) begin : g_rows
    always @(snapshot_event) begin
      for (int r = 0; r < ROWS; r++) begin
        row_value[b*ROWS+r]    = u_ta.g_bank[b].u_bank.ta_value_q[r];
        row_mask[b*ROWS+r]     = u_ta.g_bank[b].u_bank.ta_mask_q[r];
        row_priority[b*ROWS+r] = u_ta.g_bank[b].u_bank.ta_priority_q[r];
        row_poison[b*ROWS+r]   = u_ta.g_bank[b].u_bank.ta_poison_q[r];
      end
    end
  end

  task automatic snapshot();
    ->snapshot_event;
    #0;
    #0;
  endtask

  // ===========================================================================
  // Reference model
  // ===========================================================================
  // Live rule of each ID, and the pending fields a PLACE leaves behind
  bit     m_in_use[1024];
  bit     m_version[1024];
  rule_t  m_rule[1024];
  int     m_count[1024];
  bit     m_pend_version[1024];
  field_t m_pend_src[1024];
  field_t m_pend_dst[1024];
  int     m_pend_count[1024];

  function automatic bit pair_profile(bit [1:0] profile);
    return profile == DNB_PROF_IPV6;
  endfunction

  // Prefixes of the minimal cover of [lo, hi], ascending
  function automatic void prefixes(field_t f, output bit [15:0] pv[$], output bit [15:0] pm[$]);
    longint start = f.lo;
    pv = {};
    pm = {};
    if (f.mode != DNB_PM_RANGE) begin
      pv.push_back(16'h0000);
      pm.push_back(16'hFFFF);
      return;
    end
    while (start <= f.hi) begin
      longint size = 1;
      while ((start % (size * 2)) == 0 && start + size * 2 - 1 <= f.hi) size *= 2;
      pv.push_back(16'(start));
      pm.push_back(16'(size - 1));
      start += size;
    end
  endfunction

  function automatic int field_count(field_t f);
    bit [15:0] pv[$], pm[$];
    prefixes(f, pv, pm);
    return pv.size();
  endfunction

  // Entries of a rule with the given port fields. pin 0 leaves the phase
  // bit don't-care, pin 1 sets it to phase.
  function automatic void entries_of(rule_t r, field_t s, field_t d, bit pin, bit phase,
                                     output entry_t list[$]);
    bit [15:0] sv[$], sm[$], dv[$], dm[$];
    bit ipv6 = pair_profile(r.profile);
    int sport = ipv6 ? 257 : 65;
    int dport = ipv6 ? 273 : 81;
    list = {};
    prefixes(s, sv, sm);
    prefixes(d, dv, dm);
    for (int i = 0; i < sv.size(); i++) begin
      for (int j = 0; j < dv.size(); j++) begin
        entry_t e;
        e.value = r.value;
        e.mask  = r.mask;
        for (int k = 0; k < VALUE_W; k++) begin
          if (filled_bit(r.profile, k)) begin
            e.value[k] = 1'b0;
            e.mask[k]  = 1'b1;
          end
        end
        if (s.mode == DNB_PM_RANGE) begin
          e.value[sport+:16] = sv[i];
          e.mask[sport+:16]  = sm[i];
        end
        if (d.mode == DNB_PM_RANGE) begin
          e.value[dport+:16] = dv[j];
          e.mask[dport+:16]  = dm[j];
        end
        if (s.mode == DNB_PM_CODED) begin
          int at = ipv6 ? 297 : (s.layer ? 112 : 105);
          e.value[at+:7] = s.code;
          e.mask[at+:7]  = '0;
        end
        if (d.mode == DNB_PM_CODED) begin
          int at = ipv6 ? 304 : (d.layer ? 126 : 119);
          e.value[at+:7] = d.code;
          e.mask[at+:7]  = '0;
        end
        if (pin) begin
          e.value[0] = phase;
          e.mask[0]  = 1'b0;
        end
        if (!ipv6) begin
          e.value[VALUE_W-1:KEY_W] = '0;
          e.mask[VALUE_W-1:KEY_W]  = '0;
        end
        e.value &= ~e.mask;
        list.push_back(e);
      end
    end
  endfunction

  // Rows of a rule and version in the array against the expected entries,
  // in the expected state, with the rule's priority and a consistent pair
  task automatic expect_rows(string what, rule_t r, bit version, field_t s, field_t d, bit pin,
                             bit phase, bit [2:0] st);
    entry_t want[$];
    entry_t got[$];
    bit ipv6 = pair_profile(r.profile);
    entries_of(r, s, d, pin, phase, want);
    snapshot();
    for (int row = 0; row < ENTRIES; row++) begin
      entry_t e;
      if (state_of(row) == DNB_ST_FREE || rule_of(row) != r.rule_id || ta_row_version[row] != version) continue;
      if (ipv6 && !in_scope(DNB_PROF_IPV6, row)) begin
        if (!in_scope(DNB_PROF_IPV6, row - ROWS)) fail($sformatf("%s: row %0d outside the rule's banks", what, row));
        continue;
      end
      if (!ipv6 && !in_scope(r.profile, row)) begin
        fail($sformatf("%s: row %0d outside the rule's banks", what, row));
        continue;
      end
      if (state_of(row) != st) fail($sformatf("%s: row %0d state %b, expected %b", what, row, state_of(row), st));
      if (row_priority[row] != r.prio) fail($sformatf("%s: row %0d priority %0d, rule %0d", what, row, row_priority[row], r.prio));
      if (row_poison[row] || (ipv6 && row_poison[row+ROWS])) fail($sformatf("%s: row %0d poisoned", what, row));
      e.value = {ipv6 ? row_value[row+ROWS] : {KEY_W{1'b0}}, row_value[row]};
      e.mask  = {ipv6 ? row_mask[row+ROWS] : {KEY_W{1'b0}}, row_mask[row]};
      if (ipv6) begin
        int odd = row + ROWS;
        if (state_of(odd) != state_of(row) || rule_of(odd) != r.rule_id || ta_row_version[odd] != version
            || row_priority[odd] != r.prio) begin
          fail($sformatf("%s: pair %0d and %0d differ in state or tag", what, row, odd));
        end
      end
      got.push_back(e);
    end
    if (got.size() != want.size()) begin
      fail($sformatf("%s: rule %0d version %0d holds %0d rows, expected %0d", what, r.rule_id, version,
                     got.size(), want.size()));
      return;
    end
    foreach (want[i]) begin
      int hit = -1;
      foreach (got[j]) begin
        if (hit < 0 && got[j].value == want[i].value && got[j].mask == want[i].mask) hit = j;
      end
      if (hit < 0) begin
        fail($sformatf("%s: rule %0d version %0d has no row for entry %0d (value %h mask %h)", what,
                       r.rule_id, version, i, want[i].value[KEY_W-1:0], want[i].mask[KEY_W-1:0]));
      end else begin
        got.delete(hit);
      end
    end
  endtask

  task automatic expect_no_rows(string what, bit [9:0] id, bit version);
    for (int row = 0; row < ENTRIES; row++) begin
      if (state_of(row) != DNB_ST_FREE && rule_of(row) == id && ta_row_version[row] == version) begin
        fail($sformatf("%s: row %0d of rule %0d version %0d not FREE", what, row, id, version));
      end
    end
  endtask

  // Every row that is not FREE against its shadow word
  task automatic check_shadows(string what);
    int checked = 0;
    snapshot();
    for (int row = 0; row < ENTRIES; row++) begin
      bit [CONTENT_W-1:0] word;
      bit [CONTENT_W-1:0] expected;
      if (state_of(row) == DNB_ST_FREE) continue;
      sc_ss_req  <= 1'b1;
      sc_ss_addr <= row[AW-1:0];
      do @(posedge clk); while (!ss_sc_ack);
      sc_ss_req <= 1'b0;
      do @(posedge clk); while (!ss_sc_rvalid);
      word = ss_sc_rdata;
      expected = {ta_row_version[row], rule_of(row), row_priority[row], row_mask[row], row_value[row]};
      if (ss_sc_uncorrectable) fail($sformatf("%s: shadow word of row %0d uncorrectable", what, row));
      else if (word != expected) fail($sformatf("%s: shadow word of row %0d differs from the row", what, row));
      checked++;
    end
  endtask

  // Rule table word through the scrubber's read port
  task automatic read_table(bit [9:0] id, output bit [119:0] word, output bit bad);
    sc_rt_req  <= 1'b1;
    sc_rt_addr <= id;
    do @(posedge clk); while (!rt_sc_ack);
    sc_rt_req <= 1'b0;
    do @(posedge clk); while (!rt_sc_rvalid);
    word = rt_sc_rdata;
    bad  = rt_sc_uncorrectable;
  endtask

  function automatic bit [9:0] encoding(field_t f);
    return {f.code, f.layer, f.mode};
  endfunction

  // Rule table word of the model
  task automatic expect_table(string what, bit [9:0] id);
    bit [119:0] word, want;
    bit bad;
    read_table(id, word, bad);
    want = '0;
    want[DNB_RT_IN_USE] = m_in_use[id];
    want[DNB_RT_VERSION] = m_version[id];
    if (m_in_use[id]) begin
      want[DNB_RT_PROFILE+:2] = m_rule[id].profile;
      want[DNB_RT_ENTRIES+:10] = 10'(m_count[id]);
      want[DNB_RT_SRC+:10] = encoding(m_rule[id].src);
      want[DNB_RT_DST+:10] = encoding(m_rule[id].dst);
      want[DNB_RT_PEND_VERSION] = m_pend_version[id];
      want[DNB_RT_PEND_SRC+:10] = encoding(m_pend_src[id]);
      want[DNB_RT_PEND_DST+:10] = encoding(m_pend_dst[id]);
      want[DNB_RT_PEND_ENTRIES+:10] = 10'(m_pend_count[id]);
    end
    if (bad) fail($sformatf("%s: rule table word %0d uncorrectable", what, id));
    else if (word != want) fail($sformatf("%s: rule table word %0d is %h, model %h", what, id, word, want));
  endtask

  // Free rows of each profile against the engine's counts
  task automatic check_free(string what);
    int free4 = 0, free6 = 0, freee = 0;
    repeat (6) @(posedge clk);
    for (int row = 0; row < ENTRIES; row++) begin
      if (in_scope(DNB_PROF_IPV4, row) && state_of(row) == DNB_ST_FREE) free4++;
      if (in_scope(DNB_PROF_EGRESS, row) && state_of(row) == DNB_ST_FREE) freee++;
      if (in_scope(DNB_PROF_IPV6, row) && state_of(row) == DNB_ST_FREE && state_of(row + ROWS) == DNB_ST_FREE) free6++;
    end
    if (ue_rs_free_ipv4 != free4 || ue_rs_free_ipv6 != free6 || ue_rs_free_egress != freee) begin
      fail($sformatf("%s: free counts %0d %0d %0d, array %0d %0d %0d", what, ue_rs_free_ipv4,
                     ue_rs_free_ipv6, ue_rs_free_egress, free4, free6, freee));
    end
  endtask

  // Rows of different rules that overlap, in precedence order (priority,
  // then rule ID). Rows pinned to opposite phases do not overlap.
  task automatic check_order(string what, bit [1:0] profile);
    int pos[$];
    bit ipv6 = pair_profile(profile);
    snapshot();
    for (int row = 0; row < ENTRIES; row++) begin
      if (in_scope(profile, row) && state_of(row) != DNB_ST_FREE) pos.push_back(row);
    end
    for (int i = 0; i < pos.size(); i++) begin
      for (int j = i + 1; j < pos.size(); j++) begin
        int a = pos[i], b = pos[j];
        bit overlap;
        if (rule_of(a) == rule_of(b)) continue;
        overlap = ((row_value[a] ^ row_value[b]) & ~row_mask[a] & ~row_mask[b]) == '0;
        if (overlap && ipv6) begin
          overlap = ((row_value[a+ROWS] ^ row_value[b+ROWS]) & ~row_mask[a+ROWS] & ~row_mask[b+ROWS]) == '0;
        end
        if (overlap && {row_priority[a], rule_of(a)} > {row_priority[b], rule_of(b)}) begin
          fail($sformatf("%s: row %0d (rule %0d) overlaps row %0d (rule %0d) but follows it in precedence",
                         what, a, rule_of(a), b, rule_of(b)));
        end
      end
    end
  endtask

  // ===========================================================================
  // Monitors
  // ===========================================================================
  // Rule updates reported to the sequencer
  bit [9:0] upd_id[$];
  bit       upd_coded[$];
  always @(posedge clk) begin
    if (rst_n && ue_rs_rule_upd) begin
      upd_id.push_back(ue_rs_rule_upd_id);
      upd_coded.push_back(ue_rs_rule_upd_coded);
    end
  end

  task automatic expect_upd(string what, int id, bit coded);
    if (id < 0) begin
      if (upd_id.size() != 0) fail($sformatf("%s: %0d rule updates reported, none expected", what, upd_id.size()));
    end else if (upd_id.size() != 1) begin
      fail($sformatf("%s: %0d rule updates reported, one expected", what, upd_id.size()));
    end else if (upd_id[0] != id || upd_coded[0] != coded) begin
      fail($sformatf("%s: rule update %0d coded %0d, expected %0d coded %0d", what, upd_id[0],
                     upd_coded[0], id, coded));
    end
    upd_id = {};
    upd_coded = {};
  endtask

  // Array writes during a PLACE: the new version PENDING and named on
  // ue_sc_cmd_*, the live version rewritten in place with its state
  bit       mon_place = 1'b0;
  bit [9:0] mon_id;
  bit       mon_new;
  int       mon_new_writes;
  int       mon_old_writes;
  int       mon_commits;
  int       mon_retires;
  int       mon_purges;
  bit [2:0] mon_old_state;

  always @(posedge clk) begin
    if (rst_n && mon_place && ms_ue_gnt) begin
      if (ue_ms_op == DNB_OP_WRITE && ue_ms_version == mon_new) begin
        mon_new_writes++;
        if (ue_ms_state != DNB_ST_PENDING) fail("PLACE writes a new entry that is not PENDING");
        if (ue_ms_rule_id != mon_id) fail("PLACE writes a new entry of another rule");
        if (!(ue_sc_cmd_active && ue_sc_cmd_rule_id == mon_id && ue_sc_cmd_version == mon_new)) begin
          fail("new entry written without ue_sc_cmd_* naming the rule and new version");
        end
      end else if (ue_ms_op == DNB_OP_WRITE) begin
        mon_old_writes++;
        if (ue_ms_rule_id != mon_id) fail("PLACE rewrites a row of another rule");
        if (ue_ms_state != state_of(ue_ms_row)) fail("PLACE rewrite changes a row's state");
        if (ue_sc_cmd_active) fail("ue_sc_cmd_active high before the first new entry");
      end else if (ue_ms_op == DNB_OP_COMMIT) begin
        mon_commits++;
        if (ue_ms_rule_id != mon_id || ue_ms_version != mon_new) fail("COMMIT of another rule or version");
        if (!(ue_sc_cmd_active && ue_sc_cmd_rule_id == mon_id && ue_sc_cmd_version == mon_new)) begin
          fail("COMMIT without ue_sc_cmd_* naming the rule and new version");
        end
      end else if (ue_ms_op == DNB_OP_RETIRE) begin
        mon_retires++;
        if (ue_ms_rule_id != mon_id || ue_ms_version != mon_new) fail("PLACE retires another rule or the live version");
      end else if (ue_ms_op == DNB_OP_STATE) begin
        mon_purges++;
        if (ue_ms_state != DNB_ST_FREE) fail("PLACE sets a row to a state other than FREE");
      end else if (ue_ms_op == DNB_OP_SWAP) begin
        fail($sformatf("PLACE issues operation %0d", ue_ms_op));
      end
    end
  end

  // No action word may be written outside the new version of a PLACE
  int act_writes = 0;
  always @(posedge clk) begin
    if (rst_n && ue_as_req && as_ue_ack && ue_as_we) act_writes++;
  end

  // ===========================================================================
  // Placement model
  // ===========================================================================
  `include "dnb_ue_place_model.svh"

  // The entries of a rule placed one at a time under a new version, then
  // the COMMIT or SWAP, or the RETIRE after a NO_SLOT. Returns the status.
  // Every PLACE of this bench is a re-encode of one rule, so each starts a
  // command of its own.
  function automatic bit [3:0] pm_place(rule_t r, field_t s, field_t d, bit pin, bit phase, bit version,
                                        bit swap, output int moves);
    entry_t list[$];
    bit placed = 1'b1;
    entries_of(r, s, d, pin, phase, list);
    dnb_pm_command();
    pm_begin(r, version, list.size());
    foreach (list[i]) begin
      if (placed) placed = (dnb_pm_place(list[i].value, list[i].mask) == PM_PLACED);
    end
    return pm_end(r, version, placed, swap, moves);
  endfunction

  // ===========================================================================
  // Drivers
  // ===========================================================================
  function automatic bit [63:0] field_word(field_t f);
    return {17'd0, f.code, 3'd0, f.layer, 2'd0, f.mode, f.hi, f.lo};
  endfunction

  function automatic field_t any_field();
    field_t f;
    f.mode = DNB_PM_ANY; f.lo = 0; f.hi = 0; f.layer = 0; f.code = 0;
    return f;
  endfunction

  function automatic field_t range_field(int lo, int hi);
    field_t f;
    f.mode = DNB_PM_RANGE; f.lo = 16'(lo); f.hi = 16'(hi); f.layer = 0; f.code = 0;
    return f;
  endfunction

  // A coded field, its range entered into the bench's active code table
  function automatic field_t coded_field(int field, int layer, int code, int lo, int hi);
    field_t f;
    f.mode = DNB_PM_CODED; f.lo = 16'(lo); f.hi = 16'(hi); f.layer = layer[0]; f.code = 7'(code);
    ct_lo[field][layer][code-1] = 16'(lo);
    ct_hi[field][layer][code-1] = 16'(hi);
    ct_valid[field][layer][code-1] = 1'b1;
    return f;
  endfunction

  function automatic rule_t new_rule(bit [1:0] profile, int id, int prio, bit [31:0] tag_value);
    rule_t r;
    r.profile = profile;
    r.rule_id = 10'(id);
    r.prio    = 16'(prio);
    r.action  = 32'hA000_0000 | (id << 4) | 1;
    r.src     = any_field();
    r.dst     = any_field();
    r.value   = '0;
    r.mask    = '1;
    for (int k = 0; k < VALUE_W; k++) begin
      if (filled_bit(profile, k) || (profile != DNB_PROF_IPV6 && k >= KEY_W)) r.mask[k] = 1'b0;
    end
    // Source address cared, a value of the rule's own
    r.value[1+:32] = tag_value;
    r.mask[1+:32]  = '0;
    return r;
  endfunction

  function automatic bit [DNB_CMD_W-1:0] record_of(bit [3:0] opcode, rule_t r);
    bit [DNB_CMD_W-1:0] rec = '0;
    rec[3:0]      = opcode;
    rec[9:8]      = r.profile;
    rec[25:16]    = r.rule_id;
    rec[47:32]    = r.prio;
    rec[63:48]    = 16'h5A00 | r.rule_id;
    rec[95:64]    = r.action;
    rec[128+:64]  = field_word(r.src);
    rec[192+:64]  = field_word(r.dst);
    rec[256+:320] = r.value;
    rec[576+:320] = r.mask;
    return rec;
  endfunction

  task automatic send(bit [3:0] opcode, rule_t r, output cmd_res_t res);
    int guard = 0;
    hu_ue_cmd_valid <= 1'b1;
    hu_ue_cmd       <= record_of(opcode, r);
    do @(posedge clk); while (!ue_hu_cmd_ready);
    hu_ue_cmd_valid <= 1'b0;
    hu_ue_cmd       <= '0;
    forever begin
      @(posedge clk);
      if (++guard > OP_TIMEOUT) begin
        $error("watchdog: no completion after %0d cycles, engine state %0d", OP_TIMEOUT, dut.u_control.state);
        $finish;
      end
      if (ue_hu_cpl_valid) begin
        if ($urandom % 3 == 0) hu_ue_cpl_ready <= 1'b1;
        if (hu_ue_cpl_ready) begin
          res.status  = ue_hu_cpl_status;
          res.reason  = ue_hu_cpl_reason;
          res.entries = ue_hu_cpl_entries;
          hu_ue_cpl_ready <= 1'b0;
          break;
        end
      end
    end
  endtask

  // INSERT, MODIFY or DELETE expected to complete with OK, model updated
  task automatic command(bit [3:0] opcode, rule_t r);
    cmd_res_t res;
    int count = field_count(r.src) * field_count(r.dst);
    bit coded = (r.src.mode == DNB_PM_CODED) || (r.dst.mode == DNB_PM_CODED);
    send(opcode, r, res);
    if (res.status != DNB_CS_OK) begin
      fail($sformatf("opcode %0d of rule %0d: status %0d reason %0d", opcode, r.rule_id, res.status, res.reason));
      pm_sync = 1'b0;
      return;
    end
    if (pm_sync) begin
      int moves;
      if (opcode == DNB_CMD_DELETE) begin
        dnb_pm_retire(int'(r.rule_id), int'(m_version[r.rule_id]));
      end else if (pm_place(r, r.src, r.dst, 1'b0, 1'b0, ~m_version[r.rule_id], opcode == DNB_CMD_MODIFY, moves)
                   != DNB_CS_OK) begin
        fail($sformatf("opcode %0d of rule %0d: the placement model refuses it", opcode, r.rule_id));
      end
      pm_compare($sformatf("opcode %0d of rule %0d", opcode, r.rule_id));
    end
    if (opcode == DNB_CMD_DELETE) begin
      m_in_use[r.rule_id] = 1'b0;
      expect_upd("DELETE", r.rule_id, 1'b0);
    end else begin
      m_in_use[r.rule_id]  = 1'b1;
      m_version[r.rule_id] = ~m_version[r.rule_id];
      m_rule[r.rule_id]    = r;
      m_count[r.rule_id]   = count;
      m_pend_version[r.rule_id] = 1'b0;
      m_pend_src[r.rule_id] = any_field();
      m_pend_dst[r.rule_id] = any_field();
      m_pend_count[r.rule_id] = 0;
      if (res.entries != count) fail($sformatf("rule %0d: %0d entries, expansion %0d", r.rule_id, res.entries, count));
      expect_upd(opcode == DNB_CMD_INSERT ? "INSERT" : "MODIFY", r.rule_id, coded);
    end
  endtask

  task automatic svc(bit [1:0] op, bit [9:0] id, bit version, bit phase, field_t s, field_t d,
                     output svc_res_t res);
    int guard = 0;
    int start = int'(cycle);
    repeat ($urandom % 4) @(posedge clk);
    rs_ue_req     <= 1'b1;
    rs_ue_op      <= op;
    rs_ue_first   <= (op == OP_PLACE);
    rs_ue_rule_id <= id;
    rs_ue_version <= version;
    rs_ue_phase   <= phase;
    rs_ue_src     <= field_word(s);
    rs_ue_dst     <= field_word(d);
    forever begin
      @(posedge clk);
      if (++guard > OP_TIMEOUT) begin
        $error("watchdog: no done after %0d cycles, engine state %0d, pin state %0d", OP_TIMEOUT,
               dut.u_control.state, dut.u_pin.state);
        $finish;
      end
      if (ue_rs_done) break;
    end
    res.status     = ue_rs_status;
    res.hard_fault = ue_rs_hard_fault;
    res.entries    = ue_rs_entries;
    res.moves      = ue_rs_moves;
    res.cycles     = int'(cycle) - start;
    if (res.hard_fault || res.status == DNB_CS_UNCORRECTABLE) pm_sync = 1'b0;
    if (pm_sync) begin
      if (op == OP_PLACE) begin
        int moves;
        bit [3:0] status;
        dnb_pm_pin(int'(id), int'(m_version[id]), int'(phase));
        status = pm_place(m_rule[id], s, d, 1'b1, ~phase, ~m_version[id], 1'b0, moves);
        if (res.status != status || res.moves != 16'(moves)) begin
          fail($sformatf("PLACE of rule %0d: status %0d with %0d moves, the model gives %0d with %0d", id,
                         res.status, res.moves, status, moves));
        end
      end else if (op == OP_RETIRE) begin
        dnb_pm_retire(int'(id), int'(version));
      end else if (op == OP_UNPIN) begin
        dnb_pm_unpin(int'(id), int'(version));
      end
      pm_compare($sformatf("operation %0d of rule %0d", op, id));
    end
    rs_ue_req   <= 1'b0;
    rs_ue_first <= 1'b0;
    rs_ue_src   <= '0;
    rs_ue_dst   <= '0;
    @(posedge clk);
    if (ue_rs_done) fail("done longer than one cycle");
  endtask

  // PLACE with the monitor armed
  task automatic place(bit [9:0] id, bit phase, field_t s, field_t d, output svc_res_t res);
    mon_place      = 1'b1;
    mon_id         = id;
    mon_new        = ~m_version[id];
    mon_new_writes = 0;
    mon_old_writes = 0;
    mon_commits    = 0;
    mon_retires    = 0;
    mon_purges     = 0;
    svc(OP_PLACE, id, 1'b0, phase, s, d, res);
    mon_place = 1'b0;
  endtask

  task automatic restart();
    rst_n = 1'b0;
    hu_bank_bind = BIND;
    repair_enable = 1'b1;
    for (int id = 0; id < 1024; id++) begin
      m_in_use[id] = 0;
      m_version[id] = 0;
      m_count[id] = 0;
    end
    repeat (3) @(posedge clk);
    rst_n = 1'b1;
    do @(posedge clk); while (!ms_init_done);
    pm_restart();
    upd_id = {};
    upd_coded = {};
  endtask

  // ===========================================================================
  // Scenarios
  // ===========================================================================
  // A full re-encode of one rule: PLACE, RETIRE of the old version, UNPIN of
  // the new one and SETTLE
  task automatic scenario_reencode(bit [1:0] profile, string name, field_t s0, field_t d0,
                                   field_t s1, field_t d1, bit phase);
    rule_t r, follower;
    svc_res_t res;
    bit [31:0] act_old, act_new;
    int id = 40 + profile;
    bit old_v, new_v;
    int writes_before;
    int count1 = field_count(s1) * field_count(d1);
    int hi_row;
    int lo_row;
    int room;
    $display("scenario: %s", name);

    // Neighbours that overlap the rule, ahead of and after it in precedence
    r = new_rule(profile, id - 20, 5, 32'h0A00_0001);
    r.value[1+:32] = '0;
    r.mask[1+:32]  = '1;
    command(DNB_CMD_INSERT, r);
    r = new_rule(profile, id + 20, 500, 32'h0A00_0001);
    r.value[1+:32] = '0;
    r.mask[1+:32]  = '1;
    command(DNB_CMD_INSERT, r);

    r = new_rule(profile, id, 50, 32'h0A00_0001);
    r.src = s0;
    r.dst = d0;
    if (profile == DNB_PROF_IPV6) begin
      r.value[200+:16] = 16'hBEEF;
      r.mask[200+:16]  = '0;
    end
    command(DNB_CMD_INSERT, r);
    old_v = m_version[id];
    new_v = ~old_v;
    expect_rows("after INSERT", r, old_v, s0, d0, 0, 0, DNB_ST_VALID);

    // A follower after the rule's rows. Whether the new entries then find
    // room between their neighbours decides whether PLACE must move
    // (Rule Management Specification, section 3.2, rules 3 and 4).
    follower = new_rule(profile, id + 10, 60, 32'h0A00_0001);
    follower.value[1+:32] = '0;
    follower.mask[1+:32]  = '1;
    command(DNB_CMD_INSERT, follower);
    check_order("before PLACE", profile);
    hi_row = -1;
    lo_row = ENTRIES;
    room   = 0;
    for (int row = 0; row < ENTRIES; row++) begin
      if (!in_scope(profile, row) || state_of(row) == DNB_ST_FREE) continue;
      if (rule_of(row) == 10'(id - 20)) hi_row = row;
      if ((rule_of(row) == 10'(id + 10) || rule_of(row) == 10'(id + 20)) && row < lo_row) lo_row = row;
    end
    for (int row = hi_row + 1; row < lo_row; row++) begin
      if (in_scope(profile, row) && state_of(row) == DNB_ST_FREE &&
          (!pair_profile(profile) || state_of(row + ROWS) == DNB_ST_FREE))
        room++;
    end

    // PLACE
    writes_before = act_writes;
    place(10'(id), phase, s1, d1, res);
    if (res.status != DNB_CS_OK || res.hard_fault) begin
      fail($sformatf("PLACE: status %0d, hard fault %0d", res.status, res.hard_fault));
      return;
    end
    if (res.entries != count1) fail($sformatf("PLACE reports %0d entries, expansion %0d", res.entries, count1));
    if (mon_new_writes != count1) fail($sformatf("PLACE wrote %0d new entries, expansion %0d", mon_new_writes, count1));
    if (mon_old_writes != m_count[id]) fail($sformatf("PLACE rewrote %0d old rows, rule has %0d", mon_old_writes, m_count[id]));
    if (mon_commits != 1 || mon_retires != 0) fail($sformatf("PLACE: %0d commits, %0d retires", mon_commits, mon_retires));
    if (act_writes != writes_before + 1) fail("PLACE does not write one action word");
    if (ue_sc_cmd_active) fail("ue_sc_cmd_active still high after the done");
    $display("  PLACE of %0d entries in %0d cycles, %0d moves", res.entries, res.cycles, res.moves);
    if (room < count1 && res.moves == 0)
      fail($sformatf("PLACE made no move with %0d free positions for %0d entries", room, count1));
    if (room >= count1 && res.moves != 0)
      fail($sformatf("PLACE moved %0d entries with %0d free positions for %0d entries", res.moves, room, count1));
    expect_rows("PLACE, old version", r, old_v, s0, d0, 1, phase, DNB_ST_VALID);
    expect_rows("PLACE, follower", follower, m_version[id+10], follower.src, follower.dst, 0, 0, DNB_ST_VALID);
    check_order("PLACE", profile);
    expect_rows("PLACE, new version", r, new_v, s1, d1, 1, ~phase, DNB_ST_VALID);
    read_action({old_v, 10'(id)}, act_old);
    read_action({new_v, 10'(id)}, act_new);
    if (act_old != r.action || act_new != r.action) begin
      fail($sformatf("action words %h and %h after PLACE, rule's %h", act_old, act_new, r.action));
    end
    m_pend_version[id] = new_v;
    m_pend_src[id] = s1;
    m_pend_dst[id] = d1;
    m_pend_count[id] = count1;
    expect_table("PLACE", 10'(id));
    expect_upd("PLACE", -1, 0);
    check_shadows("PLACE");
    check_free("PLACE");

    // RETIRE of the old version
    svc(OP_RETIRE, 10'(id), old_v, 1'b0, any_field(), any_field(), res);
    if (res.status != DNB_CS_OK) fail($sformatf("RETIRE: status %0d", res.status));
    expect_no_rows("RETIRE", 10'(id), old_v);
    expect_rows("RETIRE, new version", r, new_v, s1, d1, 1, ~phase, DNB_ST_VALID);
    check_order("RETIRE", profile);
    expect_upd("RETIRE", -1, 0);
    check_free("RETIRE");

    // UNPIN and SETTLE
    svc(OP_UNPIN, 10'(id), new_v, 1'b0, any_field(), any_field(), res);
    if (res.status != DNB_CS_OK) fail($sformatf("UNPIN: status %0d", res.status));
    expect_rows("UNPIN", r, new_v, s1, d1, 0, 0, DNB_ST_VALID);
    check_order("UNPIN", profile);
    expect_table("UNPIN", 10'(id));
    expect_upd("UNPIN", -1, 0);
    check_shadows("UNPIN");

    svc(OP_SETTLE, 10'(id), 1'b0, 1'b0, any_field(), any_field(), res);
    if (res.status != DNB_CS_OK) fail($sformatf("SETTLE: status %0d", res.status));
    m_version[id] = new_v;
    r.src = s1;
    r.dst = d1;
    m_rule[id] = r;
    m_count[id] = count1;
    m_pend_version[id] = 0;
    m_pend_src[id] = any_field();
    m_pend_dst[id] = any_field();
    m_pend_count[id] = 0;
    expect_table("SETTLE", 10'(id));
    expect_upd("SETTLE", id, s1.mode == DNB_PM_CODED || d1.mode == DNB_PM_CODED);

    // The settled rule behaves as any other: MODIFY then DELETE
    r.dst = range_field(1000, 1003);
    command(DNB_CMD_MODIFY, r);
    expect_rows("MODIFY after SETTLE", r, m_version[id], r.src, r.dst, 0, 0, DNB_ST_VALID);
    expect_no_rows("MODIFY after SETTLE", 10'(id), ~m_version[id]);
    command(DNB_CMD_DELETE, r);
    expect_no_rows("DELETE", 10'(id), m_version[id]);
    expect_table("DELETE", 10'(id));
    command(DNB_CMD_DELETE, follower);
    r = new_rule(profile, id - 20, 5, 0);
    command(DNB_CMD_DELETE, r);
    r = new_rule(profile, id + 20, 5, 0);
    command(DNB_CMD_DELETE, r);
    check_free("end");
  endtask

  // A PLACE that runs out of rows: its own new entries retired, the old
  // ones left pinned, then the rollback UNPIN of the old version
  task automatic scenario_no_slot();
    rule_t r, filler;
    svc_res_t res;
    int id = 300;
    bit old_v;
    field_t s1 = range_field(1, 14);
    $display("scenario: PLACE ending in NO_SLOT in the egress bank");
    r = new_rule(DNB_PROF_EGRESS, id, 40, 32'hC0A8_0001);
    r.dst = coded_field(1, 0, 9, 400, 499);
    command(DNB_CMD_INSERT, r);
    old_v = m_version[id];

    // 124 more rows, leaving three free
    for (int k = 0; k < 4; k++) begin
      filler = new_rule(DNB_PROF_EGRESS, 310 + k, 10 + k, 32'h0B00_0000 + k);
      filler.dst = range_field(1, 65534);
      command(DNB_CMD_INSERT, filler);
    end
    for (int k = 0; k < 4; k++) begin
      filler = new_rule(DNB_PROF_EGRESS, 320 + k, 10 + k, 32'h0C00_0000 + k);
      command(DNB_CMD_INSERT, filler);
    end
    check_free("egress filled");
    if (ue_rs_free_egress != 3) fail($sformatf("egress bank has %0d free rows, three expected", ue_rs_free_egress));

    place(10'(id), 1'b1, s1, any_field(), res);
    if (res.status != DNB_CS_NO_SLOT) fail($sformatf("PLACE of six entries into three rows: status %0d", res.status));
    if (res.entries != 0) fail($sformatf("NO_SLOT reports %0d entries", res.entries));
    if (mon_new_writes != 3) fail($sformatf("NO_SLOT after %0d new entries, three expected", mon_new_writes));
    if (mon_retires != 1 || mon_commits != 0) fail($sformatf("NO_SLOT: %0d retires, %0d commits", mon_retires, mon_commits));
    expect_no_rows("NO_SLOT", 10'(id), ~old_v);
    expect_rows("NO_SLOT, old version", r, old_v, r.src, r.dst, 1, 1'b1, DNB_ST_VALID);
    expect_table("NO_SLOT", 10'(id));
    check_shadows("NO_SLOT");
    check_free("NO_SLOT");

    svc(OP_UNPIN, 10'(id), old_v, 1'b0, any_field(), any_field(), res);
    if (res.status != DNB_CS_OK) fail($sformatf("rollback UNPIN: status %0d", res.status));
    expect_rows("rollback UNPIN", r, old_v, r.src, r.dst, 0, 0, DNB_ST_VALID);
    check_shadows("rollback UNPIN");

    // A PLACE that fits, then its rollback: RETIRE of the new version
    place(10'(id), 1'b0, range_field(20, 23), any_field(), res);
    if (res.status != DNB_CS_OK || res.entries != 1) fail($sformatf("PLACE of one entry: status %0d", res.status));
    m_pend_version[id] = ~old_v;
    m_pend_src[id] = range_field(20, 23);
    m_pend_dst[id] = any_field();
    m_pend_count[id] = 1;
    expect_table("PLACE before rollback", 10'(id));
    svc(OP_RETIRE, 10'(id), ~old_v, 1'b0, any_field(), any_field(), res);
    svc(OP_UNPIN, 10'(id), old_v, 1'b0, any_field(), any_field(), res);
    expect_no_rows("rollback RETIRE", 10'(id), ~old_v);
    expect_rows("rollback", r, old_v, r.src, r.dst, 0, 0, DNB_ST_VALID);
    expect_upd("rollback", -1, 0);
  endtask

  // Rule updates of the ring commands, and none for a refused one
  task automatic scenario_updates();
    rule_t r;
    cmd_res_t res;
    $display("scenario: rule updates of INSERT, MODIFY and DELETE");
    r = new_rule(DNB_PROF_IPV4, 500, 7, 32'h0A0B_0C0D);
    command(DNB_CMD_INSERT, r);
    send(DNB_CMD_INSERT, r, res);
    if (res.status != DNB_CS_EXISTS) fail("second INSERT not refused with EXISTS");
    expect_upd("refused INSERT", -1, 0);
    r.src = coded_field(0, 1, 4, 5000, 5999);
    command(DNB_CMD_MODIFY, r);
    r.src = any_field();
    r.dst = coded_field(1, 1, 2, 22, 22);
    command(DNB_CMD_MODIFY, r);
    r.dst = range_field(7, 9);
    command(DNB_CMD_MODIFY, r);
    command(DNB_CMD_DELETE, r);
    send(DNB_CMD_DELETE, r, res);
    if (res.status != DNB_CS_NOT_FOUND) fail("second DELETE not refused with NOT_FOUND");
    expect_upd("refused DELETE", -1, 0);
  endtask

  // Rows of a rule and version, counted by their phase bit
  function automatic void count_pinned(bit [9:0] id, bit version, bit phase, output int pinned,
                                       output int unpinned);
    pinned = 0;
    unpinned = 0;
    for (int row = 0; row < ENTRIES; row++) begin
      if (state_of(row) == DNB_ST_FREE || rule_of(row) != id || ta_row_version[row] != version) continue;
      if (!row_mask[row][0] && row_value[row][0] == phase) pinned++;
      else if (row_mask[row][0] && !row_value[row][0]) unpinned++;
    end
  endfunction

  task automatic corrupt_shadow(int row);
    u_ss.g_lane[0].u_ram.mem[row] = u_ss.g_lane[0].u_ram.mem[row] ^ 64'h5;
  endtask

  // Unusable words: shadow words on PLACE and UNPIN, the action word on
  // PLACE and the rule table word on SETTLE and PLACE
  task automatic scenario_bad_words();
    rule_t r;
    svc_res_t res;
    int id = 700;
    int rows[$];
    int pinned, unpinned;
    bit v;
    $display("scenario: uncorrectable shadow, action and rule table words");
    r = new_rule(DNB_PROF_IPV4, id, 70, 32'h0D00_0001);
    r.src = range_field(8, 11);
    r.dst = range_field(100, 115);
    command(DNB_CMD_INSERT, r);
    v = m_version[id];
    for (int row = 0; row < ENTRIES; row++) begin
      if (state_of(row) != DNB_ST_FREE && rule_of(row) == id) rows.push_back(row);
    end
    if (rows.size() != 3) fail($sformatf("rule %0d holds %0d rows, three expected", id, rows.size()));

    // Last row's shadow word: PLACE pins the rows before it and stops
    // without new entries
    corrupt_shadow(rows[2]);
    place(10'(id), 1'b1, range_field(30, 31), any_field(), res);
    if (res.status != DNB_CS_UNCORRECTABLE || res.hard_fault) fail($sformatf("PLACE over a bad shadow word: status %0d", res.status));
    if (mon_new_writes != 0 || mon_old_writes != 2 || mon_commits != 0) begin
      fail($sformatf("PLACE over a bad shadow word: %0d new entries, %0d rewrites, %0d commits", mon_new_writes,
                     mon_old_writes, mon_commits));
    end
    expect_no_rows("PLACE over a bad shadow word", 10'(id), ~v);
    expect_table("PLACE over a bad shadow word", 10'(id));
    snapshot();
    count_pinned(10'(id), v, 1'b1, pinned, unpinned);
    if (pinned != 2 || unpinned != 1) fail($sformatf("PLACE over a bad shadow word: %0d rows pinned, %0d not", pinned, unpinned));

    // UNPIN skips that row and rewrites the others
    svc(OP_UNPIN, 10'(id), v, 1'b0, any_field(), any_field(), res);
    if (res.status != DNB_CS_UNCORRECTABLE || res.hard_fault) fail($sformatf("UNPIN over a bad shadow word: status %0d", res.status));
    expect_rows("UNPIN over a bad shadow word", r, v, r.src, r.dst, 0, 0, DNB_ST_VALID);
    corrupt_shadow(rows[2]);

    // First row's shadow word bad after a PLACE and its rollback RETIRE:
    // that row stays pinned, the others are released
    place(10'(id), 1'b0, range_field(30, 31), any_field(), res);
    if (res.status != DNB_CS_OK) fail($sformatf("PLACE: status %0d", res.status));
    svc(OP_RETIRE, 10'(id), ~v, 1'b0, any_field(), any_field(), res);
    corrupt_shadow(rows[0]);
    svc(OP_UNPIN, 10'(id), v, 1'b0, any_field(), any_field(), res);
    if (res.status != DNB_CS_UNCORRECTABLE) fail($sformatf("UNPIN over a bad first word: status %0d", res.status));
    snapshot();
    count_pinned(10'(id), v, 1'b0, pinned, unpinned);
    if (pinned != 1 || unpinned != 2) fail($sformatf("UNPIN over a bad first word: %0d rows pinned, %0d released", pinned, unpinned));
    corrupt_shadow(rows[0]);
    svc(OP_UNPIN, 10'(id), v, 1'b0, any_field(), any_field(), res);
    if (res.status != DNB_CS_OK) fail($sformatf("UNPIN after the word was restored: status %0d", res.status));
    expect_rows("UNPIN after the word was restored", r, v, r.src, r.dst, 0, 0, DNB_ST_VALID);
    m_pend_version[id] = ~v;
    m_pend_src[id] = range_field(30, 31);
    m_pend_dst[id] = any_field();
    m_pend_count[id] = 1;
    expect_table("PLACE and rollback", 10'(id));
    check_shadows("bad shadow words");

    // Action word: the new entries are retired, the old ones stay pinned
    u_as.u_ram.mem[{v, 10'(id)}] = u_as.u_ram.mem[{v, 10'(id)}] ^ 39'h3;
    place(10'(id), 1'b1, range_field(40, 47), any_field(), res);
    if (res.status != DNB_CS_UNCORRECTABLE || res.hard_fault) fail($sformatf("PLACE over a bad action word: status %0d", res.status));
    if (mon_new_writes != 1 || mon_retires != 1 || mon_commits != 0) begin
      fail($sformatf("PLACE over a bad action word: %0d new entries, %0d retires, %0d commits", mon_new_writes,
                     mon_retires, mon_commits));
    end
    expect_no_rows("PLACE over a bad action word", 10'(id), ~v);
    expect_rows("PLACE over a bad action word", r, v, r.src, r.dst, 1, 1'b1, DNB_ST_VALID);
    expect_table("PLACE over a bad action word", 10'(id));
    svc(OP_UNPIN, 10'(id), v, 1'b0, any_field(), any_field(), res);
    if (res.status != DNB_CS_OK) fail("UNPIN after a bad action word");

    // Rule table word
    u_rt.u_ram.mem[id] = u_rt.u_ram.mem[id] ^ 128'h6;
    svc(OP_SETTLE, 10'(id), 1'b0, 1'b0, any_field(), any_field(), res);
    if (res.status != DNB_CS_UNCORRECTABLE) fail($sformatf("SETTLE of a bad word: status %0d", res.status));
    expect_upd("SETTLE of a bad word", -1, 0);
    place(10'(id), 1'b0, range_field(30, 31), any_field(), res);
    if (res.status != DNB_CS_UNCORRECTABLE) fail($sformatf("PLACE of a bad word: status %0d", res.status));
    if (mon_new_writes + mon_old_writes + mon_commits + mon_retires != 0) fail("PLACE of a bad rule table word changed rows");
    expect_rows("PLACE of a bad word", r, v, r.src, r.dst, 0, 0, DNB_ST_VALID);
    u_rt.u_ram.mem[id] = u_rt.u_ram.mem[id] ^ 128'h6;
    expect_table("rule table word restored", 10'(id));
  endtask

  // Row faults while rows are rewritten in place: repaired and waited for,
  // or a hard fault that ends the operation
  task automatic scenario_faults();
    rule_t r, other;
    svc_res_t res;
    int id = 800;
    int other_row = -1;
    bit v;
    $display("scenario: row faults during UNPIN");
    other = new_rule(DNB_PROF_IPV4, 801, 9, 32'h0E00_0002);
    command(DNB_CMD_INSERT, other);
    r = new_rule(DNB_PROF_IPV6, id, 80, 32'h0E00_0001);
    r.dst = range_field(5, 12);
    command(DNB_CMD_INSERT, r);
    v = m_version[id];
    for (int row = 0; row < ENTRIES && other_row < 0; row++) begin
      if (state_of(row) != DNB_ST_FREE && rule_of(row) == 801) other_row = row;
    end

    place(10'(id), 1'b0, range_field(1, 2), range_field(5, 12), res);
    if (res.status != DNB_CS_OK) fail($sformatf("IPv6 PLACE: status %0d", res.status));
    svc(OP_RETIRE, 10'(id), v, 1'b0, any_field(), any_field(), res);

    repairs = 0;
    repair_wait_seen = 0;
    upset(other_row, 40);
    svc(OP_UNPIN, 10'(id), ~v, 1'b0, any_field(), any_field(), res);
    if (res.status != DNB_CS_OK || repairs == 0 || repair_wait_seen == 0) begin
      fail($sformatf("UNPIN with a row in error: status %0d, %0d repairs", res.status, repairs));
    end
    expect_rows("UNPIN with a row in error", r, ~v, range_field(1, 2), range_field(5, 12), 0, 0, DNB_ST_VALID);

    // Hard fault: no repair, the operation ends after the wait
    repair_enable = 1'b0;
    upset(other_row, 41);
    svc(OP_UNPIN, 10'(id), ~v, 1'b0, any_field(), any_field(), res);
    if (res.status != DNB_CS_UNCORRECTABLE || !res.hard_fault) begin
      fail($sformatf("UNPIN at a hard fault: status %0d, hard fault %0d", res.status, res.hard_fault));
    end
    svc(OP_RETIRE, 10'(id), ~v, 1'b0, any_field(), any_field(), res);
    if (res.status != DNB_CS_UNCORRECTABLE || !res.hard_fault) fail("RETIRE at a hard fault");
    upset(other_row, 41);
    repair_enable = 1'b1;
    repeat (20) @(posedge clk);
    if (ta_err_any) fail("row still in error after the upset was undone");
    svc(OP_RETIRE, 10'(id), ~v, 1'b0, any_field(), any_field(), res);
    if (res.status != DNB_CS_OK) fail("RETIRE after the fault cleared");
    expect_no_rows("RETIRE after the fault", 10'(id), ~v);

    // A row of another profile turns faulty once the new entries are
    // written, so the COMMIT never comes and the entries are freed row by row
    $display("scenario: hard fault before the commit of a PLACE");
    command(DNB_CMD_DELETE, r);
    command(DNB_CMD_INSERT, r);
    v = m_version[id];
    repair_enable = 1'b0;
    fork
      begin
        wait (mon_place && mon_new_writes == 8);
        upset(other_row, 43);
      end
    join_none
    place(10'(id), 1'b1, range_field(1, 2), range_field(5, 12), res);
    if (res.status != DNB_CS_UNCORRECTABLE || !res.hard_fault) begin
      fail($sformatf("PLACE at a hard fault: status %0d, hard fault %0d", res.status, res.hard_fault));
    end
    if (mon_new_writes != 8 || mon_commits != 0 || mon_purges != 8) begin
      fail($sformatf("PLACE at a hard fault: %0d new entries, %0d commits, %0d rows freed", mon_new_writes,
                     mon_commits, mon_purges));
    end
    expect_no_rows("PLACE at a hard fault", 10'(id), ~v);
    expect_rows("PLACE at a hard fault", r, v, r.src, r.dst, 1, 1'b1, DNB_ST_VALID);
    upset(other_row, 43);
    repair_enable = 1'b1;
    repeat (20) @(posedge clk);
    svc(OP_UNPIN, 10'(id), v, 1'b0, any_field(), any_field(), res);
    if (res.status != DNB_CS_OK) fail("UNPIN after the hard fault");
    expect_rows("UNPIN after the hard fault", r, v, r.src, r.dst, 0, 0, DNB_ST_VALID);
    check_shadows("faults");
  endtask

  // ===========================================================================
  // Main
  // ===========================================================================
  initial begin
    svc_res_t res;
    restart();

    scenario_updates();

    // IPv4: coded source, new code and layer, the destination unchanged
    scenario_reencode(DNB_PROF_IPV4, "IPv4 coded rule re-encoded to a new code and layer",
                      coded_field(0, 0, 3, 1000, 1999), range_field(80, 88),
                      coded_field(0, 1, 5, 1000, 2999), range_field(80, 88), 1'b0);

    // Expansion from one entry to six
    scenario_reencode(DNB_PROF_IPV4, "IPv4 rule from one entry to six",
                      any_field(), coded_field(1, 0, 7, 1, 14),
                      any_field(), range_field(1, 14), 1'b1);

    // IPv6 pairs, coded source to a range, destination range
    scenario_reencode(DNB_PROF_IPV6, "IPv6 pairs",
                      coded_field(0, 0, 12, 2000, 2047), range_field(3, 9),
                      range_field(2000, 2063), range_field(3, 9), 1'b1);

    // Egress, several entries to one coded entry
    scenario_reencode(DNB_PROF_EGRESS, "egress rule from several entries to one",
                      range_field(10, 20), any_field(),
                      coded_field(0, 0, 14, 10, 20), any_field(), 1'b0);

    scenario_no_slot();
    scenario_bad_words();
    scenario_faults();

    if (errors == 0) $display("TEST PASSED: tb_uesvc");
    else $error("TEST FAILED: tb_uesvc, %0d errors", errors);
    $finish;
  end

endmodule
