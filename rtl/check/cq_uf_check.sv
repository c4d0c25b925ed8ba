// =============================================================================
// cq_uf_check.sv  Assertions for cq_uf
// =============================================================================

// A checker reads only the fields that its properties need
/* verilator lint_off UNUSEDSIGNAL */
module cq_uf_check
  import cq_pkg::*;
  import cq_uf_pkg::*;
(
    input logic                                           clk,
    input logic                                           rst_n,
    input logic                                           decode_start,
    input logic                                           init_done,
    input logic         [  UF_PORTS-1:0]                  port_valid,
    input logic         [  UF_PORTS-1:0]                  port_ready,
    input cq_uf_req_t   [  UF_PORTS-1:0]                  port_req,
    input logic         [  UF_PORTS-1:0][ UF_ENTRY_W-1:0] port_slot,
    input logic         [UF_ENTRY_W-1:0]                  head,
    input logic         [UF_ENTRY_W-1:0]                  tail,
    input cq_uf_req_t   [UF_ENTRIES-1:0]                  entry_req,
    input logic         [UF_ENTRIES-1:0][  UF_PORT_W-1:0] entry_port,
    input logic         [UF_COUNT_W-1:0]                  accept_count,
    input logic         [UF_COUNT_W-1:0]                  commit_count,
    input logic         [  UF_PORTS-1:0]                  group_take,
    input logic         [  UF_PORTS-1:0][  UF_PORT_W-1:0] group_port,
    input logic         [  UF_PORTS-1:0]                  group_find,
    input logic         [  UF_PORTS-1:0]                  rsp_valid,
    input cq_uf_rsp_t   [  UF_PORTS-1:0]                  rsp,
    input logic         [  UF_ENTRY_W:0]                  count,
    input logic                                           commit,
    input cq_uf_req_t                                     head_req,
    input logic         [UF_WALKERS-1:0]                  walker_start,
    input logic         [UF_WALKERS-1:0]                  walker_retire,
    input logic         [UF_WALKERS-1:0]                  walker_done,
    input logic         [UF_WALKERS-1:0][   VERTEX_W-1:0] walker_current,
    input logic         [UF_WALKERS-1:0]                  walker_request,
    input logic         [UF_WALKERS-1:0][  UF_BANK_W-1:0] walker_bank,
    input logic         [  UF_BANKS-1:0]                  read_valid,
    input logic         [  UF_BANKS-1:0]                  issued_valid,
    input logic         [  UF_BANKS-1:0][  UF_WORD_W-1:0] issued_word,
    input logic         [UF_WALKERS-1:0]                  walker_grant,
    input logic         [  UF_BANKS-1:0][UF_WALKER_W-1:0] read_id,
    input logic         [  UF_BANKS-1:0]                  return_valid,
    input logic         [  UF_BANKS-1:0][UF_WALKER_W-1:0] return_id,
    input cq_uf_write_t [           1:0]                  writes,
    input logic         [  UF_SIDES-1:0][   VERTEX_W-1:0] side_vertex,
    input logic         [  UF_SIDES-1:0]                  side_root,
    input logic         [  UF_SIDES-1:0]                  side_stale,
    input logic         [  UF_SIDES-1:0]                  side_forward,
    input cq_uf_word_t  [  UF_SIDES-1:0]                  side_current,
    input cq_uf_state_t [  UF_SIDES-1:0]                  side_state,
    input logic         [  UF_BANKS-1:0]                  halve_valid,
    input logic         [  UF_BANKS-1:0]                  halve_accept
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

  // A bank serves the oldest walker that waits on it
  for (genvar walker = 0; walker < UF_WALKERS; walker++) begin : g_age
    logic [UF_WALKER_W-1:0] age;
    logic [UF_WALKER_W-1:0] served_age;

    assign age        = UF_WALKER_W'(walker) - {head, 1'b0};
    assign served_age = read_id[walker_bank[walker]] - {head, 1'b0};

    bank_oldest_first :
    assert property (walker_request[walker] |-> read_valid[walker_bank[walker]]
                     && served_age <= age)
    else $error("bank %0d served a younger walker than %0d", walker_bank[walker], walker);
  end

  // A found root that a commit links under another root is left for the new
  // parent in the next cycle, so no request completes on a stale root
  for (genvar walker = 0; walker < UF_WALKERS; walker++) begin : g_replay
    logic                linked;
    logic [VERTEX_W-1:0] parent;

    always_comb begin
      linked = 1'b0;
      parent = '0;
      for (int slot = 0; slot < 2; slot++) begin
        if (writes[slot].valid && writes[slot].addr == walker_current[walker]
            && !writes[slot].word.root) begin
          linked = 1'b1;
          parent = writes[slot].word.payload.link.parent;
        end
      end
    end

    logic                replay;
    logic [VERTEX_W-1:0] replay_parent;

    always_ff @(posedge clk) begin
      replay        <= rst_n && walker_done[walker] && linked && !walker_start[walker]
                    && !walker_retire[walker];
      replay_parent <= parent;
    end

    replay_after_link :
    assert property (replay |-> walker_current[walker] == replay_parent)
    else $error("walker %0d completed on a root that was linked", walker);
  end

  // A walker leaves its wait without a grant of its own only for a read of
  // its word issued after it had already waited a full cycle
  for (genvar walker = 0; walker < UF_WALKERS; walker++) begin : g_share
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
  // Finds terminate
  // ===========================================================================

  // A find reads at most one word per level, so a chain longer than the table
  // would be a cycle
  for (genvar walker = 0; walker < UF_WALKERS; walker++) begin : g_walker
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

  slots_distinct :
  assert property (writes[0].valid && writes[1].valid |-> writes[0].addr != writes[1].addr)
  else $error("one commit wrote one word twice");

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
    .clk           (clk),
    .rst_n         (rst_n),
    .decode_start  (uf_if.decode_start),
    .init_done     (init_done),
    .port_valid    (port_valid),
    .port_ready    (port_ready),
    .port_req      (port_req),
    .port_slot     (port_slot),
    .head          (head),
    .tail          (tail),
    .entry_req     (entry_req),
    .entry_port    (entry_port),
    .accept_count  (accept_count),
    .commit_count  (commit_count),
    .group_take    (group_take),
    .group_port    (group_port),
    .group_find    (group_find),
    .rsp_valid     (rsp_valid),
    .rsp           (rsp),
    .count         (count),
    .commit        (head_commit),
    .head_req      (entry_req[head]),
    .walker_start  (walker_start),
    .walker_retire (walker_retire),
    .walker_done   (walker_done),
    .walker_current(walker_current),
    .walker_request(walker_request),
    .walker_bank   (walker_bank),
    .read_valid    (read_valid),
    .issued_valid  (issued_valid),
    .issued_word   (issued_word),
    .walker_grant  (walker_grant),
    .read_id       (read_id),
    .return_valid  (return_valid),
    .return_id     (return_id),
    .writes        (writes),
    .side_vertex   (u_commit.side_vertex),
    .side_root     (u_commit.root),
    .side_stale    (u_commit.stale),
    .side_forward  (u_commit.forward_hit),
    .side_current  (u_commit.current),
    .side_state    (u_commit.state),
    .halve_valid   (halve_valid),
    .halve_accept  (halve_accept)
);
