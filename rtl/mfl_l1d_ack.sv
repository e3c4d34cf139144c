// CompAck timing of the MSHRs and channel E.
module mfl_l1d_ack
  import mfl_pkg::*;
#(
    parameter  int LOAD_PIPES      = BUILD_CFG.load_pipes,
    parameter  int LQ_ENTRIES      = BUILD_CFG.lq_entries,
    parameter  int MSHRS           = BUILD_CFG.mshrs,
    parameter  int WB_BUFFERS      = BUILD_CFG.wb_buffers,
    parameter  int CSB_ENTRIES     = BUILD_CFG.csb_entries,
    parameter  int ACK_WAIT_CYCLES = 32,
    localparam int LQ_PTR_W        = $clog2(LQ_ENTRIES) + 1,
    localparam int MSHR_IDX_W      = $clog2(MSHRS),
    localparam int CSB_IDX_W       = $clog2(CSB_ENTRIES),
    localparam int TIMER_W         = $clog2(ACK_WAIT_CYCLES + 1),
    localparam int L2_SOURCE_W     = (MSHRS > WB_BUFFERS) ? $clog2(MSHRS) : $clog2(WB_BUFFERS)
) (
    input logic i_clk,
    input logic i_rst_n,

    // ALLOCATION IN C2
    input logic                  i_alloc_valid,
    input logic [MSHR_IDX_W-1:0] i_alloc_mshr,
    input logic                  i_alloc_csb_head,
    input logic [ CSB_IDX_W-1:0] i_alloc_csb_entry,
    input logic                  i_alloc_atom,
    input logic                  i_alloc_oldest_load,
    input logic [  LQ_PTR_W-1:0] i_alloc_lq_ptr,

    // OLDEST LOAD MERGED INTO A BUSY MSHR IN C2
    input logic                  i_merge_oldest_load,
    input logic [MSHR_IDX_W-1:0] i_merge_mshr,

    // GRANTS AND FILLS
    input logic [     MSHRS-1:0]                  i_grant,
    input logic                                   i_fill_done_valid,
    input logic [MSHR_IDX_W-1:0]                  i_fill_done_mshr,
    input logic [     MSHRS-1:0][LINE_ADDR_W-1:0] i_lines,

    // REQUESTER ATTEMPTS
    input logic                                i_csb_use_valid,
    input logic [ CSB_IDX_W-1:0]               i_csb_use_entry,
    input logic [     MSHRS-1:0]               i_csb_use_hits,
    input logic                                i_atom_use_valid,
    input logic [     MSHRS-1:0]               i_atom_use_hits,
    input logic [LOAD_PIPES-1:0]               i_load_rd_valid,
    input logic [LOAD_PIPES-1:0][LQ_PTR_W-1:0] i_load_rd_lq_ptr,
    input logic                                i_oldest_valid,
    input logic [  LQ_PTR_W-1:0]               i_oldest_lq_ptr,
    input logic                                i_oldest_kill,

    output logic [MSHRS-1:0] o_owed,

    // L2 CHANNEL E
    output logic                   o_l2e_valid,
    output logic [LINE_ADDR_W-1:0] o_l2e_addr,
    output logic [L2_SOURCE_W-1:0] o_l2e_source
);

  // PER-MSHR STATE
  logic [     MSHRS-1:0]                owed_r;  // granted, CompAck not yet sent
  logic [     MSHRS-1:0]                csb_wait_r;  // held for the store buffer head
  logic [     MSHRS-1:0]                load_wait_r;  // held for the oldest load
  logic [     MSHRS-1:0]                atom_wait_r;  // held for the next atomic request
  logic [     MSHRS-1:0]                filled_r;  // fill complete, held for its requester
  logic [     MSHRS-1:0]                due_r;
  logic [     MSHRS-1:0][CSB_IDX_W-1:0] csb_entry_r;
  logic [     MSHRS-1:0][ LQ_PTR_W-1:0] lq_ptr_r;
  logic [     MSHRS-1:0][  TIMER_W-1:0] timer_r;

  logic [LOAD_PIPES-1:0]                load_rd_valid_r;
  logic [LOAD_PIPES-1:0][ LQ_PTR_W-1:0] load_rd_lq_ptr_r;

  // Load reads arrive late in E2, so they are compared a cycle later.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      load_rd_valid_r <= '0;
    end else begin
      load_rd_valid_r <= i_load_rd_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    load_rd_lq_ptr_r <= i_load_rd_lq_ptr;
  end

  // RELEASE CONDITIONS
  logic [MSHRS-1:0] load_gone;
  logic [MSHRS-1:0] load_used;
  logic [MSHRS-1:0] csb_used;
  logic [MSHRS-1:0] atom_used;
  logic [MSHRS-1:0] timed_out;
  logic [MSHRS-1:0] release_now;

  always_comb begin
    for (int mshr = 0; mshr < MSHRS; mshr++) begin
      load_gone[mshr] = !i_oldest_valid || (i_oldest_lq_ptr != lq_ptr_r[mshr]) || i_oldest_kill;
      load_used[mshr] = 1'b0;
      for (int pipe = 0; pipe < LOAD_PIPES; pipe++) begin
        if (load_rd_valid_r[pipe] && load_rd_lq_ptr_r[pipe] == lq_ptr_r[mshr]) begin
          load_used[mshr] = 1'b1;
        end
      end
      csb_used[mshr] = i_csb_use_valid && i_csb_use_hits[mshr]
          && (i_csb_use_entry == csb_entry_r[mshr]);
      atom_used[mshr] = i_atom_use_valid && i_atom_use_hits[mshr];
      timed_out[mshr] = timer_r[mshr] == TIMER_W'(ACK_WAIT_CYCLES);
      release_now[mshr] = filled_r[mshr] && (timed_out[mshr]
          || (load_wait_r[mshr] && (load_gone[mshr] || load_used[mshr]))
          || (csb_wait_r[mshr] && csb_used[mshr]) || (atom_wait_r[mshr] && atom_used[mshr]));
    end
  end

  // CHANNEL E PICK
  logic [MSHRS-1:0] send;
  logic             send_any;

  always_comb begin
    send = '0;
    for (int mshr = MSHRS - 1; mshr >= 0; mshr--) begin
      if (due_r[mshr]) begin
        send = '0;
        send[mshr] = 1'b1;
      end
    end
  end

  assign send_any = |due_r;

  // NEXT STATE
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      owed_r      <= '0;
      csb_wait_r  <= '0;
      load_wait_r <= '0;
      atom_wait_r <= '0;
      filled_r    <= '0;
      due_r       <= '0;
    end else begin
      for (int mshr = 0; mshr < MSHRS; mshr++) begin
        if (i_alloc_valid && i_alloc_mshr == MSHR_IDX_W'(mshr)) begin
          owed_r[mshr]      <= 1'b0;
          csb_wait_r[mshr]  <= i_alloc_csb_head;
          load_wait_r[mshr] <= i_alloc_oldest_load;
          atom_wait_r[mshr] <= i_alloc_atom;
          filled_r[mshr]    <= 1'b0;
          due_r[mshr]       <= 1'b0;
        end else begin
          if (i_grant[mshr]) begin
            owed_r[mshr] <= 1'b1;
          end else if (send[mshr]) begin
            owed_r[mshr] <= 1'b0;
          end

          // A load that leaves before the fill needs no hold.
          if (load_wait_r[mshr] && load_gone[mshr] && !filled_r[mshr]) begin
            load_wait_r[mshr] <= 1'b0;
          end
          if (i_merge_oldest_load && i_merge_mshr == MSHR_IDX_W'(mshr) && !csb_wait_r[mshr]
              && !atom_wait_r[mshr]) begin
            load_wait_r[mshr] <= 1'b1;
          end

          if (i_fill_done_valid && i_fill_done_mshr == MSHR_IDX_W'(mshr)) begin
            if (csb_wait_r[mshr] || atom_wait_r[mshr] || (load_wait_r[mshr] && !load_gone[mshr])) begin
              filled_r[mshr] <= 1'b1;
            end else begin
              due_r[mshr] <= 1'b1;
            end
          end else if (release_now[mshr]) begin
            filled_r[mshr]    <= 1'b0;
            csb_wait_r[mshr]  <= 1'b0;
            load_wait_r[mshr] <= 1'b0;
            atom_wait_r[mshr] <= 1'b0;
            due_r[mshr]       <= 1'b1;
          end else if (send[mshr]) begin
            due_r[mshr] <= 1'b0;
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int mshr = 0; mshr < MSHRS; mshr++) begin
      if (i_alloc_valid && i_alloc_mshr == MSHR_IDX_W'(mshr)) begin
        csb_entry_r[mshr] <= i_alloc_csb_entry;
        lq_ptr_r[mshr]    <= i_alloc_lq_ptr;
      end else if (i_merge_oldest_load && i_merge_mshr == MSHR_IDX_W'(mshr)
                   && !csb_wait_r[mshr] && !atom_wait_r[mshr] && !load_wait_r[mshr]) begin
        lq_ptr_r[mshr] <= i_alloc_lq_ptr;
      end
      if (!filled_r[mshr]) begin
        timer_r[mshr] <= '0;
      end else if (!timed_out[mshr]) begin
        timer_r[mshr] <= timer_r[mshr] + 1'b1;
      end
    end
  end

  assign o_owed = owed_r;

  // CHANNEL E
  logic                   e_valid_r;
  logic [LINE_ADDR_W-1:0] e_addr_r;
  logic [ MSHR_IDX_W-1:0] e_mshr_r;
  logic [ MSHR_IDX_W-1:0] send_mshr;

  always_comb begin
    send_mshr = '0;
    for (int mshr = 0; mshr < MSHRS; mshr++) begin
      if (send[mshr]) begin
        send_mshr = MSHR_IDX_W'(mshr);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      e_valid_r <= 1'b0;
    end else begin
      e_valid_r <= send_any;
    end
  end

  always_ff @(posedge i_clk) begin
    if (send_any) begin
      e_addr_r <= i_lines[send_mshr];
      e_mshr_r <= send_mshr;
    end
  end

  assign o_l2e_valid  = e_valid_r;
  assign o_l2e_addr   = e_addr_r;
  assign o_l2e_source = L2_SOURCE_W'(e_mshr_r);

  // ASSERTIONS
  // Cycles from fill completion to CompAck, counted for the bound check.
  localparam int ACK_BOUND = ACK_WAIT_CYCLES + MSHRS + 2;
  localparam int AGE_W = $clog2(ACK_BOUND + 2);
  logic [MSHRS-1:0]            fill_seen_r;
  logic [MSHRS-1:0][AGE_W-1:0] age_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fill_seen_r <= '0;
    end else begin
      for (int mshr = 0; mshr < MSHRS; mshr++) begin
        if (i_fill_done_valid && i_fill_done_mshr == MSHR_IDX_W'(mshr)) begin
          fill_seen_r[mshr] <= 1'b1;
        end else if (send[mshr]) begin
          fill_seen_r[mshr] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int mshr = 0; mshr < MSHRS; mshr++) begin
      if (!fill_seen_r[mshr]) begin
        age_r[mshr] <= '0;
      end else if (age_r[mshr] != '1) begin
        age_r[mshr] <= age_r[mshr] + 1'b1;
      end
    end
  end

  for (genvar mshr = 0; mshr < MSHRS; mshr++) begin : g_ack_checks
    ack_bound_a :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) age_r[mshr] <= AGE_W'(ACK_BOUND));
    fill_owed_a :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_fill_done_valid && i_fill_done_mshr == MSHR_IDX_W'(mshr) |-> owed_r[mshr]);
    merge_before_fill_a :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_merge_oldest_load && i_merge_mshr == MSHR_IDX_W'(mshr) |-> !filled_r[mshr] && !due_r[mshr]);
    one_requester_a :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
        {csb_wait_r[mshr], atom_wait_r[mshr]}
    ));
    alloc_settled_a :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_alloc_valid && i_alloc_mshr == MSHR_IDX_W'(mshr)
        |-> !owed_r[mshr] && !due_r[mshr] && !filled_r[mshr]);
  end

endmodule
