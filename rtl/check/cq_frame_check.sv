// =============================================================================
// cq_frame_check.sv  Assertions for cq_frame
// =============================================================================

module cq_frame_check
  import cq_pkg::*;
#(
    parameter int STORE_LATENCY   = SRAM_LATENCY + 1,
    parameter int ROUND_ADDRESS_W = 7,
    parameter int BUFFER_W        = 1,
    parameter int DECODE_W        = 2
) (
    input logic clk,
    input logic rst_n,

    // commit rounds
    input logic                    commit_valid,
    input logic                    commit_ready,
    input cq_round_t               commit_round,
    input logic                    commit_last,
    input logic                    commit_fire,
    input logic                    fill_open,
    input logic      [LAYER_W-1:0] commit_slot,
    input logic                    stores_ready,

    // toggles, X frame then Z frame
    input logic [              1:0]              toggle_valid,
    input logic [              1:0]              toggle_ready,
    input logic [              1:0][LAYER_W-1:0] toggle_layer,
    input logic [              1:0][  ROW_W-1:0] toggle_row,
    input logic [              1:0][  COL_W-1:0] toggle_col,
    input logic [              1:0][LAYER_W-1:0] final_layers,
    input logic [              1:0]              done,
    input logic [FRAME_BUFFERS-1:0][LAYER_W-1:0] buffer_count,

    // peel pointers and release, X frame then Z frame
    input logic [              1:0]                                 frame_open,
    input logic [              1:0]                                 closing,
    input logic [              1:0]                                 done_seen,
    input logic [              1:0][     DECODE_W-1:0]              peel_decode,
    input logic [              1:0][     BUFFER_W-1:0]              peel_buffer,
    input logic [              1:0]                                 peel_filled,
    input logic [     DECODE_W-1:0]                                 fill_decode,
    input logic [FRAME_BUFFERS-1:0]                                 buffer_active,
    input logic [FRAME_BUFFERS-1:0]                                 buffer_filled,
    input logic [FRAME_BUFFERS-1:0]                                 buffer_complete,
    input logic [              1:0][FRAME_BUFFERS-1:0][LAYER_W-1:0] frame_count,
    input logic [FRAME_BUFFERS-1:0][      LAYER_W-1:0]              release_limit,
    input logic                                                     toggle_c_valid,
    input logic [     BUFFER_W-1:0]                                 toggle_c_buffer,
    input logic                                                     head_load,
    input logic [     BUFFER_W-1:0]                                 head_buffer,
    input logic [      LAYER_W-1:0]                                 head_slot,

    // buffer RAM ports
    input logic [FRAME_BUFFERS-1:0] store_ready,
    input logic [FRAME_BUFFERS-1:0] store_toggle,
    input logic [FRAME_BUFFERS-1:0] store_read,
    input logic [FRAME_BUFFERS-1:0] store_out_valid,
    input logic                     return_valid,
    input logic                     prefetch_push_ready,

    // round table
    input logic                       round_write_valid,
    input logic [ROUND_ADDRESS_W-1:0] round_write_address,
    input logic                       round_read_enable,
    input logic [ROUND_ADDRESS_W-1:0] round_read_address,
    input logic                       round_return,
    input logic                       round_queue_push_ready,

    // records
    input logic                   head_valid,
    input logic                   head_ready,
    input cq_round_t              head_round,
    input logic                   logical_x,
    input logic                   logical_z,
    input logic                   beat_valid,
    input logic                   beat_ready,
    input logic      [BEAT_W-1:0] beat_data,
    input logic                   beat_last
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ===========================================================================
  // Commit rounds
  // ===========================================================================

  commit_stable :
  assert property (commit_valid && !commit_ready |=> commit_valid && $stable(
      commit_round
  ) && $stable(
      commit_last
  ))
  else $error("commit round changed while stalled");

  buffer_room :
  assert property (commit_fire && fill_open |-> commit_slot < LAYER_W'(LAYER_MAX))
  else $error("record buffer overflow");

  commit_after_sweep :
  assert property (commit_ready |-> stores_ready)
  else $error("commit taken before the buffers were cleared");

  // ===========================================================================
  // Toggles
  // ===========================================================================

  for (genvar f = 0; f < 2; f++) begin : g_frame
    toggle_stable :
    assert property (toggle_valid[f] && !toggle_ready[f] |=> toggle_valid[f] && $stable(
        toggle_layer[f]
    ) && $stable(
        toggle_row[f]
    ) && $stable(
        toggle_col[f]
    ))
    else $error("toggle changed while stalled");

    toggle_in_commit :
    assert property (toggle_valid[f] && toggle_ready[f] |->
        toggle_layer[f] < buffer_count[peel_buffer[f]])
    else $error("toggle to slot %0d of %0d", toggle_layer[f], buffer_count[peel_buffer[f]]);

    toggle_not_final :
    assert property (toggle_valid[f] |-> toggle_layer[f] >= final_layers[f])
    else $error("toggle to slot %0d after release of %0d", toggle_layer[f], final_layers[f]);

    // A done still in the release delay leaves the pointer on the older
    // decode, so the peel signals are checked against it only outside that
    final_before_done :
    assert property (done[f] && !$past(
        closing[f]
    ) |-> final_layers[f] == buffer_count[peel_buffer[f]] || $past(
        final_layers[f]
    ) == buffer_count[peel_buffer[f]])
    else $error("done before every commit layer was final");

    final_within_commit :
    assert property (!closing[f] && peel_filled[f] |->
        final_layers[f] <= buffer_count[peel_buffer[f]])
    else $error("final_layers above the commit count");

    // The peel of a window waits until its commit rounds have all arrived
    peel_after_commit :
    assert property (!closing[f] && !peel_filled[f] |->
        !toggle_valid[f] && !done[f] && final_layers[f] == '0)
    else $error("frame %0d peel active before its commit rounds arrived", f);
  end

  one_toggle_per_cycle :
  assert property (!(toggle_ready[0] && toggle_ready[1]))
  else $error("both toggle interfaces granted");

  // Round robin among frames that can take a toggle: one passed over for the
  // other frame goes next
  for (genvar f = 0; f < 2; f++) begin : g_fair
    toggle_fair :
    assert property (toggle_valid[f] && frame_open[f] && !toggle_ready[f] && toggle_ready[1-f]
                     |=> !(toggle_valid[f] && frame_open[f] && toggle_ready[1-f]))
    else $error("toggle interface %0d passed over twice", f);
  end

  // ===========================================================================
  // Peel pointers and release
  // ===========================================================================

  for (genvar f = 0; f < 2; f++) begin : g_pointer
    pointer_behind_fill :
    assert property (DECODE_W'(fill_decode - peel_decode[f]) <= DECODE_W'(FRAME_BUFFERS))
    else
      $error("frame %0d pointer on decode %0d past the newest %0d", f, peel_decode[f], fill_decode);

    pointer_moves_on_filled :
    assert property (done_seen[f] |-> peel_filled[f])
    else $error("frame %0d closed decode %0d before its commit rounds arrived", f, peel_decode[f]);

    toggle_to_pointer :
    assert property (toggle_valid[f] && toggle_ready[f] |->
        peel_filled[f] && buffer_active[peel_buffer[f]] && buffer_filled[peel_buffer[f]])
    else $error("frame %0d toggle taken for buffer %0d, not filled", f, peel_buffer[f]);

    toggle_buffer_carried :
    assert property (toggle_valid[f] && toggle_ready[f] |-> ##3
        toggle_c_valid && toggle_c_buffer == $past(
        peel_buffer[f], 3
    ))
    else $error("frame %0d toggle reached another buffer", f);

    for (genvar b = 0; b < FRAME_BUFFERS; b++) begin : g_buffer
      release_within_count :
      assert property (release_limit[b] <= frame_count[f][b])
      else $error("buffer %0d released past the count of frame %0d", b, f);
    end
  end

  toggle_to_open_buffer :
  assert property (toggle_c_valid |->
      buffer_active[toggle_c_buffer] && buffer_filled[toggle_c_buffer]
      && !buffer_complete[toggle_c_buffer])
  else $error("toggle written to buffer %0d outside its decode", toggle_c_buffer);

  head_within_count :
  assert property (head_load |->
      head_slot < frame_count[0][head_buffer] && head_slot < frame_count[1][head_buffer])
  else $error("record %0d of buffer %0d released past a frame count", head_slot, head_buffer);

  for (genvar b = 0; b < FRAME_BUFFERS; b++) begin : g_release
    release_rises :
    assert property (buffer_active[b] && $past(
        buffer_active[b]
    ) |-> release_limit[b] >= $past(
        release_limit[b]
    ))
    else
      $error(
          "buffer %0d release fell from %0d to %0d", b, $past(release_limit[b]), release_limit[b]
      );
  end

  // ===========================================================================
  // Buffer RAM ports
  // ===========================================================================

  for (genvar b = 0; b < FRAME_BUFFERS; b++) begin : g_store
    one_access :
    assert property (!(store_toggle[b] && store_read[b]))
    else $error("toggle and read on one buffer port");

    access_after_sweep :
    assert property (store_toggle[b] || store_read[b] |-> store_ready[b])
    else $error("buffer %0d accessed during its sweep", b);

    read_returns :
    assert property (store_read[b] |-> ##STORE_LATENCY store_out_valid[b])
    else $error("buffer %0d read data missing %0d cycles after the request", b, STORE_LATENCY);

    data_was_requested :
    assert property (store_out_valid[b] |-> $past(store_read[b], STORE_LATENCY))
    else $error("buffer %0d read data without a request", b);
  end

  return_aligned :
  assert property ((|store_out_valid) == return_valid)
  else $error("buffer read data out of step with its tag");

  prefetch_room :
  assert property (return_valid |-> prefetch_push_ready)
  else $error("prefetch FIFO overflow");

  // ===========================================================================
  // Round table
  // ===========================================================================

  round_queue_room :
  assert property (round_return |-> round_queue_push_ready)
  else $error("round queue overflow");

  // The RAM returns the old word to a read beside a write of the same address
  round_read_after_write :
  assert property (round_read_enable && round_write_valid |->
      round_read_address != round_write_address)
  else $error("round %0d read in the cycle of its commit write", round_read_address);

  // ===========================================================================
  // Records
  // ===========================================================================

  logic               head_seen;
  logic [ROUND_W-1:0] head_last_round;
  logic [ROUND_W-1:0] head_distance;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_seen <= 1'b0;
    end else if (head_valid && head_ready) begin
      head_seen       <= 1'b1;
      head_last_round <= head_round.round;
    end
  end

  assign head_distance = head_round.round - head_last_round;

  head_stable :
  assert property (head_valid && !head_ready |=> head_valid && $stable(
      head_round
  ) && $stable(
      logical_x
  ) && $stable(
      logical_z
  ))
  else $error("record head changed while stalled");

  head_in_order :
  assert property (head_valid && head_seen |-> head_distance != '0 && !head_distance[ROUND_W-1])
  else $error("record %0d released after %0d", head_round.round, head_last_round);

  beat_stable :
  assert property (beat_valid && !beat_ready |=> beat_valid && $stable(
      beat_data
  ) && $stable(
      beat_last
  ))
  else $error("record beat changed while stalled");

  logic first_beat;

  always_ff @(posedge clk) begin
    if (!rst_n) first_beat <= 1'b1;
    else if (beat_valid && beat_ready) first_beat <= beat_last;
  end

  header_bits_zero :
  assert property (beat_valid && first_beat |-> beat_data[HEADER_W-1:0] == '0)
  else $error("record image with header bits set");

endmodule

bind cq_frame cq_frame_check #(
    .STORE_LATENCY  (StoreLatency),
    .ROUND_ADDRESS_W(RoundAddressW),
    .BUFFER_W       (BufferW),
    .DECODE_W       (DecodeW)
) u_frame_check (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .commit_valid          (commit_if.valid),
    .commit_ready          (commit_if.ready),
    .commit_round          (commit_if.round),
    .commit_last           (commit_if.last),
    .commit_fire           (commit_fire),
    .fill_open             (fill_open),
    .commit_slot           (commit_slot),
    .stores_ready          (stores_ready),
    .toggle_valid          ({zframe_if.valid, xframe_if.valid}),
    .toggle_ready          ({zframe_if.ready, xframe_if.ready}),
    .toggle_layer          ({zframe_if.layer, xframe_if.layer}),
    .toggle_row            ({zframe_if.qubit_row, xframe_if.qubit_row}),
    .toggle_col            ({zframe_if.qubit_col, xframe_if.qubit_col}),
    .final_layers          ({zframe_if.final_layers, xframe_if.final_layers}),
    .done                  ({zframe_if.done, xframe_if.done}),
    .buffer_count          (buffer_count),
    .frame_open            (frame_open),
    .closing               (u_release.closing),
    .done_seen             (u_release.done_seen),
    .peel_decode           (u_release.peel_decode),
    .peel_buffer           (peel_buffer),
    .peel_filled           (u_release.peel_filled),
    .fill_decode           (u_release.fill_decode),
    .buffer_active         (buffer_active),
    .buffer_filled         (buffer_filled),
    .buffer_complete       (buffer_complete),
    .frame_count           (u_release.frame_count),
    .release_limit         (release_limit),
    .toggle_c_valid        (toggle_c_valid),
    .toggle_c_buffer       (toggle_c_buffer),
    .head_load             (head_load),
    .head_buffer           (head_buffer),
    .head_slot             (head_slot),
    .store_ready           (store_ready),
    .store_toggle          (store_toggle),
    .store_read            (store_read),
    .store_out_valid       (store_out_valid),
    .return_valid          (return_valid[StoreLatency-1]),
    .prefetch_push_ready   (prefetch_push_ready),
    .round_write_valid     (round_write_valid),
    .round_write_address   (round_write_address),
    .round_read_enable     (round_pending[0]),
    .round_read_address    (round_read_address),
    .round_return          (round_pending[RoundLatency-1]),
    .round_queue_push_ready(round_queue_push_ready),
    .head_valid            (record_if.head_valid),
    .head_ready            (record_if.head_ready),
    .head_round            (record_if.head_round),
    .logical_x             (record_if.logical_x),
    .logical_z             (record_if.logical_z),
    .beat_valid            (record_if.beat_valid),
    .beat_ready            (record_if.beat_ready),
    .beat_data             (record_if.beat_data),
    .beat_last             (record_if.beat_last)
);
