// Ordering checks of the load queue: store-resolve search, load-load check and near misses.
module mfl_lq_order
  import mfl_pkg::*;
#(
    parameter  int LOAD_PIPES = BUILD_CFG.load_pipes,
    parameter  int LQ_ENTRIES = BUILD_CFG.lq_entries,
    parameter  int SQ_ENTRIES = BUILD_CFG.sq_entries,
    parameter  int ROB_ID_W   = ROB_ID_W_DEFAULT,
    localparam int LQ_IDX_W   = $clog2(LQ_ENTRIES),
    localparam int LQ_PTR_W   = LQ_IDX_W + 1,
    localparam int SQ_IDX_W   = $clog2(SQ_ENTRIES),
    localparam int SQ_PTR_W   = SQ_IDX_W + 1
) (
    input logic i_clk,
    input logic i_rst_n,

    // ENTRIES
    input logic [LQ_ENTRIES-1:0]                   i_entry_valid,
    input logic [LQ_ENTRIES-1:0]                   i_executed,
    input logic [LQ_ENTRIES-1:0]                   i_alloc_hit,
    input logic [LQ_ENTRIES-1:0]                   i_kill,
    input logic [LQ_ENTRIES-1:0][    LQ_PTR_W-1:0] i_entry_ptr,
    input logic [LQ_ENTRIES-1:0][    ROB_ID_W-1:0] i_rob_id,
    input logic [LQ_ENTRIES-1:0][  SSIT_IDX_W-1:0] i_ssit_idx,
    input logic [LQ_ENTRIES-1:0][DWORD_ADDR_W-1:0] i_dword,
    input logic [LQ_ENTRIES-1:0][ DWORD_BYTES-1:0] i_mask,
    input logic [LQ_ENTRIES-1:0]                   i_fwd_valid,
    input logic [LQ_ENTRIES-1:0][    SQ_PTR_W-1:0] i_fwd_sq_ptr,
    input logic [LQ_ENTRIES-1:0]                   i_predicted,
    input logic [LQ_ENTRIES-1:0]                   i_drain_sleep,
    input logic [LQ_ENTRIES-1:0][    SQ_PTR_W-1:0] i_predicted_sq_ptr,
    input logic [  LQ_IDX_W-1:0]                   i_head_idx,
    input logic                                    i_flush_valid,
    input logic [  ROB_ID_W-1:0]                   i_flush_rob_id,

    // E2 UPDATES
    input logic        [LOAD_PIPES-1:0]                  i_upd_valid,
    input logic        [LOAD_PIPES-1:0][   LQ_IDX_W-1:0] i_upd_idx,
    input ld_outcome_e [LOAD_PIPES-1:0]                  i_upd_outcome,
    input ld_wait_e    [LOAD_PIPES-1:0]                  i_upd_wait,
    input logic        [LOAD_PIPES-1:0][   SQ_PTR_W-1:0] i_upd_wait_sq_ptr,
    input logic        [LOAD_PIPES-1:0]                  i_upd_fwd_valid,
    input logic        [LOAD_PIPES-1:0][   SQ_PTR_W-1:0] i_upd_fwd_sq_ptr,
    input logic        [LOAD_PIPES-1:0][LINE_ADDR_W-1:0] i_upd_line,

    // STORE-RESOLVE SEARCH
    input logic                    i_sta_search_valid,
    input logic [DWORD_ADDR_W-1:0] i_sta_search_dword,
    input logic [ DWORD_BYTES-1:0] i_sta_search_mask,
    input logic [    SQ_PTR_W-1:0] i_sta_search_sq_ptr,
    input logic [    LQ_IDX_W-1:0] i_sta_search_lq_idx,
    input logic [    ROB_ID_W-1:0] i_sta_search_rob_id,
    input logic [  SSIT_IDX_W-1:0] i_sta_search_ssit_idx,
    input logic [  LQ_ENTRIES-1:0] i_search_older,

    // LINE EVENTS
    input logic                   i_line_event_valid,
    input logic [LINE_ADDR_W-1:0] i_line_event_line,
    input logic                   i_line_event_invalid,

    // STORES LEAVING THE SQ
    input logic                    i_left_valid,
    input logic [DWORD_ADDR_W-1:0] i_left_dword,
    input logic [ DWORD_BYTES-1:0] i_left_mask,
    input logic [    SQ_PTR_W-1:0] i_left_sq_ptr,
    input logic [  SSIT_IDX_W-1:0] i_left_ssit_idx,

    // VIOLATION
    output logic                  o_violation_valid,
    output logic [  ROB_ID_W-1:0] o_violation_rob_id,
    output logic                  o_violation_train,
    output logic [SSIT_IDX_W-1:0] o_violation_load_ssit_idx,
    output logic [SSIT_IDX_W-1:0] o_violation_store_ssit_idx,

    // NEAR MISS
    output logic [LOAD_PIPES-1:0]                 o_near_train_valid,
    output logic [LOAD_PIPES-1:0][SSIT_IDX_W-1:0] o_near_train_load_ssit_idx,
    output logic [LOAD_PIPES-1:0][  SQ_IDX_W-1:0] o_near_train_sq_idx,
    output logic [LOAD_PIPES-1:0]                 o_near_train_left,
    output logic [LOAD_PIPES-1:0][SSIT_IDX_W-1:0] o_near_store_ssit_idx
);

  localparam int ROB_IDX_W = ROB_ID_W - 1;

  // AGE HELPERS
  function automatic logic rob_older(input logic [ROB_ID_W-1:0] a, input logic [ROB_ID_W-1:0] b);
    if (a[ROB_ID_W-1] == b[ROB_ID_W-1]) return a[ROB_IDX_W-1:0] < b[ROB_IDX_W-1:0];
    return a[ROB_IDX_W-1:0] > b[ROB_IDX_W-1:0];
  endfunction

  function automatic logic rob_same_or_younger(input logic [ROB_ID_W-1:0] id,
                                               input logic [ROB_ID_W-1:0] flush_id);
    return !rob_older(id, flush_id);
  endfunction

  function automatic logic lq_older(input logic [LQ_PTR_W-1:0] a, input logic [LQ_PTR_W-1:0] b);
    if (a[LQ_IDX_W] == b[LQ_IDX_W]) return a[LQ_IDX_W-1:0] < b[LQ_IDX_W-1:0];
    return a[LQ_IDX_W-1:0] > b[LQ_IDX_W-1:0];
  endfunction

  function automatic logic sq_older(input logic [SQ_PTR_W-1:0] a, input logic [SQ_PTR_W-1:0] b);
    if (a[SQ_IDX_W] == b[SQ_IDX_W]) return a[SQ_IDX_W-1:0] < b[SQ_IDX_W-1:0];
    return a[SQ_IDX_W-1:0] > b[SQ_IDX_W-1:0];
  endfunction

  logic [LQ_ENTRIES-1:0][LINE_ADDR_W-1:0] entry_line;

  always_comb begin
    for (int i = 0; i < LQ_ENTRIES; i++) begin
      entry_line[i] = i_dword[i][DWORD_ADDR_W-1:LINE_OFFSET_W-DWORD_OFFSET_W];
    end
  end

  // LINE MARKS
  // The event is registered before its compare with every entry. A load in
  // E2 in the event cycle has its executed bit by then, and one in E2 in the
  // next cycle sampled its way-valid bits before the state write, so its
  // update is compared as well. Marking a load that read the new state costs
  // at most a needless flush.
  logic                   event_valid_r;
  logic [LINE_ADDR_W-1:0] event_line_r;
  logic [ LQ_ENTRIES-1:0] mark_r;
  logic [ LQ_ENTRIES-1:0] mark_nxt;
  logic [ LOAD_PIPES-1:0] upd_done;
  logic [ LOAD_PIPES-1:0] upd_in_event;

  always_comb begin
    for (int p = 0; p < LOAD_PIPES; p++) begin
      upd_done[p] = i_upd_valid[p] && i_upd_outcome[p] == LD_DONE;
      upd_in_event[p] = event_valid_r && upd_done[p] && i_upd_line[p] == event_line_r;
    end
    for (int i = 0; i < LQ_ENTRIES; i++) begin
      logic hit;
      hit = event_valid_r && i_executed[i] && entry_line[i] == event_line_r;
      for (int p = 0; p < LOAD_PIPES; p++) begin
        if (upd_in_event[p] && i_upd_idx[p] == LQ_IDX_W'(i)) hit = 1'b1;
      end
      mark_nxt[i] = !i_alloc_hit[i] && (mark_r[i] || hit);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      event_valid_r <= 1'b0;
      mark_r        <= '0;
    end else begin
      event_valid_r <= i_line_event_valid && i_line_event_invalid;
      mark_r        <= mark_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    event_line_r <= i_line_event_line;
  end

  // LOAD-LOAD CHECK
  // A load that delivers is registered and compared in the next cycle with the
  // marked younger loads of its line. The oldest match is registered, and its
  // request goes out in the cycle after, the delivering load's E4.
  logic [LOAD_PIPES-1:0]                  check_valid_r;
  logic [LOAD_PIPES-1:0][LINE_ADDR_W-1:0] check_line_r;
  logic [LOAD_PIPES-1:0][   LQ_PTR_W-1:0] check_ptr_r;
  logic [LQ_ENTRIES-1:0]                  match;
  logic                                   match_found;
  logic [  LQ_PTR_W-1:0]                  match_ptr;
  logic                                   named_valid_r;
  logic [  LQ_PTR_W-1:0]                  named_ptr_r;
  logic [  LQ_IDX_W-1:0]                  named_idx;
  logic [  ROB_ID_W-1:0]                  named_rob_id;
  logic                                   load_valid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      check_valid_r <= '0;
      named_valid_r <= 1'b0;
    end else begin
      check_valid_r <= upd_done;
      named_valid_r <= match_found;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int p = 0; p < LOAD_PIPES; p++) begin
      check_line_r[p] <= i_upd_line[p];
      check_ptr_r[p]  <= i_entry_ptr[i_upd_idx[p]];
    end
    named_ptr_r <= match_ptr;
  end

  always_comb begin
    for (int i = 0; i < LQ_ENTRIES; i++) begin
      match[i] = 1'b0;
      for (int p = 0; p < LOAD_PIPES; p++) begin
        logic same_line;
        logic younger;
        same_line = entry_line[i] == check_line_r[p];
        younger   = lq_older(check_ptr_r[p], i_entry_ptr[i]);
        if (check_valid_r[p] && same_line && younger) match[i] = 1'b1;
      end
      match[i] = match[i] && i_entry_valid[i] && i_executed[i] && mark_r[i];
    end
  end

  mfl_lq_age_pick #(
      .ENTRIES(LQ_ENTRIES),
      .PICKS  (1),
      .DATA_W (LQ_PTR_W)
  ) u_load_load_pick (
      .i_data (i_entry_ptr),
      .i_valid(match),
      .i_start(i_head_idx),
      .o_valid(match_found),
      .o_data (match_ptr)
  );

  // A flush in the last two cycles that removed the named load freed its
  // entry, and one in this cycle kills it. Younger matches went with it.
  assign named_idx = named_ptr_r[LQ_IDX_W-1:0];
  assign named_rob_id = i_rob_id[named_idx];
  assign load_valid = named_valid_r && i_entry_valid[named_idx] && !i_kill[named_idx];

  // STORE-RESOLVE SEARCH
  // A flush that removes the store also removes every load younger than it, so
  // dropping a flushed violator covers both cases and the store's ROB id is
  // only checked by an assertion. Each candidate also carries whether it is
  // the same as or older than the load named by the load-load check. That bit
  // comes from flops, so choosing between the two requests adds no compare
  // after the pick.
  localparam int VIOLATOR_W = ROB_ID_W + SSIT_IDX_W + 2;

  logic [LQ_ENTRIES-1:0]                 violator;
  logic [LQ_ENTRIES-1:0][VIOLATOR_W-1:0] violator_data;
  logic                                  violator_found;
  logic [VIOLATOR_W-1:0]                 violator_choice;
  logic                                  violator_killed;
  logic                                  violator_first;
  logic [  ROB_ID_W-1:0]                 violator_rob_id;
  logic [SSIT_IDX_W-1:0]                 violator_ssit_idx;
  logic                                  store_valid;

  always_comb begin
    for (int i = 0; i < LQ_ENTRIES; i++) begin
      logic covered;
      covered = i_fwd_valid[i] && sq_older(i_sta_search_sq_ptr, i_fwd_sq_ptr[i]);
      violator[i] = i_entry_valid[i] && i_executed[i] && i_search_older[i] &&
          i_dword[i] == i_sta_search_dword && |(i_mask[i] & i_sta_search_mask) && !covered;
      violator_data[i] = {
        i_kill[i],
        i_entry_ptr[i] == named_ptr_r || lq_older(i_entry_ptr[i], named_ptr_r),
        i_rob_id[i],
        i_ssit_idx[i]
      };
    end
  end

  mfl_lq_age_pick #(
      .ENTRIES(LQ_ENTRIES),
      .PICKS  (1),
      .DATA_W (VIOLATOR_W)
  ) u_violation_pick (
      .i_data (violator_data),
      .i_valid(violator),
      .i_start(i_sta_search_lq_idx),
      .o_valid(violator_found),
      .o_data (violator_choice)
  );

  assign {violator_killed, violator_first, violator_rob_id, violator_ssit_idx} = violator_choice;
  assign store_valid = i_sta_search_valid && violator_found && !violator_killed;

  // VIOLATION OUTPUT
  // Only the older request goes out, and the store's when both name one load.
  // A store's request that loses in its cycle trains nothing.
  logic take_load;

  assign take_load = load_valid && !(store_valid && violator_first);

  assign o_violation_valid = store_valid || load_valid;
  assign o_violation_rob_id = take_load ? named_rob_id : violator_rob_id;
  assign o_violation_train = store_valid && !take_load;
  assign o_violation_load_ssit_idx = violator_ssit_idx;
  assign o_violation_store_ssit_idx = i_sta_search_ssit_idx;

  // NEAR MISS
  // A load that took its data from an older store, or sleeps on one, without
  // having been held on that store was saved only by timing. The pair is sent
  // for training at once rather than at the flush that a later pass may
  // cause. Each pipe has a request port of its own, because aliasing loads
  // often meet their stores in the same cycle.
  logic [LOAD_PIPES-1:0]                 near;
  logic [LOAD_PIPES-1:0][  SQ_PTR_W-1:0] near_sq_ptr;
  logic [LOAD_PIPES-1:0]                 near_valid_r;
  logic [LOAD_PIPES-1:0][SSIT_IDX_W-1:0] near_load_ssit_idx_r;
  logic [LOAD_PIPES-1:0][  SQ_IDX_W-1:0] near_store_sq_idx_r;

  always_comb begin
    for (int p = 0; p < LOAD_PIPES; p++) begin
      logic forwarded;
      logic sleeps_on_store;
      logic held_on_store;
      forwarded = i_upd_outcome[p] == LD_DONE && i_upd_fwd_valid[p];
      sleeps_on_store = i_upd_outcome[p] == LD_SLEEP &&
          (i_upd_wait[p] == WAIT_STD || i_upd_wait[p] == WAIT_SQ_DRAIN);
      near_sq_ptr[p] = forwarded ? i_upd_fwd_sq_ptr[p] : i_upd_wait_sq_ptr[p];
      held_on_store = i_predicted[i_upd_idx[p]] &&
          i_predicted_sq_ptr[i_upd_idx[p]] == near_sq_ptr[p];
      near[p] = i_upd_valid[p] && !held_on_store && (forwarded || sleeps_on_store);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      near_valid_r <= '0;
    end else begin
      near_valid_r <= near;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int p = 0; p < LOAD_PIPES; p++) begin
      near_load_ssit_idx_r[p] <= i_ssit_idx[i_upd_idx[p]];
      near_store_sq_idx_r[p]  <= near_sq_ptr[p][SQ_IDX_W-1:0];
    end
  end

  // A load asleep on WAIT_SQ_DRAIN reads memory only after its store has
  // drained, so it never meets the store in the SQ. The search of a resolving
  // older store finds it instead, and a hit on its bytes is a near miss.
  logic [LQ_ENTRIES-1:0] sleeper;
  logic                  sleeper_found;
  logic [SSIT_IDX_W-1:0] sleeper_ssit_idx;
  logic                  sleeper_valid_r;
  logic [SSIT_IDX_W-1:0] sleeper_ssit_idx_r;
  logic [  SQ_IDX_W-1:0] sleeper_sq_idx_r;

  always_comb begin
    for (int i = 0; i < LQ_ENTRIES; i++) begin
      logic held_on_store;
      held_on_store = i_predicted[i] && i_predicted_sq_ptr[i] == i_sta_search_sq_ptr;
      sleeper[i] = i_entry_valid[i] && i_drain_sleep[i] && i_search_older[i] && !held_on_store &&
          i_dword[i] == i_sta_search_dword && |(i_mask[i] & i_sta_search_mask);
    end
  end

  always_comb begin
    sleeper_found = 1'b0;
    sleeper_ssit_idx = '0;
    for (int i = LQ_ENTRIES - 1; i >= 0; i--) begin
      if (sleeper[i]) begin
        sleeper_found = 1'b1;
        sleeper_ssit_idx = i_ssit_idx[i];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sleeper_valid_r <= 1'b0;
    end else begin
      sleeper_valid_r <= i_sta_search_valid && sleeper_found;
    end
  end

  always_ff @(posedge i_clk) begin
    sleeper_ssit_idx_r <= sleeper_ssit_idx;
    sleeper_sq_idx_r   <= i_sta_search_sq_ptr[SQ_IDX_W-1:0];
  end

  // RECENTLY LEFT STORES
  // A load that reads memory after its store has left the SQ never meets the
  // store there. The last LEFT_STORES stores to leave are kept with the SSIT
  // index they had, because their SQ slots can be reused at once.
  localparam int LEFT_STORES = 4;
  localparam int LEFT_PTR_W = $clog2(LEFT_STORES);

  logic [LEFT_STORES-1:0]                   left_valid_r;
  logic [LEFT_STORES-1:0][DWORD_ADDR_W-1:0] left_dword_r;
  logic [LEFT_STORES-1:0][ DWORD_BYTES-1:0] left_mask_r;
  logic [LEFT_STORES-1:0][    SQ_PTR_W-1:0] left_sq_ptr_r;
  logic [LEFT_STORES-1:0][  SSIT_IDX_W-1:0] left_ssit_idx_r;
  logic [ LEFT_PTR_W-1:0]                   left_wr_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      left_valid_r <= '0;
      left_wr_r    <= '0;
    end else if (i_left_valid) begin
      left_valid_r[left_wr_r] <= 1'b1;
      left_wr_r               <= left_wr_r + LEFT_PTR_W'(1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_left_valid) begin
      left_dword_r[left_wr_r]    <= i_left_dword;
      left_mask_r[left_wr_r]     <= i_left_mask;
      left_sq_ptr_r[left_wr_r]   <= i_left_sq_ptr;
      left_ssit_idx_r[left_wr_r] <= i_left_ssit_idx;
    end
  end

  // A load that completed without a forward is compared in the next cycle,
  // from its entry's dword and mask. It must not have been held on the store.
  logic [LOAD_PIPES-1:0]                 read_valid_r;
  logic [LOAD_PIPES-1:0][  LQ_IDX_W-1:0] read_idx_r;
  logic [LOAD_PIPES-1:0]                 left_found;
  logic [LOAD_PIPES-1:0][SSIT_IDX_W-1:0] left_store_ssit_idx;
  logic [LOAD_PIPES-1:0]                 left_hit_r;
  logic [LOAD_PIPES-1:0][SSIT_IDX_W-1:0] left_load_ssit_idx_r;
  logic [LOAD_PIPES-1:0][SSIT_IDX_W-1:0] left_store_ssit_idx_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_valid_r <= '0;
    end else begin
      for (int p = 0; p < LOAD_PIPES; p++) begin
        read_valid_r[p] <= i_upd_valid[p] && i_upd_outcome[p] == LD_DONE && !i_upd_fwd_valid[p];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    read_idx_r <= i_upd_idx;
  end

  always_comb begin
    for (int p = 0; p < LOAD_PIPES; p++) begin
      left_found[p] = 1'b0;
      left_store_ssit_idx[p] = '0;
      for (int k = 0; k < LEFT_STORES; k++) begin
        logic held_on_store;
        held_on_store = i_predicted[read_idx_r[p]] &&
            i_predicted_sq_ptr[read_idx_r[p]] == left_sq_ptr_r[k];
        if (read_valid_r[p] && i_entry_valid[read_idx_r[p]] && left_valid_r[k] && !held_on_store &&
            left_dword_r[k] == i_dword[read_idx_r[p]] && |(left_mask_r[k] & i_mask[read_idx_r[p]])) begin
          left_found[p] = 1'b1;
          left_store_ssit_idx[p] = left_ssit_idx_r[k];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      left_hit_r <= '0;
    end else begin
      left_hit_r <= left_found;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int p = 0; p < LOAD_PIPES; p++) begin
      left_load_ssit_idx_r[p]  <= i_ssit_idx[read_idx_r[p]];
      left_store_ssit_idx_r[p] <= left_store_ssit_idx[p];
    end
  end

  // REQUEST PORTS
  // Port p carries its pipe's near miss, or else a read after the store left
  // on that pipe. A search's near miss takes the lowest port left idle, and
  // is dropped when there is none.
  logic [LOAD_PIPES-1:0] port_busy;
  logic                  sleeper_placed;

  always_comb begin
    sleeper_placed = 1'b0;
    for (int p = 0; p < LOAD_PIPES; p++) begin
      port_busy[p] = near_valid_r[p] || left_hit_r[p];
      o_near_train_valid[p] = port_busy[p];
      o_near_train_left[p] = !near_valid_r[p] && left_hit_r[p];
      o_near_store_ssit_idx[p] = left_store_ssit_idx_r[p];
      o_near_train_load_ssit_idx[p] = near_valid_r[p] ? near_load_ssit_idx_r[p] :
          left_load_ssit_idx_r[p];
      o_near_train_sq_idx[p] = near_store_sq_idx_r[p];
      if (!port_busy[p] && sleeper_valid_r && !sleeper_placed) begin
        sleeper_placed = 1'b1;
        o_near_train_valid[p] = 1'b1;
        o_near_train_left[p] = 1'b0;
        o_near_train_load_ssit_idx[p] = sleeper_ssit_idx_r;
        o_near_train_sq_idx[p] = sleeper_sq_idx_r;
      end
    end
  end

  // ASSERTIONS
  logic store_flushed;
  logic load_flushed;
  logic load_older;

  assign store_flushed = i_flush_valid && rob_same_or_younger(i_sta_search_rob_id, i_flush_rob_id);
  assign load_flushed = i_flush_valid && rob_same_or_younger(o_violation_rob_id, i_flush_rob_id);
  assign load_older = rob_older(named_rob_id, violator_rob_id);

  a_flushed_store_finds_nothing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(store_valid && store_flushed));

  a_violation_survives_flush :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_violation_valid && load_flushed));

  a_marks_on_executed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (mark_r & i_entry_valid & ~i_executed) == '0);

  a_train_with_violation :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_violation_train |-> o_violation_valid);

  a_older_request_wins :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      load_valid && store_valid |-> take_load == load_older);

endmodule
