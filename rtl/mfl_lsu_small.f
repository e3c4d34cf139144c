+define+MFL_BUILD_SMALL
rtl/mfl_pkg.sv
rtl/mfl_ram_1r1w.sv
rtl/mfl_ram_1rw.sv
rtl/mfl_alloc.sv
rtl/mfl_store_set.sv
rtl/mfl_lq_age_pick.sv
rtl/mfl_lq_hold.sv
rtl/mfl_lq_miss.sv
rtl/mfl_lq_order.sv
rtl/mfl_load_queue.sv
rtl/mfl_load_pipe.sv
rtl/mfl_store_pipe.sv
rtl/mfl_store_forward.sv
rtl/mfl_store_queue.sv
rtl/mfl_store_buffer.sv
rtl/mfl_amo_alu.sv
rtl/mfl_l1d_arrays.sv
rtl/mfl_mshr.sv
rtl/mfl_l1d_state.sv
rtl/mfl_l1d_decide.sv
rtl/mfl_l1d_probe.sv
rtl/mfl_l1d_ack.sv
rtl/mfl_l1d_atom.sv
rtl/mfl_l1d_ctrl.sv
rtl/mfl_l1d.sv
rtl/mfl_atomic.sv
rtl/mfl_lsu.sv
