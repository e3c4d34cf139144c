// Queue slot assignment for the allocation lanes and the ordering-flush request.
module mfl_alloc
  import mfl_pkg::*;
#(
    parameter  int LQ_ENTRIES = mfl_pkg::BUILD_CFG.lq_entries,
    parameter  int SQ_ENTRIES = mfl_pkg::BUILD_CFG.sq_entries,
    parameter  int ROB_ID_W   = mfl_pkg::ROB_ID_W_DEFAULT,
    localparam int LQ_IDX_W   = $clog2(LQ_ENTRIES),
    localparam int SQ_IDX_W   = $clog2(SQ_ENTRIES),
    localparam int LQ_PTR_W   = LQ_IDX_W + 1,
    localparam int SQ_PTR_W   = SQ_IDX_W + 1
) (
    input logic i_clk,
    input logic i_rst_n,

    // ALLOCATION GROUP AND FLUSH
    input logic      [ALLOC_LANES-1:0] i_alloc_valid,
    input uop_kind_e [ALLOC_LANES-1:0] i_alloc_kind,
    input logic                        i_flush_valid,
    input logic      [   ROB_ID_W-1:0] i_flush_rob_id,

    // QUEUE TAILS
    input logic [LQ_PTR_W-1:0] i_lq_tail_ptr,
    input logic [SQ_PTR_W-1:0] i_sq_tail_ptr,

    // INDICES BACK TO RENAME
    output logic [ALLOC_LANES-1:0][LQ_IDX_W-1:0] o_alloc_lq_idx,
    output logic [ALLOC_LANES-1:0][SQ_IDX_W-1:0] o_alloc_sq_idx,

    // QUEUE WRITES
    output logic [ALLOC_LANES-1:0]               o_lq_alloc_valid,
    output logic [ALLOC_LANES-1:0][LQ_PTR_W-1:0] o_lq_alloc_ptr,
    output logic [ALLOC_LANES-1:0][SQ_PTR_W-1:0] o_lq_alloc_sq_ptr,
    output logic [ALLOC_LANES-1:0]               o_sq_alloc_valid,
    output logic [ALLOC_LANES-1:0][SQ_PTR_W-1:0] o_sq_alloc_ptr,
    output logic [ALLOC_LANES-1:0][LQ_PTR_W-1:0] o_sq_alloc_lq_ptr,
    output logic [ALLOC_LANES-1:0]               o_std_alloc_valid,
    output logic [ALLOC_LANES-1:0][SQ_PTR_W-1:0] o_std_alloc_ptr,

    // ORDERING FLUSH
    input  logic                i_violation_valid,
    input  logic [ROB_ID_W-1:0] i_violation_rob_id,
    output logic                o_order_flush_valid,
    output logic [ROB_ID_W-1:0] o_order_flush_rob_id
);

  localparam int COUNT_W = $clog2(ALLOC_LANES + 1);
  localparam int ROB_IDX_W = ROB_ID_W - 1;
  localparam logic [LQ_IDX_W:0] LQ_DEPTH = (LQ_IDX_W + 1)'(LQ_ENTRIES);
  localparam logic [SQ_IDX_W:0] SQ_DEPTH = (SQ_IDX_W + 1)'(SQ_ENTRIES);
  localparam logic [SQ_IDX_W-1:0] SQ_LAST_IDX = SQ_IDX_W'(SQ_ENTRIES - 1);

  // A lane advances a tail by at most ALLOC_LANES - 1, so one conditional
  // subtraction keeps the index in range.
  if (LQ_ENTRIES < ALLOC_LANES || SQ_ENTRIES < ALLOC_LANES) begin : g_bad_size
    $error("mfl_alloc: a queue is smaller than the allocation group");
  end

  // ROB AGE
  function automatic logic rob_older(input logic [ROB_ID_W-1:0] a, input logic [ROB_ID_W-1:0] b);
    if (a[ROB_ID_W-1] == b[ROB_ID_W-1]) begin
      return a[ROB_IDX_W-1:0] < b[ROB_IDX_W-1:0];
    end
    return a[ROB_IDX_W-1:0] > b[ROB_IDX_W-1:0];
  endfunction

  // POINTER ARITHMETIC
  function automatic logic [LQ_PTR_W-1:0] lq_advance(input logic [LQ_PTR_W-1:0] ptr,
                                                     input logic [COUNT_W-1:0] count);
    logic [LQ_IDX_W:0] sum;
    sum = {1'b0, ptr[LQ_IDX_W-1:0]} + (LQ_IDX_W + 1)'(count);
    if (sum >= LQ_DEPTH) begin
      sum = sum - LQ_DEPTH;
      return {~ptr[LQ_IDX_W], sum[LQ_IDX_W-1:0]};
    end
    return {ptr[LQ_IDX_W], sum[LQ_IDX_W-1:0]};
  endfunction

  function automatic logic [SQ_PTR_W-1:0] sq_advance(input logic [SQ_PTR_W-1:0] ptr,
                                                     input logic [COUNT_W-1:0] count);
    logic [SQ_IDX_W:0] sum;
    sum = {1'b0, ptr[SQ_IDX_W-1:0]} + (SQ_IDX_W + 1)'(count);
    if (sum >= SQ_DEPTH) begin
      sum = sum - SQ_DEPTH;
      return {~ptr[SQ_IDX_W], sum[SQ_IDX_W-1:0]};
    end
    return {ptr[SQ_IDX_W], sum[SQ_IDX_W-1:0]};
  endfunction

  function automatic logic [SQ_PTR_W-1:0] sq_retreat(input logic [SQ_PTR_W-1:0] ptr);
    if (ptr[SQ_IDX_W-1:0] == '0) begin
      return {~ptr[SQ_IDX_W], SQ_LAST_IDX};
    end
    return {ptr[SQ_IDX_W], ptr[SQ_IDX_W-1:0] - SQ_IDX_W'(1'b1)};
  endfunction

  // LANE KINDS
  logic [ALLOC_LANES-1:0] takes_lq;
  logic [ALLOC_LANES-1:0] takes_sq;
  logic [ALLOC_LANES-1:0] is_std;
  logic [ALLOC_LANES-1:0] alloc_live;

  always_comb begin
    for (int lane = 0; lane < ALLOC_LANES; lane++) begin
      takes_lq[lane] = i_alloc_valid[lane] && i_alloc_kind[lane] == UOP_LOAD;
      takes_sq[lane] = i_alloc_valid[lane] &&
          i_alloc_kind[lane] inside {UOP_STA, UOP_AMO, UOP_SC, UOP_LR, UOP_FENCE};
      is_std[lane] = i_alloc_valid[lane] && i_alloc_kind[lane] == UOP_STD;
    end
  end

  assign alloc_live = i_alloc_valid & {ALLOC_LANES{!i_flush_valid}};

  // EARLIER-LANE COUNTS
  logic [ALLOC_LANES-1:0][COUNT_W-1:0] loads_before;
  logic [ALLOC_LANES-1:0][COUNT_W-1:0] stores_before;

  always_comb begin
    logic [COUNT_W-1:0] load_count;
    logic [COUNT_W-1:0] store_count;
    load_count  = '0;
    store_count = '0;
    for (int lane = 0; lane < ALLOC_LANES; lane++) begin
      loads_before[lane]  = load_count;
      stores_before[lane] = store_count;
      load_count          = load_count + COUNT_W'(takes_lq[lane]);
      store_count         = store_count + COUNT_W'(takes_sq[lane]);
    end
  end

  // LANE POINTERS
  // An STD pairs with the nearest earlier store lane, which sits one slot
  // behind this lane's next SQ slot, or with the store just behind the tail.
  logic [ALLOC_LANES-1:0][LQ_PTR_W-1:0] lq_next_ptr;
  logic [ALLOC_LANES-1:0][SQ_PTR_W-1:0] sq_next_ptr;
  logic [ALLOC_LANES-1:0][SQ_PTR_W-1:0] std_ptr;
  logic [   SQ_PTR_W-1:0]               sq_tail_prev;

  assign sq_tail_prev = sq_retreat(i_sq_tail_ptr);

  always_comb begin
    for (int lane = 0; lane < ALLOC_LANES; lane++) begin
      lq_next_ptr[lane] = lq_advance(i_lq_tail_ptr, loads_before[lane]);
      sq_next_ptr[lane] = sq_advance(i_sq_tail_ptr, stores_before[lane]);
      std_ptr[lane]     = sq_advance(sq_tail_prev, stores_before[lane]);
    end
  end

  // LANE OUTPUTS
  always_comb begin
    for (int lane = 0; lane < ALLOC_LANES; lane++) begin
      o_lq_alloc_valid[lane]  = alloc_live[lane] && takes_lq[lane];
      o_lq_alloc_ptr[lane]    = lq_next_ptr[lane];
      o_lq_alloc_sq_ptr[lane] = sq_next_ptr[lane];
      o_sq_alloc_valid[lane]  = alloc_live[lane] && takes_sq[lane];
      o_sq_alloc_ptr[lane]    = sq_next_ptr[lane];
      o_sq_alloc_lq_ptr[lane] = lq_next_ptr[lane];
      o_std_alloc_valid[lane] = alloc_live[lane] && is_std[lane];
      o_std_alloc_ptr[lane]   = std_ptr[lane];
      o_alloc_lq_idx[lane]    = lq_next_ptr[lane][LQ_IDX_W-1:0];
      o_alloc_sq_idx[lane]    = sq_next_ptr[lane][SQ_IDX_W-1:0];
      if (is_std[lane]) begin
        o_alloc_sq_idx[lane] = std_ptr[lane][SQ_IDX_W-1:0];
      end
    end
  end

  // ORDERING FLUSH REGISTER
  logic                order_valid_r;
  logic                order_valid_nxt;
  logic [ROB_ID_W-1:0] order_rob_id_r;
  logic [ROB_ID_W-1:0] order_rob_id_nxt;
  logic                held_flushed;
  logic                held_live;
  logic                violation_flushed;
  logic                incoming_live;
  logic                incoming_older;

  assign held_flushed = i_flush_valid && !rob_older(order_rob_id_r, i_flush_rob_id);
  assign held_live = order_valid_r && !held_flushed;
  assign violation_flushed = i_flush_valid && !rob_older(i_violation_rob_id, i_flush_rob_id);
  assign incoming_live = i_violation_valid && !violation_flushed;
  assign incoming_older = rob_older(i_violation_rob_id, order_rob_id_r);

  always_comb begin
    order_valid_nxt  = held_live;
    order_rob_id_nxt = order_rob_id_r;
    if (incoming_live && (!held_live || incoming_older)) begin
      order_valid_nxt  = 1'b1;
      order_rob_id_nxt = i_violation_rob_id;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      order_valid_r <= 1'b0;
    end else begin
      order_valid_r <= order_valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    order_rob_id_r <= order_rob_id_nxt;
  end

  assign o_order_flush_valid  = order_valid_r;
  assign o_order_flush_rob_id = order_rob_id_r;

  // ASSERTIONS

  // STD pairing tracker, read only by the assertions below. It records whether
  // the youngest SQ entry already has its STD, and LR and FENCE count as paired.
  // A flush moves the SQ tail back to an entry of unknown state, so the record
  // is dropped until the next entry or STD is allocated.
  logic                   pair_known_r;
  logic                   pair_taken_r;
  logic                   pair_known_nxt;
  logic                   pair_taken_nxt;
  logic [ALLOC_LANES-1:0] std_has_store;
  logic                   violation_older_than_nxt;

  always_comb begin
    pair_known_nxt = pair_known_r;
    pair_taken_nxt = pair_taken_r;
    for (int lane = 0; lane < ALLOC_LANES; lane++) begin
      std_has_store[lane] = !(pair_known_nxt && pair_taken_nxt);
      if (takes_sq[lane]) begin
        pair_known_nxt = 1'b1;
        pair_taken_nxt = i_alloc_kind[lane] inside {UOP_LR, UOP_FENCE};
      end else if (is_std[lane]) begin
        pair_known_nxt = 1'b1;
        pair_taken_nxt = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pair_known_r <= 1'b1;
      pair_taken_r <= 1'b1;
    end else if (i_flush_valid) begin
      pair_known_r <= 1'b0;
    end else begin
      pair_known_r <= pair_known_nxt;
      pair_taken_r <= pair_taken_nxt;
    end
  end

  assign violation_older_than_nxt = rob_older(i_violation_rob_id, order_rob_id_nxt);

  for (genvar lane = 0; lane < ALLOC_LANES; lane++) begin : g_lane_assert
    a_kind_legal :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_alloc_valid[lane] |->
        (i_alloc_kind[lane] inside {UOP_LOAD, UOP_STA, UOP_STD, UOP_LR, UOP_SC, UOP_AMO, UOP_FENCE}));

    a_std_paired :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        alloc_live[lane] && is_std[lane] |-> std_has_store[lane]);

    a_lq_idx_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        {1'b0, o_alloc_lq_idx[lane]} < LQ_DEPTH);

    a_sq_idx_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        {1'b0, o_alloc_sq_idx[lane]} < SQ_DEPTH);
  end

  a_lq_tail_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      {1'b0, i_lq_tail_ptr[LQ_IDX_W-1:0]} < LQ_DEPTH);

  a_sq_tail_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      {1'b0, i_sq_tail_ptr[SQ_IDX_W-1:0]} < SQ_DEPTH);

  a_no_alloc_in_flush :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_flush_valid |-> !(|o_lq_alloc_valid) && !(|o_sq_alloc_valid) && !(|o_std_alloc_valid));

  a_violation_survives_flush :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_violation_valid |-> !violation_flushed);

  a_order_flush_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      held_live && !(incoming_live && incoming_older) |->
      order_valid_nxt && (order_rob_id_nxt == order_rob_id_r));

  a_order_flush_oldest :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      incoming_live |-> order_valid_nxt && !violation_older_than_nxt);

  a_order_flush_cleared :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      held_flushed && !incoming_live |=> !order_valid_r);

endmodule
