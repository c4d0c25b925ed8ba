// =============================================================================
// cq_uf_check.sv  Assertions for cq_uf
// =============================================================================

// A checker reads only the fields that its properties need
/* verilator lint_off UNUSEDSIGNAL */
module cq_uf_check
  import cq_pkg::*;
  import cq_uf_pkg::*;
(
    input logic                                             clk,
    input logic                                             rst_n,
    input logic                                             decode_start,
    input logic                                             init_done,
    input logic         [     UF_PORTS-1:0]                 port_valid,
    input logic         [     UF_PORTS-1:0]                 port_ready,
    input cq_uf_req_t   [     UF_PORTS-1:0]                 port_req,
    input logic         [     UF_PORTS-1:0][UF_ENTRY_W-1:0] port_slot,
    input logic         [   UF_ENTRY_W-1:0]                 head,
    input logic         [   UF_ENTRY_W-1:0]                 tail,
    input cq_uf_req_t   [   UF_ENTRIES-1:0]                 entry_req,
    input logic         [   UF_ENTRIES-1:0][ UF_PORT_W-1:0] entry_port,
    input logic         [   UF_COUNT_W-1:0]                 accept_count,
    input logic         [   UF_COUNT_W-1:0]                 commit_count,
    input logic         [     UF_PORTS-1:0]                 group_take,
    input logic         [     UF_PORTS-1:0][ UF_PORT_W-1:0] group_port,
    input logic         [     UF_PORTS-1:0]                 group_find,
    input logic         [     UF_PORTS-1:0]                 rsp_valid,
    input cq_uf_rsp_t   [     UF_PORTS-1:0]                 rsp,
    input logic         [     UF_ENTRY_W:0]                 count,
    input logic                                             commit,
    input cq_uf_req_t                                       head_req,
    input logic         [      UF_POOL-1:0]                 walker_start,
    input logic         [      UF_POOL-1:0]                 walker_busy,
    input logic         [      UF_POOL-1:0][UF_ENTRY_W-1:0] walker_owner,
    input logic         [      UF_POOL-1:0]                 walker_owner_side,
    input logic         [      UF_POOL-1:0]                 walker_end,
    input logic         [      UF_POOL-1:0][  VERTEX_W-1:0] walker_vertex,
    input cq_uf_word_t  [      UF_POOL-1:0]                 walker_word,
    input logic         [      UF_POOL-1:0]                 walker_start_defect,
    input logic         [      UF_POOL-1:0]                 walker_at_start,
    input logic         [      UF_POOL-1:0][  VERTEX_W-1:0] walker_current,
    input logic         [      UF_POOL-1:0]                 walker_request,
    input logic         [      UF_POOL-1:0][ UF_BANK_W-1:0] walker_bank,
    input logic         [      UF_POOL-1:0]                 walker_grant,
    input logic         [     UF_BANKS-1:0]                 read_valid,
    input logic         [     UF_BANKS-1:0][   UF_POOL-1:0] bank_grant,
    input logic         [     UF_BANKS-1:0]                 issued_valid,
    input logic         [     UF_BANKS-1:0][ UF_WORD_W-1:0] issued_word,
    input logic         [     UF_BANKS-1:0][ UF_POOL_W-1:0] issued_id,
    input logic         [     UF_BANKS-1:0][ UF_POOL_W-1:0] read_id,
    input logic         [     UF_BANKS-1:0]                 return_valid,
    input logic         [     UF_BANKS-1:0][ UF_POOL_W-1:0] return_id,
    input cq_uf_side_e  [UF_SIDE_COUNT-1:0]                 table_state,
    input logic         [UF_SIDE_COUNT-1:0][  VERTEX_W-1:0] table_vertex,
    input cq_uf_word_t  [UF_SIDE_COUNT-1:0]                 table_word,
    input logic         [UF_SIDE_COUNT-1:0]                 table_start_defect,
    input logic         [UF_SIDE_COUNT-1:0]                 table_at_start,
    input logic         [   UF_ENTRIES-1:0]                 entry_load,
    input logic         [   UF_ENTRIES-1:0]                 entry_retire,
    input logic         [     UF_ENTRY_W:0]                 assign_offset,
    input cq_uf_write_t [              1:0]                 writes,
    input logic         [     UF_SIDES-1:0][  VERTEX_W-1:0] side_vertex,
    input logic         [     UF_SIDES-1:0]                 side_root,
    input logic         [     UF_SIDES-1:0]                 side_stale,
    input logic         [     UF_SIDES-1:0]                 side_forward,
    input cq_uf_word_t  [     UF_SIDES-1:0]                 side_current,
    input cq_uf_state_t [     UF_SIDES-1:0]                 side_state,
    input logic         [     UF_BANKS-1:0]                 halve_valid,
    input logic         [     UF_BANKS-1:0]                 halve_accept,
    input logic         [     UF_TAG_W-1:0]                 generation,
    input logic                                             advance,
    input logic         [     UF_SIDES-1:0]                 side_done,
    input cq_uf_word_t  [     UF_SIDES-1:0]                 side_word,
    input logic         [     UF_BANKS-1:0]                 bank_write_valid,
    input logic         [     UF_BANKS-1:0][  VERTEX_W-1:0] bank_write_vertex,
    input cq_uf_word_t  [     UF_BANKS-1:0]                 bank_write_data
);
  localparam int SideA = 0;
  localparam int SideB = 1;
  localparam int CountW = $clog2(VERTEX_MAX + 1);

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

  // A union or boundary request commits only on roots that are current
  commit_on_root :
  assert property (commit && head_req.op inside {UF_BOUNDARY, UF_UNION} |-> side_root[SideA])
  else $error("%s on a vertex that is not a member", head_req.op.name());

  union_on_current_roots :
  assert property (commit && head_req.op == UF_UNION |-> !side_stale[SideA] && !side_stale[SideB])
  else $error("union committed on a root that was linked since it was found");

  // ===========================================================================
  // Walker pool
  // ===========================================================================

  // Age of a side counted from the head, side a before side b
  function automatic logic [UF_SIDE_W-1:0] side_age(input logic [UF_SIDE_W-1:0] side,
                                                    input logic [UF_ENTRY_W-1:0] from);
    return {side[UF_SIDE_W-1:1] - from, side[0]};
  endfunction

  logic [      UF_POOL-1:0][UF_SIDE_W-1:0] walker_side;
  logic [UF_SIDE_COUNT-1:0]                table_walking;
  logic [UF_SIDE_COUNT-1:0]                table_waiting;
  logic [UF_SIDE_COUNT-1:0]                table_outside;
  logic [    UF_SIDE_W-1:0]                oldest_waiting;
  logic [    UF_SIDE_W-1:0]                oldest_waiting_age;

  for (genvar walker = 0; walker < UF_POOL; walker++) begin : g_owner
    assign walker_side[walker] = {walker_owner[walker], walker_owner_side[walker]};

    busy_walker_walks :
    assert property (walker_busy[walker] |-> table_state[walker_side[walker]] == SIDE_WALK)
    else
      $error("walker %0d is busy for side %0d, which is not walking", walker, walker_side[walker]);

    for (genvar other = walker + 1; other < UF_POOL; other++) begin : g_other
      one_walker_per_side :
      assert property (walker_busy[walker] && walker_busy[other]
                       |-> walker_side[walker] != walker_side[other])
      else $error("walkers %0d and %0d both hold side %0d", walker, other, walker_side[walker]);
    end
  end

  walkers_match_sides :
  assert property ($countones(walker_busy) == $countones(table_walking))
  else
    $error(
        "%0d walkers busy for %0d walking sides", $countones(walker_busy), $countones(table_walking)
    );

  // The end of a walk reaches its side unchanged at the next edge
  for (genvar walker = 0; walker < UF_POOL; walker++) begin : g_handoff
    logic                         ended;
    logic         [UF_SIDE_W-1:0] ended_side;
    cq_uf_found_t                 ended_found;

    always_ff @(posedge clk) begin
      ended <= rst_n && walker_end[walker];
      ended_side <= walker_side[walker];
      ended_found <= '{
          vertex: walker_vertex[walker],
          word: walker_word[walker],
          start_defect: walker_start_defect[walker],
          at_start: walker_at_start[walker]
      };
    end

    handoff_to_side :
    assert property (walker_end[walker] |-> walker_busy[walker]
                     && table_state[walker_side[walker]] == SIDE_WALK)
    else $error("walker %0d ended for a side that is not walking", walker);

    handoff_taken :
    assert property (ended |-> !walker_busy[walker] && table_state[ended_side] == SIDE_DONE
                     && table_vertex[ended_side] == ended_found.vertex
                     && table_word[ended_side] == ended_found.word
                     && table_start_defect[ended_side] == ended_found.start_defect
                     && table_at_start[ended_side] == ended_found.at_start)
    else $error("side %0d did not take the end of walker %0d", ended_side, walker);
  end

  // A side that ended on its own operand still holds it
  for (genvar side = 0; side < UF_SIDE_COUNT; side++) begin : g_at_start
    logic [VERTEX_W-1:0] operand;

    assign operand = (side % UF_SIDES == 0) ? entry_req[side/UF_SIDES].a.addr
                                           : entry_req[side/UF_SIDES].b.addr;

    at_start_on_operand :
    assert property (table_state[side] == SIDE_DONE && table_at_start[side]
                     |-> table_vertex[side] == operand)
    else $error("side %0d left its operand but is marked at the start", side);
  end

  // Sides outside the table hold nothing

  always_comb begin
    for (int side = 0; side < UF_SIDE_COUNT; side++) begin
      table_walking[side] = (table_state[side] == SIDE_WALK);
      table_waiting[side] = (table_state[side] == SIDE_WAIT);
      table_outside[side] = (int'(side_age(UF_SIDE_W'(side), head)) >= 2 * int'(count));
    end
  end

  sides_outside_idle :
  assert property (table_outside == '0 || &(~table_outside | ~(table_walking | table_waiting)))
  else $error("a side outside the table waits or walks");

  cursor_in_table :
  assert property (assign_offset <= count)
  else $error("assignment cursor %0d beyond the %0d requests", assign_offset, count);

  cursor_before_waiting :
  assert property (&(~table_waiting | ~table_outside)
                   && (table_waiting == '0 || int'(oldest_waiting_age) >= 2 * int'(assign_offset)))
  else $error("a side below the assignment cursor waits");

  // Walkers are given oldest first. The cycle in which a side was last not
  // waiting is kept, and no younger side may hold a walker given since then.
  int unsigned cycle;
  int unsigned wait_cycle [UF_SIDE_COUNT];
  int unsigned given_cycle[      UF_POOL];

  always_ff @(posedge clk) begin
    if (!rst_n) cycle <= 0;
    else cycle <= cycle + 1;
    for (int side = 0; side < UF_SIDE_COUNT; side++) begin
      if (!table_waiting[side]) wait_cycle[side] <= cycle;
    end
    for (int walker = 0; walker < UF_POOL; walker++) begin
      if (walker_start[walker]) given_cycle[walker] <= cycle;
    end
  end

  for (genvar walker = 0; walker < UF_POOL; walker++) begin : g_order
    logic overtaken;

    always_comb begin
      overtaken = 1'b0;
      for (int side = 0; side < UF_SIDE_COUNT; side++) begin
        if (walker_busy[walker] && table_waiting[side] && side_age(
                UF_SIDE_W'(side), head
            ) < side_age(
                walker_side[walker], head
            ) && given_cycle[walker] >= wait_cycle[side]) begin
          overtaken = 1'b1;
        end
      end
    end

    given_oldest_first :
    assert property (!overtaken)
    else
      $error("walker %0d went to side %0d past an older waiting side", walker, walker_side[walker]);
  end

  // A walker frees only after the last read of its walk has returned, so no
  // read of an old walk reaches a new owner
  logic [UF_BANKS-1:0]                flight_valid[3];
  logic [UF_BANKS-1:0][UF_POOL_W-1:0] flight_id   [3];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int stage = 0; stage < 3; stage++) flight_valid[stage] <= '0;
    end else begin
      flight_valid[0] <= read_valid;
      flight_valid[1] <= flight_valid[0];
      flight_valid[2] <= flight_valid[1];
    end
    flight_id[0] <= read_id;
    flight_id[1] <= flight_id[0];
    flight_id[2] <= flight_id[1];
  end

  for (genvar walker = 0; walker < UF_POOL; walker++) begin : g_flight
    logic in_flight;

    always_comb begin
      in_flight = 1'b0;
      for (int bank = 0; bank < UF_BANKS; bank++) begin
        for (int stage = 0; stage < 3; stage++) begin
          if (flight_valid[stage][bank] && int'(flight_id[stage][bank]) == walker) in_flight = 1'b1;
        end
        if (issued_valid[bank] && int'(issued_id[bank]) == walker) in_flight = 1'b1;
        if (return_valid[bank] && int'(return_id[bank]) == walker) in_flight = 1'b1;
      end
    end

    free_without_reads :
    assert property (!walker_busy[walker] |-> !in_flight && !walker_request[walker])
    else $error("walker %0d is free with a read in flight", walker);
  end

  // ===========================================================================
  // Bounds
  // ===========================================================================

  // The oldest waiting side gets a walker within UF_WAIT_BOUND cycles
  logic        [UF_SIDE_W-1:0] previous_waiting;
  logic                        previous_valid;
  int unsigned                 waited_cycles;

  always_comb begin
    oldest_waiting     = '0;
    oldest_waiting_age = '1;
    for (int side = 0; side < UF_SIDE_COUNT; side++) begin
      if (table_waiting[side] && side_age(UF_SIDE_W'(side), head) <= oldest_waiting_age) begin
        oldest_waiting     = UF_SIDE_W'(side);
        oldest_waiting_age = side_age(UF_SIDE_W'(side), head);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      previous_valid <= 1'b0;
      waited_cycles  <= 0;
    end else begin
      previous_valid   <= (table_waiting != '0);
      previous_waiting <= oldest_waiting;
      if (table_waiting == '0 || !previous_valid || previous_waiting != oldest_waiting)
        waited_cycles <= 1;
      else waited_cycles <= waited_cycles + 1;
    end
  end

  wait_bounded :
  assert property (table_waiting != '0 && previous_valid && previous_waiting == oldest_waiting
                   |-> waited_cycles < UF_WAIT_BOUND)
  else $error("side %0d waited %0d cycles for a walker", oldest_waiting, waited_cycles);

  // A walk at the head ends within UF_WALK_BOUND cycles of its start, or of
  // the cycle its request reached the head when that is later
  for (genvar side = 0; side < UF_SIDES; side++) begin : g_head_walk
    logic        [UF_SIDE_W-1:0] index;
    logic                        walking;
    int unsigned                 walked_cycles;

    assign index   = {head, 1'(side)};
    assign walking = (count != '0) && table_walking[index];

    always_ff @(posedge clk) begin
      if (!rst_n || !walking || $changed(head)) walked_cycles <= 0;
      else walked_cycles <= walked_cycles + 1;
    end

    head_walk_bounded :
    assert property (walking |-> walked_cycles < UF_WALK_BOUND)
    else $error("side %0d of the head walked %0d cycles", side, walked_cycles);
  end

  // ===========================================================================
  // Bank reads
  // ===========================================================================

  // A bank serves the oldest walker that waits on it
  for (genvar walker = 0; walker < UF_POOL; walker++) begin : g_age
    logic [UF_SIDE_W-1:0] age;
    logic [UF_SIDE_W-1:0] served_age;

    assign age        = side_age(walker_side[walker], head);
    assign served_age = side_age(walker_side[read_id[walker_bank[walker]]], head);

    bank_oldest_first :
    assert property (walker_request[walker] |-> read_valid[walker_bank[walker]]
                     && walker_request[read_id[walker_bank[walker]]]
                     && walker_bank[read_id[walker_bank[walker]]] == walker_bank[walker]
                     && served_age <= age)
    else $error("bank %0d served a younger walker than %0d", walker_bank[walker], walker);
  end

  for (genvar bank = 0; bank < UF_BANKS; bank++) begin : g_grant
    grant_one_hot :
    assert property ($onehot0(
        bank_grant[bank]
    ) && ((bank_grant[bank] != '0) == read_valid[bank]) &&
        (!read_valid[bank] || bank_grant[bank][read_id[bank]]))
    else $error("bank %0d grant %b does not match its read", bank, bank_grant[bank]);
  end

  // A found root that a commit links under another root is left for the new
  // parent in the next cycle, so no request completes on a stale root
  for (genvar side = 0; side < UF_SIDE_COUNT; side++) begin : g_replay
    logic                linked;
    logic [VERTEX_W-1:0] parent;

    always_comb begin
      linked = 1'b0;
      parent = '0;
      for (int slot = 0; slot < 2; slot++) begin
        if (writes[slot].valid && writes[slot].addr == table_vertex[side]
            && !writes[slot].word.root) begin
          linked = 1'b1;
          parent = writes[slot].word.payload.link.parent;
        end
      end
    end

    logic                replay;
    logic [VERTEX_W-1:0] replay_parent;

    always_ff @(posedge clk) begin
      replay        <= rst_n && table_state[side] == SIDE_DONE && linked
                    && !entry_load[side/UF_SIDES] && !entry_retire[side/UF_SIDES];
      replay_parent <= parent;
    end

    replay_after_link :
    assert property (replay |-> table_vertex[side] == replay_parent)
    else $error("side %0d completed on a root that was linked", side);
  end

  // A walker leaves its wait without a grant of its own only for a read of
  // its word issued after it had already waited a full cycle
  for (genvar walker = 0; walker < UF_POOL; walker++) begin : g_share
    logic matching;
    logic waited;
    logic waiting;
    logic denied;
    logic matched;

    assign matching = issued_valid[walker_bank[walker]]
                    && issued_word[walker_bank[walker]] == uf_word(
        walker_current[walker]
    );

    always_ff @(posedge clk) begin
      waited  <= rst_n && waiting;
      waiting <= rst_n && walker_request[walker];
      denied  <= walker_request[walker] && !walker_grant[walker];
      matched <= matching;
    end

    shared_read_after_wait :
    assert property (waiting && denied && !walker_request[walker] && !walker_start[walker]
                     |-> waited && matched)
    else $error("walker %0d took a read it had not waited for", walker);
  end

  // ===========================================================================
  // Finds terminate
  // ===========================================================================

  // A find reads at most one word per level, so a chain longer than the table
  // would be a cycle
  for (genvar walker = 0; walker < UF_POOL; walker++) begin : g_walker
    logic [CountW-1:0] steps;
    logic              stepped;

    always_comb begin
      stepped = 1'b0;
      for (int bank = 0; bank < UF_BANKS; bank++) begin
        if (return_valid[bank] && int'(return_id[bank]) == walker) stepped = 1'b1;
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n || walker_start[walker]) steps <= '0;
      else if (stepped && steps != '1) steps <= steps + 1'b1;
    end

    find_terminates :
    assert property (int'(steps) < VERTEX_MAX)
    else $error("walker %0d read %0d words without reaching a root", walker, steps);
  end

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
  logic       [  UF_PORTS-1:0]                expected_rsp;
  logic                                       queue_overflow;
  logic       [UF_ENTRIES-1:0]                entry_matches;

  function automatic logic same_request(input cq_uf_req_t stored, input cq_uf_req_t queued,
                                        input logic [UF_PORT_W-1:0] port);
    if (int'(port) == UF_PEEL_PORT) return stored.op == queued.op && stored.a == queued.a;
    return stored == queued;
  endfunction

  always_comb begin
    queue_req_next  = '0;
    queue_port_next = '0;
    popped_ports    = '0;
    queue_overflow  = 1'b0;

    for (int slot = 0; slot < UF_PORTS; slot++) begin
      if (slot < int'(commit_count)) popped_ports[queue_port[slot]] = 1'b1;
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
      queue_count  <= '0;
      expected_rsp <= '0;
    end else begin
      queue_count  <= queue_fill;
      expected_rsp <= popped_ports;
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
  // Responses
  // ===========================================================================

  for (genvar port = 0; port < UF_PORTS; port++) begin : g_rsp
    delta_in_range :
    assert property (rsp_valid[port] |-> rsp[port].active_delta inside {
      -3'sd2, -3'sd1, 3'sd0, 3'sd1
    })
    else $error("active_delta %0d out of range", rsp[port].active_delta);

    member_has_root :
    assert property (rsp_valid[port] && rsp[port].member |-> rsp[port].root.size != '0)
    else $error("member response with an empty cluster");
  end

  // ===========================================================================
  // Coverage
  // ===========================================================================

  halving_dropped :
  cover property (|(halve_valid & ~halve_accept));

  equal_size_link :
  cover property (link && side_state[SideA].size == side_state[SideB].size);

  all_ports_waiting :
  cover property (&port_valid);

  full_group :
  cover property (&group_take);

endmodule
/* verilator lint_on UNUSEDSIGNAL */

bind cq_uf cq_uf_check u_uf_check (
    .clk                (clk),
    .rst_n              (rst_n),
    .decode_start       (uf_if.decode_start),
    .init_done          (init_done),
    .port_valid         (port_valid),
    .port_ready         (port_ready),
    .port_req           (port_req),
    .port_slot          (port_slot),
    .head               (head),
    .tail               (tail),
    .entry_req          (entry_req),
    .entry_port         (entry_port),
    .accept_count       (accept_count),
    .commit_count       (commit_count),
    .group_take         (group_take),
    .group_port         (group_port),
    .group_find         (group_find),
    .rsp_valid          (rsp_valid),
    .rsp                (rsp),
    .count              (count),
    .commit             (head_commit),
    .head_req           (entry_req[head]),
    .walker_start       (walker_start),
    .walker_busy        (walker_busy),
    .walker_owner       (walker_owner),
    .walker_owner_side  (walker_owner_side),
    .walker_end         (walker_end),
    .walker_vertex      (walker_vertex),
    .walker_word        (walker_word),
    .walker_start_defect(walker_start_defect),
    .walker_at_start    (walker_at_start),
    .walker_current     (walker_current),
    .walker_request     (walker_request),
    .walker_bank        (walker_bank),
    .walker_grant       (walker_grant),
    .read_valid         (read_valid),
    .bank_grant         (bank_grant),
    .issued_valid       (issued_valid),
    .issued_word        (issued_word),
    .issued_id          (issued_id),
    .read_id            (read_id),
    .return_valid       (return_valid),
    .return_id          (return_id),
    .table_state        (side_state),
    .table_vertex       (side_vertex),
    .table_word         (side_word),
    .table_start_defect (side_start_defect),
    .table_at_start     (side_at_start),
    .entry_load         (entry_load),
    .entry_retire       (entry_retire),
    .assign_offset      (assign_offset),
    .writes             (writes),
    .side_vertex        (u_commit.side_vertex),
    .side_root          (u_commit.root),
    .side_stale         (u_commit.stale),
    .side_forward       (u_commit.forward_hit),
    .side_current       (u_commit.current),
    .side_state         (u_commit.state),
    .halve_valid        (halve_valid),
    .halve_accept       (halve_accept),
    .generation         (generation),
    .advance            (advance),
    .side_done          (u_commit.side_done),
    .side_word          (u_commit.side_word),
    .bank_write_valid   (bank_write_valid),
    .bank_write_vertex  (bank_write_vertex),
    .bank_write_data    (bank_write_data)
);
