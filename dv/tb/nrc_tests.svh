// =============================================================================
// nrc_tests.svh : top-level tests
// =============================================================================

// =============================================================================
// Registers
// =============================================================================
class nrc_test_regs_basic extends nrc_test_base;

  // Random value inside the specified range of every field. AGC_EN and
  // ADAPT_EN stay clear so that A holds without a start, and
  // SV_CTRL.SWAP stays clear because a swap pending without a wedge would
  // refuse the bank writes that follow.
  function logic [31:0] legal_value(int unsigned addr);
    logic [31:0] value = $urandom;
    if (addr == nrc_off_ctrl()) value &= ~((32'd1 << 7) | (32'd1 << 8));
    if (addr == nrc_off_sv_ctrl()) value[nrc_sv_ctrl_swap_shift()] = 1'b0;
    if (addr == nrc_off_target()) value[20:16] = 5'(nrc_random::range(1, 31));
    if (addr == nrc_off_sync_ctrl()) value[5:0] = 6'(nrc_random::range(8, 32));
    if (addr == nrc_off_sector_bits()) value[19:0] = 20'(nrc_random::range(8, 20'hF_FFFF));
    for (int z = 0; z < Zones; z++) begin
      if (addr == nrc_off_zone_cfg(z)) begin
        value[15:12] = 4'(nrc_random::range(2, 15));
        value[19:16] = 4'(nrc_random::range(2, 15));
        value[27:24] = 4'(nrc_random::range(0, 12));
      end
    end
    return value;
  endfunction

  // Reset values as listed in the specification
  function logic [31:0] reset_value(int unsigned addr);
    if (addr == nrc_off_id()) return 32'h4E52_4443;
    if (addr == nrc_off_ctrl()) return 32'h0000_0400;
    if (addr == nrc_off_dc_ctrl()) return 32'h0000_0008;
    if (addr == nrc_off_target()) return 32'h0010_0701;
    if (addr == nrc_off_sync_ctrl()) return 32'h0000_0010;
    if (addr == nrc_off_sync_win()) return 32'h0100_0060;
    if (addr == nrc_off_sector_bits()) return 32'h0000_8000;
    if (addr == nrc_off_acq_bits()) return 32'h0000_0100;
    if (addr == nrc_off_pre_timeout()) return 32'h0000_0020;
    if (addr == nrc_off_lock_words()) return 32'h0000_0020;
    if (addr == nrc_off_lock_thresh()) return 32'h00FF_FFFF;
    if (addr == nrc_off_eq_tap(3)) return 32'h0000_0020;
    if (addr == nrc_off_nco_step()) return reset_step(0);
    if (addr == nrc_off_vga_dc()) return 32'h0000_0080;
    if (addr == nrc_off_freq_tol()) return 32'd512;
    if (addr == nrc_off_eq_ctrl()) return 32'h0000_0403;
    for (int z = 0; z < Zones; z++) begin
      if (addr == nrc_off_zone_step(z)) return reset_step(z);
      if (addr == nrc_off_zone_cfg(z))
        return (32'(reset_refine(z)) << 28) | (32'(reset_delay(z)) << 24) |
               (32'(reset_win_count(z)) << 12) | 32'h0006_0080;
      if (addr == nrc_off_zone_acq(z)) return reset_acq_gains(z);
      if (addr == nrc_off_zone_trk(z)) return reset_trk_gains(z);
      if (addr == nrc_off_zone_tone(z)) return reset_tone(z);
    end
    return 32'h0;
  endfunction

  // Bits that read back as written. IRQ_STATUS and SV_CTRL.DROP are cleared
  // by a write of one and SV_CTRL.ACTIVE is read only, and none of their
  // events happen here.
  function logic [31:0] readback_mask(int unsigned addr, logic [31:0] mask);
    if (addr == nrc_off_irq_status()) return '0;
    if (addr == nrc_off_sv_ctrl()) return 32'(nrc_sv_ctrl_en_mask());
    return mask;
  endfunction

  function bit is_mapped(int unsigned addr);
    int unsigned        addrs   [$];
    logic        [31:0] masks   [$];
    bit                 writable[$];
    mapped_registers(addrs, masks, writable);
    foreach (addrs[i]) if (addrs[i] == (addr & 'hFFC)) return 1'b1;
    return 1'b0;
  endfunction

  task expect_error(bit write, int unsigned addr, logic [3:0] strb, string what);
    logic  [31:0] data;
    bit           err;
    string        access = write ? "write to" : "read of";
    env.apb.transfer(write, 12'(addr), $urandom, strb, data, err);
    if (!err)
      fail_test($sformatf("no PSLVERR on %s %s 0x%03x (strobe %x)", what, access, addr, strb));
  endtask

  virtual task body();
    int unsigned        addrs   [$];
    logic        [31:0] masks   [$];
    bit                 writable[$];
    logic        [31:0] written [$];
    int unsigned        unmapped[$];

    int unsigned        ctrl;
    int unsigned        pattern;
    logic        [31:0] data;
    logic        [ 7:0] code;
    bit                 err;

    ctrl    = nrc_off_ctrl();
    pattern = nrc_off_sync_pattern();
    mapped_registers(addrs, masks, writable);

    // reset values
    check_model_offsets();
    foreach (addrs[i]) env.reg_check(addrs[i], reset_value(addrs[i]), "reset value");
    check_all_registers("model reset value");
    env.reg_check(nrc_off_id(), 32'(nrc_id_value()), "ID against NRC_ID_VALUE");

    // read back, with every reserved bit written as one
    foreach (addrs[i]) begin
      logic [31:0] value = legal_value(addrs[i]);
      written.push_back(value & readback_mask(addrs[i], masks[i]));
      if (writable[i]) env.reg_write(addrs[i], value | ~masks[i]);
    end
    foreach (addrs[i]) if (writable[i]) env.reg_check(addrs[i], written[i], "read back");
    check_all_registers("model read back");

    // paddr[1:0] is ignored
    for (int offset = 1; offset < 4; offset++) begin
      env.reg_check(ctrl + offset, env.model.reg_read(ctrl), "CTRL at a byte address");
    end
    env.reg_write(pattern + 3, $urandom);
    env.reg_check(pattern, env.model.reg_read(pattern), "SYNC_PATTERN written at +3");

    // refused accesses: RO writes, every unmapped word at a random byte
    // address, and partial strobes on every writable register
    foreach (addrs[i]) if (!writable[i]) expect_error(1'b1, addrs[i], 4'hF, "RO");
    for (int unsigned word = 0; word < 1024; word++) begin
      int unsigned addr = 4 * word + $urandom_range(0, 3);
      if (!is_mapped(addr)) unmapped.push_back(addr);
    end
    if (unmapped.size() + addrs.size() != 1024)
      fail_test($sformatf("%0d unmapped words beside %0d registers", unmapped.size(), addrs.size()
                ));
    foreach (unmapped[i]) begin
      expect_error(1'b0, unmapped[i], 4'h0, "unmapped");
      expect_error(1'b1, unmapped[i], 4'hF, "unmapped");
    end
    foreach (addrs[i]) begin
      if (writable[i]) expect_error(1'b1, addrs[i], 4'($urandom_range(0, 14)), "partial");
    end
    for (int strb = 0; strb < 15; strb++) begin
      expect_error(1'b1, nrc_off_sync_pattern(), 4'(strb), "partial");
      expect_error(1'b1, nrc_off_eq_tap(strb % Taps), 4'(strb), "partial");
      expect_error(1'b1, nrc_off_zone_target(strb), 4'(strb), "partial");
    end
    check_all_registers("after refused accesses");
    $display("registers: %0d mapped, %0d unmapped words refused", addrs.size(), unmapped.size());

    // without the AGC and without a start, a new zone preset leaves the code
    zone = 9;
    write_zone_vga(zone, 151);
    env.reg_write(nrc_off_ctrl(), ctrl_word());
    env.wait_words(16);
    code = env.vif.vga_code;
    if (code != env.model.vga_code())
      fail_test($sformatf("vga_code_o is %0d, the model gives %0d", code, env.model.vga_code()));
    env.reg_check(nrc_off_vga_dc(), env.model.reg_read(nrc_off_vga_dc()), "VGA_DC");

    // APB reset alone keeps the configuration, and an access in the first
    // cycle after it completes normally
    #1731ps;
    env.vif.preset_n = 1'b0;
    env.wait_words(40);
    if (env.vif.vga_code != code) fail_test("vga_code_o changed under the APB reset");
    @(negedge env.vif.pclk);
    env.vif.preset_n = 1'b1;
    env.apb.transfer(1'b0, 12'(ctrl), '0, 4'h0, data, err, 1'b1);
    if (err) fail_test("first access after the APB reset returned PSLVERR");
    if (data !== env.model.reg_read(ctrl))
      fail_test($sformatf("CTRL after the APB reset: %08x", data));
    check_all_registers("after the APB reset");
  endtask

endclass

// =============================================================================
// Preset timing in every zone
// =============================================================================
class nrc_test_preset_zones extends nrc_test_base;

  virtual task body();
    load_case("eq_pr4_d20.txt");
    env.scoreboard.check_latency = 1'b1;
    gate_offset = 1.0 + real'($urandom % 6000) / 1000.0;

    for (int z = 0; z < Zones; z++) begin
      int  vga = 128 + ((z % 5) - 2) * 6;
      real scale = 1.0 / nrc_afe::gain(8'(vga));

      sector_bits = (z == 0) ? 32768 : 4096;
      env.wait_quiet();
      if (z == 0) program_datapath();
      else program_sync();
      write_zone_vga(z, vga);
      program_zone(z);

      // the start loads the preset, and A holds it after the sector
      void'(good_sector(0, scale));
      finish_plans();
      if (env.vif.vga_code != 8'(vga))
        fail_test($sformatf("zone %0d: vga_code_o %0d", z, env.vif.vga_code));
      env.reg_check(nrc_off_nco_step(), env.model.reg_read(nrc_off_nco_step()), "NCO_STEP");
      check_idle_status("after a good sector");
    end
    report_latency();
  endtask

endclass

// =============================================================================
// Near the top rate, eight bits in one word and seven in the next
// =============================================================================
class nrc_test_preset_top_rate_8_7 extends nrc_test_base;

  task check_counts(string what, int low, int high);
    foreach (env.bits_per_word[count]) begin
      $display("%s: %0d words with %0d bits", what, env.bits_per_word[count], count);
      if (count < low || count > high) fail_test($sformatf("%s: %0d bits in a word", what, count));
    end
    for (int count = low; count <= high; count++) begin
      if (!env.bits_per_word.exists(count))
        fail_test($sformatf("%s: no word of %0d bits", what, count));
    end
  endtask

  virtual task body();
    load_case("eq_pr4_d20.txt");
    env.scoreboard.check_latency = 1'b1;
    gate_offset = 1.0 + real'($urandom % 6000) / 1000.0;
    sector_bits = 8192;
    program_datapath();

    // 16/15 samples per bit, rounded down to 0x444444
    write_zone_step(15, 32'h0044_4444);
    program_zone(15);
    env.bits_per_word.delete();
    void'(good_sector());
    finish_plans();
    check_counts("step 0x444444", 7, 8);

    // exactly one sample per bit
    env.wait_quiet();
    sector_bits = 4096;
    program_sync();
    write_zone_step(14, 32'h0040_0000);
    program_zone(14);
    env.bits_per_word.delete();
    void'(good_sector());
    finish_plans();
    check_counts("step 0x400000", 8, 8);
    report_latency();
  endtask

endclass

// =============================================================================
// Light random backpressure, no overflow expected
// =============================================================================
class nrc_test_backpressure extends nrc_test_base;

  virtual task body();
    load_case("eq_epr4_d20.txt");
    postcoder = 1;
    dc_enable = 1'b1;
    env.source.channel.dc_offset = 1.5;
    gate_offset = 1.0 + real'($urandom % 6000) / 1000.0;
    program_datapath();
    env.axis.set_mode(ReadyRandom, 85);

    program_zone(0);
    void'(good_sector());
    void'(good_sector());
    finish_plans();

    program_zone(4);
    void'(good_sector());
    finish_plans();
    if (!env.axis.ready_dropped) fail_test("TREADY never went low");
  endtask

endclass

// =============================================================================
// Overflow of the skid buffer inside one packet
// =============================================================================
class nrc_test_overflow extends nrc_test_base;

  virtual task body();
    nrc_sector_plan plan;
    int             delivered;

    load_case("eq_pr4_d20.txt");
    gate_offset = 1.0 + real'($urandom % 6000) / 1000.0;
    program_datapath();
    program_zone(0);
    env.scoreboard.allow_overflow = 1'b1;

    // TREADY drops once the packet is flowing
    plan = good_sector();
    plan.expect_kind = ExpectOverflow;
    while (env.scoreboard.beats_compared < 10) env.wait_words(1);
    env.axis.set_mode(ReadyLow);
    env.wait_words(400);
    env.axis.set_mode(ReadyHigh);

    // the next sector arrives whole
    void'(good_sector());
    finish_plans(1'b0);
    delivered = env.scoreboard.packets[0].data.size();
    if (delivered == 0) fail_test("no data beat arrived before the overflow");
    $display("overflow: %0d of %0d data bits arrived before the end beat", delivered, sector_bits);
  endtask

endclass

// =============================================================================
// TREADY low across two packets and several short attempts
// =============================================================================
class nrc_test_tready_low_two_packets extends nrc_test_base;

  virtual task body();
    int short_attempts = 4;

    load_case("eq_pr4_d20.txt");
    gate_offset = 1.0 + real'($urandom % 6000) / 1000.0;
    sector_bits = 1024;
    program_datapath();
    program_zone(2);
    env.scoreboard.allow_overflow = 1'b1;
    env.axis.set_mode(ReadyLow);

    for (int i = 0; i < 2; i++) begin
      nrc_sector_plan plan = good_sector();
      plan.expect_kind = ExpectOverflow;
    end
    for (int i = 0; i < short_attempts; i++) begin
      nrc_sector_plan plan = new_plan(ExpectOverflow);
      schedule(plan);
    end
    env.wait_quiet(400);
    if (env.scoreboard.packets.size() != 0) fail_test("a packet ended while TREADY was low");

    env.axis.set_mode(ReadyHigh);
    void'(good_sector());
    finish_plans(1'b0);

    // everything after the first packet waited behind its end beat
    for (int i = 1; i < plans.size() - 1; i++) begin
      nrc_packet packet = env.scoreboard.packets[i];
      if (packet.beats != 1 || !packet.overflow)
        fail_test($sformatf("packet %0d is not a single overflow beat", i));
    end
  endtask

endclass

// =============================================================================
// Core reset in mid-sector with APB traffic
// =============================================================================
typedef struct {
  bit          write;
  int unsigned addr;
  logic [31:0] data;
  bit          err;
  time         begin_time;
  time         end_time;
} nrc_access_t;

class nrc_test_rst_mid_traffic extends nrc_test_base;

  bit          traffic_on;
  bit          traffic_done;
  bit          writes_allowed;

  nrc_access_t accesses       [$];

  // Reads until the core is in reset, then reads and writes
  task traffic();
    int unsigned reads    [4];
    int          turn = 0;
    reads = '{nrc_off_id(), nrc_off_ctrl(), nrc_off_sector_bits(), nrc_off_status()};
    while (traffic_on) begin
      nrc_access_t access;
      int unsigned target = (turn % 4 == 1) ? nrc_off_ctrl() : nrc_off_sector_bits();
      access.write = writes_allowed && (turn % 2 == 1);
      access.addr = access.write ? target : reads[turn%4];
      access.begin_time = $time;
      env.apb.transfer(access.write, 12'(access.addr), 32'h123, 4'hF, access.data, access.err);
      access.end_time = $time;
      accesses.push_back(access);
      turn++;
    end
    traffic_done = 1'b1;
  endtask

  // ===========================================================================
  // Short pulses in mid-sector
  // ===========================================================================
  time pclk_period;
  time clk_period;
  time clk_origin;

  task measure_clocks();
    time origin;
    @(posedge env.vif.pclk);
    origin = $time;
    @(posedge env.vif.pclk);
    pclk_period = $time - origin;
    @(posedge env.vif.clk);
    clk_origin = $time;
    @(posedge env.vif.clk);
    clk_period = $time - clk_origin;
  endtask

  // Distance from now to the nearest clk_i edge
  function time clk_edge_distance();
    time half = clk_period / 2;
    time phase = ($time - clk_origin) % half;
    return (phase < half - phase) ? phase : half - phase;
  endfunction

  // A rst_ni pulse of width clk_i cycles at phase eighths of a pclk_i cycle
  // after a pclk_i rise, while a sector is read. ID is then polled back to
  // back from the first pclk_i cycle. Every poll set up after the sixth
  // pclk_i rise following the core's exit from reset must succeed, and the
  // write in the cycle after the first good poll must land.
  task short_pulse(int width, int phase);
    string        what = $sformatf("%0d-cycle pulse at %0d/8", width, phase);
    time          left_reset;
    time          deadline;
    logic  [31:0] data;
    logic  [31:0] value = 32'($urandom) & 32'h3FF;
    bit           err;
    int           polls = 0;
    bit           watched = 1'b0;
    longint       first_beat;

    env.wait_quiet();
    program_datapath();
    program_zone(0);
    write_zone_vga(0, 129 + phase);
    // The code follows the new VGA field only from this sector's start on
    first_beat = env.scoreboard.beats_compared;
    void'(good_sector());
    while (env.scoreboard.beats_compared < first_beat + 20) env.wait_words(1);

    @(posedge env.vif.pclk);
    #(phase * pclk_period / 8);
    if (clk_edge_distance() < 50ps) #100ps;
    if (env.vif.vga_code != 8'(129 + phase))
      fail_test($sformatf("%s: vga_code_o is %0d before the pulse", what, env.vif.vga_code));
    env.core_reset_assert();
    fork
      begin
        watch_core_reset(what);
        watched = 1'b1;
      end
    join_none
    #(width * clk_period);
    plans.delete();
    packets_checked = 0;
    env.scoreboard.packets.delete();
    env.core_reset_release_now();
    left_reset = clk_origin + (($time - clk_origin) / clk_period + 2) * clk_period;
    deadline   = left_reset + 6 * pclk_period;

    @(negedge env.vif.pclk);
    forever begin
      time setup_edge = $time + pclk_period / 2;
      env.apb.transfer(1'b0, 12'(nrc_off_id()), '0, 4'h0, data, err, 1'b1);
      polls++;
      @(negedge env.vif.pclk);
      if (!err) break;
      if (data !== '0) fail_test($sformatf("%s: refused poll gave PRDATA 0x%08x", what, data));
      if (setup_edge > deadline)
        fail_test($sformatf("%s: poll %0d refused after the flag must have cleared", what, polls));
    end
    if (data !== 32'(nrc_id_value())) fail_test($sformatf("%s: ID reads 0x%08x", what, data));
    env.apb.transfer(1'b1, 12'(nrc_off_eq_tap(9)), value, 4'hF, data, err, 1'b1);
    if (err) fail_test($sformatf("%s: write in the cycle after the first good poll refused", what));
    env.model.reg_write(nrc_off_eq_tap(9), value);
    if (!watched) fail_test($sformatf("%s: the outputs were not watched to the end", what));
    zone_setup[0].vga = 128;
    check_all_registers(what);
    if (polls > most_polls) most_polls = polls;
  endtask

  int most_polls;

  virtual task body();
    time         fall_time;
    time         rise_time;
    time         settled_time;
    logic [31:0] data;
    bit          err;
    bit          cleared;
    int          polls;
    int          first_good;
    int          served = 0;
    int          refused = 0;
    int          refused_writes = 0;
    bit          watched;

    load_case("eq_pr4_d20.txt");
    gate_offset = 1.0 + real'($urandom % 6000) / 1000.0;
    sector_bits = 8192;
    program_datapath();
    program_zone(0);

    // a VGA code away from its reset value, loaded by the start, so that the
    // reset must move it
    write_zone_vga(0, 132);

    // traffic during the sector
    void'(good_sector());
    while (env.scoreboard.beats_compared < 40) env.wait_words(1);
    if (env.vif.vga_code != 8'd132)
      fail_test($sformatf("vga_code_o is %0d before the reset", env.vif.vga_code));
    traffic_on = 1'b1;
    fork
      traffic();
    join_none
    env.wait_words(200);

    // reset at an instant unrelated to either clock
    #1377ps;
    env.core_reset_assert();
    fall_time = $time;
    watched   = 1'b0;
    fork
      begin
        watch_core_reset("rst_ni in mid-traffic");
        watched = 1'b1;
      end
    join_none
    repeat (4) @(posedge env.vif.pclk);
    settled_time   = $time;
    writes_allowed = 1'b1;
    env.wait_words(120);
    traffic_on = 1'b0;
    while (!traffic_done) @(negedge env.vif.pclk);

    foreach (accesses[i]) begin
      nrc_access_t        access = accesses[i];

      string              where = $sformatf("0x%03x", access.addr);
      logic        [31:0] expected = env.model.reg_read(access.addr);
      if (access.begin_time < fall_time && access.end_time < fall_time) begin
        served++;
        if (access.err) fail_test({"PSLVERR before reset at ", where});
        if (access.addr != nrc_off_status() && access.data !== expected)
          fail_test({"wrong read before reset at ", where});
      end else if (access.begin_time >= settled_time) begin
        refused++;
        if (access.write) refused_writes++;
        if (!access.err) fail_test({"no PSLVERR during reset at ", where});
        if (!access.write && access.data !== '0)
          fail_test({"PRDATA not zero during reset at ", where});
      end
    end
    if (served == 0 || refused_writes == 0 || refused == refused_writes)
      fail_test($sformatf("%0d reads before, %0d refused", served, refused));
    $display("APB: %0d reads before reset, %0d accesses refused during it (%0d writes)", served,
             refused, refused_writes);

    // release, then poll from the first pclk cycle on
    plans.delete();
    packets_checked = 0;
    env.scoreboard.packets.delete();
    env.core_reset_release();
    rise_time = $time;
    cleared   = 1'b0;
    polls     = 0;
    @(negedge env.vif.pclk);
    while (polls < 40) begin
      env.apb.transfer(1'b0, 12'(nrc_off_ctrl()), '0, 4'h0, data, err, 1'b1);
      polls++;
      if (!err) begin
        if (data !== env.model.reg_read(nrc_off_ctrl())) fail_test("wrong CTRL after reset");
        if (!cleared) begin
          first_good = polls;
          if (($time - rise_time) > 24 * 7300ps) fail_test("first good access came too late");
        end
        cleared = 1'b1;
      end else begin
        if (cleared) fail_test("PSLVERR after an access had already succeeded");
        if (data !== '0) fail_test("refused access gave PRDATA other than zero");
      end
      if (cleared && polls >= first_good + 3) break;
      @(negedge env.vif.pclk);
    end
    if (!cleared) fail_test("no APB access succeeded after reset");
    $display("APB: poll %0d of %0d after the release was the first to succeed", first_good, polls);
    if (!watched) fail_test("the outputs were not watched until the core left reset");
    zone_setup[0].vga = 128;

    // refused writes left no trace, and a clean sector passes
    check_all_registers("after reset");
    env.wait_quiet();
    sector_bits = 4096;
    program_datapath();
    program_zone(0);
    void'(good_sector());
    finish_plans();

    measure_clocks();
    foreach (pulse_widths[w]) begin
      for (int phase = 0; phase < 8; phase += 2) short_pulse(pulse_widths[w], phase + w % 2);
    end
    $display("short pulses: first good poll at most the %0d-th", most_polls);
    env.wait_quiet();
    program_datapath();
    program_zone(0);
    void'(good_sector());
    finish_plans();
  endtask

  int pulse_widths[3] = '{1, 2, 8};

endclass

// =============================================================================
// APB reset alone in mid-traffic
// =============================================================================
class nrc_test_preset_mid_traffic extends nrc_test_base;

  localparam int Sectors = 4;
  localparam int SyncEdges = 2;

  typedef struct {
    bit          write;
    int unsigned addr;
    logic [31:0] value;
    logic [31:0] data;
    bit          err;
    bit          abandoned;
    bit          first_cycle;
    time         begin_time;
    time         end_time;
  } access_t;

  time               pclk_period;
  int unsigned       spare;
  logic        [7:0] vga_code;

  // traffic and the windows in which preset_ni acted
  bit                traffic_on;
  bit                traffic_paused;
  bit                traffic_busy;
  bit                own_busy;
  access_t           accesses       [$];
  time               falls          [$];
  time               settles        [$];

  function logic [31:0] fresh_step();
    return 32'h0040_0000 | (32'($urandom) & 32'h003F_FFFF);
  endfunction

  task run_access(bit write, int unsigned addr, bit first_cycle = 1'b0);
    access_t access;
    access.write       = write;
    access.addr        = addr;
    access.value       = write ? fresh_step() : '0;
    access.first_cycle = first_cycle;
    access.begin_time  = $time;
    env.apb.transfer(write, 12'(addr), access.value, 4'hF, access.data, access.err, first_cycle);
    access.end_time  = $time;
    access.abandoned = env.apb.last_abandoned;
    accesses.push_back(access);
  endtask

  // Reads of fixed registers and writes of fresh steps to an unused zone,
  // back to back
  task traffic();
    int unsigned reads    [4];
    int          turn = 0;
    reads = '{nrc_off_id(), nrc_off_ctrl(), nrc_off_sector_bits(), spare};
    while (traffic_on) begin
      if (traffic_paused) begin
        @(negedge env.vif.pclk);
        continue;
      end
      traffic_busy = 1'b1;
      if (turn % 3 == 2) run_access(1'b1, spare);
      else run_access(1'b0, reads[turn%4]);
      traffic_busy = 1'b0;
      turn++;
    end
  endtask

  task pause_traffic();
    traffic_paused = 1'b1;
    while (traffic_busy) @(negedge env.vif.pclk);
  endtask

  // While preset_ni is low the completer accepts nothing, and the word-clock
  // side keeps vga_code_o.
  task watch_apb_reset();
    while (!env.vif.preset_n) begin
      @(posedge env.vif.pclk or posedge env.vif.preset_n);
      #100ps;
      if (env.vif.preset_n) break;
      if (env.vif.pready !== 1'b0) fail_test("PREADY high while preset_ni is low");
      if (env.vif.vga_code !== vga_code)
        fail_test($sformatf("vga_code_o is %0d under the APB reset", env.vif.vga_code));
    end
  endtask

  // One preset_ni pulse, then an access in the first pclk_i cycle after it.
  // A pulse shorter than a pclk_i cycle is placed over the falling edge at
  // which the driver samples an access of its own, so that the driver
  // abandons it.
  task pulse(time width, bit short_pulse, bit write_after);
    time settle;
    if (short_pulse) begin
      pause_traffic();
      own_busy = 1'b1;
      fork
        begin
          run_access(1'b1, spare);
          own_busy = 1'b0;
        end
      join_none
      do @(posedge env.vif.pclk); while (!(env.vif.psel && env.vif.penable));
      #(pclk_period / 3);
    end else begin
      #($urandom_range(0, int'(pclk_period / 1ps)) * 1ps);
    end

    env.vif.preset_n = 1'b0;
    falls.push_back($time);
    fork
      watch_apb_reset();
    join_none
    #(width);
    pause_traffic();
    env.vif.preset_n = 1'b1;
    wait (!own_busy);

    // the logic leaves reset on the second pclk_i rise
    @(negedge env.vif.pclk);
    settle = $time + (2 * SyncEdges - 1) * pclk_period / 2;
    settles.push_back(settle);
    run_access(write_after, write_after ? spare : nrc_off_ctrl(), 1'b1);
    if (write_after) begin
      @(negedge env.vif.pclk);
      run_access(1'b0, spare, 1'b1);
    end
    traffic_paused = 1'b0;
  endtask

  // An access is clear of a pulse when it completed before the fall or
  // began after the logic left reset.
  function bit disturbed(access_t access);
    foreach (falls[i]) begin
      if (access.end_time - 100ps >= falls[i] && access.begin_time < settles[i]) return 1'b1;
    end
    return 1'b0;
  endfunction

  static function bit written(logic [31:0] candidates[$], logic [31:0] data);
    foreach (candidates[i]) if (candidates[i] === data) return 1'b1;
    return 1'b0;
  endfunction

  // Accesses in order. The spare register may hold any value that a
  // disturbed write left, but only whole values.
  task judge_accesses();
    logic [31:0] candidates    [$];
    logic [31:0] data;
    bit          err;
    int          clear = 0;
    int          unclear = 0;
    int          abandoned = 0;

    candidates.push_back(env.model.reg_read(spare));
    foreach (accesses[i]) begin
      access_t access = accesses[i];
      string   where = $sformatf("access %0d to 0x%03x", i, access.addr);
      bit      strict = access.first_cycle || !disturbed(access);

      if (access.abandoned) abandoned++;
      if (!strict) begin
        unclear++;
        if (access.write) candidates.push_back(access.value);
        continue;
      end
      clear++;
      if (access.err) fail_test({where, ": PSLVERR clear of the APB resets"});
      if (access.write) begin
        candidates = '{access.value};
      end else if (access.addr == spare) begin
        if (!written(candidates, access.data))
          fail_test($sformatf("%s: 0x%08x, not a value that was written", where, access.data));
        candidates = '{access.data};
      end else if (access.data !== env.model.reg_read(access.addr)) begin
        fail_test($sformatf(
                  "%s: 0x%08x, expected 0x%08x", where, access.data, env.model.reg_read(access.addr)
                  ));
      end
    end

    env.reg_read(spare, data);
    if (!written(candidates, data))
      fail_test($sformatf(
                "ZONE_STEP%0d reads 0x%08x, not a value that was written", zone_spare(), data));
    env.model.reg_write(spare, data);
    $display("APB: %0d accesses clear of the resets, %0d disturbed, %0d abandoned", clear, unclear,
             abandoned);
    if (abandoned == 0) fail_test("no access was abandoned by preset_ni");
  endtask

  function int zone_spare();
    return 13;
  endfunction

  virtual task body();
    time widths[$];

    load_case("eq_pr4_d20.txt");
    gate_offset = 1.0 + real'($urandom % 6000) / 1000.0;
    sector_bits = 4096;
    program_datapath();
    program_zone(0);
    spare = nrc_off_zone_step(zone_spare());

    @(posedge env.vif.pclk);
    pclk_period = $time;
    @(posedge env.vif.pclk);
    pclk_period = $time - pclk_period;

    vga_code = 8'd132;
    write_zone_vga(0, vga_code);

    // sectors, with reads and writes running throughout, the first start
    // loading the code
    repeat (Sectors) void'(good_sector());
    traffic_on = 1'b1;
    fork
      traffic();
    join_none
    while (env.scoreboard.beats_compared < 40) env.wait_words(1);
    if (env.vif.vga_code != vga_code)
      fail_test($sformatf("vga_code_o is %0d before the resets", env.vif.vga_code));

    // short, a few cycles, long, at random pclk_i phases
    widths = '{
        pclk_period * 2 / 5,
        2 * pclk_period + 1234ps,
        3 * pclk_period + 2345ps,
        6 * pclk_period + 777ps,
        40 * pclk_period + 3100ps
    };
    foreach (widths[i]) begin
      pulse(widths[i], i == 0, i % 2 == 1);
      env.wait_words(300);
      if (env.vif.vga_code != vga_code) fail_test("vga_code_o changed after an APB reset");
    end
    if (env.scoreboard.packets.size() >= Sectors)
      fail_test("the sectors ended before the last APB reset");

    // every sector exactly as the model and the medium say
    finish_plans(1'b0);
    traffic_on = 1'b0;
    pause_traffic();
    judge_accesses();
    check_packet_counters();
    check_all_registers("after the APB resets");
  endtask

endclass

// =============================================================================
// Sync window edges and tolerance
// =============================================================================
class nrc_test_sync_window extends nrc_test_base;

  // First mark start (relative to B) that the framer would accept, from the
  // written bits, or -1 for none
  function longint first_mark(nrc_sector_plan plan);
    nrc_sector_writer writer = plan.writer;

    for (longint offset = window_low; offset <= window_high; offset++) begin
      int distance = 0;
      for (int i = 0; i < sync_length; i++) begin
        longint j = offset + i + plan.first_bit - eq_case.delay;
        bit     d = writer.nrz[j];
        if (postcoder == 1) d ^= writer.nrz[j-1];
        if (postcoder == 2) d ^= writer.nrz[j-2];
        distance += d != sync_pattern[sync_length-1-i];
      end
      if (distance <= tolerance) return offset;
    end
    return -1;
  endfunction

  // Write a sector whose mark carries the given number of bit errors, with
  // fresh data until only the intended mark (or none) is acceptable.
  task run_case(string what, int errors, bit expect_found);
    nrc_sector_plan plan;
    longint         found;
    int             tries = 0;

    env.wait_quiet();
    program_sync();
    plan = new_plan(expect_found ? ExpectGood : ExpectSyncMiss);
    forever begin
      logic [31:0] written = sync_pattern;
      int          flipped                [$];
      while (flipped.size() < errors) begin
        int position = $urandom % sync_length;
        if (!(position inside {flipped})) flipped.push_back(position);
      end
      foreach (flipped[i]) written[flipped[i]] = ~written[flipped[i]];
      plan.writer              = new();
      plan.writer.sync_pattern = written;
      plan.writer.sync_length  = sync_length;
      plan.writer.pad_bits     = pad_bits;
      plan.writer.precoder     = postcoder;
      plan.writer.write_random(sector_bits);
      found = first_mark(plan);
      if (expect_found ? (found == plan.mark_offset) : (found < 0)) break;
      if (++tries > 50) fail_test($sformatf("%s: no sector with the intended mark", what));
    end

    schedule(plan);
    finish_plans();
    $display("%s: mark at B+%0d, window %0d to %0d", what, plan.mark_offset, window_low,
             window_high);
  endtask

  virtual task body();
    longint mark;

    load_case("eq_pr4_d20.txt");
    env.scoreboard.check_latency = 1'b1;
    gate_offset = 1.0 + real'($urandom % 6000) / 1000.0;
    sector_bits = 2048;
    program_datapath();
    program_zone(3);
    mark = new_plan(ExpectAny).mark_offset;

    window_low = mark;
    window_high = mark + 40;
    run_case("mark at the window start", 0, 1'b1);

    window_low  = 96;
    window_high = mark;
    run_case("mark at the window end", 0, 1'b1);

    window_high = mark - 1;
    run_case("mark one past the window", 0, 1'b0);

    window_high = mark + 40;
    tolerance   = 2;
    run_case("errors at the tolerance", 2, 1'b1);
    run_case("one error past the tolerance", 3, 1'b0);
  endtask

endclass

// =============================================================================
// Gate ends before the sector is complete
// =============================================================================
class nrc_test_read_gate_early extends nrc_test_base;

  function nrc_sector_plan cut_sector(nrc_expect_e expect_kind, longint end_offset,
                                      bit servo_end = 1'b0);
    nrc_sector_plan plan = new_plan(expect_kind);
    plan.writer = new_writer(sector_bits);
    schedule(plan, end_offset, servo_end);
    return plan;
  endfunction

  virtual task body();
    nrc_packet packets[$];
    longint    data;
    longint    mark;

    load_case("eq_pr4_d20.txt");
    env.scoreboard.check_latency = 1'b1;
    gate_offset = 1.0 + real'($urandom % 6000) / 1000.0;
    postcoder = 0;
    sector_bits = 2048;
    program_datapath();
    program_zone(0);

    data = new_plan(ExpectAny).data_offset;
    mark = new_plan(ExpectAny).mark_offset;

    void'(cut_sector(ExpectReadEarly, data + sector_bits / 2));
    finish_plans();
    void'(cut_sector(ExpectReadEarly, data + sector_bits + 6));
    finish_plans();
    void'(cut_sector(ExpectReadEarly, mark + 4));
    finish_plans();
    void'(cut_sector(ExpectServoEarly, data + sector_bits / 3, 1'b1));
    finish_plans();
    void'(good_sector());
    finish_plans();

    packets = env.scoreboard.packets;
    if (packets[0].data.size() >= sector_bits) fail_test("gate drop in the data cut no bit");
    if (packets[1].data.size() != sector_bits) fail_test("gate drop in the pad lost data");
    if (packets[2].beats != 1) fail_test("gate drop before the mark gave several beats");
    if (packets[3].data.size() >= sector_bits) fail_test("servo rise in the data cut no bit");
  endtask

endclass

// =============================================================================
// Selection
// =============================================================================
function automatic nrc_test_base create_test(string name);
  nrc_test_regs_basic             regs_basic;
  nrc_test_preset_zones           preset_zones;
  nrc_test_preset_top_rate_8_7    preset_top_rate;
  nrc_test_backpressure           backpressure;
  nrc_test_overflow               overflow;
  nrc_test_tready_low_two_packets tready_low;
  nrc_test_rst_mid_traffic        rst_mid_traffic;
  nrc_test_preset_mid_traffic     preset_mid_traffic;
  nrc_test_sync_window            sync_window;
  nrc_test_read_gate_early        read_gate_early;
  nrc_test_rst_apb_race           rst_apb_race;
  nrc_test_dc_loop                dc_loop;
  nrc_test_back_to_back           back_to_back;
  nrc_test_short_sectors          short_sectors;
  nrc_test_postcoder_modes        postcoder_modes;
  nrc_test_uc1_random             uc1_random;
  nrc_test_uc1_pr4                uc1_pr4;
  nrc_test_half_bit_phase         half_bit_phase;
  nrc_test_gate_drop_acquire      gate_drop_acquire;
  nrc_test_split_sector           split_sector;
  nrc_test_no_preamble            no_preamble;
  nrc_test_loss_of_lock           loss_of_lock;
  nrc_test_loop_saturation        loop_saturation;
  nrc_test_lock_sum_target        lock_sum_target;
  nrc_test_loop_response          loop_response;
  nrc_test_acq_stats              acq_stats;
  nrc_test_overflow_first_packet  overflow_first_packet;
  nrc_test_read_gate_sweep        read_gate_sweep;
  nrc_test_end_alignment_train    end_alignment_train;
  nrc_test_split_resume_twice     split_resume_twice;
  nrc_test_floor_preset           floor_preset;
  nrc_test_track_jitter           track_jitter;
  case (name)
    "regs_basic": begin
      regs_basic = new();
      return regs_basic;
    end
    "preset_zones": begin
      preset_zones = new();
      return preset_zones;
    end
    "preset_top_rate_8_7": begin
      preset_top_rate = new();
      return preset_top_rate;
    end
    "backpressure": begin
      backpressure = new();
      return backpressure;
    end
    "overflow": begin
      overflow = new();
      return overflow;
    end
    "tready_low_two_packets": begin
      tready_low = new();
      return tready_low;
    end
    "rst_mid_traffic": begin
      rst_mid_traffic = new();
      return rst_mid_traffic;
    end
    "preset_mid_traffic": begin
      preset_mid_traffic = new();
      return preset_mid_traffic;
    end
    "sync_window": begin
      sync_window = new();
      return sync_window;
    end
    "read_gate_early": begin
      read_gate_early = new();
      return read_gate_early;
    end
    "rst_apb_race": begin
      rst_apb_race = new();
      return rst_apb_race;
    end
    "dc_loop": begin
      dc_loop = new();
      return dc_loop;
    end
    "back_to_back": begin
      back_to_back = new();
      return back_to_back;
    end
    "short_sectors": begin
      short_sectors = new();
      return short_sectors;
    end
    "postcoder_modes": begin
      postcoder_modes = new();
      return postcoder_modes;
    end
    "uc1_random": begin
      uc1_random = new();
      return uc1_random;
    end
    "uc1_pr4": begin
      uc1_pr4 = new();
      return uc1_pr4;
    end
    "half_bit_phase": begin
      half_bit_phase = new();
      return half_bit_phase;
    end
    "gate_drop_acquire": begin
      gate_drop_acquire = new();
      return gate_drop_acquire;
    end
    "split_sector": begin
      split_sector = new();
      return split_sector;
    end
    "no_preamble": begin
      no_preamble = new();
      return no_preamble;
    end
    "loss_of_lock": begin
      loss_of_lock = new();
      return loss_of_lock;
    end
    "loop_saturation": begin
      loop_saturation = new();
      return loop_saturation;
    end
    "lock_sum_target": begin
      lock_sum_target = new();
      return lock_sum_target;
    end
    "loop_response": begin
      loop_response = new();
      return loop_response;
    end
    "acq_stats": begin
      acq_stats = new();
      return acq_stats;
    end
    "overflow_first_packet": begin
      overflow_first_packet = new();
      return overflow_first_packet;
    end
    "read_gate_sweep": begin
      read_gate_sweep = new();
      return read_gate_sweep;
    end
    "end_alignment_train": begin
      end_alignment_train = new();
      return end_alignment_train;
    end
    "split_resume_twice": begin
      split_resume_twice = new();
      return split_resume_twice;
    end
    "floor_preset": begin
      floor_preset = new();
      return floor_preset;
    end
    "track_jitter": begin
      track_jitter = new();
      return track_jitter;
    end
    default: return create_acq_test(name);
  endcase
endfunction

task automatic run_test(virtual nrc_tb_if vif);
  nrc_test_base test;
  longint unsigned limit;
  if (!$value$plusargs("test=%s", test_name)) fail_test("no +test given");
  nrc_tb_begin(test_name);
  if ($value$plusargs("max_cycles=%d", limit)) watchdog_cycles = limit;
  test = create_test(test_name);
  if (test == null) test = create_regs_test(test_name);
  if (test == null) test = create_order_test(test_name);
  if (test == null) test = create_limit_test(test_name);
  if (test == null) test = create_loop_test(test_name);
  if (test == null) test = create_pullin_test(test_name);
  if (test == null) test = create_guard_test(test_name);
  if (test == null) fail_test("unknown test");
  test.run(vif);
endtask
