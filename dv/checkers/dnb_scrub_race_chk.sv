// =============================================================================
// dnb_scrub_race_chk.sv : scrubber races and broadcasts at the scheduler
// =============================================================================

module dnb_scrub_race_chk #(
    parameter int BANKS = 8,
    parameter int ROWS  = 128
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic                          ue_ms_req,
    input logic [                   3:0] ue_ms_op,
    input logic [                   9:0] ue_ms_rule_id,
    input logic                          ms_ue_gnt,
    input logic                          sc_ms_req,
    input logic [                   3:0] sc_ms_op,
    input logic [$clog2(BANKS*ROWS)-1:0] sc_ms_row,
    input logic                          ms_sc_gnt,
    input logic                          ms_sc_rsp_valid,
    input logic                          ms_hu_gnt,
    input logic [                   3:0] ms_ta_op,
    input logic [$clog2(BANKS*ROWS)-1:0] ms_ta_row,
    input logic [                   9:0] ms_ta_rule_id,
    input logic                          ta_err_any,
    input logic [                   9:0] ta_rd_rule_id,
    input logic                          sc_ss_req,
    input logic                          sc_ss_we,
    input logic [$clog2(BANKS*ROWS)-1:0] sc_ss_addr,
    input logic                          ss_sc_ack,
    input logic                          ss_sc_rvalid,
    input logic                          ss_sc_corrected,
    input logic                          ss_sc_uncorrectable,
    input logic                          ss_ue_ack,
    input logic                          ue_ss_we,
    input logic [$clog2(BANKS*ROWS)-1:0] ue_ss_addr,
    input logic                          ss_hu_ack,
    input logic                          hu_ss_we,
    input logic [$clog2(BANKS*ROWS)-1:0] hu_ss_addr,
    input logic                          hc_valid_p2,
    input logic [                   1:0] hc_op_p2,
    input logic [                   2:0] hc_match_p2,
    input logic [                   9:0] hc_addr_p2,
    input logic                          hc_clear_p2
);

  localparam int AW = $clog2(BANKS * ROWS);
  localparam logic [3:0] OP_NOP = 4'd0;
  localparam logic [3:0] OP_WRITE = 4'd1;
  localparam logic [3:0] OP_READ = 4'd2;
  localparam logic [3:0] OP_COMMIT = 4'd4;
  localparam logic [3:0] OP_RETIRE = 4'd5;
  localparam logic [3:0] OP_SWAP = 4'd6;
  localparam logic [3:0] OP_STATE = 4'd8;
  localparam logic [1:0] HC_OP_COUNT = 2'd0;
  localparam logic [1:0] HC_OP_HOST = 2'd2;

  // Slot owners, as the test reads them
  localparam int OWNER_NONE = 0;
  localparam int OWNER_ENGINE = 1;
  localparam int OWNER_SCRUBBER = 2;
  localparam int OWNER_HOST = 3;

  function automatic logic broadcast(logic [3:0] op);
    return op == OP_COMMIT || op == OP_RETIRE || op == OP_SWAP;
  endfunction

  // ===========================================================================
  // Slot owner and scrubber item
  // ===========================================================================
  // The grant is registered with the bundle, so the owner of the operation
  // on ms_ta_* is the requester granted one cycle earlier.
  int slot_owner;
  logic [3:0] sc_granted_op;
  logic [AW-1:0] sc_granted_row;
  logic item_armed;
  logic [AW-1:0] item_row;
  logic [9:0] item_rule_id;
  logic item_write_seen;

  wire read_done = ms_sc_rsp_valid && sc_granted_op == OP_READ;
  wire [AW-1:0] read_row = sc_granted_row;
  wire write_waiting = sc_ms_req && (sc_ms_op == OP_WRITE || sc_ms_op == OP_STATE);
  wire other_broadcast = slot_owner != OWNER_SCRUBBER && broadcast(ms_ta_op);
  wire race_now = other_broadcast && item_armed && item_write_seen && ms_ta_rule_id == item_rule_id;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_owner      <= OWNER_NONE;
      sc_granted_op   <= OP_NOP;
      sc_granted_row  <= '0;
      item_armed      <= 1'b0;
      item_row        <= '0;
      item_rule_id    <= '0;
      item_write_seen <= 1'b0;
    end else begin
      slot_owner <= ms_ue_gnt ? OWNER_ENGINE : ms_sc_gnt ? OWNER_SCRUBBER :
                    ms_hu_gnt ? OWNER_HOST : OWNER_NONE;
      if (ms_sc_gnt) begin
        sc_granted_op  <= sc_ms_op;
        sc_granted_row <= sc_ms_row;
      end
      if (read_done) begin
        item_armed      <= 1'b1;
        item_row        <= sc_granted_row;
        item_rule_id    <= ta_rd_rule_id;
        item_write_seen <= 1'b0;
      end else if (ms_sc_gnt) begin
        item_armed <= 1'b0;
      end else if (write_waiting && sc_ms_row == item_row) begin
        item_write_seen <= 1'b1;
      end
    end
  end

  // ===========================================================================
  // Broadcasts
  // ===========================================================================
  a_no_broadcast_on_error :
  assert property (@(posedge clk) disable iff (!rst_n) ms_ue_gnt && broadcast(
      ue_ms_op
  ) |-> !ta_err_any)
  else
    $error("broadcast %0d of rule %0d granted while ta_err_any is high", ue_ms_op, ue_ms_rule_id);

  // ===========================================================================
  // Shadow write-back against an engine write
  // ===========================================================================
  logic shadow_armed;
  logic [AW-1:0] shadow_addr;
  logic shadow_stale;

  wire shadow_read = ss_sc_ack && !sc_ss_we;
  wire engine_write_hit = ss_ue_ack && ue_ss_we && shadow_armed && ue_ss_addr == shadow_addr;
  wire host_write_hit = ss_hu_ack && hu_ss_we && shadow_armed && hu_ss_addr == shadow_addr;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_armed <= 1'b0;
      shadow_addr  <= '0;
      shadow_stale <= 1'b0;
    end else if (shadow_read) begin
      shadow_armed <= 1'b1;
      shadow_addr  <= sc_ss_addr;
      shadow_stale <= 1'b0;
    end else if (engine_write_hit || host_write_hit) begin
      shadow_stale <= 1'b1;
    end
  end

  a_no_stale_write_back :
  assert property (@(posedge clk) disable iff (!rst_n)
      ss_sc_ack && sc_ss_we && shadow_armed && shadow_stale |-> sc_ss_addr != shadow_addr)
  else $error("scrubber wrote shadow word %0d back after another port had written it", sc_ss_addr);

  // Engine write of a word whose read found a single-bit error, after that
  // read and before the scrubber's write-back of the word. The read result
  // comes two cycles after the ack, so the write may come first.
  logic due_open;
  logic due_corrected;
  logic due_written;
  logic due_counted;
  logic due_host_written;
  logic due_host_counted;

  wire due_write = due_open && ss_ue_ack && ue_ss_we && ue_ss_addr == shadow_addr;
  wire due_host_write = due_open && ss_hu_ack && hu_ss_we && hu_ss_addr == shadow_addr;
  wire due_flag = ss_sc_rvalid && ss_sc_corrected && !ss_sc_uncorrectable;
  wire due_race = due_open && !due_counted && (due_written || due_write) && (due_corrected || due_flag);
  wire due_host_race = due_open && !due_host_counted && (due_host_written || due_host_write) &&
                       (due_corrected || due_flag);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      due_open         <= 1'b0;
      due_corrected    <= 1'b0;
      due_written      <= 1'b0;
      due_counted      <= 1'b0;
      due_host_written <= 1'b0;
      due_host_counted <= 1'b0;
    end else if (shadow_read) begin
      due_open         <= 1'b1;
      due_corrected    <= 1'b0;
      due_written      <= 1'b0;
      due_counted      <= 1'b0;
      due_host_written <= 1'b0;
      due_host_counted <= 1'b0;
    end else begin
      if (ss_sc_ack && sc_ss_we && sc_ss_addr == shadow_addr) due_open <= 1'b0;
      if (ss_sc_rvalid) due_corrected <= due_flag;
      if (due_write) due_written <= 1'b1;
      if (due_race) due_counted <= 1'b1;
      if (due_host_write) due_host_written <= 1'b1;
      if (due_host_race) due_host_counted <= 1'b1;
    end
  end

  a_no_write_back_after_due_race :
  assert property (@(posedge clk) disable iff (!rst_n)
      due_counted && ss_sc_ack && sc_ss_we |-> sc_ss_addr != shadow_addr)
  else $error("scrubber wrote corrected shadow word %0d back over the engine's write", sc_ss_addr);

  a_no_write_back_after_host_race :
  assert property (@(posedge clk) disable iff (!rst_n)
      due_host_counted && ss_sc_ack && sc_ss_we |-> sc_ss_addr != shadow_addr)
  else $error("scrubber wrote corrected shadow word %0d back over a direct write", sc_ss_addr);

  // ===========================================================================
  // Counts for the tests
  // ===========================================================================
  // The scrub is the one pipeline access that is neither a count, a host
  // read nor a clear.
  int unsigned races_commit;
  int unsigned races_retire;
  int unsigned races_swap;
  int unsigned races_shadow;
  int unsigned races_shadow_corrected;
  int race_shadow_addr;
  int unsigned races_shadow_host;
  int race_shadow_host_addr;
  int unsigned counter_meets;
  int counter_scrub_addr;
  int unsigned broadcasts;
  int unsigned broadcasts_hit_by_error;
  int unsigned slots_engine;
  int unsigned slots_scrubber;
  int unsigned slots_host;
  logic after_broadcast;

  wire counter_scrub = hc_valid_p2 && hc_op_p2 != HC_OP_COUNT && hc_op_p2 != HC_OP_HOST && !hc_clear_p2;
  wire counter_scrub_meets = counter_scrub && hc_match_p2 != 3'b000;
  wire shadow_race = engine_write_hit && sc_ss_req && sc_ss_we && sc_ss_addr == shadow_addr;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      races_commit            <= 0;
      races_retire            <= 0;
      races_swap              <= 0;
      races_shadow            <= 0;
      races_shadow_corrected  <= 0;
      race_shadow_addr        <= -1;
      races_shadow_host       <= 0;
      race_shadow_host_addr   <= -1;
      counter_meets           <= 0;
      counter_scrub_addr      <= -1;
      broadcasts              <= 0;
      broadcasts_hit_by_error <= 0;
      slots_engine            <= 0;
      slots_scrubber          <= 0;
      slots_host              <= 0;
      after_broadcast         <= 1'b0;
    end else begin
      if (race_now && ms_ta_op == OP_COMMIT) races_commit <= races_commit + 1;
      if (race_now && ms_ta_op == OP_RETIRE) races_retire <= races_retire + 1;
      if (race_now && ms_ta_op == OP_SWAP) races_swap <= races_swap + 1;
      if (shadow_race) races_shadow <= races_shadow + 1;
      if (due_race) begin
        races_shadow_corrected <= races_shadow_corrected + 1;
        race_shadow_addr       <= int'(shadow_addr);
      end
      if (due_host_race) begin
        races_shadow_host     <= races_shadow_host + 1;
        race_shadow_host_addr <= int'(shadow_addr);
      end
      if (counter_scrub_meets) counter_meets <= counter_meets + 1;
      if (counter_scrub) counter_scrub_addr <= int'(hc_addr_p2);
      if (other_broadcast) broadcasts <= broadcasts + 1;
      after_broadcast <= other_broadcast;
      if (after_broadcast && ta_err_any) broadcasts_hit_by_error <= broadcasts_hit_by_error + 1;
      if (ms_ue_gnt) slots_engine <= slots_engine + 1;
      else if (ms_sc_gnt) slots_scrubber <= slots_scrubber + 1;
      else if (ms_hu_gnt) slots_host <= slots_host + 1;
    end
  end

  // Coverage
  c_commit_under_correction :
  cover property (@(posedge clk) disable iff (!rst_n) race_now && ms_ta_op == OP_COMMIT);
  c_retire_under_correction :
  cover property (@(posedge clk) disable iff (!rst_n) race_now && ms_ta_op == OP_RETIRE);
  c_swap_under_correction :
  cover property (@(posedge clk) disable iff (!rst_n) race_now && ms_ta_op == OP_SWAP);
  c_engine_write_under_write_back :
  cover property (@(posedge clk) disable iff (!rst_n) shadow_race);
  c_engine_write_before_write_back :
  cover property (@(posedge clk) disable iff (!rst_n) due_race);
  c_host_write_before_write_back :
  cover property (@(posedge clk) disable iff (!rst_n) due_host_race);
  c_counter_scrub_meets_count :
  cover property (@(posedge clk) disable iff (!rst_n) counter_scrub_meets);
  c_error_in_broadcast_slot :
  cover property (@(posedge clk) disable iff (!rst_n) after_broadcast && ta_err_any);

