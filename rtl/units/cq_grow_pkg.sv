// =============================================================================
// cq_grow_pkg.sv  Support table bank map and growth types
// =============================================================================

package cq_grow_pkg;
  import cq_pkg::*;

  // ---------------------------------------------------------------------------
  // Support table banks
  // ---------------------------------------------------------------------------
  localparam int SUPPORT_GROUP_BANKS = 8;
  localparam int SUPPORT_GROUP_W = 3;
  localparam int SUPPORT_BANKS = 2 * SUPPORT_GROUP_BANKS;
  localparam int SUPPORT_BANK_W = SUPPORT_GROUP_W + 1;
  localparam int SPATIAL_WORDS = (SPATIAL_EDGES + SUPPORT_GROUP_BANKS - 1) / SUPPORT_GROUP_BANKS;
  localparam int TIME_WORDS = (TIME_EDGES + SUPPORT_GROUP_BANKS - 1) / SUPPORT_GROUP_BANKS;
  localparam int SUPPORT_WORDS = (SPATIAL_WORDS > TIME_WORDS) ? SPATIAL_WORDS : TIME_WORDS;
  localparam int SUPPORT_WORD_W = $clog2(SUPPORT_WORDS);

  typedef logic [SUPPORT_BANK_W-1:0] cq_support_bank_t;
  typedef logic [SUPPORT_WORD_W-1:0] cq_support_word_t;

  // ---------------------------------------------------------------------------
  // Lane and collector depths
  // ---------------------------------------------------------------------------
  // The 32 entries of the full-size root table take eight requests per lane
  localparam int GROW_RING_DEPTH = 16;
  localparam int GROW_REQUEST_DEPTH = 8;
  localparam int GROW_COLLECT_DEPTH = 16;
  localparam int GROW_RING_COUNT_W = $clog2(GROW_RING_DEPTH + 1);
  localparam int GROW_REQUEST_COUNT_W = $clog2(GROW_REQUEST_DEPTH + 1);
  localparam int GROW_COLLECT_COUNT_W = $clog2(GROW_COLLECT_DEPTH + 1);

  // ---------------------------------------------------------------------------
  // Vertices with their root hint
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic                hint_valid;
    logic [VERTEX_W-1:0] hint;
    cq_vertex_t          vertex;
  } cq_grow_vertex_t;

  // ---------------------------------------------------------------------------
  // Steps per pass
  // ---------------------------------------------------------------------------
  // A class-3 edge without support needs 8 steps from one end, so no pass
  // applies more
  localparam int PASS_STEPS_MAX = 2 * (2 ** WEIGHT_W);
  localparam int PASS_STEPS_W = $clog2(PASS_STEPS_MAX + 1);

  typedef logic [PASS_STEPS_W-1:0] cq_pass_steps_t;

  // Spatial edges fill banks 0 to 7 and time edges banks 8 to 15. Inside a
  // group, index x goes to word x >> 3 of bank (x + STRIDE * (x >> 3)) mod 8,
  // a rotation of the low bits, so the map is injective. The four spatial
  // edges of a vertex sit at index offsets 0, 1, MAX_DISTANCE and
  // MAX_DISTANCE + 1, its two time edges STAB_MAX apart. The stride is the
  // smallest odd value that separates every such set for each alignment of
  // the low bits, so the present edges of a vertex always meet distinct banks.
  function automatic int group_bank(input int index, input int stride);
    return (index + stride * (index >> SUPPORT_GROUP_W)) & (SUPPORT_GROUP_BANKS - 1);
  endfunction

  function automatic int pick_spatial_stride();
    int offsets[4];
    offsets = '{0, 1, MAX_DISTANCE, MAX_DISTANCE + 1};
    for (int stride = 1; stride < SUPPORT_GROUP_BANKS; stride += 2) begin
      bit good;
      good = 1'b1;
      for (int low = 0; low < SUPPORT_GROUP_BANKS; low++) begin
        for (int first = 0; first < 4; first++) begin
          for (int second = first + 1; second < 4; second++) begin
            if (group_bank(
                    low + offsets[first], stride
                ) == group_bank(
                    low + offsets[second], stride
                )) begin
              good = 1'b0;
            end
          end
        end
      end
      if (good) return stride;
    end
    return 0;
  endfunction

  function automatic int pick_time_stride();
    for (int stride = 1; stride < SUPPORT_GROUP_BANKS; stride += 2) begin
      bit good;
      good = 1'b1;
      for (int low = 0; low < SUPPORT_GROUP_BANKS; low++) begin
        if (group_bank(low, stride) == group_bank(low + STAB_MAX, stride)) good = 1'b0;
      end
      if (good) return stride;
    end
    return 0;
  endfunction

  localparam int SPATIAL_STRIDE = pick_spatial_stride();
  localparam int TIME_STRIDE = pick_time_stride();

  function automatic logic is_time_edge(input logic [EDGE_W-1:0] addr);
    return addr >= EDGE_W'(SPATIAL_EDGES);
  endfunction

  function automatic logic [EDGE_W-1:0] group_index(input logic [EDGE_W-1:0] addr);
    return is_time_edge(addr) ? addr - EDGE_W'(SPATIAL_EDGES) : addr;
  endfunction

  // The rotation only looks at the low six bits of the group index
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic cq_support_bank_t support_bank(input logic [EDGE_W-1:0] addr);
    logic [         EDGE_W-1:0] index;
    logic [SUPPORT_GROUP_W-1:0] rotation;
    logic [SUPPORT_GROUP_W-1:0] stride;
    index = group_index(addr);
    stride = is_time_edge(addr) ? SUPPORT_GROUP_W'(TIME_STRIDE) : SUPPORT_GROUP_W'(SPATIAL_STRIDE);
    rotation = SUPPORT_GROUP_W'(index[2*SUPPORT_GROUP_W-1:SUPPORT_GROUP_W] * stride);
    return {is_time_edge(addr), index[SUPPORT_GROUP_W-1:0] + rotation};
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic cq_support_word_t support_word(input logic [EDGE_W-1:0] addr);
    return SUPPORT_WORD_W'(group_index(addr) >> SUPPORT_GROUP_W);
  endfunction

endpackage
