// Shootdown ring stop: forwarding, injection, INVAL queue and parked SYNCs.
module mfl_tlb_ring
  import mfl_tlb_pkg::*;
#(
    parameter  int NODES   = 4,
    parameter  int NODE_ID = 0,
    localparam int COUNT_W = $clog2(NODES + 1)
) (
    input logic i_clk,
    input logic i_ring_rst_n,
    input logic i_node_rst_n,

    // RING LINKS
    input  logic          i_ring_valid,
    output logic          o_ring_ready,
    input  tlb_ring_msg_t i_ring_msg,
    output logic          o_ring_valid,
    input  logic          i_ring_ready,
    output tlb_ring_msg_t o_ring_msg,

    // OWN BROADCAST
    input  logic       i_bcast_valid,
    output logic       o_bcast_ready,
    input  tlb_fence_t i_bcast,
    output logic       o_sync_home,

    // REMOTE INVALS
    output logic       o_inval_valid,
    input  logic       i_inval_ready,
    output tlb_fence_t o_inval,
    input  logic       i_inval_done
);

  localparam int BUFFER = 3;  // more than two messages per node, so the ring never fills
  localparam int BUFFER_W = $clog2(BUFFER + 1);

  typedef enum logic [1:0] {
    INJECT_NONE  = 2'd0,
    INJECT_INVAL = 2'd1,
    INJECT_SYNC  = 2'd2
  } inject_e;

  // STATE
  tlb_ring_msg_t [BUFFER-1:0] buffer_r;
  logic [BUFFER_W-1:0] buffer_count_r;
  inject_e inject_r;
  logic busy_r;
  tlb_fence_t bcast_r;
  tlb_fence_t [NODES-1:0] queue_r;
  logic [COUNT_W-1:0] queue_count_r;
  logic in_service_r;
  logic [NODES-1:0] parked_r;
  logic [NODES-1:0][COUNT_W-1:0] wait_r;
  logic turn_local_r;

  tlb_ring_msg_t [BUFFER-1:0] buffer_nxt;
  logic [BUFFER_W-1:0] buffer_count_nxt;
  inject_e inject_nxt;
  logic busy_nxt;
  tlb_fence_t bcast_nxt;
  tlb_fence_t [NODES-1:0] queue_nxt;
  logic [COUNT_W-1:0] queue_count_nxt;
  logic in_service_nxt;
  logic [NODES-1:0] parked_nxt;
  logic [NODES-1:0][COUNT_W-1:0] wait_nxt;
  logic turn_local_nxt;

  // INPUT DECODE
  logic in_own;
  logic in_inval;
  logic in_forward;
  logic in_park;

  assign in_own = i_ring_msg.origin == TLB_NODE_W'(NODE_ID);
  assign in_inval = i_ring_msg.kind == RING_INVAL;
  assign in_forward = !in_own && (in_inval || !i_node_rst_n);
  assign in_park = !in_own && !in_inval && i_node_rst_n;

  // LOCAL SOURCES
  logic [NODES-1:0] release_pick;
  logic release_any;
  logic local_valid;
  tlb_ring_msg_t local_msg;

  always_comb begin
    release_pick = '0;
    for (int o = NODES - 1; o >= 0; o--) begin
      if (parked_r[o] && wait_r[o] == '0) begin
        release_pick = '0;
        release_pick[o] = 1'b1;
      end
    end
  end

  assign release_any = |release_pick;
  assign local_valid = inject_r != INJECT_NONE || release_any;

  always_comb begin
    local_msg = '0;
    if (inject_r == INJECT_INVAL) begin
      local_msg.kind   = RING_INVAL;
      local_msg.origin = TLB_NODE_W'(NODE_ID);
      local_msg.fence  = bcast_r;
    end else if (inject_r == INJECT_SYNC) begin
      local_msg.kind   = RING_SYNC;
      local_msg.origin = TLB_NODE_W'(NODE_ID);
    end else begin
      local_msg.kind = RING_SYNC;
      for (int o = 0; o < NODES; o++) begin
        if (release_pick[o]) begin
          local_msg.origin = TLB_NODE_W'(o);
        end
      end
    end
  end

  // ARBITRATION
  // Through traffic and local messages alternate when both wait, so an
  // injection waits behind at most one forwarded message.
  logic space;
  logic through_grant;
  logic local_push;
  logic in_take;
  logic through_push;

  assign space = buffer_count_r < BUFFER_W'(BUFFER);
  assign through_grant = space && !(local_valid && turn_local_r);
  assign o_ring_ready = i_ring_rst_n && (!in_forward || through_grant);
  assign in_take = i_ring_valid && o_ring_ready;
  assign through_push = in_take && in_forward;
  assign local_push = i_ring_rst_n && space && local_valid && !through_push;

  // OUTPUT BUFFER
  logic out_pop;

  assign o_ring_valid = i_ring_rst_n && buffer_count_r != '0;
  assign o_ring_msg = buffer_r[0];
  assign out_pop = o_ring_valid && i_ring_ready;

  always_comb begin
    logic [BUFFER_W-1:0] slot;
    buffer_nxt = buffer_r;
    buffer_count_nxt = buffer_count_r;
    if (out_pop) begin
      for (int i = 0; i < BUFFER - 1; i++) begin
        buffer_nxt[i] = buffer_r[i+1];
      end
      buffer_count_nxt = buffer_count_r - 1'b1;
    end
    slot = buffer_count_nxt;
    if (through_push || local_push) begin
      for (int i = 0; i < BUFFER; i++) begin
        if (BUFFER_W'(i) == slot) begin
          buffer_nxt[i] = through_push ? i_ring_msg : local_msg;
        end
      end
      buffer_count_nxt = buffer_count_nxt + 1'b1;
    end
  end

  always_comb begin
    turn_local_nxt = turn_local_r;
    if (local_push) begin
      turn_local_nxt = 1'b0;
    end else if (through_push && local_valid) begin
      turn_local_nxt = 1'b1;
    end
  end

  // OWN BROADCAST
  logic bcast_take;
  logic own_sync_in;

  assign o_bcast_ready = i_ring_rst_n && i_node_rst_n && !busy_r;
  assign bcast_take = i_bcast_valid && o_bcast_ready;
  assign own_sync_in = in_take && in_own && !in_inval;
  assign o_sync_home = own_sync_in && i_node_rst_n;

  always_comb begin
    inject_nxt = inject_r;
    busy_nxt   = busy_r;
    bcast_nxt  = bcast_r;
    if (bcast_take) begin
      inject_nxt = INJECT_INVAL;
      busy_nxt   = 1'b1;
      bcast_nxt  = i_bcast;
    end else if (local_push && inject_r == INJECT_INVAL) begin
      inject_nxt = INJECT_SYNC;
    end else if (local_push && inject_r == INJECT_SYNC) begin
      inject_nxt = INJECT_NONE;
    end
    if (own_sync_in) begin
      busy_nxt = 1'b0;
    end
  end

  // INVAL QUEUE
  logic queue_push;
  logic queue_pop;

  assign o_inval_valid = queue_count_r != '0 && i_node_rst_n;
  assign o_inval = queue_r[0];
  assign queue_pop = o_inval_valid && i_inval_ready;
  assign queue_push = in_take && !in_own && in_inval && i_node_rst_n;

  always_comb begin
    logic [COUNT_W-1:0] slot;
    queue_nxt = queue_r;
    queue_count_nxt = queue_count_r;
    if (queue_pop) begin
      for (int i = 0; i < NODES - 1; i++) begin
        queue_nxt[i] = queue_r[i+1];
      end
      queue_count_nxt = queue_count_r - 1'b1;
    end
    slot = queue_count_nxt;
    if (queue_push) begin
      for (int i = 0; i < NODES; i++) begin
        if (COUNT_W'(i) == slot) begin
          queue_nxt[i] = i_ring_msg.fence;
        end
      end
      queue_count_nxt = queue_count_nxt + 1'b1;
    end
    if (!i_node_rst_n) begin
      queue_count_nxt = '0;
    end
  end

  always_comb begin
    in_service_nxt = in_service_r;
    if (queue_pop) begin
      in_service_nxt = 1'b1;
    end else if (i_inval_done) begin
      in_service_nxt = 1'b0;
    end
    if (!i_node_rst_n) begin
      in_service_nxt = 1'b0;
    end
  end

  // PARKED SYNCS
  // A SYNC waits for every INVAL queued or in service when it arrives, and
  // an INVAL ends with its drain. INVALs leave the queue in order, so a count
  // per slot is enough.
  logic [COUNT_W-1:0] outstanding;
  logic done_counted;

  assign done_counted = i_inval_done && in_service_r;
  assign outstanding  = queue_count_r + COUNT_W'(in_service_r) - COUNT_W'(done_counted);

  always_comb begin
    parked_nxt = parked_r & ~(local_push && inject_r == INJECT_NONE ? release_pick : '0);
    wait_nxt   = wait_r;
    for (int o = 0; o < NODES; o++) begin
      if (done_counted && wait_r[o] != '0) begin
        wait_nxt[o] = wait_r[o] - 1'b1;
      end
      if (in_take && in_park && i_ring_msg.origin == TLB_NODE_W'(o)) begin
        parked_nxt[o] = 1'b1;
        wait_nxt[o]   = outstanding;
      end
      if (!i_node_rst_n) begin
        wait_nxt[o] = '0;
      end
    end
  end

  // REGISTERS
  always_ff @(posedge i_clk) begin
    if (!i_ring_rst_n) begin
      buffer_count_r <= '0;
      inject_r <= INJECT_NONE;
      busy_r <= 1'b0;
      queue_count_r <= '0;
      in_service_r <= 1'b0;
      parked_r <= '0;
      wait_r <= '0;
      turn_local_r <= 1'b0;
    end else begin
      buffer_count_r <= buffer_count_nxt;
      inject_r <= inject_nxt;
      busy_r <= busy_nxt;
      queue_count_r <= queue_count_nxt;
      in_service_r <= in_service_nxt;
      parked_r <= parked_nxt;
      wait_r <= wait_nxt;
      turn_local_r <= turn_local_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    buffer_r <= buffer_nxt;
    bcast_r  <= bcast_nxt;
    queue_r  <= queue_nxt;
  end

  // ASSERTIONS
  a_ring_held :
  assert property (@(posedge i_clk) disable iff (!i_ring_rst_n)
      o_ring_valid && !i_ring_ready |=> o_ring_valid && $stable(
      o_ring_msg
  ));

  a_queue_room :
  assert property (@(posedge i_clk) disable iff (!i_ring_rst_n)
      queue_push |-> queue_count_r < COUNT_W'(NODES) || queue_pop);

  a_one_sync_per_origin :
  assert property (@(posedge i_clk) disable iff (!i_ring_rst_n)
      in_take && in_park |-> (parked_r & (NODES'(1) << i_ring_msg.origin)) == '0);

  a_never_parks_own :
  assert property (@(posedge i_clk) disable iff (!i_ring_rst_n) !parked_r[NODE_ID]);

  a_own_message_while_busy :
  assert property (@(posedge i_clk) disable iff (!i_ring_rst_n) in_take && in_own |-> busy_r);

  a_done_in_service :
  assert property (@(posedge i_clk) disable iff (!i_ring_rst_n || !i_node_rst_n)
      i_inval_done |-> in_service_r);

  for (genvar o = 0; o < NODES; o++) begin : g_slot_checks
    a_wait_bound :
    assert property (@(posedge i_clk) disable iff (!i_ring_rst_n)
        wait_r[o] <= queue_count_r + COUNT_W'(in_service_r));

    a_wait_parked :
    assert property (@(posedge i_clk) disable iff (!i_ring_rst_n) !parked_r[o] |-> wait_r[o] == '0);
  end

  a_inject_busy :
  assert property (@(posedge i_clk) disable iff (!i_ring_rst_n) inject_r != INJECT_NONE |-> busy_r);

  a_origin_in_ring :
  assert property (@(posedge i_clk) disable iff (!i_ring_rst_n)
      i_ring_valid |-> 32'(i_ring_msg.origin) < NODES);

endmodule
