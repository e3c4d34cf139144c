// Store-set predictor: SSIT and LFST lookup, and training on violations and near misses.
module mfl_store_set
  import mfl_pkg::*;
#(
    parameter int LQ_ENTRIES = BUILD_CFG.lq_entries,
    parameter int SQ_ENTRIES = BUILD_CFG.sq_entries,
    parameter int CLEAR_PERIOD_W = SSIT_CLEAR_PERIOD_W,
    parameter int NEAR_PORTS = BUILD_CFG.load_pipes,
    localparam int LQ_PTR_W = $clog2(LQ_ENTRIES) + 1,
    localparam int SQ_IDX_W = $clog2(SQ_ENTRIES),
    localparam int SQ_PTR_W = SQ_IDX_W + 1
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
    input  logic                  i_flush_valid,
    input  logic [  SQ_PTR_W-1:0] i_sq_head_ptr,
    input  logic [  SQ_PTR_W-1:0] i_sq_tail_ptr,
    output logic [SSIT_IDX_W-1:0] o_head_ssit_idx,

    // TRAINING
    input logic                                  i_train_valid,
    input logic [SSIT_IDX_W-1:0]                 i_train_load_ssit_idx,
    input logic [SSIT_IDX_W-1:0]                 i_train_store_ssit_idx,
    input logic [NEAR_PORTS-1:0]                 i_near_train_valid,
    input logic [NEAR_PORTS-1:0][SSIT_IDX_W-1:0] i_near_train_load_ssit_idx,
    input logic [NEAR_PORTS-1:0][  SQ_IDX_W-1:0] i_near_train_sq_idx,
    input logic [NEAR_PORTS-1:0]                 i_near_train_left,
    input logic [NEAR_PORTS-1:0][SSIT_IDX_W-1:0] i_near_store_ssit_idx,

    // PREDICTIONS TO THE LQ
    output logic [ALLOC_LANES-1:0]               o_ld_pred_valid,
    output logic [ALLOC_LANES-1:0][LQ_PTR_W-1:0] o_ld_pred_lq_ptr,
    output logic [ALLOC_LANES-1:0]               o_ld_pred_store_valid,
    output logic [ALLOC_LANES-1:0]               o_ld_pred_near,
    output logic [ALLOC_LANES-1:0][SQ_PTR_W-1:0] o_ld_pred_sq_ptr,

    // LINKS TO THE SQ
    output logic [ALLOC_LANES-1:0]               o_st_link_valid,
    output logic [ALLOC_LANES-1:0][SQ_PTR_W-1:0] o_st_link_sq_ptr,
    output logic [ALLOC_LANES-1:0]               o_st_link_prev_valid,
    output logic [ALLOC_LANES-1:0][SQ_PTR_W-1:0] o_st_link_prev_sq_ptr
);

  localparam int ROW_SLOTS = 4;
  localparam int SLOT_W = $clog2(ROW_SLOTS);
  localparam int SSIT_ROWS = SSIT_ENTRIES / ROW_SLOTS;
  localparam int ROW_ADDR_W = SSIT_IDX_W - SLOT_W;
  localparam int ROW_W = ROW_SLOTS * SSID_W;

  // HELPERS
  function automatic logic older(input logic [SQ_PTR_W-1:0] a, input logic [SQ_PTR_W-1:0] b);
    if (a[SQ_IDX_W] == b[SQ_IDX_W]) begin
      return a[SQ_IDX_W-1:0] < b[SQ_IDX_W-1:0];
    end
    return a[SQ_IDX_W-1:0] > b[SQ_IDX_W-1:0];
  endfunction

  // A pointer with the other wrap bit and the same index is a whole queue
  // behind, which only the head of a full queue can be.
  function automatic logic same_or_younger(input logic [SQ_PTR_W-1:0] a,
                                           input logic [SQ_PTR_W-1:0] b);
    if (a[SQ_IDX_W] == b[SQ_IDX_W]) begin
      return a[SQ_IDX_W-1:0] >= b[SQ_IDX_W-1:0];
    end
    return a[SQ_IDX_W-1:0] < b[SQ_IDX_W-1:0];
  endfunction

  function automatic logic [SQ_PTR_W-1:0] sq_retreat(input logic [SQ_PTR_W-1:0] ptr);
    if (ptr[SQ_IDX_W-1:0] == '0) begin
      return {~ptr[SQ_IDX_W], SQ_IDX_W'(SQ_ENTRIES - 1)};
    end
    return ptr - 1'b1;
  endfunction

  function automatic logic [SSID_W-1:0] slot_id(input logic [ROW_W-1:0] row,
                                                input logic [SLOT_W-1:0] slot);
    return row[slot*SSID_W+:SSID_W];
  endfunction

  // LANE DECODE
  logic [ ALLOC_LANES-1:0]                 lane_load;
  logic [ ALLOC_LANES-1:0]                 lane_store;
  logic [ ALLOC_LANES-1:0][SSIT_IDX_W-1:0] lane_ssit_idx;
  logic [ ALLOC_LANES-1:0]                 lane_known;
  logic [ ALLOC_LANES-1:0]                 lane_near;
  logic [ ALLOC_LANES-1:0]                 lane_in_pair;
  logic [SSIT_ENTRIES-1:0]                 ssit_valid_r;
  logic [SSIT_ENTRIES-1:0]                 near_seen_r;

  always_comb begin
    for (int lane = 0; lane < ALLOC_LANES; lane++) begin
      lane_load[lane]     = i_lq_alloc_valid[lane] && i_alloc_kind[lane] == UOP_LOAD;
      lane_store[lane]    = i_sq_alloc_valid[lane] && i_alloc_kind[lane] == UOP_STA;
      lane_ssit_idx[lane] = ssit_index(i_alloc_pc[lane]);
      lane_known[lane]    = ssit_valid_r[lane_ssit_idx[lane]] || lane_in_pair[lane];
      lane_near[lane]     = near_seen_r[lane_ssit_idx[lane]] && !lane_known[lane];
    end
  end

  assign o_alloc_hold = lane_load & (lane_known | lane_near);

  // STORE INDICES BY SQ SLOT
  // A near miss names its store by SQ pointer, or by index once the store has
  // left the SQ. The index is written at allocation, before any load can find
  // the store.
  localparam int SQ_SLOTS = 2 ** SQ_IDX_W;

  logic [SQ_SLOTS-1:0][SSIT_IDX_W-1:0] store_ssit_r;

  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < ALLOC_LANES; lane++) begin
      if (i_sq_alloc_valid[lane]) begin
        store_ssit_r[i_sq_alloc_ptr[lane][SQ_IDX_W-1:0]] <= lane_ssit_idx[lane];
      end
    end
  end

  assign o_head_ssit_idx = store_ssit_r[i_sq_head_ptr[SQ_IDX_W-1:0]];

  // TRAINING
  // A request trains one pair at a time: both rows are read, the id is merged,
  // and the new rows are written to every copy. Each read and write uses a copy
  // that no allocation lane reads in that cycle, so training costs no
  // allocation cycles unless a step of a violation's training has waited
  // TRAIN_WAIT_LIMIT cycles. A near miss starts only an idle sequence with an
  // empty buffer and no violation in its cycle, and its steps wait without a
  // limit until a violation is buffered behind them.
  localparam int TRAIN_WAIT_LIMIT = 32;
  localparam int AGE_W = $clog2(TRAIN_WAIT_LIMIT + 1);

  typedef enum logic [1:0] {
    TRAIN_IDLE  = 2'd0,
    TRAIN_READ  = 2'd1,  // rows read on idle copies
    TRAIN_MERGE = 2'd2,  // rows of the last read merged into the write registers
    TRAIN_WRITE = 2'd3   // each copy written when it is idle
  } train_state_e;

  logic         [ALLOC_LANES-1:0]            port_free;
  train_state_e                              train_state_r;
  train_state_e                              train_state_nxt;
  logic         [      AGE_W-1:0]            train_age_r;
  logic         [      AGE_W-1:0]            train_age_nxt;
  logic                                      block_r;
  logic                                      block_nxt;
  logic                                      near_r;
  logic                                      near_nxt;
  logic                                      pend_valid_nxt;

  // Request buffer
  logic                                      pend_valid_r;
  logic         [ SSIT_IDX_W-1:0]            pend_load_idx_r;
  logic         [ SSIT_IDX_W-1:0]            pend_store_idx_r;
  logic                                      train_start;
  logic                                      take_direct;
  logic                                      take_near;
  logic                                      buffer_in;
  logic         [ SSIT_IDX_W-1:0]            start_load_idx;
  logic         [ SSIT_IDX_W-1:0]            start_store_idx;

  // Pair in training
  logic         [ SSIT_IDX_W-1:0]            train_load_idx_r;
  logic         [ SSIT_IDX_W-1:0]            train_store_idx_r;
  logic                                      train_same_row;
  logic                                      train_done;

  // Row reads
  logic                                      load_rd_need_r;
  logic                                      store_rd_need_r;
  logic                                      load_rd;
  logic                                      store_rd;
  logic         [ALLOC_LANES-1:0]            load_rd_copy;
  logic         [ALLOC_LANES-1:0]            store_rd_copy;
  logic         [ALLOC_LANES-1:0]            free_after_load;
  logic                                      load_rd_r;
  logic                                      store_rd_r;
  logic         [ALLOC_LANES-1:0]            load_rd_copy_r;
  logic         [ALLOC_LANES-1:0]            store_rd_copy_r;
  logic         [      ROW_W-1:0]            load_row_r;
  logic         [      ROW_W-1:0]            store_row_r;
  logic         [      ROW_W-1:0]            load_row_in;
  logic         [      ROW_W-1:0]            store_row_in;

  // Row writes
  logic         [ALLOC_LANES-1:0]            wr_load_left_r;
  logic         [ALLOC_LANES-1:0]            wr_store_left_r;
  logic         [ALLOC_LANES-1:0]            wr_load;
  logic         [ALLOC_LANES-1:0]            wr_store;
  logic         [ALLOC_LANES-1:0]            wr_load_left_nxt;
  logic         [ALLOC_LANES-1:0]            wr_store_left_nxt;

  logic         [ALLOC_LANES-1:0][ROW_W-1:0] ram_rd_data;

  // LANE TO COPY ROTATION
  // Lane l reads copy (l + rot) mod 4. Lane 0 is idle least often, since an
  // STD there needs its STA at the end of the previous group, and lane 3 most
  // often, since short groups leave it empty. The rotation puts the lowest
  // copy that training still has to write under lane 3. It comes from a
  // flop, so the late allocation valids reach no address select.
  localparam int LANE_W = $clog2(ALLOC_LANES);

  logic [     LANE_W-1:0] rot_r;
  logic [     LANE_W-1:0] rot_nxt;
  logic [     LANE_W-1:0] s1_rot_r;
  logic [ALLOC_LANES-1:0] copy_busy;
  logic [ALLOC_LANES-1:0] wr_left_nxt;

  always_comb begin
    for (int copy = 0; copy < ALLOC_LANES; copy++) begin
      copy_busy[copy] = lane_load[LANE_W'(copy)-rot_r] || lane_store[LANE_W'(copy)-rot_r];
    end
  end

  assign port_free = ~copy_busy;

  always_comb begin
    rot_nxt = rot_r;
    for (int copy = ALLOC_LANES - 1; copy >= 0; copy--) begin
      if (wr_left_nxt[copy]) begin
        rot_nxt = LANE_W'(copy) + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rot_r <= '0;
    end else begin
      rot_r <= rot_nxt;
    end
  end

  // PAIR IN TRAINING
  assign train_same_row = train_load_idx_r[SSIT_IDX_W-1:SLOT_W] ==
      train_store_idx_r[SSIT_IDX_W-1:SLOT_W];

  // REQUEST BUFFER
  // A violation that arrives while a pair trains waits in one buffer entry,
  // and one that finds the entry taken is dropped. Near misses wait in a
  // queue of their own, up to NEAR_PORTS a cycle in port order, with the
  // store's index looked up on arrival because its SQ slot can be reused.
  // One that finds the queue full is dropped.
  localparam int NEAR_DEPTH = 4;
  localparam int NEAR_PTR_W = $clog2(NEAR_DEPTH);
  localparam int NEAR_CNT_W = $clog2(NEAR_DEPTH + NEAR_PORTS + 1);

  logic [NEAR_DEPTH-1:0][SSIT_IDX_W-1:0] near_load_q_r;
  logic [NEAR_DEPTH-1:0][SSIT_IDX_W-1:0] near_store_q_r;
  logic [NEAR_PTR_W-1:0]                 near_rd_r;
  logic [NEAR_PTR_W-1:0]                 near_wr_r;
  logic [NEAR_CNT_W-1:0]                 near_count_r;
  logic                                  near_queued;
  logic [NEAR_PORTS-1:0]                 near_push;
  logic [NEAR_PORTS-1:0][NEAR_PTR_W-1:0] near_slot;
  logic [NEAR_CNT_W-1:0]                 near_pushed;
  logic [NEAR_CNT_W-1:0]                 near_room;
  logic                                  near_pop;

  assign near_queued = near_count_r != '0;
  assign take_near = train_state_r == TRAIN_IDLE && !pend_valid_r && !i_train_valid && near_queued;
  assign train_start = train_state_r == TRAIN_IDLE &&
      (pend_valid_r || i_train_valid || near_queued);
  assign take_direct = train_start && !pend_valid_r && !take_near;
  assign buffer_in = i_train_valid && !take_direct && (!pend_valid_r || train_start);
  assign near_pop = take_near;
  assign near_room = NEAR_CNT_W'(NEAR_DEPTH) - near_count_r + NEAR_CNT_W'(near_pop);

  always_comb begin
    near_pushed = '0;
    for (int port = 0; port < NEAR_PORTS; port++) begin
      near_push[port] = i_near_train_valid[port] && near_pushed < near_room;
      near_slot[port] = near_wr_r + NEAR_PTR_W'(near_pushed);
      near_pushed = near_pushed + NEAR_CNT_W'(near_push[port]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      near_rd_r    <= '0;
      near_wr_r    <= '0;
      near_count_r <= '0;
    end else begin
      near_rd_r    <= near_rd_r + NEAR_PTR_W'(near_pop);
      near_wr_r    <= near_wr_r + NEAR_PTR_W'(near_pushed);
      near_count_r <= near_count_r + near_pushed - NEAR_CNT_W'(near_pop);
    end
  end

  always_ff @(posedge i_clk) begin
    for (int port = 0; port < NEAR_PORTS; port++) begin
      if (near_push[port]) begin
        near_load_q_r[near_slot[port]] <= i_near_train_load_ssit_idx[port];
        near_store_q_r[near_slot[port]] <= i_near_train_left[port] ? i_near_store_ssit_idx[port] :
            store_ssit_r[i_near_train_sq_idx[port]];
      end
    end
  end

  always_comb begin
    if (pend_valid_r) begin
      start_load_idx  = pend_load_idx_r;
      start_store_idx = pend_store_idx_r;
    end else if (take_near) begin
      start_load_idx  = near_load_q_r[near_rd_r];
      start_store_idx = near_store_q_r[near_rd_r];
    end else begin
      start_load_idx  = i_train_load_ssit_idx;
      start_store_idx = i_train_store_ssit_idx;
    end
  end

  assign pend_valid_nxt = buffer_in || (pend_valid_r && !train_start);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pend_valid_r <= 1'b0;
    end else begin
      pend_valid_r <= pend_valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (buffer_in) begin
      pend_load_idx_r  <= i_train_load_ssit_idx;
      pend_store_idx_r <= i_train_store_ssit_idx;
    end
  end

  // ROW READS
  // The load row goes to the lowest idle copy and the store row to the next.
  always_comb begin
    load_rd_copy    = port_free & ~(port_free - 1'b1);
    load_rd         = train_state_r == TRAIN_READ && load_rd_need_r && |port_free;
    free_after_load = load_rd ? port_free & ~load_rd_copy : port_free;
    store_rd_copy   = free_after_load & ~(free_after_load - 1'b1);
    store_rd        = train_state_r == TRAIN_READ && store_rd_need_r && |free_after_load;
    if (!load_rd) begin
      load_rd_copy = '0;
    end
    if (!store_rd) begin
      store_rd_copy = '0;
    end
  end

  // ROW WRITES
  // An idle copy takes the load row first and the store row in a later cycle.
  always_comb begin
    for (int copy = 0; copy < ALLOC_LANES; copy++) begin
      wr_load[copy] = train_state_r == TRAIN_WRITE && port_free[copy] && wr_load_left_r[copy];
      wr_store[copy] = train_state_r == TRAIN_WRITE && port_free[copy] &&
          !wr_load_left_r[copy] && wr_store_left_r[copy];
    end
  end

  always_comb begin
    if (train_state_r == TRAIN_MERGE) begin
      wr_load_left_nxt  = '1;
      wr_store_left_nxt = train_same_row ? '0 : '1;
    end else begin
      wr_load_left_nxt  = wr_load_left_r & ~wr_load;
      wr_store_left_nxt = wr_store_left_r & ~wr_store;
    end
    wr_left_nxt = train_state_nxt == TRAIN_WRITE ? wr_load_left_nxt | wr_store_left_nxt : '0;
  end

  assign train_done = train_state_r == TRAIN_WRITE &&
      (wr_load_left_r & ~wr_load) == '0 && (wr_store_left_r & ~wr_store) == '0;

  // SEQUENCE
  always_comb begin
    train_state_nxt = train_state_r;
    unique case (train_state_r)
      TRAIN_IDLE: begin
        if (train_start) begin
          train_state_nxt = TRAIN_READ;
        end
      end
      TRAIN_READ: begin
        if (!(load_rd_need_r && !load_rd) && !(store_rd_need_r && !store_rd)) begin
          train_state_nxt = TRAIN_MERGE;
        end
      end
      TRAIN_MERGE: train_state_nxt = TRAIN_WRITE;
      default: begin
        if (train_done) begin
          train_state_nxt = TRAIN_IDLE;
        end
      end
    endcase
  end

  // A step that has waited TRAIN_WAIT_LIMIT cycles blocks allocation, which
  // leaves every copy idle, so the sequence ends within three more blocks.
  always_comb begin
    train_age_nxt = train_age_r;
    near_nxt = train_start ? take_near : near_r;
    if (train_start) begin
      train_age_nxt = '0;
    end else if (train_state_r != TRAIN_IDLE && train_age_r != AGE_W'(TRAIN_WAIT_LIMIT)) begin
      train_age_nxt = train_age_r + 1'b1;
    end
    block_nxt = (train_state_nxt == TRAIN_READ || train_state_nxt == TRAIN_WRITE) &&
        train_age_nxt == AGE_W'(TRAIN_WAIT_LIMIT) && (!near_nxt || pend_valid_nxt);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      train_state_r <= TRAIN_IDLE;
      train_age_r   <= '0;
      block_r       <= 1'b0;
      near_r        <= 1'b0;
      load_rd_r     <= 1'b0;
      store_rd_r    <= 1'b0;
    end else begin
      train_state_r <= train_state_nxt;
      train_age_r   <= train_age_nxt;
      block_r       <= block_nxt;
      near_r        <= near_nxt;
      load_rd_r     <= load_rd;
      store_rd_r    <= store_rd;
    end
  end

  assign o_alloc_block = block_r;

  // MERGE
  // Both entries take one id: the existing one, the smaller of two, or a new
  // one made from the store's index. A row read in the previous cycle comes
  // straight from its copy, an earlier one from its register.
  logic [SLOT_W-1:0] load_slot;
  logic [SLOT_W-1:0] store_slot;
  logic [SSID_W-1:0] load_id;
  logic [SSID_W-1:0] store_id;
  logic              load_known;
  logic              store_known;
  logic [SSID_W-1:0] merged_id;
  logic [ ROW_W-1:0] load_row_nxt;
  logic [ ROW_W-1:0] store_row_nxt;

  always_comb begin
    load_row_in  = load_row_r;
    store_row_in = store_row_r;
    for (int copy = 0; copy < ALLOC_LANES; copy++) begin
      if (load_rd_r && load_rd_copy_r[copy]) begin
        load_row_in = ram_rd_data[copy];
      end
      if (store_rd_r && store_rd_copy_r[copy]) begin
        store_row_in = ram_rd_data[copy];
      end
    end
    if (train_same_row) begin
      store_row_in = load_row_in;
    end
  end

  assign load_slot   = train_load_idx_r[SLOT_W-1:0];
  assign store_slot  = train_store_idx_r[SLOT_W-1:0];
  assign load_id     = slot_id(load_row_in, load_slot);
  assign store_id    = slot_id(store_row_in, store_slot);
  assign load_known  = ssit_valid_r[train_load_idx_r];
  assign store_known = ssit_valid_r[train_store_idx_r];

  always_comb begin
    unique case ({
      load_known, store_known
    })
      2'b11:   merged_id = load_id < store_id ? load_id : store_id;
      2'b10:   merged_id = load_id;
      2'b01:   merged_id = store_id;
      default: merged_id = train_store_idx_r[SSID_W-1:0];
    endcase
  end

  always_comb begin
    load_row_nxt = load_row_in;
    store_row_nxt = store_row_in;
    load_row_nxt[load_slot*SSID_W+:SSID_W] = merged_id;
    if (train_same_row) begin
      load_row_nxt[store_slot*SSID_W+:SSID_W] = merged_id;
    end
    store_row_nxt[store_slot*SSID_W+:SSID_W] = merged_id;
  end

  // From the merge cycle until the last copy is written, a lookup of either
  // index of the pair takes the merged id from this register, so a load
  // allocated right after its ordering flush is already held.
  logic [SSID_W-1:0] merged_id_r;

  always_comb begin
    for (int lane = 0; lane < ALLOC_LANES; lane++) begin
      lane_in_pair[lane] = (train_state_r == TRAIN_MERGE || train_state_r == TRAIN_WRITE) &&
          (lane_ssit_idx[lane] == train_load_idx_r || lane_ssit_idx[lane] == train_store_idx_r);
    end
  end

  always_ff @(posedge i_clk) begin
    if (train_state_r == TRAIN_MERGE) begin
      merged_id_r <= merged_id;
    end
  end

  always_ff @(posedge i_clk) begin
    if (train_start) begin
      train_load_idx_r  <= start_load_idx;
      train_store_idx_r <= start_store_idx;
    end
    if (load_rd) begin
      load_rd_copy_r <= load_rd_copy;
    end
    if (store_rd) begin
      store_rd_copy_r <= store_rd_copy;
    end
    if (train_state_r == TRAIN_MERGE) begin
      load_row_r  <= load_row_nxt;
      store_row_r <= store_row_nxt;
    end else if (train_state_r == TRAIN_READ) begin
      load_row_r  <= load_row_in;
      store_row_r <= store_row_in;
    end
  end

  // The read and write flags are qualified by the state, so they need no reset.
  always_ff @(posedge i_clk) begin
    if (train_start) begin
      load_rd_need_r <= 1'b1;
      store_rd_need_r <= start_load_idx[SSIT_IDX_W-1:SLOT_W] != start_store_idx[SSIT_IDX_W-1:SLOT_W];
    end else begin
      load_rd_need_r  <= load_rd_need_r && !load_rd;
      store_rd_need_r <= store_rd_need_r && !store_rd;
    end
    wr_load_left_r  <= wr_load_left_nxt;
    wr_store_left_r <= wr_store_left_nxt;
  end

  // SSIT VALID BITS
  // Both entries become valid when the last copy is written. Until then the
  // pair's lookups are covered by the merged id above.
  logic [CLEAR_PERIOD_W-1:0] clear_count_r;
  logic                      clear_now;

  assign clear_now = &clear_count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      clear_count_r <= '0;
      ssit_valid_r  <= '0;
    end else begin
      clear_count_r <= clear_count_r + 1'b1;
      for (int entry = 0; entry < SSIT_ENTRIES; entry++) begin
        if (train_done && (train_load_idx_r == SSIT_IDX_W'(entry) ||
                           train_store_idx_r == SSIT_IDX_W'(entry))) begin
          ssit_valid_r[entry] <= 1'b1;
        end else if (clear_now) begin
          ssit_valid_r[entry] <= 1'b0;
        end
      end
    end
  end

  // NEAR-MISS BITS
  // A load index with a near miss and no set yet is held on the youngest
  // older SQ entry. The bit is set by every near miss and violation, trained
  // or dropped, so a load is covered from its next allocation on.
  logic [SSIT_ENTRIES-1:0] near_set;

  always_comb begin
    near_set = '0;
    for (int port = 0; port < NEAR_PORTS; port++) begin
      if (i_near_train_valid[port]) begin
        near_set[i_near_train_load_ssit_idx[port]] = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      near_seen_r <= '0;
    end else begin
      for (int entry = 0; entry < SSIT_ENTRIES; entry++) begin
        if (near_set[entry] || i_train_valid && i_train_load_ssit_idx == SSIT_IDX_W'(entry)) begin
          near_seen_r[entry] <= 1'b1;
        end else if (clear_now) begin
          near_seen_r[entry] <= 1'b0;
        end
      end
    end
  end

  // SSIT RAM COPIES
  logic [ALLOC_LANES-1:0]                 ram_en;
  logic [ALLOC_LANES-1:0]                 ram_we;
  logic [ALLOC_LANES-1:0][ROW_ADDR_W-1:0] ram_addr;
  logic [ALLOC_LANES-1:0][     ROW_W-1:0] ram_wr_data;

  always_comb begin
    for (int copy = 0; copy < ALLOC_LANES; copy++) begin
      ram_en[copy] = !port_free[copy] || load_rd_copy[copy] || store_rd_copy[copy] ||
          wr_load[copy] || wr_store[copy];
      ram_we[copy] = wr_load[copy] || wr_store[copy];
      ram_wr_data[copy] = wr_load[copy] ? load_row_r : store_row_r;
      if (!port_free[copy]) begin
        ram_addr[copy] = lane_ssit_idx[LANE_W'(copy)-rot_r][SSIT_IDX_W-1:SLOT_W];
      end else if (store_rd_copy[copy] || wr_store[copy]) begin
        ram_addr[copy] = train_store_idx_r[SSIT_IDX_W-1:SLOT_W];
      end else begin
        ram_addr[copy] = train_load_idx_r[SSIT_IDX_W-1:SLOT_W];
      end
    end
  end

  for (genvar copy = 0; copy < ALLOC_LANES; copy++) begin : g_ssit
    mfl_ram_1rw #(
        .DEPTH(SSIT_ROWS),
        .WIDTH(ROW_W)
    ) u_ssit (
        .i_clk    (i_clk),
        .i_en     (ram_en[copy]),
        .i_we     (ram_we[copy]),
        .i_addr   (ram_addr[copy]),
        .i_wr_data(ram_wr_data[copy]),
        .o_rd_data(ram_rd_data[copy])
    );
  end

  // LOOKUP STAGE
  // The lanes read in the allocation cycle arrive here with their RAM data.
  // A flush in this cycle drops the whole group.
  logic [ALLOC_LANES-1:0]               s1_load_r;
  logic [ALLOC_LANES-1:0]               s1_near_r;
  logic [ALLOC_LANES-1:0]               s1_store_r;
  logic [ALLOC_LANES-1:0][  SLOT_W-1:0] s1_slot_r;
  logic [ALLOC_LANES-1:0]               s1_in_pair_r;
  logic [ALLOC_LANES-1:0][LQ_PTR_W-1:0] s1_lq_ptr_r;
  logic [ALLOC_LANES-1:0][SQ_PTR_W-1:0] s1_sq_ptr_r;
  logic                                 flush_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_load_r  <= '0;
      s1_near_r  <= '0;
      s1_store_r <= '0;
      flush_r    <= 1'b0;
    end else begin
      s1_load_r  <= lane_load & (lane_known | lane_near);
      s1_near_r  <= lane_load & lane_near;
      s1_store_r <= lane_store & lane_known;
      flush_r    <= i_flush_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < ALLOC_LANES; lane++) begin
      s1_slot_r[lane]    <= lane_ssit_idx[lane][SLOT_W-1:0];
      s1_in_pair_r[lane] <= lane_in_pair[lane];
    end
    s1_rot_r    <= rot_r;
    s1_lq_ptr_r <= i_lq_alloc_ptr;
    s1_sq_ptr_r <= i_sq_alloc_ptr;
  end

  logic [ALLOC_LANES-1:0]               s1_load;
  logic [ALLOC_LANES-1:0]               s1_store;
  logic [ALLOC_LANES-1:0][  SSID_W-1:0] s1_id;
  logic [ALLOC_LANES-1:0]               seen_valid;
  logic [ALLOC_LANES-1:0][SQ_PTR_W-1:0] seen_ptr;

  assign s1_load  = s1_load_r & {ALLOC_LANES{!i_flush_valid}};
  assign s1_store = s1_store_r & {ALLOC_LANES{!i_flush_valid}};

  // LFST
  logic [LFST_ENTRIES-1:0]               lfst_valid_r;
  logic [LFST_ENTRIES-1:0][SQ_PTR_W-1:0] lfst_ptr_r;
  logic [LFST_ENTRIES-1:0]               lfst_valid_nxt;
  logic [LFST_ENTRIES-1:0][SQ_PTR_W-1:0] lfst_ptr_nxt;

  always_comb begin
    for (int lane = 0; lane < ALLOC_LANES; lane++) begin
      s1_id[lane] = s1_in_pair_r[lane] ? merged_id_r :
          slot_id(ram_rd_data[LANE_W'(lane)+s1_rot_r], s1_slot_r[lane]);
      seen_valid[lane] = lfst_valid_r[s1_id[lane]];
      seen_ptr[lane] = lfst_ptr_r[s1_id[lane]];
      for (int earlier = 0; earlier < lane; earlier++) begin
        if (s1_store[earlier] && s1_id[earlier] == s1_id[lane]) begin
          seen_valid[lane] = 1'b1;
          seen_ptr[lane]   = s1_sq_ptr_r[earlier];
        end
      end
    end
  end

  // An entry is dropped once its store has left the SQ, or in the cycle after
  // a flush if its store was removed.
  always_comb begin
    for (int set = 0; set < LFST_ENTRIES; set++) begin
      lfst_valid_nxt[set] = lfst_valid_r[set] && !older(lfst_ptr_r[set], i_sq_head_ptr) &&
          !(flush_r && same_or_younger(lfst_ptr_r[set], i_sq_tail_ptr));
      lfst_ptr_nxt[set] = lfst_ptr_r[set];
      for (int lane = 0; lane < ALLOC_LANES; lane++) begin
        if (s1_store[lane] && s1_id[lane] == SSID_W'(set)) begin
          lfst_valid_nxt[set] = 1'b1;
          lfst_ptr_nxt[set]   = s1_sq_ptr_r[lane];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lfst_valid_r <= '0;
    end else begin
      lfst_valid_r <= lfst_valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    lfst_ptr_r <= lfst_ptr_nxt;
  end

  // OUTPUT REGISTERS
  logic [ALLOC_LANES-1:0]               pred_valid_r;
  logic [ALLOC_LANES-1:0][LQ_PTR_W-1:0] pred_lq_ptr_r;
  logic [ALLOC_LANES-1:0]               pred_store_valid_r;
  logic [ALLOC_LANES-1:0]               pred_near_r;
  logic [ALLOC_LANES-1:0][SQ_PTR_W-1:0] pred_sq_ptr_r;
  logic [ALLOC_LANES-1:0]               link_valid_r;
  logic [ALLOC_LANES-1:0][SQ_PTR_W-1:0] link_sq_ptr_r;
  logic [ALLOC_LANES-1:0]               link_prev_valid_r;
  logic [ALLOC_LANES-1:0][SQ_PTR_W-1:0] link_prev_sq_ptr_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pred_valid_r <= '0;
      link_valid_r <= '0;
    end else begin
      pred_valid_r <= s1_load;
      link_valid_r <= s1_store;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < ALLOC_LANES; lane++) begin
      pred_store_valid_r[lane] <= seen_valid[lane] || s1_near_r[lane];
      pred_near_r[lane]        <= s1_near_r[lane];
      pred_sq_ptr_r[lane]      <= s1_near_r[lane] ? sq_retreat(s1_sq_ptr_r[lane]) : seen_ptr[lane];
    end
    pred_lq_ptr_r      <= s1_lq_ptr_r;
    link_sq_ptr_r      <= s1_sq_ptr_r;
    link_prev_valid_r  <= seen_valid;
    link_prev_sq_ptr_r <= seen_ptr;
  end

  assign o_ld_pred_valid       = pred_valid_r;
  assign o_ld_pred_lq_ptr      = pred_lq_ptr_r;
  assign o_ld_pred_store_valid = pred_store_valid_r;
  assign o_ld_pred_near        = pred_near_r;
  assign o_ld_pred_sq_ptr      = pred_sq_ptr_r;
  assign o_st_link_valid       = link_valid_r;
  assign o_st_link_sq_ptr      = link_sq_ptr_r;
  assign o_st_link_prev_valid  = link_prev_valid_r;
  assign o_st_link_prev_sq_ptr = link_prev_sq_ptr_r;

  // ASSERTIONS
  a_no_alloc_while_blocked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      block_r |-> !(|i_lq_alloc_valid) && !(|i_sq_alloc_valid))
  else $error("allocation while training owns the SSIT port");

  a_block_only_after_wait :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      block_r |-> train_age_r == AGE_W'(TRAIN_WAIT_LIMIT) &&
      (train_state_r == TRAIN_READ || train_state_r == TRAIN_WRITE) && (!near_r || pend_valid_r))
  else $error("allocation blocked before training had waited its limit");

  a_training_ends :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      train_start && !take_near |-> ##[3:TRAIN_WAIT_LIMIT+4] train_done)
  else $error("training did not end within its bound");

  a_near_ends_once_blocked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      near_r && pend_valid_r && train_state_r != TRAIN_IDLE |->
      ##[0:TRAIN_WAIT_LIMIT+4] train_state_r == TRAIN_IDLE)
  else $error("near-miss training did not end after a violation was buffered");

  a_train_port_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ((load_rd_copy | store_rd_copy | wr_load | wr_store) & ~port_free) == '0)
  else $error("training used a copy that allocation reads");

  a_near_queue_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      near_count_r <= NEAR_CNT_W'(NEAR_DEPTH) && !(near_pop && !near_queued));

  // Every dropped near miss is on a higher port than every queued one.
  logic [NEAR_PORTS-1:0] near_dropped;

  assign near_dropped = i_near_train_valid & ~near_push;

  a_near_push_in_port_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      near_dropped == '0 || near_push < (near_dropped & ~(near_dropped - NEAR_PORTS'(1))))
  else $error("a near miss was dropped ahead of a higher port");

  a_one_row_per_copy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (load_rd_copy & store_rd_copy) == '0 && (wr_load & wr_store) == '0);

  for (genvar lane = 0; lane < ALLOC_LANES; lane++) begin : g_lane_assert
    a_pred_only_for_held_load :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ld_pred_valid[lane] |-> $past(
        o_alloc_hold[lane], 2
    ))
    else $error("prediction on lane %0d for a load that was not held", lane);

    a_near_prediction_has_store :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_ld_pred_valid[lane] && o_ld_pred_near[lane] |-> o_ld_pred_store_valid[lane]);

    a_link_older :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_st_link_valid[lane] && o_st_link_prev_valid[lane] |->
        o_st_link_prev_sq_ptr[lane] != o_st_link_sq_ptr[lane])
    else $error("store on lane %0d linked to itself", lane);
  end

endmodule
