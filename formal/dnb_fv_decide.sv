// =============================================================================
// dnb_fv_decide.sv : placement decisions against the window of each entry
// =============================================================================

module dnb_fv_decide #(
    parameter int STIM_W     = 48,
    parameter bit FREE_START = 1'b0
) (
    input logic              clk,
    input logic              rst_n,
    input logic [STIM_W-1:0] stim,
    input logic [     103:0] start_table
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

  // Key bits in use in each half, rule IDs 0 to 3 and priorities 0 to 3
  localparam int KEY_USED = 3;
  localparam int RULE_AW = 2;
  localparam int PRI_USED = 2;

  localparam logic [1:0] PL_OK = 2'd0;

  // ===========================================================================
  // Stimulus fields
  // ===========================================================================
  wire                 pick_take = stim[0];
  wire  [ RULE_AW-1:0] pick_rule = stim[2:1];
  wire  [         1:0] pick_profile = stim[4:3];
  wire  [PRI_USED-1:0] pick_priority = stim[6:5];
  wire                 pick_version = stim[7];
  wire                 pick_go = stim[8];
  wire  [         1:0] pick_action = stim[10:9];
  wire  [         1:0] pick_bcast = stim[12:11];
  wire  [KEY_USED-1:0] pick_value_lo = stim[15:13];
  wire  [KEY_USED-1:0] pick_value_hi = stim[18:16];
  wire  [KEY_USED-1:0] pick_mask_lo = stim[21:19];
  wire  [KEY_USED-1:0] pick_mask_hi = stim[24:22];
  wire                 pick_grant = stim[25];
  wire                 pick_shadow = stim[26];
  wire  [         3:0] pick_bind = stim[30:27];
  wire  [         2:0] pick_entries = stim[33:31];
  wire                 pick_keep = stim[34];

  // verilator lint_off UNUSEDSIGNAL
  wire  [  STIM_W-1:0] stim_unused = stim;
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

  wire bind_ok = (bind_q[1:0] == DNB_BIND_IPV6) == (bind_q[3:2] == DNB_BIND_IPV6);

  function automatic logic [BANKS-1:0] banks_of(input logic [1:0] profile);
    logic [BANKS-1:0] banks;
    for (int bank = 0; bank < BANKS; bank++) banks[bank] = bind_q[2*bank+:2] == profile + 2'd1;
    return banks;
  endfunction

  // ===========================================================================
  // Nets
  // ===========================================================================
  logic                         pl_clear;
  logic                         pl_budget_clear;
  logic                         pl_place;
  logic                         pl_bcast;
  logic                         pl_done;
  logic [                  1:0] pl_status;
  logic [                 15:0] pl_moves;
  logic                         pl_idle;

  logic                         ue_ms_req;
  logic [         DNB_OP_W-1:0] ue_ms_op;
  logic [               AW-1:0] ue_ms_row;
  logic [               AW-1:0] ue_ms_src_row;
  logic [          VALUE_W-1:0] ue_ms_value;
  logic [          VALUE_W-1:0] ue_ms_mask;
  logic [        DNB_PRI_W-1:0] ue_ms_priority;
  logic [        DNB_RID_W-1:0] ue_ms_rule_id;
  logic                         ue_ms_version;
  logic                         ue_ms_poison;
  logic [      DNB_STATE_W-1:0] ue_ms_state;
  logic [            BANKS-1:0] ue_ms_bank_en;
  logic                         ue_ms_pair;
  logic                         ms_ue_gnt;
  logic                         ms_ue_rsp_valid;

  logic [          ENTRIES-1:0] ta_ovl_hit;
  logic [          ENTRIES-1:0] ta_ovl_prec;
  logic [          ENTRIES-1:0] ta_row_free;
  logic [ENTRIES*DNB_RID_W-1:0] ta_row_rule_id;

  logic                         ue_ss_req;
  logic                         ss_ue_ack;
  logic                         ue_ss_we;
  logic [               AW-1:0] ue_ss_addr;
  logic [        CONTENT_W-1:0] ue_ss_wdata;
  logic                         ss_ue_rvalid;
  logic [        CONTENT_W-1:0] ss_ue_rdata;
  logic [                  3:0] free_positions;
  logic                         any_pending;

  // ===========================================================================
  // Command driver
  // ===========================================================================
  // A looser driver than the engine. A command of any rule, priority,
  // version and profile with a bank is taken when the driver is idle, and
  // any number of placements and broadcasts of that rule follow in any
  // order, each once the placement is idle. A command may keep the move
  // budget of the one before, as the later placements of a REENCODE do.
  localparam logic [1:0] D_IDLE = 2'd0;
  localparam logic [1:0] D_SCALE = 2'd1;
  localparam logic [1:0] D_READY = 2'd2;
  localparam logic [1:0] D_WAIT = 2'd3;

  logic [1:0] drv_state;
  logic [RULE_AW-1:0] cmd_rule_q;
  logic [1:0] cmd_profile_q;
  logic [PRI_USED-1:0] cmd_priority_q;
  logic cmd_version_q;
  logic [2:0] cmd_entries_q;
  logic [VALUE_W-1:0] ent_value_q;
  logic [VALUE_W-1:0] ent_mask_q;
  logic [DNB_OP_W-1:0] bcast_op_q;
  logic bcast_version_q;

  wire pair = cmd_profile_q + 2'd1 == DNB_BIND_IPV6;
  wire [BANKS-1:0] bank_en = banks_of(cmd_profile_q);
  wire [VALUE_W-1:0] pick_value = {5'd0, pick_value_hi, 5'd0, pick_value_lo};
  wire [VALUE_W-1:0] pick_mask = {5'd0, pick_mask_hi, 5'd0, pick_mask_lo};
  wire [VALUE_W-1:0] half_keep = pair ? '1 : {{KEY_W{1'b0}}, {KEY_W{1'b1}}};

  wire cmd_take = bind_set_q && (drv_state == D_IDLE) && pick_take && pick_profile != 2'd3 &&
      banks_of(
      pick_profile
  ) != '0;

  assign pl_clear = cmd_take;
  assign pl_budget_clear = cmd_take && !pick_keep;
  assign pl_place = (drv_state == D_READY) && pl_idle && pick_go && pick_action == 2'd0;
  assign pl_bcast = (drv_state == D_READY) && pl_idle && pick_go && pick_action == 2'd1;
  // A command ends once none of its rows is left PENDING, as the engine's
  // commands end with a commit, swap or retire.
  wire cmd_end = (drv_state == D_READY) && pl_idle && pick_go && pick_action[1] && !any_pending;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drv_state       <= D_IDLE;
      cmd_rule_q      <= '0;
      cmd_profile_q   <= '0;
      cmd_priority_q  <= '0;
      cmd_version_q   <= 1'b0;
      cmd_entries_q   <= '0;
      ent_value_q     <= '0;
      ent_mask_q      <= '0;
      bcast_op_q      <= DNB_OP_NOP;
      bcast_version_q <= 1'b0;
    end else begin
      case (drv_state)
        D_IDLE: begin
          if (cmd_take) begin
            drv_state      <= D_SCALE;
            cmd_rule_q     <= pick_rule;
            cmd_profile_q  <= pick_profile;
            cmd_priority_q <= pick_priority;
            cmd_version_q  <= pick_version;
            cmd_entries_q  <= pick_entries;
          end
        end

        D_SCALE: drv_state <= D_READY;

        // The entry's key is held from the cycle before its placement until
        // the placement completes
        D_READY: begin
          if (!pl_place) begin
            ent_value_q <= pick_value & half_keep;
            ent_mask_q  <= pick_mask & half_keep;
          end
          if (pl_place) begin
            drv_state <= D_WAIT;
          end else if (pl_bcast) begin
            drv_state <= D_WAIT;
            bcast_op_q      <= pick_bcast == 2'd0 ? DNB_OP_COMMIT
                             : pick_bcast == 2'd1 ? DNB_OP_SWAP : DNB_OP_RETIRE;
            bcast_version_q <= cmd_version_q ^ (pick_bcast == 2'd3);
          end else if (cmd_end) begin
            drv_state <= D_IDLE;
          end
        end

        default: begin
          if (pl_done) drv_state <= D_READY;
        end
      endcase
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
      .pl_value           (ent_value_q),
      .pl_mask            (ent_mask_q),
      .pl_priority        (DNB_PRI_W'(cmd_priority_q)),
      .pl_rule_id         (DNB_RID_W'(cmd_rule_q)),
      .pl_version         (cmd_version_q),
      .pl_pair            (pair),
      .pl_bank_en         (bank_en),
      .pl_scale_start     (drv_state == D_SCALE),
      .pl_scale_entries   (10'(cmd_entries_q) + 10'd1),
      .pl_scale_free      (11'(free_positions)),
      .pl_done            (pl_done),
      .pl_status          (pl_status),
      .pl_moves           (pl_moves),
      .pl_idle            (pl_idle),
      .ue_sc_repair_wait  (),
      .sc_ue_hard_fault   (1'b0),
      .ta_ovl_hit         (ta_ovl_hit),
      .ta_ovl_prec        (ta_ovl_prec),
      .ta_ovl_err         (1'b0),
      .ta_err_any         (1'b0),
      .ta_row_free        (ta_row_free),
      .ta_row_rule_id     (ta_row_rule_id),
      .ta_row_error       ({ENTRIES{1'b0}}),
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
  // Grant in any cycle the stimulus picks, the operation at the table one
  // cycle later and the response one cycle after that. The overlap and
  // precedence vectors hold from one search to the next, as the array's do.
  logic                   slot_q;
  logic [   DNB_OP_W-1:0] op_q;
  logic [         AW-1:0] op_row_q;
  logic [         AW-1:0] op_src_q;
  logic [    VALUE_W-1:0] op_value_q;
  logic [    VALUE_W-1:0] op_mask_q;
  logic [   PRI_USED-1:0] op_priority_q;
  logic [    RULE_AW-1:0] op_rule_q;
  logic                   op_version_q;
  logic [DNB_STATE_W-1:0] op_state_q;
  logic [      BANKS-1:0] op_bank_en_q;
  logic                   op_pair_q;

  assign ms_ue_gnt = ue_ms_req && pick_grant && bind_set_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_q          <= 1'b0;
      ms_ue_rsp_valid <= 1'b0;
      op_q            <= DNB_OP_NOP;
      op_row_q        <= '0;
      op_src_q        <= '0;
      op_value_q      <= '0;
      op_mask_q       <= '0;
      op_priority_q   <= '0;
      op_rule_q       <= '0;
      op_version_q    <= 1'b0;
      op_state_q      <= DNB_ST_FREE;
      op_bank_en_q    <= '0;
      op_pair_q       <= 1'b0;
    end else begin
      slot_q          <= ms_ue_gnt;
      ms_ue_rsp_valid <= slot_q;
      op_q            <= ms_ue_gnt ? ue_ms_op : DNB_OP_NOP;
      op_row_q        <= ue_ms_row;
      op_src_q        <= ue_ms_src_row;
      op_value_q      <= ue_ms_value;
      op_mask_q       <= ue_ms_mask;
      op_priority_q   <= PRI_USED'(ue_ms_priority);
      op_rule_q       <= RULE_AW'(ue_ms_rule_id);
      op_version_q    <= ue_ms_version;
      op_state_q      <= ue_ms_state;
      op_bank_en_q    <= ue_ms_bank_en;
      op_pair_q       <= ue_ms_pair;
    end
  end

  // ===========================================================================
  // Table
  // ===========================================================================
  // The array and the shadow store as one table of rows, which the
  // operations of the slot model change as the array does. A row holds the
  // key half of its bank, so the odd row of an IPv6 pair holds the high half.
  localparam logic [1:0] T_FREE = 2'd0;
  localparam logic [1:0] T_PENDING = 2'd1;
  localparam logic [1:0] T_VALID = 2'd2;

  logic [         1:0] t_state  [ENTRIES];
  logic [KEY_USED-1:0] t_value  [ENTRIES];
  logic [KEY_USED-1:0] t_mask   [ENTRIES];
  logic [PRI_USED-1:0] t_pri    [ENTRIES];
  logic [ RULE_AW-1:0] t_rule   [ENTRIES];
  logic                t_version[ENTRIES];

  function automatic int bank_of(input int row);
    return row / ROWS;
  endfunction

  // The key half that a row of a bank takes from a write
  function automatic logic [KEY_USED-1:0] half_of(input logic [VALUE_W-1:0] word, input int row,
                                                  input logic pair_op);
    return (pair_op && bank_of(row) % 2 == 1) ? word[KEY_W+:KEY_USED] : word[0+:KEY_USED];
  endfunction

  // Ternary overlap of two halves, a mask bit of one meaning don't-care
  function automatic logic half_overlap(
      input logic [KEY_USED-1:0] value_a, input logic [KEY_USED-1:0] mask_a,
      input logic [KEY_USED-1:0] value_b, input logic [KEY_USED-1:0] mask_b);
    return &(mask_a | mask_b | ~(value_a ^ value_b));
  endfunction

  wire [ENTRIES-1:0] row_dst_sel;
  wire [ENTRIES-1:0] row_src_sel;

  for (genvar row = 0; row < ENTRIES; row++) begin : g_sel
    localparam int BANK = row / ROWS;
    localparam int PAIR_ROW = (BANK % 2 == 1) ? row - ROWS : row;
    assign row_dst_sel[row] = op_pair_q ? (op_row_q == AW'(PAIR_ROW)) : (op_row_q == AW'(row));
    assign row_src_sel[row] = op_pair_q ? (op_src_q == AW'(PAIR_ROW)) : (op_src_q == AW'(row));
  end

  wire op_write = op_q == DNB_OP_WRITE;
  wire op_move = op_q == DNB_OP_MOVE;
  wire op_commit = op_q == DNB_OP_COMMIT || op_q == DNB_OP_SWAP;
  wire op_retire_same = op_q == DNB_OP_RETIRE;
  wire op_retire_other = op_q == DNB_OP_SWAP;

  // A free start takes the table from start_table in the first cycle after
  // reset, before any command, and the proof assumes it legal.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int row = 0; row < ENTRIES; row++) begin
        t_state[row]   <= T_FREE;
        t_value[row]   <= '0;
        t_mask[row]    <= '0;
        t_pri[row]     <= '0;
        t_rule[row]    <= '0;
        t_version[row] <= 1'b0;
      end
    end else if (FREE_START && !bind_set_q) begin
      for (int row = 0; row < ENTRIES; row++) begin
        t_state[row]   <= start_table[13*row+:2] == T_PENDING ? T_PENDING
                        : start_table[13*row+:2] == T_VALID ? T_VALID : T_FREE;
        t_value[row] <= start_table[13*row+2+:KEY_USED];
        t_mask[row] <= start_table[13*row+5+:KEY_USED];
        t_pri[row] <= start_table[13*row+8+:PRI_USED];
        t_rule[row] <= start_table[13*row+10+:RULE_AW];
        t_version[row] <= start_table[13*row+12];
      end
    end else begin
      for (int row = 0; row < ENTRIES; row++) begin
        if ((op_write || op_move) && row_dst_sel[row]) begin
          t_state[row] <= op_move ? T_VALID : (op_state_q == DNB_ST_PENDING) ? T_PENDING : T_VALID;
          t_value[row] <= half_of(op_value_q, row, op_pair_q);
          t_mask[row] <= half_of(op_mask_q, row, op_pair_q);
          t_pri[row] <= op_priority_q;
          t_rule[row] <= op_rule_q;
          t_version[row] <= op_version_q;
        end else if (op_move && row_src_sel[row]) begin
          t_state[row] <= T_FREE;
        end else if (t_state[row] != T_FREE && t_rule[row] == op_rule_q) begin
          if (t_version[row] == op_version_q) begin
            if (op_retire_same) t_state[row] <= T_FREE;
            else if (op_commit && t_state[row] == T_PENDING) t_state[row] <= T_VALID;
          end else if (op_retire_other) begin
            t_state[row] <= T_FREE;
          end
        end
      end
    end
  end

  // Row vectors and the overlap search, as the array gives them
  logic [ENTRIES-1:0] hit_row;
  logic [ENTRIES-1:0] hit_d;
  logic [ENTRIES-1:0] prec_d;

  always_comb begin
    for (int row = 0; row < ENTRIES; row++) begin
      hit_row[row] = t_state[row] != T_FREE && half_overlap(
        t_value[row],
        t_mask[row],
        half_of(
          op_value_q, row, op_pair_q
        ),
        half_of(
          op_mask_q, row, op_pair_q)
      ) && op_bank_en_q[bank_of(
        row
      )];
      prec_d[row] = {t_pri[row], t_rule[row]} < {op_priority_q, op_rule_q} &&
          op_bank_en_q[bank_of(row)];
    end
    for (int row = 0; row < ENTRIES; row++) begin
      if (bank_of(row) % 2 == 0)
        hit_d[row] = op_pair_q ? hit_row[row] & hit_row[row+ROWS] : hit_row[row];
      else hit_d[row] = op_pair_q ? 1'b0 : hit_row[row];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ta_ovl_hit  <= '0;
      ta_ovl_prec <= '0;
    end else if (op_q == DNB_OP_OVERLAP) begin
      ta_ovl_hit  <= hit_d;
      ta_ovl_prec <= prec_d;
    end
  end

  for (genvar row = 0; row < ENTRIES; row++) begin : g_view
    assign ta_row_free[row] = t_state[row] == T_FREE;
    assign ta_row_rule_id[row*DNB_RID_W+:DNB_RID_W] = DNB_RID_W'(t_rule[row]);
  end

  always_comb begin
    any_pending = 1'b0;
    for (int row = 0; row < ENTRIES; row++) if (t_state[row] == T_PENDING) any_pending = 1'b1;
  end

  // Free positions of the command's profile, a pair counting once
  always_comb begin
    free_positions = '0;
    for (int row = 0; row < ENTRIES; row++) begin
      if (bank_en[bank_of(
              row
          )] && (pair ? bank_of(
              row
          ) % 2 == 0 && ta_row_free[row] && ta_row_free[(row+ROWS)%ENTRIES] :
              ta_row_free[row])) begin
        free_positions = free_positions + 4'd1;
      end
    end
  end

  // ===========================================================================
  // Shadow store port
  // ===========================================================================
  // Ack in any cycle the stimulus picks and read data two cycles later, the
  // words of the table's row. The table stands for the store, whose words
  // equal the rows they shadow, so the placement's shadow writes are taken
  // and dropped.
  assign ss_ue_ack = ue_ss_req && pick_shadow;

  logic [          1:0] ss_read_q;
  logic [CONTENT_W-1:0] ss_data_q [2];

  assign ss_ue_rvalid = ss_read_q[1];
  assign ss_ue_rdata  = ss_data_q[1];

  function automatic logic [CONTENT_W-1:0] word_of(input int row);
    return {
      t_version[row],
      DNB_RID_W'(t_rule[row]),
      DNB_PRI_W'(t_pri[row]),
      KEY_W'(t_mask[row]),
      KEY_W'(t_value[row])
    };
  endfunction

  logic [CONTENT_W-1:0] read_word;

  always_comb begin
    read_word = '0;
    for (int row = 0; row < ENTRIES; row++) if (ue_ss_addr == AW'(row)) read_word = word_of(row);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ss_read_q    <= 2'b00;
      ss_data_q[0] <= '0;
      ss_data_q[1] <= '0;
    end else begin
      ss_read_q    <= {ss_read_q[0], ss_ue_ack && !ue_ss_we};
      ss_data_q[0] <= read_word;
      ss_data_q[1] <= ss_data_q[0];
    end
  end

  // ===========================================================================
  // Searched candidates
  // ===========================================================================
  // A row is searched when the placement reads its words and then searches
  // with a key equal to them. The mark stays until the row changes or the
  // next command starts.
  logic [     AW-1:0] read_pos_q;
  logic [ENTRIES-1:0] searched_q;

  wire                read_ack = ss_ue_ack && !ue_ss_we;

  function automatic logic same_entry(input int row);
    logic same;
    same = t_state[row] != T_FREE && t_value[row] == half_of(op_value_q, row, 1'b0) &&
        t_mask[row] == half_of(op_mask_q, row, 1'b0) && t_pri[row] == op_priority_q &&
        t_rule[row] == op_rule_q && t_version[row] == op_version_q &&
        op_value_q[KEY_W-1:KEY_USED] == '0 && op_mask_q[KEY_W-1:KEY_USED] == '0;
    return same;
  endfunction

  logic [ENTRIES-1:0] matches_op;

  always_comb begin
    for (int row = 0; row < ENTRIES; row++) begin
      if (bank_of(row) % 2 == 0 && row + ROWS < ENTRIES) begin
        matches_op[row] = same_entry(row) &&
            (op_pair_q ? t_value[row+ROWS] == op_value_q[KEY_W+:KEY_USED] && t_mask[row+ROWS] ==
             op_mask_q[KEY_W+:KEY_USED] && op_value_q[VALUE_W-1:KEY_W+KEY_USED] == '0 &&
             op_mask_q[VALUE_W-1:KEY_W+KEY_USED] == '0 :
             op_value_q[VALUE_W-1:KEY_W] == '0 && op_mask_q[VALUE_W-1:KEY_W] == '0);
      end else begin
        matches_op[row] = !op_pair_q && same_entry(row) && op_value_q[VALUE_W-1:KEY_W] == '0 &&
            op_mask_q[VALUE_W-1:KEY_W] == '0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_pos_q <= '0;
      searched_q <= '0;
    end else begin
      if (read_ack) read_pos_q <= pair ? {1'b0, ue_ss_addr[AW-2:0]} : ue_ss_addr;
      if (pl_clear) begin
        searched_q <= '0;
      end else begin
        for (int row = 0; row < ENTRIES; row++) begin
          if ((op_write || op_move) && row_dst_sel[row] || op_move && row_src_sel[row]) begin
            searched_q[row] <= 1'b0;
          end else if (op_q == DNB_OP_OVERLAP && read_pos_q == AW'(row) && matches_op[row]) begin
            searched_q[row] <= 1'b1;
          end
        end
      end
    end
  end

  // ===========================================================================
  // Positions, windows and order
  // ===========================================================================
  // A position is a row of a bound bank, or the even row of a pair. Two
  // entries are compared when both are positions of one profile, belong to
  // different rules and overlap in every half.
  logic [ENTRIES-1:0] is_pos;
  logic [ENTRIES-1:0] used_pos;

  always_comb begin
    for (int row = 0; row < ENTRIES; row++) begin
      logic [1:0] code;
      code = bind_q[2*bank_of(row)+:2];
      is_pos[row] = code != DNB_BIND_NONE && (code != DNB_BIND_IPV6 || bank_of(row) % 2 == 0);
      used_pos[row] = is_pos[row] && t_state[row] != T_FREE;
    end
  end

  function automatic logic same_profile(input int row_a, input int row_b);
    return bind_q[2*bank_of(row_a)+:2] == bind_q[2*bank_of(row_b)+:2];
  endfunction

  function automatic logic rows_overlap(input int row_a, input int row_b);
    logic hit;
    hit = half_overlap(t_value[row_a], t_mask[row_a], t_value[row_b], t_mask[row_b]);
    if (bind_q[2*bank_of(row_a)+:2] == DNB_BIND_IPV6) begin
      hit = hit && half_overlap(t_value[row_a+ROWS], t_mask[row_a+ROWS], t_value[row_b+ROWS],
                                t_mask[row_b+ROWS]);
    end
    return hit;
  endfunction

  // The table's order: overlapping entries of different rules in one profile
  // sit in precedence order, the lower key first.
  logic order_ok;

  always_comb begin
    order_ok = 1'b1;
    for (int low = 0; low < ENTRIES; low++) begin
      for (int high = low + 1; high < ENTRIES; high++) begin
        if (used_pos[low] && used_pos[high] && same_profile(
                low, high
            ) && t_rule[low] != t_rule[high] && rows_overlap(
                low, high
            ) && {t_pri[low], t_rule[low]} > {t_pri[high], t_rule[high]}) begin
          order_ok = 1'b0;
        end
      end
    end
  end

  // Rows of an unbound bank are FREE, and the odd row of an IPv6 pair has the
  // state, rule ID, priority and version of its even row.
  logic rows_ok;

  always_comb begin
    rows_ok = 1'b1;
    for (int row = 0; row < ENTRIES; row++) begin
      logic [1:0] code;
      code = bind_q[2*bank_of(row)+:2];
      if (code == DNB_BIND_NONE && t_state[row] != T_FREE) rows_ok = 1'b0;
      if (t_state[row] == 2'd3) rows_ok = 1'b0;
      if (code == DNB_BIND_IPV6 && bank_of(
              row
          ) % 2 == 0 &&
              (t_state[row] != t_state[row+ROWS] || t_rule[row] != t_rule[row+ROWS] ||
               t_pri[row] != t_pri[row+ROWS] || t_version[row] != t_version[row+ROWS])) begin
        rows_ok = 1'b0;
      end
    end
  end

  wire table_ok = order_ok && rows_ok;

  // The entry that an operation writes: its key, priority and rule ID
  logic [KEY_USED-1:0] put_value_lo;
  logic [KEY_USED-1:0] put_value_hi;
  logic [KEY_USED-1:0] put_mask_lo;
  logic [KEY_USED-1:0] put_mask_hi;

  assign put_value_lo = op_value_q[0+:KEY_USED];
  assign put_mask_lo  = op_mask_q[0+:KEY_USED];
  assign put_value_hi = op_value_q[KEY_W+:KEY_USED];
  assign put_mask_hi  = op_mask_q[KEY_W+:KEY_USED];

  // Destination: a free position of the operation's profile, both rows of a
  // pair
  logic dst_free;
  logic dst_scope;
  logic in_window;
  logic src_ok;

  always_comb begin
    dst_free  = 1'b0;
    dst_scope = 1'b0;
    in_window = 1'b1;
    src_ok    = 1'b0;
    for (int row = 0; row < ENTRIES; row++) begin
      if (op_row_q == AW'(row)) begin
        dst_scope = op_bank_en_q[bank_of(row)] &&
            (op_pair_q ? bank_of(row) % 2 == 0 && op_bank_en_q[bank_of(row)+1] : 1'b1);
        dst_free = t_state[row] == T_FREE &&
            (!op_pair_q || bank_of(row) % 2 == 1 || t_state[(row+ROWS)%ENTRIES] == T_FREE);
      end
      if (op_src_q == AW'(row)) begin
        src_ok = searched_q[row] && matches_op[row] && t_state[row] == T_VALID;
      end
    end

    // Window: every overlapping entry of another rule in the profile that
    // precedes the entry lies before the destination and every other lies
    // after it.
    for (int row = 0; row < ENTRIES; row++) begin
      logic in_scope;
      logic hit;
      in_scope = op_bank_en_q[bank_of(row)] &&
          (op_pair_q ? bank_of(row) % 2 == 0 && op_bank_en_q[(bank_of(row)+1)%BANKS] : 1'b1);
      hit = half_overlap(t_value[row], t_mask[row], put_value_lo, put_mask_lo);
      if (op_pair_q && bank_of(row) % 2 == 0) begin
        hit = hit && half_overlap(t_value[row+ROWS], t_mask[row+ROWS], put_value_hi, put_mask_hi);
      end
      if (in_scope && t_state[row] != T_FREE && t_rule[row] != op_rule_q && hit) begin
        if ({t_pri[row], t_rule[row]} < {op_priority_q, op_rule_q}) begin
          if (AW'(row) >= op_row_q) in_window = 1'b0;
        end else begin
          if (AW'(row) <= op_row_q) in_window = 1'b0;
        end
      end
    end
  end

  // ===========================================================================
  // Scale rule
  // ===========================================================================
  // The rank unit's ready flag and product are cut in the proof, as in the
  // placement table tasks, and follow this rule, which the simulation checks
  // on the RTL.
  wire  scale_start = u_place.u_rank.scale_start_i;
  wire  scale_begun = u_place.u_rank.start_q;
  wire  scale_ready = u_place.u_rank.ready_q;
  logic scale_clear_q;
  logic scale_armed_q;
  logic scale_ready_q;
  logic scale_rule_ok;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scale_clear_q <= 1'b1;
      scale_armed_q <= 1'b0;
      scale_ready_q <= 1'b0;
    end else begin
      scale_clear_q <= scale_start || scale_begun;
      scale_armed_q <= scale_armed_q || scale_begun;
      scale_ready_q <= scale_ready;
    end
  end

  always_comb begin
    if (scale_clear_q) scale_rule_ok = !scale_ready;
    else if (scale_ready_q) scale_rule_ok = scale_ready;
    else scale_rule_ok = scale_armed_q || !scale_ready;
  end

  // ===========================================================================
  // Properties
  // ===========================================================================
  // Both take the command's profile, so a pair writes both of its rows
  wire profile_ok = op_pair_q == pair && op_bank_en_q == bank_en;
  wire write_ok = !op_write || dst_free && dst_scope && in_window && profile_ok &&
      op_state_q == DNB_ST_PENDING && op_rule_q == cmd_rule_q &&
      op_priority_q == cmd_priority_q && op_version_q == cmd_version_q;
  wire move_ok = !op_move || dst_free && dst_scope && in_window && profile_ok && src_ok &&
      op_src_q != op_row_q;

`ifdef FORMAL

  // Reset in the first cycle only
  logic first_q;

  initial first_q = 1'b1;

  always @(posedge clk) first_q <= 1'b0;

  always @(*) assume (rst_n == !first_q);

`ifdef SCALE_CUT
  always @(*) assume (scale_rule_ok);
`endif

  // The proof can be split by binding: the IPv6 pair, or banks without it
`ifdef PAIR_ONLY
  always @(*) if (bind_set_q) assume (bind_q == {DNB_BIND_IPV6, DNB_BIND_IPV6});
`endif
`ifdef SINGLE_ONLY
  always @(*) if (bind_set_q) assume (bind_q[1:0] != DNB_BIND_IPV6);
`endif

  // Start table
  logic started_q;

  always @(posedge clk) started_q <= rst_n && (started_q || cmd_take);

  always @(*) if (rst_n && bind_set_q && !started_q) assume (table_ok && !any_pending);

  always @(*) begin
    if (rst_n) begin
      f_write : assert (write_ok);
      f_move : assert (move_ok);
`ifdef ORDER_ASSUMED
      // The table's order is assumed in every cycle. A first WRITE or MOVE
      // outside its window fails in a cycle whose table is still legal, so
      // the two properties that remain are proved as they stand.
      if (bind_set_q) assume (table_ok);
`else
      f_order : assert (order_ok);
      f_rows : assert (rows_ok);
`endif
      f_bind : assert (bind_ok);
    end
  end

  always @(*) begin
    if (rst_n) begin
      c_move : cover (op_move);
      c_chain : cover (op_move && pl_moves >= 16'd2);
    end
  end

`else

  a_write :
  assert property (@(posedge clk) disable iff (!rst_n) write_ok);

  a_move :
  assert property (@(posedge clk) disable iff (!rst_n) move_ok);

  a_order_table :
  assert property (@(posedge clk) disable iff (!rst_n) order_ok);

  a_rows :
  assert property (@(posedge clk) disable iff (!rst_n) rows_ok);

  a_decide_scale_rule :
  assert property (@(posedge clk) disable iff (!rst_n) scale_rule_ok);

`endif

endmodule
