// =============================================================================
// waivers.vlt : lint waivers, one reason each
// =============================================================================
`verilator_config

// Shared constants
// Every module includes the shared files of rtl/include whole and uses only
// some of their constants, which all begin with DNB_. The file of an included
// constant cannot be matched, so the waiver goes by that name.
lint_off -rule UNUSEDPARAM -file "*" -match "*'DNB_*'"

// Outputs without a reader at the top level
// Every requester of the array takes its response from the scheduler's own
// response pulses, so the array's ta_rsp_valid has no reader. The scrubber
// repairs rows in error ahead of its pass whether or not the engine waits, so
// the engine's ue_sc_repair_wait is read only by the bound checkers.
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/dnb_acl_top.v" -match "*'ta_rsp_valid'"
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/dnb_acl_top.v" -match "*'ue_sc_repair_wait'"

// SRAM macro build
// The kit's macro models are read only to check the wrapper's connections
// under DNB_SRAM_MACROS.
lint_off -file "*/sg13g2_sram/verilog/*"
// The two-port models' timing-check nets are reported as unused despite the
// folder waiver, so they are waived by their names, which no block source uses.
lint_off -rule UNUSEDSIGNAL -file "*" -match "*'A_*ACCESS'"
lint_off -rule UNUSEDSIGNAL -file "*" -match "*'B_*ACCESS'"
lint_off -rule UNUSEDSIGNAL -file "*" -match "*'notifier'"
// Their specify blocks are reported before a file waiver can act, and the
// block's own sources hold none.
lint_off -rule SPECIFYIGN
// A word narrower than the 64-bit macro leaves the top pad bits unread.
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/dnb_ram_1p.v" -match "*'dout_pad'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/dnb_ram_2p.v" -match "*'dout_pad'*"

// Array rows
// Every row of a bank loads on its own gated clock, so each element of the
// row arrays has a block of its own and no element has two drivers. The
// check looks at the array as a whole.
lint_off -rule MULTIDRIVEN -file "*rtl/ta/dnb_ta_bank.v" -match "*'ta_*_q'"

// Ring fetch buffers
// Each 64-bit beat of the record and buffer registers loads on its own gated
// clock, in a block of its own, so no bit has two drivers.
lint_off -rule MULTIDRIVEN -file "*rtl/hu/dnb_hu_ring_fetch.v" -match "*'fetch_record'"
lint_off -rule MULTIDRIVEN -file "*rtl/hu/dnb_hu_ring_fetch.v" -match "*'hu_rs_rd_data'"
// The same registers are reported again on the top-level nets they drive.
lint_off -rule MULTIDRIVEN -file "*rtl/top/dnb_acl_top.v" -match "*'dnb_acl_top.hu_ue_cmd'"
lint_off -rule MULTIDRIVEN -file "*rtl/top/dnb_acl_top.v" -match "*'dnb_acl_top.hu_rs_rd_data'"
