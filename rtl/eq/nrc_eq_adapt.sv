// =============================================================================
// nrc_eq_adapt.sv : sign-sign LMS tap updates for the equalizer
// =============================================================================

`include "nrc_assert.svh"

module nrc_eq_adapt
  import nrc_pkg::*;
  import nrc_timing_pkg::*;
(
    input  logic                                        clk_i,
    input  logic                                        rst_ni,
    // configuration
    input  target_t                                     target_i,
    input  logic                                        adapt_en_i,
    input  logic     [           3:0]                   main_tap_i,
    input  logic     [           3:0]                   step_i,
    // equalized word at e5, with the signs of its filter window
    input  eq_word_t                                    eq_i,
    input  logic     [Taps+Lanes-2:0]                   y_pos_i,
    input  logic     [Taps+Lanes-2:0]                   y_neg_i,
    // amount to subtract from each live tap at e9
    output logic                                        update_o,
    output logic     [      Taps-1:0][LiveTapWidth-1:0] delta_o
);

  localparam int unsigned HistoryDepth = Taps - 1;
  localparam int unsigned WindowDepth = HistoryDepth + Lanes;
  localparam int unsigned SumWidth = $clog2(Lanes) + 2;  // -8..8

  typedef logic signed [1:0] sign_t;
  typedef logic signed [2:0] pair_t;
  typedef logic signed [3:0] quad_t;
  typedef logic signed [SumWidth-1:0] sum_t;
  typedef logic signed [LiveTapWidth-1:0] live_tap_t;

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

  // Only U times the decision enters the error
  logic unused_level;
  assign unused_level = ^level;

  // ===========================================================================
  // Error signs (e6)
  // ===========================================================================
  logic                   word_adapt;
  logic [      Lanes-1:0] err_pos_d;
  logic [      Lanes-1:0] err_neg_d;
  logic [      Lanes-1:0] err_pos_q;
  logic [      Lanes-1:0] err_neg_q;
  logic [WindowDepth-1:0] y_pos_q;
  logic [WindowDepth-1:0] y_neg_q;
  logic                   sign_valid_q;

  assign word_adapt = adapt_en_i && eq_i.sb.read_gate && !eq_i.sb.servo_gate &&
      (eq_i.sb.loop == LoopTrack);

  always_comb begin
    for (int j = 0; j < Lanes; j++) begin
      err_pos_d[j] = 1'b0;
      err_neg_d[j] = 1'b0;
      if (word_adapt && j < int'(eq_i.count)) begin
        err_pos_d[j] = unit_level_t'(eq_i.sample[j]) > unit_level[j];
        err_neg_d[j] = unit_level_t'(eq_i.sample[j]) < unit_level[j];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_pos_q    <= '0;
      err_neg_q    <= '0;
      y_pos_q      <= '0;
      y_neg_q      <= '0;
      sign_valid_q <= 1'b0;
    end else begin
      err_pos_q    <= err_pos_d;
      err_neg_q    <= err_neg_d;
      y_pos_q      <= y_pos_i;
      y_neg_q      <= y_neg_i;
      sign_valid_q <= word_adapt && (eq_i.count != '0);
    end
  end

  // ===========================================================================
  // Correlation sums (e7)
  // ===========================================================================
  // Bit j of the word meets y_{j-i} at window[HistoryDepth + j - i], as in
  // the filter. Eight lanes sum in a three-level tree.
  sign_t            term        [Taps][  Lanes];
  pair_t            pair        [Taps][Lanes/2];
  quad_t            quad        [Taps][Lanes/4];
  sum_t  [Taps-1:0] sum_d;
  sum_t  [Taps-1:0] sum_q;
  logic             sum_valid_q;

  always_comb begin
    for (int i = 0; i < Taps; i++) begin
      for (int j = 0; j < Lanes; j++) begin
        if ((err_pos_q[j] && y_pos_q[HistoryDepth+j-i]) ||
            (err_neg_q[j] && y_neg_q[HistoryDepth+j-i])) begin
          term[i][j] = sign_t'(1);
        end else if ((err_pos_q[j] && y_neg_q[HistoryDepth+j-i]) ||
                     (err_neg_q[j] && y_pos_q[HistoryDepth+j-i])) begin
          term[i][j] = -sign_t'(1);
        end else begin
          term[i][j] = '0;
        end
      end

      for (int p = 0; p < Lanes / 2; p++) begin
        pair[i][p] = pair_t'(term[i][2*p]) + pair_t'(term[i][2*p+1]);
      end
      for (int q = 0; q < Lanes / 4; q++) begin
        quad[i][q] = quad_t'(pair[i][2*q]) + quad_t'(pair[i][2*q+1]);
      end
      sum_d[i] = sum_t'(quad[i][0]) + sum_t'(quad[i][1]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sum_q       <= '0;
      sum_valid_q <= 1'b0;
    end else begin
      sum_q       <= sum_d;
      sum_valid_q <= sign_valid_q;
    end
  end

  // ===========================================================================
  // Step scaling and held taps (e8)
  // ===========================================================================
  logic      [     4:0] held_first;
  logic      [     4:0] held_second;
  live_tap_t [Taps-1:0] delta_d;
  live_tap_t [Taps-1:0] delta_q;
  logic                 update_q;

  assign held_first  = {1'b0, main_tap_i};
  assign held_second = held_first + 5'd1;

  always_comb begin
    for (int i = 0; i < Taps; i++) begin
      if (!sum_valid_q || (5'(i) == held_first) || (5'(i) == held_second)) begin
        delta_d[i] = '0;
      end else begin
        delta_d[i] = live_tap_t'(sum_q[i]) <<< step_i;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      delta_q  <= '0;
      update_q <= 1'b0;
    end else begin
      delta_q  <= delta_d;
      update_q <= sum_valid_q;
    end
  end

  assign update_o = update_q;
  assign delta_o  = delta_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  logic sums_in_range;
  logic held_quiet;

  always_comb begin
    sums_in_range = 1'b1;
    for (int i = 0; i < Taps; i++) begin
      sums_in_range &= (sum_d[i] <= sum_t'(Lanes)) && (sum_d[i] >= -sum_t'(Lanes));
    end
    held_quiet = 1'b1;
    if (main_tap_i < 4'(Taps)) begin
      held_quiet &= delta_d[main_tap_i] == '0;
    end
    if (main_tap_i < 4'(Taps - 1)) begin
      held_quiet &= delta_d[main_tap_i+4'd1] == '0;
    end
  end

  `NRC_ASSERT_INIT(EightLanes_A, Lanes == 8)
  `NRC_ASSERT_INIT(WindowPorts_A, WindowDepth == Taps + Lanes - 1)
  `NRC_ASSERT(SumsInRange_A, sums_in_range)
  `NRC_ASSERT(HeldTapsQuiet_A, held_quiet)
  `NRC_ASSERT(NoUpdateNoDelta_A, !update_o |-> delta_o == '0)
  `NRC_ASSERT(ErrorOnlyInValidLanes_A,
              ((err_pos_d | err_neg_d) & ~((Lanes'(1) << eq_i.count) - 1'b1)) == '0)
  `NRC_ASSERT(ErrorSignsExclusive_A, (err_pos_d & err_neg_d) == '0)

endmodule