endmodule

bind dnb_acl_top dnb_scrub_race_chk #(
    .BANKS(DNB_BANKS),
    .ROWS (DNB_ROWS)
) u_scrub_race_chk (
    .clk                (clk),
    .rst_n              (rst_sync_n),
    .ue_ms_req          (ue_ms_req),
    .ue_ms_op           (ue_ms_op),
    .ue_ms_rule_id      (ue_ms_rule_id),
    .ms_ue_gnt          (ms_ue_gnt),
    .sc_ms_req          (sc_ms_req),
    .sc_ms_op           (sc_ms_op),
    .sc_ms_row          (sc_ms_row),
    .ms_sc_gnt          (ms_sc_gnt),
    .ms_sc_rsp_valid    (ms_sc_rsp_valid),
    .ms_hu_gnt          (ms_hu_gnt),
    .ms_ta_op           (ms_ta_op),
    .ms_ta_row          (ms_ta_row),
    .ms_ta_rule_id      (ms_ta_rule_id),
    .ta_err_any         (ta_err_any),
    .ta_rd_rule_id      (ta_rd_rule_id),
    .sc_ss_req          (sc_ss_req),
    .sc_ss_we           (sc_ss_we),
    .sc_ss_addr         (sc_ss_addr),
    .ss_sc_ack          (ss_sc_ack),
    .ss_sc_rvalid       (ss_sc_rvalid),
    .ss_sc_corrected    (ss_sc_corrected),
    .ss_sc_uncorrectable(ss_sc_uncorrectable),
    .ss_ue_ack          (ss_ue_ack),
    .ue_ss_we           (ue_ss_we),
    .ue_ss_addr         (ue_ss_addr),
    .ss_hu_ack          (ss_hu_ack),
    .hu_ss_we           (hu_ss_we),
    .hu_ss_addr         (hu_ss_addr),
    .hc_valid_p2        (u_hc.valid_p2),
    .hc_op_p2           (u_hc.op_p2),
    .hc_match_p2        (u_hc.match_p2),
    .hc_addr_p2         (u_hc.addr_p2),
    .hc_clear_p2        (u_hc.clear_p2)
);
