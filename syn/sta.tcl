# Slow-corner timing of the synthesized netlist, data pins only
set work $::env(SYN_WORK)
set vars [open $work/vars.txt]
set libs {}
while {[gets $vars line] >= 0} {
  if {[regexp {^WC_LIB_FILES[:=]? *[:=] *(.*)$} $line -> value]} {
    set libs $value
  }
}
close $vars
foreach lib $libs {
  read_liberty $lib
}
read_verilog [glob $work/results/asap7/vt_tlb/base/1_2_yosys.v]
link_design vt_tlb
read_sdc $::env(VT_ROOT)/syn/vt_tlb.sdc

# The reset net is unbuffered before placement, so recovery and removal
# checks on the flops' asynchronous pins mean nothing yet.
set sta_recovery_removal_checks_enabled 0

puts "== summary"
report_worst_slack -max
report_wns
report_tns
puts "== paths"
report_checks -path_delay max -group_path_count 20000 -endpoint_path_count 1 -format end
puts "== worst"
report_checks -path_delay max -group_path_count 5 -format full
