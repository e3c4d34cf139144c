// Committed stores from the SQ through the store buffer to the L1 write port, watched at one byte.
module mfl_drain_check
  import mfl_pkg::*;
#(
    localparam int SQ_ENTRIES = 4,
    localparam int CSB_ENTRIES = 4,
    localparam int MSHRS = 2,
    localparam int ROB_ID_W = ROB_ID_W_DEFAULT,
    localparam int SQ_IDX_W = $clog2(SQ_ENTRIES),
    localparam int SQ_PTR_W = SQ_IDX_W + 1,
    localparam int SQ_CNT_W = $clog2(SQ_ENTRIES + 1),
    localparam int CSB_IDX_W = $clog2(CSB_ENTRIES),
    localparam int MSHR_IDX_W = $clog2(MSHRS),
    localparam int TAG_W = 5,
    localparam int TAGS = 1 << TAG_W,
    localparam int SEQ_W = 8,
    localparam int SEQ_WINDOW = 28  // store numbers live at once, below the tag range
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
    input logic      [               2:0] i_pick_retire_count,
    input logic                           i_pick_flush,
    input logic      [      SQ_IDX_W-1:0] i_pick_flush_idx,

    // CONTROLLER STIMULUS
    input logic                   i_pick_wr_ready,
    input logic                   i_pick_resp_valid,
    input logic [  CSB_IDX_W-1:0] i_pick_resp_entry,
    input logic [            1:0] i_pick_resp_status,
    input logic [ MSHR_IDX_W-1:0] i_pick_resp_mshr,
    input logic [      MSHRS-1:0] i_pick_mshr_busy,
    input logic                   i_pick_event_valid,
    input logic [LINE_ADDR_W-1:0] i_pick_event_line,
    input logic                   i_pick_csb_close,
    input logic                   i_pick_search_valid,

    // WATCHED BYTE, TAKEN WHILE IN RESET
    input logic [  DWORD_ADDR_W-1:0] i_pick_watch_dword,
    input logic [DWORD_OFFSET_W-1:0] i_pick_watch_lane
);

  // WATCHED BYTE
  logic [  DWORD_ADDR_W-1:0] watch_dword_r;
  logic [DWORD_OFFSET_W-1:0] watch_lane_r;
  logic [   LINE_ADDR_W-1:0] watch_line;
  logic [ LINE_OFFSET_W-1:0] watch_pos;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      watch_dword_r <= i_pick_watch_dword;
      watch_lane_r  <= i_pick_watch_lane;
    end
  end

  assign watch_line = watch_dword_r[DWORD_ADDR_W-1:LINE_OFFSET_W-DWORD_OFFSET_W];
  assign watch_pos  = {watch_dword_r[LINE_OFFSET_W-DWORD_OFFSET_W-1:0], watch_lane_r};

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
  logic        [  SQ_ENTRIES-1:0][       SEQ_W-1:0] shadow_seq;
  logic        [    SQ_PTR_W-1:0]                   shadow_head;
  logic        [    SQ_PTR_W-1:0]                   shadow_tail;
  logic        [    SQ_CNT_W-1:0]                   shadow_free;
  logic                                             shadow_head_committed;
  logic                                             shadow_head_leaves;
  logic        [       SEQ_W-1:0]                   shadow_seq_next;

  logic                                             allow_alloc;
  logic                                             drain_ready;

  mfl_sq_driver #(
      .SQ_ENTRIES(SQ_ENTRIES),
      .ROB_ID_W  (ROB_ID_W),
      .TAG_DATA  (1'b1)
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
      .i_pick_std_data        ('0),
      .i_pick_retire_count    (i_pick_retire_count),
      .i_pick_flush           (i_pick_flush),
      .i_pick_flush_idx       (i_pick_flush_idx),
      .i_allow_alloc          (allow_alloc),
      .i_drain_ready          (drain_ready),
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

  // STORE QUEUE
  logic                    drain_valid;
  logic [DWORD_ADDR_W-1:0] drain_dword;
  logic [ DWORD_BYTES-1:0] drain_mask;
  logic [        XLEN-1:0] drain_data;
  logic [    SQ_PTR_W-1:0] tail_ptr;
  logic [    SQ_PTR_W-1:0] head_ptr;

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
      .o_st_ready           (),
      .i_std_alloc_valid    (std_alloc_valid),
      .i_std_alloc_ptr      (std_alloc_ptr),
      .o_tail_ptr           (tail_ptr),
      .o_free               (),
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
      .i_filter_valid       (1'b0),
      .i_filter_ppn         ('0),
      .i_search_valid       (1'b0),
      .i_search_offset      ('0),
      .i_search_mask        ('0),
      .i_search_sq_ptr      ('0),
      .o_fwd_hit            (),
      .o_fwd_sq_ptr         (),
      .o_fwd_cover          (),
      .o_fwd_data_valid     (),
      .o_fwd_ppn            (),
      .o_fwd_data           (),
      .o_fwd_alone          (),
      .o_fwd_page_hint      (),
      .o_data_valid         (),
      .o_head_ptr           (head_ptr),
      .o_committed_empty    (),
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
      .i_drain_ready        (drain_ready)
  );

  // STORE BUFFER
  logic                             wr_valid;
  logic                             wr_ready;
  logic           [  CSB_IDX_W-1:0] wr_entry;
  logic           [LINE_ADDR_W-1:0] wr_line;
  logic           [     LINE_W-1:0] wr_data;
  logic           [ LINE_BYTES-1:0] wr_mask;
  logic                             resp_valid;
  csb_wr_status_e                   resp_status;
  logic           [DWORD_BYTES-1:0] fwd_mask;
  logic           [       XLEN-1:0] fwd_data;
  logic                             csb_empty;
  logic           [CSB_ENTRIES-1:0] sent_r;

  assign wr_ready = i_pick_wr_ready;
  assign resp_valid = i_pick_resp_valid && sent_r[i_pick_resp_entry];
  assign resp_status = i_pick_resp_status == 2'd0 ? CSB_WR_DONE :
      i_pick_resp_status == 2'd1 ? CSB_WR_MSHR : CSB_WR_RETRY;

  mfl_store_buffer #(
      .LOAD_PIPES (1),
      .CSB_ENTRIES(CSB_ENTRIES),
      .MSHRS      (MSHRS)
  ) u_csb (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_drain_valid     (drain_valid),
      .i_drain_dword     (drain_dword),
      .i_drain_mask      (drain_mask),
      .i_drain_data      (drain_data),
      .o_drain_ready     (drain_ready),
      .i_search_valid    (i_pick_search_valid),
      .i_search_dword    (watch_dword_r),
      .o_fwd_mask        (fwd_mask),
      .o_fwd_data        (fwd_data),
      .o_wr_valid        (wr_valid),
      .o_wr_head         (),
      .i_wr_ready        (wr_ready),
      .o_wr_entry        (wr_entry),
      .o_wr_line         (wr_line),
      .o_wr_data         (wr_data),
      .o_wr_mask         (wr_mask),
      .i_wr_resp_valid   (resp_valid),
      .i_wr_resp_entry   (i_pick_resp_entry),
      .i_wr_resp_status  (resp_status),
      .i_wr_resp_mshr    (i_pick_resp_mshr),
      .i_mshr_busy       (i_pick_mshr_busy),
      .i_line_event_valid(i_pick_event_valid),
      .i_line_event_line (i_pick_event_line),
      .i_seq_csb_close   (i_pick_csb_close),
      .o_empty           (csb_empty)
  );

  // CONTROLLER MODEL
  // An accepted write is answered any number of cycles later, and only a done
  // answer puts its watched byte into the L1.
  logic [CSB_ENTRIES-1:0]      sent_watch_r;
  logic [CSB_ENTRIES-1:0][7:0] sent_byte_r;
  logic                        wr_accept;
  logic                        l1_write;
  logic [            7:0]      l1_byte;

  assign wr_accept = wr_valid && wr_ready;
  assign l1_write  = resp_valid && resp_status == CSB_WR_DONE && sent_watch_r[i_pick_resp_entry];
  assign l1_byte   = sent_byte_r[i_pick_resp_entry];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sent_r <= '0;
    end else begin
      if (resp_valid) begin
        sent_r[i_pick_resp_entry] <= 1'b0;
      end
      if (wr_accept) begin
        sent_r[wr_entry] <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (wr_accept) begin
      sent_watch_r[wr_entry] <= wr_line == watch_line && wr_mask[watch_pos];
      sent_byte_r[wr_entry]  <= wr_data[8*watch_pos+:8];
    end
  end

  // WATCHED-BYTE SHADOW
  // Every store that leaves the SQ with the watched byte is pending until the
  // L1 takes its byte or a younger one. The tag in the byte names the store,
  // and the low three bits name the data byte it came from.
  logic [    TAGS-1:0]            pending_r;
  logic [    TAGS-1:0][      2:0] pending_lane_r;
  logic [    TAGS-1:0][SEQ_W-1:0] pending_seq_r;
  logic [   TAG_W-1:0]            newest_tag_r;
  logic [   SEQ_W-1:0]            floor_r;  // no pending or queued store is older
  logic [SQ_IDX_W-1:0]            head_idx;
  logic                           drain_watch;
  logic [   TAG_W-1:0]            drain_tag;
  logic [         2:0]            drain_lane;
  logic [   TAG_W-1:0]            write_tag;
  logic                           write_ok;

  assign head_idx = shadow_head[SQ_IDX_W-1:0];
  assign drain_watch = shadow_head_leaves && shadow_dword[head_idx] == watch_dword_r &&
      shadow_mask[head_idx][watch_lane_r];
  assign drain_tag = shadow_seq[head_idx][TAG_W-1:0];
  assign write_tag = l1_byte[7:3];
  assign write_ok = pending_r[write_tag] && pending_lane_r[write_tag] == l1_byte[2:0];

  always_comb begin
    drain_lane = watch_lane_r;
    for (int lane = DWORD_BYTES - 1; lane >= 0; lane--) begin
      if (shadow_mask[head_idx][lane]) begin
        drain_lane = watch_lane_r - 3'(lane);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_r <= '0;
      floor_r   <= '0;
    end else begin
      for (int tag = 0; tag < TAGS; tag++) begin
        if (l1_write && pending_r[tag] &&
            SEQ_W'(pending_seq_r[tag] - floor_r) <= SEQ_W'(pending_seq_r[write_tag] - floor_r)) begin
          pending_r[tag] <= 1'b0;
        end
      end
      if (drain_watch) begin
        pending_r[drain_tag] <= 1'b1;
      end
      if (pending_r == '0 && !drain_watch) begin
        floor_r <= shadow_valid[head_idx] ? shadow_seq[head_idx] : shadow_seq_next;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (drain_watch) begin
      pending_lane_r[drain_tag] <= drain_lane;
      pending_seq_r[drain_tag]  <= shadow_seq[head_idx];
      newest_tag_r              <= drain_tag;
    end
  end

  // Allocation waits while the live store numbers would span the tag range.
  assign allow_alloc = SEQ_W'(shadow_seq_next - floor_r) < SEQ_W'(SEQ_WINDOW);

  // LOAD SEARCH EXPECTATION
  logic       search_expect_r;
  logic [7:0] search_byte_r;
  logic       search_checked_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      search_checked_r <= 1'b0;
    end else begin
      search_checked_r <= i_pick_search_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    search_expect_r <= pending_r != '0;
    search_byte_r   <= {newest_tag_r, pending_lane_r[newest_tag_r]};
  end

  // SQ DRAIN REQUEST
  logic                   sq_drain_ok;
  logic [DWORD_BYTES-1:0] head_mask;
  logic [            7:0] head_low;

  always_comb begin
    head_mask = shadow_mask[head_idx];
    head_low  = '0;
    for (int lane = DWORD_BYTES - 1; lane >= 0; lane--) begin
      if (head_mask[lane]) begin
        head_low = 8'(lane);
      end
    end
    sq_drain_ok = drain_valid == shadow_head_committed;
    if (shadow_head_committed) begin
      if (drain_dword != shadow_dword[head_idx] || drain_mask != head_mask) begin
        sq_drain_ok = 1'b0;
      end
      for (int lane = 0; lane < DWORD_BYTES; lane++) begin
        if (head_mask[lane] &&
            drain_data[8*lane+:8] != shadow_data[head_idx][8*(lane-int'(head_low))+:8]) begin
          sq_drain_ok = 1'b0;
        end
      end
    end
  end

  logic checking_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      checking_r <= 1'b0;
    end else begin
      checking_r <= u_driver.reset_seen_r;
    end
  end

  // INVARIANTS
  // Facts of the queues and of the shadows that the induction step needs.
  // Store numbers are compared by their distance from the floor, which stays
  // below the tag range.
  mfl_sq_state_check #(.SQ_ENTRIES(SQ_ENTRIES)) u_state_check (.i_clk(i_clk));

  // Store numbers
  logic [SQ_ENTRIES-1:0][SEQ_W-1:0] entry_number;  // distance from the floor
  logic [      TAGS-1:0][SEQ_W-1:0] pending_number;
  logic [     SEQ_W-1:0]            next_number;
  logic                             numbers_ok;

  always_comb begin
    next_number = SEQ_W'(shadow_seq_next - floor_r);
    for (int entry = 0; entry < SQ_ENTRIES; entry++) begin
      entry_number[entry] = SEQ_W'(shadow_seq[entry] - floor_r);
    end
    for (int tag = 0; tag < TAGS; tag++) begin
      pending_number[tag] = SEQ_W'(pending_seq_r[tag] - floor_r);
    end
  end

  always_comb begin
    numbers_ok = next_number <= SEQ_W'(SEQ_WINDOW + 1);
    for (int entry = 0; entry < SQ_ENTRIES; entry++) begin
      logic [SQ_PTR_W-1:0] entry_rank;
      entry_rank = {shadow_wrap[entry], SQ_IDX_W'(entry)} - shadow_head;
      if (shadow_valid[entry] && entry_number[entry] >= next_number) begin
        numbers_ok = 1'b0;
      end
      for (int lane = 0; lane < DWORD_BYTES; lane++) begin
        if (shadow_valid[entry] && shadow_data_valid[entry] &&
            shadow_data[entry][8*lane+:8] != {shadow_seq[entry][TAG_W-1:0], 3'(lane)}) begin
          numbers_ok = 1'b0;
        end
      end
      for (int other = 0; other < SQ_ENTRIES; other++) begin
        logic [SQ_PTR_W-1:0] other_rank;
        other_rank = {shadow_wrap[other], SQ_IDX_W'(other)} - shadow_head;
        if (shadow_valid[entry] && shadow_valid[other] && entry_rank < other_rank &&
            entry_number[entry] >= entry_number[other]) begin
          numbers_ok = 1'b0;
        end
      end
    end
  end

  // Pending stores
  logic pending_ok;

  always_comb begin
    pending_ok = pending_r == '0 || pending_r[newest_tag_r];
    for (int tag = 0; tag < TAGS; tag++) begin
      if (pending_r[tag] && (pending_seq_r[tag][TAG_W-1:0] != TAG_W'(tag) ||
          pending_number[tag] >= next_number ||
          pending_number[tag] > pending_number[newest_tag_r])) begin
        pending_ok = 1'b0;
      end
      for (int entry = 0; entry < SQ_ENTRIES; entry++) begin
        if (pending_r[tag] && shadow_valid[entry] &&
            pending_number[tag] >= entry_number[entry]) begin
          pending_ok = 1'b0;
        end
      end
    end
  end

  // CSB entries of one line
  // The states are those of the CSB's own enumeration.
  localparam logic [1:0] CSB_STATE_OPEN = 2'd0;
  localparam logic [1:0] CSB_STATE_CLOSED = 2'd1;
  localparam logic [1:0] CSB_STATE_SENT = 2'd2;

  logic [CSB_ENTRIES-1:0] csb_valid;
  logic [CSB_ENTRIES-1:0] csb_behind;
  logic                   csb_lines_ok;
  logic                   csb_send_ok;

  assign csb_valid  = u_csb.valid_r;
  assign csb_behind = u_csb.behind_r;

  always_comb begin
    csb_lines_ok = 1'b1;
    csb_send_ok  = (u_csb.send_sel_r & (u_csb.send_sel_r - 1'b1)) == '0;
    for (int entry = 0; entry < CSB_ENTRIES; entry++) begin
      logic [CSB_IDX_W-1:0] ahead;
      ahead = u_csb.ahead_r[entry];
      for (int other = 0; other < CSB_ENTRIES; other++) begin
        if (other != entry && csb_valid[entry] && csb_valid[other] &&
            u_csb.line_r[entry] == u_csb.line_r[other] &&
            csb_behind[entry] == csb_behind[other]) begin
          csb_lines_ok = 1'b0;
        end
        if (other != entry && csb_valid[entry] && csb_valid[other] &&
            u_csb.older_r[entry][other] == u_csb.older_r[other][entry]) begin
          csb_send_ok = 1'b0;
        end
      end
      if (csb_valid[entry] && csb_behind[entry] &&
          (!csb_valid[ahead] || csb_behind[ahead] || u_csb.state_r[ahead] == CSB_STATE_OPEN ||
           u_csb.line_r[ahead] != u_csb.line_r[entry] ||
           !(u_csb.state_r[entry] inside {CSB_STATE_OPEN, CSB_STATE_CLOSED}))) begin
        csb_lines_ok = 1'b0;
      end
      if (sent_r[entry] != (csb_valid[entry] && u_csb.state_r[entry] == CSB_STATE_SENT)) begin
        csb_send_ok = 1'b0;
      end
      if (u_csb.send_sel_r[entry] &&
          (!csb_valid[entry] || csb_behind[entry] || u_csb.state_r[entry] != CSB_STATE_CLOSED)) begin
        csb_send_ok = 1'b0;
      end
    end
  end

  // Watched byte in the CSB
  logic [CSB_ENTRIES-1:0]            csb_watch;
  logic [CSB_ENTRIES-1:0][      7:0] csb_byte;
  logic [CSB_ENTRIES-1:0][TAG_W-1:0] csb_tag;
  logic                              csb_bytes_ok;
  logic                              csb_newest_ok;
  logic                              sent_ok;

  always_comb begin
    for (int entry = 0; entry < CSB_ENTRIES; entry++) begin
      csb_watch[entry] = csb_valid[entry] && u_csb.line_r[entry] == watch_line &&
          u_csb.mask_r[entry][watch_pos];
      csb_byte[entry] = u_csb.data_r[entry][8*watch_pos+:8];
      csb_tag[entry] = csb_byte[entry][7:3];
    end
  end

  always_comb begin
    csb_bytes_ok  = 1'b1;
    csb_newest_ok = pending_r == '0;
    sent_ok       = 1'b1;
    for (int entry = 0; entry < CSB_ENTRIES; entry++) begin
      if (csb_watch[entry] && (!pending_r[csb_tag[entry]] ||
          pending_lane_r[csb_tag[entry]] != csb_byte[entry][2:0])) begin
        csb_bytes_ok = 1'b0;
      end
      if (csb_watch[entry] && csb_behind[entry] && csb_watch[u_csb.ahead_r[entry]] &&
          pending_number[csb_tag[u_csb.ahead_r[entry]]] >= pending_number[csb_tag[entry]]) begin
        csb_bytes_ok = 1'b0;
      end
      if (csb_watch[entry] && (csb_behind[entry] || (csb_watch & csb_behind) == '0) &&
          csb_tag[entry] == newest_tag_r) begin
        csb_newest_ok = 1'b1;
      end
      if (sent_r[entry] && (sent_watch_r[entry] != csb_watch[entry] ||
          (sent_watch_r[entry] && sent_byte_r[entry] != csb_byte[entry]))) begin
        sent_ok = 1'b0;
      end
    end
    for (int tag = 0; tag < TAGS; tag++) begin
      logic covered;
      covered = 1'b0;
      for (int entry = 0; entry < CSB_ENTRIES; entry++) begin
        if (csb_watch[entry] && pending_number[csb_tag[entry]] >= pending_number[tag]) begin
          covered = 1'b1;
        end
      end
      if (pending_r[tag] && !covered) begin
        csb_bytes_ok = 1'b0;
      end
    end
  end

  // ASSERTIONS
  // One clocked expression each, so that Yosys proves them and Verilator runs
  // the same properties.

  // Checks start only after a reset
  a_checking_after_reset :
  assert property (@(posedge i_clk) !i_rst_n || !checking_r || u_driver.reset_seen_r);

  // Live store numbers lie above the floor, rise along the SQ and tag the data
  a_store_numbers :
  assert property (@(posedge i_clk) !u_driver.reset_seen_r || numbers_ok);

  // Pending stores are older than the SQ's and no newer than the newest
  a_pending_stores :
  assert property (@(posedge i_clk) !u_driver.reset_seen_r || pending_ok);

  // At most two CSB entries a line, the younger behind a closed older one
  a_csb_lines :
  assert property (@(posedge i_clk) !u_driver.reset_seen_r || csb_lines_ok);

  // One closed entry requested, and the controller holds the sent ones
  a_csb_send :
  assert property (@(posedge i_clk) !u_driver.reset_seen_r || csb_send_ok);

  // Watched bytes in the CSB are pending stores in age order, covering all
  a_csb_watched_bytes :
  assert property (@(posedge i_clk) !u_driver.reset_seen_r || csb_bytes_ok);

  // The youngest watched byte is the newest store's
  a_csb_newest :
  assert property (@(posedge i_clk) !u_driver.reset_seen_r || csb_newest_ok);

  // A sent write carries the entry's watched byte
  a_sent_byte :
  assert property (@(posedge i_clk) !u_driver.reset_seen_r || sent_ok);

  a_sq_drain_once :
  assert property (@(posedge i_clk) !i_rst_n || !checking_r || sq_drain_ok);

  a_sq_pointers :
  assert property (@(posedge i_clk) !i_rst_n || !checking_r ||
                   (tail_ptr == shadow_tail && head_ptr == shadow_head));

  a_l1_write_once_in_order :
  assert property (@(posedge i_clk) !i_rst_n || !checking_r || !l1_write || write_ok);

  a_no_store_lost :
  assert property (@(posedge i_clk) !i_rst_n || !checking_r || !csb_empty || pending_r == '0);

  a_search_newest_unwritten :
  assert property (@(posedge i_clk) !i_rst_n || !checking_r || !search_checked_r ||
                   (fwd_mask[watch_lane_r] == search_expect_r &&
                    (!search_expect_r || fwd_data[8*watch_lane_r+:8] == search_byte_r)));

  c_write_with_other_pending :
  cover property (@(posedge i_clk) i_rst_n && checking_r && l1_write && write_ok &&
                  (pending_r & ~(TAGS'(1) << write_tag)) != '0);

  c_search_unwritten :
  cover property (@(posedge i_clk) i_rst_n && checking_r && search_checked_r && search_expect_r &&
                  fwd_mask[watch_lane_r]);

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
