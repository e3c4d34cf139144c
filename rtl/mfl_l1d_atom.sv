// Atomic stages of the L1 controller after C2 and the LR reservation.
module mfl_l1d_atom
  import mfl_pkg::*;
#(
    parameter  int L1D_WAYS   = BUILD_CFG.l1d_ways,
    parameter  int MSHRS      = BUILD_CFG.mshrs,
    localparam int MSHR_IDX_W = $clog2(MSHRS),
    localparam int WAY_IDX_W  = $clog2(L1D_WAYS),
    localparam int WINDOW_W   = $clog2(LR_WINDOW_CYCLES + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    // ACCEPTED REQUEST
    input  logic                        i_accept,
    input  uop_kind_e                   i_atom_req_kind,
    input  logic      [ BANK_IDX_W-1:0] i_atom_req_bank,
    input  logic      [  SET_IDX_W-1:0] i_atom_req_set,
    input  logic      [DWORD_BYTES-1:0] i_atom_req_mask,
    input  amo_func_e                   i_atom_req_func,
    input  logic      [       XLEN-1:0] i_atom_req_data,
    output logic                        o_busy,
    output uop_kind_e                   o_kind,
    output logic                        o_hold,
    output logic      [  SET_IDX_W-1:0] o_set,

    // C1 AND C2 OF THE PIPELINE
    input  logic [  SET_IDX_W-1:0] i_c1_set,
    output logic [   L1D_WAYS-1:0] o_window_ways,
    input  logic                   i_c2_atom,
    input  logic                   i_c2_probe,
    input  logic [LINE_ADDR_W-1:0] i_c2_line,
    input  logic [  WAY_IDX_W-1:0] i_c2_hit_way,
    output logic                   o_resv_match,

    // C2 DECISION OF THE ATOMIC
    input logic                          i_run,
    input logic                          i_modify,
    input logic                          i_quick_valid,
    input atom_status_e                  i_quick_status,
    input logic         [MSHR_IDX_W-1:0] i_quick_mshr,
    input logic                          i_sc_fail,

    // READ AND WRITE OF THE DWORD
    output logic                  o_c3_atom,
    input  logic [    LINE_W-1:0] i_rd_data,
    input  logic                  i_fill_wr_valid,
    input  logic [ WAY_IDX_W-1:0] i_fill_wr_way,
    input  logic                  i_fill_wr_beat,
    output logic                  o_writing,
    output logic [ WAY_IDX_W-1:0] o_wr_way,
    output logic [ SET_IDX_W-1:0] o_wr_set,
    output logic [    LINE_W-1:0] o_wr_data,
    output logic [LINE_BYTES-1:0] o_wr_mask,

    // PERFORM AND ANSWER
    output logic                          o_atom_perform,
    input  logic                          i_atom_cancel,
    output logic                          o_atom_resp_valid,
    output atom_status_e                  o_atom_resp_status,
    output logic         [MSHR_IDX_W-1:0] o_atom_resp_mshr,
    output logic         [      XLEN-1:0] o_atom_resp_data,
    output logic                          o_atom_resp_sc_fail,

    // RESERVATION
    input  logic                   i_atom_resv_clear,
    input  logic                   i_probe_match_waiting,
    input  logic                   i_line_event_valid,
    input  logic [LINE_ADDR_W-1:0] i_line_event_line,
    output logic                   o_resv_valid,
    output logic [LINE_ADDR_W-1:0] o_resv_line,
    output logic [  WAY_IDX_W-1:0] o_resv_way,
    output logic                   o_resv_clear,
    output logic                   o_window_open
);

  // REQUEST FIELDS AND STAGES
  uop_kind_e                   atom_kind_r;
  logic      [DWORD_BYTES-1:0] atom_mask_r;
  amo_func_e                   atom_func_r;
  logic      [       XLEN-1:0] atom_data_r;
  logic      [ BANK_IDX_W-1:0] atom_bank_r;
  logic      [  SET_IDX_W-1:0] atom_set_r;
  logic      [  WAY_IDX_W-1:0] atom_way_r;
  logic                        atom_write_r;  // AMO or succeeding SC
  logic                        atom_cancel_r;
  logic                        atom_busy_r;  // from acceptance to the answer
  logic                        c3_atom_r;
  logic                        c4_atom_r;
  logic                        c5_atom_r;
  logic                        wr_atom_r;
  logic      [       XLEN-1:0] atom_old_r;
  logic      [       XLEN-1:0] atom_new_r;
  logic      [       XLEN-1:0] atom_new;
  logic                        atom_hold;  // past C2 and before its write
  logic                        atom_fill_collision;
  logic                        atom_writing;
  logic                        atom_finish;

  // RESERVATION STATE
  logic                        resv_valid_r;
  logic      [LINE_ADDR_W-1:0] resv_line_r;
  logic      [  WAY_IDX_W-1:0] resv_way_r;
  logic      [   WINDOW_W-1:0] window_r;
  logic                        window_open;
  logic                        resv_match;
  logic                        resv_set;
  logic                        resv_clear;

  // ACCEPTED REQUEST
  // One atomic is in the controller at a time, so its fields are kept here
  // from acceptance to its answer instead of moving down the pipeline.
  always_ff @(posedge i_clk) begin
    if (i_accept) begin
      atom_kind_r <= i_atom_req_kind;
      atom_mask_r <= i_atom_req_mask;
      atom_func_r <= (i_atom_req_kind == UOP_SC) ? AMO_SWAP : i_atom_req_func;
      atom_data_r <= i_atom_req_data;
      atom_bank_r <= i_atom_req_bank;
      atom_set_r  <= i_atom_req_set;
    end
    if (i_c2_atom) begin
      atom_way_r   <= i_c2_hit_way;
      atom_write_r <= i_modify;
    end
  end

  // READ, FUNCTION AND WRITE
  // The dword is read in C3 like a victim, registered in C4 and its new
  // value registered after the function in C5, the perform cycle. The write
  // follows from the next cycle, after any fill beat on the same data RAM.
  assign atom_hold = c3_atom_r || c4_atom_r || c5_atom_r || wr_atom_r;
  assign atom_fill_collision = i_fill_wr_valid && (i_fill_wr_way == atom_way_r)
      && (i_fill_wr_beat == atom_bank_r[BANK_IDX_W-1]);
  assign atom_writing = wr_atom_r && atom_write_r && !atom_cancel_r && !atom_fill_collision;
  assign atom_finish = wr_atom_r && !(atom_write_r && !atom_cancel_r && atom_fill_collision);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      c3_atom_r <= 1'b0;
      c4_atom_r <= 1'b0;
      c5_atom_r <= 1'b0;
      wr_atom_r <= 1'b0;
    end else begin
      c3_atom_r <= i_run;
      c4_atom_r <= c3_atom_r;
      c5_atom_r <= c4_atom_r;
      wr_atom_r <= c5_atom_r || (wr_atom_r && !atom_finish);
    end
  end

  mfl_amo_alu u_amo_alu (
      .i_func   (atom_func_r),
      .i_mask   (atom_mask_r),
      .i_old    (atom_old_r),
      .i_operand(atom_data_r),
      .o_new    (atom_new)
  );

  always_ff @(posedge i_clk) begin
    if (c4_atom_r) begin
      atom_old_r <= i_rd_data[atom_bank_r*XLEN+:XLEN];
    end
    if (c5_atom_r) begin
      atom_new_r    <= atom_new;
      atom_cancel_r <= i_atom_cancel;
    end
  end

  assign o_writing = atom_writing;
  assign o_wr_way  = atom_way_r;
  assign o_wr_set  = atom_set_r;
  assign o_wr_data = {(LINE_W / XLEN) {atom_new_r}};
  assign o_wr_mask = LINE_BYTES'(atom_mask_r) << (atom_bank_r * DWORD_BYTES);

  // ANSWER
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      atom_busy_r       <= 1'b0;
      o_atom_resp_valid <= 1'b0;
    end else begin
      if (i_accept) begin
        atom_busy_r <= 1'b1;
      end else if (i_quick_valid || atom_finish) begin
        atom_busy_r <= 1'b0;
      end
      o_atom_resp_valid <= i_quick_valid || atom_finish;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_quick_valid) begin
      o_atom_resp_status  <= i_quick_status;
      o_atom_resp_mshr    <= i_quick_mshr;
      o_atom_resp_sc_fail <= i_sc_fail;
    end else if (atom_finish) begin
      o_atom_resp_status  <= ATOM_DONE;
      o_atom_resp_sc_fail <= 1'b0;
      o_atom_resp_data    <= atom_old_r;
    end
  end

  // RESERVATION
  // An LR opens the window only when no probe to its line waits in the probe
  // queue, so a spinning LR delays a probe by one window at most.
  assign window_open = resv_valid_r && (window_r != '0);
  assign resv_match = resv_valid_r && (resv_line_r == i_c2_line);
  assign resv_set = i_c2_atom && i_run && (atom_kind_r == UOP_LR);
  assign resv_clear = i_atom_resv_clear || (i_c2_atom && atom_kind_r == UOP_SC)
      || (i_c2_probe && resv_match)
      || (i_line_event_valid && i_line_event_line == resv_line_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      resv_valid_r <= 1'b0;
      window_r     <= '0;
    end else if (resv_clear) begin
      resv_valid_r <= 1'b0;
      window_r     <= '0;
    end else if (resv_set) begin
      resv_valid_r <= 1'b1;
      window_r     <= i_probe_match_waiting ? '0 : WINDOW_W'(LR_WINDOW_CYCLES);
    end else if (window_r != '0) begin
      window_r <= window_r - 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (resv_set) begin
      resv_line_r <= i_c2_line;
      resv_way_r  <= i_c2_hit_way;
    end
  end

  // WAY KEPT FROM VICTIMS
  // While the window is open the reserved line's way is kept from victims
  // and counts as reserved for the spare-way rule.
  always_comb begin
    o_window_ways = '0;
    if (window_open && resv_line_r[SET_IDX_W-1:0] == i_c1_set) begin
      o_window_ways[resv_way_r] = 1'b1;
    end
  end

  // OUTPUTS
  assign o_busy         = atom_busy_r;
  assign o_kind         = atom_kind_r;
  assign o_hold         = atom_hold;
  assign o_set          = atom_set_r;
  assign o_c3_atom      = c3_atom_r;
  assign o_atom_perform = c5_atom_r && atom_write_r;
  assign o_resv_match   = resv_match;
  assign o_resv_valid   = resv_valid_r;
  assign o_resv_line    = resv_line_r;
  assign o_resv_way     = resv_way_r;
  assign o_resv_clear   = resv_clear;
  assign o_window_open  = window_open;

  // ASSERTIONS
  atom_answer_busy_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_quick_valid || atom_finish |-> atom_busy_r);
  resv_clear_idle_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_atom_resv_clear |-> !atom_busy_r);
  atom_stage_single_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {c3_atom_r, c4_atom_r, c5_atom_r, wr_atom_r}
  ));

endmodule
