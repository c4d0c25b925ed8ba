// =============================================================================
// uf_wrap.sv  Flat-port wrapper of cq_uf for the unit testbench
// =============================================================================

module uf_wrap
  import cq_pkg::*;
(
  input  logic                 clk,
  input  logic                 rst_n,

  input  logic                 decode_start,
  output logic                 init_done,

  // grow lane
  input  logic                 lane_valid,
  output logic                 lane_ready,
  input  logic [1:0]           lane_op,
  input  logic [LAYER_W-1:0]   lane_a_layer,
  input  logic [ROW_W-1:0]     lane_a_row,
  input  logic [KIDX_W-1:0]    lane_a_k,
  input  logic [VERTEX_W-1:0]  lane_a_addr,
  input  logic [LAYER_W-1:0]   lane_b_layer,
  input  logic [ROW_W-1:0]     lane_b_row,
  input  logic [KIDX_W-1:0]    lane_b_k,
  input  logic [VERTEX_W-1:0]  lane_b_addr,
  input  logic [2:0]           lane_edge,
  output logic                 lane_rsp_valid,
  output logic                 lane_member,
  output logic                 lane_defect,
  output logic [VERTEX_W-1:0]  lane_root,
  output logic [SIZE_W-1:0]    lane_size,
  output logic                 lane_parity,
  output logic                 lane_boundary,
  output logic                 lane_anchor_valid,
  output logic [LAYER_W-1:0]   lane_anchor_layer,
  output logic [ROW_W-1:0]     lane_anchor_row,
  output logic [KIDX_W-1:0]    lane_anchor_k,
  output logic [VERTEX_W-1:0]  lane_anchor_addr,
  output logic [2:0]           lane_anchor_edge,
  output logic [LAYER_W-1:0]   lane_lowest_layer,
  output logic                 lane_joined,
  output logic [2:0]           lane_active_delta,

  // peel find port
  input  logic                 peel_valid,
  output logic                 peel_ready,
  input  logic [LAYER_W-1:0]   peel_layer,
  input  logic [ROW_W-1:0]     peel_row,
  input  logic [KIDX_W-1:0]    peel_k,
  input  logic [VERTEX_W-1:0]  peel_addr,
  output logic                 peel_rsp_valid,
  output logic                 peel_member,
  output logic                 peel_defect,
  output logic [VERTEX_W-1:0]  peel_root,
  output logic [SIZE_W-1:0]    peel_size,
  output logic                 peel_parity,
  output logic                 peel_boundary,
  output logic                 peel_anchor_valid,
  output logic [LAYER_W-1:0]   peel_anchor_layer,
  output logic [ROW_W-1:0]     peel_anchor_row,
  output logic [KIDX_W-1:0]    peel_anchor_k,
  output logic [VERTEX_W-1:0]  peel_anchor_addr,
  output logic [2:0]           peel_anchor_edge,
  output logic [LAYER_W-1:0]   peel_lowest_layer,
  output logic                 peel_joined,
  output logic [2:0]           peel_active_delta
);

  cq_uf_if uf_if ();

  cq_uf u_uf (
    .clk   (clk),
    .rst_n (rst_n),
    .uf_if (uf_if.uf)
  );

  // ---------------------------------------------------------------------------
  // Requests
  // ---------------------------------------------------------------------------
  cq_uf_req_t lane_req;

  always_comb begin
    lane_req            = '0;
    lane_req.op         = cq_uf_op_e'(lane_op);
    lane_req.a.layer    = lane_a_layer;
    lane_req.a.row      = lane_a_row;
    lane_req.a.k        = lane_a_k;
    lane_req.a.addr     = lane_a_addr;
    lane_req.b.layer    = lane_b_layer;
    lane_req.b.row      = lane_b_row;
    lane_req.b.k        = lane_b_k;
    lane_req.b.addr     = lane_b_addr;
    lane_req.edge_index = cq_local_edge_e'(lane_edge);
  end

  assign uf_if.decode_start      = decode_start;
  assign uf_if.lane_valid[0]     = lane_valid;
  assign uf_if.lane_req[0]       = lane_req;

  // The bench drives lane 0 only, so the other grow lanes stay idle
  for (genvar lane = 1; lane < GROW_LANES; lane++) begin : g_idle_lane
    assign uf_if.lane_valid[lane] = 1'b0;
    assign uf_if.lane_req[lane]   = '0;
  end
  assign uf_if.peel_valid        = peel_valid;
  assign uf_if.peel_vertex.layer = peel_layer;
  assign uf_if.peel_vertex.row   = peel_row;
  assign uf_if.peel_vertex.k     = peel_k;
  assign uf_if.peel_vertex.addr  = peel_addr;

  assign init_done  = uf_if.init_done;
  assign lane_ready = uf_if.lane_ready[0];
  assign peel_ready = uf_if.peel_ready;

  // ---------------------------------------------------------------------------
  // Responses
  // ---------------------------------------------------------------------------
  cq_uf_rsp_t lane_rsp;
  cq_uf_rsp_t peel_rsp;

  assign lane_rsp       = uf_if.lane_rsp[0];
  assign peel_rsp       = uf_if.peel_rsp;
  assign lane_rsp_valid = uf_if.lane_rsp_valid[0];
  assign peel_rsp_valid = uf_if.peel_rsp_valid;

  assign lane_member       = lane_rsp.member;
  assign lane_defect       = lane_rsp.defect;
  assign lane_root         = lane_rsp.root.root;
  assign lane_size         = lane_rsp.root.size;
  assign lane_parity       = lane_rsp.root.parity;
  assign lane_boundary     = lane_rsp.root.boundary;
  assign lane_anchor_valid = lane_rsp.root.anchor.valid;
  assign lane_anchor_layer = lane_rsp.root.anchor.vertex.layer;
  assign lane_anchor_row   = lane_rsp.root.anchor.vertex.row;
  assign lane_anchor_k     = lane_rsp.root.anchor.vertex.k;
  assign lane_anchor_addr  = lane_rsp.root.anchor.vertex.addr;
  assign lane_anchor_edge  = lane_rsp.root.anchor.edge_index;
  assign lane_lowest_layer = lane_rsp.root.lowest_layer;
  assign lane_joined       = lane_rsp.joined;
  assign lane_active_delta = lane_rsp.active_delta;

  assign peel_member       = peel_rsp.member;
  assign peel_defect       = peel_rsp.defect;
  assign peel_root         = peel_rsp.root.root;
  assign peel_size         = peel_rsp.root.size;
  assign peel_parity       = peel_rsp.root.parity;
  assign peel_boundary     = peel_rsp.root.boundary;
  assign peel_anchor_valid = peel_rsp.root.anchor.valid;
  assign peel_anchor_layer = peel_rsp.root.anchor.vertex.layer;
  assign peel_anchor_row   = peel_rsp.root.anchor.vertex.row;
  assign peel_anchor_k     = peel_rsp.root.anchor.vertex.k;
  assign peel_anchor_addr  = peel_rsp.root.anchor.vertex.addr;
  assign peel_anchor_edge  = peel_rsp.root.anchor.edge_index;
  assign peel_lowest_layer = peel_rsp.root.lowest_layer;
  assign peel_joined       = peel_rsp.joined;
  assign peel_active_delta = peel_rsp.active_delta;

endmodule
