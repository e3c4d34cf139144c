[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 40
multiclock off
timeout 900

[engines]
prove: abc pdr
cover: smtbmc bitwuzla

[script]
read_slang -DFORMAL mfl_tlb_pkg.sv mfl_tlb_ring.sv mfl_tlb_ring_check.sv --top mfl_tlb_ring_check
prep -top mfl_tlb_ring_check
select -assert-count 6 t:$check r:FLAVOR=assert %i

[files]
../build/formal/rtl/mfl_tlb_pkg.sv
../build/formal/rtl/mfl_tlb_ring.sv
mfl_tlb_ring_check.sv
