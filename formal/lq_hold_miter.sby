[tasks]
prove

[options]
prove: mode prove
prove: depth 2
multiclock off
timeout 1800

[engines]
smtbmc bitwuzla

[script]
read_slang mfl_pkg.sv mfl_lq_age_pick.sv mfl_lq_hold.sv mfl_lq_hold_mutant.sv mfl_lq_miss.sv mfl_lq_order.sv mfl_load_queue.sv mfl_load_queue_mutant.sv mfl_lq_hold_miter.sv --top mfl_lq_hold_miter
prep -top mfl_lq_hold_miter

[files]
mfl_pkg.sv
mfl_lq_age_pick.sv
mfl_lq_hold.sv
mfl_lq_hold_mutant.sv
mfl_lq_miss.sv
mfl_lq_order.sv
mfl_load_queue.sv
mfl_load_queue_mutant.sv
mfl_lq_hold_miter.sv
