`verilator_config

// Count lines and branches of the RTL only. Covergroups and cover properties
// of the testbench keep their points.
coverage_off -file "dv/*"
coverage_off -file "*/dv/*"
coverage_off -file "*verilated_std.sv"
