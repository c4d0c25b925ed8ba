// =============================================================================
// cq_uf.sv  Banked union-find root table of one graph
// =============================================================================

module cq_uf
  import cq_pkg::*;
  import cq_uf_pkg::*;
(
    input logic       clk,
    input logic       rst_n,
          cq_uf_if.uf uf_if
);

  if (UF_STRIDE == 0) begin : g_stride_guard
    $error("no bank stride separates the ends of every edge");
  end

  // ===========================================================================
  // Initialization and generations
  // ===========================================================================

  // A word belongs to the decode whose generation tag it carries. The
  // generation only advances while the previous scrub pass started fewer than
  // UF_GEN_LIMIT generations ago, because then no member word left over from
  // an older decode can carry the new tag. Requests wait while it is held.
  logic [UF_BANKS-1:0] bank_init_done;
  logic [UF_BANKS-1:0] bank_scrub_done;
  logic                init_done;
  logic [UF_TAG_W-1:0] generation;
  logic [UF_TAG_W-1:0] since_previous;
  logic [UF_TAG_W-1:0] since_current;
  logic                advance_pending;
  logic                advance;
  logic                pass_complete;

  assign pass_complete = &bank_scrub_done;
  assign advance       = (uf_if.decode_start || advance_pending) && init_done
                       && (since_previous != UF_TAG_W'(UF_GEN_LIMIT));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      init_done       <= 1'b0;
      generation      <= '0;
      since_previous  <= '0;
      since_current   <= '0;
      advance_pending <= 1'b0;
    end else begin
      init_done <= &bank_init_done;

      if (advance) begin
        generation      <= generation + 1'b1;
        advance_pending <= 1'b0;
      end else if (uf_if.decode_start) begin
        advance_pending <= 1'b1;
      end

      if (pass_complete) begin
        since_previous <= since_current + UF_TAG_W'(advance);
        since_current  <= UF_TAG_W'(advance);
      end else if (advance) begin
        since_previous <= since_previous + 1'b1;
        since_current  <= since_current + 1'b1;
      end
    end
  end

  assign uf_if.init_done = init_done;

  // A decode is started only when its generation can advance at once. A
  // start held for the scrub pass would close the ports with the defects of
  // the decode already in the growth lanes.
  assign uf_if.start_ready = init_done && !advance_pending
                           && (since_previous != UF_TAG_W'(UF_GEN_LIMIT));

  // ===========================================================================
  // Request ports
  // ===========================================================================

  logic       [  UF_PORTS-1:0]                 port_valid;
  logic       [  UF_PORTS-1:0]                 port_ready;
  cq_uf_req_t [  UF_PORTS-1:0]                 port_req;
  logic       [  UF_PORTS-1:0]                 port_fire;
  logic       [  UF_PORTS-1:0][UF_ENTRY_W-1:0] port_slot;
  logic                                        open;
  logic       [UF_COUNT_W-1:0]                 accept_count;
  logic       [UF_COUNT_W-1:0]                 commit_count;
  logic       [  UF_ENTRY_W:0]                 count;
  logic       [UF_ENTRY_W-1:0]                 head;
  logic       [UF_ENTRY_W-1:0]                 tail;

  for (genvar lane = 0; lane < GROW_LANES; lane++) begin : g_lane_port
    assign port_valid[lane]       = uf_if.lane_valid[lane];
    assign port_req[lane]         = uf_if.lane_req[lane];
    assign uf_if.lane_ready[lane] = port_ready[lane];
  end

  assign port_valid[UF_PEEL_PORT] = uf_if.peel_valid;
  assign port_req[UF_PEEL_PORT].op = UF_FIND;
  assign port_req[UF_PEEL_PORT].a = uf_if.peel_vertex;
  assign port_req[UF_PEEL_PORT].b = '0;
  assign port_req[UF_PEEL_PORT].edge_index = EDGE_NW;
  assign port_req[UF_PEEL_PORT].pass = '0;
  assign port_req[UF_PEEL_PORT].hint_valid = 1'b0;
  assign port_req[UF_PEEL_PORT].hint = '0;
  assign uf_if.peel_ready = port_ready[UF_PEEL_PORT];

  // Every port is ready while the table has room for all of them, so ready
  // never depends on valid
  assign open = init_done && !advance_pending && !uf_if.decode_start
              && (count <= (UF_ENTRY_W + 1)'(UF_ENTRIES - UF_PORTS));
  assign port_ready = {UF_PORTS{open}};
  assign port_fire = port_valid & port_ready;

  // Requests of one cycle take consecutive entries in port order
  always_comb begin
    logic [UF_COUNT_W-1:0] below;

    below = '0;
    for (int port = 0; port < UF_PORTS; port++) begin
      port_slot[port] = tail + UF_ENTRY_W'(below);
      below           = below + UF_COUNT_W'(port_fire[port]);
    end
    accept_count = below;
  end

  // ===========================================================================
  // Request table
  // ===========================================================================

  cq_uf_req_t  [UF_ENTRIES-1:0]                entry_req;
  logic        [UF_ENTRIES-1:0][UF_PORT_W-1:0] entry_port;
  cq_uf_pass_t [UF_ENTRIES-1:0]                entry_pass;
  logic        [UF_ENTRIES-1:0]                entry_load;
  cq_uf_req_t  [UF_ENTRIES-1:0]                entry_load_req;
  logic        [UF_ENTRIES-1:0][UF_PORT_W-1:0] entry_load_port;
  cq_uf_pass_t [UF_ENTRIES-1:0]                entry_load_pass;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head  <= '0;
      tail  <= '0;
      count <= '0;
    end else begin
      tail  <= tail + UF_ENTRY_W'(accept_count);
      head  <= head + UF_ENTRY_W'(commit_count);
      count <= count + (UF_ENTRY_W + 1)'(accept_count) - (UF_ENTRY_W + 1)'(commit_count);
    end
  end

  always_comb begin
    entry_load      = '0;
    entry_load_req  = '0;
    entry_load_port = '0;
    entry_load_pass = '0;
    for (int entry = 0; entry < UF_ENTRIES; entry++) begin
      for (int port = 0; port < UF_PORTS; port++) begin
        if (port_fire[port] && (port_slot[port] == UF_ENTRY_W'(entry))) begin
          entry_load[entry]             = 1'b1;
          entry_load_req[entry]         = port_req[port];
          entry_load_port[entry]        = UF_PORT_W'(port);
          entry_load_pass[entry].lane   = (port != UF_PEEL_PORT);
          entry_load_pass[entry].growth = (port != UF_PEEL_PORT) && (port_req[port].op == UF_FIND);
          entry_load_pass[entry].pass   = port_req[port].pass;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int entry = 0; entry < UF_ENTRIES; entry++) begin
      if (entry_load[entry]) begin
        entry_req[entry]  <= entry_load_req[entry];
        entry_port[entry] <= entry_load_port[entry];
        entry_pass[entry] <= entry_load_pass[entry];
      end
    end
  end

  // ===========================================================================
  // Sides
  // ===========================================================================

  // Side 2*entry + 0 walks operand a and side 2*entry + 1 operand b
  cq_uf_side_e  [UF_SIDE_COUNT-1:0]                side_state;
  logic         [UF_SIDE_COUNT-1:0][ VERTEX_W-1:0] side_vertex;
  cq_uf_word_t  [UF_SIDE_COUNT-1:0]                side_word;
  logic         [UF_SIDE_COUNT-1:0]                side_start_defect;
  logic         [UF_SIDE_COUNT-1:0]                side_at_start;
  logic         [UF_SIDE_COUNT-1:0]                side_match;
  logic         [UF_SIDE_COUNT-1:0]                side_given;
  logic         [UF_SIDE_COUNT-1:0]                side_handoff;
  logic         [   UF_ENTRIES-1:0]                entry_retire;

  logic         [  UF_HANDOFFS-1:0]                handoff_valid;
  logic         [  UF_HANDOFFS-1:0][UF_SIDE_W-1:0] handoff_side;
  cq_uf_found_t [  UF_HANDOFFS-1:0]                handoff_found;
  logic         [  UF_HANDOFFS-1:0][UF_POOL_W-1:0] handoff_walker;
  cq_uf_write_t [              1:0]                writes;

  for (genvar entry = 0; entry < UF_ENTRIES; entry++) begin : g_entry
    assign entry_retire[entry] = ((UF_ENTRY_W'(entry) - head) < UF_ENTRY_W'(commit_count));

    for (genvar side = 0; side < UF_SIDES; side++) begin : g_side
      localparam int Index = entry * UF_SIDES + side;
      localparam int Port = (entry + 2 * side) % UF_HANDOFFS;

      logic         needed;
      cq_uf_found_t found;

      assign needed = (side == 0) ? (entry_load_req[entry].op != UF_DEFECT)
                                  : (entry_load_req[entry].op == UF_UNION);
      assign side_handoff[Index] = handoff_valid[Port] && (handoff_side[Port] == UF_SIDE_W'(Index));

      cq_uf_side u_side (
          .clk          (clk),
          .rst_n        (rst_n),
          .generation   (generation),
          .writes       (writes),
          .request      (entry_pass[entry]),
          .load         (entry_load[entry]),
          .needed       (needed),
          .given        (side_given[Index]),
          .handoff      (side_handoff[Index]),
          .handoff_found(handoff_found[Port]),
          .retire       (entry_retire[entry]),
          .state        (side_state[Index]),
          .found        (found)
      );

      assign side_vertex[Index]       = found.vertex;
      assign side_word[Index]         = found.word;
      assign side_start_defect[Index] = found.start_defect;
      assign side_at_start[Index]     = found.at_start;
      assign side_match[Index]        = found.pass_match;
    end
  end

  // ===========================================================================
  // Walker pool
  // ===========================================================================

  logic         [ UF_POOL-1:0]                 walker_start;
  logic         [ UF_POOL-1:0][  VERTEX_W-1:0] walker_start_vertex;
  logic         [ UF_POOL-1:0][UF_ENTRY_W-1:0] walker_owner;
  logic         [ UF_POOL-1:0]                 walker_owner_side;
  logic         [ UF_POOL-1:0][ UF_SIDE_W-1:0] walker_start_side;
  cq_uf_pass_t  [ UF_POOL-1:0]                 walker_pass;
  logic         [ UF_POOL-1:0]                 walker_request;
  logic         [ UF_POOL-1:0][  VERTEX_W-1:0] walker_current;
  logic         [ UF_POOL-1:0][ UF_BANK_W-1:0] walker_bank;
  logic         [ UF_POOL-1:0]                 walker_grant;
  logic         [ UF_POOL-1:0]                 walker_halve_valid;
  logic         [ UF_POOL-1:0][  VERTEX_W-1:0] walker_halve_addr;
  logic         [ UF_POOL-1:0][ UF_BANK_W-1:0] walker_halve_bank;
  // Only the defect bit and parent of a halving word are selected
  /* verilator lint_off UNUSEDSIGNAL */
  cq_uf_word_t  [ UF_POOL-1:0]                 walker_halve_word;
  /* verilator lint_on UNUSEDSIGNAL */
  logic         [ UF_POOL-1:0]                 walker_found;
  cq_uf_found_t [ UF_POOL-1:0]                 walker_result;
  logic         [ UF_POOL-1:0]                 walker_end;
  logic         [ UF_POOL-1:0][  VERTEX_W-1:0] walker_vertex;
  cq_uf_word_t  [ UF_POOL-1:0]                 walker_word;
  logic         [ UF_POOL-1:0]                 walker_start_defect;
  logic         [ UF_POOL-1:0]                 walker_at_start;
  logic         [ UF_POOL-1:0]                 walker_match;
  logic         [ UF_POOL-1:0]                 walker_busy;
  logic         [UF_ENTRY_W:0]                 assign_offset;

  logic         [UF_BANKS-1:0]                 read_valid;
  logic         [UF_BANKS-1:0][   UF_POOL-1:0] bank_grant;
  logic         [UF_BANKS-1:0][  VERTEX_W-1:0] read_vertex;
  logic         [UF_BANKS-1:0][ UF_POOL_W-1:0] read_id;
  logic         [UF_BANKS-1:0]                 issued_valid;
  logic         [UF_BANKS-1:0][ UF_WORD_W-1:0] issued_word;
  logic         [UF_BANKS-1:0][ UF_POOL_W-1:0] issued_id;
  logic         [UF_BANKS-1:0]                 return_valid;
  logic         [UF_BANKS-1:0][ UF_POOL_W-1:0] return_id;
  cq_uf_word_t  [UF_BANKS-1:0]                 return_word;

  always_ff @(posedge clk) begin
    for (int walker = 0; walker < UF_POOL; walker++) begin
      if (walker_start[walker]) begin
        walker_owner[walker]      <= walker_start_side[walker][UF_SIDE_W-1:1];
        walker_owner_side[walker] <= walker_start_side[walker][0];
      end
    end
  end

  // A walker reads the pass of its request from the entry it serves instead
  // of taking it from the assignment select. The first compare needs it in
  // the cycle after the start, when the owner is already registered, and the
  // entry is not loaded again before its side is handed off and commits.
  for (genvar walker = 0; walker < UF_POOL; walker++) begin : g_walker
    assign walker_pass[walker]       = entry_pass[walker_owner[walker]];
    assign walker_bank[walker]       = uf_bank(walker_current[walker]);
    assign walker_halve_bank[walker] = uf_bank(walker_halve_addr[walker]);
    assign walker_grant[walker]      = bank_grant[walker_bank[walker]][walker];

    cq_uf_walker #(
        .ID(walker)
    ) u_walker (
        .clk         (clk),
        .rst_n       (rst_n),
        .generation  (generation),
        .start       (walker_start[walker]),
        .start_vertex(walker_start_vertex[walker]),
        .request     (walker_pass[walker]),
        .busy        (walker_busy[walker]),
        .read_request(walker_request[walker]),
        .current     (walker_current[walker]),
        .read_grant  (walker_grant[walker]),
        .issued_valid(issued_valid),
        .issued_word (issued_word),
        .issued_id   (issued_id),
        .return_valid(return_valid),
        .return_id   (return_id),
        .return_word (return_word),
        .snoop       (writes),
        .halve_valid (walker_halve_valid[walker]),
        .halve_addr  (walker_halve_addr[walker]),
        .halve_word  (walker_halve_word[walker]),
        .found_valid (walker_found[walker]),
        .found       (walker_result[walker]),
        .handoff     (walker_end[walker])
    );

    assign walker_vertex[walker]       = walker_result[walker].vertex;
    assign walker_word[walker]         = walker_result[walker].word;
    assign walker_start_defect[walker] = walker_result[walker].start_defect;
    assign walker_at_start[walker]     = walker_result[walker].at_start;
    assign walker_match[walker]        = walker_result[walker].pass_match;
  end

  // ===========================================================================
  // Scheduling
  // ===========================================================================

  cq_uf_assign u_assign (
      .clk                (clk),
      .rst_n              (rst_n),
      .head               (head),
      .count              (count),
      .commit_count       (commit_count),
      .entry_req          (entry_req),
      .side_state         (side_state),
      .walker_busy        (walker_busy),
      .handoff_valid      (handoff_valid),
      .handoff_walker     (handoff_walker),
      .assign_offset      (assign_offset),
      .side_given         (side_given),
      .walker_start       (walker_start),
      .walker_start_vertex(walker_start_vertex),
      .walker_start_side  (walker_start_side)
  );

  cq_uf_schedule u_schedule (
      .head             (head),
      .walker_busy      (walker_busy),
      .walker_owner     (walker_owner),
      .walker_owner_side(walker_owner_side),
      .walker_request   (walker_request),
      .walker_current   (walker_current),
      .walker_bank      (walker_bank),
      .walker_found     (walker_found),
      .walker_result    (walker_result),
      .walker_end       (walker_end),
      .handoff_valid    (handoff_valid),
      .handoff_side     (handoff_side),
      .handoff_found    (handoff_found),
      .handoff_walker   (handoff_walker),
      .read_valid       (read_valid),
      .bank_grant       (bank_grant),
      .read_vertex      (read_vertex),
      .read_id          (read_id)
  );

  // One halving write per bank and cycle, the rest are dropped. A halving
  // word is always a child word of this generation, so only its defect bit,
  // tags and parent are selected and the word is built again here.
  localparam int HalveLinkW = 1 + PASS_W + 1 + VERTEX_W;

  logic        [UF_BANKS-1:0]                 halve_valid;
  logic        [UF_BANKS-1:0][  VERTEX_W-1:0] halve_addr;
  logic        [UF_BANKS-1:0][HalveLinkW-1:0] halve_link;
  cq_uf_word_t [UF_BANKS-1:0]                 halve_word;
  // Dropped halving writes are only counted by the checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [UF_BANKS-1:0]                 halve_accept;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    halve_valid = '0;
    halve_addr  = '0;
    halve_link  = '0;
    for (int bank = 0; bank < UF_BANKS; bank++) begin
      for (int walker = 0; walker < UF_POOL; walker++) begin
        if (!halve_valid[bank] && walker_halve_valid[walker]
            && (walker_halve_bank[walker] == UF_BANK_W'(bank))) begin
          halve_valid[bank] = 1'b1;
          halve_addr[bank] = walker_halve_addr[walker];
          halve_link[bank] = {
            walker_halve_word[walker].defect,
            walker_halve_word[walker].pass_tag,
            walker_halve_word[walker].start_active,
            walker_halve_word[walker].payload.link.parent
          };
        end
      end
      halve_word[bank] = '0;
      if (halve_valid[bank]) begin
        halve_word[bank] = uf_child_word(generation, halve_link[bank][HalveLinkW-1],
                                         halve_link[bank][VERTEX_W-1:0]);
        halve_word[bank].pass_tag = halve_link[bank][VERTEX_W+1+:PASS_W];
        halve_word[bank].start_active = halve_link[bank][VERTEX_W];
      end
    end
  end

  // ===========================================================================
  // Banks
  // ===========================================================================

  logic        [UF_BANKS-1:0]               bank_write_valid;
  logic        [UF_BANKS-1:0][VERTEX_W-1:0] bank_write_vertex;
  cq_uf_word_t [UF_BANKS-1:0]               bank_write_data;

  for (genvar bank = 0; bank < UF_BANKS; bank++) begin : g_bank
    cq_uf_bank u_bank (
        .clk          (clk),
        .rst_n        (rst_n),
        .generation   (generation),
        .flush        (advance),
        .read_valid   (read_valid[bank]),
        .read_word    (uf_word(read_vertex[bank])),
        .read_id      (read_id[bank]),
        .issued_valid (issued_valid[bank]),
        .issued_word  (issued_word[bank]),
        .issued_id    (issued_id[bank]),
        .return_valid (return_valid[bank]),
        .return_id    (return_id[bank]),
        .return_word  (return_word[bank]),
        .commit_valid (bank_write_valid[bank]),
        .commit_word  (uf_word(bank_write_vertex[bank])),
        .commit_data  (bank_write_data[bank]),
        .halve_valid  (halve_valid[bank]),
        .halve_word   (uf_word(halve_addr[bank])),
        .halve_data   (halve_word[bank]),
        .halve_accept (halve_accept[bank]),
        .init_done    (bank_init_done[bank]),
        .scrub_restart(pass_complete),
        .scrub_done   (bank_scrub_done[bank])
    );
  end

  // ===========================================================================
  // Commit
  // ===========================================================================

  // Requests take effect in the order they were accepted. The commit stage is
  // the only writer of roots and new members, and every walker and finished
  // side follows its writes, which is how two unions that meet on one root
  // are kept apart.
  // The head may be any request. Finds that follow a find at the head commit
  // with it in one group, as long as every one has settled and no port
  // appears twice, because a group of finds writes nothing.
  logic                       head_commit;
  cq_uf_rsp_t                 head_rsp;
  logic       [UF_SIDE_W-1:0] head_side;
  logic       [ UF_SIDES-1:0] head_done;
  logic                       head_tagged;

  assign head_side = {head, 1'b0};
  assign head_done = {side_state[head_side+1] == SIDE_DONE, side_state[head_side] == SIDE_DONE};

  cq_uf_commit u_commit (
      .clk              (clk),
      .rst_n            (rst_n),
      .generation       (generation),
      .head_valid       (count != '0),
      .head_req         (entry_req[head]),
      .head_growth      (entry_pass[head].growth),
      .side_done        (head_done),
      .side_vertex      (side_vertex[head_side+:UF_SIDES]),
      .side_word        (side_word[head_side+:UF_SIDES]),
      .start_defect     (side_start_defect[head_side]),
      .side_match       (side_match[head_side+:UF_SIDES]),
      .commit           (head_commit),
      .tagged_end       (head_tagged),
      .writes           (writes),
      .bank_write_valid (bank_write_valid),
      .bank_write_vertex(bank_write_vertex),
      .bank_write_data  (bank_write_data),
      .rsp              (head_rsp)
  );

  // ---------------------------------------------------------------------------
  // Find group
  // ---------------------------------------------------------------------------
  logic       [UF_PORTS-1:0]                group_take;
  logic       [UF_PORTS-1:0][UF_PORT_W-1:0] group_port;
  cq_uf_rsp_t [UF_PORTS-1:0]                group_rsp;
  logic       [UF_PORTS-1:0]                group_find;
  // Finds ended on a tagged child are only marked for the checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic       [UF_PORTS-1:0]                group_tagged;
  /* verilator lint_on UNUSEDSIGNAL */

  assign group_take[0]   = head_commit;
  assign group_port[0]   = entry_port[head];
  assign group_rsp[0]    = head_rsp;
  assign group_find[0]   = (entry_req[head].op == UF_FIND);
  assign group_tagged[0] = head_tagged;

  for (genvar slot = 1; slot < UF_PORTS; slot++) begin : g_group
    logic           [UF_ENTRY_W-1:0] entry;
    logic           [ UF_SIDE_W-1:0] side;
    cq_uf_op_e                       op;
    logic           [  VERTEX_W-1:0] operand;
    logic           [  VERTEX_W-1:0] vertex;
    // A group member reads the state and flags of its word, not its tags
    /* verilator lint_off UNUSEDSIGNAL */
    cq_uf_forward_t                  forward;
    cq_uf_word_t                     word;
    /* verilator lint_on UNUSEDSIGNAL */
    logic                            live;
    logic                            match;
    logic                            tag_stop;
    logic                            settled;
    logic                            repeated;

    assign entry = head + UF_ENTRY_W'(slot);
    assign side = {entry, 1'b0};
    assign op = entry_req[entry].op;
    assign operand = entry_req[entry].a.addr;
    assign vertex = side_vertex[side];

    // Forwarding as at the head, from the writes of the previous commit
    assign forward = uf_forward(
        vertex,
        side_word[side],
        side_match[side],
        writes,
        generation,
        entry_pass[entry].growth,
        entry_pass[entry].pass
    );
    assign word = forward.word;
    assign match = forward.pass_match;
    assign live = forward.live;
    assign tag_stop = forward.tag_stop;
    assign group_find[slot] = (op == UF_FIND);
    assign group_tagged[slot] = tag_stop;
    assign settled = (side_state[side] == SIDE_DONE) && (!live || word.root || tag_stop);
    assign group_port[slot] = entry_port[entry];

    always_comb begin
      repeated = 1'b0;
      for (int earlier = 0; earlier < slot; earlier++) begin
        if (group_port[earlier] == group_port[slot]) repeated = 1'b1;
      end
    end

    assign group_take[slot] = group_take[slot-1] && group_find[0] && group_find[slot]
                            && (int'(count) > slot) && settled && !repeated;

    always_comb begin
      group_rsp[slot] = '0;
      if (live) begin
        group_rsp[slot].member = 1'b1;
        group_rsp[slot].defect = !entry_req[entry].hint_valid
                               && ((vertex == operand) ? word.defect : side_start_defect[side]);
        group_rsp[slot].root.root = vertex;
        group_rsp[slot].root.size = word.payload.state.size;
        group_rsp[slot].root.parity = word.payload.state.parity;
        group_rsp[slot].root.boundary = word.payload.state.boundary;
        group_rsp[slot].root.anchor = word.payload.state.anchor;
        group_rsp[slot].root.lowest_layer = word.payload.state.lowest_layer;
        group_rsp[slot].root.low_defect = word.payload.state.low_defect;
        group_rsp[slot].grow_active = uf_active(word.payload.state);
      end
      if (live && entry_pass[entry].growth && match) begin
        group_rsp[slot].grow_active = word.start_active;
      end
    end
  end

  always_comb begin
    commit_count = '0;
    for (int slot = 0; slot < UF_PORTS; slot++) begin
      if (group_take[slot]) commit_count = UF_COUNT_W'(slot + 1);
    end
  end

  // ===========================================================================
  // Responses
  // ===========================================================================

  logic       [UF_PORTS-1:0] rsp_valid;
  cq_uf_rsp_t [UF_PORTS-1:0] rsp;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rsp_valid <= '0;
    end else begin
      for (int port = 0; port < UF_PORTS; port++) begin
        rsp_valid[port] <= 1'b0;
        for (int slot = 0; slot < UF_PORTS; slot++) begin
          if (group_take[slot] && (group_port[slot] == UF_PORT_W'(port))) rsp_valid[port] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int port = 0; port < UF_PORTS; port++) begin
      for (int slot = 0; slot < UF_PORTS; slot++) begin
        if (group_take[slot] && (group_port[slot] == UF_PORT_W'(port)))
          rsp[port] <= group_rsp[slot];
      end
    end
  end

  for (genvar lane = 0; lane < GROW_LANES; lane++) begin : g_lane_rsp
    assign uf_if.lane_rsp_valid[lane] = rsp_valid[lane];
    assign uf_if.lane_rsp[lane]       = rsp[lane];
  end

  assign uf_if.peel_rsp_valid = rsp_valid[UF_PEEL_PORT];
  assign uf_if.peel_rsp       = rsp[UF_PEEL_PORT];

endmodule
