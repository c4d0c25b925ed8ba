// =============================================================================
// cq_graph.sv  Arithmetic decoding graph with one pipeline per port
// =============================================================================

module cq_graph
  import cq_pkg::*;
#(
    parameter cq_graph_e GRAPH = GRAPH_X
) (
    input logic             clk,
    input logic             rst_n,
          cq_bank_if.user   bank_if,
          cq_graph_if.graph graph_if
);

  // ===========================================================================
  // Bank fields of this graph
  // ===========================================================================

  logic [1:0][QUBIT_MAX-1:0][WEIGHT_W-1:0] spatial_class;
  logic [1:0][ STAB_MAX-1:0][WEIGHT_W-1:0] time_class;
  logic [1:0][ STAB_MAX-1:0]               dead_stab;
  logic [1:0][QUBIT_MAX-1:0]               dead_qubit;

  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    assign spatial_class[bank] = bank_if.bank[bank].spatial_class[GRAPH];
    assign time_class[bank]    = bank_if.bank[bank].time_class[GRAPH];
    assign dead_stab[bank]     = bank_if.bank[bank].dead_stab[GRAPH];
    assign dead_qubit[bank]    = bank_if.bank[bank].dead_qubit;
  end

  // ===========================================================================
  // Query pipelines
  // ===========================================================================

  for (genvar lane = 0; lane < GROW_LANES; lane++) begin : g_lane
    cq_graph_query #(
        .GRAPH(GRAPH)
    ) u_query (
        .clk          (clk),
        .rst_n        (rst_n),
        .bank         (graph_if.geometry.bank),
        .distance     (graph_if.geometry.distance),
        .layers       (graph_if.geometry.layers),
        .top          (graph_if.geometry.top),
        .spatial_class(spatial_class),
        .time_class   (time_class),
        .dead_stab    (dead_stab),
        .dead_qubit   (dead_qubit),
        .query_valid  (graph_if.lane_valid[lane]),
        .query_vertex (graph_if.lane_vertex[lane]),
        .rsp_valid    (graph_if.lane_rsp_valid[lane]),
        .rsp_edges    (graph_if.lane_edges[lane])
    );
  end

  cq_graph_query #(
      .GRAPH(GRAPH)
  ) u_peel_query (
      .clk          (clk),
      .rst_n        (rst_n),
      .bank         (graph_if.geometry.bank),
      .distance     (graph_if.geometry.distance),
      .layers       (graph_if.geometry.layers),
      .top          (graph_if.geometry.top),
      .spatial_class(spatial_class),
      .time_class   (time_class),
      .dead_stab    (dead_stab),
      .dead_qubit   (dead_qubit),
      .query_valid  (graph_if.peel_valid),
      .query_vertex (graph_if.peel_vertex),
      .rsp_valid    (graph_if.peel_rsp_valid),
      .rsp_edges    (graph_if.peel_edges)
  );

endmodule
