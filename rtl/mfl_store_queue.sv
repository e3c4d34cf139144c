// Store queue entries from allocation to drain, with retire, flush and DTLB replay.
module mfl_store_queue
  import mfl_pkg::*;
#(
    parameter int LOAD_PIPES = BUILD_CFG.load_pipes,
    parameter int LQ_ENTRIES = BUILD_CFG.lq_entries,
    parameter int SQ_ENTRIES = BUILD_CFG.sq_entries,
    parameter int ROB_ID_W = ROB_ID_W_DEFAULT,
    parameter int PREG_W = PREG_W_DEFAULT,
    localparam int LQ_IDX_W = $clog2(LQ_ENTRIES),
    localparam int LQ_PTR_W = LQ_IDX_W + 1,
    localparam int SQ_IDX_W = $clog2(SQ_ENTRIES),
    localparam int SQ_PTR_W = SQ_IDX_W + 1,
    localparam int SQ_CNT_W = $clog2(SQ_ENTRIES + 1),
    localparam int DWORD_IN_PAGE_W = PAGE_OFFSET_W - DWORD_OFFSET_W
) (
    input logic i_clk,
    input logic i_rst_n,

    // ALLOCATION
    input logic      [ALLOC_LANES-1:0]               i_alloc_valid,
    input logic      [ALLOC_LANES-1:0][SQ_PTR_W-1:0] i_alloc_ptr,
    input logic      [ALLOC_LANES-1:0][LQ_PTR_W-1:0] i_alloc_lq_ptr,
    input uop_kind_e [ALLOC_LANES-1:0]               i_alloc_kind,
    input logic      [ALLOC_LANES-1:0][ROB_ID_W-1:0] i_alloc_rob_id,
    input logic      [ALLOC_LANES-1:0][    VA_W-1:0] i_alloc_pc,

    // STORE-SET LINKS AND READINESS
    input  logic [ALLOC_LANES-1:0]               i_link_valid,
    input  logic [ALLOC_LANES-1:0][SQ_PTR_W-1:0] i_link_sq_ptr,
    input  logic [ALLOC_LANES-1:0]               i_link_prev_valid,
    input  logic [ALLOC_LANES-1:0][SQ_PTR_W-1:0] i_link_prev_sq_ptr,
    output logic [ SQ_ENTRIES-1:0]               o_st_ready,
    input  logic [ALLOC_LANES-1:0]               i_std_alloc_valid,
    input  logic [ALLOC_LANES-1:0][SQ_PTR_W-1:0] i_std_alloc_ptr,
    output logic [   SQ_PTR_W-1:0]               o_tail_ptr,
    output logic [   SQ_CNT_W-1:0]               o_free,

    // RETIRE AND FLUSH
    input logic      [RETIRE_LANES-1:0]               i_retire_valid,
    input uop_kind_e [RETIRE_LANES-1:0]               i_retire_kind,
    input logic      [RETIRE_LANES-1:0][ROB_ID_W-1:0] i_retire_rob_id,
    input logic                                       i_flush_valid,
    input logic      [    ROB_ID_W-1:0]               i_flush_rob_id,

    // STA WRITE FROM S2
    input  logic                           i_sta_valid,
    input  logic        [    SQ_IDX_W-1:0] i_sta_idx,
    input  sta_status_e                    i_sta_status,
    input  exc_cause_e                     i_sta_cause,
    input  logic        [        VA_W-1:0] i_sta_va,
    input  mem_size_e                      i_sta_size,
    input  logic        [DWORD_ADDR_W-1:0] i_sta_dword,
    input  logic        [ DWORD_BYTES-1:0] i_sta_mask,
    input  amo_func_e                      i_sta_amo_func,
    input  logic        [      PREG_W-1:0] i_sta_dest,
    output logic        [    LQ_PTR_W-1:0] o_sta_lq_ptr,
    output logic        [    SQ_PTR_W-1:0] o_sta_ptr,
    output logic        [  SSIT_IDX_W-1:0] o_sta_ssit_idx,

    // STA ISSUE KIND AND DTLB MISS REPLAY
    input  logic      [SQ_IDX_W-1:0] i_sta_issue_sq_idx,
    output uop_kind_e                o_sta_issue_kind,
    input  logic                     i_tlb_refill,
    output logic                     o_sta_issue_ready,
    output logic                     o_sta_replay_valid,
    output logic      [SQ_IDX_W-1:0] o_sta_replay_idx,
    output uop_kind_e                o_sta_replay_kind,
    output logic      [    VA_W-1:0] o_sta_replay_va,
    output mem_size_e                o_sta_replay_size,
    output logic      [ROB_ID_W-1:0] o_sta_replay_rob_id,
    output amo_func_e                o_sta_replay_amo_func,
    output logic      [  PREG_W-1:0] o_sta_replay_dest,

    // STD WRITE
    input logic                i_std_valid,
    input logic [SQ_IDX_W-1:0] i_std_idx,
    input logic [    XLEN-1:0] i_std_data,

    // LOAD SEARCH
    input  logic [LOAD_PIPES-1:0]                      i_filter_valid,
    input  logic [LOAD_PIPES-1:0][          PPN_W-1:0] i_filter_ppn,
    input  logic [LOAD_PIPES-1:0]                      i_search_valid,
    input  logic [LOAD_PIPES-1:0][DWORD_IN_PAGE_W-1:0] i_search_offset,
    input  logic [LOAD_PIPES-1:0][    DWORD_BYTES-1:0] i_search_mask,
    input  logic [LOAD_PIPES-1:0][       SQ_PTR_W-1:0] i_search_sq_ptr,
    output logic [LOAD_PIPES-1:0]                      o_fwd_hit,
    output logic [LOAD_PIPES-1:0][       SQ_PTR_W-1:0] o_fwd_sq_ptr,
    output logic [LOAD_PIPES-1:0]                      o_fwd_cover,
    output logic [LOAD_PIPES-1:0]                      o_fwd_alone,
    output logic [LOAD_PIPES-1:0]                      o_fwd_data_valid,
    output logic [LOAD_PIPES-1:0][          PPN_W-1:0] o_fwd_ppn,
    output logic [LOAD_PIPES-1:0][    PAGE_HINT_W-1:0] o_fwd_page_hint,
    output logic [LOAD_PIPES-1:0][           XLEN-1:0] o_fwd_data,

    // STATUS
    output logic [SQ_ENTRIES-1:0] o_data_valid,
    output logic [  SQ_PTR_W-1:0] o_head_ptr,
    output logic                  o_committed_empty,

    // SEQUENCER
    output logic                          o_sq_head_valid,
    output uop_kind_e                     o_sq_head_kind,
    output logic       [    ROB_ID_W-1:0] o_sq_head_rob_id,
    output logic                          o_sq_head_pending,
    output logic                          o_sq_head_addr_valid,
    output logic                          o_sq_head_fault,
    output exc_cause_e                    o_sq_head_cause,
    output logic       [        VA_W-1:0] o_sq_head_va,
    output logic       [DWORD_ADDR_W-1:0] o_sq_head_dword,
    output mem_size_e                     o_sq_head_size,
    output amo_func_e                     o_sq_head_amo_func,
    output logic       [      PREG_W-1:0] o_sq_head_dest,
    output logic                          o_sq_head_data_valid,
    output logic       [        XLEN-1:0] o_sq_head_data,
    input  logic                          i_seq_done,
    output logic                          o_sq_barrier_valid,
    output logic       [    SQ_PTR_W-1:0] o_sq_barrier_ptr,

    // DRAIN
    output logic                    o_drain_valid,
    output logic [DWORD_ADDR_W-1:0] o_drain_dword,
    output logic [ DWORD_BYTES-1:0] o_drain_mask,
    output logic [        XLEN-1:0] o_drain_data,
    input  logic                    i_drain_ready
);

  localparam int LANE_CNT_W = $clog2(ALLOC_LANES + 1);
  localparam int SQ_SUM_W = SQ_IDX_W + 1;

  // HELPERS
  function automatic logic [SQ_PTR_W-1:0] advance(input logic [SQ_PTR_W-1:0] ptr,
                                                  input logic [LANE_CNT_W-1:0] amount);
    logic [SQ_SUM_W-1:0] sum;
    sum = {1'b0, ptr[SQ_IDX_W-1:0]} + SQ_SUM_W'(amount);
    if (sum >= SQ_SUM_W'(SQ_ENTRIES)) begin
      return {~ptr[SQ_IDX_W], SQ_IDX_W'(sum - SQ_SUM_W'(SQ_ENTRIES))};
    end
    return {ptr[SQ_IDX_W], sum[SQ_IDX_W-1:0]};
  endfunction

  function automatic logic [SQ_CNT_W-1:0] distance(input logic [SQ_PTR_W-1:0] from_ptr,
                                                   input logic [SQ_PTR_W-1:0] to_ptr);
    if (from_ptr[SQ_IDX_W] == to_ptr[SQ_IDX_W]) begin
      return SQ_CNT_W'(to_ptr[SQ_IDX_W-1:0]) - SQ_CNT_W'(from_ptr[SQ_IDX_W-1:0]);
    end
    return SQ_CNT_W'(SQ_ENTRIES) - SQ_CNT_W'(from_ptr[SQ_IDX_W-1:0]) +
        SQ_CNT_W'(to_ptr[SQ_IDX_W-1:0]);
  endfunction

  function automatic logic same_or_younger(input logic [ROB_ID_W-1:0] rob_id,
                                           input logic [ROB_ID_W-1:0] flush_rob_id);
    if (rob_id[ROB_ID_W-1] == flush_rob_id[ROB_ID_W-1]) begin
      return rob_id[ROB_ID_W-2:0] >= flush_rob_id[ROB_ID_W-2:0];
    end
    return rob_id[ROB_ID_W-2:0] < flush_rob_id[ROB_ID_W-2:0];
  endfunction

  function automatic logic older(input logic [SQ_PTR_W-1:0] a, input logic [SQ_PTR_W-1:0] b);
    if (a[SQ_IDX_W] == b[SQ_IDX_W]) begin
      return a[SQ_IDX_W-1:0] < b[SQ_IDX_W-1:0];
    end
    return a[SQ_IDX_W-1:0] > b[SQ_IDX_W-1:0];
  endfunction

  function automatic logic [SQ_ENTRIES-1:0] oldest(input logic [SQ_ENTRIES-1:0] request);
    logic [SQ_ENTRIES-1:0] below;
    below = request << 1;
    for (int step = 1; step < SQ_ENTRIES; step = step * 2) begin
      below = below | (below << step);
    end
    return request & ~below;
  endfunction

  function automatic logic [SQ_IDX_W-1:0] encode(input logic [SQ_ENTRIES-1:0] onehot);
    logic [SQ_IDX_W-1:0] index;
    index = '0;
    for (int entry = 0; entry < SQ_ENTRIES; entry++) begin
      if (onehot[entry]) begin
        index = index | SQ_IDX_W'(entry);
      end
    end
    return index;
  endfunction

  function automatic logic [DWORD_OFFSET_W-1:0] low_byte(input logic [DWORD_BYTES-1:0] mask);
    for (int lane = 0; lane < DWORD_BYTES; lane++) begin
      if (mask[lane]) begin
        return DWORD_OFFSET_W'(lane);
      end
    end
    return '0;
  endfunction

  // ENTRY STATE
  logic [SQ_ENTRIES-1:0] valid_r;
  logic [SQ_ENTRIES-1:0] wrap_r;  // wrap bit of the entry pointer
  uop_kind_e [SQ_ENTRIES-1:0] kind_r;
  logic [SQ_ENTRIES-1:0][ROB_ID_W-1:0] sta_rob_id_r;
  logic [SQ_ENTRIES-1:0][ROB_ID_W-1:0] std_rob_id_r;
  logic [SQ_ENTRIES-1:0] std_alloc_r;
  logic [SQ_ENTRIES-1:0][LQ_PTR_W-1:0] lq_ptr_r;
  logic [SQ_ENTRIES-1:0] sta_retired_r;
  logic [SQ_ENTRIES-1:0] std_retired_r;
  logic [SQ_ENTRIES-1:0] addr_valid_r;
  logic [SQ_ENTRIES-1:0] fault_r;
  exc_cause_e [SQ_ENTRIES-1:0] cause_r;
  logic [SQ_ENTRIES-1:0] pending_r;  // FENCE, AMO, LR or SC not yet completed
  logic [SQ_ENTRIES-1:0] tlb_wait_r;  // DTLB miss, no refill seen yet
  logic [SQ_ENTRIES-1:0] tlb_ready_r;  // refill seen, replay not yet picked
  logic [SQ_ENTRIES-1:0][VA_W-1:0] addr_r;  // VA while waiting, PA[55:3] once translated
  mem_size_e [SQ_ENTRIES-1:0] size_r;
  amo_func_e [SQ_ENTRIES-1:0] amo_func_r;
  logic [SQ_ENTRIES-1:0][PREG_W-1:0] dest_r;
  logic [SQ_ENTRIES-1:0][DWORD_BYTES-1:0] mask_r;
  logic [SQ_ENTRIES-1:0][DWORD_OFFSET_W-1:0] byte_offset_r;
  logic [SQ_ENTRIES-1:0][PAGE_HINT_W-1:0] page_hint_r;  // low VPN bits of the store
  logic [SQ_ENTRIES-1:0] data_valid_r;
  logic [SQ_ENTRIES-1:0][XLEN-1:0] data_r;
  logic [SQ_ENTRIES-1:0][SSIT_IDX_W-1:0] ssit_idx_r;
  logic [SQ_ENTRIES-1:0] link_valid_r;  // an older store of the set was named at allocation
  logic [SQ_ENTRIES-1:0][SQ_PTR_W-1:0] link_ptr_r;
  logic [SQ_ENTRIES-1:0] addr_chain_r;  // own address and every linked older one
  logic [SQ_ENTRIES-1:0] st_ready_r;

  // QUEUE POINTERS
  logic [SQ_PTR_W-1:0] head_r;
  logic [SQ_PTR_W-1:0] tail_r;
  logic [SQ_PTR_W-1:0] sta_retire_ptr_r;  // oldest entry whose STA has not retired
  logic [SQ_PTR_W-1:0] sta_last_ptr_r;  // youngest entry whose STA, LR, SC, AMO or FENCE retired
  logic [SQ_CNT_W-1:0] free_r;
  logic [SQ_IDX_W-1:0] head_idx;

  assign head_idx = head_r[SQ_IDX_W-1:0];

  // ALLOCATION DECODE
  logic      [ALLOC_LANES-1:0][LANE_CNT_W-1:0] alloc_offset;
  logic      [ LANE_CNT_W-1:0]                 alloc_count;
  logic      [ SQ_ENTRIES-1:0]                 alloc_write;
  uop_kind_e [ SQ_ENTRIES-1:0]                 alloc_kind;
  logic      [ SQ_ENTRIES-1:0]                 alloc_wrap;
  logic      [ SQ_ENTRIES-1:0][  ROB_ID_W-1:0] alloc_rob_id;
  logic      [ SQ_ENTRIES-1:0][  LQ_PTR_W-1:0] alloc_lq_ptr;
  logic      [ SQ_ENTRIES-1:0][SSIT_IDX_W-1:0] alloc_ssit_idx;
  logic      [ SQ_ENTRIES-1:0]                 std_alloc_write;
  logic      [ SQ_ENTRIES-1:0][  ROB_ID_W-1:0] std_alloc_rob_id;
  logic      [ SQ_ENTRIES-1:0]                 alloc_seq;
  logic      [ SQ_ENTRIES-1:0]                 alloc_no_std;

  always_comb begin
    alloc_count = '0;
    for (int lane = 0; lane < ALLOC_LANES; lane++) begin
      alloc_offset[lane] = alloc_count;
      alloc_count        = alloc_count + LANE_CNT_W'(i_alloc_valid[lane]);
    end
  end

  always_comb begin
    alloc_write      = '0;
    alloc_seq        = '0;
    alloc_no_std     = '0;
    alloc_kind       = kind_r;
    alloc_wrap       = wrap_r;
    alloc_rob_id     = sta_rob_id_r;
    alloc_lq_ptr     = lq_ptr_r;
    alloc_ssit_idx   = ssit_idx_r;
    std_alloc_write  = '0;
    std_alloc_rob_id = std_rob_id_r;
    for (int lane = 0; lane < ALLOC_LANES; lane++) begin
      for (int entry = 0; entry < SQ_ENTRIES; entry++) begin
        if (i_alloc_valid[lane] && i_alloc_ptr[lane][SQ_IDX_W-1:0] == SQ_IDX_W'(entry)) begin
          alloc_write[entry] = 1'b1;
          alloc_kind[entry] = i_alloc_kind[lane];
          alloc_wrap[entry] = i_alloc_ptr[lane][SQ_IDX_W];
          alloc_rob_id[entry] = i_alloc_rob_id[lane];
          alloc_lq_ptr[entry] = i_alloc_lq_ptr[lane];
          alloc_ssit_idx[entry] = ssit_index(i_alloc_pc[lane]);
          alloc_seq[entry] = is_seq_kind(i_alloc_kind[lane]);
          alloc_no_std[entry] = i_alloc_kind[lane] inside {UOP_LR, UOP_FENCE};
        end
        if (i_std_alloc_valid[lane] &&
            i_std_alloc_ptr[lane][SQ_IDX_W-1:0] == SQ_IDX_W'(entry)) begin
          std_alloc_write[entry]  = 1'b1;
          std_alloc_rob_id[entry] = i_alloc_rob_id[lane];
        end
      end
    end
  end

  // RETIRE DECODE
  // An STD retires right after its STA, SC or AMO in program order, in the
  // same group or a later one, so it names the entry of the nearest earlier
  // retire that holds one. LR and FENCE entries have no STD to skip.
  logic [RETIRE_LANES-1:0]               sta_retire_lane;
  logic [RETIRE_LANES-1:0]               std_retire_lane;
  logic [RETIRE_LANES-1:0][SQ_PTR_W-1:0] sta_retire_target;
  logic [RETIRE_LANES-1:0][SQ_PTR_W-1:0] std_retire_target;
  logic [  LANE_CNT_W-1:0]               sta_retire_count;
  logic [  SQ_ENTRIES-1:0]               sta_retire_write;
  logic [  SQ_ENTRIES-1:0]               std_retire_write;

  always_comb begin
    sta_retire_count = '0;
    for (int lane = 0; lane < RETIRE_LANES; lane++) begin
      sta_retire_lane[lane] = i_retire_valid[lane] && i_retire_kind[lane] != UOP_LOAD &&
          i_retire_kind[lane] != UOP_STD;
      std_retire_lane[lane] = i_retire_valid[lane] && i_retire_kind[lane] == UOP_STD;
      sta_retire_target[lane] = advance(sta_retire_ptr_r, sta_retire_count);
      std_retire_target[lane] = advance(sta_last_ptr_r, sta_retire_count);
      sta_retire_count = sta_retire_count + LANE_CNT_W'(sta_retire_lane[lane]);
    end
  end

  always_comb begin
    sta_retire_write = '0;
    std_retire_write = '0;
    for (int lane = 0; lane < RETIRE_LANES; lane++) begin
      for (int entry = 0; entry < SQ_ENTRIES; entry++) begin
        if (sta_retire_lane[lane] &&
            sta_retire_target[lane][SQ_IDX_W-1:0] == SQ_IDX_W'(entry)) begin
          sta_retire_write[entry] = 1'b1;
        end
        if (std_retire_lane[lane] &&
            std_retire_target[lane][SQ_IDX_W-1:0] == SQ_IDX_W'(entry)) begin
          std_retire_write[entry] = 1'b1;
        end
      end
    end
  end

  // FLUSH
  // Only entries whose STA has not retired are compared, because a committed
  // store can wait at the head long enough for its ROB id to alias.
  logic [SQ_ENTRIES-1:0] flush_remove;
  logic [SQ_ENTRIES-1:0] flush_first;
  logic                  flush_any;
  logic [  SQ_PTR_W-1:0] flush_tail;

  always_comb begin
    for (int entry = 0; entry < SQ_ENTRIES; entry++) begin
      flush_remove[entry] = i_flush_valid && valid_r[entry] && !sta_retired_r[entry] &&
          same_or_younger(sta_rob_id_r[entry], i_flush_rob_id);
    end
    for (int entry = 0; entry < SQ_ENTRIES; entry++) begin
      flush_first[entry] = flush_remove[entry] &&
          (!flush_remove[(entry + SQ_ENTRIES - 1) % SQ_ENTRIES] || head_idx == SQ_IDX_W'(entry));
    end
  end

  assign flush_any  = |flush_remove;
  assign flush_tail = {|(flush_first & wrap_r), encode(flush_first)};

  // STA AND STD WRITE DECODE
  logic [SQ_ENTRIES-1:0] sta_write;
  logic [SQ_ENTRIES-1:0] std_write;
  logic                  sta_ok;
  logic                  sta_miss;
  logic                  sta_fault;

  assign sta_ok    = i_sta_status == STA_OK;
  assign sta_miss  = i_sta_status == STA_TLB_MISS;
  assign sta_fault = i_sta_status == STA_FAULT;

  always_comb begin
    for (int entry = 0; entry < SQ_ENTRIES; entry++) begin
      sta_write[entry] = i_sta_valid && i_sta_idx == SQ_IDX_W'(entry);
      std_write[entry] = i_std_valid && i_std_idx == SQ_IDX_W'(entry);
    end
  end

  assign o_sta_lq_ptr = lq_ptr_r[i_sta_idx];
  assign o_sta_ptr    = {wrap_r[i_sta_idx], i_sta_idx};
  assign o_sta_ssit_idx = ssit_idx_r[i_sta_idx];
  assign o_sta_issue_kind = kind_r[i_sta_issue_sq_idx];

  // DRAIN
  logic                  head_committed;
  logic                  head_drains;
  logic                  head_leaves;
  logic [SQ_ENTRIES-1:0] head_leave_write;

  assign head_committed = valid_r[head_idx] && sta_retired_r[head_idx] && std_retired_r[head_idx];
  assign head_drains = head_committed && kind_r[head_idx] == UOP_STA && !fault_r[head_idx];
  assign head_leaves = head_drains ? i_drain_ready : head_committed;

  always_comb begin
    for (int entry = 0; entry < SQ_ENTRIES; entry++) begin
      head_leave_write[entry] = head_leaves && head_idx == SQ_IDX_W'(entry);
    end
  end

  assign o_drain_valid     = head_drains;
  assign o_drain_dword     = addr_r[head_idx][DWORD_ADDR_W-1:0];
  assign o_drain_mask      = mask_r[head_idx];
  assign o_drain_data      = data_r[head_idx] << {byte_offset_r[head_idx], 3'b000};
  assign o_committed_empty = !head_committed;

  // SEQUENCER HEAD VIEW
  // The SQ keeps a PA for a translated entry and a VA otherwise. A translated
  // entry shows its page offset in the VA's low bits, which is all the
  // sequencer takes from the VA of an access that did not fault.
  logic [SQ_ENTRIES-1:0] seq_done_write;
  logic [      VA_W-1:0] head_offset_va;

  always_comb begin
    for (int entry = 0; entry < SQ_ENTRIES; entry++) begin
      seq_done_write[entry] = i_seq_done && head_idx == SQ_IDX_W'(entry);
    end
  end

  assign head_offset_va = VA_W'({addr_r[head_idx][DWORD_IN_PAGE_W-1:0], byte_offset_r[head_idx]});

  assign o_sq_head_valid = valid_r[head_idx];
  assign o_sq_head_kind = kind_r[head_idx];
  assign o_sq_head_rob_id = sta_rob_id_r[head_idx];
  assign o_sq_head_pending = pending_r[head_idx];
  assign o_sq_head_addr_valid = addr_valid_r[head_idx] || fault_r[head_idx];
  assign o_sq_head_fault = fault_r[head_idx];
  assign o_sq_head_cause = cause_r[head_idx];
  assign o_sq_head_va = fault_r[head_idx] ? addr_r[head_idx] : head_offset_va;
  assign o_sq_head_dword = addr_r[head_idx][DWORD_ADDR_W-1:0];
  assign o_sq_head_size = size_r[head_idx];
  assign o_sq_head_amo_func = amo_func_r[head_idx];
  assign o_sq_head_dest = dest_r[head_idx];
  assign o_sq_head_data_valid = data_valid_r[head_idx];
  assign o_sq_head_data = data_r[head_idx];

  // DTLB MISS REPLAY PICK
  // The pick runs from flops only and names the oldest entry whose refill was
  // seen by the end of the previous cycle. A pick removed by this cycle's flush
  // is dropped, and every younger waiting entry goes with it.
  logic [SQ_ENTRIES-1:0] replay_request;
  logic [SQ_ENTRIES-1:0] head_lap;
  logic [SQ_ENTRIES-1:0] replay_upper;
  logic [SQ_ENTRIES-1:0] replay_lower;
  logic [SQ_ENTRIES-1:0] replay_pick;
  logic                  replay_valid_nxt;
  logic [  SQ_IDX_W-1:0] replay_idx_nxt;

  always_comb begin
    for (int entry = 0; entry < SQ_ENTRIES; entry++) begin
      head_lap[entry] = SQ_IDX_W'(entry) >= head_idx;
    end
  end

  assign replay_request = valid_r & tlb_ready_r;
  assign replay_upper   = replay_request & head_lap;
  assign replay_lower   = replay_request & ~head_lap;
  assign replay_pick    = |replay_upper ? oldest(replay_upper) : oldest(replay_lower);
  assign replay_valid_nxt = |replay_request && !(|(replay_pick & flush_remove));
  assign replay_idx_nxt = encode(replay_pick);

  logic                     replay_valid_r;
  logic      [SQ_IDX_W-1:0] replay_idx_r;
  uop_kind_e                replay_kind_r;
  logic      [    VA_W-1:0] replay_va_r;
  mem_size_e                replay_size_r;
  logic      [ROB_ID_W-1:0] replay_rob_id_r;
  amo_func_e                replay_amo_func_r;
  logic      [  PREG_W-1:0] replay_dest_r;
  logic                     issue_ready_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      replay_valid_r <= 1'b0;
      issue_ready_r  <= 1'b1;
    end else begin
      replay_valid_r <= replay_valid_nxt;
      issue_ready_r  <= !replay_valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (replay_valid_nxt) begin
      replay_idx_r      <= replay_idx_nxt;
      replay_kind_r     <= kind_r[replay_idx_nxt];
      replay_va_r       <= addr_r[replay_idx_nxt];
      replay_size_r     <= size_r[replay_idx_nxt];
      replay_rob_id_r   <= sta_rob_id_r[replay_idx_nxt];
      replay_amo_func_r <= amo_func_r[replay_idx_nxt];
      replay_dest_r     <= dest_r[replay_idx_nxt];
    end
  end

  assign o_sta_issue_ready     = issue_ready_r;
  assign o_sta_replay_valid    = replay_valid_r;
  assign o_sta_replay_idx      = replay_idx_r;
  assign o_sta_replay_kind     = replay_kind_r;
  assign o_sta_replay_va       = replay_va_r;
  assign o_sta_replay_size     = replay_size_r;
  assign o_sta_replay_rob_id   = replay_rob_id_r;
  assign o_sta_replay_amo_func = replay_amo_func_r;
  assign o_sta_replay_dest     = replay_dest_r;

  // BARRIER POINTER
  // The oldest pending entry is picked from flops and registered, so the
  // pointer lags allocation and flushes by two cycles. A completion takes
  // effect in its own cycle. Only the oldest pending entry completes, so when
  // the registered pointer names the completing head, a second register with
  // the pending entry behind it is shown instead. That register also takes
  // the last allocation group, to avoid releasing a load for one cycle when a
  // new barrier follows closely.
  logic [ SQ_ENTRIES-1:0] barrier_request;
  logic [ SQ_ENTRIES-1:0] barrier_upper;
  logic [ SQ_ENTRIES-1:0] barrier_lower;
  logic [ SQ_ENTRIES-1:0] barrier_first;
  logic [ SQ_ENTRIES-1:0] behind_upper;
  logic [ SQ_ENTRIES-1:0] behind_lower;
  logic [ SQ_ENTRIES-1:0] behind_request;
  logic [ SQ_ENTRIES-1:0] behind_pick;
  logic [   SQ_PTR_W-1:0] first_ptr;
  logic [   SQ_PTR_W-1:0] behind_ptr;
  logic                   barrier_valid_nxt;
  logic [   SQ_PTR_W-1:0] barrier_ptr_nxt;
  logic                   barrier_valid_r;
  logic [   SQ_PTR_W-1:0] barrier_ptr_r;
  logic [ALLOC_LANES-1:0] alloc_barrier;
  logic [   SQ_PTR_W-1:0] alloc_barrier_ptr;
  logic                   next_valid_nxt;
  logic [   SQ_PTR_W-1:0] next_ptr_nxt;
  logic                   next_valid_r;
  logic [   SQ_PTR_W-1:0] next_ptr_r;
  logic                   barrier_done;

  // Oldest and second oldest pending entries
  assign barrier_request   = valid_r & pending_r;
  assign barrier_upper     = barrier_request & head_lap;
  assign barrier_lower     = barrier_request & ~head_lap;
  assign barrier_first     = |barrier_upper ? oldest(barrier_upper) : oldest(barrier_lower);
  assign behind_request    = barrier_request & ~barrier_first;
  assign behind_upper      = behind_request & head_lap;
  assign behind_lower      = behind_request & ~head_lap;
  assign behind_pick       = |behind_upper ? oldest(behind_upper) : oldest(behind_lower);
  assign first_ptr         = {|(barrier_first & wrap_r), encode(barrier_first)};
  assign behind_ptr        = {|(behind_pick & wrap_r), encode(behind_pick)};

  // Completed entry left out
  assign barrier_valid_nxt = i_seq_done ? |behind_request : |barrier_request;
  assign barrier_ptr_nxt   = i_seq_done ? behind_ptr : first_ptr;

  // Oldest barrier of the allocation group
  always_comb begin
    alloc_barrier_ptr = '0;
    for (int lane = ALLOC_LANES - 1; lane >= 0; lane--) begin
      alloc_barrier[lane] = i_alloc_valid[lane] && is_seq_kind(i_alloc_kind[lane]);
      if (alloc_barrier[lane]) begin
        alloc_barrier_ptr = i_alloc_ptr[lane];
      end
    end
  end

  assign next_valid_nxt = |behind_request || |alloc_barrier;
  assign next_ptr_nxt   = |behind_request ? behind_ptr : alloc_barrier_ptr;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      barrier_valid_r <= 1'b0;
      next_valid_r    <= 1'b0;
    end else begin
      barrier_valid_r <= barrier_valid_nxt;
      next_valid_r    <= next_valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    barrier_ptr_r <= barrier_ptr_nxt;
    next_ptr_r    <= next_ptr_nxt;
  end

  assign barrier_done = i_seq_done && barrier_valid_r && barrier_ptr_r == head_r;
  assign o_sq_barrier_valid = barrier_done ? next_valid_r : barrier_valid_r;
  assign o_sq_barrier_ptr = barrier_done ? next_ptr_r : barrier_ptr_r;

  // ENTRY UPDATE
  for (genvar entry = 0; entry < SQ_ENTRIES; entry++) begin : g_entry
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        valid_r[entry]       <= 1'b0;
        std_alloc_r[entry]   <= 1'b0;
        sta_retired_r[entry] <= 1'b0;
        std_retired_r[entry] <= 1'b0;
        addr_valid_r[entry]  <= 1'b0;
        fault_r[entry]       <= 1'b0;
        tlb_wait_r[entry]    <= 1'b0;
        tlb_ready_r[entry]   <= 1'b0;
        data_valid_r[entry]  <= 1'b0;
        pending_r[entry]     <= 1'b0;
      end else begin
        if (alloc_write[entry]) begin
          valid_r[entry] <= 1'b1;
        end else if (flush_remove[entry] || head_leave_write[entry]) begin
          valid_r[entry] <= 1'b0;
        end

        if (std_alloc_write[entry]) begin
          std_alloc_r[entry] <= 1'b1;
        end else if (alloc_write[entry]) begin
          std_alloc_r[entry] <= 1'b0;
        end

        if (alloc_write[entry]) begin
          sta_retired_r[entry] <= 1'b0;
        end else if (sta_retire_write[entry]) begin
          sta_retired_r[entry] <= 1'b1;
        end

        if (alloc_write[entry]) begin
          std_retired_r[entry] <= alloc_no_std[entry];
        end else if (std_retire_write[entry]) begin
          std_retired_r[entry] <= 1'b1;
        end

        if (alloc_write[entry]) begin
          pending_r[entry] <= alloc_seq[entry];
        end else if (seq_done_write[entry] || flush_remove[entry]) begin
          pending_r[entry] <= 1'b0;
        end

        if (alloc_write[entry]) begin
          addr_valid_r[entry] <= 1'b0;
          fault_r[entry]      <= 1'b0;
          tlb_wait_r[entry]   <= 1'b0;
          tlb_ready_r[entry]  <= 1'b0;
        end else if (sta_write[entry]) begin
          addr_valid_r[entry] <= sta_ok;
          fault_r[entry]      <= sta_fault;
          tlb_wait_r[entry]   <= sta_miss && !i_tlb_refill;
          tlb_ready_r[entry]  <= sta_miss && i_tlb_refill;
        end else if (replay_pick[entry]) begin
          tlb_ready_r[entry] <= 1'b0;
        end else if (tlb_wait_r[entry] && i_tlb_refill) begin
          tlb_wait_r[entry]  <= 1'b0;
          tlb_ready_r[entry] <= 1'b1;
        end

        if (alloc_write[entry]) begin
          data_valid_r[entry] <= 1'b0;
        end else if (std_write[entry]) begin
          data_valid_r[entry] <= 1'b1;
        end
      end
    end

    always_ff @(posedge i_clk) begin
      kind_r[entry]       <= alloc_kind[entry];
      wrap_r[entry]       <= alloc_wrap[entry];
      sta_rob_id_r[entry] <= alloc_rob_id[entry];
      lq_ptr_r[entry]     <= alloc_lq_ptr[entry];
      ssit_idx_r[entry]   <= alloc_ssit_idx[entry];
      std_rob_id_r[entry] <= std_alloc_rob_id[entry];
      if (sta_write[entry] && sta_ok) begin
        addr_r[entry]        <= VA_W'(i_sta_dword);
        mask_r[entry]        <= i_sta_mask;
        byte_offset_r[entry] <= low_byte(i_sta_mask);
      end else if (sta_write[entry]) begin
        addr_r[entry] <= i_sta_va;
      end
      if (sta_write[entry]) begin
        page_hint_r[entry] <= i_sta_va[PAGE_OFFSET_W+:PAGE_HINT_W];
        size_r[entry]      <= i_sta_size;
        cause_r[entry]     <= i_sta_cause;
        amo_func_r[entry]  <= i_sta_amo_func;
        dest_r[entry]      <= i_sta_dest;
      end
      if (std_write[entry]) begin
        data_r[entry] <= i_std_data;
      end
    end
  end

  // STORE-SET LINKS AND READINESS
  // A store is ready once it has data and an address, and its linked older
  // store of the set has left the SQ or is ready in address itself. The
  // chain therefore resolves one link a cycle.
  logic [SQ_ENTRIES-1:0]               link_write;
  logic [SQ_ENTRIES-1:0]               link_prev_valid;
  logic [SQ_ENTRIES-1:0][SQ_PTR_W-1:0] link_prev_ptr;
  logic [SQ_ENTRIES-1:0]               addr_now;
  logic [SQ_ENTRIES-1:0]               data_now;
  logic [SQ_ENTRIES-1:0]               link_resolved;
  logic [SQ_ENTRIES-1:0]               addr_chain_nxt;
  logic [SQ_ENTRIES-1:0]               st_ready_nxt;

  always_comb begin
    link_write      = '0;
    link_prev_valid = link_valid_r;
    link_prev_ptr   = link_ptr_r;
    for (int lane = 0; lane < ALLOC_LANES; lane++) begin
      for (int entry = 0; entry < SQ_ENTRIES; entry++) begin
        if (i_link_valid[lane] && i_link_sq_ptr[lane][SQ_IDX_W-1:0] == SQ_IDX_W'(entry)) begin
          link_write[entry]      = 1'b1;
          link_prev_valid[entry] = i_link_prev_valid[lane];
          link_prev_ptr[entry]   = i_link_prev_sq_ptr[lane];
        end
      end
    end
  end

  always_comb begin
    for (int entry = 0; entry < SQ_ENTRIES; entry++) begin
      addr_now[entry] = addr_valid_r[entry] || fault_r[entry] ||
          (sta_write[entry] && (sta_ok || sta_fault));
      data_now[entry] = data_valid_r[entry] || std_write[entry];
      link_resolved[entry] = !link_valid_r[entry] || older(link_ptr_r[entry], head_r) ||
          addr_chain_r[link_ptr_r[entry][SQ_IDX_W-1:0]];
      addr_chain_nxt[entry] = !alloc_write[entry] && addr_now[entry] && link_resolved[entry];
      st_ready_nxt[entry] = !alloc_write[entry] && (!valid_r[entry] || flush_remove[entry] ||
          head_leave_write[entry] || (addr_chain_nxt[entry] && data_now[entry]));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      link_valid_r <= '0;
      addr_chain_r <= '0;
      st_ready_r   <= '1;
    end else begin
      for (int entry = 0; entry < SQ_ENTRIES; entry++) begin
        if (alloc_write[entry]) begin
          link_valid_r[entry] <= 1'b0;
        end else if (link_write[entry]) begin
          link_valid_r[entry] <= link_prev_valid[entry];
        end
      end
      addr_chain_r <= addr_chain_nxt;
      st_ready_r   <= st_ready_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int entry = 0; entry < SQ_ENTRIES; entry++) begin
      if (link_write[entry]) begin
        link_ptr_r[entry] <= link_prev_ptr[entry];
      end
    end
  end

  assign o_st_ready = st_ready_r;

  // POINTER UPDATE
  logic [SQ_PTR_W-1:0] head_nxt;
  logic [SQ_PTR_W-1:0] tail_nxt;
  logic [SQ_PTR_W-1:0] sta_retire_ptr_nxt;
  logic [SQ_PTR_W-1:0] sta_last_ptr_nxt;
  logic [SQ_CNT_W-1:0] free_nxt;

  assign head_nxt           = advance(head_r, LANE_CNT_W'(head_leaves));
  assign tail_nxt           = flush_any ? flush_tail : advance(tail_r, alloc_count);
  assign sta_retire_ptr_nxt = advance(sta_retire_ptr_r, sta_retire_count);
  assign sta_last_ptr_nxt   = advance(sta_last_ptr_r, sta_retire_count);
  assign free_nxt           = SQ_CNT_W'(SQ_ENTRIES) - distance(head_nxt, tail_nxt);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_r           <= '0;
      tail_r           <= '0;
      sta_retire_ptr_r <= '0;
      sta_last_ptr_r   <= {1'b1, SQ_IDX_W'(SQ_ENTRIES - 1)};
      free_r           <= SQ_CNT_W'(SQ_ENTRIES);
    end else begin
      head_r           <= head_nxt;
      tail_r           <= tail_nxt;
      sta_retire_ptr_r <= sta_retire_ptr_nxt;
      sta_last_ptr_r   <= sta_last_ptr_nxt;
      free_r           <= free_nxt;
    end
  end

  assign o_tail_ptr   = tail_r;
  assign o_free       = free_r;
  assign o_head_ptr   = head_r;
  assign o_data_valid = data_valid_r;

  // LOAD FORWARDING
  logic [SQ_ENTRIES-1:0]                      searchable;
  logic [SQ_ENTRIES-1:0]                      bypass_entry;
  logic [SQ_ENTRIES-1:0][DWORD_IN_PAGE_W-1:0] entry_offset;
  logic [SQ_ENTRIES-1:0][          PPN_W-1:0] entry_ppn;

  always_comb begin
    for (int entry = 0; entry < SQ_ENTRIES; entry++) begin
      searchable[entry] = valid_r[entry] && kind_r[entry] == UOP_STA && !fault_r[entry] &&
          addr_valid_r[entry];
      bypass_entry[entry] = sta_write[entry] && valid_r[entry] && kind_r[entry] == UOP_STA &&
          !fault_r[entry];
      entry_offset[entry] = addr_r[entry][DWORD_IN_PAGE_W-1:0];
      entry_ppn[entry] = addr_r[entry][DWORD_ADDR_W-1:DWORD_IN_PAGE_W];
    end
  end

  for (genvar pipe = 0; pipe < LOAD_PIPES; pipe++) begin : g_forward
    mfl_store_forward #(
        .SQ_ENTRIES(SQ_ENTRIES)
    ) u_forward (
        .i_clk              (i_clk),
        .i_rst_n            (i_rst_n),
        .i_entry_searchable (searchable),
        .i_entry_wrap       (wrap_r),
        .i_entry_offset     (entry_offset),
        .i_entry_mask       (mask_r),
        .i_entry_data_valid (data_valid_r),
        .i_entry_ppn        (entry_ppn),
        .i_entry_data       (data_r),
        .i_entry_byte_offset(byte_offset_r),
        .i_entry_page_hint  (page_hint_r),
        .i_bypass_entry     (bypass_entry),
        .i_bypass_ok        (sta_ok),
        .i_bypass_offset    (i_sta_dword[DWORD_IN_PAGE_W-1:0]),
        .i_bypass_mask      (i_sta_mask),
        .i_filter_valid     (i_filter_valid[pipe]),
        .i_filter_ppn       (i_filter_ppn[pipe]),
        .i_search_valid     (i_search_valid[pipe]),
        .i_search_offset    (i_search_offset[pipe]),
        .i_search_mask      (i_search_mask[pipe]),
        .i_search_sq_ptr    (i_search_sq_ptr[pipe]),
        .o_hit              (o_fwd_hit[pipe]),
        .o_sq_ptr           (o_fwd_sq_ptr[pipe]),
        .o_cover            (o_fwd_cover[pipe]),
        .o_alone            (o_fwd_alone[pipe]),
        .o_data_valid       (o_fwd_data_valid[pipe]),
        .o_ppn              (o_fwd_ppn[pipe]),
        .o_page_hint        (o_fwd_page_hint[pipe]),
        .o_data             (o_fwd_data[pipe])
    );
  end

  // ASSERTION HELPERS
  function automatic int position(input logic [SQ_PTR_W-1:0] ptr);
    return (ptr[SQ_IDX_W] ? SQ_ENTRIES : 0) + int'(ptr[SQ_IDX_W-1:0]);
  endfunction

  function automatic int span(input logic [SQ_PTR_W-1:0] from_ptr,
                              input logic [SQ_PTR_W-1:0] to_ptr);
    return (position(to_ptr) - position(from_ptr) + 2 * SQ_ENTRIES) % (2 * SQ_ENTRIES);
  endfunction

  logic [ ALLOC_LANES-1:0] alloc_lane_ok;
  logic [ ALLOC_LANES-1:0] std_alloc_lane_ok;
  logic [RETIRE_LANES-1:0] sta_retire_ok;
  logic [RETIRE_LANES-1:0] std_retire_ok;
  logic [  SQ_ENTRIES-1:0] in_queue;
  logic [  SQ_ENTRIES-1:0] wrap_ok;
  logic [  LOAD_PIPES-1:0] search_in_range;
  int                      occupancy;
  logic [    SQ_IDX_W-1:0] sta_target;
  logic [    SQ_IDX_W-1:0] std_target;

  always_comb begin
    occupancy = span(head_r, tail_r);
    for (int lane = 0; lane < ALLOC_LANES; lane++) begin
      alloc_lane_ok[lane] = i_alloc_ptr[lane] == advance(tail_r, alloc_offset[lane]) &&
          i_alloc_kind[lane] != UOP_LOAD && i_alloc_kind[lane] != UOP_STD;
      std_alloc_lane_ok[lane] = i_alloc_kind[lane] == UOP_STD &&
          span(head_r, i_std_alloc_ptr[lane]) < occupancy + int'(alloc_offset[lane]) &&
          !(valid_r[i_std_alloc_ptr[lane][SQ_IDX_W-1:0]] &&
            std_alloc_r[i_std_alloc_ptr[lane][SQ_IDX_W-1:0]]) &&
          alloc_kind[i_std_alloc_ptr[lane][SQ_IDX_W-1:0]] inside {UOP_STA, UOP_AMO, UOP_SC};
    end
    for (int lane = 0; lane < RETIRE_LANES; lane++) begin
      sta_target = sta_retire_target[lane][SQ_IDX_W-1:0];
      std_target = std_retire_target[lane][SQ_IDX_W-1:0];
      sta_retire_ok[lane] = valid_r[sta_target] &&
          sta_rob_id_r[sta_target] == i_retire_rob_id[lane] &&
          kind_r[sta_target] == i_retire_kind[lane] && !fault_r[sta_target] &&
          !pending_r[sta_target] && (i_retire_kind[lane] == UOP_FENCE || addr_valid_r[sta_target]);
      std_retire_ok[lane] = valid_r[std_target] && std_alloc_r[std_target] &&
          !std_retired_r[std_target] && std_rob_id_r[std_target] == i_retire_rob_id[lane] &&
          span(head_r, std_retire_target[lane]) < span(head_r, sta_retire_ptr_nxt);
    end
    for (int entry = 0; entry < SQ_ENTRIES; entry++) begin
      in_queue[entry] = (entry - int'(head_idx) + SQ_ENTRIES) % SQ_ENTRIES < occupancy;
      wrap_ok[entry] = wrap_r[entry] == (SQ_IDX_W'(entry) >= head_idx ? head_r[SQ_IDX_W] :
          !head_r[SQ_IDX_W]);
    end
    for (int pipe = 0; pipe < LOAD_PIPES; pipe++) begin
      search_in_range[pipe] = span(head_r, i_search_sq_ptr[pipe]) <= occupancy;
    end
  end

  // ASSERTIONS
  a_alloc_within_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) SQ_CNT_W'($countones(
      i_alloc_valid
  )) <= free_r)
  else $error("allocation beyond the free count");

  a_no_alloc_in_flush :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_flush_valid |-> !(|i_alloc_valid) && !(|i_std_alloc_valid))
  else $error("allocation in a flush cycle");

  a_free_matches_pointers :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      free_r == SQ_CNT_W'(SQ_ENTRIES) - distance(
      head_r, tail_r
  ))
  else $error("free count does not match the pointers");

  a_retire_pointer_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) span(
      head_r, sta_retire_ptr_r
  ) <= occupancy && occupancy <= SQ_ENTRIES && advance(
      sta_last_ptr_r, LANE_CNT_W'(1)
  ) == sta_retire_ptr_r)
  else $error("retire pointers out of order");

  a_seq_done_at_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_seq_done |-> valid_r[head_idx] && pending_r[head_idx])
  else $error("sequencer completion without a pending entry at the head");

  a_pending_leaves_cleared :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) head_leaves |-> !pending_r[head_idx])
  else $error("pending entry leaves the SQ");

  a_head_view_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_sq_head_valid && o_sq_head_pending && !i_seq_done && !flush_remove[head_idx] |=>
      o_sq_head_valid && o_sq_head_pending && $stable(
      o_sq_head_rob_id
  ))
  else $error("pending head entry changed without a completion or a flush");

  a_drain_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_drain_valid && !i_drain_ready |=> o_drain_valid && $stable(
      o_drain_dword
  ) && $stable(
      o_drain_mask
  ) && $stable(
      o_drain_data
  ))
  else $error("drain request changed before it was accepted");

  a_drain_complete :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_drain_valid |-> addr_valid_r[head_idx] && data_valid_r[head_idx])
  else $error("drain of a store without address or data");

  a_sta_write_target :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_sta_valid |-> valid_r[i_sta_idx] && !sta_retired_r[i_sta_idx] &&
      !addr_valid_r[i_sta_idx] && !fault_r[i_sta_idx] && !tlb_wait_r[i_sta_idx] &&
      !tlb_ready_r[i_sta_idx] && kind_r[i_sta_idx] != UOP_FENCE)
  else $error("STA write to an entry that is not waiting for its address");

  a_std_write_target :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_std_valid |-> valid_r[i_std_idx] && std_alloc_r[i_std_idx] && !std_retired_r[i_std_idx] &&
      !data_valid_r[i_std_idx])
  else $error("STD write to an entry that is not waiting for its data");

  a_replay_target :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_sta_replay_valid |-> valid_r[o_sta_replay_idx] && !addr_valid_r[o_sta_replay_idx])
  else $error("replay of an entry that is not waiting");

  a_issue_ready_in_replay :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_sta_issue_ready == !o_sta_replay_valid)
  else $error("STA issue ready is not the inverse of replay");

  for (genvar lane = 0; lane < ALLOC_LANES; lane++) begin : g_alloc_assert
    a_alloc_in_order :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_alloc_valid[lane] |-> alloc_lane_ok[lane])
    else $error("allocation lane %0d does not follow the tail", lane);

    a_std_alloc_target :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_std_alloc_valid[lane] |-> std_alloc_lane_ok[lane])
    else $error("STD allocation lane %0d does not name an older STA", lane);
  end

  for (genvar lane = 0; lane < ALLOC_LANES; lane++) begin : g_link_assert
    a_link_target :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_link_valid[lane] |-> valid_r[i_link_sq_ptr[lane][SQ_IDX_W-1:0]] &&
        wrap_r[i_link_sq_ptr[lane][SQ_IDX_W-1:0]] == i_link_sq_ptr[lane][SQ_IDX_W] &&
        kind_r[i_link_sq_ptr[lane][SQ_IDX_W-1:0]] == UOP_STA)
    else $error("link on lane %0d names no STA in the queue", lane);

    a_link_older :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_link_valid[lane] && i_link_prev_valid[lane] |-> older(
        i_link_prev_sq_ptr[lane], i_link_sq_ptr[lane]
    ))
    else $error("link on lane %0d names a store that is not older", lane);
  end

  for (genvar lane = 0; lane < RETIRE_LANES; lane++) begin : g_retire_assert
    a_sta_retire_match :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        sta_retire_lane[lane] |-> sta_retire_ok[lane])
    else $error("retire lane %0d does not match the oldest unretired STA", lane);

    a_std_retire_match :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        std_retire_lane[lane] |-> std_retire_ok[lane])
    else $error("retire lane %0d does not match the oldest unretired STD", lane);
  end

  for (genvar entry = 0; entry < SQ_ENTRIES; entry++) begin : g_entry_assert
    a_valid_between_pointers :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) valid_r[entry] == in_queue[entry])
    else $error("entry %0d valid bit disagrees with head and tail", entry);

    a_valid_wrap :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) valid_r[entry] |-> wrap_ok[entry])
    else $error("entry %0d wrap bit disagrees with the head", entry);

    a_pending_kind :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        valid_r[entry] && pending_r[entry] |-> is_seq_kind(
        kind_r[entry]
    ))
    else $error("entry %0d is pending but is no FENCE, AMO, LR or SC", entry);

    a_sequencer_entry_not_searched :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) is_seq_kind(
        kind_r[entry]
    ) |-> !searchable[entry] && !bypass_entry[entry])
    else $error("entry %0d of the sequencer is a forwarding candidate", entry);

    a_flush_keeps_std_with_sta :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_flush_valid && valid_r[entry] && !flush_remove[entry] && std_alloc_r[entry] &&
        !std_retired_r[entry] |-> !same_or_younger(
        std_rob_id_r[entry], i_flush_rob_id
    ))
    else $error("flush removes the STD of entry %0d but keeps its STA", entry);

    a_flush_removes_suffix :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        flush_remove[entry] && tail_r[SQ_IDX_W-1:0] != SQ_IDX_W'((entry + 1) % SQ_ENTRIES) |->
        flush_remove[(entry+1)%SQ_ENTRIES])
    else $error("flush leaves a hole after entry %0d", entry);
  end

  for (genvar pipe = 0; pipe < LOAD_PIPES; pipe++) begin : g_search_assert
    a_search_snapshot :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_search_valid[pipe] |-> search_in_range[pipe])
    else $error("pipe %0d searches with a snapshot outside the queue", pipe);
  end

endmodule
