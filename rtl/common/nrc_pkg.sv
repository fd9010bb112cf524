// =============================================================================
// nrc_pkg.sv : shared types and widths of Nuoro-RDC
// =============================================================================

package nrc_pkg;

  // ---------------------------------------------------------------------------
  // Widths
  // ---------------------------------------------------------------------------
  localparam int unsigned Lanes = 8;
  localparam int unsigned AdcWidth = 6;
  localparam int unsigned IpWidth = 8;  // S5.2 interpolated sample
  localparam int unsigned EqWidth = 7;  // S6.0 equalized sample
  localparam int unsigned XdWidth = 9;  // S7.2 DC-free sample
  localparam int unsigned DcWidth = 16;  // S5.10 DC estimate
  localparam int unsigned VgaWidth = 8;
  localparam int unsigned StepWidth = 24;  // UQ2.22
  localparam int unsigned StepFrac = 22;
  localparam int unsigned PhaseBits = 5;  // interpolator phase slots
  localparam int unsigned PresetWidth = 16;  // UQ0.16 of a bit
  localparam int unsigned Taps = 10;
  localparam int unsigned TapWidth = 10;  // S3.6
  localparam int unsigned CoefWidth = 10;  // S1.8
  localparam int unsigned TargetCoefWidth = 3;
  localparam int unsigned UnitWidth = 5;
  localparam int unsigned IndexWidth = 32;  // bit index, wraps
  localparam int unsigned SectorWidth = 20;
  localparam int unsigned SyncWidth = 32;
  localparam int unsigned WinWidth = 16;
  localparam int unsigned Zones = 16;
  localparam int unsigned ZoneWidth = 4;
  localparam int unsigned CountWidth = 4;  // 0..8 lanes

  localparam int unsigned FreqWidth = 32;  // S1.30 frequency integrator
  localparam int unsigned AngleWidth = 16;  // UQ0.16 cycles
  localparam int unsigned ToneWidth = 24;  // UQ0.24 cycles per sample
  localparam int unsigned MagWidth = 24;
  localparam int unsigned PhaseDetWidth = 15;  // word sum of phase terms
  localparam int unsigned GainDetWidth = 15;  // word sum of gain terms
  localparam int unsigned LockDetWidth = 11;  // word sum of slicer error magnitudes
  localparam int unsigned WinCountWidth = 4;  // correlation windows, 2..15
  localparam int unsigned DelayWidth = 4;  // delay line words, 0..12
  localparam int unsigned DelayMax = 12;
  localparam int unsigned RefineWidth = 3;  // refinement windows, 0..4
  localparam int unsigned RefineMax = 4;
  localparam int unsigned KickWidth = 21;  // refinement step offset, step LSB
  localparam int unsigned LiveTapWidth = 20;  // S3.16 adapted tap
  localparam int unsigned LiveTapFrac = LiveTapWidth - TapWidth;

  // servo estimator
  localparam int unsigned ServoMarks = 4;
  localparam int unsigned ServoBursts = 4;
  localparam int unsigned ServoWeights = 16;
  localparam int unsigned ServoWeightWidth = 10;  // S9.0 phase weight
  localparam int unsigned ServoTemplateWidth = 8;  // S7.0 burst template
  localparam int unsigned ServoOffsetWidth = 13;  // sample offset in the wedge
  localparam int unsigned ServoMarkLenWidth = 5;  // 0..16 samples
  localparam int unsigned ServoBurstLenWidth = 11;  // 0..1024 samples
  localparam int unsigned ServoPeriodWidth = 5;  // 4..16 samples
  localparam int unsigned ServoScaleWidth = 16;
  localparam int unsigned ServoValueWidth = 16;

  localparam logic [StepWidth-1:0] StepMin = 24'h40_0000;  // 1.0 sample per bit
  localparam logic [StepWidth-1:0] StepMax = 24'h90_0000;  // 2.25 samples per bit

  // ---------------------------------------------------------------------------
  // Samples and words
  // ---------------------------------------------------------------------------
  typedef logic signed [AdcWidth-1:0] adc_sample_t;
  typedef logic signed [IpWidth-1:0] ip_sample_t;
  typedef logic signed [EqWidth-1:0] eq_sample_t;
  typedef logic signed [XdWidth-1:0] xd_sample_t;
  typedef logic signed [TapWidth-1:0] tap_t;
  typedef logic [CountWidth-1:0] lane_count_t;
  typedef logic [IndexWidth-1:0] bit_index_t;

  // loop state stamped on each word by the NCO
  typedef enum logic [1:0] {
    LoopOff     = 2'd0,
    LoopAcquire = 2'd1,
    LoopTrack   = 2'd2,
    LoopRsvd    = 2'd3
  } loop_state_e;

  typedef struct packed {
    logic read_gate;
    logic servo_gate;
    loop_state_e loop;
  } sideband_t;

  // captured ADC word, lane 0 earliest
  typedef struct packed {
    adc_sample_t [Lanes-1:0] sample;
    sideband_t sb;
  } adc_word_t;

  // DC-free copy for servo and preamble correlator
  typedef struct packed {
    xd_sample_t [Lanes-1:0] sample;
    sideband_t sb;
  } xd_word_t;

  // position of one bit inside the sample window of its word
  typedef struct packed {
    logic [2:0]           index;  // sample index m, 0..7
    logic [PhaseBits-1:0] phase;  // phase slot, 0..31
  } lane_pos_t;

  // NCO output for one word; lanes 0..count-1 are valid
  typedef struct packed {
    lane_pos_t [Lanes-1:0] pos;
    lane_count_t count;
    sideband_t sb;
  } nco_word_t;

  // prefix-lane word of interpolated samples
  typedef struct packed {
    ip_sample_t [Lanes-1:0] sample;
    lane_count_t count;
    sideband_t sb;
  } ip_word_t;

  // prefix-lane word of equalized samples
  typedef struct packed {
    eq_sample_t [Lanes-1:0] sample;
    lane_count_t count;
    sideband_t sb;
  } eq_word_t;

  // dense word of eight consecutive bits' samples
  typedef struct packed {eq_sample_t [Lanes-1:0] sample;} dense_word_t;

  // detector output, eight consecutive bits
  typedef struct packed {
    logic [Lanes-1:0]               data;  // postcoded data bits, lane 0 earliest
    eq_sample_t [Lanes-1:0] sample;
  } det_word_t;

  // ---------------------------------------------------------------------------
  // Target and detector
  // ---------------------------------------------------------------------------
  typedef logic signed [TargetCoefWidth-1:0] target_coef_t;

  typedef struct packed {
    target_coef_t [3:0]   coef;  // coef[0] = f0 multiplies the newest bit
    logic [UnitWidth-1:0] unit;
  } target_t;

  typedef enum logic [1:0] {
    PostNone = 2'd0,
    PostD1   = 2'd1,
    PostD2   = 2'd2,
    PostRsvd = 2'd3
  } postcoder_e;

  // ---------------------------------------------------------------------------
  // Sequencer events and packets
  // ---------------------------------------------------------------------------
  typedef enum logic [2:0] {
    CauseNone       = 3'd0,
    CauseNoPreamble = 3'd1,
    CauseSyncMiss   = 3'd2,
    CauseReadEarly  = 3'd3,
    CauseServoEarly = 3'd4,
    CauseLossOfLock = 3'd5,
    CauseOverflow   = 3'd6,
    CauseRsvd       = 3'd7
  } cause_e;

  typedef enum logic [2:0] {
    EvStart   = 3'd0,
    EvEnd     = 3'd1,
    EvSuspend = 3'd2,
    EvResume  = 3'd3,
    EvLock    = 3'd4,
    EvFound   = 3'd5
  } event_kind_e;

  typedef struct packed {
    logic [SyncWidth-1:0] pattern;
    logic [5:0] length;
    logic [5:0] tolerance;
    logic [WinWidth-1:0] win_lo;
    logic [WinWidth-1:0] win_hi;
  } sync_cfg_t;

  // one entry of the in-order queue between acquisition and framer
  typedef struct packed {
    event_kind_e            kind;
    bit_index_t             index;
    cause_e                 cause;        // end: READ_EARLY or SERVO_EARLY kind of end
    logic [SectorWidth-1:0] sector_bits;
    logic [SectorWidth-1:0] split_bits;
    sync_cfg_t              sync;
  } seq_event_t;

  // one data-stream beat
  typedef struct packed {
    logic [63:0] data;
    logic [Lanes-1:0] keep;
    logic last;
    logic sop;
    logic bad;
    cause_e cause;
  } beat_t;

  // ---------------------------------------------------------------------------
  // Loop gains: mantissa times 2^-exponent
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [7:0] mant;
    logic [4:0] exp;
  } gain_t;

  typedef struct packed {
    gain_t prop;
    gain_t integ;
  } loop_gain_t;

  typedef enum logic [2:0] {
    AcqIdle    = 3'd0,
    AcqPreset  = 3'd1,
    AcqSearch  = 3'd2,
    AcqLoad    = 3'd3,
    AcqAcquire = 3'd4,
    AcqTrack   = 3'd5,
    AcqWedge   = 3'd6,
    AcqRsvd    = 3'd7
  } acq_state_e;

  // ---------------------------------------------------------------------------
  // Servo windows, weight bank and results
  // ---------------------------------------------------------------------------
  // a window of length zero is off
  typedef struct packed {
    logic [ServoOffsetWidth-1:0]   start;
    logic [ServoBurstLenWidth-1:0] length;
  } servo_window_t;

  typedef logic signed [ServoWeightWidth-1:0] servo_weight_t;
  typedef logic signed [ServoTemplateWidth-1:0] servo_template_t;

  typedef struct packed {
    servo_weight_t [ServoWeights-1:0]   weight;
    servo_template_t [ServoWeights-1:0] tmpl_i;
    servo_template_t [ServoWeights-1:0] tmpl_q;
    logic [ServoPeriodWidth-1:0]        period;
    logic [ServoScaleWidth-1:0]         phase_k;
    logic [ServoScaleWidth-1:0]         burst_k;
  } servo_bank_t;

  typedef enum logic {
    ServoPhase = 1'b0,
    ServoBurst = 1'b1
  } servo_kind_e;

  // one beat of the servo stream
  typedef struct packed {
    logic [7:0]                 wedge;
    logic [3:0]                 rsvd;
    logic                       dropped;
    servo_kind_e                kind;
    logic [1:0]                 window;
    logic [ServoValueWidth-1:0] value;
  } servo_result_t;

  // ---------------------------------------------------------------------------
  // Configuration from the register file
  // ---------------------------------------------------------------------------
  typedef struct packed {
    // control
    logic [ZoneWidth-1:0] zone;
    logic preset_mode;
    logic preset_on_read;
    logic dc_en;
    logic agc_en;
    logic adapt_en;
    postcoder_e postcoder;
    logic [PresetWidth-1:0] phase_preset;
    logic [3:0] dc_shift;
    // selected zone
    logic [StepWidth-1:0] zone_step;
    logic [VgaWidth-1:0] zone_vga;
    logic zone_win32;
    logic [WinCountWidth-1:0] zone_win_count;
    logic [WinCountWidth-1:0] zone_res_count;
    logic [DelayWidth-1:0] zone_delay;
    logic [RefineWidth-1:0] zone_refine;
    logic [ToneWidth-1:0] zone_tone_inc;
    loop_gain_t zone_acq_gain;
    loop_gain_t zone_trk_gain;
    logic [MagWidth-1:0] zone_pre_thresh;
    logic [MagWidth-1:0] zone_tone_target;
    // high in the cycle after an edge that changed a field of the start hold
    logic zone_change;
    // acquisition, gain loop and lock monitor
    logic [15:0] acq_bits;
    logic [7:0] pre_timeout;
    gain_t agc_gain;
    gain_t tone_gain;
    logic [7:0] lock_words;
    logic [23:0] lock_thresh;
    logic [AngleWidth-1:0] phase_adj;
    logic [15:0] freq_tol;
    // equalizer and target; a tap write pulses its bit of eq_tap_write
    tap_t [Taps-1:0] eq_tap;
    logic [Taps-1:0] eq_tap_write;
    logic [3:0] eq_main_tap;
    logic [3:0] eq_step;
    target_t target;
    // sync and sector
    sync_cfg_t sync;
    logic [SectorWidth-1:0] sector_bits;
    logic [SectorWidth-1:0] split_bits;
    // servo windows and the active weight bank
    logic sv_en;
    servo_window_t [ServoMarks-1:0] sv_mark;
    servo_window_t [ServoBursts-1:0] sv_burst;
    servo_bank_t sv_bank;
  } cfg_t;

  // status back to the register file
  typedef struct packed {
    logic                        attempt;
    logic                        packet;
    logic                        hold;
    logic [StepWidth-1:0]        nco_step;
    logic [VgaWidth-1:0]         vga_code;
    logic signed [DcWidth-1:0]   dc;
    logic                        packet_done;   // pulse: one packet handed to the skid buffer
    logic                        packet_bad;    // pulse with packet_done
    acq_state_e                  acq_state;
    logic                        freq_valid;
    logic signed [FreqWidth-1:0] freq;
    logic [StepWidth-1:0]        load_phase;
    logic [MagWidth-1:0]         load_mag;
    logic                        load_held;     // last load kept the held frequency
    logic                        load_refined;  // last load was refined
    logic [DelayWidth-1:0]       delay;         // delay line words in use
    tap_t [Taps-1:0]             eq_tap;        // live taps
    logic                        servo_rise;    // pulse: servo gate rose in the captured word
    logic                        sv_result;     // pulse: a servo result was queued
    logic                        sv_drop;       // pulse: a servo result was dropped
    logic                        lock_lost;     // pulse: loss of lock declared
    cause_e                      packet_cause;  // cause of the last beat, with packet_done
    logic                        overflow;      // pulse: a beat dropped at the skid buffer
  } status_t;

endpackage
