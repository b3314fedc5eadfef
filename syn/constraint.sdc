# Darter-DFE timing constraints, ASAP7 units (ps)

# 1 / 368.64 MHz is 2,712.67 ps, rounded down
set clk_period 2712
set input_max 800
set input_min 50
set output_max 800
set output_min 50

# Insertion delay of the clock tree, as laid out in a dr_txout run
set tree_latency 250

create_clock -name clk -period $clk_period [get_ports clk]
set_clock_uncertainty 50 [get_clocks clk]

# Before clock tree synthesis the tree is ideal and takes this latency. The
# flow propagates the real tree from then on and ignores the value.
set_clock_latency $tree_latency [get_clocks clk]

# The ports of a unit face flops of the neighbouring units, which sit on the
# same clock tree. A virtual clock with the tree's latency as its source
# latency launches the inputs and captures the outputs, so that a propagated
# tree does not turn every input into a hold violation of its full latency.
create_clock -name io_clk -period $clk_period
set_clock_latency -source $tree_latency [get_clocks io_clk]
set_clock_uncertainty 50 [get_clocks io_clk]

set_input_delay -max $input_max -clock io_clk [all_inputs -no_clocks]
set_input_delay -min $input_min -clock io_clk [all_inputs -no_clocks]
set_output_delay -max $output_max -clock io_clk [all_outputs]
set_output_delay -min $output_min -clock io_clk [all_outputs]

# In dr_dfe rst_n drives only the clear pins of the reset synchronizer, so its
# release, which is asynchronous to clk, is not timed there. Every unit below
# dr_dfe gets its rst_n from the synchronizer's output flop, so in a unit run
# rst_n keeps the port delays above and its release is timed by the recovery
# and removal checks of every flop it clears.
if { [llength [get_cells -hierarchical -quiet u_reset_sync*]] > 0 } {
  set_false_path -from [get_ports rst_n]
}
