// =============================================================================
// cq_uf_side.sv  Walk state of one request operand
// =============================================================================

module cq_uf_side
  import cq_pkg::*;
  import cq_uf_pkg::*;
(
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic         [UF_TAG_W-1:0] generation,
    input  cq_uf_write_t [         1:0] writes,
    input  cq_uf_pass_t                 request,
    input  logic                        load,
    input  logic                        needed,
    input  logic                        given,
    input  logic                        handoff,
    input  cq_uf_found_t                handoff_found,
    input  logic                        retire,
    output cq_uf_side_e                 state,
    output cq_uf_found_t                found
);

  // ===========================================================================
  // State
  // ===========================================================================

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= SIDE_NONE;
    end else if (load) begin
      state <= needed ? SIDE_WAIT : SIDE_NONE;
    end else if (retire) begin
      state <= SIDE_NONE;
    end else begin
      unique case (state)
        SIDE_WAIT: if (given) state <= SIDE_WALK;
        SIDE_WALK: if (handoff) state <= SIDE_DONE;
        default:   ;
      endcase
    end
  end

  // ===========================================================================
  // Found end
  // ===========================================================================

  // A finished side compares its vertex with the write slots instead of
  // walking again, so a union behind another one on the same root needs no
  // new read. A growth find that sees its end linked by a union of its own
  // pass stays on the child word.
  always_ff @(posedge clk) begin
    if (state == SIDE_WALK && handoff) found <= handoff_found;
    else if (state == SIDE_DONE) found <= uf_follow(found, writes, generation, request);
  end

endmodule
