// =============================================================================
// cq_uf_pool_check.sv  Assertions for the walker pool of cq_uf
// =============================================================================

// A checker reads only the fields that its properties need
/* verilator lint_off UNUSEDSIGNAL */
module cq_uf_pool_check
  import cq_pkg::*;
  import cq_uf_pkg::*;
(
    input logic                                             clk,
    input logic                                             rst_n,
    input logic         [   UF_ENTRY_W-1:0]                 head,
    input logic         [     UF_ENTRY_W:0]                 count,
    input cq_uf_req_t   [   UF_ENTRIES-1:0]                 entry_req,
    input cq_uf_pass_t  [   UF_ENTRIES-1:0]                 entry_pass,
    input logic         [   UF_ENTRIES-1:0]                 entry_load,
    input logic         [   UF_ENTRIES-1:0]                 entry_retire,
    input logic         [     UF_ENTRY_W:0]                 assign_offset,
    input logic         [      UF_POOL-1:0]                 walker_start,
    input logic         [      UF_POOL-1:0][ UF_SIDE_W-1:0] walker_start_side,
    input cq_uf_pass_t  [      UF_POOL-1:0]                 walker_pass,
    input logic         [      UF_POOL-1:0]                 walker_busy,
    input logic         [      UF_POOL-1:0][UF_ENTRY_W-1:0] walker_owner,
    input logic         [      UF_POOL-1:0]                 walker_owner_side,
    input logic         [      UF_POOL-1:0]                 walker_found,
    input logic         [      UF_POOL-1:0]                 walker_end,
    input logic         [      UF_POOL-1:0][  VERTEX_W-1:0] walker_vertex,
    input cq_uf_word_t  [      UF_POOL-1:0]                 walker_word,
    input logic         [      UF_POOL-1:0]                 walker_start_defect,
    input logic         [      UF_POOL-1:0]                 walker_at_start,
    input logic         [      UF_POOL-1:0]                 walker_match,
    input logic         [      UF_POOL-1:0][  VERTEX_W-1:0] walker_current,
    input logic         [      UF_POOL-1:0]                 walker_request,
    input logic         [      UF_POOL-1:0][ UF_BANK_W-1:0] walker_bank,
    input logic         [      UF_POOL-1:0]                 walker_grant,
    input logic         [     UF_BANKS-1:0]                 read_valid,
    input logic         [     UF_BANKS-1:0][   UF_POOL-1:0] bank_grant,
    input logic         [     UF_BANKS-1:0][ UF_POOL_W-1:0] read_id,
    input logic         [     UF_BANKS-1:0]                 issued_valid,
    input logic         [     UF_BANKS-1:0][ UF_WORD_W-1:0] issued_word,
    input logic         [     UF_BANKS-1:0][ UF_POOL_W-1:0] issued_id,
    input logic         [     UF_BANKS-1:0]                 return_valid,
    input logic         [     UF_BANKS-1:0][ UF_POOL_W-1:0] return_id,
    input cq_uf_write_t [              1:0]                 writes,
    input cq_uf_side_e  [UF_SIDE_COUNT-1:0]                 table_state,
    input logic         [UF_SIDE_COUNT-1:0][  VERTEX_W-1:0] table_vertex,
    input cq_uf_word_t  [UF_SIDE_COUNT-1:0]                 table_word,
    input logic         [UF_SIDE_COUNT-1:0]                 table_start_defect,
    input logic         [UF_SIDE_COUNT-1:0]                 table_at_start,
    input logic         [UF_SIDE_COUNT-1:0]                 table_match
);
  localparam int CountW = $clog2(VERTEX_MAX + 1);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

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

  // The pass a walker uses is the one its entry held when the walk started,
  // and the entry is not loaded again while the walker serves it
  for (genvar walker = 0; walker < UF_POOL; walker++) begin : g_pass
    cq_uf_pass_t given_pass;

    always_ff @(posedge clk) begin
      if (walker_start[walker]) given_pass <= entry_pass[walker_start_side[walker][UF_SIDE_W-1:1]];
    end

    walker_pass_of_entry :
    assert property (walker_busy[walker] |-> walker_pass[walker] == given_pass
                     && walker_pass[walker] == entry_pass[walker_owner[walker]])
    else
      $error(
          "walker %0d uses pass %0d, its walk started with pass %0d",
          walker,
          walker_pass[walker].pass,
          given_pass.pass
      );

    walker_entry_kept :
    assert property (walker_busy[walker] |-> !entry_load[walker_owner[walker]])
    else $error("entry %0d is loaded while walker %0d serves it", walker_owner[walker], walker);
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
          at_start: walker_at_start[walker],
          pass_match: walker_match[walker]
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
                     && table_at_start[ended_side] == ended_found.at_start
                     && table_match[ended_side] == ended_found.pass_match)
    else $error("side %0d did not take the end of walker %0d", ended_side, walker);
  end

  // A side that ended where its walk started still holds that vertex, the
  // hint of a hinted side a and the operand otherwise
  for (genvar side = 0; side < UF_SIDE_COUNT; side++) begin : g_at_start
    cq_uf_req_t                request;
    logic       [VERTEX_W-1:0] operand;

    assign request = entry_req[side/UF_SIDES];
    assign operand = (side % UF_SIDES != 0) ? request.b.addr
                   : request.hint_valid ? request.hint : request.a.addr;

    at_start_on_operand :
    assert property (table_state[side] == SIDE_DONE && table_at_start[side]
                     |-> table_vertex[side] == operand)
    else $error("side %0d left its start vertex but is marked at the start", side);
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
  // parent in the next cycle, so no request completes on a stale root. A
  // growth find stays on a root linked by a union of its own pass.
  for (genvar side = 0; side < UF_SIDE_COUNT; side++) begin : g_replay
    cq_uf_pass_t                request;
    logic                       linked;
    logic                       own_pass;
    logic        [VERTEX_W-1:0] parent;

    assign request = entry_pass[side/UF_SIDES];

    always_comb begin
      linked   = 1'b0;
      own_pass = 1'b0;
      parent   = '0;
      for (int slot = 0; slot < 2; slot++) begin
        if (writes[slot].valid && writes[slot].addr == table_vertex[side]
            && !writes[slot].word.root) begin
          linked   = 1'b1;
          own_pass = request.growth && writes[slot].word.pass_tag == request.pass;
          parent   = writes[slot].word.payload.link.parent;
        end
      end
    end

    logic                replay;
    logic                stay;
    logic [VERTEX_W-1:0] replay_parent;
    logic [VERTEX_W-1:0] stay_vertex;

    always_ff @(posedge clk) begin
      replay        <= rst_n && table_state[side] == SIDE_DONE && linked && !own_pass
                    && !entry_load[side/UF_SIDES] && !entry_retire[side/UF_SIDES];
      stay          <= rst_n && table_state[side] == SIDE_DONE && linked && own_pass
                    && !entry_load[side/UF_SIDES] && !entry_retire[side/UF_SIDES];
      replay_parent <= parent;
      stay_vertex <= table_vertex[side];
    end

    replay_after_link :
    assert property (replay |-> table_vertex[side] == replay_parent)
    else $error("side %0d completed on a root that was linked", side);

    stay_after_own_link :
    assert property (stay |-> table_vertex[side] == stay_vertex && !table_word[side].root
                     && table_match[side])
    else $error("side %0d left a root linked by a union of its own pass", side);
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
  // Coverage
  // ===========================================================================

  pool_exhausted :
  cover property (&walker_busy && table_waiting != '0);

  handoff_held :
  cover property (|(walker_found & ~walker_end));

  union_sides_waiting :
  cover property (table_waiting[{head, 1'b0}] && table_waiting[{head, 1'b1}]);

endmodule
/* verilator lint_on UNUSEDSIGNAL */

bind cq_uf cq_uf_pool_check u_uf_pool_check (
    .clk                (clk),
    .rst_n              (rst_n),
    .head               (head),
    .count              (count),
    .entry_req          (entry_req),
    .entry_pass         (entry_pass),
    .entry_load         (entry_load),
    .entry_retire       (entry_retire),
    .assign_offset      (assign_offset),
    .walker_start       (walker_start),
    .walker_start_side  (walker_start_side),
    .walker_pass        (walker_pass),
    .walker_busy        (walker_busy),
    .walker_owner       (walker_owner),
    .walker_owner_side  (walker_owner_side),
    .walker_found       (walker_found),
    .walker_end         (walker_end),
    .walker_vertex      (walker_vertex),
    .walker_word        (walker_word),
    .walker_start_defect(walker_start_defect),
    .walker_at_start    (walker_at_start),
    .walker_match       (walker_match),
    .walker_current     (walker_current),
    .walker_request     (walker_request),
    .walker_bank        (walker_bank),
    .walker_grant       (walker_grant),
    .read_valid         (read_valid),
    .bank_grant         (bank_grant),
    .read_id            (read_id),
    .issued_valid       (issued_valid),
    .issued_word        (issued_word),
    .issued_id          (issued_id),
    .return_valid       (return_valid),
    .return_id          (return_id),
    .writes             (writes),
    .table_state        (side_state),
    .table_vertex       (side_vertex),
    .table_word         (side_word),
    .table_start_defect (side_start_defect),
    .table_at_start     (side_at_start),
    .table_match        (side_match)
);
