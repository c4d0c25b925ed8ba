// =============================================================================
// cq_egress.sv  Record header merge and AXI4-Stream output
// =============================================================================

module cq_egress
  import cq_pkg::*;
(
    input  logic                            clk,
    input  logic                            rst_n,
    output logic                            m_axis_tvalid,
    input  logic                            m_axis_tready,
    output logic               [BEAT_W-1:0] m_axis_tdata,
    output logic                            m_axis_tlast,
           cq_record_if.egress              record_if,
           cq_arm_if.egress                 arm_if,
           cq_status_if.egress              status_if
);

  localparam int HeaderDepth = 2;
  localparam int HeaderCountW = $clog2(HeaderDepth + 1);

  typedef struct packed {
    cq_round_t round;
    logic      logical_x;
    logic      logical_z;
  } header_t;

  // One output beat with what its transfer must report
  typedef struct packed {
    logic [BEAT_W-1:0] data;
    logic              last;
    logic              bank;
  } out_beat_t;

  // ===========================================================================
  // Header queue
  // ===========================================================================
  // Two entries let the next header wait while a record streams, so records
  // follow each other without a bubble.
  header_t                    header_in;
  header_t                    header;
  logic                       header_valid;
  logic                       header_pop;
  logic    [HeaderCountW-1:0] header_count;

  assign header_in = '{
          round: record_if.head_round,
          logical_x: record_if.logical_x,
          logical_z: record_if.logical_z
      };

  cq_fifo #(
      .WIDTH($bits(header_t)),
      .DEPTH(HeaderDepth)
  ) u_header_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(record_if.head_valid),
      .push_ready(record_if.head_ready),
      .push_data (header_in),
      .pop_valid (header_valid),
      .pop_ready (header_pop),
      .pop_data  (header),
      .count     (header_count)
  );

  // ===========================================================================
  // Beat intake and header merge
  // ===========================================================================
  logic                   skid_valid_q;
  logic                   beat_fire;
  logic                   first_beat_q;
  logic      [BEAT_W-1:0] merged_data;
  out_beat_t              beat_in;

  assign record_if.beat_ready = header_valid && !skid_valid_q;
  assign beat_fire            = record_if.beat_valid && record_if.beat_ready;
  assign header_pop           = beat_fire && record_if.beat_last;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      first_beat_q <= 1'b1;
    end else if (beat_fire) begin
      first_beat_q <= record_if.beat_last;
    end
  end

  always_comb begin
    merged_data = record_if.beat_data;
    if (first_beat_q) begin
      merged_data[HEADER_ROUND_LSB+:ROUND_W]   = header.round.round;
      merged_data[HEADER_EPOCH_LSB+:EPOCH_W]   = header.round.epoch;
      merged_data[HEADER_STATUS_LSB+:STATUS_W] = header.round.flags;
      merged_data[HEADER_LOGICAL_X]            = header.logical_x;
      merged_data[HEADER_LOGICAL_Z]            = header.logical_z;
    end
  end

  assign beat_in = '{data: merged_data, last: record_if.beat_last, bank: header.round.bank};

  // ===========================================================================
  // Output register with skid entry
  // ===========================================================================
  // The skid entry takes the beat that arrives while the output stalls, so
  // beat_ready comes from a flop and not from m_axis_tready.
  logic                    out_valid_q;
  logic                    out_last_q;
  logic      [ BEAT_W-1:0] out_data_q;
  logic                    out_bank_q;
  out_beat_t               out_next;
  out_beat_t               skid_q;
  logic      [STAMP_W-1:0] skid_stamp_q;
  logic      [STAMP_W-1:0] latency_q;
  logic      [STAMP_W-1:0] load_stamp;
  logic                    out_open;
  logic                    out_load;
  logic                    out_fire;

  assign out_open   = !out_valid_q || m_axis_tready;
  assign out_load   = out_open && (skid_valid_q || beat_fire);
  assign load_stamp = skid_valid_q ? skid_stamp_q : header.round.stamp;
  assign out_next   = skid_valid_q ? skid_q : beat_in;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid_q  <= 1'b0;
      skid_valid_q <= 1'b0;
    end else if (out_open) begin
      out_valid_q  <= skid_valid_q || beat_fire;
      skid_valid_q <= 1'b0;
    end else if (beat_fire) begin
      skid_valid_q <= 1'b1;
    end
  end

  // TLAST is a control output, so it leaves reset low even with TVALID low
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_last_q <= 1'b0;
    end else if (out_load) begin
      out_last_q <= out_next.last;
    end
  end

  always_ff @(posedge clk) begin
    if (out_load) begin
      out_data_q <= out_next.data;
      out_bank_q <= out_next.bank;
    end
    if (beat_fire && !out_open) begin
      skid_q       <= beat_in;
      skid_stamp_q <= header.round.stamp;
    end
  end

  // TVALID is gated with rst_n, so it is low from the first cycle of reset,
  // which cuts off a record. The path from rst_n to the port is one of three
  // that syn/constraint.sdc allows.
  assign m_axis_tvalid = out_valid_q && rst_n;
  assign m_axis_tdata  = out_data_q;
  assign m_axis_tlast  = out_last_q;
  assign out_fire      = m_axis_tvalid && m_axis_tready;

  // ===========================================================================
  // Retirement
  // ===========================================================================
  // The latency of the beat in the output register is kept as a count that
  // starts at now - stamp and steps with now, so status_if.latency leaves a
  // flop. This relies on now advancing by one every cycle.
  always_ff @(posedge clk) begin
    if (out_load) begin
      latency_q <= status_if.now - load_stamp + 1'b1;
    end else begin
      latency_q <= latency_q + 1'b1;
    end
  end

  assign arm_if.retire         = out_fire && out_last_q;
  assign arm_if.retire_bank    = out_bank_q;
  assign status_if.record_sent = out_fire && out_last_q;
  assign status_if.latency     = latency_q;

  // verilator lint_off UNUSEDSIGNAL
  logic unused_header;
  assign unused_header = ^{header.round.distance, header_count};
  // verilator lint_on UNUSEDSIGNAL

endmodule
