// =============================================================================
// nrc_det_pkg.sv : detector widths and engine result type
// =============================================================================

package nrc_det_pkg;

  import nrc_pkg::*;

  // ---------------------------------------------------------------------------
  // Trellis, windows and blocks
  // ---------------------------------------------------------------------------
  localparam int unsigned Engines = 6;
  localparam int unsigned EngineWidth = 3;
  localparam int unsigned States = 8;
  localparam int unsigned StateWidth = 3;
  localparam int unsigned Steps = 24;  // radix-4 steps per window
  localparam int unsigned StepCountWidth = 5;
  localparam int unsigned WindowWords = 6;
  localparam int unsigned SlotWidth = 3;
  localparam int unsigned BlockWords = 4;
  localparam int unsigned BlockBits = 32;
  localparam int unsigned HeadWords = 2;  // words shared with the block before
  localparam int unsigned SurvivorBits = 35;  // window bits 13 to 47
  localparam int unsigned Patterns = 8;  // 4-bit patterns, oldest bit clear
  localparam int unsigned Branches = 32;  // transitions of one radix-4 step

  // ---------------------------------------------------------------------------
  // Arithmetic widths
  // ---------------------------------------------------------------------------
  localparam int unsigned ProductWidth = 10;  // f_i * z
  localparam int unsigned PairWidth = 11;  // f_i * z +- f_i+1 * z
  localparam int unsigned CorrWidth = 12;  // z * q
  localparam int unsigned LevelWidth = 6;  // q, magnitude at most 16
  localparam int unsigned SquareWidth = 9;  // q^2
  localparam int unsigned WeightWidth = 13;  // U * q^2, at most 7936
  localparam int unsigned BranchWidth = 15;  // U * q^2 - 2 * z * q
  localparam int unsigned JointWidth = 16;  // two branch metrics
  // A branch metric lies in -2048..9984 for any target register value, so a
  // metric 48 bits from zero fits in 20 bits and is compared with no rescaling.
  localparam int unsigned MetricWidth = 20;

  typedef logic signed [MetricWidth-1:0] metric_t;
  typedef logic signed [JointWidth-1:0] joint_t;
  typedef logic [WeightWidth-1:0] weight_t;
  typedef logic [SurvivorBits-1:0] survivor_t;
  typedef logic [StateWidth-1:0] state_t;

  // final metrics, survivors and block samples of one window
  typedef struct packed {
    metric_t [States-1:0] metric;
    survivor_t [States-1:0] survivor;
    eq_sample_t [BlockBits-1:0] sample;
  } engine_result_t;

endpackage
