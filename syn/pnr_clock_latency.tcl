proc lcc_capture {script} {
  sta::redirect_string_begin
  uplevel 1 $script
  return [sta::redirect_string_end]
}

# tree spread by corner
proc lcc_tree_latency {corner} {
  set text [lcc_capture [list report_clock_latency -clock [get_clocks clk] -scenes $corner]]
  if {![regexp {rise -> rise\n.*?\n\s*(-?[0-9.]+)\s+network latency (\S+)\n\s+(-?[0-9.]+) network latency (\S+)\n} \
      $text -> early early_pin late late_pin]} {
    error "pnr_clock_latency.tcl: no clock latency at corner $corner"
  }
  return [list $early $early_pin $late $late_pin]
}

# early and late clock arrival of one pin at a corner
proc lcc_pin_latency {pin corner} {
  set text [lcc_capture [list report_arrival -scene $corner [get_pins $pin]]]
  if {![regexp {\(clk \^\) r (-?[0-9.]+):(-?[0-9.]+)} $text -> early late]} {
    error "pnr_clock_latency.tcl: no clock arrival at $pin, corner $corner"
  }
  return [list $early $late]
}
