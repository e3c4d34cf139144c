// L1 TLB with the VMID of a fence whose VMID is not valid cleared when CLEAR is set.
module mfl_tlb_l1_view
  import mfl_tlb_pkg::*;
#(
    parameter bit CLEAR = 1'b0,
    parameter bit CLEAR_VALID = 1'b0,  // clears a valid VMID too, for the control run
    parameter int ENTRIES = TLB_BUILD_CFG.l1_entries,
    parameter bit FETCH = 1'b0,
    localparam int ENTRY_IDX_W = $clog2(ENTRIES)
) (
    input logic i_clk,
    input logic i_rst_n,

    // LOOKUP
    input  logic                 i_req_valid,
    input  logic [TLB_VPN_W-1:0] i_req_vpn,
    input  logic                 i_req_store,
    output logic                 o_resp_hit,
    output logic [TLB_PPN_W-1:0] o_resp_ppn,
    output logic                 o_resp_page_fault,
    output logic                 o_resp_access_fault,
    output logic                 o_resp_guest_fault,
    output logic [TLB_GPA_W-1:0] o_resp_gpa,
    output logic                 o_resp_gpa_implicit,

    // CONTEXT
    input tlb_ctx_t i_ctx,
    input logic     i_ctx_change,

    // MISS QUEUE
    output logic      o_miss_valid,
    input  logic      i_miss_ready,
    output tlb_miss_t o_miss,

    // FILL
    input logic           i_fill_valid,
    input tlb_fill_kind_e i_fill_kind,
    input tlb_miss_t      i_fill_miss,
    input tlb_entry_t     i_fill_entry,
    input tlb_fault_t     i_fill_fault,

    // FENCE
    input logic       i_fence_apply,
    input tlb_fence_t i_fence
);

  // FENCE OPERANDS
  tlb_fence_t fence;

  always_comb begin
    fence = i_fence;
    if (CLEAR && (CLEAR_VALID || !i_fence.vmid_valid)) begin
      fence.vmid = '0;
    end
  end

  mfl_tlb_l1 #(
      .ENTRIES(ENTRIES),
      .FETCH  (FETCH)
  ) u_l1 (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_req_valid(i_req_valid),
      .i_req_vpn(i_req_vpn),
      .i_req_store(i_req_store),
      .o_resp_hit(o_resp_hit),
      .o_resp_ppn(o_resp_ppn),
      .o_resp_page_fault(o_resp_page_fault),
      .o_resp_access_fault(o_resp_access_fault),
      .o_resp_guest_fault(o_resp_guest_fault),
      .o_resp_gpa(o_resp_gpa),
      .o_resp_gpa_implicit(o_resp_gpa_implicit),
      .i_ctx(i_ctx),
      .i_ctx_change(i_ctx_change),
      .o_miss_valid(o_miss_valid),
      .i_miss_ready(i_miss_ready),
      .o_miss(o_miss),
      .i_fill_valid(i_fill_valid),
      .i_fill_kind(i_fill_kind),
      .i_fill_miss(i_fill_miss),
      .i_fill_entry(i_fill_entry),
      .i_fill_fault(i_fill_fault),
      .i_fence_apply(i_fence_apply),
      .i_fence(fence)
  );

endmodule
