// Probe queue of the L1 data cache and the sharing of channel C.
module mfl_l1d_probe
  import mfl_pkg::*;
#(
    parameter  int MSHRS         = BUILD_CFG.mshrs,
    parameter  int WB_BUFFERS    = BUILD_CFG.wb_buffers,
    parameter  int PROBE_ENTRIES = 4,
    localparam int PROBE_IDX_W   = $clog2(PROBE_ENTRIES),
    localparam int PROBE_PTR_W   = PROBE_IDX_W + 1,
    localparam int L2_SOURCE_W   = (MSHRS > WB_BUFFERS) ? $clog2(MSHRS) : $clog2(WB_BUFFERS)
) (
    input logic i_clk,
    input logic i_rst_n,

    // L2 CHANNEL B
    input  logic                      i_l2b_valid,
    output logic                      o_l2b_ready,
    input  l2b_op_e                   i_l2b_opcode,
    input  logic    [LINE_ADDR_W-1:0] i_l2b_addr,

    // PROBE TO THE ARBITER
    output logic                   o_req_valid,
    output logic [LINE_ADDR_W-1:0] o_req_line,
    output logic                   o_req_invalidate,
    output logic [PROBE_IDX_W-1:0] o_req_entry,
    input  logic                   i_req_accept,

    // RESERVED LINE
    input  logic                   i_hold_valid,
    input  logic [LINE_ADDR_W-1:0] i_hold_line,
    input  logic [LINE_ADDR_W-1:0] i_match_line,
    output logic                   o_match_waiting,

    // OUTCOME IN C2
    input logic                   i_resolve_valid,
    input logic [PROBE_IDX_W-1:0] i_resolve_entry,
    input logic                   i_resolve_data,
    input logic [      MSHRS-1:0] i_resolve_wait,

    // LINE DATA IN C4
    input logic                   i_data_valid,
    input logic [PROBE_IDX_W-1:0] i_data_entry,
    input logic [     LINE_W-1:0] i_data,

    // WRITEBACKS THAT LEFT ON C
    input logic [MSHRS-1:0] i_wb_sent,

    // WRITEBACK MESSAGES
    input  logic                   i_wb_want,
    input  logic                   i_wb_front,
    output logic                   o_wb_start_ok,
    input  logic                   i_wb_valid,
    output logic                   o_wb_ready,
    input  logic [LINE_ADDR_W-1:0] i_wb_addr,
    input  logic [L2_SOURCE_W-1:0] i_wb_source,
    input  logic                   i_wb_beat,
    input  logic [     BEAT_W-1:0] i_wb_data,

    // L2 CHANNEL C
    output logic                      o_l2c_valid,
    input  logic                      i_l2c_ready,
    output l2c_op_e                   o_l2c_opcode,
    output logic    [LINE_ADDR_W-1:0] o_l2c_addr,
    output logic    [L2_SOURCE_W-1:0] o_l2c_source,
    output logic                      o_l2c_beat,
    output logic    [     BEAT_W-1:0] o_l2c_data
);

  // ENTRIES
  // Probes are taken from B at the tail, enter the controller in order from
  // the issue pointer and are answered in order from the head.
  logic [PROBE_ENTRIES-1:0]                  invalidate_r;
  logic [PROBE_ENTRIES-1:0][LINE_ADDR_W-1:0] line_r;
  logic [PROBE_ENTRIES-1:0]                  resolved_r;
  logic [PROBE_ENTRIES-1:0]                  with_data_r;
  logic [PROBE_ENTRIES-1:0]                  data_valid_r;
  logic [PROBE_ENTRIES-1:0][      MSHRS-1:0] wait_r;  // Writebacks that must leave first
  logic [PROBE_ENTRIES-1:0][     LINE_W-1:0] data_r;

  logic [  PROBE_PTR_W-1:0]                  tail_r;
  logic [  PROBE_PTR_W-1:0]                  issue_r;
  logic [  PROBE_PTR_W-1:0]                  head_r;
  logic                                      ready_r;

  logic [  PROBE_IDX_W-1:0]                  tail_idx;
  logic [  PROBE_IDX_W-1:0]                  issue_idx;
  logic [  PROBE_IDX_W-1:0]                  head_idx;
  logic                                      accept;
  logic                                      answer_done;
  logic [  PROBE_PTR_W-1:0]                  tail_nxt;
  logic [  PROBE_PTR_W-1:0]                  head_nxt;
  logic [  PROBE_PTR_W-1:0]                  count_nxt;

  assign tail_idx  = tail_r[PROBE_IDX_W-1:0];
  assign issue_idx = issue_r[PROBE_IDX_W-1:0];
  assign head_idx  = head_r[PROBE_IDX_W-1:0];

  assign accept    = i_l2b_valid && ready_r;
  assign tail_nxt  = tail_r + PROBE_PTR_W'(accept);
  assign head_nxt  = head_r + PROBE_PTR_W'(answer_done);
  assign count_nxt = tail_nxt - head_nxt;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tail_r  <= '0;
      issue_r <= '0;
      head_r  <= '0;
      ready_r <= 1'b1;
    end else begin
      tail_r  <= tail_nxt;
      issue_r <= issue_r + PROBE_PTR_W'(i_req_accept);
      head_r  <= head_nxt;
      ready_r <= count_nxt != PROBE_PTR_W'(PROBE_ENTRIES);
    end
  end

  assign o_l2b_ready = ready_r;

  // TO THE ARBITER
  // A probe to the line held by the LR window stays at the issue pointer, and
  // the probes behind it wait so that answers keep their order.
  logic [PROBE_ENTRIES-1:0] waiting;
  logic [PROBE_ENTRIES-1:0] held;
  logic [PROBE_ENTRIES-1:0] matching;

  always_comb begin
    for (int entry = 0; entry < PROBE_ENTRIES; entry++) begin
      waiting[entry] = PROBE_PTR_W'(PROBE_IDX_W'(PROBE_IDX_W'(entry) - issue_idx))
          < PROBE_PTR_W'(tail_r - issue_r);
      held[entry] = line_r[entry] == i_hold_line;
      matching[entry] = waiting[entry] && (line_r[entry] == i_match_line);
    end
  end

  assign o_match_waiting  = |matching;
  assign o_req_valid      = (issue_r != tail_r) && !(i_hold_valid && held[issue_idx]);
  assign o_req_line       = line_r[issue_idx];
  assign o_req_invalidate = invalidate_r[issue_idx];
  assign o_req_entry      = issue_idx;

  // ENTRY UPDATES
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      resolved_r   <= '0;
      data_valid_r <= '0;
    end else begin
      if (accept) begin
        resolved_r[tail_idx]   <= 1'b0;
        data_valid_r[tail_idx] <= 1'b0;
      end
      if (i_resolve_valid) begin
        resolved_r[i_resolve_entry] <= 1'b1;
      end
      if (i_data_valid) begin
        data_valid_r[i_data_entry] <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int entry = 0; entry < PROBE_ENTRIES; entry++) begin
      wait_r[entry] <= wait_r[entry] & ~i_wb_sent;
    end
    if (accept) begin
      line_r[tail_idx]       <= i_l2b_addr;
      invalidate_r[tail_idx] <= i_l2b_opcode == B_PROBE_INVALIDATE;
    end
    if (i_resolve_valid) begin
      with_data_r[i_resolve_entry] <= i_resolve_data;
      wait_r[i_resolve_entry]      <= i_resolve_wait & ~i_wb_sent;
    end
    if (i_data_valid) begin
      data_r[i_data_entry] <= i_data;
    end
  end

  // CHANNEL C
  // An answer and a Writeback alternate when both are waiting, except that a
  // Writeback which holds back the oldest load's read goes first. The answer
  // at the head waits for every Writeback that its probe found not yet sent.
  logic answer_busy_r;
  logic answer_beat_r;
  logic last_answer_r;
  logic head_ready;
  logic line_idle;
  logic answer_start;

  assign head_ready = (head_r != issue_r) && resolved_r[head_idx] && (wait_r[head_idx] == '0)
      && (!with_data_r[head_idx] || data_valid_r[head_idx]);
  assign line_idle = !answer_busy_r && !i_wb_valid;
  assign answer_start = line_idle && head_ready && !(i_wb_want && (last_answer_r || i_wb_front));
  assign answer_done = answer_busy_r && i_l2c_ready && (answer_beat_r || !with_data_r[head_idx]);
  assign o_wb_start_ok = line_idle && !answer_start;
  assign o_wb_ready = i_l2c_ready && !answer_busy_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      answer_busy_r <= 1'b0;
      answer_beat_r <= 1'b0;
      last_answer_r <= 1'b0;
    end else begin
      if (answer_start) begin
        answer_busy_r <= 1'b1;
        answer_beat_r <= 1'b0;
      end else if (answer_done) begin
        answer_busy_r <= 1'b0;
      end else if (answer_busy_r && i_l2c_ready) begin
        answer_beat_r <= 1'b1;
      end
      if (answer_start) begin
        last_answer_r <= 1'b1;
      end else if (o_wb_start_ok && i_wb_want) begin
        last_answer_r <= 1'b0;
      end
    end
  end

  always_comb begin
    if (answer_busy_r) begin
      o_l2c_valid  = 1'b1;
      o_l2c_opcode = with_data_r[head_idx] ? C_PROBE_ACK_DATA : C_PROBE_ACK;
      o_l2c_addr   = line_r[head_idx];
      o_l2c_source = '0;
      o_l2c_beat   = answer_beat_r;
      o_l2c_data   = data_r[head_idx][answer_beat_r*BEAT_W+:BEAT_W];
    end else begin
      o_l2c_valid  = i_wb_valid;
      o_l2c_opcode = C_WRITEBACK;
      o_l2c_addr   = i_wb_addr;
      o_l2c_source = i_wb_source;
      o_l2c_beat   = i_wb_beat;
      o_l2c_data   = i_wb_data;
    end
  end

  // ASSERTIONS
  logic [PROBE_PTR_W-1:0] count;
  assign count = tail_r - head_r;

  count_bound_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count <= PROBE_PTR_W'(PROBE_ENTRIES));
  issue_between_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) PROBE_PTR_W'(issue_r - head_r) <= count);
  accept_issued_only_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_req_accept |-> o_req_valid);
  resolve_in_order_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_resolve_valid |-> !resolved_r[i_resolve_entry]);
  data_expected_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_data_valid |-> resolved_r[i_data_entry] && with_data_r[i_data_entry]
      && !data_valid_r[i_data_entry]);
  c_one_owner_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(answer_busy_r && i_wb_valid));
  c_hold_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_l2c_valid && !i_l2c_ready |=> o_l2c_valid && $stable(
      {o_l2c_opcode, o_l2c_addr, o_l2c_source, o_l2c_beat, o_l2c_data}
  ));
  c_second_beat_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_l2c_valid && i_l2c_ready && !o_l2c_beat && o_l2c_opcode != C_PROBE_ACK
      |=> o_l2c_valid && o_l2c_beat && $stable(
      {o_l2c_opcode, o_l2c_addr, o_l2c_source}
  ));
  probe_ack_single_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_l2c_valid && o_l2c_opcode == C_PROBE_ACK |-> !o_l2c_beat);

endmodule
