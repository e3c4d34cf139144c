// G-stage TLB of the walker: guest physical page to physical page with the G-stage leaf bits.
module mfl_tlb_walk_gtlb
  import mfl_tlb_pkg::*;
#(
    parameter  int ENTRIES = 16,
    localparam int INDEX_W = $clog2(ENTRIES)
) (
    input logic i_clk,
    input logic i_rst_n,

    // LOOKUP
    input  logic      [ TLB_VMID_W-1:0] i_lookup_vmid,
    input  logic      [ TLB_GPPN_W-1:0] i_lookup_gppn,
    output logic                        o_lookup_hit,
    output logic      [TLB_LEVEL_W-1:0] o_lookup_level,
    output logic      [  TLB_PPN_W-1:0] o_lookup_ppn,    // of the 4 KiB page looked up
    output tlb_perm_t                   o_lookup_perm,

    // INSTALL
    input logic                        i_install_valid,
    input logic      [ TLB_VMID_W-1:0] i_install_vmid,
    input logic      [ TLB_GPPN_W-1:0] i_install_gppn,
    input logic      [TLB_LEVEL_W-1:0] i_install_level,
    input logic      [  TLB_PPN_W-1:0] i_install_ppn,
    input tlb_perm_t                   i_install_perm,

    // INVALIDATION
    input logic                  i_inval_valid,
    input logic                  i_inval_vmid_valid,
    input logic [TLB_VMID_W-1:0] i_inval_vmid,
    input logic                  i_inval_page_valid,
    input logic [TLB_GPPN_W-1:0] i_inval_gppn
);

  typedef struct packed {
    logic [TLB_VMID_W-1:0]  vmid;
    logic [TLB_GPPN_W-1:0]  gppn;
    logic [TLB_LEVEL_W-1:0] level;
    logic [TLB_PPN_W-1:0]   ppn;
    tlb_perm_t              perm;
  } gtlb_entry_t;

  // ENTRY STATE
  logic        [ENTRIES-1:0] valid_r;
  logic        [ENTRIES-1:0] valid_nxt;
  gtlb_entry_t               entry_r    [ENTRIES];
  logic        [INDEX_W-1:0] victim_r;
  logic        [INDEX_W-1:0] victim_nxt;

  function automatic logic [TLB_PPN_W-1:0] low_mask(input logic [TLB_LEVEL_W-1:0] level);
    logic [TLB_PPN_W-1:0] mask;
    mask = '0;
    for (int bit_index = 0; bit_index < TLB_PPN_W; bit_index++) begin
      if (bit_index < TLB_VPN_PART_W * int'(level)) mask[bit_index] = 1'b1;
    end
    return mask;
  endfunction

  function automatic logic [TLB_GPPN_W-1:0] page_mask(input logic [TLB_LEVEL_W-1:0] level);
    logic [TLB_GPPN_W-1:0] mask;
    mask = '1;
    for (int bit_index = 0; bit_index < TLB_GPPN_W; bit_index++) begin
      if (bit_index < TLB_VPN_PART_W * int'(level)) mask[bit_index] = 1'b0;
    end
    return mask;
  endfunction

  // LOOKUP
  logic [ENTRIES-1:0] entry_hit;
  logic [INDEX_W-1:0] hit_index;

  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      entry_hit[i] = valid_r[i] && entry_r[i].vmid == i_lookup_vmid &&
          ((entry_r[i].gppn ^ i_lookup_gppn) & page_mask(entry_r[i].level)) == '0;
    end
    hit_index = '0;
    for (int i = ENTRIES - 1; i >= 0; i--) begin
      if (entry_hit[i]) hit_index = INDEX_W'(i);
    end
    o_lookup_hit = |entry_hit;
    o_lookup_level = entry_r[hit_index].level;
    o_lookup_ppn = (entry_r[hit_index].ppn & ~low_mask(entry_r[hit_index].level)) |
        (TLB_PPN_W'(i_lookup_gppn) & low_mask(entry_r[hit_index].level));
    o_lookup_perm = entry_r[hit_index].perm;
  end

  // INSTALL AND INVALIDATION
  always_comb begin
    valid_nxt  = valid_r;
    victim_nxt = victim_r;
    if (i_inval_valid) begin
      for (int i = 0; i < ENTRIES; i++) begin
        if ((!i_inval_vmid_valid || entry_r[i].vmid == i_inval_vmid) &&
            (!i_inval_page_valid ||
             ((entry_r[i].gppn ^ i_inval_gppn) &
              page_mask(
                entry_r[i].level
            )) == '0)) begin
          valid_nxt[i] = 1'b0;
        end
      end
    end else if (i_install_valid) begin
      valid_nxt[victim_r] = 1'b1;
      victim_nxt = (int'(victim_r) == ENTRIES - 1) ? '0 : victim_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r  <= '0;
      victim_r <= '0;
    end else begin
      valid_r  <= valid_nxt;
      victim_r <= victim_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_install_valid && !i_inval_valid) begin
      entry_r[victim_r] <= '{
          vmid: i_install_vmid,
          gppn: i_install_gppn & page_mask(i_install_level),
          level: i_install_level,
          ppn: i_install_ppn & ~low_mask(i_install_level),
          perm: i_install_perm
      };
    end
  end

  // ASSERTIONS
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_lookup_hit |-> entry_hit[hit_index]);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_install_valid |-> (i_install_ppn & low_mask(
      i_install_level
  )) == '0);

endmodule
