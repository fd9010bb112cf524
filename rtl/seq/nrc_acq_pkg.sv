// =============================================================================
// nrc_acq_pkg.sv : types shared by the acquisition units
// =============================================================================

package nrc_acq_pkg;

  import nrc_pkg::*;

  localparam int unsigned EpochWidth = 3;  // search phases in flight
  localparam int unsigned AttemptIdWidth = 3;  // attempts in flight
  localparam int unsigned EventDepth = 16;
  localparam int unsigned EventPorts = 3;  // events of one word
  localparam int unsigned EventCountWidth = $clog2(EventDepth + 1);
  localparam int unsigned EventPushWidth = $clog2(EventPorts + 1);
  localparam int unsigned AttemptEvents = 7;  // start, two finds, suspend, resume, lock, end
  localparam int unsigned PlainEvents = 4;  // start, find, lock, end of an attempt that cannot split
  localparam int unsigned LoadLead = 12;  // slots from a window's last word to its load
  localparam int unsigned GainLead = 7;  // cycles from a word's slot to its loop gain stage
  localparam int unsigned EntrySpacing = 8;  // words between starts or resumes
  localparam int unsigned FlightLimit = 8;  // attempts in flight up to the framer
  localparam int unsigned FlightWords = 128;  // words an attempt counts after its read gate falls
  localparam int unsigned AttemptWordsLog2 = 19;  // longest attempt, 2^19 words
  localparam int unsigned RefineWordWidth = 5;  // words of the refinement windows, K*N/8

  // carried with each word through the delay line
  typedef struct packed {
    logic                      start;
    logic                      resume;
    logic                      cut;      // the attempt reached its length limit
    logic                      fresh;    // the start loads the zone step
    logic                      preset;
    logic [EpochWidth-1:0]     epoch;
    logic [AttemptIdWidth-1:0] attempt;
  } word_tag_t;

  // latched at an attempt start
  typedef struct packed {
    logic [SectorWidth-1:0] sector_bits;
    logic [SectorWidth-1:0] split_bits;
    sync_cfg_t              sync;
    logic [StepWidth-1:0]   zone_step;     // clamped
    logic [StepWidth-1:0]   preset_phase;  // (PHASE_PRESET * step) >> 16
    loop_gain_t             acq_gain;
    loop_gain_t             trk_gain;
  } attempt_t;

  // outcome of a search, in the cycle of its load slot
  typedef struct packed {
    logic                  find;
    logic                  timeout;
    logic                  refine;   // a refinement, in the cycle before its slot
    logic [EpochWidth-1:0] epoch;
    logic [MagWidth-1:0]   mag;
  } outcome_t;

  // fit results for the load slot
  typedef struct packed {
    logic [StepWidth-1:0]        step;
    logic [StepWidth-1:0]        phase;
    logic signed [FreqWidth-1:0] freq;
    logic                        in_tol;
    logic [RefineWordWidth-1:0]  refine_words;   // zero when the load is not refined
    logic signed [KickWidth-1:0] kick;
    logic signed [FreqWidth-1:0] refine_freq;
    logic                        refine_in_tol;  // |H - dF'| within FREQ_TOL << 8
    logic signed [FreqWidth-1:0] held_freq;      // sat_32(H) of the load
  } fit_result_t;

endpackage
