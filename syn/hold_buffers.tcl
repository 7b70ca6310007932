# More room for hold buffers in the main array
#
# The clock of the eight RAM macros arrives well after that of the flops that
# drive their write data, so every data bit needs several hold buffers, and
# the array needs more than the resizer's default of 20% of its instances.
rename repair_timing_helper repair_timing_helper_flow
proc repair_timing_helper { args } {
  repair_timing_helper_flow -max_buffer_percent 40 {*}$args
}
