// Types and build parameter sets of the address translation block.
package mfl_tlb_pkg;

  // BUILD PARAMETER SETS
  typedef struct packed {
    int unsigned data_ports;
    int unsigned l1_entries;
    int unsigned l2_sets;
    int unsigned l2_ways;
    int unsigned l2_super_entries;
    int unsigned walks;
    int unsigned walk_cache_entries;
    int unsigned gtlb_entries;
  } tlb_cfg_t;

  localparam tlb_cfg_t TLB_CFG_LARGE = '{
      data_ports: 3,
      l1_entries: 32,
      l2_sets: 256,
      l2_ways: 4,
      l2_super_entries: 32,
      walks: 4,
      walk_cache_entries: 16,
      gtlb_entries: 16
  };

  localparam tlb_cfg_t TLB_CFG_SMALL = '{
      data_ports: 2,
      l1_entries: 16,
      l2_sets: 128,
      l2_ways: 4,
      l2_super_entries: 16,
      walks: 2,
      walk_cache_entries: 8,
      gtlb_entries: 8
  };

`ifdef MFL_BUILD_SMALL
  localparam tlb_cfg_t TLB_BUILD_CFG = TLB_CFG_SMALL;
`else
  localparam tlb_cfg_t TLB_BUILD_CFG = TLB_CFG_LARGE;
