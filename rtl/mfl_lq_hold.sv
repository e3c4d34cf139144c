// Hold bits of the load queue, from store-set predictions and pending barriers.
module mfl_lq_hold
  import mfl_pkg::*;
#(
    parameter  int LQ_ENTRIES = BUILD_CFG.lq_entries,
    parameter  int SQ_ENTRIES = BUILD_CFG.sq_entries,
    localparam int LQ_IDX_W   = $clog2(LQ_ENTRIES),
    localparam int LQ_PTR_W   = LQ_IDX_W + 1,
    localparam int SQ_IDX_W   = $clog2(SQ_ENTRIES),
    localparam int SQ_PTR_W   = SQ_IDX_W + 1
) (
    input logic i_clk,
    input logic i_rst_n,

    // ENTRIES
    input logic [LQ_ENTRIES-1:0]               i_entry_valid,
    input logic [LQ_ENTRIES-1:0][LQ_PTR_W-1:0] i_entry_ptr,
    input logic [LQ_ENTRIES-1:0][SQ_PTR_W-1:0] i_entry_sq_ptr,
    input logic [LQ_ENTRIES-1:0]               i_alloc_hit,
    input logic [LQ_ENTRIES-1:0]               i_alloc_hold,
    input logic                                i_flush_valid,

    // PREDICTIONS AND STORE STATUS
    input logic [ALLOC_LANES-1:0]               i_pred_valid,
    input logic [ALLOC_LANES-1:0][LQ_PTR_W-1:0] i_pred_lq_ptr,
    input logic [ALLOC_LANES-1:0]               i_pred_store_valid,
    input logic [ALLOC_LANES-1:0][SQ_PTR_W-1:0] i_pred_sq_ptr,
    input logic [ SQ_ENTRIES-1:0]               i_sq_st_ready,
    input logic [   SQ_PTR_W-1:0]               i_sq_head_ptr,

    // PENDING BARRIER
    input logic [LQ_ENTRIES-1:0] i_behind_barrier,

    output logic [LQ_ENTRIES-1:0]               o_hold,
    output logic [LQ_ENTRIES-1:0]               o_predicted,
    output logic [LQ_ENTRIES-1:0][SQ_PTR_W-1:0] o_predicted_sq_ptr
);

  localparam int SQ_SLOTS = 2 ** SQ_IDX_W;
  localparam int LANE_IDX_W = $clog2(ALLOC_LANES);

  function automatic logic sq_older(input logic [SQ_PTR_W-1:0] a, input logic [SQ_PTR_W-1:0] b);
    if (a[SQ_IDX_W] == b[SQ_IDX_W]) return a[SQ_IDX_W-1:0] < b[SQ_IDX_W-1:0];
    return a[SQ_IDX_W-1:0] > b[SQ_IDX_W-1:0];
  endfunction

  // ENTRY STATE
  logic [LQ_ENTRIES-1:0]               pending_r;
  logic [LQ_ENTRIES-1:0]               pending_nxt;
  logic [LQ_ENTRIES-1:0]               predicted_r;
  logic [LQ_ENTRIES-1:0]               predicted_nxt;
  logic [LQ_ENTRIES-1:0][SQ_PTR_W-1:0] store_ptr_r;
  logic [LQ_ENTRIES-1:0][SQ_PTR_W-1:0] store_ptr_nxt;
  logic [LQ_ENTRIES-1:0]               hold_r;
  logic [LQ_ENTRIES-1:0]               hold_nxt;

  // PREDICTION MATCH
  // A prediction whose pointer no longer names an allocated entry belongs to
  // a flushed load and is dropped.
  logic [LQ_ENTRIES-1:0]               pred_hit;
  logic [LANE_IDX_W-1:0]               pred_lane     [LQ_ENTRIES];

  always_comb begin
    for (int i = 0; i < LQ_ENTRIES; i++) begin
      pred_hit[i]  = 1'b0;
      pred_lane[i] = '0;
      for (int lane = 0; lane < ALLOC_LANES; lane++) begin
        if (i_pred_valid[lane] && i_pred_lq_ptr[lane] == i_entry_ptr[i]) begin
          pred_hit[i]  = 1'b1;
          pred_lane[i] = LANE_IDX_W'(lane);
        end
      end
      pred_hit[i] = pred_hit[i] && i_entry_valid[i];
    end
  end

  // NEXT STATE AND HOLD
  // A predicted store is older than its load and at most SQ_ENTRIES behind
  // its snapshot, so it is still in the SQ exactly when it is at or after the
  // head. A head SQ_ENTRIES past it has the same index and reads as gone.
  logic [SQ_SLOTS-1:0] st_ready_slots;

  always_comb begin
    st_ready_slots = '0;
    st_ready_slots[SQ_ENTRIES-1:0] = i_sq_st_ready;
  end

  always_comb begin
    for (int i = 0; i < LQ_ENTRIES; i++) begin
      logic store_in_sq;
      pending_nxt[i]   = pending_r[i] && !pred_hit[i] && !i_flush_valid;
      predicted_nxt[i] = predicted_r[i];
      store_ptr_nxt[i] = store_ptr_r[i];
      if (i_alloc_hit[i]) begin
        pending_nxt[i]   = i_alloc_hold[i];
        predicted_nxt[i] = 1'b0;
      end else if (pred_hit[i]) begin
        predicted_nxt[i] = i_pred_store_valid[pred_lane[i]];
        store_ptr_nxt[i] = i_pred_sq_ptr[pred_lane[i]];
      end
      store_in_sq = store_ptr_nxt[i] == i_sq_head_ptr || sq_older(i_sq_head_ptr, store_ptr_nxt[i]);
      hold_nxt[i] = pending_nxt[i] || i_behind_barrier[i] ||
          (predicted_nxt[i] && store_in_sq && !st_ready_slots[store_ptr_nxt[i][SQ_IDX_W-1:0]]);
    end
  end

  // REGISTERS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_r   <= '0;
      predicted_r <= '0;
      hold_r      <= '0;
    end else begin
      pending_r   <= pending_nxt;
      predicted_r <= predicted_nxt;
      hold_r      <= hold_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    store_ptr_r <= store_ptr_nxt;
  end

  assign o_hold = hold_r;
  assign o_predicted = predicted_r;
  assign o_predicted_sq_ptr = store_ptr_r;

  // ASSERTIONS
  // A store SQ_ENTRIES behind the snapshot has its index and the other wrap.
  logic [LQ_ENTRIES-1:0] pred_order_ok;

  always_comb begin
    for (int i = 0; i < LQ_ENTRIES; i++) begin
      logic [SQ_PTR_W-1:0] store;
      store = i_pred_sq_ptr[pred_lane[i]];
      pred_order_ok[i] = !(pred_hit[i] && i_pred_store_valid[pred_lane[i]]) ||
          sq_older(store, i_entry_sq_ptr[i]) ||
          store == {~i_entry_sq_ptr[i][SQ_IDX_W], i_entry_sq_ptr[i][SQ_IDX_W-1:0]};
    end
  end

  a_predicted_store_older :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) &pred_order_ok);

endmodule
