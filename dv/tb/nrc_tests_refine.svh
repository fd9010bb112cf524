// =============================================================================
// nrc_tests_refine.svh : load refinement against the model
// =============================================================================

// =============================================================================
// Search geometry
// =============================================================================
// Words of a search that starts on word rise and hits in every window: the
// finding window ends in w_e, the last refinement window in w_r, and the
// refinement lands in slot s_R, which holds word w_R.
class nrc_refine_geometry;
  int     windows;
  int     window;
  int     refine;
  int     delay;
  longint find_word;
  longint refine_last;
  longint refine_slot;
  longint refine_word;
  longint load_end;

  function new(nrc_zone_setup_t setup, int delay, longint rise);
    windows     = (setup.win_count < 2) ? 2 : int'(setup.win_count);
    window      = setup.win32 ? 32 : 16;
    refine      = (setup.refine > RefineMax) ? RefineMax : int'(setup.refine);
    this.delay  = delay;
    find_word   = rise + windows * window / 8;
    refine_last = find_word + refine * window / 8;
    refine_slot = refine_last + RefineDelay;
    refine_word = refine_slot - delay;
    load_end    = refine_slot + 1;
  endfunction

  function longint anchor(string name, int offset);
    case (name)
      "w_e":   return find_word + offset;
      "w_r":   return refine_last + offset;
      default: return refine_word + offset;
    endcase
  endfunction
endclass

// =============================================================================
// Refined loads in several zones
// =============================================================================
// Two whole sectors and one cut sector per zone at one offset. The cut
// sector's read gate falls on word w_R + 2, so that slots s_R and s_R + 1
// stay in Load and no active word follows. NCO_STEP and FREQ_INT then still
// hold clamp(S_z + (dF' >>> 8)) and dF' once the pipeline has drained.
// With +model_off=1 the block's outputs and registers are not compared, so
// that the model's refinements can be looked at alone, and the test fails.
class nrc_test_refine_load extends nrc_acq_test;

  int refined_loads;

  task check_block(nrc_sector_plan plan, longint last, string what);
    if (env.scoreboard.model_off) return;
    check_loop_registers(what);
    check_vga_model(plan.gate_rise - 8, last, what);
  endtask

  function void report_load(nrc_sector_plan plan, nrc_load_t load, string what);
    real   load_bit;
    real   phase_error;
    real   frequency_error;
    real   phase_before;
    real   phase_after;
    real   step_error;
    string line;
    load_errors(plan, load, load_bit, phase_error, frequency_error);
    line = $sformatf(
        "%s: load word %0d, phase %.3f bit, step %.4f %%",
        what,
        load.word,
        phase_error,
        100.0 * frequency_error
    );
    if (refine_errors(plan, load, phase_before, phase_after, step_error))
      line = {
        line,
        $sformatf(
            ", refined on word %0d (dpsi %0d, kick %0d): phase %.3f to %.3f bit, step %.4f %%",
            load.refine_word,
            load.refine_dpsi,
            load.refine_kick,
            phase_before,
            phase_after,
            100.0 * step_error
        )
      };
    else line = {line, ", not refined"};
    $display("%s", line);
  endfunction

  task expect_refined(nrc_load_t load, string what);
    if (!load.refinable || !load.refined)
      fail_test($sformatf(
                "%s: refinable %0d, refined %0d in the model", what, load.refinable, load.refined));
    refined_loads++;
  endtask

  task whole_sector(int z, real offset, string what);
    nrc_sector_plan plan = loop_plan(ExpectGood, offset, random_offset(8.0));
    nrc_load_t      load;

    plan.writer = new_writer(sector_bits);
    schedule(plan);
    finish_plans();
    what = $sformatf("%s, gate %.2f bits", what, plan.gate_offset);
    load = only_load(plan, what);
    expect_refined(load, what);
    void'(check_no_slip(plan, load, plan.gate_end - 1, plan.writer.nrz.size(), what));
    check_block(plan, plan.gate_end, what);
    report_load(plan, load, what);
    env.model.word_log.delete();
  endtask

  // The gate rises 1 to 7 bits into the preamble, so every window hits and
  // the refinement slot follows from the rise.
  task cut_sector(int z, real offset, string what);
    nrc_sector_plan     plan = loop_plan(ExpectAny, offset, 1.0 + 6.0 * nrc_random::uniform());
    nrc_refine_geometry shape;
    nrc_load_t          load;
    longint             rise = fresh_medium() + lead_words;
    real                phase;
    longint             end_offset;
    int unsigned        step;
    int                 freq;

    shape = new(zone_setup[z], delay_of(z), rise);
    phase = real'(phase_preset) / 65536.0 * plan.samples_per_bit;
    end_offset =
        longint'($ceil((8.0 * real'(shape.refine_word + 2 - rise) - phase) / plan.samples_per_bit));
    plan.writer = new_writer(sector_bits);
    schedule(plan, end_offset);
    what = $sformatf("%s, cut sector, gate %.2f bits", what, plan.gate_offset);
    if (plan.gate_rise != rise || plan.gate_end != shape.refine_word + 2)
      fail_test($sformatf(
                "%s: gate from word %0d to %0d, planned %0d to %0d",
                what,
                plan.gate_rise,
                plan.gate_end,
                rise,
                shape.refine_word + 2
                ));
    finish_plans();
    load = only_load(plan, what);
    expect_refined(load, what);
    if (load.refine_slot != shape.refine_slot)
      fail_test(
          $sformatf(
          "%s: refinement in slot %0d, expected %0d", what, load.refine_slot, shape.refine_slot));
    step = env.model.nco_step();
    freq = env.model.freq_int();
    if (step != load.refine_step_after || freq != load.freq_refined)
      fail_test($sformatf(
                "%s: the model holds step 0x%06x and F %0d after the cut", what, step, freq));
    check_block(plan, plan.gate_end + 16, what);
    report_load(plan, load, what);
    env.model.word_log.delete();
  endtask

  virtual task body();
    int zones[] = '{0, 1, 2, 7, 15};
    setup_loops();
    preset_on_read = 1'b1;
    sector_bits = 1024;
    program_sync();
    fork
      trace_vga();
    join_none
    foreach (zones[i]) begin
      real   offset = random_offset(0.004);
      string what = $sformatf("zone %0d, %.3f %%", zones[i], 100.0 * offset);
      env.wait_quiet();
      select_loop_zone(zones[i]);
      whole_sector(zones[i], offset, what);
      whole_sector(zones[i], offset, what);
      cut_sector(zones[i], offset, what);
    end
    $display("refine_load: %0d refined loads", refined_loads);
  endtask

