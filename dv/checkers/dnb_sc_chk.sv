// =============================================================================
// dnb_sc_chk.sv : array scrubber request, mirror and cancel checks
// =============================================================================

module dnb_sc_chk #(
    parameter BANKS = 8,
    parameter ROWS  = 128
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic                          ms_init_done,
    input logic                          sc_ms_req,
    input logic [                   3:0] sc_ms_op,
    input logic [$clog2(BANKS*ROWS)-1:0] sc_ms_row,
    input logic [                   2:0] sc_ms_state,
    input logic                          ms_sc_gnt,
    input logic                          ms_sc_rsp_valid,
    input logic                          sc_ss_req,
    input logic                          sc_ss_we,
    input logic [$clog2(BANKS*ROWS)-1:0] sc_ss_addr,
    input logic                          ss_sc_ack,
    input logic                          sc_rt_req,
    input logic [                   9:0] sc_rt_addr,
    input logic                          rt_sc_ack,
    input logic [                   3:0] ms_ta_op,
    input logic                          ta_err_any,
    input logic [$clog2(BANKS*ROWS)-1:0] ms_ta_row,
    input logic [$clog2(BANKS*ROWS)-1:0] ms_ta_src_row,
    input logic [                   9:0] ms_ta_rule_id,
    input logic                          ms_ta_pair,
    input logic                          ss_ue_ack,
    input logic                          ue_ss_we,
    input logic [$clog2(BANKS*ROWS)-1:0] ue_ss_addr,
    input logic                          ss_hu_ack,
    input logic                          hu_ss_we,
    input logic [$clog2(BANKS*ROWS)-1:0] hu_ss_addr,
    input logic                          mr_repair,
    input logic [$clog2(BANKS*ROWS)-1:0] mr_repair_row,
    input logic                          cancel,
    input logic [                   9:0] ta_rd_rule_id,
    input logic [      BANKS*ROWS*3-1:0] ta_row_state,
    input logic [        BANKS*ROWS-1:0] ta_row_fault,
    input logic [      BANKS*ROWS*3-1:0] mr_state,
    input logic                          sc_ue_hard_fault,
    input logic                          sc_err_valid,
    input logic [                   3:0] sc_err_source,
    input logic [                  15:0] sc_err_location
);

  localparam int ENTRIES = BANKS * ROWS;
  localparam int AW = $clog2(ENTRIES);
  localparam logic [AW-1:0] PAIR_BIT = AW'(ROWS);
  localparam logic [3:0] OP_WRITE = 4'd1;
  localparam logic [3:0] OP_READ = 4'd2;
  localparam logic [3:0] OP_COMMIT = 4'd4;
  localparam logic [3:0] OP_RETIRE = 4'd5;
  localparam logic [3:0] OP_SWAP = 4'd6;
  localparam logic [3:0] OP_MOVE = 4'd7;
  localparam logic [3:0] OP_STATE = 4'd8;
  localparam logic [3:0] ES_ARRAY = 4'd0;
  localparam logic [3:0] ES_SHADOW = 4'd1;
  localparam logic [3:0] ES_MIRROR = 4'd6;

  function automatic logic legal(logic [2:0] code);
    return code == 3'b000 || code == 3'b011 || code == 3'b101;
  endfunction

  // ===========================================================================
  // Requests
  // ===========================================================================
  a_ms_req_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      sc_ms_req && !ms_sc_gnt |=> sc_ms_req && $stable(
      sc_ms_row
  ))
  else $error("slot request dropped or moved before its grant");

  a_ss_req_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      sc_ss_req && !ss_sc_ack |=> sc_ss_req && $stable(
      sc_ss_addr
  ))
  else $error("shadow request dropped or moved before its acknowledge");

  a_rt_req_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      sc_rt_req && !rt_sc_ack |=> sc_rt_req && $stable(
      sc_rt_addr
  ))
  else $error("rule table request dropped or moved before its acknowledge");

  a_quiet_in_init :
  assert property (@(posedge clk) disable iff (!rst_n)
      !ms_init_done |-> !sc_ms_req && !sc_ss_req && !sc_rt_req)
  else $error("scrubber request before the initialization sweep ended");

  a_write_state_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
      sc_ms_req && (sc_ms_op == OP_WRITE || sc_ms_op == OP_STATE) |-> legal(
      sc_ms_state
  ))
  else $error("scrubber writes an illegal state code");

  // ===========================================================================
  // Mirror against the array
  // ===========================================================================
  // Every row whose two copies both hold a legal code must agree. An upset
  // gives an illegal code in one copy, which leaves the row out.
  logic [ENTRIES-1:0] mirror_differs;

  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      mirror_differs[e] = legal(mr_state[e*3+:3]) && legal(ta_row_state[e*3+:3]) &&
          mr_state[e*3+:3] != ta_row_state[e*3+:3];
    end
  end

  a_mirror_equal :
  assert property (@(posedge clk) disable iff (!rst_n) mirror_differs == '0)
  else $error("mirror differs from the array state");

  // Broadcast hold in the mirror
  // A mirror repair may write the row it repairs in the same cycle, so that
  // row is left out.
  wire op_broadcast = ms_ta_op == OP_COMMIT || ms_ta_op == OP_RETIRE || ms_ta_op == OP_SWAP;
  logic [ENTRIES-1:0] mirror_pending;
  logic [ENTRIES-1:0] mirror_live;
  logic [ENTRIES-1:0] mirror_valid;
  logic [ENTRIES-1:0] mirror_free;
  logic [ENTRIES-1:0] mirror_repaired;

  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      mirror_pending[e] = mr_state[e*3+:3] == 3'b011;
      mirror_valid[e] = mr_state[e*3+:3] == 3'b101;
      mirror_free[e] = mr_state[e*3+:3] == 3'b000;
      mirror_live[e] = mirror_pending[e] || mirror_valid[e];
      mirror_repaired[e] = mr_repair && e == int'(mr_repair_row);
    end
  end

  a_mirror_bcast_held_on_error :
  assert property (@(posedge clk) disable iff (!rst_n)
      (op_broadcast && ta_err_any) |=>
      ~|(~$past(mirror_repaired)
      & (($past(mirror_pending) & mirror_valid) | ($past(mirror_live) & mirror_free))))
  else $error("mirror row changed by broadcast op %0d in a cycle with a row error", $past(ms_ta_op));

  // ===========================================================================
  // Cancelled corrections
  // ===========================================================================
  // From the response of a scrubber READ, a write, state write or MOVE of the
  // row by another requester, or a broadcast on the rule ID read, cancels the
  // correction. The scrubber must not write that row again before it has
  // read it again.
  logic own_slot;
  logic [3:0] granted_op;
  logic read_armed;
  logic [AW-1:0] read_row;
  logic [9:0] read_rule_id;
  logic read_cancelled;

  wire hit_dst = ms_ta_row == read_row || (ms_ta_pair && (ms_ta_row ^ PAIR_BIT) == read_row);
  wire hit_src = ms_ta_src_row == read_row
              || (ms_ta_pair && (ms_ta_src_row ^ PAIR_BIT) == read_row);
  wire other_touch = !own_slot && read_armed
                  && (((ms_ta_op == OP_WRITE || ms_ta_op == OP_STATE || ms_ta_op == OP_MOVE) && hit_dst)
                  || (ms_ta_op == OP_MOVE && hit_src)
                  || ((ms_ta_op == OP_COMMIT || ms_ta_op == OP_RETIRE || ms_ta_op == OP_SWAP)
                  && ms_ta_rule_id == read_rule_id));
  wire own_write = ms_sc_gnt && (sc_ms_op == OP_WRITE || sc_ms_op == OP_STATE);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      own_slot       <= 1'b0;
      granted_op     <= '0;
      read_armed     <= 1'b0;
      read_row       <= '0;
      read_rule_id   <= '0;
      read_cancelled <= 1'b0;
    end else begin
      own_slot <= ms_sc_gnt;
      if (ms_sc_gnt) granted_op <= sc_ms_op;
      if (ms_sc_rsp_valid && granted_op == OP_READ) begin
        read_armed     <= 1'b1;
        read_row       <= sc_ms_row;
        read_rule_id   <= ta_rd_rule_id;
        read_cancelled <= 1'b0;
      end else if (other_touch) begin
        read_cancelled <= 1'b1;
      end
    end
  end

  a_no_cancelled_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      own_write |-> read_armed && sc_ms_row == read_row && !read_cancelled)
  else
    $error(
        "scrubber wrote row %0d after its correction was cancelled or without a read", sc_ms_row
    );

  // A broadcast in a slot between the read and the correction that waits
  // for a later slot, one cover for each broadcast
  wire correction_waits = sc_ms_req && (sc_ms_op == OP_WRITE || sc_ms_op == OP_STATE);

  c_commit_before_correction :
  cover property (@(posedge clk) disable iff (!rst_n)
      other_touch && ms_ta_op == OP_COMMIT && correction_waits);
  c_retire_before_correction :
  cover property (@(posedge clk) disable iff (!rst_n)
      other_touch && ms_ta_op == OP_RETIRE && correction_waits);
  c_swap_before_correction :
  cover property (@(posedge clk) disable iff (!rst_n)
      other_touch && ms_ta_op == OP_SWAP && correction_waits);

  // ===========================================================================
  // Shadow write-back
  // ===========================================================================
  // A write of the word by the engine or the host after the scrubber's read
  // of it drops the scrubber's write-back of the word it read.
  logic shadow_armed;
  logic [AW-1:0] shadow_addr;
  logic shadow_cancelled;

  wire other_shadow_write = shadow_armed
                         && ((ss_ue_ack && ue_ss_we && ue_ss_addr == shadow_addr)
                         || (ss_hu_ack && hu_ss_we && hu_ss_addr == shadow_addr));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_armed     <= 1'b0;
      shadow_addr      <= '0;
      shadow_cancelled <= 1'b0;
    end else if (ss_sc_ack && !sc_ss_we) begin
      shadow_armed     <= 1'b1;
      shadow_addr      <= sc_ss_addr;
      shadow_cancelled <= 1'b0;
    end else if (other_shadow_write) begin
      shadow_cancelled <= 1'b1;
    end
  end

  a_no_stale_write_back :
  assert property (@(posedge clk) disable iff (!rst_n)
      ss_sc_ack && sc_ss_we |-> shadow_armed && sc_ss_addr == shadow_addr && !shadow_cancelled)
  else $error("scrubber wrote back shadow word %0d after another port wrote it", sc_ss_addr);

  c_shadow_write_before_decision :
  cover property (@(posedge clk) disable iff (!rst_n)
      other_shadow_write && !shadow_cancelled && !sc_ss_req);
  c_shadow_write_over_write_back :
  cover property (@(posedge clk) disable iff (!rst_n)
      other_shadow_write && !shadow_cancelled && sc_ss_req && sc_ss_we);

  // ===========================================================================
  // Causes of a cancel
  // ===========================================================================
  // Only a write of the item row counts: a row write, state write or MOVE
  // to it, a MOVE from it, the partner row of a pair operation, a shadow
  // write of its word or a repair of its mirror entry. A broadcast counts
  // only on the rule ID read from the row or its shadow word.
  wire item_dst = ms_ta_row == sc_ms_row || (ms_ta_pair && (ms_ta_row ^ PAIR_BIT) == sc_ms_row);
  wire item_src = ms_ta_src_row == sc_ms_row
               || (ms_ta_pair && (ms_ta_src_row ^ PAIR_BIT) == sc_ms_row);
  wire item_array_write = !own_slot
                       && (((ms_ta_op == OP_WRITE || ms_ta_op == OP_STATE || ms_ta_op == OP_MOVE)
                       && item_dst) || (ms_ta_op == OP_MOVE && item_src));
  wire item_broadcast = !own_slot
                     && (ms_ta_op == OP_COMMIT || ms_ta_op == OP_RETIRE || ms_ta_op == OP_SWAP)
                     && (ms_ta_rule_id == read_rule_id || ms_ta_rule_id == sc_rt_addr);
  wire item_shadow_write = (ss_ue_ack && ue_ss_we && ue_ss_addr == sc_ms_row)
                        || (ss_hu_ack && hu_ss_we && hu_ss_addr == sc_ms_row);
  wire item_mirror_write = mr_repair && mr_repair_row == sc_ms_row;

  a_cancel_cause :
  assert property (@(posedge clk) disable iff (!rst_n)
      cancel |-> item_array_write || item_broadcast || item_shadow_write || item_mirror_write)
  else
    $error(
        "correction of row %0d cancelled by op %0d on row %0d from row %0d (pair %0b)",
        $sampled(sc_ms_row),
        $sampled(ms_ta_op),
        $sampled(ms_ta_row),
        $sampled(ms_ta_src_row),
        $sampled(ms_ta_pair)
    );

  // ===========================================================================
  // Flags and events
  // ===========================================================================
  a_hard_needs_fault :
  assert property (@(posedge clk) disable iff (!rst_n) sc_ue_hard_fault |-> $past(|ta_row_fault))
  else $error("hard fault flag without a row in error");

  a_event_source :
  assert property (@(posedge clk) disable iff (!rst_n)
      sc_err_valid |-> (sc_err_source == ES_ARRAY || sc_err_source == ES_SHADOW
                        || sc_err_source == ES_MIRROR) && sc_err_location < 16'(ENTRIES))
  else $error("error event with a foreign source or a location outside the array");

  // Coverage
  c_cancelled :
  cover property (@(posedge clk) disable iff (!rst_n) other_touch && !read_cancelled);
  c_own_write :
  cover property (@(posedge clk) disable iff (!rst_n) own_write);
  c_cancel_by_move :
  cover property (@(posedge clk) disable iff (!rst_n) cancel && ms_ta_op == OP_MOVE);
  c_hard_fault :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(sc_ue_hard_fault));

