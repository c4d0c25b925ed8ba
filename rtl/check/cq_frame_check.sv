// =============================================================================
// cq_frame_check.sv  Assertions for cq_frame
// =============================================================================

module cq_frame_check
  import cq_pkg::*;
#(
    parameter int STORE_LATENCY   = SRAM_LATENCY + 1,
    parameter int ROUND_ADDRESS_W = 7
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
    input logic                                  decode_buffer,
    input logic [FRAME_BUFFERS-1:0][LAYER_W-1:0] buffer_count,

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
        toggle_layer[f] < buffer_count[decode_buffer])
    else $error("toggle to slot %0d of %0d", toggle_layer[f], buffer_count[decode_buffer]);

    toggle_not_final :
    assert property (toggle_valid[f] |-> toggle_layer[f] >= final_layers[f])
    else $error("toggle to slot %0d after release of %0d", toggle_layer[f], final_layers[f]);

    final_before_done :
    assert property (done[f] |-> final_layers[f] == buffer_count[decode_buffer] || $past(
        final_layers[f]
    ) == buffer_count[decode_buffer])
    else $error("done before every commit layer was final");

    final_within_commit :
    assert property (final_layers[f] <= buffer_count[decode_buffer])
    else $error("final_layers above the commit count");
  end

  one_toggle_per_cycle :
  assert property (!(toggle_ready[0] && toggle_ready[1]))
  else $error("both toggle interfaces granted");

  // Round robin: a toggle passed over for the other frame goes next
  for (genvar f = 0; f < 2; f++) begin : g_fair
    toggle_fair :
    assert property (toggle_valid[f] && !toggle_ready[f] && toggle_ready[1-f]
                     |=> !(toggle_valid[f] && toggle_ready[1-f]))
    else $error("toggle interface %0d passed over twice", f);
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
    .ROUND_ADDRESS_W(RoundAddressW)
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
    .decode_buffer         (decode_buffer),
    .buffer_count          (buffer_count),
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
