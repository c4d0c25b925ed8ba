// =============================================================================
// cq_uf_check.sv  Assertions for cq_uf
// =============================================================================

// A checker reads only the fields that its properties need
/* verilator lint_off UNUSEDSIGNAL */
module cq_uf_check
  import cq_pkg::*;
  import cq_uf_pkg::*;
(
    input logic                                          clk,
    input logic                                          rst_n,
    input logic                                          decode_start,
    input logic                                          init_done,
    input logic         [  UF_PORTS-1:0]                 port_valid,
    input logic         [  UF_PORTS-1:0]                 port_ready,
    input cq_uf_req_t   [  UF_PORTS-1:0]                 port_req,
    input logic         [  UF_PORTS-1:0][UF_ENTRY_W-1:0] port_slot,
    input logic         [UF_ENTRY_W-1:0]                 head,
    input logic         [UF_ENTRY_W-1:0]                 tail,
    input cq_uf_req_t   [UF_ENTRIES-1:0]                 entry_req,
    input logic         [UF_ENTRIES-1:0][ UF_PORT_W-1:0] entry_port,
    input logic         [UF_COUNT_W-1:0]                 accept_count,
    input logic         [UF_COUNT_W-1:0]                 commit_count,
    input logic         [  UF_PORTS-1:0]                 group_take,
    input logic         [  UF_PORTS-1:0][ UF_PORT_W-1:0] group_port,
    input logic         [  UF_PORTS-1:0]                 group_find,
    input logic         [  UF_PORTS-1:0]                 rsp_valid,
    input cq_uf_rsp_t   [  UF_PORTS-1:0]                 rsp,
    input logic         [  UF_ENTRY_W:0]                 count,
    input logic                                          commit,
    input cq_uf_req_t                                    head_req,
    input logic                                          head_growth,
    input logic                                          head_tagged,
    input cq_uf_rsp_t                                    head_rsp,
    input logic         [  UF_PORTS-1:0]                 group_tagged,
    input logic         [  UF_SIDES-1:0]                 side_match,
    input cq_uf_write_t [           1:0]                 writes,
    input logic         [  UF_SIDES-1:0][  VERTEX_W-1:0] side_vertex,
    input logic         [  UF_SIDES-1:0]                 side_root,
    input logic         [  UF_SIDES-1:0]                 side_stale,
    input logic         [  UF_SIDES-1:0]                 side_forward,
    input cq_uf_word_t  [  UF_SIDES-1:0]                 side_current,
    input cq_uf_state_t [  UF_SIDES-1:0]                 side_state,
    input logic         [  UF_BANKS-1:0]                 halve_valid,
    input logic         [  UF_BANKS-1:0]                 halve_accept,
    input logic         [  UF_TAG_W-1:0]                 generation,
    input logic                                          advance,
    input logic         [  UF_SIDES-1:0]                 side_done,
    input cq_uf_word_t  [  UF_SIDES-1:0]                 side_word,
    input logic         [  UF_BANKS-1:0]                 bank_write_valid,
    input logic         [  UF_BANKS-1:0][  VERTEX_W-1:0] bank_write_vertex,
    input cq_uf_word_t  [  UF_BANKS-1:0]                 bank_write_data,
    input logic         [  UF_BANKS-1:0][  VERTEX_W-1:0] halve_addr,
    input cq_uf_word_t  [  UF_BANKS-1:0]                 halve_word
);
  localparam int SideA = 0;
  localparam int SideB = 1;

  // Cycles between two responses of a port with requests in flight. Its
  // oldest request has at most UF_ENTRIES - 1 entries ahead, and each head
  // commits within the wait and walk bounds plus a cycle each for the
  // hand-off, a replay after the previous commit, a split commit and the
  // response.
  localparam int AnswerBound = UF_ENTRIES * (UF_WAIT_BOUND + UF_WALK_BOUND + 4);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ===========================================================================
  // Handshakes
  // ===========================================================================

  accept_after_init :
  assert property (|(port_valid & port_ready) |-> init_done)
  else $error("request accepted before init_done");

  init_done_stays :
  assert property (init_done |=> init_done)
  else $error("init_done fell");

  for (genvar port = 0; port < UF_PORTS; port++) begin : g_port
    logic [UF_ENTRY_W:0] outstanding;
    logic                taken;
    logic                answered;

    assign taken    = port_valid[port] && port_ready[port];
    assign answered = rsp_valid[port];

    always_ff @(posedge clk) begin
      if (!rst_n) outstanding <= '0;
      else outstanding <= outstanding + (UF_ENTRY_W + 1)'(taken) - (UF_ENTRY_W + 1)'(answered);
    end

    request_held :
    assert property (port_valid[port] && !port_ready[port] |=> port_valid[port] && $stable(
        port_req[port]
    ))
    else $error("port %0d dropped or changed a stalled request", port);

    response_expected :
    assert property (answered |-> outstanding != '0)
    else $error("port %0d response without a request", port);

    outstanding_bounded :
    assert property (int'(outstanding) <= UF_ENTRIES)
    else $error("port %0d has more requests in flight than entries", port);

    // Serialization: the requests of one cycle take consecutive entries from
    // the tail in ascending port order, the peel port last
    accept_in_port_order :
    assert property (taken |-> port_slot[port] == tail + UF_ENTRY_W'($countones(
        port_valid & port_ready & UF_PORTS'((1 << port) - 1)
    )))
    else $error("port %0d request placed out of port order", port);

    logic                        stored;
    logic       [UF_ENTRY_W-1:0] stored_slot;
    cq_uf_req_t                  stored_req;

    always_ff @(posedge clk) begin
      stored      <= rst_n && taken;
      stored_slot <= port_slot[port];
      stored_req  <= port_req[port];
    end

    accepted_as_offered :
    assert property (stored |-> entry_req[stored_slot] == stored_req
                     && int'(entry_port[stored_slot]) == port)
    else $error("port %0d request stored wrongly", port);

    quiet_at_decode_start :
    assert property (decode_start |-> outstanding == '0)
    else $error("decode_start with a request of port %0d in flight", port);

    // Every request is answered, hinted or not
    int unsigned silent_cycles;

    always_ff @(posedge clk) begin
      if (!rst_n || answered || outstanding == '0) silent_cycles <= 0;
      else silent_cycles <= silent_cycles + 1;
    end

    answered_in_time :
    assert property (outstanding != '0 |-> silent_cycles < AnswerBound)
    else $error("port %0d waited %0d cycles for a response", port, silent_cycles);
  end

  // ===========================================================================
  // Request table
  // ===========================================================================

  table_bounded :
  assert property (int'(count) <= UF_ENTRIES)
  else $error("request table overflow");

  accept_with_room :
  assert property (accept_count != '0 |-> int'(count) + int'(accept_count) <= UF_ENTRIES)
  else $error("request accepted into a full table");

  commit_with_entry :
  assert property (int'(commit_count) <= int'(count))
  else $error("commit of more entries than the table holds");

  // ===========================================================================
  // Serialization rules
  // ===========================================================================

  // Entries commit from the head in acceptance order, the group is a prefix
  group_is_prefix :
  assert property (commit_count == '0 || group_take == UF_PORTS'((1 << commit_count) - 1))
  else $error("commit group is not a prefix from the head");

  // Only finds commit beside another request, since a group must not write
  group_finds_only :
  assert property (commit_count > UF_COUNT_W'(1) |-> &(group_find | ~group_take))
  else $error("a request that writes committed beside another one");

  // One response per port and cycle keeps each port in order
  for (genvar first = 0; first < UF_PORTS; first++) begin : g_first
    for (genvar second = first + 1; second < UF_PORTS; second++) begin : g_second
      group_ports_distinct :
      assert property (group_take[second] |-> group_port[first] != group_port[second])
      else $error("commit group holds two requests of port %0d", group_port[first]);
    end
  end

  // A word written by the previous commit is used from the write slot
  for (genvar side = 0; side < UF_SIDES; side++) begin : g_forward
    forwarding_used :
    assert property (side_forward[side] |-> (writes[0].valid && writes[0].addr == side_vertex[side]
                     && (!writes[1].valid || writes[1].addr != side_vertex[side])
                     && side_current[side] == writes[0].word) || (writes[1].valid
                     && writes[1].addr == side_vertex[side] && side_current[side] == writes[1].word))
    else $error("side %0d did not take the word of the write slot", side);
  end

  // A union or boundary request commits on a current root, or on an operand
  // that is no member, which answers member low and changes nothing
  commit_on_current_side :
  assert property (commit && head_req.op inside {UF_BOUNDARY, UF_UNION} |-> !side_stale[SideA])
  else $error("%s committed on a root that was linked since it was found", head_req.op.name());

  union_on_current_roots :
  assert property (commit && head_req.op == UF_UNION |-> !side_stale[SideA] && !side_stale[SideB])
  else $error("union committed on a root that was linked since it was found");

  // ===========================================================================
  // Roots and links
  // ===========================================================================

  logic link;
  logic a_wins;

  assign link = commit && (head_req.op == UF_UNION) && side_root[SideA] && side_root[SideB]
              && (side_vertex[SideA] != side_vertex[SideB]);
  assign a_wins = (side_state[SideA].size > side_state[SideB].size)
                || ((side_state[SideA].size == side_state[SideB].size)
                    && (side_vertex[SideA] < side_vertex[SideB]));

  link_winner :
  assert property (link |=> writes[1].valid && writes[1].word.root && writes[1].addr == $past(
      a_wins ? side_vertex[SideA] : side_vertex[SideB]
  ) && writes[0].valid && !writes[0].word.root && writes[0].addr == $past(
      a_wins ? side_vertex[SideB] : side_vertex[SideA]
  ))
  else $error("union did not link the smaller root, or the higher one on a tie");

  equal_size_keeps_lower :
  assert property (link && side_state[SideA].size == side_state[SideB].size
                   |=> writes[1].addr < writes[0].addr)
  else $error("equal-size union kept the higher root");

  for (genvar slot = 0; slot < 2; slot++) begin : g_slot
    no_self_parent :
    assert property (writes[slot].valid && !writes[slot].word.root
                     |-> writes[slot].word.payload.link.parent != writes[slot].addr)
    else $error("vertex %0d linked to itself", writes[slot].addr);

    written_words_live :
    assert property (writes[slot].valid |-> writes[slot].word.member)
    else $error("commit wrote a non-member word");
  end

  // A child in a slot hangs from the root written beside it, and no slot
  // word is more than two generations old
  slot_pair_linked :
  assert property ((!writes[1].valid || writes[1].word.root)
                   && (!writes[0].valid || writes[0].word.root
                       || (writes[1].valid && writes[0].word.payload.link.parent == writes[1].addr)))
  else $error("child in a write slot without its root beside it");

  // Finished sides follow a link without a read, so a child word always has
  // the root word of its parent in the other slot. The second cycle of a
  // split holds the root word alone in slot 0.
  for (genvar slot = 0; slot < 2; slot++) begin : g_slot_parent
    child_beside_parent :
    assert property (writes[slot].valid && !writes[slot].word.root
                     |-> writes[1-slot].valid && writes[1-slot].word.root
                     && writes[1-slot].addr == writes[slot].word.payload.link.parent)
    else $error("child word in slot %0d without the root word of its parent", slot);
  end

  for (genvar slot = 0; slot < 2; slot++) begin : g_slot_tag
    slot_tag_recent :
    assert property (writes[slot].valid |-> (generation - writes[slot].word.tag) <= UF_TAG_W'(2))
    else
      $error(
          "write slot %0d holds a word of tag %0d in generation %0d",
          slot,
          writes[slot].word.tag,
          generation
      );
  end

  slots_distinct :
  assert property (writes[0].valid && writes[1].valid |-> writes[0].addr != writes[1].addr)
  else $error("one commit wrote one word twice");

  // ===========================================================================
  // Reference queue
  // ===========================================================================

  // Accepted requests in the order they must take effect, lanes in port
  // order and the peel port last within a cycle
  localparam int QueueW = UF_ENTRY_W + 1;

  cq_uf_req_t [UF_ENTRIES-1:0]                queue_req;
  logic       [UF_ENTRIES-1:0][UF_PORT_W-1:0] queue_port;
  logic       [    QueueW-1:0]                queue_count;
  cq_uf_req_t [UF_ENTRIES-1:0]                queue_req_next;
  logic       [UF_ENTRIES-1:0][UF_PORT_W-1:0] queue_port_next;
  logic       [    QueueW-1:0]                queue_fill;
  logic       [  UF_PORTS-1:0]                popped_ports;
  logic       [  UF_PORTS-1:0]                popped_hinted;
  logic       [  UF_PORTS-1:0]                expected_rsp;
  logic       [  UF_PORTS-1:0]                expected_hinted;
  logic                                       queue_overflow;
  logic       [UF_ENTRIES-1:0]                entry_matches;

  function automatic logic hinted(input cq_uf_req_t request);
    return request.hint_valid && request.op != UF_DEFECT;
  endfunction

  function automatic logic same_request(input cq_uf_req_t stored, input cq_uf_req_t queued,
                                        input logic [UF_PORT_W-1:0] port);
    if (int'(port) == UF_PEEL_PORT) return stored.op == queued.op && stored.a == queued.a;
    return stored == queued;
  endfunction

  always_comb begin
    queue_req_next  = '0;
    queue_port_next = '0;
    popped_ports    = '0;
    popped_hinted   = '0;
    queue_overflow  = 1'b0;

    for (int slot = 0; slot < UF_PORTS; slot++) begin
      if (slot < int'(commit_count)) begin
        popped_ports[queue_port[slot]]  = 1'b1;
        popped_hinted[queue_port[slot]] = hinted(queue_req[slot]);
      end
    end

    for (int entry = 0; entry < UF_ENTRIES; entry++) begin
      if (entry + int'(commit_count) < UF_ENTRIES) begin
        queue_req_next[entry]  = queue_req[entry+int'(commit_count)];
        queue_port_next[entry] = queue_port[entry+int'(commit_count)];
      end
    end

    queue_fill = queue_count - QueueW'(commit_count);
    for (int port = 0; port < UF_PORTS; port++) begin
      if (port_valid[port] && port_ready[port]) begin
        if (int'(queue_fill) >= UF_ENTRIES) begin
          queue_overflow = 1'b1;
        end else begin
          queue_req_next[queue_fill]  = port_req[port];
          queue_port_next[queue_fill] = UF_PORT_W'(port);
        end
        queue_fill = queue_fill + 1'b1;
      end
    end

    for (int entry = 0; entry < UF_ENTRIES; entry++) begin
      logic [UF_ENTRY_W-1:0] slot;
      slot = head + UF_ENTRY_W'(entry);
      entry_matches[entry] = (entry >= int'(queue_count))
                           || (entry_port[slot] == queue_port[entry]
                               && same_request(entry_req[slot], queue_req[entry],
                                               queue_port[entry]));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queue_count     <= '0;
      expected_rsp    <= '0;
      expected_hinted <= '0;
    end else begin
      queue_count     <= queue_fill;
      expected_rsp    <= popped_ports;
      expected_hinted <= popped_hinted;
    end
    queue_req  <= queue_req_next;
    queue_port <= queue_port_next;
  end

  queue_never_overflows :
  assert property (!queue_overflow)
  else $error("more requests accepted than the table holds");

  table_holds_queue :
  assert property (count == queue_count && &entry_matches)
  else $error("request table differs from the accepted requests");

  commit_takes_oldest :
  assert property (commit |-> queue_count != '0 && same_request(
      head_req, queue_req[0], queue_port[0]
  ))
  else $error("commit of a request other than the oldest one");

  group_within_queue :
  assert property (QueueW'(commit_count) <= queue_count)
  else $error("commit group longer than the requests in flight");

  one_response_each :
  assert property ($countones(popped_ports) == int'(commit_count))
  else $error("commit group holds two requests of one port");

  responses_follow_commits :
  assert property (rsp_valid == expected_rsp)
  else $error("responses %b differ from the committed ports %b", rsp_valid, expected_rsp);

  // ===========================================================================
  // Committed table
  // ===========================================================================

  // Image of every word the commit stage has written. Path halving never
  // changes membership, roots or cluster state, so the image holds what a
  // side must see at the head. Each word keeps the decode it was written in,
  // and a word of an earlier decode counts as a non-member, which stands for
  // the scrubber, so an old tag never aliases in the image.
  cq_uf_word_t committed      [VERTEX_MAX];
  int unsigned committed_epoch[VERTEX_MAX];
  int unsigned epoch;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      epoch <= 0;
      for (int vertex = 0; vertex < VERTEX_MAX; vertex++) committed_epoch[vertex] <= '1;
    end else begin
      if (advance) epoch <= epoch + 1;
      for (int bank = 0; bank < UF_BANKS; bank++) begin
        if (bank_write_valid[bank] && int'(bank_write_vertex[bank]) < VERTEX_MAX) begin
          committed[bank_write_vertex[bank]]       <= bank_write_data[bank];
          committed_epoch[bank_write_vertex[bank]] <= epoch;
        end
      end
    end
  end

  function automatic cq_uf_word_t image(input logic [VERTEX_W-1:0] vertex);
    cq_uf_word_t word;
    word = '0;
    if (int'(vertex) < VERTEX_MAX && committed_epoch[vertex] == epoch) word = committed[vertex];
    return word;
  endfunction

  function automatic logic same_state(input cq_uf_word_t seen, input cq_uf_word_t stored,
                                      input logic [UF_TAG_W-1:0] tag);
    if (uf_live(seen, tag) != uf_live(stored, tag)) return 1'b0;
    if (!uf_live(stored, tag)) return 1'b1;
    if (seen.root != stored.root) return 1'b0;
    if (seen.pass_tag != stored.pass_tag || seen.start_active != stored.start_active) return 1'b0;
    return !stored.root || (seen.payload.state == stored.payload.state
                            && seen.defect == stored.defect);
  endfunction

  logic [UF_SIDES-1:0] side_needed;

  always_comb begin
    unique case (head_req.op)
      UF_UNION:  side_needed = 2'b11;
      UF_DEFECT: side_needed = 2'b00;
      default:   side_needed = 2'b01;
    endcase
  end

  // A done side at the head holds the committed word of its vertex, except
  // where the commit takes the word from a write slot
  for (genvar side = 0; side < UF_SIDES; side++) begin : g_current
    logic in_table;

    assign in_table = int'(side_vertex[side]) < VERTEX_MAX;

    head_side_current :
    assert property (count != '0 && side_needed[side] && side_done[side] && !side_forward[side]
                     |-> in_table && same_state(
        side_word[side], image(side_vertex[side]), generation
    ))
    else
      $error(
          "side %0d at the head holds vertex %0d as %h, committed %h, generation %0d, op %s",
          side,
          side_vertex[side],
          side_word[side],
          image(
              side_vertex[side]
          ),
          generation,
          head_req.op.name()
      );
  end

  // The chain from every vertex the commit stage writes ends on a live root
  // of the committed image
  for (genvar bank = 0; bank < UF_BANKS; bank++) begin : g_committed_chain
    logic                written;
    logic [VERTEX_W-1:0] written_vertex;
    logic                chain_ok;

    always_ff @(posedge clk) begin
      written        <= rst_n && bank_write_valid[bank];
      written_vertex <= bank_write_vertex[bank];
    end

    always_comb begin
      logic        [VERTEX_W-1:0] cursor;
      cq_uf_word_t                word;
      int                         steps;
      cursor   = written_vertex;
      word     = image(cursor);
      chain_ok = 1'b1;
      steps    = 0;
      while (chain_ok && uf_live(
          word, generation
      ) && !word.root) begin
        cursor = word.payload.link.parent;
        word   = image(cursor);
        steps++;
        if (steps > VERTEX_MAX || !uf_live(word, generation)) chain_ok = 1'b0;
      end
    end

    committed_chain_reaches_root :
    assert property (written |-> chain_ok)
    else $error("committed chain from vertex %0d does not end on a live root", written_vertex);
  end

  // ===========================================================================
  // Hints
  // ===========================================================================

  // Word of a vertex with the write slots of the previous commit laid over
  // the committed image
  function automatic cq_uf_word_t slot_view(input logic [VERTEX_W-1:0] vertex);
    cq_uf_word_t word;
    word = image(vertex);
    for (int slot = 0; slot < 2; slot++) begin
      if (writes[slot].valid && writes[slot].addr == vertex) word = writes[slot].word;
    end
    return word;
  endfunction

  // Root of a vertex in that view, -1 for a non-member
  function automatic int image_root(input logic [VERTEX_W-1:0] vertex);
    logic        [VERTEX_W-1:0] cursor;
    cq_uf_word_t                word;
    int                         steps;
    logic                       live;
    cursor = vertex;
    word   = slot_view(cursor);
    steps  = 0;
    live   = uf_live(word, generation);
    while (live && !word.root && steps <= VERTEX_MAX) begin
      cursor = word.payload.link.parent;
      word   = slot_view(cursor);
      live   = uf_live(word, generation);
      steps++;
    end
    return (live && word.root) ? int'(cursor) : -1;
  endfunction

  // The sender names a hint in the tree of a, which holds for the table as
  // the commit sees it
  for (genvar slot = 0; slot < UF_PORTS; slot++) begin : g_hint
    int hint_root;
    int operand_root;

    always_comb begin
      hint_root    = -1;
      operand_root = -1;
      if (slot < int'(commit_count) && hinted(queue_req[slot])) begin
        hint_root    = image_root(queue_req[slot].hint);
        operand_root = image_root(queue_req[slot].a.addr);
      end
    end

    hint_in_tree_of_operand :
    assert property (slot < int'(commit_count) && hinted(
        queue_req[slot]
    ) |-> hint_root >= 0 && hint_root == operand_root)
    else
      $error(
          "hint %0d of vertex %0d has root %0d, the vertex has root %0d",
          queue_req[slot].hint,
          queue_req[slot].a.addr,
          hint_root,
          operand_root
      );
  end

  // ===========================================================================
  // Responses
  // ===========================================================================

  for (genvar port = 0; port < UF_PORTS; port++) begin : g_rsp
    delta_in_range :
    assert property (rsp_valid[port] |-> rsp[port].active_delta inside {
      -3'sd2, -3'sd1, 3'sd0, 3'sd1
    })
    else $error("active_delta %0d out of range", rsp[port].active_delta);

    logic answered_tagged;

    always_ff @(posedge clk) begin
      answered_tagged <= 1'b0;
      for (int slot = 0; slot < UF_PORTS; slot++) begin
        if (group_take[slot] && group_tagged[slot] && int'(group_port[slot]) == port)
          answered_tagged <= 1'b1;
      end
    end

    // A hinted walk starts in the tree of a, so it never ends on a word that
    // is not a member
    hinted_answer_member :
    assert property (rsp_valid[port] && expected_hinted[port] |-> rsp[port].member)
    else $error("port %0d hinted request answered as a non-member", port);

    // The root fields of a find ended on a tagged child are undefined
    member_has_root :
    assert property (rsp_valid[port] && rsp[port].member && !answered_tagged
                     |-> rsp[port].root.size != '0)
    else $error("member response with an empty cluster");

    if (port == UF_PEEL_PORT) begin : g_peel
      peel_ignores_tags :
      assert property (!(rsp_valid[port] && answered_tagged))
      else $error("peel find ended on a tagged child");
    end
  end

  // ===========================================================================
  // Pass tags
  // ===========================================================================

  function automatic logic start_of(input cq_uf_word_t word, input cq_uf_state_t state,
                                    input logic [PASS_W-1:0] pass);
    if (word.pass_tag == pass) return word.start_active;
    return uf_active(state);
  endfunction

  // A growth find at the head that holds a child word has stopped on a tag
  // of its own pass, and it answers with the start bit of that word
  head_child_tagged :
  assert property (count != '0 && side_done[SideA] && !side_forward[SideA] && uf_live(
      side_current[SideA], generation
  ) && !side_current[SideA].root |-> head_growth && head_req.op == UF_FIND &&
      side_current[SideA].pass_tag == head_req.pass)
  else
    $error(
        "side a at the head holds vertex %0d as a child of pass %0d, request pass %0d",
        side_vertex[SideA],
        side_current[SideA].pass_tag,
        head_req.pass
    );

  tagged_find_answer :
  assert property (commit && head_tagged
                   |-> head_req.op == UF_FIND && head_rsp.member
                   && side_current[SideA].pass_tag == head_req.pass
                   && head_rsp.grow_active == side_current[SideA].start_active)
  else
    $error(
        "find of pass %0d on tagged vertex %0d answered grow_active %0b, start bit %0b",
        head_req.pass,
        side_vertex[SideA],
        head_rsp.grow_active,
        side_current[SideA].start_active
    );

  // A find on a root reports its activity, unless it is a growth find and
  // the root has been changed in its own pass
  root_find_answer :
  assert property (commit && head_req.op == UF_FIND && side_root[SideA]
                   |-> head_rsp.grow_active == ((head_growth
                                                 && side_current[SideA].pass_tag == head_req.pass)
                                                ? side_current[SideA].start_active
                                                : uf_active(
      side_state[SideA]
  )))
  else
    $error(
        "find of pass %0d on root %0d answered grow_active %0b",
        head_req.pass,
        side_vertex[SideA],
        head_rsp.grow_active
    );

  // The pass match that a side took on arrival still holds for its word
  for (genvar side = 0; side < UF_SIDES; side++) begin : g_match
    side_match_current :
    assert property (count != '0 && side_needed[side] && side_done[side] && uf_live(
        side_current[side], generation
    ) |-> side_match[side] == (side_current[side].pass_tag == head_req.pass))
    else $error("side %0d at the head holds a stale pass match", side);
  end

  // Every word a commit writes carries the pass of its request. A defect
  // starts active, a joining vertex inactive, and a root keeps the start
  // bit of the first commit of the pass on it.
  for (genvar slot = 0; slot < 2; slot++) begin : g_slot_pass
    written_with_pass :
    assert property (commit |=> !writes[slot].valid || writes[slot].word.pass_tag == $past(
        head_req.pass
    ))
    else
      $error(
          "write slot %0d tagged %0d, request pass %0d",
          slot,
          writes[slot].word.pass_tag,
          $past(
              head_req.pass
          )
      );
  end

  defect_starts_active :
  assert property (commit && head_req.op == UF_DEFECT |=> writes[0].word.start_active)
  else $error("defect word written without its start bit");

  join_starts_inactive :
  assert property (commit && head_req.op == UF_UNION && side_root[SideA] && !uf_live(
      side_current[SideB], generation
  ) |=> !writes[0].word.start_active && writes[1].word.start_active == $past(
      start_of(side_current[SideA], side_state[SideA], head_req.pass)
  ))
  else
    $error(
        "joining union wrote start bits %0b and %0b",
        writes[0].word.start_active,
        writes[1].word.start_active
    );

  link_keeps_start :
  assert property (link |=> writes[0].word.start_active == $past(
      a_wins ? start_of(
          side_current[SideB], side_state[SideB], head_req.pass
      ) : start_of(
          side_current[SideA], side_state[SideA], head_req.pass
      )
  ) && writes[1].word.start_active == $past(
      a_wins ? start_of(
          side_current[SideA], side_state[SideA], head_req.pass
      ) : start_of(
          side_current[SideB], side_state[SideB], head_req.pass
      )
  ))
  else
    $error(
        "link wrote start bits %0b and %0b",
        writes[0].word.start_active,
        writes[1].word.start_active
    );

  boundary_keeps_start :
  assert property (commit && head_req.op == UF_BOUNDARY && side_root[SideA]
                   |=> writes[0].word.start_active == $past(
      start_of(side_current[SideA], side_state[SideA], head_req.pass)
  ))
  else $error("boundary wrote start bit %0b", writes[0].word.start_active);

  // A halving write keeps the tags of the child it rewrites
  for (genvar bank = 0; bank < UF_BANKS; bank++) begin : g_halve_tags
    cq_uf_word_t stored;

    assign stored = image(halve_addr[bank]);

    halving_keeps_tags :
    assert property (halve_valid[bank] |-> uf_live(
        stored, generation
    ) && !stored.root && halve_word[bank].pass_tag == stored.pass_tag && halve_word[
        bank].start_active == stored.start_active && halve_word[bank].defect == stored.defect)
    else $error("halving write to vertex %0d changes its tags", halve_addr[bank]);
  end

  // ===========================================================================
  // Coverage
  // ===========================================================================

  halving_dropped :
  cover property (|(halve_valid & ~halve_accept));

  equal_size_link :
  cover property (link && side_state[SideA].size == side_state[SideB].size);

  find_on_tagged_child :
  cover property (commit && head_tagged);

  tagged_find_in_group :
  cover property (|(group_take & group_tagged & ~UF_PORTS'(1)));

  all_ports_waiting :
  cover property (&port_valid);

  full_group :
  cover property (&group_take);

endmodule
/* verilator lint_on UNUSEDSIGNAL */

bind cq_uf cq_uf_check u_uf_check (
    .clk              (clk),
    .rst_n            (rst_n),
    .decode_start     (uf_if.decode_start),
    .init_done        (init_done),
    .port_valid       (port_valid),
    .port_ready       (port_ready),
    .port_req         (port_req),
    .port_slot        (port_slot),
    .head             (head),
    .tail             (tail),
    .entry_req        (entry_req),
    .entry_port       (entry_port),
    .accept_count     (accept_count),
    .commit_count     (commit_count),
    .group_take       (group_take),
    .group_port       (group_port),
    .group_find       (group_find),
    .rsp_valid        (rsp_valid),
    .rsp              (rsp),
    .count            (count),
    .commit           (head_commit),
    .head_req         (entry_req[head]),
    .head_growth      (entry_pass[head].growth),
    .head_tagged      (head_tagged),
    .head_rsp         (head_rsp),
    .group_tagged     (group_tagged),
    .side_match       (u_commit.match),
    .writes           (writes),
    .side_vertex      (u_commit.side_vertex),
    .side_root        (u_commit.root),
    .side_stale       (u_commit.stale),
    .side_forward     (u_commit.forward_hit),
    .side_current     (u_commit.current),
    .side_state       (u_commit.state),
    .halve_valid      (halve_valid),
    .halve_accept     (halve_accept),
    .generation       (generation),
    .advance          (advance),
    .side_done        (u_commit.side_done),
    .side_word        (u_commit.side_word),
    .bank_write_valid (bank_write_valid),
    .bank_write_vertex(bank_write_vertex),
    .bank_write_data  (bank_write_data),
    .halve_addr       (halve_addr),
    .halve_word       (halve_word)
);
