# ============================================================================
# pnr_time_resets.tcl
# Times the reset input of a unit from the clock tree on
# ============================================================================

# The unit constraints cut rst_n until placement has buffered it
unset_path_exceptions -from [get_ports rst_n]
