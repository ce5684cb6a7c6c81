# ==============================================================================
# pnr_hold_repair.tcl
# Hold repair without buffer limit after clock tree synthesis
# ==============================================================================

# The macro clocks of akb_bfn arrive some 250 ps after the port clock, while
# the port budgets let data arrive 20 ps after it, so thousands of macro
# inputs need hold buffers. The stock step stops at 20 % new cells.
repair_timing -hold -max_buffer_percent 100 -verbose
detailed_placement
check_placement -verbose
