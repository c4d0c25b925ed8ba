// =============================================================================
// sram_model_tb.sv  Directed checks of the SRAM macro models
// =============================================================================

// A gate-level testbench normally has a timescale and the netlist and models
// none, so one Icarus run compiles this file with one.
`ifdef CQ_SRAM_MODEL_TIMESCALE
`timescale 1ns / 1ps
`endif

module sram_model_tb;

  localparam int Words = 256;
  localparam int Width = 8;
  localparam int AddressWidth = $clog2(Words);

  logic                    clk = 1'b0;
  logic                    a_men;
  logic                    a_wen;
  logic                    a_ren;
  logic [AddressWidth-1:0] a_addr;
  logic [       Width-1:0] a_din;
  logic [       Width-1:0] a_bm;
  logic [       Width-1:0] a_dout;
  logic                    b_men;
  logic                    b_ren;
  logic [AddressWidth-1:0] b_addr;
  logic [       Width-1:0] b_dout;
  logic [            21:0] small_dout;
  int                      errors = 0;

  always #5 clk = ~clk;

  RM_IHPSG13_2P_256x8_c2_bm_bist u_macro (
      .A_CLK      (clk),
      .A_MEN      (a_men),
      .A_WEN      (a_wen),
      .A_REN      (a_ren),
      .A_ADDR     (a_addr),
      .A_DIN      (a_din),
      .A_DLY      (1'b1),
      .A_DOUT     (a_dout),
      .A_BM       (a_bm),
      .A_BIST_CLK (1'b0),
      .A_BIST_EN  (1'b0),
      .A_BIST_MEN (1'b0),
      .A_BIST_WEN (1'b0),
      .A_BIST_REN (1'b0),
      .A_BIST_ADDR(8'h00),
      .A_BIST_DIN (8'h00),
      .A_BIST_BM  (8'h00),
      .B_CLK      (clk),
      .B_MEN      (b_men),
      .B_WEN      (1'b0),
      .B_REN      (b_ren),
      .B_ADDR     (b_addr),
      .B_DIN      (8'h00),
      .B_DLY      (1'b1),
      .B_DOUT     (b_dout),
      .B_BM       (8'h00),
      .B_BIST_CLK (1'b0),
      .B_BIST_EN  (1'b0),
      .B_BIST_MEN (1'b0),
      .B_BIST_WEN (1'b0),
      .B_BIST_REN (1'b0),
      .B_BIST_ADDR(8'h00),
      .B_BIST_DIN (8'h00),
      .B_BIST_BM  (8'h00)
  );

  // The macro without masks, on the same pins as the wrapper drives it
  RM_IHPSG13_2P_64x22_c2 u_small (
      .A_CLK (clk),
      .A_MEN (a_men),
      .A_WEN (a_wen),
      .A_REN (1'b0),
      .A_ADDR(a_addr[5:0]),
      .A_DIN ({14'h0, a_din}),
      .A_DLY (1'b1),
      .A_DOUT(),
      .B_CLK (clk),
      .B_MEN (b_men),
      .B_WEN (1'b0),
      .B_REN (b_ren),
      .B_ADDR(b_addr[5:0]),
      .B_DIN (22'h0),
      .B_DLY (1'b1),
      .B_DOUT(small_dout)
  );

  // ===========================================================================
  // Helpers
  // ===========================================================================

  task automatic idle();
    a_men = 1'b0;
    a_wen = 1'b0;
    a_ren = 1'b0;
    b_men = 1'b0;
    b_ren = 1'b0;
  endtask

  task automatic cycle();
    @(posedge clk);
    #1;
  endtask

  task automatic write(logic [AddressWidth-1:0] address, logic [Width-1:0] data,
                       logic [Width-1:0] mask);
    a_men  = 1'b1;
    a_wen  = 1'b1;
    a_addr = address;
    a_din  = data;
    a_bm   = mask;
  endtask

  task automatic read(logic [AddressWidth-1:0] address);
    b_men  = 1'b1;
    b_ren  = 1'b1;
    b_addr = address;
  endtask

  task automatic expect_data(string what, logic [Width-1:0] observed, logic [Width-1:0] expected);
    if (observed !== expected) begin
      errors++;
      $display("ERROR %s: read %h, expected %h", what, observed, expected);
    end
  endtask

  // ===========================================================================
  // Checks
  // ===========================================================================

  initial begin
    logic [Width-1:0] collided;
    logic [Width-1:0] previous;
    longint unsigned  reads;

    idle();
    a_addr = '0;
    a_din  = '0;
    a_bm   = '1;
    b_addr = '0;
    cycle();

    // Write, then read on the other port
    write(8'h12, 8'h5a, 8'hff);
    cycle();
    write(8'h13, 8'hc3, 8'hff);
    cycle();
    idle();
    read(8'h12);
    cycle();
    expect_data("read after write", b_dout, 8'h5a);
    expect_data("64x22 read after write", small_dout[7:0], 8'h5a);
    read(8'h13);
    cycle();
    expect_data("second word", b_dout, 8'hc3);

    // The output holds while no read is made
    idle();
    cycle();
    cycle();
    expect_data("held output", b_dout, 8'hc3);

    // A port reads only with MEN and REN both high, and a port that does not
    // read holds its output
    reads = u_macro.u_model.b_reads;
    b_ren  = 1'b1;
    b_addr = 8'h12;
    cycle();
    idle();
    b_men = 1'b1;
    cycle();
    idle();
    expect_data("output without a read", b_dout, 8'hc3);
    if (u_macro.u_model.b_reads != reads) begin
      errors++;
      $display("ERROR %0d reads counted without MEN and REN", u_macro.u_model.b_reads - reads);
    end
    read(8'h12);
    cycle();
    idle();
    if (u_macro.u_model.b_reads != reads + 1) begin
      errors++;
      $display("ERROR %0d reads counted for one", u_macro.u_model.b_reads - reads);
    end

    // Bit mask
    write(8'h12, 8'h0f, 8'h3c);
    cycle();
    idle();
    read(8'h12);
    cycle();
    expect_data("masked write", b_dout, 8'h4e);

    // Write-through on port A
    write(8'h20, 8'h77, 8'hff);
    a_ren = 1'b1;
    cycle();
    idle();
    expect_data("write-through", a_dout, 8'h77);

    // A read beside a write of the same address is undefined, and the write
    // still lands
    write(8'h13, 8'h99, 8'hff);
    read(8'h13);
    cycle();
    idle();
    collided = b_dout;
`ifdef VERILATOR
    $display("collision read %h", collided);
`else
    expect_data("collision read", collided, 8'hxx);
`endif
    read(8'h13);
    cycle();
    expect_data("word after collision", b_dout, 8'h99);

    // A read beside a write of another address is not disturbed
    write(8'h40, 8'h11, 8'hff);
    read(8'h12);
    cycle();
    expect_data("read beside another write", b_dout, 8'h4e);

    // In Verilator the undefined read must not repeat the same value
`ifdef VERILATOR
    previous = collided;
    collided = 8'h00;
    for (int attempt = 0; attempt < 8 && collided == previous; attempt++) begin
      write(8'h13, 8'h99, 8'hff);
      read(8'h13);
      cycle();
      collided = b_dout;
    end
    if (collided == previous) begin
      errors++;
      $display("ERROR collision read gives one value %h every time", collided);
    end
`else
    previous = 8'h00;
`endif

    idle();
    cycle();
    if (errors == 0) begin
      $display("PASS sram_model_tb");
    end else begin
      $display("FAIL sram_model_tb: %0d errors", errors);
    end
    $finish;
  end

endmodule
