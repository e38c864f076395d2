// =============================================================================
// dnb_tests.svh : top-level test files and dispatch by name
// =============================================================================

// Test files
`include "dnb_tests_top.svh"
`include "dnb_tests_regs.svh"
`include "dnb_tests_directed.svh"
`include "dnb_tests_stress.svh"
`include "dnb_tests_init.svh"
`include "dnb_tests_counters.svh"
`include "dnb_tests_scrub.svh"

// Dispatch
task automatic run_test(string name, output bit found);
  found = 1'b1;
  case (name)
    "rand_ipv4":    test_rand_ipv4();
    "formats":      test_formats();
    "range_prefix": test_range_prefix();
    "range_coded":  test_range_coded();
    "throughput":   test_throughput();
    "regs":         test_regs();
    "direct":       test_direct();
    "sweep_access": test_sweep_access();
    "reset_mid":    test_reset_mid();
    "random_init":  test_random_init();
    "upsets":       test_upsets();
    "flip_traffic": test_flip_traffic();
    "upsets_more":  test_upsets_more();
    "bank_order":   test_bank_order();
    "sweep_check":  test_sweep_check();
    "counters_random": test_counters_random();
    "counters_clear":  test_counters_clear();
    "counters_upset":  test_counters_upset();
    "scrub_rows":      test_scrub_rows();
    "scrub_target":    test_scrub_target();
    "scrub_sram":      test_scrub_sram();
    "errq":            test_errq();
    "reset_scrub":     test_reset_scrub();
    default:        found = 1'b0;
  endcase
endtask
