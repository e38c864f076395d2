// =============================================================================
// dnb_fv_exec.sv : array operations and rule counts under cut decisions
// =============================================================================

module dnb_fv_exec #(
    parameter int STIM_W = 64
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

  // Rule IDs 0 to 3, up to four entries a rule
  localparam int RULES = 4;
  localparam int RULE_AW = 2;
  localparam int COUNT_W = 4;

  // ===========================================================================
  // Stimulus fields
  // ===========================================================================
  wire  [        3:0] pick_bind = stim[3:0];
  wire                pick_take = stim[4];
  wire  [        1:0] pick_opcode = stim[6:5];
  wire  [RULE_AW-1:0] pick_rule = stim[8:7];
  wire  [        1:0] pick_profile = stim[10:9];
  wire  [        1:0] pick_entries = stim[12:11];
  wire  [        1:0] pick_priority = stim[14:13];
  wire                pick_issue = stim[15];
  wire  [        1:0] pick_kind = stim[17:16];
  wire  [     AW-1:0] pick_row = stim[20:18];
  wire  [     AW-1:0] pick_src = stim[23:21];
  wire  [VALUE_W-1:0] pick_value = stim[39:24];
  wire  [VALUE_W-1:0] pick_mask = stim[55:40];

  // verilator lint_off UNUSEDSIGNAL
  wire  [ STIM_W-1:0] stim_unused = stim;
  // verilator lint_on UNUSEDSIGNAL

  // ===========================================================================
  // Bank binding
  // ===========================================================================
  wire [3:0] bind_q;
  wire       bind_set_q;

  dnb_fv_bind u_bind (
      .clk       (clk),
      .rst_n     (rst_n),
      .pick_bind (pick_bind),
      .bind_q    (bind_q),
      .bind_set_q(bind_set_q)
  );

  function automatic logic [BANKS-1:0] banks_of(input logic [1:0] profile);
    logic [BANKS-1:0] banks;
    for (int bank = 0; bank < BANKS; bank++) banks[bank] = bind_q[2*bank+:2] == profile + 2'd1;
    return banks;
  endfunction

  function automatic int bank_of(input int row);
    return row / ROWS;
  endfunction

  // ===========================================================================
  // Nets
  // ===========================================================================
  logic                           ue_ms_req;
  logic [           DNB_OP_W-1:0] ue_ms_op;
  logic [                 AW-1:0] ue_ms_row;
  logic [                 AW-1:0] ue_ms_src_row;
  logic [            VALUE_W-1:0] ue_ms_value;
  logic [            VALUE_W-1:0] ue_ms_mask;
  logic [          DNB_PRI_W-1:0] ue_ms_priority;
  logic [          DNB_RID_W-1:0] ue_ms_rule_id;
  logic                           ue_ms_version;
  logic [        DNB_STATE_W-1:0] ue_ms_state;
  logic [              BANKS-1:0] ue_ms_bank_en;
  logic                           ue_ms_pair;
  logic                           ms_ue_gnt;
  logic                           ms_ue_rsp_valid;
  logic                           ms_init_done;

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

  logic                           ta_err_any;
  logic [            ENTRIES-1:0] ta_row_free;
  logic [  ENTRIES*DNB_RID_W-1:0] ta_row_rule_id;
  logic [            ENTRIES-1:0] ta_row_version;
  logic [            ENTRIES-1:0] ta_row_error;
  logic [ENTRIES*DNB_STATE_W-1:0] ta_row_state;

  // ===========================================================================
  // Command driver with the placement decision cut
  // ===========================================================================
  // The driver stands for the engine's command sequence, and its requests
  // stand for the placement unit's port. Every request meets what the
  // decision proof guarantees of that port: a WRITE or MOVE goes to a free
  // position of the command's profile, a MOVE takes a VALID entry of
  // another rule in that profile with its own words, and a broadcast
  // carries the command's rule ID and version. Otherwise the choice of row,
  // key and kind of request is free.
  localparam logic [1:0] OP_INSERT = 2'd0;
  localparam logic [1:0] OP_DELETE = 2'd1;
  localparam logic [1:0] OP_MODIFY = 2'd2;

  localparam logic [1:0] C_IDLE = 2'd0;
  localparam logic [1:0] C_PLACE = 2'd1;
  localparam logic [1:0] C_BCAST = 2'd2;

  localparam logic [1:0] K_SEARCH = 2'd0;
  localparam logic [1:0] K_MOVE = 2'd1;
  localparam logic [1:0] K_WRITE = 2'd2;
  localparam logic [1:0] K_FAIL = 2'd3;

  logic [            1:0] cmd_state;
  logic [            1:0] cmd_op_q;
  logic [    RULE_AW-1:0] cmd_rule_q;
  logic [            1:0] cmd_profile_q;
  logic [            1:0] cmd_priority_q;
  logic                   cmd_version_q;
  logic [    COUNT_W-1:0] cmd_entries_q;
  logic [    COUNT_W-1:0] cmd_written_q;
  logic                   cmd_failed_q;

  // Rule ledger
  logic [      RULES-1:0] live_q;
  logic [      RULES-1:0] version_q;
  logic [            1:0] profile_q                                        [  RULES];
  logic [    COUNT_W-1:0] count_q                                          [  RULES];

  // Request register and the operation in flight
  logic                   req_q;
  logic                   busy_q;
  logic                   slot_q;

  wire  [      BANKS-1:0] cmd_banks = banks_of(cmd_profile_q);
  wire                    cmd_pair = cmd_profile_q + 2'd1 == DNB_BIND_IPV6;

  // Row views
  logic [DNB_STATE_W-1:0] row_state                                        [ENTRIES];
  logic [      KEY_W-1:0] row_value                                        [ENTRIES];
  logic [      KEY_W-1:0] row_mask                                         [ENTRIES];
  logic [  DNB_PRI_W-1:0] row_priority                                     [ENTRIES];
  logic [  DNB_RID_W-1:0] row_rule                                         [ENTRIES];
  logic                   row_version                                      [ENTRIES];
  logic                   row_poison                                       [ENTRIES];
  logic                   row_parity                                       [ENTRIES];

  // Positions of the command's profile
  logic [    ENTRIES-1:0] cmd_pos;
  logic [    ENTRIES-1:0] cmd_free;
  logic [    ENTRIES-1:0] cmd_movable;

  always_comb begin
    for (int row = 0; row < ENTRIES; row++) begin
      logic odd_free;
      logic odd_same;
      odd_free = 1'b1;
      odd_same = 1'b1;
      if (bank_of(row) % 2 == 0) begin
        odd_free = row_state[row+ROWS] == DNB_ST_FREE;
        odd_same = row_state[row+ROWS] == DNB_ST_VALID;
      end
      cmd_pos[row] = cmd_banks[bank_of(row)] &&
          (!cmd_pair || bank_of(row) % 2 == 0 && cmd_banks[(bank_of(row)+1)%BANKS]);
      cmd_free[row] = cmd_pos[row] && row_state[row] == DNB_ST_FREE && (!cmd_pair || odd_free);
      cmd_movable[row] = cmd_pos[row] && row_state[row] == DNB_ST_VALID &&
          (!cmd_pair || odd_same) && row_rule[row] != DNB_RID_W'(cmd_rule_q);
    end
  end

  wire [COUNT_W-1:0] pick_count = COUNT_W'(pick_entries) + 1'b1;
  wire [1:0] new_profile = (pick_opcode == OP_MODIFY || pick_opcode == OP_DELETE) ? profile_q[pick_rule]
                         : pick_profile;
  wire pick_legal = (pick_opcode == OP_DELETE || pick_opcode == OP_MODIFY) ? live_q[pick_rule]
                  : !live_q[pick_rule] && pick_profile != 2'd3 && banks_of(
      pick_profile
  ) != '0;

  wire idle_port = !req_q && !busy_q;
  wire cmd_take = ms_init_done && bind_set_q && cmd_state == C_IDLE && pick_take && pick_legal;
  wire all_written = cmd_written_q == cmd_entries_q;
  wire issue_ok = pick_kind == K_SEARCH || pick_kind == K_FAIL ||
      pick_kind == K_WRITE && cmd_free[pick_row] ||
      pick_kind == K_MOVE && cmd_movable[pick_src] && cmd_free[pick_row];
  wire issue = cmd_state == C_PLACE && idle_port && !all_written && pick_issue && issue_ok &&
      pick_kind != K_FAIL;
  wire fail = cmd_state == C_PLACE && idle_port && !all_written && pick_issue && pick_kind == K_FAIL;
  wire bcast_issue = cmd_state == C_BCAST && idle_port && pick_issue;

  // A granted request is in flight until its response
  wire write_at_array = ms_ta_op == DNB_OP_WRITE && ms_init_done;
  wire bcast_at_array = cmd_state == C_BCAST && busy_q && (ms_ta_op == DNB_OP_COMMIT ||
      ms_ta_op == DNB_OP_SWAP || ms_ta_op == DNB_OP_RETIRE);
  wire [COUNT_W-1:0] written_next = cmd_written_q + 1'b1;

  assign ue_ms_req = req_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_state      <= C_IDLE;
      cmd_op_q       <= OP_INSERT;
      cmd_rule_q     <= '0;
      cmd_profile_q  <= '0;
      cmd_priority_q <= '0;
      cmd_version_q  <= 1'b0;
      cmd_entries_q  <= '0;
      cmd_written_q  <= '0;
      cmd_failed_q   <= 1'b0;
      req_q          <= 1'b0;
      busy_q         <= 1'b0;
      slot_q         <= 1'b0;
      ue_ms_op       <= DNB_OP_NOP;
      ue_ms_row      <= '0;
      ue_ms_src_row  <= '0;
      ue_ms_value    <= '0;
      ue_ms_mask     <= '0;
      ue_ms_priority <= '0;
      ue_ms_rule_id  <= '0;
      ue_ms_version  <= 1'b0;
      ue_ms_state    <= DNB_ST_FREE;
      ue_ms_bank_en  <= '0;
      ue_ms_pair     <= 1'b0;
    end else begin
      slot_q <= ms_ue_gnt;
      if (ms_ue_gnt) req_q <= 1'b0;
      if (ms_ue_rsp_valid) busy_q <= 1'b0;
      if (write_at_array) cmd_written_q <= written_next;

      case (cmd_state)
        C_IDLE: begin
          if (cmd_take) begin
            cmd_op_q <= pick_opcode == 2'd3 ? OP_INSERT : pick_opcode;
            cmd_rule_q <= pick_rule;
            cmd_profile_q <= new_profile;
            cmd_priority_q <= pick_priority;
            cmd_entries_q <= pick_count;
            cmd_written_q <= '0;
            cmd_failed_q <= 1'b0;
            cmd_version_q  <= (pick_opcode == OP_DELETE) ? version_q[pick_rule] : ~version_q[pick_rule];
            cmd_state <= (pick_opcode == OP_DELETE) ? C_BCAST : C_PLACE;
          end
        end

        C_PLACE: begin
          if (fail) begin
            cmd_failed_q <= 1'b1;
            cmd_state    <= C_BCAST;
          end else if (issue) begin
            req_q         <= 1'b1;
            busy_q        <= 1'b1;
            ue_ms_row     <= pick_row;
            ue_ms_src_row <= pick_src;
            ue_ms_bank_en <= cmd_banks;
            ue_ms_pair    <= cmd_pair;
            case (pick_kind)
              K_MOVE: begin
                ue_ms_op <= DNB_OP_MOVE;
                ue_ms_state <= DNB_ST_VALID;
                ue_ms_value <= {
                  cmd_pair ? row_value[(pick_src+ROWS)%ENTRIES] : KEY_W'(0), row_value[pick_src]
                };
                ue_ms_mask <= {
                  cmd_pair ? row_mask[(pick_src+ROWS)%ENTRIES] : KEY_W'(0), row_mask[pick_src]
                };
                ue_ms_priority <= row_priority[pick_src];
                ue_ms_rule_id <= row_rule[pick_src];
                ue_ms_version <= row_version[pick_src];
              end
              K_WRITE: begin
                ue_ms_op       <= DNB_OP_WRITE;
                ue_ms_state    <= DNB_ST_PENDING;
                ue_ms_value    <= cmd_pair ? pick_value : {KEY_W'(0), pick_value[KEY_W-1:0]};
                ue_ms_mask     <= cmd_pair ? pick_mask : {KEY_W'(0), pick_mask[KEY_W-1:0]};
                ue_ms_priority <= DNB_PRI_W'(cmd_priority_q);
                ue_ms_rule_id  <= DNB_RID_W'(cmd_rule_q);
                ue_ms_version  <= cmd_version_q;
              end
              default: begin
                ue_ms_op       <= DNB_OP_OVERLAP;
                ue_ms_state    <= DNB_ST_FREE;
                ue_ms_value    <= pick_value;
                ue_ms_mask     <= pick_mask;
                ue_ms_priority <= DNB_PRI_W'(pick_priority);
                ue_ms_rule_id  <= DNB_RID_W'(cmd_rule_q);
                ue_ms_version  <= cmd_version_q;
              end
            endcase
          end else if (idle_port && all_written) begin
            cmd_state <= C_BCAST;
          end
        end

        default: begin
          if (bcast_issue) begin
            req_q <= 1'b1;
            busy_q <= 1'b1;
            ue_ms_op       <= (cmd_op_q == OP_DELETE || cmd_failed_q) ? DNB_OP_RETIRE
                            : (cmd_op_q == OP_MODIFY) ? DNB_OP_SWAP : DNB_OP_COMMIT;
            ue_ms_rule_id <= DNB_RID_W'(cmd_rule_q);
            ue_ms_version <= cmd_version_q;
            ue_ms_value <= '0;
            ue_ms_mask <= '0;
            ue_ms_priority <= '0;
            ue_ms_state <= DNB_ST_FREE;
            ue_ms_bank_en <= '0;
            ue_ms_pair <= 1'b0;
          end
          if (bcast_at_array) cmd_state <= C_IDLE;
        end
      endcase
    end
  end

  // Ledger update by the command's broadcast
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q    <= '0;
      version_q <= '0;
      for (int rule = 0; rule < RULES; rule++) begin
        profile_q[rule] <= '0;
        count_q[rule]   <= '0;
      end
    end else if (bcast_at_array && !cmd_failed_q) begin
      if (cmd_op_q == OP_DELETE) begin
        live_q[cmd_rule_q]  <= 1'b0;
        count_q[cmd_rule_q] <= '0;
      end else begin
        live_q[cmd_rule_q]    <= 1'b1;
        version_q[cmd_rule_q] <= cmd_version_q;
        profile_q[cmd_rule_q] <= cmd_profile_q;
        count_q[cmd_rule_q]   <= cmd_entries_q;
      end
    end
  end

  // ===========================================================================
  // Scheduler, the engine its only requester
  // ===========================================================================
  // verilator lint_off PINCONNECTEMPTY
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
      .ue_ms_poison   (1'b0),
      .ue_ms_state    (ue_ms_state),
      .ue_ms_bank_en  (ue_ms_bank_en),
      .ue_ms_pair     (ue_ms_pair),
      .ms_ue_gnt      (ms_ue_gnt),
      .ms_ue_rsp_valid(ms_ue_rsp_valid),
      .sc_ms_req      (1'b0),
      .sc_ms_op       (DNB_OP_NOP),
      .sc_ms_row      ('0),
      .sc_ms_src_row  ('0),
      .sc_ms_value    ('0),
      .sc_ms_mask     ('0),
      .sc_ms_priority ('0),
      .sc_ms_rule_id  ('0),
      .sc_ms_version  (1'b0),
      .sc_ms_poison   (1'b0),
      .sc_ms_state    (DNB_ST_FREE),
      .sc_ms_bank_en  ('0),
      .sc_ms_pair     (1'b0),
      .ms_sc_gnt      (),
      .ms_sc_rsp_valid(),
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
      .hu_ms_state    (DNB_ST_FREE),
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
      .ms_slot_vec    (),
      .as_init_done   (1'b1),
      .ss_init_done   (1'b1),
      .rt_init_done   (1'b1),
      .hc_init_done   (1'b1),
      .ms_init_done   (ms_init_done)
  );

  // ===========================================================================
  // Ternary array, no lookups
  // ===========================================================================
  dnb_ta_array #(
      .BANKS(BANKS),
      .ROWS (ROWS),
      .KEY_W(KEY_W)
  ) u_ta (
      .clk             (clk),
      .rst_n           (rst_n),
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
      .ta_ovl_hit      (),
      .ta_ovl_prec     (),
      .ta_ovl_err      ()
  );
  // verilator lint_on PINCONNECTEMPTY

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_view
    for (genvar row = 0; row < ROWS; row++) begin : g_row
      localparam int E = bank * ROWS + row;
      assign row_state[E]    = u_ta.g_bank[bank].u_bank.ta_state_q[row];
      assign row_value[E]    = u_ta.g_bank[bank].u_bank.ta_value_q[row];
      assign row_mask[E]     = u_ta.g_bank[bank].u_bank.ta_mask_q[row];
      assign row_priority[E] = u_ta.g_bank[bank].u_bank.ta_priority_q[row];
      assign row_rule[E]     = u_ta.g_bank[bank].u_bank.ta_rule_id_q[row];
      assign row_version[E]  = u_ta.g_bank[bank].u_bank.ta_version_q[row];
      assign row_poison[E]   = u_ta.g_bank[bank].u_bank.ta_poison_q[row];
      assign row_parity[E]   = u_ta.g_bank[bank].u_bank.ta_parity_q[row];
    end
  end

  // ===========================================================================
  // Execution: each slot's operation and the rows it changes
  // ===========================================================================
  // The granted request, the operation at the array a cycle later and every
  // row one cycle after that, against what the operation must do.
  logic                   granted_q;
  logic [   DNB_OP_W-1:0] gnt_op_q;
  logic [         AW-1:0] gnt_row_q;
  logic [         AW-1:0] gnt_src_q;
  logic [    VALUE_W-1:0] gnt_value_q;
  logic [    VALUE_W-1:0] gnt_mask_q;
  logic [  DNB_PRI_W-1:0] gnt_priority_q;
  logic [  DNB_RID_W-1:0] gnt_rule_q;
  logic                   gnt_version_q;
  logic [DNB_STATE_W-1:0] gnt_state_q;
  logic                   gnt_pair_q;

  logic                   op_seen_q;
  logic [   DNB_OP_W-1:0] seen_op_q;
  logic [         AW-1:0] seen_row_q;
  logic [         AW-1:0] seen_src_q;
  logic [    VALUE_W-1:0] seen_value_q;
  logic [    VALUE_W-1:0] seen_mask_q;
  logic [  DNB_PRI_W-1:0] seen_priority_q;
  logic [  DNB_RID_W-1:0] seen_rule_q;
  logic                   seen_version_q;
  logic [DNB_STATE_W-1:0] seen_state_q;
  logic                   seen_pair_q;
  logic [DNB_STATE_W-1:0] prev_state      [ENTRIES];
  logic [      KEY_W-1:0] prev_value      [ENTRIES];
  logic [      KEY_W-1:0] prev_mask       [ENTRIES];
  logic [  DNB_PRI_W-1:0] prev_priority   [ENTRIES];
  logic [  DNB_RID_W-1:0] prev_rule       [ENTRIES];
  logic                   prev_version    [ENTRIES];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      granted_q <= 1'b0;
      op_seen_q <= 1'b0;
    end else begin
      granted_q       <= ms_ue_gnt;
      gnt_op_q        <= ue_ms_op;
      gnt_row_q       <= ue_ms_row;
      gnt_src_q       <= ue_ms_src_row;
      gnt_value_q     <= ue_ms_value;
      gnt_mask_q      <= ue_ms_mask;
      gnt_priority_q  <= ue_ms_priority;
      gnt_rule_q      <= ue_ms_rule_id;
      gnt_version_q   <= ue_ms_version;
      gnt_state_q     <= ue_ms_state;
      gnt_pair_q      <= ue_ms_pair;

      op_seen_q       <= ms_init_done;
      seen_op_q       <= ms_ta_op;
      seen_row_q      <= ms_ta_row;
      seen_src_q      <= ms_ta_src_row;
      seen_value_q    <= ms_ta_value;
      seen_mask_q     <= ms_ta_mask;
      seen_priority_q <= ms_ta_priority;
      seen_rule_q     <= ms_ta_rule_id;
      seen_version_q  <= ms_ta_version;
      seen_state_q    <= ms_ta_state;
      seen_pair_q     <= ms_ta_pair;
      for (int row = 0; row < ENTRIES; row++) begin
        prev_state[row]    <= row_state[row];
        prev_value[row]    <= row_value[row];
        prev_mask[row]     <= row_mask[row];
        prev_priority[row] <= row_priority[row];
        prev_rule[row]     <= row_rule[row];
        prev_version[row]  <= row_version[row];
      end
    end
  end

  // The slot carries the granted request and nothing else
  wire slot_ok = !granted_q ? ms_ta_op == DNB_OP_NOP || !ms_init_done
               : ms_ta_op == gnt_op_q && ms_ta_row == gnt_row_q && ms_ta_src_row == gnt_src_q &&
                 ms_ta_value == gnt_value_q && ms_ta_mask == gnt_mask_q &&
                 ms_ta_priority == gnt_priority_q && ms_ta_rule_id == gnt_rule_q &&
                 ms_ta_version == gnt_version_q && ms_ta_state == gnt_state_q &&
                 ms_ta_pair == gnt_pair_q && !ms_ta_poison;

  // Each row after the operation of the last cycle
  logic [ENTRIES-1:0] row_ok;

  always_comb begin
    for (int row = 0; row < ENTRIES; row++) begin
      logic                   dst;
      logic                   src;
      logic                   tag;
      logic                   odd_half;
      logic [DNB_STATE_W-1:0] state_exp;
      logic                   content_kept;
      logic                   content_new;
      odd_half = seen_pair_q && bank_of(row) % 2 == 1;
      dst = seen_pair_q ? seen_row_q == AW'(row % ROWS) : seen_row_q == AW'(row);
      src = seen_pair_q ? seen_src_q == AW'(row % ROWS) : seen_src_q == AW'(row);
      tag = prev_rule[row] == seen_rule_q && prev_state[row] != DNB_ST_FREE;
      state_exp = prev_state[row];
      case (seen_op_q)
        DNB_OP_WRITE: if (dst) state_exp = seen_state_q;
        DNB_OP_MOVE: begin
          if (dst) state_exp = DNB_ST_VALID;
          else if (src) state_exp = DNB_ST_FREE;
        end
        DNB_OP_COMMIT: begin
          if (tag && prev_version[row] == seen_version_q && prev_state[row] == DNB_ST_PENDING) begin
            state_exp = DNB_ST_VALID;
          end
        end
        DNB_OP_RETIRE: if (tag && prev_version[row] == seen_version_q) state_exp = DNB_ST_FREE;
        DNB_OP_SWAP: begin
          if (tag && prev_version[row] != seen_version_q) state_exp = DNB_ST_FREE;
          else if (tag && prev_state[row] == DNB_ST_PENDING) state_exp = DNB_ST_VALID;
        end
        default: ;
      endcase
      content_kept = row_value[row] == prev_value[row] && row_mask[row] == prev_mask[row] &&
          row_priority[row] == prev_priority[row] && row_rule[row] == prev_rule[row] &&
          row_version[row] == prev_version[row];
      content_new = row_value[row] == (odd_half ? seen_value_q[KEY_W+:KEY_W] : seen_value_q[0+:KEY_W]) &&
          row_mask[row] == (odd_half ? seen_mask_q[KEY_W+:KEY_W] : seen_mask_q[0+:KEY_W]) &&
          row_priority[row] == seen_priority_q && row_rule[row] == seen_rule_q &&
          row_version[row] == seen_version_q;
      row_ok[row] = row_state[row] == state_exp &&
          (((seen_op_q == DNB_OP_WRITE || seen_op_q == DNB_OP_MOVE) && dst) ? content_new : content_kept);
    end
  end

  wire exec_ok = !op_seen_q || &row_ok;

  // Broadcasts carry the command's rule ID and version, and only the command's
  // request reaches the array
  wire bcast_ok = !(ms_ta_op == DNB_OP_COMMIT || ms_ta_op == DNB_OP_SWAP || ms_ta_op == DNB_OP_RETIRE) ||
      ms_ta_rule_id == DNB_RID_W'(cmd_rule_q) && ms_ta_version == cmd_version_q && cmd_state == C_BCAST;

  // ===========================================================================
  // Counting
  // ===========================================================================
  // Positions are counted by the even row of a pair. Every rule holds exactly
  // its ledger count of VALID entries in its live version and in its
  // profile, and no other row. The command's rule also holds one PENDING
  // entry of the new version for each write that has reached the array.
  logic [ENTRIES-1:0] is_pos;
  logic [ENTRIES-1:0] pair_ok;
  logic [COUNT_W-1:0] valid_count[RULES];
  logic [COUNT_W-1:0] pending_count[RULES];
  logic [RULES-1:0] stray;
  logic [COUNT_W-1:0] free_count[4];
  logic [COUNT_W-1:0] pos_count[4];
  logic [COUNT_W-1:0] held_count[4];
  logic [ENTRIES-1:0] health_ok;

  always_comb begin
    for (int row = 0; row < ENTRIES; row++) begin
      logic [1:0] code;
      code = bind_q[2*bank_of(row)+:2];
      is_pos[row] = code != DNB_BIND_NONE && (code != DNB_BIND_IPV6 || bank_of(row) % 2 == 0);
      pair_ok[row] = 1'b1;
      if (code == DNB_BIND_NONE) pair_ok[row] = row_state[row] == DNB_ST_FREE;
      if (code == DNB_BIND_IPV6 && bank_of(row) % 2 == 0) begin
        pair_ok[row] = row_state[row] == row_state[row+ROWS] &&
            (row_state[row] == DNB_ST_FREE || row_rule[row] == row_rule[row+ROWS] &&
             row_version[row] == row_version[row+ROWS] && row_priority[row] == row_priority[row+ROWS]);
      end
      health_ok[row] = !row_poison[row] && ^{row_value[row], row_mask[row], row_priority[row],
          row_rule[row], row_version[row], row_poison[row], row_parity[row]} == 1'b0 &&
          (row_state[row] == DNB_ST_FREE || row_state[row] == DNB_ST_PENDING ||
           row_state[row] == DNB_ST_VALID);
    end

    for (int rule = 0; rule < RULES; rule++) begin
      logic running;
      running             = cmd_state != C_IDLE && cmd_rule_q == RULE_AW'(rule);
      valid_count[rule]   = '0;
      pending_count[rule] = '0;
      stray[rule]         = 1'b0;
      for (int row = 0; row < ENTRIES; row++) begin
        if (row_state[row] != DNB_ST_FREE && row_rule[row] == DNB_RID_W'(rule)) begin
          if (!is_pos[row]) begin
            // the odd row of a pair, counted by its even row
          end else if (live_q[rule] && row_state[row] == DNB_ST_VALID &&
                       row_version[row] == version_q[rule] &&
                       banks_of(
                  profile_q[rule]
              ) [bank_of(
                  row
              )]) begin
            valid_count[rule] = valid_count[rule] + 1'b1;
          end else if (running && cmd_op_q != OP_DELETE && row_state[row] == DNB_ST_PENDING &&
                       row_version[row] == cmd_version_q && cmd_banks[bank_of(
                  row
              )]) begin
            pending_count[rule] = pending_count[rule] + 1'b1;
          end else begin
            stray[rule] = 1'b1;
          end
        end
        if (row_state[row] != DNB_ST_FREE && row_rule[row] >= DNB_RID_W'(RULES)) stray[rule] = 1'b1;
      end
    end

    for (int profile = 0; profile < 4; profile++) begin
      free_count[profile] = '0;
      pos_count[profile]  = '0;
      held_count[profile] = '0;
      for (int row = 0; row < ENTRIES; row++) begin
        if (is_pos[row] && bind_q[2*bank_of(row)+:2] == 2'(profile + 1)) begin
          pos_count[profile] = pos_count[profile] + 1'b1;
          if (row_state[row] == DNB_ST_FREE) free_count[profile] = free_count[profile] + 1'b1;
        end
      end
      for (int rule = 0; rule < RULES; rule++) begin
        if (live_q[rule] && profile_q[rule] == 2'(profile)) begin
          held_count[profile] = held_count[profile] + count_q[rule];
        end
      end
    end
  end

  // Every rule in every cycle, the command's rule with its writes so far
  logic [RULES-1:0] rule_ok;

  always_comb begin
    for (int rule = 0; rule < RULES; rule++) begin
      logic running;
      running = cmd_state != C_IDLE && cmd_rule_q == RULE_AW'(rule);
      rule_ok[rule] = !stray[rule] && valid_count[rule] == (live_q[rule] ? count_q[rule] : '0) &&
          pending_count[rule] == ((running && cmd_op_q != OP_DELETE) ? cmd_written_q : '0) &&
          live_q[rule] == (count_q[rule] != '0);
    end
  end

  // Between commands: FREE positions and the rules' entries fill each profile
  logic between_ok;

  always_comb begin
    between_ok = 1'b1;
    for (int profile = 0; profile < 3; profile++) begin
      if (banks_of(
              2'(profile)
          ) != '0 &&
              5'(free_count[profile]) + 5'(held_count[profile]) != 5'(pos_count[profile])) begin
        between_ok = 1'b0;
      end
    end
  end

  wire idle = ms_init_done && cmd_state == C_IDLE && !busy_q && !req_q;

  // Helpers for the induction: one request at a time through the slot
  // pipeline, and a request that has not reached the array still meets the
  // decision's guarantees against the rows as they are.
  wire ue_slot = u_ms.ue_slot;
  wire state_legal = ue_ms_state == DNB_ST_FREE || ue_ms_state == DNB_ST_PENDING ||
      ue_ms_state == DNB_ST_VALID;
  wire pending_op = req_q || ue_slot;
  wire pipe_ok = busy_q == (req_q || ue_slot || ms_ue_rsp_valid) &&
      32'(req_q) + 32'(ue_slot) + 32'(ms_ue_rsp_valid) <= 1 && granted_q == ue_slot &&
      (!ms_init_done || (ms_ta_op != DNB_OP_NOP) == ue_slot) && state_legal &&
      (!pending_op || cmd_state != C_IDLE);
  wire request_ok = !pending_op ||
      (ue_ms_op == DNB_OP_WRITE ? cmd_state == C_PLACE && cmd_free[ue_ms_row] &&
       ue_ms_state == DNB_ST_PENDING && ue_ms_rule_id == DNB_RID_W'(cmd_rule_q) &&
       ue_ms_version == cmd_version_q && ue_ms_pair == cmd_pair && !all_written &&
       (cmd_pair || ue_ms_value[VALUE_W-1:KEY_W] == '0 && ue_ms_mask[VALUE_W-1:KEY_W] == '0)
     : ue_ms_op == DNB_OP_MOVE ? cmd_state == C_PLACE && cmd_free[ue_ms_row] &&
       cmd_movable[ue_ms_src_row] && ue_ms_state == DNB_ST_VALID && ue_ms_pair == cmd_pair &&
       ue_ms_rule_id == row_rule[ue_ms_src_row] && ue_ms_version == row_version[ue_ms_src_row] &&
       ue_ms_priority == row_priority[ue_ms_src_row] &&
       ue_ms_value[KEY_W-1:0] == row_value[ue_ms_src_row] &&
       ue_ms_mask[KEY_W-1:0] == row_mask[ue_ms_src_row] &&
       (cmd_pair ? ue_ms_value[VALUE_W-1:KEY_W] == row_value[(ue_ms_src_row+ROWS)%ENTRIES] &&
        ue_ms_mask[VALUE_W-1:KEY_W] == row_mask[(ue_ms_src_row+ROWS)%ENTRIES] &&
        row_priority[ue_ms_src_row] == row_priority[(ue_ms_src_row+ROWS)%ENTRIES]
      : ue_ms_value[VALUE_W-1:KEY_W] == '0 && ue_ms_mask[VALUE_W-1:KEY_W] == '0)
     : ue_ms_op == DNB_OP_OVERLAP ? cmd_state == C_PLACE
     : (ue_ms_op == DNB_OP_COMMIT || ue_ms_op == DNB_OP_SWAP || ue_ms_op == DNB_OP_RETIRE) &&
       cmd_state == C_BCAST && ue_ms_rule_id == DNB_RID_W'(cmd_rule_q) &&
       ue_ms_version == cmd_version_q &&
       ue_ms_op == ((cmd_op_q == OP_DELETE || cmd_failed_q) ? DNB_OP_RETIRE
                  : (cmd_op_q == OP_MODIFY) ? DNB_OP_SWAP : DNB_OP_COMMIT));
  wire cmd_ok = cmd_state == C_IDLE || cmd_state != 2'd3 && cmd_op_q != 2'd3 &&
      (cmd_op_q == OP_INSERT ? !live_q[cmd_rule_q] : live_q[cmd_rule_q] &&
       cmd_version_q == (version_q[cmd_rule_q] ^ (cmd_op_q == OP_MODIFY)) &&
       cmd_profile_q == profile_q[cmd_rule_q]) &&
      (cmd_op_q == OP_DELETE ? cmd_state == C_BCAST && !cmd_failed_q :
       cmd_entries_q != '0 && cmd_entries_q <= 4 && cmd_written_q <= cmd_entries_q &&
       banks_of(
      cmd_profile_q
  ) != '0 && cmd_profile_q != 2'd3 &&
      (cmd_state == C_BCAST ? cmd_failed_q || all_written : !cmd_failed_q));
  wire bind_ok = (bind_q[1:0] == DNB_BIND_IPV6) == (bind_q[3:2] == DNB_BIND_IPV6);
  wire helpers_ok = pipe_ok && request_ok && cmd_ok && bind_set_q && bind_ok && &health_ok && &pair_ok;

  // The sweep from reset writes row N in the cycle after it counts N, and
  // row 7 in the one cycle of the wait for the stores. The rows written so
  // far are FREE with zero contents, and no command has started.
  wire [1:0] init_state = u_ms.init_state;
  wire [DNB_ENTRY_AW-1:0] sweep_count = u_ms.sweep_row;
  wire [AW-1:0] sweep_row = sweep_count[AW-1:0];
  wire sweeping = init_state == 2'd0;
  wire          sweep_op = ms_ta_op == DNB_OP_WRITE && ms_ta_value == '0 && ms_ta_mask == '0 &&
      ms_ta_priority == '0 && ms_ta_rule_id == '0 && !ms_ta_version && !ms_ta_poison &&
      ms_ta_state == DNB_ST_FREE && !ms_ta_pair;
  logic sweep_ok;

  always_comb begin
    sweep_ok = init_state != 2'd3 && (init_state != 2'd0 || sweep_count < DNB_ENTRY_AW'(ENTRIES));
    if (init_state != 2'd2) begin
      if (cmd_state != C_IDLE || busy_q || req_q || live_q != '0 || cmd_written_q != '0 ||
          ue_slot || granted_q || ms_ue_rsp_valid || !state_legal) begin
        sweep_ok = 1'b0;
      end
      for (int rule = 0; rule < RULES; rule++) if (count_q[rule] != '0) sweep_ok = 1'b0;
      if (bind_set_q && !bind_ok || !sweeping && !bind_set_q) sweep_ok = 1'b0;
      if (sweeping && sweep_row == '0 && ms_ta_op != DNB_OP_NOP) sweep_ok = 1'b0;
      if (sweeping && sweep_row != '0 && !(sweep_op && ms_ta_row == sweep_row - 1'b1))
        sweep_ok = 1'b0;
      if (!sweeping && !(sweep_op && ms_ta_row == AW'(ENTRIES - 1))) sweep_ok = 1'b0;
      for (int row = 0; row < ENTRIES; row++) begin
        if ((sweeping ? 32'(row) + 1 < 32'(sweep_row) : row < ENTRIES - 1) &&
            (row_state[row] != DNB_ST_FREE || !health_ok[row])) begin
          sweep_ok = 1'b0;
        end
      end
    end
  end

  wire count_ok = &rule_ok && &pair_ok && &health_ok && cmd_written_q <= cmd_entries_q &&
      !ta_err_any;

`ifdef FORMAL

  // Clock and inputs
  // The row clock gates make clk one of several clocks to the prover, so each
  // prover step is half a period. The stimulus changes only with the rising
  // edge, as a register would drive it.
  logic         prover_clock;
  logic [127:0] stim_held;

  dnb_fv_clock u_clock (.clock(prover_clock));

  dnb_fv_hold u_hold (
      .value({{(128 - STIM_W) {1'b0}}, stim}),
      .held (stim_held)
  );

  always @(*) assume (clk == prover_clock);

  always @(*) if (!clk) assume (stim == stim_held[STIM_W-1:0]);

  // Reset in the first cycle only
  logic first_q;

  initial first_q = 1'b1;

  always @(posedge clk) first_q <= 1'b0;

  always @(*) assume (rst_n == !first_q);

  // The helpers, the sweep and the rule counts in every cycle are the
  // induction's invariants in both tasks. EXEC_ONLY and COUNT_ONLY select
  // the properties of each task.
  always @(*) begin
    if (rst_n) begin
      f_sweep : assert (sweep_ok);
      if (ms_init_done) begin
        f_helpers : assert (helpers_ok);
        f_count : assert (count_ok);
      end
`ifndef COUNT_ONLY
      f_exec_slot : assert (slot_ok);
      f_exec_rows : assert (exec_ok);
      f_exec_bcast : assert (bcast_ok);
`endif
`ifndef EXEC_ONLY
      if (idle) f_between : assert (between_ok);
`endif
    end
  end

`else

  a_exec_slot :
  assert property (@(posedge clk) disable iff (!rst_n) slot_ok);

  a_exec_rows :
  assert property (@(posedge clk) disable iff (!rst_n) exec_ok);

  a_exec_bcast :
  assert property (@(posedge clk) disable iff (!rst_n) bcast_ok);

  a_count_rules :
  assert property (@(posedge clk) disable iff (!rst_n) ms_init_done |-> count_ok);

  a_count_between :
  assert property (@(posedge clk) disable iff (!rst_n) idle |-> between_ok);

`endif

endmodule
