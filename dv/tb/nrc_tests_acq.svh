// =============================================================================
// nrc_tests_acq.svh : acquisition, delay line and split-sector edge tests
// =============================================================================

// =============================================================================
// Shared helpers
// =============================================================================
class nrc_acq_test extends nrc_loop_test;

  // These tests check function. At 30 dB the phase error left after a load
  // in zone 15 reaches 0.2 bit and gives bit errors at a rate, which
  // uc1_random and acq_stats measure, so they run with less noise.
  function new();
    snr_db = 36.0;
  endfunction

  // ===========================================================================
  // Registers while words are flowing
  // ===========================================================================
  // A write during a sector, for fields that the specification latches at
  // the next attempt. The model takes it when the access completes, a few
  // words after the DUT, which is safe because nothing reads the field until
  // the next start.
  task write_live(int unsigned addr, logic [31:0] data);
    bit err;
    env.apb.write(12'(addr), data, err);
    if (err) fail_test($sformatf("write of 0x%08x to 0x%03x returned PSLVERR", data, addr));
    env.model.reg_write(addr, data);
    if ((addr & 'hFFC) == nrc_off_ctrl())
      env.note_zone(int'((data >> nrc_ctrl_zone_shift()) & 'hF));
  endtask

  task wait_for_word(longint target);
    while (env.word < target) env.wait_words(1);
  endtask

  task read_status(output logic [31:0] status);
    env.reg_read(nrc_off_status(), status);
  endtask

  static function int status_delay(logic [31:0] status);
    return int'((status >> nrc_status_delay_shift()) & 'hF);
  endfunction

  static function bit status_load_held(logic [31:0] status);
    return status[nrc_status_load_held_shift()];
  endfunction

  task check_delay(int expected, string what);
    logic [31:0] status;
    int          delay;
    read_status(status);
    delay = status_delay(status);
    $display("%s: STATUS.DELAY %0d", what, delay);
    if (delay != expected)
      fail_test($sformatf("%s: STATUS.DELAY %0d, expected %0d", what, delay, expected));
  endtask

  function int delay_of(int z);
    return (zone_setup[z].delay > 12) ? 12 : int'(zone_setup[z].delay);
  endfunction

  // Gate rise between 0 and 8 bits after the preamble start
  function real gate_placement();
    return 8.0 * nrc_random::uniform();
  endfunction

  // ===========================================================================
  // Sector checks
  // ===========================================================================
  function nrc_load_t only_load(nrc_sector_plan plan, string what);
    nrc_load_t found[$];
    loads_of(plan, found);
    if (found.size() != 1) fail_test($sformatf("%s: %0d loads in the sector", what, found.size()));
    return found[0];
  endfunction

  // Load word when every window from the first one hits: the windows start
  // at the word after the start word, and the result is applied in slot
  // w_e + 12, which holds word w_e + 12 - D.
  function longint clean_load_word(nrc_sector_plan plan, int z, int delay);
    int     window = zone_setup[z].win32 ? 32 : 16;
    int     count = (zone_setup[z].win_count < 2) ? 2 : int'(zone_setup[z].win_count);
    longint start = (plan.start_word >= 0) ? plan.start_word : plan.gate_rise;
    return start + window * count / 8 + 12 - delay;
  endfunction

  // The delay in use is the zone's unless the caller knows better
  function void check_load_word(nrc_sector_plan plan, nrc_load_t load, int z, string what,
                                int delay = -1);
    longint expected = clean_load_word(plan, z, (delay < 0) ? delay_of(z) : delay);
    if (load.word != expected)
      fail_test($sformatf("%s: load word %0d, expected %0d", what, load.word, expected));
  endfunction

  function real load_position(nrc_sector_plan plan, nrc_load_t load);
    real load_bit;
    real phase_error;
    real frequency_error;
    load_errors(plan, load, load_bit, phase_error, frequency_error);
    return load_bit;
  endfunction

  // One load per sector, held as expected (negative for either), no slip,
  // and the loop registers against the model
  task check_sector(nrc_sector_plan plan, string what, int expect_held, output nrc_load_t load,
                    input bit keep_log = 1'b0);
    real   load_bit;
    real   phase_error;
    real   frequency_error;
    real   worst;
    string report;

    load = only_load(plan, what);
    if (expect_held >= 0 && load.held != expect_held)
      fail_test($sformatf("%s: LOAD_HELD %0d, expected %0d", what, load.held, expect_held));
    load_errors(plan, load, load_bit, phase_error, frequency_error);
    worst  = check_no_slip(plan, load, plan.gate_end - 1, plan.writer.nrz.size(), what);
    report = $sformatf("%s: load word %0d at preamble bit %.1f", what, load.word, load_bit);
    report = {report, $sformatf(", phase error %.3f bit", phase_error)};
    report = {report, $sformatf(", step error %.4f %%", 100.0 * frequency_error)};
    report = {report, $sformatf(", worst phase %.3f bit, held %0d", worst, load.held)};
    $display("%s", report);
    check_loop_registers(what);
    if (!keep_log) env.model.word_log.delete();
  endtask

  task read_sector(nrc_sector_plan plan, string what, int expect_held, output nrc_load_t load);
    schedule(plan);
    finish_plans();
    check_sector(plan, what, expect_held, load);
  endtask

  function nrc_sector_plan random_sector(real offset, int unsigned bits);
    nrc_sector_plan plan = loop_plan(ExpectGood, offset, gate_placement());
    plan.writer = new_writer(bits);
    return plan;
  endfunction

  // Plan in zone z without selecting it yet
  function nrc_sector_plan plan_in_zone(int z, real offset, int unsigned bits);
    int             saved_zone = zone;
    real            saved_rate = samples_per_bit;
    nrc_sector_plan plan;
    zone            = z;
    samples_per_bit = zone_samples_per_bit(z);
    plan            = random_sector(offset, bits);
    zone            = saved_zone;
    samples_per_bit = saved_rate;
    return plan;
  endfunction

  // ===========================================================================
  // Two sectors with the read gate low for gap words between them
  // ===========================================================================
  // The channel pulse width and noise follow the bit rate, so the rate of the
  // second sector is switched in as its preamble starts.
  function void schedule_pair(nrc_sector_plan first, nrc_sector_plan second, longint gap);
    longint start = fresh_medium();
    real    finish;

    first.data = first.writer.data;
    second.data = second.writer.data;
    env.source.channel.amplitude = eq_case.amplitude;

    first.gate_rise = start + lead_words;
    first.start_time = 8.0 * first.gate_rise - first.gate_offset * first.samples_per_bit;
    place_bits(first, first.writer.nrz, first.start_time);
    finish = first.start_time + (first.writer.nrz.size() + 2) * first.samples_per_bit;
    first.gate_end = longint'($ceil(finish / 8.0)) + 1;

    second.gate_rise = first.gate_end + gap;
    second.start_time = 8.0 * second.gate_rise - second.gate_offset * second.samples_per_bit;
    if (second.start_time < finish + 8.0)
      fail_test("the second preamble overlaps the first sector on the medium");
    place_bits(second, second.writer.nrz, second.start_time);
    finish = second.start_time + (second.writer.nrz.size() + 2) * second.samples_per_bit;
    second.gate_end = longint'($ceil(finish / 8.0)) + 1;
    medium_free = longint'($ceil((finish + 12.0 * env.source.channel.pw50()) / 8.0)) + 2;
    env.source.channel.samples_per_bit = first.samples_per_bit;

    env.source.add(lead_words, 1'b1);
    env.source.add(first.gate_end - first.gate_rise, 1'b1, 1'b1);
    env.source.add(gap, 1'b1);
    env.source.add(second.gate_end - second.gate_rise, 1'b1, 1'b1);
    env.source.add(16, 1'b1);
    plans.push_back(first);
    plans.push_back(second);
  endfunction

  task switch_rate_at(longint word, real rate);
    wait_for_word(word - 1);
    env.source.channel.samples_per_bit = rate;
  endtask

endclass

// =============================================================================
// Read-gate rise swept over its allowed placement
// =============================================================================
class nrc_test_gate_sweep extends nrc_acq_test;

  real latest_load = 120.0;

  // Nine placements from 0 to 8 bits after the preamble start, both ends
  // exactly. Every start loads the zone step.
  task sweep_zone(int z, bit deadline, output real latest);
    latest = -1.0e9;
    env.wait_quiet();
    select_loop_zone(z);
    for (int step = 0; step <= 8; step++) begin
      nrc_sector_plan plan;
      nrc_load_t      load;
      real            offset = real'(step);
      real            load_bit;
      string          what;

      if (step > 0 && step < 8) offset -= nrc_random::uniform();
      env.wait_quiet();
      plan = loop_plan(ExpectGood, random_offset(0.004), offset);
      plan.writer = new_writer(sector_bits);
      what =
          $sformatf("zone %0d, gate %.2f bits, %.3f %%", z, offset, 100.0 * plan.frequency_offset);
      read_sector(plan, what, 0, load);
      check_load_word(plan, load, z, what);
      load_bit = load_position(plan, load);
      $display("gate_sweep: zone %0d, gate %5.2f bits, load at preamble bit %6.1f", z, offset,
               load_bit);
      if (load_bit > latest) latest = load_bit;
      if (deadline && load_bit >= latest_load)
        fail_test($sformatf("%s: load at preamble bit %.1f", what, load_bit));
    end
  endtask

  virtual task body();
    real top;
    real middle;

    setup_loops();
    preset_on_read = 1'b1;
    sector_bits = 512;
    program_sync();
    env.scoreboard.check_latency = 1'b1;
    sweep_zone(Zones - 1, 1'b1, top);
    sweep_zone(8, 1'b0, middle);
    $display("gate_sweep: latest load at preamble bit %.1f in zone %0d, %.1f in zone 8", top,
             Zones - 1, middle);
    report_latency();
  endtask

endclass

// =============================================================================
// Load position and latency in every zone
// =============================================================================
class nrc_test_load_survey extends nrc_acq_test;

  real latest_load = 120.0;

  // The gate at its latest placement gives the latest load, and at its
  // earliest the earliest one. Each zone line gives both loads, the zone's
  // windows and delay, and its worst bit latency.
  virtual task body();
    real placements[2] = '{8.0, 0.0};
    setup_loops();
    preset_on_read = 1'b1;
    sector_bits = 512;
    program_sync();
    env.scoreboard.check_latency = 1'b1;
    for (int z = 0; z < Zones; z++) begin
      real   loaded[2];
      string line;
      env.wait_quiet();
      select_loop_zone(z);
      foreach (placements[i]) begin
        nrc_sector_plan plan;
        nrc_load_t      load;
        string          what = $sformatf("zone %0d, gate %.1f bits", z, placements[i]);
        env.wait_quiet();
        plan = loop_plan(ExpectGood, random_offset(0.004), placements[i]);
        plan.writer = new_writer(sector_bits);
        read_sector(plan, what, 0, load);
        check_load_word(plan, load, z, what);
        loaded[i] = load_position(plan, load);
      end
      line = $sformatf(
          "load_survey: zone %2d WIN_COUNT %0d DELAY %2d",
          z,
          zone_setup[z].win_count,
          zone_setup[z].delay
      );
      line = {line, $sformatf(" load at preamble bit %6.1f (gate 8)", loaded[0])};
      line = {line, $sformatf(" %6.1f (gate 0)", loaded[1])};
      line = {line, $sformatf(" latency %0d words", env.scoreboard.latency_max[z])};
      $display("%s", line);
      if (loaded[0] >= latest_load)
        fail_test($sformatf("zone %0d: load at preamble bit %.1f", z, loaded[0]));
    end
  endtask

endclass

// =============================================================================
// Two sectors at different frequency offsets with a wedge between them
// =============================================================================
class nrc_test_two_sectors_offset extends nrc_acq_test;

  real frequency_tolerance = 0.0005;

  // The first sector loads the zone step. The second starts from the held
  // frequency H and keeps it only when the measurement lies within FREQ_TOL
  // of it. In a zone with refinement windows the load sets dF and the
  // refinement makes the comparison with dF', otherwise the load compares
  // with dF. An expect_held of -1 takes the decision from that rule, with H
  // and the measurement of the model.
  task run_pair(int z, real first_offset, real second_offset, int expect_held);
    nrc_sector_plan        first;
    nrc_sector_plan        second;
    nrc_load_t             load;
    logic           [31:0] status;
    string                 what;
    longint                held_offset;
    longint                measured;
    longint                distance;
    longint                tolerance;
    bit                    decided;
    bit                    model_held;
    bit                    refined = zone_setup[z].refine != 0;

    what =
        $sformatf("zone %0d, %.2f %% then %.2f %%", z, 100.0 * first_offset, 100.0 * second_offset);
    env.wait_quiet();
    preset_on_read = 1'b1;
    select_loop_zone(z);
    first = random_sector(first_offset, sector_bits);
    read_sector(first, {what, ", first"}, 0, load);
    check_frequency(first, frequency_tolerance, {what, ", after the first"});

    // a wedge with the read gate low leaves the flag set
    env.source.add(lead_words, 1'b1);
    env.source.add(48, 1'b1, 1'b0, 1'b1);
    env.source.add(16, 1'b1);
    env.wait_quiet();
    if (!env.expected_freq_valid()) fail_test($sformatf("%s: the first sector left no flag", what));
    check_idle_status({what, ", after the wedge"});

    // B and F stand still from here to the second load
    preset_on_read = 1'b0;
    env.reg_write(nrc_off_ctrl(), ctrl_word());
    held_offset = ((longint'(env.model.base) - longint'(zone_step(z))) <<< 8) + env.model.freq;
    tolerance = longint'(env.model.reg_read(nrc_off_freq_tol())) << 8;
    second = random_sector(second_offset, sector_bits);
    read_sector(second, {what, ", second"}, refined ? 0 : -1, load);
    if (!load.start_held) fail_test($sformatf("%s: the second start did not keep B and F", what));
    if (refined && !load.refined)
      fail_test($sformatf("%s: the second load was not refined", what));

    measured   = refined ? longint'(load.refine_freq_add) : longint'(load.freq_add);
    model_held = refined ? load.refine_held : load.held;
    distance   = held_offset - measured;
    decided    = ((distance < 0) ? -distance : distance) <= tolerance;
    if (expect_held >= 0 && decided != expect_held)
      fail_test($sformatf(
                "%s: distance %0d against FREQ_TOL << 8 = %0d, expected held %0d",
                what,
                distance,
                tolerance,
                expect_held
                ));
    if (model_held != decided)
      fail_test($sformatf("%s: the model held %0d at distance %0d", what, model_held, distance));
    read_status(status);
    if (status_load_held(status) != decided)
      fail_test($sformatf("%s: STATUS.LOAD_HELD %0d", what, status_load_held(status)));
    $display("two_sectors_offset: %s, H %0d, %s %0d, distance %0d, held %0d", what, held_offset,
             refined ? "dF'" : "dF", measured, distance, decided);
    check_frequency(second, frequency_tolerance, {what, ", after the second"});
  endtask

  virtual task body();
    int zones[2] = '{0, Zones - 1};
    setup_loops();
    sector_bits = 2048;
    program_sync();
    foreach (zones[i]) begin
      run_pair(zones[i], 0.004, -0.004, 0);
      run_pair(zones[i], -0.004, 0.004, 0);
      run_pair(zones[i], 0.001, 0.0012, -1);
      run_pair(zones[i], 0.001, 0.001, -1);
    end
  endtask

endclass

// =============================================================================
// Back-to-back sectors in zones of different DELAY
// =============================================================================
class nrc_test_delay_change extends nrc_acq_test;

  // The second zone is selected during the first sector, which the
  // specification allows because the zone is latched at a start. The delay
  // in use changes only when the gate was low for 12 words before the start.
  task run_change(int from_zone, int to_zone, longint gap);
    nrc_sector_plan first;
    nrc_sector_plan second;
    nrc_load_t      load;
    int             expected;
    string          what;

    what = $sformatf("zone %0d to %0d, gap %0d", from_zone, to_zone, gap);
    expected = (gap >= 12) ? delay_of(to_zone) : delay_of(from_zone);
    env.wait_quiet();
    select_loop_zone(from_zone);

    // one loss-of-lock threshold serves both sectors, the looser one
    if (lock_threshold(to_zone) > lock_threshold(from_zone))
      env.reg_write(nrc_off_lock_thresh(), lock_threshold(to_zone));
    first  = random_sector(random_offset(0.004), sector_bits);
    second = plan_in_zone(to_zone, random_offset(0.004), sector_bits);
    schedule_pair(first, second, gap);
    env.scoreboard.latency_allowance = (expected > delay_of(to_zone)) ?
        expected - delay_of(to_zone) : 0;

    zone = to_zone;
    samples_per_bit = zone_samples_per_bit(to_zone);
    wait_for_word(first.gate_rise + 60);
    write_live(nrc_off_ctrl(), ctrl_word());
    if (env.word >= first.gate_end - 8) fail_test($sformatf("%s: zone written too late", what));
    switch_rate_at(longint'($floor(second.start_time / 8.0)), second.samples_per_bit);
    env.scoreboard.zone = to_zone;
    finish_plans();

    check_sector(first, {what, ", first"}, 0, load, 1'b1);
    check_load_word(first, load, from_zone, {what, ", first"});
    check_sector(second, {what, ", second"}, 0, load);
    check_load_word(second, load, to_zone, {what, ", second"}, expected);
    check_delay(expected, what);
    env.scoreboard.latency_allowance = 0;
  endtask

  // A DELAY write during a sector applies from the next start.
  task run_live_write(int z);
    nrc_sector_plan        plan;
    nrc_load_t             load;
    logic           [31:0] status;
    int unsigned           old_delay = zone_setup[z].delay;
    int unsigned           new_delay = (old_delay < 12) ? 12 : old_delay - 3;
    string                 what;

    what = $sformatf("zone %0d, DELAY %0d written during a sector", z, new_delay);
    env.wait_quiet();
    select_loop_zone(z);
    plan = random_sector(random_offset(0.004), sector_bits);
    schedule(plan);
    wait_for_word(plan.gate_rise + 60);
    zone_setup[z].delay = new_delay;
    write_live(nrc_off_zone_cfg(z), zone_cfg_word(z));
    read_status(status);
    if (env.word >= plan.gate_end) fail_test($sformatf("%s: written too late", what));
    if (status_delay(status) != old_delay)
      fail_test($sformatf("%s: STATUS.DELAY %0d during the sector", what, status_delay(status)));
    finish_plans();
    check_sector(plan, {what, ", sector"}, 0, load);
    check_delay(old_delay, {what, ", after the sector"});

    // a larger delay adds its words to the latency bound
    env.scoreboard.latency_allowance = (new_delay > old_delay) ? int'(new_delay - old_delay) : 0;
    plan = random_sector(random_offset(0.004), sector_bits);
    read_sector(plan, {what, ", next sector"}, 0, load);
    check_delay(new_delay, {what, ", next sector"});
    env.scoreboard.latency_allowance = 0;

    zone_setup[z].delay = old_delay;
    env.reg_write(nrc_off_zone_cfg(z), zone_cfg_word(z));
  endtask

  virtual task body();
    setup_loops();
    preset_on_read = 1'b1;
    sector_bits = 1024;
    program_sync();
    env.scoreboard.check_latency = 1'b1;

    // Zones 4 to 11 share their loop gains, as do 12 to 15, so these pairs
    // do not depend on which zone sets the gains once the zone is written.
    run_change(4, 11, 12);
    run_change(11, 4, 12);
    run_change(11, 4, 11);
    run_change(12, Zones - 1, 12);
    run_live_write(8);

    // the slowest and the fastest zone, whose gains differ
    run_change(0, Zones - 1, 12);
    run_change(Zones - 1, 0, 12);
    run_change(Zones - 1, 0, 11);
    report_latency();
  endtask

endclass

// =============================================================================
// Zone changes between the slowest and the fastest zone
// =============================================================================
class nrc_test_zone_extremes extends nrc_acq_test;

  task sector_in(int z, string what, int expect_held);
    nrc_sector_plan plan;
    nrc_load_t      load;
    env.wait_quiet();
    if (z != zone) select_loop_zone(z);
    plan = random_sector(random_offset(0.004), sector_bits);
    read_sector(plan, what, expect_held, load);
    check_delay(delay_of(z), what);
  endtask

  // A change of zone clears the frequency flag, so the first sector after it
  // loads the zone step and measures the offset.
  virtual task body();
    int top = Zones - 1;
    setup_loops();
    sector_bits = 1024;
    program_sync();
    env.scoreboard.check_latency = 1'b1;
    select_loop_zone(0);

    sector_in(0, "zone 0", 0);
    sector_in(top, "zone 0 to 15", 0);
    sector_in(0, "zone 15 to 0", 0);
    sector_in(0, "zone 0 again", -1);

    // several changes with no sector between them
    env.wait_quiet();
    select_loop_zone(top);
    select_loop_zone(0);
    select_loop_zone(top);
    sector_in(top, "zone 0 to 15 to 0 to 15", 0);
    env.wait_quiet();
    select_loop_zone(0);
    select_loop_zone(top);
    select_loop_zone(0);
    sector_in(0, "zone 15 to 0 to 15 to 0", 0);
    report_latency();
  endtask

endclass

// =============================================================================
// Read gate dropped while the delay line still holds the attempt
// =============================================================================
class nrc_test_gate_drop_line extends nrc_acq_test;

  int drop_words = 2;

  // The gate falls drop words after its rise and rises again drop_words
  // later on the same preamble. The preamble runs about 32 bits past the
  // load of the retry, as a normal one does, because a longer one leaves the
  // loop in Acquire on the preamble tone, where the phase wanders. The retry
  // start sees the gate low for fewer than 12 words, so it keeps the delay
  // in use. A retry that rises fewer than eight words after the cut start
  // is held until the eighth word, and its load counts from there.
  task drop_case(int z, longint drop, string what);
    nrc_sector_plan   cut;
    nrc_sector_plan   retry;
    nrc_sector_writer writer = new();
    longint           first;
    real              finish;
    int               state;

    gate_offset          = gate_placement();
    writer.preamble_bits = retry_preamble(z, retry_start(drop));
    writer.sync_pattern  = sync_pattern;
    writer.sync_length   = sync_length;
    writer.pad_bits      = pad_bits;
    writer.precoder      = postcoder;
    writer.write_random(sector_bits);
    env.wait_quiet();
    select_loop_zone(z);
    cut = loop_plan(ExpectReadEarly, random_offset(0.004), gate_offset);
    retry = loop_plan(ExpectGood, cut.frequency_offset, cut.gate_offset);
    retry.writer = writer;
    retry.data = writer.data;

    first = fresh_medium();
    cut.gate_rise = first + lead_words;
    cut.gate_end = cut.gate_rise + drop;
    cut.start_time = 8.0 * cut.gate_rise - cut.gate_offset * cut.samples_per_bit;
    retry.gate_rise = cut.gate_end + drop_words;
    retry.start_word = cut.gate_rise + retry_start(drop);
    retry.start_time = cut.start_time;
    env.source.channel.amplitude = eq_case.amplitude;
    place_bits(retry, writer.nrz, cut.start_time);
    finish = cut.start_time + (writer.nrz.size() + 2) * cut.samples_per_bit;
    retry.gate_end = longint'($ceil(finish / 8.0)) + 1;
    medium_free = longint'($ceil((finish + 12.0 * env.source.channel.pw50()) / 8.0)) + 2;

    env.source.add(lead_words, 1'b1);
    env.source.add(drop, 1'b1, 1'b1);
    env.source.add(drop_words, 1'b1);
    env.source.add(retry.gate_end - retry.gate_rise, 1'b1, 1'b1);
    env.source.add(16, 1'b1);
    plans.push_back(cut);
    plans.push_back(retry);

    wait_for_word(cut.gate_end - 1);
    state = env.model.state();
    finish_plans();
    expect_empty(plans.size() - 2, env.scoreboard.packets[$-1], CauseReadEarly);
    begin
      nrc_load_t load;
      check_sector(retry, {what, ", retry"}, 0, load);
      check_load_word(retry, load, z, {what, ", retry"});
    end
    check_delay(delay_of(z), what);
    $display("gate_drop_line: %s, gate fell %0d words after the rise in state %0d", what, drop,
             state);
  endtask

  // Retry start in words after the cut start, which starts on its rise
  function longint retry_start(longint drop);
    longint rise = drop + drop_words;
    return (rise < StartSpacing) ? StartSpacing : rise;
  endfunction

  function int unsigned retry_preamble(int z, longint start);
    int  window = zone_setup[z].win32 ? 32 : 16;
    real words = real'(start + window * zone_setup[z].win_count / 8 + 12 - delay_of(z));
    return int'(gate_offset + 8.0 * words / zone_samples_per_bit(z)) + 32;
  endfunction

  virtual task body();
    int z = Zones - 1;
    int window_words = zone_setup[z].win32 ? 4 : 2;
    int found = window_words * int'(zone_setup[z].win_count);

    setup_loops();
    preset_on_read = 1'b1;
    sector_bits = 1024;
    program_sync();
    env.scoreboard.check_latency = 1'b1;

    // A zone-0 sector ahead of a drop leaves a short delay, so that the
    // attempt in the top zone grows it. The drops fall in Search and between the find
    // and the slot of the load.
    zone0_sector();
    drop_case(z, window_words + 1, $sformatf("zone %0d, delay grown, drop in Search", z));
    zone0_sector();
    drop_case(z, found + 4, $sformatf("zone %0d, delay grown, drop before the load", z));
    drop_case(z, found + 4, $sformatf("zone %0d, delay kept, drop before the load", z));
  endtask

  task zone0_sector();
    nrc_sector_plan plan;
    nrc_load_t      load;
    env.wait_quiet();
    select_loop_zone(0);
    plan = random_sector(random_offset(0.004), sector_bits);
    read_sector(plan, "zone 0 ahead of a drop", 0, load);
    check_delay(delay_of(0), "zone 0 ahead of a drop");
  endtask

endclass

// =============================================================================
// Split sectors in the top zones
// =============================================================================
class nrc_test_split_top extends nrc_acq_test;

  task run_split(int z);
    nrc_sector_plan plan;
    nrc_load_t      found        [$];
    nrc_packet      packet;
    real            worst_first;
    real            worst_second;
    int             beats;
    string          what;

    what = $sformatf("zone %0d", z);
    env.wait_quiet();
    sector_bits = nrc_random::range(1024, 2048);
    split_bits  = nrc_random::range(256, sector_bits - 256);
    program_sync();
    select_loop_zone(z);

    plan = loop_plan(ExpectGood, random_offset(0.004), gate_placement());
    plan.resync_offset = gate_placement();
    plan.writer = new_writer(split_bits);
    plan.resync = new_writer(sector_bits - split_bits);
    if (plan.resync.preamble_bits < 128) fail_test("resync preamble shorter than 128 bits");
    schedule_split(plan, nrc_random::range(24, 64));
    finish_plans();

    loads_of(plan, found);
    if (found.size() != 2) fail_test($sformatf("%s: %0d loads", what, found.size()));
    if (found[0].held || !found[1].held)
      fail_test($sformatf("%s: loads held %0d and %0d", what, found[0].held, found[1].held));
    if (found[0].word >= plan.servo_rise || found[1].word < plan.servo_fall)
      fail_test($sformatf("%s: loads at words %0d and %0d", what, found[0].word, found[1].word));
    worst_first = check_no_slip(plan, found[0], plan.servo_rise - 1, plan.writer.nrz.size(), what);
    worst_second = check_no_slip(plan, found[1], plan.gate_end, plan.resync.nrz.size(), what);

    // the second part starts a new beat
    packet = env.scoreboard.packets[$];
    beats = (split_bits + 7) / 8 + (sector_bits - split_bits + 7) / 8;
    if (packet.beats != beats)
      fail_test($sformatf("%s: %0d beats, expected %0d", what, packet.beats, beats));
    check_loop_registers(what);
    $display("split_top: %s, %0d + %0d bits, wedge %0d words, resync load at preamble bit %.1f",
             what, split_bits, sector_bits - split_bits, plan.servo_fall - plan.servo_rise,
             load_position(plan, found[1]));
    $display("split_top: %s, worst phase %.3f and %.3f bit", what, worst_first, worst_second);
    env.model.word_log.delete();
  endtask

  virtual task body();
    setup_loops();
    preset_on_read = 1'b1;
    env.scoreboard.check_latency = 1'b1;
    for (int z = 11; z < Zones; z++) run_split(z);
    run_split(Zones - 1);
    report_latency();
  endtask

endclass

// =============================================================================
// Split sectors ended inside the wedge
// =============================================================================
class nrc_test_split_edges extends nrc_acq_test;

  // The first part, then a wedge in which the read gate falls cut words in.
  // With servo_to_end the servo gate falls with the read gate, else it stays
  // high for the rest of the wedge.
  task run_cut(int z, int unsigned first_bits, longint wedge_words, longint cut, bit servo_to_end,
               string what);
    nrc_sector_plan plan;
    nrc_packet      packet;
    longint         first;
    real            part_end;
    bit             wedge_nrz[$];
    int             beats;

    env.wait_quiet();
    sector_bits = first_bits + 512;
    split_bits  = first_bits;
    program_sync();
    select_loop_zone(z);
    plan = loop_plan(ExpectReadEarly, random_offset(0.004), gate_placement());
    plan.writer = new_writer(split_bits);
    plan.data = plan.writer.data;

    first = fresh_medium();
    plan.gate_rise = first + lead_words;
    plan.start_time = 8.0 * plan.gate_rise - plan.gate_offset * plan.samples_per_bit;
    env.source.channel.amplitude = eq_case.amplitude;
    place_bits(plan, plan.writer.nrz, plan.start_time);
    part_end = plan.start_time + (plan.writer.nrz.size() + 2) * plan.samples_per_bit;
    plan.servo_rise = longint'($ceil(part_end / 8.0)) + 1;
    plan.servo_fall = plan.servo_rise + wedge_words;
    plan.gate_end = servo_to_end ? plan.servo_fall : plan.servo_rise + cut;
    repeat (int'(8.0 * wedge_words / plan.samples_per_bit)) wedge_nrz.push_back(1'($urandom));
    env.source.channel.place(wedge_nrz, 8.0 * plan.servo_rise);
    medium_free = plan.servo_fall + 16;

    env.source.add(lead_words, 1'b1);
    env.source.add(plan.servo_rise - plan.gate_rise, 1'b1, 1'b1);
    env.source.add(plan.gate_end - plan.servo_rise, 1'b1, 1'b1, 1'b1);
    env.source.add(plan.servo_fall - plan.gate_end, 1'b1, 1'b0, 1'b1);
    env.source.add(16, 1'b1);
    plans.push_back(plan);
    finish_plans();

    // the first part whole, then one empty closing beat
    packet = env.scoreboard.packets[$];
    beats  = (split_bits + 7) / 8 + 1;
    if (packet.data.size() != split_bits || packet.beats != beats || packet.last_keep != 8'h00)
      fail_test($sformatf(
                "%s: %0d bits in %0d beats, TKEEP %02x, expected %0d bits in %0d beats",
                what,
                packet.data.size(),
                packet.beats,
                packet.last_keep,
                split_bits,
                beats
                ));
    check_loop_registers(what);
    $display("split_edges: %s, %0d bits then READ_EARLY in %0d beats", what, split_bits,
             packet.beats);
    env.model.word_log.delete();
  endtask

  virtual task body();
    setup_loops();
    preset_on_read = 1'b1;
    env.scoreboard.check_latency = 1'b1;
    run_cut(3, 512, 48, 20, 1'b0, "zone 3, read gate falls in the wedge");
    run_cut(3, 301, 40, 40, 1'b1, "zone 3, servo gate high until the read gate falls");
    run_cut(Zones - 1, 517, 48, 9, 1'b0, "zone 15, read gate falls in the wedge");
    run_cut(Zones - 1, 640, 32, 32, 1'b1, "zone 15, servo gate high until the read gate falls");

    // a whole sector afterwards
    begin
      nrc_sector_plan plan;
      nrc_load_t      load;
      env.wait_quiet();
      split_bits  = 0;
      sector_bits = 1024;
      program_sync();
      plan = random_sector(random_offset(0.004), sector_bits);
      read_sector(plan, "whole sector after the cuts", 0, load);
    end
  endtask

endclass

// =============================================================================
// Sync miss ended by a read-gate fall just after the window
// =============================================================================
class nrc_test_sync_miss_late_fall extends nrc_edge_test;

  localparam int Zone = 3;

  // The window lies in the preamble, whose postcoded bits are all ones, so
  // no mark can be found. The gate falls delta bits after B + HI + L, which
  // the framer learns before it has judged the window when delta is small.
  virtual task body();
    int deltas[$];
    int misses = 0;
    int early = 0;

    load_case("eq_pr4_d20.txt");
    env.scoreboard.check_latency = 1'b1;
    gate_offset = 1.0 + real'($urandom % 6000) / 1000.0;
    sector_bits = 512;
    window_low = 8;
    program_datapath();

    program_undelayed_zone(Zone);
    start_monitor();
    void'(good_sector());
    finish_plans();

    for (int d = -3; d <= 40; d++) deltas.push_back(d);
    deltas.push_back(56);
    deltas.push_back(72);
    foreach (deltas[i]) begin
      int           delta = deltas[i];
      nrc_expect_e  kind = (delta < 0) ? ExpectReadEarly : ExpectSyncMiss;
      nrc_nco_track from_start = new();
      nrc_nco_track track;
      nrc_edge_plan plan;
      longint       rise;
      int           length = 0;
      longint       span;

      // gate length that leaves room for the window before the fall
      from_start.load(zone_step(Zone), phase_preset);
      do begin
        from_start.advance();
        length++;
      end while (from_start.bits < longint'(delta) + sync_length + window_low + 2);
      span = from_start.bits;
      window_high = int'(span) - delta - int'(sync_length);
      if (window_high < window_low) fail_test($sformatf("delta %0d: window too short", delta));

      env.wait_quiet();
      program_sync();
      rise  = earliest_rise();
      track = track_to(rise);
      plan  = edge_plan(kind, sector_bits, pad_bits);
      if (span + 2 >= plan.mark_offset + sync_length)
        fail_test($sformatf("delta %0d: the gate reaches the mark", delta));
      plan.start_index = track.bits;
      plan.data_index  = -1;
      plan.end_index   = track.bits + span;
      plan.sector_bits = sector_bits;
      place_single(plan, track.word, track.word + length);
      finish_plans();
      check_indices(plans.size() - 1, plan);
      expect_empty(plans.size() - 1, env.scoreboard.packets[$],
                   (delta < 0) ? CauseReadEarly : CauseSyncMiss);
      if (delta < 0) early++;
      else misses++;
    end
    $display("sync_miss_late_fall: zone %0d, %0d falls after the window gave SYNC_MISS", Zone,
             misses);
    $display("sync_miss_late_fall: zone %0d, %0d falls before its end gave READ_EARLY", Zone,
             early);
  endtask

endclass

// =============================================================================
// Wedge between the last window of a search and its timeout slot
// =============================================================================
class nrc_test_split_search_timeout extends nrc_acq_test;

  localparam int ResyncPreamble = 160;
  localparam int HoldWords = 16;
  localparam int SlotLag = 12;

  int cases;
  int before_slot;

  // The read gate rises on word R over random data. Search windows start on
  // word R + 1 and take N/8 words each, so the last one, window T, ends in
  // w_e = R + T·N/8 and its timeout is due in slot w_e + 12. A servo gate
  // rising on w_e + after is applied in slot w_e + after + D, which is no
  // later than the timeout slot while after <= 12 - D.
  task run_case(int z, int unsigned timeout, int after, longint wedge_words, string what);
    nrc_sector_plan          plan;
    nrc_sector_writer        resync;
    nrc_model_attempt        attempt;
    nrc_load_t               found        [$];
    nrc_packet               packet;
    bit                      first_nrz    [$];
    logic             [31:0] mag_before;
    logic             [31:0] phase_before;
    logic             [31:0] polls        [$];
    bit                      states_seen  [int];
    bit                      model_states [int];
    longint                  first;
    longint                  last_window;
    longint                  resume_word;
    real                     spb;
    real                     finish;
    int                      random_bits;
    int                      window_words;

    env.wait_quiet();
    pre_timeout = timeout;
    env.reg_write(nrc_off_pre_timeout(), pre_timeout);
    select_loop_zone(z);
    env.reg_read(nrc_off_load_mag(), mag_before);
    env.reg_read(nrc_off_load_phase(), phase_before);

    // first part without a preamble, wedge, resync preamble
    resync               = new();
    resync.preamble_bits = ResyncPreamble;
    resync.sync_pattern  = sync_pattern;
    resync.sync_length   = sync_length;
    resync.pad_bits      = pad_bits;
    resync.precoder      = postcoder;
    resync.write_random(sector_bits - split_bits);

    // The resume keeps the zone step of the start, because no load of the
    // first part measured the frequency, so the offset is kept small.
    plan             = loop_plan(ExpectAny, random_offset(0.0005), gate_placement());
    plan.resync      = resync;
    spb              = plan.samples_per_bit;
    first            = fresh_medium();
    plan.gate_rise   = first + lead_words;
    plan.start_time  = 8.0 * plan.gate_rise - plan.gate_offset * spb;
    window_words     = zone_setup[z].win32 ? 4 : 2;
    last_window      = plan.gate_rise + longint'(timeout) * window_words;
    plan.servo_rise  = last_window + after;
    plan.servo_fall  = plan.servo_rise + wedge_words;
    resume_word      = plan.servo_fall;

    // resync preamble from up to four bits before the fall, random bits ahead of it
    plan.resync_time = 8.0 * plan.servo_fall - 4.0 * nrc_random::uniform() * spb;
    if (plan.resync_time < 8.0 * plan.servo_rise) plan.resync_time = 8.0 * plan.servo_rise;

    random_bits = int'($floor((plan.resync_time - plan.start_time) / spb));
    repeat (random_bits) first_nrz.push_back(1'($urandom));
    env.source.channel.samples_per_bit = spb;
    env.source.channel.amplitude       = eq_case.amplitude;
    env.source.channel.place(first_nrz, plan.start_time);
    env.source.channel.place(resync.nrz, plan.resync_time);
    finish        = plan.resync_time + (resync.nrz.size() + 2) * spb;
    plan.gate_end = longint'($ceil(finish / 8.0)) + 1 + HoldWords;
    medium_free   = longint'($ceil((finish + 12.0 * env.source.channel.pw50()) / 8.0)) + 2;

    env.source.add(lead_words, 1'b1);
    env.source.add(plan.servo_rise - plan.gate_rise, 1'b1, 1'b1);
    env.source.add(wedge_words, 1'b1, 1'b1, 1'b1);
    env.source.add(plan.gate_end - plan.servo_fall, 1'b1, 1'b1);
    env.source.add(16, 1'b1);
    plans.push_back(plan);

    // the search has timed out, with its slot where the rule puts it
    wait_for_word(plan.servo_rise - 1);
    attempt = env.model.acq_attempt;
    if (attempt == null || !env.model.acq_timed_out)
      fail_test($sformatf("%s: the model has no timed-out search before the wedge", what));
    if (env.model.timeout_slot != last_window + SlotLag)
      fail_test($sformatf(
                "%s: the model slots the timeout at %0d, expected w_e + 12 = %0d",
                what,
                env.model.timeout_slot,
                last_window + SlotLag
                ));

    // acquisition state through STATUS while the second part is read
    wait_for_word(resume_word);
    while (env.word < plan.gate_end - 2) begin
      logic [31:0] status;
      read_status(status);
      if (env.word < plan.gate_end) polls.push_back(status);
    end
    finish_plans();

    // one empty closing beat, because the first part has no mark and the
    // wedge cuts its sync window short
    if (attempt.suspend >= attempt.start + window_high + sync_length)
      fail_test($sformatf("%s: the wedge comes after the whole sync window", what));
    packet = env.scoreboard.packets[$];
    expect_empty(plans.size() - 1, packet, CauseServoEarly);
    if (attempt.resume < 0 || attempt.found[1] < 0)
      fail_test($sformatf("%s: the model drops the resume or its load", what));

    // exactly one load, the phase-only load of the resume
    loads_of(plan, found);
    if (found.size() != 1 || !found[0].resume || !found[0].held || found[0].word < plan.servo_fall)
      fail_test($sformatf("%s: the model gives %0d loads, not one resume load", what, found.size()
                ));
    if (env.model.load_mag() == mag_before || env.model.load_phase() == phase_before)
      fail_test($sformatf("%s: the resume load leaves LOAD_MAG or LOAD_PHASE as it was", what));
    check_with_model(nrc_off_load_mag(), {"LOAD_MAG after the resume, ", what});
    check_with_model(nrc_off_load_phase(), {"LOAD_PHASE after the resume, ", what});

    // Acquire and Track after the resume, with the attempt open throughout
    foreach (env.model.word_log[i]) begin
      nrc_word_obs_t entry = env.model.word_log[i];
      if (entry.word >= resume_word && entry.word < plan.gate_end) model_states[entry.state] = 1'b1;
    end
    if (!model_states.exists(StateAcquire) || !model_states.exists(StateTrack))
      fail_test($sformatf("%s: the model has no Acquire and Track after the resume", what));
    foreach (polls[i]) begin
      if (!polls[i][nrc_status_attempt_shift()])
        fail_test($sformatf("%s: STATUS 0x%08x after the resume, no attempt open", what, polls[i]));
      states_seen[int'((polls[i]>>nrc_status_acq_state_shift())&7)] = 1'b1;
    end
    if (!states_seen.exists(nrc_acq_state_acquire()) || !states_seen.exists(nrc_acq_state_track()))
      fail_test($sformatf(
                "%s: STATUS.ACQ_STATE missed Acquire or Track in %0d reads", what, polls.size()));

    void'(check_no_slip(plan, found[0], plan.gate_end, resync.nrz.size(), what));
    check_loop_registers(what);
    if (resume_word < last_window + SlotLag) before_slot++;
    $display("split_search_timeout: %s, timeout slot %0d, wedge %0d to %0d, load word %0d", what,
             last_window + SlotLag, plan.servo_rise, plan.servo_fall, found[0].word);
    env.model.word_log.delete();
    cases++;
  endtask

  // Every wedge start the delay allows, with a wedge of 20 words and with
  // wedges of one to three words, whose resume words cover w_e + 2 to
  // w_e + 15 - D
  task sweep_zone(int z, int unsigned timeouts[$]);
    int reach = SlotLag - delay_of(z);
    int turn = 0;
    if (zone_setup[z].win32 || delay_of(z) >= SlotLag)
      fail_test($sformatf("zone %0d does not leave room for a wedge before the slot", z));
    foreach (timeouts[i]) begin
      int after = 1 + i % reach;
      run_case(z, timeouts[i], after, 20, $sformatf(
               "zone %0d, T %0d, wedge of 20 words from w_e + %0d", z, timeouts[i], after));
    end
    for (int after = 1; after <= reach; after++) begin
      for (int length = 1; length <= 3; length++) begin
        int unsigned timeout = timeouts[turn++%timeouts.size()];
        run_case(z, timeout, after, length, $sformatf(
                 "zone %0d, T %0d, wedge of %0d words from w_e + %0d", z, timeout, length, after));
      end
    end
  endtask

  virtual task body();
    setup_loops();
    sector_bits = 600;
    split_bits  = 300;
    program_sync();
    sweep_zone(1, '{8, 9, 10, 11, 12, 13, 14, 15, 16, 17});
    sweep_zone(10, '{8, 13, 17});
    $display("split_search_timeout: %0d cases, %0d with the resume word before the timeout slot",
             cases, before_slot);
  endtask

endclass

// =============================================================================
// Restart after a wedge that follows a search timeout
// =============================================================================
// The read gate rises on word R over random data, so the search times out
// with its last window ending in w_e = R + T·N/8 and its timeout in slot
// w_e + 12. A servo gate high from w_e + after for length words reaches the
// slots after that slot, where the attempt has already ended, so it leaves no
// resume. The read gate stays high on the servo-fall word, is low for low
// words and rises over a split sector, whose start must come on the rise
// word. The zone's VGA field is raised by one code during the first search,
// so vga_code_o shows the word of the second start. With find_window set, a
// preamble tone makes that window the find, whose last sample is in word
// w_f. The wedge then suspends the attempt, but a start on w_f + 9 or earlier
// is spaced from the first start alone, and one on w_f + 8 or earlier drops
// the find, so the first packet is NO_PREAMBLE. A later start waits for eight
// words after the resume word.
class nrc_test_late_wedge_restart extends nrc_acq_test;

  localparam int Timeout = 10;
  localparam int SlotLag = 12;
  localparam int SectorWedge = 20;

  // tone gain under test, zero unless +late_agc is given
  bit late_agc;
  // PRE_TIMEOUT other than the one the wedge is placed against
  bit late_timeout;

  function new();
    snr_db = 30.0;
  endfunction

  task run_case(int z, int after, int length, int low, int find_window, string what);
    nrc_sector_plan timed_out;
    nrc_sector_plan plan;
    nrc_load_t      found        [$];
    bit             random_nrz   [$];
    bit             tone_nrz     [$];
    real            tone_time;
    bit             wedge_nrz    [$];
    longint         first;
    longint         last_window;
    longint         servo_fall;
    longint         rise;
    longint         sector_servo;
    longint         found_end;
    longint         start_expected;
    int             first_cause;
    string          report;
    real            spb;
    real            part_end;
    real            finish;
    int unsigned    vga;
    int             window_words;
    int             tone_bits;
    int             random_bits;
    int             wedge_bits;
    nrc_expect_e    second_kind;

    env.wait_quiet();
    select_loop_zone(z);
    env.reg_write(nrc_off_ctrl(), ctrl_word() | (32'd1 << nrc_ctrl_agc_en_shift()));
    window_words = zone_setup[z].win32 ? 4 : 2;
    if (after + delay_of(z) <= SlotLag || after + length - 1 > 8)
      fail_test($sformatf("%s: the wedge does not lie between the timeout slot and w_e + 8", what));

    // first attempt, over random data unless a tone makes a late find
    timed_out = loop_plan((find_window > 0) ? ExpectAny : ExpectNoPreamble, 0.0, 0.0);
    spb = timed_out.samples_per_bit;
    first = fresh_medium();
    timed_out.gate_rise = first + lead_words;
    timed_out.start_time = 8.0 * timed_out.gate_rise;
    last_window = timed_out.gate_rise + longint'(Timeout) * window_words;
    timed_out.servo_rise = last_window + after;
    servo_fall = timed_out.servo_rise + length;
    timed_out.servo_fall = servo_fall;
    timed_out.gate_end = servo_fall + 1;
    rise = timed_out.gate_end + low;

    // second start and first packet by the late-wedge rule
    found_end = last_window - longint'(window_words) * (Timeout - find_window);
    start_expected = rise;
    first_cause = CauseNoPreamble;
    if (find_window > 0 && rise > found_end + 8) first_cause = CauseServoEarly;
    if (find_window > 0 && rise > found_end + 9 && rise < servo_fall + 8)
      start_expected = servo_fall + 8;

    // split sector from 1 to 5 bits before the rise
    second_kind = (find_window > 0) ? ExpectAny : ExpectGood;
    plan = loop_plan(second_kind, random_offset(0.002), 1.0 + 4.0 * nrc_random::uniform());
    plan.writer = new_writer(split_bits);
    plan.resync = new_writer(sector_bits - split_bits);
    plan.resync.preamble_bits = 160;
    plan.resync.write_random(sector_bits - split_bits);
    plan.data = plan.writer.data;
    foreach (plan.resync.data[i]) plan.data.push_back(plan.resync.data[i]);
    plan.gate_rise  = rise;
    plan.start_time = 8.0 * rise - plan.gate_offset * plan.samples_per_bit;

    // random bits, or a tone from the first window of the run, up to the sector
    env.source.channel.samples_per_bit = spb;
    env.source.channel.amplitude       = eq_case.amplitude;
    tone_time                          = plan.start_time;
    if (find_window > 0) begin
      int count = (zone_setup[z].win_count < 2) ? 2 : int'(zone_setup[z].win_count);
      tone_time = 8.0 * (timed_out.gate_rise + 1 + window_words * (find_window - count));
      tone_bits = int'($floor((plan.start_time - tone_time) / spb)) - 2;
      for (int j = 0; j < tone_bits; j++) tone_nrz.push_back(((j % 4) < 2) ? 1'b1 : 1'b0);
      env.source.channel.place(tone_nrz, tone_time);
    end
    random_bits = int'($floor((tone_time - timed_out.start_time) / spb)) - 2;
    repeat (random_bits) random_nrz.push_back(1'($urandom));
    env.source.channel.place(random_nrz, timed_out.start_time);

    // first part, wedge and resumed part
    place_bits(plan, plan.writer.nrz, plan.start_time);
    part_end         = plan.start_time + (plan.writer.nrz.size() + 2) * plan.samples_per_bit;
    sector_servo     = longint'($ceil(part_end / 8.0)) + 1;
    plan.servo_rise  = sector_servo;
    plan.servo_fall  = sector_servo + SectorWedge;
    plan.resync_time = 8.0 * plan.servo_fall - 2.0 * plan.samples_per_bit;
    wedge_bits = int'($floor((plan.resync_time - 8.0 * sector_servo) / plan.samples_per_bit)) - 24;
    repeat (wedge_bits) wedge_nrz.push_back(1'($urandom));
    env.source.channel.place(wedge_nrz, 8.0 * sector_servo);
    env.source.channel.place(plan.resync.nrz, plan.resync_time);
    finish        = plan.resync_time + (plan.resync.nrz.size() + 2) * plan.samples_per_bit;
    plan.gate_end = longint'($ceil(finish / 8.0)) + 1;
    medium_free   = longint'($ceil((finish + 12.0 * env.source.channel.pw50()) / 8.0)) + 2;

    env.source.add(lead_words, 1'b1);
    env.source.add(timed_out.servo_rise - timed_out.gate_rise, 1'b1, 1'b1);
    env.source.add(length, 1'b1, 1'b1, 1'b1);
    env.source.add(1, 1'b1, 1'b1);
    env.source.add(low, 1'b1);
    env.source.add(sector_servo - rise, 1'b1, 1'b1);
    env.source.add(SectorWedge, 1'b1, 1'b1, 1'b1);
    env.source.add(plan.gate_end - plan.servo_fall, 1'b1, 1'b1);
    env.source.add(16, 1'b1);
    plans.push_back(timed_out);
    plans.push_back(plan);

    // VGA field for the second start, written during the first search
    vga = zone_setup[z].vga + 1;
    wait_for_word(timed_out.gate_rise + 1);
    zone_setup[z].vga = vga;
    write_live(nrc_off_zone_cfg(z), zone_cfg_word(z));
    if (env.word >= last_window) fail_test($sformatf("%s: VGA written too late", what));

    wait_for_word(timed_out.servo_rise - 1);
    if (find_window == 0 && (env.model.acq_attempt == null || !env.model.acq_timed_out ||
                             env.model.timeout_slot != last_window + SlotLag))
      fail_test($sformatf("%s: the model has no timeout in slot w_e + 12 before the wedge", what));
    if (find_window > 0 && (env.model.acq_attempt == null || env.model.acq_timed_out))
      fail_test($sformatf("%s: the model has no find before the wedge", what));

    finish_plans();
    check_vga_model(timed_out.gate_rise - 8, plan.gate_end, what);
    if (!late_agc && !late_timeout) begin
      check_vga_code(timed_out.gate_rise + 2, start_expected + 1, vga - 1, {what, ", first start"});
      check_vga_code(start_expected + 2, start_expected + 16, vga, {what, ", second start"});
    end
    if (!late_timeout) expect_cause(plans.size() - 2, env.scoreboard.packets[$-1], first_cause);
    loads_of(plan, found);
    if (find_window == 0 && found.size() != 2)
      fail_test($sformatf("%s: %0d loads in the split sector", what, found.size()));
    check_loop_registers(what);
    report = $sformatf("late_wedge_restart: %s, w_e %0d, w_f %0d, wedge %0d to %0d", what,
                       last_window, (find_window > 0) ? found_end : -1, timed_out.servo_rise,
                       servo_fall - 1);
    report = {report, $sformatf(", rise %0d, start %0d", rise, start_expected)};
    report = {report, $sformatf(", %0d loads from word %0d", found.size(),
                                (found.size() > 0) ? found[0].word : -1)};
    $display("%s", report);
    env.model.word_log.delete();
  endtask

  // +late_zone, +late_after, +late_length, +late_low and +late_find run one
  // case. +late_agc sets AGC_GAIN (hex), so that the windows after a dropped
  // find show their tone updates. +late_timeout sets PRE_TIMEOUT while the
  // wedge stays placed against window 10, and the checks that assume a late
  // wedge are then left to the model.
  virtual task body();
    int z = Zones - 1;
    int after = 2;
    int length = 1;
    int low = 1;
    int find_window = 0;
    bit one_case;
    string what;

    setup_loops();
    preset_on_read = 1'b1;
    pre_timeout    = Timeout;
    sector_bits    = 600;
    split_bits     = 300;
    program_sync();
    env.reg_write(nrc_off_pre_timeout(), pre_timeout);
    env.reg_write(nrc_off_agc_gain(), 32'd0);
    begin
      logic [31:0] value;
      if ($value$plusargs("late_agc=%h", value)) begin
        late_agc = 1'b1;
        env.reg_write(nrc_off_agc_gain(), value);
      end
      if ($value$plusargs("late_timeout=%d", value)) begin
        late_timeout = 1'b1;
        env.reg_write(nrc_off_pre_timeout(), value);
      end
    end
    fork
      trace_vga();
    join_none

    one_case = $value$plusargs("late_zone=%d", z);
    one_case |= $value$plusargs("late_after=%d", after);
    one_case |= $value$plusargs("late_length=%d", length);
    one_case |= $value$plusargs("late_low=%d", low);
    one_case |= $value$plusargs("late_find=%d", find_window);
    if (one_case) begin
      what = $sformatf("zone %0d, wedge of %0d words from w_e + %0d, %0d low, find window %0d", z,
                       length, after, low, find_window);
      run_case(z, after, length, low, find_window, what);
    end else begin
      run_case(Zones - 1, 2, 1, 1, 0, "zone 15, wedge on w_e + 2, one low word");
      run_case(Zones - 1, 1, 7, 5, 0, "zone 15, wedge from w_e + 1 to w_e + 7, five low words");
      run_case(Zones - 1, 4, 3, 2, 0, "zone 15, wedge from w_e + 4 to w_e + 6, two low words");
      run_case(8, 4, 2, 3, 0, "zone 8, wedge from w_e + 4 to w_e + 5, three low words");
      run_case(5, 6, 1, 1, 0, "zone 5, wedge on w_e + 6, one low word");
      run_case(Zones - 1, 1, 2, 3, Timeout - 3,
               "zone 15, find in window 7, wedge from w_e + 1 to w_e + 2, three low words");
      run_case(Zones - 1, 1, 1, 1, Timeout, "zone 15, find in window 10, rise on w_f + 4");
      run_case(12, 2, 1, 2, Timeout - 1, "zone 12, find in window 9, rise on w_f + 8");
      run_case(8, 4, 1, 3, Timeout, "zone 8, find in window 10, rise on w_f + 9");
      run_case(Zones - 1, 1, 3, 5, Timeout, "zone 15, find in window 10, rise on w_f + 10");
      run_case(Zones - 2, 1, 1, 1, Timeout - 2, "zone 14, find in window 8, rise on w_f + 8");
    end
  endtask

endclass

// =============================================================================
// CTRL.ZONE written during a sector, the next sector in the new zone
// =============================================================================
// The zone-0 packet completes after the write, so it must leave the
// frequency-valid flag clear and the zone-15 start must load the zone step.
// The same pair runs with the write made once the zone-0 packet has left.
// The taps are written once the flag has been read. Ten writes take longer
// than what is left of the 100-word gap, so the last ones land during the
// zone-15 search, which their unchanged values leave alone.
class nrc_test_zone_write_next_sector extends nrc_acq_test;

  localparam int GapWords = 100;
  localparam int DataBits = 1500;
  localparam int Rounds   = 3;
  localparam int LastZone = Zones - 1;

  function new();
    snr_db = 26.0;
  endfunction

  task write_taps();
    for (int i = 0; i < Taps; i++) write_live(nrc_off_eq_tap(i), 32'(eq_case.taps[i]) & 32'h3FF);
  endtask

  task run_pair(bit after_packet, int round);
    nrc_sector_plan first;
    nrc_sector_plan second;
    nrc_load_t      load;
    logic    [31:0] status;
    longint         rate_word;
    int             delivered;
    string          what;

    if (after_packet) what = $sformatf("round %0d, CTRL.ZONE written after the zone-0 packet", round);
    else what = $sformatf("round %0d, CTRL.ZONE written during the zone-0 sector", round);
    env.wait_quiet();
    select_loop_zone(0);
    if (lock_threshold(LastZone) > lock_threshold(0))
      env.reg_write(nrc_off_lock_thresh(), lock_threshold(LastZone));
    first              = random_sector(random_offset(0.004), DataBits);
    second             = plan_in_zone(LastZone, random_offset(0.004), DataBits);
    second.gate_offset = 4.0 + 4.0 * nrc_random::uniform();
    delivered          = env.scoreboard.packets.size();
    schedule_pair(first, second, GapWords);
    rate_word = longint'($floor(second.start_time / 8.0));
    fork
      switch_rate_at(rate_word, second.samples_per_bit);
    join_none

    zone            = LastZone;
    samples_per_bit = zone_samples_per_bit(LastZone);
    if (!after_packet) begin
      wait_for_word((first.gate_rise + first.gate_end) / 2);
      write_live(nrc_off_ctrl(), ctrl_word());
      if (env.word >= first.gate_end - 8) fail_test($sformatf("%s: zone written too late", what));
    end
    // flag after the zone-0 packet, then the taps
    wait_for_word(first.gate_end + 1);
    while (env.scoreboard.packets.size() == delivered) begin
      if (env.word >= second.gate_rise - 40)
        fail_test($sformatf("%s: no zone-0 packet by word %0d", what, env.word));
      env.wait_words(1);
    end
    if (after_packet) write_live(nrc_off_ctrl(), ctrl_word());
    read_status(status);
    if (status[nrc_status_freq_valid_shift()])
      fail_test($sformatf("%s: STATUS.FREQ_VALID set after the zone-0 packet", what));
    if (env.word + 3 >= second.gate_rise)
      fail_test($sformatf("%s: zone written and STATUS read by word %0d, rise at %0d", what,
                          env.word, second.gate_rise));
    write_taps();
    env.scoreboard.zone = LastZone;
    finish_plans();

    check_sector(first, {what, ", zone 0"}, -1, load, 1'b1);
    check_sector(second, {what, ", zone 15"}, -1, load);
    if (load.start_held)
      fail_test($sformatf("%s: the zone-15 start kept the frequency of zone 0", what));
  endtask

  // +next_sector_part=during or after runs one kind of pair alone
  virtual task body();
    string part = "";
    setup_loops();
    preset_on_read = 1'b0;
    sector_bits = DataBits;
    program_sync();
    env.scoreboard.check_latency = 1'b1;
    void'($value$plusargs("next_sector_part=%s", part));
    for (int round = 0; round < Rounds; round++) begin
      if (part != "after") run_pair(1'b0, round);
      if (part != "during") run_pair(1'b1, round);
    end
    report_latency();
  endtask

endclass

// =============================================================================
// CTRL.ZONE written during a sector with AGC off
// =============================================================================
// The two zones have VGA presets 128 and 144. With AGC off the code must
// keep the preset of the attempt's zone through the sector and take the new
// zone's preset at the next start. Each sector's amplitude is scaled so that
// its own preset gives the usual signal.
class nrc_test_vga_agc_off_zone_write extends nrc_acq_test;

  localparam int GapWords = 100;
  localparam int DataBits = 1500;
  localparam int LowVga   = 128;
  localparam int HighVga  = 144;

  function new();
    snr_db = 30.0;
  endfunction

  task switch_medium_at(longint word, real rate, real amplitude);
    wait_for_word(word - 1);
    env.source.channel.samples_per_bit = rate;
    env.source.channel.amplitude       = amplitude;
  endtask

  task run_pair(int from_zone, int to_zone);
    nrc_sector_plan first;
    nrc_sector_plan second;
    nrc_load_t      load;
    real            first_amplitude;
    real            second_amplitude;
    string          what;

    what = $sformatf("zone %0d (VGA %0d) to zone %0d (VGA %0d)", from_zone,
                     zone_setup[from_zone].vga, to_zone, zone_setup[to_zone].vga);
    env.wait_quiet();
    select_loop_zone(from_zone);
    if (lock_threshold(to_zone) > lock_threshold(from_zone))
      env.reg_write(nrc_off_lock_thresh(), lock_threshold(to_zone));
    first  = random_sector(random_offset(0.004), DataBits);
    second = plan_in_zone(to_zone, random_offset(0.004), DataBits);
    schedule_pair(first, second, GapWords);
    first_amplitude  = eq_case.amplitude / nrc_afe::gain(8'(zone_setup[from_zone].vga));
    second_amplitude = eq_case.amplitude / nrc_afe::gain(8'(zone_setup[to_zone].vga));
    env.source.channel.amplitude = first_amplitude;
    fork
      switch_medium_at(longint'($floor(second.start_time / 8.0)), second.samples_per_bit,
                       second_amplitude);
    join_none

    zone            = to_zone;
    samples_per_bit = zone_samples_per_bit(to_zone);
    wait_for_word((first.gate_rise + first.gate_end) / 2);
    write_live(nrc_off_ctrl(), ctrl_word());
    if (env.word >= first.gate_end - 8) fail_test($sformatf("%s: zone written too late", what));
    env.scoreboard.zone = to_zone;

    // code through the first sector, before its data is judged
    wait_for_word(first.gate_end + 4);
    check_vga_model(first.gate_rise - 8, first.gate_end, {what, ", first sector"});
    check_vga_code(first.gate_rise + 2, first.gate_end, zone_setup[from_zone].vga,
                   {what, ", first sector"});

    finish_plans();
    check_vga_model(first.gate_end, second.gate_end, {what, ", second sector"});
    check_vga_code(first.gate_end, second.gate_rise + 1, zone_setup[from_zone].vga,
                   {what, ", before the second start"});
    check_vga_code(second.gate_rise + 2, second.gate_end, zone_setup[to_zone].vga,
                   {what, ", second sector"});
    check_sector(first, {what, ", first"}, -1, load, 1'b1);
    check_sector(second, {what, ", second"}, -1, load);
    clear_vga_trace();
  endtask

  virtual task body();
    int low_zone  = nrc_random::range(0, Zones - 1);
    int high_zone = (low_zone + nrc_random::range(1, Zones - 1)) % Zones;
    setup_loops();
    preset_on_read = 1'b1;
    sector_bits = DataBits;
    program_sync();
    env.scoreboard.check_latency = 1'b1;
    zone_setup[low_zone].vga  = LowVga;
    zone_setup[high_zone].vga = HighVga;
    env.reg_write(nrc_off_zone_cfg(low_zone), zone_cfg_word(low_zone));
    env.reg_write(nrc_off_zone_cfg(high_zone), zone_cfg_word(high_zone));
    fork
      trace_vga();
    join_none
    run_pair(low_zone, high_zone);
    run_pair(high_zone, low_zone);
    report_latency();
  endtask

endclass

// =============================================================================
// Tone updates of the gain integrator at the 16-bit limit
// =============================================================================
// With PRE_THRESH zero every window of the search hits, so window m ends on
// the start word s plus 2m and its update lands at edge s + 2m + 12, shown
// from the next edge. KT 255 with ET 0 drives every term to its limit
// whenever the window magnitude is at least 129 away from TONE_TARGET.
class nrc_test_tone_update_saturation extends nrc_acq_test;

  localparam int UpZone    = 2;
  localparam int DownZone  = 7;
  localparam int FullVga   = 255;
  localparam int TermHigh  = 32767;
  localparam int TermLow   = -32768;
  localparam int Updates   = 3;

  function new();
    snr_db = 30.0;
  endfunction

  static function int sat_u16(int value);
    if (value < 0) return 0;
    if (value > 'hFFFF) return 'hFFFF;
    return value;
  endfunction

  function void set_tone(int z, int unsigned target);
    zone_setup[z].pre_thresh  = 0;
    zone_setup[z].tone_target = target;
  endfunction

  function logic [31:0] agc_ctrl();
    return ctrl_word() | (32'd1 << nrc_ctrl_agc_en_shift());
  endfunction

  // CTRL is written once, with AGC_EN set, so that A with the AGC off plays
  // no part here.
  task select_agc_zone(int z);
    zone            = z;
    samples_per_bit = zone_samples_per_bit(z);
    env.reg_write(nrc_off_lock_thresh(), lock_threshold(z));
    env.reg_write(nrc_off_ctrl(), agc_ctrl());
    env.scoreboard.zone = z;
  endtask

  // Codes of the first updates from A as the start leaves it. The last
  // window magnitude must lie within the range that saturates the term.
  task check_updates(nrc_sector_plan plan, int start_gain, int term, string what);
    longint      start = plan.gate_rise;
    int          gain = start_gain;
    logic [31:0] magnitude;
    logic [31:0] readback;

    env.reg_read(nrc_off_load_mag(), magnitude);
    if (magnitude < 129 || magnitude > 32'h00FF_FFFF - 129)
      fail_test($sformatf("%s: LOAD_MAG %0d does not saturate the tone term", what, magnitude));
    check_vga_code(start + 2, start + 14, gain >> 8, what);
    for (int m = 1; m <= Updates; m++) begin
      gain = sat_u16(gain + term);
      check_vga_code(start + 2 * m + 13, start + 2 * m + 14, gain >> 8,
                     $sformatf("%s, update %0d", what, m));
    end
    check_vga_model(start - 8, plan.gate_end, what);
    env.reg_read(nrc_off_vga_dc(), readback);
    if (readback[7:0] != 8'(gain >> 8))
      fail_test($sformatf("%s: VGA_DC code %0d, expected %0d", what, readback[7:0], gain >> 8));
  endtask

  task run_sector(nrc_sector_plan plan, real scale);
    schedule(plan, -1, 1'b0, scale);
    finish_plans();
  endtask

  // +tone_part=down leaves out the sector from a preset below 128
  virtual task body();
    nrc_sector_plan plan;
    logic    [31:0] status;
    string          part = "";
    int             preset = nrc_random::range(64, 127);

    setup_loops();
    preset_on_read = 1'b1;
    sector_bits = 1024;
    program_sync();
    env.reg_write(nrc_off_agc_gain(), 32'd255 << nrc_agc_gain_kt_shift());
    zone_setup[UpZone].vga   = preset;
    zone_setup[DownZone].vga = FullVga;
    set_tone(UpZone, 32'h00FF_FFFF);
    set_tone(DownZone, 32'h00FF_FFFF);
    write_zone_entry(UpZone);
    write_zone_entry(DownZone);
    fork
      trace_vga();
    join_none

    // upward from the preset, sector left unjudged as the gain jumps in it
    void'($value$plusargs("tone_part=%s", part));
    if (part != "down") begin
      select_agc_zone(UpZone);
      plan = random_sector(random_offset(0.004), sector_bits);
      plan.expect_kind = ExpectAny;
      run_sector(plan, 1.0 / nrc_afe::gain(8'(preset)));
      check_updates(plan, 256 * preset, TermHigh, $sformatf("upward from VGA %0d", preset));
    end

    // A reaches 0xFFFF in a good sector at the full code
    select_agc_zone(DownZone);
    plan = random_sector(random_offset(0.004), sector_bits);
    run_sector(plan, 1.0 / nrc_afe::gain(8'(FullVga)));
    check_updates(plan, 256 * FullVga, TermHigh, "upward at the full code");

    // The flag is set and the zone is unchanged, so the next start keeps A.
    set_tone(DownZone, 0);
    env.reg_write(nrc_off_zone_target(DownZone), 0);
    preset_on_read = 1'b0;
    env.reg_write(nrc_off_ctrl(), agc_ctrl());
    env.reg_read(nrc_off_status(), status);
    if (!status[nrc_status_freq_valid_shift()])
      fail_test("no frequency-valid flag after the good sector at the full code");
    plan = random_sector(random_offset(0.004), sector_bits);
    plan.expect_kind = ExpectAny;
    run_sector(plan, 1.0 / nrc_afe::gain(8'(FullVga)));
    check_updates(plan, 'hFFFF, TermLow, "downward from 0xFFFF");
  endtask

endclass

// =============================================================================
// Selection
// =============================================================================
function automatic nrc_test_base create_acq_test(string name);
  nrc_test_gate_sweep           gate_sweep;
  nrc_test_two_sectors_offset   two_sectors_offset;
  nrc_test_delay_change         delay_change;
  nrc_test_zone_extremes        zone_extremes;
  nrc_test_gate_drop_line       gate_drop_line;
  nrc_test_split_top            split_top;
  nrc_test_split_edges          split_edges;
  nrc_test_sync_miss_late_fall  sync_miss_late_fall;
  nrc_test_load_survey          load_survey;
  nrc_test_split_search_timeout split_search_timeout;
  nrc_test_zone_write_next_sector zone_write_next_sector;
  nrc_test_vga_agc_off_zone_write vga_agc_off_zone_write;
  nrc_test_tone_update_saturation tone_update_saturation;
  nrc_test_late_wedge_restart   late_wedge_restart;
  case (name)
    "gate_sweep": begin
      gate_sweep = new();
      return gate_sweep;
    end
    "two_sectors_offset": begin
      two_sectors_offset = new();
      return two_sectors_offset;
    end
    "delay_change": begin
      delay_change = new();
      return delay_change;
    end
    "zone_extremes": begin
      zone_extremes = new();
      return zone_extremes;
    end
    "gate_drop_line": begin
      gate_drop_line = new();
      return gate_drop_line;
    end
    "split_top": begin
      split_top = new();
      return split_top;
    end
    "split_edges": begin
      split_edges = new();
      return split_edges;
    end
    "sync_miss_late_fall": begin
      sync_miss_late_fall = new();
      return sync_miss_late_fall;
    end
    "load_survey": begin
      load_survey = new();
      return load_survey;
    end
    "split_search_timeout": begin
      split_search_timeout = new();
      return split_search_timeout;
    end
    "zone_write_next_sector": begin
      zone_write_next_sector = new();
      return zone_write_next_sector;
    end
    "vga_agc_off_zone_write": begin
      vga_agc_off_zone_write = new();
      return vga_agc_off_zone_write;
    end
    "tone_update_saturation": begin
      tone_update_saturation = new();
      return tone_update_saturation;
    end
    "late_wedge_restart": begin
      late_wedge_restart = new();
      return late_wedge_restart;
    end
    default: begin
      nrc_test_base test = create_servo_test(name);
      if (test == null) test = create_ber_test(name);
      if (test == null) test = create_restart_test(name);
      if (test == null) test = create_refine_test(name);
      if (test == null) test = create_hold_test(name);
      return test;
    end
  endcase
endfunction
