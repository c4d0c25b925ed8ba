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

    // clusters
    input logic start_valid,
    input logic start_parity,
    input logic start_boundary,
    input logic start_anchor,
    input logic root_unpaired,

    // tree internals
    input logic expand_push_valid,
    input logic expand_push_ready,
    input logic tree_find_push_valid,
    input logic tree_find_push_ready,
    input logic item_push,
    input logic item_push_ready,
    input logic token_due,
    input logic lookup_rsp_valid,
    input logic graph_due,
    input logic graph_rsp_valid,
    input logic scrub_enable,
    input logic tree_start,
    input logic tree_append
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

  // Lookups and graph queries are answered after their fixed latencies
  lookup_answered :
  assert property (token_due |-> lookup_rsp_valid)
  else $error("edge lookup not answered in EDGE_LOOKUP_LATENCY cycles");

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

  find_no_overflow :
  assert property (tree_find_push_valid |-> tree_find_push_ready)
  else $error("tree find FIFO overflow");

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

endmodule

bind cq_peel cq_peel_check u_peel_check (
    .clk                 (clk),
    .rst_n               (rst_n),
    .state               (state),
    .defect_valid        (defect_if.valid),
    .defect_ready        (defect_if.ready),
    .defect_vertex       (defect_if.vertex),
    .defect_last         (defect_if.last),
    .defect_empty        (defect_if.empty),
    .done                (defect_if.done),
    .decode_begin        (decode_begin),
    .find_valid          (uf_if.peel_valid),
    .find_ready          (uf_if.peel_ready),
    .find_vertex         (uf_if.peel_vertex),
    .find_rsp_valid      (uf_if.peel_rsp_valid),
    .request_pop_valid   (request_pop_valid),
    .root_push_valid     (root_push_valid),
    .root_push_ready     (root_push_ready),
    .correction_valid    (correction_if.valid),
    .correction_ready    (correction_if.ready),
    .correction_layer    (correction_if.layer),
    .correction_row      (correction_if.qubit_row),
    .correction_col      (correction_if.qubit_col),
    .final_layers        (correction_if.final_layers),
    .correction_done     (correction_if.done),
    .carry_valid         (carry_if.valid),
    .carry_ready         (carry_if.ready),
    .carry_pos           (carry_if.pos),
    .commit_layers       (commit_layers),
    .start_valid         (start_valid),
    .start_parity        (root_head.parity),
    .start_boundary      (root_head.boundary),
    .start_anchor        (root_head.anchor.valid),
    .root_unpaired       (root_unpaired),
    .expand_push_valid   (u_tree.expand_push_valid),
    .expand_push_ready   (u_tree.expand_push_ready),
    .tree_find_push_valid(u_tree.find_push_valid),
    .tree_find_push_ready(u_tree.find_push_ready),
    .item_push           (u_tree.item_push),
    .item_push_ready     (u_tree.output_push_ready),
    .token_due           (u_tree.token3_q.valid),
    .lookup_rsp_valid    (edge_if.rsp_valid),
    .graph_due           (u_tree.graph_meta_valid_q[2]),
    .graph_rsp_valid     (graph_if.peel_rsp_valid),
    .scrub_enable        (scrub_enable),
    .tree_start          (start_valid),
    .tree_append         (u_tree.append)
);
