// Testbench wrapper joining NODES translation blocks in a ring, every per-node port packed by node.
module mfl_tlb_cluster
  import mfl_tlb_pkg::*;
#(
    parameter  int       NODES      = 1,
    localparam tlb_cfg_t CFG        = TLB_BUILD_CFG,
    localparam int       DATA_PORTS = CFG.data_ports
) (
    input logic             i_clk,
    input logic [NODES-1:0] i_rst_n,
    input logic             i_ring_rst_n,

    // DATA PORTS
    input  logic [NODES-1:0][DATA_PORTS-1:0]                i_data_req_valid,
    input  logic [NODES-1:0][DATA_PORTS-1:0][TLB_VPN_W-1:0] i_data_req_vpn,
    input  logic [NODES-1:0][DATA_PORTS-1:0]                i_data_req_store,
    output logic [NODES-1:0][DATA_PORTS-1:0]                o_data_resp_hit,
    output logic [NODES-1:0][DATA_PORTS-1:0][TLB_PPN_W-1:0] o_data_resp_ppn,
    output logic [NODES-1:0][DATA_PORTS-1:0]                o_data_resp_page_fault,
    output logic [NODES-1:0][DATA_PORTS-1:0]                o_data_resp_access_fault,
    output logic [NODES-1:0][DATA_PORTS-1:0]                o_data_resp_guest_fault,
    output logic [NODES-1:0][DATA_PORTS-1:0][TLB_GPA_W-1:0] o_data_resp_gpa,
    output logic [NODES-1:0][DATA_PORTS-1:0]                o_data_resp_gpa_implicit,
    output logic [NODES-1:0]                                o_data_refill,

    // FETCH PORT
    input  logic [NODES-1:0]                i_fetch_req_valid,
    input  logic [NODES-1:0][TLB_VPN_W-1:0] i_fetch_req_vpn,
    output logic [NODES-1:0]                o_fetch_resp_hit,
    output logic [NODES-1:0][TLB_PPN_W-1:0] o_fetch_resp_ppn,
    output logic [NODES-1:0]                o_fetch_resp_page_fault,
    output logic [NODES-1:0]                o_fetch_resp_access_fault,
    output logic [NODES-1:0]                o_fetch_resp_guest_fault,
    output logic [NODES-1:0][TLB_GPA_W-1:0] o_fetch_resp_gpa,
    output logic [NODES-1:0]                o_fetch_resp_gpa_implicit,
    output logic [NODES-1:0]                o_fetch_refill,

    // CONTEXT
    input logic [NODES-1:0][                1:0]                    i_priv,
    input logic [NODES-1:0]                                         i_virt,
    input logic [NODES-1:0][                1:0]                    i_data_priv,
    input logic [NODES-1:0]                                         i_data_virt,
    input logic [NODES-1:0][       TLB_XLEN-1:0]                    i_satp,
    input logic [NODES-1:0][       TLB_XLEN-1:0]                    i_vsatp,
    input logic [NODES-1:0][       TLB_XLEN-1:0]                    i_hgatp,
    input logic [NODES-1:0]                                         i_mstatus_sum,
    input logic [NODES-1:0]                                         i_mstatus_mxr,
    input logic [NODES-1:0]                                         i_vsstatus_sum,
    input logic [NODES-1:0]                                         i_vsstatus_mxr,
    input logic [NODES-1:0][TLB_PMP_ENTRIES-1:0][              7:0] i_pmpcfg,
    input logic [NODES-1:0][TLB_PMP_ENTRIES-1:0][TLB_PMPADDR_W-1:0] i_pmpaddr,

    // FENCES
    input  logic [NODES-1:0]                 i_fence_valid,
    output logic [NODES-1:0]                 o_fence_ready,
    input  logic [NODES-1:0][           1:0] i_fence_kind,
    input  logic [NODES-1:0]                 i_fence_addr_valid,
    input  logic [NODES-1:0][  TLB_XLEN-1:0] i_fence_addr,
    input  logic [NODES-1:0]                 i_fence_asid_valid,
    input  logic [NODES-1:0][TLB_ASID_W-1:0] i_fence_asid,
    input  logic [NODES-1:0]                 i_fence_vmid_valid,
    input  logic [NODES-1:0][TLB_VMID_W-1:0] i_fence_vmid,
    input  logic [NODES-1:0]                 i_fence_broadcast,
    output logic [NODES-1:0]                 o_fence_done,

    // DRAIN HANDSHAKE
    output logic [NODES-1:0] o_drain_req,
    input  logic [NODES-1:0] i_drain_done,

    // RING LINKS, as seen at each node's output
    output logic [NODES-1:0] o_ring_valid,
    output logic [NODES-1:0] o_ring_ready,

    // PAGE-TABLE READS
    output logic [NODES-1:0]                    o_pte_req_valid,
    input  logic [NODES-1:0]                    i_pte_req_ready,
    output logic [NODES-1:0][     TLB_PA_W-1:0] o_pte_req_addr,
    output logic [NODES-1:0][TLB_PTE_TAG_W-1:0] o_pte_req_tag,
    input  logic [NODES-1:0]                    i_pte_resp_valid,
    input  logic [NODES-1:0][TLB_PTE_TAG_W-1:0] i_pte_resp_tag,
    input  logic [NODES-1:0][     TLB_XLEN-1:0] i_pte_resp_data,
    input  logic [NODES-1:0]                    i_pte_resp_error
);

  // RING
  logic          [NODES-1:0] ring_valid;
  logic          [NODES-1:0] ring_ready;
  tlb_ring_msg_t [NODES-1:0] ring_msg;

  assign o_ring_valid = ring_valid;

  // NODES
  for (genvar node = 0; node < NODES; node++) begin : g_node
    localparam int PREVIOUS = (node + NODES - 1) % NODES;

    mfl_tlb #(
        .NODES  (NODES),
        .NODE_ID(node)
    ) u_tlb (
        .i_clk                    (i_clk),
        .i_rst_n                  (i_rst_n[node]),
        .i_ring_rst_n             (i_ring_rst_n),
        .i_data_req_valid         (i_data_req_valid[node]),
        .i_data_req_vpn           (i_data_req_vpn[node]),
        .i_data_req_store         (i_data_req_store[node]),
        .o_data_resp_hit          (o_data_resp_hit[node]),
        .o_data_resp_ppn          (o_data_resp_ppn[node]),
        .o_data_resp_page_fault   (o_data_resp_page_fault[node]),
        .o_data_resp_access_fault (o_data_resp_access_fault[node]),
        .o_data_resp_guest_fault  (o_data_resp_guest_fault[node]),
        .o_data_resp_gpa          (o_data_resp_gpa[node]),
        .o_data_resp_gpa_implicit (o_data_resp_gpa_implicit[node]),
        .o_data_refill            (o_data_refill[node]),
        .i_fetch_req_valid        (i_fetch_req_valid[node]),
        .i_fetch_req_vpn          (i_fetch_req_vpn[node]),
        .o_fetch_resp_hit         (o_fetch_resp_hit[node]),
        .o_fetch_resp_ppn         (o_fetch_resp_ppn[node]),
        .o_fetch_resp_page_fault  (o_fetch_resp_page_fault[node]),
        .o_fetch_resp_access_fault(o_fetch_resp_access_fault[node]),
        .o_fetch_resp_guest_fault (o_fetch_resp_guest_fault[node]),
        .o_fetch_resp_gpa         (o_fetch_resp_gpa[node]),
        .o_fetch_resp_gpa_implicit(o_fetch_resp_gpa_implicit[node]),
        .o_fetch_refill           (o_fetch_refill[node]),
        .i_priv                   (tlb_priv_e'(i_priv[node])),
        .i_virt                   (i_virt[node]),
        .i_data_priv              (tlb_priv_e'(i_data_priv[node])),
        .i_data_virt              (i_data_virt[node]),
        .i_satp                   (i_satp[node]),
        .i_vsatp                  (i_vsatp[node]),
        .i_hgatp                  (i_hgatp[node]),
        .i_mstatus_sum            (i_mstatus_sum[node]),
        .i_mstatus_mxr            (i_mstatus_mxr[node]),
        .i_vsstatus_sum           (i_vsstatus_sum[node]),
        .i_vsstatus_mxr           (i_vsstatus_mxr[node]),
        .i_pmpcfg                 (i_pmpcfg[node]),
        .i_pmpaddr                (i_pmpaddr[node]),
        .i_fence_valid            (i_fence_valid[node]),
        .o_fence_ready            (o_fence_ready[node]),
        .i_fence_kind             (tlb_fence_kind_e'(i_fence_kind[node])),
        .i_fence_addr_valid       (i_fence_addr_valid[node]),
        .i_fence_addr             (i_fence_addr[node]),
        .i_fence_asid_valid       (i_fence_asid_valid[node]),
        .i_fence_asid             (i_fence_asid[node]),
        .i_fence_vmid_valid       (i_fence_vmid_valid[node]),
        .i_fence_vmid             (i_fence_vmid[node]),
        .i_fence_broadcast        (i_fence_broadcast[node]),
        .o_fence_done             (o_fence_done[node]),
        .o_drain_req              (o_drain_req[node]),
        .i_drain_done             (i_drain_done[node]),
        .i_ring_valid             (ring_valid[PREVIOUS]),
        .o_ring_ready             (ring_ready[node]),
        .i_ring_msg               (ring_msg[PREVIOUS]),
        .o_ring_valid             (ring_valid[node]),
        .i_ring_ready             (ring_ready[(node+1)%NODES]),
        .o_ring_msg               (ring_msg[node]),
        .o_pte_req_valid          (o_pte_req_valid[node]),
        .i_pte_req_ready          (i_pte_req_ready[node]),
        .o_pte_req_addr           (o_pte_req_addr[node]),
        .o_pte_req_tag            (o_pte_req_tag[node]),
        .i_pte_resp_valid         (i_pte_resp_valid[node]),
        .i_pte_resp_tag           (i_pte_resp_tag[node]),
        .i_pte_resp_data          (i_pte_resp_data[node]),
        .i_pte_resp_error         (i_pte_resp_error[node])
    );
  end

  assign o_ring_ready = ring_ready;

endmodule
