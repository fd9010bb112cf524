// =============================================================================
// nrc_frontend.sv : ADC capture, DC estimate and VGA code
// =============================================================================

`include "nrc_assert.svh"

module nrc_frontend
  import nrc_pkg::*;
#(
    localparam int unsigned GainErrWidth = 16,  // S7.8
    localparam int unsigned GainAccWidth = 16   // UQ8.8
) (
    input  logic                             clk_i,
    input  logic                             rst_ni,
    // ADC and gates
    input  logic        [Lanes*AdcWidth-1:0] adc_data_i,
    input  logic                             read_gate_i,
    input  logic                             servo_gate_i,
    // configuration
    input  logic                             dc_en_i,
    input  logic        [               3:0] dc_shift_i,
    input  logic                             agc_en_i,
    input  logic        [      VgaWidth-1:0] vga_preset_i,
    input  logic                             vga_load_i,
    // decision-directed and tone gain updates
    input  logic                             gain_err_valid_i,
    input  logic signed [  GainErrWidth-1:0] gain_err_i,
    input  logic                             tone_err_valid_i,
    input  logic signed [  GainErrWidth-1:0] tone_err_i,
    // samples and estimates
    output adc_word_t                        word_o,
    output xd_word_t                         xd_word_o,
    output logic signed [       DcWidth-1:0] dc_o,
    output logic        [      VgaWidth-1:0] vga_code_o
);

  localparam int unsigned SumWidth = AdcWidth + $clog2(Lanes);  // S8.0
  localparam int unsigned ErrWidth = DcWidth + 1;  // S6.10
  localparam int unsigned DcFrac = 10;
  localparam int unsigned XdFrac = 2;
  localparam int unsigned MeanShift = DcFrac - $clog2(Lanes);
  localparam int unsigned XdDcShift = DcFrac - XdFrac;
  localparam int unsigned GainFrac = GainAccWidth - VgaWidth;

  localparam logic [VgaWidth-1:0] VgaReset = 8'd128;
  localparam logic signed [DcWidth-1:0] DcMax = {1'b0, {(DcWidth - 1) {1'b1}}};
  localparam logic signed [DcWidth-1:0] DcMin = {1'b1, {(DcWidth - 1) {1'b0}}};

  // ===========================================================================
  // Capture
  // ===========================================================================
  adc_word_t word_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      word_q <= '0;
    end else begin
      word_q.sample        <= adc_data_i;
      word_q.sb.read_gate  <= read_gate_i;
      word_q.sb.servo_gate <= servo_gate_i;
      word_q.sb.loop       <= LoopOff;
    end
  end

  assign word_o = word_q;

  // ===========================================================================
  // DC estimate
  // ===========================================================================
  logic signed [SumWidth-1:0] pair_sum [Lanes/2];
  logic signed [SumWidth-1:0] sum_d;
  logic signed [SumWidth-1:0] sum_q;
  logic                       in_read;
  logic                       update_d;
  logic                       update_q;

  // word sum as a tree
  always_comb begin
    for (int pair = 0; pair < Lanes / 2; pair++) begin
      pair_sum[pair] = SumWidth'(word_q.sample[2*pair]) + SumWidth'(word_q.sample[2*pair+1]);
    end
    sum_d = (pair_sum[0] + pair_sum[1]) + (pair_sum[2] + pair_sum[3]);
  end

  assign in_read  = word_q.sb.read_gate && !word_q.sb.servo_gate;
  assign update_d = dc_en_i && in_read;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sum_q    <= '0;
      update_q <= 1'b0;
    end else begin
      sum_q    <= sum_d;
      update_q <= update_d;
    end
  end

  // loop update
  logic signed [ErrWidth-1:0] dc_err;
  logic signed [  ErrWidth:0] dc_sum;
  logic signed [ DcWidth-1:0] dc_d;
  logic signed [ DcWidth-1:0] dc_q;

  assign dc_err = (ErrWidth'(sum_q) <<< MeanShift) - ErrWidth'(dc_q);
  assign dc_sum = (ErrWidth + 1)'(dc_q) + (ErrWidth + 1)'(dc_err >>> dc_shift_i);

  always_comb begin
    if (dc_sum > (ErrWidth + 1)'(DcMax)) begin
      dc_d = DcMax;
    end else if (dc_sum < (ErrWidth + 1)'(DcMin)) begin
      dc_d = DcMin;
    end else begin
      dc_d = DcWidth'(dc_sum);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dc_q <= '0;
    end else if (update_q) begin
      dc_q <= dc_d;
    end
  end

  assign dc_o = dc_q;

  // ===========================================================================
  // DC-free copy
  // ===========================================================================
  xd_word_t xd_d;
  xd_word_t xd_q;

  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      xd_d.sample[lane] = (XdWidth'(word_q.sample[lane]) <<< XdFrac) - XdWidth'(dc_q >>> XdDcShift);
    end
    xd_d.sb = word_q.sb;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      xd_q <= '0;
    end else begin
      xd_q <= xd_d;
    end
  end

  assign xd_word_o = xd_q;

  // ===========================================================================
  // VGA code and gain integrator
  // ===========================================================================
  logic        [GainAccWidth-1:0] gain_acc_d;
  logic        [GainAccWidth-1:0] gain_acc_q;
  logic                           gain_update;
  logic signed [GainAccWidth+1:0] gain_step;
  logic signed [GainAccWidth+1:0] gain_next;
  logic        [    VgaWidth-1:0] vga_code_q;

  // The decision-directed update is subtracted and the tone update added.
  // The tone update of a search in front can meet the decision-directed
  // update of a word still behind the delay line. The tone update wins, and
  // a load wins over both. Updates still in flight when AGC is switched off
  // are dropped, so the integrator holds between loads.
  assign gain_update = agc_en_i && (tone_err_valid_i || gain_err_valid_i);
  assign gain_step   = tone_err_valid_i ? (GainAccWidth + 2)'(tone_err_i) :
                                          -(GainAccWidth + 2)'(gain_err_i);
  assign gain_next = $signed({2'b00, gain_acc_q}) + gain_step;

  always_comb begin
    gain_acc_d = gain_acc_q;
    if (vga_load_i) begin
      gain_acc_d = {vga_preset_i, GainFrac'(0)};
    end else if (gain_update) begin
      if (gain_next < 0) begin
        gain_acc_d = '0;
      end else if (gain_next[GainAccWidth]) begin
        gain_acc_d = '1;
      end else begin
        gain_acc_d = GainAccWidth'(gain_next);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gain_acc_q <= {VgaReset, GainFrac'(0)};
      vga_code_q <= VgaReset;
    end else begin
      gain_acc_q <= gain_acc_d;
      vga_code_q <= gain_acc_q[GainAccWidth-1-:VgaWidth];
    end
  end

  assign vga_code_o = vga_code_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `NRC_ASSERT_INIT(EightLanes_A, Lanes == 8)
  `NRC_ASSERT(DcHeldWithoutUpdate_A, !update_q |=> $stable(dc_q))
  `NRC_ASSERT(DcUpdateOnlyInRead_A, update_q |-> $past(in_read))
  `NRC_ASSERT(VgaFromAcc_A, 1'b1 |=> vga_code_q == $past(gain_acc_q[GainAccWidth-1-:VgaWidth]))
  `NRC_ASSERT(LoadTakesPreset_A, vga_load_i |=> gain_acc_q == {$past(vga_preset_i), GainFrac'(0)})
  `NRC_ASSERT(AccHeldWithoutUpdate_A, !vga_load_i && !gain_update |=> $stable(gain_acc_q))
  `NRC_ASSERT(AccHeldWithAgcOff_A, !agc_en_i && !vga_load_i |=> $stable(gain_acc_q))

endmodule
