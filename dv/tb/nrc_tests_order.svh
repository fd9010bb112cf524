// =============================================================================
// nrc_tests_order.svh : starts after a timed-out search, loop delay per zone
// =============================================================================

// =============================================================================
// Gate scripts around a search timeout
// =============================================================================
// Every case has two read-gate rises. The zone's VGA preset is rewritten
// after the first start, and with AGC_GAIN zero only a start moves A, so
// each start shows on vga_code_o from the second edge after its word.
class nrc_order_test extends nrc_acq_test;

  localparam int SecondVga = 128;
  localparam int SlotLag = 12;
  localparam int WindowWords = 2;

  int unsigned timeout_windows     = 10;
  int          first_vga           = 124;
  bit          keep_going;
  int          cases;
  int          failed_cases;
  string       failures       [$];

  // gates per word from script_first on
  longint      script_first;
  bit          read_script    [$];
  bit          servo_script   [$];

  // start words of the model, in order, and the slots of its search
  // results with whether each was a timeout
  longint      model_starts   [$];
  longint      starts_seen;
  longint      result_slots   [$];
  bit          result_timeouts[$];

  function new();
    snr_db = 30.0;
  endfunction

  // ===========================================================================
  // Settings
  // ===========================================================================
  // Closed loops with the reset zone table, PRESET_ON_READ and AGC_EN with
  // AGC_GAIN zero, a split sector of 300 + 300 bits
  task setup_order();
    keep_going = $test$plusargs("keep_going");
    void'($value$plusargs("timeout_windows=%d", timeout_windows));
    setup_loops();
    preset_on_read = 1'b1;
    sector_bits    = 600;
    split_bits     = 300;
    program_sync();
    pre_timeout = timeout_windows;
    env.reg_write(nrc_off_pre_timeout(), pre_timeout);
    env.reg_write(nrc_off_agc_gain(), 0);
    if (keep_going) env.scoreboard.collect_only = 1'b1;
    fork
      trace_vga();
      trace_model_starts();
    join_none
  endtask

  task select_order_zone(int z);
    env.wait_quiet();
    select_loop_zone(z);
    env.reg_write(nrc_off_ctrl(), ctrl_word() | (32'd1 << nrc_ctrl_agc_en_shift()));
  endtask

  task set_vga_quiet(int z, int vga);
    zone_setup[z].vga = vga;
    env.reg_write(nrc_off_zone_cfg(z), zone_cfg_word(z));
  endtask

  // The second VGA preset, written once the first attempt has latched its
  // zone. The access must land three words before the next rise, or the
  // change itself would hold that start.
  task set_vga_live(int z, longint first_rise, longint next_rise, string what);
    wait_for_word(first_rise + 1);
    zone_setup[z].vga = SecondVga;
    write_live(nrc_off_zone_cfg(z), zone_cfg_word(z));
    if (env.word + 3 >= next_rise)
      fail_test(
          $sformatf(
          "%s: the VGA write completed at word %0d, next rise at %0d", what, env.word, next_rise));
  endtask

  task trace_model_starts();
    forever begin
      @(negedge env.vif.clk);
      #3ps;
      if (env.model.attempts_started < starts_seen) starts_seen = 0;
      while (starts_seen < env.model.attempts_started) begin
        model_starts.push_back(env.model.acq_start_word);
        starts_seen++;
      end
      foreach (env.model.slot_events[i]) begin
        nrc_slot_event item = env.model.slot_events[i];
        bit            timeout = item.kind == SlotTimeout;
        bit            known = 1'b0;
        if (item.kind != SlotLoad && !timeout) continue;
        for (int k = result_slots.size() - 1; k >= 0 && k >= result_slots.size() - 8; k--)
        if (result_slots[k] == item.slot && result_timeouts[k] == timeout) known = 1'b1;
        if (!known) begin
          result_slots.push_back(item.slot);
          result_timeouts.push_back(timeout);
        end
      end
    end
  endtask

  // ===========================================================================
  // Gate script
  // ===========================================================================
  function void script_begin(longint first, longint words);
    script_first = first;
    read_script.delete();
    servo_script.delete();
    repeat (words) begin
      read_script.push_back(1'b0);
      servo_script.push_back(1'b0);
    end
  endfunction

  function void script_read(longint from, longint to, bit value);
    for (longint w = from; w <= to; w++) read_script[w-script_first] = value;
  endfunction

  function void script_servo(longint from, longint to);
    for (longint w = from; w <= to; w++) servo_script[w-script_first] = 1'b1;
  endfunction

  // Runs of equal gates as segments, then 16 quiet words
  function void script_play();
    int run = 0;
    if (env.source.tail_word() != script_first) fail_test("gate script does not start at the tail");
    foreach (read_script[i]) begin
      run++;
      if (i == read_script.size() - 1 || read_script[i+1] != read_script[i] ||
          servo_script[i+1] != servo_script[i]) begin
        env.source.add(run, 1'b1, read_script[i], servo_script[i]);
        run = 0;
      end
    end
    env.source.add(16, 1'b1);
  endfunction

  function void place_random(real from_time, real to_time, real spb);
    bit nrz[$];
    int count = int'($floor((to_time - from_time) / spb)) - 1;
    repeat (count) nrz.push_back(1'($urandom));
    env.source.channel.samples_per_bit = spb;
    if (nrz.size() > 0) env.source.channel.place(nrz, from_time);
  endfunction

  // Split sector from a rise at word rise, gate_offset bits into its
  // preamble, after random bits from time from_time. Fills the plan's times
  // and wedge.
  function void place_split_sector(nrc_sector_plan plan, real from_time, longint rise,
                                   longint wedge_words);
    real              spb = plan.samples_per_bit;
    real              part_end;
    real              finish;
    nrc_sector_writer resync = new();

    resync.preamble_bits = 160;
    resync.sync_pattern  = sync_pattern;
    resync.sync_length   = sync_length;
    resync.pad_bits      = pad_bits;
    resync.precoder      = postcoder;
    resync.write_random(sector_bits - split_bits);
    plan.writer = new_writer(split_bits);
    plan.resync = resync;
    plan.data   = plan.writer.data;
    foreach (resync.data[i]) plan.data.push_back(resync.data[i]);

    plan.gate_rise               = rise;
    plan.start_time              = 8.0 * rise - plan.gate_offset * spb;
    env.source.channel.amplitude = eq_case.amplitude;
    place_random(from_time, plan.start_time, spb);
    place_bits(plan, plan.writer.nrz, plan.start_time);
    part_end         = plan.start_time + (plan.writer.nrz.size() + 2) * spb;
    plan.servo_rise  = longint'($ceil(part_end / 8.0)) + 1;
    plan.servo_fall  = plan.servo_rise + wedge_words;
    plan.resync_time = 8.0 * plan.servo_fall - plan.resync_offset * spb;
    place_random(8.0 * plan.servo_rise, plan.resync_time - 24.0 * spb, spb);
    env.source.channel.place(resync.nrz, plan.resync_time);
    finish        = plan.resync_time + (resync.nrz.size() + 2) * spb;
    plan.gate_end = longint'($ceil(finish / 8.0)) + 1;
    medium_free   = longint'($ceil((finish + 12.0 * env.source.channel.pw50()) / 8.0)) + 2;
  endfunction

  // ===========================================================================
  // Starts seen on vga_code_o
  // ===========================================================================
  // Words whose start loads show as a change of the code from edge w + 2,
  // between edges from and to
  function void port_starts(longint from, longint to, output longint starts[$]);
    starts = {};
    for (longint e = from; e <= to; e++) begin
      if (!vga_port.exists(e) || !vga_port.exists(e - 1))
        fail_test($sformatf("no VGA code traced for edge %0d", e));
      if (vga_port[e] !== vga_port[e-1]) starts.push_back(e - 2);
    end
  endfunction

  function void model_starts_between(longint from, longint to, output longint starts[$]);
    starts = {};
    foreach (model_starts[i])
    if (model_starts[i] >= from && model_starts[i] <= to) starts.push_back(model_starts[i]);
  endfunction

  static function string word_list(longint words[$]);
    string line = "";
    foreach (words[i]) line = {line, (i == 0) ? "" : " ", $sformatf("%0d", words[i])};
    return (words.size() == 0) ? "none" : line;
  endfunction

  static function bit same_words(longint a[$], longint b[$]);
    if (a.size() != b.size()) return 1'b0;
    foreach (a[i]) if (a[i] != b[i]) return 1'b0;
    return 1'b1;
  endfunction

  // A failed case stops the test, or with +keep_going is noted and the run
  // goes on
  function void case_failed(string line);
    failures.push_back(line);
    $display("CASE FAILED %s", line);
    if (!keep_going) fail_test(line);
  endfunction

  // Start words on the port against the model and, where given, against the
  // specification's own rule
  function void check_starts(longint from, longint to, longint expected[$], string what);
    longint got        [$];
    longint model      [$];
    string  got_text;
    string  model_text;
    string  rule_text;
    port_starts(from + 2, to + 2, got);
    model_starts_between(from, to, model);
    got_text   = word_list(got);
    model_text = word_list(model);
    rule_text  = word_list(expected);
    if (expected.size() > 0 && !same_words(model, expected))
      case_failed($sformatf(
                  "%s: the model starts on words %s, the rule gives %s", what, model_text, rule_text
                  ));
    if (!same_words(got, model))
      case_failed(
          $sformatf(
          "%s: starts on words %s (vga_code_o), the model starts on %s", what, got_text, model_text
          ));
  endfunction

  // Beats of the case against the model's, packet by packet
  function void compare_collected(string what);
    nrc_dut_beat_t got        [$] = env.scoreboard.collected;
    nrc_exp_beat_t want       [$] = env.scoreboard.collected_model;
    int            packet = 0;
    env.scoreboard.collected.delete();
    env.scoreboard.collected_model.delete();
    for (int b = 0; b < got.size() || b < want.size(); b++) begin
      string got_text = "none";
      string want_text = "none";
      bit    differ = b >= got.size() || b >= want.size();
      if (b < got.size())
        got_text = nrc_scoreboard::describe(
            got[b].data, got[b].keep, got[b].sop, got[b].last, got[b].bad, got[b].cause
        );
      if (b < want.size())
        want_text = nrc_scoreboard::describe(
            want[b].data, want[b].keep, want[b].sop, want[b].last, want[b].bad, want[b].cause
        );
      if (!differ) begin
        differ = got[b].keep != want[b].keep || got[b].last != want[b].last ||
            got[b].sop != want[b].sop || got[b].bad != want[b].bad || got[b].cause != want[b].cause;
        for (int lane = 0; lane < Lanes; lane++)
        if (want[b].keep[lane] && got[b].data[8*lane+:8] !== want[b].data[8*lane+:8]) differ = 1'b1;
      end
      if (differ) begin
        case_failed(
            $sformatf(
            "%s: packet %0d beat %0d: got %s, expected %s", what, packet, b, got_text, want_text));
        return;
      end
      if (want[b].last) packet++;
    end
  endfunction

  // Packets and the code of every edge against the model, or with
  // +keep_going the same judged case by case, with the outcome of each
  // packet beside the model's
  function void check_case(longint from, longint to, int model_bad, string what);
    nrc_packet packets                               [$] = env.scoreboard.packets;
    string     line = $sformatf("%s: packets", what);
    if (!keep_going) begin
      check_plans();
      check_vga_model(from, to, what);
      return;
    end
    compare_collected(what);
    for (longint e = from; e <= to; e++) begin
      if (vga_port[e] !== vga_model[e]) begin
        case_failed($sformatf(
                    "%s: vga_code_o is %0d after edge %0d, the model gives %0d",
                    what,
                    vga_port[e],
                    e,
                    vga_model[e]
                    ));
        break;
      end
    end
    for (int i = packets_checked; i < packets.size(); i++) begin
      nrc_packet packet = packets[i];
      line = {
        line,
        $sformatf(
            " %s/%0d bits", packet.bad ? cause_name(packet.cause) : "good", packet.data.size()
        )
      };
      if (i < plans.size() && plans[i].expect_kind == ExpectGood &&
          (packet.bad || packet.data.size() != plans[i].data.size()))
        case_failed($sformatf("%s: packet %0d is not the whole sector", what, i));
      if (i < plans.size() && plans[i].expect_kind == ExpectNoPreamble &&
          (!packet.bad || packet.cause != CauseNoPreamble))
        case_failed($sformatf("%s: packet %0d is not NO_PREAMBLE", what, i));
    end
    $display("%s, %0d bad in the model", line, model_bad);
    packets_checked = plans.size();
  endfunction

  // The starts are judged 16 words after the model's second one, which
  // shows a start up to 16 words late and comes before any packet of the
  // second attempt reaches the scoreboard.
  task finish_case(longint from, longint to, longint expected[$], string what);
    longint      model                              [$];
    int          noted = failures.size();
    int unsigned bad_before = env.model.packets_bad;
    do begin
      env.wait_words(1);
      model_starts_between(from, to, model);
    end while (model.size() < 2 && env.word < to);
    if (model.size() < 2)
      fail_test($sformatf("%s: the model makes %0d starts, the case needs two", what, model.size()
                ));
    wait_for_word(model[$] + 20);
    check_starts(from, env.word - 4, expected, what);
    env.wait_packets(plans.size());
    check_case(from, to + 2, int'(env.model.packets_bad - bad_before), what);
    if (failures.size() != noted) failed_cases++;
    cases++;
  endtask

  task report_cases(string name);
    $display("%s: %0d cases, %0d failed", name, cases, failed_cases);
    if (failed_cases > 0)
      fail_test($sformatf("%0d of %0d cases failed, first: %s", failed_cases, cases, failures[0]));
  endtask

endclass

// =============================================================================
// Wedge after the timeout slot, zone 15
// =============================================================================
// The read gate rises on word R over random data, so window T ends in
// w_e = R + 2T and the timeout is slotted at w_e + 12, which holds word w_e
// at DELAY 12. The servo gate is high on word w_e + 2 only, slotted after
// the timeout, and the read gate is low on word w_e + 4 and rises on
// w_e + 5 into the preamble of a split sector. The attempt ended at its
// timeout, so the wedge has nothing to suspend and the new start counts
// from R alone.
class nrc_test_timeout_wedge extends nrc_order_test;

  localparam int Zone = 15;
  localparam int Cases = 32;
  localparam int Threshold = 15000;
  localparam int WedgeWords = 20;

  task run_case(int index);
    nrc_sector_plan timed;
    nrc_sector_plan plan;
    longint         first;
    longint         rise;
    longint         last_window;
    longint         next_rise;
    longint         expected    [$];
    string          what;

    select_order_zone(Zone);
    set_vga_quiet(Zone, first_vga);
    first = fresh_medium();
    rise = first + lead_words;
    last_window = rise + timeout_windows * WindowWords;
    next_rise = last_window + 5;
    what = $sformatf("zone %0d case %0d, rise %0d, w_e %0d", Zone, index, rise, last_window);

    timed = new_plan(ExpectNoPreamble);
    timed.gate_rise = rise;
    timed.gate_end = last_window + 4;
    plan = loop_plan(ExpectGood, random_offset(0.002), 1.0 + 4.0 * nrc_random::uniform());
    plan.resync_offset = gate_placement();
    place_split_sector(plan, 8.0 * first, next_rise, WedgeWords);

    script_begin(first, plan.gate_end - first);
    script_read(rise, last_window + 3, 1'b1);
    script_servo(last_window + 2, last_window + 2);
    script_read(next_rise, plan.gate_end - 1, 1'b1);
    script_servo(plan.servo_rise, plan.servo_fall - 1);
    script_play();
    plans.push_back(timed);
    plans.push_back(plan);

    set_vga_live(Zone, rise, next_rise, what);
    expected = '{rise, next_rise};
    finish_case(rise - 4, plan.gate_end, expected, what);
  endtask

  // The first gate runs at a VGA preset of 112. At 124 the random data
  // passed the threshold of 15000 in six windows in a row, and was found as
  // a preamble, in 5 of 128 cases.
  virtual task body();
    first_vga = 112;
    setup_order();
    zone_setup[Zone].pre_thresh = Threshold;
    write_zone_entry(Zone);
    for (int i = 0; i < Cases; i++) run_case(i);
    report_cases("timeout_wedge");
  endtask

endclass

// =============================================================================
// Wedges after the timeout slot, every zone of DELAY 6 to 12
// =============================================================================
// A wedge that starts in a slot after w_e + 12 and ends by word w_e + 8,
// and a rise 1 to 6 words after the servo gate falls, with the read gate
// low on the word before the rise. The second gate lies over random data
// and ends before its sync window, and the model judges its packet.
class nrc_test_timeout_wedge_sweep extends nrc_order_test;

  localparam int LastWedgeWord = 8;
  localparam int LongestWedge = 7;
  localparam int LongestGap = 6;
  localparam int SecondGate = 24;

  task run_case(int z, int after, int length, int gap);
    nrc_sector_plan timed;
    nrc_sector_plan next;
    longint         first;
    longint         rise;
    longint         last_window;
    longint         servo_fall;
    longint         next_rise;
    longint         last;
    longint         expected                      [$];
    real            spb = zone_samples_per_bit(z);
    string          what;

    set_vga_quiet(z, first_vga);
    first = fresh_medium();
    rise = first + lead_words;
    last_window = rise + timeout_windows * WindowWords;
    servo_fall = last_window + after + length;
    next_rise = servo_fall + gap;
    last = next_rise + SecondGate;
    what = $sformatf(
        "zone %0d, wedge w_e + %0d to + %0d, rise %0d after the fall",
        z,
        after,
        after + length - 1,
        gap
    );

    timed = new_plan(ExpectNoPreamble);
    timed.gate_rise = rise;
    timed.gate_end = next_rise - 1;
    next = new_plan(ExpectAny);
    next.gate_rise = next_rise;
    next.gate_end = last;
    env.source.channel.amplitude = eq_case.amplitude;
    place_random(8.0 * first, 8.0 * (last + 4), spb);
    medium_free = last + 8;

    script_begin(first, last - first);
    script_read(rise, next_rise - 2, 1'b1);
    script_servo(last_window + after, servo_fall - 1);
    script_read(next_rise, last - 1, 1'b1);
    script_play();
    plans.push_back(timed);
    plans.push_back(next);

    set_vga_live(z, rise, next_rise, what);
    expected = '{rise, next_rise};
    finish_case(rise - 4, last, expected, what);
  endtask

  // A zone with +sweep_zone=z runs alone.
  virtual task body();
    int only = -1;
    setup_order();
    void'($value$plusargs("sweep_zone=%d", only));
    for (int z = 0; z < Zones; z++) begin
      int delay = delay_of(z);
      if (delay < 6 || delay > 12 || (only >= 0 && z != only)) continue;
      select_order_zone(z);
      for (int after = SlotLag + 1 - delay; after <= LastWedgeWord; after++) begin
        for (
            int length = 1; length <= LongestWedge && after + length - 1 <= LastWedgeWord; length++
        ) begin
          for (int gap = 1; gap <= LongestGap; gap++) run_case(z, after, length, gap);
        end
      end
      set_vga_quiet(z, 128);
    end
    report_cases("timeout_wedge_sweep");
  endtask

endclass

// =============================================================================
// Neighbours of the timeout ordering, judged by the model
// =============================================================================
// Wedges slotted one before, on and one after the slot of a timeout or of a
// load, wedges across the timeout slot, and a resume search that times out
// with a second wedge near its own slot. The start words on vga_code_o, the
// packets and the code of every edge are held against the model. The VGA
// write between the starts must land before the earliest rise here, which
// needs +pclk_on_clk.
class nrc_test_timeout_wedge_probe extends nrc_order_test;

  localparam int WedgeWords = 20;

  int     gaps   [2]  = '{2, 9};
  longint no_rule[$];

  // Preamble from just before the rise to a word past the last window of
  // the search, or to six bits before the next preamble. Returns its end.
  function real place_tone(longint first, longint rise, longint last_window, longint next_rise,
                           real spb);
    nrc_sector_writer tone = new();
    real              start = 8.0 * rise - gate_placement() * spb;
    real              finish = 8.0 * (last_window + 2);
    if (finish > 8.0 * next_rise - 6.0 * spb) finish = 8.0 * next_rise - 6.0 * spb;
    tone.preamble_bits = int'($floor((finish - start) / spb));
    tone.sync_pattern  = sync_pattern;
    tone.sync_length   = 0;
    tone.pad_bits      = 0;
    tone.precoder      = postcoder;
    tone.write_random(0);
    place_random(8.0 * first, start, spb);
    env.source.channel.samples_per_bit = spb;
    env.source.channel.place(tone.nrz, start);
    return start + tone.nrz.size() * spb;
  endfunction

  // One probe. The first gate rises lead_words after the tail, over random
  // data or a preamble (found), the wedges are given relative to the rise,
  // and the next rise comes gap words after the last wedge. The second gate
  // reads a split sector. result_slot is the slot, relative to the rise,
  // where the model must put the search result that the case is placed
  // around, negative when the wedges leave none.
  task run_probe(int z, longint wedge_at[$], longint wedge_length[$], int gap, bit found,
                 longint result_slot, bit timeout, string what);
    nrc_sector_plan first_plan;
    nrc_sector_plan next;
    longint         first;
    longint         rise;
    longint         next_rise;
    longint         last_window;
    real            spb = zone_samples_per_bit(z);
    int             windows = found ? int'(zone_setup[z].win_count) : int'(timeout_windows);

    set_vga_quiet(z, first_vga);
    first                        = fresh_medium();
    rise                         = first + lead_words;
    last_window                  = rise + windows * WindowWords;
    next_rise                    = rise + wedge_at[$] + wedge_length[$] + gap;
    what                         = $sformatf("zone %0d, %s, rise %0d", z, what, rise);
    env.source.channel.amplitude = eq_case.amplitude;

    first_plan                   = new_plan(ExpectAny);
    first_plan.gate_rise         = rise;
    first_plan.gate_end          = next_rise - 1;
    next                         = loop_plan(ExpectAny, 0.0, 1.0 + 4.0 * nrc_random::uniform());
    next.resync_offset           = gate_placement();
    if (found) begin
      real tone_end = place_tone(first, rise, last_window, next_rise, spb);
      place_split_sector(next, tone_end, next_rise, WedgeWords);
    end else begin
      place_split_sector(next, 8.0 * first, next_rise, WedgeWords);
    end

    script_begin(first, next.gate_end - first);
    script_read(rise, next_rise - 2, 1'b1);
    foreach (wedge_at[i])
      script_servo(rise + wedge_at[i], rise + wedge_at[i] + wedge_length[i] - 1);
    script_read(next_rise, next.gate_end - 1, 1'b1);
    script_servo(next.servo_rise, next.servo_fall - 1);
    script_play();
    plans.push_back(first_plan);
    plans.push_back(next);

    set_vga_live(z, rise, next_rise, what);
    finish_case(rise - 4, next.gate_end, no_rule, what);
    if (result_slot >= 0) check_result_slot(rise + result_slot, timeout, what);
  endtask

  // The stimulus must put the search result where the case says.
  function void check_result_slot(longint slot, bit timeout, string what);
    string near = "";
    foreach (result_slots[i]) begin
      if (result_slots[i] == slot && result_timeouts[i] == timeout) return;
      if (result_slots[i] > slot - 64 && result_slots[i] < slot + 64)
        near = {
          near, $sformatf(" %s %0d", result_timeouts[i] ? "timeout" : "load", result_slots[i])
        };
    end
    fail_test($sformatf(
              "%s: the model has no %s in slot %0d (near it:%s), the probe is misplaced",
              what,
              timeout ? "timeout" : "load",
              slot,
              near
              ));
  endfunction

  // A wedge whose first slot lies offset from the slot of the first search's
  // result, w_e + 12, starts on word w_e + 12 + offset - D.
  task result_neighbours(int z, bit found);
    int     windows = found ? int'(zone_setup[z].win_count) : int'(timeout_windows);
    longint slot = windows * WindowWords + SlotLag;
    string  kind = found ? "load" : "timeout";
    for (int offset = -1; offset <= 1; offset++) begin
      for (int length = 1; length <= 3; length += 2) begin
        foreach (gaps[g]) begin
          longint at = slot + offset - delay_of(z);
          run_probe(z, '{at}, '{length}, gaps[g], found, (at > windows * WindowWords) ? slot : -1,
                    !found, $sformatf(
                    "%0d-word wedge slotted %0d from the %s slot, rise %0d after",
                    length,
                    offset,
                    kind,
                    gaps[g]
                    ));
        end
      end
    end
  endtask

  // Wedges from one slot before and from the timeout slot that end after it
  task across_timeout(int z);
    longint slot = timeout_windows * WindowWords + SlotLag;
    for (int offset = -1; offset <= 0; offset++) begin
      for (int length = 3; length <= 5; length += 2) begin
        foreach (gaps[g]) begin
          longint at = slot + offset - delay_of(z);
          if (at <= timeout_windows * WindowWords) continue;
          run_probe(z, '{at}, '{length}, gaps[g], 1'b0, slot, 1'b1, $sformatf(
                    "%0d-word wedge across the timeout slot from %0d, rise %0d after",
                    length,
                    offset,
                    gaps[g]
                    ));
        end
      end
    end
  endtask

  // A wedge in the first search, a resume on the first word after it, and
  // a resume search that times out with a second wedge slotted near its slot
  task resume_timeout(int z);
    longint resume = 8;
    longint slot = resume + timeout_windows * WindowWords + SlotLag;
    for (int offset = -1; offset <= 1; offset++) begin
      for (int length = 1; length <= 3; length += 2) begin
        longint at = slot + offset - delay_of(z);
        run_probe(z, '{4, at}, '{resume - 4, length}, gaps[0], 1'b0,
                  (at > resume + timeout_windows * WindowWords) ? slot : -1, 1'b1, $sformatf(
                  "resume search timeout, %0d-word wedge slotted %0d from its slot", length, offset
                  ));
      end
    end
  endtask

  // +probe_zone=z runs one zone.
  virtual task body();
    int probe_zones[3] = '{4, 10, 15};
    int only = -1;
    setup_order();
    void'($value$plusargs("probe_zone=%d", only));
    foreach (probe_zones[i]) begin
      int z = probe_zones[i];
      if (only >= 0 && z != only) continue;
      select_order_zone(z);
      result_neighbours(z, 1'b0);
      result_neighbours(z, 1'b1);
      across_timeout(z);
      resume_timeout(z);
      set_vga_quiet(z, 128);
    end
    report_cases("timeout_wedge_probe");
  endtask

endclass

// =============================================================================
// Restarts after a late wedge that follow a resumed search
// =============================================================================
// The first gate rises over a preamble tone that runs on into the next
// sector's preamble, so window WIN_COUNT finds and every later window
// passes the threshold, unless PRE_TIMEOUT ends the search one window
// earlier. A wedge follows from the slot of window PRE_TIMEOUT on, the
// resumed search forms windows until the read gate falls, and the gate
// rises again around w_f + 9 into a split sector. vga_code_o on every edge
// and every packet are held against the model, the model's start against
// the start rule, and the model's A at the landing edge of each resumed
// window against the tone rule of the resumed search.
class nrc_test_late_resume_tone extends nrc_order_test;

  localparam int Threshold = 15000;
  localparam int Target = 39000;
  localparam int WedgeWords = 20;
  localparam int FirstVga = 108;
  localparam int NextVga = 126;
  localparam int LastWedgeWord = 9;
  localparam int LongestWedge = 4;
  localparam int LongestHigh = 5;
  localparam int LongestLow = 3;
  // KT 1, ET 5, KG 2, EG 6
  localparam logic [31:0] AgcGain = 32'h0501_0602;

  // model's A after each edge
  int unsigned gain_model[longint];

  // cases and failed cases by kind of wedge and, after a late one, by
  // start word less w_f and whether a resumed window completed
  int          tally_cases[string];
  int          tally_failed[string];

  task trace_gain();
    forever begin
      @(negedge env.vif.clk);
      #2ps;
      gain_model[env.word] = env.model.gain_int();
    end
  endtask

  // The VGA preset of the next start, written once the first attempt has
  // latched its zone and three words before the next rise.
  task set_next_vga(int z, longint first_rise, longint next_rise, string what);
    wait_for_word(first_rise + 1);
    zone_setup[z].vga = NextVga;
    write_live(nrc_off_zone_cfg(z), zone_cfg_word(z));
    if (env.word + 3 >= next_rise)
      fail_test(
          $sformatf(
          "%s: the VGA write completed at word %0d, next rise at %0d", what, env.word, next_rise));
  endtask

  // ===========================================================================
  // Rules
  // ===========================================================================
  // Start word of the second attempt. After a find the wedge suspends the
  // attempt, and after a timeout only a wedge in the timeout slot does.
  // The resume word holds the next start for eight words, except after a
  // late wedge with a find, where a start up to w_f + 9 is spaced from the
  // first start alone and one up to w_f + 8 drops the find.
  function longint rule_start(longint find_end, longint last_window, longint wedge, longint resume,
                              longint fall, longint next_rise, bit found, int delay,
                              output bit resumed, output bit late, output bit dropped);
    longint result_slot = (found ? find_end : last_window) + SlotLag;
    bit     suspended = found || wedge + delay == result_slot;
    longint start = next_rise;
    late    = found && wedge + delay > last_window + SlotLag;
    resumed = suspended && fall > resume;
    if (resumed && !(late && next_rise <= find_end + 9) && start < resume + 8) start = resume + 8;
    dropped = late && resumed && start <= find_end + 8;
    return start;
  endfunction

  // The resumed windows end on words resume + 2, + 4 and on, before the
  // fall, and each lands twelve edges later. A dropped find leaves A alone
  // on those edges, and otherwise each window's tone update moves it. An
  // edge that also loads the next start's preset is skipped. A window
  // within 32 of TONE_TARGET would move A by nothing, and the VGA presets
  // here keep the tone well below that.
  function void check_resumed_tones(longint resume, longint fall, longint start, bit dropped,
                                    string what);
    for (longint ends = resume + WindowWords; ends < fall; ends += WindowWords) begin
      longint landing = ends + SlotLag;
      longint moved;
      if (landing == start + 1) continue;
      if (!gain_model.exists(landing) || !gain_model.exists(landing - 1))
        fail_test($sformatf("%s: no model gain traced for edge %0d", what, landing));
      moved = longint'(gain_model[landing]) - longint'(gain_model[landing-1]);
      if (dropped && moved != 0)
        case_failed($sformatf(
                    "%s: the model moves A by %0d at edge %0d, where the resumed window ending on word %0d lands, and the rule gives no tone update",
                    what,
                    moved,
                    landing,
                    ends
                    ));
      if (!dropped && moved == 0)
        case_failed($sformatf(
                    "%s: the model leaves A at %0d on edge %0d, where the tone update of the resumed window ending on word %0d lands",
                    what,
                    gain_model[landing],
                    landing,
                    ends
                    ));
    end
  endfunction

  static function string packet_text(nrc_packet packet);
    return $sformatf("%s/%0d bits", packet.bad ? cause_name(packet.cause) : "good",
                     packet.data.size());
  endfunction

  function void check_codes(longint from, longint to, longint last_window, string what);
    for (longint e = from; e <= to; e++) begin
      if (!vga_port.exists(e) || !vga_model.exists(e))
        fail_test($sformatf("%s: no VGA code traced for edge %0d", what, e));
      if (vga_port[e] !== vga_model[e]) begin
        case_failed($sformatf(
                    "%s: vga_code_o after edge %0d (w_e + %0d): expected %0d (model), got %0d",
                    what,
                    e,
                    e - last_window,
                    vga_model[e],
                    vga_port[e]
                    ));
        return;
      end
    end
  endfunction

  // ===========================================================================
  // One case
  // ===========================================================================
  // after and length place the wedge from word w_e + after, high counts the
  // words with the read gate high from the resume word on and low the words
  // with it low before the next rise. The codes are compared from the edge
  // after the first start's preset load, because a code that a previous
  // failed case left behind holds until then.
  task run_case(int z, int timeout, int after, int length, int high, int low);
    nrc_sector_plan first_plan;
    nrc_sector_plan next;
    bit             tone_nrz                                    [$];
    int             delay = delay_of(z);
    int             find_window = int'(zone_setup[z].win_count);
    bit             found = timeout >= find_window;
    longint         first;
    longint         rise;
    longint         find_end;
    longint         last_window;
    longint         wedge;
    longint         resume;
    longint         fall;
    longint         next_rise;
    longint         start;
    longint         checked_to;
    longint         model                                       [$];
    bit             resumed;
    bit             late;
    bit             dropped;
    real            spb;
    real            tone_start;
    int             tone_bits;
    int             noted = failures.size();
    int             windows;
    string          search;
    string          key;
    string          what;

    if (zone_setup[z].win32) fail_test($sformatf("zone %0d: the case needs 16-sample windows", z));
    select_order_zone(z);
    pre_timeout = timeout;
    env.reg_write(nrc_off_pre_timeout(), timeout);
    set_vga_quiet(z, FirstVga);
    first = fresh_medium();
    rise = first + lead_words;
    find_end = rise + find_window * WindowWords;
    last_window = rise + timeout * WindowWords;
    wedge = last_window + after;
    resume = wedge + length;
    fall = resume + high;
    next_rise = fall + low;
    start = rule_start(find_end, last_window, wedge, resume, fall, next_rise, found, delay, resumed,
                       late, dropped);
    windows = resumed ? (high - 1) / WindowWords : 0;
    search = found ? $sformatf("find in window %0d", find_window) : "timeout";
    what = $sformatf(
        "zone %0d, PRE_TIMEOUT %0d, %s, wedge w_e + %0d to + %0d, %0d high, %0d low, rise w_f + %0d",
        z,
        timeout,
        search,
        after,
        after + length - 1,
        high,
        low,
        next_rise - find_end
    );

    $display(
        "late_resume_tone: %s: R %0d, w_f %0d, w_e %0d, resume %0d, start %0d%s%s, %0d resumed windows",
        what, rise, find_end, last_window, resumed ? resume : -1, start,
        late ? string'(", late wedge") : string'(""),
        dropped ? string'(", find dropped") : string'(""), windows);

    // tone from 0 to 8 bits before the rise, joined in phase to the
    // preamble of the next sector
    next = loop_plan(ExpectAny, random_offset(0.002), 0.0);
    spb = next.samples_per_bit;
    tone_start = 8.0 * rise - gate_placement() * spb;
    tone_bits = 4 * int'($floor((8.0 * next_rise - tone_start) / (4.0 * spb)));
    next.gate_offset = (8.0 * next_rise - tone_start) / spb - real'(tone_bits);
    place_random(8.0 * first, tone_start, spb);
    for (int j = 0; j < tone_bits; j++) tone_nrz.push_back(((j % 4) < 2) ? 1'b1 : 1'b0);
    env.source.channel.samples_per_bit = spb;
    env.source.channel.place(tone_nrz, tone_start);
    place_split_sector(next, tone_start + tone_bits * spb, next_rise, WedgeWords);

    first_plan = new_plan(ExpectAny);
    first_plan.gate_rise = rise;
    first_plan.gate_end = fall;

    script_begin(first, next.gate_end - first);
    script_read(rise, fall - 1, 1'b1);
    script_servo(wedge, resume - 1);
    script_read(next_rise, next.gate_end - 1, 1'b1);
    script_servo(next.servo_rise, next.servo_fall - 1);
    script_play();
    plans.push_back(first_plan);
    plans.push_back(next);

    set_next_vga(z, rise, next_rise, what);

    // starts, and the codes to 24 words after the second one
    do begin
      env.wait_words(1);
      model_starts_between(rise, next.gate_end, model);
    end while (model.size() < 2 && env.word < next.gate_end);
    if (model.size() != 2)
      fail_test($sformatf("%s: the model makes %0d starts, the case needs two", what, model.size()
                ));
    wait_for_word(start + 2 * SlotLag);
    checked_to = env.word - 2;
    check_codes(rise + 2, checked_to, last_window, what);
    if (model[1] != start)
      case_failed($sformatf(
                  "%s: the model starts on word %0d, the rule gives %0d", what, model[1], start));
    if (resumed) check_resumed_tones(resume, fall, start, dropped, what);

    // packets, and the codes to the end of the sector
    env.wait_packets(plans.size());
    if (failures.size() == noted) check_codes(checked_to + 1, next.gate_end + 2, last_window, what);
    if (keep_going) compare_collected(what);
    else check_plans();
    packets_checked = plans.size();

    if (!found) key = "search timed out";
    else if (!late) key = "wedge in the result slot";
    else
      key = $sformatf(
          "late wedge, start w_f + %0d, %s",
          start - find_end,
          (windows > 0) ? string'("after a resumed window") : string'("no resumed window")
      );
    $display("late_resume_tone: %s: %s, packets %s and %s, %s", what, key, packet_text(
             env.scoreboard.packets[$-1]), packet_text(env.scoreboard.packets[$]),
             (failures.size() == noted) ? string'("as the model") : string'("differs"));
    if (!tally_cases.exists(key)) begin
      tally_cases[key]  = 0;
      tally_failed[key] = 0;
    end
    tally_cases[key]++;
    if (failures.size() != noted) begin
      tally_failed[key]++;
      failed_cases++;
    end
    cases++;
    gain_model.delete();
    clear_vga_trace();
  endtask

  // ===========================================================================
  // Random cases
  // ===========================================================================
  // Zones of DELAY 7 to 12, PRE_TIMEOUT one below (one case in eight), at
  // or one above the finding window, a wedge of 1 to 4 words from the word
  // in the result slot of window PRE_TIMEOUT to w_e + 9, the read gate high
  // for 0 to 5 words from the resume word and low for 1 to 3. Three cases
  // in four are drawn again until the rise lands on w_f + 8, 9 or 10, and
  // two in three of those keep the gate high for a whole resumed window.
  task random_cases(int count);
    int zones[$];
    for (int z = 0; z < Zones; z++) if (delay_of(z) >= 7 && delay_of(z) <= 12) zones.push_back(z);
    repeat (count) begin
      int z;
      int timeout;
      int after;
      int length;
      int high;
      int low;
      bit aimed = $urandom_range(3) != 0;
      bit window = $urandom_range(2) != 0;
      for (int tries = 0; tries < 1000; tries++) begin
        int find_window;
        int pick = $urandom_range(7);
        int offset = 8 + $urandom_range(2);
        z = zones[$urandom_range(zones.size()-1)];
        find_window = int'(zone_setup[z].win_count);
        timeout = find_window + ((pick == 0) ? -1 : (pick <= 4) ? 0 : 1);
        length = $urandom_range(LongestWedge, 1);
        high = (aimed && window) ? $urandom_range(LongestHigh, 3) : $urandom_range(LongestHigh);
        low = $urandom_range(LongestLow, 1);
        if (!aimed) begin
          after = $urandom_range(LastWedgeWord, SlotLag - delay_of(z));
          break;
        end
        after = offset - WindowWords * (timeout - find_window) - length - high - low;
        if (after >= SlotLag - delay_of(z) && after <= LastWedgeWord) break;
      end
      if (after < SlotLag - delay_of(z) || after > LastWedgeWord)
        fail_test("no random case lands its rise on w_f + 8 to w_f + 10");
      run_case(z, timeout, after, length, high, low);
    end
  endtask

  // +resume_cases=N runs N random cases. Otherwise one case runs, by
  // default the reported one: zone 12, a find in window 6 with PRE_TIMEOUT
  // 7, a one-word wedge on w_e + 2, the read gate high for three words from
  // the resume and low for one, so that the next start is on w_f + 9.
  // +resume_zone, +resume_timeout, +resume_after, +resume_length,
  // +resume_high and +resume_low change it.
  virtual task body();
    int count = 0;
    int z = 12;
    int timeout = 7;
    int after = 2;
    int length = 1;
    int high = 3;
    int low = 1;

    if (!$test$plusargs("pclk_on_clk")) fail_test("late_resume_tone needs +pclk_on_clk");
    setup_order();
    env.reg_write(nrc_off_agc_gain(), AgcGain);
    foreach (zone_setup[k]) begin
      zone_setup[k].pre_thresh  = Threshold;
      zone_setup[k].tone_target = Target;
      env.reg_write(nrc_off_zone_thresh(k), Threshold);
      env.reg_write(nrc_off_zone_target(k), Target);
    end
    fork
      trace_gain();
    join_none

    if ($value$plusargs("resume_cases=%d", count)) begin
      random_cases(count);
    end else begin
      void'($value$plusargs("resume_zone=%d", z));
      void'($value$plusargs("resume_timeout=%d", timeout));
      void'($value$plusargs("resume_after=%d", after));
      void'($value$plusargs("resume_length=%d", length));
      void'($value$plusargs("resume_high=%d", high));
      void'($value$plusargs("resume_low=%d", low));
      run_case(z, timeout, after, length, high, low);
    end

    foreach (tally_cases[key])
      $display(
          "late_resume_tone: %s: %0d cases, %0d differ", key, tally_cases[key], tally_failed[key]
      );
    report_cases("late_resume_tone");
  endtask

endclass

// =============================================================================
// Capture-to-loop delay of every zone with the reset zone table
// =============================================================================
// Each zone runs from a core reset with its ZONE_CFG, gains and step left at
// their reset values. A normal sector gives the worst-bit latency. Then two
// runs read one noise-free sector on the same words after a reset, the
// second with lane 4 of word w forced to the ADC extreme. The equalizer is a
// single tap at index 0, so that only the bits of w's own slot see that
// sample, and the AFE holds its gain while A moves, so that the two runs
// differ nowhere before the loops take the sums of that slot. Both loops
// take them at the same edge, and vga_code_o shows A one edge later, so the
// first edge at which the two runs show different codes, less one, is the
// update that reflects word w.
class nrc_test_loop_delay_zones extends nrc_loop_test;

  localparam int FirstWord = 1500;
  localparam int DisturbAfter = 40;
  localparam int DisturbLane = 4;
  localparam int DataBits = 1024;
  localparam int UnitTap = 64;
  localparam int Tries = 12;
  localparam int GainKg = 32;

  // capture-to-NCO delay of each zone with the reset table, 9 + DELAY,
  // which the gain integrator shares
  // verilog_format: off
  int unsigned expected_delay[Zones] = '{
      14, 11, 13, 14, 15, 16, 16, 17, 18, 18, 19, 19, 20, 20, 21, 21
  };
  // verilog_format: on

  // code after each edge, on the port and in the model, for the reference
  // run (0) and the disturbed run (1)
  logic [7:0] port_codes[2][longint];
  logic [7:0] model_codes[2][longint];
  int run_index = -1;

  int gain_kg;
  int start_vga;
  int measured[Zones];
  int model_delay[Zones];
  int latency[Zones];

  task trace_codes();
    forever begin
      @(negedge env.vif.clk);
      #2ps;
      if (run_index < 0 || env.word < 1) continue;
      port_codes[run_index][env.word-1] = env.vif.vga_code;
      model_codes[run_index][env.word]  = env.model.vga_code();
    end
  endtask

  task fresh_reset();
    env.wait_quiet();
    env.core_reset_assert();
    env.wait_words(4);
    plans.delete();
    packets_checked = 0;
    env.scoreboard.packets.delete();
    env.poke_word = -1;
    env.core_reset_release();
    env.wait_apb_ready();
  endtask

  // Datapath, sync settings and the zone's threshold only, so that the zone
  // entry keeps its reset DELAY and gains
  task program_run(int z, bit unit_taps, bit agc);
    logic [31:0] ctrl;
    env.reg_write(nrc_off_target(), target_word());
    for (int i = 0; i < Taps; i++) begin
      int tap = unit_taps ? ((i == 0) ? UnitTap : 0) : eq_case.taps[i];
      env.reg_write(nrc_off_eq_tap(i), 32'(tap) & 32'h3FF);
    end
    program_sync();
    env.reg_write(nrc_off_zone_thresh(z), zone_setup[z].pre_thresh);
    env.reg_write(nrc_off_agc_gain(), agc ? gain_kg : 0);
    if (agc) begin
      logic [31:0] cfg;
      env.reg_read(nrc_off_zone_cfg(z), cfg);
      cfg[7:0] = 8'(start_vga);
      env.reg_write(nrc_off_zone_cfg(z), cfg);
    end
    zone = z;
    preset_mode = 1'b0;
    samples_per_bit = zone_samples_per_bit(z);
    ctrl = ctrl_word() | (agc ? (32'd1 << nrc_ctrl_agc_en_shift()) : 0);
    env.reg_write(nrc_off_ctrl(), ctrl);
    env.scoreboard.zone = z;
  endtask

  // Worst-bit latency of a whole sector read with the reset zone entry
  task latency_run(int z);
    nrc_sector_plan plan;
    fresh_reset();
    env.afe_held = 1'b0;
    env.source.channel.noise_on = 1'b1;
    program_run(z, 1'b0, 1'b0);
    plan = loop_plan(ExpectGood, random_offset(0.002), 8.0 * nrc_random::uniform());
    plan.writer = new_writer(sector_bits);
    schedule(plan);
    finish_plans();
    latency[z] = env.scoreboard.latency_max.exists(z) ? env.scoreboard.latency_max[z] : -1;
    if (latency[z] < 0) fail_test($sformatf("zone %0d: no latency measured", z));
  endtask

  // One noise-free run on fixed words, disturbed at word poke or not
  task delay_run(int z, nrc_sector_writer writer, real offset, real gate, int index, longint poke);
    nrc_sector_plan plan;
    fresh_reset();
    env.afe_held = 1'b1;
    env.source.channel.noise_on = 1'b0;
    program_run(z, 1'b1, 1'b1);
    if (env.word + 8 >= FirstWord)
      fail_test($sformatf("zone %0d: setup ran to word %0d", z, env.word));
    port_codes[index].delete();
    model_codes[index].delete();
    run_index = index;
    medium_free = FirstWord;
    plan = loop_plan(ExpectAny, offset, gate);
    plan.writer = writer;
    schedule(plan);
    if (plan.gate_rise != FirstWord + lead_words)
      fail_test($sformatf("zone %0d: gate rises on word %0d", z, plan.gate_rise));
    env.poke_lane = DisturbLane;
    env.poke_word = poke;
    finish_plans();
    run_index = -1;
    env.poke_word = -1;
  endtask

  function longint first_difference(bit model, longint from, longint to);
    for (longint e = from; e <= to; e++) begin
      logic [7:0] reference;
      logic [7:0] disturbed;
      if (model) begin
        if (!model_codes[0].exists(e) || !model_codes[1].exists(e)) return -1;
        reference = model_codes[0][e];
        disturbed = model_codes[1][e];
      end else begin
        if (!port_codes[0].exists(e) || !port_codes[1].exists(e)) return -1;
        reference = port_codes[0][e];
        disturbed = port_codes[1][e];
      end
      if (reference !== disturbed) return e;
    end
    return -1;
  endfunction

  // The code must change at the first update after the disturbance, which
  // needs KG large enough and A clear of its limits. A starts on the side
  // away from the drift that a first reference run shows, and the word is
  // moved on from four words after the load until the model's code changes
  // at that update.
  task measure_zone(int z);
    nrc_sector_writer writer = new_writer(DataBits);
    real              offset = random_offset(0.002);
    real              gate = 4.0 * nrc_random::uniform();
    longint           load_word;
    longint           poke;
    longint           port_edge;
    longint           model_edge;
    int               delay_used;
    int               drift;
    string            tried = "";
    string            line;

    gain_kg   = GainKg;
    start_vga = 128;
    delay_run(z, writer, offset, gate, 0, -1);
    if (env.model.loads.size() != 1)
      fail_test($sformatf("zone %0d: %0d loads", z, env.model.loads.size()));
    load_word = env.model.loads[0].word;
    drift = int'(model_codes[0][load_word+40]) - int'(model_codes[0][load_word]);
    start_vga = (drift > 0) ? 128 - 96 : 128 + 96;
    delay_run(z, writer, offset, gate, 0, -1);

    for (int step = 0; step < Tries; step++) begin
      poke = load_word + 4 + step;
      delay_run(z, writer, offset, gate, 1, poke);
      delay_used = env.model.delay();
      model_edge = first_difference(1'b1, poke - 1, poke + 60);
      tried = {tried, $sformatf(" word %0d edge %0d;", poke, model_edge)};
      if (model_edge == poke + LoopDelay + delay_used + 1) break;
    end
    port_edge = first_difference(1'b0, poke - 1, poke + 60);

    // the model itself must show the sums of w's slot at its first update
    model_delay[z] = int'(model_edge - 1 - poke);
    if (model_delay[z] != LoopDelay + delay_used)
      fail_test($sformatf(
                "zone %0d: no disturbed word resolves the first update (VGA %0d, %s%s)",
                z,
                start_vga,
                $sformatf(
                    "drift %0d, tried", drift
                ),
                tried
                ));
    if (port_edge < 0) fail_test($sformatf("zone %0d: vga_code_o never shows word %0d", z, poke));
    measured[z] = int'(port_edge - 1 - poke);
    line = $sformatf("loop_delay_zones: zone %0d, word %0d first reflected at edge %0d", z, poke,
                     port_edge - 1);
    line = {
      line,
      $sformatf(
          ", %0d words (model %0d at DELAY %0d, expected %0d)",
          measured[z],
          model_delay[z],
          delay_used,
          expected_delay[z]
      )
    };
    $display("%s, worst-bit latency %0d words", line, latency[z]);
  endtask

  // +delay_zone=z runs one zone.
  virtual task body();
    string wrong = "";
    int    only = -1;
    setup_loops();
    sector_bits = DataBits;
    env.scoreboard.check_latency = 1'b1;
    void'($value$plusargs("delay_zone=%d", only));
    fork
      trace_codes();
    join_none
    for (int z = 0; z < Zones; z++) begin
      if (only >= 0 && z != only) continue;
      latency_run(z);
      measure_zone(z);
    end
    for (int z = 0; z < Zones; z++) begin
      if (only >= 0 && z != only) continue;
      if (latency[z] > LatencyLimit)
        wrong = {wrong, $sformatf(" zone %0d latency %0d words;", z, latency[z])};
      if (measured[z] != int'(expected_delay[z]))
        wrong = {
          wrong, $sformatf(" zone %0d %0d words, expected %0d;", z, measured[z], expected_delay[z])
        };
    end
    if (wrong != "") fail_test({"capture-to-loop delay:", wrong.substr(0, wrong.len() - 2)});
  endtask

endclass

// =============================================================================
// Selection
// =============================================================================
function automatic nrc_test_base create_order_test(string name);
  nrc_test_timeout_wedge       timeout_wedge;
  nrc_test_timeout_wedge_sweep timeout_wedge_sweep;
  nrc_test_timeout_wedge_probe timeout_wedge_probe;
  nrc_test_late_resume_tone    late_resume_tone;
  nrc_test_loop_delay_zones    loop_delay_zones;
  case (name)
    "timeout_wedge": begin
      timeout_wedge = new();
      return timeout_wedge;
    end
    "timeout_wedge_sweep": begin
      timeout_wedge_sweep = new();
      return timeout_wedge_sweep;
    end
    "timeout_wedge_probe": begin
      timeout_wedge_probe = new();
      return timeout_wedge_probe;
    end
    "late_resume_tone": begin
      late_resume_tone = new();
      return late_resume_tone;
    end
    "loop_delay_zones": begin
      loop_delay_zones = new();
      return loop_delay_zones;
    end
    default: return null;
  endcase
endfunction
