// =============================================================================
// nrc_nco.sv : numerically controlled oscillator for bit positions
// =============================================================================

`include "nrc_assert.svh"

module nrc_nco
  import nrc_pkg::*;
(
    input  logic                        clk_i,
    input  logic                        rst_ni,
    // word in flight and its loop state
    input  sideband_t                   sb_i,
    input  loop_state_e                 loop_i,
    // preset mode keeps the step of the last load
    input  logic                        hold_i,
    // load
    input  logic                        load_i,
    input  logic        [StepWidth-1:0] load_phase_i,
    input  logic        [StepWidth-1:0] load_step_i,
    // step of every word without a load, in a read and outside one
    input  logic        [StepWidth-1:0] step_i,
    input  logic        [StepWidth-1:0] flywheel_step_i,
    // positions and status
    output nco_word_t                   nco_o,
    output bit_index_t                  bit_count_o,
    output logic        [StepWidth-1:0] step_o
);

  localparam int unsigned PosWidth = StepWidth + 3;  // UQ5.22
  localparam int unsigned LowCountWidth = 4;

  localparam logic [StepWidth-1:0] StepReset = 24'h80_0000;

  typedef logic [PosWidth-1:0] pos_t;
  typedef pos_t [Lanes:1] multiples_t;

  localparam pos_t WordSpan = pos_t'(Lanes) << StepFrac;

  function automatic multiples_t step_multiples(logic [StepWidth-1:0] step);
    for (int k = 1; k <= Lanes; k++) begin
      step_multiples[k] = pos_t'(step) * pos_t'(k);
    end
  endfunction

  // ===========================================================================
  // Start of the word stream
  // ===========================================================================
  // The NCO holds for the first cycle out of reset, because the capture
  // register still carries its reset value then and bit 0 must come from
  // word 0.
  logic running_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q <= 1'b0;
    end else begin
      running_q <= 1'b1;
    end
  end

  // ===========================================================================
  // Load step
  // ===========================================================================
  // The load step is stable the cycle before the load, so it is clamped and
  // registered a cycle early and the clamp stays out of the phase loop.
  logic [StepWidth-1:0] load_step_clamped;
  logic [StepWidth-1:0] load_step_q;

  always_comb begin
    load_step_clamped = load_step_i;
    if (load_step_i < StepMin) begin
      load_step_clamped = StepMin;
    end else if (load_step_i > StepMax) begin
      load_step_clamped = StepMax;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_step_q <= StepReset;
    end else begin
      load_step_q <= load_step_clamped;
    end
  end

  // ===========================================================================
  // Candidate positions
  // ===========================================================================
  // The loop step can change on every word, so the multiples are formed in
  // the word's own cycle. Each is a constant multiple, which synthesis builds
  // as a carry-save sum with the phase. The load comes late from the
  // acquisition unit, so the positions of a load word are formed beside those
  // of a running word and the load only picks one set.
  logic        [StepWidth-1:0] phase_q;
  logic        [StepWidth-1:0] step_q;

  logic                        load;
  logic                        in_read;
  logic        [StepWidth-1:0] step_run;
  logic        [StepWidth-1:0] step_used;
  multiples_t                  multiples_run;
  multiples_t                  multiples_load;
  pos_t        [      Lanes:0] pos_run;
  pos_t        [      Lanes:0] pos_load;
  pos_t        [      Lanes:0] pos;
  logic        [      Lanes:0] below_run;
  logic        [      Lanes:0] below_load;
  logic        [      Lanes:0] below;
  lane_count_t                 count;

  assign load = running_q && load_i;
  assign in_read = sb_i.read_gate && !sb_i.servo_gate;
  assign step_run = hold_i ? step_q : (in_read ? step_i : flywheel_step_i);
  assign step_used = load ? load_step_q : step_run;
  assign multiples_run = step_multiples(step_run);
  assign multiples_load = step_multiples(load_step_q);

  always_comb begin
    pos_run[0]  = pos_t'(phase_q);
    pos_load[0] = pos_t'(load_phase_i);
    for (int k = 1; k <= Lanes; k++) begin
      pos_run[k]  = pos_t'(phase_q) + multiples_run[k];
      pos_load[k] = pos_t'(load_phase_i) + multiples_load[k];
    end

    for (int k = 0; k <= Lanes; k++) begin
      below_run[k]  = pos_run[k] < WordSpan;
      below_load[k] = pos_load[k] < WordSpan;
    end
  end

  assign pos   = load ? pos_load : pos_run;
  assign below = load ? below_load : below_run;

  // bits in this word
  always_comb begin
    count = lane_count_t'(Lanes + 1);
    for (int k = Lanes; k >= 0; k--) begin
      if (!below[k]) begin
        count = lane_count_t'(k);
      end
    end
  end

  // ===========================================================================
  // Phase recurrence
  // ===========================================================================
  logic [StepWidth-1:0] phase_d;

  // one-hot select of the first position at or past the word end
  always_comb begin
    phase_d = '0;
    for (int k = 1; k <= Lanes; k++) begin
      phase_d |= {StepWidth{below[k-1] && !below[k]}} & StepWidth'(pos[k] - WordSpan);
    end
  end

  // step_q keeps the step of the last word, which bounds the phase it left
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q <= '0;
      step_q  <= StepReset;
    end else if (running_q) begin
      phase_q <= phase_d;
      step_q  <= step_used;
    end
  end

  assign step_o = step_q;

  // ===========================================================================
  // Bit count
  // ===========================================================================
  // The count arrives late from the phase adders. Only the low nibble adds it,
  // and its carry picks between the upper part and a registered copy of the
  // upper part plus one, because synthesis otherwise moves the increment
  // behind the select. The copy steps in the word after the carry, from a
  // registered carry, so the increment never waits for the count. A word
  // adds at most eight to the nibble, so no carry follows a carry at once.
  bit_index_t                              bit_count_q;
  logic       [IndexWidth-1:LowCountWidth] high_plus_q;
  logic       [           LowCountWidth:0] low_sum;
  logic                                    carry;
  logic                                    carry_q;
  logic       [IndexWidth-1:LowCountWidth] high_next;
  bit_index_t                              bit_count_d;

  assign low_sum = {1'b0, bit_count_q[LowCountWidth-1:0]} + (LowCountWidth + 1)'(count);
  assign carry = low_sum[LowCountWidth];
  assign high_next = carry ? high_plus_q : bit_count_q[IndexWidth-1:LowCountWidth];
  assign bit_count_d = {high_next, low_sum[LowCountWidth-1:0]};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bit_count_q <= '0;
      high_plus_q <= (IndexWidth - LowCountWidth)'(1);
      carry_q     <= 1'b0;
    end else begin
      carry_q <= running_q && carry;
      if (running_q) begin
        bit_count_q <= bit_count_d;
      end
      if (carry_q) begin
        high_plus_q <= high_plus_q + 1'b1;
      end
    end
  end

  assign bit_count_o = bit_count_q;

  // ===========================================================================
  // Lane positions
  // ===========================================================================
  nco_word_t nco_d;
  nco_word_t nco_q;

  always_comb begin
    nco_d = '0;
    if (running_q) begin
      for (int k = 0; k < Lanes; k++) begin
        if (below[k]) begin
          nco_d.pos[k].index = pos[k][StepFrac+:3];
          nco_d.pos[k].phase = pos[k][StepFrac-1-:PhaseBits];
        end
      end
      nco_d.count   = count;
      nco_d.sb      = sb_i;
      nco_d.sb.loop = loop_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      nco_q <= '0;
    end else begin
      nco_q <= nco_d;
    end
  end

  assign nco_o = nco_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `NRC_ASSERT(PhaseBelowStep_A, phase_q < step_q)
  `NRC_ASSERT(StepInRange_A, step_q >= StepMin && step_q <= StepMax)
  `NRC_ASSERT(CountAtMostLanes_A, count <= lane_count_t'(Lanes))
  `NRC_ASSERT(OutputCountAtMostLanes_A, nco_q.count <= lane_count_t'(Lanes))
  `NRC_ASSUME(LoadStepSettled_M, load |-> load_step_i == $past(load_step_i))
  `NRC_ASSUME(LoadPhaseBelowStep_M, load |-> load_phase_i < load_step_q)
  `NRC_ASSUME(LoopStepInRange_M, !running_q || hold_i || (step_i >= StepMin && step_i <= StepMax))
  `NRC_ASSUME(FlywheelStepInRange_M,
              !running_q || (flywheel_step_i >= StepMin && flywheel_step_i <= StepMax))
  `NRC_ASSUME(LoopStateKnown_M, loop_i != LoopRsvd)
  `NRC_ASSERT(HighPlusOne_A,
              carry_q || (high_plus_q == bit_count_q[IndexWidth-1:LowCountWidth] + 1'b1))
  `NRC_ASSERT(HighPlusAfterCarry_A,
              !carry_q || (high_plus_q == bit_count_q[IndexWidth-1:LowCountWidth]))
  `NRC_ASSERT(NoCarryAfterCarry_A, !(carry_q && running_q && carry))
  `NRC_ASSERT(HeldStepKept_A, (running_q && hold_i && !load) |=> $stable(step_q))
  `NRC_COVER(LoadTaken_C, load)
  `NRC_COVER(FullWord_C, running_q && count == lane_count_t'(Lanes))

endmodule
