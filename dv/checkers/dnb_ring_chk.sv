// =============================================================================
// dnb_ring_chk.sv : AXI manager, ring index and completion slot checks
// =============================================================================

module dnb_ring_chk (
    input logic        clk,
    input logic        rst_n,
    input logic [ 3:0] axi_awid,
    input logic [39:0] axi_awaddr,
    input logic [ 7:0] axi_awlen,
    input logic [ 2:0] axi_awsize,
    input logic [ 1:0] axi_awburst,
    input logic        axi_awvalid,
    input logic        axi_awready,
    input logic [63:0] axi_wdata,
    input logic [ 7:0] axi_wstrb,
    input logic        axi_wlast,
    input logic        axi_wvalid,
    input logic        axi_wready,
    input logic        axi_bvalid,
    input logic        axi_bready,
    input logic [ 3:0] axi_arid,
    input logic [39:0] axi_araddr,
    input logic [ 7:0] axi_arlen,
    input logic [ 2:0] axi_arsize,
    input logic [ 1:0] axi_arburst,
    input logic        axi_arvalid,
    input logic        axi_arready,
    input logic        axi_rvalid,
    input logic        axi_rready,
    input logic        ms_init_done,
    input logic        hu_pause,
    input logic        ring_hu_idle,
    input logic        hu_ue_cmd_valid,
    input logic        ue_hu_cmd_ready,
    input logic        ue_hu_cpl_valid,
    input logic        hu_ue_cpl_ready,
    input logic [10:0] cmd_size,
    input logic [ 9:0] cmd_prod,
    input logic [ 9:0] cmd_cons,
    input logic [32:0] cmd_base,
    input logic [10:0] cpl_size,
    input logic [ 9:0] cpl_prod,
    input logic [ 9:0] cpl_cons,
    input logic [35:0] cpl_base,
    input logic        cpl_phase,
    input logic        halted,
    input logic        exec_busy,
    input logic        cpl_pending,
    input logic        cpl_behind,
    input logic        cpl_wait,
    input logic        cmd_ring_reset,
    input logic        cpl_ring_reset,
    input logic        rs_hu_rd_req,
    input logic [39:0] rs_hu_rd_addr,
    input logic        hu_rs_rd_done,
    input logic        hu_rs_rd_err
);

  // ===========================================================================
  // Helpers
  // ===========================================================================

  function automatic logic [9:0] step(logic [9:0] index, logic [10:0] size);
    return (11'(index) + 11'd1 == size) ? 10'd0 : index + 10'd1;
  endfunction

  // Slots that may be written now, the one before CPL_CONS excluded
  function automatic int free_slots(logic [9:0] prod, logic [9:0] cons, logic [10:0] size);
    if (size == 0) return 0;
    return (int'(cons) - int'(prod) - 1 + int'(size)) % int'(size);
  endfunction

  logic clocked = 1'b0;
  always @(posedge clk) clocked <= 1'b1;

  // ===========================================================================
  // Outstanding bursts
  // ===========================================================================

  logic ar_taken;
  logic r_taken;
  logic aw_taken;
  logic w_taken;
  logic b_taken;
  int   read_open;
  int   read_beats;
  int   write_open;
  int   write_beats;

  assign ar_taken = axi_arvalid && axi_arready;
  assign r_taken  = axi_rvalid && axi_rready;
  assign aw_taken = axi_awvalid && axi_awready;
  assign w_taken  = axi_wvalid && axi_wready;
  assign b_taken  = axi_bvalid && axi_bready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_open   <= 0;
      read_beats  <= 0;
      write_open  <= 0;
      write_beats <= 0;
    end else begin
      if (ar_taken) begin
        read_open  <= read_open + 1;
        read_beats <= 0;
      end
      if (r_taken) begin
        if (read_beats == 15) begin
          read_open  <= read_open - (ar_taken ? 0 : 1);
          read_beats <= 0;
        end else begin
          read_beats <= read_beats + 1;
        end
      end
      if (aw_taken && !b_taken) write_open <= write_open + 1;
      if (b_taken && !aw_taken) write_open <= write_open - 1;
      if (w_taken) write_beats <= axi_wlast ? 0 : write_beats + 1;
    end
  end

  // ===========================================================================
  // Buffer reads
  // ===========================================================================

  // A buffer read is waiting from its request until its burst starts or it
  // ends. A burst that starts after one waited is that buffer read's.
  logic arvalid_q;
  logic buffer_issued;
  logic buffer_waited;
  logic [39:0] buffer_addr_q;
  logic buffer_burst_q;
  logic buffer_waiting;
  logic ar_rise;
  logic ar_buffer;
  logic read_last;

  assign ar_rise = axi_arvalid && !arvalid_q;
  assign ar_buffer = ar_rise ? buffer_waited : buffer_burst_q;
  assign buffer_waiting = rs_hu_rd_req && !buffer_issued && !hu_rs_rd_done
                        && !(ar_buffer && axi_rready);
  assign read_last = r_taken && read_beats == 15;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arvalid_q      <= 1'b0;
      buffer_issued  <= 1'b0;
      buffer_waited  <= 1'b0;
      buffer_addr_q  <= '0;
      buffer_burst_q <= 1'b0;
    end else begin
      arvalid_q     <= axi_arvalid;
      buffer_waited <= buffer_waiting && !halted;
      buffer_addr_q <= rs_hu_rd_addr;
      if (ar_rise) buffer_burst_q <= buffer_waited;
      if (ar_rise && buffer_waited) buffer_issued <= 1'b1;
      if (hu_rs_rd_done) buffer_issued <= 1'b0;
    end
  end

  a_buffer_req_hold :
  assert property (@(posedge clk) disable iff (!rst_n) rs_hu_rd_req && !hu_rs_rd_done |=>
      rs_hu_rd_req && $stable(
      rs_hu_rd_addr
  ))
  else $error("buffer read request dropped or moved before its done pulse");

  a_buffer_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) rs_hu_rd_req |-> rs_hu_rd_addr[6:0] == 7'd0)
  else $error("buffer read address not aligned to 128 bytes");

  a_buffer_first :
  assert property (@(posedge clk) disable iff (!rst_n) ar_rise && buffer_waited |->
      axi_araddr == buffer_addr_q)
  else $error("a command fetch went ahead of a waiting buffer read");

  a_buffer_halted :
  assert property (@(posedge clk) disable iff (!rst_n) buffer_waiting && halted |=>
      hu_rs_rd_done && hu_rs_rd_err && !$rose(
      axi_arvalid
  ))
  else $error("buffer read while halted did not end at once with the error flag");

  a_buffer_done :
  assert property (@(posedge clk) disable iff (!rst_n) hu_rs_rd_done |->
      rs_hu_rd_req && (buffer_issued ? $past(read_last && buffer_burst_q) : hu_rs_rd_err))
  else $error("buffer read done without a request, before its last beat or without its error");

  a_buffer_done_after_last :
  assert property (@(posedge clk) disable iff (!rst_n) read_last && buffer_burst_q |=>
      hu_rs_rd_done)
  else $error("no done pulse after the last beat of a buffer read");

  a_buffer_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) hu_rs_rd_done |=> !hu_rs_rd_done)
  else $error("buffer read done longer than one cycle");

  // ===========================================================================
  // AXI handshake rules
  // ===========================================================================

  a_reset_quiet :
  assert property (@(posedge clk) (clocked && !rst_n) |->
      !axi_arvalid && !axi_awvalid && !axi_wvalid && !axi_rready && !axi_bready)
  else $error("AXI valid or ready high in reset");

  a_ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n) axi_arvalid && !axi_arready |=>
      axi_arvalid && $stable(
      axi_araddr
  ) && $stable(
      axi_arlen
  ) && $stable(
      axi_arsize
  ) && $stable(
      axi_arburst
  ) && $stable(
      axi_arid
  ))
  else $error("AR dropped or changed before its handshake");

  a_aw_hold :
  assert property (@(posedge clk) disable iff (!rst_n) axi_awvalid && !axi_awready |=>
      axi_awvalid && $stable(
      axi_awaddr
  ) && $stable(
      axi_awlen
  ) && $stable(
      axi_awsize
  ) && $stable(
      axi_awburst
  ) && $stable(
      axi_awid
  ))
  else $error("AW dropped or changed before its handshake");

  a_w_hold :
  assert property (@(posedge clk) disable iff (!rst_n) axi_wvalid && !axi_wready |=>
      axi_wvalid && $stable(
      axi_wdata
  ) && $stable(
      axi_wstrb
  ) && $stable(
      axi_wlast
  ))
  else $error("W dropped or changed before its handshake");

  a_ar_shape :
  assert property (@(posedge clk) disable iff (!rst_n) axi_arvalid |->
      axi_arlen == 8'd15 && axi_arsize == 3'd3 && axi_arburst == 2'b01 && axi_arid == 4'd0
      && axi_araddr[6:0] == 7'd0)
  else $error("read burst not 16 aligned beats of 8 bytes with ID 0");

  a_aw_shape :
  assert property (@(posedge clk) disable iff (!rst_n) axi_awvalid |->
      axi_awlen == 8'd1 && axi_awsize == 3'd3 && axi_awburst == 2'b01 && axi_awid == 4'd0
      && axi_awaddr[3:0] == 4'd0)
  else $error("completion burst not 2 aligned beats of 8 bytes with ID 0");

  a_w_strobe :
  assert property (@(posedge clk) disable iff (!rst_n) axi_wvalid |-> axi_wstrb == 8'hFF)
  else $error("completion beat without all byte strobes");

  a_w_last :
  assert property (@(posedge clk) disable iff (!rst_n) w_taken |-> axi_wlast == (write_beats == 1))
  else $error("WLAST not on the second beat");

  // ===========================================================================
  // One burst each way
  // ===========================================================================

  a_one_read :
  assert property (@(posedge clk) disable iff (!rst_n) axi_arvalid |-> read_open == 0)
  else $error("second read burst while one is outstanding");

  a_one_write :
  assert property (@(posedge clk) disable iff (!rst_n) axi_awvalid |-> write_open == 0)
  else $error("second write burst while one is outstanding");

  a_read_count :
  assert property (@(posedge clk) disable iff (!rst_n) read_open <= 1 && write_open <= 1)
  else $error("more than one burst outstanding on a channel");

  a_rready_open :
  assert property (@(posedge clk) disable iff (!rst_n) axi_rready |-> axi_arvalid || read_open == 1)
  else $error("RREADY with no read burst");

  a_idle :
  assert property (@(posedge clk) disable iff (!rst_n) ring_hu_idle |->
      !axi_arvalid && !axi_rready && !axi_awvalid && !axi_wvalid && !axi_bready
      && (!cpl_pending || halted))
  else $error("ring reported idle with a burst or a completion open");

  // ===========================================================================
  // Ring indices
  // ===========================================================================

  a_index_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      (cmd_size == 0 ? cmd_prod == 0 && cmd_cons == 0 : cmd_prod < cmd_size && cmd_cons < cmd_size)
      && (cpl_size == 0 ? cpl_prod == 0 && cpl_cons == 0
                        : cpl_prod < cpl_size && cpl_cons < cpl_size))
  else $error("ring index outside its ring");

  a_fetch_when :
  assert property (@(posedge clk) disable iff (!rst_n) ar_rise && !ar_buffer |-> $past(
      cmd_cons != cmd_prod && !hu_pause && ms_init_done && !halted && cmd_size != 0
  ))
  else $error("fetch started with an empty ring, paused, halted or before the sweep");

  a_read_halted :
  assert property (@(posedge clk) disable iff (!rst_n) ar_rise |-> !$past(halted))
  else $error("read burst started while halted");

  a_fetch_address :
  assert property (@(posedge clk) disable iff (!rst_n) axi_arvalid && !ar_buffer |->
      axi_araddr == {cmd_base + 33'(cmd_cons), 7'd0})
  else $error("fetch address is not CMD_BASE + 128 x CMD_CONS");

  // CMD_CONS moves one step at a time and never past CMD_PROD
  a_cons_step :
  assert property (@(posedge clk) disable iff (!rst_n) $changed(
      cmd_cons
  ) |-> ($past(
      cmd_ring_reset
  ) && cmd_cons == 0) || ($past(
      cmd_cons != cmd_prod
  ) && cmd_cons == step(
      $past(cmd_cons), cmd_size
  )))
  else $error("CMD_CONS jumped or passed CMD_PROD");

  a_cpl_prod_step :
  assert property (@(posedge clk) disable iff (!rst_n) $changed(
      cpl_prod
  ) |-> ($past(
      cpl_ring_reset
  ) && cpl_prod == 0) || cpl_prod == step(
      $past(cpl_prod), cpl_size
  ))
  else $error("CPL_PROD jumped");

  a_ring_reset_phase :
  assert property (@(posedge clk) disable iff (!rst_n) cpl_ring_reset |=> cpl_phase && cpl_prod == 0)
  else $error("completion ring reset left the phase tag or CPL_PROD");

  a_phase_wrap :
  assert property (@(posedge clk) disable iff (!rst_n) $changed(
      cpl_prod
  ) && cpl_prod == 0 && !$past(
      cpl_ring_reset
  ) |-> cpl_phase != $past(
      cpl_phase
  ))
  else $error("phase tag did not toggle on the wrap");

  // ===========================================================================
  // Completion slots
  // ===========================================================================

  // Never the slot before CPL_CONS
  a_slot_free :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      axi_awvalid
  ) |-> $past(
      free_slots(cpl_prod, cpl_cons, cpl_size)
  ) >= 1)
  else $error("completion written into the slot before CPL_CONS");

  a_cpl_address :
  assert property (@(posedge clk) disable iff (!rst_n) axi_awvalid |->
      axi_awaddr == {cpl_base + 36'(cpl_prod), 4'd0})
  else $error("completion address is not CPL_BASE + 16 x CPL_PROD");

  // A command starts only with a slot for it and for a completion still held
  a_slot_guaranteed :
  assert property (@(posedge clk) disable iff (!rst_n) hu_ue_cmd_valid |-> free_slots(
      cpl_prod, cpl_cons, cpl_size
  ) >= 1 + int'(cpl_pending) + int'(cpl_behind) && !exec_busy && !hu_pause && !halted)
  else $error("command offered without a guaranteed completion slot");

  a_engine_one :
  assert property (@(posedge clk) disable iff (!rst_n) ue_hu_cpl_valid |-> exec_busy)
  else $error("completion posted with no command in execution");

  // ===========================================================================
  // Held completions
  // ===========================================================================

  // Cycles that a posted completion may wait for ready while fewer than two
  // are held
  localparam int CPL_READY_WAIT = 0;

  a_behind_needs_head :
  assert property (@(posedge clk) disable iff (!rst_n) cpl_behind |-> cpl_pending)
  else $error("second held completion without the first");

  a_held_at_most_two :
  assert property (@(posedge clk) disable iff (!rst_n) cpl_behind |-> !hu_ue_cpl_ready)
  else $error("completion port ready with two completions held");

  a_no_offer_two_held :
  assert property (@(posedge clk) disable iff (!rst_n) cpl_behind |-> !hu_ue_cmd_valid)
  else $error("command offered with two completions held");

  a_cpl_ready_bound :
  assert property (@(posedge clk) disable iff (!rst_n) ue_hu_cpl_valid && !cpl_behind |->
      ##[0:CPL_READY_WAIT] hu_ue_cpl_ready)
  else $error("posted completion not taken with fewer than two held");

  a_ring_reset_drops :
  assert property (@(posedge clk) disable iff (!rst_n) cpl_ring_reset |=>
      !cpl_pending && !cpl_behind)
  else $error("completion still held after a completion ring register write");

  a_no_write_halted :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(axi_awvalid) |-> !$past(halted))
  else $error("completion write started while halted");

  // ===========================================================================
  // Coverage
  // ===========================================================================

  c_prefetch :
  cover property (@(posedge clk) disable iff (!rst_n) exec_busy && r_taken);
  c_cpl_wait :
  cover property (@(posedge clk) disable iff (!rst_n) cpl_wait);
  c_cmd_wrap :
  cover property (@(posedge clk) disable iff (!rst_n) $changed(cmd_cons) && cmd_cons == 0);
  c_cpl_wrap :
  cover property (@(posedge clk) disable iff (!rst_n) $changed(cpl_prod) && cpl_prod == 0);
  c_halt :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(halted));
  c_restart :
  cover property (@(posedge clk) disable iff (!rst_n) $fell(halted));
  c_w_before_aw :
  cover property (@(posedge clk) disable iff (!rst_n) w_taken && axi_awvalid && !axi_awready);
  c_handoff :
  cover property (@(posedge clk) disable iff (!rst_n) hu_ue_cmd_valid && ue_hu_cmd_ready);
  c_cpl_taken :
  cover property (@(posedge clk) disable iff (!rst_n) ue_hu_cpl_valid && hu_ue_cpl_ready);
  c_buffer_read :
  cover property (@(posedge clk) disable iff (!rst_n) hu_rs_rd_done && !hu_rs_rd_err);
  c_buffer_error :
  cover property (@(posedge clk) disable iff (!rst_n) hu_rs_rd_done && hu_rs_rd_err && buffer_issued);
  c_buffer_refused :
  cover property (@(posedge clk) disable iff (!rst_n) hu_rs_rd_done && !buffer_issued);
  c_two_held_halted :
  cover property (@(posedge clk) disable iff (!rst_n) cpl_behind && halted);
  c_two_held_running :
  cover property (@(posedge clk) disable iff (!rst_n) cpl_behind && !halted && axi_bready);
  c_two_dropped :
  cover property (@(posedge clk) disable iff (!rst_n) cpl_ring_reset && cpl_behind);
  c_restart_two :
  cover property (@(posedge clk) disable iff (!rst_n) $fell(halted) && cpl_behind);
  c_buffer_behind_fetch :
  cover property (@(posedge clk) disable iff (!rst_n) buffer_waiting && axi_rready && !buffer_burst_q);

