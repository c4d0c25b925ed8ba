// =============================================================================
// support_tb.sv  Support table against a reference array
// =============================================================================

// The bench compares grants, events, keeps and lookups, so the other result
// fields and the upper bits of its random addresses go unread
/* verilator lint_off UNUSEDSIGNAL */
module support_tb;
  import cq_pkg::*;
  import cq_grow_pkg::*;

  // ===========================================================================
  // Settings
  // ===========================================================================

  localparam int Decodes = 6;
  localparam int Steps = 4;
  localparam int TokenCycles = 400;
  localparam int Lookups = 300;
  localparam int Window = 48;
  localparam int Latency = 4;
  localparam int CycleLimit = 200_000;

  // ===========================================================================
  // Device
  // ===========================================================================

  logic                                             clk;
  logic                                             rst_n;
  logic                                             sweep_done;
  logic                                             decode_begin;
  logic                                             lap_ok;
  logic                                             scrub_enable;
  logic                                             scrub_idle;
  logic             [     STEP_W-1:0]               step;
  logic             [ GROW_LANES-1:0]               token_valid;
  logic             [ GROW_LANES-1:0]               token_ready;
  logic             [ GROW_LANES-1:0]               token_read;
  logic             [ GROW_LANES-1:0]               token_last;
  logic             [ GROW_LANES-1:0]               token_keep;
  cq_vertex_t       [ GROW_LANES-1:0]               token_vertex;
  cq_local_edge_e   [ GROW_LANES-1:0]               token_index;
  logic             [ GROW_LANES-1:0]               token_boundary;
  logic             [ GROW_LANES-1:0]               token_dead;
  logic             [ GROW_LANES-1:0][WEIGHT_W-1:0] token_weight;
  cq_support_bank_t [ GROW_LANES-1:0]               token_bank;
  cq_support_word_t [ GROW_LANES-1:0]               token_word;
  cq_vertex_t       [ GROW_LANES-1:0]               token_neighbor;
  logic                                             busy;
  logic             [ GROW_LANES-1:0]               result_valid;
  logic             [ GROW_LANES-1:0]               result_last;
  logic             [ GROW_LANES-1:0]               result_keep;
  cq_vertex_t       [ GROW_LANES-1:0]               result_vertex;
  logic             [ GROW_LANES-1:0]               result_event;
  logic             [ GROW_LANES-1:0]               result_boundary;
  cq_vertex_t       [ GROW_LANES-1:0]               result_neighbor;
  cq_local_edge_e   [ GROW_LANES-1:0]               result_index;
  logic                                             lookup_valid;
  logic             [LOCAL_EDGES-1:0]               lookup_present;
  logic             [LOCAL_EDGES-1:0][  EDGE_W-1:0] lookup_addr;
  logic                                             lookup_rsp_valid;
  logic             [LOCAL_EDGES-1:0]               lookup_rsp_full;

  logic             [ GROW_LANES-1:0][  EDGE_W-1:0] token_addr;

  always_comb begin
    for (int lane = 0; lane < GROW_LANES; lane++) begin
      token_bank[lane] = support_bank(token_addr[lane]);
      token_word[lane] = support_word(token_addr[lane]);
    end
  end

  cq_grow_support u_support (
      .clk             (clk),
      .rst_n           (rst_n),
      .sweep_done      (sweep_done),
      .decode_begin    (decode_begin),
      .lap_ok          (lap_ok),
      .scrub_enable    (scrub_enable),
      .scrub_idle      (scrub_idle),
      .step            (step),
      .pass_steps      (PASS_STEPS_W'(1)),
      .token_enable    (1'b1),
      .token_scan      (1'b0),
      .token_valid     (token_valid),
      .token_ready     (token_ready),
      .token_read      (token_read),
      .token_last      (token_last),
      .token_keep      (token_keep),
      .token_vertex    (token_vertex),
      .token_index     (token_index),
      .token_boundary  (token_boundary),
      .token_dead      (token_dead),
      .token_weight    (token_weight),
      .token_bank      (token_bank),
      .token_word      (token_word),
      .token_neighbor  (token_neighbor),
      .busy            (busy),
      .need            (),
      .result_valid    (result_valid),
      .result_last     (result_last),
      .result_keep     (result_keep),
      .result_vertex   (result_vertex),
      .result_event    (result_event),
      .result_boundary (result_boundary),
      .result_neighbor (result_neighbor),
      .result_index    (result_index),
      .lookup_valid    (lookup_valid),
      .lookup_present  (lookup_present),
      .lookup_addr     (lookup_addr),
      .lookup_rsp_valid(lookup_rsp_valid),
      .lookup_rsp_full (lookup_rsp_full)
  );

  // ===========================================================================
  // Reference
  // ===========================================================================

  int unsigned                   support_ref        [           EDGE_MAX];
  bit                            full_ref           [           EDGE_MAX];
  bit                            fresh_ref          [           EDGE_MAX];
  bit                            dead_of            [           EDGE_MAX];
  int unsigned                   weight_of          [           EDGE_MAX];
  int unsigned                   errors;
  int unsigned                   updates;
  int unsigned                   events;
  int unsigned                   lookups_done;
  int unsigned                   slots_full;
  int unsigned                   waits;
  int unsigned                   cycle;

  // Scrub issues of the last four cycles, newest first. An issue holds one
  // of stage 0 to 2 for three cycles and may write in the fourth.
  bit                            scrub_history      [                  4];
  bit                            swept;
  int unsigned                   swept_cycles;

  // Expected results per lane, each a delay line of the support latency
  bit                            expect_valid       [         GROW_LANES] [Latency];
  bit                            expect_event       [         GROW_LANES] [Latency];
  bit                            expect_keep        [         GROW_LANES] [Latency];
  bit                            lookup_expect_valid[EDGE_LOOKUP_LATENCY];
  bit          [LOCAL_EDGES-1:0] lookup_expect_full [EDGE_LOOKUP_LATENCY];

  function automatic void fail(input string text);
    errors++;
    if (errors <= 10) $display("  cycle %0d: %s", cycle, text);
  endfunction

  // ===========================================================================
  // Clock and checks
  // ===========================================================================

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Outputs are compared just after the edge that produced them
  task automatic check();
    cycle++;
    for (int lane = 0; lane < GROW_LANES; lane++) begin
      if (result_valid[lane] != expect_valid[lane][Latency-1]) begin
        fail($sformatf("lane %0d result valid %0b", lane, result_valid[lane]));
      end else if (result_valid[lane]) begin
        if (result_event[lane] != expect_event[lane][Latency-1]) begin
          fail($sformatf("lane %0d event %0b", lane, result_event[lane]));
        end
        if (result_keep[lane] != expect_keep[lane][Latency-1]) begin
          fail($sformatf("lane %0d keep %0b", lane, result_keep[lane]));
        end
      end
    end
    if (lookup_rsp_valid != lookup_expect_valid[EDGE_LOOKUP_LATENCY-1]) begin
      fail($sformatf("lookup response valid %0b", lookup_rsp_valid));
    end else if (lookup_rsp_valid
                 && lookup_rsp_full != lookup_expect_full[EDGE_LOOKUP_LATENCY-1]) begin
      fail($sformatf(
           "lookup full %b expected %b", lookup_rsp_full, lookup_expect_full[EDGE_LOOKUP_LATENCY-1]
           ));
    end
  endtask

  // Expected values move one stage per cycle, after the checks above
  task automatic advance_expect();
    for (int lane = 0; lane < GROW_LANES; lane++) begin
      for (int stage = Latency - 1; stage > 0; stage--) begin
        expect_valid[lane][stage] = expect_valid[lane][stage-1];
        expect_event[lane][stage] = expect_event[lane][stage-1];
        expect_keep[lane][stage]  = expect_keep[lane][stage-1];
      end
      expect_valid[lane][0] = 1'b0;
      expect_event[lane][0] = 1'b0;
      expect_keep[lane][0]  = 1'b0;
    end
    for (int stage = EDGE_LOOKUP_LATENCY - 1; stage > 0; stage--) begin
      lookup_expect_valid[stage] = lookup_expect_valid[stage-1];
      lookup_expect_full[stage]  = lookup_expect_full[stage-1];
    end
    lookup_expect_valid[0] = 1'b0;
    lookup_expect_full[0]  = '0;
  endtask

  task automatic tick();
    bit issue;
    issue = swept && scrub_enable && (token_valid == '0) && !lookup_valid;
    @(posedge clk);
    #1;
    if (rst_n) check();
    advance_expect();

    // scrub_idle against the issues in flight
    for (int stage = 3; stage > 0; stage--) scrub_history[stage] = scrub_history[stage-1];
    scrub_history[0] = issue;
    if (swept) swept_cycles++;
    if (scrub_idle && (scrub_history[0] || scrub_history[1] || scrub_history[2])) begin
      fail("scrub idle with a scrub in flight");
    end
    if (!scrub_idle && swept_cycles > 4 && !(scrub_history[0] || scrub_history[1]
        || scrub_history[2] || scrub_history[3])) begin
      fail("scrub busy with no scrub in flight");
    end

    // cycle watchdog
    if (cycle > CycleLimit) begin
      $display("FAIL support_random (watchdog: no end after %0d cycles)", CycleLimit);
      $display("0 passed, 1 failed");
      $finish;
    end
  endtask

  // ===========================================================================
  // Stimulus
  // ===========================================================================

  function automatic int unsigned random_edge(input int unsigned base);
    return (base + ($urandom % Window)) % EDGE_MAX;
  endfunction

  // One token from every lane that has one, until it is granted
  task automatic grow_cycle(input int unsigned base);
    for (int lane = 0; lane < GROW_LANES; lane++) begin
      if (!token_valid[lane] && ($urandom % 5) != 0) begin
        int unsigned addr;
        addr                 = random_edge(base);
        token_valid[lane]    = 1'b1;
        token_read[lane]     = ($urandom % 8) != 0;
        token_addr[lane]     = EDGE_W'(addr);
        token_weight[lane]   = WEIGHT_W'(weight_of[addr]);
        token_dead[lane]     = dead_of[addr];
        token_last[lane]     = 1'b1;
        token_keep[lane]     = 1'b1;
        token_vertex[lane]   = '0;
        token_neighbor[lane] = '0;
        token_index[lane]    = EDGE_NW;
        token_boundary[lane] = 1'b0;
      end
    end
    #1;
    for (int lane = 0; lane < GROW_LANES; lane++) begin
      if (token_valid[lane] && token_ready[lane]) begin
        int unsigned addr;
        bit          filled;
        bit          keep;
        addr   = int'(token_addr[lane]);
        filled = 1'b0;
        keep   = 1'b1;
        if (token_read[lane]) begin
          if (!full_ref[addr]) begin
            support_ref[addr]++;
            if (dead_of[addr] || support_ref[addr] >= 2 * (weight_of[addr] + 1)) begin
              full_ref[addr] = 1'b1;
              filled = 1'b1;
              events++;
            end
            updates++;
          end
          keep = !full_ref[addr] || filled || fresh_ref[addr];
          if (filled) fresh_ref[addr] = 1'b1;
        end
        expect_valid[lane][0] = 1'b1;
        expect_event[lane][0] = filled;
        expect_keep[lane][0]  = keep;
      end else if (token_valid[lane]) begin
        waits++;
      end
    end
    tick();
    for (int lane = 0; lane < GROW_LANES; lane++) begin
      if (expect_valid[lane][1]) token_valid[lane] = 1'b0;
    end
  endtask

  task automatic lookup_cycle(input int unsigned base);
    logic [SUPPORT_BANKS-1:0] taken;
    taken          = '0;
    lookup_valid   = 1'b1;
    lookup_present = '0;
    lookup_addr    = '0;
    for (int slot = 0; slot < LOCAL_EDGES; slot++) begin
      int unsigned addr;
      addr = ($urandom % 2 == 0) ? random_edge(base) : $urandom % EDGE_MAX;
      if (($urandom % 4) != 0 && !taken[support_bank(EDGE_W'(addr))]) begin
        taken[support_bank(EDGE_W'(addr))] = 1'b1;
        lookup_present[slot]               = 1'b1;
        lookup_addr[slot]                  = EDGE_W'(addr);
        lookup_expect_full[0][slot]        = full_ref[addr];
        slots_full += full_ref[addr];
      end
    end
    lookup_expect_valid[0] = 1'b1;
    lookups_done++;
    tick();
    lookup_valid = 1'b0;
  endtask

  initial begin
    rst_n        = 1'b0;
    decode_begin = 1'b0;
    scrub_enable = 1'b0;
    step         = '0;
    token_valid  = '0;
    token_read   = '0;
    token_last   = '0;
    token_keep   = '0;
    token_vertex = '0;
    for (int lane = 0; lane < GROW_LANES; lane++) token_index[lane] = EDGE_NW;
    token_boundary = '0;
    token_dead     = '0;
    token_weight   = '0;
    token_addr     = '0;
    token_neighbor = '0;
    lookup_valid   = 1'b0;
    lookup_present = '0;
    lookup_addr    = '0;
    errors         = 0;
    updates        = 0;
    events         = 0;
    lookups_done   = 0;
    slots_full     = 0;
    waits          = 0;
    cycle          = 0;
    swept          = 1'b0;
    swept_cycles   = 0;
    for (int stage = 0; stage < 4; stage++) scrub_history[stage] = 1'b0;
    for (int addr = 0; addr < EDGE_MAX; addr++) begin
      weight_of[addr] = $urandom % 4;
      dead_of[addr]   = ($urandom % 16) == 0;
    end
    for (int lane = 0; lane < GROW_LANES; lane++) begin
      for (int stage = 0; stage < Latency; stage++) expect_valid[lane][stage] = 1'b0;
    end
    for (int stage = 0; stage < EDGE_LOOKUP_LATENCY; stage++) lookup_expect_valid[stage] = 1'b0;

    repeat (4) tick();
    rst_n = 1'b1;
    while (!sweep_done) tick();
    swept = 1'b1;

    for (int decode = 0; decode < Decodes; decode++) begin
      int unsigned base;
      base = $urandom % EDGE_MAX;

      // new decode once the scrub has let go
      scrub_enable = 1'b1;
      repeat (50) tick();
      scrub_enable = 1'b0;
      while (!scrub_idle || !lap_ok) tick();
      decode_begin = 1'b1;
      tick();
      decode_begin = 1'b0;
      for (int addr = 0; addr < EDGE_MAX; addr++) begin
        support_ref[addr] = 0;
        full_ref[addr]    = 1'b0;
      end

      for (int grow_step = 1; grow_step <= Steps; grow_step++) begin
        step = STEP_W'(grow_step);
        for (int addr = 0; addr < EDGE_MAX; addr++) fresh_ref[addr] = 1'b0;
        for (int index = 0; index < TokenCycles; index++) grow_cycle(base);
        while (token_valid != '0) grow_cycle(base);
        repeat (Latency + 1) tick();
      end

      // lookups every cycle while the scrub runs beside them
      scrub_enable = 1'b1;
      for (int index = 0; index < Lookups; index++) lookup_cycle(base);
      repeat (EDGE_LOOKUP_LATENCY + 1) tick();
    end

    if (errors == 0 && updates > 0 && events > 0 && slots_full > 0) begin
      $display(
          "PASS support_random (%0d decodes, %0d edge updates, %0d fills, %0d bank waits, %0d lookups, %0d full slots, %0d cycles)",
          Decodes, updates, events, waits, lookups_done, slots_full, cycle);
      $display("1 passed, 0 failed");
    end else begin
      $display("FAIL support_random (%0d errors, %0d edge updates, %0d fills, %0d lookups)",
               errors, updates, events, lookups_done);
      $display("0 passed, 1 failed");
    end
    $finish;
  end

endmodule
/* verilator lint_on UNUSEDSIGNAL */
