// Store-queue forwarding checked against a shadow search over free stimulus.
module mfl_sq_forward_check
  import mfl_pkg::*;
#(
    localparam int SQ_ENTRIES = 4,
    localparam int ROB_ID_W = ROB_ID_W_DEFAULT,
    localparam int SQ_IDX_W = $clog2(SQ_ENTRIES),
    localparam int SQ_PTR_W = SQ_IDX_W + 1,
    localparam int SQ_CNT_W = $clog2(SQ_ENTRIES + 1),
    localparam int DWORD_IN_PAGE_W = PAGE_OFFSET_W - DWORD_OFFSET_W
) (
    input logic i_clk,
    input logic i_rst_n,

    // SQ STIMULUS
    input logic      [               1:0] i_pick_alloc_count,
    input logic      [               1:0] i_pick_alloc_lane,
    input logic                           i_pick_rob_gap,
    input logic                           i_pick_sta_valid,
    input logic      [      SQ_IDX_W-1:0] i_pick_sta_idx,
    input logic                           i_pick_sta_fault,
    input logic      [  DWORD_ADDR_W-1:0] i_pick_sta_dword,
    input mem_size_e                      i_pick_sta_size,
    input logic      [DWORD_OFFSET_W-1:0] i_pick_sta_offset,
    input logic                           i_pick_std_valid,
    input logic      [      SQ_IDX_W-1:0] i_pick_std_idx,
    input logic      [          XLEN-1:0] i_pick_std_data,
    input logic      [               2:0] i_pick_retire_count,
    input logic                           i_pick_flush,
    input logic      [      SQ_IDX_W-1:0] i_pick_flush_idx,
    input logic                           i_pick_drain_ready,

    // LOAD SEARCH STIMULUS
    input logic                            i_pick_filter_valid,
    input logic      [            PPN_W-1:0] i_pick_filter_ppn,
    input logic                            i_pick_search_valid,
    input logic      [         SQ_IDX_W:0] i_pick_search_rank,
    input logic      [DWORD_IN_PAGE_W-1:0] i_pick_search_offset,
    input mem_size_e                       i_pick_search_size,
    input logic      [ DWORD_OFFSET_W-1:0] i_pick_search_byte
);

  // STIMULUS AND SHADOW
  logic        [ ALLOC_LANES-1:0]                   alloc_valid;
  logic        [ ALLOC_LANES-1:0][    SQ_PTR_W-1:0] alloc_ptr;
  uop_kind_e   [ ALLOC_LANES-1:0]                   alloc_kind;
  logic        [ ALLOC_LANES-1:0][    ROB_ID_W-1:0] alloc_rob_id;
  logic        [ ALLOC_LANES-1:0]                   std_alloc_valid;
  logic        [ ALLOC_LANES-1:0][    SQ_PTR_W-1:0] std_alloc_ptr;
  logic        [RETIRE_LANES-1:0]                   retire_valid;
  uop_kind_e   [RETIRE_LANES-1:0]                   retire_kind;
  logic        [RETIRE_LANES-1:0][    ROB_ID_W-1:0] retire_rob_id;
  logic                                             flush_valid;
  logic        [    ROB_ID_W-1:0]                   flush_rob_id;
  logic                                             sta_valid;
  logic        [    SQ_IDX_W-1:0]                   sta_idx;
  sta_status_e                                      sta_status;
  logic        [DWORD_ADDR_W-1:0]                   sta_dword;
  logic        [ DWORD_BYTES-1:0]                   sta_mask;
  logic                                             std_valid;
  logic        [    SQ_IDX_W-1:0]                   std_idx;
  logic        [        XLEN-1:0]                   std_data;

  logic        [  SQ_ENTRIES-1:0]                   shadow_valid;
  logic        [  SQ_ENTRIES-1:0]                   shadow_wrap;
  logic        [  SQ_ENTRIES-1:0]                   shadow_addr_valid;
  logic        [  SQ_ENTRIES-1:0][DWORD_ADDR_W-1:0] shadow_dword;
  logic        [  SQ_ENTRIES-1:0][ DWORD_BYTES-1:0] shadow_mask;
  logic        [  SQ_ENTRIES-1:0]                   shadow_data_valid;
  logic        [  SQ_ENTRIES-1:0][        XLEN-1:0] shadow_data;
  logic        [  SQ_ENTRIES-1:0][             7:0] shadow_seq;
  logic        [    SQ_PTR_W-1:0]                   shadow_head;
  logic        [    SQ_PTR_W-1:0]                   shadow_tail;
  logic        [    SQ_CNT_W-1:0]                   shadow_free;
  logic                                             shadow_head_committed;
  logic                                             shadow_head_leaves;
  logic        [             7:0]                   shadow_seq_next;

  mfl_sq_driver #(
      .SQ_ENTRIES(SQ_ENTRIES),
      .ROB_ID_W  (ROB_ID_W),
      .TAG_DATA  (1'b0)
  ) u_driver (
      .i_clk                  (i_clk),
      .i_rst_n                (i_rst_n),
      .i_pick_alloc_count     (i_pick_alloc_count),
      .i_pick_alloc_lane      (i_pick_alloc_lane),
      .i_pick_rob_gap         (i_pick_rob_gap),
      .i_pick_sta_valid       (i_pick_sta_valid),
      .i_pick_sta_idx         (i_pick_sta_idx),
      .i_pick_sta_fault       (i_pick_sta_fault),
      .i_pick_sta_dword       (i_pick_sta_dword),
      .i_pick_sta_size        (i_pick_sta_size),
      .i_pick_sta_offset      (i_pick_sta_offset),
      .i_pick_std_valid       (i_pick_std_valid),
      .i_pick_std_idx         (i_pick_std_idx),
      .i_pick_std_data        (i_pick_std_data),
      .i_pick_retire_count    (i_pick_retire_count),
      .i_pick_flush           (i_pick_flush),
      .i_pick_flush_idx       (i_pick_flush_idx),
      .i_allow_alloc          (1'b1),
      .i_drain_ready          (i_pick_drain_ready),
      .o_alloc_valid          (alloc_valid),
      .o_alloc_ptr            (alloc_ptr),
      .o_alloc_kind           (alloc_kind),
      .o_alloc_rob_id         (alloc_rob_id),
      .o_std_alloc_valid      (std_alloc_valid),
      .o_std_alloc_ptr        (std_alloc_ptr),
      .o_retire_valid         (retire_valid),
      .o_retire_kind          (retire_kind),
      .o_retire_rob_id        (retire_rob_id),
      .o_flush_valid          (flush_valid),
      .o_flush_rob_id         (flush_rob_id),
      .o_sta_valid            (sta_valid),
      .o_sta_idx              (sta_idx),
      .o_sta_status           (sta_status),
      .o_sta_dword            (sta_dword),
      .o_sta_mask             (sta_mask),
      .o_std_valid            (std_valid),
      .o_std_idx              (std_idx),
      .o_std_data             (std_data),
      .o_shadow_valid         (shadow_valid),
      .o_shadow_wrap          (shadow_wrap),
      .o_shadow_addr_valid    (shadow_addr_valid),
      .o_shadow_dword         (shadow_dword),
      .o_shadow_mask          (shadow_mask),
      .o_shadow_data_valid    (shadow_data_valid),
      .o_shadow_data          (shadow_data),
      .o_shadow_seq           (shadow_seq),
      .o_shadow_head          (shadow_head),
      .o_shadow_tail          (shadow_tail),
      .o_shadow_free          (shadow_free),
      .o_shadow_head_committed(shadow_head_committed),
      .o_shadow_head_leaves   (shadow_head_leaves),
      .o_shadow_seq_next      (shadow_seq_next)
  );

  // LOAD SEARCH
  // The snapshot lies between the head and the tail, as the load pipe keeps it.
  logic                      search_valid;
  logic [      SQ_PTR_W-1:0] search_ptr;
  logic [   DWORD_BYTES-1:0] search_mask;
  logic [DWORD_OFFSET_W-1:0] search_byte;
  logic [      SQ_PTR_W-1:0] search_rank;

  always_comb begin
    unique case (i_pick_search_size)
      SIZE_B:  search_byte = i_pick_search_byte;
      SIZE_H:  search_byte = {i_pick_search_byte[2:1], 1'b0};
      SIZE_W:  search_byte = {i_pick_search_byte[2], 2'b00};
      default: search_byte = '0;
    endcase
  end

  assign search_rank = i_pick_search_rank;
  assign search_valid = i_pick_search_valid &&
      search_rank <= SQ_PTR_W'(SQ_ENTRIES) - SQ_PTR_W'(shadow_free);
  assign search_ptr = shadow_head + search_rank;
  assign search_mask = byte_mask(search_byte, i_pick_search_size);

  // UNIT UNDER TEST
  logic [  SQ_ENTRIES-1:0] st_ready;
  logic [    SQ_PTR_W-1:0] tail_ptr;
  logic [    SQ_CNT_W-1:0] free;
  logic                    fwd_hit;
  logic [    SQ_PTR_W-1:0] fwd_sq_ptr;
  logic                    fwd_cover;
  logic                    fwd_data_valid;
  logic [       PPN_W-1:0] fwd_ppn;
  logic [        XLEN-1:0] fwd_data;
  logic [  SQ_ENTRIES-1:0] data_valid;
  logic [    SQ_PTR_W-1:0] head_ptr;
  logic                    committed_empty;
  logic                    drain_valid;
  logic [DWORD_ADDR_W-1:0] drain_dword;
  logic [ DWORD_BYTES-1:0] drain_mask;
  logic [        XLEN-1:0] drain_data;

  mfl_store_queue #(
      .LOAD_PIPES(1),
      .LQ_ENTRIES(2),
      .SQ_ENTRIES(SQ_ENTRIES),
      .ROB_ID_W  (ROB_ID_W)
  ) u_sq (
      .i_clk                (i_clk),
      .i_rst_n              (i_rst_n),
      .i_alloc_valid        (alloc_valid),
      .i_alloc_ptr          (alloc_ptr),
      .i_alloc_lq_ptr       ('0),
      .i_alloc_kind         (alloc_kind),
      .i_alloc_rob_id       (alloc_rob_id),
      .i_alloc_pc           ('0),
      .i_link_valid         ('0),
      .i_link_sq_ptr        ('0),
      .i_link_prev_valid    ('0),
      .i_link_prev_sq_ptr   ('0),
      .o_st_ready           (st_ready),
      .i_std_alloc_valid    (std_alloc_valid),
      .i_std_alloc_ptr      (std_alloc_ptr),
      .o_tail_ptr           (tail_ptr),
      .o_free               (free),
      .i_retire_valid       (retire_valid),
      .i_retire_kind        (retire_kind),
      .i_retire_rob_id      (retire_rob_id),
      .i_flush_valid        (flush_valid),
      .i_flush_rob_id       (flush_rob_id),
      .i_sta_valid          (sta_valid),
      .i_sta_idx            (sta_idx),
      .i_sta_status         (sta_status),
      .i_sta_va             (VA_W'(sta_dword)),
      .i_sta_size           (SIZE_D),
      .i_sta_dword          (sta_dword),
      .i_sta_mask           (sta_mask),
      .i_sta_cause          (EXC_STORE_ACCESS),
      .i_sta_amo_func       (AMO_SWAP),
      .i_sta_dest           ('0),
      .i_sta_issue_sq_idx   ('0),
      .o_sta_issue_kind     (),
      .o_sta_lq_ptr         (),
      .o_sta_ptr            (),
      .o_sta_ssit_idx       (),
      .i_tlb_refill         (1'b0),
      .o_sta_issue_ready    (),
      .o_sta_replay_valid   (),
      .o_sta_replay_idx     (),
      .o_sta_replay_va      (),
      .o_sta_replay_size    (),
      .o_sta_replay_rob_id  (),
      .o_sta_replay_kind    (),
      .o_sta_replay_amo_func(),
      .o_sta_replay_dest    (),
      .i_std_valid          (std_valid),
      .i_std_idx            (std_idx),
      .i_std_data           (std_data),
      .i_filter_valid       (i_pick_filter_valid),
      .i_filter_ppn         (i_pick_filter_ppn),
      .i_search_valid       (search_valid),
      .i_search_offset      (i_pick_search_offset),
      .i_search_mask        (search_mask),
      .i_search_sq_ptr      (search_ptr),
      .o_fwd_hit            (fwd_hit),
      .o_fwd_sq_ptr         (fwd_sq_ptr),
      .o_fwd_cover          (fwd_cover),
      .o_fwd_data_valid     (fwd_data_valid),
      .o_fwd_ppn            (fwd_ppn),
      .o_fwd_data           (fwd_data),
      .o_fwd_alone          (),
      .o_fwd_page_hint      (),
      .o_data_valid         (data_valid),
      .o_head_ptr           (head_ptr),
      .o_committed_empty    (committed_empty),
      .o_sq_head_valid      (),
      .o_sq_head_kind       (),
      .o_sq_head_rob_id     (),
      .o_sq_head_pending    (),
      .o_sq_head_addr_valid (),
      .o_sq_head_fault      (),
      .o_sq_head_cause      (),
      .o_sq_head_va         (),
      .o_sq_head_dword      (),
      .o_sq_head_size       (),
      .o_sq_head_amo_func   (),
      .o_sq_head_dest       (),
      .o_sq_head_data_valid (),
      .o_sq_head_data       (),
      .i_seq_done           (1'b0),
      .o_sq_barrier_valid   (),
      .o_sq_barrier_ptr     (),
      .o_drain_valid        (drain_valid),
      .o_drain_dword        (drain_dword),
      .o_drain_mask         (drain_mask),
      .o_drain_data         (drain_data),
      .i_drain_ready        (i_pick_drain_ready)
  );

  // PAGE FILTER OF THE LAST CYCLE
  // A filtered search takes only the stores on the filter's page, and the
  // stores whose address was written in the filter's cycle or is written now.
  logic                  filter_valid_r;
  logic [     PPN_W-1:0] filter_ppn_r;
  logic [SQ_ENTRIES-1:0] written_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      filter_valid_r <= 1'b0;
      written_r      <= '0;
    end else begin
      filter_valid_r <= i_pick_filter_valid;
      for (int entry = 0; entry < SQ_ENTRIES; entry++) begin
        written_r[entry] <= sta_valid && sta_idx == SQ_IDX_W'(entry) && sta_status == STA_OK;
      end
    end
    filter_ppn_r <= i_pick_filter_ppn;
  end

  // SHADOW SEARCH
  // Scan every slot for the overlapping store of highest age rank below the
  // snapshot. A store whose address is written in this cycle counts as
  // resolved.
  logic                expect_hit;
  logic [SQ_IDX_W-1:0] expect_idx;
  logic                expect_cover;

  always_comb begin
    logic [SQ_PTR_W-1:0] best_rank;
    expect_hit   = 1'b0;
    expect_idx   = '0;
    expect_cover = 1'b0;
    best_rank    = '0;
    for (int entry = 0; entry < SQ_ENTRIES; entry++) begin
      logic [DWORD_ADDR_W-1:0] dword;
      logic [ DWORD_BYTES-1:0] mask;
      logic                    resolved;
      logic [    SQ_PTR_W-1:0] entry_rank;
      logic                    on_page;
      on_page = !filter_valid_r || written_r[entry] ||
          shadow_dword[entry][DWORD_ADDR_W-1:DWORD_IN_PAGE_W] == filter_ppn_r;
      resolved = shadow_addr_valid[entry];
      dword    = shadow_dword[entry];
      mask     = shadow_mask[entry];
      if (sta_valid && sta_idx == SQ_IDX_W'(entry) && sta_status == STA_OK) begin
        resolved = 1'b1;
        on_page  = 1'b1;
        dword    = sta_dword;
        mask     = sta_mask;
      end
      entry_rank = {shadow_wrap[entry], SQ_IDX_W'(entry)} - shadow_head;
      if (search_valid && shadow_valid[entry] && resolved && on_page && entry_rank < search_rank &&
          dword[DWORD_IN_PAGE_W-1:0] == i_pick_search_offset && (mask & search_mask) != '0 &&
          (!expect_hit || entry_rank > best_rank)) begin
        best_rank    = entry_rank;
        expect_hit   = 1'b1;
        expect_idx   = SQ_IDX_W'(entry);
        expect_cover = (mask & search_mask) == search_mask;
      end
    end
  end

  logic                expect_hit_r;
  logic [SQ_IDX_W-1:0] expect_idx_r;
  logic                expect_cover_r;
  logic                checking_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      expect_hit_r <= 1'b0;
      checking_r   <= 1'b0;
    end else begin
      expect_hit_r <= expect_hit;
      checking_r   <= u_driver.reset_seen_r;
    end
  end

  always_ff @(posedge i_clk) begin
    expect_idx_r   <= expect_idx;
    expect_cover_r <= expect_cover;
  end

  // E2 EXPECTATIONS
  // Data and its valid bit are those of the selected slot in the E2 cycle, and
  // only the bytes of the store's own mask are compared.
  logic                   hit_ok;
  logic                   select_ok;
  logic                   read_ok;
  logic [            7:0] low_byte;
  logic [DWORD_BYTES-1:0] expect_mask;

  always_comb begin
    expect_mask = shadow_mask[expect_idx_r];
    low_byte    = '0;
    for (int lane = DWORD_BYTES - 1; lane >= 0; lane--) begin
      if (expect_mask[lane]) begin
        low_byte = 8'(lane);
      end
    end
    read_ok = fwd_data_valid == shadow_data_valid[expect_idx_r] &&
        fwd_ppn == shadow_dword[expect_idx_r][DWORD_ADDR_W-1:DWORD_IN_PAGE_W];
    for (int lane = 0; lane < DWORD_BYTES; lane++) begin
      if (expect_mask[lane] && shadow_data_valid[expect_idx_r] &&
          fwd_data[8*lane+:8] != shadow_data[expect_idx_r][8*(lane-int'(low_byte))+:8]) begin
        read_ok = 1'b0;
      end
    end
  end

  assign hit_ok = fwd_hit == expect_hit_r;
  assign select_ok = !expect_hit_r ||
      (fwd_sq_ptr == {shadow_wrap[expect_idx_r], expect_idx_r} && fwd_cover == expect_cover_r);

  // QUEUE AGREEMENT
  logic pointers_ok;
  logic drain_ok;

  assign pointers_ok = tail_ptr == shadow_tail && head_ptr == shadow_head && free == shadow_free &&
      data_valid == shadow_data_valid;
  assign drain_ok = drain_valid == shadow_head_committed &&
      committed_empty == !shadow_head_committed;

  // INVARIANTS
  mfl_sq_state_check #(.SQ_ENTRIES(SQ_ENTRIES)) u_state_check (.i_clk(i_clk));

  // ASSERTIONS
  // One clocked expression each, so that Yosys proves them and Verilator runs
  // the same properties.

  // Checks start only after a reset
  a_checking_after_reset :
  assert property (@(posedge i_clk) !i_rst_n || !checking_r || u_driver.reset_seen_r);

  a_forward_hit :
  assert property (@(posedge i_clk) !i_rst_n || !checking_r || hit_ok);

  a_forward_select :
  assert property (@(posedge i_clk) !i_rst_n || !checking_r || select_ok);

  a_forward_read :
  assert property (@(posedge i_clk) !i_rst_n || !checking_r || !expect_hit_r || read_ok);

  a_queue_pointers :
  assert property (@(posedge i_clk) !i_rst_n || !checking_r || pointers_ok);

  a_drain_request :
  assert property (@(posedge i_clk) !i_rst_n || !checking_r || drain_ok);

  c_forward_full :
  cover property (@(posedge i_clk) i_rst_n && checking_r && fwd_hit && fwd_cover && fwd_data_valid);

  c_forward_far_lap :
  cover property (@(posedge i_clk) i_rst_n && checking_r && fwd_hit &&
                  fwd_sq_ptr[SQ_IDX_W] != shadow_head[SQ_IDX_W]);

`ifdef FORMAL
  // FORMAL RESET
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  always_comb begin
    if (!started_r) begin
      assume (!i_rst_n);
    end
  end
`endif

endmodule
