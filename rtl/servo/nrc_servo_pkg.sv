// =============================================================================
// nrc_servo_pkg.sv : servo estimator widths and pipeline types
// =============================================================================

package nrc_servo_pkg;

  import nrc_pkg::*;

  // ---------------------------------------------------------------------------
  // Windows and lane sets
  // ---------------------------------------------------------------------------
  localparam int unsigned Windows = ServoMarks + ServoBursts;
  localparam int unsigned LaneSets = 2;
  localparam int unsigned LaneIdWidth = $clog2(Lanes);
  localparam int unsigned WedgeWidth = 8;
  localparam int unsigned StartWordWidth = ServoOffsetWidth - LaneIdWidth;
  localparam int unsigned LastSampleWidth = ServoOffsetWidth + 1;
  localparam int unsigned WordOffsetWidth = LastSampleWidth - LaneIdWidth;
  localparam int unsigned MarkMaxLength = ServoWeights;
  localparam int unsigned PeriodMin = 4;
  localparam int unsigned PeriodMax = ServoWeights;

  // Template index of lane 0 lies in -7..P-1, and a lane's below P + 7
  localparam int unsigned BaseWidth = 6;
  localparam int unsigned TemplateIndexWidth = $clog2(ServoWeights);

  // ---------------------------------------------------------------------------
  // Arithmetic widths
  // ---------------------------------------------------------------------------
  localparam int unsigned ProductAWidth = XdWidth + ServoWeightWidth;  // xd * v or xd * TI
  localparam int unsigned ProductBWidth = XdWidth + ServoTemplateWidth;  // xd * TQ
  localparam int unsigned WordSumAWidth = ProductAWidth + LaneIdWidth;
  localparam int unsigned WordSumBWidth = ProductBWidth + LaneIdWidth;
  // 2047 samples of |xd * T| <= 2^15, or 16 samples of |xd * v| <= 2^17
  localparam int unsigned AccWidth = 27;
  localparam int unsigned CordicInWidth = 24;
  localparam int unsigned CordicShift = 4;
  localparam int unsigned MagOutWidth = CordicInWidth + 2;
  localparam int unsigned PhaseOperandWidth = 24;  // -f, |f| <= 2^21
  localparam int unsigned OperandWidth = MagOutWidth + 1;
  localparam int unsigned ScaleHalfWidth = ServoScaleWidth / 2;
  localparam int unsigned HalfProductWidth = OperandWidth + ScaleHalfWidth + 1;
  localparam int unsigned ScaledWidth = HalfProductWidth + ScaleHalfWidth;
  localparam int unsigned PhaseShift = 16;
  localparam int unsigned BurstShift = 16;

  typedef logic [Lanes-1:0] lane_mask_t;
  typedef logic signed [BaseWidth-1:0] template_base_t;
  typedef logic [WedgeWidth-1:0] wedge_t;

  // value in 0..3P-1 reduced modulo P
  function automatic template_base_t wrap(template_base_t value,
                                          logic [ServoPeriodWidth-1:0] modulus);
    logic signed [BaseWidth:0] once;
    logic signed [BaseWidth:0] twice;
    once  = (BaseWidth + 1)'(value) - (BaseWidth + 1)'(modulus);
    twice = once - (BaseWidth + 1)'(modulus);
    if (twice >= 0) begin
      return BaseWidth'(twice);
    end else if (once >= 0) begin
      return BaseWidth'(once);
    end
    return value;
  endfunction

  // ---------------------------------------------------------------------------
  // Window plan, latched at the wedge start
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic                       on;
    logic                       lane_set;     // parity of the window's rank by START
    logic [StartWordWidth-1:0]  start_word;
    logic [WordOffsetWidth-1:0] last_word;
    lane_mask_t                 start_lanes;  // lanes at or after START in its word
    lane_mask_t                 last_lanes;   // lanes up to the last sample in its word
    template_base_t             first_base;   // minus the lane of START
  } window_plan_t;

  // ---------------------------------------------------------------------------
  // Per-word control of the MAC
  // ---------------------------------------------------------------------------
  // lanes of one word that belong to one window
  typedef struct packed {
    lane_mask_t                  lanes;
    logic                        start;
    logic                        burst;
    template_base_t              base;
    logic [ServoPeriodWidth-1:0] period;
  } lane_set_t;

  // window whose last sample lies in the word
  typedef struct packed {
    logic        valid;
    logic        lane_set;
    servo_kind_e kind;
    logic [1:0]  window;
    wedge_t      wedge;
  } window_end_t;

  typedef struct packed {
    lane_set_t [LaneSets-1:0] sets;
    window_end_t              last;
  } word_ctl_t;

  // finished window with the scale of its kind
  typedef struct packed {
    window_end_t                info;
    logic [ServoScaleWidth-1:0] scale;
  } end_tag_t;

endpackage
