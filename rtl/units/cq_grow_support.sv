// =============================================================================
// cq_grow_support.sv  Banked edge support table and its update pipelines
// =============================================================================

module cq_grow_support
  import cq_pkg::*;
  import cq_grow_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // decode control
    output logic                        sweep_done,
    input  logic                        decode_begin,
    output logic                        lap_ok,
    input  logic                        scrub_enable,
    output logic                        scrub_idle,
    input  logic           [STEP_W-1:0] step,
    input  cq_pass_steps_t              pass_steps,

    // edge tokens, one per lane and cycle
    input  logic                                            token_enable,
    input  logic                                            token_scan,
    input  logic             [GROW_LANES-1:0]               token_valid,
    output logic             [GROW_LANES-1:0]               token_ready,
    input  logic             [GROW_LANES-1:0]               token_read,
    input  logic             [GROW_LANES-1:0]               token_last,
    input  logic             [GROW_LANES-1:0]               token_keep,
    input  cq_grow_vertex_t  [GROW_LANES-1:0]               token_vertex,
    input  cq_local_edge_e   [GROW_LANES-1:0]               token_index,
    input  logic             [GROW_LANES-1:0]               token_boundary,
    input  logic             [GROW_LANES-1:0]               token_dead,
    input  logic             [GROW_LANES-1:0][WEIGHT_W-1:0] token_weight,
    input  cq_support_bank_t [GROW_LANES-1:0]               token_bank,
    input  cq_support_word_t [GROW_LANES-1:0]               token_word,
    input  cq_vertex_t       [GROW_LANES-1:0]               token_neighbor,
    output logic                                            busy,

    // smallest need of the updates that leave their edge open
    output cq_pass_steps_t need,

    // results, in token order within each lane
    output logic            [GROW_LANES-1:0] result_valid,
    output logic            [GROW_LANES-1:0] result_last,
    output logic            [GROW_LANES-1:0] result_keep,
    output cq_grow_vertex_t [GROW_LANES-1:0] result_vertex,
    output logic            [GROW_LANES-1:0] result_event,
    output logic            [GROW_LANES-1:0] result_boundary,
    output cq_vertex_t      [GROW_LANES-1:0] result_neighbor,
    output cq_local_edge_e  [GROW_LANES-1:0] result_index,

    // full-edge lookups of one vertex, taken whenever lookup_valid is high
    input  logic                               lookup_valid,
    input  logic [LOCAL_EDGES-1:0]             lookup_present,
    input  logic [LOCAL_EDGES-1:0][EDGE_W-1:0] lookup_addr,
    output logic                               lookup_rsp_valid,
    output logic [LOCAL_EDGES-1:0]             lookup_rsp_full
);

  // ===========================================================================
  // Local types and sizes
  // ===========================================================================

  localparam int LaneWidth = $clog2(GROW_LANES);

  // A word is valid only when its tag equals the decode generation. The scrub
  // rewrites every word within LapLimit decodes, so a tag never wraps onto
  // the current generation.
  localparam int GenWidth = 9;
  localparam int LapLimit = 2 ** (GenWidth - 1) - 1;

  typedef logic [GenWidth-1:0] gen_t;
  typedef logic [LaneWidth-1:0] lane_t;

  typedef struct packed {
    gen_t                 tag;
    logic [STEP_W-1:0]    full_step;
    logic                 full;
    logic [SUPPORT_W-1:0] support;
  } entry_t;

  localparam int EntryWidth = $bits(entry_t);

  typedef enum logic [1:0] {
    OP_TOKEN  = 2'd0,
    OP_LOOKUP = 2'd1,
    OP_SCRUB  = 2'd2
  } op_e;

  typedef struct packed {
    logic                  valid;
    op_e                   op;
    logic [GROW_LANES-1:0] lane;
    logic                  scan;
    logic                  dead;
    logic [WEIGHT_W-1:0]   weight;
    cq_support_word_t      word;
  } bank_stage_t;

  typedef struct packed {
    logic            valid;
    logic            read;
    logic            scan;
    logic            last;
    logic            keep;
    cq_grow_vertex_t vertex;
    cq_local_edge_e  index;
    logic            boundary;
    cq_vertex_t      neighbor;
  } lane_stage_t;

  typedef struct packed {
    logic             valid;
    logic             grow;
    cq_support_word_t word;
    entry_t           data;
  } write_t;

  typedef struct packed {
    logic             valid;
    cq_support_word_t word;
    entry_t           data;
  } forward_t;

  typedef struct packed {
    logic                               valid;
    logic [LOCAL_EDGES-1:0]             present;
    cq_support_bank_t [LOCAL_EDGES-1:0] bank;
  } lookup_stage_t;

  localparam cq_support_word_t LastWord = SUPPORT_WORD_W'(SUPPORT_WORDS - 1);

  // ===========================================================================
  // Generation, sweep and scrub
  // ===========================================================================

  gen_t             gen;
  gen_t             lap_gen;
  gen_t             next_age;
  logic             sweeping;
  cq_support_word_t sweep_word;
  cq_support_word_t scrub_word;
  logic             scrub_issue;

  assign sweep_done = !sweeping;
  assign next_age   = gen + 1'b1 - lap_gen;
  assign lap_ok     = (next_age <= gen_t'(LapLimit));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      gen        <= '0;
      lap_gen    <= '0;
      sweeping   <= 1'b1;
      sweep_word <= '0;
      scrub_word <= '0;
    end else begin
      if (sweeping) begin
        sweep_word <= sweep_word + 1'b1;
        if (sweep_word == LastWord) sweeping <= 1'b0;
      end
      if (decode_begin) gen <= gen + 1'b1;
      if (scrub_issue) begin
        if (scrub_word == LastWord) begin
          scrub_word <= '0;
          lap_gen    <= gen;
        end else begin
          scrub_word <= scrub_word + 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // Bank grants
  // ===========================================================================

  // Updates that meet on one bank go one per cycle, the lowest lane first. A
  // lane without a read holds no bank.
  logic [GROW_LANES-1:0] grant;

  always_comb begin
    for (int lane = 0; lane < GROW_LANES; lane++) begin
      logic blocked;
      blocked = 1'b0;
      for (int lower = 0; lower < lane; lower++) begin
        if (token_valid[lower] && token_read[lower] && token_bank[lower] == token_bank[lane]) begin
          blocked = 1'b1;
        end
      end
      token_ready[lane] = token_enable && !(token_read[lane] && blocked);
    end
  end

  assign grant       = token_valid & token_ready;

  // Tokens, then lookups, then the scrub take the banks
  assign scrub_issue = scrub_enable && !sweeping && !(|token_valid) && !lookup_valid;

  // ===========================================================================
  // Lane pipelines
  // ===========================================================================

  lane_stage_t [GROW_LANES-1:0] lane_next;
  lane_stage_t [GROW_LANES-1:0] lane_stage0;
  lane_stage_t [GROW_LANES-1:0] lane_stage1;
  lane_stage_t [GROW_LANES-1:0] lane_stage2;

  always_comb begin
    for (int lane = 0; lane < GROW_LANES; lane++) begin
      lane_next[lane]          = '0;
      lane_next[lane].valid    = grant[lane];
      lane_next[lane].read     = token_read[lane];
      lane_next[lane].scan     = token_scan;
      lane_next[lane].last     = token_last[lane];
      lane_next[lane].keep     = token_keep[lane];
      lane_next[lane].vertex   = token_vertex[lane];
      lane_next[lane].index    = token_index[lane];
      lane_next[lane].boundary = token_boundary[lane];
      lane_next[lane].neighbor = token_neighbor[lane];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lane_stage0 <= '0;
      lane_stage1 <= '0;
      lane_stage2 <= '0;
    end else begin
      lane_stage0 <= lane_next;
      lane_stage1 <= lane_stage0;
      lane_stage2 <= lane_stage1;
    end
  end

  always_comb begin
    busy = 1'b0;
    for (int lane = 0; lane < GROW_LANES; lane++) begin
      busy = busy || lane_stage0[lane].valid || lane_stage1[lane].valid || lane_stage2[lane].valid
          || result_valid[lane];
    end
  end

  // ===========================================================================
  // Lookup pipeline
  // ===========================================================================

  lookup_stage_t lookup_next;
  lookup_stage_t lookup_stage0;
  lookup_stage_t lookup_stage1;
  lookup_stage_t lookup_stage2;

  always_comb begin
    lookup_next         = '0;
    lookup_next.valid   = lookup_valid;
    lookup_next.present = lookup_present;
    for (int slot = 0; slot < LOCAL_EDGES; slot++) begin
      lookup_next.bank[slot] = support_bank(lookup_addr[slot]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lookup_stage0 <= '0;
      lookup_stage1 <= '0;
      lookup_stage2 <= '0;
    end else begin
      lookup_stage0 <= lookup_next;
      lookup_stage1 <= lookup_stage0;
      lookup_stage2 <= lookup_stage1;
    end
  end

  // ===========================================================================
  // Banks
  // ===========================================================================

  logic           [SUPPORT_BANKS-1:0]                 bank_token;
  logic           [SUPPORT_BANKS-1:0][GROW_LANES-1:0] bank_lane;
  logic           [SUPPORT_BANKS-1:0]                 bank_lookup;
  logic           [SUPPORT_BANKS-1:0]                 bank_full;
  logic           [SUPPORT_BANKS-1:0]                 bank_fresh;
  logic           [SUPPORT_BANKS-1:0]                 bank_filled;
  logic           [SUPPORT_BANKS-1:0]                 bank_scrubbing;
  logic           [SUPPORT_BANKS-1:0]                 bank_need_valid;
  cq_pass_steps_t [SUPPORT_BANKS-1:0]                 bank_need;

  // Growth updates as the checker sees them
  /* verilator lint_off UNUSEDSIGNAL */
  logic           [SUPPORT_BANKS-1:0]                 bank_grow;
  logic           [SUPPORT_BANKS-1:0]                 bank_again;
  logic           [SUPPORT_BANKS-1:0]                 bank_dead;
  logic           [SUPPORT_BANKS-1:0][ SUPPORT_W-1:0] bank_held;
  logic           [SUPPORT_BANKS-1:0][ SUPPORT_W-1:0] bank_target;
  /* verilator lint_on UNUSEDSIGNAL */

  for (genvar bank = 0; bank < SUPPORT_BANKS; bank++) begin : g_bank
    localparam bit TimeBank = (bank >= SUPPORT_GROUP_BANKS);
    localparam int Words = TimeBank ? TIME_WORDS : SPATIAL_WORDS;
    localparam int AddressWidth = $clog2(Words);

    bank_stage_t                  stage_next;
    bank_stage_t                  stage0;
    bank_stage_t                  stage1;
    bank_stage_t                  stage2;
    write_t                       write_next;
    write_t                       write_q;
    forward_t                     forward1_q;
    entry_t                       forward2_data_q;
    logic        [EntryWidth-1:0] read_data;
    logic                         scrub_here;

    // -------------------------------------------------------------------------
    // Operation select
    // -------------------------------------------------------------------------
    assign scrub_here = scrub_issue && (int'(scrub_word) < Words);

    always_comb begin
      stage_next = '0;
      for (int lane = 0; lane < GROW_LANES; lane++) begin
        if (grant[lane] && token_read[lane] && token_bank[lane] == SUPPORT_BANK_W'(bank)) begin
          stage_next.valid  = 1'b1;
          stage_next.op     = OP_TOKEN;
          stage_next.lane   = GROW_LANES'(1) << lane;
          stage_next.scan   = token_scan;
          stage_next.dead   = token_dead[lane];
          stage_next.weight = token_weight[lane];
          stage_next.word   = token_word[lane];
        end
      end
      if (!stage_next.valid) begin
        for (int slot = 0; slot < LOCAL_EDGES; slot++) begin
          if (lookup_next.valid && lookup_next.present[slot]
              && lookup_next.bank[slot] == SUPPORT_BANK_W'(bank)) begin
            stage_next.valid = 1'b1;
            stage_next.op    = OP_LOOKUP;
            stage_next.word  = support_word(lookup_addr[slot]);
          end
        end
      end
      if (!stage_next.valid && scrub_here) begin
        stage_next.valid = 1'b1;
        stage_next.op    = OP_SCRUB;
        stage_next.word  = scrub_word;
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        stage0 <= '0;
        stage1 <= '0;
        stage2 <= '0;
      end else begin
        stage0 <= stage_next;
        stage1 <= stage0;
        stage2 <= stage1;
      end
    end

    // -------------------------------------------------------------------------
    // RAM
    // -------------------------------------------------------------------------
    // The RAM takes each read a cycle ahead as well, the reset included
    cq_sram_2p #(
        .WORDS    (Words),
        .WIDTH    (EntryWidth),
        .NEXT_READ(1'b1)
    ) u_bank (
        .clk              (clk),
        .next_read_enable (rst_n && stage_next.valid),
        .next_read_address(stage_next.word[AddressWidth-1:0]),
        .read_enable      (stage0.valid),
        .read_address     (stage0.word[AddressWidth-1:0]),
        .read_data        (read_data),
        .write_enable     (write_q.valid),
        .write_address    (write_q.word[AddressWidth-1:0]),
        .write_data       (write_q.data)
    );

    // -------------------------------------------------------------------------
    // Update
    // -------------------------------------------------------------------------
    entry_t                         entry;
    logic                           entry_valid;
    logic                           entry_full;
    logic           [SUPPORT_W-1:0] held;
    logic           [  SUPPORT_W:0] grown;
    logic           [   WEIGHT_W:0] weight_units;
    logic           [SUPPORT_W-1:0] target;
    logic                           becomes_full;
    logic                           again;
    logic           [  SUPPORT_W:0] remaining;
    cq_pass_steps_t                 need_next;
    logic                           need_valid_q;
    cq_pass_steps_t                 need_q;
    logic                           token_now;
    logic                           grow_write;
    logic                           scrub_write;

    // The three updates before this one may not have reached the RAM when this
    // word was read, so the newest matching one replaces the read data. The
    // word matches are taken one stage early, against the writes as they will
    // stand when this word reaches stage 2.
    logic                           hit_write_q;
    logic                           hit_forward1_q;
    logic                           hit_forward2_q;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        hit_write_q    <= 1'b0;
        hit_forward1_q <= 1'b0;
        hit_forward2_q <= 1'b0;
      end else begin
        hit_write_q    <= stage2.valid && stage2.word == stage1.word;
        hit_forward1_q <= write_q.grow && write_q.word == stage1.word;
        hit_forward2_q <= forward1_q.valid && forward1_q.word == stage1.word;
      end
    end

    always_comb begin
      entry = entry_t'(read_data);
      if (hit_forward2_q) entry = forward2_data_q;
      if (hit_forward1_q) entry = forward1_q.data;
      if (hit_write_q && write_q.grow) entry = write_q.data;
    end

    assign entry_valid  = (entry.tag == gen);
    assign entry_full   = entry_valid && entry.full;
    assign held         = entry_valid ? entry.support : '0;
    assign grown        = {1'b0, held} + (SUPPORT_W + 1)'(pass_steps);
    assign weight_units = {1'b0, stage2.weight} + 1'b1;
    assign target       = SUPPORT_W'({weight_units, 1'b0});
    assign becomes_full = stage2.dead || (grown >= {1'b0, target});

    assign token_now    = stage2.valid && (stage2.op == OP_TOKEN);
    assign grow_write   = token_now && !stage2.scan && !entry_full;
    assign scrub_write  = stage2.valid && (stage2.op == OP_SCRUB) && !entry_valid;

    always_comb begin
      write_next = '0;
      if (sweeping) begin
        write_next.valid = (int'(sweep_word) < Words);
        write_next.word  = sweep_word;
      end else if (grow_write) begin
        write_next.valid          = 1'b1;
        write_next.grow           = 1'b1;
        write_next.word           = stage2.word;
        write_next.data.tag       = gen;
        write_next.data.full_step = step;
        write_next.data.full      = becomes_full;
        write_next.data.support   = becomes_full ? target : grown[SUPPORT_W-1:0];
      end else if (scrub_write) begin
        write_next.valid    = 1'b1;
        write_next.word     = stage2.word;
        write_next.data.tag = gen;
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        write_q         <= '0;
        forward1_q      <= '0;
        forward2_data_q <= '0;
      end else begin
        write_q          <= write_next;
        forward1_q.valid <= write_q.grow;
        forward1_q.word  <= write_q.word;
        forward1_q.data  <= write_q.data;
        forward2_data_q  <= forward1_q.data;
      end
    end

    // -------------------------------------------------------------------------
    // Need of an open edge
    // -------------------------------------------------------------------------
    // A word grown earlier in this pass grows from both ends, so it fills in
    // half of its remaining half-steps, rounded up
    assign again = entry_valid && (entry.full_step == step);
    assign remaining = {1'b0, target} - grown;
    assign need_next = again ? cq_pass_steps_t'((remaining + 1'b1) >> 1)
                             : cq_pass_steps_t'(remaining);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        need_valid_q <= 1'b0;
      end else begin
        need_valid_q <= grow_write && !becomes_full;
      end
    end

    always_ff @(posedge clk) begin
      need_q <= need_next;
    end

    assign bank_need_valid[bank] = need_valid_q;
    assign bank_need[bank] = need_q;
    assign bank_token[bank] = token_now;
    assign bank_lane[bank] = stage2.lane;
    assign bank_lookup[bank] = stage2.valid && (stage2.op == OP_LOOKUP);
    assign bank_full[bank] = entry_full;
    assign bank_fresh[bank] = entry_full && (entry.full_step == step);
    assign bank_filled[bank] = grow_write && becomes_full;
    assign bank_grow[bank] = grow_write;
    assign bank_again[bank] = again;
    assign bank_dead[bank] = stage2.dead;
    assign bank_held[bank] = held;
    assign bank_target[bank] = target;
    assign bank_scrubbing[bank] = (stage0.valid && stage0.op == OP_SCRUB)
        || (stage1.valid && stage1.op == OP_SCRUB) || (stage2.valid && stage2.op == OP_SCRUB)
        || (write_q.valid && !write_q.grow);
  end

  assign scrub_idle = !(|bank_scrubbing);

  // ===========================================================================
  // Smallest need
  // ===========================================================================

  // A balanced tree of pairwise minima, because a chain over the banks is
  // too deep for one cycle at full size. Node NeedLeaves + k is the smaller
  // of nodes 2k and 2k + 1. A leaf is PASS_STEPS_MAX unless its bank has a
  // smaller need, and PASS_STEPS_MAX never lowers the minimum that
  // cq_grow_collapse keeps, so no valid goes with it.
  localparam int NeedLeaves = 2 ** $clog2(SUPPORT_BANKS);

  cq_pass_steps_t [2*NeedLeaves-2:0] need_tree;

  always_comb begin
    need_tree = '0;
    for (int leaf = 0; leaf < NeedLeaves; leaf++) begin
      need_tree[leaf] = cq_pass_steps_t'(PASS_STEPS_MAX);
      if (leaf < SUPPORT_BANKS && bank_need_valid[leaf]
          && (bank_need[leaf] < cq_pass_steps_t'(PASS_STEPS_MAX)))
        need_tree[leaf] = bank_need[leaf];
    end
    for (int node = 0; node < NeedLeaves - 1; node++) begin
      need_tree[NeedLeaves+node] = (need_tree[2*node+1] < need_tree[2*node])
                                 ? need_tree[2*node+1] : need_tree[2*node];
    end
  end

  assign need = need_tree[2*NeedLeaves-2];

  // ===========================================================================
  // Lane results
  // ===========================================================================

  logic [GROW_LANES-1:0] keep_acc;

  for (genvar lane = 0; lane < GROW_LANES; lane++) begin : g_result
    logic        full;
    logic        fresh;
    logic        filled;
    logic        keep_now;
    lane_stage_t current;

    assign current = lane_stage2[lane];

    // At most one bank answers a lane in a cycle, so the answers are ORed
    // rather than chained through a priority mux
    always_comb begin
      full   = 1'b0;
      fresh  = 1'b0;
      filled = 1'b0;
      for (int bank = 0; bank < SUPPORT_BANKS; bank++) begin
        logic hit;
        hit    = bank_token[bank] && bank_lane[bank][lane];
        full   = full || (hit && bank_full[bank]);
        fresh  = fresh || (hit && bank_fresh[bank]);
        filled = filled || (hit && bank_filled[bank]);
      end
    end

    // A growing vertex stays while an edge is open or filled in this step. The
    // recovery scan keeps only vertices with an open edge.
    always_comb begin
      if (!current.read) keep_now = current.keep;
      else if (current.scan) keep_now = !full;
      else keep_now = !full || fresh;
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        keep_acc[lane] <= 1'b0;
      end else if (current.valid) begin
        keep_acc[lane] <= current.last ? 1'b0 : (keep_acc[lane] || keep_now);
      end
    end

    // Results leave from flops, because the fusion store and the collectors
    // add their own push logic behind them
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        result_valid[lane] <= 1'b0;
        result_event[lane] <= 1'b0;
      end else begin
        result_valid[lane] <= current.valid;
        result_event[lane] <= current.valid && current.read && (current.scan ? fresh : filled);
      end
    end

    always_ff @(posedge clk) begin
      result_last[lane]     <= current.last;
      result_keep[lane]     <= keep_acc[lane] || keep_now;
      result_vertex[lane]   <= current.vertex;
      result_boundary[lane] <= current.boundary;
      result_neighbor[lane] <= current.neighbor;
      result_index[lane]    <= current.index;
    end
  end

  // ===========================================================================
  // Lookup responses
  // ===========================================================================

  assign lookup_rsp_valid = lookup_stage2.valid;

  always_comb begin
    for (int slot = 0; slot < LOCAL_EDGES; slot++) begin
      lookup_rsp_full[slot] = 1'b0;
      for (int bank = 0; bank < SUPPORT_BANKS; bank++) begin
        lookup_rsp_full[slot] = lookup_rsp_full[slot] || (lookup_stage2.present[slot]
            && lookup_stage2.bank[slot] == SUPPORT_BANK_W'(bank) && bank_lookup[bank]
            && bank_full[bank]);
      end
    end
  end

endmodule
