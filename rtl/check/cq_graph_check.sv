// =============================================================================
// cq_graph_check.sv  Assertions for cq_graph
// =============================================================================

// A checker reads only the fields that its properties need
/* verilator lint_off UNUSEDSIGNAL */
module cq_graph_check
  import cq_pkg::*;
  import cq_grow_pkg::*;
#(
    parameter cq_graph_e GRAPH = GRAPH_X,
    parameter int        PORTS = GROW_LANES + 1
) (
    input logic                                                   clk,
    input logic                                                   rst_n,
    input cq_geometry_t                                           geometry,
    input logic          [      1:0][QUBIT_MAX-1:0][WEIGHT_W-1:0] spatial_class,
    input logic          [      1:0][ STAB_MAX-1:0][WEIGHT_W-1:0] time_class,
    input logic          [      1:0][ STAB_MAX-1:0]               dead_stab,
    input logic          [      1:0][QUBIT_MAX-1:0]               dead_qubit,
    input logic          [PORTS-1:0]                              query_valid,
    input cq_vertex_t    [PORTS-1:0]                              query_vertex,
    input logic          [PORTS-1:0]                              rsp_valid,
    input cq_edge_list_t [PORTS-1:0]                              rsp_edges
);

  localparam cq_row_table_t RowOfPos = (GRAPH == GRAPH_X) ? X_ROW_OF_POS : Z_ROW_OF_POS;
  localparam cq_k_table_t KOfPos = (GRAPH == GRAPH_X) ? X_K_OF_POS : Z_K_OF_POS;

  // ===========================================================================
  // Reference geometry
  // ===========================================================================

  // Built from the position tables rather than the column shift of the RTL
  function automatic int column_of(int row, int k);
    return (GRAPH == GRAPH_X) ? 2 * k + 2 - (row & 1) : 2 * k + 1 - (row & 1);
  endfunction

  // Position of the live stabilizer at plaquette (i, j), or -1
  function automatic int plaquette_pos(int i, int j, int distance);
    for (int pos = 0; pos < STAB_MAX; pos++) begin
      if (int'(RowOfPos[pos]) == i && column_of(
              int'(RowOfPos[pos]), int'(KOfPos[pos])
          ) == j && stab_present(
              GRAPH, DIST_W'(distance), RowOfPos[pos], KOfPos[pos]
          )) begin
        return pos;
      end
    end
    return -1;
  endfunction

  function automatic int qubit_row_of(int row, int edge_index);
    return (edge_index < 2) ? row - 1 : row;
  endfunction

  function automatic int qubit_col_of(int column, int edge_index);
    return ((edge_index & 1) != 0) ? column : column - 1;
  endfunction

  function automatic cq_edge_list_t expected_edges(
      input cq_vertex_t vertex, input cq_geometry_t shape,
      input logic [QUBIT_MAX-1:0][WEIGHT_W-1:0] spatial,
      input logic [STAB_MAX-1:0][WEIGHT_W-1:0] timing, input logic [STAB_MAX-1:0] dead_stabs,
      input logic [QUBIT_MAX-1:0] dead_qubits);
    cq_edge_list_t edges;
    int            distance;
    int            row;
    int            column;
    int            layer;
    int            pos;

    edges    = '0;
    distance = int'(shape.distance);
    row      = int'(vertex.row);
    column   = column_of(row, int'(vertex.k));
    layer    = int'(vertex.layer);
    pos      = plaquette_pos(row, column, distance);

    for (int edge_index = 0; edge_index < 4; edge_index++) begin
      int qubit_row;
      int qubit_col;
      int other;
      int qubit;
      qubit_row = qubit_row_of(row, edge_index);
      qubit_col = qubit_col_of(column, edge_index);
      if (qubit_row >= 0 && qubit_row < distance && qubit_col >= 0 && qubit_col < distance) begin
        qubit = qubit_row * MAX_DISTANCE + qubit_col;
        other = plaquette_pos(
            (edge_index < 2) ? row - 1 : row + 1,
            ((edge_index & 1) != 0) ? column + 1 : column - 1,
            distance
        );
        edges[edge_index].present = 1'b1;
        edges[edge_index].boundary = (other < 0) || dead_stabs[(other<0)?0 : other];
        edges[edge_index].addr = EDGE_W'(layer * QUBIT_MAX + qubit);
        edges[edge_index].weight = spatial[qubit];
        edges[edge_index].dead = dead_qubits[qubit];
        edges[edge_index].qubit_row = ROW_W'(qubit_row);
        edges[edge_index].qubit_col = COL_W'(qubit_col);
        edges[edge_index].lower_layer = LAYER_W'(layer);
        if (!edges[edge_index].boundary) begin
          edges[edge_index].neighbor.layer = LAYER_W'(layer);
          edges[edge_index].neighbor.row   = RowOfPos[other];
          edges[edge_index].neighbor.k     = KOfPos[other];
          edges[edge_index].neighbor.addr  = VERTEX_W'(layer * STAB_MAX + other);
        end
      end
    end

    if (layer >= 1) begin
      edges[EDGE_DOWN].present = 1'b1;
      edges[EDGE_DOWN].time_edge = 1'b1;
      edges[EDGE_DOWN].neighbor = '{
          LAYER_W'(layer - 1),
          vertex.row,
          vertex.k,
          VERTEX_W'((layer - 1) * STAB_MAX + pos)
      };
      edges[EDGE_DOWN].addr = EDGE_W'(SPATIAL_EDGES + (layer - 1) * STAB_MAX + pos);
      edges[EDGE_DOWN].weight = timing[pos];
      edges[EDGE_DOWN].lower_layer = LAYER_W'(layer - 1);
      edges[EDGE_DOWN].pos = POS_W'(pos);
    end

    if (layer + 1 < int'(shape.layers) || (layer + 1 == int'(shape.layers) && shape.top != TOP_CLOSED)) begin
      edges[EDGE_UP].present     = 1'b1;
      edges[EDGE_UP].time_edge   = 1'b1;
      edges[EDGE_UP].boundary    = (layer + 1 == int'(shape.layers));
      edges[EDGE_UP].addr        = EDGE_W'(SPATIAL_EDGES + layer * STAB_MAX + pos);
      edges[EDGE_UP].weight      = timing[pos];
      edges[EDGE_UP].lower_layer = LAYER_W'(layer);
      edges[EDGE_UP].pos         = POS_W'(pos);
      if (!edges[EDGE_UP].boundary) begin
        edges[EDGE_UP].neighbor = '{
            LAYER_W'(layer + 1),
            vertex.row,
            vertex.k,
            VERTEX_W'((layer + 1) * STAB_MAX + pos)
        };
      end
    end
    return edges;
  endfunction

  // A live vertex of the window, its address matching its coordinates
  function automatic logic live_vertex(input cq_vertex_t vertex, input cq_geometry_t shape,
                                       input logic [STAB_MAX-1:0] dead_stabs);
    int pos;
    pos = plaquette_pos(int'(vertex.row), column_of(int'(vertex.row), int'(vertex.k)),
                        int'(shape.distance));
    return (pos >= 0) && !dead_stabs[(pos < 0) ? 0 : pos] && (vertex.layer < shape.layers)
        && (int'(vertex.addr) == int'(vertex.layer) * STAB_MAX + pos);
  endfunction

  // The far end of every inner spatial edge sees the same qubit through the
  // opposite local edge (NW and SE, NE and SW)
  function automatic logic edges_symmetric(input cq_vertex_t vertex, input cq_edge_list_t edges);
    for (int edge_index = 0; edge_index < 4; edge_index++) begin
      if (edges[edge_index].present && !edges[edge_index].boundary) begin
        cq_vertex_t other;
        int         other_row;
        int         other_col;
        other     = edges[edge_index].neighbor;
        other_row = qubit_row_of(int'(other.row), 3 - edge_index);
        other_col = qubit_col_of(column_of(int'(other.row), int'(other.k)), 3 - edge_index);
        if (int'(edges[edge_index].addr) != int'(other.layer) * QUBIT_MAX
                                            + other_row * MAX_DISTANCE + other_col) begin
          return 1'b0;
        end
        if (other.layer != vertex.layer) return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // The support table reads all present edges of a vertex in one cycle
  function automatic logic banks_distinct(input cq_edge_list_t edges);
    logic [SUPPORT_BANKS-1:0] taken;
    taken = '0;
    for (int edge_index = 0; edge_index < LOCAL_EDGES; edge_index++) begin
      if (edges[edge_index].present) begin
        if (taken[support_bank(edges[edge_index].addr)]) return 1'b0;
        taken[support_bank(edges[edge_index].addr)] = 1'b1;
      end
    end
    return 1'b1;
  endfunction

  // ===========================================================================
  // Alignment with the pipeline
  // ===========================================================================

  logic         [PORTS-1:0]                              valid_stage     [GRAPH_LATENCY];
  cq_vertex_t   [PORTS-1:0]                              vertex_stage    [GRAPH_LATENCY];
  cq_geometry_t                                          geometry_stage  [GRAPH_LATENCY];
  logic         [      1:0][QUBIT_MAX-1:0][WEIGHT_W-1:0] spatial_last;
  logic         [      1:0][ STAB_MAX-1:0][WEIGHT_W-1:0] time_last;
  logic         [      1:0][ STAB_MAX-1:0]               dead_stab_last;
  logic         [      1:0][QUBIT_MAX-1:0]               dead_qubit_last;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int stage = 0; stage < GRAPH_LATENCY; stage++) valid_stage[stage] <= '0;
    end else begin
      valid_stage[0] <= query_valid;
      for (int stage = 1; stage < GRAPH_LATENCY; stage++)
      valid_stage[stage] <= valid_stage[stage-1];
    end
  end

  always_ff @(posedge clk) begin
    vertex_stage[0]   <= query_vertex;
    geometry_stage[0] <= geometry;
    for (int stage = 1; stage < GRAPH_LATENCY; stage++) begin
      vertex_stage[stage]   <= vertex_stage[stage-1];
      geometry_stage[stage] <= geometry_stage[stage-1];
    end
    spatial_last    <= spatial_class;
    time_last       <= time_class;
    dead_stab_last  <= dead_stab;
    dead_qubit_last <= dead_qubit;
  end

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ===========================================================================
  // Properties
  // ===========================================================================

  for (genvar port = 0; port < PORTS; port++) begin : g_port
    cq_vertex_t    vertex;
    cq_geometry_t  shape;
    cq_edge_list_t expected;
    logic          bank;

    assign vertex = vertex_stage[GRAPH_LATENCY-1][port];
    assign shape = geometry_stage[GRAPH_LATENCY-1];
    assign bank = shape.bank;
    assign expected = expected_edges(
        vertex,
        shape,
        spatial_last[bank],
        time_last[bank],
        dead_stab_last[bank],
        dead_qubit_last[bank]
    );

    query_is_live :
    assert property (query_valid[port] |-> live_vertex(
        query_vertex[port], geometry, dead_stab[geometry.bank]
    ))
    else $error("port %0d queried vertex %p that is not live", port, query_vertex[port]);

    response_latency :
    assert property (rsp_valid[port] == valid_stage[GRAPH_LATENCY-1][port])
    else $error("port %0d response not exactly %0d cycles after its query", port, GRAPH_LATENCY);

    edges_expected :
    assert property (rsp_valid[port] |-> rsp_edges[port] == expected)
    else $error("port %0d vertex %p edges %p expected %p", port, vertex, rsp_edges[port], expected);

    neighbours_symmetric :
    assert property (rsp_valid[port] |-> edges_symmetric(vertex, rsp_edges[port]))
    else $error("port %0d vertex %p has a neighbour that does not see it back", port, vertex);

    support_banks_distinct :
    assert property (rsp_valid[port] |-> banks_distinct(rsp_edges[port]))
    else $error("port %0d vertex %p has two edges on one support bank", port, vertex);

    neighbours_live :
    assert property (rsp_valid[port] |->
                     (!rsp_edges[port][EDGE_NW].present || rsp_edges[port][EDGE_NW].boundary
                      || live_vertex(
        rsp_edges[port][EDGE_NW].neighbor, shape, dead_stab_last[bank]
    )) && (!rsp_edges[port][EDGE_NE].present || rsp_edges[port][EDGE_NE].boundary || live_vertex(
        rsp_edges[port][EDGE_NE].neighbor, shape, dead_stab_last[bank]
    )) && (!rsp_edges[port][EDGE_SW].present || rsp_edges[port][EDGE_SW].boundary || live_vertex(
        rsp_edges[port][EDGE_SW].neighbor, shape, dead_stab_last[bank]
    )) && (!rsp_edges[port][EDGE_SE].present || rsp_edges[port][EDGE_SE].boundary || live_vertex(
        rsp_edges[port][EDGE_SE].neighbor, shape, dead_stab_last[bank]
    )))
    else $error("port %0d vertex %p has a neighbour that is not live", port, vertex);
  end

endmodule
/* verilator lint_on UNUSEDSIGNAL */

bind cq_graph cq_graph_check #(
    .GRAPH(GRAPH)
) u_graph_check (
    .clk          (clk),
    .rst_n        (rst_n),
    .geometry     (graph_if.geometry),
    .spatial_class(spatial_class),
    .time_class   (time_class),
    .dead_stab    (dead_stab),
    .dead_qubit   (dead_qubit),
    .query_valid  ({graph_if.peel_valid, graph_if.lane_valid}),
    .query_vertex ({graph_if.peel_vertex, graph_if.lane_vertex}),
    .rsp_valid    ({graph_if.peel_rsp_valid, graph_if.lane_rsp_valid}),
    .rsp_edges    ({graph_if.peel_edges, graph_if.lane_edges})
);
