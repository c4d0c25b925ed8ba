// =============================================================================
// cq_sram_2p.sv  Two-port RAM wrapper with two-cycle read
// =============================================================================

module cq_sram_2p #(
    parameter int WORDS     = 64,
    parameter int WIDTH     = 64,
    parameter bit NEXT_READ = 1'b0
) (
    input  logic                     clk,
    input  logic                     next_read_enable,
    input  logic [$clog2(WORDS)-1:0] next_read_address,
    input  logic                     read_enable,
    input  logic [$clog2(WORDS)-1:0] read_address,
    output logic [        WIDTH-1:0] read_data,
    input  logic                     write_enable,
    input  logic [$clog2(WORDS)-1:0] write_address,
    input  logic [        WIDTH-1:0] write_data
);

  // A read and a write of the same address in one cycle return the old data.
  // With NEXT_READ the caller presents each read on next_read_* in the cycle
  // before it, which is what a RAM of several macro rows needs to enable the
  // addressed row only. Without it next_read_* must be tied to zero.

  // Simulation selects the macro branch with CQ_SRAM_MACROS
`ifdef SYNTHESIS
  `define CQ_SRAM_2P_MACROS
`endif
`ifdef CQ_SRAM_MACROS
  `define CQ_SRAM_2P_MACROS
`endif

`ifdef CQ_SRAM_2P_MACROS
  localparam bit UseMacros = cq_sram_pkg::use_macros(WORDS, WIDTH);
  localparam cq_sram_pkg::cq_sram_macro_e Macro = cq_sram_pkg::pick_macro(2, WORDS, WIDTH);
`else
  localparam bit UseMacros = 1'b0;
`endif

  if (!UseMacros) begin : g_array

    // =========================================================================
    // Behavioural model, also the flop array for small RAMs
    // =========================================================================

    logic [WIDTH-1:0] memory     [WORDS];
    logic [WIDTH-1:0] array_data;

    always_ff @(posedge clk) begin
      if (write_enable) begin
        memory[write_address] <= write_data;
      end
      if (read_enable) begin
        array_data <= memory[read_address];
      end
      read_data <= array_data;
    end

`ifdef VERILATOR
    // Random reset gives every word of the array one value. Each word starts
    // from its own here, so that a word read before it is written or swept
    // shows up. The guard is VERILATOR, because the formal builds read this
    // branch without SYNTHESIS and leave the contents to the solver.
    initial begin
      longint unsigned stream;
      if (WIDTH > cq_sim_pkg::START_WIDTH) $fatal(1, "%m: WIDTH above START_WIDTH");
      stream = cq_sim_pkg::start_stream($sformatf("%m"));
      for (int word = 0; word < WORDS; word++) begin
        memory[word] = WIDTH'(cq_sim_pkg::start_word(stream, word, WIDTH));
      end
    end
