`verilator_config
// line and toggle coverage count the RTL only; the testbench keeps its covergroups
coverage_off -file "*dv/tb/*"
coverage_off -file "*dv/macros/*"
