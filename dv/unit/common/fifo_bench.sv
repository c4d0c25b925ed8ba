// =============================================================================
// fifo_bench.sv  Random traffic, resets and checking for cq_fifo
// =============================================================================

module fifo_bench #(
    parameter int WIDTH  = 8,
    parameter int DEPTH  = 4,
    parameter int CYCLES = 20000
) (
    input  logic clk,
    output logic done,
    output int   errors
);

  localparam int CountWidth = $clog2(DEPTH + 1);
  localparam int PhaseCycles = 300;
  localparam int ResetCycles = 3;

  logic                  rst_n;
  logic                  push_valid;
  logic                  push_ready;
  logic [     WIDTH-1:0] push_data;
  logic                  pop_valid;
  logic                  pop_ready;
  logic [     WIDTH-1:0] pop_data;
  logic [CountWidth-1:0] count;

  cq_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(push_valid),
      .push_ready(push_ready),
      .push_data (push_data),
      .pop_valid (pop_valid),
      .pop_ready (pop_ready),
      .pop_data  (pop_data),
      .count     (count)
  );

  // ===========================================================================
  // Reference model and checking
  // ===========================================================================

  logic [WIDTH-1:0] model        [$];
  int               push_percent;
  int               pop_percent;
  int               reset_left;
  int               cycle;
  int               pops;
  int               resets;

  initial begin
    done       = 1'b0;
    errors     = 0;
    pops       = 0;
    resets     = 0;
    cycle      = 0;
    reset_left = ResetCycles;
    rst_n      = 1'b0;
    push_valid = 1'b0;
    push_data  = '0;
    pop_ready  = 1'b0;
  end

  task automatic fail(string message);
    errors++;
    $error("cq_fifo %0dx%0d cycle %0d: %s", WIDTH, DEPTH, cycle, message);
  endtask

  always @(posedge clk) begin
    if (!done) begin
      if (!rst_n) begin
        model.delete();
      end else begin
        if (int'(count) != model.size()) begin
          fail($sformatf("count %0d, expected %0d", count, model.size()));
        end
        if (push_ready != (model.size() < DEPTH)) begin
          fail($sformatf("push_ready %0b with %0d entries", push_ready, model.size()));
        end
        if (pop_valid != (model.size() > 0)) begin
          fail($sformatf("pop_valid %0b with %0d entries", pop_valid, model.size()));
        end
        if (pop_valid && model.size() > 0 && pop_data !== model[0]) begin
          fail($sformatf("pop_data %h, expected %h", pop_data, model[0]));
        end
        if (pop_valid && pop_ready && model.size() > 0) begin
          void'(model.pop_front());
          pops++;
        end
        if (push_valid && push_ready) begin
          model.push_back(push_data);
        end
      end

      // Next stimulus
      if (cycle % PhaseCycles == 0) begin
        push_percent = $urandom_range(100, 10);
        pop_percent  = $urandom_range(100, 10);
      end
      push_data <= WIDTH'($urandom());
      if (reset_left > 0) begin
        reset_left--;
        rst_n      <= 1'b0;
        push_valid <= ($urandom_range(1, 0) == 1);
        pop_ready  <= ($urandom_range(1, 0) == 1);
      end else if (!rst_n) begin
        // An access in the first cycle after reset
        rst_n      <= 1'b1;
        push_valid <= 1'b1;
        pop_ready  <= 1'b1;
      end else if (cycle < CYCLES && $urandom_range(999, 0) == 0) begin
        reset_left = $urandom_range(ResetCycles, 1) - 1;
        resets++;
        rst_n <= 1'b0;
      end else begin
        push_valid <= (cycle < CYCLES) && ($urandom_range(99, 0) < push_percent);
        pop_ready  <= ($urandom_range(99, 0) < pop_percent);
      end

      cycle++;
      if (cycle == CYCLES + DEPTH + 2) begin
        done <= 1'b1;
        $display("cq_fifo %0dx%0d: %0d pops checked, %0d resets in traffic, %0d errors", WIDTH,
                 DEPTH, pops, resets, errors);
      end
    end
  end

endmodule
