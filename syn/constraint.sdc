# Darter-DFE timing constraints, ASAP7 units (ps)

set clk_period 2713
set input_max 800
set input_min 50
set output_max 800
set output_min 50

create_clock -name clk -period $clk_period [get_ports clk]
set_clock_uncertainty 50 [get_clocks clk]

set_input_delay -max $input_max -clock clk [all_inputs -no_clocks]
set_input_delay -min $input_min -clock clk [all_inputs -no_clocks]
set_output_delay -max $output_max -clock clk [all_outputs]
set_output_delay -min $output_min -clock clk [all_outputs]

# rst_n only asserts the reset synchronizer asynchronously, and its release
# reaches the logic through the synchronizer flops, which are timed
set_false_path -from [get_ports rst_n]
