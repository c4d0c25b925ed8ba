// =============================================================================
// cq_grow_check.sv  Assertions for cq_grow
// =============================================================================

module cq_grow_check
  import cq_pkg::*;
  import cq_grow_pkg::*;
#(
    parameter int EVENT_DEPTH = 512
) (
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

    // root table ports
    input logic                                                  decode_start,
    input logic                                                  init_done,
    input logic                                                  start_ready,
    input logic       [GROW_LANES-1:0]                           lane_valid,
    input logic       [GROW_LANES-1:0]                           lane_ready,
    input cq_uf_req_t [GROW_LANES-1:0]                           lane_req,
    input logic       [GROW_LANES-1:0]                           rsp_valid,
    input logic       [GROW_LANES-1:0][                     2:0] active_delta,
    input logic       [GROW_LANES-1:0]                           request_pop_valid,
    input logic       [GROW_LANES-1:0][GROW_REQUEST_COUNT_W-1:0] request_count,
    input logic       [GROW_LANES-1:0][   GROW_RING_COUNT_W-1:0] finds_in_flight,

    // support table lookups
    input logic                               lookup_valid,
    input logic                               lookup_ready,
    input logic [LOCAL_EDGES-1:0]             lookup_present,
    input logic [LOCAL_EDGES-1:0][EDGE_W-1:0] lookup_addr,
    input logic                               lookup_rsp_valid,
    input logic                               peel_done,

    // edge tokens and their results
    input logic                              token_enable,
    input logic             [GROW_LANES-1:0] token_valid,
    input logic             [GROW_LANES-1:0] token_ready,
    input logic             [GROW_LANES-1:0] token_read,
    input logic             [GROW_LANES-1:0] token_last,
    input cq_grow_vertex_t  [GROW_LANES-1:0] token_vertex,
    input cq_support_bank_t [GROW_LANES-1:0] token_bank,
    input cq_support_word_t [GROW_LANES-1:0] token_word,
    input logic             [GROW_LANES-1:0] result_valid,
    input logic             [GROW_LANES-1:0] result_last,
    input cq_grow_vertex_t  [GROW_LANES-1:0] result_vertex,

    // popped groups
    input logic                             sorted_valid,
    input logic            [GROW_LANES-1:0] sorted_lanes,
    input cq_grow_vertex_t [GROW_LANES-1:0] sorted_vertex,
    input logic                             dispatch_fire,

    // requests as the lanes load them
    input logic [GROW_LANES-1:0]               find_issue,
    input logic [GROW_LANES-1:0]               link_issue,
    input logic [GROW_LANES-1:0][  PASS_W-1:0] issue_pass,
    input logic [GROW_LANES-1:0][VERTEX_W-1:0] issue_vertex,
    input logic [GROW_LANES-1:0]               issue_hint_valid,
    input logic [GROW_LANES-1:0][VERTEX_W-1:0] issue_hint,

    // responses as the lanes take them
    input cq_uf_op_e [GROW_LANES-1:0]               rsp_op,
    input logic      [GROW_LANES-1:0][VERTEX_W-1:0] rsp_vertex,
    input logic      [GROW_LANES-1:0]               rsp_member,
    input logic      [GROW_LANES-1:0]               rsp_joined,
    input logic      [GROW_LANES-1:0][VERTEX_W-1:0] rsp_end,
    input logic      [GROW_LANES-1:0]               result_event,
    input logic      [GROW_LANES-1:0]               event_push_lanes,

    // queues
    input logic [           GROW_LANES-1:0]                           boundary_push_valid,
    input logic                                                       boundary_push_ready,
    input logic [           GROW_LANES-1:0]                           boundary_pop_valid,
    input logic [           GROW_LANES-1:0]                           boundary_pop_ready,
    input logic [ $clog2(VERTEX_MAX+1)-1:0]                           boundary_count,
    input logic [           GROW_LANES-1:0]                           boundary_buffer_push,
    input logic [           GROW_LANES-1:0]                           boundary_buffer_ready,
    input logic                                                       event_push_valid,
    input logic                                                       event_push_ready,
    input logic [           GROW_LANES-1:0]                           event_pop_valid,
    input logic [           GROW_LANES-1:0]                           event_pop_ready,
    input logic [           GROW_LANES-1:0]                           event_buffer_push,
    input logic [           GROW_LANES-1:0]                           event_buffer_ready,
    input logic [$clog2(EVENT_DEPTH+1)-1:0]                           event_count,
    input logic                                                       overflow,
    input logic [           GROW_LANES-1:0]                           vertex_item_valid,
    input logic [           GROW_LANES-1:0]                           vertex_item_ready,
    input logic [           GROW_LANES-1:0]                           join_item_valid,
    input logic [           GROW_LANES-1:0]                           join_item_ready,
    input logic                                                       vertex_group_valid,
    input logic                                                       vertex_group_ready,
    input logic                                                       join_group_valid,
    input logic                                                       join_group_ready,
    input logic [           GROW_LANES-1:0]                           pend_push_valid,
    input logic [           GROW_LANES-1:0]                           pend_push_ready,
    input logic [           GROW_LANES-1:0]                           pend_pop_ready,
    input logic [           GROW_LANES-1:0]                           pend_pop_valid,
    input logic [           GROW_LANES-1:0][   GROW_RING_COUNT_W-1:0] ring_count,
    input logic [           GROW_LANES-1:0][GROW_COLLECT_COUNT_W-1:0] vertex_outstanding,
    input logic [           GROW_LANES-1:0][GROW_COLLECT_COUNT_W-1:0] join_outstanding,
    input logic [           GROW_LANES-1:0]                           load_round_lanes,

    // growth state
    input logic [$clog2(VERTEX_MAX+1)-1:0] active_count,
    input logic [              STEP_W-1:0] step,
    input logic [              PASS_W-1:0] pass,
    input logic [              DIST_W-1:0] distance,
    input logic                            step_rise,
    input logic                            last_response,
    input logic                            vertex_pushed,
    input logic                            fence_open,
    input logic                            union_tail,
    input logic                            join_tail,
    input logic                            scan_start,
    input logic                            lanes_empty,
    input logic                            dispatch_empty,
    input logic                            support_busy,
    input logic                            flushing,
    input logic                            links_idle,
    input logic                            linking_valid,
    input logic [$clog2(GROW_LANES+1)-1:0] pop_tally,
    input logic [$clog2(GROW_LANES+1)-1:0] push_tally,
    input logic                            requests_done
);

  // Encodings of cq_grow's phase register
  localparam logic [3:0] StateIdle = 4'd1;
  localparam logic [3:0] StateStart = 4'd2;
  localparam logic [3:0] StateLoad = 4'd3;
  localparam logic [3:0] StatePass = 4'd5;
  localparam logic [3:0] StateFence = 4'd6;
  localparam logic [3:0] StateScan = 4'd7;
  localparam logic [3:0] StateReady = 4'd9;
  localparam int SupportLatency = 4;
  localparam int StallLimit = 512;

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Properties that look back in time wait until the history holds only
  // cycles after reset
  logic [2:0] since_reset;
  logic       settled;

  always_ff @(posedge clk) begin
    if (!rst_n) since_reset <= '0;
    else if (!settled) since_reset <= since_reset + 1'b1;
  end

  assign settled = (int'(since_reset) >= SupportLatency);

  // ===========================================================================
  // Defects still to be accepted
  // ===========================================================================

  // A link may name a vertex only once no defect request at or below its
  // higher end is still to come or to be accepted
  logic [  VERTEX_W-1:0] loaded_top;
  logic [GROW_LANES-1:0] link_early;

  always_ff @(posedge clk) begin
    if (!rst_n || decode_start) loaded_top <= '0;
    else if (defect_valid && defect_ready && !defect_empty) loaded_top <= defect_vertex.addr;
  end

  always_comb begin
    for (int lane = 0; lane < GROW_LANES; lane++) begin
      logic [VERTEX_W-1:0] top;
      top = lane_req[lane].a.addr;
      if (lane_req[lane].op == UF_UNION && lane_req[lane].b.addr > top) top = lane_req[lane].b.addr;
      link_early[lane] = (state == StateLoad) && (top > loaded_top);
      for (int other = 0; other < GROW_LANES; other++) begin
        if (lane_valid[other] && lane_req[other].op == UF_DEFECT && lane_req[other].a.addr <= top) begin
          link_early[lane] = 1'b1;
        end
      end
    end
  end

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

  lookup_when_idle :
  assert property (lookup_ready |-> (state == StateIdle || state == StateStart) && token_valid == '0)
  else $error("edge lookups allowed while growth runs");

  // The generation advances once the peel is done, so a later lookup would
  // read the tables of the next decode
  logic peel_finished;
  logic decode_seen;

  always_ff @(posedge clk) begin
    if (!rst_n) decode_seen <= 1'b0;
    else if (done) decode_seen <= 1'b1;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || done) peel_finished <= 1'b0;
    else if (peel_done) peel_finished <= 1'b1;
  end

  lookup_before_peel_done :
  assert property (lookup_valid && lookup_ready |-> !peel_finished && !peel_done)
  else $error("edge lookup after the peel was done");

  start_after_peel :
  assert property (decode_start |-> lookup_rsp_valid == '0 && (peel_finished || !decode_seen))
  else $error("decode_start while the peel of the last decode may still read the tables");

  lookup_always_ready :
  assert property (state == StateIdle |-> lookup_ready)
  else $error("edge lookup refused while idle");

  lookup_latency :
  assert property (settled |-> lookup_rsp_valid == $past(
      lookup_valid && lookup_ready, EDGE_LOOKUP_LATENCY
  ))
  else $error("edge lookup not answered exactly %0d cycles later", EDGE_LOOKUP_LATENCY);

  for (genvar lane = 0; lane < GROW_LANES; lane++) begin : g_lane
    lane_stable :
    assert property (lane_valid[lane] && !lane_ready[lane] |=> lane_valid[lane] && $stable(
        lane_req[lane]
    ))
    else $error("lane %0d root table request changed while stalled", lane);

    response_expected :
    assert property (rsp_valid[lane] |-> request_pop_valid[lane])
    else $error("lane %0d root table response without a request", lane);

    // The lane takes its open links as request_count less finds_in_flight
    finds_within_requests :
    assert property (int'(finds_in_flight[lane]) <= int'(request_count[lane]))
    else $error("lane %0d has more finds in flight than requests", lane);

    // Defects are asked before the first fence, finds only by a pass, and
    // unions never once growth has ended
    request_kind :
    assert property (lane_valid[lane] |->
        (lane_req[lane].op == UF_DEFECT && lane_req[lane].pass == '0
         && (state == StateLoad || (state == StateFence && int'(pass) <= 1)))
        || (lane_req[lane].op == UF_FIND && int'(lane_req[lane].pass) > 1
            && (state == StatePass || state == StateFence || flushing))
        || ((lane_req[lane].op == UF_UNION || lane_req[lane].op == UF_BOUNDARY)
            && lane_req[lane].pass == pass
            && (state == StateLoad || state == StatePass || state == StateFence
                || state == StateScan)))
    else $error("lane %0d request %0d outside its phase", lane, lane_req[lane].op);

    // Pass 1 takes its vertices from the load and sends no find
    pass_one_no_find :
    assert property (lane_valid[lane] && lane_req[lane].op == UF_FIND
        |-> int'(lane_req[lane].pass) != 1)
    else $error("lane %0d find carries pass 1", lane);

    link_after_its_defects :
    assert property (lane_valid[lane] && lane_ready[lane]
        && (lane_req[lane].op == UF_UNION || lane_req[lane].op == UF_BOUNDARY)
        |-> !link_early[lane])
    else $error("lane %0d link accepted before the defect request of one of its ends", lane);

    pend_no_overflow :
    assert property (pend_push_valid[lane] |-> pend_push_ready[lane])
    else $error("lane %0d graph response FIFO overflow", lane);

    pend_no_underflow :
    assert property (pend_pop_ready[lane] |-> pend_pop_valid[lane])
    else $error("lane %0d graph response FIFO underflow", lane);

    // Every find holds a ring slot for its answer
    ring_credit_kept :
    assert property (int'(ring_count[lane]) + int'(finds_in_flight[lane]) <= GROW_RING_DEPTH)
    else $error("lane %0d vertex ring and finds above the ring depth", lane);

    // A vertex in the ring or out as a find belongs to a vertex collector
    // group, or to the load round that is still open. The flush clears the
    // collector ahead of the finds it drops.
    ring_within_collector :
    assert property (!flushing |-> int'(ring_count[lane]) + int'(finds_in_flight[lane])
        <= int'(vertex_outstanding[lane]) + int'(load_round_lanes[lane]))
    else $error("lane %0d holds more vertices than its vertex collector credit", lane);

    vertex_credit_full :
    cover property (int'(vertex_outstanding[lane]) == GROW_COLLECT_DEPTH);

    join_credit_full :
    cover property (int'(join_outstanding[lane]) == GROW_COLLECT_DEPTH);

    vertex_result_room :
    assert property (vertex_item_valid[lane] |-> vertex_item_ready[lane])
    else $error("lane %0d vertex result lost", lane);

    join_result_room :
    assert property (join_item_valid[lane] |-> join_item_ready[lane])
    else $error("lane %0d joined member lost", lane);

    boundary_buffer_room :
    assert property (boundary_buffer_push[lane] |-> boundary_buffer_ready[lane])
    else $error("boundary FIFO part %0d prefetch overflow", lane);

    event_buffer_room :
    assert property (event_buffer_push[lane] |-> event_buffer_ready[lane])
    else $error("event queue part %0d prefetch overflow", lane);

    // A held token is the same edge in the next cycle
    token_held :
    assert property (token_valid[lane] && !token_ready[lane] |=> token_valid[lane] && $stable(
        token_bank[lane]
    ) && $stable(
        token_word[lane]
    ) && $stable(
        token_vertex[lane]
    ))
    else $error("lane %0d token changed while held", lane);

    // Every granted token comes back, in order, after the fixed latency
    token_returns :
    assert property (settled |-> result_valid[lane] == $past(
        token_valid[lane] && token_ready[lane], SupportLatency
    ))
    else $error("lane %0d token lost or invented in the support table", lane);

    token_vertex_returns :
    assert property (settled && result_valid[lane] |-> result_vertex[lane] == $past(
        token_vertex[lane], SupportLatency
    ) && result_last[lane] == $past(
        token_last[lane], SupportLatency
    ))
    else $error("lane %0d support result out of order", lane);
  end

  // ===========================================================================
  // Support table bank rules
  // ===========================================================================

  logic [GROW_LANES-1:0] conflict;
  logic [GROW_LANES-1:0] both_ends;
  logic                  lookup_banks_distinct;

  always_comb begin
    conflict  = '0;
    both_ends = '0;
    for (int lane = 0; lane < GROW_LANES; lane++) begin
      for (int lower = 0; lower < lane; lower++) begin
        if (token_valid[lower] && token_read[lower] && token_valid[lane] && token_read[lane]
            && token_bank[lower] == token_bank[lane]) begin
          conflict[lane] = 1'b1;
          if (token_word[lower] == token_word[lane]) both_ends[lane] = 1'b1;
        end
      end
    end
  end

  always_comb begin
    logic [SUPPORT_BANKS-1:0] taken;
    taken                 = '0;
    lookup_banks_distinct = 1'b1;
    for (int slot = 0; slot < LOCAL_EDGES; slot++) begin
      if (lookup_present[slot]) begin
        if (taken[support_bank(lookup_addr[slot])]) lookup_banks_distinct = 1'b0;
        taken[support_bank(lookup_addr[slot])] = 1'b1;
      end
    end
  end

  for (genvar lane = 0; lane < GROW_LANES; lane++) begin : g_bank_rule
    // Rule 1: of the reads that meet on one bank, only the lowest lane goes
    bank_lowest_lane_first :
    assert property (token_valid[lane] && token_read[lane] && token_enable
        |-> token_ready[lane] == !conflict[lane])
    else $error("lane %0d bank grant breaks the lowest-lane rule", lane);

    // Rule 2: the two ends of one edge are two half-steps in consecutive
    // grants, the lower lane first, never one merged update
    edge_ends_serialized :
    assert property (both_ends[lane] |-> !token_ready[lane])
    else $error("lane %0d grew an edge in the same cycle as a lower lane", lane);

    // Rule 3: a token without a read holds no bank and is never delayed
    no_read_never_held :
    assert property (token_valid[lane] && !token_read[lane] && token_enable |-> token_ready[lane])
    else $error("lane %0d token without a read was held", lane);
  end

  lookup_banks_apart :
  assert property (lookup_valid && lookup_ready |-> lookup_banks_distinct)
  else $error("two lookup slots on one support bank");

  // ===========================================================================
  // Popped groups
  // ===========================================================================

  // A collector pairs each group with the next item of every lane it names,
  // so a group lost on a full group FIFO shifts every later pairing
  vertex_group_room :
  assert property (vertex_group_valid |-> vertex_group_ready)
  else $error("dispatched group lost on a full vertex collector");

  join_group_room :
  assert property (join_group_valid |-> join_group_ready)
  else $error("link group lost on a full join collector");

  group_is_prefix :
  assert property (sorted_valid |-> sorted_lanes != '0 && ((sorted_lanes + 1'b1) & sorted_lanes) == '0)
  else $error("popped group does not fill lanes from lane 0");

  for (genvar lane = 1; lane < GROW_LANES; lane++) begin : g_order
    group_ascending :
    assert property (sorted_valid && sorted_lanes[lane]
        |-> sorted_vertex[lane-1].vertex.addr < sorted_vertex[lane].vertex.addr)
    else $error("lane %0d vertex not above lane %0d in its group", lane, lane - 1);
  end

  boundary_pop_prefix :
  assert property (((boundary_pop_ready + 1'b1) & boundary_pop_ready) == '0)
  else $error("boundary FIFO popped out of order");

  boundary_no_underflow :
  assert property ((boundary_pop_ready & ~boundary_pop_valid) == '0)
  else $error("boundary FIFO underflow");

  // Each vertex is in the FIFO at most once, so a push always has room
  boundary_no_overflow :
  assert property (boundary_push_valid != '0 |-> boundary_push_ready)
  else $error("boundary FIFO overflow");

  // ===========================================================================
  // Fusion store
  // ===========================================================================

  event_pop_prefix :
  assert property (((event_pop_ready + 1'b1) & event_pop_ready) == '0)
  else $error("event queue popped out of order");

  event_no_underflow :
  assert property ((event_pop_ready & ~event_pop_valid) == '0)
  else $error("event queue underflow");

  event_in_range :
  assert property (int'(event_count) <= EVENT_DEPTH)
  else $error("event queue count above its depth");

  // A full store may drop events in a pass, never in the recovery scan, and
  // every drop is flagged for the scan
  event_drop_in_pass :
  assert property (event_push_valid && !event_push_ready |-> state == StateLoad
      || state == StatePass || state == StateFence)
  else $error("events dropped outside a pass");

  event_drop_flagged :
  assert property (event_push_valid && !event_push_ready |=> overflow)
  else $error("events dropped without setting the overflow flag");

  // The next pass takes nothing until the scan has recorded the dropped events
  no_handover_in_overflow :
  assert property (overflow && state == StateFence |-> pop_tally == '0)
  else $error("vertices of the next pass handed over with the overflow flag set");

  overflow_scanned :
  assert property (state == StateFence && overflow |=> state == StateFence || state == StateScan)
  else $error("overflow left without a recovery scan");

  overflow_cleared_by_scan :
  assert property (settled && !decode_start && $fell(overflow) |-> $past(state) == StateScan)
  else $error("overflow flag cleared outside the recovery scan");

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
  assert property (decode_start |-> init_done && lane_valid == '0 && request_count == '0
      && !decode_open)
  else $error("decode_start with a request in flight");

  // The generation advances with decode_start, so no defect request of the
  // decode waits in a lane for a scrub pass of the root table
  start_advances_generation :
  assert property (decode_start |-> start_ready)
  else $error("decode_start while the root table generation cannot advance");

  done_once :
  assert property (done |-> decode_open && !decode_start)
  else $error("done outside a decode or twice");

  done_pulse :
  assert property (done |=> !done)
  else $error("done longer than one cycle");

  // Finds of the pass that will not run may still be out at done, and the
  // flush drops their answers. Every token has been applied by then.
  done_tokens_idle :
  assert property (done |-> !support_busy && (token_valid & token_ready) == '0 && flushing)
  else $error("done with a growth token in the support pipeline");

  start_datapath_empty :
  assert property (decode_start |-> !flushing && lanes_empty && dispatch_empty && requests_done
      && ring_count == '0 && pend_pop_valid == '0)
  else $error("decode_start with work of the last decode in the growth datapath");

  overflow_in_load :
  cover property (event_push_valid && !event_push_ready && state == StateLoad);

  link_in_load :
  cover property ((lane_valid & lane_ready) != '0 && state == StateLoad
      && lane_req[0].op == UF_UNION);

  done_with_finds_out :
  cover property (done && !requests_done);

  start_held_by_flush :
  cover property (state == StateStart && init_done && flushing);

  boundary_in_range :
  assert property (int'(boundary_count) <= VERTEX_MAX)
  else $error("boundary FIFO count above its depth");

  step_no_overflow :
  assert property (step_rise |-> step != '1)
  else $error("growth step count overflow");

  // ===========================================================================
  // Step fence and pass count
  // ===========================================================================

  fence_quiet :
  assert property (fence_open |-> !overflow && lanes_empty && event_count == '0 && links_idle
      && !linking_valid)
  else $error("fence opened with work of the step still in flight");

  fence_after_last_take :
  assert property (fence_open |-> state == StateFence)
  else $error("fence opened before the pass took its last vertex");

  // No token of the next pass may see the step count before its rise
  tail_holds_tokens :
  assert property (union_tail || join_tail |-> (token_valid & token_ready) == '0)
  else $error("token granted before the last response of the step");

  flush_holds_tokens :
  assert property (flushing |-> (token_valid & token_ready) == '0 && !dispatch_fire)
  else $error("token or group handed out after the end of growth");

  // Pass s takes the vertices pushed in step s-1, counted from the pushes
  // and pops themselves. A recovery scan takes the pushes before its start
  // and the count for the next pass starts again with it.
  typedef logic [$clog2(VERTEX_MAX+1)-1:0] count_t;

  count_t queued;
  count_t queued_next;
  count_t taken;
  count_t taken_next;
  count_t scan_range;
  count_t scan_taken;
  logic   tail;

  assign tail = union_tail || join_tail;

  // A defect can be pushed in the cycle of decode_start
  always_ff @(posedge clk) begin
    if (!rst_n || decode_start) begin
      queued      <= '0;
      queued_next <= rst_n ? count_t'(push_tally) : '0;
      taken       <= '0;
      taken_next  <= '0;
      scan_range  <= '0;
      scan_taken  <= '0;
    end else begin
      if (fence_open) begin
        queued      <= queued_next + count_t'(push_tally);
        queued_next <= '0;
        taken       <= taken_next + count_t'(pop_tally);
        taken_next  <= '0;
      end else if (scan_start) begin
        scan_range  <= queued_next - taken_next;
        scan_taken  <= '0;
        queued_next <= count_t'(push_tally);
        taken_next  <= '0;
      end else begin
        if (tail) queued <= queued + count_t'(push_tally);
        else queued_next <= queued_next + count_t'(push_tally);
        if (state == StatePass) taken <= taken + count_t'(pop_tally);
        if (state == StateFence) taken_next <= taken_next + count_t'(pop_tally);
        if (state == StateScan) scan_taken <= scan_taken + count_t'(pop_tally);
      end
    end
  end

  pass_takes_its_vertices :
  assert property (state == StatePass && !tail ##1 state == StateFence |-> taken == queued)
  else $error("pass took %0d vertices, %0d were queued for it", taken, queued);

  scan_takes_its_range :
  assert property (state == StateScan ##1 state == StateFence |-> scan_taken == scan_range)
  else $error("recovery scan took %0d vertices of %0d", scan_taken, scan_range);

  // G_MAX = 4*(d-1) bounds the steps, and every pass applies one step or
  // more. The pass register counts the pass that growth ended in.
  pass_count_bound :
  assert property (done |-> int'(pass) <= int'(step) + 1 && int'(step) <= 4 * (int'(distance) - 1))
  else $error("decode of %0d passes and %0d steps past G_MAX", pass, step);

  step_bound :
  assert property (step_rise |-> int'(step) < 4 * (int'(distance) - 1))
  else $error("growth step count rises past G_MAX = 4*(d-1)");

  // ===========================================================================
  // Request passes
  // ===========================================================================

  // A popped group belongs to the pass that pops it, or to the next pass
  // when it is popped ahead of the fence. The shadow follows the popped
  // buffer and the sorted register, three groups at most.
  localparam int GroupShadowDepth = 4;

  typedef struct packed {
    logic              scan;
    logic [PASS_W-1:0] pass;
  } group_owner_t;

  group_owner_t [          GroupShadowDepth-1:0] group_owner;
  logic         [$clog2(GroupShadowDepth+1)-1:0] group_count;
  group_owner_t                                  popped_owner;
  logic                                          group_popped;

  assign group_popped = pop_tally != '0;
  assign popped_owner = '{
          scan: state == StateScan,
          pass: state == StateFence ? pass + 1'b1 : pass
      };

  always_ff @(posedge clk) begin
    if (!rst_n || decode_start || flushing) begin
      group_count <= '0;
    end else begin
      if (dispatch_fire) begin
        for (int slot = 0; slot < GroupShadowDepth - 1; slot++) begin
          group_owner[slot] <= group_owner[slot+1];
        end
      end
      if (group_popped && int'(group_count) >= int'(dispatch_fire)) begin
        group_owner[int'(group_count)-int'(dispatch_fire)] <= popped_owner;
      end
      group_count <= group_count + $bits(
          group_count
      )'(group_popped) - $bits(
          group_count
      )'(dispatch_fire);
    end
  end

  group_shadow_in_range :
  assert property (int'(group_count) + int'(group_popped) <= GroupShadowDepth
      && (!dispatch_fire || group_count != '0))
  else $error("popped group shadow out of step with the dispatch buffers");

  for (genvar lane = 0; lane < GROW_LANES; lane++) begin : g_find_pass
    find_carries_its_pass :
    assert property (find_issue[lane] |-> dispatch_fire && !group_owner[0].scan
        && issue_pass[lane] == group_owner[0].pass)
    else
      $error(
          "lane %0d find of %0d carries pass %0d, its group was popped for pass %0d",
          lane,
          sorted_vertex[lane].vertex.addr,
          issue_pass[lane],
          group_owner[0].pass
      );
  end

  // Events of one pass only are in flight at a time, from the result that
  // records them to the lane that loads their request. An event takes the
  // pass of its token, granted SupportLatency cycles before its result.
  logic [$clog2(EVENT_DEPTH+8*GROW_LANES+1)-1:0] events_open;
  logic [                            PASS_W-1:0] events_pass;
  logic [                            PASS_W-1:0] token_pass;
  logic                                          events_made;
  logic                                          events_dropped;

  assign token_pass     = $past(pass, SupportLatency);
  assign events_made    = result_event != '0;
  assign events_dropped = event_push_valid && !event_push_ready;

  always_ff @(posedge clk) begin
    if (!rst_n || decode_start) begin
      events_open <= '0;
    end else begin
      events_open <= $bits(events_open)
          '(int'(events_open) + $countones(result_event) -
            (events_dropped ? $countones(event_push_lanes) : 0) - $countones(link_issue));
    end
    if (events_made) events_pass <= token_pass;
  end

  events_of_one_pass :
  assert property (settled && events_made && events_open != '0 |-> events_pass == token_pass)
  else $error("events of pass %0d made while events of pass %0d are open", token_pass, events_pass);

  for (genvar lane = 0; lane < GROW_LANES; lane++) begin : g_link_pass
    link_carries_its_pass :
    assert property (link_issue[lane] |-> events_open != '0 && issue_pass[lane] == events_pass)
    else
      $error(
          "lane %0d link carries pass %0d, its event was made in pass %0d",
          lane,
          issue_pass[lane],
          events_pass
      );
  end

  // ===========================================================================
  // Root hints
  // ===========================================================================

  // A vertex has no hint until its first find answers or it joins a cluster.
  // From then on it must carry the end vertex of its last find, or the root
  // after its join, which both lie in its own tree.
  logic                hint_known   [VERTEX_MAX];
  logic [VERTEX_W-1:0] hint_recorded[VERTEX_MAX];

  always_ff @(posedge clk) begin
    if (!rst_n || decode_start) begin
      for (int vertex = 0; vertex < VERTEX_MAX; vertex++) hint_known[vertex] <= 1'b0;
    end else begin
      for (int lane = 0; lane < GROW_LANES; lane++) begin
        if (rsp_valid[lane] && (rsp_op[lane] == UF_FIND || (rsp_op[lane] == UF_UNION && rsp_joined[lane]))) begin
          hint_known[rsp_vertex[lane]]    <= 1'b1;
          hint_recorded[rsp_vertex[lane]] <= rsp_end[lane];
        end
      end
    end
  end

  for (genvar lane = 0; lane < GROW_LANES; lane++) begin : g_hint
    // Every popped vertex is a member, so a hint paired with the wrong vertex
    // shows up here as well as in the records
    find_answer_member :
    assert property (rsp_valid[lane] && rsp_op[lane] == UF_FIND |-> rsp_member[lane])
    else $error("lane %0d find of %0d answered as a non-member", lane, rsp_vertex[lane]);

    find_hint_after_answer :
    assert property (find_issue[lane] |-> issue_hint_valid[lane] == hint_known[issue_vertex[lane]])
    else
      $error(
          "lane %0d find of %0d has hint_valid %0d, its hint is %0s",
          lane,
          issue_vertex[lane],
          issue_hint_valid[lane],
          hint_known[issue_vertex[lane]] ? "known" : "not known"
      );

    find_hint_paired :
    assert property (find_issue[lane] && issue_hint_valid[lane]
        |-> issue_hint[lane] == hint_recorded[issue_vertex[lane]])
    else
      $error(
          "lane %0d find of %0d carries hint %0d, its last answer named %0d",
          lane,
          issue_vertex[lane],
          issue_hint[lane],
          hint_recorded[issue_vertex[lane]]
      );

    link_hint_paired :
    assert property (link_issue[lane] |-> issue_hint_valid[lane] == hint_known[issue_vertex[lane]]
        && (!issue_hint_valid[lane] || issue_hint[lane] == hint_recorded[issue_vertex[lane]]))
    else
      $error(
          "lane %0d link from %0d carries hint %0d (valid %0d), not the hint of its vertex",
          lane,
          issue_vertex[lane],
          issue_hint[lane],
          issue_hint_valid[lane]
      );
  end

  // ===========================================================================
  // Progress
  // ===========================================================================

  // Some part of a running decode moves at least once per StallLimit cycles
  logic [$clog2(StallLimit+1)-1:0] stall_cycles;
  logic                            moved;

  assign moved = (lane_valid & lane_ready) != '0 || rsp_valid != '0
      || (token_valid & token_ready) != '0 || result_valid != '0 || dispatch_fire
      || boundary_pop_ready != '0 || event_pop_ready != '0 || boundary_push_valid != '0
      || pend_push_valid != '0 || (defect_valid && defect_ready) || fence_open || step_rise
      || done;

  always_ff @(posedge clk) begin
    if (!rst_n || !decode_open || moved || state == StateReady) stall_cycles <= '0;
    else if (stall_cycles != '1) stall_cycles <= stall_cycles + 1'b1;
  end

  decode_moves :
  assert property (int'(stall_cycles) < StallLimit)
  else
    $error(
        "growth made no progress for %0d cycles (state %0d, pass %0d, step %0d, tails %b%b, overflow %b, lanes empty %b, links idle %b, events %0d, requests %h, boundary %0d, active %0d)",
        StallLimit,
        state,
        pass,
        step,
        union_tail,
        join_tail,
        overflow,
        lanes_empty,
        links_idle,
        event_count,
        request_count,
        boundary_count,
        active_count
    );

  // Each lane delta is small, and the sum over the lanes keeps the count
  // from running below zero
  logic signed [$clog2(VERTEX_MAX+1)+1:0] delta_total;

  always_comb begin
    delta_total = '0;
    for (int lane = 0; lane < GROW_LANES; lane++) begin
      if (rsp_valid[lane])
        delta_total = delta_total + ($clog2(VERTEX_MAX + 1) + 2)'($signed(active_delta[lane]));
    end
  end

  active_no_underflow :
  assert property (int'(active_count) + int'(delta_total) >= 0)
  else $error("active-cluster count below zero");

  // ===========================================================================
  // End of growth
  // ===========================================================================

  // Every active cluster holds a vertex with an open edge, and that vertex is
  // pushed back in every step, so growth never ends on a step that pushed
  // nothing while active clusters remain. The flag is kept here rather than
  // read from cq_grow, so that a fault in its own flag cannot hide the case.
  logic pushed_in_step;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pushed_in_step <= 1'b0;
    end else if (decode_start) begin
      pushed_in_step <= vertex_pushed;
    end else if (last_response) begin
      pushed_in_step <= 1'b0;
    end else if (vertex_pushed) begin
      pushed_in_step <= 1'b1;
    end
  end

  active_step_pushes :
  assert property (last_response && int'(active_count) + int'(delta_total) != 0
      |-> pushed_in_step || vertex_pushed)
  else
    $error(
        "step %0d ended with %0d active clusters and no vertex pushed",
        step,
        int'(active_count) + int'(delta_total)
    );

endmodule

bind cq_grow cq_grow_check #(
    .EVENT_DEPTH(EVENT_DEPTH)
) u_grow_check (
    .clk(clk),
    .rst_n(rst_n),
    .state(state),
    .defect_valid(defect_if.valid),
    .defect_ready(defect_if.ready),
    .defect_vertex(defect_if.vertex),
    .defect_last(defect_if.last),
    .defect_empty(defect_if.empty),
    .done(defect_if.done),
    .decode_start(uf_if.decode_start),
    .init_done(uf_if.init_done),
    .start_ready(uf_if.start_ready),
    .lane_valid(uf_if.lane_valid),
    .lane_ready(uf_if.lane_ready),
    .lane_req(uf_if.lane_req),
    .rsp_valid(uf_if.lane_rsp_valid),
    .active_delta({
      uf_if.lane_rsp[3].active_delta,
      uf_if.lane_rsp[2].active_delta,
      uf_if.lane_rsp[1].active_delta,
      uf_if.lane_rsp[0].active_delta
    }),
    .request_pop_valid({
      u_datapath.g_lane[3].u_lane.request_pop_valid,
      u_datapath.g_lane[2].u_lane.request_pop_valid,
      u_datapath.g_lane[1].u_lane.request_pop_valid,
      u_datapath.g_lane[0].u_lane.request_pop_valid
    }),
    .request_count({
      u_datapath.g_lane[3].u_lane.request_count,
      u_datapath.g_lane[2].u_lane.request_count,
      u_datapath.g_lane[1].u_lane.request_count,
      u_datapath.g_lane[0].u_lane.request_count
    }),
    .finds_in_flight({
      u_datapath.g_lane[3].u_lane.finds_in_flight,
      u_datapath.g_lane[2].u_lane.finds_in_flight,
      u_datapath.g_lane[1].u_lane.finds_in_flight,
      u_datapath.g_lane[0].u_lane.finds_in_flight
    }),
    .lookup_valid(edge_if.req_valid),
    .lookup_ready(edge_if.req_ready),
    .lookup_present(edge_if.req_present),
    .lookup_addr(edge_if.req_addr),
    .lookup_rsp_valid(edge_if.rsp_valid),
    .peel_done(edge_if.done),
    .token_enable(token_enable),
    .token_valid(u_datapath.token_valid),
    .token_ready(u_datapath.token_ready),
    .token_read(u_datapath.token_read),
    .token_last(u_datapath.token_last),
    .token_vertex(u_datapath.token_vertex),
    .token_bank(u_datapath.token_bank),
    .token_word(u_datapath.token_word),
    .result_valid(u_datapath.result_valid),
    .result_last(u_datapath.result_last),
    .result_vertex(u_datapath.result_vertex),
    .sorted_valid(u_datapath.sorted.valid),
    .sorted_lanes(u_datapath.sorted.lanes),
    .sorted_vertex(u_datapath.sorted.vertex),
    .dispatch_fire(u_datapath.dispatch_fire),
    .find_issue({
      u_datapath.g_lane[3].u_lane.find_pop,
      u_datapath.g_lane[2].u_lane.find_pop,
      u_datapath.g_lane[1].u_lane.find_pop,
      u_datapath.g_lane[0].u_lane.find_pop
    }),
    .link_issue({
      u_datapath.g_lane[3].u_lane.link_take,
      u_datapath.g_lane[2].u_lane.link_take,
      u_datapath.g_lane[1].u_lane.link_take,
      u_datapath.g_lane[0].u_lane.link_take
    }),
    .issue_pass({
      u_datapath.g_lane[3].u_lane.req_next.pass,
      u_datapath.g_lane[2].u_lane.req_next.pass,
      u_datapath.g_lane[1].u_lane.req_next.pass,
      u_datapath.g_lane[0].u_lane.req_next.pass
    }),
    .issue_vertex({
      u_datapath.g_lane[3].u_lane.req_next.a.addr,
      u_datapath.g_lane[2].u_lane.req_next.a.addr,
      u_datapath.g_lane[1].u_lane.req_next.a.addr,
      u_datapath.g_lane[0].u_lane.req_next.a.addr
    }),
    .issue_hint_valid({
      u_datapath.g_lane[3].u_lane.req_next.hint_valid,
      u_datapath.g_lane[2].u_lane.req_next.hint_valid,
      u_datapath.g_lane[1].u_lane.req_next.hint_valid,
      u_datapath.g_lane[0].u_lane.req_next.hint_valid
    }),
    .issue_hint({
      u_datapath.g_lane[3].u_lane.req_next.hint,
      u_datapath.g_lane[2].u_lane.req_next.hint,
      u_datapath.g_lane[1].u_lane.req_next.hint,
      u_datapath.g_lane[0].u_lane.req_next.hint
    }),
    .rsp_op({
      u_datapath.g_lane[3].u_lane.request_pop_data.op,
      u_datapath.g_lane[2].u_lane.request_pop_data.op,
      u_datapath.g_lane[1].u_lane.request_pop_data.op,
      u_datapath.g_lane[0].u_lane.request_pop_data.op
    }),
    .rsp_vertex({
      u_datapath.g_lane[3].u_lane.request_pop_data.vertex.addr,
      u_datapath.g_lane[2].u_lane.request_pop_data.vertex.addr,
      u_datapath.g_lane[1].u_lane.request_pop_data.vertex.addr,
      u_datapath.g_lane[0].u_lane.request_pop_data.vertex.addr
    }),
    .rsp_member({
      uf_if.lane_rsp[3].member,
      uf_if.lane_rsp[2].member,
      uf_if.lane_rsp[1].member,
      uf_if.lane_rsp[0].member
    }),
    .rsp_joined({
      uf_if.lane_rsp[3].joined,
      uf_if.lane_rsp[2].joined,
      uf_if.lane_rsp[1].joined,
      uf_if.lane_rsp[0].joined
    }),
    .rsp_end({
      uf_if.lane_rsp[3].root.root,
      uf_if.lane_rsp[2].root.root,
      uf_if.lane_rsp[1].root.root,
      uf_if.lane_rsp[0].root.root
    }),
    .result_event(u_datapath.result_event),
    .event_push_lanes(u_datapath.event_push_lanes),
    .boundary_push_valid(u_datapath.boundary_push_valid),
    .boundary_push_ready(u_datapath.boundary_push_ready),
    .boundary_pop_valid(u_datapath.boundary_pop_valid),
    .boundary_pop_ready(u_datapath.boundary_pop_ready),
    .boundary_count(boundary_count),
    .boundary_buffer_push({
      u_datapath.u_boundary.g_part[3].u_part.read_stage2_q,
      u_datapath.u_boundary.g_part[2].u_part.read_stage2_q,
      u_datapath.u_boundary.g_part[1].u_part.read_stage2_q,
      u_datapath.u_boundary.g_part[0].u_part.read_stage2_q
    }),
    .boundary_buffer_ready({
      u_datapath.u_boundary.g_part[3].u_part.buffer_push_ready,
      u_datapath.u_boundary.g_part[2].u_part.buffer_push_ready,
      u_datapath.u_boundary.g_part[1].u_part.buffer_push_ready,
      u_datapath.u_boundary.g_part[0].u_part.buffer_push_ready
    }),
    .event_push_valid(event_push_valid),
    .event_push_ready(event_push_ready),
    .event_pop_valid(u_datapath.event_pop_valid),
    .event_pop_ready(u_datapath.event_pop_ready),
    .event_buffer_push({
      u_datapath.u_event.g_part[3].u_part.read_stage2_q,
      u_datapath.u_event.g_part[2].u_part.read_stage2_q,
      u_datapath.u_event.g_part[1].u_part.read_stage2_q,
      u_datapath.u_event.g_part[0].u_part.read_stage2_q
    }),
    .event_buffer_ready({
      u_datapath.u_event.g_part[3].u_part.buffer_push_ready,
      u_datapath.u_event.g_part[2].u_part.buffer_push_ready,
      u_datapath.u_event.g_part[1].u_part.buffer_push_ready,
      u_datapath.u_event.g_part[0].u_part.buffer_push_ready
    }),
    .event_count(event_count),
    .overflow(overflow),
    .vertex_item_valid(u_datapath.result_valid & u_datapath.result_last),
    .vertex_item_ready({
      u_datapath.u_vertex_collect.g_lane[3].u_result.push_ready,
      u_datapath.u_vertex_collect.g_lane[2].u_result.push_ready,
      u_datapath.u_vertex_collect.g_lane[1].u_result.push_ready,
      u_datapath.u_vertex_collect.g_lane[0].u_result.push_ready
    }),
    .join_item_valid(u_datapath.lane_link_done),
    .join_item_ready({
      u_datapath.u_join_collect.g_lane[3].u_result.push_ready,
      u_datapath.u_join_collect.g_lane[2].u_result.push_ready,
      u_datapath.u_join_collect.g_lane[1].u_result.push_ready,
      u_datapath.u_join_collect.g_lane[0].u_result.push_ready
    }),
    .vertex_group_valid(u_datapath.vertex_group_valid),
    .vertex_group_ready(u_datapath.u_vertex_collect.group_push_ready),
    .join_group_valid(u_datapath.link_fire),
    .join_group_ready(u_datapath.u_join_collect.group_push_ready),
    .pend_push_valid(graph_if.lane_rsp_valid),
    .pend_push_ready({
      u_datapath.g_lane[3].u_lane.pend_push_ready,
      u_datapath.g_lane[2].u_lane.pend_push_ready,
      u_datapath.g_lane[1].u_lane.pend_push_ready,
      u_datapath.g_lane[0].u_lane.pend_push_ready
    }),
    .pend_pop_ready({
      u_datapath.g_lane[3].u_lane.pend_pop_ready,
      u_datapath.g_lane[2].u_lane.pend_pop_ready,
      u_datapath.g_lane[1].u_lane.pend_pop_ready,
      u_datapath.g_lane[0].u_lane.pend_pop_ready
    }),
    .pend_pop_valid({
      u_datapath.g_lane[3].u_lane.pend_pop_valid,
      u_datapath.g_lane[2].u_lane.pend_pop_valid,
      u_datapath.g_lane[1].u_lane.pend_pop_valid,
      u_datapath.g_lane[0].u_lane.pend_pop_valid
    }),
    .ring_count({
      u_datapath.g_lane[3].u_lane.ring_count,
      u_datapath.g_lane[2].u_lane.ring_count,
      u_datapath.g_lane[1].u_lane.ring_count,
      u_datapath.g_lane[0].u_lane.ring_count
    }),
    .vertex_outstanding(u_datapath.u_vertex_collect.outstanding),
    .join_outstanding(u_datapath.u_join_collect.outstanding),
    .load_round_lanes(u_datapath.load_lanes_q),
    .active_count(active_count),
    .step(step),
    .pass(pass),
    .distance(geometry_q.distance),
    .step_rise(pass_begin),
    .last_response(last_response),
    .vertex_pushed(pushed_now),
    .fence_open(fence_open),
    .union_tail(union_tail),
    .join_tail(join_tail),
    .scan_start(scan_start),
    .lanes_empty(lanes_empty),
    .dispatch_empty(dispatch_empty),
    .support_busy(u_datapath.support_busy),
    .flushing(flushing),
    .links_idle(links_idle),
    .linking_valid(u_datapath.linking.valid),
    .pop_tally(pop_tally),
    .push_tally(push_tally),
    .requests_done(requests_done)
);
