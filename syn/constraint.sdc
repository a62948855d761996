set clock_period 2200

# Ports are taken to face registers in the neighbouring blocks, which use
# 30 percent of the cycle on each side. The small minimum delays keep hold
# checked at the ports.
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
