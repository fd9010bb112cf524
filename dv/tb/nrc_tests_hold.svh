// =============================================================================
// nrc_tests_hold.svh : gate events long after the pad
// =============================================================================

// =============================================================================
// Read gate held and servo gate late after the pad
// =============================================================================
class nrc_test_gate_held_past_pad extends nrc_acq_test;

  localparam int HoldMin = 100;
  localparam int HoldMax = 500;

  int cases;

  // ===========================================================================
  // Placement
  // ===========================================================================
  // Split sector whose servo gate rises gap words after the written pad of
  // the first part, over a quiet medium, and whose read gate stays high for
  // hold words after the pad of the second part. With on_grid the resync
  // preamble starts on a whole bit cell of the first part, because in preset
  // mode the NCO keeps its phase through the wedge.
  function void schedule_late_wedge(nrc_sector_plan plan, longint gap, longint wedge_words,
                                    longint hold, bit on_grid);
    longint first = fresh_medium();
    real    spb = plan.samples_per_bit;
    real    part_end;
    real    finish;
    int     wedge_bits;
    bit     wedge_nrz                  [$];

    plan.data = plan.writer.data;
    foreach (plan.resync.data[i]) plan.data.push_back(plan.resync.data[i]);
    plan.gate_rise                     = first + lead_words;
    plan.start_time                    = 8.0 * plan.gate_rise - plan.gate_offset * spb;
    env.source.channel.samples_per_bit = spb;
    env.source.channel.amplitude       = eq_case.amplitude;

    // first part, quiet gap, wedge and resumed part
    place_bits(plan, plan.writer.nrz, plan.start_time);
    part_end         = plan.start_time + (plan.writer.nrz.size() + 2) * spb;
    plan.servo_rise  = longint'($ceil(part_end / 8.0)) + 1 + gap;
    plan.servo_fall  = plan.servo_rise + wedge_words;
    plan.resync_time = 8.0 * plan.servo_fall - plan.resync_offset * spb;
    if (on_grid)
      plan.resync_time = plan.start_time + $ceil((plan.resync_time - plan.start_time) / spb) * spb;
    wedge_bits = int'($floor((plan.resync_time - 8.0 * plan.servo_rise) / spb)) - 24;
    repeat (wedge_bits) wedge_nrz.push_back(1'($urandom));
    if (wedge_nrz.size() > 0) env.source.channel.place(wedge_nrz, 8.0 * plan.servo_rise);
    env.source.channel.place(plan.resync.nrz, plan.resync_time);
    finish        = plan.resync_time + (plan.resync.nrz.size() + 2) * spb;
    plan.gate_end = longint'($ceil(finish / 8.0)) + 1 + hold;
    medium_free   = longint'($ceil((finish + 12.0 * env.source.channel.pw50()) / 8.0)) + 2;

    env.source.add(lead_words, 1'b1);
    env.source.add(plan.servo_rise - plan.gate_rise, 1'b1, 1'b1);
    env.source.add(wedge_words, 1'b1, 1'b1, 1'b1);
    env.source.add(plan.gate_end - plan.servo_fall, 1'b1, 1'b1);
    env.source.add(16, 1'b1);
    plans.push_back(plan);
  endfunction

  // ===========================================================================
  // Checks
  // ===========================================================================
  // Beats of a good packet by the stream rules: full beats, the beat of
  // data bit SPLIT_BITS - 1 cut to its live lanes, the last beat likewise
  function void check_shape(int unsigned first_bits, int unsigned second_bits, string what);
    nrc_packet         packet = env.scoreboard.packets[$];
    int                beats = (first_bits + 7) / 8 + (second_bits + 7) / 8;
    int unsigned       tail = (second_bits > 0) ? second_bits : first_bits;
    logic        [7:0] keep = 8'((16'd1 << ((tail - 1) % 8 + 1)) - 16'd1);
    if (packet.bad || packet.beats != beats || packet.last_keep != keep)
      fail_test($sformatf(
                "%s: %0d beats, last TKEEP %02x, bad %0d, expected %0d beats, last TKEEP %02x",
                what,
                packet.beats,
                packet.last_keep,
                packet.bad,
                beats,
                keep
                ));
  endfunction

  function string hold_text(nrc_sector_plan plan, longint hold);
    return $sformatf("%0d bits, gate held %0d words past the pad", plan.data.size(), hold);
  endfunction

  // ===========================================================================
  // Preset phase
  // ===========================================================================
  task preset_whole(int z);
    nrc_sector_plan plan;
    longint         hold = nrc_random::range(HoldMin, HoldMax);
    string          what;

    env.wait_quiet();
    preset_mode = 1'b1;
    sector_bits = nrc_random::range(512, 2048);
    split_bits  = 0;
    program_sync();
    program_zone(z);

    plan = new_plan(ExpectGood);
    plan.writer = new_writer(sector_bits);
    plan.hold_words = hold;
    schedule(plan);
    finish_plans();

    what = $sformatf("preset, zone %0d, whole sector", z);
    check_shape(sector_bits, 0, what);
    check_idle_status(what);
    $display("gate_held_past_pad: %s, %s", what, hold_text(plan, hold));
    cases++;
  endtask

  // lanes is the live lane count of the beat before the wedge, 0 for any
  task preset_split(int z, int lanes);
    nrc_sector_plan plan;
    longint         gap = nrc_random::range(HoldMin, HoldMax);
    longint         hold = nrc_random::range(HoldMin, HoldMax);
    string          what;

    env.wait_quiet();
    preset_mode = 1'b1;
    sector_bits = nrc_random::range(1024, 2048);
    split_bits  = nrc_random::range(64, sector_bits - 72);
    if (lanes > 0) split_bits = (split_bits / 8) * 8 + lanes % 8;
    program_sync();
    program_zone(z);

    plan = new_plan(ExpectGood);
    plan.writer = new_writer(split_bits);
    plan.resync = new_writer(sector_bits - split_bits);
    plan.resync_offset = 1.0 + 7.0 * nrc_random::uniform();
    schedule_late_wedge(plan, gap, nrc_random::range(24, 64), hold, 1'b1);
    finish_plans();

    what = $sformatf("preset, zone %0d, split after %0d bits", z, split_bits);
    check_shape(split_bits, sector_bits - split_bits, what);
    check_idle_status(what);
    $display("gate_held_past_pad: %s, servo gate %0d words past the pad, %s", what, gap, hold_text(
             plan, hold));
    cases++;
  endtask

  // ===========================================================================
  // Closed loops
  // ===========================================================================
  task loop_whole(int z);
    nrc_sector_plan plan;
    nrc_load_t      load;
    longint         hold = nrc_random::range(HoldMin, HoldMax);
    string          what;

    env.wait_quiet();
    preset_mode = 1'b0;
    sector_bits = nrc_random::range(512, 2048);
    split_bits  = 0;
    program_sync();
    select_loop_zone(z);

    what = $sformatf("loop, zone %0d, whole sector", z);
    plan = random_sector(random_offset(0.004), sector_bits);
    plan.hold_words = hold;
    run_sector(plan, what, load);
    check_shape(sector_bits, 0, what);
    check_loop_registers(what);
    $display("gate_held_past_pad: %s, %s", what, hold_text(plan, hold));
    env.model.word_log.delete();
    cases++;
  endtask

  task loop_split(int z);
    nrc_sector_plan plan;
    nrc_load_t      found                                      [$];
    longint         gap = nrc_random::range(HoldMin, HoldMax);
    longint         hold = nrc_random::range(HoldMin, HoldMax);
    string          what;

    env.wait_quiet();
    preset_mode = 1'b0;
    sector_bits = nrc_random::range(1024, 2048);
    split_bits  = nrc_random::range(256, sector_bits - 256);
    program_sync();
    select_loop_zone(z);

    what = $sformatf("loop, zone %0d, split after %0d bits", z, split_bits);
    plan = loop_plan(ExpectGood, random_offset(0.004), gate_placement());
    plan.resync_offset = gate_placement();
    plan.writer = new_writer(split_bits);
    plan.resync = new_writer(sector_bits - split_bits);
    schedule_late_wedge(plan, gap, nrc_random::range(24, 64), hold, 1'b0);
    finish_plans();

    // a start load ahead of the wedge and a phase-only load after it
    loads_of(plan, found);
    if (found.size() != 2) fail_test($sformatf("%s: %0d loads", what, found.size()));
    if (found[0].resume || !found[1].resume || found[0].word >= plan.servo_rise ||
        found[1].word < plan.servo_fall)
      fail_test($sformatf("%s: loads at words %0d and %0d", what, found[0].word, found[1].word));
    void'(check_no_slip(plan, found[0], plan.servo_rise - 1, plan.writer.nrz.size(), what));
    void'(check_no_slip(plan, found[1], plan.gate_end, plan.resync.nrz.size(), what));
    check_shape(split_bits, sector_bits - split_bits, what);
    check_loop_registers(what);
    $display("gate_held_past_pad: %s, servo gate %0d words past the pad, %s", what, gap, hold_text(
             plan, hold));
    env.model.word_log.delete();
    cases++;
  endtask

  // ===========================================================================
  // Run
  // ===========================================================================
  virtual task body();
    int low = nrc_random::range(1, 7);
    int high = nrc_random::range(8, Zones - 2);

    setup_loops();
    pad_bits                     = PadBits;
    preset_on_read               = 1'b1;
    gate_offset                  = 1.0 + 6.0 * nrc_random::uniform();
    env.scoreboard.check_latency = 1'b1;

    // read gate held
    preset_whole(0);
    preset_whole(low);
    preset_whole(high);
    preset_whole(Zones - 1);

    // Zone 0 leaves the least room under the latency bound, so its split
    // beat is taken twice with every count of live lanes.
    for (int lanes = 1; lanes <= 16; lanes++) preset_split(0, (lanes - 1) % 8 + 1);
    preset_split(low, 0);
    preset_split(high, 0);
    preset_split(Zones - 1, 0);

    // closed loops
    loop_whole(0);
    loop_whole(Zones - 1);
    loop_split(0);
    loop_split(low);
    loop_split(Zones - 1);

    $display("gate_held_past_pad: %0d sectors, zones 0, %0d, %0d and %0d", cases, low, high,
             Zones - 1);
    report_latency();
  endtask

endclass

// =============================================================================
// Preset-mode starts between closed-loop sectors
// =============================================================================
// A loop sector at a frequency offset leaves F well off zero. A preset start
// after a zone change or with PRESET_ON_READ loads the zone step and clears
// F, and one with the flag set keeps both. The next loop sector in the same
// zone runs at the zone rate and starts held. After a preset start that
// kept F well off zero it must replace the held frequency. After one that
// loaded the zone step its held offset H is zero, and whether it keeps it
// depends on how far its own measurement lies from zero, which FREQ_TOL 512
// does not always cover, so the decision is checked against the rule.
// Zones with refinement windows make that decision at the refinement.
class nrc_test_preset_fresh_start extends nrc_acq_test;

  localparam int      DataBits = 1024;
  localparam real     Offset   = 0.003;
  localparam int      Settle   = 16;

  int                 first_zone;
  int                 second_zone;
  real                sign;

  // An expect_held of -1 accepts either decision, and with zero_offset
  // the held offset must be zero and the decision follow from the rule.
  task loop_sector(int z, real offset, int expect_held, string what, bit zero_offset = 1'b0);
    nrc_sector_plan plan;
    nrc_load_t      load;
    bit             held;
    longint         held_offset;
    longint         distance;
    bit             rule;
    env.wait_quiet();
    preset_mode    = 1'b0;
    preset_on_read = 1'b0;
    select_loop_zone(z);
    held_offset = ((longint'(env.model.base) - longint'(zone_step(z))) <<< 8) + env.model.freq;
    plan = random_sector(offset, DataBits);
    run_sector(plan, what, load);
    held = load.refined ? load.refine_held : load.held;
    distance = held_offset - (load.refined ? load.refine_freq_add : load.freq_add);
    rule = ((distance < 0) ? -distance : distance) <=
        (longint'(env.model.reg_read(nrc_off_freq_tol())) << 8);
    if (zero_offset && held_offset != 0)
      fail_test($sformatf("%s: held offset %0d, expected zero", what, held_offset));
    if (zero_offset && held != rule)
      fail_test($sformatf("%s: held %0d at distance %0d", what, held, distance));
    if (expect_held >= 0 && held != expect_held)
      fail_test($sformatf("%s: held %0d (load %0d, refined %0d), expected %0d", what, held,
                          load.held, load.refined, expect_held));
    if (zero_offset)
      $display("%s: distance %0d from a zero held offset, held %0d", what, distance, held);
  endtask

  // Returns 1 when the start was expected to load the zone step.
  task preset_sector(int z, bit on_read, string what, output bit fresh);
    logic [31:0] freq_before;
    logic [31:0] expected;
    string       kind;

    env.wait_quiet();
    env.reg_read(nrc_off_freq_int(), freq_before);
    preset_mode    = 1'b1;
    preset_on_read = on_read;
    program_zone(z);
    fresh = on_read || !env.expected_freq_valid();
    if (!fresh && freq_before == 0) fail_test($sformatf("%s: F is zero before the start", what));

    void'(good_sector(DataBits));
    finish_plans();
    check_loop_registers(what);

    // F and the preset load by the rules of the specification
    expected = fresh ? 32'h0 : freq_before;
    env.reg_check(nrc_off_freq_int(), expected, {"FREQ_INT ", what});
    env.reg_check(nrc_off_nco_step(), zone_step(z), {"NCO_STEP ", what});
    env.reg_check(nrc_off_load_phase(), 32'((longint'(phase_preset) * zone_step(z)) >> 16),
                  {"LOAD_PHASE ", what});
    kind = fresh ? "fresh" : "held";
    $display("%s: %s start, FREQ_INT 0x%08x before and 0x%08x after", what, kind, freq_before,
             expected);
    env.model.word_log.delete();
  endtask

  // Back in loop mode the NCO flywheels at clamp(B + (F >>> 8)), and B is
  // the zone step in every round.
  task leave_preset(int z, string what);
    logic [31:0] freq;
    longint      step;
    env.wait_quiet();
    preset_mode    = 1'b0;
    preset_on_read = 1'b0;
    select_loop_zone(z);
    env.wait_words(Settle);
    env.reg_read(nrc_off_freq_int(), freq);
    step = longint'(zone_step(z)) + (longint'($signed(freq)) >>> 8);
    if (step < 'h40_0000) step = 'h40_0000;
    if (step > 'h90_0000) step = 'h90_0000;
    check_with_model(nrc_off_nco_step(), {"NCO_STEP ", what});
    env.reg_check(nrc_off_nco_step(), 32'(step), {"NCO_STEP ", what});
  endtask

  task run_round(int loop_zone, bit change_zone, bit on_read, string name);
    int    z = change_zone ? second_zone : loop_zone;
    bit    fresh;
    string what;

    what = $sformatf("%s, loop sector in zone %0d", name, loop_zone);
    loop_sector(loop_zone, sign * Offset, -1, what);

    what = $sformatf("%s, preset sector in zone %0d", name, z);
    preset_sector(z, on_read, what, fresh);
    if (fresh != (change_zone || on_read)) fail_test($sformatf("%s: FREQ_VALID unexpected", what));

    what = $sformatf("%s, back in loop mode", name);
    leave_preset(z, what);

    what = $sformatf("%s, loop sector at the zone rate in zone %0d", name, z);
    if (fresh) loop_sector(z, 0.0, -1, what, 1'b1);
    else loop_sector(z, 0.0, 0, what);
    sign = -sign;
  endtask

  virtual task body();
    setup_loops();
    sector_bits = DataBits;
    split_bits  = 0;
    program_sync();
    env.scoreboard.check_latency = 1'b1;
    first_zone  = nrc_random::range(1, 5);
    second_zone = nrc_random::range(6, 10);
    sign        = (nrc_random::uniform() < 0.5) ? -1.0 : 1.0;

    run_round(first_zone, 1'b1, 1'b0, "after a zone change");
    run_round(second_zone, 1'b0, 1'b1, "with PRESET_ON_READ");
    run_round(second_zone, 1'b0, 1'b0, "with the flag");
    report_latency();
  endtask

endclass

// =============================================================================
// Registry
// =============================================================================
function automatic nrc_test_base create_hold_test(string name);
  nrc_test_gate_held_past_pad  gate_held_past_pad;
  nrc_test_preset_fresh_start  preset_fresh_start;
  case (name)
    "gate_held_past_pad": begin
      gate_held_past_pad = new();
      return gate_held_past_pad;
    end
    "preset_fresh_start": begin
      preset_fresh_start = new();
      return preset_fresh_start;
    end
    default: return null;
  endcase
endfunction
