// =============================================================================
// dnb_fv_place_env.sv : placement and array under a command driver
// =============================================================================

module dnb_fv_place_env #(
    parameter int STIM_W     = 64,
    parameter bit FREE_START = 1'b0
) (
    input logic              clk,
    input logic              rst_n,
    input logic [STIM_W-1:0] stim
);

  `include "dnb_params.vh"
  `include "dnb_entry_defs.vh"
  `include "dnb_key_defs.vh"

  // ===========================================================================
  // Proof size
  // ===========================================================================
  localparam int BANKS = 2;
  localparam int ROWS = 4;
  localparam int KEY_W = 8;
  localparam int ENTRIES = BANKS * ROWS;
  localparam int AW = $clog2(ENTRIES);
  localparam int VALUE_W = 2 * KEY_W;
  localparam int CONTENT_W = 2 * KEY_W + DNB_PRI_W + DNB_RID_W + 1;

  // Rule IDs 0 to 3, priorities 0 to 3, up to four entries a rule
  localparam int RULES = 4;
  localparam int RULE_AW = 2;
  localparam int PRI_USED = 2;
  localparam int COUNT_W = 4;

  // Completion codes of the placement
  localparam logic [1:0] PL_OK = 2'd0;
  localparam logic [1:0] PL_NO_SLOT = 2'd1;

  // ===========================================================================
  // Stimulus fields
  // ===========================================================================
  wire                 pick_valid = stim[0];
  wire  [         1:0] pick_opcode = stim[2:1];
  wire  [ RULE_AW-1:0] pick_rule = stim[4:3];
  wire  [         1:0] pick_profile = stim[6:5];
  wire  [PRI_USED-1:0] pick_priority = stim[8:7];
  wire  [         1:0] pick_entries = stim[10:9];
  wire  [ VALUE_W-1:0] pick_value = stim[26:11];
  wire  [ VALUE_W-1:0] pick_mask = stim[42:27];
  wire                 pick_grant = stim[43];
  wire                 pick_go = stim[44];
  wire  [         3:0] pick_bind = stim[48:45];
  wire                 pick_shadow = stim[49];

  // verilator lint_off UNUSEDSIGNAL
  wire  [  STIM_W-1:0] stim_unused = stim;
  // verilator lint_on UNUSEDSIGNAL

  // Registers that hold the start table are left without reset in a free
  // start, so the prover picks their first values.
  wire                 table_rst_n = FREE_START ? 1'b1 : rst_n;

  // ===========================================================================
  // Bank binding
  // ===========================================================================
  // The binding is taken from the stimulus once after reset, and an IPv6
  // code on one bank only becomes IPv4.
  logic [         3:0] bind_q;
  logic                bind_set_q;
  logic [         3:0] bind_legal;

  always_comb begin
    bind_legal = pick_bind;
    if ((pick_bind[1:0] == DNB_BIND_IPV6) != (pick_bind[3:2] == DNB_BIND_IPV6)) begin
      if (pick_bind[1:0] == DNB_BIND_IPV6) bind_legal[1:0] = DNB_BIND_IPV4;
      if (pick_bind[3:2] == DNB_BIND_IPV6) bind_legal[3:2] = DNB_BIND_IPV4;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bind_set_q <= 1'b0;
    end else begin
      bind_set_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!bind_set_q) bind_q <= bind_legal;
  end

  wire bind_ok = (bind_q[1:0] == DNB_BIND_IPV6) == (bind_q[3:2] == DNB_BIND_IPV6);

  function automatic logic [BANKS-1:0] banks_of(input logic [1:0] profile);
    logic [BANKS-1:0] banks;
    for (int bank = 0; bank < BANKS; bank++) banks[bank] = bind_q[2*bank+:2] == profile + 2'd1;
    return banks;
  endfunction

  // ===========================================================================
  // Nets
  // ===========================================================================
  logic                           pl_clear;
  logic                           pl_budget_clear;
  logic                           pl_place;
  logic                           pl_bcast;
  logic                           pl_done;
  logic [                    1:0] pl_status;
  logic [                   15:0] pl_moves;
  logic                           pl_idle;

  logic                           ue_ms_req;
  logic [           DNB_OP_W-1:0] ue_ms_op;
  logic [                 AW-1:0] ue_ms_row;
  logic [                 AW-1:0] ue_ms_src_row;
  logic [            VALUE_W-1:0] ue_ms_value;
  logic [            VALUE_W-1:0] ue_ms_mask;
  logic [          DNB_PRI_W-1:0] ue_ms_priority;
  logic [          DNB_RID_W-1:0] ue_ms_rule_id;
  logic                           ue_ms_version;
  logic                           ue_ms_poison;
  logic [        DNB_STATE_W-1:0] ue_ms_state;
  logic [              BANKS-1:0] ue_ms_bank_en;
  logic                           ue_ms_pair;
  logic                           ms_ue_gnt;
  logic                           ms_ue_rsp_valid;

  logic [           DNB_OP_W-1:0] ms_ta_op;
  logic [                 AW-1:0] ms_ta_row;
  logic [                 AW-1:0] ms_ta_src_row;
  logic [            VALUE_W-1:0] ms_ta_value;
  logic [            VALUE_W-1:0] ms_ta_mask;
  logic [          DNB_PRI_W-1:0] ms_ta_priority;
  logic [          DNB_RID_W-1:0] ms_ta_rule_id;
  logic                           ms_ta_version;
  logic                           ms_ta_poison;
  logic [        DNB_STATE_W-1:0] ms_ta_state;
  logic [              BANKS-1:0] ms_ta_bank_en;
  logic                           ms_ta_pair;
  logic [            VALUE_W-1:0] ms_ta_ovl_one;
  logic [            VALUE_W-1:0] ms_ta_ovl_zero;
  logic [              BANKS-1:0] ms_ta_ovl_bank;

  logic [            ENTRIES-1:0] ta_ovl_hit;
  logic [            ENTRIES-1:0] ta_ovl_prec;
  logic                           ta_ovl_err;
  logic                           ta_err_any;
  logic [            ENTRIES-1:0] ta_row_free;
  logic [  ENTRIES*DNB_RID_W-1:0] ta_row_rule_id;
  logic [            ENTRIES-1:0] ta_row_version;
  logic [            ENTRIES-1:0] ta_row_error;
  logic [            ENTRIES-1:0] ta_row_fault;
  logic [ENTRIES*DNB_STATE_W-1:0] ta_row_state;

  logic                           ue_ss_req;
  logic                           ss_ue_ack;
  logic                           ue_ss_we;
  logic [                 AW-1:0] ue_ss_addr;
  logic [          CONTENT_W-1:0] ue_ss_wdata;
  logic                           ss_ue_rvalid;
  logic [          CONTENT_W-1:0] ss_ue_rdata;

  // ===========================================================================
  // Command driver
  // ===========================================================================
  // The driver stands for the engine. It takes a command from the stimulus
  // when it is idle, places the rule's entries one at a time, and commits,
  // swaps or retires with one broadcast. Each placement and broadcast starts
  // in any cycle from the one the engine could use on, so every spacing
  // that the engine gives is included.
  localparam logic [2:0] D_IDLE = 3'd0;
  localparam logic [2:0] D_PLACE = 3'd1;
  localparam logic [2:0] D_PLACE_WAIT = 3'd2;
  localparam logic [2:0] D_BCAST = 3'd3;
  localparam logic [2:0] D_BCAST_WAIT = 3'd4;
  localparam logic [2:0] D_SCALE = 3'd5;

  localparam logic [1:0] OP_INSERT = 2'd0;
  localparam logic [1:0] OP_DELETE = 2'd1;
  localparam logic [1:0] OP_MODIFY = 2'd2;

  logic [         2:0] drv_state;
  logic [         1:0] cmd_op_q;
  logic [ RULE_AW-1:0] cmd_rule_q;
  logic [         1:0] cmd_profile_q;
  logic [PRI_USED-1:0] cmd_priority_q;
  logic                cmd_version_q;
  logic [ COUNT_W-1:0] cmd_entries_q;
  logic [ COUNT_W-1:0] cmd_placed_q;
  logic                cmd_failed_q;
  logic [ VALUE_W-1:0] ent_value_q;
  logic [ VALUE_W-1:0] ent_mask_q;
  logic [DNB_OP_W-1:0] bcast_op_q;
  logic                bcast_version_q;

  // Rule ledger, as the rule table would hold it
  logic [   RULES-1:0] live_q;
  logic [   RULES-1:0] version_q;
  logic [         1:0] profile_q       [RULES];
  logic [PRI_USED-1:0] priority_q      [RULES];
  logic [ COUNT_W-1:0] count_q         [RULES];

  // Free positions of a profile, a pair counting once
  localparam int FREE_W = $clog2(ENTRIES + 1);

  logic [4*FREE_W-1:0] free_count;

  function automatic logic [COUNT_W-1:0] free_of(input logic [1:0] profile);
    logic [1:0] code;
    code = profile + 2'd1;
    return COUNT_W'(free_count[code*FREE_W+:FREE_W]);
  endfunction

  // Command decode, with the engine's refusals of a rule that is unknown or
  // already in use, a profile without banks and too few free positions
  wire [COUNT_W-1:0] pick_count = COUNT_W'(pick_entries) + 1'b1;
  wire [1:0] new_profile = (pick_opcode == OP_MODIFY) ? profile_q[pick_rule] : pick_profile;
  wire is_delete = pick_opcode == OP_DELETE;
  wire is_modify = pick_opcode == OP_MODIFY;
  wire pick_legal = is_delete ? live_q[pick_rule] : is_modify ? live_q[pick_rule] && free_of(
      new_profile
  ) >= pick_count : !live_q[pick_rule] && pick_profile != 2'd3 && banks_of(
      pick_profile
  ) != '0 && free_of(
      pick_profile
  ) >= pick_count;

  wire ready;
  wire cmd_take = ready && (drv_state == D_IDLE) && pick_valid && pick_legal;

  // The scale of a command starts from its profile, its entry count and the
  // profile's free positions, before its first placement
  wire pl_scale_start = drv_state == D_SCALE;
  wire pair = cmd_profile_q + 2'd1 == DNB_BIND_IPV6;
  wire [VALUE_W-1:0] half_keep = pair ? '1 : {{KEY_W{1'b0}}, {KEY_W{1'b1}}};

  assign pl_clear = cmd_take;
  assign pl_budget_clear = cmd_take;
  assign pl_place = (drv_state == D_PLACE) && pl_idle && pick_go;
  assign pl_bcast = (drv_state == D_BCAST) && pl_idle && pick_go;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drv_state       <= D_IDLE;
      cmd_op_q        <= OP_INSERT;
      cmd_rule_q      <= '0;
      cmd_profile_q   <= '0;
      cmd_priority_q  <= '0;
      cmd_version_q   <= 1'b0;
      cmd_entries_q   <= '0;
      cmd_placed_q    <= '0;
      cmd_failed_q    <= 1'b0;
      ent_value_q     <= '0;
      ent_mask_q      <= '0;
      bcast_op_q      <= DNB_OP_NOP;
      bcast_version_q <= 1'b0;
    end else begin
      case (drv_state)
        D_IDLE: begin
          if (cmd_take) begin
            cmd_op_q       <= pick_opcode == 2'd3 ? OP_INSERT : pick_opcode;
            cmd_rule_q     <= pick_rule;
            cmd_profile_q  <= new_profile;
            cmd_priority_q <= pick_priority;
            cmd_entries_q  <= pick_count;
            cmd_placed_q   <= '0;
            cmd_failed_q   <= 1'b0;
            cmd_version_q  <= ~version_q[pick_rule];
            ent_value_q    <= pick_value;
            ent_mask_q     <= pick_mask;
            if (is_delete) begin
              drv_state       <= D_BCAST;
              bcast_op_q      <= DNB_OP_RETIRE;
              bcast_version_q <= version_q[pick_rule];
            end else begin
              drv_state <= D_SCALE;
            end
          end
        end

        D_SCALE: begin
          drv_state <= D_PLACE;
        end

        D_PLACE: begin
          if (pl_place) drv_state <= D_PLACE_WAIT;
        end

        D_PLACE_WAIT: begin
          if (pl_done) begin
            if (pl_status == PL_OK) begin
              cmd_placed_q <= cmd_placed_q + 1'b1;
              ent_value_q  <= pick_value;
              ent_mask_q   <= pick_mask;
              if (cmd_placed_q + 1'b1 == cmd_entries_q) begin
                drv_state       <= D_BCAST;
                bcast_op_q      <= (cmd_op_q == OP_MODIFY) ? DNB_OP_SWAP : DNB_OP_COMMIT;
                bcast_version_q <= cmd_version_q;
              end else begin
                drv_state <= D_PLACE;
              end
            end else begin
              // Rollback of the rule's own entries
              drv_state       <= D_BCAST;
              cmd_failed_q    <= 1'b1;
              bcast_op_q      <= DNB_OP_RETIRE;
              bcast_version_q <= cmd_version_q;
            end
          end
        end

        D_BCAST: begin
          if (pl_bcast) drv_state <= D_BCAST_WAIT;
        end

        D_BCAST_WAIT: begin
          if (pl_done) drv_state <= D_IDLE;
        end

        default: drv_state <= D_IDLE;
      endcase
    end
  end

  wire cmd_end = (drv_state == D_BCAST_WAIT) && pl_done;

  // Ledger update when the broadcast of a command completes
  always_ff @(posedge clk or negedge table_rst_n) begin
    if (!table_rst_n) begin
      live_q    <= '0;
      version_q <= '0;
      for (int rule = 0; rule < RULES; rule++) begin
        profile_q[rule]  <= '0;
        priority_q[rule] <= '0;
        count_q[rule]    <= '0;
      end
    end else if (cmd_end && !cmd_failed_q) begin
      if (cmd_op_q == OP_DELETE) begin
        live_q[cmd_rule_q]  <= 1'b0;
        count_q[cmd_rule_q] <= '0;
      end else begin
        live_q[cmd_rule_q]     <= 1'b1;
        version_q[cmd_rule_q]  <= cmd_version_q;
        profile_q[cmd_rule_q]  <= cmd_profile_q;
        priority_q[cmd_rule_q] <= cmd_priority_q;
        count_q[cmd_rule_q]    <= cmd_entries_q;
      end
    end
  end

  // ===========================================================================
  // Placement
  // ===========================================================================
  dnb_ue_place #(
      .BANKS(BANKS),
      .ROWS (ROWS),
      .KEY_W(KEY_W)
  ) u_place (
      .clk                (clk),
      .rst_n              (rst_n),
      .pl_clear           (pl_clear),
      .pl_budget_clear    (pl_budget_clear),
      .pl_place           (pl_place),
      .pl_bcast           (pl_bcast),
      .pl_purge           (1'b0),
      .pl_bcast_op        (bcast_op_q),
      .pl_bcast_version   (bcast_version_q),
      .pl_value           (ent_value_q & half_keep),
      .pl_mask            (ent_mask_q & half_keep),
      .pl_priority        (DNB_PRI_W'(cmd_priority_q)),
      .pl_rule_id         (DNB_RID_W'(cmd_rule_q)),
      .pl_version         (cmd_version_q),
      .pl_pair            (pair),
      .pl_bank_en         (banks_of(cmd_profile_q)),
      .pl_scale_start     (pl_scale_start),
      .pl_scale_entries   (10'(cmd_entries_q)),
      .pl_scale_free      (11'(free_of(cmd_profile_q))),
      .pl_done            (pl_done),
      .pl_status          (pl_status),
      .pl_moves           (pl_moves),
      .pl_idle            (pl_idle),
      .ue_sc_repair_wait  (),
      .sc_ue_hard_fault   (1'b0),
      .ta_ovl_hit         (ta_ovl_hit),
      .ta_ovl_prec        (ta_ovl_prec),
      .ta_ovl_err         (ta_ovl_err),
      .ta_err_any         (ta_err_any),
      .ta_row_free        (ta_row_free),
      .ta_row_rule_id     (ta_row_rule_id),
      .ta_row_error       (ta_row_error),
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
      .ue_ss_req          (ue_ss_req),
      .ue_ss_we           (ue_ss_we),
      .ue_ss_addr         (ue_ss_addr),
      .ue_ss_wdata        (ue_ss_wdata),
      .ss_ue_ack          (ss_ue_ack),
      .ss_ue_rvalid       (ss_ue_rvalid),
      .ss_ue_rdata        (ss_ue_rdata),
      .ss_ue_uncorrectable(1'b0)
  );

  // ===========================================================================
  // Slot model
  // ===========================================================================
  // A request is granted in any cycle that the stimulus picks, the operation
  // reaches the array from a register in the next cycle and the response
  // follows one cycle later, as in the scheduler. The scheduler grants only
  // in the slot of each frame and may give slots to the scrubber, so every
  // grant it makes is one of these. From reset the model first writes every
  // row FREE with zero contents, as the scheduler's sweep does.
  logic          sweep_q;
  logic          sweep_tail_q;
  logic [AW-1:0] sweep_row_q;
  logic          slot_q;

  assign ready     = bind_set_q && !sweep_q && !sweep_tail_q;
  assign ms_ue_gnt = ue_ms_req && pick_grant && ready;

  // Overlap key as the scheduler forms it, the odd bank on the high half of
  // a pair
  wire [  KEY_W-1:0] low_value = ue_ms_value[KEY_W-1:0];
  wire [  KEY_W-1:0] low_mask = ue_ms_mask[KEY_W-1:0];
  wire [  KEY_W-1:0] odd_value = ue_ms_pair ? ue_ms_value[VALUE_W-1:KEY_W] : low_value;
  wire [  KEY_W-1:0] odd_mask = ue_ms_pair ? ue_ms_mask[VALUE_W-1:KEY_W] : low_mask;
  wire [VALUE_W-1:0] overlap_one = {odd_value | odd_mask, low_value | low_mask};
  wire [VALUE_W-1:0] overlap_zero = {~odd_value | odd_mask, ~low_value | low_mask};
  wire [  BANKS-1:0] overlap_bank = (ms_ue_gnt && ue_ms_op == DNB_OP_OVERLAP) ? ue_ms_bank_en : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_q         <= !FREE_START;
      sweep_tail_q    <= 1'b0;
      sweep_row_q     <= '0;
      slot_q          <= 1'b0;
      ms_ue_rsp_valid <= 1'b0;
      ms_ta_op        <= DNB_OP_NOP;
      ms_ta_row       <= '0;
      ms_ta_src_row   <= '0;
      ms_ta_value     <= '0;
      ms_ta_mask      <= '0;
      ms_ta_priority  <= '0;
      ms_ta_rule_id   <= '0;
      ms_ta_version   <= 1'b0;
      ms_ta_poison    <= 1'b0;
      ms_ta_state     <= DNB_ST_FREE;
      ms_ta_bank_en   <= '0;
      ms_ta_pair      <= 1'b0;
      ms_ta_ovl_one   <= '0;
      ms_ta_ovl_zero  <= '0;
      ms_ta_ovl_bank  <= '0;
    end else if (sweep_q) begin
      sweep_row_q <= sweep_row_q + 1'b1;
      if (sweep_row_q == AW'(ENTRIES - 1)) sweep_q <= 1'b0;
      sweep_tail_q   <= 1'b1;
      ms_ta_op       <= DNB_OP_WRITE;
      ms_ta_row      <= sweep_row_q;
      ms_ta_ovl_bank <= '0;
    end else begin
      sweep_tail_q    <= 1'b0;
      slot_q          <= ms_ue_gnt;
      ms_ue_rsp_valid <= slot_q;
      ms_ta_op        <= ms_ue_gnt ? ue_ms_op : DNB_OP_NOP;
      ms_ta_row       <= ue_ms_row;
      ms_ta_src_row   <= ue_ms_src_row;
      ms_ta_value     <= ue_ms_value;
      ms_ta_mask      <= ue_ms_mask;
      ms_ta_priority  <= ue_ms_priority;
      ms_ta_rule_id   <= ue_ms_rule_id;
      ms_ta_version   <= ue_ms_version;
      ms_ta_poison    <= ue_ms_poison;
      ms_ta_state     <= ue_ms_state;
      ms_ta_bank_en   <= ue_ms_bank_en;
      ms_ta_pair      <= ue_ms_pair;
      ms_ta_ovl_one   <= overlap_one;
      ms_ta_ovl_zero  <= overlap_zero;
      ms_ta_ovl_bank  <= overlap_bank;
    end
  end

  // ===========================================================================
  // Ternary array, no lookups
  // ===========================================================================
  // verilator lint_off PINCONNECTEMPTY
  dnb_ta_array #(
      .BANKS(BANKS),
      .ROWS (ROWS),
      .KEY_W(KEY_W)
  ) u_ta (
      .clk             (clk),
      .rst_n           (table_rst_n),
      .kb_ta_key_s2    ({BANKS * KEY_W{1'b0}}),
      .kb_ta_bank_en_s2({BANKS{1'b0}}),
      .kb_ta_pair_s2   (1'b0),
      .ta_hit_s3       (),
      .ta_pair_s3      (),
      .ta_row_rule_id  (ta_row_rule_id),
      .ta_row_version  (ta_row_version),
      .ta_row_error    (ta_row_error),
      .ta_row_fault    (ta_row_fault),
      .ta_row_free     (ta_row_free),
      .ta_row_state    (ta_row_state),
      .ta_bank_empty   (),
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
  // verilator lint_on PINCONNECTEMPTY

  // ===========================================================================
  // Shadow store model
  // ===========================================================================
  // The engine port of the store: ack in any cycle that the stimulus picks,
  // read data two cycles after the ack, no check bits. The store puts the
  // engine first but gives a cycle to its background scrub now and then, so
  // an engine request can wait.
  assign ss_ue_ack = ue_ss_req && pick_shadow;

  logic [CONTENT_W-1:0] shadow_q  [ENTRIES];
  logic [          1:0] ss_read_q;
  logic [CONTENT_W-1:0] ss_data_q [      2];

  assign ss_ue_rvalid = ss_read_q[1];
  assign ss_ue_rdata  = ss_data_q[1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ss_read_q    <= 2'b00;
      ss_data_q[0] <= '0;
      ss_data_q[1] <= '0;
    end else begin
      ss_read_q    <= {ss_read_q[0], ss_ue_ack && !ue_ss_we};
      ss_data_q[0] <= shadow_q[ue_ss_addr];
      ss_data_q[1] <= ss_data_q[0];
    end
  end

  always_ff @(posedge clk or negedge table_rst_n) begin
    if (!table_rst_n) begin
      for (int entry = 0; entry < ENTRIES; entry++) shadow_q[entry] <= '0;
    end else if (ss_ue_ack && ue_ss_we) begin
      shadow_q[ue_ss_addr] <= ue_ss_wdata;
    end
  end

  // ===========================================================================
  // Table checks
  // ===========================================================================
  localparam int ROW_VIEW_W = 2 * KEY_W + DNB_PRI_W + DNB_RID_W + 3 + DNB_STATE_W;

  logic [    ENTRIES*KEY_W-1:0] row_values;
  logic [    ENTRIES*KEY_W-1:0] row_masks;
  logic [ENTRIES*DNB_PRI_W-1:0] row_priorities;
  logic [          ENTRIES-1:0] row_poison;
  logic [          ENTRIES-1:0] row_parity;
  logic [ENTRIES*CONTENT_W-1:0] shadow_words;
  logic [          2*RULES-1:0] rule_profiles;
  logic [  RULES*DNB_PRI_W-1:0] rule_priorities;
  logic [    RULES*COUNT_W-1:0] rule_counts;

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_view
    for (genvar row = 0; row < ROWS; row++) begin : g_row
      localparam int E = bank * ROWS + row;
      assign row_values[E*KEY_W+:KEY_W]             = u_ta.g_bank[bank].u_bank.ta_value_q[row];
      assign row_masks[E*KEY_W+:KEY_W]              = u_ta.g_bank[bank].u_bank.ta_mask_q[row];
      assign row_priorities[E*DNB_PRI_W+:DNB_PRI_W] = u_ta.g_bank[bank].u_bank.ta_priority_q[row];
      assign row_poison[E]                          = u_ta.g_bank[bank].u_bank.ta_poison_q[row];
      assign row_parity[E]                          = u_ta.g_bank[bank].u_bank.ta_parity_q[row];
      assign shadow_words[E*CONTENT_W+:CONTENT_W]   = shadow_q[E];
    end
  end

  for (genvar rule = 0; rule < RULES; rule++) begin : g_rule_view
    assign rule_profiles[2*rule+:2]                   = profile_q[rule];
    assign rule_priorities[rule*DNB_PRI_W+:DNB_PRI_W] = DNB_PRI_W'(priority_q[rule]);
    assign rule_counts[rule*COUNT_W+:COUNT_W]         = count_q[rule];
  end

  logic [   ENTRIES*ENTRIES-1:0] pair_ok;
  logic                          order_ok;
  logic                          order_changed_ok;
  logic [             RULES-1:0] count_ok;
  logic [           ENTRIES-1:0] partition_ok;
  logic [           ENTRIES-1:0] shadow_row_ok;
  logic                          shadow_ok;
  logic                          health_ok;
  logic                          slot_ok;
  logic [ENTRIES*ROW_VIEW_W-1:0] row_views;

  dnb_fv_check #(
      .BANKS        (BANKS),
      .ROWS         (ROWS),
      .KEY_W        (KEY_W),
      .RULES        (RULES),
      .COUNT_W      (COUNT_W),
      .SHADOW       (1'b1),
      .RULE_PRIORITY(1'b1),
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
      .rule_live       (live_q),
      .rule_version    (version_q),
      .rule_profile    (rule_profiles),
      .rule_priority   (rule_priorities),
      .rule_count      (rule_counts),
      .op_check        (ready),
      .op              (ms_ta_op),
      .op_row          (ms_ta_row),
      .op_src_row      (ms_ta_src_row),
      .op_pair         (ms_ta_pair),
      .pair_ok         (pair_ok),
      .order_ok        (order_ok),
      .order_changed_ok(order_changed_ok),
      .count_ok        (count_ok),
      .partition_ok    (partition_ok),
      .shadow_row_ok   (shadow_row_ok),
      .shadow_ok       (shadow_ok),
      .health_ok       (health_ok),
      .slot_ok         (slot_ok),
      .free_count      (free_count),
      .row_views       (row_views)
  );

  // A rule in use has entries and a rule not in use has none in the ledger
  logic ledger_ok;

  always_comb begin
    ledger_ok = 1'b1;
    for (int rule = 0; rule < RULES; rule++) begin
      if (live_q[rule] == (count_q[rule] == '0)) ledger_ok = 1'b0;
    end
  end

  wire  count_all_ok = &count_ok && &partition_ok && ledger_ok;

  // The whole table invariant, which a free start assumes and every cycle
  // between commands must show again
  wire  table_ok = bind_ok && order_ok && count_all_ok && shadow_ok && health_ok;
  wire  between = ready && (drv_state == D_IDLE);

  // Nothing changes the table between commands, so the proof checks the
  // table once, in the first cycle after each command.
  logic ended_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ended_q <= 1'b0;
    end else begin
      ended_q <= cmd_end;
    end
  end

  wire settled = between && ended_q;

  // No placement or broadcast fails for a reason other than NO_SLOT, since
  // no error is injected
  wire status_ok = !pl_done || pl_status == PL_OK || pl_status == PL_NO_SLOT && drv_state == D_PLACE_WAIT;

  // Cycles before the first command, in which nothing changes the table
  logic started_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started_q <= 1'b0;
    end else if (cmd_take) begin
      started_q <= 1'b1;
    end
  end

  // ===========================================================================
  // Commands completed
  // ===========================================================================
  // Commands that completed OK, in all and after at least one move, for the
  // covers of the proof depth and for the simulation's report
  logic [1:0] ok_done_q;
  logic [1:0] insert_done_q;
  logic [1:0] moved_done_q;

  wire        cmd_ok = cmd_end && !cmd_failed_q;
  wire        cmd_placed = cmd_ok && cmd_op_q != OP_DELETE;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ok_done_q     <= 2'd0;
      insert_done_q <= 2'd0;
      moved_done_q  <= 2'd0;
    end else begin
      if (cmd_ok && ok_done_q != 2'd3) ok_done_q <= ok_done_q + 2'd1;
      if (cmd_placed && insert_done_q != 2'd3) insert_done_q <= insert_done_q + 2'd1;
      if (cmd_placed && pl_moves != 16'd0 && moved_done_q != 2'd3) begin
        moved_done_q <= moved_done_q + 2'd1;
      end
    end
  end

endmodule
