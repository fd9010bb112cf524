// =============================================================================
// nrc_load_step_checker.sv : load-word step against a wide clamp
// =============================================================================

`include "nrc_assert.svh"

module nrc_load_step_checker
  import nrc_pkg::*;
(
    input logic                        clk_i,
    input logic                        rst_ni,
    input logic        [StepWidth-1:0] base_step_i,
    input logic signed [FreqWidth-1:0] freq_i,
    input logic                        stage_2_i,
    input logic        [StepWidth-1:0] step_i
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

  // S = clamp(B + (F >>> 8)), held over the load as the fit holds it
  logic [StepWidth-1:0] expected_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      expected_q <= StepMin;
    end else if (!stage_2_i) begin
      expected_q <= clamp_wide(wide_t'({8'h00, base_step_i}) + wide_t'(freq_i >>> 8));
    end
  end

  `NRC_ASSERT(LoadStepClamped_A, step_i == expected_q)

endmodule
