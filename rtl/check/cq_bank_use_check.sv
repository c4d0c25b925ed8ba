// =============================================================================
// cq_bank_use_check.sv  Bank reads only while the bank is locked
// =============================================================================

module cq_bank_use_check
  import cq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [1:0] bank_locked,

    // window formation and dispatch
    input logic              scan_read,
    input logic              scan_bank,
    input logic [GRAPHS-1:0] dispatch,
    input logic [GRAPHS-1:0] dispatch_bank,

    // graph queries of both engines
    input logic [GRAPHS-1:0] query_valid,
    input logic [GRAPHS-1:0] query_bank,

    // frame toggles
    input logic toggle_valid,
    input logic toggle_bank
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ===========================================================================
  // Window
  // ===========================================================================

  scan_bank_locked :
  assert property (scan_read |-> bank_locked[scan_bank])
  else $error("window size read from unlocked bank %0d", scan_bank);

  // ===========================================================================
  // Engines and frame
  // ===========================================================================

  for (genvar g = 0; g < GRAPHS; g++) begin : g_graph
    dispatch_bank_locked :
    assert property (dispatch[g] |-> bank_locked[dispatch_bank[g]])
    else $error("graph %0d dispatched on unlocked bank %0d", g, dispatch_bank[g]);

    query_bank_locked :
    assert property (query_valid[g] |-> bank_locked[query_bank[g]])
    else $error("graph %0d queried on unlocked bank %0d", g, query_bank[g]);
  end

  toggle_bank_locked :
  assert property (toggle_valid |-> bank_locked[toggle_bank])
  else $error("frame toggle cut read from unlocked bank %0d", toggle_bank);

endmodule

bind cq_top cq_bank_use_check u_bank_use_check (
    .clk(clk),
    .rst_n(rst_n),
    .bank_locked(u_cfg.bank_locked),
    .scan_read((u_window.scan_state == u_window.SCAN_START) && u_window.scan_present),
    .scan_bank(u_window.scan_slice.bank),
    .dispatch(u_window.dispatch),
    .dispatch_bank({u_window.dispatch_geometry[1].bank, u_window.dispatch_geometry[0].bank}),
    .query_valid({
      (graph_if[1].lane_valid != '0) || graph_if[1].peel_valid,
      (graph_if[0].lane_valid != '0) || graph_if[0].peel_valid
    }),
    .query_bank({graph_if[1].geometry.bank, graph_if[0].geometry.bank}),
    .toggle_valid(u_frame.toggle_b_valid),
    .toggle_bank(u_frame.toggle_b_bank)
);
