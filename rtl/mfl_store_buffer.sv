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

    output logic o_empty
);

  // PORTS NOT YET USED
  assign o_wr_head = 1'b0;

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
  age_matrix_t                                        older_r;  // [i][j]: i was allocated before j
  age_matrix_t                                        older_nxt;

  // STATE DECODE
  entry_vec_t                                         is_open;
  entry_vec_t                                         is_closed;
  entry_vec_t                                         is_sent;
  logic        [      CSB_CNT_W-1:0]                  in_use;

  // DRAIN
  logic        [    LINE_ADDR_W-1:0]                  drain_line;
  logic        [DWORD_IN_LINE_W-1:0]                  drain_pos;
  logic        [     LINE_BYTES-1:0]                  drain_line_mask;
  logic        [         LINE_W-1:0]                  drain_line_data;
  entry_vec_t                                         drain_hit;
  entry_vec_t                                         free_pick;
  logic                                               drain_accept;
  entry_vec_t                                         merge_en;
  entry_vec_t                                         alloc_en;

  // CLOSE
  logic                                               force_close;
  logic                                               crowded;
  entry_vec_t                                         close_pick;
  entry_vec_t                                         close_due;
  entry_vec_t                                         close_en;

  // SEND AND ANSWER
  entry_vec_t                                         send_sel_r;
  entry_vec_t                                         send_sel_nxt;
  entry_vec_t                                         send_accept;
  entry_vec_t                                         closed_nxt;
  entry_vec_t                                         resp_hit;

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

  // DRAIN MATCH
  assign drain_line      = i_drain_dword[DWORD_ADDR_W-1:DWORD_IN_LINE_W];
  assign drain_pos       = i_drain_dword[DWORD_IN_LINE_W-1:0];
  assign drain_line_mask = LINE_BYTES'(i_drain_mask) << (DWORD_BYTES * drain_pos);
  assign drain_line_data = {DWORDS_PER_LINE{i_drain_data}};

  always_comb begin
    free_pick = '0;
    for (int i = CSB_ENTRIES - 1; i >= 0; i--) begin
      drain_hit[i] = valid_r[i] && (line_r[i] == drain_line);
      if (!valid_r[i]) begin
        free_pick = '0;
        free_pick[i] = 1'b1;
      end
    end
  end

  // A store to a line whose entry has closed waits until that write is done,
  // so a line never has two entries.
  assign o_drain_ready = (|drain_hit) ? |(drain_hit & is_open) : |free_pick;
  assign drain_accept  = i_drain_valid && o_drain_ready;
  assign merge_en      = drain_accept ? drain_hit : '0;
  assign alloc_en      = (drain_accept && !(|drain_hit)) ? free_pick : '0;

  // CLOSE DECISION
  // No barrier, probe or eviction request port exists yet, so nothing forces
  // a close. A forced close takes the oldest open entry first, which writes
  // every entry ahead of the one the request needs.
  assign force_close   = 1'b0;
  assign crowded       = in_use > CSB_CNT_W'(CSB_ENTRIES / 2);
  assign close_pick    = oldest_of(is_open, older_r);

  always_comb begin
    for (int i = 0; i < CSB_ENTRIES; i++) begin
      close_due[i] = (&mask_r[i]) || (open_cycles_r[i] == OPEN_CNT_W'(OPEN_LIMIT - 1));
    end
  end

  assign close_en = close_pick & (close_due | {CSB_ENTRIES{crowded || force_close}});

  // ANSWER DECODE
  always_comb begin
    resp_hit = '0;
    if (i_wr_resp_valid) begin
      resp_hit[i_wr_resp_entry] = 1'b1;
    end
  end

  assign send_accept = (o_wr_valid && i_wr_ready) ? send_sel_r : '0;

  // ENTRY UPDATE
  always_comb begin
    valid_nxt       = valid_r;
    state_nxt       = state_r;
    line_nxt        = line_r;
    data_nxt        = data_r;
    mask_nxt        = mask_r;
    open_cycles_nxt = open_cycles_r;
    mshr_nxt        = mshr_r;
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

      // New entry
      if (alloc_en[i]) begin
        valid_nxt[i]       = 1'b1;
        state_nxt[i]       = CSB_OPEN;
        line_nxt[i]        = drain_line;
        mask_nxt[i]        = '0;
        open_cycles_nxt[i] = '0;
        for (int j = 0; j < CSB_ENTRIES; j++) begin
          older_nxt[i][j] = 1'b0;
          older_nxt[j][i] = valid_r[j];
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
  // entry that turns closed while another is waiting for ready goes next.
  always_comb begin
    for (int i = 0; i < CSB_ENTRIES; i++) begin
      closed_nxt[i] = valid_nxt[i] && (state_nxt[i] == CSB_CLOSED);
    end
    if (o_wr_valid && !i_wr_ready) begin
      send_sel_nxt = send_sel_r;
    end else begin
      send_sel_nxt = oldest_of(closed_nxt, older_r);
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

  // LOAD SEARCH
  always_comb begin
    for (int p = 0; p < LOAD_PIPES; p++) begin
      fwd_mask_nxt[p] = '0;
      fwd_data_nxt[p] = '0;
      for (int i = 0; i < CSB_ENTRIES; i++) begin
        if (i_search_valid[p] && valid_r[i] &&
            (line_r[i] == i_search_dword[p][DWORD_ADDR_W-1:DWORD_IN_LINE_W])) begin
          fwd_mask_nxt[p] = fwd_mask_nxt[p] |
              mask_r[i][DWORD_BYTES*i_search_dword[p][DWORD_IN_LINE_W-1:0]+:DWORD_BYTES];
          fwd_data_nxt[p] = fwd_data_nxt[p] |
              data_r[i][XLEN*i_search_dword[p][DWORD_IN_LINE_W-1:0]+:XLEN];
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
      older_r       <= '0;
      send_sel_r    <= '0;
      fwd_mask_r    <= '0;
    end else begin
      valid_r       <= valid_nxt;
      state_r       <= state_nxt;
      open_cycles_r <= open_cycles_nxt;
      mshr_r        <= mshr_nxt;
      older_r       <= older_nxt;
      send_sel_r    <= send_sel_nxt;
      fwd_mask_r    <= fwd_mask_nxt;
    end
  end

  // Line, data and mask are qualified by the valid bits, and the forward data
  // by its mask, so none of them needs a reset.
  always_ff @(posedge i_clk) begin
    line_r     <= line_nxt;
    data_r     <= data_nxt;
    mask_r     <= mask_nxt;
    fwd_data_r <= fwd_data_nxt;
  end

  // ASSERTIONS
  for (genvar i = 0; i < CSB_ENTRIES; i++) begin : g_entry_checks
    for (genvar j = i + 1; j < CSB_ENTRIES; j++) begin : g_pair_checks
      a_one_entry_per_line :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          valid_r[i] && valid_r[j] |-> line_r[i] != line_r[j]);

      a_age_order_total :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          valid_r[i] && valid_r[j] |-> older_r[i][j] != older_r[j][i]);
    end

    a_merge_only_open :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        drain_accept && drain_hit[i] |-> state_r[i] == CSB_OPEN);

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
        valid_r[i] && state_r[i] != CSB_OPEN |=> !valid_r[i] || state_r[i] != CSB_OPEN);

    for (genvar j = 0; j < CSB_ENTRIES; j++) begin : g_older_checks
      if (j != i) begin : g_other
        a_close_in_age_order :
        assert property (@(posedge i_clk) disable iff (!i_rst_n)
            close_en[i] && is_open[j] |-> !older_r[j][i]);

        a_send_in_age_order :
        assert property (@(posedge i_clk) disable iff (!i_rst_n)
            send_sel_nxt[i] && closed_nxt[j] && !(o_wr_valid && !i_wr_ready) |-> !older_r[j][i]);
      end
    end
  end

  a_answer_only_for_sent :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_wr_resp_valid |-> is_sent[i_wr_resp_entry]);

  a_answer_status_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_wr_resp_valid |-> i_wr_resp_status inside {CSB_WR_DONE, CSB_WR_MSHR, CSB_WR_RETRY});

  a_no_drain_to_closed_line :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      |(drain_hit & ~is_open) |-> !o_drain_ready);

  a_request_one_hot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(send_sel_r));

  a_request_is_closed_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (send_sel_r & ~is_closed) == '0);

  // verilog_format: off
  a_request_held_until_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_wr_valid && !i_wr_ready |=> $stable(send_sel_r));
  // verilog_format: on

  a_one_close_a_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(close_en));

  a_mask_not_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) drain_accept |-> i_drain_mask != '0);

endmodule
