// Load-store unit top level: unit instances and wiring.
module mfl_lsu
  import mfl_pkg::*;
#(
    parameter int LOAD_PIPES = BUILD_CFG.load_pipes,
    parameter int LQ_ENTRIES = BUILD_CFG.lq_entries,
    parameter int SQ_ENTRIES = BUILD_CFG.sq_entries,
    parameter int L1D_WAYS = BUILD_CFG.l1d_ways,
    parameter int MSHRS = BUILD_CFG.mshrs,
    parameter int WB_BUFFERS = BUILD_CFG.wb_buffers,
    parameter int CSB_ENTRIES = BUILD_CFG.csb_entries,
    parameter int ROB_ID_W = ROB_ID_W_DEFAULT,
    parameter int PREG_W = PREG_W_DEFAULT,
    localparam int LQ_IDX_W = $clog2(LQ_ENTRIES),
    localparam int SQ_IDX_W = $clog2(SQ_ENTRIES),
    localparam int LQ_CNT_W = $clog2(LQ_ENTRIES + 1),
    localparam int SQ_CNT_W = $clog2(SQ_ENTRIES + 1),
    localparam int TLB_PORTS = LOAD_PIPES + 1,
    localparam int L2_SOURCE_W = (MSHRS > WB_BUFFERS) ? $clog2(MSHRS) : $clog2(WB_BUFFERS)
) (
    input logic i_clk,
    input logic i_rst_n,

    // ALLOCATION
    input  logic      [ALLOC_LANES-1:0]               i_alloc_valid,
    input  uop_kind_e [ALLOC_LANES-1:0]               i_alloc_kind,
    input  logic      [ALLOC_LANES-1:0][ROB_ID_W-1:0] i_alloc_rob_id,
    input  logic      [ALLOC_LANES-1:0][    VA_W-1:0] i_alloc_pc,
    output logic      [ALLOC_LANES-1:0][LQ_IDX_W-1:0] o_alloc_lq_idx,
    output logic      [ALLOC_LANES-1:0][SQ_IDX_W-1:0] o_alloc_sq_idx,
    output logic      [   LQ_CNT_W-1:0]               o_lq_free,
    output logic      [   SQ_CNT_W-1:0]               o_sq_free,
    output logic      [ LQ_ENTRIES-1:0]               o_lq_hold,

    // LOAD ISSUE
    input  logic      [LOAD_PIPES-1:0]               i_ld_issue_valid,
    output logic      [LOAD_PIPES-1:0]               o_ld_issue_ready,
    input  logic      [LOAD_PIPES-1:0][LQ_IDX_W-1:0] i_ld_issue_lq_idx,
    input  logic      [LOAD_PIPES-1:0][ROB_ID_W-1:0] i_ld_issue_rob_id,
    input  logic      [LOAD_PIPES-1:0][    XLEN-1:0] i_ld_issue_base,
    input  logic      [LOAD_PIPES-1:0][   IMM_W-1:0] i_ld_issue_imm,
    input  mem_size_e [LOAD_PIPES-1:0]               i_ld_issue_size,
    input  load_ext_e [LOAD_PIPES-1:0]               i_ld_issue_ext,
    input  logic      [LOAD_PIPES-1:0][  PREG_W-1:0] i_ld_issue_dest,

    // LOAD RESULTS
    output logic       [LOAD_PIPES-1:0]               o_ld_wakeup_valid,
    output logic       [LOAD_PIPES-1:0][  PREG_W-1:0] o_ld_wakeup_dest,
    output logic       [LOAD_PIPES-1:0]               o_ld_cancel,
    output logic       [LOAD_PIPES-1:0]               o_ld_data_valid,
    output logic       [LOAD_PIPES-1:0][  PREG_W-1:0] o_ld_data_dest,
    output logic       [LOAD_PIPES-1:0][    XLEN-1:0] o_ld_data,
    output logic       [LOAD_PIPES-1:0]               o_ld_cmpl_valid,
    output logic       [LOAD_PIPES-1:0][ROB_ID_W-1:0] o_ld_cmpl_rob_id,
    output logic       [LOAD_PIPES-1:0]               o_ld_cmpl_exc,
    output exc_cause_e [LOAD_PIPES-1:0]               o_ld_cmpl_cause,
    output logic       [LOAD_PIPES-1:0][    VA_W-1:0] o_ld_cmpl_tval,
    output logic       [LOAD_PIPES-1:0][ HTVAL_W-1:0] o_ld_cmpl_htval,

    // STORE ISSUE
    input  logic                     i_sta_issue_valid,
    output logic                     o_sta_issue_ready,
    input  logic      [SQ_IDX_W-1:0] i_sta_issue_sq_idx,
    input  logic      [ROB_ID_W-1:0] i_sta_issue_rob_id,
    input  logic      [    XLEN-1:0] i_sta_issue_base,
    input  logic      [   IMM_W-1:0] i_sta_issue_imm,
    input  mem_size_e                i_sta_issue_size,
    input  amo_func_e                i_sta_issue_amo_func,
    input  logic      [  PREG_W-1:0] i_sta_issue_dest,
    input  logic                     i_std_issue_valid,
    output logic                     o_std_issue_ready,
    input  logic      [SQ_IDX_W-1:0] i_std_issue_sq_idx,
    input  logic      [ROB_ID_W-1:0] i_std_issue_rob_id,
    input  logic      [    XLEN-1:0] i_std_issue_data,

    // STORE AND SEQUENCER COMPLETION
    output logic                      o_sta_cmpl_valid,
    output logic       [ROB_ID_W-1:0] o_sta_cmpl_rob_id,
    output logic                      o_sta_cmpl_exc,
    output exc_cause_e                o_sta_cmpl_cause,
    output logic       [    VA_W-1:0] o_sta_cmpl_tval,
    output logic       [ HTVAL_W-1:0] o_sta_cmpl_htval,
    output logic                      o_std_cmpl_valid,
    output logic       [ROB_ID_W-1:0] o_std_cmpl_rob_id,
    output logic                      o_seq_cmpl_valid,
    output logic       [ROB_ID_W-1:0] o_seq_cmpl_rob_id,
    output logic                      o_seq_cmpl_exc,
    output exc_cause_e                o_seq_cmpl_cause,
    output logic       [    VA_W-1:0] o_seq_cmpl_tval,
    output logic       [ HTVAL_W-1:0] o_seq_cmpl_htval,
    output logic                      o_seq_perform_valid,
    output logic       [ROB_ID_W-1:0] o_seq_perform_rob_id,

    // ORDERING FLUSH REQUEST
    output logic                o_order_flush_valid,
    output logic [ROB_ID_W-1:0] o_order_flush_rob_id,

    // RETIRE, FLUSH AND ROB HEAD
    input logic      [RETIRE_LANES-1:0]               i_retire_valid,
    input uop_kind_e [RETIRE_LANES-1:0]               i_retire_kind,
    input logic      [RETIRE_LANES-1:0][ROB_ID_W-1:0] i_retire_rob_id,
    input logic                                       i_flush_valid,
    input logic      [    ROB_ID_W-1:0]               i_flush_rob_id,
    input logic                                       i_rob_head_valid,
    input logic      [    ROB_ID_W-1:0]               i_rob_head_rob_id,

    // DTLB
    output logic [TLB_PORTS-1:0]            o_tlb_req_valid,
    output logic [TLB_PORTS-1:0][VPN_W-1:0] o_tlb_req_vpn,
    output logic [TLB_PORTS-1:0]            o_tlb_req_store,
    input  logic [TLB_PORTS-1:0]            i_tlb_resp_hit,
    input  logic [TLB_PORTS-1:0][PPN_W-1:0] i_tlb_resp_ppn,
    input  logic [TLB_PORTS-1:0]            i_tlb_resp_page_fault,
    input  logic [TLB_PORTS-1:0]            i_tlb_resp_access_fault,
    input  logic [TLB_PORTS-1:0]            i_tlb_resp_guest_fault,
    input  logic [TLB_PORTS-1:0][GPA_W-1:0] i_tlb_resp_gpa,
    input  logic [TLB_PORTS-1:0]            i_tlb_resp_gpa_implicit,
    input  logic                            i_tlb_refill,

    // L2 CHANNEL A
    output logic                      o_l2a_valid,
    input  logic                      i_l2a_ready,
    output l2a_op_e                   o_l2a_opcode,
    output logic    [LINE_ADDR_W-1:0] o_l2a_addr,
    output logic    [L2_SOURCE_W-1:0] o_l2a_source,

    // L2 CHANNEL B
    input  logic                      i_l2b_valid,
    output logic                      o_l2b_ready,
    input  l2b_op_e                   i_l2b_opcode,
    input  logic    [LINE_ADDR_W-1:0] i_l2b_addr,

    // L2 CHANNEL C
    output logic                      o_l2c_valid,
    input  logic                      i_l2c_ready,
    output l2c_op_e                   o_l2c_opcode,
    output logic    [LINE_ADDR_W-1:0] o_l2c_addr,
    output logic    [L2_SOURCE_W-1:0] o_l2c_source,
    output logic                      o_l2c_beat,
    output logic    [     BEAT_W-1:0] o_l2c_data,

    // L2 CHANNEL D
    input logic                           i_l2d_valid,
    input l2d_op_e                        i_l2d_opcode,
    input grant_param_e                   i_l2d_param,
    input logic         [L2_SOURCE_W-1:0] i_l2d_source,
    input logic                           i_l2d_beat,
    input logic         [     BEAT_W-1:0] i_l2d_data,

    // L2 CHANNEL E
    output logic                   o_l2e_valid,
    output logic [LINE_ADDR_W-1:0] o_l2e_addr,
    output logic [L2_SOURCE_W-1:0] o_l2e_source
);

  localparam int LQ_PTR_W = LQ_IDX_W + 1;
  localparam int SQ_PTR_W = SQ_IDX_W + 1;
  localparam int MSHR_IDX_W = $clog2(MSHRS);
  localparam int WAY_IDX_W = $clog2(L1D_WAYS);
  localparam int CSB_IDX_W = $clog2(CSB_ENTRIES);
  localparam int DWORD_IN_PAGE_W = PAGE_OFFSET_W - DWORD_OFFSET_W;
  localparam int STORE_TLB_PORT = LOAD_PIPES;

  // ALLOCATION
  logic           [ ALLOC_LANES-1:0]                                 lq_alloc_valid;
  logic           [ ALLOC_LANES-1:0][       LQ_PTR_W-1:0]            lq_alloc_ptr;
  logic           [ ALLOC_LANES-1:0][       SQ_PTR_W-1:0]            lq_alloc_sq_ptr;
  logic           [ ALLOC_LANES-1:0]                                 sq_alloc_valid;
  logic           [ ALLOC_LANES-1:0][       SQ_PTR_W-1:0]            sq_alloc_ptr;
  logic           [ ALLOC_LANES-1:0][       LQ_PTR_W-1:0]            sq_alloc_lq_ptr;
  logic           [ ALLOC_LANES-1:0]                                 std_alloc_valid;
  logic           [ ALLOC_LANES-1:0][       SQ_PTR_W-1:0]            std_alloc_ptr;
  logic           [    LQ_PTR_W-1:0]                                 lq_tail_ptr;
  logic           [    SQ_PTR_W-1:0]                                 sq_tail_ptr;

  // ORDERING VIOLATION
  logic                                                              violation_valid;
  logic           [    ROB_ID_W-1:0]                                 violation_rob_id;
  logic                                                              violation_train;
  logic           [  SSIT_IDX_W-1:0]                                 violation_load_ssit_idx;
  logic           [  SSIT_IDX_W-1:0]                                 violation_store_ssit_idx;
  logic           [  LOAD_PIPES-1:0]                                 near_train_valid;
  logic           [  LOAD_PIPES-1:0][     SSIT_IDX_W-1:0]            near_train_load_ssit_idx;
  logic           [  LOAD_PIPES-1:0][       SQ_IDX_W-1:0]            near_train_sq_idx;
  logic           [  LOAD_PIPES-1:0]                                 near_train_left;
  logic           [  LOAD_PIPES-1:0][     SSIT_IDX_W-1:0]            near_store_ssit_idx;
  logic           [  SSIT_IDX_W-1:0]                                 sq_head_ssit_idx;
  logic                                                              store_left;

  // STORE-SET PREDICTION
  logic           [ ALLOC_LANES-1:0]                                 ss_alloc_hold;
  logic                                                              ss_alloc_block;
  logic           [ ALLOC_LANES-1:0]                                 ss_ld_pred_valid;
  logic           [ ALLOC_LANES-1:0][       LQ_PTR_W-1:0]            ss_ld_pred_lq_ptr;
  logic           [ ALLOC_LANES-1:0]                                 ss_ld_pred_store_valid;
  logic           [ ALLOC_LANES-1:0]                                 ss_ld_pred_near;
  logic           [  LQ_ENTRIES-1:0]                                 lq_hold;
  logic           [  LQ_ENTRIES-1:0]                                 lq_issue_hold;
  logic           [ ALLOC_LANES-1:0][       SQ_PTR_W-1:0]            ss_ld_pred_sq_ptr;
  logic           [ ALLOC_LANES-1:0]                                 ss_st_link_valid;
  logic           [ ALLOC_LANES-1:0][       SQ_PTR_W-1:0]            ss_st_link_sq_ptr;
  logic           [ ALLOC_LANES-1:0]                                 ss_st_link_prev_valid;
  logic           [ ALLOC_LANES-1:0][       SQ_PTR_W-1:0]            ss_st_link_prev_sq_ptr;
  logic           [  SQ_ENTRIES-1:0]                                 sq_st_ready;

  // LINE EVENTS AND THE OLDEST LOAD
  logic                                                              line_event_valid;
  logic           [ LINE_ADDR_W-1:0]                                 line_event_line;
  logic                                                              line_event_invalid;
  logic           [  LQ_ENTRIES-1:0]                                 lq_kill;
  logic                                                              lq_oldest_valid;
  logic           [    LQ_PTR_W-1:0]                                 lq_oldest_ptr;
  logic           [    ROB_ID_W-1:0]                                 lq_oldest_rob_id;
  logic                                                              lq_oldest_wait_valid;
  logic           [ LINE_ADDR_W-1:0]                                 lq_oldest_wait_line;
  logic                                                              lq_oldest_wait_asleep;
  logic           [  MSHR_IDX_W-1:0]                                 lq_oldest_wait_mshr;

  // LOAD QUEUE AND LOAD PIPES
  logic           [  LOAD_PIPES-1:0]                                 lq_issue_ready;
  logic           [  LOAD_PIPES-1:0]                                 lq_replay_valid;
  logic           [  LOAD_PIPES-1:0][       LQ_IDX_W-1:0]            lq_replay_idx;
  logic           [  LOAD_PIPES-1:0][       LQ_IDX_W-1:0]            lq_rd_idx;
  logic           [  LOAD_PIPES-1:0][       ROB_ID_W-1:0]            lq_rd_rob_id;
  logic           [  LOAD_PIPES-1:0][       LQ_PTR_W-1:0]            lq_rd_ptr;
  logic           [  LOAD_PIPES-1:0]                                 lq_replay_translated;
  logic           [  LOAD_PIPES-1:0][          PPN_W-1:0]            lq_replay_ppn;
  logic           [  LOAD_PIPES-1:0][           VA_W-1:0]            lq_rd_va;
  mem_size_e      [  LOAD_PIPES-1:0]                                 lq_rd_size;
  load_ext_e      [  LOAD_PIPES-1:0]                                 lq_rd_ext;
  logic           [  LOAD_PIPES-1:0][         PREG_W-1:0]            lq_rd_dest;
  logic           [  LOAD_PIPES-1:0]                                 lq_rd_translated;
  logic           [  LOAD_PIPES-1:0][          PPN_W-1:0]            lq_rd_ppn;

  logic           [  LOAD_PIPES-1:0]                                 lq_upd_valid;
  logic           [  LOAD_PIPES-1:0][       LQ_IDX_W-1:0]            lq_upd_idx;
  ld_outcome_e    [  LOAD_PIPES-1:0]                                 lq_upd_outcome;
  ld_wait_e       [  LOAD_PIPES-1:0]                                 lq_upd_wait;
  logic           [  LOAD_PIPES-1:0][       SQ_PTR_W-1:0]            lq_upd_wait_sq_ptr;
  logic           [  LOAD_PIPES-1:0][           VA_W-1:0]            lq_upd_va;
  mem_size_e      [  LOAD_PIPES-1:0]                                 lq_upd_size;
  load_ext_e      [  LOAD_PIPES-1:0]                                 lq_upd_ext;
  logic           [  LOAD_PIPES-1:0][         PREG_W-1:0]            lq_upd_dest;
  logic           [  LOAD_PIPES-1:0]                                 lq_upd_translated;
  logic           [  LOAD_PIPES-1:0][          PPN_W-1:0]            lq_upd_ppn;
  logic           [  LOAD_PIPES-1:0][    DWORD_BYTES-1:0]            lq_upd_mask;
  logic           [  LOAD_PIPES-1:0]                                 lq_upd_fwd_valid;
  logic           [  LOAD_PIPES-1:0][       SQ_PTR_W-1:0]            lq_upd_fwd_sq_ptr;

  // STORE QUEUE SEARCH
  logic           [  LOAD_PIPES-1:0]                                 sq_filter_valid;
  logic           [  LOAD_PIPES-1:0][          PPN_W-1:0]            sq_filter_ppn;
  logic           [  LOAD_PIPES-1:0]                                 sq_search_valid;
  logic           [  LOAD_PIPES-1:0][DWORD_IN_PAGE_W-1:0]            sq_search_offset;
  logic           [  LOAD_PIPES-1:0][    DWORD_BYTES-1:0]            sq_search_mask;
  logic           [  LOAD_PIPES-1:0][       SQ_PTR_W-1:0]            sq_search_sq_ptr;
  logic           [  LOAD_PIPES-1:0]                                 sq_fwd_hit;
  logic           [  LOAD_PIPES-1:0][       SQ_PTR_W-1:0]            sq_fwd_sq_ptr;
  logic           [  LOAD_PIPES-1:0]                                 sq_fwd_cover;
  logic           [  LOAD_PIPES-1:0]                                 sq_fwd_alone;
  logic           [  LOAD_PIPES-1:0][    PAGE_HINT_W-1:0]            sq_fwd_page_hint;
  logic           [  LOAD_PIPES-1:0]                                 sq_fwd_data_valid;
  logic           [  LOAD_PIPES-1:0][          PPN_W-1:0]            sq_fwd_ppn;
  logic           [  LOAD_PIPES-1:0][           XLEN-1:0]            sq_fwd_data;

  // STORE BUFFER SEARCH
  logic           [  LOAD_PIPES-1:0]                                 csb_search_valid;
  logic           [  LOAD_PIPES-1:0][   DWORD_ADDR_W-1:0]            csb_search_dword;
  logic           [  LOAD_PIPES-1:0][    DWORD_BYTES-1:0]            csb_fwd_mask;
  logic           [  LOAD_PIPES-1:0][           XLEN-1:0]            csb_fwd_data;

  // L1 READ PORTS OF THE LOAD PIPES
  logic           [  LOAD_PIPES-1:0]                                 tag_rd_valid;
  logic           [  LOAD_PIPES-1:0][      SET_IDX_W-1:0]            tag_rd_set;
  logic           [  LOAD_PIPES-1:0][       L1D_WAYS-1:0][TAG_W-1:0] tag_rd_tags;
  logic           [  LOAD_PIPES-1:0][       L1D_WAYS-1:0]            tag_rd_way_valid;
  logic           [  LOAD_PIPES-1:0]                                 data_rd_valid;
  logic           [  LOAD_PIPES-1:0][      WAY_IDX_W-1:0]            data_rd_way;
  logic           [  LOAD_PIPES-1:0][      SET_IDX_W-1:0]            data_rd_set;
  logic           [  LOAD_PIPES-1:0][     BANK_IDX_W-1:0]            data_rd_bank;
  logic           [  LOAD_PIPES-1:0][       LQ_PTR_W-1:0]            data_rd_lq_ptr;
  logic           [  LOAD_PIPES-1:0]                                 data_rd_grant;
  logic           [  LOAD_PIPES-1:0][           XLEN-1:0]            data_rd_data;

  // STORE PIPE
  logic                                                              sta_replay_valid;
  logic           [    SQ_IDX_W-1:0]                                 sta_replay_idx;
  logic           [        VA_W-1:0]                                 sta_replay_va;
  mem_size_e                                                         sta_replay_size;
  logic           [    ROB_ID_W-1:0]                                 sta_replay_rob_id;
  logic                                                              sq_sta_valid;
  logic           [    SQ_IDX_W-1:0]                                 sq_sta_idx;
  sta_status_e                                                       sq_sta_status;
  logic           [        VA_W-1:0]                                 sq_sta_va;
  mem_size_e                                                         sq_sta_size;
  logic           [DWORD_ADDR_W-1:0]                                 sq_sta_dword;
  logic           [ DWORD_BYTES-1:0]                                 sq_sta_mask;
  logic           [    LQ_PTR_W-1:0]                                 sq_sta_lq_ptr;
  logic           [    SQ_PTR_W-1:0]                                 sq_sta_ptr;
  logic           [  SSIT_IDX_W-1:0]                                 sq_sta_ssit_idx;
  logic                                                              sq_std_valid;
  logic           [    SQ_IDX_W-1:0]                                 sq_std_idx;
  logic           [        XLEN-1:0]                                 sq_std_data;
  logic                                                              lq_search_valid;
  logic           [DWORD_ADDR_W-1:0]                                 lq_search_dword;
  logic           [ DWORD_BYTES-1:0]                                 lq_search_mask;
  logic           [    SQ_PTR_W-1:0]                                 lq_search_sq_ptr;
  logic           [    LQ_PTR_W-1:0]                                 lq_search_lq_ptr;
  logic           [    ROB_ID_W-1:0]                                 lq_search_rob_id;
  logic           [  SSIT_IDX_W-1:0]                                 lq_search_ssit_idx;

  // STORE QUEUE STATUS AND DRAIN
  logic           [  SQ_ENTRIES-1:0]                                 sq_data_valid;
  logic           [    SQ_PTR_W-1:0]                                 sq_head_ptr;
  logic                                                              sq_committed_empty;
  logic                                                              drain_valid;
  logic           [DWORD_ADDR_W-1:0]                                 drain_dword;
  logic           [ DWORD_BYTES-1:0]                                 drain_mask;
  logic           [        XLEN-1:0]                                 drain_data;
  logic                                                              drain_ready;

  // STORE BUFFER WRITES
  logic                                                              csb_wr_valid;
  logic                                                              csb_wr_head;
  logic                                                              csb_wr_ready;
  logic           [   CSB_IDX_W-1:0]                                 csb_wr_entry;
  logic           [ LINE_ADDR_W-1:0]                                 csb_wr_line;
  logic           [      LINE_W-1:0]                                 csb_wr_data;
  logic           [  LINE_BYTES-1:0]                                 csb_wr_mask;
  logic                                                              csb_wr_resp_valid;
  logic           [   CSB_IDX_W-1:0]                                 csb_wr_resp_entry;
  csb_wr_status_e                                                    csb_wr_resp_status;
  logic           [  MSHR_IDX_W-1:0]                                 csb_wr_resp_mshr;
  logic                                                              csb_empty;

  // MISSES
  logic                                                              miss_req_valid;
  logic                                                              miss_req_ready;
  logic           [    LQ_IDX_W-1:0]                                 miss_req_idx;
  logic           [ LINE_ADDR_W-1:0]                                 miss_req_line;
  logic                                                              miss_req_oldest;
  logic                                                              miss_resp_valid;
  logic           [    LQ_IDX_W-1:0]                                 miss_resp_idx;
  miss_status_e                                                      miss_resp_status;
  logic           [  MSHR_IDX_W-1:0]                                 miss_resp_mshr;
  logic           [       MSHRS-1:0]                                 mshr_busy;

  // SEQUENCER AND ATOMICS
  logic                                                              sq_head_valid;
  uop_kind_e                                                         sq_head_kind;
  logic           [    ROB_ID_W-1:0]                                 sq_head_rob_id;
  logic                                                              sq_head_pending;
  logic                                                              sq_head_addr_valid;
  logic                                                              sq_head_fault;
  exc_cause_e                                                        sq_head_cause;
  logic           [        VA_W-1:0]                                 sq_head_va;
  logic           [DWORD_ADDR_W-1:0]                                 sq_head_dword;
  mem_size_e                                                         sq_head_size;
  amo_func_e                                                         sq_head_amo_func;
  logic           [      PREG_W-1:0]                                 sq_head_dest;
  logic                                                              sq_head_data_valid;
  logic           [        XLEN-1:0]                                 sq_head_data;
  logic                                                              sq_barrier_valid;
  logic           [    SQ_PTR_W-1:0]                                 sq_barrier_ptr;
  logic                                                              seq_done;
  logic                                                              seq_csb_close;
  logic                                                              atom_req_valid;
  uop_kind_e                                                         atom_req_kind;
  logic           [DWORD_ADDR_W-1:0]                                 atom_req_dword;
  logic           [ DWORD_BYTES-1:0]                                 atom_req_mask;
  amo_func_e                                                         atom_req_func;
  logic           [        XLEN-1:0]                                 atom_req_data;
  logic                                                              atom_cancel;
  logic                                                              atom_resv_clear;
  logic                                                              seq_slot_req;
  logic                                                              seq_wakeup_valid;
  logic           [      PREG_W-1:0]                                 seq_wakeup_dest;
  logic                                                              seq_data_valid;
  logic           [      PREG_W-1:0]                                 seq_data_dest;
  logic           [        XLEN-1:0]                                 seq_data;
  logic                                                              seq_cmpl_valid;
  logic                                                              seq_perform_valid;
  logic                                                              atom_req_ready;
  logic                                                              atom_resp_valid;
  atom_status_e                                                      atom_resp_status;
  logic           [  MSHR_IDX_W-1:0]                                 atom_resp_mshr;
  logic           [        XLEN-1:0]                                 atom_resp_data;
  logic                                                              atom_resp_sc_fail;
  logic                                                              atom_perform;

  // RAW OUTPUTS BEFORE RESET GATING
  logic           [  LOAD_PIPES-1:0][         PREG_W-1:0]            pipe_wakeup_dest;
  logic           [  LOAD_PIPES-1:0][         PREG_W-1:0]            pipe_data_dest;
  logic           [  LOAD_PIPES-1:0][           XLEN-1:0]            pipe_data;
  logic           [  LOAD_PIPES-1:0]                                 seq_wakeup_pipe;
  logic           [  LOAD_PIPES-1:0]                                 seq_data_pipe;
  logic           [    LQ_CNT_W-1:0]                                 lq_free;
  logic           [    SQ_CNT_W-1:0]                                 sq_free;
  logic                                                              sta_issue_ready;
  logic                                                              std_issue_ready;
  logic           [  LOAD_PIPES-1:0]                                 ld_wakeup_valid;
  logic           [  LOAD_PIPES-1:0]                                 ld_cancel;
  logic           [  LOAD_PIPES-1:0]                                 ld_data_valid;
  logic           [  LOAD_PIPES-1:0]                                 ld_cmpl_valid;
  logic                                                              sta_cmpl_valid;
  logic                                                              seq_guest_valid;
  logic           [    ROB_ID_W-1:0]                                 seq_guest_rob_id;
  logic           [     HTVAL_W-1:0]                                 seq_guest_htval;
  logic                                                              std_cmpl_valid;
  logic                                                              order_flush_valid;
  logic           [   TLB_PORTS-1:0]                                 tlb_req_valid;
  logic                                                              l2a_valid;
  logic                                                              l2b_ready;
  logic                                                              l2c_valid;
  logic                                                              l2e_valid;

  // ALLOCATION AND RECOVERY
  mfl_alloc #(
      .LQ_ENTRIES(LQ_ENTRIES),
      .SQ_ENTRIES(SQ_ENTRIES),
      .ROB_ID_W  (ROB_ID_W)
  ) u_alloc (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_alloc_valid       (i_alloc_valid),
      .i_alloc_kind        (i_alloc_kind),
      .i_flush_valid       (i_flush_valid),
      .i_flush_rob_id      (i_flush_rob_id),
      .i_lq_tail_ptr       (lq_tail_ptr),
      .i_sq_tail_ptr       (sq_tail_ptr),
      .o_alloc_lq_idx      (o_alloc_lq_idx),
      .o_alloc_sq_idx      (o_alloc_sq_idx),
      .o_lq_alloc_valid    (lq_alloc_valid),
      .o_lq_alloc_ptr      (lq_alloc_ptr),
      .o_lq_alloc_sq_ptr   (lq_alloc_sq_ptr),
      .o_sq_alloc_valid    (sq_alloc_valid),
      .o_sq_alloc_ptr      (sq_alloc_ptr),
      .o_sq_alloc_lq_ptr   (sq_alloc_lq_ptr),
      .o_std_alloc_valid   (std_alloc_valid),
      .o_std_alloc_ptr     (std_alloc_ptr),
      .i_violation_valid   (violation_valid),
      .i_violation_rob_id  (violation_rob_id),
      .o_order_flush_valid (order_flush_valid),
      .o_order_flush_rob_id(o_order_flush_rob_id)
  );

  // STORE-SET PREDICTOR
  mfl_store_set #(
      .LQ_ENTRIES(LQ_ENTRIES),
      .SQ_ENTRIES(SQ_ENTRIES),
      .NEAR_PORTS(LOAD_PIPES)
  ) u_store_set (
      .i_clk                     (i_clk),
      .i_rst_n                   (i_rst_n),
      .i_alloc_kind              (i_alloc_kind),
      .i_alloc_pc                (i_alloc_pc),
      .i_lq_alloc_valid          (lq_alloc_valid),
      .i_lq_alloc_ptr            (lq_alloc_ptr),
      .i_sq_alloc_valid          (sq_alloc_valid),
      .i_sq_alloc_ptr            (sq_alloc_ptr),
      .i_flush_valid             (i_flush_valid),
      .i_sq_head_ptr             (sq_head_ptr),
      .i_sq_tail_ptr             (sq_tail_ptr),
      .o_head_ssit_idx           (sq_head_ssit_idx),
      .i_train_valid             (violation_valid & violation_train),
      .i_train_load_ssit_idx     (violation_load_ssit_idx),
      .i_train_store_ssit_idx    (violation_store_ssit_idx),
      .i_near_train_valid        (near_train_valid),
      .i_near_train_load_ssit_idx(near_train_load_ssit_idx),
      .i_near_train_sq_idx       (near_train_sq_idx),
      .i_near_train_left         (near_train_left),
      .i_near_store_ssit_idx     (near_store_ssit_idx),
      .o_alloc_hold              (ss_alloc_hold),
      .o_alloc_block             (ss_alloc_block),
      .o_ld_pred_valid           (ss_ld_pred_valid),
      .o_ld_pred_lq_ptr          (ss_ld_pred_lq_ptr),
      .o_ld_pred_store_valid     (ss_ld_pred_store_valid),
      .o_ld_pred_near            (ss_ld_pred_near),
      .o_ld_pred_sq_ptr          (ss_ld_pred_sq_ptr),
      .o_st_link_valid           (ss_st_link_valid),
      .o_st_link_sq_ptr          (ss_st_link_sq_ptr),
      .o_st_link_prev_valid      (ss_st_link_prev_valid),
      .o_st_link_prev_sq_ptr     (ss_st_link_prev_sq_ptr)
  );

  // LOAD QUEUE
  logic                                lq_seq_slot_grant;
  logic [LOAD_PIPES-1:0][SQ_PTR_W-1:0] lq_rd_snapshot;

  mfl_load_queue #(
      .LOAD_PIPES(LOAD_PIPES),
      .LQ_ENTRIES(LQ_ENTRIES),
      .SQ_ENTRIES(SQ_ENTRIES),
      .MSHRS     (MSHRS),
      .ROB_ID_W  (ROB_ID_W),
      .PREG_W    (PREG_W)
  ) u_load_queue (
      .i_clk                     (i_clk),
      .i_rst_n                   (i_rst_n),
      .i_alloc_valid             (lq_alloc_valid),
      .i_alloc_ptr               (lq_alloc_ptr),
      .i_alloc_sq_ptr            (lq_alloc_sq_ptr),
      .i_alloc_kind              (i_alloc_kind),
      .i_alloc_rob_id            (i_alloc_rob_id),
      .i_alloc_pc                (i_alloc_pc),
      .i_alloc_hold              (ss_alloc_hold),
      .i_pred_valid              (ss_ld_pred_valid),
      .i_pred_lq_ptr             (ss_ld_pred_lq_ptr),
      .i_pred_store_valid        (ss_ld_pred_store_valid),
      .i_pred_near               (ss_ld_pred_near),
      .i_pred_sq_ptr             (ss_ld_pred_sq_ptr),
      .i_sq_st_ready             (sq_st_ready),
      .o_tail_ptr                (lq_tail_ptr),
      .o_free                    (lq_free),
      .o_hold                    (lq_hold),
      .o_issue_hold              (lq_issue_hold),
      .i_retire_valid            (i_retire_valid),
      .i_retire_kind             (i_retire_kind),
      .i_retire_rob_id           (i_retire_rob_id),
      .i_flush_valid             (i_flush_valid),
      .i_flush_rob_id            (i_flush_rob_id),
      .i_issue_valid             (i_ld_issue_valid & lq_issue_ready),
      .i_issue_idx               (i_ld_issue_lq_idx),
      .o_issue_ready             (lq_issue_ready),
      .o_replay_valid            (lq_replay_valid),
      .o_replay_idx              (lq_replay_idx),
      .o_replay_translated       (lq_replay_translated),
      .o_replay_ppn              (lq_replay_ppn),
      .i_seq_slot_req            (seq_slot_req),
      .o_seq_slot_grant          (lq_seq_slot_grant),
      .i_sq_barrier_valid        (sq_barrier_valid),
      .i_sq_barrier_ptr          (sq_barrier_ptr),
      .i_rd_idx                  (lq_rd_idx),
      .o_rd_rob_id               (lq_rd_rob_id),
      .o_rd_ptr                  (lq_rd_ptr),
      .o_rd_snapshot             (lq_rd_snapshot),
      .o_rd_va                   (lq_rd_va),
      .o_rd_size                 (lq_rd_size),
      .o_rd_ext                  (lq_rd_ext),
      .o_rd_dest                 (lq_rd_dest),
      .o_rd_translated           (lq_rd_translated),
      .o_rd_ppn                  (lq_rd_ppn),
      .i_upd_valid               (lq_upd_valid),
      .i_upd_idx                 (lq_upd_idx),
      .i_upd_outcome             (lq_upd_outcome),
      .i_upd_wait                (lq_upd_wait),
      .i_upd_wait_sq_ptr         (lq_upd_wait_sq_ptr),
      .i_upd_va                  (lq_upd_va),
      .i_upd_size                (lq_upd_size),
      .i_upd_ext                 (lq_upd_ext),
      .i_upd_dest                (lq_upd_dest),
      .i_upd_translated          (lq_upd_translated),
      .i_upd_ppn                 (lq_upd_ppn),
      .i_upd_mask                (lq_upd_mask),
      .i_upd_fwd_valid           (lq_upd_fwd_valid),
      .i_upd_fwd_sq_ptr          (lq_upd_fwd_sq_ptr),
      .i_sta_search_valid        (lq_search_valid),
      .i_sta_search_dword        (lq_search_dword),
      .i_sta_search_mask         (lq_search_mask),
      .i_sta_search_sq_ptr       (lq_search_sq_ptr),
      .i_sta_search_lq_ptr       (lq_search_lq_ptr),
      .i_sta_search_rob_id       (lq_search_rob_id),
      .i_sta_search_ssit_idx     (lq_search_ssit_idx),
      .o_violation_valid         (violation_valid),
      .o_violation_rob_id        (violation_rob_id),
      .o_violation_train         (violation_train),
      .o_violation_load_ssit_idx (violation_load_ssit_idx),
      .o_violation_store_ssit_idx(violation_store_ssit_idx),
      .o_near_train_valid        (near_train_valid),
      .o_near_train_load_ssit_idx(near_train_load_ssit_idx),
      .o_near_train_sq_idx       (near_train_sq_idx),
      .o_near_train_left         (near_train_left),
      .o_near_store_ssit_idx     (near_store_ssit_idx),
      .i_left_valid              (store_left),
      .i_left_dword              (drain_dword),
      .i_left_mask               (drain_mask),
      .i_left_sq_ptr             (sq_head_ptr),
      .i_left_ssit_idx           (sq_head_ssit_idx),
      .i_line_event_valid        (line_event_valid),
      .i_line_event_line         (line_event_line),
      .i_line_event_invalid      (line_event_invalid),
      .o_kill                    (lq_kill),
      .o_oldest_valid            (lq_oldest_valid),
      .o_oldest_ptr              (lq_oldest_ptr),
      .o_oldest_rob_id           (lq_oldest_rob_id),
      .o_oldest_wait_valid       (lq_oldest_wait_valid),
      .o_oldest_wait_line        (lq_oldest_wait_line),
      .o_oldest_wait_asleep      (lq_oldest_wait_asleep),
      .o_oldest_wait_mshr        (lq_oldest_wait_mshr),
      .i_sq_data_valid           (sq_data_valid),
      .i_sq_head_ptr             (sq_head_ptr),
      .i_sq_tail_ptr             (sq_tail_ptr),
      .i_tlb_refill              (i_tlb_refill),
      .i_mshr_busy               (mshr_busy),
      .o_miss_req_valid          (miss_req_valid),
      .i_miss_req_ready          (miss_req_ready),
      .o_miss_req_idx            (miss_req_idx),
      .o_miss_req_line           (miss_req_line),
      .o_miss_req_oldest         (miss_req_oldest),
      .i_miss_resp_valid         (miss_resp_valid),
      .i_miss_resp_idx           (miss_resp_idx),
      .i_miss_resp_status        (miss_resp_status),
      .i_miss_resp_mshr          (miss_resp_mshr)
  );

  // LOAD PIPES
  for (genvar pipe = 0; pipe < LOAD_PIPES; pipe++) begin : g_load_pipe
    mfl_load_pipe #(
        .LQ_ENTRIES(LQ_ENTRIES),
        .SQ_ENTRIES(SQ_ENTRIES),
        .L1D_WAYS  (L1D_WAYS),
        .ROB_ID_W  (ROB_ID_W),
        .PREG_W    (PREG_W)
    ) u_load_pipe (
        .i_clk                  (i_clk),
        .i_rst_n                (i_rst_n),
        .i_issue_valid          (i_ld_issue_valid[pipe] & lq_issue_ready[pipe]),
        .i_issue_lq_idx         (i_ld_issue_lq_idx[pipe]),
        .i_issue_rob_id         (i_ld_issue_rob_id[pipe]),
        .i_issue_base           (i_ld_issue_base[pipe]),
        .i_issue_imm            (i_ld_issue_imm[pipe]),
        .i_issue_size           (i_ld_issue_size[pipe]),
        .i_issue_ext            (i_ld_issue_ext[pipe]),
        .i_issue_dest           (i_ld_issue_dest[pipe]),
        .i_replay_valid         (lq_replay_valid[pipe]),
        .i_replay_idx           (lq_replay_idx[pipe]),
        .i_replay_translated    (lq_replay_translated[pipe]),
        .i_replay_ppn           (lq_replay_ppn[pipe]),
        .o_lq_rd_idx            (lq_rd_idx[pipe]),
        .i_lq_rd_rob_id         (lq_rd_rob_id[pipe]),
        .i_lq_rd_ptr            (lq_rd_ptr[pipe]),
        .i_lq_rd_snapshot       (lq_rd_snapshot[pipe]),
        .i_lq_rd_va             (lq_rd_va[pipe]),
        .i_lq_rd_size           (lq_rd_size[pipe]),
        .i_lq_rd_ext            (lq_rd_ext[pipe]),
        .i_lq_rd_dest           (lq_rd_dest[pipe]),
        .i_lq_rd_translated     (lq_rd_translated[pipe]),
        .i_lq_rd_ppn            (lq_rd_ppn[pipe]),
        .i_flush_valid          (i_flush_valid),
        .i_flush_rob_id         (i_flush_rob_id),
        .i_sq_barrier_valid     (sq_barrier_valid),
        .i_sq_barrier_ptr       (sq_barrier_ptr),
        .o_tlb_req_valid        (tlb_req_valid[pipe]),
        .o_tlb_req_vpn          (o_tlb_req_vpn[pipe]),
        .i_tlb_resp_hit         (i_tlb_resp_hit[pipe]),
        .i_tlb_resp_ppn         (i_tlb_resp_ppn[pipe]),
        .i_tlb_resp_page_fault  (i_tlb_resp_page_fault[pipe]),
        .i_tlb_resp_access_fault(i_tlb_resp_access_fault[pipe]),
        .i_tlb_resp_guest_fault (i_tlb_resp_guest_fault[pipe]),
        .i_tlb_resp_gpa         (i_tlb_resp_gpa[pipe]),
        .i_tlb_resp_gpa_implicit(i_tlb_resp_gpa_implicit[pipe]),
        .o_sq_filter_valid      (sq_filter_valid[pipe]),
        .o_sq_filter_ppn        (sq_filter_ppn[pipe]),
        .o_sq_search_valid      (sq_search_valid[pipe]),
        .o_sq_search_offset     (sq_search_offset[pipe]),
        .o_sq_search_mask       (sq_search_mask[pipe]),
        .o_sq_search_sq_ptr     (sq_search_sq_ptr[pipe]),
        .i_sq_fwd_hit           (sq_fwd_hit[pipe]),
        .i_sq_fwd_sq_ptr        (sq_fwd_sq_ptr[pipe]),
        .i_sq_fwd_cover         (sq_fwd_cover[pipe]),
        .i_sq_fwd_alone         (sq_fwd_alone[pipe]),
        .i_sq_fwd_data_valid    (sq_fwd_data_valid[pipe]),
        .i_sq_fwd_ppn           (sq_fwd_ppn[pipe]),
        .i_sq_fwd_page_hint     (sq_fwd_page_hint[pipe]),
        .i_sq_fwd_data          (sq_fwd_data[pipe]),
        .o_csb_search_valid     (csb_search_valid[pipe]),
        .o_csb_search_dword     (csb_search_dword[pipe]),
        .i_csb_fwd_mask         (csb_fwd_mask[pipe]),
        .i_csb_fwd_data         (csb_fwd_data[pipe]),
        .o_tag_rd_valid         (tag_rd_valid[pipe]),
        .o_tag_rd_set           (tag_rd_set[pipe]),
        .i_tag_rd_tags          (tag_rd_tags[pipe]),
        .i_tag_rd_way_valid     (tag_rd_way_valid[pipe]),
        .o_data_rd_valid        (data_rd_valid[pipe]),
        .o_data_rd_way          (data_rd_way[pipe]),
        .o_data_rd_set          (data_rd_set[pipe]),
        .o_data_rd_bank         (data_rd_bank[pipe]),
        .o_data_rd_lq_ptr       (data_rd_lq_ptr[pipe]),
        .i_data_rd_grant        (data_rd_grant[pipe]),
        .i_data_rd_data         (data_rd_data[pipe]),
        .o_lq_upd_valid         (lq_upd_valid[pipe]),
        .o_lq_upd_idx           (lq_upd_idx[pipe]),
        .o_lq_upd_outcome       (lq_upd_outcome[pipe]),
        .o_lq_upd_wait          (lq_upd_wait[pipe]),
        .o_lq_upd_wait_sq_ptr   (lq_upd_wait_sq_ptr[pipe]),
        .o_lq_upd_va            (lq_upd_va[pipe]),
        .o_lq_upd_size          (lq_upd_size[pipe]),
        .o_lq_upd_ext           (lq_upd_ext[pipe]),
        .o_lq_upd_dest          (lq_upd_dest[pipe]),
        .o_lq_upd_translated    (lq_upd_translated[pipe]),
        .o_lq_upd_ppn           (lq_upd_ppn[pipe]),
        .o_lq_upd_mask          (lq_upd_mask[pipe]),
        .o_lq_upd_fwd_valid     (lq_upd_fwd_valid[pipe]),
        .o_lq_upd_fwd_sq_ptr    (lq_upd_fwd_sq_ptr[pipe]),
        .o_wakeup_valid         (ld_wakeup_valid[pipe]),
        .o_wakeup_dest          (pipe_wakeup_dest[pipe]),
        .o_cancel               (ld_cancel[pipe]),
        .o_data_valid           (ld_data_valid[pipe]),
        .o_data_dest            (pipe_data_dest[pipe]),
        .o_data                 (pipe_data[pipe]),
        .o_cmpl_valid           (ld_cmpl_valid[pipe]),
        .o_cmpl_rob_id          (o_ld_cmpl_rob_id[pipe]),
        .o_cmpl_exc             (o_ld_cmpl_exc[pipe]),
        .o_cmpl_cause           (o_ld_cmpl_cause[pipe]),
        .o_cmpl_tval            (o_ld_cmpl_tval[pipe]),
        .o_cmpl_htval           (o_ld_cmpl_htval[pipe])
    );
    assign o_tlb_req_store[pipe] = 1'b0;
  end

  // STORE PIPE AND STD PORT
  uop_kind_e               sq_sta_issue_kind;
  uop_kind_e               sq_sta_replay_kind;
  amo_func_e               sta_replay_amo_func;
  logic       [PREG_W-1:0] sta_replay_dest;
  exc_cause_e              sq_sta_cause;
  amo_func_e               sq_sta_amo_func;
  logic       [PREG_W-1:0] sq_sta_dest;

  mfl_store_pipe #(
      .SQ_ENTRIES(SQ_ENTRIES),
      .LQ_ENTRIES(LQ_ENTRIES),
      .ROB_ID_W  (ROB_ID_W),
      .PREG_W    (PREG_W)
  ) u_store_pipe (
      .i_clk                  (i_clk),
      .i_rst_n                (i_rst_n),
      .i_sta_issue_valid      (i_sta_issue_valid & sta_issue_ready),
      .i_sta_issue_sq_idx     (i_sta_issue_sq_idx),
      .i_sta_issue_rob_id     (i_sta_issue_rob_id),
      .i_sta_issue_base       (i_sta_issue_base),
      .i_sta_issue_imm        (i_sta_issue_imm),
      .i_sta_issue_size       (i_sta_issue_size),
      .i_sta_issue_amo_func   (i_sta_issue_amo_func),
      .i_sta_issue_dest       (i_sta_issue_dest),
      .i_sq_sta_issue_kind    (sq_sta_issue_kind),
      .i_replay_valid         (sta_replay_valid),
      .i_replay_idx           (sta_replay_idx),
      .i_replay_kind          (sq_sta_replay_kind),
      .i_replay_va            (sta_replay_va),
      .i_replay_size          (sta_replay_size),
      .i_replay_rob_id        (sta_replay_rob_id),
      .i_replay_amo_func      (sta_replay_amo_func),
      .i_replay_dest          (sta_replay_dest),
      .i_std_issue_valid      (i_std_issue_valid & std_issue_ready),
      .o_std_issue_ready      (std_issue_ready),
      .i_std_issue_sq_idx     (i_std_issue_sq_idx),
      .i_std_issue_rob_id     (i_std_issue_rob_id),
      .i_std_issue_data       (i_std_issue_data),
      .i_flush_valid          (i_flush_valid),
      .i_flush_rob_id         (i_flush_rob_id),
      .o_tlb_req_valid        (tlb_req_valid[STORE_TLB_PORT]),
      .o_tlb_req_vpn          (o_tlb_req_vpn[STORE_TLB_PORT]),
      .o_tlb_req_store        (o_tlb_req_store[STORE_TLB_PORT]),
      .i_tlb_resp_hit         (i_tlb_resp_hit[STORE_TLB_PORT]),
      .i_tlb_resp_ppn         (i_tlb_resp_ppn[STORE_TLB_PORT]),
      .i_tlb_resp_page_fault  (i_tlb_resp_page_fault[STORE_TLB_PORT]),
      .i_tlb_resp_access_fault(i_tlb_resp_access_fault[STORE_TLB_PORT]),
      .i_tlb_resp_guest_fault (i_tlb_resp_guest_fault[STORE_TLB_PORT]),
      .i_tlb_resp_gpa         (i_tlb_resp_gpa[STORE_TLB_PORT]),
      .i_tlb_resp_gpa_implicit(i_tlb_resp_gpa_implicit[STORE_TLB_PORT]),
      .o_sq_sta_valid         (sq_sta_valid),
      .o_sq_sta_idx           (sq_sta_idx),
      .o_sq_sta_status        (sq_sta_status),
      .o_sq_sta_cause         (sq_sta_cause),
      .o_sq_sta_va            (sq_sta_va),
      .o_sq_sta_size          (sq_sta_size),
      .o_sq_sta_dword         (sq_sta_dword),
      .o_sq_sta_mask          (sq_sta_mask),
      .o_sq_sta_amo_func      (sq_sta_amo_func),
      .o_sq_sta_dest          (sq_sta_dest),
      .i_sq_sta_lq_ptr        (sq_sta_lq_ptr),
      .i_sq_sta_ptr           (sq_sta_ptr),
      .i_sq_sta_ssit_idx      (sq_sta_ssit_idx),
      .o_sq_std_valid         (sq_std_valid),
      .o_sq_std_idx           (sq_std_idx),
      .o_sq_std_data          (sq_std_data),
      .o_lq_search_valid      (lq_search_valid),
      .o_lq_search_dword      (lq_search_dword),
      .o_lq_search_mask       (lq_search_mask),
      .o_lq_search_sq_ptr     (lq_search_sq_ptr),
      .o_lq_search_lq_ptr     (lq_search_lq_ptr),
      .o_lq_search_rob_id     (lq_search_rob_id),
      .o_lq_search_ssit_idx   (lq_search_ssit_idx),
      .o_sta_cmpl_valid       (sta_cmpl_valid),
      .o_sta_cmpl_rob_id      (o_sta_cmpl_rob_id),
      .o_sta_cmpl_exc         (o_sta_cmpl_exc),
      .o_sta_cmpl_cause       (o_sta_cmpl_cause),
      .o_sta_cmpl_tval        (o_sta_cmpl_tval),
      .o_sta_cmpl_htval       (o_sta_cmpl_htval),
      .o_std_cmpl_valid       (std_cmpl_valid),
      .o_std_cmpl_rob_id      (o_std_cmpl_rob_id),
      .o_seq_guest_valid      (seq_guest_valid),
      .o_seq_guest_rob_id     (seq_guest_rob_id),
      .o_seq_guest_htval      (seq_guest_htval)
  );

  // STORE QUEUE
  mfl_store_queue #(
      .LOAD_PIPES(LOAD_PIPES),
      .LQ_ENTRIES(LQ_ENTRIES),
      .SQ_ENTRIES(SQ_ENTRIES),
      .ROB_ID_W  (ROB_ID_W),
      .PREG_W    (PREG_W)
  ) u_store_queue (
      .i_clk                (i_clk),
      .i_rst_n              (i_rst_n),
      .i_alloc_valid        (sq_alloc_valid),
      .i_alloc_ptr          (sq_alloc_ptr),
      .i_alloc_lq_ptr       (sq_alloc_lq_ptr),
      .i_alloc_kind         (i_alloc_kind),
      .i_alloc_rob_id       (i_alloc_rob_id),
      .i_alloc_pc           (i_alloc_pc),
      .i_std_alloc_valid    (std_alloc_valid),
      .i_link_valid         (ss_st_link_valid),
      .i_link_sq_ptr        (ss_st_link_sq_ptr),
      .i_link_prev_valid    (ss_st_link_prev_valid),
      .i_link_prev_sq_ptr   (ss_st_link_prev_sq_ptr),
      .o_st_ready           (sq_st_ready),
      .i_std_alloc_ptr      (std_alloc_ptr),
      .o_tail_ptr           (sq_tail_ptr),
      .o_free               (sq_free),
      .i_retire_valid       (i_retire_valid),
      .i_retire_kind        (i_retire_kind),
      .i_retire_rob_id      (i_retire_rob_id),
      .i_flush_valid        (i_flush_valid),
      .i_flush_rob_id       (i_flush_rob_id),
      .i_sta_valid          (sq_sta_valid),
      .i_sta_idx            (sq_sta_idx),
      .i_sta_status         (sq_sta_status),
      .i_sta_cause          (sq_sta_cause),
      .i_sta_va             (sq_sta_va),
      .i_sta_size           (sq_sta_size),
      .i_sta_dword          (sq_sta_dword),
      .i_sta_mask           (sq_sta_mask),
      .i_sta_amo_func       (sq_sta_amo_func),
      .i_sta_dest           (sq_sta_dest),
      .o_sta_lq_ptr         (sq_sta_lq_ptr),
      .o_sta_ptr            (sq_sta_ptr),
      .o_sta_ssit_idx       (sq_sta_ssit_idx),
      .i_sta_issue_sq_idx   (i_sta_issue_sq_idx),
      .o_sta_issue_kind     (sq_sta_issue_kind),
      .i_tlb_refill         (i_tlb_refill),
      .o_sta_issue_ready    (sta_issue_ready),
      .o_sta_replay_valid   (sta_replay_valid),
      .o_sta_replay_idx     (sta_replay_idx),
      .o_sta_replay_kind    (sq_sta_replay_kind),
      .o_sta_replay_va      (sta_replay_va),
      .o_sta_replay_size    (sta_replay_size),
      .o_sta_replay_rob_id  (sta_replay_rob_id),
      .o_sta_replay_amo_func(sta_replay_amo_func),
      .o_sta_replay_dest    (sta_replay_dest),
      .i_std_valid          (sq_std_valid),
      .i_std_idx            (sq_std_idx),
      .i_std_data           (sq_std_data),
      .i_filter_valid       (sq_filter_valid),
      .i_filter_ppn         (sq_filter_ppn),
      .i_search_valid       (sq_search_valid),
      .i_search_offset      (sq_search_offset),
      .i_search_mask        (sq_search_mask),
      .i_search_sq_ptr      (sq_search_sq_ptr),
      .o_fwd_hit            (sq_fwd_hit),
      .o_fwd_sq_ptr         (sq_fwd_sq_ptr),
      .o_fwd_cover          (sq_fwd_cover),
      .o_fwd_alone          (sq_fwd_alone),
      .o_fwd_data_valid     (sq_fwd_data_valid),
      .o_fwd_ppn            (sq_fwd_ppn),
      .o_fwd_page_hint      (sq_fwd_page_hint),
      .o_fwd_data           (sq_fwd_data),
      .o_data_valid         (sq_data_valid),
      .o_head_ptr           (sq_head_ptr),
      .o_committed_empty    (sq_committed_empty),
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
      .i_seq_done           (seq_done),
      .o_sq_barrier_valid   (sq_barrier_valid),
      .o_sq_barrier_ptr     (sq_barrier_ptr),
      .o_drain_valid        (drain_valid),
      .o_drain_dword        (drain_dword),
      .o_drain_mask         (drain_mask),
      .o_drain_data         (drain_data),
      .i_drain_ready        (drain_ready)
  );

  assign store_left = drain_valid && drain_ready;

  // COMMITTED STORE BUFFER
  mfl_store_buffer #(
      .LOAD_PIPES (LOAD_PIPES),
      .CSB_ENTRIES(CSB_ENTRIES),
      .MSHRS      (MSHRS)
  ) u_store_buffer (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_drain_valid     (drain_valid),
      .i_drain_dword     (drain_dword),
      .i_drain_mask      (drain_mask),
      .i_drain_data      (drain_data),
      .o_drain_ready     (drain_ready),
      .i_search_valid    (csb_search_valid),
      .i_search_dword    (csb_search_dword),
      .o_fwd_mask        (csb_fwd_mask),
      .o_fwd_data        (csb_fwd_data),
      .o_wr_valid        (csb_wr_valid),
      .o_wr_head         (csb_wr_head),
      .i_wr_ready        (csb_wr_ready),
      .o_wr_entry        (csb_wr_entry),
      .o_wr_line         (csb_wr_line),
      .o_wr_data         (csb_wr_data),
      .o_wr_mask         (csb_wr_mask),
      .i_wr_resp_valid   (csb_wr_resp_valid),
      .i_wr_resp_entry   (csb_wr_resp_entry),
      .i_wr_resp_status  (csb_wr_resp_status),
      .i_wr_resp_mshr    (csb_wr_resp_mshr),
      .i_mshr_busy       (mshr_busy),
      .i_line_event_valid(line_event_valid),
      .i_line_event_line (line_event_line),
      .i_seq_csb_close   (seq_csb_close),
      .o_empty           (csb_empty)
  );

  // L1 DATA CACHE, MSHRS AND ARRAYS
  mfl_l1d #(
      .LOAD_PIPES (LOAD_PIPES),
      .LQ_ENTRIES (LQ_ENTRIES),
      .L1D_WAYS   (L1D_WAYS),
      .MSHRS      (MSHRS),
      .WB_BUFFERS (WB_BUFFERS),
      .CSB_ENTRIES(CSB_ENTRIES),
      .ROB_ID_W   (ROB_ID_W)
  ) u_l1d (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_tag_rd_valid      (tag_rd_valid),
      .i_tag_rd_set        (tag_rd_set),
      .o_tag_rd_tags       (tag_rd_tags),
      .o_tag_rd_way_valid  (tag_rd_way_valid),
      .i_data_rd_valid     (data_rd_valid),
      .i_data_rd_way       (data_rd_way),
      .i_data_rd_set       (data_rd_set),
      .i_data_rd_bank      (data_rd_bank),
      .i_data_rd_lq_ptr    (data_rd_lq_ptr),
      .o_data_rd_grant     (data_rd_grant),
      .o_data_rd_data      (data_rd_data),
      .i_miss_req_valid    (miss_req_valid),
      .o_miss_req_ready    (miss_req_ready),
      .i_miss_req_idx      (miss_req_idx),
      .i_miss_req_line     (miss_req_line),
      .i_miss_req_oldest   (miss_req_oldest),
      .o_miss_resp_valid   (miss_resp_valid),
      .o_miss_resp_idx     (miss_resp_idx),
      .o_miss_resp_status  (miss_resp_status),
      .o_miss_resp_mshr    (miss_resp_mshr),
      .o_mshr_busy         (mshr_busy),
      .i_lq_kill           (lq_kill),
      .i_flush_valid       (i_flush_valid),
      .i_flush_rob_id      (i_flush_rob_id),
      .i_oldest_valid      (lq_oldest_valid),
      .i_oldest_lq_ptr     (lq_oldest_ptr),
      .i_oldest_rob_id     (lq_oldest_rob_id),
      .i_oldest_wait_valid (lq_oldest_wait_valid),
      .i_oldest_wait_line  (lq_oldest_wait_line),
      .i_oldest_wait_asleep(lq_oldest_wait_asleep),
      .i_oldest_wait_mshr  (lq_oldest_wait_mshr),
      .o_line_event_valid  (line_event_valid),
      .o_line_event_line   (line_event_line),
      .o_line_event_invalid(line_event_invalid),
      .i_csb_wr_valid      (csb_wr_valid),
      .i_csb_wr_head       (csb_wr_head),
      .o_csb_wr_ready      (csb_wr_ready),
      .i_csb_wr_entry      (csb_wr_entry),
      .i_csb_wr_line       (csb_wr_line),
      .i_csb_wr_data       (csb_wr_data),
      .i_csb_wr_mask       (csb_wr_mask),
      .o_csb_wr_resp_valid (csb_wr_resp_valid),
      .o_csb_wr_resp_entry (csb_wr_resp_entry),
      .o_csb_wr_resp_status(csb_wr_resp_status),
      .o_csb_wr_resp_mshr  (csb_wr_resp_mshr),
      .i_atom_req_valid    (atom_req_valid),
      .o_atom_req_ready    (atom_req_ready),
      .i_atom_req_kind     (atom_req_kind),
      .i_atom_req_dword    (atom_req_dword),
      .i_atom_req_mask     (atom_req_mask),
      .i_atom_req_func     (atom_req_func),
      .i_atom_req_data     (atom_req_data),
      .o_atom_resp_valid   (atom_resp_valid),
      .o_atom_resp_status  (atom_resp_status),
      .o_atom_resp_mshr    (atom_resp_mshr),
      .o_atom_resp_data    (atom_resp_data),
      .o_atom_resp_sc_fail (atom_resp_sc_fail),
      .o_atom_perform      (atom_perform),
      .i_atom_cancel       (atom_cancel),
      .i_atom_resv_clear   (atom_resv_clear),
      .o_l2a_valid         (l2a_valid),
      .i_l2a_ready         (i_l2a_ready),
      .o_l2a_opcode        (o_l2a_opcode),
      .o_l2a_addr          (o_l2a_addr),
      .o_l2a_source        (o_l2a_source),
      .i_l2b_valid         (i_l2b_valid & i_rst_n),
      .o_l2b_ready         (l2b_ready),
      .i_l2b_opcode        (i_l2b_opcode),
      .i_l2b_addr          (i_l2b_addr),
      .o_l2c_valid         (l2c_valid),
      .i_l2c_ready         (i_l2c_ready),
      .o_l2c_opcode        (o_l2c_opcode),
      .o_l2c_addr          (o_l2c_addr),
      .o_l2c_source        (o_l2c_source),
      .o_l2c_beat          (o_l2c_beat),
      .o_l2c_data          (o_l2c_data),
      .i_l2d_valid         (i_l2d_valid & i_rst_n),
      .i_l2d_opcode        (i_l2d_opcode),
      .i_l2d_param         (i_l2d_param),
      .i_l2d_source        (i_l2d_source),
      .i_l2d_beat          (i_l2d_beat),
      .i_l2d_data          (i_l2d_data),
      .o_l2e_valid         (l2e_valid),
      .o_l2e_addr          (o_l2e_addr),
      .o_l2e_source        (o_l2e_source)
  );

  // FENCE, AMO, LR AND SC SEQUENCER
  mfl_atomic #(
      .MSHRS   (MSHRS),
      .ROB_ID_W(ROB_ID_W),
      .PREG_W  (PREG_W)
  ) u_atomic (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_rob_head_valid    (i_rob_head_valid),
      .i_rob_head_rob_id   (i_rob_head_rob_id),
      .i_flush_valid       (i_flush_valid),
      .i_flush_rob_id      (i_flush_rob_id),
      .i_guest_valid       (seq_guest_valid),
      .i_guest_rob_id      (seq_guest_rob_id),
      .i_guest_htval       (seq_guest_htval),
      .i_sq_head_valid     (sq_head_valid),
      .i_sq_head_kind      (sq_head_kind),
      .i_sq_head_rob_id    (sq_head_rob_id),
      .i_sq_head_pending   (sq_head_pending),
      .i_sq_head_addr_valid(sq_head_addr_valid),
      .i_sq_head_fault     (sq_head_fault),
      .i_sq_head_cause     (sq_head_cause),
      .i_sq_head_va        (sq_head_va),
      .i_sq_head_dword     (sq_head_dword),
      .i_sq_head_size      (sq_head_size),
      .i_sq_head_amo_func  (sq_head_amo_func),
      .i_sq_head_dest      (sq_head_dest),
      .i_sq_head_data_valid(sq_head_data_valid),
      .i_sq_head_data      (sq_head_data),
      .o_seq_done          (seq_done),
      .i_csb_empty         (csb_empty),
      .o_seq_csb_close     (seq_csb_close),
      .o_atom_req_valid    (atom_req_valid),
      .i_atom_req_ready    (atom_req_ready),
      .o_atom_req_kind     (atom_req_kind),
      .o_atom_req_dword    (atom_req_dword),
      .o_atom_req_mask     (atom_req_mask),
      .o_atom_req_func     (atom_req_func),
      .o_atom_req_data     (atom_req_data),
      .i_atom_resp_valid   (atom_resp_valid),
      .i_atom_resp_status  (atom_resp_status),
      .i_atom_resp_mshr    (atom_resp_mshr),
      .i_atom_resp_data    (atom_resp_data),
      .i_atom_resp_sc_fail (atom_resp_sc_fail),
      .i_atom_perform      (atom_perform),
      .o_atom_cancel       (atom_cancel),
      .o_atom_resv_clear   (atom_resv_clear),
      .i_mshr_busy         (mshr_busy),
      .o_seq_slot_req      (seq_slot_req),
      .i_seq_slot_grant    (lq_seq_slot_grant),
      .o_seq_wakeup_valid  (seq_wakeup_valid),
      .o_seq_wakeup_dest   (seq_wakeup_dest),
      .o_seq_data_valid    (seq_data_valid),
      .o_seq_data_dest     (seq_data_dest),
      .o_seq_data          (seq_data),
      .o_seq_cmpl_valid    (seq_cmpl_valid),
      .o_seq_cmpl_rob_id   (o_seq_cmpl_rob_id),
      .o_seq_cmpl_exc      (o_seq_cmpl_exc),
      .o_seq_cmpl_cause    (o_seq_cmpl_cause),
      .o_seq_cmpl_tval     (o_seq_cmpl_tval),
      .o_seq_cmpl_htval    (o_seq_cmpl_htval),
      .o_seq_perform_valid (seq_perform_valid),
      .o_seq_perform_rob_id(o_seq_perform_rob_id)
  );

  // SEQUENCER RESULTS ON PIPE 0
  // The slot granted by the LQ leaves pipe 0 empty, so its wakeup and data
  // cycles carry no load pass and a plain OR merges the two sources.
  assign seq_wakeup_pipe = LOAD_PIPES'(seq_wakeup_valid);
  assign seq_data_pipe   = LOAD_PIPES'(seq_data_valid);

  for (genvar pipe = 0; pipe < LOAD_PIPES; pipe++) begin : g_result_merge
    assign o_ld_wakeup_dest[pipe] = seq_wakeup_pipe[pipe] ? seq_wakeup_dest : pipe_wakeup_dest[pipe];
    assign o_ld_data_dest[pipe] = seq_data_pipe[pipe] ? seq_data_dest : pipe_data_dest[pipe];
    assign o_ld_data[pipe] = seq_data_pipe[pipe] ? seq_data : pipe_data[pipe];
  end

  // The completion and the write announcement come from flops that still hold
  // old state in the first reset cycle.
  assign o_seq_cmpl_valid    = seq_cmpl_valid & i_rst_n;
  assign o_seq_perform_valid = seq_perform_valid & i_rst_n;

  // HOLD BITS
  assign o_lq_hold = lq_hold | lq_issue_hold;

  // RESET GATING OF HANDSHAKE OUTPUTS
  // Every ready and valid output is held low while i_rst_n is low, including
  // the first reset cycle, in which the flops behind them still hold old state.
  assign o_lq_free           = lq_free & {LQ_CNT_W{i_rst_n && !ss_alloc_block}};
  assign o_sq_free           = sq_free & {SQ_CNT_W{i_rst_n && !ss_alloc_block}};
  assign o_ld_issue_ready    = lq_issue_ready & {LOAD_PIPES{i_rst_n}};
  assign o_sta_issue_ready   = sta_issue_ready & i_rst_n;
  assign o_std_issue_ready   = std_issue_ready & i_rst_n;
  assign o_ld_wakeup_valid   = (ld_wakeup_valid | seq_wakeup_pipe) & {LOAD_PIPES{i_rst_n}};
  assign o_ld_cancel         = ld_cancel & {LOAD_PIPES{i_rst_n}};
  assign o_ld_data_valid     = (ld_data_valid | seq_data_pipe) & {LOAD_PIPES{i_rst_n}};
  assign o_ld_cmpl_valid     = ld_cmpl_valid & {LOAD_PIPES{i_rst_n}};
  assign o_sta_cmpl_valid    = sta_cmpl_valid & i_rst_n;
  assign o_std_cmpl_valid    = std_cmpl_valid & i_rst_n;
  assign o_order_flush_valid = order_flush_valid & i_rst_n;
  assign o_tlb_req_valid     = tlb_req_valid & {TLB_PORTS{i_rst_n}};
  assign o_l2a_valid         = l2a_valid & i_rst_n;
  assign o_l2b_ready         = l2b_ready & i_rst_n;
  assign o_l2c_valid         = l2c_valid & i_rst_n;
  assign o_l2e_valid         = l2e_valid & i_rst_n;

  // ASSERTIONS
  a_seq_wakeup_slot_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) seq_wakeup_valid |-> !ld_wakeup_valid[0]);
  a_seq_data_slot_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) seq_data_valid |-> !ld_data_valid[0] && !ld_cmpl_valid[0]);

endmodule
