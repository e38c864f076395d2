// =============================================================================
// dnb_ue_control.v : engine command sequence and completion
// =============================================================================

module dnb_ue_control #(
    parameter BANKS = 8
) (
    clk,
    rst_n,
    ms_init_done,
    hu_ue_cmd_valid,
    cmd_rule_id,
    ue_hu_cmd_ready,
    ue_hu_cpl_valid,
    ue_hu_cpl_status,
    ue_hu_cpl_reason,
    ue_hu_cpl_rule_id,
    ue_hu_cpl_entries,
    hu_ue_cpl_ready,
    ue_hu_hard_fault,
    ue_hu_idle,
    rs_ue_req,
    rs_ue_op,
    rs_ue_version,
    ue_rs_done,
    ue_rs_status,
    ue_rs_hard_fault,
    ue_rs_entries,
    ue_rs_rule_upd,
    ue_rs_rule_upd_id,
    ue_rs_rule_upd_coded,
    take,
    svc_take,
    svc_q,
    profile_q,
    rule_id_q,
    action_q,
    value_seen_q,
    is_insert,
    is_delete,
    is_modify,
    is_place,
    is_retire,
    is_unpin,
    is_settle,
    check_reason,
    src_coded,
    dst_coded,
    src_encoding,
    dst_encoding,
    code_dst,
    code_entry_ok,
    place_read,
    table_profile,
    action_copy,
    expand_start,
    count_valid,
    expand_count,
    table_full,
    pfx_valid,
    pfx_last,
    pfx_next,
    profile_banks,
    bank_en_q,
    version_q,
    bcast_op_q,
    bcast_version_q,
    pl_place,
    pl_bcast,
    pl_purge,
    pl_scale_start,
    pl_done,
    pl_status,
    pl_idle,
    pn_start,
    pn_done,
    pn_status,
    pn_idle,
    ue_as_req,
    ue_as_we,
    ue_as_addr,
    ue_as_wdata,
    as_ue_ack,
    as_ue_uncorrectable,
    ue_rt_req,
    ue_rt_we,
    ue_rt_addr,
    ue_rt_wdata,
    rt_ue_ack,
    rt_ue_rvalid,
    rt_ue_rdata,
    rt_ue_uncorrectable,
    ue_hc_clear_req,
    ue_hc_clear_id,
    hc_ue_clear_ack,
    ue_sc_cmd_active,
    ue_sc_cmd_rule_id,
    ue_sc_cmd_version
);

  `include "dnb_params.vh"
  `include "dnb_entry_defs.vh"
  `include "dnb_cmd_defs.vh"

  localparam COUNT_W = DNB_UE_COUNT_W;
  localparam DRAIN_W = $clog2(DNB_DRAIN_CYCLES + 1);
  localparam [DRAIN_W-1:0] DRAIN_LAST = DNB_DRAIN_CYCLES - 1;

  // Placement results
  localparam [1:0] PL_OK = 2'd0;
  localparam [1:0] PL_NO_SLOT = 2'd1;
  localparam [1:0] PL_BAD_SHADOW = 2'd2;
  localparam [1:0] PL_HARD_FAULT = 2'd3;

  // Pin results
  localparam [1:0] PN_OK = 2'd0;
  localparam [1:0] PN_BAD_SHADOW = 2'd1;
  localparam [1:0] PN_HARD_FAULT = 2'd2;

  // Command states
  localparam [4:0] ST_IDLE = 5'd0;
  localparam [4:0] ST_CHECK = 5'd1;
  localparam [4:0] ST_CODE_SRC = 5'd2;
  localparam [4:0] ST_CODE_DST = 5'd3;
  localparam [4:0] ST_TABLE_READ = 5'd4;
  localparam [4:0] ST_TABLE_WAIT = 5'd5;
  localparam [4:0] ST_TABLE_CHECK = 5'd6;
  localparam [4:0] ST_COUNT = 5'd7;
  localparam [4:0] ST_NEXT = 5'd8;
  localparam [4:0] ST_PLACE = 5'd9;
  localparam [4:0] ST_PLACE_WAIT = 5'd10;
  localparam [4:0] ST_FINISH = 5'd11;
  localparam [4:0] ST_BCAST = 5'd12;
  localparam [4:0] ST_BCAST_WAIT = 5'd13;
  localparam [4:0] ST_TABLE_WRITE = 5'd14;
  localparam [4:0] ST_CPL = 5'd15;
  localparam [4:0] ST_PURGE = 5'd16;
  localparam [4:0] ST_PURGE_WAIT = 5'd17;
  localparam [4:0] ST_PIN = 5'd18;
  localparam [4:0] ST_PIN_WAIT = 5'd19;
  localparam [4:0] ST_EXPAND = 5'd20;
  localparam [4:0] ST_COPY = 5'd21;
  localparam [4:0] ST_PEND_WRITE = 5'd22;

  // What follows a broadcast
  localparam [1:0] THEN_CPL = 2'd0;
  localparam [1:0] THEN_TABLE = 2'd1;
  localparam [1:0] THEN_PLACED = 2'd2;

  // ===========================================================================
  // Ports
  // ===========================================================================
  input wire clk;
  input wire rst_n;
  input wire ms_init_done;

  // Command ring
  input wire hu_ue_cmd_valid;
  input wire [DNB_RID_W-1:0] cmd_rule_id;
  output wire ue_hu_cmd_ready;
  output wire ue_hu_cpl_valid;
  output wire [3:0] ue_hu_cpl_status;
  output wire [7:0] ue_hu_cpl_reason;
  output reg [DNB_RID_W-1:0] ue_hu_cpl_rule_id;
  output wire [COUNT_W-1:0] ue_hu_cpl_entries;
  input wire hu_ue_cpl_ready;
  output wire ue_hu_hard_fault;
  output wire ue_hu_idle;

  // Re-encode sequencer
  input wire rs_ue_req;
  input wire [1:0] rs_ue_op;
  input wire rs_ue_version;
  output wire ue_rs_done;
  output wire [3:0] ue_rs_status;
  output wire ue_rs_hard_fault;
  output wire [COUNT_W-1:0] ue_rs_entries;
  output reg ue_rs_rule_upd;
  output reg [DNB_RID_W-1:0] ue_rs_rule_upd_id;
  output reg ue_rs_rule_upd_coded;

  // Accepting edges
  output wire take;
  output wire svc_take;

  // Registered command
  input wire svc_q;
  input wire [1:0] profile_q;
  input wire [DNB_RID_W-1:0] rule_id_q;
  input wire [DNB_ACT_W-1:0] action_q;
  input wire value_seen_q;
  input wire is_insert;
  input wire is_delete;
  input wire is_modify;
  input wire is_place;
  input wire is_retire;
  input wire is_unpin;
  input wire is_settle;

  // Checks 1 to 10
  input wire [7:0] check_reason;
  input wire src_coded;
  input wire dst_coded;
  input wire [DNB_RTF_W-1:0] src_encoding;
  input wire [DNB_RTF_W-1:0] dst_encoding;
  output wire code_dst;
  input wire code_entry_ok;

  // Loads of a PLACE
  output wire place_read;
  output wire [1:0] table_profile;
  output wire action_copy;

  // Expansion and free rows, check 15
  output wire expand_start;
  input wire count_valid;
  input wire [COUNT_W-1:0] expand_count;
  input wire table_full;
  input wire pfx_valid;
  input wire pfx_last;
  output wire pfx_next;

  // Placement and broadcasts
  input wire [BANKS-1:0] profile_banks;
  output reg [BANKS-1:0] bank_en_q;
  output reg version_q;
  output reg [DNB_OP_W-1:0] bcast_op_q;
  output reg bcast_version_q;
  output wire pl_place;
  output wire pl_bcast;
  output wire pl_purge;
  output wire pl_scale_start;
  input wire pl_done;
  input wire [1:0] pl_status;
  input wire pl_idle;

  // Phase pin and unpin
  output wire pn_start;
  input wire pn_done;
  input wire [1:0] pn_status;
  input wire pn_idle;

  // Action store
  output reg ue_as_req;
  output wire ue_as_we;
  output wire [DNB_ACT_AW-1:0] ue_as_addr;
  output wire [DNB_ACT_W-1:0] ue_as_wdata;
  input wire as_ue_ack;
  input wire as_ue_uncorrectable;

  // Rule table
  output reg ue_rt_req;
  output reg ue_rt_we;
  output wire [DNB_RID_W-1:0] ue_rt_addr;
  output reg [DNB_RT_DATA_W-1:0] ue_rt_wdata;
  input wire rt_ue_ack;
  input wire rt_ue_rvalid;
  input wire [DNB_RT_DATA_W-1:0] rt_ue_rdata;
  input wire rt_ue_uncorrectable;

  // Hit counters
  output reg ue_hc_clear_req;
  output wire [DNB_RID_W-1:0] ue_hc_clear_id;
  input wire hc_ue_clear_ack;

  // Error manager
  output reg ue_sc_cmd_active;
  output wire [DNB_RID_W-1:0] ue_sc_cmd_rule_id;
  output wire ue_sc_cmd_version;

  // ===========================================================================
  // Accepting edges and unit strobes
  // ===========================================================================
  reg [4:0] state;

  // A ring command goes first. The sequencer only asks while a REENCODE is
  // in execution, when no ring command is offered.
  assign take     = hu_ue_cmd_valid && ue_hu_cmd_ready;
  assign svc_take = ms_init_done && (state == ST_IDLE) && rs_ue_req && !hu_ue_cmd_valid;

  // Rule table word, checks 11 to 14
  reg [DNB_RT_DATA_W-1:0] table_q;
  reg table_bad_q;

  wire table_in_use = table_q[DNB_RT_IN_USE];
  wire table_version = table_q[DNB_RT_VERSION];

  assign table_profile = table_q[DNB_RT_PROFILE+:2];
  assign place_read    = (state == ST_TABLE_CHECK) && is_place && !table_bad_q;

  assign code_dst     = (state == ST_CODE_DST);
  assign expand_start = ((state == ST_CHECK) && (check_reason == DNB_CR_NONE) && !is_delete)
                      || (state == ST_EXPAND);
  assign pfx_next     = (state == ST_NEXT) && pfx_valid;

  assign pl_place = (state == ST_PLACE) && pl_idle;
  assign pl_bcast = (state == ST_BCAST) && pl_idle;
  assign pl_purge = (state == ST_PURGE) && pl_idle;
  assign pl_scale_start = (state == ST_COUNT) && count_valid && !table_full;
  assign pn_start = (state == ST_PIN) && pn_idle;

  // ===========================================================================
  // Rule table words
  // ===========================================================================
  reg [COUNT_W-1:0] count_q;

  reg [DNB_RT_DATA_W-1:0] table_word;
  reg [DNB_RT_DATA_W-1:0] pend_word;
  reg [DNB_RT_DATA_W-1:0] settle_word;

  always @(*) begin
    // INSERT and MODIFY
    table_word = {DNB_RT_DATA_W{1'b0}};
    table_word[DNB_RT_IN_USE] = 1'b1;
    table_word[DNB_RT_VERSION] = version_q;
    table_word[DNB_RT_PROFILE+:2] = profile_q;
    table_word[DNB_RT_ENTRIES+:COUNT_W] = count_q;
    table_word[DNB_RT_SRC+:DNB_RTF_W] = src_encoding;
    table_word[DNB_RT_DST+:DNB_RTF_W] = dst_encoding;

    // PLACE, live fields as read
    pend_word = table_q;
    pend_word[DNB_RT_PEND_VERSION] = version_q;
    pend_word[DNB_RT_PEND_SRC+:DNB_RTF_W] = src_encoding;
    pend_word[DNB_RT_PEND_DST+:DNB_RTF_W] = dst_encoding;
    pend_word[DNB_RT_PEND_ENTRIES+:COUNT_W] = count_q;

    // SETTLE
    settle_word = table_q;
    settle_word[DNB_RT_VERSION] = table_q[DNB_RT_PEND_VERSION];
    settle_word[DNB_RT_SRC+:DNB_RTF_W] = table_q[DNB_RT_PEND_SRC+:DNB_RTF_W];
    settle_word[DNB_RT_DST+:DNB_RTF_W] = table_q[DNB_RT_PEND_DST+:DNB_RTF_W];
    settle_word[DNB_RT_ENTRIES+:COUNT_W] = table_q[DNB_RT_PEND_ENTRIES+:COUNT_W];
    settle_word[DNB_RT_PEND_VERSION] = 1'b0;
    settle_word[DNB_RT_PEND_SRC+:DNB_RTF_W] = {DNB_RTF_W{1'b0}};
    settle_word[DNB_RT_PEND_DST+:DNB_RTF_W] = {DNB_RTF_W{1'b0}};
    settle_word[DNB_RT_PEND_ENTRIES+:COUNT_W] = {COUNT_W{1'b0}};
  end

  // ===========================================================================
  // Action, counter and rule table requests
  // ===========================================================================
  reg as_done_q;
  reg as_bad_q;
  reg hc_done_q;
  reg rt_done_q;
  reg live_write_q;
  reg copy_read_q;

  // A PLACE reads the live action word and writes it under the new version
  assign ue_rt_addr     = rule_id_q;
  assign ue_as_we       = !copy_read_q;
  assign ue_as_addr     = {version_q ^ copy_read_q, rule_id_q};
  assign ue_as_wdata    = action_q;
  assign ue_hc_clear_id = rule_id_q;
  assign action_copy    = ue_as_req && as_ue_ack && copy_read_q;

  assign ue_sc_cmd_rule_id = rule_id_q;
  assign ue_sc_cmd_version = version_q;

  // Rule table writes that set live fields, reported to the sequencer
  wire rt_written = ue_rt_req && rt_ue_ack && ue_rt_we;
  wire [1:0] upd_src_mode = ue_rt_wdata[DNB_RT_SRC+DNB_RTF_MODE+:2];
  wire [1:0] upd_dst_mode = ue_rt_wdata[DNB_RT_DST+DNB_RTF_MODE+:2];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ue_rs_rule_upd       <= 1'b0;
      ue_rs_rule_upd_id    <= {DNB_RID_W{1'b0}};
      ue_rs_rule_upd_coded <= 1'b0;
    end else begin
      ue_rs_rule_upd <= rt_written && live_write_q;
      if (rt_written && live_write_q) begin
        ue_rs_rule_upd_id    <= rule_id_q;
        ue_rs_rule_upd_coded <= ue_rt_wdata[DNB_RT_IN_USE]
                              && (upd_src_mode == DNB_PM_CODED || upd_dst_mode == DNB_PM_CODED);
      end
    end
  end

  // ===========================================================================
  // Completion
  // ===========================================================================
  reg [3:0] status_q;
  reg [7:0] reason_q;
  reg [COUNT_W-1:0] entries_q;
  reg hard_fault_q;
  reg [DRAIN_W-1:0] drain_q;

  assign ue_hu_cmd_ready   = ms_init_done && (state == ST_IDLE);
  assign ue_hu_cpl_valid   = (state == ST_CPL) && !svc_q;
  assign ue_hu_cpl_status  = status_q;
  assign ue_hu_cpl_reason  = reason_q;
  assign ue_hu_cpl_entries = entries_q;
  assign ue_hu_hard_fault  = ue_hu_cpl_valid && hu_ue_cpl_ready && hard_fault_q;
  assign ue_hu_idle        = (state == ST_IDLE);

  assign ue_rs_done       = (state == ST_CPL) && svc_q;
  assign ue_rs_status     = status_q;
  assign ue_rs_hard_fault = ue_rs_done && hard_fault_q;
  assign ue_rs_entries    = entries_q;

  // ===========================================================================
  // Command sequence
  // ===========================================================================
  reg ent_last_q;
  reg [1:0] bcast_then_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state             <= ST_IDLE;
      table_q           <= {DNB_RT_DATA_W{1'b0}};
      table_bad_q       <= 1'b0;
      ent_last_q        <= 1'b0;
      bank_en_q         <= {BANKS{1'b0}};
      version_q         <= 1'b0;
      bcast_op_q        <= DNB_OP_NOP;
      bcast_version_q   <= 1'b0;
      bcast_then_q      <= THEN_CPL;
      count_q           <= {COUNT_W{1'b0}};
      ue_rt_req         <= 1'b0;
      ue_rt_we          <= 1'b0;
      ue_rt_wdata       <= {DNB_RT_DATA_W{1'b0}};
      live_write_q      <= 1'b0;
      ue_as_req         <= 1'b0;
      copy_read_q       <= 1'b0;
      ue_hc_clear_req   <= 1'b0;
      as_done_q         <= 1'b0;
      as_bad_q          <= 1'b0;
      hc_done_q         <= 1'b0;
      rt_done_q         <= 1'b0;
      ue_sc_cmd_active  <= 1'b0;
      status_q          <= DNB_CS_OK;
      reason_q          <= DNB_CR_NONE;
      ue_hu_cpl_rule_id <= {DNB_RID_W{1'b0}};
      entries_q         <= {COUNT_W{1'b0}};
      hard_fault_q      <= 1'b0;
      drain_q           <= {DRAIN_W{1'b0}};
    end else begin
      // Request handshakes
      if (ue_rt_req && rt_ue_ack) begin
        ue_rt_req <= 1'b0;
        rt_done_q <= ue_rt_we;
      end
      if (ue_as_req && as_ue_ack) begin
        ue_as_req <= 1'b0;
        as_done_q <= 1'b1;
        as_bad_q  <= copy_read_q && as_ue_uncorrectable;
      end
      if (ue_hc_clear_req && hc_ue_clear_ack) begin
        ue_hc_clear_req <= 1'b0;
        hc_done_q       <= 1'b1;
      end

      case (state)
        ST_IDLE: begin
          if (take) begin
            state             <= ST_CHECK;
            ue_hu_cpl_rule_id <= cmd_rule_id;
            status_q          <= DNB_CS_OK;
            reason_q          <= DNB_CR_NONE;
            entries_q         <= {COUNT_W{1'b0}};
            hard_fault_q      <= 1'b0;
          end else if (svc_take) begin
            status_q     <= DNB_CS_OK;
            reason_q     <= DNB_CR_NONE;
            entries_q    <= {COUNT_W{1'b0}};
            hard_fault_q <= 1'b0;
            count_q      <= {COUNT_W{1'b0}};
            case (rs_ue_op)
              DNB_RS_OP_RETIRE: begin
                state           <= ST_BCAST;
                bcast_op_q      <= DNB_OP_RETIRE;
                bcast_version_q <= rs_ue_version;
                bcast_then_q    <= THEN_CPL;
              end
              DNB_RS_OP_UNPIN: begin
                state <= ST_PIN;
              end
              default: begin
                state <= ST_TABLE_READ;
              end
            endcase
          end
        end

        // Checks 1 to 9 on the registered record
        ST_CHECK: begin
          if (check_reason != DNB_CR_NONE) begin
            state    <= ST_CPL;
            status_q <= DNB_CS_MALFORMED;
            reason_q <= check_reason;
          end else if (is_delete) begin
            state <= ST_TABLE_READ;
          end else begin
            state <= ST_CODE_SRC;
          end
        end

        ST_CODE_SRC: begin
          if (src_coded && !code_entry_ok) begin
            state    <= ST_CPL;
            status_q <= DNB_CS_MALFORMED;
            reason_q <= DNB_CR_CODE_TABLE;
          end else begin
            state <= ST_CODE_DST;
          end
        end

        ST_CODE_DST: begin
          if (dst_coded && !code_entry_ok) begin
            state    <= ST_CPL;
            status_q <= DNB_CS_MALFORMED;
            reason_q <= DNB_CR_CODE_TABLE;
          end else begin
            state <= ST_TABLE_READ;
          end
        end

        ST_TABLE_READ: begin
          ue_rt_req <= 1'b1;
          ue_rt_we  <= 1'b0;
          state     <= ST_TABLE_WAIT;
        end

        ST_TABLE_WAIT: begin
          if (rt_ue_rvalid) begin
            table_q     <= rt_ue_rdata;
            table_bad_q <= rt_ue_uncorrectable;
            state       <= ST_TABLE_CHECK;
          end
        end

        ST_TABLE_CHECK: begin
          if (table_bad_q) begin
            state    <= ST_CPL;
            status_q <= DNB_CS_UNCORRECTABLE;
          end else if (is_settle) begin
            state        <= ST_TABLE_WRITE;
            ue_rt_req    <= 1'b1;
            ue_rt_we     <= 1'b1;
            ue_rt_wdata  <= settle_word;
            live_write_q <= 1'b1;
            rt_done_q    <= 1'b0;
          end else if (is_place) begin
            state     <= ST_PIN;
            version_q <= ~table_version;
          end else if (is_insert && table_in_use) begin
            state    <= ST_CPL;
            status_q <= DNB_CS_EXISTS;
          end else if (!is_insert && !table_in_use) begin
            state    <= ST_CPL;
            status_q <= DNB_CS_NOT_FOUND;
          end else if (is_modify && table_profile != profile_q) begin
            state    <= ST_CPL;
            status_q <= DNB_CS_MALFORMED;
            reason_q <= DNB_CR_PROFILE_CHANGE;
          end else if (is_delete) begin
            state           <= ST_BCAST;
            version_q       <= table_version;
            bcast_op_q      <= DNB_OP_RETIRE;
            bcast_version_q <= table_version;
            bcast_then_q    <= THEN_TABLE;
          end else begin
            state     <= ST_COUNT;
            version_q <= ~table_version;
            bank_en_q <= profile_banks;
          end
        end

        // Old rows of a PLACE pinned, or the rows of an UNPIN released
        ST_PIN: begin
          if (pn_idle) begin
            state <= ST_PIN_WAIT;
          end
        end

        ST_PIN_WAIT: begin
          if (pn_done) begin
            if (pn_status == PN_HARD_FAULT) begin
              state        <= ST_CPL;
              status_q     <= DNB_CS_UNCORRECTABLE;
              hard_fault_q <= 1'b1;
            end else if (is_unpin) begin
              state    <= ST_CPL;
              status_q <= (pn_status == PN_BAD_SHADOW) ? DNB_CS_UNCORRECTABLE : DNB_CS_OK;
            end else if (pn_status == PN_OK && value_seen_q) begin
              state <= ST_EXPAND;
            end else begin
              // No usable shadow word, nothing of the new version written
              state           <= ST_BCAST;
              status_q        <= DNB_CS_UNCORRECTABLE;
              bcast_op_q      <= DNB_OP_RETIRE;
              bcast_version_q <= version_q;
              bcast_then_q    <= THEN_CPL;
            end
          end
        end

        ST_EXPAND: begin
          state     <= ST_COUNT;
          bank_en_q <= profile_banks;
        end

        // Check 15, the free counts have settled since the last slot
        ST_COUNT: begin
          if (count_valid) begin
            count_q <= expand_count;
            if (table_full) begin
              state    <= ST_CPL;
              status_q <= DNB_CS_TABLE_FULL;
            end else begin
              state            <= ST_NEXT;
              ue_sc_cmd_active <= 1'b1;
            end
          end
        end

        ST_NEXT: begin
          if (pfx_valid) begin
            ent_last_q <= pfx_last;
            state      <= ST_PLACE;
          end
        end

        ST_PLACE: begin
          if (pl_idle) begin
            state <= ST_PLACE_WAIT;
          end
        end

        ST_PLACE_WAIT: begin
          if (pl_done) begin
            case (pl_status)
              PL_OK: begin
                if (ent_last_q) begin
                  state           <= is_place ? ST_COPY : ST_FINISH;
                  ue_as_req       <= 1'b1;
                  copy_read_q     <= is_place;
                  ue_hc_clear_req <= is_insert;
                  as_done_q       <= 1'b0;
                  hc_done_q       <= !is_insert;
                end else begin
                  state <= ST_NEXT;
                end
              end
              PL_HARD_FAULT: begin
                state        <= ST_PURGE;
                status_q     <= DNB_CS_UNCORRECTABLE;
                hard_fault_q <= 1'b1;
              end
              PL_NO_SLOT, PL_BAD_SHADOW: begin
                // Rollback of the rule's own entries
                state           <= ST_BCAST;
                bcast_op_q      <= DNB_OP_RETIRE;
                bcast_version_q <= version_q;
                bcast_then_q    <= THEN_CPL;
                status_q        <= (pl_status == PL_NO_SLOT) ? DNB_CS_NO_SLOT : DNB_CS_UNCORRECTABLE;
              end
              default: begin
                state <= ST_CPL;
              end
            endcase
          end
        end

        // Live action word read, then written under the new version
        ST_COPY: begin
          if (as_done_q) begin
            if (as_bad_q) begin
              state           <= ST_BCAST;
              status_q        <= DNB_CS_UNCORRECTABLE;
              bcast_op_q      <= DNB_OP_RETIRE;
              bcast_version_q <= version_q;
              bcast_then_q    <= THEN_CPL;
            end else begin
              state       <= ST_FINISH;
              ue_as_req   <= 1'b1;
              copy_read_q <= 1'b0;
              as_done_q   <= 1'b0;
            end
          end
        end

        // Action word and counter clear before the commit
        ST_FINISH: begin
          if (as_done_q && hc_done_q) begin
            if (is_place) begin
              state        <= ST_PEND_WRITE;
              ue_rt_req    <= 1'b1;
              ue_rt_we     <= 1'b1;
              ue_rt_wdata  <= pend_word;
              live_write_q <= 1'b0;
              rt_done_q    <= 1'b0;
            end else begin
              state           <= ST_BCAST;
              bcast_op_q      <= is_insert ? DNB_OP_COMMIT : DNB_OP_SWAP;
              bcast_version_q <= version_q;
              bcast_then_q    <= THEN_TABLE;
            end
          end
        end

        // Pending fields of a PLACE, written before its commit
        ST_PEND_WRITE: begin
          if (rt_done_q) begin
            state           <= ST_BCAST;
            bcast_op_q      <= DNB_OP_COMMIT;
            bcast_version_q <= version_q;
            bcast_then_q    <= THEN_PLACED;
          end
        end

        ST_BCAST: begin
          if (pl_idle) begin
            state <= ST_BCAST_WAIT;
          end
        end

        ST_BCAST_WAIT: begin
          if (pl_done) begin
            if (pl_status == PL_HARD_FAULT) begin
              // A DELETE or RETIRE that did not retire leaves the rows as
              // they were. The entries written by the command are freed row
              // by row.
              state        <= (is_delete || is_retire) ? ST_CPL : ST_PURGE;
              status_q     <= DNB_CS_UNCORRECTABLE;
              hard_fault_q <= 1'b1;
            end else if (bcast_then_q == THEN_TABLE) begin
              state        <= ST_TABLE_WRITE;
              ue_rt_req    <= 1'b1;
              ue_rt_we     <= 1'b1;
              ue_rt_wdata  <= is_delete ? {{(DNB_RT_DATA_W - 2) {1'b0}}, version_q, 1'b0} : table_word;
              live_write_q <= 1'b1;
              rt_done_q    <= 1'b0;
              drain_q      <= {DRAIN_W{1'b0}};
            end else begin
              state <= ST_CPL;
              if (bcast_then_q == THEN_PLACED) begin
                entries_q <= count_q;
              end
            end
          end
        end

        // Rule table word after the broadcast. A DELETE then waits until
        // every lookup accepted before its RETIRE has been counted.
        ST_TABLE_WRITE: begin
          if (drain_q != DRAIN_LAST) begin
            drain_q <= drain_q + 1'b1;
          end
          if (rt_done_q && (!is_delete || drain_q == DRAIN_LAST)) begin
            state     <= ST_CPL;
            entries_q <= (is_delete || svc_q) ? {COUNT_W{1'b0}} : count_q;
          end
        end

        ST_PURGE: begin
          if (pl_idle) begin
            state <= ST_PURGE_WAIT;
          end
        end

        ST_PURGE_WAIT: begin
          if (pl_done) begin
            state <= ST_CPL;
          end
        end

        // A service operation ends with the one-cycle done
        ST_CPL: begin
          if (svc_q || hu_ue_cpl_ready) begin
            state            <= ST_IDLE;
            ue_sc_cmd_active <= 1'b0;
          end
        end

        default: begin
          state <= ST_IDLE;
        end
      endcase
    end
  end

endmodule
