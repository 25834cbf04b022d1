# Alloa-UWB beacon receiver timing constraints (times in ps)

set clock_period 2504
set input_max 750
set input_min 50
set output_max 750
set output_min 50

# Define the clock
create_clock -name core_clk -period $clock_period [get_ports i_clk]
set_clock_uncertainty 50 [get_clocks core_clk]

# Constrain inputs, reset included
set data_inputs [all_inputs -no_clocks]
set_input_delay -clock core_clk -max $input_max $data_inputs
set_input_delay -clock core_clk -min $input_min $data_inputs

# Constrain outputs
set_output_delay -clock core_clk -max $output_max [all_outputs]
set_output_delay -clock core_clk -min $output_min [all_outputs]

# The event port joins the transmitter's i_poll_ inputs with no register
# between, and the transmitter's constraints leave 750 ps before those inputs.
# The event port is held to that budget here, which its flops meet with room.
set poll_output_max [expr {$clock_period - 50 - 750}]
set_output_delay -clock core_clk -max $poll_output_max [get_ports o_poll_*]

set_load 2 [all_outputs]
