// =============================================================================
// dnb_sram_scrub_chk.sv : SRAM scrub request and write-back checks
// =============================================================================

module dnb_sram_scrub_chk #(
    parameter AW         = 11,
    parameter WAIT_LIMIT = 8,
    parameter SPACING    = 8
) (
    input logic          clk,
    input logic          rst_n,
    input logic          sc_req,
    input logic          sc_first,
    input logic          sc_we,
    input logic [AW-1:0] sc_addr,
    input logic          sc_gnt,
    input logic          sc_rvalid,
    input logic          sc_corrected,
    input logic          sc_uncorrectable,
    input logic          sc_wr_seen,
    input logic [AW-1:0] sc_wr_addr,
    input logic          sc_stale
);

  // Writes of the scrubbed address since its read grant
  logic written_since_read;
  logic repair_due;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written_since_read <= 1'b0;
      repair_due         <= 1'b0;
    end else begin
      if (sc_gnt && !sc_we) begin
        written_since_read <= 1'b0;
        repair_due         <= 1'b0;
      end else if (sc_wr_seen && sc_wr_addr == sc_addr) begin
        written_since_read <= 1'b1;
      end
      if (sc_rvalid) repair_due <= sc_corrected && !sc_uncorrectable;
      if (sc_gnt && sc_we) repair_due <= 1'b0;
    end
  end

  // ===========================================================================
  // Requests
  // ===========================================================================

  a_gnt_needs_req :
  assert property (@(posedge clk) disable iff (!rst_n) sc_gnt |-> sc_req)
  else $error("scrub grant without a request");

  a_req_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      sc_req && !sc_gnt && !(sc_we && sc_wr_seen && sc_wr_addr == sc_addr) |=>
      sc_req && $stable(sc_addr) && $stable(sc_we))
  else $error("scrub request dropped or changed before its grant");

  a_no_grant_on_other_write :
  assert property (@(posedge clk) disable iff (!rst_n) sc_gnt |-> !sc_wr_seen)
  else $error("scrub granted in a cycle that another port wrote");

  // A store grants the scrub in one cycle of every SPACING at most, so a
  // claimed access is granted within SPACING cycles of its claim.
  int refused;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) refused <= 0;
    else if (!sc_req || sc_gnt) refused <= 0;
    else refused <= refused + 1;
  end

  a_share_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) refused < WAIT_LIMIT + SPACING)
  else $error("scrub request refused for %0d cycles", refused);

  a_claim_after_limit :
  assert property (@(posedge clk) disable iff (!rst_n) sc_first |-> refused >= WAIT_LIMIT)
  else $error("scrub claim before its wait limit");

  c_claim_granted : cover property (@(posedge clk) disable iff (!rst_n) sc_first && sc_gnt);

  // ===========================================================================
  // Write-back
  // ===========================================================================

  a_write_back_only_corrected :
  assert property (@(posedge clk) disable iff (!rst_n) sc_gnt && sc_we |-> repair_due)
  else $error("write-back of a word that was not corrected");

  a_write_back_not_stale :
  assert property (@(posedge clk) disable iff (!rst_n) sc_gnt && sc_we |-> !written_since_read)
  else $error("write-back over a word written after the scrub read");

  // ===========================================================================
  // Races
  // ===========================================================================
  // A write by another port to a word whose scrub read found a single-bit
  // error, after the read grant and before the write-back. The read result
  // may come after the write.
  logic race_open;
  logic [AW-1:0] race_word;
  logic race_corrected;
  logic race_written;
  logic race_counted;
  int unsigned races;
  int race_addr;

  wire race_write = race_open && sc_wr_seen && sc_wr_addr == race_word;
  wire race_flag = sc_rvalid && sc_corrected && !sc_uncorrectable;
  wire race = race_open && !race_counted && (race_written || race_write) && (race_corrected || race_flag);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      race_open      <= 1'b0;
      race_word      <= '0;
      race_corrected <= 1'b0;
      race_written   <= 1'b0;
      race_counted   <= 1'b0;
      races          <= 0;
      race_addr      <= -1;
    end else begin
      if (sc_gnt && !sc_we) begin
        race_open      <= 1'b1;
        race_word      <= sc_addr;
        race_corrected <= 1'b0;
        race_written   <= 1'b0;
        race_counted   <= 1'b0;
      end else begin
        if (sc_gnt && sc_we) race_open <= 1'b0;
        if (sc_rvalid) race_corrected <= race_flag;
        if (race_write) race_written <= 1'b1;
        if (race) race_counted <= 1'b1;
      end
      if (race) begin
        races     <= races + 1;
        race_addr <= int'(race_word);
      end
    end
  end

  a_no_write_back_after_race :
  assert property (@(posedge clk) disable iff (!rst_n) race_counted && sc_gnt |-> !sc_we)
  else $error("scrub wrote word %0d back after another port wrote it", race_word);

  // ===========================================================================
  // Coverage
  // ===========================================================================

  c_write_back : cover property (@(posedge clk) disable iff (!rst_n) sc_gnt && sc_we);
  c_dropped : cover property (@(posedge clk) disable iff (!rst_n) sc_we && sc_stale);
  c_uncorrectable : cover property (@(posedge clk) disable iff (!rst_n) sc_rvalid && sc_uncorrectable);
  c_write_before_write_back : cover property (@(posedge clk) disable iff (!rst_n) race);
  c_write_in_wait : cover property (@(posedge clk) disable iff (!rst_n)
      !sc_req && sc_wr_seen && sc_wr_addr == sc_addr);

endmodule

bind dnb_sc_sram_scrub dnb_sram_scrub_chk #(
    .AW        (AW),
    .WAIT_LIMIT(WAIT_LIMIT),
    .SPACING   (8)
) u_sram_scrub_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .sc_req          (sc_req),
    .sc_first        (sc_first),
    .sc_we           (sc_we),
    .sc_addr         (sc_addr),
    .sc_gnt          (sc_gnt),
    .sc_rvalid       (sc_rvalid),
    .sc_corrected    (sc_corrected),
    .sc_uncorrectable(sc_uncorrectable),
    .sc_wr_seen      (sc_wr_seen),
    .sc_wr_addr      (sc_wr_addr),
    .sc_stale        (sc_stale)
);
