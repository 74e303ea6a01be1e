# Otoro-TF unit constraints

set clk_period 2083
set clk_port_name clk

# Port budgets in ps
set input_delay_max [expr {0.3 * $clk_period}]
set input_delay_min 50
set output_delay_max [expr {0.3 * $clk_period}]
set output_delay_min 0

create_clock -name clk -period $clk_period [get_ports $clk_port_name]

set data_inputs [all_inputs -no_clocks]

# Resets are synchronous and arrive from a leaf register of the reset tree,
# so they carry the same budget as every other input
set_input_delay -max $input_delay_max -clock clk $data_inputs
set_input_delay -min $input_delay_min -clock clk $data_inputs
set_output_delay -max $output_delay_max -clock clk [all_outputs]
set_output_delay -min $output_delay_min -clock clk [all_outputs]
