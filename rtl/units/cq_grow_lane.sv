// =============================================================================
// cq_grow_lane.sv  One growth lane: root finds, graph queries, edge tokens
// =============================================================================

module cq_grow_lane
  import cq_pkg::*;
  import cq_grow_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic scan,
    input logic flush,

    // pass numbers carried by the requests
    input logic [PASS_W-1:0] find_pass,
    input logic [PASS_W-1:0] link_pass,

    // defect load
    input  logic       load_valid,
    input  cq_vertex_t load_vertex,
    output logic       load_ready,

    // vertices popped for this lane
    input  logic            pop_valid,
    input  cq_grow_vertex_t pop_vertex,
    output logic            pop_ready,

    // fusion and boundary events
    input  logic            link_valid,
    input  logic            link_boundary,
    input  cq_grow_vertex_t link_a,
    input  cq_vertex_t      link_b,
    input  cq_local_edge_e  link_index,
    output logic            link_ready,
    output logic            link_done,
    output logic            links_answered,

    // root table port
    output logic       uf_valid,
    input  logic       uf_ready,
    output cq_uf_req_t uf_req,
    input  logic       uf_rsp_valid,
    // Growth reads only the activity, the end vertex, the join flag and the
    // delta
    /* verilator lint_off UNUSEDSIGNAL */
    input  cq_uf_rsp_t uf_rsp,
    /* verilator lint_on UNUSEDSIGNAL */

    // decoding graph port
    output logic          query_valid,
    output cq_vertex_t    query_vertex,
    input  logic          graph_rsp_valid,
    input  cq_edge_list_t graph_edges,

    // response effects
    output logic                  delta_valid,
    output logic signed     [2:0] delta,
    output logic                  joined_valid,
    output cq_grow_vertex_t       joined_vertex,

    // edge tokens in pop order
    output logic                            token_valid,
    input  logic                            token_ready,
    output logic                            token_read,
    output logic                            token_last,
    output logic                            token_keep,
    output cq_grow_vertex_t                 token_vertex,
    output cq_local_edge_e                  token_index,
    output logic                            token_boundary,
    output logic                            token_dead,
    output logic             [WEIGHT_W-1:0] token_weight,
    output cq_support_bank_t                token_bank,
    output cq_support_word_t                token_word,
    output cq_vertex_t                      token_neighbor,

    // occupancy
    output logic front_idle,
    output logic requests_idle,
    output logic request_held
);

  // ===========================================================================
  // Local types and sizes
  // ===========================================================================

  localparam int RingDepth = GROW_RING_DEPTH;
  localparam int RingIndexWidth = $clog2(RingDepth);
  localparam int RingCountWidth = GROW_RING_COUNT_W;
  localparam int PendDepth = 4;
  localparam int PendCountWidth = $clog2(PendDepth + 1);
  localparam int RequestDepth = GROW_REQUEST_DEPTH;
  localparam int RequestCountWidth = GROW_REQUEST_COUNT_W;

  typedef logic [RingIndexWidth-1:0] ring_index_t;
  typedef logic [RingCountWidth-1:0] ring_count_t;
  typedef logic [LOCAL_EDGES-1:0] edge_mask_t;

  typedef struct packed {
    logic                present;
    logic                boundary;
    logic                dead;
    logic [WEIGHT_W-1:0] weight;
    cq_support_bank_t    bank;
    cq_support_word_t    word;
    cq_vertex_t          neighbor;
  } grow_edge_t;

  typedef grow_edge_t [LOCAL_EDGES-1:0] grow_edges_t;

  typedef struct packed {
    cq_uf_op_e  op;
    cq_vertex_t vertex;
  } request_t;

  // ===========================================================================
  // Root table requests
  // ===========================================================================

  logic                                req_valid_q;
  cq_uf_req_t                          req_q;
  logic                                req_free;
  logic                                req_load;
  cq_uf_req_t                          req_next;
  logic                                find_pop;
  logic                                scan_pop;
  logic                                load_take;
  logic                                link_take;
  logic                                ring_credit;
  logic                                request_push_ready;
  request_t                            request_push_data;
  request_t                            request_pop_data;
  ring_count_t                         ring_count;
  ring_count_t                         finds_in_flight;
  logic        [RequestCountWidth-1:0] request_count;

  // Only the checker reads pop_valid of the request FIFO
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                request_pop_valid;
  /* verilator lint_on UNUSEDSIGNAL */

  assign req_free = !req_valid_q || uf_ready;

  // A popped vertex needs a ring slot that its find answer can always take,
  // and a defect takes its slot at once as a found, active vertex of pass 1.
  // A link goes before a popped vertex, because a held link lets the fusion
  // store fill while a held vertex only delays one find.
  assign ring_credit = ((RingCountWidth + 1)'(finds_in_flight) + (RingCountWidth + 1)'(ring_count)
      < (RingCountWidth + 1)'(RingDepth));
  assign load_ready = req_free && request_push_ready && ring_credit;
  assign pop_ready = scan ? (ring_count != ring_count_t'(RingDepth))
      : (req_free && request_push_ready && !load_valid && !link_valid && ring_credit);
  assign link_ready = req_free && request_push_ready && !load_valid;

  assign find_pop = pop_valid && pop_ready && !scan;
  assign scan_pop = pop_valid && pop_ready && scan;
  assign load_take = load_valid && load_ready;
  assign link_take = link_valid && link_ready;

  always_comb begin
    req_load          = 1'b0;
    req_next          = '0;
    request_push_data = '0;
    if (load_valid && load_ready) begin
      req_load             = 1'b1;
      req_next.op          = UF_DEFECT;
      req_next.a           = load_vertex;
      request_push_data.op = UF_DEFECT;
    end else if (find_pop) begin
      req_load                 = 1'b1;
      req_next.op              = UF_FIND;
      req_next.a               = pop_vertex.vertex;
      req_next.pass            = find_pass;
      req_next.hint_valid      = pop_vertex.hint_valid;
      req_next.hint            = pop_vertex.hint;
      request_push_data.op     = UF_FIND;
      request_push_data.vertex = pop_vertex.vertex;
    end else if (link_take) begin
      req_load                 = 1'b1;
      req_next.op              = link_boundary ? UF_BOUNDARY : UF_UNION;
      req_next.a               = link_a.vertex;
      req_next.b               = link_b;
      req_next.edge_index      = link_index;
      req_next.pass            = link_pass;
      req_next.hint_valid      = link_a.hint_valid;
      req_next.hint            = link_a.hint;
      request_push_data.op     = req_next.op;
      request_push_data.vertex = link_b;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      req_valid_q <= 1'b0;
    end else if (req_free) begin
      req_valid_q <= req_load;
    end
  end

  always_ff @(posedge clk) begin
    if (req_free && req_load) begin
      req_q <= req_next;
    end
  end

  assign uf_valid = req_valid_q;
  assign uf_req   = req_q;

  cq_fifo #(
      .WIDTH($bits(request_t)),
      .DEPTH(RequestDepth)
  ) u_request (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(req_load),
      .push_ready(request_push_ready),
      .push_data (request_push_data),
      .pop_valid (request_pop_valid),
      .pop_ready (uf_rsp_valid),
      .pop_data  (request_pop_data),
      .count     (request_count)
  );

  // ===========================================================================
  // Responses
  // ===========================================================================

  logic        rsp_find;
  logic        rsp_link;
  logic        rsp_active;
  logic        rsp_other;
  ring_count_t links_open;

  assign rsp_find = uf_rsp_valid && (request_pop_data.op == UF_FIND);
  assign rsp_link   = uf_rsp_valid
      && ((request_pop_data.op == UF_UNION) || (request_pop_data.op == UF_BOUNDARY));
  assign rsp_active = uf_rsp.grow_active;

  assign delta_valid = uf_rsp_valid;
  assign delta = uf_rsp.active_delta;
  assign joined_valid = uf_rsp_valid && (request_pop_data.op == UF_UNION) && uf_rsp.joined;
  assign joined_vertex = '{
          hint_valid: 1'b1,
          hint: uf_rsp.root.root,
          vertex: request_pop_data.vertex
      };
  assign link_done = rsp_link;

  // Defects, unions and boundaries still to be answered. The step tail ends
  // in the cycle that answers the last of them. Every request enters the
  // request FIFO and every find is also counted in finds_in_flight, so the
  // open links are the difference and need no counter of their own.
  assign rsp_other = uf_rsp_valid && (request_pop_data.op != UF_FIND);
  assign links_open = ring_count_t'(request_count - RequestCountWidth'(finds_in_flight));
  assign links_answered = (links_open == ring_count_t'(rsp_other));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      finds_in_flight <= '0;
    end else begin
      finds_in_flight <= finds_in_flight + ring_count_t'(find_pop) - ring_count_t'(rsp_find);
    end
  end

  // ===========================================================================
  // Vertex ring
  // ===========================================================================

  // Popped vertices wait here in pop order. The query pointer sends the
  // active ones to the graph, and the head turns each into edge tokens.
  cq_grow_vertex_t                      ring_vertex      [RingDepth];
  logic                                 ring_active      [RingDepth];
  ring_index_t                          ring_head;
  ring_index_t                          ring_query;
  ring_index_t                          ring_tail;
  ring_count_t                          ring_considered;
  logic                                 ring_push;
  cq_grow_vertex_t                      ring_push_vertex;
  logic                                 ring_push_active;
  logic                                 ring_pop;
  logic                                 query_step;
  logic                                 query_issue;
  logic            [  PendCountWidth:0] graph_in_flight;
  logic                                 graph_credit;
  logic                                 query_valid_q;
  cq_vertex_t                           query_vertex_q;
  logic            [PendCountWidth-1:0] pend_count;

  // A flush drops the finds of a pass that will not run. No find answers
  // while the defects load, so a defect never meets an answer here.
  assign ring_push = (scan_pop || load_take || rsp_find) && !flush;
  // A found vertex takes the end of its walk as hint, which lies in its own
  // tree. A defect has none until its first find answers.
  always_comb begin
    if (scan_pop) begin
      ring_push_vertex = pop_vertex;
    end else if (load_take) begin
      ring_push_vertex = '{hint_valid: 1'b0, hint: '0, vertex: load_vertex};
    end else begin
      ring_push_vertex = '{
          hint_valid: 1'b1,
          hint: uf_rsp.root.root,
          vertex: request_pop_data.vertex
      };
    end
  end

  assign ring_push_active = scan_pop || load_take || rsp_active;

  assign graph_credit = ((PendCountWidth + 1)'(pend_count) + graph_in_flight
      < (PendCountWidth + 1)'(PendDepth));
  assign query_step = !flush && (ring_considered != ring_count)
      && (!ring_active[ring_query] || graph_credit);
  assign query_issue = query_step && ring_active[ring_query];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ring_head       <= '0;
      ring_query      <= '0;
      ring_tail       <= '0;
      ring_count      <= '0;
      ring_considered <= '0;
      query_valid_q   <= 1'b0;
      graph_in_flight <= '0;
    end else begin
      if (ring_push) ring_tail <= ring_tail + 1'b1;
      if (query_step) ring_query <= ring_query + 1'b1;
      if (ring_pop) ring_head <= ring_head + 1'b1;
      ring_count      <= ring_count + ring_count_t'(ring_push) - ring_count_t'(ring_pop);
      ring_considered <= ring_considered + ring_count_t'(query_step) - ring_count_t'(ring_pop);
      if (flush) begin
        ring_head       <= ring_tail;
        ring_query      <= ring_tail;
        ring_count      <= '0;
        ring_considered <= '0;
      end
      query_valid_q <= query_issue;
      graph_in_flight <= graph_in_flight + (PendCountWidth + 1)'(query_issue)
          - (PendCountWidth + 1)'(graph_rsp_valid);
    end
  end

  always_ff @(posedge clk) begin
    if (ring_push) begin
      ring_vertex[ring_tail] <= ring_push_vertex;
      ring_active[ring_tail] <= ring_push_active;
    end
    if (query_issue) begin
      query_vertex_q <= ring_vertex[ring_query].vertex;
    end
  end

`ifdef VERILATOR
  // Random start words, as in cq_sram_2p
  initial begin
    longint unsigned                             stream;
    logic            [$bits(cq_grow_vertex_t):0] value;
    stream = cq_sim_pkg::start_stream($sformatf("%m.ring_vertex"));
    for (int entry = 0; entry < RingDepth; entry++) begin
      value              = ($bits(value))'(cq_sim_pkg::start_word(stream, entry, $bits(value)));
      ring_vertex[entry] = value[$bits(cq_grow_vertex_t)-1:0];
      ring_active[entry] = value[$bits(cq_grow_vertex_t)];
    end
  end
`endif

  assign query_valid  = query_valid_q;
  assign query_vertex = query_vertex_q;

  // ===========================================================================
  // Graph responses
  // ===========================================================================

  grow_edges_t pend_push_data;
  grow_edges_t pend_pop_data;
  logic        pend_pop_valid;
  logic        pend_pop_ready;

  // Credits keep the response FIFO from overflowing, so its push_ready is
  // only watched by the checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic        pend_push_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    for (int index = 0; index < LOCAL_EDGES; index++) begin
      pend_push_data[index].present  = graph_edges[index].present;
      pend_push_data[index].boundary = graph_edges[index].boundary;
      pend_push_data[index].dead     = graph_edges[index].dead;
      pend_push_data[index].weight   = graph_edges[index].weight;
      pend_push_data[index].bank     = support_bank(graph_edges[index].addr);
      pend_push_data[index].word     = support_word(graph_edges[index].addr);
      pend_push_data[index].neighbor = graph_edges[index].neighbor;
    end
  end

  cq_fifo #(
      .WIDTH($bits(grow_edges_t)),
      .DEPTH(PendDepth)
  ) u_pend (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(graph_rsp_valid),
      .push_ready(pend_push_ready),
      .push_data (pend_push_data),
      .pop_valid (pend_pop_valid),
      .pop_ready (pend_pop_ready),
      .pop_data  (pend_pop_data),
      .count     (pend_count)
  );

  // ===========================================================================
  // Edge tokens
  // ===========================================================================

  edge_mask_t present_mask;
  edge_mask_t emitted;
  edge_mask_t remaining;
  edge_mask_t pick;
  logic       head_active;
  logic       token_fire;

  // The present bit of the chosen edge was consumed by the mask
  /* verilator lint_off UNUSEDSIGNAL */
  grow_edge_t token_edge;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    for (int index = 0; index < LOCAL_EDGES; index++) begin
      present_mask[index] = pend_pop_data[index].present;
    end
  end

  assign remaining    = present_mask & ~emitted;
  assign pick         = remaining & (~remaining + 1'b1);
  assign head_active  = ring_active[ring_head];

  // An inactive vertex is one token that only sends it back to the FIFO
  assign token_valid  = !flush && (ring_considered != '0) && (!head_active || pend_pop_valid);
  assign token_fire   = token_valid && token_ready;
  assign token_read   = head_active && (remaining != '0);
  assign token_last   = !head_active || ((remaining & ~pick) == '0);
  assign token_keep   = !head_active;
  assign token_vertex = ring_vertex[ring_head];

  // The pend FIFO head of an inactive vertex belongs to a later vertex, or
  // is a stale word that a graph response can overwrite while the token is
  // held. The edge fields stay zero instead, so a held token never changes.
  always_comb begin
    token_edge  = '0;
    token_index = EDGE_NW;
    for (int index = 0; index < LOCAL_EDGES; index++) begin
      if (head_active && pick[index]) begin
        token_edge  = pend_pop_data[index];
        token_index = cq_local_edge_e'(index);
      end
    end
  end

  assign token_boundary = token_edge.boundary;
  assign token_dead     = token_edge.dead;
  assign token_weight   = token_edge.weight;
  assign token_bank     = token_edge.bank;
  assign token_word     = token_edge.word;
  assign token_neighbor = token_edge.neighbor;

  assign ring_pop       = token_fire && token_last;
  assign pend_pop_ready = flush ? pend_pop_valid : (ring_pop && head_active);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      emitted <= '0;
    end else if (flush) begin
      emitted <= '0;
    end else if (token_fire) begin
      emitted <= token_last ? '0 : (emitted | pick);
    end
  end

  // ===========================================================================
  // Occupancy
  // ===========================================================================

  assign front_idle = (ring_count == '0) && (finds_in_flight == '0) && (graph_in_flight == '0)
      && !pend_pop_valid;
  assign requests_idle = !req_valid_q && (request_count == '0);
  assign request_held = req_valid_q;

endmodule
