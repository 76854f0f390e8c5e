// ============================================================================
// rtl/lint/verilator.vlt : lint waivers, each with its reason
// ============================================================================
`verilator_config
