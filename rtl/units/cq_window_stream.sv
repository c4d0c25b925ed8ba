// =============================================================================
// cq_window_stream.sv  Ascending defect stream of one graph
// =============================================================================

module cq_window_stream
  import cq_pkg::*;
#(
    parameter cq_graph_e GRAPH = GRAPH_X
) (
    input logic clk,
    input logic rst_n,

    // pass control, window fields stable while a pass runs
    input  logic                   start,
    input  logic [     RING_W-1:0] head,
    input  logic [    LAYER_W-1:0] layers,
    input  logic [     RING_W-1:0] loaded,
    input  logic [RING_SLICES-1:0] hole,
    input  logic [   STAB_MAX-1:0] carry,
    input  logic [   STAB_MAX-1:0] live,
    output logic                   finished,

    // ring read port
    output logic                read_enable,
    output logic [  RING_W-1:0] read_slice,
    input  logic [STAB_MAX-1:0] read_data,

    // defect beats
    output logic       out_valid,
    input  logic       out_ready,
    output cq_vertex_t out_vertex,
    output logic       out_empty,
    output logic       out_last
);

  // ===========================================================================
  // Types and constants
  // ===========================================================================

  // One credit more than the request, RAM and mask stages, so a layer can
  // be requested every cycle
  localparam int LayerDepth = 5;
  localparam int OutDepth = 4;
  localparam int LayerCountW = $clog2(LayerDepth + 1);
  localparam int OutCountW = $clog2(OutDepth + 1);
  localparam int Chunks = STAB_BEATS;
  localparam int PadWidth = Chunks * BEAT_W;
  localparam int OffsetW = $clog2(BEAT_W);
  localparam int ChunkW = (Chunks > 1) ? $clog2(Chunks) : 1;

  localparam cq_row_table_t RowOfPos = (GRAPH == GRAPH_X) ? X_ROW_OF_POS : Z_ROW_OF_POS;
  localparam cq_k_table_t KOfPos = (GRAPH == GRAPH_X) ? X_K_OF_POS : Z_K_OF_POS;

  typedef struct packed {
    logic [LAYER_W-1:0]  layer;
    logic [STAB_MAX-1:0] bits;
  } layer_entry_t;

  typedef struct packed {
    cq_vertex_t vertex;
    logic       empty;
    logic       last;
  } beat_entry_t;

  function automatic logic [OffsetW-1:0] lowest_offset(input logic [BEAT_W-1:0] word);
    logic [ BEAT_W-1:0] lowest;
    logic [OffsetW-1:0] offset;
    lowest = word & (~word + 1'b1);
    offset = '0;
    for (int i = 0; i < BEAT_W; i++) begin
      if (lowest[i]) offset = offset | OffsetW'(i);
    end
    return offset;
  endfunction

  // ===========================================================================
  // Layer reads
  // ===========================================================================

  logic                                         running;
  logic                                         closing;
  logic         [     LAYER_W-1:0]              issue_layer;
  logic         [      RING_W-1:0]              issue_slice;
  logic                                         issue_done;
  logic         [ LayerCountW-1:0]              inflight;
  logic         [ LayerCountW-1:0]              layer_count;
  logic                                         issue;
  logic                                         read_enable_q;
  logic         [      RING_W-1:0]              read_slice_q;
  logic         [     LAYER_W-1:0]              read_layer_q;

  logic         [SRAM_LATENCY-1:0]              return_valid;
  logic         [SRAM_LATENCY-1:0][LAYER_W-1:0] return_layer;
  logic         [SRAM_LATENCY-1:0]              return_hole;

  logic                                         mask_valid;
  logic         [     LAYER_W-1:0]              mask_layer;
  logic         [    STAB_MAX-1:0]              mask_bits;
  logic         [    STAB_MAX-1:0]              masked;

  logic                                         layer_push;
  // Credits keep both FIFOs from overflowing, and the checker asserts it
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                         layer_push_ready;
  logic                                         out_push_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                         layer_pop_valid;
  logic                                         layer_pop;
  layer_entry_t                                 layer_head;

  // A window is dispatched once its slices are allocated, so a layer whose
  // pool copy has not landed waits here, and with it the carry into layer 0.
  assign issue_done = (issue_layer == layers);
  assign issue = running && !issue_done && (RING_W'(issue_layer) < loaded)
      && ((inflight + layer_count) < LayerCountW'(LayerDepth));
  assign read_enable = read_enable_q;
  assign read_slice = read_slice_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issue_layer <= '0;
      issue_slice <= '0;
    end else if (start) begin
      issue_layer <= '0;
      issue_slice <= head;
    end else if (issue) begin
      issue_layer <= issue_layer + 1'b1;
      issue_slice <= (issue_slice == RING_W'(RING_SLICES - 1)) ? '0 : issue_slice + 1'b1;
    end
  end

  // Ring request registers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_enable_q <= 1'b0;
    end else begin
      read_enable_q <= issue;
    end
  end

  always_ff @(posedge clk) begin
    read_slice_q <= issue_slice;
    read_layer_q <= issue_layer;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      return_valid <= '0;
      mask_valid   <= 1'b0;
      inflight     <= '0;
    end else begin
      return_valid <= {return_valid[SRAM_LATENCY-2:0], read_enable_q};
      mask_valid   <= return_valid[SRAM_LATENCY-1];
      if (issue && !mask_valid) inflight <= inflight + 1'b1;
      else if (mask_valid && !issue) inflight <= inflight - 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    return_layer <= {return_layer[SRAM_LATENCY-2:0], read_layer_q};
    return_hole  <= {return_hole[SRAM_LATENCY-2:0], hole[read_slice_q]};
  end

  // Carries flip layer 0 before dead stabilizers are removed
  always_comb begin
    masked = return_hole[SRAM_LATENCY-1] ? '0 : read_data;
    if (return_layer[SRAM_LATENCY-1] == '0) masked = masked ^ carry;
    masked = masked & live;
  end

  always_ff @(posedge clk) begin
    mask_layer <= return_layer[SRAM_LATENCY-1];
    mask_bits  <= masked;
  end

  // Layers without defects are dropped here
  assign layer_push = mask_valid && (mask_bits != '0);

  cq_fifo #(
      .WIDTH($bits(layer_entry_t)),
      .DEPTH(LayerDepth)
  ) u_layer_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(layer_push),
      .push_ready(layer_push_ready),
      .push_data ({mask_layer, mask_bits}),
      .pop_valid (layer_pop_valid),
      .pop_ready (layer_pop),
      .pop_data  (layer_head),
      .count     (layer_count)
  );

  // ===========================================================================
  // Find first defect of a layer
  // ===========================================================================

  logic                              scan_valid;
  logic [  LAYER_W-1:0]              scan_layer;
  logic [ STAB_MAX-1:0]              scan_bits;
  logic [   Chunks-1:0][ BEAT_W-1:0] chunk;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [   Chunks-1:0][ BEAT_W-1:0] rest_chunk;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [   Chunks-1:0]              chunk_any;
  logic [   Chunks-1:0][OffsetW-1:0] chunk_offset;
  logic [   ChunkW-1:0]              first_chunk;
  logic [ STAB_MAX-1:0]              scan_rest;
  logic                              scan_more;
  logic [    POS_W-1:0]              scan_pos;
  logic                              out_credit;
  logic                              emit;
  logic [OutCountW-1:0]              out_count;

  assign chunk = PadWidth'(scan_bits);

  // The layer is split into 64-bit chunks so that the lowest set bit is found
  // per chunk in parallel and the chunk is chosen by a short priority chain.
  for (genvar c = 0; c < Chunks; c++) begin : g_chunk
    assign chunk_any[c]    = (chunk[c] != '0);
    assign chunk_offset[c] = lowest_offset(chunk[c]);
  end

  always_comb begin
    first_chunk = '0;
    for (int c = Chunks - 1; c >= 0; c--) begin
      if (chunk_any[c]) first_chunk = ChunkW'(c);
    end
  end

  always_comb begin
    rest_chunk              = chunk;
    rest_chunk[first_chunk] = chunk[first_chunk] & (chunk[first_chunk] - 1'b1);
  end

  assign scan_rest = STAB_MAX'(rest_chunk);
  assign scan_more = (scan_rest != '0);
  assign scan_pos  = POS_W'({first_chunk, chunk_offset[first_chunk]});

  assign emit      = scan_valid && out_credit;
  assign layer_pop = layer_pop_valid && (!scan_valid || (emit && !scan_more));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      scan_valid <= 1'b0;
    end else if (layer_pop) begin
      scan_valid <= 1'b1;
    end else if (emit && !scan_more) begin
      scan_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (layer_pop) begin
      scan_layer <= layer_head.layer;
      scan_bits  <= layer_head.bits;
    end else if (emit) begin
      scan_bits <= scan_rest;
    end
  end

  // ===========================================================================
  // Vertex fields and last-beat hold
  // ===========================================================================

  logic                      pick_valid;
  logic        [LAYER_W-1:0] pick_layer;
  logic        [  POS_W-1:0] pick_pos;
  cq_vertex_t                pick_vertex;
  logic                      hold_valid;
  cq_vertex_t                hold_vertex;
  logic                      drained;
  logic                      out_push;
  beat_entry_t               out_entry;
  beat_entry_t               out_head;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pick_valid <= 1'b0;
    end else begin
      pick_valid <= emit;
    end
  end

  always_ff @(posedge clk) begin
    if (emit) begin
      pick_layer <= scan_layer;
      pick_pos   <= scan_pos;
    end
  end

  assign pick_vertex = '{
          layer: pick_layer,
          row: RowOfPos[pick_pos],
          k: KOfPos[pick_pos],
          addr: vertex_addr(pick_layer, pick_pos)
      };

  // Every defect waits in the hold register until the next one or the end of
  // the pass is known, so that the last beat can carry last.
  assign drained = running && issue_done && (inflight == '0) && !layer_pop_valid &&
      !scan_valid && !pick_valid;

  always_comb begin
    out_push  = 1'b0;
    out_entry = '{vertex: hold_vertex, empty: 1'b0, last: 1'b0};
    if (pick_valid && hold_valid) begin
      out_push = 1'b1;
    end else if (drained) begin
      out_push       = 1'b1;
      out_entry.last = 1'b1;
      if (!hold_valid) out_entry = '{vertex: '0, empty: 1'b1, last: 1'b1};
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hold_valid <= 1'b0;
    end else if (start) begin
      hold_valid <= 1'b0;
    end else if (pick_valid) begin
      hold_valid <= 1'b1;
    end else if (drained) begin
      hold_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (pick_valid) hold_vertex <= pick_vertex;
  end

  assign out_credit = (out_count + OutCountW'(pick_valid) + OutCountW'(hold_valid)) <
      OutCountW'(OutDepth);

  cq_fifo #(
      .WIDTH($bits(beat_entry_t)),
      .DEPTH(OutDepth)
  ) u_out_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(out_push),
      .push_ready(out_push_ready),
      .push_data (out_entry),
      .pop_valid (out_valid),
      .pop_ready (out_ready),
      .pop_data  (out_head),
      .count     (out_count)
  );

  assign out_vertex = out_head.vertex;
  assign out_empty  = out_head.empty;
  assign out_last   = out_head.last;

  // ===========================================================================
  // Pass state
  // ===========================================================================

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      running <= 1'b0;
      closing <= 1'b0;
    end else begin
      if (start) running <= 1'b1;
      else if (drained) running <= 1'b0;
      if (drained) closing <= 1'b1;
      else if (finished) closing <= 1'b0;
    end
  end

  assign finished = closing && out_valid && out_ready && out_last;

endmodule
