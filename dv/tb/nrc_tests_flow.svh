// =============================================================================
// nrc_tests_flow.svh : DC loop, sector trains, short sectors, postcoder
// =============================================================================

// =============================================================================
// DC estimate with an offset in the channel
// =============================================================================
class nrc_test_dc_loop extends nrc_test_base;

  int unsigned dc_shift = 6;

  static function int estimate_of(logic [31:0] vga_dc);
    return int'($signed(16'(vga_dc >> nrc_vga_dc_dc_shift())));
  endfunction

  task read_vga_dc(string what, output logic [31:0] data);
    logic [31:0] expected = env.model.reg_read(nrc_off_vga_dc());
    env.reg_read(nrc_off_vga_dc(), data);
    if (data !== expected)
      fail_test($sformatf("%s: VGA_DC 0x%08x, expected 0x%08x", what, data, expected));
  endtask

  // Sectors read with the offset present. The model estimate must end near
  // the offset, or the sectors did not exercise the loop.
  task offset_sectors(string what, real offset, int z, int count);
    logic [31:0] data;
    int          estimate;
    real         lsb;

    env.wait_quiet();
    program_zone(z);
    env.source.channel.dc_offset = offset;
    repeat (count) void'(good_sector());
    finish_plans();

    read_vga_dc(what, data);
    estimate = env.model.dc_estimate();
    lsb = real'(estimate) / 1024.0;
    if (lsb - offset > 0.75 || offset - lsb > 0.75)
      fail_test($sformatf("%s: model estimate %0d is far from the offset", what, estimate));
    $display("%s: estimate %0d (%.3f LSB)", what, estimate_of(data), lsb);
  endtask

  // Channel output with an offset far from the estimate, while the gates
  // keep the loop frozen. VGA_DC is read before, during and after.
  task frozen_stretch(string what, bit read_gate, bit servo_gate, real offset);
    logic [31:0] at_start;
    logic [31:0] midway;
    logic [31:0] at_end;
    logic [31:0] moved;
    int          packets = env.scoreboard.packets.size();

    env.wait_quiet();
    read_vga_dc({what, ", before"}, at_start);
    env.source.channel.dc_offset = offset;
    env.source.add(8, 1'b1);
    env.source.add(600, 1'b1, read_gate, servo_gate);
    env.source.add(8, 1'b1);

    env.wait_words(300);
    read_vga_dc({what, ", during"}, midway);
    env.wait_quiet();
    read_vga_dc({what, ", after"}, at_end);
    moved = (midway !== at_start) ? midway : at_end;
    if (moved !== at_start)
      fail_test($sformatf("%s: VGA_DC 0x%08x became 0x%08x", what, at_start, moved));
    if (env.scoreboard.packets.size() != packets) fail_test($sformatf("%s: a packet came", what));
  endtask

  virtual task body();
    load_case("eq_pr4_d20.txt");
    gate_offset = 1.0 + real'($urandom % 6000) / 1000.0;
    dc_enable   = 1'b1;
    sector_bits = 4096;
    program_datapath();
    env.reg_write(nrc_off_dc_ctrl(), dc_shift << nrc_dc_ctrl_shift_shift());

    offset_sectors("offset +3, zone 0", 3.0, 0, 2);
    offset_sectors("offset -2, zone 9", -2.0, 9, 2);

    frozen_stretch("read gate low", 1'b0, 1'b0, 6.0);
    frozen_stretch("servo gate high", 1'b1, 1'b1, 6.0);

    env.wait_quiet();
    load_case("eq_epr4_d20.txt");
    program_datapath();
    offset_sectors("offset -2, EPR4, zone 4", -2.0, 4, 2);
  endtask

endclass

// =============================================================================
// Sectors one low word apart
// =============================================================================
class nrc_test_back_to_back extends nrc_test_base;

  int train_length = 4;

  task run_train(int z, bit stalls);
    string          what = $sformatf("zone %0d", z);
    nrc_sector_plan train                           [$];
    longint         stalls_before = env.axis.stalls;

    if (stalls) what = {what, " with stalls"};
    env.wait_quiet();
    program_zone(z);
    env.scoreboard.check_latency = !stalls;

    // Beats arrive at almost one a word in the top zone, so stalls there
    // come in short bursts far apart to keep the skid buffer from filling.
    if (!stalls) env.axis.set_mode(ReadyHigh);
    else if (z == 15) env.axis.set_bursts(3, 100, 200);
    else env.axis.set_mode(ReadyRandom, 80);

    repeat (train_length) begin
      nrc_sector_plan plan = new_plan(ExpectGood);
      plan.writer = new_writer(sector_bits);
      train.push_back(plan);
    end
    schedule_train(train);
    for (int i = 1; i < train.size(); i++) begin
      if (train[i].gate_rise != train[i-1].gate_end + 1)
        fail_test($sformatf("%s: sector %0d is not one word after the last", what, i));
    end

    finish_plans();
    env.axis.set_mode(ReadyHigh);
    if (stalls && env.axis.stalls == stalls_before)
      fail_test($sformatf("%s: TREADY never held a beat back", what));
    $display("%s: %0d sectors, %0d beats held back", what, train.size(),
             env.axis.stalls - stalls_before);
  endtask

  virtual task body();
    load_case("eq_pr4_d20.txt");
    gate_offset = 1.0 + real'($urandom % 6000) / 1000.0;
    sector_bits = 1536;
    program_datapath();

    run_train(0, 1'b0);
    run_train(15, 1'b0);
    run_train(0, 1'b1);
    run_train(15, 1'b1);
    report_latency();
  endtask

endclass

// =============================================================================
// Sectors of a few beats
// =============================================================================
class nrc_test_short_sectors extends nrc_test_base;

  // Beat count and last TKEEP from the sector length alone
  function void check_shape(int index, int unsigned bits);
    nrc_packet       packet = env.scoreboard.packets[index];
    int              beats = (bits + 7) / 8;
    int              tail = bits - 8 * (beats - 1);
    logic      [7:0] keep = 8'((1 << tail) - 1);
    if (packet.beats != beats)
      fail_test($sformatf("packet %0d: %0d beats for %0d bits", index, packet.beats, bits));
    if (packet.last_keep !== keep)
      fail_test($sformatf("packet %0d: last TKEEP %02x, %0d bits", index, packet.last_keep, bits));
  endfunction

  virtual task body();
    int unsigned    lengths[$] = '{8, 9, 15, 16, 17, 63};
    nrc_sector_plan train  [$];
    string          listed;

    load_case("eq_pr4_d20.txt");
    env.scoreboard.check_latency = 1'b1;
    gate_offset = 1.0 + real'($urandom % 6000) / 1000.0;
    repeat (3) lengths.push_back(nrc_random::range(8, 80));
    program_datapath();

    // one at a time, alternating bottom and top zones
    foreach (lengths[i]) begin
      env.wait_quiet();
      sector_bits = lengths[i];
      program_sync();
      program_zone(i % 2 == 0 ? 0 : 15);
      void'(good_sector());
      finish_plans();
      check_shape(plans.size() - 1, lengths[i]);
    end

    // Back to back in the bottom zone. Each attempt spans more words than the
    // framer lags, so no more than four events wait in the queue.
    env.wait_quiet();
    sector_bits = 63;
    program_sync();
    program_zone(0);
    repeat (4) begin
      nrc_sector_plan plan = new_plan(ExpectGood);
      plan.writer = new_writer(sector_bits);
      train.push_back(plan);
    end
    schedule_train(train);
    finish_plans();
    for (int i = plans.size() - train.size(); i < plans.size(); i++) check_shape(i, sector_bits);
    foreach (lengths[i]) listed = {listed, $sformatf(" %0d", lengths[i])};
    $display("short sectors: %0d packets, lengths%s", plans.size(), listed);
    report_latency();
  endtask

endclass

// =============================================================================
// Precoder and postcoder modes with PR4 and EPR4
// =============================================================================
class nrc_test_postcoder_modes extends nrc_test_base;

  virtual task body();
    string cases[2] = '{"eq_pr4_d20.txt", "eq_epr4_d20.txt"};

    gate_offset = 1.0 + real'($urandom % 6000) / 1000.0;
    sector_bits = 2048;

    // mode 3 is read as mode 0
    foreach (cases[c]) begin
      env.wait_quiet();
      load_case(cases[c]);
      program_datapath();
      for (int mode = 0; mode < 4; mode++) begin
        int z = nrc_random::range(0, Zones - 1);
        env.wait_quiet();
        postcoder = mode;
        program_zone(z);
        void'(good_sector());
        finish_plans();
        $display("%s: postcoder %0d in zone %0d", cases[c], mode, z);
      end
    end
  endtask

endclass
