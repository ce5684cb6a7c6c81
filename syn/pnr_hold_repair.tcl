# ==============================================================================
# pnr_hold_repair.tcl
# Hold repair without buffer limit after clock tree synthesis
# ==============================================================================

# Some 2,400 inputs of akb_train come from akb_bfn, whose clock tree is
# about 100 ps earlier at WC and 55 ps at BC, so thousands of them need hold
# buffers, and the stock step stops at 20 % new cells.
repair_timing -hold -max_buffer_percent 100 -verbose
detailed_placement
check_placement -verbose
