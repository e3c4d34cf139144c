// One-read one-write RAM wrapper with a registered read and a bit write mask.
//
// A read and a write to the same row in one cycle return the old contents.
module mfl_ram_1r1w #(
    parameter  int DEPTH  = 64,
    parameter  int WIDTH  = 64,
    localparam int ADDR_W = $clog2(DEPTH)
) (
    input  logic              i_clk,
    input  logic              i_rd_en,
    input  logic [ADDR_W-1:0] i_rd_addr,
    output logic [ WIDTH-1:0] o_rd_data,
    input  logic              i_wr_en,
    input  logic [ADDR_W-1:0] i_wr_addr,
    input  logic [ WIDTH-1:0] i_wr_data,
    input  logic [ WIDTH-1:0] i_wr_mask
);

`ifdef MFL_ASAP7_MACROS
  localparam int MACRO_DEPTH = 64;
  localparam int MACRO_WIDTH = 64;

  if (DEPTH != MACRO_DEPTH || WIDTH > MACRO_WIDTH) begin : g_bad_shape
    $error("mfl_ram_1r1w: no ASAP7 macro for this shape");
  end

  logic [MACRO_WIDTH-1:0] rd_data_full;
  logic [MACRO_WIDTH-1:0] wr_data_full;
  logic [MACRO_WIDTH-1:0] wr_mask_full;

  assign wr_data_full = MACRO_WIDTH'(i_wr_data);
  assign wr_mask_full = MACRO_WIDTH'(i_wr_mask);
  assign o_rd_data    = rd_data_full[WIDTH-1:0];

  fakeregfile_64x64 u_macro (
      .rclk     (i_clk),
      .wclk     (i_clk),
      .ren_in   (i_rd_en),
      .raddr_in (i_rd_addr),
      .rdata_out(rd_data_full),
      .wen_in   (i_wr_en),
      .waddr_in (i_wr_addr),
      .wdata_in (wr_data_full),
      .wmask_in (wr_mask_full)
  );
`else
  logic [WIDTH-1:0] mem[DEPTH];

  always_ff @(posedge i_clk) begin
    if (i_rd_en) begin
      o_rd_data <= mem[i_rd_addr];
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_wr_en) begin
      mem[i_wr_addr] <= (mem[i_wr_addr] & ~i_wr_mask) | (i_wr_data & i_wr_mask);
    end
  end
`endif

endmodule
