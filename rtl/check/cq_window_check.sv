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
    input logic                    dispatch,
    input logic                    decode_active,
    input logic                    release_window,
    input logic [     LAYER_W-1:0] decode_commit,

    // RAM requests, pool and ring
    input logic                            pool_read,
    input logic                            pool_copying,
    input logic [ GRAPHS-1:0]              ring_read,
    input logic [ GRAPHS-1:0][ RING_W-1:0] ring_read_slice,
    input logic [ GRAPHS-1:0][LAYER_W-1:0] ring_read_layer,
    input logic [LAYER_W-1:0]              decode_layers,

    // commit rounds
    input logic      commit_valid,
    input logic      commit_ready,
    input cq_round_t commit_round,
    input logic      commit_last,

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


  // Occupancy counted here from allocations and releases, because the
  // count register of the reduced build cannot hold more than RING_SLICES
  int occupancy;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      occupancy <= 0;
    end else begin
      occupancy <= occupancy + (alloc ? 1 : 0) - (release_window ? int'(decode_commit) : 0);
    end
  end

  ring_not_overfull :
  assert property (occupancy <= RING_SLICES && occupancy == int'(alloc_count))
  else $error("ring holds %0d slices, count %0d", occupancy, alloc_count);

  alloc_needs_room :
  assert property (alloc |-> room)
  else $error("slice allocated into a full ring");

  loaded_within_allocated :
  assert property (loaded_count <= alloc_count)
  else $error("more slices loaded than allocated");

  window_fits_ring :
  assert property (dispatch |-> formed_layers != '0 && formed_layers <= LAYER_W'(LAYER_MAX))
  else $error("window of %0d layers", formed_layers);

  window_size_set :
  assert property (dispatch |-> scan_span != '0)
  else $error("bank window size is zero");

  window_starts_at_head :
  assert property (dispatch |-> scan_base == head)
  else $error("window does not start at the ring head");

  dispatch_when_idle :
  assert property (dispatch |-> !decode_active)
  else $error("decode dispatched while another runs");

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
        decode_active && ring_read_layer[g] < decode_layers &&
        ring_read_slice[g] < RING_W'(RING_SLICES))
    else $error("ring read of layer %0d outside the window", ring_read_layer[g]);

    // Carries flip layer 0 on its read, so this also keeps a carry behind
    // the copy of its slice
    ring_read_loaded :
    assert property (ring_read[g] |-> RING_W'(ring_read_layer[g]) < loaded_count)
    else $error("ring read of layer %0d before its slice was loaded", ring_read_layer[g]);
  end

  // ===========================================================================
  // Commit rounds
  // ===========================================================================

  logic               commit_fire;
  logic [LAYER_W-1:0] commits_sent;
  logic               commit_seen;
  logic [ROUND_W-1:0] commit_last_round;

  assign commit_fire = commit_valid && commit_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      commits_sent <= '0;
      commit_seen  <= 1'b0;
    end else begin
      if (dispatch) commits_sent <= '0;
      else if (commit_fire) commits_sent <= commits_sent + 1'b1;
      if (commit_fire) begin
        commit_seen       <= 1'b1;
        commit_last_round <= commit_round.round;
      end
    end
  end

  commit_stable :
  assert property (commit_valid && !commit_ready |=> commit_valid && $stable(
      commit_round
  ) && $stable(
      commit_last
  ))
  else $error("commit round changed while stalled");

  commit_only_in_decode :
  assert property (commit_valid |-> decode_active)
  else $error("commit round outside a decode");

  one_commit_per_slice :
  assert property (release_window |-> commits_sent == decode_commit)
  else $error("%0d commits for %0d slices", commits_sent, decode_commit);

  commit_last_on_final :
  assert property (commit_fire |-> commit_last == (commits_sent + 1'b1 == decode_commit))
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
    assert property (defect_done[s] |-> decode_active)
    else $error("engine done outside a decode");
  end

  for (genvar g = 0; g < GRAPHS; g++) begin : g_graph
    carry_in_decode :
    assert property (carry_valid[g] |-> decode_active)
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
    .formed_layers(formed_layers),
    .form(form),
    .form_epoch(form && form_kind == WINDOW_EPOCH),
    .scan_index(scan_index),
    .load_accept(u_load.accept),
    .hole_alloc(u_load.hole_alloc),
    .hole_left(u_load.hole_left),
    .dispatch(dispatch),
    .decode_active(decode_active),
    .release_window(release_window),
    .decode_commit(decode_commit),
    .pool_read(desc_if.read_enable),
    .pool_copying(u_load.state == u_load.LOAD_COPY),
    .ring_read(ring_read),
    .ring_read_slice(ring_read_slice),
    .ring_read_layer({g_graph[1].u_stream.read_layer_q, g_graph[0].u_stream.read_layer_q}),
    .decode_layers(decode_geometry.layers),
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
