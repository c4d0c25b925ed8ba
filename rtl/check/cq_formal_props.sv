// =============================================================================
// cq_formal_props.sv  Formal proof properties as simulation assertions
// =============================================================================

// A checker reads only the fields that its properties need
/* verilator lint_off UNUSEDSIGNAL */
module cq_formal_props
  import cq_pkg::*;
  import cq_uf_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // round stream and activation
    input logic s_axis_tvalid,
    input logic s_axis_tready,
    input logic s_axis_tlast,
    input logic activate,
    input logic accept,

    // descriptors entering and leaving the queue
    input logic     queue_push,
    input cq_desc_t queue_desc,
    input logic     desc_valid,
    input logic     desc_ready,
    input cq_desc_t desc,

    // commit rounds and records
    input logic                   commit_valid,
    input logic                   commit_ready,
    input cq_round_t              commit_round,
    input logic                   m_axis_tvalid,
    input logic                   m_axis_tready,
    input logic      [BEAT_W-1:0] m_axis_tdata,
    input logic                   m_axis_tlast
);

  // Both frame buffers, and the records still held by cq_egress
  localparam int RecordSlots = FRAME_BUFFERS * LAYER_MAX + 4;
  localparam int RecordSlotW = $clog2(RecordSlots);
  localparam int RecordCountW = $clog2(RecordSlots + 1);
  localparam int StepW = $clog2(VERTEX_MAX + 1);
  localparam int TableW = UF_WORD_W + UF_BANK_W;
  localparam int TableWords = UF_BANKS * UF_BANK_WORDS;

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ===========================================================================
  // Activation at a round boundary
  // ===========================================================================

  activate_at_last_beat :
  assert property (activate |-> s_axis_tvalid && s_axis_tready && s_axis_tlast)
  else $error("activation outside the last beat of a packet");

  activate_accepts_round :
  assert property (activate |-> accept)
  else $error("activation without an accepted round");

  // ===========================================================================
  // Epoch of consecutive descriptors
  // ===========================================================================

  // A new epoch or bank starts only on the activating round, which is a
  // transition round when it is stored and a hole when it is dropped
  logic [EPOCH_W-1:0] queue_epoch;
  logic               queue_bank;
  logic [EPOCH_W-1:0] head_epoch;
  logic               head_bank;
  logic               desc_pop;

  assign desc_pop = desc_valid && desc_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queue_epoch <= '0;
      queue_bank  <= 1'b0;
      head_epoch  <= '0;
      head_bank   <= 1'b0;
    end else begin
      if (queue_push) begin
        queue_epoch <= queue_desc.epoch;
        queue_bank  <= queue_desc.bank;
      end
      if (desc_pop) begin
        head_epoch <= desc.epoch;
        head_bank  <= desc.bank;
      end
    end
  end

  queued_epoch_steps :
  assert property (queue_push && (queue_desc.epoch != queue_epoch || queue_desc.bank != queue_bank)
                   |-> (queue_desc.flags[STATUS_TRANSITION] || queue_desc.hole)
                       && queue_desc.epoch == queue_epoch + 1'b1 && queue_desc.bank != queue_bank)
  else $error("descriptor of round %0d changes the epoch outside an activation", queue_desc.round);

  head_epoch_steps :
  assert property (desc_pop && (desc.epoch != head_epoch || desc.bank != head_bank)
                   |-> (desc.flags[STATUS_TRANSITION] || desc.hole)
                       && desc.epoch == head_epoch + 1'b1 && desc.bank != head_bank)
  else $error("queue head of round %0d changes the epoch outside an activation", desc.round);

  // ===========================================================================
  // Records follow the commit rounds
  // ===========================================================================

  logic [ RecordSlots-1:0][ROUND_W-1:0] record_round;
  logic [ RecordSlotW-1:0]              record_write;
  logic [ RecordSlotW-1:0]              record_read;
  logic [RecordCountW-1:0]              record_count;
  logic                                 commit_fire;
  logic                                 out_fire;
  logic                                 out_first;
  logic                                 record_end;

  assign commit_fire = commit_valid && commit_ready;
  assign out_fire    = m_axis_tvalid && m_axis_tready;
  assign record_end  = out_fire && m_axis_tlast;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      record_write <= '0;
      record_read  <= '0;
      record_count <= '0;
      out_first    <= 1'b1;
    end else begin
      if (commit_fire) begin
        record_round[record_write] <= commit_round.round;
        record_write <= (int'(record_write) == RecordSlots - 1) ? '0 : record_write + 1'b1;
      end
      if (record_end) begin
        record_read <= (int'(record_read) == RecordSlots - 1) ? '0 : record_read + 1'b1;
      end
      if (commit_fire && !record_end) record_count <= record_count + 1'b1;
      else if (record_end && !commit_fire) record_count <= record_count - 1'b1;
      if (out_fire) out_first <= m_axis_tlast;
    end
  end

  record_was_committed :
  assert property (out_fire && out_first |-> record_count != '0)
  else $error("record of round %0d without a commit round", m_axis_tdata[ROUND_W-1:0]);

  record_in_order :
  assert property (out_fire && out_first && record_count != '0
                   |-> m_axis_tdata[HEADER_ROUND_LSB+:ROUND_W] == record_round[record_read])
  else
    $error(
        "record of round %0d where round %0d was due",
        m_axis_tdata[ROUND_W-1:0],
        record_round[record_read]
    );

  records_bounded :
  assert property (int'(record_count) < RecordSlots)
  else $error("more rounds awaiting records than the frame buffers hold");

  // ===========================================================================
  // Root tables stay acyclic
  // ===========================================================================

  // The checker is bound into cq_top, so the banks are reached by name from
  // there. A write can only close a cycle through the vertex it wrote, so the
  // chain of every vertex written in the previous cycle is followed to its
  // root in a shadow of the table.
  for (genvar g = 0; g < GRAPHS; g++) begin : g_graph
    logic        [UF_BANKS-1:0]                write_enable;
    logic        [UF_BANKS-1:0][UF_WORD_W-1:0] write_word;
    cq_uf_word_t [UF_BANKS-1:0]                write_data;
    logic        [UF_BANKS-1:0]                written;
    logic        [UF_BANKS-1:0][   TableW-1:0] write_vertex;
    logic        [UF_BANKS-1:0][   TableW-1:0] written_vertex;
    logic        [UF_BANKS-1:0]                chain_ok;
    logic        [UF_TAG_W-1:0]                generation;
    logic                                      init_done;
    cq_uf_word_t                               shadow         [TableWords];

    assign generation = g_engine[g].u_uf.generation;
    assign init_done  = g_engine[g].u_uf.init_done;

    for (genvar b = 0; b < UF_BANKS; b++) begin : g_bank
      logic [UF_BANK_W-1:0] low;

      assign write_enable[b] = g_engine[g].u_uf.g_bank[b].u_bank.ram_write_enable;
      assign write_word[b] = g_engine[g].u_uf.g_bank[b].u_bank.ram_write_word;
      assign write_data[b] = g_engine[g].u_uf.g_bank[b].u_bank.ram_write_data;

      // Inverse of the bank map for the written word
      assign low = UF_BANK_W'(b) - UF_BANK_W'(32'(write_word[b][UF_BANK_W-1:0]) * UF_STRIDE);
      assign write_vertex[b] = {write_word[b], low};
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        written <= '0;
      end else begin
        written <= write_enable;
      end
      written_vertex <= write_vertex;
      for (int b = 0; b < UF_BANKS; b++) begin
        if (write_enable[b]) shadow[write_vertex[b]] <= write_data[b];
      end
    end

    always_comb begin
      for (int b = 0; b < UF_BANKS; b++) begin
        logic [TableW-1:0] cursor;
        logic              open;
        logic [ StepW-1:0] steps;

        cursor      = written_vertex[b];
        open        = uf_live(shadow[cursor], generation) && !shadow[cursor].root;
        steps       = '0;
        chain_ok[b] = 1'b1;
        while (open && chain_ok[b]) begin
          cursor = TableW'(shadow[cursor].payload.link.parent);
          steps  = steps + 1'b1;
          if (int'(cursor) >= VERTEX_MAX || !uf_live(
                  shadow[cursor], generation
              ) || cursor == written_vertex[b] || int'(steps) >= VERTEX_MAX) begin
            chain_ok[b] = 1'b0;
          end else begin
            open = !shadow[cursor].root;
          end
        end
      end
    end

    for (genvar b = 0; b < UF_BANKS; b++) begin : g_check
      chain_reaches_root :
      assert property (written[b] && init_done |-> chain_ok[b])
      else $error("graph %0d: vertex %0d does not reach a root", g, written_vertex[b]);
    end
  end

endmodule
/* verilator lint_on UNUSEDSIGNAL */

bind cq_top cq_formal_props u_formal_props (
    .clk          (clk),
    .rst_n        (rst_n),
    .s_axis_tvalid(s_axis_tvalid),
    .s_axis_tready(s_axis_tready),
    .s_axis_tlast (s_axis_tlast),
    .activate     (arm_if.activate),
    .accept       (arm_if.accept),
    .queue_push   (u_ingress.u_queue.push_valid),
    .queue_desc   (u_ingress.u_queue.push_data[$bits(cq_pkg::cq_desc_t)-1:0]),
    .desc_valid   (desc_if.valid),
    .desc_ready   (desc_if.ready),
    .desc         (desc_if.desc),
    .commit_valid (commit_if.valid),
    .commit_ready (commit_if.ready),
    .commit_round (commit_if.round),
    .m_axis_tvalid(m_axis_tvalid),
    .m_axis_tready(m_axis_tready),
    .m_axis_tdata (m_axis_tdata),
    .m_axis_tlast (m_axis_tlast)
);
