// =============================================================================
// cq_gate_reset_tb.sv  Control outputs known after reset from X
// =============================================================================

`timescale 1ns / 1ps

module cq_gate_reset_tb;

  localparam int BeatWidth = 64;
  localparam int UserWidth = 34;
  localparam time Period = 10ns;

  localparam logic [11:0] IdAddress = 12'h000;
  localparam logic [11:0] IrqEnableAddress = 12'h024;
  localparam logic [31:0] IdValue = 32'h4351_4543;
  localparam logic [31:0] AllErrors = 32'h0000_007f;
  localparam int ApbLimit = 16;

  logic                 clk = 1'b0;
  logic                 rst_n = 1'b0;
  logic                 s_axis_tvalid = 1'b0;
  logic                 s_axis_tready;
  logic [BeatWidth-1:0] s_axis_tdata = '0;
  logic                 s_axis_tlast = 1'b0;
  logic [UserWidth-1:0] s_axis_tuser = '0;
  logic                 m_axis_tvalid;
  logic                 m_axis_tready = 1'b1;
  logic [BeatWidth-1:0] m_axis_tdata;
  logic                 m_axis_tlast;
  logic                 psel = 1'b0;
  logic                 penable = 1'b0;
  logic                 pwrite = 1'b0;
  logic [         11:0] paddr = '0;
  logic [         31:0] pwdata = '0;
  logic [          3:0] pstrb = '0;
  logic [          2:0] pprot = '0;
  logic [         31:0] prdata;
  logic                 pready;
  logic                 pslverr;
  logic                 irq;

  int                   reset_edges = 1;
  int                   check_cycles = 3000;
  int                   errors = 0;
  int                   cycle = 0;
  bit                   reported             [6];

  always #(Period / 2) clk = ~clk;

  cq_top u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .s_axis_tdata (s_axis_tdata),
      .s_axis_tlast (s_axis_tlast),
      .s_axis_tuser (s_axis_tuser),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tlast (m_axis_tlast),
      .psel         (psel),
      .penable      (penable),
      .pwrite       (pwrite),
      .paddr        (paddr),
      .pwdata       (pwdata),
      .pstrb        (pstrb),
      .pprot        (pprot),
      .prdata       (prdata),
      .pready       (pready),
      .pslverr      (pslverr),
      .irq          (irq)
  );

  // ===========================================================================
  // Output checks
  // ===========================================================================

  // Each output is named once, at its first unknown cycle, and counted in
  // every cycle it stays unknown.
  task automatic check_known(int index, string name, logic value);
    if (value !== 1'b0 && value !== 1'b1) begin
      errors++;
      if (!reported[index]) begin
        reported[index] = 1'b1;
        $display("FAIL cycle %0d: %s is %b", cycle, name, value);
      end
    end
  endtask

  task automatic check_all_known();
    check_known(0, "s_axis_tready", s_axis_tready);
    check_known(1, "m_axis_tvalid", m_axis_tvalid);
    check_known(2, "m_axis_tlast", m_axis_tlast);
    check_known(3, "pready", pready);
    check_known(4, "pslverr", pslverr);
    check_known(5, "irq", irq);
  endtask

  task automatic check_low(string name, logic value);
    if (value !== 1'b0) begin
      errors++;
      $display("FAIL cycle %0d: %s is %b after a reset edge, expected 0", cycle, name, value);
    end
  endtask

  // Inputs change and outputs are sampled half a cycle after the edge
  task automatic next_cycle();
    @(posedge clk);
    @(negedge clk);
    cycle++;
    if (rst_n) begin
      check_all_known();
    end
  endtask

  // ===========================================================================
  // APB access
  // ===========================================================================

  task automatic apb_access(logic write, logic [11:0] address, logic [31:0] data,
                            output logic [31:0] read_data);
    int waited = 0;
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = address;
    pwdata  = data;
    pstrb   = write ? 4'hf : 4'h0;
    next_cycle();
    penable = 1'b1;
    while (pready !== 1'b1 && waited < ApbLimit) begin
      next_cycle();
      waited++;
    end
    if (pready !== 1'b1) begin
      errors++;
      $display("FAIL cycle %0d: no pready for address 0x%03h within %0d cycles", cycle, address,
               ApbLimit);
    end else if (pslverr !== 1'b0) begin
      errors++;
      $display("FAIL cycle %0d: pslverr is %b for address 0x%03h", cycle, pslverr, address);
    end
    read_data = prdata;
    next_cycle();
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'b0;
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================

  initial begin
    logic [31:0] data;

    void'($value$plusargs("reset_edges=%d", reset_edges));
    void'($value$plusargs("cycles=%d", check_cycles));
    $display("reset from X: %0d reset edges, %0d cycles checked after reset", reset_edges,
             check_cycles);

    // reset edges
    @(negedge clk);
    for (int edge_count = 0; edge_count < reset_edges; edge_count++) begin
      next_cycle();
      check_low("s_axis_tready", s_axis_tready);
      check_low("m_axis_tvalid", m_axis_tvalid);
      check_low("pready", pready);
      check_low("irq", irq);
    end
    rst_n = 1'b1;
    check_all_known();

    // first cycle after reset, with an APB transfer from its start
    apb_access(1'b0, IdAddress, '0, data);
    if (data !== IdValue) begin
      errors++;
      $display("FAIL cycle %0d: ID reads 0x%08h, expected 0x%08h", cycle, data, IdValue);
    end
    apb_access(1'b1, IrqEnableAddress, AllErrors, data);

    // idle cycles, memories initializing
    while (cycle < reset_edges + check_cycles) begin
      next_cycle();
    end

    if (errors == 0) begin
      $display("PASS gate_reset (%0d cycles after reset, every control output known)",
               check_cycles);
    end else begin
      $display("FAIL gate_reset (%0d unknown or wrong output samples)", errors);
    end
    $finish;
  end

endmodule
