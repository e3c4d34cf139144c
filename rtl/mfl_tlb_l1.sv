// L1 TLB of one port: flop CAM of combined translations, fault buffer and miss queue.
module mfl_tlb_l1
  import mfl_tlb_pkg::*;
#(
    parameter  int ENTRIES     = TLB_BUILD_CFG.l1_entries,
    parameter  bit FETCH       = 1'b0,
    localparam int ENTRY_IDX_W = $clog2(ENTRIES)
) (
    input logic i_clk,
    input logic i_rst_n,

    // LOOKUP
    input  logic                 i_req_valid,
    input  logic [TLB_VPN_W-1:0] i_req_vpn,
    input  logic                 i_req_store,
    output logic                 o_resp_hit,
    output logic [TLB_PPN_W-1:0] o_resp_ppn,
    output logic                 o_resp_page_fault,
    output logic                 o_resp_access_fault,
    output logic                 o_resp_guest_fault,
    output logic [TLB_GPA_W-1:0] o_resp_gpa,
    output logic                 o_resp_gpa_implicit,

    // CONTEXT
    input tlb_ctx_t i_ctx,
    input logic     i_ctx_change,

    // MISS QUEUE
    output logic      o_miss_valid,
    input  logic      i_miss_ready,
    output tlb_miss_t o_miss,

    // FILL
    input logic           i_fill_valid,
    input tlb_fill_kind_e i_fill_kind,
    input tlb_miss_t      i_fill_miss,
    input tlb_entry_t     i_fill_entry,
    input tlb_fault_t     i_fill_fault,

    // FENCE
    input logic       i_fence_apply,
    input tlb_fence_t i_fence
);

  localparam int MISS_ENTRIES = TLB_MISS_ENTRIES;
  localparam int FAULT_ENTRIES = TLB_FAULT_ENTRIES;
  localparam int MAX_LEVEL = 3;

  // Compared bits of a page number at a page size.
  function automatic logic [TLB_VPN_W-1:0] level_mask(logic [TLB_LEVEL_W-1:0] level);
    level_mask = '1;
    for (int size = 1; size <= MAX_LEVEL; size++) begin
      if (int'(level) >= size) begin
        level_mask[(size-1)*TLB_VPN_PART_W+:TLB_VPN_PART_W] = '0;
      end
    end
  endfunction

  // Leaf permission check of one stage, with U and SUM rules.
  function automatic logic stage_allows(tlb_perm_t perm, tlb_access_e access, logic user, logic sum,
                                        logic mxr);
    logic privilege_ok;
    logic access_ok;
    privilege_ok = user ? perm.u : !perm.u || (sum && access != ACCESS_EXEC);
    unique case (access)
      ACCESS_WRITE: access_ok = perm.w;
      ACCESS_EXEC:  access_ok = perm.x;
      default:      access_ok = perm.r || (mxr && perm.x);
    endcase
    return privilege_ok && access_ok;
  endfunction

  // Lowest set bit, with a prefix OR of logarithmic depth.
  function automatic logic [ENTRIES-1:0] first_of_entries(logic [ENTRIES-1:0] bits);
    logic [ENTRIES-1:0] below;
    below = bits << 1;
    for (int step = 1; step < ENTRIES; step = step * 2) begin
      below = below | (below << step);
    end
    return bits & ~below;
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
        // With no operands it is also the fence after a PMP change, so it
        // removes the M, Bare and guest entries too.
        if (!fence.page_valid && !fence.asid_valid) begin
          return 1'b1;
        end
        return entry.regime == REGIME_SATP && page_ok && asid_ok;
      end
    endcase
  endfunction

  // A fault as an entry for the fence compare. Its walk may have failed on
  // any PTE above the page, so the address is compared at the largest leaf.
  // It counts as not global, so that a fence of its ASID removes it.
  function automatic tlb_entry_t fault_scope(tlb_miss_t tag);
    fault_scope            = '0;
    fault_scope.vpn        = tag.vpn;
    fault_scope.regime     = tag.regime;
    fault_scope.asid       = tag.asid;
    fault_scope.vmid       = tag.vmid;
    fault_scope.level      = TLB_LEVEL_W'(MAX_LEVEL);
    fault_scope.leaf_level = TLB_LEVEL_W'(MAX_LEVEL);
  endfunction

  // ACCESS CONTEXT
  tlb_priv_e                    access_priv;
  logic                         access_virt;
  tlb_regime_e                  access_regime;
  logic        [TLB_ASID_W-1:0] access_asid;
  logic        [TLB_VMID_W-1:0] access_vmid;
  tlb_access_e                  access_kind;
  logic                         s_stage;
  logic                         g_stage;
  logic                         s_sum;
  logic                         s_mxr;
  tlb_miss_t                    req_tag;

  always_comb begin
    access_priv = FETCH ? i_ctx.priv : i_ctx.data_priv;
    access_virt = FETCH ? i_ctx.virt : i_ctx.data_virt;
    if (access_priv == PRIV_M) begin
      access_regime = REGIME_M;
    end else if (!access_virt) begin
      access_regime = i_ctx.satp_mode == MODE_BARE ? REGIME_BARE : REGIME_SATP;
    end else begin
      access_regime = i_ctx.vsatp_mode == MODE_BARE ? REGIME_G : REGIME_VS;
    end

    unique case (access_regime)
      REGIME_SATP: access_asid = i_ctx.satp_asid;
      REGIME_VS:   access_asid = i_ctx.vsatp_asid;
      default:     access_asid = '0;
    endcase
    access_vmid = access_regime == REGIME_VS || access_regime == REGIME_G ? i_ctx.hgatp_vmid : '0;

    if (FETCH) begin
      access_kind = ACCESS_EXEC;
    end else begin
      access_kind = i_req_store ? ACCESS_WRITE : ACCESS_READ;
    end

    s_stage = access_regime == REGIME_SATP || access_regime == REGIME_VS;
    g_stage = access_regime == REGIME_VS || access_regime == REGIME_G;
    s_sum   = access_regime == REGIME_VS ? i_ctx.vs_sum : i_ctx.sum;
    s_mxr   = access_regime == REGIME_VS ? i_ctx.vs_mxr || i_ctx.mxr : i_ctx.mxr;

    req_tag.vpn    = i_req_vpn;
    req_tag.access = access_kind;
    req_tag.regime = access_regime;
    req_tag.priv   = access_priv;
    req_tag.asid   = access_asid;
    req_tag.vmid   = access_vmid;
  end

  // ENTRIES
  logic       [ENTRIES-1:0] entry_valid_r;
  tlb_entry_t [ENTRIES-1:0] entry_r;

  // LOOKUP
  // Every entry is checked against the context in parallel with the tag
  // compare, so the compare only selects among finished answers.
  logic       [ENTRIES-1:0] entry_match;
  logic       [ENTRIES-1:0] entry_page_fault;
  logic       [ENTRIES-1:0] entry_retry;
  logic       [ENTRIES-1:0] entry_access_fault;
  logic       [ENTRIES-1:0] entry_hit;

  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      entry_match[i] = entry_valid_r[i] &&
          ((entry_r[i].vpn ^ i_req_vpn) & level_mask(entry_r[i].level)) == '0 &&
          entry_r[i].regime == access_regime && (entry_r[i].global_map || entry_r[i].asid ==
                                                 access_asid) && entry_r[i].vmid == access_vmid;
    end
  end

  // Installs keep entries from overlapping, so at most one entry matches.

  // Stores to a page with D clear, and every G-stage failure, walk again. The
  // walk sees a D bit that software has set since, and a guest-page fault
  // needs the GPA, which the entry does not keep.
  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      logic s_ok;
      logic g_ok;
      logic pmp_ok;
      s_ok = stage_allows(entry_r[i].s_perm, access_kind, access_priv == PRIV_U, s_sum, s_mxr);
      g_ok = stage_allows(entry_r[i].g_perm, access_kind, 1'b1, 1'b0, i_ctx.mxr) &&
          (access_kind != ACCESS_WRITE || entry_r[i].g_perm.d);
      unique case (access_kind)
        ACCESS_WRITE: pmp_ok = entry_r[i].pmp.w;
        ACCESS_EXEC:  pmp_ok = entry_r[i].pmp.x;
        default:      pmp_ok = entry_r[i].pmp.r;
      endcase
      entry_page_fault[i] = s_stage && !s_ok;
      entry_retry[i] = !entry_page_fault[i]
          && ((s_stage && access_kind == ACCESS_WRITE && !entry_r[i].s_perm.d) || (g_stage && !g_ok));
      entry_access_fault[i] = !entry_page_fault[i] && !entry_retry[i] && !pmp_ok;
      entry_hit[i] = !entry_page_fault[i] && !entry_retry[i] && pmp_ok;
    end
  end

  logic                   lookup_hit;
  logic                   lookup_page_fault;
  logic                   lookup_access_fault;
  logic [  TLB_PPN_W-1:0] select_ppn;
  logic [TLB_LEVEL_W-1:0] select_level;
  logic [  TLB_VPN_W-1:0] select_mask;
  logic [  TLB_PPN_W-1:0] offset_mask;
  logic [  TLB_PPN_W-1:0] lookup_ppn;

  always_comb begin
    select_ppn   = '0;
    select_level = '0;
    for (int i = 0; i < ENTRIES; i++) begin
      select_ppn   = select_ppn | ({TLB_PPN_W{entry_match[i]}} & entry_r[i].ppn);
      select_level = select_level | ({TLB_LEVEL_W{entry_match[i]}} & entry_r[i].level);
    end
  end

  assign lookup_hit = |(entry_match & entry_hit);
  assign lookup_page_fault = |(entry_match & entry_page_fault);
  assign lookup_access_fault = |(entry_match & entry_access_fault);
  assign select_mask = level_mask(select_level);
  assign offset_mask = ~select_mask[TLB_PPN_W-1:0];
  assign lookup_ppn = (select_ppn & ~offset_mask) | (i_req_vpn[TLB_PPN_W-1:0] & offset_mask);

  // FAULT BUFFER
  logic       [FAULT_ENTRIES-1:0]                    fault_valid_r;
  tlb_fault_t [FAULT_ENTRIES-1:0]                    fault_r;
  logic       [FAULT_ENTRIES-1:0][FAULT_ENTRIES-1:0] fault_older_r;
  logic       [FAULT_ENTRIES-1:0]                    fault_match;
  logic       [FAULT_ENTRIES-1:0]                    fault_select;
  logic                                              fault_answer;
  tlb_fault_t                                        fault_chosen;

  always_comb begin
    fault_select = '0;
    fault_chosen = '0;
    for (int j = FAULT_ENTRIES - 1; j >= 0; j--) begin
      fault_match[j] = fault_valid_r[j] && fault_r[j].tag == req_tag;
    end
    for (int j = FAULT_ENTRIES - 1; j >= 0; j--) begin
      if (fault_match[j]) begin
        fault_select = FAULT_ENTRIES'(1) << j;
      end
    end
    for (int j = 0; j < FAULT_ENTRIES; j++) begin
      if (fault_select[j]) begin
        fault_chosen = fault_r[j];
      end
    end
  end

  // The buffer answers only what the entries leave open, and not in the cycle
  // in which a new context is first seen, since it is cleared at its end.
  assign fault_answer = i_req_valid && !(lookup_hit || lookup_page_fault || lookup_access_fault)
      && |fault_match && !i_ctx_change;

  // RESPONSE
  logic                 resp_hit_r;
  logic [TLB_PPN_W-1:0] resp_ppn_r;
  logic                 resp_page_fault_r;
  logic                 resp_access_fault_r;
  logic                 resp_guest_fault_r;
  logic [TLB_GPA_W-1:0] resp_gpa_r;
  logic                 resp_gpa_implicit_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      resp_hit_r          <= 1'b0;
      resp_page_fault_r   <= 1'b0;
      resp_access_fault_r <= 1'b0;
      resp_guest_fault_r  <= 1'b0;
    end else begin
      resp_hit_r <= i_req_valid && lookup_hit;
      resp_page_fault_r <= i_req_valid
          && (lookup_page_fault || (fault_answer && fault_chosen.kind == FAULT_PAGE));
      resp_access_fault_r <= i_req_valid
          && (lookup_access_fault || (fault_answer && fault_chosen.kind == FAULT_ACCESS));
      resp_guest_fault_r <= fault_answer && fault_chosen.kind == FAULT_GUEST;
    end
  end

  always_ff @(posedge i_clk) begin
    resp_ppn_r          <= lookup_ppn;
    resp_gpa_r          <= fault_chosen.gpa;
    resp_gpa_implicit_r <= fault_chosen.gpa_implicit;
  end

  assign o_resp_hit          = resp_hit_r;
  assign o_resp_ppn          = resp_ppn_r;
  assign o_resp_page_fault   = resp_page_fault_r;
  assign o_resp_access_fault = resp_access_fault_r;
  assign o_resp_guest_fault  = resp_guest_fault_r;
  assign o_resp_gpa          = resp_gpa_r;
  assign o_resp_gpa_implicit = resp_gpa_implicit_r;

  // INSTALL
  // A new translation replaces every entry that overlaps it in its regime,
  // VMID and ASID (a global entry overlaps every ASID), so that a lookup never
  // matches two entries and a walk that saw a D or W bit set since displaces
  // the entry that lacked it. A fill in the cycle of a fence apply is checked
  // against the fence like the entries, and a translation the fence names is
  // not installed.
  logic                   install;
  logic [    ENTRIES-1:0] entry_overlap;
  logic [    ENTRIES-1:0] entry_free_first;
  logic [    ENTRIES-1:0] install_target;
  logic                   install_replaces;
  logic [ENTRY_IDX_W-1:0] victim_r;
  logic [    ENTRIES-1:0] entry_valid_nxt;

  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      logic [TLB_LEVEL_W-1:0] larger_level;
      larger_level = entry_r[i].level > i_fill_entry.level ? entry_r[i].level : i_fill_entry.level;
      entry_overlap[i] = entry_valid_r[i] &&
          ((entry_r[i].vpn ^ i_fill_entry.vpn) & level_mask(larger_level)) == '0 &&
          entry_r[i].regime == i_fill_entry.regime && entry_r[i].vmid == i_fill_entry.vmid && (
          entry_r[i].asid == i_fill_entry.asid || entry_r[i].global_map || i_fill_entry.global_map);
    end
  end

  assign install = i_fill_valid && i_fill_kind == FILL_INSTALL && !(i_fence_apply && fence_removes(
      i_fill_entry, i_fence
  ));
  assign entry_free_first = first_of_entries(~entry_valid_r);
  assign install_replaces = !(|entry_overlap) && !(|entry_free_first);

  always_comb begin
    if (|entry_overlap) begin
      install_target = first_of_entries(entry_overlap);
    end else if (|entry_free_first) begin
      install_target = entry_free_first;
    end else begin
      install_target = ENTRIES'(1) << victim_r;
    end
  end

  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      entry_valid_nxt[i] = entry_valid_r[i] &&
          !(i_fence_apply && fence_removes(entry_r[i], i_fence));
    end
    if (install) begin
      entry_valid_nxt = (entry_valid_nxt & ~entry_overlap) | install_target;
    end
  end

  // The victim pointer moves round the entries on every install that finds
  // neither an overlapping nor a free entry.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      entry_valid_r <= '0;
      victim_r      <= '0;
    end else begin
      entry_valid_r <= entry_valid_nxt;
      if (install && install_replaces) begin
        victim_r <= victim_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < ENTRIES; i++) begin
      if (install && install_target[i]) begin
        entry_r[i] <= i_fill_entry;
      end
    end
  end

  // FAULT BUFFER WRITE
  // A fault replaces one of the same tag, else the first free slot, else the
  // oldest. A fence apply removes the faults whose walks it could have
  // changed, and a context change removes every fault. Either wins over a
  // fault written in the same cycle, and its requester walks again.
  logic                     fault_write;
  logic                     fault_write_kept;
  logic [FAULT_ENTRIES-1:0] fault_fenced;
  logic [FAULT_ENTRIES-1:0] fault_same;
  logic [FAULT_ENTRIES-1:0] fault_oldest;
  logic [FAULT_ENTRIES-1:0] fault_free_first;
  logic [FAULT_ENTRIES-1:0] fault_target;

  assign fault_write = i_fill_valid && i_fill_kind == FILL_FAULT;
  assign fault_write_kept = fault_write && !i_ctx_change && !(i_fence_apply && fence_removes(
      fault_scope(i_fill_fault.tag), i_fence
  ));

  always_comb begin
    for (int j = 0; j < FAULT_ENTRIES; j++) begin
      fault_fenced[j] = i_fence_apply && fence_removes(fault_scope(fault_r[j].tag), i_fence);
    end
  end

  always_comb begin
    fault_free_first = '0;
    for (int j = FAULT_ENTRIES - 1; j >= 0; j--) begin
      fault_same[j] = fault_valid_r[j] && fault_r[j].tag == i_fill_fault.tag;
      fault_oldest[j] = fault_valid_r[j] && (fault_older_r[j] | ~fault_valid_r | (FAULT_ENTRIES'(1) << j))
          == '1;
      if (!fault_valid_r[j]) begin
        fault_free_first = FAULT_ENTRIES'(1) << j;
      end
    end
    if (|fault_same) begin
      fault_target = fault_same;
    end else if (|fault_free_first) begin
      fault_target = fault_free_first;
    end else begin
      fault_target = fault_oldest;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fault_valid_r <= '0;
      fault_older_r <= '0;
    end else if (i_ctx_change) begin
      fault_valid_r <= '0;
    end else begin
      for (int j = 0; j < FAULT_ENTRIES; j++) begin
        if (fault_write_kept && fault_target[j]) begin
          fault_valid_r[j] <= 1'b1;
          for (int k = 0; k < FAULT_ENTRIES; k++) begin
            fault_older_r[j][k] <= 1'b0;
            fault_older_r[k][j] <= k != j;
          end
        end else if ((fault_answer && fault_select[j]) || fault_fenced[j]) begin
          fault_valid_r[j] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int j = 0; j < FAULT_ENTRIES; j++) begin
      if (fault_write_kept && fault_target[j]) begin
        fault_r[j] <= i_fill_fault;
      end
    end
  end

  // MISS QUEUE
  // Misses merge when every tag field is equal. The oldest miss not yet sent
  // is offered, so the offer holds until the L2 takes it.
  logic      [MISS_ENTRIES-1:0]                   miss_valid_r;
  logic      [MISS_ENTRIES-1:0]                   miss_sent_r;
  tlb_miss_t [MISS_ENTRIES-1:0]                   miss_r;
  logic      [MISS_ENTRIES-1:0][MISS_ENTRIES-1:0] miss_older_r;
  logic                                           lookup_miss;
  logic      [MISS_ENTRIES-1:0]                   miss_merge;
  logic      [MISS_ENTRIES-1:0]                   miss_free_first;
  logic      [MISS_ENTRIES-1:0]                   miss_waiting;
  logic      [MISS_ENTRIES-1:0]                   miss_offer;
  logic      [MISS_ENTRIES-1:0]                   miss_release;
  logic                                           miss_alloc;
  tlb_miss_t                                      miss_offered;

  assign lookup_miss = i_req_valid && !lookup_hit && !lookup_page_fault && !lookup_access_fault
      && !fault_answer;
  assign miss_waiting = miss_valid_r & ~miss_sent_r;

  always_comb begin
    miss_free_first = '0;
    miss_offered    = '0;
    for (int k = MISS_ENTRIES - 1; k >= 0; k--) begin
      miss_merge[k] = miss_valid_r[k] && miss_r[k] == req_tag;
      miss_offer[k] = miss_waiting[k] && (miss_older_r[k] | ~miss_waiting | (MISS_ENTRIES'(1) << k))
          == '1;
      if (!miss_valid_r[k]) begin
        miss_free_first = MISS_ENTRIES'(1) << k;
      end
    end
    for (int k = 0; k < MISS_ENTRIES; k++) begin
      if (miss_offer[k]) begin
        miss_offered = miss_r[k];
      end
    end
  end

  // A fill releases every sent miss of its page, regime, ASID and VMID,
  // whatever the access, so that no miss waits on a fill that the L2 sent
  // under another miss's tag. A miss released early is only tried again.
  always_comb begin
    for (int k = 0; k < MISS_ENTRIES; k++) begin
      miss_release[k] = i_fill_valid && miss_valid_r[k] && miss_sent_r[k]
          && miss_r[k].vpn == i_fill_miss.vpn && miss_r[k].regime == i_fill_miss.regime
          && miss_r[k].asid == i_fill_miss.asid && miss_r[k].vmid == i_fill_miss.vmid;
    end
  end

  assign miss_alloc   = lookup_miss && !(|miss_merge) && |miss_free_first;
  assign o_miss_valid = |miss_offer;
  assign o_miss       = miss_offered;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      miss_valid_r <= '0;
      miss_sent_r  <= '0;
      miss_older_r <= '0;
    end else begin
      for (int k = 0; k < MISS_ENTRIES; k++) begin
        if (miss_alloc && miss_free_first[k]) begin
          miss_valid_r[k] <= 1'b1;
          miss_sent_r[k]  <= 1'b0;
          for (int m = 0; m < MISS_ENTRIES; m++) begin
            miss_older_r[k][m] <= 1'b0;
            miss_older_r[m][k] <= m != k;
          end
        end else if (miss_release[k]) begin
          miss_valid_r[k] <= 1'b0;
        end else if (i_miss_ready && miss_offer[k]) begin
          miss_sent_r[k] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < MISS_ENTRIES; k++) begin
      if (miss_alloc && miss_free_first[k]) begin
        miss_r[k] <= req_tag;
      end
    end
  end

  // ASSERTIONS
  a_one_answer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {o_resp_hit, o_resp_page_fault, o_resp_access_fault, o_resp_guest_fault}
  ));

  a_one_entry_matches :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(entry_match));

  a_miss_offer_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_miss_valid && !i_miss_ready |=> o_miss_valid && $stable(
      o_miss
  ));

  a_one_miss_offered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      miss_offer
  ) && (|miss_offer == |miss_waiting));

  a_misses_unique :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(miss_merge));

  a_faults_unique :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(fault_match));

  a_fault_oldest_when_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) &fault_valid_r |-> $onehot(
      fault_oldest
  ));

  a_fill_kind_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_fill_valid |-> i_fill_kind inside {FILL_INSTALL, FILL_FAULT, FILL_RETRY});

  if (FETCH) begin : g_fetch_assertions
    a_fetch_never_writes :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_req_store);
  end

endmodule
