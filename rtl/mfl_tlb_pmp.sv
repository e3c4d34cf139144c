// PMP check of one 4 KiB physical page.
module mfl_tlb_pmp
  import mfl_tlb_pkg::*;
#(
    parameter int ENTRIES = TLB_PMP_ENTRIES
) (
    input  tlb_pmp_regs_t                 i_pmp,
    input  logic          [TLB_PPN_W-1:0] i_ppn,
    input  logic                          i_m_mode,
    output tlb_pmp_perm_t                 o_perm
);

  localparam int PAGE_SHIFT = TLB_PMP_G;  // pmpaddr bits below the page number
  localparam int NAPOT_W = TLB_PPN_W + 1;  // the page size bit and the page number

  // PMPCFG FIELDS
  localparam int CFG_R = 0;
  localparam int CFG_W = 1;
  localparam int CFG_X = 2;
  localparam int CFG_A_LSB = 3;
  localparam int CFG_L = 7;

  localparam logic [1:0] MATCH_TOR = 2'd1;
  localparam logic [1:0] MATCH_NAPOT = 2'd3;

  localparam int COMPARE_W = 64;  // page number padded to a power of two

  // Unsigned less-than as a tree of logarithmic depth, so that the sixteen
  // bound compares do not synthesize as carry chains.
  function automatic logic page_below(logic [TLB_PPN_W-1:0] page, logic [TLB_PPN_W-1:0] bound);
    logic [TLB_PPN_W-1:0] less_bits;
    logic [COMPARE_W-1:0] less;
    logic [COMPARE_W-1:0] equal;
    less_bits = ~page & bound;
    less = COMPARE_W'(less_bits);
    equal = {{(COMPARE_W - TLB_PPN_W) {1'b1}}, ~(page ^ bound)};
    for (int width = COMPARE_W / 2; width >= 1; width = width / 2) begin
      for (int group = 0; group < width; group++) begin
        less[group]  = less[2*group+1] || (equal[2*group+1] && less[2*group]);
        equal[group] = equal[2*group+1] && equal[2*group];
      end
    end
    return less[0];
  endfunction

  // ENTRY MATCH
  // Bounds and regions are taken at page granularity. With G = 10 a TOR bound
  // reads as page aligned and a NAPOT region is at least one page, so a page
  // never matches in part. NA4 is not selectable at this granularity and
  // matches nothing, like OFF.
  logic [ENTRIES-1:0][TLB_PPN_W-1:0] bound;
  logic [ENTRIES-1:0][  NAPOT_W-1:0] napot_ones;
  logic [ENTRIES-1:0]                below_bound;
  logic [ENTRIES-1:0]                above_lower;
  logic [ENTRIES-1:0]                entry_match;

  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      bound[i] = i_pmp.addr[i][PAGE_SHIFT+:TLB_PPN_W];
      below_bound[i] = page_below(i_ppn, bound[i]);
    end
    above_lower[0] = 1'b1;
    for (int i = 1; i < ENTRIES; i++) begin
      above_lower[i] = !below_bound[i-1];
    end
  end

  // Trailing ones of pmpaddr from the page size bit up, as a prefix AND of
  // logarithmic depth. A set bit marks a page number bit inside the region.
  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      napot_ones[i] = i_pmp.addr[i][PAGE_SHIFT-1+:NAPOT_W];
      for (int step = 1; step < NAPOT_W; step = step * 2) begin
        for (int bit_index = NAPOT_W - 1; bit_index >= step; bit_index--) begin
          napot_ones[i][bit_index] = napot_ones[i][bit_index] && napot_ones[i][bit_index-step];
        end
      end
    end
  end

  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      case (i_pmp.cfg[i][CFG_A_LSB+:2])
        MATCH_TOR: begin
          entry_match[i] = above_lower[i] && below_bound[i];
        end
        MATCH_NAPOT: begin
          entry_match[i] = ((i_ppn ^ bound[i]) & ~napot_ones[i][TLB_PPN_W-1:0]) == '0;
        end
        default: begin
          entry_match[i] = 1'b0;
        end
      endcase
    end
  end

  // PRIORITY
  // The lowest matching entry decides. M-mode is checked only against locked
  // entries and is allowed where none matches. S and U are denied where none
  // matches.
  always_comb begin
    o_perm = i_m_mode ? '{r: 1'b1, w: 1'b1, x: 1'b1} : '{r: 1'b0, w: 1'b0, x: 1'b0};
    for (int i = ENTRIES - 1; i >= 0; i--) begin
      if (entry_match[i]) begin
        if (i_m_mode && !i_pmp.cfg[i][CFG_L]) begin
          o_perm = '{r: 1'b1, w: 1'b1, x: 1'b1};
        end else begin
          o_perm = '{r: i_pmp.cfg[i][CFG_R], w: i_pmp.cfg[i][CFG_W], x: i_pmp.cfg[i][CFG_X]};
        end
      end
    end
  end

endmodule