`endif

  end else begin : g_macros
`ifdef CQ_SRAM_2P_MACROS

    localparam int AddressWidth = $clog2(WORDS);
    localparam int MacroWords = cq_sram_pkg::macro_info(Macro).words;
    localparam int MacroWidth = cq_sram_pkg::macro_info(Macro).width;
    localparam int MacroAddressWidth = $clog2(MacroWords);
    localparam int Rows = cq_sram_pkg::ceil_div(WORDS, MacroWords);
    localparam int Columns = cq_sram_pkg::ceil_div(WIDTH, MacroWidth);
    localparam int RowWidth = (Rows > 1) ? $clog2(Rows) : 1;
    localparam int PaddedWidth = Columns * MacroWidth;

    // =========================================================================
    // Pending write
    // =========================================================================

    // The macros leave a read and a write of one address in the same cycle
    // undefined. Each write is therefore held for one cycle and written from
    // these flops, and a read that hits it takes the data from here instead.
    logic                    pending_valid;
    logic [AddressWidth-1:0] pending_address;
    logic [       WIDTH-1:0] pending_data;
    logic                    pending_hit;
    logic [        Rows-1:0] write_row_enable;
    logic [    RowWidth-1:0] write_row;

    if (Rows > 1) begin : g_write_row
      assign write_row = write_address[AddressWidth-1:MacroAddressWidth];
    end else begin : g_write_single_row
      assign write_row = '0;
    end

    // These flops follow write_enable every cycle, so they need no reset. The
    // row is decoded here so that each macro enable leaves a flop.
    always_ff @(posedge clk) begin
      pending_valid <= write_enable;
      for (int r = 0; r < Rows; r++) begin
        write_row_enable[r] <= write_enable && (write_row == RowWidth'(r));
      end
      if (write_enable) begin
        pending_address <= write_address;
        pending_data    <= write_data;
      end
    end

    assign pending_hit = pending_valid && (pending_address == read_address);

    // =========================================================================
    // Macro tiles
    // =========================================================================

    logic [MacroAddressWidth-1:0] write_macro_address;
    logic [MacroAddressWidth-1:0] read_macro_address;
    logic [         RowWidth-1:0] read_row;
    logic [      PaddedWidth-1:0] padded_write_data;
    logic [      PaddedWidth-1:0] macro_data          [Rows];

    assign write_macro_address = MacroAddressWidth'(pending_address);
    assign read_macro_address  = MacroAddressWidth'(read_address);
    assign padded_write_data   = PaddedWidth'(pending_data);

    if (Rows > 1) begin : g_row_select
      assign read_row = read_address[AddressWidth-1:MacroAddressWidth];
    end else begin : g_single_row
      assign read_row = '0;
    end

    // Read row enables
    logic [Rows-1:0] read_row_enable;

    if (Rows > 1) begin : g_read_rows
      logic [RowWidth-1:0] next_read_row;

      if (!NEXT_READ) begin : g_next_read_missing
        $fatal(1, "%m: %0d macro rows need the read one cycle ahead (NEXT_READ)", Rows);
      end

      assign next_read_row = next_read_address[AddressWidth-1:MacroAddressWidth];

      // Only the addressed row reads. Its enable is decoded a cycle ahead so
      // that B_MEN, like every other macro input, leaves a flop.
      always_ff @(posedge clk) begin
        for (int r = 0; r < Rows; r++) begin
          read_row_enable[r] <= next_read_enable && (next_read_row == RowWidth'(r));
        end
      end
    end else begin : g_read_single_row
      assign read_row_enable = read_enable;
    end

    // Port A writes and port B reads
    `define CQ_SRAM_2P_PORTS \
        .A_CLK (clk), \
        .A_MEN (write_row_enable[r]), \
        .A_WEN (1'b1), \
        .A_REN (1'b0), \
        .A_ADDR(write_macro_address), \
        .A_DIN (padded_write_data[c*MacroWidth+:MacroWidth]), \
        .A_DLY (1'b1), \
        .A_DOUT(), \
        .B_CLK (clk), \
        .B_MEN (read_row_enable[r]), \
        .B_WEN (1'b0), \
        .B_REN (1'b1), \
        .B_ADDR(read_macro_address), \
        .B_DIN ({MacroWidth{1'b0}}), \
        .B_DLY (1'b1), \
        .B_DOUT(macro_data[r][c*MacroWidth+:MacroWidth])

    `define CQ_SRAM_2P_TILE(MACRO_NAME) \
    MACRO_NAME u_macro ( \
        `CQ_SRAM_2P_PORTS \
    );

    `define CQ_SRAM_2P_BIST_TILE(MACRO_NAME) \
    MACRO_NAME u_macro ( \
        `CQ_SRAM_2P_PORTS, \
        .A_BM       ({MacroWidth{1'b1}}), \
        .A_BIST_CLK (1'b0), \
        .A_BIST_EN  (1'b0), \
        .A_BIST_MEN (1'b0), \
        .A_BIST_WEN (1'b0), \
        .A_BIST_REN (1'b0), \
        .A_BIST_ADDR({MacroAddressWidth{1'b0}}), \
        .A_BIST_DIN ({MacroWidth{1'b0}}), \
        .A_BIST_BM  ({MacroWidth{1'b0}}), \
        .B_BM       ({MacroWidth{1'b0}}), \
        .B_BIST_CLK (1'b0), \
        .B_BIST_EN  (1'b0), \
        .B_BIST_MEN (1'b0), \
        .B_BIST_WEN (1'b0), \
        .B_BIST_REN (1'b0), \
        .B_BIST_ADDR({MacroAddressWidth{1'b0}}), \
        .B_BIST_DIN ({MacroWidth{1'b0}}), \
        .B_BIST_BM  ({MacroWidth{1'b0}}) \
    );

    for (genvar r = 0; r < Rows; r++) begin : g_row
      for (genvar c = 0; c < Columns; c++) begin : g_column
        case (Macro)
          cq_sram_pkg::SRAM_2P_64X22: begin : g_tile
            `CQ_SRAM_2P_TILE(RM_IHPSG13_2P_64x22_c2)
          end
          cq_sram_pkg::SRAM_2P_64X32: begin : g_tile
            `CQ_SRAM_2P_TILE(RM_IHPSG13_2P_64x32_c2)
          end
          cq_sram_pkg::SRAM_2P_256X8: begin : g_tile
            `CQ_SRAM_2P_BIST_TILE(RM_IHPSG13_2P_256x8_c2_bm_bist)
          end
          cq_sram_pkg::SRAM_2P_256X16: begin : g_tile
            `CQ_SRAM_2P_BIST_TILE(RM_IHPSG13_2P_256x16_c2_bm_bist)
          end
          cq_sram_pkg::SRAM_2P_256X32: begin : g_tile
            `CQ_SRAM_2P_BIST_TILE(RM_IHPSG13_2P_256x32_c2_bm_bist)
          end
          cq_sram_pkg::SRAM_2P_512X8: begin : g_tile
            `CQ_SRAM_2P_BIST_TILE(RM_IHPSG13_2P_512x8_c2_bm_bist)
          end
          cq_sram_pkg::SRAM_2P_512X16: begin : g_tile
            `CQ_SRAM_2P_BIST_TILE(RM_IHPSG13_2P_512x16_c2_bm_bist)
          end
          cq_sram_pkg::SRAM_2P_512X32: begin : g_tile
            `CQ_SRAM_2P_BIST_TILE(RM_IHPSG13_2P_512x32_c2_bm_bist)
          end
          cq_sram_pkg::SRAM_2P_1024X16: begin : g_tile
            `CQ_SRAM_2P_BIST_TILE(RM_IHPSG13_2P_1024x16_c2_bm_bist)
          end
          cq_sram_pkg::SRAM_2P_1024X32: begin : g_tile
            `CQ_SRAM_2P_BIST_TILE(RM_IHPSG13_2P_1024x32_c2_bm_bist)
          end
        endcase

`ifndef SYNTHESIS
        // Watches the pins of the macro model itself
        cq_sram_2p_row_check u_row_check (
            .clk      (clk),
            .addressed(read_enable && (read_row == RowWidth'(r))),
            .b_men    (g_tile.u_macro.B_MEN),
            .b_ren    (g_tile.u_macro.B_REN)
        );
`endif
      end
    end

    `undef CQ_SRAM_2P_BIST_TILE
    `undef CQ_SRAM_2P_TILE
    `undef CQ_SRAM_2P_PORTS

    // =========================================================================
    // Output registers
    // =========================================================================

    logic [   RowWidth-1:0] last_read_row;
    logic [   RowWidth-1:0] output_row;
    logic                   bypass;
    logic                   output_bypass;
    logic [      WIDTH-1:0] bypass_data;
    logic [      WIDTH-1:0] output_bypass_data;
    logic [PaddedWidth-1:0] output_data        [Rows];

    // Each tile output has its own register to end the macro clock-to-output
    // path at a flop. Depth tiling adds a Rows-to-1 mux behind these registers.
    // A row that did not read holds its last word, which the mux never picks.
    always_ff @(posedge clk) begin
      if (read_enable) begin
        last_read_row <= read_row;
        bypass        <= pending_hit;
        bypass_data   <= pending_data;
      end
      output_row         <= last_read_row;
      output_bypass      <= bypass;
      output_bypass_data <= bypass_data;
      output_data        <= macro_data;
    end

    assign read_data = output_bypass ? output_bypass_data : WIDTH'(output_data[output_row]);

`endif
  end

`ifdef VERILATOR
  // ===========================================================================
  // Read ahead
  // ===========================================================================

  if (NEXT_READ) begin : g_next_read_check
    next_read_enable_kept :
    assert property (@(posedge clk) 1'b1 |=> read_enable == $past(next_read_enable))
    else $error("read enable differs from the one presented a cycle ahead");

    next_read_address_kept :
    assert property (@(posedge clk) next_read_enable |=> read_address == $past(next_read_address))
    else $error("read address differs from the one presented a cycle ahead");
  end else begin : g_next_read_tied
    next_read_tied :
    assert property (@(posedge clk) !next_read_enable && next_read_address == '0)
    else $error("next_read_* driven without NEXT_READ");
  end
`endif

  `undef CQ_SRAM_2P_MACROS

endmodule
