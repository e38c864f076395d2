// =============================================================================
// verilator.vlt : lint waivers, one reason each
// =============================================================================
`verilator_config
