[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 40
cover: mode cover
cover: depth 24
multiclock off
timeout 1200

[engines]
smtbmc bitwuzla

[script]
read_slang -DFORMAL mfl_tlb_pkg.sv mfl_ram_1rw.sv mfl_tlb_l2_table.sv mfl_tlb_l2.sv mfl_tlb_mark_check.sv --top mfl_tlb_mark_check
prep -top mfl_tlb_mark_check

[files]
../build/formal/rtl/mfl_tlb_pkg.sv
../build/formal/rtl/mfl_ram_1rw.sv
../build/formal/rtl/mfl_tlb_l2_table.sv
../build/formal/rtl/mfl_tlb_l2.sv
mfl_tlb_mark_check.sv
