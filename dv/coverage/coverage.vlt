// =============================================================================
// coverage.vlt : testbench sources left out of line coverage
// =============================================================================
`verilator_config

// Testbench and tests
coverage_off -file "*dv/tb/*"
coverage_off -file "*dv/tests/*"
coverage_off -file "*dv/unit/*"
