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

// The translation package carries both build sets and the constants of every
// unit of the block, so each build and each unit leaves some of them unused.
lint_off -rule UNUSEDPARAM -file "*/mfl_tlb_pkg.sv"

// The L1 reads the modes, ASIDs, VMID, privileges, SUM and MXR of the
// context. The table roots are for the walker.
lint_off -rule UNUSEDSIGNAL -file "*/mfl_tlb_l1.sv" -match "*'i_ctx'*"

// A fill releases misses whatever their access and privilege, so those tag
// fields of the fill's miss are not read.
lint_off -rule UNUSEDSIGNAL -file "*/mfl_tlb_l1.sv" -match "*'i_fill_miss'*"

// Functions of the L1 take whole entries and permission sets and read only
// the fields of their rule (the D bit is checked apart from the others).
lint_off -rule UNUSEDSIGNAL -file "*/mfl_tlb_l1.sv" -match "*function variable*"

// The page mask spans the VPN, and only the bits under the PPN are used to
// insert the page offset of a superpage.
lint_off -rule UNUSEDSIGNAL -file "*/mfl_tlb_l1.sv" -match "*'select_mask'*"

// A buffered fault's tag is compared, never answered.
lint_off -rule UNUSEDSIGNAL -file "*/mfl_tlb_l1.sv" -match "*'fault_chosen'*"

// hgatp bits 59:58 are reserved above the 14-bit VMID.
lint_off -rule UNUSEDSIGNAL -file "*/mfl_tlb.sv" -match "*'i_hgatp'*"

// The walker takes the privilege and V of a walk from its miss, so the
// privilege and V fields of the context are not read there.
lint_off -rule UNUSEDSIGNAL -file "*/mfl_tlb_walk.sv" -match "*'i_ctx'*"

// Functions of the L2 take whole entries, misses and page numbers and read
// only the fields of their rule.
lint_off -rule UNUSEDSIGNAL -file "*/mfl_tlb_l2*.sv" -match "*function variable*"

// Fences name whole pages. Bits 9:0 of the fence address are inside the page
// both for a VA and for a GPA shifted right by two.
lint_off -rule UNUSEDSIGNAL -file "*/mfl_tlb_shoot.sv" -match "*'i_fence_addr'*"

// The fence scope of a walk reads the page, regime, ASID and VMID of its miss.
// The access and privilege do not change what a fence removes.
lint_off -rule UNUSEDSIGNAL -file "*/mfl_tlb_pkg.sv" -match "*'miss'*"
