// =============================================================================
// cq_egress_check.sv  Assertions for cq_egress
// =============================================================================

module cq_egress_check
  import cq_pkg::*;
(
    input logic                    clk,
    input logic                    rst_n,
    input logic                    m_axis_tvalid,
    input logic                    m_axis_tready,
    input logic      [ BEAT_W-1:0] m_axis_tdata,
    input logic                    m_axis_tlast,
    input logic                    head_valid,
    input logic                    head_ready,
    input cq_round_t               head_round,
    input logic                    logical_x,
    input logic                    logical_z,
    input logic                    beat_valid,
    input logic                    beat_ready,
    input logic      [ BEAT_W-1:0] beat_data,
    input logic                    beat_last,
    input logic                    header_valid,
    input logic      [ DIST_W-1:0] header_distance,
    input logic                    first_beat,
    input logic                    out_valid,
    input logic                    skid_valid,
    input logic                    retire,
    input logic                    record_sent,
    input logic      [STAMP_W-1:0] now
);

  localparam int DistanceCount = 2 ** DIST_W;

  // Beats of a record at each distance, fixed at elaboration
  typedef int beats_table_t[DistanceCount];

  function automatic beats_table_t beats_table();
    beats_table_t table_value;
    for (int d = 0; d < DistanceCount; d++) begin
      table_value[d] = (HEADER_W + 2 * d * d + BEAT_W - 1) / BEAT_W;
    end
    return table_value;
  endfunction

  localparam beats_table_t RecordBeats = beats_table();

  logic beat_fire;
  logic out_fire;

  assign beat_fire = beat_valid && beat_ready;
  assign out_fire  = m_axis_tvalid && m_axis_tready;

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ===========================================================================
  // Output stream
  // ===========================================================================
  // TVALID is gated with rst_n, so it is low in every cycle of reset, the
  // first included. TLAST leaves a flop and clears one cycle later.
  tvalid_low_in_reset :
  assert property (disable iff (1'b0) !rst_n |-> !m_axis_tvalid)
  else $error("m_axis_tvalid high in reset");

  tlast_low_in_reset :
  assert property (disable iff (1'b0) !rst_n |=> !m_axis_tlast)
  else $error("m_axis_tlast high in reset");

  output_stable :
  assert property (m_axis_tvalid && !m_axis_tready |=> m_axis_tvalid && $stable(
      m_axis_tdata
  ) && $stable(
      m_axis_tlast
  ))
  else $error("m_axis beat changed while stalled");

  skid_behind_output :
  assert property (skid_valid |-> out_valid)
  else $error("skid entry full with the output register empty");

  retire_on_last :
  assert property (retire == (out_fire && m_axis_tlast))
  else $error("retire not on the transfer of a last beat");

  // The latency count of the output register steps with now
  now_steps :
  assert property ($past(rst_n) |-> now == $past(now) + 1'b1)
  else $error("status_if.now did not advance by one");

  record_sent_with_retire :
  assert property (record_sent == retire)
  else $error("record_sent and retire disagree");

  // ===========================================================================
  // Record interface from cq_frame
  // ===========================================================================
  head_stable :
  assert property (head_valid && !head_ready |=> head_valid && $stable(
      head_round
  ) && $stable(
      logical_x
  ) && $stable(
      logical_z
  ))
  else $error("record head changed while stalled");

  beat_stable :
  assert property (beat_valid && !beat_ready |=> beat_valid && $stable(
      beat_data
  ) && $stable(
      beat_last
  ))
  else $error("record beat changed while stalled");

  beat_with_header :
  assert property (beat_fire |-> header_valid)
  else $error("beat taken without a header");

  header_bits_clear :
  assert property (beat_fire && first_beat |-> beat_data[HEADER_W-1:0] == '0)
  else $error("record image carries header bits");

  // ===========================================================================
  // Record length
  // ===========================================================================
  int beat_count;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat_count <= 0;
    end else if (beat_fire) begin
      beat_count <= beat_last ? 0 : beat_count + 1;
    end
  end

  record_length :
  assert property (beat_fire && beat_last |-> beat_count + 1 == RecordBeats[header_distance])
  else $error("record of %0d beats at distance %0d", beat_count + 1, header_distance);

  record_not_long :
  assert property (beat_fire |-> beat_count < RECORD_BEATS)
  else $error("record longer than RECORD_BEATS");

  // ===========================================================================
  // Cover points
  // ===========================================================================
  cover_stall :
  cover property (m_axis_tvalid && !m_axis_tready ##1 out_fire);

  cover_back_to_back :
  cover property (out_fire && m_axis_tlast ##1 out_fire);

  cover_skid :
  cover property (skid_valid);

endmodule

bind cq_egress cq_egress_check u_egress_check (
    .clk            (clk),
    .rst_n          (rst_n),
    .m_axis_tvalid  (m_axis_tvalid),
    .m_axis_tready  (m_axis_tready),
    .m_axis_tdata   (m_axis_tdata),
    .m_axis_tlast   (m_axis_tlast),
    .head_valid     (record_if.head_valid),
    .head_ready     (record_if.head_ready),
    .head_round     (record_if.head_round),
    .logical_x      (record_if.logical_x),
    .logical_z      (record_if.logical_z),
    .beat_valid     (record_if.beat_valid),
    .beat_ready     (record_if.beat_ready),
    .beat_data      (record_if.beat_data),
    .beat_last      (record_if.beat_last),
    .header_valid   (header_valid),
    .header_distance(header.round.distance),
    .first_beat     (first_beat_q),
    .out_valid      (out_valid_q),
    .skid_valid     (skid_valid_q),
    .retire         (arm_if.retire),
    .record_sent    (status_if.record_sent),
    .now            (status_if.now)
);
