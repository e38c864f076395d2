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
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/dnb_acl_top.v" -match "*'ms_sc_*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/dnb_acl_top.v" -match "*'ss_ue_*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/dnb_acl_top.v" -match "*'ss_sc_*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/dnb_acl_top.v" -match "*'ta_ovl_*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/dnb_acl_top.v" -match "*'ta_rsp_valid'"
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/dnb_acl_top.v" -match "*'ta_err_any'"
