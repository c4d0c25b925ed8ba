// =============================================================================
// cq_uf_formal.sv  Formal harness of cq_uf, root table acyclicity
// =============================================================================

module cq_uf_formal
  import cq_pkg::*;
  import cq_uf_pkg::*;
#(
    parameter int VERTICES   = 4,
    parameter int LANES      = 1,
    parameter bit PEEL       = 1'b1,
    parameter bit FROM_RESET = 1'b1
) (
    input logic                                                   clk,
    input logic                                                   rst_n,
    input logic                                                   decode_start,
    input logic      [           LANES-1:0]                       lane_valid,
    input cq_uf_op_e [           LANES-1:0]                       lane_op,
    input logic      [           LANES-1:0][$clog2(VERTICES)-1:0] a_index,
    input logic      [           LANES-1:0][$clog2(VERTICES)-1:0] b_index,
    input logic      [           LANES-1:0]                       hint_valid,
    input logic      [           LANES-1:0][        VERTEX_W-1:0] hint,
    input logic                                                   peel_valid,
    input logic      [$clog2(VERTICES)-1:0]                       peel_index,
    input logic      [        VERTICES-1:0][        VERTEX_W-1:0] vertex_choice
);

  localparam int IndexW = $clog2(VERTICES);
  localparam int OutstandingW = UF_ENTRY_W + 3;

  typedef logic [IndexW-1:0] index_t;

  // ===========================================================================
  // Start and vertex set
  // ===========================================================================

  logic                              started = 1'b0;
  logic [VERTICES-1:0][VERTEX_W-1:0] vertex;
  logic [VERTICES-1:0][VERTEX_W-1:0] vertex_held;

  always_ff @(posedge clk) started <= 1'b1;

  // From reset, or from a quiet unit whose table holds any acyclic forest
  always_comb begin
    if (FROM_RESET && !started)
      assume (!rst_n);
      else assume (rst_n);
  end

  // The solver picks the vertices in the first cycle, and requests name only these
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

  // Layers, rows, k and edge indices only reach the anchor and the lowest
  // layer, never a parent pointer, so they are left at zero to keep the model
  // small. Lane 0 and, with PEEL set, the peel port are driven and the other
  // lanes are tied off, because every port enters the same in-order request
  // table. A hint may be any vertex of the tree of a, an old root included,
  // and the hint of a defect request is left free.
  cq_uf_req_t [LANES-1:0] request;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      request[lane]            = '0;
      request[lane].op         = lane_op[lane];
      request[lane].a.addr     = vertex[a_index[lane]];
      request[lane].b.addr     = vertex[b_index[lane]];
      request[lane].hint_valid = hint_valid[lane];
      request[lane].hint       = hint[lane];
    end
  end

  // ===========================================================================
  // Unit
  // ===========================================================================

  cq_uf_if uf_if ();

  assign uf_if.decode_start = decode_start;
  assign uf_if.lane_valid   = GROW_LANES'(lane_valid);
  assign uf_if.peel_valid   = PEEL && peel_valid;

  always_comb begin
    uf_if.peel_vertex      = '0;
    uf_if.peel_vertex.addr = vertex[peel_index];
  end

  for (genvar lane = 0; lane < GROW_LANES; lane++) begin : g_lane
    if (lane < LANES) begin : g_driven
      assign uf_if.lane_req[lane] = request[lane];
    end else begin : g_tied
      assign uf_if.lane_req[lane] = '0;
    end
  end

  cq_uf u_uf (
      .clk  (clk),
      .rst_n(rst_n),
      .uf_if(uf_if.uf)
  );

  // ===========================================================================
  // Request contract
  // ===========================================================================

  logic      [       LANES-1:0]               lane_fire;
  logic      [OutstandingW-1:0]               outstanding;
  logic      [OutstandingW-1:0]               answered;
  logic                                       opened;
  logic      [    VERTICES-1:0]               member;
  logic      [    VERTICES-1:0]               member_next;
  logic      [       LANES-1:0]               held;
  logic                                       peel_fire;
  logic                                       peel_held;
  index_t                                     peel_previous;
  cq_uf_op_e [       LANES-1:0]               op_previous;
  index_t    [       LANES-1:0]               a_previous;
  index_t    [       LANES-1:0]               b_previous;
  logic      [       LANES-1:0]               hint_valid_previous;
  logic      [       LANES-1:0][VERTEX_W-1:0] hint_previous;
  logic      [       LANES-1:0]               hint_in_tree;

  assign lane_fire = lane_valid & uf_if.lane_ready[LANES-1:0];
  assign peel_fire = uf_if.peel_valid && uf_if.peel_ready;
  assign answered  = OutstandingW'($countones({uf_if.lane_rsp_valid, uf_if.peel_rsp_valid}));

  // Requests of one cycle take effect in lane order, so each lane sees the
  // membership left by the lanes below it
  always_comb begin
    member_next = member;
    for (int lane = 0; lane < LANES; lane++) begin
      if (rst_n && started && lane_valid[lane]) begin
        if (lane_op[lane] == UF_DEFECT) assume (!member_next[a_index[lane]]);
        if (lane_op[lane] inside {UF_UNION, UF_BOUNDARY}) assume (member_next[a_index[lane]]);
      end
      if (lane_fire[lane] && lane_op[lane] == UF_DEFECT) member_next[a_index[lane]] = 1'b1;
      else if (lane_fire[lane] && lane_op[lane] == UF_UNION) member_next[b_index[lane]] = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding <= '0;
      opened      <= 1'b0;
      member      <= '0;
      held        <= '0;
      peel_held   <= 1'b0;
    end else begin
      outstanding <= outstanding + OutstandingW'($countones({lane_fire, peel_fire})) - answered;
      held        <= lane_valid & ~uf_if.lane_ready[LANES-1:0];
      peel_held   <= uf_if.peel_valid && !uf_if.peel_ready;
      if (decode_start) begin
        opened <= 1'b1;
        member <= '0;
      end else begin
        member <= member_next;
      end
    end
    op_previous         <= lane_op;
    peel_previous       <= peel_index;
    a_previous          <= a_index;
    b_previous          <= b_index;
    hint_valid_previous <= hint_valid;
    hint_previous       <= hint;
  end

  always_comb begin
    if (rst_n && started) begin
      for (int lane = 0; lane < LANES; lane++) begin
        if (held[lane]) begin
          assume (lane_valid[lane] && lane_op[lane] == op_previous[lane]
                  && a_index[lane] == a_previous[lane] && b_index[lane] == b_previous[lane]
                  && hint_valid[lane] == hint_valid_previous[lane]
                  && hint[lane] == hint_previous[lane]);
        end
        assume (32'(a_index[lane]) < VERTICES && 32'(b_index[lane]) < VERTICES);
        assume (hint[lane] < VERTEX_W'(VERTEX_MAX));
      end
      if (peel_held) assume (peel_valid && peel_index == peel_previous);
      assume (32'(peel_index) < VERTICES);
      if (decode_start) begin
        assume (lane_valid == '0 && held == '0 && !peel_valid && !peel_held && outstanding == '0);
      end
      if (!opened) assume (lane_valid == '0 && !peel_valid);
    end
  end

  // ===========================================================================
  // Shadow of the tracked words
  // ===========================================================================

  logic        [UF_BANKS-1:0]                write_enable;
  logic        [UF_BANKS-1:0][UF_WORD_W-1:0] write_word;
  cq_uf_word_t [UF_BANKS-1:0]                write_data;

  for (genvar b = 0; b < UF_BANKS; b++) begin : g_bank
    assign write_enable[b] = u_uf.g_bank[b].u_bank.ram_write_enable;
    assign write_word[b]   = u_uf.g_bank[b].u_bank.ram_write_word;
    assign write_data[b]   = u_uf.g_bank[b].u_bank.ram_write_data;
  end

  logic        [VERTICES-1:0][UF_BANK_W-1:0] vertex_bank;
  logic        [VERTICES-1:0][UF_WORD_W-1:0] vertex_word;
  cq_uf_word_t [VERTICES-1:0]                shadow;

  for (genvar i = 0; i < VERTICES; i++) begin : g_shadow
    assign vertex_bank[i] = uf_bank(vertex[i]);
    assign vertex_word[i] = uf_word(vertex[i]);

    always_ff @(posedge clk) begin
      if (write_enable[vertex_bank[i]] && write_word[vertex_bank[i]] == vertex_word[i]) begin
        shadow[i] <= write_data[vertex_bank[i]];
      end
    end
  end

  // ===========================================================================
  // Table as the walkers see it
  // ===========================================================================

  // A committed word is snooped by every walker and followed by every
  // finished side from the cycle after the commit, before it reaches the
  // RAM, so the view lays the RAM write port and then the commit slots over
  // the shadow.
  cq_uf_word_t [VERTICES-1:0] view;

  always_comb begin
    for (int i = 0; i < VERTICES; i++) begin
      view[i] = shadow[i];
      if (write_enable[vertex_bank[i]] && write_word[vertex_bank[i]] == vertex_word[i]) begin
        view[i] = write_data[vertex_bank[i]];
      end
      for (int slot = 0; slot < 2; slot++) begin
        if (u_uf.u_commit.writes[slot].valid && u_uf.u_commit.writes[slot].addr == vertex[i]) begin
          view[i] = u_uf.u_commit.writes[slot].word;
        end
      end
    end
  end

  // ===========================================================================
  // Acyclicity
  // ===========================================================================

  logic   [UF_TAG_W-1:0] generation;
  logic   [VERTICES-1:0] live;
  logic   [VERTICES-1:0] child;
  logic   [VERTICES-1:0] parent_known;
  index_t [VERTICES-1:0] parent;
  logic   [VERTICES-1:0] reaches_root;
  index_t [VERTICES-1:0] root_index;
  logic                  checking;

  assign generation = u_uf.generation;
  assign checking   = rst_n && u_uf.init_done;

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

  // A chain of live children must end on a live root within VERTICES steps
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
      root_index[i]   = cursor;
    end
  end

  // Trees only merge within a decode, so a vertex that was ever in the tree
  // of a is in it now. The forest start can accept a request in its first
  // cycle, so this holds from that cycle on.
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      hint_in_tree[lane] = 1'b0;
      for (int i = 0; i < VERTICES; i++) begin
        if (vertex[i] == hint[lane] && live[i] && live[a_index[lane]]
            && root_index[i] == root_index[a_index[lane]]) begin
          hint_in_tree[lane] = 1'b1;
        end
      end
      if (rst_n && lane_valid[lane] && hint_valid[lane] && lane_op[lane] != UF_DEFECT) begin
        assume (hint_in_tree[lane]);
      end
    end
  end

  for (genvar i = 0; i < VERTICES; i++) begin : g_check
    chain_reaches_root :
    assert property (@(posedge clk) !checking || reaches_root[i]);
  end

  // ===========================================================================
  // Quiet start with a forest
  // ===========================================================================

  // Without reset the first state is a unit at rest whose table holds any
  // acyclic forest of live words on the tracked vertices and no other member
  // word. Sizes and defect bits are left free, because linking one root
  // under another or halving a path cannot close a cycle whatever they are.
  if (!FROM_RESET) begin : g_forest
    always_comb begin
      if (!started) begin
        assume (u_uf.init_done && !u_uf.advance_pending && u_uf.count == '0
                && u_uf.head == u_uf.tail
                && !u_uf.u_commit.writes[0].valid && !u_uf.u_commit.writes[1].valid
                && u_uf.rsp_valid == '0 && u_uf.since_previous != UF_TAG_W'(UF_GEN_LIMIT));
        assume (opened && held == '0 && !peel_held && outstanding == '0);
        for (int i = 0; i < VERTICES; i++) begin
          assume (reaches_root[i] && member[i] == live[i]
                  && (!shadow[i].member || shadow[i].tag == generation));
        end
      end
    end

    // Every walker idle and every side empty
    for (genvar w = 0; w < UF_POOL; w++) begin : g_walker
      always_comb begin
        if (!started) assume (u_uf.g_walker[w].u_walker.state == WALK_IDLE);
      end
    end

    for (genvar side = 0; side < UF_SIDE_COUNT; side++) begin : g_side
      always_comb begin
        if (!started) assume (u_uf.side_state[side] == SIDE_NONE);
      end
    end

    // The walker offer as reset leaves it, every walker on offer by index
    always_comb begin
      if (!started) begin
        assume (u_uf.assign_offset == '0 && u_uf.u_assign.assign_entry == u_uf.head);
        assume (u_uf.u_assign.free_offered == '1 && u_uf.u_assign.joined_valid == '0
                && u_uf.u_assign.free_total == (UF_POOL_W + 1)'(UF_POOL));
        for (int w = 0; w < UF_POOL; w++) assume (u_uf.u_assign.free_rank[w] == UF_POOL_W'(w));
      end
    end

    for (genvar b = 0; b < UF_BANKS; b++) begin : g_bank_rest
      for (genvar w = 0; w < UF_BANK_WORDS; w++) begin : g_word
        cq_uf_word_t stored;
        logic        tracked;

        assign stored = u_uf.g_bank[b].u_bank.u_ram.g_array.memory[w];

        always_comb begin
          tracked = 1'b0;
          for (int i = 0; i < VERTICES; i++) begin
            if (vertex_bank[i] == UF_BANK_W'(b) && vertex_word[i] == UF_WORD_W'(w)) begin
              tracked = 1'b1;
              if (!started) assume (stored == shadow[i]);
            end
          end
          if (!started && !tracked) assume (stored == '0);
        end
      end

      always_comb begin
        if (!started) begin
          assume (!u_uf.g_bank[b].u_bank.sweeping && !u_uf.g_bank[b].u_bank.ram_read_enable
                  && u_uf.g_bank[b].u_bank.pipe_valid == '0
                  && !u_uf.g_bank[b].u_bank.data_valid
                  && !u_uf.g_bank[b].u_bank.ram_write_enable
                  && u_uf.g_bank[b].u_bank.u_halve_fifo.count == '0
                  && !u_uf.g_bank[b].u_bank.scrub_killed
                  && u_uf.g_bank[b].u_bank.scrub_state == SCRUB_IDLE);
        end
      end
    end
  end

  // ===========================================================================
  // Reachability
  // ===========================================================================

  logic roots_linked;

  assign roots_linked = u_uf.head_commit && u_uf.u_commit.head_req.op == UF_UNION
                      && u_uf.u_commit.root[0] && u_uf.u_commit.root[1]
                      && u_uf.u_commit.side_vertex[0] != u_uf.u_commit.side_vertex[1];

  // From a forest the link is asked for while a chain of two children exists
  if (FROM_RESET) begin : g_reset_cover
    roots_linked_seen :
    cover property (@(posedge clk) checking && roots_linked);
  end else begin : g_forest_cover
    logic deep_chain;

    always_comb begin
      deep_chain = 1'b0;
      for (int i = 0; i < VERTICES; i++) begin
        if (child[i] && parent_known[i] && child[parent[i]]) deep_chain = 1'b1;
      end
    end

    deep_chain_linked :
    cover property (@(posedge clk) checking && deep_chain && roots_linked);
  end

endmodule
