// =============================================================================
// nrc_loop_filter.sv : proportional-integral filter and NCO step
// =============================================================================

`include "nrc_assert.svh"

module nrc_loop_filter
  import nrc_pkg::*;
  import nrc_timing_pkg::*;
(
    input  logic                        clk_i,
    input  logic                        rst_ni,
    // word sum of phase terms, at e7
    input  logic                        active_i,
    input  logic                        track_i,
    input  phase_sum_t                  phase_sum_i,
    // gain sets of the selected zone
    input  loop_gain_t                  acq_gain_i,
    input  loop_gain_t                  trk_gain_i,
    // base step and integrator control from the acquisition machine
    input  logic        [StepWidth-1:0] base_step_i,
    input  logic                        freq_clear_i,
    input  logic                        freq_add_valid_i,
    input  logic signed [FreqWidth-1:0] freq_add_i,
    // step of the next word and integrator
    output logic        [StepWidth-1:0] step_o,
    output logic signed [FreqWidth-1:0] freq_o
);

  localparam int unsigned ProductWidth = PhaseSumWidth + MantWidth;
  localparam int unsigned FreqShift = FreqWidth - StepWidth;
  localparam int unsigned RawWidth = StepWidth + 4;

  localparam logic [StepWidth-1:0] StepReset = 24'h80_0000;
  localparam logic signed [FreqWidth-1:0] FreqMax = {1'b0, {(FreqWidth - 1) {1'b1}}};
  localparam logic signed [FreqWidth-1:0] FreqMin = {1'b1, {(FreqWidth - 1) {1'b0}}};

  typedef logic signed [ProductWidth-1:0] product_t;
  typedef logic signed [RawWidth-1:0] raw_step_t;

  // ===========================================================================
  // Gain stage (e8)
  // ===========================================================================
  // The exponent shifts the whole product, so the rounding toward minus
  // infinity happens once per word.
  gain_t    prop_gain;
  gain_t    integ_gain;
  product_t prop_product;
  product_t integ_product;
  product_t prop_scaled;
  product_t integ_scaled;
  product_t prop_q;
  product_t integ_q;

  assign prop_gain     = track_i ? trk_gain_i.prop : acq_gain_i.prop;
  assign integ_gain    = track_i ? trk_gain_i.integ : acq_gain_i.integ;

  assign prop_product  = product_t'(phase_sum_i) * product_t'($signed({1'b0, prop_gain.mant}));
  assign integ_product = product_t'(phase_sum_i) * product_t'($signed({1'b0, integ_gain.mant}));

  assign prop_scaled   = prop_product >>> prop_gain.exp;
  assign integ_scaled  = integ_product >>> integ_gain.exp;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prop_q  <= '0;
      integ_q <= '0;
    end else if (active_i) begin
      prop_q  <= prop_scaled;
      integ_q <= integ_scaled;
    end else begin
      prop_q  <= '0;
      integ_q <= '0;
    end
  end

  // ===========================================================================
  // Frequency integrator (e9)
  // ===========================================================================
  // A load lands only on a word whose own term is zero, so one adder serves
  // both. A clear wins over a term landing in the same cycle, and a clear with
  // a load sets the integrator to the load value.
  logic signed [FreqWidth-1:0] freq_q;
  logic signed [FreqWidth-1:0] addend;
  logic signed [  FreqWidth:0] freq_sum;
  logic                        freq_over;
  logic                        freq_under;
  logic signed [FreqWidth-1:0] freq_d;

  logic signed [FreqWidth-1:0] freq_base;

  assign freq_base  = freq_clear_i ? '0 : freq_q;
  assign addend     = freq_add_valid_i ? freq_add_i : (freq_clear_i ? '0 : FreqWidth'(integ_q));
  assign freq_sum   = (FreqWidth + 1)'(freq_base) + (FreqWidth + 1)'(addend);
  assign freq_over  = freq_sum > (FreqWidth + 1)'(FreqMax);
  assign freq_under = freq_sum < (FreqWidth + 1)'(FreqMin);

  always_comb begin
    if (freq_over) begin
      freq_d = FreqMax;
    end else if (freq_under) begin
      freq_d = FreqMin;
    end else begin
      freq_d = FreqWidth'(freq_sum);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      freq_q <= '0;
    end else begin
      freq_q <= freq_d;
    end
  end

  assign freq_o = freq_q;

  // ===========================================================================
  // Step (e9)
  // ===========================================================================
  // The step is built from the integrator and its addend directly rather
  // than from freq_d, so the 32-bit add and the step add run side by side.
  // Splitting the shift needs the carry out of the low byte. Saturation and
  // clear have their own sums, and every candidate is clamped before the
  // overflow of the integrator add picks one.
  function automatic logic [StepWidth-1:0] clamp_step(raw_step_t raw);
    if (raw < raw_step_t'($signed({1'b0, StepMin}))) begin
      return StepMin;
    end else if (raw > raw_step_t'($signed({1'b0, StepMax}))) begin
      return StepMax;
    end
    return StepWidth'(raw);
  endfunction

  logic      [  FreqShift:0] low_sum;
  raw_step_t                 base_prop;
  raw_step_t                 raw_sum;
  logic      [StepWidth-1:0] step_sum;
  logic      [StepWidth-1:0] step_over;
  logic      [StepWidth-1:0] step_under;
  logic      [StepWidth-1:0] step_d;
  logic      [StepWidth-1:0] step_q;

  assign low_sum = {1'b0, freq_base[FreqShift-1:0]} + {1'b0, addend[FreqShift-1:0]};
  assign base_prop = raw_step_t'($signed({1'b0, base_step_i})) + raw_step_t'(prop_q);
  assign raw_sum    = base_prop + raw_step_t'(freq_base >>> FreqShift) +
      raw_step_t'(addend >>> FreqShift) + raw_step_t'($signed(
      {1'b0, low_sum[FreqShift]}
  ));

  assign step_sum = clamp_step(raw_sum);
  assign step_over = clamp_step(base_prop + raw_step_t'(FreqMax >>> FreqShift));
  assign step_under = clamp_step(base_prop + raw_step_t'(FreqMin >>> FreqShift));
  always_comb begin
    if (freq_over) begin
      step_d = step_over;
    end else if (freq_under) begin
      step_d = step_under;
    end else begin
      step_d = step_sum;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_q <= StepReset;
    end else begin
      step_q <= step_d;
    end
  end

  assign step_o = step_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  logic signed [StepWidth-1:0] freq_high;

  assign freq_high = StepWidth'(freq_d >>> FreqShift);

  `NRC_ASSERT(StepInRange_A, step_q >= StepMin && step_q <= StepMax)
  `NRC_ASSERT(SplitStepMatchesSum_A,
              freq_over || freq_under || raw_sum == base_prop + raw_step_t'(freq_high))
  `NRC_ASSERT(ClearTakesLoad_A, freq_clear_i |-> freq_d == (freq_add_valid_i ? freq_add_i : '0))
  `NRC_ASSUME(LoadOnQuietWord_M, !freq_add_valid_i || integ_q == '0)

endmodule
