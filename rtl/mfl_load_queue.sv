// Load queue: entries and pointers, sleep and wake, replay pick and E2 updates.
module mfl_load_queue
  import mfl_pkg::*;
#(
    parameter int LOAD_PIPES = BUILD_CFG.load_pipes,
    parameter int LQ_ENTRIES = BUILD_CFG.lq_entries,
    parameter int SQ_ENTRIES = BUILD_CFG.sq_entries,
    parameter int MSHRS = BUILD_CFG.mshrs,
    parameter int ROB_ID_W = ROB_ID_W_DEFAULT,
    parameter int PREG_W = PREG_W_DEFAULT,
    localparam int LQ_IDX_W = $clog2(LQ_ENTRIES),
    localparam int LQ_PTR_W = LQ_IDX_W + 1,
    localparam int LQ_CNT_W = $clog2(LQ_ENTRIES + 1),
    localparam int SQ_IDX_W = $clog2(SQ_ENTRIES),
    localparam int SQ_PTR_W = SQ_IDX_W + 1,
    localparam int MSHR_IDX_W = $clog2(MSHRS)
) (
    input logic i_clk,
    input logic i_rst_n,

    // ALLOCATION
    input logic      [ALLOC_LANES-1:0]               i_alloc_valid,
    input logic      [ALLOC_LANES-1:0][LQ_PTR_W-1:0] i_alloc_ptr,
    input logic      [ALLOC_LANES-1:0][SQ_PTR_W-1:0] i_alloc_sq_ptr,
    input uop_kind_e [ALLOC_LANES-1:0]               i_alloc_kind,
    input logic      [ALLOC_LANES-1:0][ROB_ID_W-1:0] i_alloc_rob_id,
    input logic      [ALLOC_LANES-1:0][    VA_W-1:0] i_alloc_pc,
    input logic      [ALLOC_LANES-1:0]               i_alloc_hold,

    // STORE-SET PREDICTIONS
    input  logic [ALLOC_LANES-1:0]               i_pred_valid,
    input  logic [ALLOC_LANES-1:0][LQ_PTR_W-1:0] i_pred_lq_ptr,
    input  logic [ALLOC_LANES-1:0]               i_pred_store_valid,
    input  logic [ALLOC_LANES-1:0]               i_pred_near,
    input  logic [ALLOC_LANES-1:0][SQ_PTR_W-1:0] i_pred_sq_ptr,
    input  logic [ SQ_ENTRIES-1:0]               i_sq_st_ready,
    output logic [   LQ_PTR_W-1:0]               o_tail_ptr,
    output logic [   LQ_CNT_W-1:0]               o_free,
    output logic [ LQ_ENTRIES-1:0]               o_hold,
    output logic [ LQ_ENTRIES-1:0]               o_issue_hold,

    // RETIRE AND FLUSH
    input logic      [RETIRE_LANES-1:0]               i_retire_valid,
    input uop_kind_e [RETIRE_LANES-1:0]               i_retire_kind,
    input logic      [RETIRE_LANES-1:0][ROB_ID_W-1:0] i_retire_rob_id,
    input logic                                       i_flush_valid,
    input logic      [    ROB_ID_W-1:0]               i_flush_rob_id,

    // ISSUE CLAIM, REPLAY AND SEQUENCER SLOT
    input  logic [LOAD_PIPES-1:0]               i_issue_valid,
    input  logic [LOAD_PIPES-1:0][LQ_IDX_W-1:0] i_issue_idx,
    output logic [LOAD_PIPES-1:0]               o_issue_ready,
    output logic [LOAD_PIPES-1:0]               o_replay_valid,
    output logic [LOAD_PIPES-1:0][LQ_IDX_W-1:0] o_replay_idx,
    output logic [LOAD_PIPES-1:0]               o_replay_translated,
    output logic [LOAD_PIPES-1:0][   PPN_W-1:0] o_replay_ppn,
    input  logic                                i_seq_slot_req,
    output logic                                o_seq_slot_grant,

    // PENDING BARRIER
    input logic                i_sq_barrier_valid,
    input logic [SQ_PTR_W-1:0] i_sq_barrier_ptr,

    // READ PORTS
    input  logic      [LOAD_PIPES-1:0][LQ_IDX_W-1:0] i_rd_idx,
    output logic      [LOAD_PIPES-1:0][ROB_ID_W-1:0] o_rd_rob_id,
    output logic      [LOAD_PIPES-1:0][LQ_PTR_W-1:0] o_rd_ptr,
    output logic      [LOAD_PIPES-1:0][SQ_PTR_W-1:0] o_rd_snapshot,
    output logic      [LOAD_PIPES-1:0][    VA_W-1:0] o_rd_va,
    output mem_size_e [LOAD_PIPES-1:0]               o_rd_size,
    output load_ext_e [LOAD_PIPES-1:0]               o_rd_ext,
    output logic      [LOAD_PIPES-1:0][  PREG_W-1:0] o_rd_dest,
    output logic      [LOAD_PIPES-1:0]               o_rd_translated,
    output logic      [LOAD_PIPES-1:0][   PPN_W-1:0] o_rd_ppn,

    // E2 UPDATES
    input logic        [LOAD_PIPES-1:0]                  i_upd_valid,
    input logic        [LOAD_PIPES-1:0][   LQ_IDX_W-1:0] i_upd_idx,
    input ld_outcome_e [LOAD_PIPES-1:0]                  i_upd_outcome,
    input ld_wait_e    [LOAD_PIPES-1:0]                  i_upd_wait,
    input logic        [LOAD_PIPES-1:0][   SQ_PTR_W-1:0] i_upd_wait_sq_ptr,
    input logic        [LOAD_PIPES-1:0][       VA_W-1:0] i_upd_va,
    input mem_size_e   [LOAD_PIPES-1:0]                  i_upd_size,
    input load_ext_e   [LOAD_PIPES-1:0]                  i_upd_ext,
    input logic        [LOAD_PIPES-1:0][     PREG_W-1:0] i_upd_dest,
    input logic        [LOAD_PIPES-1:0]                  i_upd_translated,
    input logic        [LOAD_PIPES-1:0][      PPN_W-1:0] i_upd_ppn,
    input logic        [LOAD_PIPES-1:0][DWORD_BYTES-1:0] i_upd_mask,
    input logic        [LOAD_PIPES-1:0]                  i_upd_fwd_valid,
    input logic        [LOAD_PIPES-1:0][   SQ_PTR_W-1:0] i_upd_fwd_sq_ptr,

    // STORE-RESOLVE SEARCH
    input  logic                                    i_sta_search_valid,
    input  logic [DWORD_ADDR_W-1:0]                 i_sta_search_dword,
    input  logic [ DWORD_BYTES-1:0]                 i_sta_search_mask,
    input  logic [    SQ_PTR_W-1:0]                 i_sta_search_sq_ptr,
    input  logic [    LQ_PTR_W-1:0]                 i_sta_search_lq_ptr,
    input  logic [    ROB_ID_W-1:0]                 i_sta_search_rob_id,
    input  logic [  SSIT_IDX_W-1:0]                 i_sta_search_ssit_idx,
    output logic                                    o_violation_valid,
    output logic [    ROB_ID_W-1:0]                 o_violation_rob_id,
    output logic                                    o_violation_train,
    output logic [  SSIT_IDX_W-1:0]                 o_violation_load_ssit_idx,
    output logic [  SSIT_IDX_W-1:0]                 o_violation_store_ssit_idx,
    output logic [  LOAD_PIPES-1:0]                 o_near_train_valid,
    output logic [  LOAD_PIPES-1:0][SSIT_IDX_W-1:0] o_near_train_load_ssit_idx,
    output logic [  LOAD_PIPES-1:0][  SQ_IDX_W-1:0] o_near_train_sq_idx,
    output logic [  LOAD_PIPES-1:0]                 o_near_train_left,
    output logic [  LOAD_PIPES-1:0][SSIT_IDX_W-1:0] o_near_store_ssit_idx,
    input  logic                                    i_left_valid,
    input  logic [DWORD_ADDR_W-1:0]                 i_left_dword,
    input  logic [ DWORD_BYTES-1:0]                 i_left_mask,
    input  logic [    SQ_PTR_W-1:0]                 i_left_sq_ptr,
    input  logic [  SSIT_IDX_W-1:0]                 i_left_ssit_idx,

    // LINE EVENTS FROM THE L1 AND THE OLDEST LOAD
    input  logic                   i_line_event_valid,
    input  logic [LINE_ADDR_W-1:0] i_line_event_line,
    input  logic                   i_line_event_invalid,
    output logic [ LQ_ENTRIES-1:0] o_kill,
    output logic                   o_oldest_valid,
    output logic [   LQ_PTR_W-1:0] o_oldest_ptr,
    output logic [   ROB_ID_W-1:0] o_oldest_rob_id,
    output logic                   o_oldest_wait_valid,
    output logic [LINE_ADDR_W-1:0] o_oldest_wait_line,
    output logic                   o_oldest_wait_asleep,
    output logic [ MSHR_IDX_W-1:0] o_oldest_wait_mshr,

    // WAKE SOURCES
    input logic [SQ_ENTRIES-1:0] i_sq_data_valid,
    input logic [  SQ_PTR_W-1:0] i_sq_head_ptr,
    input logic [  SQ_PTR_W-1:0] i_sq_tail_ptr,
    input logic                  i_tlb_refill,
    input logic [     MSHRS-1:0] i_mshr_busy,

    // MISS REQUESTS
    output logic                           o_miss_req_valid,
    input  logic                           i_miss_req_ready,
    output logic         [   LQ_IDX_W-1:0] o_miss_req_idx,
    output logic         [LINE_ADDR_W-1:0] o_miss_req_line,
    output logic                           o_miss_req_oldest,
    input  logic                           i_miss_resp_valid,
    input  logic         [   LQ_IDX_W-1:0] i_miss_resp_idx,
    input  miss_status_e                   i_miss_resp_status,
    input  logic         [ MSHR_IDX_W-1:0] i_miss_resp_mshr
);

  localparam int SQ_SLOTS = 2 ** SQ_IDX_W;
  localparam int LANE_IDX_W = $clog2(ALLOC_LANES);
  localparam int LANE_CNT_W = $clog2(ALLOC_LANES + 1);
  localparam int RETIRE_CNT_W = $clog2(RETIRE_LANES + 1);
  localparam int PIPE_IDX_W = (LOAD_PIPES > 1) ? $clog2(LOAD_PIPES) : 1;

  if (LQ_ENTRIES != 2 ** LQ_IDX_W) begin : g_bad_lq_size
    $error("mfl_load_queue: LQ_ENTRIES must be a power of two");
  end
  if (LOAD_PIPES < 1 || LOAD_PIPES > 2) begin : g_bad_pipes
    $error("mfl_load_queue: one or two load pipes");
  end

  // ENTRY STATES
  typedef enum logic [2:0] {
    ENTRY_FREE      = 3'd0,
    ENTRY_ISSUE     = 3'd1,  // allocated, first pass not yet back
    ENTRY_PIPE      = 3'd2,  // replay picked, in a pipe until its E2 update
    ENTRY_READY     = 3'd3,  // eligible for replay
    ENTRY_SLEEP     = 3'd4,  // waiting on wait_r
    ENTRY_MISS      = 3'd5,  // needs an MSHR request
    ENTRY_MISS_WAIT = 3'd6,  // request accepted, answer pending
    ENTRY_DONE      = 3'd7
  } entry_state_e;

  // AGE HELPERS
  function automatic logic rob_same_or_younger(input logic [ROB_ID_W-1:0] id,
                                               input logic [ROB_ID_W-1:0] flush_id);
    if (id[ROB_ID_W-1] == flush_id[ROB_ID_W-1]) return id[ROB_ID_W-2:0] >= flush_id[ROB_ID_W-2:0];
    return id[ROB_ID_W-2:0] < flush_id[ROB_ID_W-2:0];
  endfunction

  function automatic logic lq_older(input logic [LQ_PTR_W-1:0] a, input logic [LQ_PTR_W-1:0] b);
    if (a[LQ_IDX_W] == b[LQ_IDX_W]) return a[LQ_IDX_W-1:0] < b[LQ_IDX_W-1:0];
    return a[LQ_IDX_W-1:0] > b[LQ_IDX_W-1:0];
  endfunction

  function automatic logic sq_older(input logic [SQ_PTR_W-1:0] a, input logic [SQ_PTR_W-1:0] b);
    if (a[SQ_IDX_W] == b[SQ_IDX_W]) return a[SQ_IDX_W-1:0] < b[SQ_IDX_W-1:0];
    return a[SQ_IDX_W-1:0] > b[SQ_IDX_W-1:0];
  endfunction

  // An entry a whole lap behind a snapshot has the snapshot's index and the
  // other wrap: the SQ was full when the snapshot was taken.
  function automatic logic sq_before_snapshot(input logic [SQ_PTR_W-1:0] entry,
                                              input logic [SQ_PTR_W-1:0] snapshot);
    if (entry[SQ_IDX_W] == snapshot[SQ_IDX_W]) return entry[SQ_IDX_W-1:0] < snapshot[SQ_IDX_W-1:0];
    return entry[SQ_IDX_W-1:0] >= snapshot[SQ_IDX_W-1:0];
  endfunction

  // QUEUE POINTERS
  logic         [  LQ_PTR_W-1:0]                  head_r;
  logic         [  LQ_PTR_W-1:0]                  head_nxt;
  logic         [  LQ_PTR_W-1:0]                  tail_r;
  logic         [  LQ_PTR_W-1:0]                  tail_nxt;
  logic         [  LQ_CNT_W-1:0]                  free_r;
  logic         [  LQ_CNT_W-1:0]                  free_nxt;
  logic         [  LQ_IDX_W-1:0]                  head_idx;

  // ENTRY CONTROL
  entry_state_e                                   state_r        [LQ_ENTRIES];
  entry_state_e                                   state_nxt      [LQ_ENTRIES];
  logic         [LQ_ENTRIES-1:0]                  executed_r;
  logic         [LQ_ENTRIES-1:0]                  executed_nxt;
  ld_wait_e                                       wait_r         [LQ_ENTRIES];
  ld_wait_e                                       wait_nxt       [LQ_ENTRIES];
  logic         [MSHR_IDX_W-1:0]                  mshr_r         [LQ_ENTRIES];
  logic         [MSHR_IDX_W-1:0]                  mshr_nxt       [LQ_ENTRIES];
  logic         [LQ_ENTRIES-1:0]                  early_sent_r;
  logic         [LQ_ENTRIES-1:0]                  early_sent_nxt;

  // ENTRY DATA
  logic         [LQ_ENTRIES-1:0]                  wrap_r;
  logic         [LQ_ENTRIES-1:0][   ROB_ID_W-1:0] rob_id_r;
  logic         [LQ_ENTRIES-1:0][   SQ_PTR_W-1:0] sq_ptr_r;
  logic         [LQ_ENTRIES-1:0][ SSIT_IDX_W-1:0] ssit_r;
  logic         [      VA_W-1:0]                  va_r           [LQ_ENTRIES];
  mem_size_e                                      size_r         [LQ_ENTRIES];
  load_ext_e                                      ext_r          [LQ_ENTRIES];
  logic         [    PREG_W-1:0]                  dest_r         [LQ_ENTRIES];
  logic         [LQ_ENTRIES-1:0]                  translated_r;
  logic         [     PPN_W-1:0]                  ppn_r          [LQ_ENTRIES];
  logic         [LQ_ENTRIES-1:0][DWORD_BYTES-1:0] mask_r;
  logic         [LQ_ENTRIES-1:0]                  fwd_valid_r;
  logic         [LQ_ENTRIES-1:0][   SQ_PTR_W-1:0] fwd_sq_ptr_r;
  logic         [  SQ_PTR_W-1:0]                  wait_sq_ptr_r  [LQ_ENTRIES];

  // REPLAY REGISTERS
  logic         [LOAD_PIPES-1:0]                  replay_valid_r;
  logic         [LOAD_PIPES-1:0][   LQ_IDX_W-1:0] replay_idx_r;
  logic         [LOAD_PIPES-1:0]                  issue_ready_r;

  // PER-ENTRY TERMS
  logic         [LQ_ENTRIES-1:0]                  entry_valid;
  logic         [LQ_ENTRIES-1:0]                  kill;
  logic         [LQ_ENTRIES-1:0]                  retire_free;
  logic         [LQ_ENTRIES-1:0]                  alloc_hit;
  logic         [LANE_IDX_W-1:0]                  alloc_lane     [LQ_ENTRIES];
  logic         [LQ_ENTRIES-1:0]                  upd_hit;
  logic         [PIPE_IDX_W-1:0]                  upd_pipe       [LQ_ENTRIES];
  logic         [LQ_ENTRIES-1:0]                  answer_hit;
  logic         [LQ_ENTRIES-1:0]                  wake_ready;
  logic         [LQ_ENTRIES-1:0]                  wake_miss;
  logic         [LQ_ENTRIES-1:0]                  store_gone;
  logic         [LQ_ENTRIES-1:0]                  search_older;

  // ALLOCATION
  logic         [LANE_CNT_W-1:0]                  alloc_count;

  always_comb begin
    alloc_count = '0;
    for (int lane = 0; lane < ALLOC_LANES; lane++) begin
      alloc_count = alloc_count + LANE_CNT_W'(i_alloc_valid[lane]);
    end
  end

  always_comb begin
    for (int i = 0; i < LQ_ENTRIES; i++) begin
      alloc_hit[i]  = 1'b0;
      alloc_lane[i] = '0;
      for (int lane = 0; lane < ALLOC_LANES; lane++) begin
        if (i_alloc_valid[lane] && i_alloc_ptr[lane][LQ_IDX_W-1:0] == LQ_IDX_W'(i)) begin
          alloc_hit[i]  = 1'b1;
          alloc_lane[i] = LANE_IDX_W'(lane);
        end
      end
    end
  end

  // RETIRE
  logic [RETIRE_LANES-1:0]                   retire_load;
  logic [RETIRE_LANES-1:0][RETIRE_CNT_W-1:0] retire_rank;
  logic [RETIRE_CNT_W-1:0]                   retire_count;

  assign head_idx = head_r[LQ_IDX_W-1:0];

  always_comb begin
    retire_count = '0;
    for (int lane = 0; lane < RETIRE_LANES; lane++) begin
      retire_load[lane] = i_retire_valid[lane] && i_retire_kind[lane] == UOP_LOAD;
      retire_rank[lane] = retire_count;
      retire_count = retire_count + RETIRE_CNT_W'(retire_load[lane]);
    end
  end

  always_comb begin
    for (int i = 0; i < LQ_ENTRIES; i++) begin
      retire_free[i] = LQ_PTR_W'(LQ_IDX_W'(LQ_IDX_W'(i) - head_idx)) < LQ_PTR_W'(retire_count);
    end
  end

  // FLUSH
  // Flushed entries are the young end of the queue, so the oldest of them
  // becomes the new tail.
  logic [LQ_ENTRIES-1:0][LQ_PTR_W-1:0] entry_ptr;
  logic                                cut_found;
  logic [  LQ_PTR_W-1:0]               cut_ptr;

  always_comb begin
    for (int i = 0; i < LQ_ENTRIES; i++) begin
      entry_valid[i] = state_r[i] != ENTRY_FREE;
      entry_ptr[i] = {wrap_r[i], LQ_IDX_W'(i)};
      kill[i] = i_flush_valid && entry_valid[i] && rob_same_or_younger(rob_id_r[i], i_flush_rob_id);
    end
  end

  mfl_lq_age_pick #(
      .ENTRIES(LQ_ENTRIES),
      .PICKS  (1),
      .DATA_W (LQ_PTR_W)
  ) u_flush_cut (
      .i_data (entry_ptr),
      .i_valid(kill),
      .i_start(head_idx),
      .o_valid(cut_found),
      .o_data (cut_ptr)
  );

  // HEAD, TAIL AND FREE COUNT
  always_comb begin
    head_nxt = head_r + LQ_PTR_W'(retire_count);
    tail_nxt = cut_found ? cut_ptr : tail_r + LQ_PTR_W'(alloc_count);
    free_nxt = LQ_CNT_W'(LQ_ENTRIES) - LQ_CNT_W'(LQ_PTR_W'(tail_nxt - head_nxt));
  end

  // MSHR RELEASE
  // Loads told MISS_FULL ask again when a busy bit falls or no MSHR is busy,
  // not while any MSHR is idle, so they do not spin on the miss port. The
  // answer means the controller had work in flight, so a fall will come.
  logic [MSHRS-1:0] mshr_busy_r;
  logic             mshr_released;
  logic             oldest_unasked;  // oldest load not yet asked with its flag

  assign mshr_released = |(mshr_busy_r & ~i_mshr_busy) || !(|i_mshr_busy);

  // E2 UPDATE DECODE
  entry_state_e [LOAD_PIPES-1:0] upd_state;

  always_comb begin
    for (int p = 0; p < LOAD_PIPES; p++) begin
      unique case (i_upd_outcome[p])
        LD_DONE, LD_FAULT: upd_state[p] = ENTRY_DONE;
        LD_REPLAY: upd_state[p] = ENTRY_READY;
        default: begin
          unique case (i_upd_wait[p])
            WAIT_STD, WAIT_SQ_DRAIN, WAIT_BARRIER: upd_state[p] = ENTRY_SLEEP;
            WAIT_MSHR_ANY: upd_state[p] = mshr_released ? ENTRY_MISS : ENTRY_SLEEP;
            WAIT_TLB: upd_state[p] = i_tlb_refill ? ENTRY_READY : ENTRY_SLEEP;
            // An update carries no MSHR number, so WAIT_MSHR asks for one again.
            WAIT_MISS, WAIT_MSHR: upd_state[p] = ENTRY_MISS;
            default: upd_state[p] = ENTRY_READY;
          endcase
        end
      endcase
    end
  end

  always_comb begin
    for (int i = 0; i < LQ_ENTRIES; i++) begin
      upd_hit[i]  = 1'b0;
      upd_pipe[i] = '0;
      for (int p = LOAD_PIPES - 1; p >= 0; p--) begin
        if (i_upd_valid[p] && i_upd_idx[p] == LQ_IDX_W'(i)) begin
          upd_hit[i]  = 1'b1;
          upd_pipe[i] = PIPE_IDX_W'(p);
        end
      end
    end
  end

  // MISS ANSWER DECODE
  entry_state_e answer_state;
  ld_wait_e     answer_wait;

  always_comb begin
    answer_wait = WAIT_MSHR;
    unique case (i_miss_resp_status)
      MISS_PRESENT: answer_state = ENTRY_READY;
      MISS_MSHR:    answer_state = ENTRY_SLEEP;
      MISS_FULL: begin
        answer_state = mshr_released ? ENTRY_MISS : ENTRY_SLEEP;
        answer_wait  = WAIT_MSHR_ANY;
      end
      default:      answer_state = ENTRY_MISS;
    endcase
  end

  always_comb begin
    for (int i = 0; i < LQ_ENTRIES; i++) begin
      answer_hit[i] = i_miss_resp_valid && i_miss_resp_idx == LQ_IDX_W'(i);
    end
  end

  // PENDING BARRIER
  // The allocation lanes are compared on their own, so a load allocated behind
  // a barrier that is already in the flops is held from the next cycle.
  logic [ALLOC_LANES-1:0] alloc_behind_barrier;
  logic [ LQ_ENTRIES-1:0] behind_barrier;
  logic [ LQ_ENTRIES-1:0] alloc_barrier;

  always_comb begin
    for (int lane = 0; lane < ALLOC_LANES; lane++) begin
      alloc_behind_barrier[lane] = i_sq_barrier_valid &&
          sq_before_snapshot(i_sq_barrier_ptr, i_alloc_sq_ptr[lane]);
    end
    for (int i = 0; i < LQ_ENTRIES; i++) begin
      behind_barrier[i] = i_sq_barrier_valid && sq_before_snapshot(i_sq_barrier_ptr, sq_ptr_r[i]);
      alloc_barrier[i]  = alloc_behind_barrier[alloc_lane[i]];
    end
  end

  // WAKE LEVELS
  // A store has left the SQ once it is no longer at or after the head. This also
  // covers a head exactly SQ_ENTRIES past the store, which the plain older test
  // reads as the same slot.
  logic [SQ_SLOTS-1:0] sq_data_valid_slots;

  always_comb begin
    sq_data_valid_slots = '0;
    sq_data_valid_slots[SQ_ENTRIES-1:0] = i_sq_data_valid;
  end

  always_comb begin
    for (int i = 0; i < LQ_ENTRIES; i++) begin
      store_gone[i] =
          !(wait_sq_ptr_r[i] == i_sq_head_ptr || sq_older(i_sq_head_ptr, wait_sq_ptr_r[i]));
      wake_ready[i] = 1'b0;
      wake_miss[i] = 1'b0;
      unique case (wait_r[i])
        WAIT_STD:
        wake_ready[i] = sq_data_valid_slots[wait_sq_ptr_r[i][SQ_IDX_W-1:0]] || store_gone[i];
        WAIT_SQ_DRAIN: wake_ready[i] = store_gone[i];
        WAIT_TLB: wake_ready[i] = i_tlb_refill;
        WAIT_MSHR: wake_ready[i] = !i_mshr_busy[mshr_r[i]];
        WAIT_MSHR_ANY:
        wake_miss[i] = mshr_released ||
            (oldest_unasked && o_oldest_ptr[LQ_IDX_W-1:0] == LQ_IDX_W'(i));
        WAIT_BARRIER: wake_ready[i] = !behind_barrier[i];
        default: wake_ready[i] = 1'b1;
      endcase
    end
  end

  // HOLD BITS
  logic [LQ_ENTRIES-1:0] hold;
  logic [LQ_ENTRIES-1:0] issue_hold;
  logic [LQ_ENTRIES-1:0] predicted;
  logic [LQ_ENTRIES-1:0][SQ_PTR_W-1:0] predicted_sq_ptr;
  logic [LQ_ENTRIES-1:0] alloc_hold;

  always_comb begin
    for (int i = 0; i < LQ_ENTRIES; i++) begin
      alloc_hold[i] = i_alloc_hold[alloc_lane[i]];
    end
  end

  mfl_lq_hold #(
      .LOAD_PIPES(LOAD_PIPES),
      .LQ_ENTRIES(LQ_ENTRIES),
      .SQ_ENTRIES(SQ_ENTRIES)
  ) u_hold (
      .i_clk                 (i_clk),
      .i_rst_n               (i_rst_n),
      .i_entry_valid         (entry_valid),
      .i_entry_ptr           (entry_ptr),
      .i_entry_sq_ptr        (sq_ptr_r),
      .i_alloc_hit           (alloc_hit),
      .i_alloc_hold          (alloc_hold),
      .i_flush_valid         (i_flush_valid),
      .i_pred_valid          (i_pred_valid),
      .i_pred_lq_ptr         (i_pred_lq_ptr),
      .i_pred_store_valid    (i_pred_store_valid),
      .i_pred_near           (i_pred_near),
      .i_pred_sq_ptr         (i_pred_sq_ptr),
      .i_sq_st_ready         (i_sq_st_ready),
      .i_sq_head_ptr         (i_sq_head_ptr),
      .i_sq_tail_ptr         (i_sq_tail_ptr),
      .i_behind_barrier      (behind_barrier),
      .i_alloc_behind_barrier(alloc_barrier),
      .i_issue_valid         (i_issue_valid),
      .i_issue_idx           (i_issue_idx),
      .i_head_idx            (head_idx),
      .i_free                (free_r),
      .o_hold                (hold),
      .o_issue_hold          (issue_hold),
      .o_predicted           (predicted),
      .o_predicted_sq_ptr    (predicted_sq_ptr)
  );

  // REPLAY PICK
  // The flush kill travels with each candidate and drops the pick afterwards,
  // which keeps the late flush input out of the select tree. A flushed pick
  // means every younger candidate is flushed too.
  logic [LQ_ENTRIES-1:0]               replay_cand;
  logic [LQ_ENTRIES-1:0][  LQ_IDX_W:0] kill_and_idx;
  logic [LOAD_PIPES-1:0]               replay_found;
  logic [LOAD_PIPES-1:0][  LQ_IDX_W:0] replay_choice;
  logic [LOAD_PIPES-1:0]               pipe_found;
  logic [LOAD_PIPES-1:0][  LQ_IDX_W:0] pipe_choice;
  logic [LOAD_PIPES-1:0]               pick_valid;
  logic [LOAD_PIPES-1:0][LQ_IDX_W-1:0] pick_idx;
  logic [LQ_ENTRIES-1:0]               picked;

  always_comb begin
    for (int i = 0; i < LQ_ENTRIES; i++) begin
      replay_cand[i]  = state_r[i] == ENTRY_READY && !hold[i];
      kill_and_idx[i] = {kill[i], LQ_IDX_W'(i)};
    end
  end

  mfl_lq_age_pick #(
      .ENTRIES(LQ_ENTRIES),
      .PICKS  (LOAD_PIPES),
      .DATA_W (LQ_IDX_W + 1)
  ) u_replay_pick (
      .i_data (kill_and_idx),
      .i_valid(replay_cand),
      .i_start(head_idx),
      .o_valid(replay_found),
      .o_data (replay_choice)
  );

  // SEQUENCER SLOT
  // A request granted in this cycle is still high in the next one, so no grant
  // follows a grant. The slot takes pipe 0, and the oldest replay moves to
  // pipe 1 where there is one.
  logic                  seq_slot_grant_r;
  logic                  seq_slot_grant_nxt;
  logic [LOAD_PIPES-1:0] issue_ready_nxt;

  assign seq_slot_grant_nxt = i_seq_slot_req && !seq_slot_grant_r;

  always_comb begin
    pipe_found  = replay_found;
    pipe_choice = replay_choice;
    if (seq_slot_grant_nxt) begin
      pipe_found[0]  = 1'b0;
      pipe_choice[0] = '0;
      for (int p = 1; p < LOAD_PIPES; p++) begin
        pipe_found[p]  = replay_found[p-1];
        pipe_choice[p] = replay_choice[p-1];
      end
    end
  end

  always_comb begin
    picked = '0;
    for (int p = 0; p < LOAD_PIPES; p++) begin
      pick_valid[p] = pipe_found[p] && !pipe_choice[p][LQ_IDX_W];
      pick_idx[p] = pipe_choice[p][LQ_IDX_W-1:0];
      issue_ready_nxt[p] = !pick_valid[p] && !(p == 0 && seq_slot_grant_nxt);
      for (int i = 0; i < LQ_ENTRIES; i++) begin
        if (pipe_found[p] && pick_idx[p] == LQ_IDX_W'(i)) picked[i] = 1'b1;
      end
    end
  end

  // MISS REQUEST AND OLDEST LOAD
  // The oldest load asleep on a store's drain asks for its line once, so that
  // the line is in the L1 when the drain ends. After a page replay, or a wake
  // from that sleep, it asks in the same way while the replay runs, because
  // the replay's own miss would ask four cycles later. The answer is ignored
  // because the entry is not waiting for one, and a grant it caused is held
  // for the oldest load like that of its own miss.
  logic [LQ_ENTRIES-1:0]                  miss_cand;
  logic [LQ_ENTRIES-1:0]                  early_cand;
  logic [LQ_ENTRIES-1:0]                  open_entry;
  logic [LQ_ENTRIES-1:0][LINE_ADDR_W-1:0] entry_line;
  logic                                   miss_accept;
  logic [LQ_ENTRIES-1:0]                  line_known;
  logic [LQ_ENTRIES-1:0]                  line_wait;
  logic [LQ_ENTRIES-1:0]                  mshr_answer;
  logic [LQ_ENTRIES-1:0]                  mshr_wait;
  logic [LQ_ENTRIES-1:0][ MSHR_IDX_W-1:0] entry_mshr;
  logic [LQ_ENTRIES-1:0]                  ask_soon;

  // A load that has been translated and has not completed waits for its line
  // in every state, including a miss request or answer in flight, so the
  // line is named from the cycle after the load becomes the oldest. A held
  // load is left out, because a barrier it waits behind may need the store
  // buffer to take that way. An MSHR answer is passed on in its own cycle.
  always_comb begin
    for (int i = 0; i < LQ_ENTRIES; i++) begin
      line_known[i] = translated_r[i] && state_r[i] inside
          {ENTRY_PIPE, ENTRY_READY, ENTRY_SLEEP, ENTRY_MISS, ENTRY_MISS_WAIT};
      line_wait[i] = line_known[i] && !hold[i];
      mshr_answer[i] = state_r[i] == ENTRY_MISS_WAIT && answer_hit[i] &&
          i_miss_resp_status == MISS_MSHR;
      mshr_wait[i] = line_wait[i] &&
          (mshr_answer[i] || (state_r[i] == ENTRY_SLEEP && wait_r[i] == WAIT_MSHR));
      entry_mshr[i] = mshr_answer[i] ? i_miss_resp_mshr : mshr_r[i];
    end
  end

  always_comb begin
    for (int i = 0; i < LQ_ENTRIES; i++) begin
      early_cand[i] = o_oldest_valid && o_oldest_ptr[LQ_IDX_W-1:0] == LQ_IDX_W'(i) &&
          wait_r[i] == WAIT_SQ_DRAIN && !early_sent_r[i] && (state_r[i] == ENTRY_SLEEP ||
          (state_r[i] inside {ENTRY_READY, ENTRY_PIPE} && line_wait[i]));
      miss_cand[i] = state_r[i] == ENTRY_MISS || early_cand[i];
      ask_soon[i] = state_r[i] inside {ENTRY_READY, ENTRY_PIPE, ENTRY_MISS} || early_cand[i];
      open_entry[i] = entry_valid[i] && state_r[i] != ENTRY_DONE;
      entry_line[i] = {ppn_r[i], va_r[i][PAGE_OFFSET_W-1:LINE_OFFSET_W]};
    end
  end

  // A later invalidation of the line, by a probe or an eviction, lets it ask
  // again. The event is registered before its compare.
  logic                   line_lost_valid_r;
  logic [LINE_ADDR_W-1:0] line_lost_r;
  logic                   oldest_line_lost;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      line_lost_valid_r <= 1'b0;
    end else begin
      line_lost_valid_r <= i_line_event_valid && i_line_event_invalid;
    end
  end

  always_ff @(posedge i_clk) begin
    line_lost_r <= i_line_event_line;
  end

  assign oldest_line_lost = line_lost_valid_r && o_oldest_valid &&
      entry_line[o_oldest_ptr[LQ_IDX_W-1:0]] == line_lost_r;

  mfl_lq_miss #(
      .LQ_ENTRIES(LQ_ENTRIES),
      .MSHRS     (MSHRS),
      .ROB_ID_W  (ROB_ID_W)
  ) u_miss (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_miss_cand         (miss_cand),
      .i_open              (open_entry),
      .i_kill              (kill),
      .i_entry_ptr         (entry_ptr),
      .i_entry_rob_id      (rob_id_r),
      .i_entry_line        (entry_line),
      .i_line_wait         (line_wait),
      .i_mshr_wait         (mshr_wait),
      .i_ask_soon          (ask_soon),
      .i_entry_mshr        (entry_mshr),
      .i_head_idx          (head_idx),
      .o_miss_req_valid    (o_miss_req_valid),
      .i_miss_req_ready    (i_miss_req_ready),
      .o_miss_req_idx      (o_miss_req_idx),
      .o_miss_req_line     (o_miss_req_line),
      .o_miss_req_oldest   (o_miss_req_oldest),
      .o_oldest_valid      (o_oldest_valid),
      .o_oldest_ptr        (o_oldest_ptr),
      .o_oldest_rob_id     (o_oldest_rob_id),
      .o_oldest_wait_valid (o_oldest_wait_valid),
      .o_oldest_wait_line  (o_oldest_wait_line),
      .o_oldest_wait_asleep(o_oldest_wait_asleep),
      .o_oldest_wait_mshr  (o_oldest_wait_mshr)
  );

  assign miss_accept = o_miss_req_valid && i_miss_req_ready;

  // OLDEST LOAD REFUSED WHILE YOUNGER
  // A load told MISS_FULL before it became the oldest asks again once as the
  // oldest, which may take the last MSHR. Waiting for a busy bit to fall can
  // cost most of an L2 latency. The flag is cleared whenever the oldest load
  // changes and set when it asks as the oldest, so it never spins.
  logic                oldest_asked_r;
  logic                oldest_seen_valid_r;
  logic [LQ_PTR_W-1:0] oldest_seen_ptr_r;
  logic                oldest_changed;

  assign oldest_changed = !oldest_seen_valid_r || oldest_seen_ptr_r != o_oldest_ptr;
  assign oldest_unasked = o_oldest_valid && (oldest_changed || !oldest_asked_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      oldest_asked_r      <= 1'b0;
      oldest_seen_valid_r <= 1'b0;
      oldest_seen_ptr_r   <= '0;
    end else begin
      oldest_seen_valid_r <= o_oldest_valid;
      oldest_seen_ptr_r   <= o_oldest_ptr;
      if (miss_accept && o_miss_req_oldest) begin
        oldest_asked_r <= 1'b1;
      end else if (oldest_changed) begin
        oldest_asked_r <= 1'b0;
      end
    end
  end

  // ORDERING CHECKS
  logic [LQ_ENTRIES-1:0][DWORD_ADDR_W-1:0] entry_dword;
  logic [LOAD_PIPES-1:0][ LINE_ADDR_W-1:0] upd_line;
  logic [LQ_ENTRIES-1:0]                   drain_sleep;

  always_comb begin
    for (int i = 0; i < LQ_ENTRIES; i++) begin
      search_older[i] = entry_ptr[i] == i_sta_search_lq_ptr ||
          lq_older(i_sta_search_lq_ptr, entry_ptr[i]);
      drain_sleep[i] = state_r[i] == ENTRY_SLEEP && wait_r[i] == WAIT_SQ_DRAIN;
      entry_dword[i] = {ppn_r[i], va_r[i][PAGE_OFFSET_W-1:DWORD_OFFSET_W]};
    end
    for (int p = 0; p < LOAD_PIPES; p++) begin
      upd_line[p] = {i_upd_ppn[p], i_upd_va[p][PAGE_OFFSET_W-1:LINE_OFFSET_W]};
    end
  end

  mfl_lq_order #(
      .LOAD_PIPES(LOAD_PIPES),
      .LQ_ENTRIES(LQ_ENTRIES),
      .SQ_ENTRIES(SQ_ENTRIES),
      .ROB_ID_W  (ROB_ID_W)
  ) u_order (
      .i_clk                     (i_clk),
      .i_rst_n                   (i_rst_n),
      .i_entry_valid             (entry_valid),
      .i_executed                (executed_r),
      .i_alloc_hit               (alloc_hit),
      .i_kill                    (kill),
      .i_entry_ptr               (entry_ptr),
      .i_rob_id                  (rob_id_r),
      .i_ssit_idx                (ssit_r),
      .i_dword                   (entry_dword),
      .i_mask                    (mask_r),
      .i_fwd_valid               (fwd_valid_r),
      .i_fwd_sq_ptr              (fwd_sq_ptr_r),
      .i_predicted               (predicted),
      .i_drain_sleep             (drain_sleep),
      .i_predicted_sq_ptr        (predicted_sq_ptr),
      .i_head_idx                (head_idx),
      .i_flush_valid             (i_flush_valid),
      .i_flush_rob_id            (i_flush_rob_id),
      .i_upd_valid               (i_upd_valid),
      .i_upd_idx                 (i_upd_idx),
      .i_upd_outcome             (i_upd_outcome),
      .i_upd_wait                (i_upd_wait),
      .i_upd_wait_sq_ptr         (i_upd_wait_sq_ptr),
      .i_upd_fwd_valid           (i_upd_fwd_valid),
      .i_upd_fwd_sq_ptr          (i_upd_fwd_sq_ptr),
      .i_upd_line                (upd_line),
      .i_sta_search_valid        (i_sta_search_valid),
      .i_sta_search_dword        (i_sta_search_dword),
      .i_sta_search_mask         (i_sta_search_mask),
      .i_sta_search_sq_ptr       (i_sta_search_sq_ptr),
      .i_sta_search_lq_idx       (i_sta_search_lq_ptr[LQ_IDX_W-1:0]),
      .i_sta_search_rob_id       (i_sta_search_rob_id),
      .i_sta_search_ssit_idx     (i_sta_search_ssit_idx),
      .i_search_older            (search_older),
      .i_line_event_valid        (i_line_event_valid),
      .i_line_event_line         (i_line_event_line),
      .i_line_event_invalid      (i_line_event_invalid),
      .i_left_valid              (i_left_valid),
      .i_left_dword              (i_left_dword),
      .i_left_mask               (i_left_mask),
      .i_left_sq_ptr             (i_left_sq_ptr),
      .i_left_ssit_idx           (i_left_ssit_idx),
      .o_violation_valid         (o_violation_valid),
      .o_violation_rob_id        (o_violation_rob_id),
      .o_violation_train         (o_violation_train),
      .o_violation_load_ssit_idx (o_violation_load_ssit_idx),
      .o_violation_store_ssit_idx(o_violation_store_ssit_idx),
      .o_near_train_valid        (o_near_train_valid),
      .o_near_train_load_ssit_idx(o_near_train_load_ssit_idx),
      .o_near_train_sq_idx       (o_near_train_sq_idx),
      .o_near_train_left         (o_near_train_left),
      .o_near_store_ssit_idx     (o_near_store_ssit_idx)
  );

  // EARLY REQUEST FLAGS
  always_comb begin
    for (int i = 0; i < LQ_ENTRIES; i++) begin
      early_sent_nxt[i] = early_sent_r[i] &&
          !(oldest_line_lost && o_oldest_ptr[LQ_IDX_W-1:0] == LQ_IDX_W'(i));
      if (miss_accept && o_miss_req_idx == LQ_IDX_W'(i)) begin
        early_sent_nxt[i] = 1'b1;
      end
      if (alloc_hit[i] || upd_hit[i]) begin
        early_sent_nxt[i] = 1'b0;
      end
    end
  end

  // ENTRY NEXT STATE
  always_comb begin
    for (int i = 0; i < LQ_ENTRIES; i++) begin
      state_nxt[i]    = state_r[i];
      executed_nxt[i] = executed_r[i];
      wait_nxt[i]     = wait_r[i];
      mshr_nxt[i]     = mshr_r[i];
      if (kill[i] || retire_free[i]) begin
        state_nxt[i] = ENTRY_FREE;
      end else if (alloc_hit[i]) begin
        state_nxt[i]    = ENTRY_ISSUE;
        executed_nxt[i] = 1'b0;
      end else if (upd_hit[i]) begin
        state_nxt[i]    = upd_state[upd_pipe[i]];
        executed_nxt[i] = i_upd_outcome[upd_pipe[i]] == LD_DONE;
        wait_nxt[i]     = i_upd_wait[upd_pipe[i]];
      end else begin
        unique case (state_r[i])
          ENTRY_READY: begin
            if (picked[i]) state_nxt[i] = ENTRY_PIPE;
          end
          ENTRY_SLEEP: begin
            if (wake_ready[i]) state_nxt[i] = ENTRY_READY;
            else if (wake_miss[i]) state_nxt[i] = ENTRY_MISS;
          end
          ENTRY_MISS: begin
            if (miss_accept && o_miss_req_idx == LQ_IDX_W'(i)) state_nxt[i] = ENTRY_MISS_WAIT;
          end
          ENTRY_MISS_WAIT: begin
            // Answers for flushed or reallocated entries find no waiting entry
            // here and are dropped.
            if (answer_hit[i]) begin
              state_nxt[i] = answer_state;
              wait_nxt[i]  = answer_wait;
              mshr_nxt[i]  = i_miss_resp_mshr;
            end
          end
          default: ;
        endcase
      end
    end
  end

  // CONTROL REGISTERS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_r           <= '0;
      tail_r           <= '0;
      free_r           <= LQ_CNT_W'(LQ_ENTRIES);
      replay_valid_r   <= '0;
      replay_idx_r     <= '0;
      issue_ready_r    <= '1;
      seq_slot_grant_r <= 1'b0;
      executed_r       <= '0;
      early_sent_r     <= '0;
      mshr_busy_r      <= '0;
      for (int i = 0; i < LQ_ENTRIES; i++) begin
        state_r[i] <= ENTRY_FREE;
        wait_r[i]  <= WAIT_NONE;
        mshr_r[i]  <= '0;
      end
    end else begin
      head_r           <= head_nxt;
      tail_r           <= tail_nxt;
      free_r           <= free_nxt;
      replay_valid_r   <= pick_valid;
      replay_idx_r     <= pick_idx;
      issue_ready_r    <= issue_ready_nxt;
      seq_slot_grant_r <= seq_slot_grant_nxt;
      executed_r       <= executed_nxt;
      early_sent_r     <= early_sent_nxt;
      mshr_busy_r      <= i_mshr_busy;
      for (int i = 0; i < LQ_ENTRIES; i++) begin
        state_r[i] <= state_nxt[i];
        wait_r[i]  <= wait_nxt[i];
        mshr_r[i]  <= mshr_nxt[i];
      end
    end
  end

  // ENTRY DATA REGISTERS
  always_ff @(posedge i_clk) begin
    for (int i = 0; i < LQ_ENTRIES; i++) begin
      if (alloc_hit[i]) begin
        wrap_r[i]   <= i_alloc_ptr[alloc_lane[i]][LQ_IDX_W];
        rob_id_r[i] <= i_alloc_rob_id[alloc_lane[i]];
        sq_ptr_r[i] <= i_alloc_sq_ptr[alloc_lane[i]];
        ssit_r[i]   <= ssit_index(i_alloc_pc[alloc_lane[i]]);
      end
      if (upd_hit[i]) begin
        va_r[i]          <= i_upd_va[upd_pipe[i]];
        size_r[i]        <= i_upd_size[upd_pipe[i]];
        ext_r[i]         <= i_upd_ext[upd_pipe[i]];
        dest_r[i]        <= i_upd_dest[upd_pipe[i]];
        translated_r[i]  <= i_upd_translated[upd_pipe[i]];
        ppn_r[i]         <= i_upd_ppn[upd_pipe[i]];
        mask_r[i]        <= i_upd_mask[upd_pipe[i]];
        fwd_valid_r[i]   <= i_upd_fwd_valid[upd_pipe[i]];
        fwd_sq_ptr_r[i]  <= i_upd_fwd_sq_ptr[upd_pipe[i]];
        wait_sq_ptr_r[i] <= i_upd_wait_sq_ptr[upd_pipe[i]];
      end
    end
  end

  // READ PORTS
  // The replay's page number has its own port, read from the replay flops, so
  // the SQ page compare in E0 does not wait for the issue index.
  always_comb begin
    for (int p = 0; p < LOAD_PIPES; p++) begin
      o_replay_translated[p] = replay_valid_r[p] && translated_r[replay_idx_r[p]];
      o_replay_ppn[p]        = ppn_r[replay_idx_r[p]];
      o_rd_rob_id[p]         = rob_id_r[i_rd_idx[p]];
      o_rd_ptr[p]            = {wrap_r[i_rd_idx[p]], i_rd_idx[p]};
      o_rd_snapshot[p]       = sq_ptr_r[i_rd_idx[p]];
      o_rd_va[p]             = va_r[i_rd_idx[p]];
      o_rd_size[p]           = size_r[i_rd_idx[p]];
      o_rd_ext[p]            = ext_r[i_rd_idx[p]];
      o_rd_dest[p]           = dest_r[i_rd_idx[p]];
      o_rd_translated[p]     = translated_r[i_rd_idx[p]];
      o_rd_ppn[p]            = ppn_r[i_rd_idx[p]];
    end
  end

  // OUTPUTS
  assign o_tail_ptr       = tail_r;
  assign o_kill           = kill;
  assign o_free           = free_r;
  assign o_hold           = hold;
  assign o_issue_hold     = issue_hold;
  assign o_issue_ready    = issue_ready_r;
  assign o_replay_valid   = replay_valid_r;
  assign o_replay_idx     = replay_idx_r;
  assign o_seq_slot_grant = seq_slot_grant_r;

  // ASSERTIONS
  logic [ ALLOC_LANES-1:0] alloc_ptr_ok;
  logic [RETIRE_LANES-1:0] retire_ok;
  logic [    LQ_PTR_W-1:0] occupancy;
  logic [  LQ_ENTRIES-1:0] in_window;
  logic [  LOAD_PIPES-1:0] upd_target_ok;
  logic [  LOAD_PIPES-1:0] replay_target_ok;
  logic [  LOAD_PIPES-1:0] issue_not_held;
  logic [  LQ_ENTRIES-1:0] hold_e1_r;
  logic [  LQ_ENTRIES-1:0] hold_e2_r;
  logic                    miss_target_ok;
  logic [  LQ_ENTRIES-1:0] early_cand_r;
  logic [  LQ_ENTRIES-1:0] alloc_e1_r;
  logic [  LQ_ENTRIES-1:0] alloc_e2_r;
  logic [  LOAD_PIPES-1:0] delivery_ok;
  logic [  LOAD_PIPES-1:0] barrier_sleep_ok;
  logic [  LOAD_PIPES-1:0] upd_after_lag;
  logic [  LQ_ENTRIES-1:0] waiting_r;
  logic [  LQ_ENTRIES-1:0] asleep_r;
  logic [  LQ_ENTRIES-1:0] updated_r;
  logic [    LQ_IDX_W-1:0] oldest_idx;

  always_comb begin
    logic [LANE_CNT_W-1:0] rank;
    rank = '0;
    for (int lane = 0; lane < ALLOC_LANES; lane++) begin
      alloc_ptr_ok[lane] = !i_alloc_valid[lane] ||
          (i_alloc_ptr[lane] == tail_r + LQ_PTR_W'(rank) &&
           i_alloc_kind[lane] == UOP_LOAD &&
           state_r[i_alloc_ptr[lane][LQ_IDX_W-1:0]] == ENTRY_FREE);
      rank = rank + LANE_CNT_W'(i_alloc_valid[lane]);
    end
  end

  always_comb begin
    for (int lane = 0; lane < RETIRE_LANES; lane++) begin
      logic [LQ_IDX_W-1:0] idx;
      idx = head_idx + LQ_IDX_W'(retire_rank[lane]);
      retire_ok[lane] = !retire_load[lane] ||
          (state_r[idx] == ENTRY_DONE && rob_id_r[idx] == i_retire_rob_id[lane] && !kill[idx]);
    end
  end

  assign occupancy = tail_r - head_r;
  // An early request is picked from last cycle's states, and its entry may
  // have woken since.
  always_ff @(posedge i_clk) begin
    early_cand_r <= early_cand;
  end

  assign miss_target_ok = !o_miss_req_valid || state_r[o_miss_req_idx] == ENTRY_MISS ||
      early_cand_r[o_miss_req_idx];

  // A first pass reaches its E2 update two cycles after its issue, so the
  // hold bits are delayed to meet it.
  always_ff @(posedge i_clk) begin
    hold_e1_r <= hold;
    hold_e2_r <= hold_e1_r;
  end

  // The barrier flops lag allocation by two cycles. A pass that reached E2
  // sooner could miss a barrier allocated together with its load.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      alloc_e1_r <= '0;
      alloc_e2_r <= '0;
    end else begin
      alloc_e1_r <= alloc_hit;
      alloc_e2_r <= alloc_e1_r;
    end
  end

  // A load that had its line and was not held in the last cycle is named
  // with that line as soon as it is the oldest. An update in the last cycle
  // may have written another line since.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      waiting_r <= '0;
      asleep_r  <= '0;
      updated_r <= '0;
    end else begin
      updated_r <= upd_hit;
      for (int i = 0; i < LQ_ENTRIES; i++) begin
        waiting_r[i] <= line_known[i] && !hold[i];
        asleep_r[i]  <= line_known[i] && !hold[i] && state_r[i] == ENTRY_SLEEP &&
            wait_r[i] == WAIT_MSHR;
      end
    end
  end

  assign oldest_idx = o_oldest_ptr[LQ_IDX_W-1:0];

  always_comb begin
    for (int i = 0; i < LQ_ENTRIES; i++) begin
      in_window[i] = LQ_PTR_W'(LQ_IDX_W'(LQ_IDX_W'(i) - head_idx)) < occupancy;
    end
    for (int p = 0; p < LOAD_PIPES; p++) begin
      replay_target_ok[p] = !replay_valid_r[p] || state_r[replay_idx_r[p]] == ENTRY_PIPE;
      issue_not_held[p] = !i_upd_valid[p] || state_r[i_upd_idx[p]] != ENTRY_ISSUE ||
          !hold_e2_r[i_upd_idx[p]];
      upd_target_ok[p] = !i_upd_valid[p] ||
          ((state_r[i_upd_idx[p]] == ENTRY_ISSUE || state_r[i_upd_idx[p]] == ENTRY_PIPE) &&
           (i_upd_outcome[p] != LD_SLEEP || i_upd_wait[p] != WAIT_NONE));
      delivery_ok[p] = !i_upd_valid[p] || i_upd_outcome[p] != LD_DONE ||
          !behind_barrier[i_upd_idx[p]];
      barrier_sleep_ok[p] = !i_upd_valid[p] ||
          (i_upd_outcome[p] == LD_SLEEP && i_upd_wait[p] == WAIT_BARRIER) ==
          (behind_barrier[i_upd_idx[p]] && i_upd_outcome[p] != LD_FAULT);
      upd_after_lag[p] = !i_upd_valid[p] || !(alloc_e1_r[i_upd_idx[p]] || alloc_e2_r[i_upd_idx[p]]);
    end
  end

  a_alloc_within_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) LQ_CNT_W'(alloc_count) <= free_r);

  a_alloc_lanes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) &alloc_ptr_ok);

  a_no_alloc_in_flush :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_flush_valid && |i_alloc_valid));

  a_retire_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) &retire_ok);

  a_occupancy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      occupancy <= LQ_PTR_W'(LQ_ENTRIES) &&
      free_r == LQ_CNT_W'(LQ_ENTRIES) - LQ_CNT_W'(occupancy));

  a_valid_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) entry_valid == in_window);

  a_update_target :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) &upd_target_ok);

  a_ready_is_not_replay :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      issue_ready_r == ~(replay_valid_r | LOAD_PIPES'(seq_slot_grant_r)));

  a_no_delivery_behind_barrier :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) &delivery_ok);

  a_barrier_sleep :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) &barrier_sleep_ok);

  a_first_pass_after_barrier_lag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) &upd_after_lag);

  a_slot_grant_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_seq_slot_req |=> !seq_slot_grant_r);

  a_slot_grant_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_seq_slot_req && !seq_slot_grant_r |=> seq_slot_grant_r);

  a_slot_grant_not_twice :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) seq_slot_grant_r |=> !seq_slot_grant_r);

  a_held_load_not_issued :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) &issue_not_held);

  a_miss_status :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_miss_resp_valid || i_miss_resp_status inside {MISS_PRESENT, MISS_MSHR, MISS_FULL});

  a_search_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_sta_search_valid || i_sta_search_sq_ptr[SQ_IDX_W-1:0] < SQ_IDX_W'(SQ_ENTRIES));

  a_miss_request_waits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) miss_target_ok);

  a_oldest_line_named :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_oldest_valid && waiting_r[oldest_idx]
      |-> o_oldest_wait_valid &&
      (updated_r[oldest_idx] || o_oldest_wait_line == entry_line[oldest_idx]));

  a_oldest_mshr_named :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_oldest_valid && asleep_r[oldest_idx] && state_r[oldest_idx] == ENTRY_SLEEP
      |-> o_oldest_wait_asleep && o_oldest_wait_mshr == mshr_r[oldest_idx]);

  a_miss_flag_is_oldest :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_miss_req_valid
      |-> o_miss_req_oldest == (o_oldest_valid && oldest_idx == o_miss_req_idx));

  a_replay_in_pipe :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) &replay_target_ok);

  if (LOAD_PIPES > 1) begin : g_pair_asserts
    a_distinct_updates :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !(&i_upd_valid) || i_upd_idx[0] != i_upd_idx[1]);

    a_distinct_replays :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !(&replay_valid_r) || replay_idx_r[0] != replay_idx_r[1]);

    a_pick_order :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !pick_valid[1] || pick_valid[0] || seq_slot_grant_nxt);
  end

  if (LOAD_PIPES > 1) begin : g_pick_order_assert
    a_second_replay_after_first :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) replay_found[1] |-> replay_found[0]);
  end

endmodule
