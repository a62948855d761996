# Sourced before CTS. The port delays of the SDC are taken from the ideal
# clock edge, which the built tree leaves behind by its whole insertion
# delay, so every register loaded from an input would fail hold by that
# much. Between the tree's build and its timing repair they are moved onto
# the clock pin of a register of the tree and widened to the tree's earliest
# and latest register at each corner, as the SDC describes. The margins are
# raised to the next multiple of 5 ps, and the layout report fails a later
# stage whose tree has moved outside them.

source [file join [file dirname [info script]] pnr_clock_latency.tcl]

proc lcc_reference_ports {} {
  set round 5.0
  set corners $::env(CORNERS)
  foreach corner $corners {
    set tree($corner) [lcc_tree_latency $corner]
  }

  # The reference is the earliest register of one corner, the one that
  # leaves the least to add at the other.
  set best ""
  foreach corner $corners {
    set pin [lindex $tree($corner) 1]
    set early_margin 0.0
    set late_margin 0.0
    foreach other $corners {
      lassign [lcc_pin_latency $pin $other] early late
      set early_margin [expr {max($early_margin, $early - [lindex $tree($other) 0])}]
      set late_margin [expr {max($late_margin, [lindex $tree($other) 2] - $late)}]
    }
    if {$best == "" || $early_margin < [lindex $best 1]} {
      set best [list $pin $early_margin $late_margin]
    }
  }
  lassign $best pin early_margin late_margin
  set early_margin [expr {(floor($early_margin / $round) + 1) * $round}]
  set late_margin [expr {(floor($late_margin / $round) + 1) * $round}]

  # The SDC's own port delays, as OpenSTA writes them, are moved onto the
  # reference pin one by one.
  set sdc [file join $::env(RESULTS_DIR) 4_1_port_reference.sdc]
  write_sdc -no_timestamp $sdc
  set commands {}
  set file [open $sdc]
  foreach line [split [read $file] "\n"] {
    if {![regexp {^set_(input|output)_delay (-?[0-9.]+) (-clock \[get_clocks \{clk\}\]) -(min|max) (.*)$} \
        $line -> direction delay clock bound rest]} {
      continue
    }
    switch $direction$bound {
      inputmin { set delay [expr {$delay - $early_margin}] }
      inputmax { set delay [expr {$delay + $late_margin}] }
      outputmax { set delay [expr {$delay + $early_margin}] }
      outputmin { set delay [expr {$delay - $late_margin}] }
    }
    lappend commands "set_${direction}_delay $delay $clock -$bound -reference_pin \[get_pins {$pin}\] $rest"
  }
  close $file
  if {[llength $commands] == 0} {
    error "pnr_port_reference.tcl: no port delays on clk in the SDC"
  }
  unset_input_delay [all_inputs -no_clocks]
  unset_output_delay [all_outputs]
  foreach command $commands {
    eval $command
  }

  set file [open $::env(REPORTS_DIR)/lcc_port_reference.rpt w]
  puts $file "reference $pin"
  puts $file "early_margin $early_margin"
  puts $file "late_margin $late_margin"
  foreach corner $corners {
    lassign $tree($corner) early early_pin late late_pin
    lassign [lcc_pin_latency $pin $corner] pin_early pin_late
    puts $file "corner $corner tree $early $late reference $pin_early $pin_late"
  }
  close $file
}

# The flow repairs timing right after building the tree, with no hook in
# between, so its repair step is wrapped to move the port delays first.
rename repair_timing_helper lcc_flow_repair_timing_helper
proc repair_timing_helper {args} {
  lcc_reference_ports
  uplevel 1 [list lcc_flow_repair_timing_helper {*}$args]
}
