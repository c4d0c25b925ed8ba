// =============================================================================
// cq_sram_2p_macro_model.sv  Two-port SRAM macro behaviour for simulation
// =============================================================================

/* verilator lint_off MULTIDRIVEN */
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off BLKSEQ */
module cq_sram_2p_macro_model #(
    parameter int WORDS = 256,
    parameter int WIDTH = 8
) (
    input  logic                     a_clk,
    input  logic                     a_men,
    input  logic                     a_wen,
    input  logic                     a_ren,
    input  logic [$clog2(WORDS)-1:0] a_addr,
    input  logic [        WIDTH-1:0] a_din,
    input  logic [        WIDTH-1:0] a_bm,
    input  logic                     a_dly,
    output logic [        WIDTH-1:0] a_dout,
    input  logic                     a_bist_en,
    input  logic                     a_bist_clk,
    input  logic                     a_bist_men,
    input  logic                     a_bist_wen,
    input  logic                     a_bist_ren,
    input  logic [$clog2(WORDS)-1:0] a_bist_addr,
    input  logic [        WIDTH-1:0] a_bist_din,
    input  logic [        WIDTH-1:0] a_bist_bm,
    input  logic                     b_clk,
    input  logic                     b_men,
    input  logic                     b_wen,
    input  logic                     b_ren,
    input  logic [$clog2(WORDS)-1:0] b_addr,
    input  logic [        WIDTH-1:0] b_din,
    input  logic [        WIDTH-1:0] b_bm,
    input  logic                     b_dly,
    output logic [        WIDTH-1:0] b_dout,
    input  logic                     b_bist_en,
    input  logic                     b_bist_clk,
    input  logic                     b_bist_men,
    input  logic                     b_bist_wen,
    input  logic                     b_bist_ren,
    input  logic [$clog2(WORDS)-1:0] b_bist_addr,
    input  logic [        WIDTH-1:0] b_bist_din,
    input  logic [        WIDTH-1:0] b_bist_bm
);

  localparam int AddressWidth = $clog2(WORDS);

  logic [WIDTH-1:0] memory[WORDS];

  // ===========================================================================
  // Undefined values
  // ===========================================================================

  // An undefined word is a fresh random one under Verilator, which has no X.
  // Icarus gets X, which a gate-level run then carries to the outputs.
  function automatic logic [WIDTH-1:0] undefined_word();
