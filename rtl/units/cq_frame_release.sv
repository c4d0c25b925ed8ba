// =============================================================================
// cq_frame_release.sv  Peel pointers, release counts and buffer life cycle
// =============================================================================

module cq_frame_release
  import cq_pkg::*;
#(
    parameter int RELEASE_DELAY = 6,
    parameter int BUFFER_W      = 1,
    parameter int DECODE_W      = 2
) (
    input logic clk,
    input logic rst_n,

    // commit rounds
    input  logic                commit_fire,
    input  logic                commit_last,
    input  logic [ LAYER_W-1:0] commit_slot,
    output logic [BUFFER_W-1:0] fill_buffer,
    output logic                fill_open,

    // frames, X then Z
    input  logic [1:0][ LAYER_W-1:0] final_layers,
    input  logic [1:0]               done,
    output logic [1:0]               frame_open,
    output logic [1:0][BUFFER_W-1:0] peel_buffer,

    // record cursors
    input logic                fetch_wrap,
    input logic [BUFFER_W-1:0] fetch_buffer,
    input logic                head_wrap,
    input logic [BUFFER_W-1:0] head_buffer,
    input logic                beat_wrap,
    input logic [BUFFER_W-1:0] beat_buffer,
    input logic                drain_pop,
    input logic [BUFFER_W-1:0] drain_buffer,

    // buffer state
    output logic [FRAME_BUFFERS-1:0]              buffer_active,
    output logic [FRAME_BUFFERS-1:0]              buffer_filled,
    output logic [FRAME_BUFFERS-1:0]              buffer_complete,
    output logic [FRAME_BUFFERS-1:0]              buffer_fetched,
    output logic [FRAME_BUFFERS-1:0]              buffer_headed,
    output logic [FRAME_BUFFERS-1:0]              buffer_read,
    output logic [FRAME_BUFFERS-1:0][LAYER_W-1:0] buffer_count,
    output logic [FRAME_BUFFERS-1:0][LAYER_W-1:0] release_limit
);

  localparam int Frames = 2;

  // ===========================================================================
  // Decode numbers
  // ===========================================================================

  // Decodes are numbered as their commit rounds arrive, and decode n fills
  // buffer n mod FRAME_BUFFERS. fill_decode is the decode being filled or
  // the next one to begin.
  logic [     DECODE_W-1:0]               fill_decode;
  logic [       Frames-1:0][DECODE_W-1:0] peel_decode;
  logic [       Frames-1:0]               peel_filled;
  logic [       Frames-1:0]               closing;
  logic [FRAME_BUFFERS-1:0]               buffer_drained;
  logic [FRAME_BUFFERS-1:0]               buffer_free;
  logic [FRAME_BUFFERS-1:0]               commit_open;

  assign fill_buffer = fill_decode[BUFFER_W-1:0];
  assign fill_open   = buffer_active[fill_buffer] && !buffer_filled[fill_buffer];

  for (genvar b = 0; b < FRAME_BUFFERS; b++) begin : g_open
    assign commit_open[b] = commit_fire && !fill_open && (fill_buffer == BUFFER_W'(b));
  end

  // ===========================================================================
  // Release delay
  // ===========================================================================

  logic [RELEASE_DELAY-1:0][ Frames-1:0][LAYER_W-1:0] final_delay;
  logic [RELEASE_DELAY-1:0][ Frames-1:0]              done_delay;
  logic [       Frames-1:0][LAYER_W-1:0]              final_seen;
  logic [       Frames-1:0]                           done_seen;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      final_delay <= '0;
      done_delay  <= '0;
    end else begin
      final_delay <= {final_delay[RELEASE_DELAY-2:0], final_layers};
      done_delay  <= {done_delay[RELEASE_DELAY-2:0], done};
    end
  end

  assign final_seen = final_delay[RELEASE_DELAY-1];
  assign done_seen  = done_delay[RELEASE_DELAY-1];

  // ===========================================================================
  // Peel pointers
  // ===========================================================================

  // A frame takes toggles only for a decode whose commit rounds have all
  // arrived. From its done until the pointer moves, a toggle would belong
  // to the next decode, so it is held.
  for (genvar f = 0; f < Frames; f++) begin : g_pointer
    always_comb begin
      closing[f] = done[f];
      for (int k = 0; k < RELEASE_DELAY; k++) begin
        if (done_delay[k][f]) closing[f] = 1'b1;
      end
    end

    assign peel_buffer[f] = peel_decode[f][BUFFER_W-1:0];
    assign peel_filled[f] = peel_decode[f] != fill_decode;
    assign frame_open[f]  = peel_filled[f] && !closing[f];

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        peel_decode[f] <= '0;
      end else if (done_seen[f] && peel_filled[f]) begin
        peel_decode[f] <= peel_decode[f] + 1'b1;
      end
    end
  end

  // ===========================================================================
  // Release counts
  // ===========================================================================

  logic [       Frames-1:0][FRAME_BUFFERS-1:0][LAYER_W-1:0] frame_count;
  logic [       Frames-1:0][FRAME_BUFFERS-1:0]              frame_closed;
  logic [FRAME_BUFFERS-1:0][      LAYER_W-1:0]              count_both;

  // final_layers drops to zero after done, so the highest value is kept
  for (genvar f = 0; f < Frames; f++) begin : g_frame
    for (genvar b = 0; b < FRAME_BUFFERS; b++) begin : g_buffer
      always_ff @(posedge clk) begin
        if (!rst_n) begin
          frame_count[f][b]  <= '0;
          frame_closed[f][b] <= 1'b0;
        end else if (commit_open[b]) begin
          frame_count[f][b]  <= '0;
          frame_closed[f][b] <= 1'b0;
        end else if (peel_filled[f] && peel_buffer[f] == BUFFER_W'(b)) begin
          if (done_seen[f]) begin
            frame_count[f][b]  <= buffer_count[b];
            frame_closed[f][b] <= 1'b1;
          end else if (final_seen[f] > frame_count[f][b]) begin
            frame_count[f][b] <= final_seen[f];
          end
        end
      end
    end
  end

  for (genvar b = 0; b < FRAME_BUFFERS; b++) begin : g_limit
    assign count_both[b] = (frame_count[0][b] < frame_count[1][b]) ? frame_count[0][b] :
        frame_count[1][b];
    assign buffer_complete[b] = frame_closed[0][b] && frame_closed[1][b];

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        release_limit[b] <= '0;
      end else if (!buffer_active[b] || !buffer_filled[b]) begin
        release_limit[b] <= '0;
      end else begin
        release_limit[b] <= count_both[b];
      end
    end
  end

  // ===========================================================================
  // Buffer life cycle
  // ===========================================================================

  for (genvar b = 0; b < FRAME_BUFFERS; b++) begin : g_buffer
    assign buffer_free[b] = buffer_active[b] && buffer_complete[b] && buffer_headed[b] &&
        buffer_drained[b];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fill_decode    <= '0;
      buffer_active  <= '0;
      buffer_filled  <= '0;
      buffer_fetched <= '0;
      buffer_headed  <= '0;
      buffer_read    <= '0;
      buffer_drained <= '0;
      buffer_count   <= '0;
    end else begin
      for (int b = 0; b < FRAME_BUFFERS; b++) begin
        if (buffer_free[b]) buffer_active[b] <= 1'b0;
      end

      if (commit_fire) begin
        buffer_count[fill_buffer] <= commit_slot + 1'b1;
        if (!fill_open) begin
          buffer_active[fill_buffer]  <= 1'b1;
          buffer_filled[fill_buffer]  <= 1'b0;
          buffer_fetched[fill_buffer] <= 1'b0;
          buffer_headed[fill_buffer]  <= 1'b0;
          buffer_read[fill_buffer]    <= 1'b0;
          buffer_drained[fill_buffer] <= 1'b0;
        end
        if (commit_last) begin
          buffer_filled[fill_buffer] <= 1'b1;
          fill_decode                <= fill_decode + 1'b1;
        end
      end

      if (fetch_wrap) buffer_fetched[fetch_buffer] <= 1'b1;
      if (head_wrap) buffer_headed[head_buffer] <= 1'b1;
      if (beat_wrap) buffer_read[beat_buffer] <= 1'b1;
      if (drain_pop) buffer_drained[drain_buffer] <= 1'b1;
    end
  end

endmodule
