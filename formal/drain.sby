[tasks]
bmc
cover
prove

[options]
bmc: mode bmc
bmc: depth 11
prove: mode prove
cover: mode cover
cover: depth 11
multiclock off
timeout 480

[engines]
bmc: smtbmc bitwuzla
cover: smtbmc bitwuzla
prove: abc pdr

[script]
read_slang --ignore-assertions mfl_pkg.sv mfl_store_forward.sv mfl_store_queue.sv --top mfl_store_queue -G SQ_ENTRIES=4 -G LOAD_PIPES=1 -G LQ_ENTRIES=2
read_slang --ignore-assertions mfl_pkg.sv mfl_store_buffer.sv --top mfl_store_buffer -G CSB_ENTRIES=4 -G LOAD_PIPES=1 -G MSHRS=2
read_slang -DFORMAL -Wno-undefined-param-override mfl_pkg.sv mfl_sq_driver.sv mfl_drain_check.sv --top mfl_drain_check
prep -top mfl_drain_check
prove: flatten
prove: techmap
prove: opt -fast
prove: setundef -anyseq

[files]
../rtl/mfl_pkg.sv
../rtl/mfl_store_forward.sv
../rtl/mfl_store_queue.sv
../rtl/mfl_store_buffer.sv
mfl_sq_driver.sv
mfl_drain_check.sv
