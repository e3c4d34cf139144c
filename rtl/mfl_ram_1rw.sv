// One-port RAM wrapper with a registered read and no write mask.
//
// A write cycle leaves the read output unchanged.
module mfl_ram_1rw #(
    parameter  int DEPTH  = 256,
    parameter  int WIDTH  = 32,
    localparam int ADDR_W = $clog2(DEPTH)
) (
    input  logic              i_clk,
    input  logic              i_en,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_addr,
    input  logic [ WIDTH-1:0] i_wr_data,
    output logic [ WIDTH-1:0] o_rd_data
);

`ifdef MFL_ASAP7_MACROS
  localparam int MACRO_DEPTH = 256;
  localparam int MACRO_WIDTH = 32;

  if (DEPTH != MACRO_DEPTH || WIDTH > MACRO_WIDTH) begin : g_bad_shape
    $error("mfl_ram_1rw: no ASAP7 macro for this shape");
  end

  logic [MACRO_WIDTH-1:0] rd_data_full;

  assign o_rd_data = rd_data_full[WIDTH-1:0];

  fakeram7_256x32 u_macro (
      .clk    (i_clk),
      .ce_in  (i_en),
      .we_in  (i_we),
      .addr_in(i_addr),
      .wd_in  (MACRO_WIDTH'(i_wr_data)),
      .rd_out (rd_data_full)
  );
`else
  logic [WIDTH-1:0] mem[DEPTH];

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      if (i_we) begin
        mem[i_addr] <= i_wr_data;
      end else begin
        o_rd_data <= mem[i_addr];
      end
    end
  end
`endif

endmodule
