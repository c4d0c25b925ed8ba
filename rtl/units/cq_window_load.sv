// =============================================================================
// cq_window_load.sv  Descriptor intake and slice copy from the pool
// =============================================================================

module cq_window_load
  import cq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // descriptor queue head and pool read port
    input  logic                      desc_valid,
    output logic                      desc_ready,
    input  cq_desc_t                  desc,
    output logic                      read_enable,
    output logic     [    POOL_W-1:0] read_slot,
    output logic     [BEAT_IDX_W-1:0] read_word,
    input  logic     [    BEAT_W-1:0] read_data,
    output logic                      free,

    // slice allocation at the ring tail
    input  logic                   room,
    input  logic      [RING_W-1:0] tail,
    output logic                   alloc,
    output cq_round_t              alloc_round,
    output logic                   loaded,
    output logic                   expanding,

    // ring event writes, one word per graph and slice
    output logic                write_x,
    output logic                write_z,
    output logic [  RING_W-1:0] write_slice,
    output logic [STAB_MAX-1:0] write_data
);

  // ===========================================================================
  // Types and constants
  // ===========================================================================

  typedef enum logic [1:0] {
    LOAD_IDLE,
    LOAD_COPY,
    LOAD_HOLE
  } load_state_e;

  localparam logic [BEAT_IDX_W-1:0] LastXWord = BEAT_IDX_W'(STAB_BEATS - 1);
  localparam logic [BEAT_IDX_W-1:0] LastWord = BEAT_IDX_W'(PACKET_BEATS - 1);
  localparam logic [STATUS_W-1:0] FinalFlag = STATUS_W'(1) << STATUS_FINAL;
  localparam logic [STATUS_W-1:0] HoleFlag = STATUS_W'(1) << STATUS_HOLE;

  load_state_e                                         state;
  logic        [           POOL_W-1:0]                 copy_slot;
  logic        [       BEAT_IDX_W-1:0]                 copy_word;
  logic        [           RING_W-1:0]                 copy_slice;
  logic                                                copy_active;

  cq_round_t                                           hole_next;
  logic        [     HOLE_COUNT_W-1:0]                 hole_left;
  logic                                                hole_final;

  logic        [     SRAM_LATENCY-1:0]                 return_valid;
  logic        [     SRAM_LATENCY-1:0][BEAT_IDX_W-1:0] return_word;
  logic        [     SRAM_LATENCY-1:0][    RING_W-1:0] return_slice;
  // Pool bits at and above STAB_MAX are ignored
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [STAB_BEATS*BEAT_W-1:0]                 staging;
  /* verilator lint_on UNUSEDSIGNAL */

  logic                                                last_issue;
  logic                                                copy_idle;
  logic                                                accept;
  logic                                                hole_alloc;
  logic                                                arrive;
  logic        [       BEAT_IDX_W-1:0]                 arrive_word;
  logic        [       BEAT_IDX_W-1:0]                 group_word;
  logic        [         STATUS_W-1:0]                 first_flags;

  // ===========================================================================
  // Descriptor acceptance
  // ===========================================================================

  // A hole run starts only once every copy has landed, so slices become
  // loaded in ring order and the parent can count them.
  assign last_issue = (state == LOAD_COPY) && (copy_word == LastWord);
  assign copy_idle  = (state == LOAD_IDLE) && (return_valid == '0) && !write_z;

  always_comb begin
    desc_ready = 1'b0;
    if (room) begin
      if (desc.hole) desc_ready = copy_idle;
      else desc_ready = (state == LOAD_IDLE) || last_issue;
    end
  end

  assign accept     = desc_valid && desc_ready;
  assign hole_alloc = (state == LOAD_HOLE) && room;

  // The run keeps its flags on the first round and FINAL on the last
  always_comb begin
    first_flags = (desc.flags & ~FinalFlag) | HoleFlag;
    if (desc.hole_count == HOLE_COUNT_W'(1)) first_flags = first_flags | (desc.flags & FinalFlag);
  end

  always_comb begin
    alloc_round = '{
        round: desc.round,
        epoch: desc.epoch,
        bank: desc.bank,
        distance: desc.distance,
        flags: desc.flags,
        stamp: desc.stamp
    };
    if (accept && desc.hole) begin
      alloc_round.flags = first_flags;
    end else if (!accept) begin
      alloc_round       = hole_next;
      alloc_round.flags = HoleFlag;
      if (hole_final && hole_left == HOLE_COUNT_W'(1)) alloc_round.flags = HoleFlag | FinalFlag;
    end
  end

  assign alloc = accept || hole_alloc;

  // ===========================================================================
  // Copy and hole expansion
  // ===========================================================================

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= LOAD_IDLE;
    end else begin
      unique case (state)
        LOAD_IDLE: begin
          if (accept && !desc.hole) state <= LOAD_COPY;
          else if (accept && desc.hole_count > HOLE_COUNT_W'(1)) state <= LOAD_HOLE;
        end
        LOAD_COPY: begin
          if (last_issue && !accept) state <= LOAD_IDLE;
        end
        LOAD_HOLE: begin
          if (hole_alloc && hole_left == HOLE_COUNT_W'(1)) state <= LOAD_IDLE;
        end
        default: state <= LOAD_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      copy_slot <= desc.slot;
      copy_slice <= tail;
      copy_word <= '0;
      hole_next <= '{
          round: desc.round + 1'b1,
          epoch: desc.epoch,
          bank: desc.bank,
          distance: desc.distance,
          flags: '0,
          stamp: desc.stamp
      };
      hole_left <= desc.hole_count - 1'b1;
      hole_final <= desc.flags[STATUS_FINAL];
    end else begin
      if (state == LOAD_COPY) copy_word <= copy_word + 1'b1;
      if (hole_alloc) begin
        hole_next.round <= hole_next.round + 1'b1;
        hole_left       <= hole_left - 1'b1;
      end
    end
  end

  // The pool read enable has a flop of its own that follows state == LOAD_COPY
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      copy_active <= 1'b0;
    end else if (accept && !desc.hole) begin
      copy_active <= 1'b1;
    end else if (last_issue) begin
      copy_active <= 1'b0;
    end
  end

  assign read_enable = copy_active;
  assign read_slot   = copy_slot;
  assign read_word   = copy_word;

  // ===========================================================================
  // Pool data return
  // ===========================================================================

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      return_valid <= '0;
    end else begin
      return_valid <= {return_valid[SRAM_LATENCY-2:0], read_enable};
    end
  end

  always_ff @(posedge clk) begin
    return_word  <= {return_word[SRAM_LATENCY-2:0], copy_word};
    return_slice <= {return_slice[SRAM_LATENCY-2:0], copy_slice};
  end

  assign arrive = return_valid[SRAM_LATENCY-1];
  assign arrive_word = return_word[SRAM_LATENCY-1];
  assign group_word = (arrive_word > LastXWord) ?
      arrive_word - BEAT_IDX_W'(STAB_BEATS) : arrive_word;

  // The X write reads the staging flops in the cycle in which the first Z word
  // lands, which is safe because that word is captured at the end of the cycle.
  always_ff @(posedge clk) begin
    if (arrive) staging[group_word*BEAT_W+:BEAT_W] <= read_data;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_x <= 1'b0;
      write_z <= 1'b0;
    end else begin
      write_x <= arrive && (arrive_word == LastXWord);
      write_z <= arrive && (arrive_word == LastWord);
    end
  end

  always_ff @(posedge clk) begin
    if (arrive) write_slice <= return_slice[SRAM_LATENCY-1];
  end

  assign write_data = staging[STAB_MAX-1:0];
  assign free       = write_z;
  assign expanding  = (state == LOAD_HOLE);
  assign loaded     = write_z || (accept && desc.hole) || hole_alloc;

endmodule
