// =============================================================================
// nrc_model.svh : whole-block reference model
// =============================================================================

class nrc_model;

  // ---------------------------------------------------------------------------
  // Attempt as seen by the framer
  // ---------------------------------------------------------------------------
  typedef struct {
    longint      start;
    longint      stop;         // -1 while the attempt is open
    bit          servo_end;
    longint      sector_bits;
    logic [31:0] pattern;
    int          length;
    int          tolerance;
    longint      win_lo;
    longint      win_hi;
  } attempt_t;

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  logic          [31:0] regs[int unsigned];

  // ---------------------------------------------------------------------------
  // Front end
  // ---------------------------------------------------------------------------
  longint               words;
  int                   samples_now        [8];
  int                   samples_last       [8];
  int                   samples_older      [8];
  int                   dc;
  int                   dc_last;

  // ---------------------------------------------------------------------------
  // NCO, word w positions and those of word w - 1 awaiting look-ahead
  // ---------------------------------------------------------------------------
  int unsigned          phase;
  int unsigned          step_word;
  longint               bits_produced;
  int                   last_count;
  int                   last_index         [8];
  int                   last_phase         [8];
  int                   held_count;
  int                   held_index         [8];
  int                   held_phase         [8];

  // ---------------------------------------------------------------------------
  // Equalizer and detector
  // ---------------------------------------------------------------------------
  nrc_ref_eq            eq;
  nrc_ref_det           det;
  longint               det_words          [$];

  // ---------------------------------------------------------------------------
  // Sequencer
  // ---------------------------------------------------------------------------
  bit                   armed;
  bit                   open;
  attempt_t             attempts           [$];

  // ---------------------------------------------------------------------------
  // Framer, decided bits from index bits_base on
  // ---------------------------------------------------------------------------
  bit                   bits_data          [$];
  int                   bits_sample        [$];
  longint               bits_word          [$];
  longint               bits_base;
  bit                   head_ready;
  bit                   in_data;
  longint               mark_next;
  longint               data_start;
  longint               data_next;
  int                   packet_beats;
  int unsigned          packets_total;
  int unsigned          packets_bad;

  nrc_exp_beat_t        beats              [$];

  // ---------------------------------------------------------------------------
  // Optional per-bit trace, in bit order
  // ---------------------------------------------------------------------------
  bit                   trace_enable;
  int                   trace_y            [$];
  int                   trace_z            [$];
  longint               trace_word         [$];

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
    for (int i = 0; i < Taps; i++) regs[AddrEqTap+4*i] = (i == 3) ? 32'd32 : 32'd0;
    for (int z = 0; z < Zones; z++) begin
      regs[AddrZoneStep+16*z] = zone_step_reset(z);
      regs[AddrZoneVga+16*z]  = 32'd128;
    end

    words = 0;
    foreach (samples_now[k]) begin
      samples_now[k]   = 0;
      samples_last[k]  = 0;
      samples_older[k] = 0;
    end
    dc = 0;
    dc_last = 0;

    phase = 0;
    step_word = clamp_step(zone_step_reset(0));
    bits_produced = 0;
    last_count = 0;
    held_count = 0;

    eq = new();
    det = new();
    apply_config();

    armed = 0;
    open = 0;

    bits_base = 0;
    head_ready = 0;
    in_data = 0;
    packets_total = 0;
    packets_bad = 0;
    trace_enable = 0;
  endfunction

  static function logic [31:0] zone_step_reset(int z);
    return 32'((64'd1 << 28) / (16 + z) + 1) >> 1;
  endfunction

  static function int unsigned clamp_step(logic [31:0] value);
    if (value < StepMin) return StepMin;
    if (value > StepMax) return StepMax;
    return value;
  endfunction

  // ===========================================================================
  // Registers
  // ===========================================================================
  static function logic [31:0] write_mask(int unsigned addr);
    if (addr >= AddrZoneStep && addr < AddrZoneStep + 16 * Zones) begin
      case (addr % 16)
        0: return 32'h00FF_FFFF;
        4: return 32'h0000_00FF;
        default: return '0;
      endcase
    end
    if (addr >= AddrEqTap && addr < AddrEqTap + 4 * Taps) return 32'h0000_03FF;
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
      default:         return '0;
    endcase
  endfunction

  function void reg_write(int unsigned addr, logic [31:0] data);
    int unsigned a = addr & 'hFFC;
    logic [31:0] mask = write_mask(a);
    if (mask == 0) return;
    regs[a] = data & mask;
    apply_config();
  endfunction

  // STATUS, NCO_STEP, VGA_DC and the packet counters come from the model's own
  // state, which runs ahead of the RTL pipeline. Compare them only once the
  // pipeline has drained.
  function logic [31:0] reg_read(int unsigned addr);
    int unsigned a = addr & 'hFFC;
    if (write_mask(a) != 0) return regs[a];
    case (a)
      AddrId:         return IdValue;
      AddrStatus:     return {29'd0, 1'b0, packet_open(), open};
      AddrNcoStep:    return step_word;
      AddrVgaDc:      return {dc[15:0], 8'd0, vga_code()};
      AddrPackets:    return packets_total;
      AddrBadPackets: return packets_bad;
      default:        return '0;
    endcase
  endfunction

  function void apply_config();
    int taps[10];
    int coef[4];
    logic [31:0] target = regs[AddrTarget];
    foreach (taps[i]) taps[i] = nrc_sext(regs[AddrEqTap+4*i], 10);
    for (int i = 0; i < 4; i++) coef[i] = nrc_sext(target >> (4 * i), 3);
    eq.set_taps(taps);
    det.set_target(coef, int'(target[20:16]));
    det.set_postcoder(int'(regs[AddrCtrl][10:9]));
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

  // CTRL.AGC_EN is ignored because the gain loop is not built.
  function logic [7:0] vga_code();
    return regs[AddrZoneVga+16*regs[AddrCtrl][3:0]][7:0];
  endfunction

  function bit attempt_open();
    return open;
  endfunction

  function bit packet_open();
    return in_data && packet_beats > 0;
  endfunction

  // ===========================================================================
  // One ADC word
  // ===========================================================================
  function void step(logic [47:0] adc, bit read_gate, bit servo_gate);
    logic [31:0] ctrl = regs[AddrCtrl];

    // capture
    samples_older = samples_last;
    samples_last  = samples_now;
    foreach (samples_now[k]) samples_now[k] = nrc_sext(adc >> (6 * k), 6);
    dc_last = dc;

    // DC estimate
    if (read_gate && !servo_gate && ctrl[6]) begin
      int sum = 0;
      int error;
      foreach (samples_now[k]) sum += samples_now[k];
      error = (sum <<< 7) - dc;
      dc = int'(nrc_sat(longint'(dc) + (error >>> regs[AddrDcCtrl][3:0]), 16));
    end

    // attempt end, then start
    // An end word with both gates in their end state counts as a read-gate
    // fall.
    if (open && (!read_gate || servo_gate)) begin
      attempts[$].stop = bits_produced;
      attempts[$].servo_end = servo_gate && read_gate;
      open = 0;
    end
    if (!read_gate) armed = 1;
    else if (!servo_gate && armed) start_attempt();

    // NCO
    held_count = last_count;
    held_index = last_index;
    held_phase = last_phase;
    advance_nco();

    // word w - 1 now has its look-ahead word
    if (words > 0) interpolate_held();
    words++;

    run_framer();
  endfunction

  function void start_attempt();
    logic [31:0] ctrl = regs[AddrCtrl];
    logic [31:0] sync = regs[AddrSyncCtrl];
    attempt_t    attempt;

    // The event queue is taken to have room. It holds eight events and tests
    // never queue more than four attempts.
    armed = 0;
    open  = 1;

    // Without preset mode the NCO keeps flywheeling, since the timing loop
    // that would load it is not built. The preset phase uses the clamped step.
    if (ctrl[4]) begin
      step_word = clamp_step(regs[AddrZoneStep+16*ctrl[3:0]]);
      phase = int'((longint'(regs[AddrPhasePreset][15:0]) * step_word) >> 16);
    end

    attempt.start = bits_produced;
    attempt.stop = -1;
    attempt.servo_end = 0;
    attempt.sector_bits = regs[AddrSectorBits];
    attempt.pattern = regs[AddrSyncPattern];
    // LENGTH outside 8 to 32 has no defined behaviour and is clamped.
    attempt.length = int'(sync[5:0]);
    if (attempt.length < 8) attempt.length = 8;
    if (attempt.length > 32) attempt.length = 32;
    attempt.tolerance = int'(sync[13:8]);
    attempt.win_lo = regs[AddrSyncWin][15:0];
    attempt.win_hi = regs[AddrSyncWin][31:16];
    attempts.push_back(attempt);
  endfunction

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

  function void interpolate_held();
    int window[24];
    for (int k = 0; k < 8; k++) begin
      window[k] = samples_older[k];
      window[8+k] = samples_last[k];
      window[16+k] = samples_now[k];
    end

    for (int lane = 0; lane < held_count; lane++) begin
      int y = nrc_ref_interp::y(window, held_index[lane], held_phase[lane], dc_last);
      int z = eq.push(y);
      det.push(z);
      det_words.push_back(words - 1);
      if (trace_enable) begin
        trace_y.push_back(y);
        trace_z.push_back(z);
        trace_word.push_back(words - 1);
      end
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

  function bit mark_at(longint index, attempt_t attempt);
    int distance = 0;
    for (int i = 0; i < attempt.length; i++) begin
      distance += bits_data[index-bits_base+i] != attempt.pattern[attempt.length-1-i];
    end
    return distance <= attempt.tolerance;
  endfunction

  // Lanes outside TKEEP carry zero data and word index -1, and a scoreboard
  // must mask them because the RTL value there is free.
  function void emit(longint first, int lanes, bit last, bit bad, int cause);
    nrc_exp_beat_t beat;
    beat.data = '0;
    beat.keep = '0;
    for (int i = 0; i < 8; i++) beat.word[i] = -1;
    for (int i = 0; i < lanes; i++) begin
      longint offset = first + i - bits_base;
      beat.data[8*i+:8] = {bits_data[offset], 7'(bits_sample[offset])};
      beat.keep[i] = 1;
      beat.word[i] = bits_word[offset];
    end
    beat.sop   = packet_beats == 0;
    beat.last  = last;
    beat.bad   = bad;
    beat.cause = bad ? 3'(cause) : 3'(CauseNone);
    beats.push_back(beat);
    packet_beats++;
    if (last) begin
      packets_total++;
      if (bad) packets_bad++;
    end
  endfunction

  function void finish_attempt();
    void'(attempts.pop_front());
    head_ready = 0;
    in_data = 0;
  endfunction

  // Bits are judged only when decided. An open attempt ends at or after the
  // current NCO count, which bounds its end index from below.
  function void run_framer();
    forever begin
      attempt_t attempt;
      bit       ended;
      longint   stop_low;
      int       early;

      if (attempts.size() == 0) begin
        drop_before(decided_end());
        return;
      end
      attempt = attempts[0];
      ended = attempt.stop >= 0;
      stop_low = ended ? attempt.stop : bits_produced;
      early = attempt.servo_end ? CauseServoEarly : CauseReadEarly;

      if (!head_ready) begin
        head_ready = 1;
        in_data = 0;
        packet_beats = 0;
        mark_next = attempt.start + attempt.win_lo;
      end

      // sync search
      if (!in_data) begin
        forever begin
          if (mark_next > attempt.start + attempt.win_hi) begin
            longint cut = attempt.start + attempt.win_hi + attempt.length;
            if (!ended && stop_low < cut) return;
            emit(0, 0, 1, 1, (ended && attempt.stop < cut) ? early : CauseSyncMiss);
            break;
          end
          if (ended && mark_next + attempt.length > attempt.stop) begin
            emit(0, 0, 1, 1, early);
            break;
          end
          if (decided_end() < mark_next + attempt.length) return;
          drop_before(mark_next);
          if (mark_at(mark_next, attempt)) begin
            in_data = 1;
            data_start = mark_next + attempt.length;
            data_next = data_start;
            break;
          end
          mark_next++;
        end
        if (!in_data) begin
          finish_attempt();
          continue;
        end
      end

      // data beats
      forever begin
        longint limit = data_start + attempt.sector_bits;
        bit     known = ended || stop_low >= limit;
        longint data_end = ended ? ((attempt.stop < limit) ? attempt.stop : limit) : limit;
        longint data_low = known ? data_end : stop_low;

        drop_before(data_next);
        if (data_next + 8 < data_low) begin
          if (decided_end() < data_next + 8) return;
          emit(data_next, 8, 0, 0, CauseNone);
          data_next += 8;
        end else if (known) begin
          bit bad;
          if (decided_end() < data_end) return;
          if (!ended && stop_low < limit + PadBits) return;
          bad = ended && attempt.stop < limit + PadBits;
          emit(data_next, int'(data_end - data_next), 1, bad, early);
          break;
        end else begin
          return;
        end
      end
      finish_attempt();
    end
  endfunction

endclass
