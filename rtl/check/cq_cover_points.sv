// =============================================================================
// cq_cover_points.sv  Test plan cover points
// =============================================================================

module cq_cover_points
  import cq_pkg::*;
  import cq_grow_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Whole interface fields are connected and only some of their bits are
    // covered, so unused bits are expected here.
    /* verilator lint_off UNUSEDSIGNAL */

    // register port
    input logic                  psel,
    input logic                  penable,
    input logic                  pwrite,
    input logic [APB_ADDR_W-1:0] paddr,
    input logic [          31:0] pwdata,
    input logic [           3:0] pstrb,
    input logic                  pready,
    input logic                  pslverr,

    // round and record streams
    input logic              s_axis_tvalid,
    input logic              s_axis_tready,
    input logic              s_axis_tlast,
    input logic              m_axis_tvalid,
    input logic              m_axis_tready,
    input logic [BEAT_W-1:0] m_axis_tdata,
    input logic              m_axis_tlast,

    // arming, banks and status events
    input logic                                  shed_drop,
    input logic                                  claim,
    input logic                                  activate,
    input logic                                  pending_bank,
    input logic                                  active_bank,
    input logic       [         1:0][DIST_W-1:0] bank_distance,
    input logic                                  reject,
    input cq_reject_e                            reject_reason,
    input logic       [ERR_BITS-1:0]             error_events,

    // descriptor queue head
    input logic     desc_valid,
    input logic     desc_ready,
    input cq_desc_t desc,

    // window queue, counted from the oldest entry, and commit rounds
    input logic [        GRAPHS-1:0]                     window_dispatch,
    input logic [        GRAPHS-1:0][WINDOW_COUNT_W-1:0] window_taken,
    input logic [        GRAPHS-1:0][WINDOW_COUNT_W-1:0] window_finished,
    input logic [        GRAPHS-1:0]                     window_streaming,
    input logic [        GRAPHS-1:0]                     window_grown,
    input logic [WINDOW_COUNT_W-1:0]                     window_live,
    input logic [WINDOW_COUNT_W-1:0]                     window_sent,
    input logic                                          window_release,
    input logic                                          commit_valid,
    input logic                                          commit_ready,
    input logic                                          frame_full,

    // engines
    input logic         [GRAPHS-1:0]                 grow_valid,
    input logic         [GRAPHS-1:0]                 grow_ready,
    input cq_geometry_t [GRAPHS-1:0]                 grow_geometry,
    input logic         [GRAPHS-1:0]                 peel_valid,
    input cq_geometry_t [GRAPHS-1:0]                 peel_geometry,
    input logic         [GRAPHS-1:0]                 peel_done,
    input logic         [GRAPHS-1:0]                 carry_valid,
    input logic         [GRAPHS-1:0]                 carry_ready,
    input logic         [GRAPHS-1:0]                 toggle_valid,
    input logic         [GRAPHS-1:0]                 toggle_ready,
    input logic         [GRAPHS-1:0][   LAYER_W-1:0] toggle_layer,
    input logic         [GRAPHS-1:0][     ROW_W-1:0] toggle_row,
    input logic         [GRAPHS-1:0][     COL_W-1:0] toggle_col,
    input logic         [GRAPHS-1:0]                 decode_start,
    input logic         [GRAPHS-1:0][GROW_LANES-1:0] uf_rsp_valid,
    input cq_uf_rsp_t   [GRAPHS-1:0][GROW_LANES-1:0] uf_rsp,
    input logic         [GRAPHS-1:0][           3:0] grow_state,
    input logic         [GRAPHS-1:0][    PASS_W-1:0] grow_pass,
    input logic         [GRAPHS-1:0]                 event_push_valid,
    input logic         [GRAPHS-1:0]                 event_push_ready,

    // peeling trees
    input logic [GRAPHS-1:0][ PEEL_TREES-1:0] peel_slot_busy,
    input logic [GRAPHS-1:0]                  peel_start,
    input logic [GRAPHS-1:0][PEEL_SLOT_W-1:0] peel_start_slot,
    input logic [GRAPHS-1:0]                  peel_retire,
    input logic [GRAPHS-1:0][PEEL_SLOT_W-1:0] peel_retire_slot,
    input logic [GRAPHS-1:0]                  lookup_accept,
    input logic [GRAPHS-1:0]                  lookup_rsp_valid,
    input logic                               record_release,
    input logic [GRAPHS-1:0][    LAYER_W-1:0] peel_final_layers,
    input logic [GRAPHS-1:0]                  peel_stream_done,

    // growth lanes and support banks
    input logic             [GRAPHS-1:0][   GROW_LANES-1:0] grow_token_valid,
    input logic             [GRAPHS-1:0][   GROW_LANES-1:0] grow_token_read,
    input cq_support_bank_t [GRAPHS-1:0][   GROW_LANES-1:0] grow_token_bank,
    input cq_support_word_t [GRAPHS-1:0][   GROW_LANES-1:0] grow_token_word,
    input logic             [GRAPHS-1:0]                    grow_token_enable,
    input logic             [GRAPHS-1:0]                    grow_group_fire,
    input logic             [GRAPHS-1:0][   GROW_LANES-1:0] grow_group_lanes,
    input cq_grow_vertex_t  [GRAPHS-1:0][   GROW_LANES-1:0] grow_group_vertex,
    input logic             [GRAPHS-1:0][   GROW_LANES-1:0] grow_query_valid,
    input logic             [GRAPHS-1:0][   GROW_LANES-1:0] grow_event_lanes,
    input logic             [GRAPHS-1:0][       STEP_W-1:0] grow_steps,
    input cq_pass_steps_t   [GRAPHS-1:0]                    grow_pass_steps,
    input logic             [GRAPHS-1:0][SUPPORT_BANKS-1:0] grow_bank_again,
    input logic             [GRAPHS-1:0][SUPPORT_BANKS-1:0] grow_bank_filled,

    // root table ports and commit stage
    input logic [GRAPHS-1:0][GROW_LANES-1:0] uf_lane_valid,
    input logic [GRAPHS-1:0][GROW_LANES-1:0] uf_lane_ready,
    input cq_uf_req_t [GRAPHS-1:0][GROW_LANES-1:0] uf_lane_req,
    input logic [GRAPHS-1:0] uf_peel_valid,
    input logic [GRAPHS-1:0] uf_peel_ready,
    input cq_vertex_t [GRAPHS-1:0] uf_peel_vertex,
    input logic [GRAPHS-1:0] uf_peel_rsp_valid,
    input cq_uf_rsp_t [GRAPHS-1:0] uf_peel_rsp,
    input logic [GRAPHS-1:0] uf_head_valid,
    input cq_uf_op_e [GRAPHS-1:0] uf_head_op,
    input logic [GRAPHS-1:0][PASS_W-1:0] uf_head_pass,
    input logic [GRAPHS-1:0] uf_head_commit,
    input logic [GRAPHS-1:0][1:0][VERTEX_W-1:0] uf_head_vertex,
    input logic [GRAPHS-1:0][1:0] uf_side_done,
    input logic [GRAPHS-1:0][1:0] uf_side_stale,
    input logic [GRAPHS-1:0][1:0] uf_side_forward,
    input cq_uf_pkg::cq_uf_side_e [GRAPHS-1:0][cq_uf_pkg::UF_SIDE_COUNT-1:0] uf_side_state,
    input logic [GRAPHS-1:0][cq_uf_pkg::UF_SIDE_COUNT-1:0] uf_side_given,
    input logic [GRAPHS-1:0][cq_uf_pkg::UF_SIDE_COUNT-1:0][VERTEX_W-1:0] uf_side_vertex,
    input cq_uf_pkg::cq_uf_write_t [GRAPHS-1:0][1:0] uf_writes,

    // root table walkers and request entries
    input cq_uf_pkg::cq_uf_pass_t [GRAPHS-1:0][cq_uf_pkg::UF_POOL-1:0] uf_walker_pass,
    input logic [GRAPHS-1:0][cq_uf_pkg::UF_POOL-1:0] uf_walker_busy,
    input logic [GRAPHS-1:0][cq_uf_pkg::UF_POOL-1:0][VERTEX_W-1:0] uf_walker_vertex,
    input logic [GRAPHS-1:0][cq_uf_pkg::UF_POOL-1:0] uf_walker_found,
    input logic [GRAPHS-1:0][cq_uf_pkg::UF_POOL-1:0] uf_walker_end,
    input cq_uf_pkg::cq_uf_pass_t [GRAPHS-1:0][cq_uf_pkg::UF_ENTRIES-1:0] uf_entry_pass,
    input logic [GRAPHS-1:0][cq_uf_pkg::UF_ENTRIES-1:0][cq_uf_pkg::UF_PORT_W-1:0] uf_entry_port,
    input logic [GRAPHS-1:0][cq_uf_pkg::UF_ENTRY_W-1:0] uf_head
    /* verilator lint_on UNUSEDSIGNAL */
);

  // Phase encodings of cq_grow, as in cq_grow_check
  localparam logic [3:0] GrowStatePass = 4'd5;
  localparam logic [3:0] GrowStateFence = 4'd6;
  localparam logic [3:0] GrowStateScan = 4'd7;
  localparam int StallCountW = 8;
  localparam int OutputStallCycles = 100;

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ===========================================================================
  // Stream and register handshakes
  // ===========================================================================
  logic apb_write;
  logic ctrl_write;
  logic input_fire;
  logic output_fire;
  logic desc_fire;

  // A transfer acts in its first access cycle, the one before pready
  assign apb_write   = psel && penable && !pready && pwrite;
  assign ctrl_write  = apb_write && paddr == REG_CTRL && pstrb[0];
  assign input_fire  = s_axis_tvalid && s_axis_tready;
  assign output_fire = m_axis_tvalid && m_axis_tready;
  assign desc_fire   = desc_valid && desc_ready;

  // ---------------------------------------------------------------------------
  // Open packets and records
  // ---------------------------------------------------------------------------
  logic packet_open;
  logic record_open;
  logic header_beat;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      packet_open <= 1'b0;
      record_open <= 1'b0;
    end else begin
      if (input_fire) packet_open <= !s_axis_tlast;
      if (output_fire) record_open <= !m_axis_tlast;
    end
  end

  assign header_beat = output_fire && !record_open;

  // ---------------------------------------------------------------------------
  // Output stall length
  // ---------------------------------------------------------------------------
  logic [StallCountW-1:0] stall_cycles;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stall_cycles <= '0;
    end else if (m_axis_tvalid && !m_axis_tready) begin
      if (stall_cycles != '1) stall_cycles <= stall_cycles + 1'b1;
    end else begin
      stall_cycles <= '0;
    end
  end

  // ===========================================================================
  // Accepted round sequence
  // ===========================================================================
  logic [ROUND_W-1:0] last_round;
  logic               last_round_valid;
  logic               last_desc_hole;
  logic [ROUND_W-1:0] round_step;

  assign round_step = desc.round - last_round;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_round_valid <= 1'b0;
      last_desc_hole   <= 1'b0;
      last_round       <= '0;
    end else if (desc_fire) begin
      last_round_valid <= 1'b1;
      last_desc_hole   <= desc.hole;
      last_round       <= desc.hole ? desc.round + ROUND_W'(desc.hole_count) - 1'b1 : desc.round;
    end
  end

  // ===========================================================================
  // Engines
  // ===========================================================================
  logic [GRAPHS-1:0] window_normal;
  logic [GRAPHS-1:0] window_final;
  logic [GRAPHS-1:0] window_final_dropped;
  logic [GRAPHS-1:0] window_epoch;
  logic [GRAPHS-1:0] decode_busy;
  logic [GRAPHS-1:0] carry_normal;
  logic [GRAPHS-1:0] carry_epoch;
  logic [GRAPHS-1:0] toggle_same_word;
  logic [GRAPHS-1:0] union_equal;
  logic [GRAPHS-1:0] anchor_lowered;
  logic [GRAPHS-1:0] overflow_scan;

  for (genvar g = 0; g < GRAPHS; g++) begin : g_graph
    logic grow_beat;

    assign grow_beat = grow_valid[g] && grow_ready[g];

    // -------------------------------------------------------------------------
    // Window formation
    // -------------------------------------------------------------------------
    assign window_normal[g] = grow_beat && !grow_geometry[g].closure &&
        grow_geometry[g].top == TOP_OPEN_DISCARD;
    assign window_final[g] = grow_beat && grow_geometry[g].closure &&
        grow_geometry[g].top == TOP_CLOSED;
    assign window_final_dropped[g] = grow_beat && grow_geometry[g].closure &&
        grow_geometry[g].top == TOP_OPEN_DISCARD;
    assign window_epoch[g] = grow_beat && grow_geometry[g].closure &&
        grow_geometry[g].top == TOP_OPEN_CARRY;

    // -------------------------------------------------------------------------
    // Decode in flight and the geometry being peeled
    // -------------------------------------------------------------------------
    logic    [DIST_W-1:0] peel_distance;
    cq_top_e              peel_top;
    logic                 peel_closure;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        decode_busy[g] <= 1'b0;
        peel_distance  <= '0;
        peel_top       <= TOP_CLOSED;
        peel_closure   <= 1'b0;
      end else begin
        if (grow_beat) decode_busy[g] <= 1'b1;
        else if (peel_done[g]) decode_busy[g] <= 1'b0;
        if (peel_valid[g]) begin
          peel_distance <= peel_geometry[g].distance;
          peel_top      <= peel_geometry[g].top;
          peel_closure  <= peel_geometry[g].closure;
        end
      end
    end

    // -------------------------------------------------------------------------
    // Carries
    // -------------------------------------------------------------------------
    logic carry_fire;

    assign carry_fire      = carry_valid[g] && carry_ready[g];
    assign carry_normal[g] = carry_fire && !peel_closure && peel_top == TOP_OPEN_DISCARD;
    assign carry_epoch[g]  = carry_fire && peel_top == TOP_OPEN_CARRY;

    // -------------------------------------------------------------------------
    // Frame word of each toggle
    // -------------------------------------------------------------------------
    // The X graph corrects the Z frame, which follows the d*d X-frame bits
    logic                         toggle_fire;
    int unsigned                  toggle_bit;
    logic        [BEAT_IDX_W-1:0] toggle_word;
    logic                         last_toggle;
    logic        [   LAYER_W-1:0] last_layer;
    logic        [BEAT_IDX_W-1:0] last_word;

    assign toggle_fire = toggle_valid[g] && toggle_ready[g];

    always_comb begin
      toggle_bit = HEADER_W + int'(toggle_row[g]) * int'(peel_distance) + int'(toggle_col[g]);
      if (g == int'(GRAPH_X)) toggle_bit += int'(peel_distance) * int'(peel_distance);
      toggle_word = BEAT_IDX_W'(toggle_bit >> $clog2(BEAT_W));
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        last_toggle <= 1'b0;
        last_layer  <= '0;
        last_word   <= '0;
      end else begin
        last_toggle <= toggle_fire;
        last_layer  <= toggle_layer[g];
        last_word   <= toggle_word;
      end
    end

    assign toggle_same_word[g] = toggle_fire && last_toggle && toggle_layer[g] == last_layer &&
        toggle_word == last_word;

    // -------------------------------------------------------------------------
    // Root table responses
    // -------------------------------------------------------------------------
    // Two singletons are the only pair whose union gives size 2, and two
    // active singletons lower the active count by two.
    logic [GROW_LANES-1:0] equal_lane;
    logic [GROW_LANES-1:0] lowered_lane;

    // Last anchor seen per root in this decode, as vertex address and local
    // edge. A root changes state only through a request whose response names
    // it, so the table stays exact for every vertex that is still a root.
    localparam int AnchorKeyW = VERTEX_W + 3;

    logic [VERTEX_MAX-1:0]                 root_known;
    logic [VERTEX_MAX-1:0]                 root_anchored;
    logic [AnchorKeyW-1:0]                 root_anchor   [VERTEX_MAX];

    logic [GROW_LANES-1:0]                 rsp_member;
    logic [GROW_LANES-1:0]                 rsp_in_range;
    logic [GROW_LANES-1:0][  VERTEX_W-1:0] rsp_root;
    logic [GROW_LANES-1:0][AnchorKeyW-1:0] rsp_anchor;

    for (genvar lane = 0; lane < GROW_LANES; lane++) begin : g_lane
      assign rsp_member[lane] = uf_rsp_valid[g][lane] && uf_rsp[g][lane].member;
      assign rsp_root[lane] = uf_rsp[g][lane].root.root;
      assign rsp_in_range[lane] = int'(rsp_root[lane]) < VERTEX_MAX;
      assign rsp_anchor[lane] = {
        uf_rsp[g][lane].root.anchor.vertex.addr, uf_rsp[g][lane].root.anchor.edge_index
      };

      assign equal_lane[lane] = rsp_member[lane] && !uf_rsp[g][lane].joined &&
          int'(uf_rsp[g][lane].root.size) == 2 && uf_rsp[g][lane].active_delta == -3'sd2;

      assign lowered_lane[lane] = rsp_member[lane] && rsp_in_range[lane] &&
          root_known[rsp_root[lane]] && root_anchored[rsp_root[lane]] &&
          uf_rsp[g][lane].root.anchor.valid && rsp_anchor[lane] < root_anchor[rsp_root[lane]];
    end

    always_ff @(posedge clk) begin
      if (!rst_n || decode_start[g]) begin
        root_known <= '0;
      end else begin
        for (int lane = 0; lane < GROW_LANES; lane++) begin
          if (rsp_member[lane] && rsp_in_range[lane]) root_known[rsp_root[lane]] <= 1'b1;
        end
      end
    end

    always_ff @(posedge clk) begin
      for (int lane = 0; lane < GROW_LANES; lane++) begin
        if (rsp_member[lane] && rsp_in_range[lane]) begin
          root_anchored[rsp_root[lane]] <= uf_rsp[g][lane].root.anchor.valid;
          root_anchor[rsp_root[lane]]   <= rsp_anchor[lane];
        end
      end
    end

    assign union_equal[g]    = |equal_lane;
    assign anchor_lowered[g] = |lowered_lane;

    // -------------------------------------------------------------------------
    // Fusion queue overflow, then the recovery scan
    // -------------------------------------------------------------------------
    logic overflowed;
    logic scanning;

    always_ff @(posedge clk) begin
      if (!rst_n || decode_start[g]) begin
        overflowed <= 1'b0;
      end else if (event_push_valid[g] && !event_push_ready[g] && grow_state[g] != GrowStateScan) begin
        overflowed <= 1'b1;
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) scanning <= 1'b0;
      else scanning <= grow_state[g] == GrowStateScan;
    end

    assign overflow_scan[g] = overflowed && grow_state[g] == GrowStateScan && !scanning;
  end

  // ===========================================================================
  // cq_grow lanes and support banks
  // ===========================================================================
  logic [GRAPHS-1:0] bank_shared;
  logic [GRAPHS-1:0] edge_both_ends;
  logic [GRAPHS-1:0] group_neighbors;
  logic [GRAPHS-1:0] group_full;
  logic [GRAPHS-1:0] queries_all_lanes;
  logic [GRAPHS-1:0] events_all_lanes;
  logic [GRAPHS-1:0] scan_waits;
  logic [GRAPHS-1:0] overflow_recovered;
  logic [GRAPHS-1:0] step_collapsed;
  logic [GRAPHS-1:0] overflow_collapsed;
  logic [GRAPHS-1:0] both_ends_collapsed;

  // Vertices a and b of graph g are joined by a spatial or a time edge. The
  // address is not needed for that.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic adjacent(input int g, input cq_vertex_t a, input cq_vertex_t b);
    int column_a;
    int column_b;
    column_a = (g == int'(GRAPH_X)) ? 2 * int'(a.k) + 2 - int'(a.row[0])
                                    : 2 * int'(a.k) + 1 - int'(a.row[0]);
    column_b = (g == int'(GRAPH_X)) ? 2 * int'(b.k) + 2 - int'(b.row[0])
                                    : 2 * int'(b.k) + 1 - int'(b.row[0]);
    if (a.layer == b.layer) begin
      return (int'(b.row) - int'(a.row) == 1 || int'(a.row) - int'(b.row) == 1)
          && (column_b - column_a == 1 || column_a - column_b == 1);
    end
    return a.row == b.row && a.k == b.k
        && (int'(b.layer) - int'(a.layer) == 1 || int'(a.layer) - int'(b.layer) == 1);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  for (genvar g = 0; g < GRAPHS; g++) begin : g_grow
    logic [GROW_LANES-1:0] reads;

    assign reads = grow_token_valid[g] & grow_token_read[g];

    always_comb begin
      bank_shared[g]     = 1'b0;
      edge_both_ends[g]  = 1'b0;
      group_neighbors[g] = 1'b0;
      for (int lane = 0; lane < GROW_LANES; lane++) begin
        for (int lower = 0; lower < lane; lower++) begin
          if (reads[lane] && reads[lower]
              && grow_token_bank[g][lane] == grow_token_bank[g][lower]) begin
            if (grow_token_word[g][lane] == grow_token_word[g][lower]) edge_both_ends[g] = 1'b1;
            else bank_shared[g] = 1'b1;
          end
          if (grow_group_fire[g] && grow_group_lanes[g][lane] && grow_group_lanes[g][lower]
              && adjacent(
                  g, grow_group_vertex[g][lower].vertex, grow_group_vertex[g][lane].vertex
              )) begin
            group_neighbors[g] = 1'b1;
          end
        end
      end
    end

    assign group_full[g] = grow_group_fire[g] && (&grow_group_lanes[g]);
    assign queries_all_lanes[g] = &grow_query_valid[g];
    assign events_all_lanes[g] = &grow_event_lanes[g];
    assign scan_waits[g] = grow_state[g] == GrowStateScan && !grow_token_enable[g] && reads != '0;

    // An overflow counts as recovered once its scan hands back to the fence
    logic scan_seen;

    always_ff @(posedge clk) begin
      if (!rst_n || decode_start[g]) scan_seen <= 1'b0;
      else if (overflow_scan[g]) scan_seen <= 1'b1;
    end

    assign overflow_recovered[g] = scan_seen && grow_state[g] == GrowStateFence;

    // The step count restarts at zero with each decode, so only a rise
    // counts
    logic [STEP_W-1:0] steps_q;

    always_ff @(posedge clk) begin
      steps_q <= grow_steps[g];
    end

    assign step_collapsed[g] = grow_steps[g] > steps_q && grow_steps[g] - steps_q > STEP_W'(1);

    // Pass of several steps
    assign overflow_collapsed[g] = grow_pass_steps[g] > cq_pass_steps_t'(1) && event_push_valid[g]
        && !event_push_ready[g] && grow_state[g] != GrowStateScan;
    assign both_ends_collapsed[g] = grow_pass_steps[g] > cq_pass_steps_t'(1)
        && |(grow_bank_filled[g] & grow_bank_again[g]);
  end

  cover_grow_bank_shared :
  cover property (|bank_shared);

  cover_grow_edge_both_ends :
  cover property (|edge_both_ends);

  cover_grow_group_neighbors :
  cover property (|group_neighbors);

  cover_grow_group_of_four :
  cover property (|group_full);

  cover_grow_queries_all_lanes :
  cover property (|queries_all_lanes);

  cover_grow_events_all_lanes :
  cover property (|events_all_lanes);

  cover_grow_scan_waits_for_room :
  cover property (|scan_waits);

  cover_grow_overflow_recovered :
  cover property (|overflow_recovered);

  cover_grow_collapsed_step :
  cover property (|step_collapsed);

  cover_grow_overflow_collapsed :
  cover property (|overflow_collapsed);

  cover_grow_collapse_both_ends :
  cover property (|both_ends_collapsed);

  // ===========================================================================
  // Window formation rules
  // ===========================================================================
  cover_window_normal :
  cover property (|window_normal);

  cover_window_final_closure :
  cover property (|window_final);

  cover_window_dropped_final_closure :
  cover property (|window_final_dropped);

  cover_window_epoch_closure :
  cover property (|window_epoch);

  // ===========================================================================
  // Window queue
  // ===========================================================================
  // A graph takes the newest of three entries while the other has not
  // finished the oldest. The commit rounds of a graph's own entry wait for a
  // frame buffer after its growth has ended. The oldest entry is released
  // while a graph streams the newest of three.
  logic [GRAPHS-1:0] window_lead_two;
  logic [GRAPHS-1:0] window_commit_full;
  logic [GRAPHS-1:0] window_newest_streams;

  localparam logic [WINDOW_COUNT_W-1:0] NewestTaken = WINDOW_COUNT_W'(WINDOW_ENTRIES);

  for (genvar g = 0; g < GRAPHS; g++) begin : g_window
    assign window_lead_two[g] = window_dispatch[g] && window_taken[g] == NewestTaken - 1'b1 &&
        window_finished[1-g] == '0;
    assign window_commit_full[g] = window_grown[g] && window_sent + 1'b1 == window_taken[g] &&
        commit_valid && !commit_ready && frame_full;
    assign window_newest_streams[g] = window_streaming[g] && window_live == NewestTaken &&
        window_taken[g] == NewestTaken;
  end

  cover_window_lead_two :
  cover property (|window_lead_two);

  cover_window_commit_frame_full :
  cover property (|window_commit_full);

  cover_window_release_newest_streams :
  cover property (window_release && |window_newest_streams);

  // ===========================================================================
  // Status byte of a record
  // ===========================================================================
  cover_status_gap :
  cover property (header_beat && m_axis_tdata[HEADER_STATUS_LSB+STATUS_GAP]);

  cover_status_discard :
  cover property (header_beat && m_axis_tdata[HEADER_STATUS_LSB+STATUS_DISCARD]);

  cover_status_hole :
  cover property (header_beat && m_axis_tdata[HEADER_STATUS_LSB+STATUS_HOLE]);

  cover_status_span :
  cover property (header_beat && m_axis_tdata[HEADER_STATUS_LSB+STATUS_SPAN]);

  cover_status_transition :
  cover property (header_beat && m_axis_tdata[HEADER_STATUS_LSB+STATUS_TRANSITION]);

  cover_status_closure :
  cover property (header_beat && m_axis_tdata[HEADER_STATUS_LSB+STATUS_CLOSURE]);

  cover_status_final :
  cover property (header_beat && m_axis_tdata[HEADER_STATUS_LSB+STATUS_FINAL]);

  // ===========================================================================
  // Rejection reasons
  // ===========================================================================
  cover_reject_distance :
  cover property (reject && reject_reason == REJECT_DISTANCE);

  cover_reject_window :
  cover property (reject && reject_reason == REJECT_WINDOW);

  cover_reject_mask :
  cover property (reject && reject_reason == REJECT_MASK);

  cover_reject_cut :
  cover property (reject && reject_reason == REJECT_CUT);

  cover_reject_pending :
  cover property (reject && reject_reason == REJECT_PENDING);

  cover_reject_late :
  cover property (reject && reject_reason == REJECT_LATE);

  cover_reject_busy :
  cover property (reject && reject_reason == REJECT_BUSY);

  // ===========================================================================
  // Sustained window range
  // ===========================================================================
  cover_reject_sustain :
  cover property (reject && reject_reason == REJECT_SUSTAIN);

  // ===========================================================================
  // Sequence and pool
  // ===========================================================================
  cover_gap_largest :
  cover property (desc_fire && desc.flags[STATUS_GAP] && last_round_valid &&
                  round_step == ROUND_W'(GAP_LIMIT + 1));

  cover_jump_confirmed :
  cover property (desc_fire && desc.flags[STATUS_GAP] && last_round_valid &&
                  round_step > ROUND_W'(GAP_LIMIT + 1) && !round_step[ROUND_W-1]);

  cover_overrun_recovery :
  cover property (desc_fire && !desc.hole && last_desc_hole);

  cover_pool_shed :
  cover property (shed_drop);

  // ===========================================================================
  // Arming and activation
  // ===========================================================================
  cover_disarm_during_claim :
  cover property (ctrl_write && pwdata[CTRL_DISARM] && !pwdata[CTRL_ARM] && claim);

  cover_locked_bank_write :
  cover property (apb_write && paddr == SHADOW_BASE ##1 pslverr);

  cover_activation_output_stalled :
  cover property (activate && |decode_busy && m_axis_tvalid && !m_axis_tready);

  cover_activation_distance_change :
  cover property (activate && bank_distance[pending_bank] != bank_distance[active_bank]);

  // ===========================================================================
  // Reset and errors
  // ===========================================================================
  // Each point starts from an earlier reset, because the open flags hold
  // their random start value until the first clock edge in reset.
  cover_reset_inside_packet :
  cover property (disable iff (1'b0) !rst_n ##1 rst_n [* 1: $] ##1 !rst_n && packet_open);

  cover_reset_inside_record :
  cover property (disable iff (1'b0) !rst_n ##1 rst_n [* 1: $] ##1 !rst_n && record_open);

  cover_clear_meets_event :
  cover property (apb_write && paddr == REG_ERR_STATUS && pstrb[0] &&
                  |(pwdata[ERR_BITS-1:0] & error_events));

  // ===========================================================================
  // Growth, union-find and peeling
  // ===========================================================================
  cover_fusion_overflow_scan :
  cover property (|overflow_scan);

  cover_union_equal_sizes :
  cover property (|union_equal);

  cover_anchor_lowered :
  cover property (|anchor_lowered);

  cover_carry_normal_window :
  cover property (|carry_normal);

  cover_carry_epoch_closure :
  cover property (|carry_epoch);

  // ===========================================================================
  // Peeling trees in cq_peel
  // ===========================================================================
  localparam int LookupCountW = $clog2(EDGE_LOOKUP_DEPTH + 2);

  logic [GRAPHS-1:0] trees_two;
  logic [GRAPHS-1:0] trees_all;
  logic [GRAPHS-1:0] tree_overtakes;
  logic [GRAPHS-1:0] lookup_depth_reached;
  logic [GRAPHS-1:0] release_in_flight;

  for (genvar g = 0; g < GRAPHS; g++) begin : g_peel_cover
    // Slot o is older than slot s when o was busy as s started
    logic [  PEEL_TREES-1:0][PEEL_TREES-1:0] older;
    logic [LookupCountW-1:0]                 outstanding;
    logic [     LAYER_W-1:0]                 final_layers_q;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        older          <= '0;
        outstanding    <= '0;
        final_layers_q <= '0;
      end else begin
        final_layers_q <= peel_final_layers[g];
        outstanding <= outstanding + LookupCountW'(lookup_accept[g])
            - LookupCountW'(lookup_rsp_valid[g]);
        if (peel_start[g]) older[peel_start_slot[g]] <= peel_slot_busy[g];
      end
    end

    assign trees_two[g] = $countones(peel_slot_busy[g]) >= 2;
    assign trees_all[g] = &peel_slot_busy[g];
    assign tree_overtakes[g] = peel_retire[g] && |(older[peel_retire_slot[g]] & peel_slot_busy[g]);
    assign lookup_depth_reached[g] = outstanding == LookupCountW'(EDGE_LOOKUP_DEPTH);
    assign release_in_flight[g]    = peel_final_layers[g] > final_layers_q
        && |peel_slot_busy[g] && !peel_stream_done[g];
  end

  cover_peel_two_trees :
  cover property (|trees_two);

  cover_peel_all_trees :
  cover property (|trees_all);

  cover_peel_tree_out_of_order :
  cover property (|tree_overtakes);

  cover_peel_lookup_depth :
  cover property (|lookup_depth_reached);

  cover_release_before_last_tree :
  cover property (record_release && |peel_slot_busy);

  cover_peel_release_in_flight :
  cover property (|release_in_flight);

  // ===========================================================================
  // Root table conflicts
  // ===========================================================================
  logic [GRAPHS-1:0] uf_two_lanes_bank;
  logic [GRAPHS-1:0] uf_four_lanes_bank;
  logic [GRAPHS-1:0] uf_finds_one_root;
  logic [GRAPHS-1:0] uf_union_replay;
  logic [GRAPHS-1:0] uf_side_waits;
  logic [GRAPHS-1:0] uf_side_refreshed;
  logic [GRAPHS-1:0] uf_union_forward;
  logic [GRAPHS-1:0] uf_peel_lane_bank;
  logic [GRAPHS-1:0] uf_union_repeated;
  logic [GRAPHS-1:0] uf_union_in_pass;
  logic [GRAPHS-1:0] uf_find_takes_union;
  logic [GRAPHS-1:0] uf_side_stays_tagged;

  for (genvar g = 0; g < GRAPHS; g++) begin : g_uf
    logic [GROW_LANES-1:0]               lane_fire;
    logic [GROW_LANES-1:0][         2:0] lane_bank;
    logic                                peel_fire;
    logic [           2:0]               peel_bank;
    logic [  GROW_LANES:0]               answer;
    logic [  GROW_LANES:0][VERTEX_W-1:0] answer_root;

    assign peel_fire = uf_peel_valid[g] && uf_peel_ready[g];
    assign peel_bank = cq_uf_pkg::uf_bank(uf_peel_vertex[g].addr);

    for (genvar lane = 0; lane < GROW_LANES; lane++) begin : g_lane
      assign lane_fire[lane]   = uf_lane_valid[g][lane] && uf_lane_ready[g][lane];
      assign lane_bank[lane]   = cq_uf_pkg::uf_bank(uf_lane_req[g][lane].a.addr);
      assign answer[lane]      = uf_rsp_valid[g][lane] && uf_rsp[g][lane].member;
      assign answer_root[lane] = uf_rsp[g][lane].root.root;
    end

    assign answer[GROW_LANES]      = uf_peel_rsp_valid[g] && uf_peel_rsp[g].member;
    assign answer_root[GROW_LANES] = uf_peel_rsp[g].root.root;

    // Only finds are answered together, so two answers in one cycle naming
    // one root are finds that ended there
    always_comb begin
      uf_two_lanes_bank[g]  = 1'b0;
      uf_four_lanes_bank[g] = &lane_fire;
      uf_finds_one_root[g]  = 1'b0;
      uf_peel_lane_bank[g]  = 1'b0;
      for (int first = 0; first < GROW_LANES; first++) begin
        if (lane_fire[first] && lane_bank[first] != lane_bank[0]) uf_four_lanes_bank[g] = 1'b0;
        if (peel_fire && lane_fire[first] && lane_bank[first] == peel_bank) begin
          uf_peel_lane_bank[g] = 1'b1;
        end
        for (int second = first + 1; second < GROW_LANES; second++) begin
          if (lane_fire[first] && lane_fire[second] && lane_bank[first] == lane_bank[second]) begin
            uf_two_lanes_bank[g] = 1'b1;
          end
        end
      end
      for (int first = 0; first <= GROW_LANES; first++) begin
        for (int second = first + 1; second <= GROW_LANES; second++) begin
          if (answer[first] && answer[second] && answer_root[first] == answer_root[second]) begin
            uf_finds_one_root[g] = 1'b1;
          end
        end
      end
    end

    assign uf_union_replay[g] = uf_head_valid[g] && uf_head_op[g] == UF_UNION &&
        |(uf_side_done[g] & uf_side_stale[g]);

    // A side that is offered no walker waits, and a finished side follows a
    // commit that writes its end vertex
    always_comb begin
      uf_side_waits[g]     = 1'b0;
      uf_side_refreshed[g] = 1'b0;
      for (int side = 0; side < cq_uf_pkg::UF_SIDE_COUNT; side++) begin
        if (uf_side_state[g][side] == cq_uf_pkg::SIDE_WAIT && !uf_side_given[g][side]) begin
          uf_side_waits[g] = 1'b1;
        end
        for (int slot = 0; slot < 2; slot++) begin
          if (uf_side_state[g][side] == cq_uf_pkg::SIDE_DONE && uf_writes[g][slot].valid
              && uf_writes[g][slot].addr == uf_side_vertex[g][side]) begin
            uf_side_refreshed[g] = 1'b1;
          end
        end
      end
    end

    assign uf_union_forward[g] = uf_head_commit[g] && uf_head_op[g] == UF_UNION &&
        |uf_side_forward[g];

    // -------------------------------------------------------------------------
    // Unions of the recovery scan
    // -------------------------------------------------------------------------
    // The unions stored before an overflow have all committed when the scan
    // starts, so every union from then until the next pass comes from a scan
    // event. Its two sides end at one root when both operands were already
    // joined.
    logic scan_unions;

    always_ff @(posedge clk) begin
      if (!rst_n || decode_start[g] || grow_state[g] == GrowStatePass) scan_unions <= 1'b0;
      else if (grow_state[g] == GrowStateScan) scan_unions <= 1'b1;
    end

    assign uf_union_repeated[g] = (scan_unions || grow_state[g] == GrowStateScan)
        && uf_head_commit[g] && uf_head_op[g] == UF_UNION
        && uf_head_vertex[g][0] == uf_head_vertex[g][1];
    assign uf_union_in_pass[g] = uf_head_commit[g] && uf_head_op[g] == UF_UNION
        && grow_state[g] == GrowStatePass && uf_head_pass[g] == grow_pass[g];

    // -------------------------------------------------------------------------
    // Union writes met by growth finds
    // -------------------------------------------------------------------------
    // The write slots hold the commit of the cycle before, or the second slot
    // of a split commit, so their source is only taken at a commit.
    localparam int Walkers = cq_uf_pkg::UF_POOL;

    logic                            union_written;
    logic [cq_uf_pkg::UF_PORT_W-1:0] union_port;
    logic [             Walkers-1:0] walker_holding;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        union_written  <= 1'b0;
        walker_holding <= '0;
      end else begin
        if (uf_head_commit[g]) union_written <= uf_head_op[g] == UF_UNION;
        walker_holding <= uf_walker_found[g] & ~uf_walker_end[g];
      end
    end

    always_ff @(posedge clk) begin
      if (uf_head_commit[g]) union_port <= uf_entry_port[g][uf_head[g]];
    end

    // A walker that holds its end follows the writes without reading, so
    // only a walker with a read to come or in flight takes one in its place
    always_comb begin
      uf_find_takes_union[g]  = 1'b0;
      uf_side_stays_tagged[g] = 1'b0;
      for (int slot = 0; slot < 2; slot++) begin
        cq_uf_pkg::cq_uf_write_t write;
        write = uf_writes[g][slot];
        for (int walker = 0; walker < Walkers; walker++) begin
          if (union_written && write.valid && uf_walker_busy[g][walker] && !walker_holding[walker]
              && uf_walker_pass[g][walker].growth && write.addr == uf_walker_vertex[g][walker]
              && PASS_W'(write.word.pass_tag + 1'b1) == uf_walker_pass[g][walker].pass) begin
            uf_find_takes_union[g] = 1'b1;
          end
        end
        for (int side = 0; side < cq_uf_pkg::UF_SIDE_COUNT; side++) begin
          int entry;
          entry = side / cq_uf_pkg::UF_SIDES;
          if (union_written && write.valid && !write.word.root
              && uf_side_state[g][side] == cq_uf_pkg::SIDE_DONE
              && uf_entry_pass[g][entry].growth && write.addr == uf_side_vertex[g][side]
              && write.word.pass_tag == uf_entry_pass[g][entry].pass
              && uf_entry_port[g][entry] != union_port) begin
            uf_side_stays_tagged[g] = 1'b1;
          end
        end
      end
    end
  end

  cover_uf_two_lanes_one_bank :
  cover property (|uf_two_lanes_bank);

  cover_uf_four_lanes_one_bank :
  cover property (|uf_four_lanes_bank);

  cover_uf_finds_one_root :
  cover property (|uf_finds_one_root);

  cover_uf_union_replayed :
  cover property (|uf_union_replay);

  cover_uf_union_forwarded :
  cover property (|uf_union_forward);

  cover_uf_peel_meets_lane :
  cover property (|uf_peel_lane_bank);

  cover_uf_side_waits :
  cover property (|uf_side_waits);

  cover_uf_side_refreshed :
  cover property (|uf_side_refreshed);

  cover_uf_union_repeated :
  cover property (|uf_union_repeated);
  cover_uf_union_in_pass :
  cover property (|uf_union_in_pass);

  cover_uf_find_takes_union :
  cover property (|uf_find_takes_union);

  cover_uf_side_stays_tagged :
  cover property (|uf_side_stays_tagged);

  // ===========================================================================
  // Frames and output
  // ===========================================================================
  cover_toggle_same_word :
  cover property (|toggle_same_word);

  cover_output_stall_long :
  cover property (stall_cycles == StallCountW'(OutputStallCycles + 1));

endmodule

bind cq_top cq_cover_points u_cover_points (
    .clk(clk),
    .rst_n(rst_n),
    .psel(psel),
    .penable(penable),
    .pwrite(pwrite),
    .paddr(paddr),
    .pwdata(pwdata),
    .pstrb(pstrb),
    .pready(pready),
    .pslverr(pslverr),
    .s_axis_tvalid(s_axis_tvalid),
    .s_axis_tready(s_axis_tready),
    .s_axis_tlast(s_axis_tlast),
    .m_axis_tvalid(m_axis_tvalid),
    .m_axis_tready(m_axis_tready),
    .m_axis_tdata(m_axis_tdata),
    .m_axis_tlast(m_axis_tlast),
    .claim(arm_if.claim),
    .activate(arm_if.activate),
    .pending_bank(arm_if.pending_bank),
    .active_bank(bank_if.active_bank),
    .bank_distance({bank_if.bank[1].distance, bank_if.bank[0].distance}),
    .reject(status_if.reject),
    .reject_reason(status_if.reject_reason),
    .error_events({
      status_if.activation,
      status_if.backpressure,
      status_if.reject,
      status_if.malformed,
      status_if.discard,
      status_if.gap,
      status_if.dropped
    }),
    .shed_drop(u_ingress.first_fire && u_ingress.drop_first && !u_ingress.pool_full),
    .desc_valid(desc_if.valid),
    .desc_ready(desc_if.ready),
    .desc(desc_if.desc),
    .window_dispatch(u_window.dispatch),
    .window_taken(u_window.u_queue.taken),
    .window_finished(u_window.u_queue.finished),
    .window_streaming({
      u_window.pass_state[1] == u_window.PASS_GROW || u_window.pass_state[1] == u_window.PASS_PEEL,
      u_window.pass_state[0] == u_window.PASS_GROW || u_window.pass_state[0] == u_window.PASS_PEEL
    }),
    .window_grown({
      u_window.pass_state[1] == u_window.PASS_GROW_WAIT && u_window.grow_done_seen[1],
      u_window.pass_state[0] == u_window.PASS_GROW_WAIT && u_window.grow_done_seen[0]
    }),
    .window_live(u_window.u_queue.live),
    .window_sent(u_window.u_queue.sent),
    .window_release(u_window.release_window),
    .commit_valid(commit_if.valid),
    .commit_ready(commit_if.ready),
    .frame_full(!u_frame.fill_open && u_frame.buffer_active[u_frame.fill_buffer]),
    .grow_valid({grow_defect_if[1].valid, grow_defect_if[0].valid}),
    .grow_ready({grow_defect_if[1].ready, grow_defect_if[0].ready}),
    .grow_geometry({grow_defect_if[1].geometry, grow_defect_if[0].geometry}),
    .peel_valid({peel_defect_if[1].valid, peel_defect_if[0].valid}),
    .peel_geometry({peel_defect_if[1].geometry, peel_defect_if[0].geometry}),
    .peel_done({peel_defect_if[1].done, peel_defect_if[0].done}),
    .carry_valid({carry_if[1].valid, carry_if[0].valid}),
    .carry_ready({carry_if[1].ready, carry_if[0].ready}),
    .toggle_valid({correction_if[1].valid, correction_if[0].valid}),
    .toggle_ready({correction_if[1].ready, correction_if[0].ready}),
    .toggle_layer({correction_if[1].layer, correction_if[0].layer}),
    .toggle_row({correction_if[1].qubit_row, correction_if[0].qubit_row}),
    .toggle_col({correction_if[1].qubit_col, correction_if[0].qubit_col}),
    .decode_start({uf_if[1].decode_start, uf_if[0].decode_start}),
    .uf_rsp_valid({uf_if[1].lane_rsp_valid, uf_if[0].lane_rsp_valid}),
    .uf_rsp({uf_if[1].lane_rsp, uf_if[0].lane_rsp}),
    .grow_state({g_engine[1].u_grow.state, g_engine[0].u_grow.state}),
    .grow_pass({g_engine[1].u_grow.pass, g_engine[0].u_grow.pass}),
    .event_push_valid({g_engine[1].u_grow.event_push_valid, g_engine[0].u_grow.event_push_valid}),
    .event_push_ready({g_engine[1].u_grow.event_push_ready, g_engine[0].u_grow.event_push_ready}),
    .peel_slot_busy({g_engine[1].u_peel.slot_busy, g_engine[0].u_peel.slot_busy}),
    .peel_start({g_engine[1].u_peel.start_valid, g_engine[0].u_peel.start_valid}),
    .peel_start_slot({g_engine[1].u_peel.start_slot, g_engine[0].u_peel.start_slot}),
    .peel_retire({g_engine[1].u_peel.retire_valid, g_engine[0].u_peel.retire_valid}),
    .peel_retire_slot({g_engine[1].u_peel.retire_slot, g_engine[0].u_peel.retire_slot}),
    .lookup_accept({g_engine[1].u_peel.lookup_accept, g_engine[0].u_peel.lookup_accept}),
    .lookup_rsp_valid({edge_if[1].rsp_valid, edge_if[0].rsp_valid}),
    .record_release(u_frame.head_load && !u_frame.buffer_complete[u_frame.head_buffer]),
    .peel_final_layers({correction_if[1].final_layers, correction_if[0].final_layers}),
    .peel_stream_done({g_engine[1].u_peel.sequence_done, g_engine[0].u_peel.sequence_done}),
    .grow_token_valid({
      g_engine[1].u_grow.u_datapath.token_valid, g_engine[0].u_grow.u_datapath.token_valid
    }),
    .grow_token_read({
      g_engine[1].u_grow.u_datapath.token_read, g_engine[0].u_grow.u_datapath.token_read
    }),
    .grow_token_bank({
      g_engine[1].u_grow.u_datapath.token_bank, g_engine[0].u_grow.u_datapath.token_bank
    }),
    .grow_token_word({
      g_engine[1].u_grow.u_datapath.token_word, g_engine[0].u_grow.u_datapath.token_word
    }),
    .grow_token_enable({g_engine[1].u_grow.scan_credit, g_engine[0].u_grow.scan_credit}),
    .grow_group_fire({
      g_engine[1].u_grow.u_datapath.dispatch_fire, g_engine[0].u_grow.u_datapath.dispatch_fire
    }),
    .grow_group_lanes({
      g_engine[1].u_grow.u_datapath.sorted.lanes, g_engine[0].u_grow.u_datapath.sorted.lanes
    }),
    .grow_group_vertex({
      g_engine[1].u_grow.u_datapath.sorted.vertex, g_engine[0].u_grow.u_datapath.sorted.vertex
    }),
    .grow_query_valid({graph_if[1].lane_valid, graph_if[0].lane_valid}),
    .grow_event_lanes({
      g_engine[1].u_grow.u_datapath.event_push_lanes, g_engine[0].u_grow.u_datapath.event_push_lanes
    }),
    .grow_steps({edge_if[1].steps, edge_if[0].steps}),
    .grow_pass_steps({
      g_engine[1].u_grow.u_datapath.u_collapse.pass_steps,
      g_engine[0].u_grow.u_datapath.u_collapse.pass_steps
    }),
    .grow_bank_again({
      g_engine[1].u_grow.u_datapath.u_support.bank_again,
      g_engine[0].u_grow.u_datapath.u_support.bank_again
    }),
    .grow_bank_filled({
      g_engine[1].u_grow.u_datapath.u_support.bank_filled,
      g_engine[0].u_grow.u_datapath.u_support.bank_filled
    }),
    .uf_lane_valid({uf_if[1].lane_valid, uf_if[0].lane_valid}),
    .uf_lane_ready({uf_if[1].lane_ready, uf_if[0].lane_ready}),
    .uf_lane_req({uf_if[1].lane_req, uf_if[0].lane_req}),
    .uf_peel_valid({uf_if[1].peel_valid, uf_if[0].peel_valid}),
    .uf_peel_ready({uf_if[1].peel_ready, uf_if[0].peel_ready}),
    .uf_peel_vertex({uf_if[1].peel_vertex, uf_if[0].peel_vertex}),
    .uf_peel_rsp_valid({uf_if[1].peel_rsp_valid, uf_if[0].peel_rsp_valid}),
    .uf_peel_rsp({uf_if[1].peel_rsp, uf_if[0].peel_rsp}),
    .uf_head_valid({g_engine[1].u_uf.u_commit.head_valid, g_engine[0].u_uf.u_commit.head_valid}),
    .uf_head_op({g_engine[1].u_uf.u_commit.head_req.op, g_engine[0].u_uf.u_commit.head_req.op}),
    .uf_head_pass({
      g_engine[1].u_uf.u_commit.head_req.pass, g_engine[0].u_uf.u_commit.head_req.pass
    }),
    .uf_head_commit({g_engine[1].u_uf.u_commit.commit, g_engine[0].u_uf.u_commit.commit}),
    .uf_head_vertex({g_engine[1].u_uf.u_commit.side_vertex, g_engine[0].u_uf.u_commit.side_vertex}),
    .uf_side_done({g_engine[1].u_uf.u_commit.side_done, g_engine[0].u_uf.u_commit.side_done}),
    .uf_side_stale({g_engine[1].u_uf.u_commit.stale, g_engine[0].u_uf.u_commit.stale}),
    .uf_side_forward({
      g_engine[1].u_uf.u_commit.forward_hit, g_engine[0].u_uf.u_commit.forward_hit
    }),
    .uf_side_state({g_engine[1].u_uf.side_state, g_engine[0].u_uf.side_state}),
    .uf_side_given({g_engine[1].u_uf.side_given, g_engine[0].u_uf.side_given}),
    .uf_side_vertex({g_engine[1].u_uf.side_vertex, g_engine[0].u_uf.side_vertex}),
    .uf_writes({g_engine[1].u_uf.writes, g_engine[0].u_uf.writes}),
    .uf_walker_pass({g_engine[1].u_uf.walker_pass, g_engine[0].u_uf.walker_pass}),
    .uf_walker_busy({g_engine[1].u_uf.walker_busy, g_engine[0].u_uf.walker_busy}),
    .uf_walker_vertex({g_engine[1].u_uf.walker_current, g_engine[0].u_uf.walker_current}),
    .uf_walker_found({g_engine[1].u_uf.walker_found, g_engine[0].u_uf.walker_found}),
    .uf_walker_end({g_engine[1].u_uf.walker_end, g_engine[0].u_uf.walker_end}),
    .uf_entry_pass({g_engine[1].u_uf.entry_pass, g_engine[0].u_uf.entry_pass}),
    .uf_entry_port({g_engine[1].u_uf.entry_port, g_engine[0].u_uf.entry_port}),
    .uf_head({g_engine[1].u_uf.head, g_engine[0].u_uf.head})
);
