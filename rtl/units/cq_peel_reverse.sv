// =============================================================================
// cq_peel_reverse.sv  Leaf peeling and correction routing of built trees
// =============================================================================

module cq_peel_reverse
  import cq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // decode context
    input logic    [LAYER_W-1:0] commit_layers,
    input cq_top_e               top,
    input logic                  closure,

    // finished trees
    input logic                   built_valid,
    input logic [PEEL_SLOT_W-1:0] built_slot,
    input logic [   VERTEX_W-1:0] built_base,
    input logic [     SIZE_W-1:0] built_size,

    // visit list read port, ahead of the expansion
    output logic                reverse_read,
    output logic [VERTEX_W-1:0] reverse_index,

    // The reverse pass reads all of an entry but its vertex
    /* verilator lint_off UNUSEDSIGNAL */
    input cq_visit_t visit_data,
    /* verilator lint_on UNUSEDSIGNAL */

    // graph query of an odd vertex, answered GRAPH_LATENCY cycles after
    output logic          reverse_query,
    input  logic          graph_rsp_valid,
    input  cq_edge_list_t graph_edges,

    // corrections and carries
    output logic               item_valid,
    input  logic               item_ready,
    output logic               item_carry,
    output logic [LAYER_W-1:0] item_layer,
    output logic [  ROW_W-1:0] item_row,
    output logic [  COL_W-1:0] item_col,
    output logic [  POS_W-1:0] item_pos,

    // tree done, after its last correction is queued
    output logic                   retire_valid,
    output logic [PEEL_SLOT_W-1:0] retire_slot,
    output logic                   busy,

    // root left odd without an anchor edge, for the checker
    output logic root_unpaired
);

  // ===========================================================================
  // Local types and sizes
  // ===========================================================================

  localparam int Slots = PEEL_TREES;
  localparam int QueueCountWidth = $clog2(Slots + 1);
  localparam int OutputDepth = 8;
  localparam int OutputCountWidth = $clog2(OutputDepth + 1);
  localparam int ReverseStages = 6;
  localparam int DataStage = 2;
  localparam int RouteStage = ReverseStages - 1;
  localparam int RecentDepth = 3;
  localparam int WordWidth = $clog2(TOGGLE_WORDS);
  localparam int BitWidth = $clog2(TOGGLE_W);

  typedef logic [VERTEX_W-1:0] index_t;
  typedef logic [WordWidth-1:0] word_t;
  typedef logic [TOGGLE_W-1:0] bits_t;

  typedef struct packed {
    logic [PEEL_SLOT_W-1:0] slot;
    index_t                 base;
    logic [SIZE_W-1:0]      size;
  } tree_t;

  typedef struct packed {
    logic                   valid;
    logic [PEEL_SLOT_W-1:0] slot;
    index_t                 index;
    logic                   root;
  } op_t;

  typedef struct packed {
    logic  valid;
    word_t word;
    bits_t bits;
  } toggle_word_t;

  typedef struct packed {
    logic               carry;
    logic [LAYER_W-1:0] layer;
    logic [ROW_W-1:0]   row;
    logic [COL_W-1:0]   col;
    logic [POS_W-1:0]   pos;
  } item_t;

  function automatic word_t word_of(index_t index);
    return word_t'(index >> BitWidth);
  endfunction

  // ===========================================================================
  // Tree queue
  // ===========================================================================

  tree_t                       queue_head;
  logic                        queue_valid;
  logic                        queue_pop;

  // Watched by the checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic                        queue_push_ready;
  logic  [QueueCountWidth-1:0] queue_count;
  /* verilator lint_on UNUSEDSIGNAL */

  cq_fifo #(
      .WIDTH($bits(tree_t)),
      .DEPTH(Slots)
  ) u_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(built_valid),
      .push_ready(queue_push_ready),
      .push_data ({built_slot, built_base, built_size}),
      .pop_valid (queue_valid),
      .pop_ready (queue_pop),
      .pop_data  (queue_head),
      .count     (queue_count)
  );

  // ===========================================================================
  // Issue
  // ===========================================================================

  logic                                 active;
  logic   [            PEEL_SLOT_W-1:0] active_slot;
  index_t                               active_base;
  index_t                               next_index;
  logic                                 issue;
  logic                                 issue_root;
  op_t    [          ReverseStages-1:0] stages_q;
  logic   [       OutputCountWidth-1:0] output_count;
  logic   [$clog2(ReverseStages+1)-1:0] in_flight;

  always_comb begin
    in_flight = '0;
    for (int stage = 0; stage < ReverseStages; stage++) begin
      in_flight = in_flight + ($clog2(ReverseStages + 1))'(stages_q[stage].valid);
    end
  end

  // Vertices leave in reverse visit order, one per cycle, and every vertex
  // in flight holds a place in the output FIFO.
  assign issue = active
      && ((OutputCountWidth + 1)'(output_count) + (OutputCountWidth + 1)'(in_flight)
          < (OutputCountWidth + 1)'(OutputDepth));
  assign issue_root = (next_index == active_base);
  assign queue_pop = queue_valid && (!active || (issue && issue_root));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active <= 1'b0;
    end else if (queue_pop) begin
      active <= 1'b1;
    end else if (issue && issue_root) begin
      active <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (queue_pop) begin
      active_slot <= queue_head.slot;
      active_base <= queue_head.base;
      next_index  <= queue_head.base + index_t'(queue_head.size) - 1'b1;
    end else if (issue) begin
      next_index <= next_index - 1'b1;
    end
  end

  assign reverse_read  = issue;
  assign reverse_index = next_index;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stages_q <= '0;
    end else begin
      stages_q[0].valid           <= issue;
      stages_q[0].slot            <= active_slot;
      stages_q[0].index           <= next_index;
      stages_q[0].root            <= issue_root;
      stages_q[ReverseStages-1:1] <= stages_q[ReverseStages-2:0];
    end
  end

  // ===========================================================================
  // Toggle words
  // ===========================================================================

  // Parity pushed up to a parent is kept in words of TOGGLE_W bits. Parents
  // are flushed in falling visit order, so a word is written once per tree
  // from the combining register. Words not written for the current tree read
  // as zero, as their valid bits are cleared when a tree ends.
  logic                            toggle_read_next;
  logic                            toggle_read_q;
  word_t                           toggle_read_addr_q;
  bits_t                           toggle_data;
  logic                            toggle_write_q;
  word_t                           toggle_write_addr_q;
  bits_t                           toggle_write_data_q;
  logic         [TOGGLE_WORDS-1:0] word_valid;
  toggle_word_t                    combine_q;
  toggle_word_t [ RecentDepth-1:0] recent_q;

  cq_sram_2p #(
      .WORDS    (TOGGLE_WORDS),
      .WIDTH    (TOGGLE_W),
      .NEXT_READ(1'b1)
  ) u_toggle (
      .clk              (clk),
      .next_read_enable (toggle_read_next),
      .next_read_address(word_of(next_index)),
      .read_enable      (toggle_read_q),
      .read_address     (toggle_read_addr_q),
      .read_data        (toggle_data),
      .write_enable     (toggle_write_q),
      .write_address    (toggle_write_addr_q),
      .write_data       (toggle_write_data_q)
  );

  // The reset is part of the read that the RAM takes a cycle ahead
  assign toggle_read_next = rst_n && issue;

  always_ff @(posedge clk) begin
    toggle_read_q      <= toggle_read_next;
    toggle_read_addr_q <= word_of(next_index);
  end

  // ===========================================================================
  // Parity
  // ===========================================================================

  // The slot of an op is read in the last stage only
  /* verilator lint_off UNUSEDSIGNAL */
  op_t                   data_op;
  /* verilator lint_on UNUSEDSIGNAL */
  word_t                 data_word;
  logic   [BitWidth-1:0] data_bit;
  logic                  toggled;
  index_t                pending_parent;
  logic                  pending_valid;
  logic                  pending_odd;
  logic                  children_odd;
  logic                  vertex_odd;
  logic                  flush;
  word_t                 flush_word;
  logic   [BitWidth-1:0] flush_bit;
  logic                  combine_hit;
  logic                  write_out;

  assign data_op   = stages_q[DataStage];
  assign data_word = word_of(data_op.index);
  assign data_bit  = data_op.index[BitWidth-1:0];

  // The combining register comes first, then words written after the read
  // was issued, then the RAM
  always_comb begin
    toggled = word_valid[data_word] && toggle_data[data_bit];
    for (int slot = RecentDepth - 1; slot >= 0; slot--) begin
      if (recent_q[slot].valid && (recent_q[slot].word == data_word)) begin
        toggled = recent_q[slot].bits[data_bit];
      end
    end
    if (combine_q.valid && (combine_q.word == data_word)) toggled = combine_q.bits[data_bit];
  end

  // Children of one parent are contiguous in the visit list, so a single
  // accumulator collects them. It is flushed when the parent changes, and
  // the parent picks it up when its own turn comes.
  assign children_odd = pending_valid && (pending_parent == data_op.index) && pending_odd;
  assign vertex_odd = visit_data.defect ^ children_odd ^ toggled;
  assign flush = data_op.valid && !data_op.root && pending_valid && pending_odd
      && (pending_parent != data_op.index) && (pending_parent != visit_data.parent);
  assign flush_word = word_of(pending_parent);
  assign flush_bit = pending_parent[BitWidth-1:0];
  assign combine_hit = combine_q.valid && (combine_q.word == flush_word);
  assign write_out = flush && combine_q.valid && !combine_hit;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending_valid <= 1'b0;
      pending_odd   <= 1'b0;
    end else if (data_op.valid) begin
      if (data_op.root) begin
        pending_valid <= 1'b0;
      end else if (pending_valid && (pending_parent == visit_data.parent)) begin
        pending_odd <= pending_odd ^ vertex_odd;
      end else begin
        pending_valid <= 1'b1;
        pending_odd   <= vertex_odd;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (data_op.valid && !data_op.root
        && !(pending_valid && (pending_parent == visit_data.parent))) begin
      pending_parent <= visit_data.parent;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      combine_q      <= '0;
      recent_q       <= '0;
      word_valid     <= '0;
      toggle_write_q <= 1'b0;
    end else begin
      toggle_write_q            <= write_out;
      recent_q[0].valid         <= write_out;
      recent_q[0].word          <= combine_q.word;
      recent_q[0].bits          <= combine_q.bits;
      recent_q[RecentDepth-1:1] <= recent_q[RecentDepth-2:0];
      if (write_out) word_valid[combine_q.word] <= 1'b1;
      if (flush) begin
        combine_q.valid <= 1'b1;
        combine_q.word <= flush_word;
        combine_q.bits  <= combine_hit ? (combine_q.bits | (bits_t'(1) << flush_bit))
                                       : (bits_t'(1) << flush_bit);
      end

      // One-cycle clear at the root, so the next tree starts from zero
      if (data_op.valid && data_op.root) begin
        combine_q  <= '0;
        recent_q   <= '0;
        word_valid <= '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (write_out) begin
      toggle_write_addr_q <= combine_q.word;
      toggle_write_data_q <= combine_q.bits;
    end
  end

  // ===========================================================================
  // Routing
  // ===========================================================================

  logic           [RouteStage:DataStage+1] query_q;
  cq_local_edge_e                          edge_index_q[RouteStage:DataStage+1];

  assign reverse_query = data_op.valid && vertex_odd && visit_data.edge_valid;
  assign root_unpaired = data_op.valid && data_op.root && vertex_odd && !visit_data.edge_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      query_q <= '0;
    end else begin
      query_q[DataStage+1] <= reverse_query;
      for (int stage = DataStage + 2; stage <= RouteStage; stage++) begin
        query_q[stage] <= query_q[stage-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    edge_index_q[DataStage+1] <= visit_data.edge_index;
    for (int stage = DataStage + 2; stage <= RouteStage; stage++) begin
      edge_index_q[stage] <= edge_index_q[stage-1];
    end
  end

  // Routing reads only the kind, layer, qubit and position of the edge
  /* verilator lint_off UNUSEDSIGNAL */
  cq_edge_t correction_edge;
  logic     output_push_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  item_t    item_next;
  logic     item_push;
  logic     top_carry;

  always_comb begin
    correction_edge = '0;
    for (int index = 0; index < LOCAL_EDGES; index++) begin
      if (edge_index_q[RouteStage] == cq_local_edge_e'(index)) correction_edge = graph_edges[index];
    end
  end

  assign top_carry = (top == TOP_OPEN_CARRY);

  always_comb begin
    item_next       = '0;
    item_next.layer = correction_edge.lower_layer;
    item_next.row   = correction_edge.qubit_row;
    item_next.col   = correction_edge.qubit_col;
    item_next.pos   = correction_edge.pos;
    item_push       = 1'b0;
    if (!correction_edge.time_edge) begin
      item_push = (correction_edge.lower_layer < commit_layers);
    end else if (correction_edge.boundary) begin
      item_next.carry = 1'b1;
      item_push       = top_carry;
    end else begin
      item_next.carry = 1'b1;
      item_push       = !closure && (correction_edge.lower_layer + 1'b1 == commit_layers);
    end
    item_push = item_push && graph_rsp_valid && query_q[RouteStage];
  end

  item_t item_pop_data;

  cq_fifo #(
      .WIDTH($bits(item_t)),
      .DEPTH(OutputDepth)
  ) u_output (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(item_push),
      .push_ready(output_push_ready),
      .push_data (item_next),
      .pop_valid (item_valid),
      .pop_ready (item_ready),
      .pop_data  (item_pop_data),
      .count     (output_count)
  );

  assign item_carry   = item_pop_data.carry;
  assign item_layer   = item_pop_data.layer;
  assign item_row     = item_pop_data.row;
  assign item_col     = item_pop_data.col;
  assign item_pos     = item_pop_data.pos;

  // ===========================================================================
  // Status
  // ===========================================================================

  // The root leaves the last stage in the cycle its correction is pushed
  assign retire_valid = stages_q[RouteStage].valid && stages_q[RouteStage].root;
  assign retire_slot  = stages_q[RouteStage].slot;
  assign busy         = active || queue_valid || (in_flight != '0) || item_valid;

endmodule
