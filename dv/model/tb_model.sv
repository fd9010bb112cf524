// =============================================================================
// tb_model.sv : self-test of the reference model
// =============================================================================

module tb_model;
  import nrc_model_pkg::*;

  // ===========================================================================
  // Limits
  // ===========================================================================
  localparam int WatchdogWords = 200_000;
  localparam int MaxBits = 262_144;
  localparam int MaxReports = 100;

  // PR4 with unit taps, from 4096 Ht = (8192, 0) and 256 He = (0, 8192)
  localparam int Pr4Required = 'hA000;
  localparam int GuardBits = 11;

  // ===========================================================================
  // Result bookkeeping
  // ===========================================================================
  string test_name = "selftest";
  int    seed = 1;
  int    checks = 0;
  int    errors = 0;
  string first_error = "";

  function automatic void check(bit ok, string message);
    checks++;
    if (ok) return;
    if (errors < MaxReports) $display("[tb_model] mismatch: %s", message);
    if (errors == 0) first_error = message;
    errors++;
  endfunction

  // ===========================================================================
  // Target arithmetic, NRZ before bit 0 is zero
  // ===========================================================================
  bit nrz[];

  function automatic int level_a(longint j);
    if (j < 0) return -1;
    return nrz[j] ? 1 : -1;
  endfunction

  function automatic int q_of(longint j, int f[4]);
    return f[0] * level_a(j) + f[1] * level_a(j - 1) + f[2] * level_a(j - 2) +
        f[3] * level_a(j - 3);
  endfunction

  function automatic bit nrz_at(longint j);
    return (j < 0) ? 1'b0 : nrz[j];
  endfunction

  function automatic bit postcode(longint j, int mode);
    case (mode)
      1: return nrz_at(j) ^ nrz_at(j - 1);
      2: return nrz_at(j) ^ nrz_at(j - 2);
      default: return nrz_at(j);
    endcase
  endfunction

  // writes data through the precoder from bit j on, state from the NRZ before
  function automatic void precode(longint j, bit data, int mode);
    case (mode)
      1: nrz[j] = data ^ nrz_at(j - 1);
      2: nrz[j] = data ^ nrz_at(j - 2);
      default: nrz[j] = data;
    endcase
  endfunction

  // ===========================================================================
  // Coefficient table
  // ===========================================================================
  // Specification table by tap, phases 0 to 16. Phases 17 to 31 follow from
  // row 32 - phi being row phi reversed.
  localparam int SpecTaps[8][17] = '{
      '{3, 2, 1, 1, 1, 0, 0, -1, -1, -1, -2, -2, -2, -2, -3, -3, -3},
      '{-5, -3, 0, 1, 2, 4, 6, 7, 8, 9, 11, 11, 12, 13, 13, 14, 14},
      '{12, 6, -1, -5, -10, -15, -19, -22, -25, -28, -31, -32, -34, -35, -36, -36, -36},
      '{235, 234, 234, 231, 228, 225, 221, 216, 211, 205, 200, 192, 186, 178, 170, 161, 153},
      '{12, 19, 26, 35, 43, 52, 61, 70, 79, 89, 97, 107, 116, 126, 135, 145, 153},
      '{-4, -6, -8, -12, -14, -17, -20, -22, -24, -27, -28, -30, -32, -34, -34, -36, -36},
      '{2, 3, 3, 5, 6, 7, 8, 9, 9, 11, 11, 12, 12, 13, 13, 14, 14},
      '{1, 1, 1, 0, 0, 0, -1, -1, -1, -2, -2, -2, -2, -3, -2, -3, -3}
  };

  function automatic int spec_coef(int phi, int t);
    if (phi > 16) return SpecTaps[1-t+3][32-phi];
    return SpecTaps[t+3][phi];
  endfunction

  task automatic check_coefficients();
    for (int phi = 0; phi < 32; phi++) begin
      int sum = 0;
      for (int t = -3; t <= 4; t++) begin
        int c = nrc_ref_coef::c(phi, t);
        sum += c;
        check(c == spec_coef(phi, t), $sformatf(
              "phase %0d tap %0d is %0d, the specification gives %0d", phi, t, c, spec_coef(phi, t)
              ));
        check(c >= -512 && c <= 511, $sformatf("coefficient %0d,%0d out of range", phi, t));
      end
      check(sum == 256, $sformatf("phase %0d sums to %0d", phi, sum));
    end
  endtask

  // ===========================================================================
  // Interpolator
  // ===========================================================================
  task automatic check_interpolator();
    int window[24];

    // constant input passes unchanged at every position
    for (int value = -32; value < 32; value += 9) begin
      foreach (window[i]) window[i] = value;
      for (int m = 0; m < 8; m++) begin
        for (int phi = 0; phi < 32; phi++) begin
          check(nrc_ref_interp::y(window, m, phi, 0) == 4 * value, $sformatf(
                "constant %0d at %0d/%0d", value, m, phi));
          check(nrc_ref_interp::y(window, m, phi, value * 1024) == 0, $sformatf(
                "DC-free constant %0d at %0d/%0d", value, m, phi));
        end
      end
    end

    // ramp lands on the bit position within one output LSB
    foreach (window[i]) window[i] = i - 12;
    for (int m = 0; m < 8; m++) begin
      for (int phi = 0; phi < 32; phi++) begin
        int  y = nrc_ref_interp::y(window, m, phi, 0);
        real ideal = 4.0 * (m - 4) + real'(phi) / 8.0;
        check(abs_real(real'(y) - ideal) <= 1.0, $sformatf(
              "ramp at %0d/%0d gives %0d, ideal %.3f", m, phi, y, ideal));
      end
    end

    // worked by hand: taps of phases 16 and 0 on samples 1, -2, 3, 10, 12, 4, -1, 0
    begin
      int samples[8] = '{1, -2, 3, 10, 12, 4, -1, 0};
      foreach (window[i]) window[i] = 0;
      foreach (samples[i]) window[8+i] = samples[i];
    end
    check(nrc_ref_interp::y(window, 3, 16, 0) == 48, "phase 16: acc 3069 gives 48");
    check(nrc_ref_interp::y(window, 3, 16, 1000) == 44, "phase 16, dc 1000: acc 2819 gives 44");
    check(nrc_ref_interp::y(window, 3, 0, 0) == 39, "phase 0: acc 2525 gives 39");

    // DC term rounding, acc = -(dc >>> 2) with zero input
    foreach (window[i]) window[i] = 0;
    check(nrc_ref_interp::y(window, 3, 5, -124) == 0, "round of 31/64");
    check(nrc_ref_interp::y(window, 3, 5, -128) == 1, "round of 32/64");
    check(nrc_ref_interp::y(window, 3, 5, -125) == 1, "floor shift of dc -125");
    check(nrc_ref_interp::y(window, 3, 5, 128) == 0, "round of -32/64");
    check(nrc_ref_interp::y(window, 3, 5, 129) == 0, "round of -32/64 from dc 129");
    check(nrc_ref_interp::y(window, 3, 5, 132) == -1, "round of -33/64");
    check(nrc_ref_interp::y(window, 3, 5, -32768) == 127, "largest DC term saturates");
    check(nrc_ref_interp::y(window, 3, 5, 32767) == -128, "smallest DC term saturates");

    // a full-scale pattern on the tap signs saturates to 8 bits
    for (int phi = 0; phi < 32; phi += 16) begin
      for (int t = -3; t <= 4; t++) window[11+t] = (nrc_ref_coef::c(phi, t) >= 0) ? 31 : -32;
      check(nrc_ref_interp::y(window, 3, phi, 0) == 127, $sformatf(
            "phase %0d positive saturation", phi));
      for (int t = -3; t <= 4; t++) window[11+t] = (nrc_ref_coef::c(phi, t) >= 0) ? -32 : 31;
      check(nrc_ref_interp::y(window, 3, phi, 0) == -128, $sformatf(
            "phase %0d negative saturation", phi));
    end
  endtask

  // ===========================================================================
  // Equalizer
  // ===========================================================================
  task automatic check_equalizer();
    nrc_ref_eq eq = new();
    int        g          [10];
    int        z;

    // reset taps delay by three bits at unit gain
    for (int j = 0; j < 20; j++) begin
      z = eq.push(4 * (j - 10));
      check(z == ((j < 3) ? 0 : j - 13), $sformatf("reset taps, bit %0d gives %0d", j, z));
    end

    // rounding at half an LSB
    g  = '{16, 15, -16, -17, 0, 0, 0, 0, 0, 0};
    eq = new();
    eq.set_taps(g);
    check(eq.push(4) == 1, "16 x 4 rounds up");
    check(eq.push(0) == 0, "15 x 4 rounds down");
    check(eq.push(0) == 0, "-16 x 4 rounds up to zero");
    check(eq.push(0) == -1, "-17 x 4 rounds down");

    // saturation both ways
    g  = '{511, 511, 0, 0, 0, 0, 0, 0, 0, 0};
    eq = new();
    eq.set_taps(g);
    check(eq.push(127) == 63, "positive saturation");
    check(eq.push(-128) == -4, "nearly cancelling taps, -511 rounds to -4");
    check(eq.push(-128) == -64, "negative saturation");
  endtask

  // ===========================================================================
  // Equalizer adaptation
  // ===========================================================================
  task automatic check_adaptation();
    nrc_ref_adapt adapt = new();
    int           history       [10] = '{16, -16, 0, 0, 0, 0, 0, 0, 0, 0};

    // sums over one word, landing nine edges after its slot
    adapt.add_bit(5, history);
    history[1] = 16;
    adapt.add_bit(-3, history);
    check(adapt.sums[0] == 0 && adapt.sums[1] == -2, "sign sums of two bits");
    adapt.close_word(10, 1'b1, 3, 4);
    adapt.advance_to(18);
    check(adapt.live[1] == 0, "update landed before its edge");
    adapt.advance_to(19);
    check(adapt.live[1] == 32 && adapt.tap(1) == 0, "update of -2 << 4 on edge 19");
    check(adapt.live[3] == 32 << 10, "unit tap moved");

    // held pair, and a write that wins on the edge of an update
    adapt.sums = '{3, 3, 1, 0, 1, 0, 0, 0, 0, 0};
    adapt.close_word(20, 1'b1, 0, 10);
    adapt.write_at(29, 2, 7);
    adapt.advance_to(29);
    check(adapt.live[0] == 0 && adapt.live[1] == 32, "held taps 0 and 1 moved");
    check(adapt.live[2] == 7 << 10 && adapt.updates_lost == 1, "write lost to an update");
    check(adapt.live[4] == -1024 && adapt.tap(4) == -1, "tap 4 update on the write edge");

    // disabled words leave no update
    adapt.sums = '{0, 0, 0, 0, 0, 8, 0, 0, 0, 0};
    adapt.close_word(30, 1'b0, 3, 4);
    adapt.advance_to(40);
    check(adapt.live[5] == 0, "update from a word outside Track");

    // saturation of the 20-bit tap
    repeat (3) begin
      adapt.sums = '{0, 0, 0, 0, 0, -8, 0, 0, 0, 0};
      adapt.close_word(adapt.applied_edge, 1'b1, 3, 15);
    end
    adapt.advance_all();
    check(adapt.live[5] == (1 << 19) - 1 && adapt.tap(5) == 511, "tap saturation");
  endtask

  // ===========================================================================
  // Detector on noiseless streams
  // ===========================================================================
  task automatic run_detector(string label, int f[4], int unit, int mode, bit data[$]);
    nrc_ref_det det = new();
    int         count = data.size();
    int         total = count + 96;
    int         bad = 0;
    int         got = 0;
    int         state_errors = 0;

    det.set_target(f, unit);
    det.set_postcoder(mode);
    nrz = new[total];
    for (int j = 0; j < total; j++) begin
      precode(j, (j < count) ? data[j] : 1'($urandom_range(1)), mode);
    end
    for (int j = 0; j < total; j++) det.push(unit * q_of(j, f));

    forever begin
      bit d;
      int z;
      if (!det.pop(d, z)) break;
      if (got < count) begin
        if (d != data[got] || z != unit * q_of(got, f)) bad++;
      end
      got++;
    end
    check(got >= count, $sformatf("%s: %0d of %0d bits decided", label, got, count));
    check(bad == 0, $sformatf("%s: %0d wrong bits", label, bad));

    for (int k = 0; 32 * k + 31 < got; k++) begin
      int unsigned expected = {nrz[32*k+29], nrz[32*k+30], nrz[32*k+31]};
      if (det.decided_end_state(k) != expected) state_errors++;
    end
    check(state_errors == 0, $sformatf("%s: %0d wrong end states", label, state_errors));
  endtask

  task automatic check_detector();
    int pr4 [4] = '{1, 0, -1, 0};
    int epr4[4] = '{1, 1, -1, -1};
    bit data[$];

    // random data, every postcoder mode
    for (int mode = 0; mode < 4; mode++) begin
      data.delete();
      repeat (2000) data.push_back(1'($urandom_range(1)));
      run_detector($sformatf("PR4 mode %0d", mode), pr4, 15, mode, data);
      run_detector($sformatf("EPR4 mode %0d", mode), epr4, 7, mode, data);
    end

    // 300 zero data bits after 1+D^2, with each interleave state before the run
    for (int state = 0; state < 4; state++) begin
      data.delete();
      repeat (198) data.push_back(1'($urandom_range(1)));
      nrz = new[200];
      for (int j = 0; j < 198; j++) precode(j, data[j], 2);
      data.push_back(state[1] ^ nrz[196]);
      data.push_back(state[0] ^ nrz[197]);
      repeat (300) data.push_back(1'b0);
      repeat (200) data.push_back(1'($urandom_range(1)));
      run_detector($sformatf("PR4 zero run state %0d", state), pr4, 15, 2, data);
    end

    // the same run placed at bit 0 and across several block phases
    for (int lead = 0; lead < 64; lead += 13) begin
      data.delete();
      repeat (lead) data.push_back(1'($urandom_range(1)));
      repeat (300) data.push_back(1'b0);
      repeat (100) data.push_back(1'($urandom_range(1)));
      run_detector($sformatf("PR4 zero run after %0d bits", lead), pr4, 15, 2, data);
    end

    // EPR4 runs of constant and alternating NRZ
    data.delete();
    repeat (150) data.push_back(1'($urandom_range(1)));
    repeat (300) data.push_back(1'b0);
    repeat (150) data.push_back(1'($urandom_range(1)));
    run_detector("EPR4 constant run", epr4, 7, 1, data);
    data.delete();
    repeat (150) data.push_back(1'($urandom_range(1)));
    for (int j = 0; j < 300; j++) data.push_back(j[0]);
    repeat (150) data.push_back(1'($urandom_range(1)));
    run_detector("EPR4 alternating run", epr4, 7, 0, data);
  endtask

  // ===========================================================================
  // Detector against a traceback implementation on noisy streams
  // ===========================================================================
  function automatic longint cost(int z, int history, int f[4], int unit);
    int q = 0;
    for (int i = 0; i < 4; i++) q += history[i] ? f[i] : -f[i];
    return longint'(unit * q * q) - 2 * longint'(z) * q;
  endfunction

  // one window, decisions stored per step and traced back from every state
  function automatic void traceback_engine(
      int z[48], int f[4], int unit, output longint final_metric[8], output bit survivor[8][48]);
    longint metric[ 8];
    longint next  [ 8];
    bit     valid [ 8];
    int     from  [24] [8];

    foreach (metric[s]) metric[s] = 0;
    for (int n = 0; n < 24; n++) begin
      foreach (valid[t]) valid[t] = 0;
      for (int s = 0; s < 8; s++) begin
        for (int pair = 0; pair < 4; pair++) begin
          int t = ((s & 1) << 2) | pair;
          longint first_cost = cost(z[2*n], ((s << 1) | (pair >> 1)) & 15, f, unit);
          longint second_cost = cost(z[2*n+1], ((s << 2) | pair) & 15, f, unit);
          longint m = metric[s] + first_cost + second_cost;
          if (!valid[t] || m < next[t]) begin
            valid[t] = 1;
            next[t] = m;
            from[n][t] = s;
          end
        end
      end
      metric = next;
    end

    final_metric = metric;
    for (int t = 0; t < 8; t++) begin
      int state = t;
      for (int n = 23; n >= 0; n--) begin
        survivor[t][2*n] = state[1];
        survivor[t][2*n+1] = state[0];
        state = from[n][state];
      end
    end
  endfunction

  task automatic compare_noisy(string label, int f[4], int unit, int mode, int spread, int blocks,
                               int quiet_from = 0, int quiet_to = 0);
    nrc_ref_det det = new();
    int         z                [];
    longint     metric           [8 ];
    longint     previous_metric  [8 ];
    bit         survivor         [8 ] [48];
    bit         previous_survivor[8 ] [48];
    int         end_state = 0;
    bit         decided          [$ ];
    int         wrong = 0;
    int         wrong_states = 0;
    int         got = 0;

    z   = new[32 * blocks];
    nrz = new[32 * blocks];
    foreach (z[j]) begin
      int value;
      nrz[j] = 1'($urandom_range(1));
      value  = unit * q_of(j, f) + $urandom_range(2 * spread) - spread;
      z[j]   = (value > 63) ? 63 : (value < -64) ? -64 : value;
      if (j >= quiet_from && j < quiet_to) z[j] = 0;
    end
    det.set_target(f, unit);
    det.set_postcoder(mode);
    foreach (z[j]) det.push(z[j]);

    for (int k = 0; k < blocks; k++) begin
      int window[48];
      for (int i = 0; i < 48; i++) begin
        int j = 32 * k - 16 + i;
        window[i] = (j < 0) ? 0 : z[j];
      end
      traceback_engine(window, f, unit, metric, survivor);

      if (k > 0) begin
        longint minimum = metric[0];
        longint lowest = 0;
        bit     named               [8];
        bit     found = 0;
        int     chosen = -1;
        foreach (metric[s]) if (metric[s] < minimum) minimum = metric[s];
        foreach (named[e]) named[e] = 0;
        foreach (metric[s]) begin
          if (metric[s] == minimum) named[{survivor[s][13], survivor[s][14], survivor[s][15]}] = 1;
        end
        foreach (named[e]) begin
          if (named[e] && (!found || previous_metric[e] < lowest)) begin
            found  = 1;
            lowest = previous_metric[e];
          end
        end
        for (int e = 0; e < 8 && chosen < 0; e++) begin
          if (named[e] && previous_metric[e] == lowest
              && {previous_survivor[e][13], previous_survivor[e][14], previous_survivor[e][15]}
                 == end_state)
            chosen = e;
        end
        for (int e = 0; e < 8 && chosen < 0; e++) begin
          if (named[e] && previous_metric[e] == lowest) chosen = e;
        end
        if (det.decided_end_state(k - 1) != chosen) wrong_states++;
        end_state = chosen;
        for (int i = 16; i < 48; i++) decided.push_back(previous_survivor[chosen][i]);
      end
      previous_metric   = metric;
      previous_survivor = survivor;
    end

    forever begin
      bit d;
      int sample;
      bit expected;
      if (!det.pop(d, sample)) break;
      case (mode)
        1: expected = decided[got] ^ ((got < 1) ? 1'b0 : decided[got-1]);
        2: expected = decided[got] ^ ((got < 2) ? 1'b0 : decided[got-2]);
        default: expected = decided[got];
      endcase
      if (d != expected || sample != z[got]) wrong++;
      got++;
    end
    check(got == decided.size(), $sformatf("%s: %0d bits, expected %0d", label, got, decided.size()
          ));
    check(wrong == 0, $sformatf("%s: %0d bits differ", label, wrong));
    check(wrong_states == 0, $sformatf("%s: %0d end states differ", label, wrong_states));
  endtask

  task automatic check_detector_noisy();
    int pr4[4] = '{1, 0, -1, 0};
    int epr4[4] = '{1, 1, -1, -1};
    int odd[4] = '{2, 1, -3, 0};
    int duobinary[4] = '{1, 1, 0, 0};
    int spreads[4] = '{3, 8, 15, 30};

    for (int i = 0; i < 4; i++) begin
      compare_noisy($sformatf("PR4 noise %0d", spreads[i]), pr4, 15, i % 3, spreads[i], 60);
      compare_noisy($sformatf("EPR4 noise %0d", spreads[i]), epr4, 7, i % 3, spreads[i], 60);
      compare_noisy($sformatf("odd target noise %0d", spreads[i]), odd, 5, 2, spreads[i], 60);
    end

    // zero samples that no path of state 0 fits, so the lowest end state decides
    compare_noisy("duobinary quiet start", duobinary, 15, 0, 3, 20, 0, 150);
    compare_noisy("duobinary quiet middle", duobinary, 15, 1, 3, 20, 200, 400);
    compare_noisy("odd target quiet start", odd, 5, 2, 3, 20, 0, 150);

    // samples on the decision midpoints tie often
    for (int unit = 1; unit <= 4; unit++) begin
      compare_noisy($sformatf("PR4 U %0d small samples", unit), pr4, unit, 2, 1, 60);
      compare_noisy($sformatf("EPR4 U %0d small samples", unit), epr4, unit, 1, 1, 60);
    end
  endtask

  // ===========================================================================
  // NCO
  // ===========================================================================
  task automatic check_nco();
    nrc_model    model = new();
    int          counts        [3] = '{6, 5, 5};
    int unsigned phases        [3] = '{'h40_0000, 'h20_0000, 'h00_0000};
    int          index         [6] = '{0, 1, 3, 4, 6, 7};
    int          phase         [6] = '{0, 16, 0, 16, 0, 16};
    longint      previous;

    // from reset: 2.0 samples per bit at phase zero
    check(model.nco_step() == 'h80_0000, "reset step");
    model.step('0, 0, 0);
    check(model.bit_count() == 4 && model.nco_phase() == 0, "first word at reset step");

    // 1.5 samples per bit cycles 6, 5, 5. Every start below waits out the
    // three-word hold after its writes and the eight words after the last
    // start.
    model.reg_write('h004, 32'h0000_0412);
    model.reg_write('h140, 32'h0060_0000);
    repeat (3) model.step('0, 0, 0);
    model.step('0, 1, 0);
    check(model.nco_step() == 'h60_0000, "loaded step");
    check(model.last_count == 6, "count of the load word");
    foreach (index[k]) begin
      check(model.last_index[k] == index[k] && model.last_phase[k] == phase[k], $sformatf(
            "position %0d of the load word", k));
    end
    check(model.nco_phase() == phases[0], "phase after the load word");
    for (int w = 1; w < 30; w++) begin
      previous = model.bit_count();
      model.step('0, 1, 0);
      check(model.bit_count() - previous == counts[w%3], $sformatf("count of word %0d", w));
      check(model.nco_phase() == phases[w%3], $sformatf("phase after word %0d", w));
    end

    // preset phase, a quarter bit is 0.375 samples
    model.step('0, 0, 0);
    model.reg_write('h008, 32'h0000_4000);
    repeat (8) model.step('0, 0, 0);
    model.step('0, 1, 0);
    check(model.last_count == 6 && model.last_index[0] == 0 && model.last_phase[0] == 12,
          "quarter-bit preset position");
    check(model.nco_phase() == 'h58_0000, "phase after quarter-bit preset");
    check(model.reg_read('h098) == 32'h18_0000 && model.reg_read('h09C) == 0,
          "LOAD_PHASE and LOAD_MAG after a preset load");

    // clamps, preset scaled by the clamped step
    model.step('0, 0, 0);
    model.reg_write('h140, 32'h0010_0000);
    repeat (8) model.step('0, 0, 0);
    model.step('0, 1, 0);
    check(model.nco_step() == 'h40_0000, "lower clamp");
    check(model.reg_read('h084) == 32'h0040_0000, "NCO_STEP after lower clamp");
    model.step('0, 0, 0);
    model.reg_write('h140, 32'h00FF_FFFF);
    model.reg_write('h008, 32'h0000_8000);
    repeat (8) model.step('0, 0, 0);
    model.step('0, 1, 0);
    check(model.nco_step() == 'h90_0000, "upper clamp");
    check(model.last_index[0] == 1 && model.last_phase[0] == 4, "half-bit preset at 2.25");
    check(model.reg_read('h098) == 32'h48_0000, "LOAD_PHASE of a half-bit preset at 2.25");

    // a loop-mode start sets the base step from the next word on, without a
    // load. The last preset start above had no valid frequency, so it set B
    // to the zone step 0xFFFFFF, and the loop runs at the upper clamp.
    model.step('0, 0, 0);
    model.reg_write('h004, 32'h0000_0402);
    model.reg_write('h140, 32'h0040_0000);
    repeat (8) model.step('0, 0, 0);
    check(model.nco_step() == 'h90_0000 && model.reg_read('h08C) == 0,
          "flywheel at the zone step of the last preset start");
    model.step('0, 1, 0);
    check(model.nco_step() == 'h90_0000 && model.word_state() == StateSearch,
          "loop-mode start word runs at the loop's own step");
    previous = model.nco_phase();
    model.step('0, 1, 0);
    check(model.nco_step() == 'h40_0000, "base step after a loop-mode start");
    check(model.last_index[0] == int'(previous >> 22), "no phase load at a loop-mode start");
    model.step('0, 0, 0);
    check(model.nco_step() == 'h40_0000 && model.word_state() == StateIdle, "flywheel at the base");

    // preset mode loads neither with the servo gate high nor without a low read gate
    model.reg_write('h004, 32'h0000_0412);
    model.reg_write('h140, 32'h0060_0000);
    repeat (8) model.step('0, 0, 0);
    model.step('0, 1, 1);
    check(model.nco_step() == 'h40_0000, "load with servo gate high");
    model.step('0, 1, 0);
    check(model.nco_step() == 'h60_0000 && model.word_state() == StatePreset,
          "load once the servo gate falls");
    model.reg_write('h140, 32'h0080_0000);
    model.step('0, 1, 0);
    check(model.nco_step() == 'h60_0000, "load without a low read gate");
  endtask

  // ===========================================================================
  // DC estimate and the word whose estimate each bit uses
  // ===========================================================================
  task automatic check_dc();
    nrc_model        model = new();
    int              dc = 0;
    int              dc_of_word    [ $];
    logic     [47:0] adc;
    bit              read_gate     [12] = '{0, 1, 1, 1, 1, 1, 1, 1, 1, 0, 1, 1};
    bit              servo_gate    [12] = '{0, 0, 0, 0, 1, 1, 0, 0, 0, 0, 0, 0};
    int              value         [12] = '{0, 8, 8, -20, 31, 31, -32, 5, 5, 7, -1, -1};

    model.trace_enable = 1;
    model.reg_write('h004, 32'h0000_0440);
    model.reg_write('h00C, 3);
    for (int w = 0; w < 12; w++) begin
      int sum = 8 * value[w];
      if (w == 7) model.reg_write('h00C, 0);
      if (w == 10) model.reg_write('h004, 32'h0000_0400);
      if (read_gate[w] && !servo_gate[w] && (w < 10)) begin
        dc = dc + (((sum * 128) - dc) >>> ((w < 7) ? 3 : 0));
      end
      dc_of_word.push_back(dc);
      foreach (adc[k]) adc[k] = 1'b0;
      for (int k = 0; k < 8; k++) adc[6*k+:6] = 6'(value[w]);
      model.step(adc, read_gate[w], servo_gate[w]);
      check(model.dc_estimate() == dc, $sformatf(
            "DC after word %0d: %0d, expected %0d", w, model.dc_estimate(), dc));
      check(model.reg_read('h088) == {16'(dc), 16'd128}, $sformatf("VGA_DC after word %0d", w));
    end

    // bits sit on even samples at phase 0, and the taps reach the next word
    check(model.trace_y.size() == 44, $sformatf("%0d traced bits", model.trace_y.size()));
    foreach (model.trace_y[j]) begin
      int     w = j / 4;
      longint acc = -(dc_of_word[w] >>> 2);
      int     expected;
      for (int t = -3; t <= 4; t++) begin
        int n = 8 * w + 2 * (j % 4) + t;
        if (n >= 0) acc += spec_coef(0, t) * value[n/8];
      end
      expected = int'(nrc_sat((acc + 32) >>> 6, 8));
      check(model.trace_y[j] == expected && model.trace_word[j] == w, $sformatf(
            "y of bit %0d is %0d, expected %0d", j, model.trace_y[j], expected));
      check(model.trace_z[j] == ((j < 3) ? 0 : ((32 * model.trace_y[j-3] + 64) >>> 7)), $sformatf(
            "z of bit %0d", j));
    end
  endtask

  // ===========================================================================
  // Registers
  // ===========================================================================
  task automatic check_registers();
    nrc_model    model = new();
    int unsigned addr[$];
    logic [31:0] reset[$];
    logic [31:0] mask[$];

    addr = '{
        'h004,
        'h008,
        'h00C,
        'h010,
        'h014,
        'h018,
        'h01C,
        'h020,
        'h024,
        'h028,
        'h02C,
        'h030,
        'h034,
        'h038,
        'h03C
    };
    reset = '{
        32'h400,
        0,
        8,
        32'h0010_0701,
        0,
        16,
        32'h0100_0060,
        32768,
        0,
        256,
        32,
        0,
        32,
        32'hFF_FFFF,
        0
    };
    mask = '{
        32'h7FF,
        32'hFFFF,
        32'hF,
        32'h001F_7777,
        '1,
        32'h3F3F,
        '1,
        32'hF_FFFF,
        32'hF_FFFF,
        32'hFFFF,
        32'hFF,
        32'h1FFF_1FFF,
        32'hFF,
        32'hFF_FFFF,
        32'hFFFF
    };
    for (int i = 0; i < 10; i++) begin
      addr.push_back('h040 + 4 * i);
      reset.push_back((i == 3) ? 32 : 0);
      mask.push_back(32'h3FF);
    end
    addr.push_back('h068);
    reset.push_back(512);
    mask.push_back(32'hFFFF);
    addr.push_back('h06C);
    reset.push_back(32'h403);
    mask.push_back(32'h0F0F);
    addr.push_back('h0A4);
    reset.push_back(0);
    mask.push_back(32'h3F);

    // servo windows and the shadow bank as storage
    for (int k = 0; k < 4; k++) begin
      addr.push_back('h0D0 + 4 * k);
      reset.push_back(0);
      mask.push_back(32'h001F_1FFF);
      addr.push_back('h0E0 + 4 * k);
      reset.push_back(0);
      mask.push_back(32'h07FF_1FFF);
    end
    addr.push_back('h0F0);
    reset.push_back(0);
    mask.push_back(32'h1F);
    addr.push_back('h0F4);
    reset.push_back(0);
    mask.push_back(32'hFFFF);
    addr.push_back('h0F8);
    reset.push_back(0);
    mask.push_back(32'hFFFF);
    for (int n = 0; n < 16; n++) begin
      addr.push_back('h300 + 4 * n);
      reset.push_back(0);
      mask.push_back(32'h3FF);
      addr.push_back('h340 + 4 * n);
      reset.push_back(0);
      mask.push_back(32'h00FF_00FF);
    end
    for (int z = 0; z < 16; z++) begin
      int unsigned block = 'h100 + 32 * z;
      // per-zone reset table of the specification
      int delay_reset[16] = '{5, 2, 4, 5, 6, 7, 7, 8, 9, 9, 10, 10, 11, 11, 12, 12};
      int windows_reset[16] = '{10, 8, 8, 8, 8, 7, 7, 7, 7, 7, 6, 6, 6, 6, 6, 6};
      int refine_reset[16] = '{4, 4, 4, 4, 3, 3, 3, 2, 2, 2, 2, 2, 2, 1, 1, 1};
      logic [31:0] acq_reset[16] = '{
          32'h1D8C_1FAA,
          32'h1DC6_1F93,
          32'h1DC9_1F84,
          32'h1DC0_00E0,
          32'h1DBA_00BF,
          32'h1EF6_00BC,
          32'h1EEA_009E,
          32'h1ED2_008E,
          32'h1ED2_01FD,
          32'h1E98_01F6,
          32'h1EA7_01C8,
          32'h1E97_01B3,
          32'h1FF5_01AF,
          32'h1FF3_0191,
          32'h1FCF_0195,
          32'h1FE6_02F4
      };
      logic [31:0] trk_reset[16] = '{
          32'h008C_00E3,
          32'h00C6_00C4,
          32'h00C9_00B0,
          32'h00C0_0095,
          32'h00BA_01FF,
          32'h1F92_0096,
          32'h1F8A_01FC,
          32'h00FA_01E3,
          32'h00FB_01CA,
          32'h1F82_01C5,
          32'h00C7_01A0,
          32'h00B2_018F,
          32'h00D1_018C,
          32'h0090_02E8,
          32'h00B2_02EF,
          32'h0089_02C3
      };
      addr.push_back(block);
      reset.push_back(32'(longint'($floor(134217728.0 / (16 + z) + 0.5))));
      mask.push_back(32'hFF_FFFF);
      addr.push_back(block + 'h4);
      reset.push_back(
          (32'(refine_reset[z]) << 28) | (32'(delay_reset[z]) << 24) |
                      (32'(windows_reset[z]) << 12) | 32'h0006_0080);
      mask.push_back(32'h7F0F_F1FF);
      addr.push_back(block + 'h8);
      reset.push_back(32'(longint'($floor(4194304.0 * (16 + z) / 32.0 + 0.5))));
      mask.push_back(32'hFF_FFFF);
      addr.push_back(block + 'hC);
      reset.push_back(acq_reset[z]);
      mask.push_back(32'h1FFF_1FFF);
      addr.push_back(block + 'h10);
      reset.push_back(trk_reset[z]);
      mask.push_back(32'h1FFF_1FFF);
      addr.push_back(block + 'h14);
      reset.push_back(0);
      mask.push_back(32'hFF_FFFF);
      addr.push_back(block + 'h18);
      reset.push_back(0);
      mask.push_back(32'hFF_FFFF);
    end

    // read-only values after reset
    check(model.reg_read('h084) == 32'h80_0000, "NCO_STEP after reset");
    check(model.reg_read('h088) == 32'd128, "VGA_DC after reset");
    check(model.reg_read('h08C) == 0 && model.reg_read('h098) == 0 && model.reg_read('h09C) == 0,
          "loop registers after reset");

    check(model.reg_read('h000) == 32'h4E52_4443, "ID");
    foreach (addr[i]) begin
      check(model.reg_read(addr[i]) == reset[i], $sformatf("reset of 0x%03h", addr[i]));
    end
    foreach (addr[i]) model.reg_write(addr[i] + (i % 4), '1);
    foreach (addr[i]) begin
      check(model.reg_read(addr[i]) == mask[i], $sformatf("mask of 0x%03h", addr[i]));
    end

    model.reg_write('h000, 0);
    check(model.reg_read('h000) == 32'h4E52_4443, "ID after write");
    foreach (addr[i]) model.reg_write(addr[i], 32'h5A5A_5A5A);
    foreach (addr[i]) begin
      check(model.reg_read(addr[i]) == (32'h5A5A_5A5A & mask[i]), $sformatf(
            "pattern in 0x%03h", addr[i]));
    end
    for (int unsigned a = 0; a < 'h1000; a += 4) begin
      bit mapped = a == 0 || a inside {['h080 : 'h0BC]} || nrc_ref_servo::owns(a);
      foreach (addr[i]) mapped |= addr[i] == a;
      if (!mapped) begin
        model.reg_write(a, '1);
        check(model.reg_read(a) == 0, $sformatf("unmapped 0x%03h", a));
      end
    end
    check(model.reg_read('h080) == 0 && model.reg_read('h090) == 0, "idle status");
  endtask

  // ===========================================================================
  // Whole-chain scenarios built from target-shaped ADC samples
  // ===========================================================================
  typedef struct {
    int          gap_words;
    int          servo_lead;
    int          preamble_offset;
    int          preamble_bits;
    bit          with_mark;
    int          mark_errors;
    bit          zero_data;
    int          zero_run;
    int          read_bits;
    int          servo_bit;
    bit          servo_at_end;
    int          intent;
    bit          intent_bad;
    int          write_addr;
    logic [31:0] write_data;
    int          delay_after;
  } plan_t;

  typedef struct {
    longint      start;
    longint      stop;
    bit          servo_end;
    longint      sector_bits;
    logic [31:0] pattern;
    int          length;
    int          tolerance;
    longint      win_lo;
    longint      win_hi;
    longint      data_at;
    int          plan;
  } record_t;

  nrc_model             model;
  plan_t                plans        [ $];
  record_t              records      [ $];
  bit                   written      [];
  longint               word_of      [];
  nrc_exp_beat_t        expected     [ $];

  // scenario settings
  int                   adc_target   [ 4];
  int                   unit;
  int                   mode;
  int                   delay;
  int                   offset;
  int                   load_spacing;
  int                   load_lane;
  logic          [31:0] pattern;
  int                   length;
  int                   tolerance;
  longint               win_lo;
  longint               win_hi;
  longint               sector_bits;
  bit                   preset_mode;

  // testbench view of the NCO and gates
  int                   spacing;
  int                   lane_next;
  longint               bits;
  bit                   armed;
  bit                   open;
  longint               words;
  int                   phase_after  [longint];
  bit                   delay_seen;

  // front end and equalizer as the scenario sets them
  int                   sample_at    [longint];
  longint               pos_of       [longint];
  int                   dc_at        [longint];
  int                   dc_now;
  bit                   dc_enable;
  int                   dc_shift;
  int                   eq_g         [10];

  task automatic start_scenario();
    model = new();
    plans.delete();
    records.delete();
    expected.delete();
    nrz = new[MaxBits];
    written = new[MaxBits];
    word_of = new[MaxBits];
    foreach (nrz[j]) nrz[j] = 0;
    spacing = 2;
    lane_next = 0;
    bits = 0;
    armed = 0;
    open = 0;
    words = 0;
    phase_after.delete();
    delay_seen = 0;
    sample_at.delete();
    pos_of.delete();
    dc_at.delete();
    dc_now = 0;
    dc_enable = 0;
    dc_shift = 0;
    eq_g = '{0, 0, 0, 32, 0, 0, 0, 0, 0, 0};
    pattern = 0;
    length = 16;
    tolerance = 0;
    win_lo = 96;
    win_hi = 256;
    sector_bits = 32768;
  endtask

  function automatic void write_reg(int unsigned addr, logic [31:0] data);
    model.reg_write(addr, data);
    case (addr)
      'h014:   pattern = data;
      'h018: begin
        length = data[5:0];
        tolerance = data[13:8];
      end
      'h01C: begin
        win_lo = data[15:0];
        win_hi = data[31:16];
      end
      'h020:   sector_bits = data[19:0];
      'h004:   dc_enable = data[6];
      'h00C:   dc_shift = data[3:0];
      default: if (addr >= 'h040 && addr < 'h068) eq_g[(addr-'h040)/4] = nrc_sext(data, 10);
    endcase
  endfunction

  // Bit j on its integer sample position, through the specification's phase
  // 0 row and the equalizer taps, with the DC estimate rebuilt word by word.
  function automatic int expected_y(longint j);
    longint position = pos_of[j];
    longint acc = -(dc_at[position>>3] >>> 2);
    for (int t = -3; t <= 4; t++) begin
      if (sample_at.exists(position + t)) acc += spec_coef(0, t) * sample_at[position+t];
    end
    return int'(nrc_sat((acc + 32) >>> 6, 8));
  endfunction

  function automatic int expected_z(longint j);
    longint acc = 0;
    for (int i = 0; i < 10; i++) acc += eq_g[i] * expected_y(j - i);
    return int'(nrc_sat((acc + 64) >>> 7, 7));
  endfunction

  // sector written from the start bit of the attempt
  function automatic void write_sector(int plan_index, longint start);
    plan_t  plan = plans[plan_index];
    longint j = start + plan.preamble_offset;
    bit     flips                            [$];

    for (int i = 0; i < plan.preamble_bits; i++) nrz[j+i] = (i % 4) < 2;
    j += plan.preamble_bits;

    if (plan.with_mark) begin
      for (int i = 0; i < length; i++) flips.push_back(0);
      for (int e = 0; e < plan.mark_errors; e++) begin
        int flip = $urandom_range(length - 1);
        while (flips[flip]) flip = (flip + 1) % length;
        flips[flip] = 1;
      end
      for (int i = 0; i < length; i++) precode(j + i, pattern[length-1-i] ^ flips[i], mode);
      j += length;
    end
    records[$].data_at = j;

    for (int i = 0; i < plan.read_bits + 64; i++) begin
      bit data;
      if (!plan.with_mark && !plan.zero_data) begin
        nrz[j+i] = ((j + i - start - plan.preamble_offset) % 4) < 2;
        continue;
      end
      data = 1'($urandom_range(1));
      if (plan.zero_data || (i >= 200 && i < 200 + plan.zero_run)) data = 0;
      precode(j + i, data, mode);
      written[j+i] = data;
    end
  endfunction

  function automatic int adc_level(longint j);
    return unit * q_of(j + delay, adc_target) + offset;
  endfunction

  // one ADC word, mirroring the gate and NCO rules on integer positions
  task automatic drive_word(bit read_gate, bit servo_gate, int plan_index);
    int          samples[8];
    logic [47:0] adc;

    if (open && (!read_gate || servo_gate)) begin
      records[$].stop = bits;
      records[$].servo_end = servo_gate && read_gate;
      open = 0;
    end
    if (!read_gate) armed = 1;
    else if (!servo_gate && armed) begin
      record_t record;
      armed = 0;
      open  = 1;
      if (preset_mode) begin
        spacing   = load_spacing;
        lane_next = load_lane;
      end
      record.start = bits;
      record.stop = -1;
      record.servo_end = 0;
      record.sector_bits = sector_bits;
      record.pattern = pattern;
      record.length = length;
      record.tolerance = tolerance;
      record.win_lo = win_lo;
      record.win_hi = win_hi;
      record.plan = plan_index;
      records.push_back(record);
      write_sector(plan_index, bits);
    end

    foreach (samples[k]) samples[k] = offset;
    while (lane_next < 8) begin
      samples[lane_next] = adc_level(bits);
      if (spacing == 2 && lane_next < 7) samples[lane_next+1] = 2 * offset - samples[lane_next];
      word_of[bits] = words;
      pos_of[bits]  = 8 * words + lane_next;
      bits++;
      lane_next += spacing;
    end
    lane_next -= 8;

    foreach (samples[k]) begin
      check(samples[k] >= -32 && samples[k] < 32, $sformatf("sample %0d of word %0d", k, words));
      adc[6*k+:6] = 6'(samples[k]);
      sample_at[8*words+k] = samples[k];
    end
    if (read_gate && !servo_gate && dc_enable) begin
      int sum = 0;
      foreach (samples[k]) sum += samples[k];
      dc_now = int'(nrc_sat(dc_now + ((longint'(sum <<< 7) - dc_now) >>> dc_shift), 16));
    end
    dc_at[words] = dc_now;
    model.step(adc, read_gate, servo_gate);
    phase_after[words] = lane_next << 22;
    words++;
    #1;

    // Slot w holds word w - D_u. Repeated words add bits, so the count is
    // checked only until the delay first changes.
    delay_seen |= model.delay() != 0;
    if (!delay_seen) begin
      check(model.bit_count() == bits, $sformatf("bit count after word %0d", words - 1));
    end
    if (words - 1 - model.delay() >= 0) begin
      check(model.nco_phase() == phase_after[words-1-model.delay()], $sformatf(
            "phase after word %0d", words - 1));
    end
  endtask

  task automatic drive_plans();
    foreach (plans[p]) begin
      plan_t plan = plans[p];
      int    spacing_after = preset_mode ? load_spacing : spacing;
      int    read_words = (plan.read_bits * spacing_after + 7) / 8;
      int    servo_word = (plan.servo_bit < 0) ? -1 : plan.servo_bit * spacing_after / 8;

      for (int w = 0; w < plan.gap_words; w++) begin
        if (w == plan.gap_words / 2 && plan.write_addr >= 0) begin
          write_reg(plan.write_addr, plan.write_data);
        end
        drive_word(0, 0, p);
      end
      for (int w = 0; w < plan.servo_lead; w++) drive_word(1, 1, p);
      for (int w = 0; w < read_words; w++) begin
        drive_word(1, servo_word >= 0 && w >= servo_word, p);
      end
      if (plan.delay_after >= 0) begin
        check(model.delay() == plan.delay_after && model.reg_read('h080) >> 12 == plan.delay_after,
              $sformatf("plan %0d: delay %0d, expected %0d", p, model.delay(), plan.delay_after));
      end
      if (plan.servo_at_end) drive_word(0, 1, p);
    end
    repeat (200) drive_word(0, 0, -1);
  endtask

  // expected packets from the written NRZ, independent of the detector
  function automatic void add_beat(longint first, int lanes, bit sop, bit last, bit bad, int cause);
    nrc_exp_beat_t beat;
    beat.data = '0;
    beat.keep = '0;
    foreach (beat.word[i]) beat.word[i] = -1;
    for (int i = 0; i < lanes; i++) begin
      beat.data[8*i+:8] = {postcode(first + i, mode), 7'(expected_z(first + i))};
      beat.keep[i] = 1;
      beat.word[i] = word_of[first+i];
    end
    beat.sop   = sop;
    beat.last  = last;
    beat.bad   = bad;
    beat.cause = 3'(cause);
    expected.push_back(beat);
  endfunction

  function automatic void expect_packets();
    foreach (records[r]) begin
      record_t rec = records[r];
      plan_t   plan = plans[rec.plan];
      longint  mark = -1;
      longint  first_mark = rec.start + rec.win_lo;
      int      early = rec.servo_end ? 4 : 3;
      int      cause;
      bit      bad;

      // the found index of a preset-mode attempt is B
      if (first_mark < rec.start + GuardBits) first_mark = rec.start + GuardBits;
      for (longint m = first_mark; m <= rec.start + rec.win_hi; m++) begin
        int distance = 0;
        if (m + rec.length > rec.stop) break;
        for (int i = 0; i < rec.length; i++) begin
          distance += postcode(m + i, mode) != rec.pattern[rec.length-1-i];
        end
        if (distance <= rec.tolerance) begin
          mark = m;
          break;
        end
      end

      if (mark < 0) begin
        cause = (rec.stop < rec.start + rec.win_hi + rec.length) ? early : 2;
        bad   = 1;
        add_beat(0, 0, 1, 1, 1, cause);
      end else begin
        longint first = mark + rec.length;
        longint limit = first + rec.sector_bits;
        longint stop = (rec.stop < limit) ? rec.stop : limit;
        bad   = rec.stop < limit + 16;
        cause = bad ? early : 0;
        check(first == rec.data_at, $sformatf("attempt %0d mark at %0d", r, mark));
        for (longint j = first; j < stop; j++) begin
          check(postcode(j, mode) == written[j], $sformatf("attempt %0d bit %0d", r, j));
        end
        if (stop == first) add_beat(0, 0, 1, 1, bad, cause);
        for (longint j = first; j < stop; j += 8) begin
          bit last = j + 8 >= stop;
          add_beat(j, last ? int'(stop - j) : 8, j == first, last, last && bad, last ? cause : 0);
        end
      end
      check(cause == plan.intent && bad == plan.intent_bad, $sformatf(
            "attempt %0d outcome %0d/%0d, planned %0d/%0d",
            r,
            cause,
            bad,
            plan.intent,
            plan.intent_bad
            ));
    end
  endfunction

  function automatic void compare_beats(string label);
    int bad_count = 0;
    expect_packets();
    check(model.beats.size() == expected.size(), $sformatf(
          "%s: %0d beats, expected %0d", label, model.beats.size(), expected.size()));
    foreach (expected[i]) begin
      nrc_exp_beat_t got;
      nrc_exp_beat_t want = expected[i];
      bit            same;
      if (i >= model.beats.size()) break;
      got = model.beats[i];
      same = got.data == want.data && got.keep == want.keep && got.last == want.last
          && got.sop == want.sop && got.bad == want.bad && got.cause == want.cause;
      foreach (want.word[k]) same &= got.word[k] == want.word[k];
      check(same, $sformatf(
            "%s: beat %0d data %h/%h keep %h/%h flags %b%b%b%0d/%b%b%b%0d",
            label,
            i,
            got.data,
            want.data,
            got.keep,
            want.keep,
            got.sop,
            got.last,
            got.bad,
            got.cause,
            want.sop,
            want.last,
            want.bad,
            want.cause
            ));
      if (got.bad) bad_count++;
    end
    $display("[tb_model] %s: %0d packets, %0d beats, %0d bad", label, records.size(),
             expected.size(), bad_count);
    check(model.reg_read('h090) == records.size(), $sformatf("%s: PACKETS", label));
    check(model.reg_read('h094) == bad_count, $sformatf("%s: BAD_PACKETS", label));
  endfunction

  function automatic plan_t plan_of(int gap_words, int preamble_offset, bit with_mark,
                                    int read_bits, int intent, bit intent_bad);
    plan_t plan;
    plan.gap_words = gap_words;
    plan.servo_lead = 0;
    plan.preamble_offset = preamble_offset;
    plan.preamble_bits = 128;
    plan.with_mark = with_mark;
    plan.mark_errors = 0;
    plan.zero_data = 0;
    plan.zero_run = 0;
    plan.read_bits = read_bits;
    plan.servo_bit = -1;
    plan.servo_at_end = 0;
    plan.intent = intent;
    plan.intent_bad = intent_bad;
    plan.write_addr = -1;
    plan.write_data = 0;
    plan.delay_after = -1;
    return plan;
  endfunction

  // ---------------------------------------------------------------------------
  // 2.0 samples per bit, PR4, 1+D^2, DC loop on an offset input
  // ---------------------------------------------------------------------------
  task automatic scenario_dc();
    plan_t plan;

    start_scenario();
    adc_target = '{1, 0, -1, 0};
    unit = 14;
    mode = 2;
    delay = 3;
    offset = 2;
    load_spacing = 2;
    load_lane = 0;
    preset_mode = 1;
    write_reg('h004, 32'h0000_0450);
    write_reg('h00C, 4);
    write_reg('h010, 32'h000E_0701);
    write_reg('h014, 32'h0000_B38F);
    write_reg('h020, 768);

    plan = plan_of(60, 0, 1, 144 + 768 + 40, 0, 0);
    plan.zero_run = 300;
    plans.push_back(plan);
    plan = plan_of(200, 0, 1, 144 + 517 + 7, 3, 1);
    plan.write_addr = 'h020;
    plan.write_data = 517;
    plans.push_back(plan);
    plans.push_back(plan_of(60, 0, 1, 144 + 517 + 16, 0, 0));
    drive_plans();

    check(model.dc_estimate() > 2048 - 16 && model.dc_estimate() <= 2048, $sformatf(
          "DC estimate %0d", model.dc_estimate()));
    compare_beats("DC loop");
  endtask

  // ---------------------------------------------------------------------------
  // 2.0 samples per bit on odd samples, EPR4 from two taps, no precoder
  // ---------------------------------------------------------------------------
  task automatic scenario_epr4();
    plan_t plan;

    start_scenario();
    adc_target = '{1, 0, -1, 0};
    unit = 15;
    mode = 0;
    delay = 0;
    offset = 0;
    load_spacing = 2;
    load_lane = 1;
    preset_mode = 1;
    write_reg('h004, 32'h0000_0013);
    write_reg('h008, 32'h0000_8000);
    write_reg('h160, 32'h0080_0000);
    write_reg('h010, 32'h000F_7711);
    write_reg('h040, 32);
    write_reg('h044, 32);
    write_reg('h04C, 0);
    write_reg('h014, 32'h0000_B38F);
    write_reg('h020, 600);

    // read gate high from reset arms nothing
    repeat (30) drive_word(1, 0, 0);
    check(records.size() == 0, "attempt without a low read gate");

    plans.push_back(plan_of(60, 5, 1, 144 + 600 + 60, 0, 0));
    plan = plan_of(60, 2, 1, 400, 4, 1);
    plan.servo_bit = 100;
    plans.push_back(plan);
    plan = plan_of(60, 7, 1, 144 + 600 + 40, 0, 0);
    plan.servo_lead = 3;
    plans.push_back(plan);

    // read gate falls as the servo gate rises, taken as a read-gate fall
    plan = plan_of(60, 0, 1, 144 + 300, 3, 1);
    plan.servo_at_end = 1;
    plans.push_back(plan);
    drive_plans();
    compare_beats("EPR4");
  endtask

  // ---------------------------------------------------------------------------
  // 1.0 sample per bit, PR4, 1+D, packet outcome rules
  // ---------------------------------------------------------------------------
  task automatic scenario_outcomes();
    plan_t plan;

    start_scenario();
    adc_target = '{1, 0, -1, 0};
    unit = 15;
    mode = 1;
    delay = 0;
    offset = 0;
    load_spacing = 1;
    load_lane = 0;
    preset_mode = 1;
    write_reg('h004, 32'h0000_0215);
    write_reg('h1A0, 32'h0040_0000);
    write_reg('h010, 32'h000F_0701);
    write_reg('h040, 32);
    write_reg('h04C, 0);
    write_reg('h014, 32'h0000_B38F);
    write_reg('h020, 1000);

    plan = plan_of(60, 3, 1, 3 + 144 + 1000 + 40, 0, 0);
    plan.servo_lead = 2;
    plans.push_back(plan);
    plans.push_back(plan_of(60, 3, 1, 3 + 144 + 500, 3, 1));
    plan = plan_of(60, 3, 1, 3 + 144 + 1100, 4, 1);
    plan.servo_bit = 3 + 144 + 300;
    plans.push_back(plan);
    plans.push_back(plan_of(60, 0, 0, 400, 2, 1));
    plans.push_back(plan_of(60, 0, 0, 264, 3, 1));
    plans.push_back(plan_of(60, 0, 0, 272, 2, 1));
    plans.push_back(plan_of(60, 0, 1, 144, 3, 1));
    plans.push_back(plan_of(60, 0, 1, 144 + 1000 + 8, 3, 1));
    plans.push_back(plan_of(60, 0, 1, 144 + 1000 + 16, 0, 0));

    plans.push_back(plan_of(60, 1, 1, 144 + 1000 + 15, 3, 1));

    // attempts queued behind each other, starts eight words apart
    plans.push_back(plan_of(2, 0, 1, 144 + 1000 + 16, 0, 0));
    plans.push_back(plan_of(1, 0, 0, 16, 3, 1));
    plans.push_back(plan_of(6, 0, 0, 8, 3, 1));
    plans.push_back(plan_of(7, 0, 1, 160, 3, 1));
    plans.push_back(plan_of(1, 0, 0, 24, 3, 1));

    // tolerance 2 accepts two wrong bits and rejects three
    plan = plan_of(200, 1, 1, 144 + 1000 + 30, 0, 0);
    plan.mark_errors = 2;
    plan.write_addr = 'h018;
    plan.write_data = 32'h0000_0210;
    plans.push_back(plan);
    plan = plan_of(60, 1, 1, 400, 2, 1);
    plan.mark_errors = 3;
    plan.zero_data = 1;
    plans.push_back(plan);

    // SYNC_WIN.LO 0 leaves the mark guard as the floor, a mark at B + 10
    // is passed over and one at B + 11 is taken
    plan = plan_of(200, 0, 1, 400, 2, 1);
    plan.preamble_bits = GuardBits - 1;
    plan.zero_data = 1;
    plan.write_addr = 'h01C;
    plan.write_data = 32'h0100_0000;
    plans.push_back(plan);
    plan = plan_of(60, 0, 1, GuardBits + 16 + 1000 + 16, 0, 0);
    plan.preamble_bits = GuardBits;
    plans.push_back(plan);

    // window edges, mark at B + 130
    plan = plan_of(200, 2, 1, 400, 3, 1);
    plan.write_addr = 'h01C;
    plan.write_data = 32'h0082_0060;
    plans.push_back(plan);
    plan = plan_of(200, 2, 1, 400, 3, 1);
    plan.write_addr = 'h01C;
    plan.write_data = 32'h0100_0082;
    plans.push_back(plan);
    plan = plan_of(200, 2, 1, 400, 2, 1);
    plan.zero_data = 1;
    plan.write_addr = 'h01C;
    plan.write_data = 32'h0100_0083;
    plans.push_back(plan);
    plan = plan_of(200, 2, 1, 400, 2, 1);
    plan.zero_data = 1;
    plan.write_addr = 'h01C;
    plan.write_data = 32'h0081_0060;
    plans.push_back(plan);

    // shortest sector
    plan = plan_of(200, 0, 1, 144 + 8 + 16, 0, 0);
    plan.write_addr = 'h020;
    plan.write_data = 8;
    plans.push_back(plan);
    drive_plans();
    compare_beats("outcomes");
  endtask

  // ---------------------------------------------------------------------------
  // 1.0 sample per bit through a delay line that grows and shrinks between
  // sectors. The beats, with the words of their bits, match the written data
  // whatever the delay.
  // ---------------------------------------------------------------------------
  task automatic scenario_delay_line();
    int    delays[6] = '{12, 0, 7, 12, 3, 5};
    int    gaps  [6] = '{60, 12, 30, 20, 12, 40};
    plan_t plan;

    start_scenario();
    adc_target = '{1, 0, -1, 0};
    unit = 15;
    mode = 1;
    delay = 0;
    offset = 0;
    load_spacing = 1;
    load_lane = 0;
    preset_mode = 1;
    write_reg('h004, 32'h0000_0215);
    write_reg('h1A0, 32'h0040_0000);
    write_reg('h010, 32'h000F_0701);
    write_reg('h040, 32);
    write_reg('h04C, 0);
    write_reg('h014, 32'h0000_B38F);
    write_reg('h020, 600);

    // each new DELAY is taken after twelve words with the read gate low
    foreach (delays[i]) begin
      plan = plan_of(gaps[i], 3, 1, 3 + 144 + 600 + 40, 0, 0);
      plan.write_addr = 'h1A4;
      plan.write_data = 32'h0006_6080 | (32'(delays[i]) << 24);
      plan.delay_after = delays[i];
      plans.push_back(plan);
    end

    // after eleven, or between queued attempts, the delay is kept
    plan = plan_of(11, 3, 1, 3 + 144 + 600 + 40, 0, 0);
    plan.write_addr = 'h1A4;
    plan.write_data = 32'h0C06_6080;
    plan.delay_after = 5;
    plans.push_back(plan);
    plan = plan_of(2, 0, 1, 144 + 600 + 16, 0, 0);
    plan.delay_after = 5;
    plans.push_back(plan);
    plans.push_back(plan_of(1, 0, 0, 16, 3, 1));
    plan = plan_of(12, 0, 1, 144 + 600 + 16, 0, 0);
    plan.delay_after = 12;
    plans.push_back(plan);
    drive_plans();
    compare_beats("delay line");
  endtask

  // ===========================================================================
  // CORDIC, reference tone and fit
  // ===========================================================================
  task automatic check_cordic();
    real pi = 3.14159265358979323846;
    real lsb = 2.0 * pi / 65536.0;
    real growth = 1.0;
    int steps[4] = '{8192, 4836, 2555, 1297};

    for (int i = 0; i < 16; i++) growth *= $sqrt(1.0 + $pow(2.0, -2.0 * i));
    foreach (steps[i]) begin
      check(nrc_ref_acq::cordic_step(i) == steps[i], $sformatf("CORDIC step %0d", i));
    end
    check(nrc_ref_acq::cordic_step(14) == 1 && nrc_ref_acq::cordic_step(15) == 0,
          "last CORDIC steps");

    // small vectors of the required-phase inputs, where flooring dominates
    begin
      longint magnitude;
      int     angle;
      nrc_ref_acq::cordic(2, 0, magnitude, angle);
      check(magnitude == 17 && angle == 63738, $sformatf(
            "CORDIC of (2, 0): %0d, %0d", magnitude, angle));
      nrc_ref_acq::cordic(0, 32, magnitude, angle);
      check(magnitude == 53 && angle == 16880, $sformatf(
            "CORDIC of (0, 32): %0d, %0d", magnitude, angle));
      nrc_ref_acq::cordic(8192, 0, magnitude, angle);
      check(magnitude == 13496 && angle == 0, $sformatf(
            "CORDIC of (8192, 0): %0d, %0d", magnitude, angle));
      nrc_ref_acq::cordic(0, 8192, magnitude, angle);
      check(magnitude == 13494 && angle == 16384, $sformatf(
            "CORDIC of (0, 8192): %0d, %0d", magnitude, angle));
      nrc_ref_acq::cordic(8192, -8192, magnitude, angle);
      check(magnitude == 19080 && angle == 57344, $sformatf(
            "CORDIC of (8192, -8192): %0d, %0d", magnitude, angle));
      check(nrc_ref_acq::required_phase('{1, 0, -1, 0}, '{0, 0, 0, 32, 0, 0, 0, 0, 0, 0}, 0
            ) == Pr4Required, "required phase of PR4 with unit taps");
      check(nrc_ref_acq::required_phase('{1, 1, -1, -1}, '{0, 0, 0, 32, 0, 0, 0, 0, 0, 0}, 'h123
            ) == 'h8123, "required phase of EPR4 with unit taps and an adjustment");
      check(nrc_ref_acq::required_phase('{1, 0, -1, 0}, '{0, 0, 32, 0, 0, 0, 0, 0, 0, 0}, 0
            ) == 'h6000, "required phase of PR4 with the main tap on g2");
    end

    // Residual rotation is below one LSB and each table entry is rounded to half
    // an LSB. Each shift floors by less than one unit, which the later stages
    // grow by at most the CORDIC gain, so the angle error in LSB falls off as
    // 16 * growth / (|v| * lsb).
    for (int trial = 0; trial < 4000; trial++) begin
      real    angle = 2.0 * pi * real'($urandom_range(65535)) / 65536.0;
      real    radius = $pow(2.0, 8.0 + 13.0 * real'($urandom_range(1000)) / 1000.0);
      longint x = longint'($floor(radius * $cos(angle) + 0.5));
      longint y = longint'($floor(radius * $sin(angle) + 0.5));
      real    length = $sqrt(real'(x) * real'(x) + real'(y) * real'(y));
      real    ideal = $atan2(real'(y), real'(x)) / lsb;
      real    angle_bound = 9.5 + 16.0 * growth / (length * lsb);
      real    magnitude_bound = 2.0 + 24.0 * growth + 1e-6 * growth * length;
      longint magnitude;
      int     got;
      real    difference;

      if (trial < 8) begin
        x = (trial[0] ? -1 : 1) * ((trial < 4) ? 100_000 : 0);
        y = (trial[1] ? -1 : 1) * ((trial >= 2) ? 100_000 : 0);
        length = $sqrt(real'(x) * real'(x) + real'(y) * real'(y));
        ideal = $atan2(real'(y), real'(x)) / lsb;
        angle_bound = 9.5 + 16.0 * growth / (length * lsb);
      end
      nrc_ref_acq::cordic(x, y, magnitude, got);
      difference = real'(got) - ideal;
      difference -= 65536.0 * $floor(difference / 65536.0 + 0.5);
      check(difference <= angle_bound && difference >= -angle_bound, $sformatf(
            "CORDIC angle of (%0d, %0d) is %0d, atan2 gives %.1f", x, y, got, ideal));
      difference = real'(magnitude) - growth * length;
      check(difference <= magnitude_bound && difference >= -magnitude_bound, $sformatf(
            "CORDIC magnitude of (%0d, %0d) is %0d, expected %.1f", x, y, magnitude, growth * length
            ));
    end
  endtask

  task automatic check_tone_table();
    real pi = 3.14159265358979323846;
    int known[8] = '{127, 126, 90, 0, -127, 0, 90, 117};
    int index[8] = '{0, 4, 32, 64, 128, 192, 224, 16};

    foreach (known[i]) begin
      check(nrc_ref_acq::tone(index[i]) == known[i], $sformatf("tone entry %0d", index[i]));
    end
    for (int k = 0; k < 256; k++) begin
      real exact = 127.0 * $cos(2.0 * pi * real'(k) / 256.0);
      int  entry = nrc_ref_acq::tone(k);
      check(real'(entry) - exact <= 0.5 && exact - real'(entry) < 0.5, $sformatf(
            "tone entry %0d is %0d for %.3f", k, entry, exact));
      check(entry == nrc_ref_acq::tone((256 - k) & 255), $sformatf("tone entry %0d even", k));
      if (k <= 128) begin
        check(entry == -nrc_ref_acq::tone(128 - k), $sformatf("tone entry %0d odd", k));
      end
    end
  endtask

  // A clean tone at the reference frequency keeps its phase and magnitude
  // through the image removal, also where the image lies next to the tone. The
  // ideal angle includes the reference phase lost to the 8-bit table index.
  task automatic check_image_removal();
    real pi = 3.14159265358979323846;
    real growth = 1.0;
    int zones[3] = '{0, 8, 15};
    int sizes[2] = '{16, 32};
    int image_hurts = 0;

    for (int i = 0; i < 16; i++) growth *= $sqrt(1.0 + $pow(2.0, -2.0 * i));
    foreach (zones[z]) begin
      foreach (sizes[s]) begin
        int unsigned tone_inc = int'($floor(4194304.0 * real'(16 + zones[z]) / 32.0 + 0.5));
        int          size = sizes[s];
        for (int trial = 0; trial < 8; trial++) begin
          real    start_phase = real'(trial) / 8.0 + 0.03;
          real    ideal_re = 0.0;
          real    ideal_im = 0.0;
          longint z_re = 0;
          longint z_im = 0;
          longint j_re = 0;
          longint j_im = 0;
          longint y_re;
          longint y_im;
          longint magnitude;
          longint plain_magnitude;
          int     angle;
          int     plain_angle;
          real    ideal;
          real    error;
          real    expected_magnitude;

          for (int n = 0; n < size; n++) begin
            longint theta = (longint'(n) * tone_inc) & 'hFF_FFFF;
            int     k = int'(theta >> 16);
            real    cycles = real'(theta) / 16777216.0 + start_phase;
            int     xd = int'($floor(100.0 * $cos(2.0 * pi * cycles) + 0.5));
            z_re += xd * nrc_ref_acq::tone(k);
            z_im -= xd * nrc_ref_acq::tone((k - 64) & 255);
            j_re += nrc_ref_acq::tone((2 * k) & 255);
            j_im -= nrc_ref_acq::tone((2 * k - 64) & 255);
            ideal_re += $cos(2.0 * pi * (cycles - real'(k) / 256.0));
            ideal_im += $sin(2.0 * pi * (cycles - real'(k) / 256.0));
          end
          nrc_ref_acq::remove_image(z_re, z_im, j_re, j_im, size, y_re, y_im);
          nrc_ref_acq::cordic(y_re, y_im, magnitude, angle);
          nrc_ref_acq::cordic(z_re, z_im, plain_magnitude, plain_angle);

          ideal = $atan2(ideal_im, ideal_re) * 65536.0 / (2.0 * pi);
          error = real'(angle) - ideal;
          error -= 65536.0 * $floor(error / 65536.0 + 0.5);
          check(error < 40.0 && error > -40.0, $sformatf(
                "image removal, zone %0d, N %0d, phase %.3f: angle %0d, ideal %.1f",
                zones[z],
                size,
                start_phase,
                angle,
                ideal
                ));
          error = real'(plain_angle) - ideal;
          error -= 65536.0 * $floor(error / 65536.0 + 0.5);
          if (error > 40.0 || error < -40.0) image_hurts++;

          expected_magnitude = growth * 50.0 * (127.0 * 127.0 * size * size
              - real'(j_re * j_re + j_im * j_im)) / 4096.0;
          check(abs_real(real'(magnitude) - expected_magnitude) < 0.02 * expected_magnitude,
                $sformatf(
                "image removal, zone %0d, N %0d: magnitude %0d, expected %.0f",
                zones[z],
                size,
                magnitude,
                expected_magnitude
                ));
        end
      end
    end
    check(image_hurts > 0, "image removal: no case where the image moves the angle");

    // 24-bit limits
    begin
      longint y_re;
      longint y_im;
      nrc_ref_acq::remove_image(longint'(1) << 30, -(longint'(1) << 30), 0, 0, 32, y_re, y_im);
      check(y_re == 'h7F_FFFF && y_im == -'h80_0000, "image removal saturates at 24 bits");
    end
  endtask

  typedef struct {
    int     psi[$];
    longint magnitude[$];
    bit     first_of_search;
    int     expected;
  } skip_case_t;

  // Expected values below were worked out by hand from the fit formulas.
  task automatic check_fit();
    int     psi      [$];
    longint sigma;
    int     psi_load;
    longint slope    [5] = '{65536, 16384, 6554, 3277, 1872};
    longint mean     [5] = '{32768, 21845, 16384, 13107, 10923};

    for (int w = 2; w <= 6; w++) begin
      check(nrc_ref_acq::fit_slope_weight(w) == slope[w-2], $sformatf("RW for W = %0d", w));
      check(nrc_ref_acq::fit_mean_weight(w) == mean[w-2], $sformatf("VW for W = %0d", w));
    end

    psi = '{100, 300, 500};
    nrc_ref_acq::fit(psi, 16, 0, 112, 0, sigma, psi_load);
    check(sigma == 200 && psi_load == 1399, $sformatf(
          "rising fit: sigma %0d, psi %0d", sigma, psi_load));

    psi = '{'h0010, 'hFF10, 'hFE10, 'hFD10};
    nrc_ref_acq::fit(psi, 32, 800, 1000, 0, sigma, psi_load);
    check(sigma == -257 && psi_load == 64075, $sformatf(
          "falling fit across zero: sigma %0d, psi %0d", sigma, psi_load));

    psi = '{65000, 500};
    nrc_ref_acq::fit(psi, 16, 64, 200, 0, sigma, psi_load);
    check(sigma == 1036 && psi_load == 7752, $sformatf(
          "two-window fit: sigma %0d, psi %0d", sigma, psi_load));

    psi = '{0, 10, 20, 30, 40};
    nrc_ref_acq::fit(psi, 16, 0, 100, 0, sigma, psi_load);
    check(sigma == 10 && psi_load == 56, $sformatf(
          "five-window fit: sigma %0d, psi %0d", sigma, psi_load));

    psi = '{1234, 1234, 1234, 1234, 1234, 1234};
    nrc_ref_acq::fit(psi, 32, 0, 5000, 0, sigma, psi_load);
    check(sigma == 0 && psi_load == 1234, "flat fit");

    // window 0 left out but kept as the angle origin
    psi = '{5000, 100, 300};
    nrc_ref_acq::fit(psi, 16, 0, 112, 1, sigma, psi_load);
    check(sigma == 200 && psi_load == 1200, $sformatf(
          "fit without window 0: sigma %0d, psi %0d", sigma, psi_load));
    nrc_ref_acq::fit(psi, 16, 0, 112, 0, sigma, psi_load);
    check(sigma == -2350 && psi_load == 54411, $sformatf(
          "same windows with window 0: sigma %0d, psi %0d", sigma, psi_load));
    psi = '{'hF000, 'hFF00, 'h0100, 'h0300, 'h0500};
    nrc_ref_acq::fit(psi, 32, 800, 1100, 1, sigma, psi_load);
    check(sigma == 512 && psi_load == 3776, $sformatf(
          "four of five windows across zero: sigma %0d, psi %0d", sigma, psi_load));

    // magnitude test 8·(W-2)·mag_0 < 7·R, angle test Q > 512·(W-2)·(W-3) with
    // (W-2)·mag_0 < R, both only for a first window of a search
    begin
      skip_case_t skips[$] = '{
          '{'{0, 0, 0, 0}, '{87, 100, 100, 5}, 1, 1},
          '{'{0, 0, 0, 0}, '{88, 100, 100, 5}, 1, 0},
          '{'{0, 0, 0, 0}, '{87, 100, 100, 100000}, 1, 1},
          '{'{0, 0, 0, 0}, '{88, 100, 100, 100000}, 1, 0},
          '{'{0, 0, 0, 0}, '{87, 100, 100, 5}, 0, 0},
          '{'{0, 0, 0}, '{99, 114, 0}, 1, 1},
          '{'{0, 0, 0}, '{100, 114, 0}, 1, 0},
          '{'{0, 0, 0}, '{0, 0, 0}, 1, 0},
          '{'{0, 0}, '{0, 1000}, 1, 0},
          '{'{0, 'hFDA8, 'hFF9C, 'h7000}, '{99, 100, 100, 100}, 1, 1},
          '{'{0, 'hFDA8, 'hFF9C, 'h7000}, '{100, 100, 100, 100}, 1, 0},
          '{'{0, 'hFDA8, 'hFF9C, 'h7000}, '{99, 100, 100, 100}, 0, 0},
          '{'{0, 'hFDCE, 'hFF9C, 'h7000}, '{99, 100, 100, 100}, 1, 0},
          '{'{1000, 0, 0, 0, 'h7000}, '{99, 100, 100, 100, 100}, 1, 0},
          '{'{1030, 0, 0, 0, 'h7000}, '{99, 100, 100, 100, 100}, 1, 1},
          '{'{1030, 0, 0, 0, 'h7000}, '{99, 100, 101, 99, 0}, 1, 1},
          '{'{1030, 0, 0, 0, 'h7000}, '{100, 100, 101, 99, 50}, 1, 0},
          '{'{'h0010, 'hFBF0, 'hFBF0, 'hFBF0, 0}, '{99, 100, 100, 100, 100}, 1, 1},
          '{'{5000, 0, 0}, '{99, 100, 100}, 1, 0}
      };
      foreach (skips[i]) begin
        int left_out = nrc_ref_acq::first_left_out(
            skips[i].psi, skips[i].magnitude, skips[i].first_of_search
        );
        check(left_out == skips[i].expected, $sformatf(
              "window 0 of angles %p, magnitudes %p, first %0d: left out %0d",
              skips[i].psi,
              skips[i].magnitude,
              skips[i].first_of_search,
              left_out
              ));
      end
    end

    // 100/65536 cycles per 16-sample window at 2.0 samples per bit
    check(nrc_ref_acq::freq_add(32'h80_0000, 100, 16) == -1638400, "frequency from the slope");
    check(nrc_ref_acq::freq_add(32'h80_0000, -100, 32) == 819200, "frequency, 32-sample windows");
    check(nrc_ref_acq::bit_offset('hA000, 'h1000, 'h12_3456) == 'hF730, "bit offset");
  endtask

  // ===========================================================================
  // Closed-loop medium, a raised-cosine PR4 signal on a written bit grid
  // ===========================================================================
  class rc_track;
    real origin;
    real period;
    real from_time;
    real to_time;
    real amplitude;
    bit nrz[$];
    bit data[$];

    function new(real origin, real period);
      this.origin = origin;
      this.period = period;
      from_time = origin;
      to_time = 1.0e12;
      amplitude = 8.0;
    endfunction

    static function real pulse(real x);
      real pi = 3.14159265358979323846;
      real beta = 0.3;
      real rolloff = 2.0 * beta * x;
      real sinc;
      if (x > -1.0e-9 && x < 1.0e-9) return 1.0;
      sinc = $sin(pi * x) / (pi * x);
      if (rolloff * rolloff > 0.999999 && rolloff * rolloff < 1.000001) return sinc * pi / 4.0;
      return sinc * $cos(pi * beta * x) / (1.0 - rolloff * rolloff);
    endfunction

    function int level(int j);
      if (j < 0 || j >= nrz.size()) return -1;
      return nrz[j] ? 1 : -1;
    endfunction

    function real value(real t);
      real x;
      real total = 0.0;
      int  centre;
      if (t < from_time || t >= to_time) return 0.0;
      x = (t - origin) / period;
      centre = int'($floor(x));
      for (int j = centre - 24; j <= centre + 25; j++) begin
        if (j < 0 || j > nrz.size() + 2) continue;
        total += real'(level(j) - level(j - 2)) * pulse(x - real'(j));
      end
      return amplitude * total;
    endfunction

    // preamble written as NRZ, the rest through the 1+D^2 precoder
    function void write_preamble(int bits);
      for (int i = 0; i < bits; i++) nrz.push_back((i % 4) < 2);
    endfunction

    function void write_bit(bit d);
      int n = nrz.size();
      nrz.push_back(d ^ ((n >= 2) ? nrz[n-2] : 1'b0));
    endfunction

    function void write_mark(logic [31:0] mark, int length);
      for (int i = length - 1; i >= 0; i--) write_bit(mark[i]);
    endfunction

    function void write_data(int bits, bit keep);
      repeat (bits) begin
        bit d = 1'($urandom_range(1));
        if (keep) data.push_back(d);
        write_bit(d);
      end
    endfunction

    // position in samples to bit-grid error in bits, within half a bit
    function real bit_error(real position);
      real x = (position - origin) / period;
      return x - $floor(x + 0.5);
    endfunction

    function real time_of(int j);
      return origin + real'(j) * period;
    endfunction
  endclass

  localparam logic [31:0] Mark = 32'h0000_B38F;
  localparam real StepUnit = 4194304.0;

  rc_track tracks      [$];
  int      codes       [$];
  real     medium_gain;
  real     noise_from;
  longint  driven;

  function automatic real zone_period(int zone);
    return real'(nrc_model::zone_step_reset(zone)) / StepUnit;
  endfunction

  function automatic void start_medium();
    model = new();
    model.log_words = 1;
    model.trace_enable = 1;
    tracks.delete();
    codes.delete();
    medium_gain = 1.0;
    noise_from = 1.0e12;
    driven = 0;
  endfunction

  // AFE: word w sees the code shown after edge w - 4
  function automatic logic [47:0] medium_word(longint w);
    logic [47:0] adc;
    int          code = (w >= 4) ? codes[w-4] : 128;
    real         gain = medium_gain * $pow(2.0, (real'(code) - 128.0) / 32.0);
    for (int k = 0; k < 8; k++) begin
      real t = real'(8 * w + k);
      real value = 0.0;
      int  sample;
      foreach (tracks[i]) value += tracks[i].value(t);
      if (t >= noise_from) value = real'($urandom_range(63)) - 32.0;
      sample = int'($floor(value * gain + 0.5));
      if (sample > 31) sample = 31;
      if (sample < -32) sample = -32;
      adc[6*k+:6] = 6'(sample);
    end
    return adc;
  endfunction

  task automatic drive_medium(longint count, bit read_gate, bit servo_gate);
    repeat (count) begin
      model.step(medium_word(driven), read_gate, servo_gate);
      codes.push_back(int'(model.vga_code()));
      driven++;
      #1;
    end
  endtask

  // Window magnitude for a hit, about a quarter of a clean preamble at U = 8
  function automatic int hit_threshold(int size);
    return 20 * size * 127 * 127 * size / 4096;
  endfunction

  // zone in loop mode, PR4 with U = 8 and identity taps, 1+D^2
  function automatic void setup_loop(int zone, bit win32, int count, int thresh,
                                     logic [31:0] acq_gains, logic [31:0] trk_gains,
                                     int delay_words = 0);
    int unsigned block = 'h100 + 32 * zone;
    model.reg_write('h004, 32'h0000_0400 | zone);
    model.reg_write('h010, 32'h0008_0701);
    model.reg_write('h014, Mark);
    model.reg_write('h02C, 64);
    model.reg_write(block + 'h4,
                    32'h80 | (32'(win32) << 8) | (32'(count) << 12) |
                    (32'(count) << 16) | (32'(delay_words) << 24));
    model.reg_write(block + 'hC, acq_gains);
    model.reg_write(block + 'h10, trk_gains);
    model.reg_write(block + 'h14, thresh);
  endfunction

  function automatic real first_bit_error(rc_track track, nrc_word_obs_t entry);
    return track.bit_error(8.0 * real'(entry.word) + real'(entry.phase) / StepUnit);
  endfunction

  function automatic real abs_real(real value);
    return (value < 0.0) ? -value : value;
  endfunction

  // data bits of the packets in model.beats, with the packet outcome
  function automatic void packet_bits(int packet, output bit bits[$], output bit bad,
                                      output int cause);
    int seen = 0;
    bits.delete();
    bad   = 0;
    cause = 0;
    foreach (model.beats[i]) begin
      nrc_exp_beat_t beat = model.beats[i];
      if (seen == packet) begin
        for (int lane = 0; lane < 8; lane++) begin
          if (beat.keep[lane]) bits.push_back(beat.data[8*lane+7]);
        end
        if (beat.last) begin
          bad   = beat.bad;
          cause = beat.cause;
        end
      end
      if (beat.last) seen++;
    end
  endfunction

  function automatic int packets_in_model();
    int count = 0;
    foreach (model.beats[i]) count += model.beats[i].last;
    return count;
  endfunction

  // ===========================================================================
  // Load from a noiseless preamble
  // ===========================================================================
  // The image removal is exact only at the reference frequency, so the bound
  // keeps the whole image for offset tones. ADC rounding adds phase noise
  // (three sigma here). The fit carries the window error into the slope and
  // out to the load word.
  function automatic void fit_bounds(int zone, real period, int size, int count, longint distance,
                                     output real phase_bound, output real step_bound);
    real pi = 3.14159265358979323846;
    real both = 1.0 / (4.0 * period) + real'(16 + zone) / 128.0;
    real image = abs_real($sin(pi * size * both) / $sin(pi * both)) / real'(size);
    real amplitude = 4.0 * 8.0 * 2.0 * $sqrt(2.0);
    real rounding = 3.0 * (4.0 / $sqrt(12.0)) / (amplitude * $sqrt(real'(size) / 2.0));
    real window = ($asin((image < 1.0) ? image : 1.0) + rounding) / (2.0 * pi);
    real spread = 0.0;
    real slope;

    for (int m = 0; m < count; m++) spread += abs_real(real'(2 * m - count + 1));
    slope = 6.0 * spread / real'(count * (count * count - 1));
    phase_bound = 4.0 * window * (1.0 + slope * real'(distance) / real'(size)) + 0.01;
    step_bound = 4.0 * period * period * window * slope / real'(size) + 0.0002;
  endfunction

  // With lead >= 0 the preamble starts that many samples into the first
  // window instead of before the start word, and skip is the expected choice
  // of the fit.
  task automatic check_preamble_load(int zone, bit win32, int count, real offset, real fraction,
                                     int preamble_bits, int delay_words = 0, int lead = -1,
                                     int skip = 0);
    real period = zone_period(zone) * (1.0 + offset);
    int size = win32 ? 32 : 16;
    int start = 40;
    longint last_window_word = start + count * size / 8;
    longint load_slot = last_window_word + 12;
    longint load_word = load_slot - delay_words;
    string label;
    rc_track track;
    nrc_load_t load;
    real error;
    real step_error;
    real freq_error;
    int thresh = hit_threshold(size);
    longint read_end;
    real bias;
    real phase_bound;
    real step_bound;
    longint distance;

    label = $sformatf(
        "zone %0d, %0d windows of %0d, offset %.4f, phase %.2f, delay %0d",
        zone,
        count,
        size,
        offset,
        fraction,
        delay_words
    );
    if (lead >= 0) label = {label, $sformatf(", lead %0d", lead)};
    start_medium();
    setup_loop(zone, win32, count, thresh, 0, 0, delay_words);
    if (lead >= 0) track = new(8.0 * (start + 1) + real'(lead) + fraction * period, period);
    else track = new(8.0 * start - (4.0 + fraction) * period, period);
    track.write_preamble(preamble_bits);
    track.write_mark(Mark, 16);
    track.write_data(600, 1);
    tracks.push_back(track);

    drive_medium(start, 0, 0);
    drive_medium(int'((preamble_bits + 600) * period / 8.0), 1, 0);
    read_end = driven;
    drive_medium(20, 0, 0);

    check(model.loads.size() == 1, $sformatf("%s: %0d loads", label, model.loads.size()));
    if (model.loads.size() == 0) return;
    load = model.loads[0];
    check(load.word == load_word && load.slot == load_slot && !load.held, $sformatf(
          "%s: load on word %0d in slot %0d, expected %0d", label, load.word, load.slot, load_word
          ));
    check(load.windows == count && load.skip == skip, $sformatf(
          "%s: fit of %0d windows leaving out %0d", label, load.windows, load.skip));
    check(model.delay() == delay_words && model.reg_read('h080) >> 12 == delay_words, $sformatf(
          "%s: delay in use %0d", label, model.delay()));

    // slot states from the window arithmetic
    for (longint t = start - 1; t < read_end; t++) begin
      nrc_word_obs_t entry = model.word_log[t];
      int expected = StateTrack;
      if (t < start + delay_words) expected = StateIdle;
      else if (t < load_slot) expected = StateSearch;
      else if (t <= load_slot + 1) expected = StateLoad;
      else if (entry.first_bit < load.first_bit + 256) expected = StateAcquire;
      check(entry.state == expected && entry.word == t - ((t < start) ? 0 : delay_words), $sformatf(
            "%s: slot %0d holds word %0d in state %0d, expected %0d",
            label,
            t,
            entry.word,
            entry.state,
            expected
            ));
    end

    // phase of the first loaded bit and the loaded frequency
    bias = 4.0 * real'(Pr4Required - int'('hA000)) / 65536.0;
    distance = 8 * (load_word - start - 1) - size * skip - size * (count - skip) / 2;
    fit_bounds(zone, period, size, count - skip, (distance < 0) ? -distance : distance, phase_bound,
               step_bound);
    error = first_bit_error(track, model.word_log[load_slot]);
    step_error = real'(model.word_log[load_slot+1].step) / StepUnit - period;
    freq_error = (real'(load.freq_add) / 1073741824.0) - (period - zone_period(zone));
    $display("[tb_model] load %s: phase error %.4f bit (bound %.4f), step error %.5f (bound %.5f)",
             label, error - bias, phase_bound, step_error, step_bound);
    check(load.required == Pr4Required, $sformatf("%s: required phase 0x%h", label, load.required));
    check(abs_real(error - bias) < phase_bound, $sformatf(
          "%s: loaded phase off by %.4f bit", label, error - bias));
    check(load.step == nrc_model::zone_step_reset(zone), $sformatf(
          "%s: load word at step 0x%h", label, load.step));
    check(abs_real(step_error) < step_bound, $sformatf(
          "%s: step after the load off by %.5f sample", label, step_error));
    check(abs_real(freq_error) < step_bound, $sformatf(
          "%s: loaded frequency off by %.5f sample", label, freq_error));
    check(model.reg_read('h098) == load.phase, $sformatf("%s: LOAD_PHASE", label));
    check(model.reg_read('h09C) == load.magnitude && load.magnitude >= thresh, $sformatf(
          "%s: LOAD_MAG", label));
  endtask

  task automatic check_preamble_loads();
    check_preamble_load(0, 0, 3, 0.0, 0.0, 128);
    check_preamble_load(0, 0, 3, 0.004, 0.37, 128);
    check_preamble_load(0, 0, 2, -0.004, 0.81, 128);
    check_preamble_load(4, 0, 4, 0.003, 0.52, 128);
    check_preamble_load(10, 0, 3, -0.002, 0.13, 128);
    check_preamble_load(15, 0, 3, 0.004, 0.66, 128);
    check_preamble_load(0, 1, 6, 0.004, 0.25, 320);
    check_preamble_load(7, 1, 5, -0.004, 0.91, 400);

    // the delay line moves the load word back, past the centre of the fit
    check_preamble_load(0, 0, 3, 0.003, 0.42, 128, 5);
    check_preamble_load(15, 0, 3, -0.004, 0.18, 128, 12);
    check_preamble_load(8, 0, 9, 0.002, 0.71, 256, 6);
    check_preamble_load(12, 1, 15, -0.003, 0.33, 600, 9);

    // a gate that rises before the preamble leaves a weak first window
    check_preamble_load(0, 0, 4, 0.003, 0.30, 128, 0, 8, 1);
    check_preamble_load(9, 0, 3, -0.002, 0.60, 128, 0, 6, 1);
    check_preamble_load(7, 1, 4, 0.002, 0.40, 256, 3, 12, 1);
    check_preamble_load(15, 0, 4, -0.002, 0.60, 128, 0, 6, 1);

    // a preamble at exactly half a bit loads P = S/2
    begin
      int required = nrc_ref_acq::required_phase(
          '{1, 0, -1, 0}, '{0, 0, 0, 32, 0, 0, 0, 0, 0, 0}, 0
      );
      int rho = nrc_ref_acq::bit_offset(required, (required - 'h2000) & 'hFFFF, 0);
      check(rho == 'h8000 && ((longint'(rho) * 'h80_0000) >> 16) == 'h40_0000,
            "half-bit preamble loads half the step");
    end
  endtask

  // ===========================================================================
  // Load refinement
  // ===========================================================================
  // Least-squares line through d[first] to d[last] in doubles, window m
  // centred on sample origin + size·m + size/2. Returns the line at sample n.
  function automatic real line_at(real d[$], int first, int last, int size, longint origin,
                                  longint n, output real slope);
    real count = real'(last - first + 1);
    real x_mean = 0.0;
    real d_mean = 0.0;
    real sxx = 0.0;
    real sxd = 0.0;
    real centre;
    for (int m = first; m <= last; m++) begin
      x_mean += real'(m) / count;
      d_mean += d[m] / count;
    end
    for (int m = first; m <= last; m++) begin
      sxx += (real'(m) - x_mean) * (real'(m) - x_mean);
      sxd += (real'(m) - x_mean) * (d[m] - d_mean);
    end
    slope  = sxd / sxx;
    centre = real'(origin) + real'(size) * (x_mean + 0.5);
    return d_mean + slope * (real'(n) - centre) / real'(size);
  endfunction

  // Largest error of the fixed-point slope and line against the double ones.
  // RW and VW are rounded to 2^-16, and sigma, mean and the lever term are
  // floored.
  function automatic real line_bound(real d[$], int first, int last, int size, longint origin,
                                     longint n);
    real count = real'(last - first + 1);
    real x_mean = real'(first + last) / 2.0;
    real s1 = 0.0;
    real centre = real'(origin) + real'(size) * (x_mean + 0.5);
    for (int m = first; m <= last; m++) s1 += d[m];
    return 2.0 + abs_real(
        s1
    ) * 0.5 / 65536.0 + slope_bound(
        d, first, last
    ) * abs_real(
        real'(n) - centre
    ) / real'(size);
  endfunction

  function automatic real slope_bound(real d[$], int first, int last);
    real x_mean = real'(first + last) / 2.0;
    real s2 = 0.0;
    for (int m = first; m <= last; m++) s2 += 2.0 * (real'(m) - x_mean) * d[m];
    return 1.0 + abs_real(s2) * 0.5 / 65536.0;
  endfunction

  // fall_word is the first word with the read gate low after the rise, or
  // -1 for a gate held over the whole sector. cut_window, when not
  // negative, is a window after the find that the medium leaves blank.
  task automatic check_refinement(string label, int zone, bit win32, int count, int refine,
                                  real offset, real fraction, int delay_words, int timeout,
                                  longint fall_word, int cut_window, bit expect_refined);
    real                period = zone_period(zone) * (1.0 + offset);
    int                 size = win32 ? 32 : 16;
    int                 used = (refine > 4) ? 4 : refine;
    int                 start = 40;
    int unsigned        block = 'h100 + 32 * zone;
    longint             last_window_word = start + count * size / 8;
    longint             load_slot = last_window_word + 12;
    longint             refine_last_word = last_window_word + used * size / 8;
    longint             refine_slot = refine_last_word + 13;
    longint             refine_word = refine_slot - delay_words;
    longint             load_end = last_window_word + used * size / 8 + 14;
    longint             read_end;
    rc_track            track;
    nrc_load_t          load;
    int unsigned        zone_step = nrc_model::zone_step_reset(zone);
    logic        [31:0] status;

    label = $sformatf("refine %s", label);
    start_medium();
    setup_loop(zone, win32, count, hit_threshold(size), 0, 0, delay_words);
    model.reg_write(block + 'h4, model.reg_read(block + 'h4) | (32'(refine) << 28));
    model.reg_write('h02C, timeout);
    track = new(8.0 * start - (4.0 + fraction) * period, period);
    track.write_preamble(320);
    track.write_mark(Mark, 16);
    track.write_data(400, 1);
    if (cut_window >= 0) track.to_time = 8.0 * (start + 1) + real'(size * cut_window) + 2.0;
    tracks.push_back(track);

    drive_medium(start, 0, 0);
    if (fall_word >= 0) begin
      drive_medium(fall_word - start, 1, 0);
    end else begin
      drive_medium(int'((320 + 416) * period / 8.0), 1, 0);
    end
    read_end = driven;
    drive_medium(20, 0, 0);

    check(model.loads.size() == 1, $sformatf("%s: %0d loads", label, model.loads.size()));
    if (model.loads.size() == 0) return;
    load   = model.loads[0];
    status = model.reg_read('h080);
    check(
        load.slot == load_slot && !load.held && load.refinable == (used > 0), $sformatf(
        "%s: load in slot %0d, held %0d, refinable %0d", label, load.slot, load.held, load.refinable
        ));
    check(load.refined == expect_refined && status[9] == expect_refined && !status[8], $sformatf(
          "%s: refined %0d, STATUS 0x%h", label, load.refined, status));

    // Load up to slot w_e + K·N/8 + 14 after a refinable load, then Acquire
    for (longint t = load_slot; t < read_end + delay_words && t <= load_end + 2; t++) begin
      int expected = StateAcquire;
      if (t <= ((used > 0) ? load_end : load_slot + 1)) expected = StateLoad;
      check(model.word_log[t].state == expected, $sformatf(
            "%s: slot %0d in state %0d, expected %0d", label, t, model.word_log[t].state, expected
            ));
    end
    if (!expect_refined) begin
      if (fall_word < 0 || fall_word + delay_words > refine_slot + 1)
        check(model.word_log[refine_slot].step == model.word_log[load_slot+1].step, $sformatf(
              "%s: step of slot %0d moved without a refinement", label, refine_slot));
      return;
    end

    check(load.refine_slot == refine_slot && load.refine_word == refine_word, $sformatf(
          "%s: refinement in slot %0d on word %0d, expected %0d and %0d",
          label,
          load.refine_slot,
          load.refine_word,
          refine_slot,
          refine_word
          ));
    check(model.refine_history.size() == used && model.find_load.fit_psi.size() == count, $sformatf(
          "%s: %0d windows after the find", label, model.refine_history.size()));
    if (model.refine_history.size() != used) return;

    // refit against a double-precision fit of the same angles
    begin
      real    d                                                [$];
      int     psi_first = model.find_load.fit_psi[0];
      int     skip = model.find_load.skip;
      longint origin = model.find_load.fit_first;
      longint n_r = 8 * refine_word;
      real    slope;
      real    slope_refined;
      real    line;
      real    line_refined;
      real    dpsi;
      real    bound;
      longint square = (longint'(zone_step) * zone_step) >> 20;
      longint kick;
      longint refined_freq;
      longint step_kick;

      foreach (model.find_load.fit_psi[m])
      d.push_back(real'(nrc_sext(model.find_load.fit_psi[m] - psi_first, 16)));
      foreach (model.refine_history[m])
      d.push_back(real'(nrc_sext(model.refine_history[m] - psi_first, 16)));
      line = line_at(d, skip, count - 1, size, origin, n_r, slope);
      line_refined = line_at(d, skip, count + used - 1, size, origin, n_r, slope_refined);
      dpsi = line_refined - line;
      bound = line_bound(d, skip, count - 1, size, origin, n_r) +
          line_bound(d, skip, count + used - 1, size, origin, n_r);
      $display("[tb_model] %s: sigma' %0d (fit %.2f), dpsi %0d (fit %.2f, bound %.2f)", label,
               load.refine_sigma, slope_refined, load.refine_dpsi, dpsi, bound);
      check(abs_real(real'(load.refine_sigma) - slope_refined) <= slope_bound(
            d, skip, count + used - 1), $sformatf(
            "%s: sigma' %0d against %.2f", label, load.refine_sigma, slope_refined));
      if (dpsi > -4000.0 && dpsi < 4000.0)
        check(abs_real(real'(load.refine_dpsi) - dpsi) <= bound, $sformatf(
              "%s: dpsi %0d against %.2f", label, load.refine_dpsi, dpsi));

      // kick, dF' and the steps of slots s_R and s_R + 1
      kick = -((square * load.refine_dpsi) >>> 19);
      refined_freq = -((square * load.refine_sigma) >>> (8 + ((size == 32) ? 5 : 4)));
      step_kick = longint'(zone_step) + (longint'(load.freq_add) >>> 8) + kick;
      check(load.refine_kick == kick && load.freq_refined == refined_freq, $sformatf(
            "%s: kick %0d and dF' %0d, expected %0d and %0d",
            label,
            load.refine_kick,
            load.freq_refined,
            kick,
            refined_freq
            ));
      check(model.word_log[refine_slot].step == nrc_model::clamp_step(step_kick), $sformatf(
            "%s: step 0x%h in slot %0d", label, model.word_log[refine_slot].step, refine_slot));
      check(model.word_log[refine_slot+1].step == nrc_model::clamp_step(
            longint'(zone_step) + (refined_freq >>> 8)), $sformatf(
            "%s: step 0x%h after the refinement", label, model.word_log[refine_slot+1].step));
      check(model.word_log[refine_slot+1].freq == int'(refined_freq), $sformatf(
            "%s: F %0d after the refinement", label, model.word_log[refine_slot+1].freq));
      $display(
          "[tb_model] %s: step error %.5f at the load, %.5f after the refinement, %.5f bit at word %0d",
          label, real'(load.step_after) / StepUnit - period,
          real'(load.refine_step_after) / StepUnit - period, first_bit_error(
          track, model.word_log[refine_slot+1]), refine_word + 1);
    end
  endtask

  task automatic check_refinements();
    // word w_R of zone 0, whose gate event falls in slot s_R
    longint fall_at = 40 + (10 + 4) * 2 + 13 - 5;

    check_refinement("zone 0", 0, 0, 10, 4, 0.003, 0.37, 5, 64, -1, -1, 1);
    check_refinement("zone 7", 7, 0, 7, 2, -0.004, 0.81, 8, 64, -1, -1, 1);
    check_refinement("zone 15", 15, 0, 6, 1, 0.0035, 0.52, 12, 64, -1, -1, 1);
    check_refinement("zone 4, 32-sample windows", 4, 1, 5, 3, -0.002, 0.13, 3, 64, -1, -1, 1);
    check_refinement("REFINE 6 acts as 4", 0, 0, 10, 6, -0.003, 0.66, 5, 64, -1, -1, 1);
    check_refinement("REFINE 0", 0, 0, 10, 0, 0.003, 0.37, 5, 64, -1, -1, 0);

    // the last refinement window against PRE_TIMEOUT
    check_refinement("timeout before the last window", 2, 0, 8, 4, 0.002, 0.25, 4, 11, -1, -1, 0);
    check_refinement("timeout on the last window", 2, 0, 8, 4, 0.002, 0.25, 4, 12, -1, -1, 1);

    // a gate fall in slot s_R drops the refinement, one word later keeps it
    check_refinement("gate falls on w_R", 0, 0, 10, 4, 0.003, 0.37, 5, 64, fall_at, -1, 0);
    check_refinement("gate falls after w_R", 0, 0, 10, 4, 0.003, 0.37, 5, 64, fall_at + 1, -1, 1);

    // a window after the find that misses
    check_refinement("last window blank", 0, 0, 10, 4, 0.003, 0.37, 5, 64, -1, 13, 0);
    check_refinement("first window after the find blank", 0, 0, 10, 4, 0.003, 0.37, 5, 64, -1, 10,
                     0);
  endtask

  // ===========================================================================
  // Phase tracking after a load put a sixteenth of a bit late
  // ===========================================================================
  // KP, EP, KI, EI packed as in ZONE_ACQ and ZONE_TRK, exponents signed
  function automatic logic [31:0] loop_gains(int kp, int ep, int ki, int ei);
    return ((32'(ei) & 31) << 24) | (32'(ki) << 16) | ((32'(ep) & 31) << 8) | 32'(kp);
  endfunction

  // M·k·2^-e rounded down and limited to a signed width, in reals so that it
  // does not share the shift and saturation code of the model
  function automatic longint gain_term(longint phase_sum, int k, logic [4:0] e, int bits);
    real exponent = e[4] ? real'(int'(e) - 32) : real'(int'(e));
    real value = $floor(real'(phase_sum) * real'(k) * $pow(2.0, -exponent));
    real limit = $pow(2.0, bits - 1);
    if (value > limit - 1.0) value = limit - 1.0;
    if (value < -limit) value = -limit;
    return longint'(value);
  endfunction

  localparam logic [31:0] AcqGains = loop_gains(255, 0, 255, 0);
  localparam logic [31:0] TrkGains = loop_gains(128, 0, 128, 0);

  task automatic run_tracking(logic [31:0] acq_gains, logic [31:0] trk_gains, real offset,
                              output real initial_error, output real final_error);
    real       period = zone_period(0) * (1.0 + offset);
    int        start = 30;
    int        data_words;
    rc_track   track;
    nrc_load_t load;
    longint    last_word;
    int        words_counted = 0;

    start_medium();
    setup_loop(0, 0, 3, hit_threshold(16), acq_gains, trk_gains);
    model.reg_write('h03C, 'h400);
    track = new(8.0 * start - 4.4 * period, period);
    track.write_preamble(128);
    track.write_mark(Mark, 16);
    track.write_data(4000, 1);
    tracks.push_back(track);

    data_words = int'(3900 * period / 8.0);
    drive_medium(start, 0, 0);
    drive_medium(data_words, 1, 0);
    last_word = driven - 1;
    drive_medium(20, 0, 0);

    initial_error = 1.0;
    final_error   = 1.0;
    if (model.loads.size() != 1) return;
    load = model.loads[0];
    initial_error = first_bit_error(track, model.word_log[load.word]);
    final_error = 0.0;
    for (longint w = last_word - 100; w < last_word; w++) begin
      final_error += abs_real(first_bit_error(track, model.word_log[w]));
      words_counted++;
    end
    final_error /= words_counted;
  endtask

  task automatic check_tracking();
    real initial_error;
    real final_error;
    real idle_initial;
    real idle_final;

    run_tracking(0, 0, 0.0, idle_initial, idle_final);
    run_tracking(AcqGains, TrkGains, 0.002, initial_error, final_error);
    $display("[tb_model] tracking: %.4f bit at the load, %.4f at the end (%.4f without gains)",
             initial_error, final_error, idle_final);
    check(abs_real(initial_error - 0.0625) < 0.03, $sformatf(
          "load a sixteenth of a bit late is %.4f bit off", initial_error));
    check(idle_final > 0.04, $sformatf("phase error without loop gains fell to %.4f", idle_final));
    check(final_error < 0.02 && final_error < abs_real(initial_error) / 2.0, $sformatf(
          "phase error went from %.4f to %.4f bit", initial_error, final_error));
  endtask

  // ===========================================================================
  // Loss of lock on an input that turns to noise
  // ===========================================================================
  task automatic check_loss_of_lock();
    real       period = zone_period(0);
    int        start = 30;
    int        lock_words = 8;
    int        thresh = 100;
    int        levels                  [$];
    rc_track   track;
    nrc_load_t load;
    longint    group_last = -1;
    longint    expected = -1;
    longint    error_of_word           [longint];
    int        count = 0;
    longint    sum = 0;
    bit        bits                    [$];
    bit        bad;
    int        cause;
    int        wrong = 0;

    start_medium();
    setup_loop(0, 0, 3, hit_threshold(16), AcqGains, TrkGains);
    model.reg_write('h020, 2000);
    model.reg_write('h034, lock_words);
    model.reg_write('h038, thresh);
    track = new(8.0 * start - 4.4 * period, period);
    track.write_preamble(128);
    track.write_mark(Mark, 16);
    track.write_data(2000, 1);
    track.write_data(40, 0);
    tracks.push_back(track);
    noise_from = track.time_of(128 + 16 + 1200);

    drive_medium(start, 0, 0);
    drive_medium(int'((128 + 16 + 2080) * period / 8.0), 1, 0);
    drive_medium(100, 0, 0);

    // slicer levels of PR4
    levels = '{-2, 0, 2};
    foreach (model.trace_z[j]) begin
      int z = model.trace_z[j];
      int c = levels[0];
      int e;
      for (int i = 1; i < 3; i++) if (2 * z >= 8 * (levels[i-1] + levels[i])) c = levels[i];
      e = z - 8 * c;
      if (!error_of_word.exists(model.trace_word[j])) error_of_word[model.trace_word[j]] = 0;
      error_of_word[model.trace_word[j]] += (e < 0) ? -e : e;
    end

    // groups of active Track words from the first word at ACQ_BITS after the load
    check(model.loads.size() == 1, "loss of lock: one load");
    if (model.loads.size() != 1) return;
    load = model.loads[0];
    foreach (model.word_log[w]) begin
      nrc_word_obs_t entry = model.word_log[w];
      if (w < load.word || !entry.read_gate || entry.servo_gate) continue;
      if (entry.first_bit < load.first_bit + 256) continue;
      if (error_of_word.exists(w)) sum += error_of_word[w];
      count++;
      if (count == lock_words) begin
        if (sum > thresh) begin
          group_last = w;
          break;
        end
        count = 0;
        sum   = 0;
      end
    end
    check(group_last >= 0, "loss of lock: no group over the threshold");
    if (group_last < 0) return;
    expected = model.word_log[group_last+9].first_bit;
    check(8.0 * (group_last + 1) > noise_from && 8.0 * (group_last - 2 * lock_words) < noise_from,
          $sformatf(
          "loss of lock: group ending on word %0d is not where the noise starts", group_last));
    check(model.lock_events.size() == 1 && model.lock_events[0] == expected, $sformatf(
          "loss of lock at %0d, expected %0d",
          (model.lock_events.size() > 0) ? model.lock_events[0] : -1,
          expected
          ));

    check(model.reg_read('h0A0) == 32'h0B, $sformatf(
          "loss of lock: IRQ_STATUS 0x%h", model.reg_read('h0A0)));

    packet_bits(0, bits, bad, cause);
    check(bits.size() == 2000 && bad && cause == CauseLossOfLock, $sformatf(
          "loss of lock: packet of %0d bits, bad %0d, cause %0d", bits.size(), bad, cause));
    for (int j = 0; j < 1100 && j < bits.size(); j++) wrong += bits[j] != track.data[j];
    check(wrong == 0, $sformatf("loss of lock: %0d wrong bits before the noise", wrong));
  endtask

  // ===========================================================================
  // Preamble timeout
  // ===========================================================================
  function automatic void check_timeout_packet(int packet, string label);
    bit bits[$];
    bit bad;
    int cause;
    int first = 0;
    int seen = 0;

    check(packets_in_model() > packet, $sformatf("%s: %0d packets", label, packets_in_model()));
    if (packets_in_model() <= packet) return;
    packet_bits(packet, bits, bad, cause);
    foreach (model.beats[i]) begin
      if (seen == packet) begin
        first = i;
        break;
      end
      seen += model.beats[i].last;
    end
    check(
        bits.size() == 0 && bad && cause == CauseNoPreamble && model.beats[first].sop
          && model.beats[first].last && model.beats[first].keep == 0,
        $sformatf("%s: packet of %0d bits, bad %0d, cause %0d", label, bits.size(), bad, cause));
  endfunction

  task automatic check_search_states(string label, longint first, longint last);
    for (longint w = first; w <= last + 1; w++) begin
      int expected = (w <= last) ? StateSearch : StateIdle;
      check(model.word_log[w].state == expected, $sformatf(
            "%s: word %0d in state %0d, expected %0d", label, w, model.word_log[w].state, expected
            ));
    end
  endtask

  task automatic check_no_preamble();
    int     start = 20;
    longint late_start;

    // five windows of two words after the start word, and the end in slot
    // start + 10 + 12
    start_medium();
    setup_loop(0, 0, 3, 'hFF_FFFF, 0, 0);
    model.reg_write('h02C, 5);
    drive_medium(start, 0, 0);
    for (int w = start; w < start + 60; w++) begin
      drive_medium(1, 1, 0);
      check(model.attempt_open() == (w < start + 22), $sformatf(
            "timeout: attempt open %0d after word %0d", model.attempt_open(), w));
      if (w == start + 4) begin
        check(model.reg_read('h080) == 32'h21, $sformatf(
              "STATUS in Search is 0x%h", model.reg_read('h080)));
      end
    end
    check_search_states("timeout", start, start + 21);
    check(packets_in_model() == 1, $sformatf("timeout: %0d packets", packets_in_model()));
    check_timeout_packet(0, "timeout");

    // PRE_TIMEOUT of zero acts as one window
    drive_medium(10, 0, 0);
    model.reg_write('h02C, 0);
    late_start = driven;
    drive_medium(20, 1, 0);
    check_search_states("zero timeout", late_start, late_start + 13);
    check_timeout_packet(1, "zero timeout");

    // a timeout long after the sync window is still a missing preamble
    drive_medium(10, 0, 0);
    model.reg_write('h02C, 100);
    late_start = driven;
    drive_medium(260, 1, 0);
    drive_medium(40, 0, 0);
    check(packets_in_model() == 3, $sformatf("late timeout: %0d packets", packets_in_model()));
    check_search_states("late timeout", late_start, late_start + 211);
    check_timeout_packet(2, "late timeout");
  endtask

  // A sector without a preamble hit, sampled on its bit centres by the
  // flywheel, so its mark lies inside the sync window.
  task automatic run_unfound_preamble(int timeout, int read_bits);
    real     period = zone_period(0);
    int      start = 30;
    rc_track track;

    start_medium();
    setup_loop(0, 0, 3, 'hFF_FFFF, 0, 0);
    model.reg_write('h020, 600);
    model.reg_write('h02C, timeout);
    drive_medium(start, 0, 0);
    track = new(8.0 * start + real'(model.nco_phase()) / StepUnit - 4.0 * period, period);
    track.write_preamble(128);
    track.write_mark(Mark, 16);
    track.write_data(600, 1);
    track.write_data(40, 0);
    tracks.push_back(track);
    drive_medium(int'((4 + read_bits) * period / 8.0), 1, 0);
    drive_medium(100, 0, 0);
  endtask

  task automatic check_timeout_with_mark();
    bit bits[$];
    bit bad;
    int cause;
    int wrong = 0;

    // without a found index the mark in the window does not count, so the
    // gate falling after the window gives a sync miss
    run_unfound_preamble(255, 128 + 16 + 300);
    check(model.loads.size() == 0 && packets_in_model() == 1, $sformatf(
          "unfound preamble: %0d loads, %0d packets", model.loads.size(), packets_in_model()));
    packet_bits(0, bits, bad, cause);
    check(bits.size() == 0 && bad && cause == CauseSyncMiss && model.beats.size() == 1, $sformatf(
          "unfound preamble: %0d bits, cause %0d", bits.size(), cause));

    // and falling inside the window a cut-short one
    run_unfound_preamble(255, 100);
    packet_bits(0, bits, bad, cause);
    check(packets_in_model() == 1 && bits.size() == 0 && bad && cause == CauseReadEarly, $sformatf(
          "unfound preamble, cut short: %0d bits, cause %0d", bits.size(), cause));

    // the same sector with a timeout gives only the timeout packet
    run_unfound_preamble(40, 128 + 16 + 300);
    check(packets_in_model() == 1, $sformatf(
          "timeout after the mark: %0d packets", packets_in_model()));
    check_timeout_packet(0, "timeout after the mark");
  endtask

  // ===========================================================================
  // Split sector, resumed at a new phase with a phase-only load
  // ===========================================================================
  task automatic check_split_sector(int zone, int delay_words, int split, int sector,
                                    int resume_count);
    real     period = zone_period(zone) * 1.003;
    int      start = 30;
    int      servo_word = start + int'((128 + 16 + split + 100) * period / 8.0);
    int      resume_word = servo_word + 25;
    int      second = sector - split;
    int      first_beats = (split + 7) / 8;
    int      second_beats = (second + 7) / 8;
    string   label = $sformatf("split in zone %0d at %0d of %0d", zone, split, sector);
    rc_track first_part;
    rc_track second_part;
    bit      bits                                                                      [$];
    bit      bad;
    int      cause;
    int      wrong = 0;
    real     error;

    start_medium();
    setup_loop(zone, 0, 3, hit_threshold(16), AcqGains, TrkGains, delay_words);
    model.reg_write('h104 + 32 * zone,
                    32'h0000_3080 | (32'(resume_count) << 16) | (32'(delay_words) << 24));
    model.reg_write('h020, sector);
    model.reg_write('h024, split);

    first_part = new(8.0 * start - 4.4 * period, period);
    first_part.write_preamble(128);
    first_part.write_mark(Mark, 16);
    first_part.write_data(split, 1);
    first_part.write_data(120, 0);
    first_part.to_time = 8.0 * servo_word;
    second_part = new(8.0 * resume_word - 3.7 * period, period);
    second_part.write_preamble(128 + 16 * resume_count);
    second_part.write_mark(Mark, 16);
    second_part.write_data(second, 1);
    second_part.write_data(40, 0);
    tracks.push_back(first_part);
    tracks.push_back(second_part);

    drive_medium(start, 0, 0);
    drive_medium(servo_word - start, 1, 0);
    drive_medium(resume_word - servo_word, 1, 1);
    drive_medium(int'((128 + 16 * resume_count + 16 + second + 40) * period / 8.0), 1, 0);
    drive_medium(100, 0, 0);

    check(packets_in_model() == 1, $sformatf("%s: %0d packets", label, packets_in_model()));
    packet_bits(0, bits, bad, cause);
    check(bits.size() == sector && !bad, $sformatf(
          "%s: %0d bits, bad %0d, cause %0d", label, bits.size(), bad, cause));
    for (int j = 0; j < bits.size(); j++) begin
      wrong += bits[j] != ((j < split) ? first_part.data[j] : second_part.data[j-split]);
    end
    check(wrong == 0, $sformatf("%s: %0d wrong bits", label, wrong));

    // the pre-wedge beat leaves with its live lanes, the second part starts
    // a new beat
    check(model.beats.size() == first_beats + second_beats, $sformatf(
          "%s: %0d beats", label, model.beats.size()));
    foreach (model.beats[i]) begin
      bit         last = i == first_beats + second_beats - 1;
      logic [7:0] keep = 8'hFF;
      if (i == first_beats - 1) keep = 8'hFF >> (7 - (split - 1) % 8);
      if (last) keep = 8'hFF >> (7 - (second - 1) % 8);
      check(
          model.beats[i].keep == keep && model.beats[i].last == last &&
            model.beats[i].sop == (i == 0),
          $sformatf(
          "%s: beat %0d has TKEEP 0x%h, last %0d",
          label,
          i,
          model.beats[i].keep,
          model.beats[i].last
          ));
    end

    check(model.loads.size() == 2, $sformatf("%s: %0d loads", label, model.loads.size()));
    if (model.loads.size() != 2) return;
    check(
        !model.loads[0].held && model.loads[1].held && model.loads[1].resume &&
          model.loads[1].step_after == model.loads[1].step && model.loads[1].windows ==
          resume_count,
        $sformatf("%s: resume load is not phase only", label));
    check(model.loads[1].word == resume_word + 2 * resume_count + 12 - delay_words, $sformatf(
          "%s: resume load on word %0d", label, model.loads[1].word));
    for (int t = servo_word + delay_words; t < resume_word + delay_words; t++) begin
      check(model.word_log[t].state == StateWedge && !model.word_log[t].active, $sformatf(
            "%s: slot %0d not in Wedge", label, t));
    end
    error = first_bit_error(second_part, model.word_log[model.loads[1].slot]);
    check(abs_real(error) < 0.03, $sformatf("%s: resumed phase off by %.4f bit", label, error));
  endtask

  // ===========================================================================
  // Mark guard after a loop-mode find
  // ===========================================================================
  // Zone 0 with SYNC_WIN.LO at zero, so that only the guard keeps the search
  // off the bits after the found index. With split set the guarded part is
  // the second one, after the resume. Returns the found index of that part
  // and the written bit that the NCO places there.
  task automatic guard_run(bit split, int preamble_bits, bit zero_data, output longint found,
                           output longint written);
    real           period = zone_period(0) * 1.002;
    int            start = 40;
    int            servo_word = start + int'((128 + 16 + 200 + 100) * period / 8.0);
    int            resume_word = servo_word + 25;
    rc_track       track;
    nrc_load_t     load;
    nrc_word_obs_t entry;
    real           position;

    start_medium();
    setup_loop(0, 0, 3, hit_threshold(16), AcqGains, TrkGains);
    model.reg_write('h01C, 32'h0100_0000);
    model.reg_write('h020, split ? 500 : 300);
    model.reg_write('h024, split ? 200 : 0);

    if (split) begin
      rc_track first_part = new(8.0 * start - 4.4 * period, period);
      first_part.write_preamble(128);
      first_part.write_mark(Mark, 16);
      first_part.write_data(200, 1);
      first_part.write_data(120, 0);
      first_part.to_time = 8.0 * servo_word;
      tracks.push_back(first_part);
      track = new(8.0 * resume_word - 3.7 * period, period);
    end else begin
      track = new(8.0 * start - 4.4 * period, period);
    end
    track.write_preamble(preamble_bits);
    track.write_mark(Mark, 16);
    if (zero_data) begin
      repeat (300) begin
        track.data.push_back(0);
        track.write_bit(0);
      end
    end else begin
      track.write_data(300, 1);
    end
    track.write_data(40, 0);
    tracks.push_back(track);

    drive_medium(start, 0, 0);
    if (split) begin
      drive_medium(servo_word - start, 1, 0);
      drive_medium(resume_word - servo_word, 1, 1);
    end
    drive_medium(int'((preamble_bits + 16 + 340) * period / 8.0), 1, 0);
    drive_medium(100, 0, 0);

    found = -1;
    written = -1;
    check(model.loads.size() == 1 + split, $sformatf(
          "mark guard: %0d loads, split %0d", model.loads.size(), split));
    if (model.loads.size() != 1 + split) return;
    load = model.loads[split];
    entry = model.word_log[load.slot];
    position = 8.0 * real'(entry.word) + real'(entry.phase) / StepUnit;
    found = load.first_bit;
    written = longint'($floor((position - track.origin) / period + 0.5));
  endtask

  // The mark starts 10 bits after the found index, inside the guard, with
  // zeros after it, so the search finds nothing. At 11 bits it is taken.
  task automatic check_mark_guard(bit split);
    string  label = split ? "mark guard after a resume" : "mark guard";
    longint found;
    longint written;
    longint probe_found;
    longint probe_written;
    bit     bits          [$];
    bit     bad;
    int     cause;

    guard_run(split, 200, 0, probe_found, probe_written);
    check(probe_found >= 0, $sformatf("%s: no found index", label));
    if (probe_found < 0) return;

    for (int gap = GuardBits - 1; gap <= GuardBits; gap++) begin
      string what = $sformatf("%s, mark at found + %0d", label, gap);
      bit    taken = gap >= GuardBits;
      int    expected_bits = taken ? (split ? 500 : 300) : (split ? 200 : 0);
      int    wrong = 0;

      // The unit tap g3 delays the detected bits by three, so data bit i
      // comes from the written bit that the NCO places at i - 3.
      guard_run(split, int'(probe_written) + gap - 3, !taken, found, written);
      check(found == probe_found && written == probe_written, $sformatf(
            "%s: found index %0d at written bit %0d, %0d and %0d before", what, found, written,
            probe_found, probe_written));
      check(packets_in_model() == 1, $sformatf("%s: %0d packets", what, packets_in_model()));
      packet_bits(0, bits, bad, cause);
      check(bits.size() == expected_bits && bad == !taken &&
            cause == (taken ? CauseNone : CauseSyncMiss), $sformatf(
            "%s: %0d bits, bad %0d, cause %0d", what, bits.size(), bad, cause));
      foreach (bits[j]) begin
        if (split) wrong += bits[j] != ((j < 200) ? tracks[0].data[j] : tracks[1].data[j-200]);
        else wrong += bits[j] != tracks[0].data[j];
      end
      check(wrong == 0, $sformatf("%s: %0d wrong bits", what, wrong));
    end
  endtask

  // ===========================================================================
  // Split sectors that end early or have no split
  // ===========================================================================
  function automatic rc_track split_track(int start, real period, int data_bits);
    rc_track track = new(8.0 * start - 4.4 * period, period);
    track.write_preamble(128);
    track.write_mark(Mark, 16);
    track.write_data(data_bits, 1);
    track.write_data(120, 0);
    return track;
  endfunction

  task automatic check_split_ends();
    real     period = zone_period(0);
    int      start = 30;
    int      servo_word = start + 160;
    rc_track track;
    bit      bits                     [$];
    bit      bad;
    int      cause;
    int      wrong;

    // read gate falls after the first part and its pad, with no wedge
    start_medium();
    setup_loop(0, 0, 3, hit_threshold(16), AcqGains, TrkGains);
    model.reg_write('h020, 1000);
    model.reg_write('h024, 403);
    track = split_track(start, period, 403);
    tracks.push_back(track);
    drive_medium(start, 0, 0);
    drive_medium(servo_word - start, 1, 0);
    drive_medium(100, 0, 0);
    check(packets_in_model() == 1, $sformatf("split without wedge: %0d packets", packets_in_model()
          ));
    packet_bits(0, bits, bad, cause);
    wrong = 0;
    foreach (bits[j]) wrong += bits[j] != track.data[j];
    check(bits.size() == 403 && bad && cause == CauseReadEarly && wrong == 0, $sformatf(
          "split without wedge: %0d bits, %0d wrong, bad %0d, cause %0d",
          bits.size(),
          wrong,
          bad,
          cause
          ));
    check(
        model.beats.size() == 52 && model.beats[50].keep == 8'h07 && !model.beats[50].last &&
          model.beats[51].keep == 0 && model.beats[51].last && !model.beats[51].sop,
        $sformatf("split without wedge: %0d beats", model.beats.size()));

    // resume without a second preamble times out
    start_medium();
    setup_loop(0, 0, 3, hit_threshold(16), AcqGains, TrkGains);
    model.reg_write('h020, 1000);
    model.reg_write('h024, 403);
    model.reg_write('h02C, 8);
    track = split_track(start, period, 403);
    track.to_time = 8.0 * servo_word;
    tracks.push_back(track);
    drive_medium(start, 0, 0);
    drive_medium(servo_word - start, 1, 0);
    drive_medium(20, 1, 1);
    drive_medium(60, 1, 0);
    check_search_states("resume timeout", servo_word + 20, servo_word + 20 + 27);
    drive_medium(100, 0, 0);
    check(packets_in_model() == 1, $sformatf("resume timeout: %0d packets", packets_in_model()));
    packet_bits(0, bits, bad, cause);
    wrong = 0;
    foreach (bits[j]) wrong += bits[j] != track.data[j];
    check(bits.size() == 403 && bad && cause == CauseNoPreamble && wrong == 0, $sformatf(
          "resume timeout: %0d bits, %0d wrong, bad %0d, cause %0d", bits.size(), wrong, bad, cause
          ));
    check(
        model.beats.size() == 52 && model.beats[50].keep == 8'h07 && !model.beats[50].last &&
          model.beats[51].keep == 0 && model.beats[51].last,
        $sformatf("resume timeout: %0d beats", model.beats.size()));

    // a wedge during the first search suspends the part before its load,
    // which is dropped, and the packet ends at once
    start_medium();
    setup_loop(0, 0, 3, hit_threshold(16), AcqGains, TrkGains);
    model.reg_write('h020, 1000);
    model.reg_write('h024, 403);
    track = split_track(start, period, 403);
    track.to_time = 8.0 * (start + 10);
    tracks.push_back(track);
    drive_medium(start, 0, 0);
    drive_medium(10, 1, 0);
    drive_medium(20, 1, 1);
    drive_medium(20, 1, 0);
    drive_medium(100, 0, 0);
    packet_bits(0, bits, bad, cause);
    check(
        packets_in_model() == 1 && model.beats.size() == 1 && bits.size() == 0 && bad &&
              cause == CauseServoEarly && model.loads.size() == 0,
        $sformatf(
        "wedge in the first search: %0d beats, cause %0d, %0d loads",
        model.beats.size(),
        cause,
        model.loads.size()
        ));

    // a split at the sector length is no split, so the servo gate ends it
    start_medium();
    setup_loop(0, 0, 3, hit_threshold(16), AcqGains, TrkGains);
    model.reg_write('h020, 1000);
    model.reg_write('h024, 1000);
    track = split_track(start, period, 1000);
    track.to_time = 8.0 * servo_word;
    tracks.push_back(track);
    drive_medium(start, 0, 0);
    drive_medium(servo_word - start, 1, 0);
    drive_medium(20, 1, 1);
    drive_medium(60, 1, 0);
    drive_medium(100, 0, 0);
    check(model.word_log[servo_word].state == StateIdle && model.loads.size() == 1, $sformatf(
          "split at the sector length: state %0d on the servo word, %0d loads",
          model.word_log[servo_word].state,
          model.loads.size()
          ));
    check(packets_in_model() == 1, $sformatf(
          "split at the sector length: %0d packets", packets_in_model()));
    packet_bits(0, bits, bad, cause);
    check(bits.size() > 480 && bits.size() < 520 && bad && cause == CauseServoEarly, $sformatf(
          "split at the sector length: %0d bits, cause %0d", bits.size(), cause));
  endtask

  // ===========================================================================
  // Held frequency between sectors
  // ===========================================================================
  // With swap_word set, CTRL.ZONE is written away and back that many words
  // into the gate, which are two changes of the zone.
  task automatic read_sector(real period, int gap, int data_bits, int read_bits,
                             int swap_word = -1);
    rc_track track = new(8.0 * (driven + gap) - 4.4 * period, period);
    int      words = int'((128 + 16 + read_bits) * period / 8.0);
    track.write_preamble(128);
    track.write_mark(Mark, 16);
    track.write_data(data_bits, 1);
    track.write_data(40, 0);
    track.to_time = track.time_of(128 + 16 + data_bits + 40);
    tracks.push_back(track);
    drive_medium(gap, 0, 0);
    if (swap_word < 0) begin
      drive_medium(words, 1, 0);
      return;
    end
    drive_medium(swap_word, 1, 0);
    model.reg_write('h004, model.regs['h004] ^ 32'h1);
    model.reg_write('h004, model.regs['h004] ^ 32'h1);
    drive_medium(words - swap_word, 1, 0);
  endtask

  task automatic check_held_frequency();
    real period = zone_period(2) * 0.997;
    bit bits[$];
    bit bad;
    int cause;
    bit expected[9] = '{0, 1, 0, 1, 0, 0, 1, 1, 0};

    start_medium();
    setup_loop(2, 0, 3, hit_threshold(16), AcqGains, TrkGains);
    model.reg_write('h020, 300);

    // fresh, held, forced by PRESET_ON_READ, held but cut short
    read_sector(period, 40, 300, 340);
    read_sector(period, 100, 300, 340);
    drive_medium(100, 0, 0);
    model.reg_write('h004, 32'h0000_0422);
    read_sector(period, 0, 300, 340);
    drive_medium(100, 0, 0);
    model.reg_write('h004, 32'h0000_0402);
    check(model.reg_read('h080) == 32'h80, $sformatf(
          "STATUS after good packets is 0x%h", model.reg_read('h080)));
    read_sector(period, 0, 300, 200);
    drive_medium(100, 0, 0);
    check(!model.freq_valid && model.reg_read('h080) == 32'h100, $sformatf(
          "frequency still valid after a bad packet, STATUS 0x%h, %0d packets",
          model.reg_read(
              'h080
          ),
          packets_in_model()
          ));

    // fresh after the bad packet, fresh after a zone change, then held
    read_sector(period, 0, 300, 340);
    drive_medium(100, 0, 0);
    check(model.freq_valid, "frequency not valid after a good packet");
    model.reg_write('h004, 32'h0000_0403);
    model.reg_write('h004, 32'h0000_0402);
    check(!model.freq_valid, "frequency still valid after a zone change");
    read_sector(period, 0, 300, 340);
    read_sector(period, 100, 300, 340);
    drive_medium(100, 0, 0);

    // a zone change during a good sector keeps its packet from setting the flag
    read_sector(period, 0, 300, 340, 60);
    drive_medium(100, 0, 0);
    check(!model.freq_valid, "frequency valid after a sector with a zone change");
    read_sector(period, 0, 300, 340);
    drive_medium(100, 0, 0);

    check(model.loads.size() == 9, $sformatf("held frequency: %0d loads", model.loads.size()));
    for (int i = 0; i < 9 && i < model.loads.size(); i++) begin
      check(model.loads[i].held == expected[i], $sformatf(
            "held frequency: load %0d held %0d", i, model.loads[i].held));
      check(model.loads[i].start_held == expected[i], $sformatf(
            "held frequency: load %0d started held %0d", i, model.loads[i].start_held));
      if (model.loads[i].held) begin
        check(model.loads[i].step_after == model.loads[i].step, $sformatf(
              "held frequency: load %0d changed the step", i));
      end
    end
    check(packets_in_model() == 9, $sformatf("held frequency: %0d packets", packets_in_model()));
    for (int p = 0; p < 9; p++) begin
      int wrong = 0;
      packet_bits(p, bits, bad, cause);
      foreach (bits[j]) wrong += bits[j] != tracks[p].data[j];
      check(wrong == 0, $sformatf("held frequency: packet %0d has %0d wrong bits", p, wrong));
      if (p == 3) begin
        check(bad && cause == CauseReadEarly && bits.size() < 300, $sformatf(
              "held frequency: short packet, %0d bits, cause %0d", bits.size(), cause));
      end else begin
        check(!bad && bits.size() == 300, $sformatf(
              "held frequency: packet %0d, %0d bits, cause %0d", p, bits.size(), cause));
      end
    end
  endtask

  // ===========================================================================
  // Held start decided at the load or at its refinement
  // ===========================================================================
  // The first sector starts without the frequency flag and every later one
  // starts held. With REFINE zero a held load compares H with dF. Otherwise
  // the load sets B = S_z and F = dF, and its refinement sets F = sat_32(H)
  // when dF' lies within FREQ_TOL of H, else F = dF'. take_held holds the
  // decision each held sector is built for.
  task automatic check_held_refinement(string label, int refine, real offsets[$],
                                       bit take_held[$]);
    int unsigned zone_step = nrc_model::zone_step_reset(2);
    longint      square = (longint'(zone_step) * zone_step) >> 20;
    longint      tolerance;
    bit          bits      [$];
    bit          bad;
    int          cause;

    label = $sformatf("held start, %s", label);
    start_medium();
    setup_loop(2, 0, 3, hit_threshold(16), AcqGains, TrkGains);
    model.reg_write('h144, model.reg_read('h144) | (32'(refine) << 28));
    model.reg_write('h020, 300);
    tolerance = longint'(model.reg_read('h068)) << 8;
    check(tolerance == 512 << 8, $sformatf("%s: FREQ_TOL %0d", label, model.reg_read('h068)));

    read_sector(zone_period(2) * (1.0 + offsets[0]), 40, 300, 340);
    drive_medium(100, 0, 0);
    for (int i = 1; i < offsets.size(); i++) begin
      string       what = $sformatf("%s, sector %0d", label, i);
      longint      held_offset;
      longint      measured;
      longint      distance;
      longint      freq_after;
      bit          decided;
      nrc_load_t   load;
      logic [31:0] status;

      // B and F stand still from here to the load
      check(model.freq_valid, $sformatf("%s: no frequency flag", what));
      held_offset = ((longint'(model.base) - longint'(zone_step)) <<< 8) + model.freq;
      read_sector(zone_period(2) * (1.0 + offsets[i]), 0, 300, 340);
      drive_medium(100, 0, 0);
      status = model.reg_read('h080);
      check(model.loads.size() == i + 1, $sformatf("%s: %0d loads", what, model.loads.size()));
      if (model.loads.size() != i + 1) return;
      load = model.loads[i];
      check(load.start_held && load.held_offset == held_offset, $sformatf(
            "%s: start held %0d, H %0d, expected %0d", what, load.start_held, load.held_offset,
            held_offset));

      if (refine == 0) begin
        distance = held_offset - load.freq_add;
        decided  = ((distance < 0) ? -distance : distance) <= tolerance;
        check(load.held == decided && !load.refinable && !load.refined, $sformatf(
              "%s: load held %0d, refinable %0d, refined %0d", what, load.held, load.refinable,
              load.refined));
        check(status[8] == decided && !status[9], $sformatf("%s: STATUS 0x%h", what, status));
        freq_after = decided ? held_offset : load.freq_add;
        check(load.step_after == nrc_model::clamp_step(
              longint'(zone_step) + (freq_after >>> 8)), $sformatf(
              "%s: step 0x%h after the load", what, load.step_after));
      end else begin
        measured = -((square * load.refine_sigma) >>> 12);
        distance = held_offset - measured;
        decided  = ((distance < 0) ? -distance : distance) <= tolerance;
        freq_after = decided ? nrc_sat(held_offset, 32) : measured;
        check(!load.held && load.refinable && load.refined, $sformatf(
              "%s: load held %0d, refinable %0d, refined %0d", what, load.held, load.refinable,
              load.refined));
        check(load.step_after == nrc_model::clamp_step(
              longint'(zone_step) + (longint'(load.freq_add) >>> 8)) &&
              model.word_log[load.slot+1].freq == load.freq_add, $sformatf(
              "%s: step 0x%h and F %0d after the load, dF %0d", what, load.step_after,
              model.word_log[load.slot+1].freq, load.freq_add));
        check(load.refine_freq_add == measured && load.refine_held == decided &&
              load.freq_refined == freq_after, $sformatf(
              "%s: dF' %0d, took H %0d, F %0d, expected %0d, %0d and %0d", what,
              load.refine_freq_add, load.refine_held, load.freq_refined, measured, decided,
              freq_after));
        check(model.word_log[load.refine_slot+1].freq == int'(freq_after) &&
              model.word_log[load.refine_slot+1].step == nrc_model::clamp_step(
              longint'(zone_step) + (freq_after >>> 8)), $sformatf(
              "%s: F %0d and step 0x%h after the refinement", what,
              model.word_log[load.refine_slot+1].freq, model.word_log[load.refine_slot+1].step));
        check(status[8] == decided && status[9], $sformatf("%s: STATUS 0x%h", what, status));
      end
      check(decided == take_held[i], $sformatf(
            "%s: distance %0d against FREQ_TOL << 8 = %0d", what, distance, tolerance));
      $display("[tb_model] %s: H %0d, distance %0d, held %0d", what, held_offset, distance,
               decided);
    end

    check(packets_in_model() == offsets.size(), $sformatf(
          "%s: %0d packets", label, packets_in_model()));
    for (int p = 0; p < offsets.size() && p < packets_in_model(); p++) begin
      int wrong = 0;
      packet_bits(p, bits, bad, cause);
      foreach (bits[j]) wrong += bits[j] != tracks[p].data[j];
      check(!bad && bits.size() == 300 && wrong == 0, $sformatf(
            "%s: packet %0d, %0d bits, %0d wrong, cause %0d", label, p, bits.size(), wrong, cause));
    end
  endtask

  // The sector after a taken-back one lies 0.3 % away, so its load must
  // write LOAD_HELD back to zero.
  task automatic check_held_refinements();
    check_held_refinement("REFINE 4", 4, '{0.002, 0.002, -0.001}, '{0, 1, 0});
    check_held_refinement("REFINE 1", 1, '{-0.002, -0.002, 0.001}, '{0, 1, 0});
    check_held_refinement("REFINE 0", 0, '{0.002, 0.002, -0.001}, '{0, 1, 0});
  endtask

  // ===========================================================================
  // Gain loop from a signal a quarter too strong
  // ===========================================================================
  task automatic check_gain_loop();
    real     period = zone_period(0);
    int      start = 30;
    rc_track track;
    int      reference_magnitude;
    int      ideal;
    int      last_code;
    longint  first_change = -1;

    // magnitude of the last window at the right gain
    start_medium();
    setup_loop(0, 0, 3, hit_threshold(16), AcqGains, TrkGains);
    track = new(8.0 * start - 4.4 * period, period);
    track.write_preamble(128);
    track.write_mark(Mark, 16);
    track.write_data(3000, 1);
    tracks.push_back(track);
    drive_medium(start, 0, 0);
    drive_medium(60, 1, 0);
    reference_magnitude = int'(model.reg_read('h09C));

    start_medium();
    tracks.push_back(track);
    medium_gain = 1.25;
    setup_loop(0, 0, 3, hit_threshold(16), AcqGains, TrkGains);
    model.reg_write('h118, reference_magnitude);
    model.reg_write('h030, 32'h0E80_0650);
    model.reg_write('h004, 32'h0000_0480);
    drive_medium(start, 0, 0);
    drive_medium(int'(3000 * period / 8.0), 1, 0);

    // first window ends on word start + 2, so the code moves after edge start + 15
    foreach (codes[w]) begin
      if (first_change < 0 && codes[w] != 128) first_change = w;
    end
    check(first_change == start + 15, $sformatf(
          "gain loop: first code change after edge %0d", first_change));
    ideal = int'($floor(128.0 - 32.0 * $ln(1.25) / $ln(2.0) + 0.5));
    last_code = codes[codes.size()-1];
    $display("[tb_model] gain loop: code %0d, ideal %0d", last_code, ideal);
    check(last_code >= ideal - 3 && last_code <= ideal + 3, $sformatf(
          "gain loop: code %0d, ideal %0d", last_code, ideal));
    check(model.reg_read('h088) == {16'(model.dc_estimate()), 8'd0, 8'(last_code)},
          "gain loop: VGA_DC");
    void'(check_gain_path("gain loop", 'h50, 6));
  endtask

  // A after the last tone update, rebuilt from the traced samples. Returns the
  // number of updates that hit the 16-bit limit.
  function automatic int check_gain_path(string label, int kg, int eg, int unit = 8);
    longint              gain_of_word     [longint];
    int                  levels           [3] = '{-2, 0, 2};
    longint              gain;
    longint              from;
    int                  saturated = 0;
    int                  wrong = 0;
    longint              first_wrong = -1;
    nrc_word_obs_t       source;
    logic          [7:0] shown;

    check(model.loads.size() > 0, $sformatf("%s: no load", label));
    if (model.loads.size() == 0) return 0;
    from = model.loads[0].slot + 1;

    // G of every word from the slicer decisions
    foreach (model.trace_z[j]) begin
      int z = model.trace_z[j];
      int c = levels[0];
      for (int i = 1; i < 3; i++) if (2 * z >= unit * (levels[i-1] + levels[i])) c = levels[i];
      if (!gain_of_word.exists(model.trace_word[j])) gain_of_word[model.trace_word[j]] = 0;
      gain_of_word[model.trace_word[j]] += c * (z - unit * c);
    end

    gain = model.word_log[from-1].gain;
    for (longint w = from; w < model.word_log.size(); w++) begin
      source = model.word_log[w-9];
      if (source.read_gate && !source.servo_gate
          && (source.state == StateAcquire || source.state == StateTrack)) begin
        longint term = gain_of_word.exists(w - 9) ? gain_of_word[w-9] : 0;
        term = (term * kg) >>> eg;
        if (term > 32767 || term < -32768) saturated++;
        if (term > 32767) term = 32767;
        if (term < -32768) term = -32768;
        gain -= term;
        if (gain < 0) gain = 0;
        if (gain > 65535) gain = 65535;
      end
      shown = model.word_log[w-1].gain[15:8];
      if (model.word_log[w].gain != gain || model.word_log[w].vga != shown) begin
        if (first_wrong < 0) first_wrong = w;
        wrong++;
      end
    end
    check(wrong == 0, $sformatf(
          "%s: %0d words off the rebuilt gain, first %0d", label, wrong, first_wrong));
    return saturated;
  endfunction

  // ===========================================================================
  // Gain updates at their limits
  // ===========================================================================
  task automatic check_gain_limits();
    real     period = zone_period(0);
    int      start = 30;
    rc_track track;
    int      saturated;

    // start load, then tone updates limited to 16 bits
    start_medium();
    setup_loop(0, 0, 3, 0, 0, 0);
    model.reg_write('h118, 32'hFF_FFFF);
    model.reg_write('h030, 32'h00FF_0000);
    model.reg_write('h004, 32'h0000_0480);
    model.reg_write('h104, 32'h3010);
    drive_medium(start, 0, 0);
    drive_medium(40, 1, 0);
    check(model.word_log[start].gain == 'h8000 && model.word_log[start+1].gain == 'h1000,
          "gain limits: start load from the zone VGA field");
    check(model.word_log[start+13].gain == 'h1000 && model.word_log[start+14].gain == 'h8FFF,
          $sformatf("gain limits: first tone update gives 0x%h", model.word_log[start+14].gain));
    check(model.word_log[start+15].gain == 'h8FFF && model.word_log[start+16].gain == 'hFFFF,
          $sformatf("gain limits: second tone update gives 0x%h", model.word_log[start+16].gain));
    check(codes[start+14] == 16 && codes[start+15] == 'h8F && codes[start+17] == 'hFF,
          "gain limits: codes of the tone updates");

    // Without AGC, A holds between starts and through a zone change, and
    // every start loads the field of its own zone.
    model.reg_write('h004, 32'h0000_0400);
    model.reg_write('h104, 32'h3050);
    model.reg_write('h124, 32'h3060);
    drive_medium(16, 0, 0);
    check(model.gain_int() == 'hFFFF && model.vga_code() == 'hFF, $sformatf(
          "gain limits: A is 0x%h with AGC off", model.gain_int()));
    begin
      int first = codes.size();
      int wrong = 0;
      drive_medium(20, 1, 0);
      model.reg_write('h004, 32'h0000_0401);
      drive_medium(20, 1, 0);
      drive_medium(16, 0, 0);
      drive_medium(20, 1, 0);
      for (int w = first; w < codes.size(); w++) begin
        int expected = (w < first + 2) ? 'hFF : (w < first + 58) ? 'h50 : 'h60;
        wrong += codes[w] != expected;
      end
      check(wrong == 0 && model.word_log[first+1].gain == 'h5000, $sformatf(
            "gain limits: %0d codes off with AGC off", wrong));
    end

    // Decision-directed updates limited to 16 bits on a clipped signal. U is
    // 4 here because the 8-bit interpolator output keeps z within 32, so with
    // U = 8 a word's gain term stays below the limit.
    start_medium();
    medium_gain = 4.0;
    track = new(8.0 * start - 4.4 * period, period);
    track.write_preamble(128);
    track.write_mark(Mark, 16);
    track.write_data(600, 1);
    tracks.push_back(track);
    setup_loop(0, 0, 3, hit_threshold(16), AcqGains, TrkGains);
    model.reg_write('h010, 32'h0004_0701);
    model.reg_write('h030, 32'h0000_00FF);
    model.reg_write('h004, 32'h0000_0480);
    drive_medium(start, 0, 0);
    drive_medium(int'(500 * period / 8.0), 1, 0);
    saturated = check_gain_path("gain limits", 'hFF, 0, 4);
    check(saturated > 0, "gain limits: no decision-directed update reached the limit");

    // EG of 16 is a right shift, unlike a loop exponent
    start_medium();
    medium_gain = 4.0;
    tracks.push_back(track);
    setup_loop(0, 0, 3, hit_threshold(16), AcqGains, TrkGains);
    model.reg_write('h030, 32'h0000_10FF);
    model.reg_write('h004, 32'h0000_0480);
    drive_medium(start, 0, 0);
    drive_medium(int'(500 * period / 8.0), 1, 0);
    void'(check_gain_path("gain exponent 16", 'hFF, 16));

    // ET of 20 on silence: 0xFFFFFF·255 >>> 20 = 4079 per window
    start_medium();
    setup_loop(0, 0, 3, 0, 0, 0);
    model.reg_write('h118, 32'hFF_FFFF);
    model.reg_write('h030, 32'h14FF_0000);
    model.reg_write('h004, 32'h0000_0480);
    model.reg_write('h104, 32'h3010);
    drive_medium(start, 0, 0);
    drive_medium(40, 1, 0);
    check(model.word_log[start+14].gain == 'h1FEF && model.word_log[start+16].gain == 'h2FDE,
          $sformatf(
          "gain exponent 20: tone updates give 0x%h and 0x%h",
          model.word_log[start+14].gain,
          model.word_log[start+16].gain
          ));
  endtask

  // ===========================================================================
  // Zone latched at the start
  // ===========================================================================
  // Loop term of slot x from its logged sums and sideband, with the gains of
  // the given zone: the proportional term, or the integral one.
  function automatic longint loop_term(longint x, logic [31:0] acq, logic [31:0] trk, bit integral);
    nrc_word_obs_t        entry = model.word_log[x];
    logic          [31:0] gains = (entry.state == StateAcquire) ? acq : trk;
    if (!entry.read_gate || entry.servo_gate) return 0;
    if (entry.state != StateAcquire && entry.state != StateTrack) return 0;
    if (integral) return gain_term(entry.phase_sum, gains[23:16], gains[28:24], 32);
    return gain_term(entry.phase_sum, gains[7:0], gains[12:8], 26);
  endfunction

  // Sector A starts in zone 0 and zone 1 is selected halfway through it.
  // Sector B starts in zone 1 two words after A ends, and zone 0 is selected
  // three words into it. Zone 1 runs 0.1 % slower with other gains, and both
  // zones delay by four words.
  task automatic check_latched_zone();
    int unsigned step0 = nrc_model::zone_step_reset(0);
    int unsigned step1 = step0 + 'h2000;
    real period0 = zone_period(0);
    real period1 = real'(step1) / StepUnit;
    logic [31:0] acq[2] = '{AcqGains, loop_gains(192, 0, 160, 0)};
    logic [31:0] trk[2] = '{TrkGains, loop_gains(96, 0, 72, 0)};
    int delay_words = 4;
    longint start_a = 30;
    longint switch_a;
    longint end_a;
    longint start_b;
    longint slot_b;
    rc_track track;
    nrc_load_t loads[$];
    int wrong_freq = 0;
    int wrong_step = 0;
    longint first_wrong = -1;
    int terms_a = 0;
    int terms_b = 0;
    int dropped = 0;

    start_medium();
    setup_loop(0, 0, 3, hit_threshold(16), acq[0], trk[0], delay_words);
    model.reg_write('h120, step1);
    model.reg_write('h124, model.reg_read('h104));
    model.reg_write('h128, 32'(((longint'(1) << 44) + step1 / 2) / step1));
    model.reg_write('h12C, acq[1]);
    model.reg_write('h130, trk[1]);
    model.reg_write('h134, hit_threshold(16));

    // sector A, zone 1 written in Track
    track = new(8.0 * start_a - 4.4 * period0, period0);
    track.write_preamble(128);
    track.write_mark(Mark, 16);
    track.write_data(1500, 1);
    switch_a = start_a + longint'((128 + 16 + 500) * period0 / 8.0);
    end_a = start_a + longint'((128 + 16 + 1000) * period0 / 8.0);
    track.to_time = 8.0 * end_a;
    tracks.push_back(track);
    drive_medium(start_a, 0, 0);
    drive_medium(switch_a - start_a, 1, 0);
    model.reg_write('h004, 32'h0000_0401);
    drive_medium(end_a - switch_a, 1, 0);
    drive_medium(2, 0, 0);

    // sector B, zone 0 written after its start
    start_b = driven;
    slot_b  = start_b + delay_words;
    track   = new(8.0 * start_b - 4.4 * period1, period1);
    track.write_preamble(128);
    track.write_mark(Mark, 16);
    track.write_data(900, 1);
    tracks.push_back(track);
    drive_medium(3, 1, 0);
    model.reg_write('h004, 32'h0000_0400);
    drive_medium(longint'((128 + 16 + 700) * period1 / 8.0), 1, 0);
    drive_medium(40, 0, 0);

    loads = model.loads;
    check(loads.size() == 2, $sformatf("latched zone: %0d loads", loads.size()));
    if (loads.size() != 2) return;
    check(loads[0].slot < switch_a && loads[1].slot > slot_b, $sformatf(
          "latched zone: loads in slots %0d and %0d", loads[0].slot, loads[1].slot));
    check(
        model.word_log[slot_b-1].state == StateIdle && model.word_log[slot_b].state == StateSearch,
        $sformatf("latched zone: sector B does not start in slot %0d", slot_b));
    check(model.word_log[slot_b].freq == 0, $sformatf(
          "latched zone: F is %0d after a start without the flag", model.word_log[slot_b].freq));

    // F and the step from the sums, with the gains of the zone each slot's
    // attempt started in and B at that zone's step
    for (longint t = loads[0].slot + 1; t < model.word_log.size(); t++) begin
      int            zone_f = (t - 8 >= slot_b) ? 1 : 0;
      int            zone_p = (t - 9 >= slot_b) ? 1 : 0;
      longint        base = (t > slot_b) ? step1 : step0;
      nrc_word_obs_t entry = model.word_log[t];
      longint        integral = loop_term(t - 8, acq[zone_f], trk[zone_f], 1);
      longint        step = base + (model.word_log[t-1].freq >>> 8);
      // the start drops the integrator terms of the seven words before its slot
      if (t - 8 > slot_b - 8 && t - 8 < slot_b && integral != 0) begin
        integral = 0;
        dropped++;
      end
      if (entry.read_gate && !entry.servo_gate)
        step += loop_term(t - 9, acq[zone_p], trk[zone_p], 0);
      if (step < StepMin) step = StepMin;
      if (step > StepMax) step = StepMax;
      if (t - 8 >= switch_a && t - 8 < slot_b && integral != 0) terms_a++;
      if (t - 8 > slot_b && integral != 0) terms_b++;
      if (t != slot_b && t != loads[1].slot
          && longint'(entry.freq) != longint'(model.word_log[t-1].freq) + integral) begin
        wrong_freq++;
        if (first_wrong < 0) first_wrong = t;
      end
      if (t != loads[1].slot && longint'(entry.step) != step) begin
        wrong_step++;
        if (first_wrong < 0) first_wrong = t;
      end
    end
    check(wrong_freq == 0 && wrong_step == 0, $sformatf(
          "latched zone: %0d slots with F and %0d with the step off the start zone, first %0d",
          wrong_freq,
          wrong_step,
          first_wrong
          ));
    check(terms_a > 20 && terms_b > 20, $sformatf(
          "latched zone: %0d and %0d integral terms after the zone writes", terms_a, terms_b));
    check(dropped > 0, "latched zone: no active word of sector A lands after the start of B");
  endtask

  // ===========================================================================
  // Loop gains at the exponent limits
  // ===========================================================================
  typedef struct {
    longint phase_sum;
    int     k;
    int     e;
    longint prop;
    longint integ;
  } loop_case_t;

  // Worked by hand: 3·255·2^16 = 50135040 is past 2^25, 129·255·2^16 =
  // 2155806720 is past 2^31, and the right shifts round toward minus infinity.
  task automatic check_loop_terms();
    loop_case_t cases[$] = '{
        '{3, 255, -16, 33554431, 50135040},
        '{-3, 255, -16, -33554432, -50135040},
        '{2, 255, -16, 33423360, 33423360},
        '{128, 255, -16, 33554431, 2139095040},
        '{129, 255, -16, 33554431, 2147483647},
        '{-129, 255, -16, -33554432, -64'sd2147483648},
        '{-2048, 255, -16, -33554432, -64'sd2147483648},
        '{5, 7, -1, 70, 70},
        '{1, 192, -3, 1536, 1536},
        '{-77, 200, 3, -1925, -1925},
        '{-1000, 1, 15, -1, -1},
        '{1000, 1, 15, 0, 0},
        '{-32768, 255, 15, -255, -255},
        '{2047, 255, 0, 521985, 521985},
        '{0, 255, -16, 0, 0}
    };
    foreach (cases[i]) begin
      logic   [31:0] gains = loop_gains(cases[i].k, cases[i].e, cases[i].k, cases[i].e);
      longint        prop = nrc_model::loop_prop(cases[i].phase_sum, gains);
      longint        integ = nrc_model::loop_integ(cases[i].phase_sum, gains);
      check(prop == cases[i].prop && integ == cases[i].integ, $sformatf(
            "loop terms: M %0d, k %0d, e %0d give %0d and %0d, expected %0d and %0d",
            cases[i].phase_sum,
            cases[i].k,
            cases[i].e,
            prop,
            integ,
            cases[i].prop,
            cases[i].integ
            ));
    end
  endtask

  // One sector in zone 0, then F and the step of every slot after the load
  // rebuilt from the logged sums. Returns how many slots had a saturated
  // proportional term, a saturated integral term, F at a limit, and a
  // nonzero term below one LSB in magnitude.
  task automatic run_loop_limits(string label, real strength, logic [31:0] acq, logic [31:0] trk,
                                 output int prop_limited, output int integ_limited,
                                 output int freq_limited, output int small_terms);
    real       period = zone_period(0) * 1.001;
    int        start = 30;
    longint    base = nrc_model::zone_step_reset(0);
    rc_track   track;
    nrc_load_t loads                                [$];
    int        wrong = 0;
    longint    first_wrong = -1;
    int        checked = 0;

    prop_limited  = 0;
    integ_limited = 0;
    freq_limited  = 0;
    small_terms   = 0;

    start_medium();
    medium_gain = strength;
    setup_loop(0, 0, 3, hit_threshold(16), acq, trk);
    model.reg_write('h034, 0);
    track = new(8.0 * start - 4.4 * period, period);
    track.write_preamble(128);
    track.write_mark(Mark, 16);
    track.write_data(3000, 1);
    tracks.push_back(track);
    drive_medium(start, 0, 0);
    drive_medium(int'(2900 * period / 8.0), 1, 0);
    drive_medium(20, 0, 0);

    loads = model.loads;
    check(loads.size() == 1, $sformatf("%s: %0d loads", label, loads.size()));
    if (loads.size() != 1) return;

    for (longint t = loads[0].slot + 1; t < model.word_log.size(); t++) begin
      nrc_word_obs_t entry = model.word_log[t];
      longint        previous = model.word_log[t-1].freq;
      longint        integral = loop_term(t - 8, acq, trk, 1);
      longint        prop = loop_term(t - 9, acq, trk, 0);
      longint        freq = previous + integral;
      longint        step = base + (previous >>> 8);

      if (freq > 32'sh7FFF_FFFF) freq = 32'sh7FFF_FFFF;
      if (freq < -longint'(32'sh7FFF_FFFF) - 1) freq = -longint'(32'sh7FFF_FFFF) - 1;
      if (entry.read_gate && !entry.servo_gate) step += prop;
      if (step < StepMin) step = StepMin;
      if (step > StepMax) step = StepMax;

      if (prop == 33554431 || prop == -33554432) prop_limited++;
      if (integral == 32'sh7FFF_FFFF || integral == -longint'(32'sh7FFF_FFFF) - 1) integ_limited++;
      if (entry.freq == 32'sh7FFF_FFFF || entry.freq == 32'sh8000_0000) freq_limited++;
      if (integral == -1 || prop == -1) small_terms++;

      if (longint'(entry.freq) != freq || longint'(entry.step) != step) begin
        wrong++;
        if (first_wrong < 0) first_wrong = t;
      end
      checked++;
    end
    check(wrong == 0 && checked > 600, $sformatf(
          "%s: %0d of %0d slots with F or the step off the rebuilt loop, first %0d",
          label,
          wrong,
          checked,
          first_wrong
          ));
  endtask

  task automatic check_loop_limits();
    int prop_limited;
    int integ_limited;
    int freq_limited;
    int small_terms;

    check_loop_terms();

    // largest gains on a clipped signal, so every term and F saturate
    run_loop_limits("loop limits high", 4.0, loop_gains(255, -16, 255, -16), loop_gains(
                    255, -16, 255, -16), prop_limited, integ_limited, freq_limited, small_terms);
    $display(
        "[tb_model] loop limits high: %0d, %0d and %0d slots at the term, integral and F limits",
        prop_limited, integ_limited, freq_limited);
    check(prop_limited > 0 && integ_limited > 0 && freq_limited > 0, $sformatf(
          "loop limits high: %0d, %0d and %0d slots at the limits",
          prop_limited,
          integ_limited,
          freq_limited
          ));

    // smallest nonzero gains, so only negative sums leave a term
    run_loop_limits("loop limits low", 1.0, loop_gains(1, 15, 1, 15), loop_gains(1, 15, 1, 15),
                    prop_limited, integ_limited, freq_limited, small_terms);
    $display("[tb_model] loop limits low: %0d slots with a term of -1", small_terms);
    check(small_terms > 0 && prop_limited == 0 && integ_limited == 0, $sformatf(
          "loop limits low: %0d terms of -1, %0d and %0d saturated",
          small_terms,
          prop_limited,
          integ_limited
          ));
  endtask

  // ===========================================================================
  // Zone fields written during an attempt
  // ===========================================================================
  // Preset mode in zone 2 with DELAY 4. STEP is written above the clamp one
  // word after the first start word, before that attempt's start slot, so the
  // first attempt loads the old step and the second one 0x900000.
  task automatic check_latched_step();
    localparam int unsigned Preset = 'h4000;
    int unsigned expected[2] = '{nrc_model::zone_step_reset(2), StepMax};
    longint      slot;

    start_medium();
    model.reg_write('h004, 32'h0000_0412);
    model.reg_write('h008, Preset);
    model.reg_write('h144, 32'h0406_8080);
    drive_medium(20, 0, 0);

    for (int a = 0; a < 2; a++) begin
      int unsigned phase = int'((longint'(Preset) * expected[a]) >> 16);
      slot = driven + 4;
      drive_medium(1, 1, 0);
      if (a == 0) model.reg_write('h140, 32'h0095_0000);
      drive_medium(40, 1, 0);
      check(model.word_log[slot-1].state == StateIdle && model.word_log[slot].state == StatePreset,
            $sformatf("latched step: attempt %0d does not start in slot %0d", a, slot));
      check(model.word_log[slot].step == expected[a] && model.word_log[slot].phase == phase,
            $sformatf(
            "latched step: attempt %0d loads step 0x%h phase 0x%h, expected 0x%h 0x%h",
            a,
            model.word_log[slot].step,
            model.word_log[slot].phase,
            expected[a],
            phase
            ));
      check(model.reg_read('h084) == expected[a] && model.reg_read('h098) == phase, $sformatf(
            "latched step: attempt %0d reads NCO_STEP 0x%h LOAD_PHASE 0x%h",
            a,
            model.reg_read(
                'h084
            ),
            model.reg_read(
                'h098
            )
            ));
      drive_medium(20, 0, 0);
    end
  endtask

  // Zone 0 in loop mode with DELAY 4. One word after the start word of
  // sector A, TONE_INC is zeroed, PRE_THRESH is set out of reach and both
  // gain sets change. A must still load and read with the fields it latched.
  // No window of sector B can reach the threshold, because a 16-sample
  // window's magnitude stays below 2^21, so B ends with NO_PREAMBLE. Sector C, after TONE_INC and
  // PRE_THRESH are restored, tracks with the new gains.
  task automatic check_latched_search();
    int unsigned step0 = nrc_model::zone_step_reset(0);
    real period = zone_period(0);
    logic [31:0] acq[2] = '{AcqGains, loop_gains(192, 0, 160, 0)};
    logic [31:0] trk[2] = '{TrkGains, loop_gains(96, 0, 72, 0)};
    int thresh = hit_threshold(16);
    logic [31:0] tone;
    longint start_a;
    longint slot_b;
    longint slot_c;
    rc_track track;
    nrc_load_t loads[$];
    bit bits[$];
    bit bad;
    int cause;
    int wrong_freq = 0;
    int wrong_step = 0;
    longint first_wrong = -1;
    int terms_a = 0;
    int terms_c = 0;

    start_medium();
    setup_loop(0, 0, 3, thresh, acq[0], trk[0], 4);
    model.reg_write('h020, 600);
    tone  = model.reg_read('h108);

    // sector A, fields rewritten in its Search
    track = new(8.0 * (driven + 40) - 4.4 * period, period);
    track.write_preamble(128);
    track.write_mark(Mark, 16);
    track.write_data(600, 1);
    track.write_data(40, 0);
    track.to_time = track.time_of(128 + 16 + 640);
    tracks.push_back(track);
    drive_medium(40, 0, 0);
    start_a = driven;
    drive_medium(1, 1, 0);
    model.reg_write('h108, 0);
    model.reg_write('h114, 32'h00FF_FFFF);
    model.reg_write('h10C, acq[1]);
    model.reg_write('h110, trk[1]);
    drive_medium(int'((128 + 16 + 640) * period / 8.0) - 1, 1, 0);

    // sector B, held start with the new fields
    slot_b = driven + 100 + 4;
    read_sector(period, 100, 600, 1000);
    drive_medium(100, 0, 0);
    model.reg_write('h108, tone);
    model.reg_write('h114, thresh);

    // sector C, fresh start after the bad packet and the three-word hold
    slot_c = driven + 3 + 4;
    read_sector(period, 3, 600, 640);
    drive_medium(40, 0, 0);

    loads = model.loads;
    check(loads.size() == 2, $sformatf("latched search: %0d loads", loads.size()));
    if (loads.size() != 2) return;
    check(loads[0].slot > start_a && loads[0].slot < slot_b && loads[1].slot > slot_c, $sformatf(
          "latched search: loads in slots %0d and %0d", loads[0].slot, loads[1].slot));
    check(packets_in_model() == 3, $sformatf("latched search: %0d packets", packets_in_model()));
    if (packets_in_model() != 3) return;
    for (int p = 0; p < 3; p += 2) begin
      int wrong = 0;
      packet_bits(p, bits, bad, cause);
      foreach (bits[j]) wrong += bits[j] != tracks[p].data[j];
      check(!bad && bits.size() == 600 && wrong == 0, $sformatf(
            "latched search: packet %0d of %0d bits, %0d wrong, cause %0d",
            p,
            bits.size(),
            wrong,
            cause
            ));
    end
    check_timeout_packet(1, "latched search");
    check(model.word_log[slot_c].state == StateSearch && model.word_log[slot_c].freq == 0,
          $sformatf(
          "latched search: sector C in state %0d with F %0d in slot %0d",
          model.word_log[slot_c].state,
          model.word_log[slot_c].freq,
          slot_c
          ));

    // F and the step from the sums, with the gains each slot's attempt
    // latched and B at the zone step
    for (longint t = loads[0].slot + 1; t < model.word_log.size(); t++) begin
      int            set_f = (t - 8 >= slot_c) ? 1 : 0;
      int            set_p = (t - 9 >= slot_c) ? 1 : 0;
      nrc_word_obs_t entry = model.word_log[t];
      longint        integral = loop_term(t - 8, acq[set_f], trk[set_f], 1);
      longint        step = longint'(step0) + (model.word_log[t-1].freq >>> 8);
      if (entry.read_gate && !entry.servo_gate) step += loop_term(t - 9, acq[set_p], trk[set_p], 0);
      if (step < StepMin) step = StepMin;
      if (step > StepMax) step = StepMax;
      if (t - 8 < slot_b && integral != loop_term(t - 8, acq[1], trk[1], 1)) terms_a++;
      if (t - 8 > slot_c && integral != loop_term(t - 8, acq[0], trk[0], 1)) terms_c++;
      if (t != slot_b && t != slot_c && t != loads[1].slot
          && longint'(entry.freq) != longint'(model.word_log[t-1].freq) + integral) begin
        wrong_freq++;
        if (first_wrong < 0) first_wrong = t;
      end
      if (t != loads[1].slot && longint'(entry.step) != step) begin
        wrong_step++;
        if (first_wrong < 0) first_wrong = t;
      end
    end
    check(wrong_freq == 0 && wrong_step == 0, $sformatf(
          "latched search: %0d slots with F and %0d with the step off the latched gains, first %0d",
          wrong_freq,
          wrong_step,
          first_wrong
          ));
    check(
        terms_a > 20 && terms_c > 20, $sformatf(
        "latched search: %0d and %0d integral terms that tell the gain sets apart", terms_a, terms_c
        ));
  endtask

  // ===========================================================================
  // Preset start after loop sectors
  // ===========================================================================
  // Two loop sectors leave a held load and B and F off the zone step. A
  // preset-mode attempt split by a wedge then loads the NCO alone.
  task automatic check_preset_start();
    real                     period = zone_period(2) * 0.997;
    int unsigned             preset_step = nrc_model::zone_step_reset(2);
    logic             [31:0] flywheel;
    logic             [31:0] freq_before;
    logic             [31:0] status;
    logic             [31:0] step_now;
    logic             [31:0] load_phase;
    logic             [31:0] freq_now;
    longint                  start;
    nrc_model_attempt        attempt;

    start_medium();
    setup_loop(2, 0, 3, hit_threshold(16), AcqGains, TrkGains);
    model.reg_write('h020, 300);
    read_sector(period, 40, 300, 340);
    read_sector(period, 100, 300, 340);
    drive_medium(100, 0, 0);
    status = model.reg_read('h080);
    flywheel = model.reg_read('h084);
    freq_before = model.reg_read('h08C);
    check(model.loads.size() == 2 && model.loads[1].held && status[8], $sformatf(
          "preset start: %0d loads before it, STATUS 0x%h", model.loads.size(), status));
    check(freq_before != 0 && flywheel != preset_step, $sformatf(
          "preset start: the loop sectors left F at %0d and the step at 0x%h", freq_before, flywheel
          ));
    check(model.reg_read('h0A0) == 32'h01, $sformatf(
          "preset start: IRQ_STATUS 0x%h after good packets", model.reg_read('h0A0)));

    model.reg_write('h008, 'h4000);
    model.reg_write('h024, 100);
    model.reg_write('h004, 32'h0000_0412);
    drive_medium(3, 0, 0);
    start = driven;
    drive_medium(1, 1, 0);
    attempt = model.current;
    check(attempt != null, "preset start: no attempt");
    if (attempt == null) return;
    check(attempt.start == model.word_log[start].first_bit && attempt.found[0] == attempt.start,
          $sformatf("preset start: start %0d, found %0d", attempt.start, attempt.found[0]));
    drive_medium(39, 1, 0);
    drive_medium(5, 1, 1);
    drive_medium(30, 1, 0);
    status = model.reg_read('h080);
    check(
        attempt.resume == model.word_log[start+45].first_bit && attempt.found[1] == attempt.resume,
        $sformatf("preset start: resume %0d, found %0d", attempt.resume, attempt.found[1]));
    check(status[6:4] == StatePreset && status[8], $sformatf(
          "preset start: STATUS 0x%h in the attempt", status));
    step_now   = model.reg_read('h084);
    load_phase = model.reg_read('h098);
    check(step_now == preset_step && load_phase == (('h4000 * longint'(preset_step)) >> 16),
          $sformatf("preset start: step 0x%h, LOAD_PHASE 0x%h", step_now, load_phase));
    check(model.reg_read('h08C) == freq_before, $sformatf(
          "preset start: F moved to %0d", int'(model.reg_read('h08C))));

    drive_medium(20, 0, 0);
    model.reg_write('h004, 32'h0000_0402);
    drive_medium(20, 0, 0);
    step_now = model.reg_read('h084);
    freq_now = model.reg_read('h08C);
    check(step_now == flywheel && freq_now == freq_before, $sformatf(
          "preset start: step 0x%h and F %0d after it, expected 0x%h and %0d",
          step_now,
          int'(freq_now),
          flywheel,
          int'(freq_before)
          ));

    // PRESET_ON_READ loads the zone step at the next preset start
    model.reg_write('h004, 32'h0000_0432);
    drive_medium(3, 0, 0);
    drive_medium(40, 1, 0);
    drive_medium(20, 0, 0);
    check(model.reg_read('h08C) == 0 && model.reg_read('h084) == preset_step, $sformatf(
          "preset start with PRESET_ON_READ: F %0d and step 0x%h", int'(model.reg_read('h08C)),
          model.reg_read('h084)));
    model.reg_write('h004, 32'h0000_0402);
    drive_medium(20, 0, 0);
    check(model.reg_read('h084) == preset_step && model.reg_read('h08C) == 0, $sformatf(
          "loop mode after a preset start with PRESET_ON_READ: step 0x%h, F %0d",
          model.reg_read('h084), int'(model.reg_read('h08C))));
  endtask

  // ===========================================================================
  // Events that meet
  // ===========================================================================
  function automatic bit load_due(longint slot, nrc_slot_kind_e kind);
    foreach (model.slot_events[i]) begin
      if (model.slot_events[i].kind == kind && model.slot_events[i].slot == slot) return 1;
    end
    return 0;
  endfunction

  function automatic void check_states(string label, longint first, longint last, int expected);
    for (longint t = first; t <= last; t++) begin
      check(model.word_log[t].state == expected, $sformatf(
            "%s: slot %0d in state %0d, expected %0d", label, t, model.word_log[t].state, expected
            ));
    end
  endfunction

  // Zone 0 without delay, windows of two words from the word after the
  // start. Three hits end on word start + 6, so the load is due in slot
  // start + 18, and a timeout of one window in slot start + 14.
  task automatic meeting_setup(bit preamble, int timeout, longint start);
    real     period = zone_period(0);
    rc_track track;
    start_medium();
    setup_loop(0, 0, 3, preamble ? hit_threshold(16) : 'hFF_FFFF, 0, 0);
    model.reg_write('h020, 300);
    model.reg_write('h024, 100);
    model.reg_write('h02C, timeout);
    if (preamble) begin
      track = new(8.0 * start - 4.4 * period, period);
      track.write_preamble(128);
      track.to_time = 8.0 * (start + 10);
      tracks.push_back(track);
    end
    drive_medium(start, 0, 0);
  endtask

  task automatic check_meeting_events();
    longint           start = 30;
    nrc_model_attempt attempt;
    bit               bits       [$];
    bit               bad;
    int               cause;

    // a load due after the suspend lands in the search of the second part
    meeting_setup(1, 64, start);
    drive_medium(7, 1, 0);
    attempt = model.current;
    check(load_due(start + 18, SlotLoad), "stale load: no load due in slot start + 18");
    drive_medium(3, 1, 0);
    drive_medium(3, 1, 1);
    drive_medium(47, 1, 0);
    drive_medium(60, 0, 0);
    check(model.loads.size() == 0 && attempt.found[0] < 0, $sformatf(
          "stale load: %0d loads, found index %0d", model.loads.size(), attempt.found[0]));
    check_states("stale load", start, start + 9, StateSearch);
    check_states("stale load", start + 10, start + 12, StateWedge);
    check_states("stale load", start + 13, start + 59, StateSearch);
    check_states("stale load", start + 60, start + 60, StateIdle);

    // a wedge before the timeout's slot suspends the attempt, and the resync
    // search times out in slot start + 11 + 12
    meeting_setup(0, 1, start);
    drive_medium(1, 1, 0);
    attempt = model.current;
    drive_medium(5, 1, 0);
    check(load_due(start + 14, SlotTimeout), "timeout in the wedge: no timeout due");
    drive_medium(3, 1, 1);
    drive_medium(51, 1, 0);
    drive_medium(40, 0, 0);
    check_states("timeout in the wedge", start, start + 5, StateSearch);
    check_states("timeout in the wedge", start + 6, start + 8, StateWedge);
    check_states("timeout in the wedge", start + 9, start + 22, StateSearch);
    check_states("timeout in the wedge", start + 23, start + 59, StateIdle);
    check(
        attempt.resume == model.word_log[start+9].first_bit
            && attempt.stop == model.word_log[start+23].first_bit
            && attempt.stop_cause == CauseNoPreamble,
        $sformatf(
        "timeout in the wedge: resume %0d, end %0d with cause %0d",
        attempt.resume,
        attempt.stop,
        attempt.stop_cause
        ));

    // a gate event in the slot of a load ends the attempt
    meeting_setup(1, 64, start);
    drive_medium(7, 1, 0);
    attempt = model.current;
    check(load_due(start + 18, SlotLoad), "gate at the load: no load due");
    drive_medium(11, 1, 0);
    drive_medium(60, 0, 0);
    packet_bits(0, bits, bad, cause);
    check(
        model.loads.size() == 0 && attempt.stop == model.word_log[start+18].first_bit
            && packets_in_model() == 1 && bad && cause == CauseReadEarly,
        $sformatf(
        "gate at the load: %0d loads, end %0d, %0d packets, cause %0d",
        model.loads.size(),
        attempt.stop,
        packets_in_model(),
        cause
        ));

    // and in the slot of a timeout
    meeting_setup(0, 1, start);
    drive_medium(1, 1, 0);
    attempt = model.current;
    drive_medium(13, 1, 0);
    drive_medium(60, 0, 0);
    packet_bits(0, bits, bad, cause);
    check(
        attempt.stop == model.word_log[start+14].first_bit && packets_in_model() == 1 && bad
            && cause == CauseReadEarly,
        $sformatf(
        "gate at the timeout: end %0d, %0d packets, cause %0d",
        attempt.stop,
        packets_in_model(),
        cause
        ));
  endtask

  // ===========================================================================
  // Required phase from the live taps
  // ===========================================================================
  // Two LMS updates raise g0 by 32 before the start and by 16 five edges
  // after it. With g0 = g3 = 32 the equalizer angle is 0x2000 and PR4 has
  // angle 0, so the required phase is -0x2000 - 0x2000.
  task automatic check_start_taps();
    real                    period = zone_period(0);
    int                     start = 40;
    rc_track                track;
    nrc_ref_adapt::update_t update;
    int                     distance;

    start_medium();
    setup_loop(0, 0, 3, hit_threshold(16), 0, 0);
    foreach (update.delta[i]) update.delta[i] = 0;
    update.clock_edge = 10;
    update.delta[0]   = -(32 <<< 10);
    model.adapt.updates.push_back(update);
    update.clock_edge = start + 5;
    update.delta[0]   = -(16 <<< 10);
    model.adapt.updates.push_back(update);

    track = new(8.0 * start - 4.4 * period, period);
    track.write_preamble(128);
    tracks.push_back(track);
    drive_medium(start, 0, 0);
    drive_medium(40, 1, 0);
    drive_medium(20, 0, 0);

    check(model.loads.size() == 1, $sformatf("live taps: %0d loads", model.loads.size()));
    if (model.loads.size() == 0) return;
    distance = (model.loads[0].required - 'hC000) & 'hFFFF;
    if (distance >= 'h8000) distance = 'h1_0000 - distance;
    check(distance <= 2, $sformatf(
          "live taps: required phase 0x%h, expected 0xC000", model.loads[0].required));
    check(model.reg_read('h040) == 48 && model.regs['h040] == 0, $sformatf(
          "live taps: EQ_TAP0 reads %0d", model.reg_read('h040)));
  endtask

  // ===========================================================================
  // Interrupt flags and cause counters
  // ===========================================================================
  task automatic check_interrupts();
    nrc_servo_result_t        result = '{default: 0};
    logic              [31:0] flags;

    start_medium();
    check(model.reg_read('h0A0) == 0 && model.reg_read('h0A4) == 0 && !model.irq_line(),
          "interrupts after reset");
    for (int c = 1; c <= 6; c++) begin
      check(model.reg_read('h0A8 + 4 * (c - 1)) == 0, $sformatf("CAUSE_COUNT%0d after reset", c));
    end

    // a gate too short for the sync window gives READ_EARLY
    drive_medium(20, 0, 0);
    drive_medium(20, 1, 0);
    drive_medium(100, 0, 0);
    check(packets_in_model() == 1 && model.reg_read('h0A0) == 32'h03 && !model.irq_line(),
          $sformatf("interrupts: IRQ_STATUS 0x%h after a READ_EARLY packet", model.reg_read('h0A0)
          ));
    for (int c = 1; c <= 6; c++) begin
      check(model.reg_read('h0A8 + 4 * (c - 1)) == ((c == CauseReadEarly) ? 1 : 0), $sformatf(
            "interrupts: CAUSE_COUNT%0d is %0d", c, model.reg_read('h0A8 + 4 * (c - 1))));
    end

    // enables, and write 1 to clear with the reserved bits ignored
    model.reg_write('h0A4, 32'hFFFF_FFC2);
    check(model.reg_read('h0A4) == 32'h02 && model.irq_line(), "interrupts: BAD enabled");
    model.reg_write('h0A0, 32'hFFFF_FFC1);
    check(model.reg_read('h0A0) == 32'h02 && model.irq_line(), "interrupts: PACKET cleared");
    model.reg_write('h0A0, 0);
    check(model.reg_read('h0A0) == 32'h02, "interrupts: a write of 0 cleared a flag");
    model.reg_write('h0A0, 32'h02);
    check(model.reg_read('h0A0) == 0 && !model.irq_line(), "interrupts: BAD cleared");

    // a second packet sets both flags again
    drive_medium(20, 1, 0);
    drive_medium(100, 0, 0);
    check(model.reg_read('h0A0) == 32'h03 && model.irq_line() && model.reg_read(
          'h0A8 + 4 * (CauseReadEarly - 1)) == 2, $sformatf(
          "interrupts: IRQ_STATUS 0x%h after the second packet", model.reg_read('h0A0)));
    model.reg_write('h0A0, 32'h3F);

    // a beat dropped at the full output buffer
    model.note_overflow(0);
    check(model.reg_read('h0A0) == 0, "interrupts: OVERFLOW without a drop");
    model.note_overflow(1);
    check(model.reg_read('h0A0) == 32'h04 && model.reg_read('h0BC) == 1 && !model.irq_line(),
          $sformatf(
          "interrupts: IRQ_STATUS 0x%h, CAUSE_COUNT6 %0d after an overflow",
          model.reg_read(
              'h0A0
          ),
          model.reg_read(
              'h0BC
          )
          ));
    model.reg_write('h0A4, 32'h04);
    check(model.irq_line(), "interrupts: OVERFLOW enabled");
    model.reg_write('h0A0, 32'h04);
    check(!model.irq_line(), "interrupts: OVERFLOW cleared");

    // a queued servo result, then one that the full FIFO drops
    model.servo.results.push_back(result);
    check(model.reg_read('h0A0) == 32'h10, $sformatf(
          "interrupts: IRQ_STATUS 0x%h after a servo result", model.reg_read('h0A0)));
    model.reg_write('h0A0, 32'h10);
    model.servo.results.push_back(result);
    model.servo.note_drops(1);
    flags = model.reg_read('h0A0);
    check(flags == 32'h20, $sformatf("interrupts: IRQ_STATUS 0x%h after a dropped result", flags));
  endtask

  // ===========================================================================
  // Start rules
  // ===========================================================================
  // A bare model with DELAY 0 in every zone, so that slot t holds word t. The
  // DELAY writes come before word 0 and only hold words 0 to 2.
  function automatic void start_bare(bit trace = 1);
    model = new();
    model.log_words = 1;
    model.trace_enable = trace;
    for (int z = 0; z < 16; z++)
    model.reg_write('h104 + 32 * z, nrc_model::zone_cfg_reset(z) & 32'hF0FF_FFFF);
  endfunction

  function automatic void step_gates(longint count, bit read_gate, bit servo_gate = 0);
    repeat (count) model.step('0, read_gate, servo_gate);
  endfunction

  // slots at which the machine leaves Idle
  function automatic void start_slots(output longint starts[$]);
    starts.delete();
    foreach (model.word_log[t]) begin
      if (model.word_log[t].state == StateIdle) continue;
      if (t == 0 || model.word_log[t-1].state == StateIdle) starts.push_back(t);
    end
  endfunction

  function automatic void check_starts(string label, longint expected[$], int packets);
    longint starts[$];
    start_slots(starts);
    check(starts == expected, $sformatf("%s: starts %p, expected %p", label, starts, expected));
    check(packets_in_model() == packets, $sformatf(
          "%s: %0d packets, expected %0d", label, packets_in_model(), packets));
  endfunction

  // Reset counts as a change before word 0, and every start or resume keeps
  // the next start eight words away. The rise on word 21 falls before its
  // held start on word 26, so it gives no attempt.
  task automatic check_start_spacing();
    model = new();
    model.log_words = 1;
    step_gates(1, 0);
    step_gates(3, 1);
    step_gates(1, 0);
    step_gates(7, 1);
    step_gates(1, 0);
    step_gates(7, 1);
    step_gates(1, 0);
    step_gates(2, 1);
    step_gates(1, 0);
    step_gates(6, 1);
    step_gates(200, 0);
    check_starts("start spacing", '{2, 10, 18, 26}, 4);
  endtask

  // Changes of CTRL.ZONE, PHASE_PRESET, SECTOR_BITS, SPLIT_BITS and the
  // selected zone's fields hold a start while the change is on word w, w - 1
  // or w - 2. Writes of the same value and writes to another zone hold
  // nothing.
  task automatic check_start_changes();
    start_bare();
    step_gates(20, 0);
    model.reg_write('h004, 32'h0000_0401);
    step_gates(10, 1);
    step_gates(10, 0);
    model.reg_write('h004, 32'h0000_0401);
    step_gates(10, 1);
    step_gates(9, 0);
    model.reg_write('h008, 32'h0000_4000);
    step_gates(1, 0);
    step_gates(10, 1);
    step_gates(10, 0);
    model.reg_write('h10C + 32 * 5, 32'h0000_0303);
    step_gates(10, 1);
    step_gates(8, 0);
    model.reg_write('h118 + 32, 32'h0000_1234);
    step_gates(2, 0);
    step_gates(10, 1);
    step_gates(10, 0);
    model.reg_write('h114 + 32, model.reg_read('h114 + 32));
    step_gates(10, 1);
    step_gates(8, 0);
    model.reg_write('h020, 32'h0000_0400);
    step_gates(2, 0);
    step_gates(10, 1);
    step_gates(10, 0);
    model.reg_write('h024, 32'h0000_0100);
    step_gates(10, 1);
    step_gates(200, 0);
    check_starts("start changes", '{23, 40, 62, 80, 101, 120, 141, 163}, 8);
  endtask

  // Eight one-word attempts eight words apart leave words 11 to 67 low. The
  // ninth rise on word 74 is held until the first of them, low on word 11,
  // leaves the count after word 139, and a fall while held changes nothing.
  task automatic check_attempts_in_flight();
    longint expected[$];
    start_bare();
    step_gates(10, 0);
    for (int k = 0; k < 8; k++) begin
      expected.push_back(10 + 8 * k);
      step_gates(1, 1);
      step_gates(7, 0);
    end
    step_gates(36, 1);
    step_gates(1, 0);
    step_gates(99, 1);
    step_gates(300, 0);
    expected.push_back(140);
    check_starts("attempts in flight", expected, 9);
  endtask

  // A wedge that ends two words after the start resumes on start + 8, one
  // that ends later resumes at once.
  task automatic check_early_resume();
    int lengths[2] = '{2, 10};
    foreach (lengths[i]) begin
      longint start = 20;
      longint resume = (lengths[i] + 2 < 8) ? start + 8 : start + 2 + lengths[i];
      start_bare();
      model.reg_write('h020, 2000);
      model.reg_write('h024, 100);
      step_gates(start, 0);
      step_gates(2, 1);
      step_gates(lengths[i], 1, 1);
      step_gates(30, 1);
      step_gates(200, 0);
      check(
          model.word_log[resume-1].state == StateWedge
            && model.word_log[resume].state == StateSearch,
          $sformatf(
          "wedge of %0d words: slots %0d and %0d in states %0d and %0d",
          lengths[i],
          resume - 1,
          resume,
          model.word_log[resume-1].state,
          model.word_log[resume].state
          ));
    end
  endtask

  // An attempt ends 2^19 words after its start word with the gate still high,
  // and no new attempt starts until the gate has been low.
  task automatic check_attempt_limit();
    longint start = 10;
    longint limit = start + (longint'(1) << 19);
    start_bare(0);
    model.reg_write('h004, 32'h0000_0410);
    step_gates(start, 0);
    step_gates(limit - start + 40, 1);
    check(
        model.word_log[start].state == StatePreset
          && model.word_log[limit-1].state == StatePreset
          && model.word_log[limit].state == StateIdle
          && model.word_log[limit+39].state == StateIdle,
        $sformatf(
        "attempt limit: states %0d, %0d, %0d and %0d",
        model.word_log[start].state,
        model.word_log[limit-1].state,
        model.word_log[limit].state,
        model.word_log[limit+39].state
        ));
    step_gates(1, 0);
    step_gates(10, 1);
    check(model.word_log[limit+41].state == StatePreset,
          "attempt limit: no start after the gate fell");
  endtask

  task automatic check_start_rules();
    check_start_spacing();
    check_start_changes();
    check_attempts_in_flight();
    check_early_resume();
    check_attempt_limit();
  endtask

  // ===========================================================================
  // Test
  // ===========================================================================
  initial begin
    #(WatchdogWords);
    $display("TEST FAILED %s: watchdog after %0d words", test_name, WatchdogWords);
    $fatal(1);
  end

  initial begin
    void'($value$plusargs("test=%s", test_name));
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));

    if (test_name != "selftest" && test_name != "datapath" && test_name != "timing") begin
      $display("TEST FAILED %s: unknown test", test_name);
      $fatal(1);
    end

    if (test_name != "timing") begin
      check_coefficients();
      check_interpolator();
      check_equalizer();
      check_adaptation();
      check_detector();
      check_detector_noisy();
      check_nco();
      check_dc();
      check_registers();
      scenario_dc();
      scenario_epr4();
      scenario_outcomes();
      scenario_delay_line();
    end
    if (test_name != "datapath") begin
      check_cordic();
      check_tone_table();
      check_image_removal();
      check_fit();
      check_preamble_loads();
      check_refinements();
      check_tracking();
      check_loss_of_lock();
      check_no_preamble();
      check_timeout_with_mark();
      check_split_sector(0, 0, 403, 1000, 3);
      check_split_sector(15, 11, 400, 1000, 4);
      check_split_sector(15, 11, 401, 1000, 5);
      check_split_sector(6, 4, 650, 1300, 2);
      check_split_ends();
      check_mark_guard(0);
      check_mark_guard(1);
      check_held_frequency();
      check_held_refinements();
      check_gain_loop();
      check_gain_limits();
      check_latched_zone();
      check_loop_limits();
      check_latched_step();
      check_latched_search();
      check_preset_start();
      check_meeting_events();
      check_start_taps();
      check_interrupts();
      check_start_rules();
    end

    $display("[tb_model] %0d checks, %0d failed", checks, errors);
    if (errors == 0) begin
      $display("TEST PASSED %s", test_name);
      $finish;
    end else begin
      $display("TEST FAILED %s: %s", test_name, first_error);
      $fatal(1);
    end
  end

endmodule