`ifdef VERILATOR
    logic [WIDTH+31:0] word = '0;
    for (int offset = 0; offset < WIDTH; offset += 32) begin
      word = {word[WIDTH-1:0], 32'($urandom())};
    end
    return word[WIDTH-1:0];
`else
    return {WIDTH{1'bx}};
`endif
  endfunction

  function automatic bit unknown_address(logic [AddressWidth-1:0] address);
`ifdef VERILATOR
    return 1'b0;
`else
    return ^address === 1'bx;
`endif
  endfunction

  // ===========================================================================
  // BIST multiplexers
  // ===========================================================================

  logic                    a_clock;
  logic                    a_memory_enable;
  logic                    a_write;
  logic                    a_read;
  logic [AddressWidth-1:0] a_address;
  logic [       WIDTH-1:0] a_data;
  logic [       WIDTH-1:0] a_mask;
  logic                    b_clock;
  logic                    b_memory_enable;
  logic                    b_write;
  logic                    b_read;
  logic [AddressWidth-1:0] b_address;
  logic [       WIDTH-1:0] b_data;
  logic [       WIDTH-1:0] b_mask;

  assign a_clock         = a_bist_en ? a_bist_clk : a_clk;
  assign a_memory_enable = a_bist_en ? a_bist_men : a_men;
  assign a_write         = a_memory_enable & (a_bist_en ? a_bist_wen : a_wen);
  assign a_read          = a_memory_enable & (a_bist_en ? a_bist_ren : a_ren);
  assign a_address       = a_bist_en ? a_bist_addr : a_addr;
  assign a_data          = a_bist_en ? a_bist_din : a_din;
  assign a_mask          = a_bist_en ? a_bist_bm : a_bm;

  assign b_clock         = b_bist_en ? b_bist_clk : b_clk;
  assign b_memory_enable = b_bist_en ? b_bist_men : b_men;
  assign b_write         = b_memory_enable & (b_bist_en ? b_bist_wen : b_wen);
  assign b_read          = b_memory_enable & (b_bist_en ? b_bist_ren : b_ren);
  assign b_address       = b_bist_en ? b_bist_addr : b_addr;
  assign b_data          = b_bist_en ? b_bist_din : b_din;
  assign b_mask          = b_bist_en ? b_bist_bm : b_bm;

  // ===========================================================================
  // Ports
  // ===========================================================================

  // Each port records what it did at its edge. The port that runs second in a
  // time step sees both records and spoils whatever collided, because the
  // macro has no conflict handling and the order of the two blocks is free.
  // The time is kept as a real, because a model compiled without a timescale
  // beside a testbench with one sees every edge at integer time 0.
  realtime                    a_time;
  logic                       a_did_write;
  logic                       a_did_read;
  logic    [AddressWidth-1:0] a_did_address;
  realtime                    b_time;
  logic                       b_did_write;
  logic                       b_did_read;
  logic    [AddressWidth-1:0] b_did_address;

  // Reads per port, for testbenches that count the macro reads of a request
  longint unsigned            a_reads;
  longint unsigned            b_reads;

  initial begin
    a_time  = -1;
    b_time  = -1;
    a_reads = 0;
    b_reads = 0;
  end

  task automatic write_word(logic enable, logic [AddressWidth-1:0] address, logic [WIDTH-1:0] data,
                            logic [WIDTH-1:0] mask);
    if (enable !== 1'b0 && unknown_address(address)) begin
      for (int word = 0; word < WORDS; word++) begin
        memory[word] <= undefined_word();
      end
    end else if (enable === 1'b1) begin
      memory[address] <= (memory[address] & ~mask) | (data & mask);
    end else if (enable !== 1'b0) begin
      memory[address] <= undefined_word();
    end
  endtask

  task automatic spoil_collisions();
    if (a_did_address == b_did_address) begin
      if (a_did_write && b_did_write) begin
        memory[a_did_address] <= undefined_word();
      end
      if (a_did_write && b_did_read) begin
        b_dout <= undefined_word();
      end
      if (b_did_write && a_did_read) begin
        a_dout <= undefined_word();
      end
    end
  endtask

  always @(posedge a_clock) begin
    if (a_memory_enable === 1'b1 && a_dly !== 1'b1) begin
      $error("%m: A_DLY must be tied to 1");
    end
    a_time        = $realtime;
    a_did_write   = a_write;
    a_did_read    = a_read;
    a_did_address = a_address;
    write_word(a_write, a_address, a_data, a_mask);
    if (a_read === 1'b1) begin
      a_reads++;
    end
    if (a_read === 1'b1 && a_write === 1'b1) begin
      a_dout <= (memory[a_address] & ~a_mask) | (a_data & a_mask);
    end else if (a_read === 1'b1 && a_write === 1'b0) begin
      a_dout <= memory[a_address];
    end else if (a_read !== 1'b0) begin
      a_dout <= undefined_word();
    end
    if (b_time == a_time) begin
      spoil_collisions();
    end
  end

  always @(posedge b_clock) begin
    if (b_memory_enable === 1'b1 && b_dly !== 1'b1) begin
      $error("%m: B_DLY must be tied to 1");
    end
    b_time        = $realtime;
    b_did_write   = b_write;
    b_did_read    = b_read;
    b_did_address = b_address;
    write_word(b_write, b_address, b_data, b_mask);
    if (b_read === 1'b1) begin
      b_reads++;
    end
    if (b_read === 1'b1 && b_write === 1'b1) begin
      b_dout <= (memory[b_address] & ~b_mask) | (b_data & b_mask);
    end else if (b_read === 1'b1 && b_write === 1'b0) begin
      b_dout <= memory[b_address];
    end else if (b_read !== 1'b0) begin
      b_dout <= undefined_word();
    end
    if (a_time == b_time) begin
      spoil_collisions();
    end
  end

endmodule
/* verilator lint_on BLKSEQ */
/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on MULTIDRIVEN */
