// =============================================================================
// nrc_step_clamp_load.sv : load word step against a wide clamp
// =============================================================================

module nrc_step_clamp_load
  import nrc_pkg::*;
  import nrc_acq_pkg::*;
(
    input logic                             clk_i,
    input logic                             rst_ni,
    input logic                             start_i,
    input logic                             entry_i,
    input target_coef_t [              3:0] target_coef_i,
    input tap_t         [         Taps-1:0] taps_i,
    input logic         [   AngleWidth-1:0] phase_adj_i,
    input logic                             aux_ready_i,
    input logic                             aux_result_i,
    input logic                             win32_i,
    input logic         [WinCountWidth-1:0] win_count_i,
    input logic         [   DelayWidth-1:0] delay_i,
    input logic         [    StepWidth-1:0] zone_step_i,
    input logic         [             15:0] freq_tol_i,
    input logic         [    StepWidth-1:0] base_step_i,
    input logic signed  [    FreqWidth-1:0] freq_i,
    input logic                             window_valid_i,
    input logic                             lead_i,
    input logic         [     MagWidth-1:0] mag_i,
    input logic         [   AngleWidth-1:0] angle_i,
    input logic         [   AngleWidth-1:0] delta_i,
    input logic         [   AngleWidth-1:0] load_theta_i,
    input logic                             detect_i,
    input logic         [  RefineWidth-1:0] refine_count_i,
    input logic                             refine_armed_i,
    input logic                             refine_window_i,
    input logic                             refine_last_i
);

  typedef logic signed [31:0] wide_t;

  function automatic logic [StepWidth-1:0] clamp_wide(wide_t value);
    if (value < wide_t'({8'h00, StepMin})) begin
      return StepMin;
    end else if (value > wide_t'({8'h00, StepMax})) begin
      return StepMax;
    end
    return value[StepWidth-1:0];
  endfunction

  // ===========================================================================
  // Fit
  // ===========================================================================
  // Only the step output is read, so the proof keeps the logic that feeds it
  logic [StepWidth-1:0] step;

  nrc_acq_fit u_fit (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .start_i        (start_i),
      .entry_i        (entry_i),
      .target_coef_i  (target_coef_i),
      .taps_i         (taps_i),
      .phase_adj_i    (phase_adj_i),
      .aux_valid_o    (),
      .aux_x_o        (),
      .aux_y_o        (),
      .aux_ready_i    (aux_ready_i),
      .aux_result_i   (aux_result_i),
      .win32_i        (win32_i),
      .win_count_i    (win_count_i),
      .delay_i        (delay_i),
      .zone_step_i    (zone_step_i),
      .freq_tol_i     (freq_tol_i),
      .base_step_i    (base_step_i),
      .freq_i         (freq_i),
      .origin_o       (),
      .window_valid_i (window_valid_i),
      .lead_i         (lead_i),
      .mag_i          (mag_i),
      .angle_i        (angle_i),
      .delta_i        (delta_i),
      .load_theta_i   (load_theta_i),
      .detect_i       (detect_i),
      .refine_count_i (refine_count_i),
      .refine_armed_i (refine_armed_i),
      .refine_window_i(refine_window_i),
      .refine_last_i  (refine_last_i),
      .load_o         (),
      .step_o         (step),
      .phase_o        (),
      .freq_o         (),
      .in_tol_o       (),
      .refine_words_o (),
      .kick_o         (),
      .refine_freq_o  (),
      .refine_in_tol_o(),
      .held_freq_o    ()
  );

  // ===========================================================================
  // Reference
  // ===========================================================================
  // S = clamp(B + (F >>> 8)) at 32 bits, taken in the same cycles as the
  // fit's own register, which holds it from the cycle before a load
  logic [StepWidth-1:0] expected_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      expected_q <= StepMin;
    end else if (!u_fit.stage_2_q) begin
      expected_q <= clamp_wide(wide_t'({8'h00, base_step_i}) + wide_t'(freq_i >>> 8));
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================
  logic first_cycle_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_cycle_q <= 1'b0;
  end

  always_comb begin
    if (first_cycle_q) begin
      assume (!rst_ni);
    end
    assert (step == expected_q);
  end

endmodule
