// =============================================================================
// dnb_tests_gate.svh : tests of the gate-level run and their dispatch
// =============================================================================

// Only tests that reach the block through its ports can run on a netlist.
`include "dnb_tests_top.svh"
`include "dnb_tests_netlist.svh"

task automatic run_test(string name, output bit found);
  found = 1'b1;
  case (name)
    "reset_known": test_reset_known();
    "gate_ipv4":   test_gate_ipv4();
    default:       found = 1'b0;
  endcase
endtask
