// Ring stop against a copy, on inputs alike in every field a ring stop reads.
module mfl_tlb_ring_miter
  import mfl_tlb_pkg::*;
#(
    parameter  int NODES     = 4,
    parameter  int NODE_ID   = 1,
    parameter  bit VMID_FREE = 1'b0,              // a VMID without its valid bit may differ too
    localparam int BUFFER    = 3,
    localparam int COUNT_W   = $clog2(NODES + 1)
) (
    input logic i_clk,
    input logic i_ring_rst_n,
    input logic i_node_rst_n,

    input logic          i_ring_valid,
    input tlb_ring_msg_t i_ring_msg,
    input tlb_ring_msg_t i_ring_msg_copy,
    input logic          i_ring_ready,
    input logic          i_ring_ready_copy,
    input logic          i_bcast_valid,
    input tlb_fence_t    i_bcast,
    input tlb_fence_t    i_bcast_copy,
    input logic          i_inval_ready,
    input logic          i_inval_done
);

  // MEANING OF A MESSAGE
  // A SYNC carries its kind and origin only, and a fence's VMID counts only
  // with its valid bit when VMID_FREE is set.
  function automatic logic fence_alike(tlb_fence_t a, tlb_fence_t b);
    if (VMID_FREE && !a.vmid_valid) begin
      a.vmid = '0;
      b.vmid = '0;
    end
    return a == b;
  endfunction

  function automatic logic msg_alike(tlb_ring_msg_t a, tlb_ring_msg_t b);
    return a.kind == b.kind && a.origin == b.origin &&
        (a.kind == RING_SYNC || fence_alike(a.fence, b.fence));
  endfunction

  // ORIGINAL AND COPY
  logic          o_ring_ready;
  logic          o_ring_ready_mutant;
  logic          o_ring_valid;
  logic          o_ring_valid_mutant;
  tlb_ring_msg_t o_ring_msg;
  tlb_ring_msg_t o_ring_msg_mutant;
  logic          o_bcast_ready;
  logic          o_bcast_ready_mutant;
  logic          o_sync_home;
  logic          o_sync_home_mutant;
  logic          o_inval_valid;
  logic          o_inval_valid_mutant;
  tlb_fence_t    o_inval;
  tlb_fence_t    o_inval_mutant;

  mfl_tlb_ring #(
      .NODES  (NODES),
      .NODE_ID(NODE_ID)
  ) u_ring (
      .i_clk        (i_clk),
      .i_ring_rst_n (i_ring_rst_n),
      .i_node_rst_n (i_node_rst_n),
      .i_ring_valid (i_ring_valid),
      .o_ring_ready (o_ring_ready),
      .i_ring_msg   (i_ring_msg),
      .o_ring_valid (o_ring_valid),
      .i_ring_ready (i_ring_ready),
      .o_ring_msg   (o_ring_msg),
      .i_bcast_valid(i_bcast_valid),
      .o_bcast_ready(o_bcast_ready),
      .i_bcast      (i_bcast),
      .o_sync_home  (o_sync_home),
      .o_inval_valid(o_inval_valid),
      .i_inval_ready(i_inval_ready),
      .o_inval      (o_inval),
      .i_inval_done (i_inval_done)
  );

  mfl_tlb_ring_mutant #(
      .NODES  (NODES),
      .NODE_ID(NODE_ID)
  ) u_ring_mutant (
      .i_clk        (i_clk),
      .i_ring_rst_n (i_ring_rst_n),
      .i_node_rst_n (i_node_rst_n),
      .i_ring_valid (i_ring_valid),
      .o_ring_ready (o_ring_ready_mutant),
      .i_ring_msg   (i_ring_msg_copy),
      .o_ring_valid (o_ring_valid_mutant),
      .i_ring_ready (i_ring_ready_copy),
      .o_ring_msg   (o_ring_msg_mutant),
      .i_bcast_valid(i_bcast_valid),
      .o_bcast_ready(o_bcast_ready_mutant),
      .i_bcast      (i_bcast_copy),
      .o_sync_home  (o_sync_home_mutant),
      .o_inval_valid(o_inval_valid_mutant),
      .i_inval_ready(i_inval_ready),
      .o_inval      (o_inval_mutant),
      .i_inval_done (i_inval_done)
  );

  // STATE ALIKE
  // Buffer and queue slots are compared only below their counts, and the
  // broadcast register only while its INVAL waits to be injected. The unused
  // fourth injection state would send a SYNC with no origin set, so the
  // invariant includes that it is never reached.
  logic buffers_alike;
  logic queues_alike;
  logic state_alike;
  logic outputs_alike;

  always_comb begin
    buffers_alike = 1'b1;
    for (int i = 0; i < BUFFER; i++) begin
      if (i < int'(u_ring.buffer_count_r) && !msg_alike(
              u_ring.buffer_r[i], u_ring_mutant.buffer_r[i]
          )) begin
        buffers_alike = 1'b0;
      end
    end
    queues_alike = 1'b1;
    for (int i = 0; i < NODES; i++) begin
      if (i < int'(u_ring.queue_count_r) && !fence_alike(
              u_ring.queue_r[i], u_ring_mutant.queue_r[i]
          )) begin
        queues_alike = 1'b0;
      end
    end
  end

  assign state_alike =
      u_ring.buffer_count_r == u_ring_mutant.buffer_count_r &&
      buffers_alike &&
      u_ring.inject_r == u_ring_mutant.inject_r &&
      u_ring.inject_r != 2'd3 &&
      u_ring.busy_r == u_ring_mutant.busy_r &&
      (u_ring.inject_r != 2'd1 || fence_alike(
      u_ring.bcast_r, u_ring_mutant.bcast_r
  )) && u_ring.queue_count_r == u_ring_mutant.queue_count_r && queues_alike &&
      u_ring.in_service_r == u_ring_mutant.in_service_r && u_ring.parked_r == u_ring_mutant.parked_r
      && u_ring.wait_r == u_ring_mutant.wait_r && u_ring.turn_local_r == u_ring_mutant.turn_local_r;

  // Messages and fences are read only with their valid bits, and so is the
  // ready of a link.
  assign outputs_alike =
      (!i_ring_valid || o_ring_ready == o_ring_ready_mutant) &&
      o_ring_valid == o_ring_valid_mutant &&
      (!o_ring_valid || msg_alike(
      o_ring_msg, o_ring_msg_mutant
  )) && o_bcast_ready == o_bcast_ready_mutant && o_sync_home == o_sync_home_mutant &&
      o_inval_valid == o_inval_valid_mutant && (!o_inval_valid || fence_alike(
      o_inval, o_inval_mutant
  ));

  // INPUTS ALIKE
  // Each copy has its own message, broadcast and ready inputs, alike while
  // their valid bits are set.
  always_comb begin
    assume (!i_ring_valid || msg_alike(i_ring_msg, i_ring_msg_copy));
    assume (!i_bcast_valid || fence_alike(i_bcast, i_bcast_copy));
    assume (!o_ring_valid || i_ring_ready == i_ring_ready_copy);
  end

  // FORMAL RESET
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  always_comb begin
    if (!started_r) begin
      assume (!i_ring_rst_n);
    end
  end

  // ASSERTIONS
  // Checked from the cycle after the first reset
  a_state_alike :
  assert property (@(posedge i_clk) !started_r || state_alike);

  a_outputs_alike :
  assert property (@(posedge i_clk) !started_r || outputs_alike);

endmodule
