// =============================================================================
// cq_peel.sv  Cluster peeling and correction routing of one graph
// =============================================================================

// GRAPH is not used inside, because the decoding graph answers for its own
// type. It keeps the instance parameters equal to those of the other units.
/* verilator lint_off UNUSEDPARAM */
module cq_peel
  import cq_pkg::*;
#(
    parameter cq_graph_e GRAPH = GRAPH_X
) (
    input logic                 clk,
    input logic                 rst_n,
          cq_defect_if.engine   defect_if,
          cq_graph_if.peel      graph_if,
          cq_uf_if.peel         uf_if,
          cq_edge_if.peel       edge_if,
          cq_correction_if.peel correction_if,
          cq_carry_if.peel      carry_if
);
  /* verilator lint_on UNUSEDPARAM */

  // ===========================================================================
  // Local types and sizes
  // ===========================================================================

  localparam int DefectDepth = 4;
  localparam int RequestDepth = 8;
  localparam int RequestCountWidth = $clog2(RequestDepth + 1);
  localparam int QueueDepth = 4;

  typedef struct packed {
    cq_vertex_t vertex;
    logic       last;
    logic       empty;
  } defect_t;

  typedef struct packed {
    logic               marker;
    logic [LAYER_W-1:0] layer;
    logic [ROW_W-1:0]   row;
    logic [COL_W-1:0]   col;
  } correction_t;

  typedef enum logic [2:0] {
    ST_IDLE   = 3'd0,
    ST_START  = 3'd1,
    ST_RUN    = 3'd2,
    ST_FINISH = 3'd3,
    ST_DONE   = 3'd4
  } state_e;

  typedef enum logic [1:0] {
    SQ_HEAD  = 2'd0,
    SQ_CHECK = 2'd1,
    SQ_START = 2'd2,
    SQ_TREE  = 2'd3
  } sequence_e;

  state_e                                 state;
  sequence_e                              sequence_state;
  logic       [              LAYER_W-1:0] commit_layers;
  cq_top_e                                top;
  logic                                   closure;
  logic                                   stream_ended;
  logic                                   cluster_last;
  logic                                   done_q;
  logic       [              LAYER_W-1:0] final_layers_q;
  logic       [              LAYER_W-1:0] final_target;
  logic       [              LAYER_W-1:0] final_pending;

  // ===========================================================================
  // Tree wires
  // ===========================================================================

  logic                                   decode_begin;
  logic                                   lap_ok;
  logic                                   scrub_enable;
  logic                                   scrub_idle;
  logic                                   check_valid;
  logic                                   check_rsp_valid;
  logic                                   check_visited;
  logic                                   start_valid;
  cq_vertex_t                             start_root;
  logic                                   tree_busy;
  logic                                   tree_idle;
  logic                                   tree_building;
  logic                                   tree_reversing;
  logic                                   tree_find_valid;
  logic                                   tree_find_ready;
  cq_vertex_t                             tree_find_vertex;
  logic                                   tree_find_rsp_valid;
  logic                                   item_valid;
  logic                                   item_ready;
  logic                                   item_carry;
  logic       [              LAYER_W-1:0] item_layer;
  logic       [                ROW_W-1:0] item_row;
  logic       [                COL_W-1:0] item_col;
  logic       [                POS_W-1:0] item_pos;

  // Watched by the checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                   root_unpaired;
  logic                                   request_pop_valid;
  logic       [    RequestCountWidth-1:0] request_count;
  logic                                   root_push_ready;
  logic       [$clog2(DefectDepth+1)-1:0] defect_count;
  logic       [$clog2(DefectDepth+1)-1:0] root_count;
  logic       [ $clog2(QueueDepth+1)-1:0] correction_count;
  logic       [ $clog2(QueueDepth+1)-1:0] carry_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // ===========================================================================
  // Find port
  // ===========================================================================

  logic                                   find_valid_q;
  cq_vertex_t                             find_vertex_q;
  logic                                   find_free;
  logic                                   find_load;
  cq_vertex_t                             find_next;
  logic                                   beat_find;
  logic                                   request_push_ready;
  logic                                   request_pop_bfs;

  assign find_free       = !find_valid_q || uf_if.peel_ready;
  assign tree_find_ready = find_free && request_push_ready;

  // Tree finds go first, so a cluster never waits behind defects read ahead
  assign find_load       = (tree_find_valid && tree_find_ready) || beat_find;
  assign find_next       = tree_find_valid ? tree_find_vertex : defect_if.vertex;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      find_valid_q <= 1'b0;
    end else if (find_free) begin
      find_valid_q <= find_load;
    end
  end

  always_ff @(posedge clk) begin
    if (find_free && find_load) begin
      find_vertex_q <= find_next;
    end
  end

  assign uf_if.peel_valid  = find_valid_q;
  assign uf_if.peel_vertex = find_vertex_q;

  cq_fifo #(
      .WIDTH(1),
      .DEPTH(RequestDepth)
  ) u_request (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(find_load),
      .push_ready(request_push_ready),
      .push_data (tree_find_valid),
      .pop_valid (request_pop_valid),
      .pop_ready (uf_if.peel_rsp_valid),
      .pop_data  (request_pop_bfs),
      .count     (request_count)
  );

  assign tree_find_rsp_valid = uf_if.peel_rsp_valid && request_pop_bfs;

  // A find answers with the full response type, of which peeling needs only
  // the defect bit and the root
  /* verilator lint_off UNUSEDSIGNAL */
  logic find_rsp_unused;
  assign find_rsp_unused = ^{uf_if.peel_rsp.member, uf_if.peel_rsp.joined, uf_if.peel_rsp.active_delta};
  /* verilator lint_on UNUSEDSIGNAL */

  // ===========================================================================
  // Defect intake
  // ===========================================================================

  logic    defect_push_ready;
  logic    defect_pop_valid;
  logic    defect_pop_ready;
  defect_t defect_push_data;
  defect_t defect_head;
  logic    root_push_valid;
  logic    root_pop_valid;
  logic    root_pop_ready;

  // Size and parity of the root are read by the checker only
  /* verilator lint_off UNUSEDSIGNAL */
  cq_root_t root_head;
  /* verilator lint_on UNUSEDSIGNAL */
  logic    beat_take;

  // Every defect entry with a find has its root entry, so the root FIFO
  // cannot overflow when the defect FIFO has room.
  assign defect_if.ready = (state == ST_RUN) && !stream_ended && defect_push_ready
      && (defect_if.empty || (find_free && request_push_ready && !tree_find_valid));
  assign beat_take = defect_if.valid && defect_if.ready;
  assign beat_find = beat_take && !defect_if.empty;

  assign defect_push_data.vertex = defect_if.vertex;
  assign defect_push_data.last = defect_if.last;
  assign defect_push_data.empty = defect_if.empty;

  cq_fifo #(
      .WIDTH($bits(defect_t)),
      .DEPTH(DefectDepth)
  ) u_defect (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(beat_take),
      .push_ready(defect_push_ready),
      .push_data (defect_push_data),
      .pop_valid (defect_pop_valid),
      .pop_ready (defect_pop_ready),
      .pop_data  (defect_head),
      .count     (defect_count)
  );

  assign root_push_valid = uf_if.peel_rsp_valid && !request_pop_bfs;

  cq_fifo #(
      .WIDTH($bits(cq_root_t)),
      .DEPTH(DefectDepth)
  ) u_root (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(root_push_valid),
      .push_ready(root_push_ready),
      .push_data (uf_if.peel_rsp.root),
      .pop_valid (root_pop_valid),
      .pop_ready (root_pop_ready),
      .pop_data  (root_head),
      .count     (root_count)
  );

  // ===========================================================================
  // Cluster sequencing
  // ===========================================================================

  logic [ STEP_W-1:0] reach;
  logic [ STEP_W-1:0] defect_layer;
  logic [LAYER_W-1:0] final_candidate;
  logic               marker_allowed;
  logic               marker_push;
  logic               head_ready;
  logic               head_buffer;
  logic               skip;
  logic               correction_push_ready;

  // Layers below L - R are final once the cluster with lowest defect L starts
  assign reach        = edge_if.steps >> 1;
  assign defect_layer = STEP_W'(defect_head.vertex.layer);

  always_comb begin
    final_candidate = (defect_layer > reach) ? LAYER_W'(defect_layer - reach) : '0;
    if (final_candidate > commit_layers) final_candidate = commit_layers;
  end

  // Once a tree is built its visited marks are final, so the next defects
  // are checked while it is still being peeled. A new tree starts only when
  // the previous one has left the tree unit.
  assign head_ready = (state == ST_RUN) && (sequence_state == SQ_HEAD) && defect_pop_valid
      && (defect_head.empty || root_pop_valid) && !tree_building;
  assign head_buffer = (root_head.lowest_layer >= commit_layers);

  assign check_valid = head_ready && !defect_head.empty && !head_buffer;
  assign skip = (head_ready && (defect_head.empty || head_buffer))
      || ((sequence_state == SQ_CHECK) && check_rsp_valid && check_visited);
  assign start_valid = (sequence_state == SQ_START) && tree_idle;
  assign start_root = root_head.boundary ? root_head.anchor.vertex : defect_head.vertex;

  assign defect_pop_ready = skip || start_valid;
  assign root_pop_ready = defect_pop_ready && !defect_head.empty;

  // A raised count may be applied late, never early. Markers therefore wait
  // until no tree is peeling and every toggle before them is queued.
  assign marker_allowed = !tree_reversing && !item_valid;
  assign marker_push = ((state == ST_RUN) || (state == ST_FINISH)) && marker_allowed
      && (final_pending > final_target) && correction_push_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sequence_state <= SQ_HEAD;
      cluster_last   <= 1'b0;
    end else begin
      case (sequence_state)
        SQ_HEAD: begin
          if (check_valid) sequence_state <= SQ_CHECK;
        end

        SQ_CHECK: begin
          if (check_rsp_valid) sequence_state <= check_visited ? SQ_HEAD : SQ_START;
        end

        SQ_START: begin
          if (start_valid) begin
            cluster_last   <= defect_head.last;
            sequence_state <= SQ_TREE;
          end
        end

        SQ_TREE: begin
          if (!tree_building) sequence_state <= SQ_HEAD;
        end

        default: sequence_state <= SQ_HEAD;
      endcase
    end
  end

  // ===========================================================================
  // Decode control
  // ===========================================================================

  logic sequence_end;
  logic queues_empty;
  logic carry_pop_valid;
  logic correction_pop_valid;

  assign sequence_end = (skip && defect_head.last)
      || ((sequence_state == SQ_TREE) && !tree_building && cluster_last);
  assign queues_empty = !correction_pop_valid && !carry_pop_valid && !tree_busy;

  assign scrub_enable = (state == ST_IDLE) || ((state == ST_START) && !lap_ok);
  assign decode_begin = (state == ST_START) && lap_ok && scrub_idle;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state         <= ST_IDLE;
      commit_layers <= '0;
      top           <= TOP_CLOSED;
      closure       <= 1'b0;
      stream_ended  <= 1'b0;
      done_q        <= 1'b0;
      final_target  <= '0;
      final_pending <= '0;
    end else begin
      done_q <= 1'b0;
      if (beat_take && defect_if.last) stream_ended <= 1'b1;
      if (marker_push) final_target <= final_pending;
      if (head_ready && !defect_head.empty && (final_candidate > final_pending)) begin
        final_pending <= final_candidate;
      end

      case (state)
        ST_IDLE: begin
          if (defect_if.valid) begin
            commit_layers <= defect_if.geometry.commit_layers;
            top           <= defect_if.geometry.top;
            closure       <= defect_if.geometry.closure;
            state         <= ST_START;
          end
        end

        ST_START: begin
          if (decode_begin) begin
            stream_ended  <= 1'b0;
            final_target  <= '0;
            final_pending <= '0;
            state         <= ST_RUN;
          end
        end

        ST_RUN: begin
          if (sequence_end) begin
            final_pending <= commit_layers;
            state         <= ST_FINISH;
          end
        end

        ST_FINISH: begin
          if (queues_empty && (final_layers_q == commit_layers) && !marker_push) begin
            done_q <= 1'b1;
            state  <= ST_DONE;
          end
        end

        ST_DONE: begin
          state <= ST_IDLE;
        end

        default: state <= ST_IDLE;
      endcase
    end
  end

  assign defect_if.done     = done_q;
  assign correction_if.done = done_q;

  // ===========================================================================
  // Corrections, release and carries
  // ===========================================================================

  correction_t correction_push_data;
  correction_t correction_head;
  logic        correction_push_valid;
  logic        correction_pop_ready;
  logic        carry_push_ready;

  assign item_ready = item_carry ? carry_push_ready : correction_push_ready;

  // Release markers travel with the toggles, so a count rises only after every
  // toggle pushed before it has been taken by the frame.
  assign correction_push_valid = marker_push || (item_valid && !item_carry);
  always_comb begin
    correction_push_data = '0;
    if (marker_push) begin
      correction_push_data.marker = 1'b1;
      correction_push_data.layer  = final_pending;
    end else begin
      correction_push_data.layer = item_layer;
      correction_push_data.row   = item_row;
      correction_push_data.col   = item_col;
    end
  end

  cq_fifo #(
      .WIDTH($bits(correction_t)),
      .DEPTH(QueueDepth)
  ) u_correction (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(correction_push_valid),
      .push_ready(correction_push_ready),
      .push_data (correction_push_data),
      .pop_valid (correction_pop_valid),
      .pop_ready (correction_pop_ready),
      .pop_data  (correction_head),
      .count     (correction_count)
  );

  assign correction_pop_ready    = correction_pop_valid
      && (correction_head.marker || correction_if.ready);
  assign correction_if.valid = correction_pop_valid && !correction_head.marker;
  assign correction_if.layer = correction_head.layer;
  assign correction_if.qubit_row = correction_head.row;
  assign correction_if.qubit_col = correction_head.col;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      final_layers_q <= '0;
    end else if (state == ST_DONE) begin
      final_layers_q <= '0;
    end else if (correction_pop_valid && correction_head.marker) begin
      final_layers_q <= correction_head.layer;
    end
  end

  assign correction_if.final_layers = final_layers_q;

  cq_fifo #(
      .WIDTH(POS_W),
      .DEPTH(QueueDepth)
  ) u_carry (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(item_valid && item_carry),
      .push_ready(carry_push_ready),
      .push_data (item_pos),
      .pop_valid (carry_pop_valid),
      .pop_ready (carry_if.ready),
      .pop_data  (carry_if.pos),
      .count     (carry_count)
  );

  assign carry_if.valid = carry_pop_valid;

  // ===========================================================================
  // Tree
  // ===========================================================================

  cq_peel_tree u_tree (
      .clk               (clk),
      .rst_n             (rst_n),
      .decode_begin      (decode_begin),
      .lap_ok            (lap_ok),
      .scrub_enable      (scrub_enable),
      .scrub_idle        (scrub_idle),
      .commit_layers     (commit_layers),
      .top               (top),
      .closure           (closure),
      .check_valid       (check_valid),
      .check_addr        (root_head.root),
      .check_rsp_valid   (check_rsp_valid),
      .check_visited     (check_visited),
      .start_valid       (start_valid),
      .start_root        (start_root),
      .start_anchor      (root_head.boundary),
      .start_anchor_index(root_head.anchor.edge_index),
      .busy              (tree_busy),
      .idle              (tree_idle),
      .building          (tree_building),
      .reversing         (tree_reversing),
      .find_valid        (tree_find_valid),
      .find_ready        (tree_find_ready),
      .find_vertex       (tree_find_vertex),
      .find_rsp_valid    (tree_find_rsp_valid),
      .find_rsp_defect   (uf_if.peel_rsp.defect),
      .graph_valid       (graph_if.peel_valid),
      .graph_vertex      (graph_if.peel_vertex),
      .graph_rsp_valid   (graph_if.peel_rsp_valid),
      .graph_edges       (graph_if.peel_edges),
      .lookup_valid      (edge_if.req_valid),
      .lookup_addr       (edge_if.req_addr[0]),
      .lookup_rsp_valid  (edge_if.rsp_valid),
      .lookup_rsp_full   (edge_if.rsp_full[0]),
      .item_valid        (item_valid),
      .item_ready        (item_ready),
      .item_carry        (item_carry),
      .item_layer        (item_layer),
      .item_row          (item_row),
      .item_col          (item_col),
      .item_pos          (item_pos),
      .root_unpaired     (root_unpaired)
  );

  assign edge_if.req_present = 6'b000001;
  assign edge_if.req_addr[LOCAL_EDGES-1:1] = '0;

endmodule
