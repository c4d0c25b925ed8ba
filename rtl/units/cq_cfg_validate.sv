// =============================================================================
// cq_cfg_validate.sv  Pipelined content checks of an armed bank
// =============================================================================

module cq_cfg_validate
  import cq_pkg::*;
#(
    parameter int GEOMETRY_W = 5
) (
    input  logic                                      clk,
    input  logic                                      rst_n,
    input  logic                                      start,
    input  logic                                      abort,
    input  logic       [    GRAPHS-1:0][STAB_MAX-1:0] dead_stab,
    input  logic       [    GRAPHS-1:0][STAB_MAX-1:0] valid_activation,
    input  logic       [    GRAPHS-1:0][STAB_MAX-1:0] valid_prep,
    input  logic       [ QUBIT_MAX-1:0]               dead_qubit,
    input  logic       [ QUBIT_MAX-1:0]               cut_xframe,
    input  logic       [ QUBIT_MAX-1:0]               cut_zframe,
    input  logic       [GEOMETRY_W-1:0]               distance,
    input  logic       [GEOMETRY_W-1:0]               window,
    output logic                                      done,
    output cq_reject_e                                reason
);

  // The four stages below are sized for VALIDATE_CYCLES
  if (VALIDATE_CYCLES != 4) begin : g_cycles_guard
    $error("cq_cfg_validate has four stages");
  end

  localparam int FlagsPerWord = 32;
  localparam int FlagIndexBits = $clog2(FlagsPerWord);
  localparam int StabWords = (STAB_MAX + FlagsPerWord - 1) / FlagsPerWord;
  localparam int QubitWords = (QUBIT_MAX + FlagsPerWord - 1) / FlagsPerWord;
  localparam int StabFields = 3 * GRAPHS;
  localparam int MaskGroups = StabFields * StabWords + QubitWords;
  localparam int CutGroups = 2 * QubitWords;
  localparam int RowCount = MAX_DISTANCE + 1;
  localparam int KCount = HALF_MAX + 1;

  typedef logic [STAB_MAX-1:0] stab_flags_t;
  typedef logic [QUBIT_MAX-1:0] qubit_flags_t;
  typedef logic [StabWords-1:0] stab_groups_t;
  typedef logic [QubitWords-1:0] qubit_groups_t;

  // ===========================================================================
  // Stage valid bits
  // ===========================================================================
  logic [VALIDATE_CYCLES-1:0] stage_q;

  always_ff @(posedge clk) begin
    if (!rst_n || abort) begin
      stage_q <= '0;
    end else begin
      stage_q <= {stage_q[VALIDATE_CYCLES-2:0], start};
    end
  end

  assign done = stage_q[VALIDATE_CYCLES-1];

  // ===========================================================================
  // Stage 1: scalar checks and presence thermometers
  // ===========================================================================
  logic                    distance_bad_q;
  logic                    window_bad_q;
  logic                    sustain_bad_q;
  logic [    RowCount-1:0] x_row_present_q;
  logic [    RowCount-1:0] z_row_present_q;
  logic [      KCount-1:0] x_k_present_q;
  logic [      KCount-1:0] z_k_present_q;
  logic [MAX_DISTANCE-1:0] qubit_line_present_q;
  logic [  GEOMETRY_W-1:0] half;

  assign half = distance >> 1;

  always_ff @(posedge clk) begin
    if (stage_q[0]) begin
      distance_bad_q <= !distance[0] || (distance < GEOMETRY_W'(MIN_DISTANCE)) ||
          (distance > GEOMETRY_W'(MAX_DISTANCE));
      window_bad_q <= (window == '0) || (window > GEOMETRY_W'(MAX_DISTANCE));
      sustain_bad_q <= (SUSTAIN_W'(window) < SUSTAIN_WINDOW_MIN[SUSTAIN_W'(distance)]);

      for (int row = 0; row < RowCount; row++) begin
        x_row_present_q[row] <= (GEOMETRY_W'(row) <= distance);
        z_row_present_q[row] <= (row >= 1) && (GEOMETRY_W'(row) < distance);
      end

      for (int k = 0; k < KCount; k++) begin
        x_k_present_q[k] <= (GEOMETRY_W'(k) < half);
        z_k_present_q[k] <= (GEOMETRY_W'(k) <= half);
      end

      for (int line = 0; line < MAX_DISTANCE; line++) begin
        qubit_line_present_q[line] <= (GEOMETRY_W'(line) < distance);
      end
    end
  end

  // ===========================================================================
  // Stage 2: bits beyond the code, reduced per word
  // ===========================================================================
  stab_flags_t  x_present;
  stab_flags_t  z_present;
  qubit_flags_t qubit_present;

  // Table lookups are constant, so each presence bit is one AND gate
  always_comb begin
    for (int p = 0; p < STAB_MAX; p++) begin
      x_present[p] = x_row_present_q[X_ROW_OF_POS[p]] && x_k_present_q[X_K_OF_POS[p]];
      z_present[p] = z_row_present_q[Z_ROW_OF_POS[p]] && z_k_present_q[Z_K_OF_POS[p]];
    end
    for (int n = 0; n < QUBIT_MAX; n++) begin
      qubit_present[n] = qubit_line_present_q[ROW_OF_QUBIT[n]] &&
          qubit_line_present_q[COL_OF_QUBIT[n]];
    end
  end

  function automatic stab_groups_t stab_groups(input stab_flags_t flags,
                                               input stab_flags_t present);
    stab_groups_t groups;
    groups = '0;
    for (int p = 0; p < STAB_MAX; p++) begin
      groups[p>>FlagIndexBits] = groups[p>>FlagIndexBits] | (flags[p] & !present[p]);
    end
    return groups;
  endfunction

  function automatic qubit_groups_t qubit_groups(input qubit_flags_t flags,
                                                 input qubit_flags_t present);
    qubit_groups_t groups;
    groups = '0;
    for (int n = 0; n < QUBIT_MAX; n++) begin
      groups[n>>FlagIndexBits] = groups[n>>FlagIndexBits] | (flags[n] & !present[n]);
    end
    return groups;
  endfunction

  logic [MaskGroups-1:0] mask_groups_q;
  logic [ CutGroups-1:0] cut_groups_q;

  always_ff @(posedge clk) begin
    if (stage_q[1]) begin
      mask_groups_q <= {
        stab_groups(dead_stab[GRAPH_X], x_present),
        stab_groups(dead_stab[GRAPH_Z], z_present),
        stab_groups(valid_activation[GRAPH_X], x_present),
        stab_groups(valid_activation[GRAPH_Z], z_present),
        stab_groups(valid_prep[GRAPH_X], x_present),
        stab_groups(valid_prep[GRAPH_Z], z_present),
        qubit_groups(dead_qubit, qubit_present)
      };
      cut_groups_q <= {
        qubit_groups(cut_xframe, qubit_present), qubit_groups(cut_zframe, qubit_present)
      };
    end
  end

  // ===========================================================================
  // Stage 3: field verdicts
  // ===========================================================================
  logic mask_bad_q;
  logic cut_bad_q;

  always_ff @(posedge clk) begin
    if (stage_q[2]) begin
      mask_bad_q <= |mask_groups_q;
      cut_bad_q  <= |cut_groups_q;
    end
  end

  // ===========================================================================
  // Stage 4: first failing check
  // ===========================================================================
  always_comb begin
    if (distance_bad_q) begin
      reason = REJECT_DISTANCE;
    end else if (window_bad_q) begin
      reason = REJECT_WINDOW;
    end else if (sustain_bad_q) begin
      reason = REJECT_SUSTAIN;
    end else if (mask_bad_q) begin
      reason = REJECT_MASK;
    end else if (cut_bad_q) begin
      reason = REJECT_CUT;
    end else begin
      reason = REJECT_NONE;
    end
  end

endmodule
