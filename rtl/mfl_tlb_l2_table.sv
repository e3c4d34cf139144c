// Miss table of the shared L2 TLB: one walk per page, with the ports that wait for it.
module mfl_tlb_l2_table
  import mfl_tlb_pkg::*;
#(
    parameter  int PORTS   = TLB_BUILD_CFG.data_ports + 1,
    parameter  int WALKS   = TLB_BUILD_CFG.walks,
    localparam int WALK_W  = TLB_WALK_ID_W,
    localparam int INDEX_W = WALKS > 1 ? $clog2(WALKS) : 1
) (
    input logic i_clk,
    input logic i_rst_n,

    // LOOKUP MISS, from the fill stage
    input  logic                  i_miss_valid,
    input  logic      [PORTS-1:0] i_miss_port,
    input  tlb_miss_t             i_miss,
    output logic                  o_miss_taken,  // merged or allocated, else the table is full

    // RELEASE, from the fill stage
    input  logic                        i_release_valid,
    input  logic      [     WALK_W-1:0] i_release_id,
    input  logic      [TLB_LEVEL_W-1:0] i_release_level,  // S or VS leaf level, top for a fault
    output logic      [      PORTS-1:0] o_release_ports,
    output tlb_miss_t                   o_release_miss,
    output logic                        o_release_marked,

    // STATE OF ONE ENTRY, at the arbiter
    input  logic [     WALK_W-1:0] i_probe_id,
    input  logic [TLB_LEVEL_W-1:0] i_probe_level,
    output logic                   o_probe_marked,

    // WALK REQUESTS
    output logic                   o_walk_valid,
    input  logic                   i_walk_ready,
    output logic      [WALK_W-1:0] o_walk_id,
    output tlb_miss_t              o_walk_miss,
    output logic      [ WALKS-1:0] o_outstanding, // walk sent, result not yet released

    // FENCE
    input logic       i_fence_stop,
    input logic       i_fence_mark,
    input tlb_fence_t i_fence,
    input logic       i_ctx_change   // marks every entry
);

  localparam int HOLD_CYCLES = 32;
  localparam int HOLD_W = $clog2(HOLD_CYCLES + 1);
  localparam int COUNT_W = $clog2((WALKS > PORTS ? WALKS : PORTS) + 1);

  // ENTRIES
  logic      [WALKS-1:0]                 valid_r;
  logic      [WALKS-1:0]                 issued_r;
  logic      [WALKS-1:0][TLB_LEVELS-1:0] marked_r;  // by leaf level of the result
  tlb_miss_t [WALKS-1:0]                 miss_r;
  logic      [WALKS-1:0][     PORTS-1:0] ports_r;

  // Misses of one page, regime, ASID and VMID share a walk, whatever the
  // access, because the L1 releases its misses on the same key.
  function automatic logic same_walk(tlb_miss_t a, tlb_miss_t b);
    return a.vpn == b.vpn && a.regime == b.regime && a.asid == b.asid && a.vmid == b.vmid;
  endfunction

  // MERGE OR ALLOCATE
  logic [WALKS-1:0] merge_hit;
  logic [WALKS-1:0] alloc_onehot;
  logic             merge;
  logic             alloc;

  always_comb begin
    merge_hit = '0;
    for (int w = 0; w < WALKS; w++) begin
      merge_hit[w] = valid_r[w] && same_walk(miss_r[w], i_miss);
    end
  end

  always_comb begin
    alloc_onehot = '0;
    for (int w = WALKS - 1; w >= 0; w--) begin
      if (!valid_r[w]) begin
        alloc_onehot = '0;
        alloc_onehot[w] = 1'b1;
      end
    end
  end

  // HOLDS
  // Each port keeps the first of its misses that found no free entry, and
  // free entries go to the holds in age order. A miss that no hold names
  // takes an entry only while more are free than there are holds, so that a
  // refused miss is not overtaken at every freed entry by misses that arrive
  // between its retries. A hold whose miss does not come back within
  // HOLD_CYCLES cycles of having its entry kept lapses, because its access
  // may have been flushed or its context changed.
  logic      [  PORTS-1:0]              hold_valid_r;
  tlb_miss_t [  PORTS-1:0]              hold_miss_r;
  logic      [  PORTS-1:0][  PORTS-1:0] hold_older_r;  // row h: holds older than h
  logic      [  PORTS-1:0][ HOLD_W-1:0] hold_wait_r;
  logic      [  PORTS-1:0]              hold_claim;
  logic      [  PORTS-1:0]              hold_ahead;
  logic      [  PORTS-1:0]              claim_older;
  logic      [  PORTS-1:0]              hold_served;
  logic      [  PORTS-1:0]              hold_lapse;
  logic      [COUNT_W-1:0]              free_count;
  logic      [COUNT_W-1:0]              ahead_count;
  logic      [  PORTS-1:0][COUNT_W-1:0] older_count;
  logic                                 may_alloc;
  logic                                 refuse;

  always_comb begin
    free_count = '0;
    for (int w = 0; w < WALKS; w++) begin
      free_count = free_count + COUNT_W'(!valid_r[w]);
    end
  end

  always_comb begin
    for (int h = 0; h < PORTS; h++) begin
      hold_claim[h]  = hold_valid_r[h] && same_walk(hold_miss_r[h], i_miss);
      older_count[h] = '0;
      for (int k = 0; k < PORTS; k++) begin
        older_count[h] = older_count[h] + COUNT_W'(hold_valid_r[k] && hold_older_r[h][k]);
      end
      hold_served[h] = hold_valid_r[h] && free_count > older_count[h];
    end
  end

  // The holds ahead of this miss: every other hold, or with a claim only
  // those older than the claiming hold.
  always_comb begin
    claim_older = '0;
    for (int h = 0; h < PORTS; h++) begin
      if (hold_claim[h]) begin
        claim_older = claim_older | hold_older_r[h];
      end
    end
    hold_ahead  = hold_valid_r & ~hold_claim & (|hold_claim ? claim_older : '1);
    ahead_count = '0;
    for (int k = 0; k < PORTS; k++) begin
      ahead_count = ahead_count + COUNT_W'(hold_ahead[k]);
    end
  end

  assign may_alloc = free_count > ahead_count;
  assign merge = i_miss_valid && |merge_hit;
  assign alloc = i_miss_valid && !(|merge_hit) && may_alloc;
  assign refuse = i_miss_valid && !(|merge_hit) && !may_alloc;
  assign o_miss_taken = merge || alloc;

  always_comb begin
    for (int h = 0; h < PORTS; h++) begin
      hold_lapse[h] = hold_served[h] && !i_fence_stop && hold_wait_r[h] == HOLD_W'(HOLD_CYCLES);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold_valid_r <= '0;
      hold_older_r <= '0;
    end else begin
      for (int h = 0; h < PORTS; h++) begin
        if (refuse && i_miss_port[h] && !hold_valid_r[h]) begin
          hold_valid_r[h] <= 1'b1;
          for (int k = 0; k < PORTS; k++) begin
            hold_older_r[h][k] <= hold_valid_r[k];
            hold_older_r[k][h] <= 1'b0;
          end
        end else if (((merge || alloc) && hold_claim[h]) || hold_lapse[h]) begin
          hold_valid_r[h] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold_wait_r <= '0;
    end else begin
      for (int h = 0; h < PORTS; h++) begin
        if (refuse && i_miss_port[h] && !hold_valid_r[h]) begin
          hold_wait_r[h] <= '0;
        end else if (hold_served[h] && !i_fence_stop && !hold_lapse[h]) begin
          hold_wait_r[h] <= hold_wait_r[h] + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int h = 0; h < PORTS; h++) begin
      if (refuse && i_miss_port[h] && !hold_valid_r[h]) begin
        hold_miss_r[h] <= i_miss;
      end
    end
  end

  // WALK ISSUE
  logic [ WALKS-1:0] issue_onehot;
  logic [WALK_W-1:0] issue_id;

  always_comb begin
    issue_onehot = '0;
    issue_id = '0;
    for (int w = WALKS - 1; w >= 0; w--) begin
      if (valid_r[w] && !issued_r[w]) begin
        issue_onehot = '0;
        issue_onehot[w] = 1'b1;
        issue_id = WALK_W'(w);
      end
    end
  end

  assign o_walk_valid = |issue_onehot;
  assign o_walk_id = issue_id;
  assign o_walk_miss = miss_r[issue_id];
  assign o_outstanding = valid_r & issued_r;

  // RELEASE AND PROBE
  logic [INDEX_W-1:0] release_index;
  logic [INDEX_W-1:0] probe_index;

  assign release_index = i_release_id[INDEX_W-1:0];
  assign probe_index = i_probe_id[INDEX_W-1:0];
  assign o_release_ports = ports_r[release_index];
  assign o_release_miss = miss_r[release_index];
  assign o_release_marked = marked_r[release_index][i_release_level];
  assign o_probe_marked = marked_r[probe_index][i_probe_level];

  // MARK SCOPE
  // A fence marks the levels of result that it would remove, computed from
  // the walk's miss. A context change marks them all.
  logic [WALKS-1:0][TLB_LEVELS-1:0] mark_levels;
  logic [TLB_LEVELS-1:0] alloc_levels;

  always_comb begin
    for (int w = 0; w < WALKS; w++) begin
      mark_levels[w] = '0;
      if (i_ctx_change) begin
        mark_levels[w] = '1;
      end else if (i_fence_mark && valid_r[w]) begin
        mark_levels[w] = fence_walk_levels(miss_r[w], i_fence);
      end
    end
    alloc_levels = '0;
    if (i_ctx_change) begin
      alloc_levels = '1;
    end else if (i_fence_mark) begin
      alloc_levels = fence_walk_levels(i_miss, i_fence);
    end
  end

  // UPDATE
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r  <= '0;
      issued_r <= '0;
      marked_r <= '0;
    end else begin
      for (int w = 0; w < WALKS; w++) begin
        if (alloc && alloc_onehot[w]) begin
          valid_r[w]  <= 1'b1;
          issued_r[w] <= 1'b0;
          marked_r[w] <= alloc_levels;
        end else begin
          if (i_release_valid && i_release_id == WALK_W'(w)) begin
            valid_r[w] <= 1'b0;
          end
          if (o_walk_valid && i_walk_ready && issue_onehot[w]) begin
            issued_r[w] <= 1'b1;
          end
          if (valid_r[w]) begin
            marked_r[w] <= marked_r[w] | mark_levels[w];
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int w = 0; w < WALKS; w++) begin
      if (alloc && alloc_onehot[w]) begin
        miss_r[w]  <= i_miss;
        ports_r[w] <= i_miss_port;
      end else if (merge && merge_hit[w]) begin
        ports_r[w] <= ports_r[w] | i_miss_port;
      end
    end
  end

  // ASSERTIONS
  a_one_entry_per_walk :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(merge_hit));

  a_release_of_a_sent_walk :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_release_valid |-> valid_r[release_index] && issued_r[release_index]);

  if (WALKS < (1 << WALK_W)) begin : g_id_range
    a_release_in_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_release_valid |-> i_release_id < WALK_W'(WALKS));

    a_probe_in_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_probe_id < WALK_W'(WALKS));
  end

  a_no_merge_into_a_release :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_miss_valid && i_release_valid));

  a_one_waiting_port :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_miss_valid |-> $onehot(i_miss_port));

  a_alloc_has_free_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) alloc |-> |alloc_onehot);

  for (genvar h = 0; h < PORTS; h++) begin : g_hold_order
    for (genvar k = 0; k < PORTS; k++) begin : g_older
      a_older_hold_served_first :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          hold_served[h] && hold_valid_r[k] && hold_older_r[h][k] |-> hold_served[k]);
    end
  end

  a_walk_request_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_walk_valid && !i_walk_ready |=> o_walk_valid);

endmodule
