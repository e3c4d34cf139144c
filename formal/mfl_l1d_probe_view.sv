// Probe queue with the channel C source shown only for Writeback messages.
module mfl_l1d_probe_view
  import mfl_pkg::*;
#(
    parameter  int MSHRS         = BUILD_CFG.mshrs,
    parameter  int WB_BUFFERS    = BUILD_CFG.wb_buffers,
    parameter  int PROBE_ENTRIES = 4,
    localparam int PROBE_IDX_W   = $clog2(PROBE_ENTRIES),
    localparam int L2_SOURCE_W   = (MSHRS > WB_BUFFERS) ? $clog2(MSHRS) : $clog2(WB_BUFFERS)
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic                      i_l2b_valid,
    output logic                      o_l2b_ready,
    input  l2b_op_e                   i_l2b_opcode,
    input  logic    [LINE_ADDR_W-1:0] i_l2b_addr,

    output logic                   o_req_valid,
    output logic [LINE_ADDR_W-1:0] o_req_line,
    output logic                   o_req_invalidate,
    output logic [PROBE_IDX_W-1:0] o_req_entry,
    input  logic                   i_req_accept,

    input  logic                   i_hold_valid,
    input  logic [LINE_ADDR_W-1:0] i_hold_line,
    input  logic [LINE_ADDR_W-1:0] i_match_line,
    output logic                   o_match_waiting,

    input logic                   i_resolve_valid,
    input logic [PROBE_IDX_W-1:0] i_resolve_entry,
    input logic                   i_resolve_data,
    input logic [      MSHRS-1:0] i_resolve_wait,

    input logic                   i_data_valid,
    input logic [PROBE_IDX_W-1:0] i_data_entry,
    input logic [     LINE_W-1:0] i_data,

    input logic [MSHRS-1:0] i_wb_sent,

    input  logic                   i_wb_want,
    input  logic                   i_wb_front,
    output logic                   o_wb_start_ok,
    input  logic                   i_wb_valid,
    output logic                   o_wb_ready,
    input  logic [LINE_ADDR_W-1:0] i_wb_addr,
    input  logic [L2_SOURCE_W-1:0] i_wb_source,
    input  logic                   i_wb_beat,
    input  logic [     BEAT_W-1:0] i_wb_data,

    output logic                      o_l2c_valid,
    input  logic                      i_l2c_ready,
    output l2c_op_e                   o_l2c_opcode,
    output logic    [LINE_ADDR_W-1:0] o_l2c_addr,
    output logic    [L2_SOURCE_W-1:0] o_l2c_writeback_source,
    output logic                      o_l2c_beat,
    output logic    [     BEAT_W-1:0] o_l2c_data
);

  logic [L2_SOURCE_W-1:0] source;

  mfl_l1d_probe #(
      .MSHRS        (MSHRS),
      .WB_BUFFERS   (WB_BUFFERS),
      .PROBE_ENTRIES(PROBE_ENTRIES)
  ) u_probe (
      .o_l2c_source(source),
      .*
  );

  // The source names a writeback buffer and means nothing on a ProbeAck, which
  // is on C exactly while a probe answer is busy. The mask reads that register
  // and not the opcode port, because eqy cuts the design at every port.
  assign o_l2c_writeback_source = u_probe.answer_busy_r ? '0 : source;

endmodule
