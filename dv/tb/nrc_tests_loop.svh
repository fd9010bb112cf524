// =============================================================================
// nrc_tests_loop.svh : closed timing loop, acquisition, splits, loss of lock
// =============================================================================

// =============================================================================
// Closed-loop helpers
// =============================================================================
// Tests of one function (loss of lock, timeouts, gate drops) run in zones up
// to 10, where acquisition with the zone table is dependable at 30 dB. Split
// sectors also run in the top zone, whose delay line is the longest. The top
// zones are otherwise left to uc1_random, loop_response, acq_stats and the
// acquisition tests, which measure how well the loops perform there.
class nrc_loop_test extends nrc_test_base;

  real snr_db          = 30.0;
  int  settle_words    = 16;

  // run_sector explains and counts a failed sector instead of stopping
  bit  tolerate_errors = 1'b0;
  int  sectors_failed  = 0;

  // EPR4 taps, closed loops and every zone entry, at the SNR of +snr (the
  // design SNR of the taps unless a test sets another). The PR4 taps leave
  // bit errors at 26 dB even with the preset phase, so they are kept for the
  // floor record only. The mark may carry two errors because the first bits
  // after the load still see the phase error that the load left.
  task setup_loops(string case_name = "eq_epr4_d20.txt", string gains_name = "reset");
    void'($value$plusargs("snr=%f", snr_db));
    void'($value$plusargs("loop_gains=%s", gains_name));
    void'($value$plusargs("thresh_fraction=%f", threshold_fraction));
    env.log_words       = 1'b1;
    env.model.log_words = 1'b1;
    load_case(case_name);
    if (gains_name == "reset") reset_zone_table();
    else if (gains_name != "" && gains_name != "table") read_loop_gains(gains_name);
    read_zone_overrides();
    env.source.channel.snr_db = snr_db;
    tolerance = 2;
    program_datapath();
    program_loops();
  endtask

  // Windows, delays and gains of every zone at their register reset values,
  // as a freshly reset model holds them, so that a change of the reset
  // table reaches the tests that read with it
  function void reset_zone_table();
    nrc_model fresh = new();
    foreach (zone_table[z]) begin
      logic [31:0] cfg = fresh.reg_read(nrc_off_zone_cfg(z));
      logic [31:0] acq = fresh.reg_read(nrc_off_zone_acq(z));
      logic [31:0] trk = fresh.reg_read(nrc_off_zone_trk(z));
      zone_table[z][0]  = cfg[8];
      zone_table[z][1]  = cfg[15:12];
      zone_table[z][2]  = cfg[19:16];
      zone_table[z][3]  = cfg[27:24];
      zone_table[z][4]  = acq[7:0];
      zone_table[z][5]  = acq[12:8];
      zone_table[z][6]  = acq[23:16];
      zone_table[z][7]  = acq[28:24];
      zone_table[z][8]  = trk[7:0];
      zone_table[z][9]  = trk[12:8];
      zone_table[z][10] = trk[23:16];
      zone_table[z][11] = trk[28:24];
      refine_table[z]   = cfg[30:28];
    end
  endfunction

  static function int field_count(string line);
    int count = 0;
    bit blank = 1'b1;
    for (int i = 0; i < line.len(); i++) begin
      bit space = line[i] == " " || line[i] == "\t" || line[i] == "\n" || line[i] == "\r";
      if (!space && blank) count++;
      blank = space;
    end
    return count;
  endfunction

  // Zone settings from a file of lines "zone KP EP KI EI KP EP KI EI", the
  // acquisition then the tracking gains as loop_gains.py writes them, in
  // place of the gain columns of the zone table. Two more fields, WIN32 and
  // WIN_COUNT, replace the zone's windows as well, a third one its DELAY and
  // a fourth one its REFINE. The reset values of
  // ZONE_ACQz and ZONE_TRKz are zero, so a test always programs its gains.
  // An exponent may be written as -16 to -1 or as its five-bit code, and is
  // kept as the code, because a negative int would fill every bit above its
  // field once it is shifted into the register word.
  function void read_loop_gains(string name);
    string path = {case_dir, "/", name};
    int    file = $fopen(path, "r");
    int    rows = 0;
    string line;
    if (file == 0) fail_test($sformatf("cannot open %s", path));
    while ($fgets(
        line, file
    ) != 0) begin
      int z;
      int fields[12];
      int count;
      if (line.len() == 0 || line[0] == "#") continue;
      count = field_count(line);
      if (count == 0) continue;
      if (count == 9)
        void'($sscanf(
            line,
            "%d %d %d %d %d %d %d %d %d",
            z,
            fields[0],
            fields[1],
            fields[2],
            fields[3],
            fields[4],
            fields[5],
            fields[6],
            fields[7]
        ));
      else if (count >= 11 && count <= 13)
        void'($sscanf(
            line,
            "%d %d %d %d %d %d %d %d %d %d %d %d %d",
            z,
            fields[0],
            fields[1],
            fields[2],
            fields[3],
            fields[4],
            fields[5],
            fields[6],
            fields[7],
            fields[8],
            fields[9],
            fields[10],
            fields[11]
        ));
      else fail_test($sformatf("%s: %0d fields in a row", path, count));
      if (z < 0 || z >= Zones) fail_test($sformatf("%s: zone %0d out of range", path, z));
      for (int i = 0; i < 8; i += 2) begin
        int mantissa = fields[i];
        int exponent = fields[i+1];
        if (mantissa < 0 || mantissa > 255 || exponent < -16 || exponent > 31)
          fail_test($sformatf("%s: zone %0d gain %0d %0d beyond its fields", path, z, mantissa,
                              exponent));
        zone_table[z][4+i] = mantissa;
        zone_table[z][5+i] = exponent & 31;
      end
      if (count >= 11) begin
        if (fields[8] < 0 || fields[8] > 1 || fields[9] < 0 || fields[9] > 15)
          fail_test($sformatf("%s: zone %0d WIN32 %0d WIN_COUNT %0d", path, z, fields[8],
                              fields[9]));
        zone_table[z][0] = fields[8];
        zone_table[z][1] = fields[9];
      end
      if (count >= 12) begin
        if (fields[10] < 0 || fields[10] > 12)
          fail_test($sformatf("%s: zone %0d DELAY %0d", path, z, fields[10]));
        zone_table[z][3] = fields[10];
      end
      if (count == 13) begin
        if (fields[11] < 0 || fields[11] > 7)
          fail_test($sformatf("%s: zone %0d REFINE %0d", path, z, fields[11]));
        refine_table[z] = fields[11];
      end
      rows++;
    end
    $fclose(file);
    if (rows != Zones) fail_test($sformatf("%s: %0d zone rows, expected %0d", path, rows, Zones));
  endfunction

  // Window and delay fields of one zone from +zone_windows=z,WIN32,WIN_COUNT
  // and +zone_delay=z,DELAY, for trials of the load fit, and REFINE of
  // every zone from +refine=K
  function void read_zone_overrides();
    string text;
    int    z;
    int    win32;
    int    count;
    int    delay;
    int    refine;
    if ($value$plusargs("refine=%d", refine)) begin
      if (refine < 0 || refine > 7) fail_test($sformatf("+refine=%0d is not a REFINE", refine));
      foreach (refine_table[i]) refine_table[i] = refine;
    end
    if ($value$plusargs("zone_windows=%s", text)) begin
      if ($sscanf(text, "%d,%d,%d", z, win32, count) != 3 || z < 0 || z >= Zones)
        fail_test($sformatf("+zone_windows=%s is not zone,WIN32,WIN_COUNT", text));
      zone_table[z][0] = win32;
      zone_table[z][1] = count;
    end
    if ($value$plusargs("zone_delay=%s", text)) begin
      if ($sscanf(text, "%d,%d", z, delay) != 2 || z < 0 || z >= Zones || delay > 12)
        fail_test($sformatf("+zone_delay=%s is not zone,DELAY", text));
      zone_table[z][3] = delay;
    end
  endfunction

  function real random_offset(real limit);
    return limit * (2.0 * nrc_random::uniform() - 1.0);
  endfunction

  // ===========================================================================
  // Model observables against the written truth
  // ===========================================================================
  function void loads_of(nrc_sector_plan plan, output nrc_load_t found[$]);
    found = {};
    foreach (env.model.loads[i]) begin
      if (env.model.loads[i].word >= plan.gate_rise && env.model.loads[i].word <= plan.gate_end)
        found.push_back(env.model.loads[i]);
    end
  endfunction

  // Effective sampling instant of a bit at NCO position p of its word. The
  // interpolator works at p truncated to 1/32 sample.
  static function real instant_of(longint word, longint position);
    return 8.0 * real'(word) + real'(position >> (StepFrac - 5)) / 32.0;
  endfunction

  // Position of an instant in written bit cells, relative to the sampling
  // point the equalizer was designed for. After a wedge the cells count from
  // the resync preamble, and past a phase step from the shifted part.
  function real written_cell(nrc_sector_plan plan, real instant);
    real origin = plan.start_time;
    real cells;
    if (plan.servo_rise >= 0 && instant >= 8.0 * plan.servo_rise) origin = plan.resync_time;
    cells = (instant - origin) / plan.samples_per_bit - eq_case.phase;
    if (plan.step_bit >= 0 && cells - plan.step_shift >= real'(plan.step_bit) - 0.5)
      cells -= plan.step_shift;
    return cells;
  endfunction

  static function real cell_error(real cells);
    return cells - $floor(cells + 0.5);
  endfunction

  static function real magnitude(real value);
    return (value < 0.0) ? -value : value;
  endfunction

  // Sampling instants of the bits of words first to last, from the model's
  // word log
  function void instants_of(longint first, longint last, output longint first_bit,
                            output real instants[$]);
    instants  = {};
    first_bit = -1;
    foreach (env.model.word_log[i]) begin
      nrc_word_obs_t entry = env.model.word_log[i];
      if (entry.word < first || entry.word > last) continue;
      if (first_bit < 0) first_bit = entry.first_bit;
      if (entry.first_bit != first_bit + instants.size())
        fail_test($sformatf("model word log skips bits at word %0d", entry.word));
      for (int k = 0; k < entry.count; k++) begin
        longint position = longint'(entry.phase) + k * longint'(entry.step);
        instants.push_back(instant_of(entry.word, position));
      end
    end
  endfunction

  function int state_of_word(longint word);
    foreach (env.model.word_log[i]) begin
      if (env.model.word_log[i].word == word) return env.model.word_log[i].state;
    end
    fail_test($sformatf("word %0d is not in the model word log", word));
    return -1;
  endfunction

  // Every bit from settle_words after the load to the end of the written part
  // samples the next written bit, so the NCO produced exactly as many bits as
  // were written over that stretch. Returns 0 with a reason when a bit
  // slipped, and the largest phase error seen.
  function bit follows_written(nrc_sector_plan plan, nrc_load_t load, longint last_word,
                               int unsigned written_bits, output real worst, output string reason);
    longint first_bit;
    real    instants    [$];
    int     offset;
    int     counted = 0;

    worst  = 0.0;
    reason = "";
    instants_of(load.word + settle_words, last_word, first_bit, instants);
    if (instants.size() == 0) begin
      reason = "no bits after the load";
      return 1'b0;
    end

    // bit i counts from the first bit settle_words after the load
    offset = int'($floor(written_cell(plan, instants[0]) + 0.5));
    foreach (instants[i]) begin
      real cells = written_cell(plan, instants[i]);
      int  written = int'($floor(cells + 0.5));
      if (written >= int'(written_bits)) break;
      if (written != offset + i) begin
        reason = $sformatf("bit %0d slipped to written bit %0d", i, written);
        return 1'b0;
      end
      if (magnitude(cell_error(cells)) > worst) worst = magnitude(cell_error(cells));
      counted++;
    end
    if (counted < 64) begin
      reason = $sformatf("only %0d bits checked for slips", counted);
      return 1'b0;
    end
    return 1'b1;
  endfunction

  function real check_no_slip(nrc_sector_plan plan, nrc_load_t load, longint last_word,
                              int unsigned written_bits, string what);
    real   worst;
    string reason;
    if (!follows_written(plan, load, last_word, written_bits, worst, reason))
      fail_test($sformatf("%s: %s", what, reason));
    return worst;
  endfunction

  // Written preamble bit sampled first by the load word, and the phase and
  // frequency errors the load left. The load word runs at S, and the load's
  // B and F set the step from the next slot on.
  function void load_errors(nrc_sector_plan plan, nrc_load_t load, output real load_bit,
                            output real phase_error, output real frequency_error);
    real    instant = instant_of(load.word, load.phase);
    real    cells = written_cell(plan, instant);
    longint after = longint'(load.step_after);
    load_bit = cells + eq_case.phase;
    phase_error = cell_error(cells);
    frequency_error = (real'(after) / real'(1 << StepFrac) - plan.samples_per_bit) /
        plan.samples_per_bit;
  endfunction

  // Phase error of the first bit of a word, from the model's word log
  function bit word_phase_error(nrc_sector_plan plan, longint word, output real error);
    error = 0.0;
    foreach (env.model.word_log[i]) begin
      nrc_word_obs_t entry = env.model.word_log[i];
      if (entry.word != word || entry.count == 0) continue;
      error = cell_error(written_cell(plan, instant_of(entry.word, entry.phase)));
      return 1'b1;
    end
    return 1'b0;
  endfunction

  // Errors around a refinement: the phase of the first bit of word w_R,
  // which the kick does not move, that of word w_R + 1, and the step error
  // from slot s_R + 1 on. Returns 0 for a load that was not refined.
  function bit refine_errors(nrc_sector_plan plan, nrc_load_t load, output real phase_before,
                             output real phase_after, output real frequency_error);
    real after = real'(load.refine_step_after) / real'(1 << StepFrac);
    phase_before = 0.0;
    phase_after = 0.0;
    frequency_error = 0.0;
    if (!load.refined) return 1'b0;
    if (!word_phase_error(plan, load.refine_word, phase_before)) return 1'b0;
    if (!word_phase_error(plan, load.refine_word + 1, phase_after)) return 1'b0;
    frequency_error = (after - plan.samples_per_bit) / plan.samples_per_bit;
    return 1'b1;
  endfunction

  // ===========================================================================
  // Failed attempts
  // ===========================================================================
  // Phase error of every bit from the load word to last_word, against the
  // written bit that the first bit of the load word samples plus the bit
  // count. An error past half a bit is a slip.
  function void phase_track(nrc_sector_plan plan, nrc_load_t load, longint last_word,
                            output int first_written, output real errors[$]);
    longint first_bit;
    real    instants [$];
    errors = {};
    first_written = 0;
    instants_of(load.word, last_word, first_bit, instants);
    if (instants.size() == 0) return;
    first_written = int'($floor(written_cell(plan, instants[0]) + 0.5));
    foreach (instants[i]) errors.push_back(written_cell(plan, instants[i]) - (first_written + i));
  endfunction

  // Shift of the delivered data against the written data with the fewest
  // errors, for a mark taken at the wrong place
  function int best_shift(nrc_packet packet, nrc_sector_plan plan, output int errors);
    int shift = 0;
    errors = -1;
    for (int s = -4; s <= 4; s++) begin
      int count = 0;
      int compared = 0;
      foreach (packet.data[k]) begin
        if (k + s < 0 || k + s >= plan.data.size()) continue;
        count += packet.data[k] != plan.data[k+s];
        compared++;
      end
      if (compared > 0 && (errors < 0 || count < errors)) begin
        errors = count;
        shift  = s;
      end
    end
    return shift;
  endfunction

  // Per word from the load on: state, mean phase error, step error, the
  // phase-detector sum and the VGA code
  function void trace_words(nrc_sector_plan plan, nrc_load_t load, int first_written,
                            const ref real errors[$]);
    int index = 0;
    foreach (env.model.word_log[i]) begin
      nrc_word_obs_t entry = env.model.word_log[i];
      real           sum = 0.0;
      real           step;
      if (entry.word < load.word || entry.word > plan.gate_end) continue;
      for (int k = 0; k < entry.count && index < errors.size(); k++) sum += errors[index++];
      step = real'(entry.step) / real'(1 << StepFrac);
      $display(
          "TRACE word %0d state %0d data bit %0d phase %.3f step %.4f %% freq %0d M %0d VGA %0d",
          entry.word - load.word, entry.state,
          first_written + index - entry.count - int'(plan.writer.data_start),
          entry.count > 0 ? sum / entry.count : 0.0,
          100.0 * (step - plan.samples_per_bit) / plan.samples_per_bit, entry.freq,
          entry.phase_sum, entry.vga);
    end
  endfunction

  // verdict of the last attempt explained
  string attempt_verdict;

  // One line per failed attempt: the load, the worst phase error after it,
  // any slip, the mark and the errors, with the phase at the first error.
  // With the PR4 taps at 26 dB a static phase error of 0.05 bit already
  // gives bit errors (floor_preset +phase_offset), so an error at more than
  // 0.08 bit is put down to the phase.
  function bit explain_attempt(nrc_sector_plan plan, nrc_packet packet, string what,
                               bit failed = 1'b0);
    nrc_load_t found            [$];
    real       errors           [$];
    int        first_written;
    int        data_start;
    int        data_end;
    int        wrong = 0;
    int        first_wrong = -1;
    int        shift;
    int        shifted_errors;
    real       worst = 0.0;
    int        worst_bit = 0;
    int        slip_bit = 0;
    bit        slipped = 1'b0;
    bit        slip_in_data;
    real       at_error = 0.0;
    real       load_bit;
    real       phase_error;
    real       frequency_error;
    string     line;
    string     verdict;

    data_start = plan.writer.data_start;
    data_end   = data_start + plan.data.size();
    foreach (plan.data[k]) begin
      bit bad_bit = k >= packet.data.size() || packet.data[k] != plan.data[k];
      if (bad_bit && first_wrong < 0) first_wrong = k;
      wrong += bad_bit;
    end
    attempt_verdict = "";
    if (!failed && !packet.bad && packet.data.size() == plan.data.size() && wrong == 0) return 1'b0;

    line = $sformatf(
        "EXPLAIN %s, offset %.3f %%, gate %.2f bits",
        what,
        100.0 * plan.frequency_offset,
        plan.gate_offset
    );
    loads_of(plan, found);
    if (found.size() != 1) begin
      attempt_verdict = $sformatf("%0d loads", found.size());
      $display("%s: %s", line, attempt_verdict);
      return 1'b1;
    end

    // phase from the load to the last data bit
    load_errors(plan, found[0], load_bit, phase_error, frequency_error);
    phase_track(plan, found[0], plan.gate_end, first_written, errors);
    foreach (errors[i]) begin
      int written = first_written + i;
      if (written >= data_end) break;
      if (magnitude(errors[i]) > worst) begin
        worst     = magnitude(errors[i]);
        worst_bit = written - data_start;
      end
      if (!slipped && magnitude(errors[i]) > 0.5) begin
        slipped  = 1'b1;
        slip_bit = written - data_start;
      end
      if (first_wrong >= 0 && written == data_start + first_wrong) at_error = errors[i];
    end
    shift = best_shift(packet, plan, shifted_errors);

    // A slip inside the data shifts every later bit, so the best shift of a
    // long tail says nothing about the mark.
    slip_in_data = slipped && slip_bit >= 0;

    line = {line, $sformatf(", load at preamble bit %.1f", load_bit)};
    line = {
      line, $sformatf(", phase %.3f bit, step %.4f %%", phase_error, 100.0 * frequency_error)
    };
    line = {line, $sformatf(", worst phase %.3f bit at data bit %0d", worst, worst_bit)};
    line = {line, slipped ? $sformatf(", slip at data bit %0d", slip_bit) : ", no slip"};
    if (packet.bad) line = {line, $sformatf(", packet %s", cause_name(packet.cause))};
    else if (shift != 0 && slip_in_data) line = {line, $sformatf(", data %0d bits off", shift)};
    else if (shift != 0) line = {line, $sformatf(", mark %0d bits off", shift)};
    else line = {line, ", mark found"};
    line = {line, $sformatf(", %0d bit errors", wrong)};
    if (first_wrong >= 0)
      line = {line, $sformatf(" from data bit %0d at phase %.3f bit", first_wrong, at_error)};

    if (packet.bad && packet.cause == 2 && slipped) verdict = "slip before the mark";
    else if (packet.bad) verdict = "bad packet";
    else if (slip_in_data) verdict = "phase slip";
    else if (shift != 0) verdict = "mark taken at the wrong bit";
    else if (slipped) verdict = "phase slip";
    else if (magnitude(at_error) > 0.08) verdict = "phase excursion";
    else verdict = "noise error at a small phase error";
    attempt_verdict = verdict;
    $display("%s: %s", line, verdict);
    if ($test$plusargs("trace_phase")) trace_words(plan, found[0], first_written, errors);
    return 1'b1;
  endfunction

  // ===========================================================================
  // Records for dv/scripts/ber_float.py
  // ===========================================================================
  function void write_channel_line(int file, int record_zone);
    $fwrite(file, "channel target %0d,%0d,%0d,%0d unit %0d density %.4f amplitude %.4f",
            eq_case.target[0], eq_case.target[1], eq_case.target[2], eq_case.target[3],
            eq_case.unit, eq_case.density, eq_case.amplitude);
    $fwrite(file, " snr %.4f design_snr %.4f phase %.4f postcoder %0d zone %0d delay %0d taps ",
            env.source.channel.snr_db, eq_case.snr, eq_case.phase, postcoder, record_zone,
            eq_case.delay);
    $fwrite(file, "%0d", eq_case.taps[0]);
    for (int i = 1; i < Taps; i++) $fwrite(file, ",%0d", eq_case.taps[i]);
    $fwrite(file, "\n");
  endfunction

  // The unquantized AFE samples recorded over the sector go with it.
  function void write_sector(int file, int index, nrc_sector_plan plan, nrc_packet packet);
    real recorded[$] = env.source.afe.recorded;
    $fwrite(file, "sector %0d spb %.12f start %.6f data_first %0d zone %0d\n", index,
            plan.samples_per_bit, plan.start_time, plan.writer.data_start, plan.zone);
    $fwrite(file, "nrz ");
    foreach (plan.writer.nrz[i]) $fwrite(file, "%0d", plan.writer.nrz[i]);
    $fwrite(file, "\ndata ");
    foreach (plan.data[i]) $fwrite(file, "%0d", plan.data[i]);
    $fwrite(file, "\nfixed ");
    foreach (packet.data[i]) $fwrite(file, "%0d", packet.data[i]);
    $fwrite(file, "\nsamples %0d", env.source.afe.record_first);
    foreach (recorded[i]) $fwrite(file, " %.5f", recorded[i]);
    $fwrite(file, "\n");
  endfunction

  // ===========================================================================
  // Sector end
  // ===========================================================================
  // Bit index of every written bit the NCO sampled while the gate was high,
  // from the model's word log
  function void written_index(nrc_sector_plan plan, output longint index[int]);
    longint first_bit;
    real    instants [$];
    index.delete();
    instants_of(plan.gate_rise, plan.gate_end, first_bit, instants);
    foreach (instants[i]) begin
      int written = int'($floor(written_cell(plan, instants[i]) + 0.5));
      if (!index.exists(written)) index[written] = first_bit + i;
    end
  endfunction

  // The last data bits and the pad of a sector, with their bit indices, the
  // detector block that holds them, the end index and the EPR4 sample each
  // written bit gives
  function void trace_tail(nrc_sector_plan plan, nrc_packet packet, int bits);
    longint index                               [int];
    int     start = plan.writer.data_start;
    int     last = start + plan.data.size() - 1;
    longint end_index = -1;
    int     target                              [4] = eq_case.target;

    written_index(plan, index);
    foreach (env.model.word_log[i]) begin
      if (env.model.word_log[i].word == plan.gate_end) end_index = env.model.word_log[i].first_bit;
    end
    $display("TAIL mark at bit %0d, data bit 0 at bit %0d, last data bit %0d at bit %0d",
             index.exists(plan.writer.sync_start) ? index[plan.writer.sync_start] : -1,
             index.exists(start) ? index[start] : -1, plan.data.size() - 1, index.exists(last
             ) ? index[last] : -1);
    $display("TAIL pad of %0d bits from written bit %0d, gate falls at word %0d, end index %0d",
             plan.writer.nrz.size() - last - 1, last + 1, plan.gate_end, end_index);
    for (int w = last - bits + 1; w <= last + 12 && w < plan.writer.nrz.size(); w++) begin
      int     q = 0;
      longint at = index.exists(w) ? index[w] : -1;
      string  got = "-";
      for (int t = 0; t < 4; t++) begin
        if (w - t >= 0) q += target[t] * (plan.writer.nrz[w-t] ? 1 : -1);
      end
      if (w <= last && w - start < packet.data.size()) got = $sformatf("%0d", packet.data[w-start]);
      $display("TAIL %s bit %0d index %0d block %0d window bit %0d coded %0d nrz %0d q %2d got %s",
               w <= last ? "data" : "pad ", w - start, at, at >>> 5, (at & 31) + 16,
               plan.writer.coded[w-plan.writer.sync_start], plan.writer.nrz[w], q, got);
    end
  endfunction

  // ===========================================================================
  // Registers after a sector
  // ===========================================================================
  task check_with_model(int unsigned addr, string what);
    env.reg_check(addr, env.model.reg_read(addr), what);
  endtask

  task check_loop_registers(string what);
    check_idle_status(what);
    check_with_model(nrc_off_freq_int(), {"FREQ_INT ", what});
    check_with_model(nrc_off_nco_step(), {"NCO_STEP ", what});
    check_with_model(nrc_off_load_phase(), {"LOAD_PHASE ", what});
    check_with_model(nrc_off_load_mag(), {"LOAD_MAG ", what});
    check_with_model(nrc_off_vga_dc(), {"VGA_DC ", what});
  endtask

  // FREQ_INT against the frequency written, in parts of the bit rate
  task check_frequency(nrc_sector_plan plan, real tolerance, string what);
    logic [31:0] data;
    real         held;
    real         error;
    env.reg_read(nrc_off_freq_int(), data);
    held  = real'(zone_step(zone)) / real'(1 << StepFrac) + real'($signed(data)) / real'(1 << 30);
    error = (held - plan.samples_per_bit) / plan.samples_per_bit;
    $display("%s: FREQ_INT 0x%08x, step error %.4f %%", what, data, 100.0 * error);
    if (magnitude(error) > tolerance)
      fail_test($sformatf("%s: held step is %.4f %% off the written rate", what, 100.0 * error));
  endtask

  // ===========================================================================
  // One sector with its load checks
  // ===========================================================================
  // Runs a whole sector and checks that exactly one load served it, after a
  // start that kept the frequency or not as the flag says, and that no bit
  // slipped. Whether the load then kept it depends on FREQ_TOL. Returns the
  // load.
  task run_sector(nrc_sector_plan plan, string what, output nrc_load_t load,
                  input bit keep_log = 1'b0);
    nrc_load_t found           [$];
    bit        held;
    real       load_bit;
    real       phase_error;
    real       frequency_error;
    real       worst;
    string     report;

    held = env.expected_freq_valid() && !preset_on_read;
    if (tolerate_errors) plan.expect_kind = ExpectAny;
    schedule(plan);
    env.wait_packets(plans.size());
    sectors_failed += explain_attempt(plan, env.scoreboard.packets[$], what);
    finish_plans();
    loads_of(plan, found);
    if (found.size() != 1) fail_test($sformatf("%s: %0d loads in the sector", what, found.size()));
    load = found[0];
    if (load.start_held != held)
      fail_test($sformatf("%s: start held %0d, expected %0d", what, load.start_held, held));
    load_errors(plan, load, load_bit, phase_error, frequency_error);
    if (tolerate_errors)
      void'(follows_written(plan, load, plan.gate_end, plan.writer.nrz.size(), worst, report));
    else worst = check_no_slip(plan, load, plan.gate_end, plan.writer.nrz.size(), what);
    report = $sformatf("%s: load at preamble bit %.1f", what, load_bit);
    report = {report, $sformatf(", phase error %.3f bit", phase_error)};
    report = {report, $sformatf(", step error %.4f %%", 100.0 * frequency_error)};
    report = {report, $sformatf(", worst phase %.3f bit", worst)};
    if (held) report = {report, load.held ? ", held" : ", held start, measured"};
    $display("%s", report);
    check_loop_registers(what);
    if (!keep_log) env.model.word_log.delete();
  endtask

endclass

// =============================================================================
// Use case: random sectors over every zone
// =============================================================================
class nrc_test_uc1_random extends nrc_loop_test;

  string case_name = "eq_epr4_d20.txt";
  string gains_name = "reset";
  real use_snr = 26.0;

  // sectors recorded for the floating-point receiver
  int    checked_index[$];
  int    checked_zone[$];
  int    checked_errors[$];
  string checked_verdict[$];

  static function bit noise_verdict(string verdict);
    return verdict == "noise error at a small phase error" || verdict == "phase excursion";
  endfunction

  // Runs ber_float.py on the recorded sectors and prints its errors beside
  // the fixed-point ones, a line a sector. Leaves the verdict of the test
  // to the sectors themselves.
  task float_report(string record);
    string sectors_file = {record, ".sectors"};
    string line;
    int    file;
    int    status;
    int    found = 0;
    int    float_erred = 0;

    if (checked_index.size() == 0) begin
      $display("FLOAT no sector failed by bit errors alone, nothing to check");
      return;
    end
    void'($system({"rm -f ", sectors_file}));
    status = $system(
        $sformatf(
            "python3 dv/scripts/ber_float.py %s --result %s.result --sectors %s > %s.log 2>&1",
            record,
            record,
            sectors_file,
            record
        )
    );
    file = $fopen(sectors_file, "r");
    if (file == 0)
      fail_test($sformatf(
                "ber_float.py gave no sector list (status %0d, see %s.log)", status, record));
    forever begin
      int index;
      int fixed_errors;
      int float_errors;
      int design_errors;
      int at = 0;
      if ($fgets(line, file) == 0) break;
      if ($sscanf(
              line,
              "sector %d fixed %d float %d design %d",
              index,
              fixed_errors,
              float_errors,
              design_errors
          ) != 4)
        fail_test({"ber_float.py sector line unreadable: ", line});
      if (found >= checked_index.size() || index != checked_index[found])
        fail_test($sformatf("ber_float.py reports sector %0d out of order", index));
      if (fixed_errors != checked_errors[found])
        fail_test($sformatf(
                  "sector %0d: ber_float.py counts %0d fixed-point errors, the testbench %0d",
                  index,
                  fixed_errors,
                  checked_errors[found]
                  ));
      while (at < line.len() && line[at] != "|") at++;
      $display("FLOAT sector %0d, zone %0d, %s: %s", index, checked_zone[found],
               checked_verdict[found], line.substr(at + 2, line.len() - 2));
      float_erred += float_errors > 0;
      found++;
    end
    $fclose(file);
    if (found != checked_index.size())
      fail_test($sformatf(
                "ber_float.py reports %0d of %0d recorded sectors", found, checked_index.size()));
    $display("FLOAT %0d sectors checked, the floating-point receiver errs in %0d of them", found,
             float_erred);
  endtask

  virtual task body();
    int        sectors = 32;
    int        order          [$];
    real       offset;
    nrc_load_t load;
    nrc_packet packet;
    longint    bits = 0;
    longint    bit_errors = 0;
    int        trace = -1;
    real       tail_snr = 0.0;
    int        tail_last = 0;
    int        tail_other = 0;
    int        fixed_zone = -1;
    real       fixed_offset;
    real       fixed_gate;
    bit        offset_given;
    bit        gate_given;
    bit        float_check;
    int        run_length = 1;
    bit        new_offset;
    string     directory = "build/ber";
    string     record;
    int        record_file;

    // one zone, offset (%) and gate (bits) for every sector, for a case
    // found by a random run
    void'($value$plusargs("uc1_zone=%d", fixed_zone));
    offset_given = $value$plusargs("uc1_offset=%f", fixed_offset);
    gate_given = $value$plusargs("uc1_gate=%f", fixed_gate);
    if (fixed_zone >= Zones) fail_test($sformatf("+uc1_zone=%0d out of range", fixed_zone));

    void'($value$plusargs("sectors=%d", sectors));
    void'($value$plusargs("uc1_run=%d", run_length));
    new_offset = $test$plusargs("uc1_new_offset");
    if ($test$plusargs("uc1_preset")) preset_on_read = 1'b1;
    if (run_length < 1) fail_test($sformatf("+uc1_run=%0d must be 1 or more", run_length));
    void'($value$plusargs("trace_sector=%d", trace));
    void'($value$plusargs("tail_snr=%f", tail_snr));
    tolerate_errors = $test$plusargs("keep_going");
    float_check = $test$plusargs("float_check");
    snr_db = use_snr;
    setup_loops(case_name, gains_name);
    env.scoreboard.check_latency = 1'b1;
    // zones in runs of run_length sectors, every zone in the first runs
    for (int z = 0; z < Zones; z++) order.push_back(z);
    order.shuffle();
    while (order.size() * run_length < sectors) order.push_back(nrc_random::range(0, Zones - 1));
    if (run_length > 1) begin
      int runs[$] = order;
      order.delete();
      foreach (runs[r]) for (int k = 0; k < run_length; k++) order.push_back(runs[r]);
    end
    if (fixed_zone >= 0) foreach (order[i]) order[i] = fixed_zone;

    if (float_check) begin
      void'($value$plusargs("ber_dir=%s", directory));
      void'($system($sformatf("mkdir -p %s", directory)));
      record = $sformatf("%s/uc1_s%0d.txt", directory, seed);
      record_file = $fopen(record, "w");
      if (record_file == 0) fail_test($sformatf("cannot write %s", record));
      write_channel_line(record_file, -1);
    end

    // A zone keeps its frequency offset while it is read, as a spindle would,
    // unless every sector is written with its own offset
    for (int i = 0; i < sectors; i++) begin
      nrc_sector_plan plan;
      string          what;

      env.wait_quiet();
      sector_bits = nrc_random::range(512, 4096);
      program_sync();
      if (i == 0 || order[i] != zone || new_offset) begin
        if (i == 0 || order[i] != zone) select_loop_zone(order[i]);
        offset = offset_given ? fixed_offset / 100.0 : random_offset(0.004);
      end
      plan = loop_plan(ExpectGood, offset, gate_given ? fixed_gate : random_offset(8.0));
      plan.writer = new_writer(sector_bits);

      // noise raised over the last 64 data bits and the pad
      if (tail_snr > 0.0) begin
        plan.noise_bit = plan.writer.data_start + sector_bits - 64;
        plan.noise_snr = tail_snr;
      end
      what = $sformatf("sector %0d, zone %0d, %.3f %%", i, zone, 100.0 * offset);
      what = {what, $sformatf(", gate %.2f bits, %0d bits", plan.gate_offset, sector_bits)};
      if (i == trace) env.model.word_log.delete();
      env.source.afe.recorded.delete();
      env.source.afe.record_on = float_check;
      run_sector(plan, what, load, i == trace);
      env.source.afe.record_on = 1'b0;
      packet = env.scoreboard.packets[$];

      // keep the samples of a sector failed by bit errors alone
      if (float_check && noise_verdict(attempt_verdict)) begin
        int wrong = 0;
        foreach (plan.data[k]) wrong += k >= packet.data.size() || packet.data[k] != plan.data[k];
        write_sector(record_file, i, plan, packet);
        checked_index.push_back(i);
        checked_zone.push_back(zone);
        checked_errors.push_back(wrong);
        checked_verdict.push_back(attempt_verdict);
      end
      env.source.afe.recorded.delete();
      if (i == trace) trace_tail(plan, packet, 12);
      foreach (plan.data[k]) begin
        bit wrong = k >= packet.data.size() || packet.data[k] != plan.data[k];
        bit_errors += wrong;
        if (k >= plan.data.size() - 2) tail_last += wrong;
        else if (k >= plan.data.size() - 64) tail_other += wrong;
      end
      bits += plan.data.size();
    end
    if (tail_snr > 0.0)
      $display(
          "UC1_TAIL snr %.1f errors in the last 2 data bits %0d of %0d, in the 62 before %0d of %0d",
          tail_snr,
          tail_last,
          2 * sectors,
          tail_other,
          62 * sectors
      );
    $display("UC1 sectors %0d failed %0d snr %.1f data_bits %0d bit_errors %0d", sectors,
             sectors_failed, snr_db, bits, bit_errors);
    report_latency();
    if (float_check) begin
      $fclose(record_file);
      float_report(record);
    end
    if (sectors_failed > 0)
      fail_test($sformatf("%0d of %0d sectors failed", sectors_failed, sectors));
  endtask

endclass

// =============================================================================
// Use case one with the PR4 target
// =============================================================================
// The PR4 taps leave bit errors at 26 dB even at the right phase, so these
// sectors are read at 30 dB, the design SNR of the taps. The zone table
// keeps its reset values, which are the ones the latency bound is given for.
class nrc_test_uc1_pr4 extends nrc_test_uc1_random;

  function new();
    case_name  = "eq_pr4_d20.txt";
    gains_name = "reset";
    use_snr    = 30.0;
  endfunction

endclass

// =============================================================================
// Preamble phase at exactly half a bit
// =============================================================================
class nrc_test_half_bit_phase extends nrc_loop_test;

  // First load of a copy of the model over a noiseless copy of the sector,
  // with the gate rising at word 40
  function bit dry_load(nrc_sector_plan plan, int unsigned adjust, output nrc_load_t load);
    nrc_model   model = new();
    nrc_channel channel = new();
    nrc_afe     afe;
    longint     rise = 40;

    foreach (env.model.regs[addr]) model.reg_write(addr, env.model.regs[addr]);
    model.reg_write(nrc_off_phase_adj(), adjust);
    channel.samples_per_bit = plan.samples_per_bit;
    channel.pw50_per_bit    = eq_case.density;
    channel.amplitude       = eq_case.amplitude;
    channel.noise_on        = 1'b0;
    channel.level           = env.source.channel.level;
    channel.place(plan.writer.nrz, plan.start_time - 8.0 * real'(plan.gate_rise - rise));
    afe = new(channel);

    for (longint w = 0; w < rise + 200; w++) begin
      logic [47:0] adc;
      afe.word_index = w;
      adc = afe.next_word();
      model.step(adc, w >= rise, 1'b0);
      if (model.loads.size() > 0) begin
        load = model.loads[0];
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Gate offset, in bits after the preamble start, that puts the bit nearest
  // lane 0 of the load word half a bit away when every window hits. The
  // windows start at the word after the start word, and the load word is
  // 12 - D_u words after the last one.
  function real half_bit_offset(int z);
    int  window = zone_setup[z].win32 ? 32 : 16;
    real load_words = real'(window * zone_setup[z].win_count / 8 + 12 - zone_setup[z].delay);
    real base = eq_case.phase - 0.5 - 8.0 * load_words / samples_per_bit;
    return base - $floor(base) + 4.0;
  endfunction

  task run_zone(int z);
    nrc_sector_plan        plan;
    nrc_load_t             trial;
    nrc_load_t             load;
    nrc_load_t             found     [$];
    int unsigned           adjust;
    int                    window;
    longint                load_word;
    logic           [31:0] data;
    string                 parity;
    int unsigned           step;
    string                 what;

    what = $sformatf("zone %0d", z);
    env.wait_quiet();
    select_loop_zone(z);
    window = zone_setup[z].win32 ? 32 : 16;

    // The dry run finds the phase of the correlator, and PHASE_ADJ then trims
    // rho to exactly half a bit.
    plan = loop_plan(ExpectGood, 0.0, half_bit_offset(z));
    plan.writer = new_writer(sector_bits);
    plan.gate_rise = fresh_medium() + lead_words;
    plan.start_time = 8.0 * plan.gate_rise - plan.gate_offset * samples_per_bit;
    if (!dry_load(plan, 0, trial)) fail_test($sformatf("%s: no load in the dry run", what));
    adjust = ((32'h8000 - trial.rho) & 32'hFFFF) >> 2;
    if (adjust >= 'h2000) adjust = (adjust - 'h4000) & 'hFFFF;
    if (!dry_load(plan, adjust, trial)) fail_test($sformatf("%s: no load at the trim", what));
    if (trial.rho != 'h8000) fail_test($sformatf("%s: trim gave rho 0x%04x", what, trial.rho));

    // the sector itself, with PHASE_ADJ trimmed
    phase_adjust = adjust;
    env.reg_write(nrc_off_phase_adj(), phase_adjust);
    schedule(plan);
    finish_plans();
    loads_of(plan, found);
    if (found.size() != 1) fail_test($sformatf("%s: %0d loads", what, found.size()));
    load = found[0];

    // every window hit, so the load word follows from the gate rise alone
    load_word = plan.gate_rise + window * zone_setup[z].win_count / 8 + 12 - zone_setup[z].delay;
    if (load.word != load_word)
      fail_test($sformatf("%s: load at word %0d, expected %0d", what, load.word, load_word));
    step = load.step;
    if (load.rho != 'h8000 || load.phase != step >> 1)
      fail_test($sformatf("%s: rho 0x%04x, P 0x%06x, S 0x%06x", what, load.rho, load.phase, step));
    if (load.word != trial.word - 40 + plan.gate_rise || load.phase != trial.phase)
      fail_test($sformatf("%s: the sector loaded differently from its dry run", what));
    env.reg_read(nrc_off_load_phase(), data);
    if (data !== 32'(step >> 1))
      fail_test($sformatf("%s: LOAD_PHASE 0x%06x, expected S/2 = 0x%06x", what, data, step >> 1));
    check_loop_registers(what);
    parity = (load.step % 2 == 1) ? "odd" : "even";
    $display("%s: gate %.3f bits, PHASE_ADJ 0x%04x, S 0x%06x (%s), P 0x%06x", what,
             plan.gate_offset, adjust, load.step, parity, load.phase);
    env.model.word_log.delete();

    phase_adjust = 0;
    env.reg_write(nrc_off_phase_adj(), phase_adjust);
  endtask

  // Zone 3 has an odd step, which tells floor(S/2) from a rounded half.
  virtual task body();
    setup_loops();
    env.source.channel.noise_on = 1'b0;
    preset_on_read = 1'b1;
    sector_bits = 1024;
    program_sync();
    run_zone(0);
    run_zone(3);
    run_zone(15);
  endtask

endclass

// =============================================================================
// Read gate dropped and raised again during acquisition
// =============================================================================
class nrc_test_gate_drop_acquire extends nrc_loop_test;

  int drop_words = 2;

  // One sector whose gate drops at word drop (relative to the rise) for
  // drop_words and rises again on the rest of the same preamble. The first
  // attempt is cut short, the retry has whatever outcome the model gives,
  // and a fresh sector afterwards must lock.
  task drop_case(int z, longint drop, int state, string what);
    nrc_sector_plan   cut;
    nrc_sector_plan   retry;
    nrc_sector_plan   plan;
    nrc_sector_writer writer = new_writer(sector_bits);
    nrc_load_t        load;
    longint           first;
    real              finish;
    int               seen;

    env.wait_quiet();
    select_loop_zone(z);
    cut = loop_plan(ExpectReadEarly, 0.0, 4.0 * nrc_random::uniform());
    retry = loop_plan(ExpectAny, 0.0, cut.gate_offset);
    retry.writer = writer;
    retry.data = writer.data;

    first = fresh_medium();
    cut.gate_rise = first + lead_words;
    cut.gate_end = cut.gate_rise + drop;
    cut.start_time = 8.0 * cut.gate_rise - cut.gate_offset * samples_per_bit;
    retry.gate_rise = cut.gate_end + drop_words;
    retry.start_time = cut.start_time;
    env.source.channel.samples_per_bit = samples_per_bit;
    env.source.channel.amplitude = eq_case.amplitude;
    env.source.channel.place(writer.nrz, cut.start_time);
    finish = cut.start_time + (writer.nrz.size() + 2) * samples_per_bit;
    retry.gate_end = longint'($ceil(finish / 8.0)) + 1;
    medium_free = longint'($ceil((finish + 12.0 * env.source.channel.pw50()) / 8.0)) + 2;

    env.source.add(lead_words, 1'b1);
    env.source.add(drop, 1'b1, 1'b1);
    env.source.add(drop_words, 1'b1);
    env.source.add(retry.gate_end - retry.gate_rise, 1'b1, 1'b1);
    env.source.add(16, 1'b1);
    plans.push_back(cut);
    plans.push_back(retry);
    finish_plans();

    // the drop must have come in the intended state
    seen = state_of_word(cut.gate_end - 1);
    if (seen != state)
      fail_test($sformatf("%s: gate fell in state %0d, not %0d", what, seen, state));
    check_loop_registers(what);
    $display("%s: gate fell at word %0d of the attempt, retry ended %s", what, drop,
             env.scoreboard.packets[$].bad ? cause_name(env.scoreboard.packets[$].cause) : "good");
    env.model.word_log.delete();

    plan = loop_plan(ExpectGood, random_offset(0.004), random_offset(8.0));
    plan.writer = new_writer(sector_bits);
    run_sector(plan, {what, ", next sector"}, load);
  endtask

  // Every start loads the frequency, because a start two words after a
  // gate drop comes before the framer has judged the cut attempt, and the
  // flag it sees is not defined then.
  virtual task body();
    int zones[2] = '{0, 4};
    setup_loops();
    preset_on_read = 1'b1;
    sector_bits = 1024;
    program_sync();

    // in Search after the first window, and in Load on the word after the
    // load word, with the windows starting at the word after the rise and
    // the load word 12 - D_u words after the last window
    foreach (zones[i]) begin
      int z = zones[i];
      int window_words = zone_setup[z].win32 ? 4 : 2;
      int found_word = window_words * zone_setup[z].win_count;
      string what = $sformatf("zone %0d, drop in", z);
      drop_case(z, window_words + 1, nrc_acq_state_search(), {what, " Search"});
      drop_case(z, found_word + 13 - int'(zone_setup[z].delay), nrc_acq_state_load(), {what, " Load"
                });
    end
  endtask

endclass

// =============================================================================
// Sector split by a servo wedge
// =============================================================================
class nrc_test_split_sector extends nrc_loop_test;

  real offset;

  // One split sector in zone z whose pre-wedge beat has the given number of
  // live lanes (1 to 8), or a random number for 0. Every bit of both parts
  // is held to the latency bound.
  task run_split(int z, int lanes, string what);
    nrc_sector_plan plan;
    nrc_load_t      found        [$];
    real            worst_first;
    real            worst_second;
    bit             held;

    env.wait_quiet();
    sector_bits = nrc_random::range(1024, 3072);
    split_bits  = nrc_random::range(64, sector_bits - 72);
    if (lanes > 0) split_bits = (split_bits / 8) * 8 + lanes % 8;
    program_sync();
    select_loop_zone(z);

    held = env.expected_freq_valid();
    offset = random_offset(0.004);
    plan = loop_plan(ExpectGood, offset, random_offset(8.0));
    plan.resync_offset = random_offset(8.0);
    plan.writer = new_writer(split_bits);
    plan.resync = new_writer(sector_bits - split_bits);
    schedule_split(plan, nrc_random::range(24, 64));
    finish_plans();

    // a load at the start, after a held start as the flag says, and a
    // phase-only load after the wedge
    loads_of(plan, found);
    if (found.size() != 2) fail_test($sformatf("%s: %0d loads", what, found.size()));
    if (found[0].start_held != held || found[0].resume || !found[1].resume || !found[1].held)
      fail_test($sformatf(
                "%s: loads started held %0d, resume %0d and %0d, held %0d",
                what,
                found[0].start_held,
                found[0].resume,
                found[1].resume,
                found[1].held
                ));
    if (found[0].word >= plan.servo_rise || found[1].word < plan.servo_fall)
      fail_test($sformatf("%s: loads at words %0d and %0d", what, found[0].word, found[1].word));
    worst_first  = check_no_slip(plan, found[0], plan.servo_rise - 1, plan.writer.nrz.size(), what);
    worst_second = check_no_slip(plan, found[1], plan.gate_end, plan.resync.nrz.size(), what);
    check_loop_registers(what);
    $display("%s: %0d + %0d bits, %0d lanes before the wedge, wedge of %0d words", what, split_bits,
             sector_bits - split_bits, (split_bits - 1) % 8 + 1, plan.servo_fall - plan.servo_rise);
    $display("%s: worst phase %.3f and %.3f bit", what, worst_first, worst_second);
    env.model.word_log.delete();
  endtask

  virtual task body();
    setup_loops();
    env.scoreboard.check_latency = 1'b1;
    run_split(0, 0, "zone 0");
    run_split(Zones - 1, 0, $sformatf("zone %0d", Zones - 1));
    begin
      int z = nrc_random::range(1, Zones - 2);
      run_split(z, 1, $sformatf("zone %0d, one lane", z));
      z = nrc_random::range(1, Zones - 2);
      run_split(z, 8, $sformatf("zone %0d, eight lanes", z));
    end

    // the next sector in the same zone is whole again, and starts from the
    // frequency the split one left
    env.wait_quiet();
    split_bits  = 0;
    sector_bits = 1024;
    program_sync();
    begin
      nrc_sector_plan plan = loop_plan(ExpectGood, offset, random_offset(8.0));
      nrc_load_t      load;
      plan.writer = new_writer(sector_bits);
      run_sector(plan, "whole sector after the splits", load);
    end
    report_latency();
  endtask

endclass

// =============================================================================
// Read gate over a medium without a preamble
// =============================================================================
class nrc_test_no_preamble extends nrc_loop_test;

  // Gates over a quiet medium at a timeout of the given number of windows,
  // then a sector in the same zone
  task run_zone(int z, int unsigned timeout);
    int        window;
    longint    timeout_words;
    nrc_load_t load;
    string     what;

    what = $sformatf("zone %0d, %0d windows", z, timeout);
    env.wait_quiet();
    pre_timeout = timeout;
    env.reg_write(nrc_off_pre_timeout(), pre_timeout);
    select_loop_zone(z);
    window = zone_setup[z].win32 ? 32 : 16;
    timeout_words = ((timeout == 0) ? 1 : timeout) * window / 8;

    // just past the timeout, then three times as long with the gate held
    void'(empty_gate(ExpectNoPreamble, timeout_words + 40));
    finish_plans();
    void'(empty_gate(ExpectNoPreamble, 3 * timeout_words + 40));
    finish_plans();
    if (env.model.loads.size() != 0) fail_test($sformatf("%s: the model loaded from noise", what));
    check_idle_status({what, ", after NO_PREAMBLE"});

    // a real sector still locks once the timeout leaves room for the windows
    pre_timeout = 32;
    env.reg_write(nrc_off_pre_timeout(), pre_timeout);
    begin
      nrc_sector_plan plan = loop_plan(ExpectGood, random_offset(0.004), random_offset(8.0));
      plan.writer = new_writer(sector_bits);
      run_sector(plan, {what, ", sector after NO_PREAMBLE"}, load);
    end
    env.model.loads.delete();
  endtask

  // The reset timeout of 32 windows outlasts the sync window, and a timeout
  // of 0 acts as 1.
  virtual task body();
    setup_loops();
    sector_bits = 1024;
    program_sync();
    run_zone(0, 32);
    run_zone(10, 8);
    run_zone(nrc_random::range(1, 9), 0);
  endtask

endclass

// =============================================================================
// Signal lost after the sync mark
// =============================================================================
class nrc_test_loss_of_lock extends nrc_loop_test;

  real lost_snr = 0.0;

  task run_zone(int z);
    nrc_sector_plan plan;
    nrc_load_t      load;
    int             lost_bit;
    int             events = env.model.lock_events.size();
    string          what;

    what = $sformatf("zone %0d", z);
    env.wait_quiet();
    select_loop_zone(z);

    // The noise rises well into Track, and the bits decided ahead of it still
    // match the written ones.
    lost_bit = nrc_random::range(700, 1200);
    plan = loop_plan(ExpectLossOfLock, random_offset(0.004), random_offset(8.0));
    plan.writer = new_writer(sector_bits);
    plan.noise_bit = plan.writer.data_start + lost_bit;
    plan.noise_snr = lost_snr;
    plan.checked_bits = lost_bit - 48;
    plan.hold_words = 128;
    schedule(plan);
    finish_plans();
    events = env.model.lock_events.size() - events;
    if (events != 1) fail_test($sformatf("%s: %0d loss-of-lock events in the model", what, events));
    check_loop_registers({what, " after LOSS_OF_LOCK"});
    $display("%s: noise from data bit %0d, packet of %0d bits ended LOSS_OF_LOCK", what, lost_bit,
             env.scoreboard.packets[$].data.size());
    env.model.word_log.delete();

    // the next sector is read whole
    plan = loop_plan(ExpectGood, random_offset(0.004), random_offset(8.0));
    plan.writer = new_writer(sector_bits);
    run_sector(plan, {what, ", sector after the loss"}, load);
  endtask

  // LOCK_THRESH follows the PR4 error levels, so this test keeps the PR4
  // taps and the table gains.
  virtual task body();
    setup_loops("eq_pr4_d20.txt", "table");
    sector_bits = 2048;
    program_sync();
    run_zone(0);
    run_zone(10);
    run_zone(nrc_random::range(1, 9));
  endtask

endclass

// =============================================================================
// Phase step after lock
// =============================================================================
class nrc_test_loop_response extends nrc_loop_test;

  real shift = 0.08;

  // Mean phase error of the bits whose instants fall between two written
  // bits
  function real mean_error(nrc_sector_plan plan, real instants[$], int from_bit, int to_bit);
    real sum = 0.0;
    int  count = 0;
    foreach (instants[i]) begin
      real cells = written_cell(plan, instants[i]);
      if (cells >= from_bit && cells < to_bit) begin
        sum += cell_error(cells);
        count++;
      end
    end
    if (count == 0)
      fail_test($sformatf("no bits between written bits %0d and %0d", from_bit, to_bit));
    return sum / count;
  endfunction

  task run_zone(int z);
    nrc_sector_plan plan;
    nrc_load_t      found      [$];
    longint         first_bit;
    real            instants   [$];
    int             data_start;
    int             step_bit;
    real            steady;
    real            just_after;
    real            settled;
    real            sign;
    string          what;

    what = $sformatf("zone %0d", z);
    sign = ($urandom % 2) ? 1.0 : -1.0;
    env.wait_quiet();
    select_loop_zone(z);
    plan = loop_plan(ExpectGood, random_offset(0.002), random_offset(8.0));
    plan.writer = new_writer(sector_bits);
    data_start = plan.writer.data_start;
    step_bit = data_start + sector_bits / 2;
    plan.step_bit = step_bit;
    plan.step_shift = sign * shift;
    schedule(plan);
    finish_plans();
    check_loop_registers(what);

    // the loop takes the step out again
    loads_of(plan, found);
    if (found.size() != 1) fail_test($sformatf("%s: %0d loads", what, found.size()));
    instants_of(found[0].word, plan.gate_end, first_bit, instants);
    steady = mean_error(plan, instants, step_bit - 512, step_bit);
    just_after = mean_error(plan, instants, step_bit, step_bit + 8);
    settled = mean_error(plan, instants, data_start + sector_bits - 256, data_start + sector_bits);
    $display("%s: step %.3f bit, mean phase error %.4f before, %.4f just after, %.4f settled",
             what, plan.step_shift, steady, just_after, settled);
    if (magnitude(just_after - steady + plan.step_shift) > 0.5 * shift)
      fail_test($sformatf("%s: the step did not reach the sampling phase", what));
    if (magnitude(settled - steady) > 0.3 * shift)
      fail_test($sformatf("%s: the loop left %.4f bit of the step", what, settled - steady));
    env.model.word_log.delete();
  endtask

  virtual task body();
    setup_loops();
    env.scoreboard.check_latency = 1'b1;
    sector_bits = 4096;
    program_sync();
    run_zone(0);
    run_zone(15);
  endtask

endclass

// =============================================================================
// Acquisition statistics
// =============================================================================
class nrc_test_acq_stats extends nrc_loop_test;

  int count = 32;

  // Statistics of count fresh acquisitions in zone z at an SNR. An
  // acquisition fails when its packet is bad, it has no load or a bit
  // slipped, and bit errors are counted apart. Every beat is still compared
  // with the model. Returns the number of failed acquisitions.
  task run_condition(int z, real snr, int attempts, output int failures);
    real   phase_sum = 0.0;
    real   phase_square = 0.0;
    real   frequency_sum = 0.0;
    real   frequency_square = 0.0;
    real   before_square = 0.0;
    real   refined_sum = 0.0;
    real   refined_square = 0.0;
    real   step_sum = 0.0;
    real   step_square = 0.0;
    real   load_step_square = 0.0;
    real   load_step_worst = 0.0;
    real   step_worst = 0.0;
    int    bit_errors = 0;
    int    loads = 0;
    int    refined = 0;
    string line;

    failures = 0;
    env.wait_quiet();
    env.source.channel.snr_db = snr;
    select_loop_zone(z);
    repeat (attempts) begin
      nrc_sector_plan plan;
      nrc_packet      packet;
      nrc_load_t      found  [$];
      bit             failed;

      plan = loop_plan(ExpectAny, random_offset(0.004), random_offset(8.0));
      plan.writer = new_writer(sector_bits);
      schedule(plan);
      finish_plans();
      packet = env.scoreboard.packets[$];
      for (int k = 0; k < packet.data.size() && k < plan.data.size(); k++) begin
        bit_errors += packet.data[k] != plan.data[k];
      end
      failed = packet.bad || packet.data.size() != plan.data.size();

      loads_of(plan, found);
      if (found.size() == 1) begin
        real   load_bit;
        real   phase_error;
        real   frequency_error;
        real   worst;
        string reason;
        real   phase_before;
        real   phase_after;
        real   step_error;
        bit    made;
        load_errors(plan, found[0], load_bit, phase_error, frequency_error);
        made = refine_errors(plan, found[0], phase_before, phase_after, step_error);
        if (made) begin
          before_square += phase_before * phase_before;
          refined_sum += phase_after;
          refined_square += phase_after * phase_after;
          step_sum += step_error;
          step_square += step_error * step_error;
          load_step_square += frequency_error * frequency_error;
          if (magnitude(frequency_error) > load_step_worst)
            load_step_worst = magnitude(frequency_error);
          if (magnitude(step_error) > step_worst) step_worst = magnitude(step_error);
          refined++;
        end
        phase_sum += phase_error;
        phase_square += phase_error * phase_error;
        frequency_sum += frequency_error;
        frequency_square += frequency_error * frequency_error;
        loads++;
        if (!follows_written(plan, found[0], plan.gate_end, plan.writer.nrz.size(), worst, reason))
          failed = 1'b1;
        if ($test$plusargs("acq_detail")) begin
          int  first_window;
          real residual;
          fit_residual(found[0].windows, first_window, residual);
          $display(
              "ACQ zone %0d snr %.1f offset %.3f %% gate %.2f phase %.3f step %.4f %% %s window %0d off %.4f",
              z, snr, 100.0 * plan.frequency_offset, plan.gate_offset, phase_error,
              100.0 * frequency_error, failed ? "failed" : "good", first_window, residual);
          if (made)
            $display("ACQ_REFINE zone %0d snr %.1f offset %.3f %% phase %.3f to %.3f step %.4f %% to %.4f %% dpsi %0d",
                     z, snr, 100.0 * plan.frequency_offset, phase_before, phase_after,
                     100.0 * frequency_error, 100.0 * step_error, found[0].refine_dpsi);
        end
      end else begin
        failed = 1'b1;
      end
      if (failed)
        void'(explain_attempt(plan, packet, $sformatf("zone %0d, %.1f dB", z, snr), 1'b1));
      failures += failed;
      env.model.word_log.delete();
    end

    if (loads == 0) fail_test($sformatf("zone %0d at %.1f dB: no load at all", z, snr));
    line = $sformatf("ACQ_STATS zone %2d snr %5.1f", z, snr);
    line = {line, $sformatf(" sectors %3d loads %3d failed %3d", attempts, loads, failures)};
    line = {line, $sformatf(" bit_errors %6d", bit_errors)};
    line = {line, $sformatf(" phase_mean %.4f", phase_sum / loads)};
    line = {line, $sformatf(" phase_rms %.4f", $sqrt(phase_square / loads))};
    line = {line, $sformatf(" freq_mean_pct %.5f", 100.0 * frequency_sum / loads)};
    line = {line, $sformatf(" freq_rms_pct %.5f", 100.0 * $sqrt(frequency_square / loads))};
    $display("%s", line);

    // The load's own figures over the refined loads alone, beside the
    // refinement's. The phase before is that of the first bit of word w_R.
    if (refined == 0) return;
    line = $sformatf("ACQ_REFINED zone %2d snr %5.1f refined %3d", z, snr, refined);
    line = {line, $sformatf(" phase_rms %.4f to %.4f", $sqrt(before_square / refined),
                            $sqrt(refined_square / refined))};
    line = {line, $sformatf(" freq_rms_pct %.5f to %.5f", 100.0 * $sqrt(load_step_square / refined),
                            100.0 * $sqrt(step_square / refined))};
    line = {line, $sformatf(" freq_worst_pct %.5f to %.5f", 100.0 * load_step_worst,
                            100.0 * step_worst)};
    line = {line, $sformatf(" freq_mean_pct %.5f", 100.0 * step_sum / refined)};
    $display("%s", line);
  endtask

  // Index of the first window of the last fit, and how far its angle lies,
  // in tone cycles, off the least-squares line through the other windows
  function void fit_residual(int count, output int first_window, output real residual);
    int  size = env.model.psi_history.size();
    real sum_m = 0.0;
    real sum_d = 0.0;
    real sum_mm = 0.0;
    real sum_md = 0.0;
    real slope;
    first_window = env.model.windows_done - count;
    residual = 0.0;
    if (count < 3 || size < count) return;
    for (int m = 1; m < count; m++) begin
      int  psi = env.model.psi_history[size-count+m] - env.model.psi_history[size-count];
      real d = real'(nrc_sext(longint'(psi), 16)) / 65536.0;
      sum_m += m;
      sum_d += d;
      sum_mm += m * m;
      sum_md += m * d;
    end
    slope = ((count - 1) * sum_md - sum_m * sum_d) / ((count - 1) * sum_mm - sum_m * sum_m);
    residual = -(sum_d - slope * sum_m) / (count - 1);
  endfunction

  // Every condition is printed before the verdict. At the use-case SNR no
  // acquisition may fail.
  virtual task body();
    real low_snr = 20.0;
    int  low_count;
    int  zones   [] = '{0, Zones - 1};
    int  failed  [];
    int  ignored;
    int  only;

    void'($value$plusargs("acq_count=%d", count));
    low_count = count;
    void'($value$plusargs("low_count=%d", low_count));
    void'($value$plusargs("low_snr=%f", low_snr));
    if ($value$plusargs("acq_zone=%d", only)) zones = '{only};
    failed = new[zones.size()];
    snr_db = 26.0;
    setup_loops();
    preset_on_read = 1'b1;
    sector_bits = 512;
    program_sync();
    env.scoreboard.check_latency = $test$plusargs("check_latency");
    foreach (zones[i]) run_condition(zones[i], snr_db, count, failed[i]);
    if (!$test$plusargs("skip_low_snr"))
      foreach (zones[i]) run_condition(zones[i], low_snr, low_count, ignored);
    if (env.scoreboard.check_latency) report_latency();
    foreach (zones[i]) begin
      if (failed[i] > 0)
        fail_test($sformatf(
                  "zone %0d at %.1f dB: %0d of %0d acquisitions failed",
                  zones[i],
                  snr_db,
                  failed[i],
                  count
                  ));
    end
  endtask

endclass

// =============================================================================
// Saturated loop sums
// =============================================================================
// The top zone gives the most bits per word, so both sums reach their
// largest values there.
class nrc_test_loop_saturation extends nrc_loop_test;

  localparam int GainCode = 160;
  localparam int GainKg = 255;
  localparam int LockGroup = 255;
  localparam real LostSnr = -20.0;

  int         test_zone       = 15;

  // vga_code_o against the model, one word behind it
  bit         compare_code;
  bit         code_valid;
  logic [7:0] code_expected;
  int         code_low;
  int         code_high;
  int         codes_compared;

  task watch_code();
    forever begin
      @(negedge env.vif.clk);
      #1ps;
      if (compare_code && code_valid) begin
        if (env.vif.vga_code !== code_expected)
          fail_test($sformatf(
                    "word %0d: vga_code_o is %0d, the model gives %0d",
                    env.word - 1,
                    env.vif.vga_code,
                    code_expected
                    ));
        if (int'(env.vif.vga_code) < code_low) code_low = int'(env.vif.vga_code);
        if (int'(env.vif.vga_code) > code_high) code_high = int'(env.vif.vga_code);
        codes_compared++;
      end
      code_expected = env.model.vga_code();
      code_valid = compare_code;
    end
  endtask

  function logic [31:0] ctrl_with_agc(bit agc);
    return ctrl_word() | (32'(agc) << nrc_ctrl_agc_en_shift());
  endfunction

  // Active words of the model log from entry first on whose decision-directed
  // term (G_w·KG) >>> EG lies outside 16 bits
  function int saturated_gain_words(int first, int unsigned kg, int unsigned eg);
    int count = 0;
    for (int i = first; i < env.model.word_log.size(); i++) begin
      longint term;
      if (!env.model.word_log[i].active) continue;
      term = (longint'(env.model.word_log[i].gain_sum) * longint'(kg)) >>> eg;
      if (term > 32767 || term < -32768) count++;
    end
    return count;
  endfunction

  // Loss-of-lock group sums of the Track words from log entry first on
  function void lock_group_sums(int first, output longint sums[$]);
    longint sum = 0;
    int     count = 0;
    for (int i = first; i < env.model.word_log.size(); i++) begin
      if (!env.model.word_log[i].active || env.model.word_log[i].state != StateTrack) continue;
      sum += env.model.word_log[i].error_sum;
      if (++count == LockGroup) begin
        sums.push_back(sum);
        sum   = 0;
        count = 0;
      end
    end
  endfunction

  // ===========================================================================
  // Gain error
  // ===========================================================================
  // The zone presets the VGA 32 codes (a factor of two) above the right
  // gain, so the equalized samples clip at the outer levels and the first
  // decision-directed terms with KG 255 and EG 0 saturate at 16 bits. A then
  // moves by 128 codes a word until the signal falls below the outer levels.
  task gain_error();
    nrc_sector_plan plan;
    int             first = env.model.word_log.size();
    int             saturated;

    env.wait_quiet();
    write_zone_vga(test_zone, GainCode);
    env.reg_write(nrc_off_agc_gain(), GainKg << nrc_agc_gain_kg_shift());
    env.reg_write(nrc_off_ctrl(), ctrl_with_agc(1'b1));
    env.wait_words(8);
    code_low     = 255;
    code_high    = 0;
    compare_code = 1'b1;

    plan         = loop_plan(ExpectAny, 0.0, 4.0);
    plan.writer  = new_writer(sector_bits);
    schedule(plan);
    finish_plans();
    check_loop_registers("after the gain sector");
    compare_code = 1'b0;

    saturated = saturated_gain_words(first, GainKg, 0);
    $display("gain error: %0d saturated words, vga_code_o from %0d to %0d over %0d words",
             saturated, code_low, code_high, codes_compared);
    if (saturated == 0) fail_test("gain error: no decision-directed term left 16 bits");
    if (code_low == code_high) fail_test("gain error: vga_code_o never moved");

    // With AGC off the code holds until a start loads the zone's VGA field,
    // so a short attempt brings it back to 128 before the next part
    env.reg_write(nrc_off_ctrl(), ctrl_with_agc(1'b0));
    write_zone_vga(test_zone, 128);
    env.wait_words(8);
    void'(empty_gate(ExpectAny, 16));
    finish_plans();
    if (env.vif.vga_code !== 8'd128)
      fail_test($sformatf("gain error: vga_code_o is %0d after the reload, not 128",
                          env.vif.vga_code));
  endtask

  // ===========================================================================
  // Loss-of-lock sum
  // ===========================================================================
  // Noise far above the signal clips the equalized samples through a long
  // stretch of Track, and every group of 255 words sums the largest errors.
  // TARGET.U is cut to 1 for these sectors, which leaves the PR4 levels at
  // -2, 0 and 2, so a clipped sample is 61 or 62 from its level and a group
  // can sum to about 120000. The first sector runs with the threshold at its
  // top and must not lose lock. The second uses three quarters of the
  // largest sum of the first, so a noisy group must declare loss of lock
  // where the model does.
  function nrc_sector_plan noisy_sector();
    nrc_sector_plan plan = loop_plan(ExpectAny, 0.0, 4.0);
    plan.writer     = new_writer(sector_bits);
    plan.noise_bit  = plan.writer.data_start + 400;
    plan.noise_snr  = LostSnr;
    plan.hold_words = 64;
    return plan;
  endfunction

  // IRQ_STATUS.LOCK against the model, then every flag cleared
  task check_lock_flag(string what);
    logic [31:0] data;
    logic [31:0] expected = env.model.reg_read(nrc_off_irq_status());
    env.reg_read(nrc_off_irq_status(), data);
    if (data[nrc_irq_lock_shift()] !== expected[nrc_irq_lock_shift()])
      fail_test($sformatf(
                "%s: IRQ_STATUS.LOCK is %b, the model gives %b",
                what,
                data[nrc_irq_lock_shift()],
                expected[nrc_irq_lock_shift()]
                ));
    env.reg_write(nrc_off_irq_status(), 32'h3F);
  endtask

  task lock_sum();
    nrc_sector_plan plan;
    longint         sums        [$];
    longint         largest = 0;
    int             first;
    int             events;
    int unsigned    threshold;

    env.wait_quiet();
    env.reg_write(nrc_off_lock_words(), LockGroup);
    env.reg_write(nrc_off_lock_thresh(), 32'hFF_FFFF);
    env.reg_write(
        nrc_off_target(),
        (target_word() & ~(32'h1F << nrc_target_u_shift())) | (32'd1 << nrc_target_u_shift()));

    env.reg_write(nrc_off_irq_status(), 32'h3F);
    first  = env.model.word_log.size();
    events = env.model.lock_events.size();
    schedule(noisy_sector());
    finish_plans();
    lock_group_sums(first, sums);
    foreach (sums[i]) begin
      if (sums[i] > largest) largest = sums[i];
      $display("lock sum: group %0d sums to %0d", i, sums[i]);
    end
    if (sums.size() < 2) fail_test("lock sum: fewer than two full groups in Track");
    if (env.model.lock_events.size() != events)
      fail_test("lock sum: the model lost lock with LOCK_THRESH at its top");
    if (env.scoreboard.packets[$].cause == CauseLossOfLock)
      fail_test("lock sum: LOSS_OF_LOCK with LOCK_THRESH at its top");
    check_lock_flag("lock sum, LOCK_THRESH at its top");

    threshold = int'(largest * 3 / 4);
    env.wait_quiet();
    env.reg_write(nrc_off_lock_thresh(), threshold);
    events = env.model.lock_events.size();
    plan   = noisy_sector();
    schedule(plan);
    finish_plans();
    if (env.model.lock_events.size() != events + 1)
      fail_test($sformatf(
                "lock sum: %0d declarations in the model at LOCK_THRESH %0d",
                env.model.lock_events.size() - events,
                threshold
                ));
    check_lock_flag($sformatf("lock sum, LOCK_THRESH %0d", threshold));
    $display("lock sum: LOCK_THRESH %0d, packet of %0d bits ended with cause %0d", threshold,
             env.scoreboard.packets[$].data.size(), env.scoreboard.packets[$].cause);

    env.wait_quiet();
    env.reg_write(nrc_off_target(), target_word());
    env.reg_write(nrc_off_lock_words(), lock_words);
    select_loop_zone(test_zone);
  endtask

  // ===========================================================================
  // Loop terms
  // ===========================================================================
  // Both gain sets of the zone at KP = KI = 255 with exponents of -16 shift
  // every nonzero phase sum past the 26-bit proportional limit, a sum of 129
  // past the 32-bit integral term, and the integrator to its limit within a
  // few words. The sector is judged against the model word by word.
  localparam int ExtremeExponent = 16;  // -16 in five bits

  task loop_terms();
    nrc_sector_plan        plan;
    logic           [31:0] saved_acq;
    logic           [31:0] saved_trk;
    logic           [31:0] extreme;
    int                    first;
    int                    prop_words = 0;
    int                    term_words = 0;
    int                    freq_words = 0;

    extreme = 32'(255) | (32'(ExtremeExponent) << 8) | (32'(255) << 16) |
        (32'(ExtremeExponent) << 24);
    env.wait_quiet();
    env.reg_read(nrc_off_zone_acq(test_zone), saved_acq);
    env.reg_read(nrc_off_zone_trk(test_zone), saved_trk);
    env.reg_write(nrc_off_zone_acq(test_zone), extreme);
    env.reg_write(nrc_off_zone_trk(test_zone), extreme);
    env.wait_words(8);
    first = env.model.word_log.size();

    plan = loop_plan(ExpectAny, 0.0, 4.0);
    plan.writer = new_writer(sector_bits);
    schedule(plan);
    finish_plans();
    check_loop_registers("after the loop-term sector");

    for (int i = first; i < env.model.word_log.size(); i++) begin
      longint scaled;
      if (!env.model.word_log[i].active) continue;
      scaled = (longint'(env.model.word_log[i].phase_sum) * 255) <<< 16;
      if (scaled >= (longint'(1) <<< 25) || scaled < -(longint'(1) <<< 25)) prop_words++;
      if (scaled >= (longint'(1) <<< 31) || scaled < -(longint'(1) <<< 31)) term_words++;
      if (env.model.word_log[i].freq == 32'sh7FFF_FFFF ||
          env.model.word_log[i].freq == -32'sh8000_0000)
        freq_words++;
    end
    $display(
        "loop terms: %0d words past the proportional limit, %0d past the integral limit, %0d with the integrator at its limit",
        prop_words, term_words, freq_words);
    if (prop_words == 0) fail_test("loop terms: no proportional term reached its limit");
    if (term_words == 0) fail_test("loop terms: no integral term reached its limit");
    if (freq_words == 0) fail_test("loop terms: the integrator never reached its limit");

    env.wait_quiet();
    env.reg_write(nrc_off_zone_acq(test_zone), saved_acq);
    env.reg_write(nrc_off_zone_trk(test_zone), saved_trk);
  endtask

  virtual task body();
    void'($value$plusargs("zone=%d", test_zone));
    setup_loops("eq_pr4_d20.txt", "table");
    sector_bits = 8192;
    program_sync();
    select_loop_zone(test_zone);
    fork
      watch_code();
    join_none
    gain_error();
    lock_sum();
    loop_terms();
    check_loop_registers("at the end");
  endtask

endclass

// =============================================================================
// Loss-of-lock sums with a target of large coefficients
// =============================================================================
// F = (3, 3, -3, -3) with U = 4 gives the ideal samples of EPR4 with U = 12,
// so the EPR4 taps match it, while every decision and every product in the
// phase, gain and error terms uses coefficients three times as large. The
// levels fall 24 apart, so a clipped sample is at most 16 from the outer
// level. The specification bounds a word sum by 8 bits times 64 for any
// legal target.
class nrc_test_lock_sum_target extends nrc_test_loop_saturation;

  localparam int WordSumBound = 8 * 64;
  localparam int LargeTarget[4] = '{3, 3, -3, -3};
  localparam int LargeUnit = 4;

  function int largest_word_sum(int first);
    int largest = 0;
    for (int i = first; i < env.model.word_log.size(); i++) begin
      if (env.model.word_log[i].error_sum > largest) largest = env.model.word_log[i].error_sum;
    end
    return largest;
  endfunction

  task check_counts(string what);
    check_with_model(nrc_off_cause_count(CauseLossOfLock), {"CAUSE_COUNT5 ", what});
    check_with_model(nrc_off_bad_packets(), {"BAD_PACKETS ", what});
    check_with_model(nrc_off_packets(), {"PACKETS ", what});
  endtask

  virtual task body();
    nrc_sector_plan plan;
    nrc_load_t      load;
    longint         sums        [$];
    longint         largest = 0;
    int             first;
    int             events;
    int             word_sum;
    int unsigned    threshold;
    string          what;

    void'($value$plusargs("zone=%d", test_zone));
    snr_db = 36.0;
    setup_loops();
    eq_case.target = LargeTarget;
    eq_case.unit   = LargeUnit;
    env.reg_write(nrc_off_target(), target_word());

    // The decisions are three times the EPR4 ones, and so are the phase
    // and gain terms, so the loop gains are cut to a third to keep the loop
    // of the EPR4 gain table.
    zone_setup[test_zone].acq_kp = (zone_setup[test_zone].acq_kp + 1) / 3;
    zone_setup[test_zone].acq_ki = (zone_setup[test_zone].acq_ki + 1) / 3;
    zone_setup[test_zone].trk_kp = (zone_setup[test_zone].trk_kp + 1) / 3;
    zone_setup[test_zone].trk_ki = (zone_setup[test_zone].trk_ki + 1) / 3;
    write_zone_entry(test_zone);
    sector_bits = 4096;
    program_sync();
    select_loop_zone(test_zone);

    // clean sector read whole with the large target
    what = $sformatf("zone %0d, target 3 3 -3 -3 unit 4", test_zone);
    plan = loop_plan(ExpectGood, random_offset(0.004), random_offset(8.0));
    plan.writer = new_writer(sector_bits);
    run_sector(plan, {what, ", clean sector"}, load);

    // noise that clips the samples, LOCK_THRESH at its top
    env.wait_quiet();
    sector_bits = 8192;
    program_sync();
    env.reg_write(nrc_off_lock_words(), LockGroup);
    env.reg_write(nrc_off_lock_thresh(), 32'hFF_FFFF);
    env.reg_write(nrc_off_irq_status(), 32'h3F);
    first  = env.model.word_log.size();
    events = env.model.lock_events.size();
    schedule(noisy_sector());
    finish_plans();
    lock_group_sums(first, sums);
    foreach (sums[i]) if (sums[i] > largest) largest = sums[i];
    word_sum = largest_word_sum(first);
    $display("lock sum: %0d full groups, largest group sum %0d, largest word sum %0d", sums.size(),
             largest, word_sum);
    if (sums.size() < 2) fail_test("lock sum: fewer than two full groups in Track");
    if (word_sum > WordSumBound)
      fail_test($sformatf("lock sum: the model gives a word sum of %0d", word_sum));
    if (env.model.lock_events.size() != events)
      fail_test("lock sum: the model lost lock with LOCK_THRESH at its top");
    if (env.scoreboard.packets[$].cause == CauseLossOfLock)
      fail_test("lock sum: LOSS_OF_LOCK with LOCK_THRESH at its top");
    check_lock_flag("lock sum, LOCK_THRESH at its top");
    check_counts("with LOCK_THRESH at its top");

    // three quarters of the largest group sum must declare loss of lock
    threshold = int'(largest * 3 / 4);
    env.wait_quiet();
    env.reg_write(nrc_off_lock_thresh(), threshold);
    events = env.model.lock_events.size();
    schedule(noisy_sector());
    finish_plans();
    if (env.model.lock_events.size() != events + 1)
      fail_test($sformatf(
                "lock sum: %0d declarations in the model at LOCK_THRESH %0d",
                env.model.lock_events.size() - events,
                threshold
                ));
    if (!env.scoreboard.packets[$].bad || env.scoreboard.packets[$].cause != CauseLossOfLock)
      fail_test($sformatf(
                "lock sum: packet ended with cause %0d at LOCK_THRESH %0d",
                env.scoreboard.packets[$].cause,
                threshold
                ));
    check_lock_flag($sformatf("lock sum, LOCK_THRESH %0d", threshold));
    check_counts($sformatf("at LOCK_THRESH %0d", threshold));
    check_loop_registers("after the loss of lock");
    $display("lock sum: LOCK_THRESH %0d, packet of %0d bits ended LOSS_OF_LOCK", threshold,
             env.scoreboard.packets[$].data.size());

    // the next sector is read whole again
    env.wait_quiet();
    sector_bits = 4096;
    program_sync();
    env.reg_write(nrc_off_lock_words(), lock_words);
    select_loop_zone(test_zone);
    plan = loop_plan(ExpectGood, random_offset(0.004), random_offset(8.0));
    plan.writer = new_writer(sector_bits);
    run_sector(plan, {what, ", sector after the loss"}, load);
  endtask

endclass

// =============================================================================
// Loop terms with a target of odd levels
// =============================================================================
// Coefficients whose sum is odd leave every level odd, so zero is never a
// decision and a sample of zero still gives phase and gain terms. The taps
// of eq_odd_d20.txt shape the channel toward 1 + D - D^2 only roughly,
// because that target has no null at DC, and bit errors are expected.
// TOLERANCE at LENGTH accepts a mark at the first index the window allows,
// so every sector delivers all its data bits and their equalized samples to
// the scoreboard whatever the detector decided, and LOCK_THRESH at its top
// keeps every packet whole. AGC runs through every sector, so vga_code_o
// carries the gain terms of every word to the port.
class nrc_test_odd_target_loop extends nrc_loop_test;

  localparam int AgcKg = 32;
  localparam int AgcEg = 5;
  localparam int SectorBits = 2048;

  int sectors_run;

  function logic [31:0] ctrl_with_agc();
    return ctrl_word() | (32'd1 << nrc_ctrl_agc_en_shift());
  endfunction

  // Active words of the model log from entry first on, in one state
  function int active_words(int first, int state);
    int count = 0;
    for (int i = first; i < env.model.word_log.size(); i++) begin
      if (env.model.word_log[i].active && env.model.word_log[i].state == state) count++;
    end
    return count;
  endfunction

  task run_one(string what);
    nrc_sector_plan plan;
    nrc_load_t      found                             [$];
    nrc_packet      packet;
    int             first = env.model.word_log.size();
    int             acquire;
    int             track;
    string          start;

    plan = loop_plan(ExpectAny, random_offset(0.002), random_offset(8.0));
    plan.writer = new_writer(sector_bits);
    schedule(plan);
    finish_plans();

    // every word's gain state and the registers at rest
    check_vga_model(plan.gate_rise - 8, plan.gate_end, what);
    check_loop_registers(what);

    // the terms ran in both states and every data bit reached the scoreboard
    loads_of(plan, found);
    if (found.size() != 1) fail_test($sformatf("%s: %0d loads in the sector", what, found.size()));
    acquire = active_words(first, StateAcquire);
    track   = active_words(first, StateTrack);
    packet  = env.scoreboard.packets[$];
    if (acquire == 0 || track == 0)
      fail_test($sformatf("%s: %0d active words in Acquire, %0d in Track", what, acquire, track));
    if (packet.bad || packet.data.size() != sector_bits)
      fail_test($sformatf(
                "%s: %0d data bits, %s", what, packet.data.size(), cause_name(packet.cause)));
    start = found[0].start_held ? "held" : "loaded the zone step";
    $display("%s: start %s, %0d Acquire and %0d Track words, FREQ_INT %0d, VGA %0d", what, start,
             acquire, track, env.model.freq_int(), env.model.vga_code());
    env.model.word_log.delete();
    sectors_run++;
  endtask

  // Two sectors per zone, the second one after a start that keeps B, F and A
  task run_zone(int z);
    string what = $sformatf("zone %0d", z);
    env.wait_quiet();
    select_loop_zone(z);
    env.reg_write(nrc_off_lock_thresh(), 32'hFF_FFFF);
    env.reg_write(nrc_off_ctrl(), ctrl_with_agc());
    env.wait_words(8);
    run_one({what, ", first sector"});
    run_one({what, ", second sector"});
  endtask

  virtual task body();
    int sum = 0;

    setup_loops("eq_odd_d20.txt");
    foreach (eq_case.target[i]) sum += eq_case.target[i];
    if (sum % 2 == 0) fail_test("the target of eq_odd_d20.txt has a zero level");
    sector_bits = SectorBits;
    tolerance   = sync_length;
    program_sync();
    env.reg_write(nrc_off_agc_gain(),
                  (AgcKg << nrc_agc_gain_kg_shift()) | (AgcEg << nrc_agc_gain_eg_shift()));
    fork
      trace_vga();
    join_none

    run_zone(0);
    run_zone(15);
    run_zone(nrc_random::range(1, 14));
    $display("odd target: %0d sectors through Acquire and Track", sectors_run);
  endtask

endclass

// =============================================================================
// Flywheel step at the clamps
// =============================================================================
// ZONE_STEP and ZONE_TONE of the test zone are set for one sample per bit,
// the lower clamp of the step, and the PR4 taps are used. The first part
// writes its sectors 0.4 % faster than that, so the load measures a
// negative offset and the loop holds F a little below zero, where it cannot
// bring the step down any further.
//
// The later parts write a preamble of 512 bits and move the loaded phase by
// an eighth of a bit through PHASE_ADJ, so every PR4 phase term of the
// preamble has one sign. Acquire has only an integral gain of 255·2^16 and
// saturates F within a word, and Track has no gain, so F stays at its
// limit. A late phase drives F to its negative limit and leaves the
// flywheel step at 0x400000, an early one drives it to its positive limit
// and leaves it at 0x900000. Sectors whose read gate falls in Acquire make
// the last saturating updates land in slots where the NCO flywheels.
//
// NCO_STEP and FREQ_INT are read against the model through long stretches
// with the read gate low. Bits slip or sit off the bit centres in every
// sector, so only agreement with the model is judged. +held_start reads one
// more sector after the negative limit, whose start keeps B and F.
class nrc_test_flywheel_clamp extends nrc_loop_test;

  localparam real FastOffset = 0.004;
  localparam int IdleReads = 8;
  localparam int IdleGap = 40;
  localparam int LateAdjust = 16'h0800;  // 1/32 cycle of the tone, 1/8 bit
  localparam int EarlyAdjust = 16'hF800;
  localparam int PreambleBits = 128;
  localparam int LongPreamble = 512;
  localparam int ExtremeExponent = 16;  // -16 in five bits
  localparam int FreqLow = -32'sh8000_0000;
  localparam int FreqHigh = 32'sh7FFF_FFFF;

  // Acquire lengths: to the end of the long preamble, past the fall of a
  // cut sector, and short of the first slot whose step follows F
  localparam int PreambleAcquire = 128;
  localparam int CutAcquire = 512;
  localparam int ShortAcquire = 48;

  // cut sectors, with the fall in bits after B and the reads around it
  localparam int CutBits = 400;
  localparam int ReadLeads = 16;
  localparam int ReadSpan = 40;

  int test_zone = 15;
  int reads_checked;
  bit reading;

  // B + (F >>> 8) of the model, unclamped
  function longint flywheel_sum();
    return longint'(env.model.base) + (env.model.freq >>> 8);
  endfunction

  function int acquire_words(int first);
    int count = 0;
    for (int i = first; i < env.model.word_log.size(); i++) begin
      if (env.model.word_log[i].active && env.model.word_log[i].state == StateAcquire) count++;
    end
    return count;
  endfunction

  function nrc_sector_plan new_sector(real offset, int unsigned preamble);
    nrc_sector_plan plan = loop_plan(ExpectAny, offset, random_offset(8.0));
    plan.writer = new_writer(sector_bits);
    plan.writer.preamble_bits = preamble;
    plan.writer.write_random(sector_bits);
    return plan;
  endfunction

  // NCO_STEP and FREQ_INT through a stretch of idle words, with the
  // flywheel step at the clamp the model gives
  task check_idle(string what, int unsigned clamp);
    longint sum = flywheel_sum();
    bit     beyond = (clamp == StepMin) ? sum < StepMin : sum > StepMax;
    if (!beyond || env.model.nco_step() != clamp)
      fail_test($sformatf(
                "%s: B + (F >>> 8) is %0d, the NCO runs at 0x%06x", what, sum, env.model.nco_step()
                ));
    for (int i = 0; i < IdleReads; i++) begin
      env.wait_words(IdleGap);
      check_with_model(nrc_off_nco_step(), {"NCO_STEP ", what});
      check_with_model(nrc_off_freq_int(), {"FREQ_INT ", what});
    end
    $display("%s: F %0d, B + (F >>> 8) = %0d, NCO_STEP 0x%06x over %0d idle words", what,
             env.model.freq, sum, env.model.nco_step(), IdleReads * IdleGap);
  endtask

  task run_one(nrc_sector_plan plan, string what, output nrc_load_t load, output int acquire);
    nrc_load_t found                             [$];
    int        first = env.model.word_log.size();

    schedule(plan);
    finish_plans();
    loads_of(plan, found);
    if (found.size() != 1) fail_test($sformatf("%s: %0d loads in the sector", what, found.size()));
    load    = found[0];
    acquire = acquire_words(first);
    begin
      string start = load.start_held ? "held" : "loaded the zone step";
      string kind = load.held ? "held" : "measured";
      $display("%s: start %s, load %s", what, start, kind);
    end
    check_loop_registers(what);
    env.model.word_log.delete();
  endtask

  task acquire_setup(int unsigned bits, int unsigned adjust);
    env.wait_quiet();
    env.reg_write(nrc_off_acq_bits(), bits);
    env.reg_write(nrc_off_phase_adj(), adjust);
  endtask

  // ===========================================================================
  // Sum a little below the clamp
  // ===========================================================================
  task fast_sectors();
    nrc_load_t load;
    int        acquire;
    run_one(new_sector(FastOffset, PreambleBits), "fast sector", load, acquire);
    check_idle("fast sector", StepMin);
    run_one(new_sector(FastOffset, PreambleBits), "fast sector after it", load, acquire);
    check_idle("fast sector after it", StepMin);
  endtask

  // ===========================================================================
  // Integrator at its limits
  // ===========================================================================
  task limit_setup();
    env.wait_quiet();
    zone_setup[test_zone].acq_kp = 0;
    zone_setup[test_zone].acq_ep = 0;
    zone_setup[test_zone].acq_ki = 255;
    zone_setup[test_zone].acq_ei = ExtremeExponent;
    zone_setup[test_zone].trk_kp = 0;
    zone_setup[test_zone].trk_ep = 0;
    zone_setup[test_zone].trk_ki = 0;
    zone_setup[test_zone].trk_ei = 0;
    zone_setup[test_zone].refine = 0;
    write_zone_entry(test_zone);
    window_high = window_high + LongPreamble - PreambleBits;
    program_sync();
  endtask

  task limit_sector(string what, int limit, output nrc_load_t load);
    int acquire;
    run_one(new_sector(0.0, LongPreamble), what, load, acquire);
    if (acquire == 0) fail_test($sformatf("%s: no active word in Acquire", what));
    if (env.model.freq != limit)
      fail_test(
          $sformatf(
          "%s: F is %0d after %0d Acquire words, not at its limit", what, env.model.freq, acquire));
    check_idle(what, (limit == FreqLow) ? StepMin : StepMax);
  endtask

  // ===========================================================================
  // NCO_STEP while the last updates land
  // ===========================================================================
  // The read gate falls inside the long preamble, while every Acquire word
  // still pushes F below its limit, so the updates of the last nine active
  // words land in slots where the NCO flywheels. NCO_STEP is read back to
  // back from a start that moves by one word from sector to sector, and
  // every value read must be a step the model used within the span of its
  // access.
  task read_steps(longint first, longint last, ref longint from[$], ref longint to[$],
                  ref logic [31:0] values[$]);
    while (env.word < first) env.wait_words(1);
    while (env.word <= last) begin
      logic   [31:0] data;
      longint        start = env.word;
      env.reg_read(nrc_off_nco_step(), data);
      from.push_back(start);
      to.push_back(env.word);
      values.push_back(data);
    end
  endtask

  task cut_sector(int lead, string what);
    nrc_sector_plan        plan;
    longint                from                              [$];
    longint                to                                [$];
    logic           [31:0] values                            [$];
    int                    first = env.model.word_log.size();
    int                    pushing = 0;
    bit                    at_limit = 1'b0;

    plan = new_sector(0.0, LongPreamble);
    schedule(plan, CutBits);
    reading = 1'b1;
    fork
      begin
        read_steps(plan.gate_end - lead, plan.gate_end + ReadSpan, from, to, values);
        reading = 1'b0;
      end
    join_none
    finish_plans();
    while (reading) env.wait_words(1);

    // F at its limit before the fall, and nine active words push it further
    for (int i = first; i < env.model.word_log.size(); i++) begin
      nrc_word_obs_t entry = env.model.word_log[i];
      if (entry.slot == plan.gate_end - 1) at_limit = entry.freq == FreqLow;
      if (entry.slot < plan.gate_end - 9 || entry.slot >= plan.gate_end) continue;
      if (entry.active && entry.state == StateAcquire && entry.phase_sum < 0) pushing++;
    end
    if (!at_limit || pushing != 9)
      fail_test($sformatf(
                "%s: F at its limit %0d, %0d of nine words push it below", what, at_limit, pushing
                ));

    foreach (values[k]) begin
      bit    used = 1'b0;
      string steps = "";
      for (int i = first; i < env.model.word_log.size(); i++) begin
        nrc_word_obs_t entry = env.model.word_log[i];
        if (entry.slot < from[k] - 8 || entry.slot > to[k] + 2) continue;
        if (entry.step == values[k][23:0]) used = 1'b1;
        steps = {steps, $sformatf(" 0x%06x", entry.step)};
      end
      if (!used)
        fail_test($sformatf(
                  "%s: NCO_STEP read from word %0d to %0d is 0x%06x, the model used%s",
                  what,
                  from[k],
                  to[k],
                  values[k],
                  steps
                  ));
      reads_checked++;
    end
    check_loop_registers(what);
    env.model.word_log.delete();
  endtask

  virtual task body();
    nrc_load_t load;

    void'($value$plusargs("zone=%d", test_zone));
    setup_loops("eq_pr4_d20.txt");
    sector_bits = 2048;
    program_sync();
    zone_setup[test_zone].step     = StepMin;
    zone_setup[test_zone].tone_inc = 1 << 22;
    write_zone_entry(test_zone);
    select_loop_zone(test_zone);
    fast_sectors();

    // cut sectors, each packet bad
    limit_setup();
    acquire_setup(CutAcquire, LateAdjust);
    for (int lead = 0; lead < ReadLeads; lead++)
      cut_sector(lead, $sformatf("cut sector, reads from %0d words before the fall", lead));
    $display("flywheel clamp: %0d NCO_STEP reads while the last updates landed", reads_checked);

    // positive limit, then the negative one
    acquire_setup(ShortAcquire, EarlyAdjust);
    limit_sector("early load", FreqHigh, load);
    acquire_setup(PreambleAcquire, LateAdjust);
    limit_sector("late load", FreqLow, load);

    if ($test$plusargs("held_start")) begin
      limit_sector("late load after a held start", FreqLow, load);
      if (!load.start_held) fail_test("late load after a held start: the start did not hold");
    end
  endtask

endclass

// =============================================================================
// Selection
// =============================================================================
function automatic nrc_test_base create_loop_test(string name);
  nrc_test_odd_target_loop odd_target_loop;
  nrc_test_flywheel_clamp  flywheel_clamp;
  case (name)
    "odd_target_loop": begin
      odd_target_loop = new();
      return odd_target_loop;
    end
    "flywheel_clamp": begin
      flywheel_clamp = new();
      return flywheel_clamp;
    end
    default: return null;
  endcase
endfunction
