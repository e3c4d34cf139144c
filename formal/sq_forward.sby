[tasks]
bmc
cover
prove

[options]
bmc: mode bmc
bmc: depth 13
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 12
multiclock off
timeout 480

[engines]
smtbmc bitwuzla

[script]
read_slang -DFORMAL mfl_pkg.sv mfl_store_forward.sv mfl_store_queue.sv mfl_sq_driver.sv mfl_sq_state_check.sv mfl_sq_forward_check.sv --top mfl_sq_forward_check
prep -top mfl_sq_forward_check

[files]
../build/formal/rtl/mfl_pkg.sv
../build/formal/rtl/mfl_store_forward.sv
../build/formal/rtl/mfl_store_queue.sv
mfl_sq_driver.sv
mfl_sq_state_check.sv
mfl_sq_forward_check.sv
