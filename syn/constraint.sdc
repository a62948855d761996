set clock_period 2200

# Ports are taken to face registers in the neighbouring blocks, which use
# 30 percent of the cycle on each side. The small minimum delays keep hold
# checked at the ports.
#
# Those registers hang on the same clock tree as this block's, which is
# taken to be balanced over the block and its neighbours, so their clock
# arrives no earlier than this block's earliest register and no later than
# its latest, at the same corner. With the ideal clock of synthesis,
# floorplan and placement that is the clock edge itself, so the delays below
# are taken from it. Once the tree is built, pnr_port_reference.tcl moves
# them onto the clock pin of a register of the tree and widens them to the
# tree's earliest and latest register at each corner. An input then
# launches at the earliest register for hold and at the latest for setup,
# and an output is captured at the earliest for setup and at the latest for
# hold, so no port check is easier than a register pair of the tree.
set input_delay_max [expr {$clock_period * 0.3}]
set input_delay_min 20
set output_delay_max [expr {$clock_period * 0.3}]
set output_delay_min 0

create_clock -name clk -period $clock_period [get_ports clk]

# data ports
set data_inputs [all_inputs -no_clocks]
set_input_delay -max $input_delay_max -clock clk $data_inputs
set_input_delay -min $input_delay_min -clock clk $data_inputs
set_output_delay -max $output_delay_max -clock clk [all_outputs]
set_output_delay -min $output_delay_min -clock clk [all_outputs]
