// =============================================================================
// nrc_acq_fit.sv : preamble phase fit, NCO phase and measured frequency
// =============================================================================

`include "nrc_assert.svh"

module nrc_acq_fit
  import nrc_pkg::*;
  import nrc_acq_pkg::*;
(
    input  logic                               clk_i,
    input  logic                               rst_ni,
    // target and taps in use at an attempt start
    input  logic                               start_i,
    input  logic                               entry_i,
    input  target_coef_t [                3:0] target_coef_i,
    input  tap_t         [           Taps-1:0] taps_i,
    input  logic         [     AngleWidth-1:0] phase_adj_i,
    // CORDIC shared with the correlator
    output logic                               aux_valid_o,
    output logic         [       MagWidth-1:0] aux_x_o,
    output logic         [       MagWidth-1:0] aux_y_o,
    input  logic                               aux_ready_i,
    input  logic                               aux_result_i,
    // search settings
    input  logic                               win32_i,
    input  logic         [  WinCountWidth-1:0] win_count_i,
    input  logic         [     DelayWidth-1:0] delay_i,
    input  logic         [      StepWidth-1:0] zone_step_i,
    input  logic         [               15:0] freq_tol_i,
    // loop state ahead of the load
    input  logic         [      StepWidth-1:0] base_step_i,
    input  logic signed  [      FreqWidth-1:0] freq_i,
    // window results, a window ending in word E in cycle c_E+9
    output logic         [     AngleWidth-1:0] origin_o,
    input  logic                               window_valid_i,
    input  logic                               lead_i,
    input  logic         [       MagWidth-1:0] mag_i,
    input  logic         [     AngleWidth-1:0] angle_i,
    input  logic         [     AngleWidth-1:0] delta_i,
    input  logic         [     AngleWidth-1:0] load_theta_i,
    input  logic                               detect_i,
    // refinement: K of a finding window's search, and the windows after it
    input  logic         [    RefineWidth-1:0] refine_count_i,
    input  logic                               refine_armed_i,
    input  logic                               refine_window_i,
    input  logic                               refine_last_i,
    // load of slot E+12, in cycle c_E+12
    output logic                               load_o,
    output logic         [      StepWidth-1:0] step_o,
    output logic         [      StepWidth-1:0] phase_o,
    output logic signed  [      FreqWidth-1:0] freq_o,
    output logic                               in_tol_o,
    output logic         [RefineWordWidth-1:0] refine_words_o,
    // refinement of slot R+13, the kick in cycle c_R+12 and the rest in c_R+13
    output logic signed  [      KickWidth-1:0] kick_o,
    output logic signed  [      FreqWidth-1:0] refine_freq_o,
    output logic                               refine_in_tol_o,
    output logic signed  [      FreqWidth-1:0] held_freq_o
);

  localparam int unsigned MaxWindows = (1 << WinCountWidth) - 1;
  localparam int unsigned History = MaxWindows - 1;
  localparam int unsigned Partial = MaxWindows - 2;
  localparam int unsigned TargetWidth = TargetCoefWidth + 1;
  localparam int unsigned TapSumWidth = TapWidth + 3;
  localparam int unsigned TargetScale = 12;  // the CORDIC takes 4096*Ht
  localparam int unsigned TapScale = 8;  // and 256*He
  localparam int unsigned ScaleWidth = 17;
  localparam int unsigned WeightWidth = ScaleWidth + 2;
  localparam int unsigned SumWidth = AngleWidth + 5;
  localparam int unsigned MomentWidth = AngleWidth + 8;
  localparam int unsigned FitWidth = 44;
  localparam int unsigned SigmaWidth = 18;
  localparam int unsigned DistWidth = 11;
  localparam int unsigned DriftWidth = SigmaWidth + DistWidth;
  localparam int unsigned SquareWidth = 27;
  localparam int unsigned SquareSplit = 14;
  localparam int unsigned HalfStep = StepWidth / 2;
  localparam int unsigned RhoWidth = AngleWidth - 2;
  localparam int unsigned FreqShift = 8;
  localparam int unsigned HeldWidth = StepWidth + FreqShift + 2;
  localparam int unsigned CompareWidth = 50;
  localparam int unsigned CenterWords = 11;  // load lead beyond the window's last word, less one
  localparam int unsigned DrainCycles = 8;
  localparam int unsigned MagSumWidth = MagWidth + WinCountWidth;
  localparam int unsigned MagTestWidth = MagSumWidth + 4;
  localparam int unsigned DrainWidth = $clog2(DrainCycles + 1);
  localparam int unsigned MaxRefined = MaxWindows + RefineMax;
  localparam int unsigned RefinedWidth = $clog2(MaxRefined + 1);
  localparam int unsigned RefineShift = 19;
  localparam int unsigned NegStepWidth = 14;
  localparam int unsigned KickProductWidth = SquareWidth + NegStepWidth + 1;

  localparam logic [AngleWidth-1:0] EighthTurn = 16'h2000;

  typedef logic [AngleWidth-1:0] angle_t;
  typedef logic signed [AngleWidth-1:0] diff_t;
  typedef logic signed [WeightWidth-1:0] weight_t;
  typedef logic signed [FitWidth-1:0] fit_t;
  typedef logic signed [SigmaWidth-1:0] sigma_t;

  typedef struct packed {
    weight_t newest;  // (W - 1) * RW
    weight_t sum;     // (W - 3) * RW
    weight_t moment;  // -2 * RW
    weight_t mean;    // VW
  } weights_t;

  // RW = floor(2^16 * 6 / (W * (W^2 - 1)) + 0.5), VW = floor(2^16 / W + 0.5)
  function automatic weights_t fit_weights(int unsigned count);
    int unsigned span;
    int          slope;
    span               = count * (count * count - 1);
    slope              = int'((2 * 6 * 65536 + span) / (2 * span));
    fit_weights.newest = weight_t'((int'(count) - 1) * slope);
    fit_weights.sum    = weight_t'((int'(count) - 3) * slope);
    fit_weights.moment = weight_t'(-2 * slope);
    fit_weights.mean   = weight_t'((2 * 65536 + count) / (2 * count));
  endfunction

  function automatic weights_t [MaxWindows:0] weight_table();
    for (int count = 0; count <= MaxWindows; count++) begin
      weight_table[count] = fit_weights((count < 2) ? 2 : count);
    end
  endfunction

  localparam weights_t [MaxWindows:0] Weights = weight_table();

  // The refined fit takes U = sum(m * d_m) and S1' with m counted from
  // window 0 of the run, so S2' = 2 * U - (V' + 2k - 1) * S1'.
  function automatic weights_t refined_weights(int unsigned count, int unsigned drop);
    int unsigned span;
    int          slope;
    span                   = count * (count * count - 1);
    slope                  = int'((2 * 6 * 65536 + span) / (2 * span));
    refined_weights.newest = weight_t'((int'(count) - 1) * slope);
    refined_weights.sum    = weight_t'(-(int'(count) + 2 * int'(drop) - 1) * slope);
    refined_weights.moment = weight_t'(2 * slope);
    refined_weights.mean   = weight_t'((2 * 65536 + count) / (2 * count));
  endfunction

  function automatic weights_t [1:0][MaxRefined:0] refined_table();
    for (int drop = 0; drop < 2; drop++) begin
      for (int count = 0; count <= MaxRefined; count++) begin
        refined_table[drop][count] = refined_weights((count < 3) ? 3 : count, drop);
      end
    end
  endfunction

  localparam weights_t [1:0][MaxRefined:0] RefinedWeights = refined_table();

  // ===========================================================================
  // Settings of the previous search
  // ===========================================================================
  // The last window of a search ends at least two words before the next
  // search entry and reaches stage 3 by the eighth cycle after it, while the
  // first window of the new search needs its settings from the ninth. The
  // previous search's window count, zone step and required phase are
  // therefore used for eight cycles after an entry.
  logic [   DrainWidth-1:0] drain_q;
  logic                     draining;
  logic [WinCountWidth-1:0] win_count_prev_q;
  logic [    StepWidth-1:0] zone_step_prev_q;
  logic [WinCountWidth-1:0] win_count;
  logic [    StepWidth-1:0] zone_step;

  assign draining = (drain_q != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drain_q          <= '0;
      win_count_prev_q <= '0;
      zone_step_prev_q <= '0;
    end else if (entry_i) begin
      drain_q          <= DrainWidth'(DrainCycles);
      win_count_prev_q <= win_count_i;
      zone_step_prev_q <= zone_step_i;
    end else if (draining) begin
      drain_q <= drain_q - 1'b1;
    end
  end

  assign win_count = draining ? win_count_prev_q : win_count_i;
  assign zone_step = draining ? zone_step_prev_q : zone_step_i;

  // ===========================================================================
  // Required tone phase
  // ===========================================================================
  // Target and tap angles go through the correlator's CORDIC once per
  // attempt, target first. A restart can begin eight words after a start,
  // before the angles of that start are back, so each attempt keeps its own
  // required phase in one of two banks, taken in turn. The angles return in
  // request order, two to an attempt, so they fill the banks in turn too.
  target_coef_t                   coef_q          [   4];
  tap_t                           taps_q          [Taps];
  logic                           capture_q;
  logic         [            1:0] requests_q;
  logic                           second_result_q;
  logic signed  [   MagWidth-1:0] target_x_q;
  logic signed  [   MagWidth-1:0] target_y_q;
  logic signed  [   MagWidth-1:0] taps_x_q;
  logic signed  [   MagWidth-1:0] taps_y_q;
  logic signed  [TapSumWidth-1:0] even_taps;
  logic signed  [TapSumWidth-1:0] odd_taps;
  logic signed  [TargetWidth-1:0] target_re;
  logic signed  [TargetWidth-1:0] target_im;
  angle_t                         target_angle_q;
  angle_t                         phase_base_q    [   2];
  logic                           bank_q;
  logic                           drain_bank_q;
  logic                           result_bank_q;
  logic                           req_bank;
  angle_t                         phase_req_q;

  // Ht = (f0 - f2) - i(f1 - f3), He = (g0 - g2 + g4 - g6 + g8) - i(g1 - g3 + g5 - g7 + g9)
  assign target_re = TargetWidth'(coef_q[0]) - TargetWidth'(coef_q[2]);
  assign target_im = TargetWidth'(coef_q[3]) - TargetWidth'(coef_q[1]);
  assign even_taps = (TapSumWidth'(taps_q[0]) - TapSumWidth'(taps_q[2])) +
                     (TapSumWidth'(taps_q[4]) - TapSumWidth'(taps_q[6])) + TapSumWidth'(taps_q[8]);
  assign odd_taps  = (TapSumWidth'(taps_q[1]) - TapSumWidth'(taps_q[3])) +
                     (TapSumWidth'(taps_q[5]) - TapSumWidth'(taps_q[7])) + TapSumWidth'(taps_q[9]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      capture_q       <= 1'b0;
      requests_q      <= '0;
      second_result_q <= 1'b0;
      target_x_q      <= '0;
      target_y_q      <= '0;
      taps_x_q        <= '0;
      taps_y_q        <= '0;
      target_angle_q  <= '0;
      phase_base_q    <= '{default: '0};
      bank_q          <= 1'b0;
      drain_bank_q    <= 1'b0;
      result_bank_q   <= 1'b1;
      phase_req_q     <= '0;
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

      target_x_q <= MagWidth'(target_re) <<< TargetScale;
      target_y_q <= MagWidth'(target_im) <<< TargetScale;
      taps_x_q   <= MagWidth'(even_taps) <<< TapScale;
      taps_y_q   <= -(MagWidth'(odd_taps) <<< TapScale);

      if (capture_q) begin
        requests_q <= 2'd2;
      end else if (aux_valid_o && aux_ready_i) begin
        requests_q <= requests_q - 2'd1;
      end

      if (aux_result_i) begin
        second_result_q <= !second_result_q;
        if (second_result_q) begin
          phase_base_q[result_bank_q] <= target_angle_q - angle_i - EighthTurn;
          result_bank_q               <= !result_bank_q;
        end else begin
          target_angle_q <= angle_i;
        end
      end

      // a start moves to the other bank, and the search it drains keeps its own
      if (start_i) begin
        bank_q <= !bank_q;
      end
      if (entry_i) begin
        drain_bank_q <= bank_q;
      end
      phase_req_q <= phase_base_q[req_bank] + phase_adj_i;
    end
  end

  assign req_bank    = draining ? drain_bank_q : bank_q;
  assign aux_valid_o = (requests_q != '0);
  assign aux_x_o     = (requests_q == 2'd2) ? target_x_q : taps_x_q;
  assign aux_y_o     = (requests_q == 2'd2) ? target_y_q : taps_y_q;

  // ===========================================================================
  // Settings of the search
  // ===========================================================================
  // n_L - n_c = 8 * (11 - D) + N * V / 2 samples, V the windows fitted, and
  // n_R - n_c' = 8 * (12 - D) + N * V' / 2 while a refinement is armed
  weights_t                        weights_q;
  logic        [ RefinedWidth-1:0] refined_q;
  logic                            refine_drop_q;
  logic signed [    DistWidth-1:0] refined_distance;
  logic signed [    DistWidth-1:0] distance_q;
  logic        [WinCountWidth-1:0] windows;
  logic        [WinCountWidth-1:0] fitted;
  logic                            drop_lead;

  assign windows = (win_count < WinCountWidth'(2)) ? WinCountWidth'(2) : win_count;
  assign fitted = drop_lead ? windows - WinCountWidth'(1) : windows;
  assign refined_distance = (DistWidth'(CenterWords + 1) - DistWidth'(delay_i)) * DistWidth'(8) +
                            (DistWidth'(refined_q) << (win32_i ? 4 : 3));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      weights_q  <= '0;
      distance_q <= '0;
    end else if (refine_armed_i) begin
      weights_q  <= RefinedWeights[refine_drop_q][refined_q];
      distance_q <= refined_distance;
    end else begin
      weights_q <= Weights[fitted];
      distance_q <= (DistWidth'(CenterWords) - DistWidth'(delay_i)) * DistWidth'(8) +
                    (DistWidth'(fitted) << (win32_i ? 4 : 3));
    end
  end

  // ===========================================================================
  // Leading window test
  // ===========================================================================
  // The three sums start at window 0 with the right-hand side of their test
  // already subtracted, so only signs are read. They are read in the cycle
  // after window W - 2, because the weights must be settled before the last
  // window arrives two cycles later. A drop is cleared when the drain ends,
  // since a window of the old search can still be its last one until then.
  localparam int unsigned LeanCoefWidth = WinCountWidth + 3;
  localparam int unsigned TermWidth = AngleWidth + LeanCoefWidth;
  localparam int unsigned LeanWidth = TermWidth + WinCountWidth + 1;

  typedef logic signed [LeanWidth-1:0] lean_t;

  function automatic lean_t [MaxWindows:0] lean_limits();
    for (int count = 0; count <= MaxWindows; count++) begin
      lean_limits[count] = (count >= 4) ? lean_t'(512 * (count - 2) * (count - 3)) : '0;
    end
  endfunction

  localparam lean_t [MaxWindows:0] LeanLimit = lean_limits();

  logic        [WinCountWidth-1:0] index_q;
  logic        [WinCountWidth-1:0] index;
  logic                            in_test;
  logic signed [ MagTestWidth-1:0] balance_q;
  logic signed [ MagTestWidth-1:0] level_q;
  logic signed [ MagTestWidth-1:0] lead_level;
  logic signed [ MagTestWidth-1:0] lead_term;
  logic signed [ MagTestWidth-1:0] mag_term;
  angle_t                          lead_angle_q;
  logic signed [LeanCoefWidth-1:0] coef;
  logic signed [    TermWidth-1:0] term_q;
  logic                            term_valid_q;
  lean_t                           lean_q;
  lean_t                           lean_next;
  logic                            angle_drop;
  logic                            test_q;
  logic                            drop_q;

  assign index = lead_i ? '0 : index_q;
  assign in_test = !lead_i && (index <= windows - WinCountWidth'(2));
  assign lead_level = MagTestWidth'(mag_i * MagSumWidth'(windows - WinCountWidth'(2)));
  assign lead_term = lead_level <<< 3;
  assign mag_term = (MagTestWidth'(mag_i) <<< 3) - MagTestWidth'(mag_i);
  assign coef      = (LeanCoefWidth'(index) <<< 1) + LeanCoefWidth'(index) -
                     (LeanCoefWidth'(windows) <<< 1) + LeanCoefWidth'(3);

  assign lean_next = lean_q + (term_valid_q ? LeanWidth'(term_q) : '0);
  assign angle_drop = (windows >= WinCountWidth'(4)) && (lean_next > 0) && level_q[MagTestWidth-1];
  assign drop_lead = test_q ? (balance_q[MagTestWidth-1] || angle_drop) : drop_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      index_q      <= '0;
      balance_q    <= '0;
      level_q      <= '0;
      lead_angle_q <= '0;
      term_q       <= '0;
      term_valid_q <= 1'b0;
      lean_q       <= '0;
      test_q       <= 1'b0;
      drop_q       <= 1'b0;
    end else begin
      test_q <= window_valid_i && (windows >= WinCountWidth'(3)) &&
                (index == windows - WinCountWidth'(2));
      term_valid_q <= window_valid_i && in_test;
      term_q <= TermWidth'(diff_t'(angle_i - lead_angle_q)) * TermWidth'(coef);
      lean_q <= lean_next;

      if (window_valid_i) begin
        drop_q <= 1'b0;
        if (lead_i || (index_q != '1)) begin
          index_q <= index + 1'b1;
        end
        if (lead_i) begin
          balance_q    <= lead_term;
          level_q      <= lead_level;
          lead_angle_q <= angle_i;
          lean_q       <= -LeanLimit[windows];
        end else if (in_test) begin
          balance_q <= balance_q - mag_term;
          level_q   <= level_q - MagTestWidth'(mag_i);
        end
      end else if (drain_q == DrainWidth'(1)) begin
        drop_q <= 1'b0;
      end else begin
        drop_q <= drop_lead;
      end
    end
  end

  // ===========================================================================
  // Window history and origin
  // ===========================================================================
  // Every window is fitted as if it completed a run that began W - 1 windows
  // earlier. history_q holds the previous angles, newest first.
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

  // The CORDIC subtracts the origin in its last stage and returns the newest
  // window's d as delta_i. The windows after a find keep the origin of the
  // load's fit while a refinement is armed.
  angle_t refine_origin_q;

  assign origin_o = refine_armed_i ? refine_origin_q : history_q[windows-WinCountWidth'(2)];

  // ===========================================================================
  // Sums of the older windows, ahead of the next one
  // ===========================================================================
  // For the fit of the next window, d of the window now at age a is taken
  // against the angle now at age W - 2. With S1p = sum(d) and T = sum(a * d),
  // S2 of the next fit is (W - 1) * d_new + (W - 3) * S1p - 2 * T. Windows
  // are at least two cycles apart, which gives these sums two cycles.
  angle_t                            by_age           [History];
  angle_t                            next_origin;
  diff_t                             diff_q           [Partial];
  logic                              diff_valid_q;
  logic signed [       SumWidth-1:0] sum_d;
  logic signed [    MomentWidth-1:0] moment_d;
  logic signed [       SumWidth-1:0] sum_q;
  logic signed [    MomentWidth-1:0] moment_q;

  logic signed [     AngleWidth-1:0] refine_diff_q;
  logic        [  WinCountWidth-1:0] refine_windows_q;
  logic        [   RefinedWidth-1:0] refine_index_q;
  logic        [    RefineWidth-1:0] refine_count_q;
  logic                              refine_base_q;
  logic        [RefineWordWidth-1:0] refine_words_q;
  logic signed [    MomentWidth-1:0] run_moment;
  logic signed [    MomentWidth-1:0] window_moment;

  assign run_moment = MomentWidth'(sum_q) * MomentWidth'($signed(
      {1'b0, refine_windows_q - WinCountWidth'(2)}
  )) - moment_q + MomentWidth'(refine_diff_q) * MomentWidth'($signed(
      {1'b0, refine_windows_q - WinCountWidth'(1)}
  ));
  assign window_moment = MomentWidth'(refine_diff_q) * MomentWidth'($signed(
      {1'b0, refine_index_q}
  ));

  always_comb begin
    by_age[0] = angle_i;
    for (int age = 1; age < History; age++) begin
      by_age[age] = history_q[age-1];
    end
    next_origin = by_age[windows-WinCountWidth'(2)];

    sum_d    = '0;
    moment_d = '0;
    for (int age = 0; age < Partial; age++) begin
      sum_d += SumWidth'(diff_q[age]);
      moment_d += MomentWidth'(diff_q[age]) * MomentWidth'(age);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      diff_valid_q <= 1'b0;
      sum_q        <= '0;
      moment_q     <= '0;
      for (int age = 0; age < Partial; age++) begin
        diff_q[age] <= '0;
      end
    end else begin
      diff_valid_q <= window_valid_i;
      if (window_valid_i) begin
        for (int age = 0; age < Partial; age++) begin
          diff_q[age] <= (age + 3 <= int'(windows)) ? diff_t'(by_age[age] - next_origin) : '0;
        end
      end
      if (diff_valid_q && refine_base_q) begin
        sum_q    <= sum_q + SumWidth'(refine_diff_q);
        moment_q <= run_moment;
      end else if (diff_valid_q && refine_armed_i) begin
        sum_q    <= sum_q + SumWidth'(refine_diff_q);
        moment_q <= moment_q + window_moment;
      end else if (diff_valid_q) begin
        sum_q    <= sum_d;
        moment_q <= moment_d;
      end
    end
  end

  // ===========================================================================
  // Refinement sums
  // ===========================================================================
  // While a refinement is armed, sum_q and moment_q hold S1 and U = sum(m *
  // d_m) of the windows so far, m counted from window 0 of the run. In the
  // cycle after the find they are formed from the load's S1p and T as U =
  // (W - 2) * S1p - T + (W - 1) * d_new. Each later window adds d and m * d
  // in the cycle after its result.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      refine_diff_q    <= '0;
      refine_windows_q <= '0;
      refine_index_q   <= '0;
      refine_count_q   <= '0;
      refine_base_q    <= 1'b0;
      refine_words_q   <= '0;
      refine_origin_q  <= '0;
      refined_q        <= '0;
      refine_drop_q    <= 1'b0;
    end else begin
      refine_base_q <= window_valid_i && detect_i && (refine_count_i != '0);
      if (window_valid_i) begin
        refine_diff_q <= diff_t'(delta_i);
      end
      if (window_valid_i && detect_i) begin
        refine_windows_q <= windows;
        refine_index_q   <= RefinedWidth'(windows);
        refine_count_q   <= refine_count_i;
        refine_words_q   <= RefineWordWidth'(refine_count_i) << (win32_i ? 2 : 1);
        refine_origin_q  <= history_q[windows-WinCountWidth'(2)];
        refined_q        <= RefinedWidth'(fitted) + RefinedWidth'(refine_count_i);
        refine_drop_q    <= drop_lead;
      end else if (diff_valid_q && refine_armed_i && !refine_base_q) begin
        refine_index_q <= refine_index_q + 1'b1;
      end
    end
  end

  assign refine_words_o = refine_words_q;

  // ===========================================================================
  // Slope and mean sums (stage 1, c_E+9)
  // ===========================================================================
  diff_t  last_diff;
  fit_t   slope_sum;
  fit_t   mean_sum;
  fit_t   slope_sum_q;
  fit_t   mean_sum_q;
  angle_t offset_q;
  logic   stage_1_q;
  logic   refine_1_q;

  assign last_diff = diff_t'(delta_i);
  assign slope_sum = FitWidth'(last_diff) * FitWidth'(weights_q.newest) +
                     FitWidth'(sum_q) * FitWidth'(weights_q.sum) +
                     FitWidth'(moment_q) * FitWidth'(weights_q.moment);
  assign mean_sum = FitWidth'(last_diff) * FitWidth'(weights_q.mean) +
      FitWidth'(sum_q) * FitWidth'(weights_q.mean);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_1_q   <= 1'b0;
      refine_1_q  <= 1'b0;
      slope_sum_q <= '0;
      mean_sum_q  <= '0;
      offset_q    <= '0;
    end else begin
      stage_1_q   <= window_valid_i && detect_i;
      refine_1_q  <= window_valid_i && refine_last_i;
      slope_sum_q <= slope_sum;
      mean_sum_q  <= mean_sum;
      offset_q    <= phase_req_q - origin_o - load_theta_i;
    end
  end

  // ===========================================================================
  // Drift and slope times squared step (stage 2, c_E+10)
  // ===========================================================================
  logic        [SquareWidth-1:0] square_q;
  sigma_t                        sigma;
  angle_t                        mean;
  logic signed [ DriftWidth-1:0] drift;
  logic signed [  HeldWidth-1:0] held_offset;
  logic signed [    StepWidth:0] base_offset_q;
  logic                          stage_2_q;
  logic        [   RhoWidth-1:0] rho_q;
  logic signed [  HeldWidth-1:0] held_q;

  localparam int unsigned HighPartWidth = SigmaWidth + SquareWidth - SquareSplit + 1;
  localparam int unsigned LowPartWidth = SigmaWidth + SquareSplit + 1;

  logic signed [HighPartWidth-1:0] high_part_q;
  logic signed [ LowPartWidth-1:0] low_part_q;

  assign sigma       = sigma_t'(slope_sum_q >>> 16);
  assign mean        = angle_t'(mean_sum_q >>> 16);
  assign drift       = DriftWidth'(sigma) * DriftWidth'(distance_q);
  // H = ((B - S_z) << 8) + F is held from the load to its refinement,
  // because the load replaces B and F before the refinement compares H with dF'.
  assign held_offset = (HeldWidth'(base_offset_q) <<< FreqShift) + HeldWidth'(freq_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      base_offset_q <= '0;
      stage_2_q     <= 1'b0;
      rho_q         <= '0;
      held_q        <= '0;
      high_part_q   <= '0;
      low_part_q    <= '0;
    end else begin
      base_offset_q <= $signed({1'b0, base_step_i}) - $signed({1'b0, zone_step});
      stage_2_q <= stage_1_q;
      // rho = 4*D mod 2^16 needs only the low 14 bits of D
      rho_q <= RhoWidth'(offset_q - mean - angle_t'(drift >>> (win32_i ? 5 : 4)));
      if (stage_1_q) begin
        held_q <= held_offset;
      end
      high_part_q <= HighPartWidth'(sigma) * HighPartWidth'($signed(
          {1'b0, square_q[SquareWidth-1:SquareSplit]}
      ));
      low_part_q <= LowPartWidth'(sigma) * LowPartWidth'($signed(
          {1'b0, square_q[SquareSplit-1:0]}
      ));
    end
  end

  // ===========================================================================
  // P, dF and the held test (stage 3, c_E+11)
  // ===========================================================================
  localparam int unsigned PhaseProductWidth = RhoWidth + StepWidth;
  localparam int unsigned FreqProductWidth = SigmaWidth + SquareWidth + 1;

  logic        [PhaseProductWidth-1:0] phase_product;
  logic        [                  4:0] freq_shift;
  logic signed [ FreqProductWidth-1:0] freq_bias;
  logic signed [ FreqProductWidth-1:0] freq_negated;
  logic signed [ FreqProductWidth-1:0] freq_scaled;
  logic signed [     CompareWidth-1:0] measured;
  logic signed [     CompareWidth-1:0] held_scaled;
  logic signed [     CompareWidth-1:0] distance;
  logic signed [     CompareWidth-1:0] tolerance;
  logic                                in_tol;
  logic        [        StepWidth-1:0] step_q;
  logic                                load_q;
  logic        [        StepWidth-1:0] phase_q;
  logic signed [        FreqWidth-1:0] freq_q;
  logic                                in_tol_q;

  // P = (rho * S) >> 16 = (D[13:0] * S) >> 14
  assign phase_product = PhaseProductWidth'(rho_q) * PhaseProductWidth'(step_q);

  // dF = -(x >>> s) is taken as (-x + 2^s - 1) >>> s. With ~v = -v - 1 the
  // negated product is built from the inverted partial products and two
  // constants, so the negation costs no adder of its own.
  assign freq_shift = 5'(FreqShift) + (win32_i ? 5'd5 : 5'd4);
  assign freq_bias = (FreqProductWidth'(1) << SquareSplit) + (FreqProductWidth'(1) << freq_shift);
  assign freq_negated = (FreqProductWidth'(~high_part_q) <<< SquareSplit) +
                        FreqProductWidth'(~low_part_q) + freq_bias;
  assign freq_scaled = freq_negated >>> freq_shift;

  // |H - dF| = |(x + (H << s)) >>> s|
  assign measured = (CompareWidth'(high_part_q) <<< SquareSplit) + CompareWidth'(low_part_q);
  assign held_scaled = CompareWidth'(held_q) <<< freq_shift;
  assign distance = (measured + held_scaled) >>> freq_shift;
  assign tolerance = CompareWidth'({freq_tol_i, 8'd0});
  assign in_tol = (distance <= tolerance) && (distance >= -tolerance);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_q   <= 1'b0;
      phase_q  <= '0;
      freq_q   <= '0;
      in_tol_q <= 1'b0;
    end else begin
      load_q   <= stage_2_q;
      phase_q  <= StepWidth'(phase_product >> RhoWidth);
      freq_q   <= FreqWidth'(freq_scaled);
      in_tol_q <= in_tol;
    end
  end

  assign load_o   = load_q;
  assign phase_o  = phase_q;
  assign freq_o   = freq_q;
  assign in_tol_o = in_tol_q;

  // ===========================================================================
  // Step of the load word
  // ===========================================================================
  // S = clamp(B + (F >>> 8)) follows the loop, and is held from the cycle
  // before the load so that the NCO sees it settled.
  localparam int unsigned StepSumWidth = StepWidth + 2;

  logic signed [StepSumWidth-1:0] step_sum;

  assign step_sum = StepSumWidth'($signed({1'b0, base_step_i})) + StepSumWidth'(freq_i >>> 8);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_q <= StepMin;
    end else if (!stage_2_q) begin
      if (step_sum < $signed(StepSumWidth'(StepMin))) begin
        step_q <= StepMin;
      end else if (step_sum > $signed(StepSumWidth'(StepMax))) begin
        step_q <= StepMax;
      end else begin
        step_q <= StepWidth'(step_sum);
      end
    end
  end

  assign step_o = step_q;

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
      high_square_q <= StepWidth'(zone_step[StepWidth-1:HalfStep]) *
                       StepWidth'(zone_step[StepWidth-1:HalfStep]);
      cross_q <= StepWidth'(zone_step[StepWidth-1:HalfStep]) * StepWidth'(zone_step[HalfStep-1:0]);
      low_square_q <= StepWidth'(zone_step[HalfStep-1:0]) * StepWidth'(zone_step[HalfStep-1:0]);
      square_q <= SquareWidth'(full_square >> 20);
    end
  end

  // ===========================================================================
  // Load line at n_R
  // ===========================================================================
  // psi_R - psi_0 = mean + ((sigma * (n_R - n_c)) >>> log2(N)) of the load,
  // with n_R - n_c = n_L - n_c + 8 + K * N. It is formed two cycles after
  // the find on a multiplier of its own, because the shared drift product
  // is taken by the load's phase in the cycle before.
  sigma_t                       line_sigma_q;
  angle_t                       line_mean_q;
  logic signed [ DistWidth-1:0] line_distance_q;
  logic                         line_valid_q;
  angle_t                       line_q;
  logic signed [DriftWidth-1:0] line_drift;

  assign line_drift = DriftWidth'(line_sigma_q) * DriftWidth'(line_distance_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      line_sigma_q    <= '0;
      line_mean_q     <= '0;
      line_distance_q <= '0;
      line_valid_q    <= 1'b0;
      line_q          <= '0;
    end else begin
      line_valid_q <= stage_1_q;
      if (stage_1_q) begin
        line_sigma_q <= sigma;
        line_mean_q <= mean;
        line_distance_q <= distance_q + DistWidth'(8) +
                           (DistWidth'(refine_count_q) << (win32_i ? 5 : 4));
      end
      if (line_valid_q) begin
        line_q <= line_mean_q + angle_t'(line_drift >>> (win32_i ? 5 : 4));
      end
    end
  end

  // ===========================================================================
  // Kick, dF' and held test of the refinement (stages 2 and 3, c_R+10 and c_R+11)
  // ===========================================================================
  // The refined fit's sigma' and mean' take the load's sums stage and its
  // drift product, and dF' and the test of |H - dF'| take the load's path to
  // freq_q and in_tol_q. Stage 2 forms -dpsi, with psi_R - psi_R' from the
  // load line, and stage 3 the kick.
  localparam logic signed [AngleWidth-1:0] NegStepMax = 16'sd4096;
  localparam logic signed [AngleWidth-1:0] NegStepMin = -16'sd4095;
  localparam logic signed [FreqWidth-1:0] FreqMax = {1'b0, {(FreqWidth - 1) {1'b1}}};
  localparam logic signed [FreqWidth-1:0] FreqMin = {1'b1, {(FreqWidth - 1) {1'b0}}};

  angle_t                             refine_step;
  logic signed [    NegStepWidth-1:0] neg_step;
  logic signed [    NegStepWidth-1:0] neg_step_q;
  logic signed [KickProductWidth-1:0] kick_product;
  logic signed [KickProductWidth-1:0] kick_shifted;
  logic signed [       KickWidth-1:0] kick_q;
  logic signed [       FreqWidth-1:0] refine_freq_q;
  logic                               refine_in_tol_q;
  logic signed [       FreqWidth-1:0] held_freq;
  logic signed [       FreqWidth-1:0] held_freq_q;
  logic                               refine_2_q;
  logic                               refine_3_q;

  // psi_R - psi_R' = -(psi_R' - psi_R), whose 0x8000 stands for +32768
  assign refine_step = line_q - mean - angle_t'(drift >>> (win32_i ? 5 : 4));

  always_comb begin
    if ((refine_step == 16'h8000) || (diff_t'(refine_step) > NegStepMax)) begin
      neg_step = NegStepWidth'(NegStepMax);
    end else if (diff_t'(refine_step) < NegStepMin) begin
      neg_step = NegStepWidth'(NegStepMin);
    end else begin
      neg_step = NegStepWidth'(diff_t'(refine_step));
    end
  end

  // kick = -((Sq * dpsi) >>> 19) = (Sq * -dpsi + 2^19 - 1) >>> 19
  assign kick_product = KickProductWidth'($signed(
      {1'b0, square_q}
  )) * KickProductWidth'(neg_step_q) + KickProductWidth'((1 << RefineShift) - 1);
  assign kick_shifted = kick_product >>> RefineShift;

  // sat_32(H)
  always_comb begin
    if (held_q > HeldWidth'(FreqMax)) begin
      held_freq = FreqMax;
    end else if (held_q < HeldWidth'(FreqMin)) begin
      held_freq = FreqMin;
    end else begin
      held_freq = FreqWidth'(held_q);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      neg_step_q      <= '0;
      kick_q          <= '0;
      refine_freq_q   <= '0;
      refine_in_tol_q <= 1'b0;
      held_freq_q     <= '0;
      refine_2_q      <= 1'b0;
      refine_3_q      <= 1'b0;
    end else begin
      refine_2_q <= refine_1_q;
      refine_3_q <= refine_2_q;
      neg_step_q <= neg_step;
      kick_q     <= KickWidth'(kick_shifted);
      if (refine_3_q) begin
        refine_freq_q   <= freq_q;
        refine_in_tol_q <= in_tol_q;
        held_freq_q     <= held_freq;
      end
    end
  end

  assign kick_o          = kick_q;
  assign refine_freq_o   = refine_freq_q;
  assign refine_in_tol_o = refine_in_tol_q;
  assign held_freq_o     = held_freq_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `NRC_ASSERT(SigmaFits_A, !(stage_1_q || refine_1_q) || (slope_sum_q >>> 16) == FitWidth'(sigma))
  `NRC_ASSERT(
      FreqAddFits_A,
      !(stage_2_q || refine_2_q) || (freq_scaled == FreqProductWidth'(FreqWidth'(freq_scaled))))
  `NRC_ASSERT(KickFits_A,
              !refine_2_q || (kick_shifted == KickProductWidth'(KickWidth'(kick_shifted))))
  `NRC_ASSERT(RefineApartFromLoad_A,
              !(refine_1_q && (stage_1_q || line_valid_q)) && !(refine_2_q && stage_2_q))
  `NRC_ASSERT(RefineWindowsArmed_A, !(window_valid_i && refine_window_i) || refine_armed_i)
  `NRC_ASSERT(RefineLastIsWindow_A, !(window_valid_i && refine_last_i) || refine_window_i)
  `NRC_ASSERT(SquareFits_A, (full_square >> 20) < (1 << SquareWidth))
  `NRC_ASSERT(PhaseBelowStep_A, !load_o || (phase_o < step_o))
  `NRC_ASSERT(StepSettledForLoad_A, load_o |-> $stable(step_o))
  `NRC_ASSERT(SumsReadyForNextWindow_A, !(window_valid_i && diff_valid_q))
  `NRC_ASSERT(AuxRequestsBounded_A, requests_q <= 2'd2)
  `NRC_ASSERT(AuxRequestsSentBeforeCapture_A, !capture_q || (requests_q == '0))
  `NRC_COVER(AnglesAfterNextStart_C, aux_result_i && second_result_q && (result_bank_q != bank_q))
  `NRC_ASSERT(FitsTwoWindows_A, fitted >= WinCountWidth'(2))
  `NRC_ASSERT(LeadTestBeforeLastWindow_A, !(test_q && window_valid_i))
  `NRC_ASSERT(DropOnlyFromRun_A, !drop_lead || (windows >= WinCountWidth'(3)))
  `NRC_ASSERT(LeanTermsBetweenWindows_A, !(term_valid_q && window_valid_i))

endmodule
