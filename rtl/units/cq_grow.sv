// =============================================================================
// cq_grow.sv  Step control of the cluster growth engine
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
  localparam int BoundaryCountWidth = $clog2(VERTEX_MAX + 1);
  localparam int EventCountWidth = $clog2(EVENT_DEPTH + 1);

  // A token granted in the scan pushes its event four cycles later, so the
  // credit keeps room for five cycles of tokens from every lane
  localparam int ScanReserve = 5 * GROW_LANES;

  typedef logic [LaneWidth-1:0] lane_t;
  typedef logic [TallyWidth-1:0] tally_t;
  typedef logic [BoundaryCountWidth-1:0] vertex_count_t;

  typedef enum logic [3:0] {
    ST_SWEEP = 4'd0,
    ST_IDLE  = 4'd1,
    ST_START = 4'd2,
    ST_LOAD  = 4'd3,
    ST_CHECK = 4'd4,
    ST_PASS  = 4'd5,
    ST_UNION = 4'd6,
    ST_SCAN  = 4'd7,
    ST_DONE  = 4'd8,
    ST_READY = 4'd9
  } state_e;

  state_e                     state;
  cq_geometry_t               geometry_q;
  logic                       decode_start_q;
  logic                       done_q;
  logic                       peel_owed;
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
  // Datapath wires
  // ===========================================================================

  logic                                     sweep_done;
  logic                                     lap_ok;
  logic                                     scrub_enable;
  logic                                     scrub_idle;
  logic                                     decode_begin;
  logic                                     scan_credit;
  logic          [     GROW_LANES-1:0]      lane_load_valid;
  logic          [     GROW_LANES-1:0]      lane_load_ready;
  logic          [     GROW_LANES-1:0]      lane_delta_valid;
  logic          [     GROW_LANES-1:0][2:0] lane_delta;
  vertex_count_t                            boundary_count;
  logic          [EventCountWidth-1:0]      event_count;
  tally_t                                   pop_tally;
  tally_t                                   out_tally;
  logic                                     vertex_out_fire;
  logic                                     event_push_valid;
  logic                                     event_push_ready;
  logic                                     pipeline_empty;
  logic                                     requests_done;
  logic                                     links_idle;
  vertex_count_t                            take_limit;
  logic          [     GROW_LANES-1:0]      link_done;
  logic                                     pass_begin;
  cq_pass_steps_t                           next_steps;

  // ===========================================================================
  // Defect load
  // ===========================================================================

  // Defects are dealt to the lanes in turn and enter the boundary FIFO in
  // stream order
  logic                                     load_room;
  logic                                     load_push;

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
  // Lanes, support table and queues
  // ===========================================================================

  assign take_limit = (state == ST_PASS) ? pass_remaining
      : ((state == ST_SCAN) ? scan_remaining : '0);

  cq_grow_datapath #(
      .EVENT_DEPTH   (EVENT_DEPTH),
      .VERTEX_COUNT_W(BoundaryCountWidth),
      .EVENT_COUNT_W (EventCountWidth),
      .TALLY_W       (TallyWidth)
  ) u_datapath (
      .clk             (clk),
      .rst_n           (rst_n),
      .decode_begin    (decode_begin),
      .loading         (state == ST_LOAD),
      .scan            (state == ST_SCAN),
      .link_phase      ((state == ST_UNION) || (state == ST_SCAN)),
      .take_limit      (take_limit),
      .step            (step),
      .pass_begin      (pass_begin),
      .next_steps      (next_steps),
      .scrub_enable    (scrub_enable),
      .scan_credit     (scan_credit),
      .lane_load_valid (lane_load_valid),
      .lane_load_ready (lane_load_ready),
      .load_push       (load_push),
      .load_vertex     (defect_if.vertex),
      .uf_valid        (uf_if.lane_valid),
      .uf_ready        (uf_if.lane_ready),
      .uf_req          (uf_if.lane_req),
      .uf_rsp_valid    (uf_if.lane_rsp_valid),
      .uf_rsp          (uf_if.lane_rsp),
      .query_valid     (graph_if.lane_valid),
      .query_vertex    (graph_if.lane_vertex),
      .graph_rsp_valid (graph_if.lane_rsp_valid),
      .graph_edges     (graph_if.lane_edges),
      .lookup_valid    (edge_if.req_valid && edge_if.req_ready),
      .lookup_present  (edge_if.req_present),
      .lookup_addr     (edge_if.req_addr),
      .lookup_rsp_valid(edge_if.rsp_valid),
      .lookup_rsp_full (edge_if.rsp_full),
      .sweep_done      (sweep_done),
      .lap_ok          (lap_ok),
      .scrub_idle      (scrub_idle),
      .boundary_count  (boundary_count),
      .event_count     (event_count),
      .pop_tally       (pop_tally),
      .vertex_out_fire (vertex_out_fire),
      .out_tally       (out_tally),
      .event_push_valid(event_push_valid),
      .event_push_ready(event_push_ready),
      .lane_delta_valid(lane_delta_valid),
      .lane_delta      (lane_delta),
      .pipeline_empty  (pipeline_empty),
      .requests_done   (requests_done),
      .links_idle      (links_idle),
      .link_done       (link_done)
  );

  assign edge_if.steps = step;

  // ===========================================================================
  // Defect reach
  // ===========================================================================

  cq_grow_reach u_reach (
      .clk          (clk),
      .rst_n        (rst_n),
      .decode_start (decode_begin),
      .commit_layers(geometry_q.commit_layers),
      .link_done    (link_done),
      .link_rsp     (uf_if.lane_rsp),
      .reach        (edge_if.reach)
  );

  // ===========================================================================
  // Support table control
  // ===========================================================================

  logic init_ready;

  // The scrub may not race a growth write, so it pauses for every pass. It
  // keeps running before a decode only while the lap still has to finish.
  assign init_ready = uf_if.init_done && lap_ok && scrub_idle;
  assign decode_begin = (state == ST_START) && init_ready;
  assign scrub_enable = (state == ST_IDLE) || (state == ST_READY) || (state == ST_LOAD)
      || (state == ST_CHECK) || (state == ST_UNION) || (state == ST_SCAN)
      || ((state == ST_START) && !lap_ok);

  // Recovery events cannot be dropped, so the scan waits for queue room
  assign scan_credit = (state != ST_SCAN)
      || ((EventCountWidth + 1)'(event_count) + (EventCountWidth + 1)'(ScanReserve)
          <= (EventCountWidth + 1)'(EVENT_DEPTH));

  // Lookups end where the generation advances, so none is taken in that cycle
  assign edge_if.req_ready = (state == ST_IDLE) || ((state == ST_START) && !init_ready);

  // Peel of the last decode
  always_ff @(posedge clk) begin
    if (!rst_n) peel_owed <= 1'b0;
    else if (done_q) peel_owed <= 1'b1;
    else if (edge_if.done) peel_owed <= 1'b0;
  end

  // ===========================================================================
  // Phase control
  // ===========================================================================

  vertex_count_t delta_sum;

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
        survivors <= survivors + vertex_count_t'(out_tally);
      end
      if ((state == ST_PASS) && event_push_valid && !event_push_ready) begin
        overflow <= 1'b1;
      end

      case (state)
        ST_SWEEP: begin
          if (sweep_done) state <= ST_START;
        end

        ST_IDLE: begin
          if (!peel_owed || edge_if.done) state <= ST_START;
        end

        // The tables of the next decode are cleared as soon as the peel has
        // left them, so the first defect waits only for the geometry.
        ST_START: begin
          if (init_ready) begin
            decode_start_q <= 1'b1;
            step           <= '0;
            active_count   <= '0;
            load_lane      <= '0;
            state          <= ST_READY;
            if (defect_if.valid) begin
              geometry_q <= defect_if.geometry;
              state      <= ST_LOAD;
            end
          end
        end

        ST_READY: begin
          if (defect_if.valid) begin
            geometry_q <= defect_if.geometry;
            state      <= ST_LOAD;
          end
        end

        ST_LOAD: begin
          if (defect_if.valid && defect_if.ready && defect_if.last) state <= ST_CHECK;
        end

        ST_CHECK: begin
          if (pass_begin) begin
            step           <= step + STEP_W'(next_steps);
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
          if ((event_count == '0) && links_idle) begin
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
