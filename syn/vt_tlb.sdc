# Veldt-TLB timing constraints, ASAP7 (times in ps)
#
# The same file constrains the whole block and every unit laid out alone, so
# it names no port other than clk.

set clk_period 3125
create_clock -name core_clock -period $clk_period [get_ports clk]

# Skew is propagated after clock tree synthesis, so what is left is jitter
# for setup and a margin for hold.
set_clock_uncertainty -setup 50 [get_clocks core_clock]
set_clock_uncertainty -hold 20 [get_clocks core_clock]

# The neighbouring units launch and capture on flops of the same clock tree.
# We give them a fifth of the period on each side. Every input may change
# 20 ps after the edge, so every output must hold until 20 ps plus the hold
# margin. That way a path from one unit to the next keeps the margin, though
# each unit is signed off alone.
set io_max [expr {$clk_period * 0.2}]
set in_min 20
set out_min -20

# Port delays are taken from the clock at one of our own flops, not from the
# ideal edge, because the neighbour's flops see the same tree insertion delay
# after clock tree synthesis. Without this every input would need about one
# insertion delay of hold buffers. Before clock tree synthesis the two agree.
set tree_pin [lindex [all_registers -clock_pins] 0]

# rst_n is timed like data, because the rst_n of every unit is the output of
# the reset synchronizer and its release must meet recovery at every flop.
set inputs [delete_from_list [all_inputs] [get_ports clk]]
set_input_delay -max $io_max -clock core_clock -reference_pin $tree_pin $inputs
set_input_delay -min $in_min -clock core_clock -reference_pin $tree_pin $inputs
set_output_delay -max $io_max -clock core_clock -reference_pin $tree_pin [all_outputs]
set_output_delay -min $out_min -clock core_clock -reference_pin $tree_pin [all_outputs]
