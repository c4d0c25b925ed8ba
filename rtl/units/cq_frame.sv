// =============================================================================
// cq_frame.sv  Ping-pong record buffers, frame toggles and release
// =============================================================================

module cq_frame
  import cq_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
          cq_bank_if.user        bank_if,
          cq_commit_if.frame     commit_if,
          cq_correction_if.frame xframe_if,
          cq_correction_if.frame zframe_if,
          cq_record_if.frame     record_if
);

  // ===========================================================================
  // Constants
  // ===========================================================================

  localparam int StoreWords = LAYER_MAX * RECORD_BEATS;
  localparam int AddressW = $clog2(StoreWords);
  localparam int OffsetW = $clog2(BEAT_W);
  localparam int BitW = $clog2(RECORD_BITS);
  localparam int DenseW = $clog2(QUBIT_MAX);
  localparam int PrefetchDepth = 5;
  localparam int PrefetchCountW = $clog2(PrefetchDepth + 1);
  localparam int FrameX = 0;
  localparam int FrameZ = 1;
  localparam int BufferW = $clog2(FRAME_BUFFERS);
  localparam int DecodeW = BufferW + 1;
  localparam int RoundWords = FRAME_BUFFERS * LAYER_MAX;
  localparam int RoundAddressW = $clog2(RoundWords);
  localparam int RoundLatency = SRAM_LATENCY + 1;
  localparam int RoundDepth = 4;
  localparam int RoundCountW = $clog2(RoundDepth + 1);

  // Store read data comes one cycle after SRAM_LATENCY, because the store
  // registers every request ahead of its RAM
  localparam int StoreLatency = SRAM_LATENCY + 1;

  // A toggle reaches the store and the logical flip three cycles after its
  // handshake, so the release counts are delayed past that before a record
  // can be read.
  localparam int ReleaseDelay = 6;

  typedef struct packed {
    logic [BEAT_W-1:0] data;
    logic              last;
    logic              buffer_end;
    logic              buffer;
  } prefetch_t;

  // ===========================================================================
  // Buffer and slot state
  // ===========================================================================

  logic      [FRAME_BUFFERS-1:0][LAYER_MAX-1:0][    DIST_W-1:0] slot_distance;
  logic      [FRAME_BUFFERS-1:0][LAYER_MAX-1:0]                 slot_bank;
  logic      [FRAME_BUFFERS-1:0][LAYER_MAX-1:0][BEAT_IDX_W-1:0] slot_beats;
  logic      [FRAME_BUFFERS-1:0][LAYER_MAX-1:0]                 slot_flip_x;
  logic      [FRAME_BUFFERS-1:0][LAYER_MAX-1:0]                 slot_flip_z;

  logic      [FRAME_BUFFERS-1:0]                                buffer_active;
  logic      [FRAME_BUFFERS-1:0]                                buffer_filled;
  logic      [FRAME_BUFFERS-1:0]                                buffer_complete;
  logic      [FRAME_BUFFERS-1:0]                                buffer_fetched;
  logic      [FRAME_BUFFERS-1:0]                                buffer_headed;
  logic      [FRAME_BUFFERS-1:0]                                buffer_read;
  logic      [FRAME_BUFFERS-1:0][  LAYER_W-1:0]                 buffer_count;
  logic      [FRAME_BUFFERS-1:0][  LAYER_W-1:0]                 release_limit;

  logic                                                         fill_buffer;
  logic                                                         fill_open;
  logic      [              1:0]                                frame_open;
  logic      [              1:0]                                peel_buffer;
  logic      [FRAME_BUFFERS-1:0]                                store_ready;
  logic                                                         stores_ready;

  logic                                                         fetch_buffer;
  logic      [      LAYER_W-1:0]                                fetch_slot;
  logic                                                         fetch_issue;
  logic                                                         fetch_wrap;
  logic                                                         head_buffer;
  logic      [      LAYER_W-1:0]                                head_slot;
  logic                                                         head_load;
  logic                                                         head_wrap;
  logic                                                         head_valid;
  logic                                                         head_queued;
  cq_round_t                                                    head_queue_round;
  cq_round_t                                                    head_round;
  logic                                                         head_flip_x;
  logic                                                         head_flip_z;
  logic                                                         beat_buffer;
  logic                                                         beat_wrap;
  logic                                                         drain_pop;
  logic                                                         drain_buffer;

  // ===========================================================================
  // Commit rounds
  // ===========================================================================

  logic                                                         commit_fire;
  logic      [      LAYER_W-1:0]                                commit_slot;
  logic      [       DIST_W-1:0]                                commit_distance;
  logic      [   BEAT_IDX_W-1:0]                                commit_beats;
  logic      [     2*DIST_W-1:0]                                commit_square;

  assign stores_ready    = &store_ready;

  // A new decode is taken as soon as its buffer is free, while the older one
  // may still be peeled by one graph
  assign commit_if.ready = stores_ready && (fill_open || !buffer_active[fill_buffer]);
  assign commit_fire     = commit_if.valid && commit_if.ready;
  assign commit_slot     = fill_open ? buffer_count[fill_buffer] : '0;

  // Record length ceil((50 + 2*d*d)/64) in beats
  assign commit_distance = commit_if.round.distance;
  assign commit_square   = commit_distance * commit_distance;
  assign commit_beats    = BEAT_IDX_W'((HEADER_W + BEAT_W - 1 + (32'(commit_square) << 1)) >> 6);

  always_ff @(posedge clk) begin
    if (commit_fire) begin
      slot_distance[fill_buffer][commit_slot] <= commit_distance;
      slot_bank[fill_buffer][commit_slot]     <= commit_if.round.bank;
      slot_beats[fill_buffer][commit_slot]    <= commit_beats;
    end
  end

  // ===========================================================================
  // Toggle intake
  // ===========================================================================

  logic                 prefer_z;
  logic                 request_x;
  logic                 request_z;
  logic                 grant_x;
  logic                 grant_z;

  logic                 toggle_a_valid;
  logic                 toggle_a_buffer;
  logic                 toggle_a_frame;
  logic [  LAYER_W-1:0] toggle_a_slot;
  logic [    ROW_W-1:0] toggle_a_row;
  logic [    COL_W-1:0] toggle_a_col;
  logic [   DIST_W-1:0] toggle_a_distance;

  logic                 toggle_b_valid;
  logic                 toggle_b_buffer;
  logic                 toggle_b_frame;
  logic [  LAYER_W-1:0] toggle_b_slot;
  logic [   DenseW-1:0] toggle_b_dense;
  logic [   DenseW-1:0] toggle_b_square;
  logic [  QUBIT_W-1:0] toggle_b_fixed;
  logic                 toggle_b_bank;

  logic                 toggle_c_valid;
  logic                 toggle_c_buffer;
  logic                 toggle_c_frame;
  logic [  LAYER_W-1:0] toggle_c_slot;
  logic [ AddressW-1:0] toggle_c_address;
  logic [  OffsetW-1:0] toggle_c_offset;
  logic                 toggle_c_cut;

  logic [     BitW-1:0] toggle_bit;
  logic [QUBIT_MAX-1:0] toggle_cut_x;
  logic [QUBIT_MAX-1:0] toggle_cut_z;

  assign request_x       = xframe_if.valid && frame_open[FrameX];
  assign request_z       = zframe_if.valid && frame_open[FrameZ];
  assign grant_x         = request_x && !(request_z && prefer_z);
  assign grant_z         = request_z && !(request_x && !prefer_z);
  assign xframe_if.ready = grant_x;
  assign zframe_if.ready = grant_z;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      prefer_z <= 1'b0;
    end else if (request_x || request_z) begin
      prefer_z <= grant_x;
    end
  end

  // Stage A, the accepted toggle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      toggle_a_valid <= 1'b0;
    end else begin
      toggle_a_valid <= grant_x || grant_z;
    end
  end

  always_ff @(posedge clk) begin
    toggle_a_buffer <= grant_z ? peel_buffer[FrameZ] : peel_buffer[FrameX];
    toggle_a_frame  <= grant_z;
    toggle_a_slot   <= grant_z ? zframe_if.layer : xframe_if.layer;
    toggle_a_row    <= grant_z ? zframe_if.qubit_row : xframe_if.qubit_row;
    toggle_a_col    <= grant_z ? zframe_if.qubit_col : xframe_if.qubit_col;
  end

  // Stage B, dense index q = r*d + c, d*d and the fixed index
  assign toggle_a_distance = slot_distance[toggle_a_buffer][toggle_a_slot];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      toggle_b_valid <= 1'b0;
    end else begin
      toggle_b_valid <= toggle_a_valid;
    end
  end

  always_ff @(posedge clk) begin
    toggle_b_buffer <= toggle_a_buffer;
    toggle_b_frame  <= toggle_a_frame;
    toggle_b_slot   <= toggle_a_slot;
    toggle_b_dense  <= DenseW'(toggle_a_row) * DenseW'(toggle_a_distance) + DenseW'(toggle_a_col);
    toggle_b_square <= DenseW'(toggle_a_distance) * DenseW'(toggle_a_distance);
    toggle_b_fixed  <= QUBIT_W'(toggle_a_row) * QUBIT_W'(MAX_DISTANCE) + QUBIT_W'(toggle_a_col);
    toggle_b_bank   <= slot_bank[toggle_a_buffer][toggle_a_slot];
  end

  // Stage C, word address, bit offset and cut bit
  assign toggle_cut_x = bank_if.bank[toggle_b_bank].cut_xframe;
  assign toggle_cut_z = bank_if.bank[toggle_b_bank].cut_zframe;
  assign toggle_bit = BitW'(HEADER_W) + BitW'(toggle_b_dense) +
      (toggle_b_frame ? BitW'(toggle_b_square) : '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      toggle_c_valid <= 1'b0;
    end else begin
      toggle_c_valid <= toggle_b_valid;
    end
  end

  always_ff @(posedge clk) begin
    toggle_c_buffer <= toggle_b_buffer;
    toggle_c_frame <= toggle_b_frame;
    toggle_c_slot <= toggle_b_slot;
    toggle_c_address <= AddressW'(toggle_b_slot * RECORD_BEATS) + AddressW'(toggle_bit >> OffsetW);
    toggle_c_offset <= toggle_bit[OffsetW-1:0];
    toggle_c_cut <= toggle_b_frame ? toggle_cut_z[toggle_b_fixed] : toggle_cut_x[toggle_b_fixed];
  end

  // Logical flips, cleared as each slot takes its commit round
  always_ff @(posedge clk) begin
    if (commit_fire) begin
      slot_flip_x[fill_buffer][commit_slot] <= 1'b0;
      slot_flip_z[fill_buffer][commit_slot] <= 1'b0;
    end
    if (toggle_c_valid && toggle_c_cut) begin
      if (toggle_c_frame) begin
        slot_flip_z[toggle_c_buffer][toggle_c_slot] <= !slot_flip_z[toggle_c_buffer][toggle_c_slot];
      end else begin
        slot_flip_x[toggle_c_buffer][toggle_c_slot] <= !slot_flip_x[toggle_c_buffer][toggle_c_slot];
      end
    end
  end

  // ===========================================================================
  // Peel pointers, release and buffer life cycle
  // ===========================================================================

  cq_frame_release #(
      .RELEASE_DELAY(ReleaseDelay),
      .BUFFER_W     (BufferW),
      .DECODE_W     (DecodeW)
  ) u_release (
      .clk            (clk),
      .rst_n          (rst_n),
      .commit_fire    (commit_fire),
      .commit_last    (commit_if.last),
      .commit_slot    (commit_slot),
      .fill_buffer    (fill_buffer),
      .fill_open      (fill_open),
      .final_layers   ({zframe_if.final_layers, xframe_if.final_layers}),
      .done           ({zframe_if.done, xframe_if.done}),
      .frame_open     (frame_open),
      .peel_buffer    (peel_buffer),
      .fetch_wrap     (fetch_wrap),
      .fetch_buffer   (fetch_buffer),
      .head_wrap      (head_wrap),
      .head_buffer    (head_buffer),
      .beat_wrap      (beat_wrap),
      .beat_buffer    (beat_buffer),
      .drain_pop      (drain_pop),
      .drain_buffer   (drain_buffer),
      .buffer_active  (buffer_active),
      .buffer_filled  (buffer_filled),
      .buffer_complete(buffer_complete),
      .buffer_fetched (buffer_fetched),
      .buffer_headed  (buffer_headed),
      .buffer_read    (buffer_read),
      .buffer_count   (buffer_count),
      .release_limit  (release_limit)
  );

  // ===========================================================================
  // Round table
  // ===========================================================================

  logic                          round_write_valid;
  logic      [RoundAddressW-1:0] round_write_address;
  cq_round_t                     round_write_data;
  logic      [ RoundLatency-1:0] round_pending;
  logic      [RoundAddressW-1:0] round_read_address;
  cq_round_t                     round_read_data;
  logic      [  RoundCountW-1:0] round_inflight;
  logic      [  RoundCountW-1:0] round_queue_count;
  // Credits keep the round queue from overflowing, and the checker asserts it
  /* verilator lint_off UNUSEDSIGNAL */
  logic                          round_queue_push_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic [RoundAddressW-1:0] slot_address(logic buffer, logic [LAYER_W-1:0] slot);
    return RoundAddressW'(slot) + (buffer ? RoundAddressW'(LAYER_MAX) : '0);
  endfunction

  // Commit writes
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      round_write_valid <= 1'b0;
    end else begin
      round_write_valid <= commit_fire;
    end
  end

  always_ff @(posedge clk) begin
    round_write_address <= slot_address(fill_buffer, commit_slot);
    round_write_data    <= commit_if.round;
  end

  // Rounds are fetched in head order as soon as they are committed, so the
  // queue normally holds the next head before its release. Four entries
  // pass four rounds in five cycles, more than records of two beats need.
  assign fetch_issue = buffer_active[fetch_buffer] && !buffer_fetched[fetch_buffer] &&
      (fetch_slot < buffer_count[fetch_buffer]) &&
      ((round_inflight + round_queue_count) < RoundCountW'(RoundDepth));
  assign fetch_wrap = fetch_issue && buffer_filled[fetch_buffer] &&
      (fetch_slot + 1'b1 == buffer_count[fetch_buffer]);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fetch_buffer <= 1'b0;
      fetch_slot   <= '0;
    end else if (fetch_issue) begin
      if (fetch_wrap) begin
        fetch_buffer <= !fetch_buffer;
        fetch_slot   <= '0;
      end else begin
        fetch_slot <= fetch_slot + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (fetch_issue) round_read_address <= slot_address(fetch_buffer, fetch_slot);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      round_pending  <= '0;
      round_inflight <= '0;
    end else begin
      round_pending <= {round_pending[RoundLatency-2:0], fetch_issue};
      if (fetch_issue && !round_pending[RoundLatency-1]) begin
        round_inflight <= round_inflight + 1'b1;
      end else if (round_pending[RoundLatency-1] && !fetch_issue) begin
        round_inflight <= round_inflight - 1'b1;
      end
    end
  end

  cq_sram_2p #(
      .WORDS(RoundWords),
      .WIDTH($bits(cq_round_t))
  ) u_rounds (
      .clk              (clk),
      .next_read_enable (1'b0),
      .next_read_address('0),
      .read_enable      (round_pending[0]),
      .read_address     (round_read_address),
      .read_data        (round_read_data),
      .write_enable     (round_write_valid),
      .write_address    (round_write_address),
      .write_data       (round_write_data)
  );

  cq_fifo #(
      .WIDTH($bits(cq_round_t)),
      .DEPTH(RoundDepth)
  ) u_round_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(round_pending[RoundLatency-1]),
      .push_ready(round_queue_push_ready),
      .push_data (round_read_data),
      .pop_valid (head_queued),
      .pop_ready (head_load),
      .pop_data  (head_queue_round),
      .count     (round_queue_count)
  );

  // ===========================================================================
  // Record heads
  // ===========================================================================

  // A cursor may reach a buffer again before it has been freed, so a buffer
  // whose records were all taken is skipped until its next decode.
  assign head_load = buffer_active[head_buffer] && !buffer_headed[head_buffer] &&
      (head_slot < release_limit[head_buffer]) && head_queued &&
      (!head_valid || record_if.head_ready);
  assign head_wrap = head_load && buffer_filled[head_buffer] &&
      (head_slot + 1'b1 == buffer_count[head_buffer]);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_valid  <= 1'b0;
      head_buffer <= 1'b0;
      head_slot   <= '0;
    end else if (head_load) begin
      head_valid <= 1'b1;
      if (head_wrap) begin
        head_buffer <= !head_buffer;
        head_slot   <= '0;
      end else begin
        head_slot <= head_slot + 1'b1;
      end
    end else if (record_if.head_ready) begin
      head_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (head_load) begin
      head_round  <= head_queue_round;
      head_flip_x <= slot_flip_x[head_buffer][head_slot];
      head_flip_z <= slot_flip_z[head_buffer][head_slot];
    end
  end

  assign record_if.head_valid = head_valid;
  assign record_if.head_round = head_round;
  assign record_if.logical_x  = head_flip_x;
  assign record_if.logical_z  = head_flip_z;

  // ===========================================================================
  // Record beats
  // ===========================================================================

  logic      [       LAYER_W-1:0]             beat_slot;
  logic      [    BEAT_IDX_W-1:0]             beat_word;
  logic      [      AddressW-1:0]             beat_address;
  logic      [      AddressW-1:0]             record_base;
  logic                                       beat_record_end;
  logic                                       beat_issue;
  logic      [  StoreLatency-1:0]             return_valid;
  logic      [  StoreLatency-1:0]             return_last;
  logic      [  StoreLatency-1:0]             return_end;
  logic      [  StoreLatency-1:0]             return_buffer;
  logic      [PrefetchCountW-1:0]             inflight;
  logic      [PrefetchCountW-1:0]             prefetch_count;
  // Credits keep the prefetch FIFO from overflowing, and the checker asserts it
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                       prefetch_push_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  prefetch_t                                  prefetch_in;
  prefetch_t                                  prefetch_out;
  logic      [ FRAME_BUFFERS-1:0]             store_read;
  logic      [ FRAME_BUFFERS-1:0]             store_toggle;
  logic      [ FRAME_BUFFERS-1:0]             store_out_valid;
  logic      [ FRAME_BUFFERS-1:0][BEAT_W-1:0] store_out_data;

  // Toggles own the RAM port, and a beat read waits for a free cycle
  assign beat_issue = buffer_active[beat_buffer] && !buffer_read[beat_buffer] &&
      (beat_slot < release_limit[beat_buffer]) &&
      ((inflight + prefetch_count) < PrefetchCountW'(PrefetchDepth)) &&
      !(toggle_c_valid && toggle_c_buffer == beat_buffer);
  assign beat_record_end = (beat_word + 1'b1 == slot_beats[beat_buffer][beat_slot]);
  assign beat_wrap = beat_issue && beat_record_end && buffer_filled[beat_buffer] &&
      (beat_slot + 1'b1 == buffer_count[beat_buffer]);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat_buffer  <= 1'b0;
      beat_slot    <= '0;
      beat_word    <= '0;
      beat_address <= '0;
      record_base  <= '0;
    end else if (beat_issue) begin
      if (beat_wrap) begin
        beat_buffer  <= !beat_buffer;
        beat_slot    <= '0;
        beat_word    <= '0;
        beat_address <= '0;
        record_base  <= '0;
      end else if (beat_record_end) begin
        beat_slot    <= beat_slot + 1'b1;
        beat_word    <= '0;
        beat_address <= record_base + AddressW'(RECORD_BEATS);
        record_base  <= record_base + AddressW'(RECORD_BEATS);
      end else begin
        beat_word    <= beat_word + 1'b1;
        beat_address <= beat_address + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      return_valid <= '0;
      inflight     <= '0;
    end else begin
      return_valid <= {return_valid[StoreLatency-2:0], beat_issue};
      if (beat_issue && !return_valid[StoreLatency-1]) inflight <= inflight + 1'b1;
      else if (return_valid[StoreLatency-1] && !beat_issue) inflight <= inflight - 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    return_last   <= {return_last[StoreLatency-2:0], beat_record_end};
    return_end    <= {return_end[StoreLatency-2:0], beat_wrap};
    return_buffer <= {return_buffer[StoreLatency-2:0], beat_buffer};
  end

  assign prefetch_in = '{
          data: store_out_data[return_buffer[StoreLatency-1]],
          last: return_last[StoreLatency-1],
          buffer_end: return_end[StoreLatency-1],
          buffer: return_buffer[StoreLatency-1]
      };

  cq_fifo #(
      .WIDTH($bits(prefetch_t)),
      .DEPTH(PrefetchDepth)
  ) u_prefetch (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(|store_out_valid),
      .push_ready(prefetch_push_ready),
      .push_data (prefetch_in),
      .pop_valid (record_if.beat_valid),
      .pop_ready (record_if.beat_ready),
      .pop_data  (prefetch_out),
      .count     (prefetch_count)
  );

  assign record_if.beat_data = prefetch_out.data;
  assign record_if.beat_last = prefetch_out.last;

  assign drain_pop = record_if.beat_valid && record_if.beat_ready && prefetch_out.buffer_end;
  assign drain_buffer = prefetch_out.buffer;

  // ===========================================================================
  // Record buffer RAMs
  // ===========================================================================

  for (genvar b = 0; b < FRAME_BUFFERS; b++) begin : g_store
    assign store_toggle[b] = toggle_c_valid && (toggle_c_buffer == 1'(b));
    assign store_read[b]   = beat_issue && (beat_buffer == 1'(b));

    cq_frame_store #(
        .WORDS(StoreWords)
    ) u_store (
        .clk           (clk),
        .rst_n         (rst_n),
        .ready         (store_ready[b]),
        .toggle_valid  (store_toggle[b]),
        .toggle_address(toggle_c_address),
        .toggle_offset (toggle_c_offset),
        .read_valid    (store_read[b]),
        .read_address  (beat_address),
        .out_valid     (store_out_valid[b]),
        .out_data      (store_out_data[b])
    );
  end

endmodule
