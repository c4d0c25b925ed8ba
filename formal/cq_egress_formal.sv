// =============================================================================
// cq_egress_formal.sv  Formal harness of cq_egress, header to record order
// =============================================================================

module cq_egress_formal
  import cq_pkg::*;
(
    input logic                clk,
    input logic                rst_n,
    input logic                head_valid,
    input cq_round_t           head_round,
    input logic                logical_x,
    input logic                logical_z,
    input logic                beat_valid,
    input logic [  BEAT_W-1:0] beat_data,
    input logic                beat_last,
    input logic                m_axis_tready,
    input logic [ STAMP_W-1:0] now,
    input logic                watch
);

  localparam int CountW = 3;

  // ===========================================================================
  // Reset
  // ===========================================================================

  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n);
    else assume (rst_n);
  end

  // ===========================================================================
  // Unit
  // ===========================================================================

  cq_record_if record_if ();
  cq_arm_if    arm_if ();
  cq_status_if status_if ();

  logic              m_axis_tvalid;
  logic [BEAT_W-1:0] m_axis_tdata;
  logic              m_axis_tlast;
  logic              head_fire;
  logic              watch_fire;

  // Only the watched header carries a tag
  always_comb begin
    record_if.head_round                         = head_round;
    record_if.head_round.round[HEADER_ROUND_LSB] = watch_fire;
  end

  assign record_if.head_valid = head_valid;
  assign record_if.logical_x  = logical_x;
  assign record_if.logical_z  = logical_z;
  assign record_if.beat_valid = beat_valid;
  assign record_if.beat_data  = beat_data;
  assign record_if.beat_last  = beat_last;
  assign status_if.now        = now;

  cq_egress u_egress (
      .clk          (clk),
      .rst_n        (rst_n),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tlast (m_axis_tlast),
      .record_if    (record_if.egress),
      .arm_if       (arm_if.egress),
      .status_if    (status_if.egress)
  );

  // ===========================================================================
  // Record stream contract
  // ===========================================================================

  logic      head_held;
  logic      beat_held;
  cq_round_t head_round_previous;
  logic      beat_last_previous;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_held <= 1'b0;
      beat_held <= 1'b0;
    end else begin
      head_held <= head_valid && !record_if.head_ready;
      beat_held <= beat_valid && !record_if.beat_ready;
    end
    head_round_previous <= head_round;
    beat_last_previous  <= beat_last;
  end

  always_comb begin
    if (rst_n) begin
      if (head_held) assume (head_valid && head_round == head_round_previous);
      if (beat_held) assume (beat_valid && beat_last == beat_last_previous);
    end
  end

  // ===========================================================================
  // Record order
  // ===========================================================================

  // One header, picked by the solver, is tagged in bit 0 of its round number.
  // It must head the record that follows exactly as many records as there
  // were headers before it.
  logic              out_fire;
  logic              out_first;
  logic              record_end;
  logic              watch_pending;
  logic              watch_used;
  logic [CountW-1:0] watch_ahead;
  logic [CountW-1:0] in_flight;
  logic              tag_seen;

  assign head_fire  = head_valid && record_if.head_ready;
  assign watch_fire = head_fire && watch && !watch_used;
  assign out_fire   = m_axis_tvalid && m_axis_tready;
  assign record_end = out_fire && m_axis_tlast;
  assign tag_seen   = m_axis_tdata[HEADER_ROUND_LSB];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_first     <= 1'b1;
      in_flight     <= '0;
      watch_pending <= 1'b0;
      watch_used    <= 1'b0;
      watch_ahead   <= '0;
    end else begin
      if (out_fire) out_first <= m_axis_tlast;
      in_flight <= in_flight + CountW'(head_fire) - CountW'(record_end);
      if (watch_fire) begin
        watch_used    <= 1'b1;
        watch_pending <= 1'b1;
        watch_ahead   <= in_flight - CountW'(record_end);
      end else if (watch_pending && record_end) begin
        if (watch_ahead == '0) watch_pending <= 1'b0;
        else watch_ahead <= watch_ahead - 1'b1;
      end
    end
  end

  record_in_order : assert property (@(posedge clk)
      !rst_n || !(out_fire && out_first) || tag_seen == (watch_pending && watch_ahead == '0));

  record_has_header : assert property (@(posedge clk)
      !rst_n || !(out_fire && out_first) || in_flight != '0);

  // ===========================================================================
  // Reachability
  // ===========================================================================

  tagged_record_sent : cover property (@(posedge clk)
      rst_n && out_fire && out_first && tag_seen && in_flight > CountW'(1));

endmodule
