// =============================================================================
// engine_wrap.sv  Both decoding engines with flat ports for the testbench
// =============================================================================

module engine_wrap
  import cq_pkg::*;
#(
    parameter int EVENT_DEPTH = 512
) (
    input logic clk,
    input logic rst_n,
    input logic graph_select,

    // configuration bank placed at index bank_select, its inverse in the other
    input logic                                              bank_select,
    input logic [   DIST_W-1:0]                              distance,
    input logic [   DIST_W-1:0]                              window,
    input logic [   GRAPHS-1:0][QUBIT_MAX-1:0][WEIGHT_W-1:0] spatial_class,
    input logic [   GRAPHS-1:0][ STAB_MAX-1:0][WEIGHT_W-1:0] time_class,
    input logic [   GRAPHS-1:0][ STAB_MAX-1:0]               dead_stab,
    input logic [QUBIT_MAX-1:0]                              dead_qubit,

    // window geometry on every defect beat
    input logic               geo_bank,
    input logic [ DIST_W-1:0] geo_distance,
    input logic [LAYER_W-1:0] geo_layers,
    input logic [LAYER_W-1:0] geo_commit_layers,
    input logic [        1:0] geo_top,
    input logic               geo_closure,

    // defect streams
    input  logic                grow_valid,
    output logic                grow_ready,
    input  logic                peel_valid,
    output logic                peel_ready,
    input  logic [ LAYER_W-1:0] vertex_layer,
    input  logic [   ROW_W-1:0] vertex_row,
    input  logic [  KIDX_W-1:0] vertex_k,
    input  logic [VERTEX_W-1:0] vertex_address,
    input  logic                stream_empty,
    input  logic                stream_last,
    output logic                grow_done,
    output logic                peel_done,

    // corrections, release and carries
    output logic               correction_valid,
    input  logic               correction_ready,
    output logic [LAYER_W-1:0] correction_layer,
    output logic [  ROW_W-1:0] correction_row,
    output logic [  COL_W-1:0] correction_col,
    output logic [LAYER_W-1:0] final_layers,
    output logic               correction_done,
    output logic               carry_valid,
    input  logic               carry_ready,
    output logic [  POS_W-1:0] carry_pos,

    // observation
    output logic [    STEP_W-1:0] steps,
    output logic [GROW_LANES-1:0] uf_lane_fire,
    output logic                  uf_peel_fire,
    output logic                  init_done,
    output logic [          15:0] event_depth
);

  // ---------------------------------------------------------------------------
  // Banks
  // ---------------------------------------------------------------------------
  cq_bank_if bank_if ();
  cq_bank_t bank_value;

  always_comb begin
    bank_value               = '0;
    bank_value.distance      = distance;
    bank_value.window        = window;
    bank_value.spatial_class = spatial_class;
    bank_value.time_class    = time_class;
    bank_value.dead_stab     = dead_stab;
    bank_value.dead_qubit    = dead_qubit;
  end

  always_comb begin
    bank_if.bank[0] = bank_select ? ~bank_value : bank_value;
    bank_if.bank[1] = bank_select ? bank_value : ~bank_value;
  end

  assign bank_if.active_bank = !bank_select;
  assign bank_if.epoch       = '0;

  // ---------------------------------------------------------------------------
  // Engines, one per graph
  // ---------------------------------------------------------------------------
  cq_geometry_t geometry;

  always_comb begin
    geometry               = '0;
    geometry.bank          = geo_bank;
    geometry.distance      = geo_distance;
    geometry.layers        = geo_layers;
    geometry.commit_layers = geo_commit_layers;
    geometry.top           = cq_top_e'(geo_top);
    geometry.closure       = geo_closure;
  end

  cq_defect_if grow_defect_if[GRAPHS] ();
  cq_defect_if peel_defect_if[GRAPHS] ();
  cq_carry_if carry_if[GRAPHS] ();
  cq_graph_if graph_if[GRAPHS] ();
  cq_uf_if uf_if[GRAPHS] ();
  cq_edge_if edge_if[GRAPHS] ();
  cq_correction_if correction_if[GRAPHS] ();

  logic [GRAPHS-1:0]                 grow_ready_g;
  logic [GRAPHS-1:0]                 peel_ready_g;
  logic [GRAPHS-1:0]                 grow_done_g;
  logic [GRAPHS-1:0]                 peel_done_g;
  logic [GRAPHS-1:0]                 correction_valid_g;
  logic [GRAPHS-1:0][   LAYER_W-1:0] correction_layer_g;
  logic [GRAPHS-1:0][     ROW_W-1:0] correction_row_g;
  logic [GRAPHS-1:0][     COL_W-1:0] correction_col_g;
  logic [GRAPHS-1:0][   LAYER_W-1:0] final_layers_g;
  logic [GRAPHS-1:0]                 correction_done_g;
  logic [GRAPHS-1:0]                 carry_valid_g;
  logic [GRAPHS-1:0][     POS_W-1:0] carry_pos_g;
  logic [GRAPHS-1:0][    STEP_W-1:0] steps_g;
  logic [GRAPHS-1:0][GROW_LANES-1:0] lane_fire_g;
  logic [GRAPHS-1:0]                 peel_fire_g;
  logic [GRAPHS-1:0]                 init_done_g;

  for (genvar g = 0; g < GRAPHS; g++) begin : g_engine
    logic selected;
    assign selected                       = graph_select == 1'(g);

    // defect streams from the testbench
    assign grow_defect_if[g].valid        = grow_valid && selected;
    assign grow_defect_if[g].geometry     = geometry;
    assign grow_defect_if[g].vertex.layer = vertex_layer;
    assign grow_defect_if[g].vertex.row   = vertex_row;
    assign grow_defect_if[g].vertex.k     = vertex_k;
    assign grow_defect_if[g].vertex.addr  = vertex_address;
    assign grow_defect_if[g].empty        = stream_empty;
    assign grow_defect_if[g].last         = stream_last;
    assign grow_ready_g[g]                = grow_defect_if[g].ready;
    assign grow_done_g[g]                 = grow_defect_if[g].done;

    assign peel_defect_if[g].valid        = peel_valid && selected;
    assign peel_defect_if[g].geometry     = geometry;
    assign peel_defect_if[g].vertex.layer = vertex_layer;
    assign peel_defect_if[g].vertex.row   = vertex_row;
    assign peel_defect_if[g].vertex.k     = vertex_k;
    assign peel_defect_if[g].vertex.addr  = vertex_address;
    assign peel_defect_if[g].empty        = stream_empty;
    assign peel_defect_if[g].last         = stream_last;
    assign peel_ready_g[g]                = peel_defect_if[g].ready;
    assign peel_done_g[g]                 = peel_defect_if[g].done;

    // frame and window sides
    assign correction_if[g].ready         = correction_ready && selected;
    assign correction_valid_g[g]          = correction_if[g].valid;
    assign correction_layer_g[g]          = correction_if[g].layer;
    assign correction_row_g[g]            = correction_if[g].qubit_row;
    assign correction_col_g[g]            = correction_if[g].qubit_col;
    assign final_layers_g[g]              = correction_if[g].final_layers;
    assign correction_done_g[g]           = correction_if[g].done;

    assign carry_if[g].ready              = carry_ready && selected;
    assign carry_valid_g[g]               = carry_if[g].valid;
    assign carry_pos_g[g]                 = carry_if[g].pos;

    assign steps_g[g]                     = edge_if[g].steps;
    assign lane_fire_g[g]                 = uf_if[g].lane_valid & uf_if[g].lane_ready;
    assign peel_fire_g[g]                 = uf_if[g].peel_valid && uf_if[g].peel_ready;
    assign init_done_g[g]                 = uf_if[g].init_done;

    cq_graph #(
        .GRAPH(cq_graph_e'(g))
    ) u_graph (
        .clk     (clk),
        .rst_n   (rst_n),
        .bank_if (bank_if.user),
        .graph_if(graph_if[g].graph)
    );

    cq_uf u_uf (
        .clk  (clk),
        .rst_n(rst_n),
        .uf_if(uf_if[g].uf)
    );

    cq_grow #(
        .GRAPH      (cq_graph_e'(g)),
        .EVENT_DEPTH(EVENT_DEPTH)
    ) u_grow (
        .clk      (clk),
        .rst_n    (rst_n),
        .defect_if(grow_defect_if[g].engine),
        .graph_if (graph_if[g].grow),
        .uf_if    (uf_if[g].grow),
        .edge_if  (edge_if[g].grow)
    );

    cq_peel #(
        .GRAPH(cq_graph_e'(g))
    ) u_peel (
        .clk          (clk),
        .rst_n        (rst_n),
        .defect_if    (peel_defect_if[g].engine),
        .graph_if     (graph_if[g].peel),
        .uf_if        (uf_if[g].peel),
        .edge_if      (edge_if[g].peel),
        .correction_if(correction_if[g].peel),
        .carry_if     (carry_if[g].peel)
    );
  end

  // ---------------------------------------------------------------------------
  // Selected graph to the testbench
  // ---------------------------------------------------------------------------
  assign grow_ready       = grow_ready_g[graph_select];
  assign peel_ready       = peel_ready_g[graph_select];
  assign grow_done        = grow_done_g[graph_select];
  assign peel_done        = peel_done_g[graph_select];
  assign correction_valid = correction_valid_g[graph_select];
  assign correction_layer = correction_layer_g[graph_select];
  assign correction_row   = correction_row_g[graph_select];
  assign correction_col   = correction_col_g[graph_select];
  assign final_layers     = final_layers_g[graph_select];
  assign correction_done  = correction_done_g[graph_select];
  assign carry_valid      = carry_valid_g[graph_select];
  assign carry_pos        = carry_pos_g[graph_select];
  assign steps            = steps_g[graph_select];
  assign uf_lane_fire     = lane_fire_g[graph_select];
  assign uf_peel_fire     = peel_fire_g[graph_select];
  assign init_done        = &init_done_g;
  assign event_depth      = 16'(EVENT_DEPTH);

  // ---------------------------------------------------------------------------
  // Support table load
  // ---------------------------------------------------------------------------
  // Counted over both graphs to the end of the test and printed when the
  // testbench closes the model. The growth state is read as the code that
  // engine_state_code.sv gives it, not as the enum value of cq_grow.
  localparam logic [3:0] GrowStateSweep = 4'd0;
  localparam logic [3:0] GrowStatePass = 4'd5;

  longint unsigned pass_cycles [GRAPHS];
  longint unsigned token_cycles[GRAPHS];
  longint unsigned edge_updates[GRAPHS];
  longint unsigned bank_waits  [GRAPHS];
  longint unsigned sweep_cycles[GRAPHS];
  longint unsigned phase_cycles[GRAPHS] [9];

  for (genvar g = 0; g < GRAPHS; g++) begin : g_load
    logic [GROW_LANES-1:0] reads;
    logic [GROW_LANES-1:0] granted;

    assign reads   = g_engine[g].u_grow.u_datapath.token_valid & g_engine[g].u_grow.u_datapath.token_read;
    assign granted = reads & g_engine[g].u_grow.u_datapath.token_ready;

    logic [3:0] grow_state;

    assign grow_state = g_engine[g].u_grow.u_state_code.code;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        pass_cycles[g]  <= 0;
        token_cycles[g] <= 0;
        edge_updates[g] <= 0;
        bank_waits[g]   <= 0;
        sweep_cycles[g] <= 0;
        for (int phase = 0; phase < 9; phase++) phase_cycles[g][phase] <= 0;
      end else begin
        if (grow_state < 4'd9) phase_cycles[g][grow_state] <= phase_cycles[g][grow_state] + 1;
        if (grow_state == GrowStateSweep) sweep_cycles[g] <= sweep_cycles[g] + 1;
        if (grow_state == GrowStatePass) pass_cycles[g] <= pass_cycles[g] + 1;
        if (reads != '0) token_cycles[g] <= token_cycles[g] + 1;
        edge_updates[g] <= edge_updates[g] + longint'($countones(granted));
        if (g_engine[g].u_grow.scan_credit) begin
          bank_waits[g] <= bank_waits[g] + longint'($countones(reads & ~granted));
        end
      end
    end
  end

  final begin
    longint unsigned passes;
    longint unsigned reading;
    longint unsigned updates;
    longint unsigned waits;
    passes  = pass_cycles[0] + pass_cycles[1];
    reading = token_cycles[0] + token_cycles[1];
    updates = edge_updates[0] + edge_updates[1];
    waits   = bank_waits[0] + bank_waits[1];
    if (passes != 0 && reading != 0) begin
      $display(
          "  support: sweep %0d cycles, %0d edge updates, %.2f per pass cycle, %.2f per cycle with a read, %0d bank waits",
          sweep_cycles[0], updates, real'(updates) / real'(passes),
          real'(updates) / real'(reading), waits);
      $display("  grow phases: load %0d, check %0d, pass %0d, union %0d, scan %0d cycles",
               phase_cycles[0][3] + phase_cycles[1][3], phase_cycles[0][4] + phase_cycles[1][4],
               phase_cycles[0][5] + phase_cycles[1][5], phase_cycles[0][6] + phase_cycles[1][6],
               phase_cycles[0][7] + phase_cycles[1][7]);
    end
  end

endmodule
