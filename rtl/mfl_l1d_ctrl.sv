// L1 controller pipeline from the C0 arbiter to the C4 read data.
module mfl_l1d_ctrl
  import mfl_pkg::*;
#(
    parameter  int LQ_ENTRIES    = BUILD_CFG.lq_entries,
    parameter  int L1D_WAYS      = BUILD_CFG.l1d_ways,
    parameter  int MSHRS         = BUILD_CFG.mshrs,
    parameter  int WB_BUFFERS    = BUILD_CFG.wb_buffers,
    parameter  int CSB_ENTRIES   = BUILD_CFG.csb_entries,
    parameter  int PROBE_ENTRIES = 4,
    localparam int LQ_IDX_W      = $clog2(LQ_ENTRIES),
    localparam int MSHR_IDX_W    = $clog2(MSHRS),
    localparam int MSHR_CNT_W    = $clog2(MSHRS + 1),
    localparam int WAY_IDX_W     = $clog2(L1D_WAYS),
    localparam int CSB_IDX_W     = $clog2(CSB_ENTRIES),
    localparam int WB_IDX_W      = (WB_BUFFERS > 1) ? $clog2(WB_BUFFERS) : 1,
    localparam int PROBE_IDX_W   = $clog2(PROBE_ENTRIES),
    localparam int REQ_IDX_W     = (LQ_IDX_W > CSB_IDX_W) ? LQ_IDX_W : CSB_IDX_W
) (
    input logic i_clk,
    input logic i_rst_n,

    // MSHR REQUESTS
    input  logic                    i_fill_req_valid,
    input  logic  [ MSHR_IDX_W-1:0] i_fill_req_mshr,
    input  logic  [LINE_ADDR_W-1:0] i_fill_req_line,
    input  logic  [  WAY_IDX_W-1:0] i_fill_req_way,
    input  mesi_e                   i_fill_req_state,
    input  logic                    i_fill_req_tag_write,
    output logic                    o_fill_req_accept,
    input  logic                    i_front_fill_valid,
    input  logic                    i_front_fill_beats,
    input  logic  [  SET_IDX_W-1:0] i_front_fill_set,
    input  logic                    i_wbread_req_valid,
    input  logic  [ MSHR_IDX_W-1:0] i_wbread_req_mshr,
    input  logic                    i_wbread_req_prio,
    input  logic  [      MSHRS-1:0] i_wbread_prio,
    input  logic  [LINE_ADDR_W-1:0] i_wbread_req_line,
    input  logic  [  WAY_IDX_W-1:0] i_wbread_req_way,
    output logic                    o_wbread_req_accept,

    // MISS REQUESTS
    input  logic                   i_miss_req_valid,
    output logic                   o_miss_req_ready,
    input  logic [   LQ_IDX_W-1:0] i_miss_req_idx,
    input  logic [LINE_ADDR_W-1:0] i_miss_req_line,
    input  logic                   i_miss_req_oldest,

    // OLDEST LOAD AND ITS LINE
    input logic [ LQ_ENTRIES-1:0] i_lq_kill,
    input logic                   i_oldest_valid,
    input logic [   LQ_IDX_W-1:0] i_oldest_idx,
    input logic                   i_oldest_kill,
    input logic                   i_keep_valid,
    input logic [LINE_ADDR_W-1:0] i_keep_line,

    // STORE BUFFER WRITES
    input  logic                   i_csb_wr_valid,
    input  logic                   i_csb_wr_head,
    output logic                   o_csb_wr_ready,
    input  logic [  CSB_IDX_W-1:0] i_csb_wr_entry,
    input  logic [LINE_ADDR_W-1:0] i_csb_wr_line,
    input  logic [     LINE_W-1:0] i_csb_wr_data,
    input  logic [ LINE_BYTES-1:0] i_csb_wr_mask,

    // ATOMIC REQUESTS
    input  logic                            i_atom_req_valid,
    output logic                            o_atom_req_ready,
    input  uop_kind_e                       i_atom_req_kind,
    input  logic         [DWORD_ADDR_W-1:0] i_atom_req_dword,
    input  logic         [ DWORD_BYTES-1:0] i_atom_req_mask,
    input  amo_func_e                       i_atom_req_func,
    input  logic         [        XLEN-1:0] i_atom_req_data,
    output logic                            o_atom_resp_valid,
    output atom_status_e                    o_atom_resp_status,
    output logic         [  MSHR_IDX_W-1:0] o_atom_resp_mshr,
    output logic         [        XLEN-1:0] o_atom_resp_data,
    output logic                            o_atom_resp_sc_fail,
    output logic                            o_atom_perform,
    input  logic                            i_atom_cancel,
    input  logic                            i_atom_resv_clear,

    // RESERVATION AGAINST PROBES
    output logic                   o_resv_hold_valid,
    output logic [LINE_ADDR_W-1:0] o_resv_hold_line,
    output logic [LINE_ADDR_W-1:0] o_probe_match_line,
    input  logic                   i_probe_match_waiting,

    // PROBE REQUESTS
    input  logic                   i_probe_req_valid,
    input  logic [LINE_ADDR_W-1:0] i_probe_req_line,
    input  logic                   i_probe_req_invalidate,
    input  logic [PROBE_IDX_W-1:0] i_probe_req_entry,
    output logic                   o_probe_req_accept,

    // TAG READ AND C1 LOOKUP
    output logic                                   o_tag_rd_valid,
    output logic  [  SET_IDX_W-1:0]                o_tag_rd_set,
    input  logic  [   L1D_WAYS-1:0][    TAG_W-1:0] i_tag_rd_tags,
    output logic  [LINE_ADDR_W-1:0]                o_lookup_line,
    output logic  [   L1D_WAYS-1:0]                o_lookup_reserved,
    input  mesi_e [   L1D_WAYS-1:0]                i_lookup_state,
    input  logic                                   i_victim_valid,
    input  logic  [  WAY_IDX_W-1:0]                i_victim_way,
    input  logic                                   i_clean_valid,
    input  logic  [  WAY_IDX_W-1:0]                i_clean_way,
    input  logic                                   i_mshr_lookup_hit,
    input  logic  [ MSHR_IDX_W-1:0]                i_mshr_lookup_mshr,
    input  logic  [   L1D_WAYS-1:0]                i_mshr_lookup_reserved,
    input  logic  [      MSHRS-1:0]                i_mshr_lookup_wb_match,
    input  logic  [      MSHRS-1:0]                i_wb_unread,
    input  logic  [      MSHRS-1:0][WAY_IDX_W-1:0] i_mshr_ways,
    input  logic  [      MSHRS-1:0]                i_mshr_lookup_lines,

    // MSHR FILE
    input logic [MSHR_CNT_W-1:0] i_free_count,
    input logic [MSHR_IDX_W-1:0] i_free_mshr,
    input logic                  i_wb_free,
    input logic                  i_wb_spare,
    input logic [  WB_IDX_W-1:0] i_wb_free_buffer,
    input logic                  i_wbread_waiting,
    input logic [     MSHRS-1:0] i_owed,
    input logic [  L1D_WAYS-1:0] i_spared_ways,

    // FILL BEAT WRITE AND C4 READ DATA
    input logic                 i_fill_wr_valid,
    input logic [WAY_IDX_W-1:0] i_fill_wr_way,
    input logic [SET_IDX_W-1:0] i_fill_wr_set,
    input logic                 i_fill_wr_beat,
    input logic [   LINE_W-1:0] i_ctrl_rd_data,

    // OPERATION IN C2
    output logic                   o_c2_miss,
    output logic                   o_c2_csb,
    output logic                   o_c2_fill,
    output logic                   o_c2_wbread,
    output logic                   o_c2_probe,
    output logic                   o_c2_atom,
    output logic [LINE_ADDR_W-1:0] o_c2_line,
    output logic [  REQ_IDX_W-1:0] o_c2_req_idx,
    output logic                   o_c2_oldest,
    output logic                   o_c2_head,
    output logic [ MSHR_IDX_W-1:0] o_c2_mshr,
    output logic [  WAY_IDX_W-1:0] o_c2_way,
    output logic [ MSHR_IDX_W-1:0] o_c2_mshr_hit_idx,
    output logic [      MSHRS-1:0] o_c2_wb_match,
    output logic [      MSHRS-1:0] o_c2_line_hits,

    // DATA RAM WRITE OF A STORE OR AN ATOMIC
    output logic                  o_store_write,
    output logic [ WAY_IDX_W-1:0] o_store_wr_way,
    output logic [ SET_IDX_W-1:0] o_store_wr_set,
    output logic [    LINE_W-1:0] o_store_wr_data,
    output logic [LINE_BYTES-1:0] o_store_wr_mask,

    // STATE WRITE OF AN ATOMIC
    output logic                 o_modify_valid,
    output logic [SET_IDX_W-1:0] o_modify_set,
    output logic [WAY_IDX_W-1:0] o_modify_way,

    // C2 DECISION
    output logic                      o_alloc_valid,
    output l2a_op_e                   o_alloc_opcode,
    output logic    [  WAY_IDX_W-1:0] o_alloc_way,
    output logic                      o_evict_dirty,
    output logic    [LINE_ADDR_W-1:0] o_evict_line,
    output logic                      o_promote_valid,
    output logic                      o_wb_alloc_valid,
    output logic    [ MSHR_IDX_W-1:0] o_wb_alloc_mshr,
    output logic    [LINE_ADDR_W-1:0] o_wb_alloc_line,
    output logic                      o_probe_data_read,
    output logic                      o_probe_lost_valid,
    output logic                      o_state_wr_valid,
    output logic    [  WAY_IDX_W-1:0] o_state_wr_way,
    output mesi_e                     o_state_wr_state,
    output logic                      o_touch_valid,
    output logic    [  WAY_IDX_W-1:0] o_touch_way,
    output logic                      o_tag_wr_valid,
    output logic    [   L1D_WAYS-1:0] o_send_hold_ways,

    // C3 READ AND C4 DATA
    output logic                   o_c3_rd_valid,
    output logic [  WAY_IDX_W-1:0] o_c3_rd_way,
    output logic [  SET_IDX_W-1:0] o_c3_rd_set,
    output logic                   o_c4_wb_valid,
    output logic [   WB_IDX_W-1:0] o_c4_wb_buffer,
    output logic                   o_c4_probe_valid,
    output logic [PROBE_IDX_W-1:0] o_c4_probe_entry,

    // ANSWERS
    output logic                            o_miss_resp_valid,
    output logic           [  LQ_IDX_W-1:0] o_miss_resp_idx,
    output miss_status_e                    o_miss_resp_status,
    output logic           [MSHR_IDX_W-1:0] o_miss_resp_mshr,
    output logic                            o_miss_resp_removed,
    output logic                            o_csb_wr_resp_valid,
    output logic           [ CSB_IDX_W-1:0] o_csb_wr_resp_entry,
    output csb_wr_status_e                  o_csb_wr_resp_status,
    output logic           [MSHR_IDX_W-1:0] o_csb_wr_resp_mshr,

    // LINE EVENTS
    output logic                   o_line_event_valid,
    output logic [LINE_ADDR_W-1:0] o_line_event_line,
    output logic                   o_line_event_invalid
);

  // CONTROLLER PIPELINE REGISTERS
  logic                        c1_valid_r;
  ctrl_op_e                    c1_op_r;
  logic      [LINE_ADDR_W-1:0] c1_line_r;
  logic      [  REQ_IDX_W-1:0] c1_req_idx_r;
  logic                        c1_head_r;
  logic                        c1_invalidate_r;
  logic      [ MSHR_IDX_W-1:0] c1_mshr_r;
  logic      [  WAY_IDX_W-1:0] c1_way_r;
  mesi_e                       c1_fill_state_r;
  logic                        c1_fill_tag_write_r;
  logic      [     LINE_W-1:0] c1_csb_data_r;
  logic      [ LINE_BYTES-1:0] c1_csb_mask_r;
  logic                        c1_removed_r;  // miss of a load that a flush removed

  logic                        c2_valid_r;
  ctrl_op_e                    c2_op_r;
  logic      [LINE_ADDR_W-1:0] c2_line_r;
  logic      [  REQ_IDX_W-1:0] c2_req_idx_r;
  logic                        c2_head_r;
  logic                        c2_invalidate_r;
  logic      [      MSHRS-1:0] c2_line_hits_r;
  logic      [ MSHR_IDX_W-1:0] c2_mshr_r;
  logic      [  WAY_IDX_W-1:0] c2_way_r;
  mesi_e                       c2_fill_state_r;
  logic                        c2_fill_tag_write_r;
  logic      [     LINE_W-1:0] c2_csb_data_r;
  logic      [ LINE_BYTES-1:0] c2_csb_mask_r;
  logic                        c2_removed_r;
  logic                        c2_hit_r;
  logic      [  WAY_IDX_W-1:0] c2_hit_way_r;
  mesi_e                       c2_hit_state_r;
  mesi_e                       c2_way_state_r;
  logic                        c2_mshr_hit_r;
  logic      [ MSHR_IDX_W-1:0] c2_mshr_hit_idx_r;
  logic      [      MSHRS-1:0] c2_wb_match_r;
  logic                        c2_victim_valid_r;
  logic      [  WAY_IDX_W-1:0] c2_victim_way_r;
  mesi_e                       c2_victim_state_r;
  logic      [      TAG_W-1:0] c2_victim_tag_r;
  logic                        c2_way_spare_r;
  logic                        c2_clean_valid_r;
  logic      [  WAY_IDX_W-1:0] c2_clean_way_r;
  mesi_e                       c2_clean_state_r;
  logic      [      TAG_W-1:0] c2_clean_tag_r;
  logic                        c2_yield_valid_r;  // window way kept for a late oldest
  logic                        c2_yield_clean_r;
  logic      [  WAY_IDX_W-1:0] c2_yield_way_r;
  mesi_e                       c2_yield_state_r;
  logic      [      TAG_W-1:0] c2_yield_tag_r;

  logic                        c3_rd_valid_r;
  logic      [  WAY_IDX_W-1:0] c3_rd_way_r;
  logic      [  SET_IDX_W-1:0] c3_rd_set_r;
  logic      [   WB_IDX_W-1:0] c3_rd_buffer_r;
  logic                        c3_probe_r;
  logic      [PROBE_IDX_W-1:0] c3_probe_entry_r;

  logic                        c4_wb_valid_r;
  logic      [   WB_IDX_W-1:0] c4_wb_buffer_r;
  logic                        c4_probe_valid_r;
  logic      [PROBE_IDX_W-1:0] c4_probe_entry_r;

  // ATOMIC AND RESERVATION
  logic                        atom_busy;
  uop_kind_e                   atom_kind;
  logic                        atom_hold;
  logic      [  SET_IDX_W-1:0] atom_held_set;
  logic                        c3_atom;
  logic                        atom_writing;
  logic      [  WAY_IDX_W-1:0] atom_wr_way;
  logic      [  SET_IDX_W-1:0] atom_wr_set;
  logic      [     LINE_W-1:0] atom_wr_data;
  logic      [ LINE_BYTES-1:0] atom_wr_mask;
  logic                        resv_match;
  logic                        resv_valid;
  logic      [LINE_ADDR_W-1:0] resv_line;
  logic      [  WAY_IDX_W-1:0] resv_way;
  logic                        resv_clear;
  logic                        window_open;
  logic      [   L1D_WAYS-1:0] window_ways;

  // ARBITER
  logic      [  SET_IDX_W-1:0] fill_set;
  logic      [  SET_IDX_W-1:0] probe_set;
  logic                        probe_go;
  logic                        pick_probe;
  logic      [  SET_IDX_W-1:0] wbread_set;
  logic      [  SET_IDX_W-1:0] miss_set;
  logic      [  SET_IDX_W-1:0] csb_set;
  logic                        fill_go;
  logic                        wbread_go;
  logic                        miss_go;
  logic                        csb_go;
  logic      [CSB_ENTRIES-1:0] spare_wait;
  logic                        wbread_front;
  logic                        oldest_go;
  logic                        front_go;
  logic                        pick_fill;
  logic                        pick_oldest;
  logic                        pick_wbread;
  logic                        pick_miss;
  logic                        pick_csb;
  logic                        pick_any;
  logic      [  SET_IDX_W-1:0] pick_set;
  logic      [  SET_IDX_W-1:0] atom_set;
  logic                        pick_atom;

  // An atomic keeps its set busy past C2 until its write is done.
  function automatic logic set_busy(input logic [SET_IDX_W-1:0] set, input logic c1_valid,
                                    input logic [SET_IDX_W-1:0] c1_set, input logic c2_valid,
                                    input logic [SET_IDX_W-1:0] c2_set, input logic held,
                                    input logic [SET_IDX_W-1:0] held_set);
    return (c1_valid && c1_set == set) || (c2_valid && c2_set == set) || (held && held_set == set);
  endfunction

  // From the first beat of its grant until its fill enters, the set of the
  // MSHR that the oldest load sleeps on takes only the operations that are
  // ahead of fills, so the fill does not queue behind a store buffer write or
  // a younger miss that reaches the set first. Other fills to the set wait
  // only while its beats arrive, since that fill is not requested before.
  function automatic logic set_reserved(input logic [SET_IDX_W-1:0] set, input logic valid,
                                        input logic [SET_IDX_W-1:0] reserved_set);
    return valid && reserved_set == set;
  endfunction

  // PROBES AND THE RESERVED SET
  // The L2 may hold the second beat of a grant for any number of cycles, and
  // the probe queue stalls behind its head. A probe therefore respects the
  // reservation only in its first PROBE_RESERVE_CYCLES cycles and again from
  // the write of the last beat until the fill enters. A probe picked in the
  // cycle of a late last beat delays the fill by one cycle.
  localparam int PROBE_RESERVE_CYCLES = 8;
  localparam int RESERVE_AGE_W = $clog2(PROBE_RESERVE_CYCLES + 1);

  logic [RESERVE_AGE_W-1:0] reserve_age_r;
  logic                     reserve_young;
  logic                     last_beat_write;
  logic                     probe_reserved;

  assign reserve_young = reserve_age_r != RESERVE_AGE_W'(PROBE_RESERVE_CYCLES);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reserve_age_r <= '0;
    end else if (!i_front_fill_valid) begin
      reserve_age_r <= '0;
    end else if (reserve_young) begin
      reserve_age_r <= reserve_age_r + 1'b1;
    end
  end

  assign last_beat_write = i_fill_wr_valid && i_fill_wr_beat && i_fill_wr_set == i_front_fill_set;
  assign probe_reserved = i_front_fill_valid
      && (reserve_young || !i_front_fill_beats || last_beat_write);

  assign fill_set = i_fill_req_line[SET_IDX_W-1:0];
  assign wbread_set = i_wbread_req_line[SET_IDX_W-1:0];
  assign miss_set = i_miss_req_line[SET_IDX_W-1:0];
  assign csb_set = i_csb_wr_line[SET_IDX_W-1:0];
  assign probe_set = i_probe_req_line[SET_IDX_W-1:0];
  assign atom_set = i_atom_req_dword[DWORD_OFFSET_W+:SET_IDX_W];

  assign fill_go = i_fill_req_valid && !set_busy(
      fill_set,
      c1_valid_r,
      c1_line_r[SET_IDX_W-1:0],
      c2_valid_r,
      c2_line_r[SET_IDX_W-1:0],
      atom_hold,
      atom_held_set
  ) && !set_reserved(
      fill_set, i_front_fill_beats, i_front_fill_set
  );
  assign wbread_go = i_wbread_req_valid && !set_busy(
      wbread_set,
      c1_valid_r,
      c1_line_r[SET_IDX_W-1:0],
      c2_valid_r,
      c2_line_r[SET_IDX_W-1:0],
      atom_hold,
      atom_held_set
  ) && (i_wbread_req_prio || !set_reserved(
      wbread_set, i_front_fill_valid, i_front_fill_set
  ));
  assign miss_go = i_miss_req_valid && !set_busy(
      miss_set,
      c1_valid_r,
      c1_line_r[SET_IDX_W-1:0],
      c2_valid_r,
      c2_line_r[SET_IDX_W-1:0],
      atom_hold,
      atom_held_set
  ) && (i_miss_req_oldest || !set_reserved(
      miss_set, i_front_fill_valid, i_front_fill_set
  ));
  // A refused store waits while a read that passed its hold has beats to
  // write in its way.
  assign csb_go = i_csb_wr_valid && !spare_wait[i_csb_wr_entry] && !set_busy(
      csb_set,
      c1_valid_r,
      c1_line_r[SET_IDX_W-1:0],
      c2_valid_r,
      c2_line_r[SET_IDX_W-1:0],
      atom_hold,
      atom_held_set
  ) && !set_reserved(
      csb_set, i_front_fill_valid, i_front_fill_set
  );
  assign probe_go = i_probe_req_valid && !set_busy(
      probe_set,
      c1_valid_r,
      c1_line_r[SET_IDX_W-1:0],
      c2_valid_r,
      c2_line_r[SET_IDX_W-1:0],
      atom_hold,
      atom_held_set
  ) && !set_reserved(
      probe_set, probe_reserved, i_front_fill_set
  );

  // PRIORITY
  // The victim read that an MSHR with priority waits for goes first, then the
  // oldest load's miss, fill completions, an atomic, a probe, other victim
  // reads, the store buffer write and other misses. An operation whose set is
  // in C1 or C2 waits.
  // The oldest load's read cannot leave before such a victim read, and a
  // miss that the load sends again only joins its MSHR, so the miss yields.
  assign wbread_front = wbread_go && i_wbread_req_prio;
  assign oldest_go = miss_go && i_miss_req_oldest && !wbread_front;
  assign front_go = oldest_go || wbread_front;

  // The atomic port is ready whenever the atomic would win, so ready does not
  // depend on its valid.
  assign o_atom_req_ready = !atom_busy && !front_go && !fill_go && !set_busy(
      atom_set,
      c1_valid_r,
      c1_line_r[SET_IDX_W-1:0],
      c2_valid_r,
      c2_line_r[SET_IDX_W-1:0],
      1'b0,
      atom_held_set
  ) && !set_reserved(
      atom_set, i_front_fill_valid, i_front_fill_set
  );
  assign pick_atom = i_atom_req_valid && o_atom_req_ready;

  assign pick_oldest = oldest_go;
  assign pick_fill = fill_go && !front_go;
  assign pick_probe = probe_go && !front_go && !fill_go && !pick_atom;
  assign pick_wbread = wbread_front
      || (wbread_go && !oldest_go && !fill_go && !pick_atom && !probe_go);
  assign pick_csb = csb_go && !front_go && !fill_go && !pick_atom && !probe_go && !wbread_go;
  assign pick_miss = pick_oldest
      || (miss_go && !front_go && !fill_go && !pick_atom && !probe_go && !wbread_go && !csb_go);
  assign pick_any = fill_go || pick_atom || probe_go || wbread_go || miss_go || csb_go;

  always_comb begin
    pick_set = csb_set;
    if (pick_fill) begin
      pick_set = fill_set;
    end else if (pick_atom) begin
      pick_set = atom_set;
    end else if (pick_miss) begin
      pick_set = miss_set;
    end else if (pick_probe) begin
      pick_set = probe_set;
    end else if (pick_wbread) begin
      pick_set = wbread_set;
    end
  end

  assign o_miss_req_ready = pick_miss;
  assign o_csb_wr_ready   = pick_csb;

  // C0 TO C1
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      c1_valid_r <= 1'b0;
    end else begin
      c1_valid_r <= pick_any;
    end
  end

  always_ff @(posedge i_clk) begin
    if (pick_fill) begin
      c1_op_r             <= OP_FILL;
      c1_line_r           <= i_fill_req_line;
      c1_mshr_r           <= i_fill_req_mshr;
      c1_way_r            <= i_fill_req_way;
      c1_fill_state_r     <= i_fill_req_state;
      c1_fill_tag_write_r <= i_fill_req_tag_write;
    end else if (pick_atom) begin
      c1_op_r   <= OP_ATOM;
      c1_line_r <= i_atom_req_dword[DWORD_ADDR_W-1:DWORD_OFFSET_W];
    end else if (pick_miss) begin
      c1_op_r      <= OP_MISS;
      c1_line_r    <= i_miss_req_line;
      c1_req_idx_r <= REQ_IDX_W'(i_miss_req_idx);
      c1_removed_r <= i_lq_kill[i_miss_req_idx];
    end else if (pick_probe) begin
      c1_op_r         <= OP_PROBE;
      c1_line_r       <= i_probe_req_line;
      c1_req_idx_r    <= REQ_IDX_W'(i_probe_req_entry);
      c1_invalidate_r <= i_probe_req_invalidate;
    end else if (pick_wbread) begin
      c1_op_r   <= OP_WBREAD;
      c1_line_r <= i_wbread_req_line;
      c1_mshr_r <= i_wbread_req_mshr;
      c1_way_r  <= i_wbread_req_way;
    end else if (pick_csb) begin
      c1_op_r       <= OP_CSB;
      c1_line_r     <= i_csb_wr_line;
      c1_req_idx_r  <= REQ_IDX_W'(i_csb_wr_entry);
      c1_csb_data_r <= i_csb_wr_data;
      c1_csb_mask_r <= i_csb_wr_mask;
      c1_head_r     <= i_csb_wr_head;
    end
  end

  // OLDEST LOAD AT EACH STAGE
  // A miss has the oldest load's privileges in a stage when its LQ index is
  // the oldest load in that cycle, so a load that becomes the oldest while its
  // request is in C1 or C2 has them from that cycle on. Both sides of the
  // compare come from flops.
  // A flush can remove the load of a request in flight, and its LQ index
  // then names a new load or, for a cycle, still the removed one. The request
  // loses every privilege in the flush's cycle and carries a flag from then
  // on. A request with the privileges is the oldest load's, so the oldest
  // load's kill bit (i_oldest_kill, made from its ROB id early in the cycle)
  // ends them at the last gate of c1_oldest and c2_oldest. The request's own
  // kill bit goes to its flag only.
  logic c1_kill;
  logic c2_kill;
  logic c1_removed;
  logic c2_removed;
  logic oldest_kill;
  logic c1_oldest;
  logic c2_oldest;

  assign c1_kill     = i_lq_kill[LQ_IDX_W'(c1_req_idx_r)];
  assign c2_kill     = i_lq_kill[LQ_IDX_W'(c2_req_idx_r)];
  assign c1_removed  = c1_removed_r || c1_kill;
  assign c2_removed  = c2_removed_r || c2_kill;
  assign oldest_kill = i_oldest_kill;

  function automatic logic oldest_index(input logic [REQ_IDX_W-1:0] index, input logic valid,
                                        input logic [LQ_IDX_W-1:0] oldest);
    return valid && oldest == LQ_IDX_W'(index);
  endfunction

  assign c1_oldest = c1_op_r == OP_MISS && !c1_removed_r && oldest_index(
      c1_req_idx_r, i_oldest_valid, i_oldest_idx
  ) && !oldest_kill;
  assign c2_oldest = (c2_op_r == OP_WBREAD && i_wbread_prio[c2_mshr_r]) || (c2_op_r == OP_MISS
      && !c2_removed_r && oldest_index(
      c2_req_idx_r, i_oldest_valid, i_oldest_idx
  ) && !oldest_kill);

  // C1 LOOKUP
  logic [ L1D_WAYS-1:0] c1_hit_ways;
  logic [WAY_IDX_W-1:0] c1_hit_way;
  logic [ L1D_WAYS-1:0] c1_open_ways;
  logic [ L1D_WAYS-1:0] c1_keep_ways;
  logic                 window_yield;

  // The LR window gives up its way when it is the only one the oldest load's
  // miss could take. Waiting for the window or for a fill would break the
  // oldest load's bound, and the eviction ends the window so the SC fails.
  assign window_yield = c1_valid_r && (c1_op_r == OP_MISS) && c1_oldest
      && ((i_mshr_lookup_reserved | window_ways) == '1);
  assign o_lookup_reserved = i_mshr_lookup_reserved | (window_yield ? '0 : window_ways)
      | c1_keep_ways;
  assign c1_open_ways = ~o_lookup_reserved;

  // LATE WINDOW YIELD
  // A miss that passes C1 as a younger load's and is the oldest in C2 would
  // find no victim. C1 keeps the window's way as a spare victim for it, and C2
  // takes the spare when the compare with the oldest pointer holds, so the
  // late pointer only drives a select and the victim fields come from flops.
  logic [ L1D_WAYS-1:0] c1_yield_ways;
  logic                 c1_yield_valid;
  logic [WAY_IDX_W-1:0] c1_yield_way;

  assign c1_yield_ways = window_ways & ~i_mshr_lookup_reserved & ~c1_keep_ways;
  assign c1_yield_valid = c1_valid_r && (c1_op_r == OP_MISS) && !window_yield
      && ((i_mshr_lookup_reserved | window_ways) == '1) && (|c1_yield_ways);

  always_comb begin
    c1_yield_way = '0;
    for (int way = 0; way < L1D_WAYS; way++) begin
      if (c1_yield_ways[way]) begin
        c1_yield_way = WAY_IDX_W'(way);
      end
    end
  end

  // OLDEST LOAD'S LINE KEPT FROM VICTIMS
  // The line that the oldest load waits for is no victim until its next pass.
  // The load queue names it from the cycle after the load became the oldest,
  // or the answer reached its entry. The present answers of the last four
  // cycles are kept here too, each for as long as its load is the oldest, to
  // cover the cycles until the load queue names the line. A load that becomes
  // the oldest with its answer on the way is covered like one that was the
  // oldest in C2. Every keep is the oldest load's, so all of them end in the
  // cycle of a flush that removes it.
  localparam int PRESENT_KEEP_CYCLES = 4;

  logic [PRESENT_KEEP_CYCLES-1:0]                present_valid_r;
  logic [PRESENT_KEEP_CYCLES-1:0][ LQ_IDX_W-1:0] present_idx_r;
  logic [PRESENT_KEEP_CYCLES-1:0][SET_IDX_W-1:0] present_set_r;
  logic [PRESENT_KEEP_CYCLES-1:0][WAY_IDX_W-1:0] present_way_r;
  logic                                          present_answer;

  logic [PRESENT_KEEP_CYCLES-2:0]                present_live;

  assign present_answer = c2_valid_r && c2_op_r == OP_MISS && c2_hit_r && !c2_removed;

  always_comb begin
    for (int answer = 0; answer < PRESENT_KEEP_CYCLES - 1; answer++) begin
      present_live[answer] = present_valid_r[answer] && !i_lq_kill[present_idx_r[answer]];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      present_valid_r <= '0;
    end else begin
      present_valid_r <= {present_live[PRESENT_KEEP_CYCLES-2:0], present_answer};
    end
  end

  always_ff @(posedge i_clk) begin
    present_idx_r <= {present_idx_r[PRESENT_KEEP_CYCLES-2:0], LQ_IDX_W'(c2_req_idx_r)};
    present_set_r <= {present_set_r[PRESENT_KEEP_CYCLES-2:0], c2_line_r[SET_IDX_W-1:0]};
    present_way_r <= {present_way_r[PRESENT_KEEP_CYCLES-2:0], c2_hit_way_r};
  end

  always_comb begin
    for (int way = 0; way < L1D_WAYS; way++) begin
      c1_keep_ways[way] = i_keep_valid && !oldest_kill
          && i_keep_line[SET_IDX_W-1:0] == c1_line_r[SET_IDX_W-1:0]
          && i_lookup_state[way] != MESI_I
          && i_tag_rd_tags[way] == i_keep_line[LINE_ADDR_W-1:SET_IDX_W];
    end
    for (int answer = 0; answer < PRESENT_KEEP_CYCLES; answer++) begin
      if (present_valid_r[answer] && !oldest_kill
          && present_set_r[answer] == c1_line_r[SET_IDX_W-1:0] && oldest_index(
              REQ_IDX_W'(present_idx_r[answer]), i_oldest_valid, i_oldest_idx
          )) begin
        c1_keep_ways[present_way_r[answer]] = 1'b1;
      end
    end
  end

  always_comb begin
    c1_hit_way = '0;
    for (int way = 0; way < L1D_WAYS; way++) begin
      c1_hit_ways[way] = (i_lookup_state[way] != MESI_I)
          && (i_tag_rd_tags[way] == c1_line_r[LINE_ADDR_W-1:SET_IDX_W]);
      if (c1_hit_ways[way]) begin
        c1_hit_way = WAY_IDX_W'(way);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      c2_valid_r       <= 1'b0;
      c2_yield_valid_r <= 1'b0;
    end else begin
      c2_valid_r       <= c1_valid_r;
      c2_yield_valid_r <= c1_yield_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    c2_op_r             <= c1_op_r;
    c2_line_r           <= c1_line_r;
    c2_req_idx_r        <= c1_req_idx_r;
    c2_removed_r        <= c1_removed;
    c2_head_r           <= c1_head_r;
    c2_invalidate_r     <= c1_invalidate_r;
    c2_line_hits_r      <= i_mshr_lookup_lines;
    c2_mshr_r           <= c1_mshr_r;
    c2_way_r            <= c1_way_r;
    c2_fill_state_r     <= c1_fill_state_r;
    c2_fill_tag_write_r <= c1_fill_tag_write_r;
    c2_way_state_r      <= i_lookup_state[c1_way_r];
    c2_hit_r            <= |c1_hit_ways;
    c2_hit_way_r        <= c1_hit_way;
    c2_hit_state_r      <= i_lookup_state[c1_hit_way];
    c2_mshr_hit_r       <= i_mshr_lookup_hit;
    c2_mshr_hit_idx_r   <= i_mshr_lookup_mshr;
    c2_wb_match_r       <= i_mshr_lookup_wb_match;
    c2_victim_valid_r   <= i_victim_valid;
    c2_victim_way_r     <= i_victim_way;
    c2_victim_state_r   <= i_lookup_state[i_victim_way];
    c2_victim_tag_r     <= i_tag_rd_tags[i_victim_way];
    c2_way_spare_r      <= |(c1_open_ways & (c1_open_ways - 1'b1));
    c2_clean_valid_r    <= i_clean_valid;
    c2_clean_way_r      <= i_clean_way;
    c2_clean_state_r    <= i_lookup_state[i_clean_way];
    c2_clean_tag_r      <= i_tag_rd_tags[i_clean_way];
    c2_yield_clean_r    <= i_lookup_state[c1_yield_way] == MESI_E;
    c2_yield_way_r      <= c1_yield_way;
    c2_yield_state_r    <= i_lookup_state[c1_yield_way];
    c2_yield_tag_r      <= i_tag_rd_tags[c1_yield_way];
    if (c1_valid_r && c1_op_r == OP_CSB) begin
      c2_csb_data_r <= c1_csb_data_r;
      c2_csb_mask_r <= c1_csb_mask_r;
    end
  end

  // C2 DECISION
  logic           [ SET_IDX_W-1:0] c2_set;
  logic                            c2_miss;
  logic                            c2_csb;
  logic                            c2_fill;
  logic                            c2_wbread;
  logic                            c2_probe;
  logic                            c2_atom;
  logic                            atom_quick_valid;
  atom_status_e                    atom_quick_status;
  logic           [MSHR_IDX_W-1:0] atom_quick_mshr;
  logic                            atom_sc_fail;
  logic                            atom_run;
  logic                            atom_modify;
  logic                            probe_data_read;
  logic                            store_hit;
  logic                            store_write;
  logic                            fill_collision;
  logic           [ WAY_IDX_W-1:0] rd_way;
  logic                            wb_alloc_valid;
  logic                            tag_wr_valid;
  logic                            miss_resp_valid;
  miss_status_e                    miss_resp_status;
  logic           [MSHR_IDX_W-1:0] miss_resp_mshr;
  logic                            csb_resp_valid;
  csb_wr_status_e                  csb_resp_status;
  logic           [MSHR_IDX_W-1:0] csb_resp_mshr;

  // LINE'S DIRTY COPY NOT YET READ
  // Another MSHR's victim with this line, still in the data RAM. The oldest
  // load's miss reads it in C3 in place of that MSHR's deferred victim read.
  logic           [     MSHRS-1:0] unread_match;
  logic                            unread_valid;
  logic           [MSHR_IDX_W-1:0] unread_mshr;

  always_comb begin
    unread_match = c2_wb_match_r & i_wb_unread;
    unread_mshr  = '0;
    for (int mshr = 0; mshr < MSHRS; mshr++) begin
      if (unread_match[mshr]) begin
        unread_mshr = MSHR_IDX_W'(mshr);
      end
    end
  end

  assign unread_valid = |unread_match;

  // VICTIM AND CLEAN WAY
  // A spare from C1 means that no other way was open, so it replaces both.
  logic                  late_yield;
  logic                  victim_valid;
  logic  [WAY_IDX_W-1:0] victim_way;
  mesi_e                 victim_state;
  logic  [    TAG_W-1:0] victim_tag;
  logic                  clean_valid;
  logic  [WAY_IDX_W-1:0] clean_way;
  mesi_e                 clean_state;
  logic  [    TAG_W-1:0] clean_tag;

  assign late_yield   = c2_yield_valid_r && c2_oldest;
  assign victim_valid = c2_victim_valid_r || late_yield;
  assign victim_way   = c2_yield_valid_r ? c2_yield_way_r : c2_victim_way_r;
  assign victim_state = c2_yield_valid_r ? c2_yield_state_r : c2_victim_state_r;
  assign victim_tag   = c2_yield_valid_r ? c2_yield_tag_r : c2_victim_tag_r;
  assign clean_valid  = c2_clean_valid_r || (late_yield && c2_yield_clean_r);
  assign clean_way    = c2_yield_valid_r ? c2_yield_way_r : c2_clean_way_r;
  assign clean_state  = c2_yield_valid_r ? c2_yield_state_r : c2_clean_state_r;
  assign clean_tag    = c2_yield_valid_r ? c2_yield_tag_r : c2_clean_tag_r;

  assign c2_set    = c2_line_r[SET_IDX_W-1:0];
  assign c2_miss   = c2_valid_r && c2_op_r == OP_MISS;
  assign c2_csb    = c2_valid_r && c2_op_r == OP_CSB;
  assign c2_fill   = c2_valid_r && c2_op_r == OP_FILL;
  assign c2_wbread = c2_valid_r && c2_op_r == OP_WBREAD;
  assign c2_probe  = c2_valid_r && c2_op_r == OP_PROBE;
  assign c2_atom   = c2_valid_r && c2_op_r == OP_ATOM;

  mfl_l1d_decide #(
      .L1D_WAYS(L1D_WAYS),
      .MSHRS   (MSHRS)
  ) u_decide (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_miss              (c2_miss),
      .i_csb               (c2_csb),
      .i_fill              (c2_fill),
      .i_wbread            (c2_wbread),
      .i_probe             (c2_probe),
      .i_atom              (c2_atom),
      .i_atom_kind         (atom_kind),
      .i_resv_match        (resv_match),
      .i_atom_writing      (atom_writing),
      .i_line              (c2_line_r),
      .i_oldest            (c2_oldest),
      .i_invalidate        (c2_invalidate_r),
      .i_mshr              (c2_mshr_r),
      .i_way               (c2_way_r),
      .i_fill_state        (c2_fill_state_r),
      .i_fill_tag_write    (c2_fill_tag_write_r),
      .i_csb_mask          (c2_csb_mask_r),
      .i_hit               (c2_hit_r),
      .i_hit_way           (c2_hit_way_r),
      .i_hit_state         (c2_hit_state_r),
      .i_mshr_hit          (c2_mshr_hit_r),
      .i_mshr_hit_idx      (c2_mshr_hit_idx_r),
      .i_line_hits         (c2_line_hits_r),
      .i_victim_valid      (victim_valid),
      .i_victim_way        (victim_way),
      .i_victim_state      (victim_state),
      .i_victim_tag        (victim_tag),
      .i_way_spare         (c2_way_spare_r),
      .i_clean_valid       (clean_valid),
      .i_clean_way         (clean_way),
      .i_clean_state       (clean_state),
      .i_clean_tag         (clean_tag),
      .i_unread_valid      (unread_valid),
      .i_unread_mshr       (unread_mshr),
      .i_unread_way        (i_mshr_ways[unread_mshr]),
      .i_free_count        (i_free_count),
      .i_free_mshr         (i_free_mshr),
      .i_wb_free           (i_wb_free),
      .i_wb_spare          (i_wb_spare),
      .i_wbread_waiting    (i_wbread_waiting),
      .i_owed              (i_owed),
      .i_fill_wr_valid     (i_fill_wr_valid),
      .i_fill_wr_way       (i_fill_wr_way),
      .i_fill_wr_beat      (i_fill_wr_beat),
      .o_miss_resp_valid   (miss_resp_valid),
      .o_miss_resp_status  (miss_resp_status),
      .o_miss_resp_mshr    (miss_resp_mshr),
      .o_csb_resp_valid    (csb_resp_valid),
      .o_csb_resp_status   (csb_resp_status),
      .o_csb_resp_mshr     (csb_resp_mshr),
      .o_atom_resp_valid   (atom_quick_valid),
      .o_atom_resp_status  (atom_quick_status),
      .o_atom_resp_mshr    (atom_quick_mshr),
      .o_atom_sc_fail      (atom_sc_fail),
      .o_atom_run          (atom_run),
      .o_atom_modify       (atom_modify),
      .o_store_hit         (store_hit),
      .o_fill_collision    (fill_collision),
      .o_store_write       (store_write),
      .o_alloc_valid       (o_alloc_valid),
      .o_alloc_opcode      (o_alloc_opcode),
      .o_alloc_way         (o_alloc_way),
      .o_evict_dirty       (o_evict_dirty),
      .o_evict_line        (o_evict_line),
      .o_promote_valid     (o_promote_valid),
      .o_wb_alloc_valid    (wb_alloc_valid),
      .o_wb_alloc_mshr     (o_wb_alloc_mshr),
      .o_wb_alloc_line     (o_wb_alloc_line),
      .o_rd_way            (rd_way),
      .o_probe_data_read   (probe_data_read),
      .o_probe_lost_valid  (o_probe_lost_valid),
      .o_state_wr_valid    (o_state_wr_valid),
      .o_state_wr_way      (o_state_wr_way),
      .o_state_wr_state    (o_state_wr_state),
      .o_touch_valid       (o_touch_valid),
      .o_touch_way         (o_touch_way),
      .o_tag_wr_valid      (tag_wr_valid),
      .o_line_event_valid  (o_line_event_valid),
      .o_line_event_line   (o_line_event_line),
      .o_line_event_invalid(o_line_event_invalid)
  );

  // C2 TO C3 AND C4
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      c3_rd_valid_r       <= 1'b0;
      c3_probe_r          <= 1'b0;
      c4_wb_valid_r       <= 1'b0;
      c4_probe_valid_r    <= 1'b0;
      o_miss_resp_valid   <= 1'b0;
      o_csb_wr_resp_valid <= 1'b0;
    end else begin
      c3_rd_valid_r       <= wb_alloc_valid || probe_data_read || atom_run;
      c3_probe_r          <= probe_data_read;
      c4_wb_valid_r       <= c3_rd_valid_r && !c3_probe_r && !c3_atom;
      c4_probe_valid_r    <= c3_rd_valid_r && c3_probe_r;
      o_miss_resp_valid   <= miss_resp_valid;
      o_csb_wr_resp_valid <= csb_resp_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    c3_rd_way_r          <= rd_way;
    c3_rd_set_r          <= c2_set;
    c3_rd_buffer_r       <= i_wb_free_buffer;
    c3_probe_entry_r     <= PROBE_IDX_W'(c2_req_idx_r);
    c4_wb_buffer_r       <= c3_rd_buffer_r;
    c4_probe_entry_r     <= c3_probe_entry_r;
    o_miss_resp_idx      <= LQ_IDX_W'(c2_req_idx_r);
    o_miss_resp_removed  <= c2_removed;
    o_miss_resp_status   <= miss_resp_status;
    o_miss_resp_mshr     <= miss_resp_mshr;
    o_csb_wr_resp_entry  <= CSB_IDX_W'(c2_req_idx_r);
    o_csb_wr_resp_status <= csb_resp_status;
    o_csb_wr_resp_mshr   <= csb_resp_mshr;
  end

  // STORES REFUSED FOR A FILL BEAT
  // Such a store holds back read requests whose fill would use its way until it
  // is answered otherwise. The reads of the oldest load's MSHRs are not held,
  // and the store waits in C0 instead until their grants have written that
  // way (i_spared_ways). Only grants requested before its refusal can then
  // meet it, so it is refused at most twice per request then outstanding. The
  // hold relies on the store buffer sending a refused entry again.
  logic [CSB_ENTRIES-1:0]                starved_r;
  logic [CSB_ENTRIES-1:0][WAY_IDX_W-1:0] starved_way_r;
  logic [  CSB_IDX_W-1:0]                c2_csb_entry;

  assign c2_csb_entry = CSB_IDX_W'(c2_req_idx_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      starved_r <= '0;
    end else if (c2_csb) begin
      starved_r[c2_csb_entry] <= store_hit && fill_collision;
    end
  end

  always_ff @(posedge i_clk) begin
    if (c2_csb) begin
      starved_way_r[c2_csb_entry] <= c2_hit_way_r;
    end
  end

  // The way decode of each entry comes from flops, so the entry index on the
  // store buffer port drives only the last select of spare_wait.
  always_comb begin
    for (int entry = 0; entry < CSB_ENTRIES; entry++) begin
      spare_wait[entry] = 1'b0;
      for (int way = 0; way < L1D_WAYS; way++) begin
        if (starved_r[entry] && starved_way_r[entry] == WAY_IDX_W'(way) && i_spared_ways[way]) begin
          spare_wait[entry] = 1'b1;
        end
      end
    end
  end

  always_comb begin
    o_send_hold_ways = '0;
    for (int entry = 0; entry < CSB_ENTRIES; entry++) begin
      if (starved_r[entry]) begin
        o_send_hold_ways[starved_way_r[entry]] = 1'b1;
      end
    end
  end

  // ATOMIC STAGES AND RESERVATION
  mfl_l1d_atom #(
      .L1D_WAYS(L1D_WAYS),
      .MSHRS   (MSHRS)
  ) u_atom (
      .i_clk                (i_clk),
      .i_rst_n              (i_rst_n),
      .i_accept             (pick_atom),
      .i_atom_req_kind      (i_atom_req_kind),
      .i_atom_req_bank      (i_atom_req_dword[BANK_IDX_W-1:0]),
      .i_atom_req_set       (atom_set),
      .i_atom_req_mask      (i_atom_req_mask),
      .i_atom_req_func      (i_atom_req_func),
      .i_atom_req_data      (i_atom_req_data),
      .o_busy               (atom_busy),
      .o_kind               (atom_kind),
      .o_hold               (atom_hold),
      .o_set                (atom_held_set),
      .i_c1_set             (c1_line_r[SET_IDX_W-1:0]),
      .o_window_ways        (window_ways),
      .i_c2_atom            (c2_atom),
      .i_c2_probe           (c2_probe),
      .i_c2_line            (c2_line_r),
      .i_c2_hit_way         (c2_hit_way_r),
      .o_resv_match         (resv_match),
      .i_run                (atom_run),
      .i_modify             (atom_modify),
      .i_quick_valid        (atom_quick_valid),
      .i_quick_status       (atom_quick_status),
      .i_quick_mshr         (atom_quick_mshr),
      .i_sc_fail            (atom_sc_fail),
      .o_c3_atom            (c3_atom),
      .i_rd_data            (i_ctrl_rd_data),
      .i_fill_wr_valid      (i_fill_wr_valid),
      .i_fill_wr_way        (i_fill_wr_way),
      .i_fill_wr_beat       (i_fill_wr_beat),
      .o_writing            (atom_writing),
      .o_wr_way             (atom_wr_way),
      .o_wr_set             (atom_wr_set),
      .o_wr_data            (atom_wr_data),
      .o_wr_mask            (atom_wr_mask),
      .o_atom_perform       (o_atom_perform),
      .i_atom_cancel        (i_atom_cancel),
      .o_atom_resp_valid    (o_atom_resp_valid),
      .o_atom_resp_status   (o_atom_resp_status),
      .o_atom_resp_mshr     (o_atom_resp_mshr),
      .o_atom_resp_data     (o_atom_resp_data),
      .o_atom_resp_sc_fail  (o_atom_resp_sc_fail),
      .i_atom_resv_clear    (i_atom_resv_clear),
      .i_probe_match_waiting(i_probe_match_waiting),
      .i_line_event_valid   (o_line_event_valid),
      .i_line_event_line    (o_line_event_line),
      .o_resv_valid         (resv_valid),
      .o_resv_line          (resv_line),
      .o_resv_way           (resv_way),
      .o_resv_clear         (resv_clear),
      .o_window_open        (window_open)
  );

  // DATA RAM WRITE PORT
  // A store refused for an atomic write sees the same answer as for a fill
  // beat and is sent again.
  always_comb begin
    o_store_write   = store_write || atom_writing;
    o_store_wr_way  = c2_hit_way_r;
    o_store_wr_set  = c2_set;
    o_store_wr_data = c2_csb_data_r;
    o_store_wr_mask = c2_csb_mask_r;
    if (atom_writing) begin
      o_store_wr_way  = atom_wr_way;
      o_store_wr_set  = atom_wr_set;
      o_store_wr_data = atom_wr_data;
      o_store_wr_mask = atom_wr_mask;
    end
  end

  assign o_modify_valid      = atom_writing;
  assign o_modify_set        = atom_wr_set;
  assign o_modify_way        = atom_wr_way;
  assign o_resv_hold_valid   = window_open;
  assign o_resv_hold_line    = resv_line;
  assign o_probe_match_line  = c2_line_r;

  // OUTPUTS
  assign o_fill_req_accept   = pick_fill;
  assign o_wbread_req_accept = pick_wbread;
  assign o_probe_req_accept  = pick_probe;
  assign o_tag_rd_valid      = pick_any;
  assign o_tag_rd_set        = pick_set;
  assign o_lookup_line       = c1_line_r;
  assign o_c2_miss           = c2_miss;
  assign o_c2_csb            = c2_csb;
  assign o_c2_fill           = c2_fill;
  assign o_c2_wbread         = c2_wbread;
  assign o_c2_probe          = c2_probe;
  assign o_c2_atom           = c2_atom;
  assign o_c2_line           = c2_line_r;
  assign o_c2_req_idx        = c2_req_idx_r;
  assign o_c2_oldest         = c2_oldest;
  assign o_c2_head           = c2_head_r;
  assign o_c2_mshr           = c2_mshr_r;
  assign o_c2_way            = c2_way_r;
  assign o_c2_mshr_hit_idx   = c2_mshr_hit_idx_r;
  assign o_c2_wb_match       = c2_wb_match_r;
  assign o_c2_line_hits      = c2_line_hits_r;
  assign o_wb_alloc_valid    = wb_alloc_valid;
  assign o_probe_data_read   = probe_data_read;
  assign o_tag_wr_valid      = tag_wr_valid;
  assign o_c3_rd_valid       = c3_rd_valid_r;
  assign o_c3_rd_way         = c3_rd_way_r;
  assign o_c3_rd_set         = c3_rd_set_r;
  assign o_c4_wb_valid       = c4_wb_valid_r;
  assign o_c4_wb_buffer      = c4_wb_buffer_r;
  assign o_c4_probe_valid    = c4_probe_valid_r;
  assign o_c4_probe_entry    = c4_probe_entry_r;

  // ASSERTIONS
  one_answer_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(o_miss_resp_valid && o_csb_wr_resp_valid));
  miss_ready_valid_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_miss_req_ready |-> i_miss_req_valid);
  csb_ready_valid_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_csb_wr_ready |-> i_csb_wr_valid);
  pipe_sets_apart_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      c1_valid_r && c2_valid_r |-> c1_line_r[SET_IDX_W-1:0] != c2_set);
  tag_write_invalid_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      tag_wr_valid |-> c2_way_state_r == MESI_I);
  fill_way_reserved_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      c2_fill && !c2_fill_tag_write_r |-> c2_way_state_r == MESI_S);
  // A flush withdraws a request that is not yet accepted
  atom_req_hold_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_atom_req_valid && !o_atom_req_ready && !i_atom_cancel |=> i_atom_req_valid && $stable(
      {i_atom_req_kind, i_atom_req_dword, i_atom_req_mask, i_atom_req_func, i_atom_req_data}
  ));
  atom_req_kind_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_atom_req_valid |-> i_atom_req_kind inside {UOP_LR, UOP_SC, UOP_AMO});
  // The reservation's line stays unique in the array: every lookup of its set
  // finds its tag and a unique state in its way, and every state write to
  // that way keeps it unique or clears the reservation.
  resv_line_unique_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      resv_valid && c1_valid_r && c1_line_r[SET_IDX_W-1:0] == resv_line[SET_IDX_W-1:0]
      |-> i_lookup_state[resv_way] inside {MESI_E, MESI_M}
      && i_tag_rd_tags[resv_way] == resv_line[LINE_ADDR_W-1:SET_IDX_W]);
  resv_state_write_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      resv_valid && o_state_wr_valid && c2_set == resv_line[SET_IDX_W-1:0]
      && o_state_wr_way == resv_way |-> o_state_wr_state inside {MESI_E, MESI_M} || resv_clear);
  resv_tag_write_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      resv_valid && tag_wr_valid && c2_set == resv_line[SET_IDX_W-1:0]
      |-> c2_way_r != resv_way);
  window_keeps_line_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      window_open && o_line_event_valid && o_line_event_line == resv_line |-> c2_miss && c2_oldest);
  sc_success_reserved_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      c2_atom && atom_kind == UOP_SC && resv_match |-> c2_hit_r && c2_hit_way_r == resv_way);
  atom_write_port_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(store_write && atom_writing));
  oldest_first_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_miss_req_valid && i_miss_req_oldest && !o_miss_req_ready
      |-> !(pick_any && pick_set == miss_set) || (pick_wbread && i_wbread_req_prio));
  prio_wbread_first_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      wbread_go && i_wbread_req_prio |-> pick_wbread && !o_miss_req_ready);
  fill_behind_front_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fill_go && !pick_fill |-> front_go);
  front_beats_reserved_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_front_fill_beats |-> i_front_fill_valid);
  front_fill_set_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_front_fill_valid && pick_any && pick_set == i_front_fill_set
      |-> pick_fill || pick_oldest || (pick_wbread && i_wbread_req_prio)
      || (pick_probe && !probe_reserved));
  late_yield_alone_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      c2_yield_valid_r |-> !c2_victim_valid_r && !c2_clean_valid_r);
  oldest_kill_is_own_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) oldest_index(
      c2_req_idx_r, i_oldest_valid, i_oldest_idx
  ) |-> oldest_kill == c2_kill);
  c1_oldest_not_removed_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) c1_oldest |-> !c1_kill);
  c2_oldest_not_removed_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) c2_miss && c2_oldest |-> !c2_kill);
  keeps_end_with_oldest_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) oldest_kill |-> c1_keep_ways == '0);
  spared_way_store_waits_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pick_csb |-> !spare_wait[i_csb_wr_entry]);
  probe_not_granted_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      c2_probe |-> (c2_line_hits_r & i_owed) == '0);

endmodule
