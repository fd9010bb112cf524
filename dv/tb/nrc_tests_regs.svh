// =============================================================================
// nrc_tests_regs.svh : interrupt flags, enables and cause counters
// =============================================================================

// One APB access of a racing sequence, with its setup and completing edges
typedef struct {
  int unsigned addr;
  logic [31:0] data;
  bit          err;
  time         setup_edge;
  time         end_edge;
} nrc_timed_access_t;

// =============================================================================
// Interrupts
// =============================================================================
class nrc_test_regs_irq extends nrc_servo_test;

  localparam int SyncEdges = 3;
  localparam int BufferPlaces = 8;
  localparam int RaceSteps = 56;

  time         clk_period;
  time         pclk_period;

  // accepting edges of last beats and servo beats, as seen at the ports
  time         end_edges         [$];
  int          end_causes        [$];
  time         servo_edges       [$];

  // the next last beat or servo beat must raise irq_o
  bit          arm_end;
  bit          arm_servo;
  string       arm_what;

  int unsigned irq_enable;
  int unsigned saved_window_high;

  // ===========================================================================
  // Clocks and ports
  // ===========================================================================
  task measure_clocks();
    time origin;
    @(posedge env.vif.pclk);
    origin = $time;
    @(posedge env.vif.pclk);
    pclk_period = $time - origin;
    @(posedge env.vif.clk);
    origin = $time;
    @(posedge env.vif.clk);
    clk_period = $time - origin;
  endtask

  // Inputs and TREADY for the coming clk edge are settled 2 ps after the
  // falling edge, so what is seen here is what that edge accepts.
  task watch_ports();
    forever begin
      time edge_time;
      @(negedge env.vif.clk);
      #2ps;
      edge_time = $time - 2ps + clk_period / 2;
      if (!env.vif.rst_n) continue;
      if (env.vif.tvalid && env.vif.tready && env.vif.tlast) begin
        end_edges.push_back(edge_time);
        end_causes.push_back(env.vif.tuser[1] ? int'(env.vif.tuser[4:2]) : 0);
        if (arm_end) begin
          arm_end = 1'b0;
          fork
            expect_irq(edge_time, 1'b1, {arm_what, ", after the last beat"});
          join_none
        end
      end
      if (env.vif.servo_tvalid && env.vif.servo_tready) begin
        servo_edges.push_back(edge_time);
        if (arm_servo) begin
          arm_servo = 1'b0;
          fork
            expect_irq(edge_time, 1'b1, {arm_what, ", after the servo beat"});
          join_none
        end
      end
    end
  endtask

  // irq_o shows a change made at or before the clk edge at time change by
  // the third pclk_i rise after one more clk_i cycle.
  task expect_irq(time change, bit level, string what);
    time start = change + clk_period;
    if ($time < start) #(start - $time);
    repeat (SyncEdges) @(posedge env.vif.pclk);
    #100ps;
    if (env.vif.irq !== level)
      fail_test($sformatf("%s: irq_o is %b three pclk_i edges after the change", what, env.vif.irq
                ));
  endtask

  // Capture edge of word w, from a point just after a falling clk edge
  function time word_edge(longint w);
    return $time + clk_period / 2 + (w - env.word) * clk_period;
  endfunction

  // ===========================================================================
  // Registers
  // ===========================================================================
  function logic [31:0] irq_bit(int flag);
    case (flag)
      IrqPacket:   return 32'd1 << nrc_irq_packet_shift();
      IrqBad:      return 32'd1 << nrc_irq_bad_shift();
      IrqOverflow: return 32'd1 << nrc_irq_overflow_shift();
      IrqLock:     return 32'd1 << nrc_irq_lock_shift();
      IrqSvResult: return 32'd1 << nrc_irq_sv_result_shift();
      default:     return 32'd1 << nrc_irq_sv_drop_shift();
    endcase
  endfunction

  task set_enable(logic [31:0] value, string what);
    irq_enable = value;
    env.reg_write(nrc_off_irq_enable(), value);
    expect_irq($time - 100ps, env.model.irq_line(), {what, ", enable written"});
  endtask

  task clear_flags(logic [31:0] value, string what);
    env.reg_write(nrc_off_irq_status(), value);
    expect_irq($time - 100ps, env.model.irq_line(), {what, ", flags cleared"});
    check_irq_registers(what);
  endtask

  // IRQ_STATUS, IRQ_ENABLE and the cause counters against the model, with
  // the input quiet and the pipeline drained
  task check_irq_registers(string what, logic [31:0] ignored = '0);
    logic [31:0] data;
    env.reg_read(nrc_off_irq_status(), data);
    if ((data & ~ignored) !== (env.model.reg_read(nrc_off_irq_status()) & ~ignored))
      fail_test($sformatf(
                "%s: IRQ_STATUS 0x%02x, expected 0x%02x",
                what,
                data,
                env.model.reg_read(
                    nrc_off_irq_status()
                )
                ));
    env.reg_check(nrc_off_irq_enable(), env.model.reg_read(nrc_off_irq_enable()), {
                  what, ", IRQ_ENABLE"});
    for (int c = 1; c <= 6; c++)
      env.reg_check(nrc_off_cause_count(c), env.model.reg_read(nrc_off_cause_count(c)), $sformatf(
                    "%s, CAUSE_COUNT%0d", what, c));
    env.reg_check(nrc_off_packets(), env.model.reg_read(nrc_off_packets()), {what, ", PACKETS"});
    env.reg_check(nrc_off_bad_packets(), env.model.reg_read(nrc_off_bad_packets()), {
                  what, ", BAD_PACKETS"});
    if (env.vif.irq !== env.model.irq_line())
      fail_test(
          $sformatf(
          "%s: irq_o is %b with flags 0x%02x enabled 0x%02x", what, env.vif.irq, data, irq_enable));
  endtask

  // ===========================================================================
  // Gates over a quiet medium
  // ===========================================================================
  // No preamble is found on a quiet medium, so no mark is ever considered
  // and the cause follows from the gate length alone. A gate that ends
  // before B + HI + L gives READ_EARLY. A preamble timeout in a slot before
  // the gate event gives NO_PREAMBLE, whatever the window, and only a gate
  // that outlasts the window and ends before the timeout gives SYNC_MISS.
  function longint window_words();
    return longint'($ceil(real'(window_high + sync_length) * samples_per_bit / 8.0));
  endfunction

  // Gate length whose end word reaches the slot of the timeout
  function longint timeout_words();
    int window = zone_setup[zone].win32 ? 32 : 16;
    int windows = (pre_timeout == 0) ? 1 : pre_timeout;
    return longint'(windows) * window / 8 + 12 - zone_setup[zone].delay;
  endfunction

  function longint early_gate_words();
    return window_words() / 2;
  endfunction

  function longint miss_gate_words();
    if (timeout_words() - window_words() < 24)
      fail_test($sformatf(
                "no room for SYNC_MISS between word %0d and the timeout at %0d",
                window_words(),
                timeout_words()
                ));
    return (window_words() + timeout_words()) / 2;
  endfunction

  function longint no_preamble_gate_words();
    return timeout_words() + 24;
  endfunction

  // SYNC_WIN.HI is narrowed for the empty gates, because the reset window
  // of 256 bits leaves too little room before a timeout of 32 windows.
  task narrow_window(bit narrow);
    env.wait_quiet();
    window_high = narrow ? window_low + 64 : saved_window_high;
    program_sync();
  endtask

  // ===========================================================================
  // Packet events
  // ===========================================================================
  function nrc_sector_plan sector(nrc_expect_e expect_kind);
    nrc_sector_plan plan = loop_plan(expect_kind, random_offset(0.004), random_offset(8.0));
    plan.writer = new_writer(sector_bits);
    return plan;
  endfunction

  // One attempt with the given flag enabled alone: irq_o rises after its
  // last beat, the flags and counters follow the model, and the flag clears.
  task packet_event(int flag, nrc_expect_e expect_kind, string what);
    nrc_sector_plan plan;
    env.wait_quiet();
    set_enable(irq_bit(flag), what);
    arm_what = what;
    arm_end  = 1'b1;
    case (expect_kind)
      ExpectReadEarly: void'(empty_gate(ExpectReadEarly, early_gate_words()));
      ExpectSyncMiss: void'(empty_gate(ExpectSyncMiss, miss_gate_words()));
      ExpectNoPreamble: void'(empty_gate(ExpectNoPreamble, no_preamble_gate_words()));
      ExpectServoEarly: begin
        plan = sector(ExpectServoEarly);
        schedule(plan, plan.data_offset + 600, 1'b1);
      end
      ExpectLossOfLock: begin
        plan = sector(ExpectLossOfLock);
        plan.noise_bit = plan.writer.data_start + 800;
        plan.noise_snr = 0.0;
        plan.checked_bits = 800 - 48;
        plan.hold_words = 128;
        schedule(plan);
      end
      default: schedule(sector(ExpectGood));
    endcase
    finish_plans();
    if (arm_end) fail_test({what, ": no last beat seen"});
    check_irq_registers(what);
    if (!env.vif.irq) fail_test({what, ": irq_o low with its flag set"});

    // every other flag cleared first, then this one
    clear_flags(32'h3F & ~irq_bit(flag), {what, ", other flags"});
    if (!env.vif.irq) fail_test({what, ": irq_o fell when other flags were cleared"});
    set_enable('0, {what, ", disabled"});
    set_enable(irq_bit(flag), {what, ", enabled again"});
    clear_flags(irq_bit(flag), what);
    if (env.vif.irq) fail_test({what, ": irq_o high after the clear"});
  endtask

  // TREADY held low across a sector: the beat dropped at the full buffer
  // sets OVERFLOW and the packet counts once in CAUSE_COUNT6. The
  // specification does not say whether the packet that the buffer makes bad
  // sets BAD or counts in BAD_PACKETS, so the flag is left out here and the
  // counters are held against the model from now on, not against the
  // delivered packets.
  task overflow_event();
    string          what = "OVERFLOW";
    nrc_sector_plan plan;
    int             cut = 0;
    env.wait_quiet();
    set_enable(irq_bit(IrqOverflow), what);
    env.scoreboard.allow_overflow = 1'b1;
    plan = sector(ExpectOverflow);
    schedule(plan);
    while (env.scoreboard.beats_compared < 10) env.wait_words(1);
    env.axis.set_mode(ReadyLow);
    env.wait_words(400);
    arm_what = what;
    arm_end  = 1'b1;
    env.axis.set_mode(ReadyHigh);
    finish_plans(1'b0);
    foreach (env.scoreboard.packets[i]) cut += env.scoreboard.packets[i].overflow;
    if (cut != 1) fail_test($sformatf("%s: %0d packets ended by an overflow", what, cut));
    env.model.note_overflow(1);
    env.scoreboard.allow_overflow = 1'b0;
    check_irq_registers(what, irq_bit(IrqBad));
    clear_flags(32'h3F, what);
  endtask

  // ===========================================================================
  // Servo events
  // ===========================================================================
  task servo_events();
    longint rise;

    servo_channel(30.0, 1'b1);
    for (int k = 1; k < 8; k++) write_window(k, 0, 0);
    write_window(0, 8, MarkTaps);

    // one result
    set_enable(irq_bit(IrqSvResult), "SV_RESULT");
    arm_what = "SV_RESULT";
    arm_servo = 1'b1;
    rise = add_wedge(6);
    place_mark(rise, 8, 0.1);
    env.wait_quiet(40);
    if (arm_servo) fail_test("SV_RESULT: no servo beat seen");
    check_irq_registers("SV_RESULT");
    env.wait_quiet();
    clear_flags(32'h3F, "SV_RESULT");

    // eight results with TREADY low, four of them dropped. Each result
    // reaches the FIFO by edge w_x + 16, and the wait covers that and the
    // synchronizer.
    set_enable(irq_bit(IrqSvDrop), "SV_DROP");
    allow_drops   = 1'b1;
    check_latency = 1'b0;
    for (int k = 0; k < 8; k++) write_window(k, 24 * k + 8, (k < 4) ? MarkTaps : 16);
    ready_low = 1'b1;
    rise = add_wedge(28);
    for (int k = 0; k < 4; k++) place_mark(rise, 24 * k + 8, 0.2);
    for (int k = 4; k < 8; k++) place_burst(rise, 24 * k + 8, 16, 1.0);
    env.wait_quiet(40);
    if (!env.vif.irq) fail_test("SV_DROP: irq_o low after the drops");
    env.model.servo.note_drops(4);
    check_irq_registers("SV_DROP");
    ready_low = 1'b0;
    env.wait_quiet();
    clear_flags(32'h3F, "SV_DROP");

    // the drops are known to the monitor only once a later result carries
    // DROPPED
    for (int k = 1; k < 8; k++) write_window(k, 0, 0);
    write_window(0, 8, MarkTaps);
    rise = add_wedge(6);
    place_mark(rise, 8, 0.1);
    env.wait_quiet();
    clear_flags(32'h3F, "after the drops");
    finish_servo(4);
  endtask

  // ===========================================================================
  // Clear racing a set
  // ===========================================================================
  // A wedge with one mark window sets SV_RESULT at an edge between the
  // capture of the window's last word w_x and the servo beat. A clear of
  // the flag is swept from well before w_x to well after the beat. A clear
  // that completed before w_x was captured must leave the flag set, and one
  // whose setup edge follows the beat must leave it clear. In between either
  // is right, and the edge where both meet is where the set must win.
  task clear_race();
    int kept = 0;
    int cleared = 0;
    longint last_kept = 0;
    longint first_cleared = 0;
    bit first = 1'b1;

    set_enable(irq_bit(IrqSvResult), "race");
    for (int k = 1; k < 8; k++) write_window(k, 0, 0);
    write_window(0, 8, MarkTaps);
    for (int i = 0; i < RaceSteps; i++) begin
      string         what = $sformatf("clear race step %0d", i);
      longint        rise;
      longint        last_word;
      time           last_capture;
      time           launch;
      time           setup_edge;
      time           end_edge;
      time           beat;
      int            beats_before = servo_edges.size();
      bit            err;
      logic   [31:0] data;

      @(negedge env.vif.clk);
      #3ps;
      rise = add_wedge(6, 48);
      place_mark(rise, 8, 0.0);
      last_word = rise + (8 + MarkTaps - 1) / 8;
      last_capture = word_edge(last_word);

      // launch from 30 clk cycles ahead of w_x to 33 after it
      launch = last_capture - 30 * clk_period + i * (63 * clk_period) / RaceSteps;
      if (launch > $time) #(launch - $time);
      env.apb.write(12'(nrc_off_irq_status()), irq_bit(IrqSvResult), err);
      if (err) fail_test({what, ": the clear returned PSLVERR"});
      end_edge   = $time - 100ps;
      setup_edge = end_edge - (env.apb.last_wait + 1) * pclk_period;

      env.wait_quiet(40);
      if (servo_edges.size() != beats_before + 1) fail_test({what, ": no servo beat"});
      beat = servo_edges[$];
      env.reg_read(nrc_off_irq_status(), data);
      if (data & irq_bit(IrqSvResult)) begin
        kept++;
        if (setup_edge >= beat)
          fail_test(
              $sformatf(
              "%s: flag set by a result %0t before the clear's setup edge", what, setup_edge - beat
              ));
        if (longint'(setup_edge) - longint'(beat) > last_kept || first)
          last_kept = longint'(setup_edge) - longint'(beat);
      end else begin
        cleared++;
        if (end_edge < last_capture)
          fail_test($sformatf(
                    "%s: the result after a clear done %0t before w_x was lost",
                    what,
                    last_capture - end_edge
                    ));
        if (longint'(setup_edge) - longint'(beat) < first_cleared || cleared == 1)
          first_cleared = longint'(setup_edge) - longint'(beat);
      end
      first = 1'b0;
      if (env.vif.irq !== data[nrc_irq_sv_result_shift()])
        fail_test(
            $sformatf(
            "%s: irq_o is %b with the flag %b", what, env.vif.irq, data[nrc_irq_sv_result_shift()]
            ));
    end
    if (kept == 0 || cleared == 0)
      fail_test($sformatf(
                "clear race: %0d kept and %0d cleared, the sweep missed the set", kept, cleared));
    $display(
        "clear race: %0d kept, %0d cleared, kept up to %0d ps and cleared from %0d ps of setup after the beat",
        kept, cleared, last_kept, first_cleared);

    // the model catches up with a clear made at rest
    env.wait_quiet();
    env.reg_write(nrc_off_irq_status(), 32'h3F);
    check_irq_registers("after the clear race");
  endtask

  // A READ_EARLY attempt sets PACKET and BAD on one edge, after the gate
  // fall was captured and no later than the edge that accepts its last
  // beat. A clear of both is swept across that span with the same rules as
  // the servo race, and both flags must always agree.
  task packet_clear_race();
    logic [31:0] flags = irq_bit(IrqPacket) | irq_bit(IrqBad);
    int          kept = 0;
    int          cleared = 0;

    env.wait_quiet();
    set_enable(flags, "packet race");
    for (int i = 0; i < RaceSteps; i++) begin
      string                 what = $sformatf("packet clear race step %0d", i);
      nrc_sector_plan        plan;
      time                   fall_capture;
      time                   launch;
      time                   setup_edge;
      time                   end_edge;
      time                   beat;
      int                    ends_before = end_edges.size();
      bit                    err;
      logic           [31:0] data;

      @(negedge env.vif.clk);
      #3ps;
      plan = empty_gate(ExpectReadEarly, early_gate_words());
      fall_capture = word_edge(plan.gate_end);

      // launch from 10 clk cycles ahead of the fall to 80 after it
      launch = fall_capture - 10 * clk_period + i * (90 * clk_period) / RaceSteps;
      if (launch > $time) #(launch - $time);
      env.apb.write(12'(nrc_off_irq_status()), flags, err);
      if (err) fail_test({what, ": the clear returned PSLVERR"});
      end_edge   = $time - 100ps;
      setup_edge = end_edge - (env.apb.last_wait + 1) * pclk_period;

      finish_plans();
      if (end_edges.size() != ends_before + 1) fail_test({what, ": no last beat"});
      beat = end_edges[$];
      env.reg_read(nrc_off_irq_status(), data);
      if ((data & flags) != 0 && (data & flags) != flags)
        fail_test($sformatf("%s: IRQ_STATUS 0x%02x, PACKET and BAD differ", what, data));
      if (data & flags) begin
        kept++;
        if (setup_edge >= beat)
          fail_test(
              $sformatf(
              "%s: flags set by a packet %0t before the clear's setup edge", what, setup_edge - beat
              ));
      end else begin
        cleared++;
        if (end_edge < fall_capture)
          fail_test($sformatf(
                    "%s: the packet after a clear done %0t before the gate fell was lost",
                    what,
                    fall_capture - end_edge
                    ));
      end
      if (env.vif.irq !== ((data & flags) != 0))
        fail_test($sformatf("%s: irq_o is %b with flags 0x%02x", what, env.vif.irq, data));
    end
    if (kept == 0 || cleared == 0)
      fail_test(
          $sformatf(
          "packet clear race: %0d kept and %0d cleared, the sweep missed the set", kept, cleared));
    $display("packet clear race: %0d kept, %0d cleared", kept, cleared);

    env.reg_write(nrc_off_irq_status(), 32'h3F);
    check_irq_registers("after the packet clear race");
    set_enable('0, "after the packet clear race");
  endtask

  // With TREADY low, a wedge of four mark windows and one burst window fills
  // the 4-entry FIFO, and the burst result is dropped. SV_DROP is set
  // between the capture of the burst window's last word w_x and edge
  // w_x + 16, by which every result has been queued or dropped. A clear is
  // swept across that span. With sv_ctrl set the clear and the flag are
  // SV_CTRL.DROP instead of IRQ_STATUS.SV_DROP, and irq_o stays disabled.
  task drop_clear_race(bit sv_ctrl = 1'b0);
    localparam int Windows = 5;
    string              name = sv_ctrl ? "SV_CTRL.DROP clear race" : "drop clear race";
    int unsigned        address = sv_ctrl ? nrc_off_sv_ctrl() : nrc_off_irq_status();
    logic        [31:0] flag = sv_ctrl ? 32'(nrc_sv_ctrl_drop_mask()) : irq_bit(IrqSvDrop);
    logic        [31:0] clear = sv_ctrl ? flag | 32'(nrc_sv_ctrl_en_mask()) : flag;
    longint             rise;
    int                 kept = 0;
    int                 cleared = 0;

    env.wait_quiet();
    set_enable(sv_ctrl ? '0 : irq_bit(IrqSvDrop), name);
    allow_drops   = 1'b1;
    check_latency = 1'b0;
    for (int k = 0; k < 8; k++) begin
      if (k >= Windows) write_window(k, 0, 0);
      else write_window(k, 24 * k + 8, (k < 4) ? MarkTaps : 16);
    end

    for (int i = 0; i < RaceSteps; i++) begin
      string         what = $sformatf("%s step %0d", name, i);
      longint        last_word;
      time           last_capture;
      time           queued;
      time           launch;
      time           setup_edge;
      time           end_edge;
      bit            err;
      logic   [31:0] data;

      @(negedge env.vif.clk);
      #3ps;
      ready_low = 1'b1;
      rise = add_wedge(20, 48);
      for (int k = 0; k < 4; k++) place_mark(rise, 24 * k + 8, 0.0);
      place_burst(rise, 24 * 4 + 8, 16, 1.0);
      last_word = rise + (24 * 4 + 8 + 16 - 1) / 8;
      last_capture = word_edge(last_word);
      queued = word_edge(last_word + 16);

      // launch from 30 clk cycles ahead of w_x to 33 after it
      launch = last_capture - 30 * clk_period + i * (63 * clk_period) / RaceSteps;
      if (launch > $time) #(launch - $time);
      env.apb.write(12'(address), clear, err);
      if (err) fail_test({what, ": the clear returned PSLVERR"});
      end_edge   = $time - 100ps;
      setup_edge = end_edge - (env.apb.last_wait + 1) * pclk_period;

      if (queued + 4 * clk_period > $time) #(queued + 4 * clk_period - $time);
      ready_low = 1'b0;
      env.wait_quiet(40);
      env.model.servo.note_drops(1);
      env.reg_read(address, data);
      if (data & flag) begin
        kept++;
        if (setup_edge > queued)
          fail_test(
              $sformatf(
              "%s: flag kept by a clear set up %0t after edge w_x + 16", what, setup_edge - queued
              ));
      end else begin
        cleared++;
        if (end_edge < last_capture)
          fail_test($sformatf(
                    "%s: the drop after a clear done %0t before w_x was lost",
                    what,
                    last_capture - end_edge
                    ));
      end
      if (!sv_ctrl && env.vif.irq !== data[nrc_irq_sv_drop_shift()])
        fail_test(
            $sformatf(
            "%s: irq_o is %b with the flag %b", what, env.vif.irq, data[nrc_irq_sv_drop_shift()]));
    end
    if (kept == 0 || cleared == 0)
      fail_test($sformatf(
                "%s: %0d kept and %0d cleared, the sweep missed the set", name, kept, cleared));
    $display("%s: %0d kept, %0d cleared", name, kept, cleared);

    // one more result carries DROPPED for the last drop
    for (int k = 1; k < 8; k++) write_window(k, 0, 0);
    write_window(0, 8, MarkTaps);
    rise = add_wedge(6);
    place_mark(rise, 8, 0.1);
    env.wait_quiet();
    if (sv_ctrl) begin
      env.reg_write(nrc_off_sv_ctrl(), clear);
      env.reg_check(nrc_off_sv_ctrl(), env.model.reg_read(nrc_off_sv_ctrl()), {
                    "after the ", name, ", SV_CTRL"});
    end
    env.reg_write(nrc_off_irq_status(), 32'h3F);
    check_irq_registers({"after the ", name});
  endtask

  // ===========================================================================
  // Counters read while they count
  // ===========================================================================
  // A train of short attempts ends READ_EARLY, SYNC_MISS and NO_PREAMBLE
  // packets while CAUSE_COUNT1 to CAUSE_COUNT3, PACKETS and BAD_PACKETS are
  // read back to back. The increment of a packet is at or before the edge
  // that accepts its last beat, and at most the eight places of the buffer
  // can hold counted packets that have not left.
  task counter_race();
    localparam int AnyCause = -1;
    localparam int BadCause = -2;
    localparam int Counters = 5;

    nrc_timed_access_t reads[$];
    int unsigned registers[Counters];
    int causes[Counters] = '{1, 2, 3, AnyCause, BadCause};
    int unsigned base[Counters];
    logic [31:0] previous[Counters];
    int first_end = end_edges.size();
    bit train_done = 1'b0;
    int attempts = 0;
    int straddled = 0;

    registers = '{
        nrc_off_cause_count(1),
        nrc_off_cause_count(2),
        nrc_off_cause_count(3),
        nrc_off_packets(),
        nrc_off_bad_packets()
    };
    env.wait_quiet();
    foreach (registers[r]) begin
      base[r] = env.model.reg_read(registers[r]);
      env.reg_check(registers[r], base[r], "counter before the train");
      previous[r] = base[r];
    end

    for (int i = 0; i < 30; i++) begin
      case (i % 5)
        2:       void'(empty_gate(ExpectSyncMiss, miss_gate_words() + i % 3));
        4:       void'(empty_gate(ExpectNoPreamble, no_preamble_gate_words() + i % 3));
        default: void'(empty_gate(ExpectReadEarly, early_gate_words() + i % 5));
      endcase
      attempts++;
    end

    fork
      begin
        int turn = 0;
        while (!train_done) begin
          nrc_timed_access_t access;
          access.addr = registers[turn%Counters];
          env.apb.read(12'(access.addr), access.data, access.err);
          access.end_edge   = $time - 100ps;
          access.setup_edge = access.end_edge - (env.apb.last_wait + 1) * pclk_period;
          reads.push_back(access);
          turn++;
        end
      end
      begin
        finish_plans(1'b0);
        train_done = 1'b1;
      end
    join

    foreach (reads[i]) begin
      nrc_timed_access_t access = reads[i];
      int                r = i % Counters;
      int unsigned       at_setup = base[r];
      int unsigned       by_end = base[r];
      string             what = $sformatf("read %0d of 0x%03x", i, access.addr);
      if (access.err) fail_test({what, ": PSLVERR"});
      for (int k = first_end; k < end_edges.size(); k++) begin
        if (causes[r] == BadCause && end_causes[k] == 0) continue;
        if (causes[r] >= 0 && end_causes[k] != causes[r]) continue;
        if (end_edges[k] < access.setup_edge) at_setup++;
        if (end_edges[k] <= access.end_edge) by_end++;
      end
      if (access.data < at_setup || access.data > by_end + BufferPlaces)
        fail_test($sformatf(
                  "%s: %0d, with %0d counted before its setup and %0d by its end",
                  what,
                  access.data,
                  at_setup,
                  by_end
                  ));
      if (access.data < previous[r])
        fail_test($sformatf("%s: %0d after %0d", what, access.data, previous[r]));
      previous[r] = access.data;
      if (by_end != at_setup) straddled++;
    end
    $display("counter race: %0d reads over %0d attempts, %0d with a last beat during the read",
             reads.size(), attempts, straddled);
    check_irq_registers("after the counter race");
    env.reg_write(nrc_off_irq_status(), 32'h3F);
  endtask

  // ===========================================================================
  // Resets
  // ===========================================================================
  // preset_ni alone keeps the flags, the enables and irq_o. rst_ni clears
  // them, and irq_o falls through the synchronizer.
  task resets();
    time fall;

    set_enable(irq_bit(IrqPacket) | irq_bit(IrqBad), "resets");
    void'(empty_gate(ExpectReadEarly, early_gate_words()));
    finish_plans(1'b0);
    check_irq_registers("before the resets");
    if (!env.vif.irq) fail_test("irq_o low before the resets");

    @(negedge env.vif.pclk);
    #(pclk_period / 3);
    env.vif.preset_n = 1'b0;
    #(4 * pclk_period + 1234ps);
    env.vif.preset_n = 1'b1;
    repeat (SyncEdges + 1) @(posedge env.vif.pclk);
    #100ps;
    if (!env.vif.irq) fail_test("irq_o low after preset_ni alone");
    check_irq_registers("after preset_ni alone");

    #($urandom_range(0, 7000) * 1ps);
    env.core_reset_assert();
    fall = $time;
    expect_irq(fall - clk_period, 1'b0, "rst_ni asserted");
    env.wait_words(20);
    if (env.vif.irq) fail_test("irq_o high while rst_ni is low");
    plans.delete();
    packets_checked = 0;
    env.scoreboard.packets.delete();
    end_edges.delete();
    end_causes.delete();
    env.core_reset_release();
    env.wait_apb_ready();
    irq_enable = 0;
    check_irq_registers("after rst_ni");
    check_all_registers("after rst_ni");
  endtask

  // ===========================================================================
  // Test
  // ===========================================================================
  virtual task body();
    irq_allowed = 1'b1;
    measure_clocks();
    fork
      watch_ports();
    join_none

    // The LOCK event needs the loss-of-lock threshold of the PR4 error levels
    setup_loops("eq_pr4_d20.txt");
    sector_bits = 2048;
    program_sync();
    saved_window_high = window_high;
    select_loop_zone(0);
    check_irq_registers("after reset");

    packet_event(IrqPacket, ExpectGood, "PACKET");
    narrow_window(1'b1);
    packet_event(IrqBad, ExpectReadEarly, "BAD, READ_EARLY");
    packet_event(IrqBad, ExpectSyncMiss, "BAD, SYNC_MISS");
    packet_event(IrqBad, ExpectNoPreamble, "BAD, NO_PREAMBLE");
    packet_clear_race();
    narrow_window(1'b0);
    packet_event(IrqBad, ExpectServoEarly, "BAD, SERVO_EARLY");
    packet_event(IrqLock, ExpectLossOfLock, "LOCK");
    overflow_event();

    setup_servo();
    activate_bank(1, phase_k, burst_k);
    servo_events();
    clear_race();
    drop_clear_race();
    narrow_window(1'b1);
    counter_race();
    resets();
  endtask

endclass

// =============================================================================
// Remaining clear and counter races
// =============================================================================
class nrc_test_regs_race extends nrc_test_regs_irq;

  localparam int TrainSteps = 28;
  localparam int LockSteps = 32;

  // edge of word 0, and the slots at which the model declares loss of lock
  time    word_origin;
  longint lock_slots [$];

  // ===========================================================================
  // Word edges
  // ===========================================================================
  task find_origin();
    @(negedge env.vif.clk);
    #1ps;
    word_origin = $time - 1ps + clk_period / 2 - env.word * clk_period;
  endtask

  function time edge_of(longint w);
    return word_origin + w * clk_period;
  endfunction

  // The model sets lock_due at the slot of the group's last word and clears
  // it nine slots later, so it is seen on every word in between.
  task watch_lock();
    longint seen = -1;
    forever begin
      @(negedge env.vif.clk);
      #1ps;
      if (env.model.lock_due >= 0 && env.model.lock_due != seen) begin
        seen = env.model.lock_due;
        lock_slots.push_back(seen);
      end
    end
  endtask

  // ===========================================================================
  // Attempts
  // ===========================================================================
  // A read gate over a quiet medium ended by a servo-gate rise
  function nrc_sector_plan servo_early_gate(longint words);
    nrc_sector_plan plan = new_plan(ExpectServoEarly);
    longint         first = fresh_medium();
    plan.gate_rise = first + lead_words;
    plan.gate_end  = plan.gate_rise + words;
    env.source.add(lead_words, 1'b1);
    env.source.add(words, 1'b1, 1'b1);
    env.source.add(8, 1'b1, 1'b1, 1'b1);
    env.source.add(16, 1'b1);
    medium_free = plan.gate_end + 24;
    plans.push_back(plan);
    return plan;
  endfunction

  // Closed-loop sector of SECTOR_BITS at the nominal rate
  function nrc_sector_plan lock_sector();
    nrc_sector_plan plan = loop_plan(ExpectAny, 0.0, 4.0);
    plan.writer = new_writer(sector_bits);
    schedule(plan);
    return plan;
  endfunction

  // LOCK_THRESH of zero declares loss of lock on the first Track word with
  // any error, a fixed distance after the load.
  task lock_on_first_error(bit on);
    env.wait_quiet();
    env.reg_write(nrc_off_lock_words(), on ? 1 : lock_words);
    env.reg_write(nrc_off_lock_thresh(), on ? 0 : lock_threshold(zone));
  endtask

  // Accept edge of a last beat with TREADY high, after the gate fall of an
  // empty READ_EARLY gate. The framer does not see TREADY, so this bounds
  // the edge at which such a beat reaches the buffer.
  task measure_handover(output time delay);
    delay = 0;
    for (int i = 0; i < 3; i++) begin
      nrc_sector_plan plan;
      time            fall;
      @(negedge env.vif.clk);
      #3ps;
      plan = empty_gate(ExpectReadEarly, early_gate_words());
      fall = word_edge(plan.gate_end);
      finish_plans(1'b0);
      if (end_edges[$] - fall > delay) delay = end_edges[$] - fall;
    end
    $display("handover: last beat accepted %0d clk after the gate fall", delay / clk_period);
  endtask

  // ===========================================================================
  // OVERFLOW cleared as it sets
  // ===========================================================================
  // With TREADY low, eight one-beat packets fill the buffer and the ninth is
  // dropped, which sets OVERFLOW once. The drop lies between the capture of
  // the ninth gate fall and the handover bound measured with TREADY high.
  task overflow_clear_race();
    time handover;
    int  kept = 0;
    int  cleared = 0;

    env.wait_quiet();
    measure_handover(handover);
    set_enable(irq_bit(IrqOverflow), "overflow race");
    env.scoreboard.allow_overflow = 1'b1;

    for (int i = 0; i < TrainSteps; i++) begin
      string                 what = $sformatf("overflow clear race step %0d", i);
      nrc_sector_plan        plan;
      time                   fall;
      time                   latest;
      time                   launch;
      time                   setup_edge;
      time                   end_edge;
      int                    ends_before = end_edges.size();
      bit                    err;
      logic           [31:0] data;

      @(negedge env.vif.clk);
      #3ps;
      env.axis.set_mode(ReadyLow);
      for (int k = 0; k <= BufferPlaces; k++)
      plan = empty_gate(ExpectReadEarly, early_gate_words());
      plan.expect_kind = ExpectOverflow;
      fall = word_edge(plan.gate_end);
      latest = fall + handover;

      // launch from 10 clk cycles ahead of the fall to 20 past the bound
      launch = fall - 10 * clk_period + i * (handover + 30 * clk_period) / TrainSteps;
      if (launch > $time) #(launch - $time);
      env.apb.write(12'(nrc_off_irq_status()), irq_bit(IrqOverflow), err);
      if (err) fail_test({what, ": the clear returned PSLVERR"});
      end_edge   = $time - 100ps;
      setup_edge = end_edge - (env.apb.last_wait + 1) * pclk_period;

      if (latest + 4 * clk_period > $time) #(latest + 4 * clk_period - $time);
      env.axis.set_mode(ReadyHigh);
      finish_plans(1'b0);
      if (end_edges.size() != ends_before + BufferPlaces + 1) fail_test({what, ": packets lost"});
      for (int k = ends_before; k < end_edges.size(); k++)
      if ((end_causes[k] == CauseOverflow) != (k == end_edges.size() - 1))
        fail_test($sformatf(
                  "%s: packet %0d of the train has cause %0d", what, k - ends_before, end_causes[k]
                  ));
      env.model.note_overflow(1);

      env.reg_read(nrc_off_irq_status(), data);
      if (data & irq_bit(IrqOverflow)) begin
        kept++;
        if (setup_edge >= latest)
          fail_test($sformatf(
                    "%s: flag kept by a clear set up %0t after the handover bound",
                    what,
                    setup_edge - latest
                    ));
      end else begin
        cleared++;
        if (end_edge < fall)
          fail_test($sformatf(
                    "%s: the drop after a clear done %0t before the gate fell was lost",
                    what,
                    fall - end_edge
                    ));
      end
      if (env.vif.irq !== data[nrc_irq_overflow_shift()])
        fail_test($sformatf("%s: irq_o is %b with flags 0x%02x", what, env.vif.irq, data));
    end
    if (kept == 0 || cleared == 0)
      fail_test(
          $sformatf(
          "overflow clear race: %0d kept and %0d cleared, the sweep missed the set", kept, cleared
          ));
    $display("overflow clear race: %0d kept, %0d cleared", kept, cleared);

    env.scoreboard.allow_overflow = 1'b0;
    env.reg_write(nrc_off_irq_status(), 32'h3F);
    check_irq_registers("after the overflow clear race");
    set_enable('0, "after the overflow clear race");
  endtask

  // ===========================================================================
  // LOCK cleared as it sets
  // ===========================================================================
  // The flag is set no earlier than the edge of the declaring slot t + 9 and
  // before the edge that accepts the LOSS_OF_LOCK packet's last beat. A first
  // sector places both relative to the gate rise, and the clear is swept
  // across them.
  task lock_clear_race();
    nrc_sector_plan plan;
    time            rise;
    time            declared_lead;
    time            end_lead;
    int             kept = 0;
    int             cleared = 0;

    lock_on_first_error(1'b1);
    set_enable(irq_bit(IrqLock), "lock race");
    @(negedge env.vif.clk);
    #3ps;
    plan = lock_sector();
    rise = word_edge(plan.gate_rise);
    finish_plans(1'b0);
    if (lock_slots.size() == 0 || end_causes[$] != CauseLossOfLock)
      fail_test($sformatf("lock race: the first sector ended with cause %0d", end_causes[$]));
    declared_lead = edge_of(lock_slots[$]) - rise;
    end_lead = end_edges[$] - rise;
    $display("lock race: declared %0d clk and delivered %0d clk after the gate rise",
             declared_lead / clk_period, end_lead / clk_period);
    env.reg_write(nrc_off_irq_status(), 32'h3F);

    for (int i = 0; i < LockSteps; i++) begin
      string        what = $sformatf("lock clear race step %0d", i);
      time          declared;
      time          delivered;
      time          launch;
      time          setup_edge;
      time          end_edge;
      int           events = lock_slots.size();
      bit           err;
      logic  [31:0] data;

      @(negedge env.vif.clk);
      #3ps;
      plan = lock_sector();
      rise = word_edge(plan.gate_rise);

      // launch from 16 clk cycles ahead of the declaration to 12 past delivery
      launch = rise + declared_lead - 16 * clk_period +
          i * (end_lead - declared_lead + 28 * clk_period) / LockSteps;
      if (launch > $time) #(launch - $time);
      env.apb.write(12'(nrc_off_irq_status()), irq_bit(IrqLock), err);
      if (err) fail_test({what, ": the clear returned PSLVERR"});
      end_edge   = $time - 100ps;
      setup_edge = end_edge - (env.apb.last_wait + 1) * pclk_period;

      finish_plans(1'b0);
      if (lock_slots.size() != events + 1 || end_causes[$] != CauseLossOfLock)
        fail_test($sformatf(
                  "%s: %0d declarations, packet cause %0d",
                  what,
                  lock_slots.size() - events,
                  end_causes[$]
                  ));
      declared  = edge_of(lock_slots[$]);
      delivered = end_edges[$];

      env.reg_read(nrc_off_irq_status(), data);
      if (data & irq_bit(IrqLock)) begin
        kept++;
        if (setup_edge >= delivered)
          fail_test($sformatf(
                    "%s: flag kept by a clear set up %0t after the packet's last beat",
                    what,
                    setup_edge - delivered
                    ));
      end else begin
        cleared++;
        if (end_edge < declared)
          fail_test($sformatf(
                    "%s: the declaration after a clear done %0t before slot t + 9 was lost",
                    what,
                    declared - end_edge
                    ));
      end
      if (env.vif.irq !== data[nrc_irq_lock_shift()])
        fail_test($sformatf("%s: irq_o is %b with flags 0x%02x", what, env.vif.irq, data));
    end
    if (kept == 0 || cleared == 0)
      fail_test($sformatf(
                "lock clear race: %0d kept and %0d cleared, the sweep missed the set", kept, cleared
                ));
    $display("lock clear race: %0d kept, %0d cleared", kept, cleared);

    env.reg_write(nrc_off_irq_status(), 32'h3F);
    check_irq_registers("after the lock clear race");
    set_enable('0, "after the lock clear race");
    lock_on_first_error(1'b0);
  endtask

  // ===========================================================================
  // Cause counters read while they count
  // ===========================================================================
  // Reads of the given counters go back to back while the planned attempts
  // run. Counter r counts the packets whose port cause is causes[r]. Such a
  // packet is counted no earlier than the edge earliest[k] of its attempt k
  // and before the edge that accepts its last beat.
  task read_while_counting(string name, int unsigned registers[$], int causes[$], time earliest[$],
                           input int first_end);
    nrc_timed_access_t reads[$];
    int unsigned base[$];
    logic [31:0] previous[$];
    bit train_done = 1'b0;
    int straddled = 0;
    int counted[$];

    foreach (registers[r]) begin
      base.push_back(env.model.reg_read(registers[r]));
      previous.push_back(base[r]);
      counted.push_back(0);
    end

    fork
      begin
        int turn = 0;
        while (!train_done) begin
          nrc_timed_access_t access;
          access.addr = registers[turn%registers.size()];
          env.apb.read(12'(access.addr), access.data, access.err);
          access.end_edge   = $time - 100ps;
          access.setup_edge = access.end_edge - (env.apb.last_wait + 1) * pclk_period;
          reads.push_back(access);
          turn++;
        end
      end
      begin
        finish_plans(1'b0);
        train_done = 1'b1;
      end
    join

    if (end_edges.size() - first_end != earliest.size())
      fail_test(
          $sformatf(
          "%s: %0d packets for %0d attempts", name, end_edges.size() - first_end, earliest.size()));
    foreach (reads[i]) begin
      nrc_timed_access_t access = reads[i];
      int                r = i % registers.size();
      int unsigned       at_setup = base[r];
      int unsigned       by_end = base[r];
      string             what = $sformatf("%s read %0d of 0x%03x", name, i, access.addr);
      if (access.err) fail_test({what, ": PSLVERR"});
      foreach (earliest[k]) begin
        if (end_causes[first_end+k] != causes[r]) continue;
        if (end_edges[first_end+k] < access.setup_edge) at_setup++;
        if (earliest[k] <= access.end_edge) by_end++;
      end
      if (access.data < at_setup || access.data > by_end)
        fail_test($sformatf(
                  "%s: %0d, with %0d delivered before its setup and %0d begun by its end",
                  what,
                  access.data,
                  at_setup,
                  by_end
                  ));
      if (access.data < previous[r])
        fail_test($sformatf("%s: %0d after %0d", what, access.data, previous[r]));
      previous[r] = access.data;
      if (by_end != at_setup) straddled++;
    end
    foreach (earliest[k])
      foreach (causes[r]) if (end_causes[first_end+k] == causes[r]) counted[r]++;
    foreach (registers[r])
      env.reg_check(registers[r], base[r] + counted[r], $sformatf(
                    "%s, counter at 0x%03x after", name, registers[r]));
    $display("%s: %0d reads over %0d attempts, %0d of them with a count in flight", name,
             reads.size(), earliest.size(), straddled);
  endtask

  // SERVO_EARLY gates and LOSS_OF_LOCK sectors, alternating
  task early_lock_counter_race();
    int unsigned registers [$];
    int          causes    [$];
    time         earliest  [$];
    int          first_end;

    lock_on_first_error(1'b1);
    narrow_window(1'b1);
    first_end = end_edges.size();
    for (int i = 0; i < 12; i++) begin
      nrc_sector_plan plan;
      @(negedge env.vif.clk);
      #3ps;
      if (i % 2 == 0) begin
        plan = servo_early_gate(early_gate_words() + i % 3);
        earliest.push_back(word_edge(plan.gate_end));
      end else begin
        plan = lock_sector();
        earliest.push_back(word_edge(plan.gate_rise));
      end
    end
    registers.push_back(nrc_off_cause_count(CauseServoEarly));
    registers.push_back(nrc_off_cause_count(CauseLossOfLock));
    causes.push_back(CauseServoEarly);
    causes.push_back(CauseLossOfLock);
    read_while_counting("SERVO_EARLY and LOSS_OF_LOCK counter race", registers, causes, earliest,
                        first_end);
    check_irq_registers("after the SERVO_EARLY and LOSS_OF_LOCK counter race");
    env.reg_write(nrc_off_irq_status(), 32'h3F);
    narrow_window(1'b0);
    lock_on_first_error(1'b0);
  endtask

  // With TREADY low, the ninth of a train of one-beat packets is cut and the
  // later ones wait behind its end beat. Each is counted in CAUSE_COUNT6 when
  // it reaches the buffer, after its gate fall.
  task overflow_counter_race();
    localparam int Attempts = 14;
    int unsigned registers [$];
    int          causes    [$];
    time         earliest  [$];
    time         last_fall;
    int          first_end;
    int          cut = 0;

    narrow_window(1'b1);
    env.scoreboard.allow_overflow = 1'b1;
    first_end = end_edges.size();
    @(negedge env.vif.clk);
    #3ps;
    env.axis.set_mode(ReadyLow);
    for (int i = 0; i < Attempts; i++) begin
      nrc_sector_plan plan = empty_gate(ExpectReadEarly, early_gate_words() + i % 5);
      if (i >= BufferPlaces) plan.expect_kind = ExpectOverflow;
      earliest.push_back(word_edge(plan.gate_end));
    end
    last_fall = earliest[$];
    fork
      begin
        if (last_fall + 100 * clk_period > $time) #(last_fall + 100 * clk_period - $time);
        env.axis.set_mode(ReadyHigh);
      end
    join_none
    registers.push_back(nrc_off_cause_count(CauseOverflow));
    causes.push_back(CauseOverflow);
    read_while_counting("OVERFLOW counter race", registers, causes, earliest, first_end);
    for (int k = first_end; k < end_edges.size(); k++) if (end_causes[k] == CauseOverflow) cut++;
    if (cut != Attempts - BufferPlaces)
      fail_test($sformatf(
                "OVERFLOW counter race: %0d packets cut, expected %0d", cut, Attempts - BufferPlaces
                ));
    env.model.note_overflow(cut);
    env.scoreboard.allow_overflow = 1'b0;
    check_irq_registers("after the OVERFLOW counter race", irq_bit(IrqBad));
    env.reg_write(nrc_off_irq_status(), 32'h3F);
    narrow_window(1'b0);
  endtask

  // ===========================================================================
  // SV_DROPS read while it counts
  // ===========================================================================
  // With servo TREADY low throughout, the first four results fill the FIFO
  // and every later one is dropped, between the capture of its window's last
  // word w_x and edge w_x + 16.
  task sv_drops_race();
    localparam int Wedges = 3;
    localparam int FifoPlaces = 4;
    nrc_timed_access_t reads[$];
    longint last_words[$];
    time first_edge[$];
    time last_edge[$];
    int unsigned base = env.model.servo.drops;
    logic [31:0] previous = base;
    bit wedges_done = 1'b0;
    int straddled = 0;
    longint rise;

    env.wait_quiet();
    env.reg_check(nrc_off_sv_drops(), base, "SV_DROPS before the race");
    allow_drops   = 1'b1;
    check_latency = 1'b0;
    for (int k = 0; k < 8; k++) write_window(k, 24 * k + 8, (k < 4) ? MarkTaps : 16);

    @(negedge env.vif.clk);
    #3ps;
    ready_low = 1'b1;
    for (int w = 0; w < Wedges; w++) begin
      rise = add_wedge(28, 24);
      for (int k = 0; k < 4; k++) place_mark(rise, 24 * k + 8, 0.2);
      for (int k = 4; k < 8; k++) place_burst(rise, 24 * k + 8, 16, 1.0);
      for (int k = 0; k < 8; k++) last_words.push_back(rise + (24 * k + 8 + 16 - 1) / 8);
    end
    foreach (last_words[i]) begin
      if (i < FifoPlaces) continue;
      first_edge.push_back(word_edge(last_words[i]));
      last_edge.push_back(word_edge(last_words[i] + 16));
    end

    fork
      while (!wedges_done) begin
        nrc_timed_access_t access;
        access.addr = nrc_off_sv_drops();
        env.apb.read(12'(access.addr), access.data, access.err);
        access.end_edge   = $time - 100ps;
        access.setup_edge = access.end_edge - (env.apb.last_wait + 1) * pclk_period;
        reads.push_back(access);
      end
      begin
        env.wait_quiet(40);
        wedges_done = 1'b1;
      end
    join

    foreach (reads[i]) begin
      nrc_timed_access_t access = reads[i];
      int unsigned       at_setup = base;
      int unsigned       by_end = base;
      string             what = $sformatf("SV_DROPS read %0d", i);
      if (access.err) fail_test({what, ": PSLVERR"});
      foreach (first_edge[d]) begin
        if (last_edge[d] < access.setup_edge) at_setup++;
        if (first_edge[d] <= access.end_edge) by_end++;
      end
      if (access.data < at_setup || access.data > by_end)
        fail_test($sformatf(
                  "%s: %0d, with %0d dropped before its setup and %0d possible by its end",
                  what,
                  access.data,
                  at_setup,
                  by_end
                  ));
      if (access.data < previous)
        fail_test($sformatf("%s: %0d after %0d", what, access.data, previous));
      previous = access.data;
      if (by_end != at_setup) straddled++;
    end
    $display("SV_DROPS race: %0d reads over %0d drops, %0d of them with a drop in flight",
             reads.size(), first_edge.size(), straddled);

    ready_low = 1'b0;
    env.wait_quiet();
    env.model.servo.note_drops(first_edge.size());
    env.reg_check(nrc_off_sv_drops(), base + first_edge.size(), "SV_DROPS after the race");

    // one more result carries DROPPED
    for (int k = 1; k < 8; k++) write_window(k, 0, 0);
    write_window(0, 8, MarkTaps);
    rise = add_wedge(6);
    place_mark(rise, 8, 0.1);
    env.wait_quiet();
    env.reg_write(nrc_off_sv_ctrl(), nrc_sv_ctrl_en_mask() | nrc_sv_ctrl_drop_mask());
    env.reg_write(nrc_off_irq_status(), 32'h3F);
    check_irq_registers("after the SV_DROPS race");
  endtask

  // ===========================================================================
  // Test
  // ===========================================================================
  virtual task body();
    irq_allowed = 1'b1;
    measure_clocks();
    find_origin();
    fork
      watch_ports();
      watch_lock();
    join_none

    setup_loops("eq_pr4_d20.txt", "table");
    sector_bits = 512;
    program_sync();
    saved_window_high = window_high;
    select_loop_zone(0);
    check_irq_registers("after reset");

    lock_clear_race();
    early_lock_counter_race();
    narrow_window(1'b1);
    overflow_clear_race();
    overflow_counter_race();
    narrow_window(1'b0);

    setup_servo();
    activate_bank(1, phase_k, burst_k);
    drop_clear_race(1'b1);
    sv_drops_race();
    check_all_registers("after the races");
  endtask

endclass

// =============================================================================
// Selection
// =============================================================================
function automatic nrc_test_base create_regs_test(string name);
  nrc_test_regs_irq  regs_irq;
  nrc_test_regs_race regs_race;
  case (name)
    "regs_irq": begin
      regs_irq = new();
      return regs_irq;
    end
    "regs_race": begin
      regs_race = new();
      return regs_race;
    end
    default: return null;
  endcase
endfunction
