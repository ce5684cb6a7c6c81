# ==============================================================================
# pnr_time_resets.tcl
# Times the unit reset input after clock tree synthesis
# ==============================================================================

# The unit constraints cut rst_n until placement has buffered it
unset_path_exceptions -from [get_ports rst_n]
