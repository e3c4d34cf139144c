// Cover points of the top-level test plan, bound to mfl_lsu in the coverage build.
module mfl_lsu_cover #(
    parameter int LOAD_PIPES = 2,
    parameter int MSHRS = 16,
    parameter int ROB_ID_W = 9,
    parameter int L2_SOURCE_W = 4,
    localparam int TLB_PORTS = LOAD_PIPES + 1,
    localparam int STORE_TLB_PORT = LOAD_PIPES,
    localparam int ALLOC_LANES = 4,
    localparam int RETIRE_LANES = 4,
    localparam int XLEN = 64,
    localparam int IMM_W = 12,
    localparam int KIND_W = 3,
    localparam int SIZE_W = 2,
    localparam int PPN_W = 44,
    localparam int LINE_ADDR_W = 50
) (
    // Every input carries the name of the signal it watches in mfl_lsu.
    input logic i_clk,
    input logic i_rst_n,

    // ALLOCATION, RETIRE AND FLUSH
    input logic [ ALLOC_LANES-1:0]               i_alloc_valid,
    input logic [ ALLOC_LANES-1:0][  KIND_W-1:0] i_alloc_kind,
    input logic [ ALLOC_LANES-1:0][ROB_ID_W-1:0] i_alloc_rob_id,
    input logic [RETIRE_LANES-1:0]               i_retire_valid,
    input logic [RETIRE_LANES-1:0][  KIND_W-1:0] i_retire_kind,
    input logic [RETIRE_LANES-1:0][ROB_ID_W-1:0] i_retire_rob_id,
    input logic                                  i_flush_valid,
    input logic [    ROB_ID_W-1:0]               i_flush_rob_id,

    // LOAD PIPES
    input logic [LOAD_PIPES-1:0]               i_ld_issue_valid,
    input logic [LOAD_PIPES-1:0]               o_ld_issue_ready,
    input logic [LOAD_PIPES-1:0][ROB_ID_W-1:0] i_ld_issue_rob_id,
    input logic [LOAD_PIPES-1:0][    XLEN-1:0] i_ld_issue_base,
    input logic [LOAD_PIPES-1:0][   IMM_W-1:0] i_ld_issue_imm,
    input logic [LOAD_PIPES-1:0][  SIZE_W-1:0] i_ld_issue_size,
    input logic [LOAD_PIPES-1:0]               o_ld_wakeup_valid,
    input logic [LOAD_PIPES-1:0]               o_ld_cancel,
    input logic [LOAD_PIPES-1:0]               o_ld_data_valid,
    input logic [      XLEN-1:0]               o_ld_data,          // pipe 0 only
    input logic [LOAD_PIPES-1:0]               o_ld_cmpl_valid,
    input logic [LOAD_PIPES-1:0][ROB_ID_W-1:0] o_ld_cmpl_rob_id,
    input logic [LOAD_PIPES-1:0]               o_ld_cmpl_exc,

    // STORE PIPE AND SEQUENCER
    input logic                i_sta_issue_valid,
    input logic                o_sta_issue_ready,
    input logic [ROB_ID_W-1:0] i_sta_issue_rob_id,
    input logic [    XLEN-1:0] i_sta_issue_base,
    input logic [   IMM_W-1:0] i_sta_issue_imm,
    input logic [  SIZE_W-1:0] i_sta_issue_size,
    input logic                i_std_issue_valid,
    input logic                o_std_issue_ready,
    input logic                o_seq_cmpl_valid,
    input logic [ROB_ID_W-1:0] o_seq_cmpl_rob_id,
    input logic                o_seq_cmpl_exc,
    input logic                o_seq_perform_valid,
    input logic [ROB_ID_W-1:0] o_seq_perform_rob_id,

    // DTLB
    input logic [TLB_PORTS-1:0]            i_tlb_resp_hit,
    input logic [TLB_PORTS-1:0][PPN_W-1:0] i_tlb_resp_ppn,
    input logic [TLB_PORTS-1:0]            i_tlb_resp_page_fault,
    input logic [TLB_PORTS-1:0]            i_tlb_resp_access_fault,

    // L2 CHANNELS
    input logic                   o_l2a_valid,
    input logic                   i_l2a_ready,
    input logic [            1:0] o_l2a_opcode,
    input logic [LINE_ADDR_W-1:0] o_l2a_addr,
    input logic [L2_SOURCE_W-1:0] o_l2a_source,
    input logic                   i_l2b_valid,
    input logic                   o_l2b_ready,
    input logic                   i_l2b_opcode,
    input logic [LINE_ADDR_W-1:0] i_l2b_addr,
    input logic                   o_l2c_valid,
    input logic                   i_l2c_ready,
    input logic [            1:0] o_l2c_opcode,
    input logic                   o_l2c_beat,
    input logic                   i_l2d_valid,
    input logic [            1:0] i_l2d_opcode,
    input logic [L2_SOURCE_W-1:0] i_l2d_source,
    input logic                   i_l2d_beat,
    input logic                   o_l2e_valid,
    input logic [L2_SOURCE_W-1:0] o_l2e_source,

    // SIGNALS BETWEEN UNITS
    input logic                   violation_valid,
    input logic                   violation_train,
    input logic                   ss_merge_two_rows,
    input logic [     KIND_W-1:0] sq_head_kind,
    input logic                   seq_csb_close,
    input logic                   line_event_valid,
    input logic [LINE_ADDR_W-1:0] line_event_line,
    input logic                   line_event_invalid,
    input logic                   csb_wr_valid
);

  // ENCODINGS OF THE INTERFACE
  localparam int PAGE_OFFSET_W = 12;
  localparam int DWORD_OFFSET_W = 3;
  localparam int DWORD_BYTES = 8;
  localparam int DWORD_ADDR_W = PPN_W + PAGE_OFFSET_W - DWORD_OFFSET_W;
  localparam int ROB_IDS = 1 << ROB_ID_W;

  localparam logic [KIND_W-1:0] KIND_LOAD = 3'd0;
  localparam logic [KIND_W-1:0] KIND_STA = 3'd1;
  localparam logic [KIND_W-1:0] KIND_LR = 3'd3;
  localparam logic [KIND_W-1:0] KIND_SC = 3'd4;
  localparam logic [KIND_W-1:0] KIND_AMO = 3'd5;
  localparam logic [KIND_W-1:0] KIND_FENCE = 3'd6;

  localparam logic [1:0] A_UPGRADE = 2'd2;
  localparam logic B_PROBE_INVALIDATE = 1'b0;
  localparam logic [1:0] C_PROBE_ACK = 2'd1;
  localparam logic [1:0] C_PROBE_ACK_DATA = 2'd2;
  localparam logic [1:0] D_GRANT_DATA = 2'd0;
  localparam logic [1:0] D_GRANT = 2'd1;

  localparam int PROBE_SLOTS = 8;  // the probe queue holds four
  localparam int DELIVERY_DEPTH = 4;  // delivered loads kept per pipe
  localparam int PAIR_WINDOW = 4;  // cycles between two stores of one line
  localparam int ACK_LIMIT = 32;
  localparam int RESERVATION_WINDOW = 64;
  localparam int AGE_W = 7;

  // AGE AND ADDRESS HELPERS
  function automatic logic same_or_younger(input logic [ROB_ID_W-1:0] id,
                                           input logic [ROB_ID_W-1:0] reference);
    if (id[ROB_ID_W-1] == reference[ROB_ID_W-1]) return id[ROB_ID_W-2:0] >= reference[ROB_ID_W-2:0];
    return id[ROB_ID_W-2:0] < reference[ROB_ID_W-2:0];
  endfunction

  function automatic logic [DWORD_BYTES-1:0] byte_mask(input logic [SIZE_W-1:0] size,
                                                       input logic [DWORD_OFFSET_W-1:0] offset);
    logic [DWORD_BYTES-1:0] ones;
    ones = DWORD_BYTES'((9'd1 << (4'd1 << size)) - 9'd1);
    return ones << offset;
  endfunction

  function automatic logic aligned(input logic [SIZE_W-1:0] size,
                                   input logic [DWORD_OFFSET_W-1:0] offset);
    return (offset & DWORD_OFFSET_W'((4'd1 << size) - 4'd1)) == '0;
  endfunction

  function automatic logic flushed(input logic [ROB_ID_W-1:0] id);
    return i_flush_valid && same_or_younger(id, i_flush_rob_id);
  endfunction

  // KIND PER ROB ID
  // The table is written at allocation, so it needs no reset. Only live ids are read.
  logic [KIND_W-1:0] rob_kind_r[ROB_IDS];

  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < ALLOC_LANES; lane++) begin
      if (i_alloc_valid[lane] && !i_flush_valid)
        rob_kind_r[i_alloc_rob_id[lane]] <= i_alloc_kind[lane];
    end
  end

  // STORE-PIPE ADDRESSES
  // An issued STA, LR, SC or AMO is followed to its DTLB answer two cycles
  // later. A DTLB-miss replay is not followed, so its line stays unknown.
  logic sta_s1_valid_r;
  logic [ROB_ID_W-1:0] sta_s1_rob_id_r;
  logic [PAGE_OFFSET_W-1:0] sta_s1_offset_r;
  logic [SIZE_W-1:0] sta_s1_size_r;
  logic sta_s2_valid_r;
  logic [ROB_ID_W-1:0] sta_s2_rob_id_r;
  logic [PAGE_OFFSET_W-1:0] sta_s2_offset_r;
  logic [SIZE_W-1:0] sta_s2_size_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sta_s1_valid_r <= 1'b0;
      sta_s2_valid_r <= 1'b0;
    end else begin
      sta_s1_valid_r <= i_sta_issue_valid && o_sta_issue_ready;
      sta_s2_valid_r <= sta_s1_valid_r;
    end
    sta_s1_rob_id_r <= i_sta_issue_rob_id;
    sta_s1_offset_r <= PAGE_OFFSET_W'(i_sta_issue_base + XLEN'(signed'(i_sta_issue_imm)));
    sta_s1_size_r   <= i_sta_issue_size;
    sta_s2_rob_id_r <= sta_s1_rob_id_r;
    sta_s2_offset_r <= sta_s1_offset_r;
    sta_s2_size_r   <= sta_s1_size_r;
  end

  logic sta_resolved;
  logic [KIND_W-1:0] sta_kind;
  logic [DWORD_ADDR_W-1:0] sta_dword;
  logic [DWORD_BYTES-1:0] sta_mask;

  assign sta_kind = rob_kind_r[sta_s2_rob_id_r];
  assign sta_resolved = sta_s2_valid_r && i_tlb_resp_hit[STORE_TLB_PORT] &&
      !i_tlb_resp_page_fault[STORE_TLB_PORT] && !i_tlb_resp_access_fault[STORE_TLB_PORT] &&
      aligned(
      sta_s2_size_r, sta_s2_offset_r[DWORD_OFFSET_W-1:0]
  );
  assign sta_dword = {
    i_tlb_resp_ppn[STORE_TLB_PORT], sta_s2_offset_r[PAGE_OFFSET_W-1:DWORD_OFFSET_W]
  };
  assign sta_mask = byte_mask(sta_s2_size_r, sta_s2_offset_r[DWORD_OFFSET_W-1:0]);

  // Physical line of each store and atomic, by ROB id.
  logic access_line_valid_r[ROB_IDS];
  logic [LINE_ADDR_W-1:0] access_line_r[ROB_IDS];

  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < ALLOC_LANES; lane++) begin
      if (i_alloc_valid[lane] && !i_flush_valid) access_line_valid_r[i_alloc_rob_id[lane]] <= 1'b0;
    end
    if (sta_resolved) begin
      access_line_valid_r[sta_s2_rob_id_r] <= 1'b1;
      access_line_r[sta_s2_rob_id_r] <= sta_dword[DWORD_ADDR_W-1-:LINE_ADDR_W];
    end
  end

  // Last resolved store that has not retired.
  logic last_store_valid_r;
  logic [ROB_ID_W-1:0] last_store_rob_id_r;
  logic [DWORD_ADDR_W-1:0] last_store_dword_r;
  logic [DWORD_BYTES-1:0] last_store_mask_r;
  logic last_store_retired;

  always_comb begin
    last_store_retired = flushed(last_store_rob_id_r);
    for (int lane = 0; lane < RETIRE_LANES; lane++) begin
      if (i_retire_valid[lane] && i_retire_rob_id[lane] == last_store_rob_id_r) begin
        last_store_retired = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_store_valid_r <= 1'b0;
    end else if (sta_resolved && sta_kind == KIND_STA) begin
      last_store_valid_r  <= 1'b1;
      last_store_rob_id_r <= sta_s2_rob_id_r;
      last_store_dword_r  <= sta_dword;
      last_store_mask_r   <= sta_mask;
    end else if (last_store_retired) begin
      last_store_valid_r <= 1'b0;
    end
  end

  // ISSUE PASSES OF THE LOAD PIPES
  // An issue is followed through E1 to E4. Its DTLB answer comes in E2.
  logic [LOAD_PIPES-1:0] load_e1_valid_r;
  logic [LOAD_PIPES-1:0] load_e2_valid_r;
  logic [LOAD_PIPES-1:0] load_e3_valid_r;
  logic [LOAD_PIPES-1:0] load_e4_valid_r;
  logic [LOAD_PIPES-1:0][ROB_ID_W-1:0] load_e1_rob_id_r;
  logic [LOAD_PIPES-1:0][ROB_ID_W-1:0] load_e2_rob_id_r;
  logic [LOAD_PIPES-1:0][ROB_ID_W-1:0] load_e3_rob_id_r;
  logic [LOAD_PIPES-1:0][ROB_ID_W-1:0] load_e4_rob_id_r;
  logic [LOAD_PIPES-1:0][PAGE_OFFSET_W-1:0] load_e1_offset_r;
  logic [LOAD_PIPES-1:0][PAGE_OFFSET_W-1:0] load_e2_offset_r;
  logic [LOAD_PIPES-1:0][SIZE_W-1:0] load_e1_size_r;
  logic [LOAD_PIPES-1:0][SIZE_W-1:0] load_e2_size_r;
  logic [LOAD_PIPES-1:0][LINE_ADDR_W-1:0] load_e3_line_r;
  logic [LOAD_PIPES-1:0][LINE_ADDR_W-1:0] load_e4_line_r;
  logic [LOAD_PIPES-1:0] load_e3_partial_r;
  logic [LOAD_PIPES-1:0] load_e3_mismatch_r;

  logic [LOAD_PIPES-1:0] load_e2_translated;
  logic [LOAD_PIPES-1:0][DWORD_ADDR_W-1:0] load_e2_dword;
  logic [LOAD_PIPES-1:0][DWORD_BYTES-1:0] load_e2_mask;
  logic [LOAD_PIPES-1:0] load_e2_partial;
  logic [LOAD_PIPES-1:0] load_e2_mismatch;

  always_comb begin
    for (int pipe = 0; pipe < LOAD_PIPES; pipe++) begin
      logic store_before;
      logic [DWORD_BYTES-1:0] overlap;

      load_e2_translated[pipe] = load_e2_valid_r[pipe] && i_tlb_resp_hit[pipe] &&
          !i_tlb_resp_page_fault[pipe] && !i_tlb_resp_access_fault[pipe] &&
          aligned(load_e2_size_r[pipe], load_e2_offset_r[pipe][DWORD_OFFSET_W-1:0]);
      load_e2_dword[pipe] = {
        i_tlb_resp_ppn[pipe], load_e2_offset_r[pipe][PAGE_OFFSET_W-1:DWORD_OFFSET_W]
      };
      load_e2_mask[pipe] =
          byte_mask(load_e2_size_r[pipe], load_e2_offset_r[pipe][DWORD_OFFSET_W-1:0]);

      // Partial cover and page mismatch, against the last resolved store
      store_before = load_e2_translated[pipe] && last_store_valid_r &&
          !same_or_younger(last_store_rob_id_r, load_e2_rob_id_r[pipe]);
      overlap = load_e2_mask[pipe] & last_store_mask_r;
      load_e2_partial[pipe] = store_before && overlap != '0 &&
          load_e2_dword[pipe] == last_store_dword_r &&
          (load_e2_mask[pipe] & ~last_store_mask_r) != '0;
      load_e2_mismatch[pipe] = store_before && overlap != '0 &&
          load_e2_dword[pipe][PAGE_OFFSET_W-DWORD_OFFSET_W-1:0] ==
          last_store_dword_r[PAGE_OFFSET_W-DWORD_OFFSET_W-1:0] &&
          load_e2_dword[pipe][DWORD_ADDR_W-1-:PPN_W] != last_store_dword_r[DWORD_ADDR_W-1-:PPN_W];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      load_e1_valid_r <= '0;
      load_e2_valid_r <= '0;
      load_e3_valid_r <= '0;
      load_e4_valid_r <= '0;
    end else begin
      load_e1_valid_r <= i_ld_issue_valid & o_ld_issue_ready;
      load_e2_valid_r <= load_e1_valid_r;
      load_e3_valid_r <= load_e2_translated;
      load_e4_valid_r <= load_e3_valid_r;
    end
    load_e1_rob_id_r <= i_ld_issue_rob_id;
    load_e2_rob_id_r <= load_e1_rob_id_r;
    load_e3_rob_id_r <= load_e2_rob_id_r;
    load_e4_rob_id_r <= load_e3_rob_id_r;
    load_e2_offset_r <= load_e1_offset_r;
    load_e1_size_r <= i_ld_issue_size;
    load_e2_size_r <= load_e1_size_r;
    load_e3_partial_r <= load_e2_partial;
    load_e3_mismatch_r <= load_e2_mismatch;
    load_e4_line_r <= load_e3_line_r;
    for (int pipe = 0; pipe < LOAD_PIPES; pipe++) begin
      load_e1_offset_r[pipe] <= PAGE_OFFSET_W'(i_ld_issue_base[pipe] + XLEN'(signed'(i_ld_issue_imm[pipe])));
      load_e3_line_r[pipe] <= load_e2_dword[pipe][DWORD_ADDR_W-1-:LINE_ADDR_W];
    end
  end

  // DELIVERED LOADS NOT YET RETIRED
  logic [LOAD_PIPES-1:0][DELIVERY_DEPTH-1:0] delivered_valid_r;
  logic [LOAD_PIPES-1:0][DELIVERY_DEPTH-1:0][ROB_ID_W-1:0] delivered_rob_id_r;
  logic [LOAD_PIPES-1:0][DELIVERY_DEPTH-1:0][LINE_ADDR_W-1:0] delivered_line_r;
  logic [LOAD_PIPES-1:0][DELIVERY_DEPTH-1:0] delivered_valid_nxt;
  logic [LOAD_PIPES-1:0] load_delivered;

  always_comb begin
    for (int pipe = 0; pipe < LOAD_PIPES; pipe++) begin
      load_delivered[pipe] = load_e4_valid_r[pipe] && o_ld_data_valid[pipe] &&
          o_ld_cmpl_valid[pipe] && !o_ld_cmpl_exc[pipe] &&
          o_ld_cmpl_rob_id[pipe] == load_e4_rob_id_r[pipe];
      for (int slot = 0; slot < DELIVERY_DEPTH; slot++) begin
        delivered_valid_nxt[pipe][slot] = delivered_valid_r[pipe][slot] &&
            !flushed(delivered_rob_id_r[pipe][slot]);
        for (int lane = 0; lane < RETIRE_LANES; lane++) begin
          if (i_retire_valid[lane] && i_retire_kind[lane] == KIND_LOAD &&
              i_retire_rob_id[lane] == delivered_rob_id_r[pipe][slot]) begin
            delivered_valid_nxt[pipe][slot] = 1'b0;
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      delivered_valid_r <= '0;
    end else begin
      for (int pipe = 0; pipe < LOAD_PIPES; pipe++) begin
        if (load_delivered[pipe]) begin
          delivered_valid_r[pipe] <= {delivered_valid_nxt[pipe][DELIVERY_DEPTH-2:0], 1'b1};
        end else begin
          delivered_valid_r[pipe] <= delivered_valid_nxt[pipe];
        end
      end
    end
    for (int pipe = 0; pipe < LOAD_PIPES; pipe++) begin
      if (load_delivered[pipe]) begin
        delivered_rob_id_r[pipe] <= {
          delivered_rob_id_r[pipe][DELIVERY_DEPTH-2:0], load_e4_rob_id_r[pipe]
        };
        delivered_line_r[pipe] <= {
          delivered_line_r[pipe][DELIVERY_DEPTH-2:0], load_e4_line_r[pipe]
        };
      end
    end
  end

  logic line_event_hits_delivered;

  always_comb begin
    line_event_hits_delivered = 1'b0;
    for (int pipe = 0; pipe < LOAD_PIPES; pipe++) begin
      for (int slot = 0; slot < DELIVERY_DEPTH; slot++) begin
        if (delivered_valid_r[pipe][slot] && delivered_line_r[pipe][slot] == line_event_line) begin
          line_event_hits_delivered = 1'b1;
        end
      end
    end
  end

  // REPLAYS AND STD ISSUES
  // A low issue ready marks the E0 cycle of a replay or of a sequencer slot.
  logic [LOAD_PIPES-1:0][2:0] replay_history_r;
  logic [2:0] std_history_r;
  logic std_during_replay;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      replay_history_r <= '0;
      std_history_r <= '0;
    end else begin
      for (int pipe = 0; pipe < LOAD_PIPES; pipe++) begin
        replay_history_r[pipe] <= {replay_history_r[pipe][1:0], !o_ld_issue_ready[pipe]};
      end
      std_history_r <= {std_history_r[1:0], i_std_issue_valid && o_std_issue_ready};
    end
  end

  always_comb begin
    std_during_replay = 1'b0;
    for (int pipe = 0; pipe < LOAD_PIPES; pipe++) begin
      if (o_ld_wakeup_valid[pipe] && o_ld_cancel[pipe] && replay_history_r[pipe][2] &&
          std_history_r != '0) begin
        std_during_replay = 1'b1;
      end
    end
  end

  // PROBES ACCEPTED AND NOT YET ANSWERED
  logic probe_accepted;
  logic probe_answered;
  logic [PROBE_SLOTS-1:0] probe_valid_r;
  logic [PROBE_SLOTS-1:0] probe_valid_nxt;
  logic [PROBE_SLOTS-1:0] probe_invalidate_r;
  logic [PROBE_SLOTS-1:0] probe_invalidate_nxt;
  logic [PROBE_SLOTS-1:0][LINE_ADDR_W-1:0] probe_line_r;
  logic [PROBE_SLOTS-1:0][LINE_ADDR_W-1:0] probe_line_nxt;

  assign probe_accepted = i_l2b_valid && o_l2b_ready;
  assign probe_answered = o_l2c_valid && i_l2c_ready &&
      (o_l2c_opcode == C_PROBE_ACK || (o_l2c_opcode == C_PROBE_ACK_DATA && o_l2c_beat));

  always_comb begin
    probe_valid_nxt = probe_valid_r;
    probe_invalidate_nxt = probe_invalidate_r;
    probe_line_nxt = probe_line_r;

    if (probe_answered) begin
      probe_valid_nxt = probe_valid_r >> 1;
      probe_invalidate_nxt = probe_invalidate_r >> 1;
      probe_line_nxt = probe_line_r >> LINE_ADDR_W;
    end

    if (probe_accepted) begin
      for (int slot = PROBE_SLOTS - 1; slot >= 0; slot--) begin
        if (!probe_valid_nxt[slot] && (slot == 0 || probe_valid_nxt[slot-1])) begin
          probe_valid_nxt[slot] = 1'b1;
          probe_invalidate_nxt[slot] = i_l2b_opcode == B_PROBE_INVALIDATE;
          probe_line_nxt[slot] = i_l2b_addr;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      probe_valid_r <= '0;
    end else begin
      probe_valid_r <= probe_valid_nxt;
    end
    probe_invalidate_r <= probe_invalidate_nxt;
    probe_line_r <= probe_line_nxt;
  end

  logic line_event_from_probe;

  always_comb begin
    line_event_from_probe = 1'b0;
    for (int slot = 0; slot < PROBE_SLOTS; slot++) begin
      if (probe_valid_r[slot] && probe_invalidate_r[slot] && probe_line_r[slot] == line_event_line) begin
        line_event_from_probe = 1'b1;
      end
    end
  end

  // MSHR REQUESTS ON A AND THEIR COMPACKS
  logic [MSHRS-1:0] request_out_r;
  logic [MSHRS-1:0] request_upgrade_r;
  logic [MSHRS-1:0][LINE_ADDR_W-1:0] request_line_r;
  logic [MSHRS-1:0] ack_wait_r;
  logic [MSHRS-1:0][AGE_W-1:0] ack_age_r;
  logic request_sent;
  logic grant_done;

  assign request_sent = o_l2a_valid && i_l2a_ready;
  assign grant_done = i_l2d_valid &&
      ((i_l2d_opcode == D_GRANT_DATA && i_l2d_beat) || i_l2d_opcode == D_GRANT);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      request_out_r <= '0;
      ack_wait_r <= '0;
    end else begin
      if (grant_done) begin
        request_out_r[i_l2d_source] <= 1'b0;
        ack_wait_r[i_l2d_source] <= 1'b1;
      end
      if (request_sent) request_out_r[o_l2a_source] <= 1'b1;
      if (o_l2e_valid) ack_wait_r[o_l2e_source] <= 1'b0;
    end

    if (request_sent) begin
      request_upgrade_r[o_l2a_source] <= o_l2a_opcode == A_UPGRADE;
      request_line_r[o_l2a_source] <= o_l2a_addr;
    end
    for (int mshr = 0; mshr < MSHRS; mshr++) begin
      if (ack_age_r[mshr] != '1) ack_age_r[mshr] <= ack_age_r[mshr] + 1'b1;
    end
    if (grant_done) ack_age_r[i_l2d_source] <= '0;
  end

  logic probe_on_upgrade;

  always_comb begin
    probe_on_upgrade = 1'b0;
    for (int mshr = 0; mshr < MSHRS; mshr++) begin
      if (request_out_r[mshr] && request_upgrade_r[mshr] && request_line_r[mshr] == i_l2b_addr) begin
        probe_on_upgrade = probe_accepted && i_l2b_opcode == B_PROBE_INVALIDATE;
      end
    end
  end

  // RESERVATION AND AMO WRITE
  // The reservation is followed from an LR's completion to the next SC's.
  logic reservation_valid_r;
  logic [LINE_ADDR_W-1:0] reservation_line_r;
  logic [AGE_W-1:0] reservation_age_r;
  logic reservation_probed_r;
  logic amo_write_valid_r;
  logic [ROB_ID_W-1:0] amo_write_rob_id_r;
  logic [LINE_ADDR_W-1:0] amo_write_line_r;
  logic [KIND_W-1:0] seq_cmpl_kind;
  logic reservation_probe;
  logic sc_failed;

  assign seq_cmpl_kind = rob_kind_r[o_seq_cmpl_rob_id];

  // A probe still queued when the LR completes takes the line after the LR read it.
  logic completing_line_probed;

  always_comb begin
    completing_line_probed = probe_accepted && i_l2b_addr == access_line_r[o_seq_cmpl_rob_id];
    for (int slot = 0; slot < PROBE_SLOTS; slot++) begin
      if (probe_valid_r[slot] && probe_line_r[slot] == access_line_r[o_seq_cmpl_rob_id]) begin
        completing_line_probed = 1'b1;
      end
    end
  end

  assign reservation_probe = probe_accepted && reservation_valid_r && i_l2b_addr == reservation_line_r;
  assign sc_failed = o_seq_cmpl_valid && !o_seq_cmpl_exc && seq_cmpl_kind == KIND_SC &&
      o_ld_data_valid[0] && o_ld_data == XLEN'(1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reservation_valid_r <= 1'b0;
      reservation_probed_r <= 1'b0;
      amo_write_valid_r <= 1'b0;
    end else begin
      if (reservation_probe) reservation_probed_r <= 1'b1;
      if (o_seq_cmpl_valid && seq_cmpl_kind == KIND_SC) begin
        reservation_valid_r <= 1'b0;
      end
      if (o_seq_cmpl_valid && !o_seq_cmpl_exc && seq_cmpl_kind == KIND_LR) begin
        reservation_valid_r  <= access_line_valid_r[o_seq_cmpl_rob_id];
        reservation_probed_r <= completing_line_probed;
      end

      if (o_seq_perform_valid && rob_kind_r[o_seq_perform_rob_id] == KIND_AMO &&
          access_line_valid_r[o_seq_perform_rob_id] && !flushed(
              o_seq_perform_rob_id
          )) begin
        amo_write_valid_r <= 1'b1;
      end else if (o_seq_cmpl_valid && o_seq_cmpl_rob_id == amo_write_rob_id_r) begin
        amo_write_valid_r <= 1'b0;
      end
    end

    if (reservation_valid_r && reservation_age_r != '1)
      reservation_age_r <= reservation_age_r + 1'b1;
    if (o_seq_cmpl_valid && !o_seq_cmpl_exc && seq_cmpl_kind == KIND_LR) begin
      reservation_line_r <= access_line_r[o_seq_cmpl_rob_id];
      reservation_age_r  <= '0;
    end
    if (o_seq_perform_valid) begin
      amo_write_rob_id_r <= o_seq_perform_rob_id;
      amo_write_line_r   <= access_line_r[o_seq_perform_rob_id];
    end
  end

  // STORES OF ONE LINE RETIRED CLOSE TOGETHER
  logic last_retired_valid_r;
  logic [LINE_ADDR_W-1:0] last_retired_line_r;
  logic [AGE_W-1:0] last_retired_age_r;
  logic store_pair;
  logic retired_valid_nxt;
  logic [LINE_ADDR_W-1:0] retired_line_nxt;

  always_comb begin
    logic recent;

    store_pair = 1'b0;
    recent = last_retired_valid_r && last_retired_age_r < AGE_W'(PAIR_WINDOW);
    retired_valid_nxt = 1'b0;
    retired_line_nxt = last_retired_line_r;
    for (int lane = 0; lane < RETIRE_LANES; lane++) begin
      if (i_retire_valid[lane] && i_retire_kind[lane] == KIND_STA &&
          access_line_valid_r[i_retire_rob_id[lane]]) begin
        if (recent && access_line_r[i_retire_rob_id[lane]] == retired_line_nxt) store_pair = 1'b1;
        recent = 1'b1;
        retired_valid_nxt = 1'b1;
        retired_line_nxt = access_line_r[i_retire_rob_id[lane]];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_retired_valid_r <= 1'b0;
    end else if (retired_valid_nxt) begin
      last_retired_valid_r <= 1'b1;
    end
    if (retired_valid_nxt) begin
      last_retired_line_r <= retired_line_nxt;
      last_retired_age_r  <= '0;
    end else if (last_retired_age_r != '1) begin
      last_retired_age_r <= last_retired_age_r + 1'b1;
    end
  end

  // COVER POINTS
  c_flush_at_violating_resolve :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_flush_valid && violation_valid && violation_train);

  c_std_during_replay :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) std_during_replay);

  c_probe_invalidate_on_delivered_line :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      line_event_valid && line_event_invalid && line_event_from_probe && line_event_hits_delivered);

  c_load_load_violation :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) violation_valid && !violation_train);

  c_mshrs_full_in_fence_drain :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      seq_csb_close && sq_head_kind == KIND_FENCE && csb_wr_valid &&
      $countones(
      request_out_r
  ) >= MSHRS - 1);

  c_sc_fail_after_probe :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) sc_failed && reservation_probed_r);

  c_perform :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_seq_perform_valid);

  c_flush_in_perform_cycle :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_seq_perform_valid && flushed(
      o_seq_perform_rob_id
  ));

  c_lr_window_probe :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      reservation_probe && reservation_age_r < AGE_W'(RESERVATION_WINDOW));

  c_sequencer_slot :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      o_seq_cmpl_valid && o_ld_data_valid[0] && !o_ld_cmpl_valid[0]);

  c_partial_cover_sleep :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      |(load_e3_partial_r & o_ld_wakeup_valid & o_ld_cancel));

  c_page_mismatch_replay :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      |(load_e3_mismatch_r & o_ld_wakeup_valid & o_ld_cancel));

  c_fill_beat_with_store_write :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      csb_wr_valid && i_l2d_valid && i_l2d_opcode == D_GRANT_DATA);

  c_probe_during_amo :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      amo_write_valid_r && probe_accepted && i_l2b_addr == amo_write_line_r);

  c_all_mshrs_requested :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) &request_out_r);

  c_two_stores_one_line :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) store_pair);

  c_compack_at_limit :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      o_l2e_valid && ack_wait_r[o_l2e_source] && ack_age_r[o_l2e_source] >= AGE_W'(ACK_LIMIT));

  c_training_two_rows :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) ss_merge_two_rows);

  c_alloc_in_flush :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) |i_alloc_valid && i_flush_valid);

  c_probe_on_upgrade :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) probe_on_upgrade);

