// =============================================================================
// cq_window_check.sv  Assertions for cq_window
// =============================================================================

module cq_window_check
  import cq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // descriptor queue and pool
    input logic     desc_valid,
    input logic     desc_ready,
    input cq_desc_t desc,
    input logic     free,

    // ring
    input logic               alloc,
    input logic               room,
    input logic [ RING_W-1:0] tail,
    input logic [ RING_W-1:0] alloc_count,
    input logic [ RING_W-1:0] loaded_count,
    input logic [ RING_W-1:0] head,
    input logic [ RING_W-1:0] scan_base,
    input logic [LAYER_W-1:0] scan_span,
    input logic [LAYER_W-1:0] formed_layers,
    input logic               form,
    input logic               form_epoch,
    input logic [ RING_W-1:0] scan_index,

    // run expansion
    input logic                    load_accept,
    input logic                    hole_alloc,
    input logic [HOLE_COUNT_W-1:0] hole_left,

    // ring event writes
    input logic              write_x,
    input logic              write_z,
    input logic [RING_W-1:0] write_slice,

    // window queue
    input logic                             push,
    input logic         [WINDOW_SLOT_W-1:0] push_slot,
    input cq_geometry_t                     push_geometry,
    input logic         [       RING_W-1:0] queued_commit,
    input logic                             release_window,
    input logic         [WINDOW_SLOT_W-1:0] release_slot,
    input logic         [      LAYER_W-1:0] release_commit,

    // dispatch and finish, per graph
    input logic         [GRAPHS-1:0]                    dispatch,
    input logic         [GRAPHS-1:0][WINDOW_SLOT_W-1:0] dispatch_slot,
    input cq_geometry_t [GRAPHS-1:0]                    dispatch_geometry,
    input logic         [GRAPHS-1:0][       RING_W-1:0] dispatch_first,
    input logic         [GRAPHS-1:0]                    graph_finish,
    input logic         [GRAPHS-1:0]                    graph_busy,
    input logic         [GRAPHS-1:0][      LAYER_W-1:0] graph_layers,

    // RAM requests, pool and ring
    input logic                           pool_read,
    input logic                           pool_copying,
    input logic [GRAPHS-1:0]              ring_read,
    input logic [GRAPHS-1:0][ RING_W-1:0] ring_read_slice,
    input logic [GRAPHS-1:0][LAYER_W-1:0] ring_read_layer,

    // commit rounds
    input logic                          commit_start,
    input logic      [WINDOW_SLOT_W-1:0] commit_slot,
    input logic      [      LAYER_W-1:0] commit_layers,
    input logic                          commit_valid,
    input logic                          commit_ready,
    input cq_round_t                     commit_round,
    input logic                          commit_last,

    // defect streams, grow then peel per graph
    input logic         [2*GRAPHS-1:0] defect_valid,
    input logic         [2*GRAPHS-1:0] defect_ready,
    input cq_vertex_t   [2*GRAPHS-1:0] defect_vertex,
    input cq_geometry_t [2*GRAPHS-1:0] defect_geometry,
    input logic         [2*GRAPHS-1:0] defect_empty,
    input logic         [2*GRAPHS-1:0] defect_last,
    input logic         [2*GRAPHS-1:0] defect_done,

    // carries
    input logic [GRAPHS-1:0] carry_valid,

    // stream FIFOs
    input logic [GRAPHS-1:0] layer_push,
    input logic [GRAPHS-1:0] layer_push_ready,
    input logic [GRAPHS-1:0] out_push,
    input logic [GRAPHS-1:0] out_push_ready
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  function automatic logic ahead(input logic [ROUND_W-1:0] round, input logic [ROUND_W-1:0] last);
    logic [ROUND_W-1:0] distance;
    distance = round - last;
    return (distance != '0) && !distance[ROUND_W-1];
  endfunction

  // ===========================================================================
  // Ring
  // ===========================================================================
  // A slice whose round is the newest of its descriptor carries the
  // acceptance time of that round. The last round of every window must be
  // such a slice, so that the stamp of the window is exact (interface
  // section 6.4): ingress ends a dropped run at each window top.
  logic [RING_SLICES-1:0] slice_newest;
  logic                   alloc_newest;
  logic [     RING_W-1:0] top_slice;

  assign alloc_newest = (load_accept && (!desc.hole || desc.hole_count == HOLE_COUNT_W'(1))) ||
      (hole_alloc && hole_left == HOLE_COUNT_W'(1));
  assign top_slice = !form_epoch ? scan_index :
      (scan_index == '0) ? RING_W'(RING_SLICES - 1) : scan_index - 1'b1;

  always_ff @(posedge clk) begin
    if (alloc) slice_newest[tail] <= alloc_newest;
  end

  window_top_newest :
  assert property (form |-> slice_newest[top_slice])
  else $error("window ends at slice %0d inside a dropped run, its stamp is late", top_slice);

  alloc_once :
  assert property (alloc |-> load_accept ^ hole_alloc)
  else $error("slice allocation without one source");


  // Occupancy, head and tail are kept here from allocations and releases,
  // because the count register of the reduced build cannot hold more than
  // RING_SLICES
  int occupancy;
  int ring_head;
  int ring_tail;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      occupancy <= 0;
      ring_head <= 0;
      ring_tail <= 0;
    end else begin
      occupancy <= occupancy + (alloc ? 1 : 0) - (release_window ? int'(release_commit) : 0);
      if (alloc) ring_tail <= (ring_tail + 1) % RING_SLICES;
      if (release_window) ring_head <= (ring_head + int'(release_commit)) % RING_SLICES;
    end
  end

  ring_not_overfull :
  assert property (occupancy <= RING_SLICES && occupancy == int'(alloc_count))
  else $error("ring holds %0d slices, count %0d", occupancy, alloc_count);

  ring_pointers :
  assert property (int'(head) == ring_head && int'(tail) == ring_tail)
  else $error("ring head %0d and tail %0d, expected %0d and %0d", head, tail, ring_head, ring_tail);

  alloc_needs_room :
  assert property (alloc |-> room)
  else $error("slice allocated into a full ring");

  loaded_within_allocated :
  assert property (loaded_count <= alloc_count)
  else $error("more slices loaded than allocated");

  window_fits_ring :
  assert property (push |-> formed_layers != '0 && formed_layers <= LAYER_W'(LAYER_MAX))
  else $error("window of %0d layers", formed_layers);

  window_size_set :
  assert property (push |-> scan_span != '0)
  else $error("bank window size is zero");

  // The new window starts after the commit layers of the queued ones
  window_follows_queue :
  assert property (push |-> int'(scan_base) == (int'(head) + int'(queued_commit)) % RING_SLICES)
  else $error("window starts at slice %0d, not after the queued windows", scan_base);

  // ---------------------------------------------------------------------------
  // Loaded slices
  // ---------------------------------------------------------------------------
  // A copied slice is loaded for a graph by the ring write of that graph, and
  // a slice of a dropped run on its allocation
  logic [GRAPHS-1:0][RING_SLICES-1:0] slice_loaded;
  logic                               alloc_hole;

  assign alloc_hole = (load_accept && desc.hole) || hole_alloc;

  always_ff @(posedge clk) begin
    if (alloc) begin
      for (int g = 0; g < GRAPHS; g++) slice_loaded[g][ring_tail] <= alloc_hole;
    end
    if (write_x) slice_loaded[GRAPH_X][write_slice] <= 1'b1;
    if (write_z) slice_loaded[GRAPH_Z][write_slice] <= 1'b1;
  end

  // ===========================================================================
  // Window queue
  // ===========================================================================
  // Windows are numbered in the order they are formed. Window k takes queue
  // slot k mod WINDOW_ENTRIES, and the counts below give the next window of
  // each event. The fields of each window are kept here by its number.
  localparam int Tracked = WINDOW_ENTRIES + 1;
  localparam int TrackedW = $clog2(Tracked);

  int           pushes;
  int           releases;
  int           commit_starts;
  int           commit_ends;
  int           commit_rounds;
  int           dispatches     [ GRAPHS];
  int           finishes       [ GRAPHS];
  int           rounds_sent    [Tracked];
  cq_geometry_t window_geometry[Tracked];
  int           window_first   [Tracked];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pushes        <= 0;
      releases      <= 0;
      commit_starts <= 0;
      commit_ends   <= 0;
      commit_rounds <= 0;
      dispatches    <= '{default: 0};
      finishes      <= '{default: 0};
      rounds_sent   <= '{default: 0};
    end else begin
      if (push) pushes <= pushes + 1;
      if (release_window) releases <= releases + 1;
      if (commit_start) commit_starts <= commit_starts + 1;
      if (commit_valid && commit_ready) begin
        commit_rounds <= commit_last ? 0 : commit_rounds + 1;
        if (commit_last) begin
          commit_ends                      <= commit_ends + 1;
          rounds_sent[commit_ends%Tracked] <= commit_rounds + 1;
        end
      end
      for (int g = 0; g < GRAPHS; g++) begin
        if (dispatch[g]) dispatches[g] <= dispatches[g] + 1;
        if (graph_finish[g]) finishes[g] <= finishes[g] + 1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (push) begin
      window_geometry[pushes%Tracked] <= push_geometry;
      window_first[pushes%Tracked]    <= int'(scan_base);
    end
  end

  push_into_free_slot :
  assert property (push |->
      pushes - releases < WINDOW_ENTRIES && int'(push_slot) == pushes % WINDOW_ENTRIES)
  else $error("window %0d pushed into slot %0d of a full queue", pushes, push_slot);

  release_oldest :
  assert property (release_window |->
      releases < pushes && int'(release_slot) == releases % WINDOW_ENTRIES)
  else $error("release of window %0d from slot %0d", releases, release_slot);

  // Both graphs have finished the window, and its commit rounds were all sent
  release_after_both :
  assert property (release_window |->
      finishes[GRAPH_X] > releases && finishes[GRAPH_Z] > releases && commit_ends > releases &&
      rounds_sent[releases%Tracked] == int'(release_commit))
  else
    $error("window %0d released before both graphs finished it or its rounds were sent", releases);

  // ---------------------------------------------------------------------------
  // Span of the live windows
  // ---------------------------------------------------------------------------
  // A window holds the commit layers of the older live windows before it
  // and its own layers from there
  int live_span;
  int live_offset;

  always_comb begin
    live_offset = 0;
    live_span   = 0;
    for (int k = 0; k < WINDOW_ENTRIES; k++) begin
      if (releases + k < pushes) begin
        if (live_offset + int'(window_geometry[(releases+k)%Tracked].layers) > live_span) begin
          live_span = live_offset + int'(window_geometry[(releases+k)%Tracked].layers);
        end
        live_offset += int'(window_geometry[(releases+k)%Tracked].commit_layers);
      end
    end
  end

  entry_slices_fit :
  assert property (int'(alloc_count) >= live_span && int'(alloc_count) <= RING_SLICES)
  else $error("live windows span %0d slices, %0d allocated", live_span, alloc_count);

  for (genvar g = 0; g < GRAPHS; g++) begin : g_order
    dispatch_in_order :
    assert property (dispatch[g] |-> !graph_busy[g] && dispatches[g] == finishes[g] &&
        dispatches[g] < pushes)
    else $error("graph %0d dispatched window %0d out of order", g, dispatches[g]);

    // Each graph takes the next window by number, from its own slot, and at
    // most two past the windows the other graph has finished
    two_windows_ahead :
    assert property (dispatch[g] |-> dispatches[g] <= finishes[1-g] + 2 &&
        int'(dispatch_slot[g]) == dispatches[g] % WINDOW_ENTRIES &&
        dispatch_geometry[g] == window_geometry[dispatches[g]%Tracked] &&
        int'(dispatch_first[g]) == window_first[dispatches[g]%Tracked])
    else
      $error("graph %0d dispatched window %0d from slot %0d", g, dispatches[g], dispatch_slot[g]);

    finish_after_dispatch :
    assert property (graph_finish[g] |-> finishes[g] < dispatches[g])
    else $error("graph %0d finished a window it never took", g);
  end

  // ===========================================================================
  // Descriptors
  // ===========================================================================

  logic               desc_fire;
  logic               desc_seen;
  logic [ROUND_W-1:0] desc_last_round;
  int                 copies_open;

  assign desc_fire = desc_valid && desc_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      desc_seen   <= 1'b0;
      copies_open <= 0;
    end else begin
      if (desc_fire) begin
        desc_seen       <= 1'b1;
        desc_last_round <= desc.hole ? desc.round + ROUND_W'(desc.hole_count) - 1'b1 : desc.round;
      end
      copies_open <= copies_open + ((desc_fire && !desc.hole) ? 1 : 0) - (free ? 1 : 0);
    end
  end

  desc_stable :
  assert property (desc_valid && !desc_ready |=> desc_valid && $stable(desc))
  else $error("descriptor changed while stalled");

  desc_in_order :
  assert property (desc_fire && desc_seen |-> ahead(desc.round, desc_last_round))
  else $error("descriptor round %0d not after %0d", desc.round, desc_last_round);

  hole_run_length :
  assert property (desc_fire && desc.hole |-> desc.hole_count != '0)
  else $error("hole run of length zero");

  free_after_copy :
  assert property (free |-> copies_open > 0)
  else $error("pool slot freed without a copy");

  // ===========================================================================
  // RAM requests
  // ===========================================================================

  pool_read_in_copy :
  assert property (pool_read == pool_copying)
  else $error("pool read enable out of step with the copy state");

  for (genvar g = 0; g < GRAPHS; g++) begin : g_ring
    ring_read_in_window :
    assert property (ring_read[g] |->
        graph_busy[g] && ring_read_layer[g] < graph_layers[g] &&
        ring_read_slice[g] < RING_W'(RING_SLICES))
    else $error("ring read of layer %0d outside the window", ring_read_layer[g]);

    // Carries flip layer 0 on its read, so this also keeps a carry behind
    // the copy of its slice
    ring_read_loaded :
    assert property (ring_read[g] |-> slice_loaded[g][ring_read_slice[g]])
    else $error("ring read of slice %0d before it was loaded", ring_read_slice[g]);

    // The read lies in the window the graph decodes, which is live, and in
    // the allocated part of the ring
    int                  window;
    logic [TrackedW-1:0] window_index;
    int                  first_offset;

    assign window       = dispatches[g] - 1;
    assign window_index = TrackedW'((dispatches[g] + Tracked - 1) % Tracked);
    assign first_offset = (window_first[window_index] - ring_head + RING_SLICES) % RING_SLICES;

    ring_read_live :
    assert property (ring_read[g] |-> window >= releases && window < pushes &&
        int'(ring_read_layer[g]) < int'(window_geometry[window_index].layers) &&
        int'(ring_read_slice[g]) ==
            (window_first[window_index] + int'(ring_read_layer[g])) % RING_SLICES &&
        first_offset + int'(ring_read_layer[g]) < int'(alloc_count))
    else $error("ring read of slice %0d outside window %0d", ring_read_slice[g], window);
  end

  // ===========================================================================
  // Commit rounds
  // ===========================================================================

  logic               commit_fire;
  logic               commit_seen;
  logic [ROUND_W-1:0] commit_last_round;

  assign commit_fire = commit_valid && commit_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      commit_seen <= 1'b0;
    end else if (commit_fire) begin
      commit_seen       <= 1'b1;
      commit_last_round <= commit_round.round;
    end
  end

  commit_stable :
  assert property (commit_valid && !commit_ready |=> commit_valid && $stable(
      commit_round
  ) && $stable(
      commit_last
  ))
  else $error("commit round changed while stalled");

  // The first dispatch of a window starts its rounds once the rounds of
  // every older window are sent, and a window starts them once
  commit_start_once :
  assert property (commit_start |-> commit_starts == commit_ends &&
      int'(commit_slot) == commit_starts % WINDOW_ENTRIES &&
      (dispatches[GRAPH_X] > commit_starts || dispatches[GRAPH_Z] > commit_starts))
  else $error("commit rounds of window %0d started out of turn", commit_starts);

  commit_single_open :
  assert property (commit_starts >= commit_ends && commit_starts - commit_ends <= 1)
  else $error("%0d windows with commit rounds open", commit_starts - commit_ends);

  commit_only_in_window :
  assert property (commit_valid |-> commit_ends < commit_starts)
  else $error("commit round outside a started window");

  commit_last_on_final :
  assert property (commit_fire |-> commit_last == (commit_rounds + 1 == int'(commit_layers)))
  else $error("commit last flag misplaced");

  commit_in_order :
  assert property (commit_fire && commit_seen |-> ahead(commit_round.round, commit_last_round))
  else $error("commit round %0d not after %0d", commit_round.round, commit_last_round);

  // ===========================================================================
  // Defect streams
  // ===========================================================================

  for (genvar s = 0; s < 2 * GRAPHS; s++) begin : g_stream
    logic                in_pass;
    logic [VERTEX_W-1:0] last_addr;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        in_pass <= 1'b0;
      end else if (defect_valid[s] && defect_ready[s]) begin
        in_pass   <= !defect_last[s];
        last_addr <= defect_vertex[s].addr;
      end
    end

    defect_stable :
    assert property (defect_valid[s] && !defect_ready[s] |=> defect_valid[s] && $stable(
        defect_vertex[s]
    ) && $stable(
        defect_empty[s]
    ) && $stable(
        defect_last[s]
    ) && $stable(
        defect_geometry[s]
    ))
    else $error("defect beat changed while stalled");

    defect_ascending :
    assert property (defect_valid[s] && in_pass |-> defect_vertex[s].addr > last_addr)
    else $error("defect addresses not ascending");

    empty_alone :
    assert property (defect_valid[s] && defect_empty[s] |-> defect_last[s] && !in_pass)
    else $error("empty beat inside a pass");

    defect_in_window :
    assert property (defect_valid[s] && !defect_empty[s] |->
        defect_vertex[s].layer < defect_geometry[s].layers)
    else $error("defect outside the window");

    done_in_decode :
    assert property (defect_done[s] |-> graph_busy[s%GRAPHS])
    else $error("engine done outside a decode");
  end

  for (genvar g = 0; g < GRAPHS; g++) begin : g_graph
    carry_in_decode :
    assert property (carry_valid[g] |-> graph_busy[g])
    else $error("carry outside a decode");

    layer_fifo_room :
    assert property (layer_push[g] |-> layer_push_ready[g])
    else $error("layer FIFO overflow");

    out_fifo_room :
    assert property (out_push[g] |-> out_push_ready[g])
    else $error("defect FIFO overflow");
  end

endmodule

bind cq_window cq_window_check u_window_check (
    .clk(clk),
    .rst_n(rst_n),
    .desc_valid(desc_if.valid),
    .desc_ready(desc_if.ready),
    .desc(desc_if.desc),
    .free(desc_if.free),
    .alloc(alloc),
    .room(room),
    .tail(tail),
    .alloc_count(alloc_count),
    .loaded_count(loaded_count),
    .head(head),
    .scan_base(scan_base),
    .scan_span(scan_span),
    .formed_layers(formed_geometry.layers),
    .form(form),
    .form_epoch(form && form_epoch),
    .scan_index(scan_index),
    .load_accept(u_load.accept),
    .hole_alloc(u_load.hole_alloc),
    .hole_left(u_load.hole_left),
    .write_x(write_x),
    .write_z(write_z),
    .write_slice(write_slice),
    .push(push),
    .push_slot(u_queue.push_slot),
    .push_geometry(formed_geometry),
    .queued_commit(queued_commit),
    .release_window(release_window),
    .release_slot(u_queue.oldest),
    .release_commit(release_commit),
    .dispatch(dispatch),
    .dispatch_slot(u_queue.dispatch_slot),
    .dispatch_geometry(dispatch_geometry),
    .dispatch_first(dispatch_first),
    .graph_finish(graph_finish),
    .graph_busy(graph_busy),
    .graph_layers({geometry[1].layers, geometry[0].layers}),
    .pool_read(desc_if.read_enable),
    .pool_copying(u_load.state == u_load.LOAD_COPY),
    .ring_read(ring_read),
    .ring_read_slice(ring_read_slice),
    .ring_read_layer({g_graph[1].u_stream.read_layer_q, g_graph[0].u_stream.read_layer_q}),
    .commit_start(commit_start),
    .commit_slot(u_queue.commit_slot),
    .commit_layers(commit_layers),
    .commit_valid(commit_if.valid),
    .commit_ready(commit_if.ready),
    .commit_round(commit_if.round),
    .commit_last(commit_if.last),
    .defect_valid({peel_z_if.valid, peel_x_if.valid, grow_z_if.valid, grow_x_if.valid}),
    .defect_ready({peel_z_if.ready, peel_x_if.ready, grow_z_if.ready, grow_x_if.ready}),
    .defect_vertex({peel_z_if.vertex, peel_x_if.vertex, grow_z_if.vertex, grow_x_if.vertex}),
    .defect_geometry({
      peel_z_if.geometry, peel_x_if.geometry, grow_z_if.geometry, grow_x_if.geometry
    }),
    .defect_empty({peel_z_if.empty, peel_x_if.empty, grow_z_if.empty, grow_x_if.empty}),
    .defect_last({peel_z_if.last, peel_x_if.last, grow_z_if.last, grow_x_if.last}),
    .defect_done({peel_z_if.done, peel_x_if.done, grow_z_if.done, grow_x_if.done}),
    .carry_valid({carry_z_if.valid, carry_x_if.valid}),
    .layer_push({g_graph[1].u_stream.layer_push, g_graph[0].u_stream.layer_push}),
    .layer_push_ready({g_graph[1].u_stream.layer_push_ready, g_graph[0].u_stream.layer_push_ready}),
    .out_push({g_graph[1].u_stream.out_push, g_graph[0].u_stream.out_push}),
    .out_push_ready({g_graph[1].u_stream.out_push_ready, g_graph[0].u_stream.out_push_ready})
);
