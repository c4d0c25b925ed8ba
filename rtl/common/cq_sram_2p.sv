// =============================================================================
// cq_sram_2p.sv  Two-port RAM wrapper with two-cycle read
// =============================================================================

module cq_sram_2p #(
    parameter int WORDS = 64,
    parameter int WIDTH = 64
) (
    input  logic                     clk,
    input  logic                     read_enable,
    input  logic [$clog2(WORDS)-1:0] read_address,
    output logic [        WIDTH-1:0] read_data,
    input  logic                     write_enable,
    input  logic [$clog2(WORDS)-1:0] write_address,
    input  logic [        WIDTH-1:0] write_data
);

  // A read and a write of the same address in one cycle return the old data.

`ifdef SYNTHESIS
  // ===========================================================================
  // Macro selection
  // ===========================================================================

  typedef enum int {
    Sram64x22,
    Sram64x32,
    Sram256x8,
    Sram256x16,
    Sram256x32,
    Sram512x8,
    Sram512x16,
    Sram512x32,
    Sram1024x16,
    Sram1024x32,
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
      Sram64x22:   return '{words: 64,   width: 22, area: 39384};
      Sram64x32:   return '{words: 64,   width: 32, area: 52621};
      Sram256x8:   return '{words: 256,  width: 8,  area: 38148};
      Sram256x16:  return '{words: 256,  width: 16, area: 57521};
      Sram256x32:  return '{words: 256,  width: 32, area: 96267};
      Sram512x8:   return '{words: 512,  width: 8,  area: 57397};
      Sram512x16:  return '{words: 512,  width: 16, area: 88482};
      Sram512x32:  return '{words: 512,  width: 32, area: 150650};
      Sram1024x16: return '{words: 1024, width: 16, area: 155154};
      default:     return '{words: 1024, width: 32, area: 264167};
    endcase
    // verilog_format: on
  endfunction

  function automatic int ceil_div(int numerator, int denominator);
    return (numerator + denominator - 1) / denominator;
  endfunction

  // Smallest total macro area, the earlier table entry on a tie
  function automatic macro_e pick_macro();
    macro_e best = Sram64x22;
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
      if (write_enable) begin
        memory[write_address] <= write_data;
      end
      if (read_enable) begin
        array_data <= memory[read_address];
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
    // Pending write
    // =========================================================================

    // The macros leave a read and a write of one address in the same cycle
    // undefined. Each write is therefore held for one cycle and written from
    // these flops, and a read that hits it takes the data from here instead.
    logic                    pending_valid;
    logic [AddressWidth-1:0] pending_address;
    logic [       WIDTH-1:0] pending_data;
    logic                    pending_hit;

    // pending_valid follows write_enable every cycle, so it needs no reset
    always_ff @(posedge clk) begin
      pending_valid <= write_enable;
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
    logic [         RowWidth-1:0] write_row;
    logic [         RowWidth-1:0] read_row;
    logic [             Rows-1:0] write_row_enable;
    logic [             Rows-1:0] read_row_enable;
    logic [      PaddedWidth-1:0] padded_write_data;
    logic [      PaddedWidth-1:0] macro_data          [Rows];

    assign write_macro_address = MacroAddressWidth'(pending_address);
    assign read_macro_address  = MacroAddressWidth'(read_address);
    assign padded_write_data   = PaddedWidth'(pending_data);

    if (Rows > 1) begin : g_row_select
      assign write_row = pending_address[AddressWidth-1:MacroAddressWidth];
      assign read_row  = read_address[AddressWidth-1:MacroAddressWidth];
    end else begin : g_single_row
      assign write_row = '0;
      assign read_row  = '0;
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
      assign write_row_enable[r] = pending_valid && (write_row == RowWidth'(r));
      assign read_row_enable[r]  = read_enable && (read_row == RowWidth'(r));

      for (genvar c = 0; c < Columns; c++) begin : g_column
        case (Macro)
          Sram64x22: begin : g_tile
            `CQ_SRAM_2P_TILE(RM_IHPSG13_2P_64x22_c2)
          end
          Sram64x32: begin : g_tile
            `CQ_SRAM_2P_TILE(RM_IHPSG13_2P_64x32_c2)
          end
          Sram256x8: begin : g_tile
            `CQ_SRAM_2P_BIST_TILE(RM_IHPSG13_2P_256x8_c2_bm_bist)
          end
          Sram256x16: begin : g_tile
            `CQ_SRAM_2P_BIST_TILE(RM_IHPSG13_2P_256x16_c2_bm_bist)
          end
          Sram256x32: begin : g_tile
            `CQ_SRAM_2P_BIST_TILE(RM_IHPSG13_2P_256x32_c2_bm_bist)
          end
          Sram512x8: begin : g_tile
            `CQ_SRAM_2P_BIST_TILE(RM_IHPSG13_2P_512x8_c2_bm_bist)
          end
          Sram512x16: begin : g_tile
            `CQ_SRAM_2P_BIST_TILE(RM_IHPSG13_2P_512x16_c2_bm_bist)
          end
          Sram512x32: begin : g_tile
            `CQ_SRAM_2P_BIST_TILE(RM_IHPSG13_2P_512x32_c2_bm_bist)
          end
          Sram1024x16: begin : g_tile
            `CQ_SRAM_2P_BIST_TILE(RM_IHPSG13_2P_1024x16_c2_bm_bist)
          end
          Sram1024x32: begin : g_tile
            `CQ_SRAM_2P_BIST_TILE(RM_IHPSG13_2P_1024x32_c2_bm_bist)
          end
        endcase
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

endmodule