endmodule

bind mfl_lsu mfl_lsu_cover #(
    .LOAD_PIPES (LOAD_PIPES),
    .MSHRS      (MSHRS),
    .ROB_ID_W   (ROB_ID_W),
    .L2_SOURCE_W(L2_SOURCE_W)
) u_cover (
    .i_clk                  (i_clk),
    .i_rst_n                (i_rst_n),
    .i_alloc_valid          (i_alloc_valid),
    .i_alloc_kind           (i_alloc_kind),
    .i_alloc_rob_id         (i_alloc_rob_id),
    .i_retire_valid         (i_retire_valid),
    .i_retire_kind          (i_retire_kind),
    .i_retire_rob_id        (i_retire_rob_id),
    .i_flush_valid          (i_flush_valid),
    .i_flush_rob_id         (i_flush_rob_id),
    .i_ld_issue_valid       (i_ld_issue_valid),
    .o_ld_issue_ready       (o_ld_issue_ready),
    .i_ld_issue_rob_id      (i_ld_issue_rob_id),
    .i_ld_issue_base        (i_ld_issue_base),
    .i_ld_issue_imm         (i_ld_issue_imm),
    .i_ld_issue_size        (i_ld_issue_size),
    .o_ld_wakeup_valid      (o_ld_wakeup_valid),
    .o_ld_cancel            (o_ld_cancel),
    .o_ld_data_valid        (o_ld_data_valid),
    .o_ld_data              (o_ld_data[0]),
    .o_ld_cmpl_valid        (o_ld_cmpl_valid),
    .o_ld_cmpl_rob_id       (o_ld_cmpl_rob_id),
    .o_ld_cmpl_exc          (o_ld_cmpl_exc),
    .i_sta_issue_valid      (i_sta_issue_valid),
    .o_sta_issue_ready      (o_sta_issue_ready),
    .i_sta_issue_rob_id     (i_sta_issue_rob_id),
    .i_sta_issue_base       (i_sta_issue_base),
    .i_sta_issue_imm        (i_sta_issue_imm),
    .i_sta_issue_size       (i_sta_issue_size),
    .i_std_issue_valid      (i_std_issue_valid),
    .o_std_issue_ready      (o_std_issue_ready),
    .o_seq_cmpl_valid       (o_seq_cmpl_valid),
    .o_seq_cmpl_rob_id      (o_seq_cmpl_rob_id),
    .o_seq_cmpl_exc         (o_seq_cmpl_exc),
    .o_seq_perform_valid    (o_seq_perform_valid),
    .o_seq_perform_rob_id   (o_seq_perform_rob_id),
    .i_tlb_resp_hit         (i_tlb_resp_hit),
    .i_tlb_resp_ppn         (i_tlb_resp_ppn),
    .i_tlb_resp_page_fault  (i_tlb_resp_page_fault),
    .i_tlb_resp_access_fault(i_tlb_resp_access_fault),
    .o_l2a_valid            (o_l2a_valid),
    .i_l2a_ready            (i_l2a_ready),
    .o_l2a_opcode           (o_l2a_opcode),
    .o_l2a_addr             (o_l2a_addr),
    .o_l2a_source           (o_l2a_source),
    .i_l2b_valid            (i_l2b_valid),
    .o_l2b_ready            (o_l2b_ready),
    .i_l2b_opcode           (i_l2b_opcode),
    .i_l2b_addr             (i_l2b_addr),
    .o_l2c_valid            (o_l2c_valid),
    .i_l2c_ready            (i_l2c_ready),
    .o_l2c_opcode           (o_l2c_opcode),
    .o_l2c_beat             (o_l2c_beat),
    .i_l2d_valid            (i_l2d_valid),
    .i_l2d_opcode           (i_l2d_opcode),
    .i_l2d_source           (i_l2d_source),
    .i_l2d_beat             (i_l2d_beat),
    .o_l2e_valid            (o_l2e_valid),
    .o_l2e_source           (o_l2e_source),
    .violation_valid        (violation_valid),
    .violation_train        (violation_train),
    .ss_merge_two_rows      (u_store_set.train_state_r == 2'd2 && !u_store_set.train_same_row),
    .sq_head_kind           (sq_head_kind),
    .seq_csb_close          (seq_csb_close),
    .line_event_valid       (line_event_valid),
    .line_event_line        (line_event_line),
    .line_event_invalid     (line_event_invalid),
    .csb_wr_valid           (csb_wr_valid)
);
