// =============================================================================
// dnb_tests_netlist.svh : reset from unknown state and gate-level lookups
// =============================================================================

// =============================================================================
// Control outputs known
// =============================================================================
// Every flip-flop starts unknown in the four-state simulator, in the RTL and
// in the netlist alike. From the second edge of the first reset on, each
// control output must be 0 or 1 at every edge.
int known_edges_in_reset;
int known_edges_after_reset;
int known_misses;
bit known_reset_seen;

task automatic known_watch();
  int reset_edges;
  logic [9:0] controls;
  reset_edges = 0;
  forever begin
    @(posedge clk);
    if (rst_n === 1'b0) begin
      reset_edges++;
      known_reset_seen = 1'b1;
    end
    if (!known_reset_seen || reset_edges < 2) continue;

    controls = {kif.ready, rif.valid, rif.irq, aif.pready, aif.pslverr, axi.awvalid,
                axi.wvalid, axi.arvalid, axi.bready, axi.rready};
    if (rst_n === 1'b0) known_edges_in_reset++;
    else known_edges_after_reset++;
    if ($isunknown(controls)) begin
      known_misses++;
      if (known_misses <= 10)
        $error("edge %0d: control outputs not known (key_ready %b, res_valid %b, irq %b, pready %b, pslverr %b, awvalid %b, wvalid %b, arvalid %b, bready %b, rready %b)",
               kif.cycle, controls[9], controls[8], controls[7], controls[6], controls[5],
               controls[4], controls[3], controls[2], controls[1], controls[0]);
    end
  end
endtask

initial begin
  string name;
  if ($value$plusargs("TEST=%s", name) && (name == "reset_known" || name == "gate_ipv4"))
    known_watch();
end

function automatic void known_judge(string what);
  check(known_edges_in_reset > 0, $sformatf("%s: control outputs watched in reset", what));
  check(known_edges_after_reset > 100,
        $sformatf("%s: control outputs watched after reset (%0d edges)", what,
                  known_edges_after_reset));
  check(known_misses == 0,
        $sformatf("%s: %0d edges with unknown control outputs", what, known_misses));
endfunction

// =============================================================================
// reset_known
// =============================================================================
// The first reset and the sweep have run by the time the test starts. A few
// keys, a register read and the idle AXI port are then watched as well.
task automatic test_reset_known();
  dnb_stimulus stim;
  dnb_rule_t rules[$];
  bit [31:0] status;

  stim = new();
  apb.read_ok(DNB_REG_STATUS, status);
  check(status[DNB_STATUS_INIT_DONE], "INIT_DONE after the sweep");
  set_bank_bind(16'h5555);
  set_profile_en(3'b001);
  send_mixed(stim, rules, 200, 3'b001);
  repeat (50) @(posedge clk);
  known_judge("reset_known");
  $display("reset_known: %0d edges in reset and %0d after it watched", known_edges_in_reset,
           known_edges_after_reset);
endtask

// =============================================================================
// gate_ipv4
// =============================================================================
// rand_ipv4 sized to the rows of the block under test, so that it also runs on
// the reduced-size netlist: random IPv4 rules on all eight banks filled to
// about three quarters, then random keys against the model.
task automatic test_gate_ipv4();
  dnb_stimulus stim;
  dnb_rule_t rules[$];
  int keys;
  int written;
  int budget;

  stim = new();
  keys = plusarg_int("KEYS", 600);
  budget = DNB_BANKS * TB_ROWS * 3 / 4;
  shuffle_rule_ids();

  random_result_words();
  set_bank_bind(16'h5555);
  random_rules(stim, DNB_PROF_IPV4, budget / 2, budget, 31, budget / 4 < 30 ? budget / 4 : 30,
               rules);
  $display("gate_ipv4: %0d rules, %0d entries in %0d rows", rules.size(), total_expansion(rules),
           DNB_BANKS * TB_ROWS);
  check(rules.size() > 4, "enough rules drawn");

  writer.place_rules(rules, banks_of(DNB_PROF_IPV4), written);
  check(written == total_expansion(rules), "every entry written");
  set_profile_en(3'b001);

  send_mixed(stim, rules, keys, 3'b111);
  check(sb.keys == keys, $sformatf("%0d keys accepted, %0d sent", sb.keys, keys));
  check(sb.hits > keys / 10, $sformatf("enough hits (%0d)", sb.hits));
  check(sb.misses > keys / 10, $sformatf("enough misses (%0d)", sb.misses));
  known_judge("gate_ipv4");
endtask
