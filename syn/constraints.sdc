# Otoro-TF unit constraints

set clk_period 2083
set clk_port_name clk

# Port budgets in ps
set input_delay_max [expr {0.3 * $clk_period}]
set input_delay_min 50
set output_delay_max [expr {0.3 * $clk_period}]
set output_delay_min 0

# Expected clock insertion delay of the registers beyond the ports, in ps
set port_clock_latency 400

create_clock -name clk -period $clk_period [get_ports $clk_port_name]

# The ports are timed against a virtual clock whose source latency stands for
# the clock tree of the neighbouring unit, because the registers that launch
# and capture port data sit behind a tree as deep as this unit's own. Timed
# against the ideal edge of clk, every registered input needed hold buffers
# for the whole insertion delay of the unit's tree. The latency is a source
# latency because clock tree synthesis marks every clock propagated, which
# drops a network latency. clk carries the same latency as an ideal network
# latency until then, so the port budgets before the clock tree are unchanged.
create_clock -name clk_io -period $clk_period
set_clock_latency -source $port_clock_latency [get_clocks clk_io]
set_clock_latency $port_clock_latency [get_clocks clk]

set data_inputs [all_inputs -no_clocks]

# Resets are synchronous and arrive from a leaf register of the reset tree,
# so they carry the same budget as every other input
set_input_delay -max $input_delay_max -clock clk_io $data_inputs
set_input_delay -min $input_delay_min -clock clk_io $data_inputs
set_output_delay -max $output_delay_max -clock clk_io [all_outputs]
set_output_delay -min $output_delay_min -clock clk_io [all_outputs]
