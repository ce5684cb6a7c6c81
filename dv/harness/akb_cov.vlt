// =============================================================================
// akb_cov.vlt
// Line coverage limited to the design
// =============================================================================
`verilator_config

// The coverage figures count the shipped RTL alone. Line points in the bound
// checkers and the macro models would only slow every cycle, so they are left
// out. Cover properties of the checkers are user points and stay.
coverage_off -file "*rtl/chk/*"
coverage_off -file "*rtl/macros/*"
