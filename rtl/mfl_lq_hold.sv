// Hold bits of the load queue, from store-set predictions and pending barriers.
module mfl_lq_hold
  import mfl_pkg::*;
#(
    parameter  int LOAD_PIPES = BUILD_CFG.load_pipes,
    parameter  int LQ_ENTRIES = BUILD_CFG.lq_entries,
    parameter  int SQ_ENTRIES = BUILD_CFG.sq_entries,
    parameter  int AGE_LOADS  = LOAD_PIPES,
    parameter  int AGE_FREE   = LQ_ENTRIES / 2,
    parameter  bit PREV_HOLD  = LOAD_PIPES > 1,
    parameter  int PREV_FREE  = LQ_ENTRIES * 3 / 4,
    localparam int LQ_IDX_W   = $clog2(LQ_ENTRIES),
    localparam int LQ_CNT_W   = $clog2(LQ_ENTRIES + 1),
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
    input logic [ALLOC_LANES-1:0]               i_pred_near,
    input logic [ALLOC_LANES-1:0][SQ_PTR_W-1:0] i_pred_sq_ptr,
    input logic [ SQ_ENTRIES-1:0]               i_sq_st_ready,
    input logic [   SQ_PTR_W-1:0]               i_sq_head_ptr,
    input logic [   SQ_PTR_W-1:0]               i_sq_tail_ptr,

    // PENDING BARRIER
    input logic [LQ_ENTRIES-1:0] i_behind_barrier,
    input logic [LQ_ENTRIES-1:0] i_alloc_behind_barrier,

    // SCHEDULER ISSUE AND AGE
    input logic [LOAD_PIPES-1:0]               i_issue_valid,
    input logic [LOAD_PIPES-1:0][LQ_IDX_W-1:0] i_issue_idx,
    input logic [  LQ_IDX_W-1:0]               i_head_idx,
    input logic [  LQ_CNT_W-1:0]               i_free,

    output logic [LQ_ENTRIES-1:0]               o_hold,
    output logic [LQ_ENTRIES-1:0]               o_issue_hold,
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
  logic [LQ_ENTRIES-1:0]               near_r;
  logic [LQ_ENTRIES-1:0]               near_nxt;
  logic [LQ_ENTRIES-1:0][SQ_PTR_W-1:0] store_ptr_r;
  logic [LQ_ENTRIES-1:0][SQ_PTR_W-1:0] store_ptr_nxt;
  logic [LQ_ENTRIES-1:0]               hold_r;
  logic [LQ_ENTRIES-1:0]               hold_nxt;
  logic [LQ_ENTRIES-1:0]               near_hold_nxt;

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

  // OLDEST STORE NOT READY
  // A near-miss prediction names the youngest older store, while the store
  // that the load met may be an older one. Such a load also waits for its
  // first issue until every older store is ready, because a scheduler may
  // resolve them in any order.
  logic [SQ_SLOTS-1:0]               occupied_slots;
  logic [SQ_SLOTS-1:0]               unready_slots;
  logic [SQ_SLOTS-1:0][SQ_IDX_W-1:0] slot_index;
  logic                              unready_valid;
  logic [SQ_IDX_W-1:0]               unready_idx;
  logic [SQ_PTR_W-1:0]               unready_ptr;

  always_comb begin
    for (int slot = 0; slot < SQ_SLOTS; slot++) begin
      slot_index[slot] = SQ_IDX_W'(slot);
      if (slot >= SQ_ENTRIES) begin
        occupied_slots[slot] = 1'b0;
      end else if (i_sq_head_ptr[SQ_IDX_W] == i_sq_tail_ptr[SQ_IDX_W]) begin
        occupied_slots[slot] = SQ_IDX_W'(slot) >= i_sq_head_ptr[SQ_IDX_W-1:0] &&
            SQ_IDX_W'(slot) < i_sq_tail_ptr[SQ_IDX_W-1:0];
      end else begin
        occupied_slots[slot] = SQ_IDX_W'(slot) >= i_sq_head_ptr[SQ_IDX_W-1:0] ||
            SQ_IDX_W'(slot) < i_sq_tail_ptr[SQ_IDX_W-1:0];
      end
    end
    unready_slots = occupied_slots & ~st_ready_slots;
  end

  mfl_lq_age_pick #(
      .ENTRIES(SQ_SLOTS),
      .PICKS  (1),
      .DATA_W (SQ_IDX_W)
  ) u_unready_pick (
      .i_data (slot_index),
      .i_valid(unready_slots),
      .i_start(i_sq_head_ptr[SQ_IDX_W-1:0]),
      .o_valid(unready_valid),
      .o_data (unready_idx)
  );

  assign unready_ptr = {
    i_sq_head_ptr[SQ_IDX_W] ^ (unready_idx < i_sq_head_ptr[SQ_IDX_W-1:0]), unready_idx
  };

  // PREVIOUS STORE
  // A load of a pair that the predictor has not met yet would pass the STA of
  // a store just before it whenever the scheduler picks the load first. Its
  // first issue waits while the SQ entry before its snapshot is not ready.
  logic [LQ_ENTRIES-1:0] prev_unready;

  always_comb begin
    for (int i = 0; i < LQ_ENTRIES; i++) begin
      logic [SQ_PTR_W-1:0] prev_ptr;
      if (i_entry_sq_ptr[i][SQ_IDX_W-1:0] == '0) begin
        prev_ptr = {~i_entry_sq_ptr[i][SQ_IDX_W], SQ_IDX_W'(SQ_ENTRIES - 1)};
      end else begin
        prev_ptr = {i_entry_sq_ptr[i][SQ_IDX_W], i_entry_sq_ptr[i][SQ_IDX_W-1:0] - SQ_IDX_W'(1)};
      end
      prev_unready[i] = (prev_ptr == i_sq_head_ptr || sq_older(i_sq_head_ptr, prev_ptr)) &&
          !st_ready_slots[prev_ptr[SQ_IDX_W-1:0]];
    end
  end

  // Allocated entries apart from the age rank
  logic [LQ_ENTRIES-1:0] resident_hold_nxt;
  logic [LQ_ENTRIES-1:0] resident_near_hold_nxt;
  logic [LQ_ENTRIES-1:0] alloc_hold_nxt;

  always_comb begin
    for (int i = 0; i < LQ_ENTRIES; i++) begin
      logic kept_predicted;
      logic kept_near;
      logic [SQ_PTR_W-1:0] kept_store_ptr;
      logic kept_pending;
      logic store_in_sq;
      logic older_unready;

      // Resident entry
      kept_pending   = pending_r[i] && !pred_hit[i] && !i_flush_valid;
      kept_predicted = predicted_r[i];
      kept_near      = near_r[i];
      kept_store_ptr = store_ptr_r[i];
      if (pred_hit[i]) begin
        kept_predicted = i_pred_store_valid[pred_lane[i]];
        kept_near      = i_pred_near[pred_lane[i]];
        kept_store_ptr = i_pred_sq_ptr[pred_lane[i]];
      end
      store_in_sq = kept_store_ptr == i_sq_head_ptr || sq_older(i_sq_head_ptr, kept_store_ptr);
      older_unready = unready_valid &&
          (unready_ptr == kept_store_ptr || sq_older(unready_ptr, kept_store_ptr));
      resident_hold_nxt[i] = kept_pending || i_behind_barrier[i] ||
          (kept_predicted && store_in_sq && !st_ready_slots[kept_store_ptr[SQ_IDX_W-1:0]]);
      resident_near_hold_nxt[i] = kept_predicted && kept_near && store_in_sq && older_unready;

      // Allocated entry
      alloc_hold_nxt[i] = i_alloc_hold[i] || i_alloc_behind_barrier[i];

      pending_nxt[i] = i_alloc_hit[i] ? i_alloc_hold[i] : kept_pending;
      predicted_nxt[i] = i_alloc_hit[i] ? 1'b0 : kept_predicted;
      near_nxt[i] = i_alloc_hit[i] ? 1'b0 : kept_near;
      store_ptr_nxt[i] = i_alloc_hit[i] ? store_ptr_r[i] : kept_store_ptr;
      hold_nxt[i] = i_alloc_hit[i] ? alloc_hold_nxt[i] : resident_hold_nxt[i];
      near_hold_nxt[i] = !i_alloc_hit[i] && resident_near_hold_nxt[i];
    end
  end

  // REGISTERS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_r   <= '0;
      predicted_r <= '0;
      near_r      <= '0;
      hold_r      <= '0;
    end else begin
      pending_r   <= pending_nxt;
      predicted_r <= predicted_nxt;
      near_r      <= near_nxt;
      hold_r      <= hold_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    store_ptr_r <= store_ptr_nxt;
  end

  // AGE HOLD
  // While at most half the LQ is free, only the AGE_LOADS oldest loads that
  // wait for their first issue and have no other hold are left to the
  // scheduler. A scheduler that picks young loads would otherwise fill the LQ
  // with finished loads behind one that blocks retirement, and would run
  // loads of unlearned pairs further ahead of their stores.
  localparam int LEAVES = 2 * LQ_ENTRIES;
  localparam int RANK_W = $clog2(AGE_LOADS + 1);
  localparam int STEPS = $clog2(LEAVES);

  if (PREV_HOLD && PREV_FREE < AGE_FREE) begin : g_bad_free
    $error("mfl_lq_hold: PREV_FREE must be at least AGE_FREE");
  end

  logic [LQ_ENTRIES-1:0] unissued_r;
  logic [LQ_ENTRIES-1:0] unissued_nxt;
  logic [LQ_ENTRIES-1:0] issue_hit;
  logic [LQ_ENTRIES-1:0] prev_hold_nxt;
  logic [LQ_ENTRIES-1:0] resident_cand;
  logic [LQ_ENTRIES-1:0] alloc_cand;
  logic [LQ_ENTRIES-1:0] age_cand;
  logic [LQ_ENTRIES-1:0] below_head;
  logic [LQ_ENTRIES-1:0] age_hold_nxt;
  logic [LQ_ENTRIES-1:0] issue_hold_r;
  logic                  age_on;
  logic                  prev_on;

  // The previous-store rule applies from a quarter of the LQ in use, where a
  // held load seldom costs an issue slot. A load allocated in this cycle is
  // held by it, because its snapshot reaches this unit only from the entry's
  // flops. The build with one load pipe leaves the rule out (PREV_HOLD).
  // With the rule, every allocated load is held by it whenever the age rule
  // applies, so no allocated load is an age candidate and the allocation
  // inputs stay out of the age rank.
  always_comb begin
    for (int i = 0; i < LQ_ENTRIES; i++) begin
      issue_hit[i] = 1'b0;
      for (int p = 0; p < LOAD_PIPES; p++) begin
        if (i_issue_valid[p] && i_issue_idx[p] == LQ_IDX_W'(i)) begin
          issue_hit[i] = 1'b1;
        end
      end
      unissued_nxt[i] = i_alloc_hit[i] || (unissued_r[i] && !issue_hit[i]);
      prev_hold_nxt[i] = prev_on && (i_alloc_hit[i] ||
          (i_entry_valid[i] && unissued_r[i] && !issue_hit[i] && prev_unready[i]));
      resident_cand[i] = i_entry_valid[i] && unissued_r[i] && !issue_hit[i] &&
          !prev_hold_nxt[i] && !resident_hold_nxt[i] && !resident_near_hold_nxt[i];
      alloc_cand[i] = !PREV_HOLD && i_alloc_hit[i] && !alloc_hold_nxt[i];
      age_cand[i] = i_alloc_hit[i] ? alloc_cand[i] : resident_cand[i];
    end
  end

  logic [       STEPS:0][LEAVES-1:0][RANK_W-1:0] rank_step;
  logic [LQ_ENTRIES-1:0][RANK_W-1:0]             rank;
  logic [LQ_ENTRIES-1:0][RANK_W-1:0]             alloc_before;
  logic [LQ_ENTRIES-1:0][RANK_W-1:0]             alloc_rank;

  function automatic logic [RANK_W-1:0] rank_add(input logic [RANK_W-1:0] a,
                                                 input logic [RANK_W-1:0] b);
    logic [RANK_W:0] sum;
    sum = {1'b0, a} + {1'b0, b};
    return sum > (RANK_W + 1)'(AGE_LOADS) ? RANK_W'(AGE_LOADS) : sum[RANK_W-1:0];
  endfunction

  assign below_head = (LQ_ENTRIES'(1) << i_head_idx) - LQ_ENTRIES'(1);

  // Each leaf starts with the leaf before it, so the sums exclude the entry
  assign rank_step[0][0] = '0;
  for (genvar leaf = 1; leaf < LEAVES; leaf++) begin : g_rank_leaf
    localparam int ENTRY = (leaf - 1) % LQ_ENTRIES;
    localparam bit YOUNGER_HALF = leaf - 1 >= LQ_ENTRIES;

    assign rank_step[0][leaf] = RANK_W'(resident_cand[ENTRY] && below_head[ENTRY] == YOUNGER_HALF);
  end

  for (genvar step = 0; step < STEPS; step++) begin : g_rank_step
    for (genvar leaf = 0; leaf < LEAVES; leaf++) begin : g_leaf
      if (leaf >= 2 ** step) begin : g_add
        assign rank_step[step+1][leaf] = rank_add(
            rank_step[step][leaf], rank_step[step][leaf-2**step]
        );
      end else begin : g_keep
        assign rank_step[step+1][leaf] = rank_step[step][leaf];
      end
    end
  end

  always_comb begin
    for (int i = 0; i < LQ_ENTRIES; i++) begin
      rank[i] = below_head[i] ? rank_step[STEPS][LQ_ENTRIES+i] : rank_step[STEPS][i];
    end
  end

  // Loads allocated in this cycle are younger than every resident load, so
  // the tree ranks the resident candidates alone, without the late
  // allocation inputs. At an allocated entry the tree gives the count of all
  // resident candidates, and the allocated candidates just before it (a group
  // takes consecutive entries from the tail) are added after the tree.
  always_comb begin
    for (int i = 0; i < LQ_ENTRIES; i++) begin
      alloc_before[i] = '0;
      for (int back = 1; back < ALLOC_LANES; back++) begin
        alloc_before[i] =
            rank_add(alloc_before[i], RANK_W'(alloc_cand[(i+LQ_ENTRIES-back)%LQ_ENTRIES]));
      end
      alloc_rank[i] = rank_add(rank[i], alloc_before[i]);
    end
  end

  assign age_on  = i_free <= LQ_CNT_W'(AGE_FREE);
  assign prev_on = PREV_HOLD && i_free <= LQ_CNT_W'(PREV_FREE);

  always_comb begin
    for (int i = 0; i < LQ_ENTRIES; i++) begin
      age_hold_nxt[i] = age_on && (i_alloc_hit[i] ? alloc_rank[i] : rank[i]) == RANK_W'(AGE_LOADS)
          && age_cand[i];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      unissued_r   <= '0;
      issue_hold_r <= '0;
    end else begin
      unissued_r   <= unissued_nxt;
      issue_hold_r <= age_hold_nxt | near_hold_nxt | prev_hold_nxt;
    end
  end

  assign o_hold = hold_r;
  assign o_issue_hold = issue_hold_r;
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

  // The age rule leaves exactly the AGE_LOADS oldest candidates, found here
  // by a walk from the head.
  logic [LQ_ENTRIES-1:0] age_free_ref;

  always_comb begin
    int seen;
    seen = 0;
    age_free_ref = '0;
    for (int k = 0; k < LQ_ENTRIES; k++) begin
      logic [LQ_IDX_W-1:0] idx;
      idx = i_head_idx + LQ_IDX_W'(k);
      if (age_cand[idx] && seen < AGE_LOADS) begin
        age_free_ref[idx] = 1'b1;
        seen++;
      end
    end
  end

  a_age_hold_leaves_oldest :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      age_hold_nxt == (age_on ? age_cand & ~age_free_ref : '0))
  else $error("age hold on one of the oldest loads that wait for issue");

  a_alloc_to_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_alloc_hit & i_entry_valid) == '0);

  a_age_hold_only_unissued :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (age_hold_nxt & ~unissued_nxt) == '0 && (age_hold_nxt & near_hold_nxt) == '0);

  a_prev_hold_only_unissued :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (prev_hold_nxt & ~unissued_nxt) == '0 && (prev_hold_nxt & age_hold_nxt) == '0);

endmodule
