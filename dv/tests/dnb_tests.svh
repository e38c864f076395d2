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
`include "dnb_tests_rules.svh"
`include "dnb_tests_ring.svh"
`include "dnb_tests_update2.svh"
`include "dnb_tests_broadcast.svh"
`include "dnb_tests_reencode.svh"
`include "dnb_tests_reencode_err.svh"
`include "dnb_tests_netlist.svh"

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
    "rules_random":   test_rules_random();
    "cmd_checks":     test_cmd_checks();
    "range_expand":   test_range_expand();
    "table_full":     test_table_full();
    "move_limit":     test_move_limit();
    "review_r6":      test_review_r6();
    "review_r8":      test_review_r8();
    "traffic_target": test_traffic_target();
    "ring_errors":    test_ring_errors();
    "ring_wrap":      test_ring_wrap();
    "reset_cmd":      test_reset_cmd();
    "delete_counters": test_delete_counters();
    "move_chain_bank": test_move_chain_bank();
    "broadcast_upset": test_broadcast_upset();
    "reencode_random":    test_reencode_random();
    "reencode_flip_full": test_reencode_flip_full();
    "review_r4":          test_review_r4();
    "reencode_malformed":     test_reencode_malformed();
    "review_r3":              test_review_r3();
    "review_r6_reencode":     test_review_r6_reencode();
    "review_r9":              test_review_r9();
    "reencode_axi_error":     test_reencode_axi_error();
    "reencode_uncorrectable": test_reencode_uncorrectable();
    "reencode_reset":         test_reencode_reset();
    "reencode_exclusion":     test_reencode_exclusion();
    "reset_known":            test_reset_known();
    "gate_ipv4":              test_gate_ipv4();
    default:        found = 1'b0;
  endcase
endtask
