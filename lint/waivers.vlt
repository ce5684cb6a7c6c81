// ============================================================================
// waivers.vlt
// Lint waivers for Verilator, with a reason on each line
// ============================================================================

`verilator_config
