[tasks]
prove

[options]
prove: mode prove
prove: depth 3
multiclock off
timeout 1800

[engines]
smtbmc bitwuzla

[script]
read_slang mfl_pkg.sv mfl_store_forward.sv mfl_store_queue.sv mfl_store_queue_mutant.sv mfl_sq_driver.sv mfl_sq_state_check.sv mfl_sq_reset_miter.sv --top mfl_sq_reset_miter
prep -top mfl_sq_reset_miter

[files]
mfl_pkg.sv
mfl_store_forward.sv
mfl_store_queue.sv
mfl_store_queue_mutant.sv
mfl_sq_driver.sv
mfl_sq_state_check.sv
mfl_sq_reset_miter.sv
