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
    input  tap_t     [Taps-1:0] taps_i,
    output eq_word_t            eq_o
);

  localparam int unsigned HistoryDepth = Taps - 1;
  localparam int unsigned WindowDepth = HistoryDepth + Lanes;
  localparam int unsigned Pairs = Taps / 2;
  localparam int unsigned ProductWidth = IpWidth + TapWidth;
  localparam int unsigned PairWidth = ProductWidth + 1;
  localparam int unsigned AccWidth = ProductWidth + $clog2(Taps);
  localparam int unsigned RoundShift = 9;
  localparam int unsigned ShiftWidth = AccWidth - RoundShift;

  localparam logic signed [AccWidth-1:0] RoundHalf = AccWidth'(1) <<< (RoundShift - 1);
  localparam logic signed [ShiftWidth-1:0] EqMax = ShiftWidth'((1 << (EqWidth - 1)) - 1);
  localparam logic signed [ShiftWidth-1:0] EqMin = -ShiftWidth'(1 << (EqWidth - 1));

  typedef logic signed [PairWidth-1:0] pair_sum_t;

  // ===========================================================================
  // Tap source
  // ===========================================================================
  // Sign-sign adaptation will update these registers in place of the plain
  // load from the register file.
  tap_t [Taps-1:0] tap_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tap_q <= '0;
    end else begin
      tap_q <= taps_i;
    end
  end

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
        product[j][i] = ProductWidth'(tap_q[i]) * ProductWidth'(window[HistoryDepth+j-i]);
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
    end else begin
      stage_count_q <= ip_i.count;
      stage_sb_q    <= ip_i.sb;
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
    end else begin
      eq_count_q <= stage_count_q;
      eq_sb_q    <= stage_sb_q;
    end
  end

  assign eq_o.sample = eq_sample_q;
  assign eq_o.count  = eq_count_q;
  assign eq_o.sb     = eq_sb_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `NRC_ASSERT_INIT(EvenTaps_A, Taps % 2 == 0)
  `NRC_ASSERT(InCountInRange_A, ip_i.count <= CountWidth'(Lanes))
  `NRC_ASSERT(OutCountInRange_A, eq_o.count <= CountWidth'(Lanes))
  `NRC_ASSERT(IdleLanesZero_A,
              (eq_o.sample & ({(Lanes * EqWidth) {1'b1}} << (EqWidth * eq_o.count))) == '0)
  `NRC_ASSERT(EmptyWordKeepsHistory_A, ip_i.count != '0 || history_d == history_q)

endmodule
