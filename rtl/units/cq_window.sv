// =============================================================================
// cq_window.sv  Slice ring, window formation and per-graph dispatch
// =============================================================================

module cq_window
  import cq_pkg::*;
(
    input logic               clk,
    input logic               rst_n,
          cq_bank_if.user     bank_if,
          cq_desc_if.window   desc_if,
          cq_defect_if.window grow_x_if,
          cq_defect_if.window grow_z_if,
          cq_defect_if.window peel_x_if,
          cq_defect_if.window peel_z_if,
          cq_carry_if.window  carry_x_if,
          cq_carry_if.window  carry_z_if,
          cq_commit_if.window commit_if
);

  // ===========================================================================
  // Types and constants
  // ===========================================================================

  typedef enum logic [1:0] {
    SCAN_START,
    SCAN_WALK,
    SCAN_FORMED
  } scan_state_e;

  typedef enum logic [2:0] {
    PASS_IDLE,
    PASS_GROW,
    PASS_GROW_WAIT,
    PASS_PEEL,
    PASS_PEEL_WAIT,
    PASS_FINISHED
  } pass_state_e;

  localparam int RingAddressW = $clog2(RING_SLICES);
  localparam logic [STATUS_W-1:0] ClosureFlag = STATUS_W'(1) << STATUS_CLOSURE;

  function automatic logic [RING_W-1:0] ring_add(input logic [RING_W-1:0] index,
                                                 input logic [RING_W-1:0] offset);
    logic [RING_W:0] sum;
    sum = {1'b0, index} + {1'b0, offset};
    if (sum >= (RING_W + 1)'(RING_SLICES)) sum = sum - (RING_W + 1)'(RING_SLICES);
    return sum[RING_W-1:0];
  endfunction

  // ===========================================================================
  // Ring state
  // ===========================================================================

  cq_round_t [RING_SLICES-1:0] slice_round;
  logic      [RING_SLICES-1:0] slice_hole;
  logic      [     RING_W-1:0] head;
  logic      [     RING_W-1:0] tail;
  logic      [     RING_W-1:0] alloc_count;
  logic      [     RING_W-1:0] loaded_count;
  logic                        room;

  logic                        alloc;
  cq_round_t                   alloc_round;
  logic                        loaded;
  logic                        expanding;
  logic                        write_x;
  logic                        write_z;
  logic      [     RING_W-1:0] write_slice;
  logic      [   STAB_MAX-1:0] write_data;

  logic                        release_window;
  logic      [    LAYER_W-1:0] release_commit;
  logic      [     RING_W-1:0] release_count;

  assign room          = (alloc_count != RING_W'(RING_SLICES));
  assign release_count = release_window ? RING_W'(release_commit) : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head         <= '0;
      tail         <= '0;
      alloc_count  <= '0;
      loaded_count <= '0;
    end else begin
      if (alloc) tail <= ring_add(tail, RING_W'(1));
      if (release_window) head <= ring_add(head, release_count);
      alloc_count  <= alloc_count + RING_W'(alloc) - release_count;
      loaded_count <= loaded_count + RING_W'(loaded) - release_count;
    end
  end

  always_ff @(posedge clk) begin
    if (alloc) slice_round[tail] <= alloc_round;
  end

  for (genvar i = 0; i < RING_SLICES; i++) begin : g_hole
    assign slice_hole[i] = slice_round[i].flags[STATUS_HOLE];
  end

  // ===========================================================================
  // Descriptor intake
  // ===========================================================================

  cq_window_load u_load (
      .clk        (clk),
      .rst_n      (rst_n),
      .desc_valid (desc_if.valid),
      .desc_ready (desc_if.ready),
      .desc       (desc_if.desc),
      .read_enable(desc_if.read_enable),
      .read_slot  (desc_if.read_slot),
      .read_word  (desc_if.read_word),
      .read_data  (desc_if.read_data),
      .free       (desc_if.free),
      .room       (room),
      .tail       (tail),
      .alloc      (alloc),
      .alloc_round(alloc_round),
      .loaded     (loaded),
      .expanding  (expanding),
      .write_x    (write_x),
      .write_z    (write_z),
      .write_slice(write_slice),
      .write_data (write_data)
  );

  // ===========================================================================
  // Window formation
  // ===========================================================================

  // The scanner walks one slice a cycle from the slice after the commit
  // layers of the newest queued window. It holds a formed window back while
  // every queue entry is taken.
  scan_state_e                scan_state;
  logic         [ RING_W-1:0] scan_base;
  logic         [ RING_W-1:0] scan_index;
  logic         [LAYER_W-1:0] scan_count;
  logic         [EPOCH_W-1:0] scan_epoch;
  logic         [LAYER_W-1:0] scan_span;
  logic         [STAMP_W-1:0] scan_stamp;
  // The scanner needs every field of a slice but its round number
  /* verilator lint_off UNUSEDSIGNAL */
  cq_round_t                  scan_slice;
  /* verilator lint_on UNUSEDSIGNAL */
  logic         [ RING_W-1:0] queued_commit;
  logic         [ RING_W-1:0] pending;
  logic                       scan_present;
  logic                       next_epoch_waiting;
  logic                       entry_free;
  logic                       form_hit;
  logic                       form;
  logic                       advance;
  logic                       form_normal;
  logic                       form_epoch;
  logic         [LAYER_W-1:0] form_layers;
  logic                       form_closed;
  logic         [STAMP_W-1:0] form_stamp;

  logic                       push;
  cq_geometry_t               formed_geometry;
  logic         [STAMP_W-1:0] formed_stamp;

  assign scan_slice         = slice_round[scan_index];
  assign pending            = alloc_count - queued_commit;
  assign scan_present       = (RING_W'(scan_count) < pending);

  // A descriptor of a later epoch at the queue head also ends the epoch, but
  // only once the rounds of a hole run that is still expanding are in the ring.
  assign next_epoch_waiting = desc_if.valid && (desc_if.desc.epoch != scan_epoch) && !expanding;

  always_comb begin
    form_hit    = 1'b0;
    form_normal = 1'b0;
    form_epoch  = 1'b0;
    form_layers = scan_count + 1'b1;
    form_closed = !scan_slice.flags[STATUS_HOLE];
    form_stamp  = scan_slice.stamp;
    if (scan_state == SCAN_WALK) begin
      if (scan_present) begin
        if (scan_slice.epoch != scan_epoch) begin
          form_hit    = 1'b1;
          form_epoch  = 1'b1;
          form_layers = scan_count;
          form_stamp  = scan_stamp;
        end else if (scan_slice.flags[STATUS_FINAL]) begin
          form_hit = 1'b1;
        end else if (form_layers == scan_span) begin
          form_hit    = 1'b1;
          form_normal = 1'b1;
        end
      end else if (next_epoch_waiting) begin
        form_hit    = 1'b1;
        form_epoch  = 1'b1;
        form_layers = scan_count;
        form_stamp  = scan_stamp;
      end
    end
  end

  assign form    = form_hit && entry_free;
  assign advance = (scan_state == SCAN_WALK) && !form_hit && scan_present;
  assign push    = (scan_state == SCAN_FORMED);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      scan_state <= SCAN_START;
      scan_base  <= '0;
      scan_index <= '0;
      scan_count <= '0;
    end else begin
      unique case (scan_state)
        SCAN_START: begin
          if (scan_present) scan_state <= SCAN_WALK;
        end
        SCAN_WALK: begin
          if (form) begin
            scan_state <= SCAN_FORMED;
          end else if (advance) begin
            scan_count <= scan_count + 1'b1;
            scan_index <= ring_add(scan_index, RING_W'(1));
          end
        end
        SCAN_FORMED: begin
          scan_state <= SCAN_START;
          scan_base  <= ring_add(scan_base, RING_W'(formed_geometry.commit_layers));
          scan_index <= ring_add(scan_base, RING_W'(formed_geometry.commit_layers));
          scan_count <= '0;
        end
        default: scan_state <= SCAN_START;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (scan_state == SCAN_START) begin
      scan_epoch               <= scan_slice.epoch;
      scan_span                <= LAYER_W'(bank_if.bank[scan_slice.bank].window) << 1;
      formed_geometry.bank     <= scan_slice.bank;
      formed_geometry.distance <= scan_slice.distance;
    end
    if (advance) scan_stamp <= scan_slice.stamp;
    if (form) begin
      formed_geometry.layers        <= form_layers;
      formed_geometry.commit_layers <= form_normal ? (scan_span >> 1) : form_layers;
      formed_geometry.closure       <= !form_normal;
      if (form_normal) formed_geometry.top <= TOP_OPEN_DISCARD;
      else if (form_epoch) formed_geometry.top <= TOP_OPEN_CARRY;
      else formed_geometry.top <= form_closed ? TOP_CLOSED : TOP_OPEN_DISCARD;
      formed_stamp <= form_stamp;
    end
  end

  // ===========================================================================
  // Window queue
  // ===========================================================================

  pass_state_e  [ GRAPHS-1:0]             pass_state;
  logic         [ GRAPHS-1:0]             graph_idle;
  logic         [ GRAPHS-1:0]             graph_finish;
  logic         [ GRAPHS-1:0]             dispatch;
  cq_geometry_t [ GRAPHS-1:0]             dispatch_geometry;
  logic         [ GRAPHS-1:0][RING_W-1:0] dispatch_first;
  logic         [ GRAPHS-1:0]             graph_commit_sent;
  logic         [ GRAPHS-1:0][RING_W-1:0] graph_offset;

  logic                                   commit_start;
  logic                                   commit_busy;
  logic         [ RING_W-1:0]             commit_first;
  logic         [LAYER_W-1:0]             commit_layers;
  logic                                   commit_closure;
  logic         [STAMP_W-1:0]             commit_stamp;
  logic                                   commit_done;

  cq_window_queue u_queue (
      .clk              (clk),
      .rst_n            (rst_n),
      .entry_free       (entry_free),
      .queued_commit    (queued_commit),
      .push             (push),
      .push_geometry    (formed_geometry),
      .push_stamp       (formed_stamp),
      .push_first       (scan_base),
      .graph_idle       (graph_idle),
      .graph_finish     (graph_finish),
      .dispatch         (dispatch),
      .dispatch_geometry(dispatch_geometry),
      .dispatch_first   (dispatch_first),
      .graph_commit_sent(graph_commit_sent),
      .graph_offset     (graph_offset),
      .release_window   (release_window),
      .release_commit   (release_commit),
      .commit_start     (commit_start),
      .commit_busy      (commit_busy),
      .commit_first     (commit_first),
      .commit_layers    (commit_layers),
      .commit_closure   (commit_closure),
      .commit_stamp     (commit_stamp),
      .commit_done      (commit_done)
  );

  // ===========================================================================
  // Dispatch, per graph
  // ===========================================================================

  cq_geometry_t [GRAPHS-1:0]               geometry;
  logic         [GRAPHS-1:0][  RING_W-1:0] first_slice;
  logic         [GRAPHS-1:0]               grow_start;
  logic         [GRAPHS-1:0][STAB_MAX-1:0] present;
  logic         [GRAPHS-1:0][STAB_MAX-1:0] live;
  logic         [GRAPHS-1:0][STAB_MAX-1:0] carry_apply;
  logic         [GRAPHS-1:0][STAB_MAX-1:0] carry_next;
  logic         [GRAPHS-1:0][STAB_MAX-1:0] carry_held;
  logic         [GRAPHS-1:0]               carry_masked;

  // Positions absent at the distance of the window each graph takes next
  for (genvar p = 0; p < STAB_MAX; p++) begin : g_present
    assign present[GRAPH_X][p] = stab_present(
        GRAPH_X, dispatch_geometry[GRAPH_X].distance, X_ROW_OF_POS[p], X_K_OF_POS[p]
    );
    assign present[GRAPH_Z][p] = stab_present(
        GRAPH_Z, dispatch_geometry[GRAPH_Z].distance, Z_ROW_OF_POS[p], Z_K_OF_POS[p]
    );
  end

  for (genvar g = 0; g < GRAPHS; g++) begin : g_dispatch
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        grow_start[g] <= 1'b0;
      end else begin
        grow_start[g] <= dispatch[g];
      end
    end

    always_ff @(posedge clk) begin
      if (dispatch[g]) begin
        geometry[g]    <= dispatch_geometry[g];
        first_slice[g] <= dispatch_first[g];
        live[g]        <= ~bank_if.bank[dispatch_geometry[g].bank].dead_stab[g] & present[g];
        if (carry_masked[g]) begin
          carry_apply[g] <= carry_held[g] &
              bank_if.bank[dispatch_geometry[g].bank].valid_activation[g];
        end else begin
          carry_apply[g] <= carry_held[g];
        end
      end
    end
  end

  // ===========================================================================
  // Carries
  // ===========================================================================

  logic [GRAPHS-1:0]            carry_valid;
  logic [GRAPHS-1:0][POS_W-1:0] carry_pos;
  logic [GRAPHS-1:0]            graph_busy;

  assign carry_valid[GRAPH_X] = carry_x_if.valid;
  assign carry_valid[GRAPH_Z] = carry_z_if.valid;
  assign carry_pos[GRAPH_X]   = carry_x_if.pos;
  assign carry_pos[GRAPH_Z]   = carry_z_if.pos;
  assign carry_x_if.ready     = graph_busy[GRAPH_X];
  assign carry_z_if.ready     = graph_busy[GRAPH_Z];

  // An epoch closure keeps its carries unmasked until the graph takes its
  // next window, because only then is the bank of the new epoch at hand.
  for (genvar g = 0; g < GRAPHS; g++) begin : g_carry
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        carry_next[g] <= '0;
      end else if (dispatch[g]) begin
        carry_next[g] <= '0;
      end else if (graph_busy[g] && carry_valid[g]) begin
        carry_next[g] <= carry_next[g] ^ (STAB_MAX'(1) << carry_pos[g]);
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        carry_held[g]   <= '0;
        carry_masked[g] <= 1'b0;
      end else if (graph_finish[g]) begin
        if (!geometry[g].closure) begin
          carry_held[g]   <= carry_next[g];
          carry_masked[g] <= 1'b0;
        end else if (geometry[g].top == TOP_OPEN_CARRY) begin
          carry_held[g]   <= carry_next[g];
          carry_masked[g] <= 1'b1;
        end else begin
          carry_held[g]   <= '0;
          carry_masked[g] <= 1'b0;
        end
      end
    end
  end

  // ===========================================================================
  // Commit rounds
  // ===========================================================================

  logic                    commit_valid;
  cq_round_t               commit_round;
  logic                    commit_last;
  logic                    commit_load;
  logic      [LAYER_W-1:0] commit_issued;
  logic      [ RING_W-1:0] commit_index;

  assign commit_load = commit_busy && (commit_issued != commit_layers) &&
      (!commit_valid || commit_if.ready);
  assign commit_done = commit_valid && commit_if.ready && commit_last;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      commit_valid  <= 1'b0;
      commit_issued <= '0;
      commit_index  <= '0;
    end else if (commit_start) begin
      commit_issued <= '0;
      commit_index  <= commit_first;
    end else if (commit_load) begin
      commit_valid  <= 1'b1;
      commit_issued <= commit_issued + 1'b1;
      commit_index  <= ring_add(commit_index, RING_W'(1));
    end else if (commit_if.ready) begin
      commit_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (commit_load) begin
      commit_round       <= slice_round[commit_index];
      commit_round.stamp <= commit_stamp;
      commit_last        <= (commit_issued + 1'b1 == commit_layers);
      if (commit_closure) begin
        commit_round.flags <= slice_round[commit_index].flags | ClosureFlag;
      end
    end
  end

  assign commit_if.valid = commit_valid;
  assign commit_if.round = commit_round;
  assign commit_if.last  = commit_last;

  // ===========================================================================
  // Event RAMs and defect streams, one per graph
  // ===========================================================================

  logic       [GRAPHS-1:0]               stream_start;
  logic       [GRAPHS-1:0]               stream_finished;
  logic       [GRAPHS-1:0]               stream_valid;
  logic       [GRAPHS-1:0]               stream_ready;
  cq_vertex_t [GRAPHS-1:0]               stream_vertex;
  logic       [GRAPHS-1:0]               stream_empty;
  logic       [GRAPHS-1:0]               stream_last;
  logic       [GRAPHS-1:0][  RING_W-1:0] stream_loaded;
  logic       [GRAPHS-1:0]               ring_read;
  logic       [GRAPHS-1:0][  RING_W-1:0] ring_read_slice;
  logic       [GRAPHS-1:0][STAB_MAX-1:0] ring_data;
  logic       [GRAPHS-1:0]               ring_write;
  logic       [GRAPHS-1:0]               grow_ready;
  logic       [GRAPHS-1:0]               grow_done;
  logic       [GRAPHS-1:0]               peel_ready;
  logic       [GRAPHS-1:0]               peel_done;
  logic       [GRAPHS-1:0]               grow_done_seen;
  logic       [GRAPHS-1:0]               peel_done_seen;

  assign ring_write[GRAPH_X] = write_x;
  assign ring_write[GRAPH_Z] = write_z;

  assign grow_ready[GRAPH_X] = grow_x_if.ready;
  assign grow_ready[GRAPH_Z] = grow_z_if.ready;
  assign peel_ready[GRAPH_X] = peel_x_if.ready;
  assign peel_ready[GRAPH_Z] = peel_z_if.ready;
  assign grow_done[GRAPH_X]  = grow_x_if.done;
  assign grow_done[GRAPH_Z]  = grow_z_if.done;
  assign peel_done[GRAPH_X]  = peel_x_if.done;
  assign peel_done[GRAPH_Z]  = peel_z_if.done;

  for (genvar g = 0; g < GRAPHS; g++) begin : g_graph

    cq_sram_2p #(
        .WORDS(RING_SLICES),
        .WIDTH(STAB_MAX)
    ) u_ring (
        .clk              (clk),
        .next_read_enable (1'b0),
        .next_read_address('0),
        .read_enable      (ring_read[g]),
        .read_address     (RingAddressW'(ring_read_slice[g])),
        .read_data        (ring_data[g]),
        .write_enable     (ring_write[g]),
        .write_address    (RingAddressW'(write_slice)),
        .write_data       (write_data)
    );

    // The window of a newer entry starts after the commit layers of the
    // older ones, so its loaded count is taken past them
    assign stream_loaded[g] = loaded_count - graph_offset[g];

    cq_window_stream #(
        .GRAPH(cq_graph_e'(g))
    ) u_stream (
        .clk        (clk),
        .rst_n      (rst_n),
        .start      (stream_start[g]),
        .head       (first_slice[g]),
        .layers     (geometry[g].layers),
        .loaded     (stream_loaded[g]),
        .hole       (slice_hole),
        .carry      (carry_apply[g]),
        .live       (live[g]),
        .finished   (stream_finished[g]),
        .read_enable(ring_read[g]),
        .read_slice (ring_read_slice[g]),
        .read_data  (ring_data[g]),
        .out_valid  (stream_valid[g]),
        .out_ready  (stream_ready[g]),
        .out_vertex (stream_vertex[g]),
        .out_empty  (stream_empty[g]),
        .out_last   (stream_last[g])
    );

    // Growth runs while the commit rounds of the window are still being
    // sent. Peeling waits for the last of them, so cq_frame holds a buffer
    // for the window before the first toggle.
    assign stream_start[g] = grow_start[g] ||
        ((pass_state[g] == PASS_GROW_WAIT) && grow_done_seen[g] && graph_commit_sent[g]);
    assign stream_ready[g] = (pass_state[g] == PASS_GROW) ? grow_ready[g] : peel_ready[g];
    assign graph_idle[g] = (pass_state[g] == PASS_IDLE);
    assign graph_finish[g] = (pass_state[g] == PASS_FINISHED);
    assign graph_busy[g] = (pass_state[g] != PASS_IDLE);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        pass_state[g]     <= PASS_IDLE;
        grow_done_seen[g] <= 1'b0;
        peel_done_seen[g] <= 1'b0;
      end else begin
        if (dispatch[g]) grow_done_seen[g] <= 1'b0;
        else if (grow_done[g]) grow_done_seen[g] <= 1'b1;
        if (dispatch[g]) peel_done_seen[g] <= 1'b0;
        else if (peel_done[g]) peel_done_seen[g] <= 1'b1;

        unique case (pass_state[g])
          PASS_IDLE:      if (dispatch[g]) pass_state[g] <= PASS_GROW;
          PASS_GROW:      if (stream_finished[g]) pass_state[g] <= PASS_GROW_WAIT;
          PASS_GROW_WAIT: if (stream_start[g]) pass_state[g] <= PASS_PEEL;
          PASS_PEEL:      if (stream_finished[g]) pass_state[g] <= PASS_PEEL_WAIT;
          PASS_PEEL_WAIT: if (peel_done_seen[g]) pass_state[g] <= PASS_FINISHED;
          PASS_FINISHED:  pass_state[g] <= PASS_IDLE;
          default:        pass_state[g] <= PASS_IDLE;
        endcase
      end
    end
  end

  // ===========================================================================
  // Engine interfaces
  // ===========================================================================

  assign grow_x_if.valid    = (pass_state[GRAPH_X] == PASS_GROW) && stream_valid[GRAPH_X];
  assign grow_x_if.geometry = geometry[GRAPH_X];
  assign grow_x_if.vertex   = stream_vertex[GRAPH_X];
  assign grow_x_if.empty    = stream_empty[GRAPH_X];
  assign grow_x_if.last     = stream_last[GRAPH_X];

  assign grow_z_if.valid    = (pass_state[GRAPH_Z] == PASS_GROW) && stream_valid[GRAPH_Z];
  assign grow_z_if.geometry = geometry[GRAPH_Z];
  assign grow_z_if.vertex   = stream_vertex[GRAPH_Z];
  assign grow_z_if.empty    = stream_empty[GRAPH_Z];
  assign grow_z_if.last     = stream_last[GRAPH_Z];

  assign peel_x_if.valid    = (pass_state[GRAPH_X] == PASS_PEEL) && stream_valid[GRAPH_X];
  assign peel_x_if.geometry = geometry[GRAPH_X];
  assign peel_x_if.vertex   = stream_vertex[GRAPH_X];
  assign peel_x_if.empty    = stream_empty[GRAPH_X];
  assign peel_x_if.last     = stream_last[GRAPH_X];

  assign peel_z_if.valid    = (pass_state[GRAPH_Z] == PASS_PEEL) && stream_valid[GRAPH_Z];
  assign peel_z_if.geometry = geometry[GRAPH_Z];
  assign peel_z_if.vertex   = stream_vertex[GRAPH_Z];
  assign peel_z_if.empty    = stream_empty[GRAPH_Z];
  assign peel_z_if.last     = stream_last[GRAPH_Z];

endmodule
