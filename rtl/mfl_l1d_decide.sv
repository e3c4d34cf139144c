// Decision of the L1 controller in C2 for the operation the pipeline holds.
module mfl_l1d_decide
  import mfl_pkg::*;
#(
    parameter  int L1D_WAYS   = BUILD_CFG.l1d_ways,
    parameter  int MSHRS      = BUILD_CFG.mshrs,
    localparam int MSHR_IDX_W = $clog2(MSHRS),
    localparam int MSHR_CNT_W = $clog2(MSHRS + 1),
    localparam int WAY_IDX_W  = $clog2(L1D_WAYS),
    localparam int HALF_BYTES = LINE_BYTES / BEATS_PER_LINE
) (
    input logic i_clk,
    input logic i_rst_n,

    // OPERATION IN C2
    input logic                        i_miss,
    input logic                        i_csb,
    input logic                        i_fill,
    input logic                        i_wbread,
    input logic                        i_probe,
    input logic                        i_atom,
    input uop_kind_e                   i_atom_kind,
    input logic                        i_resv_match,
    input logic                        i_atom_writing,
    input logic      [LINE_ADDR_W-1:0] i_line,
    input logic                        i_oldest,
    input logic                        i_invalidate,
    input logic      [ MSHR_IDX_W-1:0] i_mshr,
    input logic      [  WAY_IDX_W-1:0] i_way,
    input mesi_e                       i_fill_state,
    input logic                        i_fill_tag_write,
    input logic      [ LINE_BYTES-1:0] i_csb_mask,

    // LOOKUP RESULTS FROM C1
    input logic                   i_hit,
    input logic  [ WAY_IDX_W-1:0] i_hit_way,
    input mesi_e                  i_hit_state,
    input logic                   i_mshr_hit,
    input logic  [MSHR_IDX_W-1:0] i_mshr_hit_idx,
    input logic  [     MSHRS-1:0] i_line_hits,
    input logic                   i_victim_valid,
    input logic  [ WAY_IDX_W-1:0] i_victim_way,
    input mesi_e                  i_victim_state,
    input logic  [     TAG_W-1:0] i_victim_tag,
    input logic                   i_way_spare,
    input logic                   i_clean_valid,
    input logic  [ WAY_IDX_W-1:0] i_clean_way,
    input mesi_e                  i_clean_state,
    input logic  [     TAG_W-1:0] i_clean_tag,
    input logic                   i_unread_valid,
    input logic  [MSHR_IDX_W-1:0] i_unread_mshr,
    input logic  [ WAY_IDX_W-1:0] i_unread_way,

    // MSHR FILE
    input logic [MSHR_CNT_W-1:0] i_free_count,
    input logic [MSHR_IDX_W-1:0] i_free_mshr,
    input logic                  i_wb_free,
    input logic                  i_wb_spare,
    input logic                  i_wbread_waiting,
    input logic [     MSHRS-1:0] i_owed,

    // FILL BEAT WRITE
    input logic                 i_fill_wr_valid,
    input logic [WAY_IDX_W-1:0] i_fill_wr_way,
    input logic                 i_fill_wr_beat,

    // ANSWERS
    output logic                            o_miss_resp_valid,
    output miss_status_e                    o_miss_resp_status,
    output logic           [MSHR_IDX_W-1:0] o_miss_resp_mshr,
    output logic                            o_csb_resp_valid,
    output csb_wr_status_e                  o_csb_resp_status,
    output logic           [MSHR_IDX_W-1:0] o_csb_resp_mshr,
    output logic                            o_atom_resp_valid,
    output atom_status_e                    o_atom_resp_status,
    output logic           [MSHR_IDX_W-1:0] o_atom_resp_mshr,
    output logic                            o_atom_sc_fail,
    output logic                            o_atom_run,
    output logic                            o_atom_modify,
    output logic                            o_store_hit,
    output logic                            o_fill_collision,
    output logic                            o_store_write,

    // ALLOCATION AND EVICTION
    output logic                      o_alloc_valid,
    output l2a_op_e                   o_alloc_opcode,
    output logic    [  WAY_IDX_W-1:0] o_alloc_way,
    output logic                      o_evict_dirty,
    output logic    [LINE_ADDR_W-1:0] o_evict_line,
    output logic                      o_promote_valid,
    output logic                      o_wb_alloc_valid,
    output logic    [ MSHR_IDX_W-1:0] o_wb_alloc_mshr,
    output logic    [LINE_ADDR_W-1:0] o_wb_alloc_line,
    output logic    [  WAY_IDX_W-1:0] o_rd_way,

    // PROBE OUTCOME
    output logic o_probe_data_read,
    output logic o_probe_lost_valid,

    // STATE, PLRU AND TAG UPDATES
    output logic                  o_state_wr_valid,
    output logic  [WAY_IDX_W-1:0] o_state_wr_way,
    output mesi_e                 o_state_wr_state,
    output logic                  o_touch_valid,
    output logic  [WAY_IDX_W-1:0] o_touch_way,
    output logic                  o_tag_wr_valid,

    // LINE EVENTS
    output logic                   o_line_event_valid,
    output logic [LINE_ADDR_W-1:0] o_line_event_line,
    output logic                   o_line_event_invalid
);

  logic  [SET_IDX_W-1:0] set;
  logic                  take_ok;
  logic                  unique_hit;
  logic                  way_ok;
  logic                  wb_take_ok;
  logic                  victim_ready;
  logic                  line_owed;
  logic                  use_clean;
  logic                  take_clean;
  logic  [WAY_IDX_W-1:0] evict_way;
  mesi_e                 evict_state;
  logic  [    TAG_W-1:0] evict_tag;
  logic                  evict;
  logic                  victim_buffered;
  logic                  unread_take;
  logic                  unread_read;
  logic                  probe_hit;
  mesi_e                 probe_state;
  logic                  probe_state_write;

  assign set = i_line[SET_IDX_W-1:0];

  // MSHR AND WAY LIMITS
  // The last free MSHR is kept for the oldest load and the one before it for
  // the store buffer.
  always_comb begin
    if (i_miss && i_oldest) begin
      take_ok = i_free_count >= MSHR_CNT_W'(1);
    end else if (i_csb || i_atom) begin
      take_ok = i_free_count >= MSHR_CNT_W'(2);
    end else begin
      take_ok = i_free_count >= MSHR_CNT_W'(3);
    end
  end

  // Operations other than the oldest load's miss leave one way of the set
  // unreserved, so that the oldest load always finds a victim.
  assign way_ok = i_oldest ? i_victim_valid : i_way_spare;

  // A fill beat always wins the write port of a data RAM. The store is
  // refused whole and the store buffer retries it.
  always_comb begin
    logic [HALF_BYTES-1:0] half_mask;
    half_mask = i_fill_wr_beat ? i_csb_mask[HALF_BYTES+:HALF_BYTES] : i_csb_mask[0+:HALF_BYTES];
    o_fill_collision = i_fill_wr_valid && (i_fill_wr_way == i_hit_way) && (|half_mask);
  end

  // The store also gives way to an atomic write in the same cycle, which only
  // a store buffer that is not empty during an atomic could meet.
  assign unique_hit = i_hit && (i_hit_state == MESI_E || i_hit_state == MESI_M);
  assign o_store_hit = i_csb && unique_hit;
  assign o_store_write = o_store_hit && !o_fill_collision && !i_atom_writing;

  // ATOMICS
  // An SC is decided by the reservation alone, which implies a unique line.
  // LR and AMO need the line unique and otherwise ask for it like a store.
  logic sc;
  logic lr;

  assign sc = i_atom && (i_atom_kind == UOP_SC);
  assign lr = i_atom && (i_atom_kind == UOP_LR);
  assign o_atom_run = sc ? i_resv_match : (i_atom && unique_hit);
  assign o_atom_modify = o_atom_run && !lr;
  assign o_atom_sc_fail = sc && !i_resv_match;

  // Victim: the oldest load's miss may take the last free writeback buffer,
  // and with none free it takes a clean victim if the set has one, or else
  // leaves its dirty victim in the RAM until a buffer frees. Other operations
  // leave the last buffer and queue behind victims that already wait for one.
  // Only the oldest load falls back to a clean line, because a clean line is
  // often one just filled for a load that has not replayed yet.
  assign wb_take_ok = i_oldest ? i_wb_free : (i_wb_spare && !i_wbread_waiting);

  // When another MSHR's dirty victim of this line is still in the data RAM,
  // the oldest load's miss gives its buffer and its C3 read to that victim,
  // whose Writeback its read must follow, and its own dirty victim waits for
  // a victim read of its own. A clean victim is taken instead where there is
  // one. The read then leaves a deferred victim read earlier.
  assign unread_take = i_miss && i_oldest && i_unread_valid && i_wb_free;
  assign use_clean = i_oldest && (i_victim_state == MESI_M) && !i_wb_free && i_clean_valid;
  assign take_clean = use_clean || (unread_take && (i_victim_state == MESI_M) && i_clean_valid);
  assign evict_way = take_clean ? i_clean_way : i_victim_way;
  assign evict_state = take_clean ? i_clean_state : i_victim_state;
  assign evict_tag = take_clean ? i_clean_tag : i_victim_tag;

  // Another load whose dirty victim finds no buffer is told MISS_FULL instead
  // of waiting in an MSHR. It asks again, and once it is the oldest its
  // request is served first, which it could not be while asleep on an MSHR.
  assign victim_ready = i_oldest || (evict_state != MESI_M) || wb_take_ok;

  always_comb begin
    o_alloc_valid      = 1'b0;
    o_alloc_opcode     = A_READ_SHARED;
    o_alloc_way        = evict_way;
    o_miss_resp_valid  = i_miss;
    o_miss_resp_status = MISS_FULL;
    o_miss_resp_mshr   = i_free_mshr;
    o_csb_resp_valid   = i_csb;
    o_csb_resp_status  = CSB_WR_RETRY;
    o_csb_resp_mshr    = i_free_mshr;
    o_atom_resp_valid  = i_atom && !o_atom_run;
    o_atom_resp_status = ATOM_RETRY;
    o_atom_resp_mshr   = i_free_mshr;

    if (i_miss) begin
      if (i_hit) begin
        o_miss_resp_status = MISS_PRESENT;
      end else if (i_mshr_hit) begin
        o_miss_resp_status = MISS_MSHR;
        o_miss_resp_mshr   = i_mshr_hit_idx;
      end else if (take_ok && way_ok && victim_ready) begin
        o_alloc_valid      = 1'b1;
        o_miss_resp_status = MISS_MSHR;
      end
    end

    if (i_csb) begin
      if (o_store_hit) begin
        o_csb_resp_status = o_store_write ? CSB_WR_DONE : CSB_WR_RETRY;
      end else if (i_mshr_hit) begin
        o_csb_resp_status = CSB_WR_MSHR;
        o_csb_resp_mshr   = i_mshr_hit_idx;
      end else if (i_hit) begin
        if (take_ok && way_ok && !line_owed) begin
          o_alloc_valid     = 1'b1;
          o_alloc_opcode    = A_UPGRADE;
          o_alloc_way       = i_hit_way;
          o_csb_resp_status = CSB_WR_MSHR;
        end
      end else if (take_ok && way_ok) begin
        o_alloc_valid     = 1'b1;
        o_alloc_opcode    = A_READ_UNIQUE;
        o_csb_resp_status = CSB_WR_MSHR;
      end
    end

    if (i_atom && !sc && !unique_hit) begin
      if (i_mshr_hit) begin
        o_atom_resp_status = ATOM_MSHR;
        o_atom_resp_mshr   = i_mshr_hit_idx;
      end else if (i_hit) begin
        if (take_ok && way_ok && !line_owed) begin
          o_alloc_valid      = 1'b1;
          o_alloc_opcode     = A_UPGRADE;
          o_alloc_way        = i_hit_way;
          o_atom_resp_status = ATOM_MSHR;
        end
      end else if (take_ok && way_ok) begin
        o_alloc_valid      = 1'b1;
        o_alloc_opcode     = A_READ_UNIQUE;
        o_atom_resp_status = ATOM_MSHR;
      end
    end

    // A failed SC is answered at once and changes nothing.
    if (o_atom_sc_fail) begin
      o_atom_resp_status = ATOM_DONE;
    end
  end

  // A line whose grant still owes its CompAck gets no second request, so a
  // write to it while Shared is refused until the CompAck has left.
  assign line_owed = |(i_line_hits & i_owed);

  // EVICTION
  // Applies to a new line only, never to an Upgrade.
  assign evict = o_alloc_valid && (o_alloc_opcode != A_UPGRADE) && (evict_state != MESI_I);
  assign o_evict_dirty = evict && (evict_state == MESI_M);
  assign unread_read = unread_take && o_alloc_valid;
  assign victim_buffered = o_evict_dirty && wb_take_ok && !unread_read;

  always_comb begin
    o_wb_alloc_valid = victim_buffered || unread_read
        || (i_wbread && (i_oldest ? i_wb_free : i_wb_spare));
    o_wb_alloc_mshr = i_wbread ? i_mshr : i_free_mshr;
    o_wb_alloc_line = i_wbread ? i_line : {evict_tag, set};
    if (unread_read) begin
      o_wb_alloc_mshr = i_unread_mshr;
      o_wb_alloc_line = i_line;
    end
  end

  assign o_evict_line = {evict_tag, set};
  // C3 reads the hit way only for an operation that uses its line in C2. An
  // atomic that misses reads its victim like any other miss.
  always_comb begin
    o_rd_way = (i_probe || o_atom_run) ? i_hit_way : (i_wbread ? i_way : evict_way);
    if (unread_read) begin
      o_rd_way = i_unread_way;
    end
  end

  // The oldest load sleeping on another load's MSHR moves it to the front.
  assign o_promote_valid = i_miss && i_oldest && !i_hit && i_mshr_hit;

  // PROBE OUTCOME
  // A line in the array is downgraded or invalidated here and, if dirty, read
  // in C3 for ProbeAckData. A line in a writeback buffer, or absent, is
  // answered ProbeAck, after every Writeback of the line not yet sent.
  assign probe_hit = i_probe && i_hit;
  assign probe_state = i_invalidate ? MESI_I : MESI_S;
  assign probe_state_write = probe_hit && (i_hit_state != probe_state);
  assign o_probe_data_read = probe_hit && (i_hit_state == MESI_M);

  // An Upgrade whose Shared copy is invalidated keeps its way reserved and
  // must be answered with GrantData.
  assign o_probe_lost_valid = probe_hit && i_invalidate && i_mshr_hit;

  // STATE, PLRU AND TAG UPDATES
  always_comb begin
    o_state_wr_valid = 1'b0;
    o_state_wr_way   = i_way;
    o_state_wr_state = MESI_I;
    o_touch_valid    = 1'b0;
    o_touch_way      = i_way;
    o_tag_wr_valid   = 1'b0;
    if (i_fill) begin
      o_state_wr_valid = 1'b1;
      o_state_wr_state = i_fill_state;
      o_touch_valid    = 1'b1;
      o_tag_wr_valid   = i_fill_tag_write;
    end else if (o_store_write) begin
      o_state_wr_valid = 1'b1;
      o_state_wr_way   = i_hit_way;
      o_state_wr_state = MESI_M;
      o_touch_valid    = 1'b1;
      o_touch_way      = i_hit_way;
    end else if (o_atom_run) begin
      o_touch_valid = 1'b1;
      o_touch_way   = i_hit_way;
    end else if (evict) begin
      o_state_wr_valid = 1'b1;
      o_state_wr_way   = evict_way;
      o_state_wr_state = MESI_I;
    end else if (probe_state_write) begin
      o_state_wr_valid = 1'b1;
      o_state_wr_way   = i_hit_way;
      o_state_wr_state = probe_state;
    end
  end

  // LINE EVENTS
  // Given in the cycle the state flop is written.
  assign o_line_event_valid = evict || probe_state_write;
  assign o_line_event_line = probe_state_write ? i_line : o_evict_line;
  assign o_line_event_invalid = evict || i_invalidate;

  // ASSERTIONS
  one_operation_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {i_miss, i_csb, i_fill, i_wbread, i_probe, i_atom}
  ));
  atom_run_unique_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_atom_run |-> unique_hit);
  last_way_kept_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_alloc_valid && !i_oldest |-> i_way_spare);
  probe_hit_upgrade_only_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      probe_hit && i_mshr_hit |-> i_hit_state == MESI_S);
  victim_read_way_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      victim_buffered |-> o_rd_way == evict_way);
  unread_read_apart_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      unread_read |-> !victim_buffered && !o_probe_data_read && !o_atom_run);
  events_apart_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(evict && probe_state_write));

endmodule
