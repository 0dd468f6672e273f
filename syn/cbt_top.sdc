# Chubut-RS constraints, times in ps and loads in fF (ASAP7 units)

set clock_period 3125.0
set data_inputs [all_inputs -no_clocks]

# Clock
create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty -setup 50.0 [get_clocks clk]
set_clock_uncertainty -hold 20.0 [get_clocks clk]

# Input delays
# The stream, AXI and APB partners are taken to launch from a flop at their
# boundary. The maximum of 940 ps (30% of the period) covers their clock to
# output, some logic and the wire to us. The minimum of 40 ps is the clock to
# output of an ASAP7 flop at the fast corner with nothing behind it, which
# hold fixing in layout needs.
set_input_delay -clock clk -max 940.0 $data_inputs
set_input_delay -clock clk -min 40.0 $data_inputs
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs

# Output delays
# The same 30% budget for the wire and the partner's logic and setup. The
# minimum of 20 ps stands for the partner's hold time and skew between us.
set_output_delay -clock clk -max 940.0 [all_outputs]
set_output_delay -clock clk -min 20.0 [all_outputs]
set_load 4.0 [all_outputs]

# Reset
# Before placement the reset nets are unbuffered, so their recovery and
# removal checks mean nothing yet. Cut the port and every asynchronous reset
# pin and keep timing the data pins that the synchronized reset reaches.
# Once the reset tree is built in layout, the second cut must go so that
# recovery and removal are timed.
set_false_path -from [get_ports rst_n]
set_false_path -to [all_registers -async_pins]
