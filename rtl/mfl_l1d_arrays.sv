// Tag and data RAMs of the L1 data cache with their port multiplexers.
module mfl_l1d_arrays
  import mfl_pkg::*;
#(
    parameter  int LOAD_PIPES = BUILD_CFG.load_pipes,
    parameter  int L1D_WAYS   = BUILD_CFG.l1d_ways,
    localparam int WAY_IDX_W  = $clog2(L1D_WAYS),
    localparam int TAG_COPIES = LOAD_PIPES + 1,
    localparam int BANK_W     = LINE_W / L1D_BANKS,
    localparam int BANK_BYTES = LINE_BYTES / L1D_BANKS,
    localparam int HALF_BANKS = L1D_BANKS / BEATS_PER_LINE
) (
    input logic i_clk,
    input logic i_rst_n,

    // LOAD TAG READS
    input  logic [LOAD_PIPES-1:0]                           i_load_tag_rd_valid,
    input  logic [LOAD_PIPES-1:0][SET_IDX_W-1:0]            i_load_tag_rd_set,
    output logic [LOAD_PIPES-1:0][ L1D_WAYS-1:0][TAG_W-1:0] o_load_tag_rd_tags,

    // CONTROLLER TAG READ
    input  logic                            i_ctrl_tag_rd_valid,
    input  logic [SET_IDX_W-1:0]            i_ctrl_tag_rd_set,
    output logic [ L1D_WAYS-1:0][TAG_W-1:0] o_ctrl_tag_rd_tags,

    // TAG WRITE TO EVERY COPY
    input logic                 i_tag_wr_valid,
    input logic [SET_IDX_W-1:0] i_tag_wr_set,
    input logic [WAY_IDX_W-1:0] i_tag_wr_way,
    input logic [    TAG_W-1:0] i_tag_wr_tag,

    // LOAD DATA READS
    input  logic [LOAD_PIPES-1:0]                 i_load_rd_valid,
    input  logic [LOAD_PIPES-1:0]                 i_load_rd_lead,
    input  logic [LOAD_PIPES-1:0][ WAY_IDX_W-1:0] i_load_rd_way,
    input  logic [LOAD_PIPES-1:0][ SET_IDX_W-1:0] i_load_rd_set,
    input  logic [LOAD_PIPES-1:0][BANK_IDX_W-1:0] i_load_rd_bank,
    output logic [LOAD_PIPES-1:0][      XLEN-1:0] o_load_rd_data,

    // CONTROLLER LINE READ
    input  logic                 i_ctrl_rd_valid,
    input  logic [WAY_IDX_W-1:0] i_ctrl_rd_way,
    input  logic [SET_IDX_W-1:0] i_ctrl_rd_set,
    output logic [   LINE_W-1:0] o_ctrl_rd_data,

    // FILL BEAT WRITE
    input logic                 i_fill_wr_valid,
    input logic [WAY_IDX_W-1:0] i_fill_wr_way,
    input logic [SET_IDX_W-1:0] i_fill_wr_set,
    input logic                 i_fill_wr_beat,
    input logic [   BEAT_W-1:0] i_fill_wr_data,

    // STORE LINE WRITE
    input logic                  i_store_wr_valid,
    input logic [ WAY_IDX_W-1:0] i_store_wr_way,
    input logic [ SET_IDX_W-1:0] i_store_wr_set,
    input logic [    LINE_W-1:0] i_store_wr_data,
    input logic [LINE_BYTES-1:0] i_store_wr_mask
);

  // TAG RAMS
  logic [TAG_COPIES-1:0]                           rd_tag_valid;
  logic [TAG_COPIES-1:0][SET_IDX_W-1:0]            rd_tag_set;
  logic [TAG_COPIES-1:0][ L1D_WAYS-1:0][TAG_W-1:0] rd_tags;

  always_comb begin
    for (int copy = 0; copy < LOAD_PIPES; copy++) begin
      rd_tag_valid[copy] = i_load_tag_rd_valid[copy];
      rd_tag_set[copy]   = i_load_tag_rd_set[copy];
    end
    rd_tag_valid[LOAD_PIPES] = i_ctrl_tag_rd_valid;
    rd_tag_set[LOAD_PIPES]   = i_ctrl_tag_rd_set;
  end

  for (genvar copy = 0; copy < TAG_COPIES; copy++) begin : g_tag_copy
    for (genvar way = 0; way < L1D_WAYS; way++) begin : g_tag_way
      mfl_ram_1r1w #(
          .DEPTH(L1D_SETS),
          .WIDTH(TAG_W)
      ) u_tag_ram (
          .i_clk    (i_clk),
          .i_rd_en  (rd_tag_valid[copy]),
          .i_rd_addr(rd_tag_set[copy]),
          .o_rd_data(rd_tags[copy][way]),
          .i_wr_en  (i_tag_wr_valid && (i_tag_wr_way == WAY_IDX_W'(way))),
          .i_wr_addr(i_tag_wr_set),
          .i_wr_data(i_tag_wr_tag),
          .i_wr_mask({TAG_W{1'b1}})
      );
    end
  end

  always_comb begin
    for (int pipe = 0; pipe < LOAD_PIPES; pipe++) begin
      o_load_tag_rd_tags[pipe] = rd_tags[pipe];
    end
    o_ctrl_tag_rd_tags = rd_tags[LOAD_PIPES];
  end

  // DATA RAM PORT SELECT
  // A controller read takes all banks of its way. Otherwise the lead load
  // that targets a RAM supplies its row, and a load that shares that row
  // reads the same output.
  logic [L1D_WAYS-1:0][L1D_BANKS-1:0]                data_rd_en;
  logic [L1D_WAYS-1:0][L1D_BANKS-1:0][SET_IDX_W-1:0] data_rd_set;
  logic [L1D_WAYS-1:0][L1D_BANKS-1:0][   BANK_W-1:0] data_rd_data;
  logic [L1D_WAYS-1:0][L1D_BANKS-1:0]                data_wr_en;
  logic [L1D_WAYS-1:0][L1D_BANKS-1:0][SET_IDX_W-1:0] data_wr_set;
  logic [L1D_WAYS-1:0][L1D_BANKS-1:0][   BANK_W-1:0] data_wr_data;
  logic [L1D_WAYS-1:0][L1D_BANKS-1:0][   BANK_W-1:0] data_wr_mask;
  logic [L1D_WAYS-1:0][L1D_BANKS-1:0]                fill_hit;
  logic [L1D_WAYS-1:0][L1D_BANKS-1:0]                store_hit;

  always_comb begin
    for (int way = 0; way < L1D_WAYS; way++) begin
      for (int bank = 0; bank < L1D_BANKS; bank++) begin
        logic ctrl_hit;
        logic [BANK_BYTES-1:0] bank_mask;
        ctrl_hit = i_ctrl_rd_valid && (i_ctrl_rd_way == WAY_IDX_W'(way));
        data_rd_en[way][bank] = ctrl_hit;
        data_rd_set[way][bank] = i_ctrl_rd_set;
        if (!ctrl_hit) begin
          for (int pipe = 0; pipe < LOAD_PIPES; pipe++) begin
            if (i_load_rd_valid[pipe] && i_load_rd_way[pipe] == WAY_IDX_W'(way)
                && i_load_rd_bank[pipe] == BANK_IDX_W'(bank)) begin
              data_rd_en[way][bank] = 1'b1;
              if (i_load_rd_lead[pipe]) begin
                data_rd_set[way][bank] = i_load_rd_set[pipe];
              end
            end
          end
        end

        fill_hit[way][bank] = i_fill_wr_valid && (i_fill_wr_way == WAY_IDX_W'(way))
            && (i_fill_wr_beat == 1'(bank / HALF_BANKS));
        bank_mask = i_store_wr_mask[bank*BANK_BYTES+:BANK_BYTES];
        store_hit[way][bank] = i_store_wr_valid && (i_store_wr_way == WAY_IDX_W'(way))
            && (|bank_mask);
        data_wr_en[way][bank] = fill_hit[way][bank] || store_hit[way][bank];
        if (fill_hit[way][bank]) begin
          data_wr_set[way][bank]  = i_fill_wr_set;
          data_wr_data[way][bank] = i_fill_wr_data[(bank%HALF_BANKS)*BANK_W+:BANK_W];
          data_wr_mask[way][bank] = '1;
        end else begin
          data_wr_set[way][bank]  = i_store_wr_set;
          data_wr_data[way][bank] = i_store_wr_data[bank*BANK_W+:BANK_W];
          for (int byte_idx = 0; byte_idx < BANK_BYTES; byte_idx++) begin
            data_wr_mask[way][bank][byte_idx*8+:8] = {8{bank_mask[byte_idx]}};
          end
        end
      end
    end
  end

  // DATA RAMS
  for (genvar way = 0; way < L1D_WAYS; way++) begin : g_data_way
    for (genvar bank = 0; bank < L1D_BANKS; bank++) begin : g_data_bank
      mfl_ram_1r1w #(
          .DEPTH(L1D_SETS),
          .WIDTH(BANK_W)
      ) u_data_ram (
          .i_clk    (i_clk),
          .i_rd_en  (data_rd_en[way][bank]),
          .i_rd_addr(data_rd_set[way][bank]),
          .o_rd_data(data_rd_data[way][bank]),
          .i_wr_en  (data_wr_en[way][bank]),
          .i_wr_addr(data_wr_set[way][bank]),
          .i_wr_data(data_wr_data[way][bank]),
          .i_wr_mask(data_wr_mask[way][bank])
      );
    end
  end

  // READ DATA SELECT
  logic [LOAD_PIPES-1:0][ WAY_IDX_W-1:0] load_way_r;
  logic [LOAD_PIPES-1:0][BANK_IDX_W-1:0] load_bank_r;
  logic [ WAY_IDX_W-1:0]                 ctrl_way_r;

  always_ff @(posedge i_clk) begin
    load_way_r  <= i_load_rd_way;
    load_bank_r <= i_load_rd_bank;
    ctrl_way_r  <= i_ctrl_rd_way;
  end

  always_comb begin
    for (int pipe = 0; pipe < LOAD_PIPES; pipe++) begin
      o_load_rd_data[pipe] = data_rd_data[load_way_r[pipe]][load_bank_r[pipe]];
    end
    for (int bank = 0; bank < L1D_BANKS; bank++) begin
      o_ctrl_rd_data[bank*BANK_W+:BANK_W] = data_rd_data[ctrl_way_r][bank];
    end
  end

  // ASSERTIONS
  fill_store_apart_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (fill_hit & store_hit) == '0);
  tag_wr_known_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_tag_wr_valid |-> !$isunknown(
      {i_tag_wr_set, i_tag_wr_way}
  ));

endmodule
