[tasks]
prove

[options]
mode prove
depth 4
multiclock off
timeout 900

[engines]
smtbmc bitwuzla

[script]
read_slang mfl_tlb_pkg.sv mfl_tlb_shoot.sv mfl_tlb_shoot_mutant.sv mfl_tlb_shoot_miter.sv --top mfl_tlb_shoot_miter
prep -top mfl_tlb_shoot_miter
select -assert-count 2 t:$check r:FLAVOR=assert %i

[files]
mfl_tlb_pkg.sv
mfl_tlb_shoot.sv
mfl_tlb_shoot_mutant.sv
mfl_tlb_shoot_miter.sv
