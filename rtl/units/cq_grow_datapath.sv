// =============================================================================
// cq_grow_datapath.sv  Growth lanes, support table and vertex and event queues
// =============================================================================

module cq_grow_datapath
  import cq_pkg::*;
  import cq_grow_pkg::*;
#(
    parameter int EVENT_DEPTH    = 512,
    parameter int VERTEX_COUNT_W = $clog2(VERTEX_MAX + 1),
    parameter int EVENT_COUNT_W  = $clog2(EVENT_DEPTH + 1),
    parameter int TALLY_W        = $clog2(GROW_LANES + 1)
) (
    input logic clk,
    input logic rst_n,

    // step control
    input  logic                                decode_begin,
    input  logic                                loading,
    input  logic                                scan,
    input  logic                                link_enable,
    input  logic                                dispatch_enable,
    input  logic                                drain,
    input  logic                                survivor_hold,
    input  logic           [VERTEX_COUNT_W-1:0] take_limit,
    input  logic           [        STEP_W-1:0] step,
    input  logic           [        PASS_W-1:0] find_pass,
    input  logic           [        PASS_W-1:0] link_pass,
    input  logic                                pass_begin,
    output cq_pass_steps_t                      next_steps,
    input  logic                                scrub_enable,
    input  logic                                token_enable,

    // defect load
    input  logic       [GROW_LANES-1:0] lane_load_valid,
    output logic       [GROW_LANES-1:0] lane_load_ready,
    input  logic                        load_push,
    input  cq_vertex_t                  load_vertex,

    // root table lanes
    output logic       [GROW_LANES-1:0] uf_valid,
    input  logic       [GROW_LANES-1:0] uf_ready,
    output cq_uf_req_t [GROW_LANES-1:0] uf_req,
    input  logic       [GROW_LANES-1:0] uf_rsp_valid,
    input  cq_uf_rsp_t [GROW_LANES-1:0] uf_rsp,

    // decoding graph lanes
    output logic          [GROW_LANES-1:0] query_valid,
    output cq_vertex_t    [GROW_LANES-1:0] query_vertex,
    input  logic          [GROW_LANES-1:0] graph_rsp_valid,
    input  cq_edge_list_t [GROW_LANES-1:0] graph_edges,

    // full-edge lookups of peeling
    input  logic                               lookup_valid,
    input  logic [LOCAL_EDGES-1:0]             lookup_present,
    input  logic [LOCAL_EDGES-1:0][EDGE_W-1:0] lookup_addr,
    output logic                               lookup_rsp_valid,
    output logic [LOCAL_EDGES-1:0]             lookup_rsp_full,

    // support table state
    output logic sweep_done,
    output logic lap_ok,
    output logic scrub_idle,

    // progress of the pass
    output logic [VERTEX_COUNT_W-1:0]      boundary_count,
    output logic [ EVENT_COUNT_W-1:0]      event_count,
    output logic [       TALLY_W-1:0]      pop_tally,
    output logic [       TALLY_W-1:0]      push_tally,
    output logic                           survivor_push,
    output logic                           event_push_valid,
    output logic                           event_push_ready,
    output logic [    GROW_LANES-1:0]      lane_delta_valid,
    output logic [    GROW_LANES-1:0][2:0] lane_delta,
    output logic [    GROW_LANES-1:0]      lane_joined_valid,
    output logic                           lanes_empty,
    output logic                           dispatch_empty,
    output logic                           links_idle,
    output logic                           links_answered,
    output logic                           requests_done,
    output logic                           join_empty,
    output logic [    GROW_LANES-1:0]      link_done
);

  // ===========================================================================
  // Local types and sizes
  // ===========================================================================

  localparam int CollectDepth = GROW_COLLECT_DEPTH;

  typedef logic [TALLY_W-1:0] tally_t;
  typedef logic [VERTEX_COUNT_W-1:0] vertex_count_t;

  typedef struct packed {
    logic            boundary;
    cq_grow_vertex_t a;
    cq_vertex_t      b;
    cq_local_edge_e  index;
  } event_t;

  typedef struct packed {
    logic                             valid;
    logic [GROW_LANES-1:0]            lanes;
    cq_grow_vertex_t [GROW_LANES-1:0] vertex;
  } vertex_group_t;

  // Fusion store word. A union needs only the address of a and a boundary
  // event has no b, so the hint of a takes the bits left over and the word
  // keeps the width it had without hints.
  localparam int HintWidth = 1 + VERTEX_W;
  localparam int VertexRestWidth = $bits(cq_vertex_t) - VERTEX_W;

  typedef struct packed {
    logic           boundary;
    cq_vertex_t     first;
    cq_vertex_t     second;
    cq_local_edge_e index;
  } event_word_t;

  if (VertexRestWidth < HintWidth) begin : g_hint_guard
    $error("the fusion store word has no room for the hint of a union");
  end

  function automatic event_word_t pack_event(input event_t fusion);
    event_word_t word;
    word.boundary = fusion.boundary;
    word.index    = fusion.index;
    if (fusion.boundary) begin
      word.first  = fusion.a.vertex;
      word.second = {($bits(cq_vertex_t) - HintWidth)'(0), fusion.a.hint_valid, fusion.a.hint};
    end else begin
      word.first  = {VertexRestWidth'({fusion.a.hint_valid, fusion.a.hint}), fusion.a.vertex.addr};
      word.second = fusion.b;
    end
    return word;
  endfunction

  // The layer, row and column of a are left zero in a union, which the root
  // table does not read
  function automatic event_t unpack_event(input event_word_t word);
    event_t                 fusion;
    logic   [HintWidth-1:0] hint;
    fusion          = '0;
    fusion.boundary = word.boundary;
    fusion.index    = word.index;
    if (word.boundary) begin
      fusion.a.vertex = word.first;
      hint            = word.second[HintWidth-1:0];
    end else begin
      fusion.a.vertex.addr = word.first.addr;
      fusion.b             = word.second;
      hint                 = word.first[VERTEX_W+:HintWidth];
    end
    {fusion.a.hint_valid, fusion.a.hint} = hint;
    return fusion;
  endfunction

  typedef struct packed {
    logic                    valid;
    logic [GROW_LANES-1:0]   lanes;
    event_t [GROW_LANES-1:0] events;
  } event_group_t;

  function automatic tally_t tally(input logic [GROW_LANES-1:0] bits);
    tally_t sum;
    sum = '0;
    for (int lane = 0; lane < GROW_LANES; lane++) sum = sum + tally_t'(bits[lane]);
    return sum;
  endfunction

  // ===========================================================================
  // Shared wires
  // ===========================================================================

  logic             [GROW_LANES-1:0]               lane_pop_valid;
  logic             [GROW_LANES-1:0]               lane_pop_ready;
  logic             [GROW_LANES-1:0]               lane_link_valid;
  logic             [GROW_LANES-1:0]               lane_link_ready;
  logic             [GROW_LANES-1:0]               lane_link_done;
  logic             [GROW_LANES-1:0]               lane_links_answered;
  cq_grow_vertex_t  [GROW_LANES-1:0]               lane_joined_vertex;
  logic             [GROW_LANES-1:0]               lane_front_idle;
  logic             [GROW_LANES-1:0]               lane_requests_idle;
  logic             [GROW_LANES-1:0]               lane_request_held;
  logic             [GROW_LANES-1:0]               lane_load_room;

  logic             [GROW_LANES-1:0]               token_valid;
  logic             [GROW_LANES-1:0]               token_ready;
  logic             [GROW_LANES-1:0]               token_read;
  logic             [GROW_LANES-1:0]               token_last;
  logic             [GROW_LANES-1:0]               token_keep;
  cq_grow_vertex_t  [GROW_LANES-1:0]               token_vertex;
  cq_local_edge_e   [GROW_LANES-1:0]               token_index;
  logic             [GROW_LANES-1:0]               token_boundary;
  logic             [GROW_LANES-1:0]               token_dead;
  logic             [GROW_LANES-1:0][WEIGHT_W-1:0] token_weight;
  cq_support_bank_t [GROW_LANES-1:0]               token_bank;
  cq_support_word_t [GROW_LANES-1:0]               token_word;
  cq_vertex_t       [GROW_LANES-1:0]               token_neighbor;

  logic             [GROW_LANES-1:0]               result_valid;
  logic             [GROW_LANES-1:0]               result_last;
  logic             [GROW_LANES-1:0]               result_keep;
  cq_grow_vertex_t  [GROW_LANES-1:0]               result_vertex;
  logic             [GROW_LANES-1:0]               result_event;
  logic             [GROW_LANES-1:0]               result_boundary;
  cq_vertex_t       [GROW_LANES-1:0]               result_neighbor;
  cq_local_edge_e   [GROW_LANES-1:0]               result_index;

  logic             [GROW_LANES-1:0]               boundary_push_valid;
  logic                                            boundary_push_ready;
  cq_grow_vertex_t  [GROW_LANES-1:0]               boundary_push_data;
  logic             [GROW_LANES-1:0]               boundary_pop_valid;
  logic             [GROW_LANES-1:0]               boundary_pop_ready;
  cq_grow_vertex_t  [GROW_LANES-1:0]               boundary_pop_data;

  logic             [GROW_LANES-1:0]               event_push_lanes;
  event_t           [GROW_LANES-1:0]               event_push_data;
  logic             [GROW_LANES-1:0]               event_pop_valid;
  logic             [GROW_LANES-1:0]               event_pop_ready;
  event_t           [GROW_LANES-1:0]               event_pop_data;
  event_word_t      [GROW_LANES-1:0]               event_push_word;
  event_word_t      [GROW_LANES-1:0]               event_pop_word;

  // ===========================================================================
  // Vertex dispatch
  // ===========================================================================

  // Popped groups wait in a two-entry buffer, so the pop depends on its
  // registered count only and not on the lanes. The sort network has a stage
  // of its own behind it.
  localparam int GroupWidth = GROW_LANES + GROW_LANES * $bits(cq_grow_vertex_t);
  localparam int LinkWidth = GROW_LANES + GROW_LANES * $bits(event_t);

  vertex_group_t                    popped;
  vertex_group_t                    sorted;
  cq_grow_vertex_t [GROW_LANES-1:0] sort_vertex;
  logic            [GROW_LANES-1:0] vertex_room;
  logic                             dispatch_ok;
  logic                             dispatch_fire;
  logic                             sorted_free;
  logic                             popped_room;

  // The popped buffer is bounded by its own push_ready, and its count is
  // only watched by the checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic            [           1:0] popped_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic            [           1:0] linking_count;

  assign dispatch_ok     = ((lane_pop_ready & vertex_room & sorted.lanes) == sorted.lanes);
  assign lane_load_ready = lane_load_room & vertex_room;
  assign dispatch_fire   = sorted.valid && dispatch_ok && dispatch_enable && !drain;
  assign sorted_free     = !sorted.valid || dispatch_fire || drain;

  always_comb begin
    for (int lane = 0; lane < GROW_LANES; lane++) begin
      boundary_pop_ready[lane] = popped_room && boundary_pop_valid[lane]
          && (take_limit > vertex_count_t'(lane));
    end
  end

  assign pop_tally = tally(boundary_pop_ready);

  cq_fifo #(
      .WIDTH(GroupWidth),
      .DEPTH(2)
  ) u_popped (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(pop_tally != '0),
      .push_ready(popped_room),
      .push_data ({boundary_pop_ready, boundary_pop_data}),
      .pop_valid (popped.valid),
      .pop_ready (sorted_free),
      .pop_data  ({popped.lanes, popped.vertex}),
      .count     (popped_count)
  );

  // Optimal network for four keys, an empty slot sorting last
  always_comb begin
    logic            [GROW_LANES-1:0][VERTEX_W:0] key;
    cq_grow_vertex_t [GROW_LANES-1:0]             item;
    int                                           pairs[5][2];

    pairs = '{'{0, 1}, '{2, 3}, '{0, 2}, '{1, 3}, '{1, 2}};
    for (int lane = 0; lane < GROW_LANES; lane++) begin
      key[lane]  = {!popped.lanes[lane], popped.vertex[lane].vertex.addr};
      item[lane] = popped.vertex[lane];
    end
    for (int pair = 0; pair < 5; pair++) begin
      int low;
      int high;
      low  = pairs[pair][0];
      high = pairs[pair][1];
      if (key[low] > key[high]) begin
        {key[low], key[high]}   = {key[high], key[low]};
        {item[low], item[high]} = {item[high], item[low]};
      end
    end
    sort_vertex = item;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sorted.valid <= 1'b0;
    end else if (drain) begin
      sorted.valid <= 1'b0;
    end else if (sorted_free) begin
      sorted.valid <= popped.valid;
    end
  end

  always_ff @(posedge clk) begin
    if (sorted_free) begin
      sorted.lanes  <= popped.lanes;
      sorted.vertex <= sort_vertex;
    end
  end

  assign lane_pop_valid = dispatch_fire ? sorted.lanes : '0;

  // ===========================================================================
  // Release floor of the defect load
  // ===========================================================================

  // Pass 1 runs beside the load, and a union may not name a vertex whose
  // defect request is still to be accepted. An event leaves once both ends
  // are below the floor, the lowest address that may still be loaded. The
  // floor only rises within a decode, so its register is one cycle late and
  // safe.
  typedef logic [VERTEX_W:0] floor_t;

  logic   [  VERTEX_W-1:0] last_loaded;
  floor_t                  floor_next;
  floor_t                  release_floor;
  logic   [GROW_LANES-1:0] pop_clear;
  logic   [GROW_LANES-1:0] pop_released;
  logic   [GROW_LANES-1:0] push_released;

  always_comb begin
    floor_next = loading ? floor_t'(last_loaded) + 1'b1 : '1;
    for (int lane = 0; lane < GROW_LANES; lane++) begin
      if (uf_valid[lane] && (uf_req[lane].op == UF_DEFECT)
          && (floor_t'(uf_req[lane].a.addr) < floor_next)) begin
        floor_next = floor_t'(uf_req[lane].a.addr);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || decode_begin) begin
      last_loaded   <= '0;
      release_floor <= '0;
    end else begin
      if (load_push) last_loaded <= load_vertex.addr;
      release_floor <= floor_next;
    end
  end

  // Store pops stay a prefix of the lanes
  always_comb begin
    logic clear_so_far;
    clear_so_far = 1'b1;
    for (int lane = 0; lane < GROW_LANES; lane++) begin
      pop_clear[lane] = (floor_t'(event_pop_data[lane].a.vertex.addr) < release_floor)
          && (event_pop_data[lane].boundary
              || (floor_t'(event_pop_data[lane].b.addr) < release_floor));
      push_released[lane] = (floor_t'(result_vertex[lane].vertex.addr) < release_floor)
          && (result_boundary[lane] || (floor_t'(result_neighbor[lane].addr) < release_floor));
      clear_so_far = clear_so_far && pop_clear[lane];
      pop_released[lane] = clear_so_far;
    end
  end

  // ===========================================================================
  // Event dispatch
  // ===========================================================================

  event_group_t                  linking;
  logic         [GROW_LANES-1:0] join_room;
  logic                          link_fire;
  logic                          linking_room;
  logic                          bypass;
  logic         [GROW_LANES-1:0] linking_push_lanes;
  event_t       [GROW_LANES-1:0] linking_push_data;

  assign link_fire = linking.valid
      && ((lane_link_ready & join_room & linking.lanes) == linking.lanes);
  assign event_pop_ready = (link_enable && linking_room) ? (event_pop_valid & pop_released) : '0;

  // A group that finds the store and the linking buffer empty skips the
  // store, which saves its two-cycle read
  assign bypass = link_enable && (result_event != '0) && (event_count == '0)
      && (linking_count == '0) && ((result_event & ~push_released) == '0);
  assign linking_push_lanes = bypass ? result_event : event_pop_ready;
  assign linking_push_data = bypass ? event_push_data : event_pop_data;

  cq_fifo #(
      .WIDTH(LinkWidth),
      .DEPTH(2)
  ) u_linking (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(linking_push_lanes != '0),
      .push_ready(linking_room),
      .push_data ({linking_push_lanes, linking_push_data}),
      .pop_valid (linking.valid),
      .pop_ready (link_fire),
      .pop_data  ({linking.lanes, linking.events}),
      .count     (linking_count)
  );

  assign lane_link_valid = link_fire ? linking.lanes : '0;

  // ===========================================================================
  // Load groups
  // ===========================================================================

  // Defects are dealt to the lanes in turn, and the defects of one round
  // form one collector group, so that survivors of pass 1 keep the load
  // order. A round closes at lane 3 or in the first cycle without a load,
  // long before the first result of its defects.
  logic [GROW_LANES-1:0] load_lanes_q;
  logic [GROW_LANES-1:0] load_group_lanes;
  logic                  load_group_close;
  logic                  vertex_group_valid;
  logic [GROW_LANES-1:0] vertex_group_lanes;

  assign load_group_lanes = load_lanes_q | lane_load_valid;
  assign load_group_close = (load_group_lanes != '0)
      && (!load_push || lane_load_valid[GROW_LANES-1]);
  assign vertex_group_valid = dispatch_fire || load_group_close;
  assign vertex_group_lanes = dispatch_fire ? sorted.lanes : load_group_lanes;

  always_ff @(posedge clk) begin
    if (!rst_n || decode_begin) begin
      load_lanes_q <= '0;
    end else if (load_group_close) begin
      load_lanes_q <= '0;
    end else begin
      load_lanes_q <= load_group_lanes;
    end
  end

  // ===========================================================================
  // Lanes
  // ===========================================================================

  for (genvar lane = 0; lane < GROW_LANES; lane++) begin : g_lane
    cq_grow_lane u_lane (
        .clk            (clk),
        .rst_n          (rst_n),
        .scan           (scan),
        .flush          (drain),
        .find_pass      (find_pass),
        .link_pass      (link_pass),
        .load_valid     (lane_load_valid[lane]),
        .load_vertex    (load_vertex),
        .load_ready     (lane_load_room[lane]),
        .pop_valid      (lane_pop_valid[lane]),
        .pop_vertex     (sorted.vertex[lane]),
        .pop_ready      (lane_pop_ready[lane]),
        .link_valid     (lane_link_valid[lane]),
        .link_boundary  (linking.events[lane].boundary),
        .link_a         (linking.events[lane].a),
        .link_b         (linking.events[lane].b),
        .link_index     (linking.events[lane].index),
        .link_ready     (lane_link_ready[lane]),
        .link_done      (lane_link_done[lane]),
        .links_answered (lane_links_answered[lane]),
        .uf_valid       (uf_valid[lane]),
        .uf_ready       (uf_ready[lane]),
        .uf_req         (uf_req[lane]),
        .uf_rsp_valid   (uf_rsp_valid[lane]),
        .uf_rsp         (uf_rsp[lane]),
        .query_valid    (query_valid[lane]),
        .query_vertex   (query_vertex[lane]),
        .graph_rsp_valid(graph_rsp_valid[lane]),
        .graph_edges    (graph_edges[lane]),
        .delta_valid    (lane_delta_valid[lane]),
        .delta          (lane_delta[lane]),
        .joined_valid   (lane_joined_valid[lane]),
        .joined_vertex  (lane_joined_vertex[lane]),
        .token_valid    (token_valid[lane]),
        .token_ready    (token_ready[lane]),
        .token_read     (token_read[lane]),
        .token_last     (token_last[lane]),
        .token_keep     (token_keep[lane]),
        .token_vertex   (token_vertex[lane]),
        .token_index    (token_index[lane]),
        .token_boundary (token_boundary[lane]),
        .token_dead     (token_dead[lane]),
        .token_weight   (token_weight[lane]),
        .token_bank     (token_bank[lane]),
        .token_word     (token_word[lane]),
        .token_neighbor (token_neighbor[lane]),
        .front_idle     (lane_front_idle[lane]),
        .requests_idle  (lane_requests_idle[lane]),
        .request_held   (lane_request_held[lane])
    );
  end

  // ===========================================================================
  // Support table
  // ===========================================================================

  logic           support_busy;
  cq_pass_steps_t need;
  cq_pass_steps_t pass_steps;

  cq_grow_support u_support (
      .clk             (clk),
      .rst_n           (rst_n),
      .sweep_done      (sweep_done),
      .decode_begin    (decode_begin),
      .lap_ok          (lap_ok),
      .scrub_enable    (scrub_enable),
      .scrub_idle      (scrub_idle),
      .step            (step),
      .pass_steps      (pass_steps),
      .token_enable    (token_enable),
      .token_scan      (scan),
      .token_valid     (token_valid),
      .token_ready     (token_ready),
      .token_read      (token_read),
      .token_last      (token_last),
      .token_keep      (token_keep),
      .token_vertex    (token_vertex),
      .token_index     (token_index),
      .token_boundary  (token_boundary),
      .token_dead      (token_dead),
      .token_weight    (token_weight),
      .token_bank      (token_bank),
      .token_word      (token_word),
      .token_neighbor  (token_neighbor),
      .busy            (support_busy),
      .need            (need),
      .result_valid    (result_valid),
      .result_last     (result_last),
      .result_keep     (result_keep),
      .result_vertex   (result_vertex),
      .result_event    (result_event),
      .result_boundary (result_boundary),
      .result_neighbor (result_neighbor),
      .result_index    (result_index),
      .lookup_valid    (lookup_valid),
      .lookup_present  (lookup_present),
      .lookup_addr     (lookup_addr),
      .lookup_rsp_valid(lookup_rsp_valid),
      .lookup_rsp_full (lookup_rsp_full)
  );

  cq_grow_collapse u_collapse (
      .clk         (clk),
      .rst_n       (rst_n),
      .decode_begin(decode_begin),
      .pass_begin  (pass_begin),
      .need        (need),
      .link_done   (lane_link_done),
      .link_rsp    (uf_rsp),
      .next_steps  (next_steps),
      .pass_steps  (pass_steps)
  );

  // ===========================================================================
  // Result order
  // ===========================================================================

  logic                             vertex_out_valid;
  logic            [GROW_LANES-1:0] vertex_out_push;
  cq_grow_vertex_t [GROW_LANES-1:0] vertex_out_data;
  logic                             vertex_out_ready;
  logic                             vertex_empty;
  logic                             join_out_valid;
  logic            [GROW_LANES-1:0] join_out_push;
  cq_grow_vertex_t [GROW_LANES-1:0] join_out_data;
  logic                             join_out_ready;

  cq_grow_collect #(
      .WIDTH($bits(cq_grow_vertex_t)),
      .LANES(GROW_LANES),
      .DEPTH(CollectDepth)
  ) u_vertex_collect (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear      (drain),
      .group_valid(vertex_group_valid),
      .group_lanes(vertex_group_lanes),
      .lane_room  (vertex_room),
      .item_valid (result_valid & result_last),
      .item_push  (result_keep),
      .item_data  (result_vertex),
      .out_valid  (vertex_out_valid),
      .out_push   (vertex_out_push),
      .out_data   (vertex_out_data),
      .out_ready  (vertex_out_ready),
      .empty      (vertex_empty)
  );

  cq_grow_collect #(
      .WIDTH($bits(cq_grow_vertex_t)),
      .LANES(GROW_LANES),
      .DEPTH(CollectDepth)
  ) u_join_collect (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear      (1'b0),
      .group_valid(link_fire),
      .group_lanes(linking.lanes),
      .lane_room  (join_room),
      .item_valid (lane_link_done),
      .item_push  (lane_joined_valid),
      .item_data  (lane_joined_vertex),
      .out_valid  (join_out_valid),
      .out_push   (join_out_push),
      .out_data   (join_out_data),
      .out_ready  (join_out_ready),
      .empty      (join_empty)
  );

  // ===========================================================================
  // Boundary FIFO
  // ===========================================================================

  // Survivors go before joined members when both are waiting. Survivors of
  // the next pass are held until the joined vertices of the step before are
  // in, so each step keeps its vertices ahead of the next.
  logic survivor_ready;

  assign survivor_ready = vertex_out_valid && !survivor_hold;

  always_comb begin
    boundary_push_valid = '0;
    boundary_push_data  = '0;
    if (survivor_ready) begin
      boundary_push_valid = vertex_out_push;
      boundary_push_data  = vertex_out_data;
    end else if (join_out_valid) begin
      boundary_push_valid = join_out_push;
      boundary_push_data  = join_out_data;
    end
  end

  assign vertex_out_ready = !survivor_hold && boundary_push_ready;
  assign join_out_ready   = !survivor_ready && boundary_push_ready;

  cq_grow_wide_queue #(
      .WIDTH($bits(cq_grow_vertex_t)),
      .DEPTH(VERTEX_MAX),
      .LANES(GROW_LANES)
  ) u_boundary (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (decode_begin),
      .push_valid(boundary_push_valid),
      .push_ready(boundary_push_ready),
      .push_data (boundary_push_data),
      .pop_valid (boundary_pop_valid),
      .pop_ready (boundary_pop_ready),
      .pop_data  (boundary_pop_data),
      .count     (boundary_count)
  );

  // ===========================================================================
  // Fusion store
  // ===========================================================================

  // A cycle's events are stored together or dropped together, and a drop in a
  // pass is repaired by the recovery scan
  always_comb begin
    for (int lane = 0; lane < GROW_LANES; lane++) begin
      event_push_data[lane].boundary = result_boundary[lane];
      event_push_data[lane].a        = result_vertex[lane];
      event_push_data[lane].b        = result_neighbor[lane];
      event_push_data[lane].index    = result_index[lane];
    end
  end

  assign event_push_lanes = bypass ? '0 : result_event;
  assign event_push_valid = |event_push_lanes;

  always_comb begin
    for (int lane = 0; lane < GROW_LANES; lane++) begin
      event_push_word[lane] = pack_event(event_push_data[lane]);
      event_pop_data[lane]  = unpack_event(event_pop_word[lane]);
    end
  end

  cq_grow_wide_queue #(
      .WIDTH($bits(event_word_t)),
      .DEPTH(EVENT_DEPTH),
      .LANES(GROW_LANES)
  ) u_event (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (1'b0),
      .push_valid(event_push_lanes),
      .push_ready(event_push_ready),
      .push_data (event_push_word),
      .pop_valid (event_pop_valid),
      .pop_ready (event_pop_ready),
      .pop_data  (event_pop_word),
      .count     (event_count)
  );

  // ===========================================================================
  // Progress
  // ===========================================================================

  assign lanes_empty    = (&lane_front_idle) && !support_busy && vertex_empty;
  assign dispatch_empty = !popped.valid && !sorted.valid;
  assign requests_done  = (&lane_requests_idle) && join_empty && !linking.valid;
  assign links_idle     = !linking.valid && !(|lane_request_held);
  assign links_answered = &lane_links_answered;
  assign push_tally     = boundary_push_ready ? tally(boundary_push_valid) : '0;
  assign survivor_push  = survivor_ready && vertex_out_ready && (vertex_out_push != '0);
  assign link_done      = lane_link_done;

endmodule
