// =============================================================================
// cq_uf_serial_formal.sv  Formal harness of cq_uf request order and links
// =============================================================================

module cq_uf_serial_formal
  import cq_pkg::*;
  import cq_uf_pkg::*;
#(
    parameter int VERTICES = 4,
    parameter bit LINKS    = 1'b0
) (
    input logic                                                    clk,
    input logic                                                    rst_n,
    input logic                                                    decode_start,
    input logic       [      GROW_LANES-1:0]                       lane_valid,
    input cq_uf_req_t [      GROW_LANES-1:0]                       lane_choice,
    input logic       [      GROW_LANES-1:0][$clog2(VERTICES)-1:0] a_index,
    input logic       [      GROW_LANES-1:0][$clog2(VERTICES)-1:0] b_index,
    input logic                                                    peel_valid,
    input cq_vertex_t                                              peel_choice,
    input logic       [$clog2(VERTICES)-1:0]                       peel_index,
    input logic       [        VERTICES-1:0][        VERTEX_W-1:0] vertex_choice,
    input logic                                                    halve_enable,
    input logic       [$clog2(VERTICES)-1:0]                       halve_index
);

  localparam int IndexW = $clog2(VERTICES);
  localparam int QueueW = UF_ENTRY_W + 1;

  typedef logic [IndexW-1:0] index_t;

  // ===========================================================================
  // Start and vertex set
  // ===========================================================================

  logic                              started = 1'b0;
  logic [VERTICES-1:0][VERTEX_W-1:0] vertex;
  logic [VERTICES-1:0][VERTEX_W-1:0] vertex_held;

  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started)
      assume (!rst_n);
      else assume (rst_n);
  end

  always_ff @(posedge clk) begin
    if (!started) vertex_held <= vertex_choice;
  end

  assign vertex = started ? vertex_held : vertex_choice;

  for (genvar i = 0; i < VERTICES; i++) begin : g_vertex
    vertex_in_table :
    assume property (@(posedge clk) vertex[i] < VERTEX_W'(VERTEX_MAX));
    for (genvar j = 0; j < i; j++) begin : g_distinct
      vertices_distinct :
      assume property (@(posedge clk) vertex[i] != vertex[j]);
    end
  end

  // Requests are free in the order check. The link check names tracked
  // vertices only, because its table holds just their words, and leaves
  // layers, rows, k and edge indices at zero, because they never reach a
  // parent pointer.
  cq_uf_req_t [UF_PORTS-1:0] port_req;
  logic       [UF_PORTS-1:0] port_valid;
  logic       [UF_PORTS-1:0] port_fire;
  cq_vertex_t                peel_vertex;

  always_comb begin
    for (int lane = 0; lane < GROW_LANES; lane++) begin
      port_req[lane] = lane_choice[lane];
      if (LINKS) begin
        port_req[lane]        = '0;
        port_req[lane].op     = lane_choice[lane].op;
        port_req[lane].a.addr = vertex[a_index[lane]];
        port_req[lane].b.addr = vertex[b_index[lane]];
      end
    end
    peel_vertex = peel_choice;
    if (LINKS) begin
      peel_vertex      = '0;
      peel_vertex.addr = vertex[peel_index];
    end
    port_req[UF_PEEL_PORT] = '0;
    port_req[UF_PEEL_PORT].op = UF_FIND;
    port_req[UF_PEEL_PORT].a = peel_vertex;
  end

  assign port_valid = {peel_valid, lane_valid};

  always_comb begin
    for (int lane = 0; lane < GROW_LANES; lane++) begin
      assume (32'(a_index[lane]) < VERTICES && 32'(b_index[lane]) < VERTICES);
    end
    assume (32'(peel_index) < VERTICES && 32'(halve_index) < VERTICES);
  end

  // ===========================================================================
  // Unit
  // ===========================================================================

  // The walker pool, the operand sides and the banks are cut off by the
  // proof script, so their outputs are free in every cycle. The request
  // table and the commit stage are the logic under test.
  cq_uf_if uf_if ();

  assign uf_if.decode_start = decode_start;
  assign uf_if.lane_valid   = lane_valid;
  assign uf_if.peel_valid   = peel_valid;
  assign uf_if.peel_vertex  = peel_vertex;

  for (genvar lane = 0; lane < GROW_LANES; lane++) begin : g_lane
    assign uf_if.lane_req[lane] = port_req[lane];
  end

  cq_uf u_uf (
      .clk  (clk),
      .rst_n(rst_n),
      .uf_if(uf_if.uf)
  );

  assign port_fire = port_valid & {uf_if.peel_ready, uf_if.lane_ready};

  // ===========================================================================
  // Reference queue
  // ===========================================================================

  // Accepted requests in the order they must take effect, lanes in port
  // order and the peel port last within a cycle. The queue is a ring with
  // its own pointers.
  cq_uf_req_t [UF_ENTRIES-1:0]                queue_req;
  logic       [UF_ENTRIES-1:0][UF_PORT_W-1:0] queue_port;
  logic       [UF_ENTRY_W-1:0]                queue_head;
  logic       [    QueueW-1:0]                queue_count;
  logic       [    QueueW-1:0]                queue_fill;
  logic       [UF_COUNT_W-1:0]                popped;
  logic       [  UF_PORTS-1:0]                popped_ports;
  logic                                       overflow;

  assign popped = u_uf.commit_count;

  always_comb begin
    popped_ports = '0;
    for (int slot = 0; slot < UF_PORTS; slot++) begin
      if (slot < int'(popped)) popped_ports[queue_port[queue_head+UF_ENTRY_W'(slot)]] = 1'b1;
    end

    overflow   = 1'b0;
    queue_fill = queue_count - QueueW'(popped);
    for (int port = 0; port < UF_PORTS; port++) begin
      if (port_fire[port]) begin
        if (int'(queue_fill) >= UF_ENTRIES) overflow = 1'b1;
        queue_fill = queue_fill + 1'b1;
      end
    end
  end

  logic [UF_PORTS-1:0] expected_rsp;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queue_head   <= '0;
      queue_count  <= '0;
      expected_rsp <= '0;
    end else begin
      queue_head   <= queue_head + UF_ENTRY_W'(popped);
      queue_count  <= queue_fill;
      expected_rsp <= popped_ports;
    end
  end

  always_ff @(posedge clk) begin
    logic [UF_ENTRY_W-1:0] place;
    place = queue_head + UF_ENTRY_W'(queue_count);
    for (int port = 0; port < UF_PORTS; port++) begin
      if (port_fire[port]) begin
        queue_req[place]  <= port_req[port];
        queue_port[place] <= UF_PORT_W'(port);
        place = place + 1'b1;
      end
    end
  end

  // A peel entry is a find of its vertex, and its other fields are unused
  function automatic logic same_request(input cq_uf_req_t stored, input cq_uf_req_t queued,
                                        input logic peel);
    if (peel) return stored.op == queued.op && stored.a == queued.a;
    return stored == queued;
  endfunction

  logic [UF_ENTRIES-1:0] entry_matches;
  logic [UF_ENTRIES-1:0] port_known;

  always_comb begin
    for (int entry = 0; entry < UF_ENTRIES; entry++) begin
      logic in_flight;
      in_flight = (UF_ENTRY_W'(entry) - queue_head) < queue_count[UF_ENTRY_W-1:0]
                || queue_count == QueueW'(UF_ENTRIES);
      port_known[entry] = !in_flight || int'(queue_port[entry]) < UF_PORTS;
      entry_matches[entry] = !in_flight
                           || (u_uf.entry_port[entry] == queue_port[entry]
                               && same_request(u_uf.entry_req[entry], queue_req[entry],
                                               queue_port[entry] == UF_PORT_W'(UF_PEEL_PORT)));
    end
  end

  // Induction helper of both checks
  table_pointers_agree :
  assert property (@(posedge clk) !rst_n || (u_uf.tail == u_uf.head + UF_ENTRY_W'(u_uf.count)
                                            && int'(u_uf.count) <= UF_ENTRIES));

  // ===========================================================================
  // Order properties
  // ===========================================================================

  if (!LINKS) begin : g_order
    queue_never_overflows :
    assert property (@(posedge clk) !rst_n || !overflow);

    table_holds_queue :
    assert property (@(posedge clk) !rst_n || (u_uf.count == queue_count
                                              && u_uf.head == queue_head && &entry_matches));

    commit_takes_oldest :
    assert property (@(posedge clk) !rst_n || !u_uf.head_commit
                     || (queue_count != '0
                         && same_request(
        u_uf.u_commit.head_req,
        queue_req[queue_head],
        queue_port[queue_head] == UF_PORT_W'(UF_PEEL_PORT)
    )));

    queue_ports_exist :
    assert property (@(posedge clk) !rst_n || &port_known);

    group_within_queue :
    assert property (@(posedge clk) !rst_n || QueueW'(popped) <= queue_count);

    one_response_each :
    assert property (@(posedge clk) !rst_n || $countones(popped_ports) == int'(popped));

    responses_follow_commits :
    assert property (@(posedge clk) !rst_n
                     || {uf_if.peel_rsp_valid, uf_if.lane_rsp_valid} == expected_rsp);
  end

  // ===========================================================================
  // Union by size
  // ===========================================================================

  // The head sides as the commit must see them, with the words of the
  // previous commit taken from the write slots
  cq_uf_word_t [UF_SIDES-1:0]               side_word;
  logic        [UF_SIDES-1:0][VERTEX_W-1:0] side_vertex;
  logic        [UF_SIDES-1:0]               side_root;
  logic        [UF_SIDES-1:0]               side_hit;

  always_comb begin
    for (int side = 0; side < UF_SIDES; side++) begin
      side_vertex[side] = u_uf.side_vertex[{u_uf.head, 1'b0}+UF_SIDE_W'(side)];
      side_word[side]   = u_uf.side_word[{u_uf.head, 1'b0}+UF_SIDE_W'(side)];
      side_hit[side]    = 1'b0;
      for (int slot = 0; slot < 2; slot++) begin
        if (u_uf.writes[slot].valid && u_uf.writes[slot].addr == side_vertex[side]) begin
          side_word[side] = u_uf.writes[slot].word;
          side_hit[side]  = 1'b1;
        end
      end
      side_root[side] = uf_live(side_word[side], u_uf.generation) && side_word[side].root;
    end
  end

  logic                link;
  logic                link_previous;
  logic                link_a_wins;
  logic                link_equal;
  logic                linked;
  logic                linked_equal;
  logic [VERTEX_W-1:0] linked_winner;
  logic [VERTEX_W-1:0] linked_loser;
  logic [  SIZE_W-1:0] linked_size;

  assign link = rst_n && u_uf.head_commit && u_uf.u_commit.head_req.op == UF_UNION
              && side_root[0] && side_root[1] && side_vertex[0] != side_vertex[1];
  assign link_equal = side_word[0].payload.state.size == side_word[1].payload.state.size;
  assign link_a_wins = side_word[0].payload.state.size > side_word[1].payload.state.size
                     || (link_equal && side_vertex[0] < side_vertex[1]);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      linked        <= 1'b0;
      link_previous <= 1'b0;
    end else begin
      linked        <= link;
      link_previous <= linked;
    end
  end

  always_ff @(posedge clk) begin
    linked_equal  <= link_equal;
    linked_winner <= link_a_wins ? side_vertex[0] : side_vertex[1];
    linked_loser  <= link_a_wins ? side_vertex[1] : side_vertex[0];
    linked_size   <= side_word[0].payload.state.size + side_word[1].payload.state.size;
  end

  if (!LINKS) begin : g_size
    larger_cluster_wins :
    assert property (@(posedge clk) !rst_n || !linked
                     || (u_uf.writes[0].valid && u_uf.writes[1].valid
                         && u_uf.writes[0].addr == linked_loser
                         && !u_uf.writes[0].word.root
                         && u_uf.writes[0].word.payload.link.parent == linked_winner
                         && u_uf.writes[1].addr == linked_winner && u_uf.writes[1].word.root
                         && u_uf.writes[1].word.payload.state.size == linked_size));

    equal_size_keeps_lower :
    assert property (@(posedge clk) !rst_n || !linked || !linked_equal || linked_winner < linked_loser);
  end

  // ===========================================================================
  // Table of the tracked words
  // ===========================================================================

  // The table holds what the commit stage has written to the banks. Each
  // done side at the head is assumed to hold the word of the table at its
  // vertex, which the root table checker asserts in simulation. Path
  // halving is modelled by a free step that moves a child to its
  // grandparent. A word of an older generation is dropped at once, which
  // stands for the scrubber and the generation limit that keep tags from
  // aliasing.
  logic        [VERTICES-1:0][UF_BANK_W-1:0] vertex_bank;
  cq_uf_word_t [VERTICES-1:0]                table_word;
  cq_uf_word_t [VERTICES-1:0]                view;
  logic        [UF_TAG_W-1:0]                generation;

  assign generation = u_uf.generation;

  for (genvar i = 0; i < VERTICES; i++) begin : g_bank_of
    assign vertex_bank[i] = uf_bank(vertex[i]);
  end

  // Links of the table
  logic   [VERTICES-1:0] live;
  logic   [VERTICES-1:0] child;
  logic   [VERTICES-1:0] parent_known;
  index_t [VERTICES-1:0] parent;
  logic   [VERTICES-1:0] reaches_root;

  always_comb begin
    for (int i = 0; i < VERTICES; i++) begin
      view[i] = table_word[i];
      for (int slot = 0; slot < 2; slot++) begin
        if (u_uf.writes[slot].valid && u_uf.writes[slot].addr == vertex[i]) begin
          view[i] = u_uf.writes[slot].word;
        end
      end
    end
  end

  always_comb begin
    for (int i = 0; i < VERTICES; i++) begin
      live[i]         = uf_live(view[i], generation);
      child[i]        = live[i] && !view[i].root;
      parent_known[i] = 1'b0;
      parent[i]       = index_t'(i);
      for (int j = 0; j < VERTICES; j++) begin
        if (view[i].payload.link.parent == vertex[j]) begin
          parent_known[i] = 1'b1;
          parent[i]       = index_t'(j);
        end
      end
    end
  end

  always_comb begin
    for (int i = 0; i < VERTICES; i++) begin
      index_t cursor;
      logic   broken;
      cursor = index_t'(i);
      broken = 1'b0;
      for (int step = 0; step < VERTICES; step++) begin
        if (child[cursor]) begin
          if (!parent_known[cursor]) broken = 1'b1;
          cursor = parent[cursor];
        end
      end
      reaches_root[i] = !broken && !child[cursor] && (live[cursor] || !live[i]);
    end
  end

  // Table update
  logic halve_step;

  assign halve_step = halve_enable && child[halve_index] && child[parent[halve_index]]
                    && parent_known[halve_index] && parent_known[parent[halve_index]];

  logic [UF_TAG_W-1:0] generation_next;

  assign generation_next = generation + UF_TAG_W'(u_uf.advance);

  for (genvar i = 0; i < VERTICES; i++) begin : g_table
    logic        written;
    cq_uf_word_t word_next;

    assign written = u_uf.u_commit.bank_write_valid[vertex_bank[i]]
                   && u_uf.u_commit.bank_write_vertex[vertex_bank[i]] == vertex[i];

    always_comb begin
      word_next = table_word[i];
      if (written) begin
        word_next = u_uf.u_commit.bank_write_data[vertex_bank[i]];
      end else if (halve_step && halve_index == index_t'(i) && !u_uf.writes[0].valid
                   && !u_uf.writes[1].valid) begin
        word_next = uf_child_word(generation, table_word[i].defect, vertex[parent[parent[i]]]);
      end
      if (word_next.tag != generation_next) word_next.member = 1'b0;
    end

    always_ff @(posedge clk) begin
      if (!rst_n) table_word[i] <= '0;
      else table_word[i] <= word_next;
    end
  end

  // ===========================================================================
  // Link properties
  // ===========================================================================

  if (LINKS) begin : g_links
    logic [UF_SIDES-1:0] side_needed;
    logic [UF_SIDES-1:0] side_current;

    // A side matches the table in membership, in being a root and, for a
    // live root, in its cluster state and defect bit
    function automatic logic same_state(input cq_uf_word_t seen, input cq_uf_word_t stored,
                                        input logic [UF_TAG_W-1:0] tag);
      if (uf_live(seen, tag) != uf_live(stored, tag)) return 1'b0;
      if (!uf_live(stored, tag)) return 1'b1;
      if (seen.root != stored.root) return 1'b0;
      return !stored.root || (seen.payload.state == stored.payload.state
                              && seen.defect == stored.defect);
    endfunction

    always_comb begin
      unique case (u_uf.u_commit.head_req.op)
        UF_UNION:  side_needed = 2'b11;
        UF_DEFECT: side_needed = 2'b00;
        default:   side_needed = 2'b01;
      endcase
      for (int side = 0; side < UF_SIDES; side++) begin
        cq_uf_word_t stored;
        logic        tracked;
        stored  = '0;
        tracked = 1'b0;
        for (int i = 0; i < VERTICES; i++) begin
          if (side_vertex[side] == vertex[i]) begin
            stored  = table_word[i];
            tracked = 1'b1;
          end
        end
        side_current[side] = tracked && same_state(side_word[side], stored, generation);
      end
    end

    for (genvar side = 0; side < UF_SIDES; side++) begin : g_side
      head_side_current :
      assume property (@(posedge clk) !rst_n || u_uf.count == '0 || !side_needed[side]
                       || u_uf.side_state[{u_uf.head, 1'b0}+UF_SIDE_W'(side)] != SIDE_DONE
                       || side_hit[side] || side_current[side]);
    end

    for (genvar i = 0; i < VERTICES; i++) begin : g_check
      chain_reaches_root :
      assert property (@(posedge clk) !rst_n || reaches_root[i]);
    end

    // The request at the head is cut off from the table for this check, so
    // any sequence of requests reaches the commit stage. Its vertex is one of
    // the tracked ones.
    logic head_tracked;

    always_comb begin
      head_tracked = 1'b0;
      for (int i = 0; i < VERTICES; i++) begin
        if (u_uf.u_commit.head_req.a.addr == vertex[i]) head_tracked = 1'b1;
      end
    end

    head_names_tracked :
    assume property (@(posedge clk) head_tracked);

    // Induction helpers, proved along with the property
    logic [         1:0] slot_tracked;
    logic [VERTICES-1:0] tags_current;

    always_comb begin
      for (int i = 0; i < VERTICES; i++) begin
        tags_current[i] = !table_word[i].member || table_word[i].tag == generation;
      end
      for (int slot = 0; slot < 2; slot++) begin
        logic addr_known;
        logic parent_ok;
        addr_known = 1'b0;
        parent_ok  = u_uf.writes[slot].word.root;
        for (int i = 0; i < VERTICES; i++) begin
          if (u_uf.writes[slot].addr == vertex[i]) addr_known = 1'b1;
          if (u_uf.writes[slot].word.payload.link.parent == vertex[i]) parent_ok = 1'b1;
        end
        slot_tracked[slot] = !u_uf.writes[slot].valid
                           || (addr_known && parent_ok
                               && (generation - u_uf.writes[slot].word.tag) <= UF_TAG_W'(2));
      end
    end

    table_tags_current :
    assert property (@(posedge clk) !rst_n || &tags_current);

    slots_name_tracked :
    assert property (@(posedge clk) !rst_n || &slot_tracked);

    // A child in a slot hangs from the root written beside it
    slot_pair_linked :
    assert property (@(posedge clk) !rst_n || ((!u_uf.writes[1].valid || u_uf.writes[1].word.root)
                                              && (!u_uf.writes[0].valid || u_uf.writes[0].word.root
                                                  || (u_uf.writes[1].valid
                                                      && u_uf.writes[0].word.payload.link.parent
                                                         == u_uf.writes[1].addr))));

    slots_distinct :
    assert property (@(posedge clk) !rst_n || !u_uf.writes[0].valid || !u_uf.writes[1].valid
                     || u_uf.writes[0].addr != u_uf.writes[1].addr);
  end

  // ===========================================================================
  // Reachability
  // ===========================================================================

  logic same_cycle_unions;
  logic second_union;

  assign same_cycle_unions = port_fire[0] && port_fire[1] && port_req[0].op == UF_UNION
                           && port_req[1].op == UF_UNION;

  always_ff @(posedge clk) begin
    if (!rst_n) second_union <= 1'b0;
    else if (same_cycle_unions) second_union <= 1'b1;
  end

  two_lane_unions_linked :
  cover property (@(posedge clk) rst_n && second_union && linked && link_previous);

  stale_root_locked :
  cover property (@(posedge clk) rst_n && u_uf.count != '0
                  && u_uf.u_commit.head_req.op == UF_UNION && |u_uf.u_commit.stale);

endmodule
