`verilator_config

// The package carries both build sets and constants for every unit, so each
// build leaves some of them unused.
lint_off -rule UNUSEDPARAM -file "*/mfl_pkg.sv"

// The SQ's committed-empty status is read by its unit testbench. The sequencer
// waits for its own entry to reach the SQ head instead, which implies it.
lint_off -rule UNUSEDSIGNAL -file "*/mfl_lsu.sv" -match "*'sq_committed_empty'*"

// The store-set hash folds PC[20:1]. PC[0] is always zero and the bits above
// 20 are left out of the index on purpose.
lint_off -rule UNUSEDSIGNAL -file "*/mfl_pkg.sv" -match "*'pc'*"

// The translation package carries both build sets and the constants of every
// unit of the block, so each build and each unit leaves some of them unused.
lint_off -rule UNUSEDPARAM -file "*/mfl_tlb_pkg.sv"
