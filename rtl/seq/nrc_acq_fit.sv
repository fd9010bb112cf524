// =============================================================================
// nrc_acq_fit.sv : preamble phase fit, NCO phase and frequency load
// =============================================================================

`include "nrc_assert.svh"

module nrc_acq_fit
  import nrc_pkg::*;
(
    input  logic                          clk_i,
    input  logic                          rst_ni,
    // target and taps in use at an attempt start
    input  logic                          start_i,
    input  target_coef_t [           3:0] target_coef_i,
    input  tap_t         [      Taps-1:0] taps_i,
    input  logic         [AngleWidth-1:0] phase_adj_i,
    // attempt settings
    input  logic                          win32_i,
    input  logic         [           2:0] win_count_i,
    input  logic         [ StepWidth-1:0] base_step_i,
    input  logic         [ StepWidth-1:0] load_step_i,
    // run origin for the correlator, in cycle c_E+5
    output logic         [AngleWidth-1:0] origin_o,
    // window ending in word E, in cycle c_E+6
    input  logic                          window_valid_i,
    input  logic         [AngleWidth-1:0] angle_i,
    input  logic         [AngleWidth-1:0] delta_i,
    input  logic         [AngleWidth-1:0] load_theta_i,
    input  logic                          detect_i,
    // load of word E+9, in cycle c_E+9
    output logic                          load_o,
    output logic         [ StepWidth-1:0] phase_o,
    output logic signed  [ FreqWidth-1:0] freq_add_o
);

  localparam int unsigned MaxWindows = 6;
  localparam int unsigned History = MaxWindows - 1;
  localparam int unsigned Partial = MaxWindows - 2;
  localparam int unsigned TargetWidth = TargetCoefWidth + 1;
  localparam int unsigned TapSumWidth = TapWidth + 3;
  localparam int unsigned TargetScale = 12;  // the CORDIC takes 4096*Ht
  localparam int unsigned TapScale = 8;  // and 256*He
  localparam int unsigned TargetInWidth = TargetWidth + TargetScale;
  localparam int unsigned TapInWidth = TapSumWidth + TapScale;
  localparam int unsigned ScaleWidth = 17;
  localparam int unsigned PartWidth = AngleWidth + ScaleWidth + 4;
  localparam int unsigned SigmaWidth = 18;
  localparam int unsigned DeltaWidth = 8;
  localparam int unsigned SquareWidth = 27;
  localparam int unsigned SquareSplit = 14;
  localparam int unsigned HalfStep = StepWidth / 2;
  localparam int unsigned RhoWidth = AngleWidth - 2;
  localparam int unsigned FreqShift = 8;

  localparam logic [AngleWidth-1:0] EighthTurn = 16'h2000;

  typedef logic [AngleWidth-1:0] angle_t;
  typedef logic signed [AngleWidth-1:0] diff_t;
  typedef logic [ScaleWidth-1:0] scale_t;
  typedef logic signed [ScaleWidth+2:0] weight_t;
  typedef logic signed [PartWidth-1:0] part_t;
  typedef logic signed [SigmaWidth-1:0] sigma_t;

  // floor(2^16 * 6 / (W * (W^2 - 1)) + 0.5)
  function automatic scale_t slope_scale(int unsigned windows);
    int unsigned span;
    span = windows * (windows * windows - 1);
    return scale_t'((2 * 6 * 65536 + span) / (2 * span));
  endfunction

  // floor(2^16 / W + 0.5)
  function automatic scale_t mean_scale(int unsigned windows);
    return scale_t'((2 * 65536 + windows) / (2 * windows));
  endfunction

  // ===========================================================================
  // Fit constants of the attempt
  // ===========================================================================
  scale_t                   slope_weight;
  scale_t                   mean_weight;
  logic    [DeltaWidth-1:0] centre_distance;
  logic    [           2:0] last_weight;
  weight_t                  last_slope_weight;
  weight_t                  term_slope_weight [Partial];

  always_comb begin
    unique case (win_count_i)
      3'd2: begin
        slope_weight = slope_scale(2);
        mean_weight  = mean_scale(2);
      end
      3'd3: begin
        slope_weight = slope_scale(3);
        mean_weight  = mean_scale(3);
      end
      3'd4: begin
        slope_weight = slope_scale(4);
        mean_weight  = mean_scale(4);
      end
      3'd5: begin
        slope_weight = slope_scale(5);
        mean_weight  = mean_scale(5);
      end
      default: begin
        slope_weight = slope_scale(6);
        mean_weight  = mean_scale(6);
      end
    endcase
  end

  // The older window at age a carries weight 2m - W + 1 = W - 3 - 2a in S2,
  // and the newest one W - 1. Both are folded into RW here.
  always_comb begin
    last_weight       = win_count_i - 3'd1;
    last_slope_weight = weight_t'(slope_weight) * weight_t'({1'b0, last_weight});
    for (int age = 0; age < Partial; age++) begin
      term_slope_weight[age] = weight_t'(slope_weight) * weight_t'(int'(win_count_i) - 3 - 2 * age);
    end
  end

  // n_L - n_c = 64 + N*W/2 samples
  assign centre_distance = DeltaWidth'(64) + (DeltaWidth'(win_count_i) << (win32_i ? 4 : 3));

  // ===========================================================================
  // Required tone phase
  // ===========================================================================
  target_coef_t                     coef_q          [   4];
  tap_t                             taps_q          [Taps];
  logic                             capture_q;
  logic                             vectors_valid_q;
  logic signed  [TargetInWidth-1:0] target_x_q;
  logic signed  [TargetInWidth-1:0] target_y_q;
  logic signed  [   TapInWidth-1:0] taps_x_q;
  logic signed  [   TapInWidth-1:0] taps_y_q;
  logic signed  [  TapSumWidth-1:0] even_taps;
  logic signed  [  TapSumWidth-1:0] odd_taps;
  logic signed  [  TargetWidth-1:0] target_re;
  logic signed  [  TargetWidth-1:0] target_im;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      capture_q <= 1'b0;
      for (int i = 0; i < 4; i++) begin
        coef_q[i] <= '0;
      end
      for (int i = 0; i < Taps; i++) begin
        taps_q[i] <= '0;
      end
    end else begin
      capture_q <= start_i;
      if (start_i) begin
        for (int i = 0; i < 4; i++) begin
          coef_q[i] <= target_coef_i[i];
        end
        for (int i = 0; i < Taps; i++) begin
          taps_q[i] <= taps_i[i];
        end
      end
    end
  end

  // Ht = (f0 - f2) - i(f1 - f3), He = (g0 - g2 + g4 - g6 + g8) - i(g1 - g3 + g5 - g7 + g9)
  assign target_re = TargetWidth'(coef_q[0]) - TargetWidth'(coef_q[2]);
  assign target_im = TargetWidth'(coef_q[3]) - TargetWidth'(coef_q[1]);
  assign even_taps = (TapSumWidth'(taps_q[0]) - TapSumWidth'(taps_q[2])) +
                     (TapSumWidth'(taps_q[4]) - TapSumWidth'(taps_q[6])) + TapSumWidth'(taps_q[8]);
  assign odd_taps  = (TapSumWidth'(taps_q[1]) - TapSumWidth'(taps_q[3])) +
                     (TapSumWidth'(taps_q[5]) - TapSumWidth'(taps_q[7])) + TapSumWidth'(taps_q[9]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      vectors_valid_q <= 1'b0;
      target_x_q      <= '0;
      target_y_q      <= '0;
      taps_x_q        <= '0;
      taps_y_q        <= '0;
    end else begin
      vectors_valid_q <= capture_q;
      target_x_q      <= TargetInWidth'(target_re) <<< TargetScale;
      target_y_q      <= TargetInWidth'(target_im) <<< TargetScale;
      taps_x_q        <= TapInWidth'(even_taps) <<< TapScale;
      taps_y_q        <= -(TapInWidth'(odd_taps) <<< TapScale);
    end
  end

  logic                       target_valid;
  logic                       taps_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  logic   [TargetInWidth+1:0] target_mag;
  logic   [   TapInWidth+1:0] taps_mag;
  angle_t                     target_delta;
  angle_t                     taps_delta;
  /* verilator lint_on UNUSEDSIGNAL */
  angle_t                     target_angle;
  angle_t                     taps_angle;
  angle_t                     phase_base_q;
  angle_t                     phase_req_q;

  nrc_cordic #(
      .InWidth(TargetInWidth)
  ) u_target_cordic (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .valid_i (vectors_valid_q),
      .x_i     (target_x_q),
      .y_i     (target_y_q),
      .offset_i('0),
      .valid_o (target_valid),
      .mag_o   (target_mag),
      .angle_o (target_angle),
      .delta_o (target_delta)
  );

  nrc_cordic #(
      .InWidth(TapInWidth)
  ) u_taps_cordic (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .valid_i (vectors_valid_q),
      .x_i     (taps_x_q),
      .y_i     (taps_y_q),
      .offset_i('0),
      .valid_o (taps_valid),
      .mag_o   (taps_mag),
      .angle_o (taps_angle),
      .delta_o (taps_delta)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_base_q <= '0;
      phase_req_q  <= '0;
    end else begin
      if (target_valid) begin
        phase_base_q <= target_angle - taps_angle - EighthTurn;
      end
      phase_req_q <= phase_base_q + phase_adj_i;
    end
  end

  // ===========================================================================
  // Window history and run origin
  // ===========================================================================
  // A window completes the preamble only when the W - 1 windows before it
  // were hits, so every window is fitted as if it were the last one of a run
  // that began W - 1 windows earlier. history_q holds the previous angles,
  // newest first.
  angle_t history_q[History];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int age = 0; age < History; age++) begin
        history_q[age] <= '0;
      end
    end else if (window_valid_i) begin
      history_q[0] <= angle_i;
      for (int age = 1; age < History; age++) begin
        history_q[age] <= history_q[age-1];
      end
    end
  end

  // The correlator subtracts the origin in its last stage, which delta_i
  // returns as d of the newest window.
  assign origin_o = history_q[win_count_i-3'd2];

  // ===========================================================================
  // Terms of the older windows, scaled ahead
  // ===========================================================================
  // When a window arrives, the terms that the next one would need are formed
  // and multiplied by their weights, so that the next window adds only its
  // own term: S2*RW = sum(w_a*RW*d_a) + (W-1)*RW*d and S1*VW likewise.
  angle_t by_age        [History];
  angle_t next_origin;
  diff_t  term          [Partial];
  part_t  slope_term_q  [Partial];
  part_t  mean_term_q   [Partial];
  logic   terms_valid_q;
  part_t  slope_part_q;
  part_t  mean_part_q;

  always_comb begin
    by_age[0] = angle_i;
    for (int age = 1; age < History; age++) begin
      by_age[age] = history_q[age-1];
    end
    next_origin = by_age[win_count_i-3'd2];
    for (int age = 0; age < Partial; age++) begin
      term[age] = '0;
      if (age + 3 <= int'(win_count_i)) begin
        term[age] = diff_t'(by_age[age] - next_origin);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      terms_valid_q <= 1'b0;
      slope_part_q  <= '0;
      mean_part_q   <= '0;
      for (int age = 0; age < Partial; age++) begin
        slope_term_q[age] <= '0;
        mean_term_q[age]  <= '0;
      end
    end else begin
      terms_valid_q <= window_valid_i;
      if (window_valid_i) begin
        for (int age = 0; age < Partial; age++) begin
          slope_term_q[age] <= PartWidth'(term[age]) * PartWidth'(term_slope_weight[age]);
          mean_term_q[age]  <= PartWidth'(term[age]) * PartWidth'($signed({1'b0, mean_weight}));
        end
      end
      if (terms_valid_q) begin
        slope_part_q <= (slope_term_q[0] + slope_term_q[1]) + (slope_term_q[2] + slope_term_q[3]);
        mean_part_q  <= (mean_term_q[0] + mean_term_q[1]) + (mean_term_q[2] + mean_term_q[3]);
      end
    end
  end

  // ===========================================================================
  // Slope sigma, mean and offset (c_E+6)
  // ===========================================================================
  part_t  sigma_full;
  angle_t mean_low;
  diff_t  last_term;
  sigma_t sigma_q;
  angle_t mean_q;
  angle_t offset_q;

  assign last_term = diff_t'(delta_i);
  assign sigma_full = (slope_part_q + PartWidth'(last_term) * PartWidth'(last_slope_weight)) >>> 16;
  assign mean_low = AngleWidth'((mean_part_q + PartWidth'(last_term) * PartWidth'($signed(
      {1'b0, mean_weight}
  ))) >>> 16);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sigma_q  <= '0;
      mean_q   <= '0;
      offset_q <= '0;
    end else begin
      sigma_q  <= SigmaWidth'(sigma_full);
      mean_q   <= mean_low;
      offset_q <= phase_req_q - origin_o - load_theta_i;
    end
  end

  // ===========================================================================
  // Phase error D and slope times squared step (c_E+7)
  // ===========================================================================
  // rho = 4*D mod 2^16 needs only the low 14 bits of D
  localparam int unsigned DriftWidth = SigmaWidth + DeltaWidth + 1;
  localparam int unsigned HighPartWidth = SigmaWidth + SquareWidth - SquareSplit + 1;
  localparam int unsigned LowPartWidth = SigmaWidth + SquareSplit + 1;

  logic signed [   DriftWidth-1:0] drift;
  angle_t                          drift_phase;
  logic        [  SquareWidth-1:0] square_q;
  logic signed [HighPartWidth-1:0] high_part_q;
  logic signed [ LowPartWidth-1:0] low_part_q;
  logic        [     RhoWidth-1:0] error_q;

  assign drift = DriftWidth'(sigma_q) * DriftWidth'($signed({1'b0, centre_distance}));
  assign drift_phase = AngleWidth'(drift >>> (win32_i ? 5 : 4));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      error_q     <= '0;
      high_part_q <= '0;
      low_part_q  <= '0;
    end else begin
      error_q <= RhoWidth'(offset_q - mean_q - drift_phase);
      high_part_q <= HighPartWidth'(sigma_q) * HighPartWidth'($signed(
          {1'b0, square_q[SquareWidth-1:SquareSplit]}
      ));
      low_part_q <= LowPartWidth'(sigma_q) * LowPartWidth'($signed(
          {1'b0, square_q[SquareSplit-1:0]}
      ));
    end
  end

  // ===========================================================================
  // P and dF (c_E+8)
  // ===========================================================================
  localparam int unsigned PhaseProductWidth = RhoWidth + StepWidth;
  localparam int unsigned FreqProductWidth = SigmaWidth + SquareWidth + 1;

  logic        [PhaseProductWidth-1:0] phase_product;
  logic        [                  4:0] freq_shift;
  logic signed [ FreqProductWidth-1:0] freq_bias;
  logic signed [ FreqProductWidth-1:0] freq_negated;
  logic signed [ FreqProductWidth-1:0] freq_scaled;
  logic        [                  1:0] detect_q;
  logic                                load_q;
  logic        [        StepWidth-1:0] phase_q;
  logic signed [        FreqWidth-1:0] freq_add_q;

  // P = (rho * S) >> 16 = (D[13:0] * S) >> 14
  assign phase_product = PhaseProductWidth'(error_q) * PhaseProductWidth'(load_step_i);

  // dF = -(x >>> s) is taken as (-x + 2^s - 1) >>> s. With ~v = -v - 1 the
  // negated product is built from the inverted partial products and two
  // constants, so the negation costs no adder of its own.
  assign freq_shift = 5'(FreqShift) + (win32_i ? 5'd5 : 5'd4);
  assign freq_bias = (FreqProductWidth'(1) << SquareSplit) + (FreqProductWidth'(1) << freq_shift);
  assign freq_negated = (FreqProductWidth'(~high_part_q) <<< SquareSplit) +
                        FreqProductWidth'(~low_part_q) + freq_bias;
  assign freq_scaled = freq_negated >>> freq_shift;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      detect_q   <= '0;
      load_q     <= 1'b0;
      phase_q    <= '0;
      freq_add_q <= '0;
    end else begin
      detect_q   <= {detect_q[0], window_valid_i && detect_i};
      load_q     <= detect_q[1];
      phase_q    <= StepWidth'(phase_product >> RhoWidth);
      freq_add_q <= FreqWidth'(freq_scaled);
    end
  end

  assign load_o     = load_q;
  assign phase_o    = phase_q;
  assign freq_add_o = freq_add_q;

  // ===========================================================================
  // Squared zone step
  // ===========================================================================
  // (S_z * S_z) >> 20 from two halves of the step, so that no stage holds a
  // product wider than 12 by 12 bits.
  logic [  StepWidth-1:0] high_square_q;
  logic [  StepWidth-1:0] cross_q;
  logic [  StepWidth-1:0] low_square_q;
  logic [2*StepWidth-1:0] full_square;

  assign full_square = ((2 * StepWidth)'(high_square_q) << StepWidth) +
                       ((2 * StepWidth)'(cross_q) << (HalfStep + 1)) +
                       (2 * StepWidth)'(low_square_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      high_square_q <= '0;
      cross_q       <= '0;
      low_square_q  <= '0;
      square_q      <= '0;
    end else begin
      high_square_q <= StepWidth'(base_step_i[StepWidth-1:HalfStep]) *
                       StepWidth'(base_step_i[StepWidth-1:HalfStep]);
      cross_q       <= StepWidth'(base_step_i[StepWidth-1:HalfStep]) *
                       StepWidth'(base_step_i[HalfStep-1:0]);
      low_square_q <= StepWidth'(base_step_i[HalfStep-1:0]) * StepWidth'(base_step_i[HalfStep-1:0]);
      square_q <= SquareWidth'(full_square >> 20);
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
  // range checks on the words of a detecting window only
  `NRC_ASSERT(WindowCountInRange_A, (win_count_i >= 3'd2) && (win_count_i <= 3'd6))
  `NRC_ASSERT(SigmaFits_A,
              !(window_valid_i && detect_i) || (sigma_full == PartWidth'(SigmaWidth'(sigma_full))))
  `NRC_ASSERT(FreqAddFits_A,
              !detect_q[1] || (freq_scaled == FreqProductWidth'(FreqWidth'(freq_scaled))))
  `NRC_ASSERT(SquareFits_A, (full_square >> 20) < (1 << SquareWidth))
  `NRC_ASSERT(PhaseBelowStep_A, !load_o || (phase_o < load_step_i))
  `NRC_ASSERT(VectorsTogether_A, target_valid == taps_valid)

endmodule
