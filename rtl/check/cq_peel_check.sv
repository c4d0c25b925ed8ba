// =============================================================================
// cq_peel_check.sv  Assertions for cq_peel
// =============================================================================

module cq_peel_check
  import cq_pkg::*;
(
    input logic       clk,
    input logic       rst_n,
    input logic [2:0] state,

    // defect stream
    input logic       defect_valid,
    input logic       defect_ready,
    input cq_vertex_t defect_vertex,
    input logic       defect_last,
    input logic       defect_empty,
    input logic       done,
    input logic       decode_begin,

    // root table port
    input logic       find_valid,
    input logic       find_ready,
    input cq_vertex_t find_vertex,
    input logic       find_rsp_valid,
    input logic       request_pop_valid,
    input logic       root_push_valid,
    input logic       root_push_ready,

    // corrections and carries
    input logic               correction_valid,
    input logic               correction_ready,
    input logic [LAYER_W-1:0] correction_layer,
    input logic [  ROW_W-1:0] correction_row,
    input logic [  COL_W-1:0] correction_col,
    input logic [LAYER_W-1:0] final_layers,
    input logic               correction_done,
    input logic               carry_valid,
    input logic               carry_ready,
    input logic [  POS_W-1:0] carry_pos,
    input logic [LAYER_W-1:0] commit_layers,

    // release count and queued toggles
    input logic               marker_push,
    input logic [LAYER_W-1:0] marker_layer,
    input logic               toggle_push,
    input logic [LAYER_W-1:0] toggle_push_layer,
    input logic [LAYER_W-1:0] reach,

    // head of the check queue
    input logic               head_pop,
    input logic               head_empty,
    input logic [LAYER_W-1:0] head_layer,

    // clusters
    input logic start_valid,
    input logic start_parity,
    input logic start_boundary,
    input logic start_anchor,
    input logic root_unpaired,

    // tree internals
    input logic expand_push_valid,
    input logic expand_push_ready,
    input logic append_push_valid,
    input logic append_push_ready,
    input logic wait_push_valid,
    input logic wait_push_ready,
    input logic complete_push_valid,
    input logic complete_push_ready,
    input logic item_push,
    input logic item_push_ready,
    input logic graph_due,
    input logic graph_rsp_valid,
    input logic scrub_enable,
    input logic tree_start,
    input logic tree_append,
    input logic tree_busy,

    // support-table lookups
    input logic                               lookup_valid,
    input logic                               lookup_ready,
    input logic                               lookup_accept,
    input logic [LOCAL_EDGES-1:0]             lookup_present,
    input logic [LOCAL_EDGES-1:0][EDGE_W-1:0] lookup_addr,
    input logic                               lookup_rsp_valid,

    // slots
    input logic [ PEEL_TREES-1:0] slot_busy,
    input logic [PEEL_SLOT_W-1:0] start_slot,
    input logic                   retire_valid,
    input logic [PEEL_SLOT_W-1:0] retire_slot,
    input logic                   built_valid,
    input logic [PEEL_SLOT_W-1:0] built_slot,
    input logic [     SIZE_W-1:0] built_size,
    input logic [     SIZE_W-1:0] start_size,
    input logic                   append_valid,
    input logic [PEEL_SLOT_W-1:0] append_slot,
    input logic [ PEEL_TREES-1:0] building,
    input logic                   queue_push_ready,
    input logic                   defect_push_ready,
    input logic                   start_claimed,
    input logic [   VERTEX_W-1:0] start_cluster
);

  // Encoding of cq_peel's decode state
  localparam logic [2:0] StateIdle = 3'd0;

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

  find_stable :
  assert property (find_valid && !find_ready |=> find_valid && $stable(find_vertex))
  else $error("find request changed while stalled");

  response_expected :
  assert property (find_rsp_valid |-> request_pop_valid)
  else $error("find response without a request");

  correction_stable :
  assert property (correction_valid && !correction_ready |=> correction_valid && $stable(
      correction_layer
  ) && $stable(
      correction_row
  ) && $stable(
      correction_col
  ))
  else $error("frame toggle changed while stalled");

  carry_stable :
  assert property (carry_valid && !carry_ready |=> carry_valid && $stable(carry_pos))
  else $error("carry changed while stalled");

  // Graph queries are answered after their fixed latency
  graph_answered :
  assert property (graph_due |-> graph_rsp_valid)
  else $error("graph query not answered in GRAPH_LATENCY cycles");

  // ===========================================================================
  // Queues
  // ===========================================================================

  root_no_overflow :
  assert property (root_push_valid |-> root_push_ready)
  else $error("root FIFO overflow");

  expand_no_overflow :
  assert property (expand_push_valid |-> expand_push_ready)
  else $error("expansion FIFO overflow");

  append_no_overflow :
  assert property (append_push_valid |-> append_push_ready)
  else $error("append FIFO overflow");

  complete_no_overflow :
  assert property (complete_push_valid |-> complete_push_ready)
  else $error("defect-bit FIFO overflow");

  wait_no_overflow :
  assert property (wait_push_valid |-> wait_push_ready)
  else $error("find wait FIFO overflow");

  item_no_overflow :
  assert property (item_push |-> item_push_ready)
  else $error("tree output FIFO overflow");

  // ===========================================================================
  // Clusters
  // ===========================================================================

  cluster_even_or_boundary :
  assert property (start_valid |-> !start_parity || start_boundary)
  else $error("odd cluster without a boundary handed to peeling");

  anchor_present :
  assert property (start_valid && start_boundary |-> start_anchor)
  else $error("boundary cluster without an anchor");

  root_paired :
  assert property (!root_unpaired)
  else $error("tree root left odd without an anchor edge");

  scrub_alone :
  assert property (scrub_enable |-> !tree_start && !tree_append)
  else $error("visited scrub met a tree write");

  // ===========================================================================
  // Support-table lookups
  // ===========================================================================

  localparam int LookupCountWidth = $clog2(EDGE_LOOKUP_DEPTH + 2);

  logic [LookupCountWidth-1:0] lookups_outstanding;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lookups_outstanding <= '0;
    end else begin
      lookups_outstanding <= lookups_outstanding + LookupCountWidth'(lookup_accept)
          - LookupCountWidth'(lookup_rsp_valid);
    end
  end

  lookup_stable :
  assert property (lookup_valid && !lookup_ready |=> lookup_valid && $stable(
      lookup_present
  ) && $stable(
      lookup_addr
  ))
  else $error("edge lookup changed while stalled");

  lookup_response_expected :
  assert property (lookup_rsp_valid |-> lookups_outstanding != '0)
  else $error("edge lookup response without a request");

  lookup_depth :
  assert property (lookups_outstanding <= LookupCountWidth'(EDGE_LOOKUP_DEPTH))
  else $error("more than EDGE_LOOKUP_DEPTH edge lookups outstanding");

  lookup_idle_at_done :
  assert property (done |-> lookups_outstanding == '0 && !lookup_valid)
  else $error("edge lookup still open at done");

  // ===========================================================================
  // Trees in flight
  // ===========================================================================

  logic [VERTEX_MAX-1:0] started;
  logic [    SIZE_W-1:0] tree_size    [PEEL_TREES];
  logic [    SIZE_W-1:0] tree_vertices[PEEL_TREES];

  always_ff @(posedge clk) begin
    if (!rst_n || decode_begin) begin
      started <= '0;
    end else if (start_valid) begin
      started[start_cluster] <= 1'b1;
    end
  end

  // Root table size and vertex count of every tree, kept here because the
  // tree ends on its own search
  always_ff @(posedge clk) begin
    if (start_valid) begin
      tree_size[start_slot]     <= start_size;
      tree_vertices[start_slot] <= SIZE_W'(1);
    end else if (append_valid) begin
      tree_vertices[append_slot] <= tree_vertices[append_slot] + 1'b1;
    end
  end

  peeled_once :
  assert property (start_valid |-> !started[start_cluster] && !start_claimed)
  else $error("cluster started twice in one decode");

  start_free_slot :
  assert property (start_valid |-> !slot_busy[start_slot])
  else $error("tree started in a busy slot");

  retire_busy_slot :
  assert property (retire_valid |-> slot_busy[retire_slot] && !building[retire_slot])
  else $error("retired slot was not peeling");

  built_busy_slot :
  assert property (built_valid |-> slot_busy[built_slot] && building[built_slot])
  else $error("finished tree in a slot that was not building");

  append_within_size :
  assert property (append_valid |-> building[append_slot]
      && tree_vertices[append_slot] < tree_size[append_slot])
  else $error("tree grew past the size of its cluster");

  tree_size_matches :
  assert property (built_valid |-> built_size == tree_size[built_slot]
      && built_size == tree_vertices[built_slot])
  else $error("finished tree does not hold the root table size of its cluster");

  reverse_no_overflow :
  assert property (built_valid |-> queue_push_ready)
  else $error("finished-tree queue overflow");

  defect_no_overflow :
  assert property (defect_valid && defect_ready |-> defect_push_ready)
  else $error("defect FIFO overflow");

  trees_idle_at_done :
  assert property (done |-> slot_busy == '0 && !tree_busy)
  else $error("tree still in flight at done");

  // ===========================================================================
  // Release and done
  // ===========================================================================

  logic decode_open;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      decode_open <= 1'b0;
    end else if (decode_begin) begin
      decode_open <= 1'b1;
    end else if (done) begin
      decode_open <= 1'b0;
    end
  end

  done_once :
  assert property (done |-> decode_open && !decode_begin)
  else $error("done outside a decode or twice");

  done_pulse :
  assert property (done |=> !done)
  else $error("done longer than one cycle");

  done_together :
  assert property (done == correction_done)
  else $error("the done pulses of the two ports differ");

  done_after_output :
  assert property (done |-> !correction_valid && !carry_valid && final_layers == commit_layers)
  else $error("done before every toggle and carry was taken");

  final_cleared :
  assert property (done |=> final_layers == '0)
  else $error("final_layers not cleared after done");

  final_rises :
  assert property (!done && !$past(
      done
  ) && state != StateIdle |-> final_layers >= $past(
      final_layers
  ))
  else $error("final_layers fell during a decode");

  final_in_range :
  assert property (final_layers <= commit_layers)
  else $error("final_layers above the commit layers");

  toggle_not_final :
  assert property (correction_valid |-> correction_layer >= final_layers
      && correction_layer < commit_layers)
  else $error("toggle of a final or uncommitted layer");

  // A marker pushed in the same cycle as a toggle is queued ahead of it
  logic [LAYER_W-1:0] released;
  logic [LAYER_W-1:0] released_now;

  always_ff @(posedge clk) begin
    if (!rst_n || decode_begin) begin
      released <= '0;
    end else if (marker_push) begin
      released <= marker_layer;
    end
  end

  assign released_now = marker_push ? marker_layer : released;

  toggle_after_release :
  assert property (toggle_push |-> toggle_push_layer >= released_now)
  else $error("toggle queued in a layer that the count has passed");

  // ===========================================================================
  // Release against pending checks
  // ===========================================================================

  // A beat is pending from its handshake until it leaves the check queue. The
  // cluster of a pending defect reaches no lower than the layer of the last
  // completed check less R', because defects arrive in layer order.
  localparam int PendingWidth = 6;

  logic [PendingWidth-1:0] checks_pending;
  logic [     LAYER_W-1:0] checked_floor;
  logic [     LAYER_W-1:0] pending_bound;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      checks_pending <= '0;
    end else begin
      checks_pending <= checks_pending + PendingWidth'(defect_valid && defect_ready)
          - PendingWidth'(head_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || decode_begin) begin
      checked_floor <= '0;
    end else if (head_pop && !head_empty) begin
      checked_floor <= head_layer;
    end
  end

  assign pending_bound = (checked_floor > reach) ? checked_floor - reach : '0;

  check_pop_expected :
  assert property (head_pop |-> checks_pending != '0)
  else $error("check left the queue without a beat");

  checks_idle_at_done :
  assert property (done |-> checks_pending == '0)
  else $error("check still pending at done");

  release_within_pending :
  assert property (marker_push && (checks_pending != '0) |-> marker_layer <= pending_bound)
  else $error("release passed a layer that a pending check can still reach");

endmodule

bind cq_peel cq_peel_check u_peel_check (
    .clk                (clk),
    .rst_n              (rst_n),
    .state              (state),
    .defect_valid       (defect_if.valid),
    .defect_ready       (defect_if.ready),
    .defect_vertex      (defect_if.vertex),
    .defect_last        (defect_if.last),
    .defect_empty       (defect_if.empty),
    .done               (defect_if.done),
    .decode_begin       (decode_begin),
    .find_valid         (uf_if.peel_valid),
    .find_ready         (uf_if.peel_ready),
    .find_vertex        (uf_if.peel_vertex),
    .find_rsp_valid     (uf_if.peel_rsp_valid),
    .request_pop_valid  (request_pop_valid),
    .root_push_valid    (root_push_valid),
    .root_push_ready    (root_push_ready),
    .correction_valid   (correction_if.valid),
    .correction_ready   (correction_if.ready),
    .correction_layer   (correction_if.layer),
    .correction_row     (correction_if.qubit_row),
    .correction_col     (correction_if.qubit_col),
    .final_layers       (correction_if.final_layers),
    .correction_done    (correction_if.done),
    .carry_valid        (carry_if.valid),
    .carry_ready        (carry_if.ready),
    .carry_pos          (carry_if.pos),
    .commit_layers      (commit_layers),
    .marker_push        (u_release.marker_push),
    .marker_layer       (u_release.final_pending),
    .toggle_push        (u_reverse.item_push && !u_reverse.item_next.carry),
    .toggle_push_layer  (u_reverse.item_next.layer),
    .reach              (edge_if.reach),
    .head_pop           (head_pop),
    .head_empty         (head_empty),
    .head_layer         (head_layer),
    .start_valid        (start_valid),
    .start_parity       (head_root.parity),
    .start_boundary     (head_root.boundary),
    .start_anchor       (head_root.anchor.valid),
    .root_unpaired      (root_unpaired),
    .expand_push_valid  (u_tree.expand_push_valid),
    .expand_push_ready  (u_tree.expand_push_ready),
    .append_push_valid  (u_tree.append_push_valid),
    .append_push_ready  (u_tree.append_push_ready),
    .wait_push_valid    (tree_find_valid && tree_find_ready),
    .wait_push_ready    (u_tree.wait_push_ready),
    .complete_push_valid(tree_find_rsp_valid),
    .complete_push_ready(u_tree.complete_push_ready),
    .item_push          (u_reverse.item_push),
    .item_push_ready    (u_reverse.output_push_ready),
    .graph_due          (u_tree.expand_stages_q[5] || u_reverse.query_q[5]),
    .graph_rsp_valid    (graph_if.peel_rsp_valid),
    .scrub_enable       (scrub_enable),
    .tree_start         (start_valid),
    .tree_append        (u_tree.append),
    .tree_busy          (tree_busy || reverse_busy),
    .lookup_valid       (edge_if.req_valid),
    .lookup_ready       (edge_if.req_ready),
    .lookup_accept      (lookup_accept),
    .lookup_present     (edge_if.req_present),
    .lookup_addr        (edge_if.req_addr),
    .lookup_rsp_valid   (edge_if.rsp_valid),
    .slot_busy          (slot_busy),
    .start_slot         (start_slot),
    .retire_valid       (retire_valid),
    .retire_slot        (retire_slot),
    .built_valid        (built_valid),
    .built_slot         (built_slot),
    .built_size         (built_size),
    .start_size         (head_root.size),
    .append_valid       (u_tree.append),
    .append_slot        (u_tree.append_slot),
    .building           (u_tree.building),
    .queue_push_ready   (u_reverse.queue_push_ready),
    .defect_push_ready  (defect_push_ready),
    .start_claimed      (u_schedule.head_claimed),
    .start_cluster      (u_schedule.start_cluster)
);
