// Resolved bits per SQ slot, which decide whether a page replay may narrow its search.
module mfl_lq_resolved
  import mfl_pkg::*;
#(
    parameter  int LOAD_PIPES = BUILD_CFG.load_pipes,
    parameter  int SQ_ENTRIES = BUILD_CFG.sq_entries,
    localparam int SQ_IDX_W   = $clog2(SQ_ENTRIES),
    localparam int SQ_PTR_W   = SQ_IDX_W + 1
) (
    input logic i_clk,
    input logic i_rst_n,

    // SQ AND FLUSH
    input logic                i_sta_search_valid,
    input logic [SQ_IDX_W-1:0] i_sta_search_slot,
    input logic [SQ_PTR_W-1:0] i_sq_head_ptr,
    input logic [SQ_PTR_W-1:0] i_sq_tail_ptr,
    input logic                i_flush_valid,

    // PAGE REPLAYS
    input  logic [LOAD_PIPES-1:0][SQ_PTR_W-1:0] i_upd_wait_sq_ptr,
    input  logic [LOAD_PIPES-1:0][SQ_PTR_W-1:0] i_upd_snapshot,
    output logic [LOAD_PIPES-1:0]               o_narrow_ok
);

  function automatic logic sq_older(input logic [SQ_PTR_W-1:0] a, input logic [SQ_PTR_W-1:0] b);
    if (a[SQ_IDX_W] == b[SQ_IDX_W]) return a[SQ_IDX_W-1:0] < b[SQ_IDX_W-1:0];
    return a[SQ_IDX_W-1:0] > b[SQ_IDX_W-1:0];
  endfunction

  // Slot strictly between two pointers, and slot in [first, last)
  function automatic logic slot_between(input logic [SQ_IDX_W-1:0] slot,
                                        input logic [SQ_PTR_W-1:0] low,
                                        input logic [SQ_PTR_W-1:0] high);
    if (low[SQ_IDX_W] == high[SQ_IDX_W]) begin
      return slot > low[SQ_IDX_W-1:0] && slot < high[SQ_IDX_W-1:0];
    end
    return slot > low[SQ_IDX_W-1:0] || slot < high[SQ_IDX_W-1:0];
  endfunction

  function automatic logic slot_from(input logic [SQ_IDX_W-1:0] slot,
                                     input logic [SQ_PTR_W-1:0] first,
                                     input logic [SQ_PTR_W-1:0] last);
    return first != last && (slot == first[SQ_IDX_W-1:0] || slot_between(slot, first, last));
  endfunction

  // RESOLVED BITS
  // A load whose selected store is on another page replays with the search
  // bound moved down to that store. This skips the stores between the two, so
  // it is allowed only if each of them had its address at the select, and they
  // are then known not to overlap the load. A bit is set by the store-resolve
  // search and cleared when the head passes the slot. In the cycle after a
  // flush, the slots from the new SQ tail on are cleared and a surviving store
  // keeps its bit. The late clear is safe because only younger loads can skip
  // a removed slot, and none allocated after the flush has reached E2 yet.
  logic [SQ_ENTRIES-1:0] search_slot;
  logic [SQ_ENTRIES-1:0] resolved_r;
  logic [SQ_ENTRIES-1:0] resolved_now;
  logic [SQ_ENTRIES-1:0] resolved_nxt;
  logic [SQ_ENTRIES-1:0] drained;
  logic [SQ_ENTRIES-1:0] kept;
  logic [  SQ_PTR_W-1:0] sq_head_prev_r;
  logic                  flush_prev_r;

  always_comb begin
    for (int slot = 0; slot < SQ_ENTRIES; slot++) begin
      search_slot[slot] = i_sta_search_valid && i_sta_search_slot == SQ_IDX_W'(slot);
      resolved_now[slot] = resolved_r[slot] || search_slot[slot];
      drained[slot] = slot_from(SQ_IDX_W'(slot), sq_head_prev_r, i_sq_head_ptr);
      kept[slot] = slot_from(SQ_IDX_W'(slot), i_sq_head_ptr, i_sq_tail_ptr);
      resolved_nxt[slot] = search_slot[slot] ||
          (resolved_r[slot] && !drained[slot] && !(flush_prev_r && !kept[slot]));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      resolved_r     <= '0;
      sq_head_prev_r <= '0;
      flush_prev_r   <= 1'b0;
    end else begin
      resolved_r     <= resolved_nxt;
      sq_head_prev_r <= i_sq_head_ptr;
      flush_prev_r   <= i_flush_valid;
    end
  end

  // NARROWING
  // The bound must stay at or after the SQ head up to the load's E1, so a
  // store at the head is waited for instead.
  logic [SQ_ENTRIES-1:0] slot_range[LOAD_PIPES];

  always_comb begin
    for (int p = 0; p < LOAD_PIPES; p++) begin
      for (int slot = 0; slot < SQ_ENTRIES; slot++) begin
        slot_range[p][slot] =
            slot_between(SQ_IDX_W'(slot), i_upd_wait_sq_ptr[p], i_upd_snapshot[p]);
      end
      o_narrow_ok[p] = sq_older(i_sq_head_ptr, i_upd_wait_sq_ptr[p]) &&
          !(|(slot_range[p] & ~resolved_now));
    end
  end

endmodule
