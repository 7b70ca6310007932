# Slow-corner timing of one unit synthesized alone, data pins only
set work $::env(PNR_WORK)
set unit $::env(VT_UNIT)
set vars [open $work/$unit.full.libs]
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
read_verilog $work/results/asap7/$unit/base/1_2_yosys.v
link_design $unit
read_sdc $::env(VT_ROOT)/syn/vt_tlb.sdc

# The reset net is unbuffered before placement, so recovery and removal
# checks on the flops' asynchronous pins mean nothing yet.
set sta_recovery_removal_checks_enabled 0

puts "== summary"
report_worst_slack -max
report_tns
puts "== paths"
report_checks -path_delay max -group_path_count 20 -endpoint_path_count 1 -format end
puts "== worst"
report_checks -path_delay max -group_path_count 3 -format full
puts "== register to register"
report_checks -path_delay max -from [all_registers -clock_pins] -to [all_registers -data_pins] \
  -group_path_count 1 -format full
