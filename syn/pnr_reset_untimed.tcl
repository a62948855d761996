# Sourced before the floorplan. The reset net has no buffer tree until
# placement, so its paths are not timed or repaired here; pnr_corners.tcl
# takes the exception off again before the floorplan's SDC is written.
if {[llength [get_ports -quiet rst]] > 0} {
  set_false_path -from [get_ports rst]
}
