// =============================================================================
// RM_IHPSG13_2P_64x22_c2.sv  64x22 two-port macro model
// =============================================================================

// Written by dv/sram/make_models.py, which is edited instead of this file

module RM_IHPSG13_2P_64x22_c2 (
    input  logic        A_CLK,
    input  logic        A_MEN,
    input  logic        A_WEN,
    input  logic        A_REN,
    input  logic [ 5:0] A_ADDR,
    input  logic [21:0] A_DIN,
    input  logic        A_DLY,
    output logic [21:0] A_DOUT,
    input  logic        B_CLK,
    input  logic        B_MEN,
    input  logic        B_WEN,
    input  logic        B_REN,
    input  logic [ 5:0] B_ADDR,
    input  logic [21:0] B_DIN,
    input  logic        B_DLY,
    output logic [21:0] B_DOUT
);

  cq_sram_2p_macro_model #(
      .WORDS(64),
      .WIDTH(22)
  ) u_model (
      .a_clk      (A_CLK),
      .a_men      (A_MEN),
      .a_wen      (A_WEN),
      .a_ren      (A_REN),
      .a_addr     (A_ADDR),
      .a_din      (A_DIN),
      .a_bm       ({22{1'b1}}),
      .a_dly      (A_DLY),
      .a_dout     (A_DOUT),
      .a_bist_en  (1'b0),
      .a_bist_clk (1'b0),
      .a_bist_men (1'b0),
      .a_bist_wen (1'b0),
      .a_bist_ren (1'b0),
      .a_bist_addr({6{1'b0}}),
      .a_bist_din ({22{1'b0}}),
      .a_bist_bm  ({22{1'b0}}),
      .b_clk      (B_CLK),
      .b_men      (B_MEN),
      .b_wen      (B_WEN),
      .b_ren      (B_REN),
      .b_addr     (B_ADDR),
      .b_din      (B_DIN),
      .b_bm       ({22{1'b1}}),
      .b_dly      (B_DLY),
      .b_dout     (B_DOUT),
      .b_bist_en  (1'b0),
      .b_bist_clk (1'b0),
      .b_bist_men (1'b0),
      .b_bist_wen (1'b0),
      .b_bist_ren (1'b0),
      .b_bist_addr({6{1'b0}}),
      .b_bist_din ({22{1'b0}}),
      .b_bist_bm  ({22{1'b0}})
  );

endmodule
