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
  // Shapes: 256 x 32 (the LSU's arrays), 256 x 256, and 128 deep in 64-bit
  // tiles.
  localparam int TILE_WIDTH = 64;
  localparam int TILES = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;

  if (DEPTH == 256 && WIDTH <= 32) begin : g_256x32
    logic [31:0] rd_data_full;

    assign o_rd_data = rd_data_full[WIDTH-1:0];

    fakeram7_256x32 u_macro (
        .clk    (i_clk),
        .ce_in  (i_en),
        .we_in  (i_we),
        .addr_in(i_addr),
        .wd_in  (32'(i_wr_data)),
        .rd_out (rd_data_full)
    );
  end else if (DEPTH == 256 && WIDTH <= 256) begin : g_256x256
    logic [255:0] rd_data_full;

    assign o_rd_data = rd_data_full[WIDTH-1:0];

    fakeram7_256x256 u_macro (
        .clk    (i_clk),
        .ce_in  (i_en),
        .we_in  (i_we),
        .addr_in(i_addr),
        .wd_in  (256'(i_wr_data)),
        .rd_out (rd_data_full)
    );
  end else if (DEPTH == 128) begin : g_128x64
    logic [TILES*TILE_WIDTH-1:0] wr_data_full;
    logic [TILES*TILE_WIDTH-1:0] rd_data_full;

    assign wr_data_full = (TILES * TILE_WIDTH)'(i_wr_data);
    assign o_rd_data = rd_data_full[WIDTH-1:0];

    for (genvar tile = 0; tile < TILES; tile++) begin : g_tile
      fakeram7_128x64 u_macro (
          .clk    (i_clk),
          .ce_in  (i_en),
          .we_in  (i_we),
          .addr_in(i_addr),
          .wd_in  (wr_data_full[tile*TILE_WIDTH+:TILE_WIDTH]),
          .rd_out (rd_data_full[tile*TILE_WIDTH+:TILE_WIDTH])
      );
    end
  end else begin : g_bad_shape
    $error("mfl_ram_1rw: no ASAP7 macro for this shape");
  end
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
