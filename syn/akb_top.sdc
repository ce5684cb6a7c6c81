# ==============================================================================
# akb_top.sdc
# Clock and port timing of akb_top
# ==============================================================================

# ASAP7 libraries count time in picoseconds and capacitance in femtofarads
set clk_period      2604
set in_delay_max    [expr {0.25 * $clk_period}]
set in_delay_min    50
set out_delay_max   [expr {0.25 * $clk_period}]
set out_delay_min   -50
set port_load       2.0

# ----------------------------------------------------------------------------
# Clock
# ----------------------------------------------------------------------------

create_clock -name clk -period $clk_period [get_ports clk]

# ----------------------------------------------------------------------------
# Ports
# ----------------------------------------------------------------------------

# rst_n is timed like the other inputs. It only reaches the asynchronous pins
# of the reset synchronizer.
set data_inputs [all_inputs -no_clocks]

set_input_delay  -max $in_delay_max  -clock clk $data_inputs
set_input_delay  -min $in_delay_min  -clock clk $data_inputs
set_output_delay -max $out_delay_max -clock clk [all_outputs]
set_output_delay -min $out_delay_min -clock clk [all_outputs]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load $port_load [all_outputs]
