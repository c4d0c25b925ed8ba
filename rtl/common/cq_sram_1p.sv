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
  // ===========================================================================
  // Macro selection
  // ===========================================================================

  typedef enum int {
    Sram64x64,
    Sram256x8,
    Sram256x16,
    Sram256x32,
    Sram256x48,
    Sram256x64,
    Sram512x8,
    Sram512x16,
    Sram512x32,
    Sram512x64,
    Sram1024x8,
    Sram1024x16,
    Sram1024x32,
    Sram1024x64,
    SramCount
  } macro_e;

  typedef struct packed {
    int words;
    int width;
    int area;
  } macro_t;

  // Areas in square micrometres, from the macro LEF outlines
  function automatic macro_t macro_info(macro_e macro);
    // verilog_format: off
    case (macro)
      Sram64x64:   return '{words: 64,   width: 64, area: 50489};
      Sram256x8:   return '{words: 256,  width: 8,  area: 17547};
      Sram256x16:  return '{words: 256,  width: 16, area: 28127};
      Sram256x32:  return '{words: 256,  width: 32, area: 49488};
      Sram256x48:  return '{words: 256,  width: 48, area: 70850};
      Sram256x64:  return '{words: 256,  width: 64, area: 93181};
      Sram512x8:   return '{words: 512,  width: 8,  area: 26138};
      Sram512x16:  return '{words: 512,  width: 16, area: 45309};
      Sram512x32:  return '{words: 512,  width: 32, area: 79720};
      Sram512x64:  return '{words: 512,  width: 64, area: 150102};
      Sram1024x8:  return '{words: 1024, width: 8,  area: 49419};
      Sram1024x16: return '{words: 1024, width: 16, area: 79674};
      Sram1024x32: return '{words: 1024, width: 32, area: 140183};
      default:     return '{words: 1024, width: 64, area: 263946};
    endcase
    // verilog_format: on
  endfunction

  function automatic int ceil_div(int numerator, int denominator);
    return (numerator + denominator - 1) / denominator;
  endfunction

  // Smallest total macro area, the earlier table entry on a tie
  function automatic macro_e pick_macro();
    macro_e best = Sram64x64;
    longint best_area = 0;
    for (int index = 0; index < SramCount; index++) begin
      macro_t info = macro_info(macro_e'(index));
      longint tiles = longint'(ceil_div(WORDS, info.words)) * ceil_div(WIDTH, info.width);
      longint area = tiles * info.area;
      if (index == 0 || area < best_area) begin
        best      = macro_e'(index);
        best_area = area;
      end
    end
    return best;
  endfunction

  localparam int FlopLimitBits = 4096;
  localparam bit UseMacros = (WORDS * WIDTH > FlopLimitBits);
  localparam macro_e Macro = pick_macro();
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
    localparam int MacroWords = macro_info(Macro).words;
    localparam int MacroWidth = macro_info(Macro).width;
    localparam int MacroAddressWidth = $clog2(MacroWords);
    localparam int Rows = ceil_div(WORDS, MacroWords);
    localparam int Columns = ceil_div(WIDTH, MacroWidth);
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
          Sram64x64: begin : g_tile
            `CQ_SRAM_1P_TILE(RM_IHPSG13_1P_64x64_c2_bm_bist)
          end
          Sram256x8: begin : g_tile
            `CQ_SRAM_1P_TILE(RM_IHPSG13_1P_256x8_c3_bm_bist)
          end
          Sram256x16: begin : g_tile
            `CQ_SRAM_1P_TILE(RM_IHPSG13_1P_256x16_c2_bm_bist)
          end
          Sram256x32: begin : g_tile
            `CQ_SRAM_1P_TILE(RM_IHPSG13_1P_256x32_c2_bm_bist)
          end
          Sram256x48: begin : g_tile
            `CQ_SRAM_1P_TILE(RM_IHPSG13_1P_256x48_c2_bm_bist)
          end
          Sram256x64: begin : g_tile
            `CQ_SRAM_1P_TILE(RM_IHPSG13_1P_256x64_c2_bm_bist)
          end
          Sram512x8: begin : g_tile
            `CQ_SRAM_1P_TILE(RM_IHPSG13_1P_512x8_c3_bm_bist)
          end
          Sram512x16: begin : g_tile
            `CQ_SRAM_1P_TILE(RM_IHPSG13_1P_512x16_c2_bm_bist)
          end
          Sram512x32: begin : g_tile
            `CQ_SRAM_1P_TILE(RM_IHPSG13_1P_512x32_c2_bm_bist)
          end
          Sram512x64: begin : g_tile
            `CQ_SRAM_1P_TILE(RM_IHPSG13_1P_512x64_c2_bm_bist)
          end
          Sram1024x8: begin : g_tile
            `CQ_SRAM_1P_TILE(RM_IHPSG13_1P_1024x8_c2_bm_bist)
          end
          Sram1024x16: begin : g_tile
            `CQ_SRAM_1P_TILE(RM_IHPSG13_1P_1024x16_c2_bm_bist)
          end
          Sram1024x32: begin : g_tile
            `CQ_SRAM_1P_TILE(RM_IHPSG13_1P_1024x32_c2_bm_bist)
          end
          Sram1024x64: begin : g_tile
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
