// =============================================================================
// waivers.vlt : lint waivers, one reason each
// =============================================================================
`verilator_config

// Shared constants
// Every module includes the shared files of rtl/include whole and uses only
// some of their constants, which all begin with DNB_. The file of an included
// constant cannot be matched, so the waiver goes by that name.
lint_off -rule UNUSEDPARAM -file "*" -match "*'DNB_*'"

// Ports of units not in this release
// The update engine and the scrubber are not built yet, so their grants,
// shadow store read ports and the array's overlap and response outputs have
// no reader at the top level.
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/dnb_acl_top.v" -match "*'ms_ue_*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/dnb_acl_top.v" -match "*'ss_ue_*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/dnb_acl_top.v" -match "*'ta_ovl_*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/dnb_acl_top.v" -match "*'ta_rsp_valid'"
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/dnb_acl_top.v" -match "*'ta_err_any'"
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/dnb_acl_top.v" -match "*'ta_row_free'"

// SRAM macro build
// The kit's macro models are read only to check the wrapper's connections
// under DNB_SRAM_MACROS.
lint_off -file "*/sg13g2_sram/verilog/*"
// Their specify blocks are reported before a file waiver can act, and the
// block's own sources hold none.
lint_off -rule SPECIFYIGN
// A word narrower than the 64-bit macro leaves the top pad bits unread.
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/dnb_ram_1p.v" -match "*'dout_pad'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/dnb_ram_2p.v" -match "*'dout_pad'*"
