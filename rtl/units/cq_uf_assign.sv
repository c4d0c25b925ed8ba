// =============================================================================
// cq_uf_assign.sv  Walker assignment in table order
// =============================================================================

module cq_uf_assign
  import cq_pkg::*;
  import cq_uf_pkg::*;
(
    input  logic                                           clk,
    input  logic                                           rst_n,
    input  logic        [   UF_ENTRY_W-1:0]                head,
    input  logic        [     UF_ENTRY_W:0]                count,
    input  logic        [   UF_COUNT_W-1:0]                commit_count,
    input  cq_uf_req_t  [   UF_ENTRIES-1:0]                entry_req,
    input  cq_uf_side_e [UF_SIDE_COUNT-1:0]                side_state,
    // Walker states are read only by the bound checker
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic        [      UF_POOL-1:0]                walker_busy,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic        [  UF_HANDOFFS-1:0]                handoff_valid,
    input  logic        [  UF_HANDOFFS-1:0][UF_POOL_W-1:0] handoff_walker,
    output logic        [     UF_ENTRY_W:0]                assign_offset,
    output logic        [UF_SIDE_COUNT-1:0]                side_given,
    output logic        [      UF_POOL-1:0]                walker_start,
    output logic        [      UF_POOL-1:0][ VERTEX_W-1:0] walker_start_vertex,
    output logic        [      UF_POOL-1:0][UF_SIDE_W-1:0] walker_start_side
);

  localparam int WindowSides = UF_PORTS * UF_SIDES;
  localparam int WindowW = $clog2(WindowSides + 1);
  localparam int RankW = UF_POOL_W;
  localparam int TotalW = UF_POOL_W + 1;
  localparam int JoinW = $clog2(UF_HANDOFFS + 1);
  localparam int CompareW = ((TotalW > WindowW) ? TotalW : WindowW) + 1;
  localparam int OffsetW = UF_ENTRY_W + 2;

  // ===========================================================================
  // Pool registers
  // ===========================================================================

  // The free walkers are kept in offer order. A walker that hands off is
  // registered by port and joins the offer in its first idle cycle, after the
  // walkers already on offer, so no count over the pool is on the walker path.
  logic [    UF_POOL-1:0]                free_offered;
  logic [    UF_POOL-1:0][    RankW-1:0] free_rank;
  logic [     TotalW-1:0]                free_total;
  logic [UF_HANDOFFS-1:0]                joined_valid;
  logic [UF_HANDOFFS-1:0][UF_POOL_W-1:0] joined_walker;
  logic [ UF_ENTRY_W-1:0]                assign_entry;

  // ===========================================================================
  // Joining walkers
  // ===========================================================================

  logic [      JoinW-1:0]                joined_total;
  logic [UF_HANDOFFS-1:0][ CompareW-1:0] joined_offer_rank;
  logic [   CompareW-1:0]                offer_total;
  logic [    UF_POOL-1:0]                joining;

  always_comb begin
    logic [JoinW-1:0] below;

    below = '0;
    for (int port = 0; port < UF_HANDOFFS; port++) begin
      joined_offer_rank[port] = CompareW'(free_total) + CompareW'(below);
      below                   = below + JoinW'(joined_valid[port]);
    end
    joined_total = below;
    offer_total  = CompareW'(free_total) + CompareW'(joined_total);
  end

  always_comb begin
    joining = '0;
    for (int port = 0; port < UF_HANDOFFS; port++) begin
      for (int walker = 0; walker < UF_POOL; walker++) begin
        if (joined_valid[port] && (joined_walker[port] == UF_POOL_W'(walker)))
          joining[walker] = 1'b1;
      end
    end
  end

  // ===========================================================================
  // Window
  // ===========================================================================

  logic [WindowSides-1:0]                window_need;
  logic [WindowSides-1:0]                window_given;
  logic [WindowSides-1:0][ VERTEX_W-1:0] window_vertex;
  logic [WindowSides-1:0][UF_SIDE_W-1:0] window_side;
  logic [WindowSides-1:0][  WindowW-1:0] window_rank;
  logic [   UF_PORTS-1:0]                window_valid;
  logic [    WindowW-1:0]                need_total;

  // The in-table test counts from the cursor offset, because a full table
  // wraps the entry index back to the head
  always_comb begin
    for (int position = 0; position < UF_PORTS; position++) begin
      logic [UF_ENTRY_W-1:0] entry;
      logic                  in_table;

      entry = assign_entry + UF_ENTRY_W'(position);
      in_table = (OffsetW'(assign_offset) + OffsetW'(position)) < OffsetW'(count);

      window_need[2*position] = in_table && (side_state[{entry, 1'b0}] == SIDE_WAIT);
      window_need[2*position+1] = in_table && (side_state[{entry, 1'b1}] == SIDE_WAIT);
      window_vertex[2*position] = entry_req[entry].hint_valid ? entry_req[entry].hint
                                                             : entry_req[entry].a.addr;
      window_vertex[2*position+1] = entry_req[entry].b.addr;
      window_side[2*position] = {entry, 1'b0};
      window_side[2*position+1] = {entry, 1'b1};
      window_valid[position] = in_table;
    end
  end

  always_comb begin
    logic [WindowW-1:0] below;

    below = '0;
    for (int side = 0; side < WindowSides; side++) begin
      window_rank[side] = below;
      below             = below + WindowW'(window_need[side]);
    end
    need_total = below;

    for (int side = 0; side < WindowSides; side++) begin
      window_given[side] = window_need[side] && (CompareW'(window_rank[side]) < offer_total);
    end
  end

  always_comb begin
    side_given = '0;
    for (int side = 0; side < WindowSides; side++) begin
      if (window_given[side]) side_given[window_side[side]] = 1'b1;
    end
  end

  // ===========================================================================
  // Walker start
  // ===========================================================================

  // Vertex and side of the k-th needing side of the window
  logic [WindowSides-1:0][ VERTEX_W-1:0] rank_vertex;
  logic [WindowSides-1:0][UF_SIDE_W-1:0] rank_side;

  always_comb begin
    rank_vertex = '0;
    rank_side   = '0;
    for (int rank = 0; rank < WindowSides; rank++) begin
      for (int side = rank; side < WindowSides; side++) begin
        if (window_need[side] && (window_rank[side] == WindowW'(rank))) begin
          rank_vertex[rank] = rank_vertex[rank] | window_vertex[side];
          rank_side[rank]   = rank_side[rank] | window_side[side];
        end
      end
    end
  end

  // The k-th walker on offer takes the k-th needing side. The offered mask
  // is part of every start, because ranks of busy walkers are left stale.
  logic [UF_HANDOFFS-1:0]                joined_take;
  logic [UF_HANDOFFS-1:0][ VERTEX_W-1:0] joined_vertex;
  logic [UF_HANDOFFS-1:0][UF_SIDE_W-1:0] joined_side;

  always_comb begin
    for (int port = 0; port < UF_HANDOFFS; port++) begin
      joined_take[port]   = joined_valid[port] && (joined_offer_rank[port] < CompareW'(need_total));
      joined_vertex[port] = '0;
      joined_side[port]   = '0;
      for (int rank = 0; rank < WindowSides; rank++) begin
        if (joined_offer_rank[port] == CompareW'(rank)) begin
          joined_vertex[port] = joined_vertex[port] | rank_vertex[rank];
          joined_side[port]   = joined_side[port] | rank_side[rank];
        end
      end
    end
  end

  always_comb begin
    walker_start        = '0;
    walker_start_vertex = '0;
    walker_start_side   = '0;
    for (int walker = 0; walker < UF_POOL; walker++) begin
      walker_start[walker] = free_offered[walker]
                           && (CompareW'(free_rank[walker]) < CompareW'(need_total));
      for (int rank = 0; rank < WindowSides; rank++) begin
        if (free_offered[walker] && (CompareW'(free_rank[walker]) == CompareW'(rank))) begin
          walker_start_vertex[walker] = walker_start_vertex[walker] | rank_vertex[rank];
          walker_start_side[walker]   = walker_start_side[walker] | rank_side[rank];
        end
      end
      for (int port = 0; port < UF_HANDOFFS; port++) begin
        if (joined_valid[port] && (joined_walker[port] == UF_POOL_W'(walker))) begin
          walker_start[walker]        = walker_start[walker] | joined_take[port];
          walker_start_vertex[walker] = walker_start_vertex[walker] | joined_vertex[port];
          walker_start_side[walker]   = walker_start_side[walker] | joined_side[port];
        end
      end
    end
  end

  // ===========================================================================
  // Pool update
  // ===========================================================================

  // Walkers not taken keep their order, so every rank drops by the number of
  // needing sides. Only the total can fall below zero.
  logic [    UF_POOL-1:0]            next_offered;
  logic [    UF_POOL-1:0][RankW-1:0] next_rank;
  logic [UF_HANDOFFS-1:0][RankW-1:0] joined_next_rank;
  logic [     TotalW-1:0]            next_total;

  always_comb begin
    for (int port = 0; port < UF_HANDOFFS; port++) begin
      joined_next_rank[port] = RankW'(joined_offer_rank[port] - CompareW'(need_total));
    end

    for (int walker = 0; walker < UF_POOL; walker++) begin
      next_offered[walker] = (free_offered[walker] || joining[walker]) && !walker_start[walker];
      next_rank[walker]    = free_offered[walker] ? free_rank[walker] - RankW'(need_total) : '0;
      for (int port = 0; port < UF_HANDOFFS; port++) begin
        if (joined_valid[port] && (joined_walker[port] == UF_POOL_W'(walker)))
          next_rank[walker] = next_rank[walker] | joined_next_rank[port];
      end
    end

    if (offer_total > CompareW'(need_total))
      next_total = TotalW'(offer_total - CompareW'(need_total));
    else next_total = '0;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      free_offered <= '1;
      free_total   <= TotalW'(UF_POOL);
      joined_valid <= '0;
      for (int walker = 0; walker < UF_POOL; walker++) free_rank[walker] <= RankW'(walker);
    end else begin
      free_offered <= next_offered;
      free_total   <= next_total;
      joined_valid <= handoff_valid;
      for (int walker = 0; walker < UF_POOL; walker++) begin
        if (free_offered[walker] || joining[walker]) free_rank[walker] <= next_rank[walker];
      end
    end
  end

  always_ff @(posedge clk) begin
    joined_walker <= handoff_walker;
  end

  // ===========================================================================
  // Cursor
  // ===========================================================================

  // The cursor moves over the entries whose sides all have a walker
  logic [UF_ENTRY_W:0] assign_advance;

  always_comb begin
    logic blocked;

    assign_advance = '0;
    blocked        = 1'b0;
    for (int position = 0; position < UF_PORTS; position++) begin
      blocked = blocked || !window_valid[position]
              || (window_need[2*position] && !window_given[2*position])
              || (window_need[2*position+1] && !window_given[2*position+1]);
      if (!blocked) assign_advance = (UF_ENTRY_W + 1)'(position + 1);
    end
  end

  // Every advance and commit count has its next offset and entry formed from
  // registers, so the commit count and then the advance only select one. The
  // selects are one-hot and built as AND-OR rather than priority chains.
  logic [    UF_PORTS:0][    UF_PORTS:0][  UF_ENTRY_W:0] choice_offset;
  logic [    UF_PORTS:0][    UF_PORTS:0][UF_ENTRY_W-1:0] choice_entry;
  logic [    UF_PORTS:0][  UF_ENTRY_W:0]                 candidate_offset;
  logic [    UF_PORTS:0][UF_ENTRY_W-1:0]                 candidate_entry;
  logic [  UF_ENTRY_W:0]                                 next_offset;
  logic [UF_ENTRY_W-1:0]                                 next_entry;

  always_comb begin
    for (int advance = 0; advance <= UF_PORTS; advance++) begin
      for (int commit = 0; commit <= UF_PORTS; commit++) begin
        logic [OffsetW-1:0] moved;

        moved = OffsetW'(assign_offset) + OffsetW'(advance);
        if (moved > OffsetW'(commit)) begin
          choice_offset[advance][commit] = (UF_ENTRY_W + 1)'(moved - OffsetW'(commit));
          choice_entry[advance][commit]  = assign_entry + UF_ENTRY_W'(advance);
        end else begin
          choice_offset[advance][commit] = '0;
          choice_entry[advance][commit]  = head + UF_ENTRY_W'(commit);
        end
      end
    end
  end

  always_comb begin
    for (int advance = 0; advance <= UF_PORTS; advance++) begin
      candidate_offset[advance] = '0;
      candidate_entry[advance]  = '0;
      for (int commit = 0; commit <= UF_PORTS; commit++) begin
        if (commit_count == UF_COUNT_W'(commit)) begin
          candidate_offset[advance] = candidate_offset[advance] | choice_offset[advance][commit];
          candidate_entry[advance]  = candidate_entry[advance] | choice_entry[advance][commit];
        end
      end
    end

    next_offset = '0;
    next_entry  = '0;
    for (int advance = 0; advance <= UF_PORTS; advance++) begin
      if (assign_advance == (UF_ENTRY_W + 1)'(advance)) begin
        next_offset = next_offset | candidate_offset[advance];
        next_entry  = next_entry | candidate_entry[advance];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      assign_offset <= '0;
      assign_entry  <= '0;
    end else begin
      assign_offset <= next_offset;
      assign_entry  <= next_entry;
    end
  end

endmodule
