// =============================================================================
// cq_sram_1p.sv  Single-port RAM wrapper with two-cycle read
// =============================================================================

module cq_sram_1p #(
    parameter int WORDS = 64,
    parameter int WIDTH = 64
) (
    input  logic                     clk,
    input  logic                     enable,
    input  logic                     write,
    input  logic [$clog2(WORDS)-1:0] address,
    input  logic [        WIDTH-1:0] write_data,
    output logic [        WIDTH-1:0] read_data
);

`ifdef SYNTHESIS
  localparam bit UseMacros = cq_sram_pkg::use_macros(WORDS, WIDTH);
  localparam cq_sram_pkg::cq_sram_macro_e Macro = cq_sram_pkg::pick_macro(1, WORDS, WIDTH);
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
      if (enable && write) begin
        memory[address] <= write_data;
      end
      if (enable && !write) begin
        array_data <= memory[address];
      end
      read_data <= array_data;
    end

  end else begin : g_macros
`ifdef SYNTHESIS

    localparam int AddressWidth = $clog2(WORDS);
    localparam int MacroWords = cq_sram_pkg::macro_info(Macro).words;
    localparam int MacroWidth = cq_sram_pkg::macro_info(Macro).width;
    localparam int MacroAddressWidth = $clog2(MacroWords);
    localparam int Rows = cq_sram_pkg::ceil_div(WORDS, MacroWords);
    localparam int Columns = cq_sram_pkg::ceil_div(WIDTH, MacroWidth);
    localparam int RowWidth = (Rows > 1) ? $clog2(Rows) : 1;
    localparam int PaddedWidth = Columns * MacroWidth;

    // =========================================================================
    // Macro tiles
    // =========================================================================

    logic [MacroAddressWidth-1:0] macro_address;
    logic [         RowWidth-1:0] row;
    logic [         RowWidth-1:0] read_row;
    logic [         RowWidth-1:0] output_row;
    logic [             Rows-1:0] row_enable;
    logic [      PaddedWidth-1:0] padded_write_data;
    logic [      PaddedWidth-1:0] macro_data        [Rows];
    logic [      PaddedWidth-1:0] output_data       [Rows];

    assign macro_address     = MacroAddressWidth'(address);
    assign padded_write_data = PaddedWidth'(write_data);

    if (Rows > 1) begin : g_row_select
      assign row = address[AddressWidth-1:MacroAddressWidth];
    end else begin : g_single_row
      assign row = '0;
    end

    `define CQ_SRAM_1P_TILE(MACRO_NAME) \
    MACRO_NAME u_macro ( \
        .A_CLK      (clk), \
        .A_MEN      (row_enable[r]), \
        .A_WEN      (write), \
        .A_REN      (!write), \
        .A_ADDR     (macro_address), \
        .A_DIN      (padded_write_data[c*MacroWidth+:MacroWidth]), \
        .A_DLY      (1'b1), \
        .A_DOUT     (macro_data[r][c*MacroWidth+:MacroWidth]), \
        .A_BM       ({MacroWidth{1'b1}}), \
        .A_BIST_CLK (1'b0), \
        .A_BIST_EN  (1'b0), \
        .A_BIST_MEN (1'b0), \
        .A_BIST_WEN (1'b0), \
        .A_BIST_REN (1'b0), \
        .A_BIST_ADDR({MacroAddressWidth{1'b0}}), \
        .A_BIST_DIN ({MacroWidth{1'b0}}), \
        .A_BIST_BM  ({MacroWidth{1'b0}}) \
    );

    for (genvar r = 0; r < Rows; r++) begin : g_row
      assign row_enable[r] = enable && (row == RowWidth'(r));

      for (genvar c = 0; c < Columns; c++) begin : g_column
        case (Macro)
          cq_sram_pkg::SRAM_1P_64X64: begin : g_tile
            `CQ_SRAM_1P_TILE(RM_IHPSG13_1P_64x64_c2_bm_bist)
          end
          cq_sram_pkg::SRAM_1P_256X8: begin : g_tile
            `CQ_SRAM_1P_TILE(RM_IHPSG13_1P_256x8_c3_bm_bist)
          end
          cq_sram_pkg::SRAM_1P_256X16: begin : g_tile
            `CQ_SRAM_1P_TILE(RM_IHPSG13_1P_256x16_c2_bm_bist)
          end
          cq_sram_pkg::SRAM_1P_256X32: begin : g_tile
            `CQ_SRAM_1P_TILE(RM_IHPSG13_1P_256x32_c2_bm_bist)
          end
          cq_sram_pkg::SRAM_1P_256X48: begin : g_tile
            `CQ_SRAM_1P_TILE(RM_IHPSG13_1P_256x48_c2_bm_bist)
          end
          cq_sram_pkg::SRAM_1P_256X64: begin : g_tile
            `CQ_SRAM_1P_TILE(RM_IHPSG13_1P_256x64_c2_bm_bist)
          end
          cq_sram_pkg::SRAM_1P_512X8: begin : g_tile
            `CQ_SRAM_1P_TILE(RM_IHPSG13_1P_512x8_c3_bm_bist)
          end
          cq_sram_pkg::SRAM_1P_512X16: begin : g_tile
            `CQ_SRAM_1P_TILE(RM_IHPSG13_1P_512x16_c2_bm_bist)
          end
          cq_sram_pkg::SRAM_1P_512X32: begin : g_tile
            `CQ_SRAM_1P_TILE(RM_IHPSG13_1P_512x32_c2_bm_bist)
          end
          cq_sram_pkg::SRAM_1P_512X64: begin : g_tile
            `CQ_SRAM_1P_TILE(RM_IHPSG13_1P_512x64_c2_bm_bist)
          end
          cq_sram_pkg::SRAM_1P_1024X8: begin : g_tile
            `CQ_SRAM_1P_TILE(RM_IHPSG13_1P_1024x8_c2_bm_bist)
          end
          cq_sram_pkg::SRAM_1P_1024X16: begin : g_tile
            `CQ_SRAM_1P_TILE(RM_IHPSG13_1P_1024x16_c2_bm_bist)
          end
          cq_sram_pkg::SRAM_1P_1024X32: begin : g_tile
            `CQ_SRAM_1P_TILE(RM_IHPSG13_1P_1024x32_c2_bm_bist)
          end
          cq_sram_pkg::SRAM_1P_1024X64: begin : g_tile
            `CQ_SRAM_1P_TILE(RM_IHPSG13_1P_1024x64_c2_bm_bist)
          end
        endcase
      end
    end

    `undef CQ_SRAM_1P_TILE

    // =========================================================================
    // Output registers
    // =========================================================================

    // Each tile output has its own register to end the macro clock-to-output
    // path at a flop. Depth tiling adds a Rows-to-1 mux behind these registers.
    always_ff @(posedge clk) begin
      if (enable && !write) begin
        read_row <= row;
      end
      output_row  <= read_row;
      output_data <= macro_data;
    end

    assign read_data = WIDTH'(output_data[output_row]);

`endif
  end

endmodule
