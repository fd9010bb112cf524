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
// null for an attempt with no sector. A split sector has a second writer for
// the part after the wedge.
class nrc_sector_plan;
  nrc_sector_writer writer;
  nrc_sector_writer resync;
  nrc_expect_e      expect_kind;
  int               zone;
  real              samples_per_bit;
  real              frequency_offset;

  // data bits expected in the packet, and how many of them must equal the
  // written ones (negative for all)
  bit               data             [$];
  int               checked_bits          = -1;

  // preamble start in samples, words of the gate rise and of the end, gate
  // rise in bits after the preamble start
  real              start_time;
  real              gate_offset;
  longint           gate_rise;
  longint           gate_end;

  // start word when the start is held past the gate rise (-1 for none)
  longint           start_word            = -1;

  // wedge of a split sector, and the resync preamble start in samples
  longint           servo_rise            = -1;
  longint           servo_fall            = -1;
  real              resync_offset;
  real              resync_time;

  // written bit from which the medium is shifted by step_shift bits
  int               step_bit              = -1;
  real              step_shift;

  // written bit from which the noise rises to noise_snr
  int               noise_bit             = -1;
  real              noise_snr;

  // words the gate stays high past the pad, for a loop that may have drifted
  longint           hold_words            = 0;

  // written bit sampled first by the start word, and the expected mark and
  // data bit 0 relative to B, in preset mode
  int               first_bit;
  longint           mark_offset;
  longint           data_offset;
endclass

// Zone entry as programmed, with gains as mantissa and exponent
typedef struct {
  int unsigned step;
  int unsigned vga;
  bit          win32;
  int unsigned win_count;
  int unsigned res_count;
  int unsigned delay;
  int unsigned refine;
  int unsigned tone_inc;
  int unsigned acq_kp;
  int unsigned acq_ep;
  int unsigned acq_ki;
  int unsigned acq_ei;
  int unsigned trk_kp;
  int unsigned trk_ep;
  int unsigned trk_ki;
  int unsigned trk_ei;
  int unsigned pre_thresh;
  int unsigned tone_target;
} nrc_zone_setup_t;

