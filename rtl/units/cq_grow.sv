// =============================================================================
// cq_grow.sv  Cluster growth engine of one graph
// =============================================================================

// GRAPH is not used inside, because the decoding graph answers for its own
// type. It keeps the instance parameters equal to those of the other units.
/* verilator lint_off UNUSEDPARAM */
module cq_grow
  import cq_pkg::*;
#(
    parameter cq_graph_e GRAPH       = GRAPH_X,
    parameter int        EVENT_DEPTH = 512
) (
    input logic               clk,
    input logic               rst_n,
          cq_defect_if.engine defect_if,
          cq_graph_if.grow    graph_if,
          cq_uf_if.grow       uf_if,
          cq_edge_if.grow     edge_if
);
  /* verilator lint_on UNUSEDPARAM */

  if (GROW_LANES != 1) begin : g_lane_guard
    $error("cq_grow pops one vertex per cycle and supports GROW_LANES = 1 only");
  end

  if (EVENT_DEPTH < 8) begin : g_event_guard
    $error("EVENT_DEPTH must be at least 8");
  end

  // ===========================================================================
  // Local types and sizes
  // ===========================================================================

  localparam int StageDepth = 4;
  localparam int StageCountWidth = $clog2(StageDepth + 1);
  localparam int BoundaryCountWidth = $clog2(VERTEX_MAX + 1);
  localparam int EventCountWidth = $clog2(EVENT_DEPTH + 1);
  localparam int ScanReserve = 5;

  typedef logic [BoundaryCountWidth-1:0] vertex_count_t;

  typedef struct packed {
    logic           boundary;
    cq_vertex_t     a;
    cq_vertex_t     b;
    cq_local_edge_e index;
  } event_t;

  typedef enum logic [3:0] {
    ST_SWEEP = 4'd0,
    ST_IDLE  = 4'd1,
    ST_START = 4'd2,
    ST_LOAD  = 4'd3,
    ST_CHECK = 4'd4,
    ST_PASS  = 4'd5,
    ST_UNION = 4'd6,
    ST_SCAN  = 4'd7,
    ST_DONE  = 4'd8
  } state_e;

  state_e                               state;
  cq_geometry_t                         geometry_q;
  logic                                 decode_start_q;
  logic                                 done_q;
  logic           [         STEP_W-1:0] step;
  vertex_count_t                        active_count;
  vertex_count_t                        pass_remaining;
  vertex_count_t                        survivors;
  vertex_count_t                        scan_remaining;
  logic                                 overflow;

  // ===========================================================================
  // Shared wires
  // ===========================================================================

  logic                                 sweep_done;
  logic                                 lap_ok;
  logic                                 scrub_enable;
  logic                                 scrub_idle;
  logic                                 decode_begin;
  logic                                 support_busy;
  logic                                 lookup_valid;
  logic           [         EDGE_W-1:0] lookup_addr;
  logic                                 lookup_rsp_valid;
  logic                                 lookup_rsp_full;

  logic                                 token_valid;
  logic                                 token_read;
  logic                                 token_last;
  logic                                 token_keep;
  cq_vertex_t                           token_vertex;
  cq_local_edge_e                       token_index;
  logic                                 token_boundary;
  logic                                 token_dead;
  logic           [       WEIGHT_W-1:0] token_weight;
  logic           [         EDGE_W-1:0] token_addr;
  cq_vertex_t                           token_neighbor;

  logic                                 result_valid;
  logic                                 result_last;
  logic                                 result_keep;
  cq_vertex_t                           result_vertex;
  logic                                 result_event;
  logic                                 result_boundary;
  cq_vertex_t                           result_neighbor;
  cq_local_edge_e                       result_index;

  logic                                 boundary_push_valid;
  logic                                 boundary_push_ready;
  cq_vertex_t                           boundary_push_data;
  logic                                 boundary_pop_valid;
  logic                                 boundary_pop_ready;
  cq_vertex_t                           boundary_pop_data;
  vertex_count_t                        boundary_count;

  logic                                 event_push_valid;
  logic                                 event_push_ready;
  event_t                               event_push_data;
  logic                                 event_pop_valid;
  logic                                 event_pop_ready;
  event_t                               event_pop_data;
  logic           [EventCountWidth-1:0] event_count;

  logic                                 stage_push_valid;
  cq_vertex_t                           stage_push_data;
  logic                                 stage_pop_valid;
  logic                                 stage_pop_ready;
  cq_vertex_t                           stage_pop_data;
  logic           [StageCountWidth-1:0] stage_count;

  // Credits keep the joined-member FIFO from overflowing, so its push_ready
  // is only watched by the checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                 stage_push_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  assign uf_if.decode_start = decode_start_q;
  assign graph_if.geometry  = geometry_q;

  // ===========================================================================
  // Lanes
  // ===========================================================================

  logic                                          load_valid;
  logic                                          load_take;
  logic                                          pop_offer;
  logic                                          link_offer;
  logic                                          link_credit;
  logic                                          scan_credit;
  logic                                          find_pop;
  logic                                          scan_pop;

  logic           [GROW_LANES-1:0]               lane_load_ready;
  logic           [GROW_LANES-1:0]               lane_pop_ready;
  logic           [GROW_LANES-1:0]               lane_link_ready;
  logic           [GROW_LANES-1:0][         3:0] lane_links;
  logic           [GROW_LANES-1:0]               lane_delta_valid;
  logic           [GROW_LANES-1:0][         2:0] lane_delta;
  logic           [GROW_LANES-1:0]               lane_joined_valid;
  cq_vertex_t     [GROW_LANES-1:0]               lane_joined_vertex;
  logic           [GROW_LANES-1:0]               lane_token_valid;
  logic           [GROW_LANES-1:0]               lane_token_read;
  logic           [GROW_LANES-1:0]               lane_token_last;
  logic           [GROW_LANES-1:0]               lane_token_keep;
  cq_vertex_t     [GROW_LANES-1:0]               lane_token_vertex;
  cq_local_edge_e [GROW_LANES-1:0]               lane_token_index;
  logic           [GROW_LANES-1:0]               lane_token_boundary;
  logic           [GROW_LANES-1:0]               lane_token_dead;
  logic           [GROW_LANES-1:0][WEIGHT_W-1:0] lane_token_weight;
  logic           [GROW_LANES-1:0][  EDGE_W-1:0] lane_token_addr;
  cq_vertex_t     [GROW_LANES-1:0]               lane_token_neighbor;
  logic           [GROW_LANES-1:0]               lane_front_idle;
  logic           [GROW_LANES-1:0]               lane_requests_idle;
  logic           [GROW_LANES-1:0]               lane_request_held;

  // The boundary FIFO pops one vertex per cycle, which goes to lane 0, and
  // the defects and the union phase use lane 0 as well.
  assign load_valid = (state == ST_LOAD) && defect_if.valid && !defect_if.empty
      && boundary_push_ready;
  assign defect_if.ready = (state == ST_LOAD)
      && (defect_if.empty || (lane_load_ready[0] && boundary_push_ready));
  assign load_take = defect_if.valid && defect_if.ready;

  assign pop_offer = boundary_pop_valid
      && (((state == ST_PASS) && (pass_remaining != '0))
          || ((state == ST_SCAN) && (scan_remaining != '0)));
  assign boundary_pop_ready = pop_offer && lane_pop_ready[0];
  assign find_pop = boundary_pop_ready && (state == ST_PASS);
  assign scan_pop = boundary_pop_ready && (state == ST_SCAN);

  // Joined members wait in the staging FIFO, which a response cannot stall
  assign link_credit = ((StageCountWidth + 1)'(lane_links[0]) + (StageCountWidth + 1)'(stage_count)
      < (StageCountWidth + 1)'(StageDepth));
  assign link_offer = ((state == ST_UNION) || (state == ST_SCAN)) && event_pop_valid && link_credit;
  assign event_pop_ready = link_offer && lane_link_ready[0];

  // Recovery events cannot be dropped, so the scan waits for queue room
  assign scan_credit = (state != ST_SCAN)
      || ((EventCountWidth + 1)'(event_count) + (EventCountWidth + 1)'(ScanReserve)
          <= (EventCountWidth + 1)'(EVENT_DEPTH));

  for (genvar lane = 0; lane < GROW_LANES; lane++) begin : g_lane
    localparam bit First = (lane == 0);

    cq_grow_lane u_lane (
        .clk            (clk),
        .rst_n          (rst_n),
        .scan           (state == ST_SCAN),
        .load_valid     (First && load_valid),
        .load_vertex    (defect_if.vertex),
        .load_ready     (lane_load_ready[lane]),
        .pop_valid      (First && pop_offer),
        .pop_vertex     (boundary_pop_data),
        .pop_ready      (lane_pop_ready[lane]),
        .link_valid     (First && link_offer),
        .link_boundary  (event_pop_data.boundary),
        .link_a         (event_pop_data.a),
        .link_b         (event_pop_data.b),
        .link_index     (event_pop_data.index),
        .link_ready     (lane_link_ready[lane]),
        .links_in_flight(lane_links[lane]),
        .uf_valid       (uf_if.lane_valid[lane]),
        .uf_ready       (uf_if.lane_ready[lane]),
        .uf_req         (uf_if.lane_req[lane]),
        .uf_rsp_valid   (uf_if.lane_rsp_valid[lane]),
        .uf_rsp         (uf_if.lane_rsp[lane]),
        .query_valid    (graph_if.lane_valid[lane]),
        .query_vertex   (graph_if.lane_vertex[lane]),
        .graph_rsp_valid(graph_if.lane_rsp_valid[lane]),
        .graph_edges    (graph_if.lane_edges[lane]),
        .delta_valid    (lane_delta_valid[lane]),
        .delta          (lane_delta[lane]),
        .joined_valid   (lane_joined_valid[lane]),
        .joined_vertex  (lane_joined_vertex[lane]),
        .token_valid    (lane_token_valid[lane]),
        .token_ready    (First && scan_credit),
        .token_read     (lane_token_read[lane]),
        .token_last     (lane_token_last[lane]),
        .token_keep     (lane_token_keep[lane]),
        .token_vertex   (lane_token_vertex[lane]),
        .token_index    (lane_token_index[lane]),
        .token_boundary (lane_token_boundary[lane]),
        .token_dead     (lane_token_dead[lane]),
        .token_weight   (lane_token_weight[lane]),
        .token_addr     (lane_token_addr[lane]),
        .token_neighbor (lane_token_neighbor[lane]),
        .front_idle     (lane_front_idle[lane]),
        .requests_idle  (lane_requests_idle[lane]),
        .request_held   (lane_request_held[lane])
    );
  end

  // Lane 0 holds every vertex in pop order, so its tokens go straight on
  assign token_valid      = lane_token_valid[0] && scan_credit;
  assign token_read       = lane_token_read[0];
  assign token_last       = lane_token_last[0];
  assign token_keep       = lane_token_keep[0];
  assign token_vertex     = lane_token_vertex[0];
  assign token_index      = lane_token_index[0];
  assign token_boundary   = lane_token_boundary[0];
  assign token_dead       = lane_token_dead[0];
  assign token_weight     = lane_token_weight[0];
  assign token_addr       = lane_token_addr[0];
  assign token_neighbor   = lane_token_neighbor[0];

  assign stage_push_valid = lane_joined_valid[0];
  assign stage_push_data  = lane_joined_vertex[0];

  // ===========================================================================
  // Support table
  // ===========================================================================

  logic init_ready;

  // The scrub may not race a growth write, so it pauses for every pass. It
  // keeps running before a decode only while the lap still has to finish.
  assign init_ready = uf_if.init_done && lap_ok && scrub_idle;
  assign decode_begin = (state == ST_START) && init_ready;
  assign scrub_enable = (state == ST_IDLE) || (state == ST_LOAD) || (state == ST_CHECK)
      || (state == ST_UNION) || (state == ST_SCAN) || ((state == ST_START) && !lap_ok);

  cq_grow_support u_support (
      .clk             (clk),
      .rst_n           (rst_n),
      .sweep_done      (sweep_done),
      .decode_begin    (decode_begin),
      .lap_ok          (lap_ok),
      .scrub_enable    (scrub_enable),
      .scrub_idle      (scrub_idle),
      .step            (step),
      .token_valid     (token_valid),
      .token_read      (token_read),
      .token_scan      (state == ST_SCAN),
      .token_last      (token_last),
      .token_keep      (token_keep),
      .token_vertex    (token_vertex),
      .token_index     (token_index),
      .token_boundary  (token_boundary),
      .token_dead      (token_dead),
      .token_weight    (token_weight),
      .token_addr      (token_addr),
      .token_neighbor  (token_neighbor),
      .busy            (support_busy),
      .result_valid    (result_valid),
      .result_last     (result_last),
      .result_keep     (result_keep),
      .result_vertex   (result_vertex),
      .result_event    (result_event),
      .result_boundary (result_boundary),
      .result_neighbor (result_neighbor),
      .result_index    (result_index),
      .lookup_valid    (lookup_valid),
      .lookup_addr     (lookup_addr),
      .lookup_rsp_valid(lookup_rsp_valid),
      .lookup_rsp_full (lookup_rsp_full)
  );

  assign edge_if.steps = step;

  // ===========================================================================
  // Lookup serializer
  // ===========================================================================

  // Stand-in for the six-wide support table. One request is taken at a time
  // and its present edges go to the single lookup port one per cycle, so the
  // response latency varies with the number of present edges.
  logic                               serial_busy;
  logic                               serial_respond;
  logic [LOCAL_EDGES-1:0]             serial_issue;
  logic [LOCAL_EDGES-1:0]             serial_wait;
  logic [LOCAL_EDGES-1:0][EDGE_W-1:0] serial_addr;
  logic [LOCAL_EDGES-1:0]             serial_full;
  logic [LOCAL_EDGES-1:0]             issue_pick;
  logic [LOCAL_EDGES-1:0]             answer_pick;

  assign edge_if.req_ready = (state == ST_IDLE) && !serial_busy;
  assign issue_pick = serial_issue & (~serial_issue + 1'b1);
  assign answer_pick = serial_wait & (~serial_wait + 1'b1);
  assign lookup_valid = serial_busy && (serial_issue != '0);

  always_comb begin
    lookup_addr = '0;
    for (int index = 0; index < LOCAL_EDGES; index++) begin
      if (issue_pick[index]) lookup_addr = serial_addr[index];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      serial_busy    <= 1'b0;
      serial_respond <= 1'b0;
      serial_issue   <= '0;
      serial_wait    <= '0;
    end else begin
      serial_respond <= 1'b0;
      if (edge_if.req_valid && edge_if.req_ready) begin
        serial_busy  <= 1'b1;
        serial_issue <= edge_if.req_present;
        serial_wait  <= edge_if.req_present;
      end else if (serial_busy) begin
        serial_issue <= serial_issue & ~issue_pick;
        if (lookup_rsp_valid) serial_wait <= serial_wait & ~answer_pick;
        if ((serial_wait == '0) || ((serial_wait == answer_pick) && lookup_rsp_valid)) begin
          serial_busy    <= 1'b0;
          serial_respond <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (edge_if.req_valid && edge_if.req_ready) begin
      serial_addr <= edge_if.req_addr;
      serial_full <= '0;
    end else if (lookup_rsp_valid) begin
      serial_full <= serial_full | (answer_pick & {LOCAL_EDGES{lookup_rsp_full}});
    end
  end

  assign edge_if.rsp_valid = serial_respond;
  assign edge_if.rsp_full  = serial_full;

  // ===========================================================================
  // Boundary FIFO
  // ===========================================================================

  logic result_push;
  logic load_push;

  assign result_push = result_valid && result_last && result_keep;
  assign load_push = load_take && !defect_if.empty;

  assign stage_pop_ready = !load_push && !result_push && boundary_push_ready;
  assign boundary_push_valid = load_push || result_push || stage_pop_valid;
  assign boundary_push_data = load_push ? defect_if.vertex
      : (result_push ? result_vertex : stage_pop_data);

  cq_grow_queue #(
      .WIDTH($bits(cq_vertex_t)),
      .DEPTH(VERTEX_MAX)
  ) u_boundary (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (decode_begin),
      .push_valid(boundary_push_valid),
      .push_ready(boundary_push_ready),
      .push_data (boundary_push_data),
      .pop_valid (boundary_pop_valid),
      .pop_ready (boundary_pop_ready),
      .pop_data  (boundary_pop_data),
      .count     (boundary_count)
  );

  cq_fifo #(
      .WIDTH($bits(cq_vertex_t)),
      .DEPTH(StageDepth)
  ) u_stage (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(stage_push_valid),
      .push_ready(stage_push_ready),
      .push_data (stage_push_data),
      .pop_valid (stage_pop_valid),
      .pop_ready (stage_pop_ready),
      .pop_data  (stage_pop_data),
      .count     (stage_count)
  );

  // ===========================================================================
  // Event queue
  // ===========================================================================

  assign event_push_valid         = result_event;
  assign event_push_data.boundary = result_boundary;
  assign event_push_data.a        = result_vertex;
  assign event_push_data.b        = result_neighbor;
  assign event_push_data.index    = result_index;

  cq_grow_queue #(
      .WIDTH($bits(event_t)),
      .DEPTH(EVENT_DEPTH)
  ) u_event (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (1'b0),
      .push_valid(event_push_valid),
      .push_ready(event_push_ready),
      .push_data (event_push_data),
      .pop_valid (event_pop_valid),
      .pop_ready (event_pop_ready),
      .pop_data  (event_pop_data),
      .count     (event_count)
  );

  // ===========================================================================
  // Phase control
  // ===========================================================================

  logic pipeline_empty;
  logic requests_done;
  logic pass_begin;
  vertex_count_t delta_sum;

  assign pipeline_empty = (&lane_front_idle) && !support_busy;
  assign requests_done = (&lane_requests_idle) && (stage_count == '0);
  assign pass_begin = (state == ST_CHECK) && requests_done && (active_count != '0)
      && (boundary_count != '0);

  // Deltas are sign-extended by hand, because an element of a packed array
  // is unsigned
  always_comb begin
    delta_sum = '0;
    for (int lane = 0; lane < GROW_LANES; lane++) begin
      if (lane_delta_valid[lane]) begin
        delta_sum = delta_sum + {{(BoundaryCountWidth - 3) {lane_delta[lane][2]}}, lane_delta[lane]};
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state          <= ST_SWEEP;
      geometry_q     <= '0;
      decode_start_q <= 1'b0;
      done_q         <= 1'b0;
      step           <= '0;
      active_count   <= '0;
      pass_remaining <= '0;
      survivors      <= '0;
      scan_remaining <= '0;
      overflow       <= 1'b0;
    end else begin
      decode_start_q <= 1'b0;
      done_q         <= 1'b0;

      active_count   <= active_count + delta_sum;
      if (find_pop) begin
        pass_remaining <= pass_remaining - 1'b1;
      end
      if (scan_pop) begin
        scan_remaining <= scan_remaining - 1'b1;
      end
      if ((state == ST_PASS) && result_push) begin
        survivors <= survivors + 1'b1;
      end
      if ((state == ST_PASS) && event_push_valid && !event_push_ready) begin
        overflow <= 1'b1;
      end

      case (state)
        ST_SWEEP: begin
          if (sweep_done) state <= ST_IDLE;
        end

        ST_IDLE: begin
          if (defect_if.valid) begin
            geometry_q <= defect_if.geometry;
            state      <= ST_START;
          end
        end

        ST_START: begin
          if (init_ready) begin
            decode_start_q <= 1'b1;
            step           <= '0;
            active_count   <= '0;
            state          <= ST_LOAD;
          end
        end

        ST_LOAD: begin
          if (load_take && defect_if.last) state <= ST_CHECK;
        end

        ST_CHECK: begin
          if (pass_begin) begin
            step           <= step + 1'b1;
            pass_remaining <= boundary_count;
            survivors      <= '0;
            overflow       <= 1'b0;
            state          <= ST_PASS;
          end else if (requests_done) begin
            done_q <= 1'b1;
            state  <= ST_DONE;
          end
        end

        ST_PASS: begin
          if ((pass_remaining == '0) && pipeline_empty) state <= ST_UNION;
        end

        ST_UNION: begin
          if ((event_count == '0) && !(|lane_request_held)) begin
            if (overflow) begin
              overflow       <= 1'b0;
              scan_remaining <= survivors;
              state          <= ST_SCAN;
            end else begin
              state <= ST_CHECK;
            end
          end
        end

        ST_SCAN: begin
          if ((scan_remaining == '0) && pipeline_empty) state <= ST_UNION;
        end

        ST_DONE: begin
          state <= ST_IDLE;
        end

        default: state <= ST_IDLE;
      endcase
    end
  end

  assign defect_if.done = done_q;

endmodule
