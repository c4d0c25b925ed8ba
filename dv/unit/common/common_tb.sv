// =============================================================================
// common_tb.sv  Testbench top for the RAM wrapper and FIFO
// =============================================================================

module common_tb;

  localparam int Cycles = 20000;
  localparam int ClockPeriod = 10;
  localparam int Benches = 8;

  logic               clk = 1'b0;
  logic [Benches-1:0] done;
  int                 errors     [Benches];

  always #(ClockPeriod / 2) clk = ~clk;

  // ===========================================================================
  // Two-port RAMs
  // ===========================================================================

  // Flops, three 64x32 macros, one 512x32, two rows of 1024x16, and 2x2 tiles of 64x22
  sram_2p_bench #(
      .WORDS (100),
      .WIDTH (40),
      .CYCLES(Cycles)
  ) u_sram_2p_100x40 (
      .clk(clk),
      .done(done[0]),
      .errors(errors[0])
  );
  sram_2p_bench #(
      .WORDS (64),
      .WIDTH (96),
      .CYCLES(Cycles)
  ) u_sram_2p_64x96 (
      .clk(clk),
      .done(done[1]),
      .errors(errors[1])
  );
  sram_2p_bench #(
      .WORDS (300),
      .WIDTH (22),
      .CYCLES(Cycles)
  ) u_sram_2p_300x22 (
      .clk(clk),
      .done(done[2]),
      .errors(errors[2])
  );
  sram_2p_bench #(
      .WORDS (2000),
      .WIDTH (12),
      .CYCLES(Cycles)
  ) u_sram_2p_2000x12 (
      .clk(clk),
      .done(done[3]),
      .errors(errors[3])
  );
  sram_2p_bench #(
      .WORDS (128),
      .WIDTH (40),
      .CYCLES(Cycles)
  ) u_sram_2p_128x40 (
      .clk(clk),
      .done(done[4]),
      .errors(errors[4])
  );

  // ===========================================================================
  // FIFOs
  // ===========================================================================

  fifo_bench #(
      .WIDTH (8),
      .DEPTH (4),
      .CYCLES(Cycles)
  ) u_fifo_8x4 (
      .clk(clk),
      .done(done[5]),
      .errors(errors[5])
  );
  fifo_bench #(
      .WIDTH (13),
      .DEPTH (5),
      .CYCLES(Cycles)
  ) u_fifo_13x5 (
      .clk(clk),
      .done(done[6]),
      .errors(errors[6])
  );
  fifo_bench #(
      .WIDTH (1),
      .DEPTH (1),
      .CYCLES(Cycles)
  ) u_fifo_1x1 (
      .clk(clk),
      .done(done[7]),
      .errors(errors[7])
  );

  // ===========================================================================
  // Result
  // ===========================================================================

  initial begin
    int total;
    total = 0;
    wait (&done);
    for (int bench = 0; bench < Benches; bench++) begin
      total += errors[bench];
    end
    if (total != 0) begin
      $fatal(1, "FAIL: %0d errors", total);
    end
    $display("PASS");
    $finish;
  end

  initial begin
    #(ClockPeriod * (Cycles + 1000));
    $fatal(1, "FAIL: timeout");
  end

endmodule
