// =============================================================================
// tb_servo.sv : unit testbench of the servo estimator
// =============================================================================

module tb_servo;
  import nrc_pkg::*;
  import nrc_channel_pkg::nrc_random;
  import nrc_model_pkg::*;

  localparam int LatencyLimit = 16;
  localparam int FifoDepth = 4;
  localparam int DrainWords = 200;
  localparam longint WatchdogCycles = 2_000_000;

  // ===========================================================================
  // DUT
  // ===========================================================================
  logic          clk_i = 1'b0;
  logic          rst_ni = 1'b0;
  sideband_t     sb = '0;
  xd_word_t      xd = '0;
  cfg_t          cfg = '0;
  logic          tready = 1'b1;
  logic          tvalid;
  servo_result_t tdata;
  logic          servo_rise;
  logic          sv_result;
  logic          sv_drop;

  nrc_servo u_servo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .sb_i        (sb),
      .xd_i        (xd),
      .cfg_i       (cfg),
      .servo_rise_o(servo_rise),
      .sv_result_o (sv_result),
      .sv_drop_o   (sv_drop),
      .tvalid_o    (tvalid),
      .tready_i    (tready),
      .tdata_o     (tdata)
  );

  always #1 clk_i = ~clk_i;

  // ===========================================================================
  // Test state
  // ===========================================================================
  string               test_name;
  int unsigned         seed;
  bit                  finished = 1'b0;

  nrc_ref_servo        model;

  // word w is the one the unit takes at edge w after the reset release
  longint              word = -1;
  longint              cycle = 0;

  // delivered beats and the edge that accepted each
  logic         [31:0] got_beat              [$];
  longint              got_edge              [$];
  longint              rise_edges            [$];
  longint              result_pulses = 0;
  longint              drop_pulses = 0;

  // samples of the word whose sideband was driven last
  int                  next_samples          [8];

  // matching state
  int                  matched = 0;
  int                  skipped = 0;
  int                  latency_max = 0;
  bit                  check_latency = 1'b1;
  int                  ready_percent = 100;
  bit                  ready_held_low = 1'b0;

  // ===========================================================================
  // Verdict
  // ===========================================================================
  `include "nrc_unit_verdict.svh"

  // ===========================================================================
  // Stream protocol
  // ===========================================================================
  TvalidHeld_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tvalid && !tready |=> tvalid)
  else fail("TVALID dropped before TREADY");

  TdataHeld_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tvalid && !tready |=> $stable(tdata))
  else fail("TDATA changed while TREADY was low");

  ReservedZero_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tvalid |-> tdata.rsvd == '0)
  else fail("reserved bits 23:20 set");

  // A flop whose reset is already low at time zero takes its reset value
  // only at the first clock edge, so the check starts one edge in.
  bit reset_applied = 1'b0;

  always @(posedge clk_i) if (!rst_ni) reset_applied <= 1'b1;

  IdleInReset_A :
  assert property (@(posedge clk_i) reset_applied && !rst_ni |-> !tvalid)
  else fail("TVALID high in reset");

  // ===========================================================================
  // Monitor
  // ===========================================================================
  always @(posedge clk_i) begin
    cycle++;
    if (cycle > WatchdogCycles) fail($sformatf("watchdog at cycle %0d", cycle));
    if (rst_ni) begin
      if (tvalid && tready) begin
        got_beat.push_back(tdata);
        got_edge.push_back(word);
        match_beats();
      end
      if (servo_rise) rise_edges.push_back(word);
      if (sv_result) result_pulses++;
      if (sv_drop) drop_pulses++;
    end
  end

  // ===========================================================================
  // Matching against the model
  // ===========================================================================
  function automatic string describe(logic [31:0] beat);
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

  // A beat may skip expected results only for drops the unit has reported.
  function automatic void match_beats();
    while (got_beat.size() > matched) begin
      logic [31:0] got = got_beat[matched];
      longint edge_seen = got_edge[matched];
      int allowed = int'(drop_pulses) - skipped;
      int found = -1;
      for (int k = 0; k <= allowed && skipped + matched + k < model.results.size(); k++) begin
        logic [31:0] want = nrc_ref_servo::beat_of(model.results[skipped+matched+k], 1'b0);
        if ((got & 32'hFFF7_FFFF) == want) begin
          found = k;
          break;
        end
      end
      if (found < 0) begin
        string want_text = "nothing";
        if (skipped + matched < model.results.size())
          want_text = describe(nrc_ref_servo::beat_of(model.results[skipped+matched], 1'b0));
        fail($sformatf(
             "beat %0d at word %0d: got %s, expected %s (%0d drops reported)",
             matched,
             edge_seen,
             describe(
                 got
             ),
             want_text,
             drop_pulses
             ));
      end
      if (got[19] != (found > 0))
        fail($sformatf("beat %0d: DROPPED %0d after %0d dropped results", matched, got[19], found));
      skipped += found;
      begin
        nrc_servo_result_t result = model.results[skipped+matched];
        int latency = int'(edge_seen - result.last_word);
        if (latency < 0) fail($sformatf("beat %0d delivered before its window ended", matched));
        if (check_latency) begin
          if (latency > latency_max) latency_max = latency;
          if (latency > LatencyLimit)
            fail($sformatf("beat %0d (%s): latency %0d words", matched, describe(got), latency));
        end
      end
      matched++;
    end
  endfunction

  // ===========================================================================
  // Configuration
  // ===========================================================================
  function automatic nrc_servo_bank_t random_bank();
    nrc_servo_bank_t bank;
    foreach (bank.weight[i]) begin
      bank.weight[i] = nrc_random::range(-512, 511);
      bank.tmpl_i[i] = nrc_random::range(-128, 127);
      bank.tmpl_q[i] = nrc_random::range(-128, 127);
    end
    bank.period  = nrc_random::range(0, 31);
    bank.phase_k = nrc_random::range(0, 65535);
    bank.burst_k = nrc_random::range(0, 65535);
    if (nrc_random::range(0, 3) == 0) bank.phase_k = nrc_random::range(0, 255);
    if (nrc_random::range(0, 3) == 0) bank.burst_k = nrc_random::range(0, 4095);
    return bank;
  endfunction

  // The unit sees the active bank only, so the model keeps it in bank 0.
  function automatic void drive_bank(nrc_servo_bank_t bank);
    model.banks[0] = bank;
    model.active   = 0;
    foreach (bank.weight[i]) begin
      cfg.sv_bank.weight[i] = servo_weight_t'(bank.weight[i]);
      cfg.sv_bank.tmpl_i[i] = servo_template_t'(bank.tmpl_i[i]);
      cfg.sv_bank.tmpl_q[i] = servo_template_t'(bank.tmpl_q[i]);
    end
    cfg.sv_bank.period  = ServoPeriodWidth'(bank.period);
    cfg.sv_bank.phase_k = ServoScaleWidth'(bank.phase_k);
    cfg.sv_bank.burst_k = ServoScaleWidth'(bank.burst_k);
  endfunction

  // Register fields as the register file hands them on: five length bits for
  // a clock mark, eleven for a burst.
  function automatic void drive_window(int k, int unsigned start, int unsigned length);
    model.set_window(k, start, length);
    if (k < 4) begin
      cfg.sv_mark[k].start  = ServoOffsetWidth'(start);
      cfg.sv_mark[k].length = ServoBurstLenWidth'(length & 'h1F);
    end else begin
      cfg.sv_burst[k-4].start  = ServoOffsetWidth'(start);
      cfg.sv_burst[k-4].length = ServoBurstLenWidth'(length & 'h7FF);
    end
  endfunction

  function automatic void drive_enable(bit enable);
    model.enable = enable;
    cfg.sv_en    = enable;
  endfunction

  function automatic void windows_off();
    for (int k = 0; k < 8; k++) drive_window(k, 0, 0);
  endfunction

  // Legal windows in random order: no overlap, one end a word, a gap of
  // zero now and then so that neighbours share a word. Returns the last
  // sample of the last window.
  function automatic int random_windows(int max_burst, int max_gap);
    int order[8] = '{0, 1, 2, 3, 4, 5, 6, 7};
    int position = nrc_random::range(0, 40);
    int last = -1;
    order.shuffle();
    foreach (order[j]) begin
      int k = order[j];
      int length;
      int span;
      int end_sample;
      if (nrc_random::range(0, 7) == 0) begin
        drive_window(k, nrc_random::range(0, 8191), 0);
        continue;
      end
      if (k < 4) begin
        length = nrc_random::range(1, 16);
        if (nrc_random::range(0, 5) == 0) length = nrc_random::range(17, 31);
        span = (length > 16) ? 16 : length;
      end else begin
        length = nrc_random::range(1, max_burst);
        if (nrc_random::range(0, 9) == 0) length = nrc_random::range(1, 1024);
        span = length;
      end
      if (nrc_random::range(0, 2) != 0) position += nrc_random::range(0, max_gap);
      end_sample = position + span - 1;
      if (last >= 0 && end_sample / 8 == last / 8) begin
        position += 8 - end_sample % 8;
        end_sample = position + span - 1;
      end
      if (end_sample > 8191) begin
        drive_window(k, 0, 0);
        continue;
      end
      drive_window(k, position, length);
      last = end_sample;
      position = end_sample + 1;
    end
    return last;
  endfunction

  // ===========================================================================
  // Driver
  // ===========================================================================
  function automatic int random_xd();
    case (nrc_random::range(
        0, 3
    ))
      0:       return nrc_random::range(-256, 255);
      1:       return nrc_random::range(-3, 3) == 0 ? -256 : 255;
      default: return 4 * nrc_random::range(-32, 31) - nrc_random::range(-128, 127);
    endcase
  endfunction

  function automatic int clamp_xd(int value);
    if (value > 255) return 255;
    if (value < -256) return -256;
    return value;
  endfunction

  task automatic reset_dut();
    rst_ni <= 1'b0;
    repeat (5) @(posedge clk_i);
    @(negedge clk_i);
    rst_ni <= 1'b1;
    word = -1;
  endtask

  // Sideband of the word for the coming edge, driven at the falling edge
  // before it. The DC-free samples of a word follow its sideband by one
  // edge, as the front end hands them on.
  task automatic drive_word(bit gate, int samples[8]);
    int sample_copy[8];
    @(negedge clk_i);
    word++;
    xd.sb = sb;
    foreach (samples[k]) begin
      xd.sample[k] = xd_sample_t'(next_samples[k]);
      next_samples[k] = samples[k];
      sample_copy[k] = samples[k];
    end
    sb.servo_gate = gate;
    sb.read_gate = 1'($urandom);
    sb.loop = loop_state_e'($urandom % 3);
    case (ready_percent)
      100:     tready = !ready_held_low;
      0:       tready = 1'b0;
      default: tready = !ready_held_low && nrc_random::range(0, 99) < ready_percent;
    endcase
    model.step_xd(word, sample_copy, gate);
  endtask

  task automatic idle_words(int count);
    int samples[8];
    repeat (count) begin
      foreach (samples[k]) samples[k] = random_xd();
      drive_word(1'b0, samples);
    end
  endtask

  // One wedge of random samples. The window fields are scrambled after the
  // latching edge, which the latched wedge must ignore.
  task automatic wedge(int words, bit scramble = 1'b1, int tone_period = 0);
    int samples[8];
    for (int w = 0; w < words; w++) begin
      foreach (samples[k]) begin
        if (tone_period > 0)
          samples[k] = clamp_xd(
              int'(200.0 * $sin(
                  2.0 * 3.14159265 * real'(8 * w + k) / real'(tone_period)
              )) + nrc_random::range(
                  -20, 20)
          );
        else samples[k] = random_xd();
      end
      drive_word(1'b1, samples);
      if (scramble && w == 2) scramble_windows();
    end
  endtask

  // Unit inputs only; the model has latched its copy
  function automatic void scramble_windows();
    foreach (cfg.sv_mark[k]) cfg.sv_mark[k] = servo_window_t'($urandom);
    foreach (cfg.sv_burst[k]) cfg.sv_burst[k] = servo_window_t'($urandom);
  endfunction

  // Restore the unit's window fields from the model's registers
  function automatic void restore_windows();
    for (int k = 0; k < 8; k++) begin
      nrc_servo_window_t window = model.window_reg(k);
      if (k < 4) begin
        cfg.sv_mark[k].start  = ServoOffsetWidth'(window.start);
        cfg.sv_mark[k].length = ServoBurstLenWidth'(window.length);
      end else begin
        cfg.sv_burst[k-4].start  = ServoOffsetWidth'(window.start);
        cfg.sv_burst[k-4].length = ServoBurstLenWidth'(window.length);
      end
    end
  endfunction

  // ===========================================================================
  // Checks at the end
  // ===========================================================================
  task automatic drain_and_check(int wedges);
    int trailing;
    ready_held_low = 1'b0;
    ready_percent  = 100;
    idle_words(DrainWords);
    match_beats();
    if (model.results.size() == 0) fail("no window gave a result");

    // Results dropped after the last delivered one show only as pulses.
    trailing = model.results.size() - matched - skipped;
    if (trailing > 0 && trailing <= drop_pulses - skipped) skipped += trailing;
    if (skipped != drop_pulses)
      fail($sformatf("%0d results skipped, %0d drop pulses", skipped, drop_pulses));
    if (matched + skipped != model.results.size())
      fail($sformatf(
           "%0d results delivered and %0d dropped of %0d expected",
           matched,
           skipped,
           model.results.size()
           ));
    if (result_pulses + drop_pulses != model.results.size())
      fail($sformatf(
           "%0d result and %0d drop pulses for %0d results",
           result_pulses,
           drop_pulses,
           model.results.size()
           ));
    if (rise_edges.size() != wedges)
      fail($sformatf("%0d servo-rise pulses for %0d wedges", rise_edges.size(), wedges));
    $display("%0d wedges, %0d results delivered, %0d dropped, worst latency %0d words", wedges,
             matched, skipped, latency_max);
  endtask

  // ===========================================================================
  // Tests
  // ===========================================================================
  task automatic test_random(int wedges, int ready);
    ready_percent = ready;
    check_latency = ready == 100;
    for (int i = 0; i < wedges; i++) begin
      int last;
      int words;
      drive_enable(nrc_random::range(0, 9) != 0);
      drive_bank(random_bank());
      last = random_windows(nrc_random::range(0, 1) ? 64 : 400, 24);
      restore_windows();
      idle_words(nrc_random::range(10, 30));
      words = (last < 0) ? 8 : last / 8 + 1 + nrc_random::range(0, 6);
      if (nrc_random::range(0, 4) == 0) words = nrc_random::range(1, words);
      wedge(words);
      idle_words(nrc_random::range(40, 60));
    end
    drain_and_check(wedges);
  endtask

  // Wedges one to three words apart under one bank. The windows of the next
  // wedge are set in the gap, while results of the last are still on their
  // way out.
  task automatic test_back_to_back();
    drive_enable(1'b1);
    drive_bank(random_bank());
    idle_words(20);
    for (int i = 0; i < 40; i++) begin
      int last = random_windows(nrc_random::range(0, 1) ? 32 : 200, 12);
      int words = (last < 0) ? 4 : last / 8 + 1;
      restore_windows();
      if (nrc_random::range(0, 3) == 0) words = nrc_random::range(1, words);
      idle_words(nrc_random::range(1, 3));
      wedge(words);
    end
    drain_and_check(40);
  endtask

  // Each window ends inside a word after the one where the last ended, and
  // the next begins in the same word.
  task automatic test_shared_word();
    for (int i = 0; i < 24; i++) begin
      int order[8] = '{0, 1, 2, 3, 4, 5, 6, 7};
      int position = nrc_random::range(1, 7);
      int last;
      drive_enable(1'b1);
      drive_bank(random_bank());
      order.shuffle();
      foreach (order[j]) begin
        int k = order[j];
        int shortest = 9 - position % 8;
        int length = (k < 4) ? nrc_random::range(shortest, 16) : nrc_random::range(shortest, 120);
        if ((position + length - 1) % 8 == 7) length += (k < 4 && length == 16) ? -1 : 1;
        drive_window(k, position, length);
        last = position + length - 1;
        position = last + 1;
      end
      restore_windows();
      idle_words(nrc_random::range(10, 20));
      wedge(last / 8 + 2);
      idle_words(40);
    end
    drain_and_check(24);
    if (matched != 24 * 8) fail($sformatf("%0d results for %0d windows", matched, 24 * 8));
  endtask

  // Eight short windows in consecutive words, the densest legal stream
  task automatic test_latency();
    for (int i = 0; i < 16; i++) begin
      int position = nrc_random::range(0, 7);
      drive_enable(1'b1);
      drive_bank(random_bank());
      for (int k = 0; k < 8; k++) begin
        int length = nrc_random::range(1, 8 - position % 8);
        drive_window(k, position, length);
        position = 8 * (position / 8 + 1) + nrc_random::range(0, 3);
      end
      restore_windows();
      idle_words(nrc_random::range(10, 20));
      wedge(position / 8 + 2);
      idle_words(40);
    end
    drain_and_check(16);
    if (matched != 16 * 8) fail($sformatf("%0d results for %0d windows", matched, 16 * 8));
  endtask

  // TREADY low over a wedge of eight results: four are kept, four dropped,
  // and the first result of the next wedge carries DROPPED.
  task automatic test_fifo_full();
    int results_before;
    check_latency = 1'b0;
    for (int round = 0; round < 3; round++) begin
      int last;
      drive_enable(1'b1);
      drive_bank(random_bank());
      for (int k = 0; k < 8; k++) drive_window(k, 16 * k + nrc_random::range(0, 3), 10);
      restore_windows();
      idle_words(10);
      results_before = matched;
      ready_held_low = 1'b1;
      wedge(20);
      idle_words(40);
      if (matched != results_before)
        fail($sformatf(
             "round %0d: %0d beats accepted with TREADY low", round, matched - results_before));
      if (!tvalid) fail($sformatf("round %0d: TVALID low with a full FIFO", round));
      if (drop_pulses != 4 * (round + 1))
        fail($sformatf(
             "round %0d: %0d drop pulses, expected %0d", round, drop_pulses, 4 * (round + 1)));
      ready_held_low = 1'b0;
      idle_words(20);
      if (matched != results_before + FifoDepth)
        fail($sformatf(
             "round %0d: %0d results delivered from a full FIFO", round, matched - results_before));

      // the next wedge starts with DROPPED
      drive_window(0, 3, 5);
      for (int k = 1; k < 8; k++) drive_window(k, 0, 0);
      restore_windows();
      idle_words(10);
      wedge(2);
      idle_words(40);
      if (!got_beat[$][19]) fail($sformatf("round %0d: DROPPED not set after the drops", round));
    end
    drain_and_check(6);
  endtask

  // No window runs with EN low, yet the wedge number counts.
  task automatic test_enable_off();
    int wedges = 0;
    for (int i = 0; i < 12; i++) begin
      int last;
      drive_enable(i % 3 == 1);
      drive_bank(random_bank());
      last = random_windows(100, 16);
      restore_windows();
      idle_words(10);
      wedge((last < 0) ? 4 : last / 8 + 2);
      wedges++;
      idle_words(30);
    end
    drain_and_check(wedges);
    foreach (got_beat[i]) begin
      if (int'(got_beat[i][31:24]) % 3 != 1)
        fail($sformatf("result from wedge %0d, which ran with EN low", got_beat[i][31:24]));
    end
    if (matched == 0) fail("no result from the enabled wedges");
  endtask

  // The gate falls inside the windows: one ends in the last word with the
  // gate high, the next in the word where it falls, and one lies beyond.
  task automatic test_gate_cut();
    int wedges = 0;
    for (int i = 0; i < 16; i++) begin
      int cut_word = nrc_random::range(3, 40);
      int k_in = nrc_random::range(0, 7);
      int k_out = (k_in + nrc_random::range(1, 7)) % 8;
      int k_far = (k_out + 1) % 8;
      int end_in;
      int length;
      drive_enable(1'b1);
      drive_bank(random_bank());
      windows_off();
      if (k_far == k_in) k_far = (k_far + 1) % 8;
      end_in = 8 * (cut_word - 1) + nrc_random::range(0, 7);
      length = (k_in < 4) ? nrc_random::range(1, 16) : nrc_random::range(1, 8 * (cut_word - 1));
      if (length > end_in + 1) length = end_in + 1;
      drive_window(k_in, end_in - length + 1, length);
      drive_window(k_out, end_in + 1, 8 * cut_word + nrc_random::range(0, 7) - end_in);
      drive_window(k_far, 8 * cut_word + 16, nrc_random::range(1, 16));
      if (k_out < 4 && model.window_reg(k_out).length > 16) drive_window(k_out, end_in + 1, 12);
      restore_windows();
      idle_words(nrc_random::range(10, 20));
      wedge(cut_word);
      wedges++;
      idle_words(40);
    end
    drain_and_check(wedges);
    if (matched != 16) fail($sformatf("%0d results for 16 windows inside the wedges", matched));
  endtask

  // ===========================================================================
  // Run
  // ===========================================================================
  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "random_windows";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    nrc_random::seed(seed);
    model = new();
    cfg   = '0;
    reset_dut();
    idle_words(4);

    case (test_name)
      "random_windows": test_random(300, 100);
      "random_ready":   test_random(60, 15);
      "shared_word":    test_shared_word();
      "back_to_back":   test_back_to_back();
      "latency":        test_latency();
      "fifo_full":      test_fifo_full();
      "enable_off":     test_enable_off();
      "gate_cut":       test_gate_cut();
      default:          fail("unknown test");
    endcase
    pass();
  end

endmodule
