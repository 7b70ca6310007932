`verilator_config

// only the units under rtl/ are measured
coverage_off -file "*dv/*"
coverage_off -file "*rtl/sva/*"