endmodule

bind dnb_hu_ring dnb_ring_chk u_ring_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .axi_awid       (axi_awid),
    .axi_awaddr     (axi_awaddr),
    .axi_awlen      (axi_awlen),
    .axi_awsize     (axi_awsize),
    .axi_awburst    (axi_awburst),
    .axi_awvalid    (axi_awvalid),
    .axi_awready    (axi_awready),
    .axi_wdata      (axi_wdata),
    .axi_wstrb      (axi_wstrb),
    .axi_wlast      (axi_wlast),
    .axi_wvalid     (axi_wvalid),
    .axi_wready     (axi_wready),
    .axi_bvalid     (axi_bvalid),
    .axi_bready     (axi_bready),
    .axi_arid       (axi_arid),
    .axi_araddr     (axi_araddr),
    .axi_arlen      (axi_arlen),
    .axi_arsize     (axi_arsize),
    .axi_arburst    (axi_arburst),
    .axi_arvalid    (axi_arvalid),
    .axi_arready    (axi_arready),
    .axi_rvalid     (axi_rvalid),
    .axi_rready     (axi_rready),
    .ms_init_done   (ms_init_done),
    .hu_pause       (hu_pause),
    .ring_hu_idle   (ring_hu_idle),
    .hu_ue_cmd_valid(hu_ue_cmd_valid),
    .ue_hu_cmd_ready(ue_hu_cmd_ready),
    .ue_hu_cpl_valid(ue_hu_cpl_valid),
    .hu_ue_cpl_ready(hu_ue_cpl_ready),
    .cmd_size       (cmd_size),
    .cmd_prod       (cmd_prod),
    .cmd_cons       (cmd_cons),
    .cmd_base       (cmd_base),
    .cpl_size       (cpl_size),
    .cpl_prod       (cpl_prod),
    .cpl_cons       (cpl_cons),
    .cpl_base       (cpl_base),
    .cpl_phase      (cpl_phase),
    .halted         (halted),
    .exec_busy      (exec_busy),
    .cpl_pending    (cpl_pending),
    .cpl_behind     (cpl_behind),
    .cpl_wait       (cpl_wait),
    .cmd_ring_reset (cmd_ring_reset),
    .cpl_ring_reset (cpl_ring_reset),
    .rs_hu_rd_req   (rs_hu_rd_req),
    .rs_hu_rd_addr  (rs_hu_rd_addr),
    .hu_rs_rd_done  (hu_rs_rd_done),
    .hu_rs_rd_err   (hu_rs_rd_err)
);
