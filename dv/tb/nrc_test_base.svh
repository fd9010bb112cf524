// =============================================================================
// nrc_test_base.svh : sector planning and checks shared by the tests
// =============================================================================

// Equalizer design read from dv/tests/cases
class nrc_eq_case;
  string path;
  int    target[4];
  int    unit;
  real   density;
  real   amplitude;
  real   snr;
  real   phase;
  int    delay;
  int    taps[10];

  function void load(string path);
    int    file;
    int    status;
    int    index;
    int    value;
    string line;
    string key;
    int    taps_found = 0;
    int    found = 0;

    this.path = path;
    file = $fopen(path, "r");
    if (file == 0) fail_test($sformatf("cannot open %s", path));
    forever begin
      status = $fgets(line, file);
      if (status == 0) break;
      if (line.len() == 0 || line[0] == "#") continue;
      void'($sscanf(line, "%s", key));
      case (key)
        "target": begin
          status = $sscanf(line, "target %d %d %d %d", target[0], target[1], target[2], target[3]);
          found += status == 4;
        end
        "unit":      found += $sscanf(line, "unit %d", unit);
        "density":   found += $sscanf(line, "density %f", density);
        "amplitude": found += $sscanf(line, "amplitude %f", amplitude);
        "snr":       found += $sscanf(line, "snr %f", snr);
        "phase":     found += $sscanf(line, "phase %f", phase);
        "delay":     found += $sscanf(line, "delay %d", delay);
        "tap": begin
          if ($sscanf(line, "tap %d %d", index, value) == 2 && index >= 0 && index < Taps) begin
            taps[index] = value;
            taps_found++;
          end
        end
        default:     ;
      endcase
    end
    $fclose(file);
    if (found != 7 || taps_found != Taps) fail_test($sformatf("%s is missing fields", path));
  endfunction
endclass

// One acquisition attempt and what it is expected to deliver. The writer is
// null for an attempt with no sector.
class nrc_sector_plan;
  nrc_sector_writer writer;
  nrc_expect_e      expect_kind;
  real              samples_per_bit;

  // preamble start in samples, words of the gate rise and of the end
  real              start_time;
  longint           gate_rise;
  longint           gate_end;

  // written bit sampled first by the start word, and the expected mark and
  // data bit 0 relative to B
  int               first_bit;
  longint           mark_offset;
  longint           data_offset;
endclass

