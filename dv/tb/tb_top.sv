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

  assign rif.rst_n = rst_n;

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
      .axi_awid         (),
      .axi_awaddr       (),
      .axi_awlen        (),
      .axi_awsize       (),
      .axi_awburst      (),
      .axi_awvalid      (rif.axi_awvalid),
      .axi_awready      (1'b1),
      .axi_wdata        (),
      .axi_wstrb        (),
      .axi_wlast        (),
      .axi_wvalid       (rif.axi_wvalid),
      .axi_wready       (1'b1),
      .axi_bid          (4'h0),
      .axi_bresp        (2'b00),
      .axi_bvalid       (1'b0),
      .axi_bready       (rif.axi_bready),
      .axi_arid         (),
      .axi_araddr       (),
      .axi_arlen        (),
      .axi_arsize       (),
      .axi_arburst      (),
      .axi_arvalid      (rif.axi_arvalid),
      .axi_arready      (1'b1),
      .axi_rid          (4'h0),
      .axi_rdata        (64'h0),
      .axi_rresp        (2'b00),
      .axi_rlast        (1'b0),
      .axi_rvalid       (1'b0),
      .axi_rready       (rif.axi_rready)
  );

  // ===========================================================================
  // Environment
  // ===========================================================================
  dnb_apb_requester  apb;
  dnb_scoreboard     sb;
  dnb_key_driver     drv;
  dnb_result_monitor mon;
  dnb_entry_writer   writer;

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
  `include "dnb_tests.svh"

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
    apb.idle();
    drv.idle();

    if (!$value$plusargs("TEST=%s", test_name)) begin
      $error("no test given, use +TEST=<name>");
      $finish;
    end

    fork
      mon.run();
    join_none

    @(posedge clk);
    reset_dut();
    wait_init();
    run_test(test_name, found);
    if (!found) check(0, $sformatf("unknown test %s", test_name));
    drain();

    sb.report(test_name);
    check(sb.mismatches == 0, $sformatf("%0d result mismatches", sb.mismatches));
    check(mon.axi_violations == 0, "AXI port stayed idle");
    check(apb.unexpected == 0, $sformatf("%0d APB accesses refused", apb.unexpected));
    if (tb_errors == 0) $display("TEST PASSED: %s", test_name);
    else $display("TEST FAILED: %s (%0d errors)", test_name, tb_errors);
    $finish;
  end

endmodule
