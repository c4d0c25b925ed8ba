// =============================================================================
// sram_2p_bench.sv  Random traffic and checking for cq_sram_2p
// =============================================================================

module sram_2p_bench #(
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

  // Macro rows as the wrapper builds them, for the row-crossing reads
  localparam bit UsesMacros = cq_sram_pkg::use_macros(WORDS, WIDTH);
  localparam cq_sram_pkg::cq_sram_macro_e Macro = cq_sram_pkg::pick_macro(2, WORDS, WIDTH);
  localparam int MacroWords = UsesMacros ? cq_sram_pkg::macro_info(Macro).words : WORDS;
  localparam int Rows = cq_sram_pkg::ceil_div(WORDS, MacroWords);
  localparam int Columns = cq_sram_pkg::ceil_div(WIDTH, cq_sram_pkg::macro_info(Macro).width);
`ifdef CQ_SRAM_MACROS
  localparam bit CountsReads = UsesMacros;
`else
  localparam bit CountsReads = 1'b0;
`endif

  // Requests are decided a cycle ahead, as NEXT_READ asks of a caller
  logic                    next_read_enable;
  logic [AddressWidth-1:0] next_read_address;
  logic                    next_write_enable;
  logic [AddressWidth-1:0] next_write_address;
  logic [       WIDTH-1:0] next_write_data;

  logic                    read_enable;
  logic [AddressWidth-1:0] read_address;
  logic [       WIDTH-1:0] read_data;
  logic                    write_enable;
  logic [AddressWidth-1:0] write_address;
  logic [       WIDTH-1:0] write_data;

  cq_sram_2p #(
      .WORDS    (WORDS),
      .WIDTH    (WIDTH),
      .NEXT_READ(1'b1)
  ) u_dut (
      .clk              (clk),
      .next_read_enable (next_read_enable),
      .next_read_address(next_read_address),
      .read_enable      (read_enable),
      .read_address     (read_address),
      .read_data        (read_data),
      .write_enable     (write_enable),
      .write_address    (write_address),
      .write_data       (write_data)
  );

  // ===========================================================================
  // Macro reads
  // ===========================================================================

  // Port B reads of every macro model, summed. A request must read exactly
  // the macros of one row.
  longint unsigned macro_reads;

`ifdef CQ_SRAM_MACROS
  if (CountsReads) begin : g_count
    longint unsigned tile_reads[Rows][Columns];

    for (genvar r = 0; r < Rows; r++) begin : g_row
      for (genvar c = 0; c < Columns; c++) begin : g_column
        assign tile_reads[r][c] = u_dut.g_macros.g_row[r].g_column[c].g_tile.u_macro.u_model.b_reads;
      end
    end

    always_comb begin
      macro_reads = 0;
      for (int r = 0; r < Rows; r++) begin
        for (int c = 0; c < Columns; c++) begin
          macro_reads += tile_reads[r][c];
        end
      end
    end
  end else begin : g_no_count
    assign macro_reads = 0;
  end
