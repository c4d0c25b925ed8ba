// =============================================================================
// cq_ingress_formal.sv  Formal harness of cq_ingress, epoch switch points
// =============================================================================

module cq_ingress_formal
  import cq_pkg::*;
#(
    parameter bit HEAD_CHECK = 1'b0
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  s_axis_tvalid,
    input logic [    BEAT_W-1:0] s_axis_tdata,
    input logic                  s_axis_tlast,
    input logic [   TUSER_W-1:0] s_axis_tuser,
    input logic                  pending,
    input logic [   ROUND_W-1:0] act_round,
    input cq_bank_t [1:0]        bank,
    input logic [   STAMP_W-1:0] now,
    input logic                  desc_ready,
    input logic                  read_enable,
    input logic [    POOL_W-1:0] read_slot,
    input logic [BEAT_IDX_W-1:0] read_word,
    input logic                  free
);

  // ===========================================================================
  // Reset
  // ===========================================================================

  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n);
    else assume (rst_n);
  end

  // ===========================================================================
  // Unit
  // ===========================================================================

  cq_bank_if   bank_if ();
  cq_arm_if    arm_if ();
  cq_desc_if   desc_if ();
  cq_status_if status_if ();

  logic s_axis_tready;

  cq_ingress u_ingress (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .s_axis_tdata (s_axis_tdata),
      .s_axis_tlast (s_axis_tlast),
      .s_axis_tuser (s_axis_tuser),
      .bank_if      (bank_if.user),
      .arm_if       (arm_if.ingress),
      .desc_if      (desc_if.ingress),
      .status_if    (status_if.ingress)
  );

  // ===========================================================================
  // Epoch and arm state of cq_cfg
  // ===========================================================================

  logic               active_bank;
  logic [EPOCH_W-1:0] epoch;
  logic               locked;
  logic               idle_next;
  logic [ROUND_W-1:0] act_round_previous;

  // The bank and the epoch switch on the edge that takes the activating round
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active_bank <= 1'b0;
      epoch       <= '0;
      locked      <= 1'b0;
      idle_next   <= 1'b0;
    end else begin
      if (arm_if.activate) begin
        active_bank <= !active_bank;
        epoch       <= epoch + 1'b1;
      end
      locked    <= pending || arm_if.claim;
      idle_next <= arm_if.activate || arm_if.reject_late;
    end
    act_round_previous <= act_round;
  end

  assign bank_if.bank        = bank;
  assign bank_if.active_bank = active_bank;
  assign bank_if.epoch       = epoch;
  assign arm_if.pending      = pending;
  assign arm_if.pending_bank = !active_bank;
  assign arm_if.act_round    = act_round;

  // ACT_ROUND is locked while the arm state is not idle, and an activation or
  // a late rejection returns the arm state to idle
  always_comb begin
    if (rst_n && started) begin
      if (locked && (pending || arm_if.claim)) assume (act_round == act_round_previous);
      if (idle_next) assume (!pending);
    end
  end

  // ===========================================================================
  // Window side
  // ===========================================================================

  assign status_if.now       = now;
  assign desc_if.ready       = desc_ready;
  assign desc_if.read_enable = read_enable;
  assign desc_if.read_slot   = read_slot;
  assign desc_if.read_word   = read_word;
  assign desc_if.free        = free;

  // The window frees a slot only after taking its descriptor. Allowing a free
  // whenever the pool holds a round covers that and more.
  always_comb begin
    if (rst_n && started) assume (!free || u_ingress.pool_count != '0);
  end

  // ===========================================================================
  // Activation at a round boundary
  // ===========================================================================

  logic last_beat_taken;

  assign last_beat_taken = s_axis_tvalid && s_axis_tready && s_axis_tlast;

  activate_at_last_beat : assert property (@(posedge clk)
      !rst_n || !arm_if.activate || last_beat_taken);

  activate_accepts_round : assert property (@(posedge clk)
      !rst_n || !arm_if.activate || arm_if.accept);

  // ===========================================================================
  // Epoch of consecutive descriptors
  // ===========================================================================

  // A descriptor may change the epoch or the bank only as the round that
  // activated them, which is a transition round when stored and a hole when
  // dropped. Reset counts as a descriptor of epoch 0 and bank 0.
  logic               queued;
  cq_desc_t           queued_desc;
  logic [EPOCH_W-1:0] queued_epoch;
  logic               queued_bank;
  logic               queued_switch;
  logic               queued_first;

  assign queued        = u_ingress.u_queue.push_valid;
  assign queued_desc   = cq_desc_t'(u_ingress.u_queue.push_data[$bits(cq_desc_t)-1:0]);
  assign queued_switch = (queued_desc.epoch != queued_epoch) || (queued_desc.bank != queued_bank);
  assign queued_first  = queued_desc.flags[STATUS_TRANSITION] || queued_desc.hole;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queued_epoch <= '0;
      queued_bank  <= 1'b0;
    end else if (queued) begin
      queued_epoch <= queued_desc.epoch;
      queued_bank  <= queued_desc.bank;
    end
  end

  queued_epoch_steps : assert property (@(posedge clk)
      !rst_n || !queued || !queued_switch
      || (queued_first && queued_desc.epoch == queued_epoch + 1'b1
          && queued_desc.bank != queued_bank));

  // The same rule at the queue head, after the descriptor RAM
  if (HEAD_CHECK) begin : g_head
    logic               taken;
    logic [EPOCH_W-1:0] taken_epoch;
    logic               taken_bank;
    logic               taken_switch;
    logic               taken_first;

    assign taken        = desc_if.valid && desc_ready;
    assign taken_switch = (desc_if.desc.epoch != taken_epoch) || (desc_if.desc.bank != taken_bank);
    assign taken_first  = desc_if.desc.flags[STATUS_TRANSITION] || desc_if.desc.hole;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        taken_epoch <= '0;
        taken_bank  <= 1'b0;
      end else if (taken) begin
        taken_epoch <= desc_if.desc.epoch;
        taken_bank  <= desc_if.desc.bank;
      end
    end

    head_epoch_steps : assert property (@(posedge clk)
        !rst_n || !taken || !taken_switch
        || (taken_first && desc_if.desc.epoch == taken_epoch + 1'b1
            && desc_if.desc.bank != taken_bank));

    epoch_switch_taken : cover property (@(posedge clk) rst_n && taken && taken_switch);
  end

  // ===========================================================================
  // Reachability
  // ===========================================================================

  activation_seen : cover property (@(posedge clk) rst_n && arm_if.activate);

  epoch_switch_queued : cover property (@(posedge clk) rst_n && queued && queued_switch);

endmodule
