// L1 data cache: load data read grant and the parts of the controller around its pipeline.
module mfl_l1d
  import mfl_pkg::*;
#(
    parameter  int LOAD_PIPES  = BUILD_CFG.load_pipes,
    parameter  int LQ_ENTRIES  = BUILD_CFG.lq_entries,
    parameter  int L1D_WAYS    = BUILD_CFG.l1d_ways,
    parameter  int MSHRS       = BUILD_CFG.mshrs,
    parameter  int WB_BUFFERS  = BUILD_CFG.wb_buffers,
    parameter  int CSB_ENTRIES = BUILD_CFG.csb_entries,
    parameter  int ROB_ID_W    = ROB_ID_W_DEFAULT,
    localparam int LQ_IDX_W    = $clog2(LQ_ENTRIES),
    localparam int LQ_PTR_W    = LQ_IDX_W + 1,
    localparam int MSHR_IDX_W  = $clog2(MSHRS),
    localparam int WAY_IDX_W   = $clog2(L1D_WAYS),
    localparam int CSB_IDX_W   = $clog2(CSB_ENTRIES),
    localparam int L2_SOURCE_W = (MSHRS > WB_BUFFERS) ? $clog2(MSHRS) : $clog2(WB_BUFFERS)
) (
    input logic i_clk,
    input logic i_rst_n,

    // LOAD TAG PORTS
    input  logic [LOAD_PIPES-1:0]                           i_tag_rd_valid,
    input  logic [LOAD_PIPES-1:0][SET_IDX_W-1:0]            i_tag_rd_set,
    output logic [LOAD_PIPES-1:0][ L1D_WAYS-1:0][TAG_W-1:0] o_tag_rd_tags,
    output logic [LOAD_PIPES-1:0][ L1D_WAYS-1:0]            o_tag_rd_way_valid,

    // LOAD DATA PORTS
    input  logic [LOAD_PIPES-1:0]                 i_data_rd_valid,
    input  logic [LOAD_PIPES-1:0][ WAY_IDX_W-1:0] i_data_rd_way,
    input  logic [LOAD_PIPES-1:0][ SET_IDX_W-1:0] i_data_rd_set,
    input  logic [LOAD_PIPES-1:0][BANK_IDX_W-1:0] i_data_rd_bank,
    input  logic [LOAD_PIPES-1:0][  LQ_PTR_W-1:0] i_data_rd_lq_ptr,
    output logic [LOAD_PIPES-1:0]                 o_data_rd_grant,
    output logic [LOAD_PIPES-1:0][      XLEN-1:0] o_data_rd_data,

    // MISS REQUESTS
    input  logic                           i_miss_req_valid,
    output logic                           o_miss_req_ready,
    input  logic         [   LQ_IDX_W-1:0] i_miss_req_idx,
    input  logic         [LINE_ADDR_W-1:0] i_miss_req_line,
    input  logic                           i_miss_req_oldest,
    output logic                           o_miss_resp_valid,
    output logic         [   LQ_IDX_W-1:0] o_miss_resp_idx,
    output miss_status_e                   o_miss_resp_status,
    output logic         [ MSHR_IDX_W-1:0] o_miss_resp_mshr,
    output logic         [      MSHRS-1:0] o_mshr_busy,
    input  logic         [ LQ_ENTRIES-1:0] i_lq_kill,
    input  logic                           i_flush_valid,
    input  logic         [   ROB_ID_W-1:0] i_flush_rob_id,
    input  logic                           i_oldest_valid,
    input  logic         [   LQ_PTR_W-1:0] i_oldest_lq_ptr,
    input  logic         [   ROB_ID_W-1:0] i_oldest_rob_id,
    input  logic                           i_oldest_wait_valid,
    input  logic         [LINE_ADDR_W-1:0] i_oldest_wait_line,
    input  logic                           i_oldest_wait_asleep,
    input  logic         [ MSHR_IDX_W-1:0] i_oldest_wait_mshr,

    // LINE EVENTS
    output logic                   o_line_event_valid,
    output logic [LINE_ADDR_W-1:0] o_line_event_line,
    output logic                   o_line_event_invalid,

    // STORE BUFFER WRITES
    input  logic                             i_csb_wr_valid,
    input  logic                             i_csb_wr_head,
    output logic                             o_csb_wr_ready,
    input  logic           [  CSB_IDX_W-1:0] i_csb_wr_entry,
    input  logic           [LINE_ADDR_W-1:0] i_csb_wr_line,
    input  logic           [     LINE_W-1:0] i_csb_wr_data,
    input  logic           [ LINE_BYTES-1:0] i_csb_wr_mask,
    output logic                             o_csb_wr_resp_valid,
    output logic           [  CSB_IDX_W-1:0] o_csb_wr_resp_entry,
    output csb_wr_status_e                   o_csb_wr_resp_status,
    output logic           [ MSHR_IDX_W-1:0] o_csb_wr_resp_mshr,

    // ATOMICS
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

    // L2 CHANNEL A
    output logic                      o_l2a_valid,
    input  logic                      i_l2a_ready,
    output l2a_op_e                   o_l2a_opcode,
    output logic    [LINE_ADDR_W-1:0] o_l2a_addr,
    output logic    [L2_SOURCE_W-1:0] o_l2a_source,

    // L2 CHANNEL B
    input  logic                      i_l2b_valid,
    output logic                      o_l2b_ready,
    input  l2b_op_e                   i_l2b_opcode,
    input  logic    [LINE_ADDR_W-1:0] i_l2b_addr,

    // L2 CHANNEL C
    output logic                      o_l2c_valid,
    input  logic                      i_l2c_ready,
    output l2c_op_e                   o_l2c_opcode,
    output logic    [LINE_ADDR_W-1:0] o_l2c_addr,
    output logic    [L2_SOURCE_W-1:0] o_l2c_source,
    output logic                      o_l2c_beat,
    output logic    [     BEAT_W-1:0] o_l2c_data,

    // L2 CHANNEL D
    input logic                           i_l2d_valid,
    input l2d_op_e                        i_l2d_opcode,
    input grant_param_e                   i_l2d_param,
    input logic         [L2_SOURCE_W-1:0] i_l2d_source,
    input logic                           i_l2d_beat,
    input logic         [     BEAT_W-1:0] i_l2d_data,

    // L2 CHANNEL E
    output logic                   o_l2e_valid,
    output logic [LINE_ADDR_W-1:0] o_l2e_addr,
    output logic [L2_SOURCE_W-1:0] o_l2e_source
);

  localparam int MSHR_CNT_W = $clog2(MSHRS + 1);
  localparam int WB_IDX_W = (WB_BUFFERS > 1) ? $clog2(WB_BUFFERS) : 1;
  localparam int PROBE_ENTRIES = 4;
  localparam int PROBE_IDX_W = $clog2(PROBE_ENTRIES);
  localparam int REQ_IDX_W = (LQ_IDX_W > CSB_IDX_W) ? LQ_IDX_W : CSB_IDX_W;

  // INTERNAL CONNECTIONS
  logic                                       mshr_lookup_hit;
  logic    [ MSHR_IDX_W-1:0]                  mshr_lookup_mshr;
  logic    [   L1D_WAYS-1:0]                  mshr_lookup_reserved;
  logic    [      MSHRS-1:0]                  mshr_lookup_wb_match;
  logic    [      MSHRS-1:0]                  wb_unread;
  logic    [      MSHRS-1:0][  WAY_IDX_W-1:0] mshr_ways;
  logic    [      MSHRS-1:0]                  mshr_lookup_lines;
  logic    [      MSHRS-1:0]                  mshr_grant;
  logic    [      MSHRS-1:0][LINE_ADDR_W-1:0] mshr_lines;
  logic    [      MSHRS-1:0]                  mshr_owed;
  logic    [      MSHRS-1:0]                  wb_unsent;
  logic    [      MSHRS-1:0]                  wb_sent;
  logic                                       probe_req_valid;
  logic    [LINE_ADDR_W-1:0]                  probe_req_line;
  logic                                       probe_req_invalidate;
  logic    [PROBE_IDX_W-1:0]                  probe_req_entry;
  logic                                       wbc_want;
  logic                                       wbc_front;
  logic                                       front_fill_valid;
  logic                                       front_fill_beats;
  logic    [  SET_IDX_W-1:0]                  front_fill_set;
  logic                                       sleep_valid;
  logic    [ MSHR_IDX_W-1:0]                  sleep_mshr;
  logic                                       wbc_start_ok;
  logic                                       wbc_valid;
  logic                                       wbc_ready;
  logic    [LINE_ADDR_W-1:0]                  wbc_addr;
  logic    [L2_SOURCE_W-1:0]                  wbc_source;
  logic                                       wbc_beat;
  logic    [     BEAT_W-1:0]                  wbc_data;
  logic    [ MSHR_CNT_W-1:0]                  mshr_free_count;
  logic    [ MSHR_IDX_W-1:0]                  mshr_free_mshr;
  logic                                       wb_free;
  logic                                       wb_spare;
  logic    [   WB_IDX_W-1:0]                  wb_free_buffer;
  logic                                       wbread_waiting;
  logic                                       fill_req_valid;
  logic    [ MSHR_IDX_W-1:0]                  fill_req_mshr;
  logic    [LINE_ADDR_W-1:0]                  fill_req_line;
  logic    [  WAY_IDX_W-1:0]                  fill_req_way;
  mesi_e                                      fill_req_state;
  logic                                       fill_req_tag_write;
  logic                                       wbread_req_valid;
  logic    [ MSHR_IDX_W-1:0]                  wbread_req_mshr;
  logic                                       wbread_req_prio;
  logic    [      MSHRS-1:0]                  wbread_prio;
  logic    [LINE_ADDR_W-1:0]                  wbread_req_line;
  logic    [  WAY_IDX_W-1:0]                  wbread_req_way;
  logic                                       fill_wr_valid;
  logic    [  WAY_IDX_W-1:0]                  fill_wr_way;
  logic    [  SET_IDX_W-1:0]                  fill_wr_set;
  logic                                       fill_wr_beat;
  logic    [     BEAT_W-1:0]                  fill_wr_data;
  logic    [   L1D_WAYS-1:0][      TAG_W-1:0] ctrl_tags;
  logic    [     LINE_W-1:0]                  ctrl_rd_data;
  mesi_e   [   L1D_WAYS-1:0]                  lookup_state;
  logic                                       victim_valid;
  logic    [  WAY_IDX_W-1:0]                  victim_way;
  logic                                       clean_valid;
  logic    [  WAY_IDX_W-1:0]                  clean_way;
  logic                                       ctrl_tag_rd_valid;
  logic    [  SET_IDX_W-1:0]                  ctrl_tag_rd_set;
  logic    [LINE_ADDR_W-1:0]                  c1_line;
  logic                                       fill_req_accept;
  logic                                       wbread_req_accept;
  logic                                       probe_req_accept;
  logic                                       resv_hold_valid;
  logic    [LINE_ADDR_W-1:0]                  resv_hold_line;
  logic    [LINE_ADDR_W-1:0]                  probe_match_line;
  logic                                       probe_match_waiting;
  logic                                       miss_resp_removed;
  logic    [   L1D_WAYS-1:0]                  lookup_reserved;
  logic                                       c2_atom;
  logic    [  WAY_IDX_W-1:0]                  store_wr_way;
  logic    [  SET_IDX_W-1:0]                  store_wr_set;
  logic    [     LINE_W-1:0]                  store_wr_data;
  logic    [ LINE_BYTES-1:0]                  store_wr_mask;
  logic                                       modify_valid;
  logic    [  SET_IDX_W-1:0]                  modify_set;
  logic    [  WAY_IDX_W-1:0]                  modify_way;
  logic                                       c2_miss;
  logic                                       c2_csb;
  logic                                       c2_fill;
  logic                                       c2_wbread;
  logic                                       c2_probe;
  logic    [LINE_ADDR_W-1:0]                  c2_line;
  logic    [  SET_IDX_W-1:0]                  c2_set;
  logic    [  REQ_IDX_W-1:0]                  c2_req_idx;
  logic    [  CSB_IDX_W-1:0]                  c2_csb_entry;
  logic                                       c2_oldest;
  logic                                       c2_head;
  logic    [ MSHR_IDX_W-1:0]                  c2_mshr;
  logic    [  WAY_IDX_W-1:0]                  c2_way;
  logic    [ MSHR_IDX_W-1:0]                  c2_mshr_hit_idx;
  logic    [      MSHRS-1:0]                  c2_wb_match;
  logic    [      MSHRS-1:0]                  c2_line_hits;
  logic                                       store_write;
  logic                                       alloc_valid;
  l2a_op_e                                    alloc_opcode;
  logic    [  WAY_IDX_W-1:0]                  alloc_way;
  logic                                       evict_dirty;
  logic    [LINE_ADDR_W-1:0]                  evict_line;
  logic                                       promote_valid;
  logic                                       wb_alloc_valid;
  logic    [ MSHR_IDX_W-1:0]                  wb_alloc_mshr;
  logic    [LINE_ADDR_W-1:0]                  wb_alloc_line;
  logic                                       probe_data_read;
  logic                                       probe_lost_valid;
  logic                                       state_wr_valid;
  logic    [  WAY_IDX_W-1:0]                  state_wr_way;
  mesi_e                                      state_wr_state;
  logic                                       touch_valid;
  logic    [  WAY_IDX_W-1:0]                  touch_way;
  logic                                       tag_wr_valid;
  logic    [   L1D_WAYS-1:0]                  send_hold_ways;
  logic    [   L1D_WAYS-1:0]                  spared_ways;
  logic                                       c3_rd_valid;
  logic    [  WAY_IDX_W-1:0]                  c3_rd_way;
  logic    [  SET_IDX_W-1:0]                  c3_rd_set;
  logic                                       c4_wb_valid;
  logic    [   WB_IDX_W-1:0]                  c4_wb_buffer;
  logic                                       c4_probe_valid;
  logic    [PROBE_IDX_W-1:0]                  c4_probe_entry;

  // LOAD DATA READ GRANT
  // Kept to a few gates after the way, bank and set inputs because the load
  // pipe drives them late in E2. The controller read comes from a flop.
  logic    [ LOAD_PIPES-1:0]                  load_lead;

  function automatic logic lq_older(input logic [LQ_PTR_W-1:0] first,
                                    input logic [LQ_PTR_W-1:0] second);
    if (first[LQ_PTR_W-1] == second[LQ_PTR_W-1]) begin
      return first[LQ_IDX_W-1:0] < second[LQ_IDX_W-1:0];
    end
    return first[LQ_IDX_W-1:0] > second[LQ_IDX_W-1:0];
  endfunction

  always_comb begin
    for (int pipe = 0; pipe < LOAD_PIPES; pipe++) begin
      logic same_ram;
      logic older_other_set;
      logic ctrl_block;
      load_lead[pipe] = i_data_rd_valid[pipe];
      older_other_set = 1'b0;
      for (int other = 0; other < LOAD_PIPES; other++) begin
        same_ram = (other != pipe) && i_data_rd_valid[other]
            && (i_data_rd_way[other] == i_data_rd_way[pipe])
            && (i_data_rd_bank[other] == i_data_rd_bank[pipe])
            && lq_older(i_data_rd_lq_ptr[other], i_data_rd_lq_ptr[pipe]);
        if (same_ram) begin
          load_lead[pipe] = 1'b0;
          if (i_data_rd_set[other] != i_data_rd_set[pipe]) begin
            older_other_set = 1'b1;
          end
        end
      end
      ctrl_block = c3_rd_valid && (c3_rd_way == i_data_rd_way[pipe]);
      o_data_rd_grant[pipe] = i_data_rd_valid[pipe] && !ctrl_block && !older_other_set;
    end
  end

  // OLDEST LOAD'S KILL
  // Every privilege of the oldest load ends in the cycle of a flush that
  // removes it. Its kill bit is compared here from the ROB id that the load
  // queue registers with the oldest pointer, rather than taken from the kill
  // vector, which arrives late. The load was open and not removed in the
  // cycle before, so it is still in the queue with that ROB id.
  logic oldest_kill;

  function automatic logic rob_same_or_younger(input logic [ROB_ID_W-1:0] id,
                                               input logic [ROB_ID_W-1:0] flush_id);
    if (id[ROB_ID_W-1] == flush_id[ROB_ID_W-1]) return id[ROB_ID_W-2:0] >= flush_id[ROB_ID_W-2:0];
    return id[ROB_ID_W-2:0] < flush_id[ROB_ID_W-2:0];
  endfunction

  assign oldest_kill = i_oldest_valid && i_flush_valid && rob_same_or_younger(
      i_oldest_rob_id, i_flush_rob_id
  );

  // CONTROLLER PIPELINE
  mfl_l1d_ctrl #(
      .LQ_ENTRIES   (LQ_ENTRIES),
      .L1D_WAYS     (L1D_WAYS),
      .MSHRS        (MSHRS),
      .WB_BUFFERS   (WB_BUFFERS),
      .CSB_ENTRIES  (CSB_ENTRIES),
      .PROBE_ENTRIES(PROBE_ENTRIES)
  ) u_ctrl (
      .i_clk                 (i_clk),
      .i_rst_n               (i_rst_n),
      .i_fill_req_valid      (fill_req_valid),
      .i_fill_req_mshr       (fill_req_mshr),
      .i_fill_req_line       (fill_req_line),
      .i_fill_req_way        (fill_req_way),
      .i_fill_req_state      (fill_req_state),
      .i_fill_req_tag_write  (fill_req_tag_write),
      .o_fill_req_accept     (fill_req_accept),
      .i_front_fill_valid    (front_fill_valid),
      .i_front_fill_beats    (front_fill_beats),
      .i_front_fill_set      (front_fill_set),
      .i_wbread_req_valid    (wbread_req_valid),
      .i_wbread_req_mshr     (wbread_req_mshr),
      .i_wbread_req_prio     (wbread_req_prio),
      .i_wbread_prio         (wbread_prio),
      .i_wbread_req_line     (wbread_req_line),
      .i_wbread_req_way      (wbread_req_way),
      .o_wbread_req_accept   (wbread_req_accept),
      .i_miss_req_valid      (i_miss_req_valid),
      .o_miss_req_ready      (o_miss_req_ready),
      .i_miss_req_idx        (i_miss_req_idx),
      .i_miss_req_line       (i_miss_req_line),
      .i_miss_req_oldest     (i_miss_req_oldest),
      .i_lq_kill             (i_lq_kill),
      .i_oldest_valid        (i_oldest_valid),
      .i_oldest_idx          (i_oldest_lq_ptr[LQ_IDX_W-1:0]),
      .i_oldest_kill         (oldest_kill),
      .i_keep_valid          (i_oldest_wait_valid),
      .i_keep_line           (i_oldest_wait_line),
      .i_csb_wr_valid        (i_csb_wr_valid),
      .i_csb_wr_head         (i_csb_wr_head),
      .o_csb_wr_ready        (o_csb_wr_ready),
      .i_csb_wr_entry        (i_csb_wr_entry),
      .i_csb_wr_line         (i_csb_wr_line),
      .i_csb_wr_data         (i_csb_wr_data),
      .i_csb_wr_mask         (i_csb_wr_mask),
      .i_atom_req_valid      (i_atom_req_valid),
      .o_atom_req_ready      (o_atom_req_ready),
      .i_atom_req_kind       (i_atom_req_kind),
      .i_atom_req_dword      (i_atom_req_dword),
      .i_atom_req_mask       (i_atom_req_mask),
      .i_atom_req_func       (i_atom_req_func),
      .i_atom_req_data       (i_atom_req_data),
      .o_atom_resp_valid     (o_atom_resp_valid),
      .o_atom_resp_status    (o_atom_resp_status),
      .o_atom_resp_mshr      (o_atom_resp_mshr),
      .o_atom_resp_data      (o_atom_resp_data),
      .o_atom_resp_sc_fail   (o_atom_resp_sc_fail),
      .o_atom_perform        (o_atom_perform),
      .i_atom_cancel         (i_atom_cancel),
      .i_atom_resv_clear     (i_atom_resv_clear),
      .o_resv_hold_valid     (resv_hold_valid),
      .o_resv_hold_line      (resv_hold_line),
      .o_probe_match_line    (probe_match_line),
      .i_probe_match_waiting (probe_match_waiting),
      .i_probe_req_valid     (probe_req_valid),
      .i_probe_req_line      (probe_req_line),
      .i_probe_req_invalidate(probe_req_invalidate),
      .i_probe_req_entry     (probe_req_entry),
      .o_probe_req_accept    (probe_req_accept),
      .o_tag_rd_valid        (ctrl_tag_rd_valid),
      .o_tag_rd_set          (ctrl_tag_rd_set),
      .i_tag_rd_tags         (ctrl_tags),
      .o_lookup_line         (c1_line),
      .o_lookup_reserved     (lookup_reserved),
      .i_lookup_state        (lookup_state),
      .i_victim_valid        (victim_valid),
      .i_victim_way          (victim_way),
      .i_clean_valid         (clean_valid),
      .i_clean_way           (clean_way),
      .i_mshr_lookup_hit     (mshr_lookup_hit),
      .i_mshr_lookup_mshr    (mshr_lookup_mshr),
      .i_mshr_lookup_reserved(mshr_lookup_reserved),
      .i_mshr_lookup_wb_match(mshr_lookup_wb_match),
      .i_wb_unread           (wb_unread),
      .i_mshr_ways           (mshr_ways),
      .i_mshr_lookup_lines   (mshr_lookup_lines),
      .i_free_count          (mshr_free_count),
      .i_free_mshr           (mshr_free_mshr),
      .i_wb_free             (wb_free),
      .i_wb_spare            (wb_spare),
      .i_wb_free_buffer      (wb_free_buffer),
      .i_wbread_waiting      (wbread_waiting),
      .i_owed                (mshr_owed),
      .i_spared_ways         (spared_ways),
      .i_fill_wr_valid       (fill_wr_valid),
      .i_fill_wr_way         (fill_wr_way),
      .i_fill_wr_set         (fill_wr_set),
      .i_fill_wr_beat        (fill_wr_beat),
      .i_ctrl_rd_data        (ctrl_rd_data),
      .o_c2_miss             (c2_miss),
      .o_c2_csb              (c2_csb),
      .o_c2_fill             (c2_fill),
      .o_c2_wbread           (c2_wbread),
      .o_c2_probe            (c2_probe),
      .o_c2_atom             (c2_atom),
      .o_c2_line             (c2_line),
      .o_c2_req_idx          (c2_req_idx),
      .o_c2_oldest           (c2_oldest),
      .o_c2_head             (c2_head),
      .o_c2_mshr             (c2_mshr),
      .o_c2_way              (c2_way),
      .o_c2_mshr_hit_idx     (c2_mshr_hit_idx),
      .o_c2_wb_match         (c2_wb_match),
      .o_c2_line_hits        (c2_line_hits),
      .o_store_write         (store_write),
      .o_store_wr_way        (store_wr_way),
      .o_store_wr_set        (store_wr_set),
      .o_store_wr_data       (store_wr_data),
      .o_store_wr_mask       (store_wr_mask),
      .o_modify_valid        (modify_valid),
      .o_modify_set          (modify_set),
      .o_modify_way          (modify_way),
      .o_alloc_valid         (alloc_valid),
      .o_alloc_opcode        (alloc_opcode),
      .o_alloc_way           (alloc_way),
      .o_evict_dirty         (evict_dirty),
      .o_evict_line          (evict_line),
      .o_promote_valid       (promote_valid),
      .o_wb_alloc_valid      (wb_alloc_valid),
      .o_wb_alloc_mshr       (wb_alloc_mshr),
      .o_wb_alloc_line       (wb_alloc_line),
      .o_probe_data_read     (probe_data_read),
      .o_probe_lost_valid    (probe_lost_valid),
      .o_state_wr_valid      (state_wr_valid),
      .o_state_wr_way        (state_wr_way),
      .o_state_wr_state      (state_wr_state),
      .o_touch_valid         (touch_valid),
      .o_touch_way           (touch_way),
      .o_tag_wr_valid        (tag_wr_valid),
      .o_send_hold_ways      (send_hold_ways),
      .o_c3_rd_valid         (c3_rd_valid),
      .o_c3_rd_way           (c3_rd_way),
      .o_c3_rd_set           (c3_rd_set),
      .o_c4_wb_valid         (c4_wb_valid),
      .o_c4_wb_buffer        (c4_wb_buffer),
      .o_c4_probe_valid      (c4_probe_valid),
      .o_c4_probe_entry      (c4_probe_entry),
      .o_miss_resp_valid     (o_miss_resp_valid),
      .o_miss_resp_idx       (o_miss_resp_idx),
      .o_miss_resp_status    (o_miss_resp_status),
      .o_miss_resp_mshr      (o_miss_resp_mshr),
      .o_miss_resp_removed   (miss_resp_removed),
      .o_csb_wr_resp_valid   (o_csb_wr_resp_valid),
      .o_csb_wr_resp_entry   (o_csb_wr_resp_entry),
      .o_csb_wr_resp_status  (o_csb_wr_resp_status),
      .o_csb_wr_resp_mshr    (o_csb_wr_resp_mshr),
      .o_line_event_valid    (o_line_event_valid),
      .o_line_event_line     (o_line_event_line),
      .o_line_event_invalid  (o_line_event_invalid)
  );

  assign c2_set       = c2_line[SET_IDX_W-1:0];
  assign c2_csb_entry = CSB_IDX_W'(c2_req_idx);

  // PROBE WAIT BOUND
  // Cycles a probe has waited for B ready while C was ready, for the bound
  // check at the end. A probe to the reserved line adds one LR window.
  localparam int PROBE_WAIT_LIMIT = 64 + LR_WINDOW_CYCLES;
  localparam int PROBE_WAIT_W = $clog2(PROBE_WAIT_LIMIT + 2);
  logic [PROBE_WAIT_W-1:0] probe_wait_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_l2b_valid || o_l2b_ready) begin
      probe_wait_r <= '0;
    end else if (i_l2c_ready && probe_wait_r != '1) begin
      probe_wait_r <= probe_wait_r + 1'b1;
    end
  end

  // STATE, PLRU AND VICTIM CHOICE
  logic [LOAD_PIPES-1:0] load_touch_valid;
  assign load_touch_valid = o_data_rd_grant;

  mfl_l1d_state #(
      .LOAD_PIPES(LOAD_PIPES),
      .L1D_WAYS  (L1D_WAYS)
  ) u_state (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_load_rd_valid   (i_tag_rd_valid),
      .i_load_rd_set     (i_tag_rd_set),
      .o_load_way_valid  (o_tag_rd_way_valid),
      .i_load_touch_valid(load_touch_valid),
      .i_load_touch_set  (i_data_rd_set),
      .i_load_touch_way  (i_data_rd_way),
      .i_lookup_set      (c1_line[SET_IDX_W-1:0]),
      .i_lookup_reserved (lookup_reserved),
      .o_lookup_state    (lookup_state),
      .o_victim_valid    (victim_valid),
      .o_victim_way      (victim_way),
      .o_clean_valid     (clean_valid),
      .o_clean_way       (clean_way),
      .i_state_wr_valid  (state_wr_valid),
      .i_state_wr_set    (c2_set),
      .i_state_wr_way    (state_wr_way),
      .i_state_wr_state  (state_wr_state),
      .i_touch_valid     (touch_valid),
      .i_touch_set       (c2_set),
      .i_touch_way       (touch_way),
      .i_modify_valid    (modify_valid),
      .i_modify_set      (modify_set),
      .i_modify_way      (modify_way)
  );

  // ARRAYS
  mfl_l1d_arrays #(
      .LOAD_PIPES(LOAD_PIPES),
      .L1D_WAYS  (L1D_WAYS)
  ) u_arrays (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_load_tag_rd_valid(i_tag_rd_valid),
      .i_load_tag_rd_set  (i_tag_rd_set),
      .o_load_tag_rd_tags (o_tag_rd_tags),
      .i_ctrl_tag_rd_valid(ctrl_tag_rd_valid),
      .i_ctrl_tag_rd_set  (ctrl_tag_rd_set),
      .o_ctrl_tag_rd_tags (ctrl_tags),
      .i_tag_wr_valid     (tag_wr_valid),
      .i_tag_wr_set       (c2_set),
      .i_tag_wr_way       (c2_way),
      .i_tag_wr_tag       (c2_line[LINE_ADDR_W-1:SET_IDX_W]),
      .i_load_rd_valid    (i_data_rd_valid),
      .i_load_rd_lead     (load_lead),
      .i_load_rd_way      (i_data_rd_way),
      .i_load_rd_set      (i_data_rd_set),
      .i_load_rd_bank     (i_data_rd_bank),
      .o_load_rd_data     (o_data_rd_data),
      .i_ctrl_rd_valid    (c3_rd_valid),
      .i_ctrl_rd_way      (c3_rd_way),
      .i_ctrl_rd_set      (c3_rd_set),
      .o_ctrl_rd_data     (ctrl_rd_data),
      .i_fill_wr_valid    (fill_wr_valid),
      .i_fill_wr_way      (fill_wr_way),
      .i_fill_wr_set      (fill_wr_set),
      .i_fill_wr_beat     (fill_wr_beat),
      .i_fill_wr_data     (fill_wr_data),
      .i_store_wr_valid   (store_write),
      .i_store_wr_way     (store_wr_way),
      .i_store_wr_set     (store_wr_set),
      .i_store_wr_data    (store_wr_data),
      .i_store_wr_mask    (store_wr_mask)
  );

  // MSHR OF THE OLDEST LOAD
  // The MSHR that the oldest load sleeps on is the one the load queue names.
  // An MSHR answer to the load that is now the oldest names it one cycle
  // earlier, while the answer is on its way to the load queue. An answer to a
  // load that a flush removed names none, since its index may be taken again,
  // and neither does a load that a flush removes in this cycle.
  logic answer_oldest;

  assign answer_oldest = o_miss_resp_valid && !miss_resp_removed && o_miss_resp_status == MISS_MSHR
      && i_oldest_valid && i_oldest_lq_ptr[LQ_IDX_W-1:0] == o_miss_resp_idx;
  assign sleep_valid = (i_oldest_wait_asleep || answer_oldest) && !oldest_kill;
  assign sleep_mshr = i_oldest_wait_asleep ? i_oldest_wait_mshr : o_miss_resp_mshr;

  // MSHRS, WRITEBACK BUFFERS AND L2 CHANNELS
  mfl_mshr #(
      .L1D_WAYS  (L1D_WAYS),
      .MSHRS     (MSHRS),
      .WB_BUFFERS(WB_BUFFERS),
      .LQ_ENTRIES(LQ_ENTRIES),
      .ROB_ID_W  (ROB_ID_W)
  ) u_mshr (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_lookup_line       (c1_line),
      .o_lookup_hit        (mshr_lookup_hit),
      .o_lookup_mshr       (mshr_lookup_mshr),
      .o_lookup_reserved   (mshr_lookup_reserved),
      .o_lookup_wb_match   (mshr_lookup_wb_match),
      .o_wb_unread         (wb_unread),
      .o_ways              (mshr_ways),
      .o_lookup_lines      (mshr_lookup_lines),
      .o_free_count        (mshr_free_count),
      .o_free_mshr         (mshr_free_mshr),
      .o_wb_free           (wb_free),
      .o_wb_spare          (wb_spare),
      .o_wb_free_buffer    (wb_free_buffer),
      .o_wbread_waiting    (wbread_waiting),
      .i_alloc_valid       (alloc_valid),
      .i_alloc_oldest      (c2_oldest),
      .i_alloc_line        (c2_line),
      .i_alloc_opcode      (alloc_opcode),
      .i_alloc_way         (alloc_way),
      .i_alloc_wb_match    (c2_wb_match),
      .i_alloc_victim_dirty(evict_dirty),
      .i_alloc_victim_line (evict_line),
      .i_oldest_valid      (i_oldest_valid),
      .i_oldest_lq_ptr     (i_oldest_lq_ptr),
      .i_oldest_rob_id     (i_oldest_rob_id),
      .i_oldest_kill       (oldest_kill),
      .i_flush_valid       (i_flush_valid),
      .i_flush_rob_id      (i_flush_rob_id),
      .i_lq_kill           (i_lq_kill),
      .i_promote_valid     (promote_valid),
      .i_promote_mshr      (c2_mshr_hit_idx),
      .i_sleep_valid       (sleep_valid),
      .i_sleep_mshr        (sleep_mshr),
      .i_wb_alloc_valid    (wb_alloc_valid),
      .i_wb_alloc_mshr     (wb_alloc_mshr),
      .i_wb_alloc_line     (wb_alloc_line),
      .i_wb_data_valid     (c4_wb_valid),
      .i_wb_data_buffer    (c4_wb_buffer),
      .i_wb_data           (ctrl_rd_data),
      .o_fill_req_valid    (fill_req_valid),
      .o_fill_req_mshr     (fill_req_mshr),
      .o_fill_req_line     (fill_req_line),
      .o_fill_req_way      (fill_req_way),
      .o_fill_req_state    (fill_req_state),
      .o_fill_req_tag_write(fill_req_tag_write),
      .i_fill_req_accept   (fill_req_accept),
      .i_fill_done_valid   (c2_fill),
      .i_fill_done_mshr    (c2_mshr),
      .o_front_fill_valid  (front_fill_valid),
      .o_front_fill_beats  (front_fill_beats),
      .o_front_fill_set    (front_fill_set),
      .o_wbread_req_valid  (wbread_req_valid),
      .o_wbread_req_mshr   (wbread_req_mshr),
      .o_wbread_req_prio   (wbread_req_prio),
      .o_wbread_prio       (wbread_prio),
      .o_wbread_req_line   (wbread_req_line),
      .o_wbread_req_way    (wbread_req_way),
      .i_wbread_req_accept (wbread_req_accept),
      .i_wbread_done_valid (c2_wbread),
      .i_wbread_done_mshr  (c2_mshr),
      .o_fill_wr_valid     (fill_wr_valid),
      .o_fill_wr_way       (fill_wr_way),
      .o_fill_wr_set       (fill_wr_set),
      .o_fill_wr_beat      (fill_wr_beat),
      .o_fill_wr_data      (fill_wr_data),
      .o_busy              (o_mshr_busy),
      .o_grant             (mshr_grant),
      .o_lines             (mshr_lines),
      .i_owed              (mshr_owed),
      .i_probe_lost_valid  (probe_lost_valid),
      .i_probe_lost_mshr   (c2_mshr_hit_idx),
      .o_wb_unsent         (wb_unsent),
      .o_wb_sent           (wb_sent),
      .i_send_hold_ways    (send_hold_ways),
      .o_spared_ways       (spared_ways),
      .o_l2a_valid         (o_l2a_valid),
      .i_l2a_ready         (i_l2a_ready),
      .o_l2a_opcode        (o_l2a_opcode),
      .o_l2a_addr          (o_l2a_addr),
      .o_l2a_source        (o_l2a_source),
      .o_wbc_want          (wbc_want),
      .o_wbc_front         (wbc_front),
      .i_wbc_start_ok      (wbc_start_ok),
      .o_wbc_valid         (wbc_valid),
      .i_wbc_ready         (wbc_ready),
      .o_wbc_addr          (wbc_addr),
      .o_wbc_source        (wbc_source),
      .o_wbc_beat          (wbc_beat),
      .o_wbc_data          (wbc_data),
      .i_l2d_valid         (i_l2d_valid),
      .i_l2d_opcode        (i_l2d_opcode),
      .i_l2d_param         (i_l2d_param),
      .i_l2d_source        (i_l2d_source),
      .i_l2d_beat          (i_l2d_beat),
      .i_l2d_data          (i_l2d_data)
  );

  // PROBE QUEUE AND CHANNEL C
  mfl_l1d_probe #(
      .MSHRS        (MSHRS),
      .WB_BUFFERS   (WB_BUFFERS),
      .PROBE_ENTRIES(PROBE_ENTRIES)
  ) u_probe (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_l2b_valid     (i_l2b_valid),
      .o_l2b_ready     (o_l2b_ready),
      .i_l2b_opcode    (i_l2b_opcode),
      .i_l2b_addr      (i_l2b_addr),
      .o_req_valid     (probe_req_valid),
      .o_req_line      (probe_req_line),
      .o_req_invalidate(probe_req_invalidate),
      .o_req_entry     (probe_req_entry),
      .i_req_accept    (probe_req_accept),
      .i_hold_valid    (resv_hold_valid),
      .i_hold_line     (resv_hold_line),
      .i_match_line    (probe_match_line),
      .o_match_waiting (probe_match_waiting),
      .i_resolve_valid (c2_probe),
      .i_resolve_entry (PROBE_IDX_W'(c2_req_idx)),
      .i_resolve_data  (probe_data_read),
      .i_resolve_wait  (c2_wb_match & wb_unsent),
      .i_data_valid    (c4_probe_valid),
      .i_data_entry    (c4_probe_entry),
      .i_data          (ctrl_rd_data),
      .i_wb_sent       (wb_sent),
      .i_wb_want       (wbc_want),
      .i_wb_front      (wbc_front),
      .o_wb_start_ok   (wbc_start_ok),
      .i_wb_valid      (wbc_valid),
      .o_wb_ready      (wbc_ready),
      .i_wb_addr       (wbc_addr),
      .i_wb_source     (wbc_source),
      .i_wb_beat       (wbc_beat),
      .i_wb_data       (wbc_data),
      .o_l2c_valid     (o_l2c_valid),
      .i_l2c_ready     (i_l2c_ready),
      .o_l2c_opcode    (o_l2c_opcode),
      .o_l2c_addr      (o_l2c_addr),
      .o_l2c_source    (o_l2c_source),
      .o_l2c_beat      (o_l2c_beat),
      .o_l2c_data      (o_l2c_data)
  );

  // COMPACK TIMING AND CHANNEL E
  // A grant for the store buffer head or for the oldest load is held for that
  // requester's next attempt on the line.
  logic alloc_csb_head;
  logic alloc_oldest_load;
  logic merge_oldest_load;

  assign alloc_csb_head = c2_csb && c2_head;
  assign alloc_oldest_load = c2_miss && c2_oldest && i_oldest_valid
      && (i_oldest_lq_ptr[LQ_IDX_W-1:0] == LQ_IDX_W'(c2_req_idx));
  assign merge_oldest_load = alloc_oldest_load && promote_valid;

  mfl_l1d_ack #(
      .LOAD_PIPES (LOAD_PIPES),
      .LQ_ENTRIES (LQ_ENTRIES),
      .MSHRS      (MSHRS),
      .WB_BUFFERS (WB_BUFFERS),
      .CSB_ENTRIES(CSB_ENTRIES)
  ) u_ack (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_alloc_valid      (alloc_valid),
      .i_alloc_mshr       (mshr_free_mshr),
      .i_alloc_csb_head   (alloc_csb_head),
      .i_alloc_csb_entry  (c2_csb_entry),
      .i_alloc_atom       (c2_atom),
      .i_alloc_oldest_load(alloc_oldest_load),
      .i_alloc_lq_ptr     (i_oldest_lq_ptr),
      .i_merge_oldest_load(merge_oldest_load),
      .i_merge_mshr       (c2_mshr_hit_idx),
      .i_grant            (mshr_grant),
      .i_fill_done_valid  (c2_fill),
      .i_fill_done_mshr   (c2_mshr),
      .i_lines            (mshr_lines),
      .i_csb_use_valid    (c2_csb),
      .i_csb_use_entry    (c2_csb_entry),
      .i_csb_use_hits     (c2_line_hits),
      .i_atom_use_valid   (c2_atom),
      .i_atom_use_hits    (c2_line_hits),
      .i_load_rd_valid    (i_data_rd_valid),
      .i_load_rd_lq_ptr   (i_data_rd_lq_ptr),
      .i_oldest_valid     (i_oldest_valid),
      .i_oldest_lq_ptr    (i_oldest_lq_ptr),
      .i_oldest_kill      (oldest_kill),
      .o_owed             (mshr_owed),
      .o_l2e_valid        (o_l2e_valid),
      .o_l2e_addr         (o_l2e_addr),
      .o_l2e_source       (o_l2e_source)
  );

  // ASSERTIONS
  oldest_kill_is_vector_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_oldest_valid |-> oldest_kill == i_lq_kill[i_oldest_lq_ptr[LQ_IDX_W-1:0]]);
  probe_wait_bound_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      probe_wait_r <= PROBE_WAIT_W'(PROBE_WAIT_LIMIT));

  for (genvar pipe = 0; pipe < LOAD_PIPES; pipe++) begin : g_grant_checks
    for (genvar other = pipe + 1; other < LOAD_PIPES; other++) begin : g_pair
      distinct_loads_a :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          i_data_rd_valid[pipe] && i_data_rd_valid[other]
          |-> i_data_rd_lq_ptr[pipe] != i_data_rd_lq_ptr[other]);
      shared_ram_same_set_a :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          o_data_rd_grant[pipe] && o_data_rd_grant[other]
          && i_data_rd_way[pipe] == i_data_rd_way[other]
          && i_data_rd_bank[pipe] == i_data_rd_bank[other]
          |-> i_data_rd_set[pipe] == i_data_rd_set[other]);
    end
  end

endmodule
