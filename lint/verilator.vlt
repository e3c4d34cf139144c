`verilator_config

// The package carries both build sets and constants for every unit, so each
// build leaves some of them unused.
lint_off -rule UNUSEDPARAM -file "*/mfl_pkg.sv"
