// =============================================================================
// sram_1p_bench.sv  Random traffic and checking for cq_sram_1p
// =============================================================================

module sram_1p_bench #(
    parameter int WORDS  = 64,
    parameter int WIDTH  = 64,
    parameter int CYCLES = 20000
) (
    input  logic clk,
    output logic done,
    output int   errors
);

  localparam int AddressWidth = $clog2(WORDS);
  localparam int ReadLatency = 2;
  localparam int PhaseCycles = 500;

  logic                    enable;
  logic                    write;
  logic [AddressWidth-1:0] address;
  logic [       WIDTH-1:0] write_data;
  logic [       WIDTH-1:0] read_data;

  cq_sram_1p #(
      .WORDS(WORDS),
      .WIDTH(WIDTH)
  ) u_dut (
      .clk       (clk),
      .enable    (enable),
      .write     (write),
      .address   (address),
      .write_data(write_data),
      .read_data (read_data)
  );

  // ===========================================================================
  // Stimulus helpers
  // ===========================================================================

  int enable_percent;
  int write_percent;
  int hot_base;

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH+31:0] word = '0;
    for (int offset = 0; offset < WIDTH; offset += 32) begin
      word = {word[WIDTH-1:0], $urandom()};
    end
    return word[WIDTH-1:0];
  endfunction

  // Half of the accesses fall in a window of four words, so that reads meet
  // recent writes at every distance
  function automatic logic [AddressWidth-1:0] random_address();
    if ($urandom_range(1, 0) == 0) begin
      return AddressWidth'((hot_base + $urandom_range(3, 0)) % WORDS);
    end
    return AddressWidth'($urandom_range(WORDS - 1, 0));
  endfunction

  // ===========================================================================
  // Reference model and checking
  // ===========================================================================

  logic [WIDTH-1:0] model       [      WORDS];
  bit               known       [      WORDS];
  bit               expect_valid[ReadLatency];
  logic [WIDTH-1:0] expect_data [ReadLatency];
  int               cycle;
  int               checked;

  initial begin
    done       = 1'b0;
    errors     = 0;
    checked    = 0;
    cycle      = 0;
    enable     = 1'b0;
    write      = 1'b0;
    address    = '0;
    write_data = '0;
    hot_base   = 0;
    for (int index = 0; index < WORDS; index++) begin
      known[index] = 1'b0;
    end
    for (int stage = 0; stage < ReadLatency; stage++) begin
      expect_valid[stage] = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (!done) begin
      if (expect_valid[ReadLatency-1]) begin
        checked++;
        if (read_data !== expect_data[ReadLatency-1]) begin
          errors++;
          $error("cq_sram_1p %0dx%0d cycle %0d: read %h, expected %h", WORDS, WIDTH, cycle,
                 read_data, expect_data[ReadLatency-1]);
        end
      end

      for (int stage = ReadLatency - 1; stage > 0; stage--) begin
        expect_valid[stage] = expect_valid[stage-1];
        expect_data[stage]  = expect_data[stage-1];
      end
      expect_valid[0] = enable && !write && known[address];
      expect_data[0]  = model[address];

      if (enable && write) begin
        model[address] = write_data;
        known[address] = 1'b1;
      end

      // Next request
      if (cycle % PhaseCycles == 0) begin
        enable_percent = $urandom_range(100, 20);
        write_percent  = $urandom_range(90, 10);
      end
      if (cycle % 64 == 0) begin
        hot_base = $urandom_range(WORDS - 1, 0);
      end
      if (cycle < CYCLES) begin
        enable     <= ($urandom_range(99, 0) < enable_percent);
        write      <= ($urandom_range(99, 0) < write_percent);
        address    <= random_address();
        write_data <= random_word();
      end else begin
        enable <= 1'b0;
      end

      cycle++;
      if (cycle == CYCLES + ReadLatency + 1) begin
        done <= 1'b1;
        $display("cq_sram_1p %0dx%0d: %0d reads checked, %0d errors", WORDS, WIDTH, checked,
                 errors);
      end
    end
  end

endmodule
