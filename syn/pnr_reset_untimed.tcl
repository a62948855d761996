# Sourced before the floorplan. The nets of reset_reg have no buffer tree
# until placement, so their paths are not timed or repaired here;
# pnr_corners.tcl takes the exception off again before the floorplan's SDC is
# written. A unit laid out alone has its reset at the rst port.
if {[llength [get_nets -quiet reset_reg]] == 1} {
  set_false_path -through [get_nets reset_reg]
} elseif {[llength [get_ports -quiet rst]] > 0} {
  set_false_path -from [get_ports rst]
}
