// Legal store-queue stimulus from free inputs, with a shadow of every SQ slot.
module mfl_sq_driver
  import mfl_pkg::*;
#(
    parameter int SQ_ENTRIES = 4,
    parameter int ROB_ID_W = ROB_ID_W_DEFAULT,
    parameter bit TAG_DATA = 1'b0,  // STD data carries the store number
    localparam int SQ_IDX_W = $clog2(SQ_ENTRIES),
    localparam int SQ_PTR_W = SQ_IDX_W + 1,
    localparam int SQ_CNT_W = $clog2(SQ_ENTRIES + 1),
    localparam int SEQ_W = 8
) (
    input logic i_clk,
    input logic i_rst_n,

    // FREE CHOICES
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
    input logic                           i_allow_alloc,

    // DRAIN HANDSHAKE SEEN BY THE SQ
    input logic i_drain_ready,

    // SQ INPUTS
    output logic        [ ALLOC_LANES-1:0]               o_alloc_valid,
    output logic        [ ALLOC_LANES-1:0][SQ_PTR_W-1:0] o_alloc_ptr,
    output uop_kind_e   [ ALLOC_LANES-1:0]               o_alloc_kind,
    output logic        [ ALLOC_LANES-1:0][ROB_ID_W-1:0] o_alloc_rob_id,
    output logic        [ ALLOC_LANES-1:0]               o_std_alloc_valid,
    output logic        [ ALLOC_LANES-1:0][SQ_PTR_W-1:0] o_std_alloc_ptr,
    output logic        [RETIRE_LANES-1:0]               o_retire_valid,
    output uop_kind_e   [RETIRE_LANES-1:0]               o_retire_kind,
    output logic        [RETIRE_LANES-1:0][ROB_ID_W-1:0] o_retire_rob_id,
    output logic                                         o_flush_valid,
    output logic        [    ROB_ID_W-1:0]               o_flush_rob_id,
    output logic                                         o_sta_valid,
    output logic        [    SQ_IDX_W-1:0]               o_sta_idx,
    output sta_status_e                                  o_sta_status,
    output logic        [DWORD_ADDR_W-1:0]               o_sta_dword,
    output logic        [ DWORD_BYTES-1:0]               o_sta_mask,
    output logic                                         o_std_valid,
    output logic        [    SQ_IDX_W-1:0]               o_std_idx,
    output logic        [        XLEN-1:0]               o_std_data,

    // SHADOW STATE
    output logic [SQ_ENTRIES-1:0]                   o_shadow_valid,
    output logic [SQ_ENTRIES-1:0]                   o_shadow_wrap,
    output logic [SQ_ENTRIES-1:0]                   o_shadow_addr_valid,
    output logic [SQ_ENTRIES-1:0][DWORD_ADDR_W-1:0] o_shadow_dword,
    output logic [SQ_ENTRIES-1:0][ DWORD_BYTES-1:0] o_shadow_mask,
    output logic [SQ_ENTRIES-1:0]                   o_shadow_data_valid,
    output logic [SQ_ENTRIES-1:0][        XLEN-1:0] o_shadow_data,
    output logic [SQ_ENTRIES-1:0][       SEQ_W-1:0] o_shadow_seq,
    output logic [  SQ_PTR_W-1:0]                   o_shadow_head,
    output logic [  SQ_PTR_W-1:0]                   o_shadow_tail,
    output logic [  SQ_CNT_W-1:0]                   o_shadow_free,
    output logic                                    o_shadow_head_committed,
    output logic                                    o_shadow_head_leaves,
    output logic [     SEQ_W-1:0]                   o_shadow_seq_next
);

  // POINTER HELPERS
  // The shadow needs a power-of-two queue. Its pointers with the wrap bit then
  // count modulo two laps, and the age of a pointer is its plain distance from
  // the head.
  function automatic logic [SQ_PTR_W-1:0] rank(input logic [SQ_PTR_W-1:0] head,
                                               input logic [SQ_PTR_W-1:0] ptr);
    return ptr - head;
  endfunction

  // SLOT STATE
  logic [SQ_ENTRIES-1:0]                   valid_r;
  logic [SQ_ENTRIES-1:0]                   wrap_r;
  logic [SQ_ENTRIES-1:0][    ROB_ID_W-1:0] rob_id_r;  // STA id, the STD id follows it
  logic [SQ_ENTRIES-1:0]                   addr_valid_r;
  logic [SQ_ENTRIES-1:0]                   fault_r;
  logic [SQ_ENTRIES-1:0][DWORD_ADDR_W-1:0] dword_r;
  logic [SQ_ENTRIES-1:0][ DWORD_BYTES-1:0] mask_r;
  logic [SQ_ENTRIES-1:0]                   data_valid_r;
  logic [SQ_ENTRIES-1:0][        XLEN-1:0] data_r;
  logic [SQ_ENTRIES-1:0][       SEQ_W-1:0] seq_r;
  logic [SQ_ENTRIES-1:0]                   sta_retired_r;
  logic [SQ_ENTRIES-1:0]                   std_retired_r;

  // QUEUE POINTERS
  logic [  SQ_PTR_W-1:0]                   head_r;
  logic [  SQ_PTR_W-1:0]                   tail_r;
  logic [  SQ_PTR_W-1:0]                   sta_retire_ptr_r;
  logic [  SQ_PTR_W-1:0]                   std_retire_ptr_r;
  logic [  ROB_ID_W-1:0]                   rob_next_r;
  logic [     SEQ_W-1:0]                   seq_next_r;
  logic [  SQ_PTR_W-1:0]                   occupancy;
  logic [  SQ_IDX_W-1:0]                   head_idx;

  assign occupancy = rank(head_r, tail_r);
  assign head_idx  = head_r[SQ_IDX_W-1:0];

  // ALLOCATION
  // Up to two stores a cycle, each an STA lane followed by its STD lane.
  logic [  SQ_PTR_W-1:0]               alloc_count;
  logic [SQ_ENTRIES-1:0]               alloc_write;
  logic [SQ_ENTRIES-1:0]               alloc_wrap;
  logic [SQ_ENTRIES-1:0][ROB_ID_W-1:0] alloc_rob_id;
  logic [SQ_ENTRIES-1:0][   SEQ_W-1:0] alloc_seq;
  logic [  ROB_ID_W-1:0]               rob_step;

  assign rob_step = ROB_ID_W'(2) + ROB_ID_W'(i_pick_rob_gap);

  always_comb begin
    int first_lane;
    alloc_count = SQ_PTR_W'(i_pick_alloc_count);
    if (alloc_count > SQ_PTR_W'(2)) begin
      alloc_count = SQ_PTR_W'(2);
    end
    if (alloc_count > SQ_PTR_W'(SQ_ENTRIES) - occupancy || o_flush_valid || !i_allow_alloc) begin
      alloc_count = '0;
    end
    first_lane = 0;
    if (alloc_count == SQ_PTR_W'(1) && i_pick_alloc_lane == 2'd1) begin
      first_lane = 1;
    end
    if (alloc_count == SQ_PTR_W'(1) && i_pick_alloc_lane == 2'd2) begin
      first_lane = 2;
    end

    o_alloc_valid     = '0;
    o_alloc_ptr       = '0;
    o_alloc_kind      = {ALLOC_LANES{UOP_LOAD}};
    o_alloc_rob_id    = '0;
    o_std_alloc_valid = '0;
    o_std_alloc_ptr   = '0;
    alloc_write       = '0;
    alloc_wrap        = wrap_r;
    alloc_rob_id      = rob_id_r;
    alloc_seq         = seq_r;
    for (int store = 0; store < 2; store++) begin
      logic [SQ_PTR_W-1:0] ptr;
      logic [ROB_ID_W-1:0] rob_id;
      ptr    = tail_r + SQ_PTR_W'(store);
      rob_id = store == 0 ? rob_next_r : rob_next_r + rob_step;
      if (SQ_PTR_W'(store) < alloc_count) begin
        o_alloc_valid[first_lane+2*store]       = 1'b1;
        o_alloc_ptr[first_lane+2*store]         = ptr;
        o_alloc_kind[first_lane+2*store]        = UOP_STA;
        o_alloc_rob_id[first_lane+2*store]      = rob_id;
        o_alloc_kind[first_lane+2*store+1]      = UOP_STD;
        o_alloc_rob_id[first_lane+2*store+1]    = rob_id + ROB_ID_W'(1);
        o_std_alloc_valid[first_lane+2*store+1] = 1'b1;
        o_std_alloc_ptr[first_lane+2*store+1]   = ptr;
        alloc_write[ptr[SQ_IDX_W-1:0]]          = 1'b1;
        alloc_wrap[ptr[SQ_IDX_W-1:0]]           = ptr[SQ_IDX_W];
        alloc_rob_id[ptr[SQ_IDX_W-1:0]]         = rob_id;
        alloc_seq[ptr[SQ_IDX_W-1:0]]            = seq_next_r + SEQ_W'(store);
      end
    end
  end

  // RETIRE
  // Program order is the STA then the STD of each store. A micro-op retires
  // only once its write has landed, and the lanes are packed from lane 0.
  logic [SQ_ENTRIES-1:0] sta_retire_write;
  logic [SQ_ENTRIES-1:0] std_retire_write;
  logic [  SQ_PTR_W-1:0] sta_retire_ptr_nxt;
  logic [  SQ_PTR_W-1:0] std_retire_ptr_nxt;

  always_comb begin
    logic                blocked;
    logic [SQ_IDX_W-1:0] slot;
    o_retire_valid     = '0;
    o_retire_kind      = {RETIRE_LANES{UOP_LOAD}};
    o_retire_rob_id    = '0;
    sta_retire_write   = '0;
    std_retire_write   = '0;
    sta_retire_ptr_nxt = sta_retire_ptr_r;
    std_retire_ptr_nxt = std_retire_ptr_r;
    blocked            = 1'b0;
    slot               = '0;
    for (int lane = 0; lane < RETIRE_LANES; lane++) begin
      if (!blocked && 3'(lane) < i_pick_retire_count) begin
        if (std_retire_ptr_nxt != sta_retire_ptr_nxt) begin
          slot = std_retire_ptr_nxt[SQ_IDX_W-1:0];
          if (data_valid_r[slot]) begin
            o_retire_valid[lane]   = 1'b1;
            o_retire_kind[lane]    = UOP_STD;
            o_retire_rob_id[lane]  = rob_id_r[slot] + ROB_ID_W'(1);
            std_retire_write[slot] = 1'b1;
            std_retire_ptr_nxt     = std_retire_ptr_nxt + SQ_PTR_W'(1);
          end else begin
            blocked = 1'b1;
          end
        end else begin
          slot = sta_retire_ptr_nxt[SQ_IDX_W-1:0];
          if (rank(head_r, sta_retire_ptr_nxt) < occupancy && addr_valid_r[slot]) begin
            o_retire_valid[lane]   = 1'b1;
            o_retire_kind[lane]    = UOP_STA;
            o_retire_rob_id[lane]  = rob_id_r[slot];
            sta_retire_write[slot] = 1'b1;
            sta_retire_ptr_nxt     = sta_retire_ptr_nxt + SQ_PTR_W'(1);
          end else begin
            blocked = 1'b1;
          end
        end
      end
    end
  end

  // FLUSH
  // The flush starts at an STA that has not retired and does not retire in
  // this cycle, so it never falls between an STA and its STD.
  logic [SQ_ENTRIES-1:0] flush_remove;
  logic [  SQ_PTR_W-1:0] flush_ptr;

  assign flush_ptr = {wrap_r[i_pick_flush_idx], i_pick_flush_idx};

  always_comb begin
    o_flush_valid = i_pick_flush && valid_r[i_pick_flush_idx] &&
        rank(head_r, flush_ptr) >= rank(head_r, sta_retire_ptr_nxt);
    o_flush_rob_id = rob_id_r[i_pick_flush_idx];
    for (int entry = 0; entry < SQ_ENTRIES; entry++) begin
      flush_remove[entry] = o_flush_valid && valid_r[entry] &&
          rank(head_r, {wrap_r[entry], SQ_IDX_W'(entry)}) >= rank(head_r, flush_ptr);
    end
  end

  // STA AND STD WRITES
  logic [DWORD_OFFSET_W-1:0] sta_offset;

  always_comb begin
    unique case (i_pick_sta_size)
      SIZE_B:  sta_offset = i_pick_sta_offset;
      SIZE_H:  sta_offset = {i_pick_sta_offset[2:1], 1'b0};
      SIZE_W:  sta_offset = {i_pick_sta_offset[2], 2'b00};
      default: sta_offset = '0;
    endcase
  end

  assign o_sta_valid = i_pick_sta_valid && valid_r[i_pick_sta_idx] &&
      !sta_retired_r[i_pick_sta_idx] && !addr_valid_r[i_pick_sta_idx] &&
      !fault_r[i_pick_sta_idx];
  assign o_sta_idx = i_pick_sta_idx;
  assign o_sta_status = i_pick_sta_fault ? STA_FAULT : STA_OK;
  assign o_sta_dword = i_pick_sta_dword;
  assign o_sta_mask = byte_mask(sta_offset, i_pick_sta_size);

  // Tagged data gives every byte the low bits of its store number and its own
  // byte index, so a byte seen at the L1 names the store and the lane it came
  // from.
  logic [XLEN-1:0] tagged_data;

  always_comb begin
    for (int lane = 0; lane < DWORD_BYTES; lane++) begin
      tagged_data[8*lane+:8] = {seq_r[i_pick_std_idx][4:0], 3'(lane)};
    end
  end

  assign o_std_valid = i_pick_std_valid && valid_r[i_pick_std_idx] &&
      !std_retired_r[i_pick_std_idx] && !data_valid_r[i_pick_std_idx];
  assign o_std_idx = i_pick_std_idx;
  assign o_std_data = TAG_DATA ? tagged_data : i_pick_std_data;

  // DRAIN
  logic head_committed;
  logic head_leaves;

  assign head_committed = valid_r[head_idx] && sta_retired_r[head_idx] && std_retired_r[head_idx];
  assign head_leaves = head_committed && i_drain_ready;

  // SHADOW UPDATE
  logic [SQ_PTR_W-1:0] tail_nxt;
  logic [ROB_ID_W-1:0] rob_advance;

  assign tail_nxt = o_flush_valid ? flush_ptr : tail_r + alloc_count;
  assign rob_advance = alloc_count == SQ_PTR_W'(2) ? rob_step + rob_step :
      alloc_count == SQ_PTR_W'(1) ? rob_step : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r          <= '0;
      addr_valid_r     <= '0;
      fault_r          <= '0;
      data_valid_r     <= '0;
      sta_retired_r    <= '0;
      std_retired_r    <= '0;
      head_r           <= '0;
      tail_r           <= '0;
      sta_retire_ptr_r <= '0;
      std_retire_ptr_r <= '0;
      rob_next_r       <= '0;
      seq_next_r       <= '0;
    end else begin
      for (int entry = 0; entry < SQ_ENTRIES; entry++) begin
        if (alloc_write[entry]) begin
          valid_r[entry]       <= 1'b1;
          addr_valid_r[entry]  <= 1'b0;
          fault_r[entry]       <= 1'b0;
          data_valid_r[entry]  <= 1'b0;
          sta_retired_r[entry] <= 1'b0;
          std_retired_r[entry] <= 1'b0;
        end else begin
          if (flush_remove[entry] || (head_leaves && head_idx == SQ_IDX_W'(entry))) begin
            valid_r[entry] <= 1'b0;
          end
          if (o_sta_valid && o_sta_idx == SQ_IDX_W'(entry)) begin
            addr_valid_r[entry] <= !i_pick_sta_fault;
            fault_r[entry]      <= i_pick_sta_fault;
          end
          if (o_std_valid && o_std_idx == SQ_IDX_W'(entry)) begin
            data_valid_r[entry] <= 1'b1;
          end
          if (sta_retire_write[entry]) begin
            sta_retired_r[entry] <= 1'b1;
          end
          if (std_retire_write[entry]) begin
            std_retired_r[entry] <= 1'b1;
          end
        end
      end
      head_r           <= head_leaves ? head_r + SQ_PTR_W'(1) : head_r;
      tail_r           <= tail_nxt;
      sta_retire_ptr_r <= sta_retire_ptr_nxt;
      std_retire_ptr_r <= std_retire_ptr_nxt;
      rob_next_r       <= o_flush_valid ? o_flush_rob_id : rob_next_r + rob_advance;
      seq_next_r       <= seq_next_r + SEQ_W'(alloc_count);
    end
  end

  always_ff @(posedge i_clk) begin
    for (int entry = 0; entry < SQ_ENTRIES; entry++) begin
      if (alloc_write[entry]) begin
        wrap_r[entry]   <= alloc_wrap[entry];
        rob_id_r[entry] <= alloc_rob_id[entry];
        seq_r[entry]    <= alloc_seq[entry];
      end
      if (o_sta_valid && o_sta_idx == SQ_IDX_W'(entry) && !i_pick_sta_fault) begin
        dword_r[entry] <= o_sta_dword;
        mask_r[entry]  <= o_sta_mask;
      end
      if (o_std_valid && o_std_idx == SQ_IDX_W'(entry)) begin
        data_r[entry] <= o_std_data;
      end
    end
  end

  // SHADOW OUTPUTS
  assign o_shadow_valid          = valid_r;
  assign o_shadow_wrap           = wrap_r;
  assign o_shadow_addr_valid     = addr_valid_r;
  assign o_shadow_dword          = dword_r;
  assign o_shadow_mask           = mask_r;
  assign o_shadow_data_valid     = data_valid_r;
  assign o_shadow_data           = data_r;
  assign o_shadow_seq            = seq_r;
  assign o_shadow_head           = head_r;
  assign o_shadow_tail           = tail_r;
  assign o_shadow_free           = SQ_CNT_W'(SQ_PTR_W'(SQ_ENTRIES) - occupancy);
  assign o_shadow_head_committed = head_committed;
  assign o_shadow_head_leaves    = head_leaves;
  assign o_shadow_seq_next       = seq_next_r;

  // ASSERTIONS
  // Facts of the shadow that an induction step needs. They hold from the first
  // reset on, and reset_seen_r is the one flop that starts from a known value.
  logic reset_seen_r = 1'b0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reset_seen_r <= 1'b1;
    end
  end

  logic [SQ_PTR_W-1:0] sta_rank;
  logic [SQ_PTR_W-1:0] std_rank;
  logic                pointers_ok;
  logic                slots_ok;
  logic                rob_order_ok;

  assign sta_rank = rank(head_r, sta_retire_ptr_r);
  assign std_rank = rank(head_r, std_retire_ptr_r);
  assign pointers_ok = occupancy <= SQ_PTR_W'(SQ_ENTRIES) && std_rank <= sta_rank &&
      sta_rank <= occupancy && sta_rank - std_rank <= SQ_PTR_W'(1);

  always_comb begin
    slots_ok     = 1'b1;
    rob_order_ok = 1'b1;
    for (int entry = 0; entry < SQ_ENTRIES; entry++) begin
      logic [SQ_PTR_W-1:0] entry_rank;
      logic [ROB_ID_W-1:0] rob_gap;
      logic [ROB_ID_W-1:0] stores;
      entry_rank = rank(head_r, {wrap_r[entry], SQ_IDX_W'(entry)});
      if (valid_r[entry] != (SQ_PTR_W'(SQ_IDX_W'(SQ_IDX_W'(entry) - head_idx)) < occupancy)) begin
        slots_ok = 1'b0;
      end
      if (valid_r[entry] && (entry_rank >= occupancy ||
          sta_retired_r[entry] != (entry_rank < sta_rank) ||
          std_retired_r[entry] != (entry_rank < std_rank))) begin
        slots_ok = 1'b0;
      end
      if ((sta_retired_r[entry] && !addr_valid_r[entry]) ||
          (std_retired_r[entry] && !data_valid_r[entry]) ||
          (addr_valid_r[entry] && fault_r[entry])) begin
        slots_ok = 1'b0;
      end

      // Each store takes two or three ROB ids
      rob_gap = rob_next_r - rob_id_r[entry];
      stores  = ROB_ID_W'(occupancy - entry_rank);
      if (valid_r[entry] && (rob_gap < 2 * stores || rob_gap > 3 * stores)) begin
        rob_order_ok = 1'b0;
      end
      for (int other = 0; other < SQ_ENTRIES; other++) begin
        logic [SQ_PTR_W-1:0] other_rank;
        other_rank = rank(head_r, {wrap_r[other], SQ_IDX_W'(other)});
        rob_gap    = rob_id_r[other] - rob_id_r[entry];
        stores     = ROB_ID_W'(other_rank - entry_rank);
        if (valid_r[entry] && valid_r[other] && entry_rank < other_rank &&
            (rob_gap < 2 * stores || rob_gap > 3 * stores)) begin
          rob_order_ok = 1'b0;
        end
      end
    end
  end

  // Head, retire pointers and tail in order
  a_shadow_pointers :
  assert property (@(posedge i_clk) !reset_seen_r || pointers_ok);

  // Valid slots between head and tail, retired ones below the retire pointers
  a_shadow_slots :
  assert property (@(posedge i_clk) !reset_seen_r || slots_ok);

  // ROB ids rise along the queue
  a_shadow_rob_order :
  assert property (@(posedge i_clk) !reset_seen_r || rob_order_ok);

endmodule
