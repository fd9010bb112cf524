// =============================================================================
// nrc_framer_pkg.sv : framer records, tags and beat helpers
// =============================================================================

package nrc_framer_pkg;

  import nrc_pkg::*;

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam int unsigned Records = nrc_acq_pkg::FlightLimit;  // one per attempt in flight
  localparam int unsigned SlotWidth = $clog2(Records);
  localparam int unsigned PtrWidth = SlotWidth + 1;
  localparam int unsigned OffsetWidth = WinWidth + 1;
  localparam int unsigned DistanceWidth = 8;
  localparam int unsigned LeftWidth = SectorWidth + 1;
  localparam int unsigned ByteWidth = 8;
  localparam int unsigned BeatWidth = Lanes * ByteWidth;
  localparam int unsigned MinMarkLength = 8;

  // A mark must start this many bits after the found index. The load can
  // repeat the bit at the found index, and the equalizer taps reach back
  // across the phase jump for ten more bits, so that stretch can mimic a mark.
  localparam int unsigned MarkGuard = 11;

  // An attempt spans fewer than 2^23 bit indices, so indices are held modulo
  // 2^24 and compared by their difference.
  localparam int unsigned FrameIndexWidth = 24;

  typedef logic [FrameIndexWidth-1:0] frame_index_t;

  // ---------------------------------------------------------------------------
  // Margins in bits between the stream position and the NCO count or an event
  // ---------------------------------------------------------------------------
  localparam int LaneBits = Lanes;
  localparam int EndMargin = 16;
  localparam int LeadMargin = 3 * Lanes + 1;
  localparam int StartMargin = 2 * Lanes + 1;
  localparam int ResumeMargin = Lanes + 1;
  localparam int PassMargin = 3 * Lanes;

  // An end found by the preamble timeout reaches the queue only after the last
  // window has passed the correlator and the CORDIC, well after its index. The
  // NCO must therefore pass a limit by this much more before the framer treats
  // the absence of an event as proof.
  localparam int EventLag = 64;
  localparam int ClearMargin = EndMargin + EventLag;

  // ---------------------------------------------------------------------------
  // Types
  // ---------------------------------------------------------------------------
  typedef enum logic [2:0] {
    FrSearch,
    FrData,
    FrHeld,
    FrWedge,
    FrDone
  } frame_state_e;

  // The end is the attempt's end, or a suspend that ends it. A suspend that
  // may open a wedge bounds the first part only and is kept apart.
  typedef struct packed {
    frame_index_t           start;
    frame_index_t           found;
    logic [SyncWidth-1:0]   pattern;
    logic [5:0]             length;
    logic [5:0]             tolerance;
    logic [OffsetWidth-1:0] data_lo;
    logic [OffsetWidth-1:0] data_hi;
    logic [SectorWidth-1:0] quota;
    logic [SectorWidth-1:0] rest;
    frame_index_t           end_index;
    cause_e                 cause;
    frame_index_t           suspend_index;
    logic                   resumed;
    logic                   markless;
    logic                   cut_short;
  } record_t;

  typedef record_t [Records-1:0] record_array_t;

  // Search settings of the record that owns a word
  typedef struct packed {
    frame_index_t           start;
    logic                   found_known;
    frame_index_t           found;
    logic [SyncWidth-1:0]   pattern;
    logic [5:0]             length;
    logic [5:0]             tolerance;
    logic [OffsetWidth-1:0] data_lo;
    logic [OffsetWidth-1:0] data_hi;
    frame_index_t           bound;
  } search_t;

  // The bound of a word is the split suspend in the first part, else the end
  typedef struct packed {
    logic                   owned;
    logic [PtrWidth-1:0]    ptr;
    logic                   end_known;
    logic                   split;
    logic                   resumed;
    cause_e                 cause;
    logic                   cut_short;
    logic                   ended;
    cause_e                 end_cause;
    logic [SectorWidth-1:0] quota;
  } tag_t;

  // ---------------------------------------------------------------------------
  // Beat helpers
  // ---------------------------------------------------------------------------
  function automatic logic [Lanes-1:0] prefix_keep(logic [4:0] lanes);
    if (lanes >= 5'(Lanes)) begin
      return '1;
    end
    return Lanes'((9'd1 << lanes) - 9'd1);
  endfunction

  function automatic logic [BeatWidth-1:0] keep_lanes(logic [BeatWidth-1:0] data,
                                                      logic [Lanes-1:0] keep);
    logic [BeatWidth-1:0] kept;
    for (int i = 0; i < Lanes; i++) begin
      kept[ByteWidth*i+:ByteWidth] = keep[i] ? data[ByteWidth*i+:ByteWidth] : '0;
    end
    return kept;
  endfunction

  function automatic beat_t empty_end(logic sop, cause_e cause);
    beat_t beat;
    beat       = '0;
    beat.last  = 1'b1;
    beat.sop   = sop;
    beat.bad   = 1'b1;
    beat.cause = cause;
    return beat;
  endfunction

  // A preamble timeout outranks a missed mark
  function automatic cause_e miss_cause(cause_e bound_cause, logic cut_short);
    if (bound_cause == CauseNoPreamble) begin
      return CauseNoPreamble;
    end
    return cut_short ? bound_cause : CauseSyncMiss;
  endfunction

  function automatic cause_e end_cause_of(event_kind_e kind, cause_e cause);
    if (kind == EvSuspend) begin
      return CauseServoEarly;
    end else if ((cause == CauseServoEarly) || (cause == CauseNoPreamble)) begin
      return cause;
    end
    return CauseReadEarly;
  endfunction

endpackage
