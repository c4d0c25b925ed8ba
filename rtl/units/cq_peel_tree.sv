// =============================================================================
// cq_peel_tree.sv  Breadth-first trees of the clusters in flight
// =============================================================================

module cq_peel_tree
  import cq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // decode control
    input  logic decode_begin,
    output logic lap_ok,
    input  logic scrub_enable,
    output logic scrub_idle,

    // handled check on the root table root of a cluster
    input  logic                check_valid,
    input  logic [VERTEX_W-1:0] check_addr,
    output logic                check_visited,

    // cluster start
    input  logic                             start_valid,
    output logic                             start_ready,
    input  logic           [PEEL_SLOT_W-1:0] start_slot,
    input  cq_vertex_t                       start_root,
    input  logic                             start_anchor,
    input  cq_local_edge_e                   start_anchor_index,
    input  logic           [   VERTEX_W-1:0] start_size,

    // finished trees, in the order their last vertex was written
    output logic                   built_valid,
    output logic [PEEL_SLOT_W-1:0] built_slot,
    output logic [   VERTEX_W-1:0] built_base,
    output logic [     SIZE_W-1:0] built_size,
    output logic                   busy,

    // defect-bit finds, answered in request order
    output logic       find_valid,
    input  logic       find_ready,
    output cq_vertex_t find_vertex,
    input  logic       find_rsp_valid,
    input  logic       find_rsp_defect,

    // decoding graph, shared with the reverse pass
    output logic          graph_valid,
    output cq_vertex_t    graph_vertex,
    input  logic          graph_rsp_valid,
    input  cq_edge_list_t graph_edges,
    input  logic          reverse_query,

    // full-edge lookups
    output logic                               lookup_valid,
    input  logic                               lookup_ready,
    output logic [LOCAL_EDGES-1:0]             lookup_present,
    output logic [LOCAL_EDGES-1:0][EDGE_W-1:0] lookup_addr,
    input  logic                               lookup_rsp_valid,
    input  logic [LOCAL_EDGES-1:0]             lookup_rsp_full,

    // visit list read port, the reverse pass first
    input  logic                     reverse_read,
    input  logic      [VERTEX_W-1:0] reverse_index,
    output cq_visit_t                visit_data
);

  // ===========================================================================
  // Local types and sizes
  // ===========================================================================

  // Visited marks are valid when their tag equals the decode generation. The
  // scrub rewrites every mark between decodes within LapLimit decodes.
  localparam int GenWidth = 8;
  localparam int LapLimit = 2 ** (GenWidth - 1) - 1;
  localparam int MarkBanks = 4;
  localparam int MarkBankWidth = $clog2(MarkBanks);
  localparam int MarkWords = (VERTEX_MAX + MarkBanks - 1) / MarkBanks;
  localparam int MarkWordWidth = $clog2(MarkWords);
  localparam int Slots = PEEL_TREES;
  localparam int ExpandDepth = 4;
  localparam int ExpandCountWidth = $clog2(ExpandDepth + 1);
  localparam int ExpandStages = 6;
  localparam int LookupDepth = EDGE_LOOKUP_DEPTH;
  localparam int LookupCountWidth = $clog2(LookupDepth + 1);
  localparam int PendingDepth = LookupDepth + 3;
  localparam int PendingIndexWidth = $clog2(PendingDepth);
  localparam int PendingCountWidth = $clog2(PendingDepth + 1);
  localparam int AppendDepth = 8;
  localparam int AppendCountWidth = $clog2(AppendDepth + 1);
  localparam int TokenStages = 4;
  localparam int OpenWidth = $clog2(ExpandDepth + PendingDepth + TokenStages + 1);

  typedef logic [GenWidth-1:0] gen_t;
  typedef logic [MarkBankWidth-1:0] mark_bank_t;
  typedef logic [MarkWordWidth-1:0] mark_word_t;
  typedef logic [VERTEX_W-1:0] index_t;
  typedef logic [SIZE_W-1:0] count_t;
  typedef logic [PEEL_SLOT_W-1:0] slot_t;
  typedef logic [LOCAL_EDGES-1:0] edge_mask_t;
  typedef logic [PendingIndexWidth-1:0] pending_index_t;
  typedef logic [OpenWidth-1:0] open_t;

  localparam mark_word_t LastMarkWord = mark_word_t'(MarkWords - 1);

  typedef struct packed {
    slot_t                              slot;
    index_t                             index;
    edge_mask_t                         mask;
    cq_vertex_t [LOCAL_EDGES-1:0]       neighbors;
    logic [LOCAL_EDGES-1:0][EDGE_W-1:0] addrs;
  } expand_t;

  typedef struct packed {
    slot_t                        slot;
    index_t                       index;
    edge_mask_t                   mask;
    cq_vertex_t [LOCAL_EDGES-1:0] neighbors;
  } pending_t;

  typedef struct packed {
    logic           valid;
    logic           last;
    slot_t          slot;
    index_t         parent;
    cq_local_edge_e index;
    cq_vertex_t     neighbor;
  } token_t;

  typedef struct packed {
    logic   valid;
    index_t index;
  } mark_t;

  typedef struct packed {
    slot_t          slot;
    index_t         index;
    cq_vertex_t     vertex;
    index_t         parent;
    logic           edge_valid;
    cq_local_edge_e edge_index;
  } append_t;

  typedef struct packed {
    append_t entry;
    logic    defect;
  } complete_t;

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

  function automatic mark_word_t mark_word(input index_t index);
    return mark_word_t'(index >> MarkBankWidth);
  endfunction

  // ===========================================================================
  // Generation and scrub
  // ===========================================================================

  gen_t       gen;
  gen_t       lap_gen;
  gen_t       next_age;
  logic       swept;
  mark_word_t scrub_word;
  logic       scrub_write;

  // Nothing reads the marks between decodes, so the scrub writes blindly. It
  // writes one word of every bank per cycle, so that its first lap after
  // reset ends before the support table sweep and the first decode does not
  // wait for it.
  assign scrub_write = scrub_enable;
  assign next_age    = gen + 1'b1 - lap_gen;
  assign lap_ok      = swept && (next_age <= gen_t'(LapLimit));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      gen        <= '0;
      lap_gen    <= '0;
      swept      <= 1'b0;
      scrub_word <= '0;
    end else begin
      if (decode_begin) begin
        gen <= gen + 1'b1;
      end
      if (scrub_write) begin
        if (scrub_word == LastMarkWord) begin
          scrub_word <= '0;
          lap_gen    <= gen;
          swept      <= 1'b1;
        end else begin
          scrub_word <= scrub_word + 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // Memories
  // ===========================================================================

  logic       [MarkBanks-1:0] visited_read_q;
  mark_word_t                 visited_read_word_q;
  mark_bank_t                 visited_read_bank_q;
  mark_bank_t                 visited_bank_q       [SRAM_LATENCY];
  gen_t                       visited_data         [   MarkBanks];
  logic       [MarkBanks-1:0] visited_match;
  logic                       visited_hit;
  logic       [MarkBanks-1:0] visited_write_q;
  mark_word_t                 visited_write_word_q;
  gen_t                       visited_write_data_q;

  logic                       visit_read_q;
  index_t                     visit_read_addr_q;
  logic                       visit_write_q;
  index_t                     visit_write_addr_q;
  cq_visit_t                  visit_write_data_q;

  // Marks interleaved by the low bits of the vertex index
  for (genvar bank = 0; bank < MarkBanks; bank++) begin : g_visited
    cq_sram_2p #(
        .WORDS(MarkWords),
        .WIDTH(GenWidth)
    ) u_visited (
        .clk          (clk),
        .read_enable  (visited_read_q[bank]),
        .read_address (visited_read_word_q),
        .read_data    (visited_data[bank]),
        .write_enable (visited_write_q[bank]),
        .write_address(visited_write_word_q),
        .write_data   (visited_write_data_q)
    );

    assign visited_match[bank] = (visited_data[bank] == gen);
  end

  cq_sram_2p #(
      .WORDS(VERTEX_MAX),
      .WIDTH($bits(cq_visit_t))
  ) u_visit (
      .clk          (clk),
      .read_enable  (visit_read_q),
      .read_address (visit_read_addr_q),
      .read_data    (visit_data),
      .write_enable (visit_write_q),
      .write_address(visit_write_addr_q),
      .write_data   (visit_write_data_q)
  );

  always_ff @(posedge clk) begin
    visited_bank_q[0] <= visited_read_bank_q;
    for (int stage = 1; stage < SRAM_LATENCY; stage++) begin
      visited_bank_q[stage] <= visited_bank_q[stage-1];
    end
  end

  assign visited_hit   = visited_match[visited_bank_q[SRAM_LATENCY-1]];
  assign check_visited = visited_hit;

  // ===========================================================================
  // Slots
  // ===========================================================================

  logic      [Slots-1:0] building;
  index_t                slot_base        [Slots];
  count_t                slot_head        [Slots];
  count_t                slot_tail        [Slots];
  count_t                slot_written     [Slots];
  open_t                 slot_open        [Slots];
  index_t                alloc;

  logic      [Slots-1:0] eligible;
  logic      [Slots-1:0] finished;
  logic                  expand_issue;
  slot_t                 expand_slot;
  logic                  built_found;
  logic                  append;
  slot_t                 append_slot;
  logic                  complete_write;
  append_t               wait_head;
  complete_t             complete_head;
  logic                  close_skip;
  slot_t                 close_skip_slot;
  logic                  close_empty;
  slot_t                 close_empty_slot;
  logic                  close_token;
  slot_t                 close_token_slot;

  // A tree is complete once its search has ended. Every vertex has been
  // expanded, none waits on a lookup or a token, and every append has been
  // written back with its defect bit.
  always_comb begin
    for (int slot = 0; slot < Slots; slot++) begin
      eligible[slot] = building[slot] && (slot_head[slot] != slot_tail[slot]);
      finished[slot] = building[slot] && (slot_head[slot] == slot_tail[slot])
          && (slot_open[slot] == '0) && (slot_written[slot] == slot_tail[slot]);
    end
  end

  // Lowest slot first, for expansions and for finished trees alike
  always_comb begin
    expand_slot = '0;
    for (int slot = Slots - 1; slot >= 0; slot--) begin
      if (eligible[slot]) expand_slot = slot_t'(slot);
    end
    built_slot  = '0;
    built_found = 1'b0;
    for (int slot = Slots - 1; slot >= 0; slot--) begin
      if (finished[slot]) begin
        built_slot  = slot_t'(slot);
        built_found = 1'b1;
      end
    end
  end

  assign built_valid = built_found;
  assign built_base  = slot_base[built_slot];
  assign built_size  = slot_tail[built_slot];

  // The cluster size only reserves the visit range of the tree
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      building <= '0;
      alloc    <= '0;
    end else begin
      if (decode_begin) alloc <= '0;
      if (built_found) building[built_slot] <= 1'b0;
      if (start_valid) begin
        building[start_slot] <= 1'b1;
        alloc                <= alloc + start_size;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int slot = 0; slot < Slots; slot++) begin
      if (start_valid && (start_slot == slot_t'(slot))) begin
        slot_base[slot]    <= alloc;
        slot_head[slot]    <= '0;
        slot_tail[slot]    <= count_t'(1);
        slot_written[slot] <= '0;
      end else begin
        if (expand_issue && (expand_slot == slot_t'(slot))) begin
          slot_head[slot] <= slot_head[slot] + 1'b1;
        end
        if (append && (append_slot == slot_t'(slot))) begin
          slot_tail[slot] <= slot_tail[slot] + 1'b1;
        end
        if (complete_write && (complete_head.entry.slot == slot_t'(slot))) begin
          slot_written[slot] <= slot_written[slot] + 1'b1;
        end
      end
    end
  end

`ifdef VERILATOR
  // Random start words, as in cq_sram_2p
  initial begin
    longint unsigned stream;
    logic [VERTEX_W+3*SIZE_W-1:0] value;
    stream = cq_sim_pkg::start_stream($sformatf("%m.slot_base"));
    for (int slot = 0; slot < Slots; slot++) begin
      value              = ($bits(value))'(cq_sim_pkg::start_word(stream, slot, $bits(value)));
      slot_base[slot]    = value[VERTEX_W-1:0];
      slot_head[slot]    = value[VERTEX_W+:SIZE_W];
      slot_tail[slot]    = value[VERTEX_W+SIZE_W+:SIZE_W];
      slot_written[slot] = value[VERTEX_W+2*SIZE_W+:SIZE_W];
    end
  end
`endif

  // Open vertices, from expansion until every edge of the vertex is resolved
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int slot = 0; slot < Slots; slot++) slot_open[slot] <= '0;
    end else begin
      for (int slot = 0; slot < Slots; slot++) begin
        slot_open[slot] <= slot_open[slot]
            + OpenWidth'(expand_issue && (expand_slot == slot_t'(slot)))
            - OpenWidth'(close_skip && (close_skip_slot == slot_t'(slot)))
            - OpenWidth'(close_empty && (close_empty_slot == slot_t'(slot)))
            - OpenWidth'(close_token && (close_token_slot == slot_t'(slot)));
      end
    end
  end

  // ===========================================================================
  // Expansion
  // ===========================================================================

  logic           [ExpandCountWidth-1:0] expand_in_flight;
  logic           [    ExpandStages-1:0] expand_stages_q;
  slot_t                                 expand_slot_q       [    ExpandStages];
  index_t                                expand_index_q      [    ExpandStages];
  logic                                  expand_skip_q       [3:ExpandStages-1];
  cq_local_edge_e                        expand_skip_index_q [3:ExpandStages-1];
  logic                                  expand_data;
  logic                                  expand_push_valid;
  expand_t                               expand_push_data;
  logic                                  expand_pop_valid;
  logic                                  expand_pop_ready;
  expand_t                               expand_pop_data;
  logic           [ExpandCountWidth-1:0] expand_count;
  index_t                                expand_addr;
  logic                                  graph_valid_q;
  cq_vertex_t                            graph_vertex_q;

  // Credits keep these FIFOs from overflowing, so their push_ready is only
  // watched by the checker.
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                  expand_push_ready;
  logic                                  append_push_ready;
  logic                                  wait_push_ready;
  logic                                  complete_push_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  // Credits cover every vertex between the visit read and the FIFO
  assign expand_issue = (|eligible) && !reverse_read
      && ((ExpandCountWidth + 1)'(expand_count) + (ExpandCountWidth + 1)'(expand_in_flight)
          < (ExpandCountWidth + 1)'(ExpandDepth));
  assign expand_addr = slot_base[expand_slot] + index_t'(slot_head[expand_slot]);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      expand_in_flight <= '0;
      expand_stages_q  <= '0;
    end else begin
      expand_in_flight <= expand_in_flight + ExpandCountWidth'(expand_issue)
          - ExpandCountWidth'(expand_stages_q[ExpandStages-1]);
      expand_stages_q <= {expand_stages_q[ExpandStages-2:0], expand_issue};
    end
  end

  // The visit data arrives in the third stage, the graph answer in the sixth
  assign expand_data = expand_stages_q[2];

  always_ff @(posedge clk) begin
    expand_slot_q[0]  <= expand_slot;
    expand_index_q[0] <= expand_addr;
    for (int stage = 1; stage < ExpandStages; stage++) begin
      expand_slot_q[stage]  <= expand_slot_q[stage-1];
      expand_index_q[stage] <= expand_index_q[stage-1];
    end
    expand_skip_q[3]       <= visit_data.edge_valid;
    expand_skip_index_q[3] <= visit_data.edge_index;
    for (int stage = 4; stage < ExpandStages; stage++) begin
      expand_skip_q[stage]       <= expand_skip_q[stage-1];
      expand_skip_index_q[stage] <= expand_skip_index_q[stage-1];
    end
  end

  // Expansion and reverse pass never read the visit list in the same cycle,
  // so their graph queries never meet.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      graph_valid_q <= 1'b0;
    end else begin
      graph_valid_q <= expand_data || reverse_query;
    end
  end

  always_ff @(posedge clk) begin
    graph_vertex_q <= visit_data.vertex;
  end

  assign graph_valid  = graph_valid_q;
  assign graph_vertex = graph_vertex_q;

  // Boundary edges and the tree edge back to the parent are never followed
  always_comb begin
    expand_push_data       = '0;
    expand_push_data.slot  = expand_slot_q[ExpandStages-1];
    expand_push_data.index = expand_index_q[ExpandStages-1];
    for (int index = 0; index < LOCAL_EDGES; index++) begin
      expand_push_data.mask[index] = graph_edges[index].present && !graph_edges[index].boundary
          && !(expand_skip_q[ExpandStages-1]
               && (expand_skip_index_q[ExpandStages-1] == cq_local_edge_e'(index)));
      expand_push_data.neighbors[index] = graph_edges[index].neighbor;
      expand_push_data.addrs[index] = graph_edges[index].addr;
    end
  end

  assign expand_push_valid = expand_stages_q[ExpandStages-1] && graph_rsp_valid;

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
  // Lookups
  // ===========================================================================

  pending_t                                           pending_q          [PendingDepth];
  edge_mask_t                                         pending_full_q     [PendingDepth];
  pending_index_t                                     pending_alloc;
  pending_index_t                                     pending_answer;
  pending_index_t                                     pending_pop;
  logic           [PendingCountWidth-1:0]             pending_count;
  logic           [PendingCountWidth-1:0]             answered_count;
  logic           [ LookupCountWidth-1:0]             lookup_outstanding;
  logic                                               lookup_credit;
  logic                                               lookup_accept;
  logic                                               lookup_load;
  logic                                               lookup_drop;
  logic                                               request_valid_q;
  edge_mask_t                                         request_present_q;
  logic           [      LOCAL_EDGES-1:0][EDGE_W-1:0] request_addr_q;
  logic                                               pending_pop_fire;

  function automatic pending_index_t pending_next(pending_index_t index);
    return (index == pending_index_t'(PendingDepth - 1)) ? '0 : index + 1'b1;
  endfunction

  // A vertex with no edge left to follow needs no lookup
  assign lookup_drop = expand_pop_valid && (expand_pop_data.mask == '0);
  assign close_skip = lookup_drop;
  assign close_skip_slot = expand_pop_data.slot;

  // The request waits in its register until a credit is free. A credit
  // returned by a response is reused in the same cycle, which keeps one
  // lookup per cycle at the fixed latency. The valid therefore depends on
  // rsp_valid, a flop in the support table.
  assign lookup_credit = (lookup_outstanding != LookupCountWidth'(LookupDepth)) || lookup_rsp_valid;
  assign lookup_accept = lookup_valid && lookup_ready;

  // Pending entries cover the request register, the lookups outstanding and
  // one answered entry. One more is needed because a popped entry frees its
  // place a cycle later.
  assign lookup_load = expand_pop_valid && !lookup_drop
      && (!request_valid_q || lookup_accept)
      && (pending_count != PendingCountWidth'(PendingDepth));
  assign expand_pop_ready = lookup_drop || lookup_load;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      request_valid_q    <= 1'b0;
      lookup_outstanding <= '0;
    end else begin
      if (lookup_load) begin
        request_valid_q <= 1'b1;
      end else if (lookup_accept) begin
        request_valid_q <= 1'b0;
      end
      lookup_outstanding <= lookup_outstanding + LookupCountWidth'(lookup_accept)
          - LookupCountWidth'(lookup_rsp_valid);
    end
  end

  always_ff @(posedge clk) begin
    if (lookup_load) begin
      request_present_q <= expand_pop_data.mask;
      request_addr_q    <= expand_pop_data.addrs;
    end
  end

  assign lookup_valid   = request_valid_q && lookup_credit;
  assign lookup_present = request_present_q;
  assign lookup_addr    = request_addr_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending_alloc  <= '0;
      pending_answer <= '0;
      pending_pop    <= '0;
      pending_count  <= '0;
      answered_count <= '0;
    end else begin
      if (lookup_load) pending_alloc <= pending_next(pending_alloc);
      if (lookup_rsp_valid) pending_answer <= pending_next(pending_answer);
      if (pending_pop_fire) pending_pop <= pending_next(pending_pop);
      pending_count <= pending_count + PendingCountWidth'(lookup_load)
          - PendingCountWidth'(pending_pop_fire);
      answered_count <= answered_count + PendingCountWidth'(lookup_rsp_valid)
          - PendingCountWidth'(pending_pop_fire);
    end
  end

  always_ff @(posedge clk) begin
    if (lookup_load) begin
      pending_q[pending_alloc].slot      <= expand_pop_data.slot;
      pending_q[pending_alloc].index     <= expand_pop_data.index;
      pending_q[pending_alloc].mask      <= expand_pop_data.mask;
      pending_q[pending_alloc].neighbors <= expand_pop_data.neighbors;
    end
    if (lookup_rsp_valid) begin
      pending_full_q[pending_answer] <= lookup_rsp_full;
    end
  end

`ifdef VERILATOR
  // Random start words, as in cq_sram_2p
  initial begin
    longint unsigned stream;
    logic [$bits(pending_t)+LOCAL_EDGES-1:0] value;
    stream = cq_sim_pkg::start_stream($sformatf("%m.pending_q"));
    for (int entry = 0; entry < PendingDepth; entry++) begin
      value                 = ($bits(value))'(cq_sim_pkg::start_word(stream, entry, $bits(value)));
      pending_q[entry]      = value[$bits(pending_t)-1:0];
      pending_full_q[entry] = value[$bits(pending_t)+:LOCAL_EDGES];
    end
  end
`endif

  // ===========================================================================
  // Edge tokens
  // ===========================================================================

  pending_t                               token_source;
  edge_mask_t                             emitted;
  edge_mask_t                             remaining;
  edge_mask_t                             pick;
  logic                                   token_ready;
  logic                                   token_issue;
  logic                                   token_last;
  token_t                                 token_next;
  token_t     [          TokenStages-1:0] token_q;
  logic                                   visited3_q;
  logic       [$clog2(TokenStages+1)-1:0] tokens_in_flight;
  logic       [     AppendCountWidth-1:0] append_count;

  assign token_source = pending_q[pending_pop];
  assign token_ready = (answered_count != '0);
  assign remaining = token_source.mask & pending_full_q[pending_pop] & ~emitted;
  assign pick = remaining & (~remaining + 1'b1);
  assign token_last = ((remaining & ~pick) == '0);

  always_comb begin
    tokens_in_flight = '0;
    for (int stage = 0; stage < TokenStages; stage++) begin
      tokens_in_flight = tokens_in_flight + ($clog2(TokenStages + 1))'(token_q[stage].valid);
    end
  end

  // The handled check takes the visited read port first. Every token may
  // become an append, so the append FIFO holds a place for each in flight.
  assign token_issue = token_ready && (remaining != '0) && !check_valid
      && ((AppendCountWidth + 1)'(append_count) + (AppendCountWidth + 1)'(tokens_in_flight)
          < (AppendCountWidth + 1)'(AppendDepth));
  assign pending_pop_fire = token_ready && ((remaining == '0) || (token_issue && token_last));
  assign close_empty = token_ready && (remaining == '0);
  assign close_empty_slot = token_source.slot;

  always_comb begin
    token_next        = '0;
    token_next.valid  = token_issue;
    token_next.last   = token_last;
    token_next.slot   = token_source.slot;
    token_next.parent = token_source.index;
    for (int index = 0; index < LOCAL_EDGES; index++) begin
      if (pick[index]) begin
        token_next.index    = cq_local_edge_e'(index);
        token_next.neighbor = token_source.neighbors[index];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      emitted <= '0;
      token_q <= '0;
    end else begin
      if (pending_pop_fire) begin
        emitted <= '0;
      end else if (token_issue) begin
        emitted <= emitted | pick;
      end
      token_q <= {token_q[TokenStages-2:0], token_next};
    end
  end

  always_ff @(posedge clk) begin
    visited3_q <= visited_hit;
  end

  // ===========================================================================
  // Appends
  // ===========================================================================

  // Four appends may not have reached the visited RAM when a token read it
  mark_t   [                 3:0] appended_q;
  logic                           seen;
  token_t                         token_due;
  append_t                        append_push_data;
  logic                           append_push_valid;
  logic                           append_pop_valid;
  append_t                        append_pop_data;
  logic                           wait_pop_valid;
  logic                           complete_pop_valid;
  logic    [AppendCountWidth-1:0] wait_count;
  logic    [AppendCountWidth-1:0] complete_count;

  assign token_due = token_q[TokenStages-1];
  assign close_token = token_due.valid && token_due.last;
  assign close_token_slot = token_due.slot;

  always_comb begin
    seen = visited3_q;
    for (int slot = 0; slot < 4; slot++) begin
      if (appended_q[slot].valid && (appended_q[slot].index == token_due.neighbor.addr))
        seen = 1'b1;
    end
  end

  assign append      = token_due.valid && !seen;
  assign append_slot = token_due.slot;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      appended_q <= '0;
    end else begin
      appended_q[0].valid <= append;
      appended_q[0].index <= token_due.neighbor.addr;
      appended_q[3:1]     <= appended_q[2:0];
    end
  end

  // A start waits for a cycle without an append. It keeps one place free for
  // a token issued in the same cycle, to keep the token decision off the
  // start path.
  assign start_ready = !token_due.valid
      && ((AppendCountWidth + 1)'(append_count) + (AppendCountWidth + 1)'(tokens_in_flight)
          < (AppendCountWidth + 1)'(AppendDepth - 1));

  always_comb begin
    append_push_data = '0;
    if (start_valid) begin
      append_push_data.slot       = start_slot;
      append_push_data.index      = alloc;
      append_push_data.vertex     = start_root;
      append_push_data.parent     = alloc;
      append_push_data.edge_valid = start_anchor;
      append_push_data.edge_index = start_anchor_index;
    end else begin
      append_push_data.slot       = token_due.slot;
      append_push_data.index      = slot_base[token_due.slot] + index_t'(slot_tail[token_due.slot]);
      append_push_data.vertex     = token_due.neighbor;
      append_push_data.parent     = token_due.parent;
      append_push_data.edge_valid = 1'b1;
      append_push_data.edge_index = opposite(token_due.index);
    end
  end

  assign append_push_valid = start_valid || append;

  cq_fifo #(
      .WIDTH($bits(append_t)),
      .DEPTH(AppendDepth)
  ) u_append (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(append_push_valid),
      .push_ready(append_push_ready),
      .push_data (append_push_data),
      .pop_valid (append_pop_valid),
      .pop_ready (find_valid && find_ready),
      .pop_data  (append_pop_data),
      .count     (append_count)
  );

  // Every find from its request to the second write of its entry holds a
  // place, so neither FIFO behind the find port can overflow.
  assign find_valid = append_pop_valid
      && ((AppendCountWidth + 1)'(wait_count) + (AppendCountWidth + 1)'(complete_count)
          < (AppendCountWidth + 1)'(AppendDepth));
  assign find_vertex = append_pop_data.vertex;

  cq_fifo #(
      .WIDTH($bits(append_t)),
      .DEPTH(AppendDepth)
  ) u_wait (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(find_valid && find_ready),
      .push_ready(wait_push_ready),
      .push_data (append_pop_data),
      .pop_valid (wait_pop_valid),
      .pop_ready (find_rsp_valid),
      .pop_data  (wait_head),
      .count     (wait_count)
  );

  // The entry is written once at its append, so expansion never waits for
  // the root table, and again with its defect bit when the find answers.
  // Appends take the write port first.
  cq_fifo #(
      .WIDTH($bits(complete_t)),
      .DEPTH(AppendDepth)
  ) u_complete (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(find_rsp_valid),
      .push_ready(complete_push_ready),
      .push_data ({wait_head, find_rsp_defect}),
      .pop_valid (complete_pop_valid),
      .pop_ready (complete_write),
      .pop_data  (complete_head),
      .count     (complete_count)
  );

  assign complete_write = complete_pop_valid && !append_push_valid;

  // ===========================================================================
  // Memory ports
  // ===========================================================================

  index_t                 visited_read_index;
  index_t                 visited_write_index;
  logic   [MarkBanks-1:0] visited_read_banks;
  logic   [MarkBanks-1:0] visited_write_banks;

  assign visited_read_index  = check_valid ? check_addr : token_next.neighbor.addr;
  assign visited_write_index = start_valid ? start_root.addr : token_due.neighbor.addr;
  assign visited_read_banks  = MarkBanks'(1) << visited_read_index[MarkBankWidth-1:0];
  assign visited_write_banks = MarkBanks'(1) << visited_write_index[MarkBankWidth-1:0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      visited_read_q  <= '0;
      visited_write_q <= '0;
      visit_read_q    <= 1'b0;
      visit_write_q   <= 1'b0;
    end else begin
      visited_read_q <= (check_valid || token_issue) ? visited_read_banks : '0;
      visited_write_q <= scrub_write ? '1 : (start_valid || append) ? visited_write_banks : '0;
      visit_read_q <= expand_issue || reverse_read;
      visit_write_q <= append_push_valid || complete_write;
    end
  end

  always_ff @(posedge clk) begin
    visited_read_word_q <= mark_word(visited_read_index);
    visited_read_bank_q <= visited_read_index[MarkBankWidth-1:0];
    visit_read_addr_q <= reverse_read ? reverse_index : expand_addr;

    visited_write_data_q <= gen;
    if (start_valid || append) begin
      visited_write_word_q <= mark_word(visited_write_index);
    end else begin
      visited_write_word_q <= scrub_word;
    end

    if (append_push_valid) begin
      visit_write_addr_q            <= append_push_data.index;
      visit_write_data_q.vertex     <= append_push_data.vertex;
      visit_write_data_q.parent     <= append_push_data.parent;
      visit_write_data_q.edge_valid <= append_push_data.edge_valid;
      visit_write_data_q.edge_index <= append_push_data.edge_index;
      visit_write_data_q.defect     <= 1'b0;
    end else if (complete_write) begin
      visit_write_addr_q            <= complete_head.entry.index;
      visit_write_data_q.vertex     <= complete_head.entry.vertex;
      visit_write_data_q.parent     <= complete_head.entry.parent;
      visit_write_data_q.edge_valid <= complete_head.entry.edge_valid;
      visit_write_data_q.edge_index <= complete_head.entry.edge_index;
      visit_write_data_q.defect     <= complete_head.defect;
    end
  end

  // ===========================================================================
  // Status
  // ===========================================================================

  assign busy = (|building) || (expand_stages_q != '0) || expand_pop_valid
      || (pending_count != '0) || request_valid_q || (tokens_in_flight != '0)
      || append_pop_valid || wait_pop_valid || complete_pop_valid || visit_write_q;
  assign scrub_idle = (visited_write_q == '0);

endmodule
