// =============================================================================
// tb_top.sv : top-level testbench of the classifier
// =============================================================================
`timescale 1ns / 1ps

module tb_top;

  import dnb_tb_pkg::*;

  `include "dnb_params.vh"
  `include "dnb_key_defs.vh"
  `include "dnb_regs.vh"

  // ===========================================================================
  // Clock and reset
  // ===========================================================================
  // 64 MHz, 15.625 ns, split into 7.812 ns high and 7.813 ns low
  logic clk = 1'b0;
  logic rst_n = 1'b1;

  // Power-on reset falls after time 0, so that every asynchronous reset
  // process already waits for the edge, also from a random start state.
  initial #1 rst_n = 1'b0;

  always begin
    #7.812 clk = 1'b1;
    #7.813 clk = 1'b0;
  end

  // ===========================================================================
  // Interfaces and DUT
  // ===========================================================================
  dnb_key_if kif (.clk(clk));
  dnb_res_if rif (.clk(clk));
  dnb_apb_if aif (.clk(clk));
  dnb_axi_mem axi (
      .clk  (clk),
      .rst_n(rst_n)
  );

  assign rif.rst_n = rst_n;
  assign rif.axi_awvalid = axi.awvalid;
  assign rif.axi_wvalid  = axi.wvalid;
  assign rif.axi_arvalid = axi.arvalid;
  assign rif.axi_bready  = axi.bready;
  assign rif.axi_rready  = axi.rready;

  dnb_acl_top dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .irq              (rif.irq),
      .key_valid        (kif.valid),
      .key_ready        (kif.ready),
      .key_ip_version   (kif.ip_version),
      .key_direction    (kif.direction),
      .key_src_addr     (kif.src_addr),
      .key_dst_addr     (kif.dst_addr),
      .key_src_port     (kif.src_port),
      .key_dst_port     (kif.dst_port),
      .key_protocol     (kif.protocol),
      .key_tcp_flags    (kif.tcp_flags),
      .key_frag_flags   (kif.frag_flags),
      .key_ingress_port (kif.ingress_port),
      .key_egress_port  (kif.egress_port),
      .key_vlan_id      (kif.vlan_id),
      .key_vlan_pri     (kif.vlan_pri),
      .key_frame_len    (kif.frame_len),
      .key_tag          (kif.tag),
      .res_valid        (rif.valid),
      .res_tag          (rif.tag),
      .res_profile      (rif.profile),
      .res_hit          (rif.hit),
      .res_rule_id      (rif.rule_id),
      .res_action       (rif.action),
      .res_error        (rif.error),
      .apb_psel         (aif.psel),
      .apb_penable      (aif.penable),
      .apb_pwrite       (aif.pwrite),
      .apb_paddr        (aif.paddr),
      .apb_pwdata       (aif.pwdata),
      .apb_pstrb        (aif.pstrb),
      .apb_pprot        (aif.pprot),
      .apb_prdata       (aif.prdata),
      .apb_pready       (aif.pready),
      .apb_pslverr      (aif.pslverr),
      .axi_awid         (axi.awid),
      .axi_awaddr       (axi.awaddr),
      .axi_awlen        (axi.awlen),
      .axi_awsize       (axi.awsize),
      .axi_awburst      (axi.awburst),
      .axi_awvalid      (axi.awvalid),
      .axi_awready      (axi.awready),
      .axi_wdata        (axi.wdata),
      .axi_wstrb        (axi.wstrb),
      .axi_wlast        (axi.wlast),
      .axi_wvalid       (axi.wvalid),
      .axi_wready       (axi.wready),
      .axi_bid          (axi.bid),
      .axi_bresp        (axi.bresp),
      .axi_bvalid       (axi.bvalid),
      .axi_bready       (axi.bready),
      .axi_arid         (axi.arid),
      .axi_araddr       (axi.araddr),
      .axi_arlen        (axi.arlen),
      .axi_arsize       (axi.arsize),
      .axi_arburst      (axi.arburst),
      .axi_arvalid      (axi.arvalid),
      .axi_arready      (axi.arready),
      .axi_rid          (axi.rid),
      .axi_rdata        (axi.rdata),
      .axi_rresp        (axi.rresp),
      .axi_rlast        (axi.rlast),
      .axi_rvalid       (axi.rvalid),
      .axi_rready       (axi.rready)
  );

  // ===========================================================================
  // Environment
  // ===========================================================================
  dnb_apb_requester  apb;
  dnb_scoreboard     sb;
  dnb_key_driver     drv;
  dnb_result_monitor mon;
  dnb_entry_writer   writer;
  dnb_ring_host      ring;

  // Register copies, kept equal to what the model was told
  bit [2:0]  cfg_profile_en;
  bit [15:0] cfg_bank_bind;
  bit [5:0]  cfg_failsafe;

  int unsigned tb_errors = 0;
  string test_name;
  longint unsigned watchdog_cycles = 400000;

  function void check(bit condition, string what);
    if (!condition) begin
      tb_errors++;
      $error("check failed: %s", what);
    end
  endfunction

  // ===========================================================================
  // Reset and configuration helpers
  // ===========================================================================
  task automatic reset_dut(int cycles = 10);
    rst_n = 1'b0;
    apb.idle();
    drv.idle();
    repeat (cycles) @(posedge clk);
    rst_n <= 1'b1;
    dnb_model_reset();
    sb.reset_windows();
    ring.reset_state();
    cfg_profile_en = '0;
    cfg_bank_bind  = '0;
    cfg_failsafe   = DNB_FAILSAFE_RESET[5:0];
    writer.staged_known = 1'b0;
  endtask

  // Poll STATUS until the sweep has ended, at most max_cycles
  task automatic wait_init(int max_cycles = 4000);
    bit [31:0] status;
    longint start;
    start = kif.cycle;
    do begin
      apb.read_ok(DNB_REG_STATUS, status);
      if (kif.cycle - start > max_cycles) begin
        check(0, $sformatf("INIT_DONE not set after %0d cycles", max_cycles));
        return;
      end
    end while (!status[DNB_STATUS_INIT_DONE]);
    check(status[DNB_STATUS_PAUSED], "STATUS.PAUSED set after reset");
  endtask

  task automatic set_profile_en(bit [2:0] value);
    apb.write_ok(DNB_REG_PROFILE_EN, {29'h0, value});
    cfg_profile_en = value;
    dnb_model_config(cfg_profile_en, cfg_bank_bind, cfg_failsafe);
  endtask

  task automatic set_bank_bind(bit [15:0] value);
    apb.write_ok(DNB_REG_BANK_BIND, {16'h0, value});
    cfg_bank_bind = value;
    dnb_model_config(cfg_profile_en, cfg_bank_bind, cfg_failsafe);
  endtask

  task automatic set_failsafe(bit [5:0] value);
    apb.write_ok(DNB_REG_FAILSAFE, {26'h0, value});
    cfg_failsafe = value;
    dnb_model_config(cfg_profile_en, cfg_bank_bind, cfg_failsafe);
  endtask

  task automatic set_miss_action(int profile, bit [31:0] action);
    apb.write_ok(DNB_REG_MISS_ACTION0 + 12'(4 * profile), action);
    dnb_model_miss_action(profile, action);
  endtask

  // Banks of a profile as a mask, from the binding copy
  function automatic bit [7:0] banks_of(int profile);
    bit [7:0] m;
    for (int b = 0; b < DNB_BANKS; b++) m[b] = cfg_bank_bind[2*b+:2] == 2'(profile + 1);
    return m;
  endfunction

  // Wait until every key in flight has its result
  task automatic drain();
    repeat (RESULT_LATENCY + 2) @(posedge clk);
    check(sb.pending.size() == 0,
          $sformatf("%0d results missing after the pipeline drained", sb.pending.size()));
  endtask

  task automatic send(dnb_packet_t packets[$], int valid_percent = 70, int max_burst = 16,
                      int max_gap = 4);
    drv.drive(packets, valid_percent, max_burst, max_gap);
    drain();
  endtask

  // ===========================================================================
  // Tests
  // ===========================================================================
`ifdef DNB_GATE_LEVEL
  `include "dnb_tests_gate.svh"
`else
  `include "dnb_tests.svh"
`endif

  // ===========================================================================
  // Array MOVE operations
  // ===========================================================================
  // The one internal net that the rule tests observe, which a netlist lacks
`ifndef DNB_GATE_LEVEL
  always @(posedge clk) if (rst_n && ring != null && dut.ms_ta_op === DNB_OP_MOVE) ring.note_move(kif.cycle);
`endif

  // ===========================================================================
  // Rows at each completion handoff
  // ===========================================================================
  // Sampled on the edge that passes a completion from the engine or the
  // re-encode sequencer to the ring unit, before any later command runs
`ifndef DNB_GATE_LEVEL
  always @(posedge clk) begin
    if (rst_n && ring != null) begin
      if ((dut.ue_hu_cpl_valid === 1'b1 && dut.hu_ue_cpl_ready === 1'b1) ||
          (dut.u_rs.rs_hu_cpl_valid === 1'b1 && dut.u_rs.hu_ue_cpl_ready === 1'b1))
        ring.handoffs++;
      if (ring.pm.enabled) begin
        if (dut.ue_hu_cpl_valid === 1'b1 && dut.hu_ue_cpl_ready === 1'b1)
          ring.pm.sample(dut.ta_row_state, dut.ta_row_rule_id, dut.ta_row_version,
                         dut.ue_hu_cpl_status, kif.cycle);
        else if (dut.u_rs.rs_hu_cpl_valid === 1'b1 && dut.u_rs.hu_ue_cpl_ready === 1'b1)
          ring.pm.sample(dut.ta_row_state, dut.ta_row_rule_id, dut.ta_row_version,
                         dut.u_rs.rs_hu_cpl_status, kif.cycle);
      end
    end
  end
`endif

  // ===========================================================================
  // Watchdog
  // ===========================================================================
  initial begin
    void'($value$plusargs("CYCLES=%d", watchdog_cycles));
    wait (kif.cycle >= longint'(watchdog_cycles));
    $error("watchdog: test %s still running after %0d cycles", test_name, watchdog_cycles);
    $finish;
  end

  // ===========================================================================
  // Main
  // ===========================================================================
  initial begin
    bit found;
    apb    = new(aif);
    sb     = new(RESULT_LATENCY);
    drv    = new(kif, sb);
    mon    = new(rif, kif, sb);
    writer = new(apb);
    ring   = new(axi, axi.store, apb, sb);
    apb.idle();
    drv.idle();

    if (!$value$plusargs("TEST=%s", test_name)) begin
      $error("no test given, use +TEST=<name>");
      $finish;
    end

    fork
      mon.run();
      ring.monitor();
    join_none

    @(posedge clk);
    if (move_watch != null) move_watch.ring = ring;
    reset_dut();
    wait_init();
    run_test(test_name, found);
    if (!found) check(0, $sformatf("unknown test %s", test_name));
    drain();

    sb.report(test_name);
    check(sb.mismatches == 0, $sformatf("%0d result mismatches", sb.mismatches));
    check(!mon.axi_idle || mon.axi_violations == 0, "AXI port stayed idle");
    check(ring.errors == 0, $sformatf("%0d ring or completion errors", ring.errors));
    check(ring.pm.errors == 0, $sformatf("%0d disagreements with the placement model", ring.pm.errors));

    // A test that posts a REENCODE must reach its move limit
    if (ring.reencodes_posted > 0) begin
      ring.report_reencode_limit(test_name);
      check(ring.reencode_limits > 0,
            $sformatf("%0d REENCODE commands posted and no completion checked against its move limit",
                      ring.reencodes_posted));
    end
    if (move_watch != null) begin
      move_watch.report(test_name);
      check(move_watch.errors == 0, $sformatf("%0d faults of MOVE operations", move_watch.errors));
    end
    if (sb.deferred) begin
      sb.settle();
      check(sb.held_count() == 0, $sformatf("%0d results left unchecked", sb.held_count()));
    end
    check(apb.unexpected == 0, $sformatf("%0d APB accesses refused", apb.unexpected));
    if (tb_errors == 0) $display("TEST PASSED: %s", test_name);
    else $display("TEST FAILED: %s (%0d errors)", test_name, tb_errors);
    $finish;
  end

endmodule
