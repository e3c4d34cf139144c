// Store-set predictor: SSIT and LFST lookup at allocation and training on violations.
module mfl_store_set
  import mfl_pkg::*;
#(
    parameter int LQ_ENTRIES = BUILD_CFG.lq_entries,
    parameter int SQ_ENTRIES = BUILD_CFG.sq_entries,
    localparam int LQ_PTR_W = $clog2(LQ_ENTRIES) + 1,
    localparam int SQ_PTR_W = $clog2(SQ_ENTRIES) + 1
) (
    input logic i_clk,
    input logic i_rst_n,

    // ALLOCATION
    input  uop_kind_e [ALLOC_LANES-1:0]               i_alloc_kind,
    input  logic      [ALLOC_LANES-1:0][    VA_W-1:0] i_alloc_pc,
    input  logic      [ALLOC_LANES-1:0]               i_lq_alloc_valid,
    input  logic      [ALLOC_LANES-1:0][LQ_PTR_W-1:0] i_lq_alloc_ptr,
    input  logic      [ALLOC_LANES-1:0]               i_sq_alloc_valid,
    input  logic      [ALLOC_LANES-1:0][SQ_PTR_W-1:0] i_sq_alloc_ptr,
    output logic      [ALLOC_LANES-1:0]               o_alloc_hold,
    output logic                                      o_alloc_block,

    // FLUSH AND SQ POINTERS
    input logic                i_flush_valid,
    input logic [SQ_PTR_W-1:0] i_sq_head_ptr,
    input logic [SQ_PTR_W-1:0] i_sq_tail_ptr,

    // TRAINING
    input logic                  i_train_valid,
    input logic [SSIT_IDX_W-1:0] i_train_load_ssit_idx,
    input logic [SSIT_IDX_W-1:0] i_train_store_ssit_idx,

    // PREDICTIONS TO THE LQ
    output logic [ALLOC_LANES-1:0]               o_ld_pred_valid,
    output logic [ALLOC_LANES-1:0][LQ_PTR_W-1:0] o_ld_pred_lq_ptr,
    output logic [ALLOC_LANES-1:0]               o_ld_pred_store_valid,
    output logic [ALLOC_LANES-1:0][SQ_PTR_W-1:0] o_ld_pred_sq_ptr,

    // LINKS TO THE SQ
    output logic [ALLOC_LANES-1:0]               o_st_link_valid,
    output logic [ALLOC_LANES-1:0][SQ_PTR_W-1:0] o_st_link_sq_ptr,
    output logic [ALLOC_LANES-1:0]               o_st_link_prev_valid,
    output logic [ALLOC_LANES-1:0][SQ_PTR_W-1:0] o_st_link_prev_sq_ptr
);

  assign o_alloc_hold          = '0;
  assign o_alloc_block         = 1'b0;
  assign o_ld_pred_valid       = '0;
  assign o_ld_pred_lq_ptr      = '0;
  assign o_ld_pred_store_valid = '0;
  assign o_ld_pred_sq_ptr      = '0;
  assign o_st_link_valid       = '0;
  assign o_st_link_sq_ptr      = '0;
  assign o_st_link_prev_valid  = '0;
  assign o_st_link_prev_sq_ptr = '0;

endmodule
