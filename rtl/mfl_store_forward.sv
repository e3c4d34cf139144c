// Youngest older store select and forward read for one load pipe.
module mfl_store_forward
  import mfl_pkg::*;
#(
    parameter int SQ_ENTRIES = BUILD_CFG.sq_entries,
    localparam int SQ_IDX_W = $clog2(SQ_ENTRIES),
    localparam int SQ_PTR_W = SQ_IDX_W + 1,
    localparam int DWORD_IN_PAGE_W = PAGE_OFFSET_W - DWORD_OFFSET_W
) (
    input logic i_clk,
    input logic i_rst_n,

    // ENTRY STATE
    input logic [SQ_ENTRIES-1:0]                      i_entry_searchable,
    input logic [SQ_ENTRIES-1:0]                      i_entry_wrap,
    input logic [SQ_ENTRIES-1:0][DWORD_IN_PAGE_W-1:0] i_entry_offset,
    input logic [SQ_ENTRIES-1:0][    DWORD_BYTES-1:0] i_entry_mask,
    input logic [SQ_ENTRIES-1:0]                      i_entry_data_valid,
    input logic [SQ_ENTRIES-1:0][          PPN_W-1:0] i_entry_ppn,
    input logic [SQ_ENTRIES-1:0][           XLEN-1:0] i_entry_data,
    input logic [SQ_ENTRIES-1:0][ DWORD_OFFSET_W-1:0] i_entry_byte_offset,
    input logic [SQ_ENTRIES-1:0][    PAGE_HINT_W-1:0] i_entry_page_hint,

    // ADDRESS WRITTEN BY S2 IN THIS CYCLE
    input logic [     SQ_ENTRIES-1:0] i_bypass_entry,
    input logic                       i_bypass_ok,      // late, from the DTLB answer
    input logic [DWORD_IN_PAGE_W-1:0] i_bypass_offset,
    input logic [    DWORD_BYTES-1:0] i_bypass_mask,

    // E0 PAGE FILTER
    input logic             i_filter_valid,
    input logic [PPN_W-1:0] i_filter_ppn,

    // E1 SEARCH
    input logic                       i_search_valid,
    input logic [DWORD_IN_PAGE_W-1:0] i_search_offset,
    input logic [    DWORD_BYTES-1:0] i_search_mask,
    input logic [       SQ_PTR_W-1:0] i_search_sq_ptr,

    // E1 RESULT
    output logic                o_hit,
    output logic [SQ_PTR_W-1:0] o_sq_ptr,
    output logic                o_cover,
    output logic                o_alone,

    // E2 READ
    output logic                   o_data_valid,
    output logic [      PPN_W-1:0] o_ppn,
    output logic [PAGE_HINT_W-1:0] o_page_hint,
    output logic [       XLEN-1:0] o_data
);

  // HELPERS
  function automatic logic [SQ_ENTRIES-1:0] youngest(input logic [SQ_ENTRIES-1:0] request);
    logic [SQ_ENTRIES-1:0] above;
    above = request >> 1;
    for (int step = 1; step < SQ_ENTRIES; step = step * 2) begin
      above = above | (above >> step);
    end
    return request & ~above;
  endfunction

  function automatic logic [SQ_IDX_W-1:0] encode(input logic [SQ_ENTRIES-1:0] onehot);
    logic [SQ_IDX_W-1:0] index;
    index = '0;
    for (int entry = 0; entry < SQ_ENTRIES; entry++) begin
      if (onehot[entry]) begin
        index = index | SQ_IDX_W'(entry);
      end
    end
    return index;
  endfunction

  // E0 PAGE FILTER
  // A replay that knows its page number compares it with every stored page
  // number a cycle ahead, so the select skips the stores on other pages. An
  // entry written by S2 in that cycle was compared with its old address and
  // stays a candidate, so the page compare in E2 still decides for it.
  logic [SQ_ENTRIES-1:0] on_page_nxt;
  logic [SQ_ENTRIES-1:0] on_page_r;

  always_comb begin
    for (int entry = 0; entry < SQ_ENTRIES; entry++) begin
      on_page_nxt[entry] = !i_filter_valid || i_bypass_entry[entry] ||
          i_entry_ppn[entry] == i_filter_ppn;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      on_page_r <= '1;
    end else begin
      on_page_r <= on_page_nxt;
    end
  end

  // E1 CANDIDATES
  logic                  search_wrap;
  logic [  SQ_IDX_W-1:0] search_idx;
  logic                  bypass_match;
  logic                  bypass_cover;
  logic [SQ_ENTRIES-1:0] match;
  logic [SQ_ENTRIES-1:0] covers;
  logic [SQ_ENTRIES-1:0] same_lap;
  logic [SQ_ENTRIES-1:0] below_snapshot;

  assign search_wrap  = i_search_sq_ptr[SQ_IDX_W];
  assign search_idx   = i_search_sq_ptr[SQ_IDX_W-1:0];
  assign bypass_match = (i_bypass_offset == i_search_offset) && |(i_bypass_mask & i_search_mask);
  assign bypass_cover = (i_bypass_mask & i_search_mask) == i_search_mask;

  always_comb begin
    for (int entry = 0; entry < SQ_ENTRIES; entry++) begin
      match[entry] = i_entry_searchable[entry] && on_page_r[entry] &&
          (i_entry_offset[entry] == i_search_offset) && |(i_entry_mask[entry] & i_search_mask);
      covers[entry] = (i_entry_mask[entry] & i_search_mask) == i_search_mask;
      same_lap[entry] = i_entry_wrap[entry] == search_wrap;
      below_snapshot[entry] = SQ_IDX_W'(entry) < search_idx;
    end
  end

  // E1 SELECT AMONG STORED ADDRESSES
  // Older entries on the snapshot's lap sit below its index, and those of the
  // previous lap sit at or above it (at it only when the queue is full). The
  // first group is younger than the second, and each is priority encoded on
  // its own, so no rotate by the head is needed.
  logic [SQ_ENTRIES-1:0] near;
  logic [SQ_ENTRIES-1:0] far;
  logic [SQ_ENTRIES-1:0] near_pick;
  logic [SQ_ENTRIES-1:0] far_pick;
  logic                  near_any;
  logic                  far_any;
  logic [SQ_ENTRIES-1:0] stored_pick;
  logic [  SQ_PTR_W-1:0] stored_sq_ptr;
  logic                  stored_cover;
  logic                  stored_several;

  assign near           = match & same_lap & below_snapshot;
  assign far            = match & ~same_lap & ~below_snapshot;
  assign near_pick      = youngest(near);
  assign far_pick       = youngest(far);
  assign near_any       = |near;
  assign far_any        = |far;
  assign stored_pick    = near_any ? near_pick : far_pick;
  assign stored_sq_ptr  = {near_any ? search_wrap : ~search_wrap, encode(stored_pick)};
  assign stored_cover   = |(stored_pick & covers);
  assign stored_several = |(near & ~near_pick) || |(far & ~far_pick) || (near_any && far_any);

  // E1 BYPASS
  // The DTLB answer of the S2 write arrives late in the cycle, so it only
  // chooses between the stored pick and the written entry at the end. Where
  // the written entry stands against the stored pick is found without it.
  logic [SQ_ENTRIES-1:0] bypass_above;
  logic                  bypass_near;
  logic                  bypass_far;
  logic                  bypass_wins;
  logic                  bypass_take;
  logic                  bypass_counts;
  logic [  SQ_PTR_W-1:0] bypass_sq_ptr;

  always_comb begin
    bypass_above = i_bypass_entry << 1;
    for (int step = 1; step < SQ_ENTRIES; step = step * 2) begin
      bypass_above = bypass_above | (bypass_above << step);
    end
  end

  assign bypass_near = |(i_bypass_entry & same_lap & below_snapshot);
  assign bypass_far = |(i_bypass_entry & ~same_lap & ~below_snapshot);
  assign bypass_wins = bypass_match && ((bypass_near && !(|(near & bypass_above))) ||
      (bypass_far && !near_any && !(|(far & bypass_above))));
  assign bypass_take = bypass_wins && i_bypass_ok;
  assign bypass_counts = bypass_match && (bypass_near || bypass_far) && i_bypass_ok;
  assign bypass_sq_ptr = {bypass_near ? search_wrap : ~search_wrap, encode(i_bypass_entry)};

  // E1/E2 REGISTERS
  logic                  hit_nxt;
  logic [  SQ_PTR_W-1:0] sq_ptr_nxt;
  logic                  cover_nxt;
  logic                  alone_nxt;
  logic [SQ_ENTRIES-1:0] select_nxt;
  logic                  hit_r;
  logic [  SQ_PTR_W-1:0] sq_ptr_r;
  logic                  cover_r;
  logic                  alone_r;  // no other older store matched the offset
  logic [SQ_ENTRIES-1:0] select_r;

  assign hit_nxt    = i_search_valid && (near_any || far_any || bypass_take);
  assign sq_ptr_nxt = bypass_take ? bypass_sq_ptr : stored_sq_ptr;
  assign cover_nxt  = bypass_take ? bypass_cover : stored_cover;
  assign alone_nxt  = bypass_counts ? !(near_any || far_any) : !stored_several;
  assign select_nxt = !i_search_valid ? '0 : bypass_take ? i_bypass_entry : stored_pick;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hit_r    <= 1'b0;
      sq_ptr_r <= '0;
      cover_r  <= 1'b0;
      alone_r  <= 1'b0;
      select_r <= '0;
    end else begin
      hit_r    <= hit_nxt;
      sq_ptr_r <= sq_ptr_nxt;
      cover_r  <= cover_nxt;
      alone_r  <= alone_nxt;
      select_r <= select_nxt;
    end
  end

  assign o_hit    = hit_r;
  assign o_sq_ptr = sq_ptr_r;
  assign o_cover  = cover_r;
  assign o_alone  = alone_r;

  // E2 READ
  logic [DWORD_OFFSET_W-1:0] byte_offset;
  logic [          XLEN-1:0] raw_data;

  always_comb begin
    o_data_valid = 1'b0;
    o_ppn        = '0;
    o_page_hint  = '0;
    raw_data     = '0;
    byte_offset  = '0;
    for (int entry = 0; entry < SQ_ENTRIES; entry++) begin
      if (select_r[entry]) begin
        o_data_valid = o_data_valid | i_entry_data_valid[entry];
        o_ppn        = o_ppn | i_entry_ppn[entry];
        o_page_hint  = o_page_hint | i_entry_page_hint[entry];
        raw_data     = raw_data | i_entry_data[entry];
        byte_offset  = byte_offset | i_entry_byte_offset[entry];
      end
    end
  end

  assign o_data = raw_data << {byte_offset, 3'b000};

  // ASSERTIONS
  a_select_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(select_r))
  else $error("forward select is not one-hot");

  a_hit_has_select :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) hit_r == |select_r)
  else $error("forward hit without a selected entry");

  a_bypass_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(i_bypass_entry))
  else $error("more than one address bypass");

endmodule
