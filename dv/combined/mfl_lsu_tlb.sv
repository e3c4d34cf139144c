// Testbench top joining the load-store unit to one translation block, with the ring closed on itself.
module mfl_lsu_tlb
  import mfl_pkg::*;
  import mfl_tlb_pkg::*;
#(
    localparam int LOAD_PIPES = BUILD_CFG.load_pipes,
    localparam int LQ_ENTRIES = BUILD_CFG.lq_entries,
    localparam int SQ_ENTRIES = BUILD_CFG.sq_entries,
    localparam int MSHRS = BUILD_CFG.mshrs,
    localparam int WB_BUFFERS = BUILD_CFG.wb_buffers,
    localparam int ROB_ID_W = ROB_ID_W_DEFAULT,
    localparam int PREG_W = PREG_W_DEFAULT,
    localparam int LQ_IDX_W = $clog2(LQ_ENTRIES),
    localparam int SQ_IDX_W = $clog2(SQ_ENTRIES),
    localparam int LQ_CNT_W = $clog2(LQ_ENTRIES + 1),
    localparam int SQ_CNT_W = $clog2(SQ_ENTRIES + 1),
    localparam int TLB_PORTS = LOAD_PIPES + 1,
    localparam int L2_SOURCE_W = (MSHRS > WB_BUFFERS) ? $clog2(MSHRS) : $clog2(WB_BUFFERS)
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_ring_rst_n,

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
    output logic [L2_SOURCE_W-1:0] o_l2e_source,

    // FETCH PORT
    input  logic                 i_fetch_req_valid,
    input  logic [TLB_VPN_W-1:0] i_fetch_req_vpn,
    output logic                 o_fetch_resp_hit,
    output logic [TLB_PPN_W-1:0] o_fetch_resp_ppn,
    output logic                 o_fetch_resp_page_fault,
    output logic                 o_fetch_resp_access_fault,
    output logic                 o_fetch_resp_guest_fault,
    output logic [TLB_GPA_W-1:0] o_fetch_resp_gpa,
    output logic                 o_fetch_resp_gpa_implicit,
    output logic                 o_fetch_refill,

    // CONTEXT
    input tlb_priv_e                                          i_priv,
    input logic                                               i_virt,
    input tlb_priv_e                                          i_data_priv,
    input logic                                               i_data_virt,
    input logic      [       TLB_XLEN-1:0]                    i_satp,
    input logic      [       TLB_XLEN-1:0]                    i_vsatp,
    input logic      [       TLB_XLEN-1:0]                    i_hgatp,
    input logic                                               i_mstatus_sum,
    input logic                                               i_mstatus_mxr,
    input logic                                               i_vsstatus_sum,
    input logic                                               i_vsstatus_mxr,
    input logic      [TLB_PMP_ENTRIES-1:0][              7:0] i_pmpcfg,
    input logic      [TLB_PMP_ENTRIES-1:0][TLB_PMPADDR_W-1:0] i_pmpaddr,

    // FENCES
    input  logic                             i_fence_valid,
    output logic                             o_fence_ready,
    input  tlb_fence_kind_e                  i_fence_kind,
    input  logic                             i_fence_addr_valid,
    input  logic            [  TLB_XLEN-1:0] i_fence_addr,
    input  logic                             i_fence_asid_valid,
    input  logic            [TLB_ASID_W-1:0] i_fence_asid,
    input  logic                             i_fence_vmid_valid,
    input  logic            [TLB_VMID_W-1:0] i_fence_vmid,
    input  logic                             i_fence_broadcast,
    output logic                             o_fence_done,

    // DRAIN HANDSHAKE
    output logic o_drain_req,
    input  logic i_drain_done,

    // PAGE-TABLE READS
    output logic                     o_pte_req_valid,
    input  logic                     i_pte_req_ready,
    output logic [     TLB_PA_W-1:0] o_pte_req_addr,
    output logic [TLB_PTE_TAG_W-1:0] o_pte_req_tag,
    input  logic                     i_pte_resp_valid,
    input  logic [TLB_PTE_TAG_W-1:0] i_pte_resp_tag,
    input  logic [     TLB_XLEN-1:0] i_pte_resp_data,
    input  logic                     i_pte_resp_error
);

  // DTLB PORTS
  logic          [TLB_PORTS-1:0]            tlb_req_valid;
  logic          [TLB_PORTS-1:0][VPN_W-1:0] tlb_req_vpn;
  logic          [TLB_PORTS-1:0]            tlb_req_store;
  logic          [TLB_PORTS-1:0]            tlb_resp_hit;
  logic          [TLB_PORTS-1:0][PPN_W-1:0] tlb_resp_ppn;
  logic          [TLB_PORTS-1:0]            tlb_resp_page_fault;
  logic          [TLB_PORTS-1:0]            tlb_resp_access_fault;
  logic          [TLB_PORTS-1:0]            tlb_resp_guest_fault;
  logic          [TLB_PORTS-1:0][GPA_W-1:0] tlb_resp_gpa;
  logic          [TLB_PORTS-1:0]            tlb_resp_gpa_implicit;
  logic                                     tlb_refill;

  // RING
  logic                                     ring_valid;
  logic                                     ring_ready;
  tlb_ring_msg_t                            ring_msg;

  mfl_lsu u_lsu (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_alloc_valid(i_alloc_valid),
      .i_alloc_kind(i_alloc_kind),
      .i_alloc_rob_id(i_alloc_rob_id),
      .i_alloc_pc(i_alloc_pc),
      .o_alloc_lq_idx(o_alloc_lq_idx),
      .o_alloc_sq_idx(o_alloc_sq_idx),
      .o_lq_free(o_lq_free),
      .o_sq_free(o_sq_free),
      .o_lq_hold(o_lq_hold),
      .i_ld_issue_valid(i_ld_issue_valid),
      .o_ld_issue_ready(o_ld_issue_ready),
      .i_ld_issue_lq_idx(i_ld_issue_lq_idx),
      .i_ld_issue_rob_id(i_ld_issue_rob_id),
      .i_ld_issue_base(i_ld_issue_base),
      .i_ld_issue_imm(i_ld_issue_imm),
      .i_ld_issue_size(i_ld_issue_size),
      .i_ld_issue_ext(i_ld_issue_ext),
      .i_ld_issue_dest(i_ld_issue_dest),
      .o_ld_wakeup_valid(o_ld_wakeup_valid),
      .o_ld_wakeup_dest(o_ld_wakeup_dest),
      .o_ld_cancel(o_ld_cancel),
      .o_ld_data_valid(o_ld_data_valid),
      .o_ld_data_dest(o_ld_data_dest),
      .o_ld_data(o_ld_data),
      .o_ld_cmpl_valid(o_ld_cmpl_valid),
      .o_ld_cmpl_rob_id(o_ld_cmpl_rob_id),
      .o_ld_cmpl_exc(o_ld_cmpl_exc),
      .o_ld_cmpl_cause(o_ld_cmpl_cause),
      .o_ld_cmpl_tval(o_ld_cmpl_tval),
      .o_ld_cmpl_htval(o_ld_cmpl_htval),
      .i_sta_issue_valid(i_sta_issue_valid),
      .o_sta_issue_ready(o_sta_issue_ready),
      .i_sta_issue_sq_idx(i_sta_issue_sq_idx),
      .i_sta_issue_rob_id(i_sta_issue_rob_id),
      .i_sta_issue_base(i_sta_issue_base),
      .i_sta_issue_imm(i_sta_issue_imm),
      .i_sta_issue_size(i_sta_issue_size),
      .i_sta_issue_amo_func(i_sta_issue_amo_func),
      .i_sta_issue_dest(i_sta_issue_dest),
      .i_std_issue_valid(i_std_issue_valid),
      .o_std_issue_ready(o_std_issue_ready),
      .i_std_issue_sq_idx(i_std_issue_sq_idx),
      .i_std_issue_rob_id(i_std_issue_rob_id),
      .i_std_issue_data(i_std_issue_data),
      .o_sta_cmpl_valid(o_sta_cmpl_valid),
      .o_sta_cmpl_rob_id(o_sta_cmpl_rob_id),
      .o_sta_cmpl_exc(o_sta_cmpl_exc),
      .o_sta_cmpl_cause(o_sta_cmpl_cause),
      .o_sta_cmpl_tval(o_sta_cmpl_tval),
      .o_sta_cmpl_htval(o_sta_cmpl_htval),
      .o_std_cmpl_valid(o_std_cmpl_valid),
      .o_std_cmpl_rob_id(o_std_cmpl_rob_id),
      .o_seq_cmpl_valid(o_seq_cmpl_valid),
      .o_seq_cmpl_rob_id(o_seq_cmpl_rob_id),
      .o_seq_cmpl_exc(o_seq_cmpl_exc),
      .o_seq_cmpl_cause(o_seq_cmpl_cause),
      .o_seq_cmpl_tval(o_seq_cmpl_tval),
      .o_seq_cmpl_htval(o_seq_cmpl_htval),
      .o_seq_perform_valid(o_seq_perform_valid),
      .o_seq_perform_rob_id(o_seq_perform_rob_id),
      .o_order_flush_valid(o_order_flush_valid),
      .o_order_flush_rob_id(o_order_flush_rob_id),
      .i_retire_valid(i_retire_valid),
      .i_retire_kind(i_retire_kind),
      .i_retire_rob_id(i_retire_rob_id),
      .i_flush_valid(i_flush_valid),
      .i_flush_rob_id(i_flush_rob_id),
      .i_rob_head_valid(i_rob_head_valid),
      .i_rob_head_rob_id(i_rob_head_rob_id),
      .o_tlb_req_valid(tlb_req_valid),
      .o_tlb_req_vpn(tlb_req_vpn),
      .o_tlb_req_store(tlb_req_store),
      .i_tlb_resp_hit(tlb_resp_hit),
      .i_tlb_resp_ppn(tlb_resp_ppn),
      .i_tlb_resp_page_fault(tlb_resp_page_fault),
      .i_tlb_resp_access_fault(tlb_resp_access_fault),
      .i_tlb_resp_guest_fault(tlb_resp_guest_fault),
      .i_tlb_resp_gpa(tlb_resp_gpa),
      .i_tlb_resp_gpa_implicit(tlb_resp_gpa_implicit),
      .i_tlb_refill(tlb_refill),
      .o_l2a_valid(o_l2a_valid),
      .i_l2a_ready(i_l2a_ready),
      .o_l2a_opcode(o_l2a_opcode),
      .o_l2a_addr(o_l2a_addr),
      .o_l2a_source(o_l2a_source),
      .i_l2b_valid(i_l2b_valid),
      .o_l2b_ready(o_l2b_ready),
      .i_l2b_opcode(i_l2b_opcode),
      .i_l2b_addr(i_l2b_addr),
      .o_l2c_valid(o_l2c_valid),
      .i_l2c_ready(i_l2c_ready),
      .o_l2c_opcode(o_l2c_opcode),
      .o_l2c_addr(o_l2c_addr),
      .o_l2c_source(o_l2c_source),
      .o_l2c_beat(o_l2c_beat),
      .o_l2c_data(o_l2c_data),
      .i_l2d_valid(i_l2d_valid),
      .i_l2d_opcode(i_l2d_opcode),
      .i_l2d_param(i_l2d_param),
      .i_l2d_source(i_l2d_source),
      .i_l2d_beat(i_l2d_beat),
      .i_l2d_data(i_l2d_data),
      .o_l2e_valid(o_l2e_valid),
      .o_l2e_addr(o_l2e_addr),
      .o_l2e_source(o_l2e_source)
  );

  mfl_tlb #(
      .NODES  (1),
      .NODE_ID(0)
  ) u_tlb (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_ring_rst_n(i_ring_rst_n),
      .i_data_req_valid(tlb_req_valid),
      .i_data_req_vpn(tlb_req_vpn),
      .i_data_req_store(tlb_req_store),
      .o_data_resp_hit(tlb_resp_hit),
      .o_data_resp_ppn(tlb_resp_ppn),
      .o_data_resp_page_fault(tlb_resp_page_fault),
      .o_data_resp_access_fault(tlb_resp_access_fault),
      .o_data_resp_guest_fault(tlb_resp_guest_fault),
      .o_data_resp_gpa(tlb_resp_gpa),
      .o_data_resp_gpa_implicit(tlb_resp_gpa_implicit),
      .o_data_refill(tlb_refill),
      .i_fetch_req_valid(i_fetch_req_valid),
      .i_fetch_req_vpn(i_fetch_req_vpn),
      .o_fetch_resp_hit(o_fetch_resp_hit),
      .o_fetch_resp_ppn(o_fetch_resp_ppn),
      .o_fetch_resp_page_fault(o_fetch_resp_page_fault),
      .o_fetch_resp_access_fault(o_fetch_resp_access_fault),
      .o_fetch_resp_guest_fault(o_fetch_resp_guest_fault),
      .o_fetch_resp_gpa(o_fetch_resp_gpa),
      .o_fetch_resp_gpa_implicit(o_fetch_resp_gpa_implicit),
      .o_fetch_refill(o_fetch_refill),
      .i_priv(i_priv),
      .i_virt(i_virt),
      .i_data_priv(i_data_priv),
      .i_data_virt(i_data_virt),
      .i_satp(i_satp),
      .i_vsatp(i_vsatp),
      .i_hgatp(i_hgatp),
      .i_mstatus_sum(i_mstatus_sum),
      .i_mstatus_mxr(i_mstatus_mxr),
      .i_vsstatus_sum(i_vsstatus_sum),
      .i_vsstatus_mxr(i_vsstatus_mxr),
      .i_pmpcfg(i_pmpcfg),
      .i_pmpaddr(i_pmpaddr),
      .i_fence_valid(i_fence_valid),
      .o_fence_ready(o_fence_ready),
      .i_fence_kind(i_fence_kind),
      .i_fence_addr_valid(i_fence_addr_valid),
      .i_fence_addr(i_fence_addr),
      .i_fence_asid_valid(i_fence_asid_valid),
      .i_fence_asid(i_fence_asid),
      .i_fence_vmid_valid(i_fence_vmid_valid),
      .i_fence_vmid(i_fence_vmid),
      .i_fence_broadcast(i_fence_broadcast),
      .o_fence_done(o_fence_done),
      .o_drain_req(o_drain_req),
      .i_drain_done(i_drain_done),
      .i_ring_valid(ring_valid),
      .o_ring_ready(ring_ready),
      .i_ring_msg(ring_msg),
      .o_ring_valid(ring_valid),
      .i_ring_ready(ring_ready),
      .o_ring_msg(ring_msg),
      .o_pte_req_valid(o_pte_req_valid),
      .i_pte_req_ready(i_pte_req_ready),
      .o_pte_req_addr(o_pte_req_addr),
      .o_pte_req_tag(o_pte_req_tag),
      .i_pte_resp_valid(i_pte_resp_valid),
      .i_pte_resp_tag(i_pte_resp_tag),
      .i_pte_resp_data(i_pte_resp_data),
      .i_pte_resp_error(i_pte_resp_error)
  );

  // The translation block has one data port per LSU pipe, store pipe last
  if (TLB_BUILD_CFG.data_ports != TLB_PORTS) begin : g_port_count
    $error(
        "mfl_lsu_tlb: %0d DTLB ports against %0d data ports", TLB_PORTS, TLB_BUILD_CFG.data_ports
    );
  end

endmodule
