// =============================================================================
// cq_pkg.sv  Widths, structs and enums shared by every unit
// =============================================================================

`ifndef CQ_MAX_DISTANCE
`define CQ_MAX_DISTANCE 17
`endif

package cq_pkg;

  // ---------------------------------------------------------------------------
  // Build size
  // ---------------------------------------------------------------------------
  localparam int MAX_DISTANCE = `CQ_MAX_DISTANCE;
  localparam int MIN_DISTANCE = 3;
  localparam int HALF_MAX = (MAX_DISTANCE - 1) / 2;
  localparam int STAB_MAX = (MAX_DISTANCE * MAX_DISTANCE - 1) / 2;
  localparam int QUBIT_MAX = MAX_DISTANCE * MAX_DISTANCE;
  localparam int LAYER_MAX = 2 * MAX_DISTANCE;
  localparam int RING_SLICES = 4 * MAX_DISTANCE;
  localparam int WINDOW_ENTRIES = 3;
  localparam int VERTEX_MAX = LAYER_MAX * STAB_MAX;
  localparam int SPATIAL_EDGES = LAYER_MAX * QUBIT_MAX;
  localparam int TIME_EDGES = LAYER_MAX * STAB_MAX;
  localparam int EDGE_MAX = SPATIAL_EDGES + TIME_EDGES;
  localparam int GRAPHS = 2;
  localparam int GROW_LANES = 4;
  localparam int LOCAL_EDGES = 6;

  // ---------------------------------------------------------------------------
  // Field widths
  // ---------------------------------------------------------------------------
  localparam int DIST_W = $clog2(MAX_DISTANCE + 1);
  localparam int ROW_W = $clog2(MAX_DISTANCE + 1);
  localparam int COL_W = $clog2(MAX_DISTANCE + 1);
  localparam int KIDX_W = $clog2(HALF_MAX + 1);
  localparam int POS_W = $clog2(STAB_MAX);
  localparam int QUBIT_W = $clog2(QUBIT_MAX);
  localparam int LAYER_W = $clog2(LAYER_MAX + 1);
  localparam int RING_W = $clog2(RING_SLICES + 1);
  localparam int WINDOW_SLOT_W = $clog2(WINDOW_ENTRIES);
  localparam int WINDOW_COUNT_W = $clog2(WINDOW_ENTRIES + 1);
  localparam int VERTEX_W = $clog2(VERTEX_MAX);
  localparam int EDGE_W = $clog2(EDGE_MAX);
  localparam int WEIGHT_W = 2;
  localparam int SUPPORT_W = 4;
  localparam int STEP_W = 8;
  localparam int PASS_W = 8;
  localparam int SIZE_W = VERTEX_W + 1;

  // ---------------------------------------------------------------------------
  // Streams and records
  // ---------------------------------------------------------------------------
  localparam int BEAT_W = 64;
  localparam int TUSER_W = 34;
  localparam int ROUND_W = 32;
  localparam int EPOCH_W = 8;
  localparam int STATUS_W = 8;
  localparam int STAB_BEATS = (STAB_MAX + BEAT_W - 1) / BEAT_W;
  localparam int PACKET_BEATS = 2 * STAB_BEATS;
  localparam int HEADER_W = 50;
  localparam int RECORD_BITS = HEADER_W + 2 * QUBIT_MAX;
  localparam int RECORD_BEATS = (RECORD_BITS + BEAT_W - 1) / BEAT_W;
  localparam int BEAT_IDX_W = $clog2(RECORD_BEATS + 1);

  localparam int TUSER_FINAL = 32;
  localparam int TUSER_ERASURE = 33;

  localparam int HEADER_ROUND_LSB = 0;
  localparam int HEADER_EPOCH_LSB = 32;
  localparam int HEADER_STATUS_LSB = 40;
  localparam int HEADER_LOGICAL_X = 48;
  localparam int HEADER_LOGICAL_Z = 49;

  // ---------------------------------------------------------------------------
  // Buffers
  // ---------------------------------------------------------------------------
  localparam int POOL_DEPTH = 64;
  localparam int POOL_W = $clog2(POOL_DEPTH);
  // Free slots that end a shed run of dropped rounds
  localparam int POOL_RESUME = POOL_DEPTH / 2;
  localparam int DESC_DEPTH = 80;
  // Words of the descriptor RAM: DESC_DEPTH descriptors and the pieces of
  // dropped runs split at window tops. 256 words fill the macros that 80
  // already take.
  localparam int DESC_WORDS = 256;
  localparam int HOLE_COUNT_W = 16;
  localparam int GAP_LIMIT = 64;
  localparam int STAMP_W = 32;
  localparam int FRAME_BUFFERS = 2;
  localparam int FRAME_WORDS = FRAME_BUFFERS * LAYER_MAX * RECORD_BEATS;

  // ---------------------------------------------------------------------------
  // Graph identity
  // ---------------------------------------------------------------------------
  // The X-stabilizer graph corrects the Z frame and the Z graph the X frame
  typedef enum logic {
    GRAPH_X = 1'b0,
    GRAPH_Z = 1'b1
  } cq_graph_e;

  // ---------------------------------------------------------------------------
  // Status byte of a record
  // ---------------------------------------------------------------------------
  localparam int STATUS_GAP = 0;
  localparam int STATUS_DISCARD = 1;
  localparam int STATUS_HOLE = 2;
  localparam int STATUS_SPAN = 3;
  localparam int STATUS_TRANSITION = 4;
  localparam int STATUS_CLOSURE = 5;
  localparam int STATUS_FINAL = 6;

  // ---------------------------------------------------------------------------
  // Configuration bank
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [DIST_W-1:0]                              distance;
    logic [DIST_W-1:0]                              window;
    logic [GRAPHS-1:0][QUBIT_MAX-1:0][WEIGHT_W-1:0] spatial_class;
    logic [GRAPHS-1:0][STAB_MAX-1:0][WEIGHT_W-1:0]  time_class;
    logic [GRAPHS-1:0][STAB_MAX-1:0]                dead_stab;
    logic [QUBIT_MAX-1:0]                           dead_qubit;
    logic [QUBIT_MAX-1:0]                           cut_xframe;
    logic [QUBIT_MAX-1:0]                           cut_zframe;
    logic [GRAPHS-1:0][STAB_MAX-1:0]                valid_activation;
    logic [GRAPHS-1:0][STAB_MAX-1:0]                valid_prep;
  } cq_bank_t;

  typedef enum logic [3:0] {
    REJECT_NONE     = 4'd0,
    REJECT_DISTANCE = 4'd1,
    REJECT_WINDOW   = 4'd2,
    REJECT_MASK     = 4'd3,
    REJECT_CUT      = 4'd4,
    REJECT_PENDING  = 4'd5,
    REJECT_LATE     = 4'd6,
    REJECT_BUSY     = 4'd7,
    REJECT_SUSTAIN  = 4'd8
  } cq_reject_e;

  // ---------------------------------------------------------------------------
  // Sustained windows
  // ---------------------------------------------------------------------------
  // Indexed by the 5-bit distance field of a bank. Even and out-of-range
  // distances read 0, because they are rejected before this check.
  localparam int SUSTAIN_ENTRIES = 32;
  localparam int SUSTAIN_W = 5;

  typedef logic [SUSTAIN_ENTRIES-1:0][SUSTAIN_W-1:0] cq_sustain_table_t;

  function automatic cq_sustain_table_t sustain_table();
    cq_sustain_table_t table_value;
    table_value     = '0;
    table_value[3]  = SUSTAIN_W'(3);
    table_value[5]  = SUSTAIN_W'(5);
    table_value[7]  = SUSTAIN_W'(7);
    table_value[9]  = SUSTAIN_W'(9);
    table_value[11] = SUSTAIN_W'(11);
    table_value[13] = SUSTAIN_W'(13);
    table_value[15] = SUSTAIN_W'(15);
    table_value[17] = SUSTAIN_W'(17);
    return table_value;
  endfunction

  localparam cq_sustain_table_t SUSTAIN_WINDOW_MIN = sustain_table();

  typedef enum logic [1:0] {
    ARM_IDLE       = 2'd0,
    ARM_VALIDATING = 2'd1,
    ARM_PENDING    = 2'd2
  } cq_arm_state_e;

  // ---------------------------------------------------------------------------
  // Round descriptors
  // ---------------------------------------------------------------------------
  // Flags carried from ingress; the window adds CLOSURE
  typedef struct packed {
    logic [ROUND_W-1:0]      round;
    logic [EPOCH_W-1:0]      epoch;
    logic                    bank;
    logic [DIST_W-1:0]       distance;
    logic [POOL_W-1:0]       slot;
    logic                    hole;
    logic [HOLE_COUNT_W-1:0] hole_count;
    logic [STATUS_W-1:0]     flags;
    logic [STAMP_W-1:0]      stamp;
  } cq_desc_t;

  typedef struct packed {
    logic [ROUND_W-1:0]  round;
    logic [EPOCH_W-1:0]  epoch;
    logic                bank;
    logic [DIST_W-1:0]   distance;
    logic [STATUS_W-1:0] flags;
    logic [STAMP_W-1:0]  stamp;
  } cq_round_t;

  // ---------------------------------------------------------------------------
  // Window geometry of one decode
  // ---------------------------------------------------------------------------
  typedef enum logic [1:0] {
    TOP_CLOSED       = 2'd0,
    TOP_OPEN_DISCARD = 2'd1,
    TOP_OPEN_CARRY   = 2'd2
  } cq_top_e;

  typedef struct packed {
    logic               bank;
    logic [DIST_W-1:0]  distance;
    logic [LAYER_W-1:0] layers;
    logic [LAYER_W-1:0] commit_layers;
    cq_top_e            top;
    logic               closure;
  } cq_geometry_t;

  // ---------------------------------------------------------------------------
  // Vertices and edges
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [LAYER_W-1:0]  layer;
    logic [ROW_W-1:0]    row;
    logic [KIDX_W-1:0]   k;
    logic [VERTEX_W-1:0] addr;
  } cq_vertex_t;

  typedef enum logic [2:0] {
    EDGE_NW   = 3'd0,
    EDGE_NE   = 3'd1,
    EDGE_SW   = 3'd2,
    EDGE_SE   = 3'd3,
    EDGE_DOWN = 3'd4,
    EDGE_UP   = 3'd5
  } cq_local_edge_e;

  typedef struct packed {
    logic                present;
    logic                time_edge;
    logic                boundary;
    cq_vertex_t          neighbor;
    logic [EDGE_W-1:0]   addr;
    logic [WEIGHT_W-1:0] weight;
    logic                dead;
    logic [ROW_W-1:0]    qubit_row;
    logic [COL_W-1:0]    qubit_col;
    logic [LAYER_W-1:0]  lower_layer;
    logic [POS_W-1:0]    pos;
  } cq_edge_t;

  typedef cq_edge_t [LOCAL_EDGES-1:0] cq_edge_list_t;

  // ---------------------------------------------------------------------------
  // Peeling
  // ---------------------------------------------------------------------------
  localparam int PEEL_TREES = 8;
  localparam int PEEL_SLOT_W = $clog2(PEEL_TREES);
  localparam int TOGGLE_W = 8;
  localparam int TOGGLE_WORDS = (VERTEX_MAX + TOGGLE_W - 1) / TOGGLE_W;

  typedef struct packed {
    cq_vertex_t          vertex;
    logic [VERTEX_W-1:0] parent;
    logic                edge_valid;
    cq_local_edge_e      edge_index;
    logic                defect;
  } cq_visit_t;

  // ---------------------------------------------------------------------------
  // Union-find requests
  // ---------------------------------------------------------------------------
  typedef enum logic [1:0] {
    UF_FIND     = 2'd0,
    UF_DEFECT   = 2'd1,
    UF_UNION    = 2'd2,
    UF_BOUNDARY = 2'd3
  } cq_uf_op_e;

  typedef struct packed {
    logic           valid;
    cq_vertex_t     vertex;
    cq_local_edge_e edge_index;
  } cq_anchor_t;

  typedef struct packed {
    logic [VERTEX_W-1:0] root;
    logic [SIZE_W-1:0]   size;
    logic                parity;
    logic                boundary;
    cq_anchor_t          anchor;
    logic [LAYER_W-1:0]  lowest_layer;
    logic [LAYER_W-1:0]  low_defect;
  } cq_root_t;

  typedef struct packed {
    cq_uf_op_e           op;
    cq_vertex_t          a;
    cq_vertex_t          b;
    cq_local_edge_e      edge_index;
    logic [PASS_W-1:0]   pass;
    logic                hint_valid;
    logic [VERTEX_W-1:0] hint;
  } cq_uf_req_t;

  typedef struct packed {
    logic              member;
    logic              defect;
    cq_root_t          root;
    logic              joined;
    logic signed [2:0] active_delta;
    logic              grow_active;
  } cq_uf_rsp_t;

  // ---------------------------------------------------------------------------
  // Register map (byte addresses)
  // ---------------------------------------------------------------------------
  localparam int APB_ADDR_W = 12;
  localparam logic [31:0] ID_VALUE = 32'h4351_4543;

  localparam logic [11:0] REG_ID = 12'h000;
  localparam logic [11:0] REG_PARAM = 12'h004;
  localparam logic [11:0] REG_CTRL = 12'h008;
  localparam logic [11:0] REG_ACT_ROUND = 12'h00C;
  localparam logic [11:0] REG_ARM_STATUS = 12'h010;
  localparam logic [11:0] REG_EPOCH = 12'h014;
  localparam logic [11:0] REG_ERR_STATUS = 12'h020;
  localparam logic [11:0] REG_IRQ_ENABLE = 12'h024;
  localparam logic [11:0] REG_CNT_ACCEPTED = 12'h030;
  localparam logic [11:0] REG_CNT_RECORDS = 12'h034;
  localparam logic [11:0] REG_CNT_DROPPED = 12'h038;
  localparam logic [11:0] REG_CNT_DISCARDED = 12'h03C;
  localparam logic [11:0] REG_WORST_BACKLOG = 12'h040;
  localparam logic [11:0] REG_WORST_LATENCY = 12'h044;
  localparam logic [11:0] REG_BACKLOG = 12'h048;
  localparam logic [11:0] SHADOW_BASE = 12'h400;
  localparam logic [11:0] ACTIVE_BASE = 12'h800;

  // Offsets inside a bank window
  localparam logic [9:0] BANK_GEOMETRY = 10'h000;
  localparam logic [9:0] BANK_SPATIAL_X = 10'h040;
  localparam logic [9:0] BANK_SPATIAL_Z = 10'h0C0;
  localparam logic [9:0] BANK_TIME_X = 10'h140;
  localparam logic [9:0] BANK_TIME_Z = 10'h180;
  localparam logic [9:0] BANK_DEAD_STAB_X = 10'h1C0;
  localparam logic [9:0] BANK_DEAD_STAB_Z = 10'h1E0;
  localparam logic [9:0] BANK_DEAD_QUBIT = 10'h200;
  localparam logic [9:0] BANK_CUT_X = 10'h240;
  localparam logic [9:0] BANK_CUT_Z = 10'h280;
  localparam logic [9:0] BANK_VALID_ACT_X = 10'h2C0;
  localparam logic [9:0] BANK_VALID_ACT_Z = 10'h2E0;
  localparam logic [9:0] BANK_VALID_PREP_X = 10'h300;
  localparam logic [9:0] BANK_VALID_PREP_Z = 10'h320;

  localparam int CTRL_ARM = 0;
  localparam int CTRL_DISARM = 1;

  localparam int ERR_OVERRUN = 0;
  localparam int ERR_GAP = 1;
  localparam int ERR_DISCARD = 2;
  localparam int ERR_MALFORMED = 3;
  localparam int ERR_REJECT = 4;
  localparam int ERR_BACKPRESSURE = 5;
  localparam int ERR_ACTIVATION = 6;
  localparam int ERR_BITS = 7;

  // ---------------------------------------------------------------------------
  // Position tables and presence
  // ---------------------------------------------------------------------------
  typedef logic [STAB_MAX-1:0][ROW_W-1:0] cq_row_table_t;
  typedef logic [STAB_MAX-1:0][KIDX_W-1:0] cq_k_table_t;
  typedef logic [QUBIT_MAX-1:0][ROW_W-1:0] cq_qubit_table_t;

  // Constant tables, evaluated at elaboration only
  function automatic cq_row_table_t row_table(input cq_graph_e graph);
    cq_row_table_t table_value;
    for (int p = 0; p < STAB_MAX; p++) begin
      if (graph == GRAPH_X) table_value[p] = ROW_W'(p / HALF_MAX);
      else table_value[p] = ROW_W'(p / (HALF_MAX + 1) + 1);
    end
    return table_value;
  endfunction

  function automatic cq_k_table_t k_table(input cq_graph_e graph);
    cq_k_table_t table_value;
    for (int p = 0; p < STAB_MAX; p++) begin
      if (graph == GRAPH_X) table_value[p] = KIDX_W'(p % HALF_MAX);
      else table_value[p] = KIDX_W'(p % (HALF_MAX + 1));
    end
    return table_value;
  endfunction

  function automatic cq_qubit_table_t qubit_row_table();
    cq_qubit_table_t table_value;
    for (int n = 0; n < QUBIT_MAX; n++) table_value[n] = ROW_W'(n / MAX_DISTANCE);
    return table_value;
  endfunction

  function automatic cq_qubit_table_t qubit_col_table();
    cq_qubit_table_t table_value;
    for (int n = 0; n < QUBIT_MAX; n++) table_value[n] = ROW_W'(n % MAX_DISTANCE);
    return table_value;
  endfunction

  localparam cq_row_table_t X_ROW_OF_POS = row_table(GRAPH_X);
  localparam cq_row_table_t Z_ROW_OF_POS = row_table(GRAPH_Z);
  localparam cq_k_table_t X_K_OF_POS = k_table(GRAPH_X);
  localparam cq_k_table_t Z_K_OF_POS = k_table(GRAPH_Z);
  localparam cq_qubit_table_t ROW_OF_QUBIT = qubit_row_table();
  localparam cq_qubit_table_t COL_OF_QUBIT = qubit_col_table();

  // Fixed position of stabilizer (row, k)
  function automatic logic [POS_W-1:0] stab_pos(input cq_graph_e graph, input logic [ROW_W-1:0] row,
                                                input logic [KIDX_W-1:0] k);
    if (graph == GRAPH_X) return POS_W'(32'(row) * HALF_MAX + 32'(k));
    return POS_W'((32'(row) - 1) * (HALF_MAX + 1) + 32'(k));
  endfunction

  // Stabilizer (row, k) exists at distance d
  function automatic logic stab_present(input cq_graph_e graph, input logic [DIST_W-1:0] distance,
                                        input logic [ROW_W-1:0] row, input logic [KIDX_W-1:0] k);
    logic [KIDX_W-1:0] half;
    half = KIDX_W'(distance >> 1);
    if (graph == GRAPH_X) return (row <= distance) && (k < half);
    return (row >= 1) && (row < distance) && (k <= half);
  endfunction

  // Vertex address of layer and position
  function automatic logic [VERTEX_W-1:0] vertex_addr(input logic [LAYER_W-1:0] layer,
                                                      input logic [POS_W-1:0] pos);
    return VERTEX_W'(layer * STAB_MAX + pos);
  endfunction

  // ---------------------------------------------------------------------------
  // Fixed latencies
  // ---------------------------------------------------------------------------
  localparam int SRAM_LATENCY = 2;
  localparam int GRAPH_LATENCY = 2;
  localparam int EDGE_LOOKUP_LATENCY = 3;
  localparam int VALIDATE_CYCLES = 4;

  // One lookup credit per cycle of latency sustains one lookup per cycle
  localparam int EDGE_LOOKUP_DEPTH = EDGE_LOOKUP_LATENCY;

endpackage
