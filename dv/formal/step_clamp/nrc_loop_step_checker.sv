// =============================================================================
// nrc_loop_step_checker.sv : loop filter steps against wide clamps
// =============================================================================

`include "nrc_assert.svh"

module nrc_loop_step_checker
  import nrc_pkg::*;
  import nrc_timing_pkg::*;
(
    input logic                        clk_i,
    input logic                        rst_ni,
    input logic        [StepWidth-1:0] base_step_i,
    input logic                        kick_valid_i,
    input logic                        kick_drop_i,
    input logic signed [KickWidth-1:0] kick_i,
    input logic signed [PropWidth-1:0] prop_i,
    input logic        [StepWidth-1:0] step_i,
    input logic        [StepWidth-1:0] flywheel_step_i,
    input logic signed [FreqWidth-1:0] freq_i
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

  // Base step and term of the previous cycle
  logic  held_valid_q;
  wide_t base_q;
  wide_t term_q;
  wide_t freq_high;

  assign freq_high = wide_t'(freq_i >>> 8);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_valid_q <= 1'b0;
      base_q       <= '0;
      term_q       <= '0;
    end else begin
      held_valid_q <= 1'b1;
      base_q       <= wide_t'({8'h00, base_step_i});
      term_q       <= (kick_valid_i && !kick_drop_i) ? wide_t'(kick_i) : wide_t'(prop_i);
    end
  end

  `NRC_ASSERT(LoopStepClamped_A, !held_valid_q || (step_i == clamp_wide(base_q + term_q + freq_high
              )))
  `NRC_ASSERT(FlywheelStepClamped_A, !held_valid_q || (flywheel_step_i == clamp_wide(
              base_q + freq_high)))

endmodule
