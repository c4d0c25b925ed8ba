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

  // Two entries, so every index below is one bit and the other entry is its
  // complement
  localparam int Entries = 2;

  logic         [Entries-1:0]              entry_valid;
  cq_geometry_t [Entries-1:0]              entry_geometry;
  logic         [Entries-1:0][STAMP_W-1:0] entry_stamp;
  logic         [Entries-1:0][ RING_W-1:0] entry_first;
  logic         [Entries-1:0][ GRAPHS-1:0] entry_dispatched;
  logic         [Entries-1:0][ GRAPHS-1:0] entry_finished;
  logic         [Entries-1:0]              entry_commit_started;
  logic         [Entries-1:0]              entry_commit_sent;

  logic                                    oldest;
  logic                                    push_index;
  logic                                    commit_entry;
  logic         [ GRAPHS-1:0]              graph_next;
  logic         [ GRAPHS-1:0]              graph_entry;
  logic         [ RING_W-1:0]              oldest_commit;
  logic         [ RING_W-1:0]              newest_commit;

  assign push_index = oldest ^ entry_valid[oldest];
  assign entry_free = !(entry_valid[0] && entry_valid[1]);
  assign oldest_commit = entry_valid[oldest] ? RING_W'(entry_geometry[oldest].commit_layers) : '0;
  assign newest_commit = entry_valid[!oldest] ? RING_W'(entry_geometry[!oldest].commit_layers) : '0;
  assign queued_commit = oldest_commit + newest_commit;

  // ===========================================================================
  // Dispatch and release
  // ===========================================================================

  // Each graph takes the entries in order, so it can run one entry ahead of
  // the other graph but never two
  for (genvar g = 0; g < GRAPHS; g++) begin : g_graph
    assign dispatch[g] = graph_idle[g] && entry_valid[graph_next[g]] &&
        !entry_dispatched[graph_next[g]][g];
    assign dispatch_geometry[g] = entry_geometry[graph_next[g]];
    assign dispatch_first[g] = entry_first[graph_next[g]];
    assign graph_commit_sent[g] = entry_commit_sent[graph_entry[g]];
    assign graph_offset[g] = (graph_entry[g] != oldest) ? oldest_commit : '0;
  end

  assign release_window = entry_valid[oldest] && (entry_finished[oldest] == '1);
  assign release_commit = entry_geometry[oldest].commit_layers;

  // ===========================================================================
  // Commit order
  // ===========================================================================

  // The first dispatch of an entry starts its commit rounds, and the rounds
  // of the older entry go first
  assign commit_start = !commit_busy && entry_valid[commit_entry] &&
      (entry_dispatched[commit_entry] != '0) && !entry_commit_started[commit_entry];

  assign commit_first = entry_first[commit_entry];
  assign commit_layers = entry_geometry[commit_entry].commit_layers;
  assign commit_closure = entry_geometry[commit_entry].closure;
  assign commit_stamp = entry_stamp[commit_entry];

  // ===========================================================================
  // Entry state
  // ===========================================================================

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      entry_valid          <= '0;
      entry_dispatched     <= '0;
      entry_finished       <= '0;
      entry_commit_started <= '0;
      entry_commit_sent    <= '0;
      oldest               <= 1'b0;
      commit_entry         <= 1'b0;
      commit_busy          <= 1'b0;
      graph_next           <= '0;
      graph_entry          <= '0;
    end else begin
      if (push) begin
        entry_valid[push_index]          <= 1'b1;
        entry_dispatched[push_index]     <= '0;
        entry_finished[push_index]       <= '0;
        entry_commit_started[push_index] <= 1'b0;
        entry_commit_sent[push_index]    <= 1'b0;
      end

      if (release_window) begin
        entry_valid[oldest] <= 1'b0;
        oldest              <= !oldest;
      end

      for (int g = 0; g < GRAPHS; g++) begin
        if (dispatch[g]) begin
          entry_dispatched[graph_next[g]][g] <= 1'b1;
          graph_entry[g]                     <= graph_next[g];
          graph_next[g]                      <= !graph_next[g];
        end
        if (graph_finish[g]) entry_finished[graph_entry[g]][g] <= 1'b1;
      end

      if (commit_start) begin
        entry_commit_started[commit_entry] <= 1'b1;
        commit_busy                        <= 1'b1;
      end else if (commit_done) begin
        entry_commit_sent[commit_entry] <= 1'b1;
        commit_entry                    <= !commit_entry;
        commit_busy                     <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (push) begin
      entry_geometry[push_index] <= push_geometry;
      entry_stamp[push_index]    <= push_stamp;
      entry_first[push_index]    <= push_first;
    end
  end

endmodule
