// =============================================================================
// waivers.vlt
// Lint waivers for Verilator, one reason per line
// =============================================================================

`verilator_config

// The AKB_ constants of the shared include files are used only in part by each module
lint_off -rule UNUSEDPARAM -file "*" -match "Parameter is not used: 'AKB_*"
