// Shared L2 TLB: 4 KiB pages in one RAM per way, superpages in a flop CAM, miss table and invalidation.
module mfl_tlb_l2
  import mfl_tlb_pkg::*;
#(
    parameter  int PORTS         = TLB_BUILD_CFG.data_ports + 1,
    parameter  int SETS          = TLB_BUILD_CFG.l2_sets,
    parameter  int WAYS          = TLB_BUILD_CFG.l2_ways,
    parameter  int SUPER_ENTRIES = TLB_BUILD_CFG.l2_super_entries,
    parameter  int WALKS         = TLB_BUILD_CFG.walks,
    localparam int WALK_W        = TLB_WALK_ID_W
) (
    input logic i_clk,
    input logic i_rst_n,

    // MISSES OF THE L1S
    input  logic      [PORTS-1:0] i_miss_valid,
    output logic      [PORTS-1:0] o_miss_ready,
    input  tlb_miss_t [PORTS-1:0] i_miss,

    // FILL BUS
    output logic                       o_fill_valid,
    output logic           [PORTS-1:0] o_fill_ports,
    output tlb_fill_kind_e             o_fill_kind,
    output tlb_miss_t                  o_fill_miss,
    output tlb_entry_t                 o_fill_entry,
    output tlb_fault_t                 o_fill_fault,

    // WALKS
    output logic                   o_walk_valid,
    input  logic                   i_walk_ready,
    output logic      [WALK_W-1:0] o_walk_id,
    output tlb_miss_t              o_walk_miss,

    // WALK RESULTS
    input  logic                       i_done_valid,
    output logic                       o_done_ready,
    input  logic       [   WALK_W-1:0] i_done_id,
    input  logic                       i_done_marked,
    input  tlb_fault_e                 i_done_fault,
    input  logic       [TLB_GPA_W-1:0] i_done_gpa,
    input  logic                       i_done_gpa_implicit,
    input  tlb_entry_t                 i_done_entry,

    // FENCE
    input  logic       i_fence_stop,
    input  logic       i_fence_mark,
    input  logic       i_ctx_change,   // marks as a fence of everything, without a stop
    output logic       o_idle,
    input  logic       i_fence_apply,
    input  tlb_fence_t i_fence,
    output logic       o_fence_done
);

  localparam int PORT_W = PORTS > 1 ? $clog2(PORTS) : 1;
  localparam int SET_W = $clog2(SETS);
  localparam int WAY_W = $clog2(WAYS);
  localparam int SUPER_W = SUPER_ENTRIES > 1 ? $clog2(SUPER_ENTRIES) : 1;
  localparam int ENTRY_W = $bits(tlb_entry_t);
  localparam int SPLIT_W = $clog2(SETS * WAYS + 1);
  localparam int MAX_LEVEL = 3;
  localparam int INDEX_W = WALKS > 1 ? $clog2(WALKS) : 1;

  if (WAYS != 4) begin : g_bad_ways
    $error("mfl_tlb_l2: the PLRU tree is built for four ways");
  end

  // PIPELINE OP
  typedef struct packed {
    logic                 valid;
    logic                 done;          // walk result, else lookup
    logic                 marked;
    logic [PORT_W-1:0]    port;
    logic [WALK_W-1:0]    walk_id;
    tlb_miss_t            miss;          // lookup
    tlb_fault_e           fault;         // walk result
    logic [TLB_GPA_W-1:0] gpa;
    logic                 gpa_implicit;
    tlb_entry_t           entry;
  } op_t;

  // Compared bits of a page number at a page size.
  function automatic logic [TLB_VPN_W-1:0] level_mask(logic [TLB_LEVEL_W-1:0] level);
    level_mask = '1;
    for (int size = 1; size <= MAX_LEVEL; size++) begin
      if (int'(level) >= size) begin
        level_mask[(size-1)*TLB_VPN_PART_W+:TLB_VPN_PART_W] = '0;
      end
    end
  endfunction

  function automatic logic hits(tlb_entry_t entry, tlb_miss_t miss);
    return ((entry.vpn ^ miss.vpn) & level_mask(entry.level)) == '0 && entry.regime ==
        miss.regime && entry.vmid == miss.vmid && (entry.global_map || entry.asid == miss.asid);
  endfunction

  // Two translations of one page and context, at the larger of their sizes.
  function automatic logic overlaps(tlb_entry_t a, tlb_entry_t b);
    logic [TLB_VPN_W-1:0] mask;
    mask = level_mask(a.level > b.level ? a.level : b.level);
    return ((a.vpn ^ b.vpn) & mask) == '0 && a.regime == b.regime && a.vmid == b.vmid &&
        (a.asid == b.asid || a.global_map || b.global_map);
  endfunction

  // The fence rules, with an address matched at the size of the S or VS leaf.
  function automatic logic fence_removes(tlb_entry_t entry, tlb_fence_t fence);
    logic page_ok;
    logic asid_ok;
    logic vmid_ok;
    page_ok = !fence.page_valid || ((entry.vpn ^ fence.page) & level_mask(entry.leaf_level)) == '0;
    asid_ok = !fence.asid_valid || (!entry.global_map && entry.asid == fence.asid);
    vmid_ok = !fence.vmid_valid || entry.vmid == fence.vmid;
    unique case (fence.kind)
      FENCE_HFENCE_VVMA: return entry.regime == REGIME_VS && vmid_ok && page_ok && asid_ok;
      FENCE_HFENCE_GVMA: return (entry.regime == REGIME_VS || entry.regime == REGIME_G) && vmid_ok;
      default: begin
        if (!fence.page_valid && !fence.asid_valid) begin
          return 1'b1;
        end
        return entry.regime == REGIME_SATP && page_ok && asid_ok;
      end
    endcase
  endfunction

  function automatic logic [SET_W-1:0] set_of(logic [TLB_VPN_W-1:0] vpn);
    return vpn[SET_W-1:0];
  endfunction

  // A superpage entry serves any 4 KiB page inside it.
  function automatic tlb_entry_t for_page(tlb_entry_t entry, logic [TLB_VPN_W-1:0] vpn);
    logic [TLB_VPN_W-1:0] low;
    low = ~level_mask(entry.level);
    for_page = entry;
    for_page.ppn = (entry.ppn & ~low[TLB_PPN_W-1:0]) | (vpn[TLB_PPN_W-1:0] & low[TLB_PPN_W-1:0]);
  endfunction

  // Lowest set bit, with a prefix OR of logarithmic depth.
  function automatic logic [SETS-1:0] lowest_set(logic [SETS-1:0] bits);
    logic [SETS-1:0] below;
    below = bits << 1;
    for (int step = 1; step < SETS; step = step * 2) begin
      below = below | (below << step);
    end
    return bits & ~below;
  endfunction

  // Index of a one-hot set vector, as an OR tree per index bit.
  function automatic logic [SET_W-1:0] set_index(logic [SETS-1:0] onehot);
    set_index = '0;
    for (int set = 0; set < SETS; set++) begin
      set_index = set_index | ({SET_W{onehot[set]}} & SET_W'(set));
    end
  endfunction

  // Tree PLRU of four ways: bit 0 picks the half, bits 1 and 2 the way in it.
  function automatic logic [WAY_W-1:0] plru_victim(logic [2:0] tree);
    return tree[0] ? {1'b1, tree[2]} : {1'b0, tree[1]};
  endfunction

  function automatic logic [2:0] plru_touch(logic [2:0] tree, logic [WAY_W-1:0] way);
    plru_touch = tree;
    plru_touch[0] = !way[1];
    if (way[1]) begin
      plru_touch[2] = !way[0];
    end else begin
      plru_touch[1] = !way[0];
    end
  endfunction

  // STATE
  logic       [         SETS-1:0][WAYS-1:0] valid_r;
  logic       [         SETS-1:0][     2:0] plru_r;
  logic       [SUPER_ENTRIES-1:0]           super_valid_r;
  tlb_entry_t [SUPER_ENTRIES-1:0]           super_r;
  logic       [      SUPER_W-1:0]           super_next_r;
  logic       [      SPLIT_W-1:0]           split_count_r;
  logic       [       PORT_W-1:0]           rr_r;
  op_t                                      s1_r;
  op_t                                      s2_r;
  op_t                                      s3_r;
  logic       [         WAYS-1:0]           s1_ways_r;  // valid bits read with the set
  logic                                     s2_ram_hit_r;
  tlb_entry_t                               s2_ram_entry_r;
  logic       [        WAY_W-1:0]           s2_ram_way_r;
  logic                                     s2_super_hit_r;
  tlb_entry_t                               s2_super_entry_r;
  logic                                     s3_hit_r;

  // INVALIDATION STATE
  logic                                     inval_reading_r;
  logic       [        SET_W-1:0]           inval_set_r;
  logic                                     inval_sweep_r;
  logic                                     inval_compare_r;
  logic       [        SET_W-1:0]           inval_compare_set_r;
  logic       [      SPLIT_W-1:0]           survivors_r;
  logic                                     fence_done_r;

  // RAM
  logic       [         WAYS-1:0]           ram_en;
  logic       [         WAYS-1:0]           ram_we;
  logic       [        SET_W-1:0]           ram_addr;
  tlb_entry_t [         WAYS-1:0]           ram_rows;

  for (genvar w = 0; w < WAYS; w++) begin : g_way
    logic [ENTRY_W-1:0] rd_data;

    mfl_ram_1rw #(
        .DEPTH(SETS),
        .WIDTH(ENTRY_W)
    ) u_ram (
        .i_clk    (i_clk),
        .i_en     (ram_en[w]),
        .i_we     (ram_we[w]),
        .i_addr   (ram_addr),
        .i_wr_data(s1_r.entry),
        .o_rd_data(rd_data)
    );

    assign ram_rows[w] = tlb_entry_t'(rd_data);
  end

  // MISS TABLE
  logic                        table_miss_valid;
  logic                        table_miss_taken;
  logic                        table_release;
  logic      [      PORTS-1:0] table_ports;
  tlb_miss_t                   table_miss;
  logic                        table_marked;
  logic                        table_probe_marked;
  logic      [      WALKS-1:0] table_outstanding;
  logic      [      PORTS-1:0] s3_port_onehot;
  logic      [TLB_LEVEL_W-1:0] release_level;
  logic      [TLB_LEVEL_W-1:0] probe_level;
  logic                        mark_any;

  assign s3_port_onehot = PORTS'(1) << s3_r.port;
  assign mark_any = i_fence_mark || i_ctx_change;

  // A fault is marked at the top level, because the walk may have failed on
  // any PTE above the page.
  assign release_level = s3_r.fault != FAULT_NONE ? TLB_LEVEL_W'(TLB_LEVELS - 1) :
      s3_r.entry.leaf_level;
  assign probe_level = i_done_fault != FAULT_NONE ? TLB_LEVEL_W'(TLB_LEVELS - 1) :
      i_done_entry.leaf_level;

  mfl_tlb_l2_table #(
      .PORTS(PORTS),
      .WALKS(WALKS)
  ) u_table (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_miss_valid    (table_miss_valid),
      .i_miss_port     (s3_port_onehot),
      .i_miss          (s3_r.miss),
      .o_miss_taken    (table_miss_taken),
      .i_release_valid (table_release),
      .i_release_id    (s3_r.walk_id),
      .i_release_level (release_level),
      .o_release_ports (table_ports),
      .o_release_miss  (table_miss),
      .o_release_marked(table_marked),
      .i_probe_id      (i_done_id),
      .i_probe_level   (probe_level),
      .o_probe_marked  (table_probe_marked),
      .o_walk_valid    (o_walk_valid),
      .i_walk_ready    (i_walk_ready),
      .o_walk_id       (o_walk_id),
      .o_walk_miss     (o_walk_miss),
      .o_outstanding   (table_outstanding),
      .i_fence_stop    (i_fence_stop),
      .i_fence_mark    (i_fence_mark),
      .i_fence         (i_fence),
      .i_ctx_change    (i_ctx_change)
  );

  // ARBITER
  // A walk result of a 4 KiB page writes its way in the cycle after its
  // arbitration, so that cycle reads nothing. An invalidation holds the RAM
  // from the apply until its last compare.
  logic              s1_may_write;
  logic              inval_read;
  logic              arbiter_free;
  logic              grant_done;
  logic              done_waits;
  logic [ PORTS-1:0] grant_miss;
  logic [PORT_W-1:0] grant_port;
  logic              grant_any;

  assign s1_may_write = s1_r.valid && s1_r.done && !s1_r.marked && s1_r.fault == FAULT_NONE &&
      s1_r.entry.level == '0;
  assign inval_read = inval_reading_r && !s1_may_write;
  // A walk result that the walker did not mark may lie outside the fence and
  // install, so it waits while the stop is high. It would otherwise write the
  // RAM during the invalidation.
  assign done_waits = i_fence_stop && !i_done_marked && i_done_fault == FAULT_NONE;
  assign arbiter_free = !s1_may_write && !inval_reading_r && !inval_compare_r && !i_fence_apply;
  assign grant_done = arbiter_free && i_done_valid && !done_waits;

  always_comb begin
    grant_miss = '0;
    grant_port = '0;
    for (int step = PORTS - 1; step >= 0; step--) begin
      int port;
      port = int'(rr_r) + step;
      if (port >= PORTS) begin
        port = port - PORTS;
      end
      if (arbiter_free && !i_done_valid && !i_fence_stop && i_miss_valid[port]) begin
        grant_miss = '0;
        grant_miss[port] = 1'b1;
        grant_port = PORT_W'(port);
      end
    end
  end

  assign grant_any = grant_done || |grant_miss;
  assign o_done_ready = grant_done;
  assign o_miss_ready = grant_miss;

  op_t arbitrated;

  always_comb begin
    arbitrated = '0;
    arbitrated.valid = grant_any;
    arbitrated.marked = mark_any;
    if (grant_done) begin
      arbitrated.done = 1'b1;
      arbitrated.walk_id = i_done_id;
      arbitrated.marked = mark_any || i_done_marked || table_probe_marked;
      arbitrated.fault = i_done_fault;
      arbitrated.gpa = i_done_gpa;
      arbitrated.gpa_implicit = i_done_gpa_implicit;
      arbitrated.entry = i_done_entry;
    end else begin
      arbitrated.port = grant_port;
      arbitrated.miss = i_miss[grant_port];
    end
  end

  // RAM PORT
  logic install_ram;
  logic [WAY_W-1:0] install_way;
  logic [SET_W-1:0] s1_set;
  logic [SET_W-1:0] arbitrated_set;

  assign s1_set = set_of(s1_r.entry.vpn);
  assign arbitrated_set = grant_done ? set_of(i_done_entry.vpn) : set_of(arbitrated.miss.vpn);

  always_comb begin
    ram_addr = arbitrated_set;
    if (s1_may_write) begin
      ram_addr = s1_set;
    end else if (inval_read) begin
      ram_addr = inval_set_r;
    end
    for (int w = 0; w < WAYS; w++) begin
      ram_we[w] = install_ram && install_way == WAY_W'(w);
      ram_en[w] = ram_we[w] || inval_read || grant_any;
    end
  end

  // READ STAGE: WAY AND SUPERPAGE COMPARE
  logic [WAYS-1:0] way_hit;
  logic [WAYS-1:0] way_same;
  logic ram_hit;
  tlb_entry_t ram_entry;
  logic [WAY_W-1:0] ram_way;
  logic [SUPER_ENTRIES-1:0] super_hit;
  logic [SUPER_ENTRIES-1:0] super_same;
  logic any_super_hit;
  tlb_entry_t super_entry;

  always_comb begin
    ram_hit   = 1'b0;
    ram_entry = ram_rows[0];
    ram_way   = '0;
    for (int w = WAYS - 1; w >= 0; w--) begin
      way_hit[w]  = s1_ways_r[w] && hits(ram_rows[w], s1_r.miss);
      way_same[w] = s1_ways_r[w] && overlaps(ram_rows[w], s1_r.entry);
      if (way_hit[w]) begin
        ram_hit   = 1'b1;
        ram_entry = ram_rows[w];
        ram_way   = WAY_W'(w);
      end
    end
  end

  always_comb begin
    any_super_hit = 1'b0;
    super_entry   = super_r[0];
    for (int i = SUPER_ENTRIES - 1; i >= 0; i--) begin
      super_hit[i]  = super_valid_r[i] && hits(super_r[i], s1_r.miss);
      super_same[i] = super_valid_r[i] && overlaps(super_r[i], s1_r.entry);
      if (super_hit[i]) begin
        any_super_hit = 1'b1;
        super_entry   = super_r[i];
      end
    end
  end

  // INSTALL OF A WALK RESULT
  // An install replaces the entry of the same page and context if the set or
  // the CAM holds one, so a walk that sees D set displaces the old entry. No
  // install is made in the cycle of a mark.
  logic install_any;
  logic install_super;
  logic [SUPER_W-1:0] install_slot;

  assign install_any = s1_r.valid && s1_r.done && !s1_r.marked && !mark_any &&
      s1_r.fault == FAULT_NONE;
  assign install_ram = install_any && s1_r.entry.level == '0;
  assign install_super = install_any && s1_r.entry.level != '0;

  always_comb begin
    install_way = plru_victim(plru_r[s1_set]);
    for (int w = WAYS - 1; w >= 0; w--) begin
      if (!valid_r[s1_set][w]) begin
        install_way = WAY_W'(w);
      end
    end
    for (int w = WAYS - 1; w >= 0; w--) begin
      if (way_same[w]) begin
        install_way = WAY_W'(w);
      end
    end
  end

  always_comb begin
    install_slot = super_next_r;
    for (int i = SUPER_ENTRIES - 1; i >= 0; i--) begin
      if (!super_valid_r[i]) begin
        install_slot = SUPER_W'(i);
      end
    end
    for (int i = SUPER_ENTRIES - 1; i >= 0; i--) begin
      if (super_same[i]) begin
        install_slot = SUPER_W'(i);
      end
    end
  end

  // SELECT STAGE
  // A store that finds D clear in either stage, or an access that the G stage
  // refuses, is a miss and walks, as in the L1. MXR is not known here, so a
  // load of an execute-only G-stage page walks too.
  tlb_entry_t selected;
  logic found;
  logic g_allows;
  logic walks_again;

  assign selected = s2_ram_hit_r ? s2_ram_entry_r : for_page(s2_super_entry_r, s2_r.miss.vpn);
  assign found = s2_ram_hit_r || s2_super_hit_r;

  always_comb begin
    unique case (s2_r.miss.access)
      ACCESS_WRITE: g_allows = selected.g_perm.u && selected.g_perm.w;
      ACCESS_EXEC:  g_allows = selected.g_perm.u && selected.g_perm.x;
      default:      g_allows = selected.g_perm.u && selected.g_perm.r;
    endcase
  end

  assign walks_again = !g_allows || (s2_r.miss.access == ACCESS_WRITE &&
      (!selected.s_perm.d || !selected.g_perm.d));

  // FILL STAGE
  logic s3_lookup;
  logic s3_done;

  assign s3_lookup = s3_r.valid && !s3_r.done;
  assign s3_done = s3_r.valid && s3_r.done;
  assign table_miss_valid = s3_lookup && !s3_r.marked && !s3_hit_r;
  assign table_release = s3_done;

  always_comb begin
    o_fill_valid = s3_done || (s3_lookup && (s3_r.marked || s3_hit_r || !table_miss_taken));
    o_fill_ports = s3_done ? table_ports : s3_port_onehot;
    o_fill_miss = s3_done ? table_miss : s3_r.miss;
    o_fill_entry = s3_r.entry;
    o_fill_fault = '0;
    o_fill_fault.tag = o_fill_miss;
    o_fill_fault.kind = s3_r.fault;
    o_fill_fault.gpa = s3_r.gpa;
    o_fill_fault.gpa_implicit = s3_r.gpa_implicit;
    if (s3_r.marked || (s3_done && table_marked)) begin
      o_fill_kind = FILL_RETRY;
    end else if (s3_done && s3_r.fault != FAULT_NONE) begin
      o_fill_kind = FILL_FAULT;
    end else if (s3_done || s3_hit_r) begin
      o_fill_kind = FILL_INSTALL;
    end else begin
      o_fill_kind = FILL_RETRY;
    end
  end

  // PIPELINE REGISTERS
  // The mark reaches every op in flight, and the op arbitrated in its cycle.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_r.valid <= 1'b0;
      s2_r.valid <= 1'b0;
      s3_r.valid <= 1'b0;
      rr_r <= '0;
    end else begin
      s1_r.valid <= arbitrated.valid;
      s2_r.valid <= s1_r.valid;
      s3_r.valid <= s2_r.valid;
      if (|grant_miss) begin
        rr_r <= grant_port == PORT_W'(PORTS - 1) ? '0 : grant_port + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    s1_r.done <= arbitrated.done;
    s1_r.marked <= arbitrated.marked;
    s1_r.port <= arbitrated.port;
    s1_r.walk_id <= arbitrated.walk_id;
    s1_r.miss <= arbitrated.miss;
    s1_r.fault <= arbitrated.fault;
    s1_r.gpa <= arbitrated.gpa;
    s1_r.gpa_implicit <= arbitrated.gpa_implicit;
    s1_r.entry <= arbitrated.entry;
    s1_ways_r <= valid_r[arbitrated_set];

    s2_r.done <= s1_r.done;
    s2_r.marked <= s1_r.marked || mark_any;
    s2_r.port <= s1_r.port;
    s2_r.walk_id <= s1_r.walk_id;
    s2_r.miss <= s1_r.miss;
    s2_r.fault <= s1_r.fault;
    s2_r.gpa <= s1_r.gpa;
    s2_r.gpa_implicit <= s1_r.gpa_implicit;
    s2_r.entry <= s1_r.entry;
    s2_ram_hit_r <= !s1_r.done && ram_hit;
    s2_ram_entry_r <= ram_entry;
    s2_ram_way_r <= ram_way;
    s2_super_hit_r <= !s1_r.done && any_super_hit;
    s2_super_entry_r <= super_entry;

    s3_r.done <= s2_r.done;
    s3_r.marked <= s2_r.marked || mark_any;
    s3_r.port <= s2_r.port;
    s3_r.walk_id <= s2_r.walk_id;
    s3_r.miss <= s2_r.miss;
    s3_r.fault <= s2_r.fault;
    s3_r.gpa <= s2_r.gpa;
    s3_r.gpa_implicit <= s2_r.gpa_implicit;
    s3_r.entry <= s2_r.done ? s2_r.entry : selected;
    s3_hit_r <= !s2_r.done && found && !walks_again;
  end

  assign o_idle = !s1_r.valid && !s2_r.valid && !s3_r.valid;

  // SWEEP ORDER
  // A sweep reads only the sets that hold a valid entry, lowest first. No
  // install is made during an invalidation and compares clear only sets
  // behind the sweep, so the sets ahead of it keep their entries until read.
  logic [ SETS-1:0] set_used;
  logic [ SETS-1:0] used_above;
  logic [SET_W-1:0] first_used;
  logic [SET_W-1:0] next_used;

  always_comb begin
    for (int set = 0; set < SETS; set++) begin
      set_used[set] = |valid_r[set];
    end
    used_above = set_used & ~((SETS'(2) << inval_set_r) - 1'b1);
    first_used = set_index(lowest_set(set_used));
    next_used  = set_index(lowest_set(used_above));
  end

  // INVALIDATION
  // A fence of everything clears the valid bits in one cycle. An address
  // fence reads its own set while no split entry is counted, and every other
  // fence sweeps the used sets one a cycle. The CAM is compared at the apply.
  logic everything;
  logic address_only;
  logic [WAYS-1:0] inval_clear;
  logic [SPLIT_W-1:0] set_survivors;
  logic last_compare;

  assign everything = i_fence.kind == FENCE_SFENCE_VMA && !i_fence.page_valid &&
      !i_fence.asid_valid;
  assign address_only = i_fence.page_valid && i_fence.kind != FENCE_HFENCE_GVMA &&
      split_count_r == '0;
  assign last_compare = inval_compare_r && !inval_reading_r;

  always_comb begin
    set_survivors = '0;
    for (int w = 0; w < WAYS; w++) begin
      inval_clear[w] = valid_r[inval_compare_set_r][w] && fence_removes(ram_rows[w], i_fence);
      if (valid_r[inval_compare_set_r][w] && !inval_clear[w] &&
          ram_rows[w].level < ram_rows[w].leaf_level) begin
        set_survivors = set_survivors + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      inval_reading_r <= 1'b0;
      inval_compare_r <= 1'b0;
      fence_done_r <= 1'b0;
    end else begin
      fence_done_r <= (i_fence_apply && everything) || last_compare;
      if (i_fence_apply && !everything) begin
        inval_reading_r <= 1'b1;
      end else if (inval_read && (!inval_sweep_r || !(|used_above))) begin
        inval_reading_r <= 1'b0;
      end
      inval_compare_r <= inval_read;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_fence_apply) begin
      inval_set_r   <= address_only ? set_of(i_fence.page) : first_used;
      inval_sweep_r <= !address_only;
      survivors_r   <= '0;
    end else begin
      if (inval_read) begin
        inval_set_r <= next_used;
      end
      if (inval_compare_r) begin
        survivors_r <= survivors_r + set_survivors;
      end
    end
    inval_compare_set_r <= inval_set_r;
  end

  assign o_fence_done = fence_done_r;

  // VALID BITS, PLRU AND SPLIT COUNT
  // A split entry is smaller than its leaf. The count only grows between
  // sweeps, and a sweep sets it to the split entries that it leaves.
  logic s2_touch;
  logic [SET_W-1:0] s2_set;

  assign s2_set   = set_of(s2_r.miss.vpn);
  assign s2_touch = s2_r.valid && s2_ram_hit_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
      plru_r <= '0;
      split_count_r <= '0;
    end else begin
      if (inval_compare_r) begin
        valid_r[inval_compare_set_r] <= valid_r[inval_compare_set_r] & ~inval_clear;
      end
      if (s2_touch) begin
        plru_r[s2_set] <= plru_touch(plru_r[s2_set], s2_ram_way_r);
      end
      if (install_ram) begin
        valid_r[s1_set][install_way] <= 1'b1;
        plru_r[s1_set] <= plru_touch(plru_r[s1_set], install_way);
        if (s1_r.entry.leaf_level != '0 && split_count_r != '1) begin
          split_count_r <= split_count_r + 1'b1;
        end
      end
      if (last_compare && inval_sweep_r) begin
        split_count_r <= survivors_r + set_survivors;
      end
      if (i_fence_apply && everything) begin
        valid_r <= '0;
        split_count_r <= '0;
      end
    end
  end

  // SUPERPAGE CAM
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      super_valid_r <= '0;
      super_next_r  <= '0;
    end else begin
      if (i_fence_apply) begin
        for (int i = 0; i < SUPER_ENTRIES; i++) begin
          if (everything || fence_removes(super_r[i], i_fence)) begin
            super_valid_r[i] <= 1'b0;
          end
        end
      end
      if (install_super) begin
        super_valid_r[install_slot] <= 1'b1;
        super_next_r <= install_slot == SUPER_W'(SUPER_ENTRIES - 1) ? '0 : install_slot + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (install_super) begin
      super_r[install_slot] <= s1_r.entry;
    end
  end

  // MARK SHADOW
  // An independent record, from the handshakes alone, of which results were
  // in flight at a mark and would be removed by its fence, with the fence's
  // invalidation rule applied to the walk's miss at each leaf size. It feeds
  // the property that such a walk or lookup installs nothing, in the L2 or in
  // an L1. Every op in the pipeline counts at a mark, and every walk at a
  // context change.
  logic      [     WALKS-1:0]                 shadow_busy_r;
  logic      [     WALKS-1:0][TLB_LEVELS-1:0] shadow_old_r;
  tlb_miss_t [     WALKS-1:0]                 shadow_miss_r;
  logic      [     WALKS-1:0][TLB_LEVELS-1:0] shadow_stale;
  logic      [TLB_LEVELS-1:0]                 shadow_new_stale;
  logic                                       shadow_s1_r;
  logic                                       shadow_s2_r;
  logic                                       shadow_s3_r;
  logic                                       shadow_done_old;
  logic                                       installs;
  logic                                       fills_translation;

  function automatic logic [TLB_LEVELS-1:0] shadow_levels(tlb_miss_t miss, tlb_fence_t fence);
    tlb_entry_t entry;
    entry = '0;
    entry.vpn = miss.vpn;
    entry.regime = miss.regime;
    entry.asid = miss.asid;
    entry.vmid = miss.vmid;
    for (int level = 0; level < TLB_LEVELS; level++) begin
      entry.leaf_level = TLB_LEVEL_W'(level);
      shadow_levels[level] = fence_removes(entry, fence);
    end
  endfunction

  always_comb begin
    for (int w = 0; w < WALKS; w++) begin
      shadow_stale[w] = i_ctx_change ? '1 :
          i_fence_mark ? shadow_levels(shadow_miss_r[w], i_fence) : '0;
    end
    shadow_new_stale = i_ctx_change ? '1 : i_fence_mark ? shadow_levels(o_walk_miss, i_fence) : '0;
  end

  assign shadow_done_old = i_done_marked || shadow_old_r[i_done_id[INDEX_W-1:0]][probe_level];
  assign installs = install_ram || install_super;
  assign fills_translation = o_fill_valid && o_fill_kind != FILL_RETRY;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      shadow_busy_r <= '0;
      shadow_old_r  <= '0;
      shadow_s1_r   <= 1'b0;
      shadow_s2_r   <= 1'b0;
      shadow_s3_r   <= 1'b0;
    end else begin
      for (int w = 0; w < WALKS; w++) begin
        if (o_walk_valid && i_walk_ready && o_walk_id == WALK_W'(w)) begin
          shadow_busy_r[w] <= 1'b1;
          shadow_old_r[w]  <= shadow_new_stale;
        end else if (i_done_valid && o_done_ready && i_done_id == WALK_W'(w)) begin
          shadow_busy_r[w] <= 1'b0;
          shadow_old_r[w]  <= '0;
        end else if (shadow_busy_r[w]) begin
          shadow_old_r[w] <= shadow_old_r[w] | shadow_stale[w];
        end
      end
      shadow_s1_r <= grant_any && (mark_any || (grant_done && shadow_done_old));
      shadow_s2_r <= s1_r.valid && (shadow_s1_r || mark_any);
      shadow_s3_r <= s2_r.valid && (shadow_s2_r || mark_any);
    end
  end

  always_ff @(posedge i_clk) begin
    for (int w = 0; w < WALKS; w++) begin
      if (o_walk_valid && i_walk_ready && o_walk_id == WALK_W'(w)) begin
        shadow_miss_r[w] <= o_walk_miss;
      end
    end
  end

`ifdef FORMAL
  always_ff @(posedge i_clk) begin
    if (i_rst_n) begin
      assert (!(installs && (shadow_s1_r || mark_any)));
      assert (!(fills_translation && shadow_s3_r));
    end
  end
`endif

  // ASSERTIONS
  a_marked_never_installs :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) installs |-> !shadow_s1_r && !mark_any);

  a_marked_never_fills :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fills_translation |-> !shadow_s3_r);

  a_one_miss_granted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(grant_miss));

  a_no_miss_while_stopped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_fence_stop |-> grant_miss == '0);

  a_done_of_a_sent_walk :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_done_valid |-> table_outstanding[i_done_id[INDEX_W-1:0]]);

  a_no_install_during_invalidation :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      installs |-> !inval_reading_r && !inval_compare_r && !i_fence_apply);

  a_apply_when_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_fence_apply |-> !inval_reading_r && !inval_compare_r && i_fence_stop);

  a_fill_has_ports :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_fill_valid |-> o_fill_ports != '0);

  a_done_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_done_valid && !o_done_ready |=> i_done_valid);

  a_one_way_per_page :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s1_r.valid && !s1_r.done |-> $onehot0(
      way_hit
  ));

endmodule
