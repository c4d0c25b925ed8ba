// =============================================================================
// cq_cfg.sv  APB registers, configuration banks and arming
// =============================================================================

module cq_cfg
  import cq_pkg::*;
(
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                             psel,
    input  logic                             penable,
    input  logic                             pwrite,
    input  logic            [APB_ADDR_W-1:0] paddr,
    input  logic            [          31:0] pwdata,
    input  logic            [           3:0] pstrb,
    input  logic            [           2:0] pprot,
    output logic            [          31:0] prdata,
    output logic                             pready,
    output logic                             pslverr,
           cq_bank_if.cfg                    bank_if,
           cq_arm_if.cfg                     arm_if,
           cq_status_if.cfg                  status_if,
           cq_reg_if.cfg                     reg_if
);

  localparam int ByteWidth = 8;
  localparam int GeometryWidth = 5;
  localparam int OutstandingW = 32;

  typedef logic [31:0] word_t;
  typedef logic [OutstandingW-1:0] outstanding_t;

  // ===========================================================================
  // APB decode
  // ===========================================================================
  // The address is classified in the setup phase and the access phase adds
  // only the live state (locks, arm state), which keeps paddr off the long
  // paths to prdata and pslverr.
  typedef struct packed {
    logic status;
    logic id;
    logic param;
    logic ctrl;
    logic act_round;
    logic arm_status;
    logic epoch;
    logic shadow;
    logic active;
  } target_t;

  target_t                        target;
  target_t                        target_q;
  logic          [APB_ADDR_W-1:0] address_q;
  logic                           access;
  logic                           ready_q;
  logic                           aligned;
  logic                           in_registers;
  logic                           window_mapped;
  logic                           arm_bit;
  logic                           disarm_bit;
  logic                           local_error;
  logic                           write_ok;
  logic                           shadow_locked;
  logic                           shadow_bank;

  cq_arm_state_e                  arm_state_q;
  logic                           armed_bank_q;
  logic                           disarm_held_q;
  logic                           active_bank_q;
  logic          [   EPOCH_W-1:0] epoch_q;
  logic          [   ROUND_W-1:0] act_round_q;
  outstanding_t  [           1:0] outstanding_q;

  assign aligned      = (paddr[1:0] == 2'b00);
  assign in_registers = (paddr[11:10] == 2'b00);

  always_comb begin
    target = '0;
    target.status = aligned && in_registers && (paddr >= REG_ERR_STATUS) && (paddr <= REG_BACKLOG);
    target.id = (paddr == REG_ID);
    target.param = (paddr == REG_PARAM);
    target.ctrl = (paddr == REG_CTRL);
    target.act_round = (paddr == REG_ACT_ROUND);
    target.arm_status = (paddr == REG_ARM_STATUS);
    target.epoch = (paddr == REG_EPOCH);
    target.shadow = aligned && (paddr[11:10] == 2'b01);
    target.active = aligned && (paddr[11:10] == 2'b10);
  end

  always_ff @(posedge clk) begin
    if (psel) begin
      target_q  <= target;
      address_q <= paddr;
    end
  end

  // Every transfer acts in its first access cycle and completes with one
  // wait state, so that no port reaches prdata, pslverr or pready without
  // passing a flop.
  assign access        = psel && penable && !ready_q && rst_n;
  assign shadow_bank   = !active_bank_q;
  assign shadow_locked = (arm_state_q != ARM_IDLE) || (outstanding_q[shadow_bank] != '0);

  // Commands count only where their byte is strobed
  assign arm_bit       = pstrb[0] && pwdata[CTRL_ARM];
  assign disarm_bit    = pstrb[0] && pwdata[CTRL_DISARM];

  always_comb begin
    local_error = 1'b0;
    if (target_q.id || target_q.param || target_q.arm_status || target_q.epoch) begin
      local_error = pwrite;
    end else if (target_q.ctrl) begin
      local_error = pwrite && arm_bit && disarm_bit;
    end else if (target_q.act_round) begin
      local_error = pwrite && (arm_state_q != ARM_IDLE);
    end else if (target_q.shadow) begin
      local_error = !window_mapped || (pwrite && shadow_locked);
    end else if (target_q.active) begin
      local_error = !window_mapped || pwrite;
    end else if (!target_q.status) begin
      local_error = 1'b1;
    end
  end

  assign write_ok          = access && pwrite && !local_error;

  // ===========================================================================
  // Status register forwarding
  // ===========================================================================
  assign reg_if.select     = access && target_q.status;
  assign reg_if.write      = pwrite;
  assign reg_if.addr       = address_q;
  assign reg_if.write_data = pwdata;
  assign reg_if.strobe     = pstrb;

  // ===========================================================================
  // Banks
  // ===========================================================================
  cq_bank_t [1:0]                    bank;
  logic     [1:0][GeometryWidth-1:0] distance;
  logic     [1:0][GeometryWidth-1:0] window;
  word_t    [1:0]                    read_word;

  cq_cfg_bank #(
      .GEOMETRY_W(GeometryWidth)
  ) u_bank (
      .clk       (clk),
      .rst_n     (rst_n),
      .capture   (psel),
      .address   (paddr[9:2]),
      .mapped    (window_mapped),
      .write     (write_ok && target_q.shadow),
      .write_bank(shadow_bank),
      .write_data(pwdata),
      .strobe    (pstrb),
      .banks     (bank),
      .distance  (distance),
      .window    (window),
      .read_data (read_word)
  );

  assign bank_if.bank        = bank;
  assign bank_if.active_bank = active_bank_q;
  assign bank_if.epoch       = epoch_q;

  // ===========================================================================
  // Validation
  // ===========================================================================
  logic       arm_command;
  logic       disarm_command;
  logic       shadow_busy;
  logic       start_validation;
  logic       abort_validation;
  logic       validate_done;
  cq_reject_e validate_reason;

  assign arm_command      = write_ok && target_q.ctrl && arm_bit;
  assign disarm_command   = write_ok && target_q.ctrl && disarm_bit;
  assign shadow_busy      = (outstanding_q[shadow_bank] != '0);
  assign start_validation = arm_command && (arm_state_q == ARM_IDLE) && !shadow_busy;
  assign abort_validation = disarm_command && (arm_state_q == ARM_VALIDATING);

  cq_cfg_validate #(
      .GEOMETRY_W(GeometryWidth)
  ) u_validate (
      .clk             (clk),
      .rst_n           (rst_n),
      .start           (start_validation),
      .abort           (abort_validation),
      .dead_stab       (bank[armed_bank_q].dead_stab),
      .valid_activation(bank[armed_bank_q].valid_activation),
      .valid_prep      (bank[armed_bank_q].valid_prep),
      .dead_qubit      (bank[armed_bank_q].dead_qubit),
      .cut_xframe      (bank[armed_bank_q].cut_xframe),
      .cut_zframe      (bank[armed_bank_q].cut_zframe),
      .distance        (distance[armed_bank_q]),
      .window          (window[armed_bank_q]),
      .done            (validate_done),
      .reason          (validate_reason)
  );

  // ===========================================================================
  // Arm state
  // ===========================================================================
  logic          validation_over;
  logic          validation_failed;
  logic          activation;
  logic          late;
  logic          pending_rejected;
  logic          busy_rejected;
  logic          reject;
  cq_reject_e    reject_reason;
  cq_reject_e    last_reason_q;
  cq_arm_state_e arm_state_d;
  logic          armed_bank_d;
  logic          disarm_held_d;

  assign validation_over   = (arm_state_q == ARM_VALIDATING) && validate_done && !disarm_command;
  assign validation_failed = validation_over && (validate_reason != REJECT_NONE);
  assign activation        = (arm_state_q == ARM_PENDING) && arm_if.activate;
  assign late              = (arm_state_q == ARM_PENDING) && arm_if.reject_late && !activation;
  assign pending_rejected  = arm_command && (arm_state_q != ARM_IDLE);
  assign busy_rejected     = arm_command && (arm_state_q == ARM_IDLE) && shadow_busy;

  // A PENDING rejection is the one reported when it meets another in the
  // same cycle, because it answers the latest write
  always_comb begin
    reject        = validation_failed || late || pending_rejected || busy_rejected;
    reject_reason = REJECT_NONE;
    if (pending_rejected) begin
      reject_reason = REJECT_PENDING;
    end else if (busy_rejected) begin
      reject_reason = REJECT_BUSY;
    end else if (late) begin
      reject_reason = REJECT_LATE;
    end else if (validation_failed) begin
      reject_reason = validate_reason;
    end
  end

  always_comb begin
    arm_state_d   = arm_state_q;
    armed_bank_d  = armed_bank_q;
    disarm_held_d = disarm_held_q;
    unique case (arm_state_q)
      ARM_IDLE: begin
        if (start_validation) begin
          arm_state_d  = ARM_VALIDATING;
          armed_bank_d = shadow_bank;
        end
      end
      ARM_VALIDATING: begin
        // A disarm in the cycle of the result wins and nothing is reported
        if (disarm_command || validation_failed) begin
          arm_state_d = ARM_IDLE;
        end else if (validation_over) begin
          arm_state_d = ARM_PENDING;
        end
      end
      ARM_PENDING: begin
        if (activation || late) begin
          arm_state_d   = ARM_IDLE;
          disarm_held_d = 1'b0;
        end else if (disarm_held_q && !arm_if.claim) begin
          arm_state_d   = ARM_IDLE;
          disarm_held_d = 1'b0;
        end else if (disarm_command) begin
          if (arm_if.claim) begin
            disarm_held_d = 1'b1;
          end else begin
            arm_state_d = ARM_IDLE;
          end
        end
      end
      default: begin
        arm_state_d   = ARM_IDLE;
        disarm_held_d = 1'b0;
      end
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      arm_state_q   <= ARM_IDLE;
      armed_bank_q  <= 1'b1;
      disarm_held_q <= 1'b0;
      last_reason_q <= REJECT_NONE;
      active_bank_q <= 1'b0;
      epoch_q       <= '0;
    end else begin
      arm_state_q   <= arm_state_d;
      armed_bank_q  <= armed_bank_d;
      disarm_held_q <= disarm_held_d;
      if (reject) begin
        last_reason_q <= reject_reason;
      end
      if (activation) begin
        active_bank_q <= armed_bank_q;
        epoch_q       <= epoch_q + 1'b1;
      end
    end
  end

  // ===========================================================================
  // Activation round
  // ===========================================================================
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      act_round_q <= '0;
    end else if (write_ok && target_q.act_round) begin
      for (int lane = 0; lane < 4; lane++) begin
        if (pstrb[lane])
          act_round_q[lane*ByteWidth+:ByteWidth] <= pwdata[lane*ByteWidth+:ByteWidth];
      end
    end
  end

  // ===========================================================================
  // Rounds awaiting records, per bank
  // ===========================================================================
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int b = 0; b < 2; b++) outstanding_q[b] <= '0;
    end else begin
      for (int b = 0; b < 2; b++) begin
        unique case ({
          arm_if.accept && (arm_if.accept_bank == 1'(b)),
          arm_if.retire && (arm_if.retire_bank == 1'(b))
        })
          2'b10:   outstanding_q[b] <= outstanding_q[b] + 1'b1;
          2'b01:   outstanding_q[b] <= outstanding_q[b] - 1'b1;
          default: outstanding_q[b] <= outstanding_q[b];
        endcase
      end
    end
  end

  // ===========================================================================
  // Unit outputs
  // ===========================================================================
  assign arm_if.pending          = (arm_state_q == ARM_PENDING);
  assign arm_if.pending_bank     = armed_bank_q;
  assign arm_if.act_round        = act_round_q;

  assign status_if.reject        = reject;
  assign status_if.reject_reason = reject_reason;
  assign status_if.activation    = activation;

  // ===========================================================================
  // Read data
  // ===========================================================================
  logic  [1:0] bank_locked;
  word_t       arm_status;
  word_t       param;

  always_comb begin
    for (int b = 0; b < 2; b++) begin
      bank_locked[b] = (active_bank_q == 1'(b)) ||
          ((arm_state_q != ARM_IDLE) && (armed_bank_q == 1'(b))) || (outstanding_q[b] != '0);
    end
  end

  always_comb begin
    arm_status       = '0;
    arm_status[1:0]  = arm_state_q;
    arm_status[2]    = disarm_held_q;
    arm_status[3]    = arm_if.claim;
    arm_status[7:4]  = last_reason_q;
    arm_status[8]    = active_bank_q;
    arm_status[10:9] = bank_locked;

    param            = '0;
    param[4:0]       = 5'(MAX_DISTANCE);
    param[15:8]      = 8'(POOL_DEPTH);
    param[23:16]     = 8'(DESC_DEPTH);
    param[26:24]     = 3'(GROW_LANES);
  end

  word_t read_value;
  logic  error_now;

  always_comb begin
    read_value = '0;
    if (access && !pwrite) begin
      read_value = ({32{target_q.status}} & reg_if.read_data) |
          ({32{target_q.shadow}} & read_word[shadow_bank]) |
          ({32{target_q.active}} & read_word[active_bank_q]) |
          ({32{target_q.id}} & ID_VALUE) | ({32{target_q.param}} & param) |
          ({32{target_q.act_round}} & act_round_q) |
          ({32{target_q.arm_status}} & arm_status) |
          ({32{target_q.epoch}} & {23'b0, active_bank_q, epoch_q});
    end
  end

  assign error_now = access && (local_error || (reg_if.select && reg_if.error));

  // ===========================================================================
  // Response registers
  // ===========================================================================
  logic [31:0] prdata_q;
  logic        pslverr_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ready_q   <= 1'b0;
      prdata_q  <= '0;
      pslverr_q <= 1'b0;
    end else begin
      ready_q   <= access;
      prdata_q  <= read_value;
      pslverr_q <= error_now;
    end
  end

  // pready is gated with rst_n, so no transfer completes in the first cycle
  // of reset. A transfer cut off there acts again after reset. The path from
  // rst_n to the port is one of three that syn/constraint.sdc allows.
  // prdata and pslverr keep their flops and are sampled only with pready.
  assign pready  = ready_q && rst_n;
  assign prdata  = prdata_q;
  assign pslverr = pslverr_q;

  // APB protection is accepted and ignored
  // verilator lint_off UNUSEDSIGNAL
  logic unused_prot;
  assign unused_prot = ^pprot;
  // verilator lint_on UNUSEDSIGNAL

endmodule
