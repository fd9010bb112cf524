// =============================================================================
// nrc_step_clamp_filter.sv : loop and flywheel steps against wide clamps
// =============================================================================

module nrc_step_clamp_filter
  import nrc_pkg::*;
  import nrc_timing_pkg::*;
(
    input logic                        clk_i,
    input logic                        rst_ni,
    input logic                        active_i,
    input logic                        track_i,
    input phase_sum_t                  phase_sum_i,
    input loop_gain_t                  acq_gain_i,
    input loop_gain_t                  trk_gain_i,
    input logic        [StepWidth-1:0] base_step_i,
    input logic                        freq_clear_i,
    input logic                        freq_add_valid_i,
    input logic signed [FreqWidth-1:0] freq_add_i,
    input logic                        kick_valid_i,
    input logic signed [KickWidth-1:0] kick_i,
    input logic                        kick_drop_i,
    input logic                        entry_i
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
  // Loop filter
  // ===========================================================================
  logic        [StepWidth-1:0] step;
  logic        [StepWidth-1:0] flywheel_step;
  logic signed [FreqWidth-1:0] freq;

  nrc_loop_filter u_filter (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .active_i        (active_i),
      .track_i         (track_i),
      .phase_sum_i     (phase_sum_i),
      .acq_gain_i      (acq_gain_i),
      .trk_gain_i      (trk_gain_i),
      .base_step_i     (base_step_i),
      .freq_clear_i    (freq_clear_i),
      .freq_add_valid_i(freq_add_valid_i),
      .freq_add_i      (freq_add_i),
      .kick_valid_i    (kick_valid_i),
      .kick_i          (kick_i),
      .kick_drop_i     (kick_drop_i),
      .entry_i         (entry_i),
      .step_o          (step),
      .flywheel_step_o (flywheel_step),
      .freq_o          (freq)
  );

  // ===========================================================================
  // Reference
  // ===========================================================================
  // The base step and the term beside it are held for one cycle and summed
  // at 32 bits with the new integrator, which is the filter's own output.
  // A kick that is not dropped takes the place of the proportional term.
  wide_t term;
  logic  held_valid_q;
  wide_t base_q;
  wide_t term_q;
  wide_t freq_high;

  assign term = (kick_valid_i && !kick_drop_i) ? wide_t'(kick_i) : wide_t'(u_filter.prop_q);
  assign freq_high = wide_t'(freq >>> 8);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_valid_q <= 1'b0;
      base_q       <= '0;
      term_q       <= '0;
    end else begin
      held_valid_q <= 1'b1;
      base_q       <= wide_t'({8'h00, base_step_i});
      term_q       <= term;
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================
  logic first_cycle_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_cycle_q <= 1'b0;
  end

  // Input rules that the filter checks in simulation
  always_comb begin
    if (first_cycle_q) begin
      assume (!rst_ni);
    end
    assume (!freq_add_valid_i || freq_clear_i);
    assume (!kick_drop_i || kick_valid_i);
    assume (!(kick_valid_i && (freq_clear_i || freq_add_valid_i)));
    if (held_valid_q) begin
      assert (step == clamp_wide(base_q + term_q + freq_high));
      assert (flywheel_step == clamp_wide(base_q + freq_high));
    end
  end

endmodule
