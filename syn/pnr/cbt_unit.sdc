# Constraints of one unit laid out alone, times in ps and loads in fF

set clock_period 3125.0
set data_inputs [all_inputs -no_clocks]

# Clock
# The port delays count from the ideal edge at the clk port, while our own
# registers see the clock after the tree. The input hold checks are therefore
# pessimistic and the input setup checks optimistic by the tree latency
# (about 60 to 400 ps at the fast corner), and hold repair pays for it.
create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty -setup 50.0 [get_clocks clk]
set_clock_uncertainty -hold 20.0 [get_clocks clk]

# Input delays
# As for the whole block, every partner launches from a flop at its own
# boundary with 30% of the period for its clock to output and the wire. Inside
# the block rst_n comes from the reset synchronizer, so it is timed like any
# other input and its recovery and removal checks at the registers stay on.
set_input_delay -clock clk -max 940.0 $data_inputs
set_input_delay -clock clk -min 40.0 $data_inputs
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs

# Output delays
set_output_delay -clock clk -max 940.0 [all_outputs]
set_output_delay -clock clk -min 20.0 [all_outputs]
set_load 4.0 [all_outputs]
