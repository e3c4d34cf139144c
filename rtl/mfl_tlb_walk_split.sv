// Finds a PMP region boundary inside a superpage, which then cannot be installed whole.
module mfl_tlb_walk_split
  import mfl_tlb_pkg::*;
#(
    parameter int ENTRIES = TLB_PMP_ENTRIES
) (
    input  tlb_pmp_regs_t                   i_pmp,
    input  logic          [  TLB_PPN_W-1:0] i_ppn,
    input  logic          [TLB_LEVEL_W-1:0] i_level,
    output logic                            o_split
);

  localparam int PAGE_SHIFT = TLB_PMP_G;

  localparam logic [1:0] MATCH_TOR = 2'd1;
  localparam logic [1:0] MATCH_NAPOT = 2'd3;
  localparam int CFG_A_LSB = 3;

  // PAGE BITS INSIDE THE SUPERPAGE
  logic [TLB_PPN_W-1:0] low_mask;

  always_comb begin
    low_mask = '0;
    for (int bit_index = 0; bit_index < TLB_PPN_W; bit_index++) begin
      if (bit_index < TLB_VPN_PART_W * int'(i_level)) low_mask[bit_index] = 1'b1;
    end
  end

  // BOUNDARIES
  // We decide conservatively: a TOR bound strictly inside the superpage, or a
  // NAPOT region smaller than the superpage and placed in it, splits it, even
  // where a higher-priority entry hides the difference.
  logic [ENTRIES-1:0][TLB_PPN_W-1:0] bound;
  logic [ENTRIES-1:0][TLB_PPN_W-1:0] napot_size_bits;
  logic [ENTRIES-1:0]                bound_inside;
  logic [ENTRIES-1:0]                entry_split;

  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      bound[i] = i_pmp.addr[i][PAGE_SHIFT+:TLB_PPN_W];
      napot_size_bits[i] = i_pmp.addr[i][PAGE_SHIFT-1+:TLB_PPN_W];
      bound_inside[i] = ((bound[i] ^ i_ppn) & ~low_mask) == '0 && (bound[i] & low_mask) != '0;
    end
    for (int i = 0; i < ENTRIES; i++) begin
      case (i_pmp.cfg[i][CFG_A_LSB+:2])
        MATCH_TOR: begin
          entry_split[i] = bound_inside[i] || (i > 0 && bound_inside[(i>0)?i-1 : 0]);
        end
        MATCH_NAPOT: begin
          entry_split[i] = (~napot_size_bits[i] & low_mask) != '0 &&
              ((bound[i] ^ i_ppn) & ~low_mask) == '0;
        end
        default: begin
          entry_split[i] = 1'b0;
        end
      endcase
    end
    o_split = i_level != '0 && |entry_split;
  end

endmodule
