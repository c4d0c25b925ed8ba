// =============================================================================
// cq_grow_collapse.sv  Steps applied by each growth pass
// =============================================================================

module cq_grow_collapse
  import cq_pkg::*;
  import cq_grow_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic decode_begin,
    input logic pass_begin,

    // smallest need of the support updates in this cycle, PASS_STEPS_MAX
    // when none leaves its edge open
    input cq_pass_steps_t need,

    // union and boundary responses, of which only the root state is read
    input logic       [GROW_LANES-1:0] link_done,
    /* verilator lint_off UNUSEDSIGNAL */
    input cq_uf_rsp_t [GROW_LANES-1:0] link_rsp,
    /* verilator lint_on UNUSEDSIGNAL */

    output cq_pass_steps_t next_steps,
    output cq_pass_steps_t pass_steps
);

  // ===========================================================================
  // Active roots of the step
  // ===========================================================================

  logic root_reported;

  always_comb begin
    root_reported = 1'b0;
    for (int lane = 0; lane < GROW_LANES; lane++) begin
      root_reported = root_reported || (link_done[lane] && link_rsp[lane].member
          && link_rsp[lane].root.parity && !link_rsp[lane].root.boundary);
    end
  end

  // ===========================================================================
  // Need and steps
  // ===========================================================================

  cq_pass_steps_t need_min;
  logic           single;

  // The pass begins with the last response of the step before, so that
  // response still counts for the decision it is part of
  assign next_steps = (single || root_reported) ? cq_pass_steps_t'(1) : need_min;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      need_min   <= cq_pass_steps_t'(PASS_STEPS_MAX);
      single     <= 1'b1;
      pass_steps <= cq_pass_steps_t'(1);
    end else begin
      if (pass_begin) begin
        need_min   <= cq_pass_steps_t'(PASS_STEPS_MAX);
        pass_steps <= next_steps;
      end else if (need < need_min) begin
        need_min <= need;
      end

      if (decode_begin) single <= 1'b1;
      else if (pass_begin) single <= 1'b0;
      else if (root_reported) single <= 1'b1;
    end
  end

endmodule
