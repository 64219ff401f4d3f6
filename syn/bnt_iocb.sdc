# times in ps, the unit of the ASAP7 cell libraries
set clock_period 2353
create_clock -name i_clk -period $clock_period [get_ports i_clk]

# port delays: max 30 percent of the period, min 0
set port_max [expr {0.30 * $clock_period}]
set port_min 0
set data_inputs [all_inputs -no_clocks]
set_input_delay -max $port_max -clock i_clk $data_inputs
set_input_delay -min $port_min -clock i_clk $data_inputs
set_output_delay -max $port_max -clock i_clk [all_outputs]
set_output_delay -min $port_min -clock i_clk [all_outputs]

# the reset net is unbuffered until placement, so only data pins are timed
# before it. A layout step that has buffered the reset drops this exception.
set_false_path -from [get_ports i_rst_n]
