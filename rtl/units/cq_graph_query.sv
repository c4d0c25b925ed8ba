// =============================================================================
// cq_graph_query.sv  One query pipeline of the decoding graph
// =============================================================================

module cq_graph_query
  import cq_pkg::*;
#(
    parameter cq_graph_e GRAPH = GRAPH_X
) (
    input  logic                                                     clk,
    input  logic                                                     rst_n,
    input  logic                                                     bank,
    input  logic          [ DIST_W-1:0]                              distance,
    input  logic          [LAYER_W-1:0]                              layers,
    input  cq_top_e                                                  top,
    input  logic          [        1:0][QUBIT_MAX-1:0][WEIGHT_W-1:0] spatial_class,
    input  logic          [        1:0][ STAB_MAX-1:0][WEIGHT_W-1:0] time_class,
    input  logic          [        1:0][ STAB_MAX-1:0]               dead_stab,
    input  logic          [        1:0][QUBIT_MAX-1:0]               dead_qubit,
    input  logic                                                     query_valid,
    input  cq_vertex_t                                               query_vertex,
    output logic                                                     rsp_valid,
    output cq_edge_list_t                                            rsp_edges
);

  // ===========================================================================
  // Coordinates
  // ===========================================================================

  // Signed coordinates hold -1 to MAX_DISTANCE + 1
  localparam int CoordW = ROW_W + 2;
  localparam int AddrW = VERTEX_W + 2;
  localparam int SpatialEdges = 4;
  localparam int RowStride = (GRAPH == GRAPH_X) ? HALF_MAX : HALF_MAX + 1;
  localparam int ColumnBase = (GRAPH == GRAPH_X) ? 2 : 1;

  typedef logic signed [CoordW-1:0] coord_t;
  typedef logic signed [AddrW-1:0] addr_t;

  // Spatial edge state carried from decode to lookup
  typedef struct packed {
    logic               present;
    logic               other_exists;
    cq_vertex_t         neighbor;
    logic [POS_W-1:0]   neighbor_pos;
    logic [QUBIT_W-1:0] qubit;
    logic [ROW_W-1:0]   qubit_row;
    logic [COL_W-1:0]   qubit_col;
    logic [EDGE_W-1:0]  addr;
  } spatial_t;

  typedef struct packed {
    logic             down_present;
    logic             up_present;
    logic             up_boundary;
    cq_vertex_t       vertex;
    logic [POS_W-1:0] pos;
    logic             bank;
  } center_t;

  coord_t                      row;
  coord_t                      column;
  coord_t                      span;
  logic     [       POS_W-1:0] pos;
  logic     [      EDGE_W-1:0] layer_edge_base;
  spatial_t [SpatialEdges-1:0] spatial_next;
  center_t                     center_next;

  assign row = coord_t'(query_vertex.row);
  assign span = coord_t'(distance);
  assign column   = coord_t'({query_vertex.k, 1'b0}) + coord_t'(ColumnBase)
                  - coord_t'(query_vertex.row[0]);
  assign pos = stab_pos(GRAPH, query_vertex.row, query_vertex.k);
  assign layer_edge_base = EDGE_W'(query_vertex.layer * QUBIT_MAX);

  // ===========================================================================
  // Decode stage
  // ===========================================================================

  always_comb begin
    for (int edge_index = 0; edge_index < SpatialEdges; edge_index++) begin
      // Plain types, because slang 11.0 makes a select of a signed typedef variable signed
      logic signed [CoordW-1:0] qubit_r;
      logic signed [CoordW-1:0] other_i;
      coord_t                   qubit_c;
      coord_t                   other_j;
      coord_t                   other_k;
      coord_t                   k_step;
      addr_t                    addr_step;
      logic                     present;
      logic                     exists;
      logic        [ QUBIT_W:0] qubit;

      // NW and NE sit in the row above, NE and SE in the column to the right
      qubit_r = (edge_index < 2) ? row - coord_t'(1) : row;
      qubit_c = edge_index[0] ? column : column - coord_t'(1);
      other_i = (edge_index < 2) ? row - coord_t'(1) : row + coord_t'(1);
      other_j = edge_index[0] ? column + coord_t'(1) : column - coord_t'(1);

      present = (qubit_r >= 0) && (qubit_r < span) && (qubit_c >= 0) && (qubit_c < span);
      if (GRAPH == GRAPH_X) begin
        exists = (other_i >= 0) && (other_i <= span) && (other_j >= 1) && (other_j < span);
      end else begin
        exists = (other_i >= 1) && (other_i < span) && (other_j >= 0) && (other_j <= span);
      end

      other_k = (other_j - coord_t'(ColumnBase) + coord_t'(other_i[0])) >>> 1;
      k_step = other_k - coord_t'(query_vertex.k);
      addr_step = ((edge_index < 2) ? -addr_t'(RowStride) : addr_t'(RowStride)) + addr_t'(k_step);
      qubit = (QUBIT_W + 1)'(qubit_r[ROW_W-1:0] * MAX_DISTANCE) + (QUBIT_W + 1)'(qubit_c);

      spatial_next[edge_index] = '0;
      if (present) begin
        spatial_next[edge_index].present      = 1'b1;
        spatial_next[edge_index].other_exists = exists;
        spatial_next[edge_index].qubit        = QUBIT_W'(qubit);
        spatial_next[edge_index].qubit_row    = ROW_W'(qubit_r);
        spatial_next[edge_index].qubit_col    = COL_W'(qubit_c);
        spatial_next[edge_index].addr         = layer_edge_base + EDGE_W'(qubit);
      end
      if (present && exists) begin
        spatial_next[edge_index].neighbor.layer = query_vertex.layer;
        spatial_next[edge_index].neighbor.row   = ROW_W'(other_i);
        spatial_next[edge_index].neighbor.k     = KIDX_W'(other_k);
        spatial_next[edge_index].neighbor.addr  = VERTEX_W'(addr_t'(query_vertex.addr) + addr_step);
        spatial_next[edge_index].neighbor_pos   = POS_W'(addr_t'(pos) + addr_step);
      end
    end
  end

  always_comb begin
    logic [LAYER_W:0] next_layer;

    next_layer = (LAYER_W + 1)'(query_vertex.layer) + 1'b1;
    center_next.down_present = (query_vertex.layer != '0);
    center_next.up_present    = (next_layer < (LAYER_W + 1)'(layers))
                              || ((next_layer == (LAYER_W + 1)'(layers))
                                  && (top != TOP_CLOSED));
    center_next.up_boundary = (next_layer == (LAYER_W + 1)'(layers));
    center_next.vertex = query_vertex;
    center_next.pos = pos;
    center_next.bank = bank;
  end

  logic                        decode_valid;
  spatial_t [SpatialEdges-1:0] decode_spatial;
  center_t                     decode_center;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      decode_valid <= 1'b0;
    end else begin
      decode_valid <= query_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (query_valid) begin
      decode_spatial <= spatial_next;
      decode_center  <= center_next;
    end
  end

  // ===========================================================================
  // Lookup stage
  // ===========================================================================

  cq_edge_list_t edges_next;

  always_comb begin
    cq_vertex_t             vertex;
    logic       [POS_W-1:0] center_pos;
    logic                   lookup_bank;

    vertex      = decode_center.vertex;
    center_pos  = decode_center.pos;
    lookup_bank = decode_center.bank;
    edges_next  = '0;

    // Spatial edges
    for (int edge_index = 0; edge_index < SpatialEdges; edge_index++) begin
      spatial_t spatial;
      logic     other_dead;

      spatial    = decode_spatial[edge_index];
      other_dead = spatial.other_exists && dead_stab[lookup_bank][spatial.neighbor_pos];
      if (spatial.present) begin
        edges_next[edge_index].present = 1'b1;
        edges_next[edge_index].boundary = !spatial.other_exists || other_dead;
        edges_next[edge_index].neighbor    = (spatial.other_exists && !other_dead)
                                           ? spatial.neighbor : '0;
        edges_next[edge_index].addr = spatial.addr;
        edges_next[edge_index].weight = spatial_class[lookup_bank][spatial.qubit];
        edges_next[edge_index].dead = dead_qubit[lookup_bank][spatial.qubit];
        edges_next[edge_index].qubit_row = spatial.qubit_row;
        edges_next[edge_index].qubit_col = spatial.qubit_col;
        edges_next[edge_index].lower_layer = vertex.layer;
      end
    end

    // Time edges
    if (decode_center.down_present) begin
      edges_next[EDGE_DOWN].present = 1'b1;
      edges_next[EDGE_DOWN].time_edge = 1'b1;
      edges_next[EDGE_DOWN].neighbor.layer = vertex.layer - 1'b1;
      edges_next[EDGE_DOWN].neighbor.row = vertex.row;
      edges_next[EDGE_DOWN].neighbor.k = vertex.k;
      edges_next[EDGE_DOWN].neighbor.addr = vertex.addr - VERTEX_W'(STAB_MAX);
      edges_next[EDGE_DOWN].addr           = EDGE_W'(SPATIAL_EDGES) + EDGE_W'(vertex.addr)
                                           - EDGE_W'(STAB_MAX);
      edges_next[EDGE_DOWN].weight = time_class[lookup_bank][center_pos];
      edges_next[EDGE_DOWN].lower_layer = vertex.layer - 1'b1;
      edges_next[EDGE_DOWN].pos = center_pos;
    end

    if (decode_center.up_present) begin
      edges_next[EDGE_UP].present     = 1'b1;
      edges_next[EDGE_UP].time_edge   = 1'b1;
      edges_next[EDGE_UP].boundary    = decode_center.up_boundary;
      edges_next[EDGE_UP].addr        = EDGE_W'(SPATIAL_EDGES) + EDGE_W'(vertex.addr);
      edges_next[EDGE_UP].weight      = time_class[lookup_bank][center_pos];
      edges_next[EDGE_UP].lower_layer = vertex.layer;
      edges_next[EDGE_UP].pos         = center_pos;
      if (!decode_center.up_boundary) begin
        edges_next[EDGE_UP].neighbor.layer = vertex.layer + 1'b1;
        edges_next[EDGE_UP].neighbor.row   = vertex.row;
        edges_next[EDGE_UP].neighbor.k     = vertex.k;
        edges_next[EDGE_UP].neighbor.addr  = vertex.addr + VERTEX_W'(STAB_MAX);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rsp_valid <= 1'b0;
    end else begin
      rsp_valid <= decode_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (decode_valid) begin
      rsp_edges <= edges_next;
    end
  end

endmodule
