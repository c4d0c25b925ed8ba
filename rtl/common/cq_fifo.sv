// =============================================================================
// cq_fifo.sv  Synchronous FIFO with flop storage
// =============================================================================

module cq_fifo #(
    parameter int WIDTH = 8,
    parameter int DEPTH = 4
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       push_valid,
    output logic                       push_ready,
    input  logic [          WIDTH-1:0] push_data,
    output logic                       pop_valid,
    input  logic                       pop_ready,
    output logic [          WIDTH-1:0] pop_data,
    output logic [$clog2(DEPTH+1)-1:0] count
);

  localparam int IndexWidth = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int CountWidth = $clog2(DEPTH + 1);

  typedef logic [IndexWidth-1:0] index_t;

  localparam index_t LastIndex = index_t'(DEPTH - 1);

  logic   [WIDTH-1:0] storage     [DEPTH];
  index_t             write_index;
  index_t             read_index;
  logic               push_fire;
  logic               pop_fire;

  assign push_ready = (count != CountWidth'(DEPTH));
  assign pop_valid  = (count != '0);
  assign push_fire  = push_valid && push_ready;
  assign pop_fire   = pop_valid && pop_ready;
  assign pop_data   = storage[read_index];

  // Pointers and count
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_index <= '0;
      read_index  <= '0;
      count       <= '0;
    end else begin
      if (push_fire) begin
        write_index <= (write_index == LastIndex) ? '0 : write_index + 1'b1;
      end
      if (pop_fire) begin
        read_index <= (read_index == LastIndex) ? '0 : read_index + 1'b1;
      end
      if (push_fire && !pop_fire) begin
        count <= count + 1'b1;
      end else if (pop_fire && !push_fire) begin
        count <= count - 1'b1;
      end
    end
  end

  // Storage
  always_ff @(posedge clk) begin
    if (push_fire) begin
      storage[write_index] <= push_data;
    end
  end

`ifdef VERILATOR
  // Random start words, as in cq_sram_2p
  initial begin
    longint unsigned stream;
    stream = cq_sim_pkg::start_stream($sformatf("%m"));
    for (int entry = 0; entry < DEPTH; entry++) begin
      storage[entry] = WIDTH'(cq_sim_pkg::start_word(stream, entry, WIDTH));
    end
  end
`endif

endmodule
