// =============================================================================
// nrc_tests_limits.svh : held-frequency tolerance and split length limits
// =============================================================================

// =============================================================================
// Held-frequency distance exactly at FREQ_TOL
// =============================================================================
// A pair of sectors in zone 0 after a core reset. The first one starts
// without the frequency flag and loads the zone step, and the second one
// starts held. Zone 0 has refinement windows, so the second load sets dF
// and its refinement compares H with dF' (with REFINE zero the load would
// compare H with dF). The zone step of zone 0 is 2^23, which makes every
// dF and dF' a multiple of 2^14, and integral gains with EI of -8 keep every
// update of F a multiple of 256. The distance is then always a multiple of
// 256, so that FREQ_TOL can be set to it exactly.
// Each pair is read three times on the same words and noise: first to learn
// the distance from the model, then with FREQ_TOL at the distance and one
// step below it.
class nrc_test_freq_tol_edge extends nrc_acq_test;

  localparam int Zone = 0;
  localparam int SectorBits = 1024;
  localparam longint FirstWord = 1500;
  localparam longint GapWords = 160;
  localparam int ToleranceMax = 16'hFFFF;

  // KI·2^-EI of 512 and 256, near the reset gains of zone 0 (560 and 140)
  localparam int AcqKi = 2;
  localparam int TrkKi = 1;
  localparam int EiMinus8 = 5'h18;

  int distances_positive;
  int distances_negative;

  // ===========================================================================
  // One run from reset
  // ===========================================================================
  task fresh_reset();
    env.wait_quiet();
    env.core_reset_assert();
    env.wait_words(4);
    plans.delete();
    packets_checked = 0;
    env.scoreboard.packets.delete();
    medium_free = 0;
    env.core_reset_release();
    env.wait_apb_ready();
  endtask

  // Only the registers the pair uses, so that setup ends well before
  // FirstWord in every run
  task program_run(int unsigned freq_tol);
    program_datapath();
    env.reg_write(nrc_off_acq_bits(), acq_bits);
    env.reg_write(nrc_off_pre_timeout(), pre_timeout);
    env.reg_write(nrc_off_lock_words(), lock_words);
    env.reg_write(nrc_off_phase_adj(), phase_adjust);
    write_zone_entry(Zone);
    env.reg_write(nrc_off_freq_tol(), freq_tol);
    select_loop_zone(Zone);
    if (env.word + 8 >= FirstWord)
      fail_test($sformatf("setup ran to word %0d, past the first sector", env.word));
  endtask

  // The medium, the noise and the word numbers are the same in every run
  // of one stimulus seed. Returns the distance H - dF', or H - dF without
  // refinement windows, of the second load.
  task run_pair(real first_offset, real second_offset, int unsigned stimulus_seed,
                int unsigned freq_tol, string what, output longint distance);
    nrc_sector_plan        first;
    nrc_sector_plan        second;
    nrc_load_t             load;
    logic           [31:0] status;
    longint                held_offset;
    longint                measured;
    longint                magnitude;
    bit                    expect_held;
    bit                    model_held;
    bit                    refined = zone_setup[Zone].refine != 0;

    fresh_reset();
    program_run(freq_tol);
    medium_free = FirstWord;
    nrc_random::seed(stimulus_seed);
    first  = random_sector(first_offset, SectorBits);
    second = random_sector(second_offset, SectorBits);
    schedule_pair(first, second, GapWords);
    switch_rate_at(longint'($floor(second.start_time / 8.0)), second.samples_per_bit);

    // B and F stand still from the end of the first sector to the load,
    // because no word of the second search is active
    wait_for_word(second.gate_rise);
    held_offset = ((longint'(env.model.base) - longint'(zone_step(Zone))) <<< 8) + env.model.freq;
    finish_plans();

    check_sector(first, {what, ", first"}, 0, load, 1'b1);
    load = only_load(second, {what, ", second"});
    if (!load.start_held) fail_test($sformatf("%s: the second start did not keep B and F", what));
    if (refined && !load.refined)
      fail_test($sformatf("%s: the second load was not refined", what));
    measured  = refined ? longint'(load.refine_freq_add) : longint'(load.freq_add);
    model_held = refined ? load.refine_held : load.held;
    distance  = held_offset - measured;
    magnitude = (distance < 0) ? -distance : distance;
    if (distance % 256 != 0)
      fail_test($sformatf("%s: distance %0d is not a multiple of 256", what, distance));
    expect_held = magnitude <= (longint'(freq_tol) << 8);
    if (model_held != expect_held)
      fail_test($sformatf(
                "%s: the model held %0d at distance %0d, FREQ_TOL %0d",
                what,
                model_held,
                distance,
                freq_tol
                ));

    read_status(status);
    if (status_load_held(status) != expect_held)
      fail_test($sformatf(
                "%s: STATUS.LOAD_HELD %0d at distance %0d and FREQ_TOL %0d, expected %0d",
                what,
                status_load_held(
                    status
                ),
                distance,
                freq_tol,
                expect_held
                ));
    check_sector(second, {what, ", second"}, refined ? 0 : int'(expect_held), load);
    $display("freq_tol_edge: %s, H %0d, %s %0d, distance %0d (%0d << 8), FREQ_TOL %0d, held %0d",
             what, held_offset, refined ? "dF'" : "dF", measured, distance, distance / 256,
             freq_tol, expect_held);
  endtask

  // ===========================================================================
  // Both sides of the edge for one pair
  // ===========================================================================
  task run_edge(real first_offset, real second_offset, int unsigned stimulus_seed);
    longint probe;
    longint again;
    longint exact;
    string  what;

    what = $sformatf("%.2f %% then %.2f %%", 100.0 * first_offset, 100.0 * second_offset);
    run_pair(first_offset, second_offset, stimulus_seed, 0, {what, ", FREQ_TOL 0"}, probe);
    exact = ((probe < 0) ? -probe : probe) >>> 8;
    if (exact > ToleranceMax)
      fail_test($sformatf("%s: distance %0d is beyond the FREQ_TOL field", what, probe));

    run_pair(first_offset, second_offset, stimulus_seed, int'(exact), {what, ", at the edge"},
             again);
    if (again != probe)
      fail_test($sformatf("%s: distance %0d in the rerun, %0d at first", what, again, probe));
    if (exact > 0) begin
      run_pair(first_offset, second_offset, stimulus_seed, int'(exact - 1), {
               what, ", one below the edge"}, again);
      if (again != probe)
        fail_test($sformatf("%s: distance %0d in the rerun, %0d at first", what, again, probe));
    end
    if (probe > 0) distances_positive++;
    if (probe < 0) distances_negative++;
  endtask

  virtual task body();
    setup_loops();
    zone_setup[Zone].acq_ki = AcqKi;
    zone_setup[Zone].acq_ei = EiMinus8;
    zone_setup[Zone].trk_ki = TrkKi;
    zone_setup[Zone].trk_ei = EiMinus8;
    sector_bits = SectorBits;
    if (zone_step(Zone) != 32'h80_0000) fail_test("zone 0 step is not 2^23");

    // a faster first sector leaves H below dF, a slower one above it
    run_edge(-0.0003, 0.0003, seed * 16 + 1);
    run_edge(0.0003, -0.0003, seed * 16 + 2);
    $display("freq_tol_edge: %0d positive and %0d negative distances at the edge",
             distances_positive, distances_negative);
    if (distances_positive == 0 || distances_negative == 0)
      fail_test("the pairs did not give a distance of each sign");
  endtask

endclass

// =============================================================================
// SPLIT_BITS at SECTOR_BITS and its neighbours
// =============================================================================
// A split needs SPLIT_BITS below SECTOR_BITS. Each sector here is followed
// by a wedge while the read gate is still high, then a resync preamble with
// a mark. With SPLIT_BITS of SECTOR_BITS or more the servo rise ends the
// attempt and the read gate stays high with no new start, and with one less
// the sector resumes after the wedge and carries one bit in its second part.
// Trains of short gates eight words apart follow, which attempts that cannot
// split always find room for in the event queue.
class nrc_test_split_limit extends nrc_acq_test;

  localparam int SectorBits = 600;
  localparam int WedgeWords = 40;

  // the top zone has the longest delay line, so its framer lags furthest
  localparam int TrainZone = Zones - 1;
  localparam int TrainStarts = 7;
  localparam int TrainBursts = 3;
  localparam int BurstGap = 160;

  // AGC with small decision-directed and tone gains, so that A moves in
  // every active word and every search window that hits. The tone updates
  // of a search land after its find, so all its windows correct one gain
  // error and their sum must stay below it. KT 1 with ET 5 corrects about
  // 0.14 of the error per window.
  localparam logic [31:0] AgcGain = 32'h0501_0410;

  function bit splits(int unsigned split);
    return split > 0 && split < sector_bits;
  endfunction

  // Every start loads the zone step and VGA preset, because a start within
  // 64 words of a good packet may see the frequency flag either way.
  task select_zone(int z, int unsigned split, bit every_start_loads);
    env.wait_quiet();
    sector_bits    = SectorBits;
    split_bits     = split;
    preset_on_read = every_start_loads;
    program_sync();
    select_loop_zone(z);
    env.reg_write(nrc_off_ctrl(), ctrl_word() | (32'd1 << nrc_ctrl_agc_en_shift()));
  endtask

  // ===========================================================================
  // Wedge with the read gate high after the pad
  // ===========================================================================
  task run_wedge(int z, int unsigned split, bit lose_lock = 1'b0);
    nrc_sector_plan plan;
    nrc_load_t      found      [$];
    nrc_packet      packet;
    bit             two_parts;
    int             first_bits;
    int             beats;
    int             locks;
    string          what;

    what = $sformatf("zone %0d, SPLIT_BITS %0d of %0d", z, split, SectorBits);
    if (lose_lock) what = {what, ", lock lost"};
    select_zone(z, split, 1'b0);
    if (lose_lock) env.reg_write(nrc_off_irq_status(), 32'h3F);
    locks = env.model.lock_events.size();
    two_parts = splits(split);
    first_bits = two_parts ? split : SectorBits;
    plan = loop_plan(lose_lock ? ExpectLossOfLock : ExpectGood, random_offset(0.002),
                     gate_placement());
    plan.resync_offset = gate_placement();
    plan.writer = new_writer(first_bits);
    plan.resync = new_writer(SectorBits - first_bits);
    schedule_split(plan, WedgeWords);
    env.wait_packets(plans.size());
    if (!lose_lock) void'(explain_attempt(plan, env.scoreboard.packets[$], what));
    finish_plans();

    loads_of(plan, found);
    if (found.size() != (two_parts ? 2 : 1))
      fail_test($sformatf("%s: %0d loads in the model", what, found.size()));
    if (two_parts && !found[1].resume)
      fail_test($sformatf("%s: the second load is not a resume", what));

    packet = env.scoreboard.packets[$];
    beats  = (first_bits + 7) / 8 + (SectorBits - first_bits + 7) / 8;
    if (packet.beats != beats)
      fail_test($sformatf("%s: %0d beats, expected %0d", what, packet.beats, beats));
    check_vga_model(plan.gate_rise, plan.gate_end + 64, what);
    check_loop_registers(what);

    // loss of lock against the model
    locks = env.model.lock_events.size() - locks;
    if (locks != (lose_lock ? 1 : 0))
      fail_test($sformatf("%s: %0d loss-of-lock events in the model", what, locks));
    if (lose_lock) begin
      check_with_model(nrc_off_irq_status(), {"IRQ_STATUS ", what});
      check_with_model(nrc_off_cause_count(CauseLossOfLock), {"CAUSE_COUNT5 ", what});
      check_with_model(nrc_off_cause_count(CauseServoEarly), {"CAUSE_COUNT4 ", what});
    end
    $display("split_limit: %s, %0d loads, %0d bits in %0d beats, wedge at words %0d to %0d", what,
             found.size(), packet.data.size(), packet.beats, plan.servo_rise, plan.servo_fall);
    env.model.word_log.delete();
  endtask

  // ===========================================================================
  // Gate trains
  // ===========================================================================
  // Gates high for high words, starts spacing words apart. The window is
  // cut short in each, so every packet is READ_EARLY. A start held for room
  // would come late or find the gate low again and give no packet, and
  // either shows in the packets or the VGA code against the model.
  function void add_gates(int count, int high, int spacing);
    for (int k = 0; k < count; k++) begin
      nrc_sector_plan plan = new_plan(ExpectReadEarly);
      plan.gate_rise = env.source.tail_word();
      plan.gate_end  = plan.gate_rise + high;
      env.source.add(high, 1'b1, 1'b1);
      env.source.add(spacing - high, 1'b1);
      plans.push_back(plan);
    end
  endfunction

  // A whole sector whose gate falls for one word after the pad, so that the
  // next gate rises while the framer still works on the sector's bits
  function void add_sector();
    nrc_sector_plan plan = random_sector(random_offset(0.002), SectorBits);
    real            finish;
    plan.data = plan.writer.data;
    plan.gate_rise = fresh_medium() + lead_words;
    plan.start_time = 8.0 * plan.gate_rise - plan.gate_offset * plan.samples_per_bit;
    env.source.channel.amplitude = eq_case.amplitude;
    place_bits(plan, plan.writer.nrz, plan.start_time);
    finish = plan.start_time + (plan.writer.nrz.size() + 2) * plan.samples_per_bit;
    plan.gate_end = longint'($ceil(finish / 8.0)) + 1;
    env.source.add(lead_words, 1'b1);
    env.source.add(plan.gate_end - plan.gate_rise, 1'b1, 1'b1);
    env.source.add(1, 1'b1);
    plans.push_back(plan);
  endfunction

  // The 2T preamble pattern over words first to first + words - 1
  function void place_tone(longint first, longint words);
    bit nrz[$];
    real spb = zone_samples_per_bit(TrainZone);
    int bits = int'(8.0 * real'(words) / spb);
    for (int j = 0; j < bits; j++) nrz.push_back(((j % 4) < 2) ? 1'b1 : 1'b0);
    env.source.channel.samples_per_bit = spb;
    env.source.channel.amplitude = eq_case.amplitude;
    env.source.channel.place(nrz, 8.0 * real'(first));
  endfunction

  task finish_train(longint first, string what);
    medium_free = env.source.tail_word();
    finish_plans();
    check_vga_model(first, medium_free, what);
    check_loop_registers(what);
    $display("split_limit: %s, %0d packets", what, plans.size() - packets_before);
    env.model.word_log.delete();
  endtask

  int packets_before;

  // One-word gates eight words apart, each burst right after a whole sector
  task run_after_sector(int unsigned split);
    longint first;
    string what = $sformatf(
        "SPLIT_BITS %0d, one-word gates %0d words apart after a sector", split, StartSpacing
    );
    select_zone(TrainZone, split, 1'b1);
    packets_before = plans.size();
    first = fresh_medium();
    for (int burst = 0; burst < TrainBursts; burst++) begin
      add_sector();
      add_gates(TrainStarts, 1, StartSpacing);
      env.source.add(BurstGap, 1'b1);
      medium_free = env.source.tail_word();
    end
    finish_train(first, what);
  endtask

  // Gates of six words over a preamble with two windows a search, so that
  // each attempt finds and loads in its fifth word and pushes three events
  task run_found_train(int unsigned split);
    longint first;
    int loads = 0;
    longint words = lead_words + TrainBursts * (TrainStarts * StartSpacing + BurstGap);
    string what = $sformatf(
        "SPLIT_BITS %0d, six-word gates %0d words apart on a preamble", split, StartSpacing
    );
    zone_setup[TrainZone].win_count = 2;
    zone_setup[TrainZone].refine    = 0;
    write_zone_entry(TrainZone);
    select_zone(TrainZone, split, 1'b1);
    packets_before = plans.size();
    first = fresh_medium();
    place_tone(first, words);
    env.source.add(lead_words, 1'b1);
    for (int burst = 0; burst < TrainBursts; burst++) begin
      add_gates(TrainStarts, 6, StartSpacing);
      env.source.add(BurstGap, 1'b1);
    end
    finish_train(first, what);
    foreach (env.model.loads[i]) loads += env.model.loads[i].word >= first;
    if (loads != TrainStarts * TrainBursts)
      fail_test($sformatf("%s: %0d loads in the model", what, loads));
  endtask

  virtual task body();
    int zones[2] = '{3, Zones - 1};
    setup_loops();
    env.reg_write(nrc_off_agc_gain(), AgcGain);
    env.scoreboard.check_latency = 1'b1;
    fork
      trace_vga();
    join_none

    foreach (zones[i]) begin
      run_wedge(zones[i], SectorBits);
      run_wedge(zones[i], SectorBits - 1);
      run_wedge(zones[i], SectorBits + 1);
    end
    run_after_sector(SectorBits);
    run_after_sector(SectorBits + 1);
    run_found_train(SectorBits);
    report_latency();
  endtask

endclass

// =============================================================================
// Loss of lock ahead of a wedge at the SPLIT_BITS limit
// =============================================================================
// The wedges of split_limit with LOCK_THRESH at 0, so that the first group
// in Track declares loss of lock well before the pad. An attempt that
// cannot split then pushes a start, a found event, the loss of lock and
// its end at the servo rise, which are all four entries it has room for.
class nrc_test_split_limit_lock extends nrc_test_split_limit;

  virtual task body();
    int zones[2] = '{3, Zones - 1};
    setup_loops();
    env.reg_write(nrc_off_agc_gain(), AgcGain);
    lock_error_per_bit = 0.0;
    fork
      trace_vga();
    join_none

    foreach (zones[i]) begin
      run_wedge(zones[i], SectorBits, 1'b1);
      run_wedge(zones[i], SectorBits - 1, 1'b1);
      run_wedge(zones[i], SectorBits + 1, 1'b1);
    end
  endtask

endclass

// =============================================================================
// Restarts with an active word of the previous attempt still in the loop
// =============================================================================
// Two attempts on one long preamble, with two windows a search and the delay
// line at 12 words, so that each attempt loads in its fifth word. The first
// gate stays high for seven words, which leaves its seventh word active in
// Acquire when the second attempt starts. The update of A from that word
// lands after the second start, and its update of F is dropped there. The
// gates are +restart_spacing words apart (8 unless given).
class nrc_test_restart_active extends nrc_test_split_limit;

  localparam logic [31:0] DirectedGain = 32'h0000_0410;
  localparam int GateWords = 7;
  localparam int Pairs = 3;

  virtual task body();
    int     spacing = StartSpacing;
    longint first;
    string  what;

    void'($value$plusargs("restart_spacing=%d", spacing));
    if (spacing <= GateWords)
      fail_test($sformatf("+restart_spacing=%0d leaves no low word", spacing));
    what = $sformatf("seven-word gates %0d words apart", spacing);
    setup_loops();
    env.reg_write(nrc_off_agc_gain(), DirectedGain);
    fork
      trace_vga();
    join_none

    zone_setup[TrainZone].win_count = 2;
    zone_setup[TrainZone].refine    = 0;
    write_zone_entry(TrainZone);
    select_zone(TrainZone, SectorBits, 1'b1);
    packets_before = plans.size();
    first = fresh_medium();
    place_tone(first, lead_words + Pairs * (2 * spacing + BurstGap));
    env.source.add(lead_words, 1'b1);
    for (int pair = 0; pair < Pairs; pair++) begin
      add_gates(2, GateWords, spacing);
      env.source.add(BurstGap, 1'b1);
    end
    finish_train(first, what);
  endtask

endclass

// =============================================================================
// Factory
// =============================================================================
function automatic nrc_test_base create_limit_test(string name);
  nrc_test_freq_tol_edge    freq_tol_edge;
  nrc_test_split_limit      split_limit;
  nrc_test_split_limit_lock split_limit_lock;
  nrc_test_restart_active   restart_active;
  case (name)
    "freq_tol_edge": begin
      freq_tol_edge = new();
      return freq_tol_edge;
    end
    "split_limit": begin
      split_limit = new();
      return split_limit;
    end
    "split_limit_lock": begin
      split_limit_lock = new();
      return split_limit_lock;
    end
    "restart_active": begin
      restart_active = new();
      return restart_active;
    end
    default: return null;
  endcase
endfunction
