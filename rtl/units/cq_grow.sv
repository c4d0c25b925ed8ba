// =============================================================================
// cq_grow.sv  Cluster growth engine of one graph
// =============================================================================

// GRAPH is not used inside, because the decoding graph answers for its own
// type. It keeps the instance parameters equal to those of the other units.
/* verilator lint_off UNUSEDPARAM */
module cq_grow
  import cq_pkg::*;
  import cq_grow_pkg::*;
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

  if (GROW_LANES != 4) begin : g_lane_guard
    $error("cq_grow sorts popped groups for GROW_LANES = 4 only");
  end

  if (EVENT_DEPTH < 16 * GROW_LANES || EVENT_DEPTH % GROW_LANES != 0) begin : g_event_guard
    $error("EVENT_DEPTH must be a multiple of GROW_LANES and at least 16 per lane");
  end

  if (SPATIAL_STRIDE == 0 || TIME_STRIDE == 0) begin : g_stride_guard
    $error("no support bank stride separates the edges of every vertex");
  end

  // ===========================================================================
  // Local types and sizes
  // ===========================================================================

  localparam int LaneWidth = $clog2(GROW_LANES);
  localparam int TallyWidth = $clog2(GROW_LANES + 1);
  localparam int CollectDepth = 8;
  localparam int BoundaryCountWidth = $clog2(VERTEX_MAX + 1);
  localparam int EventCountWidth = $clog2(EVENT_DEPTH + 1);

  // A token granted in the scan pushes its event four cycles later, so the
  // credit keeps room for five cycles of tokens from every lane
  localparam int ScanReserve = 5 * GROW_LANES;

  typedef logic [LaneWidth-1:0] lane_t;
  typedef logic [TallyWidth-1:0] tally_t;
  typedef logic [BoundaryCountWidth-1:0] vertex_count_t;

  typedef struct packed {
    logic           boundary;
    cq_vertex_t     a;
    cq_vertex_t     b;
    cq_local_edge_e index;
  } event_t;

  typedef struct packed {
    logic                        valid;
    logic [GROW_LANES-1:0]       lanes;
    cq_vertex_t [GROW_LANES-1:0] vertex;
  } vertex_group_t;

  typedef struct packed {
    logic                    valid;
    logic [GROW_LANES-1:0]   lanes;
    event_t [GROW_LANES-1:0] events;
  } event_group_t;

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

  function automatic tally_t tally(input logic [GROW_LANES-1:0] bits);
    tally_t sum;
    sum = '0;
    for (int lane = 0; lane < GROW_LANES; lane++) sum = sum + tally_t'(bits[lane]);
    return sum;
  endfunction

  state_e                     state;
  cq_geometry_t               geometry_q;
  logic                       decode_start_q;
  logic                       done_q;
  logic          [STEP_W-1:0] step;
  vertex_count_t              active_count;
  vertex_count_t              pass_remaining;
  vertex_count_t              survivors;
  vertex_count_t              scan_remaining;
  logic                       overflow;
  lane_t                      load_lane;

  assign uf_if.decode_start = decode_start_q;
  assign graph_if.geometry  = geometry_q;

  // ===========================================================================
  // Shared wires
  // ===========================================================================

  logic                                                 sweep_done;
  logic                                                 lap_ok;
  logic                                                 scrub_enable;
  logic                                                 scrub_idle;
  logic                                                 decode_begin;
  logic                                                 support_busy;
  logic                                                 scan_credit;

  logic             [     GROW_LANES-1:0]               lane_load_valid;
  logic             [     GROW_LANES-1:0]               lane_load_ready;
  logic             [     GROW_LANES-1:0]               lane_pop_valid;
  logic             [     GROW_LANES-1:0]               lane_pop_ready;
  logic             [     GROW_LANES-1:0]               lane_link_valid;
  logic             [     GROW_LANES-1:0]               lane_link_ready;
  logic             [     GROW_LANES-1:0]               lane_link_done;
  logic             [     GROW_LANES-1:0]               lane_delta_valid;
  logic             [     GROW_LANES-1:0][         2:0] lane_delta;
  logic             [     GROW_LANES-1:0]               lane_joined_valid;
  cq_vertex_t       [     GROW_LANES-1:0]               lane_joined_vertex;
  logic             [     GROW_LANES-1:0]               lane_front_idle;
  logic             [     GROW_LANES-1:0]               lane_requests_idle;
  logic             [     GROW_LANES-1:0]               lane_request_held;

  logic             [     GROW_LANES-1:0]               token_valid;
  logic             [     GROW_LANES-1:0]               token_ready;
  logic             [     GROW_LANES-1:0]               token_read;
  logic             [     GROW_LANES-1:0]               token_last;
  logic             [     GROW_LANES-1:0]               token_keep;
  cq_vertex_t       [     GROW_LANES-1:0]               token_vertex;
  cq_local_edge_e   [     GROW_LANES-1:0]               token_index;
  logic             [     GROW_LANES-1:0]               token_boundary;
  logic             [     GROW_LANES-1:0]               token_dead;
  logic             [     GROW_LANES-1:0][WEIGHT_W-1:0] token_weight;
  cq_support_bank_t [     GROW_LANES-1:0]               token_bank;
  cq_support_word_t [     GROW_LANES-1:0]               token_word;
  cq_vertex_t       [     GROW_LANES-1:0]               token_neighbor;

  logic             [     GROW_LANES-1:0]               result_valid;
  logic             [     GROW_LANES-1:0]               result_last;
  logic             [     GROW_LANES-1:0]               result_keep;
  cq_vertex_t       [     GROW_LANES-1:0]               result_vertex;
  logic             [     GROW_LANES-1:0]               result_event;
  logic             [     GROW_LANES-1:0]               result_boundary;
  cq_vertex_t       [     GROW_LANES-1:0]               result_neighbor;
  cq_local_edge_e   [     GROW_LANES-1:0]               result_index;

  logic             [     GROW_LANES-1:0]               boundary_push_valid;
  logic                                                 boundary_push_ready;
  cq_vertex_t       [     GROW_LANES-1:0]               boundary_push_data;
  logic             [     GROW_LANES-1:0]               boundary_pop_valid;
  logic             [     GROW_LANES-1:0]               boundary_pop_ready;
  cq_vertex_t       [     GROW_LANES-1:0]               boundary_pop_data;
  vertex_count_t                                        boundary_count;

  logic             [     GROW_LANES-1:0]               event_push_lanes;
  logic                                                 event_push_valid;
  logic                                                 event_push_ready;
  event_t           [     GROW_LANES-1:0]               event_push_data;
  logic             [     GROW_LANES-1:0]               event_pop_valid;
  logic             [     GROW_LANES-1:0]               event_pop_ready;
  event_t           [     GROW_LANES-1:0]               event_pop_data;
  logic             [EventCountWidth-1:0]               event_count;

  // ===========================================================================
  // Defect load
  // ===========================================================================

  // Defects are dealt to the lanes in turn and enter the boundary FIFO in
  // stream order
  logic                                                 load_room;
  logic                                                 load_push;

  assign load_room = (boundary_count != vertex_count_t'(VERTEX_MAX));
  assign load_push = (state == ST_LOAD) && defect_if.valid && !defect_if.empty
      && lane_load_ready[load_lane] && load_room;
  assign defect_if.ready = (state == ST_LOAD)
      && (defect_if.empty || (lane_load_ready[load_lane] && load_room));

  always_comb begin
    lane_load_valid = '0;
    lane_load_valid[load_lane] = load_push;
  end

  // ===========================================================================
  // Vertex dispatch
  // ===========================================================================

  // Popped groups wait in a two-entry buffer, so the pop depends on its
  // registered count only and not on the lanes. The sort network has a stage
  // of its own behind it.
  localparam int GroupWidth = GROW_LANES + GROW_LANES * $bits(cq_vertex_t);
  localparam int LinkWidth = GROW_LANES + GROW_LANES * $bits(event_t);

  vertex_group_t                  popped;
  vertex_group_t                  sorted;
  cq_vertex_t    [GROW_LANES-1:0] sort_vertex;
  vertex_count_t                  take_limit;
  logic          [GROW_LANES-1:0] vertex_room;
  logic                           dispatch_ok;
  logic                           dispatch_fire;
  logic                           sorted_free;
  logic                           popped_room;
  tally_t                         pop_tally;

  // The buffers below are bounded by their own push_ready, and their counts
  // are only watched by the checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic          [           1:0] popped_count;
  logic          [           1:0] linking_count;
  /* verilator lint_on UNUSEDSIGNAL */

  assign take_limit = (state == ST_PASS) ? pass_remaining
      : ((state == ST_SCAN) ? scan_remaining : '0);

  assign dispatch_ok = ((lane_pop_ready & vertex_room & sorted.lanes) == sorted.lanes);
  assign dispatch_fire = sorted.valid && dispatch_ok;
  assign sorted_free = !sorted.valid || dispatch_fire;

  always_comb begin
    for (int lane = 0; lane < GROW_LANES; lane++) begin
      boundary_pop_ready[lane] = popped_room && boundary_pop_valid[lane]
          && (take_limit > vertex_count_t'(lane));
    end
  end

  assign pop_tally = tally(boundary_pop_ready);

  cq_fifo #(
      .WIDTH(GroupWidth),
      .DEPTH(2)
  ) u_popped (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(pop_tally != '0),
      .push_ready(popped_room),
      .push_data ({boundary_pop_ready, boundary_pop_data}),
      .pop_valid (popped.valid),
      .pop_ready (sorted_free),
      .pop_data  ({popped.lanes, popped.vertex}),
      .count     (popped_count)
  );

  // Optimal network for four keys, an empty slot sorting last
  always_comb begin
    logic       [GROW_LANES-1:0][VERTEX_W:0] key;
    cq_vertex_t [GROW_LANES-1:0]             item;
    int                                      pairs[5][2];

    pairs = '{'{0, 1}, '{2, 3}, '{0, 2}, '{1, 3}, '{1, 2}};
    for (int lane = 0; lane < GROW_LANES; lane++) begin
      key[lane]  = {!popped.lanes[lane], popped.vertex[lane].addr};
      item[lane] = popped.vertex[lane];
    end
    for (int pair = 0; pair < 5; pair++) begin
      int low;
      int high;
      low  = pairs[pair][0];
      high = pairs[pair][1];
      if (key[low] > key[high]) begin
        {key[low], key[high]}   = {key[high], key[low]};
        {item[low], item[high]} = {item[high], item[low]};
      end
    end
    sort_vertex = item;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sorted.valid <= 1'b0;
    end else if (sorted_free) begin
      sorted.valid <= popped.valid;
    end
  end

  always_ff @(posedge clk) begin
    if (sorted_free) begin
      sorted.lanes  <= popped.lanes;
      sorted.vertex <= sort_vertex;
    end
  end

  assign lane_pop_valid = dispatch_fire ? sorted.lanes : '0;

  // ===========================================================================
  // Event dispatch
  // ===========================================================================

  event_group_t                  linking;
  logic         [GROW_LANES-1:0] join_room;
  logic                          link_phase;
  logic                          link_fire;
  logic                          linking_room;

  assign link_phase = (state == ST_UNION) || (state == ST_SCAN);
  assign link_fire = linking.valid
      && ((lane_link_ready & join_room & linking.lanes) == linking.lanes);
  assign event_pop_ready = (link_phase && linking_room) ? event_pop_valid : '0;

  cq_fifo #(
      .WIDTH(LinkWidth),
      .DEPTH(2)
  ) u_linking (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(event_pop_ready != '0),
      .push_ready(linking_room),
      .push_data ({event_pop_ready, event_pop_data}),
      .pop_valid (linking.valid),
      .pop_ready (link_fire),
      .pop_data  ({linking.lanes, linking.events}),
      .count     (linking_count)
  );

  assign lane_link_valid = link_fire ? linking.lanes : '0;

  // ===========================================================================
  // Lanes
  // ===========================================================================

  for (genvar lane = 0; lane < GROW_LANES; lane++) begin : g_lane
    cq_grow_lane u_lane (
        .clk            (clk),
        .rst_n          (rst_n),
        .scan           (state == ST_SCAN),
        .load_valid     (lane_load_valid[lane]),
        .load_vertex    (defect_if.vertex),
        .load_ready     (lane_load_ready[lane]),
        .pop_valid      (lane_pop_valid[lane]),
        .pop_vertex     (sorted.vertex[lane]),
        .pop_ready      (lane_pop_ready[lane]),
        .link_valid     (lane_link_valid[lane]),
        .link_boundary  (linking.events[lane].boundary),
        .link_a         (linking.events[lane].a),
        .link_b         (linking.events[lane].b),
        .link_index     (linking.events[lane].index),
        .link_ready     (lane_link_ready[lane]),
        .link_done      (lane_link_done[lane]),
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
        .token_valid    (token_valid[lane]),
        .token_ready    (token_ready[lane]),
        .token_read     (token_read[lane]),
        .token_last     (token_last[lane]),
        .token_keep     (token_keep[lane]),
        .token_vertex   (token_vertex[lane]),
        .token_index    (token_index[lane]),
        .token_boundary (token_boundary[lane]),
        .token_dead     (token_dead[lane]),
        .token_weight   (token_weight[lane]),
        .token_bank     (token_bank[lane]),
        .token_word     (token_word[lane]),
        .token_neighbor (token_neighbor[lane]),
        .front_idle     (lane_front_idle[lane]),
        .requests_idle  (lane_requests_idle[lane]),
        .request_held   (lane_request_held[lane])
    );
  end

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

  // Recovery events cannot be dropped, so the scan waits for queue room
  assign scan_credit = (state != ST_SCAN)
      || ((EventCountWidth + 1)'(event_count) + (EventCountWidth + 1)'(ScanReserve)
          <= (EventCountWidth + 1)'(EVENT_DEPTH));

  assign edge_if.req_ready = (state == ST_IDLE);

  cq_grow_support u_support (
      .clk             (clk),
      .rst_n           (rst_n),
      .sweep_done      (sweep_done),
      .decode_begin    (decode_begin),
      .lap_ok          (lap_ok),
      .scrub_enable    (scrub_enable),
      .scrub_idle      (scrub_idle),
      .step            (step),
      .token_enable    (scan_credit),
      .token_scan      (state == ST_SCAN),
      .token_valid     (token_valid),
      .token_ready     (token_ready),
      .token_read      (token_read),
      .token_last      (token_last),
      .token_keep      (token_keep),
      .token_vertex    (token_vertex),
      .token_index     (token_index),
      .token_boundary  (token_boundary),
      .token_dead      (token_dead),
      .token_weight    (token_weight),
      .token_bank      (token_bank),
      .token_word      (token_word),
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
      .lookup_valid    (edge_if.req_valid && edge_if.req_ready),
      .lookup_present  (edge_if.req_present),
      .lookup_addr     (edge_if.req_addr),
      .lookup_rsp_valid(edge_if.rsp_valid),
      .lookup_rsp_full (edge_if.rsp_full)
  );

  assign edge_if.steps = step;

  // ===========================================================================
  // Result order
  // ===========================================================================

  logic                        vertex_out_valid;
  logic       [GROW_LANES-1:0] vertex_out_push;
  cq_vertex_t [GROW_LANES-1:0] vertex_out_data;
  logic                        vertex_out_ready;
  logic                        vertex_empty;
  logic                        join_out_valid;
  logic       [GROW_LANES-1:0] join_out_push;
  cq_vertex_t [GROW_LANES-1:0] join_out_data;
  logic                        join_out_ready;
  logic                        join_empty;

  cq_grow_collect #(
      .WIDTH($bits(cq_vertex_t)),
      .LANES(GROW_LANES),
      .DEPTH(CollectDepth)
  ) u_vertex_collect (
      .clk        (clk),
      .rst_n      (rst_n),
      .group_valid(dispatch_fire),
      .group_lanes(sorted.lanes),
      .lane_room  (vertex_room),
      .item_valid (result_valid & result_last),
      .item_push  (result_keep),
      .item_data  (result_vertex),
      .out_valid  (vertex_out_valid),
      .out_push   (vertex_out_push),
      .out_data   (vertex_out_data),
      .out_ready  (vertex_out_ready),
      .empty      (vertex_empty)
  );

  cq_grow_collect #(
      .WIDTH($bits(cq_vertex_t)),
      .LANES(GROW_LANES),
      .DEPTH(CollectDepth)
  ) u_join_collect (
      .clk        (clk),
      .rst_n      (rst_n),
      .group_valid(link_fire),
      .group_lanes(linking.lanes),
      .lane_room  (join_room),
      .item_valid (lane_link_done),
      .item_push  (lane_joined_valid),
      .item_data  (lane_joined_vertex),
      .out_valid  (join_out_valid),
      .out_push   (join_out_push),
      .out_data   (join_out_data),
      .out_ready  (join_out_ready),
      .empty      (join_empty)
  );

  // ===========================================================================
  // Boundary FIFO
  // ===========================================================================

  // Survivors go before joined members when both are waiting
  always_comb begin
    boundary_push_valid = '0;
    boundary_push_data  = '0;
    if (state == ST_LOAD) begin
      boundary_push_valid[0] = load_push;
      boundary_push_data[0]  = defect_if.vertex;
    end else if (vertex_out_valid) begin
      boundary_push_valid = vertex_out_push;
      boundary_push_data  = vertex_out_data;
    end else if (join_out_valid) begin
      boundary_push_valid = join_out_push;
      boundary_push_data  = join_out_data;
    end
  end

  assign vertex_out_ready = (state != ST_LOAD) && boundary_push_ready;
  assign join_out_ready   = (state != ST_LOAD) && !vertex_out_valid && boundary_push_ready;

  cq_grow_wide_queue #(
      .WIDTH($bits(cq_vertex_t)),
      .DEPTH(VERTEX_MAX),
      .LANES(GROW_LANES)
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

  // ===========================================================================
  // Fusion store
  // ===========================================================================

  // A cycle's events are stored together or dropped together, and a drop in a
  // pass is repaired by the recovery scan
  always_comb begin
    for (int lane = 0; lane < GROW_LANES; lane++) begin
      event_push_data[lane].boundary = result_boundary[lane];
      event_push_data[lane].a        = result_vertex[lane];
      event_push_data[lane].b        = result_neighbor[lane];
      event_push_data[lane].index    = result_index[lane];
    end
  end

  assign event_push_lanes = result_event;
  assign event_push_valid = |result_event;

  cq_grow_wide_queue #(
      .WIDTH($bits(event_t)),
      .DEPTH(EVENT_DEPTH),
      .LANES(GROW_LANES)
  ) u_event (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (1'b0),
      .push_valid(event_push_lanes),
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

  logic          pipeline_empty;
  logic          requests_done;
  logic          pass_begin;
  vertex_count_t delta_sum;
  logic          vertex_out_fire;

  assign pipeline_empty = !popped.valid && !sorted.valid && (&lane_front_idle) && !support_busy
      && vertex_empty;
  assign requests_done = (&lane_requests_idle) && join_empty && !linking.valid;
  assign pass_begin = (state == ST_CHECK) && requests_done && (active_count != '0)
      && (boundary_count != '0);
  assign vertex_out_fire = vertex_out_valid && vertex_out_ready;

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
      load_lane      <= '0;
    end else begin
      decode_start_q <= 1'b0;
      done_q         <= 1'b0;

      active_count   <= active_count + delta_sum;
      if (load_push) load_lane <= load_lane + 1'b1;
      if (state == ST_PASS) begin
        pass_remaining <= pass_remaining - vertex_count_t'(pop_tally);
      end
      if (state == ST_SCAN) begin
        scan_remaining <= scan_remaining - vertex_count_t'(pop_tally);
      end
      if ((state == ST_PASS) && vertex_out_fire) begin
        survivors <= survivors + vertex_count_t'(tally(vertex_out_push));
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
            load_lane      <= '0;
            state          <= ST_LOAD;
          end
        end

        ST_LOAD: begin
          if (defect_if.valid && defect_if.ready && defect_if.last) state <= ST_CHECK;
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
          if ((event_count == '0) && !linking.valid && !(|lane_request_held)) begin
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
