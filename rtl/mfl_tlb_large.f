rtl/mfl_tlb_pkg.sv
rtl/mfl_ram_1rw.sv
rtl/mfl_tlb_pmp.sv
rtl/mfl_tlb_l1.sv
rtl/mfl_tlb_l2_table.sv
rtl/mfl_tlb_l2.sv
rtl/mfl_tlb_walk_cache.sv
rtl/mfl_tlb_walk_gtlb.sv
rtl/mfl_tlb_walk_split.sv
rtl/mfl_tlb_walk.sv
rtl/mfl_tlb_shoot.sv
rtl/mfl_tlb_ring.sv
rtl/mfl_tlb.sv
