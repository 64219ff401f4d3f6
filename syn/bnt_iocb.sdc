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

# reset tree
# The reset reaches every register of the block, and its buffer tree is built only in
# layout, so its net is ideal here and its latest arrival is moved out by a budget for that
# tree. The layout of bnt_trk at NTRK=16 (make pnr-bridge) reached its last reset sink
# 331 ps after the port, through an input buffer, four hold buffers and two levels of fan-out
# buffers of up to 43 readers, the slower level taking 96 ps. At full size a reader for each
# of up to 69,305 registers takes four levels of 30 readers, two more than there, so the
# budget is 331 + 2 x 96 = 523 ps and a quarter more for the wires of a die some five times
# as wide, 650 ps. The minimum delay stays 0.
set reset_tree 650
set_ideal_network [get_ports i_rst_n]
set_input_delay -max [expr {$port_max + $reset_tree}] -clock i_clk [get_ports i_rst_n]
