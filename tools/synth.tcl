# ==============================================================================
# synth.tcl
# Gatesyn script for full-size synthesis of akb_top
# ==============================================================================

# ----------------------------------------------------------------------------
# Arguments
# ----------------------------------------------------------------------------

foreach word $argv {
  if {![regexp {^([a-z_]+)=(.*)$} $word -> name value]} {
    error "synth.tcl: argument '$word' is not name=value"
  }
  set opt($name) $value
}

foreach name {top flist sdc out libs units threads dont_use defines} {
  if {![info exists opt($name)]} {
    error "synth.tcl: missing argument $name"
  }
}

# ----------------------------------------------------------------------------
# File list
# ----------------------------------------------------------------------------

# Reads -f lists, +incdir+ and source names, with // and # comments.
# Paths count from the current folder, as the lint and simulation runs read them.
proc read_flist {path files_var incdirs_var} {
  upvar $files_var files
  upvar $incdirs_var incdirs
  set handle [open $path r]
  set words {}
  foreach line [split [read $handle] "\n"] {
    regsub {//.*$} $line {} line
    regsub {#.*$} $line {} line
    lappend words {*}$line
  }
  close $handle

  for {set index 0} {$index < [llength $words]} {incr index} {
    set word [lindex $words $index]
    if {$word eq "-f"} {
      incr index
      read_flist [lindex $words $index] files incdirs
    } elseif {[string match "+incdir+*" $word]} {
      foreach dir [split [string range $word 8 end] +] {
        if {$dir ne ""} {
          lappend incdirs $dir
        }
      }
    } elseif {[string match "-*" $word] || [string match "+*" $word]} {
      error "synth.tcl: option '$word' in $path is not handled"
    } else {
      lappend files $word
    }
  }
}

set files {}
set incdirs {}
read_flist $opt(flist) files incdirs

# ----------------------------------------------------------------------------
# Libraries and sources
# ----------------------------------------------------------------------------

# The first library sets the time unit, so the standard cells must come
# before the macros, whose libraries count in nanoseconds.
read_liberty -dont_use $opt(dont_use) $opt(libs)
set_thread_count $opt(threads)

set rtl_args [list -top $opt(top) -ignore_assertions]
foreach dir $incdirs {
  lappend rtl_args -include $dir
}
foreach define $opt(defines) {
  lappend rtl_args -define $define
}
read_rtl {*}$rtl_args $files

# Units stay modules so that the storage report can count bits by unit
set_keep_hierarchy {*}$opt(units)

read_sdc $opt(sdc)

# ----------------------------------------------------------------------------
# Synthesis and reports
# ----------------------------------------------------------------------------

# Nets to many register and macro data pins get their buffer trees here.
# Left to layout, they were timed by the estimate but were missing from the
# netlist that report_checks times, and the slack it printed then swung by
# some 100 ps from one build to the next on whichever such net came last.
set_layout_estimate -figures {pin_trees 4 hand_over 0}

synthesize

report_results > $opt(out)/results.txt

set handle [open $opt(out)/clocks.txt w]
foreach clock [all_clocks] {
  puts $handle "clock [get_name $clock] [get_property $clock period]"
}
close $handle

report_design_area > $opt(out)/area.txt
report_checks -path_count 20 > $opt(out)/timing.txt
report_checks -path_count 5000 -slack_max 0 -format end > $opt(out)/endpoints.txt
report_cell_usage > $opt(out)/cells.txt
report_memories > $opt(out)/memories.txt
write_register_record -flat $opt(out)/registers.tsv
write_netlist $opt(out)/$opt(top).v
