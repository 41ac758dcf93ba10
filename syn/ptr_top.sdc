# Barometer-PTR timing constraints, for synthesis and layout. Times are in ps,
# the unit of the ASAP7 standard-cell libraries.

set clock_period 3125
set input_delay_max 1000
set input_delay_min 50
set output_delay_max 1000
set output_delay_min 50

create_clock -name clk -period $clock_period [get_ports clk_i]
set_clock_uncertainty 50 [get_clocks clk]

# The blocks on either side of the ports run on the same clock tree, so the
# port delays count from a virtual copy of the clock that layout lines up with
# the tree's insertion delay. Counted from the clock pin instead, every input
# missed hold by the insertion delay (about 300 ps), and hold repair padded
# every input path to the limit of its buffer count.
create_clock -name clk_ports -period $clock_period
set_clock_uncertainty 50 [get_clocks clk_ports]

# Every port but the clock has its own late and early delay
set inputs [all_inputs -no_clocks]
set_input_delay -clock clk_ports -max $input_delay_max $inputs
set_input_delay -clock clk_ports -min $input_delay_min $inputs
set_output_delay -clock clk_ports -max $output_delay_max [all_outputs]
set_output_delay -clock clk_ports -min $output_delay_min [all_outputs]

# The reset and the kill pin have no timing relation to clk_i. Each enters
# through its own two-flop synchronizer (the reset only at the asynchronous
# reset pins of the reset synchronizer), so both are cut from timing.
set_false_path -from [get_ports {rst_ni kill_i}]
