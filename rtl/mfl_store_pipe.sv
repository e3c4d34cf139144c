// Store-address pipe and store-data write port.
module mfl_store_pipe
  import mfl_pkg::*;
#(
    parameter  int SQ_ENTRIES = mfl_pkg::BUILD_CFG.sq_entries,
    parameter  int LQ_ENTRIES = mfl_pkg::BUILD_CFG.lq_entries,
    parameter  int ROB_ID_W   = mfl_pkg::ROB_ID_W_DEFAULT,
    parameter  int PREG_W     = mfl_pkg::PREG_W_DEFAULT,
    localparam int SQ_IDX_W   = $clog2(SQ_ENTRIES),
    localparam int LQ_IDX_W   = $clog2(LQ_ENTRIES),
    localparam int SQ_PTR_W   = SQ_IDX_W + 1,
    localparam int LQ_PTR_W   = LQ_IDX_W + 1
) (
    input logic i_clk,
    input logic i_rst_n,

    // STA ISSUE AND REPLAY
    input logic                     i_sta_issue_valid,
    input logic      [SQ_IDX_W-1:0] i_sta_issue_sq_idx,
    input logic      [ROB_ID_W-1:0] i_sta_issue_rob_id,
    input logic      [    XLEN-1:0] i_sta_issue_base,
    input logic      [   IMM_W-1:0] i_sta_issue_imm,
    input mem_size_e                i_sta_issue_size,
    input amo_func_e                i_sta_issue_amo_func,
    input logic      [  PREG_W-1:0] i_sta_issue_dest,
    input uop_kind_e                i_sq_sta_issue_kind,
    input logic                     i_replay_valid,
    input logic      [SQ_IDX_W-1:0] i_replay_idx,
    input uop_kind_e                i_replay_kind,
    input logic      [    VA_W-1:0] i_replay_va,
    input mem_size_e                i_replay_size,
    input logic      [ROB_ID_W-1:0] i_replay_rob_id,
    input amo_func_e                i_replay_amo_func,
    input logic      [  PREG_W-1:0] i_replay_dest,

    // STD ISSUE
    input  logic                i_std_issue_valid,
    output logic                o_std_issue_ready,
    input  logic [SQ_IDX_W-1:0] i_std_issue_sq_idx,
    input  logic [ROB_ID_W-1:0] i_std_issue_rob_id,
    input  logic [    XLEN-1:0] i_std_issue_data,

    // FLUSH
    input logic                i_flush_valid,
    input logic [ROB_ID_W-1:0] i_flush_rob_id,

    // DTLB
    output logic             o_tlb_req_valid,
    output logic [VPN_W-1:0] o_tlb_req_vpn,
    output logic             o_tlb_req_store,
    input  logic             i_tlb_resp_hit,
    input  logic [PPN_W-1:0] i_tlb_resp_ppn,
    input  logic             i_tlb_resp_page_fault,
    input  logic             i_tlb_resp_access_fault,
    input  logic             i_tlb_resp_guest_fault,
    input  logic [GPA_W-1:0] i_tlb_resp_gpa,
    input  logic             i_tlb_resp_gpa_implicit,

    // SQ ADDRESS WRITE
    output logic                           o_sq_sta_valid,
    output logic        [    SQ_IDX_W-1:0] o_sq_sta_idx,
    output sta_status_e                    o_sq_sta_status,
    output exc_cause_e                     o_sq_sta_cause,
    output logic        [        VA_W-1:0] o_sq_sta_va,
    output mem_size_e                      o_sq_sta_size,
    output logic        [DWORD_ADDR_W-1:0] o_sq_sta_dword,
    output logic        [ DWORD_BYTES-1:0] o_sq_sta_mask,
    output amo_func_e                      o_sq_sta_amo_func,
    output logic        [      PREG_W-1:0] o_sq_sta_dest,
    input  logic        [    LQ_PTR_W-1:0] i_sq_sta_lq_ptr,
    input  logic        [    SQ_PTR_W-1:0] i_sq_sta_ptr,
    input  logic        [  SSIT_IDX_W-1:0] i_sq_sta_ssit_idx,

    // SQ DATA WRITE
    output logic                o_sq_std_valid,
    output logic [SQ_IDX_W-1:0] o_sq_std_idx,
    output logic [    XLEN-1:0] o_sq_std_data,

    // LQ VIOLATION SEARCH
    output logic                    o_lq_search_valid,
    output logic [DWORD_ADDR_W-1:0] o_lq_search_dword,
    output logic [ DWORD_BYTES-1:0] o_lq_search_mask,
    output logic [    SQ_PTR_W-1:0] o_lq_search_sq_ptr,
    output logic [    LQ_PTR_W-1:0] o_lq_search_lq_ptr,
    output logic [    ROB_ID_W-1:0] o_lq_search_rob_id,
    output logic [  SSIT_IDX_W-1:0] o_lq_search_ssit_idx,

    // COMPLETION
    output logic                      o_sta_cmpl_valid,
    output logic       [ROB_ID_W-1:0] o_sta_cmpl_rob_id,
    output logic                      o_sta_cmpl_exc,
    output exc_cause_e                o_sta_cmpl_cause,
    output logic       [    VA_W-1:0] o_sta_cmpl_tval,
    output logic       [ HTVAL_W-1:0] o_sta_cmpl_htval,
    output logic                      o_std_cmpl_valid,
    output logic       [ROB_ID_W-1:0] o_std_cmpl_rob_id,

    // GUEST-PAGE FAULT OF AN LR, SC OR AMO
    output logic                o_seq_guest_valid,
    output logic [ROB_ID_W-1:0] o_seq_guest_rob_id,
    output logic [ HTVAL_W-1:0] o_seq_guest_htval
);

  localparam int ROB_IDX_W = ROB_ID_W - 1;
  localparam logic [SQ_IDX_W:0] SQ_DEPTH = (SQ_IDX_W + 1)'(SQ_ENTRIES);

  // ROB AGE
  function automatic logic rob_older(input logic [ROB_ID_W-1:0] a, input logic [ROB_ID_W-1:0] b);
    if (a[ROB_ID_W-1] == b[ROB_ID_W-1]) begin
      return a[ROB_IDX_W-1:0] < b[ROB_IDX_W-1:0];
    end
    return a[ROB_IDX_W-1:0] > b[ROB_IDX_W-1:0];
  endfunction

  function automatic logic flushed(input logic [ROB_ID_W-1:0] rob_id, input logic flush_valid,
                                   input logic [ROB_ID_W-1:0] flush_rob_id);
    return flush_valid && !rob_older(rob_id, flush_rob_id);
  endfunction

  // S0 ENTRY AND AGU
  logic                     s0_valid;
  logic                     s0_kill;
  logic      [SQ_IDX_W-1:0] s0_sq_idx;
  uop_kind_e                s0_kind;
  logic      [ROB_ID_W-1:0] s0_rob_id;
  logic      [    VA_W-1:0] s0_va;
  mem_size_e                s0_size;
  amo_func_e                s0_amo_func;
  logic      [  PREG_W-1:0] s0_dest;

  assign s0_valid = i_sta_issue_valid || i_replay_valid;

  always_comb begin
    if (i_replay_valid) begin
      s0_sq_idx   = i_replay_idx;
      s0_kind     = i_replay_kind;
      s0_rob_id   = i_replay_rob_id;
      s0_va       = i_replay_va;
      s0_size     = i_replay_size;
      s0_amo_func = i_replay_amo_func;
      s0_dest     = i_replay_dest;
    end else begin
      s0_sq_idx = i_sta_issue_sq_idx;
      s0_kind = i_sq_sta_issue_kind;
      s0_rob_id = i_sta_issue_rob_id;
      s0_va = i_sta_issue_base + {{(XLEN - IMM_W) {i_sta_issue_imm[IMM_W-1]}}, i_sta_issue_imm};
      s0_size = i_sta_issue_size;
      s0_amo_func = i_sta_issue_amo_func;
      s0_dest = i_sta_issue_dest;
    end
  end

  assign s0_kill = flushed(s0_rob_id, i_flush_valid, i_flush_rob_id);

  // S1 DTLB REQUEST
  logic                     s1_valid_r;
  logic                     s1_kill;
  logic      [SQ_IDX_W-1:0] s1_sq_idx_r;
  uop_kind_e                s1_kind_r;
  logic      [ROB_ID_W-1:0] s1_rob_id_r;
  logic      [    VA_W-1:0] s1_va_r;
  mem_size_e                s1_size_r;
  amo_func_e                s1_amo_func_r;
  logic      [  PREG_W-1:0] s1_dest_r;
  logic                     s1_misaligned_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
    end else begin
      s1_valid_r <= s0_valid && !s0_kill;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s0_valid) begin
      s1_sq_idx_r     <= s0_sq_idx;
      s1_kind_r       <= s0_kind;
      s1_rob_id_r     <= s0_rob_id;
      s1_va_r         <= s0_va;
      s1_size_r       <= s0_size;
      s1_amo_func_r   <= s0_amo_func;
      s1_dest_r       <= s0_dest;
      s1_misaligned_r <= misaligned(s0_va[DWORD_OFFSET_W-1:0], s0_size);
    end
  end

  // The request is not withdrawn for an STA that a flush removes in S1, which
  // keeps the flush input off the DTLB port. The DTLB's answer is then unused.
  assign s1_kill         = flushed(s1_rob_id_r, i_flush_valid, i_flush_rob_id);
  assign o_tlb_req_valid = s1_valid_r && !s1_misaligned_r;
  assign o_tlb_req_vpn   = s1_va_r[VA_W-1:PAGE_OFFSET_W];
  assign o_tlb_req_store = s1_kind_r != UOP_LR;

  // S2 DTLB RESPONSE AND SQ ADDRESS WRITE
  logic                       s2_valid_r;
  logic                       s2_kill;
  logic        [SQ_IDX_W-1:0] s2_sq_idx_r;
  uop_kind_e                  s2_kind_r;
  logic        [ROB_ID_W-1:0] s2_rob_id_r;
  logic        [    VA_W-1:0] s2_va_r;
  mem_size_e                  s2_size_r;
  amo_func_e                  s2_amo_func_r;
  logic        [  PREG_W-1:0] s2_dest_r;
  logic                       s2_misaligned_r;
  logic                       s2_seq;
  sta_status_e                s2_status;
  exc_cause_e                 s2_cause;
  logic        [ HTVAL_W-1:0] s2_gpa_word;
  logic        [ HTVAL_W-1:0] s2_htval;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_valid_r <= 1'b0;
    end else begin
      s2_valid_r <= s1_valid_r && !s1_kill;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s1_valid_r) begin
      s2_sq_idx_r     <= s1_sq_idx_r;
      s2_kind_r       <= s1_kind_r;
      s2_rob_id_r     <= s1_rob_id_r;
      s2_va_r         <= s1_va_r;
      s2_size_r       <= s1_size_r;
      s2_amo_func_r   <= s1_amo_func_r;
      s2_dest_r       <= s1_dest_r;
      s2_misaligned_r <= s1_misaligned_r;
    end
  end

  // A misaligned STA made no DTLB request, so the response lines are ignored.
  always_comb begin
    s2_status = STA_OK;
    s2_cause  = EXC_STORE_MISALIGNED;
    if (s2_misaligned_r) begin
      s2_status = STA_FAULT;
    end else if (i_tlb_resp_page_fault) begin
      s2_status = STA_FAULT;
      s2_cause  = EXC_STORE_PAGE;
    end else if (i_tlb_resp_guest_fault) begin
      s2_status = STA_FAULT;
      s2_cause  = EXC_STORE_GUEST;
    end else if (i_tlb_resp_access_fault) begin
      s2_status = STA_FAULT;
      s2_cause  = EXC_STORE_ACCESS;
    end else if (!i_tlb_resp_hit) begin
      s2_status = STA_TLB_MISS;
    end
  end

  // A fault on the accessed page gives its page address, and the offset comes
  // from the VA. A fault on a PTE read gives the PTE's full address.
  assign s2_gpa_word = i_tlb_resp_gpa_implicit ? i_tlb_resp_gpa[GPA_W-1:2] :
      {i_tlb_resp_gpa[GPA_W-1:PAGE_OFFSET_W], s2_va_r[PAGE_OFFSET_W-1:2]};
  assign s2_htval = (s2_status == STA_FAULT && s2_cause == EXC_STORE_GUEST) ? s2_gpa_word : '0;

  assign s2_kill = flushed(s2_rob_id_r, i_flush_valid, i_flush_rob_id);
  assign s2_seq = is_seq_kind(s2_kind_r);
  // The SQ write is not withdrawn for an STA that a flush removes in S2, which
  // keeps the flush input off the SQ's same-cycle bypass into the E1 select.
  // The flush frees the entry at the same edge, and every load that could
  // select the store is younger and removed by the same flush.
  assign o_sq_sta_valid = s2_valid_r;
  assign o_sq_sta_idx = s2_sq_idx_r;
  assign o_sq_sta_status = s2_status;
  assign o_sq_sta_cause = s2_cause;
  assign o_sq_sta_va = s2_va_r;
  assign o_sq_sta_size = s2_size_r;
  assign o_sq_sta_amo_func = s2_amo_func_r;
  assign o_sq_sta_dest = s2_dest_r;
  assign o_sq_sta_dword = {i_tlb_resp_ppn, s2_va_r[PAGE_OFFSET_W-1:DWORD_OFFSET_W]};
  assign o_sq_sta_mask = byte_mask(s2_va_r[DWORD_OFFSET_W-1:0], s2_size_r);

  // The sequencer reports an atomic's fault at the ROB head, and keeps the
  // htval value of the oldest one only.
  assign o_seq_guest_valid  = s2_valid_r && !s2_kill && s2_seq && s2_status == STA_FAULT &&
      s2_cause == EXC_STORE_GUEST;
  assign o_seq_guest_rob_id = s2_rob_id_r;
  assign o_seq_guest_htval = s2_htval;

  // S3 LQ VIOLATION SEARCH
  // An LR, SC or AMO leaves the pipe after its SQ write. It searches no loads
  // and completes through the sequencer.
  logic                           s3_valid_r;
  logic                           s3_kill;
  sta_status_e                    s3_status_r;
  exc_cause_e                     s3_cause_r;
  logic        [     HTVAL_W-1:0] s3_htval_r;
  logic        [    ROB_ID_W-1:0] s3_rob_id_r;
  logic        [        VA_W-1:0] s3_va_r;
  logic        [DWORD_ADDR_W-1:0] s3_dword_r;
  logic        [ DWORD_BYTES-1:0] s3_mask_r;
  logic        [    SQ_PTR_W-1:0] s3_sq_ptr_r;
  logic        [    LQ_PTR_W-1:0] s3_lq_ptr_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s3_valid_r <= 1'b0;
    end else begin
      s3_valid_r <= s2_valid_r && !s2_kill && !s2_seq;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s2_valid_r) begin
      s3_status_r          <= s2_status;
      s3_cause_r           <= s2_cause;
      s3_htval_r           <= s2_htval;
      s3_rob_id_r          <= s2_rob_id_r;
      s3_va_r              <= s2_va_r;
      s3_dword_r           <= o_sq_sta_dword;
      s3_mask_r            <= o_sq_sta_mask;
      s3_sq_ptr_r          <= i_sq_sta_ptr;
      s3_lq_ptr_r          <= i_sq_sta_lq_ptr;
      o_lq_search_ssit_idx <= i_sq_sta_ssit_idx;
    end
  end

  assign s3_kill            = flushed(s3_rob_id_r, i_flush_valid, i_flush_rob_id);
  assign o_lq_search_valid  = s3_valid_r && !s3_kill && (s3_status_r == STA_OK);
  assign o_lq_search_dword  = s3_dword_r;
  assign o_lq_search_mask   = s3_mask_r;
  assign o_lq_search_sq_ptr = s3_sq_ptr_r;
  assign o_lq_search_lq_ptr = s3_lq_ptr_r;
  assign o_lq_search_rob_id = s3_rob_id_r;

  // S4 COMPLETION
  // A DTLB miss completes nothing here. The STA sleeps in the SQ and completes
  // when its replay passes S4.
  logic                      s4_cmpl_valid_r;
  logic       [ROB_ID_W-1:0] s4_rob_id_r;
  logic                      s4_exc_r;
  exc_cause_e                s4_cause_r;
  logic       [    VA_W-1:0] s4_tval_r;
  logic       [ HTVAL_W-1:0] s4_htval_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s4_cmpl_valid_r <= 1'b0;
    end else begin
      s4_cmpl_valid_r <= s3_valid_r && !s3_kill && (s3_status_r != STA_TLB_MISS);
    end
  end

  always_ff @(posedge i_clk) begin
    if (s3_valid_r) begin
      s4_rob_id_r <= s3_rob_id_r;
      s4_exc_r    <= s3_status_r == STA_FAULT;
      s4_cause_r  <= s3_cause_r;
      s4_tval_r   <= s3_va_r;
      s4_htval_r  <= s3_htval_r;
    end
  end

  assign o_sta_cmpl_valid  = s4_cmpl_valid_r;
  assign o_sta_cmpl_rob_id = s4_rob_id_r;
  assign o_sta_cmpl_exc    = s4_exc_r;
  assign o_sta_cmpl_cause  = s4_cause_r;
  assign o_sta_cmpl_tval   = s4_tval_r;
  assign o_sta_cmpl_htval  = s4_htval_r;

  // STD PORT
  // Nothing claims the STD port yet, so its ready is set by reset and stays high.
  logic                std_issue_ready_r;
  logic                std_kill;
  logic                std_cmpl_valid_r;
  logic [ROB_ID_W-1:0] std_cmpl_rob_id_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      std_issue_ready_r <= 1'b1;
    end
  end

  assign o_std_issue_ready = std_issue_ready_r;
  assign std_kill          = flushed(i_std_issue_rob_id, i_flush_valid, i_flush_rob_id);
  assign o_sq_std_valid    = i_std_issue_valid && !std_kill;
  assign o_sq_std_idx      = i_std_issue_sq_idx;
  assign o_sq_std_data     = i_std_issue_data;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      std_cmpl_valid_r <= 1'b0;
    end else begin
      std_cmpl_valid_r <= o_sq_std_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (o_sq_std_valid) begin
      std_cmpl_rob_id_r <= i_std_issue_rob_id;
    end
  end

  assign o_std_cmpl_valid  = std_cmpl_valid_r;
  assign o_std_cmpl_rob_id = std_cmpl_rob_id_r;

  // ASSERTIONS
  logic replay_misaligned;
  logic sta_write_ok;
  logic sta_write_done;

  assign replay_misaligned = misaligned(i_replay_va[DWORD_OFFSET_W-1:0], i_replay_size);
  assign sta_write_ok = o_sq_sta_valid && (o_sq_sta_status == STA_OK);
  assign sta_write_done = o_sq_sta_valid && (o_sq_sta_status != STA_TLB_MISS);

  a_issue_replay_exclusive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_sta_issue_valid && i_replay_valid));

  a_issue_idx_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_sta_issue_valid |-> {1'b0, i_sta_issue_sq_idx} < SQ_DEPTH);

  a_replay_idx_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_replay_valid |-> {1'b0, i_replay_idx} < SQ_DEPTH);

  a_std_idx_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_std_issue_valid |-> {1'b0, i_std_issue_sq_idx} < SQ_DEPTH);

  a_replay_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_replay_valid |-> !replay_misaligned);

  a_tlb_req_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_tlb_req_valid |-> !s1_misaligned_r);

  a_tlb_resp_used :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_tlb_req_valid && !s1_kill |=> o_sq_sta_valid);

  a_issue_kind_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_sta_issue_valid |-> i_sq_sta_issue_kind inside {UOP_STA, UOP_LR, UOP_SC, UOP_AMO});

  a_replay_kind_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_replay_valid |-> i_replay_kind inside {UOP_STA, UOP_LR, UOP_SC, UOP_AMO});

  a_sq_lookup_matches :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_sq_sta_valid |-> i_sq_sta_ptr[SQ_IDX_W-1:0] == o_sq_sta_idx);

  a_search_follows_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      sta_write_ok && !s2_seq && !s2_kill |=> o_lq_search_valid || s3_kill);

  a_sequencer_kind_silent :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_sq_sta_valid && s2_seq |=> !o_lq_search_valid ##1 !o_sta_cmpl_valid);

  a_search_only_ok :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !sta_write_ok |=> !o_lq_search_valid);

  a_cmpl_follows_s3 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s3_valid_r && !s3_kill && s3_status_r != STA_TLB_MISS |=> o_sta_cmpl_valid);

  a_cmpl_not_on_miss :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !sta_write_done |=> ##1 !o_sta_cmpl_valid);

  a_cmpl_cause_store :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_sta_cmpl_valid && o_sta_cmpl_exc |->
      o_sta_cmpl_cause inside {EXC_STORE_MISALIGNED, EXC_STORE_ACCESS, EXC_STORE_PAGE, EXC_STORE_GUEST});

  a_std_ready_high :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_std_issue_ready);

  a_std_cmpl_follows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_sq_std_valid |=> o_std_cmpl_valid);

  a_std_cmpl_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_sq_std_valid |=> !o_std_cmpl_valid);

endmodule
