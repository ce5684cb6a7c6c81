# ==============================================================================
# pnr_final_checks.tcl
# Routing and per-corner timing figures of a finished unit
# ==============================================================================

set handle [open $::env(REPORTS_DIR)/6_unit_checks.rpt w]

# Nets with a driver and a reader must carry wires
set signal_nets 0
set unrouted_nets 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  set terms [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$terms < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted_nets
  }
}
puts $handle "nets $signal_nets"
puts $handle "unrouted $unrouted_nets"

foreach corner $::env(CORNERS) {
  set setup_ws  [worst_slack -max -corner $corner]
  set setup_tns [total_negative_slack -max -corner $corner]
  set hold_ws   [worst_slack -min -corner $corner]
  set hold_tns  [total_negative_slack -min -corner $corner]
  puts $handle [format "corner %s setup_ws %.2f setup_tns %.2f hold_ws %.2f hold_tns %.2f" \
    $corner $setup_ws $setup_tns $hold_ws $hold_tns]
}

# Clock arrival of each corner at the registers and at the reference pin of
# the hold budgets, against which the rows of the unit constraints are kept.
# A line that cannot be made is left out, so the table fails the unit while
# the layout files stay.
set sdc [open $::env(RESULTS_DIR)/6_1_fill.sdc]
set text [read $sdc]
close $sdc
set references [lsort -unique [regexp -all -inline -- {-reference_pin \[get_pins \{[^\}]*\}\]} $text]]
if {[llength $references] != 1} {
  puts "pnr_final_checks: [llength $references] reference pins in the constraints, not one"
  set references {}
}
foreach entry $references {
  regexp {\{([^\}]*)\}} $entry -> reference
  puts $handle "reference $reference"
}
foreach corner $::env(CORNERS) {
  with_output_to_variable latency { report_clock_latency -corner $corner -digits 2 }
  set early {}
  set late {}
  foreach {-> low high} [regexp -all -inline -line {^\s*([-0-9.]+)\s+([-0-9.]+)\s+latency$} $latency] {
    lappend early $low
    lappend late $high
  }
  set path {}
  if {$references ne {}} {
    with_output_to_variable path {
      report_checks -path_delay min -from [get_pins $reference] -corner $corner -digits 2
    }
  }
  if {$early eq {} || ![regexp -line {^\s*([-0-9.]+)\s+[-0-9.]+\s+clock network delay} $path -> arrival]} {
    puts "pnr_final_checks: no clock arrival at corner $corner"
    continue
  }
  puts $handle [format "clock %s early %.2f late %.2f reference %.2f" $corner \
    [tcl::mathfunc::min {*}$early] [tcl::mathfunc::max {*}$late] $arrival]
}

close $handle

# Worst slack of each port bit, which the budgets are tuned on
set handle [open $::env(REPORTS_DIR)/6_port_slack.rpt w]
foreach {direction ports} [list in [all_inputs -no_clocks] out [all_outputs]] {
  foreach port $ports {
    puts $handle [format "%s %s setup %s hold %s" $direction [get_full_name $port] \
      [get_property $port slack_max] [get_property $port slack_min]]
  }
}
close $handle

foreach corner $::env(CORNERS) {
  report_clock_latency -corner $corner
}
