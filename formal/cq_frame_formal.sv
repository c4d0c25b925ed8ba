// =============================================================================
// cq_frame_formal.sv  Formal harness of cq_frame, record header order
// =============================================================================

module cq_frame_formal
  import cq_pkg::*;
#(
    parameter int GROUP_MAX = 4
) (
    input logic                                clk,
    input logic                                rst_n,
    input logic                                commit_valid,
    input cq_round_t                           commit_round,
    input logic                                commit_last,
    input logic      [GRAPHS-1:0]              toggle_valid,
    input logic      [GRAPHS-1:0][LAYER_W-1:0] toggle_layer,
    input logic      [GRAPHS-1:0][  ROW_W-1:0] toggle_row,
    input logic      [GRAPHS-1:0][  COL_W-1:0] toggle_col,
    input logic      [GRAPHS-1:0][LAYER_W-1:0] final_layers,
    input logic      [GRAPHS-1:0]              done,
    input cq_bank_t  [       1:0]              bank,
    input logic                                head_ready,
    input logic                                beat_ready,
    input logic                                watch
);

  localparam int CountW = 5;
  localparam int DecodeW = $clog2(FRAME_BUFFERS) + 1;
  localparam int ReleaseDelay = 6;
  localparam int WaitW = $clog2(ReleaseDelay + 1);

  // ===========================================================================
  // Reset
  // ===========================================================================

  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started)
      assume (!rst_n);
      else assume (rst_n);
  end

  // ===========================================================================
  // Unit
  // ===========================================================================

  cq_bank_if bank_if ();
  cq_commit_if commit_if ();
  cq_correction_if xframe_if ();
  cq_correction_if zframe_if ();
  cq_record_if record_if ();

  logic watch_fire;

  assign bank_if.bank         = bank;
  assign bank_if.active_bank  = 1'b0;
  assign bank_if.epoch        = '0;
  assign record_if.head_ready = head_ready;
  assign record_if.beat_ready = beat_ready;

  // Only the watched round carries a tag
  always_comb begin
    commit_if.round                         = commit_round;
    commit_if.round.round[HEADER_ROUND_LSB] = watch_fire;
  end

  assign commit_if.valid = commit_valid;
  assign commit_if.last  = commit_last;

  cq_frame u_frame (
      .clk      (clk),
      .rst_n    (rst_n),
      .bank_if  (bank_if.user),
      .commit_if(commit_if.frame),
      .xframe_if(xframe_if.frame),
      .zframe_if(zframe_if.frame),
      .record_if(record_if.frame)
  );

  // ===========================================================================
  // Commit contract
  // ===========================================================================

  logic                    commit_fire;
  logic                    commit_held;
  cq_round_t               commit_round_previous;
  logic                    commit_last_previous;
  logic      [LAYER_W-1:0] group_count;

  // Decode n fills buffer n mod 2, and decode_layers keeps the commit
  // layers of the decode last filled in each buffer
  logic      [DecodeW-1:0]                    filled_decodes;
  logic      [FRAME_BUFFERS-1:0][LAYER_W-1:0] decode_layers;

  assign commit_fire = commit_valid && commit_if.ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      commit_held    <= 1'b0;
      group_count    <= '0;
      filled_decodes <= '0;
      decode_layers  <= '0;
    end else begin
      commit_held <= commit_valid && !commit_if.ready;
      if (commit_fire) group_count <= commit_last ? '0 : group_count + 1'b1;
      if (commit_fire && commit_last) begin
        filled_decodes                   <= filled_decodes + 1'b1;
        decode_layers[filled_decodes[0]] <= group_count + 1'b1;
      end
    end
    commit_round_previous <= commit_round;
    commit_last_previous  <= commit_last;
  end

  always_comb begin
    if (rst_n) begin
      if (commit_held) begin
        assume (commit_valid && commit_round == commit_round_previous
                && commit_last == commit_last_previous);
      end
      if (commit_valid) begin
        assume (commit_round.distance[0] && commit_round.distance >= DIST_W'(MIN_DISTANCE)
                && commit_round.distance <= DIST_W'(MAX_DISTANCE));
      end
      if (commit_valid && group_count == LAYER_W'(GROUP_MAX - 1)) assume (commit_last);
    end
  end

  // ===========================================================================
  // Engines
  // ===========================================================================

  // Each engine peels the filled decodes in order, on its own, so one may
  // finish a decode and start the next while the other still works on the
  // older one. Its final count only rises, stays within the commit layers
  // and equals them at done. After done it stays idle for the release delay,
  // because a peel starts the markers of its next window only after a new
  // peel stream and its first trees. Toggles use rows and columns below 3,
  // which exist at every distance, because their position never reaches the
  // record order.
  logic [GRAPHS-1:0][DecodeW-1:0] engine_decode;
  logic [GRAPHS-1:0][  WaitW-1:0] engine_wait;
  logic [GRAPHS-1:0]              engine_ready;
  logic [GRAPHS-1:0][LAYER_W-1:0] engine_layers;
  logic [GRAPHS-1:0][LAYER_W-1:0] final_previous;
  logic [GRAPHS-1:0]              toggle_held;
  logic [GRAPHS-1:0][LAYER_W-1:0] toggle_layer_previous;
  logic [GRAPHS-1:0][  ROW_W-1:0] toggle_row_previous;
  logic [GRAPHS-1:0][  COL_W-1:0] toggle_col_previous;
  logic [GRAPHS-1:0]              toggle_ready;

  assign toggle_ready[GRAPH_X] = zframe_if.ready;
  assign toggle_ready[GRAPH_Z] = xframe_if.ready;

  for (genvar g = 0; g < GRAPHS; g++) begin : g_ready
    assign engine_ready[g]  = engine_decode[g] != filled_decodes && engine_wait[g] == '0;
    assign engine_layers[g] = decode_layers[engine_decode[g][0]];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      engine_decode <= '0;
      engine_wait   <= '0;
      toggle_held   <= '0;
    end else begin
      for (int g = 0; g < GRAPHS; g++) begin
        if (done[g]) begin
          engine_decode[g] <= engine_decode[g] + 1'b1;
          engine_wait[g]   <= WaitW'(ReleaseDelay);
        end else if (engine_wait[g] != '0) begin
          engine_wait[g] <= engine_wait[g] - 1'b1;
        end
        toggle_held[g] <= toggle_valid[g] && !toggle_ready[g];
      end
    end
    final_previous        <= final_layers;
    toggle_layer_previous <= toggle_layer;
    toggle_row_previous   <= toggle_row;
    toggle_col_previous   <= toggle_col;
  end

  for (genvar g = 0; g < GRAPHS; g++) begin : g_engine
    always_comb begin
      if (rst_n) begin
        if (!engine_ready[g]) begin
          assume (final_layers[g] == '0 && !done[g] && !toggle_valid[g]);
        end else begin
          assume (final_layers[g] <= engine_layers[g] && final_layers[g] >= final_previous[g]);
        end
        if (done[g]) assume (final_layers[g] == engine_layers[g] && !toggle_valid[g]);
        if (toggle_held[g]) begin
          assume (toggle_valid[g] && toggle_layer[g] == toggle_layer_previous[g]
                  && toggle_row[g] == toggle_row_previous[g]
                  && toggle_col[g] == toggle_col_previous[g]);
        end
        if (toggle_valid[g]) begin
          assume (toggle_layer[g] < engine_layers[g] && toggle_layer[g] >= final_layers[g]
                  && toggle_row[g] < ROW_W'(MIN_DISTANCE) && toggle_col[g] < COL_W'(MIN_DISTANCE));
        end
      end
    end
  end

  // The X graph corrects the Z frame
  assign zframe_if.valid        = toggle_valid[GRAPH_X];
  assign zframe_if.layer        = toggle_layer[GRAPH_X];
  assign zframe_if.qubit_row    = toggle_row[GRAPH_X];
  assign zframe_if.qubit_col    = toggle_col[GRAPH_X];
  assign zframe_if.final_layers = final_layers[GRAPH_X];
  assign zframe_if.done         = done[GRAPH_X];
  assign xframe_if.valid        = toggle_valid[GRAPH_Z];
  assign xframe_if.layer        = toggle_layer[GRAPH_Z];
  assign xframe_if.qubit_row    = toggle_row[GRAPH_Z];
  assign xframe_if.qubit_col    = toggle_col[GRAPH_Z];
  assign xframe_if.final_layers = final_layers[GRAPH_Z];
  assign xframe_if.done         = done[GRAPH_Z];

  // ===========================================================================
  // Header order
  // ===========================================================================

  // One commit round, picked by the solver, is tagged in bit 0 of its round
  // number and all others are left untagged. Its header must be taken after
  // exactly as many headers as there were rounds committed before it. The unit
  // never looks at the round number, so this covers every round.
  logic              head_fire;
  logic              watch_pending;
  logic              watch_used;
  logic [CountW-1:0] watch_ahead;
  logic [CountW-1:0] in_flight;
  logic              tag_seen;

  assign head_fire  = record_if.head_valid && head_ready;
  assign watch_fire = commit_fire && watch && !watch_used;
  assign tag_seen   = record_if.head_round.round[HEADER_ROUND_LSB];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_flight     <= '0;
      watch_pending <= 1'b0;
      watch_used    <= 1'b0;
      watch_ahead   <= '0;
    end else begin
      in_flight <= in_flight + CountW'(commit_fire) - CountW'(head_fire);
      if (watch_fire) begin
        watch_used    <= 1'b1;
        watch_pending <= 1'b1;
        watch_ahead   <= in_flight - CountW'(head_fire);
      end else if (watch_pending && head_fire) begin
        if (watch_ahead == '0) watch_pending <= 1'b0;
        else watch_ahead <= watch_ahead - 1'b1;
      end
    end
  end

  header_in_order :
  assert property (@(posedge clk)
      !rst_n || !head_fire || tag_seen == (watch_pending && watch_ahead == '0));

  header_was_committed :
  assert property (@(posedge clk) !rst_n || !head_fire || in_flight != '0);

  // ===========================================================================
  // Invariants for induction
  // ===========================================================================

  // Headers still to be taken form one sequence: the header register, the
  // rest of the head buffer from head_slot, then the whole newer buffer. The
  // positions in that sequence tie the slot tags to the watch counters. The
  // rounds of the slots are held in the round table, a commit write pending
  // in its write register taking the place of the word.
  localparam int RoundAddressW = $clog2(FRAME_BUFFERS * LAYER_MAX);

  function automatic logic [RoundAddressW-1:0] slot_address(logic buffer, int slot);
    return RoundAddressW'(slot) + (buffer ? RoundAddressW'(LAYER_MAX) : '0);
  endfunction

  function automatic logic word_tag(logic [$bits(cq_round_t)-1:0] word);
    cq_round_t round;
    round = word;
    return round.round[HEADER_ROUND_LSB];
  endfunction

  function automatic logic slot_tag(logic buffer, int slot);
    logic [RoundAddressW-1:0] address;
    address = slot_address(buffer, slot);
    if (u_frame.round_write_valid && u_frame.round_write_address == address) begin
      return u_frame.round_write_data.round[HEADER_ROUND_LSB];
    end
    return word_tag(u_frame.u_rounds.g_array.memory[address]);
  endfunction

  logic                                  head_buffer;
  logic                                  other_buffer;
  logic [      LAYER_W-1:0]              head_slot;
  logic                                  head_valid;
  logic                                  fill_buffer;
  logic                                  newest_buffer;
  logic                                  fill_open;
  logic [FRAME_BUFFERS-1:0]              active;
  logic [FRAME_BUFFERS-1:0]              filled;
  logic [FRAME_BUFFERS-1:0]              complete;
  logic [FRAME_BUFFERS-1:0]              headed;
  logic [FRAME_BUFFERS-1:0]              waiting;
  logic [FRAME_BUFFERS-1:0][LAYER_W-1:0] count;
  logic [       CountW-1:0]              head_left;
  logic [       CountW-1:0]              other_left;
  logic                                  tags_ok;

  assign head_buffer   = u_frame.head_buffer;
  assign other_buffer  = !head_buffer;
  assign head_slot     = u_frame.head_slot;
  assign head_valid    = u_frame.head_valid;
  assign fill_buffer   = u_frame.fill_buffer;
  assign fill_open     = u_frame.fill_open;
  assign newest_buffer = fill_open ? fill_buffer : !fill_buffer;
  assign active        = u_frame.buffer_active;
  assign filled        = u_frame.buffer_filled;
  assign complete      = u_frame.buffer_complete;
  assign headed        = u_frame.buffer_headed;
  assign count         = u_frame.buffer_count;
  assign waiting       = active & ~headed;
  assign head_left     = waiting[head_buffer] ? CountW'(count[head_buffer] - head_slot) : '0;
  assign other_left    = waiting[other_buffer] ? CountW'(count[other_buffer]) : '0;

  always_comb begin
    tags_ok = 1'b1;
    if (head_valid && u_frame.head_round.round[HEADER_ROUND_LSB]
                      != (watch_pending && watch_ahead == '0)) begin
      tags_ok = 1'b0;
    end
    for (int s = 0; s < LAYER_MAX; s++) begin
      logic [CountW-1:0] position;
      logic              tag;

      if (waiting[head_buffer] && LAYER_W'(s) >= head_slot && LAYER_W'(s) < count[head_buffer]) begin
        position = CountW'(head_valid) + CountW'(LAYER_W'(s) - head_slot);
        tag      = slot_tag(head_buffer, s);
        if (tag != (watch_pending && watch_ahead == position)) tags_ok = 1'b0;
      end
      if (waiting[other_buffer] && LAYER_W'(s) < count[other_buffer]) begin
        position = CountW'(head_valid) + head_left + CountW'(s);
        tag      = slot_tag(other_buffer, s);
        if (tag != (watch_pending && watch_ahead == position)) tags_ok = 1'b0;
      end
    end
  end

  inv_in_flight :
  assert property (@(posedge clk)
      !rst_n || in_flight == CountW'(head_valid) + head_left + other_left);

  inv_tags :
  assert property (@(posedge clk) !rst_n || tags_ok);

  inv_watch :
  assert property (@(posedge clk)
      !rst_n || !watch_pending || (watch_used && watch_ahead < in_flight));

  inv_head_slot :
  assert property (@(posedge clk)
      !rst_n || (waiting[head_buffer] ? (head_slot <= count[head_buffer]
                                         && (!filled[head_buffer] || head_slot < count[head_buffer]))
                                      : (head_slot == '0 && head_buffer == fill_buffer
                                         && !waiting[other_buffer])));

  inv_buffer_order :
  assert property (@(posedge clk)
      !rst_n || !waiting[other_buffer]
      || (waiting[head_buffer] && filled[head_buffer] && newest_buffer == other_buffer));

  inv_fill :
  assert property (@(posedge clk)
      !rst_n || !active[newest_buffer] || filled[newest_buffer] || fill_open);

  inv_older :
  assert property (@(posedge clk) !rst_n || !active[!newest_buffer] || filled[!newest_buffer]);

  inv_group :
  assert property (@(posedge clk)
      !rst_n || (group_count == (fill_open ? count[fill_buffer] : '0)
                 && group_count < LAYER_W'(GROUP_MAX)));

  inv_decodes :
  assert property (@(posedge clk) !rst_n || u_frame.u_release.fill_decode == filled_decodes);

  // Decodes are placed by their distance from the decode being filled, 0 for
  // the filling buffer, 1 for the newest filled one and 2 for the one before
  logic [FRAME_BUFFERS-1:0][1:0] buffer_age;

  for (genvar b = 0; b < FRAME_BUFFERS; b++) begin : g_buffer_invariant
    assign buffer_age[b] = (b == int'(fill_buffer)) ? (fill_open ? 2'd0 : 2'd2) : 2'd1;

    inv_count :
    assert property (@(posedge clk)
        !rst_n || (count[b] <= LAYER_W'(GROUP_MAX) && (!active[b] || count[b] != '0)));

    inv_layers :
    assert property (@(posedge clk)
        !rst_n || !active[b] || !filled[b] || decode_layers[b] == count[b]);

    inv_release :
    assert property (@(posedge clk) !rst_n || u_frame.release_limit[b] <= count[b]);

    inv_complete :
    assert property (@(posedge clk)
        !rst_n || complete[b] == (u_frame.u_release.frame_closed[0][b]
                                  && u_frame.u_release.frame_closed[1][b]));
  end

  // The frame index of the release state is the graph index flipped. The
  // pointer of a frame trails its engine by the done in the release delay.
  for (genvar g = 0; g < GRAPHS; g++) begin : g_engine_invariant
    localparam int Frame = GRAPHS - 1 - g;

    logic [DecodeW-1:0] pointer;
    logic [        1:0] pointer_age;
    logic               pointer_buffer;

    assign pointer        = u_frame.u_release.peel_decode[Frame];
    assign pointer_age    = 2'(filled_decodes - pointer);
    assign pointer_buffer = pointer[0];

    inv_pointer :
    assert property (@(posedge clk)
        !rst_n || (engine_decode[g] == pointer + DecodeW'(engine_wait[g] != '0)
                   && pointer_age <= 2'd2 && engine_wait[g] <= WaitW'(ReleaseDelay)
                   && (pointer_age == '0
                       || (active[pointer_buffer] && filled[pointer_buffer]
                           && buffer_age[pointer_buffer] == pointer_age))
                   && (engine_wait[g] == '0 || pointer_age != '0)));

    for (genvar k = 0; k < ReleaseDelay; k++) begin : g_delay
      inv_done_delay :
      assert property (@(posedge clk)
          !rst_n || u_frame.u_release.done_delay[k][Frame]
                    == (engine_wait[g] == WaitW'(ReleaseDelay - k)));

      // Stages younger than a done hold the idle cycles after it
      inv_final_delay :
      assert property (@(posedge clk)
          !rst_n || (u_frame.u_release.final_delay[k][Frame]
                     <= (pointer_age == '0 ? '0 : count[pointer_buffer])
                     && (engine_wait[g] == '0 || int'(engine_wait[g]) + k >= ReleaseDelay
                         || u_frame.u_release.final_delay[k][Frame] == '0)));
    end

    for (genvar b = 0; b < FRAME_BUFFERS; b++) begin : g_count
      logic [LAYER_W-1:0] frame_count;
      logic               frame_closed;

      assign frame_count  = u_frame.u_release.frame_count[Frame][b];
      assign frame_closed = u_frame.u_release.frame_closed[Frame][b];

      inv_frame_count :
      assert property (@(posedge clk)
          !rst_n || (frame_count <= count[b] && (!frame_closed || frame_count == count[b])
                     && (filled[b] || (frame_count == '0 && !frame_closed))
                     && (!active[b]
                         || (pointer_age < buffer_age[b] ? frame_closed
                             : (!frame_closed
                                && (pointer_age == buffer_age[b] || frame_count == '0))))));

      release_within_count :
      assert property (@(posedge clk) !rst_n || u_frame.release_limit[b] <= frame_count);
    end
  end

  // Rounds are fetched ahead of the head cursor in the same order. The
  // fetched rounds not yet loaded sit in the round queue from its oldest
  // entry, then in the three read stages from the oldest, and each of them
  // carries the tag of its position in the header sequence.
  logic                     fetch_buffer;
  logic [      LAYER_W-1:0] fetch_slot;
  logic [FRAME_BUFFERS-1:0] fetched;
  logic [FRAME_BUFFERS-1:0] fetching;
  logic [       CountW-1:0] fetch_left;
  logic [       CountW-1:0] fetch_other_left;
  logic [       CountW-1:0] fetch_ahead;
  logic [              2:0] round_stage_valid;
  logic [              2:0] round_stage_tag;
  logic                     fetch_tags_ok;

  assign fetch_buffer = u_frame.fetch_buffer;
  assign fetch_slot = u_frame.fetch_slot;
  assign fetched = u_frame.buffer_fetched;
  assign fetching = active & ~fetched;
  assign fetch_left = fetching[fetch_buffer] ? CountW'(count[fetch_buffer] - fetch_slot) : '0;
  assign fetch_other_left = fetching[!fetch_buffer] ? CountW'(count[!fetch_buffer]) : '0;
  assign fetch_ahead = CountW'(u_frame.u_round_queue.count) + CountW'(u_frame.round_inflight);

  // Stage 0 is the read request, stage 1 the RAM output and stage 2 the
  // wrapper output register
  assign round_stage_valid = u_frame.round_pending;
  assign round_stage_tag = {
    word_tag(u_frame.round_read_data),
    word_tag(u_frame.u_rounds.g_array.array_data),
    word_tag(u_frame.u_rounds.g_array.memory[u_frame.round_read_address])
  };

  always_comb begin
    logic [CountW-1:0] position;

    fetch_tags_ok = 1'b1;
    position = CountW'(head_valid);
    for (int j = 0; j < 4; j++) begin
      logic [1:0] index;
      index = 2'(u_frame.u_round_queue.read_index) + 2'(j);
      if (3'(j) < u_frame.u_round_queue.count) begin
        if (word_tag(
                u_frame.u_round_queue.storage[index]
            ) != (watch_pending && watch_ahead == position)) begin
          fetch_tags_ok = 1'b0;
        end
        position = position + 1'b1;
      end
    end
    for (int k = 2; k >= 0; k--) begin
      if (round_stage_valid[k]) begin
        if (round_stage_tag[k] != (watch_pending && watch_ahead == position)) fetch_tags_ok = 1'b0;
        position = position + 1'b1;
      end
    end
  end

  inv_fetch_count :
  assert property (@(posedge clk)
      !rst_n || head_left + other_left == fetch_ahead + fetch_left + fetch_other_left);

  inv_fetch_tags :
  assert property (@(posedge clk) !rst_n || fetch_tags_ok);

  inv_fetch_slot :
  assert property (@(posedge clk)
      !rst_n || (fetching[fetch_buffer] ? (fetch_slot <= count[fetch_buffer]
                                           && (!filled[fetch_buffer]
                                               || fetch_slot < count[fetch_buffer]))
                                        : (fetch_slot == '0 && fetch_buffer == fill_buffer
                                           && !fetching[!fetch_buffer])));

  inv_fetch_order :
  assert property (@(posedge clk)
      !rst_n || !fetching[!fetch_buffer]
      || (fetching[fetch_buffer] && filled[fetch_buffer] && newest_buffer == !fetch_buffer));

  inv_fetch_ahead :
  assert property (@(posedge clk)
      !rst_n || !fetching[fetch_buffer] || !waiting[head_buffer]
      || (fetch_buffer == head_buffer ? fetch_slot >= head_slot : fetched[head_buffer]));

  // While the fetch cursor is in a buffer, a fetched buffer that still has
  // headers to give is the one the head cursor is in
  inv_fetch_behind :
  assert property (@(posedge clk)
      !rst_n || !fetching[fetch_buffer] || !(waiting[!fetch_buffer] && fetched[!fetch_buffer])
      || head_buffer == !fetch_buffer);

  inv_round_queue :
  assert property (@(posedge clk)
      !rst_n || (u_frame.u_round_queue.count <= 3'(4)
                 && u_frame.u_round_queue.write_index
                    == 2'(u_frame.u_round_queue.read_index) + 2'(u_frame.u_round_queue.count)
                 && u_frame.round_inflight == 3'(round_stage_valid[0]) + 3'(round_stage_valid[1])
                                              + 3'(round_stage_valid[2])
                 && fetch_ahead <= CountW'(4)));

  inv_round_read :
  assert property (@(posedge clk)
      !rst_n || !(round_stage_valid[0] && u_frame.round_write_valid
                  && u_frame.round_write_address == u_frame.round_read_address));

  for (genvar b = 0; b < FRAME_BUFFERS; b++) begin : g_fetch_invariant
    inv_fetched :
    assert property (@(posedge clk)
        !rst_n || ((!headed[b] || fetched[b]) && (!fetched[b] || filled[b])));
  end

  // Buffers are freed in the order they were opened. Beats are read and
  // drained in that order too, and each read buffer has one end marker in
  // flight until it is drained.
  logic                          beat_buffer;
  logic [      LAYER_W-1:0]      beat_slot;
  logic [FRAME_BUFFERS-1:0]      read;
  logic [FRAME_BUFFERS-1:0]      drained;
  logic [FRAME_BUFFERS-1:0]      reading;
  logic                          older_buffer;
  logic [              7:0]      marker_valid;
  logic [              7:0]      marker_buffer;
  logic [FRAME_BUFFERS-1:0][3:0] marker_count;
  logic                          first_marker;
  logic                          first_marker_buffer;

  assign beat_buffer  = u_frame.beat_buffer;
  assign beat_slot    = u_frame.beat_slot;
  assign read         = u_frame.buffer_read;
  assign drained      = u_frame.u_release.buffer_drained;
  assign reading      = active & ~read;
  assign older_buffer = !newest_buffer;

  // Flight order is the five prefetch entries from the oldest, then the three
  // return stages from the oldest, as sized in cq_frame
  always_comb begin
    for (int j = 0; j < 5; j++) begin
      logic [3:0] index;
      index = 4'(u_frame.u_prefetch.read_index) + 4'(j);
      if (index >= 4'd5) index = index - 4'd5;
      marker_valid[j]  = (3'(j) < u_frame.u_prefetch.count)
                       && u_frame.u_prefetch.storage[3'(index)][1];
      marker_buffer[j] = u_frame.u_prefetch.storage[3'(index)][0];
    end
    for (int k = 0; k < 3; k++) begin
      marker_valid[5+k]  = u_frame.return_valid[2-k] && u_frame.return_end[2-k];
      marker_buffer[5+k] = u_frame.return_buffer[2-k];
    end

    marker_count        = '0;
    first_marker        = 1'b0;
    first_marker_buffer = 1'b0;
    for (int j = 0; j < 8; j++) begin
      if (marker_valid[j]) begin
        marker_count[marker_buffer[j]] = marker_count[marker_buffer[j]] + 1'b1;
        if (!first_marker) first_marker_buffer = marker_buffer[j];
        first_marker = 1'b1;
      end
    end
  end

  inv_beat_slot :
  assert property (@(posedge clk)
      !rst_n || (reading[beat_buffer] ? (beat_slot <= count[beat_buffer]
                                         && (!filled[beat_buffer] || beat_slot < count[beat_buffer]))
                                      : (beat_slot == '0 && beat_buffer == fill_buffer
                                         && !reading[!beat_buffer])));

  inv_read_order :
  assert property (@(posedge clk)
      !rst_n || !reading[!beat_buffer]
      || (reading[beat_buffer] && filled[beat_buffer] && newest_buffer == !beat_buffer));

  for (genvar b = 0; b < FRAME_BUFFERS; b++) begin : g_marker_invariant
    inv_markers :
    assert property (@(posedge clk)
        !rst_n || marker_count[b] == 4'(active[b] && read[b] && !drained[b]));

    inv_drained_read :
    assert property (@(posedge clk) !rst_n || !drained[b] || read[b]);

    inv_flags :
    assert property (@(posedge clk)
        !rst_n || !(headed[b] || read[b] || drained[b] || complete[b]) || filled[b]);
  end

  logic [3:0] prefetch_end;

  always_comb begin
    prefetch_end = 4'(u_frame.u_prefetch.read_index) + 4'(u_frame.u_prefetch.count);
    if (prefetch_end >= 4'd5) prefetch_end = prefetch_end - 4'd5;
  end

  inv_prefetch :
  assert property (@(posedge clk)
      !rst_n || (u_frame.u_prefetch.count <= 3'(5)
                 && u_frame.u_prefetch.read_index <= 3'(4)
                 && 4'(u_frame.u_prefetch.write_index) == prefetch_end
                 && u_frame.inflight == 3'(u_frame.return_valid[0]) + 3'(u_frame.return_valid[1])
                                        + 3'(u_frame.return_valid[2])
                 && 4'(u_frame.inflight) + 4'(u_frame.u_prefetch.count) <= 4'(5)));

  inv_marker_order :
  assert property (@(posedge clk)
      !rst_n || marker_count[0] == '0 || marker_count[1] == '0 || first_marker_buffer == older_buffer);

  inv_free_order :
  assert property (@(posedge clk)
      !rst_n || !active[older_buffer]
      || (active[newest_buffer] && (!read[newest_buffer] || read[older_buffer])
          && (!drained[newest_buffer] || drained[older_buffer])
          && (!headed[newest_buffer] || headed[older_buffer])));

  // ===========================================================================
  // Reachability
  // ===========================================================================

  tagged_header_taken :
  cover property (@(posedge clk) rst_n && head_fire && tag_seen && in_flight > CountW'(2));

  // The X frame toggles the next decode while the Z frame is still on the
  // older one
  frames_apart :
  cover property (@(posedge clk)
      rst_n && xframe_if.valid && xframe_if.ready
      && u_frame.u_release.peel_decode[0] == u_frame.u_release.peel_decode[1] + 1'b1);

endmodule
