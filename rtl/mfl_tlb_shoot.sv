// Invalidation sequencer for local fences and remote INVALs.
module mfl_tlb_shoot
  import mfl_tlb_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // FENCES FROM THE CORE
    input  logic                             i_fence_valid,
    output logic                             o_fence_ready,
    input  tlb_fence_kind_e                  i_fence_kind,
    input  logic                             i_fence_addr_valid,
    input  logic            [  TLB_XLEN-1:0] i_fence_addr,
    input  logic                             i_fence_asid_valid,
    input  logic            [TLB_ASID_W-1:0] i_fence_asid,
    input  logic                             i_fence_vmid_valid,
    input  logic            [TLB_VMID_W-1:0] i_fence_vmid,
    input  logic                             i_fence_broadcast,
    output logic                             o_fence_done,

    // DRAIN HANDSHAKE
    output logic o_drain_req,
    input  logic i_drain_done,

    // TO THE L1S, THE L2 AND THE WALKER
    output logic       o_stop,
    output logic       o_mark,
    input  logic       i_l2_idle,
    output logic       o_apply,
    output tlb_fence_t o_fence,
    input  logic       i_l2_done,

    // RING STOP
    output logic       o_bcast_valid,
    input  logic       i_bcast_ready,
    output tlb_fence_t o_bcast,
    input  logic       i_sync_home,
    input  logic       i_inval_valid,
    output logic       o_inval_ready,
    input  tlb_fence_t i_inval,
    output logic       o_inval_done
);

  typedef enum logic [2:0] {
    SEQ_IDLE  = 3'd0,
    SEQ_MARK  = 3'd1,  // stop and mark
    SEQ_EMPTY = 3'd2,  // wait for the L2 pipeline to empty
    SEQ_APPLY = 3'd3,
    SEQ_L2    = 3'd4,  // wait for the L2 invalidation
    SEQ_DRAIN = 3'd5   // remote INVAL only
  } seq_e;

  // OPERAND CONVERSION
  // HFENCE.GVMA takes the guest physical address shifted right by two, so its
  // page number starts at bit 10 of the operand.
  tlb_fence_t local_fence;

  always_comb begin
    local_fence = '0;
    local_fence.kind = i_fence_kind;
    local_fence.page_valid = i_fence_addr_valid;
    if (i_fence_kind == FENCE_HFENCE_GVMA) begin
      local_fence.page = i_fence_addr[TLB_PAGE_W+TLB_OFFSET_W-3:TLB_OFFSET_W-2];
      local_fence.vmid_valid = i_fence_vmid_valid;
      local_fence.vmid = i_fence_vmid;
    end else begin
      local_fence.page = i_fence_addr[TLB_PAGE_W+TLB_OFFSET_W-1:TLB_OFFSET_W];
      local_fence.asid_valid = i_fence_asid_valid;
      local_fence.asid = i_fence_asid;
      if (i_fence_kind == FENCE_HFENCE_VVMA) begin
        local_fence.vmid_valid = i_fence_vmid_valid;
        local_fence.vmid = i_fence_vmid;
      end
    end
    if (!i_fence_addr_valid) begin
      local_fence.page = '0;
    end
    if (!local_fence.asid_valid) begin
      local_fence.asid = '0;
    end
    if (!local_fence.vmid_valid) begin
      local_fence.vmid = '0;
    end
  end

  // STATE
  seq_e seq_r;
  seq_e seq_nxt;
  logic remote_r;  // the sequencer runs a remote INVAL
  logic remote_nxt;
  tlb_fence_t fence_r;
  tlb_fence_t fence_nxt;
  logic own_r;  // the core's fence is accepted and not done
  logic own_nxt;
  logic own_local_r;  // its local application is finished
  logic own_local_nxt;
  logic bcast_wait_r;  // its broadcast waits for the ring stop
  logic bcast_wait_nxt;
  tlb_fence_t bcast_r;  // its operands, kept while the sequencer runs remote INVALs
  tlb_fence_t bcast_nxt;
  logic own_ring_r;  // its broadcast is on the ring
  logic own_ring_nxt;
  logic home_r;  // its SYNC has returned
  logic home_nxt;
  logic turn_remote_r;
  logic turn_remote_nxt;
  logic done_r;  // done pulse, a cycle after the completion

  // ARBITRATION
  // A local fence and a remote INVAL take turns, so neither waits for more
  // than one of the other.
  logic seq_idle;
  logic own_busy;
  logic local_take;
  logic remote_take;

  assign seq_idle = seq_r == SEQ_IDLE;
  assign own_busy = own_r || done_r;
  assign o_fence_ready = i_rst_n && seq_idle && !own_busy && !(i_inval_valid && turn_remote_r);
  assign o_inval_ready = i_rst_n && seq_idle && !(i_fence_valid && !own_busy && !turn_remote_r);
  assign local_take = i_fence_valid && o_fence_ready;
  assign remote_take = i_inval_valid && o_inval_ready;

  always_comb begin
    turn_remote_nxt = turn_remote_r;
    if (local_take) begin
      turn_remote_nxt = 1'b1;
    end else if (remote_take) begin
      turn_remote_nxt = 1'b0;
    end
  end

  // SEQUENCE
  assign o_stop = !seq_idle && seq_r != SEQ_DRAIN;
  assign o_mark = seq_r == SEQ_MARK;
  assign o_apply = seq_r == SEQ_APPLY;
  assign o_fence = fence_r;
  assign o_drain_req = i_rst_n && seq_r == SEQ_DRAIN;
  assign o_inval_done = seq_r == SEQ_DRAIN && i_drain_done;

  always_comb begin
    seq_nxt = seq_r;
    remote_nxt = remote_r;
    fence_nxt = fence_r;
    unique case (seq_r)
      SEQ_IDLE: begin
        if (local_take) begin
          seq_nxt = SEQ_MARK;
          remote_nxt = 1'b0;
          fence_nxt = local_fence;
        end else if (remote_take) begin
          seq_nxt = SEQ_MARK;
          remote_nxt = 1'b1;
          fence_nxt = i_inval;
        end
      end
      SEQ_MARK:  seq_nxt = SEQ_EMPTY;
      SEQ_EMPTY: begin
        if (i_l2_idle) begin
          seq_nxt = SEQ_APPLY;
        end
      end
      SEQ_APPLY: seq_nxt = SEQ_L2;
      SEQ_L2: begin
        if (i_l2_done) begin
          seq_nxt = remote_r ? SEQ_DRAIN : SEQ_IDLE;
        end
      end
      SEQ_DRAIN: begin
        if (i_drain_done) begin
          seq_nxt = SEQ_IDLE;
        end
      end
      default:   seq_nxt = SEQ_IDLE;
    endcase
  end

  // OWN FENCE
  // The SYNC of a broadcast that a core reset abandoned can return while the
  // next broadcast waits for the ring stop, so a return counts only once the
  // broadcast is on the ring. The done pulse is registered because a SYNC
  // return comes from this cycle's ring input.
  logic local_finished;
  logic own_complete;

  assign local_finished = seq_r == SEQ_L2 && i_l2_done && !remote_r;
  assign o_bcast_valid = bcast_wait_r;
  assign o_bcast = bcast_r;
  assign own_complete = own_r && (own_local_r || local_finished) &&
      (!own_ring_r && !bcast_wait_r || home_r || i_sync_home && own_ring_r);
  assign o_fence_done = done_r;

  always_comb begin
    own_nxt = own_r;
    own_local_nxt = own_local_r;
    bcast_wait_nxt = bcast_wait_r;
    bcast_nxt = bcast_r;
    own_ring_nxt = own_ring_r;
    home_nxt = home_r;
    if (local_finished) begin
      own_local_nxt = 1'b1;
    end
    if (bcast_wait_r && i_bcast_ready) begin
      bcast_wait_nxt = 1'b0;
      own_ring_nxt   = 1'b1;
    end
    if (own_ring_r && i_sync_home) begin
      home_nxt = 1'b1;
    end
    if (own_complete) begin
      own_nxt = 1'b0;
      own_local_nxt = 1'b0;
      own_ring_nxt = 1'b0;
      home_nxt = 1'b0;
    end
    if (local_take) begin
      own_nxt = 1'b1;
      own_local_nxt = 1'b0;
      bcast_wait_nxt = i_fence_broadcast;
      bcast_nxt = local_fence;
      own_ring_nxt = 1'b0;
      home_nxt = 1'b0;
    end
  end

  // REGISTERS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seq_r <= SEQ_IDLE;
      remote_r <= 1'b0;
      own_r <= 1'b0;
      own_local_r <= 1'b0;
      bcast_wait_r <= 1'b0;
      own_ring_r <= 1'b0;
      home_r <= 1'b0;
      turn_remote_r <= 1'b0;
      done_r <= 1'b0;
    end else begin
      seq_r <= seq_nxt;
      remote_r <= remote_nxt;
      own_r <= own_nxt;
      own_local_r <= own_local_nxt;
      bcast_wait_r <= bcast_wait_nxt;
      own_ring_r <= own_ring_nxt;
      home_r <= home_nxt;
      turn_remote_r <= turn_remote_nxt;
      done_r <= own_complete;
    end
  end

  always_ff @(posedge i_clk) begin
    fence_r <= fence_nxt;
    bcast_r <= bcast_nxt;
  end

  // ASSERTIONS
  a_one_fence :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) own_r |-> !o_fence_ready);

  a_one_take :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(local_take && remote_take));

  a_done_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_fence_done |-> $past(own_r) && !own_r);

  a_ready_after_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_fence_done |-> !o_fence_ready);

  a_bcast_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_bcast_valid && !i_bcast_ready |=> o_bcast_valid && $stable(
      o_bcast
  ));

  a_fence_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !seq_idle && !$past(
      seq_idle
  ) |-> $stable(
      o_fence
  ));

  a_l2_done_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_l2_done |-> seq_r == SEQ_L2);

  a_apply_after_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_apply |-> $past(
      i_l2_idle
  ) && $past(
      seq_r
  ) == SEQ_EMPTY);

endmodule
