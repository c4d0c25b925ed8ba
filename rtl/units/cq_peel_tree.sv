// =============================================================================
// cq_peel_tree.sv  Spanning tree and leaf peeling of one cluster
// =============================================================================

module cq_peel_tree
  import cq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // decode control
    input  logic                  decode_begin,
    output logic                  lap_ok,
    input  logic                  scrub_enable,
    output logic                  scrub_idle,
    input  logic    [LAYER_W-1:0] commit_layers,
    input  cq_top_e               top,
    input  logic                  closure,

    // handled check on the root table root of a cluster
    input  logic                check_valid,
    input  logic [VERTEX_W-1:0] check_addr,
    output logic                check_rsp_valid,
    output logic                check_visited,

    // cluster start
    input  logic           start_valid,
    input  cq_vertex_t     start_root,
    input  logic           start_anchor,
    input  cq_local_edge_e start_anchor_index,
    output logic           busy,
    output logic           idle,
    output logic           building,
    output logic           reversing,

    // defect-bit finds, answered in request order
    output logic       find_valid,
    input  logic       find_ready,
    output cq_vertex_t find_vertex,
    input  logic       find_rsp_valid,
    input  logic       find_rsp_defect,

    // decoding graph
    output logic          graph_valid,
    output cq_vertex_t    graph_vertex,
    input  logic          graph_rsp_valid,
    input  cq_edge_list_t graph_edges,

    // full-edge lookups
    output logic              lookup_valid,
    output logic [EDGE_W-1:0] lookup_addr,
    input  logic              lookup_rsp_valid,
    input  logic              lookup_rsp_full,

    // corrections and carries
    output logic               item_valid,
    input  logic               item_ready,
    output logic               item_carry,
    output logic [LAYER_W-1:0] item_layer,
    output logic [  ROW_W-1:0] item_row,
    output logic [  COL_W-1:0] item_col,
    output logic [  POS_W-1:0] item_pos,

    // root left odd without an anchor edge, for the checker
    output logic root_unpaired
);

  // ===========================================================================
  // Local types and sizes
  // ===========================================================================

  // Visited marks are valid when their tag equals the decode generation. The
  // scrub rewrites every mark between decodes within LapLimit decodes.
  localparam int GenWidth = 9;
  localparam int LapLimit = 2 ** (GenWidth - 1) - 1;
  localparam int CountWidth = $clog2(VERTEX_MAX + 1);
  localparam int ExpandDepth = 4;
  localparam int ExpandCountWidth = $clog2(ExpandDepth + 1);
  localparam int FindDepth = 4;
  localparam int FindCountWidth = $clog2(FindDepth + 1);
  localparam int OutputDepth = 8;
  localparam int OutputCountWidth = $clog2(OutputDepth + 1);
  localparam int ReverseStages = 6;

  typedef logic [GenWidth-1:0] gen_t;
  typedef logic [VERTEX_W-1:0] index_t;
  typedef logic [CountWidth-1:0] count_t;
  typedef logic [LOCAL_EDGES-1:0] edge_mask_t;

  localparam index_t LastVertex = index_t'(VERTEX_MAX - 1);

  typedef struct packed {
    cq_vertex_t     vertex;
    index_t         parent;
    logic           edge_valid;
    cq_local_edge_e edge_index;
  } visit_t;

  typedef struct packed {
    logic              present;
    logic              boundary;
    logic [EDGE_W-1:0] addr;
    cq_vertex_t        neighbor;
  } tree_edge_t;

  typedef struct packed {
    tree_edge_t [LOCAL_EDGES-1:0] edges;
    index_t                       index;
    logic                         skip_valid;
    cq_local_edge_e               skip_index;
  } expand_t;

  typedef struct packed {
    logic           valid;
    index_t         parent;
    cq_local_edge_e index;
    cq_vertex_t     neighbor;
  } token_t;

  typedef struct packed {
    logic   valid;
    index_t index;
  } mark_t;

  typedef struct packed {
    cq_vertex_t vertex;
    index_t     index;
  } find_t;

  typedef struct packed {
    logic               carry;
    logic [LAYER_W-1:0] layer;
    logic [ROW_W-1:0]   row;
    logic [COL_W-1:0]   col;
    logic [POS_W-1:0]   pos;
  } item_t;

  typedef enum logic [1:0] {
    PH_IDLE    = 2'd0,
    PH_BFS     = 2'd1,
    PH_REVERSE = 2'd2
  } phase_e;

  // The reverse edge of local edge e, seen from its other end
  function automatic cq_local_edge_e opposite(cq_local_edge_e index);
    case (index)
      EDGE_NW:   return EDGE_SE;
      EDGE_NE:   return EDGE_SW;
      EDGE_SW:   return EDGE_NE;
      EDGE_SE:   return EDGE_NW;
      EDGE_DOWN: return EDGE_UP;
      default:   return EDGE_DOWN;
    endcase
  endfunction

  phase_e phase;

  // ===========================================================================
  // Generation and scrub
  // ===========================================================================

  gen_t   gen;
  gen_t   lap_gen;
  gen_t   next_age;
  logic   swept;
  index_t scrub_addr;
  logic   scrub_write;

  // Nothing reads the marks between decodes, so the scrub writes blindly
  assign scrub_write = scrub_enable;
  assign next_age    = gen + 1'b1 - lap_gen;
  assign lap_ok      = swept && (next_age <= gen_t'(LapLimit));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      gen        <= '0;
      lap_gen    <= '0;
      swept      <= 1'b0;
      scrub_addr <= '0;
    end else begin
      if (decode_begin) begin
        gen <= gen + 1'b1;
      end
      if (scrub_write) begin
        if (scrub_addr == LastVertex) begin
          scrub_addr <= '0;
          lap_gen    <= gen;
          swept      <= 1'b1;
        end else begin
          scrub_addr <= scrub_addr + 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // Memories
  // ===========================================================================

  logic                  visited_read_q;
  logic   [VERTEX_W-1:0] visited_read_addr_q;
  gen_t                  visited_data;
  logic                  visited_write_q;
  logic   [VERTEX_W-1:0] visited_write_addr_q;
  gen_t                  visited_write_data_q;

  logic                  visit_read_q;
  index_t                visit_read_addr_q;
  visit_t                visit_data;
  logic                  visit_write_q;
  index_t                visit_write_addr_q;
  visit_t                visit_write_data_q;

  logic                  defect_read_q;
  logic                  defect_data;
  logic                  defect_write_q;
  index_t                defect_write_addr_q;
  logic                  defect_write_data_q;

  logic                  toggle_write_q;
  index_t                toggle_write_addr_q;
  logic                  toggle_write_data_q;
  logic                  toggle_data;

  cq_sram_2p #(
      .WORDS(VERTEX_MAX),
      .WIDTH(GenWidth)
  ) u_visited (
      .clk          (clk),
      .read_enable  (visited_read_q),
      .read_address (visited_read_addr_q),
      .read_data    (visited_data),
      .write_enable (visited_write_q),
      .write_address(visited_write_addr_q),
      .write_data   (visited_write_data_q)
  );

  cq_sram_2p #(
      .WORDS(VERTEX_MAX),
      .WIDTH($bits(visit_t))
  ) u_visit (
      .clk          (clk),
      .read_enable  (visit_read_q),
      .read_address (visit_read_addr_q),
      .read_data    (visit_data),
      .write_enable (visit_write_q),
      .write_address(visit_write_addr_q),
      .write_data   (visit_write_data_q)
  );

  cq_sram_2p #(
      .WORDS(VERTEX_MAX),
      .WIDTH(1)
  ) u_defect (
      .clk          (clk),
      .read_enable  (defect_read_q),
      .read_address (visit_read_addr_q),
      .read_data    (defect_data),
      .write_enable (defect_write_q),
      .write_address(defect_write_addr_q),
      .write_data   (defect_write_data_q)
  );

  cq_sram_2p #(
      .WORDS(VERTEX_MAX),
      .WIDTH(1)
  ) u_toggle (
      .clk          (clk),
      .read_enable  (defect_read_q),
      .read_address (visit_read_addr_q),
      .read_data    (toggle_data),
      .write_enable (toggle_write_q),
      .write_address(toggle_write_addr_q),
      .write_data   (toggle_write_data_q)
  );

  // ===========================================================================
  // Handled check
  // ===========================================================================

  logic [2:0] check_stages_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      check_stages_q <= '0;
    end else begin
      check_stages_q <= {check_stages_q[1:0], check_valid};
    end
  end

  assign check_rsp_valid = check_stages_q[2];
  assign check_visited   = (visited_data == gen);

  // ===========================================================================
  // Expansion
  // ===========================================================================

  count_t                                 tail;
  count_t                                 head;
  logic                                   expand_issue;
  logic           [ ExpandCountWidth-1:0] expand_in_flight;
  logic           [                  2:0] expand_stages_q;
  index_t                                 expand_index_q     [        3];
  logic                                   expand_data;
  logic                                   graph_valid_q;
  cq_vertex_t                             graph_vertex_q;
  logic           [                  2:0] graph_meta_valid_q;
  index_t                                 graph_index_q      [        3];
  logic                                   graph_skip_q       [        3];
  cq_local_edge_e                         graph_skip_index_q [        3];
  logic                                   graph_reverse_q    [        3];

  // Credits keep these FIFOs from overflowing, so their push_ready is only
  // watched by the checker.
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                   expand_push_ready;
  logic                                   find_push_ready;
  logic                                   output_push_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                   expand_push_valid;
  expand_t                                expand_push_data;
  logic                                   expand_pop_valid;
  logic                                   expand_pop_ready;
  expand_t                                expand_pop_data;
  logic           [ ExpandCountWidth-1:0] expand_count;

  logic                                   find_push_valid;
  find_t                                  find_push_data;
  logic                                   find_pop_valid;
  find_t                                  find_pop_data;
  logic           [   FindCountWidth-1:0] find_count;
  logic           [   FindCountWidth-1:0] finds_in_flight;
  index_t                                 find_index_q       [FindDepth];
  logic           [$clog2(FindDepth)-1:0] find_rsp_slot;
  logic           [$clog2(FindDepth)-1:0] find_req_slot;

  // Credits cover every vertex between the visit read and the buffer
  assign expand_issue = (phase == PH_BFS) && (head != tail)
      && ((ExpandCountWidth + 1)'(expand_count) + (ExpandCountWidth + 1)'(expand_in_flight)
          < (ExpandCountWidth + 1)'(ExpandDepth))
      && ((FindCountWidth + 1)'(find_count) + (FindCountWidth + 1)'(expand_in_flight)
          < (FindCountWidth + 1)'(FindDepth));

  // The visit read is issued from flops one cycle after the decision, and
  // its data arrives two cycles later in the third stage.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      expand_in_flight <= '0;
      expand_stages_q  <= '0;
    end else begin
      expand_in_flight <= expand_in_flight + ExpandCountWidth'(expand_issue)
          - ExpandCountWidth'(expand_push_valid);
      expand_stages_q <= {expand_stages_q[1:0], expand_issue};
    end
  end

  always_ff @(posedge clk) begin
    expand_index_q[0] <= index_t'(head);
    expand_index_q[1] <= expand_index_q[0];
    expand_index_q[2] <= expand_index_q[1];
  end

  assign expand_data = expand_stages_q[2];

  // Vertex read for a graph query, in either phase
  logic           reverse_query;
  cq_vertex_t     reverse_vertex;
  cq_local_edge_e reverse_edge_index;

  assign find_push_valid       = expand_data;
  assign find_push_data.vertex = visit_data.vertex;
  assign find_push_data.index  = expand_index_q[2];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      graph_valid_q      <= 1'b0;
      graph_meta_valid_q <= '0;
    end else begin
      graph_valid_q      <= expand_data || reverse_query;
      graph_meta_valid_q <= {graph_meta_valid_q[1:0], expand_data || reverse_query};
    end
  end

  always_ff @(posedge clk) begin
    if (expand_data) begin
      graph_vertex_q        <= visit_data.vertex;
      graph_index_q[0]      <= expand_index_q[2];
      graph_skip_q[0]       <= visit_data.edge_valid;
      graph_skip_index_q[0] <= visit_data.edge_index;
      graph_reverse_q[0]    <= 1'b0;
    end else begin
      graph_vertex_q        <= reverse_vertex;
      graph_index_q[0]      <= '0;
      graph_skip_q[0]       <= 1'b0;
      graph_skip_index_q[0] <= reverse_edge_index;
      graph_reverse_q[0]    <= 1'b1;
    end
    for (int stage = 1; stage < 3; stage++) begin
      graph_index_q[stage]      <= graph_index_q[stage-1];
      graph_skip_q[stage]       <= graph_skip_q[stage-1];
      graph_skip_index_q[stage] <= graph_skip_index_q[stage-1];
      graph_reverse_q[stage]    <= graph_reverse_q[stage-1];
    end
  end

  assign graph_valid  = graph_valid_q;
  assign graph_vertex = graph_vertex_q;

  always_comb begin
    for (int index = 0; index < LOCAL_EDGES; index++) begin
      expand_push_data.edges[index].present  = graph_edges[index].present;
      expand_push_data.edges[index].boundary = graph_edges[index].boundary;
      expand_push_data.edges[index].addr     = graph_edges[index].addr;
      expand_push_data.edges[index].neighbor = graph_edges[index].neighbor;
    end
    expand_push_data.index      = graph_index_q[2];
    expand_push_data.skip_valid = graph_skip_q[2];
    expand_push_data.skip_index = graph_skip_index_q[2];
  end

  assign expand_push_valid = graph_rsp_valid && graph_meta_valid_q[2] && !graph_reverse_q[2];

  cq_fifo #(
      .WIDTH($bits(expand_t)),
      .DEPTH(ExpandDepth)
  ) u_expand (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(expand_push_valid),
      .push_ready(expand_push_ready),
      .push_data (expand_push_data),
      .pop_valid (expand_pop_valid),
      .pop_ready (expand_pop_ready),
      .pop_data  (expand_pop_data),
      .count     (expand_count)
  );

  // ===========================================================================
  // Defect-bit finds
  // ===========================================================================

  cq_fifo #(
      .WIDTH($bits(find_t)),
      .DEPTH(FindDepth)
  ) u_find (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(find_push_valid),
      .push_ready(find_push_ready),
      .push_data (find_push_data),
      .pop_valid (find_pop_valid),
      .pop_ready (find_valid && find_ready),
      .pop_data  (find_pop_data),
      .count     (find_count)
  );

  // A find waits while every index slot holds an unanswered one
  assign find_valid  = find_pop_valid && (finds_in_flight != FindCountWidth'(FindDepth));
  assign find_vertex = find_pop_data.vertex;

  // Indices of finds in flight, answered in order
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      finds_in_flight <= '0;
      find_req_slot   <= '0;
      find_rsp_slot   <= '0;
    end else begin
      finds_in_flight <= finds_in_flight + FindCountWidth'(find_valid && find_ready)
          - FindCountWidth'(find_rsp_valid);
      if (find_valid && find_ready) find_req_slot <= find_req_slot + 1'b1;
      if (find_rsp_valid) find_rsp_slot <= find_rsp_slot + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (find_valid && find_ready) begin
      find_index_q[find_req_slot] <= find_pop_data.index;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      defect_write_q <= 1'b0;
    end else begin
      defect_write_q <= find_rsp_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (find_rsp_valid) begin
      defect_write_addr_q <= find_index_q[find_rsp_slot];
      defect_write_data_q <= find_rsp_defect;
    end
  end

  // ===========================================================================
  // Edge tokens
  // ===========================================================================

  edge_mask_t token_mask;
  edge_mask_t emitted;
  edge_mask_t remaining;
  edge_mask_t pick;
  logic       token_issue;
  logic       token_last;
  token_t     token_next;
  token_t     token0_q;
  token_t     token1_q;
  token_t     token2_q;
  token_t     token3_q;
  logic       visited2;
  logic       visited3_q;

  always_comb begin
    for (int index = 0; index < LOCAL_EDGES; index++) begin
      token_mask[index] = expand_pop_data.edges[index].present
          && !expand_pop_data.edges[index].boundary
          && !(expand_pop_data.skip_valid && (expand_pop_data.skip_index == cq_local_edge_e'(index)));
    end
  end

  assign remaining        = token_mask & ~emitted;
  assign pick             = remaining & (~remaining + 1'b1);
  assign token_last       = ((remaining & ~pick) == '0);
  assign token_issue      = expand_pop_valid && (remaining != '0);

  assign expand_pop_ready = expand_pop_valid && token_last;

  always_comb begin
    token_next        = '0;
    token_next.valid  = token_issue;
    token_next.parent = expand_pop_data.index;
    for (int index = 0; index < LOCAL_EDGES; index++) begin
      if (pick[index]) begin
        token_next.index    = cq_local_edge_e'(index);
        token_next.neighbor = expand_pop_data.edges[index].neighbor;
      end
    end
  end

  logic [EDGE_W-1:0] token_addr;

  always_comb begin
    token_addr = '0;
    for (int index = 0; index < LOCAL_EDGES; index++) begin
      if (pick[index]) token_addr = expand_pop_data.edges[index].addr;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      emitted  <= '0;
      token0_q <= '0;
      token1_q <= '0;
      token2_q <= '0;
      token3_q <= '0;
    end else begin
      if (expand_pop_valid) begin
        emitted <= token_last ? '0 : (emitted | pick);
      end
      token0_q <= token_next;
      token1_q <= token0_q;
      token2_q <= token1_q;
      token3_q <= token2_q;
    end
  end

  logic              lookup_valid_q;
  logic [EDGE_W-1:0] lookup_addr_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lookup_valid_q <= 1'b0;
    end else begin
      lookup_valid_q <= token_issue;
    end
  end

  always_ff @(posedge clk) begin
    lookup_addr_q <= token_addr;
  end

  assign lookup_valid = lookup_valid_q;
  assign lookup_addr = lookup_addr_q;

  assign visited2 = (visited_data == gen);

  always_ff @(posedge clk) begin
    visited3_q <= visited2;
  end

  // ===========================================================================
  // Appends
  // ===========================================================================

  // Four appends may not have reached the visited RAM when a token read it
  mark_t [3:0] appended_q;
  logic        seen;
  logic        append;

  always_comb begin
    seen = visited3_q;
    for (int slot = 0; slot < 4; slot++) begin
      if (appended_q[slot].valid && (appended_q[slot].index == token3_q.neighbor.addr)) seen = 1'b1;
    end
  end

  assign append = token3_q.valid && lookup_rsp_valid && lookup_rsp_full && !seen;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      appended_q <= '0;
    end else begin
      appended_q[0].valid <= append;
      appended_q[0].index <= token3_q.neighbor.addr;
      appended_q[3:1]     <= appended_q[2:0];
    end
  end

  // ===========================================================================
  // Reverse pass
  // ===========================================================================

  count_t                               reverse_next;
  logic                                 reverse_issue;
  logic   [          ReverseStages-1:0] reverse_stages_q;
  index_t                               reverse_index_q   [3];
  logic                                 reverse_data;
  index_t                               reverse_index;
  index_t                               pending_parent;
  logic                                 pending_valid;
  logic                                 pending_odd;
  logic                                 children_odd;
  logic                                 flushed;
  logic                                 vertex_odd;
  logic                                 reverse_root;
  logic                                 flush;
  mark_t  [                        2:0] flushed_q;
  logic   [       OutputCountWidth-1:0] output_count;
  logic   [$clog2(ReverseStages+1)-1:0] reverse_in_flight;

  always_comb begin
    reverse_in_flight = '0;
    for (int stage = 0; stage < ReverseStages; stage++) begin
      reverse_in_flight = reverse_in_flight + ($clog2(ReverseStages + 1))'(reverse_stages_q[stage]);
    end
  end

  assign reverse_issue = (phase == PH_REVERSE) && (reverse_next != '0)
      && ((OutputCountWidth + 1)'(output_count) + (OutputCountWidth + 1)'(reverse_in_flight)
          < (OutputCountWidth + 1)'(OutputDepth));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reverse_stages_q <= '0;
    end else begin
      reverse_stages_q <= {reverse_stages_q[ReverseStages-2:0], reverse_issue};
    end
  end

  always_ff @(posedge clk) begin
    reverse_index_q[0] <= index_t'(reverse_next - 1'b1);
    reverse_index_q[1] <= reverse_index_q[0];
    reverse_index_q[2] <= reverse_index_q[1];
  end

  assign reverse_data  = reverse_stages_q[2];
  assign reverse_index = reverse_index_q[2];

  // A flushed toggle may still be on its way into the RAM
  always_comb begin
    flushed = toggle_data;
    for (int slot = 0; slot < 3; slot++) begin
      if (flushed_q[slot].valid && (flushed_q[slot].index == reverse_index)) flushed = 1'b1;
    end
  end

  // Children of one parent are contiguous in the visit list, so a single
  // accumulator collects them. It is flushed to the toggle RAM when the
  // parent changes, and the parent picks it up when its own turn comes.
  assign children_odd = pending_valid && (pending_parent == reverse_index) && pending_odd;
  assign vertex_odd = defect_data ^ children_odd ^ flushed;
  assign reverse_root = (reverse_index == '0);
  assign flush = reverse_data && !reverse_root && pending_valid && pending_odd
      && (pending_parent != reverse_index) && (pending_parent != visit_data.parent);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending_valid <= 1'b0;
      pending_odd   <= 1'b0;
      flushed_q     <= '0;
    end else begin
      if (reverse_data && !reverse_root) begin
        if (pending_valid && (pending_parent == visit_data.parent)) begin
          pending_odd <= pending_odd ^ vertex_odd;
        end else begin
          pending_valid  <= 1'b1;
          pending_parent <= visit_data.parent;
          pending_odd    <= vertex_odd;
        end
      end
      if (phase == PH_IDLE) begin
        pending_valid <= 1'b0;
      end
      flushed_q[0].valid <= flush;
      flushed_q[0].index <= pending_parent;
      flushed_q[2:1]     <= flushed_q[1:0];
    end
  end

  assign reverse_query      = reverse_data && vertex_odd && visit_data.edge_valid;
  assign reverse_vertex     = visit_data.vertex;
  assign reverse_edge_index = visit_data.edge_index;
  assign root_unpaired      = reverse_data && reverse_root && vertex_odd && !visit_data.edge_valid;

  // ===========================================================================
  // Routing
  // ===========================================================================

  // Routing reads only the kind, layer, qubit and position of the edge
  /* verilator lint_off UNUSEDSIGNAL */
  cq_edge_t correction_edge;
  /* verilator lint_on UNUSEDSIGNAL */
  item_t    item_next;
  logic     item_push;
  logic     top_carry;

  always_comb begin
    correction_edge = '0;
    for (int index = 0; index < LOCAL_EDGES; index++) begin
      if (graph_skip_index_q[2] == cq_local_edge_e'(index)) correction_edge = graph_edges[index];
    end
  end

  assign top_carry = (top == TOP_OPEN_CARRY);

  always_comb begin
    item_next       = '0;
    item_next.layer = correction_edge.lower_layer;
    item_next.row   = correction_edge.qubit_row;
    item_next.col   = correction_edge.qubit_col;
    item_next.pos   = correction_edge.pos;
    item_push       = 1'b0;
    if (!correction_edge.time_edge) begin
      item_push = (correction_edge.lower_layer < commit_layers);
    end else if (correction_edge.boundary) begin
      item_next.carry = 1'b1;
      item_push       = top_carry;
    end else begin
      item_next.carry = 1'b1;
      item_push = !closure && (correction_edge.lower_layer + 1'b1 == commit_layers);
    end
    item_push = item_push && graph_rsp_valid && graph_meta_valid_q[2] && graph_reverse_q[2];
  end

  item_t item_pop_data;

  cq_fifo #(
      .WIDTH($bits(item_t)),
      .DEPTH(OutputDepth)
  ) u_output (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(item_push),
      .push_ready(output_push_ready),
      .push_data (item_next),
      .pop_valid (item_valid),
      .pop_ready (item_ready),
      .pop_data  (item_pop_data),
      .count     (output_count)
  );

  assign item_carry = item_pop_data.carry;
  assign item_layer = item_pop_data.layer;
  assign item_row   = item_pop_data.row;
  assign item_col   = item_pop_data.col;
  assign item_pos   = item_pop_data.pos;

  // ===========================================================================
  // Memory ports
  // ===========================================================================

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      visited_read_q  <= 1'b0;
      visited_write_q <= 1'b0;
      visit_read_q    <= 1'b0;
      visit_write_q   <= 1'b0;
      defect_read_q   <= 1'b0;
      toggle_write_q  <= 1'b0;
    end else begin
      visited_read_q  <= check_valid || token_issue;
      visited_write_q <= scrub_write || start_valid || append;
      visit_read_q    <= expand_issue || reverse_issue;
      visit_write_q   <= start_valid || append;
      defect_read_q   <= reverse_issue;
      toggle_write_q  <= start_valid || append || flush;
    end
  end

  always_ff @(posedge clk) begin
    visited_read_addr_q <= check_valid ? check_addr : token_next.neighbor.addr;
    visit_read_addr_q <= (phase == PH_REVERSE) ? index_t'(reverse_next - 1'b1) : index_t'(head);

    visited_write_data_q <= gen;
    if (start_valid) begin
      visited_write_addr_q <= start_root.addr;
    end else if (append) begin
      visited_write_addr_q <= token3_q.neighbor.addr;
    end else begin
      visited_write_addr_q <= scrub_addr;
    end

    if (start_valid) begin
      visit_write_addr_q            <= '0;
      visit_write_data_q.vertex     <= start_root;
      visit_write_data_q.parent     <= '0;
      visit_write_data_q.edge_valid <= start_anchor;
      visit_write_data_q.edge_index <= start_anchor_index;
    end else begin
      visit_write_addr_q            <= index_t'(tail);
      visit_write_data_q.vertex     <= token3_q.neighbor;
      visit_write_data_q.parent     <= token3_q.parent;
      visit_write_data_q.edge_valid <= 1'b1;
      visit_write_data_q.edge_index <= opposite(token3_q.index);
    end

    if (flush) begin
      toggle_write_addr_q <= pending_parent;
      toggle_write_data_q <= 1'b1;
    end else begin
      toggle_write_addr_q <= start_valid ? '0 : index_t'(tail);
      toggle_write_data_q <= 1'b0;
    end
  end

  // ===========================================================================
  // Phase control
  // ===========================================================================

  logic bfs_quiet;
  logic reverse_quiet;

  assign bfs_quiet = (head == tail) && (expand_in_flight == '0) && !expand_pop_valid
      && !token0_q.valid && !token1_q.valid && !token2_q.valid && !token3_q.valid
      && !find_pop_valid && (finds_in_flight == '0) && !defect_write_q && !visit_write_q;
  assign reverse_quiet = (reverse_next == '0) && (reverse_stages_q == '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      phase        <= PH_IDLE;
      head         <= '0;
      tail         <= '0;
      reverse_next <= '0;
    end else begin
      if (expand_issue) head <= head + 1'b1;
      if (append) tail <= tail + 1'b1;
      if (reverse_issue) reverse_next <= reverse_next - 1'b1;

      case (phase)
        PH_IDLE: begin
          if (start_valid) begin
            head  <= '0;
            tail  <= count_t'(1);
            phase <= PH_BFS;
          end
        end

        PH_BFS: begin
          if (bfs_quiet) begin
            reverse_next <= tail;
            phase        <= PH_REVERSE;
          end
        end

        PH_REVERSE: begin
          if (reverse_quiet) phase <= PH_IDLE;
        end

        default: phase <= PH_IDLE;
      endcase
    end
  end

  assign busy       = (phase != PH_IDLE) || item_valid;
  assign idle       = (phase == PH_IDLE);
  assign building   = (phase == PH_BFS);
  assign reversing  = (phase == PH_REVERSE);
  assign scrub_idle = !visited_write_q;

endmodule
