// =============================================================================
// tb_sc.sv : array scrubber unit testbench
// =============================================================================
module tb_sc_bench #(
    parameter int BANKS = 8,
    parameter int ROWS  = 16,
    parameter bit FULL  = 1'b1
) (
    output logic done
);

  `include "dnb_params.vh"
  `include "dnb_entry_defs.vh"
  `include "dnb_cmd_defs.vh"
  `include "dnb_regs.vh"

  localparam int ENTRIES = BANKS * ROWS;
  localparam int AW = $clog2(ENTRIES);
  localparam int KEY_W = DNB_KEY_W;
  localparam int LANES = DNB_SHADOW_LANES;
  localparam int LANE_D = DNB_SHADOW_LANE_D;
  localparam int LANE_W = DNB_SHADOW_LANE_W;
  localparam int SCRUB_SLOT = DNB_SCRUB_PERIOD * DNB_FRAME;
  localparam int PASS_BOUND = ENTRIES * SCRUB_SLOT;
  localparam int SPEC_BOUND = 128000;
  localparam int WATCHDOG = 4000000;

  // Upset fields
  localparam int F_VALUE = 0;
  localparam int F_MASK = 1;
  localparam int F_PRIORITY = 2;
  localparam int F_RULE_ID = 3;
  localparam int F_VERSION = 4;
  localparam int F_POISON = 5;
  localparam int F_PARITY = 6;
  localparam int F_STATE = 7;

  // ===========================================================================
  // Clock, reset and units
  // ===========================================================================
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  int cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // Engine requester
  logic ue_ms_req = 1'b0;
  logic [3:0] ue_ms_op = DNB_OP_NOP;
  logic [9:0] ue_ms_row = '0;
  logic [9:0] ue_ms_src_row = '0;
  logic ue_ms_pair = 1'b0;
  logic [319:0] ue_ms_value = '0;
  logic [319:0] ue_ms_mask = '0;
  logic [15:0] ue_ms_priority = '0;
  logic [9:0] ue_ms_rule_id = '0;
  logic ue_ms_version = 1'b0;
  logic ue_ms_poison = 1'b0;
  logic [2:0] ue_ms_state = DNB_ST_FREE;
  logic ms_ue_gnt;
  logic ms_ue_rsp_valid;

  // Host requester
  logic hu_ms_req = 1'b0;
  logic [3:0] hu_ms_op = DNB_OP_NOP;
  logic [9:0] hu_ms_row = '0;
  logic [319:0] hu_ms_value = '0;
  logic [319:0] hu_ms_mask = '0;
  logic [15:0] hu_ms_priority = '0;
  logic [9:0] hu_ms_rule_id = '0;
  logic hu_ms_version = 1'b0;
  logic hu_ms_poison = 1'b0;
  logic [2:0] hu_ms_state = DNB_ST_FREE;
  logic ms_hu_gnt;
  logic ms_hu_rsp_valid;

  // Scrubber requester
  logic sc_ms_req;
  logic [3:0] sc_ms_op;
  logic [AW-1:0] sc_ms_row;
  logic [AW-1:0] sc_ms_src_row;
  logic [319:0] sc_ms_value;
  logic [319:0] sc_ms_mask;
  logic [15:0] sc_ms_priority;
  logic [9:0] sc_ms_rule_id;
  logic sc_ms_version;
  logic sc_ms_poison;
  logic [2:0] sc_ms_state;
  logic [BANKS-1:0] sc_ms_bank_en;
  logic sc_ms_pair;
  logic ms_sc_gnt;
  logic ms_sc_rsp_valid;

  // Array port
  logic [3:0] ms_ta_op;
  logic [9:0] ms_ta_row;
  logic [9:0] ms_ta_src_row;
  logic [319:0] ms_ta_value;
  logic [319:0] ms_ta_mask;
  logic [15:0] ms_ta_priority;
  logic [9:0] ms_ta_rule_id;
  logic ms_ta_version;
  logic ms_ta_poison;
  logic [2:0] ms_ta_state;
  logic [7:0] ms_ta_bank_en_full;
  logic ms_ta_pair;
  logic [319:0] ms_ta_ovl_one;
  logic [319:0] ms_ta_ovl_zero;
  logic [BANKS-1:0] ms_ta_ovl_bank;
  logic [9:0] ms_slot_vec;
  logic ms_init_done;

  logic [ENTRIES-1:0] ta_hit_s3;
  logic ta_pair_s3;
  logic [ENTRIES*10-1:0] ta_row_rule_id;
  logic [ENTRIES-1:0] ta_row_version;
  logic [ENTRIES-1:0] ta_row_error;
  logic [ENTRIES-1:0] ta_row_fault;
  logic [ENTRIES-1:0] ta_row_free;
  logic [ENTRIES*3-1:0] ta_row_state;
  logic [BANKS-1:0] ta_bank_empty;
  logic ta_err_any;
  logic ta_rsp_valid;
  logic [KEY_W-1:0] ta_rd_value;
  logic [KEY_W-1:0] ta_rd_mask;
  logic [15:0] ta_rd_priority;
  logic [9:0] ta_rd_rule_id;
  logic ta_rd_version;
  logic ta_rd_poison;
  logic [2:0] ta_rd_state;
  logic ta_rd_parity_err;
  logic [ENTRIES-1:0] ta_ovl_hit;
  logic [ENTRIES-1:0] ta_ovl_prec;
  logic ta_ovl_err;

  // Shadow store ports
  logic ue_ss_req = 1'b0;
  logic ue_ss_we = 1'b0;
  logic [9:0] ue_ss_addr = '0;
  logic [346:0] ue_ss_wdata = '0;
  logic ss_ue_ack;
  logic ss_ue_rvalid;
  logic [346:0] ss_ue_rdata;
  logic ss_ue_corrected;
  logic ss_ue_uncorrectable;
  logic hu_ss_req = 1'b0;
  logic hu_ss_we = 1'b0;
  logic [9:0] hu_ss_addr = '0;
  logic [346:0] hu_ss_wdata = '0;
  logic ss_hu_ack;
  logic ss_hu_rvalid;
  logic [346:0] ss_hu_rdata;
  logic ss_hu_corrected;
  logic ss_hu_uncorrectable;
  logic sc_ss_req;
  logic sc_ss_we;
  logic [AW-1:0] sc_ss_addr;
  logic [346:0] sc_ss_wdata;
  logic ss_sc_ack;
  logic ss_sc_rvalid;
  logic [346:0] ss_sc_rdata;
  logic ss_sc_corrected;
  logic ss_sc_uncorrectable;
  logic ss_init_done;

  // Rule table, engine and events
  logic sc_rt_req;
  logic [9:0] sc_rt_addr;
  logic rt_sc_ack = 1'b0;
  logic rt_sc_rvalid = 1'b0;
  logic [119:0] rt_sc_rdata = '0;
  logic rt_sc_uncorrectable = 1'b0;
  logic ue_sc_cmd_active = 1'b0;
  logic [9:0] ue_sc_cmd_rule_id = '0;
  logic ue_sc_cmd_version = 1'b0;
  logic sc_ue_hard_fault;

  // Re-encode sequencer vectors, read by the scrubber's rule ID
  bit rs_listed[1024];
  bit rs_version[1024];
  logic [9:0] sc_rs_rule_id;
  logic rs_sc_listed;
  logic rs_sc_version;
  assign rs_sc_listed  = rs_listed[sc_rs_rule_id];
  assign rs_sc_version = rs_version[sc_rs_rule_id];
  logic sc_err_valid;
  logic [3:0] sc_err_source;
  logic [1:0] sc_err_kind;
  logic [15:0] sc_err_location;
  logic [15:0] sc_err_info;
  logic [DNB_SHADOW_LANES-1:0] ss_err_lanes;

  dnb_ms_sched #(
      .BANKS(BANKS),
      .ROWS (ROWS),
      .KEY_W(KEY_W)
  ) u_sched (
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
      .ue_ms_bank_en  ({BANKS{1'b0}}),
      .ue_ms_pair     (ue_ms_pair),
      .ms_ue_gnt      (ms_ue_gnt),
      .ms_ue_rsp_valid(ms_ue_rsp_valid),
      .sc_ms_req      (sc_ms_req),
      .sc_ms_op       (sc_ms_op),
      .sc_ms_row      (10'(sc_ms_row)),
      .sc_ms_src_row  (10'(sc_ms_src_row)),
      .sc_ms_value    (sc_ms_value),
      .sc_ms_mask     (sc_ms_mask),
      .sc_ms_priority (sc_ms_priority),
      .sc_ms_rule_id  (sc_ms_rule_id),
      .sc_ms_version  (sc_ms_version),
      .sc_ms_poison   (sc_ms_poison),
      .sc_ms_state    (sc_ms_state),
      .sc_ms_bank_en  (sc_ms_bank_en),
      .sc_ms_pair     (sc_ms_pair),
      .ms_sc_gnt      (ms_sc_gnt),
      .ms_sc_rsp_valid(ms_sc_rsp_valid),
      .hu_ms_req      (hu_ms_req),
      .hu_ms_op       (hu_ms_op),
      .hu_ms_row      (hu_ms_row),
      .hu_ms_src_row  (hu_ms_row),
      .hu_ms_value    (hu_ms_value),
      .hu_ms_mask     (hu_ms_mask),
      .hu_ms_priority (hu_ms_priority),
      .hu_ms_rule_id  (hu_ms_rule_id),
      .hu_ms_version  (hu_ms_version),
      .hu_ms_poison   (hu_ms_poison),
      .hu_ms_state    (hu_ms_state),
      .hu_ms_bank_en  ({BANKS{1'b0}}),
      .hu_ms_pair     (1'b0),
      .ms_hu_gnt      (ms_hu_gnt),
      .ms_hu_rsp_valid(ms_hu_rsp_valid),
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
      .ms_ta_bank_en  (ms_ta_bank_en_full[BANKS-1:0]),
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

  dnb_ta_array #(
      .BANKS(BANKS),
      .ROWS (ROWS),
      .KEY_W(KEY_W)
  ) u_array (
      .clk             (clk),
      .rst_n           (rst_n),
      .kb_ta_key_s2    ({(BANKS * KEY_W) {1'b0}}),
      .kb_ta_bank_en_s2({BANKS{1'b0}}),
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
      .ms_ta_row       (ms_ta_row[AW-1:0]),
      .ms_ta_src_row   (ms_ta_src_row[AW-1:0]),
      .ms_ta_value     (ms_ta_value),
      .ms_ta_mask      (ms_ta_mask),
      .ms_ta_priority  (ms_ta_priority),
      .ms_ta_rule_id   (ms_ta_rule_id),
      .ms_ta_version   (ms_ta_version),
      .ms_ta_poison    (ms_ta_poison),
      .ms_ta_state     (ms_ta_state),
      .ms_ta_bank_en   (ms_ta_bank_en_full[BANKS-1:0]),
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

  dnb_ss_store #(
      .WORDS(ENTRIES)
  ) u_ss (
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
      .sc_ss_we           (sc_ss_we),
      .sc_ss_addr         (10'(sc_ss_addr)),
      .sc_ss_wdata        (sc_ss_wdata),
      .ss_sc_ack          (ss_sc_ack),
      .ss_sc_rvalid       (ss_sc_rvalid),
      .ss_sc_rdata        (ss_sc_rdata),
      .ss_sc_corrected    (ss_sc_corrected),
      .ss_sc_uncorrectable(ss_sc_uncorrectable),
      .hu_ss_req          (hu_ss_req),
      .hu_ss_we           (hu_ss_we),
      .hu_ss_addr         (hu_ss_addr),
      .hu_ss_wdata        (hu_ss_wdata),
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
      .ss_err_lanes       (ss_err_lanes)
  );

  dnb_sc_scrub #(
      .BANKS(BANKS),
      .ROWS (ROWS)
  ) u_sc (
      .clk                (clk),
      .rst_n              (rst_n),
      .ms_init_done       (ms_init_done),
      .sc_ms_req          (sc_ms_req),
      .sc_ms_op           (sc_ms_op),
      .sc_ms_row          (sc_ms_row),
      .sc_ms_src_row      (sc_ms_src_row),
      .sc_ms_value        (sc_ms_value),
      .sc_ms_mask         (sc_ms_mask),
      .sc_ms_priority     (sc_ms_priority),
      .sc_ms_rule_id      (sc_ms_rule_id),
      .sc_ms_version      (sc_ms_version),
      .sc_ms_poison       (sc_ms_poison),
      .sc_ms_state        (sc_ms_state),
      .sc_ms_bank_en      (sc_ms_bank_en),
      .sc_ms_pair         (sc_ms_pair),
      .ms_sc_gnt          (ms_sc_gnt),
      .ms_sc_rsp_valid    (ms_sc_rsp_valid),
      .ms_ta_op           (ms_ta_op),
      .ms_ta_row          (ms_ta_row[AW-1:0]),
      .ms_ta_src_row      (ms_ta_src_row[AW-1:0]),
      .ms_ta_rule_id      (ms_ta_rule_id),
      .ms_ta_version      (ms_ta_version),
      .ms_ta_poison       (ms_ta_poison),
      .ms_ta_state        (ms_ta_state),
      .ms_ta_pair         (ms_ta_pair),
      .ta_rd_value        (ta_rd_value),
      .ta_rd_mask         (ta_rd_mask),
      .ta_rd_priority     (ta_rd_priority),
      .ta_rd_rule_id      (ta_rd_rule_id),
      .ta_rd_version      (ta_rd_version),
      .ta_rd_poison       (ta_rd_poison),
      .ta_rd_state        (ta_rd_state),
      .ta_rd_parity_err   (ta_rd_parity_err),
      .ta_row_rule_id     (ta_row_rule_id),
      .ta_row_version     (ta_row_version),
      .ta_row_error       (ta_row_error),
      .ta_err_any         (ta_err_any),
      .ta_row_fault       (ta_row_fault),
      .ta_row_state       (ta_row_state),
      .sc_ss_req          (sc_ss_req),
      .sc_ss_we           (sc_ss_we),
      .sc_ss_addr         (sc_ss_addr),
      .sc_ss_wdata        (sc_ss_wdata),
      .ss_sc_ack          (ss_sc_ack),
      .ss_sc_rvalid       (ss_sc_rvalid),
      .ss_sc_rdata        (ss_sc_rdata),
      .ss_sc_corrected    (ss_sc_corrected),
      .ss_sc_uncorrectable(ss_sc_uncorrectable),
      .ss_err_lanes       (ss_err_lanes),
      .ss_ue_ack          (ss_ue_ack),
      .ue_ss_we           (ue_ss_we),
      .ue_ss_addr         (ue_ss_addr[AW-1:0]),
      .ss_hu_ack          (ss_hu_ack),
      .hu_ss_we           (hu_ss_we),
      .hu_ss_addr         (hu_ss_addr[AW-1:0]),
      .sc_rt_req          (sc_rt_req),
      .sc_rt_addr         (sc_rt_addr),
      .rt_sc_ack          (rt_sc_ack),
      .rt_sc_rvalid       (rt_sc_rvalid),
      .rt_sc_rdata        (rt_sc_rdata),
      .rt_sc_uncorrectable(rt_sc_uncorrectable),
      .ue_sc_cmd_active   (ue_sc_cmd_active),
      .ue_sc_cmd_rule_id  (ue_sc_cmd_rule_id),
      .ue_sc_cmd_version  (ue_sc_cmd_version),
      .sc_ue_hard_fault   (sc_ue_hard_fault),
      .sc_rs_rule_id      (sc_rs_rule_id),
      .rs_sc_listed       (rs_sc_listed),
      .rs_sc_version      (rs_sc_version),
      .sc_err_valid       (sc_err_valid),
      .sc_err_source      (sc_err_source),
      .sc_err_kind        (sc_err_kind),
      .sc_err_location    (sc_err_location),
      .sc_err_info        (sc_err_info)
  );

  // ===========================================================================
  // Bench model
  // ===========================================================================
  logic [KEY_W-1:0] m_value[ENTRIES];
  logic [KEY_W-1:0] m_mask[ENTRIES];
  logic [15:0] m_priority[ENTRIES];
  logic [9:0] m_rule_id[ENTRIES];
  logic m_version[ENTRIES];
  logic m_poison[ENTRIES];
  logic [2:0] m_state[ENTRIES];
  bit m_stale_ok[ENTRIES];

  // Rule table model
  bit rt_in_use[1024];
  bit rt_version[1024];
  bit rt_bad[1024];

  int errors = 0;
  int checks = 0;
  int max_latency = 0;
  int max_repair_latency = 0;
  int pass_cycles = 0;
  int idle_pass_cycles = 0;

  task automatic fail(string what);
    errors++;
    $error("%m: %s (cycle %0d)", what, cycle);
  endtask

  task automatic model_clear();
    for (int e = 0; e < ENTRIES; e++) begin
      m_value[e]    = '0;
      m_mask[e]     = '0;
      m_priority[e] = '0;
      m_rule_id[e]  = '0;
      m_version[e]  = 1'b0;
      m_poison[e]   = 1'b0;
      m_state[e]    = DNB_ST_FREE;
      m_stale_ok[e] = 1'b0;
    end
  endtask

  function automatic logic [346:0] model_word(int e);
    return {m_version[e], m_rule_id[e], m_priority[e], m_mask[e], m_value[e]};
  endfunction

  // Broadcasts as the rule management rules give them
  task automatic model_broadcast(logic [3:0] op, logic [9:0] rule_id, logic version);
    for (int e = 0; e < ENTRIES; e++) begin
      if (m_rule_id[e] == rule_id && !m_poison[e]) begin
        logic same = m_version[e] == version;
        if ((op == DNB_OP_COMMIT || op == DNB_OP_SWAP) && same && m_state[e] == DNB_ST_PENDING)
          m_state[e] = DNB_ST_VALID;
        else if (((op == DNB_OP_RETIRE && same) || (op == DNB_OP_SWAP && !same))
                 && (m_state[e] == DNB_ST_PENDING || m_state[e] == DNB_ST_VALID))
          m_state[e] = DNB_ST_FREE;
      end
    end
  endtask

  // ===========================================================================
  // Array and SRAM access by hierarchical reference
  // ===========================================================================
  logic [KEY_W-1:0] a_value[ENTRIES];
  logic [KEY_W-1:0] a_mask[ENTRIES];
  logic [15:0] a_priority[ENTRIES];
  logic [9:0] a_rule_id[ENTRIES];
  logic a_version[ENTRIES];
  logic a_poison[ENTRIES];
  logic a_parity[ENTRIES];
  logic [2:0] a_state[ENTRIES];
  logic [LANE_W-1:0] s_raw[ENTRIES][LANES];

  for (genvar gb = 0; gb < BANKS; gb++) begin : g_peek_bank
    for (genvar gr = 0; gr < ROWS; gr++) begin : g_peek_row
      assign a_value[gb*ROWS+gr]    = u_array.g_bank[gb].u_bank.ta_value_q[gr];
      assign a_mask[gb*ROWS+gr]     = u_array.g_bank[gb].u_bank.ta_mask_q[gr];
      assign a_priority[gb*ROWS+gr] = u_array.g_bank[gb].u_bank.ta_priority_q[gr];
      assign a_rule_id[gb*ROWS+gr]  = u_array.g_bank[gb].u_bank.ta_rule_id_q[gr];
      assign a_version[gb*ROWS+gr]  = u_array.g_bank[gb].u_bank.ta_version_q[gr];
      assign a_poison[gb*ROWS+gr]   = u_array.g_bank[gb].u_bank.ta_poison_q[gr];
      assign a_parity[gb*ROWS+gr]   = u_array.g_bank[gb].u_bank.ta_parity_q[gr];
      assign a_state[gb*ROWS+gr]    = u_array.g_bank[gb].u_bank.ta_state_q[gr];
    end
  end

  for (genvar gl = 0; gl < LANES; gl++) begin : g_peek_lane
    for (genvar gw = 0; gw < ENTRIES; gw++) begin : g_peek_word
      assign s_raw[gw][gl] = u_ss.g_lane[gl].u_ram.mem[gw];
    end
  end

  // Row upsets
  event flip_event;
  int   flip_bank;
  int   flip_row;
  int   flip_field;
  int   flip_bit;

  for (genvar gb = 0; gb < BANKS; gb++) begin : g_flip
    always @(flip_event) begin
      if (flip_bank == gb) begin
        case (flip_field)
          F_VALUE:
          u_array.g_bank[gb].u_bank.ta_value_q[flip_row][flip_bit] =
              ~u_array.g_bank[gb].u_bank.ta_value_q[flip_row][flip_bit];
          F_MASK:
          u_array.g_bank[gb].u_bank.ta_mask_q[flip_row][flip_bit] =
              ~u_array.g_bank[gb].u_bank.ta_mask_q[flip_row][flip_bit];
          F_PRIORITY:
          u_array.g_bank[gb].u_bank.ta_priority_q[flip_row][flip_bit] =
              ~u_array.g_bank[gb].u_bank.ta_priority_q[flip_row][flip_bit];
          F_RULE_ID:
          u_array.g_bank[gb].u_bank.ta_rule_id_q[flip_row][flip_bit] =
              ~u_array.g_bank[gb].u_bank.ta_rule_id_q[flip_row][flip_bit];
          F_VERSION:
          u_array.g_bank[gb].u_bank.ta_version_q[flip_row] =
              ~u_array.g_bank[gb].u_bank.ta_version_q[flip_row];
          F_POISON:
          u_array.g_bank[gb].u_bank.ta_poison_q[flip_row] =
              ~u_array.g_bank[gb].u_bank.ta_poison_q[flip_row];
          F_PARITY:
          u_array.g_bank[gb].u_bank.ta_parity_q[flip_row] =
              ~u_array.g_bank[gb].u_bank.ta_parity_q[flip_row];
          default:
          u_array.g_bank[gb].u_bank.ta_state_q[flip_row][flip_bit] =
              ~u_array.g_bank[gb].u_bank.ta_state_q[flip_row][flip_bit];
        endcase
      end
    end
  end

  // Shadow word upsets
  event sflip_event;
  int   sflip_lane;
  int   sflip_word;
  int   sflip_bit;

  for (genvar gl = 0; gl < LANES; gl++) begin : g_sflip
    always @(sflip_event) begin
      if (sflip_lane == gl) begin
        u_ss.g_lane[gl].u_ram.mem[sflip_word][sflip_bit] =
            ~u_ss.g_lane[gl].u_ram.mem[sflip_word][sflip_bit];
      end
    end
  end

  // Upsets are applied between edges
  task automatic flip(int e, int field, int bit_index);
    @(negedge clk);
    flip_bank  = e / ROWS;
    flip_row   = e % ROWS;
    flip_field = field;
    flip_bit   = bit_index;
    ->flip_event;
    #1;
  endtask

  task automatic shadow_flip(int e, int lane, int bit_index);
    @(negedge clk);
    sflip_lane = lane;
    sflip_word = e;
    sflip_bit  = bit_index;
    ->sflip_event;
    #1;
  endtask

  function automatic logic row_parity_bad(int e);
    return ^{a_value[e], a_mask[e], a_priority[e], a_rule_id[e], a_version[e], a_poison[e],
             a_parity[e]};
  endfunction

  // The row as written: state, contents, poison and good parity
  function automatic logic row_restored(int e);
    if (a_state[e] !== m_state[e] || row_parity_bad(e) !== 1'b0) return 1'b0;
    if (m_stale_ok[e] && m_state[e] == DNB_ST_FREE) return 1'b1;
    return a_value[e] === m_value[e] && a_mask[e] === m_mask[e]
        && a_priority[e] === m_priority[e] && a_rule_id[e] === m_rule_id[e]
        && a_version[e] === m_version[e] && a_poison[e] === m_poison[e];
  endfunction

  // ===========================================================================
  // Event log
  // ===========================================================================
  typedef struct {
    int cycle;
    logic [3:0] source;
    logic [1:0] kind;
    int location;
  } event_t;
  event_t events[$];

  always @(posedge clk) begin
    if (rst_n && sc_err_valid) begin
      events.push_back('{cycle, sc_err_source, sc_err_kind, int'(sc_err_location)});
    end
  end

  function automatic int count_events(int location, logic [3:0] source, logic [1:0] kind,
                                      int since);
    int n = 0;
    foreach (events[i]) begin
      if (events[i].cycle >= since && events[i].location == location
          && events[i].source == source && events[i].kind == kind)
        n++;
    end
    return n;
  endfunction

  function automatic int count_all(int since);
    int n = 0;
    foreach (events[i]) if (events[i].cycle >= since) n++;
    return n;
  endfunction

  task automatic expect_events(string what, int location, logic [3:0] source, logic [1:0] kind,
                               int since, int expected);
    int n = count_events(location, source, kind, since);
    checks++;
    if (n != expected)
      fail($sformatf(
           "%s: %0d events of source %0d kind %0d at row %0d, expected %0d",
           what,
           n,
           source,
           kind,
           location,
           expected
           ));
  endtask

  // Scrubber row writes as granted
  typedef struct {
    int cycle;
    int row;
    logic [2:0] state;
  } write_t;
  write_t scrub_writes[$];

  always @(posedge clk) begin
    if (rst_n && ms_sc_gnt && (sc_ms_op == DNB_OP_WRITE || sc_ms_op == DNB_OP_STATE)) begin
      scrub_writes.push_back('{cycle, int'(sc_ms_row), sc_ms_state});
    end
  end

  // Every scrubber grant, and the engine MOVE grants with the row whose
  // correction was queued at that time
  typedef struct {
    int cycle;
    int row;
    logic [3:0] op;
  } grant_t;
  grant_t scrub_grants[$];
  int move_grant_cycle = 0;
  int move_queued_row = -1;

  always @(posedge clk) begin
    if (rst_n && ms_sc_gnt) begin
      scrub_grants.push_back('{cycle, int'(sc_ms_row), sc_ms_op});
    end
    if (rst_n && ms_ue_gnt && ue_ms_op == DNB_OP_MOVE) begin
      move_grant_cycle <= cycle;
      move_queued_row  <= (u_sc.seq_state == 3'd6 && u_sc.ms_req_q) ? int'(u_sc.item_row) : -1;
    end
  end

  // ===========================================================================
  // Rule table responder
  // ===========================================================================
  initial begin
    forever begin
      @(negedge clk);
      rt_sc_rvalid = 1'b0;
      rt_sc_ack = 1'b0;
      if (rst_n && sc_rt_req) begin
        int address;
        address = sc_rt_addr;
        repeat ($urandom_range(2)) @(negedge clk);
        rt_sc_ack = 1'b1;
        @(negedge clk);
        rt_sc_ack = 1'b0;
        @(negedge clk);
        rt_sc_rdata = '0;
        rt_sc_rdata[DNB_RT_IN_USE] = rt_in_use[address];
        rt_sc_rdata[DNB_RT_VERSION] = rt_version[address];
        rt_sc_rdata[DNB_RT_PROFILE+:2] = 2'($urandom);
        rt_sc_uncorrectable = rt_bad[address];
        rt_sc_rvalid = 1'b1;
      end
    end
  end

  // ===========================================================================
  // Engine: queued operations and filler overlaps
  // ===========================================================================
  typedef struct {
    logic [3:0] op;
    int row;
    int src_row;
    bit pair;
    logic [319:0] value;
    logic [319:0] mask;
    logic [15:0] row_priority;
    logic [9:0] rule_id;
    logic version;
    logic [2:0] state;
  } engine_op_t;
  engine_op_t engine_queue[$];
  bit engine_busy = 1'b0;
  int engine_done = 0;
  int engine_commit_cycle = 0;

  // A broadcast slot with a row in error, which the array holds
  logic bcast_held;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) bcast_held <= 1'b0;
    else bcast_held <= ms_ta_op inside {DNB_OP_COMMIT, DNB_OP_RETIRE, DNB_OP_SWAP} && ta_err_any;
  end

  // Rows of an operation: the row itself, or both rows of its pair
  function automatic int pair_row(int e, int half);
    return ((e / ROWS) & ~1) * ROWS + half * ROWS + e % ROWS;
  endfunction

  task automatic model_apply(engine_op_t item);
    int halves = item.pair ? 2 : 1;
    if (item.op inside {DNB_OP_COMMIT, DNB_OP_RETIRE, DNB_OP_SWAP}) begin
      model_broadcast(item.op, item.rule_id, item.version);
      return;
    end
    for (int half = 0; half < halves; half++) begin
      int dst = item.pair ? pair_row(item.row, half) : item.row;
      if (item.op == DNB_OP_MOVE) begin
        int src = item.pair ? pair_row(item.src_row, half) : item.src_row;
        m_state[src] = DNB_ST_FREE;
      end
      if (item.op inside {DNB_OP_WRITE, DNB_OP_MOVE}) begin
        m_value[dst]    = item.value[half*KEY_W+:KEY_W];
        m_mask[dst]     = item.mask[half*KEY_W+:KEY_W];
        m_priority[dst] = item.row_priority;
        m_rule_id[dst]  = item.rule_id;
        m_version[dst]  = item.version;
        m_poison[dst]   = 1'b0;
        m_stale_ok[dst] = 1'b0;
      end
      if (item.op inside {DNB_OP_WRITE, DNB_OP_STATE}) m_state[dst] = item.state;
      else if (item.op == DNB_OP_MOVE) m_state[dst] = DNB_ST_VALID;
    end
  endtask

  initial begin
    forever begin
      @(negedge clk);
      if (!rst_n) begin
        ue_ms_req = 1'b0;
      end else if (engine_queue.size() != 0 || engine_busy) begin
        bit real_op;
        engine_op_t item;
        real_op = engine_queue.size() != 0;
        if (real_op) item = engine_queue.pop_front();
        else item = '{DNB_OP_OVERLAP, 0, 0, 1'b0, '0, '0, '0, 10'd0, 1'b0, DNB_ST_FREE};
        // Broadcasts wait for rows in error to be repaired, and one held in
        // its slot by a row error is repeated, as the engine does
        do begin
          if (item.op inside {DNB_OP_COMMIT, DNB_OP_RETIRE, DNB_OP_SWAP}) begin
            while (ta_err_any) @(negedge clk);
          end
          ue_ms_op       = item.op;
          ue_ms_row      = 10'(item.row);
          ue_ms_src_row  = 10'(item.src_row);
          ue_ms_pair     = item.pair;
          ue_ms_value    = item.value;
          ue_ms_mask     = item.mask;
          ue_ms_priority = item.row_priority;
          ue_ms_rule_id  = item.rule_id;
          ue_ms_version  = item.version;
          ue_ms_state    = item.state;
          ue_ms_req      = 1'b1;
          while (!(ms_ue_gnt && rst_n)) @(negedge clk);
          @(negedge clk);
          ue_ms_req = 1'b0;
          if (item.op inside {DNB_OP_COMMIT, DNB_OP_RETIRE, DNB_OP_SWAP}) begin
            @(posedge clk);
            #1;
          end
        end while (item.op inside {DNB_OP_COMMIT, DNB_OP_RETIRE, DNB_OP_SWAP} && bcast_held);
        if (real_op) begin
          if (item.op inside {DNB_OP_COMMIT, DNB_OP_RETIRE, DNB_OP_SWAP}) begin
            engine_commit_cycle = cycle;
          end
          model_apply(item);
          engine_done++;
        end
      end else begin
        ue_ms_req = 1'b0;
      end
    end
  end

  task automatic engine_run(engine_op_t item);
    int target = engine_done + 1;
    engine_queue.push_back(item);
    wait (engine_done >= target);
  endtask

  task automatic engine_issue(logic [3:0] op, logic [9:0] rule_id, logic version);
    engine_run('{op, 0, 0, 1'b0, '0, '0, '0, rule_id, version, DNB_ST_FREE});
  endtask

  // Engine shadow write, made before the row write that it belongs to
  task automatic engine_shadow(int e, logic [346:0] word);
    @(negedge clk);
    ue_ss_addr  = 10'(e);
    ue_ss_wdata = word;
    ue_ss_we    = 1'b1;
    ue_ss_req   = 1'b1;
    while (!ss_ue_ack) @(negedge clk);
    @(negedge clk);
    ue_ss_req = 1'b0;
    ue_ss_we  = 1'b0;
  endtask

  // Engine slot grants, and scrubber and engine shadow accesses as accepted
  grant_t engine_grants[$];
  grant_t contested_grants[$];
  typedef struct {
    int cycle;
    int row;
  } shadow_write_t;
  shadow_write_t scrub_shadow_writes[$];
  shadow_write_t engine_shadow_writes[$];
  int scrub_shadow_reads[$];

  always @(posedge clk) begin
    if (rst_n && ms_ue_gnt) engine_grants.push_back('{cycle, int'(ue_ms_row), ue_ms_op});
    if (rst_n && ms_ue_gnt && sc_ms_req && sc_ms_op inside {DNB_OP_WRITE, DNB_OP_STATE})
      contested_grants.push_back('{cycle, int'(sc_ms_row), ue_ms_op});
    if (rst_n && ss_sc_ack && sc_ss_we) scrub_shadow_writes.push_back('{cycle, int'(sc_ss_addr)});
    if (rst_n && ss_sc_ack && !sc_ss_we) scrub_shadow_reads.push_back(int'(sc_ss_addr));
    if (rst_n && ss_ue_ack && ue_ss_we) engine_shadow_writes.push_back('{cycle, int'(ue_ss_addr)});
  end

  // ===========================================================================
  // Host: row and shadow writes as the direct path makes them
  // ===========================================================================
  task automatic host_write(int e, logic [KEY_W-1:0] value, logic [KEY_W-1:0] mask,
                            logic [15:0] row_priority, logic [9:0] rule_id, logic version,
                            logic poison, logic [2:0] state, bit now = 1'b0);
    if (!now) @(negedge clk);
    hu_ss_addr  = 10'(e);
    hu_ss_wdata = {version, rule_id, row_priority, mask, value};
    hu_ss_we    = 1'b1;
    hu_ss_req   = 1'b1;
    while (!ss_hu_ack) @(negedge clk);
    @(negedge clk);
    hu_ss_req      = 1'b0;
    hu_ss_we       = 1'b0;
    hu_ms_op       = DNB_OP_WRITE;
    hu_ms_row      = 10'(e);
    hu_ms_value    = {{KEY_W{1'b0}}, value};
    hu_ms_mask     = {{KEY_W{1'b0}}, mask};
    hu_ms_priority = row_priority;
    hu_ms_rule_id  = rule_id;
    hu_ms_version  = version;
    hu_ms_poison   = poison;
    hu_ms_state    = state;
    hu_ms_req      = 1'b1;
    while (!ms_hu_gnt) @(negedge clk);
    @(negedge clk);
    hu_ms_req     = 1'b0;
    m_value[e]    = value;
    m_mask[e]     = mask;
    m_priority[e] = row_priority;
    m_rule_id[e]  = rule_id;
    m_version[e]  = version;
    m_poison[e]   = poison;
    m_state[e]    = state;
    m_stale_ok[e] = 1'b0;
    repeat (2) @(negedge clk);
  endtask

  task automatic host_write_random(int e, logic [9:0] rule_id, logic version, logic [2:0] state,
                                   bit now = 1'b0);
    logic [KEY_W-1:0] value;
    logic [KEY_W-1:0] mask;
    for (int w = 0; w < KEY_W; w += 32) begin
      value[w+:32] = $urandom;
      mask[w+:32]  = $urandom;
    end
    value = value & ~mask;
    host_write(e, value, mask, 16'($urandom), rule_id, version, 1'b0, state, now);
  endtask

  // ===========================================================================
  // Waiting for a row
  // ===========================================================================
  // Polls every cycle from the upset, records the latency and fails beyond
  // the specification's 2 ms.
  task automatic wait_restored(string what, int e, int start, output int latency);
    latency = -1;
    while (cycle - start <= SPEC_BOUND) begin
      @(posedge clk);
      #1;
      if (row_restored(e)) begin
        latency = cycle - start;
        break;
      end
    end
    checks++;
    if (latency < 0) begin
      fail($sformatf(
           "%s: row %0d not restored within %0d cycles (state %b, model %b)",
           what,
           e,
           SPEC_BOUND,
           a_state[e],
           m_state[e]
           ));
    end else if (latency > max_latency) begin
      max_latency = latency;
    end
  endtask

  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  // A row currently FREE in the model, or any row with the given state
  function automatic int pick_row(logic [2:0] state);
    int start = $urandom_range(ENTRIES - 1);
    for (int i = 0; i < ENTRIES; i++) begin
      int e = (start + i) % ENTRIES;
      if (m_state[e] == state && !m_poison[e]) return e;
    end
    return -1;
  endfunction

  // A case that finds no row fails rather than passing unrun
  function automatic bit found(int e, string what);
    if (e >= 0) return 1'b1;
    errors++;
    $error("%m: %s", what);
    return 1'b0;
  endfunction

  function automatic int field_width(int field);
    case (field)
      F_VALUE, F_MASK: return KEY_W;
      F_PRIORITY: return 16;
      F_RULE_ID: return 10;
      F_STATE: return 3;
      default: return 1;
    endcase
  endfunction

  // ===========================================================================
  // Scenarios
  // ===========================================================================

  // One upset of every kind of row bit, corrected through the repair order
  task automatic test_single_upsets();
    for (int field = F_VALUE; field <= F_STATE; field++) begin
      for (int round = 0; round < 3; round++) begin
        int e = pick_row(round == 2 ? DNB_ST_FREE : (round == 1 ? DNB_ST_PENDING : DNB_ST_VALID));
        int start;
        int latency;
        if (!found(e, "no row of the wanted state")) continue;
        start = cycle;
        flip(e, field, $urandom_range(field_width(field) - 1));
        wait_restored($sformatf("single upset field %0d", field), e, start, latency);
        if (latency > max_repair_latency) max_repair_latency = latency;
        wait_cycles(200);
        expect_events("single upset", e, DNB_ES_ARRAY, DNB_EK_CORRECTED, start, 1);
        checks++;
        if (count_all(start) != 1) fail($sformatf("single upset: %0d events", count_all(start)));
      end
    end
  endtask

  // Upsets that parity cannot see, found by the pass
  task automatic test_double_upsets();
    for (int kind = 0; kind < 5; kind++) begin
      int e = pick_row(kind[0] ? DNB_ST_PENDING : DNB_ST_VALID);
      int start;
      int latency;
      int first;
      if (!found(e, "no row of the wanted state")) continue;
      start = cycle;
      case (kind)
        0: begin
          flip(e, F_VALUE, 3);
          flip(e, F_MASK, 77);
        end
        1: begin
          flip(e, F_PRIORITY, 0);
          flip(e, F_PRIORITY, 15);
        end
        2: begin
          first = $urandom_range(8);
          flip(e, F_RULE_ID, first);
          flip(e, F_RULE_ID, first + 1);
        end
        3: begin
          flip(e, F_VERSION, 0);
          flip(e, F_VALUE, 150);
        end
        default: begin
          flip(e, F_POISON, 0);
          flip(e, F_MASK, 5);
        end
      endcase
      checks++;
      if (row_parity_bad(e)) fail("double upset left parity bad");
      wait_restored($sformatf("double upset kind %0d", kind), e, start, latency);
      wait_cycles(200);
      expect_events("double upset", e, DNB_ES_ARRAY, DNB_EK_CORRECTED, start, 1);
    end
  endtask

  // A mask upset that makes a VALID entry match every key
  task automatic test_mask_all_dont_care();
    int e = pick_row(DNB_ST_VALID);
    int start;
    int latency;
    int ones;
    if (!found(e, "no row of the wanted state")) return;
    start = cycle;
    @(negedge clk);
    ones = $countones(~a_mask[e]);
    for (int b = 0; b < KEY_W; b++) begin
      if (!a_mask[e][b]) flip(e, F_MASK, b);
    end
    // Keep parity good, so that only the compare against the shadow sees it
    if (ones % 2 == 1) flip(e, F_PARITY, 0);
    checks++;
    if (a_mask[e] !== '1 || row_parity_bad(e)) fail("mask upset not applied as planned");
    wait_restored("mask all don't-care", e, start, latency);
    wait_cycles(200);
    expect_events("mask all don't-care", e, DNB_ES_ARRAY, DNB_EK_CORRECTED, start, 1);
  endtask

  // Shadow word upsets, single and double
  task automatic test_shadow_upsets();
    for (int kind = 0; kind < 2; kind++) begin
      for (int round = 0; round < 3; round++) begin
        int e = pick_row(round == 0 ? DNB_ST_FREE : DNB_ST_VALID);
        int lane = $urandom_range(LANES - 1);
        int bit_index = $urandom_range(LANE_W - 2);
        logic [LANE_W-1:0] original;
        int start;
        int latency = -1;
        if (!found(e, "no row of the wanted state")) continue;
        original = s_raw[e][lane];
        start = cycle;
        shadow_flip(e, lane, bit_index);
        if (kind == 1) shadow_flip(e, lane, bit_index + 1);
        while (cycle - start <= SPEC_BOUND) begin
          @(posedge clk);
          #1;
          if (s_raw[e][lane] === original) begin
            latency = cycle - start;
            break;
          end
        end
        checks++;
        if (latency < 0) fail($sformatf("shadow word %0d lane %0d not restored", e, lane));
        else if (latency > max_latency) max_latency = latency;
        wait_cycles(200);
        // The shadow store logs a single-bit error itself, so only the
        // rebuild of an uncorrectable word is the scrubber's record.
        expect_events("shadow upset", e, DNB_ES_SHADOW, DNB_EK_CORRECTED, start, (kind == 1) ? 1 : 0);
        checks++;
        if (!row_restored(e)) fail("row changed by a shadow repair");
      end
    end
  endtask

  // A bad shadow word and a row with bad parity: the row is poisoned
  task automatic test_poison();
    int e = pick_row(DNB_ST_VALID);
    int lane = 2;
    int start;
    int waited = 0;
    if (!found(e, "no row of the wanted state")) return;
    start = cycle;
    shadow_flip(e, lane, 4);
    shadow_flip(e, lane, 9);
    flip(e, F_VALUE, 20);
    while (!(a_poison[e] === 1'b1 && !row_parity_bad(
        e
    )) && waited < SPEC_BOUND) begin
      @(posedge clk);
      #1;
      waited++;
    end
    wait_cycles(200);
    checks++;
    if (a_poison[e] !== 1'b1 || row_parity_bad(e) || a_state[e] !== m_state[e])
      fail($sformatf("row %0d not poisoned with good parity and its state", e));
    checks++;
    if (a_value[e] !== (m_value[e] ^ (KEY_W'(1) << 20)))
      fail("poisoned row does not keep its present contents");
    expect_events("poison", e, DNB_ES_ARRAY, DNB_EK_POISONED, start, 1);
    checks++;
    if (ta_err_any) fail("poisoned row still counts as an error");

    // A RETIRE of its rule leaves the poisoned row as it is
    m_value[e] = m_value[e] ^ (KEY_W'(1) << 20);
    m_poison[e] = 1'b1;
    rt_in_use[m_rule_id[e]] = 1'b0;
    engine_issue(DNB_OP_RETIRE, m_rule_id[e], m_version[e]);
    wait_cycles(PASS_BOUND + 500);
    checks++;
    if (!row_restored(e) || a_state[e] === DNB_ST_FREE) fail("RETIRE changed a poisoned row");
    m_value[e] = m_value[e] ^ (KEY_W'(1) << 20);

    // The host rewrites the row
    host_write(e, m_value[e], m_mask[e], m_priority[e], m_rule_id[e], m_version[e], 1'b0,
               m_state[e]);
    wait_cycles(PASS_BOUND + 500);
    checks++;
    if (!row_restored(e)) fail("poisoned row not clean after the host rewrite");
  endtask

  // A stuck bit: repaired, poisoned, then left alone as a hard fault
  logic stuck_active = 1'b0;
  int   stuck_row;
  int   stuck_bit;
  logic stuck_value;

  always @(negedge clk) begin
    if (stuck_active && a_value[stuck_row][stuck_bit] !== stuck_value) begin
      flip_bank  = stuck_row / ROWS;
      flip_row   = stuck_row % ROWS;
      flip_field = F_VALUE;
      flip_bit   = stuck_bit;
      ->flip_event;
    end
  end

  task automatic test_hard_fault();
    int e = pick_row(DNB_ST_VALID);
    int start;
    int waited = 0;
    if (!found(e, "no row of the wanted state")) return;
    start        = cycle;
    stuck_row    = e;
    stuck_bit    = 42;
    stuck_value  = ~m_value[e][42];
    stuck_active = 1'b1;
    while (!sc_ue_hard_fault && waited < SPEC_BOUND) begin
      @(posedge clk);
      waited++;
    end
    checks++;
    if (!sc_ue_hard_fault) fail("hard fault flag not raised");
    wait_cycles(PASS_BOUND + 500);
    expect_events("hard fault repair", e, DNB_ES_ARRAY, DNB_EK_CORRECTED, start, 1);
    expect_events("hard fault poison", e, DNB_ES_ARRAY, DNB_EK_POISONED, start, 1);
    expect_events("hard fault", e, DNB_ES_ARRAY, DNB_EK_HARD_FAULT, start, 1);
    checks++;
    if (!sc_ue_hard_fault || !ta_err_any) fail("hard fault flag dropped while the row is faulty");
    checks++;
    if (count_all(start) != 3)
      fail($sformatf("hard fault: %0d events, expected 3", count_all(start)));

    // Another fault takes the flag down until it is repaired
    begin
      int other = pick_row(DNB_ST_PENDING);
      int latency;
      int mark = cycle;
      if (found(other, "no PENDING row beside the hard fault")) begin
        flip(other, F_MASK, 9);
        wait_cycles(3);
        checks++;
        if (sc_ue_hard_fault) fail("hard fault flag high with a repairable row in error");
        wait_restored("repair beside a hard fault", other, mark, latency);
        wait_cycles(4);
        checks++;
        if (!sc_ue_hard_fault) fail("hard fault flag not back after the repair");
      end
    end

    // The bit is released and the host rewrites the row
    stuck_active = 1'b0;
    host_write(e, m_value[e], m_mask[e], m_priority[e], m_rule_id[e], m_version[e], 1'b0,
               m_state[e]);
    wait_cycles(20);
    checks++;
    if (sc_ue_hard_fault || ta_err_any || !row_restored(e))
      fail("hard fault not cleared by the host rewrite");
  endtask

  // Upsets of the mirror itself
  task automatic test_mirror_upsets();
    for (int round = 0; round < 6; round++) begin
      int e = $urandom_range(ENTRIES - 1);
      int start = cycle;
      int latency = -1;
      @(negedge clk);
      if (round < 4)
        u_sc.u_mirror.mr_state_q[e*3+(round%3)] = ~u_sc.u_mirror.mr_state_q[e*3+(round%3)];
      else u_sc.u_mirror.mr_poison_q[e*2+(round%2)] = ~u_sc.u_mirror.mr_poison_q[e*2+(round%2)];
      while (cycle - start < 1000) begin
        @(posedge clk);
        #1;
        if (u_sc.u_mirror.mr_state_q[e*3+:3] === m_state[e]
            && u_sc.u_mirror.mr_poison_q[e*2+:2] === {2{m_poison[e]}}) begin
          latency = cycle - start;
          break;
        end
      end
      checks++;
      if (latency < 0) fail($sformatf("mirror entry %0d not repaired", e));
      wait_cycles(20);
      expect_events("mirror upset", e, DNB_ES_MIRROR, DNB_EK_CORRECTED, start, 1);
      checks++;
      if (!row_restored(e)) fail("row changed by a mirror repair");
    end
  endtask

  // Both copies of a state upset at once: the row is poisoned VALID
  task automatic test_both_states_upset();
    int e = pick_row(DNB_ST_PENDING);
    int start;
    int latency;
    if (!found(e, "no row of the wanted state")) return;
    start = cycle;
    @(negedge clk);
    u_sc.u_mirror.mr_state_q[e*3] = ~u_sc.u_mirror.mr_state_q[e*3];
    flip(e, F_STATE, 1);
    m_state[e]  = DNB_ST_VALID;
    m_poison[e] = 1'b1;
    wait_restored("both state copies upset", e, start, latency);
    wait_cycles(200);
    expect_events("both state copies upset", e, DNB_ES_ARRAY, DNB_EK_POISONED, start, 1);
    checks++;
    if (count_events(e, DNB_ES_MIRROR, DNB_EK_CORRECTED, start) != 0)
      fail("mirror repaired from a row in error");
    host_write(e, m_value[e], m_mask[e], m_priority[e], m_rule_id[e], m_version[e], 1'b0,
               DNB_ST_PENDING);
  endtask

  // Waits until the scrubber holds a correction for row e in its write step
  task automatic wait_correction_queued(int e, output bit seen);
    int waited = 0;
    seen = 1'b0;
    while (waited < 2 * PASS_BOUND) begin
      @(negedge clk);
      waited++;
      if (u_sc.seq_state == 3'd6 && u_sc.item_row == e && u_sc.ms_req_q) begin
        seen = 1'b1;
        break;
      end
    end
  endtask

  // Review case R1: a COMMIT while the row's correction is queued
  task automatic test_commit_during_correction();
    logic [9:0] rule_id = 10'd900;
    int rows[4];
    int start;
    int latency;
    bit seen;
    for (int i = 0; i < 4; i++) begin
      rows[i] = pick_row(DNB_ST_FREE);
      host_write_random(rows[i], rule_id, 1'b1, DNB_ST_PENDING);
    end
    rt_in_use[rule_id] = 1'b1;
    rt_version[rule_id] = 1'b1;
    start = cycle;
    flip(rows[1], F_VALUE, 60);
    flip(rows[1], F_VALUE, 61);
    wait_correction_queued(rows[1], seen);
    checks++;
    if (!seen) fail("R1: correction never queued");
    engine_issue(DNB_OP_COMMIT, rule_id, 1'b1);
    wait_restored("R1 commit", rows[1], start, latency);
    wait_cycles(PASS_BOUND + 500);
    begin
      int after = 0;
      foreach (scrub_writes[i]) begin
        if (scrub_writes[i].cycle >= start) begin
          for (int j = 0; j < 4; j++) begin
            if (scrub_writes[i].row == rows[j] && scrub_writes[i].cycle > engine_commit_cycle)
              after++;
            if (scrub_writes[i].row == rows[j] && scrub_writes[i].state == DNB_ST_PENDING
                && scrub_writes[i].cycle > engine_commit_cycle)
              fail("R1: scrubber wrote PENDING after the COMMIT");
          end
        end
      end
      checks++;
      if (after != 1)
        fail($sformatf("R1: %0d scrubber writes after the COMMIT, expected 1", after));
    end
    for (int i = 0; i < 4; i++) begin
      checks++;
      if (!row_restored(rows[i]) || a_state[rows[i]] !== DNB_ST_VALID)
        fail($sformatf("R1: row %0d of the committed rule is not VALID", rows[i]));
    end
  endtask

  // Engine MOVEs, one of them from a row under correction
  task automatic test_moves();
    for (int i = 0; i < 4; i++) begin
      int src = pick_row(DNB_ST_VALID);
      int dst = pick_row(DNB_ST_FREE);
      engine_op_t item;
      bit seen = 1'b1;
      if (!found(src, "no VALID source") || !found(dst, "no FREE destination")) continue;
      if (i == 3) begin
        flip(src, F_VALUE, 70);
        flip(src, F_MASK, 71);
        wait_correction_queued(src, seen);
        m_stale_ok[src] = 1'b1;
      end
      checks++;
      if (!seen) fail("move: correction of the source never queued");
      engine_shadow(dst, model_word(src));
      item = '{
          DNB_OP_MOVE,
          dst,
          src,
          1'b0,
          {{KEY_W{1'b0}}, m_value[src]},
          {{KEY_W{1'b0}}, m_mask[src]},
          m_priority[src],
          m_rule_id[src],
          m_version[src],
          DNB_ST_VALID
      };
      engine_run(item);
      wait_cycles(PASS_BOUND + 200);
      checks++;
      if (!row_restored(dst) || a_state[src] !== DNB_ST_FREE)
        fail($sformatf("move %0d to %0d: destination not as written or source not FREE", src, dst));
    end
  endtask

  // Double-width entries: pair write, commit, repair of the odd row, pair MOVE
  task automatic test_pairs();
    logic [9:0] rule_id = 10'd920;
    int row = -1;
    int target = -1;
    logic [319:0] value;
    logic [319:0] mask;
    int start;
    int latency;
    for (int r = 0; r < ROWS && target < 0; r++) begin
      if (m_state[2*ROWS+r] == DNB_ST_FREE && m_state[3*ROWS+r] == DNB_ST_FREE) begin
        if (row < 0) row = 2 * ROWS + r;
        else target = 3 * ROWS + r;
      end
    end
    checks++;
    if (row < 0 || target < 0) begin
      fail("pairs: no two free row pairs in banks 2 and 3");
      return;
    end
    for (int w = 0; w < 320; w += 32) begin
      value[w+:32] = $urandom;
      mask[w+:32]  = $urandom;
    end
    value = value & ~mask;
    engine_shadow(pair_row(row, 0), {1'b0, rule_id, 16'd7, mask[159:0], value[159:0]});
    engine_shadow(pair_row(row, 1), {1'b0, rule_id, 16'd7, mask[319:160], value[319:160]});
    engine_run('{DNB_OP_WRITE, row, 0, 1'b1, value, mask, 16'd7, rule_id, 1'b0, DNB_ST_PENDING});
    rt_in_use[rule_id]  = 1'b1;
    rt_version[rule_id] = 1'b0;
    engine_issue(DNB_OP_COMMIT, rule_id, 1'b0);
    start = cycle;
    flip(pair_row(row, 1), F_PRIORITY, 4);
    wait_restored("pair odd row", pair_row(row, 1), start, latency);

    // Move the pair, odd bank named
    engine_shadow(pair_row(target, 0), model_word(pair_row(row, 0)));
    engine_shadow(pair_row(target, 1), model_word(pair_row(row, 1)));
    engine_run('{DNB_OP_MOVE, pair_row(target, 1), pair_row(row, 1), 1'b1, value, mask, 16'd7,
               rule_id, 1'b0, DNB_ST_VALID});
    wait_cycles(200);
    for (int half = 0; half < 2; half++) begin
      checks++;
      if (!row_restored(
              pair_row(target, half)
          ) || !row_restored(
              pair_row(row, half)
          ) || a_state[pair_row(
              target, half
          )] !== DNB_ST_VALID)
        fail($sformatf("pair move: half %0d not as written", half));
    end
    rt_in_use[rule_id] = 1'b0;
    engine_issue(DNB_OP_RETIRE, rule_id, 1'b0);
  endtask

  // The first scrubber grant after a cycle
  task automatic next_scrub_grant(int since, output grant_t grant, output bit seen);
    int waited = 0;
    seen = 1'b0;
    while (!seen && waited < 4 * SCRUB_SLOT) begin
      foreach (scrub_grants[i]) begin
        if (scrub_grants[i].cycle > since) begin
          grant = scrub_grants[i];
          seen  = 1'b1;
          break;
        end
      end
      if (!seen) begin
        @(negedge clk);
        waited++;
      end
    end
  endtask

  // A VALID row away from the given rows, with a VALID partner row
  function automatic int pick_partnered(int avoid_first, int avoid_last);
    int start = $urandom_range(ENTRIES - 1);
    for (int i = 0; i < ENTRIES; i++) begin
      int e = (start + i) % ENTRIES;
      int partner = pair_row(e, ((e / ROWS) % 2) ^ 1);
      if (e >= avoid_first && e <= avoid_last) continue;
      if (m_state[e] == DNB_ST_VALID && !m_poison[e] && m_state[partner] == DNB_ST_VALID
          && !m_poison[partner] && row_parity_bad(e) === 1'b0
          && row_parity_bad(partner) === 1'b0)
        return e;
    end
    return -1;
  endfunction

  // The queued correction of row e must be the scrubber's next grant after
  // a MOVE that left the row alone, with no fresh read in between.
  task automatic check_correction_kept(string what, int e, output bit landed);
    grant_t grant;
    bit seen;
    int start;
    int latency;
    landed = move_queued_row == e;
    if (!landed) return;
    start = move_grant_cycle;
    next_scrub_grant(start, grant, seen);
    checks++;
    if (!seen) fail($sformatf("%s: no scrubber grant after the MOVE", what));
    else if (grant.row != e || !(grant.op inside {DNB_OP_WRITE, DNB_OP_STATE}))
      fail($sformatf(
           "%s: correction of row %0d cancelled, next scrubber grant op %0d on row %0d",
           what,
           e,
           grant.op,
           grant.row
           ));
    else
      $display("%m: %s: correction of row %0d granted %0d cycles after the MOVE", what, e,
               grant.cycle - start);
    wait_restored(what, e, start, latency);
  endtask

  // MOVEs beside a queued correction leave it standing: a single-row MOVE
  // from the partner row of the item, and a pair MOVE of other rows
  task automatic test_moves_beside_correction();
    logic [9:0] rule_id = 10'd940;
    logic [319:0] value;
    logic [319:0] mask;
    bit landed;
    int pair_at = -1;

    // Single-row MOVE from the partner row, tried until it lands in time
    landed = 1'b0;
    for (int attempt = 0; attempt < 6 && !landed; attempt++) begin
      int e = pick_partnered(-1, -1);
      int partner;
      int dst;
      bit seen;
      int latency;
      engine_op_t item;
      if (!found(e, "partner move: no VALID row with a VALID partner")) return;
      partner = pair_row(e, ((e / ROWS) % 2) ^ 1);
      dst = pick_row(DNB_ST_FREE);
      if (!found(dst, "partner move: no FREE destination")) return;
      engine_shadow(dst, model_word(partner));
      flip(e, F_PRIORITY, 5);
      wait_correction_queued(e, seen);
      checks++;
      if (!seen) fail("partner move: correction never queued");
      item = '{
          DNB_OP_MOVE,
          dst,
          partner,
          1'b0,
          {{KEY_W{1'b0}}, m_value[partner]},
          {{KEY_W{1'b0}}, m_mask[partner]},
          m_priority[partner],
          m_rule_id[partner],
          m_version[partner],
          DNB_ST_VALID
      };
      engine_run(item);
      check_correction_kept("partner move", e, landed);
      if (!landed) wait_restored("partner move retry", e, cycle, latency);
      checks++;
      if (!row_restored(dst) || a_state[partner] !== DNB_ST_FREE)
        fail($sformatf("partner move %0d to %0d: destination not as written or source not FREE",
                       partner, dst));
    end
    checks++;
    if (!landed) fail("partner move: never landed while a correction was queued");

    // A committed pair entry in the lower row of two free rows
    for (int r = 0; r < (BANKS / 2) * ROWS && pair_at < 0; r++) begin
      int lower = (r / ROWS) * 2 * ROWS + r % ROWS;
      if (m_state[lower] == DNB_ST_FREE && m_state[lower+ROWS] == DNB_ST_FREE) pair_at = lower;
    end
    if (!found(pair_at, "pair move: no free row pair")) return;
    for (int w = 0; w < 320; w += 32) begin
      value[w+:32] = $urandom;
      mask[w+:32]  = $urandom;
    end
    value = value & ~mask;
    engine_shadow(pair_row(pair_at, 0), {1'b0, rule_id, 16'd9, mask[159:0], value[159:0]});
    engine_shadow(pair_row(pair_at, 1), {1'b0, rule_id, 16'd9, mask[319:160], value[319:160]});
    engine_run('{DNB_OP_WRITE, pair_at, 0, 1'b1, value, mask, 16'd9, rule_id, 1'b0,
               DNB_ST_PENDING});
    rt_in_use[rule_id]  = 1'b1;
    rt_version[rule_id] = 1'b0;
    engine_issue(DNB_OP_COMMIT, rule_id, 1'b0);

    // Pair MOVE elsewhere, tried until it lands in time
    landed = 1'b0;
    for (int attempt = 0; attempt < 6 && !landed; attempt++) begin
      int e;
      int target = -1;
      bit seen;
      int latency;
      for (int r = 0; r < (BANKS / 2) * ROWS && target < 0; r++) begin
        int lower = (r / ROWS) * 2 * ROWS + r % ROWS;
        if (m_state[lower] == DNB_ST_FREE && m_state[lower+ROWS] == DNB_ST_FREE) target = lower;
      end
      if (!found(target, "pair move: no free target pair")) return;
      e = pick_row(DNB_ST_VALID);
      if (!found(e, "pair move: no VALID row")) return;
      if (e == pair_row(pair_at, 0) || e == pair_row(pair_at, 1)) continue;
      engine_shadow(pair_row(target, 0), model_word(pair_row(pair_at, 0)));
      engine_shadow(pair_row(target, 1), model_word(pair_row(pair_at, 1)));
      flip(e, F_PRIORITY, 6);
      wait_correction_queued(e, seen);
      checks++;
      if (!seen) fail("pair move: correction never queued");
      engine_run('{DNB_OP_MOVE, pair_row(target, 1), pair_row(pair_at, 1), 1'b1, value, mask,
                 16'd9, rule_id, 1'b0, DNB_ST_VALID});
      check_correction_kept("pair move", e, landed);
      if (!landed) wait_restored("pair move retry", e, cycle, latency);
      for (int half = 0; half < 2; half++) begin
        checks++;
        if (!row_restored(pair_row(target, half))
            || a_state[pair_row(target, half)] !== DNB_ST_VALID
            || a_state[pair_row(pair_at, half)] !== DNB_ST_FREE)
          fail($sformatf("pair move: half %0d not as written", half));
      end
      pair_at = target;
    end
    checks++;
    if (!landed) fail("pair move: never landed while a correction was queued");
    rt_in_use[rule_id] = 1'b0;
    engine_issue(DNB_OP_RETIRE, rule_id, 1'b0);
  endtask

  // A host row write that lands on a row under correction wins
  task automatic test_write_during_correction();
    int e = pick_row(DNB_ST_VALID);
    bit seen;
    if (!found(e, "no row of the wanted state")) return;
    flip(e, F_PRIORITY, 1);
    flip(e, F_PRIORITY, 2);
    wait_correction_queued(e, seen);
    checks++;
    if (!seen) fail("host write: correction never queued");
    host_write_random(e, 10'd930, 1'b0, DNB_ST_PENDING);
    rt_in_use[930]  = 1'b1;
    rt_version[930] = 1'b0;
    wait_cycles(PASS_BOUND + 200);
    checks++;
    if (!row_restored(e)) fail("host write under correction: row not as the host wrote it");
  endtask

  // A broadcast that waits for a row in error, second review case 1
  task automatic test_broadcast_waits();
    logic [9:0] rule_id = 10'd910;
    int rows[3];
    int start;
    for (int i = 0; i < 3; i++) begin
      rows[i] = pick_row(DNB_ST_FREE);
      host_write_random(rows[i], rule_id, 1'b0, DNB_ST_PENDING);
    end
    rt_in_use[rule_id] = 1'b1;
    rt_version[rule_id] = 1'b0;
    start = cycle;
    flip(rows[0], F_MASK, 17);
    engine_issue(DNB_OP_COMMIT, rule_id, 1'b0);
    $display("%m: COMMIT issued %0d cycles after the upset of one of its rows",
             engine_commit_cycle - start);
    wait_cycles(200);
    for (int i = 0; i < 3; i++) begin
      checks++;
      if (!row_restored(rows[i]) || a_state[rows[i]] !== DNB_ST_VALID)
        fail($sformatf("waiting COMMIT: row %0d is not VALID with its contents", rows[i]));
    end
    expect_events("waiting COMMIT", rows[0], DNB_ES_ARRAY, DNB_EK_CORRECTED, start, 1);
  endtask

  // A delete that lands on a row under correction wins
  task automatic test_delete_during_correction();
    logic [9:0] rule_id = 10'd901;
    int rows[3];
    bit seen;
    for (int i = 0; i < 3; i++) begin
      rows[i] = pick_row(DNB_ST_FREE);
      host_write_random(rows[i], rule_id, 1'b0, DNB_ST_VALID);
    end
    rt_in_use[rule_id]  = 1'b1;
    rt_version[rule_id] = 1'b0;
    flip(rows[2], F_MASK, 100);
    flip(rows[2], F_PRIORITY, 3);
    wait_correction_queued(rows[2], seen);
    checks++;
    if (!seen) fail("delete: correction never queued");
    rt_in_use[rule_id] = 1'b0;
    engine_issue(DNB_OP_RETIRE, rule_id, 1'b0);
    m_stale_ok[rows[2]] = 1'b1;
    wait_cycles(2 * PASS_BOUND + 500);
    for (int i = 0; i < 3; i++) begin
      checks++;
      if (a_state[rows[i]] !== DNB_ST_FREE)
        fail($sformatf("delete: row %0d of the deleted rule is not FREE", rows[i]));
    end
  endtask

  // ===========================================================================
  // Races in exact slots and cycles
  // ===========================================================================
  // Waits for the scrubber's READ grant of row e after cycle since
  task automatic wait_scrub_read(int e, int since, output int read_cycle, output bit seen);
    int waited = 0;
    seen = 1'b0;
    while (!seen && waited < 2 * PASS_BOUND) begin
      foreach (scrub_grants[i]) begin
        if (scrub_grants[i].cycle > since && scrub_grants[i].row == e
            && scrub_grants[i].op == DNB_OP_READ) begin
          read_cycle = scrub_grants[i].cycle;
          seen = 1'b1;
          break;
        end
      end
      if (!seen) begin
        @(negedge clk);
        waited++;
      end
    end
  endtask

  // Review case R1 in its exact slot. Two bits of a row of the rule are
  // flipped, which keeps parity good, so only the pass compare finds the
  // row and no broadcast waits for its repair. The broadcast is requested
  // as soon as the scrubber's READ of the row is granted, so it takes the
  // next slot, between the read and the correction write, unless that slot
  // is the scrubber's own turn. A case outside the window is tried again.
  task automatic race_broadcast(logic [3:0] op, logic [9:0] rule_id, output bit landed);
    int rows[4];
    int read_cycle;
    int bcast_cycle = -1;
    int next_cycle = -1;
    int next_row = -1;
    logic [3:0] next_op = DNB_OP_NOP;
    logic version = rule_id[0];
    logic new_version;
    bit seen;
    landed = 1'b0;

    // SWAP has its live version VALID and its new one PENDING
    new_version = (op == DNB_OP_SWAP) ? ~version : version;
    for (int i = 0; i < 4; i++) begin
      rows[i] = pick_row(DNB_ST_FREE);
      if (!found(rows[i], "race: no free row")) return;
      if (op == DNB_OP_SWAP && i % 2 == 1)
        host_write_random(rows[i], rule_id, new_version, DNB_ST_PENDING);
      else
        host_write_random(rows[i], rule_id, version,
                          (op == DNB_OP_COMMIT) ? DNB_ST_PENDING : DNB_ST_VALID);
    end
    rt_in_use[rule_id]  = 1'b1;
    rt_version[rule_id] = version;
    wait_cycles(4);

    // Two bits of row 0, which the broadcast changes in every case
    flip(rows[0], F_VALUE, 20);
    flip(rows[0], F_VALUE, 21);
    wait_scrub_read(rows[0], cycle, read_cycle, seen);
    checks++;
    if (!seen) begin
      fail($sformatf("race op %0d: row %0d never read", op, rows[0]));
      return;
    end
    if (op == DNB_OP_RETIRE) rt_in_use[rule_id] = 1'b0;
    if (op == DNB_OP_SWAP) rt_version[rule_id] = new_version;
    engine_issue(op, rule_id, new_version);
    foreach (engine_grants[i]) begin
      if (engine_grants[i].cycle > read_cycle && engine_grants[i].op == op) begin
        bcast_cycle = engine_grants[i].cycle;
        break;
      end
    end
    for (int i = 0; i < 4; i++) begin
      if (m_state[rows[i]] == DNB_ST_FREE) m_stale_ok[rows[i]] = 1'b1;
    end

    // The scrubber's first grant after the read tells whether the broadcast
    // came between the read and the correction
    while (next_cycle < 0) begin
      foreach (scrub_grants[i]) begin
        if (scrub_grants[i].cycle > read_cycle) begin
          next_cycle = scrub_grants[i].cycle;
          next_row   = scrub_grants[i].row;
          next_op    = scrub_grants[i].op;
          break;
        end
      end
      if (next_cycle < 0) @(negedge clk);
    end
    landed = bcast_cycle > read_cycle && bcast_cycle < next_cycle;
    if (landed && !engine_busy) begin
      // The correction of the row was waiting for the slot that the broadcast took
      bit waiting = 1'b0;
      foreach (contested_grants[i])
        if (contested_grants[i].cycle == bcast_cycle && contested_grants[i].row == rows[0])
          waiting = 1'b1;
      checks++;
      if (!waiting || bcast_cycle - read_cycle != DNB_FRAME)
        fail($sformatf("race op %0d: broadcast %0d cycles after the read, correction waiting %0b",
                       op, bcast_cycle - read_cycle, waiting));
    end
    if (landed) begin
      checks++;
      if (next_row != rows[0] || next_op != DNB_OP_READ)
        fail($sformatf(
             "race op %0d: scrubber's next grant op %0d on row %0d, expected a read of row %0d",
             op,
             next_op,
             next_row,
             rows[0]
             ));
      $display("%m: op %0d granted %0d cycles after the scrub read of row %0d, correction dropped, re-read %0d cycles after the read",
               op, bcast_cycle - read_cycle, rows[0], next_cycle - read_cycle);
    end

    // Every row as the model has it, and no scrubber write of a state that
    // the broadcast had already left
    wait_cycles(PASS_BOUND + 500);
    foreach (scrub_writes[i]) begin
      if (scrub_writes[i].cycle > bcast_cycle) begin
        for (int j = 0; j < 4; j++) begin
          if (scrub_writes[i].row == rows[j]) begin
            checks++;
            if (scrub_writes[i].state != m_state[rows[j]])
              fail($sformatf(
                   "race op %0d: scrubber wrote state %b to row %0d after the broadcast, model %b",
                   op,
                   scrub_writes[i].state,
                   rows[j],
                   m_state[rows[j]]
                   ));
          end
        end
      end
    end
    for (int i = 0; i < 4; i++) begin
      checks++;
      if (!row_restored(rows[i]))
        fail($sformatf("race op %0d: row %0d state %b, model %b, or contents differ", op, rows[i],
                       a_state[rows[i]], m_state[rows[i]]));
    end

    // Rows freed for later cases
    if (op != DNB_OP_RETIRE) begin
      rt_in_use[rule_id] = 1'b0;
      engine_issue(DNB_OP_RETIRE, rule_id, new_version);
    end
    for (int i = 0; i < 4; i++) m_stale_ok[rows[i]] = 1'b1;
    wait_cycles(100);
  endtask

  // With the engine model idle otherwise, the broadcast takes the first slot
  // after the read, for which the correction was already waiting. With the
  // model asking for every slot, it comes a slot later and the correction
  // waits for the scrubber's turn.
  task automatic test_broadcast_races();
    logic [3:0] ops[3] = '{DNB_OP_COMMIT, DNB_OP_RETIRE, DNB_OP_SWAP};
    bit busy_before = engine_busy;
    for (int busy = 0; busy < 2; busy++) begin
      engine_busy = busy[0];
      foreach (ops[k]) begin
        bit landed = 1'b0;
        int tries = 0;
        while (!landed && tries < 4) begin
          race_broadcast(ops[k], 10'(980 + 16 * busy + 4 * k + tries), landed);
          tries++;
        end
        checks++;
        if (!landed)
          fail($sformatf("race op %0d, engine busy %0d, never landed between a read and its correction",
                         ops[k], busy));
      end
    end
    engine_busy = busy_before;
  endtask

  // Review case R7 for the scrubber's own shadow write-back. A shadow word
  // with one corrected bit is written back after both copies are read. An
  // engine write of the word, and then of its row, is placed a given number
  // of cycles after the scrubber's shadow read, or in the cycle in which
  // the scrubber decides, the last one before its write-back request.
  task automatic race_shadow(int delay, output bit landed);
    int e = pick_row(DNB_ST_VALID);
    int reads_before;
    int read_at;
    int engine_at = -1;
    int waited = 0;
    logic [KEY_W-1:0] value;
    logic [KEY_W-1:0] mask;
    logic [15:0] row_priority = 16'($urandom);
    landed = 1'b0;
    if (!found(e, "shadow race: no VALID row")) return;
    for (int w = 0; w < KEY_W; w += 32) begin
      value[w+:32] = $urandom;
      mask[w+:32]  = $urandom;
    end
    value = value & ~mask;

    // One bit of lane 0, found when the pass reaches the word
    reads_before = scrub_shadow_reads.size();
    shadow_flip(e, 0, 5);
    while (waited < 2 * PASS_BOUND) begin
      bit hit = 1'b0;
      for (int i = reads_before; i < scrub_shadow_reads.size(); i++) begin
        if (scrub_shadow_reads[i] == e) hit = 1'b1;
      end
      if (hit) break;
      @(negedge clk);
      waited++;
    end
    read_at = cycle;
    if (delay < 0) begin
      while (u_sc.seq_state != 3'd3 && cycle - read_at < 4 * SCRUB_SLOT) @(negedge clk);
    end else begin
      repeat (delay) @(negedge clk);
    end

    // The engine's shadow word, then its row write
    engine_shadow(e, {m_version[e], m_rule_id[e], row_priority, mask, value});
    foreach (engine_shadow_writes[i]) begin
      if (engine_shadow_writes[i].cycle >= read_at && engine_shadow_writes[i].row == e)
        engine_at = engine_shadow_writes[i].cycle;
    end
    engine_run('{DNB_OP_WRITE, e, 0, 1'b0, {{KEY_W{1'b0}}, value}, {{KEY_W{1'b0}}, mask},
                 row_priority, m_rule_id[e], m_version[e], DNB_ST_VALID});

    // Landed when the scrubber's write-back had not been accepted yet
    landed = 1'b1;
    foreach (scrub_shadow_writes[i]) begin
      if (scrub_shadow_writes[i].row == e && scrub_shadow_writes[i].cycle >= read_at
          && scrub_shadow_writes[i].cycle < engine_at)
        landed = 1'b0;
    end
    wait_cycles(4 * SCRUB_SLOT);

    // No write-back after the engine's write, and both copies as modelled
    if (landed) begin
      foreach (scrub_shadow_writes[i]) begin
        if (scrub_shadow_writes[i].row == e && scrub_shadow_writes[i].cycle > engine_at) begin
          checks++;
          fail($sformatf("shadow race delay %0d: write-back of word %0d after the engine's write",
                         delay, e));
        end
      end
      $display("%m: engine shadow write %0d cycles after the scrub read of word %0d, write-back dropped",
               engine_at - read_at, e);
    end
    checks++;
    begin
      logic [LANES*LANE_D-1:0] data;
      for (int l = 0; l < LANES; l++) data[l*LANE_D+:LANE_D] = s_raw[e][l][LANE_D-1:0];
      if (data[346:0] !== model_word(e))
        fail($sformatf("shadow race delay %0d: word %0d differs from the engine's", delay, e));
    end
    checks++;
    if (!row_restored(e)) fail($sformatf("shadow race delay %0d: row %0d differs", delay, e));
  endtask

  task automatic test_shadow_races();
    int delays[5] = '{0, 1, 2, 3, -1};
    int landed_count = 0;
    foreach (delays[k]) begin
      bit landed;
      race_shadow(delays[k], landed);
      if (landed) landed_count++;
    end
    checks++;
    if (landed_count < 4)
      fail($sformatf("only %0d of 5 engine shadow writes landed before the write-back",
                     landed_count));
  endtask

  // Rule 7 of the design rules: a tag upset keeps the state only for a live rule
  task automatic test_rule_check();
    int e;
    int start;
    int latency;

    // Rule not in use: written FREE
    e = pick_row(DNB_ST_FREE);
    host_write_random(e, 10'd950, 1'b0, DNB_ST_VALID);
    rt_in_use[950] = 1'b0;
    start = cycle;
    flip(e, F_RULE_ID, 0);
    flip(e, F_RULE_ID, 1);
    m_state[e] = DNB_ST_FREE;
    wait_restored("rule 7, rule not in use", e, start, latency);
    wait_cycles(200);
    expect_events("rule 7 free", e, DNB_ES_ARRAY, DNB_EK_CORRECTED, start, 1);

    // Rule being written by the command in progress: kept
    e = pick_row(DNB_ST_FREE);
    host_write_random(e, 10'd951, 1'b1, DNB_ST_PENDING);
    rt_in_use[951]    = 1'b0;
    ue_sc_cmd_active  = 1'b1;
    ue_sc_cmd_rule_id = 10'd951;
    ue_sc_cmd_version = 1'b1;
    start = cycle;
    flip(e, F_VERSION, 0);
    flip(e, F_RULE_ID, 4);
    wait_restored("rule 7, command in progress", e, start, latency);
    ue_sc_cmd_active = 1'b0;

    // Live rule with the other version only: written FREE
    e = pick_row(DNB_ST_FREE);
    host_write_random(e, 10'd952, 1'b0, DNB_ST_VALID);
    rt_in_use[952] = 1'b1;
    rt_version[952] = 1'b1;
    start = cycle;
    flip(e, F_RULE_ID, 2);
    flip(e, F_RULE_ID, 7);
    m_state[e] = DNB_ST_FREE;
    wait_restored("rule 7, other version live", e, start, latency);

    // Uncorrectable rule table word: poisoned
    e = pick_row(DNB_ST_FREE);
    host_write_random(e, 10'd953, 1'b0, DNB_ST_VALID);
    rt_in_use[953] = 1'b1;
    rt_bad[953]    = 1'b1;
    start = cycle;
    flip(e, F_RULE_ID, 5);
    flip(e, F_RULE_ID, 6);
    m_poison[e] = 1'b1;
    wait_restored("rule 7, uncorrectable rule table word", e, start, latency);
    wait_cycles(200);
    expect_events("rule 7 poison", e, DNB_ES_ARRAY, DNB_EK_POISONED, start, 1);
    rt_bad[953] = 1'b0;
    host_write(e, m_value[e], m_mask[e], m_priority[e], m_rule_id[e], m_version[e], 1'b0,
               m_state[e]);

    // New entry of a rule listed by a re-encode, live under the old version: kept
    e = pick_row(DNB_ST_FREE);
    host_write_random(e, 10'd954, 1'b1, DNB_ST_VALID);
    rt_in_use[954]  = 1'b1;
    rt_version[954] = 1'b0;
    rs_listed[954]  = 1'b1;
    rs_version[954] = 1'b1;
    start = cycle;
    flip(e, F_RULE_ID, 1);
    flip(e, F_RULE_ID, 8);
    wait_restored("rule 7, listed with the shadow's version", e, start, latency);
    wait_cycles(200);
    expect_events("rule 7 listed", e, DNB_ES_ARRAY, DNB_EK_CORRECTED, start, 1);

    // Listed under the other version: written FREE
    e = pick_row(DNB_ST_FREE);
    host_write_random(e, 10'd955, 1'b1, DNB_ST_VALID);
    rt_in_use[955]  = 1'b1;
    rt_version[955] = 1'b0;
    rs_listed[955]  = 1'b1;
    rs_version[955] = 1'b0;
    start = cycle;
    flip(e, F_RULE_ID, 3);
    flip(e, F_RULE_ID, 9);
    m_state[e] = DNB_ST_FREE;
    wait_restored("rule 7, listed with the other version", e, start, latency);

    // Same rule once the listing ends: written FREE as before
    e = pick_row(DNB_ST_FREE);
    host_write_random(e, 10'd954, 1'b1, DNB_ST_VALID);
    rs_listed[954] = 1'b0;
    start = cycle;
    flip(e, F_RULE_ID, 0);
    flip(e, F_RULE_ID, 5);
    m_state[e] = DNB_ST_FREE;
    wait_restored("rule 7, no longer listed", e, start, latency);

    // Uncorrectable rule table word of a listed rule: kept, not poisoned
    e = pick_row(DNB_ST_FREE);
    host_write_random(e, 10'd956, 1'b1, DNB_ST_PENDING);
    rt_in_use[956]  = 1'b1;
    rt_version[956] = 1'b0;
    rt_bad[956]     = 1'b1;
    rs_listed[956]  = 1'b1;
    rs_version[956] = 1'b1;
    start = cycle;
    flip(e, F_RULE_ID, 2);
    flip(e, F_RULE_ID, 4);
    wait_restored("rule 7, listed with an uncorrectable rule table word", e, start, latency);
    wait_cycles(200);
    expect_events("rule 7 listed, uncorrectable word", e, DNB_ES_ARRAY, DNB_EK_CORRECTED,
                  start, 1);
    rt_bad[956]    = 1'b0;
    rs_listed[956] = 1'b0;
  endtask

  // Pass time, with the engine asking for every slot and with it idle
  task automatic measure_pass(bit busy, output int cycles);
    int first;
    engine_busy = busy;
    wait_cycles(4);
    wait (u_sc.pass_row == 0);
    wait (u_sc.pass_row == 1);
    first = cycle;
    wait (u_sc.pass_row == 0);
    wait (u_sc.pass_row == 1);
    cycles = cycle - first;
  endtask

  // Worst case for the pass: an invisible upset just behind the pass pointer
  task automatic test_pass_latency();
    int e;
    int start;
    int latency;
    engine_busy = 1'b1;
    wait (u_sc.pass_row == 4);
    e = 2;
    if (m_state[e] == DNB_ST_FREE) host_write_random(e, 10'd960, 1'b0, DNB_ST_VALID);
    wait (u_sc.pass_row == 5);
    start = cycle;
    flip(e, F_VALUE, 11);
    flip(e, F_VALUE, 12);
    wait_restored("pass worst case", e, start, latency);
    $display("%m: upset just behind the pass corrected after %0d cycles (pass %0d)", latency,
             pass_cycles);
  endtask

  // Reset in mid-scrub, then an access in the first cycle after it
  task automatic test_reset();
    int e;
    int start;
    int latency;
    engine_busy = 1'b1;
    wait (u_sc.seq_state == 3'd2 && u_sc.ms_req_q);
    wait_cycles($urandom_range(20));
    @(negedge clk);
    rst_n = 1'b0;
    wait_cycles(3);
    @(negedge clk);
    model_clear();
    rst_n = 1'b1;

    // First cycle after reset: a host row write asks for its slot
    e = 5;
    host_write_random(e, 10'd970, 1'b0, DNB_ST_VALID, 1'b1);
    checks++;
    if (!ms_init_done) fail("host write completed before the sweep ended");
    wait_cycles(10);
    start = cycle;
    flip(e, F_MASK, 31);
    wait_restored("upset after reset", e, start, latency);
  endtask

  // No request before the sweep ends
  always @(posedge clk) begin
    if (rst_n && !ms_init_done && (sc_ms_req || sc_ss_req || sc_rt_req)) begin
      fail("scrubber request before the sweep ended");
    end
  end

  // Full comparison of array, mirror and shadow store with the model
  task automatic check_all(string what);
    for (int e = 0; e < ENTRIES; e++) begin
      checks++;
      if (!row_restored(e)) begin
        fail($sformatf(
             "%s: row %0d differs from the model (state %b, model %b)",
             what,
             e,
             a_state[e],
             m_state[e]
             ));
      end
      checks++;
      if (u_sc.u_mirror.mr_state_q[e*3+:3] !== m_state[e]) begin
        fail($sformatf(
             "%s: mirror entry %0d is %b, model %b",
             what,
             e,
             u_sc.u_mirror.mr_state_q[e*3+:3],
             m_state[e]
             ));
      end
    end
    for (int e = 0; e < ENTRIES; e++) begin
      @(negedge clk);
      hu_ss_addr = 10'(e);
      hu_ss_we   = 1'b0;
      hu_ss_req  = 1'b1;
      while (!ss_hu_ack) @(negedge clk);
      @(negedge clk);
      hu_ss_req = 1'b0;
      @(negedge clk);
      checks++;
      if (ss_hu_corrected || ss_hu_uncorrectable || (!m_stale_ok[e] && ss_hu_rdata !== model_word(
              e
          )))
        fail($sformatf("%s: shadow word %0d differs from the model", what, e));
    end
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================
  initial begin
    done = 1'b0;
    model_clear();
    for (int r = 0; r < 1024; r++) begin
      rt_in_use[r]  = 1'b0;
      rt_version[r] = 1'b0;
      rt_bad[r]     = 1'b0;
    end
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // Table of rules, three quarters full, with their rule table words
    for (int e = 0; e < ENTRIES; e++) begin
      if (e % 4 != 3) begin
        logic [9:0] rule_id;
        logic version;
        rule_id = 10'(e / 3);
        version = rule_id[0];
        host_write_random(e, rule_id, version, (e % 8 == 1) ? DNB_ST_PENDING : DNB_ST_VALID);
        rt_in_use[rule_id]  = 1'b1;
        rt_version[rule_id] = version;
      end
    end

    if (FULL) begin
      measure_pass(1'b0, idle_pass_cycles);
      measure_pass(1'b1, pass_cycles);
      test_pairs();
      test_single_upsets();
      test_double_upsets();
      test_mask_all_dont_care();
      test_shadow_upsets();
      test_mirror_upsets();
      test_both_states_upset();
      test_poison();
      test_hard_fault();
      test_commit_during_correction();
      test_write_during_correction();
      test_moves();
      test_moves_beside_correction();
      test_broadcast_waits();
      test_delete_during_correction();
      test_broadcast_races();
      test_shadow_races();
      test_rule_check();
      test_pass_latency();
      wait_cycles(PASS_BOUND + 500);
      check_all("after the upsets");
      test_reset();
      wait_cycles(PASS_BOUND + 500);
      check_all("after the reset");
    end else begin
      measure_pass(1'b0, idle_pass_cycles);
      measure_pass(1'b1, pass_cycles);
      test_single_upsets();
      test_pass_latency();
    end

    checks++;
    if (pass_cycles > PASS_BOUND)
      fail($sformatf(
           "pass took %0d cycles with one slot in twelve, bound %0d", pass_cycles, PASS_BOUND));
    $display(
        "%m: %0d entries, pass %0d cycles with one slot in twelve (bound %0d), %0d cycles with every slot",
        ENTRIES, pass_cycles, PASS_BOUND, idle_pass_cycles);
    $display("%m: longest upset-to-correction time %0d cycles (limit %0d), %0d in the repair order",
             max_latency, SPEC_BOUND, max_repair_latency);
    done = 1'b1;
  end

  initial begin
    wait (cycle > WATCHDOG);
    $fatal(1, "%m: watchdog at cycle %0d", cycle);
  end

endmodule

// =============================================================================
// Reduced table for every case, full table for the pass time
// =============================================================================
module tb_sc;

  logic small_done;
  logic full_done;

  tb_sc_bench #(
      .BANKS(8),
      .ROWS (16),
      .FULL (1'b1)
  ) u_small (
      .done(small_done)
  );

  tb_sc_bench #(
      .BANKS(8),
      .ROWS (128),
      .FULL (1'b0)
  ) u_full (
      .done(full_done)
  );

  initial begin
    int checks;
    int errors;
    wait (small_done === 1'b1 && full_done === 1'b1);
    checks = u_small.checks + u_full.checks;
    errors = u_small.errors + u_full.errors;
    $display("tb_sc: %0d checks, %0d errors", checks, errors);
    if (errors != 0) $fatal(1, "tb_sc: %0d errors", errors);
    $finish;
  end

endmodule
