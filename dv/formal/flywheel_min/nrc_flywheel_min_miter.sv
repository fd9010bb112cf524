// =============================================================================
// nrc_flywheel_min_miter.sv : loop filter against its flywheel carry mutant
// =============================================================================

module nrc_flywheel_min_miter
  import nrc_pkg::*;
  import nrc_timing_pkg::*;
(
    input logic                        clk_i,
    input logic                        rst_ni,
    input logic                        active_i,
    input logic                        track_i,
    input phase_sum_t                  phase_sum_i,
    input loop_gain_t                  acq_gain_i,
    input loop_gain_t                  trk_gain_i,
    input logic        [StepWidth-1:0] base_step_i,
    input logic                        freq_clear_i,
    input logic                        freq_add_valid_i,
    input logic signed [FreqWidth-1:0] freq_add_i,
    input logic                        kick_valid_i,
    input logic signed [KickWidth-1:0] kick_i,
    input logic                        kick_drop_i,
    input logic                        entry_i
);

  // ===========================================================================
  // Original and mutant
  // ===========================================================================
  logic        [StepWidth-1:0] gold_step;
  logic        [StepWidth-1:0] gold_flywheel;
  logic signed [FreqWidth-1:0] gold_freq;
  logic        [StepWidth-1:0] mutant_step;
  logic        [StepWidth-1:0] mutant_flywheel;
  logic signed [FreqWidth-1:0] mutant_freq;

  nrc_loop_filter u_gold (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .active_i        (active_i),
      .track_i         (track_i),
      .phase_sum_i     (phase_sum_i),
      .acq_gain_i      (acq_gain_i),
      .trk_gain_i      (trk_gain_i),
      .base_step_i     (base_step_i),
      .freq_clear_i    (freq_clear_i),
      .freq_add_valid_i(freq_add_valid_i),
      .freq_add_i      (freq_add_i),
      .kick_valid_i    (kick_valid_i),
      .kick_i          (kick_i),
      .kick_drop_i     (kick_drop_i),
      .entry_i         (entry_i),
      .step_o          (gold_step),
      .flywheel_step_o (gold_flywheel),
      .freq_o          (gold_freq)
  );

  nrc_loop_filter_mutant u_mutant (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .active_i        (active_i),
      .track_i         (track_i),
      .phase_sum_i     (phase_sum_i),
      .acq_gain_i      (acq_gain_i),
      .trk_gain_i      (trk_gain_i),
      .base_step_i     (base_step_i),
      .freq_clear_i    (freq_clear_i),
      .freq_add_valid_i(freq_add_valid_i),
      .freq_add_i      (freq_add_i),
      .kick_valid_i    (kick_valid_i),
      .kick_i          (kick_i),
      .kick_drop_i     (kick_drop_i),
      .entry_i         (entry_i),
      .step_o          (mutant_step),
      .flywheel_step_o (mutant_flywheel),
      .freq_o          (mutant_freq)
  );

  // ===========================================================================
  // Properties
  // ===========================================================================
  // The base step is at most StepMax, which the acquisition machine
  // guarantees (task base of flywheel_min.sby). The flywheel steps before
  // their registers are compared too, because the simulation checks of the
  // filter read them.
  logic outputs_equal;
  logic state_equal;
  logic flywheel_equal;

  assign outputs_equal = (gold_step == mutant_step) && (gold_flywheel == mutant_flywheel) &&
                         (gold_freq == mutant_freq);
  assign flywheel_equal = u_gold.flywheel_d == u_mutant.flywheel_d;

  // Inductive strengthening
  assign state_equal = (u_gold.prop_q == u_mutant.prop_q) &&
                       (u_gold.integ_q == u_mutant.integ_q) &&
                       (u_gold.hold_count_q == u_mutant.hold_count_q) &&
                       (u_gold.freq_q == u_mutant.freq_q) &&
                       (u_gold.step_q == u_mutant.step_q) &&
                       (u_gold.flywheel_q == u_mutant.flywheel_q);

  // Reset in the first cycle, free afterwards
  logic first_cycle_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_cycle_q <= 1'b0;
  end

  always_comb begin
    if (first_cycle_q) begin
      assume (!rst_ni);
    end
    assume (base_step_i <= StepMax);
    if (rst_ni) begin
      assert (outputs_equal);
      assert (state_equal);
      assert (flywheel_equal);
    end
  end

endmodule
