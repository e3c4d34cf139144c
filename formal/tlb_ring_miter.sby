# One stop of a one-node build, and a middle stop of four and of eight.
[tasks]
sync1 sync
sync4 sync
sync8 sync
vmid1 vmid
vmid4 vmid
vmid8 vmid

[options]
mode prove
depth 6
multiclock off
timeout 900

[engines]
smtbmc bitwuzla

[script]
sync1: read_slang -G VMID_FREE=0 -G NODES=1 -G NODE_ID=0 mfl_tlb_pkg.sv mfl_tlb_ring.sv mfl_tlb_ring_mutant.sv mfl_tlb_ring_miter.sv --top mfl_tlb_ring_miter
sync4: read_slang -G VMID_FREE=0 -G NODES=4 -G NODE_ID=1 mfl_tlb_pkg.sv mfl_tlb_ring.sv mfl_tlb_ring_mutant.sv mfl_tlb_ring_miter.sv --top mfl_tlb_ring_miter
sync8: read_slang -G VMID_FREE=0 -G NODES=8 -G NODE_ID=5 mfl_tlb_pkg.sv mfl_tlb_ring.sv mfl_tlb_ring_mutant.sv mfl_tlb_ring_miter.sv --top mfl_tlb_ring_miter
vmid1: read_slang -G VMID_FREE=1 -G NODES=1 -G NODE_ID=0 mfl_tlb_pkg.sv mfl_tlb_ring.sv mfl_tlb_ring_mutant.sv mfl_tlb_ring_miter.sv --top mfl_tlb_ring_miter
vmid4: read_slang -G VMID_FREE=1 -G NODES=4 -G NODE_ID=1 mfl_tlb_pkg.sv mfl_tlb_ring.sv mfl_tlb_ring_mutant.sv mfl_tlb_ring_miter.sv --top mfl_tlb_ring_miter
vmid8: read_slang -G VMID_FREE=1 -G NODES=8 -G NODE_ID=5 mfl_tlb_pkg.sv mfl_tlb_ring.sv mfl_tlb_ring_mutant.sv mfl_tlb_ring_miter.sv --top mfl_tlb_ring_miter
prep -top mfl_tlb_ring_miter
select -assert-count 2 t:$check r:FLAVOR=assert %i

[files]
mfl_tlb_pkg.sv
mfl_tlb_ring.sv
mfl_tlb_ring_mutant.sv
mfl_tlb_ring_miter.sv
