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
  localparam int Candidates = 32;

  int                   cases;

  // Models of a racing CTRL.ZONE write, candidate k applying it before
  // word write_words[k], fed with the words the env drives
  nrc_model             candidates  [Candidates];
  longint               write_words [Candidates];
  logic          [31:0] write_value;
  bit                   feeding;
  nrc_dut_beat_t        delivered   [         $];

  // Words from the gate rise to the end of the search of a clean start
  function int search_words(int z);
    int window = zone_setup[z].win32 ? 32 : 16;
    return window * int'(zone_setup[z].win_count) / 8;
  endfunction

  // Preamble that runs about 32 bits past the load of an attempt starting
  // retry_words after the first rise
  function int unsigned preamble_for(int z, longint retry_words, int delay = -1);
    int  used = (delay < 0) ? delay_of(z) : delay;
    real words = real'(retry_words + search_words(z) + 12 - used);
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
  // Zone writes racing a short restart
  // ===========================================================================
  // The specification does not fix the edge at which an APB write reaches
  // the word clock, so a write that lands within a few words of a gate edge
  // is judged against one model for each candidate word, and the delivered
  // stream must equal one of them exactly.
  task feed_candidates();
    forever begin
      @(negedge env.vif.clk);
      #2ps;
      if (!feeding) continue;
      foreach (candidates[k]) begin
        while (candidates[k].words < env.model.words) begin
          if (candidates[k].words == write_words[k])
            candidates[k].reg_write(nrc_off_ctrl(), write_value);
          candidates[k].step(env.vif.adc_data, env.vif.read_gate, env.vif.servo_gate);
        end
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

  static function bit beat_matches(nrc_dut_beat_t got, nrc_exp_beat_t want);
    if (got.keep != want.keep || got.last != want.last || got.sop != want.sop) return 0;
    if (got.bad != want.bad || got.cause != want.cause) return 0;
    for (int lane = 0; lane < Lanes; lane++) begin
      if (want.keep[lane] && got.data[8*lane+:8] !== want.data[8*lane+:8]) return 0;
    end
    return 1;
  endfunction

  function bit stream_matches(nrc_model model);
    if (model.beats.size() != delivered.size()) return 0;
    foreach (delivered[b]) if (!beat_matches(delivered[b], model.beats[b])) return 0;
    return 1;
  endfunction

  // Fresh candidates with the registers of the env model, brought to its
  // word over the quiet input. After a core reset and no attempt the quiet
  // words leave no state but the NCO.
  function void new_candidates(longint first_word);
    foreach (candidates[k]) begin
      nrc_model model = new();
      foreach (env.model.regs[addr]) model.reg_write(addr, env.model.regs[addr]);
      while (model.words < env.model.words) model.step('0, 1'b0, 1'b0);
      if (model.bit_count() != env.model.bit_count() || model.nco_phase() != env.model.nco_phase())
        fail_test("a candidate model does not start level with the env model");
      candidates[k]  = model;
      write_words[k] = first_word + k;
    end
    delivered.delete();
  endfunction

  // Core reset, then every register the sweep uses, so that the env model
  // and the candidates start from the block's own state
  task fresh_start(int z);
    env.wait_quiet();
    env.core_reset_assert();
    env.wait_words(4);
    plans.delete();
    packets_checked = 0;
    env.scoreboard.packets.delete();
    env.core_reset_release();
    env.wait_apb_ready();
    program_datapath();
    program_loops();
    zone_setup[SpareZone] = zone_setup[z];
    write_zone_entry(SpareZone);
    select_loop_zone(z);
    env.wait_quiet();
  endtask

  // The fall lies on the first word of the last window and the rise gap
  // words later. The write is started at issue words before the fall, and
  // each candidate applies it on one of the Candidates words from there.
  task zone_race(int z, int gap, int issue, string what);
    nrc_sector_plan   cut;
    nrc_sector_plan   retry;
    nrc_sector_writer writer = new();
    longint           first;
    longint           noted;
    longint           done;
    real              finish;
    real              offset = random_offset(0.004);
    int               fall = search_words(z) - (zone_setup[z].win32 ? 4 : 2);
    int               matched                                                [$];
    string            line;

    fresh_start(z);
    gate_offset          = gate_placement();
    // A write that lands in the three-word hold of the cut start holds that
    // start past the rise, so both attempts keep the delay of zero left by
    // the core reset and the retry loads later. Size the preamble for it.
    writer.preamble_bits = preamble_for(z, fall + gap + 4, (issue >= fall) ? 0 : -1);
    writer.sync_pattern  = sync_pattern;
    writer.sync_length   = sync_length;
    writer.pad_bits      = pad_bits;
    writer.precoder      = postcoder;
    writer.write_random(sector_bits);

    cut                          = loop_plan(ExpectReadEarly, offset, gate_offset);
    retry                        = loop_plan(ExpectGood, offset, gate_offset);
    retry.writer                 = writer;
    retry.data                   = writer.data;
    first                        = fresh_medium();
    cut.gate_rise                = first + lead_words;
    cut.gate_end                 = cut.gate_rise + fall;
    cut.start_time               = 8.0 * cut.gate_rise - gate_offset * cut.samples_per_bit;
    retry.gate_rise              = cut.gate_end + gap;
    retry.start_time             = cut.start_time;
    env.source.channel.amplitude = eq_case.amplitude;
    place_bits(retry, writer.nrz, cut.start_time);
    finish = cut.start_time + (writer.nrz.size() + 2) * cut.samples_per_bit;
    retry.gate_end = longint'($ceil(finish / 8.0)) + 1;
    medium_free = longint'($ceil((finish + 12.0 * env.source.channel.pw50()) / 8.0)) + 2;

    new_candidates(cut.gate_end - issue);
    env.scoreboard.model_off = 1'b1;
    feeding = 1'b1;
    env.source.add(lead_words, 1'b1);
    env.source.add(fall, 1'b1, 1'b1);
    env.source.add(gap, 1'b1);
    env.source.add(retry.gate_end - retry.gate_rise, 1'b1, 1'b1);
    env.source.add(16, 1'b1);
    plans.push_back(cut);
    plans.push_back(retry);

    // the racing write of CTRL.ZONE to the copy of the zone
    wait_for_word(cut.gate_end - issue - 1);
    noted = env.word;
    zone = SpareZone;
    write_value = ctrl_word();
    if (noted + 1 != write_words[0])
      fail_test($sformatf("%s: write noted at word %0d, not %0d", what, noted, write_words[0] - 1));
    write_live(nrc_off_ctrl(), write_value);
    done = env.word;
    if (done >= write_words[Candidates-1])
      fail_test($sformatf("%s: the access ended at word %0d, past the last candidate", what, done));

    // The candidates are compared before the plans, so that a packet the
    // plans reject is known to be the model's or not.
    env.wait_packets(plans.size());
    env.wait_words(20);
    feeding = 1'b0;
    foreach (candidates[k]) if (stream_matches(candidates[k])) matched.push_back(k);
    if (matched.size() == 0)
      fail_test($sformatf("%s: no candidate model matches the %0d beats", what, delivered.size()));
    line = $sformatf(
        "zone_race: %s, write from %0d words before the fall to %0d after it",
        what,
        issue,
        done - cut.gate_end
    );
    line = {
      line,
      $sformatf(
          ", %0d candidates match, applying it %0d to %0d words after the fall, delay %0d",
          matched.size(),
          write_words[matched[0]] - cut.gate_end,
          write_words[matched[$]] - cut.gate_end,
          candidates[matched[0]].delay()
      )
    };
    $display("%s", line);
    check_plans();

    zone = z;
    env.scoreboard.model_off = 1'b0;
    cases++;
  endtask

  task zone_races(int z);
    for (int gap = 1; gap <= 2; gap++) begin
      for (int issue = 12; issue >= 0; issue -= 4)
      zone_race(z, gap, issue, $sformatf("zone %0d, rise %0d words after the fall", z, gap));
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

  // +restart_part=pairs, second, zone or race runs one sweep alone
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
    if (part == "" || part == "race") begin
      fork
        feed_candidates();
      join_none
      zone_races(0);
      zone_races(Zones - 1);
      fresh_start(0);
      restart_case(0, '{search_words(0)}, '{1}, "zone 0, after the races");
    end
    $display("gate_restart_sweep: %0d cases", cases);
  endtask

endclass

// =============================================================================
// Start hold after one write near the read-gate rise
// =============================================================================
// With pclk_i on the edges of clk_i, a step of one word in the start of an
// access moves the edge where the write lands by one edge. Each step starts
// from a core reset, so vga_code_o shows 128 until the start of the gate
// loads the preset of its zone. With AGC_GAIN zero and the read gate over a
// quiet medium nothing else moves A, so the start word is the edge at which
// the code leaves 128, less two.
class nrc_test_zone_write_hold extends nrc_test_base;

  localparam int FirstZone  = 3;
  localparam int SecondZone = 9;
  localparam int FirstVga   = 90;
  localparam int SecondVga  = 170;
  localparam int FieldVga   = 110;
  localparam int EarlyStep  = -14;
  localparam int LateStep   = 2;
  localparam int GateWords  = 40;
  localparam int StartHold  = 3;

  // written register per sweep, with its values before and after
  string                     field_names   [5] = '{
      "CTRL.ZONE", "ZONE_CFG VGA", "PHASE_PRESET", "SECTOR_BITS", "SPLIT_BITS"
  };
  int unsigned               phase_before      = 'h1000;
  int unsigned               phase_after       = 'h9000;
  int unsigned               length_before     = 4096;
  int unsigned               length_after      = 2048;
  int unsigned               split_after       = 1024;

  // outcome per sweep and step: start word less the rise, and its code
  int                        start_offset  [5] [int];
  int                        start_code    [5] [int];

  function logic [31:0] agc_ctrl(int z);
    zone = z;
    return ctrl_word() | (32'd1 << nrc_ctrl_agc_en_shift());
  endfunction

  task fresh_reset();
    env.wait_quiet();
    env.core_reset_assert();
    env.wait_words(4);
    plans.delete();
    packets_checked = 0;
    env.scoreboard.packets.delete();
    env.core_reset_release();
    env.wait_apb_ready();
    clear_vga_trace();
  endtask

  task program_step();
    reset_zone_setup();
    program_sync();
    zone_setup[FirstZone].vga  = FirstVga;
    zone_setup[SecondZone].vga = SecondVga;
    env.reg_write(nrc_off_zone_cfg(FirstZone), zone_cfg_word(FirstZone));
    env.reg_write(nrc_off_zone_cfg(SecondZone), zone_cfg_word(SecondZone));
    env.reg_write(nrc_off_phase_preset(), phase_before);
    env.reg_write(nrc_off_sector_bits(), length_before);
    env.reg_write(nrc_off_split_bits(), 0);
    env.reg_write(nrc_off_agc_gain(), 0);
    env.reg_write(nrc_off_ctrl(), agc_ctrl(FirstZone));
    samples_per_bit     = zone_samples_per_bit(FirstZone);
    env.scoreboard.zone = FirstZone;
  endtask

  function void write_of(int field, output int unsigned addr, output logic [31:0] value);
    case (field)
      0: begin
        addr  = nrc_off_ctrl();
        value = agc_ctrl(SecondZone);
      end
      1: begin
        zone_setup[FirstZone].vga = FieldVga;
        addr  = nrc_off_zone_cfg(FirstZone);
        value = zone_cfg_word(FirstZone);
      end
      2: begin
        addr  = nrc_off_phase_preset();
        value = phase_after;
      end
      3: begin
        addr  = nrc_off_sector_bits();
        value = length_after;
      end
      default: begin
        addr  = nrc_off_split_bits();
        value = split_after;
      end
    endcase
  endfunction

  // One gate over a quiet medium with the write started at edge rise + step.
  // The model takes the write when the access completes, which changes
  // nothing it predicts, because the gate ends inside the sync window and
  // every start gives one empty READ_EARLY beat.
  task run_step(int field, int step);
    nrc_sector_plan        plan;
    int unsigned           addr;
    logic           [31:0] value;
    logic           [31:0] unused;
    bit                    err;
    longint                shown = -1;

    fresh_reset();
    program_step();
    plan = empty_gate(ExpectReadEarly, GateWords);
    write_of(field, addr, value);

    while (env.word < plan.gate_rise + step) env.wait_words(1);
    if (env.word != plan.gate_rise + step)
      fail_test($sformatf("%s: access due at edge %0d, now %0d", field_names[field],
                          plan.gate_rise + step, env.word));
    env.apb.transfer(1'b1, 12'(addr), value, 4'hF, unused, err, 1'b1);
    if (err) fail_test($sformatf("%s: write refused", field_names[field]));
    env.model.reg_write(addr, value);
    if (addr == nrc_off_ctrl()) env.note_zone(SecondZone);
    finish_plans();

    for (longint e = plan.gate_rise - 16; e <= plan.gate_end; e++) begin
      if (!vga_port.exists(e)) fail_test($sformatf("no VGA code traced for edge %0d", e));
      if (vga_port[e] != 8'd128) begin
        shown = e;
        break;
      end
    end
    if (shown < 0) fail_test($sformatf("%s, step %0d: no start seen", field_names[field], step));
    start_offset[field][step] = int'(shown - 2 - plan.gate_rise);
    start_code[field][step]   = vga_port[shown];
    $display("zone_write_hold: %s, access at rise %0d, start at rise + %0d with code %0d",
             field_names[field], step, start_offset[field][step], start_code[field][step]);
  endtask

  function string outcome_list(int field);
    string line = "";
    for (int step = EarlyStep; step <= LateStep; step++)
      line = {line, $sformatf(" %0d:%0d/%0d", step, start_offset[field][step],
                              start_code[field][step])};
    return line;
  endfunction

  // Early steps start on the rise with the new value, exactly three
  // consecutive steps hold the start to rise + 1, + 2 and + 3 with the new
  // value, and later steps start on the rise with the old value. This puts
  // the effect of every write at one landing edge. Returns the first held
  // step.
  function int check_sweep(int field, int old_code, int new_code);
    string name = field_names[field];
    int    held[$];
    for (int step = EarlyStep; step <= LateStep; step++)
      if (start_offset[field][step] != 0) held.push_back(step);
    if (held.size() != StartHold || held[$] - held[0] != StartHold - 1)
      fail_test($sformatf("%s: %0d steps hold the start, expected %0d in a row (step:start/code)%s",
                          name, held.size(), StartHold, outcome_list(field)));
    if (held[0] == EarlyStep || held[$] == LateStep)
      fail_test($sformatf("%s: the sweep does not reach both sides of the hold%s", name,
                          outcome_list(field)));
    for (int step = EarlyStep; step <= LateStep; step++) begin
      int index    = step - held[0];
      int expected = (index >= 0 && index < StartHold) ? index + 1 : 0;
      int code     = (step <= held[$]) ? new_code : old_code;
      if (start_offset[field][step] != expected || start_code[field][step] != code)
        fail_test($sformatf("%s, step %0d: start at rise + %0d with code %0d, expected + %0d with %0d",
                            name, step, start_offset[field][step], start_code[field][step],
                            expected, code));
    end
    return held[0];
  endfunction

  virtual task body();
    int first_held[5];
    if (!$test$plusargs("pclk_on_clk")) fail_test("zone_write_hold needs +pclk_on_clk");
    load_case("eq_pr4_d20.txt");
    env.source.channel.noise_on = 1'b0;
    preset_on_read = 1'b1;
    fork
      trace_vga();
    join_none

    foreach (field_names[field])
      for (int step = EarlyStep; step <= LateStep; step++) run_step(field, step);

    // Every hold field is applied at the same edge for one access start, so
    // all sweeps hold the start from the same step
    first_held[1] = check_sweep(1, FirstVga, FieldVga);
    for (int field = 2; field < 5; field++) first_held[field] = check_sweep(field, FirstVga, FirstVga);
    first_held[0] = check_sweep(0, FirstVga, SecondVga);
    foreach (first_held[field])
      $display("zone_write_hold: %s holds the start from step %0d to %0d", field_names[field],
               first_held[field], first_held[field] + StartHold - 1);
    foreach (first_held[field])
      if (first_held[field] != first_held[0])
        fail_test($sformatf("%s holds the start from step %0d, %s from step %0d",
                            field_names[field], first_held[field], field_names[0],
                            first_held[0]));
  endtask

endclass

// =============================================================================
// Selection
// =============================================================================
function automatic nrc_test_base create_restart_test(string name);
  nrc_test_gate_restart_sweep gate_restart_sweep;
  nrc_test_zone_write_hold    zone_write_hold;
  case (name)
    "gate_restart_sweep": begin
      gate_restart_sweep = new();
      return gate_restart_sweep;
    end
    "zone_write_hold": begin
      zone_write_hold = new();
      return zone_write_hold;
    end
    default: return null;
  endcase
endfunction
