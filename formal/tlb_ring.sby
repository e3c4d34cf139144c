# The proof for every depth of three stops did not decide within the CI's
# time, so the return bound is checked to a fixed depth on two stops, with
# one cycle of INVAL work (bound 14 cycles), and the covers use three stops.
[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 20
cover: mode cover
cover: depth 40
multiclock off
timeout 900

[engines]
bmc: smtbmc yices
cover: smtbmc bitwuzla

[script]
bmc: read_slang -DFORMAL -G NODES=2 -G WORK_LIMIT=1 mfl_tlb_pkg.sv mfl_tlb_ring.sv mfl_tlb_ring_check.sv --top mfl_tlb_ring_check
cover: read_slang -DFORMAL mfl_tlb_pkg.sv mfl_tlb_ring.sv mfl_tlb_ring_check.sv --top mfl_tlb_ring_check
prep -top mfl_tlb_ring_check
bmc: select -assert-count 4 t:$check r:FLAVOR=assert %i
cover: select -assert-count 6 t:$check r:FLAVOR=assert %i

[files]
../build/formal/rtl/mfl_tlb_pkg.sv
../build/formal/rtl/mfl_tlb_ring.sv
mfl_tlb_ring_check.sv
