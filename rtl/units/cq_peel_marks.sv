// =============================================================================
// cq_peel_marks.sv  Visited marks, their scrub and the visit list
// =============================================================================

module cq_peel_marks
  import cq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // decode control
    input  logic decode_begin,
    output logic lap_ok,
    input  logic scrub_enable,
    output logic scrub_idle,

    // visited mark reads, the handled check first
    input  logic                check_valid,
    input  logic [VERTEX_W-1:0] check_addr,
    input  logic                token_issue,
    input  logic [VERTEX_W-1:0] token_addr,
    output logic                visited_hit,

    // visited mark writes, a root ahead of an append
    input logic                start_valid,
    input logic [VERTEX_W-1:0] start_addr,
    input logic                append,
    input logic [VERTEX_W-1:0] append_addr,

    // visit list reads, the reverse pass first
    input  logic                     expand_issue,
    input  logic      [VERTEX_W-1:0] expand_addr,
    input  logic                     reverse_read,
    input  logic      [VERTEX_W-1:0] reverse_index,
    output cq_visit_t                visit_data,

    // visit list writes
    input  logic                     visit_write,
    input  logic      [VERTEX_W-1:0] visit_write_index,
    input  cq_visit_t                visit_write_entry,
    output logic                     visit_write_busy
);

  // ===========================================================================
  // Local types and sizes
  // ===========================================================================

  // Visited marks are valid when their tag equals the decode generation. The
  // scrub rewrites every mark between decodes within LapLimit decodes.
  localparam int GenWidth = 8;
  localparam int LapLimit = 2 ** (GenWidth - 1) - 1;
  localparam int MarkBanks = 4;
  localparam int MarkBankWidth = $clog2(MarkBanks);
  localparam int MarkWords = (VERTEX_MAX + MarkBanks - 1) / MarkBanks;
  localparam int MarkWordWidth = $clog2(MarkWords);

  typedef logic [GenWidth-1:0] gen_t;
  typedef logic [MarkBankWidth-1:0] mark_bank_t;
  typedef logic [MarkWordWidth-1:0] mark_word_t;
  typedef logic [VERTEX_W-1:0] index_t;

  localparam mark_word_t LastMarkWord = mark_word_t'(MarkWords - 1);

  function automatic mark_word_t mark_word(input index_t index);
    return mark_word_t'(index >> MarkBankWidth);
  endfunction

  // ===========================================================================
  // Generation and scrub
  // ===========================================================================

  gen_t       gen;
  gen_t       lap_gen;
  gen_t       next_age;
  logic       swept;
  mark_word_t scrub_word;
  logic       scrub_write;

  // Nothing reads the marks between decodes, so the scrub writes blindly. It
  // writes one word of every bank per cycle, so that its first lap after
  // reset ends before the support table sweep and the first decode does not
  // wait for it.
  assign scrub_write = scrub_enable;
  assign next_age    = gen + 1'b1 - lap_gen;
  assign lap_ok      = swept && (next_age <= gen_t'(LapLimit));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      gen        <= '0;
      lap_gen    <= '0;
      swept      <= 1'b0;
      scrub_word <= '0;
    end else begin
      if (decode_begin) begin
        gen <= gen + 1'b1;
      end
      if (scrub_write) begin
        if (scrub_word == LastMarkWord) begin
          scrub_word <= '0;
          lap_gen    <= gen;
          swept      <= 1'b1;
        end else begin
          scrub_word <= scrub_word + 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // Memories
  // ===========================================================================

  logic       [MarkBanks-1:0] visited_read_next;
  mark_word_t                 visited_read_word_next;
  logic       [MarkBanks-1:0] visited_read_q;
  mark_word_t                 visited_read_word_q;
  mark_bank_t                 visited_read_bank_q;
  mark_bank_t                 visited_bank_q         [SRAM_LATENCY];
  gen_t                       visited_data           [   MarkBanks];
  logic       [MarkBanks-1:0] visited_match;
  logic       [MarkBanks-1:0] visited_write_q;
  mark_word_t                 visited_write_word_q;
  gen_t                       visited_write_data_q;

  logic                       visit_read_next;
  index_t                     visit_read_addr_next;
  logic                       visit_read_q;
  index_t                     visit_read_addr_q;
  logic                       visit_write_q;
  index_t                     visit_write_addr_q;
  cq_visit_t                  visit_write_data_q;

  // Marks interleaved by the low bits of the vertex index
  for (genvar bank = 0; bank < MarkBanks; bank++) begin : g_visited
    cq_sram_2p #(
        .WORDS    (MarkWords),
        .WIDTH    (GenWidth),
        .NEXT_READ(1'b1)
    ) u_visited (
        .clk              (clk),
        .next_read_enable (visited_read_next[bank]),
        .next_read_address(visited_read_word_next),
        .read_enable      (visited_read_q[bank]),
        .read_address     (visited_read_word_q),
        .read_data        (visited_data[bank]),
        .write_enable     (visited_write_q[bank]),
        .write_address    (visited_write_word_q),
        .write_data       (visited_write_data_q)
    );

    assign visited_match[bank] = (visited_data[bank] == gen);
  end

  cq_sram_2p #(
      .WORDS    (VERTEX_MAX),
      .WIDTH    ($bits(cq_visit_t)),
      .NEXT_READ(1'b1)
  ) u_visit (
      .clk              (clk),
      .next_read_enable (visit_read_next),
      .next_read_address(visit_read_addr_next),
      .read_enable      (visit_read_q),
      .read_address     (visit_read_addr_q),
      .read_data        (visit_data),
      .write_enable     (visit_write_q),
      .write_address    (visit_write_addr_q),
      .write_data       (visit_write_data_q)
  );

  always_ff @(posedge clk) begin
    visited_bank_q[0] <= visited_read_bank_q;
    for (int stage = 1; stage < SRAM_LATENCY; stage++) begin
      visited_bank_q[stage] <= visited_bank_q[stage-1];
    end
  end

  assign visited_hit = visited_match[visited_bank_q[SRAM_LATENCY-1]];

  // ===========================================================================
  // Memory ports
  // ===========================================================================

  index_t                 visited_read_index;
  index_t                 visited_write_index;
  logic   [MarkBanks-1:0] visited_read_banks;
  logic   [MarkBanks-1:0] visited_write_banks;

  assign visited_read_index     = check_valid ? check_addr : token_addr;
  assign visited_write_index    = start_valid ? start_addr : append_addr;
  assign visited_read_banks     = MarkBanks'(1) << visited_read_index[MarkBankWidth-1:0];
  assign visited_write_banks    = MarkBanks'(1) << visited_write_index[MarkBankWidth-1:0];

  // The RAMs take each read a cycle ahead as well, so the reset is part of
  // the next read
  assign visited_read_next      = (rst_n && (check_valid || token_issue)) ? visited_read_banks : '0;
  assign visited_read_word_next = mark_word(visited_read_index);
  assign visit_read_next        = rst_n && (expand_issue || reverse_read);
  assign visit_read_addr_next   = reverse_read ? reverse_index : expand_addr;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      visited_write_q <= '0;
      visit_write_q   <= 1'b0;
    end else begin
      visited_write_q <= scrub_write ? '1 : (start_valid || append) ? visited_write_banks : '0;
      visit_write_q   <= visit_write;
    end
  end

  always_ff @(posedge clk) begin
    visited_read_q       <= visited_read_next;
    visited_read_word_q  <= visited_read_word_next;
    visited_read_bank_q  <= visited_read_index[MarkBankWidth-1:0];
    visit_read_q         <= visit_read_next;
    visit_read_addr_q    <= visit_read_addr_next;

    visited_write_data_q <= gen;
    if (start_valid || append) begin
      visited_write_word_q <= mark_word(visited_write_index);
    end else begin
      visited_write_word_q <= scrub_word;
    end

    if (visit_write) begin
      visit_write_addr_q <= visit_write_index;
      visit_write_data_q <= visit_write_entry;
    end
  end

  assign visit_write_busy = visit_write_q;
  assign scrub_idle       = (visited_write_q == '0);

endmodule
