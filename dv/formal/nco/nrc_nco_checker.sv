// =============================================================================
// nrc_nco_checker.sv : NCO phase and step range checks
// =============================================================================

`include "nrc_assert.svh"

module nrc_nco_checker
  import nrc_pkg::*;
(
    input logic                        clk_i,
    input logic                        rst_ni,
    // ports of the NCO
    input logic                        hold_i,
    input logic                        load_i,
    input logic        [StepWidth-1:0] load_phase_i,
    input logic        [StepWidth-1:0] step_i,
    input logic        [StepWidth-1:0] flywheel_step_i,
    // state of the NCO
    input logic                        running_i,
    input logic        [StepWidth-1:0] phase_i,
    input logic        [StepWidth-1:0] step_held_i,
    input logic        [StepWidth-1:0] load_step_held_i,
    input lane_count_t                 count_i
);

  localparam lane_count_t MinBits = lane_count_t'(3);

  // ===========================================================================
  // Inputs the loop filter and acquisition can give
  // ===========================================================================
  // A load takes P = (rho * S) >> 16 from the acquisition fit or
  // (PHASE_PRESET * S) >> 16 in preset mode, with S the clamped load step.
  // Both lie below S, and only that bound is assumed.
  logic loop_step_legal;
  logic flywheel_step_legal;
  logic load_phase_legal;

  assign loop_step_legal = !running_i || hold_i || (step_i >= StepMin && step_i <= StepMax);
  assign flywheel_step_legal = !running_i ||
                               (flywheel_step_i >= StepMin && flywheel_step_i <= StepMax);
  assign load_phase_legal = !(running_i && load_i) || (load_phase_i < load_step_held_i);

  // ===========================================================================
  // Properties
  // ===========================================================================
  logic phase_below_step;
  logic step_in_range;
  logic load_step_in_range;
  logic bits_per_word;

  assign phase_below_step = phase_i < step_held_i;
  assign step_in_range = step_held_i >= StepMin && step_held_i <= StepMax;
  assign load_step_in_range = load_step_held_i >= StepMin && load_step_held_i <= StepMax;
  assign bits_per_word = !running_i || (count_i >= MinBits && count_i <= lane_count_t'(Lanes));

`ifdef FORMAL

  always_comb begin
    assume (loop_step_legal);
    assume (flywheel_step_legal);
    assume (load_phase_legal);
    if (rst_ni) begin
      assert (phase_below_step);
      assert (step_in_range);
      assert (load_step_in_range);
      assert (bits_per_word);
    end
  end

`else

  `NRC_ASSUME(LoopStepLegal_M, loop_step_legal)
  `NRC_ASSUME(FlywheelStepLegal_M, flywheel_step_legal)
  `NRC_ASSUME(LoadPhaseLegal_M, load_phase_legal)
  `NRC_ASSERT(PhaseBelowStep_A, phase_below_step)
  `NRC_ASSERT(StepInRange_A, step_in_range)
  `NRC_ASSERT(LoadStepInRange_A, load_step_in_range)
  `NRC_ASSERT(BitsPerWord_A, bits_per_word)

`endif

endmodule
