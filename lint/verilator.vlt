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

// htval holds a guest physical address shifted right by two, so the two low
// bits of the DTLB's GPA are never used.
lint_off -rule UNUSEDSIGNAL -file "*/mfl_load_pipe.sv" -match "*'i_tlb_resp_gpa'*"
lint_off -rule UNUSEDSIGNAL -file "*/mfl_store_pipe.sv" -match "*'i_tlb_resp_gpa'*"
