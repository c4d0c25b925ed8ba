// =============================================================================
// cq_cfg_check.sv  Assertions for cq_cfg
// =============================================================================

module cq_cfg_check
  import cq_pkg::*;
#(
    parameter int GEOMETRY_W = 5
) (
    input logic                                           clk,
    input logic                                           rst_n,
    input logic                                           psel,
    input logic                                           penable,
    input logic                                           pwrite,
    input logic          [APB_ADDR_W-1:0]                 paddr,
    input logic          [          31:0]                 prdata,
    input logic                                           pready,
    input logic                                           pslverr,
    input cq_arm_state_e                                  arm_state,
    input logic                                           armed_bank,
    input logic                                           active_bank,
    input logic                                           disarm_held,
    input logic          [   EPOCH_W-1:0]                 epoch,
    input logic          [   ROUND_W-1:0]                 act_round,
    input logic          [           1:0]                 bank_locked,
    input cq_bank_t      [           1:0]                 bank,
    input logic          [           1:0][GEOMETRY_W-1:0] distance,
    input logic          [           1:0][GEOMETRY_W-1:0] window,
    input logic          [           1:0][          31:0] outstanding,
    input logic                                           start_validation,
    input logic                                           abort_validation,
    input logic                                           validate_done,
    input cq_reject_e                                     validate_reason,
    input logic                                           reject,
    input cq_reject_e                                     reject_reason,
    input logic                                           activation,
    input logic                                           pending,
    input logic                                           claim,
    input logic                                           activate,
    input logic                                           reject_late,
    input logic                                           accept,
    input logic                                           accept_bank,
    input logic                                           retire,
    input logic                                           retire_bank
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ===========================================================================
  // APB
  // ===========================================================================
  ready_only_in_access :
  assert property (pready |-> psel && penable)
  else $error("pready outside an access phase");

  // A reset in the second access cycle cuts the transfer, which acts again
  // after reset
  ready_after_one_wait :
  assert property (disable iff (1'b0) rst_n && psel && penable && !pready |=> pready || !rst_n)
  else $error("access phase without pready in its second cycle");

  ready_one_cycle :
  assert property (pready |=> !pready)
  else $error("pready high for more than one cycle");

  // pready is gated with rst_n, so no transfer completes in any cycle of
  // reset, the first included. The response flops clear one cycle later.
  no_access_in_reset :
  assert property (disable iff (1'b0) !rst_n |-> !pready)
  else $error("transfer completed while in reset");

  response_clear_after_reset_edge :
  assert property (disable iff (1'b0) !rst_n |=> !pslverr && prdata == '0)
  else $error("response left after a reset edge");

  error_only_with_ready :
  assert property (pslverr |-> pready)
  else $error("pslverr without pready");

  data_only_with_ready :
  assert property (!pready |-> prdata == '0)
  else $error("prdata changed outside the ready cycle");

  no_data_on_write :
  assert property (pready && pwrite |-> prdata == '0)
  else $error("prdata not zero for a write");

  // cq_cfg decodes the address in the setup phase and uses it in the access phase
  access_after_setup :
  assert property (psel && penable |-> $past(psel) && $stable(paddr) && $stable(pwrite))
  else $error("APB access phase without a matching setup phase");

  // ===========================================================================
  // Arm state
  // ===========================================================================
  state_legal :
  assert property (arm_state inside {ARM_IDLE, ARM_VALIDATING, ARM_PENDING})
  else $error("arm state out of range");

  validation_starts :
  assert property (start_validation |=> arm_state == ARM_VALIDATING)
  else $error("ARM from IDLE did not start validation");

  validation_length :
  assert property (start_validation ##1 !abort_validation [* VALIDATE_CYCLES - 1] |=> validate_done)
  else $error("validation did not finish in VALIDATE_CYCLES");

  validation_bounded :
  assert property (arm_state == ARM_VALIDATING [* VALIDATE_CYCLES] |=> arm_state != ARM_VALIDATING)
  else $error("VALIDATING held past VALIDATE_CYCLES");

  done_only_validating :
  assert property (validate_done |-> arm_state == ARM_VALIDATING)
  else $error("validation result outside VALIDATING");

  armed_bank_is_shadow :
  assert property (arm_state != ARM_IDLE |-> armed_bank != active_bank)
  else $error("armed bank is the active bank");

  held_only_pending :
  assert property (disarm_held |-> arm_state == ARM_PENDING)
  else $error("disarm held outside PENDING");

  pending_flag :
  assert property (pending == (arm_state == ARM_PENDING))
  else $error("pending flag disagrees with the arm state");

  act_round_locked :
  assert property (arm_state != ARM_IDLE |=> $stable(act_round))
  else $error("ACT_ROUND changed while armed");

  // ===========================================================================
  // Ingress handshake
  // ===========================================================================
  activate_when_pending :
  assert property (activate |-> arm_state == ARM_PENDING)
  else $error("activate outside PENDING");

  late_when_pending :
  assert property (reject_late |-> arm_state == ARM_PENDING)
  else $error("reject_late outside PENDING");

  activate_or_late :
  assert property (!(activate && reject_late))
  else $error("activate and reject_late together");

  activation_switches :
  assert property (activation |=> active_bank == $past(
      armed_bank
  ) && epoch == $past(
      epoch
  ) + 1'b1 && arm_state == ARM_IDLE)
  else $error("activation did not switch bank and epoch");

  epoch_steady :
  assert property (!activation |=> $stable(epoch) && $stable(active_bank))
  else $error("epoch or active bank changed without activation");

  reject_has_reason :
  assert property (reject |-> reject_reason != REJECT_NONE)
  else $error("rejection without a reason");

  // ===========================================================================
  // Sustained window range
  // ===========================================================================
  logic [GEOMETRY_W-1:0] armed_distance;
  logic [GEOMETRY_W-1:0] armed_window;
  logic                  armed_geometry_legal;
  logic                  armed_sustained;

  assign armed_distance = distance[armed_bank];
  assign armed_window = window[armed_bank];
  assign armed_geometry_legal = armed_distance[0] &&
      (armed_distance >= GEOMETRY_W'(MIN_DISTANCE)) &&
      (armed_distance <= GEOMETRY_W'(MAX_DISTANCE)) && (armed_window != '0) &&
      (armed_window <= GEOMETRY_W'(MAX_DISTANCE));
  assign armed_sustained = (SUSTAIN_W'(armed_window) >=
      SUSTAIN_WINDOW_MIN[SUSTAIN_W'(armed_distance)]);

  // Every legal distance keeps w = d inside the range
  for (genvar d = MIN_DISTANCE; d <= MAX_DISTANCE; d += 2) begin : g_sustain_table
    if (SUSTAIN_WINDOW_MIN[d] == '0 || SUSTAIN_WINDOW_MIN[d] > SUSTAIN_W'(d)) begin : g_bad
      $error("SUSTAIN_WINDOW_MIN excludes w = d at d = %0d", d);
    end
  end

  short_window_rejected :
  assert property (validate_done && armed_geometry_legal && !armed_sustained |->
      validate_reason == REJECT_SUSTAIN)
  else
    $error(
        "window %0d below the sustained range at d = %0d not rejected with SUSTAIN",
        armed_window,
        armed_distance
    );

  sustain_reason_exact :
  assert property (validate_done && validate_reason == REJECT_SUSTAIN |->
      armed_geometry_legal && !armed_sustained)
  else $error("SUSTAIN reported for window %0d at d = %0d", armed_window, armed_distance);

  pending_bank_sustained :
  assert property (arm_state == ARM_PENDING |-> armed_sustained)
  else
    $error(
        "pending bank has window %0d below the sustained range at d = %0d",
        armed_window,
        armed_distance
    );

  // ===========================================================================
  // Bank locks and outstanding rounds
  // ===========================================================================
  for (genvar b = 0; b < 2; b++) begin : g_bank
    logic inc;
    logic dec;

    assign inc = accept && (accept_bank == 1'(b));
    assign dec = retire && (retire_bank == 1'(b));

    locked_bank_stable :
    assert property (bank_locked[b] |=> $stable(
        bank[b]
    ) && $stable(
        distance[b]
    ) && $stable(
        window[b]
    ))
    else $error("bank %0d changed while locked", b);

    no_underflow :
    assert property (dec && !inc |-> outstanding[b] != '0)
    else $error("bank %0d retired more rounds than accepted", b);

    no_overflow :
    assert property (inc && !dec |-> outstanding[b] != '1)
    else $error("bank %0d outstanding count overflow", b);

    accept_in_active :
    assert property (inc |-> active_bank == 1'(b) || activate)
    else $error("round accepted into bank %0d that is not active", b);
  end

  // ===========================================================================
  // Cover points
  // ===========================================================================
  cover_activation :
  cover property (activation);

  cover_held_disarm :
  cover property (disarm_held ##1 !disarm_held && arm_state == ARM_IDLE);

  cover_claim_pending :
  cover property (claim && arm_state == ARM_PENDING);

endmodule

bind cq_cfg cq_cfg_check #(
    .GEOMETRY_W(GeometryWidth)
) u_cfg_check (
    .clk             (clk),
    .rst_n           (rst_n),
    .psel            (psel),
    .penable         (penable),
    .pwrite          (pwrite),
    .paddr           (paddr),
    .prdata          (prdata),
    .pready          (pready),
    .pslverr         (pslverr),
    .arm_state       (arm_state_q),
    .armed_bank      (armed_bank_q),
    .active_bank     (active_bank_q),
    .disarm_held     (disarm_held_q),
    .epoch           (epoch_q),
    .act_round       (act_round_q),
    .bank_locked     (bank_locked),
    .bank            (bank),
    .distance        (distance),
    .window          (window),
    .outstanding     (outstanding_q),
    .start_validation(start_validation),
    .abort_validation(abort_validation),
    .validate_done   (validate_done),
    .validate_reason (validate_reason),
    .reject          (reject),
    .reject_reason   (reject_reason),
    .activation      (activation),
    .pending         (arm_if.pending),
    .claim           (arm_if.claim),
    .activate        (arm_if.activate),
    .reject_late     (arm_if.reject_late),
    .accept          (arm_if.accept),
    .accept_bank     (arm_if.accept_bank),
    .retire          (arm_if.retire),
    .retire_bank     (arm_if.retire_bank)
);
