// =============================================================================
// nrc_model.svh : whole-block reference model
// =============================================================================

// =============================================================================
// Attempt, shared by the acquisition side and the framer
// =============================================================================
class nrc_model_attempt;

  longint        start           = -1;
  longint        stop            = -1;
  int            stop_cause      = CauseReadEarly;
  longint        suspend         = -1;
  longint        resume          = -1;
  longint        lock            = -1;
  longint        found       [2] = '{-1, -1};
  longint        sector_bits;
  longint        split_bits;
  logic   [31:0] pattern;
  int            length;
  int            tolerance;
  longint        win_lo;
  longint        win_hi;

  // zone fields latched at the start, the step already clamped
  int            zone            = 0;
  int unsigned   zone_changes    = 0;
  int unsigned   zone_step;
  logic   [31:0] zone_cfg;
  int unsigned   tone_inc;
  logic   [31:0] acq_gains;
  logic   [31:0] trk_gains;
  int unsigned   pre_thresh;
  int unsigned   tone_target;

  // A split at or beyond the sector length never opens, so the sector is one part.
  function longint first_part_bits();
    if (split_bits > 0 && split_bits < sector_bits) return split_bits;
    return sector_bits;
  endfunction

  function bit split();
    return split_bits > 0 && split_bits < sector_bits;
  endfunction

  function int part_now();
    return (resume >= 0) ? 1 : 0;
  endfunction

  function logic [7:0] vga();
    return zone_cfg[7:0];
  endfunction

  function int window_size();
    return zone_cfg[8] ? 32 : 16;
  endfunction

  // A window count below two acts as two.
  function int start_windows();
    return (zone_cfg[15:12] < 2) ? 2 : int'(zone_cfg[15:12]);
  endfunction

  function int resume_windows();
    return (zone_cfg[19:16] < 2) ? 2 : int'(zone_cfg[19:16]);
  endfunction

  function int delay();
    return (zone_cfg[27:24] > DelayMax) ? DelayMax : int'(zone_cfg[27:24]);
  endfunction

  // A REFINE above four acts as four.
  function int refine_windows();
    return (zone_cfg[30:28] > RefineMax) ? RefineMax : int'(zone_cfg[30:28]);
  endfunction

  function logic [31:0] gains(int state);
    return (state == StateAcquire) ? acq_gains : trk_gains;
  endfunction

endclass

// =============================================================================
// Event of the acquisition machine, applied in the slot of its word
// =============================================================================
typedef enum int {
  SlotEnd,
  SlotSuspend,
  SlotResume,
  SlotStart,
  SlotLoad,
  SlotTimeout,
  SlotRefine
} nrc_slot_kind_e;

class nrc_slot_event;
  longint           slot;
  nrc_slot_kind_e   kind;
  nrc_model_attempt attempt;
  int               cause;
  bit               preset;
  bit               start_held;
  int               part;
  // load
  longint           word;
  int               windows;
  int               skip;
  int unsigned      magnitude;
  longint           sigma;
  int               psi;
  int               required;
  int               rho;
  longint           freq_measured;
  int               fit_psi     [$];
  longint           fit_first;
  int               fit_size;
  longint           held_offset;
  bit               held_deferred;
  // refinement of the load event above
  nrc_slot_event    refined_load;
  longint           refine_word;
  longint           refine_sigma;
  int               line_psi;
  int               refine_psi;
  int               refine_dpsi;
  longint           refine_kick;
  longint           freq_refined;
endclass

