# Veldt-TLB timing constraints, ASAP7 (times in ps)

current_design vt_tlb

set clk_period 3125
create_clock -name core_clock -period $clk_period [get_ports clk]
set_clock_uncertainty 50 [get_clocks core_clock]

# The L1 TLBs and the fabric launch and capture on the same clock. We give
# them a fifth of the period on each side and a small hold margin.
set io_max [expr {$clk_period * 0.2}]
set io_min 20

set data_inputs [delete_from_list [all_inputs] [get_ports {clk rst_n}]]
set_input_delay -max $io_max -clock core_clock $data_inputs
set_input_delay -min $io_min -clock core_clock $data_inputs
set_output_delay -max $io_max -clock core_clock [all_outputs]
set_output_delay -min $io_min -clock core_clock [all_outputs]

# rst_n is synchronized inside, so only its release matters
set_input_delay -max $io_max -clock core_clock [get_ports rst_n]
set_input_delay -min $io_min -clock core_clock [get_ports rst_n]
set_false_path -from [get_ports rst_n]
