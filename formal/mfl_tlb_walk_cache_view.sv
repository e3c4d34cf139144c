// The walker's two walk caches with the large build's parameters.
module mfl_tlb_walk_cache_view
  import mfl_tlb_pkg::*;
#(
    localparam int ENTRIES    = TLB_CFG_LARGE.walk_cache_entries,
    localparam int S_TAG_W    = 2 + TLB_ASID_W + TLB_VMID_W,
    localparam int G_TAG_W    = 1 + TLB_VMID_W,
    localparam int S_PREFIX_W = 27,
    localparam int G_PREFIX_W = TLB_GPPN_W - TLB_VPN_PART_W,
    localparam int S_DATA_W   = TLB_PPN_W + 1,
    localparam int G_DATA_W   = TLB_PPN_W
) (
    input logic i_clk,
    input logic i_rst_n,

    // S OR VS STAGE
    input  logic [    S_TAG_W-1:0] i_s_lookup_tag,
    input  logic [ S_PREFIX_W-1:0] i_s_lookup_prefix,
    output logic                   o_s_lookup_hit,
    output logic [TLB_LEVEL_W-1:0] o_s_lookup_level,
    output logic [   S_DATA_W-1:0] o_s_lookup_data,
    input  logic                   i_s_install_valid,
    input  logic [    S_TAG_W-1:0] i_s_install_tag,
    input  logic [ S_PREFIX_W-1:0] i_s_install_prefix,
    input  logic [TLB_LEVEL_W-1:0] i_s_install_level,
    input  logic [   S_DATA_W-1:0] i_s_install_data,
    input  logic                   i_s_inval_valid,
    input  logic [    S_TAG_W-1:0] i_s_inval_mask,
    input  logic [    S_TAG_W-1:0] i_s_inval_value,

    // G STAGE
    input  logic [    G_TAG_W-1:0] i_g_lookup_tag,
    input  logic [ G_PREFIX_W-1:0] i_g_lookup_prefix,
    output logic                   o_g_lookup_hit,
    output logic [TLB_LEVEL_W-1:0] o_g_lookup_level,
    output logic [   G_DATA_W-1:0] o_g_lookup_data,
    input  logic                   i_g_install_valid,
    input  logic [    G_TAG_W-1:0] i_g_install_tag,
    input  logic [ G_PREFIX_W-1:0] i_g_install_prefix,
    input  logic [TLB_LEVEL_W-1:0] i_g_install_level,
    input  logic [   G_DATA_W-1:0] i_g_install_data,
    input  logic                   i_g_inval_valid,
    input  logic [    G_TAG_W-1:0] i_g_inval_mask,
    input  logic [    G_TAG_W-1:0] i_g_inval_value
);

  mfl_tlb_walk_cache #(
      .ENTRIES (ENTRIES),
      .TAG_W   (S_TAG_W),
      .PREFIX_W(S_PREFIX_W),
      .DATA_W  (S_DATA_W)
  ) u_s_cache (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_lookup_tag    (i_s_lookup_tag),
      .i_lookup_prefix (i_s_lookup_prefix),
      .o_lookup_hit    (o_s_lookup_hit),
      .o_lookup_level  (o_s_lookup_level),
      .o_lookup_data   (o_s_lookup_data),
      .i_install_valid (i_s_install_valid),
      .i_install_tag   (i_s_install_tag),
      .i_install_prefix(i_s_install_prefix),
      .i_install_level (i_s_install_level),
      .i_install_data  (i_s_install_data),
      .i_inval_valid   (i_s_inval_valid),
      .i_inval_mask    (i_s_inval_mask),
      .i_inval_value   (i_s_inval_value)
  );

  mfl_tlb_walk_cache #(
      .ENTRIES (ENTRIES),
      .TAG_W   (G_TAG_W),
      .PREFIX_W(G_PREFIX_W),
      .DATA_W  (G_DATA_W)
  ) u_g_cache (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_lookup_tag    (i_g_lookup_tag),
      .i_lookup_prefix (i_g_lookup_prefix),
      .o_lookup_hit    (o_g_lookup_hit),
      .o_lookup_level  (o_g_lookup_level),
      .o_lookup_data   (o_g_lookup_data),
      .i_install_valid (i_g_install_valid),
      .i_install_tag   (i_g_install_tag),
      .i_install_prefix(i_g_install_prefix),
      .i_install_level (i_g_install_level),
      .i_install_data  (i_g_install_data),
      .i_inval_valid   (i_g_inval_valid),
      .i_inval_mask    (i_g_inval_mask),
      .i_inval_value   (i_g_inval_value)
  );

endmodule
