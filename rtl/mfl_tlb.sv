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

endmodule
