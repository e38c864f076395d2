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
`include "dnb_tests_place.svh"
`include "dnb_tests_scrub2.svh"
`include "dnb_tests_netlist.svh"
`include "dnb_tests_races.svh"
`include "dnb_tests_races2.svh"
`include "dnb_tests_cover.svh"
`include "dnb_tests_release.svh"
`include "dnb_tests_chain.svh"
`include "dnb_tests_reencode_order.svh"
`include "dnb_tests_reencode_scrub.svh"
`include "dnb_tests_ring_halt.svh"

// Test groups
// Each file's tests are dispatched under the group DNB_TESTS_<FILE>. A
// coverage build defines DNB_TEST_BUILD and the groups it runs, and the open
// simulator drops the test tasks that no dispatch line calls, so each build
// compiles a share of the tests. Without DNB_TEST_BUILD every group is on.
`ifndef DNB_TEST_BUILD
`define DNB_TESTS_TOP
`define DNB_TESTS_REGS
`define DNB_TESTS_DIRECTED
`define DNB_TESTS_STRESS
`define DNB_TESTS_INIT
`define DNB_TESTS_COUNTERS
`define DNB_TESTS_SCRUB
`define DNB_TESTS_RULES
`define DNB_TESTS_RING
`define DNB_TESTS_UPDATE2
`define DNB_TESTS_BROADCAST
`define DNB_TESTS_REENCODE
`define DNB_TESTS_REENCODE_ERR
`define DNB_TESTS_PLACE
`define DNB_TESTS_SCRUB2
`define DNB_TESTS_NETLIST
`define DNB_TESTS_RACES
`define DNB_TESTS_RACES2
`define DNB_TESTS_COVER
`define DNB_TESTS_RELEASE
`define DNB_TESTS_CHAIN
`define DNB_TESTS_REENCODE_ORDER
`define DNB_TESTS_REENCODE_SCRUB
`define DNB_TESTS_RING_HALT
`endif

// Dispatch
task automatic run_test(string name, output bit found);
  found = 1'b1;
  case (name)
`ifdef DNB_TESTS_TOP
    "rand_ipv4":    test_rand_ipv4();
    "formats":      test_formats();
    "range_prefix": test_range_prefix();
    "range_coded":  test_range_coded();
    "throughput":   test_throughput();
`endif
`ifdef DNB_TESTS_REGS
    "regs":         test_regs();
`endif
`ifdef DNB_TESTS_DIRECTED
    "direct":       test_direct();
    "sweep_access": test_sweep_access();
    "reset_mid":    test_reset_mid();
    "random_init":  test_random_init();
    "upsets":       test_upsets();
`endif
`ifdef DNB_TESTS_STRESS
    "flip_traffic": test_flip_traffic();
    "upsets_more":  test_upsets_more();
    "bank_order":   test_bank_order();
`endif
`ifdef DNB_TESTS_INIT
    "sweep_check":  test_sweep_check();
`endif
`ifdef DNB_TESTS_COUNTERS
    "counters_random": test_counters_random();
    "counters_clear":  test_counters_clear();
    "counters_upset":  test_counters_upset();
`endif
`ifdef DNB_TESTS_SCRUB
    "scrub_rows":      test_scrub_rows();
    "scrub_target":    test_scrub_target();
    "scrub_sram":      test_scrub_sram();
    "errq":            test_errq();
    "reset_scrub":     test_reset_scrub();
`endif
`ifdef DNB_TESTS_RULES
    "rules_random":   test_rules_random();
    "cmd_checks":     test_cmd_checks();
    "range_expand":   test_range_expand();
    "table_full":     test_table_full();
    "move_limit":     test_move_limit();
    "review_r6":      test_review_r6();
    "review_r8":      test_review_r8();
    "traffic_target": test_traffic_target();
`endif
`ifdef DNB_TESTS_RING
    "ring_errors":    test_ring_errors();
    "ring_wrap":      test_ring_wrap();
    "reset_cmd":      test_reset_cmd();
