// =============================================================================
// engine_profile_probe.sv  Per-cycle engine state for the growth profile
// =============================================================================

module engine_profile_probe
  import cq_pkg::*;
  import cq_uf_pkg::*;
(
    input logic                              clk,
    input logic                              rst_n,
    input logic [GRAPHS-1:0][           3:0] grow_state,
    input logic [GRAPHS-1:0]                 pass_issuing,
    input logic [GRAPHS-1:0][GROW_LANES-1:0] fill_lanes,
    input logic [GRAPHS-1:0][GROW_LANES-1:0] lane_valid,
    input logic [GRAPHS-1:0][GROW_LANES-1:0] lane_ready,
    input logic [GRAPHS-1:0][  UF_ENTRY_W:0] uf_count,
    input logic [GRAPHS-1:0][UF_COUNT_W-1:0] uf_commits,
    input logic [GRAPHS-1:0]                 uf_head_valid,
    input logic [GRAPHS-1:0]                 uf_head_ready,
    input logic [GRAPHS-1:0][           2:0] peel_state,
    input logic [GRAPHS-1:0]                 peel_retire,
    input logic [GRAPHS-1:0][   LAYER_W-1:0] final_layers,
    input logic [GRAPHS-1:0][   LAYER_W-1:0] commit_layers,
    input logic [GRAPHS-1:0][   UF_POOL-1:0] walker_start
);

  import "DPI-C" function void cq_profile_cycle(
    input int graph,
    input int grow_state,
    input int pass_issuing,
    input int fills,
    input int requests,
    input int request_blocked,
    input int uf_count,
    input int uf_commits,
    input int uf_head_valid,
    input int uf_head_ready,
    input int peel_state,
    input int peel_retire,
    input int final_layers,
    input int commit_layers,
    input int lane_wait
  );

  import "DPI-C" function void cq_profile_walkers(
    input int graph,
    input int walking,
    input int finished,
    input int starts,
    input int waiting
  );

  // ---------------------------------------------------------------------------
  // Walkers and sides of cq_uf
  // ---------------------------------------------------------------------------
  // Read through the hierarchy of engine_wrap, into which the probe is bound.
  // A walk is in progress in WALK_READ and WALK_WAIT. It is finished while its
  // walker holds the end for a hand-off port (WALK_HOLD) and while its side
  // keeps the end until the request commits (SIDE_DONE). A side in SIDE_WAIT
  // waits for a free walker.
  logic [GRAPHS-1:0][UF_POOL-1:0]       walk_busy;
  logic [GRAPHS-1:0][UF_POOL-1:0]       walk_held;
  logic [GRAPHS-1:0][UF_SIDE_COUNT-1:0] side_done;
  logic [GRAPHS-1:0][UF_SIDE_COUNT-1:0] side_waiting;

  for (genvar g = 0; g < GRAPHS; g++) begin : g_walk_graph
    for (genvar w = 0; w < UF_POOL; w++) begin : g_walk_walker
      cq_uf_walk_e state;

      assign state           = engine_wrap.g_engine[g].u_uf.g_walker[w].u_walker.state;
      assign walk_busy[g][w] = (state == WALK_READ) || (state == WALK_WAIT);
      assign walk_held[g][w] = (state == WALK_HOLD);
    end
    for (genvar s = 0; s < UF_SIDE_COUNT; s++) begin : g_walk_side
      assign side_done[g][s]    = (engine_wrap.g_engine[g].u_uf.side_state[s] == SIDE_DONE);
      assign side_waiting[g][s] = (engine_wrap.g_engine[g].u_uf.side_state[s] == SIDE_WAIT);
    end
  end

  // ---------------------------------------------------------------------------
  // Lanes with finds in the root table
  // ---------------------------------------------------------------------------
  // A lane counts while a find it has sent is not yet answered, whether or
  // not the lane is held by it
  logic [GRAPHS-1:0][GROW_LANES-1:0] finds_out;

  for (genvar g = 0; g < GRAPHS; g++) begin : g_find_graph
    for (genvar l = 0; l < GROW_LANES; l++) begin : g_find_lane
      assign finds_out[g][l] =
          engine_wrap.g_engine[g].u_grow.u_datapath.g_lane[l].u_lane.finds_in_flight != '0;
    end
  end

  // Calls are made only under +profile, so the regression runs without them
  bit enabled;

  initial enabled = $test$plusargs("profile");

  always_ff @(posedge clk) begin
    if (rst_n && enabled) begin
      for (int g = 0; g < GRAPHS; g++) begin
        cq_profile_walkers(g, $countones(walk_busy[g]),
                           $countones(walk_held[g]) + $countones(side_done[g]),
                           $countones(walker_start[g]), $countones(side_waiting[g]));
        cq_profile_cycle(g, int'(grow_state[g]), int'(pass_issuing[g]), $countones(fill_lanes[g]),
                         $countones(lane_valid[g] & lane_ready[g]),
                         int'(|lane_valid[g] && !(|lane_ready[g])), int'(uf_count[g]),
                         int'(uf_commits[g]), int'(uf_head_valid[g]), int'(uf_head_ready[g]),
                         int'(peel_state[g]), int'(peel_retire[g]), int'(final_layers[g]),
                         int'(commit_layers[g]),
                         int'(|((lane_valid[g] & ~lane_ready[g]) | finds_out[g])));
      end
    end
  end

endmodule

bind engine_wrap engine_profile_probe u_profile_probe (
    .clk(clk),
    .rst_n(rst_n),
    .grow_state({g_engine[1].u_grow.u_state_code.code, g_engine[0].u_grow.u_state_code.code}),
    .pass_issuing({
      g_engine[1].u_grow.pass_remaining != '0, g_engine[0].u_grow.pass_remaining != '0
    }),
    .fill_lanes({g_engine[1].u_grow.u_datapath.result_event, g_engine[0].u_grow.u_datapath.result_event}),
    .lane_valid({uf_if[1].lane_valid, uf_if[0].lane_valid}),
    .lane_ready({uf_if[1].lane_ready, uf_if[0].lane_ready}),
    .uf_count({g_engine[1].u_uf.count, g_engine[0].u_uf.count}),
    .uf_commits({g_engine[1].u_uf.commit_count, g_engine[0].u_uf.commit_count}),
    .uf_head_valid({g_engine[1].u_uf.u_commit.head_valid, g_engine[0].u_uf.u_commit.head_valid}),
    .uf_head_ready({g_engine[1].u_uf.u_commit.ready, g_engine[0].u_uf.u_commit.ready}),
    .peel_state({g_engine[1].u_peel.u_state_code.code, g_engine[0].u_peel.u_state_code.code}),
    .peel_retire({g_engine[1].u_peel.retire_valid, g_engine[0].u_peel.retire_valid}),
    .final_layers({g_engine[1].u_peel.final_layers_q, g_engine[0].u_peel.final_layers_q}),
    .commit_layers({g_engine[1].u_peel.commit_layers, g_engine[0].u_peel.commit_layers}),
    .walker_start({g_engine[1].u_uf.walker_start, g_engine[0].u_uf.walker_start})
);
