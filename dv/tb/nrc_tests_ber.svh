// =============================================================================
// nrc_tests_ber.svh : equalizer adaptation and detection quality
// =============================================================================

// =============================================================================
// Adaptation helpers
// =============================================================================
class nrc_adapt_test extends nrc_loop_test;

  bit adapt_enable = 1'b0;
  int main_tap     = 4;
  int step_shift   = 4;

  task write_ctrl();
    logic [31:0] value = ctrl_word() | (32'(adapt_enable) << nrc_ctrl_adapt_en_shift());
    env.reg_write(nrc_off_ctrl(), value);
  endtask

  task write_eq_ctrl();
    logic [31:0] value = (32'(main_tap) << nrc_eq_ctrl_main_shift()) |
        (32'(step_shift) << nrc_eq_ctrl_step_shift());
    env.reg_write(nrc_off_eq_ctrl(), value);
  endtask

  task write_taps(int g[Taps]);
    for (int i = 0; i < Taps; i++) env.reg_write(nrc_off_eq_tap(i), 32'(g[i]) & 32'h3FF);
  endtask

  // Live taps read back once the pipeline has drained, each against the env
  // model unless another model owns the run
  task read_taps(string what, output int g[Taps], input bit check = 1'b1);
    for (int i = 0; i < Taps; i++) begin
      logic [31:0] data;
      logic [31:0] expected = env.model.reg_read(nrc_off_eq_tap(i));
      env.reg_read(nrc_off_eq_tap(i), data);
      if (check && data !== expected)
        fail_test($sformatf("%s: EQ_TAP%0d reads 0x%03x, model 0x%03x", what, i, data, expected));
      g[i] = nrc_sext(data, 10);
    end
  endtask

  // The live taps written back, so that the next start computes its required
  // phase from the same taps however the block reads the specification
  task write_back_taps(string what);
    int g[Taps];
    read_taps(what, g);
    if ($test$plusargs("ber_trace")) $display("%s: taps%s", what, taps_text(g));
    write_taps(g);
  endtask

  static function string taps_text(int g[Taps]);
    string text = "";
    foreach (g[i]) text = {text, $sformatf(" %4d", g[i])};
    return text;
  endfunction

  // Mean square slicer error of the bits of Track words in the model trace,
  // which at the test SNR is the error to the target of the written bits
  function real track_mse(output longint bits);
    bit  tracking  [longint];
    real sum = 0.0;
    bits = 0;
    foreach (env.model.word_log[i]) begin
      nrc_word_obs_t entry = env.model.word_log[i];
      tracking[entry.word] = entry.active && entry.state == StateTrack;
    end
    foreach (env.model.trace_z[k]) begin
      int z = env.model.trace_z[k];
      int error;
      if (!tracking.exists(env.model.trace_word[k]) || !tracking[env.model.trace_word[k]]) continue;
      error = z - env.model.slicer.unit * env.model.slicer.decide(z);
      sum += real'(error * error);
      bits++;
    end
    return (bits > 0) ? sum / real'(bits) : 0.0;
  endfunction

  function void clear_traces();
    env.model.word_log.delete();
    env.model.trace_y.delete();
    env.model.trace_z.delete();
    env.model.trace_word.delete();
  endfunction

  // One sector of random data in closed loops, every beat against the model.
  // Returns the data bit errors against the written sector.
  task run_counted(nrc_sector_plan plan, output int errors);
    nrc_packet packet;
    errors = 0;
    schedule(plan);
    finish_plans();
    packet = env.scoreboard.packets[$];
    for (int k = 0; k < plan.data.size(); k++) begin
      if (k >= packet.data.size() || packet.data[k] != plan.data[k]) errors++;
    end
  endtask

endclass

// =============================================================================
// Sign-sign LMS from a generic start
// =============================================================================
// The designed EPR4 taps set the reference error with adaptation off. The
// taps then restart from the held pair alone and adapt over long sectors.
class nrc_test_lms_converge extends nrc_adapt_test;

  real margin = 1.25;

  virtual task body();
    int     sectors = 6;
    int     designed    [Taps];
    int     start       [Taps];
    int     g           [Taps];
    real    reference;
    real    mse;
    longint bits;
    int     errors;

    void'($value$plusargs("sectors=%d", sectors));
    snr_db = 30.0;
    setup_loops("eq_epr4_d20.txt");
    env.model.trace_enable = 1'b1;
    designed = eq_case.taps;
    main_tap = 4;
    write_eq_ctrl();
    sector_bits = 4096;
    program_sync();
    select_loop_zone(0);

    // designed taps, no adaptation
    adapt_enable = 1'b0;
    write_ctrl();
    clear_traces();
    begin
      nrc_sector_plan plan = loop_plan(ExpectGood, 0.0, 4.0);
      plan.writer = new_writer(sector_bits);
      run_counted(plan, errors);
    end
    reference = track_mse(bits);
    read_taps("designed", g);
    $display("LMS designed taps%s mse %.3f over %0d bits", taps_text(g), reference, bits);
    if (bits < 2000) fail_test($sformatf("only %0d Track bits in the reference sector", bits));

    // generic start, adaptation on
    foreach (start[i]) start[i] = (i == main_tap || i == main_tap + 1) ? designed[i] : 0;
    env.wait_quiet();
    write_taps(start);
    adapt_enable = 1'b1;
    write_ctrl();
    read_taps("start", g);
    $display("LMS sector  0 taps%s", taps_text(g));

    for (int s = 1; s <= sectors; s++) begin
      nrc_sector_plan plan = loop_plan(ExpectAny, 0.0, 4.0);
      plan.writer = new_writer(sector_bits);
      write_back_taps($sformatf("before sector %0d", s));
      clear_traces();
      run_counted(plan, errors);
      mse = track_mse(bits);
      read_taps($sformatf("sector %0d", s), g);
      $display("LMS sector %2d taps%s mse %.3f errors %0d updates %0d", s, taps_text(g), mse,
               errors, env.model.adapt.updates_landed);
      if (g[main_tap] != start[main_tap] || g[main_tap+1] != start[main_tap+1])
        fail_test($sformatf("sector %0d: held taps moved to %0d %0d", s, g[main_tap], g[main_tap+1]
                  ));
      if (s == sectors && errors != 0)
        fail_test($sformatf("last sector has %0d bit errors", errors));
    end

    $display("LMS final mse %.3f, designed %.3f, limit %.3f", mse, reference, margin * reference);
    if (env.model.adapt.updates_landed == 0) fail_test("no adaptation update landed");
    if (mse > margin * reference)
      fail_test($sformatf(
                "adapted mse %.3f above %.2f times the designed %.3f", mse, margin, reference));
  endtask

endclass

// =============================================================================
// Required phase at a start from adapted taps
// =============================================================================
// A sector adapts the designed taps, and the next sector starts with live
// taps that differ from the written ones. Its load must use the live taps.
class nrc_test_lms_start_phase extends nrc_adapt_test;

  virtual task body();
    int written   [Taps];
    int g         [Taps];
    int moved = 0;
    int errors;

    snr_db = 30.0;
    setup_loops("eq_epr4_d20.txt");
    written  = eq_case.taps;
    main_tap = 4;
    write_eq_ctrl();
    sector_bits = 4096;
    program_sync();
    select_loop_zone(0);
    adapt_enable = 1'b1;
    write_ctrl();

    for (int s = 0; s < 3; s++) begin
      nrc_sector_plan plan = loop_plan(ExpectGood, 0.0, 4.0);
      plan.writer = new_writer(sector_bits);
      run_counted(plan, errors);
      read_taps($sformatf("after sector %0d", s), g);
      moved = 0;
      foreach (g[i]) moved += g[i] != written[i];
      $display("START sector %0d: live taps%s, %0d differ from the written taps", s, taps_text(g),
               moved);
    end
    if (moved == 0) fail_test("the taps never left the written values, so nothing was tested");
  endtask

endclass

// =============================================================================
// Tap writes while the taps adapt
// =============================================================================
// An APB write reaches the word clock at an edge that the specification
// leaves free within the access. Each candidate edge runs in its own model,
// fed with the same words, and the delivered stream and every read must
// match one of them. Each sector starts from a core reset, so the
// candidates of one write never carry over to the next.
class nrc_test_lms_write_race extends nrc_adapt_test;

  localparam int Candidates = 16;
  localparam int FirstOffset = 3;

  nrc_model      candidates[Candidates];
  bit            feeding;
  nrc_dut_beat_t delivered [         $];

  // candidates whose taps explain every race read so far
  bit            reads_ok  [Candidates];
  int            reads;

  // Words of the env model go to every candidate once the env has driven
  // them, and so do the beats that the coming edge accepts.
  task feed_candidates();
    forever begin
      @(negedge env.vif.clk);
      #2ps;
      if (!feeding) continue;
      foreach (candidates[k]) begin
        while (candidates[k].words < env.model.words)
        candidates[k].step(env.vif.adc_data, env.vif.read_gate, env.vif.servo_gate);
      end
      if (env.vif.tvalid && env.vif.tready) begin
        nrc_dut_beat_t beat;
        beat.data  = env.vif.tdata;
        beat.keep  = env.vif.tkeep;
        beat.last  = env.vif.tlast;
        beat.sop   = env.vif.tuser[0];
        beat.bad   = env.vif.tuser[1];
        beat.cause = env.vif.tuser[4:2];
        beat.word  = env.word;
        delivered.push_back(beat);
      end
    end
  endtask

  // Fresh candidates with the registers of the env model, brought to the same
  // word over the quiet input. Quiet words leave no state but the NCO, which
  // runs at the reset step until the first attempt.
  function void new_candidates();
    foreach (candidates[k]) begin
      nrc_model model = new();
      foreach (env.model.regs[addr]) model.reg_write(addr, env.model.regs[addr]);
      for (int i = 0; i < Taps; i++) model.adapt.write_now(i, env.model.adapt.tap(i));
      while (model.words < env.model.words) model.step('0, 1'b0, 1'b0);
      if (model.bit_count() != env.model.bit_count() || model.nco_phase() != env.model.nco_phase())
        fail_test("a candidate model does not start level with the env model");
      candidates[k] = model;
    end
    delivered.delete();
    foreach (reads_ok[k]) reads_ok[k] = 1'b1;
    reads = 0;
  endfunction

  static function bit beat_matches(nrc_dut_beat_t got, nrc_exp_beat_t want);
    if (got.keep != want.keep || got.last != want.last || got.sop != want.sop) return 0;
    if (got.bad != want.bad || got.cause != want.cause) return 0;
    for (int lane = 0; lane < Lanes; lane++) begin
      if (want.keep[lane] && got.data[8*lane+:8] !== want.data[8*lane+:8]) return 0;
    end
    return 1;
  endfunction

  // A read may land on any edge of its access, and is judged as soon as it
  // completes, while the candidates still hold the taps of those edges.
  function void judge_read(int tap, int value, longint first, longint last);
    foreach (candidates[k]) begin
      bit found = 0;
      for (longint e = first; e <= last; e++) begin
        if (candidates[k].adapt.tap_after(e, tap) == value) found = 1;
      end
      if (!found) reads_ok[k] = 1'b0;
    end
    reads++;
  endfunction

  function int first_difference(nrc_model model);
    foreach (delivered[b]) begin
      if (b >= model.beats.size()) return b;
      if (!beat_matches(delivered[b], model.beats[b])) return b;
    end
    return -1;
  endfunction

  function bit stream_matches(nrc_model model);
    if (model.beats.size() != delivered.size()) return 0;
    foreach (delivered[b]) if (!beat_matches(delivered[b], model.beats[b])) return 0;
    return 1;
  endfunction

  task race_read(int tap);
    logic   [31:0] data;
    bit            err;
    longint        first = env.word;
    env.apb.read(12'(nrc_off_eq_tap(tap)), data, err);
    if (err) fail_test($sformatf("race read of EQ_TAP%0d returned PSLVERR", tap));
    judge_read(tap, nrc_sext(data, 10), first, env.word);
  endtask

  // The candidates learn the write ahead of its earliest edge, because the
  // filter uses a tap three edges before the edge that sets it.
  task race_write(int tap, int value, output longint noted, output longint finished);
    bit err;
    noted = env.word;
    foreach (candidates[k]) begin
      candidates[k].adapt.write_at(noted + FirstOffset + k, tap, value);
    end
    env.wait_words(FirstOffset - 1);
    env.apb.write(12'(nrc_off_eq_tap(tap)), 32'(value) & 32'h3FF, err);
    if (err) fail_test($sformatf("race write of EQ_TAP%0d returned PSLVERR", tap));
    finished = env.word;
  endtask

  task program_trial();
    setup_loops("eq_epr4_d20.txt");
    main_tap = 4;
    write_eq_ctrl();
    sector_bits = 4096;
    program_sync();
    select_loop_zone(0);
    adapt_enable = 1'b1;
    write_ctrl();
  endtask

  virtual task body();
    int trials = 4;
    int collided = 0;
    int offsets[int];

    void'($value$plusargs("trials=%d", trials));
    snr_db = 30.0;
    fork
      feed_candidates();
    join_none

    for (int trial = 0; trial < trials; trial++) begin
      nrc_sector_plan plan;
      int             tap;
      int             value;
      longint         noted;
      longint         finished;
      int             alive    [   $];
      int             lost     [   $];
      int             errors;
      int             g        [Taps];

      if (trial > 0) begin
        env.wait_quiet();
        env.core_reset_assert();
        env.wait_words(4);
        env.core_reset_release();
        env.wait_apb_ready();
      end
      program_trial();
      env.wait_quiet();
      new_candidates();
      feeding = 1'b1;
      env.scoreboard.model_off = 1'b1;

      plan = loop_plan(ExpectAny, 0.0, 4.0);
      plan.writer = new_writer(sector_bits);
      schedule(plan);

      // into Track, then a read, the racing write and reads after it
      while (env.model.state() != StateTrack) env.wait_words(1);
      env.wait_words(nrc_random::range(200, 300));
      do tap = nrc_random::range(0, Taps - 1); while (tap == main_tap || tap == main_tap + 1);
      race_read(tap);
      value = candidates[0].adapt.tap(tap) + nrc_random::range(-6, 6);
      race_write(tap, value, noted, finished);
      race_read(tap);
      env.wait_words(nrc_random::range(20, 60));
      race_read(tap);
      race_read(nrc_random::range(0, Taps - 1));

      finish_plans(1'b0);
      env.wait_words(20);
      read_taps($sformatf("trial %0d", trial), g, 1'b0);

      foreach (candidates[k]) begin
        bit taps_equal = 1;
        for (int i = 0; i < Taps; i++) begin
          if (candidates[k].live_tap(i) != 10'(g[i])) taps_equal = 0;
        end
        if ($test$plusargs("race_trace"))
          $display(
              "RACE candidate %0d: stream %0d (%0d beats, first difference %0d), reads %0d, taps %0d",
              k,
              stream_matches(
                  candidates[k]
              ),
              candidates[k].beats.size(),
              first_difference(
                  candidates[k]
              ),
              reads_ok[k],
              taps_equal
          );
        if (stream_matches(candidates[k]) && reads_ok[k] && taps_equal) begin
          alive.push_back(k);
          lost.push_back(int'(candidates[k].adapt.updates_lost));
        end
      end
      errors = 0;
      foreach (plan.data[k]) begin
        if (k >= env.scoreboard.packets[$].data.size() || env.scoreboard.packets[$].data[k] != plan.data[k])
          errors++;
      end
      $display(
          "RACE trial %0d: EQ_TAP%0d <= %0d noted at word %0d, access done at word %0d, %0d beats, %0d bit errors",
          trial, tap, value, noted, finished, delivered.size(), errors);
      foreach (alive[a]) begin
        string outcome = (lost[a] > 0) ? "won over an update on its edge" : "met no update on its edge";
        $display("RACE trial %0d: edge %0d matches, write %s", trial,
                 noted + FirstOffset + alive[a], outcome);
        offsets[FirstOffset+alive[a]]++;
        if (lost[a] > 0) collided++;
      end
      if (alive.size() == 0)
        fail_test($sformatf("trial %0d: no candidate edge matches the DUT", trial));
      if (noted + FirstOffset + alive[0] > finished)
        fail_test($sformatf("trial %0d: write landed after its access completed", trial));
      feeding = 1'b0;
      env.scoreboard.model_off = 1'b0;
    end

    foreach (offsets[d])
      $display("RACE write edge %0d words after the note: %0d trials", d, offsets[d]);
    $display("RACE %0d matching candidates had the write win over an update", collided);
  endtask

endclass

// =============================================================================
// Detection quality against a floating-point receiver
// =============================================================================
// Sectors at 20 dB with EPR4 taps and adaptation on. The unquantized AFE
// input of every sector, its written bits and the delivered data go to a
// record that dv/scripts/ber_float.py reads.
class nrc_test_ber_point extends nrc_adapt_test;

  real    jitter_limit  = 0.05;
  real    jitter_sum;
  real    jitter_square;
  longint jitter_bits;

  // Timing error of every Track bit against its written cell
  function void add_jitter(nrc_sector_plan plan);
    longint counted = 0;
    foreach (env.model.word_log[i]) begin
      nrc_word_obs_t entry = env.model.word_log[i];
      if (!entry.active || entry.state != StateTrack) continue;
      for (int k = 0; k < entry.count; k++) begin
        longint position = longint'(entry.phase) + k * longint'(entry.step);
        real    cells = written_cell(plan, instant_of(entry.word, position));
        real    error;
        if (cells < 0.0 || cells > real'(plan.writer.nrz.size())) continue;
        error = cell_error(cells);
        if ($test$plusargs("ber_trace") && counted % 128 == 0)
          $display(
              "BER phase at word %0d: cell %.3f, error %.3f bit, step %0d",
              entry.word,
              cells,
              error,
              entry.step
          );
        counted++;
        jitter_sum += error;
        jitter_square += error * error;
        jitter_bits++;
      end
    end
  endfunction

  function void report_loads(int index, nrc_sector_plan plan);
    nrc_load_t found[$];
    loads_of(plan, found);
    foreach (found[i]) begin
      real load_bit;
      real phase_error;
      real frequency_error;
      load_errors(plan, found[i], load_bit, phase_error, frequency_error);
      $display(
          "BER sector %0d load %0d: preamble bit %.1f, phase error %.3f bit, step error %.4f %%",
          index, i, load_bit, phase_error, 100.0 * frequency_error);
    end
  endfunction

  // Runs the floating-point receiver on the record. Its ratio leaves out the
  // sectors that failed acquisition or framing, which are reported beside it.
  // Both sides count every delivered data bit of every sector and the
  // sectors delivered short, so those totals must be equal.
  task run_reference(string record, longint fixed_errors, longint bits, int short_sectors,
                     longint short_written);
    string  result = {record, ".result"};
    string  line;
    string  verdict;
    string  sectors_line;
    int     file;
    int     status;
    longint script_fixed;
    longint script_bits;
    longint float_errors;
    int     script_sectors;
    int     script_failed;
    int     script_short;
    longint script_short_written;
    longint script_short_delivered;
    int     false_marks;
    longint false_mark_bits;
    longint failed_errors;
    longint script_written;
    longint script_delivered;
    longint all_fixed;
    longint all_float;

    status = $system($sformatf("python3 dv/scripts/ber_float.py %s --result %s", record, result));
    file   = $fopen(result, "r");
    if (file == 0) fail_test($sformatf("ber_float.py gave no result (status %0d)", status));
    void'($fgets(line, file));
    void'($fgets(verdict, file));
    void'($fgets(sectors_line, file));
    $fclose(file);
    $display("%s", line.substr(0, line.len() - 2));
    $display("%s", verdict.substr(0, verdict.len() - 2));
    if ($sscanf(line, "BER fixed %d/%d float %d/", script_fixed, script_bits, float_errors) != 3)
      fail_test("ber_float.py result has no BER line");
    if ($sscanf(
            sectors_line,
            "SECTORS %d failed %d short %d short_written %d short_delivered %d false_mark %d false_mark_bits %d failed_errors %d written %d delivered %d all_fixed %d all_float %d",
            script_sectors,
            script_failed,
            script_short,
            script_short_written,
            script_short_delivered,
            false_marks,
            false_mark_bits,
            failed_errors,
            script_written,
            script_delivered,
            all_fixed,
            all_float
        ) != 12)
      fail_test("ber_float.py result has no SECTORS line");
    $display(
        "BER failed sectors %0d of %0d: %0d delivered short (%0d of their %0d data bits delivered), %0d framed on a false mark (%0d bits), %0d errors in their delivered bits",
        script_failed, script_sectors, script_short, script_short_delivered, script_short_written,
        false_marks, false_mark_bits, failed_errors);
    $display(
        "BER delivered %0d of %0d written data bits, fixed %0d and float %0d errors over all of them",
        script_delivered, script_written, all_fixed, all_float);
    if (all_fixed != fixed_errors || script_delivered != bits)
      fail_test($sformatf(
                "ber_float.py counts %0d/%0d delivered errors, the testbench %0d/%0d",
                all_fixed,
                script_delivered,
                fixed_errors,
                bits
                ));
    if (script_fixed > all_fixed || script_bits > script_delivered)
      fail_test($sformatf(
                "ber_float.py counts %0d/%0d in framed sectors, more than %0d/%0d in all",
                script_fixed,
                script_bits,
                all_fixed,
                script_delivered
                ));
    if (script_short != short_sectors || script_short_written != short_written)
      fail_test($sformatf(
                "ber_float.py finds %0d short sectors of %0d bits, the testbench %0d of %0d",
                script_short,
                script_short_written,
                short_sectors,
                short_written
                ));
    if (verdict.substr(0, 3) != "PASS")
      fail_test({"detection quality: ", line.substr(0, line.len() - 2)});
  endtask

  virtual task body();
    int     total_bits = 65536;
    int     point_zone = 0;
    real    offset_limit = 0.0;
    string  directory = "build/ber";
    string  record;
    string  suffix;
    int     file;
    int     sectors;
    longint fixed_errors = 0;
    longint bits = 0;
    int     lost = 0;
    longint lost_written = 0;
    bit     preset = $test$plusargs("preset");
    real    rms;
    real    mean;

    void'($value$plusargs("ber_bits=%d", total_bits));
    void'($value$plusargs("zone=%d", point_zone));
    void'($value$plusargs("offset=%f", offset_limit));
    void'($value$plusargs("ber_dir=%s", directory));
    snr_db = 20.0;
    lock_words = 0;
    setup_loops("eq_epr4_d20.txt");
    main_tap = 4;
    write_eq_ctrl();
    sector_bits = 4096;
    // The mark may carry three errors at 20 dB. The nearest false start, where
    // the mark overlaps the all-ones data of the preamble, is six bits away.
    // Every start loads the zone step, so a sector never inherits the
    // frequency of the one before.
    tolerance = 3;
    preset_on_read = 1'b1;
    program_sync();
    if (preset) preset_mode = 1'b1;
    void'($value$plusargs("acq_kp=%d", zone_setup[point_zone].acq_kp));
    void'($value$plusargs("acq_ep=%d", zone_setup[point_zone].acq_ep));
    void'($value$plusargs("acq_ki=%d", zone_setup[point_zone].acq_ki));
    void'($value$plusargs("acq_ei=%d", zone_setup[point_zone].acq_ei));
    void'($value$plusargs("trk_kp=%d", zone_setup[point_zone].trk_kp));
    void'($value$plusargs("trk_ep=%d", zone_setup[point_zone].trk_ep));
    void'($value$plusargs("trk_ki=%d", zone_setup[point_zone].trk_ki));
    void'($value$plusargs("trk_ei=%d", zone_setup[point_zone].trk_ei));
    write_zone_entry(point_zone);
    select_loop_zone(point_zone);
    adapt_enable = !$test$plusargs("adapt_off");
    write_ctrl();

    void'($system($sformatf("mkdir -p %s", directory)));
    suffix = preset ? "_preset" : "";
    record = $sformatf("%s/ber_z%0d_s%0d%s.txt", directory, point_zone, seed, suffix);
    file   = $fopen(record, "w");
    if (file == 0) fail_test($sformatf("cannot write %s", record));
    write_channel_line(file, point_zone);

    sectors = (total_bits + int'(sector_bits) - 1) / int'(sector_bits);
    for (int s = 0; s < sectors; s++) begin
      nrc_sector_plan plan;
      int             errors;
      plan = preset ? new_plan(ExpectAny) :
          loop_plan(ExpectAny, random_offset(offset_limit), random_offset(8.0));
      plan.writer = new_writer(sector_bits);
      env.wait_quiet();
      if (adapt_enable && !$test$plusargs("no_write_back"))
        write_back_taps($sformatf("sector %0d", s));
      env.model.word_log.delete();
      env.source.afe.recorded.delete();
      env.source.afe.record_on = 1'b1;
      run_counted(plan, errors);
      env.source.afe.record_on = 1'b0;
      begin
        nrc_packet packet = env.scoreboard.packets[$];
        int        delivered = packet.data.size();
        if (delivered > plan.data.size()) delivered = plan.data.size();
        for (int k = 0; k < delivered; k++) fixed_errors += packet.data[k] != plan.data[k];
        bits += delivered;
        if (delivered < plan.data.size()) begin
          lost++;
          lost_written += plan.data.size();
        end
      end
      if (!preset) add_jitter(plan);
      if (!preset && $test$plusargs("ber_trace")) report_loads(s, plan);
      write_sector(file, s, plan, env.scoreboard.packets[$]);
      if (errors > 0 || (s + 1) % 16 == 0) begin
        nrc_packet packet = env.scoreboard.packets[$];
        string     ending = packet.bad ? cause_name(packet.cause) : "good";
        $display("BER sector %0d: %0d errors, %0d bits delivered, %s, %0d of %0d bits so far", s,
                 errors, packet.data.size(), ending, fixed_errors, bits);
      end
    end
    $fclose(file);

    if (jitter_bits > 0) begin
      mean = jitter_sum / real'(jitter_bits);
      rms  = $sqrt(jitter_square / real'(jitter_bits));
      $display("JITTER zone %0d: rms %.4f bit (limit %.2f), mean %.4f bit, over %0d Track bits",
               point_zone, rms, jitter_limit, mean, jitter_bits);
    end
    run_reference(record, fixed_errors, bits, lost, lost_written);
    if (!preset && jitter_bits == 0) fail_test("no Track bit to measure the timing error on");
    if (jitter_bits > 0 && rms > jitter_limit)
      fail_test($sformatf("rms timing error %.4f bit above %.2f", rms, jitter_limit));
  endtask

endclass

// =============================================================================
// Selection
// =============================================================================
function automatic nrc_test_base create_ber_test(string name);
  nrc_test_lms_converge    lms_converge;
  nrc_test_lms_write_race  lms_write_race;
  nrc_test_ber_point       ber_point;
  nrc_test_lms_start_phase lms_start_phase;
  case (name)
    "lms_converge": begin
      lms_converge = new();
      return lms_converge;
    end
    "lms_write_race": begin
      lms_write_race = new();
      return lms_write_race;
    end
    "lms_start_phase": begin
      lms_start_phase = new();
      return lms_start_phase;
    end
    "ber_point": begin
      ber_point = new();
      return ber_point;
    end
    default: return null;
  endcase
endfunction
