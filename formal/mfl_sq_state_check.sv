// Store-queue state against the driver's shadow, as invariants for the induction step.
module mfl_sq_state_check
  import mfl_pkg::*;
#(
    parameter int SQ_ENTRIES = 4
) (
    input logic i_clk
);

  // The checker is placed in a harness beside u_sq and u_driver, and reaches
  // both by upward name, so that no RTL port is added for formal.

  // POINTERS
  logic pointers_ok;

  assign pointers_ok = u_sq.head_r == u_driver.head_r && u_sq.tail_r == u_driver.tail_r &&
      u_sq.free_r == u_driver.o_shadow_free &&
      u_sq.sta_retire_ptr_r == u_driver.sta_retire_ptr_r &&
      u_sq.sta_last_ptr_r == u_driver.sta_retire_ptr_r - 1'b1;

  // ENTRIES
  logic status_ok;
  logic owner_ok;
  logic address_ok;
  logic data_ok;

  always_comb begin
    status_ok  = 1'b1;
    owner_ok   = 1'b1;
    address_ok = 1'b1;
    data_ok    = 1'b1;
    for (int entry = 0; entry < SQ_ENTRIES; entry++) begin
      logic [DWORD_OFFSET_W-1:0] low_lane;
      low_lane = '0;
      for (int lane = DWORD_BYTES - 1; lane >= 0; lane--) begin
        if (u_driver.mask_r[entry][lane]) begin
          low_lane = DWORD_OFFSET_W'(lane);
        end
      end

      if (u_sq.valid_r[entry] != u_driver.valid_r[entry] ||
          u_sq.addr_valid_r[entry] != u_driver.addr_valid_r[entry] ||
          u_sq.fault_r[entry] != u_driver.fault_r[entry] ||
          u_sq.data_valid_r[entry] != u_driver.data_valid_r[entry] ||
          u_sq.sta_retired_r[entry] != u_driver.sta_retired_r[entry] ||
          u_sq.std_retired_r[entry] != u_driver.std_retired_r[entry]) begin
        status_ok = 1'b0;
      end

      if (u_driver.valid_r[entry] && (u_sq.wrap_r[entry] != u_driver.wrap_r[entry] ||
          u_sq.kind_r[entry] != UOP_STA || !u_sq.std_alloc_r[entry] ||
          u_sq.sta_rob_id_r[entry] != u_driver.rob_id_r[entry] ||
          u_sq.std_rob_id_r[entry] != u_driver.rob_id_r[entry] + 1'b1)) begin
        owner_ok = 1'b0;
      end

      if (u_driver.addr_valid_r[entry] &&
          (u_sq.addr_r[entry][DWORD_ADDR_W-1:0] != u_driver.dword_r[entry] ||
           u_sq.mask_r[entry] != u_driver.mask_r[entry] ||
           u_sq.byte_offset_r[entry] != low_lane)) begin
        address_ok = 1'b0;
      end

      if (u_driver.data_valid_r[entry] && u_sq.data_r[entry] != u_driver.data_r[entry]) begin
        data_ok = 1'b0;
      end
    end
  end

  // ASSERTIONS
  // Head, tail, free count and retire pointers equal the shadow's
  a_sq_state_pointers :
  assert property (@(posedge i_clk) !u_driver.reset_seen_r || pointers_ok);

  // Valid, written, faulted and retired bits equal the shadow's
  a_sq_state_status :
  assert property (@(posedge i_clk) !u_driver.reset_seen_r || status_ok);

  // Live entries hold a store with the shadow's ROB ids and lap
  a_sq_state_owner :
  assert property (@(posedge i_clk) !u_driver.reset_seen_r || owner_ok);

  // Written addresses equal the shadow's
  a_sq_state_address :
  assert property (@(posedge i_clk) !u_driver.reset_seen_r || address_ok);

  // Written data equals the shadow's
  a_sq_state_data :
  assert property (@(posedge i_clk) !u_driver.reset_seen_r || data_ok);

endmodule
