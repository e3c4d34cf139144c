// Shared L2 TLB at small sizes under free misses, walk results and fences in the shootdown order.
module mfl_tlb_mark_check
  import mfl_tlb_pkg::*;
#(
    localparam int PORTS = 2,
    localparam int SETS = 2,
    localparam int WAYS = 4,
    localparam int SUPER_ENTRIES = 2,
    localparam int WALKS = 2,
    localparam int WALK_W = TLB_WALK_ID_W
) (
    input logic i_clk,
    input logic i_rst_n,

    // MISSES AND WALKS
    input logic      [PORTS-1:0] i_miss_valid,
    input tlb_miss_t [PORTS-1:0] i_miss,
    input logic                  i_walk_ready,

    // WALK RESULTS
    input logic                       i_done_valid,
    input logic       [   WALK_W-1:0] i_done_id,
    input logic                       i_done_marked,
    input tlb_fault_e                 i_done_fault,
    input logic       [TLB_GPA_W-1:0] i_done_gpa,
    input logic                       i_done_gpa_implicit,
    input tlb_entry_t                 i_done_entry,

    // FENCE AND CONTEXT
    input logic       i_fence_go,
    input tlb_fence_t i_fence,
    input logic       i_ctx_change
);

  typedef enum logic [1:0] {
    SEQ_IDLE,
    SEQ_WAIT,
    SEQ_APPLY,
    SEQ_INVAL
  } seq_e;

  // SHOOTDOWN ORDER
  // Accept with stop and mark in one cycle, wait for the L2 to be idle, apply,
  // wait for the L2's done, release the stop.
  seq_e                   seq_r;
  tlb_fence_t             fence_r;
  logic                   stop;
  logic                   mark;
  logic                   apply;
  logic                   idle;
  logic                   fence_done;
  logic       [WALKS-1:0] walk_busy_r;

  assign mark  = seq_r == SEQ_IDLE && i_fence_go;
  assign stop  = mark || seq_r != SEQ_IDLE;
  assign apply = seq_r == SEQ_APPLY;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seq_r <= SEQ_IDLE;
    end else begin
      unique case (seq_r)
        SEQ_IDLE:  seq_r <= i_fence_go ? SEQ_WAIT : SEQ_IDLE;
        SEQ_WAIT:  seq_r <= idle ? SEQ_APPLY : SEQ_WAIT;
        SEQ_APPLY: seq_r <= SEQ_INVAL;
        default:   seq_r <= fence_done ? SEQ_IDLE : SEQ_INVAL;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (mark) begin
      fence_r <= i_fence;
    end
  end

  // L2
  logic                        walk_valid;
  logic           [WALK_W-1:0] walk_id;
  logic                        done_ready;
  logic           [ PORTS-1:0] miss_ready;
  logic                        fill_valid;
  logic           [ PORTS-1:0] fill_ports;
  tlb_fill_kind_e              fill_kind;
  tlb_miss_t                   fill_miss;
  tlb_entry_t                  fill_entry;
  tlb_fault_t                  fill_fault;
  tlb_miss_t                   walk_miss;

  mfl_tlb_l2 #(
      .PORTS        (PORTS),
      .SETS         (SETS),
      .WAYS         (WAYS),
      .SUPER_ENTRIES(SUPER_ENTRIES),
      .WALKS        (WALKS)
  ) u_l2 (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_miss_valid       (i_miss_valid),
      .o_miss_ready       (miss_ready),
      .i_miss             (i_miss),
      .o_fill_valid       (fill_valid),
      .o_fill_ports       (fill_ports),
      .o_fill_kind        (fill_kind),
      .o_fill_miss        (fill_miss),
      .o_fill_entry       (fill_entry),
      .o_fill_fault       (fill_fault),
      .o_walk_valid       (walk_valid),
      .i_walk_ready       (i_walk_ready),
      .o_walk_id          (walk_id),
      .o_walk_miss        (walk_miss),
      .i_done_valid       (i_done_valid),
      .o_done_ready       (done_ready),
      .i_done_id          (i_done_id),
      .i_done_marked      (i_done_marked),
      .i_done_fault       (i_done_fault),
      .i_done_gpa         (i_done_gpa),
      .i_done_gpa_implicit(i_done_gpa_implicit),
      .i_done_entry       (i_done_entry),
      .i_fence_stop       (stop),
      .i_fence_mark       (mark),
      .i_ctx_change       (i_ctx_change),
      .o_idle             (idle),
      .i_fence_apply      (apply),
      .i_fence            (mark ? i_fence : fence_r),
      .o_fence_done       (fence_done)
  );

  // WALKER
  // A result comes only for a walk that the walker has taken and not yet
  // answered.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      walk_busy_r <= '0;
    end else begin
      for (int w = 0; w < WALKS; w++) begin
        if (walk_valid && i_walk_ready && walk_id == WALK_W'(w)) begin
          walk_busy_r[w] <= 1'b1;
        end else if (i_done_valid && done_ready && i_done_id == WALK_W'(w)) begin
          walk_busy_r[w] <= 1'b0;
        end
      end
    end
  end

`ifdef FORMAL
  // FORMAL RESET AND INPUT RULES
  localparam logic [TLB_VPN_W-1:0] SCOPE_BITS = TLB_VPN_W'('h8040201);  // bits 27, 18, 9 and 0
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  always_comb begin
    if (!started_r) begin
      assume (!i_rst_n);
    end
    if (i_done_valid) begin
      assume (i_done_id < WALK_W'(WALKS) && walk_busy_r[i_done_id[0]]);
    end

    // One page-number bit per level, and two ASIDs and two VMIDs, give every
    // outcome of the fence scope. With free values the run reached 32 of its
    // 40 steps in 11 minutes.
    for (int p = 0; p < PORTS; p++) begin
      assume ((i_miss[p].vpn & ~SCOPE_BITS) == '0);
      assume (i_miss[p].asid[TLB_ASID_W-1:1] == '0 && i_miss[p].vmid[TLB_VMID_W-1:1] == '0);
    end
    assume ((i_fence.page & ~SCOPE_BITS) == '0);
    assume (i_fence.asid[TLB_ASID_W-1:1] == '0 && i_fence.vmid[TLB_VMID_W-1:1] == '0);
  end

  // REACHED CASES
  always_ff @(posedge i_clk) begin
    if (i_rst_n) begin
      cover (fill_valid && fill_kind == FILL_RETRY && seq_r == SEQ_INVAL);
      cover (fill_valid && fill_kind == FILL_RETRY && u_l2.shadow_s1_r && seq_r == SEQ_IDLE);
      cover (fill_valid && fill_kind == FILL_INSTALL && fill_ports == 2'b11);
      cover (u_l2.install_ram && seq_r == SEQ_IDLE);
    end
  end
`endif

endmodule
