# The flow's reports and metrics give setup and hold only as the worst over
# both corners, so each stage's hook writes them by corner.

# The stage is the flow script that sourced this hook, which openroad runs
# through sta::include_file.
set lcc_stage ""
for {set level 1} {$level <= [info frame]} {incr level} {
  if {[regexp {^sta::include_file (\S+)} [dict get [info frame $level] cmd] -> caller]} {
    set lcc_stages {floorplan floorplan detail_place place cts cts global_route grt
      detail_route route final_report finish}
    set caller [file rootname [file tail $caller]]
    if {[dict exists $lcc_stages $caller]} {
      set lcc_stage [dict get $lcc_stages $caller]
    }
    break
  }
}
if {$lcc_stage == ""} {
  error "pnr_corners.tcl: not sourced from a known stage script"
}

# The flow extracts parasitics only at the final report, so the routed
# design is extracted here as the final report does it.
if {$lcc_stage == "route"} {
  define_process_corner -ext_model_index 0 X
  extract_parasitics -ext_model_file $::env(RCX_RULES)
  write_spef $::env(RESULTS_DIR)/5_2_route.spef
  read_spef $::env(RESULTS_DIR)/5_2_route.spef
  # the figures the other stages give in their metrics
  report_tns_metric
  report_tns_metric -hold
  report_worst_slack_metric
  report_worst_slack_metric -hold
  report_design_area_metrics
}

set lcc_file [open $::env(REPORTS_DIR)/lcc_${lcc_stage}_corners.rpt w]
puts $lcc_file "stage $lcc_stage"
puts $lcc_file "time unit [sta::unit_scale_abbreviation time][sta::unit_suffix time]"
foreach lcc_corner $::env(CORNERS) {
  puts $lcc_file [format "corner %s setup_ws %.1f setup_tns %.1f hold_ws %.1f hold_tns %.1f" \
      $lcc_corner \
      [sta::worst_slack -max -corner $lcc_corner] \
      [sta::total_negative_slack -max -corner $lcc_corner] \
      [sta::worst_slack -min -corner $lcc_corner] \
      [sta::total_negative_slack -min -corner $lcc_corner]]
}
# Once detailed routing has run, the nets with two or more pins and no wire,
# which the flow's own design_is_routed finds, are counted. At least one is
# counted whenever that check fails.
if {[lsearch {route finish} $lcc_stage] >= 0} {
  set lcc_unrouted 0
  if {![design_is_routed]} {
    foreach lcc_net [[ord::get_db_block] getNets] {
      if {![$lcc_net isSpecial] && [$lcc_net getWire] == "NULL"
          && [llength [$lcc_net getITerms]] + [llength [$lcc_net getBTerms]] > 1} {
        incr lcc_unrouted
      }
    }
    set lcc_unrouted [expr {max($lcc_unrouted, 1)}]
  }
  puts $lcc_file "unrouted_nets $lcc_unrouted"
}
close $lcc_file

# The worst setup path of each corner, in full.
foreach lcc_corner $::env(CORNERS) {
  set lcc_file [open $::env(REPORTS_DIR)/lcc_${lcc_stage}_corners.rpt a]
  puts $lcc_file "\nworst setup path, corner $lcc_corner"
  close $lcc_file
  report_checks -path_delay max -scenes $lcc_corner -format full_clock_expanded \
      -fields {slew cap fanout} >> $::env(REPORTS_DIR)/lcc_${lcc_stage}_corners.rpt
}

# Once the tree is built, its spread and the clock arrival at the ports'
# reference pin at each corner, which the layout report holds against the
# margins that pnr_port_reference.tcl gave the port delays.
set lcc_reference_file $::env(REPORTS_DIR)/lcc_port_reference.rpt
if {[lsearch {floorplan place} $lcc_stage] < 0 && [file exists $lcc_reference_file]} {
  source [file join [file dirname [info script]] pnr_clock_latency.tcl]
  set lcc_file [open $lcc_reference_file]
  regexp {reference (\S+)} [read $lcc_file] -> lcc_reference
  close $lcc_file
  set lcc_file [open $::env(REPORTS_DIR)/lcc_${lcc_stage}_corners.rpt a]
  puts $lcc_file ""
  foreach lcc_corner $::env(CORNERS) {
    lassign [lcc_tree_latency $lcc_corner] lcc_early lcc_early_pin lcc_late lcc_late_pin
    puts $lcc_file [format "latency corner %s tree %.2f %.2f reference %.2f %.2f" $lcc_corner \
        $lcc_early $lcc_late {*}[lcc_pin_latency $lcc_reference $lcc_corner]]
  }
  close $lcc_file
}

# The reset net is timed from placement on.
if {$lcc_stage == "floorplan" && [llength [get_ports -quiet rst]] > 0} {
  unset_path_exceptions -from [get_ports rst]
}
