# Timing constraints for one unit synthesized alone (make synth TOP=unit).
# Times are in ps. The unit's ports take the budgets of the top-level ports,
# which is only a rough stand-in for the logic around it in ptr_top.

set clock_period 3125

create_clock -name clk -period $clock_period [get_ports clk_i]
set_clock_uncertainty 50 [get_clocks clk]

set_input_delay -clock clk -max 1000 [all_inputs -no_clocks]
set_input_delay -clock clk -min 50 [all_inputs -no_clocks]
set_output_delay -clock clk -max 1000 [all_outputs]
set_output_delay -clock clk -min -50 [all_outputs]

# The unit's reset comes from the reset synchronizer and is cut from timing,
# as the reset pin is at the top level
set_false_path -from [get_ports rst_ni]
