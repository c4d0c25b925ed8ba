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
  localparam int QueueDepth = 4;
  localparam int QueueCountWidth = $clog2(QueueDepth + 1);
  localparam int CheckStages = 3;
  localparam int CheckDepth = 4;
  localparam int CheckIndexWidth = $clog2(CheckDepth);
  localparam int CheckCountWidth = $clog2(CheckDepth + 1);
  localparam int HeldWidth = $clog2(CheckStages + CheckDepth + 1);
  localparam int Slots = PEEL_TREES;

  typedef logic [PEEL_SLOT_W-1:0] slot_t;

  typedef struct packed {
    cq_vertex_t vertex;
    logic       last;
    logic       empty;
  } defect_t;

  typedef struct packed {
    cq_vertex_t vertex;
    logic       last;
    logic       empty;
    logic       buffer;
    logic       handled;
    cq_root_t   root;
  } check_t;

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

  state_e                             state;
  logic       [          LAYER_W-1:0] commit_layers;
  cq_top_e                            top;
  logic                               closure;
  logic                               stream_ended;
  logic                               sequence_done;
  logic                               done_q;
  logic       [          LAYER_W-1:0] final_layers_q;
  logic       [          LAYER_W-1:0] final_target;
  logic       [          LAYER_W-1:0] final_pending;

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
  logic       [  QueueCountWidth-1:0] correction_count;
  logic       [  QueueCountWidth-1:0] carry_count;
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
  assign find_rsp_unused = ^{uf_if.peel_rsp.member, uf_if.peel_rsp.joined, uf_if.peel_rsp.active_delta};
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
  // Slots
  // ===========================================================================

  logic [   Slots-1:0] slot_busy;
  logic [VERTEX_W-1:0] slot_root  [Slots];
  logic [ LAYER_W-1:0] slot_layer [Slots];
  logic [   Slots-1:0] slot_free;
  logic                free_found;

  assign slot_free = ~slot_busy;

  always_comb begin
    start_slot = '0;
    free_found = 1'b0;
    for (int slot = Slots - 1; slot >= 0; slot--) begin
      if (slot_free[slot]) begin
        start_slot = slot_t'(slot);
        free_found = 1'b1;
      end
    end
  end

  logic   [VERTEX_W-1:0] start_cluster;
  logic                  enter_claimed;
  logic                  head_claimed;
  check_t                head;

  // A tree in flight already belongs to the cluster
  always_comb begin
    enter_claimed = 1'b0;
    head_claimed  = 1'b0;
    for (int slot = 0; slot < Slots; slot++) begin
      if (slot_busy[slot] && (slot_root[slot] == root_head.root)) enter_claimed = 1'b1;
      if (slot_busy[slot] && (slot_root[slot] == head.root.root)) head_claimed = 1'b1;
    end
  end

  assign start_cluster = head.root.root;

  // ===========================================================================
  // Handled check
  // ===========================================================================

  // Defects are checked one per cycle and leave in stream order. A defect is
  // handled when its root table root was visited, or when a tree of the same
  // cluster was in flight at any time between its read and its turn. Trees
  // started meanwhile mark the entries of their cluster.
  check_t                       check_next;
  logic                         check_enter;
  logic   [    CheckStages-1:0] stage_valid_q;
  check_t                       stage_q         [CheckStages];
  check_t                       queue_q         [ CheckDepth];
  logic   [CheckIndexWidth-1:0] queue_write;
  logic   [CheckIndexWidth-1:0] queue_read;
  logic   [CheckCountWidth-1:0] queue_count;
  logic   [      HeldWidth-1:0] check_held;
  logic                         head_valid;
  logic                         head_skip;
  logic                         head_pop;
  logic                         queue_push;
  check_t                       queue_push_data;

  always_comb begin
    check_held = HeldWidth'(queue_count);
    for (int stage = 0; stage < CheckStages; stage++) begin
      check_held = check_held + HeldWidth'(stage_valid_q[stage]);
    end
  end

  always_comb begin
    check_next         = '0;
    check_next.vertex  = defect_head.vertex;
    check_next.last    = defect_head.last;
    check_next.empty   = defect_head.empty;
    check_next.root    = root_head;
    check_next.buffer  = !defect_head.empty && (root_head.lowest_layer >= commit_layers);
    check_next.handled = !defect_head.empty && enter_claimed;
  end

  assign check_enter = (state == ST_RUN) && defect_pop_valid
      && (defect_head.empty || root_pop_valid)
      && (check_held < HeldWidth'(CheckDepth));
  assign check_valid = check_enter && !check_next.empty && !check_next.buffer;
  assign defect_pop_ready = check_enter;
  assign root_pop_ready = check_enter && !defect_head.empty;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_valid_q <= '0;
    end else begin
      stage_valid_q <= {stage_valid_q[CheckStages-2:0], check_enter};
    end
  end

  // The visited read answers in the last stage, together with its entry
  assign queue_push = stage_valid_q[CheckStages-1];

  always_comb begin
    queue_push_data = stage_q[CheckStages-1];
    if (!queue_push_data.empty && !queue_push_data.buffer && check_visited) begin
      queue_push_data.handled = 1'b1;
    end
    if (start_valid && (queue_push_data.root.root == start_cluster)) begin
      queue_push_data.handled = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    stage_q[0] <= check_next;
    if (start_valid && (check_next.root.root == start_cluster)) stage_q[0].handled <= 1'b1;
    for (int stage = 1; stage < CheckStages; stage++) begin
      stage_q[stage] <= stage_q[stage-1];
      if (start_valid && (stage_q[stage-1].root.root == start_cluster)) begin
        stage_q[stage].handled <= 1'b1;
      end
    end
    for (int entry = 0; entry < CheckDepth; entry++) begin
      if (start_valid && (queue_q[entry].root.root == start_cluster)) begin
        queue_q[entry].handled <= 1'b1;
      end
    end
    if (queue_push) queue_q[queue_write] <= queue_push_data;
  end

`ifdef VERILATOR
  // Random start words, as in cq_sram_2p
  initial begin
    longint unsigned stream;
    stream = cq_sim_pkg::start_stream($sformatf("%m.queue_q"));
    for (int entry = 0; entry < CheckDepth; entry++) begin
      queue_q[entry] = ($bits(check_t))'(cq_sim_pkg::start_word(stream, entry, $bits(check_t)));
    end
  end
`endif

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queue_write <= '0;
      queue_read  <= '0;
      queue_count <= '0;
    end else begin
      if (queue_push) queue_write <= queue_write + 1'b1;
      if (head_pop) queue_read <= queue_read + 1'b1;
      queue_count <= queue_count + CheckCountWidth'(queue_push) - CheckCountWidth'(head_pop);
    end
  end

  assign head        = queue_q[queue_read];
  assign head_valid  = (queue_count != '0);
  assign head_skip   = head.empty || head.buffer || head.handled || head_claimed;

  // ===========================================================================
  // Cluster start
  // ===========================================================================

  assign start_valid = head_valid && !head_skip && free_found && start_ready;
  assign start_root  = head.root.boundary ? head.root.anchor.vertex : head.vertex;
  assign head_pop    = head_valid && (head_skip || start_valid);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_busy <= '0;
    end else begin
      if (retire_valid) slot_busy[retire_slot] <= 1'b0;
      if (start_valid) slot_busy[start_slot] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (start_valid) begin
      slot_root[start_slot]  <= head.root.root;
      slot_layer[start_slot] <= head.vertex.layer;
    end
  end

`ifdef VERILATOR
  // Random start words, as in cq_sram_2p
  initial begin
    longint unsigned stream;
    logic [VERTEX_W+LAYER_W-1:0] value;
    stream = cq_sim_pkg::start_stream($sformatf("%m.slot_root"));
    for (int slot = 0; slot < Slots; slot++) begin
      value = ($bits(value))'(cq_sim_pkg::start_word(stream, slot, $bits(value)));
      slot_root[slot] = value[VERTEX_W-1:0];
      slot_layer[slot] = value[VERTEX_W+:LAYER_W];
    end
  end
`endif

  // ===========================================================================
  // Release
  // ===========================================================================

  // Trees of later clusters never reach below the layer of the last defect
  // taken, less the growth reach. Trees in flight are held to their own
  // lowest defect, so a count rises only past clusters that are finished.
  logic [ STEP_W-1:0] reach;
  logic [LAYER_W-1:0] stream_floor;
  logic [LAYER_W-1:0] slot_low              [2*Slots-1];
  logic [LAYER_W-1:0] slot_low_q;
  logic [LAYER_W-1:0] low_layer;
  logic [LAYER_W-1:0] final_candidate;
  logic               marker_allowed;
  logic               marker_push;
  logic               correction_push_ready;

  assign reach = edge_if.steps >> 1;

  // Lowest layer of the busy slots, as a tree of pairwise minima
  always_comb begin
    for (int slot = 0; slot < Slots; slot++) begin
      slot_low[Slots-1+slot] = slot_busy[slot] ? slot_layer[slot] : '1;
    end
    for (int node = Slots - 2; node >= 0; node--) begin
      slot_low[node] = (slot_low[2*node+1] < slot_low[2*node+2]) ? slot_low[2*node+1]
                                                                 : slot_low[2*node+2];
    end
  end

  // The slot minimum is a cycle old. It never falls, because a tree starts
  // at the layer of the last defect taken, so the old value is the safe one.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_low_q <= '1;
    end else begin
      slot_low_q <= slot_low[0];
    end
  end

  always_comb begin
    low_layer = stream_floor;
    if (slot_low_q < low_layer) low_layer = slot_low_q;
    if (sequence_done && (slot_busy == '0)) begin
      final_candidate = commit_layers;
    end else begin
      final_candidate = (STEP_W'(low_layer) > reach) ? LAYER_W'(STEP_W'(low_layer) - reach) : '0;
      if (final_candidate > commit_layers) final_candidate = commit_layers;
    end
  end

  // Markers wait until every toggle of a finished tree is queued before them
  assign marker_allowed = !item_valid;
  assign marker_push = ((state == ST_RUN) || (state == ST_FINISH)) && marker_allowed
      && (final_pending > final_target) && correction_push_ready;

  // ===========================================================================
  // Decode control
  // ===========================================================================

  logic queues_empty;
  logic carry_pop_valid;
  logic correction_pop_valid;

  assign queues_empty = !correction_pop_valid && !carry_pop_valid && !tree_busy && !reverse_busy
      && (slot_busy == '0);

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
      final_target  <= '0;
      final_pending <= '0;
    end else begin
      done_q <= 1'b0;
      if (beat_take && defect_if.last) stream_ended <= 1'b1;
      if (marker_push) final_target <= final_pending;
      if ((state == ST_RUN) || (state == ST_FINISH)) begin
        if (final_candidate > final_pending) final_pending <= final_candidate;
      end
      if (head_pop && !head.empty) stream_floor <= head.vertex.layer;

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
            final_target  <= '0;
            final_pending <= '0;
            state         <= ST_RUN;
          end
        end

        ST_RUN: begin
          if (head_pop && head.last) begin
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
      .start_anchor      (head.root.boundary),
      .start_anchor_index(head.root.anchor.edge_index),
      .start_size        (VERTEX_W'(head.root.size)),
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
