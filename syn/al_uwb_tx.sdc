# Alloa-UWB timing constraints (times in ps)

set clock_period 2504
set input_max 750
set input_min 50
set output_max 750
set output_min 50

# Receiver's input hold, which must equal input_min in al_uwb_rx.sdc
set receiver_input_min 180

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

# Hold the receiver's inputs for its input hold. The time and enable go straight
# to it, and hready reaches it through the system's decoder.
set_output_delay -clock core_clk -min [expr {-$receiver_input_min}] [get_ports {o_time* o_tx_en o_hreadyout}]

set_load 2 [all_outputs]
