// Miss requests of the load queue and its oldest unfinished load.
module mfl_lq_miss
  import mfl_pkg::*;
#(
    parameter  int LQ_ENTRIES = BUILD_CFG.lq_entries,
    parameter  int MSHRS      = BUILD_CFG.mshrs,
    parameter  int ROB_ID_W   = ROB_ID_W_DEFAULT,
    localparam int LQ_IDX_W   = $clog2(LQ_ENTRIES),
    localparam int LQ_PTR_W   = LQ_IDX_W + 1,
    localparam int MSHR_IDX_W = $clog2(MSHRS)
) (
    input logic i_clk,
    input logic i_rst_n,

    // ENTRIES
    input logic [LQ_ENTRIES-1:0]                  i_miss_cand,
    input logic [LQ_ENTRIES-1:0]                  i_open,
    input logic [LQ_ENTRIES-1:0]                  i_kill,
    input logic [LQ_ENTRIES-1:0][   LQ_PTR_W-1:0] i_entry_ptr,
    input logic [LQ_ENTRIES-1:0][   ROB_ID_W-1:0] i_entry_rob_id,
    input logic [LQ_ENTRIES-1:0][LINE_ADDR_W-1:0] i_entry_line,
    input logic [LQ_ENTRIES-1:0]                  i_line_wait,
    input logic [LQ_ENTRIES-1:0]                  i_mshr_wait,
    input logic [LQ_ENTRIES-1:0]                  i_ask_soon,
    input logic [LQ_ENTRIES-1:0][ MSHR_IDX_W-1:0] i_entry_mshr,
    input logic [  LQ_IDX_W-1:0]                  i_head_idx,

    // MISS REQUEST
    output logic                   o_miss_req_valid,
    input  logic                   i_miss_req_ready,
    output logic [   LQ_IDX_W-1:0] o_miss_req_idx,
    output logic [LINE_ADDR_W-1:0] o_miss_req_line,
    output logic                   o_miss_req_oldest,

    // OLDEST UNFINISHED LOAD
    output logic                o_oldest_valid,
    output logic [LQ_PTR_W-1:0] o_oldest_ptr,
    output logic [ROB_ID_W-1:0] o_oldest_rob_id,

    // OLDEST LOAD'S LINE
    output logic                   o_oldest_wait_valid,
    output logic [LINE_ADDR_W-1:0] o_oldest_wait_line,
    output logic                   o_oldest_wait_asleep,
    output logic [ MSHR_IDX_W-1:0] o_oldest_wait_mshr
);

  // CANDIDATES
  // The request is picked a cycle ahead and driven from flops, so the flush
  // input reaches the controller's arbiter through no logic. A killed entry is
  // left out of the next pick, but a request registered before the flush still
  // goes out, and its answer finds no waiting entry. The second oldest
  // candidate stands in when the first is accepted in this cycle.
  logic                               miss_req_valid_r;
  logic [   LQ_IDX_W-1:0]             miss_req_idx_r;
  logic [LINE_ADDR_W-1:0]             miss_req_line_r;
  logic                               miss_req_oldest_r;
  logic [ LQ_ENTRIES-1:0][LQ_IDX_W:0] kill_and_idx;
  logic [            1:0]             miss_found;
  logic [            1:0][LQ_IDX_W:0] miss_choice;
  logic                               miss_accept;
  logic                               first_accepted;
  logic                               next_found;
  logic [     LQ_IDX_W:0]             next_choice;
  logic                               miss_req_valid_nxt;
  logic [   LQ_IDX_W-1:0]             miss_req_idx_nxt;
  logic [LINE_ADDR_W-1:0]             miss_req_line_nxt;
  logic                               open_found;
  logic [     LQ_IDX_W:0]             oldest_open_choice;
  logic [   LQ_IDX_W-1:0]             oldest_open_idx;
  logic                               oldest_open_killed;
  logic                               oldest_live;
  logic                               oldest_valid_r;
  logic [   LQ_PTR_W-1:0]             oldest_ptr_r;
  logic [   ROB_ID_W-1:0]             oldest_rob_id_r;
  logic                               wait_valid_r;
  logic [LINE_ADDR_W-1:0]             wait_line_r;
  logic                               wait_asleep_r;
  logic [ MSHR_IDX_W-1:0]             wait_mshr_r;

  always_comb begin
    for (int i = 0; i < LQ_ENTRIES; i++) begin
      kill_and_idx[i] = {i_kill[i], LQ_IDX_W'(i)};
    end
  end

  // OLDEST LOAD'S SET KEPT
  // The controller refuses a request to a set in C1 or C2 whatever its age,
  // so a younger load's request sent just before the oldest load's shuts the
  // oldest out for up to two cycles. While the oldest load with a known line
  // is woken, in a pass or asking, the other candidates of its set wait. The
  // wait ends when the oldest load's request is accepted or it leaves those
  // states, so it is bounded by the oldest load's own progress.
  logic                  ask_soon_r;
  logic [LQ_ENTRIES-1:0] set_kept;
  logic [LQ_ENTRIES-1:0] miss_cand_free;

  always_comb begin
    for (int i = 0; i < LQ_ENTRIES; i++) begin
      set_kept[i] = ask_soon_r && oldest_ptr_r[LQ_IDX_W-1:0] != LQ_IDX_W'(i) &&
          i_entry_line[i][SET_IDX_W-1:0] == wait_line_r[SET_IDX_W-1:0];
    end
    miss_cand_free = i_miss_cand & ~set_kept;
  end

  mfl_lq_age_pick #(
      .ENTRIES(LQ_ENTRIES),
      .PICKS  (2),
      .DATA_W (LQ_IDX_W + 1)
  ) u_miss_pick (
      .i_data (kill_and_idx),
      .i_valid(miss_cand_free),
      .i_start(i_head_idx),
      .o_valid(miss_found),
      .o_data (miss_choice)
  );

  mfl_lq_age_pick #(
      .ENTRIES(LQ_ENTRIES),
      .PICKS  (1),
      .DATA_W (LQ_IDX_W + 1)
  ) u_oldest_open (
      .i_data (kill_and_idx),
      .i_valid(i_open),
      .i_start(i_head_idx),
      .o_valid(open_found),
      .o_data (oldest_open_choice)
  );

  assign oldest_open_idx    = oldest_open_choice[LQ_IDX_W-1:0];
  assign oldest_open_killed = oldest_open_choice[LQ_IDX_W];

  // NEXT REQUEST
  assign miss_accept = miss_req_valid_r && i_miss_req_ready;
  assign first_accepted = miss_accept && miss_choice[0][LQ_IDX_W-1:0] == miss_req_idx_r;
  assign next_found = first_accepted ? miss_found[1] : miss_found[0];
  assign next_choice = first_accepted ? miss_choice[1] : miss_choice[0];
  assign miss_req_valid_nxt = next_found && !next_choice[LQ_IDX_W];
  assign miss_req_idx_nxt = next_choice[LQ_IDX_W-1:0];
  assign miss_req_line_nxt = i_entry_line[miss_req_idx_nxt];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      miss_req_valid_r <= 1'b0;
    end else begin
      miss_req_valid_r <= miss_req_valid_nxt;
    end
  end

  // The oldest flag is taken from this cycle's states, so a load that becomes
  // the oldest in this cycle is flagged from its next request on.
  always_ff @(posedge i_clk) begin
    miss_req_idx_r    <= miss_req_idx_nxt;
    miss_req_line_r   <= miss_req_line_nxt;
    miss_req_oldest_r <= oldest_live && oldest_open_idx == miss_req_idx_nxt;
  end

  assign o_miss_req_valid  = miss_req_valid_r;
  assign o_miss_req_idx    = miss_req_idx_r;
  assign o_miss_req_line   = miss_req_line_r;
  assign o_miss_req_oldest = miss_req_oldest_r;

  // OLDEST UNFINISHED LOAD
  // Registered from this cycle's states, like the oldest flag. A flush that
  // kills the oldest open entry kills every younger one too, so no load is
  // named in the next cycle and no privilege outlives the removed load.
  assign oldest_live = open_found && !oldest_open_killed;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      oldest_valid_r <= 1'b0;
    end else begin
      oldest_valid_r <= oldest_live;
    end
  end

  always_ff @(posedge i_clk) begin
    oldest_ptr_r    <= i_entry_ptr[oldest_open_idx];
    oldest_rob_id_r <= i_entry_rob_id[oldest_open_idx];
  end

  assign o_oldest_valid  = oldest_valid_r;
  assign o_oldest_ptr    = oldest_ptr_r;
  assign o_oldest_rob_id = oldest_rob_id_r;

  // OLDEST LOAD'S LINE
  // Registered with the oldest pointer, so the controller learns in the same
  // cycle which load is the oldest and which line and MSHR it waits for.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wait_valid_r  <= 1'b0;
      wait_asleep_r <= 1'b0;
      ask_soon_r    <= 1'b0;
    end else begin
      wait_valid_r  <= oldest_live && i_line_wait[oldest_open_idx];
      wait_asleep_r <= oldest_live && i_mshr_wait[oldest_open_idx];
      ask_soon_r    <= oldest_live && i_line_wait[oldest_open_idx] && i_ask_soon[oldest_open_idx];
    end
  end

  always_ff @(posedge i_clk) begin
    wait_line_r <= i_entry_line[oldest_open_idx];
    wait_mshr_r <= i_entry_mshr[oldest_open_idx];
  end

  assign o_oldest_wait_valid  = wait_valid_r;
  assign o_oldest_wait_line   = wait_line_r;
  assign o_oldest_wait_asleep = wait_asleep_r;
  assign o_oldest_wait_mshr   = wait_mshr_r;

  // ASSERTIONS
  a_request_is_candidate :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      miss_req_valid_nxt |-> i_miss_cand[miss_req_idx_nxt]);

  a_set_kept_for_oldest :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      miss_req_valid_nxt |-> !set_kept[miss_req_idx_nxt]);

  a_oldest_is_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) open_found |-> i_open[oldest_open_idx]);

  a_asleep_waits_for_line :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wait_asleep_r |-> wait_valid_r);

  a_second_pick_after_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) miss_found[1] |-> miss_found[0]);

endmodule
