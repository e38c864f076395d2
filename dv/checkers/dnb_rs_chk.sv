// =============================================================================
// dnb_rs_chk.sv : re-encode sequencer handshake and sequence checks
// =============================================================================

module dnb_rs_chk #(
    parameter int RULES = 1024
) (
    input logic             clk,
    input logic [      4:0] drain,
    input logic             rst_n,
    input logic             hu_rs_cmd_valid,
    input logic             rs_hu_cmd_ready,
    input logic             rs_hu_cpl_valid,
    input logic             hu_ue_cpl_ready,
    input logic [      3:0] rs_hu_cpl_status,
    input logic [      7:0] rs_hu_cpl_reason,
    input logic [      9:0] rs_hu_cpl_entries,
    input logic [     15:0] rs_hu_cpl_moves,
    input logic             rs_hu_hard_fault,
    input logic             rs_hu_idle,
    input logic             rs_ue_req,
    input logic [      1:0] rs_ue_op,
    input logic             rs_ue_first,
    input logic [      9:0] rs_ue_rule_id,
    input logic             rs_ue_version,
    input logic             rs_ue_phase,
    input logic [     63:0] rs_ue_src,
    input logic [     63:0] rs_ue_dst,
    input logic             ue_rs_done,
    input logic             rs_hu_rd_req,
    input logic [     39:0] rs_hu_rd_addr,
    input logic             hu_rs_rd_done,
    input logic             rs_re_req,
    input logic             rs_re_we,
    input logic             rs_re_copy,
    input logic             rs_re_active,
    input logic             rs_re_field,
    input logic             rs_re_layer,
    input logic [      5:0] rs_re_slot,
    input logic [     15:0] rs_re_lo,
    input logic [     15:0] rs_re_hi,
    input logic             rs_re_valid,
    input logic             re_hu_ack,
    input logic             re_hu_parity_err,
    input logic             rs_re_flip_req,
    input logic             re_hu_flip_done,
    input logic             re_hu_flip_ok,
    input logic             rs_rt_req,
    input logic [      9:0] rs_rt_addr,
    input logic             rt_ue_ack,
    input logic [RULES-1:0] rs_listed,
    input logic [RULES-1:0] rs_version,
    input logic [RULES-1:0] rs_placed,
    input logic [RULES-1:0] rs_committed
);

  `include "dnb_cmd_defs.vh"

  wire  posted = rs_hu_cpl_valid && hu_ue_cpl_ready;
  wire  flip_good = rs_re_flip_req && re_hu_flip_done && re_hu_flip_ok;

  // Phase flipped by the command in execution
  logic flipped;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flipped <= 1'b0;
    end else if (posted) begin
      flipped <= 1'b0;
    end else if (flip_good) begin
      flipped <= 1'b1;
    end
  end

  // ===========================================================================
  // Handshakes
  // ===========================================================================
  a_ue_held :
  assert property (@(posedge clk) disable iff (!rst_n) rs_ue_req && !ue_rs_done |=>
      rs_ue_req && $stable(
      {rs_ue_op, rs_ue_first, rs_ue_rule_id, rs_ue_version, rs_ue_phase, rs_ue_src, rs_ue_dst}
  ))
  else $error("engine operation dropped or changed before it was done");

  // The first PLACE of a command, and only that one, is marked as first
  logic placed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      placed <= 1'b0;
    end else if (hu_rs_cmd_valid && rs_hu_cmd_ready) begin
      placed <= 1'b0;
    end else if (rs_ue_req && rs_ue_op == DNB_RS_OP_PLACE && ue_rs_done) begin
      placed <= 1'b1;
    end
  end

  a_ue_first :
  assert property (@(posedge clk) disable iff (!rst_n) rs_ue_first |->
      rs_ue_req && rs_ue_op == DNB_RS_OP_PLACE)
  else $error("first-operation flag without a PLACE request");

  a_ue_first_place :
  assert property (@(posedge clk) disable iff (!rst_n) rs_ue_req && rs_ue_op == DNB_RS_OP_PLACE |->
      rs_ue_first == !placed)
  else $error("PLACE request with the first-operation flag %0d after %0s PLACE",
              $sampled(rs_ue_first), $sampled(placed) ? "an earlier" : "no");

  a_ue_done_requested :
  assert property (@(posedge clk) disable iff (!rst_n) ue_rs_done |-> rs_ue_req)
  else $error("engine operation done without a request");

  a_ue_gap :
  assert property (@(posedge clk) disable iff (!rst_n) ue_rs_done |=> !rs_ue_req)
  else $error("engine operation requested in the cycle after the previous one was done");

  a_rd_held :
  assert property (@(posedge clk) disable iff (!rst_n) rs_hu_rd_req && !hu_rs_rd_done |=>
      rs_hu_rd_req && $stable(
      rs_hu_rd_addr
  ))
  else $error("buffer read dropped or changed before it was done");

  a_rd_gap :
  assert property (@(posedge clk) disable iff (!rst_n) hu_rs_rd_done |=> !rs_hu_rd_req)
  else $error("buffer read requested in the cycle after the previous one was done");

  a_rd_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) rs_hu_rd_req |->
      rs_hu_rd_addr[DNB_RE_BUF_ALIGN-1:0] == '0)
  else $error("buffer read address not aligned to a record");

  a_re_held :
  assert property (@(posedge clk) disable iff (!rst_n) rs_re_req && !re_hu_ack |=>
      rs_re_req && $stable(
      {
        rs_re_we,
        rs_re_copy,
        rs_re_active,
        rs_re_field,
        rs_re_layer,
        rs_re_slot,
        rs_re_lo,
        rs_re_hi,
        rs_re_valid
      }
  ))
  else $error("code table access dropped or changed before its ack");

  a_flip_held :
  assert property (@(posedge clk) disable iff (!rst_n) rs_re_flip_req && !re_hu_flip_done |=>
      rs_re_flip_req)
  else $error("flip request dropped before it was done");

  a_flip_gap :
  assert property (@(posedge clk) disable iff (!rst_n) re_hu_flip_done |=> !rs_re_flip_req)
  else $error("flip requested again in the cycle after it was done");

  a_rt_held :
  assert property (@(posedge clk) disable iff (!rst_n) rs_rt_req && !rt_ue_ack |=>
      rs_rt_req && $stable(
      rs_rt_addr
  ))
  else $error("rule table read dropped or changed before its ack");

  a_cpl_held :
  assert property (@(posedge clk) disable iff (!rst_n) rs_hu_cpl_valid && !hu_ue_cpl_ready |=>
      rs_hu_cpl_valid && $stable(
      {rs_hu_cpl_status, rs_hu_cpl_reason, rs_hu_cpl_entries, rs_hu_cpl_moves}
  ))
  else $error("completion dropped or changed before it was taken");

  a_hard_fault_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) rs_hu_hard_fault |->
      posted && rs_hu_cpl_status == DNB_CS_UNCORRECTABLE)
  else $error("hard fault pulse outside an UNCORRECTABLE completion");

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        rs_hu_cmd_ready,
        rs_hu_cpl_valid,
        rs_hu_idle,
        rs_ue_req,
        rs_hu_rd_req,
        rs_re_req,
        rs_re_flip_req,
        rs_rt_req,
        rs_hu_hard_fault
      }
  ))
  else $error("sequencer request or status unknown");

  // ===========================================================================
  // One operation at a time
  // ===========================================================================
  a_one_request :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {rs_ue_req, rs_hu_rd_req, rs_re_req, rs_re_flip_req, rs_rt_req, rs_hu_cpl_valid}
  ))
  else $error("more than one request of the sequencer at once");

  a_ready_idle :
  assert property (@(posedge clk) disable iff (!rst_n) rs_hu_cmd_ready |-> rs_hu_idle)
  else $error("sequencer ready for a command while one is in execution");

  a_idle_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) rs_hu_idle |->
      !rs_ue_req && !rs_hu_rd_req && !rs_re_req && !rs_re_flip_req && !rs_rt_req && !rs_hu_cpl_valid)
  else $error("idle sequencer requests a unit");

  // ===========================================================================
  // After the flip
  // ===========================================================================
  a_after_flip_ops :
  assert property (@(posedge clk) disable iff (!rst_n) flipped && rs_ue_req |->
      rs_ue_op inside {DNB_RS_OP_RETIRE, DNB_RS_OP_UNPIN, DNB_RS_OP_SETTLE})
  else $error("engine operation %0d after the flip", rs_ue_op);

  a_no_read_after_flip :
  assert property (@(posedge clk) disable iff (!rst_n) flipped |-> !rs_hu_rd_req)
  else $error("buffer read after the flip");

  a_no_table_after_flip :
  assert property (@(posedge clk) disable iff (!rst_n) flipped |-> !rs_re_req && !rs_re_flip_req)
  else $error("code table access or second flip after the flip");

  a_ok_flipped :
  assert property (@(posedge clk) disable iff (!rst_n) rs_hu_cpl_valid &&
      rs_hu_cpl_status == DNB_CS_OK |-> flipped)
  else $error("OK completion without a flip");

  a_refused_unflipped :
  assert property (@(posedge clk) disable iff (!rst_n) rs_hu_cpl_valid && !flipped |->
      rs_hu_cpl_entries == '0)
  else $error("completion of a refused or rolled back command reports entries");

  // ===========================================================================
  // Code table reads of the checks
  // ===========================================================================
  wire table_read_bad = rs_re_req && re_hu_ack && !rs_re_we && !rs_re_copy && re_hu_parity_err;
  wire copy_read_bad = rs_re_req && re_hu_ack && rs_re_copy && re_hu_parity_err;

  // Both copies of an entry found bad in the command in execution
  logic copy_failed;

  // A table read answered with a parity error, and its address, until the
  // next access starts. An access starts where the request rises or follows
  // an ack.
  logic copy_due;
  logic [8:0] copy_address;
  logic req_continues;
  wire [8:0] re_address = {rs_re_active, rs_re_field, rs_re_layer, rs_re_slot};
  wire access_start = rs_re_req && !req_continues;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      copy_failed   <= 1'b0;
      copy_due      <= 1'b0;
      copy_address  <= '0;
      req_continues <= 1'b0;
    end else begin
      if (posted) begin
        copy_failed <= 1'b0;
      end else if (copy_read_bad) begin
        copy_failed <= 1'b1;
      end

      req_continues <= rs_re_req && !re_hu_ack;
      if (table_read_bad) begin
        copy_due     <= 1'b1;
        copy_address <= re_address;
      end else if (access_start) begin
        copy_due <= 1'b0;
      end
    end
  end

  a_copy_is_read :
  assert property (@(posedge clk) disable iff (!rst_n) rs_re_req && rs_re_copy |-> !rs_re_we)
  else $error("backing copy access marked as a write");

  a_bad_entry_copied :
  assert property (@(posedge clk) disable iff (!rst_n) access_start && copy_due |->
      rs_re_copy && re_address == copy_address)
  else $error("entry with a parity error not read again from its backing copy");

  a_copy_after_bad_entry :
  assert property (@(posedge clk) disable iff (!rst_n) access_start && rs_re_copy |-> copy_due)
  else $error("backing copy read without a parity error on the entry");

  a_copy_not_dropped :
  assert property (@(posedge clk) disable iff (!rst_n) copy_due |-> !rs_ue_req && !rs_re_flip_req
      && !rs_hu_rd_req && !rs_rt_req && !rs_hu_cpl_valid)
  else $error("sequencer went on without reading the backing copy of a bad entry");

  a_copy_bad_refused :
  assert property (@(posedge clk) disable iff (!rst_n) rs_hu_cpl_valid && copy_failed |->
      rs_hu_cpl_status == DNB_CS_UNCORRECTABLE && rs_hu_cpl_reason == DNB_CR_NONE)
  else $error("command with both copies of an entry bad not refused as UNCORRECTABLE");

  a_copy_bad_nothing_written :
  assert property (@(posedge clk) disable iff (!rst_n) copy_failed |->
      !rs_ue_req && !rs_re_req && !rs_re_flip_req && !rs_hu_rd_req)
  else $error("sequencer went on after both copies of an entry were bad");

  c_copy_good :
  cover property (@(posedge clk) disable iff (!rst_n)
      rs_re_req && re_hu_ack && rs_re_copy && !re_hu_parity_err);

  c_copy_bad :
  cover property (@(posedge clk) disable iff (!rst_n) copy_read_bad);

  // ===========================================================================
  // Vectors
  // ===========================================================================
  a_vectors_cleared :
  assert property (@(posedge clk) disable iff (!rst_n) rs_hu_cpl_valid || rs_hu_idle |->
      rs_listed == '0 && rs_version == '0 && rs_placed == '0 && rs_committed == '0)
  else $error("rule vectors not cleared at the completion");

  a_committed_placed :
  assert property (@(posedge clk) disable iff (!rst_n) (rs_committed & ~rs_placed) == '0)
  else $error("a rule committed whose PLACE never started");

  a_placed_listed :
  assert property (@(posedge clk) disable iff (!rst_n) (rs_placed & ~rs_listed) == '0)
  else $error("a rule placed that is not listed");

  // ===========================================================================
  // Second read of the list
  // ===========================================================================
  logic ue_req_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ue_req_q <= 1'b0;
    end else begin
      ue_req_q <= rs_ue_req;
    end
  end

  wire place_start = rs_ue_req && !ue_req_q && rs_ue_op == DNB_RS_OP_PLACE;

  a_place_once :
  assert property (@(posedge clk) disable iff (!rst_n) place_start |->
      rs_listed[rs_ue_rule_id] && !rs_placed[rs_ue_rule_id])
  else $error("PLACE of rule %0d, which is not listed or was placed before", rs_ue_rule_id);

  a_list_changed_unflipped :
  assert property (@(posedge clk) disable iff (!rst_n) rs_hu_cpl_valid &&
      rs_hu_cpl_reason == DNB_CR_LIST_CHANGED |->
      !flipped && rs_hu_cpl_status == DNB_CS_MALFORMED)
  else $error("LIST_CHANGED completion after the flip or with status %0d", rs_hu_cpl_status);

  c_list_changed :
  cover property (@(posedge clk) disable iff (!rst_n)
      posted && rs_hu_cpl_reason == DNB_CR_LIST_CHANGED);


  // Drain counter
  a_drain_within_load :
  assert property (@(posedge clk) disable iff (!rst_n) drain <= 5'(DNB_DRAIN_CYCLES));

endmodule

bind dnb_rs_seq dnb_rs_chk u_rs_chk (
    .clk              (clk),
    .drain            (u_finish.drain),
    .rst_n            (rst_n),
    .hu_rs_cmd_valid  (hu_rs_cmd_valid),
    .rs_hu_cmd_ready  (rs_hu_cmd_ready),
    .rs_hu_cpl_valid  (rs_hu_cpl_valid),
    .hu_ue_cpl_ready  (hu_ue_cpl_ready),
    .rs_hu_cpl_status (rs_hu_cpl_status),
    .rs_hu_cpl_reason (rs_hu_cpl_reason),
    .rs_hu_cpl_entries(rs_hu_cpl_entries),
    .rs_hu_cpl_moves  (rs_hu_cpl_moves),
    .rs_hu_hard_fault (rs_hu_hard_fault),
    .rs_hu_idle       (rs_hu_idle),
    .rs_ue_req        (rs_ue_req),
    .rs_ue_op         (rs_ue_op),
    .rs_ue_first      (rs_ue_first),
    .rs_ue_rule_id    (rs_ue_rule_id),
    .rs_ue_version    (rs_ue_version),
    .rs_ue_phase      (rs_ue_phase),
    .rs_ue_src        (rs_ue_src),
    .rs_ue_dst        (rs_ue_dst),
    .ue_rs_done       (ue_rs_done),
    .rs_hu_rd_req     (rs_hu_rd_req),
    .rs_hu_rd_addr    (rs_hu_rd_addr),
    .hu_rs_rd_done    (hu_rs_rd_done),
    .rs_re_req        (rs_re_req),
    .rs_re_we         (rs_re_we),
    .rs_re_copy       (rs_re_copy),
    .rs_re_active     (rs_re_active),
    .rs_re_field      (rs_re_field),
    .rs_re_layer      (rs_re_layer),
    .rs_re_slot       (rs_re_slot),
    .rs_re_lo         (rs_re_lo),
    .rs_re_hi         (rs_re_hi),
    .rs_re_valid      (rs_re_valid),
    .re_hu_ack        (re_hu_ack),
    .re_hu_parity_err (re_hu_parity_err),
    .rs_re_flip_req   (rs_re_flip_req),
    .re_hu_flip_done  (re_hu_flip_done),
    .re_hu_flip_ok    (re_hu_flip_ok),
    .rs_rt_req        (rs_rt_req),
    .rs_rt_addr       (rs_rt_addr),
    .rt_ue_ack        (rt_ue_ack),
    .rs_listed        (u_vec.rs_listed),
    .rs_version       (u_vec.rs_version),
    .rs_placed        (u_vec.rs_placed),
    .rs_committed     (u_vec.rs_committed)
);
