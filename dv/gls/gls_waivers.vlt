`verilator_config

// Platform cell models
// Their specify blocks carry zero delays and timing checks, which the
// functional simulation of the netlist does not use.
lint_off -rule SPECIFYIGN -file "*/asap7sc7p5t_*.v"
