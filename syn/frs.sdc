# 384 MHz, in ps like the ASAP7 libraries
create_clock -name clk -period 2600 [get_ports clk]

# setup margin of about 3% of the period for what layout adds to the delays
# of the synthesis estimate; slack is counted after it, so a met clock has at
# least this much to spare at 2600 ps
set_clock_uncertainty -setup 80 [get_clocks clk]

# port budgets
# the AXI neighbours are taken to spend a quarter of the period outside the
# block, and at least 50 ps of flop delay, so both port delays are 650 ps late
# and 50 ps early
set port_delay_max 650
set port_delay_min 50

set data_inputs [delete_from_list [all_inputs] [get_ports clk]]
set_input_delay -clock clk -max $port_delay_max $data_inputs
set_input_delay -clock clk -min $port_delay_min $data_inputs
set_output_delay -clock clk -max $port_delay_max [all_outputs]
set_output_delay -clock clk -min $port_delay_min [all_outputs]

# reset
# rst_n is a synchronous reset and is timed like any input into the data pins
# of the registers and the port gates. Its net is ideal because its tree is
# only built in layout, and unbuffered it would set every slack before that.
set_ideal_network [get_ports rst_n]

