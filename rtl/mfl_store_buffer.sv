// Committed store buffer with write-combining line entries between the SQ and the L1.
module mfl_store_buffer
  import mfl_pkg::*;
#(
    parameter int LOAD_PIPES = BUILD_CFG.load_pipes,
    parameter int CSB_ENTRIES = BUILD_CFG.csb_entries,
    parameter int MSHRS = BUILD_CFG.mshrs,
    localparam int CSB_IDX_W = $clog2(CSB_ENTRIES),
    localparam int MSHR_IDX_W = $clog2(MSHRS)
) (
    input logic i_clk,
    input logic i_rst_n,

    // DRAIN FROM THE SQ
    input  logic                    i_drain_valid,
    input  logic [DWORD_ADDR_W-1:0] i_drain_dword,
    input  logic [ DWORD_BYTES-1:0] i_drain_mask,
    input  logic [        XLEN-1:0] i_drain_data,
    output logic                    o_drain_ready,

    // LOAD SEARCH
    input  logic [LOAD_PIPES-1:0]                   i_search_valid,
    input  logic [LOAD_PIPES-1:0][DWORD_ADDR_W-1:0] i_search_dword,
    output logic [LOAD_PIPES-1:0][ DWORD_BYTES-1:0] o_fwd_mask,
    output logic [LOAD_PIPES-1:0][        XLEN-1:0] o_fwd_data,

    // WRITES TO THE L1
    output logic                   o_wr_valid,
    output logic                   o_wr_head,
    input  logic                   i_wr_ready,
    output logic [  CSB_IDX_W-1:0] o_wr_entry,
    output logic [LINE_ADDR_W-1:0] o_wr_line,
    output logic [     LINE_W-1:0] o_wr_data,
    output logic [ LINE_BYTES-1:0] o_wr_mask,

    // WRITE ANSWERS
    input logic                            i_wr_resp_valid,
    input logic           [ CSB_IDX_W-1:0] i_wr_resp_entry,
    input csb_wr_status_e                  i_wr_resp_status,
    input logic           [MSHR_IDX_W-1:0] i_wr_resp_mshr,
    input logic           [     MSHRS-1:0] i_mshr_busy,

    // LINE EVENTS FROM THE L1
    input logic                   i_line_event_valid,
    input logic [LINE_ADDR_W-1:0] i_line_event_line,

    // BARRIER DRAIN
    input  logic i_seq_csb_close,
    output logic o_empty
);

  localparam int DWORD_IN_LINE_W = LINE_OFFSET_W - DWORD_OFFSET_W;
  localparam int DWORDS_PER_LINE = LINE_BYTES / DWORD_BYTES;
  localparam int CSB_CNT_W = $clog2(CSB_ENTRIES + 1);
  localparam int OPEN_LIMIT = 16;  // cycles an entry stays open without another reason
  localparam int OPEN_CNT_W = $clog2(OPEN_LIMIT);

  typedef enum logic [1:0] {
    CSB_OPEN      = 2'd0,  // takes merges from the SQ
    CSB_CLOSED    = 2'd1,  // waits to send its write
    CSB_SENT      = 2'd2,  // write accepted, answer pending
    CSB_WAIT_MSHR = 2'd3   // waits until its MSHR is no longer busy
  } csb_state_e;

  typedef logic [CSB_ENTRIES-1:0] entry_vec_t;
  typedef logic [CSB_ENTRIES-1:0][CSB_ENTRIES-1:0] age_matrix_t;

  // Oldest member of a set, one-hot
  function automatic entry_vec_t oldest_of(input entry_vec_t members, input age_matrix_t older);
    entry_vec_t pick;
    pick = members;
    for (int i = 0; i < CSB_ENTRIES; i++) begin
      for (int j = 0; j < CSB_ENTRIES; j++) begin
        if (members[j] && older[j][i]) begin
          pick[i] = 1'b0;
        end
      end
    end
    return pick;
  endfunction

  // ENTRY STATE
  entry_vec_t                                         valid_r;
  entry_vec_t                                         valid_nxt;
  csb_state_e  [    CSB_ENTRIES-1:0]                  state_r;
  csb_state_e  [    CSB_ENTRIES-1:0]                  state_nxt;
  logic        [    CSB_ENTRIES-1:0][LINE_ADDR_W-1:0] line_r;
  logic        [    CSB_ENTRIES-1:0][LINE_ADDR_W-1:0] line_nxt;
  logic        [    CSB_ENTRIES-1:0][     LINE_W-1:0] data_r;
  logic        [    CSB_ENTRIES-1:0][     LINE_W-1:0] data_nxt;
  logic        [    CSB_ENTRIES-1:0][ LINE_BYTES-1:0] mask_r;
  logic        [    CSB_ENTRIES-1:0][ LINE_BYTES-1:0] mask_nxt;
  logic        [    CSB_ENTRIES-1:0][ OPEN_CNT_W-1:0] open_cycles_r;
  logic        [    CSB_ENTRIES-1:0][ OPEN_CNT_W-1:0] open_cycles_nxt;
  logic        [    CSB_ENTRIES-1:0][ MSHR_IDX_W-1:0] mshr_r;
  logic        [    CSB_ENTRIES-1:0][ MSHR_IDX_W-1:0] mshr_nxt;
  entry_vec_t                                         behind_r;  // younger entry of a line
  entry_vec_t                                         behind_nxt;
  logic        [    CSB_ENTRIES-1:0][  CSB_IDX_W-1:0] ahead_r;  // the older entry it waits for
  logic        [    CSB_ENTRIES-1:0][  CSB_IDX_W-1:0] ahead_nxt;
  age_matrix_t                                        older_r;  // [i][j]: i was allocated before j
  age_matrix_t                                        older_nxt;
  entry_vec_t                                         head_r;  // oldest valid entry
  entry_vec_t                                         head_nxt;

  // STATE DECODE
  entry_vec_t                                         is_open;
  entry_vec_t                                         is_closed;
  entry_vec_t                                         is_sent;
  logic        [      CSB_CNT_W-1:0]                  in_use;

  // ANSWERS
  entry_vec_t                                         resp_hit;
  entry_vec_t                                         resp_done;
  entry_vec_t                                         send_accept;

  // DRAIN
  logic        [    LINE_ADDR_W-1:0]                  drain_line;
  logic        [DWORD_IN_LINE_W-1:0]                  drain_pos;
  logic        [     LINE_BYTES-1:0]                  drain_line_mask;
  logic        [         LINE_W-1:0]                  drain_line_data;
  entry_vec_t                                         drain_hit;
  entry_vec_t                                         drain_open;
  logic                                               drain_pair_closed;
  logic        [      CSB_IDX_W-1:0]                  drain_hit_idx;
  entry_vec_t                                         free_now;
  entry_vec_t                                         free_pick;
  logic                                               drain_accept;
  logic                                               alloc_behind;
  entry_vec_t                                         merge_en;
  entry_vec_t                                         alloc_en;

  // LINE EVENTS
  logic                                               event_valid_r;
  logic        [    LINE_ADDR_W-1:0]                  event_line_r;
  entry_vec_t                                         event_close;

  // CLOSE
  logic                                               crowded;
  entry_vec_t                                         closable;
  entry_vec_t                                         close_pick;
  entry_vec_t                                         close_due;
  entry_vec_t                                         lazy_close;
  entry_vec_t                                         barrier_close;
  entry_vec_t                                         close_en;

  // SEND
  entry_vec_t                                         send_sel_r;
  entry_vec_t                                         send_sel_nxt;
  entry_vec_t                                         sendable_nxt;
  entry_vec_t                                         survivors;

  // LOAD SEARCH
  logic        [     LOAD_PIPES-1:0][DWORD_BYTES-1:0] fwd_mask_r;
  logic        [     LOAD_PIPES-1:0][DWORD_BYTES-1:0] fwd_mask_nxt;
  logic        [     LOAD_PIPES-1:0][       XLEN-1:0] fwd_data_r;
  logic        [     LOAD_PIPES-1:0][       XLEN-1:0] fwd_data_nxt;

  // STATE DECODE
  always_comb begin
    in_use = '0;
    for (int i = 0; i < CSB_ENTRIES; i++) begin
      is_open[i]   = valid_r[i] && (state_r[i] == CSB_OPEN);
      is_closed[i] = valid_r[i] && (state_r[i] == CSB_CLOSED);
      is_sent[i]   = valid_r[i] && (state_r[i] == CSB_SENT);
      in_use       = in_use + CSB_CNT_W'(valid_r[i]);
    end
  end

  // ANSWER DECODE
  always_comb begin
    resp_hit = '0;
    if (i_wr_resp_valid) begin
      resp_hit[i_wr_resp_entry] = 1'b1;
    end
  end

  assign resp_done       = (i_wr_resp_status == CSB_WR_DONE) ? resp_hit : '0;
  assign send_accept     = (o_wr_valid && i_wr_ready) ? send_sel_r : '0;

  // DRAIN MATCH
  assign drain_line      = i_drain_dword[DWORD_ADDR_W-1:DWORD_IN_LINE_W];
  assign drain_pos       = i_drain_dword[DWORD_IN_LINE_W-1:0];
  assign drain_line_mask = LINE_BYTES'(i_drain_mask) << (DWORD_BYTES * drain_pos);
  assign drain_line_data = {DWORDS_PER_LINE{i_drain_data}};

  // An entry answered done in this cycle can be taken again at once, because
  // its bytes are in the array from the next cycle on.
  assign free_now        = ~valid_r | resp_done;

  always_comb begin
    free_pick     = '0;
    drain_hit_idx = '0;
    for (int i = CSB_ENTRIES - 1; i >= 0; i--) begin
      drain_hit[i] = valid_r[i] && (line_r[i] == drain_line);
      if (free_now[i]) begin
        free_pick = '0;
        free_pick[i] = 1'b1;
      end
      if (drain_hit[i] && !behind_r[i]) begin
        drain_hit_idx = CSB_IDX_W'(i);
      end
    end
  end

  // A line has at most two entries, a closed one and a younger one behind it.
  // A store merges into the open entry of its line, takes a new entry behind a
  // closed one, and waits while the younger entry is also closed.
  assign drain_open        = drain_hit & is_open;
  assign drain_pair_closed = |(drain_hit & behind_r & ~is_open);
  assign o_drain_ready     = |drain_open || (!drain_pair_closed && |free_pick);
  assign drain_accept      = i_drain_valid && o_drain_ready;
  assign merge_en          = drain_accept ? drain_open : '0;
  assign alloc_en          = (drain_accept && !(|drain_open)) ? free_pick : '0;
  assign alloc_behind      = |(drain_hit & ~resp_done);

  // LINE EVENTS
  // The event is registered before its compare, so an entry closes one cycle
  // after its line loses its state. Nothing depends on the close for order,
  // because every write asks the controller for the line state of its own C2.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      event_valid_r <= 1'b0;
    end else begin
      event_valid_r <= i_line_event_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    event_line_r <= i_line_event_line;
  end

  always_comb begin
    for (int i = 0; i < CSB_ENTRIES; i++) begin
      event_close[i] = event_valid_r && is_open[i] && (line_r[i] == event_line_r);
    end
  end

  // CLOSE DECISION
  // Only the oldest open entry that is not behind another one closes lazily.
  // An entry behind an older one stays open and merges until that write is
  // done, since it could not be sent before then anyway.
  assign crowded    = in_use > CSB_CNT_W'(CSB_ENTRIES / 2);
  assign closable   = is_open & ~behind_r;
  assign close_pick = oldest_of(closable, older_r);

  always_comb begin
    for (int i = 0; i < CSB_ENTRIES; i++) begin
      close_due[i] = (&mask_r[i]) || (open_cycles_r[i] == OPEN_CNT_W'(OPEN_LIMIT - 1));
    end
  end

  // A barrier closes every open entry, also one behind an older entry of its
  // line, which is then sent as soon as the older write is done.
  assign lazy_close    = close_pick & (close_due | {CSB_ENTRIES{crowded}});
  assign barrier_close = is_open & {CSB_ENTRIES{i_seq_csb_close}};
  assign close_en      = lazy_close | event_close | barrier_close;

  // ENTRY UPDATE
  always_comb begin
    valid_nxt       = valid_r;
    state_nxt       = state_r;
    line_nxt        = line_r;
    data_nxt        = data_r;
    mask_nxt        = mask_r;
    open_cycles_nxt = open_cycles_r;
    mshr_nxt        = mshr_r;
    behind_nxt      = behind_r;
    ahead_nxt       = ahead_r;
    older_nxt       = older_r;

    for (int i = 0; i < CSB_ENTRIES; i++) begin
      // Lifecycle
      if (valid_r[i]) begin
        unique case (state_r[i])
          CSB_OPEN: begin
            if (close_en[i]) begin
              state_nxt[i] = CSB_CLOSED;
            end else if (open_cycles_r[i] != OPEN_CNT_W'(OPEN_LIMIT - 1)) begin
              open_cycles_nxt[i] = open_cycles_r[i] + 1'b1;
            end
          end
          CSB_CLOSED: begin
            if (send_accept[i]) begin
              state_nxt[i] = CSB_SENT;
            end
          end
          CSB_SENT: begin
            if (resp_hit[i]) begin
              unique case (i_wr_resp_status)
                CSB_WR_DONE: valid_nxt[i] = 1'b0;
                CSB_WR_MSHR: begin
                  state_nxt[i] = CSB_WAIT_MSHR;
                  mshr_nxt[i]  = i_wr_resp_mshr;
                end
                default: state_nxt[i] = CSB_CLOSED;
              endcase
            end
          end
          default: begin
            if (!i_mshr_busy[mshr_r[i]]) begin
              state_nxt[i] = CSB_CLOSED;
            end
          end
        endcase
      end

      // Older entry of the line done
      if (behind_r[i] && resp_done[ahead_r[i]]) begin
        behind_nxt[i] = 1'b0;
      end

      // Taken before the new-entry update, which never makes an entry
      // sendable, so that the drain match stays out of the send select.
      sendable_nxt[i] = valid_nxt[i] && (state_nxt[i] == CSB_CLOSED) && !behind_nxt[i];

      // New entry
      if (alloc_en[i]) begin
        valid_nxt[i]       = 1'b1;
        state_nxt[i]       = CSB_OPEN;
        line_nxt[i]        = drain_line;
        mask_nxt[i]        = '0;
        open_cycles_nxt[i] = '0;
        behind_nxt[i]      = alloc_behind;
        ahead_nxt[i]       = drain_hit_idx;
        for (int j = 0; j < CSB_ENTRIES; j++) begin
          older_nxt[i][j] = 1'b0;
          older_nxt[j][i] = valid_r[j] && !resp_done[j];
        end
      end

      // Byte merge
      if (merge_en[i] || alloc_en[i]) begin
        mask_nxt[i] = mask_nxt[i] | drain_line_mask;
        for (int b = 0; b < LINE_BYTES; b++) begin
          if (drain_line_mask[b]) begin
            data_nxt[i][8*b+:8] = drain_line_data[8*b+:8];
          end
        end
      end
    end
  end

  // SEND SELECT
  // The request is registered one cycle ahead and held until accepted. An
  // entry behind an older one of its line is sent only after the cycle in
  // which the older write was answered done.
  always_comb begin
    if (o_wr_valid && !i_wr_ready) begin
      send_sel_nxt = send_sel_r;
    end else begin
      send_sel_nxt = oldest_of(sendable_nxt, older_r);
    end
  end

  always_comb begin
    o_wr_entry = '0;
    o_wr_line  = '0;
    o_wr_data  = '0;
    o_wr_mask  = '0;
    for (int i = 0; i < CSB_ENTRIES; i++) begin
      if (send_sel_r[i]) begin
        o_wr_entry = o_wr_entry | CSB_IDX_W'(i);
        o_wr_line  = o_wr_line | line_r[i];
        o_wr_data  = o_wr_data | data_r[i];
        o_wr_mask  = o_wr_mask | mask_r[i];
      end
    end
  end

  assign o_wr_valid = |send_sel_r;

  // HEAD ENTRY
  // A new entry becomes the head only when every other one leaves.
  assign survivors  = valid_r & ~resp_done;
  assign head_nxt   = (|survivors) ? oldest_of(survivors, older_r) : alloc_en;
  assign o_wr_head  = |(send_sel_r & head_r);

  // LOAD SEARCH
  // Each byte comes from the younger entry of the line where it has the byte,
  // and from the older entry otherwise.
  always_comb begin
    for (int p = 0; p < LOAD_PIPES; p++) begin
      logic [DWORD_BYTES-1:0] younger_mask;
      logic [       XLEN-1:0] younger_data;
      fwd_mask_nxt[p] = '0;
      fwd_data_nxt[p] = '0;
      younger_mask    = '0;
      younger_data    = '0;
      for (int i = 0; i < CSB_ENTRIES; i++) begin
        if (i_search_valid[p] && valid_r[i] &&
            (line_r[i] == i_search_dword[p][DWORD_ADDR_W-1:DWORD_IN_LINE_W])) begin
          if (behind_r[i]) begin
            younger_mask = younger_mask |
                mask_r[i][DWORD_BYTES*i_search_dword[p][DWORD_IN_LINE_W-1:0]+:DWORD_BYTES];
            younger_data = younger_data |
                data_r[i][XLEN*i_search_dword[p][DWORD_IN_LINE_W-1:0]+:XLEN];
          end else begin
            fwd_mask_nxt[p] = fwd_mask_nxt[p] |
                mask_r[i][DWORD_BYTES*i_search_dword[p][DWORD_IN_LINE_W-1:0]+:DWORD_BYTES];
            fwd_data_nxt[p] = fwd_data_nxt[p] |
                data_r[i][XLEN*i_search_dword[p][DWORD_IN_LINE_W-1:0]+:XLEN];
          end
        end
      end

      // Younger bytes over the older entry
      fwd_mask_nxt[p] = fwd_mask_nxt[p] | younger_mask;
      for (int b = 0; b < DWORD_BYTES; b++) begin
        if (younger_mask[b]) begin
          fwd_data_nxt[p][8*b+:8] = younger_data[8*b+:8];
        end
      end
    end
  end

  assign o_fwd_mask = fwd_mask_r;
  assign o_fwd_data = fwd_data_r;
  assign o_empty    = ~|valid_r;

  // REGISTERS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r       <= '0;
      state_r       <= {CSB_ENTRIES{CSB_OPEN}};
      open_cycles_r <= '0;
      mshr_r        <= '0;
      behind_r      <= '0;
      older_r       <= '0;
      head_r        <= '0;
      send_sel_r    <= '0;
      fwd_mask_r    <= '0;
    end else begin
      valid_r       <= valid_nxt;
      state_r       <= state_nxt;
      open_cycles_r <= open_cycles_nxt;
      mshr_r        <= mshr_nxt;
      behind_r      <= behind_nxt;
      older_r       <= older_nxt;
      head_r        <= head_nxt;
      send_sel_r    <= send_sel_nxt;
      fwd_mask_r    <= fwd_mask_nxt;
    end
  end

  // Line, data, mask and the older entry's index are qualified by the valid
  // and behind bits, and the forward data by its mask, so none of them needs a
  // reset.
  always_ff @(posedge i_clk) begin
    line_r     <= line_nxt;
    data_r     <= data_nxt;
    mask_r     <= mask_nxt;
    ahead_r    <= ahead_nxt;
    fwd_data_r <= fwd_data_nxt;
  end

  // ASSERTIONS
  entry_vec_t oldest_valid;
  assign oldest_valid = oldest_of(valid_r, older_r);

  for (genvar i = 0; i < CSB_ENTRIES; i++) begin : g_entry_checks
    for (genvar j = i + 1; j < CSB_ENTRIES; j++) begin : g_pair_checks
      // Exactly one entry of a pair on one line is behind, so no line has three
      a_two_entries_per_line :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          valid_r[i] && valid_r[j] && line_r[i] == line_r[j] |-> behind_r[i] != behind_r[j]);

      a_age_order_total :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          valid_r[i] && valid_r[j] |-> older_r[i][j] != older_r[j][i]);
    end

    a_behind_an_older_closed_entry :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        valid_r[i] && behind_r[i] |->
        valid_r[ahead_r[i]] && !behind_r[ahead_r[i]] && state_r[ahead_r[i]] != CSB_OPEN &&
        line_r[ahead_r[i]] == line_r[i] && older_r[ahead_r[i]][i]);

    a_freed_only_by_done :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        valid_r[i] && !(i_wr_resp_valid && (i_wr_resp_entry == CSB_IDX_W'(i)) &&
                        (i_wr_resp_status == CSB_WR_DONE)) |=> valid_r[i]);

    a_sent_only_after_accept :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        valid_r[i] && state_r[i] != CSB_SENT && !send_accept[i] |=>
        !valid_r[i] || state_r[i] != CSB_SENT);

    a_never_reopens :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        valid_r[i] && state_r[i] != CSB_OPEN && !alloc_en[i] |=>
        !valid_r[i] || state_r[i] != CSB_OPEN);

    for (genvar j = 0; j < CSB_ENTRIES; j++) begin : g_older_checks
      if (j != i) begin : g_other
        a_close_in_age_order :
        assert property (@(posedge i_clk) disable iff (!i_rst_n)
            lazy_close[i] && closable[j] |-> !older_r[j][i]);

        a_send_in_age_order :
        assert property (@(posedge i_clk) disable iff (!i_rst_n)
            send_sel_nxt[i] && sendable_nxt[j] && !(o_wr_valid && !i_wr_ready) |-> !older_r[j][i]);
      end
    end
  end

  a_answer_only_for_sent :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_wr_resp_valid |-> is_sent[i_wr_resp_entry]);

  a_answer_status_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_wr_resp_valid |-> i_wr_resp_status inside {CSB_WR_DONE, CSB_WR_MSHR, CSB_WR_RETRY});

  a_one_open_entry_per_line :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(drain_open));

  a_no_third_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) drain_pair_closed |-> !o_drain_ready);

  a_behind_never_sent :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (send_sel_r & behind_r) == '0);

  a_request_one_hot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(send_sel_r));

  a_request_is_closed_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (send_sel_r & ~is_closed) == '0);

  // verilog_format: off
  a_request_held_until_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_wr_valid && !i_wr_ready |=> $stable(send_sel_r));
  // verilog_format: on

  a_head_is_oldest :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) head_r == oldest_valid);

  a_one_lazy_close_a_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(lazy_close));

  a_mask_not_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) drain_accept |-> i_drain_mask != '0);

endmodule
