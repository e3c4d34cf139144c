// Walker with the VMID of a fence whose VMID is not valid cleared when CLEAR is set.
module mfl_tlb_walk_view
  import mfl_tlb_pkg::*;
#(
    parameter bit CLEAR = 1'b0,
    parameter bit CLEAR_VALID = 1'b0,  // clears a valid VMID too, for the control run
    parameter int WALKS = TLB_BUILD_CFG.walks,
    parameter int WALK_CACHE_ENTRIES = TLB_BUILD_CFG.walk_cache_entries,
    parameter int GTLB_ENTRIES = TLB_BUILD_CFG.gtlb_entries,
    localparam int WALK_IDX_W = $clog2(WALKS)
) (
    input logic i_clk,
    input logic i_rst_n,

    // WALK REQUESTS
    input  logic                          i_walk_valid,
    output logic                          o_walk_ready,
    input  logic      [TLB_WALK_ID_W-1:0] i_walk_id,
    input  tlb_miss_t                     i_walk_miss,

    // WALK RESULTS
    output logic                           o_done_valid,
    input  logic                           i_done_ready,
    output logic       [TLB_WALK_ID_W-1:0] o_done_id,
    output logic                           o_done_marked,
    output tlb_fault_e                     o_done_fault,
    output logic       [    TLB_GPA_W-1:0] o_done_gpa,
    output logic                           o_done_gpa_implicit,
    output tlb_entry_t                     o_done_entry,

    // CONTEXT
    input tlb_ctx_t      i_ctx,
    input logic          i_ctx_change,  // SUM, MXR, a mode, a root or PMP changed
    input tlb_pmp_regs_t i_pmp,

    // PAGE-TABLE READS
    output logic                     o_pte_req_valid,
    input  logic                     i_pte_req_ready,
    output logic [     TLB_PA_W-1:0] o_pte_req_addr,
    output logic [TLB_PTE_TAG_W-1:0] o_pte_req_tag,
    input  logic                     i_pte_resp_valid,
    input  logic [TLB_PTE_TAG_W-1:0] i_pte_resp_tag,
    input  logic [     TLB_XLEN-1:0] i_pte_resp_data,
    input  logic                     i_pte_resp_error,

    // FENCES
    input logic       i_fence_mark,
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

  mfl_tlb_walk #(
      .WALKS(WALKS),
      .WALK_CACHE_ENTRIES(WALK_CACHE_ENTRIES),
      .GTLB_ENTRIES(GTLB_ENTRIES)
  ) u_walk (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_walk_valid(i_walk_valid),
      .o_walk_ready(o_walk_ready),
      .i_walk_id(i_walk_id),
      .i_walk_miss(i_walk_miss),
      .o_done_valid(o_done_valid),
      .i_done_ready(i_done_ready),
      .o_done_id(o_done_id),
      .o_done_marked(o_done_marked),
      .o_done_fault(o_done_fault),
      .o_done_gpa(o_done_gpa),
      .o_done_gpa_implicit(o_done_gpa_implicit),
      .o_done_entry(o_done_entry),
      .i_ctx(i_ctx),
      .i_ctx_change(i_ctx_change),
      .i_pmp(i_pmp),
      .o_pte_req_valid(o_pte_req_valid),
      .i_pte_req_ready(i_pte_req_ready),
      .o_pte_req_addr(o_pte_req_addr),
      .o_pte_req_tag(o_pte_req_tag),
      .i_pte_resp_valid(i_pte_resp_valid),
      .i_pte_resp_tag(i_pte_resp_tag),
      .i_pte_resp_data(i_pte_resp_data),
      .i_pte_resp_error(i_pte_resp_error),
      .i_fence_mark(i_fence_mark),
      .i_fence_apply(i_fence_apply),
      .i_fence(fence)
  );

endmodule
