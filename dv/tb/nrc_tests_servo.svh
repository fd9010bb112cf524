// =============================================================================
// nrc_tests_servo.svh : servo wedges, phase spread, bank swap, FIFO
// =============================================================================

// =============================================================================
// Servo helpers
// =============================================================================
// Wedges are written in the sample domain with a Lorentzian pulse of PW50 two
// samples. A clock mark is one positive pulse. A burst alternates pulses of
// both signs every half period.
class nrc_servo_test extends nrc_loop_test;

  localparam int MarkTaps = 16;
  localparam real MarkCentre = 7.5;
  localparam real ServoPw50 = 2.0;
  localparam int BurstPeriod = 8;
  localparam int LatencyBound = 16;

  real                mark_amplitude            = 20.0;
  int                 weights       [MarkTaps];
  real                weight_scale;
  longint             weight_energy;
  int unsigned        phase_k;
  int unsigned        burst_k                   = 16384;
  bit                 sv_enable                 = 1'b1;

  // servo stream as delivered, with the word whose edge accepted each beat
  logic        [31:0] beats         [       $];
  longint             beat_words    [       $];
  int                 matched;
  int                 skipped;
  int                 latency_max;
  bit                 compare_on                = 1'b1;
  bit                 allow_drops;
  bit                 check_latency             = 1'b1;
  bit                 ready_low;

  // ===========================================================================
  // Reference pulse and weights
  // ===========================================================================
  static function real pulse_slope(real t);
    real ratio = 2.0 * t / ServoPw50;
    return -(8.0 * t / (ServoPw50 * ServoPw50)) / ((1.0 + ratio * ratio) ** 2);
  endfunction

  // Slope of the unit pulse at each tap, scaled so that the largest weight
  // is 511, and K_PHASE = s 2^25/(a vTv) for that scale s and the nominal
  // amplitude a.
  function void derive_weights();
    real peak = 0.0;
    for (int i = 0; i < MarkTaps; i++) begin
      real slope = pulse_slope(real'(i) - MarkCentre);
      if (slope > peak) peak = slope;
      if (-slope > peak) peak = -slope;
    end
    weight_scale  = 511.0 / peak;
    weight_energy = 0;
    for (int i = 0; i < MarkTaps; i++) begin
      weights[i] = int'($floor(weight_scale * pulse_slope(real'(i) - MarkCentre) + 0.5));
      weight_energy += longint'(weights[i]) * weights[i];
    end
    phase_k =
        int'($floor(weight_scale * 2.0 ** 25 / (mark_amplitude * real'(weight_energy)) + 0.5));
    void'($value$plusargs("phase_k=%d", phase_k));
    if (phase_k > 65535) phase_k = 65535;
  endfunction

  // Mark delay from a VALUE. The shift of the estimator rounds toward minus
  // infinity, so half a step is added back.
  function real estimate_of(int unsigned value);
    return (real'($signed(16'(value))) + 0.5) / value_gain();
  endfunction

  // VALUE per sample of mark delay for a noiseless mark at the nominal
  // amplitude, from the loaded weights and scale
  function real value_gain();
    real slope_sum = 0.0;
    for (int i = 0; i < MarkTaps; i++)
    slope_sum += pulse_slope(real'(i) - MarkCentre) * real'(weights[i]);
    return 4.0 * mark_amplitude * slope_sum * real'(phase_k) / (2.0 ** 16);
  endfunction

  // ===========================================================================
  // Registers
  // ===========================================================================
  function logic [31:0] ctrl_value(bit swap);
    return {30'd0, swap, sv_enable};
  endfunction

  // Register writes wait for a quiet input, as the environment requires.
  task servo_write(int unsigned addr, logic [31:0] data);
    env.wait_quiet();
    env.reg_write(addr, data);
  endtask

  task write_window(int k, int unsigned start, int unsigned length);
    if (k < 4) servo_write(AddrSvMark + 4 * k, (32'(length) << 16) | 32'(start));
    else servo_write(AddrSvBurst + 4 * (k - 4), (32'(length) << 16) | 32'(start));
  endtask

  // Shadow bank: the mark weights times weight_sign, cosine and sine
  // templates of the burst period, and both scales
  task write_bank(int weight_sign, int unsigned mark_scale, int unsigned burst_scale);
    real pi = 3.14159265358979;
    for (int i = 0; i < MarkTaps; i++) begin
      int          in_phase = int'($floor(127.0 * $cos(2.0 * pi * i / BurstPeriod) + 0.5));
      int          quadrature = int'($floor(127.0 * $sin(2.0 * pi * i / BurstPeriod) + 0.5));
      logic [31:0] template_word = (32'(quadrature & 'hFF) << 16) | 32'(in_phase & 'hFF);
      servo_write(AddrSvWeight + 4 * i, 32'(weight_sign * weights[i]) & 32'h3FF);
      servo_write(AddrSvTemplate + 4 * i, template_word);
    end
    servo_write(AddrSvPeriod, BurstPeriod);
    servo_write(AddrSvPhaseK, mark_scale);
    servo_write(AddrSvBurstK, burst_scale);
  endtask

  task request_swap();
    servo_write(AddrSvCtrl, ctrl_value(1'b1));
  endtask

  task check_servo_register(int unsigned addr, string what);
    env.reg_check(addr, env.model.reg_read(addr), what);
  endtask

  // Every servo register at its reset value, then all ones written to each
  // writable field, and the unmapped holes around them
  task check_servo_map();
    int unsigned holes[5] = '{'h0C8, 'h0CC, 'h0FC, 'h380, 'h3FC};
    for (int unsigned a = AddrSvCtrl; a < 'h400; a += 4) begin
      if (!nrc_ref_servo::owns(a)) continue;
      check_servo_register(a, "servo register after reset");
    end
    for (int unsigned a = AddrSvMark; a < 'h400; a += 4) begin
      if (!nrc_ref_servo::owns(a)) continue;
      servo_write(a, 32'hFFFF_FFFF);
      check_servo_register(a, "servo register with every bit written");
    end
    foreach (holes[i]) begin
      logic [31:0] data;
      bit          err;
      env.apb.write(12'(holes[i]), 32'hFFFF_FFFF, err);
      if (!err) fail_test($sformatf("write to unmapped 0x%03x completed", holes[i]));
      env.apb.read(12'(holes[i]), data, err);
      if (!err) fail_test($sformatf("read of unmapped 0x%03x completed", holes[i]));
    end
  endtask

  // ===========================================================================
  // Servo stream monitor
  // ===========================================================================
  // TREADY for the coming edge is driven after the word loop has moved on,
  // so env.word is the word that edge captures.
  task monitor();
    forever begin
      @(negedge env.vif.clk);
      #1ps;
      env.vif.servo_tready = !ready_low;
      if (env.vif.rst_n && env.vif.servo_tvalid && env.vif.servo_tready) begin
        beats.push_back(env.vif.servo_tdata);
        beat_words.push_back(env.word);
        if (compare_on) match_beats();
      end
    end
  endtask

  static function string describe(logic [31:0] beat);
    string kind = beat[18] ? "burst" : "mark";
    return $sformatf(
        "wedge %0d %s %0d value 0x%04x dropped %0d",
        beat[31:24],
        kind,
        beat[17:16],
        beat[15:0],
        beat[19]
    );
  endfunction

  function void match_beats();
    while (beats.size() > matched) begin
      logic [31:0] got = beats[matched];
      int          found = -1;
      int          next = skipped + matched;
      int          limit = allow_drops ? env.model.servo.results.size() - next - 1 : 0;
      for (int k = 0; k <= limit && next + k < env.model.servo.results.size(); k++) begin
        logic [31:0] want = nrc_ref_servo::beat_of(env.model.servo.results[next+k], 1'b0);
        if ((got & 32'hFFF7_FFFF) == want) begin
          found = k;
          break;
        end
      end
      if (found < 0) begin
        string want_text = "nothing";
        if (next < env.model.servo.results.size())
          want_text = describe(nrc_ref_servo::beat_of(env.model.servo.results[next], 1'b0));
        fail_test($sformatf(
                  "servo beat %0d at word %0d: got %s, expected %s",
                  matched,
                  beat_words[matched],
                  describe(
                      got
                  ),
                  want_text
                  ));
      end
      if (got[19] != (found > 0))
        fail_test($sformatf(
                  "servo beat %0d: DROPPED %0d after %0d dropped results", matched, got[19], found
                  ));
      skipped += found;
      begin
        nrc_servo_result_t result = env.model.servo.results[skipped+matched];
        int latency = int'(beat_words[matched] - result.last_word);
        if (check_latency) begin
          if (latency > latency_max) latency_max = latency;
          if (latency > LatencyBound)
            fail_test(
                $sformatf(
                "servo beat %0d (%s): %0d words after its window", matched, describe(got), latency
                ));
        end
      end
      matched++;
    end
  endfunction

  // Every result of the model delivered or dropped, dropped ones as expected
  task finish_servo(int expected_drops = 0);
    env.wait_quiet();
    env.wait_words(40);
    match_beats();
    if (matched + skipped != env.model.servo.results.size())
      fail_test($sformatf(
                "%0d servo results delivered and %0d dropped of %0d",
                matched,
                skipped,
                env.model.servo.results.size()
                ));
    if (skipped != expected_drops)
      fail_test($sformatf("%0d servo results dropped, expected %0d", skipped, expected_drops));
  endtask

  // ===========================================================================
  // Wedges
  // ===========================================================================
  // Channel in the sample domain for the wedge. Call only with the input
  // quiet, because the channel is read as words are made.
  task servo_channel(real snr_db, bit noise);
    env.wait_quiet(20);
    env.source.channel.samples_per_bit = 1.0;
    env.source.channel.pw50_per_bit    = ServoPw50;
    env.source.channel.amplitude       = mark_amplitude;
    env.source.channel.snr_db          = snr_db;
    env.source.channel.noise_on        = noise;
  endtask

  // Data channel of the equalizer case again
  task data_channel();
    env.wait_quiet(20);
    env.source.channel.pw50_per_bit = eq_case.density;
    env.source.channel.amplitude    = eq_case.amplitude;
    env.source.channel.snr_db       = snr_db;
    env.source.channel.noise_on     = 1'b1;
  endtask

  // Wedge of the given words with the read gate low. Returns the rise word.
  function longint add_wedge(int words, int lead = 16);
    longint rise = fresh_medium() + lead;
    env.source.add(lead, 1'b1);
    env.source.add(words, 1'b1, 1'b0, 1'b1);
    env.source.add(16, 1'b1);
    medium_free = rise + words + 16;
    return rise;
  endfunction

  // Mark delay in samples from the window centre
  function void place_mark(longint rise, int unsigned start, real delay);
    env.source.channel.insert(8.0 * rise + start + MarkCentre + delay, 1.0);
  endfunction

  function void place_burst(longint rise, int unsigned start, int unsigned length, real offset);
    for (real t = offset; t < real'(length) + 4.0; t += BurstPeriod / 2) begin
      int half = int'($floor((t - offset) / (BurstPeriod / 2) + 0.5));
      env.source.channel.insert(8.0 * rise + start + t, (half % 2 == 0) ? 1.0 : -1.0);
    end
  endfunction

  // ===========================================================================
  // Setup
  // ===========================================================================
  task setup_servo();
    derive_weights();
    fork
      monitor();
    join_none
    $display("weights scaled by %.1f, vTv %0d, K_PHASE %0d, VALUE per sample %.3f", weight_scale,
             weight_energy, phase_k, value_gain());
  endtask

  // Bank loaded and made active by a wedge with every window off
  task activate_bank(int weight_sign, int unsigned mark_scale, int unsigned burst_scale);
    write_bank(weight_sign, mark_scale, burst_scale);
    for (int k = 0; k < 8; k++) write_window(k, 0, 0);
    request_swap();
    void'(add_wedge(4));
    env.wait_quiet(20);
  endtask

endclass

// =============================================================================
// Use case three: wedges between sectors, data loop frozen over them
// =============================================================================
class nrc_test_servo_wedge extends nrc_servo_test;

  localparam int FreezeWords = 200;
  localparam int ReadWords = 24;
  localparam int FreezeMargin = 8;

  real mark_error_max;
  real offset;

  // Four marks at random sub-sample delays and four bursts at random
  // offsets, with windows in random order along the wedge
  task one_wedge(string what);
    int     order                                  [8] = '{0, 1, 2, 3, 4, 5, 6, 7};
    int     start                                  [8];
    int     length                                 [8];
    real    delay                                  [4];
    int     position = nrc_random::range(0, 20);
    longint rise;
    int     first = env.model.servo.results.size();

    order.shuffle();
    foreach (order[j]) begin
      int k = order[j];
      length[k] = (k < 4) ? MarkTaps : 8 * nrc_random::range(4, 24);
      start[k]  = position;
      position += length[k] + 24 + nrc_random::range(0, 30);
    end
    for (int k = 0; k < 8; k++) write_window(k, start[k], length[k]);

    rise = add_wedge(position / 8 + 2);
    for (int k = 0; k < 4; k++) begin
      delay[k] = 0.5 * (2.0 * nrc_random::uniform() - 1.0);
      place_mark(rise, start[k], delay[k]);
    end
    for (int k = 4; k < 8; k++)
      place_burst(rise, start[k], length[k], BurstPeriod * nrc_random::uniform());
    env.wait_quiet(20);

    if (env.model.servo.results.size() != first + 8)
      fail_test($sformatf(
                "%s: the model gives %0d results", what, env.model.servo.results.size() - first));
    for (int i = first; i < first + 8; i++) begin
      nrc_servo_result_t result = env.model.servo.results[i];
      if (!result.burst) begin
        real estimate = estimate_of(result.value);
        real error = estimate - delay[result.window];
        if (error < 0.0) error = -error;
        if (error > mark_error_max) mark_error_max = error;
        if (error > 0.5)
          fail_test($sformatf(
                    "%s: mark %0d at %.3f sample estimated %.3f",
                    what,
                    result.window,
                    delay[result.window],
                    estimate
                    ));
      end
    end
  endtask

  task read_loop(output logic [31:0] values[3]);
    env.reg_read(nrc_off_freq_int(), values[0]);
    env.reg_read(nrc_off_nco_step(), values[1]);
    env.reg_read(nrc_off_vga_dc(), values[2]);
  endtask

  virtual task body();
    logic      [31:0] earlier[3];
    logic      [31:0] later  [3];
    nrc_load_t        load;

    setup_loops();
    setup_servo();

    // An offset on the medium keeps the DC estimate away from zero, so the
    // samples of the wedge carry its frozen value.
    dc_enable = 1'b1;
    env.reg_write(nrc_off_dc_ctrl(), 6 << nrc_dc_ctrl_shift_shift());
    env.source.channel.dc_offset = (1.5 + random_offset(1.0)) *
        (nrc_random::range(0, 1) ? 1.0 : -1.0);
    select_loop_zone(0);
    activate_bank(1, phase_k, burst_k);

    // one medium rate for every sector, so that each load after the first
    // keeps the held frequency
    offset = random_offset(0.003);
    for (int round = 0; round < 2; round++) begin
      nrc_sector_plan plan;
      string          what = $sformatf("round %0d", round);

      data_channel();
      plan = loop_plan(ExpectGood, offset, random_offset(8.0));
      plan.writer = new_writer(sector_bits);
      run_sector(plan, {what, ", sector before the wedges"}, load);

      read_loop(earlier);
      servo_channel(40.0, 1'b1);
      for (int i = 0; i < 3; i++) one_wedge($sformatf("%s, wedge %0d", what, i));
      read_loop(later);
      foreach (earlier[i]) begin
        if (later[i] !== earlier[i])
          fail_test($sformatf(
                    "%s: loop register %0d moved from 0x%08x to 0x%08x over the wedges",
                    what,
                    i,
                    earlier[i],
                    later[i]
                    ));
      end
      check_loop_registers({what, ", after the wedges"});

      data_channel();
      plan = loop_plan(ExpectGood, offset, random_offset(8.0));
      plan.writer = new_writer(sector_bits);
      run_sector(plan, {what, ", sector after the wedges"}, load);
    end

    split_with_wedge();
    finish_servo();
    check_servo_register(AddrSvCtrl, "SV_CTRL");
    check_servo_register(AddrSvDrops, "SV_DROPS");
    $display("servo: %0d results, worst latency %0d words, worst mark error %.3f sample", matched,
             latency_max, mark_error_max);
    $display("servo: medium offset %.2f LSB, DC estimate %0d", env.source.channel.dc_offset,
             env.model.dc_estimate());
  endtask

  // Loop registers read twice in the wedge of a split sector, first once
  // the delay line has passed the rise and again shortly before the fall.
  // Both reads must give the model's value for the wedge.
  task check_frozen(nrc_sector_plan plan);
    int unsigned        addrs       [5];
    logic        [31:0] early       [5];
    logic        [31:0] late        [5];
    longint             first_read;
    longint             second_read;
    addrs = '{
        nrc_off_status(),
        nrc_off_nco_step(),
        nrc_off_freq_int(),
        nrc_off_vga_dc(),
        nrc_off_load_phase()
    };
    while (env.word < plan.servo_rise + 12 + FreezeMargin) env.wait_words(1);
    first_read = env.word;
    foreach (addrs[i]) read_frozen(addrs[i], "early in the wedge", early[i]);
    if (early[0][6:4] != 3'd6)
      fail_test($sformatf("split sector: STATUS 0x%08x in the wedge, ACQ_STATE not Wedge", early[0]
                ));
    while (env.word < plan.servo_fall - FreezeMargin - ReadWords * $size(addrs)) env.wait_words(1);
    second_read = env.word;
    foreach (addrs[i]) begin
      read_frozen(addrs[i], "late in the wedge", late[i]);
      if (late[i] !== early[i])
        fail_test($sformatf(
                  "split sector: 0x%03x moved from 0x%08x to 0x%08x in the wedge",
                  addrs[i],
                  early[i],
                  late[i]
                  ));
    end
    if (env.word >= plan.servo_fall)
      fail_test(
          $sformatf(
          "split sector: reads ran to word %0d, past the fall at %0d", env.word, plan.servo_fall));
    $display(
        "servo: wedge from word %0d to %0d read at %0d and %0d to %0d, STATUS 0x%08x, FREQ_INT 0x%08x, VGA_DC 0x%08x",
        plan.servo_rise, plan.servo_fall, first_read, second_read, env.word, early[0], early[2],
        early[3]);
  endtask

  // One read against the model, which must hold the same value over the
  // access, so that the edge where the read lands does not matter.
  task read_frozen(int unsigned addr, string what, output logic [31:0] data);
    logic [31:0] expected = env.model.reg_read(addr);
    env.reg_read(addr, data);
    if (env.model.reg_read(addr) !== expected)
      fail_test(
          $sformatf(
          "split sector: the model's 0x%03x moved during a read %s (word %0d)", addr, what, env.word
          ));
    if (data !== expected)
      fail_test($sformatf(
                "split sector: 0x%03x reads 0x%08x %s, model 0x%08x", addr, data, what, expected));
  endtask

  // A split sector whose wedge holds data-rate bits under all eight windows.
  // The results follow the model exactly, and the sector resumes after the
  // wedge with the loop that flywheeled through it.
  task split_with_wedge();
    nrc_sector_plan plan;
    int             first;
    int             position = nrc_random::range(0, 7);
    for (int k = 0; k < 8; k++) begin
      int length = (k < 4) ? MarkTaps : 8 * nrc_random::range(2, 6);
      write_window(k, position, length);
      position += length + nrc_random::range(1, 12);
    end

    data_channel();
    sector_bits = 2048;
    split_bits  = nrc_random::range(256, 1792);
    program_sync();
    first = env.model.servo.results.size();
    plan = loop_plan(ExpectGood, offset, random_offset(8.0));
    plan.resync_offset = random_offset(8.0);
    plan.writer = new_writer(split_bits);
    plan.resync = new_writer(sector_bits - split_bits);
    schedule_split(plan, position / 8 + 12 + FreezeWords);
    check_frozen(plan);
    finish_plans();
    split_bits = 0;
    program_sync();
    if (env.model.servo.results.size() != first + 8)
      fail_test($sformatf(
                "split sector: the model gives %0d results in the wedge",
                env.model.servo.results.size() - first
                ));
  endtask

endclass

// =============================================================================
// Phase spread against the bound for the loaded weights
// =============================================================================
class nrc_test_servo_spread extends nrc_servo_test;

  real spread_snr = 20.0;
  int wedges = 100;

  virtual task body();
    real errors       [$];
    real sum = 0.0;
    real square = 0.0;
    real sigma;
    real bound;
    real spread;
    real ratio;
    real energy = 0.0;
    int  first;

    void'($value$plusargs("spread_snr=%f", spread_snr));
    setup_loops();
    setup_servo();
    activate_bank(1, phase_k, burst_k);
    servo_channel(spread_snr, 1'b1);
    for (int k = 0; k < 8; k++) write_window(k, (k < 4) ? 40 * k + 8 : 0, (k < 4) ? MarkTaps : 0);

    first = env.model.servo.results.size();
    for (int i = 0; i < wedges; i++) begin
      longint rise = add_wedge(22, 4);
      real    delay[4];
      for (int k = 0; k < 4; k++) begin
        delay[k] = 0.25 * (2.0 * nrc_random::uniform() - 1.0);
        place_mark(rise, 40 * k + 8, delay[k]);
      end
      env.wait_quiet(4);
      for (int k = 0; k < 4; k++) begin
        nrc_servo_result_t result = env.model.servo.results[first+4*i+k];
        errors.push_back(estimate_of(result.value) - delay[k]);
      end
    end
    finish_servo();

    foreach (errors[i]) begin
      sum += errors[i];
      square += errors[i] * errors[i];
    end
    spread = $sqrt(square / errors.size() - (sum / errors.size()) ** 2);

    // The noise adds the ADC quantization of one LSB. The bound is that of
    // the loaded weights v scaled to the nominal mark, a v / weight_scale.
    sigma  = env.source.channel.noise_sigma();
    sigma  = $sqrt(sigma * sigma + 1.0 / 12.0);
    foreach (weights[i]) energy += (mark_amplitude * weights[i] / weight_scale) ** 2;
    bound = $sqrt(sigma * sigma / energy);
    ratio = spread / bound;
    $display("servo spread: %0d marks at S0-p/Nrms %.1f dB, mean %.4f, spread %.4f sample",
             errors.size(), spread_snr, sum / errors.size(), spread);
    $display("servo spread: bound %.4f sample, ratio %.3f, VALUE LSB %.4f sample", bound, ratio,
             1.0 / value_gain());
    if (ratio > 1.2) fail_test($sformatf("phase spread %.3f times the bound", ratio));
  endtask

endclass

// =============================================================================
// Phase against the mark delay over the window
// =============================================================================
class nrc_test_servo_linearity extends nrc_servo_test;

  virtual task body();
    real delays      [$];
    real estimates   [$];
    real low = 0.0;
    real high = 0.0;
    real tolerance;
    real rising_low;
    real rising_high;
    int  centre;
    int  first;

    setup_loops();
    setup_servo();
    activate_bank(1, phase_k, burst_k);
    servo_channel(60.0, 1'b0);
    for (int k = 0; k < 8; k++) write_window(k, (k < 4) ? 48 * k + 16 : 0, (k < 4) ? MarkTaps : 0);

    // delays from -4 to +4 samples in steps of 1/16
    first = env.model.servo.results.size();
    for (int step = -64; step <= 64; step += 4) begin
      longint rise = add_wedge(26, 4);
      for (int k = 0; k < 4; k++) begin
        real delay = real'(step + k) / 16.0;
        delays.push_back(delay);
        place_mark(rise, 48 * k + 16, delay);
      end
      env.wait_quiet(4);
    end
    finish_servo();

    foreach (delays[i]) begin
      nrc_servo_result_t result = env.model.servo.results[first+i];
      estimates.push_back(estimate_of(result.value));
    end

    // Widest interval around zero where the estimate is within 0.1 sample
    // of the delay, beyond half a step of VALUE.
    tolerance = 0.1 + 0.5 / value_gain();
    centre = 64;
    for (int i = centre; i < delays.size(); i++) begin
      if (estimates[i] - delays[i] > tolerance || delays[i] - estimates[i] > tolerance) break;
      high = delays[i];
    end
    for (int i = centre; i >= 0; i--) begin
      if (estimates[i] - delays[i] > tolerance || delays[i] - estimates[i] > tolerance) break;
      low = delays[i];
    end
    // interval around zero where the estimate never falls as the delay grows
    rising_high = 0.0;
    rising_low  = 0.0;
    for (int i = centre + 1; i < delays.size() && estimates[i] >= estimates[i-1]; i++)
      rising_high = delays[i];
    for (int i = centre - 1; i >= 0 && estimates[i] <= estimates[i+1]; i--) rising_low = delays[i];

    for (int i = 0; i < delays.size(); i += 8)
      $display("servo linearity: delay %6.3f estimate %6.3f", delays[i], estimates[i]);
    $display("servo linearity: monotonic from %.3f to %.3f sample", rising_low, rising_high);
    $display("servo linearity: within %.3f sample from %.3f to %.3f sample", tolerance, low, high);
    if (high < 0.5 || low > -0.5)
      fail_test($sformatf("linear range %.3f to %.3f is under half a sample", low, high));
  endtask

endclass

// =============================================================================
// Swap requests racing the servo-gate rise, bank writes while pending
// =============================================================================
class nrc_test_bank_swap_race extends nrc_servo_test;

  static function int unsigned mark_start(int k);
    return (k == 0) ? 0 : 32 * k + 8;
  endfunction

  // Results of the last wedge from the stream, in window order
  function void wedge_beats(int first, output logic [31:0] got[$]);
    got = {};
    for (int i = first; i < beats.size(); i++) got.push_back(beats[i]);
  endfunction

  // Marks of the last wedge under one bank, from the model's samples
  function void mark_values(nrc_servo_bank_t bank, output int unsigned values[4]);
    for (int k = 0; k < 4; k++) begin
      nrc_servo_window_t window = env.model.servo.windows[k];
      values[k] =
          nrc_ref_servo::mark_value(env.model.servo.samples, window.start, window.length, bank);
    end
  endfunction

  // Bank writes with a swap pending fail and leave the shadow bank alone.
  task pending_writes();
    bit                 err;
    logic        [31:0] data;
    int unsigned        addrs[4] = '{AddrSvWeight, AddrSvTemplate + 12, AddrSvPhaseK, AddrSvPeriod};
    request_swap();
    check_servo_register(AddrSvCtrl, "SV_CTRL with a swap pending");
    foreach (addrs[i]) begin
      logic [31:0] previous = env.model.reg_read(addrs[i]);
      env.apb.write(12'(addrs[i]), 32'h0000_0155, err);
      if (!err)
        fail_test($sformatf("bank write to 0x%03x with a swap pending completed", addrs[i]));
      env.reg_check(addrs[i], previous, "bank register after a refused write");
    end
    servo_write(AddrSvMark, 32'h0001_0000);
    env.apb.write(12'(AddrSvDrops), 32'h1, err);
    if (!err) fail_test("write to SV_DROPS completed");
  endtask

  virtual task body();
    int swapped = 0;
    int kept = 0;

    setup_loops();
    setup_servo();
    check_servo_map();
    compare_on = 1'b0;
    servo_channel(40.0, 1'b1);

    // The banks hold opposite weights, so that a mark tells them apart.
    activate_bank(1, phase_k, burst_k);
    write_bank(-1, phase_k, burst_k);
    pending_writes();
    // The first mark ends in the rise word, ahead of the edge that swaps.
    for (int k = 0; k < 8; k++) write_window(k, mark_start(k), (k < 4) ? MarkTaps : 0);
    write_window(0, 0, 8);
    void'(add_wedge(4));
    env.wait_quiet(20);
    check_servo_register(AddrSvCtrl, "SV_CTRL after the pending swap");
    servo_write(AddrSvWeight, 32'(weights[0]) & 32'h3FF);

    // The write starts from 12 words before to 6 words after the rise, twice
    // at each offset with a random delay inside the word, because pclk_i
    // moves the edge where the write lands in steps of about three words.
    for (int pass = 0; pass < 38; pass++) begin
      int                 offset = pass / 2 - 12;
      longint             rise;
      longint             write_start;
      longint             write_end;
      int                 first = beats.size();
      int unsigned        old_values                             [4];
      int unsigned        new_values                             [4];
      logic        [31:0] got                                    [$];
      bit                 took_new;
      bit                 took_old;
      int                 active_before = env.model.servo.active;
      bit                 err;
      logic        [31:0] control;

      rise = add_wedge(18, 24);
      for (int k = 0; k < 4; k++)
      place_mark(rise, mark_start(k), 0.4 * (2.0 * nrc_random::uniform() - 1.0));

      while (env.word < rise + offset - 1) env.wait_words(1);
      #($urandom_range(0, 2400) * 1ps);
      write_start = env.word;
      env.apb.write(12'(AddrSvCtrl), ctrl_value(1'b1), err);
      write_end = env.word;
      if (err) fail_test("swap request returned PSLVERR");
      env.wait_quiet(30);

      mark_values(env.model.servo.banks[active_before], old_values);
      mark_values(env.model.servo.banks[1-active_before], new_values);
      wedge_beats(first, got);
      if (got.size() != 4) fail_test($sformatf("offset %0d: %0d results", offset, got.size()));
      took_new = 1'b1;
      took_old = 1'b1;
      foreach (got[i]) begin
        if (got[i][15:0] != 16'(new_values[i]) || got[i][17:16] != 2'(i)) took_new = 1'b0;
        if (got[i][15:0] != 16'(old_values[i]) || got[i][17:16] != 2'(i)) took_old = 1'b0;
      end
      if (took_new == took_old)
        fail_test($sformatf(
                  "offset %0d: results match %s bank (%s ...)",
                  offset,
                  took_new ? "either" : "neither",
                  describe(
                      got[0]
                  )
                  ));

      // The write lands at an edge from write_start to write_end - 1. A wedge
      // that kept the old bank leaves the request pending for the next one.
      $display("bank swap: write from w_r %0d to w_r %0d, %s bank", write_start - rise,
               write_end - rise, took_new ? "new" : "old");
      if (took_new) begin
        if (write_start > rise + 1)
          fail_test($sformatf("offset %0d: a request started after edge w_r + 1 swapped", offset));
        env.model.servo.active = 1 - active_before;
        env.model.servo.swap_pending = 0;
        swapped++;
      end else begin
        if (write_end <= rise + 2)
          fail_test($sformatf("offset %0d: a request pending at edge w_r + 1 did not swap", offset
                    ));
        env.model.servo.swap_pending = 1;
        kept++;
      end
      env.reg_read(AddrSvCtrl, control);
      if (control !== env.model.servo.reg_read(AddrSvCtrl))
        fail_test($sformatf(
                  "offset %0d: SV_CTRL 0x%08x, expected 0x%08x",
                  offset,
                  control,
                  env.model.servo.reg_read(
                      AddrSvCtrl
                  )
                  ));

      // leave no request pending for the next offset
      if (env.model.servo.swap_pending) begin
        void'(add_wedge(4));
        env.wait_quiet(30);
        check_servo_register(AddrSvCtrl, "SV_CTRL after the pending request was taken");
      end
    end
    $display("bank swap: %0d requests taken by their wedge, %0d by the next", swapped, kept);
    if (swapped == 0 || kept == 0) fail_test("the sweep did not cross the latching edge");
  endtask

endclass

// =============================================================================
// Servo TREADY held low at the top level
// =============================================================================
class nrc_test_servo_fifo_full extends nrc_servo_test;

  virtual task body();
    longint rise;
    int     first;
    setup_loops();
    setup_servo();
    activate_bank(1, phase_k, burst_k);
    servo_channel(30.0, 1'b1);
    allow_drops   = 1'b1;
    check_latency = 1'b0;

    // eight results with TREADY low: four held, four dropped
    for (int k = 0; k < 8; k++) write_window(k, 24 * k + 8, (k < 4) ? MarkTaps : 16);
    ready_low = 1'b1;
    rise = add_wedge(28);
    for (int k = 0; k < 4; k++) place_mark(rise, 24 * k + 8, 0.2);
    for (int k = 4; k < 8; k++) place_burst(rise, 24 * k + 8, 16, 1.0);
    env.wait_quiet(40);
    if (beats.size() != 0) fail_test($sformatf("%0d beats taken with TREADY low", beats.size()));
    if (!env.vif.servo_tvalid) fail_test("servo_tvalid_o low with results queued");
    env.model.servo.note_drops(4);
    check_servo_register(AddrSvDrops, "SV_DROPS after the drops");
    check_servo_register(AddrSvCtrl, "SV_CTRL after the drops");

    // four leave, the next wedge starts with DROPPED
    ready_low = 1'b0;
    env.wait_words(20);
    if (beats.size() != 4) fail_test($sformatf("%0d results left a full FIFO", beats.size()));
    servo_write(AddrSvCtrl, 32'h9);
    check_servo_register(AddrSvCtrl, "SV_CTRL after DROP was cleared");
    for (int k = 1; k < 8; k++) write_window(k, 0, 0);
    first = beats.size();
    rise  = add_wedge(6);
    place_mark(rise, 8, -0.1);
    env.wait_quiet(40);
    if (beats.size() != first + 1 || !beats[first][19])
      fail_test("the first result after the drops is missing or lacks DROPPED");
    finish_servo(4);
    check_servo_register(AddrSvDrops, "SV_DROPS at the end");
  endtask

endclass

// =============================================================================
// Each reset alone while servo results wait, and gates on the first word
// =============================================================================
class nrc_test_rst_servo_traffic extends nrc_servo_test;

  localparam int HeldResults = 4;
  localparam int WedgeWords = 64;
  localparam int GateWords = 120;

  time pclk_period;
  int  first_rise   = 1;

  // Four marks with TREADY low, so that every result waits in the FIFO
  task held_wedge(string what, output longint rise);
    int first = env.model.servo.results.size();
    servo_channel(40.0, 1'b1);
    for (int k = 0; k < 8; k++) write_window(k, 24 * k + 8, (k < HeldResults) ? MarkTaps : 0);
    ready_low = 1'b1;
    rise = add_wedge(WedgeWords);
    for (int k = 0; k < HeldResults; k++) place_mark(rise, 24 * k + 8, random_offset(0.4));
    while (env.model.servo.results.size() < first + HeldResults) env.wait_words(1);
    env.wait_words(LatencyBound + 4);
    if (!env.vif.servo_tvalid) fail_test($sformatf("%s: no servo result waits", what));
  endtask

  // Every register the test uses, written again after a core reset
  task program_all();
    program_datapath();
    program_loops();
    select_loop_zone(0);
    activate_bank(1, phase_k, burst_k);
  endtask

  task good_data_sector(string what);
    nrc_sector_plan plan;
    nrc_load_t      load;
    data_channel();
    plan = loop_plan(ExpectGood, random_offset(0.004), random_offset(8.0));
    plan.writer = new_writer(sector_bits);
    run_sector(plan, what, load);
  endtask

  // ===========================================================================
  // APB reset alone
  // ===========================================================================
  // The servo stream drains while preset_ni is low, and the access in the
  // first pclk_i cycle after it reads SV_DROPS.
  task apb_reset_in_wedge();
    longint        rise;
    logic   [31:0] data;
    bit            err;
    int            matched_before = matched;

    held_wedge("APB reset", rise);
    @(negedge env.vif.pclk);
    env.vif.preset_n = 1'b0;
    repeat (2) @(negedge env.vif.pclk);
    ready_low = 1'b0;
    repeat (6) @(negedge env.vif.pclk);
    if (matched - matched_before != HeldResults)
      fail_test($sformatf(
                "APB reset: %0d of %0d servo results left while preset_ni was low",
                matched - matched_before,
                HeldResults
                ));
    #(pclk_period / 4);
    env.vif.preset_n = 1'b1;
    @(negedge env.vif.pclk);
    env.apb.transfer(1'b0, 12'(AddrSvDrops), '0, 4'h0, data, err, 1'b1);
    if (err) fail_test("APB reset: the read in the first pclk_i cycle after it failed");
    if (data !== env.model.reg_read(AddrSvDrops))
      fail_test($sformatf("APB reset: SV_DROPS reads 0x%08x", data));
    finish_servo();
    $display("APB reset: %0d held servo results delivered while preset_ni was low", HeldResults);
  endtask

  // ===========================================================================
  // Core reset alone
  // ===========================================================================
  // rst_ni falls while servo results wait in the FIFO and the wedge is
  // still open. The held results are lost with the FIFO. The new run starts
  // with a gate edge on its first words and TREADY of the data stream
  // toggling from the first cycle. The registers are at their reset values,
  // so the model of the new run decides how the attempt ends.
  task core_reset_in_wedge(bit servo_first);
    nrc_sector_plan plan;
    longint rise;
    string what = servo_first ? "servo gate on word 0" : $sformatf(
        "read gate on word %0d", first_rise
    );
    bit watched = 1'b0;

    held_wedge({"core reset, ", what}, rise);
    if (env.word >= rise + WedgeWords) fail_test({"core reset, ", what, ": the wedge has ended"});
    #($urandom_range(100, 2400) * 1ps);
    compare_on = 1'b0;
    env.core_reset_assert();
    fork
      begin
        watch_core_reset({"core reset, ", what});
        watched = 1'b1;
      end
    join_none
    env.wait_words(6);

    plans.delete();
    packets_checked = 0;
    env.scoreboard.packets.delete();
    env.axis.set_mode(ReadyRandom, 50);
    env.core_reset_release();
    beats.delete();
    beat_words.delete();
    matched    = 0;
    skipped    = 0;
    ready_low  = 1'b0;
    compare_on = 1'b1;
    medium_free = 0;

    // words from word 0 on, over a quiet medium
    plan = new_plan(ExpectAny);
    if (servo_first) begin
      env.source.add(8, 1'b0, 1'b0, 1'b1);
      env.source.add(4, 1'b0);
      plan.gate_rise = 12;
    end else begin
      env.source.add(first_rise, 1'b0);
      plan.gate_rise = first_rise;
    end
    plan.gate_end = plan.gate_rise + GateWords;
    env.source.add(GateWords, 1'b0, 1'b1);
    if (!servo_first) env.source.add(8, 1'b0, 1'b0, 1'b1);
    env.source.add(16, 1'b0);
    plans.push_back(plan);
    finish_plans(1'b0);
    if (!watched) fail_test({"core reset, ", what, ": outputs not watched to the end"});
    env.axis.set_mode(ReadyHigh);
    env.wait_apb_ready();
    check_packet_counters();
    check_all_registers({"after the core reset, ", what});

    // a wedge and a sector after the reset, each against the new model
    program_all();
    held_wedge({"after the core reset, ", what}, rise);
    ready_low = 1'b0;
    finish_servo();
    good_data_sector({"after the core reset, ", what});
    $display("core reset, %s: the FIFO was emptied, the first wedge after the reset is %0d", what,
             env.model.servo.results[0].wedge);
  endtask

  virtual task body();
    @(posedge env.vif.pclk);
    pclk_period = $time;
    @(posedge env.vif.pclk);
    pclk_period = $time - pclk_period;

    void'($value$plusargs("first_rise=%d", first_rise));
    check_latency = 1'b0;
    setup_loops();
    setup_servo();
    program_all();
    good_data_sector("before the resets");
    apb_reset_in_wedge();
    core_reset_in_wedge(1'b1);
    core_reset_in_wedge(1'b0);
  endtask

endclass

// =============================================================================
// Selection
// =============================================================================
function automatic nrc_test_base create_servo_test(string name);
  nrc_test_servo_wedge       servo_wedge;
  nrc_test_servo_spread      servo_spread;
  nrc_test_servo_linearity   servo_linearity;
  nrc_test_bank_swap_race    bank_swap_race;
  nrc_test_servo_fifo_full   servo_fifo_full;
  nrc_test_rst_servo_traffic rst_servo_traffic;
  case (name)
    "servo_wedge": begin
      servo_wedge = new();
      return servo_wedge;
    end
    "servo_spread": begin
      servo_spread = new();
      return servo_spread;
    end
    "servo_linearity": begin
      servo_linearity = new();
      return servo_linearity;
    end
    "bank_swap_race": begin
      bank_swap_race = new();
      return bank_swap_race;
    end
    "servo_fifo_full": begin
      servo_fifo_full = new();
      return servo_fifo_full;
    end
    "rst_servo_traffic": begin
      rst_servo_traffic = new();
      return rst_servo_traffic;
    end
    default: return null;
  endcase
endfunction
