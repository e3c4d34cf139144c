// L2 TLB with the VMID of a fence whose VMID is not valid cleared when CLEAR is set.
module mfl_tlb_l2_view
  import mfl_tlb_pkg::*;
#(
    parameter bit CLEAR = 1'b0,
    parameter bit CLEAR_VALID = 1'b0,  // clears a valid VMID too, for the control run
    parameter int PORTS = TLB_BUILD_CFG.data_ports + 1,
    parameter int SETS = TLB_BUILD_CFG.l2_sets,
    parameter int WAYS = TLB_BUILD_CFG.l2_ways,
    parameter int SUPER_ENTRIES = TLB_BUILD_CFG.l2_super_entries,
    parameter int WALKS = TLB_BUILD_CFG.walks,
    localparam int WALK_W = TLB_WALK_ID_W
) (
    input logic i_clk,
    input logic i_rst_n,

    // MISSES OF THE L1S
    input  logic      [PORTS-1:0] i_miss_valid,
    output logic      [PORTS-1:0] o_miss_ready,
    input  tlb_miss_t [PORTS-1:0] i_miss,

    // FILL BUS
    output logic                       o_fill_valid,
    output logic           [PORTS-1:0] o_fill_ports,
    output tlb_fill_kind_e             o_fill_kind,
    output tlb_miss_t                  o_fill_miss,
    output tlb_entry_t                 o_fill_entry,
    output tlb_fault_t                 o_fill_fault,

    // WALKS
    output logic                   o_walk_valid,
    input  logic                   i_walk_ready,
    output logic      [WALK_W-1:0] o_walk_id,
    output tlb_miss_t              o_walk_miss,

    // WALK RESULTS
    input  logic                       i_done_valid,
    output logic                       o_done_ready,
    input  logic       [   WALK_W-1:0] i_done_id,
    input  logic                       i_done_marked,
    input  tlb_fault_e                 i_done_fault,
    input  logic       [TLB_GPA_W-1:0] i_done_gpa,
    input  logic                       i_done_gpa_implicit,
    input  tlb_entry_t                 i_done_entry,

    // FENCE
    input  logic       i_fence_stop,
    input  logic       i_fence_mark,
    input  logic       i_ctx_change,   // marks as a fence of everything, without a stop
    output logic       o_idle,
    input  logic       i_fence_apply,
    input  tlb_fence_t i_fence,
    output logic       o_fence_done
);

  // FENCE OPERANDS
  tlb_fence_t fence;

  always_comb begin
    fence = i_fence;
    if (CLEAR && (CLEAR_VALID || !i_fence.vmid_valid)) begin
      fence.vmid = '0;
    end
  end

  mfl_tlb_l2 #(
      .PORTS(PORTS),
      .SETS(SETS),
      .WAYS(WAYS),
      .SUPER_ENTRIES(SUPER_ENTRIES),
      .WALKS(WALKS)
  ) u_l2 (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_miss_valid(i_miss_valid),
      .o_miss_ready(o_miss_ready),
      .i_miss(i_miss),
      .o_fill_valid(o_fill_valid),
      .o_fill_ports(o_fill_ports),
      .o_fill_kind(o_fill_kind),
      .o_fill_miss(o_fill_miss),
      .o_fill_entry(o_fill_entry),
      .o_fill_fault(o_fill_fault),
      .o_walk_valid(o_walk_valid),
      .i_walk_ready(i_walk_ready),
      .o_walk_id(o_walk_id),
      .o_walk_miss(o_walk_miss),
      .i_done_valid(i_done_valid),
      .o_done_ready(o_done_ready),
      .i_done_id(i_done_id),
      .i_done_marked(i_done_marked),
      .i_done_fault(i_done_fault),
      .i_done_gpa(i_done_gpa),
      .i_done_gpa_implicit(i_done_gpa_implicit),
      .i_done_entry(i_done_entry),
      .i_fence_stop(i_fence_stop),
      .i_fence_mark(i_fence_mark),
      .i_ctx_change(i_ctx_change),
      .o_idle(o_idle),
      .i_fence_apply(i_fence_apply),
      .i_fence(fence),
      .o_fence_done(o_fence_done)
  );

endmodule
