// =============================================================================
// cq_uf_bank.sv  One root table bank with sweep and scrubber
// =============================================================================

module cq_uf_bank
  import cq_pkg::*;
  import cq_uf_pkg::*;
(
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic        [ UF_TAG_W-1:0] generation,
    input  logic                        flush,
    input  logic                        read_valid,
    input  logic        [UF_WORD_W-1:0] read_word,
    input  logic        [UF_POOL_W-1:0] read_id,
    output logic                        issued_valid,
    output logic        [UF_WORD_W-1:0] issued_word,
    output logic        [UF_POOL_W-1:0] issued_id,
    output logic                        return_valid,
    output logic        [UF_POOL_W-1:0] return_id,
    output cq_uf_word_t                 return_word,
    input  logic                        commit_valid,
    input  logic        [UF_WORD_W-1:0] commit_word,
    input  cq_uf_word_t                 commit_data,
    input  logic                        halve_valid,
    input  logic        [UF_WORD_W-1:0] halve_word,
    input  cq_uf_word_t                 halve_data,
    output logic                        halve_accept,
    output logic                        init_done,
    input  logic                        scrub_restart,
    output logic                        scrub_done
);

  localparam int HalveW = UF_WORD_W + UF_DATA_W;
  localparam logic [UF_WORD_W-1:0] LastWord = UF_WORD_W'(UF_BANK_WORDS - 1);

  // ===========================================================================
  // Reset sweep
  // ===========================================================================

  logic                 sweeping;
  logic [UF_WORD_W-1:0] sweep_word;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sweeping   <= 1'b1;
      sweep_word <= '0;
    end else if (sweeping) begin
      sweep_word <= sweep_word + 1'b1;
      if (sweep_word == LastWord) sweeping <= 1'b0;
    end
  end

  assign init_done = !sweeping;

  // ===========================================================================
  // Halving buffer
  // ===========================================================================

  // Halving writes may wait or be dropped, because they only shorten paths.
  // They are flushed when the generation advances so that none of them lands
  // on a word of the next decode.
  logic              halve_pop_valid;
  logic              halve_pop_ready;
  logic [HalveW-1:0] halve_pop_data;
  logic              halve_push_ready;
  // The buffer is drained by pop_valid alone
  /* verilator lint_off UNUSEDSIGNAL */
  logic [       1:0] halve_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic              halve_rst_n;

  assign halve_rst_n  = rst_n && !flush;
  assign halve_accept = halve_valid && halve_push_ready;

  cq_fifo #(
      .WIDTH(HalveW),
      .DEPTH(2)
  ) u_halve_fifo (
      .clk       (clk),
      .rst_n     (halve_rst_n),
      .push_valid(halve_valid),
      .push_ready(halve_push_ready),
      .push_data ({halve_word, halve_data}),
      .pop_valid (halve_pop_valid),
      .pop_ready (halve_pop_ready),
      .pop_data  (halve_pop_data),
      .count     (halve_count)
  );

  // ===========================================================================
  // Scrubber
  // ===========================================================================

  // Words of finished decodes keep their member bit. The scrubber clears every
  // member word whose tag is not the current generation, one word at a time
  // in idle read and write slots, so a tag never aliases after wrapping. A
  // commit write to the word being scrubbed cancels the scrub write.
  cq_uf_scrub_e                 scrub_state;
  logic         [UF_WORD_W-1:0] scrub_word;
  logic                         scrub_killed;
  logic                         scrub_read;
  logic                         scrub_write;
  logic                         scrub_hit;
  logic                         scrub_returned;
  logic                         scrub_stale;

  assign scrub_done = (scrub_state == SCRUB_IDLE);
  assign scrub_hit  = commit_valid && (commit_word == scrub_word);

  // ===========================================================================
  // Read port
  // ===========================================================================

  logic                 ram_read_enable;
  logic [UF_WORD_W-1:0] ram_read_word;
  logic [UF_DATA_W-1:0] ram_read_data;
  logic [          1:0] pipe_valid;
  logic [          1:0] pipe_scrub;
  logic [UF_POOL_W-1:0] pipe_id         [2];
  logic                 data_valid;
  logic                 data_scrub;
  logic [UF_POOL_W-1:0] data_id;

  assign scrub_read = !read_valid && !sweeping && (scrub_state == SCRUB_ISSUE);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ram_read_enable <= 1'b0;
      pipe_valid      <= '0;
      data_valid      <= 1'b0;
    end else begin
      ram_read_enable <= read_valid || scrub_read;
      pipe_valid      <= {pipe_valid[0], read_valid || scrub_read};
      data_valid      <= pipe_valid[1];
    end
  end

  always_ff @(posedge clk) begin
    ram_read_word <= read_valid ? read_word : scrub_word;
    pipe_scrub    <= {pipe_scrub[0], !read_valid};
    pipe_id[0]    <= read_id;
    pipe_id[1]    <= pipe_id[0];
    data_scrub    <= pipe_scrub[1];
    data_id       <= pipe_id[1];
  end

  // The read in the macro this cycle, for walkers that wait on the same word
  assign issued_valid   = pipe_valid[0] && !pipe_scrub[0];
  assign issued_word    = ram_read_word;
  assign issued_id      = pipe_id[0];

  assign return_valid   = data_valid && !data_scrub;
  assign return_id      = data_id;
  assign return_word    = cq_uf_word_t'(ram_read_data);
  assign scrub_returned = data_valid && data_scrub;
  assign scrub_stale    = return_word.member && (return_word.tag != generation);

  // ===========================================================================
  // Write port
  // ===========================================================================

  logic                 ram_write_enable;
  logic [UF_WORD_W-1:0] ram_write_word;
  logic [UF_DATA_W-1:0] ram_write_data;

  assign halve_pop_ready = !sweeping && !commit_valid;
  assign scrub_write     = !sweeping && !commit_valid && !halve_pop_valid
                         && (scrub_state == SCRUB_WRITE) && !scrub_killed;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ram_write_enable <= 1'b0;
    end else begin
      ram_write_enable <= sweeping || commit_valid || halve_pop_valid || scrub_write;
    end
  end

  always_ff @(posedge clk) begin
    if (sweeping) begin
      ram_write_word <= sweep_word;
      ram_write_data <= '0;
    end else if (commit_valid) begin
      ram_write_word <= commit_word;
      ram_write_data <= commit_data;
    end else if (halve_pop_valid) begin
      ram_write_word <= halve_pop_data[HalveW-1-:UF_WORD_W];
      ram_write_data <= halve_pop_data[UF_DATA_W-1:0];
    end else begin
      ram_write_word <= scrub_word;
      ram_write_data <= '0;
    end
  end

  // ===========================================================================
  // Scrub sequence
  // ===========================================================================

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      scrub_state  <= SCRUB_ISSUE;
      scrub_word   <= '0;
      scrub_killed <= 1'b0;
    end else begin
      unique case (scrub_state)
        SCRUB_ISSUE: begin
          scrub_killed <= scrub_hit;
          if (scrub_read) scrub_state <= SCRUB_WAIT;
        end

        SCRUB_WAIT: begin
          if (scrub_hit) scrub_killed <= 1'b1;
          if (scrub_returned) begin
            if (scrub_stale && !scrub_killed && !scrub_hit) begin
              scrub_state <= SCRUB_WRITE;
            end else begin
              scrub_state <= (scrub_word == LastWord) ? SCRUB_IDLE : SCRUB_ISSUE;
              scrub_word  <= scrub_word + 1'b1;
            end
          end
        end

        SCRUB_WRITE: begin
          if (scrub_hit) scrub_killed <= 1'b1;
          if (scrub_write || scrub_killed) begin
            scrub_state <= (scrub_word == LastWord) ? SCRUB_IDLE : SCRUB_ISSUE;
            scrub_word  <= scrub_word + 1'b1;
          end
        end

        SCRUB_IDLE: begin
          if (scrub_restart) begin
            scrub_state <= SCRUB_ISSUE;
            scrub_word  <= '0;
          end
        end

        default: ;
      endcase
    end
  end

  // ===========================================================================
  // RAM
  // ===========================================================================

  cq_sram_2p #(
      .WORDS(UF_BANK_WORDS),
      .WIDTH(UF_DATA_W)
  ) u_ram (
      .clk              (clk),
      .next_read_enable (1'b0),
      .next_read_address('0),
      .read_enable      (ram_read_enable),
      .read_address     (ram_read_word),
      .read_data        (ram_read_data),
      .write_enable     (ram_write_enable),
      .write_address    (ram_write_word),
      .write_data       (ram_write_data)
  );

endmodule
