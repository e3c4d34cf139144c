// Invalidation sequencer against a copy, with remote INVALs alike but for a VMID without its valid bit.
module mfl_tlb_shoot_miter
  import mfl_tlb_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic                             i_fence_valid,
    input tlb_fence_kind_e                  i_fence_kind,
    input logic                             i_fence_addr_valid,
    input logic            [  TLB_XLEN-1:0] i_fence_addr,
    input logic                             i_fence_asid_valid,
    input logic            [TLB_ASID_W-1:0] i_fence_asid,
    input logic                             i_fence_vmid_valid,
    input logic            [TLB_VMID_W-1:0] i_fence_vmid,
    input logic                             i_fence_broadcast,
    input logic                             i_drain_done,
    input logic                             i_l2_idle,
    input logic                             i_l2_done,
    input logic                             i_bcast_ready,
    input logic                             i_sync_home,
    input logic                             i_inval_valid,
    input tlb_fence_t                       i_inval,
    input tlb_fence_t                       i_inval_copy
);

  // A fence's VMID counts only with its valid bit.
  function automatic logic fence_alike(tlb_fence_t a, tlb_fence_t b);
    if (!a.vmid_valid) begin
      a.vmid = '0;
      b.vmid = '0;
    end
    return a == b;
  endfunction

  // ORIGINAL AND COPY
  logic       o_fence_ready;
  logic       o_fence_ready_mutant;
  logic       o_fence_done;
  logic       o_fence_done_mutant;
  logic       o_drain_req;
  logic       o_drain_req_mutant;
  logic       o_stop;
  logic       o_stop_mutant;
  logic       o_mark;
  logic       o_mark_mutant;
  logic       o_apply;
  logic       o_apply_mutant;
  tlb_fence_t o_fence;
  tlb_fence_t o_fence_mutant;
  logic       o_bcast_valid;
  logic       o_bcast_valid_mutant;
  tlb_fence_t o_bcast;
  tlb_fence_t o_bcast_mutant;
  logic       o_inval_ready;
  logic       o_inval_ready_mutant;
  logic       o_inval_done;
  logic       o_inval_done_mutant;

  mfl_tlb_shoot u_shoot (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_fence_valid     (i_fence_valid),
      .o_fence_ready     (o_fence_ready),
      .i_fence_kind      (i_fence_kind),
      .i_fence_addr_valid(i_fence_addr_valid),
      .i_fence_addr      (i_fence_addr),
      .i_fence_asid_valid(i_fence_asid_valid),
      .i_fence_asid      (i_fence_asid),
      .i_fence_vmid_valid(i_fence_vmid_valid),
      .i_fence_vmid      (i_fence_vmid),
      .i_fence_broadcast (i_fence_broadcast),
      .o_fence_done      (o_fence_done),
      .o_drain_req       (o_drain_req),
      .i_drain_done      (i_drain_done),
      .o_stop            (o_stop),
      .o_mark            (o_mark),
      .i_l2_idle         (i_l2_idle),
      .o_apply           (o_apply),
      .o_fence           (o_fence),
      .i_l2_done         (i_l2_done),
      .o_bcast_valid     (o_bcast_valid),
      .i_bcast_ready     (i_bcast_ready),
      .o_bcast           (o_bcast),
      .i_sync_home       (i_sync_home),
      .i_inval_valid     (i_inval_valid),
      .o_inval_ready     (o_inval_ready),
      .i_inval           (i_inval),
      .o_inval_done      (o_inval_done)
  );

  mfl_tlb_shoot_mutant u_shoot_mutant (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_fence_valid     (i_fence_valid),
      .o_fence_ready     (o_fence_ready_mutant),
      .i_fence_kind      (i_fence_kind),
      .i_fence_addr_valid(i_fence_addr_valid),
      .i_fence_addr      (i_fence_addr),
      .i_fence_asid_valid(i_fence_asid_valid),
      .i_fence_asid      (i_fence_asid),
      .i_fence_vmid_valid(i_fence_vmid_valid),
      .i_fence_vmid      (i_fence_vmid),
      .i_fence_broadcast (i_fence_broadcast),
      .o_fence_done      (o_fence_done_mutant),
      .o_drain_req       (o_drain_req_mutant),
      .i_drain_done      (i_drain_done),
      .o_stop            (o_stop_mutant),
      .o_mark            (o_mark_mutant),
      .i_l2_idle         (i_l2_idle),
      .o_apply           (o_apply_mutant),
      .o_fence           (o_fence_mutant),
      .i_l2_done         (i_l2_done),
      .o_bcast_valid     (o_bcast_valid_mutant),
      .i_bcast_ready     (i_bcast_ready),
      .o_bcast           (o_bcast_mutant),
      .i_sync_home       (i_sync_home),
      .i_inval_valid     (i_inval_valid),
      .o_inval_ready     (o_inval_ready_mutant),
      .i_inval           (i_inval_copy),
      .o_inval_done      (o_inval_done_mutant)
  );

  // STATE ALIKE
  logic state_alike;
  logic outputs_alike;

  assign state_alike =
      u_shoot.seq_r == u_shoot_mutant.seq_r &&
      u_shoot.remote_r == u_shoot_mutant.remote_r &&
      fence_alike(
      u_shoot.fence_r, u_shoot_mutant.fence_r
  ) && u_shoot.own_r == u_shoot_mutant.own_r && u_shoot.own_local_r == u_shoot_mutant.own_local_r &&
      u_shoot.bcast_wait_r == u_shoot_mutant.bcast_wait_r && fence_alike(
      u_shoot.bcast_r, u_shoot_mutant.bcast_r
  ) && u_shoot.own_ring_r == u_shoot_mutant.own_ring_r && u_shoot.home_r == u_shoot_mutant.home_r &&
      u_shoot.turn_remote_r == u_shoot_mutant.turn_remote_r &&
      u_shoot.done_r == u_shoot_mutant.done_r;

  // The fence to the L1s, the L2 and the walker is compared in every cycle,
  // because the walker reads it at a walk start as well as at a mark.
  assign outputs_alike =
      o_fence_ready == o_fence_ready_mutant &&
      o_fence_done == o_fence_done_mutant &&
      o_drain_req == o_drain_req_mutant &&
      o_stop == o_stop_mutant &&
      o_mark == o_mark_mutant &&
      o_apply == o_apply_mutant &&
      fence_alike(
      o_fence, o_fence_mutant
  ) && o_bcast_valid == o_bcast_valid_mutant && fence_alike(
      o_bcast, o_bcast_mutant
  ) && o_inval_ready == o_inval_ready_mutant && o_inval_done == o_inval_done_mutant;

  // INPUTS ALIKE
  always_comb begin
    assume (!i_inval_valid || fence_alike(i_inval, i_inval_copy));
  end

  // FORMAL RESET
  // Both copies power up alike and are reset in the first cycle.
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  always_comb begin
    if (!started_r) begin
      assume (!i_rst_n);
      assume (state_alike);
    end
  end

  // ASSERTIONS
  a_state_alike :
  assert property (@(posedge i_clk) !started_r || state_alike);

  a_outputs_alike :
  assert property (@(posedge i_clk) !started_r || outputs_alike);

endmodule
