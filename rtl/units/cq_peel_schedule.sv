// =============================================================================
// cq_peel_schedule.sv  Handled check, tree slots and cluster starts
// =============================================================================

module cq_peel_schedule
  import cq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // decode context
    input logic               run,
    input logic [LAYER_W-1:0] commit_layers,

    // defects and their roots, in stream order
    input  logic       defect_valid,
    output logic       defect_ready,
    input  cq_vertex_t defect_vertex,
    input  logic       defect_last,
    input  logic       defect_empty,
    input  logic       root_valid,
    output logic       root_ready,
    input  cq_root_t   root,

    // visited read of the handled check
    output logic check_valid,
    input  logic check_visited,

    // cluster start
    output logic                         start_valid,
    input  logic                         start_ready,
    output logic       [PEEL_SLOT_W-1:0] start_slot,
    output cq_vertex_t                   start_root,
    output cq_root_t                     head_root,

    // head of the checked defects
    output logic               head_pop,
    output logic               head_empty,
    output logic               head_last,
    output logic [LAYER_W-1:0] head_layer,

    // slots, freed as their trees retire
    input  logic                                retire_valid,
    input  logic [PEEL_SLOT_W-1:0]              retire_slot,
    output logic [ PEEL_TREES-1:0]              slot_busy,
    output logic [ PEEL_TREES-1:0][LAYER_W-1:0] slot_layer
);

  // ===========================================================================
  // Local types and sizes
  // ===========================================================================

  localparam int CheckStages = 3;
  localparam int CheckDepth = 4;
  localparam int CheckIndexWidth = $clog2(CheckDepth);
  localparam int CheckCountWidth = $clog2(CheckDepth + 1);
  localparam int HeldWidth = $clog2(CheckStages + CheckDepth + 1);
  localparam int Slots = PEEL_TREES;

  typedef logic [PEEL_SLOT_W-1:0] slot_t;

  typedef struct packed {
    cq_vertex_t vertex;
    logic       last;
    logic       empty;
    logic       buffer;
    logic       handled;
    cq_root_t   root;
  } check_t;

  // ===========================================================================
  // Slots
  // ===========================================================================

  logic [VERTEX_W-1:0] slot_root  [Slots];
  logic [   Slots-1:0] slot_free;
  logic                free_found;

  assign slot_free = ~slot_busy;

  always_comb begin
    start_slot = '0;
    free_found = 1'b0;
    for (int slot = Slots - 1; slot >= 0; slot--) begin
      if (slot_free[slot]) begin
        start_slot = slot_t'(slot);
        free_found = 1'b1;
      end
    end
  end

  logic   [VERTEX_W-1:0] start_cluster;
  logic                  enter_claimed;
  logic                  head_claimed;
  check_t                head;

  // A tree in flight already belongs to the cluster
  always_comb begin
    enter_claimed = 1'b0;
    head_claimed  = 1'b0;
    for (int slot = 0; slot < Slots; slot++) begin
      if (slot_busy[slot] && (slot_root[slot] == root.root)) enter_claimed = 1'b1;
      if (slot_busy[slot] && (slot_root[slot] == head.root.root)) head_claimed = 1'b1;
    end
  end

  assign start_cluster = head.root.root;

  // ===========================================================================
  // Handled check
  // ===========================================================================

  // Defects are checked one per cycle and leave in stream order. A defect is
  // handled when its root table root was visited, or when a tree of the same
  // cluster was in flight at any time between its read and its turn. Trees
  // started meanwhile mark the entries of their cluster.
  check_t                       check_next;
  logic                         check_enter;
  logic   [    CheckStages-1:0] stage_valid_q;
  check_t                       stage_q         [CheckStages];
  check_t                       queue_q         [ CheckDepth];
  logic   [CheckIndexWidth-1:0] queue_write;
  logic   [CheckIndexWidth-1:0] queue_read;
  logic   [CheckCountWidth-1:0] queue_count;
  logic   [      HeldWidth-1:0] check_held;
  logic                         head_valid;
  logic                         head_skip;
  logic                         queue_push;
  check_t                       queue_push_data;

  always_comb begin
    check_held = HeldWidth'(queue_count);
    for (int stage = 0; stage < CheckStages; stage++) begin
      check_held = check_held + HeldWidth'(stage_valid_q[stage]);
    end
  end

  always_comb begin
    check_next         = '0;
    check_next.vertex  = defect_vertex;
    check_next.last    = defect_last;
    check_next.empty   = defect_empty;
    check_next.root    = root;
    check_next.buffer  = !defect_empty && (root.lowest_layer >= commit_layers);
    check_next.handled = !defect_empty && enter_claimed;
  end

  assign check_enter = run && defect_valid
      && (defect_empty || root_valid)
      && (check_held < HeldWidth'(CheckDepth));
  assign check_valid = check_enter && !check_next.empty && !check_next.buffer;
  assign defect_ready = check_enter;
  assign root_ready = check_enter && !defect_empty;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_valid_q <= '0;
    end else begin
      stage_valid_q <= {stage_valid_q[CheckStages-2:0], check_enter};
    end
  end

  // The visited read answers in the last stage, together with its entry
  assign queue_push = stage_valid_q[CheckStages-1];

  always_comb begin
    queue_push_data = stage_q[CheckStages-1];
    if (!queue_push_data.empty && !queue_push_data.buffer && check_visited) begin
      queue_push_data.handled = 1'b1;
    end
    if (start_valid && (queue_push_data.root.root == start_cluster)) begin
      queue_push_data.handled = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    stage_q[0] <= check_next;
    if (start_valid && (check_next.root.root == start_cluster)) stage_q[0].handled <= 1'b1;
    for (int stage = 1; stage < CheckStages; stage++) begin
      stage_q[stage] <= stage_q[stage-1];
      if (start_valid && (stage_q[stage-1].root.root == start_cluster)) begin
        stage_q[stage].handled <= 1'b1;
      end
    end
    for (int entry = 0; entry < CheckDepth; entry++) begin
      if (start_valid && (queue_q[entry].root.root == start_cluster)) begin
        queue_q[entry].handled <= 1'b1;
      end
    end
    if (queue_push) queue_q[queue_write] <= queue_push_data;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queue_write <= '0;
      queue_read  <= '0;
      queue_count <= '0;
    end else begin
      if (queue_push) queue_write <= queue_write + 1'b1;
      if (head_pop) queue_read <= queue_read + 1'b1;
      queue_count <= queue_count + CheckCountWidth'(queue_push) - CheckCountWidth'(head_pop);
    end
  end

  assign head        = queue_q[queue_read];
  assign head_valid  = (queue_count != '0);
  assign head_skip   = head.empty || head.buffer || head.handled || head_claimed;

  // ===========================================================================
  // Cluster start
  // ===========================================================================

  assign start_valid = head_valid && !head_skip && free_found && start_ready;
  assign start_root  = head.root.boundary ? head.root.anchor.vertex : head.vertex;
  assign head_pop    = head_valid && (head_skip || start_valid);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_busy <= '0;
    end else begin
      if (retire_valid) slot_busy[retire_slot] <= 1'b0;
      if (start_valid) slot_busy[start_slot] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (start_valid) begin
      slot_root[start_slot]  <= head.root.root;
      slot_layer[start_slot] <= head.root.lowest_layer;
    end
  end

  assign head_root  = head.root;
  assign head_empty = head.empty;
  assign head_last  = head.last;
  assign head_layer = head.vertex.layer;

`ifdef VERILATOR
  // ===========================================================================
  // Simulation start state
  // ===========================================================================
  // Random start words, as in cq_sram_2p
  initial begin
    longint unsigned stream;
    stream = cq_sim_pkg::start_stream($sformatf("%m.queue_q"));
    for (int entry = 0; entry < CheckDepth; entry++) begin
      queue_q[entry] = ($bits(check_t))'(cq_sim_pkg::start_word(stream, entry, $bits(check_t)));
    end
    stream = cq_sim_pkg::start_stream($sformatf("%m.slot_root"));
    for (int slot = 0; slot < Slots; slot++) begin
      slot_root[slot] = VERTEX_W'(cq_sim_pkg::start_word(stream, slot, VERTEX_W));
    end
  end
`endif

endmodule
