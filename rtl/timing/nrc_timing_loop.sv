// =============================================================================
// nrc_timing_loop.sv : decision-directed timing and gain detectors
// =============================================================================

`include "nrc_assert.svh"

module nrc_timing_loop
  import nrc_pkg::*;
  import nrc_timing_pkg::*;
(
    input  logic                           clk_i,
    input  logic                           rst_ni,
    // equalized word, at e5
    input  eq_word_t                       eq_i,
    // configuration
    input  target_t                        target_i,
    input  loop_gain_t                     acq_gain_i,
    input  loop_gain_t                     trk_gain_i,
    input  gain_t                          agc_gain_i,
    input  logic                           agc_en_i,
    // base step and integrator control
    input  logic        [   StepWidth-1:0] base_step_i,
    input  logic                           freq_clear_i,
    input  logic                           freq_add_valid_i,
    input  logic signed [   FreqWidth-1:0] freq_add_i,
    // refinement kick in place of the proportional term
    input  logic                           kick_valid_i,
    input  logic signed [   KickWidth-1:0] kick_i,
    input  logic                           kick_drop_i,
    // start or resume in the current slot
    input  logic                           entry_i,
    // NCO step and integrator
    output logic        [   StepWidth-1:0] step_o,
    output logic        [   StepWidth-1:0] flywheel_step_o,
    output logic signed [   FreqWidth-1:0] freq_o,
    // gain error to the front end, S7.8
    output logic                           gain_err_valid_o,
    output logic signed [GainErrWidth-1:0] gain_err_o,
    // slicer error sum to the lock monitor
    output logic                           lock_valid_o,
    output logic        [LockDetWidth-1:0] lock_err_o
);

  localparam int unsigned GainProductWidth = GainSumWidth + MantWidth;

  localparam logic signed [GainProductWidth-1:0] GainErrMax =
      GainProductWidth'((1 << (GainErrWidth - 1)) - 1);
  localparam logic signed [GainProductWidth-1:0] GainErrMin =
      -GainProductWidth'(1 << (GainErrWidth - 1));
  localparam lock_sum_t LockMax = lock_sum_t'((1 << LockDetWidth) - 1);

  // ===========================================================================
  // Slicer
  // ===========================================================================
  level_t      [Lanes-1:0] level;
  unit_level_t [Lanes-1:0] unit_level;

  nrc_slicer u_slicer (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .target_i    (target_i),
      .sample_i    (eq_i.sample),
      .level_o     (level),
      .unit_level_o(unit_level)
  );

  // ===========================================================================
  // Lane terms (e6)
  // ===========================================================================
  // Lane 0 pairs with the last bit of the latest word that had any, whether
  // or not that word was active.
  logic                     word_active;
  logic                     word_track;
  eq_sample_t               carry_sample_q;
  level_t                   carry_level_q;
  eq_sample_t   [Lanes-1:0] prev_sample;
  level_t       [Lanes-1:0] prev_level;
  slice_error_t [Lanes-1:0] slice_error;
  phase_term_t  [Lanes-1:0] phase_term_d;
  gain_term_t   [Lanes-1:0] gain_term_d;
  lock_term_t   [Lanes-1:0] lock_term_d;

  assign word_active = eq_i.sb.read_gate && !eq_i.sb.servo_gate &&
      (eq_i.sb.loop == LoopAcquire || eq_i.sb.loop == LoopTrack);
  assign word_track = eq_i.sb.loop == LoopTrack;

  always_comb begin
    prev_sample[0] = carry_sample_q;
    prev_level[0]  = carry_level_q;
    for (int j = 1; j < Lanes; j++) begin
      prev_sample[j] = eq_i.sample[j-1];
      prev_level[j]  = level[j-1];
    end

    for (int j = 0; j < Lanes; j++) begin
      slice_error[j]  = slice_error_t'(eq_i.sample[j]) - slice_error_t'(unit_level[j]);
      phase_term_d[j] = '0;
      gain_term_d[j]  = '0;
      lock_term_d[j]  = '0;
      if (word_active && j < int'(eq_i.count)) begin
        phase_term_d[j] = phase_term_t'(eq_i.sample[j]) * phase_term_t'(prev_level[j]) -
            phase_term_t'(prev_sample[j]) * phase_term_t'(level[j]);
        gain_term_d[j] = gain_term_t'(level[j]) * gain_term_t'(slice_error[j]);
        if (word_track) begin
          lock_term_d[j] = slice_error[j] < 0 ? lock_term_t'(-slice_error[j])
                                              : lock_term_t'(slice_error[j]);
        end
      end
    end
  end

  // last bit of the word for the next word's lane 0
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      carry_sample_q <= '0;
      carry_level_q  <= '0;
    end else if (eq_i.count != '0) begin
      carry_sample_q <= eq_i.sample[eq_i.count-1'b1];
      carry_level_q  <= level[eq_i.count-1'b1];
    end
  end

  phase_term_t [Lanes-1:0] phase_term_q;
  gain_term_t  [Lanes-1:0] gain_term_q;
  lock_term_t  [Lanes-1:0] lock_term_q;
  logic                    term_active_q;
  logic                    term_track_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_term_q  <= '0;
      gain_term_q   <= '0;
      lock_term_q   <= '0;
      term_active_q <= 1'b0;
      term_track_q  <= 1'b0;
    end else begin
      phase_term_q  <= phase_term_d;
      gain_term_q   <= gain_term_d;
      lock_term_q   <= lock_term_d;
      term_active_q <= word_active;
      term_track_q  <= word_track;
    end
  end

  // ===========================================================================
  // Word sums (e7)
  // ===========================================================================
  logic signed [PhaseTermWidth+LaneSumBits-1:0] phase_sum_wide;
  logic signed [ GainTermWidth+LaneSumBits-1:0] gain_sum_wide;
  lock_sum_t                                    lock_sum_d;
  phase_sum_t                                   phase_sum_q;
  gain_sum_t                                    gain_sum_q;
  lock_sum_t                                    lock_sum_q;
  logic                                         sum_active_q;
  logic                                         sum_track_q;

  always_comb begin
    phase_sum_wide = '0;
    gain_sum_wide  = '0;
    lock_sum_d     = '0;
    for (int j = 0; j < Lanes; j++) begin
      phase_sum_wide += $bits(phase_sum_wide)'(phase_term_q[j]);
      gain_sum_wide += $bits(gain_sum_wide)'(gain_term_q[j]);
      lock_sum_d += lock_sum_t'(lock_term_q[j]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_sum_q  <= '0;
      gain_sum_q   <= '0;
      lock_sum_q   <= '0;
      sum_active_q <= 1'b0;
      sum_track_q  <= 1'b0;
    end else begin
      phase_sum_q  <= phase_sum_t'(phase_sum_wide);
      gain_sum_q   <= gain_sum_t'(gain_sum_wide);
      lock_sum_q   <= lock_sum_d;
      sum_active_q <= term_active_q;
      sum_track_q  <= term_track_q;
    end
  end

  // ===========================================================================
  // Loop filter (e8, e9)
  // ===========================================================================
  nrc_loop_filter u_loop_filter (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .active_i        (sum_active_q),
      .track_i         (sum_track_q),
      .phase_sum_i     (phase_sum_q),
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
      .step_o          (step_o),
      .flywheel_step_o (flywheel_step_o),
      .freq_o          (freq_o)
  );

  // ===========================================================================
  // Gain error and lock sum (e8)
  // ===========================================================================
  // The port carries S7.8, so a scaled error beyond it saturates. The gain
  // integrator clips at its own ends, so only a scaled error above half the
  // integrator range changes the result.
  logic signed [         MantWidth:0] agc_mant;
  logic signed [GainProductWidth-1:0] gain_product;
  logic signed [GainProductWidth-1:0] gain_scaled;
  logic signed [    GainErrWidth-1:0] gain_err_d;
  logic signed [    GainErrWidth-1:0] gain_err_q;
  logic                               gain_err_valid_q;
  logic        [    LockDetWidth-1:0] lock_err_d;
  logic        [    LockDetWidth-1:0] lock_err_q;
  logic                               lock_valid_q;

  assign agc_mant     = $signed({1'b0, agc_gain_i.mant});
  assign gain_product = GainProductWidth'(gain_sum_q) * GainProductWidth'(agc_mant);
  assign gain_scaled  = gain_product >>> agc_gain_i.exp;

  always_comb begin
    if (gain_scaled > GainErrMax) begin
      gain_err_d = GainErrMax[GainErrWidth-1:0];
    end else if (gain_scaled < GainErrMin) begin
      gain_err_d = GainErrMin[GainErrWidth-1:0];
    end else begin
      gain_err_d = GainErrWidth'(gain_scaled);
    end

    lock_err_d = lock_sum_q > LockMax ? LockMax[LockDetWidth-1:0] : LockDetWidth'(lock_sum_q);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gain_err_q       <= '0;
      gain_err_valid_q <= 1'b0;
      lock_err_q       <= '0;
      lock_valid_q     <= 1'b0;
    end else begin
      gain_err_q       <= gain_err_d;
      gain_err_valid_q <= sum_active_q && agc_en_i;
      lock_err_q       <= lock_err_d;
      lock_valid_q     <= sum_active_q && sum_track_q;
    end
  end

  assign gain_err_o       = gain_err_q;
  assign gain_err_valid_o = gain_err_valid_q;
  assign lock_err_o       = lock_err_q;
  assign lock_valid_o     = lock_valid_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  logic in_read;
  logic live;
  logic live_track;
  logic phase_sum_fits;
  logic gain_sum_fits;

  assign in_read = eq_i.sb.read_gate && !eq_i.sb.servo_gate;
  assign live = in_read && eq_i.sb.loop inside {LoopAcquire, LoopTrack};
  assign live_track = live && eq_i.sb.loop == LoopTrack;
  assign phase_sum_fits = phase_sum_wide == $bits(phase_sum_wide)'(phase_sum_t'(phase_sum_wide));
  assign gain_sum_fits = gain_sum_wide == $bits(gain_sum_wide)'(gain_sum_t'(gain_sum_wide));

  `NRC_ASSERT(InCountInRange_A, eq_i.count <= CountWidth'(Lanes))
  `NRC_ASSERT(NoLoopStateRsvd_A, eq_i.sb.loop != LoopRsvd)
  `NRC_ASSERT(NoGainErrWhenInactive_A, gain_err_valid_o |-> $past(live, 3))
  `NRC_ASSERT(LockOnlyInTrack_A, lock_valid_o |-> $past(live_track, 3))
  `NRC_ASSERT(PhaseSumFits_A, phase_sum_fits)
  `NRC_ASSERT(GainSumFits_A, gain_sum_fits)
  `NRC_COVER(GainErrSaturates_C, gain_scaled > GainErrMax || gain_scaled < GainErrMin)
  `NRC_COVER(LockSumSaturates_C, lock_sum_q > LockMax)

endmodule
