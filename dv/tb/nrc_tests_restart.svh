// =============================================================================
// nrc_tests_restart.svh : read-gate restarts and zone writes around them
// =============================================================================

// =============================================================================
// Restarts across the last window of a search
// =============================================================================
// Every case writes one sector and reads it with a read gate that falls and
// rises again on its preamble. The attempts before the last are cut in their
// preamble, so each ends READ_EARLY with one empty beat. The last attempt
// must deliver the sector whole. The preamble is long enough for a search of
// the last attempt's own windows, and the model judges every beat.
class nrc_test_gate_restart_sweep extends nrc_acq_test;

  localparam int SpareZone = 14;
  localparam int WriteGap = 40;

  int cases;

  // Words from the gate rise to the end of the search of a clean start
  function int search_words(int z);
    int window = zone_setup[z].win32 ? 32 : 16;
    return window * int'(zone_setup[z].win_count) / 8;
  endfunction

  // Preamble that runs about 32 bits past the load of an attempt starting
  // retry_words after the first rise
  function int unsigned preamble_for(int z, longint retry_words);
    real words = real'(retry_words + search_words(z) + 12 - delay_of(z));
    return int'(gate_offset + 8.0 * words / zone_samples_per_bit(z)) + 32;
  endfunction

  // Loop registers of the block beside the model's, for a case that differs
  task show_loop_registers(string what);
    int unsigned addrs[4];
    string       names[4] = '{"FREQ_INT", "NCO_STEP", "LOAD_PHASE", "LOAD_MAG"};
    addrs = '{nrc_off_freq_int(), nrc_off_nco_step(), nrc_off_load_phase(), nrc_off_load_mag()};
    foreach (addrs[i]) begin
      logic [31:0] data;
      env.reg_read(addrs[i], data);
      $display("RESTART %s: %s 0x%08x, model 0x%08x", what, names[i], data, env.model.reg_read(
               addrs[i]));
    end
  endtask

  // ===========================================================================
  // One sector under a gate of several high stretches
  // ===========================================================================
  // highs holds the words of each cut stretch and lows the words of the gap
  // after it. The last stretch reads the sector to its pad.
  task restart_case(int z, longint highs[$], longint lows[$], string what,
                    int unsigned write_zone = 0, bit write_from_rise = 1'b0,
                    bit write_after_fall = 1'b0);
    nrc_sector_plan   parts                         [$];
    nrc_sector_writer writer = new();
    nrc_sector_plan   last;
    nrc_load_t        load;
    longint           first;
    longint           rise;
    longint           retry_words = 0;
    real              finish;
    real              offset = random_offset(0.004);
    longint           landed = -1;
    longint           next_rise;
    int               base = plans.size();

    // a start within eight words of the one before is held
    foreach (highs[i]) retry_words += highs[i] + lows[i];
    if (highs.size() > 1) retry_words += 8;
    gate_offset          = gate_placement();
    writer.preamble_bits = preamble_for(z, retry_words);
    writer.sync_pattern  = sync_pattern;
    writer.sync_length   = sync_length;
    writer.pad_bits      = pad_bits;
    writer.precoder      = postcoder;
    writer.write_random(sector_bits);
    env.wait_quiet();
    select_loop_zone(z);

    // cut attempts, then the one that reads the sector
    first = fresh_medium();
    rise  = first + lead_words;
    foreach (highs[i]) begin
      nrc_sector_plan cut = loop_plan(ExpectReadEarly, offset, gate_offset);
      cut.gate_rise = rise;
      cut.gate_end  = rise + highs[i];
      parts.push_back(cut);
      rise = cut.gate_end + lows[i];
    end
    last            = loop_plan(ExpectGood, offset, gate_offset);
    last.writer     = writer;
    last.data       = writer.data;
    last.gate_rise  = rise;
    last.start_time = 8.0 * parts[0].gate_rise - gate_offset * last.samples_per_bit;
    foreach (parts[i]) parts[i].start_time = last.start_time;

    env.source.channel.amplitude = eq_case.amplitude;
    place_bits(last, writer.nrz, last.start_time);
    finish = last.start_time + (writer.nrz.size() + 2) * last.samples_per_bit;
    last.gate_end = longint'($ceil(finish / 8.0)) + 1;
    medium_free = longint'($ceil((finish + 12.0 * env.source.channel.pw50()) / 8.0)) + 2;

    env.source.add(lead_words, 1'b1);
    foreach (parts[i]) begin
      env.source.add(highs[i], 1'b1, 1'b1);
      env.source.add(lows[i], 1'b1);
      plans.push_back(parts[i]);
    end
    env.source.add(last.gate_end - last.gate_rise, 1'b1, 1'b1);
    env.source.add(16, 1'b1);
    plans.push_back(last);

    // A write of CTRL.ZONE to a copy of the zone, started at the first rise
    // or at the first fall. The model takes it as the access completes, so
    // that word must come at least three words before the next rise, past
    // the longest hold of a start after a zone change.
    next_rise = (parts.size() > 1) ? parts[1].gate_rise : last.gate_rise;
    if (write_from_rise || write_after_fall) begin
      wait_for_word(write_from_rise ? parts[0].gate_rise : parts[0].gate_end - 1);
      zone = write_zone;
      write_live(nrc_off_ctrl(), ctrl_word());
      landed = env.word;
      if (landed + 3 >= next_rise)
        fail_test($sformatf(
                  "%s: the zone write completed at word %0d, rise at %0d", what, landed, next_rise
                  ));
    end

    finish_plans();
    foreach (parts[i]) expect_empty(base + i, env.scoreboard.packets[base+i], CauseReadEarly);
    if ($test$plusargs("restart_detail")) show_loop_registers(what);
    check_sector(last, what, -1, load);
    $display("gate_restart_sweep: %s, load word %0d, %0d words after the last rise%s", what,
             load.word, load.word - last.gate_rise, landed >= 0 ? $sformatf
             (", zone write completed at word %0d", landed) : "");
    cases++;
    if (write_from_rise || write_after_fall) begin
      zone = z;
      env.wait_quiet();
      select_loop_zone(z);
    end
  endtask

  // ===========================================================================
  // Sweeps
  // ===========================================================================
  // A fall on every word of the last window, one word either side, and a
  // rise one or two words later
  task pairs(int z);
    int window_words = zone_setup[z].win32 ? 4 : 2;
    int found = search_words(z);
    for (int fall = found - window_words - 1; fall <= found + 1; fall++) begin
      for (int gap = 1; gap <= 2; gap++)
      restart_case(z, '{fall}, '{gap}, $sformatf(
                   "zone %0d, fall %0d words after the rise, %0d low", z, fall, gap));
    end
  endtask

  // The retry is cut again two words after its rise and rises once more a
  // word later, within the last window of the first search
  task second_restarts(int z);
    int window_words = zone_setup[z].win32 ? 4 : 2;
    int found = search_words(z);
    for (int fall = found - window_words; fall <= found; fall++)
      restart_case(z, '{fall, 2}, '{1, 1}, $sformatf(
                   "zone %0d, fall %0d words after the rise, cut again", z, fall));
  endtask

  // CTRL.ZONE written to a copy of the zone, from the rise of the first
  // search or from its fall in the last window, with the rise after it
  task zone_writes(int z);
    int window_words = zone_setup[z].win32 ? 4 : 2;
    int found = search_words(z);
    zone_setup[SpareZone] = zone_setup[z];
    env.wait_quiet();
    write_zone_entry(SpareZone);
    for (int fall = found - window_words; fall <= found; fall++) begin
      restart_case(z, '{fall}, '{WriteGap}, $sformatf(
                   "zone %0d, zone written from the rise, fall %0d", z, fall), SpareZone, 1'b1,
                   1'b0);
      restart_case(z, '{fall}, '{WriteGap}, $sformatf(
                   "zone %0d, zone written after the fall %0d", z, fall), SpareZone, 1'b0, 1'b1);
    end
  endtask

  // +restart_part=pairs, second or zone runs one sweep alone
  virtual task body();
    string part = "";
    setup_loops();
    preset_on_read = 1'b1;
    sector_bits = 1024;
    program_sync();
    env.scoreboard.check_latency = 1'b1;
    void'($value$plusargs("restart_part=%s", part));
    if (part == "" || part == "pairs") begin
      pairs(0);
      pairs(Zones - 1);
    end
    if (part == "" || part == "second") begin
      second_restarts(0);
      second_restarts(Zones - 1);
    end
    if (part == "" || part == "zone") begin
      zone_writes(0);
      zone_writes(Zones - 1);
    end
    $display("gate_restart_sweep: %0d cases", cases);
  endtask

endclass

// =============================================================================
// Selection
// =============================================================================
function automatic nrc_test_base create_restart_test(string name);
  nrc_test_gate_restart_sweep gate_restart_sweep;
  case (name)
    "gate_restart_sweep": begin
      gate_restart_sweep = new();
      return gate_restart_sweep;
    end
    default: return null;
  endcase
endfunction
