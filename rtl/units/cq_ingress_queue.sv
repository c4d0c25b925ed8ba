// =============================================================================
// cq_ingress_queue.sv  Run merging, descriptor RAM and queue head
// =============================================================================

module cq_ingress_queue
  import cq_pkg::*;
#(
    parameter int OCCUPANCY_W      = $clog2(DESC_DEPTH + 1),
    parameter int WORD_COUNT_W     = $clog2(DESC_WORDS + 1),
    parameter int PREFETCH_DEPTH   = SRAM_LATENCY + 2,
    parameter int PREFETCH_COUNT_W = $clog2(PREFETCH_DEPTH + 1),
    parameter int INFLIGHT_W       = $clog2(SRAM_LATENCY + 1)
) (
    input logic clk,
    input logic rst_n,

    // resolved rounds
    input logic     entry_valid,
    input cq_desc_t entry,
    input logic     entry_open,
    input logic     entry_join,
    input logic     entry_piece,

    // room for one more round
    output logic ready,

    // queue head
    output logic     desc_valid,
    input  logic     desc_ready,
    output cq_desc_t desc
);

  localparam int DescW = $bits(cq_desc_t);
  localparam int WordW = DescW + 1;
  localparam int DescAddressW = $clog2(DESC_WORDS);

  localparam logic [HOLE_COUNT_W-1:0] RunLimit = '1;

  // ===========================================================================
  // Descriptor tail
  // ===========================================================================
  // occupancy counts descriptors against DESC_DEPTH and words counts every
  // entry of the queue against DESC_WORDS. They differ by the pieces of runs
  // split at window tops, which take a word each but count as one run.
  logic     [ OCCUPANCY_W-1:0] occupancy;
  logic     [WORD_COUNT_W-1:0] words;
  cq_desc_t                    tail;
  logic                        tail_piece;
  logic                        tail_valid;
  logic                        tail_open;
  logic                        join_run;
  logic                        replace_tail;
  logic                        flush_tail;
  logic                        queue_pop;

  assign queue_pop = desc_valid && desc_ready;
  assign join_run = entry_valid && entry_join && tail_valid && tail_open;
  assign replace_tail = entry_valid && !join_run;

  // An open run leaves at once when it is the only entry, so the window
  // never waits on it.
  assign flush_tail = tail_valid && !join_run &&
      (replace_tail || !tail_open || (words == WORD_COUNT_W'(1)));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tail_valid <= 1'b0;
      tail_open  <= 1'b0;
    end else if (replace_tail) begin
      tail_valid <= 1'b1;
      tail_open  <= entry_open;
    end else if (join_run) begin
      tail_open <= entry_open && ((tail.hole_count + 1'b1) != RunLimit);
    end else if (flush_tail) begin
      tail_valid <= 1'b0;
      tail_open  <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (replace_tail) begin
      tail       <= entry;
      tail_piece <= entry_piece;
    end else if (join_run) begin
      tail.hole_count <= tail.hole_count + 1'b1;
      tail.stamp      <= entry.stamp;
    end
  end

  logic [ OCCUPANCY_W-1:0] occupancy_next;
  logic [WORD_COUNT_W-1:0] words_next;
  logic                    run_add;
  logic                    run_pop;
  logic                    head_piece;

  assign run_add = replace_tail && !entry_piece;
  assign run_pop = queue_pop && !head_piece;

  always_comb begin
    occupancy_next = occupancy;
    if (run_add && !run_pop) begin
      occupancy_next = occupancy + 1'b1;
    end else if (run_pop && !run_add) begin
      occupancy_next = occupancy - 1'b1;
    end

    words_next = words;
    if (replace_tail && !queue_pop) begin
      words_next = words + 1'b1;
    end else if (queue_pop && !replace_tail) begin
      words_next = words - 1'b1;
    end
  end

  // TREADY is decided from the next counts so that it leaves a flop, and it
  // is therefore low in the first cycle after reset. Each round adds at most
  // one entry, so room for one more descriptor and one more word is enough.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      occupancy <= '0;
      words     <= '0;
      ready     <= 1'b0;
    end else begin
      occupancy <= occupancy_next;
      words <= words_next;
      ready     <= (occupancy_next < OCCUPANCY_W'(DESC_DEPTH)) &&
          (words_next < WORD_COUNT_W'(DESC_WORDS));
    end
  end

  // ===========================================================================
  // Descriptor RAM
  // ===========================================================================
  logic                        push_valid;
  logic [           WordW-1:0] push_data;
  logic [    DescAddressW-1:0] write_pointer;
  logic [    DescAddressW-1:0] read_pointer;
  logic [    WORD_COUNT_W-1:0] stored_count;
  logic                        read_issue;
  logic [    SRAM_LATENCY-1:0] read_pipe;
  logic [      INFLIGHT_W-1:0] inflight;
  logic [           WordW-1:0] read_word;
  // Only the checker reads this. The read credit keeps the head FIFO from
  // overflowing.
  /* verilator lint_off UNUSEDSIGNAL */
  logic                        prefetch_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [PREFETCH_COUNT_W-1:0] prefetch_count;
  logic [           WordW-1:0] head_word;
  logic [    WORD_COUNT_W-1:0] stored_next;
  logic [      INFLIGHT_W-1:0] inflight_next;
  logic [PREFETCH_COUNT_W-1:0] prefetch_next;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      push_valid <= 1'b0;
    end else begin
      push_valid <= flush_tail;
    end
  end

  always_ff @(posedge clk) begin
    if (flush_tail) begin
      push_data <= {tail_piece, tail};
    end
  end

  // Next-cycle counts
  always_comb begin
    stored_next = stored_count;
    if (push_valid && !read_issue) begin
      stored_next = stored_count + 1'b1;
    end else if (read_issue && !push_valid) begin
      stored_next = stored_count - 1'b1;
    end

    inflight_next = inflight;
    if (read_issue && !read_pipe[SRAM_LATENCY-1]) begin
      inflight_next = inflight + 1'b1;
    end else if (read_pipe[SRAM_LATENCY-1] && !read_issue) begin
      inflight_next = inflight - 1'b1;
    end

    prefetch_next = prefetch_count;
    if (read_pipe[SRAM_LATENCY-1] && !queue_pop) begin
      prefetch_next = prefetch_count + 1'b1;
    end else if (queue_pop && !read_pipe[SRAM_LATENCY-1]) begin
      prefetch_next = prefetch_count - 1'b1;
    end
  end

  // The read enable of the RAM is a flop, loaded with the issue decision of
  // the next cycle from the next counts. It issues in the same cycles as a
  // decision taken from the current counts would.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_pointer <= '0;
      read_pointer  <= '0;
      stored_count  <= '0;
      read_pipe     <= '0;
      inflight      <= '0;
      read_issue    <= 1'b0;
    end else begin
      if (push_valid) begin
        write_pointer <= (write_pointer == DescAddressW'(DESC_WORDS - 1)) ? '0 :
            write_pointer + 1'b1;
      end
      if (read_issue) begin
        read_pointer <= (read_pointer == DescAddressW'(DESC_WORDS - 1)) ? '0 : read_pointer + 1'b1;
      end
      stored_count <= stored_next;
      read_pipe <= {read_pipe[SRAM_LATENCY-2:0], read_issue};
      inflight <= inflight_next;
      read_issue   <= (stored_next != '0) &&
          ((PREFETCH_COUNT_W'(inflight_next) + prefetch_next) < PREFETCH_COUNT_W'(PREFETCH_DEPTH));
    end
  end

  cq_sram_2p #(
      .WORDS(DESC_WORDS),
      .WIDTH(WordW)
  ) u_descriptors (
      .clk              (clk),
      .next_read_enable (1'b0),
      .next_read_address('0),
      .read_enable      (read_issue),
      .read_address     (read_pointer),
      .read_data        (read_word),
      .write_enable     (push_valid),
      .write_address    (write_pointer),
      .write_data       (push_data)
  );

  // ===========================================================================
  // Queue head
  // ===========================================================================
  cq_fifo #(
      .WIDTH(WordW),
      .DEPTH(PREFETCH_DEPTH)
  ) u_head (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(read_pipe[SRAM_LATENCY-1]),
      .push_ready(prefetch_ready),
      .push_data (read_word),
      .pop_valid (desc_valid),
      .pop_ready (desc_ready),
      .pop_data  (head_word),
      .count     (prefetch_count)
  );

  assign desc       = cq_desc_t'(head_word[DescW-1:0]);
  assign head_piece = head_word[DescW];

endmodule
