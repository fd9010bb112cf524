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
  time         end_edges        [$];
  int          end_causes       [$];
  time         servo_edges      [$];

  // the next last beat or servo beat must raise irq_o
  bit          arm_end;
  bit          arm_servo;
  string       arm_what;

  int unsigned irq_enable;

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
      fail_test($sformatf("%s: irq_o is %b three pclk_i edges after the change", what,
                          env.vif.irq));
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
      fail_test($sformatf("%s: IRQ_STATUS 0x%02x, expected 0x%02x", what, data,
                          env.model.reg_read(nrc_off_irq_status())));
    env.reg_check(nrc_off_irq_enable(), env.model.reg_read(nrc_off_irq_enable()),
                  {what, ", IRQ_ENABLE"});
    for (int c = 1; c <= 6; c++)
      env.reg_check(nrc_off_cause_count(c), env.model.reg_read(nrc_off_cause_count(c)),
                    $sformatf("%s, CAUSE_COUNT%0d", what, c));
    if (env.vif.irq !== env.model.irq_line())
      fail_test($sformatf("%s: irq_o is %b with flags 0x%02x enabled 0x%02x", what, env.vif.irq,
                          data, irq_enable));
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
      ExpectReadEarly:  void'(empty_gate(ExpectReadEarly, 20));
      ExpectSyncMiss:   void'(empty_gate(ExpectSyncMiss, 100));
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
  // sets BAD, so that flag is left out here.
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
    arm_what  = "SV_RESULT";
    arm_servo = 1'b1;
    rise = add_wedge(6);
    place_mark(rise, 8, 0.1);
    env.wait_quiet(40);
    if (arm_servo) fail_test("SV_RESULT: no servo beat seen");
    check_irq_registers("SV_RESULT");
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
    env.wait_words(20);
    clear_flags(32'h3F, "SV_DROP");
    for (int k = 1; k < 8; k++) write_window(k, 0, 0);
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
    int  kept = 0;
    int  cleared = 0;
    time last_kept = 0;
    time first_cleared = 0;
    bit  first = 1'b1;

    set_enable(irq_bit(IrqSvResult), "race");
    for (int k = 1; k < 8; k++) write_window(k, 0, 0);
    write_window(0, 8, MarkTaps);
    for (int i = 0; i < RaceSteps; i++) begin
      string  what = $sformatf("clear race step %0d", i);
      longint rise;
      longint last_word;
      time    last_capture;
      time    launch;
      time    setup_edge;
      time    end_edge;
      time    beat;
      int     beats_before = servo_edges.size();
      bit     err;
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
          fail_test($sformatf("%s: flag set by a result %0t before the clear's setup edge", what,
                              setup_edge - beat));
        if (setup_edge - beat > last_kept || first) last_kept = setup_edge - beat;
      end else begin
        cleared++;
        if (end_edge < last_capture)
          fail_test($sformatf("%s: the result after a clear done %0t before w_x was lost", what,
                              last_capture - end_edge));
        if (setup_edge - beat < first_cleared || cleared == 1) first_cleared = setup_edge - beat;
      end
      first = 1'b0;
      if (env.vif.irq !== data[nrc_irq_sv_result_shift()])
        fail_test($sformatf("%s: irq_o is %b with the flag %b", what, env.vif.irq,
                            data[nrc_irq_sv_result_shift()]));
    end
    if (kept == 0 || cleared == 0)
      fail_test($sformatf("clear race: %0d kept and %0d cleared, the sweep missed the set", kept,
                          cleared));
    $display("clear race: %0d kept, %0d cleared, kept up to %0t and cleared from %0t of setup after the beat",
             kept, cleared, last_kept, first_cleared);

    // the model catches up with a clear made at rest
    env.wait_quiet();
    env.reg_write(nrc_off_irq_status(), 32'h3F);
    check_irq_registers("after the clear race");
  endtask

  // ===========================================================================
  // Counters read while they count
  // ===========================================================================
  // A train of short attempts ends READ_EARLY and SYNC_MISS packets while
  // CAUSE_COUNT2, CAUSE_COUNT3 and PACKETS are read back to back. The
  // increment of a packet is at or before the edge that accepts its last
  // beat, and at most the eight places of the buffer can hold counted
  // packets that have not left.
  task counter_race();
    nrc_timed_access_t reads       [$];
    int unsigned       registers   [3];
    int                causes      [3] = '{2, 3, -1};
    int unsigned       base        [3];
    logic       [31:0] previous    [3];
    int                first_end = end_edges.size();
    bit                train_done = 1'b0;
    int                attempts = 0;

    registers = '{nrc_off_cause_count(2), nrc_off_cause_count(3), nrc_off_packets()};
    env.wait_quiet();
    foreach (registers[r]) begin
      base[r] = env.model.reg_read(registers[r]);
      env.reg_check(registers[r], base[r], "counter before the train");
      previous[r] = base[r];
    end

    for (int i = 0; i < 24; i++) begin
      if (i % 3 == 2) void'(empty_gate(ExpectSyncMiss, 100));
      else void'(empty_gate(ExpectReadEarly, 20 + i % 5));
      attempts++;
    end

    fork
      begin
        int turn = 0;
        while (!train_done) begin
          nrc_timed_access_t access;
          access.addr = registers[turn%3];
          env.apb.read(12'(access.addr), access.data, access.err);
          access.end_edge   = $time - 100ps;
          access.setup_edge = access.end_edge - (env.apb.last_wait + 1) * pclk_period;
          reads.push_back(access);
          turn++;
        end
      end
      begin
        finish_plans();
        train_done = 1'b1;
      end
    join

    foreach (reads[i]) begin
      nrc_timed_access_t access = reads[i];
      int                r = i % 3;
      int unsigned       by_setup = base[r];
      int unsigned       by_end = base[r];
      string             what = $sformatf("read %0d of 0x%03x", i, access.addr);
      if (access.err) fail_test({what, ": PSLVERR"});
      for (int k = first_end; k < end_edges.size(); k++) begin
        if (causes[r] >= 0 && end_causes[k] != causes[r]) continue;
        if (end_edges[k] < access.setup_edge) by_setup++;
        if (end_edges[k] <= access.end_edge) by_end++;
      end
      if (access.data < by_setup || access.data > by_end + BufferPlaces)
        fail_test($sformatf("%s: %0d, with %0d counted before its setup and %0d by its end", what,
                            access.data, by_setup, by_end));
      if (access.data < previous[r])
        fail_test($sformatf("%s: %0d after %0d", what, access.data, previous[r]));
      previous[r] = access.data;
    end
    $display("counter race: %0d reads over %0d attempts", reads.size(), attempts);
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
    void'(empty_gate(ExpectReadEarly, 20));
    finish_plans();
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

    setup_loops();
    sector_bits = 2048;
    program_sync();
    select_loop_zone(0);
    check_irq_registers("after reset");

    packet_event(IrqPacket, ExpectGood, "PACKET");
    packet_event(IrqBad, ExpectReadEarly, "BAD, READ_EARLY");
    packet_event(IrqBad, ExpectSyncMiss, "BAD, SYNC_MISS");
    packet_event(IrqBad, ExpectServoEarly, "BAD, SERVO_EARLY");
    packet_event(IrqLock, ExpectLossOfLock, "LOCK");
    overflow_event();

    setup_servo();
    activate_bank(1, phase_k, burst_k);
    servo_events();
    clear_race();
    counter_race();
    resets();
  endtask

endclass

// =============================================================================
// Selection
// =============================================================================
function automatic nrc_test_base create_regs_test(string name);
  nrc_test_regs_irq regs_irq;
  case (name)
    "regs_irq": begin
      regs_irq = new();
      return regs_irq;
    end
    default: return null;
  endcase
endfunction
