foreach library $::env(LCC_LIBS) {
  read_liberty $library
}
read_verilog $::env(LCC_NETLIST)
link_design $::env(LCC_TOP)
read_sdc $::env(LCC_SDC)

# reset tree estimate
# Every unit is reset from reset_reg, and before placement its nets have no
# buffer tree. Each net that the register drives, directly or through
# inverters and buffers, is timed as if its driver fed a tree of eight-way
# buffers, 60 ps for the driver and for each level, with a 40 ps slew at the
# loads. That is an unloaded tree's figure at the slow corner with a margin
# for wire. In lcc_top the rst port drives only the register, the skid resets
# and the AXI4-Lite port, and is timed as it is.
set reset_tree_level 60.0
set reset_tree_slew 40.0
set reset_tree_nets 0
set reset_tree_loads 0

proc reset_tree_net {net} {
  global reset_tree_level reset_tree_slew reset_tree_nets reset_tree_loads
  set driver [get_pins -quiet -of_objects $net -filter "direction == output"]
  if {[llength $driver] != 1} {
    error "reset net [get_full_name $net] has [llength $driver] drivers"
  }
  set loads {}
  foreach pin [get_fanout -from $driver -pin_levels 1 -flat] {
    if {[get_full_name $pin] != [get_full_name $driver]} {
      lappend loads $pin
    }
  }
  set count [llength $loads]
  if {$count > 8} {
    set levels [expr {int(ceil(log($count) / log(8)))}]
    set cell [get_cells -of_objects $driver]
    foreach input [get_pins -of_objects $cell -filter "direction == input"] {
      if {[llength [get_timing_edges -from $input -to $driver]] > 0} {
        set_assigned_delay -cell -from $input -to $driver [expr {($levels + 1) * $reset_tree_level}]
      }
    }
    set_assigned_transition $reset_tree_slew $driver
    incr reset_tree_nets
    incr reset_tree_loads $count
  }
  # through inverters and buffers
  foreach pin $loads {
    set cell [get_cells -of_objects $pin]
    set reference [get_property $cell ref_name]
    if {[regexp {^(INV|BUF)} $reference]} {
      foreach output [get_pins -of_objects $cell -filter "direction == output"] {
        reset_tree_net [get_nets -of_objects $output]
      }
    }
  }
}

# A unit mapped alone has its reset at the rst port, which like every input
# port has an ideal driver here, so only lcc_top has a tree to estimate.
if {$::env(LCC_TOP) == "lcc_top"} {
  set reset_net [get_nets -quiet reset_reg]
  if {[llength $reset_net] != 1} {
    error "no net reset_reg in lcc_top"
  }
  reset_tree_net $reset_net
}

proc logic_depth {path_end} {
  set depth 0
  foreach point [get_property $path_end points] {
    set pin [$point pin]
    if {![get_property $pin is_port] && [get_property $pin direction] == "output"} {
      incr depth
    }
  }
  if {![get_property [get_property $path_end startpoint] is_port]} {
    incr depth -1
  }
  return $depth
}

puts [format "reset tree nets %d, loads %d" $reset_tree_nets $reset_tree_loads]
puts [format "WNS %.1f ps" [sta::worst_slack -max]]
puts [format "TNS %.1f ps" [sta::total_negative_slack -max]]
set paths [find_timing_paths -path_delay max -group_path_count 10 -endpoint_path_count 1 -sort_by_slack]

puts [format "%9s %6s  %s" slack depth "start -> end"]
foreach path_end $paths {
  puts [format "%9.1f %6d  %s -> %s" [get_property $path_end slack] [logic_depth $path_end] \
      [get_full_name [get_property $path_end startpoint]] \
      [get_full_name [get_property $path_end endpoint]]]
}
puts ""

# unit figures
array set macro_bits {fakeregfile_32x46 1472 fakeregfile_64x64 4096 fakeregfile_128x64 8192}
set units {}
set rams {}
foreach cell [get_cells -hierarchical *] {
  if {[get_property $cell is_hierarchical]} {
    continue
  }
  if {![regexp {^(u_[A-Za-z0-9_]+)[./]} [get_full_name $cell] -> unit]} {
    set unit $::env(LCC_TOP)
  }
  if {![info exists area($unit)]} {
    lappend units $unit
    set area($unit) 0.0
    set flops($unit) 0
    set macros($unit) 0
    set bits($unit) 0
  }
  set reference [get_property $cell ref_name]
  set area($unit) [expr {$area($unit) + [get_property [get_lib_cells -of_objects $cell] area]}]
  if {[string match DFF* $reference]} {
    incr flops($unit)
  }
  if {[info exists macro_bits($reference)]} {
    incr macros($unit)
    incr bits($unit) $macro_bits($reference)
  }
  # Synthesis keeps only the larger modules, so a RAM wrapper is found by
  # the name of its tiled or flop generate block, not by its module.
  if {[regexp {^(.*?)[./]g_(tiled|flops)[./]} [get_full_name $cell] -> ram build]} {
    if {![info exists ram_macros($ram)]} {
      lappend rams $ram
      set ram_macros($ram) 0
      set ram_flops($ram) 0
    }
    if {[info exists macro_bits($reference)]} {
      incr ram_macros($ram)
    } elseif {[string match DFF* $reference]} {
      incr ram_flops($ram)
    }
  }
}
puts [format "%-16s %14s %8s %7s %10s" unit "area (um2)" flops macros "RAM bits"]
foreach unit [lsort $units] {
  puts [format "%-16s %14.1f %8d %7d %10d" $unit $area($unit) $flops($unit) $macros($unit) $bits($unit)]
}
puts ""

# Arrays of up to 4,096 bits are kept in flops by lcc_ram_1r1w, so a
# wrapper without macros is listed with its flop count for that check.
set in_macros 0
puts [format "%-64s %8s" "RAM wrapper in flops" flops]
foreach ram [lsort $rams] {
  if {$ram_macros($ram) > 0} {
    incr in_macros
  } else {
    puts [format "%-64s %8d" $ram $ram_flops($ram)]
  }
}
puts "RAM wrappers [llength $rams], in macros $in_macros"
puts ""

report_checks -path_delay max -group_path_count 10 -endpoint_path_count 1 -format full
