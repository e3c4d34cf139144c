// One load pipe, from address generation at E0 to result delivery at E4.
module mfl_load_pipe
  import mfl_pkg::*;
#(
    parameter  int LQ_ENTRIES      = BUILD_CFG.lq_entries,
    parameter  int SQ_ENTRIES      = BUILD_CFG.sq_entries,
    parameter  int L1D_WAYS        = BUILD_CFG.l1d_ways,
    parameter  int ROB_ID_W        = ROB_ID_W_DEFAULT,
    parameter  int PREG_W          = PREG_W_DEFAULT,
    localparam int LQ_IDX_W        = $clog2(LQ_ENTRIES),
    localparam int SQ_IDX_W        = $clog2(SQ_ENTRIES),
    localparam int LQ_PTR_W        = LQ_IDX_W + 1,
    localparam int SQ_PTR_W        = SQ_IDX_W + 1,
    localparam int WAY_IDX_W       = $clog2(L1D_WAYS),
    localparam int DWORD_IN_PAGE_W = PAGE_OFFSET_W - DWORD_OFFSET_W
) (
    input logic i_clk,
    input logic i_rst_n,

    // ISSUE AND REPLAY
    input logic                     i_issue_valid,
    input logic      [LQ_IDX_W-1:0] i_issue_lq_idx,
    input logic      [ROB_ID_W-1:0] i_issue_rob_id,
    input logic      [    XLEN-1:0] i_issue_base,
    input logic      [   IMM_W-1:0] i_issue_imm,
    input mem_size_e                i_issue_size,
    input load_ext_e                i_issue_ext,
    input logic      [  PREG_W-1:0] i_issue_dest,
    input logic                     i_replay_valid,
    input logic      [LQ_IDX_W-1:0] i_replay_idx,
    input logic                     i_replay_translated,
    input logic      [   PPN_W-1:0] i_replay_ppn,

    // LQ ENTRY READ
    output logic      [LQ_IDX_W-1:0] o_lq_rd_idx,
    input  logic      [ROB_ID_W-1:0] i_lq_rd_rob_id,
    input  logic      [LQ_PTR_W-1:0] i_lq_rd_ptr,
    input  logic      [SQ_PTR_W-1:0] i_lq_rd_snapshot,
    input  logic      [    VA_W-1:0] i_lq_rd_va,
    input  mem_size_e                i_lq_rd_size,
    input  load_ext_e                i_lq_rd_ext,
    input  logic      [  PREG_W-1:0] i_lq_rd_dest,
    input  logic                     i_lq_rd_translated,
    input  logic      [   PPN_W-1:0] i_lq_rd_ppn,

    // FLUSH AND PENDING BARRIER
    input logic                i_flush_valid,
    input logic [ROB_ID_W-1:0] i_flush_rob_id,
    input logic                i_sq_barrier_valid,
    input logic [SQ_PTR_W-1:0] i_sq_barrier_ptr,

    // DTLB
    output logic             o_tlb_req_valid,
    output logic [VPN_W-1:0] o_tlb_req_vpn,
    input  logic             i_tlb_resp_hit,
    input  logic [PPN_W-1:0] i_tlb_resp_ppn,
    input  logic             i_tlb_resp_page_fault,
    input  logic             i_tlb_resp_access_fault,
    input  logic             i_tlb_resp_guest_fault,
    input  logic [GPA_W-1:0] i_tlb_resp_gpa,
    input  logic             i_tlb_resp_gpa_implicit,

    // STORE QUEUE SEARCH
    output logic                       o_sq_filter_valid,
    output logic [          PPN_W-1:0] o_sq_filter_ppn,
    output logic                       o_sq_search_valid,
    output logic [DWORD_IN_PAGE_W-1:0] o_sq_search_offset,
    output logic [    DWORD_BYTES-1:0] o_sq_search_mask,
    output logic [       SQ_PTR_W-1:0] o_sq_search_sq_ptr,
    input  logic                       i_sq_fwd_hit,
    input  logic [       SQ_PTR_W-1:0] i_sq_fwd_sq_ptr,
    input  logic                       i_sq_fwd_cover,
    input  logic                       i_sq_fwd_alone,
    input  logic                       i_sq_fwd_data_valid,
    input  logic [          PPN_W-1:0] i_sq_fwd_ppn,
    input  logic [    PAGE_HINT_W-1:0] i_sq_fwd_page_hint,
    input  logic [           XLEN-1:0] i_sq_fwd_data,

    // STORE BUFFER SEARCH
    output logic                    o_csb_search_valid,
    output logic [DWORD_ADDR_W-1:0] o_csb_search_dword,
    input  logic [ DWORD_BYTES-1:0] i_csb_fwd_mask,
    input  logic [        XLEN-1:0] i_csb_fwd_data,

    // L1 TAG AND DATA READ
    output logic                             o_tag_rd_valid,
    output logic [ SET_IDX_W-1:0]            o_tag_rd_set,
    input  logic [  L1D_WAYS-1:0][TAG_W-1:0] i_tag_rd_tags,
    input  logic [  L1D_WAYS-1:0]            i_tag_rd_way_valid,
    output logic                             o_data_rd_valid,
    output logic [ WAY_IDX_W-1:0]            o_data_rd_way,
    output logic [ SET_IDX_W-1:0]            o_data_rd_set,
    output logic [BANK_IDX_W-1:0]            o_data_rd_bank,
    output logic [  LQ_PTR_W-1:0]            o_data_rd_lq_ptr,
    input  logic                             i_data_rd_grant,
    input  logic [      XLEN-1:0]            i_data_rd_data,

    // LQ UPDATE
    output logic                          o_lq_upd_valid,
    output logic        [   LQ_IDX_W-1:0] o_lq_upd_idx,
    output ld_outcome_e                   o_lq_upd_outcome,
    output ld_wait_e                      o_lq_upd_wait,
    output logic        [   SQ_PTR_W-1:0] o_lq_upd_wait_sq_ptr,
    output logic        [       VA_W-1:0] o_lq_upd_va,
    output mem_size_e                     o_lq_upd_size,
    output load_ext_e                     o_lq_upd_ext,
    output logic        [     PREG_W-1:0] o_lq_upd_dest,
    output logic                          o_lq_upd_translated,
    output logic        [      PPN_W-1:0] o_lq_upd_ppn,
    output logic        [DWORD_BYTES-1:0] o_lq_upd_mask,
    output logic                          o_lq_upd_fwd_valid,
    output logic        [   SQ_PTR_W-1:0] o_lq_upd_fwd_sq_ptr,

    // WAKEUP, DATA AND COMPLETION
    output logic                      o_wakeup_valid,
    output logic       [  PREG_W-1:0] o_wakeup_dest,
    output logic                      o_cancel,
    output logic                      o_data_valid,
    output logic       [  PREG_W-1:0] o_data_dest,
    output logic       [    XLEN-1:0] o_data,
    output logic                      o_cmpl_valid,
    output logic       [ROB_ID_W-1:0] o_cmpl_rob_id,
    output logic                      o_cmpl_exc,
    output exc_cause_e                o_cmpl_cause,
    output logic       [    VA_W-1:0] o_cmpl_tval,
    output logic       [ HTVAL_W-1:0] o_cmpl_htval
);

  localparam int ROB_IDX_W = ROB_ID_W - 1;
  localparam int BYTE_W = 8;

  function automatic logic same_or_younger(input logic [ROB_ID_W-1:0] rob_id,
                                           input logic [ROB_ID_W-1:0] flush_rob_id);
    if (rob_id[ROB_ID_W-1] == flush_rob_id[ROB_ID_W-1]) begin
      return rob_id[ROB_IDX_W-1:0] >= flush_rob_id[ROB_IDX_W-1:0];
    end
    return rob_id[ROB_IDX_W-1:0] < flush_rob_id[ROB_IDX_W-1:0];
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

  // E0 SIGNALS
  logic                          e0_valid;
  logic        [   ROB_ID_W-1:0] e0_rob_id;
  logic        [       VA_W-1:0] e0_agu_va;
  logic        [       VA_W-1:0] e0_va;
  mem_size_e                     e0_size;
  load_ext_e                     e0_ext;
  logic        [     PREG_W-1:0] e0_dest;
  logic                          e0_translated;
  logic                          e0_misaligned;
  logic                          e0_kill;

  // E1 REGISTERS
  logic                          e1_valid_r;
  logic        [   LQ_IDX_W-1:0] e1_lq_idx_r;
  logic        [   ROB_ID_W-1:0] e1_rob_id_r;
  logic        [   LQ_PTR_W-1:0] e1_lq_ptr_r;
  logic        [   SQ_PTR_W-1:0] e1_snapshot_r;
  logic        [       VA_W-1:0] e1_va_r;
  mem_size_e                     e1_size_r;
  load_ext_e                     e1_ext_r;
  logic        [     PREG_W-1:0] e1_dest_r;
  logic                          e1_translated_r;
  logic        [      PPN_W-1:0] e1_ppn_r;
  logic                          e1_misaligned_r;
  logic                          e1_kill;
  logic                          e1_live;
  logic                          e1_lookup;
  logic        [DWORD_BYTES-1:0] e1_mask;

  // E2 REGISTERS
  logic                          e2_valid_r;
  logic        [   LQ_IDX_W-1:0] e2_lq_idx_r;
  logic        [   ROB_ID_W-1:0] e2_rob_id_r;
  logic        [   LQ_PTR_W-1:0] e2_lq_ptr_r;
  logic        [   SQ_PTR_W-1:0] e2_snapshot_r;
  logic        [       VA_W-1:0] e2_va_r;
  mem_size_e                     e2_size_r;
  load_ext_e                     e2_ext_r;
  logic        [     PREG_W-1:0] e2_dest_r;
  logic                          e2_translated_r;
  logic        [      PPN_W-1:0] e2_ppn_r;
  logic                          e2_misaligned_r;
  logic                          e2_tlb_req_r;
  logic        [DWORD_BYTES-1:0] e2_mask_r;

  // E2 SIGNALS
  logic                          e2_kill;
  logic                          e2_live;
  logic                          e2_barrier;
  logic                          tlb_page_fault;
  logic                          tlb_access_fault;
  logic                          tlb_guest_fault;
  logic        [    HTVAL_W-1:0] e2_gpa_word;
  logic                          tlb_miss;
  logic                          tlb_translate;
  logic                          e2_translated;
  logic        [      PPN_W-1:0] e2_ppn;
  logic        [   L1D_WAYS-1:0] way_hit_tlb;
  logic        [   L1D_WAYS-1:0] way_hit_stored;
  logic        [   L1D_WAYS-1:0] way_hit;
  logic                          l1_hit;
  logic        [  WAY_IDX_W-1:0] hit_way;
  logic                          sq_page_match;
  logic                          sq_read_past;
  logic                          sq_stops;
  logic                          data_rd_request;
  ld_outcome_e                   e2_outcome;
  ld_wait_e                      e2_wait;
  exc_cause_e                    e2_cause;
  logic                          e2_forward;

  // E3 REGISTERS
  logic                          e3_valid_r;
  logic                          e3_cancel_r;
  logic                          e3_fault_r;
  logic                          e3_forward_r;
  exc_cause_e                    e3_cause_r;
  logic        [    HTVAL_W-1:0] e3_htval_r;
  logic        [   ROB_ID_W-1:0] e3_rob_id_r;
  logic        [     PREG_W-1:0] e3_dest_r;
  logic        [       VA_W-1:0] e3_va_r;
  mem_size_e                     e3_size_r;
  load_ext_e                     e3_ext_r;
  logic        [       XLEN-1:0] e3_sq_data_r;

  // E3 SIGNALS
  logic                          e3_kill;
  logic                          e3_live;
  logic        [       XLEN-1:0] e3_merged;
  logic        [       XLEN-1:0] e3_aligned;
  logic        [       XLEN-1:0] e3_loaded_bits;
  logic                          e3_sign;
  logic                          e3_fill;
  logic        [       XLEN-1:0] e3_result;

  // E4 REGISTERS
  logic                          e4_data_valid_r;
  logic                          e4_cmpl_valid_r;
  logic                          e4_exc_r;
  exc_cause_e                    e4_cause_r;
  logic        [   ROB_ID_W-1:0] e4_rob_id_r;
  logic        [     PREG_W-1:0] e4_dest_r;
  logic        [       XLEN-1:0] e4_data_r;
  logic        [       VA_W-1:0] e4_tval_r;
  logic        [    HTVAL_W-1:0] e4_htval_r;

  // E0 ISSUE OR REPLAY
  assign e0_valid          = i_issue_valid || i_replay_valid;
  assign o_lq_rd_idx       = i_replay_valid ? i_replay_idx : i_issue_lq_idx;
  assign e0_agu_va         = i_issue_base + {{(XLEN - IMM_W) {i_issue_imm[IMM_W-1]}}, i_issue_imm};

  assign e0_rob_id         = i_replay_valid ? i_lq_rd_rob_id : i_issue_rob_id;
  assign e0_va             = i_replay_valid ? i_lq_rd_va : e0_agu_va;
  assign e0_size           = i_replay_valid ? i_lq_rd_size : i_issue_size;
  assign e0_ext            = i_replay_valid ? i_lq_rd_ext : i_issue_ext;
  assign e0_dest           = i_replay_valid ? i_lq_rd_dest : i_issue_dest;
  assign e0_translated     = i_replay_valid && i_lq_rd_translated;

  assign e0_misaligned     = misaligned(e0_va[DWORD_OFFSET_W-1:0], e0_size);

  // A translated replay has the SQ leave out the stores on other pages, so
  // it passes every such store at its page offset in one search.
  assign o_sq_filter_valid = i_replay_translated;
  assign o_sq_filter_ppn   = i_replay_ppn;
  assign e0_kill           = i_flush_valid && same_or_younger(e0_rob_id, i_flush_rob_id);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      e1_valid_r <= 1'b0;
    end else begin
      e1_valid_r <= e0_valid && !e0_kill;
    end
  end

  always_ff @(posedge i_clk) begin
    if (e0_valid) begin
      e1_lq_idx_r     <= o_lq_rd_idx;
      e1_rob_id_r     <= e0_rob_id;
      e1_lq_ptr_r     <= i_lq_rd_ptr;
      e1_snapshot_r   <= i_lq_rd_snapshot;
      e1_va_r         <= e0_va;
      e1_size_r       <= e0_size;
      e1_ext_r        <= e0_ext;
      e1_dest_r       <= e0_dest;
      e1_translated_r <= e0_translated;
      e1_ppn_r        <= i_lq_rd_ppn;
      e1_misaligned_r <= e0_misaligned;
    end
  end

  // E1 REQUESTS
  // A misaligned load already has its outcome, so it looks nothing up. The
  // requests leave without the flush of this cycle to keep the flush input off
  // the DTLB and array ports. A killed load's answers are dropped at E2.
  assign e1_kill            = i_flush_valid && same_or_younger(e1_rob_id_r, i_flush_rob_id);
  assign e1_live            = e1_valid_r && !e1_kill;
  assign e1_lookup          = e1_valid_r && !e1_misaligned_r;
  assign e1_mask            = byte_mask(e1_va_r[DWORD_OFFSET_W-1:0], e1_size_r);

  assign o_tlb_req_valid    = e1_lookup && !e1_translated_r;
  assign o_tlb_req_vpn      = e1_va_r[VA_W-1:PAGE_OFFSET_W];

  assign o_tag_rd_valid     = e1_lookup;
  assign o_tag_rd_set       = e1_va_r[PAGE_OFFSET_W-1:LINE_OFFSET_W];

  assign o_sq_search_valid  = e1_lookup;
  assign o_sq_search_offset = e1_va_r[PAGE_OFFSET_W-1:DWORD_OFFSET_W];
  assign o_sq_search_mask   = e1_mask;
  assign o_sq_search_sq_ptr = e1_snapshot_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      e2_valid_r <= 1'b0;
    end else begin
      e2_valid_r <= e1_live;
    end
  end

  always_ff @(posedge i_clk) begin
    if (e1_valid_r) begin
      e2_lq_idx_r     <= e1_lq_idx_r;
      e2_rob_id_r     <= e1_rob_id_r;
      e2_lq_ptr_r     <= e1_lq_ptr_r;
      e2_snapshot_r   <= e1_snapshot_r;
      e2_va_r         <= e1_va_r;
      e2_size_r       <= e1_size_r;
      e2_ext_r        <= e1_ext_r;
      e2_dest_r       <= e1_dest_r;
      e2_translated_r <= e1_translated_r;
      e2_ppn_r        <= e1_ppn_r;
      e2_misaligned_r <= e1_misaligned_r;
      e2_tlb_req_r    <= o_tlb_req_valid;
      e2_mask_r       <= e1_mask;
    end
  end

  // E2 TRANSLATION
  assign e2_kill = i_flush_valid && same_or_younger(e2_rob_id_r, i_flush_rob_id);
  assign e2_live = e2_valid_r && !e2_kill;

  // The faults are not masked out of each other or of the miss here, because
  // the order of the outcome checks below gives them their priority.
  assign tlb_page_fault = e2_tlb_req_r && i_tlb_resp_page_fault;
  assign tlb_access_fault = e2_tlb_req_r && i_tlb_resp_access_fault;
  assign tlb_guest_fault = e2_tlb_req_r && i_tlb_resp_guest_fault;
  assign tlb_translate = e2_tlb_req_r && i_tlb_resp_hit && !i_tlb_resp_page_fault &&
      !i_tlb_resp_access_fault && !i_tlb_resp_guest_fault;

  // A fault on the accessed page gives its page address, and the offset comes
  // from the VA. A fault on a PTE read gives the PTE's full address.
  assign e2_gpa_word = i_tlb_resp_gpa_implicit ? i_tlb_resp_gpa[GPA_W-1:2] :
      {i_tlb_resp_gpa[GPA_W-1:PAGE_OFFSET_W], e2_va_r[PAGE_OFFSET_W-1:2]};
  assign tlb_miss = e2_tlb_req_r && !i_tlb_resp_hit;
  assign e2_translated = e2_translated_r || tlb_translate;
  assign e2_ppn = e2_translated_r ? e2_ppn_r : i_tlb_resp_ppn;

  // E2 TAG AND PAGE COMPARE
  // Every compare is done against both PPN sources and picked afterwards by
  // the translated flop, so no select sits between the DTLB response and the
  // comparators on the way to the data RAM enable.
  for (genvar way = 0; way < L1D_WAYS; way++) begin : g_way
    assign way_hit_tlb[way]    = i_tag_rd_way_valid[way] && (i_tag_rd_tags[way] == i_tlb_resp_ppn);
    assign way_hit_stored[way] = i_tag_rd_way_valid[way] && (i_tag_rd_tags[way] == e2_ppn_r);
  end

  assign way_hit = e2_translated_r ? way_hit_stored : way_hit_tlb;
  assign l1_hit = |way_hit;
  assign sq_page_match = e2_translated_r ? (i_sq_fwd_ppn == e2_ppn_r) :
      (i_sq_fwd_ppn == i_tlb_resp_ppn);

  always_comb begin
    hit_way = '0;
    for (int unsigned way = 0; way < L1D_WAYS; way++) begin
      if (way_hit[way]) begin
        hit_way = hit_way | WAY_IDX_W'(way);
      end
    end
  end

  // E2 BARRIER
  // The SQ keeps its oldest pending FENCE, AMO, LR or SC in flops. A load
  // allocated behind it meets it here at the latest, because the flops lag
  // allocation by two cycles and a first pass takes three to reach E2.
  assign e2_barrier = i_sq_barrier_valid && sq_before_snapshot(i_sq_barrier_ptr, e2_snapshot_r);

  // E2 STORE ON ANOTHER PAGE
  // When the selected store is the only older one at this page offset and its
  // low VPN bits differ from the load's, the L1 is read as if no store had
  // matched. The page-number compare then decides between that read and the
  // store. The choice of the read comes from flops only, so the late DTLB
  // answer adds nothing in front of the data RAM request.
  assign sq_read_past = i_sq_fwd_alone &&
      (i_sq_fwd_page_hint != e2_va_r[PAGE_OFFSET_W+:PAGE_HINT_W]);
  assign sq_stops = i_sq_fwd_hit && !(sq_read_past && !sq_page_match);

  // E2 DATA READ
  // The request is kept apart from the outcome logic, which reads the grant
  // that the arbiter derives from it in the same cycle. The read and the CSB
  // search leave without this cycle's flush. A killed load loses every bank to
  // the older survivors, and its data is dropped at E3.
  assign data_rd_request = !e2_misaligned_r && e2_translated &&
      (!i_sq_fwd_hit || sq_read_past) && l1_hit && !e2_barrier;

  assign o_data_rd_valid = e2_valid_r && data_rd_request;
  assign o_data_rd_way = hit_way;
  assign o_data_rd_set = e2_va_r[PAGE_OFFSET_W-1:LINE_OFFSET_W];
  assign o_data_rd_bank = e2_va_r[LINE_OFFSET_W-1:DWORD_OFFSET_W];
  assign o_data_rd_lq_ptr = e2_lq_ptr_r;

  assign o_csb_search_valid = e2_valid_r && e2_translated && !e2_barrier;
  assign o_csb_search_dword = {e2_ppn, e2_va_r[PAGE_OFFSET_W-1:DWORD_OFFSET_W]};

  // E2 OUTCOME
  always_comb begin
    e2_outcome = LD_DONE;
    e2_wait    = WAIT_NONE;
    e2_cause   = EXC_LOAD_MISALIGNED;
    e2_forward = 1'b0;
    if (e2_misaligned_r) begin
      e2_outcome = LD_FAULT;
    end else if (tlb_page_fault) begin
      e2_outcome = LD_FAULT;
      e2_cause   = EXC_LOAD_PAGE;
    end else if (tlb_guest_fault) begin
      e2_outcome = LD_FAULT;
      e2_cause   = EXC_LOAD_GUEST;
    end else if (tlb_access_fault) begin
      e2_outcome = LD_FAULT;
      e2_cause   = EXC_LOAD_ACCESS;
    end else if (e2_barrier) begin
      e2_outcome = LD_SLEEP;
      e2_wait    = WAIT_BARRIER;
    end else if (tlb_miss) begin
      e2_outcome = LD_SLEEP;
      e2_wait    = WAIT_TLB;
    end else if (sq_stops) begin
      // A store on another page may hide an older one on this page. The load
      // replays at once, and the LQ searches again below that store.
      if (!sq_page_match) begin
        e2_outcome = LD_REPLAY;
        e2_wait    = WAIT_SQ_DRAIN;
      end else if (!i_sq_fwd_cover) begin
        e2_outcome = LD_SLEEP;
        e2_wait    = WAIT_SQ_DRAIN;
      end else if (!i_sq_fwd_data_valid) begin
        e2_outcome = LD_SLEEP;
        e2_wait    = WAIT_STD;
      end else begin
        e2_forward = 1'b1;
      end
    end else if (l1_hit) begin
      if (!i_data_rd_grant) begin
        e2_outcome = LD_REPLAY;
      end
    end else begin
      e2_outcome = LD_SLEEP;
      e2_wait    = WAIT_MISS;
    end
  end

  // E2 LQ UPDATE
  // The LQ frees a killed entry ahead of its update, so the update needs no flush.
  assign o_lq_upd_valid       = e2_valid_r;
  assign o_lq_upd_idx         = e2_lq_idx_r;
  assign o_lq_upd_outcome     = e2_outcome;
  assign o_lq_upd_wait        = e2_wait;
  assign o_lq_upd_wait_sq_ptr = i_sq_fwd_sq_ptr;
  assign o_lq_upd_va          = e2_va_r;
  assign o_lq_upd_size        = e2_size_r;
  assign o_lq_upd_ext         = e2_ext_r;
  assign o_lq_upd_dest        = e2_dest_r;
  assign o_lq_upd_translated  = e2_translated;
  assign o_lq_upd_ppn         = e2_ppn;
  assign o_lq_upd_mask        = e2_mask_r;
  assign o_lq_upd_fwd_valid   = e2_forward;
  assign o_lq_upd_fwd_sq_ptr  = i_sq_fwd_sq_ptr;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      e3_valid_r  <= 1'b0;
      e3_cancel_r <= 1'b0;
      e3_rob_id_r <= '0;
      e3_dest_r   <= '0;
    end else begin
      e3_valid_r  <= e2_live;
      e3_cancel_r <= e2_live && (e2_outcome != LD_DONE);
      if (e2_valid_r) begin
        e3_rob_id_r <= e2_rob_id_r;
        e3_dest_r   <= e2_dest_r;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (e2_valid_r) begin
      e3_fault_r <= e2_outcome == LD_FAULT;
      e3_forward_r <= e2_forward;
      e3_cause_r <= e2_cause;
      e3_htval_r <= (e2_outcome == LD_FAULT && e2_cause == EXC_LOAD_GUEST) ? e2_gpa_word : '0;
      e3_va_r <= e2_va_r;
      e3_size_r <= e2_size_r;
      e3_ext_r <= e2_ext_r;
      e3_sq_data_r <= i_sq_fwd_data;
    end
  end

  // E3 WAKEUP
  assign e3_kill        = i_flush_valid && same_or_younger(e3_rob_id_r, i_flush_rob_id);
  assign e3_live        = e3_valid_r && !e3_kill;

  assign o_wakeup_valid = e3_valid_r;
  assign o_wakeup_dest  = e3_dest_r;
  assign o_cancel       = e3_cancel_r;

  // E3 MERGE
  always_comb begin
    for (int byte_idx = 0; byte_idx < DWORD_BYTES; byte_idx++) begin
      if (e3_forward_r) begin
        e3_merged[byte_idx*BYTE_W+:BYTE_W] = e3_sq_data_r[byte_idx*BYTE_W+:BYTE_W];
      end else if (i_csb_fwd_mask[byte_idx]) begin
        e3_merged[byte_idx*BYTE_W+:BYTE_W] = i_csb_fwd_data[byte_idx*BYTE_W+:BYTE_W];
      end else begin
        e3_merged[byte_idx*BYTE_W+:BYTE_W] = i_data_rd_data[byte_idx*BYTE_W+:BYTE_W];
      end
    end
  end

  // E3 ALIGN AND EXTEND
  assign e3_aligned = e3_merged >> {e3_va_r[DWORD_OFFSET_W-1:0], 3'b000};

  always_comb begin
    unique case (e3_size_r)
      SIZE_B: begin
        e3_loaded_bits = XLEN'({8{1'b1}});
        e3_sign        = e3_aligned[7];
      end
      SIZE_H: begin
        e3_loaded_bits = XLEN'({16{1'b1}});
        e3_sign        = e3_aligned[15];
      end
      SIZE_W: begin
        e3_loaded_bits = XLEN'({32{1'b1}});
        e3_sign        = e3_aligned[31];
      end
      SIZE_D: begin
        e3_loaded_bits = '1;
        e3_sign        = 1'b0;
      end
    endcase

    e3_fill = 1'b0;
    if (e3_ext_r == EXT_SIGN) begin
      e3_fill = e3_sign;
    end else if (e3_ext_r == EXT_NANBOX) begin
      e3_fill = 1'b1;
    end
  end

  assign e3_result = (e3_aligned & e3_loaded_bits) | (~e3_loaded_bits & {XLEN{e3_fill}});

  // E4 RESULT
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      e4_data_valid_r <= 1'b0;
      e4_cmpl_valid_r <= 1'b0;
      e4_exc_r        <= 1'b0;
      e4_cause_r      <= EXC_LOAD_MISALIGNED;
      e4_rob_id_r     <= '0;
      e4_dest_r       <= '0;
    end else begin
      e4_data_valid_r <= e3_live && !e3_cancel_r;
      e4_cmpl_valid_r <= e3_live && (!e3_cancel_r || e3_fault_r);
      e4_exc_r        <= e3_live && e3_fault_r;
      if (e3_valid_r) begin
        e4_cause_r  <= e3_cause_r;
        e4_rob_id_r <= e3_rob_id_r;
        e4_dest_r   <= e3_dest_r;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (e3_valid_r) begin
      e4_data_r  <= e3_result;
      e4_tval_r  <= e3_va_r;
      e4_htval_r <= e3_htval_r;
    end
  end

  assign o_data_valid  = e4_data_valid_r;
  assign o_data_dest   = e4_dest_r;
  assign o_data        = e4_data_r;
  assign o_cmpl_valid  = e4_cmpl_valid_r;
  assign o_cmpl_rob_id = e4_rob_id_r;
  assign o_cmpl_exc    = e4_exc_r;
  assign o_cmpl_cause  = e4_cause_r;
  assign o_cmpl_tval   = e4_tval_r;
  assign o_cmpl_htval  = e4_htval_r;

  // ASSERTIONS
  // The snapshot travels to E4 for the barrier check only.
  logic [SQ_PTR_W-1:0] e3_snapshot_r;
  logic [SQ_PTR_W-1:0] e4_snapshot_r;

  always_ff @(posedge i_clk) begin
    e3_snapshot_r <= e2_snapshot_r;
    e4_snapshot_r <= e3_snapshot_r;
  end

  a_issue_replay_exclusive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_issue_valid && i_replay_valid))
  else $error("load issue and replay in the same cycle");

  a_issue_rob_id :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_issue_valid |-> i_lq_rd_rob_id == i_issue_rob_id)
  else $error("issued ROB id differs from the LQ entry");

  a_ext_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      e0_valid |-> e0_ext inside {EXT_ZERO, EXT_SIGN, EXT_NANBOX})
  else $error("unknown load extension");

  a_tag_hit_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      e2_live && e2_translated |-> (way_hit & (way_hit - 1'b1)) == '0)
  else $error("load tag hits more than one way");

  a_sleep_has_reason :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_lq_upd_valid |-> (o_lq_upd_outcome == LD_SLEEP) == (o_lq_upd_wait != WAIT_NONE) ||
      (o_lq_upd_outcome == LD_REPLAY && o_lq_upd_wait == WAIT_SQ_DRAIN))
  else $error("sleep outcome and wait reason disagree");

  a_forward_is_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_lq_upd_valid && o_lq_upd_fwd_valid |-> o_lq_upd_outcome == LD_DONE)
  else $error("forwarded load not done");

  a_data_rd_translated :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_data_rd_valid |-> o_lq_upd_valid && o_lq_upd_translated)
  else $error("data read for a load without a translation");

  a_data_rd_past_store :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_data_rd_valid && i_sq_fwd_hit |-> sq_read_past)
  else $error("data read for a load that selected a store on its own page");

  a_no_forward_from_other_page :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_lq_upd_valid && o_lq_upd_fwd_valid |-> i_sq_fwd_hit && sq_page_match)
  else $error("forward from a store on another page");

  a_replay_on_refused_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_lq_upd_valid && o_lq_upd_outcome == LD_REPLAY && o_lq_upd_wait == WAIT_NONE
      |-> o_data_rd_valid && !i_data_rd_grant)
  else $error("replay without a refused data read");

  a_page_replay_on_other_page :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_lq_upd_valid && o_lq_upd_outcome == LD_REPLAY && o_lq_upd_wait == WAIT_SQ_DRAIN
      |-> i_sq_fwd_hit && !sq_page_match && !sq_read_past &&
      o_lq_upd_wait_sq_ptr == i_sq_fwd_sq_ptr)
  else $error("page replay without a selected store on another page");

  a_done_has_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_lq_upd_valid && o_lq_upd_outcome == LD_DONE
      |-> o_lq_upd_fwd_valid || (o_data_rd_valid && i_data_rd_grant))
  else $error("done load with neither forward nor granted read");

  a_killed_e2_unseen :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) e2_kill |=> !o_wakeup_valid)
  else $error("flushed E2 load woke its destination");

  a_killed_e3_unseen :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      e3_kill |=> !o_data_valid && !o_cmpl_valid)
  else $error("flushed E3 load delivered or completed");

  a_wakeup_after_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      e2_live && o_lq_upd_outcome == LD_DONE |=> o_wakeup_valid && !o_cancel)
  else $error("done load without a clean wakeup at E3");

  a_cancel_after_not_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      e2_live && o_lq_upd_outcome != LD_DONE |=> o_wakeup_valid && o_cancel)
  else $error("unfinished load not cancelled at E3");

  a_barrier_sleeps_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_lq_upd_valid && o_lq_upd_wait == WAIT_BARRIER
      |-> !o_data_rd_valid && !o_csb_search_valid && !o_lq_upd_fwd_valid)
  else $error("load behind a barrier read memory or forwarded");

  a_no_delivery_behind_barrier :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_data_valid |-> !(i_sq_barrier_valid && sq_before_snapshot(
      i_sq_barrier_ptr, e4_snapshot_r
  )))
  else $error("load delivered behind a pending barrier");

  a_data_after_wakeup :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_wakeup_valid && !o_cancel && !e3_kill |=> o_data_valid)
  else $error("uncancelled wakeup not followed by data");

  a_cancel_with_wakeup :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_cancel |-> o_wakeup_valid)
  else $error("cancel without wakeup");

  a_data_with_completion :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_data_valid |-> o_cmpl_valid && !o_cmpl_exc)
  else $error("load data without a clean completion");

  a_exc_cause :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_cmpl_valid && o_cmpl_exc
      |-> o_cmpl_cause inside {EXC_LOAD_MISALIGNED, EXC_LOAD_PAGE, EXC_LOAD_ACCESS, EXC_LOAD_GUEST})
  else $error("load completion with a non-load cause");

endmodule
