// =============================================================================
// cq_grow_support.sv  Edge support table and its update pipeline
// =============================================================================

module cq_grow_support
  import cq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // decode control
    output logic              sweep_done,
    input  logic              decode_begin,
    output logic              lap_ok,
    input  logic              scrub_enable,
    output logic              scrub_idle,
    input  logic [STEP_W-1:0] step,

    // edge tokens, one per cycle, never stalled
    input  logic                          token_valid,
    input  logic                          token_read,
    input  logic                          token_scan,
    input  logic                          token_last,
    input  logic                          token_keep,
    input  cq_vertex_t                    token_vertex,
    input  cq_local_edge_e                token_index,
    input  logic                          token_boundary,
    input  logic                          token_dead,
    input  logic           [WEIGHT_W-1:0] token_weight,
    input  logic           [  EDGE_W-1:0] token_addr,
    input  cq_vertex_t                    token_neighbor,
    output logic                          busy,

    // results, in token order
    output logic           result_valid,
    output logic           result_last,
    output logic           result_keep,
    output cq_vertex_t     result_vertex,
    output logic           result_event,
    output logic           result_boundary,
    output cq_vertex_t     result_neighbor,
    output cq_local_edge_e result_index,

    // full-edge lookups
    input  logic              lookup_valid,
    input  logic [EDGE_W-1:0] lookup_addr,
    output logic              lookup_rsp_valid,
    output logic              lookup_rsp_full
);

  // ===========================================================================
  // Table layout
  // ===========================================================================

  // Even and odd edge addresses sit in two banks, so the sweep after reset
  // writes two words per cycle and ends within the reset budget.
  localparam int Banks = 2;
  localparam int BankWords = (EDGE_MAX + 1) / 2;
  localparam int BankAddressWidth = $clog2(BankWords);

  // A word is valid only when its tag equals the decode generation. The scrub
  // rewrites every word within LapLimit decodes, so a tag never wraps onto
  // the current generation.
  localparam int GenWidth = 9;
  localparam int LapLimit = 2 ** (GenWidth - 1) - 1;

  typedef logic [GenWidth-1:0] gen_t;
  typedef logic [EDGE_W-1:0] edge_addr_t;
  typedef logic [BankAddressWidth-1:0] bank_addr_t;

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
    logic                valid;
    op_e                 op;
    logic                read;
    logic                scan;
    logic                last;
    logic                keep;
    cq_vertex_t          vertex;
    cq_local_edge_e      index;
    logic                boundary;
    logic                dead;
    logic [WEIGHT_W-1:0] weight;
    edge_addr_t          addr;
    cq_vertex_t          neighbor;
  } stage_t;

  typedef struct packed {
    logic       valid;
    logic       grow;
    edge_addr_t addr;
    entry_t     data;
  } write_t;

  typedef struct packed {
    logic       valid;
    edge_addr_t addr;
    entry_t     data;
  } forward_t;

  localparam edge_addr_t LastEdge = edge_addr_t'(EDGE_MAX - 1);
  localparam bank_addr_t LastBankWord = bank_addr_t'(BankWords - 1);

  function automatic bank_addr_t bank_word(edge_addr_t addr);
    return bank_addr_t'(addr >> 1);
  endfunction

  // ===========================================================================
  // Generation, sweep and scrub
  // ===========================================================================

  gen_t       gen;
  gen_t       lap_gen;
  gen_t       next_age;
  logic       sweeping;
  bank_addr_t sweep_word;
  edge_addr_t scrub_addr;
  logic       scrub_issue;

  assign sweep_done = !sweeping;
  assign next_age   = gen + 1'b1 - lap_gen;
  assign lap_ok     = (next_age <= gen_t'(LapLimit));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      gen        <= '0;
      lap_gen    <= '0;
      sweeping   <= 1'b1;
      sweep_word <= '0;
      scrub_addr <= '0;
    end else begin
      if (sweeping) begin
        sweep_word <= sweep_word + 1'b1;
        if (sweep_word == LastBankWord) begin
          sweeping <= 1'b0;
        end
      end
      if (decode_begin) begin
        gen <= gen + 1'b1;
      end
      if (scrub_issue) begin
        if (scrub_addr == LastEdge) begin
          scrub_addr <= '0;
          lap_gen    <= gen;
        end else begin
          scrub_addr <= scrub_addr + 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // Read pipeline
  // ===========================================================================

  stage_t                 stage0;
  stage_t                 stage1;
  stage_t                 stage2;
  stage_t                 stage_next;
  logic       [Banks-1:0] read_enable;
  entry_t     [Banks-1:0] read_data;
  write_t                 write_q;
  forward_t               forward1_q;
  forward_t               forward2_q;
  logic       [Banks-1:0] write_enable;
  bank_addr_t             write_word;
  entry_t                 write_word_data;

  // Tokens, then lookups, then the scrub take the read port
  assign scrub_issue = scrub_enable && !sweeping && !token_valid && !lookup_valid;

  always_comb begin
    stage_next = '0;
    if (token_valid) begin
      stage_next.valid    = 1'b1;
      stage_next.op       = OP_TOKEN;
      stage_next.read     = token_read;
      stage_next.scan     = token_scan;
      stage_next.last     = token_last;
      stage_next.keep     = token_keep;
      stage_next.vertex   = token_vertex;
      stage_next.index    = token_index;
      stage_next.boundary = token_boundary;
      stage_next.dead     = token_dead;
      stage_next.weight   = token_weight;
      stage_next.addr     = token_addr;
      stage_next.neighbor = token_neighbor;
    end else if (lookup_valid) begin
      stage_next.valid = 1'b1;
      stage_next.op    = OP_LOOKUP;
      stage_next.read  = 1'b1;
      stage_next.addr  = lookup_addr;
    end else if (scrub_issue) begin
      stage_next.valid = 1'b1;
      stage_next.op    = OP_SCRUB;
      stage_next.read  = 1'b1;
      stage_next.addr  = scrub_addr;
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

  assign busy = (stage0.valid && stage0.op == OP_TOKEN) || (stage1.valid && stage1.op == OP_TOKEN)
      || (stage2.valid && stage2.op == OP_TOKEN);
  assign scrub_idle = !(stage0.valid && stage0.op == OP_SCRUB)
      && !(stage1.valid && stage1.op == OP_SCRUB) && !(stage2.valid && stage2.op == OP_SCRUB)
      && !write_q.valid;

  // ===========================================================================
  // Banks
  // ===========================================================================

  assign write_word = sweeping ? sweep_word : bank_word(write_q.addr);
  assign write_word_data = sweeping ? '0 : write_q.data;

  for (genvar bank = 0; bank < Banks; bank++) begin : g_bank
    logic [EntryWidth-1:0] bank_data;

    assign read_enable[bank]  = stage0.valid && stage0.read && (stage0.addr[0] == bank[0]);
    assign write_enable[bank] = sweeping || (write_q.valid && (write_q.addr[0] == bank[0]));
    assign read_data[bank]    = entry_t'(bank_data);

    cq_sram_2p #(
        .WORDS(BankWords),
        .WIDTH(EntryWidth)
    ) u_bank (
        .clk          (clk),
        .read_enable  (read_enable[bank]),
        .read_address (bank_word(stage0.addr)),
        .read_data    (bank_data),
        .write_enable (write_enable[bank]),
        .write_address(write_word),
        .write_data   (write_word_data)
    );
  end

  // ===========================================================================
  // Update
  // ===========================================================================

  entry_t                 entry;
  logic                   entry_valid;
  logic                   entry_full;
  logic                   entry_fresh;
  logic   [SUPPORT_W-1:0] entry_support;
  logic   [SUPPORT_W-1:0] grown;
  logic   [   WEIGHT_W:0] weight_units;
  logic   [SUPPORT_W-1:0] target;
  logic                   becomes_full;
  logic                   token_now;
  logic                   grow_write;
  logic                   scrub_write;
  logic                   keep_now;
  logic                   keep_acc;
  write_t                 write_next;

  // The three updates before this one may not have reached the RAM when this
  // word was read, so the newest matching one replaces the read data.
  always_comb begin
    entry = read_data[stage2.addr[0]];
    if (forward2_q.valid && forward2_q.addr == stage2.addr) entry = forward2_q.data;
    if (forward1_q.valid && forward1_q.addr == stage2.addr) entry = forward1_q.data;
    if (write_q.grow && write_q.addr == stage2.addr) entry = write_q.data;
  end

  assign entry_valid   = (entry.tag == gen);
  assign entry_full    = entry_valid && entry.full;
  assign entry_fresh   = entry_full && (entry.full_step == step);
  assign entry_support = entry_valid ? entry.support : '0;
  assign grown         = entry_support + 1'b1;
  assign weight_units  = {1'b0, stage2.weight} + 1'b1;
  assign target        = SUPPORT_W'({weight_units, 1'b0});
  assign becomes_full  = stage2.dead || (grown >= target);

  assign token_now     = stage2.valid && (stage2.op == OP_TOKEN);
  assign grow_write    = token_now && stage2.read && !stage2.scan && !entry_full;
  assign scrub_write   = stage2.valid && (stage2.op == OP_SCRUB) && !entry_valid;

  always_comb begin
    write_next = '0;
    if (grow_write) begin
      write_next.valid          = 1'b1;
      write_next.grow           = 1'b1;
      write_next.addr           = stage2.addr;
      write_next.data.tag       = gen;
      write_next.data.full_step = step;
      write_next.data.full      = becomes_full;
      write_next.data.support   = becomes_full ? target : grown;
    end else if (scrub_write) begin
      write_next.valid    = 1'b1;
      write_next.addr     = stage2.addr;
      write_next.data.tag = gen;
    end
  end

  // A growing vertex stays while an edge is open or filled in this step. The
  // recovery scan keeps only vertices with an open edge.
  always_comb begin
    if (!stage2.read) begin
      keep_now = stage2.keep;
    end else if (stage2.scan) begin
      keep_now = !entry_full;
    end else begin
      keep_now = !entry_full ? 1'b1 : entry_fresh;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_q    <= '0;
      forward1_q <= '0;
      forward2_q <= '0;
      keep_acc   <= 1'b0;
    end else begin
      write_q          <= write_next;
      forward1_q.valid <= write_q.grow;
      forward1_q.addr  <= write_q.addr;
      forward1_q.data  <= write_q.data;
      forward2_q       <= forward1_q;
      if (token_now) begin
        keep_acc <= stage2.last ? 1'b0 : (keep_acc || keep_now);
      end
    end
  end

  // ===========================================================================
  // Results
  // ===========================================================================

  assign result_valid = token_now;
  assign result_last = stage2.last;
  assign result_keep = keep_acc || keep_now;
  assign result_vertex = stage2.vertex;
  assign result_event    = (grow_write && becomes_full) || (token_now && stage2.read && stage2.scan && entry_fresh);
  assign result_boundary = stage2.boundary;
  assign result_neighbor = stage2.neighbor;
  assign result_index = stage2.index;

  assign lookup_rsp_valid = stage2.valid && (stage2.op == OP_LOOKUP);
  assign lookup_rsp_full = entry_full;

endmodule