`endif
`ifdef DNB_TESTS_UPDATE2
    "delete_counters": test_delete_counters();
    "move_chain_bank": test_move_chain_bank();
`endif
`ifdef DNB_TESTS_BROADCAST
    "broadcast_upset": test_broadcast_upset();
`endif
`ifdef DNB_TESTS_REENCODE
    "reencode_random":    test_reencode_random();
    "reencode_flip_full": test_reencode_flip_full();
    "review_r4":          test_review_r4();
`endif
`ifdef DNB_TESTS_REENCODE_ERR
    "reencode_malformed":     test_reencode_malformed();
    "review_r3":              test_review_r3();
    "review_r6_reencode":     test_review_r6_reencode();
    "review_r9":              test_review_r9();
    "reencode_axi_error":     test_reencode_axi_error();
    "reencode_uncorrectable": test_reencode_uncorrectable();
    "reencode_reset":         test_reencode_reset();
    "reencode_exclusion":     test_reencode_exclusion();
    "reencode_list_changed":  test_reencode_list_changed();
    "reencode_check_order":   test_reencode_check_order();
`endif
`ifdef DNB_TESTS_PLACE
    "place_window":           test_place_window();
    "place_no_overlap":       test_place_no_overlap();
    "place_fill":             test_place_fill();
`endif
`ifdef DNB_TESTS_SCRUB2
    "scrub_races":            test_scrub_races();
    "broadcast_slot":         test_broadcast_slot();
    "scrub_load":             test_scrub_load();
    "reencode_code_copy":     test_reencode_code_copy();
    "reencode_code_uncorrectable": test_reencode_code_uncorrectable();
`endif
`ifdef DNB_TESTS_NETLIST
    "reset_known":            test_reset_known();
    "gate_ipv4":              test_gate_ipv4();
`endif
`ifdef DNB_TESTS_RACES
    "scrub_shadow_race":      test_scrub_shadow_race();
    "shadow_store_race":      test_shadow_store_race();
    "action_store_race":      test_action_store_race();
`endif
`ifdef DNB_TESTS_RACES2
    "modify_action_race":     test_modify_action_race();
    "row_write_scrub_race":   test_row_write_scrub_race();
`endif
`ifdef DNB_TESTS_COVER
    "cover_reset_wait":       test_cover_reset_wait();
    "cover_pair0":            test_cover_pair0();
`endif
`ifdef DNB_TESTS_RELEASE
    "failsafe_profiles":      test_failsafe_profiles();
    "counters_profiles":      test_counters_profiles();
    "modify_counters":        test_modify_counters();
    "cmd_uncorrectable":      test_cmd_uncorrectable();
    "hard_fault_cmd":         test_hard_fault_cmd();
    "hard_fault_lookup":      test_hard_fault_lookup();
    "reencode_counters":      test_reencode_counters();
    "noslot_counters":        test_noslot_counters();
`endif
`ifdef DNB_TESTS_CHAIN
    "chain_smallest":         test_chain_smallest();
    "chain_budget":           test_chain_budget();
    "chain_budget_ipv6":      test_chain_budget_ipv6();
    "chain_r22":              test_chain_r22();
    "chain_bank":             test_chain_bank();
    "chain_upset":            test_chain_upset();
    "reencode_r26":           test_reencode_r26();
    "reencode_r26_shared":    test_reencode_r26_shared();
`endif
`ifdef DNB_TESTS_REENCODE_ORDER
    "reencode_r28":           test_reencode_r28();
    "reencode_r28_rollback":  test_reencode_r28_rollback();
`endif
`ifdef DNB_TESTS_REENCODE_SCRUB
    "reencode_r29":           test_reencode_r29();
`endif
`ifdef DNB_TESTS_RING_HALT
    "ring_halt_two_cpl":      test_ring_halt_two_cpl();
    "ring_halt_reencode":     test_ring_halt_reencode();
`endif
    default:        found = 1'b0;
  endcase
endtask
