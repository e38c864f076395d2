// =============================================================================
// m27_miter.sv : scheduler against its M27 mutant
// =============================================================================

module m27_miter (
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
    hu_ms_req,
    hu_ms_op,
    hu_ms_row,
    hu_ms_value,
    hu_ms_mask,
    hu_ms_priority,
    hu_ms_rule_id,
    hu_ms_version,
    hu_ms_poison,
    hu_ms_state,
    hu_ms_bank_en,
    hu_ms_pair,
    as_init_done,
    ss_init_done,
    rt_init_done,
    hc_init_done
);

  `include "dnb_params.vh"
  `include "dnb_entry_defs.vh"

  // Proof size, as set for both copies in m27_miter.ys
  localparam BANKS = 2;
  localparam KEY_W = 8;
  localparam VALUE_W = 2 * KEY_W;
  localparam SLOT_W = 10;

  input wire clk;
  input wire rst_n;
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
  input wire hu_ms_req;
  input wire [DNB_OP_W-1:0] hu_ms_op;
  input wire [DNB_ENTRY_AW-1:0] hu_ms_row;
  input wire [VALUE_W-1:0] hu_ms_value;
  input wire [VALUE_W-1:0] hu_ms_mask;
  input wire [DNB_PRI_W-1:0] hu_ms_priority;
  input wire [DNB_RID_W-1:0] hu_ms_rule_id;
  input wire hu_ms_version;
  input wire hu_ms_poison;
  input wire [DNB_STATE_W-1:0] hu_ms_state;
  input wire [BANKS-1:0] hu_ms_bank_en;
  input wire hu_ms_pair;
  input wire as_init_done;
  input wire ss_init_done;
  input wire rt_init_done;
  input wire hc_init_done;

  wire gold_ms_ue_gnt;
  wire gold_ms_ue_rsp_valid;
  wire gold_ms_sc_gnt;
  wire gold_ms_sc_rsp_valid;
  wire gold_ms_hu_gnt;
  wire gold_ms_hu_rsp_valid;
  wire [DNB_OP_W-1:0] gold_ms_ta_op;
  wire [DNB_ENTRY_AW-1:0] gold_ms_ta_row;
  wire [DNB_ENTRY_AW-1:0] gold_ms_ta_src_row;
  wire [VALUE_W-1:0] gold_ms_ta_value;
  wire [VALUE_W-1:0] gold_ms_ta_mask;
  wire [DNB_PRI_W-1:0] gold_ms_ta_priority;
  wire [DNB_RID_W-1:0] gold_ms_ta_rule_id;
  wire gold_ms_ta_version;
  wire gold_ms_ta_poison;
  wire [DNB_STATE_W-1:0] gold_ms_ta_state;
  wire [BANKS-1:0] gold_ms_ta_bank_en;
  wire gold_ms_ta_pair;
  wire [VALUE_W-1:0] gold_ms_ta_ovl_one;
  wire [VALUE_W-1:0] gold_ms_ta_ovl_zero;
  wire [BANKS-1:0] gold_ms_ta_ovl_bank;
  wire [SLOT_W-1:0] gold_ms_slot_vec;
  wire gold_ms_init_done;
  wire [DNB_FRAME_AW-1:0] gold_frame_phase;
  wire gold_frame_wrapped;
  wire [2-1:0] gold_init_state;
  wire [DNB_ENTRY_AW-1:0] gold_sweep_row;
  wire [4-1:0] gold_scrub_slot;
  wire gold_ue_slot;
  wire gold_sc_slot;
  wire gold_hu_slot;

  wire gate_ms_ue_gnt;
  wire gate_ms_ue_rsp_valid;
  wire gate_ms_sc_gnt;
  wire gate_ms_sc_rsp_valid;
  wire gate_ms_hu_gnt;
  wire gate_ms_hu_rsp_valid;
  wire [DNB_OP_W-1:0] gate_ms_ta_op;
  wire [DNB_ENTRY_AW-1:0] gate_ms_ta_row;
  wire [DNB_ENTRY_AW-1:0] gate_ms_ta_src_row;
  wire [VALUE_W-1:0] gate_ms_ta_value;
  wire [VALUE_W-1:0] gate_ms_ta_mask;
  wire [DNB_PRI_W-1:0] gate_ms_ta_priority;
  wire [DNB_RID_W-1:0] gate_ms_ta_rule_id;
  wire gate_ms_ta_version;
  wire gate_ms_ta_poison;
  wire [DNB_STATE_W-1:0] gate_ms_ta_state;
  wire [BANKS-1:0] gate_ms_ta_bank_en;
  wire gate_ms_ta_pair;
  wire [VALUE_W-1:0] gate_ms_ta_ovl_one;
  wire [VALUE_W-1:0] gate_ms_ta_ovl_zero;
  wire [BANKS-1:0] gate_ms_ta_ovl_bank;
  wire [SLOT_W-1:0] gate_ms_slot_vec;
  wire gate_ms_init_done;
  wire [DNB_FRAME_AW-1:0] gate_frame_phase;
  wire gate_frame_wrapped;
  wire [2-1:0] gate_init_state;
  wire [DNB_ENTRY_AW-1:0] gate_sweep_row;
  wire [4-1:0] gate_scrub_slot;
  wire gate_ue_slot;
  wire gate_sc_slot;
  wire gate_hu_slot;

  // The host unit drives its source row with zero and issues only NOP,
  // WRITE and READ (dnb_hu_direct), which the assumptions below hold to.
  wire [DNB_ENTRY_AW-1:0] hu_ms_src_row = {DNB_ENTRY_AW{1'b0}};

  dnb_ms_sched_gold u_gold (
      .clk             (clk),
      .rst_n           (rst_n),
      .ue_ms_req       (ue_ms_req),
      .ue_ms_op        (ue_ms_op),
      .ue_ms_row       (ue_ms_row),
      .ue_ms_src_row   (ue_ms_src_row),
      .ue_ms_value     (ue_ms_value),
      .ue_ms_mask      (ue_ms_mask),
      .ue_ms_priority  (ue_ms_priority),
      .ue_ms_rule_id   (ue_ms_rule_id),
      .ue_ms_version   (ue_ms_version),
      .ue_ms_poison    (ue_ms_poison),
      .ue_ms_state     (ue_ms_state),
      .ue_ms_bank_en   (ue_ms_bank_en),
      .ue_ms_pair      (ue_ms_pair),
      .sc_ms_req       (sc_ms_req),
      .sc_ms_op        (sc_ms_op),
      .sc_ms_row       (sc_ms_row),
      .sc_ms_src_row   (sc_ms_src_row),
      .sc_ms_value     (sc_ms_value),
      .sc_ms_mask      (sc_ms_mask),
      .sc_ms_priority  (sc_ms_priority),
      .sc_ms_rule_id   (sc_ms_rule_id),
      .sc_ms_version   (sc_ms_version),
      .sc_ms_poison    (sc_ms_poison),
      .sc_ms_state     (sc_ms_state),
      .sc_ms_bank_en   (sc_ms_bank_en),
      .sc_ms_pair      (sc_ms_pair),
      .hu_ms_req       (hu_ms_req),
      .hu_ms_op        (hu_ms_op),
      .hu_ms_row       (hu_ms_row),
      .hu_ms_value     (hu_ms_value),
      .hu_ms_mask      (hu_ms_mask),
      .hu_ms_priority  (hu_ms_priority),
      .hu_ms_rule_id   (hu_ms_rule_id),
      .hu_ms_version   (hu_ms_version),
      .hu_ms_poison    (hu_ms_poison),
      .hu_ms_state     (hu_ms_state),
      .hu_ms_bank_en   (hu_ms_bank_en),
      .hu_ms_pair      (hu_ms_pair),
      .as_init_done    (as_init_done),
      .ss_init_done    (ss_init_done),
      .rt_init_done    (rt_init_done),
      .hc_init_done    (hc_init_done),
      .hu_ms_src_row   (hu_ms_src_row),
      .ms_ue_gnt       (gold_ms_ue_gnt),
      .ms_ue_rsp_valid (gold_ms_ue_rsp_valid),
      .ms_sc_gnt       (gold_ms_sc_gnt),
      .ms_sc_rsp_valid (gold_ms_sc_rsp_valid),
      .ms_hu_gnt       (gold_ms_hu_gnt),
      .ms_hu_rsp_valid (gold_ms_hu_rsp_valid),
      .ms_ta_op        (gold_ms_ta_op),
      .ms_ta_row       (gold_ms_ta_row),
      .ms_ta_src_row   (gold_ms_ta_src_row),
      .ms_ta_value     (gold_ms_ta_value),
      .ms_ta_mask      (gold_ms_ta_mask),
      .ms_ta_priority  (gold_ms_ta_priority),
      .ms_ta_rule_id   (gold_ms_ta_rule_id),
      .ms_ta_version   (gold_ms_ta_version),
      .ms_ta_poison    (gold_ms_ta_poison),
      .ms_ta_state     (gold_ms_ta_state),
      .ms_ta_bank_en   (gold_ms_ta_bank_en),
      .ms_ta_pair      (gold_ms_ta_pair),
      .ms_ta_ovl_one   (gold_ms_ta_ovl_one),
      .ms_ta_ovl_zero  (gold_ms_ta_ovl_zero),
      .ms_ta_ovl_bank  (gold_ms_ta_ovl_bank),
      .ms_slot_vec     (gold_ms_slot_vec),
      .ms_init_done    (gold_ms_init_done),
      .frame_phase     (gold_frame_phase),
      .frame_wrapped   (gold_frame_wrapped),
      .init_state      (gold_init_state),
      .sweep_row       (gold_sweep_row),
      .scrub_slot      (gold_scrub_slot),
      .ue_slot         (gold_ue_slot),
      .sc_slot         (gold_sc_slot),
      .hu_slot         (gold_hu_slot)
  );

  dnb_ms_sched_gate u_gate (
      .clk             (clk),
      .rst_n           (rst_n),
      .ue_ms_req       (ue_ms_req),
      .ue_ms_op        (ue_ms_op),
      .ue_ms_row       (ue_ms_row),
      .ue_ms_src_row   (ue_ms_src_row),
      .ue_ms_value     (ue_ms_value),
      .ue_ms_mask      (ue_ms_mask),
      .ue_ms_priority  (ue_ms_priority),
      .ue_ms_rule_id   (ue_ms_rule_id),
      .ue_ms_version   (ue_ms_version),
      .ue_ms_poison    (ue_ms_poison),
      .ue_ms_state     (ue_ms_state),
      .ue_ms_bank_en   (ue_ms_bank_en),
      .ue_ms_pair      (ue_ms_pair),
      .sc_ms_req       (sc_ms_req),
      .sc_ms_op        (sc_ms_op),
      .sc_ms_row       (sc_ms_row),
      .sc_ms_src_row   (sc_ms_src_row),
      .sc_ms_value     (sc_ms_value),
      .sc_ms_mask      (sc_ms_mask),
      .sc_ms_priority  (sc_ms_priority),
      .sc_ms_rule_id   (sc_ms_rule_id),
      .sc_ms_version   (sc_ms_version),
      .sc_ms_poison    (sc_ms_poison),
      .sc_ms_state     (sc_ms_state),
      .sc_ms_bank_en   (sc_ms_bank_en),
      .sc_ms_pair      (sc_ms_pair),
      .hu_ms_req       (hu_ms_req),
      .hu_ms_op        (hu_ms_op),
      .hu_ms_row       (hu_ms_row),
      .hu_ms_value     (hu_ms_value),
      .hu_ms_mask      (hu_ms_mask),
      .hu_ms_priority  (hu_ms_priority),
      .hu_ms_rule_id   (hu_ms_rule_id),
      .hu_ms_version   (hu_ms_version),
      .hu_ms_poison    (hu_ms_poison),
      .hu_ms_state     (hu_ms_state),
      .hu_ms_bank_en   (hu_ms_bank_en),
      .hu_ms_pair      (hu_ms_pair),
      .as_init_done    (as_init_done),
      .ss_init_done    (ss_init_done),
      .rt_init_done    (rt_init_done),
      .hc_init_done    (hc_init_done),
      .hu_ms_src_row   (hu_ms_src_row),
      .ms_ue_gnt       (gate_ms_ue_gnt),
      .ms_ue_rsp_valid (gate_ms_ue_rsp_valid),
      .ms_sc_gnt       (gate_ms_sc_gnt),
      .ms_sc_rsp_valid (gate_ms_sc_rsp_valid),
      .ms_hu_gnt       (gate_ms_hu_gnt),
      .ms_hu_rsp_valid (gate_ms_hu_rsp_valid),
      .ms_ta_op        (gate_ms_ta_op),
      .ms_ta_row       (gate_ms_ta_row),
      .ms_ta_src_row   (gate_ms_ta_src_row),
      .ms_ta_value     (gate_ms_ta_value),
      .ms_ta_mask      (gate_ms_ta_mask),
      .ms_ta_priority  (gate_ms_ta_priority),
      .ms_ta_rule_id   (gate_ms_ta_rule_id),
      .ms_ta_version   (gate_ms_ta_version),
      .ms_ta_poison    (gate_ms_ta_poison),
      .ms_ta_state     (gate_ms_ta_state),
      .ms_ta_bank_en   (gate_ms_ta_bank_en),
      .ms_ta_pair      (gate_ms_ta_pair),
      .ms_ta_ovl_one   (gate_ms_ta_ovl_one),
      .ms_ta_ovl_zero  (gate_ms_ta_ovl_zero),
      .ms_ta_ovl_bank  (gate_ms_ta_ovl_bank),
      .ms_slot_vec     (gate_ms_slot_vec),
      .ms_init_done    (gate_ms_init_done),
      .frame_phase     (gate_frame_phase),
      .frame_wrapped   (gate_frame_wrapped),
      .init_state      (gate_init_state),
      .sweep_row       (gate_sweep_row),
      .scrub_slot      (gate_scrub_slot),
      .ue_slot         (gate_ue_slot),
      .sc_slot         (gate_sc_slot),
      .hu_slot         (gate_hu_slot)
  );

  // Reset in the first cycle
  reg first;

  initial first = 1'b1;

  always @(posedge clk) first <= 1'b0;

  always @(*) begin
    if (first) assume (!rst_n);
    assume (hu_ms_op == DNB_OP_NOP || hu_ms_op == DNB_OP_WRITE || hu_ms_op == DNB_OP_READ);
  end

  // Every output and register equal in every cycle, and the source row
  // wherever it is read, which is in a MOVE only (dnb_ta_array,
  // dnb_sc_mirror, dnb_sc_scrub)
  always @(*) begin
    if (!first) begin
      assert (gold_frame_phase == gate_frame_phase);
      assert (gold_frame_wrapped == gate_frame_wrapped);
      assert (gold_init_state == gate_init_state);
      assert (gold_sweep_row == gate_sweep_row);
      assert (gold_scrub_slot == gate_scrub_slot);
      assert (gold_ue_slot == gate_ue_slot);
      assert (gold_sc_slot == gate_sc_slot);
      assert (gold_hu_slot == gate_hu_slot);
      assert (gold_ms_ue_gnt == gate_ms_ue_gnt);
      assert (gold_ms_ue_rsp_valid == gate_ms_ue_rsp_valid);
      assert (gold_ms_sc_gnt == gate_ms_sc_gnt);
      assert (gold_ms_sc_rsp_valid == gate_ms_sc_rsp_valid);
      assert (gold_ms_hu_gnt == gate_ms_hu_gnt);
      assert (gold_ms_hu_rsp_valid == gate_ms_hu_rsp_valid);
      assert (gold_ms_ta_op == gate_ms_ta_op);
      assert (gold_ms_ta_row == gate_ms_ta_row);
      if (gold_ms_ta_op == DNB_OP_MOVE) assert (gold_ms_ta_src_row == gate_ms_ta_src_row);
      assert (gold_ms_ta_value == gate_ms_ta_value);
      assert (gold_ms_ta_mask == gate_ms_ta_mask);
      assert (gold_ms_ta_priority == gate_ms_ta_priority);
      assert (gold_ms_ta_rule_id == gate_ms_ta_rule_id);
      assert (gold_ms_ta_version == gate_ms_ta_version);
      assert (gold_ms_ta_poison == gate_ms_ta_poison);
      assert (gold_ms_ta_state == gate_ms_ta_state);
      assert (gold_ms_ta_bank_en == gate_ms_ta_bank_en);
      assert (gold_ms_ta_pair == gate_ms_ta_pair);
      assert (gold_ms_ta_ovl_one == gate_ms_ta_ovl_one);
      assert (gold_ms_ta_ovl_zero == gate_ms_ta_ovl_zero);
      assert (gold_ms_ta_ovl_bank == gate_ms_ta_ovl_bank);
      assert (gold_ms_slot_vec == gate_ms_slot_vec);
      assert (gold_ms_init_done == gate_ms_init_done);
    end
  end

  // A host grant and a MOVE both take place
  always @(posedge clk) begin
    if (!first) begin
      cover (gold_ms_hu_gnt);
      cover (gold_ms_ta_op == DNB_OP_MOVE);
    end
  end

endmodule
