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

  localparam int DefectDepth = 8;
  localparam int DefectCountWidth = $clog2(DefectDepth + 1);
  localparam int RequestDepth = 8;
  localparam int RequestCountWidth = $clog2(RequestDepth + 1);
  localparam int Slots = PEEL_TREES;

  typedef logic [PEEL_SLOT_W-1:0] slot_t;

  typedef struct packed {
    cq_vertex_t vertex;
    logic       last;
    logic       empty;
  } defect_t;

  typedef enum logic [2:0] {
    ST_IDLE   = 3'd0,
    ST_START  = 3'd1,
    ST_RUN    = 3'd2,
    ST_FINISH = 3'd3,
    ST_DONE   = 3'd4
  } state_e;

  state_e                             state;
  logic       [          LAYER_W-1:0] commit_layers;
  cq_top_e                            top;
  logic                               closure;
  logic                               stream_ended;
  logic                               sequence_done;
  logic                               done_q;
  logic       [          LAYER_W-1:0] final_layers_q;

  // ===========================================================================
  // Unit wires
  // ===========================================================================

  logic                               decode_begin;
  logic                               lap_ok;
  logic                               scrub_enable;
  logic                               scrub_idle;
  logic                               check_valid;
  logic                               check_visited;
  logic                               start_valid;
  logic                               start_ready;
  slot_t                              start_slot;
  cq_vertex_t                         start_root;
  logic                               tree_busy;
  logic                               reverse_busy;
  logic                               built_valid;
  slot_t                              built_slot;
  logic       [         VERTEX_W-1:0] built_base;
  logic       [           SIZE_W-1:0] built_size;
  logic                               reverse_read;
  logic       [         VERTEX_W-1:0] reverse_index;
  cq_visit_t                          visit_data;
  logic                               reverse_query;
  logic                               retire_valid;
  slot_t                              retire_slot;
  logic                               tree_find_valid;
  logic                               tree_find_ready;
  cq_vertex_t                         tree_find_vertex;
  logic                               tree_find_rsp_valid;
  logic                               item_valid;
  logic                               item_ready;
  logic                               item_carry;
  logic       [          LAYER_W-1:0] item_layer;
  logic       [            ROW_W-1:0] item_row;
  logic       [            COL_W-1:0] item_col;
  logic       [            POS_W-1:0] item_pos;

  // Watched by the checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic                               root_unpaired;
  logic                               request_pop_valid;
  logic       [RequestCountWidth-1:0] request_count;
  logic                               root_push_ready;
  logic       [ DefectCountWidth-1:0] defect_count;
  logic       [ DefectCountWidth-1:0] root_count;
  logic                               lookup_accept;
  /* verilator lint_on UNUSEDSIGNAL */

  assign lookup_accept = edge_if.req_valid && edge_if.req_ready;

  // ===========================================================================
  // Find port
  // ===========================================================================

  logic       find_valid_q;
  cq_vertex_t find_vertex_q;
  logic       find_free;
  logic       find_load;
  cq_vertex_t find_next;
  logic       beat_find;
  logic       request_push_ready;
  logic       request_pop_bfs;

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
  assign find_rsp_unused = ^{uf_if.peel_rsp.member, uf_if.peel_rsp.joined, uf_if.peel_rsp.active_delta,
                             uf_if.peel_rsp.grow_active, uf_if.peel_rsp.root.low_defect, edge_if.steps};
  /* verilator lint_on UNUSEDSIGNAL */

  // ===========================================================================
  // Defect intake
  // ===========================================================================

  logic     defect_push_ready;
  logic     defect_pop_valid;
  logic     defect_pop_ready;
  defect_t  defect_push_data;
  defect_t  defect_head;
  logic     root_push_valid;
  logic     root_pop_valid;
  logic     root_pop_ready;
  cq_root_t root_head;
  logic     beat_take;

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
  // Handled check and cluster start
  // ===========================================================================

  logic     [  Slots-1:0]              slot_busy;
  logic     [  Slots-1:0][LAYER_W-1:0] slot_layer;
  logic                                head_pop;
  logic                                head_empty;
  logic                                head_last;
  logic     [LAYER_W-1:0]              head_layer;

  // The tree takes the anchor and size of the head root, and the checker its
  // parity
  /* verilator lint_off UNUSEDSIGNAL */
  cq_root_t                            head_root;
  /* verilator lint_on UNUSEDSIGNAL */

  cq_peel_schedule u_schedule (
      .clk          (clk),
      .rst_n        (rst_n),
      .run          (state == ST_RUN),
      .commit_layers(commit_layers),
      .defect_valid (defect_pop_valid),
      .defect_ready (defect_pop_ready),
      .defect_vertex(defect_head.vertex),
      .defect_last  (defect_head.last),
      .defect_empty (defect_head.empty),
      .root_valid   (root_pop_valid),
      .root_ready   (root_pop_ready),
      .root         (root_head),
      .check_valid  (check_valid),
      .check_visited(check_visited),
      .start_valid  (start_valid),
      .start_ready  (start_ready),
      .start_slot   (start_slot),
      .start_root   (start_root),
      .head_root    (head_root),
      .head_pop     (head_pop),
      .head_empty   (head_empty),
      .head_last    (head_last),
      .head_layer   (head_layer),
      .retire_valid (retire_valid),
      .retire_slot  (retire_slot),
      .slot_busy    (slot_busy),
      .slot_layer   (slot_layer)
  );

  // ===========================================================================
  // Release, corrections and carries
  // ===========================================================================

  logic               marker_push;
  logic               queues_busy;
  logic [LAYER_W-1:0] stream_floor;

  cq_peel_release u_release (
      .clk             (clk),
      .rst_n           (rst_n),
      .decode_begin    (decode_begin),
      .releasing       ((state == ST_RUN) || (state == ST_FINISH)),
      .decode_done     (state == ST_DONE),
      .commit_layers   (commit_layers),
      .sequence_done   (sequence_done),
      .stream_floor    (stream_floor),
      .reach           (edge_if.reach),
      .slot_busy       (slot_busy),
      .slot_layer      (slot_layer),
      .item_valid      (item_valid),
      .item_ready      (item_ready),
      .item_carry      (item_carry),
      .item_layer      (item_layer),
      .item_row        (item_row),
      .item_col        (item_col),
      .item_pos        (item_pos),
      .marker_push     (marker_push),
      .final_layers    (final_layers_q),
      .queues_busy     (queues_busy),
      .correction_valid(correction_if.valid),
      .correction_ready(correction_if.ready),
      .correction_layer(correction_if.layer),
      .correction_row  (correction_if.qubit_row),
      .correction_col  (correction_if.qubit_col),
      .carry_valid     (carry_if.valid),
      .carry_ready     (carry_if.ready),
      .carry_pos       (carry_if.pos)
  );

  assign correction_if.final_layers = final_layers_q;

  // ===========================================================================
  // Decode control
  // ===========================================================================

  logic queues_empty;

  assign queues_empty = !queues_busy && !tree_busy && !reverse_busy && (slot_busy == '0);

  assign scrub_enable = (state == ST_IDLE) || ((state == ST_START) && !lap_ok);
  assign decode_begin = (state == ST_START) && lap_ok && scrub_idle;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state         <= ST_IDLE;
      commit_layers <= '0;
      top           <= TOP_CLOSED;
      closure       <= 1'b0;
      stream_ended  <= 1'b0;
      sequence_done <= 1'b0;
      stream_floor  <= '0;
      done_q        <= 1'b0;
    end else begin
      done_q <= 1'b0;
      if (beat_take && defect_if.last) stream_ended <= 1'b1;
      if (head_pop && !head_empty) stream_floor <= head_layer;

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
            sequence_done <= 1'b0;
            stream_floor  <= '0;
            state         <= ST_RUN;
          end
        end

        ST_RUN: begin
          if (head_pop && head_last) begin
            sequence_done <= 1'b1;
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
  assign edge_if.done       = done_q;
  assign correction_if.done = done_q;
  // ===========================================================================
  // Trees
  // ===========================================================================

  cq_peel_tree u_tree (
      .clk               (clk),
      .rst_n             (rst_n),
      .decode_begin      (decode_begin),
      .lap_ok            (lap_ok),
      .scrub_enable      (scrub_enable),
      .scrub_idle        (scrub_idle),
      .check_valid       (check_valid),
      .check_addr        (root_head.root),
      .check_visited     (check_visited),
      .start_valid       (start_valid),
      .start_ready       (start_ready),
      .start_slot        (start_slot),
      .start_root        (start_root),
      .start_anchor      (head_root.boundary),
      .start_anchor_index(head_root.anchor.edge_index),
      .start_size        (VERTEX_W'(head_root.size)),
      .built_valid       (built_valid),
      .built_slot        (built_slot),
      .built_base        (built_base),
      .built_size        (built_size),
      .busy              (tree_busy),
      .find_valid        (tree_find_valid),
      .find_ready        (tree_find_ready),
      .find_vertex       (tree_find_vertex),
      .find_rsp_valid    (tree_find_rsp_valid),
      .find_rsp_defect   (uf_if.peel_rsp.defect),
      .graph_valid       (graph_if.peel_valid),
      .graph_vertex      (graph_if.peel_vertex),
      .graph_rsp_valid   (graph_if.peel_rsp_valid),
      .graph_edges       (graph_if.peel_edges),
      .reverse_query     (reverse_query),
      .lookup_valid      (edge_if.req_valid),
      .lookup_ready      (edge_if.req_ready),
      .lookup_present    (edge_if.req_present),
      .lookup_addr       (edge_if.req_addr),
      .lookup_rsp_valid  (edge_if.rsp_valid),
      .lookup_rsp_full   (edge_if.rsp_full),
      .reverse_read      (reverse_read),
      .reverse_index     (reverse_index),
      .visit_data        (visit_data)
  );

  cq_peel_reverse u_reverse (
      .clk            (clk),
      .rst_n          (rst_n),
      .commit_layers  (commit_layers),
      .top            (top),
      .closure        (closure),
      .built_valid    (built_valid),
      .built_slot     (built_slot),
      .built_base     (built_base),
      .built_size     (built_size),
      .reverse_read   (reverse_read),
      .reverse_index  (reverse_index),
      .visit_data     (visit_data),
      .reverse_query  (reverse_query),
      .graph_rsp_valid(graph_if.peel_rsp_valid),
      .graph_edges    (graph_if.peel_edges),
      .item_valid     (item_valid),
      .item_ready     (item_ready),
      .item_carry     (item_carry),
      .item_layer     (item_layer),
      .item_row       (item_row),
      .item_col       (item_col),
      .item_pos       (item_pos),
      .retire_valid   (retire_valid),
      .retire_slot    (retire_slot),
      .busy           (reverse_busy),
      .root_unpaired  (root_unpaired)
  );

endmodule
