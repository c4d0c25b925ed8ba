// =============================================================================
// cq_grow_check.sv  Assertions for cq_grow
// =============================================================================

module cq_grow_check
  import cq_pkg::*;
(
    input logic       clk,
    input logic       rst_n,
    input logic [3:0] state,

    // defect stream
    input logic       defect_valid,
    input logic       defect_ready,
    input cq_vertex_t defect_vertex,
    input logic       defect_last,
    input logic       defect_empty,
    input logic       done,

    // root table port
    input logic              decode_start,
    input logic              init_done,
    input logic              lane_valid,
    input logic              lane_ready,
    input cq_uf_req_t        lane_req,
    input logic              rsp_valid,
    input logic signed [2:0] active_delta,
    input logic              request_pop_valid,
    input logic        [3:0] request_count,

    // support table lookups
    input logic lookup_valid,
    input logic token_valid,

    // queues
    input logic                            boundary_push_valid,
    input logic                            boundary_push_ready,
    input logic                            boundary_pop_valid,
    input logic                            boundary_pop_ready,
    input logic [$clog2(VERTEX_MAX+1)-1:0] boundary_count,
    input logic                            boundary_buffer_push,
    input logic                            boundary_buffer_ready,
    input logic                            event_push_valid,
    input logic                            event_push_ready,
    input logic                            event_pop_valid,
    input logic                            event_pop_ready,
    input logic                            event_buffer_push,
    input logic                            event_buffer_ready,
    input logic                            stage_push_valid,
    input logic                            stage_push_ready,
    input logic                            pend_push_valid,
    input logic                            pend_push_ready,
    input logic                            pend_pop_ready,
    input logic                            pend_pop_valid,
    input logic [                     3:0] ring_count,

    // growth state
    input logic [$clog2(VERTEX_MAX+1)-1:0] active_count,
    input logic [              STEP_W-1:0] step,
    input logic                            pass_begin,
    input logic                            requests_done
);

  // Encodings of cq_grow's phase register
  localparam logic [3:0] StateIdle = 4'd1;
  localparam logic [3:0] StateCheck = 4'd4;
  localparam logic [3:0] StatePass = 4'd5;
  localparam logic [3:0] StateScan = 4'd7;
  localparam int RingDepth = 8;

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ===========================================================================
  // Handshakes
  // ===========================================================================

  defect_stable :
  assert property (defect_valid && !defect_ready |=> defect_valid && $stable(
      defect_vertex
  ) && $stable(
      defect_last
  ) && $stable(
      defect_empty
  ))
  else $error("defect beat changed while stalled");

  lane_stable :
  assert property (lane_valid && !lane_ready |=> lane_valid && $stable(lane_req))
  else $error("root table request changed while stalled");

  response_expected :
  assert property (rsp_valid |-> request_pop_valid)
  else $error("root table response without a request");

  lookup_when_idle :
  assert property (lookup_valid |-> state == StateIdle && !token_valid)
  else $error("edge lookup while growth runs");

  // ===========================================================================
  // Queues
  // ===========================================================================

  boundary_no_overflow :
  assert property (boundary_push_valid |-> boundary_push_ready)
  else $error("boundary FIFO overflow");

  boundary_no_underflow :
  assert property (boundary_pop_ready |-> boundary_pop_valid)
  else $error("boundary FIFO underflow");

  boundary_buffer_room :
  assert property (boundary_buffer_push |-> boundary_buffer_ready)
  else $error("boundary FIFO prefetch overflow");

  event_buffer_room :
  assert property (event_buffer_push |-> event_buffer_ready)
  else $error("event queue prefetch overflow");

  event_no_underflow :
  assert property (event_pop_ready |-> event_pop_valid)
  else $error("event queue underflow");

  // A full event queue may drop events in a pass, never in the recovery scan
  event_kept_in_scan :
  assert property (state == StateScan && event_push_valid |-> event_push_ready)
  else $error("recovery event dropped");

  stage_no_overflow :
  assert property (stage_push_valid |-> stage_push_ready)
  else $error("joined-member FIFO overflow");

  pend_no_overflow :
  assert property (pend_push_valid |-> pend_push_ready)
  else $error("graph response FIFO overflow");

  pend_no_underflow :
  assert property (pend_pop_ready |-> pend_pop_valid)
  else $error("graph response FIFO underflow");

  ring_in_range :
  assert property (int'(ring_count) <= RingDepth)
  else $error("vertex ring overflow");

  // ===========================================================================
  // Decode invariants
  // ===========================================================================

  logic decode_open;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      decode_open <= 1'b0;
    end else if (decode_start) begin
      decode_open <= 1'b1;
    end else if (done) begin
      decode_open <= 1'b0;
    end
  end

  start_when_quiet :
  assert property (decode_start |-> init_done && !lane_valid && request_count == '0 && !decode_open)
  else $error("decode_start with a request in flight");

  done_once :
  assert property (done |-> decode_open && !decode_start)
  else $error("done outside a decode or twice");

  done_pulse :
  assert property (done |=> !done)
  else $error("done longer than one cycle");

  active_no_underflow :
  assert property (rsp_valid && active_delta < 0 |-> int'(active_count) + int'(active_delta) >= 0)
  else $error("active-cluster count below zero");

  step_no_overflow :
  assert property (pass_begin |-> step != '1)
  else $error("growth step count overflow");

  // An active cluster always keeps a vertex with an open edge
  growth_progress :
  assert property (state == StateCheck && requests_done && active_count != '0
      |-> boundary_count != '0)
  else $error("active clusters left with an empty boundary FIFO");

  pass_pops_fifo :
  assert property (state == StatePass |-> !event_pop_ready)
  else $error("events applied inside a pass");

endmodule

bind cq_grow cq_grow_check u_grow_check (
    .clk                  (clk),
    .rst_n                (rst_n),
    .state                (state),
    .defect_valid         (defect_if.valid),
    .defect_ready         (defect_if.ready),
    .defect_vertex        (defect_if.vertex),
    .defect_last          (defect_if.last),
    .defect_empty         (defect_if.empty),
    .done                 (defect_if.done),
    .decode_start         (uf_if.decode_start),
    .init_done            (uf_if.init_done),
    .lane_valid           (uf_if.lane_valid[0]),
    .lane_ready           (uf_if.lane_ready[0]),
    .lane_req             (uf_if.lane_req[0]),
    .rsp_valid            (uf_if.lane_rsp_valid[0]),
    .active_delta         (uf_if.lane_rsp[0].active_delta),
    .request_pop_valid    (g_lane[0].u_lane.request_pop_valid),
    .request_count        (g_lane[0].u_lane.request_count),
    .lookup_valid         (lookup_valid),
    .token_valid          (token_valid),
    .boundary_push_valid  (boundary_push_valid),
    .boundary_push_ready  (boundary_push_ready),
    .boundary_pop_valid   (boundary_pop_valid),
    .boundary_pop_ready   (boundary_pop_ready),
    .boundary_count       (boundary_count),
    .boundary_buffer_push (u_boundary.read_stage2_q),
    .boundary_buffer_ready(u_boundary.buffer_push_ready),
    .event_push_valid     (event_push_valid),
    .event_push_ready     (event_push_ready),
    .event_pop_valid      (event_pop_valid),
    .event_pop_ready      (event_pop_ready),
    .event_buffer_push    (u_event.read_stage2_q),
    .event_buffer_ready   (u_event.buffer_push_ready),
    .stage_push_valid     (stage_push_valid),
    .stage_push_ready     (stage_push_ready),
    .pend_push_valid      (g_lane[0].u_lane.graph_rsp_valid),
    .pend_push_ready      (g_lane[0].u_lane.pend_push_ready),
    .pend_pop_ready       (g_lane[0].u_lane.pend_pop_ready),
    .pend_pop_valid       (g_lane[0].u_lane.pend_pop_valid),
    .ring_count           (g_lane[0].u_lane.ring_count),
    .active_count         (active_count),
    .step                 (step),
    .pass_begin           (pass_begin),
    .requests_done        (requests_done)
);
