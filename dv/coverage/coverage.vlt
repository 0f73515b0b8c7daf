`verilator_config
// Only the RTL is measured; the cover points of the testbench stay
coverage_off -file "dv/*"
