// Lint waivers
// Each waiver carries its reason on the line above it.

`verilator_config

// Packages hold constants for several modules, and each top uses only some of them
lint_off -rule UNUSEDPARAM -file "*_pkg.sv"
