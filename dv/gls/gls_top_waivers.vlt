`verilator_config

// Unit libraries of the netlist
// The wrapper of a unit library makes each output depend on every input, so
// the handshakes between units look like combinational loops. They are false
// loops, because the RTL has none, and settle in a few passes.
lint_off -rule UNOPTFLAT -file "*/split/top.v"
lint_off -rule UNOPTFLAT -file "*/lib/*/gls_*.sv"
