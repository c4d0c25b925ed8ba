// =============================================================================
// cq_window_queue.sv  Window queue, per-graph dispatch and commit order
// =============================================================================

module cq_window_queue
  import cq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // formed windows
    output logic                       entry_free,
    output logic         [ RING_W-1:0] queued_commit,
    input  logic                       push,
    input  cq_geometry_t               push_geometry,
    input  logic         [STAMP_W-1:0] push_stamp,
    input  logic         [ RING_W-1:0] push_first,

    // dispatch and finish, per graph
    input  logic         [GRAPHS-1:0]             graph_idle,
    input  logic         [GRAPHS-1:0]             graph_finish,
    output logic         [GRAPHS-1:0]             dispatch,
    output cq_geometry_t [GRAPHS-1:0]             dispatch_geometry,
    output logic         [GRAPHS-1:0][RING_W-1:0] dispatch_first,
    output logic         [GRAPHS-1:0]             graph_commit_sent,
    output logic         [GRAPHS-1:0][RING_W-1:0] graph_offset,

    // release of the oldest entry
    output logic               release_window,
    output logic [LAYER_W-1:0] release_commit,

    // commit rounds
    output logic               commit_start,
    output logic               commit_busy,
    output logic [ RING_W-1:0] commit_first,
    output logic [LAYER_W-1:0] commit_layers,
    output logic               commit_closure,
    output logic [STAMP_W-1:0] commit_stamp,
    input  logic               commit_done
);

  // ===========================================================================
  // Entries
  // ===========================================================================

  // Entries are counted from the oldest. Each graph keeps how many live
  // entries it has taken and finished, and the queue how many have sent
  // their commit rounds. A release lowers every count in the cycle it frees
  // the oldest slot, so no count can point at a slot that is pushed again.
  cq_geometry_t [WINDOW_ENTRIES-1:0]                     entry_geometry;
  logic         [WINDOW_ENTRIES-1:0][       STAMP_W-1:0] entry_stamp;
  logic         [WINDOW_ENTRIES-1:0][        RING_W-1:0] entry_first;

  logic         [ WINDOW_SLOT_W-1:0]                     oldest;
  logic         [WINDOW_COUNT_W-1:0]                     live;
  logic         [        GRAPHS-1:0][WINDOW_COUNT_W-1:0] taken;
  logic         [        GRAPHS-1:0][WINDOW_COUNT_W-1:0] finished;
  logic         [WINDOW_COUNT_W-1:0]                     sent;

  logic         [ WINDOW_SLOT_W-1:0]                     push_slot;
  logic         [ WINDOW_SLOT_W-1:0]                     commit_slot;
  logic         [        GRAPHS-1:0][ WINDOW_SLOT_W-1:0] dispatch_slot;
  logic         [WINDOW_ENTRIES-1:0][ WINDOW_SLOT_W-1:0] position_slot;
  logic         [  WINDOW_ENTRIES:0][        RING_W-1:0] offset_before;

  function automatic logic [WINDOW_SLOT_W-1:0] slot_at(input logic [WINDOW_SLOT_W-1:0] base,
                                                       input logic [WINDOW_COUNT_W-1:0] position);
    int sum;
    sum = int'(base) + int'(position);
    if (sum >= WINDOW_ENTRIES) sum -= WINDOW_ENTRIES;
    return WINDOW_SLOT_W'(sum);
  endfunction

  assign push_slot        = slot_at(oldest, live);
  assign commit_slot      = slot_at(oldest, sent);
  assign entry_free       = (live != WINDOW_COUNT_W'(WINDOW_ENTRIES));

  // Commit layers of the entries older than each position
  assign offset_before[0] = '0;

  for (genvar p = 0; p < WINDOW_ENTRIES; p++) begin : g_offset
    assign position_slot[p] = slot_at(oldest, WINDOW_COUNT_W'(p));
    assign offset_before[p+1] = offset_before[p] +
        RING_W'(entry_geometry[position_slot[p]].commit_layers);
  end

  assign queued_commit = offset_before[live];

  // ===========================================================================
  // Dispatch and release
  // ===========================================================================

  // Each graph takes the entries in order, so it can run as many entries
  // ahead of the other graph as the queue holds beyond the oldest
  for (genvar g = 0; g < GRAPHS; g++) begin : g_graph
    assign dispatch_slot[g]     = slot_at(oldest, taken[g]);
    assign dispatch[g]          = graph_idle[g] && (taken[g] != live);
    assign dispatch_geometry[g] = entry_geometry[dispatch_slot[g]];
    assign dispatch_first[g]    = entry_first[dispatch_slot[g]];
    assign graph_commit_sent[g] = (sent >= taken[g]);

    // The offset and the loaded count of cq_window both drop on the clock
    // edge of a release, so the stream gate never sees one without the other
    assign graph_offset[g]      = (taken[g] == '0) ? '0 : offset_before[taken[g]-1'b1];
  end

  assign release_window = (finished[GRAPH_X] != '0) && (finished[GRAPH_Z] != '0) && (sent != '0);
  assign release_commit = entry_geometry[oldest].commit_layers;

  // ===========================================================================
  // Commit order
  // ===========================================================================

  // The first dispatch of an entry starts its commit rounds, once the rounds
  // of every older entry are sent
  assign commit_start   = !commit_busy && ((taken[GRAPH_X] > sent) || (taken[GRAPH_Z] > sent));

  assign commit_first   = entry_first[commit_slot];
  assign commit_layers  = entry_geometry[commit_slot].commit_layers;
  assign commit_closure = entry_geometry[commit_slot].closure;
  assign commit_stamp   = entry_stamp[commit_slot];

  // ===========================================================================
  // Entry state
  // ===========================================================================

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      oldest      <= '0;
      live        <= '0;
      taken       <= '0;
      finished    <= '0;
      sent        <= '0;
      commit_busy <= 1'b0;
    end else begin
      if (release_window) oldest <= slot_at(oldest, WINDOW_COUNT_W'(1));
      live <= live + WINDOW_COUNT_W'(push) - WINDOW_COUNT_W'(release_window);

      for (int g = 0; g < GRAPHS; g++) begin
        taken[g] <= taken[g] + WINDOW_COUNT_W'(dispatch[g]) - WINDOW_COUNT_W'(release_window);
        finished[g] <= finished[g] + WINDOW_COUNT_W'(graph_finish[g]) -
            WINDOW_COUNT_W'(release_window);
      end

      sent <= sent + WINDOW_COUNT_W'(commit_done) - WINDOW_COUNT_W'(release_window);
      if (commit_start) commit_busy <= 1'b1;
      else if (commit_done) commit_busy <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (push) begin
      entry_geometry[push_slot] <= push_geometry;
      entry_stamp[push_slot]    <= push_stamp;
      entry_first[push_slot]    <= push_first;
    end
  end

endmodule
