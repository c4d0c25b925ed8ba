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
    input logic                                           accept,
    input logic                                           rsp_valid,
    input logic         [ UF_PORT_W-1:0]                  rsp_port,
    input cq_uf_rsp_t                                     rsp,
    input logic         [  UF_ENTRY_W:0]                  count,
    input logic                                           commit,
    input cq_uf_req_t                                     head_req,
    input logic         [UF_WALKERS-1:0]                  walker_start,
    input logic         [  UF_BANKS-1:0]                  return_valid,
    input logic         [  UF_BANKS-1:0][UF_WALKER_W-1:0] return_id,
    input cq_uf_write_t [           1:0]                  writes,
    input logic         [  UF_SIDES-1:0][   VERTEX_W-1:0] side_vertex,
    input logic         [  UF_SIDES-1:0]                  side_root,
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
  assert property (accept |-> init_done)
  else $error("request accepted before init_done");

  init_done_stays :
  assert property (init_done |=> init_done)
  else $error("init_done fell");

  one_request_per_cycle :
  assert property ($onehot0(port_valid & port_ready))
  else $error("more than one request accepted in a cycle");

  for (genvar port = 0; port < UF_PORTS; port++) begin : g_port
    logic [UF_ENTRY_W:0] outstanding;
    logic                taken;
    logic                answered;

    assign taken    = port_valid[port] && port_ready[port];
    assign answered = rsp_valid && (int'(rsp_port) == port);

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
  assert property (accept |-> int'(count) < UF_ENTRIES)
  else $error("request accepted into a full table");

  commit_with_entry :
  assert property (commit |-> count != '0)
  else $error("commit from an empty table");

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

  commit_on_root :
  assert property (commit && head_req.op inside {UF_BOUNDARY, UF_UNION} |-> side_root[SideA])
  else $error("%s on a vertex that is not a member", head_req.op.name());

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

  delta_in_range :
  assert property (rsp_valid |-> rsp.active_delta inside {-3'sd2, -3'sd1, 3'sd0, 3'sd1})
  else $error("active_delta %0d out of range", rsp.active_delta);

  member_has_root :
  assert property (rsp_valid && rsp.member |-> rsp.root.size != '0)
  else $error("member response with an empty cluster");

  // ===========================================================================
  // Coverage
  // ===========================================================================

  halving_dropped :
  cover property (|(halve_valid & ~halve_accept));

  equal_size_link :
  cover property (link && side_state[SideA].size == side_state[SideB].size);

  both_ports_waiting :
  cover property (&port_valid);

endmodule
/* verilator lint_on UNUSEDSIGNAL */

bind cq_uf cq_uf_check u_uf_check (
    .clk         (clk),
    .rst_n       (rst_n),
    .decode_start(uf_if.decode_start),
    .init_done   (init_done),
    .port_valid  (port_valid),
    .port_ready  (port_ready),
    .port_req    (port_req),
    .accept      (accept),
    .rsp_valid   (rsp_valid),
    .rsp_port    (rsp_port),
    .rsp         (rsp),
    .count       (count),
    .commit      (commit),
    .head_req    (entry_req[head]),
    .walker_start(walker_start),
    .return_valid(return_valid),
    .return_id   (return_id),
    .writes      (writes),
    .side_vertex (u_commit.side_vertex),
    .side_root   (u_commit.root),
    .side_state  (u_commit.state),
    .halve_valid (halve_valid),
    .halve_accept(halve_accept)
);
