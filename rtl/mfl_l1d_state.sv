// Coherence state, tree-PLRU bits and victim choice of the L1 data cache.
module mfl_l1d_state
  import mfl_pkg::*;
#(
    parameter  int LOAD_PIPES = BUILD_CFG.load_pipes,
    parameter  int L1D_WAYS   = BUILD_CFG.l1d_ways,
    localparam int WAY_IDX_W  = $clog2(L1D_WAYS),
    localparam int PLRU_W     = L1D_WAYS - 1
) (
    input logic i_clk,
    input logic i_rst_n,

    // LOAD PIPE VALID BITS
    input  logic [LOAD_PIPES-1:0]                i_load_rd_valid,
    input  logic [LOAD_PIPES-1:0][SET_IDX_W-1:0] i_load_rd_set,
    output logic [LOAD_PIPES-1:0][ L1D_WAYS-1:0] o_load_way_valid,

    // LOAD PIPE PLRU TOUCH
    input logic [LOAD_PIPES-1:0]                i_load_touch_valid,
    input logic [LOAD_PIPES-1:0][SET_IDX_W-1:0] i_load_touch_set,
    input logic [LOAD_PIPES-1:0][WAY_IDX_W-1:0] i_load_touch_way,

    // CONTROLLER LOOKUP
    input  logic  [SET_IDX_W-1:0] i_lookup_set,
    input  logic  [ L1D_WAYS-1:0] i_lookup_reserved,
    output mesi_e [ L1D_WAYS-1:0] o_lookup_state,
    output logic                  o_victim_valid,
    output logic  [WAY_IDX_W-1:0] o_victim_way,
    output logic                  o_clean_valid,
    output logic  [WAY_IDX_W-1:0] o_clean_way,

    // CONTROLLER UPDATE
    input logic                  i_state_wr_valid,
    input logic  [SET_IDX_W-1:0] i_state_wr_set,
    input logic  [WAY_IDX_W-1:0] i_state_wr_way,
    input mesi_e                 i_state_wr_state,
    input logic                  i_touch_valid,
    input logic  [SET_IDX_W-1:0] i_touch_set,
    input logic  [WAY_IDX_W-1:0] i_touch_way,

    // ATOMIC WRITE
    input logic                 i_modify_valid,
    input logic [SET_IDX_W-1:0] i_modify_set,
    input logic [WAY_IDX_W-1:0] i_modify_way
);

  // TREE-PLRU HELPERS
  // Node n has children 2n+1 (lower ways) and 2n+2 (upper ways). A node bit
  // of 1 points the next victim to the upper half.
  function automatic logic [PLRU_W-1:0] plru_touch(input logic [PLRU_W-1:0] bits,
                                                   input logic [WAY_IDX_W-1:0] way);
    logic [PLRU_W-1:0] result;
    int unsigned node;
    result = bits;
    node   = 0;
    for (int level = 0; level < WAY_IDX_W; level++) begin
      result[node] = ~way[WAY_IDX_W-1-level];
      node = 2 * node + 1 + 32'(way[WAY_IDX_W-1-level]);
    end
    return result;
  endfunction

  function automatic logic [WAY_IDX_W-1:0] plru_pick(input logic [PLRU_W-1:0] bits,
                                                     input logic [L1D_WAYS-1:0] allowed);
    logic [WAY_IDX_W-1:0] way;
    logic [L1D_WAYS-1:0] lower_mask;
    logic lower_any;
    logic upper_any;
    logic go_upper;
    int unsigned node;
    int unsigned span;
    way  = '0;
    node = 0;
    for (int level = 0; level < WAY_IDX_W; level++) begin
      span = L1D_WAYS >> (level + 1);
      lower_mask = L1D_WAYS'((1 << span) - 1) << (32'(way) * 2 * span);
      lower_any = |(allowed & lower_mask);
      upper_any = |(allowed & (lower_mask << span));
      go_upper = bits[node] ? (upper_any || !lower_any) : !lower_any;
      way = {way[WAY_IDX_W-2:0], go_upper};
      node = 2 * node + 1 + 32'(go_upper);
    end
    return way;
  endfunction

  // STATE AND PLRU FLOPS
  mesi_e [  L1D_SETS-1:0][ L1D_WAYS-1:0] state_r;
  mesi_e [  L1D_SETS-1:0][ L1D_WAYS-1:0] state_nxt;
  logic  [  L1D_SETS-1:0][   PLRU_W-1:0] plru_r;
  logic  [  L1D_SETS-1:0][   PLRU_W-1:0] plru_nxt;

  logic  [LOAD_PIPES-1:0]                touch_valid_r;
  logic  [LOAD_PIPES-1:0][SET_IDX_W-1:0] touch_set_r;
  logic  [LOAD_PIPES-1:0][WAY_IDX_W-1:0] touch_way_r;

  // The atomic's set is kept out of C1 and C2 until its write is done, so the
  // two writes never meet on one set.
  always_comb begin
    state_nxt = state_r;
    if (i_state_wr_valid) begin
      state_nxt[i_state_wr_set][i_state_wr_way] = i_state_wr_state;
    end
    if (i_modify_valid) begin
      state_nxt[i_modify_set][i_modify_way] = MESI_M;
    end
  end

  // Load touches from the previous cycle go first, then the controller's.
  always_comb begin
    plru_nxt = plru_r;
    for (int pipe = 0; pipe < LOAD_PIPES; pipe++) begin
      if (touch_valid_r[pipe]) begin
        plru_nxt[touch_set_r[pipe]] = plru_touch(plru_nxt[touch_set_r[pipe]], touch_way_r[pipe]);
      end
    end
    if (i_touch_valid) begin
      plru_nxt[i_touch_set] = plru_touch(plru_nxt[i_touch_set], i_touch_way);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int set = 0; set < L1D_SETS; set++) begin
        for (int way = 0; way < L1D_WAYS; way++) begin
          state_r[set][way] <= MESI_I;
        end
      end
      plru_r        <= '0;
      touch_valid_r <= '0;
    end else begin
      state_r       <= state_nxt;
      plru_r        <= plru_nxt;
      touch_valid_r <= i_load_touch_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    touch_set_r <= i_load_touch_set;
    touch_way_r <= i_load_touch_way;
  end

  // LOAD PIPE VALID BITS
  // Sampled in E1 alongside the tag RAM read and registered for E2. A write
  // to Invalid in the same cycle is seen at once, so an E2 compare in the
  // cycle after a line event already misses. Only invalidation is bypassed,
  // because a valid state must never pair with the old tag of a fill.
  logic [LOAD_PIPES-1:0][L1D_WAYS-1:0] invalidating;

  always_comb begin
    for (int pipe = 0; pipe < LOAD_PIPES; pipe++) begin
      for (int way = 0; way < L1D_WAYS; way++) begin
        invalidating[pipe][way] = i_state_wr_valid && (i_state_wr_state == MESI_I)
            && (i_state_wr_set == i_load_rd_set[pipe]) && (i_state_wr_way == WAY_IDX_W'(way));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_load_way_valid <= '0;
    end else begin
      for (int pipe = 0; pipe < LOAD_PIPES; pipe++) begin
        for (int way = 0; way < L1D_WAYS; way++) begin
          o_load_way_valid[pipe][way] <= i_load_rd_valid[pipe]
              && (state_r[i_load_rd_set[pipe]][way] != MESI_I) && !invalidating[pipe][way];
        end
      end
    end
  end

  // VICTIM CHOICE
  logic [ L1D_WAYS-1:0] allowed;
  logic [ L1D_WAYS-1:0] invalid_allowed;
  logic [ L1D_WAYS-1:0] clean_allowed;
  logic [WAY_IDX_W-1:0] invalid_way;
  logic [WAY_IDX_W-1:0] start_way;
  logic [ L1D_WAYS-1:0] from_start;  // ways at or after start_way
  logic [ L1D_WAYS-1:0] invalid_from_start;
  logic [WAY_IDX_W-1:0] invalid_way_from_start;
  logic [WAY_IDX_W-1:0] invalid_way_lowest;

  assign o_lookup_state = state_r[i_lookup_set];

  always_comb begin
    allowed         = ~i_lookup_reserved;
    invalid_allowed = '0;
    clean_allowed   = '0;
    for (int way = 0; way < L1D_WAYS; way++) begin
      invalid_allowed[way] = allowed[way] && (o_lookup_state[way] == MESI_I);
      clean_allowed[way] = allowed[way]
          && (o_lookup_state[way] == MESI_S || o_lookup_state[way] == MESI_E);
    end
  end

  // An empty set fills from way (set mod L1D_WAYS) upwards, wrapping, so that
  // lines of neighbouring sets land in different ways and two loads meet on a
  // data RAM less often. The start mask comes from the set flops, and the late
  // reserved bits pass only an AND and a priority pick.
  assign start_way = i_lookup_set[WAY_IDX_W-1:0];

  always_comb begin
    for (int way = 0; way < L1D_WAYS; way++) begin
      from_start[way] = WAY_IDX_W'(way) >= start_way;
    end
  end

  assign invalid_from_start = invalid_allowed & from_start;

  always_comb begin
    invalid_way_from_start = '0;
    invalid_way_lowest     = '0;
    for (int way = L1D_WAYS - 1; way >= 0; way--) begin
      if (invalid_from_start[way]) begin
        invalid_way_from_start = WAY_IDX_W'(way);
      end
      if (invalid_allowed[way]) begin
        invalid_way_lowest = WAY_IDX_W'(way);
      end
    end
  end

  assign invalid_way = (|invalid_from_start) ? invalid_way_from_start : invalid_way_lowest;

  assign o_victim_valid = |allowed;
  assign o_victim_way = (|invalid_allowed) ? invalid_way : plru_pick(plru_r[i_lookup_set], allowed);
  assign o_clean_valid = |clean_allowed;
  assign o_clean_way = plru_pick(plru_r[i_lookup_set], clean_allowed);

  // ASSERTIONS
  // Invalid ways that come before the victim, counting from start_way with wrap
  logic [WAY_IDX_W-1:0] victim_distance;
  logic [WAY_IDX_W-1:0] way_distance    [L1D_WAYS];
  logic [ L1D_WAYS-1:0] invalid_passed;

  assign victim_distance = o_victim_way - start_way;

  always_comb begin
    for (int way = 0; way < L1D_WAYS; way++) begin
      way_distance[way]   = WAY_IDX_W'(way) - start_way;
      invalid_passed[way] = invalid_allowed[way] && (way_distance[way] < victim_distance);
    end
  end

  victim_invalid_first_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      |invalid_allowed |-> invalid_allowed[o_victim_way] && (invalid_passed == '0));
  victim_allowed_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_victim_valid |-> allowed[o_victim_way]);
  clean_allowed_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_clean_valid |-> clean_allowed[o_clean_way]);
  modify_apart_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_modify_valid && i_state_wr_valid |-> i_modify_set != i_state_wr_set);
  modify_unique_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_modify_valid |-> state_r[i_modify_set][i_modify_way] inside {MESI_E, MESI_M});

endmodule
