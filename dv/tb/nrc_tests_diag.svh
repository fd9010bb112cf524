// =============================================================================
// nrc_tests_diag.svh : detection floor and timing jitter
// =============================================================================

// =============================================================================
// Detection floor with the preset phase and the exact rate
// =============================================================================
class nrc_test_floor_preset extends nrc_test_base;

  real   snr_db    = 26.0;
  int    sectors   = 6;
  string case_name = "eq_pr4_d20.txt";
  real   phase_offset = 0.0;

  // Bit errors of one delivered packet against its sector. Missing bits
  // count as errors, and a bad packet counts at least one.
  function int packet_errors(nrc_packet packet, nrc_sector_plan plan, output int first_error);
    int errors = 0;
    first_error = -1;
    foreach (plan.data[k]) begin
      bit wrong = k >= packet.data.size() || packet.data[k] != plan.data[k];
      if (wrong && first_error < 0) first_error = k;
      errors += wrong;
    end
    if (packet.bad) errors += (errors == 0);
    return errors;
  endfunction

  task run_zone(int z, output longint bits, output int errors);
    bits   = 0;
    errors = 0;
    env.wait_quiet();
    program_zone(z);

    // A static sampling-phase error, late by phase_offset bits, for the
    // sensitivity of the floor
    if (phase_offset != 0.0) begin
      real fraction = real'(phase_preset) / 65536.0 + phase_offset;
      phase_preset = int'($floor((fraction - $floor(fraction)) * 65536.0 + 0.5)) & 16'hFFFF;
      env.reg_write(nrc_off_phase_preset(), phase_preset);
    end
    repeat (sectors) begin
      nrc_sector_plan plan = new_plan(ExpectAny);
      nrc_packet      packet;
      int             wrong;
      int             first_error;
      string          outcome;

      plan.writer = new_writer(sector_bits);
      schedule(plan);
      finish_plans();
      packet  = env.scoreboard.packets[$];
      wrong   = packet_errors(packet, plan, first_error);
      outcome = packet.bad ? cause_name(packet.cause) : "good";
      if (wrong > 0)
        $display(
            "floor_preset: zone %0d, gate %.2f bits, %0d errors from data bit %0d, %s",
            z,
            plan.gate_offset,
            wrong,
            first_error,
            outcome
        );
      bits += plan.data.size();
      bits_checked += plan.data.size();
      errors += wrong;
    end
  endtask

  virtual task body();
    int     zones     [3] = '{0, Zones / 2 - 1, Zones - 1};
    longint bits      [3];
    int     errors    [3];
    int     total = 0;

    void'($value$plusargs("snr=%f", snr_db));
    void'($value$plusargs("sectors=%d", sectors));
    void'($value$plusargs("case=%s", case_name));
    void'($value$plusargs("phase_offset=%f", phase_offset));
    load_case(case_name);
    env.source.channel.snr_db = snr_db;
    env.scoreboard.check_latency = 1'b1;
    gate_offset = 1.0 + real'($urandom % 6000) / 1000.0;
    tolerance = 2;
    sector_bits = 4096;
    program_datapath();

    foreach (zones[i]) run_zone(zones[i], bits[i], errors[i]);
    foreach (zones[i]) begin
      $display("FLOOR zone %0d snr %.1f bits %0d errors %0d %s", zones[i], snr_db, bits[i],
               errors[i], case_name);
      total += errors[i];
    end
    report_latency();
    if (total > 0)
      fail_test($sformatf("%0d bit errors with the preset phase at %.1f dB", total, snr_db));
  endtask

endclass