endclass

// =============================================================================
// Events around the refinement windows and slot s_R
// =============================================================================
// Every case places a sector whose preamble starts 1 to 5 bits before the
// read gate rises, so every window hits and w_e, w_r, s_R and w_R follow
// from the rise. Gate falls with a restart, wedges of a split sector and
// PRE_TIMEOUT values are placed around them, and every case is judged
// against the model: beats, vga_code_o on every edge, and STATUS,
// NCO_STEP, FREQ_INT and LOAD_PHASE once the pipeline has drained.
class nrc_test_refine_edges extends nrc_order_test;

  localparam int WedgeWords = 3;
  localparam int Timeout = 32;

  int  refined_cases;

  // frequency offset of every case, drawn afresh unless held
  bit  hold_offset;
  real case_offset;

  function new();
    snr_db = 36.0;
  endfunction

  task compare_register(int unsigned addr, string name, string what);
    logic [31:0] data;
    logic [31:0] expected = env.model.reg_read(addr);
    env.reg_read(addr, data);
    if (data !== expected)
      case_failed($sformatf("%s: %s 0x%08x, the model gives 0x%08x", what, name, data, expected));
  endtask

  task finish_refine_case(longint from, longint to, string what);
    int unsigned bad_before = env.model.packets_bad;
    int          noted = failures.size();
    string       line = "";
    env.wait_packets(plans.size());
    check_case(from, to + 2, int'(env.model.packets_bad - bad_before), what);
    compare_register(nrc_off_status(), "STATUS", what);
    compare_register(nrc_off_nco_step(), "NCO_STEP", what);
    compare_register(nrc_off_freq_int(), "FREQ_INT", what);
    compare_register(nrc_off_load_phase(), "LOAD_PHASE", what);
    foreach (env.model.loads[i]) begin
      nrc_load_t load = env.model.loads[i];
      if (load.word < from || load.word > to) continue;
      line = {
        line,
        $sformatf(" load word %0d held %0d refinable %0d", load.word, load.held, load.refinable)
      };
      if (load.refined)
        line = {line, $sformatf(" refined in slot %0d, took H %0d", load.refine_slot,
                                load.refine_held)};
      refined_cases += load.refined;
    end
    $display("refine_edges %s:%s", what, (line == "") ? " no load" : line);
    if (failures.size() != noted) failed_cases++;
    cases++;
    env.model.word_log.delete();
  endtask

  // Sector of sector_bits whose preamble runs extra_bits past the usual 128
  function nrc_sector_writer preamble_writer(int extra_bits);
    nrc_sector_writer writer = new();
    writer.preamble_bits = 128 + extra_bits;
    writer.sync_pattern  = sync_pattern;
    writer.sync_length   = sync_length;
    writer.pad_bits      = pad_bits;
    writer.precoder      = postcoder;
    writer.write_random(sector_bits);
    return writer;
  endfunction

  // The read gate is low on words fall to fall + gap - 1 (fall negative for
  // none) and the servo gate is high on wedge_words words from wedge (wedge
  // negative for none).
  task run_case(int z, string fall_anchor, int fall_offset, int gap, string wedge_anchor,
                int wedge_offset, int wedge_words, string what);
    nrc_sector_plan     plan;
    nrc_sector_plan     cut;
    nrc_refine_geometry shape;
    longint             first;
    longint             rise;
    longint             fall = -1;
    longint             wedge = -1;
    real                spb;
    real                finish;
    int                 extra = 0;

    first = fresh_medium();
    rise  = first + lead_words;
    shape = new(zone_setup[z], delay_of(z), rise);
    if (fall_anchor != "") fall = shape.anchor(fall_anchor, fall_offset);
    if (wedge_anchor != "") wedge = shape.anchor(wedge_anchor, wedge_offset);
    what = $sformatf("zone %0d, REFINE %0d, PRE_TIMEOUT %0d, %s", z, zone_setup[z].refine,
                     pre_timeout, what);

    // the restart reads its own preamble, and the resume its windows
    if (!hold_offset) case_offset = random_offset(0.004);
    plan = loop_plan(ExpectAny, case_offset, 1.0 + 4.0 * nrc_random::uniform());
    spb  = plan.samples_per_bit;
    if (fall >= 0) extra = int'(8.0 * real'(fall + gap - rise) / spb);
    if (wedge >= 0) extra = int'(8.0 * real'(wedge + wedge_words - rise) / spb);
    plan.writer = preamble_writer(extra);
    plan.data = plan.writer.data;
    plan.gate_rise = (fall >= 0) ? fall + gap : rise;
    plan.start_time = 8.0 * rise - plan.gate_offset * spb;
    env.source.channel.amplitude = eq_case.amplitude;
    place_bits(plan, plan.writer.nrz, plan.start_time);
    finish = plan.start_time + (plan.writer.nrz.size() + 2) * spb;
    plan.gate_end = longint'($ceil(finish / 8.0)) + 1;
    medium_free = longint'($ceil((finish + 12.0 * env.source.channel.pw50()) / 8.0)) + 2;

    script_begin(first, plan.gate_end - first);
    script_read(rise, plan.gate_end - 1, 1'b1);
    if (fall >= 0) begin
      script_read(fall, fall + gap - 1, 1'b0);
      cut = loop_plan(ExpectAny, plan.frequency_offset, plan.gate_offset);
      cut.gate_rise = rise;
      cut.gate_end = fall;
      plans.push_back(cut);
    end
    if (wedge >= 0) script_servo(wedge, wedge + wedge_words - 1);
    script_play();
    plans.push_back(plan);
    finish_refine_case(rise - 4, plan.gate_end, what);
  endtask

  task set_refine(int z, int refine);
    zone_setup[z].refine = refine;
    set_vga_quiet(z, 128);
  endtask

  task set_timeout(int windows);
    pre_timeout = windows;
    env.reg_write(nrc_off_pre_timeout(), pre_timeout);
  endtask

  // Gate falls from inside the refinement windows to past w_R, each with a
  // restart one word later, and some with a longer gap
  task gate_falls(int z);
    string anchors[] = '{"w_e", "w_r", "w_r", "w_r", "w_R", "w_R", "w_R", "w_R"};
    int    offsets[] = '{1, -1, 0, 1, -1, 0, 1, 2};
    foreach (anchors[i]) begin
      string where = $sformatf("%s %s%0d", anchors[i], (offsets[i] < 0) ? "" : "+", offsets[i]);
      run_case(z, anchors[i], offsets[i], 1, "", 0, 0, {"gate low on ", where, ", rise a word later"
               });
      if (anchors[i] == "w_R" && offsets[i] >= 0)
        run_case(z, anchors[i], offsets[i], 24, "", 0, 0, {"gate low on ", where, " for 24 words"});
    end
  endtask

  // Wedges of a split sector from inside the windows to past w_R
  task wedges(int z);
    string anchors[] = '{"w_e", "w_r", "w_R", "w_R", "w_R"};
    int    offsets[] = '{2, 0, -1, 0, 1};
    split_bits = 300;
    program_sync();
    foreach (anchors[i])
      run_case(z, "", 0, 0, anchors[i], offsets[i], WedgeWords, $sformatf(
               "wedge from %s %s%0d", anchors[i], (offsets[i] < 0) ? "" : "+", offsets[i]));
    split_bits = 0;
    program_sync();
  endtask

  // PRE_TIMEOUT one window short of the last refinement window, on it, and
  // on the finding window
  task timeouts(int z);
    int windows = int'(zone_setup[z].win_count);
    int refine = (zone_setup[z].refine > RefineMax) ? RefineMax : int'(zone_setup[z].refine);
    int values[] = '{windows + refine - 1, windows + refine, windows};
    foreach (values[i]) begin
      set_timeout(values[i]);
      run_case(z, "", 0, 0, "", 0, 0, "gate held");
    end
    set_timeout(Timeout);
  endtask

  // Every REFINE value in one zone, the ones above 4 acting as 4
  task refine_values(int z);
    for (int refine = 0; refine <= 7; refine++) begin
      set_refine(z, refine);
      run_case(z, "", 0, 0, "", 0, 0, "gate held");
    end
    set_refine(z, reset_refine(z));
  endtask

  // A held start after a good packet at the same offset loads dF and is
  // refined. With FREQ_TOL at its reset value the refinement can take the
  // held frequency back, and at zero it keeps dF'.
  task held_loads(int z);
    logic [31:0] freq_tol = env.model.reg_read(nrc_off_freq_tol());
    case_offset = random_offset(0.004);
    hold_offset = 1'b1;
    run_case(z, "", 0, 0, "", 0, 0, "start that loads the zone step");
    preset_on_read = 1'b0;
    select_order_zone(z);
    run_case(z, "", 0, 0, "", 0, 0, $sformatf("held start, FREQ_TOL %0d", freq_tol));
    env.reg_write(nrc_off_freq_tol(), 0);
    run_case(z, "", 0, 0, "", 0, 0, "held start, FREQ_TOL 0");
    env.reg_write(nrc_off_freq_tol(), freq_tol);
    preset_on_read = 1'b1;
    hold_offset = 1'b0;
    select_order_zone(z);
  endtask

  // A wedge well after the refinement: the resume loads the phase alone
  // and clears LOAD_REFINED
  task resume(int z);
    nrc_sector_plan plan;
    longint         first;
    longint         rise;
    split_bits = 300;
    program_sync();
    first = fresh_medium();
    rise = first + lead_words;
    plan = loop_plan(ExpectAny, random_offset(0.004), 1.0 + 4.0 * nrc_random::uniform());
    plan.resync_offset = 8.0 * nrc_random::uniform();
    place_split_sector(plan, 8.0 * first, rise, 20);
    script_begin(first, plan.gate_end - first);
    script_read(rise, plan.gate_end - 1, 1'b1);
    script_servo(plan.servo_rise, plan.servo_fall - 1);
    script_play();
    plans.push_back(plan);
    finish_refine_case(rise - 4, plan.gate_end, $sformatf("zone %0d, split sector, resume", z));
    split_bits = 0;
    program_sync();
  endtask

  // +edge_zone=z runs one zone.
  virtual task body();
    int zones[] = '{0, 7, 15};
    int only = -1;
    setup_order();
    sector_bits = 600;
    split_bits  = 0;
    program_sync();
    set_timeout(Timeout);
    void'($value$plusargs("edge_zone=%d", only));
    foreach (zones[i]) begin
      int z = zones[i];
      if (only >= 0 && z != only) continue;
      select_order_zone(z);
      gate_falls(z);
      wedges(z);
      timeouts(z);
      held_loads(z);
      resume(z);
    end
    if (only < 0 || only == 2) begin
      select_order_zone(2);
      refine_values(2);
    end
    $display("refine_edges: %0d loads refined", refined_cases);
    report_cases("refine_edges");
  endtask

endclass

// =============================================================================
// Dropped refinement beside a late proportional term
// =============================================================================
// With WIN_COUNT 2, 16-sample windows and REFINE 1, slot s_R - 9 is slot
// w + 10 for a start on word w. At DELAY 12 it holds word w - 2, the last
// high word of the sector before, which is still in Track, so its
// proportional term reaches the step of slot s_R. Every case reads such a
// sector up to a one-word gate low on word w - 1, starts on word w, and has
// one more one-word gate low around w_R with the gate high again on the next
// word. NCO_STEP is read so that it returns the step of a chosen slot, and
// the beats, vga_code_o and the drained registers are held against the
// model as in refine_edges.
class nrc_test_refine_corner extends nrc_test_refine_edges;

  localparam int TrackBits = 64;
  localparam int LagLimit = 40;
  localparam int CalibrationReads = 24;

  // A read that starts within a few words of the end of the access before
  // it samples later than a lone read does. Every timed read here follows
  // at least ReadGap idle words, so that one lag holds for all of them.
  localparam int ReadGap = 6;

  // words from the start of an NCO_STEP read to the slot whose step it returns
  int read_lag = -1;

  // cases whose slot s_R takes a nonzero proportional term in the model
  int prop_cases;

  function longint logged_step(longint slot, output bit found);
    found = 1'b0;
    for (int i = env.model.word_log.size() - 1; i >= 0; i--) begin
      if (env.model.word_log[i].slot == slot) begin
        found = 1'b1;
        return env.model.word_log[i].step;
      end
    end
    return 0;
  endfunction

  function nrc_word_obs_t logged_word(longint slot, output bit found);
    nrc_word_obs_t none;
    found = 1'b0;
    for (int i = env.model.word_log.size() - 1; i >= 0; i--) begin
      if (env.model.word_log[i].slot == slot) begin
        found = 1'b1;
        return env.model.word_log[i];
      end
    end
    return none;
  endfunction

  // The read starts on the falling edge after word issue, as every read of
  // the calibration does.
  task read_step_at(longint issue, output logic [31:0] value);
    bit err;
    wait_for_word(issue);
    if (env.word != issue)
      fail_test($sformatf("NCO_STEP read planned on word %0d, reached at %0d", issue, env.word));
    env.apb.read(12'(nrc_off_nco_step()), value, err);
    if (err) fail_test("read of NCO_STEP returned PSLVERR");
  endtask

  // ===========================================================================
  // Read latency
  // ===========================================================================
  // The specification leaves the latency of a register read free. A long
  // sector is read with NCO_STEP sampled from spread start words in Track,
  // where the step moves from slot to slot, and exactly one lag must match
  // every read against the model's step of slot start + lag.
  task calibrate_read_lag(int z);
    nrc_sector_plan plan;
    longint         issued  [$];
    int unsigned    values  [$];
    int unsigned    distinct[int unsigned];
    int             lags    [$];
    longint         rise;
    longint         issue;
    string          what;

    rise = fresh_medium() + lead_words;
    what = $sformatf("zone %0d, read latency", z);
    plan = loop_plan(ExpectAny, random_offset(0.004), 1.0 + 4.0 * nrc_random::uniform());
    plan.writer = new_writer(6 * sector_bits);
    schedule(plan);
    issue = rise + 16 +
        longint'($ceil(real'(acq_bits + 2 * TrackBits) * plan.samples_per_bit / 8.0));
    for (int i = 0; i < CalibrationReads; i++) begin
      logic [31:0] value;
      read_step_at(issue, value);
      issued.push_back(issue);
      values.push_back(value);
      distinct[value] = 1'b1;
      issue = env.word + ReadGap + i % 4;
    end
    if (issue + LagLimit >= plan.gate_end)
      fail_test($sformatf(
                "%s: reads run to word %0d, the gate falls at %0d", what, issue, plan.gate_end));
    wait_for_word(issue + LagLimit + 1);
    for (int lag = 0; lag <= LagLimit; lag++) begin
      bit matched = 1'b1;
      foreach (issued[i]) begin
        bit found;
        if (logged_step(issued[i] + lag, found) != values[i] || !found) matched = 1'b0;
      end
      if (matched) lags.push_back(lag);
    end
    if (distinct.num() < 4 || lags.size() != 1)
      fail_test($sformatf(
                "%s: %0d distinct values in %0d reads, %0d lags match",
                what,
                distinct.num(),
                values.size(),
                lags.size()
                ));
    read_lag = lags[0];
    $display(
        "refine_corner %s: an NCO_STEP read started after word t returns the step of slot t + %0d (%0d reads, %0d values)",
        what, read_lag, values.size(), distinct.num());
    finish_refine_case(rise - 4, plan.gate_end, what);
  endtask

  // ===========================================================================
  // One case
  // ===========================================================================
  // The gate is low on word w_R + low_offset and high again on the next one,
  // and NCO_STEP is read for slot s_R + read_offset.
  task corner_case(int z, int low_offset, int read_offset);
    nrc_sector_plan            previous;
    nrc_sector_plan            cut;
    nrc_sector_plan            plan;
    nrc_sector_writer          writer;
    nrc_refine_geometry        shape;
    nrc_word_obs_t             late;
    nrc_word_obs_t             landing;
    bit                        nrz                          [$];
    logic               [31:0] value;
    longint                    first;
    longint                    previous_rise;
    longint                    rise;
    longint                    low;
    longint                    read_slot;
    longint                    prop;
    longint                    prop_used;
    longint                    kick = 0;
    real                       spb;
    real                       finish;
    int                        kept;
    bit                        found;
    bit                        found_late;
    bit                        refined = 1'b0;
    string                     what;
    string                     line;
    int                        delay = delay_of(z);
    int                        noted = failures.size();
    int                        failed_before = failed_cases;

    first = fresh_medium();
    previous_rise = first + lead_words;
    case_offset = random_offset(0.004);
    spb = samples_per_bit / (1.0 + case_offset);
    rise = previous_rise + int'(zone_setup[z].win_count) * 2 + RefineDelay +
        longint'($ceil(real'(acq_bits + TrackBits) * spb / 8.0));
    shape = new(zone_setup[z], delay, rise);
    low = shape.anchor("w_R", low_offset);
    read_slot = shape.refine_slot + read_offset;
    what = $sformatf(
        "zone %0d, DELAY %0d, REFINE %0d, gate low on w_R %s%0d, step of s_R %s%0d",
        z,
        delay,
        zone_setup[z].refine,
        (low_offset < 0) ? "" : "+",
        low_offset,
        (read_offset < 0) ? "" : "+",
        read_offset
    );

    // sector before, cut where the next preamble begins
    previous = loop_plan(ExpectAny, case_offset, 1.0 + 4.0 * nrc_random::uniform());
    plan = loop_plan(ExpectAny, case_offset, 1.0 + 4.0 * nrc_random::uniform());
    previous.writer = new_writer(sector_bits);
    previous.data = previous.writer.data;
    previous.gate_rise = previous_rise;
    previous.gate_end = rise - 1;
    previous.start_time = 8.0 * previous_rise - previous.gate_offset * spb;
    plan.start_time = 8.0 * rise - plan.gate_offset * spb;
    kept = int'($floor((plan.start_time - previous.start_time) / spb)) - 1;
    if (kept >= previous.writer.nrz.size())
      fail_test($sformatf("%s: the sector before ends ahead of word %0d", what, rise));
    for (int i = 0; i < kept; i++) nrz.push_back(previous.writer.nrz[i]);
    env.source.channel.amplitude = eq_case.amplitude;
    place_bits(previous, nrz, previous.start_time);

    // sector whose preamble runs on past the restart
    writer = preamble_writer(int'(8.0 * real'(low + 1 - rise) / spb));
    plan.writer = writer;
    plan.data = writer.data;
    plan.gate_rise = low + 1;
    place_bits(plan, writer.nrz, plan.start_time);
    finish = plan.start_time + (writer.nrz.size() + 2) * spb;
    plan.gate_end = longint'($ceil(finish / 8.0)) + 1;
    medium_free = longint'($ceil((finish + 12.0 * env.source.channel.pw50()) / 8.0)) + 2;
    cut = loop_plan(ExpectAny, case_offset, plan.gate_offset);
    cut.gate_rise = rise;
    cut.gate_end = low;

    script_begin(first, plan.gate_end - first);
    script_read(previous_rise, plan.gate_end - 1, 1'b1);
    script_read(rise - 1, rise - 1, 1'b0);
    script_read(low, low, 1'b0);
    script_play();
    plans.push_back(previous);
    plans.push_back(cut);
    plans.push_back(plan);

    // The load slot s_L = w_e + 12 runs at S, without the proportional term
    // of slot s_L - 9, and slot s_L + 1 adds that of slot s_L - 8. Both can
    // come from the sector before.
    wait_for_word(read_slot - read_lag);
    begin
      longint load_slot = shape.find_word + FoundDelay;
      string  props = "";
      for (longint t = load_slot - LoopDelay; t <= load_slot + 1 - LoopDelay; t++) begin
        nrc_word_obs_t held;
        bit            seen;
        held = logged_word(t, seen);
        props = {
          props,
          $sformatf(
              " %0d",
              (seen && held.active) ? nrc_model::loop_prop(
                  held.phase_sum, trk_gain_word(z)
              ) : 0
          )
        };
      end
      $display("refine_corner %s: s_L %0d: prop of slots s_L - 9 and s_L - 8%s", what, load_slot,
               props);
    end
    read_step_at(read_slot - read_lag, value);
    wait_for_word(read_slot + 1);
    landing = logged_word(read_slot, found);
    late = logged_word(shape.refine_slot - LoopDelay, found_late);
    if (!found || !found_late)
      fail_test($sformatf(
                "%s: slot %0d is not in the model log",
                what,
                found ? shape.refine_slot - LoopDelay : read_slot
                ));
    prop = late.active ? nrc_model::loop_prop(late.phase_sum, trk_gain_word(z)) : 0;
    if (late.active && late.state != StateTrack)
      case_failed($sformatf(
                  "%s: slot s_R - 9 holds a word in state %0d, not Track", what, late.state));
    foreach (env.model.loads[i]) begin
      nrc_load_t load = env.model.loads[i];
      if (load.refined && load.refine_slot == shape.refine_slot) begin
        refined = 1'b1;
        kick = load.refine_kick;
      end
    end
    prop_used = 0;
    begin
      nrc_word_obs_t at_refine;
      bit            seen;
      at_refine = logged_word(shape.refine_slot, seen);
      if (seen && at_refine.read_gate && !at_refine.servo_gate) prop_used = prop;
    end
    if (prop_used != 0) prop_cases++;
    line = $sformatf(
        "s_R %0d: prop of slot s_R - 9 %0d, applied %0d, refined %0d, kick %0d",
        shape.refine_slot,
        prop,
        prop_used,
        refined,
        kick
    );
    line = {line, $sformatf(", NCO_STEP 0x%06x, model 0x%06x", value, landing.step)};
    $display("refine_corner %s: %s", what, line);
    if (value !== 32'(landing.step))
      case_failed($sformatf(
                  "%s: NCO_STEP for slot %0d is 0x%06x, the model gives 0x%06x",
                  what,
                  read_slot,
                  value,
                  landing.step
                  ));
    finish_refine_case(previous_rise - 4, plan.gate_end, what);
    if (failures.size() != noted && failed_cases == failed_before) failed_cases++;
  endtask

  task set_corner_zone(int z, int delay, int refine);
    env.wait_quiet();
    zone_setup[z].win32 = 1'b0;
    zone_setup[z].win_count = 2;
    zone_setup[z].delay = delay;
    zone_setup[z].refine = refine;
    env.reg_write(nrc_off_zone_cfg(z), zone_cfg_word(z));
  endtask

  // Gate low on every word from w_R - 3 to w_R + 1. +corner_delay,
  // +corner_refine, +corner_low and +corner_read run a part of the sweeps
  // alone.
  task sweep(int z, int delay, int refine, int read_offsets[]);
    int only_delay = -1;
    int only_refine = -1;
    int only_low = -4;
    int only_read = -4;
    void'($value$plusargs("corner_delay=%d", only_delay));
    void'($value$plusargs("corner_refine=%d", only_refine));
    void'($value$plusargs("corner_low=%d", only_low));
    void'($value$plusargs("corner_read=%d", only_read));
    if ((only_delay >= 0 && delay != only_delay) || (only_refine >= 0 && refine != only_refine))
      return;
    set_corner_zone(z, delay, refine);
    for (int low_offset = -3; low_offset <= 1; low_offset++) begin
      if (only_low > -4 && low_offset != only_low) continue;
      foreach (read_offsets[i]) begin
        if (only_read > -4 && read_offsets[i] != only_read) continue;
        corner_case(z, low_offset, read_offsets[i]);
      end
    end
  endtask

  // +corner_zone=z picks the zone, 7 by default.
  virtual task body();
    int z = 7;
    setup_order();
    if (!$test$plusargs("pclk_on_clk")) fail_test("refine_corner needs +pclk_on_clk");
    sector_bits = 600;
    split_bits  = 0;
    program_sync();
    set_timeout(Timeout);
    void'($value$plusargs("corner_zone=%d", z));
    select_order_zone(z);
    set_corner_zone(z, 12, 1);
    calibrate_read_lag(z);

    sweep(z, 12, 1, '{-1, 0, 1});
    if (prop_cases == 0 && cases > 1)
      fail_test("no case at DELAY 12 and REFINE 1 has a nonzero proportional term in slot s_R");
    sweep(z, 11, 1, '{0});
    sweep(z, 0, 1, '{0});
    sweep(z, 5, 1, '{0});
    sweep(z, 10, 1, '{0});
    for (int refine = 2; refine <= 4; refine++) sweep(z, 12, refine, '{0});
    $display("refine_corner: %0d refined loads, %0d cases with a proportional term in slot s_R",
             refined_cases, prop_cases);
    report_cases("refine_corner");
  endtask

endclass

function automatic nrc_test_base create_refine_test(string name);
  nrc_test_refine_load   refine_load;
  nrc_test_refine_edges  refine_edges;
  nrc_test_refine_corner refine_corner;
  case (name)
    "refine_load": begin
      refine_load = new();
      return refine_load;
    end
    "refine_edges": begin
      refine_edges = new();
      return refine_edges;
    end
    "refine_corner": begin
      refine_corner = new();
      return refine_corner;
    end
    default: return null;
  endcase
endfunction
