// =============================================================================
// cq_grow_queue.sv  RAM-backed FIFO with prefetch buffer
// =============================================================================

module cq_grow_queue #(
    parameter int WIDTH = 8,
    parameter int DEPTH = 64
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       clear,
    input  logic                       push_valid,
    output logic                       push_ready,
    input  logic [          WIDTH-1:0] push_data,
    output logic                       pop_valid,
    input  logic                       pop_ready,
    output logic [          WIDTH-1:0] pop_data,
    output logic [$clog2(DEPTH+1)-1:0] count
);

  localparam int AddressWidth = $clog2(DEPTH);
  localparam int CountWidth = $clog2(DEPTH + 1);

  // Three reads can be in flight, so five entries keep one pop per cycle
  localparam int BufferDepth = 5;
  localparam int BufferCountWidth = $clog2(BufferDepth + 1);
  localparam int FlightWidth = 2;

  typedef logic [AddressWidth-1:0] address_t;
  typedef logic [CountWidth-1:0] count_t;

  localparam address_t LastAddress = address_t'(DEPTH - 1);

  logic                            push_fire;
  logic                            pop_fire;

  logic                            write_valid_q;
  address_t                        write_address_q;
  logic     [           WIDTH-1:0] write_data_q;
  address_t                        write_pointer;

  count_t                          stored;
  address_t                        read_pointer;
  logic                            read_issue;
  logic                            read_valid_next;
  logic                            read_valid_q;
  address_t                        read_address_q;
  logic                            read_stage1_q;
  logic                            read_stage2_q;
  logic     [           WIDTH-1:0] read_data;

  logic     [     FlightWidth-1:0] in_flight;
  logic     [BufferCountWidth-1:0] buffer_count;

  // Credits keep the prefetch buffer from filling, so its push_ready is only
  // watched by the checker.
  /* verilator lint_off UNUSEDSIGNAL */
  logic                            buffer_push_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  logic                            live_n;

  // A clear empties the queue in one cycle and drops the reads in flight
  assign live_n     = rst_n && !clear;

  assign push_ready = (count != count_t'(DEPTH));
  assign push_fire  = push_valid && push_ready;
  assign pop_fire   = pop_valid && pop_ready;

  // ===========================================================================
  // Write side
  // ===========================================================================

  // The RAM is written one cycle after the push, from flops
  always_ff @(posedge clk) begin
    if (!live_n) begin
      write_valid_q <= 1'b0;
      write_pointer <= '0;
    end else begin
      write_valid_q <= push_fire;
      if (push_fire) begin
        write_pointer <= (write_pointer == LastAddress) ? '0 : write_pointer + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (push_fire) begin
      write_address_q <= write_pointer;
      write_data_q    <= push_data;
    end
  end

  // ===========================================================================
  // Read side
  // ===========================================================================

  assign in_flight = FlightWidth'(read_valid_q) + FlightWidth'(read_stage1_q)
      + FlightWidth'(read_stage2_q);

  // A push counted in stored is written before the read that it allows
  assign read_issue = (stored != '0)
      && ((BufferCountWidth + 1)'(buffer_count) + (BufferCountWidth + 1)'(in_flight)
          < (BufferCountWidth + 1)'(BufferDepth));

  always_ff @(posedge clk) begin
    if (!live_n) begin
      stored        <= '0;
      read_pointer  <= '0;
      read_stage1_q <= 1'b0;
      read_stage2_q <= 1'b0;
    end else begin
      if (push_fire && !read_issue) begin
        stored <= stored + 1'b1;
      end else if (read_issue && !push_fire) begin
        stored <= stored - 1'b1;
      end
      if (read_issue) begin
        read_pointer <= (read_pointer == LastAddress) ? '0 : read_pointer + 1'b1;
      end
      read_stage1_q <= read_valid_q;
      read_stage2_q <= read_stage1_q;
    end
  end

  // The reset is part of the read that the RAM takes a cycle ahead
  assign read_valid_next = live_n && read_issue;

  always_ff @(posedge clk) begin
    read_valid_q <= read_valid_next;
    if (read_issue) begin
      read_address_q <= read_pointer;
    end
  end

  cq_sram_2p #(
      .WORDS    (DEPTH),
      .WIDTH    (WIDTH),
      .NEXT_READ(1'b1)
  ) u_storage (
      .clk              (clk),
      .next_read_enable (read_valid_next),
      .next_read_address(read_pointer),
      .read_enable      (read_valid_q),
      .read_address     (read_address_q),
      .read_data        (read_data),
      .write_enable     (write_valid_q),
      .write_address    (write_address_q),
      .write_data       (write_data_q)
  );

  // ===========================================================================
  // Prefetch buffer
  // ===========================================================================

  cq_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(BufferDepth)
  ) u_buffer (
      .clk       (clk),
      .rst_n     (live_n),
      .push_valid(read_stage2_q),
      .push_ready(buffer_push_ready),
      .push_data (read_data),
      .pop_valid (pop_valid),
      .pop_ready (pop_ready),
      .pop_data  (pop_data),
      .count     (buffer_count)
  );

  // ===========================================================================
  // Occupancy
  // ===========================================================================

  always_ff @(posedge clk) begin
    if (!live_n) begin
      count <= '0;
    end else if (push_fire && !pop_fire) begin
      count <= count + 1'b1;
    end else if (pop_fire && !push_fire) begin
      count <= count - 1'b1;
    end
  end

endmodule
