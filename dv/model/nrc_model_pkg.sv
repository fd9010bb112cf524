// =============================================================================
// nrc_model_pkg.sv : bit-exact transaction-level reference model
// =============================================================================

package nrc_model_pkg;

  // ===========================================================================
  // Register map
  // ===========================================================================
  // verilog_format: off
  localparam int unsigned AddrId          = 'h000;
  localparam int unsigned AddrCtrl        = 'h004;
  localparam int unsigned AddrPhasePreset = 'h008;
  localparam int unsigned AddrDcCtrl      = 'h00C;
  localparam int unsigned AddrTarget      = 'h010;
  localparam int unsigned AddrSyncPattern = 'h014;
  localparam int unsigned AddrSyncCtrl    = 'h018;
  localparam int unsigned AddrSyncWin     = 'h01C;
  localparam int unsigned AddrSectorBits  = 'h020;
  localparam int unsigned AddrSplitBits   = 'h024;
  localparam int unsigned AddrAcqBits     = 'h028;
  localparam int unsigned AddrPreTimeout  = 'h02C;
  localparam int unsigned AddrAgcGain     = 'h030;
  localparam int unsigned AddrLockWords   = 'h034;
  localparam int unsigned AddrLockThresh  = 'h038;
  localparam int unsigned AddrPhaseAdj    = 'h03C;
  localparam int unsigned AddrEqTap       = 'h040;
  localparam int unsigned AddrFreqTol     = 'h068;
  localparam int unsigned AddrEqCtrl      = 'h06C;
  localparam int unsigned AddrStatus      = 'h080;
  localparam int unsigned AddrNcoStep     = 'h084;
  localparam int unsigned AddrVgaDc       = 'h088;
  localparam int unsigned AddrFreqInt     = 'h08C;
  localparam int unsigned AddrPackets     = 'h090;
  localparam int unsigned AddrBadPackets  = 'h094;
  localparam int unsigned AddrLoadPhase   = 'h098;
  localparam int unsigned AddrLoadMag     = 'h09C;
  localparam int unsigned AddrIrqStatus   = 'h0A0;
  localparam int unsigned AddrIrqEnable   = 'h0A4;
  localparam int unsigned AddrCauseCount  = 'h0A8;
  localparam int unsigned AddrSvCtrl      = 'h0C0;
  localparam int unsigned AddrSvDrops     = 'h0C4;
  localparam int unsigned AddrSvMark      = 'h0D0;
  localparam int unsigned AddrSvBurst     = 'h0E0;
  localparam int unsigned AddrSvPeriod    = 'h0F0;
  localparam int unsigned AddrSvPhaseK    = 'h0F4;
  localparam int unsigned AddrSvBurstK    = 'h0F8;
  localparam int unsigned AddrZoneStep    = 'h100;
  localparam int unsigned AddrZoneCfg     = 'h104;
  localparam int unsigned AddrZoneTone    = 'h108;
  localparam int unsigned AddrZoneAcq     = 'h10C;
  localparam int unsigned AddrZoneTrk     = 'h110;
  localparam int unsigned AddrZoneThresh  = 'h114;
  localparam int unsigned AddrZoneTarget  = 'h118;
  localparam int unsigned AddrSvWeight    = 'h300;
  localparam int unsigned AddrSvTemplate  = 'h340;
  localparam int unsigned ZoneStride      = 32;

  localparam logic [31:0] IdValue = 32'h4E52_4443;
  // verilog_format: on

  // ===========================================================================
  // Formats and limits
  // ===========================================================================
  // verilog_format: off
  localparam int Zones       = 16;
  localparam int Taps        = 10;
  localparam int Phases      = 32;
  localparam int BlockBits   = 32;
  localparam int WindowBits  = 48;
  localparam int PadBits     = 16;
  localparam int StepFrac    = 22;
  localparam int StepMin     = 'h40_0000;
  localparam int StepMax     = 'h90_0000;
  localparam int WordSpan    = 8 << StepFrac;
  localparam int LoopDelay   = 9;
  localparam int FoundDelay  = 12;
  localparam int DelayMax    = 12;
  localparam int WindowsMax  = 15;
  localparam int RefineMax   = 4;
  localparam int RefineDelay = 13;
  localparam int KickLimit   = 4096;
  localparam int MarkGuard   = 11;
  localparam int AngleBits   = 16;
  localparam int ToneBits    = 24;

  localparam int CauseNone       = 0;
  localparam int CauseNoPreamble = 1;
  localparam int CauseSyncMiss   = 2;
  localparam int CauseReadEarly  = 3;
  localparam int CauseServoEarly = 4;
  localparam int CauseLossOfLock = 5;
  localparam int CauseOverflow   = 6;

  localparam int IrqPacket   = 0;
  localparam int IrqBad      = 1;
  localparam int IrqOverflow = 2;
  localparam int IrqLock     = 3;
  localparam int IrqSvResult = 4;
  localparam int IrqSvDrop   = 5;
  localparam int IrqFlags    = 6;

  localparam int StateIdle    = 0;
  localparam int StatePreset  = 1;
  localparam int StateSearch  = 2;
  localparam int StateLoad    = 3;
  localparam int StateAcquire = 4;
  localparam int StateTrack   = 5;
  localparam int StateWedge   = 6;
  // verilog_format: on

  // ===========================================================================
  // Expected beat
  // ===========================================================================
  typedef struct {
    logic [63:0] data;
    logic [7:0]  keep;
    bit          last;
    bit          sop;
    bit          bad;
    logic [2:0]  cause;
    longint      word[8];
  } nrc_exp_beat_t;

  // ===========================================================================
  // Observables of one word, filled in as the word's sums complete
  // ===========================================================================
  typedef struct {
    longint      word;
    longint      slot;
    longint      first_bit;
    int          count;
    bit          read_gate;
    bit          servo_gate;
    int          state;
    bit          active;
    int unsigned step;
    int unsigned phase;
    int          phase_sum;
    int          gain_sum;
    int          error_sum;
    int          freq;
    int unsigned gain;
    logic [7:0]  vga;
  } nrc_word_obs_t;

  // ===========================================================================
  // One NCO load from the preamble. held tells whether the load kept B and F,
  // skip is 1 when the fit left out the run's first window, freq_add is the
  // measured offset dF relative to the zone step, held_offset is H from B and
  // F before the load, and step_after is clamp(B + (F >>> 8)) from the next
  // slot on. A refinable load sets F = dF with a nonzero REFINE. A refined
  // one also gives the refinement's word and slot, the refit slope, the phase
  // step dpsi and its kick, the refined offset dF', whether the refinement
  // took H back, the F it set, the step of the refinement slot and the step
  // from the slot after it.
  // ===========================================================================
  typedef struct {
    longint      word;
    longint      slot;
    longint      first_bit;
    bit          resume;
    bit          start_held;
    bit          held;
    int          windows;
    int          skip;
    int unsigned magnitude;
    int          sigma;
    int          psi;
    int          required;
    int          rho;
    int          freq_add;
    longint      held_offset;
    int unsigned step;
    int unsigned step_after;
    int unsigned phase;
    bit          refinable;
    bit          refined;
    longint      refine_word;
    longint      refine_slot;
    int          refine_sigma;
    int          refine_dpsi;
    int          refine_kick;
    int          refine_freq_add;
    bit          refine_held;
    int          freq_refined;
    int unsigned refine_step;
    int unsigned refine_step_after;
  } nrc_load_t;

  // ===========================================================================
  // Arithmetic helpers
  // ===========================================================================
  function automatic longint nrc_sat(longint value, int bits);
    longint high = (longint'(1) <<< (bits - 1)) - 1;
    longint low = -(longint'(1) <<< (bits - 1));
    if (value > high) return high;
    if (value < low) return low;
    return value;
  endfunction

  // A negative shift is a left shift.
  function automatic longint nrc_scale(longint value, int shift);
    return (shift >= 0) ? value >>> shift : value <<< -shift;
  endfunction

  function automatic longint nrc_round(longint value, int shift);
    return (value + (longint'(1) <<< (shift - 1))) >>> shift;
  endfunction

  function automatic int nrc_sext(longint unsigned value, int bits);
    longint unsigned field = value & ((longint'(1) << bits) - 1);
    if (field[bits-1]) return int'(longint'(field) - (longint'(1) << bits));
    return int'(field);
  endfunction

  `include "nrc_ref_datapath.svh"
  `include "nrc_ref_adapt.svh"
  `include "nrc_ref_det.svh"
  `include "nrc_ref_acq.svh"
  `include "nrc_ref_servo.svh"
  `include "nrc_model.svh"

endpackage
