// =============================================================================
// nrc_tests_edge.svh : packet ends, gate-fall sweep, first-packet overflow
// =============================================================================

// =============================================================================
// NCO bit count
// =============================================================================
// Bits produced by the NCO of the specification, used to place gate edges on
// chosen bit indices. The track starts from the model state and assumes that
// no attempt starts on the way.
class nrc_nco_track;
  longint word;
  longint bits;
  longint phase;
  longint step;

  function void from_model(nrc_model model);
    word  = model.words;
    bits  = model.bit_count();
    phase = model.nco_phase();
    step  = model.nco_step();
  endfunction

  function nrc_nco_track copy();
    nrc_nco_track twin = new();
    twin.word  = word;
    twin.bits  = bits;
    twin.phase = phase;
    twin.step  = step;
    return twin;
  endfunction

  // attempt start in preset mode, applied to the start word itself
  function void load(longint zone_step, int unsigned preset);
    step  = zone_step;
    phase = (longint'(preset) * step) >> 16;
  endfunction

  function void advance();
    longint span = longint'(8) << StepFrac;
    longint position = phase;
    while (position < span) begin
      bits++;
      position += step;
    end
    phase = position - span;
    word++;
  endfunction

  function void advance_to(longint target);
    while (word < target) advance();
  endfunction
endclass

// Attempt with its bit indices: B at the gate rise, D of data bit 0 and F at
// the gate fall
class nrc_edge_plan extends nrc_sector_plan;
  longint start_index;
  longint data_index;
  longint end_index;
  int     sector_bits;
endclass

// =============================================================================
// Shared placement and checks
// =============================================================================
class nrc_edge_test extends nrc_test_base;

  int unsigned preamble_bits              = 128;

  // bit count after every word, and words whose edge took a TLAST beat
  longint      bits_through[longint];
  longint      last_words            [$];

  // ===========================================================================
  // Monitor
  // ===========================================================================
  task start_monitor();
    fork
      forever begin
        env.wait_words(1);
        watch_word();
      end
    join_none
  endtask

  function void watch_word();
    if (!env.vif.rst_n || env.model.words != env.word + 1) return;
    bits_through[env.word] = env.model.bit_count();
    if (!(env.vif.tvalid && env.vif.tready)) return;

    for (int lane = 0; lane < Lanes; lane++) begin
      logic [7:0] data = env.vif.tdata[8*lane+:8];
      if (!env.vif.tkeep[lane] && data != 8'h00)
        fail_test($sformatf("word %0d: lane %0d outside TKEEP carries %02x", env.word, lane, data));
    end
    if (env.vif.tlast) last_words.push_back(env.word);
  endfunction

  // The NCO track counts words as slots, so the zone runs without a delay
  // line.
  task program_undelayed_zone(int z);
    zone_setup[z].delay = 0;
    env.reg_write(nrc_off_zone_cfg(z), zone_cfg_word(z));
    program_zone(z);
  endtask

  // ===========================================================================
  // Placement
  // ===========================================================================
  // D - B for a sector written now
  function longint data_offset_now();
    return longint'(preamble_bits) - first_bit_for(samples_per_bit, phase_preset) + eq_case.delay +
        sync_length;
  endfunction

  function longint earliest_rise();
    longint first = env.source.tail_word();
    if (first < medium_free) first = medium_free;
    return first + lead_words;
  endfunction

  // NCO from now to word target, which must lie after every queued word
  function nrc_nco_track track_to(longint target);
    nrc_nco_track track = new();
    if (!env.source.idle() || env.model.words != env.source.next_word)
      fail_test("bit indices planned while words are still queued");
    track.from_model(env.model);
    if (target < track.word) fail_test($sformatf("word %0d is already past", target));
    track.advance_to(target);
    return track;
  endfunction

  function nrc_edge_plan edge_plan(nrc_expect_e expect_kind, int unsigned data_bits,
                                   int unsigned pad);
    nrc_edge_plan plan = new();
    plan.expect_kind          = expect_kind;
    plan.zone                 = zone;
    plan.samples_per_bit      = samples_per_bit;
    plan.gate_offset          = gate_offset;
    plan.first_bit            = first_bit_for(samples_per_bit, phase_preset);
    plan.mark_offset          = longint'(preamble_bits) - plan.first_bit + eq_case.delay;
    plan.data_offset          = plan.mark_offset + sync_length;
    plan.writer               = new();
    plan.writer.preamble_bits = preamble_bits;
    plan.writer.sync_pattern  = sync_pattern;
    plan.writer.sync_length   = sync_length;
    plan.writer.pad_bits      = pad;
    plan.writer.precoder      = postcoder;
    plan.writer.write_random(data_bits);
    plan.data = plan.writer.data;
    return plan;
  endfunction

  function real written_end(nrc_edge_plan plan, longint rise);
    return 8.0 * rise - plan.gate_offset * plan.samples_per_bit +
        plan.writer.nrz.size() * plan.samples_per_bit;
  endfunction

  // Sector on the medium for a gate high from word rise to word end - 1
  function void place_medium(nrc_edge_plan plan, longint rise, longint end_word);
    real finish;
    plan.gate_rise                     = rise;
    plan.gate_end                      = end_word;
    plan.start_time                    = 8.0 * rise - plan.gate_offset * plan.samples_per_bit;
    env.source.channel.samples_per_bit = plan.samples_per_bit;
    env.source.channel.amplitude       = eq_case.amplitude;
    env.source.channel.place(plan.writer.nrz, plan.start_time);
    finish = written_end(plan, rise) + 2.0 * plan.samples_per_bit;
    medium_free = longint'($ceil((finish + 12.0 * env.source.channel.pw50()) / 8.0)) + 2;
    plans.push_back(plan);
  endfunction

  function void place_single(nrc_edge_plan plan, longint rise, longint end_word);
    longint first = env.source.tail_word();
    if (rise - lead_words < first || rise - lead_words < medium_free)
      fail_test($sformatf("gate rise at word %0d overlaps earlier words", rise));
    env.source.add(rise - lead_words - first, 1'b0);
    env.source.add(lead_words, 1'b1);
    place_medium(plan, rise, end_word);
    env.source.add(end_word - rise, 1'b1, 1'b1);
    env.source.add(16, 1'b1);
  endfunction

  // ===========================================================================
  // Checks
  // ===========================================================================
  // B and F of the plan against the bit count the model reached
  function void check_indices(int index, nrc_edge_plan plan);
    string  planned = $sformatf("B %0d F %0d", plan.start_index, plan.end_index);
    string  reached;
    longint start_index;
    longint end_index;

    if (!bits_through.exists(plan.gate_rise - 1) || !bits_through.exists(plan.gate_end - 1))
      fail_test($sformatf("attempt %0d: no bit count recorded at its gate edges", index));
    start_index = bits_through[plan.gate_rise-1];
    end_index   = bits_through[plan.gate_end-1];
    reached     = $sformatf("B %0d F %0d", start_index, end_index);
    if (reached != planned)
      fail_test($sformatf("attempt %0d: planned %s, model reached %s", index, planned, reached));
  endfunction

  // Packet shape from D, SECTOR_BITS and F, and its first data bits against
  // the written ones
  function void check_outcome(int index, nrc_edge_plan plan);
    nrc_packet       packet = env.scoreboard.packets[index];
    longint          limit = plan.data_index + plan.sector_bits;
    longint          stop = (plan.end_index < limit) ? plan.end_index : limit;
    int              count = int'(stop - plan.data_index);
    int              beats = (count == 0) ? 1 : (count + 7) / 8;
    int              tail = count - 8 * (beats - 1);
    logic      [7:0] keep = 8'((16'd1 << tail) - 16'd1);
    bit              early = plan.end_index < limit + PadBits;
    int              cause = early ? CauseReadEarly : CauseNone;
    string           where;
    string           got;
    string           want;

    check_indices(index, plan);
    where = $sformatf("packet %0d (D %0d F %0d", index, plan.data_index, plan.end_index);
    where = $sformatf("%s SECTOR_BITS %0d)", where, plan.sector_bits);

    got = $sformatf("%0d bits in %0d beats, TKEEP %02x", packet.data.size(), packet.beats,
                    packet.last_keep);
    want = $sformatf("%0d bits in %0d beats, TKEEP %02x", count, beats, keep);
    if (got != want) fail_test($sformatf("%s: %s, expected %s", where, got, want));

    got  = packet.bad ? cause_name(packet.cause) : "good";
    want = early ? cause_name(cause) : "good";
    if (packet.bad != early || packet.cause != cause)
      fail_test($sformatf("%s: ended %s, expected %s", where, got, want));
    for (int k = 0; k < plan.checked_bits; k++) begin
      if (packet.data[k] != plan.writer.data[k])
        fail_test($sformatf("%s: data bit %0d differs from the written one", where, k));
    end
    bits_checked += plan.checked_bits;
  endfunction

endclass

// =============================================================================
// Overflow of the first packet after a reset
// =============================================================================
class nrc_test_overflow_first_packet extends nrc_edge_test;

  int unsigned long_bits;

  static function nrc_exp_beat_t overflow_beat(bit sop);
    nrc_exp_beat_t beat;
    beat.data  = '0;
    beat.keep  = '0;
    beat.last  = 1'b1;
    beat.sop   = sop;
    beat.bad   = 1'b1;
    beat.cause = 3'(nrc_pkg::CauseOverflow);
    foreach (beat.word[i]) beat.word[i] = -1;
    return beat;
  endfunction

  // The model beats as the 8-beat buffer passes them when TREADY has been low
  // since it was last empty and rises only after the last attempt has ended.
  // The first eight beats are held, the packet of the ninth is ended by an
  // overflow beat and every later attempt leaves one overflow beat.
  function void stall_model_beats();
    nrc_exp_beat_t kept            [$];
    int            room = 8;
    bit            holding = 1'b0;
    bit            dropping = 1'b0;
    bit            taken = 1'b0;
    int            waiting = 0;

    foreach (env.model.beats[i]) begin
      nrc_exp_beat_t beat = env.model.beats[i];
      if (beat.sop) begin
        dropping = 1'b0;
        taken    = 1'b0;
      end
      if (dropping) continue;

      if (holding) begin
        kept.push_back(overflow_beat(1'b1));
        waiting++;
        dropping = 1'b1;
      end else if (room > 0) begin
        kept.push_back(beat);
        room--;
        taken = 1'b1;
      end else begin
        kept.push_back(overflow_beat(!taken));
        holding  = 1'b1;
        dropping = 1'b1;
      end
    end
    if (waiting > 255) fail_test("more attempts wait than the counter holds");
    env.model.beats = kept;
  endfunction

  // FREQ_VALID follows the framer's verdict on its last packet, before the
  // buffer turns that packet into an OVERFLOW one. The model beats still hold
  // that verdict until stall_model_beats rewrites them.
  function bit framer_freq_valid(string what);
    if (env.model.beats.size() == 0 || !env.model.beats[$].last)
      fail_test($sformatf("%s: the model has not ended the last attempt", what));
    return !env.model.beats[$].bad;
  endfunction

  function logic [31:0] status_word(bit hold, bit freq_valid);
    return (32'(hold) << nrc_status_hold_shift()) |
           (32'(freq_valid) << nrc_status_freq_valid_shift()) |
           (32'(env.model.delay()) << nrc_status_delay_shift());
  endfunction

  task configure();
    sector_bits = long_bits;
    program_datapath();
    program_zone(zone);
  endtask

  // ===========================================================================
  // Attempts behind a low TREADY
  // ===========================================================================
  function void add_waiting(int turn);
    nrc_sector_plan plan;
    case (turn % 3)
      0: plan = good_sector();
      1: begin
        plan = new_plan(ExpectOverflow);
        plan.writer = new_writer(sector_bits);
        schedule(plan, plan.data_offset + sector_bits / 2);
      end
      default: begin
        plan = new_plan(ExpectOverflow);
        plan.writer = new_writer(sector_bits);
        schedule(plan, plan.mark_offset + 4);
      end
    endcase
    plan.expect_kind = ExpectOverflow;
  endfunction

  // From an empty buffer with TREADY low: one-beat packets, a long packet
  // that overflows and attempts that wait behind its end beat. TREADY rises
  // once all have ended, or stays low for a reset to clear the buffer.
  task stall(string what, int fillers, int waiting, bit drain);
    int             first = plans.size();
    int             long_index;
    int             kept_beats;
    bit             freq_valid;
    string          label;
    nrc_packet      packet;
    nrc_sector_plan plan;

    env.wait_quiet();
    if (env.model.beats.size() != 0 || env.scoreboard.packets.size() != first || env.vif.tvalid)
      fail_test($sformatf("%s: the buffer is not empty at the start", what));
    env.axis.set_mode(ReadyLow);

    // one-beat packets, with and without data
    if (fillers > 0) begin
      sector_bits = 8;
      env.reg_write(nrc_off_sector_bits(), sector_bits);
      for (int i = 0; i < fillers; i++) begin
        if (i % 2 == 0) begin
          void'(good_sector());
        end else begin
          plan = new_plan(ExpectReadEarly);
          plan.writer = new_writer(sector_bits);
          schedule(plan, plan.mark_offset + 4);
        end
      end
      env.wait_quiet();
      sector_bits = long_bits;
      env.reg_write(nrc_off_sector_bits(), sector_bits);
    end

    // overflowing packet and later attempts
    long_index = plans.size();
    plan = good_sector();
    plan.expect_kind = ExpectOverflow;
    for (int i = 0; i < waiting; i++) add_waiting(i);
    env.wait_quiet(400);

    if (env.scoreboard.packets.size() != first)
      fail_test($sformatf("%s: a packet left while TREADY was low", what));
    freq_valid = framer_freq_valid(what);
    label = {what, ": STATUS with the end beat waiting"};
    env.reg_check(nrc_off_status(), status_word(1'b1, freq_valid), label);
    if (!drain) return;

    stall_model_beats();
    env.axis.set_mode(ReadyHigh);
    finish_plans(1'b0);
    label = {what, ": STATUS after the buffer drained"};
    env.reg_check(nrc_off_status(), status_word(1'b0, freq_valid), label);

    // Shapes from the fill level alone. The scoreboard has already checked
    // that the end beat carries SOP when it opens the packet.
    for (int i = first; i < plans.size(); i++) begin
      int beats = env.scoreboard.packets[i].beats;
      if (i == long_index) continue;
      if (beats != 1 || env.scoreboard.packets[i].overflow != (i > long_index))
        fail_test($sformatf("%s: packet %0d arrived as %0d beats", what, i, beats));
    end
    packet = env.scoreboard.packets[long_index];
    kept_beats = 8 - fillers;
    if (packet.beats != kept_beats + 1 || packet.data.size() != 8 * kept_beats)
      fail_test($sformatf("%s: long packet in %0d beats", what, packet.beats));
    $display("%s: %0d one-beat packets, %0d of %0d beats held, %0d waiting attempts", what,
             fillers, kept_beats, (long_bits + 7) / 8, waiting);
  endtask

  // A sector with TREADY high after the stall
  task follow_up();
    void'(good_sector());
    finish_plans(1'b0);
  endtask

  // rst_ni falls with eight beats held and the end beat waiting
  task core_reset(string what);
    env.core_reset_assert();
    env.wait_words(12);
    plans.delete();
    packets_checked = 0;
    env.scoreboard.packets.delete();
    bits_through.delete();
    medium_free = 0;
    env.core_reset_release();
    env.wait_apb_ready();
    env.reg_check(nrc_off_status(), 32'h0, {what, ": STATUS after reset"});
    env.reg_check(nrc_off_packets(), 32'h0, {what, ": PACKETS after reset"});
    configure();
  endtask

  virtual task body();
    env.axis.set_mode(ReadyLow);
    load_case("eq_pr4_d20.txt");
    gate_offset = 1.0 + real'($urandom % 6000) / 1000.0;
    long_bits = nrc_random::range(160, 400);
    zone = nrc_random::range(0, Zones - 1);
    configure();
    start_monitor();

    // first packet of the run, its first eight beats held
    stall("first packet after power-on", 0, 2, 1'b1);
    follow_up();

    stall("held at the first reset", 0, 1, 1'b0);
    core_reset("first reset");
    stall("first packet after a reset", 0, 1, 1'b1);
    follow_up();

    // one-beat packets fill the buffer, so no beat of the long packet gets in
    stall("held at the second reset", 8, 2, 1'b0);
    core_reset("second reset");
    stall("full buffer after a reset", 8, 2, 1'b1);
    follow_up();

    stall("buffer partly taken", nrc_random::range(1, 7), nrc_random::range(0, 3), 1'b1);
    follow_up();
  endtask

endclass

// =============================================================================
// Read gate falling around the end of the data
// =============================================================================
class nrc_test_read_gate_sweep extends nrc_edge_test;

  localparam int Reach = 24;

  virtual task body();
    longint step;
    int     residue_shift = $urandom % 8;
    int     seen_data                    [8];
    int     seen_end                     [8];
    int     early = 0;

    load_case("eq_pr4_d20.txt");
    env.scoreboard.check_latency = 1'b1;
    gate_offset = 1.0 + real'($urandom % 6000) / 1000.0;
    program_datapath();

    // Zones 0 and 8 give a whole even number of bits per word, which leaves
    // half the residues of B out of reach.
    do zone = nrc_random::range(1, Zones - 1); while (zone == 8);
    program_undelayed_zone(zone);
    step = zone_step(zone);
    start_monitor();

    // the first attempt loads the zone step into the NCO
    void'(good_sector());
    finish_plans();

    for (int i = 0; i <= 2 * Reach; i++) begin
      int           delta = i - Reach;
      nrc_expect_e  kind = (delta < PadBits) ? ExpectReadEarly : ExpectGood;
      int           want_data = (i + residue_shift) % 8;
      int           want_end = (5 * i + 3) % 8;
      int           want_bits = (want_end - want_data + 8) % 8;
      int           lowest = nrc_random::range(40, 200);
      int           length = 0;
      int           bits;
      longint       data_offset;
      longint       rise;
      nrc_nco_track from_start = new();
      nrc_nco_track track;
      nrc_edge_plan plan;

      // SECTOR_BITS that puts a word boundary at F = D + SECTOR_BITS + delta
      data_offset = data_offset_now();
      from_start.load(step, phase_preset);
      do begin
        from_start.advance();
        length++;
        bits = int'(from_start.bits - data_offset) - delta;
        if (length > 4000) fail_test($sformatf("no sector length for offset %0d", delta));
      end while (bits < lowest || bits % 8 != want_bits);

      env.wait_quiet();
      sector_bits = bits;
      env.reg_write(nrc_off_sector_bits(), sector_bits);

      // gate rise delayed by whole words until D mod 8 is the one wanted
      rise  = earliest_rise();
      track = track_to(rise);
      while ((track.bits + data_offset) % 8 != want_data) begin
        track.advance();
        if (track.word > rise + 64) fail_test("no gate rise gives the wanted D mod 8");
      end

      plan              = edge_plan(kind, sector_bits, pad_bits);
      plan.start_index  = track.bits;
      plan.data_index   = track.bits + plan.data_offset;
      plan.end_index    = track.bits + from_start.bits;
      plan.sector_bits  = sector_bits;
      plan.checked_bits = sector_bits + (delta < 0 ? delta : 0);
      place_single(plan, track.word, track.word + length);
      finish_plans();
      check_outcome(plans.size() - 1, plan);

      seen_data[plan.data_index%8]++;
      seen_end[(plan.data_index+sector_bits)%8]++;
      if (plan.expect_kind == ExpectReadEarly) early++;
    end

    foreach (seen_data[r]) begin
      if (seen_data[r] == 0 || seen_end[r] == 0)
        fail_test($sformatf("residue %0d of D or D + SECTOR_BITS never occurred", r));
    end
    $display("read gate sweep: zone %0d, %0d gate falls, %0d with READ_EARLY", zone, 2 * Reach + 1,
             early);
    report_latency();
  endtask

endclass

// =============================================================================
// Short sectors one low word apart, every end alignment
// =============================================================================
class nrc_test_end_alignment_train extends nrc_edge_test;

  localparam int MinSectors = 64;
  localparam int MaxSectors = 400;
  localparam int LongestSector = 80;

  // good endings by (D mod 8, SECTOR_BITS mod 8), READ_EARLY endings by
  // data cut short or not and the end of the data mod 8
  bit           good_seen [8] [8];
  bit           early_seen[2] [8];

  longint       step;
  nrc_edge_plan train     [$];

  function int good_missing(int data_residue);
    int missing = 0;
    for (int r = 0; r < 8; r++) missing += !good_seen[data_residue][r];
    return missing;
  endfunction

  function bit all_seen();
    foreach (good_seen[d, r]) if (!good_seen[d][r]) return 1'b0;
    foreach (early_seen[c, r]) if (!early_seen[c][r]) return 1'b0;
    return 1'b1;
  endfunction

  function bit early_missing();
    foreach (early_seen[c, r]) if (!early_seen[c][r]) return 1'b1;
    return 1'b0;
  endfunction

  function void note_early(nrc_edge_plan plan);
    longint limit = plan.data_index + plan.sector_bits;
    bit     cut = plan.end_index < limit;
    longint stop = cut ? plan.end_index : limit;
    early_seen[cut][stop%8] = 1'b1;
  endfunction

  // SECTOR_BITS of 8 to 79 whose residue is one still missing with this D
  function int good_length(longint data_index);
    int choices [$];
    int residue;
    for (int r = 0; r < 8; r++) if (!good_seen[data_index%8][r]) choices.push_back(r);
    residue = (choices.size() > 0) ? choices[$urandom%choices.size()] : int'($urandom % 8);
    return residue + 8 * nrc_random::range(1, 9);
  endfunction

  // ===========================================================================
  // Planning
  // ===========================================================================
  // Good sector. The gate falls once the sector has passed and 16 pad bits
  // are read, then is held up to 15 words more to steer the next D.
  function nrc_edge_plan plan_good(nrc_nco_track track, int bits, output nrc_nco_track after);
    nrc_edge_plan plan = edge_plan(ExpectGood, bits, pad_bits);
    longint       rise = track.word;
    longint       data_index = track.bits + plan.data_offset;
    nrc_nco_track running = track.copy();
    longint       end_word;
    int           best = -1;
    int           best_extra = 0;

    running.load(step, phase_preset);
    end_word = longint'($ceil((written_end(plan, rise) + gate_offset * samples_per_bit) / 8.0)) - 1;
    running.advance_to(end_word);
    while (running.bits < data_index + bits + PadBits) running.advance();
    good_seen[data_index%8][bits%8] = 1'b1;

    for (int extra = 0; extra < 16; extra++) begin
      nrc_nco_track next = running.copy();
      int           score;
      next.advance_to(running.word + extra + 1);
      score = good_missing(int'((next.bits + plan.data_offset) % 8));
      if (score > best) begin
        best = score;
        best_extra = extra;
      end
    end
    running.advance_to(running.word + best_extra);

    plan.start_index  = track.bits;
    plan.data_index   = data_index;
    plan.end_index    = running.bits;
    plan.sector_bits  = bits;
    plan.checked_bits = bits;
    plan.gate_rise    = rise;
    plan.gate_end     = running.word;
    after             = running;
    return plan;
  endfunction

  // READ_EARLY sector. The gate falls 24 to 72 bits after D, and SECTOR_BITS
  // lies either past F, which cuts the data, or up to 15 bits before F, which
  // cuts the pad. A dozen written bits follow the last delivered one and the
  // next preamble overlaps the rest of the sector. The detector sees that
  // overlap, so only bits more than 32 ahead of the end are compared with the
  // written data.
  function nrc_edge_plan plan_early(nrc_nco_track track, output nrc_nco_track after);
    nrc_edge_plan plan;
    longint       rise = track.word;
    longint       data_offset = data_offset_now();
    longint       data_index = track.bits + data_offset;
    nrc_nco_track running = track.copy();
    longint       end_index;
    int           bits;
    int           count;
    bit           cut = 1'b0;

    running.load(step, phase_preset);
    while (running.bits < data_index + 24) running.advance();

    // a fall whose bit index gives a missing cut alignment
    while (running.bits <= data_index + 72) begin
      if (!early_seen[1][running.bits%8]) begin
        cut = 1'b1;
        break;
      end
      running.advance();
    end
    if (!cut) begin
      running = track.copy();
      running.load(step, phase_preset);
      while (running.bits < data_index + 24) running.advance();
    end
    end_index = running.bits;

    if (cut) begin
      bits  = nrc_random::range(int'(end_index - data_index) + 1, LongestSector);
      count = int'(end_index - data_index);
    end else begin
      int back = nrc_random::range(0, 15);
      for (int j = 0; j < 8; j++) begin
        if (!early_seen[0][(end_index-j)%8]) begin
          back = j + 8 * nrc_random::range(0, 1);
          break;
        end
      end
      bits  = int'(end_index - data_index) - back;
      count = bits;
    end

    plan              = edge_plan(ExpectReadEarly, count + 12, 16);
    plan.start_index  = track.bits;
    plan.data_index   = data_index;
    plan.end_index    = end_index;
    plan.sector_bits  = bits;
    plan.checked_bits = (count > 32) ? count - 32 : 0;
    plan.gate_rise    = rise;
    plan.gate_end     = running.word;
    after             = running;
    note_early(plan);
    return plan;
  endfunction

  // Whole train from word rise on, the first SECTOR_BITS already written
  function void plan_train(longint rise, int first_bits);
    nrc_nco_track track = track_to(rise);
    int           turn = 0;

    while (turn < MinSectors || !all_seen()) begin
      nrc_nco_track after;
      nrc_edge_plan plan;
      bit           early = (turn % 3 == 2) && early_missing();

      if (turn >= MaxSectors) fail_test("the train ran out of sectors before every alignment");
      if (turn > 0 && early) begin
        plan = plan_early(track, after);
      end else begin
        int bits = (turn == 0) ? first_bits : good_length(track.bits + data_offset_now());
        plan = plan_good(track, bits, after);
      end
      train.push_back(plan);

      // one low word between gates
      track = after;
      track.advance();
      turn++;
    end
  endfunction

  // ===========================================================================
  // Placement and SECTOR_BITS writes during the train
  // ===========================================================================
  function void place_train();
    longint first = env.source.tail_word();
    env.source.add(train[0].gate_rise - lead_words - first, 1'b0);
    env.source.add(lead_words, 1'b1);
    foreach (train[i]) begin
      place_medium(train[i], train[i].gate_rise, train[i].gate_end);
      env.source.add(train[i].gate_end - train[i].gate_rise, 1'b1, 1'b1);
      if (i < train.size() - 1) env.source.add(1, 1'b1);
    end
    env.source.add(16, 1'b1);
  endfunction

  // SECTOR_BITS is latched at the start of an attempt, so the value of the
  // next sector is written eight words into the current one and must land
  // at least two words ahead of the next gate rise.
  task write_lengths();
    for (int i = 1; i < train.size(); i++) begin
      bit err;
      if (train[i].sector_bits == train[i-1].sector_bits) continue;
      while (env.word < train[i-1].gate_rise + 8) env.wait_words(1);
      env.apb.write(12'(nrc_off_sector_bits()), train[i].sector_bits, err);
      if (err) fail_test($sformatf("SECTOR_BITS write for sector %0d refused", i));
      if (env.word + 3 > train[i].gate_rise)
        fail_test($sformatf("SECTOR_BITS of sector %0d came too late, at word %0d", i, env.word));
      env.model.reg_write(nrc_off_sector_bits(), train[i].sector_bits);
    end
  endtask

  // ===========================================================================
  // Run
  // ===========================================================================
  virtual task body();
    longint rise;
    int     open_most = 0;
    int     shortest = 1 << 30;
    int     early = 0;
    int     cut = 0;

    load_case("eq_pr4_d20.txt");
    env.scoreboard.check_latency = 1'b1;
    gate_offset = 1.0 + real'($urandom % 6000) / 1000.0;

    // A long preamble keeps every attempt longer than the framer lags, so
    // that no more than four events wait in the queue.
    preamble_bits = 288;
    window_high = 400;
    sector_bits = nrc_random::range(8, LongestSector);
    program_datapath();
    program_undelayed_zone(nrc_random::range(1, 4));
    step = zone_step(zone);
    start_monitor();

    env.wait_quiet();
    rise = earliest_rise();
    plan_train(rise, sector_bits);
    place_train();
    fork
      write_lengths();
    join_none
    env.wait_packets(train.size());

    foreach (train[i]) begin
      int open = 0;
      check_outcome(i, train[i]);
      for (int j = 0; j < i; j++) if (last_words[j] >= train[i].gate_rise) open++;
      if (open > open_most) open_most = open;
      if (train[i].gate_end - train[i].gate_rise < shortest)
        shortest = int'(train[i].gate_end - train[i].gate_rise);
      if (train[i].expect_kind == ExpectReadEarly) begin
        early++;
        if (train[i].end_index < train[i].data_index + train[i].sector_bits) cut++;
      end
    end
    check_packet_counters();

    $display("end alignment train: zone %0d, %0d sectors, %0d READ_EARLY (%0d with the data cut)",
             zone, train.size(), early, cut);
    $display("end alignment train: shortest gate %0d words, %0d packets open at a rise at most",
             shortest, open_most + 1);
    report_latency();
  endtask

endclass

// =============================================================================
// Split sector resumed after an early wedge and ended by a second one
// =============================================================================
class nrc_test_split_resume_twice extends nrc_edge_test;

  int cases;

  // The first wedge is two words long and rises on the first word whose
  // first bit lies data_bits or more past D, inside the first part. The
  // attempt resumes on the word after it, the second wedge rises gap words
  // later and lasts second_words, and the read gate stays high for
  // tail_words after that.
  task run_case(int data_bits, int gap, int second_words, int tail_words);
    nrc_edge_plan        plan;
    nrc_nco_track        track;
    nrc_nco_track        from_start = new();
    nrc_packet           packet;
    longint              rise;
    longint              servo_rise;
    longint              resume_word;
    longint              second_rise;
    longint              gate_end;
    longint              data_offset;
    longint              suspend_index;
    longint              resume_index;
    longint              end_index;
    int                  count;
    int                  beats;
    logic         [ 7:0] keep;
    logic         [31:0] flags;
    int                  servo_early = 0;
    string               what;

    what = $sformatf(
        "zone %0d, wedge %0d bits into the data, gap %0d, second wedge %0d, tail %0d",
        zone,
        data_bits,
        gap,
        second_words,
        tail_words
    );
    env.wait_quiet();

    // bit indices of B, D, the suspend, B' and F
    data_offset = data_offset_now();
    rise = earliest_rise();
    track = track_to(rise);
    from_start.load(zone_step(zone), phase_preset);
    while (from_start.bits < data_offset + data_bits) from_start.advance();
    servo_rise    = rise + from_start.word;
    suspend_index = track.bits + from_start.bits;
    resume_word   = servo_rise + 2;
    second_rise   = resume_word + gap;
    gate_end      = second_rise + second_words + tail_words;
    from_start.advance_to(resume_word - rise);
    resume_index = track.bits + from_start.bits;
    from_start.advance_to(second_rise - rise);
    end_index        = track.bits + from_start.bits;

    plan             = edge_plan(ExpectServoEarly, sector_bits, pad_bits);
    plan.start_index = track.bits;
    plan.data_index  = track.bits + data_offset;
    plan.end_index   = end_index;
    plan.sector_bits = sector_bits;
    plan.servo_rise  = servo_rise;
    plan.servo_fall  = resume_word;
    if (suspend_index - plan.data_index >= split_bits)
      fail_test($sformatf("%s: the wedge lies past the first part", what));

    // gates over the whole sector
    if (rise - lead_words < env.source.tail_word())
      fail_test($sformatf("%s: gate rise at word %0d overlaps earlier words", what, rise));
    env.source.add(rise - lead_words - env.source.tail_word(), 1'b0);
    env.source.add(lead_words, 1'b1);
    place_medium(plan, rise, gate_end);
    env.source.add(servo_rise - rise, 1'b1, 1'b1);
    env.source.add(2, 1'b1, 1'b1, 1'b1);
    env.source.add(gap, 1'b1, 1'b1);
    env.source.add(second_words, 1'b1, 1'b1, 1'b1);
    env.source.add(tail_words, 1'b1, 1'b1);
    env.source.add(16, 1'b1);
    finish_plans();

    expect_index(rise, plan.start_index, "B", what);
    expect_index(servo_rise, suspend_index, "the suspend", what);
    expect_index(resume_word, resume_index, "B'", what);
    expect_index(second_rise, end_index, "F", what);

    // data bits D to the suspend, ended SERVO_EARLY
    packet = env.scoreboard.packets[$];
    count  = int'(suspend_index - plan.data_index);
    beats  = (count + 7) / 8;
    keep   = 8'((16'd1 << (count - 8 * (beats - 1))) - 16'd1);
    if (packet.data.size() != count || packet.beats != beats || packet.last_keep != keep)
      fail_test($sformatf(
                "%s: %0d bits in %0d beats, TKEEP %02x, expected %0d bits in %0d beats, TKEEP %02x",
                what,
                packet.data.size(),
                packet.beats,
                packet.last_keep,
                count,
                beats,
                keep
                ));

    // counters, flags and status
    foreach (env.scoreboard.packets[i]) begin
      if (env.scoreboard.packets[i].bad && env.scoreboard.packets[i].cause == CauseServoEarly)
        servo_early++;
    end
    env.reg_check(nrc_off_cause_count(CauseServoEarly), servo_early, {"CAUSE_COUNT4, ", what});
    check_with_model(nrc_off_cause_count(CauseServoEarly), {"CAUSE_COUNT4, ", what});
    flags = (32'd1 << nrc_irq_packet_shift()) | (32'd1 << nrc_irq_bad_shift());
    env.reg_check(nrc_off_irq_status(), flags, {"IRQ_STATUS, ", what});
    check_with_model(nrc_off_irq_status(), {"IRQ_STATUS, ", what});
    env.reg_write(nrc_off_irq_status(), flags);
    check_idle_status(what);
    $display("split_resume_twice: %s, rise %0d, D %0d, suspend %0d, B' %0d, F %0d", what, rise,
             plan.data_index, suspend_index, resume_index, end_index);
    cases++;
  endtask

  function void expect_index(longint word, longint index, string name, string what);
    longint reached = bits_through.exists(word - 1) ? bits_through[word-1] : -1;
    if (reached != index)
      fail_test($sformatf(
                "%s: %s planned at bit %0d, the model reached %0d", what, name, index, reached));
  endfunction

  task check_with_model(int unsigned addr, string what);
    env.reg_check(addr, env.model.reg_read(addr), what);
  endtask

  virtual task body();
    int gaps   [4] = '{1, 2, 3, 6};
    int seconds[4] = '{1, 2, 3, 8};

    load_case("eq_pr4_d20.txt");
    gate_offset = 1.0 + real'($urandom % 6000) / 1000.0;
    sector_bits = 400;
    split_bits  = 200;
    program_datapath();
    start_monitor();

    foreach (gaps[i]) begin
      foreach (seconds[j]) begin
        env.wait_quiet();
        program_undelayed_zone(nrc_random::range(0, Zones - 1));
        run_case(nrc_random::range(8, 180), gaps[i], seconds[j], ((i + j) % 2 == 0) ? 0 : 24);
      end
    end

    // a whole sector afterwards
    env.wait_quiet();
    split_bits = 0;
    program_sync();
    void'(good_sector());
    finish_plans();
    check_all_registers("after the split sectors");
    $display("split_resume_twice: %0d cases", cases);
  endtask

endclass
