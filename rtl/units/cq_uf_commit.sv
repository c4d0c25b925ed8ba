// =============================================================================
// cq_uf_commit.sv  In-order commit of root table requests
// =============================================================================

module cq_uf_commit
  import cq_pkg::*;
  import cq_uf_pkg::*;
(
    input  logic                                      clk,
    input  logic                                      rst_n,
    input  logic         [UF_TAG_W-1:0]               generation,
    input  logic                                      head_valid,
    // The walk has used the hint before the request reaches the head
    /* verilator lint_off UNUSEDSIGNAL */
    input  cq_uf_req_t                                head_req,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                      head_growth,
    input  logic         [UF_SIDES-1:0]               side_done,
    input  logic         [UF_SIDES-1:0][VERTEX_W-1:0] side_vertex,
    input  cq_uf_word_t  [UF_SIDES-1:0]               side_word,
    input  logic                                      start_defect,
    input  logic         [UF_SIDES-1:0]               side_match,
    output logic                                      commit,
    output logic                                      tagged_end,
    output cq_uf_write_t [         1:0]               writes,
    output logic         [UF_BANKS-1:0]               bank_write_valid,
    output logic         [UF_BANKS-1:0][VERTEX_W-1:0] bank_write_vertex,
    output cq_uf_word_t  [UF_BANKS-1:0]               bank_write_data,
    output cq_uf_rsp_t                                rsp
);

  localparam int SideA = 0;
  localparam int SideB = 1;

  // ===========================================================================
  // Write slots
  // ===========================================================================

  // Both slots reach the banks in the cycle after the commit. When they share
  // a bank the second one waits a cycle and no commit takes place, but both
  // stay visible to the snoop until they are written.
  logic split;

  assign split = writes[0].valid && writes[1].valid && (uf_bank(
      writes[0].addr
  ) == uf_bank(
      writes[1].addr
  ));

  always_comb begin
    bank_write_valid  = '0;
    bank_write_vertex = '0;
    bank_write_data   = '0;
    for (int slot = 1; slot >= 0; slot--) begin
      if (writes[slot].valid && !(slot == 1 && split)) begin
        bank_write_valid[uf_bank(writes[slot].addr)]  = 1'b1;
        bank_write_vertex[uf_bank(writes[slot].addr)] = writes[slot].addr;
        bank_write_data[uf_bank(writes[slot].addr)]   = writes[slot].word;
      end
    end
  end

  // ===========================================================================
  // Forwarding
  // ===========================================================================

  // The previous commit is written in this cycle and the walkers only see it
  // at the next edge, so the head takes it from the slots directly. This is
  // what lets unions on one root commit back to back.
  cq_uf_forward_t [UF_SIDES-1:0] forward;
  cq_uf_word_t    [UF_SIDES-1:0] current;
  logic           [UF_SIDES-1:0] forward_hit;
  logic           [UF_SIDES-1:0] match;
  logic           [UF_SIDES-1:0] tag_stop;
  logic           [UF_SIDES-1:0] live;
  logic           [UF_SIDES-1:0] root;
  logic           [UF_SIDES-1:0] stale;
  logic           [UF_SIDES-1:0] settled;
  cq_uf_state_t   [UF_SIDES-1:0] state;

  // A side whose walked root was linked under another root is stale. Its
  // walker follows the new parent from the next cycle, so the union waits and
  // commits on the root it finds then. A growth find stops instead on a
  // child of its own pass, also one taken from a write slot.
  always_comb begin
    for (int side = 0; side < UF_SIDES; side++) begin
      forward[side] = uf_forward(
        side_vertex[side],
        side_word[side],
        side_match[side],
        writes,
        generation,
        head_growth,
        head_req.pass
      );
      current[side] = forward[side].word;
      forward_hit[side] = forward[side].forwarded;
      match[side] = forward[side].pass_match;
      live[side] = forward[side].live;
      tag_stop[side] = forward[side].tag_stop;
      root[side] = live[side] && current[side].root;
      stale[side] = live[side] && !current[side].root && !tag_stop[side];
      settled[side] = side_done[side] && !stale[side];
      state[side] = current[side].payload.state;
    end
  end

  // ===========================================================================
  // Operation
  // ===========================================================================

  logic                        ready;
  cq_uf_write_t [         1:0] writes_next;
  logic                        a_wins;
  logic                        anchor_lower;
  logic         [VERTEX_W-1:0] winner;
  logic         [VERTEX_W-1:0] loser;
  cq_uf_state_t                merged;
  cq_uf_state_t                bounded;
  cq_uf_state_t                joined;
  cq_uf_state_t                fresh;
  cq_anchor_t                  offered;

  always_comb begin
    unique case (head_req.op)
      UF_DEFECT: ready = 1'b1;
      UF_UNION:  ready = settled[SideA] && settled[SideB];
      default:   ready = settled[SideA];
    endcase
  end

  assign commit     = head_valid && ready && !split;
  assign tagged_end = tag_stop[SideA];

  // New singleton
  always_comb begin
    fresh              = '0;
    fresh.size         = SIZE_W'(1);
    fresh.parity       = 1'b1;
    fresh.lowest_layer = head_req.a.layer;
    fresh.low_defect   = head_req.a.layer;
  end

  // Union by size, the lower root staying on equal sizes
  always_comb begin
    a_wins = (state[SideA].size > state[SideB].size)
           || ((state[SideA].size == state[SideB].size) && (side_vertex[SideA] < side_vertex[SideB]));
    winner = a_wins ? side_vertex[SideA] : side_vertex[SideB];
    loser = a_wins ? side_vertex[SideB] : side_vertex[SideA];

    merged = state[SideA];
    merged.size = state[SideA].size + state[SideB].size;
    merged.parity = state[SideA].parity ^ state[SideB].parity;
    merged.boundary = state[SideA].boundary || state[SideB].boundary;
    if (!state[SideA].anchor.valid
        || (state[SideB].anchor.valid
            && ({state[SideB].anchor.vertex.addr, state[SideB].anchor.edge_index}
                < {state[SideA].anchor.vertex.addr, state[SideA].anchor.edge_index}))) begin
      merged.anchor = state[SideB].anchor;
    end
    if (state[SideB].lowest_layer < state[SideA].lowest_layer) begin
      merged.lowest_layer = state[SideB].lowest_layer;
    end
    if (state[SideB].low_defect < state[SideA].low_defect) begin
      merged.low_defect = state[SideB].low_defect;
    end
  end

  // Non-member joining the cluster of a
  always_comb begin
    joined      = state[SideA];
    joined.size = state[SideA].size + 1'b1;
    if (head_req.b.layer < state[SideA].lowest_layer) joined.lowest_layer = head_req.b.layer;
  end

  // Boundary edge of a, anchored when lower than the current anchor
  always_comb begin
    offered = '0;
    offered.valid = 1'b1;
    offered.vertex = head_req.a;
    offered.edge_index = head_req.edge_index;
    anchor_lower       = !state[SideA].anchor.valid
                       || ({head_req.a.addr, head_req.edge_index}
                           < {state[SideA].anchor.vertex.addr, state[SideA].anchor.edge_index});
    bounded = state[SideA];
    bounded.boundary = 1'b1;
    if (anchor_lower) bounded.anchor = offered;
  end

  always_comb begin
    logic a_defect;

    writes_next = '0;
    rsp         = '0;

    // The operand keeps its own defect bit unless it is the root itself
    a_defect    = (side_vertex[SideA] == head_req.a.addr) ? current[SideA].defect : start_defect;

    // A walk from a hint never reads the operand, so it reports no defect
    if (head_req.hint_valid) a_defect = 1'b0;
    if (root[SideA]) begin
      rsp.member            = 1'b1;
      rsp.defect            = a_defect;
      rsp.root.root         = side_vertex[SideA];
      rsp.root.size         = state[SideA].size;
      rsp.root.parity       = state[SideA].parity;
      rsp.root.boundary     = state[SideA].boundary;
      rsp.root.anchor       = state[SideA].anchor;
      rsp.root.lowest_layer = state[SideA].lowest_layer;
      rsp.root.low_defect   = state[SideA].low_defect;
    end

    unique case (head_req.op)
      UF_DEFECT: begin
        writes_next[0].valid = 1'b1;
        writes_next[0].addr = head_req.a.addr;
        writes_next[0].word = uf_root_word(generation, 1'b1, fresh);
        rsp.member = 1'b1;
        rsp.defect = 1'b1;
        rsp.root = '{
            root: head_req.a.addr,
            size: fresh.size,
            parity: fresh.parity,
            boundary: fresh.boundary,
            anchor: fresh.anchor,
            lowest_layer: fresh.lowest_layer,
            low_defect: fresh.low_defect
        };
        rsp.active_delta = 3'sd1;
      end

      UF_BOUNDARY: begin
        if (root[SideA]) begin
          writes_next[0].valid = 1'b1;
          writes_next[0].addr  = side_vertex[SideA];
          writes_next[0].word  = uf_root_word(generation, current[SideA].defect, bounded);
          rsp.root.boundary    = 1'b1;
          rsp.root.anchor      = bounded.anchor;
          rsp.active_delta     = uf_active(state[SideA]) ? -3'sd1 : 3'sd0;
        end
      end

      UF_UNION: begin
        if (root[SideA] && !live[SideB]) begin
          writes_next[0].valid  = 1'b1;
          writes_next[0].addr   = side_vertex[SideB];
          writes_next[0].word   = uf_child_word(generation, 1'b0, side_vertex[SideA]);
          writes_next[1].valid  = 1'b1;
          writes_next[1].addr   = side_vertex[SideA];
          writes_next[1].word   = uf_root_word(generation, current[SideA].defect, joined);
          rsp.root.size         = joined.size;
          rsp.root.lowest_layer = joined.lowest_layer;
          rsp.joined            = 1'b1;
        end else if (root[SideA] && (side_vertex[SideA] != side_vertex[SideB])) begin
          writes_next[0].valid = 1'b1;
          writes_next[0].addr = loser;
          writes_next[0].word =
              uf_child_word(generation, current[a_wins?SideB : SideA].defect, winner);
          writes_next[1].valid = 1'b1;
          writes_next[1].addr = winner;
          writes_next[1].word =
              uf_root_word(generation, current[a_wins?SideA : SideB].defect, merged);
          rsp.root = '{
              root: winner,
              size: merged.size,
              parity: merged.parity,
              boundary: merged.boundary,
              anchor: merged.anchor,
              lowest_layer: merged.lowest_layer,
              low_defect: merged.low_defect
          };
          rsp.active_delta =
              3'(signed'({2'b00, uf_active(merged)}) - signed'({2'b00, uf_active(state[SideA])}) -
                 signed'({2'b00, uf_active(state[SideB])}));
        end
      end

      default: ;
    endcase

    rsp.grow_active = rsp.member && rsp.root.parity && !rsp.root.boundary;

    // A growth find reports the start bit of an end word of its own pass,
    // and names the end of its walk as the hint for the next pass
    if (tag_stop[SideA]) begin
      rsp.member    = 1'b1;
      rsp.defect    = a_defect;
      rsp.root.root = side_vertex[SideA];
    end
    if (head_growth && live[SideA] && match[SideA]) begin
      rsp.grow_active = current[SideA].start_active;
    end
  end

  // ===========================================================================
  // Pass tags
  // ===========================================================================

  // The first commit of a pass on a root keeps the activity the root had
  // before it, and later commits of the pass carry that bit on. Both words of
  // a link keep the start bit of their own cluster.
  logic         [UF_SIDES-1:0] start;
  logic         [         1:0] slot_start;
  cq_uf_write_t [         1:0] writes_tagged;

  always_comb begin
    for (int side = 0; side < UF_SIDES; side++) begin
      start[side] = match[side] ? current[side].start_active : uf_active(state[side]);
    end

    unique case (head_req.op)
      UF_DEFECT: slot_start = 2'b01;
      UF_UNION: begin
        if (!live[SideB]) slot_start = {start[SideA], 1'b0};
        else if (a_wins) slot_start = {start[SideA], start[SideB]};
        else slot_start = {start[SideB], start[SideA]};
      end
      default:   slot_start = {1'b0, start[SideA]};
    endcase

    writes_tagged = writes_next;
    for (int slot = 0; slot < 2; slot++) begin
      writes_tagged[slot].word.pass_tag     = head_req.pass;
      writes_tagged[slot].word.start_active = slot_start[slot];
    end
  end

  // ===========================================================================
  // Registers
  // ===========================================================================

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      writes[0].valid <= 1'b0;
      writes[1].valid <= 1'b0;
    end else begin
      if (split) begin
        writes[0].valid <= 1'b1;
        writes[1].valid <= 1'b0;
      end else if (commit) begin
        writes[0].valid <= writes_tagged[0].valid;
        writes[1].valid <= writes_tagged[1].valid;
      end else begin
        writes[0].valid <= 1'b0;
        writes[1].valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (split) begin
      writes[0].addr <= writes[1].addr;
      writes[0].word <= writes[1].word;
    end else if (commit) begin
      writes[0].addr <= writes_tagged[0].addr;
      writes[0].word <= writes_tagged[0].word;
      writes[1].addr <= writes_tagged[1].addr;
      writes[1].word <= writes_tagged[1].word;
    end
  end

endmodule
