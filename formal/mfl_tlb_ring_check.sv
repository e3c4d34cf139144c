// Three ring stops with bounded INVAL work, checked for the SYNC return bound.
module mfl_tlb_ring_check
  import mfl_tlb_pkg::*;
#(
    parameter  int NODES = 3,
    parameter  int WORK_LIMIT = 2,  // cycles from taking an INVAL to its drain done
    localparam int HOPS = 2 * NODES + 2,  // cycles a message can spend at one stop outside a parked slot
    // A SYNC crosses NODES - 1 other stops and waits at each for at most NODES - 1 INVALs.
    localparam int SYNC_BOUND = NODES * HOPS + (NODES - 1) * (NODES - 1) * (WORK_LIMIT + 1),
    localparam int AGE_W = $clog2(SYNC_BOUND + 2),
    localparam int WORK_W = $clog2(WORK_LIMIT + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    // STIMULUS
    input logic [NODES-1:0] i_pick_node_rst_n,
    input logic [NODES-1:0] i_pick_bcast,
    input logic [NODES-1:0] i_pick_finish,

    // RETURNED SYNCS, counted by the simulation
    output logic [NODES-1:0] o_sync_back
);

  // RING
  logic          [NODES-1:0] link_valid;
  logic          [NODES-1:0] link_ready;
  tlb_ring_msg_t [NODES-1:0] link_msg;
  logic          [NODES-1:0] bcast_ready;
  logic          [NODES-1:0] sync_home;
  logic          [NODES-1:0] inval_valid;
  logic          [NODES-1:0] inval_ready;
  tlb_fence_t    [NODES-1:0] inval;
  logic          [NODES-1:0] inval_done;
  logic          [NODES-1:0] node_rst_n;

  assign node_rst_n = i_pick_node_rst_n & {NODES{i_rst_n}};

  for (genvar n = 0; n < NODES; n++) begin : g_node
    localparam int PREV = (n + NODES - 1) % NODES;

    mfl_tlb_ring #(
        .NODES  (NODES),
        .NODE_ID(n)
    ) u_ring (
        .i_clk        (i_clk),
        .i_ring_rst_n (i_rst_n),
        .i_node_rst_n (node_rst_n[n]),
        .i_ring_valid (link_valid[PREV]),
        .o_ring_ready (link_ready[PREV]),
        .i_ring_msg   (link_msg[PREV]),
        .o_ring_valid (link_valid[n]),
        .i_ring_ready (link_ready[n]),
        .o_ring_msg   (link_msg[n]),
        .i_bcast_valid(i_pick_bcast[n]),
        .o_bcast_ready(bcast_ready[n]),
        .i_bcast      ('0),
        .o_sync_home  (sync_home[n]),
        .o_inval_valid(inval_valid[n]),
        .i_inval_ready(inval_ready[n]),
        .o_inval      (inval[n]),
        .i_inval_done (inval_done[n])
    );
  end

  // INVAL WORK
  // Each node takes one INVAL at a time and ends its application and drain
  // after one to WORK_LIMIT cycles.
  logic [NODES-1:0] working_r;
  logic [NODES-1:0][WORK_W-1:0] work_age_r;

  for (genvar n = 0; n < NODES; n++) begin : g_work
    assign inval_ready[n] = !working_r[n];
    assign inval_done[n] = working_r[n] && (i_pick_finish[n] || work_age_r[n] == WORK_W'(WORK_LIMIT - 1));

    always_ff @(posedge i_clk) begin
      if (!node_rst_n[n]) begin
        working_r[n]  <= 1'b0;
        work_age_r[n] <= '0;
      end else if (inval_valid[n] && inval_ready[n]) begin
        working_r[n]  <= 1'b1;
        work_age_r[n] <= '0;
      end else if (inval_done[n]) begin
        working_r[n]  <= 1'b0;
        work_age_r[n] <= '0;
      end else if (working_r[n]) begin
        work_age_r[n] <= work_age_r[n] + 1'b1;
      end
    end
  end

  // SYNC AGE
  // A broadcast is out from the cycle its ring stop takes it until its own
  // SYNC enters the stop again.
  logic [NODES-1:0] out_r;
  logic [NODES-1:0][AGE_W-1:0] age_r;
  logic [NODES-1:0] sync_back;

  for (genvar n = 0; n < NODES; n++) begin : g_age
    localparam int PREV = (n + NODES - 1) % NODES;

    assign sync_back[n] = link_valid[PREV] && link_ready[PREV] && link_msg[PREV].kind == RING_SYNC &&
        link_msg[PREV].origin == TLB_NODE_W'(n);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        out_r[n] <= 1'b0;
        age_r[n] <= '0;
      end else if (i_pick_bcast[n] && bcast_ready[n]) begin
        out_r[n] <= 1'b1;
        age_r[n] <= '0;
      end else if (sync_back[n]) begin
        out_r[n] <= 1'b0;
        age_r[n] <= '0;
      end else if (out_r[n]) begin
        age_r[n] <= age_r[n] + 1'b1;
      end
    end
  end

  assign o_sync_back = sync_back;

  // ASSERTIONS
  // One clocked expression each, so that Yosys proves them and Verilator runs
  // the same properties.
  for (genvar n = 0; n < NODES; n++) begin : g_checks
    a_sync_bound :
    assert property (@(posedge i_clk) !i_rst_n || age_r[n] <= AGE_W'(SYNC_BOUND));

    a_home_only_when_out :
    assert property (@(posedge i_clk) !i_rst_n || !sync_back[n] || out_r[n]);

    c_sync_back :
    cover property (@(posedge i_clk) i_rst_n && sync_back[n] && age_r[n] > AGE_W'(2 * NODES));
  end

`ifdef FORMAL
  // FORMAL RESET
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  always_comb begin
    if (!started_r) begin
      assume (!i_rst_n);
    end
  end
`endif

endmodule
