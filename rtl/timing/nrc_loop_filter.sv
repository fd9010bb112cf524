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
    // kick of a refinement, and its drop by a gate event of the current slot
    input  logic                        kick_valid_i,
    input  logic signed [KickWidth-1:0] kick_i,
    input  logic                        kick_drop_i,
    // start or resume in the current slot
    input  logic                        entry_i,
    // step of the next word in read, its flywheel step outside, integrator
    output logic        [StepWidth-1:0] step_o,
    output logic        [StepWidth-1:0] flywheel_step_o,
    output logic signed [FreqWidth-1:0] freq_o
);

  localparam int unsigned ProductWidth = PhaseSumWidth + MantWidth;
  localparam int unsigned ScaledWidth = ProductWidth + LeftShiftMax;
  localparam int unsigned FreqShift = FreqWidth - StepWidth;
  localparam int unsigned RawWidth = StepWidth + 4;

  localparam logic [StepWidth-1:0] StepReset = 24'h80_0000;
  localparam logic signed [FreqWidth-1:0] FreqMax = {1'b0, {(FreqWidth - 1) {1'b1}}};
  localparam logic signed [FreqWidth-1:0] FreqMin = {1'b1, {(FreqWidth - 1) {1'b0}}};
  localparam logic signed [PropWidth-1:0] PropMax = {1'b0, {(PropWidth - 1) {1'b1}}};
  localparam logic signed [PropWidth-1:0] PropMin = {1'b1, {(PropWidth - 1) {1'b0}}};

  typedef logic signed [ProductWidth-1:0] product_t;
  typedef logic signed [ScaledWidth-1:0] scaled_t;
  typedef logic signed [PropWidth-1:0] prop_t;
  typedef logic signed [FreqWidth-1:0] freq_t;
  typedef logic signed [RawWidth-1:0] raw_step_t;

  // ===========================================================================
  // Gain stage (e8)
  // ===========================================================================
  // The product is placed LeftShiftMax bits up and shifted right by the
  // exponent plus LeftShiftMax, which is the exponent with its sign bit
  // inverted. One right shifter then serves both signs, and the rounding
  // toward minus infinity happens once per word.
  function automatic scaled_t scale(product_t product, gain_exp_t exponent);
    logic [GainExpWidth-1:0] amount;
    amount = {~exponent[GainExpWidth-1], exponent[GainExpWidth-2:0]};
    return (scaled_t'(product) <<< LeftShiftMax) >>> amount;
  endfunction

  function automatic prop_t saturate_prop(scaled_t value);
    if (value > scaled_t'(PropMax)) begin
      return PropMax;
    end else if (value < scaled_t'(PropMin)) begin
      return PropMin;
    end
    return PropWidth'(value);
  endfunction

  function automatic freq_t saturate_freq(scaled_t value);
    if (value > scaled_t'(FreqMax)) begin
      return FreqMax;
    end else if (value < scaled_t'(FreqMin)) begin
      return FreqMin;
    end
    return FreqWidth'(value);
  endfunction

  gain_t    prop_gain;
  gain_t    integ_gain;
  product_t prop_product;
  product_t integ_product;
  scaled_t  prop_scaled;
  scaled_t  integ_scaled;
  prop_t    prop_d;
  freq_t    integ_d;
  prop_t    prop_q;
  freq_t    integ_q;

  assign prop_gain     = track_i ? trk_gain_i.prop : acq_gain_i.prop;
  assign integ_gain    = track_i ? trk_gain_i.integ : acq_gain_i.integ;

  assign prop_product  = product_t'(phase_sum_i) * product_t'($signed({1'b0, prop_gain.mant}));
  assign integ_product = product_t'(phase_sum_i) * product_t'($signed({1'b0, integ_gain.mant}));

  assign prop_scaled   = scale(prop_product, gain_exp_t'(prop_gain.exp));
  assign integ_scaled  = scale(integ_product, gain_exp_t'(integ_gain.exp));

  assign prop_d        = saturate_prop(prop_scaled);
  assign integ_d       = saturate_freq(integ_scaled);

  // A start or resume in slot s drops the integrator terms of the words in
  // slots s - 7 to s - 1 that are still in the pipeline, so that an attempt
  // begins from the F it set or kept. The term of slot s - 7 is registered
  // in the entry cycle and the other six in the cycles after.
  localparam int unsigned HoldWords = 6;
  localparam int unsigned HoldWidth = $clog2(HoldWords + 1);

  logic [HoldWidth-1:0] hold_count_q;
  logic                 integ_hold;

  assign integ_hold = entry_i || (hold_count_q != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_count_q <= '0;
    end else if (entry_i) begin
      hold_count_q <= HoldWidth'(HoldWords);
    end else if (hold_count_q != '0) begin
      hold_count_q <= hold_count_q - 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prop_q  <= '0;
      integ_q <= '0;
    end else if (active_i) begin
      prop_q  <= prop_d;
      integ_q <= integ_hold ? '0 : integ_d;
    end else begin
      prop_q  <= '0;
      integ_q <= '0;
    end
  end

  // ===========================================================================
  // Frequency integrator (e9)
  // ===========================================================================
  // The integrator add and its saturation use registers only. The clear and
  // the load come late from the acquisition unit, so they pick among finished
  // values. A load replaces the integrator and never saturates, and it always
  // comes with a clear.
  logic signed [FreqWidth-1:0] freq_q;
  logic signed [  FreqWidth:0] freq_sum;
  logic                        freq_over;
  logic                        freq_under;
  logic signed [FreqWidth-1:0] freq_next;
  logic signed [FreqWidth-1:0] freq_d;

  assign freq_sum   = (FreqWidth + 1)'(freq_q) + (FreqWidth + 1)'(integ_q);
  assign freq_over  = freq_sum > (FreqWidth + 1)'(FreqMax);
  assign freq_under = freq_sum < (FreqWidth + 1)'(FreqMin);

  always_comb begin
    if (freq_over) begin
      freq_next = FreqMax;
    end else if (freq_under) begin
      freq_next = FreqMin;
    end else begin
      freq_next = FreqWidth'(freq_sum);
    end
  end

  always_comb begin
    if (freq_add_valid_i) begin
      freq_d = freq_add_i;
    end else if (freq_clear_i) begin
      freq_d = '0;
    end else begin
      freq_d = freq_next;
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
  // The step is clamp(B + prop + (F >>> 8)) with the new F. Everything but
  // the base step is summed ahead as a term, in three copies offset by the
  // clamp limits, so that after the late base step and selects only one add
  // remains. The sign of each offset sum decides the clamp. The high part of
  // an unsaturated F is built from both operands and the carry out of their
  // low byte, so the term does not wait for the integrator add.
  typedef struct packed {
    raw_step_t sum;
    raw_step_t to_min;
    raw_step_t past_max;
  } step_term_t;

  localparam raw_step_t MinOffset = -raw_step_t'($signed({1'b0, StepMin}));
  localparam raw_step_t MaxOffset = -raw_step_t'($signed({1'b0, StepMax})) - raw_step_t'(1);
  localparam raw_step_t HighMax = raw_step_t'(FreqMax >>> FreqShift);
  localparam raw_step_t HighMin = raw_step_t'(FreqMin >>> FreqShift);

  function automatic step_term_t step_term(raw_step_t first, raw_step_t second, raw_step_t third,
                                           logic carry);
    step_term.sum      = first + second + third + raw_step_t'(carry);
    step_term.to_min   = MinOffset + first + second + third + raw_step_t'(carry);
    step_term.past_max = MaxOffset + first + second + third + raw_step_t'(carry);
  endfunction

  function automatic logic [StepWidth-1:0] clamp_base(logic [StepWidth-1:0] base, step_term_t term);
    raw_step_t                 base_raw;
    logic      [StepWidth-1:0] sum;
    raw_step_t                 to_min;
    raw_step_t                 past_max;
    base_raw = raw_step_t'($signed({1'b0, base}));
    sum      = base + StepWidth'(term.sum);
    to_min   = base_raw + term.to_min;
    past_max = base_raw + term.past_max;
    if (to_min < 0) begin
      return StepMin;
    end else if (past_max >= 0) begin
      return StepMax;
    end
    return sum;
  endfunction

  logic       [  FreqShift:0] low_sum;
  raw_step_t                  prop_term;
  raw_step_t                  prop_plain;
  raw_step_t                  held_high;
  raw_step_t                  integ_high;
  raw_step_t                  load_high;
  step_term_t                 step_term_next;
  step_term_t                 step_term_plain;
  step_term_t                 step_term_load;
  step_term_t                 flywheel_term_next;
  step_term_t                 flywheel_term_load;
  step_term_t                 step_term_used;
  step_term_t                 flywheel_term_used;
  logic       [StepWidth-1:0] step_d;
  logic       [StepWidth-1:0] step_q;

  assign low_sum    = {1'b0, freq_q[FreqShift-1:0]} + {1'b0, integ_q[FreqShift-1:0]};
  // The kick of a refinement takes the place of the proportional term
  assign prop_plain = raw_step_t'(prop_q);
  assign prop_term  = kick_valid_i ? raw_step_t'(kick_i) : prop_plain;
  assign held_high  = raw_step_t'(freq_q >>> FreqShift);
  assign integ_high = raw_step_t'(integ_q >>> FreqShift);
  assign load_high  = raw_step_t'(freq_add_i >>> FreqShift);

  always_comb begin
    if (freq_over) begin
      step_term_next     = step_term(prop_term, HighMax, '0, 1'b0);
      step_term_plain    = step_term(prop_plain, HighMax, '0, 1'b0);
      flywheel_term_next = step_term(HighMax, '0, '0, 1'b0);
    end else if (freq_under) begin
      step_term_next     = step_term(prop_term, HighMin, '0, 1'b0);
      step_term_plain    = step_term(prop_plain, HighMin, '0, 1'b0);
      flywheel_term_next = step_term(HighMin, '0, '0, 1'b0);
    end else begin
      step_term_next     = step_term(prop_term, held_high, integ_high, low_sum[FreqShift]);
      step_term_plain    = step_term(prop_plain, held_high, integ_high, low_sum[FreqShift]);
      flywheel_term_next = step_term(held_high, integ_high, '0, low_sum[FreqShift]);
    end
  end

  assign step_term_load     = step_term(prop_term, load_high, '0, 1'b0);
  assign flywheel_term_load = step_term(load_high, '0, '0, 1'b0);

  always_comb begin
    if (freq_add_valid_i) begin
      step_term_used     = step_term_load;
      flywheel_term_used = flywheel_term_load;
    end else if (freq_clear_i) begin
      step_term_used     = step_term(prop_term, '0, '0, 1'b0);
      flywheel_term_used = step_term('0, '0, '0, 1'b0);
    end else begin
      // A kick dropped late by the slot's own word leaves the step with its
      // proportional term, formed beside the kicked one
      step_term_used     = kick_drop_i ? step_term_plain : step_term_next;
      flywheel_term_used = flywheel_term_next;
    end
  end

  assign step_d = clamp_base(base_step_i, step_term_used);

  // A word outside a read flywheels without the proportional term, so the
  // NCO picks this step by the sideband of the word it is processing.
  logic [StepWidth-1:0] flywheel_d;
  logic [StepWidth-1:0] flywheel_q;

  assign flywheel_d = clamp_base(base_step_i, flywheel_term_used);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_q     <= StepReset;
      flywheel_q <= StepReset;
    end else begin
      step_q     <= step_d;
      flywheel_q <= flywheel_d;
    end
  end

  assign step_o          = step_q;
  assign flywheel_step_o = flywheel_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  function automatic logic [StepWidth-1:0] clamp_step(raw_step_t raw);
    if (raw < raw_step_t'($signed({1'b0, StepMin}))) begin
      return StepMin;
    end else if (raw > raw_step_t'($signed({1'b0, StepMax}))) begin
      return StepMax;
    end
    return StepWidth'(raw);
  endfunction

  raw_step_t freq_high;
  raw_step_t base_only;

  assign freq_high = raw_step_t'(freq_d >>> FreqShift);
  assign base_only = raw_step_t'($signed({1'b0, base_step_i}));

  // Scaling as written, with a left shift for a negative exponent
  function automatic longint reference_scale(product_t product, gain_exp_t exponent);
    if (exponent < 0) begin
      return longint'(product) <<< (-exponent);
    end
    return longint'(product) >>> exponent;
  endfunction

  function automatic longint clip(longint value, longint low, longint high);
    if (value > high) begin
      return high;
    end else if (value < low) begin
      return low;
    end
    return value;
  endfunction

  longint prop_reference;
  longint integ_reference;
  logic   prop_clipped;
  logic   integ_clipped;

  assign prop_reference = reference_scale(prop_product, gain_exp_t'(prop_gain.exp));
  assign integ_reference = reference_scale(integ_product, gain_exp_t'(integ_gain.exp));
  assign prop_clipped = prop_scaled > scaled_t'(PropMax) || prop_scaled < scaled_t'(PropMin);
  assign integ_clipped = integ_scaled > scaled_t'(FreqMax) || integ_scaled < scaled_t'(FreqMin);

  `NRC_ASSERT(PropScaleMatches_A, longint'(prop_d) == clip(prop_reference, longint'(PropMin),
                                                           longint'(PropMax)))
  `NRC_ASSERT(IntegScaleMatches_A, longint'(integ_d) == clip(integ_reference, longint'(FreqMin),
                                                             longint'(FreqMax)))
  `NRC_ASSERT(PropHeldAtLimit_A, prop_clipped |-> (prop_d == PropMax || prop_d == PropMin))
  `NRC_ASSERT(IntegHeldAtLimit_A, integ_clipped |-> (integ_d == FreqMax || integ_d == FreqMin))
  `NRC_ASSERT(IntegratorAtMax_A,
              (freq_over && !freq_clear_i && !freq_add_valid_i) |-> freq_d == FreqMax)
  `NRC_ASSERT(IntegratorAtMin_A,
              (freq_under && !freq_clear_i && !freq_add_valid_i) |-> freq_d == FreqMin)
  `NRC_COVER(PropSaturates_C, active_i && prop_clipped)
  `NRC_COVER(IntegTermSaturates_C, active_i && integ_clipped)
  `NRC_COVER(IntegratorSaturates_C, freq_over || freq_under)
  `NRC_ASSERT(StepInRange_A, step_q >= StepMin && step_q <= StepMax)
  `NRC_ASSERT(FlywheelInRange_A, flywheel_q >= StepMin && flywheel_q <= StepMax)
  `NRC_ASSERT(FlywheelWithoutTerm_A, (prop_term == '0) |-> (flywheel_d == step_d))
  `NRC_ASSERT(KickDropOnlyWithKick_A, !kick_drop_i || kick_valid_i)
  `NRC_ASSERT(KickApartFromLoad_A, !(kick_valid_i && (freq_clear_i || freq_add_valid_i)))
  `NRC_ASSERT(SplitStepMatchesSum_A, step_d == clamp_step(
              base_only + (kick_drop_i ? prop_plain : prop_term) + freq_high))
  `NRC_ASSERT(SplitFlywheelMatchesSum_A, flywheel_d == clamp_step(base_only + freq_high))
  `NRC_ASSERT(NoTermInEntryHold_A, integ_hold |=> integ_q == '0)
  `NRC_COVER(EntryDropsTerm_C, integ_hold && active_i && (integ_d != '0))
  `NRC_ASSERT(ClearTakesLoad_A, freq_clear_i |-> freq_d == (freq_add_valid_i ? freq_add_i : '0))
  `NRC_ASSUME(LoadWithClear_M, !freq_add_valid_i || freq_clear_i)

endmodule
