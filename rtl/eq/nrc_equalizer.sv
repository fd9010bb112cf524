// =============================================================================
// nrc_equalizer.sv : ten-tap FIR over the bit-rate stream
// =============================================================================

`include "nrc_assert.svh"

module nrc_equalizer
  import nrc_pkg::*;
(
    input  logic                clk_i,
    input  logic                rst_ni,
    input  ip_word_t            ip_i,
    // tap writes and adaptation settings
    input  tap_t     [Taps-1:0] tap_i,
    input  logic     [Taps-1:0] tap_write_i,
    input  logic                adapt_en_i,
    input  logic     [     3:0] main_tap_i,
    input  logic     [     3:0] step_i,
    input  target_t             target_i,
    output eq_word_t            eq_o,
    // live taps g_i
    output tap_t     [Taps-1:0] tap_o
);

  localparam int unsigned HistoryDepth = Taps - 1;
  localparam int unsigned WindowDepth = HistoryDepth + Lanes;
  localparam int unsigned Pairs = Taps / 2;
  localparam int unsigned ProductWidth = IpWidth + TapWidth;
  localparam int unsigned PairWidth = ProductWidth + 1;
  localparam int unsigned AccWidth = ProductWidth + $clog2(Taps);
  localparam int unsigned RoundShift = 7;
  localparam int unsigned ShiftWidth = AccWidth - RoundShift;

  localparam logic signed [AccWidth-1:0] RoundHalf = AccWidth'(1) <<< (RoundShift - 1);
  localparam logic signed [ShiftWidth-1:0] EqMax = ShiftWidth'((1 << (EqWidth - 1)) - 1);
  localparam logic signed [ShiftWidth-1:0] EqMin = -ShiftWidth'(1 << (EqWidth - 1));

  localparam int unsigned DiffWidth = LiveTapWidth + 1;

  typedef logic signed [PairWidth-1:0] pair_sum_t;
  typedef logic signed [LiveTapWidth-1:0] live_tap_t;
  typedef logic signed [DiffWidth-1:0] tap_diff_t;

  localparam tap_diff_t LiveTapMax = tap_diff_t'((1 << (LiveTapWidth - 1)) - 1);
  localparam tap_diff_t LiveTapMin = -tap_diff_t'(1 << (LiveTapWidth - 1));

  function automatic live_tap_t [Taps-1:0] live_tap_reset();
    live_tap_reset    = '0;
    live_tap_reset[3] = live_tap_t'(32) <<< LiveTapFrac;
  endfunction

  localparam live_tap_t [Taps-1:0] LiveTapReset = live_tap_reset();

  // ===========================================================================
  // Live taps
  // ===========================================================================
  // A register write lands on the same edge as an update of that tap and
  // replaces it, so the update is lost.
  logic                                   update;
  logic      [Taps-1:0][LiveTapWidth-1:0] delta;
  live_tap_t [Taps-1:0]                   live_tap_d;
  live_tap_t [Taps-1:0]                   live_tap_q;
  tap_diff_t [Taps-1:0]                   tap_diff;
  tap_t      [Taps-1:0]                   filter_tap;

  always_comb begin
    for (int i = 0; i < Taps; i++) begin
      tap_diff[i]   = tap_diff_t'(live_tap_q[i]) - tap_diff_t'($signed(delta[i]));
      live_tap_d[i] = live_tap_q[i];
      if (tap_write_i[i]) begin
        live_tap_d[i] = {tap_i[i], LiveTapFrac'(0)};
      end else if (update) begin
        if (tap_diff[i] > LiveTapMax) begin
          live_tap_d[i] = LiveTapMax[LiveTapWidth-1:0];
        end else if (tap_diff[i] < LiveTapMin) begin
          live_tap_d[i] = LiveTapMin[LiveTapWidth-1:0];
        end else begin
          live_tap_d[i] = tap_diff[i][LiveTapWidth-1:0];
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_tap_q <= LiveTapReset;
    end else begin
      live_tap_q <= live_tap_d;
    end
  end

  // the filter takes g_i = t_i >>> 10
  always_comb begin
    for (int i = 0; i < Taps; i++) begin
      filter_tap[i] = live_tap_q[i][LiveTapWidth-1-:TapWidth];
    end
  end

  assign tap_o = filter_tap;

  // ===========================================================================
  // Sample window and history
  // ===========================================================================
  // Lane k of the current word sits at window[HistoryDepth + k] with the
  // history below it, so tap i of lane j reads window[HistoryDepth + j - i].
  ip_sample_t [HistoryDepth-1:0] history_d;
  ip_sample_t [HistoryDepth-1:0] history_q;
  ip_sample_t [ WindowDepth-1:0] window;

  always_comb begin
    for (int m = 0; m < HistoryDepth; m++) begin
      window[m] = history_q[HistoryDepth-1-m];
    end
    for (int k = 0; k < Lanes; k++) begin
      window[HistoryDepth+k] = ip_i.sample[k];
    end
  end

  // shift by count, newest first
  always_comb begin
    for (int k = 0; k < HistoryDepth; k++) begin
      history_d[k] = window[HistoryDepth-1+int'(ip_i.count)-k];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      history_q <= '0;
    end else begin
      history_q <= history_d;
    end
  end

  // signs of the window for the adaptation, carried alongside the filter
  logic [WindowDepth-1:0] y_pos;
  logic [WindowDepth-1:0] y_neg;
  logic [WindowDepth-1:0] stage_y_pos_q;
  logic [WindowDepth-1:0] stage_y_neg_q;
  logic [WindowDepth-1:0] eq_y_pos_q;
  logic [WindowDepth-1:0] eq_y_neg_q;

  always_comb begin
    for (int m = 0; m < WindowDepth; m++) begin
      y_pos[m] = window[m] > 0;
      y_neg[m] = window[m] < 0;
    end
  end

  // ===========================================================================
  // Stage 1: products and pair sums (edge e4)
  // ===========================================================================
  logic signed [ProductWidth-1:0]            product       [Lanes][Taps];
  pair_sum_t   [       Lanes-1:0][Pairs-1:0] pair_sum_d;
  pair_sum_t   [       Lanes-1:0][Pairs-1:0] pair_sum_q;
  lane_count_t                               stage_count_q;
  sideband_t                                 stage_sb_q;

  always_comb begin
    for (int j = 0; j < Lanes; j++) begin
      for (int i = 0; i < Taps; i++) begin
        product[j][i] = ProductWidth'(filter_tap[i]) * ProductWidth'(window[HistoryDepth+j-i]);
      end
      for (int p = 0; p < Pairs; p++) begin
        pair_sum_d[j][p] = PairWidth'(product[j][2*p]) + PairWidth'(product[j][2*p+1]);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    pair_sum_q <= pair_sum_d;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_count_q <= '0;
      stage_sb_q    <= '0;
      stage_y_pos_q <= '0;
      stage_y_neg_q <= '0;
    end else begin
      stage_count_q <= ip_i.count;
      stage_sb_q    <= ip_i.sb;
      stage_y_pos_q <= y_pos;
      stage_y_neg_q <= y_neg;
    end
  end

  // ===========================================================================
  // Stage 2: sum, round and saturate (edge e5)
  // ===========================================================================
  logic signed [  AccWidth-1:0] acc         [Lanes];
  logic signed [ShiftWidth-1:0] acc_shift   [Lanes];
  eq_sample_t  [     Lanes-1:0] eq_sample_d;
  eq_sample_t  [     Lanes-1:0] eq_sample_q;
  lane_count_t                  eq_count_q;
  sideband_t                    eq_sb_q;

  // The rounding constant is a sixth operand of the tree, which keeps the
  // stage at three adder levels.
  always_comb begin
    for (int j = 0; j < Lanes; j++) begin
      acc[j] = RoundHalf;
      for (int p = 0; p < Pairs; p++) begin
        acc[j] += AccWidth'(pair_sum_q[j][p]);
      end
      acc_shift[j] = ShiftWidth'(acc[j] >>> RoundShift);

      if (j >= int'(stage_count_q)) begin
        eq_sample_d[j] = '0;
      end else if (acc_shift[j] > EqMax) begin
        eq_sample_d[j] = EqMax[EqWidth-1:0];
      end else if (acc_shift[j] < EqMin) begin
        eq_sample_d[j] = EqMin[EqWidth-1:0];
      end else begin
        eq_sample_d[j] = acc_shift[j][EqWidth-1:0];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    eq_sample_q <= eq_sample_d;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      eq_count_q <= '0;
      eq_sb_q    <= '0;
      eq_y_pos_q <= '0;
      eq_y_neg_q <= '0;
    end else begin
      eq_count_q <= stage_count_q;
      eq_sb_q    <= stage_sb_q;
      eq_y_pos_q <= stage_y_pos_q;
      eq_y_neg_q <= stage_y_neg_q;
    end
  end

  assign eq_o.sample = eq_sample_q;
  assign eq_o.count  = eq_count_q;
  assign eq_o.sb     = eq_sb_q;

  // ===========================================================================
  // Adaptation (e6 to e8)
  // ===========================================================================
  nrc_eq_adapt u_adapt (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .target_i  (target_i),
      .adapt_en_i(adapt_en_i),
      .main_tap_i(main_tap_i),
      .step_i    (step_i),
      .eq_i      (eq_o),
      .y_pos_i   (eq_y_pos_q),
      .y_neg_i   (eq_y_neg_q),
      .update_o  (update),
      .delta_o   (delta)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `NRC_ASSERT_INIT(EvenTaps_A, Taps % 2 == 0)
  `NRC_ASSERT(InCountInRange_A, ip_i.count <= CountWidth'(Lanes))
  `NRC_ASSERT(OutCountInRange_A, eq_o.count <= CountWidth'(Lanes))
  `NRC_ASSERT(IdleLanesZero_A,
              (eq_o.sample & ({(Lanes * EqWidth) {1'b1}} << (EqWidth * eq_o.count))) == '0)
  `NRC_ASSERT(EmptyWordKeepsHistory_A, ip_i.count != '0 || history_d == history_q)
  `NRC_ASSERT(TapsStillWithoutUpdate_A, !update && tap_write_i == '0 |=> $stable(live_tap_q))

  for (genvar i = 0; i < Taps; i++) begin : g_tap_checks
    `NRC_ASSERT(WrittenTapLoaded_A,
                tap_write_i[i] |=> live_tap_q[i] == {$past(tap_i[i]), LiveTapFrac'(0)})
  end

endmodule
