// =============================================================================
// cq_peel_pkg.sv  Tree search entries shared by the peel parts
// =============================================================================

package cq_peel_pkg;
  import cq_pkg::*;

  // ---------------------------------------------------------------------------
  // Search sizes
  // ---------------------------------------------------------------------------
  localparam int PEEL_APPEND_DEPTH = 8;
  localparam int PEEL_APPEND_COUNT_W = $clog2(PEEL_APPEND_DEPTH + 1);
  localparam int PEEL_TOKEN_STAGES = 4;
  localparam int PEEL_TOKEN_COUNT_W = $clog2(PEEL_TOKEN_STAGES + 1);

  // The request register, the lookups outstanding, one answered entry and
  // one entry whose place is freed a cycle after its pop
  localparam int PEEL_PENDING_DEPTH = EDGE_LOOKUP_DEPTH + 3;

  // ---------------------------------------------------------------------------
  // Search entries
  // ---------------------------------------------------------------------------

  // Expanded vertex with the edges left to follow
  typedef struct packed {
    logic [PEEL_SLOT_W-1:0]             slot;
    logic [VERTEX_W-1:0]                index;
    logic [LOCAL_EDGES-1:0]             mask;
    cq_vertex_t [LOCAL_EDGES-1:0]       neighbors;
    logic [LOCAL_EDGES-1:0][EDGE_W-1:0] addrs;
  } cq_peel_expand_t;

  // One followed edge on its way to the visited check
  typedef struct packed {
    logic                   valid;
    logic                   last;
    logic [PEEL_SLOT_W-1:0] slot;
    logic [VERTEX_W-1:0]    parent;
    cq_local_edge_e         index;
    cq_vertex_t             neighbor;
  } cq_peel_token_t;

endpackage
