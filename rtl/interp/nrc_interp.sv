// =============================================================================
// nrc_interp.sv : eight-tap polyphase interpolator to the bit rate
// =============================================================================

`include "nrc_assert.svh"

module nrc_interp
  import nrc_pkg::*;
(
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  adc_word_t                 word_i,
    input  nco_word_t                 nco_i,
    input  logic signed [DcWidth-1:0] dc_i,
    output ip_word_t                  ip_o
);

  localparam int unsigned TapCount = 8;
  localparam int unsigned Pairs = TapCount / 2;
  localparam int unsigned TapsBefore = 3;
  localparam int unsigned TapsAfter = TapCount - TapsBefore - 1;
  localparam int unsigned WindowLength = TapsBefore + Lanes + TapsAfter;
  localparam int unsigned WindowIndexWidth = $clog2(WindowLength);

  localparam int unsigned ProductWidth = AdcWidth + CoefWidth;
  localparam int unsigned PairWidth = ProductWidth + 1;
  localparam int unsigned AccWidth = ProductWidth + $clog2(TapCount) + 1;
  localparam int unsigned RoundShift = 6;
  localparam int unsigned DcShift = 2;
  localparam int CoefUnity = 256;

  localparam logic signed [AccWidth-1:0] RoundHalf = AccWidth'(1) <<< (RoundShift - 1);
  localparam logic signed [AccWidth-1:0] OutMax = AccWidth'({1'b0, {(IpWidth - 1) {1'b1}}});
  localparam logic signed [AccWidth-1:0] OutMin = -OutMax - 1;

  function automatic bit coef_phases_unity();
    for (int phase = 0; phase < (1 << PhaseBits); phase++) begin
      int sum;
      sum = 0;
      for (int tap = 0; tap < TapCount; tap++) begin
        sum += int'(nrc_interp_coef_pkg::Coef[phase][tap]);
      end
      if (sum != CoefUnity) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // ===========================================================================
  // Sample window
  // ===========================================================================
  // In the cycle that carries the positions of word w, word_i already holds
  // word w + 1, so only words w and w - 1 are kept here.
  adc_sample_t [     Lanes-1:0] current_q;
  adc_sample_t [TapsBefore-1:0] previous_q;
  adc_sample_t                  window     [WindowLength];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      current_q  <= '0;
      previous_q <= '0;
    end else begin
      current_q  <= word_i.sample;
      previous_q <= current_q[Lanes-1-:TapsBefore];
    end
  end

  always_comb begin
    for (int j = 0; j < TapsBefore; j++) begin
      window[j] = previous_q[j];
    end
    for (int j = 0; j < Lanes; j++) begin
      window[TapsBefore+j] = current_q[j];
    end
    for (int j = 0; j < TapsAfter; j++) begin
      window[TapsBefore+Lanes+j] = word_i.sample[j];
    end
  end

  // ===========================================================================
  // Stage 1: tap selection and products
  // ===========================================================================
  // Adjacent products are added in pairs here, which keeps the second stage
  // to three adder levels with the DC term.
  adc_sample_t                    tap_sample     [Lanes][TapCount];
  logic signed [   CoefWidth-1:0] tap_coef       [Lanes][TapCount];
  logic signed [ProductWidth-1:0] product        [Lanes][TapCount];
  logic signed [   PairWidth-1:0] pair_d         [Lanes][   Pairs];
  logic signed [   PairWidth-1:0] pair_q         [Lanes][   Pairs];
  lane_count_t                    stage1_count_q;
  sideband_t                      stage1_sb_q;

  always_comb begin
    logic [WindowIndexWidth-1:0] position;
    for (int lane = 0; lane < Lanes; lane++) begin
      for (int tap = 0; tap < TapCount; tap++) begin
        position = WindowIndexWidth'(nco_i.pos[lane].index) + WindowIndexWidth'(tap);
        tap_sample[lane][tap] = window[position];
        tap_coef[lane][tap] = nrc_interp_coef_pkg::Coef[nco_i.pos[lane].phase][tap];
        product[lane][tap] = tap_sample[lane][tap] * tap_coef[lane][tap];
      end

      for (int pair = 0; pair < Pairs; pair++) begin
        pair_d[lane][pair] = product[lane][2*pair] + product[lane][2*pair+1];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pair_q         <= '{default: '0};
      stage1_count_q <= '0;
      stage1_sb_q    <= '0;
    end else begin
      pair_q         <= pair_d;
      stage1_count_q <= nco_i.count;
      stage1_sb_q    <= nco_i.sb;
    end
  end

  // ===========================================================================
  // Stage 2: sum, DC removal, rounding
  // ===========================================================================
  logic signed [AccWidth-1:0] dc_term;
  logic signed [AccWidth-1:0] acc     [Lanes];
  logic signed [AccWidth-1:0] rounded [Lanes];
  ip_word_t                   ip_d;
  ip_word_t                   ip_q;

  // rounding half folded into the DC term
  assign dc_term = RoundHalf - AccWidth'(dc_i >>> DcShift);

  always_comb begin
    ip_d = '0;
    for (int lane = 0; lane < Lanes; lane++) begin
      acc[lane] = (AccWidth'(pair_q[lane][0]) + AccWidth'(pair_q[lane][1]))
          + (AccWidth'(pair_q[lane][2]) + AccWidth'(pair_q[lane][3])) + dc_term;
      rounded[lane] = acc[lane] >>> RoundShift;

      if (lane_count_t'(lane) < stage1_count_q) begin
        if (rounded[lane] > OutMax) begin
          ip_d.sample[lane] = IpWidth'(OutMax);
        end else if (rounded[lane] < OutMin) begin
          ip_d.sample[lane] = IpWidth'(OutMin);
        end else begin
          ip_d.sample[lane] = IpWidth'(rounded[lane]);
        end
      end
    end
    ip_d.count = stage1_count_q;
    ip_d.sb    = stage1_sb_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ip_q <= '0;
    end else begin
      ip_q <= ip_d;
    end
  end

  assign ip_o = ip_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `NRC_ASSERT_INIT(CoefPhasesUnity_A, coef_phases_unity())
  `NRC_ASSERT_INIT(FourPairs_A, Pairs == 4)
  `NRC_ASSERT(NcoCountAtMostLanes_A, nco_i.count <= lane_count_t'(Lanes))
  `NRC_ASSERT(OutputCountAtMostLanes_A, ip_q.count <= lane_count_t'(Lanes))

endmodule
