// Miss status holding registers, writeback buffers and the L2 channels.
module mfl_mshr
  import mfl_pkg::*;
#(
    parameter  int L1D_WAYS    = BUILD_CFG.l1d_ways,
    parameter  int MSHRS       = BUILD_CFG.mshrs,
    parameter  int WB_BUFFERS  = BUILD_CFG.wb_buffers,
    parameter  int LQ_ENTRIES  = BUILD_CFG.lq_entries,
    parameter  int ROB_ID_W    = ROB_ID_W_DEFAULT,
    localparam int LQ_IDX_W    = $clog2(LQ_ENTRIES),
    localparam int LQ_PTR_W    = LQ_IDX_W + 1,
    localparam int MSHR_IDX_W  = $clog2(MSHRS),
    localparam int MSHR_CNT_W  = $clog2(MSHRS + 1),
    localparam int WAY_IDX_W   = $clog2(L1D_WAYS),
    localparam int WB_IDX_W    = (WB_BUFFERS > 1) ? $clog2(WB_BUFFERS) : 1,
    localparam int WB_CNT_W    = $clog2(WB_BUFFERS + 1),
    localparam int L2_SOURCE_W = (MSHRS > WB_BUFFERS) ? $clog2(MSHRS) : $clog2(WB_BUFFERS)
) (
    input logic i_clk,
    input logic i_rst_n,

    // LOOKUP IN C1
    input  logic [LINE_ADDR_W-1:0]                i_lookup_line,
    output logic                                  o_lookup_hit,
    output logic [ MSHR_IDX_W-1:0]                o_lookup_mshr,
    output logic [   L1D_WAYS-1:0]                o_lookup_reserved,
    output logic [      MSHRS-1:0]                o_lookup_wb_match,
    output logic [      MSHRS-1:0]                o_wb_unread,
    output logic [      MSHRS-1:0][WAY_IDX_W-1:0] o_ways,
    output logic [      MSHRS-1:0]                o_lookup_lines,

    // FREE ENTRIES
    output logic [MSHR_CNT_W-1:0] o_free_count,
    output logic [MSHR_IDX_W-1:0] o_free_mshr,
    output logic                  o_wb_free,
    output logic                  o_wb_spare,
    output logic [  WB_IDX_W-1:0] o_wb_free_buffer,
    output logic                  o_wbread_waiting,

    // ALLOCATION IN C2
    input logic                      i_alloc_valid,
    input logic                      i_alloc_oldest,
    input logic    [LINE_ADDR_W-1:0] i_alloc_line,
    input l2a_op_e                   i_alloc_opcode,
    input logic    [  WAY_IDX_W-1:0] i_alloc_way,
    input logic    [      MSHRS-1:0] i_alloc_wb_match,
    input logic                      i_alloc_victim_dirty,
    input logic    [LINE_ADDR_W-1:0] i_alloc_victim_line,

    // OLDEST LOAD, ITS MERGE IN C2 AND THE MSHR IT SLEEPS ON
    input logic                  i_oldest_valid,
    input logic [  LQ_PTR_W-1:0] i_oldest_lq_ptr,
    input logic [  ROB_ID_W-1:0] i_oldest_rob_id,
    input logic                  i_oldest_kill,
    input logic                  i_flush_valid,
    input logic [  ROB_ID_W-1:0] i_flush_rob_id,
    input logic [LQ_ENTRIES-1:0] i_lq_kill,
    input logic                  i_promote_valid,
    input logic [MSHR_IDX_W-1:0] i_promote_mshr,
    input logic                  i_sleep_valid,
    input logic [MSHR_IDX_W-1:0] i_sleep_mshr,

    // WRITEBACK BUFFER ALLOCATION IN C2 AND DATA IN C4
    input logic                   i_wb_alloc_valid,
    input logic [ MSHR_IDX_W-1:0] i_wb_alloc_mshr,
    input logic [LINE_ADDR_W-1:0] i_wb_alloc_line,
    input logic                   i_wb_data_valid,
    input logic [   WB_IDX_W-1:0] i_wb_data_buffer,
    input logic [     LINE_W-1:0] i_wb_data,

    // FILL COMPLETION REQUEST
    output logic                    o_fill_req_valid,
    output logic  [ MSHR_IDX_W-1:0] o_fill_req_mshr,
    output logic  [LINE_ADDR_W-1:0] o_fill_req_line,
    output logic  [  WAY_IDX_W-1:0] o_fill_req_way,
    output mesi_e                   o_fill_req_state,
    output logic                    o_fill_req_tag_write,
    input  logic                    i_fill_req_accept,
    input  logic                    i_fill_done_valid,
    input  logic  [ MSHR_IDX_W-1:0] i_fill_done_mshr,
    output logic                    o_front_fill_valid,
    output logic                    o_front_fill_beats,
    output logic  [  SET_IDX_W-1:0] o_front_fill_set,

    // DEFERRED VICTIM READ REQUEST
    output logic                   o_wbread_req_valid,
    output logic [ MSHR_IDX_W-1:0] o_wbread_req_mshr,
    output logic                   o_wbread_req_prio,
    output logic [      MSHRS-1:0] o_wbread_prio,
    output logic [LINE_ADDR_W-1:0] o_wbread_req_line,
    output logic [  WAY_IDX_W-1:0] o_wbread_req_way,
    input  logic                   i_wbread_req_accept,
    input  logic                   i_wbread_done_valid,
    input  logic [ MSHR_IDX_W-1:0] i_wbread_done_mshr,

    // FILL BEAT WRITE
    output logic                 o_fill_wr_valid,
    output logic [WAY_IDX_W-1:0] o_fill_wr_way,
    output logic [SET_IDX_W-1:0] o_fill_wr_set,
    output logic                 o_fill_wr_beat,
    output logic [   BEAT_W-1:0] o_fill_wr_data,

    output logic [MSHRS-1:0] o_busy,

    // COMPACK STATE
    output logic [MSHRS-1:0]                  o_grant,
    output logic [MSHRS-1:0][LINE_ADDR_W-1:0] o_lines,
    input  logic [MSHRS-1:0]                  i_owed,

    // UPGRADE COPY TAKEN BY A PROBE IN C2
    input logic                  i_probe_lost_valid,
    input logic [MSHR_IDX_W-1:0] i_probe_lost_mshr,

    // VICTIMS NOT YET SENT, AND SENT IN THIS CYCLE
    output logic [MSHRS-1:0] o_wb_unsent,
    output logic [MSHRS-1:0] o_wb_sent,

    // WAYS WHOSE READ REQUESTS WAIT FOR A REFUSED STORE
    input  logic [L1D_WAYS-1:0] i_send_hold_ways,
    output logic [L1D_WAYS-1:0] o_spared_ways,

    // L2 CHANNEL A
    output logic                      o_l2a_valid,
    input  logic                      i_l2a_ready,
    output l2a_op_e                   o_l2a_opcode,
    output logic    [LINE_ADDR_W-1:0] o_l2a_addr,
    output logic    [L2_SOURCE_W-1:0] o_l2a_source,

    // WRITEBACK MESSAGES TO CHANNEL C
    output logic                   o_wbc_want,
    output logic                   o_wbc_front,
    input  logic                   i_wbc_start_ok,
    output logic                   o_wbc_valid,
    input  logic                   i_wbc_ready,
    output logic [LINE_ADDR_W-1:0] o_wbc_addr,
    output logic [L2_SOURCE_W-1:0] o_wbc_source,
    output logic                   o_wbc_beat,
    output logic [     BEAT_W-1:0] o_wbc_data,

    // L2 CHANNEL D
    input logic                           i_l2d_valid,
    input l2d_op_e                        i_l2d_opcode,
    input grant_param_e                   i_l2d_param,
    input logic         [L2_SOURCE_W-1:0] i_l2d_source,
    input logic                           i_l2d_beat,
    input logic         [     BEAT_W-1:0] i_l2d_data
);

  // MSHR ENTRIES
  logic [MSHRS-1:0] valid_r;
  logic [MSHRS-1:0] busy_r;
  logic [MSHRS-1:0][LINE_ADDR_W-1:0] line_r;
  l2a_op_e [MSHRS-1:0] opcode_r;
  logic [MSHRS-1:0][WAY_IDX_W-1:0] way_r;
  logic [MSHRS-1:0] send_r;  // request not yet on channel A
  logic [MSHRS-1:0][MSHRS-1:0] wait_r;  // entries whose WbAck must come first
  logic [MSHRS-1:0] fill_ready_r;
  mesi_e [MSHRS-1:0] fill_state_r;
  logic [MSHRS-1:0] fill_tag_write_r;
  logic [MSHRS-1:0] fill_inflight_r;
  logic [MSHRS-1:0] wb_pending_r;  // victim address held until WbAck
  logic [MSHRS-1:0] wb_sent_r;  // victim Writeback has left on C
  logic [MSHRS-1:0] lost_r;  // Upgrade copy invalidated by a probe
  logic [MSHRS-1:0] wb_buffered_r;
  logic [MSHRS-1:0][WB_IDX_W-1:0] wb_buffer_r;
  logic [MSHRS-1:0][MSHR_CNT_W-1:0] wb_rank_r;  // earlier WbAcks due on the buffer
  logic [MSHRS-1:0][LINE_ADDR_W-1:0] victim_line_r;
  logic [MSHRS-1:0] wbread_inflight_r;
  logic [MSHRS-1:0] prio_r;  // named by the oldest load, while it stays the oldest
  logic [MSHRS-1:0] spared_r;  // read sent through a send hold, grant not yet written
  logic [MSHRS-1:0][MSHRS-1:0] order_r;  // row allocated before column
  logic [MSHRS-1:0][MSHRS-1:0] ahead_r;  // row served before column

  logic [MSHRS-1:0] valid_nxt;
  logic [MSHRS-1:0] busy_nxt;
  logic [MSHRS-1:0] send_nxt;
  logic [MSHRS-1:0][MSHRS-1:0] wait_nxt;
  logic [MSHRS-1:0] fill_ready_nxt;
  mesi_e [MSHRS-1:0] fill_state_nxt;
  logic [MSHRS-1:0] fill_tag_write_nxt;
  logic [MSHRS-1:0] fill_inflight_nxt;
  logic [MSHRS-1:0] wb_pending_nxt;
  logic [MSHRS-1:0] wb_sent_nxt;
  logic [MSHRS-1:0] lost_nxt;
  logic [MSHRS-1:0] wb_buffered_nxt;
  logic [MSHRS-1:0][WB_IDX_W-1:0] wb_buffer_nxt;
  logic [MSHRS-1:0][MSHR_CNT_W-1:0] wb_rank_nxt;
  logic [MSHRS-1:0] wbread_inflight_nxt;
  logic [MSHRS-1:0] prio_nxt;
  logic [MSHRS-1:0] spared_nxt;
  logic [MSHRS-1:0][MSHRS-1:0] order_nxt;
  logic [MSHRS-1:0][MSHRS-1:0] ahead_nxt;

  // WRITEBACK BUFFERS
  logic [WB_BUFFERS-1:0] buf_valid_r;
  logic [WB_BUFFERS-1:0] buf_full_r;
  logic [WB_BUFFERS-1:0][LINE_ADDR_W-1:0] buf_line_r;
  logic [WB_BUFFERS-1:0][LINE_W-1:0] buf_data_r;
  logic [WB_BUFFERS-1:0][MSHR_CNT_W-1:0] buf_unacked_r;  // Writebacks not yet acknowledged
  logic [WB_BUFFERS-1:0] buf_valid_nxt;
  logic [WB_BUFFERS-1:0] buf_full_nxt;
  logic [WB_BUFFERS-1:0][MSHR_CNT_W-1:0] buf_unacked_nxt;

  // CHANNEL REGISTERS
  logic d_valid_r;
  l2d_op_e d_opcode_r;
  grant_param_e d_param_r;
  logic [L2_SOURCE_W-1:0] d_source_r;
  logic d_beat_r;
  logic [BEAT_W-1:0] d_data_r;

  logic a_valid_r;
  logic a_valid_nxt;
  l2a_op_e a_opcode_r;
  logic [LINE_ADDR_W-1:0] a_addr_r;
  logic [MSHR_IDX_W-1:0] a_mshr_r;

  logic c_busy_r;
  logic c_busy_nxt;
  logic [WB_IDX_W-1:0] c_buffer_r;
  logic [WB_IDX_W-1:0] c_buffer_nxt;
  logic c_beat_r;
  logic c_beat_nxt;

  // D MESSAGE DECODE
  logic d_grant_data;
  logic d_grant;
  logic d_wb_ack;
  logic [MSHR_IDX_W-1:0] d_mshr;
  logic [WB_IDX_W-1:0] d_buffer;
  logic [MSHRS-1:0] wb_acked;

  assign d_grant_data = d_valid_r && (d_opcode_r == D_GRANT_DATA);
  assign d_grant      = d_valid_r && (d_opcode_r == D_GRANT);
  assign d_wb_ack     = d_valid_r && (d_opcode_r == D_WB_ACK);
  assign d_mshr       = d_source_r[MSHR_IDX_W-1:0];
  assign d_buffer     = d_source_r[WB_IDX_W-1:0];

  // WbAcks for one buffer return in the order of its Writebacks, so the
  // entry with no earlier WbAck due is the one acknowledged.
  always_comb begin
    for (int mshr = 0; mshr < MSHRS; mshr++) begin
      wb_acked[mshr] = d_wb_ack && wb_pending_r[mshr] && wb_buffered_r[mshr]
          && (wb_buffer_r[mshr] == d_buffer) && (wb_rank_r[mshr] == '0);
    end
  end

  // OLDEST LOAD'S MARKS
  // A mark lasts while the load queue names the same oldest load as in the
  // cycle before, and ends in the cycle after it names another one. A flush
  // of the oldest load leaves no unfinished load for a cycle, so a load that
  // takes the same LQ pointer afterwards is not taken for it.
  // Every mark is that of the load named in the cycle before, so a flush that
  // removes it ends them all in its own cycle (marks_end). The victim read and
  // fill picks, which feed the C0 arbiter, and the Writeback order on C still
  // use the marks from flops in that cycle. None of them takes a buffer or an
  // MSHR there, and a victim read's claim on the last buffer is decided again
  // in C2.
  // The kill bit is compared from the load's registered ROB id, so only the
  // flush input is late, and it drives the last select of each use. A load
  // still named and not removed in the cycle before is in the queue in this
  // one, unless it retired, and a flush never reaches back to a retired load.
  logic                oldest_valid_r;
  logic                oldest_live_r;  // named and not removed in the cycle before
  logic [LQ_PTR_W-1:0] oldest_ptr_r;
  logic [ROB_ID_W-1:0] oldest_rob_id_r;
  logic                oldest_kept;
  logic                marks_end;
  logic [   MSHRS-1:0] prio;

  function automatic logic rob_same_or_younger(input logic [ROB_ID_W-1:0] id,
                                               input logic [ROB_ID_W-1:0] flush_id);
    if (id[ROB_ID_W-1] == flush_id[ROB_ID_W-1]) return id[ROB_ID_W-2:0] >= flush_id[ROB_ID_W-2:0];
    return id[ROB_ID_W-2:0] < flush_id[ROB_ID_W-2:0];
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      oldest_valid_r <= 1'b0;
      oldest_live_r  <= 1'b0;
    end else begin
      oldest_valid_r <= i_oldest_valid;
      oldest_live_r  <= i_oldest_valid && !i_oldest_kill;
    end
  end

  always_ff @(posedge i_clk) begin
    oldest_ptr_r    <= i_oldest_lq_ptr;
    oldest_rob_id_r <= i_oldest_rob_id;
  end

  assign oldest_kept = i_oldest_valid && oldest_valid_r && i_oldest_lq_ptr == oldest_ptr_r;
  assign marks_end = oldest_live_r && i_flush_valid && rob_same_or_younger(
      oldest_rob_id_r, i_flush_rob_id
  );
  assign prio = marks_end ? '0 : prio_r;

  // LOOKUP
  logic [MSHRS-1:0] lookup_hits;
  logic [L1D_WAYS-1:0] oldest_read_ways;

  // The oldest load reads its filled line before the CompAck leaves. Until
  // then its way is kept from victims in every set, because a victim read in
  // C3 takes that way's data RAM port and would replay the load.
  always_comb begin
    oldest_read_ways = '0;
    for (int mshr = 0; mshr < MSHRS; mshr++) begin
      if (prio_r[mshr] && valid_r[mshr] && !busy_r[mshr] && i_owed[mshr]) begin
        oldest_read_ways[way_r[mshr]] = 1'b1;
      end
    end
  end

  // The lookup takes the marks of this cycle, the victim read pick those from
  // flops.
  logic [L1D_WAYS-1:0] lookup_reserved;

  assign o_lookup_reserved = lookup_reserved | (marks_end ? '0 : oldest_read_ways);

  always_comb begin
    lookup_reserved = '0;
    o_lookup_mshr   = '0;
    for (int mshr = 0; mshr < MSHRS; mshr++) begin
      o_lookup_lines[mshr] = valid_r[mshr] && (line_r[mshr] == i_lookup_line);
      lookup_hits[mshr] = busy_r[mshr] && o_lookup_lines[mshr];
      o_lookup_wb_match[mshr] = wb_pending_r[mshr] && (victim_line_r[mshr] == i_lookup_line);
      // The way stays reserved until CompAck, so a filled line is not a
      // victim before its requester has tried it.
      if ((busy_r[mshr] || i_owed[mshr])
          && line_r[mshr][SET_IDX_W-1:0] == i_lookup_line[SET_IDX_W-1:0]) begin
        lookup_reserved[way_r[mshr]] = 1'b1;
      end
      if (lookup_hits[mshr]) begin
        o_lookup_mshr = MSHR_IDX_W'(mshr);
      end
    end
  end

  assign o_lookup_hit = |lookup_hits;

  // FREE ENTRY AND BUFFER
  always_comb begin
    o_free_count = '0;
    o_free_mshr  = '0;
    for (int mshr = MSHRS - 1; mshr >= 0; mshr--) begin
      o_free_count = o_free_count + MSHR_CNT_W'(!valid_r[mshr]);
      if (!valid_r[mshr]) begin
        o_free_mshr = MSHR_IDX_W'(mshr);
      end
    end
  end

  logic [WB_CNT_W-1:0] wb_free_count;

  always_comb begin
    o_wb_free_buffer = '0;
    wb_free_count    = '0;
    for (int buffer = WB_BUFFERS - 1; buffer >= 0; buffer--) begin
      wb_free_count = wb_free_count + WB_CNT_W'(!buf_valid_r[buffer]);
      if (!buf_valid_r[buffer]) begin
        o_wb_free_buffer = WB_IDX_W'(buffer);
      end
    end
  end

  // The last free buffer is kept for the oldest load's MSHR, except while that
  // MSHR waits for its grant and so needs none. With a single buffer nothing
  // is kept.
  logic prio_granting;
  logic wb_spare_marked;  // with the marks from flops, for the victim read pick
  logic wb_spare_unmarked;

  assign prio_granting = |(prio_r & busy_r & ~send_r & ~fill_ready_r);
  assign o_wb_free = wb_free_count != '0;
  assign wb_spare_marked = (WB_BUFFERS > 1) ?
      (wb_free_count > WB_CNT_W'(1) || (prio_granting && o_wb_free)) : o_wb_free;
  assign wb_spare_unmarked = (WB_BUFFERS > 1) ? wb_free_count > WB_CNT_W'(1) : o_wb_free;
  assign o_wb_spare = marks_end ? wb_spare_unmarked : wb_spare_marked;
  assign o_wbread_waiting = |(wb_pending_r & ~wb_buffered_r);

  // SERVICE ORDER
  // Victim reads, requests and fill completions go in allocation order, with
  // the marked MSHRs first. An MSHR that the oldest load sleeps on is marked
  // too, since the load may have allocated or joined it before it was the
  // oldest.
  logic [MSHRS-1:0] alloc_hit;
  logic [MSHRS-1:0] prio_set;
  logic [MSHRS-1:0] prio_kept;

  always_comb begin
    for (int mshr = 0; mshr < MSHRS; mshr++) begin
      alloc_hit[mshr] = i_alloc_valid && o_free_mshr == MSHR_IDX_W'(mshr);
      prio_set[mshr] = (alloc_hit[mshr] && i_alloc_oldest)
          || (i_promote_valid && i_promote_mshr == MSHR_IDX_W'(mshr))
          || (i_sleep_valid && i_sleep_mshr == MSHR_IDX_W'(mshr) && busy_r[mshr]);
      prio_kept[mshr] = prio_r[mshr] && oldest_kept && valid_r[mshr] && !alloc_hit[mshr];
    end
  end

  assign prio_nxt = prio_set | (marks_end ? '0 : prio_kept);

  function automatic logic [MSHRS-1:0] first_of(input logic [MSHRS-1:0] candidates,
                                                input logic [MSHRS-1:0][MSHRS-1:0] ahead);
    logic [MSHRS-1:0] first;
    for (int mshr = 0; mshr < MSHRS; mshr++) begin
      first[mshr] = candidates[mshr];
      for (int other = 0; other < MSHRS; other++) begin
        if (other != mshr && candidates[other] && ahead[other][mshr]) begin
          first[mshr] = 1'b0;
        end
      end
    end
    return first;
  endfunction

  function automatic logic [MSHR_IDX_W-1:0] index_of(input logic [MSHRS-1:0] onehot);
    logic [MSHR_IDX_W-1:0] index;
    index = '0;
    for (int mshr = 0; mshr < MSHRS; mshr++) begin
      if (onehot[mshr]) begin
        index = index | MSHR_IDX_W'(mshr);
      end
    end
    return index;
  endfunction

  always_comb begin
    for (int mshr = 0; mshr < MSHRS; mshr++) begin
      for (int other = 0; other < MSHRS; other++) begin
        if (other == mshr || alloc_hit[mshr]) begin
          order_nxt[mshr][other] = 1'b0;
        end else if (alloc_hit[other]) begin
          order_nxt[mshr][other] = 1'b1;
        end else begin
          order_nxt[mshr][other] = order_r[mshr][other];
        end
        ahead_nxt[mshr][other] = (other != mshr) && (prio_nxt[mshr] != prio_nxt[other] ?
            prio_nxt[mshr] : order_nxt[mshr][other]);
      end
    end
  end

  // REQUEST PICKS
  logic [     MSHRS-1:0] fill_cand;
  logic [     MSHRS-1:0] wbread_cand;
  logic [     MSHRS-1:0] send_base;
  logic [     MSHRS-1:0] send_base_after_wb;
  logic [     MSHRS-1:0] send_held;
  logic [     MSHRS-1:0] wb_last_beat;
  logic                  fill_any;
  logic [MSHR_IDX_W-1:0] fill_pick;
  logic                  wbread_any;
  logic [MSHR_IDX_W-1:0] wbread_pick;
  logic                  send_any;
  logic [MSHR_IDX_W-1:0] send_pick;

  // A victim whose Writeback an MSHR with priority waits for may take the
  // last free buffer too, since that MSHR's read cannot leave before it.
  logic [     MSHRS-1:0] prio_victim;

  always_comb begin
    for (int mshr = 0; mshr < MSHRS; mshr++) begin
      prio_victim[mshr] = prio_r[mshr];
      for (int other = 0; other < MSHRS; other++) begin
        if (prio_r[other] && wait_r[other][mshr]) begin
          prio_victim[mshr] = 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int mshr = 0; mshr < MSHRS; mshr++) begin
      fill_cand[mshr] = fill_ready_r[mshr] && !fill_inflight_r[mshr];
      wbread_cand[mshr] = wb_pending_r[mshr] && !wb_buffered_r[mshr] && !wbread_inflight_r[mshr]
          && !oldest_read_ways[way_r[mshr]] && (wb_spare_marked || prio_victim[mshr]);
      // A dirty victim still in the data RAM holds the request back, because
      // the fill would overwrite it. A refused store's hold spares the oldest
      // load's MSHRs.
      send_base[mshr] = send_r[mshr] && (wait_r[mshr] == '0)
          && !(wb_pending_r[mshr] && !wb_buffered_r[mshr]);
      send_base_after_wb[mshr] = send_r[mshr] && ((wait_r[mshr] & ~wb_last_beat) == '0)
          && !(wb_pending_r[mshr] && !wb_buffered_r[mshr]);
      send_held[mshr] = i_send_hold_ways[way_r[mshr]];
    end
  end

  // A victim that an MSHR with priority waits for is read first. Among those
  // the oldest allocation goes first, so a dirty copy of the line whose
  // Writeback the marked MSHR's read must follow is read before that MSHR's
  // own victim, which only has to be buffered.
  logic [MSHRS-1:0] wbread_first;

  always_comb begin
    if (|(wbread_cand & prio_victim)) begin
      wbread_first = first_of(wbread_cand & prio_victim, order_r);
    end else begin
      wbread_first = first_of(wbread_cand, ahead_r);
    end
  end

  // The request pick is made twice, with the marks from flops and with the
  // marks ended, where the service order is the allocation order and the send
  // hold spares no MSHR. The kill bit selects between the two at the end.
  logic [     MSHRS-1:0] send_ready;
  logic [     MSHRS-1:0] send_first_kept;
  logic [     MSHRS-1:0] send_first_ended;
  logic [     MSHRS-1:0] send_first;
  logic [MSHR_IDX_W-1:0] send_pick_kept;
  logic [MSHR_IDX_W-1:0] send_pick_ended;

  assign send_ready           = i_wbc_ready ? send_base_after_wb : send_base;
  assign send_first_kept      = first_of(send_ready & (prio_r | ~send_held), ahead_r);
  assign send_first_ended     = first_of(send_ready & ~send_held, order_r);
  assign send_first           = marks_end ? send_first_ended : send_first_kept;
  assign send_pick_kept       = index_of(send_first_kept);
  assign send_pick_ended      = index_of(send_first_ended);

  assign fill_any             = |fill_cand;
  assign fill_pick            = index_of(first_of(fill_cand, ahead_r));
  assign wbread_any           = |wbread_cand;
  assign wbread_pick          = index_of(wbread_first);
  assign send_any             = marks_end ? |send_first_ended : |send_first_kept;
  assign send_pick            = marks_end ? send_pick_ended : send_pick_kept;

  assign o_fill_req_valid     = fill_any;
  assign o_fill_req_mshr      = fill_pick;
  assign o_fill_req_line      = line_r[fill_pick];
  assign o_fill_req_way       = way_r[fill_pick];
  assign o_fill_req_state     = fill_state_r[fill_pick];
  assign o_fill_req_tag_write = fill_tag_write_r[fill_pick];

  assign o_wbread_req_valid   = wbread_any && o_wb_free;
  assign o_wbread_req_mshr    = wbread_pick;
  assign o_wbread_req_prio    = prio_victim[wbread_pick];
  assign o_wbread_prio        = marks_end ? '0 : prio_victim;
  assign o_wbread_req_line    = victim_line_r[wbread_pick];
  assign o_wbread_req_way     = way_r[wbread_pick];

  logic a_load;
  assign a_load = send_any && (!a_valid_r || i_l2a_ready);

  // ENTRY NEXT STATE
  always_comb begin
    valid_nxt           = valid_r;
    busy_nxt            = busy_r;
    send_nxt            = send_r;
    wait_nxt            = wait_r;
    fill_ready_nxt      = fill_ready_r;
    fill_state_nxt      = fill_state_r;
    fill_tag_write_nxt  = fill_tag_write_r;
    fill_inflight_nxt   = fill_inflight_r;
    wb_pending_nxt      = wb_pending_r;
    wb_sent_nxt         = wb_sent_r;
    lost_nxt            = lost_r;
    wb_buffered_nxt     = wb_buffered_r;
    wb_buffer_nxt       = wb_buffer_r;
    wb_rank_nxt         = wb_rank_r;
    wbread_inflight_nxt = wbread_inflight_r;
    spared_nxt          = spared_r;

    for (int mshr = 0; mshr < MSHRS; mshr++) begin
      // allocation
      if (alloc_hit[mshr]) begin
        valid_nxt[mshr]           = 1'b1;
        busy_nxt[mshr]            = 1'b1;
        send_nxt[mshr]            = 1'b1;
        wait_nxt[mshr]            = i_alloc_wb_match & wb_pending_r & ~wb_sent_r;
        fill_ready_nxt[mshr]      = 1'b0;
        fill_inflight_nxt[mshr]   = 1'b0;
        wb_pending_nxt[mshr]      = i_alloc_victim_dirty;
        wb_sent_nxt[mshr]         = 1'b0;
        lost_nxt[mshr]            = 1'b0;
        wb_buffered_nxt[mshr]     = 1'b0;
        wbread_inflight_nxt[mshr] = 1'b0;
        spared_nxt[mshr]          = 1'b0;
      end
      wait_nxt[mshr] = wait_nxt[mshr] & ~o_wb_sent;
      if (i_probe_lost_valid && i_probe_lost_mshr == MSHR_IDX_W'(mshr)) begin
        lost_nxt[mshr] = 1'b1;
      end

      // request sent
      if (a_load && send_first[mshr]) begin
        send_nxt[mshr]   = 1'b0;
        spared_nxt[mshr] = i_send_hold_ways[way_r[mshr]];
      end

      // grants
      if (d_grant_data && d_beat_r && d_mshr == MSHR_IDX_W'(mshr)) begin
        fill_ready_nxt[mshr]     = 1'b1;
        fill_state_nxt[mshr]     = (d_param_r == GRANT_EXCLUSIVE) ? MESI_E : MESI_S;
        fill_tag_write_nxt[mshr] = 1'b1;
      end
      if (d_grant && d_mshr == MSHR_IDX_W'(mshr)) begin
        fill_ready_nxt[mshr]     = 1'b1;
        fill_state_nxt[mshr]     = MESI_E;
        fill_tag_write_nxt[mshr] = 1'b0;
      end
      if (fill_ready_nxt[mshr]) begin
        spared_nxt[mshr] = 1'b0;
      end

      // fill completion
      if (i_fill_req_accept && fill_pick == MSHR_IDX_W'(mshr)) begin
        fill_inflight_nxt[mshr] = 1'b1;
      end
      if (i_fill_done_valid && i_fill_done_mshr == MSHR_IDX_W'(mshr)) begin
        busy_nxt[mshr]          = 1'b0;
        fill_ready_nxt[mshr]    = 1'b0;
        fill_inflight_nxt[mshr] = 1'b0;
      end

      // victim writeback
      if (i_wbread_req_accept && wbread_pick == MSHR_IDX_W'(mshr)) begin
        wbread_inflight_nxt[mshr] = 1'b1;
      end
      if (i_wbread_done_valid && i_wbread_done_mshr == MSHR_IDX_W'(mshr)) begin
        wbread_inflight_nxt[mshr] = 1'b0;
      end
      if (i_wb_alloc_valid && i_wb_alloc_mshr == MSHR_IDX_W'(mshr)) begin
        wb_buffered_nxt[mshr] = 1'b1;
        wb_buffer_nxt[mshr] = o_wb_free_buffer;
        wb_rank_nxt[mshr] = buf_unacked_r[o_wb_free_buffer]
            - MSHR_CNT_W'(d_wb_ack && d_buffer == o_wb_free_buffer);
      end
      if (o_wb_sent[mshr]) begin
        wb_sent_nxt[mshr] = 1'b1;
      end
      if (wb_acked[mshr]) begin
        wb_pending_nxt[mshr] = 1'b0;
      end else if (d_wb_ack && wb_pending_r[mshr] && wb_buffered_r[mshr]
                   && wb_buffer_r[mshr] == d_buffer) begin
        wb_rank_nxt[mshr] = wb_rank_r[mshr] - 1'b1;
      end

      // release once the fill is visible, CompAck has left and the victim is
      // acknowledged
      if (valid_nxt[mshr] && !busy_nxt[mshr] && !wb_pending_nxt[mshr] && !i_owed[mshr]) begin
        valid_nxt[mshr] = 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r           <= '0;
      busy_r            <= '0;
      send_r            <= '0;
      wait_r            <= '0;
      fill_ready_r      <= '0;
      fill_inflight_r   <= '0;
      wb_pending_r      <= '0;
      wb_sent_r         <= '0;
      lost_r            <= '0;
      wb_buffered_r     <= '0;
      wbread_inflight_r <= '0;
      prio_r            <= '0;
      spared_r          <= '0;
      for (int mshr = 0; mshr < MSHRS; mshr++) begin
        for (int other = 0; other < MSHRS; other++) begin
          order_r[mshr][other] <= mshr < other;
          ahead_r[mshr][other] <= mshr < other;
        end
      end
    end else begin
      valid_r           <= valid_nxt;
      busy_r            <= busy_nxt;
      send_r            <= send_nxt;
      wait_r            <= wait_nxt;
      fill_ready_r      <= fill_ready_nxt;
      fill_inflight_r   <= fill_inflight_nxt;
      wb_pending_r      <= wb_pending_nxt;
      wb_sent_r         <= wb_sent_nxt;
      lost_r            <= lost_nxt;
      wb_buffered_r     <= wb_buffered_nxt;
      wbread_inflight_r <= wbread_inflight_nxt;
      prio_r            <= prio_nxt;
      spared_r          <= spared_nxt;
      order_r           <= order_nxt;
      ahead_r           <= ahead_nxt;
    end
  end

  // FILL OF THE OLDEST LOAD'S MSHR
  // The set of the busy MSHR that the oldest load sleeps on is reserved from
  // the first beat of its grant until its fill enters the controller. The
  // reservation starts from the D input, one cycle ahead of the beat write.
  // Until the fill is ready, fills of other MSHRs to the set wait too. Once
  // it is ready they no longer do, so a fill picked ahead of it in the
  // service order cannot hold it back.
  logic                  front_fill_r;
  logic                  front_beats_r;
  logic [MSHR_IDX_W-1:0] front_fill_mshr_r;
  logic [ SET_IDX_W-1:0] front_fill_set_r;
  logic                  front_grant_in;
  logic                  front_fill_nxt;

  assign front_grant_in = i_l2d_valid && i_l2d_source[MSHR_IDX_W-1:0] == i_sleep_mshr
      && (i_l2d_opcode == D_GRANT_DATA || i_l2d_opcode == D_GRANT);
  assign front_fill_nxt = i_sleep_valid && busy_nxt[i_sleep_mshr]
      && !fill_inflight_nxt[i_sleep_mshr] && (front_grant_in || fill_ready_nxt[i_sleep_mshr]
      || (front_fill_r && front_fill_mshr_r == i_sleep_mshr));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      front_fill_r  <= 1'b0;
      front_beats_r <= 1'b0;
    end else begin
      front_fill_r  <= front_fill_nxt;
      front_beats_r <= front_fill_nxt && !fill_ready_nxt[i_sleep_mshr];
    end
  end

  always_ff @(posedge i_clk) begin
    front_fill_mshr_r <= i_sleep_mshr;
    front_fill_set_r  <= line_r[i_sleep_mshr][SET_IDX_W-1:0];
  end

  assign o_front_fill_valid = front_fill_r;
  assign o_front_fill_beats = front_beats_r;
  assign o_front_fill_set   = front_fill_set_r;

  // Qualified by the control bits above, so no reset.
  always_ff @(posedge i_clk) begin
    fill_state_r     <= fill_state_nxt;
    fill_tag_write_r <= fill_tag_write_nxt;
    wb_buffer_r      <= wb_buffer_nxt;
    wb_rank_r        <= wb_rank_nxt;
    if (i_alloc_valid) begin
      line_r[o_free_mshr]        <= i_alloc_line;
      opcode_r[o_free_mshr]      <= i_alloc_opcode;
      way_r[o_free_mshr]         <= i_alloc_way;
      victim_line_r[o_free_mshr] <= i_alloc_victim_line;
    end
  end

  // An entry frees after its busy bit has fallen, once CompAck and WbAck are
  // done. It shows busy for one more cycle after that, because loads told
  // MISS_FULL ask again only when a busy bit falls.
  logic [MSHRS-1:0] freed_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      freed_r <= '0;
    end else begin
      freed_r <= valid_r & ~valid_nxt;
    end
  end

  // WAYS WITH A SPARED GRANT TO WRITE
  always_comb begin
    o_spared_ways = '0;
    for (int mshr = 0; mshr < MSHRS; mshr++) begin
      if (spared_r[mshr]) begin
        o_spared_ways[way_r[mshr]] = 1'b1;
      end
    end
  end

  assign o_busy = busy_r | freed_r;
  assign o_wb_unread = wb_pending_r & ~wb_buffered_r & ~wbread_inflight_r;
  assign o_ways = way_r;
  assign o_lines = line_r;
  assign o_wb_unsent = wb_pending_r & ~wb_sent_r;

  always_comb begin
    for (int mshr = 0; mshr < MSHRS; mshr++) begin
      o_grant[mshr] = (d_grant || (d_grant_data && !d_beat_r)) && d_mshr == MSHR_IDX_W'(mshr);
    end
  end

  // The victim whose Writeback is on C is the one buffered there and not yet
  // sent, because a buffer holds one line at a time. A read that waits only
  // for that Writeback is loaded into the A register in the cycle its last
  // beat is accepted, so it is on A in the next cycle. Both picks are made
  // ahead of C ready, which only selects between them.
  always_comb begin
    for (int mshr = 0; mshr < MSHRS; mshr++) begin
      wb_last_beat[mshr] = c_busy_r && c_beat_r && wb_pending_r[mshr] && wb_buffered_r[mshr]
          && !wb_sent_r[mshr] && (wb_buffer_r[mshr] == c_buffer_r);
      o_wb_sent[mshr] = wb_last_beat[mshr] && i_wbc_ready;
    end
  end

  // WRITEBACKS THAT HOLD BACK A READ WITH PRIORITY
  // A buffered victim whose Writeback the read of an MSHR with priority waits
  // for leaves C first, ahead of other Writebacks and of a probe answer.
  logic [     MSHRS-1:0] read_blocker;
  logic [WB_BUFFERS-1:0] buf_ready;
  logic [WB_BUFFERS-1:0] buf_front;
  logic                  wbc_front;

  always_comb begin
    for (int mshr = 0; mshr < MSHRS; mshr++) begin
      read_blocker[mshr] = 1'b0;
      for (int other = 0; other < MSHRS; other++) begin
        if (prio_r[other] && wait_r[other][mshr]) begin
          read_blocker[mshr] = 1'b1;
        end
      end
    end
    for (int buffer = 0; buffer < WB_BUFFERS; buffer++) begin
      buf_ready[buffer] = buf_full_r[buffer]
          || (i_wb_data_valid && i_wb_data_buffer == WB_IDX_W'(buffer));
      buf_front[buffer] = 1'b0;
      for (int mshr = 0; mshr < MSHRS; mshr++) begin
        if (read_blocker[mshr] && wb_buffered_r[mshr] && !wb_sent_r[mshr]
            && wb_buffer_r[mshr] == WB_IDX_W'(buffer)) begin
          buf_front[buffer] = 1'b1;
        end
      end
    end
    wbc_front = |(buf_ready & buf_front);
  end

  // BUFFER NEXT STATE
  always_comb begin
    buf_valid_nxt   = buf_valid_r;
    buf_full_nxt    = buf_full_r;
    buf_unacked_nxt = buf_unacked_r;
    c_busy_nxt      = c_busy_r;
    c_buffer_nxt    = c_buffer_r;
    c_beat_nxt      = c_beat_r;

    if (i_wb_alloc_valid) begin
      buf_valid_nxt[o_wb_free_buffer] = 1'b1;
      buf_full_nxt[o_wb_free_buffer]  = 1'b0;
    end
    if (i_wb_data_valid) begin
      buf_full_nxt[i_wb_data_buffer] = 1'b1;
    end

    for (int buffer = 0; buffer < WB_BUFFERS; buffer++) begin
      buf_unacked_nxt[buffer] = buf_unacked_r[buffer]
          + MSHR_CNT_W'(i_wb_alloc_valid && o_wb_free_buffer == WB_IDX_W'(buffer))
          - MSHR_CNT_W'(d_wb_ack && d_buffer == WB_IDX_W'(buffer));
    end

    // A message's two beats leave back to back, and the buffer frees after
    // the second one. A buffer can start in the cycle its data is written.
    if (c_busy_r) begin
      if (i_wbc_ready) begin
        if (c_beat_r) begin
          c_busy_nxt                = 1'b0;
          buf_valid_nxt[c_buffer_r] = 1'b0;
          buf_full_nxt[c_buffer_r]  = 1'b0;
        end
        c_beat_nxt = 1'b1;
      end
    end else if (i_wbc_start_ok) begin
      for (int buffer = WB_BUFFERS - 1; buffer >= 0; buffer--) begin
        if (buf_ready[buffer] && (buf_front[buffer] || !wbc_front)) begin
          c_busy_nxt   = 1'b1;
          c_buffer_nxt = WB_IDX_W'(buffer);
          c_beat_nxt   = 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      buf_valid_r   <= '0;
      buf_full_r    <= '0;
      buf_unacked_r <= '0;
      c_busy_r      <= 1'b0;
    end else begin
      buf_valid_r   <= buf_valid_nxt;
      buf_full_r    <= buf_full_nxt;
      buf_unacked_r <= buf_unacked_nxt;
      c_busy_r      <= c_busy_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    c_buffer_r <= c_buffer_nxt;
    c_beat_r   <= c_beat_nxt;
    if (i_wb_alloc_valid) begin
      buf_line_r[o_wb_free_buffer] <= i_wb_alloc_line;
    end
    if (i_wb_data_valid) begin
      buf_data_r[i_wb_data_buffer] <= i_wb_data;
    end
  end

  // CHANNEL A
  assign a_valid_nxt = a_load || (a_valid_r && !i_l2a_ready);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      a_valid_r <= 1'b0;
    end else begin
      a_valid_r <= a_valid_nxt;
    end
  end

  // An Upgrade whose Shared copy a probe has taken asks for the whole line.
  function automatic l2a_op_e send_opcode(input l2a_op_e opcode, input logic lost);
    return (opcode == A_UPGRADE && lost) ? A_READ_UNIQUE : opcode;
  endfunction

  always_ff @(posedge i_clk) begin
    if (a_load) begin
      if (marks_end) begin
        a_opcode_r <= send_opcode(opcode_r[send_pick_ended], lost_r[send_pick_ended]);
        a_addr_r   <= line_r[send_pick_ended];
      end else begin
        a_opcode_r <= send_opcode(opcode_r[send_pick_kept], lost_r[send_pick_kept]);
        a_addr_r   <= line_r[send_pick_kept];
      end
      a_mshr_r <= send_pick;
    end
  end

  assign o_l2a_valid  = a_valid_r;
  assign o_l2a_opcode = a_opcode_r;
  assign o_l2a_addr   = a_addr_r;
  assign o_l2a_source = L2_SOURCE_W'(a_mshr_r);

  // WRITEBACKS TO CHANNEL C
  assign o_wbc_want   = (|buf_full_r) || i_wb_data_valid;
  assign o_wbc_front  = wbc_front;
  assign o_wbc_valid  = c_busy_r;
  assign o_wbc_addr   = buf_line_r[c_buffer_r];
  assign o_wbc_source = L2_SOURCE_W'(c_buffer_r);
  assign o_wbc_beat   = c_beat_r;
  assign o_wbc_data   = buf_data_r[c_buffer_r][c_beat_r*BEAT_W+:BEAT_W];

  // CHANNEL D
  // Registered before use, so a beat writes the data RAMs one cycle after it
  // arrives.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      d_valid_r <= 1'b0;
    end else begin
      d_valid_r <= i_l2d_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_l2d_valid) begin
      d_opcode_r <= i_l2d_opcode;
      d_param_r  <= i_l2d_param;
      d_source_r <= i_l2d_source;
      d_beat_r   <= i_l2d_beat;
      d_data_r   <= i_l2d_data;
    end
  end

  assign o_fill_wr_valid = d_grant_data;
  assign o_fill_wr_way   = way_r[d_mshr];
  assign o_fill_wr_set   = line_r[d_mshr][SET_IDX_W-1:0];
  assign o_fill_wr_beat  = d_beat_r;
  assign o_fill_wr_data  = d_data_r;

  // ASSERTIONS
  logic                  d_mid_message_r;
  logic [MSHR_IDX_W-1:0] d_mid_mshr_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      d_mid_message_r <= 1'b0;
    end else if (i_l2d_valid) begin
      d_mid_message_r <= (i_l2d_opcode == D_GRANT_DATA) && !i_l2d_beat;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_l2d_valid) begin
      d_mid_mshr_r <= i_l2d_source[MSHR_IDX_W-1:0];
    end
  end

  a_hold_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_l2a_valid && !i_l2a_ready |=> o_l2a_valid && $stable(
      {o_l2a_opcode, o_l2a_addr, o_l2a_source}
  ));
  wbc_hold_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_wbc_valid && !i_wbc_ready |=> o_wbc_valid && $stable(
      {o_wbc_addr, o_wbc_source, o_wbc_beat, o_wbc_data}
  ));
  wbc_second_beat_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_wbc_valid && i_wbc_ready && !o_wbc_beat |=> o_wbc_valid && o_wbc_beat && $stable(
      o_wbc_source
  ));
  d_grant_copy_kept_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) d_grant |-> !lost_r[d_mshr]);
  wb_sent_once_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      c_busy_r && c_beat_r && i_wbc_ready |-> $onehot(
      o_wb_sent
  ));
  d_beats_together_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_l2d_valid && d_mid_message_r |-> i_l2d_opcode == D_GRANT_DATA && i_l2d_beat
      && i_l2d_source[MSHR_IDX_W-1:0] == d_mid_mshr_r);
  d_first_beat_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_l2d_valid && !d_mid_message_r && i_l2d_opcode == D_GRANT_DATA |-> !i_l2d_beat);
  d_grant_expected_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      d_grant_data || d_grant |-> busy_r[d_mshr] && !send_r[d_mshr] && !fill_ready_r[d_mshr]);
  d_grant_upgrade_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      d_grant |-> opcode_r[d_mshr] == A_UPGRADE);
  d_wb_ack_expected_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) d_wb_ack |-> $onehot(wb_acked));
  alloc_free_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_alloc_valid |-> o_free_count != '0);
  wb_alloc_free_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wb_alloc_valid |-> o_wb_free);
  wb_data_expected_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_wb_data_valid |-> buf_valid_r[i_wb_data_buffer] && !buf_full_r[i_wb_data_buffer]);
  fill_done_expected_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_fill_done_valid |-> fill_inflight_r[i_fill_done_mshr]);
  busy_is_valid_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (busy_r & ~valid_r) == '0);
  alloc_promote_apart_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_alloc_valid && i_promote_valid));
  marks_of_oldest_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) prio_set != '0 |-> i_oldest_valid);
  promote_busy_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_promote_valid |-> busy_r[i_promote_mshr]);
  marks_end_is_kill_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      marks_end == (oldest_valid_r && i_lq_kill[oldest_ptr_r[LQ_IDX_W-1:0]]));
  no_mark_for_removed_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_oldest_valid && i_lq_kill[i_oldest_lq_ptr[LQ_IDX_W-1:0]] |-> prio_nxt == '0);
  marks_end_in_flush_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      marks_end |-> o_wbread_prio == '0
      && (WB_BUFFERS == 1 || o_wb_spare == (wb_free_count > WB_CNT_W'(1))));
  send_late_select_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) send_first == first_of(
      send_ready & (prio | ~send_held), marks_end ? order_r : ahead_r
  ));
  hold_spares_marked_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      a_load && i_send_hold_ways[way_r[send_pick]] |-> prio[send_pick]);
  wb_last_kept_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_wb_alloc_valid && !(i_alloc_valid ? i_alloc_oldest : prio_victim[i_wb_alloc_mshr])
      |-> o_wb_spare);

  for (genvar mshr = 0; mshr < MSHRS; mshr++) begin : g_entry_checks
    a_no_unsent_line_a :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !(o_l2a_valid && wb_pending_r[mshr] && !wb_sent_r[mshr]
        && victim_line_r[mshr] == o_l2a_addr));
    for (genvar other = mshr + 1; other < MSHRS; other++) begin : g_pair
      one_mshr_per_line_a :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          !(busy_r[mshr] && busy_r[other] && line_r[mshr] == line_r[other]));
      order_total_a :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          ahead_r[mshr][other] != ahead_r[other][mshr]
          && order_r[mshr][other] != order_r[other][mshr]);
    end
  end

endmodule
