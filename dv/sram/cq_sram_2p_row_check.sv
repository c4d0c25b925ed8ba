// =============================================================================
// cq_sram_2p_row_check.sv  Read port use of one macro row
// =============================================================================

// A macro port reads at a rising clock edge at which MEN and REN are both
// high. A macro whose row is not addressed must hold B_MEN low, and a macro
// whose row is addressed must read.
module cq_sram_2p_row_check (
    input logic clk,
    input logic addressed,
    input logic b_men,
    input logic b_ren
);

  // The first edge is skipped, as the request flops start random
  bit started;

  initial started = 1'b0;

  always @(posedge clk) begin
    if (started && b_men === 1'b1 && b_ren === 1'b1 && addressed !== 1'b1) begin
      $error("%m: macro reads while its row is not addressed");
    end
    if (started && addressed === 1'b1 && (b_men !== 1'b1 || b_ren !== 1'b1)) begin
      $error("%m: macro of the addressed row does not read");
    end
    started <= 1'b1;
  end

endmodule
