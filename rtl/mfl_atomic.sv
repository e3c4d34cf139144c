// Sequencer for FENCE, AMO, LR and SC at the head of the ROB and the SQ.
module mfl_atomic
  import mfl_pkg::*;
#(
    parameter int MSHRS = BUILD_CFG.mshrs,
    parameter int ROB_ID_W = ROB_ID_W_DEFAULT,
    parameter int PREG_W = PREG_W_DEFAULT,
    localparam int MSHR_IDX_W = $clog2(MSHRS)
) (
    input logic i_clk,
    input logic i_rst_n,

    // ROB HEAD AND FLUSH
    input logic                i_rob_head_valid,
    input logic [ROB_ID_W-1:0] i_rob_head_rob_id,
    input logic                i_flush_valid,
    input logic [ROB_ID_W-1:0] i_flush_rob_id,

    // GUEST-PAGE FAULT OF AN LR, SC OR AMO, FROM THE STORE PIPE
    input logic                i_guest_valid,
    input logic [ROB_ID_W-1:0] i_guest_rob_id,
    input logic [ HTVAL_W-1:0] i_guest_htval,

    // SQ HEAD
    input  logic                          i_sq_head_valid,
    input  uop_kind_e                     i_sq_head_kind,
    input  logic       [    ROB_ID_W-1:0] i_sq_head_rob_id,
    input  logic                          i_sq_head_pending,
    input  logic                          i_sq_head_addr_valid,
    input  logic                          i_sq_head_fault,
    input  exc_cause_e                    i_sq_head_cause,
    input  logic       [        VA_W-1:0] i_sq_head_va,
    input  logic       [DWORD_ADDR_W-1:0] i_sq_head_dword,
    input  mem_size_e                     i_sq_head_size,
    input  amo_func_e                     i_sq_head_amo_func,
    input  logic       [      PREG_W-1:0] i_sq_head_dest,
    input  logic                          i_sq_head_data_valid,
    input  logic       [        XLEN-1:0] i_sq_head_data,
    output logic                          o_seq_done,

    // STORE BUFFER
    input  logic i_csb_empty,
    output logic o_seq_csb_close,

    // L1 REQUEST AND ANSWER
    output logic                            o_atom_req_valid,
    input  logic                            i_atom_req_ready,
    output uop_kind_e                       o_atom_req_kind,
    output logic         [DWORD_ADDR_W-1:0] o_atom_req_dword,
    output logic         [ DWORD_BYTES-1:0] o_atom_req_mask,
    output amo_func_e                       o_atom_req_func,
    output logic         [        XLEN-1:0] o_atom_req_data,
    input  logic                            i_atom_resp_valid,
    input  atom_status_e                    i_atom_resp_status,
    input  logic         [  MSHR_IDX_W-1:0] i_atom_resp_mshr,
    input  logic         [        XLEN-1:0] i_atom_resp_data,
    input  logic                            i_atom_resp_sc_fail,
    input  logic                            i_atom_perform,
    output logic                            o_atom_cancel,
    output logic                            o_atom_resv_clear,
    input  logic         [       MSHRS-1:0] i_mshr_busy,

    // PIPE-0 SLOT
    output logic o_seq_slot_req,
    input  logic i_seq_slot_grant,

    // RESULT
    output logic              o_seq_wakeup_valid,
    output logic [PREG_W-1:0] o_seq_wakeup_dest,
    output logic              o_seq_data_valid,
    output logic [PREG_W-1:0] o_seq_data_dest,
    output logic [  XLEN-1:0] o_seq_data,

    // COMPLETION AND WRITE ANNOUNCEMENT
    output logic                      o_seq_cmpl_valid,
    output logic       [ROB_ID_W-1:0] o_seq_cmpl_rob_id,
    output logic                      o_seq_cmpl_exc,
    output exc_cause_e                o_seq_cmpl_cause,
    output logic       [    VA_W-1:0] o_seq_cmpl_tval,
    output logic       [ HTVAL_W-1:0] o_seq_cmpl_htval,
    output logic                      o_seq_perform_valid,
    output logic       [ROB_ID_W-1:0] o_seq_perform_rob_id
);

  localparam int WORD_W = 32;

  typedef enum logic [3:0] {
    SEQ_IDLE = 4'd0,  // waits for a pending head with its operands
    SEQ_REQ  = 4'd1,  // request offered to the L1
    SEQ_WAIT = 4'd2,  // request in the L1
    SEQ_MSHR = 4'd3,  // waits for the MSHR's busy bit to fall
    SEQ_SLOT = 4'd4,  // result waits for a pipe-0 slot
    SEQ_E1   = 4'd5,
    SEQ_E2   = 4'd6,
    SEQ_E3   = 4'd7,  // wakeup on the ports
    SEQ_CMPL = 4'd8,  // completion on the ports
    SEQ_HELD = 4'd9   // completed, still at the SQ head until it retires
  } seq_state_e;

  // A flush with id flush_id removes id when id is the same or younger.
  function automatic logic removes(input logic [ROB_ID_W-1:0] id,
                                   input logic [ROB_ID_W-1:0] flush_id);
    if (id[ROB_ID_W-1] == flush_id[ROB_ID_W-1]) begin
      return id[ROB_ID_W-2:0] >= flush_id[ROB_ID_W-2:0];
    end
    return id[ROB_ID_W-2:0] < flush_id[ROB_ID_W-2:0];
  endfunction

  // The SQ records store causes, and an LR reports the load ones.
  function automatic exc_cause_e load_cause(input exc_cause_e cause);
    unique case (cause)
      EXC_STORE_MISALIGNED: return EXC_LOAD_MISALIGNED;
      EXC_STORE_ACCESS:     return EXC_LOAD_ACCESS;
      EXC_STORE_PAGE:       return EXC_LOAD_PAGE;
      EXC_STORE_GUEST:      return EXC_LOAD_GUEST;
      default:              return cause;
    endcase
  endfunction

  // CONTROL STATE
  seq_state_e                    state_r;
  seq_state_e                    state_nxt;
  logic                          removed_r;  // flushed, its answer is still due
  logic                          removed_nxt;
  logic                          sent_r;  // a request of the micro-op reached the L1
  logic                          sent_nxt;
  logic       [  MSHR_IDX_W-1:0] mshr_r;
  logic       [  MSHR_IDX_W-1:0] mshr_nxt;

  // OUTPUT FLOPS
  logic                          slot_req_r;
  logic                          wakeup_valid_r;
  logic                          data_valid_r;
  logic                          cmpl_valid_r;
  logic                          resv_clear_r;
  logic                          resv_clear_nxt;

  // MICRO-OP, CAPTURED WHILE IDLE
  uop_kind_e                     kind_r;
  logic       [    ROB_ID_W-1:0] rob_id_r;
  logic       [      PREG_W-1:0] dest_r;
  logic                          word_r;
  logic                          upper_r;  // VA[2] of a word access
  logic       [DWORD_ADDR_W-1:0] dword_r;
  logic       [ DWORD_BYTES-1:0] mask_r;
  amo_func_e                     func_r;
  logic       [        XLEN-1:0] operand_r;
  logic                          exc_r;
  exc_cause_e                    cause_r;
  logic       [        VA_W-1:0] tval_r;
  logic       [     HTVAL_W-1:0] htval_r;
  logic                          htval_found_r;  // the held fault belonged to the captured head
  logic       [        XLEN-1:0] result_r;
  logic       [        XLEN-1:0] result_nxt;

  // START AND FLUSH
  logic                          idle;
  logic                          head_same;
  logic                          head_ready;
  logic                          head_flushed;
  logic                          head_fault;
  logic                          head_operands;
  logic                          start_cmpl;
  logic                          start_req;
  logic                          flush_hit;
  logic                          req_accept;
  logic                          reserving;
  logic       [      WORD_W-1:0] resp_word;

  // START
  // A completed micro-op is kept until its entry leaves the SQ head, so a
  // flush before its retire is still seen. The sequencer is free again as
  // soon as the head shows another entry.
  assign head_same = i_sq_head_valid && (i_sq_head_rob_id == rob_id_r);
  assign idle = (state_r == SEQ_IDLE) || ((state_r == SEQ_HELD) && !head_same);

  // The head view comes from the SQ's flops, so a head removed by a flush in
  // this cycle still shows and must not start.
  assign head_flushed = i_flush_valid && removes(i_sq_head_rob_id, i_flush_rob_id);
  assign head_ready = idle && i_sq_head_valid && i_sq_head_pending &&
      i_rob_head_valid && (i_rob_head_rob_id == i_sq_head_rob_id) && i_csb_empty && !head_flushed;
  assign head_fault = i_sq_head_addr_valid && i_sq_head_fault;
  assign head_operands = i_sq_head_addr_valid &&
      ((i_sq_head_kind == UOP_LR) || i_sq_head_data_valid);
  assign start_cmpl = head_ready && ((i_sq_head_kind == UOP_FENCE) || head_fault);
  assign start_req = head_ready && (i_sq_head_kind != UOP_FENCE) && !i_sq_head_fault &&
      head_operands;

  assign o_seq_csb_close = i_sq_head_valid && i_sq_head_pending && !i_csb_empty;

  // FLUSH OF THE CURRENT MICRO-OP
  assign flush_hit = !idle && i_flush_valid && removes(rob_id_r, i_flush_rob_id);
  assign req_accept = o_atom_req_valid && i_atom_req_ready;
  assign reserving = (kind_r == UOP_LR) || (kind_r == UOP_SC);

  // RESULT
  assign resp_word = upper_r ? i_atom_resp_data[XLEN-1:WORD_W] : i_atom_resp_data[WORD_W-1:0];

  always_comb begin
    if (kind_r == UOP_SC) begin
      result_nxt = XLEN'(i_atom_resp_sc_fail);
    end else if (word_r) begin
      result_nxt = {{(XLEN - WORD_W) {resp_word[WORD_W-1]}}, resp_word};
    end else begin
      result_nxt = i_atom_resp_data;
    end
  end

  // SEQUENCE
  always_comb begin
    state_nxt      = state_r;
    removed_nxt    = removed_r;
    sent_nxt       = sent_r;
    mshr_nxt       = mshr_r;
    resv_clear_nxt = 1'b0;

    unique case (state_r)
      // An LR removed after its completion must not leave its reservation,
      // because the handler of an interrupt taken at it may run an SC.
      SEQ_IDLE, SEQ_HELD: begin
        if (flush_hit) begin
          state_nxt      = SEQ_IDLE;
          resv_clear_nxt = sent_r && reserving;
        end else if (idle) begin
          removed_nxt = 1'b0;
          sent_nxt    = 1'b0;
          if (start_cmpl) begin
            state_nxt = SEQ_CMPL;
          end else if (start_req) begin
            state_nxt = SEQ_REQ;
          end else begin
            state_nxt = SEQ_IDLE;
          end
        end
      end

      // A request not yet taken by the L1 is withdrawn by a flush.
      SEQ_REQ: begin
        if (req_accept) begin
          state_nxt   = SEQ_WAIT;
          sent_nxt    = 1'b1;
          removed_nxt = flush_hit;
        end else if (flush_hit) begin
          state_nxt      = SEQ_IDLE;
          resv_clear_nxt = sent_r && reserving;
        end
      end

      SEQ_WAIT: begin
        if (i_atom_resp_valid && (removed_r || flush_hit)) begin
          state_nxt      = SEQ_IDLE;
          resv_clear_nxt = reserving;
        end else if (i_atom_resp_valid) begin
          unique case (i_atom_resp_status)
            ATOM_DONE: state_nxt = SEQ_SLOT;
            ATOM_MSHR: begin
              mshr_nxt  = i_atom_resp_mshr;
              state_nxt = i_mshr_busy[i_atom_resp_mshr] ? SEQ_MSHR : SEQ_REQ;
            end
            default:   state_nxt = SEQ_REQ;
          endcase
        end else if (flush_hit) begin
          removed_nxt = 1'b1;
        end
      end

      SEQ_MSHR: begin
        if (flush_hit) begin
          state_nxt      = SEQ_IDLE;
          resv_clear_nxt = reserving;
        end else if (!i_mshr_busy[mshr_r]) begin
          state_nxt = SEQ_REQ;
        end
      end

      SEQ_SLOT: begin
        if (flush_hit) begin
          state_nxt      = SEQ_IDLE;
          resv_clear_nxt = reserving;
        end else if (i_seq_slot_grant) begin
          state_nxt = SEQ_E1;
        end
      end

      SEQ_E1, SEQ_E2, SEQ_E3: begin
        if (flush_hit) begin
          state_nxt      = SEQ_IDLE;
          resv_clear_nxt = reserving;
        end else if (state_r == SEQ_E1) begin
          state_nxt = SEQ_E2;
        end else if (state_r == SEQ_E2) begin
          state_nxt = SEQ_E3;
        end else begin
          state_nxt = SEQ_CMPL;
        end
      end

      SEQ_CMPL: begin
        if (flush_hit) begin
          state_nxt      = SEQ_IDLE;
          resv_clear_nxt = sent_r && reserving;
        end else begin
          state_nxt = SEQ_HELD;
        end
      end

      default: state_nxt = SEQ_IDLE;
    endcase
  end

  // L1 PORT
  assign o_atom_req_valid = (state_r == SEQ_REQ);
  assign o_atom_req_kind = kind_r;
  assign o_atom_req_dword = dword_r;
  assign o_atom_req_mask = mask_r;
  assign o_atom_req_func = func_r;
  assign o_atom_req_data = operand_r;
  assign o_atom_cancel     = ((state_r == SEQ_REQ) || (state_r == SEQ_WAIT)) &&
      (removed_r || flush_hit);
  assign o_atom_resv_clear = resv_clear_r;

  // RESULT AND COMPLETION PORTS
  assign o_seq_slot_req = slot_req_r;
  assign o_seq_wakeup_valid = wakeup_valid_r;
  assign o_seq_wakeup_dest = dest_r;
  assign o_seq_data_valid = data_valid_r;
  assign o_seq_data_dest = dest_r;
  assign o_seq_data = result_r;
  assign o_seq_cmpl_valid = cmpl_valid_r;
  assign o_seq_cmpl_rob_id = rob_id_r;
  assign o_seq_cmpl_exc = exc_r;
  assign o_seq_cmpl_cause = cause_r;
  assign o_seq_cmpl_tval = tval_r;
  assign o_seq_cmpl_htval = htval_r;
  assign o_seq_done = cmpl_valid_r;
  assign o_seq_perform_valid = i_atom_perform && (state_r == SEQ_WAIT) && !removed_r;
  assign o_seq_perform_rob_id = rob_id_r;

  // OLDEST GUEST-PAGE FAULT
  // One register serves every SQ entry, because only the oldest faulting
  // atomic can reach the head before a flush removes the younger ones. It is
  // freed when its micro-op completes or is flushed.
  logic                guest_valid_r;
  logic [ROB_ID_W-1:0] guest_rob_id_r;
  logic [ HTVAL_W-1:0] guest_htval_r;
  logic                guest_kept;
  logic                guest_take;
  logic                head_guest_held;

  assign guest_kept = guest_valid_r && !(i_flush_valid && removes(
      guest_rob_id_r, i_flush_rob_id
  )) && !(cmpl_valid_r && rob_id_r == guest_rob_id_r);
  assign guest_take = i_guest_valid && (!guest_kept || !removes(i_guest_rob_id, guest_rob_id_r));
  assign head_guest_held = guest_valid_r && (guest_rob_id_r == i_sq_head_rob_id) &&
      (i_sq_head_cause == EXC_STORE_GUEST);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      guest_valid_r <= 1'b0;
    end else begin
      guest_valid_r <= guest_kept || guest_take;
    end
  end

  always_ff @(posedge i_clk) begin
    if (guest_take) begin
      guest_rob_id_r <= i_guest_rob_id;
      guest_htval_r  <= i_guest_htval;
    end
  end

  // REGISTERS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r        <= SEQ_IDLE;
      removed_r      <= 1'b0;
      sent_r         <= 1'b0;
      mshr_r         <= '0;
      slot_req_r     <= 1'b0;
      wakeup_valid_r <= 1'b0;
      data_valid_r   <= 1'b0;
      cmpl_valid_r   <= 1'b0;
      resv_clear_r   <= 1'b0;
    end else begin
      state_r        <= state_nxt;
      removed_r      <= removed_nxt;
      sent_r         <= sent_nxt;
      mshr_r         <= mshr_nxt;
      slot_req_r     <= (state_nxt == SEQ_SLOT);
      wakeup_valid_r <= (state_r == SEQ_E2) && (state_nxt == SEQ_E3);
      data_valid_r   <= (state_r == SEQ_E3) && (state_nxt == SEQ_CMPL);
      cmpl_valid_r   <= (state_nxt == SEQ_CMPL);
      resv_clear_r   <= resv_clear_nxt;
    end
  end

  // The micro-op is taken from the head in every idle cycle, and the result
  // when the L1 answers done. Both are qualified by the state.
  always_ff @(posedge i_clk) begin
    if (idle) begin
      kind_r        <= i_sq_head_kind;
      rob_id_r      <= i_sq_head_rob_id;
      dest_r        <= i_sq_head_dest;
      word_r        <= (i_sq_head_size == SIZE_W);
      upper_r       <= i_sq_head_va[DWORD_OFFSET_W-1];
      dword_r       <= i_sq_head_dword;
      mask_r        <= byte_mask(i_sq_head_va[DWORD_OFFSET_W-1:0], i_sq_head_size);
      func_r        <= i_sq_head_amo_func;
      operand_r     <= i_sq_head_data;
      exc_r         <= (i_sq_head_kind != UOP_FENCE) && head_fault;
      cause_r       <= (i_sq_head_kind == UOP_LR) ? load_cause(i_sq_head_cause) : i_sq_head_cause;
      tval_r        <= i_sq_head_va;
      htval_r       <= (head_fault && head_guest_held) ? guest_htval_r : '0;
      htval_found_r <= head_guest_held;
    end
    if ((state_r == SEQ_WAIT) && i_atom_resp_valid) begin
      result_r <= result_nxt;
    end
  end

  // ASSERTIONS
  a_guest_htval_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_seq_cmpl_valid && o_seq_cmpl_exc &&
      o_seq_cmpl_cause inside {EXC_LOAD_GUEST, EXC_STORE_GUEST} |-> htval_found_r);

  logic outstanding_r;  // accepted requests not yet answered
  logic completed_r;  // completion shown since the last start
  logic performed_r;  // write announced since the last start

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      outstanding_r <= 1'b0;
      completed_r   <= 1'b0;
      performed_r   <= 1'b0;
    end else begin
      if (req_accept) begin
        outstanding_r <= 1'b1;
      end else if (i_atom_resp_valid) begin
        outstanding_r <= 1'b0;
      end
      if (start_cmpl || start_req) begin
        completed_r <= 1'b0;
      end else if (o_seq_cmpl_valid) begin
        completed_r <= 1'b1;
      end
      if (start_cmpl || start_req) begin
        performed_r <= 1'b0;
      end else if (o_seq_perform_valid) begin
        performed_r <= 1'b1;
      end
    end
  end

  a_one_request_in_l1 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_atom_req_valid |-> !outstanding_r);

  a_request_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_atom_req_valid && !i_atom_req_ready && !flush_hit |=> o_atom_req_valid);

  a_answer_only_when_waiting :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_atom_resp_valid |-> outstanding_r && (state_r == SEQ_WAIT));

  a_answer_status_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_atom_resp_valid |-> i_atom_resp_status inside {ATOM_DONE, ATOM_MSHR, ATOM_RETRY});

  a_perform_only_amo_or_sc :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_atom_perform |-> outstanding_r && ((kind_r == UOP_AMO) || (kind_r == UOP_SC)));

  a_no_flush_after_perform :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      performed_r && !removed_r |-> !flush_hit);

  a_held_head_completed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (state_r == SEQ_HELD) && head_same |-> !i_sq_head_pending);

  a_resv_clear_with_l1_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_atom_resv_clear |-> !outstanding_r && !o_atom_req_valid);

  a_grant_only_when_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_seq_slot_grant |-> $past(
      o_seq_slot_req
  ));

  a_grant_not_back_to_back :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_seq_slot_grant |=> !i_seq_slot_grant);

  a_wakeup_then_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_seq_wakeup_valid && !flush_hit |=> o_seq_data_valid);

  a_data_with_completion :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_seq_data_valid |-> o_seq_cmpl_valid && !o_seq_cmpl_exc);

  a_one_completion_per_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_seq_cmpl_valid |-> !completed_r);

endmodule
