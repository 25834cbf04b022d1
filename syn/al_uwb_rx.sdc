# Alloa-UWB beacon receiver timing constraints (times in ps)

set clock_period 2504
set input_max 750
set output_max 750
set output_min 50

# Every input comes from a register of the system on this clock, whose tree
# reaches its earliest registers no sooner than this block's own (about 130 ps
# at the fast corner), and 50 ps are kept beyond that. A smaller figure makes
# hold repair put long buffer chains before the RX buffer macros, whose data
# pins have one set of timing tables for both corners.
set input_min 180

# Transmitter's input budget, which must equal al_uwb_tx.sdc
set transmitter_input_max 750
set transmitter_input_min 50

# Define the clock
create_clock -name core_clk -period $clock_period [get_ports i_clk]
set_clock_uncertainty -setup 50 [get_clocks core_clk]

# Hold is checked on one edge, so the edge-to-edge jitter in the setup figure
# does not apply. The 20 ps left cover skew the estimate misses.
set_clock_uncertainty -hold 20 [get_clocks core_clk]

# Constrain inputs, reset included
set data_inputs [all_inputs -no_clocks]
set_input_delay -clock core_clk -max $input_max $data_inputs
set_input_delay -clock core_clk -min $input_min $data_inputs

# Constrain outputs
set_output_delay -clock core_clk -max $output_max [all_outputs]
set_output_delay -clock core_clk -min $output_min [all_outputs]

# Fit the event port into the transmitter's input budget, because it joins the
# i_poll_ inputs with no register between. Its flops meet that with room.
set poll_output_max [expr {$clock_period - 50 - $transmitter_input_max}]
set_output_delay -clock core_clk -max $poll_output_max [get_ports o_poll_*]
set_output_delay -clock core_clk -min [expr {-$transmitter_input_min}] [get_ports o_poll_*]

# Hold hready for this block's own input hold, the later of the two, because
# the system's decoder returns it to the i_hready of both blocks
set_output_delay -clock core_clk -min [expr {-$input_min}] [get_ports o_hreadyout]

set_load 2 [all_outputs]
