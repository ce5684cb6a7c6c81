# ==============================================================================
# pnr_hold_from_cts.tcl
# Port min delays of a unit from clock tree synthesis on
# ==============================================================================

source [file join [file dirname [file normalize [info script]]] pnr_time_resets.tcl]

# Hold reading of the constraints the unit was synthesized with
set ::env(AKB_SDC_HOLD) 1
read_sdc $::env(RESULTS_DIR)/1_2_yosys.sdc
unset ::env(AKB_SDC_HOLD)
