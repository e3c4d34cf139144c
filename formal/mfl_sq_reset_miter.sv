// Store queue against a copy with another reset value of the address-valid bit, from one shadow's stimulus.
module mfl_sq_reset_miter
  import mfl_pkg::*;
#(
    localparam int SQ_ENTRIES = 4,
    localparam int LQ_ENTRIES = 2,
    localparam int ROB_ID_W = ROB_ID_W_DEFAULT,
    localparam int PREG_W = PREG_W_DEFAULT,
    localparam int SQ_IDX_W = $clog2(SQ_ENTRIES),
    localparam int SQ_PTR_W = SQ_IDX_W + 1,
    localparam int SQ_CNT_W = $clog2(SQ_ENTRIES + 1),
    localparam int LQ_PTR_W = $clog2(LQ_ENTRIES) + 1,
    localparam int DWORD_IN_PAGE_W = PAGE_OFFSET_W - DWORD_OFFSET_W
) (
    input logic i_clk,
    input logic i_rst_n,

    // SQ STIMULUS
    input logic      [               1:0] i_pick_alloc_count,
    input logic      [               1:0] i_pick_alloc_lane,
    input logic                           i_pick_rob_gap,
    input logic                           i_pick_sta_valid,
    input logic      [      SQ_IDX_W-1:0] i_pick_sta_idx,
    input logic                           i_pick_sta_fault,
    input logic      [  DWORD_ADDR_W-1:0] i_pick_sta_dword,
    input mem_size_e                      i_pick_sta_size,
    input logic      [DWORD_OFFSET_W-1:0] i_pick_sta_offset,
    input logic                           i_pick_std_valid,
    input logic      [      SQ_IDX_W-1:0] i_pick_std_idx,
    input logic      [          XLEN-1:0] i_pick_std_data,
    input logic      [               2:0] i_pick_retire_count,
    input logic                           i_pick_flush,
    input logic      [      SQ_IDX_W-1:0] i_pick_flush_idx,
    input logic                           i_pick_drain_ready,

    // FIELDS THE SHADOW DOES NOT MODEL
    input logic       [ALLOC_LANES-1:0][LQ_PTR_W-1:0] i_pick_alloc_lq_ptr,
    input logic       [ALLOC_LANES-1:0][    VA_W-1:0] i_pick_alloc_pc,
    input exc_cause_e                                 i_pick_sta_cause,
    input logic       [       VA_W-1:0]               i_pick_sta_va,
    input amo_func_e                                  i_pick_sta_amo_func,
    input logic       [     PREG_W-1:0]               i_pick_sta_dest,
    input logic       [   SQ_IDX_W-1:0]               i_pick_sta_issue_idx,
    input logic                                       i_pick_tlb_refill,

    // STORE-SET LINKS
    input logic [ALLOC_LANES-1:0]               i_pick_link_valid,
    input logic [ALLOC_LANES-1:0][SQ_IDX_W-1:0] i_pick_link_idx,
    input logic [ALLOC_LANES-1:0]               i_pick_link_prev_valid,
    input logic [ALLOC_LANES-1:0][SQ_PTR_W-1:0] i_pick_link_prev_ptr,

    // LOAD SEARCH, ANY SNAPSHOT
    input logic                       i_pick_search_valid,
    input logic [DWORD_IN_PAGE_W-1:0] i_pick_search_offset,
    input logic [    DWORD_BYTES-1:0] i_pick_search_mask,
    input logic [       SQ_PTR_W-1:0] i_pick_search_ptr
);

  // STIMULUS AND SHADOW
  logic        [ ALLOC_LANES-1:0]               alloc_valid;
  logic        [ ALLOC_LANES-1:0][SQ_PTR_W-1:0] alloc_ptr;
  uop_kind_e   [ ALLOC_LANES-1:0]               alloc_kind;
  logic        [ ALLOC_LANES-1:0][ROB_ID_W-1:0] alloc_rob_id;
  logic        [ ALLOC_LANES-1:0]               std_alloc_valid;
  logic        [ ALLOC_LANES-1:0][SQ_PTR_W-1:0] std_alloc_ptr;
  logic        [RETIRE_LANES-1:0]               retire_valid;
  uop_kind_e   [RETIRE_LANES-1:0]               retire_kind;
  logic        [RETIRE_LANES-1:0][ROB_ID_W-1:0] retire_rob_id;
  logic                                         flush_valid;
  logic        [    ROB_ID_W-1:0]               flush_rob_id;
  logic                                         sta_valid;
  logic        [    SQ_IDX_W-1:0]               sta_idx;
  sta_status_e                                  sta_status;
  logic        [DWORD_ADDR_W-1:0]               sta_dword;
  logic        [ DWORD_BYTES-1:0]               sta_mask;
  logic                                         std_valid;
  logic        [    SQ_IDX_W-1:0]               std_idx;
  logic        [        XLEN-1:0]               std_data;
  logic        [  SQ_ENTRIES-1:0]               shadow_valid;
  logic        [  SQ_ENTRIES-1:0]               shadow_wrap;

  mfl_sq_driver #(
      .SQ_ENTRIES(SQ_ENTRIES),
      .ROB_ID_W  (ROB_ID_W),
      .TAG_DATA  (1'b0)
  ) u_driver (
      .i_clk                  (i_clk),
      .i_rst_n                (i_rst_n),
      .i_pick_alloc_count     (i_pick_alloc_count),
      .i_pick_alloc_lane      (i_pick_alloc_lane),
      .i_pick_rob_gap         (i_pick_rob_gap),
      .i_pick_sta_valid       (i_pick_sta_valid),
      .i_pick_sta_idx         (i_pick_sta_idx),
      .i_pick_sta_fault       (i_pick_sta_fault),
      .i_pick_sta_dword       (i_pick_sta_dword),
      .i_pick_sta_size        (i_pick_sta_size),
      .i_pick_sta_offset      (i_pick_sta_offset),
      .i_pick_std_valid       (i_pick_std_valid),
      .i_pick_std_idx         (i_pick_std_idx),
      .i_pick_std_data        (i_pick_std_data),
      .i_pick_retire_count    (i_pick_retire_count),
      .i_pick_flush           (i_pick_flush),
      .i_pick_flush_idx       (i_pick_flush_idx),
      .i_allow_alloc          (1'b1),
      .i_drain_ready          (i_pick_drain_ready),
      .o_alloc_valid          (alloc_valid),
      .o_alloc_ptr            (alloc_ptr),
      .o_alloc_kind           (alloc_kind),
      .o_alloc_rob_id         (alloc_rob_id),
      .o_std_alloc_valid      (std_alloc_valid),
      .o_std_alloc_ptr        (std_alloc_ptr),
      .o_retire_valid         (retire_valid),
      .o_retire_kind          (retire_kind),
      .o_retire_rob_id        (retire_rob_id),
      .o_flush_valid          (flush_valid),
      .o_flush_rob_id         (flush_rob_id),
      .o_sta_valid            (sta_valid),
      .o_sta_idx              (sta_idx),
      .o_sta_status           (sta_status),
      .o_sta_dword            (sta_dword),
      .o_sta_mask             (sta_mask),
      .o_std_valid            (std_valid),
      .o_std_idx              (std_idx),
      .o_std_data             (std_data),
      .o_shadow_valid         (shadow_valid),
      .o_shadow_wrap          (shadow_wrap),
      .o_shadow_addr_valid    (),
      .o_shadow_dword         (),
      .o_shadow_mask          (),
      .o_shadow_data_valid    (),
      .o_shadow_data          (),
      .o_shadow_seq           (),
      .o_shadow_head          (),
      .o_shadow_tail          (),
      .o_shadow_free          (),
      .o_shadow_head_committed(),
      .o_shadow_head_leaves   (),
      .o_shadow_seq_next      ()
  );

  // LINKS
  // A link names a live STA, and its older store of the set is any pointer
  // less than a queue length behind it, as the SQ's link rules allow.
  logic [ALLOC_LANES-1:0]               link_valid;
  logic [ALLOC_LANES-1:0][SQ_PTR_W-1:0] link_sq_ptr;
  logic [ALLOC_LANES-1:0]               link_prev_valid;

  always_comb begin
    for (int lane = 0; lane < ALLOC_LANES; lane++) begin
      logic [SQ_PTR_W-1:0] behind;
      link_valid[lane] = i_pick_link_valid[lane] && shadow_valid[i_pick_link_idx[lane]];
      link_sq_ptr[lane] = {shadow_wrap[i_pick_link_idx[lane]], i_pick_link_idx[lane]};
      behind = link_sq_ptr[lane] - i_pick_link_prev_ptr[lane];
      link_prev_valid[lane] = i_pick_link_prev_valid[lane] && behind != '0 &&
          behind < SQ_PTR_W'(SQ_ENTRIES);
    end
  end

  // ORIGINAL AND COPY
  logic [SQ_ENTRIES-1:0] st_ready;
  logic [SQ_PTR_W-1:0] tail_ptr;
  logic [SQ_CNT_W-1:0] free;
  logic [LQ_PTR_W-1:0] sta_lq_ptr;
  logic [SQ_PTR_W-1:0] sta_ptr;
  logic [SSIT_IDX_W-1:0] sta_ssit_idx;
  uop_kind_e sta_issue_kind;
  logic sta_issue_ready;
  logic sta_replay_valid;
  logic [SQ_IDX_W-1:0] sta_replay_idx;
  uop_kind_e sta_replay_kind;
  logic [VA_W-1:0] sta_replay_va;
  mem_size_e sta_replay_size;
  logic [ROB_ID_W-1:0] sta_replay_rob_id;
  amo_func_e sta_replay_amo_func;
  logic [PREG_W-1:0] sta_replay_dest;
  logic fwd_hit;
  logic [SQ_PTR_W-1:0] fwd_sq_ptr;
  logic fwd_cover;
  logic fwd_data_valid;
  logic [PPN_W-1:0] fwd_ppn;
  logic [XLEN-1:0] fwd_data;
  logic [SQ_ENTRIES-1:0] data_valid;
  logic [SQ_PTR_W-1:0] head_ptr;
  logic committed_empty;
  logic sq_head_valid;
  uop_kind_e sq_head_kind;
  logic [ROB_ID_W-1:0] sq_head_rob_id;
  logic sq_head_pending;
  logic sq_head_addr_valid;
  logic sq_head_fault;
  exc_cause_e sq_head_cause;
  logic [VA_W-1:0] sq_head_va;
  logic [DWORD_ADDR_W-1:0] sq_head_dword;
  mem_size_e sq_head_size;
  amo_func_e sq_head_amo_func;
  logic [PREG_W-1:0] sq_head_dest;
  logic sq_head_data_valid;
  logic [XLEN-1:0] sq_head_data;
  logic sq_barrier_valid;
  logic [SQ_PTR_W-1:0] sq_barrier_ptr;
  logic drain_valid;
  logic [DWORD_ADDR_W-1:0] drain_dword;
  logic [DWORD_BYTES-1:0] drain_mask;
  logic [XLEN-1:0] drain_data;

  logic [SQ_ENTRIES-1:0] st_ready_mutant;
  logic [SQ_PTR_W-1:0] tail_ptr_mutant;
  logic [SQ_CNT_W-1:0] free_mutant;
  logic [LQ_PTR_W-1:0] sta_lq_ptr_mutant;
  logic [SQ_PTR_W-1:0] sta_ptr_mutant;
  logic [SSIT_IDX_W-1:0] sta_ssit_idx_mutant;
  uop_kind_e sta_issue_kind_mutant;
  logic sta_issue_ready_mutant;
  logic sta_replay_valid_mutant;
  logic [SQ_IDX_W-1:0] sta_replay_idx_mutant;
  uop_kind_e sta_replay_kind_mutant;
  logic [VA_W-1:0] sta_replay_va_mutant;
  mem_size_e sta_replay_size_mutant;
  logic [ROB_ID_W-1:0] sta_replay_rob_id_mutant;
  amo_func_e sta_replay_amo_func_mutant;
  logic [PREG_W-1:0] sta_replay_dest_mutant;
  logic fwd_hit_mutant;
  logic [SQ_PTR_W-1:0] fwd_sq_ptr_mutant;
  logic fwd_cover_mutant;
  logic fwd_data_valid_mutant;
  logic [PPN_W-1:0] fwd_ppn_mutant;
  logic [XLEN-1:0] fwd_data_mutant;
  logic [SQ_ENTRIES-1:0] data_valid_mutant;
  logic [SQ_PTR_W-1:0] head_ptr_mutant;
  logic committed_empty_mutant;
  logic sq_head_valid_mutant;
  uop_kind_e sq_head_kind_mutant;
  logic [ROB_ID_W-1:0] sq_head_rob_id_mutant;
  logic sq_head_pending_mutant;
  logic sq_head_addr_valid_mutant;
  logic sq_head_fault_mutant;
  exc_cause_e sq_head_cause_mutant;
  logic [VA_W-1:0] sq_head_va_mutant;
  logic [DWORD_ADDR_W-1:0] sq_head_dword_mutant;
  mem_size_e sq_head_size_mutant;
  amo_func_e sq_head_amo_func_mutant;
  logic [PREG_W-1:0] sq_head_dest_mutant;
  logic sq_head_data_valid_mutant;
  logic [XLEN-1:0] sq_head_data_mutant;
  logic sq_barrier_valid_mutant;
  logic [SQ_PTR_W-1:0] sq_barrier_ptr_mutant;
  logic drain_valid_mutant;
  logic [DWORD_ADDR_W-1:0] drain_dword_mutant;
  logic [DWORD_BYTES-1:0] drain_mask_mutant;
  logic [XLEN-1:0] drain_data_mutant;

  mfl_store_queue #(
      .LOAD_PIPES(1),
      .LQ_ENTRIES(2),
      .SQ_ENTRIES(SQ_ENTRIES),
      .ROB_ID_W  (ROB_ID_W)
  ) u_sq (
      .i_clk                (i_clk),
      .i_rst_n              (i_rst_n),
      .i_alloc_valid        (alloc_valid),
      .i_alloc_ptr          (alloc_ptr),
      .i_alloc_lq_ptr       (i_pick_alloc_lq_ptr),
      .i_alloc_kind         (alloc_kind),
      .i_alloc_rob_id       (alloc_rob_id),
      .i_alloc_pc           (i_pick_alloc_pc),
      .i_link_valid         (link_valid),
      .i_link_sq_ptr        (link_sq_ptr),
      .i_link_prev_valid    (link_prev_valid),
      .i_link_prev_sq_ptr   (i_pick_link_prev_ptr),
      .i_std_alloc_valid    (std_alloc_valid),
      .i_std_alloc_ptr      (std_alloc_ptr),
      .i_retire_valid       (retire_valid),
      .i_retire_kind        (retire_kind),
      .i_retire_rob_id      (retire_rob_id),
      .i_flush_valid        (flush_valid),
      .i_flush_rob_id       (flush_rob_id),
      .i_sta_valid          (sta_valid),
      .i_sta_idx            (sta_idx),
      .i_sta_status         (sta_status),
      .i_sta_cause          (i_pick_sta_cause),
      .i_sta_va             (i_pick_sta_va),
      .i_sta_size           (i_pick_sta_size),
      .i_sta_dword          (sta_dword),
      .i_sta_mask           (sta_mask),
      .i_sta_amo_func       (i_pick_sta_amo_func),
      .i_sta_dest           (i_pick_sta_dest),
      .i_sta_issue_sq_idx   (i_pick_sta_issue_idx),
      .i_tlb_refill         (i_pick_tlb_refill),
      .i_std_valid          (std_valid),
      .i_std_idx            (std_idx),
      .i_std_data           (std_data),
      .i_filter_valid       ('0),
      .i_filter_ppn         ('0),
      .i_search_valid       (i_pick_search_valid),
      .i_search_offset      (i_pick_search_offset),
      .i_search_mask        (i_pick_search_mask),
      .i_search_sq_ptr      (i_pick_search_ptr),
      .i_seq_done           (1'b0),
      .i_drain_ready        (i_pick_drain_ready),
      .o_st_ready           (st_ready),
      .o_tail_ptr           (tail_ptr),
      .o_free               (free),
      .o_sta_lq_ptr         (sta_lq_ptr),
      .o_sta_ptr            (sta_ptr),
      .o_sta_ssit_idx       (sta_ssit_idx),
      .o_sta_issue_kind     (sta_issue_kind),
      .o_sta_issue_ready    (sta_issue_ready),
      .o_sta_replay_valid   (sta_replay_valid),
      .o_sta_replay_idx     (sta_replay_idx),
      .o_sta_replay_kind    (sta_replay_kind),
      .o_sta_replay_va      (sta_replay_va),
      .o_sta_replay_size    (sta_replay_size),
      .o_sta_replay_rob_id  (sta_replay_rob_id),
      .o_sta_replay_amo_func(sta_replay_amo_func),
      .o_sta_replay_dest    (sta_replay_dest),
      .o_fwd_hit            (fwd_hit),
      .o_fwd_sq_ptr         (fwd_sq_ptr),
      .o_fwd_cover          (fwd_cover),
      .o_fwd_data_valid     (fwd_data_valid),
      .o_fwd_ppn            (fwd_ppn),
      .o_fwd_data           (fwd_data),
      .o_fwd_alone          (),
      .o_fwd_page_hint      (),
      .o_data_valid         (data_valid),
      .o_head_ptr           (head_ptr),
      .o_committed_empty    (committed_empty),
      .o_sq_head_valid      (sq_head_valid),
      .o_sq_head_kind       (sq_head_kind),
      .o_sq_head_rob_id     (sq_head_rob_id),
      .o_sq_head_pending    (sq_head_pending),
      .o_sq_head_addr_valid (sq_head_addr_valid),
      .o_sq_head_fault      (sq_head_fault),
      .o_sq_head_cause      (sq_head_cause),
      .o_sq_head_va         (sq_head_va),
      .o_sq_head_dword      (sq_head_dword),
      .o_sq_head_size       (sq_head_size),
      .o_sq_head_amo_func   (sq_head_amo_func),
      .o_sq_head_dest       (sq_head_dest),
      .o_sq_head_data_valid (sq_head_data_valid),
      .o_sq_head_data       (sq_head_data),
      .o_sq_barrier_valid   (sq_barrier_valid),
      .o_sq_barrier_ptr     (sq_barrier_ptr),
      .o_drain_valid        (drain_valid),
      .o_drain_dword        (drain_dword),
      .o_drain_mask         (drain_mask),
      .o_drain_data         (drain_data)
  );

  mfl_store_queue_mutant #(
      .LOAD_PIPES(1),
      .LQ_ENTRIES(2),
      .SQ_ENTRIES(SQ_ENTRIES),
      .ROB_ID_W  (ROB_ID_W)
  ) u_sq_mutant (
      .i_clk                (i_clk),
      .i_rst_n              (i_rst_n),
      .i_alloc_valid        (alloc_valid),
      .i_alloc_ptr          (alloc_ptr),
      .i_alloc_lq_ptr       (i_pick_alloc_lq_ptr),
      .i_alloc_kind         (alloc_kind),
      .i_alloc_rob_id       (alloc_rob_id),
      .i_alloc_pc           (i_pick_alloc_pc),
      .i_link_valid         (link_valid),
      .i_link_sq_ptr        (link_sq_ptr),
      .i_link_prev_valid    (link_prev_valid),
      .i_link_prev_sq_ptr   (i_pick_link_prev_ptr),
      .i_std_alloc_valid    (std_alloc_valid),
      .i_std_alloc_ptr      (std_alloc_ptr),
      .i_retire_valid       (retire_valid),
      .i_retire_kind        (retire_kind),
      .i_retire_rob_id      (retire_rob_id),
      .i_flush_valid        (flush_valid),
      .i_flush_rob_id       (flush_rob_id),
      .i_sta_valid          (sta_valid),
      .i_sta_idx            (sta_idx),
      .i_sta_status         (sta_status),
      .i_sta_cause          (i_pick_sta_cause),
      .i_sta_va             (i_pick_sta_va),
      .i_sta_size           (i_pick_sta_size),
      .i_sta_dword          (sta_dword),
      .i_sta_mask           (sta_mask),
      .i_sta_amo_func       (i_pick_sta_amo_func),
      .i_sta_dest           (i_pick_sta_dest),
      .i_sta_issue_sq_idx   (i_pick_sta_issue_idx),
      .i_tlb_refill         (i_pick_tlb_refill),
      .i_std_valid          (std_valid),
      .i_std_idx            (std_idx),
      .i_std_data           (std_data),
      .i_filter_valid       ('0),
      .i_filter_ppn         ('0),
      .i_search_valid       (i_pick_search_valid),
      .i_search_offset      (i_pick_search_offset),
      .i_search_mask        (i_pick_search_mask),
      .i_search_sq_ptr      (i_pick_search_ptr),
      .i_seq_done           (1'b0),
      .i_drain_ready        (i_pick_drain_ready),
      .o_st_ready           (st_ready_mutant),
      .o_tail_ptr           (tail_ptr_mutant),
      .o_free               (free_mutant),
      .o_sta_lq_ptr         (sta_lq_ptr_mutant),
      .o_sta_ptr            (sta_ptr_mutant),
      .o_sta_ssit_idx       (sta_ssit_idx_mutant),
      .o_sta_issue_kind     (sta_issue_kind_mutant),
      .o_sta_issue_ready    (sta_issue_ready_mutant),
      .o_sta_replay_valid   (sta_replay_valid_mutant),
      .o_sta_replay_idx     (sta_replay_idx_mutant),
      .o_sta_replay_kind    (sta_replay_kind_mutant),
      .o_sta_replay_va      (sta_replay_va_mutant),
      .o_sta_replay_size    (sta_replay_size_mutant),
      .o_sta_replay_rob_id  (sta_replay_rob_id_mutant),
      .o_sta_replay_amo_func(sta_replay_amo_func_mutant),
      .o_sta_replay_dest    (sta_replay_dest_mutant),
      .o_fwd_hit            (fwd_hit_mutant),
      .o_fwd_sq_ptr         (fwd_sq_ptr_mutant),
      .o_fwd_cover          (fwd_cover_mutant),
      .o_fwd_data_valid     (fwd_data_valid_mutant),
      .o_fwd_ppn            (fwd_ppn_mutant),
      .o_fwd_data           (fwd_data_mutant),
      .o_data_valid         (data_valid_mutant),
      .o_head_ptr           (head_ptr_mutant),
      .o_committed_empty    (committed_empty_mutant),
      .o_sq_head_valid      (sq_head_valid_mutant),
      .o_sq_head_kind       (sq_head_kind_mutant),
      .o_sq_head_rob_id     (sq_head_rob_id_mutant),
      .o_sq_head_pending    (sq_head_pending_mutant),
      .o_sq_head_addr_valid (sq_head_addr_valid_mutant),
      .o_sq_head_fault      (sq_head_fault_mutant),
      .o_sq_head_cause      (sq_head_cause_mutant),
      .o_sq_head_va         (sq_head_va_mutant),
      .o_sq_head_dword      (sq_head_dword_mutant),
      .o_sq_head_size       (sq_head_size_mutant),
      .o_sq_head_amo_func   (sq_head_amo_func_mutant),
      .o_sq_head_dest       (sq_head_dest_mutant),
      .o_sq_head_data_valid (sq_head_data_valid_mutant),
      .o_sq_head_data       (sq_head_data_mutant),
      .o_sq_barrier_valid   (sq_barrier_valid_mutant),
      .o_sq_barrier_ptr     (sq_barrier_ptr_mutant),
      .o_drain_valid        (drain_valid_mutant),
      .o_drain_dword        (drain_dword_mutant),
      .o_drain_mask         (drain_mask_mutant),
      .o_drain_data         (drain_data_mutant)
  );


  // INVARIANTS
  mfl_sq_state_check #(.SQ_ENTRIES(SQ_ENTRIES)) u_state_check (.i_clk(i_clk));

  logic links_ok;

  always_comb begin
    links_ok = 1'b1;
    for (int entry = 0; entry < SQ_ENTRIES; entry++) begin
      logic [SQ_PTR_W-1:0] behind;
      behind = {u_sq.wrap_r[entry], SQ_IDX_W'(entry)} - u_sq.link_ptr_r[entry];
      if (u_sq.valid_r[entry] && u_sq.link_valid_r[entry] &&
          (behind == '0 || behind >= SQ_PTR_W'(SQ_ENTRIES))) begin
        links_ok = 1'b0;
      end
    end
  end

  // The two copies differ only in the address-valid and address-chain bits of
  // free entries.
  logic state_same;
  logic outputs_ok;

  assign state_same = u_sq.valid_r == u_sq_mutant.valid_r &&
      u_sq.wrap_r == u_sq_mutant.wrap_r &&
      u_sq.kind_r == u_sq_mutant.kind_r &&
      u_sq.sta_rob_id_r == u_sq_mutant.sta_rob_id_r &&
      u_sq.std_rob_id_r == u_sq_mutant.std_rob_id_r &&
      u_sq.std_alloc_r == u_sq_mutant.std_alloc_r &&
      u_sq.lq_ptr_r == u_sq_mutant.lq_ptr_r &&
      u_sq.sta_retired_r == u_sq_mutant.sta_retired_r &&
      u_sq.std_retired_r == u_sq_mutant.std_retired_r &&
      u_sq.fault_r == u_sq_mutant.fault_r &&
      u_sq.cause_r == u_sq_mutant.cause_r &&
      u_sq.pending_r == u_sq_mutant.pending_r &&
      u_sq.tlb_wait_r == u_sq_mutant.tlb_wait_r &&
      u_sq.tlb_ready_r == u_sq_mutant.tlb_ready_r &&
      u_sq.addr_r == u_sq_mutant.addr_r &&
      u_sq.size_r == u_sq_mutant.size_r &&
      u_sq.amo_func_r == u_sq_mutant.amo_func_r &&
      u_sq.dest_r == u_sq_mutant.dest_r &&
      u_sq.mask_r == u_sq_mutant.mask_r &&
      u_sq.byte_offset_r == u_sq_mutant.byte_offset_r &&
      u_sq.data_valid_r == u_sq_mutant.data_valid_r &&
      u_sq.data_r == u_sq_mutant.data_r &&
      u_sq.ssit_idx_r == u_sq_mutant.ssit_idx_r &&
      u_sq.link_valid_r == u_sq_mutant.link_valid_r &&
      u_sq.link_ptr_r == u_sq_mutant.link_ptr_r &&
      u_sq.st_ready_r == u_sq_mutant.st_ready_r &&
      u_sq.head_r == u_sq_mutant.head_r &&
      u_sq.tail_r == u_sq_mutant.tail_r &&
      u_sq.sta_retire_ptr_r == u_sq_mutant.sta_retire_ptr_r &&
      u_sq.sta_last_ptr_r == u_sq_mutant.sta_last_ptr_r &&
      u_sq.free_r == u_sq_mutant.free_r &&
      u_sq.replay_valid_r == u_sq_mutant.replay_valid_r &&
      u_sq.replay_idx_r == u_sq_mutant.replay_idx_r &&
      u_sq.replay_kind_r == u_sq_mutant.replay_kind_r &&
      u_sq.replay_va_r == u_sq_mutant.replay_va_r &&
      u_sq.replay_size_r == u_sq_mutant.replay_size_r &&
      u_sq.replay_rob_id_r == u_sq_mutant.replay_rob_id_r &&
      u_sq.replay_amo_func_r == u_sq_mutant.replay_amo_func_r &&
      u_sq.replay_dest_r == u_sq_mutant.replay_dest_r &&
      u_sq.issue_ready_r == u_sq_mutant.issue_ready_r &&
      u_sq.barrier_valid_r == u_sq_mutant.barrier_valid_r &&
      u_sq.barrier_ptr_r == u_sq_mutant.barrier_ptr_r &&
      u_sq.g_forward[0].u_forward.hit_r == u_sq_mutant.g_forward[0].u_forward.hit_r &&
      u_sq.g_forward[0].u_forward.sq_ptr_r == u_sq_mutant.g_forward[0].u_forward.sq_ptr_r &&
      u_sq.g_forward[0].u_forward.cover_r == u_sq_mutant.g_forward[0].u_forward.cover_r &&
      u_sq.g_forward[0].u_forward.select_r == u_sq_mutant.g_forward[0].u_forward.select_r &&
      (u_sq.addr_valid_r & u_sq.valid_r) == (u_sq_mutant.addr_valid_r & u_sq.valid_r) &&
      (u_sq.addr_chain_r & u_sq.valid_r) == (u_sq_mutant.addr_chain_r & u_sq.valid_r);

  // The head view's address-valid bit is compared only while the head entry is
  // valid, because the sequencer starts only from a valid head.
  assign outputs_ok = st_ready == st_ready_mutant &&
      tail_ptr == tail_ptr_mutant &&
      free == free_mutant &&
      sta_lq_ptr == sta_lq_ptr_mutant &&
      sta_ptr == sta_ptr_mutant &&
      sta_ssit_idx == sta_ssit_idx_mutant &&
      sta_issue_kind == sta_issue_kind_mutant &&
      sta_issue_ready == sta_issue_ready_mutant &&
      sta_replay_valid == sta_replay_valid_mutant &&
      sta_replay_idx == sta_replay_idx_mutant &&
      sta_replay_kind == sta_replay_kind_mutant &&
      sta_replay_va == sta_replay_va_mutant &&
      sta_replay_size == sta_replay_size_mutant &&
      sta_replay_rob_id == sta_replay_rob_id_mutant &&
      sta_replay_amo_func == sta_replay_amo_func_mutant &&
      sta_replay_dest == sta_replay_dest_mutant &&
      fwd_hit == fwd_hit_mutant &&
      fwd_sq_ptr == fwd_sq_ptr_mutant &&
      fwd_cover == fwd_cover_mutant &&
      fwd_data_valid == fwd_data_valid_mutant &&
      fwd_ppn == fwd_ppn_mutant &&
      fwd_data == fwd_data_mutant &&
      data_valid == data_valid_mutant &&
      head_ptr == head_ptr_mutant &&
      committed_empty == committed_empty_mutant &&
      sq_head_valid == sq_head_valid_mutant &&
      sq_head_kind == sq_head_kind_mutant &&
      sq_head_rob_id == sq_head_rob_id_mutant &&
      sq_head_pending == sq_head_pending_mutant &&
      sq_head_fault == sq_head_fault_mutant &&
      sq_head_cause == sq_head_cause_mutant &&
      sq_head_va == sq_head_va_mutant &&
      sq_head_dword == sq_head_dword_mutant &&
      sq_head_size == sq_head_size_mutant &&
      sq_head_amo_func == sq_head_amo_func_mutant &&
      sq_head_dest == sq_head_dest_mutant &&
      sq_head_data_valid == sq_head_data_valid_mutant &&
      sq_head_data == sq_head_data_mutant &&
      sq_barrier_valid == sq_barrier_valid_mutant &&
      sq_barrier_ptr == sq_barrier_ptr_mutant &&
      drain_valid == drain_valid_mutant &&
      drain_dword == drain_dword_mutant &&
      drain_mask == drain_mask_mutant &&
      drain_data == drain_data_mutant;

  // ASSERTIONS
  // Linked older stores lie less than a queue length behind
  a_link_distance :
  assert property (@(posedge i_clk) !u_driver.reset_seen_r || links_ok);

  // Same state before the first reset
  a_state_same_before_reset :
  assert property (@(posedge i_clk) u_driver.reset_seen_r || (state_same &&
                   u_sq.addr_valid_r == u_sq_mutant.addr_valid_r &&
                   u_sq.addr_chain_r == u_sq_mutant.addr_chain_r));

  // Same state but for the bits of free entries
  a_state_same :
  assert property (@(posedge i_clk) state_same);

  a_outputs_same :
  assert property (@(posedge i_clk) outputs_ok);

  a_head_address_same :
  assert property (@(posedge i_clk) !sq_head_valid ||
                   sq_head_addr_valid == sq_head_addr_valid_mutant);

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
      assume (u_sq.addr_valid_r == u_sq_mutant.addr_valid_r);
      assume (u_sq.addr_chain_r == u_sq_mutant.addr_chain_r);
    end
  end

endmodule
