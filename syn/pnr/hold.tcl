# the 512-bit inputs of the line buffer, with a minimum delay of 0, need more hold buffers
# than the default 20 percent of cells that the flow's repair may add
estimate_parasitics -placement
repair_timing -hold -max_buffer_percent 60
detailed_placement
