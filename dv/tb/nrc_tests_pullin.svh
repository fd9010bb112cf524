// =============================================================================
// nrc_tests_pullin.svh : loop pull-in from a wrong held frequency
// =============================================================================

// =============================================================================
// Pull-in after a held load
// =============================================================================
// Every counted sector starts held and its load keeps B and F, because the
// test zones run with REFINE 0 and FREQ_TOL at its top. The sector is then
// written so that the held frequency lies exactly the given error above or
// below its own, from B and F as the model holds them after the previous
// sector. Each good sector leaves the held frequency for the next one. After
// a bad packet the flag is clear, and sectors that load the zone step are
// read until one is good again. These are not counted.
//
// Plusargs: +pull_zones= and +pull_errors= (comma lists, the errors in
// percent), +pull_count= sectors at each zone and error, +pull_bits= data
// bits per sector.
class nrc_test_pull_in extends nrc_loop_test;

  localparam int FreqTolMax = 16'hFFFF;
  localparam real OffsetLimit = 0.004;
  localparam int RecoveryLimit = 8;

  int  test_zones [$];
  real test_errors[$];
  int  test_count = 16;
  int  test_bits = 2048;

  int  lost_total;
  bit  error_lost [$];
  int  recovery_sectors;
  int  recovery_lost;

  function new();
    snr_db = 26.0;
  endfunction

  // ===========================================================================
  // Plusargs
  // ===========================================================================
  static function void split_list(string text, output string items[$]);
    string item = "";
    items = {};
    for (int i = 0; i <= text.len(); i++) begin
      if (i == text.len() || text[i] == ",") begin
        if (item.len() > 0) items.push_back(item);
        item = "";
      end else if (text[i] != " ") begin
        item = {item, text.substr(i, i)};
      end
    end
  endfunction

  function void read_plusargs();
    string text;
    string items[$];

    if ($value$plusargs("pull_zones=%s", text)) begin
      split_list(text, items);
      foreach (items[i]) begin
        int z;
        if ($sscanf(items[i], "%d", z) != 1 || z < 0 || z >= Zones)
          fail_test($sformatf("+pull_zones=%s: %s is not a zone", text, items[i]));
        test_zones.push_back(z);
      end
    end else test_zones = '{0, 7, 15};

    if ($value$plusargs("pull_errors=%s", text)) begin
      split_list(text, items);
      foreach (items[i]) begin
        real error;
        if ($sscanf(items[i], "%f", error) != 1 || error < 0.0 || error >= 100.0 * OffsetLimit)
          fail_test($sformatf("+pull_errors=%s: %s is not an error in percent", text, items[i]));
        test_errors.push_back(error / 100.0);
      end
    end else test_errors = '{0.001};

    void'($value$plusargs("pull_count=%d", test_count));
    void'($value$plusargs("pull_bits=%d", test_bits));
    if (test_zones.size() == 0 || test_errors.size() == 0 || test_count < 1)
      fail_test("no zone, error or sector to run");
  endfunction

  // ===========================================================================
  // Sectors
  // ===========================================================================
  // Samples per bit of B + (F >>> 8), the step a held start keeps
  function real held_samples_per_bit();
    longint step = longint'(env.model.base) + (env.model.freq >>> 8);
    if (step < StepMin) step = StepMin;
    if (step > StepMax) step = StepMax;
    return real'(step) / real'(1 << StepFrac);
  endfunction

  function nrc_sector_plan new_sector(real offset);
    nrc_sector_plan plan = loop_plan(ExpectAny, offset, random_offset(8.0));
    plan.writer = new_writer(sector_bits);
    return plan;
  endfunction

  // Sectors at a random offset that load the zone step, until the flag is set
  task recover(string what);
    int tries = 0;
    while (!env.expected_freq_valid()) begin
      nrc_load_t load;
      int        failed = sectors_failed;
      if (++tries > RecoveryLimit)
        fail_test($sformatf("%s: no good sector in %0d that loaded the zone step", what,
                            RecoveryLimit));
      env.wait_quiet();
      run_sector(new_sector(random_offset(OffsetLimit)),
                 $sformatf("%s, zone step %0d", what, tries), load);
      recovery_sectors++;
      recovery_lost += sectors_failed - failed;
      sectors_failed = failed;
    end
  endtask

  // One held sector whose own frequency lies error away from the held one,
  // above it for a positive sign. Returns whether the sector was lost.
  task held_sector(real error, inout int sign, input string what, output bit lost);
    nrc_sector_plan plan;
    nrc_load_t      load;
    real            held = held_samples_per_bit();
    real            offset = samples_per_bit / (held * (1.0 + sign * error)) - 1.0;
    real            measured;
    int             failed = sectors_failed;

    // the other sign when this one would leave the offset range
    if (offset > OffsetLimit || offset < -OffsetLimit) begin
      sign   = -sign;
      offset = samples_per_bit / (held * (1.0 + sign * error)) - 1.0;
    end
    plan = new_sector(offset);
    run_sector(plan, $sformatf("%s, held %s by %.3f %%", what, sign > 0 ? "fast" : "slow",
                               100.0 * error), load);

    // the load must have kept the held step the sector was written against
    measured = plan.samples_per_bit * real'(1 << StepFrac) / real'(load.step) - 1.0;
    if (!load.held) fail_test($sformatf("%s: the load did not keep the held frequency", what));
    if (magnitude(measured - sign * error) > 1.0e-6)
      fail_test($sformatf("%s: the held step is %.5f %% off the sector, not %.5f %%", what,
                          100.0 * measured, 100.0 * sign * error));
    lost = sectors_failed != failed;
  endtask

  // ===========================================================================
  // Zones and errors
  // ===========================================================================
  task run_zone(int z, ref string losses);
    env.wait_quiet();
    select_loop_zone(z);
    zone_setup[z].refine = 0;
    write_zone_entry(z);
    begin
      logic [31:0] acquisition;
      logic [31:0] tracking;
      env.reg_read(nrc_off_zone_acq(z), acquisition);
      env.reg_read(nrc_off_zone_trk(z), tracking);
      $display("PULL zone %2d ZONE_ACQ 0x%08x ZONE_TRK 0x%08x REFINE 0", z, acquisition, tracking);
    end

    foreach (test_errors[k]) begin
      real error = test_errors[k];
      int  lost_fast = 0;
      int  lost_slow = 0;
      int  read = 0;

      for (int i = 0; i < test_count; i++) begin
        string what = $sformatf("zone %0d, error %.3f %%, sector %0d", z, 100.0 * error, i);
        int    sign = (i % 2 == 0) ? 1 : -1;
        bit    lost;
        recover(what);
        env.wait_quiet();
        held_sector(error, sign, what, lost);
        if (!lost) read++;
        else if (sign > 0) lost_fast++;
        else lost_slow++;
      end
      $display("PULL zone %2d error %.3f %% read %0d of %0d fraction %.3f lost held-fast %0d held-slow %0d",
               z, 100.0 * error, read, test_count, real'(read) / real'(test_count), lost_fast,
               lost_slow);
      if (read != test_count) begin
        losses = {losses, $sformatf(" zone %0d at %.3f %% (%0d of %0d)", z, 100.0 * error,
                                    test_count - read, test_count)};
        lost_total += test_count - read;
        error_lost[k] = 1'b1;
      end
    end
  endtask

  virtual task body();
    string losses = "";
    string lost_errors = "";

    read_plusargs();
    setup_loops();
    env.scoreboard.check_latency = 1'b1;
    tolerate_errors = 1'b1;
    sector_bits = test_bits;
    program_sync();
    env.reg_write(nrc_off_freq_tol(), FreqTolMax);
    foreach (test_errors[k]) error_lost.push_back(1'b0);

    foreach (test_zones[i]) run_zone(test_zones[i], losses);
    $display("PULL %0d held sectors, %0d lost, %0d sectors loaded the zone step (%0d of them lost)",
             test_zones.size() * test_errors.size() * test_count, lost_total, recovery_sectors,
             recovery_lost);

    // the errors with a loss lead the verdict
    foreach (error_lost[k]) begin
      if (!error_lost[k]) continue;
      if (lost_errors != "") lost_errors = {lost_errors, ", "};
      lost_errors = {lost_errors, $sformatf("%.3f", 100.0 * test_errors[k])};
    end
    if (lost_total > 0) fail_test($sformatf("sectors lost at %s %%:%s", lost_errors, losses));
  endtask

endclass

// =============================================================================
// Selection
// =============================================================================
function automatic nrc_test_base create_pullin_test(string name);
  nrc_test_pull_in pull_in;
  if (name == "pull_in") begin
    pull_in = new();
    return pull_in;
  end
  return null;
endfunction
