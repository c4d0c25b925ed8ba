// =============================================================================
// sram_shapes_tb.sv  RAM wrapper testbench over every shape in use
// =============================================================================

module sram_shapes_tb;

  `include "sram_shapes.svh"

  // Two shapes beyond the design's own, so that the 256x16 and 512x16 macros
  // are tiled as well
  localparam int Extras = 2;
  localparam int ExtraWords[Extras] = '{256, 300};
  localparam int ExtraWidth[Extras] = '{48, 16};

  localparam int Cycles = 20000;
  localparam int ClockPeriod = 10;
  localparam int Benches = Shapes + Extras;

  logic               clk = 1'b0;
  logic [Benches-1:0] done;
  int                 errors     [Benches];

  always #(ClockPeriod / 2) clk = ~clk;

  // ===========================================================================
  // Benches
  // ===========================================================================

  for (genvar index = 0; index < Shapes; index++) begin : g_shape
    sram_2p_bench #(
        .WORDS (ShapeWords[index]),
        .WIDTH (ShapeWidth[index]),
        .CYCLES(Cycles)
    ) u_bench (
        .clk   (clk),
        .done  (done[index]),
        .errors(errors[index])
    );
  end

  for (genvar index = 0; index < Extras; index++) begin : g_extra
    sram_2p_bench #(
        .WORDS (ExtraWords[index]),
        .WIDTH (ExtraWidth[index]),
        .CYCLES(Cycles)
    ) u_bench (
        .clk   (clk),
        .done  (done[Shapes+index]),
        .errors(errors[Shapes+index])
    );
  end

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
