// =============================================================================
// cq_ingress_check.sv  Assertions for cq_ingress
// =============================================================================

module cq_ingress_check
  import cq_pkg::*;
#(
    parameter int BEAT_COUNT_W     = 3,
    parameter int POOL_COUNT_W     = 7,
    parameter int OCCUPANCY_W      = 7,
    parameter int WORD_COUNT_W     = 9,
    parameter int PREFETCH_DEPTH   = 4,
    parameter int PREFETCH_COUNT_W = 3,
    parameter int INFLIGHT_W       = 2
) (
    input logic clk,
    input logic rst_n,

    // round stream
    input logic s_axis_tvalid,
    input logic s_axis_tready,
    input logic first_final,

    // arming
    input logic pending,
    input logic claim,
    input logic activate,
    input logic reject_late,
    input logic accept,

    // descriptor queue head and pool port
    input logic                      desc_valid,
    input logic                      desc_ready,
    input cq_desc_t                  desc,
    input logic                      read_enable,
    input logic     [    POOL_W-1:0] read_slot,
    input logic     [BEAT_IDX_W-1:0] read_word,
    input logic                      free,

    // status pulses
    input logic accepted,
    input logic dropped,
    input logic gap,
    input logic discard,
    input logic malformed,
    input logic backpressure,

    // internal state
    input logic [    BEAT_COUNT_W-1:0] beat_count,
    input logic                        first_fire,
    input logic                        last_fire,
    input logic                        claim_q,
    input logic                        accept_now,
    input logic [          POOL_W-1:0] alloc_slot,
    input logic [    POOL_COUNT_W-1:0] pool_count,
    input logic                        shed,
    input logic [    POOL_COUNT_W-1:0] stored_since_drop,
    input logic                        pool_write_enable,
    input logic [          POOL_W-1:0] pool_write_slot,
    input logic                        entry_valid,
    input logic                        tail_valid,
    input logic                        tail_open,
    input logic                        join_run,
    input logic                        entry_open,
    input logic                        entry_join,
    input logic                        entry_piece,
    input logic                        accept_drop,
    input logic                        top_now,
    input logic                        tail_piece,
    input logic                        head_piece,
    input logic                        tail_hole,
    input logic                        tail_final,
    input logic                        push_valid,
    input logic [     OCCUPANCY_W-1:0] occupancy,
    input logic [    WORD_COUNT_W-1:0] words,
    input logic [    WORD_COUNT_W-1:0] stored_count,
    input logic                        read_issue,
    input logic [      INFLIGHT_W-1:0] inflight,
    input logic [PREFETCH_COUNT_W-1:0] prefetch_count,
    input logic                        prefetch_push,
    input logic                        prefetch_ready
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  logic               desc_pop;
  logic [ POOL_W-1:0] oldest_slot;
  logic [ POOL_W-1:0] read_offset;
  logic [ROUND_W-1:0] head_last_round;

  assign desc_pop        = desc_valid && desc_ready;
  assign oldest_slot     = alloc_slot - POOL_W'(pool_count);
  assign read_offset     = read_slot - oldest_slot;
  assign head_last_round = desc.hole ? desc.round + ROUND_W'(desc.hole_count) - 1'b1 : desc.round;

  // ===========================================================================
  // Round stream
  // ===========================================================================
  // TREADY is gated with rst_n, so it is low in every cycle of reset, the
  // first included, and its flop keeps it low in the first cycle after reset
  tready_low_in_reset :
  assert property (disable iff (1'b0) !rst_n |-> !s_axis_tready)
  else $error("s_axis_tready high in reset");

  tready_low_after_reset :
  assert property (disable iff (1'b0) !rst_n |=> !s_axis_tready)
  else $error("s_axis_tready high in the first cycle after reset");

  tready_means_room :
  assert property (s_axis_tready |-> occupancy < OCCUPANCY_W'(DESC_DEPTH) &&
                   words < WORD_COUNT_W'(DESC_WORDS))
  else $error("s_axis_tready high with a full descriptor queue");

  // TREADY falls only in reset, in the first cycle after it and when the
  // queue is full, of descriptors or of words
  logic queue_full;

  assign queue_full = (occupancy == OCCUPANCY_W'(DESC_DEPTH)) ||
      (words == WORD_COUNT_W'(DESC_WORDS));

  tready_unless_full :
  assert property ($past(rst_n) && !s_axis_tready |-> queue_full)
  else $error("s_axis_tready low with room in the descriptor queue");

  beat_count_in_range :
  assert property (int'(beat_count) <= PACKET_BEATS)
  else $error("beat count past the overlong mark");

  backpressure_pulse :
  assert property (s_axis_tvalid && !s_axis_tready |=> backpressure)
  else $error("stall cycle without a backpressure pulse");

  backpressure_only_on_stall :
  assert property (backpressure |-> $past(s_axis_tvalid && !s_axis_tready))
  else $error("backpressure pulse without a stall");

  // ===========================================================================
  // Arming
  // ===========================================================================
  claim_needs_pending :
  assert property (claim |-> pending)
  else $error("claim without a pending bank");

  claim_held_until_resolved :
  assert property (claim_q && !last_fire |=> claim_q)
  else $error("claim dropped before the packet resolved");

  claim_ends_at_resolution :
  assert property (last_fire |=> !claim_q)
  else $error("claim outlived its packet");

  activate_with_claim :
  assert property (activate |-> claim && accept && last_fire)
  else $error("activation without an accepted claiming round");

  reject_late_at_first_beat :
  assert property (reject_late |-> first_fire && pending && !claim)
  else $error("late rejection outside a pending first beat");

  accept_matches_status :
  assert property (accept |=> accepted)
  else $error("accept pulse without an accepted status pulse");

  // ===========================================================================
  // Status pulses
  // ===========================================================================
  one_outcome :
  assert property ($onehot0({accepted, discard, malformed}))
  else $error("packet with more than one outcome");

  dropped_is_accepted :
  assert property (dropped |-> accepted)
  else $error("dropped round not counted as accepted");

  gap_is_accepted :
  assert property (gap |-> accepted)
  else $error("gap flagged on a discarded packet");

  resolutions_apart :
  assert property (accept_now |=> !accept_now)
  else $error("acceptances in consecutive cycles");

  // ===========================================================================
  // Event pool
  // ===========================================================================
  pool_count_in_range :
  assert property (int'(pool_count) <= POOL_DEPTH)
  else $error("pool holds more than POOL_DEPTH rounds");

  free_needs_slot :
  assert property (free |-> pool_count != '0)
  else $error("slot freed from an empty pool");

  read_allocated_slot :
  assert property (read_enable |-> int'(read_offset) < int'(pool_count))
  else $error("pool read of a free slot");

  read_word_in_packet :
  assert property (read_enable |-> int'(read_word) < PACKET_BEATS)
  else $error("pool read past the last word of a slot");

  // The head descriptor of a stored round must find all of its words written
  head_slot_complete :
  assert property (desc_valid && !desc.hole && pool_write_enable |-> pool_write_slot != desc.slot)
  else $error("descriptor visible before its events were written");

  // ===========================================================================
  // Pool shedding
  // ===========================================================================
  // Decision at the first beat, held until the packet resolves
  logic first_full;
  logic first_drop;
  int   stored_next;

  assign stored_next = accept_drop ? 0 : (int'(stored_since_drop) < POOL_DEPTH ?
      int'(stored_since_drop) + 1 : POOL_DEPTH);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      first_full <= 1'b0;
      first_drop <= 1'b0;
    end else if (first_fire) begin
      first_full <= (int'(pool_count) == POOL_DEPTH);
      first_drop <= (int'(pool_count) == POOL_DEPTH) ||
          (shed && !first_final && (POOL_DEPTH - int'(pool_count) < POOL_RESUME));
    end
  end

  drop_when_decided :
  assert property (accept_now && first_drop |-> accept_drop)
  else $error("round stored though the pool was full, or short of room while shedding");

  drop_only_when_decided :
  assert property (accept_now && accept_drop |-> first_drop)
  else $error("round dropped with room in the pool");

  shed_set :
  assert property (accept_now && accept_drop &&
                   (shed || int'(stored_since_drop) < POOL_DEPTH) |=> shed)
  else $error("shed not set by a repeated drop");

  shed_clear :
  assert property (accept_now && !(accept_drop &&
                   (shed || int'(stored_since_drop) < POOL_DEPTH)) |=> !shed)
  else $error("shed set after a stored round or an isolated drop");

  shed_count_update :
  assert property (accept_now |=> int'(stored_since_drop) == $past(stored_next))
  else $error("stored round count not cleared by a drop or raised by a stored round");

  shed_held :
  assert property (!accept_now |=> $stable(shed) && $stable(stored_since_drop))
  else $error("shed state changed without an accepted round");

  shed_reset :
  assert property (disable iff (1'b0) !rst_n |=> !shed && int'(stored_since_drop) == POOL_DEPTH)
  else $error("shed state not reset");

  // ===========================================================================
  // Pieces of split runs in the queue
  // ===========================================================================
  int pieces;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pieces <= 0;
    end else begin
      pieces <= pieces + int'(entry_valid && entry_piece && !(join_run)) -
          int'(desc_pop && head_piece);
    end
  end

  // ===========================================================================
  // Descriptor queue
  // ===========================================================================
  desc_stable :
  assert property (desc_valid && !desc_ready |=> desc_valid && $stable(desc))
  else $error("descriptor changed while stalled");

  occupancy_in_range :
  assert property (int'(occupancy) <= DESC_DEPTH)
  else $error("descriptor queue above DESC_DEPTH");

  words_in_range :
  assert property (int'(words) <= DESC_WORDS && int'(occupancy) <= int'(words))
  else $error("descriptor queue words out of range");

  words_add_up :
  assert property (int'(words) == int'(tail_valid) + int'(push_valid) + int'(stored_count) +
                   int'(inflight) + int'(prefetch_count))
  else $error("descriptor queue words do not match their parts");

  // Pieces of runs are counted in the words only
  occupancy_counts_runs :
  assert property (int'(occupancy) == int'(words) - pieces)
  else $error("descriptor occupancy does not match the runs in the queue");

  // A window top ends its run, and only the next round of that run is a
  // piece
  top_closes_run :
  assert property (accept_now && accept_drop && top_now |=> entry_valid && !entry_open)
  else $error("dropped window top left its run open");

  piece_follows_top :
  assert property (entry_valid && entry_piece |-> entry_join && !tail_open)
  else $error("piece of a run that was not split");

  piece_is_run :
  assert property (tail_valid && tail_piece |-> tail_hole && !tail_final)
  else $error("piece that is not a dropped run");

  head_piece_is_run :
  assert property (desc_valid && head_piece |-> desc.hole && desc.flags == (STATUS_W'(1) << STATUS_HOLE))
  else $error("piece with flags or events at the queue head");

  // A piece at the head is offered while no whole run is left
  no_pop_when_empty :
  assert property (desc_valid |-> words != '0)
  else $error("descriptor offered from an empty queue");

  read_needs_entry :
  assert property (read_issue |-> stored_count != '0)
  else $error("descriptor RAM read while empty");

  read_issue_eager :
  assert property (stored_count != '0 && int'(inflight) + int'(prefetch_count) < PREFETCH_DEPTH
                   |-> read_issue)
  else $error("descriptor RAM read held back with room at the head");

  prefetch_credit :
  assert property (int'(inflight) + int'(prefetch_count) <= PREFETCH_DEPTH)
  else $error("head FIFO credit exceeded");

  prefetch_never_full :
  assert property (prefetch_push |-> prefetch_ready)
  else $error("descriptor lost at the head FIFO");

  entry_spacing :
  assert property (entry_valid |=> !entry_valid)
  else $error("two new descriptors in consecutive cycles");

  join_open_run :
  assert property (join_run |-> tail_valid && tail_open && tail_hole)
  else $error("round joined a closed entry");

  open_tail_is_run :
  assert property (tail_valid && tail_open |-> tail_hole && !tail_final)
  else $error("open tail is not a dropped run");

  // ===========================================================================
  // Descriptor contents
  // ===========================================================================
  hole_count_matches :
  assert property (desc_valid |-> desc.hole ? (desc.hole_count != '0) : (desc.hole_count == '0))
  else $error("hole count disagrees with the hole bit");

  hole_flag_matches :
  assert property (desc_valid |-> desc.flags[STATUS_HOLE] == desc.hole)
  else $error("HOLE flag disagrees with the hole bit");

  no_window_flags :
  assert property (desc_valid |-> !desc.flags[STATUS_CLOSURE] && !desc.flags[STATUS_W-1])
  else $error("ingress set CLOSURE or the reserved flag");

  hole_has_no_events :
  assert property (desc_valid && desc.hole |-> !desc.flags[STATUS_SPAN] &&
                   !desc.flags[STATUS_TRANSITION])
  else $error("SPAN or TRANSITION on a dropped run");

  final_run_single :
  assert property (desc_valid && desc.hole && desc.flags[STATUS_FINAL] |-> desc.hole_count == 1)
  else $error("final round inside a longer run");

  // ===========================================================================
  // Descriptor order
  // ===========================================================================
  logic               popped_any;
  logic [ROUND_W-1:0] popped_last_round;
  logic               stored_any;
  logic [ POOL_W-1:0] stored_last_slot;
  logic [ROUND_W-1:0] round_step;

  assign round_step = desc.round - popped_last_round;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      popped_any        <= 1'b0;
      popped_last_round <= '0;
      stored_any        <= 1'b0;
      stored_last_slot  <= '0;
    end else if (desc_pop) begin
      popped_any        <= 1'b1;
      popped_last_round <= head_last_round;
      if (!desc.hole) begin
        stored_any       <= 1'b1;
        stored_last_slot <= desc.slot;
      end
    end
  end

  rounds_ascend :
  assert property (desc_valid && popped_any |-> (round_step != '0) && !round_step[ROUND_W-1])
  else $error("descriptor round not ahead of the previous one");

  slots_in_order :
  assert property (desc_valid && !desc.hole && stored_any |-> desc.slot == stored_last_slot + 1'b1)
  else $error("stored rounds out of allocation order");

  // ===========================================================================
  // Coverage
  // ===========================================================================
  cover_overrun :
  cover property (dropped);

  cover_shed_drop :
  cover property (accept_now && accept_drop && !first_full);

  cover_long_run :
  cover property (desc_pop && desc.hole && desc.hole_count > 2);

  cover_run_piece :
  cover property (desc_pop && head_piece);

  cover_activation :
  cover property (activate);

  cover_full_queue :
  cover property (s_axis_tvalid && !s_axis_tready);

endmodule

bind cq_ingress cq_ingress_check #(
    .BEAT_COUNT_W    (BeatCountW),
    .POOL_COUNT_W    (PoolCountW),
    .OCCUPANCY_W     (OccupancyW),
    .WORD_COUNT_W    (WordCountW),
    .PREFETCH_DEPTH  (PrefetchDepth),
    .PREFETCH_COUNT_W(PrefetchCountW),
    .INFLIGHT_W      (InflightW)
) u_ingress_check (
    .clk              (clk),
    .rst_n            (rst_n),
    .s_axis_tvalid    (s_axis_tvalid),
    .s_axis_tready    (s_axis_tready),
    .first_final      (s_axis_tuser[TUSER_FINAL]),
    .pending          (arm_if.pending),
    .claim            (arm_if.claim),
    .activate         (arm_if.activate),
    .reject_late      (arm_if.reject_late),
    .accept           (arm_if.accept),
    .desc_valid       (desc_if.valid),
    .desc_ready       (desc_if.ready),
    .desc             (desc_if.desc),
    .read_enable      (desc_if.read_enable),
    .read_slot        (desc_if.read_slot),
    .read_word        (desc_if.read_word),
    .free             (desc_if.free),
    .accepted         (status_if.accepted),
    .dropped          (status_if.dropped),
    .gap              (status_if.gap),
    .discard          (status_if.discard),
    .malformed        (status_if.malformed),
    .backpressure     (status_if.backpressure),
    .beat_count       (beat_count),
    .first_fire       (first_fire),
    .last_fire        (last_fire),
    .claim_q          (claim_q),
    .accept_now       (accept_now),
    .alloc_slot       (alloc_slot),
    .pool_count       (pool_count),
    .shed             (shed),
    .stored_since_drop(stored_since_drop),
    .pool_write_enable(u_events.pool_write_enable),
    .pool_write_slot  (u_events.pool_write_address[POOL_W+WordW-1-:POOL_W]),
    .entry_valid      (entry_valid),
    .tail_valid       (u_queue.tail_valid),
    .tail_open        (u_queue.tail_open),
    .join_run         (u_queue.join_run),
    .entry_open       (entry_open),
    .entry_join       (entry_join),
    .entry_piece      (entry_piece),
    .accept_drop      (drop_now),
    .top_now          (top_now),
    .tail_piece       (u_queue.tail_piece),
    .head_piece       (u_queue.head_piece),
    .tail_hole        (u_queue.tail.hole),
    .tail_final       (u_queue.tail.flags[STATUS_FINAL]),
    .push_valid       (u_queue.push_valid),
    .occupancy        (u_queue.occupancy),
    .words            (u_queue.words),
    .stored_count     (u_queue.stored_count),
    .read_issue       (u_queue.read_issue),
    .inflight         (u_queue.inflight),
    .prefetch_count   (u_queue.prefetch_count),
    .prefetch_push    (u_queue.read_pipe[SRAM_LATENCY-1]),
    .prefetch_ready   (u_queue.prefetch_ready)
);