`endif

  // COMMON WIDTHS
  localparam int TLB_VA_W = 64;
  localparam int TLB_PA_W = 56;
  localparam int TLB_GPA_W = 50;  // Sv48x4
  localparam int TLB_OFFSET_W = 12;
  localparam int TLB_VPN_W = TLB_VA_W - TLB_OFFSET_W;  // 52, as the LSU sends it
  localparam int TLB_PPN_W = TLB_PA_W - TLB_OFFSET_W;  // 44
  localparam int TLB_GPPN_W = TLB_GPA_W - TLB_OFFSET_W;  // 38
  localparam int TLB_PAGE_W = TLB_VPN_W;  // fence and ring page field
  localparam int TLB_ASID_W = 16;
  localparam int TLB_VMID_W = 14;
  localparam int TLB_LEVEL_W = 2;  // 0: 4 KiB, 1: 2 MiB, 2: 1 GiB, 3: 512 GiB
  localparam int TLB_LEVELS = 1 << TLB_LEVEL_W;
  localparam int TLB_VPN_PART_W = 9;
  localparam int TLB_PMP_ENTRIES = 16;
  localparam int TLB_PMPADDR_W = TLB_PA_W - 2;  // PA[55:2]
  localparam int TLB_PMP_G = 10;  // 4 KiB granularity
  localparam int TLB_PTE_TAG_W = 2;
  localparam int TLB_WALK_ID_W = 2;
  localparam int TLB_MISS_ENTRIES = 4;  // per L1 port
  localparam int TLB_FAULT_ENTRIES = 4;  // per L1 port
  localparam int TLB_XLEN = 64;
  localparam int TLB_MAX_NODES = 8;
  localparam int TLB_NODE_W = 3;
  localparam int TLB_FENCE_LATENCY = 300;  // local fence target, cycles

  // PRIVILEGE (RISC-V encoding)
  typedef enum logic [1:0] {
    PRIV_U = 2'd0,
    PRIV_S = 2'd1,
    PRIV_M = 2'd3
  } tlb_priv_e;

  // ADDRESS TRANSLATION MODES (satp, vsatp and hgatp MODE field values)
  localparam logic [3:0] MODE_BARE = 4'd0;
  localparam logic [3:0] MODE_SV39 = 4'd8;  // Sv39x4 in hgatp
  localparam logic [3:0] MODE_SV48 = 4'd9;  // Sv48x4 in hgatp

  // TRANSLATION REGIME OF AN ACCESS AND OF AN ENTRY
  typedef enum logic [2:0] {
    REGIME_M    = 3'd0,  // M-mode, no translation
    REGIME_BARE = 3'd1,  // S or U with satp Bare
    REGIME_SATP = 3'd2,  // S or U under satp
    REGIME_VS   = 3'd3,  // VS or VU under vsatp and hgatp
    REGIME_G    = 3'd4   // VS or VU with vsatp Bare, G-stage only
  } tlb_regime_e;

  // ACCESS KINDS
  typedef enum logic [1:0] {
    ACCESS_READ  = 2'd0,
    ACCESS_WRITE = 2'd1,
    ACCESS_EXEC  = 2'd2
  } tlb_access_e;

  // FAULT KINDS OF A WALK
  typedef enum logic [1:0] {
    FAULT_NONE   = 2'd0,
    FAULT_PAGE   = 2'd1,  // 12, 13, 15
    FAULT_GUEST  = 2'd2,  // 20, 21, 23
    FAULT_ACCESS = 2'd3   // 1, 5, 7
  } tlb_fault_e;

  // FENCE KINDS
  typedef enum logic [1:0] {
    FENCE_SFENCE_VMA  = 2'd0,
    FENCE_HFENCE_VVMA = 2'd1,
    FENCE_HFENCE_GVMA = 2'd2
  } tlb_fence_kind_e;

  // FILL BUS KINDS
  typedef enum logic [1:0] {
    FILL_INSTALL = 2'd0,  // install the entry, release the miss
    FILL_FAULT   = 2'd1,  // buffer the fault, release the miss
    FILL_RETRY   = 2'd2   // result dropped by a fence, release the miss
  } tlb_fill_kind_e;

  // RING MESSAGE KINDS
  typedef enum logic [0:0] {
    RING_INVAL = 1'b0,
    RING_SYNC  = 1'b1
  } tlb_ring_kind_e;

  // TRANSLATION CONTEXT, registered at the top from the CSR inputs
  typedef struct packed {
    tlb_priv_e             priv;        // fetch privilege
    logic                  virt;        // fetch V
    tlb_priv_e             data_priv;   // data privilege after MPRV
    logic                  data_virt;   // data V after MPRV and MPV
    logic [3:0]            satp_mode;
    logic [TLB_ASID_W-1:0] satp_asid;
    logic [TLB_PPN_W-1:0]  satp_ppn;
    logic [3:0]            vsatp_mode;
    logic [TLB_ASID_W-1:0] vsatp_asid;
    logic [TLB_PPN_W-1:0]  vsatp_ppn;
    logic [3:0]            hgatp_mode;
    logic [TLB_VMID_W-1:0] hgatp_vmid;
    logic [TLB_PPN_W-1:0]  hgatp_ppn;
    logic                  sum;         // mstatus.SUM
    logic                  mxr;         // mstatus.MXR
    logic                  vs_sum;      // vsstatus.SUM
    logic                  vs_mxr;      // vsstatus.MXR
  } tlb_ctx_t;

  // PMP REGISTERS
  typedef struct packed {
    logic [TLB_PMP_ENTRIES-1:0][7:0]               cfg;
    logic [TLB_PMP_ENTRIES-1:0][TLB_PMPADDR_W-1:0] addr;
  } tlb_pmp_regs_t;

  // PMP RESULT OF ONE PAGE
  typedef struct packed {
    logic r;
    logic w;
    logic x;
  } tlb_pmp_perm_t;

  // LEAF PERMISSIONS OF ONE STAGE
  typedef struct packed {
    logic r;
    logic w;
    logic x;
    logic u;
    logic d;
  } tlb_perm_t;

  // COMBINED TRANSLATION, as held by the L1, the L2 and the fill bus
  typedef struct packed {
    logic [TLB_VPN_W-1:0]   vpn;         // 4 KiB page number of the access, low bits cut by level
    tlb_regime_e            regime;
    logic [TLB_ASID_W-1:0]  asid;
    logic [TLB_VMID_W-1:0]  vmid;
    logic                   global_map;  // G bit of the S or VS leaf
    logic [TLB_LEVEL_W-1:0] level;       // size of the combined entry
    logic [TLB_LEVEL_W-1:0] leaf_level;  // size of the S or VS leaf, for fences
    logic [TLB_PPN_W-1:0]   ppn;
    tlb_perm_t              s_perm;      // S or VS leaf (all ones in M, Bare and G regimes)
    tlb_perm_t              g_perm;      // G-stage leaf (all ones outside VS and G regimes)
    tlb_pmp_perm_t          pmp;         // PMP result of the final page, non-M or M by regime
  } tlb_entry_t;

  // MISS REQUEST OF AN L1 TO THE L2
  typedef struct packed {
    logic [TLB_VPN_W-1:0]  vpn;
    tlb_access_e access;
    tlb_regime_e           regime;
    tlb_priv_e             priv;
    logic [TLB_ASID_W-1:0] asid;    // of the regime, zero where none
    logic [TLB_VMID_W-1:0] vmid;    // of the regime, zero where none
  } tlb_miss_t;

  // TAGGED FAULT, as held by the fault buffers
  typedef struct packed {
    tlb_miss_t            tag;
    tlb_fault_e           kind;
    logic [TLB_GPA_W-1:0] gpa;
    logic                 gpa_implicit;
  } tlb_fault_t;

  // FENCE OPERANDS, as applied locally and carried by an INVAL
  typedef struct packed {
    tlb_fence_kind_e       kind;
    logic                  page_valid;
    logic [TLB_PAGE_W-1:0] page;        // VPN, or GPA page for HFENCE.GVMA
    logic                  asid_valid;
    logic [TLB_ASID_W-1:0] asid;
    logic                  vmid_valid;
    logic [TLB_VMID_W-1:0] vmid;
  } tlb_fence_t;

  // WALK RESULTS A FENCE CAN MAKE STALE
  // Bit l is set when the fence would remove a result of this miss whose S or
  // VS leaf has level l. Every level is set when the fence names the miss's
  // regime, ASID and VMID without an address, and none outside that scope.
  function automatic logic [TLB_LEVELS-1:0] fence_walk_levels(tlb_miss_t miss, tlb_fence_t fence);
    logic [TLB_LEVELS-1:0] page_ok;
    logic [TLB_VPN_W-1:0] differ;
    logic asid_ok;
    logic vmid_ok;
    differ = miss.vpn ^ fence.page;
    for (int level = 0; level < TLB_LEVELS; level++) begin
      page_ok[level] = !fence.page_valid || differ >> (TLB_VPN_PART_W * level) == '0;
    end
    asid_ok = !fence.asid_valid || miss.asid == fence.asid;
    vmid_ok = !fence.vmid_valid || miss.vmid == fence.vmid;
    unique case (fence.kind)
      FENCE_HFENCE_VVMA: return (miss.regime == REGIME_VS && vmid_ok && asid_ok) ? page_ok : '0;
      FENCE_HFENCE_GVMA:
      return (miss.regime == REGIME_VS || miss.regime == REGIME_G) && vmid_ok ? '1 : '0;
      default: begin
        if (!fence.page_valid && !fence.asid_valid) begin
          return '1;
        end
        return (miss.regime == REGIME_SATP && asid_ok) ? page_ok : '0;
      end
    endcase
  endfunction

  // RING MESSAGE
  typedef struct packed {
    tlb_ring_kind_e        kind;
    logic [TLB_NODE_W-1:0] origin;
    tlb_fence_t            fence;   // INVAL only
  } tlb_ring_msg_t;

endpackage
