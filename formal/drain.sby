[tasks]
bmc
cover
prove_queue prove
prove_buffer prove
prove_pending prove
prove_watch prove
prove_result prove

[options]
bmc: mode bmc
bmc: depth 11
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 11
multiclock off
timeout 900

[engines]
smtbmc bitwuzla

[script]
read_slang -DFORMAL mfl_pkg.sv mfl_store_forward.sv mfl_store_queue.sv mfl_store_buffer.sv mfl_sq_driver.sv mfl_sq_state_check.sv mfl_drain_check.sv --top mfl_drain_check
prep -top mfl_drain_check
prove_queue: chformal -remove n:a_csb_* n:a_sent_byte n:a_l1_write_once_in_order n:a_no_store_lost n:a_search_newest_unwritten n:a_pending_stores
prove_queue: select -assert-count 12 t:$check r:FLAVOR=assert %i
prove_pending: chformal -remove n:a_csb_* n:a_sent_byte n:a_l1_write_once_in_order n:a_no_store_lost n:a_search_newest_unwritten
prove_pending: chformal -assert2assume n:u_driver.* n:u_state_check.* n:a_checking_after_reset n:a_store_numbers n:a_sq_pointers n:a_sq_drain_once
prove_pending: select -assert-count 1 t:$check r:FLAVOR=assert %i
prove_buffer: chformal -assert -remove t:$check n:a_csb_lines n:a_csb_send %u %d
prove_buffer: select -assert-count 2 t:$check r:FLAVOR=assert %i
prove_watch: chformal -remove n:a_csb_newest n:a_l1_write_once_in_order n:a_no_store_lost n:a_search_newest_unwritten
prove_watch: chformal -assert2assume n:u_driver.* n:u_state_check.* n:a_checking_after_reset n:a_store_numbers n:a_pending_stores n:a_sq_pointers n:a_sq_drain_once n:a_csb_lines n:a_csb_send
prove_watch: select -assert-count 2 t:$check r:FLAVOR=assert %i
prove_result: chformal -assert2assume n:u_driver.* n:u_state_check.* n:a_checking_after_reset n:a_store_numbers n:a_pending_stores n:a_sq_pointers n:a_sq_drain_once n:a_csb_lines n:a_csb_send n:a_csb_watched_bytes n:a_sent_byte
prove_result: select -assert-count 4 t:$check r:FLAVOR=assert %i

[files]
../build/formal/rtl/mfl_pkg.sv
../build/formal/rtl/mfl_store_forward.sv
../build/formal/rtl/mfl_store_queue.sv
../build/formal/rtl/mfl_store_buffer.sv
mfl_sq_driver.sv
mfl_sq_state_check.sv
mfl_drain_check.sv
