// =============================================================================
// cq_latency_probe.sv  Decode events at the engine boundaries
// =============================================================================

module cq_latency_probe (
    input logic       clk,
    input logic       rst_n,
    input logic [1:0] grow_valid,
    input logic [1:0] grow_ready,
    input logic [1:0] grow_last,
    input logic [1:0] grow_done,
    input logic [1:0] peel_done
);

  import "DPI-C" function void cq_latency_event(
    input int kind,
    input int graph
  );

  localparam int EventDispatch = 0;
  localparam int EventGrown = 1;
  localparam int EventPeeled = 2;

  logic [1:0] streaming;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      streaming <= '0;
    end else begin
      for (int g = 0; g < 2; g++) begin
        if (grow_valid[g] && grow_ready[g]) begin
          if (!streaming[g]) cq_latency_event(EventDispatch, g);
          streaming[g] <= !grow_last[g];
        end
        if (grow_done[g]) cq_latency_event(EventGrown, g);
        if (peel_done[g]) cq_latency_event(EventPeeled, g);
      end
    end
  end

endmodule

bind cq_top cq_latency_probe u_latency_probe (
    .clk       (clk),
    .rst_n     (rst_n),
    .grow_valid({grow_defect_if[1].valid, grow_defect_if[0].valid}),
    .grow_ready({grow_defect_if[1].ready, grow_defect_if[0].ready}),
    .grow_last ({grow_defect_if[1].last, grow_defect_if[0].last}),
    .grow_done ({grow_defect_if[1].done, grow_defect_if[0].done}),
    .peel_done ({peel_defect_if[1].done, peel_defect_if[0].done})
);
