// Oldest-first pick of up to two entries of a circular queue, as a balanced select tree.
module mfl_lq_age_pick #(
    parameter  int ENTRIES = 64,
    parameter  int PICKS   = 1,
    parameter  int DATA_W  = 8,
    localparam int IDX_W   = $clog2(ENTRIES)
) (
    input  logic [ENTRIES-1:0][DATA_W-1:0] i_data,
    input  logic [ENTRIES-1:0]             i_valid,
    input  logic [  IDX_W-1:0]             i_start,
    output logic [  PICKS-1:0]             o_valid,
    output logic [  PICKS-1:0][DATA_W-1:0] o_data
);

  localparam int LEAVES = 2 * ENTRIES;
  localparam int NODES = 2 * LEAVES - 1;

  if (ENTRIES != 2 ** IDX_W || PICKS < 1 || PICKS > 2) begin : g_bad_shape
    $error("mfl_lq_age_pick: ENTRIES must be a power of two and PICKS one or two");
  end

  // Node n merges nodes 2n+1 (older) and 2n+2 (younger). Each node keeps its
  // oldest PICKS valid entries, oldest first.
  logic [  NODES-1:0][PICKS-1:0]             node_valid;
  logic [  NODES-1:0][PICKS-1:0][DATA_W-1:0] node_data;

  // LEAVES
  // Entries at or above the start index are older than those below it, so the
  // left half of the leaves holds them and the right half holds the rest.
  logic [ENTRIES-1:0]                        below_start;

  assign below_start = (ENTRIES'(1) << i_start) - ENTRIES'(1);

  for (genvar leaf = 0; leaf < LEAVES; leaf++) begin : g_leaf
    localparam int ENTRY = leaf % ENTRIES;
    localparam bit OLDER_HALF = leaf < ENTRIES;

    assign node_valid[LEAVES-1+leaf][0] = i_valid[ENTRY] && (below_start[ENTRY] != OLDER_HALF);
    assign node_data[LEAVES-1+leaf][0]  = i_data[ENTRY];
    if (PICKS > 1) begin : g_second
      assign node_valid[LEAVES-1+leaf][1] = 1'b0;
      assign node_data[LEAVES-1+leaf][1]  = '0;
    end
  end

  // MERGE
  for (genvar node = 0; node < LEAVES - 1; node++) begin : g_node
    localparam int OLDER = 2 * node + 1;
    localparam int YOUNGER = 2 * node + 2;

    assign node_valid[node][0] = node_valid[OLDER][0] || node_valid[YOUNGER][0];
    assign node_data[node][0]  = node_valid[OLDER][0] ? node_data[OLDER][0] : node_data[YOUNGER][0];
    if (PICKS > 1) begin : g_second
      assign node_valid[node][1] = node_valid[OLDER][0] ?
          node_valid[OLDER][1] || node_valid[YOUNGER][0] : node_valid[YOUNGER][1];
      assign node_data[node][1] = !node_valid[OLDER][0] ? node_data[YOUNGER][1] :
                                  node_valid[OLDER][1] ? node_data[OLDER][1] :
                                  node_data[YOUNGER][0];
    end
  end

  assign o_valid = node_valid[0];
  assign o_data  = node_data[0];

  // The tree has no clock. The modules that take two picks assert their order.

endmodule
