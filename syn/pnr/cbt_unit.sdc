# Constraints of one unit laid out alone, times in ps and loads in fF

set clock_period 3125.0
set data_inputs [all_inputs -no_clocks]

# Clocks
# The ports are timed against a virtual clock of the same period, which
# stands for the neighbouring units' registers. Once the clock tree exists,
# its source latency must follow the arrival of clk at our own registers,
# because a neighbour sits on the same tree in the block. Against the ideal
# clk port a tree of 400 ps turned every input into a hold violation.
create_clock -name clk -period $clock_period [get_ports clk]
create_clock -name clk_io -period $clock_period
set_clock_uncertainty -setup 50.0 [get_clocks {clk clk_io}]
set_clock_uncertainty -hold 20.0 [get_clocks {clk clk_io}]

# Input delays
# As for the whole block, every partner launches from a flop at its own
# boundary with 30% of the period for its clock to output and the wire. Inside
# the block rst_n comes from the reset synchronizer, so it is timed like any
# other input and its recovery and removal checks at the registers stay on.
set_input_delay -clock clk_io -max 940.0 $data_inputs
set_input_delay -clock clk_io -min 40.0 $data_inputs
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs

# Output delays
set_output_delay -clock clk_io -max 940.0 [all_outputs]
set_output_delay -clock clk_io -min 20.0 [all_outputs]
set_load 4.0 [all_outputs]