// =============================================================================
// Timing jitter in Track
// =============================================================================
class nrc_test_track_jitter extends nrc_loop_test;

  int  sectors = 2;
  real limit   = 0.05;

  // Phase errors of the bits that Track words sampled over the written part
  // of the sector, appended to errors. The cells are counted from the first
  // bit in Track, so that a slip in acquisition is reported apart
  // (acquire_slip) and does not count as jitter. Returns the number of bits
  // more than half a bit away from their cell.
  function int track_errors(nrc_sector_plan plan, ref real errors[$], output bit acquire_slip);
    nrc_load_t found           [$];
    real       phases          [$];
    int        first_written;
    int        written_end;
    int        index = 0;
    int        slips = 0;
    bit        in_track = 1'b0;
    real       shift = 0.0;

    written_end = plan.writer.nrz.size();

    loads_of(plan, found);
    if (found.size() != 1) fail_test($sformatf("%0d loads in the sector", found.size()));
    phase_track(plan, found[0], plan.gate_end, first_written, phases);
    foreach (env.model.word_log[i]) begin
      nrc_word_obs_t entry = env.model.word_log[i];
      if (entry.word < found[0].word || entry.word > plan.gate_end) continue;
      for (int k = 0; k < entry.count && index < phases.size(); k++, index++) begin
        if (entry.state != nrc_acq_state_track() || first_written + index >= written_end) continue;
        if (!in_track) begin
          in_track = 1'b1;
          shift = $floor(phases[index] + 0.5);
        end
        errors.push_back(phases[index] - shift);
        slips += magnitude(phases[index] - shift) > 0.5;
      end
    end
    acquire_slip = shift != 0.0;
    return slips;
  endfunction

  task run_point(int z, real snr, output real rms);
    real errors[$];
    real sum = 0.0;
    real square = 0.0;
    real mean;
    real worst = 0.0;
    int slips = 0;
    int acquire_slips = 0;
    int bit_errors = 0;

    env.wait_quiet();
    env.source.channel.snr_db = snr;
    select_loop_zone(z);
    repeat (sectors) begin
      nrc_sector_plan plan = loop_plan(ExpectAny, random_offset(0.004), random_offset(8.0));
      nrc_packet      packet;
      bit             acquire_slip;
      int             sector_slips;
      plan.writer = new_writer(sector_bits);
      schedule(plan);
      finish_plans();
      packet = env.scoreboard.packets[$];
      foreach (plan.data[k])
      bit_errors += k >= packet.data.size() || packet.data[k] != plan.data[k];
      sector_slips = track_errors(plan, errors, acquire_slip);
      if (sector_slips > 0 || acquire_slip)
        void'(explain_attempt(plan, packet, $sformatf("zone %0d, %.1f dB", z, snr), 1'b1));
      else void'(explain_attempt(plan, packet, $sformatf("zone %0d, %.1f dB", z, snr)));
      slips += sector_slips;
      acquire_slips += acquire_slip;
      env.model.word_log.delete();
    end

    if (errors.size() == 0) fail_test($sformatf("zone %0d at %.1f dB: no bit in Track", z, snr));
    foreach (errors[i]) begin
      sum += errors[i];
      if (magnitude(errors[i]) > worst) worst = magnitude(errors[i]);
    end
    mean = sum / errors.size();
    foreach (errors[i]) square += (errors[i] - mean) * (errors[i] - mean);
    rms = $sqrt(square / errors.size());
    $display(
        "JITTER zone %0d snr %.1f rms %.4f mean %.4f worst %.3f bits %0d slips %0d %s %0d %s %0d",
        z, snr, rms, mean, worst, errors.size(), slips, "acquire_slips", acquire_slips,
        "bit_errors", bit_errors);
  endtask

  // Every point is printed before the verdict.
  virtual task body();
    int  zones [3] = '{0, Zones / 2 - 1, Zones - 1};
    real snrs  [2] = '{26.0, 20.0};
    real rms   [2][3];
    void'($value$plusargs("sectors=%d", sectors));
    setup_loops();
    preset_on_read = 1'b1;
    sector_bits = 4096;
    program_sync();
    foreach (snrs[s]) foreach (zones[i]) run_point(zones[i], snrs[s], rms[s][i]);
    foreach (snrs[s]) begin
      foreach (zones[i]) begin
        if (rms[s][i] > limit)
          fail_test($sformatf(
                    "zone %0d at %.1f dB: jitter %.4f bit rms", zones[i], snrs[s], rms[s][i]));
      end
    end
  endtask

endclass
