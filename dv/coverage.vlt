`verilator_config

// Score the RTL only
coverage_off -file "dv/*"
coverage_off -file "rtl/models/*"
