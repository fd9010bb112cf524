// =============================================================================
// nrc_cordic.sv : pipelined vectoring CORDIC, magnitude and angle
// =============================================================================

`include "nrc_assert.svh"

module nrc_cordic
  import nrc_pkg::*;
#(
    parameter int unsigned InWidth = 21
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    // vector, formed combinationally by the caller
    input  logic                         valid_i,
    input  logic signed [   InWidth-1:0] x_i,
    input  logic signed [   InWidth-1:0] y_i,
    // angle to subtract, in the cycle before the result
    input  logic        [AngleWidth-1:0] offset_i,
    // result six edges later
    output logic                         valid_o,
    output logic        [   InWidth+1:0] mag_o,
    output logic        [AngleWidth-1:0] angle_o,
    output logic        [AngleWidth-1:0] delta_o
);

  localparam int unsigned Iterations = 16;

  // Two guard bits, and never fewer than 17 bits so that no shift spans the
  // whole operand. Extra bits only repeat the sign and change no result.
  localparam int unsigned Width = (InWidth + 2 > Iterations) ? InWidth + 2 : Iterations + 1;

  // At most three dependent adders a stage. Stage 1 counts the half-turn
  // negation as one of its three.
  localparam int unsigned Stages = 6;
  localparam int unsigned StageEnd[Stages] = '{2, 5, 8, 11, 14, 16};
  localparam int unsigned OffsetIteration = StageEnd[Stages-2];

  localparam logic [AngleWidth-1:0] HalfTurn = 16'h8000;

  // T(i) = floor(2^16 * atan(2^-i) / (2*pi) + 0.5), UQ0.16 cycles
  localparam logic [AngleWidth-1:0] Atan[Iterations] = '{
      16'd8192,
      16'd4836,
      16'd2555,
      16'd1297,
      16'd651,
      16'd326,
      16'd163,
      16'd81,
      16'd41,
      16'd20,
      16'd10,
      16'd5,
      16'd3,
      16'd1,
      16'd1,
      16'd0
  };

  typedef struct packed {
    logic                    valid;
    logic signed [Width-1:0] x;
    logic signed [Width-1:0] y;
    logic [AngleWidth-1:0]   angle;
    logic [AngleWidth-1:0]   delta;
  } vector_t;

  // ===========================================================================
  // Half-turn pre-rotation
  // ===========================================================================
  vector_t first;

  always_comb begin
    first.valid = valid_i;
    first.x     = Width'(x_i);
    first.y     = Width'(y_i);
    first.angle = '0;
    first.delta = '0;
    if (x_i < 0) begin
      first.x     = -Width'(x_i);
      first.y     = -Width'(y_i);
      first.angle = HalfTurn;
    end
  end

  // ===========================================================================
  // Iterations with stage registers
  // ===========================================================================
  vector_t into[Iterations+1];

  assign into[0] = first;

  function automatic bit stage_end(int unsigned iteration);
    for (int stage = 0; stage < Stages; stage++) begin
      if (StageEnd[stage] == iteration) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // The offset enters the angle copy at the start of the last stage, beside
  // the rotations, so it adds nothing to the x and y path.
  for (genvar i = 0; i < Iterations; i++) begin : gen_iteration
    vector_t                  rotated;
    logic    [AngleWidth-1:0] delta;

    assign delta = (i == OffsetIteration) ? into[i].angle - offset_i : into[i].delta;

    always_comb begin
      rotated = into[i];
      if (into[i].y >= 0) begin
        rotated.x     = into[i].x + (into[i].y >>> i);
        rotated.y     = into[i].y - (into[i].x >>> i);
        rotated.angle = into[i].angle + Atan[i];
        rotated.delta = delta + Atan[i];
      end else begin
        rotated.x     = into[i].x - (into[i].y >>> i);
        rotated.y     = into[i].y + (into[i].x >>> i);
        rotated.angle = into[i].angle - Atan[i];
        rotated.delta = delta - Atan[i];
      end
    end

    if (stage_end(i + 1)) begin : gen_register
      vector_t stage_q;

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          stage_q <= '0;
        end else begin
          stage_q <= rotated;
        end
      end

      assign into[i+1] = stage_q;
    end else begin : gen_wire
      assign into[i+1] = rotated;
    end
  end

  assign valid_o = into[Iterations].valid;
  assign mag_o   = (InWidth + 2)'(into[Iterations].x);
  assign angle_o = into[Iterations].angle;
  assign delta_o = into[Iterations].delta;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `NRC_ASSERT_INIT(InputWideEnough_A, InWidth >= 2)
  `NRC_ASSERT(MagnitudeNonNegative_A, !valid_o || (into[Iterations].x >= 0))
  `NRC_ASSERT(MagnitudeFits_A, !valid_o || (into[Iterations].x[Width-1:InWidth+1] == '0))
  `NRC_ASSERT_INIT(LastStageEndsIterations_A, StageEnd[Stages-1] == Iterations)
  // The valid check looks Stages edges back, so it waits until those edges
  // are all out of reset.
`ifndef SYNTHESIS
  logic [Stages-1:0] settled_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      settled_q <= '0;
    end else begin
      settled_q <= {settled_q[Stages-2:0], 1'b1};
    end
  end

  `NRC_ASSERT(ValidAfterStages_A, !settled_q[Stages-1] || (valid_o == $past(valid_i, Stages)))
`endif

endmodule
