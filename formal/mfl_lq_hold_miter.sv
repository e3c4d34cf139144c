// Load queue against a copy with another reset value of the pending bits, on unconstrained inputs.
module mfl_lq_hold_miter
  import mfl_pkg::*;
#(
    localparam int LOAD_PIPES = 2,
    localparam int LQ_ENTRIES = 4,
    localparam int SQ_ENTRIES = 4,
    localparam int MSHRS = 2,
    localparam int ROB_ID_W = ROB_ID_W_DEFAULT,
    localparam int PREG_W = PREG_W_DEFAULT,
    localparam int LQ_IDX_W = $clog2(LQ_ENTRIES),
    localparam int LQ_PTR_W = LQ_IDX_W + 1,
    localparam int LQ_CNT_W = $clog2(LQ_ENTRIES + 1),
    localparam int SQ_IDX_W = $clog2(SQ_ENTRIES),
    localparam int SQ_PTR_W = SQ_IDX_W + 1,
    localparam int MSHR_IDX_W = $clog2(MSHRS)
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic [ALLOC_LANES-1:0] i_alloc_valid,
    input logic [ALLOC_LANES-1:0][LQ_PTR_W-1:0] i_alloc_ptr,
    input logic [ALLOC_LANES-1:0][SQ_PTR_W-1:0] i_alloc_sq_ptr,
    input uop_kind_e [ALLOC_LANES-1:0] i_alloc_kind,
    input logic [ALLOC_LANES-1:0][ROB_ID_W-1:0] i_alloc_rob_id,
    input logic [ALLOC_LANES-1:0][VA_W-1:0] i_alloc_pc,
    input logic [ALLOC_LANES-1:0] i_alloc_hold,
    input logic [ALLOC_LANES-1:0] i_pred_valid,
    input logic [ALLOC_LANES-1:0][LQ_PTR_W-1:0] i_pred_lq_ptr,
    input logic [ALLOC_LANES-1:0] i_pred_store_valid,
    input logic [ALLOC_LANES-1:0] i_pred_near,
    input logic [ALLOC_LANES-1:0][SQ_PTR_W-1:0] i_pred_sq_ptr,
    input logic [SQ_ENTRIES-1:0] i_sq_st_ready,
    input logic [RETIRE_LANES-1:0] i_retire_valid,
    input uop_kind_e [RETIRE_LANES-1:0] i_retire_kind,
    input logic [RETIRE_LANES-1:0][ROB_ID_W-1:0] i_retire_rob_id,
    input logic i_flush_valid,
    input logic [ROB_ID_W-1:0] i_flush_rob_id,
    input logic i_seq_slot_req,
    input logic [LOAD_PIPES-1:0] i_issue_valid,
    input logic [LOAD_PIPES-1:0][LQ_IDX_W-1:0] i_issue_idx,
    input logic i_sq_barrier_valid,
    input logic [SQ_PTR_W-1:0] i_sq_barrier_ptr,
    input logic [LOAD_PIPES-1:0][LQ_IDX_W-1:0] i_rd_idx,
    input logic [LOAD_PIPES-1:0] i_upd_valid,
    input logic [LOAD_PIPES-1:0][LQ_IDX_W-1:0] i_upd_idx,
    input ld_outcome_e [LOAD_PIPES-1:0] i_upd_outcome,
    input ld_wait_e [LOAD_PIPES-1:0] i_upd_wait,
    input logic [LOAD_PIPES-1:0][SQ_PTR_W-1:0] i_upd_wait_sq_ptr,
    input logic [LOAD_PIPES-1:0][VA_W-1:0] i_upd_va,
    input mem_size_e [LOAD_PIPES-1:0] i_upd_size,
    input load_ext_e [LOAD_PIPES-1:0] i_upd_ext,
    input logic [LOAD_PIPES-1:0][PREG_W-1:0] i_upd_dest,
    input logic [LOAD_PIPES-1:0] i_upd_translated,
    input logic [LOAD_PIPES-1:0][PPN_W-1:0] i_upd_ppn,
    input logic [LOAD_PIPES-1:0][DWORD_BYTES-1:0] i_upd_mask,
    input logic [LOAD_PIPES-1:0] i_upd_fwd_valid,
    input logic [LOAD_PIPES-1:0][SQ_PTR_W-1:0] i_upd_fwd_sq_ptr,
    input logic i_sta_search_valid,
    input logic [DWORD_ADDR_W-1:0] i_sta_search_dword,
    input logic [DWORD_BYTES-1:0] i_sta_search_mask,
    input logic [SQ_PTR_W-1:0] i_sta_search_sq_ptr,
    input logic [LQ_PTR_W-1:0] i_sta_search_lq_ptr,
    input logic [ROB_ID_W-1:0] i_sta_search_rob_id,
    input logic [SSIT_IDX_W-1:0] i_sta_search_ssit_idx,
    input logic i_line_event_valid,
    input logic [LINE_ADDR_W-1:0] i_line_event_line,
    input logic i_line_event_invalid,
    input logic i_left_valid,
    input logic [DWORD_ADDR_W-1:0] i_left_dword,
    input logic [DWORD_BYTES-1:0] i_left_mask,
    input logic [SQ_PTR_W-1:0] i_left_sq_ptr,
    input logic [SSIT_IDX_W-1:0] i_left_ssit_idx,
    input logic [SQ_ENTRIES-1:0] i_sq_data_valid,
    input logic [SQ_PTR_W-1:0] i_sq_head_ptr,
    input logic [SQ_PTR_W-1:0] i_sq_tail_ptr,
    input logic i_tlb_refill,
    input logic [MSHRS-1:0] i_mshr_busy,
    input logic i_miss_req_ready,
    input logic i_miss_resp_valid,
    input logic [LQ_IDX_W-1:0] i_miss_resp_idx,
    input miss_status_e i_miss_resp_status,
    input logic [MSHR_IDX_W-1:0] i_miss_resp_mshr
);

  // ORIGINAL AND COPY
  logic [LQ_PTR_W-1:0] o_tail_ptr;
  logic [LQ_PTR_W-1:0] o_tail_ptr_mutant;
  logic [LQ_CNT_W-1:0] o_free;
  logic [LQ_CNT_W-1:0] o_free_mutant;
  logic [LQ_ENTRIES-1:0] o_hold;
  logic [LQ_ENTRIES-1:0] o_hold_mutant;
  logic [LQ_ENTRIES-1:0] o_issue_hold;
  logic [LQ_ENTRIES-1:0] o_issue_hold_mutant;
  logic [LQ_ENTRIES-1:0] o_kill;
  logic [LQ_ENTRIES-1:0] o_kill_mutant;
  logic [LOAD_PIPES-1:0] o_issue_ready;
  logic [LOAD_PIPES-1:0] o_issue_ready_mutant;
  logic [LOAD_PIPES-1:0] o_replay_valid;
  logic [LOAD_PIPES-1:0] o_replay_valid_mutant;
  logic [LOAD_PIPES-1:0][LQ_IDX_W-1:0] o_replay_idx;
  logic [LOAD_PIPES-1:0][LQ_IDX_W-1:0] o_replay_idx_mutant;
  logic [LOAD_PIPES-1:0] o_replay_translated;
  logic [LOAD_PIPES-1:0] o_replay_translated_mutant;
  logic [LOAD_PIPES-1:0][PPN_W-1:0] o_replay_ppn;
  logic [LOAD_PIPES-1:0][PPN_W-1:0] o_replay_ppn_mutant;
  logic o_seq_slot_grant;
  logic o_seq_slot_grant_mutant;
  logic [LOAD_PIPES-1:0][ROB_ID_W-1:0] o_rd_rob_id;
  logic [LOAD_PIPES-1:0][ROB_ID_W-1:0] o_rd_rob_id_mutant;
  logic [LOAD_PIPES-1:0][LQ_PTR_W-1:0] o_rd_ptr;
  logic [LOAD_PIPES-1:0][LQ_PTR_W-1:0] o_rd_ptr_mutant;
  logic [LOAD_PIPES-1:0][SQ_PTR_W-1:0] o_rd_snapshot;
  logic [LOAD_PIPES-1:0][SQ_PTR_W-1:0] o_rd_snapshot_mutant;
  logic [LOAD_PIPES-1:0][VA_W-1:0] o_rd_va;
  logic [LOAD_PIPES-1:0][VA_W-1:0] o_rd_va_mutant;
  mem_size_e [LOAD_PIPES-1:0] o_rd_size;
  mem_size_e [LOAD_PIPES-1:0] o_rd_size_mutant;
  load_ext_e [LOAD_PIPES-1:0] o_rd_ext;
  load_ext_e [LOAD_PIPES-1:0] o_rd_ext_mutant;
  logic [LOAD_PIPES-1:0][PREG_W-1:0] o_rd_dest;
  logic [LOAD_PIPES-1:0][PREG_W-1:0] o_rd_dest_mutant;
  logic [LOAD_PIPES-1:0] o_rd_translated;
  logic [LOAD_PIPES-1:0] o_rd_translated_mutant;
  logic [LOAD_PIPES-1:0][PPN_W-1:0] o_rd_ppn;
  logic [LOAD_PIPES-1:0][PPN_W-1:0] o_rd_ppn_mutant;
  logic o_violation_valid;
  logic o_violation_valid_mutant;
  logic [ROB_ID_W-1:0] o_violation_rob_id;
  logic [ROB_ID_W-1:0] o_violation_rob_id_mutant;
  logic o_violation_train;
  logic o_violation_train_mutant;
  logic [SSIT_IDX_W-1:0] o_violation_load_ssit_idx;
  logic [SSIT_IDX_W-1:0] o_violation_load_ssit_idx_mutant;
  logic [SSIT_IDX_W-1:0] o_violation_store_ssit_idx;
  logic [SSIT_IDX_W-1:0] o_violation_store_ssit_idx_mutant;
  logic o_oldest_valid;
  logic o_oldest_valid_mutant;
  logic [LQ_PTR_W-1:0] o_oldest_ptr;
  logic [LQ_PTR_W-1:0] o_oldest_ptr_mutant;
  logic [ROB_ID_W-1:0] o_oldest_rob_id;
  logic [ROB_ID_W-1:0] o_oldest_rob_id_mutant;
  logic o_miss_req_valid;
  logic o_miss_req_valid_mutant;
  logic [LQ_IDX_W-1:0] o_miss_req_idx;
  logic [LQ_IDX_W-1:0] o_miss_req_idx_mutant;
  logic [LINE_ADDR_W-1:0] o_miss_req_line;
  logic [LINE_ADDR_W-1:0] o_miss_req_line_mutant;
  logic o_miss_req_oldest;
  logic o_miss_req_oldest_mutant;
  logic [LOAD_PIPES-1:0] o_near_train_valid;
  logic [LOAD_PIPES-1:0] o_near_train_valid_mutant;
  logic [LOAD_PIPES-1:0][SSIT_IDX_W-1:0] o_near_train_load_ssit_idx;
  logic [LOAD_PIPES-1:0][SSIT_IDX_W-1:0] o_near_train_load_ssit_idx_mutant;
  logic [LOAD_PIPES-1:0][SQ_IDX_W-1:0] o_near_train_sq_idx;
  logic [LOAD_PIPES-1:0][SQ_IDX_W-1:0] o_near_train_sq_idx_mutant;
  logic [LOAD_PIPES-1:0] o_near_train_left;
  logic [LOAD_PIPES-1:0] o_near_train_left_mutant;
  logic [LOAD_PIPES-1:0][SSIT_IDX_W-1:0] o_near_store_ssit_idx;
  logic [LOAD_PIPES-1:0][SSIT_IDX_W-1:0] o_near_store_ssit_idx_mutant;
  logic o_oldest_wait_valid;
  logic o_oldest_wait_valid_mutant;
  logic [LINE_ADDR_W-1:0] o_oldest_wait_line;
  logic [LINE_ADDR_W-1:0] o_oldest_wait_line_mutant;
  logic o_oldest_wait_asleep;
  logic o_oldest_wait_asleep_mutant;
  logic [MSHR_IDX_W-1:0] o_oldest_wait_mshr;
  logic [MSHR_IDX_W-1:0] o_oldest_wait_mshr_mutant;

  mfl_load_queue #(
      .LOAD_PIPES(LOAD_PIPES),
      .LQ_ENTRIES(LQ_ENTRIES),
      .SQ_ENTRIES(SQ_ENTRIES),
      .MSHRS     (MSHRS)
  ) u_lq (
      .*
  );

  mfl_load_queue_mutant #(
      .LOAD_PIPES(LOAD_PIPES),
      .LQ_ENTRIES(LQ_ENTRIES),
      .SQ_ENTRIES(SQ_ENTRIES),
      .MSHRS     (MSHRS)
  ) u_lq_mutant (
      .o_tail_ptr(o_tail_ptr_mutant),
      .o_free(o_free_mutant),
      .o_hold(o_hold_mutant),
      .o_issue_hold(o_issue_hold_mutant),
      .o_kill(o_kill_mutant),
      .o_issue_ready(o_issue_ready_mutant),
      .o_replay_valid(o_replay_valid_mutant),
      .o_replay_idx(o_replay_idx_mutant),
      .o_replay_translated(o_replay_translated_mutant),
      .o_replay_ppn(o_replay_ppn_mutant),
      .o_seq_slot_grant(o_seq_slot_grant_mutant),
      .o_rd_rob_id(o_rd_rob_id_mutant),
      .o_rd_ptr(o_rd_ptr_mutant),
      .o_rd_snapshot(o_rd_snapshot_mutant),
      .o_rd_va(o_rd_va_mutant),
      .o_rd_size(o_rd_size_mutant),
      .o_rd_ext(o_rd_ext_mutant),
      .o_rd_dest(o_rd_dest_mutant),
      .o_rd_translated(o_rd_translated_mutant),
      .o_rd_ppn(o_rd_ppn_mutant),
      .o_violation_valid(o_violation_valid_mutant),
      .o_violation_rob_id(o_violation_rob_id_mutant),
      .o_violation_train(o_violation_train_mutant),
      .o_violation_load_ssit_idx(o_violation_load_ssit_idx_mutant),
      .o_violation_store_ssit_idx(o_violation_store_ssit_idx_mutant),
      .o_oldest_valid(o_oldest_valid_mutant),
      .o_oldest_ptr(o_oldest_ptr_mutant),
      .o_oldest_rob_id(o_oldest_rob_id_mutant),
      .o_miss_req_valid(o_miss_req_valid_mutant),
      .o_miss_req_idx(o_miss_req_idx_mutant),
      .o_miss_req_line(o_miss_req_line_mutant),
      .o_miss_req_oldest(o_miss_req_oldest_mutant),
      .o_near_train_valid(o_near_train_valid_mutant),
      .o_near_train_load_ssit_idx(o_near_train_load_ssit_idx_mutant),
      .o_near_train_sq_idx(o_near_train_sq_idx_mutant),
      .o_near_train_left(o_near_train_left_mutant),
      .o_near_store_ssit_idx(o_near_store_ssit_idx_mutant),
      .o_oldest_wait_valid(o_oldest_wait_valid_mutant),
      .o_oldest_wait_line(o_oldest_wait_line_mutant),
      .o_oldest_wait_asleep(o_oldest_wait_asleep_mutant),
      .o_oldest_wait_mshr(o_oldest_wait_mshr_mutant),
      .*
  );

  // ALLOCATED ENTRIES
  logic [LQ_ENTRIES-1:0] allocated;
  logic state_same;
  logic outputs_ok;

  logic states_same;

  assign allocated = u_lq.entry_valid;

  always_comb begin
    states_same = 1'b1;
    for (int i = 0; i < LQ_ENTRIES; i++) begin
      if (u_lq.state_r[i] != u_lq_mutant.state_r[i]) states_same = 1'b0;
    end
  end

  // The two copies differ only in the pending and hold bits of free entries.
  assign state_same =
      u_lq.dest_r == u_lq_mutant.dest_r &&
      u_lq.alloc_e1_r == u_lq_mutant.alloc_e1_r &&
      u_lq.alloc_e2_r == u_lq_mutant.alloc_e2_r &&
      u_lq.asleep_r == u_lq_mutant.asleep_r &&
      u_lq.early_cand_r == u_lq_mutant.early_cand_r &&
      u_lq.oldest_asked_r == u_lq_mutant.oldest_asked_r &&
      u_lq.oldest_seen_ptr_r == u_lq_mutant.oldest_seen_ptr_r &&
      u_lq.oldest_seen_valid_r == u_lq_mutant.oldest_seen_valid_r &&
      u_lq.updated_r == u_lq_mutant.updated_r &&
      u_lq.waiting_r == u_lq_mutant.waiting_r &&
      u_lq.u_order.near_load_ssit_idx_r == u_lq_mutant.u_order.near_load_ssit_idx_r &&
      u_lq.u_order.near_store_sq_idx_r == u_lq_mutant.u_order.near_store_sq_idx_r &&
      u_lq.u_order.near_valid_r == u_lq_mutant.u_order.near_valid_r &&
      u_lq.u_order.sleeper_sq_idx_r == u_lq_mutant.u_order.sleeper_sq_idx_r &&
      u_lq.u_order.sleeper_ssit_idx_r == u_lq_mutant.u_order.sleeper_ssit_idx_r &&
      u_lq.u_order.sleeper_valid_r == u_lq_mutant.u_order.sleeper_valid_r &&
      u_lq.u_order.left_valid_r == u_lq_mutant.u_order.left_valid_r &&
      u_lq.u_order.left_dword_r == u_lq_mutant.u_order.left_dword_r &&
      u_lq.u_order.left_mask_r == u_lq_mutant.u_order.left_mask_r &&
      u_lq.u_order.left_sq_ptr_r == u_lq_mutant.u_order.left_sq_ptr_r &&
      u_lq.u_order.left_ssit_idx_r == u_lq_mutant.u_order.left_ssit_idx_r &&
      u_lq.u_order.left_wr_r == u_lq_mutant.u_order.left_wr_r &&
      u_lq.u_order.read_valid_r == u_lq_mutant.u_order.read_valid_r &&
      u_lq.u_order.read_idx_r == u_lq_mutant.u_order.read_idx_r &&
      u_lq.u_order.left_hit_r == u_lq_mutant.u_order.left_hit_r &&
      u_lq.u_order.left_load_ssit_idx_r == u_lq_mutant.u_order.left_load_ssit_idx_r &&
      u_lq.u_order.left_store_ssit_idx_r == u_lq_mutant.u_order.left_store_ssit_idx_r &&
      u_lq.u_miss.wait_asleep_r == u_lq_mutant.u_miss.wait_asleep_r &&
      u_lq.u_miss.wait_line_r == u_lq_mutant.u_miss.wait_line_r &&
      u_lq.u_miss.wait_mshr_r == u_lq_mutant.u_miss.wait_mshr_r &&
      u_lq.u_miss.wait_valid_r == u_lq_mutant.u_miss.wait_valid_r &&
      u_lq.u_miss.ask_soon_r == u_lq_mutant.u_miss.ask_soon_r &&
      u_lq.early_sent_r == u_lq_mutant.early_sent_r &&
      u_lq.executed_r == u_lq_mutant.executed_r &&
      u_lq.ext_r == u_lq_mutant.ext_r &&
      u_lq.free_r == u_lq_mutant.free_r &&
      u_lq.fwd_sq_ptr_r == u_lq_mutant.fwd_sq_ptr_r &&
      u_lq.fwd_valid_r == u_lq_mutant.fwd_valid_r &&
      u_lq.head_r == u_lq_mutant.head_r &&
      u_lq.issue_ready_r == u_lq_mutant.issue_ready_r &&
      u_lq.line_lost_r == u_lq_mutant.line_lost_r &&
      u_lq.line_lost_valid_r == u_lq_mutant.line_lost_valid_r &&
      u_lq.mask_r == u_lq_mutant.mask_r &&
      u_lq.mshr_busy_r == u_lq_mutant.mshr_busy_r &&
      u_lq.mshr_r == u_lq_mutant.mshr_r &&
      u_lq.ppn_r == u_lq_mutant.ppn_r &&
      u_lq.replay_idx_r == u_lq_mutant.replay_idx_r &&
      u_lq.replay_valid_r == u_lq_mutant.replay_valid_r &&
      u_lq.rob_id_r == u_lq_mutant.rob_id_r &&
      u_lq.seq_slot_grant_r == u_lq_mutant.seq_slot_grant_r &&
      u_lq.size_r == u_lq_mutant.size_r &&
      u_lq.sq_ptr_r == u_lq_mutant.sq_ptr_r &&
      u_lq.ssit_r == u_lq_mutant.ssit_r &&
      states_same &&
      u_lq.tail_r == u_lq_mutant.tail_r &&
      u_lq.translated_r == u_lq_mutant.translated_r &&
      u_lq.va_r == u_lq_mutant.va_r &&
      u_lq.wait_r == u_lq_mutant.wait_r &&
      u_lq.wait_sq_ptr_r == u_lq_mutant.wait_sq_ptr_r &&
      u_lq.wrap_r == u_lq_mutant.wrap_r &&
      u_lq.u_hold.predicted_r == u_lq_mutant.u_hold.predicted_r &&
      u_lq.u_hold.near_r == u_lq_mutant.u_hold.near_r &&
      u_lq.u_hold.unissued_r == u_lq_mutant.u_hold.unissued_r &&
      (u_lq.u_hold.issue_hold_r & allocated) == (u_lq_mutant.u_hold.issue_hold_r & allocated) &&
      u_lq.u_hold.store_ptr_r == u_lq_mutant.u_hold.store_ptr_r &&
      u_lq.u_miss.miss_req_idx_r == u_lq_mutant.u_miss.miss_req_idx_r &&
      u_lq.u_miss.miss_req_line_r == u_lq_mutant.u_miss.miss_req_line_r &&
      u_lq.u_miss.miss_req_oldest_r == u_lq_mutant.u_miss.miss_req_oldest_r &&
      u_lq.u_miss.miss_req_valid_r == u_lq_mutant.u_miss.miss_req_valid_r &&
      u_lq.u_miss.oldest_ptr_r == u_lq_mutant.u_miss.oldest_ptr_r &&
      u_lq.u_miss.oldest_rob_id_r == u_lq_mutant.u_miss.oldest_rob_id_r &&
      u_lq.u_miss.oldest_valid_r == u_lq_mutant.u_miss.oldest_valid_r &&
      u_lq.u_order.check_line_r == u_lq_mutant.u_order.check_line_r &&
      u_lq.u_order.check_ptr_r == u_lq_mutant.u_order.check_ptr_r &&
      u_lq.u_order.check_valid_r == u_lq_mutant.u_order.check_valid_r &&
      u_lq.u_order.event_line_r == u_lq_mutant.u_order.event_line_r &&
      u_lq.u_order.event_valid_r == u_lq_mutant.u_order.event_valid_r &&
      u_lq.u_order.mark_r == u_lq_mutant.u_order.mark_r &&
      u_lq.u_order.named_ptr_r == u_lq_mutant.u_order.named_ptr_r &&
      u_lq.u_order.named_valid_r == u_lq_mutant.u_order.named_valid_r &&
      (u_lq.u_hold.pending_r & allocated) == (u_lq_mutant.u_hold.pending_r & allocated) &&
      (u_lq.u_hold.hold_r & allocated) == (u_lq_mutant.u_hold.hold_r & allocated);

  // The hold bits are compared only for allocated entries, because the bit of
  // a free entry carries no meaning.
  assign outputs_ok =
      o_tail_ptr == o_tail_ptr_mutant &&
      o_free == o_free_mutant &&
      o_issue_ready == o_issue_ready_mutant &&
      o_replay_valid == o_replay_valid_mutant &&
      o_replay_idx == o_replay_idx_mutant &&
      o_replay_translated == o_replay_translated_mutant &&
      o_replay_ppn == o_replay_ppn_mutant &&
      o_seq_slot_grant == o_seq_slot_grant_mutant &&
      o_rd_rob_id == o_rd_rob_id_mutant &&
      o_rd_ptr == o_rd_ptr_mutant &&
      o_rd_snapshot == o_rd_snapshot_mutant &&
      o_rd_va == o_rd_va_mutant &&
      o_rd_size == o_rd_size_mutant &&
      o_rd_ext == o_rd_ext_mutant &&
      o_rd_dest == o_rd_dest_mutant &&
      o_rd_translated == o_rd_translated_mutant &&
      o_rd_ppn == o_rd_ppn_mutant &&
      o_violation_valid == o_violation_valid_mutant &&
      o_violation_rob_id == o_violation_rob_id_mutant &&
      o_violation_train == o_violation_train_mutant &&
      o_violation_load_ssit_idx == o_violation_load_ssit_idx_mutant &&
      o_violation_store_ssit_idx == o_violation_store_ssit_idx_mutant &&
      o_oldest_valid == o_oldest_valid_mutant &&
      o_oldest_ptr == o_oldest_ptr_mutant &&
      o_oldest_rob_id == o_oldest_rob_id_mutant &&
      o_miss_req_valid == o_miss_req_valid_mutant &&
      o_miss_req_idx == o_miss_req_idx_mutant &&
      o_miss_req_line == o_miss_req_line_mutant &&
      o_miss_req_oldest == o_miss_req_oldest_mutant &&
      o_near_train_valid == o_near_train_valid_mutant &&
      o_near_train_load_ssit_idx == o_near_train_load_ssit_idx_mutant &&
      o_near_train_sq_idx == o_near_train_sq_idx_mutant &&
      o_near_train_left == o_near_train_left_mutant &&
      o_near_store_ssit_idx == o_near_store_ssit_idx_mutant &&
      o_oldest_wait_valid == o_oldest_wait_valid_mutant &&
      o_oldest_wait_line == o_oldest_wait_line_mutant &&
      o_oldest_wait_asleep == o_oldest_wait_asleep_mutant &&
      o_oldest_wait_mshr == o_oldest_wait_mshr_mutant &&
      (o_issue_hold & allocated) == (o_issue_hold_mutant & allocated) &&
      (o_hold & allocated) == (o_hold_mutant & allocated);

  // LOAD PIPE UPDATES
  // An E2 update names an allocated entry, as the load queue's own assertion
  // on updates requires. An update to a free entry would allocate it.
  always_comb begin
    for (int pipe = 0; pipe < LOAD_PIPES; pipe++) begin
      assume (!i_upd_valid[pipe] || allocated[i_upd_idx[pipe]]);
    end
  end

  // ASSERTIONS
  a_state_same :
  assert property (@(posedge i_clk) state_same);

  a_outputs_same :
  assert property (@(posedge i_clk) outputs_ok);

  // FORMAL RESET
  // Both copies power up alike, so that only the reset value differs.
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  always_comb begin
    if (!started_r) begin
      assume (!i_rst_n);
      assume (state_same);
      assume (u_lq.u_hold.pending_r == u_lq_mutant.u_hold.pending_r);
      assume (u_lq.u_hold.hold_r == u_lq_mutant.u_hold.hold_r);
    end
  end

endmodule
