// Walk cache of non-leaf page-table entries of one translation stage.
module mfl_tlb_walk_cache
  import mfl_tlb_pkg::*;
#(
    parameter  int ENTRIES  = 16,
    parameter  int TAG_W    = 32,
    parameter  int PREFIX_W = 27,
    parameter  int DATA_W   = TLB_PPN_W,
    localparam int INDEX_W  = $clog2(ENTRIES)
) (
    input logic i_clk,
    input logic i_rst_n,

    // LOOKUP
    input  logic [      TAG_W-1:0] i_lookup_tag,
    input  logic [   PREFIX_W-1:0] i_lookup_prefix,  // page number bits from 9 up
    output logic                   o_lookup_hit,
    output logic [TLB_LEVEL_W-1:0] o_lookup_level,   // level of the table found
    output logic [     DATA_W-1:0] o_lookup_data,    // table page and its stage's flags

    // INSTALL
    input logic                   i_install_valid,
    input logic [      TAG_W-1:0] i_install_tag,
    input logic [   PREFIX_W-1:0] i_install_prefix,
    input logic [TLB_LEVEL_W-1:0] i_install_level,
    input logic [     DATA_W-1:0] i_install_data,

    // INVALIDATION
    // Every entry whose tag bits under the mask equal the value is removed.
    input logic             i_inval_valid,
    input logic [TAG_W-1:0] i_inval_mask,
    input logic [TAG_W-1:0] i_inval_value
);

  localparam int LEVELS = 3;  // tables below the root of a four-level walk

  typedef struct packed {
    logic [TAG_W-1:0]       tag;
    logic [PREFIX_W-1:0]    prefix;
    logic [TLB_LEVEL_W-1:0] level;
    logic [DATA_W-1:0]      data;
  } cache_entry_t;

  // ENTRY STATE
  logic         [ENTRIES-1:0] valid_r;
  logic         [ENTRIES-1:0] valid_nxt;
  cache_entry_t               entry_r    [ENTRIES];
  logic         [INDEX_W-1:0] victim_r;
  logic         [INDEX_W-1:0] victim_nxt;

  function automatic logic [PREFIX_W-1:0] level_mask(input logic [TLB_LEVEL_W-1:0] level);
    logic [PREFIX_W-1:0] mask;
    mask = '1;
    for (int bit_index = 0; bit_index < PREFIX_W; bit_index++) begin
      if (bit_index < TLB_VPN_PART_W * int'(level)) mask[bit_index] = 1'b0;
    end
    return mask;
  endfunction

  // LOOKUP
  // The deepest table found wins, so a walk reads the fewest entries.
  logic [ENTRIES-1:0] entry_hit;
  logic [ LEVELS-1:0] level_hit;
  logic [INDEX_W-1:0] level_index[LEVELS];

  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      entry_hit[i] = valid_r[i] && entry_r[i].tag == i_lookup_tag &&
          ((entry_r[i].prefix ^ i_lookup_prefix) & level_mask(entry_r[i].level)) == '0;
    end
    for (int level = 0; level < LEVELS; level++) begin
      level_hit[level]   = 1'b0;
      level_index[level] = '0;
      for (int i = ENTRIES - 1; i >= 0; i--) begin
        if (entry_hit[i] && int'(entry_r[i].level) == level) begin
          level_hit[level]   = 1'b1;
          level_index[level] = INDEX_W'(i);
        end
      end
    end
  end

  logic [INDEX_W-1:0] hit_index;

  always_comb begin
    o_lookup_hit   = |level_hit;
    o_lookup_level = '0;
    hit_index      = level_index[0];
    for (int level = LEVELS - 1; level >= 0; level--) begin
      if (level_hit[level]) begin
        o_lookup_level = TLB_LEVEL_W'(level);
        hit_index      = level_index[level];
      end
    end
    o_lookup_data = entry_r[hit_index].data;
  end

  // INSTALL AND INVALIDATION
  // An invalidation takes the whole cycle, so an install in the same cycle is
  // dropped. Only a marked walk can be installing then, and it must not.
  always_comb begin
    valid_nxt  = valid_r;
    victim_nxt = victim_r;
    if (i_inval_valid) begin
      for (int i = 0; i < ENTRIES; i++) begin
        if (((entry_r[i].tag ^ i_inval_value) & i_inval_mask) == '0) valid_nxt[i] = 1'b0;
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
          tag: i_install_tag,
          prefix: i_install_prefix & level_mask(i_install_level),
          level: i_install_level,
          data: i_install_data
      };
    end
  end

  // ASSERTIONS
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_install_valid |-> int'(i_install_level) < LEVELS);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_lookup_hit |-> entry_hit[hit_index]);

endmodule