// =============================================================================
// Whole-block model
// =============================================================================
class nrc_model;

  localparam int History = 16;
  localparam int Ring = 32;

  // start rules
  localparam int BeginSpacing = 8;
  localparam int ChangeHold = 3;
  localparam int ResultWords = 9;
  localparam int RecentWords = 128;
  localparam int FlightMax = 8;
  localparam longint AttemptWords = longint'(1) << 19;

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  logic             [31:0] regs[int unsigned];

  // ---------------------------------------------------------------------------
  // Front end, on the captured words
  // ---------------------------------------------------------------------------
  longint                  words;
  int                      samples_captured    [   8];
  int                      dc;
  int                      dc_back             [   2];
  int                      low_run;

  // captured words with their sideband and DC estimate, by word mod Ring
  int                      ring_samples        [Ring] [8];
  bit                      ring_read_gate      [Ring];
  bit                      ring_servo_gate     [Ring];
  int                      ring_dc             [Ring];

  // ---------------------------------------------------------------------------
  // Delay line, and the words of the last three slots
  // ---------------------------------------------------------------------------
  int                      delay_used;
  int                      samples_now         [   8];
  int                      samples_last        [   8];
  int                      samples_older       [   8];
  int                      dc_now;
  int                      dc_last;
  longint                  slot_word_now;
  longint                  slot_word_last;

  // ---------------------------------------------------------------------------
  // NCO, slot t positions and those of slot t - 1 awaiting look-ahead
  // ---------------------------------------------------------------------------
  int unsigned             phase;
  int unsigned             step_word;
  longint                  bits_produced;
  int                      last_count;
  int                      last_index          [   8];
  int                      last_phase          [   8];
  int                      held_count;
  int                      held_index          [   8];
  int                      held_phase          [   8];

  // ---------------------------------------------------------------------------
  // Slot t - 1 as stamped by the NCO
  // ---------------------------------------------------------------------------
  int                      last_state;
  bit                      last_read_gate;
  bit                      last_servo_gate;
  nrc_model_attempt        last_owner;
  int                      held_state;
  bit                      held_read_gate;
  bit                      held_servo_gate;
  nrc_model_attempt        held_owner;

  // ---------------------------------------------------------------------------
  // Equalizer, slicer and detector
  // ---------------------------------------------------------------------------
  nrc_ref_eq               eq;
  nrc_ref_adapt            adapt;
  nrc_ref_slicer           slicer;
  nrc_ref_det              det;
  longint                  det_words           [   $];
  int                      z_previous;
  int                      c_previous;

  // ---------------------------------------------------------------------------
  // Timing and gain loops, per-slot history indexed by slot mod History, and
  // tone updates by captured word mod History
  // ---------------------------------------------------------------------------
  int unsigned             base;
  longint                  freq;
  int unsigned             gain;
  logic             [ 7:0] vga;
  bit                      word_active         [  ];
  longint                  word_phase_sum      [  ];
  longint                  word_gain_sum       [  ];
  longint                  word_prop           [  ];
  longint                  word_integ          [  ];
  bit                      word_tone_hit       [  ];
  longint                  word_tone           [  ];

  // ---------------------------------------------------------------------------
  // Acquisition machine on the captured words
  // ---------------------------------------------------------------------------
  nrc_model_attempt        acq_attempt;
  bit                      acq_wedge;
  bit                      acq_suspended;
  bit                      acq_timed_out;
  bit                      searching;
  int                      search_count;
  bit                      armed;
  longint                  begin_word;
  longint                  change_word;
  longint                  acq_start_word;
  bit                      low_pending;
  longint                  recent_ends         [   $];
  bit                      freq_valid;
  int unsigned             zone_changes;
  longint                  attempts_started;
  bit                      start_held;
  int                      required;
  bit                      gain_load_pending;
  logic             [ 7:0] start_vga;
  longint                  timeout_slot;
  nrc_slot_event           slot_events         [   $];

  // find of the open search, and a wedge after its timeout slot
  nrc_slot_event           find_load;
  longint                  find_word;
  longint                  search_last_word;
  longint                  after_find_words    [   $];
  longint                  after_find_tones    [   $];
  nrc_slot_event           late_load;
  nrc_model_attempt        late_attempt;
  longint                  late_find_word;
  longint                  late_timeout_slot;
  longint                  late_start_word;
  bit                      late_resumed;
  longint                  late_tone_words     [   $];
  longint                  late_tones          [   $];
  longint                  resumed_tone_words  [   $];

  // windows after the find for the load refinement
  int                      refine_wanted;
  bit                      refine_broken;
  int                      refine_history      [   $];

  // correlator
  longint                  search_sample;
  int                      window_size;
  int                      window_fill;
  longint                  window_re;
  longint                  window_im;
  longint                  image_re;
  longint                  image_im;
  int                      windows_done;
  int                      hits;
  int                      psi_history         [   $];
  longint                  magnitude_history   [   $];
  longint                  first_history       [   $];
  int unsigned             magnitude_last;

  // ---------------------------------------------------------------------------
  // Acquisition state of the slots
  // ---------------------------------------------------------------------------
  int                      acq_state;
  nrc_model_attempt        current;
  bit                      current_held;

  // changes that apply after the NCO has used the old values
  bit                      base_pending;
  int unsigned             base_next;
  bit                      freq_set_pending;
  longint                  freq_next;
  longint                  entry_slots     [$];

  // load
  longint                  acquire_slot;
  longint                  acq_end;
  bit                      last_load_held;
  bit                      last_load_refined;
  nrc_slot_event           refine_load;
  longint                  refine_kick_now;
  bit                      refine_now;
  int unsigned             last_load_phase;
  int unsigned             last_load_magnitude;
  nrc_load_t               loads               [   $];

  // loss of lock
  int                      lock_count;
  longint                  lock_sum;
  bit                      lock_done;
  longint                  lock_due;
  nrc_model_attempt        lock_due_owner;
  longint                  lock_events         [   $];

  // ---------------------------------------------------------------------------
  // Framer, decided bits from index bits_base on
  // ---------------------------------------------------------------------------
  localparam int FrameSearch = 0;
  localparam int FrameData = 1;
  localparam int FrameWedge = 2;

  nrc_model_attempt attempts      [$];
  bit               bits_data     [$];
  int               bits_sample   [$];
  longint           bits_word     [$];
  longint           bits_base;
  bit               head_ready;
  int               frame_phase;
  int               frame_part;
  longint           mark_next;
  longint           segment_start;
  longint           segment_bits;
  longint           data_next;
  longint           data_last;
  bit               lane_data     [$];
  int               lane_sample   [$];
  longint           lane_word     [$];
  int               packet_beats;
  int unsigned      packets_total;
  int unsigned      packets_bad;
  int unsigned      cause_count   [8];

  // interrupt flags, and the event counts they have already taken in
  logic [5:0]       irq_status;
  int unsigned      irq_packets_seen;
  int unsigned      irq_bad_seen;
  int               irq_lock_seen;
  longint           irq_queued_seen;
  int unsigned      irq_drops_seen;

  nrc_exp_beat_t    beats         [$];

  nrc_ref_servo     servo;

  // ---------------------------------------------------------------------------
  // Optional traces, per bit and per slot, in order
  // ---------------------------------------------------------------------------
  bit               trace_enable;
  int               trace_y       [$];
  int               trace_z       [$];
  longint           trace_word    [$];
  bit               log_words;
  nrc_word_obs_t    word_log      [$];

  // ===========================================================================
  // Reset
  // ===========================================================================
  function new();
    regs[AddrCtrl]        = 32'h0000_0400;
    regs[AddrPhasePreset] = 32'h0;
    regs[AddrDcCtrl]      = 32'h0000_0008;
    regs[AddrTarget]      = 32'h0010_0701;
    regs[AddrSyncPattern] = 32'h0;
    regs[AddrSyncCtrl]    = 32'h0000_0010;
    regs[AddrSyncWin]     = 32'h0100_0060;
    regs[AddrSectorBits]  = 32'h0000_8000;
    regs[AddrSplitBits]   = 32'h0;
    regs[AddrAcqBits]     = 32'd256;
    regs[AddrPreTimeout]  = 32'd32;
    regs[AddrAgcGain]     = 32'h0;
    regs[AddrLockWords]   = 32'd32;
    regs[AddrLockThresh]  = 32'h00FF_FFFF;
    regs[AddrPhaseAdj]    = 32'h0;
    regs[AddrFreqTol]     = 32'd512;
    regs[AddrEqCtrl]      = 32'h0000_0403;
    regs[AddrIrqEnable]   = 32'h0;
    for (int i = 0; i < Taps; i++) regs[AddrEqTap+4*i] = (i == 3) ? 32'd32 : 32'd0;
    regs[AddrSvCtrl]   = 32'h0;
    regs[AddrSvPeriod] = 32'h0;
    regs[AddrSvPhaseK] = 32'h0;
    regs[AddrSvBurstK] = 32'h0;
    for (int k = 0; k < 4; k++) begin
      regs[AddrSvMark+4*k]  = 32'h0;
      regs[AddrSvBurst+4*k] = 32'h0;
    end
    for (int n = 0; n < 16; n++) begin
      regs[AddrSvWeight+4*n]   = 32'h0;
      regs[AddrSvTemplate+4*n] = 32'h0;
    end
    for (int z = 0; z < Zones; z++) begin
      regs[zone_addr(AddrZoneStep, z)]   = zone_step_reset(z);
      regs[zone_addr(AddrZoneCfg, z)]    = zone_cfg_reset(z);
      regs[zone_addr(AddrZoneTone, z)]   = 32'(16 + z) << 17;
      regs[zone_addr(AddrZoneAcq, z)]    = zone_acq_reset(z);
      regs[zone_addr(AddrZoneTrk, z)]    = zone_trk_reset(z);
      regs[zone_addr(AddrZoneThresh, z)] = 32'h0;
      regs[zone_addr(AddrZoneTarget, z)] = 32'h0;
    end

    words = 0;
    foreach (samples_captured[k]) samples_captured[k] = 0;
    dc = 0;
    dc_back = '{0, 0};
    low_run = 0;
    for (int i = 0; i < Ring; i++) begin
      for (int k = 0; k < 8; k++) ring_samples[i][k] = 0;
      ring_read_gate[i]  = 0;
      ring_servo_gate[i] = 0;
      ring_dc[i]         = 0;
    end

    delay_used = 0;
    foreach (samples_now[k]) begin
      samples_now[k]   = 0;
      samples_last[k]  = 0;
      samples_older[k] = 0;
    end
    dc_now = 0;
    dc_last = 0;
    slot_word_now = -1;
    slot_word_last = -1;

    phase = 0;
    step_word = clamp_step(zone_step_reset(0));
    bits_produced = 0;
    last_count = 0;
    held_count = 0;
    last_state = StateIdle;
    held_state = StateIdle;

    eq = new();
    adapt = new();
    slicer = new();
    det = new();
    z_previous = 0;
    c_previous = 0;
    apply_config();

    base           = step_word;
    freq           = 0;
    gain           = 32'h8000;
    vga            = 8'd128;
    word_active    = new[History];
    word_phase_sum = new[History];
    word_gain_sum  = new[History];
    word_prop      = new[History];
    word_integ     = new[History];
    word_tone_hit  = new[History];
    word_tone      = new[History];
    for (int i = 0; i < History; i++) begin
      word_active[i]    = 0;
      word_phase_sum[i] = 0;
      word_gain_sum[i]  = 0;
      word_prop[i]      = 0;
      word_integ[i]     = 0;
      word_tone_hit[i]  = 0;
      word_tone[i]      = 0;
    end

    acq_wedge = 0;
    acq_suspended = 0;
    acq_timed_out = 0;
    searching = 0;
    search_count = 2;
    armed = 0;
    begin_word = -BeginSpacing;
    change_word = -1;
    acq_start_word = -1;
    low_pending = 0;
    recent_ends.delete();
    freq_valid = 0;
    zone_changes = 0;
    attempts_started = 0;
    start_held = 0;
    required = 0;
    gain_load_pending = 0;
    start_vga = 8'd128;
    timeout_slot = -1;
    find_load = null;
    late_load = null;

    acq_state = StateIdle;
    current_held = 0;
    base_pending = 0;
    freq_set_pending = 0;
    freq_next = 0;
    entry_slots.delete();
    acquire_slot = -1;
    last_load_held = 0;
    last_load_refined = 0;
    refine_load = null;
    refine_kick_now = 0;
    refine_now = 0;
    refine_wanted = 0;
    refine_broken = 0;
    last_load_phase = 0;
    last_load_magnitude = 0;
    lock_due = -1;
    lock_done = 0;
    lock_count = 0;
    lock_sum = 0;

    bits_base = 0;
    head_ready = 0;
    packets_total = 0;
    packets_bad = 0;
    foreach (cause_count[c]) cause_count[c] = 0;
    irq_status = '0;
    irq_packets_seen = 0;
    irq_bad_seen = 0;
    irq_lock_seen = 0;
    irq_queued_seen = 0;
    irq_drops_seen = 0;
    trace_enable = 0;
    log_words = 0;
    servo = new();
  endfunction

  static function logic [31:0] zone_step_reset(int z);
    return 32'((64'd1 << 28) / (16 + z) + 1) >> 1;
  endfunction

  // VGA 128, RES_COUNT 6, WIN_COUNT, DELAY and REFINE from the reset table
  static function logic [31:0] zone_cfg_reset(int z);
    int delay[16] = '{5, 2, 4, 5, 6, 7, 7, 8, 9, 9, 10, 10, 11, 11, 12, 12};
    int windows[16] = '{10, 8, 8, 8, 8, 7, 7, 7, 7, 7, 6, 6, 6, 6, 6, 6};
    int refine[16] = '{4, 4, 4, 4, 3, 3, 3, 2, 2, 2, 2, 2, 2, 1, 1, 1};
    return (32'(refine[z]) << 28) | (32'(delay[z]) << 24) | (32'h6 << 16) |
           (32'(windows[z]) << 12) | 32'h0000_0080;
  endfunction

  static function logic [31:0] zone_acq_reset(int z);
    logic [31:0] gains[16] = '{32'h1D8C1FAA, 32'h1DC61F93, 32'h1DC91F84, 32'h1DC000E0, 32'h1DBA00BF, 32'h1EF600BC, 32'h1EEA009E, 32'h1ED2008E, 32'h1ED201FD, 32'h1E9801F6, 32'h1EA701C8, 32'h1E9701B3, 32'h1FF501AF, 32'h1FF30191, 32'h1FCF0195, 32'h1FE602F4};
    return gains[z];
  endfunction

  static function logic [31:0] zone_trk_reset(int z);
    logic [31:0] gains[16] = '{32'h008C00E3, 32'h00C600C4, 32'h00C900B0, 32'h00C00095, 32'h00BA01FF, 32'h1F920096, 32'h1F8A01FC, 32'h00FA01E3, 32'h00FB01CA, 32'h1F8201C5, 32'h00C701A0, 32'h00B2018F, 32'h00D1018C, 32'h009002E8, 32'h00B202EF, 32'h008902C3};
    return gains[z];
  endfunction

  static function int unsigned zone_addr(int unsigned first, int z);
    return first + ZoneStride * z;
  endfunction

  // loop terms, exponents signed
  static function longint loop_prop(longint phase_sum, logic [31:0] gains);
    longint product = phase_sum * longint'(gains[7:0]);
    return nrc_sat(nrc_scale(product, nrc_sext(gains[12:8], 5)), 26);
  endfunction

  static function longint loop_integ(longint phase_sum, logic [31:0] gains);
    longint product = phase_sum * longint'(gains[23:16]);
    return nrc_sat(nrc_scale(product, nrc_sext(gains[28:24], 5)), 32);
  endfunction

  static function int unsigned clamp_step(longint value);
    if (value < StepMin) return StepMin;
    if (value > StepMax) return StepMax;
    return int'(value);
  endfunction

  static function int slot_of(longint w);
    return int'(w & (History - 1));
  endfunction

  static function int ring_of(longint w);
    return int'(w & (Ring - 1));
  endfunction

  static function int unsigned sat_u16(longint value);
    if (value < 0) return 0;
    if (value > 'hFFFF) return 'hFFFF;
    return int'(value);
  endfunction

  // ===========================================================================
  // Registers
  // ===========================================================================
  // The servo registers and EQ_CTRL are plain storage here. SV_CTRL keeps EN
  // only, because SWAP, ACTIVE and DROP follow the servo estimator.
  static function logic [31:0] write_mask(int unsigned addr);
    if (addr >= AddrZoneStep && addr < AddrZoneStep + ZoneStride * Zones) begin
      case ((addr - AddrZoneStep) % ZoneStride)
        'h00, 'h08, 'h14, 'h18: return 32'h00FF_FFFF;
        'h04:                   return 32'h7F0F_F1FF;
        'h0C, 'h10:             return 32'h1FFF_1FFF;
        default:                return '0;
      endcase
    end
    if (addr >= AddrEqTap && addr < AddrEqTap + 4 * Taps) return 32'h0000_03FF;
    if (addr >= AddrSvMark && addr < AddrSvMark + 16) return 32'h001F_1FFF;
    if (addr >= AddrSvBurst && addr < AddrSvBurst + 16) return 32'h07FF_1FFF;
    if (addr >= AddrSvWeight && addr < AddrSvWeight + 64) return 32'h0000_03FF;
    if (addr >= AddrSvTemplate && addr < AddrSvTemplate + 64) return 32'h00FF_00FF;
    case (addr)
      AddrCtrl:        return 32'h0000_07FF;
      AddrPhasePreset: return 32'h0000_FFFF;
      AddrDcCtrl:      return 32'h0000_000F;
      AddrTarget:      return 32'h001F_7777;
      AddrSyncPattern: return 32'hFFFF_FFFF;
      AddrSyncCtrl:    return 32'h0000_3F3F;
      AddrSyncWin:     return 32'hFFFF_FFFF;
      AddrSectorBits:  return 32'h000F_FFFF;
      AddrSplitBits:   return 32'h000F_FFFF;
      AddrAcqBits:     return 32'h0000_FFFF;
      AddrPreTimeout:  return 32'h0000_00FF;
      AddrAgcGain:     return 32'h1FFF_1FFF;
      AddrLockWords:   return 32'h0000_00FF;
      AddrLockThresh:  return 32'h00FF_FFFF;
      AddrPhaseAdj:    return 32'h0000_FFFF;
      AddrFreqTol:     return 32'h0000_FFFF;
      AddrEqCtrl:      return 32'h0000_0F0F;
      AddrIrqEnable:   return 32'h0000_003F;
      AddrSvCtrl:      return 32'h0000_0001;
      AddrSvPeriod:    return 32'h0000_001F;
      AddrSvPhaseK:    return 32'h0000_FFFF;
      AddrSvBurstK:    return 32'h0000_FFFF;
      default:         return '0;
    endcase
  endfunction

  // A write that changes CTRL.ZONE, PHASE_PRESET, SECTOR_BITS, SPLIT_BITS or
  // a field of the selected zone holds a start for three words. A write of
  // the same value does not.
  function bit holds_start(int unsigned a, logic [31:0] value);
    int unsigned block = zone_addr(AddrZoneStep, int'(regs[AddrCtrl][3:0]));
    if (a == AddrCtrl) return value[3:0] != regs[AddrCtrl][3:0];
    if (a == AddrPhasePreset || a == AddrSectorBits || a == AddrSplitBits) return value != regs[a];
    if (a >= block && a < block + ZoneStride) return value != regs[a];
    return 0;
  endfunction

  function void reg_write(int unsigned addr, logic [31:0] data);
    int unsigned a = addr & 'hFFC;
    logic [31:0] mask = write_mask(a);
    logic [3:0] zone_before = regs[AddrCtrl][3:0];
    if (nrc_ref_servo::owns(a)) servo.reg_write(a, data);
    if (a == AddrIrqStatus) begin
      take_events();
      irq_status &= ~data[IrqFlags-1:0];
      return;
    end
    if (mask == 0) return;
    if (holds_start(a, data & mask)) change_word = words;
    regs[a] = data & mask;
    if (a >= AddrEqTap && a < AddrEqTap + 4 * Taps)
      adapt.write_now(int'((a - AddrEqTap) >> 2), nrc_sext(regs[a], 10));
    if (regs[AddrCtrl][3:0] != zone_before) begin
      freq_valid = 0;
      zone_changes++;
    end
    apply_config();
  endfunction

  // STATUS, NCO_STEP, VGA_DC, FREQ_INT and the packet counters come from the
  // model's own state, which runs ahead of the RTL pipeline. Compare them only
  // once the pipeline has drained.
  function logic [31:0] reg_read(int unsigned addr);
    int unsigned a = addr & 'hFFC;
    if (nrc_ref_servo::owns(a)) return servo.reg_read(a);
    if (a >= AddrEqTap && a < AddrEqTap + 4 * Taps) return 32'(live_tap(int'((a - AddrEqTap) >> 2)));
    if (write_mask(a) != 0) return regs[a];
    if (a >= AddrCauseCount && a < AddrCauseCount + 24) return cause_count[(a-AddrCauseCount)/4+1];
    // verilog_format: off
    case (a)
      AddrId:         return IdValue;
      AddrStatus:     return status_word();
      AddrNcoStep:    return step_word;
      AddrVgaDc:      return {dc[15:0], 8'd0, vga_code()};
      AddrFreqInt:    return 32'(freq);
      AddrPackets:    return packets_total;
      AddrBadPackets: return packets_bad;
      AddrLoadPhase:  return last_load_phase;
      AddrLoadMag:    return last_load_magnitude & 32'h00FF_FFFF;
      AddrIrqStatus:  return 32'(irq_flags());
      default:        return '0;
    endcase
    // verilog_format: on
  endfunction

  // ---------------------------------------------------------------------------
  // Interrupts
  // ---------------------------------------------------------------------------
  // Flags take the events counted since the last look, so a flag read or
  // cleared here sees every event the model has made so far. Compare them
  // once the pipeline has drained, as the counters.
  // A dropped result was never queued, so SV_RESULT counts the results less
  // the drops. Drops are noted from the port after their results, and the
  // count can fall in between, so only a rise sets the flag.
  function void take_events();
    longint queued = longint'(servo.results.size()) - longint'(servo.drops);
    if (packets_total != irq_packets_seen) irq_status[IrqPacket] = 1;
    if (packets_bad != irq_bad_seen) irq_status[IrqBad] = 1;
    if (lock_events.size() != irq_lock_seen) irq_status[IrqLock] = 1;
    if (queued > irq_queued_seen) irq_status[IrqSvResult] = 1;
    if (servo.drops != irq_drops_seen) irq_status[IrqSvDrop] = 1;
    irq_packets_seen = packets_total;
    irq_bad_seen     = packets_bad;
    irq_lock_seen    = lock_events.size();
    irq_queued_seen  = queued;
    irq_drops_seen   = servo.drops;
  endfunction

  function logic [5:0] irq_flags();
    take_events();
    return irq_status;
  endfunction

  function bit irq_line();
    return |(irq_flags() & regs[AddrIrqEnable][IrqFlags-1:0]);
  endfunction

  // A beat dropped at the full output buffer, seen at the port because the
  // model does not hold the buffer. Each packet cut by a drop is counted once.
  function void note_overflow(int unsigned packets);
    if (packets == 0) return;
    irq_status[IrqOverflow] = 1;
    cause_count[CauseOverflow] += packets;
  endfunction

  // HOLD reads zero because the model takes TREADY as always high.
  function logic [31:0] status_word();
    return {
      16'd0,
      4'(delay_used),
      2'd0,
      last_load_refined,
      last_load_held,
      freq_valid,
      3'(acq_state),
      2'd0,
      packet_open(),
      attempt_open()
    };
  endfunction

  function void apply_config();
    int coef[4];
    logic [31:0] target = regs[AddrTarget];
    for (int i = 0; i < 4; i++) coef[i] = nrc_sext(target >> (4 * i), 3);
    det.set_target(coef, int'(target[20:16]));
    det.set_postcoder(int'(regs[AddrCtrl][10:9]));
    slicer.set_target(coef, int'(target[20:16]));
  endfunction

  // ---------------------------------------------------------------------------
  // Fields
  // ---------------------------------------------------------------------------
  // fields of the zone that CTRL.ZONE selects now
  function logic [31:0] zone_field(int unsigned first);
    return regs[zone_addr(first, int'(regs[AddrCtrl][3:0]))];
  endfunction

  function bit preset_mode();
    return regs[AddrCtrl][4];
  endfunction

  function bit agc_enabled();
    return regs[AddrCtrl][7];
  endfunction

  // Every zone field an attempt uses, as it stands when the attempt starts
  function void latch_zone(nrc_model_attempt attempt);
    attempt.zone        = int'(regs[AddrCtrl][3:0]);
    attempt.zone_step   = clamp_step(zone_field(AddrZoneStep) & 32'h00FF_FFFF);
    attempt.zone_cfg    = zone_field(AddrZoneCfg);
    attempt.tone_inc    = zone_field(AddrZoneTone) & 32'h00FF_FFFF;
    attempt.acq_gains   = zone_field(AddrZoneAcq);
    attempt.trk_gains   = zone_field(AddrZoneTrk);
    attempt.pre_thresh  = zone_field(AddrZoneThresh) & 32'h00FF_FFFF;
    attempt.tone_target = zone_field(AddrZoneTarget) & 32'h00FF_FFFF;
  endfunction

  // Taps as they stand after edge w. Updates landing later are not applied
  // here, because the filter of the slots before them must not see them.
  function void taps_at(longint w, output int g[10]);
    adapt.taps_in_use(g);
    if (adapt.history_edge.size() == 0 || adapt.history_edge[0] > w) return;
    foreach (g[i]) g[i] = adapt.tap_after(w, i);
  endfunction

  // Live tap g_i once every update has landed, as a 10-bit field
  function logic [9:0] live_tap(int i);
    adapt.advance_all();
    return 10'(adapt.tap(i));
  endfunction

  function void target_now(output int f[4]);
    for (int i = 0; i < 4; i++) f[i] = nrc_sext(regs[AddrTarget] >> (4 * i), 3);
  endfunction

  // ===========================================================================
  // Observers
  // ===========================================================================
  function longint bit_count();
    return bits_produced;
  endfunction

  function int unsigned nco_phase();
    return phase;
  endfunction

  function int unsigned nco_step();
    return step_word;
  endfunction

  function int dc_estimate();
    return dc;
  endfunction

  function int delay();
    return delay_used;
  endfunction

  // read gate of the word in the latest slot
  function bit slot_read_gate();
    return last_read_gate;
  endfunction

  // value on vga_code_o after the last word's capture edge
  function logic [7:0] vga_code();
    return vga;
  endfunction

  function int freq_int();
    return int'(freq);
  endfunction

  function int unsigned gain_int();
    return gain;
  endfunction

  function int state();
    return acq_state;
  endfunction

  function int word_state();
    return last_state;
  endfunction

  function int unsigned load_phase();
    return last_load_phase;
  endfunction

  function int unsigned load_mag();
    return last_load_magnitude;
  endfunction

  function bit attempt_open();
    return current != null;
  endfunction

  function bit packet_open();
    return head_ready && packet_beats > 0;
  endfunction

  // ===========================================================================
  // One ADC word, and the slot of the same edge
  // ===========================================================================
  function void step(logic [47:0] adc, bit read_gate, bit servo_gate);
    longint w = words;

    servo.step(words, adc, dc, servo_gate);
    capture(w, adc, read_gate, servo_gate);
    update_gain(w);
    acquire(w, read_gate, servo_gate);
    low_run = read_gate ? 0 : low_run + 1;
    run_slot(w);
    words++;
    run_framer();
  endfunction

  // ===========================================================================
  // Front end
  // ===========================================================================
  function void capture(longint w, logic [47:0] adc, bit read_gate, bit servo_gate);
    int r = ring_of(w);

    foreach (samples_captured[k]) samples_captured[k] = nrc_sext(adc >> (6 * k), 6);
    dc_back[1] = dc_back[0];
    dc_back[0] = dc;

    if (read_gate && !servo_gate && regs[AddrCtrl][6]) begin
      int sum = 0;
      int error;
      foreach (samples_captured[k]) sum += samples_captured[k];
      error = (sum <<< 7) - dc;
      dc = int'(nrc_sat(longint'(dc) + (error >>> regs[AddrDcCtrl][3:0]), 16));
    end

    foreach (samples_captured[k]) ring_samples[r][k] = samples_captured[k];
    ring_read_gate[r]  = read_gate;
    ring_servo_gate[r] = servo_gate;
    ring_dc[r]         = dc;
  endfunction

  // ===========================================================================
  // Gain integrator
  // ===========================================================================
  // Decision-directed updates land nine edges after their slot and tone
  // updates twelve after the window's last word. A start reloads A at the
  // edge after the start word. Of the updates landing on one edge only the
  // first of start, tone and decision-directed is kept. Without AGC only the
  // start's load moves A.
  function void update_gain(longint w);
    logic [31:0] agc = regs[AddrAgcGain];
    int          slot = slot_of(w - LoopDelay);
    int          tone = slot_of(w - FoundDelay);

    vga = gain[15:8];
    if (gain_load_pending) begin
      gain = {start_vga, 8'd0};
      gain_load_pending = 0;
      return;
    end
    if (!agc_enabled()) return;
    if (w >= FoundDelay && word_tone_hit[tone]) begin
      gain = sat_u16(longint'(gain) + word_tone[tone]);
      return;
    end
    if (w < LoopDelay) return;

    if (word_active[slot]) begin
      longint term = nrc_sat((word_gain_sum[slot] * longint'(agc[7:0])) >>> agc[12:8], 16);
      gain = sat_u16(longint'(gain) - term);
    end
  endfunction

  // ===========================================================================
  // Acquisition machine on the captured word
  // ===========================================================================
  function void acquire(longint w, bit read_gate, bit servo_gate);
    bit read_held = read_gate;

    word_tone_hit[slot_of(w)] = 0;
    word_tone[slot_of(w)] = 0;

    // attempts in flight, counted from the first low word after each start
    if (!read_gate && low_pending) begin
      recent_ends.push_back(w);
      low_pending = 0;
    end
    while (recent_ends.size() > 0 && recent_ends[0] + RecentWords < w) void'(recent_ends.pop_front());

    // an attempt that reaches its length limit ends as on a read-gate fall
    if (acq_attempt != null && w == acq_start_word + AttemptWords) read_held = 0;

    // gate events of the open attempt. Once a timeout has ended the attempt
    // any gate event closes it, because the machine only waits for the gate
    // to fall. A wedge whose slot comes no later than the timeout's suspends
    // the attempt, and the timeout is dropped.
    if (acq_attempt != null) begin
      if (acq_wedge) begin
        if (!read_held) acq_close(w, CauseReadEarly);
        else if (!servo_gate && w >= acq_start_word + BeginSpacing) acq_resume(w);
      end else if (!read_held || servo_gate) begin
        bit ended = acq_timed_out && w + delay_used > timeout_slot;
        if (read_held && !ended && acq_attempt.split() && !acq_suspended) begin
          if (find_load != null && w + delay_used > search_last_word + FoundDelay) late_wedge();
          acq_suspended = 1;
          acq_wedge = 1;
          acq_timed_out = 0;
          searching = 0;
          void'(schedule(w + delay_used, SlotSuspend, acq_attempt));
        end else begin
          acq_close(w, read_held ? CauseServoEarly : CauseReadEarly);
        end
      end
    end

    // start, or a rise held for a later word
    if (!read_gate) armed = 1;
    else if (!servo_gate && armed && start_allowed(w)) acq_start(w);

    if (searching) correlate(w);
  endfunction

  // A resume after a late wedge holds no start until the find is known.
  function bit start_allowed(longint w);
    longint spacing_from = begin_word;
    if (late_load != null && late_resumed && w <= late_find_word + ResultWords)
      spacing_from = late_start_word;
    if (w < spacing_from + BeginSpacing) return 0;
    if (w < change_word + ChangeHold) return 0;
    return recent_ends.size() < FlightMax;
  endfunction

  // PRE_TIMEOUT of zero is taken as one window.
  function int pre_timeout();
    int timeout = int'(regs[AddrPreTimeout][7:0]);
    return (timeout == 0) ? 1 : timeout;
  endfunction

  function nrc_slot_event schedule(longint slot, nrc_slot_kind_e kind, nrc_model_attempt attempt);
    nrc_slot_event event_item = new();
    event_item.slot = slot;
    event_item.kind = kind;
    event_item.attempt = attempt;
    event_item.cause = CauseNone;
    event_item.part = acq_suspended;
    slot_events.push_back(event_item);
    return event_item;
  endfunction

  function void acq_close(longint w, int cause);
    nrc_slot_event event_item = schedule(w + delay_used, SlotEnd, acq_attempt);
    event_item.cause = cause;
    acq_attempt = null;
    acq_wedge = 0;
    searching = 0;
  endfunction

  // A resume keeps B, F and A, so its load sets the phase only.
  function void acq_resume(longint w);
    nrc_slot_event event_item = schedule(w + delay_used, SlotResume, acq_attempt);
    begin_word = w;
    if (late_load != null && late_attempt == acq_attempt) late_resumed = 1;
    event_item.preset = preset_mode();
    acq_wedge = 0;
    if (!preset_mode()) begin
      begin_search(w, acq_attempt.resume_windows(), 0);
    end
  endfunction

  // The delay line takes the zone's DELAY only after twelve words with the
  // read gate low, so that repeated or skipped words never hold sector bits.
  function void acq_start(longint w);
    logic             [31:0] ctrl = regs[AddrCtrl];
    logic             [31:0] sync = regs[AddrSyncCtrl];
    nrc_model_attempt        attempt = new();
    nrc_slot_event           event_item;
    int                      f                         [ 4];
    int                      g                         [10];

    // The event queue is taken to have room. Attempts that cannot split always
    // find it eight words apart, but for split attempts the word at which the
    // framer frees an entry is not defined, so a quick run of them can be
    // held in the RTL and not here.
    armed = 0;
    if (late_load != null && late_resumed && w < late_find_word + ResultWords) void_late_find();
    late_load = null;
    find_load = null;
    begin_word = w;
    acq_start_word = w;
    low_pending = 1;
    attempt.sector_bits = regs[AddrSectorBits];
    attempt.split_bits = regs[AddrSplitBits];
    attempt.pattern = regs[AddrSyncPattern];
    // LENGTH outside 8 to 32 has no defined behaviour and is clamped.
    attempt.length = int'(sync[5:0]);
    if (attempt.length < 8) attempt.length = 8;
    if (attempt.length > 32) attempt.length = 32;
    attempt.tolerance = int'(sync[13:8]);
    attempt.win_lo = regs[AddrSyncWin][15:0];
    attempt.win_hi = regs[AddrSyncWin][31:16];
    latch_zone(attempt);

    acq_attempt = attempt;
    acq_wedge = 0;
    acq_suspended = 0;
    acq_timed_out = 0;
    searching = 0;
    if (low_run >= DelayMax) delay_used = attempt.delay();

    attempt.zone_changes = zone_changes;
    attempts_started++;
    start_held = freq_valid && !ctrl[5];
    gain_load_pending = !start_held || !ctrl[7];
    start_vga = attempt.vga();
    event_item = schedule(w + delay_used, SlotStart, attempt);
    event_item.preset = ctrl[4];
    event_item.start_held = start_held;
    if (ctrl[4]) return;

    begin_search(w, attempt.start_windows(), attempt.refine_windows());
    target_now(f);
    taps_at(w, g);
    required = nrc_ref_acq::required_phase(f, g, int'(regs[AddrPhaseAdj][15:0]));
  endfunction

  // ===========================================================================
  // Preamble correlator
  // ===========================================================================
  // The search word itself may hold samples from before the preamble. A
  // resume loads the phase alone, so its search keeps no windows for a
  // refinement.
  function void begin_search(longint w, int count, int refine);
    searching = 1;
    find_load = null;
    after_find_words.delete();
    after_find_tones.delete();
    refine_wanted = refine;
    refine_broken = 0;
    refine_history.delete();
    search_count = count;
    search_sample = 8 * (w + 1);
    window_fill = 0;
    window_re = 0;
    window_im = 0;
    image_re = 0;
    image_im = 0;
    windows_done = 0;
    hits = 0;
    psi_history.delete();
    magnitude_history.delete();
    first_history.delete();
  endfunction

  function void correlate(longint w);
    int unsigned tone_inc = acq_attempt.tone_inc;
    longint      y_re;
    longint      y_im;
    longint      magnitude;
    int          psi;
    bit          hit;
    longint      tone = 0;
    int          timeout;

    if (8 * w < search_sample) return;
    if (window_fill == 0) window_size = acq_attempt.window_size();
    for (int k = 0; k < 8; k++) begin
      longint n = 8 * w + k;
      int     xd = 4 * samples_captured[k] - (dc_back[1] >>> 8);
      int     index = int'((((n - search_sample) * tone_inc) >> 16) & 255);
      window_re += xd * nrc_ref_acq::tone(index);
      window_im -= xd * nrc_ref_acq::tone((index - 64) & 255);
      image_re += nrc_ref_acq::tone((2 * index) & 255);
      image_im -= nrc_ref_acq::tone((2 * index - 64) & 255);
    end
    window_fill += 8;
    if (window_fill < window_size) return;

    // window complete
    nrc_ref_acq::remove_image(window_re, window_im, image_re, image_im, window_size, y_re, y_im);
    nrc_ref_acq::cordic(y_re, y_im, magnitude, psi);
    windows_done++;
    hit = magnitude >= acq_attempt.pre_thresh;
    if (hit) begin
      logic [31:0] agc = regs[AddrAgcGain];
      longint target = acq_attempt.tone_target;
      tone = nrc_sat(((target - magnitude) * longint'(agc[23:16])) >>> agc[28:24], 16);
    end
    window_fill = 0;
    window_re   = 0;
    window_im   = 0;
    image_re    = 0;
    image_im    = 0;

    // Windows after a find, up to the last window of the search, are kept
    // aside, because a start that drops the find gives them their tone
    // updates. The first REFINE of them refine the load when each one hits.
    if (find_load != null) begin
      if (hit) begin
        after_find_words.push_back(w);
        after_find_tones.push_back(tone);
      end
      if (!hit) refine_broken = 1;
      if (!refine_broken && refine_history.size() < refine_wanted) begin
        refine_history.push_back(psi);
        if (refine_history.size() == refine_wanted) schedule_refine(w);
      end
      if (windows_done >= pre_timeout()) searching = 0;
      return;
    end

    hits = hit ? hits + 1 : 0;
    psi_history.push_back(psi);
    magnitude_history.push_back(magnitude);
    first_history.push_back(8 * w + 8 - window_size);
    if (psi_history.size() > WindowsMax) begin
      void'(psi_history.pop_front());
      void'(magnitude_history.pop_front());
      void'(first_history.pop_front());
    end
    magnitude_last = int'(magnitude);
    if (hit) begin
      word_tone_hit[slot_of(w)] = 1;
      word_tone[slot_of(w)] = tone;
      if (late_load != null && late_resumed) resumed_tone_words.push_back(w);
    end

    // found, else timed out
    if (hits >= search_count) begin
      schedule_load(w, search_count, tone_inc);
      return;
    end
    timeout = pre_timeout();
    if (windows_done >= timeout) begin
      void'(schedule(w + FoundDelay, SlotTimeout, acq_attempt));
      searching = 0;
      acq_timed_out = 1;
      timeout_slot = w + FoundDelay;
    end
  endfunction

  // The result is applied in slot w + 12, which holds word w + 12 - D_u.
  function void schedule_load(longint w, int count, int unsigned tone_inc);
    int            psi                                                          [$];
    longint        magnitude                                                    [$];
    longint        first;
    longint        load_word = w + FoundDelay - delay_used;
    longint        load_sample = 8 * load_word;
    longint        theta;
    nrc_slot_event event_item = schedule(w + FoundDelay, SlotLoad, acq_attempt);

    for (int m = 0; m < count; m++) begin
      psi.push_back(psi_history[psi_history.size()-count+m]);
      magnitude.push_back(magnitude_history[magnitude_history.size()-count+m]);
    end
    first = first_history[first_history.size()-count];
    event_item.word = load_word;
    event_item.windows = count;
    event_item.skip = nrc_ref_acq::first_left_out(psi, magnitude, windows_done == count);
    event_item.magnitude = magnitude_last;
    nrc_ref_acq::fit(psi, window_size, first, load_sample, event_item.skip, event_item.sigma,
                     event_item.psi);
    theta = ((load_sample - search_sample) * tone_inc) & 'hFF_FFFF;
    event_item.required = required;
    event_item.rho = nrc_ref_acq::bit_offset(required, event_item.psi, int'(theta));
    event_item.freq_measured =
        nrc_ref_acq::freq_add(acq_attempt.zone_step, event_item.sigma, window_size);
    event_item.fit_psi = psi;
    event_item.fit_first = first;
    event_item.fit_size = window_size;
    if (windows_done >= pre_timeout()) searching = 0;
    find_load = event_item;
    find_word = w;
    search_last_word = (search_sample + longint'(pre_timeout()) * window_size) / 8 - 1;
  endfunction

  // Refit over the run and the windows after the find, applied in slot
  // w + 13. Both lines are taken at lane 0 of the word in that slot.
  function void schedule_refine(longint w);
    nrc_slot_event load = find_load;
    nrc_slot_event event_item = schedule(w + RefineDelay, SlotRefine, acq_attempt);
    int            psi                                                             [$];
    longint        sample;
    longint        sigma_line;

    event_item.refined_load = load;
    event_item.refine_word = w + RefineDelay - delay_used;
    sample = 8 * event_item.refine_word;
    psi = load.fit_psi;
    foreach (refine_history[i]) psi.push_back(refine_history[i]);
    nrc_ref_acq::fit(load.fit_psi, load.fit_size, load.fit_first, sample, load.skip, sigma_line,
                     event_item.line_psi);
    nrc_ref_acq::fit(psi, load.fit_size, load.fit_first, sample, load.skip,
                     event_item.refine_sigma, event_item.refine_psi);
    event_item.refine_dpsi = nrc_ref_acq::clamp_dpsi(event_item.refine_psi, event_item.line_psi);
    event_item.refine_kick =
        nrc_ref_acq::phase_kick(acq_attempt.zone_step, event_item.refine_dpsi);
    event_item.freq_refined =
        nrc_ref_acq::freq_add(acq_attempt.zone_step, event_item.refine_sigma, load.fit_size);
  endfunction

  // The search has formed its last window before the wedge, and that
  // window's timeout slot comes before the wedge's, so the wedge holds only
  // because of the find.
  function void late_wedge();
    late_load = find_load;
    late_attempt = acq_attempt;
    late_find_word = find_word;
    late_timeout_slot = search_last_word + FoundDelay;
    late_start_word = acq_start_word;
    late_resumed = 0;
    late_tone_words = after_find_words;
    late_tones = after_find_tones;
    resumed_tone_words.delete();
  endfunction

  // A start before the find is known turns the find into a timeout of the
  // last window, which ends the attempt ahead of its wedge. The windows
  // after the find get their tone updates back, and those of the resumed
  // search are taken out before they land, because the attempt had already
  // ended when that search began.
  function void void_late_find();
    nrc_slot_event kept[$];
    nrc_slot_event timeout_item;
    foreach (slot_events[i]) begin
      if (slot_events[i] == late_load || slot_events[i].refined_load == late_load) continue;
      kept.push_back(slot_events[i]);
    end
    slot_events = kept;
    timeout_item = new();
    timeout_item.slot = late_timeout_slot;
    timeout_item.kind = SlotTimeout;
    timeout_item.attempt = late_attempt;
    timeout_item.cause = CauseNone;
    timeout_item.part = 0;
    slot_events.push_back(timeout_item);
    foreach (late_tone_words[i]) begin
      word_tone_hit[slot_of(late_tone_words[i])] = 1;
      word_tone[slot_of(late_tone_words[i])] = late_tones[i];
    end
    foreach (resumed_tone_words[i]) begin
      word_tone_hit[slot_of(resumed_tone_words[i])] = 0;
      word_tone[slot_of(resumed_tone_words[i])] = 0;
    end
  endfunction

  // ===========================================================================
  // Slot
  // ===========================================================================
  // The delay line hands on word t - D_u in slot t. Words before word 0 are
  // zero with both gates low.
  function void run_slot(longint t);
    longint      v = t - delay_used;
    int          r = ring_of(v);
    bit          read_gate = v >= 0 && ring_read_gate[r];
    bit          servo_gate = v >= 0 && ring_servo_gate[r];
    longint      first = bits_produced;
    int unsigned slot_start_phase;
    bit          preset_load = 0;
    bit          loop_load = 0;

    samples_older = samples_last;
    samples_last  = samples_now;
    foreach (samples_now[k]) samples_now[k] = (v >= 0) ? ring_samples[r][k] : 0;
    dc_last = dc_now;
    dc_now = (v >= 0) ? ring_dc[r] : 0;
    slot_word_last = slot_word_now;
    slot_word_now = v;

    // loss of lock due at this slot
    if (lock_due == t) begin
      lock_due_owner.lock = first;
      lock_events.push_back(first);
      lock_due = -1;
    end

    apply_slot_events(t, first, preset_load, loop_load);
    if (acq_state == StateLoad && t == acquire_slot) acq_state = StateAcquire;
    if (acq_state == StateAcquire && first >= acq_end) acq_state = StateTrack;

    // NCO
    held_count = last_count;
    held_index = last_index;
    held_phase = last_phase;
    held_state = last_state;
    held_read_gate = last_read_gate;
    held_servo_gate = last_servo_gate;
    held_owner = last_owner;

    if (preset_load) begin
      step_word = current.zone_step;
      phase = int'((longint'(regs[AddrPhasePreset][15:0]) * step_word) >> 16);
      last_load_phase = phase;
    end else if (loop_load) begin
      step_word = loads[$].step;
      phase = loads[$].phase;
    end else if (!preset_mode()) begin
      longint value = longint'(base) + (freq >>> 8) + refine_kick_now;
      // the kick takes the place of the proportional term
      if (read_gate && !servo_gate && !refine_now) value += word_prop[slot_of(t-LoopDelay)];
      step_word = clamp_step(value);
    end
    slot_start_phase = phase;
    last_state = acq_state;
    last_read_gate = read_gate;
    last_servo_gate = servo_gate;
    last_owner = current;
    advance_nco();

    // integrator and base step seen by the next slot
    if (!entry_after(t - LoopDelay + 1, t))
      freq = nrc_sat(freq + word_integ[slot_of(t-LoopDelay+1)], 32);
    if (freq_set_pending) freq = freq_next;
    freq_set_pending = 0;
    if (base_pending) base = base_next;
    base_pending = 0;

    // slot t - 1 now has its look-ahead word
    if (t > 0) interpolate_held(t - 1);
    if (log_words) log_word(t, v, first, read_gate, servo_gate, slot_start_phase);
  endfunction

  // A start or resume in slot e drops the integrator terms of the words in
  // slots e - 7 to e - 1, whose updates would land after it.
  function bit entry_after(longint word_slot, longint t);
    foreach (entry_slots[i]) begin
      if (entry_slots[i] > word_slot && entry_slots[i] < t) return 1;
    end
    return 0;
  endfunction

  // Gate events of a slot go first, then a start, then a preamble result. An
  // event of an attempt that has already ended is void, and so is a result
  // for a part that a wedge has suspended, even once the next part runs.
  function void apply_slot_events(longint t, longint first, output bit preset_load,
                                  output bit loop_load);
    nrc_slot_event due [$];
    nrc_slot_event kept[$];

    preset_load = 0;
    loop_load   = 0;
    while (entry_slots.size() > 0 && entry_slots[0] < t - LoopDelay) void'(entry_slots.pop_front());
    foreach (slot_events[i]) begin
      if (slot_events[i].slot <= t) due.push_back(slot_events[i]);
      else kept.push_back(slot_events[i]);
    end
    slot_events = kept;

    foreach (due[i]) begin
      nrc_slot_event e = due[i];
      if (e.kind > SlotResume || e.attempt != current) continue;
      case (e.kind)
        SlotEnd: end_attempt(first, e.cause);
        SlotSuspend: begin
          current.suspend = first;
          acq_state = StateWedge;
          acquire_slot = -1;
        end
        default: begin
          current.resume = first;
          entry_slots.push_back(t);
          if (e.preset) begin
            current.found[1] = first;
            acq_state = StatePreset;
          end else begin
            acq_state = StateSearch;
          end
        end
      endcase
    end
    foreach (due[i]) begin
      if (due[i].kind != SlotStart) continue;
      entry_slots.push_back(t);
      preset_load = start_attempt(due[i], first);
    end
    foreach (due[i]) begin
      nrc_slot_event e = due[i];
      if (e.kind == SlotRefine) continue;
      if (e.kind < SlotLoad || e.attempt != current || acq_state != StateSearch) continue;
      if (e.part != current.part_now()) continue;
      if (e.kind == SlotTimeout) begin
        end_attempt(first, CauseNoPreamble);
      end else begin
        do_load(e, t, first);
        loop_load = 1;
      end
    end

    // A refinement holds only while its own load still runs the attempt.
    refine_kick_now = 0;
    refine_now = 0;
    foreach (due[i]) begin
      nrc_slot_event e = due[i];
      if (e.kind != SlotRefine || e.attempt != current || acq_state != StateLoad) continue;
      if (refine_load == null || e.refined_load != refine_load) continue;
      do_refine(e, t);
    end
  endfunction

  // The slot runs at clamp(B + (F >>> 8) + kick), and the new F applies from
  // the next slot. After a held start the refinement takes H back when dF'
  // lies within FREQ_TOL of it.
  function void do_refine(nrc_slot_event e, longint t);
    nrc_slot_event load = e.refined_load;
    longint        step_now = longint'(base) + (freq >>> 8) + e.refine_kick;
    longint        tolerance = longint'(regs[AddrFreqTol][15:0]) <<< 8;
    longint        distance = load.held_offset - e.freq_refined;
    bit            take_held;

    if (distance < 0) distance = -distance;
    take_held = load.held_deferred && distance <= tolerance;
    refine_kick_now = e.refine_kick;
    refine_now = 1;
    freq_set_pending = 1;
    freq_next = nrc_sat(take_held ? load.held_offset : e.freq_refined, 32);
    last_load_refined = 1;
    if (take_held) last_load_held = 1;
    refine_load = null;
    loads[$].refined = 1;
    loads[$].refine_held = take_held;
    loads[$].refine_freq_add = int'(e.freq_refined);
    loads[$].refine_word = e.refine_word;
    loads[$].refine_slot = t;
    loads[$].refine_sigma = int'(e.refine_sigma);
    loads[$].refine_dpsi = e.refine_dpsi;
    loads[$].refine_kick = int'(e.refine_kick);
    loads[$].freq_refined = int'(freq_next);
    loads[$].refine_step = clamp_step(step_now);
    loads[$].refine_step_after = clamp_step(longint'(base) + (freq_next >>> 8));
  endfunction

  function void end_attempt(longint index, int cause);
    current.stop = index;
    current.stop_cause = cause;
    current = null;
    acq_state = StateIdle;
    acquire_slot = -1;
  endfunction

  // Returns 1 when the start loads the NCO in preset mode.
  function bit start_attempt(nrc_slot_event e, longint first);
    nrc_model_attempt attempt = e.attempt;

    attempt.start = first;
    attempts.push_back(attempt);
    current = attempt;
    current_held = e.start_held;
    lock_count = 0;
    lock_sum = 0;
    lock_done = 0;
    acquire_slot = -1;
    refine_load = null;

    // A start without the flag, or with PRESET_ON_READ, loads the zone step
    // in either mode. The NCO of a preset start keeps its own loaded step.
    if (!e.start_held) begin
      base_next = attempt.zone_step;
      base_pending = 1;
      freq_set_pending = 1;
      freq_next = 0;
    end

    if (e.preset) begin
      attempt.found[0] = first;
      acq_state = StatePreset;
      return 1;
    end

    acq_state = StateSearch;
    return 0;
  endfunction

  // The load slot runs at S from B and F as they stand, and the load's B and
  // F apply from the next slot. The load slot and the next one stay in Load,
  // because their phase terms straddle the phase jump.
  function void do_load(nrc_slot_event e, longint t, longint first);
    nrc_load_t   load;
    int unsigned zone = current.zone_step;
    longint      held_offset = ((longint'(base) - longint'(zone)) <<< 8) + freq;
    longint      distance = held_offset - e.freq_measured;
    longint      tolerance = longint'(regs[AddrFreqTol][15:0]) <<< 8;

    load.word = e.word;
    load.slot = t;
    load.first_bit = first;
    load.resume = current.resume >= 0;
    load.start_held = current_held;
    load.windows = e.windows;
    load.skip = e.skip;
    load.magnitude = e.magnitude;
    load.sigma = int'(e.sigma);
    load.psi = e.psi;
    load.required = e.required;
    load.rho = e.rho;
    load.freq_add = int'(e.freq_measured);
    load.held_offset = held_offset;
    load.step = clamp_step(longint'(base) + (freq >>> 8));
    load.phase = int'((longint'(e.rho) * load.step) >> 16);

    // With a nonzero REFINE a held start loads the measurement, and the
    // refinement makes the comparison with dF'.
    if (distance < 0) distance = -distance;
    if (load.resume) load.held = 1;
    else if (!current_held || current.refine_windows() > 0) load.held = 0;
    else load.held = distance <= tolerance;
    e.held_offset = held_offset;
    e.held_deferred = !load.resume && current_held && current.refine_windows() > 0;
    load.step_after = load.step;
    load.refinable = !load.held && current.refine_windows() > 0;
    load.refined = 0;
    load.refine_word = -1;
    load.refine_slot = -1;
    load.refine_sigma = 0;
    load.refine_dpsi = 0;
    load.refine_kick = 0;
    load.refine_freq_add = 0;
    load.refine_held = 0;
    load.freq_refined = 0;
    load.refine_step = 0;
    load.refine_step_after = 0;

    if (!load.held) begin
      base_next = zone;
      base_pending = 1;
      freq_set_pending = 1;
      freq_next = nrc_sat(e.freq_measured, 32);
      load.step_after = clamp_step(longint'(zone) + (freq_next >>> 8));
    end
    loads.push_back(load);
    current.found[current.part_now()] = first;
    acq_state = StateLoad;
    last_load_held = load.held;
    last_load_refined = 0;
    last_load_phase = load.phase;
    last_load_magnitude = load.magnitude;
    acq_end = first + regs[AddrAcqBits][15:0];
    acquire_slot = t + 2;

    // Slot t is w_e + 12, and a refinable load keeps every slot up to
    // w_e + K·N/8 + 14 in Load, refined or not.
    refine_load = load.refinable ? e : null;
    if (load.refinable)
      acquire_slot = t + current.refine_windows() * current.window_size() / 8 + 3;
  endfunction

  // ===========================================================================
  // NCO and datapath
  // ===========================================================================
  function void advance_nco();
    longint position = phase;
    last_count = 0;
    while (position < WordSpan) begin
      last_index[last_count] = int'(position >> StepFrac);
      last_phase[last_count] = int'((position >> (StepFrac - 5)) & 31);
      last_count++;
      position += step_word;
    end
    phase = int'(position - WordSpan);
    bits_produced += last_count;
  endfunction

  function void interpolate_held(longint t);
    int            window            [24];
    longint        phase_sum = 0;
    longint        gain_sum = 0;
    longint        error_sum = 0;
    bit            active;
    int            slot = slot_of(t);
    logic   [31:0] gains;

    for (int k = 0; k < 8; k++) begin
      window[k] = samples_older[k];
      window[8+k] = samples_last[k];
      window[16+k] = samples_now[k];
    end

    adapt_begin(t);
    for (int lane = 0; lane < held_count; lane++) begin
      int y = nrc_ref_interp::y(window, held_index[lane], held_phase[lane], dc_last);
      int z = eq.push(y);
      int c = slicer.decide(z);
      int ideal = slicer.unit * c;
      adapt.add_bit(z - ideal, eq.history);
      det.push(z);
      det_words.push_back(slot_word_last);
      phase_sum += z * c_previous - z_previous * c;
      gain_sum += c * (z - ideal);
      error_sum += (z > ideal) ? z - ideal : ideal - z;
      z_previous = z;
      c_previous = c;
      if (trace_enable) begin
        trace_y.push_back(y);
        trace_z.push_back(z);
        trace_word.push_back(slot_word_last);
      end
    end

    // loop terms of the slot
    active = held_read_gate && !held_servo_gate
        && (held_state == StateAcquire || held_state == StateTrack);
    gains = active ? held_owner.gains(held_state) : '0;
    word_active[slot] = active;
    adapt_end(t, active && held_state == StateTrack);
    word_phase_sum[slot] = active ? phase_sum : 0;
    word_gain_sum[slot] = active ? gain_sum : 0;
    word_prop[slot] = active ? loop_prop(phase_sum, gains) : 0;
    word_integ[slot] = active ? loop_integ(phase_sum, gains) : 0;

    // loss-of-lock groups
    if (active && held_state == StateTrack && !lock_done && regs[AddrLockWords][7:0] != 0) begin
      lock_sum += error_sum;
      lock_count++;
      if (lock_count == int'(regs[AddrLockWords][7:0])) begin
        if (lock_sum > longint'(regs[AddrLockThresh][23:0])) begin
          lock_done = 1;
          lock_due = t + LoopDelay;
          lock_due_owner = held_owner;
        end
        lock_count = 0;
        lock_sum   = 0;
      end
    end

    if (log_words && word_log.size() > 0) begin
      word_log[$].active = active;
      word_log[$].phase_sum = int'(phase_sum);
      word_log[$].gain_sum = int'(gain_sum);
      word_log[$].error_sum = int'(error_sum);
    end

    forever begin
      bit d;
      int z;
      if (!det.pop(d, z)) break;
      bits_data.push_back(d);
      bits_sample.push_back(z);
      bits_word.push_back(det_words.pop_front());
    end
  endfunction

  // ===========================================================================
  // Equalizer adaptation around one slot
  // ===========================================================================
  function void adapt_begin(longint t);
    int g[Taps];
    adapt.advance_to(t + nrc_ref_adapt::UseEdge);
    adapt.taps_in_use(g);
    eq.set_taps(g);
  endfunction

  function void adapt_end(longint t, bit tracking);
    logic [31:0] control = regs[AddrEqCtrl];

    adapt.close_word(t, tracking && regs[AddrCtrl][8], int'(control[3:0]), int'(control[11:8]));
  endfunction

  function void log_word(longint t, longint v, longint first, bit read_gate, bit servo_gate,
                         int unsigned start_phase);
    nrc_word_obs_t entry;
    entry.word = v;
    entry.slot = t;
    entry.first_bit = first;
    entry.count = last_count;
    entry.read_gate = read_gate;
    entry.servo_gate = servo_gate;
    entry.state = last_state;
    entry.active = 0;
    entry.step = step_word;
    entry.phase = start_phase;
    entry.phase_sum = 0;
    entry.gain_sum = 0;
    entry.error_sum = 0;
    entry.freq = int'(freq);
    entry.gain = gain;
    entry.vga = vga_code();
    word_log.push_back(entry);
  endfunction

  // ===========================================================================
  // Framer
  // ===========================================================================
  function longint decided_end();
    return bits_base + bits_data.size();
  endfunction

  function void drop_before(longint index);
    while (bits_base < index && bits_data.size() > 0) begin
      void'(bits_data.pop_front());
      void'(bits_sample.pop_front());
      void'(bits_word.pop_front());
      bits_base++;
    end
  endfunction

  function bit mark_at(longint index, nrc_model_attempt attempt);
    int distance = 0;
    for (int i = 0; i < attempt.length; i++) begin
      distance += bits_data[index-bits_base+i] != attempt.pattern[attempt.length-1-i];
    end
    return distance <= attempt.tolerance;
  endfunction

  // End of a part: the suspend for the first part, else the attempt end. An
  // index not yet known is at or after the current NCO count.
  function bit part_cut(nrc_model_attempt attempt, int part, output longint index,
                        output int cause);
    if (part == 0 && attempt.suspend >= 0) begin
      index = attempt.suspend;
      cause = CauseServoEarly;
      return 1;
    end
    index = (attempt.stop >= 0) ? attempt.stop : bits_produced;
    cause = attempt.stop_cause;
    return attempt.stop >= 0;
  endfunction

  // Lanes outside TKEEP carry zero data and word index -1, and a scoreboard
  // must mask them because the RTL value there is free.
  function void emit(bit last, bit bad, int cause);
    nrc_exp_beat_t beat;
    beat.data = '0;
    beat.keep = '0;
    for (int i = 0; i < 8; i++) beat.word[i] = -1;
    foreach (lane_data[i]) begin
      beat.data[8*i+:8] = {lane_data[i], 7'(lane_sample[i])};
      beat.keep[i] = 1;
      beat.word[i] = lane_word[i];
    end
    lane_data.delete();
    lane_sample.delete();
    lane_word.delete();
    beat.sop   = packet_beats == 0;
    beat.last  = last;
    beat.bad   = bad;
    beat.cause = bad ? 3'(cause) : 3'(CauseNone);
    beats.push_back(beat);
    packet_beats++;
    if (last) begin
      packets_total++;
      if (bad) packets_bad++;
      if (bad) cause_count[cause]++;
    end
  endfunction

  function void add_lane(longint index);
    longint offset = index - bits_base;
    if (lane_data.size() == 8) emit(0, 0, CauseNone);
    lane_data.push_back(bits_data[offset]);
    lane_sample.push_back(bits_sample[offset]);
    lane_word.push_back(bits_word[offset]);
    data_last = index;
  endfunction

  // 0 waits for bits or events, 1 finds a mark at mark_next, 2 misses.
  function int search_mark(nrc_model_attempt attempt, longint base_index, output int cause);
    longint cut;
    int     cut_cause;
    bit     known;
    forever begin
      known = part_cut(attempt, frame_part, cut, cut_cause);
      if (mark_next > base_index + attempt.win_hi) begin
        longint full = base_index + attempt.win_hi + attempt.length;
        if (!known && cut < full) return 0;
        cause = (known && cut < full) ? cut_cause : CauseSyncMiss;
        return 2;
      end
      if (known && mark_next + attempt.length > cut) begin
        cause = cut_cause;
        return 2;
      end
      if (decided_end() < mark_next + attempt.length) return 0;
      drop_before(mark_next);
      if (mark_at(mark_next, attempt)) return 1;
      mark_next++;
    end
  endfunction

  // 0 waits, 1 delivers the part and its pad, 2 cuts it short.
  function int run_segment(nrc_model_attempt attempt, output int cause);
    longint limit = segment_start + segment_bits;
    longint cut;
    bit     known = part_cut(attempt, frame_part, cut, cause);
    while (data_next < limit) begin
      if (known && data_next >= cut) return 2;
      if (decided_end() <= data_next) return 0;
      drop_before(data_next);
      add_lane(data_next);
      data_next++;
    end
    if (cut < limit + PadBits) return known ? 2 : 0;
    return 1;
  endfunction

  function void finish_packet(nrc_model_attempt attempt, bit bad, int cause);
    if (!bad && attempt.lock >= 0 && data_last >= attempt.lock) begin
      bad   = 1;
      cause = CauseLossOfLock;
    end
    emit(1, bad, cause);
    freq_valid = !bad && attempt.zone_changes == zone_changes;
    void'(attempts.pop_front());
    head_ready = 0;
  endfunction

  function void run_framer();
    forever begin
      nrc_model_attempt attempt;
      int               result;
      int               cause;

      if (attempts.size() == 0) begin
        drop_before(decided_end());
        return;
      end
      attempt = attempts[0];

      if (!head_ready) begin
        head_ready = 1;
        frame_phase = FrameSearch;
        frame_part = 0;
        packet_beats = 0;
        data_last = -1;
        mark_next = attempt.start + attempt.win_lo;
      end

      case (frame_phase)
        // A mark counts only from MarkGuard bits after the found index of its
        // part on. A part without a found index waits for its end and then
        // has no mark.
        FrameSearch: begin
          longint base_index = (frame_part == 0) ? attempt.start : attempt.resume;
          longint found = attempt.found[frame_part];
          if (found < 0) begin
            longint cut;
            if (!part_cut(attempt, frame_part, cut, cause)) return;
            if (cause != CauseNoPreamble && cut >= base_index + attempt.win_hi + attempt.length)
              cause = CauseSyncMiss;
            finish_packet(attempt, 1, cause);
            continue;
          end
          if (mark_next < found + MarkGuard) mark_next = found + MarkGuard;
          result = search_mark(attempt, base_index, cause);
          if (result == 0) return;
          if (result == 2) begin
            finish_packet(attempt, 1, cause);
            continue;
          end
          frame_phase = FrameData;
          segment_start = mark_next + attempt.length;
          segment_bits = (frame_part == 0) ? attempt.first_part_bits()
                                           : attempt.sector_bits - attempt.split_bits;
          data_next = segment_start;
        end

        FrameData: begin
          result = run_segment(attempt, cause);
          if (result == 0) return;
          if (result == 2) begin
            finish_packet(attempt, 1, cause);
          end else if (frame_part == 0 && attempt.split()) begin
            if (lane_data.size() > 0) emit(0, 0, CauseNone);
            frame_phase = FrameWedge;
          end else begin
            finish_packet(attempt, 0, CauseNone);
          end
        end

        // The first part has left, so an end without second-part data closes
        // the packet with an empty beat.
        default: begin
          if (attempt.resume >= 0) begin
            frame_part  = 1;
            frame_phase = FrameSearch;
            mark_next   = attempt.resume + attempt.win_lo;
          end else if (attempt.stop >= 0) begin
            finish_packet(attempt, 1, attempt.stop_cause);
          end else begin
            return;
          end
        end
      endcase
    end
  endfunction

endclass