endmodule

bind dnb_sc_scrub dnb_sc_chk #(
    .BANKS(BANKS),
    .ROWS (ROWS)
) u_sc_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .ms_init_done    (ms_init_done),
    .sc_ms_req       (sc_ms_req),
    .sc_ms_op        (sc_ms_op),
    .sc_ms_row       (sc_ms_row),
    .sc_ms_state     (sc_ms_state),
    .ms_sc_gnt       (ms_sc_gnt),
    .ms_sc_rsp_valid (ms_sc_rsp_valid),
    .sc_ss_req       (sc_ss_req),
    .sc_ss_we        (sc_ss_we),
    .sc_ss_addr      (sc_ss_addr),
    .ss_sc_ack       (ss_sc_ack),
    .sc_rt_req       (sc_rt_req),
    .sc_rt_addr      (sc_rt_addr),
    .rt_sc_ack       (rt_sc_ack),
    .ms_ta_op        (ms_ta_op),
    .ta_err_any      (ta_err_any),
    .ms_ta_row       (ms_ta_row),
    .ms_ta_src_row   (ms_ta_src_row),
    .ms_ta_rule_id   (ms_ta_rule_id),
    .ms_ta_pair      (ms_ta_pair),
    .ss_ue_ack       (ss_ue_ack),
    .ue_ss_we        (ue_ss_we),
    .ue_ss_addr      (ue_ss_addr),
    .ss_hu_ack       (ss_hu_ack),
    .hu_ss_we        (hu_ss_we),
    .hu_ss_addr      (hu_ss_addr),
    .mr_repair       (mr_repair),
    .mr_repair_row   (mr_repair_row),
    .cancel          (interfere),
    .ta_rd_rule_id   (ta_rd_rule_id),
    .ta_row_state    (ta_row_state),
    .ta_row_fault    (ta_row_fault),
    .mr_state        (mr_state),
    .sc_ue_hard_fault(sc_ue_hard_fault),
    .sc_err_valid    (sc_err_valid),
    .sc_err_source   (sc_err_source),
    .sc_err_location (sc_err_location)
);
