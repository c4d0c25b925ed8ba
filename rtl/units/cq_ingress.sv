// =============================================================================
// cq_ingress.sv  Round reassembly, sequence checks and acceptance
// =============================================================================

module cq_ingress
  import cq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic               s_axis_tvalid,
    output logic               s_axis_tready,
    input  logic [ BEAT_W-1:0] s_axis_tdata,
    input  logic               s_axis_tlast,
    input  logic [TUSER_W-1:0] s_axis_tuser,

    cq_bank_if.user      bank_if,
    cq_arm_if.ingress    arm_if,
    cq_desc_if.ingress   desc_if,
    cq_status_if.ingress status_if
);

  localparam int BeatCountW = $clog2(PACKET_BEATS + 1);
  localparam int WordW = $clog2(PACKET_BEATS);
  localparam int PoolCountW = $clog2(POOL_DEPTH + 1);
  localparam int OccupancyW = $clog2(DESC_DEPTH + 1);
  localparam int WordCountW = $clog2(DESC_WORDS + 1);
  localparam int PrefetchDepth = SRAM_LATENCY + 2;
  localparam int PrefetchCountW = $clog2(PrefetchDepth + 1);
  localparam int InflightW = $clog2(SRAM_LATENCY + 1);

  if (PACKET_BEATS < 2) begin : g_beats_guard
    $error("acceptance timing assumes packets of two beats or more");
  end

  typedef enum logic [2:0] {
    SEQ_FIRST   = 3'd0,
    SEQ_NEXT    = 3'd1,
    SEQ_GAP     = 3'd2,
    SEQ_CONFIRM = 3'd3,
    SEQ_STALE   = 3'd4,
    SEQ_JUMP    = 3'd5
  } sequence_e;

  // Round a at or after round b in serial-number order
  function automatic logic at_or_after(input logic [ROUND_W-1:0] a, input logic [ROUND_W-1:0] b);
    logic [ROUND_W-1:0] difference;
    difference = a - b;
    return !difference[ROUND_W-1];
  endfunction

  // ===========================================================================
  // Input handshake and beat position
  // ===========================================================================
  logic                  ready_q;
  logic [BeatCountW-1:0] beat_count;
  logic                  beat_fire;
  logic                  first_fire;
  logic                  last_fire;
  logic                  length_ok;

  // The ready flop follows rst_n one cycle late, so the port is also gated
  // with rst_n and takes no beat in the first cycle of reset either. The path
  // from rst_n to the port is one of three that syn/constraint.sdc allows.
  assign s_axis_tready = ready_q && rst_n;
  assign beat_fire     = s_axis_tvalid && s_axis_tready;
  assign first_fire    = beat_fire && (beat_count == '0);
  assign last_fire     = beat_fire && s_axis_tlast;
  assign length_ok     = (beat_count == BeatCountW'(PACKET_BEATS - 1));

  // Saturates one past the last beat, so an overlong packet is swallowed
  // until its TLAST without wrapping into a new packet.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat_count <= '0;
    end else if (last_fire) begin
      beat_count <= '0;
    end else if (beat_fire && (beat_count != BeatCountW'(PACKET_BEATS))) begin
      beat_count <= beat_count + 1'b1;
    end
  end

  // ===========================================================================
  // Sequence classification at the first beat
  // ===========================================================================
  logic      [ROUND_W-1:0] tuser_round;
  logic      [ROUND_W-1:0] ahead;
  logic      [ROUND_W-1:0] last_round;
  logic      [ROUND_W-1:0] jump_next;
  logic                    have_round;
  logic                    jump_valid;
  sequence_e               first_class;

  assign tuser_round = s_axis_tuser[ROUND_W-1:0];
  assign ahead       = tuser_round - last_round;

  always_comb begin
    if (!have_round) begin
      first_class = SEQ_FIRST;
    end else if ((ahead == '0) || ahead[ROUND_W-1]) begin
      first_class = SEQ_STALE;
    end else if (ahead == ROUND_W'(1)) begin
      first_class = SEQ_NEXT;
    end else if (ahead <= ROUND_W'(GAP_LIMIT + 1)) begin
      first_class = SEQ_GAP;
    end else if (jump_valid && (tuser_round == jump_next)) begin
      first_class = SEQ_CONFIRM;
    end else begin
      first_class = SEQ_JUMP;
    end
  end

  // ===========================================================================
  // Arm check at the first beat
  // ===========================================================================
  logic late;
  logic claim_now;
  logic claim_q;

  assign late = have_round && at_or_after(last_round, arm_if.act_round);
  assign claim_now = first_fire && arm_if.pending && !late && at_or_after(
      tuser_round, arm_if.act_round
  );


  assign arm_if.reject_late = first_fire && arm_if.pending && late;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      claim_q <= 1'b0;
    end else if (last_fire) begin
      claim_q <= 1'b0;
    end else if (first_fire) begin
      claim_q <= claim_now;
    end
  end

  // ===========================================================================
  // Packet context
  // ===========================================================================
  logic      [    POOL_W-1:0] alloc_slot;
  logic      [PoolCountW-1:0] pool_count;
  logic                       reference_cleared;
  logic                       epoch_fresh;
  logic                       hole_pending;
  logic                       discard_pending;

  logic      [   ROUND_W-1:0] packet_round;
  logic                       packet_final;
  sequence_e                  packet_class;
  logic                       packet_bank;
  logic                       packet_transition;
  logic                       packet_prep;
  logic                       packet_drop;
  logic      [    POOL_W-1:0] packet_slot;

  logic                       shed;
  logic      [PoolCountW-1:0] stored_since_drop;
  logic                       pool_full;
  logic                       pool_short;
  logic                       drop_first;

  // Drop decision at the first beat
  assign pool_full  = (pool_count == PoolCountW'(POOL_DEPTH));
  assign pool_short = (pool_count > PoolCountW'(POOL_DEPTH - POOL_RESUME));
  assign drop_first = pool_full || (shed && !s_axis_tuser[TUSER_FINAL] && pool_short);

  // The event stage reads these for every beat of the packet, the first one
  // included, because they load on the edge that moves the first beat there.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      packet_round      <= '0;
      packet_final      <= 1'b0;
      packet_class      <= SEQ_FIRST;
      packet_bank       <= 1'b0;
      packet_transition <= 1'b0;
      packet_prep       <= 1'b0;
      packet_drop       <= 1'b0;
      packet_slot       <= '0;
    end else if (first_fire) begin
      packet_round      <= tuser_round;
      packet_final      <= s_axis_tuser[TUSER_FINAL];
      packet_class      <= first_class;
      packet_bank       <= claim_now ? arm_if.pending_bank : bank_if.active_bank;
      packet_transition <= reference_cleared || epoch_fresh || claim_now;
      packet_prep       <= reference_cleared;
      packet_drop       <= drop_first;
      packet_slot       <= alloc_slot;
    end
  end

  // ===========================================================================
  // Resolution at the last beat
  // ===========================================================================
  logic accept_now;
  logic gap_now;
  logic stale_now;
  logic malformed_now;
  logic jump_now;
  logic store_now;
  logic drop_now;

  always_comb begin
    accept_now    = 1'b0;
    gap_now       = 1'b0;
    stale_now     = 1'b0;
    malformed_now = 1'b0;
    jump_now      = 1'b0;
    if (last_fire) begin
      if (!length_ok) begin
        malformed_now = 1'b1;
      end else begin
        case (packet_class)
          SEQ_FIRST, SEQ_NEXT: begin
            accept_now = 1'b1;
          end
          SEQ_GAP, SEQ_CONFIRM: begin
            accept_now = 1'b1;
            gap_now    = 1'b1;
          end
          SEQ_STALE: begin
            stale_now = 1'b1;
          end
          default: begin
            malformed_now = 1'b1;
            jump_now      = 1'b1;
          end
        endcase
      end
    end
  end

  // The claim ends in the cycle a claimed packet is discarded, so a held
  // disarm completes before the next first beat can claim the bank again
  assign arm_if.claim       = (claim_now && !last_fire) || (claim_q && !(last_fire && !accept_now));

  assign store_now          = accept_now && !packet_drop;
  assign drop_now           = accept_now && packet_drop;

  assign arm_if.activate    = accept_now && claim_q;
  assign arm_if.accept      = accept_now;
  assign arm_if.accept_bank = packet_bank;

  // Sequence state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_round      <= '0;
      have_round      <= 1'b0;
      jump_valid      <= 1'b0;
      jump_next       <= '0;
      discard_pending <= 1'b0;
    end else if (last_fire) begin
      jump_valid      <= jump_now;
      discard_pending <= !accept_now;
      if (jump_now) begin
        jump_next <= packet_round + 1'b1;
      end
      if (accept_now) begin
        last_round <= packet_round;
        have_round <= 1'b1;
      end
    end
  end

  // Reference and hole state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reference_cleared <= 1'b1;
      epoch_fresh       <= 1'b0;
      hole_pending      <= 1'b0;
    end else if (accept_now) begin
      if (packet_final) begin
        reference_cleared <= 1'b1;
      end else if (store_now) begin
        reference_cleared <= 1'b0;
      end
      if (store_now) begin
        epoch_fresh <= 1'b0;
      end else if (claim_q) begin
        epoch_fresh <= 1'b1;
      end
      hole_pending <= drop_now && !packet_final;
    end
  end

  // ===========================================================================
  // Window tops
  // ===========================================================================
  // Windows depend on the rounds only (Decoding Algorithm section 5.2). In a
  // segment of accepted rounds, which starts after reset, at an activation
  // and after a final-readout round, the normal windows end at rounds 2w-1,
  // 3w-1 and so on, with w of the bank of the segment. A dropped run ends at
  // each such top, so that the newest round of every run descriptor, whose
  // acceptance time it keeps, is the last round of any window that ends in
  // it. Closures end at the last round of an epoch or at a final round,
  // which are the newest rounds of their descriptors already.
  logic               segment_fresh;
  logic [LAYER_W-1:0] to_top_q;
  logic [LAYER_W-1:0] to_top_now;
  logic [ DIST_W-1:0] segment_window;
  logic               top_now;

  assign segment_window = bank_if.bank[packet_bank].window;
  assign to_top_now     = (segment_fresh || claim_q) ? LAYER_W'(segment_window) << 1 : to_top_q;
  assign top_now        = (to_top_now == LAYER_W'(1));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      segment_fresh <= 1'b1;
      to_top_q      <= '0;
    end else if (accept_now) begin
      segment_fresh <= packet_final;
      to_top_q      <= top_now ? LAYER_W'(segment_window) : to_top_now - 1'b1;
    end
  end

  // Shed state
  // A round dropped less than POOL_DEPTH stored rounds after the previous
  // drop sets shed, and rounds other than final readouts are then dropped
  // until POOL_RESUME slots are free. One long hole decodes faster than the
  // short holes of a pool that stays full.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shed              <= 1'b0;
      stored_since_drop <= PoolCountW'(POOL_DEPTH);
    end else if (drop_now) begin
      shed              <= shed || (stored_since_drop < PoolCountW'(POOL_DEPTH));
      stored_since_drop <= '0;
    end else if (store_now) begin
      shed <= 1'b0;
      if (stored_since_drop != PoolCountW'(POOL_DEPTH)) begin
        stored_since_drop <= stored_since_drop + 1'b1;
      end
    end
  end

  // Pool allocation
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      alloc_slot <= '0;
      pool_count <= '0;
    end else begin
      if (store_now) begin
        alloc_slot <= alloc_slot + 1'b1;
      end
      if (store_now && !desc_if.free) begin
        pool_count <= pool_count + 1'b1;
      end else if (desc_if.free && !store_now) begin
        pool_count <= pool_count - 1'b1;
      end
    end
  end

  // ===========================================================================
  // New descriptor
  // ===========================================================================
  cq_desc_t                entry_now;
  logic     [STATUS_W-1:0] flags_now;
  logic                    entry_valid;
  cq_desc_t                entry;
  logic                    entry_open;
  logic                    entry_join;
  logic                    entry_piece;
  logic                    join_now;
  logic                    run_split;

  always_comb begin
    flags_now                    = '0;
    flags_now[STATUS_GAP]        = gap_now;
    flags_now[STATUS_DISCARD]    = discard_pending;
    flags_now[STATUS_HOLE]       = packet_drop;
    flags_now[STATUS_SPAN]       = !packet_drop && hole_pending;
    flags_now[STATUS_TRANSITION] = !packet_drop && packet_transition;
    flags_now[STATUS_FINAL]      = packet_final;

    entry_now.round              = packet_round;
    entry_now.epoch              = claim_q ? bank_if.epoch + 1'b1 : bank_if.epoch;
    entry_now.bank               = packet_bank;
    entry_now.distance           = bank_if.bank[packet_bank].distance;
    entry_now.slot               = packet_drop ? '0 : packet_slot;
    entry_now.hole               = packet_drop;
    entry_now.hole_count         = packet_drop ? HOLE_COUNT_W'(1) : '0;
    entry_now.flags              = flags_now;
    entry_now.stamp              = status_if.now;
  end

  // A dropped round can start a run unless it is final, and joins the open
  // run only without flags of its own and within the same epoch. A window
  // top closes the run it ends. The round after it, which would have joined
  // that run, starts a piece of the same run: a descriptor of its own that
  // counts against the words of the queue but not against DESC_DEPTH.
  assign join_now = drop_now && !packet_final && !gap_now && !discard_pending && !claim_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      entry_valid <= 1'b0;
      entry_open  <= 1'b0;
      entry_join  <= 1'b0;
      entry_piece <= 1'b0;
      run_split   <= 1'b0;
    end else begin
      entry_valid <= accept_now;
      entry_open  <= drop_now && !packet_final && !top_now;
      entry_join  <= join_now;
      entry_piece <= join_now && run_split;
      if (accept_now) begin
        run_split <= drop_now && !packet_final && top_now;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (accept_now) begin
      entry <= entry_now;
    end
  end

  // ===========================================================================
  // Status pulses
  // ===========================================================================
  logic accepted_pulse;
  logic dropped_pulse;
  logic gap_pulse;
  logic discard_pulse;
  logic malformed_pulse;
  logic backpressure_pulse;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      accepted_pulse     <= 1'b0;
      dropped_pulse      <= 1'b0;
      gap_pulse          <= 1'b0;
      discard_pulse      <= 1'b0;
      malformed_pulse    <= 1'b0;
      backpressure_pulse <= 1'b0;
    end else begin
      accepted_pulse     <= accept_now;
      dropped_pulse      <= drop_now;
      gap_pulse          <= gap_now;
      discard_pulse      <= stale_now;
      malformed_pulse    <= malformed_now;
      backpressure_pulse <= s_axis_tvalid && !s_axis_tready;
    end
  end

  assign status_if.accepted     = accepted_pulse;
  assign status_if.dropped      = dropped_pulse;
  assign status_if.gap          = gap_pulse;
  assign status_if.discard      = discard_pulse;
  assign status_if.malformed    = malformed_pulse;
  assign status_if.backpressure = backpressure_pulse;

  // ===========================================================================
  // Event extraction and pool
  // ===========================================================================
  logic [DIST_W-1:0]               round_distance;
  logic [GRAPHS-1:0][STAB_MAX-1:0] valid_mask;

  assign round_distance = bank_if.bank[packet_bank].distance;
  assign valid_mask     = packet_prep ? bank_if.bank[packet_bank].valid_prep :
      bank_if.bank[packet_bank].valid_activation;

  cq_ingress_events #(
      .BEAT_COUNT_W(BeatCountW),
      .WORD_W      (WordW)
  ) u_events (
      .clk              (clk),
      .rst_n            (rst_n),
      .beat_fire        (beat_fire),
      .beat_count       (beat_count),
      .beat_data        (s_axis_tdata),
      .store_now        (store_now),
      .accept_now       (accept_now),
      .packet_final     (packet_final),
      .packet_transition(packet_transition),
      .packet_drop      (packet_drop),
      .packet_slot      (packet_slot),
      .round_distance   (round_distance),
      .valid_mask       (valid_mask),
      .read_enable      (desc_if.read_enable),
      .read_slot        (desc_if.read_slot),
      .read_word        (desc_if.read_word[WordW-1:0]),
      .read_data        (desc_if.read_data)
  );

  // ===========================================================================
  // Descriptor queue
  // ===========================================================================
  cq_ingress_queue #(
      .OCCUPANCY_W     (OccupancyW),
      .WORD_COUNT_W    (WordCountW),
      .PREFETCH_DEPTH  (PrefetchDepth),
      .PREFETCH_COUNT_W(PrefetchCountW),
      .INFLIGHT_W      (InflightW)
  ) u_queue (
      .clk        (clk),
      .rst_n      (rst_n),
      .entry_valid(entry_valid),
      .entry      (entry),
      .entry_open (entry_open),
      .entry_join (entry_join),
      .entry_piece(entry_piece),
      .ready      (ready_q),
      .desc_valid (desc_if.valid),
      .desc_ready (desc_if.ready),
      .desc       (desc_if.desc)
  );

endmodule