class nrc_test_base;

  nrc_env                env;
  nrc_eq_case            eq_case;
  int unsigned           seed;
  string                 case_dir             = "dv/tests/cases";

  nrc_sector_plan        plans           [$];

  // settings of the current configuration, with the gate offset in bits
  // from the preamble start
  int                    zone;
  int                    postcoder            = 2;
  bit                    dc_enable            = 1'b0;
  real                   gate_offset          = 4.0;
  int unsigned           sector_bits          = 4096;
  int unsigned           sync_length          = 16;
  logic           [31:0] sync_pattern         = 32'h0000_4F1B;
  int unsigned           tolerance            = 0;
  int unsigned           window_low           = 96;
  int unsigned           window_high          = 256;
  int unsigned           pad_bits             = 64;
  int unsigned           lead_words           = 24;
  int unsigned           phase_preset;
  real                   samples_per_bit;

  // progress, and the first word after every placed sector
  int                    packets_checked;
  longint                bits_checked;
  longint                medium_free;

  virtual task body();
  endtask

  // ===========================================================================
  // Run
  // ===========================================================================
  task run(virtual nrc_tb_if vif);
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($value$plusargs("cases=%s", case_dir));
    nrc_random::seed(seed);
    env = new(vif);
    env.start();
    power_on_reset();
    body();
    $display("checked: %0d packets, %0d beats against the model, %0d data bits against the sectors",
             env.scoreboard.packets.size(), env.scoreboard.beats_compared, bits_checked);
    pass_test();
  endtask

  task power_on_reset();
    env.wait_words(6);
    @(negedge env.vif.pclk);
    env.vif.preset_n = 1'b1;
    env.core_reset_release();
    env.wait_apb_ready();
  endtask

  // ===========================================================================
  // Configuration
  // ===========================================================================
  function int unsigned zone_step(int z);
    logic [31:0] step = env.model.reg_read(nrc_off_zone_step(z)) & 32'h00FF_FFFF;
    if (step < StepMin) step = StepMin;
    if (step > StepMax) step = StepMax;
    return step;
  endfunction

  // PHASE_PRESET that puts the first sample of the start word on the bit
  // centre. Half a phase slot (1/64 sample) is added because the
  // interpolator phase is truncated to 1/32 sample.
  function int unsigned preset_for(real spb);
    real fraction = eq_case.phase - gate_offset + 1.0 / (64.0 * spb);
    fraction = fraction - $floor(fraction);
    return int'($floor(fraction * 65536.0 + 0.5)) & 16'hFFFF;
  endfunction

  function int first_bit_for(real spb, int unsigned preset);
    real position = real'(preset) / 65536.0 + gate_offset - eq_case.phase - 1.0 / (64.0 * spb);
    return int'($floor(position + 0.5));
  endfunction

  function logic [31:0] target_word();
    return (32'(eq_case.target[0] & 7) << nrc_target_f0_shift()) |
           (32'(eq_case.target[1] & 7) << nrc_target_f1_shift()) |
           (32'(eq_case.target[2] & 7) << nrc_target_f2_shift()) |
           (32'(eq_case.target[3] & 7) << nrc_target_f3_shift()) |
           (32'(eq_case.unit) << nrc_target_u_shift());
  endfunction

  function logic [31:0] ctrl_word();
    return (32'(zone) << nrc_ctrl_zone_shift()) | (32'd1 << nrc_ctrl_preset_mode_shift()) |
           (32'(dc_enable) << nrc_ctrl_dc_en_shift()) | (32'(postcoder) << nrc_ctrl_postcoder_shift());
  endfunction

  task load_case(string name);
    eq_case = new();
    eq_case.load({case_dir, "/", name});
    env.source.channel.pw50_per_bit = eq_case.density;
    env.source.channel.snr_db       = eq_case.snr;
    env.source.channel.noise_on     = 1'b1;
  endtask

  // Equalizer, target and sync settings
  task program_datapath();
    env.reg_write(nrc_off_target(), target_word());
    for (int i = 0; i < Taps; i++) env.reg_write(nrc_off_eq_tap(i), 32'(eq_case.taps[i]) & 32'h3FF);
    program_sync();
  endtask

  task program_sync();
    logic [31:0] control;
    logic [31:0] window;
    control = (32'(sync_length) << nrc_sync_ctrl_length_shift()) |
        (32'(tolerance) << nrc_sync_ctrl_tolerance_shift());
    window = (32'(window_low) << nrc_sync_win_lo_shift()) |
        (32'(window_high) << nrc_sync_win_hi_shift());
    env.reg_write(nrc_off_sync_pattern(), sync_pattern);
    env.reg_write(nrc_off_sync_ctrl(), control);
    env.reg_write(nrc_off_sync_win(), window);
    env.reg_write(nrc_off_sector_bits(), sector_bits);
  endtask

  // Zone selection, rate and phase
  task program_zone(int z);
    zone            = z;
    samples_per_bit = real'(zone_step(z)) / real'(1 << StepFrac);
    phase_preset    = preset_for(samples_per_bit);
    env.reg_write(nrc_off_ctrl(), ctrl_word());
    env.reg_write(nrc_off_phase_preset(), phase_preset);
    env.scoreboard.zone = z;
  endtask

  // ===========================================================================
  // Sectors
  // ===========================================================================
  function nrc_sector_plan new_plan(nrc_expect_e expect_kind);
    nrc_sector_plan plan = new();
    plan.expect_kind     = expect_kind;
    plan.samples_per_bit = samples_per_bit;
    plan.first_bit       = first_bit_for(samples_per_bit, phase_preset);
    plan.mark_offset     = longint'(128) - plan.first_bit + eq_case.delay;
    plan.data_offset     = plan.mark_offset + sync_length;
    return plan;
  endfunction

  function nrc_sector_writer new_writer(int unsigned bits);
    nrc_sector_writer writer = new();
    writer.sync_pattern = sync_pattern;
    writer.sync_length  = sync_length;
    writer.pad_bits     = pad_bits;
    writer.precoder     = postcoder;
    writer.write_random(bits);
    return writer;
  endfunction

  // Sampling instant of bit B + offset for a sector starting at word rise
  function real bit_instant(nrc_sector_plan plan, longint offset);
    real phase = real'(phase_preset) / 65536.0 * plan.samples_per_bit;
    return 8.0 * plan.gate_rise + phase + offset * plan.samples_per_bit;
  endfunction

  // Queue a sector. end_offset is the bit (relative to B) whose word ends the
  // attempt, or negative for a gate held until the pad has been read.
  function void schedule(nrc_sector_plan plan, longint end_offset = -1, bit servo_end = 1'b0,
                         real amplitude_scale = 1.0);
    longint first = env.source.tail_word();
    real    finish;

    // a sector cut short still has its later transitions on the medium
    if (first < medium_free) begin
      env.source.add(medium_free - first, 1'b0);
      first = medium_free;
    end

    plan.gate_rise                     = first + lead_words;
    plan.start_time                    = 8.0 * plan.gate_rise - gate_offset * plan.samples_per_bit;

    env.source.channel.samples_per_bit = plan.samples_per_bit;
    env.source.channel.amplitude       = eq_case.amplitude * amplitude_scale;
    if (plan.writer != null) begin
      env.source.channel.place(plan.writer.nrz, plan.start_time);
      finish = plan.start_time + (plan.writer.nrz.size() + 2) * plan.samples_per_bit;
    end else begin
      finish = plan.start_time + 64.0 * plan.samples_per_bit;
    end

    if (end_offset >= 0) plan.gate_end = longint'($floor(bit_instant(plan, end_offset) / 8.0));
    else plan.gate_end = longint'($ceil(finish / 8.0)) + 1;
    medium_free = longint'($ceil((finish + 12.0 * env.source.channel.pw50()) / 8.0)) + 2;

    env.source.add(lead_words, 1'b1);
    if (servo_end) begin
      env.source.add(plan.gate_end - plan.gate_rise, 1'b1, 1'b1, 1'b0);
      env.source.add(8, 1'b1, 1'b1, 1'b1);
    end else begin
      env.source.add(plan.gate_end - plan.gate_rise, 1'b1, 1'b1);
    end
    env.source.add(16, 1'b1);
    plans.push_back(plan);
  endfunction

  // A full sector of random data that is expected to arrive whole
  function nrc_sector_plan good_sector(int unsigned bits = 0, real amplitude_scale = 1.0);
    nrc_sector_plan plan = new_plan(ExpectGood);
    plan.writer = new_writer(bits == 0 ? sector_bits : bits);
    schedule(plan, -1, 1'b0, amplitude_scale);
    return plan;
  endfunction

  // Queue sectors whose read gates are apart by one low word. A gate falls
  // once the written bits of its sector have gone past, so that the next
  // preamble starts on fresh medium, and never before 16 pad bits are read.
  function void schedule_train(nrc_sector_plan train[$]);
    longint first = env.source.tail_word();
    longint rise;
    real    written_end;

    if (first < medium_free) begin
      env.source.add(medium_free - first, 1'b0);
      first = medium_free;
    end
    rise = first + lead_words;
    env.source.add(lead_words, 1'b1);

    foreach (train[i]) begin
      nrc_sector_plan plan = train[i];
      real            spb = plan.samples_per_bit;
      real            pad_read;
      longint         pad_end;

      plan.gate_rise                     = rise;
      plan.start_time                    = 8.0 * rise - gate_offset * spb;
      env.source.channel.samples_per_bit = spb;
      env.source.channel.amplitude       = eq_case.amplitude;
      env.source.channel.place(plan.writer.nrz, plan.start_time);
      written_end = plan.start_time + plan.writer.nrz.size() * spb;

      plan.gate_end = longint'($ceil((written_end + gate_offset * spb) / 8.0)) - 1;
      pad_read = bit_instant(plan, plan.data_offset + plan.writer.data.size() + 15);
      pad_end = longint'($floor(pad_read / 8.0)) + 1;
      if (plan.gate_end < pad_end) plan.gate_end = pad_end;

      env.source.add(plan.gate_end - plan.gate_rise, 1'b1, 1'b1);
      if (i < train.size() - 1) env.source.add(1, 1'b1);
      rise = plan.gate_end + 1;
      plans.push_back(plan);
    end

    env.source.add(16, 1'b1);
    medium_free = longint'($ceil((written_end + 12.0 * env.source.channel.pw50()) / 8.0)) + 2;
  endfunction

  // ===========================================================================
  // Checks
  // ===========================================================================
  static function string cause_name(int cause);
    case (cause)
      0:       return "NONE";
      1:       return "NO_PREAMBLE";
      2:       return "SYNC_MISS";
      3:       return "READ_EARLY";
      4:       return "SERVO_EARLY";
      5:       return "LOSS_OF_LOCK";
      6:       return "OVERFLOW";
      default: return "reserved";
    endcase
  endfunction

  function void check_prefix(int index, nrc_packet packet, nrc_sector_plan plan);
    if (plan.writer == null) begin
      if (packet.data.size() != 0) fail_test($sformatf("packet %0d: data from no sector", index));
      return;
    end
    if (packet.data.size() > plan.writer.data.size())
      fail_test($sformatf("packet %0d: more bits than written", index));
    foreach (packet.data[k]) begin
      if (packet.data[k] != plan.writer.data[k])
        fail_test($sformatf("packet %0d: data bit %0d differs from the written one", index, k));
    end
    bits_checked += packet.data.size();
  endfunction

  function void expect_cause(int index, nrc_packet packet, int cause);
    string got = packet.bad ? cause_name(packet.cause) : "good";
    if (!packet.bad || packet.cause != cause)
      fail_test($sformatf("packet %0d ended %s, expected %s", index, got, cause_name(cause)));
  endfunction

  // Delivered packets against the written data, from the first unchecked one
  function void check_plans();
    nrc_packet packets[$] = env.scoreboard.packets;
    if (packets.size() != plans.size())
      fail_test($sformatf("%0d packets for %0d attempts", packets.size(), plans.size()));

    for (int i = packets_checked; i < plans.size(); i++) begin
      nrc_packet      packet = packets[i];
      nrc_sector_plan plan = plans[i];
      case (plan.expect_kind)
        ExpectGood: begin
          if (packet.bad)
            fail_test($sformatf("packet %0d is bad with cause %s", i, cause_name(packet.cause)));
          if (packet.data.size() != plan.writer.data.size())
            fail_test($sformatf("packet %0d: %0d data bits", i, packet.data.size()));
        end
        ExpectReadEarly: expect_cause(i, packet, 3);
        ExpectServoEarly: expect_cause(i, packet, 4);
        ExpectSyncMiss: begin
          expect_cause(i, packet, 2);
          if (packet.beats != 1) fail_test($sformatf("packet %0d: SYNC_MISS in several beats", i));
        end
        ExpectOverflow: begin
          if (!packet.overflow) fail_test($sformatf("packet %0d was not ended by an overflow", i));
        end
        default: ;
      endcase
      check_prefix(i, packet, plan);
    end
    packets_checked = plans.size();
  endfunction

  // Wait for every planned attempt, then check packets and counters.
  task finish_plans(bit check_counters = 1'b1);
    env.wait_packets(plans.size());
    check_plans();
    if (check_counters) check_packet_counters();
  endtask

  task check_packet_counters();
    int unsigned total = 0;
    int unsigned bad = 0;
    foreach (env.scoreboard.packets[i]) begin
      total++;
      if (env.scoreboard.packets[i].bad) bad++;
    end
    env.reg_check(nrc_off_packets(), total, "PACKETS");
    env.reg_check(nrc_off_bad_packets(), bad, "BAD_PACKETS");
  endtask

  function void report_latency();
    foreach (env.scoreboard.latency_max[z])
    $display("latency: zone %0d, worst bit %0d words", z, env.scoreboard.latency_max[z]);
  endfunction

  // ===========================================================================
  // Register map from the specification
  // ===========================================================================
  function void mapped_registers(output int unsigned addrs[$], output logic [31:0] masks[$],
                                 output bit writable[$]);
    addrs = {};
    masks = {};
    writable = {};
    add_register(addrs, masks, writable, nrc_off_id(), 32'hFFFF_FFFF, 1'b0);
    add_register(addrs, masks, writable, nrc_off_ctrl(), 32'h0000_07FF, 1'b1);
    add_register(addrs, masks, writable, nrc_off_phase_preset(), 32'h0000_FFFF, 1'b1);
    add_register(addrs, masks, writable, nrc_off_dc_ctrl(), 32'h0000_000F, 1'b1);
    add_register(addrs, masks, writable, nrc_off_target(), 32'h001F_7777, 1'b1);
    add_register(addrs, masks, writable, nrc_off_sync_pattern(), 32'hFFFF_FFFF, 1'b1);
    add_register(addrs, masks, writable, nrc_off_sync_ctrl(), 32'h0000_3F3F, 1'b1);
    add_register(addrs, masks, writable, nrc_off_sync_win(), 32'hFFFF_FFFF, 1'b1);
    add_register(addrs, masks, writable, nrc_off_sector_bits(), 32'h000F_FFFF, 1'b1);
    add_register(addrs, masks, writable, nrc_off_split_bits(), 32'h000F_FFFF, 1'b1);
    for (int i = 0; i < Taps; i++) begin
      add_register(addrs, masks, writable, nrc_off_eq_tap(i), 32'h0000_03FF, 1'b1);
    end
    add_register(addrs, masks, writable, nrc_off_status(), 32'h0000_0007, 1'b0);
    add_register(addrs, masks, writable, nrc_off_nco_step(), 32'h00FF_FFFF, 1'b0);
    add_register(addrs, masks, writable, nrc_off_vga_dc(), 32'hFFFF_00FF, 1'b0);
    add_register(addrs, masks, writable, nrc_off_packets(), 32'hFFFF_FFFF, 1'b0);
    add_register(addrs, masks, writable, nrc_off_bad_packets(), 32'hFFFF_FFFF, 1'b0);
    for (int z = 0; z < Zones; z++) begin
      add_register(addrs, masks, writable, nrc_off_zone_step(z), 32'h00FF_FFFF, 1'b1);
      add_register(addrs, masks, writable, nrc_off_zone_vga(z), 32'h0000_00FF, 1'b1);
    end
  endfunction

  static function void add_register(ref int unsigned addrs[$], ref logic [31:0] masks[$],
                                    ref bit writable[$], input int unsigned addr,
                                    input logic [31:0] mask, input bit is_writable);
    addrs.push_back(addr);
    masks.push_back(mask);
    writable.push_back(is_writable);
  endfunction

  // Every mapped register against the model
  task check_all_registers(string what);
    int unsigned        addrs   [$];
    logic        [31:0] masks   [$];
    bit                 writable[$];
    mapped_registers(addrs, masks, writable);
    foreach (addrs[i]) env.reg_check(addrs[i], env.model.reg_read(addrs[i]), what);
  endtask

endclass
