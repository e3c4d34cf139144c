`verilator_config

// The package carries both build sets and constants for every unit, so each
// build leaves some of them unused.
lint_off -rule UNUSEDPARAM -file "*/mfl_pkg.sv"

// Top-level inputs and status of features not built yet: the FENCE, AMO, LR
// and SC sequencer (AMO function and destination, ROB head, committed-empty
// and store-buffer-empty status).
lint_off -rule UNUSEDSIGNAL -file "*/mfl_lsu.sv" -match "*'i_sta_issue_amo_func'*"
lint_off -rule UNUSEDSIGNAL -file "*/mfl_lsu.sv" -match "*'i_sta_issue_dest'*"
lint_off -rule UNUSEDSIGNAL -file "*/mfl_lsu.sv" -match "*'i_rob_head_valid'*"
lint_off -rule UNUSEDSIGNAL -file "*/mfl_lsu.sv" -match "*'i_rob_head_rob_id'*"
lint_off -rule UNUSEDSIGNAL -file "*/mfl_lsu.sv" -match "*'sq_committed_empty'*"
lint_off -rule UNUSEDSIGNAL -file "*/mfl_lsu.sv" -match "*'csb_empty'*"

// The store-set hash folds PC[20:1]. PC[0] is always zero and the bits above
// 20 are left out of the index on purpose.
lint_off -rule UNUSEDSIGNAL -file "*/mfl_pkg.sv" -match "*'pc'*"
