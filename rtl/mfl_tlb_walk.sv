// Page-table walker: walk contexts over one shared step pipeline, with walk caches and a G-stage TLB.
module mfl_tlb_walk
  import mfl_tlb_pkg::*;
#(
    parameter  int WALKS              = TLB_BUILD_CFG.walks,
    parameter  int WALK_CACHE_ENTRIES = TLB_BUILD_CFG.walk_cache_entries,
    parameter  int GTLB_ENTRIES       = TLB_BUILD_CFG.gtlb_entries,
    localparam int WALK_IDX_W         = $clog2(WALKS)
) (
    input logic i_clk,
    input logic i_rst_n,

    // WALK REQUESTS
    input  logic                          i_walk_valid,
    output logic                          o_walk_ready,
    input  logic      [TLB_WALK_ID_W-1:0] i_walk_id,
    input  tlb_miss_t                     i_walk_miss,

    // WALK RESULTS
    output logic                           o_done_valid,
    input  logic                           i_done_ready,
    output logic       [TLB_WALK_ID_W-1:0] o_done_id,
    output logic                           o_done_marked,
    output tlb_fault_e                     o_done_fault,
    output logic       [    TLB_GPA_W-1:0] o_done_gpa,
    output logic                           o_done_gpa_implicit,
    output tlb_entry_t                     o_done_entry,

    // CONTEXT
    input tlb_ctx_t      i_ctx,
    input logic          i_ctx_change,  // SUM, MXR, a mode, a root or PMP changed
    input tlb_pmp_regs_t i_pmp,

    // PAGE-TABLE READS
    output logic                     o_pte_req_valid,
    input  logic                     i_pte_req_ready,
    output logic [     TLB_PA_W-1:0] o_pte_req_addr,
    output logic [TLB_PTE_TAG_W-1:0] o_pte_req_tag,
    input  logic                     i_pte_resp_valid,
    input  logic [TLB_PTE_TAG_W-1:0] i_pte_resp_tag,
    input  logic [     TLB_XLEN-1:0] i_pte_resp_data,
    input  logic                     i_pte_resp_error,

    // FENCES
    input logic       i_fence_mark,
    input logic       i_fence_apply,
    input tlb_fence_t i_fence
);

  localparam int S_TAG_W = 2 + TLB_ASID_W + TLB_VMID_W;  // VS, Sv48, ASID, VMID
  localparam int G_TAG_W = 1 + TLB_VMID_W;  // Sv48x4, VMID
  localparam int S_PREFIX_W = 27;  // VPN[35:9]
  localparam int G_PREFIX_W = TLB_GPPN_W - TLB_VPN_PART_W;  // GPPN[37:9]
  localparam logic [TLB_LEVEL_W-1:0] TOP_LEVEL = 2'd3;
  localparam tlb_perm_t PERM_ALL = '{r: 1'b1, w: 1'b1, x: 1'b1, u: 1'b1, d: 1'b1};

  // PTE FIELDS
  localparam int PTE_V = 0;
  localparam int PTE_R = 1;
  localparam int PTE_W = 2;
  localparam int PTE_X = 3;
  localparam int PTE_U = 4;
  localparam int PTE_G = 5;
  localparam int PTE_A = 6;
  localparam int PTE_D = 7;
  localparam int PTE_PPN_LSB = 10;
  localparam int PTE_RSVD_LSB = 54;  // bits 60:54
  localparam int PTE_PBMT_LSB = 61;
  localparam int PTE_N = 63;

  typedef enum logic [2:0] {
    WALK_FREE  = 3'd0,
    WALK_READY = 3'd1,  // waits for the step pipeline
    WALK_STEP  = 3'd2,  // in the step pipeline
    WALK_WAIT  = 3'd3,  // PTE read outstanding
    WALK_DONE  = 3'd4   // result waits at o_done
  } walk_state_e;

  typedef enum logic [1:0] {
    STEP_PTE   = 2'd0,  // read a PTE
    STEP_FINAL = 2'd1,  // check the final page and build the entry
    STEP_FAULT = 2'd2   // a fault found in the lookup stage
  } step_kind_e;

  // WALK CONTEXT
  // The S fields walk the S or VS stage (guest physical tables in a nested
  // walk), the G fields the G stage of one guest physical address.
  typedef struct packed {
    walk_state_e              state;
    logic                     marked;
    logic [TLB_WALK_ID_W-1:0] id;
    tlb_miss_t                miss;
    logic                     s_sv48;
    logic                     g_sv48;
    logic                     g_bare;        // hgatp Bare, guest physical is physical
    logic [TLB_PPN_W-1:0]     g_root;
    logic                     sum;
    logic                     mxr_s;
    logic                     mxr_g;
    logic [TLB_LEVEL_W-1:0]   s_level;       // level of the table read next
    logic [TLB_PPN_W-1:0]     s_table;
    logic                     s_global;
    logic                     s_done;        // S or VS leaf found, or no such stage
    logic [TLB_LEVEL_W-1:0]   s_leaf_level;
    logic [TLB_PPN_W-1:0]     s_leaf_ppn;    // (guest) physical page of the page asked
    tlb_perm_t                s_perm;
    logic                     g_active;      // a G-stage walk is in progress
    logic                     g_final;       // it translates the final address
    logic [TLB_GPA_W-1:0]     g_target;
    logic [TLB_LEVEL_W-1:0]   g_level;
    logic [TLB_PPN_W-1:0]     g_table;
    logic                     g_pa_valid;    // g_target translated
    logic [TLB_PPN_W-1:0]     g_pa_ppn;
  } walk_ctx_t;

  typedef struct packed {
    tlb_fault_e           fault;
    logic [TLB_GPA_W-1:0] gpa;
    logic                 gpa_implicit;
    tlb_entry_t           entry;
  } walk_result_t;

  typedef struct packed {
    logic [WALK_IDX_W-1:0]  index;
    step_kind_e             kind;
    logic [TLB_PA_W-1:0]    addr;
    tlb_fault_e             fault;
    logic [TLB_GPA_W-1:0]   gpa;
    logic                   gpa_implicit;
    logic [TLB_LEVEL_W-1:0] g_level;
    tlb_perm_t              g_perm;
  } step_t;

  // HELPERS
  function automatic logic [TLB_PPN_W-1:0] low_mask(input logic [TLB_LEVEL_W-1:0] level);
    logic [TLB_PPN_W-1:0] mask;
    mask = '0;
    for (int bit_index = 0; bit_index < TLB_PPN_W; bit_index++) begin
      if (bit_index < TLB_VPN_PART_W * int'(level)) mask[bit_index] = 1'b1;
    end
    return mask;
  endfunction

  function automatic logic [TLB_PPN_W-1:0] merge_page(input logic [TLB_PPN_W-1:0] leaf,
                                                      input logic [TLB_PPN_W-1:0] page,
                                                      input logic [TLB_LEVEL_W-1:0] level);
    return (leaf & ~low_mask(level)) | (page & low_mask(level));
  endfunction

  function automatic logic [TLB_PA_W-1:0] s_pte_addr(input logic [TLB_PPN_W-1:0] table_ppn,
                                                     input logic [TLB_VPN_W-1:0] vpn,
                                                     input logic [TLB_LEVEL_W-1:0] level);
    logic [TLB_VPN_PART_W-1:0] index;
    index = vpn[TLB_VPN_PART_W*level+:TLB_VPN_PART_W];
    return {table_ppn, index, 3'b000};
  endfunction

  // The root table of Sv39x4 and Sv48x4 is 16 KiB, indexed by two more bits.
  function automatic logic [TLB_PA_W-1:0] g_pte_addr(
      input logic [TLB_PPN_W-1:0] table_ppn, input logic [TLB_GPPN_W-1:0] gppn,
      input logic [TLB_LEVEL_W-1:0] level, input logic sv48);
    logic [TLB_VPN_PART_W+1:0] index;
    logic [    TLB_GPPN_W+1:0] page_bits;
    logic                      root;
    page_bits = {2'b00, gppn};
    index = page_bits[TLB_VPN_PART_W*level+:TLB_VPN_PART_W+2];
    root = level == (sv48 ? 2'd3 : 2'd2);
    if (root) return {table_ppn[TLB_PPN_W-1:2], index, 3'b000};
    return {table_ppn, index[TLB_VPN_PART_W-1:0], 3'b000};
  endfunction

  // VPN[51:26] is VA[63:38]
  function automatic logic canonical(input logic [TLB_VPN_W-27:0] high, input logic sv48);
    if (sv48) return high[TLB_VPN_W-27:9] == '0 || high[TLB_VPN_W-27:9] == '1;
    return high == '0 || high == '1;
  endfunction

  // A guest physical page of Sv48x4 has 38 bits and one of Sv39x4 29
  function automatic logic gpa_fits(input logic [TLB_PPN_W-1:0] page, input logic sv48);
    logic [TLB_PPN_W-1:0] high;
    high = page >> 29;
    if (sv48) high = page >> TLB_GPPN_W;
    return high == '0;
  endfunction

  function automatic logic s_allowed(input tlb_perm_t perm, input tlb_access_e access,
                                     input tlb_priv_e priv, input logic sum, input logic mxr);
    logic kind_ok;
    logic priv_ok;
    case (access)
      ACCESS_WRITE: kind_ok = perm.w && perm.d;
      ACCESS_EXEC:  kind_ok = perm.x;
      default:      kind_ok = perm.r || (perm.x && mxr);
    endcase
    if (priv == PRIV_U) priv_ok = perm.u;
    else if (access == ACCESS_EXEC) priv_ok = !perm.u;
    else priv_ok = !perm.u || sum;
    return kind_ok && priv_ok;
  endfunction

  function automatic logic g_allowed(input tlb_perm_t perm, input tlb_access_e access,
                                     input logic mxr);
    case (access)
      ACCESS_WRITE: return perm.u && perm.w && perm.d;
      ACCESS_EXEC:  return perm.u && perm.x;
      default:      return perm.u && (perm.r || (perm.x && mxr));
    endcase
  endfunction

  function automatic logic pmp_allows(input tlb_pmp_perm_t perm, input tlb_access_e access);
    case (access)
      ACCESS_WRITE: return perm.w;
      ACCESS_EXEC:  return perm.x;
      default:      return perm.r;
    endcase
  endfunction

  function automatic tlb_entry_t make_entry(
      input logic [TLB_VPN_W-1:0] vpn, input tlb_regime_e regime, input logic [TLB_ASID_W-1:0] asid,
      input logic [TLB_VMID_W-1:0] vmid, input logic global_map,
      input logic [TLB_LEVEL_W-1:0] s_level, input tlb_perm_t s_perm,
      input logic [TLB_LEVEL_W-1:0] g_level, input tlb_perm_t g_perm,
      input logic [TLB_LEVEL_W-1:0] level, input logic [TLB_PPN_W-1:0] ppn,
      input tlb_pmp_perm_t pmp);
    tlb_entry_t entry;
    entry.vpn = vpn & ~{{(TLB_VPN_W - TLB_PPN_W) {1'b0}}, low_mask(level)};
    entry.regime = regime;
    entry.asid = asid;
    entry.vmid = vmid;
    entry.global_map = global_map;
    entry.level = level;
    case (regime)
      REGIME_SATP, REGIME_VS: entry.leaf_level = s_level;
      REGIME_G: entry.leaf_level = g_level;
      default: entry.leaf_level = '0;
    endcase
    entry.ppn = ppn;
    entry.s_perm = s_perm;
    entry.g_perm = g_perm;
    entry.pmp = pmp;
    return entry;
  endfunction

  function automatic logic [WALK_IDX_W-1:0] pick(input logic [WALKS-1:0] candidates,
                                                 input logic [WALK_IDX_W-1:0] start);
    logic [WALK_IDX_W-1:0] chosen;
    int                    index;
    chosen = start;
    for (int offset = WALKS - 1; offset >= 0; offset--) begin
      index = int'(start) + offset;
      if (index >= WALKS) index = index - WALKS;
      if (candidates[index]) chosen = WALK_IDX_W'(index);
    end
    return chosen;
  endfunction

  // STATE
  walk_ctx_t    [      WALKS-1:0] ctx_r;
  walk_ctx_t    [      WALKS-1:0] ctx_nxt;
  walk_result_t [      WALKS-1:0] result_r;
  walk_result_t [      WALKS-1:0] result_nxt;
  logic                           fence_pending_r;
  logic                           fence_pending_nxt;

  // RESPONSE AND FENCE SIGNALS
  logic         [ WALK_IDX_W-1:0] resp_index;
  walk_ctx_t                      resp_ctx;
  walk_ctx_t                      resp_ctx_nxt;
  walk_result_t                   resp_result;
  logic         [TLB_LEVEL_W-1:0] resp_level;
  logic         [  TLB_PPN_W-1:0] pte_ppn;
  tlb_perm_t                      pte_perm;
  logic                           pte_global;
  logic                           pte_accessed;
  logic                           pte_invalid;
  logic                           pte_leaf;
  logic                           pte_misaligned;
  logic                           leaf_allowed;
  logic                           install_ok;
  logic                           s_install_valid;
  logic         [    S_TAG_W-1:0] s_install_tag;
  logic         [ S_PREFIX_W-1:0] s_install_prefix;
  logic         [TLB_LEVEL_W-1:0] s_install_level;
  logic         [  TLB_PPN_W-1:0] s_install_ppn;
  logic                           s_install_global;
  logic                           g_install_valid;
  logic                           gtlb_install_valid;

  logic                           s_inval_valid;
  logic         [    S_TAG_W-1:0] s_inval_mask;
  logic         [    S_TAG_W-1:0] s_inval_value;
  logic                           g_inval_valid;
  logic         [    G_TAG_W-1:0] g_inval_mask;
  logic         [    G_TAG_W-1:0] g_inval_value;
  logic                           gtlb_inval_valid;
  logic                           fence_all;

  logic         [      WALKS-1:0] free_vec;
  logic         [      WALKS-1:0] ready_vec;
  logic         [      WALKS-1:0] done_vec;
  logic         [      WALKS-1:0] fence_hit;

  always_comb begin
    for (int w = 0; w < WALKS; w++) begin
      free_vec[w]  = ctx_r[w].state == WALK_FREE;
      ready_vec[w] = ctx_r[w].state == WALK_READY && !ctx_r[w].marked;
      done_vec[w]  = ctx_r[w].state == WALK_DONE;
    end
  end

  // FENCE SCOPE
  // A fence marks the walks whose result it could remove. The leaf of a walk
  // lies at or below the table it reads next, so an address is compared at
  // that level, or at the leaf's once the S or VS leaf is known.
  always_comb begin
    for (int w = 0; w < WALKS; w++) begin
      logic [TLB_LEVEL_W-1:0] bound;
      logic [ TLB_LEVELS-1:0] levels;
      bound = ctx_r[w].s_done ? ctx_r[w].s_leaf_level : ctx_r[w].s_level;
      levels = fence_walk_levels(ctx_r[w].miss, i_fence);
      fence_hit[w] = i_fence_mark && ctx_r[w].state != WALK_FREE && levels[bound];
    end
  end

  // A walk that starts between a fence's mark and its application may use
  // walk-cache entries that the fence removes, so it is marked as well when
  // the fence names it.
  assign fence_pending_nxt = i_fence_mark || (fence_pending_r && !i_fence_apply);

  // WALK START
  // The S or VS walk cache is looked up in the cycle of the request.
  logic                           accept;
  logic         [ WALK_IDX_W-1:0] accept_index;
  walk_ctx_t                      start_ctx;
  walk_result_t                   start_result;
  logic                           start_fault;
  logic         [ TLB_LEVELS-1:0] start_levels;
  logic         [    S_TAG_W-1:0] start_tag;
  logic                           s_cache_hit;
  logic         [TLB_LEVEL_W-1:0] s_cache_level;
  logic         [  TLB_PPN_W-1:0] s_cache_ppn;
  logic                           s_cache_global;
  logic         [    TLB_PPN_W:0] s_cache_data;

  assign o_walk_ready = i_rst_n && |free_vec;
  assign accept = i_walk_valid && o_walk_ready;
  assign accept_index = pick(free_vec, '0);

  always_comb begin
    logic virt;
    virt = i_walk_miss.regime == REGIME_VS;
    start_tag = {
      virt,
      (virt ? i_ctx.vsatp_mode : i_ctx.satp_mode) == MODE_SV48,
      i_walk_miss.asid,
      i_walk_miss.vmid
    };
  end

  assign start_levels = fence_walk_levels(i_walk_miss, i_fence);

  always_comb begin
    start_ctx = '0;
    start_result = '0;
    start_fault = 1'b0;
    start_ctx.state = WALK_READY;
    start_ctx.marked = (i_fence_mark || fence_pending_r) && start_levels[TOP_LEVEL];
    start_ctx.id = i_walk_id;
    start_ctx.miss = i_walk_miss;
    start_ctx.g_sv48 = i_ctx.hgatp_mode == MODE_SV48;
    start_ctx.g_bare = i_ctx.hgatp_mode == MODE_BARE;
    start_ctx.g_root = i_ctx.hgatp_ppn;
    start_ctx.mxr_g = i_ctx.mxr;
    start_ctx.s_perm = PERM_ALL;
    case (i_walk_miss.regime)
      REGIME_SATP, REGIME_VS: begin
        start_ctx.s_sv48 = start_tag[S_TAG_W-2];
        start_ctx.sum = (i_walk_miss.regime == REGIME_VS) ? i_ctx.vs_sum : i_ctx.sum;
        start_ctx.mxr_s = i_ctx.mxr || (i_walk_miss.regime == REGIME_VS && i_ctx.vs_mxr);
        start_ctx.s_level = s_cache_hit ? s_cache_level : (start_ctx.s_sv48 ? 2'd3 : 2'd2);
        start_ctx.s_table = s_cache_hit ? s_cache_ppn :
            (i_walk_miss.regime == REGIME_VS ? i_ctx.vsatp_ppn : i_ctx.satp_ppn);
        start_ctx.s_global = s_cache_hit && s_cache_global;
        if (!canonical(i_walk_miss.vpn[TLB_VPN_W-1:26], start_ctx.s_sv48)) begin
          start_fault = 1'b1;
          start_result.fault = FAULT_PAGE;
        end
      end
      REGIME_G: begin
        start_ctx.s_done = 1'b1;
        start_ctx.s_leaf_level = TOP_LEVEL;
        start_ctx.s_leaf_ppn = i_walk_miss.vpn[TLB_PPN_W-1:0];
        if (start_ctx.g_bare && i_walk_miss.vpn[TLB_VPN_W-1:TLB_PPN_W] != '0) begin
          start_fault = 1'b1;
          start_result.fault = FAULT_ACCESS;
        end else if (i_walk_miss.vpn[TLB_VPN_W-1:TLB_PPN_W] != '0 || !gpa_fits(
                i_walk_miss.vpn[TLB_PPN_W-1:0], start_ctx.g_sv48
            )) begin
          start_fault = 1'b1;
          start_result.fault = FAULT_GUEST;
          start_result.gpa = {i_walk_miss.vpn[TLB_GPPN_W-1:0], TLB_OFFSET_W'(0)};
        end
      end
      default: begin
        // M-mode and Bare: the page is the VA's, which must fit the PA
        start_ctx.s_done = 1'b1;
        start_ctx.s_leaf_ppn = i_walk_miss.vpn[TLB_PPN_W-1:0];
        if (i_walk_miss.vpn[TLB_VPN_W-1:TLB_PPN_W] != '0) begin
          start_fault = 1'b1;
          start_result.fault = FAULT_ACCESS;
        end
      end
    endcase
    if (start_fault) start_ctx.state = WALK_DONE;

    // A miss whose regime no longer matches the context comes from an access
    // that the core has flushed before changing the context. It is returned
    // as marked, so that nothing is installed under its old tags.
    case (i_walk_miss.regime)
      REGIME_SATP: begin
        if (i_ctx.satp_mode == MODE_BARE || i_ctx.satp_asid != i_walk_miss.asid) begin
          start_ctx.marked = 1'b1;
        end
      end
      REGIME_VS: begin
        if (i_ctx.vsatp_mode == MODE_BARE || i_ctx.vsatp_asid != i_walk_miss.asid ||
            i_ctx.hgatp_vmid != i_walk_miss.vmid) begin
          start_ctx.marked = 1'b1;
        end
      end
      REGIME_G: begin
        if (i_ctx.vsatp_mode != MODE_BARE || i_ctx.hgatp_vmid != i_walk_miss.vmid) begin
          start_ctx.marked = 1'b1;
        end
      end
      default: ;
    endcase
  end

  assign {s_cache_global, s_cache_ppn} = s_cache_data;

  mfl_tlb_walk_cache #(
      .ENTRIES (WALK_CACHE_ENTRIES),
      .TAG_W   (S_TAG_W),
      .PREFIX_W(S_PREFIX_W),
      .DATA_W  (TLB_PPN_W + 1)
  ) u_s_cache (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_lookup_tag    (start_tag),
      .i_lookup_prefix (i_walk_miss.vpn[TLB_VPN_PART_W+:S_PREFIX_W]),
      .o_lookup_hit    (s_cache_hit),
      .o_lookup_level  (s_cache_level),
      .o_lookup_data   (s_cache_data),
      .i_install_valid (s_install_valid),
      .i_install_tag   (s_install_tag),
      .i_install_prefix(s_install_prefix),
      .i_install_level (s_install_level),
      .i_install_data  ({s_install_global, s_install_ppn}),
      .i_inval_valid   (s_inval_valid),
      .i_inval_mask    (s_inval_mask),
      .i_inval_value   (s_inval_value)
  );

  // LOOKUP STAGE
  // A ready walk takes its next step. A guest physical address is translated
  // here by the G-stage TLB, and on a miss the G-stage walk starts at once
  // from the G walk cache, so its first PTE read follows without a bubble.
  logic                        step_fire;
  logic      [ WALK_IDX_W-1:0] step_index;
  logic      [ WALK_IDX_W-1:0] step_rr_r;
  walk_ctx_t                   step_ctx;
  walk_ctx_t                   step_ctx_nxt;
  step_t                       step;
  logic      [   TLB_PA_W-1:0] s_pte_gpa;
  logic      [   TLB_PA_W-1:0] final_gpa;
  logic      [  TLB_GPA_W-1:0] g_key;
  logic                        gtlb_hit;
  logic      [TLB_LEVEL_W-1:0] gtlb_level;
  logic      [  TLB_PPN_W-1:0] gtlb_ppn;
  tlb_perm_t                   gtlb_perm;
  logic                        g_cache_hit;
  logic      [TLB_LEVEL_W-1:0] g_cache_level;
  logic      [  TLB_PPN_W-1:0] g_cache_ppn;
  logic      [TLB_LEVEL_W-1:0] g_start_level;
  logic      [  TLB_PPN_W-1:0] g_start_table;
  logic                        nested;

  assign step_fire = |ready_vec;
  assign step_index = pick(ready_vec, step_rr_r);
  assign step_ctx = ctx_r[step_index];

  assign s_pte_gpa = s_pte_addr(step_ctx.s_table, step_ctx.miss.vpn, step_ctx.s_level);
  assign final_gpa = {step_ctx.s_leaf_ppn, TLB_OFFSET_W'(0)};
  assign g_key = step_ctx.s_done ? final_gpa[TLB_GPA_W-1:0] : s_pte_gpa[TLB_GPA_W-1:0];
  assign nested = (step_ctx.miss.regime == REGIME_VS || step_ctx.miss.regime == REGIME_G) &&
      !step_ctx.g_bare;
  assign g_start_level = g_cache_hit ? g_cache_level : (step_ctx.g_sv48 ? 2'd3 : 2'd2);
  assign g_start_table = g_cache_hit ? g_cache_ppn : step_ctx.g_root;

  mfl_tlb_walk_gtlb #(
      .ENTRIES(GTLB_ENTRIES)
  ) u_gtlb (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_lookup_vmid     (step_ctx.miss.vmid),
      .i_lookup_gppn     (g_key[TLB_OFFSET_W+:TLB_GPPN_W]),
      .o_lookup_hit      (gtlb_hit),
      .o_lookup_level    (gtlb_level),
      .o_lookup_ppn      (gtlb_ppn),
      .o_lookup_perm     (gtlb_perm),
      .i_install_valid   (gtlb_install_valid),
      .i_install_vmid    (resp_ctx.miss.vmid),
      .i_install_gppn    (resp_ctx.g_target[TLB_OFFSET_W+:TLB_GPPN_W]),
      .i_install_level   (resp_level),
      .i_install_ppn     (pte_ppn),
      .i_install_perm    (pte_perm),
      .i_inval_valid     (gtlb_inval_valid),
      .i_inval_vmid_valid(i_fence.vmid_valid),
      .i_inval_vmid      (i_fence.vmid),
      .i_inval_page_valid(i_fence.page_valid),
      .i_inval_gppn      (i_fence.page[TLB_GPPN_W-1:0])
  );

  mfl_tlb_walk_cache #(
      .ENTRIES (WALK_CACHE_ENTRIES),
      .TAG_W   (G_TAG_W),
      .PREFIX_W(G_PREFIX_W),
      .DATA_W  (TLB_PPN_W)
  ) u_g_cache (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_lookup_tag    ({step_ctx.g_sv48, step_ctx.miss.vmid}),
      .i_lookup_prefix (g_key[TLB_OFFSET_W+TLB_VPN_PART_W+:G_PREFIX_W]),
      .o_lookup_hit    (g_cache_hit),
      .o_lookup_level  (g_cache_level),
      .o_lookup_data   (g_cache_ppn),
      .i_install_valid (g_install_valid),
      .i_install_tag   ({resp_ctx.g_sv48, resp_ctx.miss.vmid}),
      .i_install_prefix(resp_ctx.g_target[TLB_OFFSET_W+TLB_VPN_PART_W+:G_PREFIX_W]),
      .i_install_level (resp_level - 1'b1),
      .i_install_data  (pte_ppn),
      .i_inval_valid   (g_inval_valid),
      .i_inval_mask    (g_inval_mask),
      .i_inval_value   (g_inval_value)
  );

  always_comb begin
    logic start_g_walk;
    start_g_walk = 1'b0;
    step_ctx_nxt = step_ctx;
    step_ctx_nxt.state = WALK_STEP;
    step = '0;
    step.index = step_index;
    step.kind = STEP_PTE;
    step.g_level = TOP_LEVEL;
    step.g_perm = PERM_ALL;
    if (step_ctx.g_active) begin
      step.addr = g_pte_addr(
        step_ctx.g_table,
        step_ctx.g_target[TLB_GPA_W-1:TLB_OFFSET_W],
        step_ctx.g_level,
        step_ctx.g_sv48
      );
    end else if (!step_ctx.s_done) begin
      if (!nested) begin
        step.addr = s_pte_gpa;
      end else if (step_ctx.g_pa_valid) begin
        step.addr = {step_ctx.g_pa_ppn, s_pte_gpa[TLB_OFFSET_W-1:0]};
      end else if (!gpa_fits(s_pte_gpa[TLB_PA_W-1:TLB_OFFSET_W], step_ctx.g_sv48)) begin
        step.kind = STEP_FAULT;
        step.fault = FAULT_GUEST;
        step.gpa = s_pte_gpa[TLB_GPA_W-1:0];
        step.gpa_implicit = 1'b1;
      end else if (gtlb_hit && g_allowed(gtlb_perm, ACCESS_READ, step_ctx.mxr_g)) begin
        step.addr = {gtlb_ppn, s_pte_gpa[TLB_OFFSET_W-1:0]};
      end else begin
        start_g_walk = 1'b1;
      end
    end else if (!nested) begin
      step.kind = STEP_FINAL;
      step.addr = final_gpa;
    end else if (!gpa_fits(step_ctx.s_leaf_ppn, step_ctx.g_sv48)) begin
      step.kind  = STEP_FAULT;
      step.fault = FAULT_GUEST;
      step.gpa   = final_gpa[TLB_GPA_W-1:0];
    end else if (gtlb_hit && g_allowed(gtlb_perm, step_ctx.miss.access, step_ctx.mxr_g)) begin
      step.kind = STEP_FINAL;
      step.addr = {gtlb_ppn, TLB_OFFSET_W'(0)};
      step.g_level = gtlb_level;
      step.g_perm = gtlb_perm;
    end else begin
      start_g_walk = 1'b1;
    end

    // A G-stage entry that would deny the access is walked again, so that
    // every fault comes from a fresh PTE read.
    if (start_g_walk) begin
      step_ctx_nxt.g_active = 1'b1;
      step_ctx_nxt.g_final = step_ctx.s_done;
      step_ctx_nxt.g_target = g_key;
      step_ctx_nxt.g_level = g_start_level;
      step_ctx_nxt.g_table = g_start_table;
      step.addr = g_pte_addr(g_start_table, g_key[TLB_GPA_W-1:TLB_OFFSET_W], g_start_level,
                             step_ctx.g_sv48);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      step_rr_r <= '0;
    end else if (step_fire) begin
      step_rr_r <= (int'(step_index) == WALKS - 1) ? '0 : step_index + 1'b1;
    end
  end

  // CHECK STAGE
  // PMP check of the PTE address as an S-mode read, or of the final page for
  // the access. A PTE read goes to the request queue.
  logic                            check_valid_r;
  step_t                           check_r;
  walk_ctx_t                       check_ctx;
  walk_ctx_t                       check_ctx_nxt;
  walk_result_t                    check_result;
  tlb_pmp_perm_t                   pmp_perm;
  logic                            pmp_allowed;
  logic          [TLB_LEVEL_W-1:0] final_level;
  logic                            split;
  logic                            req_push;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      check_valid_r <= 1'b0;
      check_r <= '0;
    end else begin
      check_valid_r <= step_fire;
      check_r <= step;
    end
  end

  assign check_ctx = ctx_r[check_r.index];

  mfl_tlb_pmp u_pmp (
      .i_pmp   (i_pmp),
      .i_ppn   (check_r.addr[TLB_PA_W-1:TLB_OFFSET_W]),
      .i_m_mode(check_r.kind == STEP_FINAL && check_ctx.miss.regime == REGIME_M),
      .o_perm  (pmp_perm)
  );

  // Combined entries take the smaller of the two stages' page sizes
  assign final_level = (check_ctx.s_leaf_level < check_r.g_level) ? check_ctx.s_leaf_level :
      check_r.g_level;

  mfl_tlb_walk_split u_split (
      .i_pmp  (i_pmp),
      .i_ppn  (check_r.addr[TLB_PA_W-1:TLB_OFFSET_W]),
      .i_level(final_level),
      .o_split(split)
  );

  always_comb begin
    logic [TLB_LEVEL_W-1:0] level;
    pmp_allowed =
        pmp_allows(pmp_perm, (check_r.kind == STEP_FINAL) ? check_ctx.miss.access : ACCESS_READ);
    level = split ? '0 : final_level;

    check_ctx_nxt = check_ctx;
    check_ctx_nxt.state = WALK_DONE;
    check_result = '0;
    req_push = 1'b0;
    if (check_ctx.marked) begin
      check_result.fault = FAULT_NONE;
    end else if (check_r.kind == STEP_FAULT) begin
      check_result.fault = check_r.fault;
      check_result.gpa = check_r.gpa;
      check_result.gpa_implicit = check_r.gpa_implicit;
    end else if (!pmp_allowed) begin
      check_result.fault = FAULT_ACCESS;
    end else if (check_r.kind == STEP_PTE) begin
      check_ctx_nxt.state = WALK_WAIT;
      req_push = check_valid_r;
    end
    check_result.entry = make_entry(
      check_ctx.miss.vpn,
      check_ctx.miss.regime,
      check_ctx.miss.asid,
      check_ctx.miss.vmid,
      check_ctx.s_global,
      check_ctx.s_leaf_level,
      check_ctx.s_perm,
      check_r.g_level,
      check_r.g_perm,
      level,
      check_r.addr[TLB_PA_W-1:TLB_OFFSET_W],
      pmp_perm
    );
  end

  // PTE REQUEST QUEUE
  // Each walk has at most one read queued or outstanding, so the queue of
  // WALKS entries never fills and the check stage never stalls.
  logic [     WALKS-1:0][  TLB_PA_W-1:0] req_addr_r;
  logic [     WALKS-1:0][WALK_IDX_W-1:0] req_tag_r;
  logic [WALK_IDX_W-1:0]                 req_head_r;
  logic [WALK_IDX_W-1:0]                 req_tail_r;
  logic [  WALK_IDX_W:0]                 req_count_r;
  logic                                  req_pop;

  assign o_pte_req_valid = i_rst_n && req_count_r != '0;
  assign o_pte_req_addr = req_addr_r[req_head_r];
  assign o_pte_req_tag = TLB_PTE_TAG_W'(req_tag_r[req_head_r]);
  assign req_pop = o_pte_req_valid && i_pte_req_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_head_r  <= '0;
      req_tail_r  <= '0;
      req_count_r <= '0;
    end else begin
      if (req_pop) req_head_r <= (int'(req_head_r) == WALKS - 1) ? '0 : req_head_r + 1'b1;
      if (req_push) req_tail_r <= (int'(req_tail_r) == WALKS - 1) ? '0 : req_tail_r + 1'b1;
      req_count_r <= req_count_r + (WALK_IDX_W + 1)'(req_push) - (WALK_IDX_W + 1)'(req_pop);
    end
  end

  always_ff @(posedge i_clk) begin
    if (req_push) begin
      req_addr_r[req_tail_r] <= check_r.addr;
      req_tag_r[req_tail_r]  <= check_r.index;
    end
  end

  // RESPONSE DECODE
  // The response is checked in the cycle it arrives and the walk is ready
  // for its next step in the following cycle.
  assign resp_index = i_pte_resp_tag[WALK_IDX_W-1:0];
  assign resp_ctx = ctx_r[resp_index];
  assign resp_level = resp_ctx.g_active ? resp_ctx.g_level : resp_ctx.s_level;
  assign pte_ppn = i_pte_resp_data[PTE_PPN_LSB+:TLB_PPN_W];
  assign pte_perm = '{
          r: i_pte_resp_data[PTE_R],
          w: i_pte_resp_data[PTE_W],
          x: i_pte_resp_data[PTE_X],
          u: i_pte_resp_data[PTE_U],
          d: i_pte_resp_data[PTE_D]
      };
  assign pte_global = i_pte_resp_data[PTE_G];
  assign pte_accessed = i_pte_resp_data[PTE_A];

  // Svnapot and Svpbmt are not supported, so N and PBMT make the PTE reserved
  assign pte_invalid = !i_pte_resp_data[PTE_V] || (!pte_perm.r && pte_perm.w) ||
      i_pte_resp_data[PTE_RSVD_LSB+:7] != '0 || i_pte_resp_data[PTE_PBMT_LSB+:2] != '0 ||
      i_pte_resp_data[PTE_N];
  assign pte_leaf = pte_perm.r || pte_perm.x;
  assign pte_misaligned = (pte_ppn & low_mask(resp_level)) != '0;

  // FINAL CHECK ON THE RESPONSE
  // A leaf that ends the walk (the S or VS leaf without a G stage, or the
  // G-stage leaf of the final address) is checked against PMP and built into
  // the entry in the response cycle, so the result follows one cycle later.
  logic                            resp_nested;
  logic                            resp_final;
  logic          [  TLB_PPN_W-1:0] resp_final_ppn;
  logic          [TLB_LEVEL_W-1:0] resp_s_level;
  logic          [TLB_LEVEL_W-1:0] resp_g_level;
  logic          [TLB_LEVEL_W-1:0] resp_comb_level;
  tlb_perm_t                       resp_s_perm;
  tlb_perm_t                       resp_g_perm;
  logic                            resp_global;
  tlb_pmp_perm_t                   resp_pmp_perm;
  logic                            resp_split;

  assign resp_nested = (resp_ctx.miss.regime == REGIME_VS || resp_ctx.miss.regime == REGIME_G) &&
      !resp_ctx.g_bare;
  assign resp_final = pte_leaf && (resp_ctx.g_active ? resp_ctx.g_final : !resp_nested);

  always_comb begin
    if (resp_ctx.g_active) begin
      resp_final_ppn =
          merge_page(pte_ppn, TLB_PPN_W'(resp_ctx.g_target[TLB_GPA_W-1:TLB_OFFSET_W]), resp_level);
      resp_s_level = resp_ctx.s_leaf_level;
      resp_s_perm = resp_ctx.s_perm;
      resp_g_level = resp_level;
      resp_g_perm = pte_perm;
      resp_global = resp_ctx.s_global;
    end else begin
      resp_final_ppn = merge_page(pte_ppn, resp_ctx.miss.vpn[TLB_PPN_W-1:0], resp_level);
      resp_s_level = resp_level;
      resp_s_perm = pte_perm;
      resp_g_level = TOP_LEVEL;
      resp_g_perm = PERM_ALL;
      resp_global = resp_ctx.s_global || pte_global;
    end
    resp_comb_level = (resp_s_level < resp_g_level) ? resp_s_level : resp_g_level;
  end

  // Walks never read a PTE in the M regime, so S-mode rules apply
  mfl_tlb_pmp u_resp_pmp (
      .i_pmp   (i_pmp),
      .i_ppn   (resp_final_ppn),
      .i_m_mode(1'b0),
      .o_perm  (resp_pmp_perm)
  );

  mfl_tlb_walk_split u_resp_split (
      .i_pmp  (i_pmp),
      .i_ppn  (resp_final_ppn),
      .i_level(resp_comb_level),
      .o_split(resp_split)
  );

  // Svade: A clear faults, and D clear faults a store
  always_comb begin
    if (resp_ctx.g_active) begin
      leaf_allowed = g_allowed(pte_perm, resp_ctx.g_final ? resp_ctx.miss.access : ACCESS_READ,
                               resp_ctx.mxr_g);
    end else begin
      leaf_allowed = s_allowed(pte_perm, resp_ctx.miss.access, resp_ctx.miss.priv, resp_ctx.sum,
                               resp_ctx.mxr_s);
    end
    leaf_allowed = leaf_allowed && pte_accessed;
  end

  assign install_ok = i_pte_resp_valid && !resp_ctx.marked && !fence_hit[resp_index] &&
      !i_pte_resp_error && !pte_invalid && resp_level != '0;

  always_comb begin
    resp_ctx_nxt = resp_ctx;
    resp_result = '0;
    resp_ctx_nxt.state = WALK_DONE;
    if (resp_ctx.marked) begin
      resp_result.fault = FAULT_NONE;
    end else if (i_pte_resp_error) begin
      resp_result.fault = FAULT_ACCESS;
    end else if (pte_invalid || (!pte_leaf && resp_level == '0) ||
                 (pte_leaf && (pte_misaligned || !leaf_allowed))) begin
      resp_result.fault = resp_ctx.g_active ? FAULT_GUEST : FAULT_PAGE;
      if (resp_ctx.g_active) begin
        resp_result.gpa = resp_ctx.g_final ?
            {resp_ctx.g_target[TLB_GPA_W-1:TLB_OFFSET_W], TLB_OFFSET_W'(0)} : resp_ctx.g_target;
        resp_result.gpa_implicit = !resp_ctx.g_final;
      end
    end else if (resp_final) begin
      if (!pmp_allows(resp_pmp_perm, resp_ctx.miss.access)) begin
        resp_result.fault = FAULT_ACCESS;
      end else begin
        resp_result.entry = make_entry(
          resp_ctx.miss.vpn,
          resp_ctx.miss.regime,
          resp_ctx.miss.asid,
          resp_ctx.miss.vmid,
          resp_global,
          resp_s_level,
          resp_s_perm,
          resp_g_level,
          resp_g_perm,
          resp_split ? '0 : resp_comb_level,
          resp_final_ppn,
          resp_pmp_perm
        );
      end
    end else begin
      resp_ctx_nxt.state = WALK_READY;
      if (!pte_leaf && resp_ctx.g_active) begin
        resp_ctx_nxt.g_level = resp_level - 1'b1;
        resp_ctx_nxt.g_table = pte_ppn;
      end else if (!pte_leaf) begin
        resp_ctx_nxt.s_level = resp_level - 1'b1;
        resp_ctx_nxt.s_table = pte_ppn;
        resp_ctx_nxt.s_global = resp_ctx.s_global || pte_global;
        resp_ctx_nxt.g_pa_valid = 1'b0;
      end else if (resp_ctx.g_active) begin
        resp_ctx_nxt.g_active = 1'b0;
        resp_ctx_nxt.g_pa_valid = 1'b1;
        resp_ctx_nxt.g_pa_ppn = merge_page(
            pte_ppn, TLB_PPN_W'(resp_ctx.g_target[TLB_GPA_W-1:TLB_OFFSET_W]), resp_level);
      end else begin
        resp_ctx_nxt.s_done = 1'b1;
        resp_ctx_nxt.s_leaf_level = resp_level;
        resp_ctx_nxt.s_leaf_ppn = merge_page(pte_ppn, resp_ctx.miss.vpn[TLB_PPN_W-1:0], resp_level);
        resp_ctx_nxt.s_perm = pte_perm;
        resp_ctx_nxt.s_global = resp_ctx.s_global || pte_global;
        resp_ctx_nxt.g_pa_valid = 1'b0;
      end
    end
  end

  // Non-leaf entries to the walk caches, G-stage leaves to the G-stage TLB
  assign s_install_valid = install_ok && !pte_leaf && !resp_ctx.g_active;
  assign s_install_tag = {
    resp_ctx.miss.regime == REGIME_VS, resp_ctx.s_sv48, resp_ctx.miss.asid, resp_ctx.miss.vmid
  };
  assign s_install_prefix = resp_ctx.miss.vpn[TLB_VPN_PART_W+:S_PREFIX_W];
  assign s_install_level = resp_level - 1'b1;
  assign s_install_ppn = pte_ppn;
  assign s_install_global = resp_ctx.s_global || pte_global;
  assign g_install_valid = install_ok && !pte_leaf && resp_ctx.g_active;
  assign gtlb_install_valid = i_pte_resp_valid && !resp_ctx.marked && !fence_hit[resp_index] &&
      !i_pte_resp_error && !pte_invalid && pte_leaf && resp_ctx.g_active && !pte_misaligned &&
      pte_perm.u && pte_accessed;

  // FENCE APPLICATION
  // Address fences order leaf entries only and leave the walk caches alone.
  // HFENCE.GVMA also removes the VS walk cache entries of its VMID, because
  // their table addresses are guest physical.
  assign fence_all = i_fence.kind == FENCE_SFENCE_VMA && !i_fence.page_valid && !i_fence.asid_valid;

  always_comb begin
    s_inval_valid = 1'b0;
    s_inval_mask = '0;
    s_inval_value = {1'b1, 1'b0, i_fence.asid, i_fence.vmid};
    g_inval_valid = 1'b0;
    g_inval_mask = '0;
    g_inval_value = {1'b0, i_fence.vmid};
    gtlb_inval_valid = 1'b0;
    case (i_fence.kind)
      FENCE_SFENCE_VMA: begin
        s_inval_valid = i_fence_apply && !i_fence.page_valid;
        s_inval_value[S_TAG_W-1] = 1'b0;
        if (i_fence.asid_valid) begin
          s_inval_mask = {1'b1, 1'b0, {TLB_ASID_W{1'b1}}, {TLB_VMID_W{1'b0}}};
        end
        g_inval_valid = i_fence_apply && fence_all;
        gtlb_inval_valid = i_fence_apply && fence_all;
      end
      FENCE_HFENCE_VVMA: begin
        s_inval_valid = i_fence_apply && !i_fence.page_valid;
        s_inval_mask = {
          1'b1, 1'b0, {TLB_ASID_W{i_fence.asid_valid}}, {TLB_VMID_W{i_fence.vmid_valid}}
        };
      end
      default: begin
        s_inval_valid = i_fence_apply;
        s_inval_mask = {1'b1, 1'b0, {TLB_ASID_W{1'b0}}, {TLB_VMID_W{i_fence.vmid_valid}}};
        g_inval_valid = i_fence_apply && !i_fence.page_valid;
        g_inval_mask = {1'b0, {TLB_VMID_W{i_fence.vmid_valid}}};
        gtlb_inval_valid = i_fence_apply;
      end
    endcase
  end

  // RESULTS
  // The result shown at o_done stays until it is taken.
  logic                  done_lock_r;
  logic [WALK_IDX_W-1:0] done_lock_index_r;
  logic [WALK_IDX_W-1:0] done_rr_r;
  logic [WALK_IDX_W-1:0] done_index;
  logic                  done_take;

  assign done_index = done_lock_r ? done_lock_index_r : pick(done_vec, done_rr_r);
  assign o_done_valid = |done_vec;
  assign done_take = o_done_valid && i_done_ready;
  assign o_done_id = ctx_r[done_index].id;
  assign o_done_marked = ctx_r[done_index].marked;
  assign o_done_fault = result_r[done_index].fault;
  assign o_done_gpa = result_r[done_index].gpa;
  assign o_done_gpa_implicit = result_r[done_index].gpa_implicit;
  assign o_done_entry = result_r[done_index].entry;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      done_lock_r <= 1'b0;
      done_lock_index_r <= '0;
      done_rr_r <= '0;
    end else begin
      done_lock_r <= o_done_valid && !i_done_ready;
      done_lock_index_r <= done_index;
      if (done_take) done_rr_r <= (int'(done_index) == WALKS - 1) ? '0 : done_index + 1'b1;
    end
  end

  // CONTEXT UPDATE
  // Each walk is in one state, so at most one of these writes it in a cycle.
  always_comb begin
    ctx_nxt = ctx_r;
    result_nxt = result_r;
    for (int w = 0; w < WALKS; w++) begin
      if (ctx_r[w].state == WALK_READY && ctx_r[w].marked) begin
        ctx_nxt[w].state = WALK_DONE;
        result_nxt[w] = '0;
      end
    end
    if (accept) begin
      ctx_nxt[accept_index] = start_ctx;
      result_nxt[accept_index] = start_result;
    end
    if (step_fire) ctx_nxt[step_index] = step_ctx_nxt;
    if (check_valid_r) begin
      ctx_nxt[check_r.index] = check_ctx_nxt;
      if (check_ctx_nxt.state == WALK_DONE) result_nxt[check_r.index] = check_result;
    end
    if (i_pte_resp_valid) begin
      ctx_nxt[resp_index] = resp_ctx_nxt;
      if (resp_ctx_nxt.state == WALK_DONE) result_nxt[resp_index] = resp_result;
    end
    if (done_take) ctx_nxt[done_index].state = WALK_FREE;

    // A context change marks every walk. They took SUM, MXR, the modes and
    // the roots at their start, and no fault tag holds these.
    for (int w = 0; w < WALKS; w++) begin
      if (ctx_nxt[w].state != WALK_FREE && (i_ctx_change || fence_hit[w])) begin
        ctx_nxt[w].marked = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ctx_r <= '0;
      result_r <= '0;
      fence_pending_r <= 1'b0;
    end else begin
      ctx_r <= ctx_nxt;
      result_r <= result_nxt;
      fence_pending_r <= fence_pending_nxt;
    end
  end

  // ASSERTIONS
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_pte_resp_valid |-> int'(i_pte_resp_tag) < WALKS &&
      ctx_r[resp_index].state == WALK_WAIT);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      int'(req_count_r) <= WALKS && !(req_push && !req_pop && int'(req_count_r) == WALKS));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_done_valid && !i_done_ready |=> o_done_valid && o_done_id == $past(
      o_done_id
  ));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      done_lock_r |-> ctx_r[done_lock_index_r].state == WALK_DONE);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      check_valid_r |-> ctx_r[check_r.index].state == WALK_STEP);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (s_install_valid || g_install_valid || gtlb_install_valid) |-> !resp_ctx.marked);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_done_valid && !o_done_marked && o_done_fault == FAULT_NONE |->
      o_done_entry.level <= o_done_entry.leaf_level ||
      o_done_entry.regime == REGIME_M || o_done_entry.regime == REGIME_BARE);

endmodule
