# times in ps, the unit of the ASAP7 cell libraries
set clock_period 2353
create_clock -name i_clk -period $clock_period [get_ports i_clk]

# port delays: max 30 percent of the period, min 0. Unlike before placement, the reset
# is timed as an input like the others, because the layout buffers its net.
set port_max [expr {0.30 * $clock_period}]
set port_min 0
set data_inputs [all_inputs -no_clocks]
set_input_delay -max $port_max -clock i_clk $data_inputs
set_input_delay -min $port_min -clock i_clk $data_inputs
set_output_delay -max $port_max -clock i_clk [all_outputs]
set_output_delay -min $port_min -clock i_clk [all_outputs]