class nrc_test_base;

  // ===========================================================================
  // Acquisition settings per zone
  // ===========================================================================
  // Each row is {WIN32, WIN_COUNT, RES_COUNT, DELAY, acquisition KP, EP, KI,
  // EI, tracking KP, EP, KI, EI}. The delay puts the load near preamble bit
  // 100 with the gate 8 bits into the preamble, and adds to a latency of 50
  // to 58 words without it, which stays within 64. The gains were the best of
  // a grid run on the reference model at 26 dB with offsets of 0 and +-0.4 %,
  // and KI is at its cap (255 with EI at 0) in every zone. REFINE comes from
  // refine_table, which holds the reset values unless a test changes it.
  // verilog_format: off
  int unsigned zone_table[Zones][12] = '{
    '{0, 6, 6,  1,   255, 0, 255, 0,   255, 0, 255, 0},
    '{0, 6, 6,  2,   255, 0, 255, 0,   255, 0, 255, 0},
    '{0, 6, 6,  4,   255, 0, 255, 0,   255, 0, 255, 0},
    '{0, 6, 6,  5,   255, 0, 255, 0,   255, 0, 255, 0},
    '{0, 6, 6,  6,   200, 0, 255, 0,   200, 0, 255, 0},
    '{0, 6, 6,  7,   200, 0, 255, 0,   200, 0, 255, 0},
    '{0, 6, 6,  7,   200, 0, 255, 0,   200, 0, 255, 0},
    '{0, 6, 6,  8,   200, 0, 255, 0,   200, 0, 255, 0},
    '{0, 6, 6,  9,   200, 0, 255, 0,   200, 0, 255, 0},
    '{0, 6, 6,  9,   200, 0, 255, 0,   200, 0, 255, 0},
    '{0, 6, 6, 10,   200, 0, 255, 0,   200, 0, 255, 0},
    '{0, 6, 6, 10,   200, 0, 255, 0,   200, 0, 255, 0},
    '{0, 6, 6, 11,   160, 0, 255, 0,    80, 0, 255, 0},
    '{0, 6, 6, 11,   160, 0, 255, 0,    80, 0, 255, 0},
    '{0, 6, 6, 12,   160, 0, 255, 0,    80, 0, 255, 0},
    '{0, 6, 6, 12,   160, 0, 255, 0,    80, 0, 255, 0}
  };
  // verilog_format: on

  int unsigned           refine_table    [Zones];

  nrc_env                env;
  nrc_eq_case            eq_case;
  int unsigned           seed;
  string                 case_dir             = "dv/tests/cases";

  nrc_sector_plan        plans           [$];
  nrc_zone_setup_t       zone_setup      [Zones];

  // settings of the current configuration, with the gate offset in bits
  // from the preamble start
  int                    zone;
  int                    postcoder            = 2;
  bit                    dc_enable            = 1'b0;
  bit                    preset_mode          = 1'b1;
  bit                    preset_on_read       = 1'b0;
  real                   gate_offset          = 4.0;
  int unsigned           sector_bits          = 4096;
  int unsigned           split_bits           = 0;
  int unsigned           sync_length          = 16;
  logic           [31:0] sync_pattern         = 32'h0000_4F1B;
  int unsigned           tolerance            = 0;
  int unsigned           window_low           = 96;
  int unsigned           window_high          = 256;
  int unsigned           pad_bits             = 64;
  int unsigned           lead_words           = 24;
  int unsigned           phase_preset;
  real                   samples_per_bit;

  // acquisition settings, with the loss-of-lock threshold given as a mean
  // slicer error per bit
  int unsigned           acq_bits             = 256;
  int unsigned           pre_timeout          = 32;
  int unsigned           lock_words           = 32;
  real                   lock_error_per_bit   = 10.0;
  int unsigned           phase_adjust         = 0;
  real                   threshold_fraction   = 0.8;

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
    int unsigned model_off;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($value$plusargs("cases=%s", case_dir));
    nrc_random::seed(seed);
    env = new(vif);
    if ($value$plusargs("model_off=%d", model_off)) env.scoreboard.model_off = model_off != 0;
    reset_zone_setup();
    env.start();
    power_on_reset();
    body();
    $display("checked: %0d packets, %0d beats against the model, %0d data bits against the sectors",
             env.scoreboard.packets.size(), env.scoreboard.beats_compared, bits_checked);
    if (env.scoreboard.model_off)
      fail_test("beats were not compared with the model (+model_off=1)");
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
  // Zone entries
  // ===========================================================================
  static function int unsigned reset_step(int z);
    return int'($floor(real'(1 << 27) / real'(16 + z) + 0.5));
  endfunction

  // per-zone reset table of the specification
  static function int unsigned reset_delay(int z);
    int unsigned delays[Zones] = '{5, 2, 4, 5, 6, 7, 7, 8, 9, 9, 10, 10, 11, 11, 12, 12};
    return delays[z];
  endfunction

  static function int unsigned reset_refine(int z);
    int unsigned windows[Zones] = '{4, 4, 4, 4, 3, 3, 3, 2, 2, 2, 2, 2, 2, 1, 1, 1};
    return windows[z];
  endfunction

  static function int unsigned reset_win_count(int z);
    int unsigned counts[Zones] = '{10, 8, 8, 8, 8, 7, 7, 7, 7, 7, 6, 6, 6, 6, 6, 6};
    return counts[z];
  endfunction

  static function logic [31:0] reset_acq_gains(int z);
    logic [31:0] gains[Zones] = '{
        32'h1D8C1FAA,
        32'h1DC61F93,
        32'h1DC91F84,
        32'h1DC000E0,
        32'h1DBA00BF,
        32'h1EF600BC,
        32'h1EEA009E,
        32'h1ED2008E,
        32'h1ED201FD,
        32'h1E9801F6,
        32'h1EA701C8,
        32'h1E9701B3,
        32'h1FF501AF,
        32'h1FF30191,
        32'h1FCF0195,
        32'h1FE602F4
    };
    return gains[z];
  endfunction

  static function logic [31:0] reset_trk_gains(int z);
    logic [31:0] gains[Zones] = '{
        32'h008C00E3,
        32'h00C600C4,
        32'h00C900B0,
        32'h00C00095,
        32'h00BA01FF,
        32'h1F920096,
        32'h1F8A01FC,
        32'h00FA01E3,
        32'h00FB01CA,
        32'h1F8201C5,
        32'h00C701A0,
        32'h00B2018F,
        32'h00D1018C,
        32'h009002E8,
        32'h00B202EF,
        32'h008902C3
    };
    return gains[z];
  endfunction

  static function int unsigned reset_tone(int z);
    return int'($floor(real'(1 << 22) * real'(16 + z) / 32.0 + 0.5));
  endfunction

  // Register reset values, with the loop entries left at zero
  function void reset_zone_setup();
    foreach (zone_setup[z]) begin
      nrc_zone_setup_t setup;
      setup.step        = reset_step(z);
      setup.vga         = 128;
      setup.win32       = 1'b0;
      setup.win_count   = 6;
      setup.res_count   = 6;
      setup.delay       = reset_delay(z);
      setup.refine      = reset_refine(z);
      setup.tone_inc    = reset_tone(z);
      setup.acq_kp      = 0;
      setup.acq_ep      = 0;
      setup.acq_ki      = 0;
      setup.acq_ei      = 0;
      setup.trk_kp      = 0;
      setup.trk_ep      = 0;
      setup.trk_ki      = 0;
      setup.trk_ei      = 0;
      setup.pre_thresh  = 0;
      setup.tone_target = 0;
      zone_setup[z]     = setup;
      refine_table[z]   = setup.refine;
    end
  endfunction

  // Window magnitude of the 2T preamble at VGA code 128. The fundamental of
  // the Lorentzian read signal has amplitude A*(pi*D/2)*exp(-pi*D/4) for
  // PW50/T = D. The correlator sums N samples of 4x that against a tone of
  // amplitude 127, the image removal scales the sum by 127*N/4096, and the
  // CORDIC gain is 1.647.
  function real preamble_magnitude(int window);
    real pi = 3.14159265358979;
    real density = eq_case.density;
    real tone = eq_case.amplitude * (pi * density / 2.0) * $exp(-pi * density / 4.0);
    real sum = real'(window) * 127.0 * 4.0 * tone / 2.0;
    return 1.647 * sum * 127.0 * real'(window) / 4096.0;
  endfunction

  // Acquisition entries of every zone from the table, with thresholds from
  // the expected preamble magnitude. The threshold keeps a window that is
  // partly before the preamble out of the fit.
  function void loop_zone_setup();
    string path;
    if ($value$plusargs("zone_gains=%s", path)) read_zone_gains(path);
    foreach (zone_setup[z]) begin
      int window;
      zone_setup[z].win32       = zone_table[z][0] != 0;
      zone_setup[z].win_count   = zone_table[z][1];
      zone_setup[z].res_count   = zone_table[z][2];
      zone_setup[z].delay       = zone_table[z][3];
      zone_setup[z].refine      = refine_table[z];
      zone_setup[z].acq_kp      = zone_table[z][4];
      zone_setup[z].acq_ep      = zone_table[z][5];
      zone_setup[z].acq_ki      = zone_table[z][6];
      zone_setup[z].acq_ei      = zone_table[z][7];
      zone_setup[z].trk_kp      = zone_table[z][8];
      zone_setup[z].trk_ep      = zone_table[z][9];
      zone_setup[z].trk_ki      = zone_table[z][10];
      zone_setup[z].trk_ei      = zone_table[z][11];
      window                    = zone_setup[z].win32 ? 32 : 16;
      zone_setup[z].tone_target = int'(preamble_magnitude(window));
      zone_setup[z].pre_thresh  = int'(threshold_fraction * preamble_magnitude(window));
    end
  endfunction

  // Gains from a file of lines "zone KP EP KI EI KP EP KI EI", acquisition
  // then tracking, in place of the gain columns of the table (4 to 11). KP
  // and KI fill 8-bit fields and EP and EI 5-bit ones.
  function void read_zone_gains(string path);
    int    file = $fopen(path, "r");
    int    rows = 0;
    string line;
    if (file == 0) fail_test($sformatf("cannot open %s", path));
    forever begin
      int          z;
      int unsigned gains[8];
      if ($fgets(line, file) == 0) break;
      if (line.len() == 0 || line[0] == "#") continue;
      if ($sscanf(
              line,
              "%d %d %d %d %d %d %d %d %d",
              z,
              gains[0],
              gains[1],
              gains[2],
              gains[3],
              gains[4],
              gains[5],
              gains[6],
              gains[7]
          ) != 9 || z < 0 || z >= Zones)
        continue;
      if (gains[0] > 255 || gains[1] > 31 || gains[2] > 255 || gains[3] > 31 ||
          gains[4] > 255 || gains[5] > 31 || gains[6] > 255 || gains[7] > 31)
        fail_test($sformatf("%s: zone %0d gain beyond its field", path, z));
      for (int i = 0; i < 8; i++) zone_table[z][4+i] = gains[i];
      rows++;
    end
    $fclose(file);
    if (rows != Zones) fail_test($sformatf("%s: %0d zone rows", path, rows));
  endfunction

  function logic [31:0] zone_cfg_word(int z);
    return (32'(zone_setup[z].vga) << nrc_zone_cfg_vga_shift()) |
           (32'(zone_setup[z].win32) << nrc_zone_cfg_win32_shift()) |
           (32'(zone_setup[z].win_count) << nrc_zone_cfg_win_count_shift()) |
           (32'(zone_setup[z].res_count) << nrc_zone_cfg_res_count_shift()) |
           (32'(zone_setup[z].delay) << nrc_zone_cfg_delay_shift()) |
           (32'(zone_setup[z].refine) << nrc_zone_cfg_refine_shift());
  endfunction

  function logic [31:0] acq_gain_word(int z);
    return (32'(zone_setup[z].acq_kp) << nrc_zone_acq_kp_shift()) |
           (32'(zone_setup[z].acq_ep) << nrc_zone_acq_ep_shift()) |
           (32'(zone_setup[z].acq_ki) << nrc_zone_acq_ki_shift()) |
           (32'(zone_setup[z].acq_ei) << nrc_zone_acq_ei_shift());
  endfunction

  function logic [31:0] trk_gain_word(int z);
    return (32'(zone_setup[z].trk_kp) << nrc_zone_trk_kp_shift()) |
           (32'(zone_setup[z].trk_ep) << nrc_zone_trk_ep_shift()) |
           (32'(zone_setup[z].trk_ki) << nrc_zone_trk_ki_shift()) |
           (32'(zone_setup[z].trk_ei) << nrc_zone_trk_ei_shift());
  endfunction

  task write_zone_step(int z, int unsigned step);
    zone_setup[z].step = step;
    env.reg_write(nrc_off_zone_step(z), step);
  endtask

  task write_zone_vga(int z, int unsigned vga);
    zone_setup[z].vga = vga;
    env.reg_write(nrc_off_zone_cfg(z), zone_cfg_word(z));
  endtask

  // Every register of one zone entry
  task write_zone_entry(int z);
    env.reg_write(nrc_off_zone_step(z), zone_setup[z].step);
    env.reg_write(nrc_off_zone_cfg(z), zone_cfg_word(z));
    env.reg_write(nrc_off_zone_tone(z), zone_setup[z].tone_inc);
    env.reg_write(nrc_off_zone_acq(z), acq_gain_word(z));
    env.reg_write(nrc_off_zone_trk(z), trk_gain_word(z));
    env.reg_write(nrc_off_zone_thresh(z), zone_setup[z].pre_thresh);
    env.reg_write(nrc_off_zone_target(z), zone_setup[z].tone_target);
  endtask

  // ===========================================================================
  // Configuration
  // ===========================================================================
  function int unsigned zone_step(int z);
    int unsigned step = zone_setup[z].step & 32'h00FF_FFFF;
    if (step < StepMin) step = StepMin;
    if (step > StepMax) step = StepMax;
    return step;
  endfunction

  function real zone_samples_per_bit(int z);
    return real'(zone_step(z)) / real'(1 << StepFrac);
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
    return (32'(zone) << nrc_ctrl_zone_shift()) |
           (32'(preset_mode) << nrc_ctrl_preset_mode_shift()) |
           (32'(preset_on_read) << nrc_ctrl_preset_on_read_shift()) |
           (32'(dc_enable) << nrc_ctrl_dc_en_shift()) |
           (32'(postcoder) << nrc_ctrl_postcoder_shift());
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
    env.reg_write(nrc_off_split_bits(), split_bits);
  endtask

  // Zone selection, rate and phase
  task program_zone(int z);
    zone            = z;
    samples_per_bit = zone_samples_per_bit(z);
    phase_preset    = preset_for(samples_per_bit);
    env.reg_write(nrc_off_ctrl(), ctrl_word());
    env.reg_write(nrc_off_phase_preset(), phase_preset);
    env.scoreboard.zone = z;
  endtask

  // ===========================================================================
  // Closed loops
  // ===========================================================================
  function int unsigned lock_threshold(int z);
    real bits_per_word = 8.0 / zone_samples_per_bit(z);
    return int'(lock_error_per_bit * bits_per_word * real'(lock_words));
  endfunction

  // Settings shared by every zone, then every zone entry
  task program_loops();
    preset_mode = 1'b0;
    loop_zone_setup();
    void'($value$plusargs("acq_bits=%d", acq_bits));
    env.reg_write(nrc_off_acq_bits(), acq_bits);
    env.reg_write(nrc_off_pre_timeout(), pre_timeout);
    env.reg_write(nrc_off_lock_words(), lock_words);
    env.reg_write(nrc_off_phase_adj(), phase_adjust);
    for (int z = 0; z < Zones; z++) write_zone_entry(z);
  endtask

  // Zone selection in closed-loop mode. The loss-of-lock threshold follows
  // the bit rate of the zone.
  task select_loop_zone(int z);
    env.reg_write(nrc_off_lock_thresh(), lock_threshold(z));
    program_zone(z);
  endtask

  // ===========================================================================
  // Sectors
  // ===========================================================================
  function nrc_sector_plan new_plan(nrc_expect_e expect_kind);
    nrc_sector_plan plan = new();
    plan.expect_kind     = expect_kind;
    plan.zone            = zone;
    plan.samples_per_bit = samples_per_bit;
    plan.gate_offset     = gate_offset;
    plan.first_bit       = first_bit_for(samples_per_bit, phase_preset);
    plan.mark_offset     = longint'(128) - plan.first_bit + eq_case.delay;
    plan.data_offset     = plan.mark_offset + sync_length;
    return plan;
  endfunction

  // Closed-loop sector at a frequency offset, in parts of the zone's bit rate
  function nrc_sector_plan loop_plan(nrc_expect_e expect_kind, real frequency_offset,
                                     real offset_bits);
    nrc_sector_plan plan = new_plan(expect_kind);
    plan.frequency_offset = frequency_offset;
    plan.samples_per_bit  = samples_per_bit / (1.0 + frequency_offset);
    plan.gate_offset      = offset_bits;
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

  // Place NRZ bits on the medium, with the part from step_bit on shifted
  function void place_bits(nrc_sector_plan plan, const ref bit nrz[$], input real start);
    bit  leading [$];
    bit  trailing[$];
    real shift;

    env.source.channel.samples_per_bit = plan.samples_per_bit;
    if (plan.step_bit < 0 || plan.step_bit >= nrz.size()) begin
      env.source.channel.place(nrz, start);
      return;
    end
    leading = nrz[0:plan.step_bit-1];
    trailing = nrz[plan.step_bit:$];
    shift = plan.step_shift * plan.samples_per_bit;
    env.source.channel.place(leading, start);
    env.source.channel.place(trailing, start + plan.step_bit * plan.samples_per_bit + shift);
  endfunction

  // Noise change at a written bit, and back after the sector
  function void schedule_noise(nrc_sector_plan plan, real finish);
    real    instant;
    real    usual = env.source.channel.snr_db;
    longint tail = longint'($ceil((finish + 12.0 * env.source.channel.pw50()) / 8.0)) + 2;
    if (plan.noise_bit < 0) return;
    instant = plan.start_time + plan.noise_bit * plan.samples_per_bit;
    env.source.change_snr(longint'($floor(instant / 8.0)), plan.noise_snr);
    env.source.change_snr(tail, usual);
  endfunction

  // Leave the medium quiet until the last sector has faded, and return the
  // first word for new segments
  function longint fresh_medium();
    longint first = env.source.tail_word();
    if (first < medium_free) begin
      env.source.add(medium_free - first, 1'b0);
      first = medium_free;
    end
    return first;
  endfunction

  // Queue a sector. end_offset is the bit (relative to B) whose word ends the
  // attempt, or negative for a gate held until the pad has been read.
  function void schedule(nrc_sector_plan plan, longint end_offset = -1, bit servo_end = 1'b0,
                         real amplitude_scale = 1.0);
    longint first = fresh_medium();
    real    finish;

    if (plan.writer != null && plan.data.size() == 0) plan.data = plan.writer.data;
    plan.gate_rise = first + lead_words;
    plan.start_time = 8.0 * plan.gate_rise - plan.gate_offset * plan.samples_per_bit;

    env.source.channel.samples_per_bit = plan.samples_per_bit;
    env.source.channel.amplitude = eq_case.amplitude * amplitude_scale;
    if (plan.writer != null) begin
      place_bits(plan, plan.writer.nrz, plan.start_time);
      finish = plan.start_time + (plan.writer.nrz.size() + 2) * plan.samples_per_bit;
    end else begin
      finish = plan.start_time + 64.0 * plan.samples_per_bit;
    end
    schedule_noise(plan, finish);

    if (end_offset >= 0) plan.gate_end = longint'($floor(bit_instant(plan, end_offset) / 8.0));
    else plan.gate_end = longint'($ceil(finish / 8.0)) + 1 + plan.hold_words;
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

  // A read gate held high for a number of words over a quiet medium
  function nrc_sector_plan empty_gate(nrc_expect_e expect_kind, longint words);
    nrc_sector_plan plan = new_plan(expect_kind);
    longint         first = fresh_medium();
    plan.gate_rise = first + lead_words;
    plan.gate_end  = plan.gate_rise + words;
    env.source.add(lead_words, 1'b1);
    env.source.add(words, 1'b1, 1'b1);
    env.source.add(16, 1'b1);
    medium_free = plan.gate_end + 16;
    plans.push_back(plan);
    return plan;
  endfunction

  // Split sector. The servo gate rises once the pad after the first part
  // has been written and stays high for wedge_words, while the wedge holds
  // random bits. The resync preamble starts resync_offset bits before the
  // servo gate falls.
  function void schedule_split(nrc_sector_plan plan, longint wedge_words);
    longint first = fresh_medium();
    real    spb = plan.samples_per_bit;
    real    part_end;
    real    wedge_start;
    real    finish;
    int     wedge_bits;
    bit     wedge_nrz                  [$];

    plan.data = plan.writer.data;
    foreach (plan.resync.data[i]) plan.data.push_back(plan.resync.data[i]);
    plan.gate_rise                     = first + lead_words;
    plan.start_time                    = 8.0 * plan.gate_rise - plan.gate_offset * spb;
    env.source.channel.samples_per_bit = spb;
    env.source.channel.amplitude       = eq_case.amplitude;

    // first part, wedge and resumed part
    place_bits(plan, plan.writer.nrz, plan.start_time);
    part_end         = plan.start_time + (plan.writer.nrz.size() + 2) * spb;
    plan.servo_rise  = longint'($ceil(part_end / 8.0)) + 1;
    plan.servo_fall  = plan.servo_rise + wedge_words;
    plan.resync_time = 8.0 * plan.servo_fall - plan.resync_offset * spb;
    wedge_start      = 8.0 * plan.servo_rise;
    wedge_bits       = int'($floor((plan.resync_time - wedge_start) / spb)) - 24;
    repeat (wedge_bits) wedge_nrz.push_back(1'($urandom));
    if (wedge_nrz.size() > 0) env.source.channel.place(wedge_nrz, wedge_start);
    env.source.channel.place(plan.resync.nrz, plan.resync_time);
    finish        = plan.resync_time + (plan.resync.nrz.size() + 2) * spb;
    plan.gate_end = longint'($ceil(finish / 8.0)) + 1;
    medium_free   = longint'($ceil((finish + 12.0 * env.source.channel.pw50()) / 8.0)) + 2;

    env.source.add(lead_words, 1'b1);
    env.source.add(plan.servo_rise - plan.gate_rise, 1'b1, 1'b1);
    env.source.add(wedge_words, 1'b1, 1'b1, 1'b1);
    env.source.add(plan.gate_end - plan.servo_fall, 1'b1, 1'b1);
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
    longint rise = fresh_medium() + lead_words;
    real    written_end;

    env.source.add(lead_words, 1'b1);
    foreach (train[i]) begin
      nrc_sector_plan plan = train[i];
      real            spb = plan.samples_per_bit;
      real            pad_read;
      longint         pad_end;

      if (plan.data.size() == 0) plan.data = plan.writer.data;
      plan.gate_rise                     = rise;
      plan.start_time                    = 8.0 * rise - plan.gate_offset * spb;
      env.source.channel.samples_per_bit = spb;
      env.source.channel.amplitude       = eq_case.amplitude;
      place_bits(plan, plan.writer.nrz, plan.start_time);
      written_end = plan.start_time + plan.writer.nrz.size() * spb;

      plan.gate_end = longint'($ceil((written_end + plan.gate_offset * spb) / 8.0)) - 1;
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
    int compared = packet.data.size();
    if (plan.data.size() == 0) begin
      if (packet.data.size() != 0) fail_test($sformatf("packet %0d: data from no sector", index));
      return;
    end
    if (packet.data.size() > plan.data.size())
      fail_test($sformatf("packet %0d: more bits than written", index));
    if (plan.checked_bits >= 0 && plan.checked_bits < compared) compared = plan.checked_bits;
    for (int k = 0; k < compared; k++) begin
      if (packet.data[k] != plan.data[k])
        fail_test($sformatf("packet %0d (zone %0d): data bit %0d is wrong", index, plan.zone, k));
    end
    bits_checked += compared;
  endfunction

  function void expect_cause(int index, nrc_packet packet, int cause);
    string got = packet.bad ? cause_name(packet.cause) : "good";
    if (!packet.bad || packet.cause != cause)
      fail_test($sformatf("packet %0d ended %s, expected %s", index, got, cause_name(cause)));
  endfunction

  function void expect_empty(int index, nrc_packet packet, int cause);
    expect_cause(index, packet, cause);
    if (packet.beats != 1 || packet.last_keep != 8'h00)
      fail_test($sformatf("packet %0d: %s in %0d beats", index, cause_name(cause), packet.beats));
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
          if (packet.data.size() != plan.data.size())
            fail_test($sformatf("packet %0d: %0d data bits", i, packet.data.size()));
        end
        ExpectReadEarly: expect_cause(i, packet, 3);
        ExpectServoEarly: expect_cause(i, packet, 4);
        ExpectSyncMiss: expect_empty(i, packet, 2);
        ExpectNoPreamble: expect_empty(i, packet, 1);
        ExpectLossOfLock: begin
          expect_cause(i, packet, 5);
          if (packet.data.size() != plan.data.size())
            fail_test($sformatf("packet %0d: %0d bits before LOSS_OF_LOCK", i, packet.data.size()));
        end
        ExpectOverflow: begin
          if (!packet.overflow) fail_test($sformatf("packet %0d was not ended by an overflow", i));
        end
        default: ;
      endcase
      if (plan.expect_kind != ExpectAny) check_prefix(i, packet, plan);
    end
    packets_checked = plans.size();
  endfunction

  // Wait for every planned attempt, then check packets and counters.
  task finish_plans(bit check_counters = 1'b1);
    env.wait_packets(plans.size());
    check_plans();
    if (check_counters) check_packet_counters();
  endtask

  // ===========================================================================
  // VGA code per edge
  // ===========================================================================
  // vga_code_o after each edge, and the model's code for the same edge. The
  // model has already taken the word of the coming edge, so its code is one
  // edge ahead of the port.
  logic           [ 7:0] vga_port        [longint];
  logic           [ 7:0] vga_model       [longint];

  task trace_vga();
    forever begin
      @(negedge env.vif.clk);
      #2ps;
      if (env.word < 1) continue;
      vga_port[env.word-1] = env.vif.vga_code;
      vga_model[env.word]  = env.model.vga_code();
    end
  endtask

  function void clear_vga_trace();
    vga_port.delete();
    vga_model.delete();
  endfunction

  function void check_vga_model(longint first, longint last, string what);
    for (longint e = first; e <= last; e++) begin
      if (!vga_port.exists(e) || !vga_model.exists(e))
        fail_test($sformatf("%s: no VGA code traced for edge %0d", what, e));
      if (vga_port[e] !== vga_model[e])
        fail_test($sformatf("%s: vga_code_o is %0d after edge %0d, the model gives %0d", what,
                            vga_port[e], e, vga_model[e]));
    end
  endfunction

  function void check_vga_code(longint first, longint last, int expected, string what);
    for (longint e = first; e <= last; e++) begin
      if (!vga_port.exists(e)) fail_test($sformatf("%s: no VGA code traced for edge %0d", what, e));
      if (vga_port[e] !== 8'(expected))
        fail_test($sformatf("%s: vga_code_o is %0d after edge %0d, expected %0d", what,
                            vga_port[e], e, expected));
    end
  endfunction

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

  // STATUS once the input is quiet and the pipeline has drained: no attempt,
  // no packet, no held beat, state Idle, the frequency flag, and the last
  // load and the delay line as the model has them
  task check_idle_status(string what);
    logic [31:0] expected = 32'(env.expected_freq_valid()) << nrc_status_freq_valid_shift();
    expected |= 32'(env.model.last_load_held) << nrc_status_load_held_shift();
    expected |= 32'(env.model.last_load_refined) << nrc_status_load_refined_shift();
    expected |= 32'(env.model.delay()) << nrc_status_delay_shift();
    env.reg_check(nrc_off_status(), expected, {"STATUS ", what});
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
    add_register(addrs, masks, writable, nrc_off_acq_bits(), 32'h0000_FFFF, 1'b1);
    add_register(addrs, masks, writable, nrc_off_pre_timeout(), 32'h0000_00FF, 1'b1);
    add_register(addrs, masks, writable, nrc_off_agc_gain(), 32'h1FFF_1FFF, 1'b1);
    add_register(addrs, masks, writable, nrc_off_lock_words(), 32'h0000_00FF, 1'b1);
    add_register(addrs, masks, writable, nrc_off_lock_thresh(), 32'h00FF_FFFF, 1'b1);
    add_register(addrs, masks, writable, nrc_off_phase_adj(), 32'h0000_FFFF, 1'b1);
    for (int i = 0; i < Taps; i++) begin
      add_register(addrs, masks, writable, nrc_off_eq_tap(i), 32'h0000_03FF, 1'b1);
    end
    add_register(addrs, masks, writable, nrc_off_freq_tol(), 32'h0000_FFFF, 1'b1);
    add_register(addrs, masks, writable, nrc_off_eq_ctrl(), 32'h0000_0F0F, 1'b1);
    add_register(addrs, masks, writable, nrc_off_status(), 32'h0000_F3F7, 1'b0);
    add_register(addrs, masks, writable, nrc_off_nco_step(), 32'h00FF_FFFF, 1'b0);
    add_register(addrs, masks, writable, nrc_off_vga_dc(), 32'hFFFF_00FF, 1'b0);
    add_register(addrs, masks, writable, nrc_off_freq_int(), 32'hFFFF_FFFF, 1'b0);
    add_register(addrs, masks, writable, nrc_off_packets(), 32'hFFFF_FFFF, 1'b0);
    add_register(addrs, masks, writable, nrc_off_bad_packets(), 32'hFFFF_FFFF, 1'b0);
    add_register(addrs, masks, writable, nrc_off_load_phase(), 32'h00FF_FFFF, 1'b0);
    add_register(addrs, masks, writable, nrc_off_load_mag(), 32'h00FF_FFFF, 1'b0);
    add_register(addrs, masks, writable, nrc_off_irq_status(), 32'h0000_003F, 1'b1);
    add_register(addrs, masks, writable, nrc_off_irq_enable(), 32'h0000_003F, 1'b1);
    for (int c = 1; c <= 6; c++) begin
      add_register(addrs, masks, writable, nrc_off_cause_count(c), 32'hFFFF_FFFF, 1'b0);
    end
    add_register(addrs, masks, writable, nrc_off_sv_ctrl(), 32'h0000_000F, 1'b1);
    add_register(addrs, masks, writable, nrc_off_sv_drops(), 32'hFFFF_FFFF, 1'b0);
    for (int k = 0; k < nrc_sv_mark_count(); k++) begin
      add_register(addrs, masks, writable, nrc_off_sv_mark(k), 32'h001F_1FFF, 1'b1);
    end
    for (int k = 0; k < nrc_sv_burst_count(); k++) begin
      add_register(addrs, masks, writable, nrc_off_sv_burst(k), 32'h07FF_1FFF, 1'b1);
    end
    add_register(addrs, masks, writable, nrc_off_sv_period(), 32'h0000_001F, 1'b1);
    add_register(addrs, masks, writable, nrc_off_sv_phase_k(), 32'h0000_FFFF, 1'b1);
    add_register(addrs, masks, writable, nrc_off_sv_burst_k(), 32'h0000_FFFF, 1'b1);
    for (int n = 0; n < nrc_sv_weight_count(); n++) begin
      add_register(addrs, masks, writable, nrc_off_sv_weight(n), 32'h0000_03FF, 1'b1);
      add_register(addrs, masks, writable, nrc_off_sv_template(n), 32'h00FF_00FF, 1'b1);
    end
    for (int z = 0; z < Zones; z++) begin
      add_register(addrs, masks, writable, nrc_off_zone_step(z), 32'h00FF_FFFF, 1'b1);
      add_register(addrs, masks, writable, nrc_off_zone_cfg(z), 32'h7F0F_F1FF, 1'b1);
      add_register(addrs, masks, writable, nrc_off_zone_tone(z), 32'h00FF_FFFF, 1'b1);
      add_register(addrs, masks, writable, nrc_off_zone_acq(z), 32'h1FFF_1FFF, 1'b1);
      add_register(addrs, masks, writable, nrc_off_zone_trk(z), 32'h1FFF_1FFF, 1'b1);
      add_register(addrs, masks, writable, nrc_off_zone_thresh(z), 32'h00FF_FFFF, 1'b1);
      add_register(addrs, masks, writable, nrc_off_zone_target(z), 32'h00FF_FFFF, 1'b1);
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

  // ===========================================================================
  // Outputs under reset
  // ===========================================================================
  // From a rst_ni fall until the word-clock logic has left reset after edge
  // r + 1, both streams stay idle and vga_code_o holds 128 while both
  // TREADY inputs toggle. Runs until two clk_i rises have seen rst_ni high.
  task watch_core_reset(string what);
    nrc_ready_mode_e mode = env.axis.mode;
    int unsigned     percent = env.axis.percent;
    int              rises = 0;
    int              edges = 0;

    env.axis.set_mode(ReadyRandom, 50);
    #1ps;
    forever begin
      bit released;
      if (env.vif.tvalid !== 1'b0 || env.vif.servo_tvalid !== 1'b0)
        fail_test($sformatf(
                  "%s: TVALID %b and servo TVALID %b %0d edges into the reset",
                  what,
                  env.vif.tvalid,
                  env.vif.servo_tvalid,
                  edges
                  ));
      if (env.vif.vga_code !== 8'd128)
        fail_test($sformatf(
                  "%s: vga_code_o is %0d %0d edges into the reset", what, env.vif.vga_code, edges));
      if (rises == 2) break;
      env.vif.servo_tready = 1'($urandom);
      @(posedge env.vif.clk);
      released = env.vif.rst_n;
      edges++;
      #100ps;
      if (released) rises++;
    end
    env.vif.servo_tready = 1'b1;
    env.axis.set_mode(mode, percent);
  endtask

  // The model decodes its own copy of the map, and the servo helpers address
  // registers through it, so it is held against the C header here.
  function void check_model_offsets();
    int unsigned header[$];
    int unsigned model [$];
    header = '{
        nrc_off_id(),
        nrc_off_ctrl(),
        nrc_off_phase_preset(),
        nrc_off_dc_ctrl(),
        nrc_off_target(),
        nrc_off_sync_pattern(),
        nrc_off_sync_ctrl(),
        nrc_off_sync_win(),
        nrc_off_sector_bits(),
        nrc_off_split_bits(),
        nrc_off_acq_bits(),
        nrc_off_pre_timeout(),
        nrc_off_agc_gain(),
        nrc_off_lock_words(),
        nrc_off_lock_thresh(),
        nrc_off_phase_adj(),
        nrc_off_eq_tap(0),
        nrc_off_freq_tol(),
        nrc_off_eq_ctrl(),
        nrc_off_status(),
        nrc_off_nco_step(),
        nrc_off_vga_dc(),
        nrc_off_freq_int(),
        nrc_off_packets(),
        nrc_off_bad_packets(),
        nrc_off_load_phase(),
        nrc_off_load_mag(),
        nrc_off_irq_status(),
        nrc_off_irq_enable(),
        nrc_off_cause_count(1),
        nrc_off_sv_ctrl(),
        nrc_off_sv_drops(),
        nrc_off_sv_mark(0),
        nrc_off_sv_burst(0),
        nrc_off_sv_period(),
        nrc_off_sv_phase_k(),
        nrc_off_sv_burst_k(),
        nrc_off_zone_step(0),
        nrc_off_zone_cfg(0),
        nrc_off_zone_tone(0),
        nrc_off_zone_acq(0),
        nrc_off_zone_trk(0),
        nrc_off_zone_thresh(0),
        nrc_off_zone_target(0),
        nrc_off_sv_weight(0),
        nrc_off_sv_template(0),
        nrc_off_zone_step(1) - nrc_off_zone_step(0),
        nrc_off_eq_tap(1) - nrc_off_eq_tap(0),
        nrc_off_cause_count(2) - nrc_off_cause_count(1),
        nrc_off_sv_mark(1) - nrc_off_sv_mark(0),
        nrc_off_sv_burst(1) - nrc_off_sv_burst(0),
        nrc_off_sv_weight(1) - nrc_off_sv_weight(0),
        nrc_off_sv_template(1) - nrc_off_sv_template(0),
        nrc_id_value()
    };
    model = '{
        AddrId,
        AddrCtrl,
        AddrPhasePreset,
        AddrDcCtrl,
        AddrTarget,
        AddrSyncPattern,
        AddrSyncCtrl,
        AddrSyncWin,
        AddrSectorBits,
        AddrSplitBits,
        AddrAcqBits,
        AddrPreTimeout,
        AddrAgcGain,
        AddrLockWords,
        AddrLockThresh,
        AddrPhaseAdj,
        AddrEqTap,
        AddrFreqTol,
        AddrEqCtrl,
        AddrStatus,
        AddrNcoStep,
        AddrVgaDc,
        AddrFreqInt,
        AddrPackets,
        AddrBadPackets,
        AddrLoadPhase,
        AddrLoadMag,
        AddrIrqStatus,
        AddrIrqEnable,
        AddrCauseCount,
        AddrSvCtrl,
        AddrSvDrops,
        AddrSvMark,
        AddrSvBurst,
        AddrSvPeriod,
        AddrSvPhaseK,
        AddrSvBurstK,
        AddrZoneStep,
        AddrZoneCfg,
        AddrZoneTone,
        AddrZoneAcq,
        AddrZoneTrk,
        AddrZoneThresh,
        AddrZoneTarget,
        AddrSvWeight,
        AddrSvTemplate,
        ZoneStride,
        4,
        4,
        4,
        4,
        4,
        4,
        IdValue
    };
    foreach (header[i]) begin
      if (header[i] != model[i])
        fail_test($sformatf(
                  "model map entry %0d is 0x%03x, the header gives 0x%03x", i, model[i], header[i]
                  ));
    end
  endfunction

endclass
