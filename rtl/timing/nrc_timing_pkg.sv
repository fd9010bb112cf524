// =============================================================================
// nrc_timing_pkg.sv : widths and types of the timing loop
// =============================================================================

package nrc_timing_pkg;

  import nrc_pkg::*;

  // ---------------------------------------------------------------------------
  // Slicer
  // ---------------------------------------------------------------------------
  localparam int unsigned Levels = 16;  // at most one per pattern
  localparam int unsigned LevelWidth = 6;  // q, |q| <= 16
  localparam int unsigned UnitLevelWidth = UnitWidth + LevelWidth;
  localparam int unsigned ThreshWidth = UnitLevelWidth + 1;
  localparam int unsigned ErrorWidth = UnitLevelWidth + 1;  // z - U*c

  typedef logic signed [LevelWidth-1:0] level_t;
  typedef logic signed [UnitLevelWidth-1:0] unit_level_t;
  typedef logic signed [ThreshWidth-1:0] thresh_t;
  typedef logic signed [ErrorWidth-1:0] slice_error_t;

  // ---------------------------------------------------------------------------
  // Detector terms and word sums
  // ---------------------------------------------------------------------------
  // A lane term is at most 1024 in magnitude for any target register value,
  // because the slicer picks the level nearest to a 7-bit sample, so eight
  // of them fit the 15-bit word sums. The bound takes both bits of a pair
  // from one level table, which holds except in the words after a target
  // write.
  localparam int unsigned LaneSumBits = $clog2(Lanes);
  localparam int unsigned PhaseTermWidth = EqWidth + LevelWidth + 1;
  localparam int unsigned GainTermWidth = LevelWidth + ErrorWidth;
  localparam int unsigned LockTermWidth = ErrorWidth - 1;
  localparam int unsigned PhaseSumWidth = PhaseDetWidth;
  localparam int unsigned GainSumWidth = GainDetWidth;
  localparam int unsigned LockSumWidth = LockTermWidth + LaneSumBits;

  typedef logic signed [PhaseTermWidth-1:0] phase_term_t;
  typedef logic signed [GainTermWidth-1:0] gain_term_t;
  typedef logic [LockTermWidth-1:0] lock_term_t;
  typedef logic signed [PhaseSumWidth-1:0] phase_sum_t;
  typedef logic signed [GainSumWidth-1:0] gain_sum_t;
  typedef logic [LockSumWidth-1:0] lock_sum_t;

  // ---------------------------------------------------------------------------
  // Gains and the gain error
  // ---------------------------------------------------------------------------
  // A loop-gain exponent is signed, and a negative one shifts left. The
  // proportional term saturates to PropWidth bits of the step.
  localparam int unsigned MantWidth = 8;
  localparam int unsigned GainExpWidth = 5;
  localparam int unsigned LeftShiftMax = 1 << (GainExpWidth - 1);
  localparam int unsigned PropWidth = 26;
  localparam int unsigned GainErrWidth = 16;  // S7.8

  typedef logic signed [GainExpWidth-1:0] gain_exp_t;

endpackage
