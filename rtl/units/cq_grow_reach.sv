// =============================================================================
// cq_grow_reach.sv  Largest defect reach of the growing clusters
// =============================================================================

module cq_grow_reach
  import cq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // decode context
    input logic               decode_start,
    input logic [LAYER_W-1:0] commit_layers,

    // root table lane ports, of which only the operation and the root
    // layers are read
    /* verilator lint_off UNUSEDSIGNAL */
    input logic       [GROW_LANES-1:0] lane_valid,
    input logic       [GROW_LANES-1:0] lane_ready,
    input cq_uf_req_t [GROW_LANES-1:0] lane_req,
    input logic       [GROW_LANES-1:0] lane_rsp_valid,
    input cq_uf_rsp_t [GROW_LANES-1:0] lane_rsp,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic [GROW_LANES-1:0] order_full,
    output logic [   LAYER_W-1:0] reach
);

  // Every lane keeps at most this many requests open, by its own FIFO
  localparam int OrderDepth = 8;
  localparam int OrderCountWidth = $clog2(OrderDepth + 1);

  // ===========================================================================
  // Request order per lane
  // ===========================================================================

  // A port answers in acceptance order, so one bit per open request tells a
  // union or boundary answer from a find. Finds are left out because a find
  // that ends at a child tagged with its pass carries no root state.
  logic [GROW_LANES-1:0]              link_rsp;
  logic [GROW_LANES-1:0][LAYER_W-1:0] lane_reach;

  for (genvar lane = 0; lane < GROW_LANES; lane++) begin : g_lane
    logic                       accept;
    logic                       is_link;
    logic                       order_ready;
    logic                       order_valid;
    logic                       order_link;
    logic [        LAYER_W-1:0] lowest;
    logic [        LAYER_W-1:0] low_defect;

    // The ready flag says the same as the count
    /* verilator lint_off UNUSEDSIGNAL */
    logic [OrderCountWidth-1:0] order_count;
    /* verilator lint_on UNUSEDSIGNAL */

    assign accept  = lane_valid[lane] && lane_ready[lane];
    assign is_link = (lane_req[lane].op == UF_UNION) || (lane_req[lane].op == UF_BOUNDARY);

    cq_fifo #(
        .WIDTH(1),
        .DEPTH(OrderDepth)
    ) u_order (
        .clk       (clk),
        .rst_n     (rst_n),
        .push_valid(accept),
        .push_ready(order_ready),
        .push_data (is_link),
        .pop_valid (order_valid),
        .pop_ready (lane_rsp_valid[lane]),
        .pop_data  (order_link),
        .count     (order_count)
    );

    assign order_full[lane] = !order_ready;

    assign lowest     = lane_rsp[lane].root.lowest_layer;
    assign low_defect = lane_rsp[lane].root.low_defect;

    assign link_rsp[lane] = lane_rsp_valid[lane] && order_valid && order_link
        && lane_rsp[lane].member && (lowest < commit_layers);
    assign lane_reach[lane] = (low_defect > lowest) ? low_defect - lowest : '0;
  end

  // ===========================================================================
  // Running maximum
  // ===========================================================================

  logic [LAYER_W-1:0] reach_next;

  always_comb begin
    reach_next = reach;
    for (int lane = 0; lane < GROW_LANES; lane++) begin
      if (link_rsp[lane] && (lane_reach[lane] > reach_next)) reach_next = lane_reach[lane];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reach <= '0;
    end else if (decode_start) begin
      reach <= '0;
    end else begin
      reach <= reach_next;
    end
  end

endmodule
