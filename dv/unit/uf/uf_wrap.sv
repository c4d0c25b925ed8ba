// =============================================================================
// uf_wrap.sv  Flat-port wrapper of cq_uf for the unit testbench
// =============================================================================

module uf_wrap
  import cq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic decode_start,
    output logic init_done,

    // generation tag, for the wrap test
    output logic [cq_uf_pkg::UF_TAG_W-1:0] generation,
    output logic [                   15:0] generation_limit,
    output logic                           generation_held,

    // grow lanes, one field slice per lane
    input  logic [GROW_LANES-1:0]               lane_valid,
    output logic [GROW_LANES-1:0]               lane_ready,
    input  logic [GROW_LANES-1:0][         1:0] lane_op,
    input  logic [GROW_LANES-1:0][ LAYER_W-1:0] lane_a_layer,
    input  logic [GROW_LANES-1:0][   ROW_W-1:0] lane_a_row,
    input  logic [GROW_LANES-1:0][  KIDX_W-1:0] lane_a_k,
    input  logic [GROW_LANES-1:0][VERTEX_W-1:0] lane_a_addr,
    input  logic [GROW_LANES-1:0][ LAYER_W-1:0] lane_b_layer,
    input  logic [GROW_LANES-1:0][   ROW_W-1:0] lane_b_row,
    input  logic [GROW_LANES-1:0][  KIDX_W-1:0] lane_b_k,
    input  logic [GROW_LANES-1:0][VERTEX_W-1:0] lane_b_addr,
    input  logic [GROW_LANES-1:0][         2:0] lane_edge,
    input  logic [GROW_LANES-1:0][  PASS_W-1:0] lane_pass,
    input  logic [GROW_LANES-1:0]               lane_hint_valid,
    input  logic [GROW_LANES-1:0][VERTEX_W-1:0] lane_hint,
    output logic [GROW_LANES-1:0]               lane_rsp_valid,
    output logic [GROW_LANES-1:0]               lane_member,
    output logic [GROW_LANES-1:0]               lane_defect,
    output logic [GROW_LANES-1:0][VERTEX_W-1:0] lane_root,
    output logic [GROW_LANES-1:0][  SIZE_W-1:0] lane_size,
    output logic [GROW_LANES-1:0]               lane_parity,
    output logic [GROW_LANES-1:0]               lane_boundary,
    output logic [GROW_LANES-1:0]               lane_anchor_valid,
    output logic [GROW_LANES-1:0][ LAYER_W-1:0] lane_anchor_layer,
    output logic [GROW_LANES-1:0][   ROW_W-1:0] lane_anchor_row,
    output logic [GROW_LANES-1:0][  KIDX_W-1:0] lane_anchor_k,
    output logic [GROW_LANES-1:0][VERTEX_W-1:0] lane_anchor_addr,
    output logic [GROW_LANES-1:0][         2:0] lane_anchor_edge,
    output logic [GROW_LANES-1:0][ LAYER_W-1:0] lane_lowest_layer,
    output logic [GROW_LANES-1:0]               lane_joined,
    output logic [GROW_LANES-1:0][         2:0] lane_active_delta,
    output logic [GROW_LANES-1:0]               lane_grow_active,
    output logic [GROW_LANES-1:0][ LAYER_W-1:0] lane_low_defect,

    // peel find port
    input  logic                peel_valid,
    output logic                peel_ready,
    input  logic [ LAYER_W-1:0] peel_layer,
    input  logic [   ROW_W-1:0] peel_row,
    input  logic [  KIDX_W-1:0] peel_k,
    input  logic [VERTEX_W-1:0] peel_addr,
    output logic                peel_rsp_valid,
    output logic                peel_member,
    output logic                peel_defect,
    output logic [VERTEX_W-1:0] peel_root,
    output logic [  SIZE_W-1:0] peel_size,
    output logic                peel_parity,
    output logic                peel_boundary,
    output logic                peel_anchor_valid,
    output logic [ LAYER_W-1:0] peel_anchor_layer,
    output logic [   ROW_W-1:0] peel_anchor_row,
    output logic [  KIDX_W-1:0] peel_anchor_k,
    output logic [VERTEX_W-1:0] peel_anchor_addr,
    output logic [         2:0] peel_anchor_edge,
    output logic [ LAYER_W-1:0] peel_lowest_layer,
    output logic                peel_joined,
    output logic [         2:0] peel_active_delta,
    output logic [ LAYER_W-1:0] peel_low_defect
);

  cq_uf_if uf_if ();

  cq_uf u_uf (
      .clk  (clk),
      .rst_n(rst_n),
      .uf_if(uf_if.uf)
  );

  // ---------------------------------------------------------------------------
  // Requests
  // ---------------------------------------------------------------------------
  assign uf_if.decode_start = decode_start;
  assign uf_if.lane_valid   = lane_valid;
  assign lane_ready         = uf_if.lane_ready;

  for (genvar lane = 0; lane < GROW_LANES; lane++) begin : g_lane
    cq_uf_req_t request;
    cq_uf_rsp_t response;

    always_comb begin
      request            = '0;
      request.op         = cq_uf_op_e'(lane_op[lane]);
      request.a.layer    = lane_a_layer[lane];
      request.a.row      = lane_a_row[lane];
      request.a.k        = lane_a_k[lane];
      request.a.addr     = lane_a_addr[lane];
      request.b.layer    = lane_b_layer[lane];
      request.b.row      = lane_b_row[lane];
      request.b.k        = lane_b_k[lane];
      request.b.addr     = lane_b_addr[lane];
      request.edge_index = cq_local_edge_e'(lane_edge[lane]);
      request.pass       = lane_pass[lane];
      request.hint_valid = lane_hint_valid[lane];
      request.hint       = lane_hint[lane];
    end

    assign uf_if.lane_req[lane]    = request;
    assign response                = uf_if.lane_rsp[lane];

    assign lane_rsp_valid[lane]    = uf_if.lane_rsp_valid[lane];
    assign lane_member[lane]       = response.member;
    assign lane_defect[lane]       = response.defect;
    assign lane_root[lane]         = response.root.root;
    assign lane_size[lane]         = response.root.size;
    assign lane_parity[lane]       = response.root.parity;
    assign lane_boundary[lane]     = response.root.boundary;
    assign lane_anchor_valid[lane] = response.root.anchor.valid;
    assign lane_anchor_layer[lane] = response.root.anchor.vertex.layer;
    assign lane_anchor_row[lane]   = response.root.anchor.vertex.row;
    assign lane_anchor_k[lane]     = response.root.anchor.vertex.k;
    assign lane_anchor_addr[lane]  = response.root.anchor.vertex.addr;
    assign lane_anchor_edge[lane]  = response.root.anchor.edge_index;
    assign lane_lowest_layer[lane] = response.root.lowest_layer;
    assign lane_joined[lane]       = response.joined;
    assign lane_active_delta[lane] = response.active_delta;
    assign lane_grow_active[lane]  = response.grow_active;
    assign lane_low_defect[lane]   = response.root.low_defect;
  end

  assign uf_if.peel_valid        = peel_valid;
  assign uf_if.peel_vertex.layer = peel_layer;
  assign uf_if.peel_vertex.row   = peel_row;
  assign uf_if.peel_vertex.k     = peel_k;
  assign uf_if.peel_vertex.addr  = peel_addr;
  assign peel_ready              = uf_if.peel_ready;
  assign init_done               = uf_if.init_done;

  // ---------------------------------------------------------------------------
  // Generation tag
  // ---------------------------------------------------------------------------
  assign generation       = u_uf.generation;
  assign generation_limit = 16'(cq_uf_pkg::UF_GEN_LIMIT);
  assign generation_held  = u_uf.advance_pending;

  // ---------------------------------------------------------------------------
  // Peel response
  // ---------------------------------------------------------------------------
  cq_uf_rsp_t peel_rsp;

  assign peel_rsp          = uf_if.peel_rsp;
  assign peel_rsp_valid    = uf_if.peel_rsp_valid;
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
  assign peel_low_defect   = peel_rsp.root.low_defect;

endmodule
