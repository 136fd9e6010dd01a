`verilator_config
// line coverage of the testbench itself is not wanted
coverage_off -file "dv/*"
