// Address translation block of one core: L1 TLBs per port, shared L2 TLB, walker and shootdown ring stop.
module mfl_tlb
  import mfl_tlb_pkg::*;
#(
    parameter  int       NODES      = 1,
    parameter  int       NODE_ID    = 0,
    localparam tlb_cfg_t CFG        = TLB_BUILD_CFG,
    localparam int       DATA_PORTS = CFG.data_ports
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_ring_rst_n,

    // DATA PORTS
    input  logic [DATA_PORTS-1:0]                i_data_req_valid,
    input  logic [DATA_PORTS-1:0][TLB_VPN_W-1:0] i_data_req_vpn,
    input  logic [DATA_PORTS-1:0]                i_data_req_store,
    output logic [DATA_PORTS-1:0]                o_data_resp_hit,
    output logic [DATA_PORTS-1:0][TLB_PPN_W-1:0] o_data_resp_ppn,
    output logic [DATA_PORTS-1:0]                o_data_resp_page_fault,
    output logic [DATA_PORTS-1:0]                o_data_resp_access_fault,
    output logic [DATA_PORTS-1:0]                o_data_resp_guest_fault,
    output logic [DATA_PORTS-1:0][TLB_GPA_W-1:0] o_data_resp_gpa,
    output logic [DATA_PORTS-1:0]                o_data_resp_gpa_implicit,
    output logic                                 o_data_refill,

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

    // RING
    input  logic          i_ring_valid,
    output logic          o_ring_ready,
    input  tlb_ring_msg_t i_ring_msg,
    output logic          o_ring_valid,
    input  logic          i_ring_ready,
    output tlb_ring_msg_t o_ring_msg,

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

  localparam int PORTS = DATA_PORTS + 1;
  localparam int FETCH_PORT = DATA_PORTS;
  localparam int SATP_MODE_LSB = 60;  // also hgatp
  localparam int SATP_ID_LSB = 44;  // ASID, or VMID in hgatp

  // CONTEXT REGISTERS
  // Every unit sees the context from these flops, and the change pulses come
  // in the first cycle in which they hold the new value.
  tlb_ctx_t      ctx_r;
  tlb_ctx_t      ctx_nxt;
  tlb_pmp_regs_t pmp_r;
  tlb_pmp_regs_t pmp_nxt;
  logic          tag_change;
  logic          walk_change;
  logic          ctx_change_r;
  logic          walk_change_r;  // a field that walk results depend on

  always_comb begin
    ctx_nxt.priv       = i_priv;
    ctx_nxt.virt       = i_virt;
    ctx_nxt.data_priv  = i_data_priv;
    ctx_nxt.data_virt  = i_data_virt;
    ctx_nxt.satp_mode  = i_satp[SATP_MODE_LSB+:4];
    ctx_nxt.satp_asid  = i_satp[SATP_ID_LSB+:TLB_ASID_W];
    ctx_nxt.satp_ppn   = i_satp[TLB_PPN_W-1:0];
    ctx_nxt.vsatp_mode = i_vsatp[SATP_MODE_LSB+:4];
    ctx_nxt.vsatp_asid = i_vsatp[SATP_ID_LSB+:TLB_ASID_W];
    ctx_nxt.vsatp_ppn  = i_vsatp[TLB_PPN_W-1:0];
    ctx_nxt.hgatp_mode = i_hgatp[SATP_MODE_LSB+:4];
    ctx_nxt.hgatp_vmid = i_hgatp[SATP_ID_LSB+:TLB_VMID_W];
    ctx_nxt.hgatp_ppn  = i_hgatp[TLB_PPN_W-1:0];
    ctx_nxt.sum        = i_mstatus_sum;
    ctx_nxt.mxr        = i_mstatus_mxr;
    ctx_nxt.vs_sum     = i_vsstatus_sum;
    ctx_nxt.vs_mxr     = i_vsstatus_mxr;
    pmp_nxt.cfg        = i_pmpcfg;
    pmp_nxt.addr       = i_pmpaddr;
  end

  // Privilege, V, ASID and VMID are held in every miss and fault tag, so
  // only a change of the other fields drops the walks in flight.
  assign tag_change = ctx_nxt.priv != ctx_r.priv || ctx_nxt.virt != ctx_r.virt ||
      ctx_nxt.data_priv != ctx_r.data_priv || ctx_nxt.data_virt != ctx_r.data_virt ||
      ctx_nxt.satp_asid != ctx_r.satp_asid || ctx_nxt.vsatp_asid != ctx_r.vsatp_asid ||
      ctx_nxt.hgatp_vmid != ctx_r.hgatp_vmid;
  assign walk_change = ctx_nxt.satp_mode != ctx_r.satp_mode ||
      ctx_nxt.satp_ppn != ctx_r.satp_ppn || ctx_nxt.vsatp_mode != ctx_r.vsatp_mode ||
      ctx_nxt.vsatp_ppn != ctx_r.vsatp_ppn || ctx_nxt.hgatp_mode != ctx_r.hgatp_mode ||
      ctx_nxt.hgatp_ppn != ctx_r.hgatp_ppn || ctx_nxt.sum != ctx_r.sum ||
      ctx_nxt.mxr != ctx_r.mxr || ctx_nxt.vs_sum != ctx_r.vs_sum ||
      ctx_nxt.vs_mxr != ctx_r.vs_mxr || pmp_nxt != pmp_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ctx_r         <= '0;
      pmp_r         <= '0;
      ctx_change_r  <= 1'b0;
      walk_change_r <= 1'b0;
    end else begin
      ctx_r         <= ctx_nxt;
      pmp_r         <= pmp_nxt;
      ctx_change_r  <= tag_change || walk_change;
      walk_change_r <= walk_change;
    end
  end

  // PORT REQUESTS
  logic [PORTS-1:0]                req_valid;
  logic [PORTS-1:0][TLB_VPN_W-1:0] req_vpn;
  logic [PORTS-1:0]                req_store;
  logic [PORTS-1:0]                resp_hit;
  logic [PORTS-1:0][TLB_PPN_W-1:0] resp_ppn;
  logic [PORTS-1:0]                resp_page_fault;
  logic [PORTS-1:0]                resp_access_fault;
  logic [PORTS-1:0]                resp_guest_fault;
  logic [PORTS-1:0][TLB_GPA_W-1:0] resp_gpa;
  logic [PORTS-1:0]                resp_gpa_implicit;

  assign req_valid                 = {i_fetch_req_valid, i_data_req_valid};
  assign req_vpn                   = {i_fetch_req_vpn, i_data_req_vpn};
  assign req_store                 = {1'b0, i_data_req_store};

  assign o_data_resp_hit           = resp_hit[DATA_PORTS-1:0];
  assign o_data_resp_ppn           = resp_ppn[DATA_PORTS-1:0];
  assign o_data_resp_page_fault    = resp_page_fault[DATA_PORTS-1:0];
  assign o_data_resp_access_fault  = resp_access_fault[DATA_PORTS-1:0];
  assign o_data_resp_guest_fault   = resp_guest_fault[DATA_PORTS-1:0];
  assign o_data_resp_gpa           = resp_gpa[DATA_PORTS-1:0];
  assign o_data_resp_gpa_implicit  = resp_gpa_implicit[DATA_PORTS-1:0];
  assign o_fetch_resp_hit          = resp_hit[FETCH_PORT];
  assign o_fetch_resp_ppn          = resp_ppn[FETCH_PORT];
  assign o_fetch_resp_page_fault   = resp_page_fault[FETCH_PORT];
  assign o_fetch_resp_access_fault = resp_access_fault[FETCH_PORT];
  assign o_fetch_resp_guest_fault  = resp_guest_fault[FETCH_PORT];
  assign o_fetch_resp_gpa          = resp_gpa[FETCH_PORT];
  assign o_fetch_resp_gpa_implicit = resp_gpa_implicit[FETCH_PORT];

  // MISSES, FILLS AND FENCES
  logic           [PORTS-1:0] miss_valid;
  logic           [PORTS-1:0] miss_ready;
  tlb_miss_t      [PORTS-1:0] miss;
  logic                       fill_valid;
  logic           [PORTS-1:0] fill_ports;
  tlb_fill_kind_e             fill_kind;
  tlb_miss_t                  fill_miss;
  tlb_entry_t                 fill_entry;
  tlb_fault_t                 fill_fault;
  logic                       fence_stop;
  logic                       fence_mark;
  logic                       fence_apply;
  tlb_fence_t                 fence;
  logic                       l2_idle;
  logic                       l2_fence_done;

  // L1 TLBS
  for (genvar port = 0; port < PORTS; port++) begin : g_l1
    mfl_tlb_l1 #(
        .ENTRIES(CFG.l1_entries),
        .FETCH  (port == FETCH_PORT)
    ) u_l1 (
        .i_clk              (i_clk),
        .i_rst_n            (i_rst_n),
        .i_req_valid        (req_valid[port]),
        .i_req_vpn          (req_vpn[port]),
        .i_req_store        (req_store[port]),
        .o_resp_hit         (resp_hit[port]),
        .o_resp_ppn         (resp_ppn[port]),
        .o_resp_page_fault  (resp_page_fault[port]),
        .o_resp_access_fault(resp_access_fault[port]),
        .o_resp_guest_fault (resp_guest_fault[port]),
        .o_resp_gpa         (resp_gpa[port]),
        .o_resp_gpa_implicit(resp_gpa_implicit[port]),
        .i_ctx              (ctx_r),
        .i_ctx_change       (ctx_change_r),
        .o_miss_valid       (miss_valid[port]),
        .i_miss_ready       (miss_ready[port]),
        .o_miss             (miss[port]),
        .i_fill_valid       (fill_valid && fill_ports[port]),
        .i_fill_kind        (fill_kind),
        .i_fill_miss        (fill_miss),
        .i_fill_entry       (fill_entry),
        .i_fill_fault       (fill_fault),
        .i_fence_apply      (fence_apply),
        .i_fence            (fence)
    );
  end

  // REFILL PULSES
  logic data_refill_r;
  logic fetch_refill_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      data_refill_r  <= 1'b0;
      fetch_refill_r <= 1'b0;
    end else begin
      data_refill_r  <= fill_valid && |fill_ports[DATA_PORTS-1:0];
      fetch_refill_r <= fill_valid && fill_ports[FETCH_PORT];
    end
  end

  assign o_data_refill  = data_refill_r;
  assign o_fetch_refill = fetch_refill_r;

  // L2 TLB
  // A change that walk results depend on marks every walk and result in the
  // L2, so that none of them is filled after the fault buffers are cleared.

  logic                           walk_valid;
  logic                           walk_ready;
  logic       [TLB_WALK_ID_W-1:0] walk_id;
  tlb_miss_t                      walk_miss;
  logic                           done_valid;
  logic                           done_ready;
  logic       [TLB_WALK_ID_W-1:0] done_id;
  logic                           done_marked;
  tlb_fault_e                     done_fault;
  logic       [    TLB_GPA_W-1:0] done_gpa;
  logic                           done_gpa_implicit;
  tlb_entry_t                     done_entry;

  mfl_tlb_l2 #(
      .PORTS        (PORTS),
      .SETS         (CFG.l2_sets),
      .WAYS         (CFG.l2_ways),
      .SUPER_ENTRIES(CFG.l2_super_entries),
      .WALKS        (CFG.walks)
  ) u_l2 (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_miss_valid       (miss_valid),
      .o_miss_ready       (miss_ready),
      .i_miss             (miss),
      .o_fill_valid       (fill_valid),
      .o_fill_ports       (fill_ports),
      .o_fill_kind        (fill_kind),
      .o_fill_miss        (fill_miss),
      .o_fill_entry       (fill_entry),
      .o_fill_fault       (fill_fault),
      .o_walk_valid       (walk_valid),
      .i_walk_ready       (walk_ready),
      .o_walk_id          (walk_id),
      .o_walk_miss        (walk_miss),
      .i_done_valid       (done_valid),
      .o_done_ready       (done_ready),
      .i_done_id          (done_id),
      .i_done_marked      (done_marked),
      .i_done_fault       (done_fault),
      .i_done_gpa         (done_gpa),
      .i_done_gpa_implicit(done_gpa_implicit),
      .i_done_entry       (done_entry),
      .i_fence_stop       (fence_stop),
      .i_fence_mark       (fence_mark),
      .i_ctx_change       (walk_change_r),
      .o_idle             (l2_idle),
      .i_fence_apply      (fence_apply),
      .i_fence            (fence),
      .o_fence_done       (l2_fence_done)
  );

  // WALKER
  mfl_tlb_walk #(
      .WALKS             (CFG.walks),
      .WALK_CACHE_ENTRIES(CFG.walk_cache_entries),
      .GTLB_ENTRIES      (CFG.gtlb_entries)
  ) u_walk (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_walk_valid       (walk_valid),
      .o_walk_ready       (walk_ready),
      .i_walk_id          (walk_id),
      .i_walk_miss        (walk_miss),
      .o_done_valid       (done_valid),
      .i_done_ready       (done_ready),
      .o_done_id          (done_id),
      .o_done_marked      (done_marked),
      .o_done_fault       (done_fault),
      .o_done_gpa         (done_gpa),
      .o_done_gpa_implicit(done_gpa_implicit),
      .o_done_entry       (done_entry),
      .i_ctx              (ctx_r),
      .i_ctx_change       (walk_change_r),
      .i_pmp              (pmp_r),
      .o_pte_req_valid    (o_pte_req_valid),
      .i_pte_req_ready    (i_pte_req_ready),
      .o_pte_req_addr     (o_pte_req_addr),
      .o_pte_req_tag      (o_pte_req_tag),
      .i_pte_resp_valid   (i_pte_resp_valid),
      .i_pte_resp_tag     (i_pte_resp_tag),
      .i_pte_resp_data    (i_pte_resp_data),
      .i_pte_resp_error   (i_pte_resp_error),
      .i_fence_mark       (fence_mark),
      .i_fence_apply      (fence_apply),
      .i_fence            (fence)
  );

  // SHOOTDOWN SEQUENCER
  logic       bcast_valid;
  logic       bcast_ready;
  tlb_fence_t bcast;
  logic       sync_home;
  logic       inval_valid;
  logic       inval_ready;
  tlb_fence_t inval;
  logic       inval_done;

  mfl_tlb_shoot u_shoot (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_fence_valid     (i_fence_valid),
      .o_fence_ready     (o_fence_ready),
      .i_fence_kind      (i_fence_kind),
      .i_fence_addr_valid(i_fence_addr_valid),
      .i_fence_addr      (i_fence_addr),
      .i_fence_asid_valid(i_fence_asid_valid),
      .i_fence_asid      (i_fence_asid),
      .i_fence_vmid_valid(i_fence_vmid_valid),
      .i_fence_vmid      (i_fence_vmid),
      .i_fence_broadcast (i_fence_broadcast),
      .o_fence_done      (o_fence_done),
      .o_drain_req       (o_drain_req),
      .i_drain_done      (i_drain_done),
      .o_stop            (fence_stop),
      .o_mark            (fence_mark),
      .i_l2_idle         (l2_idle),
      .o_apply           (fence_apply),
      .o_fence           (fence),
      .i_l2_done         (l2_fence_done),
      .o_bcast_valid     (bcast_valid),
      .i_bcast_ready     (bcast_ready),
      .o_bcast           (bcast),
      .i_sync_home       (sync_home),
      .i_inval_valid     (inval_valid),
      .o_inval_ready     (inval_ready),
      .i_inval           (inval),
      .o_inval_done      (inval_done)
  );

  // RING STOP
  mfl_tlb_ring #(
      .NODES  (NODES),
      .NODE_ID(NODE_ID)
  ) u_ring (
      .i_clk        (i_clk),
      .i_ring_rst_n (i_ring_rst_n),
      .i_node_rst_n (i_rst_n),
      .i_ring_valid (i_ring_valid),
      .o_ring_ready (o_ring_ready),
      .i_ring_msg   (i_ring_msg),
      .o_ring_valid (o_ring_valid),
      .i_ring_ready (i_ring_ready),
      .o_ring_msg   (o_ring_msg),
      .i_bcast_valid(bcast_valid),
      .o_bcast_ready(bcast_ready),
      .i_bcast      (bcast),
      .o_sync_home  (sync_home),
      .o_inval_valid(inval_valid),
      .i_inval_ready(inval_ready),
      .o_inval      (inval),
      .i_inval_done (inval_done)
  );

  // ASSERTIONS
  a_quiet_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_pte_req_valid && !o_drain_req);

  a_fill_has_port :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fill_valid |-> |fill_ports);

  a_walk_change_seen :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) walk_change_r |-> ctx_change_r);

  // A reset clears the context flops without a pulse, so the cycle after it
  // is not compared.
  a_context_change_seen :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && (ctx_r != $past(
      ctx_r
  ) || pmp_r != $past(
      pmp_r
  )) |-> ctx_change_r);

endmodule