`else
  assign macro_reads = 0;
`endif

  // ===========================================================================
  // Stimulus helpers
  // ===========================================================================

  int read_percent;
  int write_percent;
  int collision_percent;
  int hot_base;
  bit stride_phase;
  int stride_choice;
  int stride;

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH+31:0] word = '0;
    for (int offset = 0; offset < WIDTH; offset += 32) begin
      word = {word[WIDTH-1:0], $urandom()};
    end
    return word[WIDTH-1:0];
  endfunction

  function automatic logic [AddressWidth-1:0] random_address();
    if ($urandom_range(1, 0) == 0) begin
      return AddressWidth'((hot_base + $urandom_range(3, 0)) % WORDS);
    end
    return AddressWidth'($urandom_range(WORDS - 1, 0));
  endfunction

  // ===========================================================================
  // Reference model and checking
  // ===========================================================================

  logic [       WIDTH-1:0] model              [      WORDS];
  bit                      known              [      WORDS];
  bit                      expect_valid       [ReadLatency];
  logic [       WIDTH-1:0] expect_data        [ReadLatency];
  int                      cycle;
  int                      checked;
  int                      collisions;
  int                      after_write;
  int                      row_crossings;
  longint unsigned         requests;
  longint unsigned         first_macro_reads;
  bit                      last_read_valid;
  int                      last_read_row;
  bit                      last_write_valid;
  logic [AddressWidth-1:0] last_write_address;

  initial begin
    done               = 1'b0;
    errors             = 0;
    checked            = 0;
    collisions         = 0;
    after_write        = 0;
    row_crossings      = 0;
    requests           = 0;
    first_macro_reads  = 0;
    last_read_valid    = 1'b0;
    last_read_row      = 0;
    last_write_valid   = 1'b0;
    last_write_address = '0;
    stride_phase       = 1'b0;
    stride             = 1;
    cycle              = 0;
    read_enable        = 1'b0;
    read_address       = '0;
    write_enable       = 1'b0;
    write_address      = '0;
    write_data         = '0;
    next_read_enable   = 1'b0;
    next_read_address  = '0;
    next_write_enable  = 1'b0;
    next_write_address = '0;
    next_write_data    = '0;
    hot_base           = 0;
    for (int index = 0; index < WORDS; index++) begin
      known[index] = 1'b0;
    end
    for (int stage = 0; stage < ReadLatency; stage++) begin
      expect_valid[stage] = 1'b0;
    end
  end

  always @(posedge clk) begin
    logic [AddressWidth-1:0] chosen_write_address;

    if (!done) begin
      if (expect_valid[ReadLatency-1]) begin
        checked++;
        if (read_data !== expect_data[ReadLatency-1]) begin
          errors++;
          $error("cq_sram_2p %0dx%0d cycle %0d: read %h, expected %h", WORDS, WIDTH, cycle,
                 read_data, expect_data[ReadLatency-1]);
        end
      end

      // The read samples the array before this cycle's write
      for (int stage = ReadLatency - 1; stage > 0; stage--) begin
        expect_valid[stage] = expect_valid[stage-1];
        expect_data[stage]  = expect_data[stage-1];
      end
      expect_valid[0] = read_enable && known[read_address];
      expect_data[0]  = model[read_address];
      if (read_enable && write_enable && read_address == write_address && known[read_address]) begin
        collisions++;
      end
      if (read_enable && last_write_valid && read_address == last_write_address) begin
        after_write++;
      end
      if (read_enable && last_read_valid && int'(read_address) / MacroWords != last_read_row) begin
        row_crossings++;
      end

      // No macro reads at the second edge, so the count taken there leaves
      // out the reads of the random row enables at the first
      if (cycle == 1) begin
        first_macro_reads = macro_reads;
      end
      if (read_enable) begin
        requests++;
      end
      last_read_valid    = read_enable;
      last_read_row      = int'(read_address) / MacroWords;
      last_write_valid   = write_enable;
      last_write_address = write_address;

      if (write_enable) begin
        model[write_address] = write_data;
        known[write_address] = 1'b1;
      end

      // Next requests
      if (cycle % PhaseCycles == 0) begin
        read_percent      = $urandom_range(100, 20);
        write_percent     = $urandom_range(100, 20);
        collision_percent = $urandom_range(50, 0);
        stride_phase      = ($urandom_range(3, 0) == 0);
        stride_choice     = $urandom_range(3, 0);
        case (stride_choice)
          0: stride = 1;
          1: stride = MacroWords - 1;
          2: stride = MacroWords;
          default: stride = MacroWords + 1;
        endcase
        if (stride_phase) begin
          read_percent = 100;
        end
      end
      if (cycle % 64 == 0) begin
        hot_base = $urandom_range(WORDS - 1, 0);
      end
      read_enable   <= next_read_enable;
      read_address  <= next_read_address;
      write_enable  <= next_write_enable;
      write_address <= next_write_address;
      write_data    <= next_write_data;
      if (cycle < CYCLES) begin
        chosen_write_address = random_address();
        next_write_enable  <= ($urandom_range(99, 0) < write_percent);
        next_write_address <= chosen_write_address;
        next_write_data    <= random_word();
        next_read_enable   <= ($urandom_range(99, 0) < read_percent);
        // Stride phases read back to back across macro rows
        if ($urandom_range(99, 0) < collision_percent) begin
          next_read_address <= chosen_write_address;
        end else if (stride_phase) begin
          next_read_address <= AddressWidth'((int'(next_read_address) + stride) % WORDS);
        end else begin
          next_read_address <= random_address();
        end
      end else begin
        next_read_enable  <= 1'b0;
        next_write_enable <= 1'b0;
      end

      cycle++;
      if (cycle == CYCLES + ReadLatency + 2) begin
        // A bench that never met a case it exists for fails
        if (collisions == 0 || after_write == 0 || (Rows > 1 && row_crossings == 0)) begin
          errors++;
          $error("cq_sram_2p %0dx%0d: a traffic case was never met", WORDS, WIDTH);
        end
        if (CountsReads && macro_reads - first_macro_reads != requests * longint'(Columns)) begin
          errors++;
          $error("cq_sram_2p %0dx%0d: %0d macro reads for %0d requests of %0d macros", WORDS,
                 WIDTH, macro_reads - first_macro_reads, requests, Columns);
        end
        done <= 1'b1;
        $display("cq_sram_2p %0dx%0d (%0s, %0d rows): %0d reads checked, %0d errors", WORDS, WIDTH,
                 UsesMacros ? "macros" : "flops", Rows, checked, errors);
        if (CountsReads) begin
          $display("cq_sram_2p %0dx%0d: %0d macro reads for %0d requests", WORDS, WIDTH,
                   macro_reads - first_macro_reads, requests);
        end
        $display(
            "cq_sram_2p %0dx%0d: %0d reads beside a write of the same address, %0d just after one, %0d back to back across rows",
            WORDS, WIDTH, collisions, after_write, row_crossings);
      end
    end
  end

endmodule
