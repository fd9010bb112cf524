// =============================================================================
// nrc_tests_reset.svh : reset races against APB accesses
// =============================================================================

// =============================================================================
// Core reset against a waiting access, short pulses, APB reset alone
// =============================================================================
class nrc_test_rst_apb_race extends nrc_test_base;

  // An access waiting at a rst_ni fall may still complete normally up to the
  // fourth pclk_i rise after the fall, because the flag is seen on the second
  // or third rise and the completer needs one more edge to act on it. From
  // the fifth rise on it must have been refused.
  localparam int NormalEdges = 4;
  localparam int RefusedEdges = 5;

  time                pclk_period;
  time                clk_period;
  time                pclk_origin;
  time                clk_origin;

  // access under test
  bit                 access_write;
  int unsigned        access_addr;
  logic        [31:0] access_value;
  bit                 access_done;
  bit                 access_err;
  logic        [31:0] access_data;
  time                access_edge;
  time                access_end;

  // outcomes
  int                 refused;
  int                 completed;
  int                 latest_refusal;
  int                 most_polls;
  int                 refused_polls;

  // ===========================================================================
  // Clocks
  // ===========================================================================
  task measure_clocks();
    @(posedge env.vif.pclk);
    pclk_origin = $time;
    @(posedge env.vif.pclk);
    pclk_period = $time - pclk_origin;
    @(posedge env.vif.clk);
    clk_origin = $time;
    @(posedge env.vif.clk);
    clk_period = $time - clk_origin;
    if (pclk_period < clk_period) fail_test("pclk_i is faster than clk_i");
  endtask

  // First rising edge strictly after t
  function time next_pclk_rise(time t);
    return pclk_origin + ((t - pclk_origin) / pclk_period + 1) * pclk_period;
  endfunction

  function time next_clk_rise(time t);
    return clk_origin + ((t - clk_origin) / clk_period + 1) * clk_period;
  endfunction

  // pclk_i rises in (fall, t]
  function int rises_between(time fall, time t);
    return int'((t - pclk_origin) / pclk_period) - int'((fall - pclk_origin) / pclk_period);
  endfunction

  // Distance from t to the nearest clk edge
  function time clk_edge_distance(time t);
    time half = clk_period / 2;
    time phase = (t - clk_origin) % half;
    return (phase < half - phase) ? phase : half - phase;
  endfunction

  // ===========================================================================
  // Registers under test
  // ===========================================================================
  function int unsigned pick_register(int index);
    int unsigned choice[5];
    choice[0] = nrc_off_sync_pattern();
    choice[1] = nrc_off_ctrl();
    choice[2] = nrc_off_sector_bits();
    choice[3] = nrc_off_eq_tap(5);
    choice[4] = nrc_off_zone_step(7);
    return choice[index%5];
  endfunction

  // Random legal value that differs from the reset value in its low byte.
  // AGC_EN and ADAPT_EN stay clear because their units are not built.
  function logic [31:0] fresh_value(int unsigned addr);
    logic [31:0] reset_value = env.model.reg_read(addr);
    logic [31:0] value;
    do begin
      value = $urandom;
      if (addr == nrc_off_ctrl()) value &= 32'h0000_067F;
      if (addr == nrc_off_sector_bits()) value &= 32'h0000_FFFF;
      if (addr == nrc_off_eq_tap(5)) value &= 32'h0000_03FF;
      if (addr == nrc_off_zone_step(7)) value = 32'h0040_0000 | (value & 32'h003F_FFFF);
    end while (value[7:0] == reset_value[7:0]);
    return value;
  endfunction

  // ===========================================================================
  // Access under test
  // ===========================================================================
  // Starts the access and returns on its first access-phase edge.
  task launch(bit write, int unsigned addr);
    access_write = write;
    access_addr  = addr;
    access_value = write ? fresh_value(addr) : '0;
    access_done  = 1'b0;
    fork
      begin
        // the driver returns 100 ps after the completing edge
        env.apb.transfer(write, 12'(addr), access_value, 4'hF, access_data, access_err);
        access_end  = $time - 100ps;
        access_done = 1'b1;
      end
    join_none
    do @(posedge env.vif.pclk); while (!(env.vif.psel && env.vif.penable));
    access_edge = $time;
  endtask

  task wait_access();
    while (!access_done) @(negedge env.vif.pclk);
  endtask

  // Judge the access against the rst_ni fall at time fall.
  function void judge(string what, time fall);
    int edges = rises_between(fall, access_end);
    if (access_end <= fall) fail_test($sformatf("%s: the access ended before rst_ni fell", what));

    if (access_err) begin
      refused++;
      if (edges > latest_refusal) latest_refusal = edges;
      if (edges > RefusedEdges)
        fail_test($sformatf("%s: refused %0d rises after the fall", what, edges));
      if (!access_write && access_data !== '0)
        fail_test($sformatf("%s: refused read gave PRDATA 0x%08x", what, access_data));
    end else begin
      completed++;
      if (edges > NormalEdges)
        fail_test($sformatf("%s: completed without PSLVERR %0d rises after the fall", what, edges));
    end
  endfunction

  // The register of a refused or reset-bound write holds its reset value. A
  // write that completed after a short pulse may also have landed after it.
  task check_effect(string what, bit may_land);
    logic [31:0] data;
    if (!access_write) return;
    env.reg_read(access_addr, data);
    if (may_land && !access_err && data === access_value) begin
      env.model.reg_write(access_addr, access_value);
      return;
    end
    if (data !== env.model.reg_read(access_addr))
      fail_test($sformatf("%s: 0x%03x reads 0x%08x", what, access_addr, data));
  endtask

  // Latency of an undisturbed write, in access-phase edges
  task measure_access(output int edges);
    int unsigned addr = nrc_off_sync_pattern();
    launch(1'b1, addr);
    wait_access();
    if (access_err) fail_test("undisturbed write returned PSLVERR");
    env.model.reg_write(addr, access_value);
    edges = int'((access_end - access_edge) / pclk_period) + 1;
  endtask

  // ===========================================================================
  // Polling after a release
  // ===========================================================================
  // Reads ID back to back from the first falling pclk_i edge. Every read
  // whose setup edge comes after the sixth pclk_i rise following the core's
  // exit from reset must succeed. The access after the first good read is
  // issued in the next cycle and must work.
  task poll_after_release(string what, time rise);
    time                left_reset = next_clk_rise(rise) + clk_period;
    time                deadline = next_pclk_rise(left_reset) + 5 * pclk_period;
    int unsigned        addr = nrc_off_eq_tap(9);
    logic        [31:0] value = 32'($urandom) & 32'h3FF;
    logic        [31:0] data;
    bit                 err;
    int                 polls = 0;

    @(negedge env.vif.pclk);
    forever begin
      time setup_edge = $time + pclk_period / 2;
      env.apb.transfer(1'b0, 12'(nrc_off_id()), '0, 4'h0, data, err, 1'b1);
      polls++;
      @(negedge env.vif.pclk);
      if (!err) break;
      refused_polls++;
      if (data !== '0) fail_test($sformatf("%s: refused poll gave PRDATA 0x%08x", what, data));
      if (setup_edge > deadline)
        fail_test($sformatf("%s: poll %0d refused after the flag must clear", what, polls));
      if (polls > 64) fail_test($sformatf("%s: polls still refused", what));
    end
    if (data !== 32'(nrc_id_value())) fail_test($sformatf("%s: ID reads 0x%08x", what, data));
    if (polls > most_polls) most_polls = polls;

    // next cycle
    env.apb.transfer(1'b1, 12'(addr), value, 4'hF, data, err, 1'b1);
    if (err) fail_test($sformatf("%s: write right after the first good poll refused", what));
    env.model.reg_write(addr, value);
    @(negedge env.vif.pclk);
    env.apb.transfer(1'b0, 12'(addr), '0, 4'h0, data, err, 1'b1);
    if (err || data !== value)
      fail_test($sformatf("%s: EQ_TAP9 reads 0x%08x with error %0d", what, data, err));
  endtask

  // ===========================================================================
  // Parts
  // ===========================================================================
  // rst_ni falls at steps of an eighth of a pclk_i period after the first
  // access edge of a write, and just before the next rise, and is held until
  // the write has ended.
  task held_reset_sweep();
    time offsets[$];
    for (int k = 0; k < 8; k++) offsets.push_back(k * pclk_period / 8);
    offsets.push_back(pclk_period - 200ps);
    offsets.push_back(pclk_period - 20ps);
    offsets.push_back(pclk_period - 1ps);

    foreach (offsets[i]) begin
      string what = $sformatf("held reset at +%0t", offsets[i]);
      time   fall;

      launch(1'b1, pick_register(i));
      #(offsets[i]);
      if (access_done) fail_test($sformatf("%s: the write was not waiting", what));
      env.core_reset_assert();
      fall = $time;
      wait_access();
      judge(what, fall);

      env.core_reset_release();
      env.wait_apb_ready();
      check_effect(what, 1'b0);
    end
  endtask

  // rst_ni pulses of 1, 2 and 8 clk_i cycles at eight pclk_i phases, with a
  // read or a write in flight.
  task pulse_sweep();
    int widths[3] = '{1, 2, 8};
    int turn = 0;

    foreach (widths[w]) begin
      for (int k = 0; k < 8; k++) begin
        string what = $sformatf("%0d-cycle pulse at %0d/8", widths[w], k);
        time   offset = k * pclk_period / 8;
        time   fall;
        time   rise;

        launch(turn % 2 == 0, pick_register(turn));
        turn++;
        if (clk_edge_distance($time + offset) < 50ps) offset += 100ps;
        #(offset);
        if (access_done) fail_test($sformatf("%s: the access was not waiting", what));
        env.core_reset_assert();
        fall = $time;
        #(widths[w] * clk_period);
        env.core_reset_release_now();
        rise = $time;

        wait_access();
        judge(what, fall);
        poll_after_release(what, rise);
        check_effect(what, 1'b1);
      end
    end
  endtask

  // preset_ni pulses while a sector is read, one shorter than a pclk_i cycle
  // and one of several cycles, each with an access in flight.
  task apb_reset_in_sector();
    int unsigned        spare = nrc_off_zone_step(13);
    time                widths                        [2];
    logic        [31:0] old_value;
    logic        [31:0] data;
    bit                 err;

    // The short pulse spans the falling edge at which the driver looks for
    // the reset, so that the driver abandons the access as well.
    widths = '{pclk_period * 2 / 5, 5 * pclk_period + 1234ps};
    load_case("eq_pr4_d20.txt");
    sector_bits = 8192;
    program_datapath();
    program_zone(0);
    old_value = env.model.reg_read(spare);

    void'(good_sector());
    while (env.scoreboard.beats_compared < 40) env.wait_words(1);

    foreach (widths[i]) begin
      string what = i == 0 ? "short APB reset" : "long APB reset";

      // a write to an unused zone is applied wholly or not at all
      launch(i == 0, i == 0 ? spare : nrc_off_ctrl());
      #(pclk_period / 3);
      if (access_done) fail_test($sformatf("%s: the access was not waiting", what));
      env.vif.preset_n = 1'b0;
      #(widths[i]);
      env.vif.preset_n = 1'b1;
      wait_access();
      if (!env.apb.last_abandoned) fail_test($sformatf("%s: access outlived the reset", what));

      @(negedge env.vif.pclk);
      env.apb.transfer(1'b0, 12'(nrc_off_sector_bits()), '0, 4'h0, data, err, 1'b1);
      if (err) fail_test($sformatf("%s: first access after it returned PSLVERR", what));
      if (data !== env.model.reg_read(nrc_off_sector_bits()))
        fail_test($sformatf("%s: SECTOR_BITS reads 0x%08x", what, data));

      if (i == 0) begin
        env.apb.read(12'(spare), data, err);
        if (err) fail_test($sformatf("%s: ZONE_STEP13 read refused", what));
        if (data !== old_value && data !== (access_value & 32'h00FF_FFFF))
          fail_test($sformatf("%s: ZONE_STEP13 reads 0x%08x", what, data));
        env.model.reg_write(spare, data);
        if (data === old_value) $display("%s: the abandoned write was dropped", what);
        else $display("%s: the abandoned write landed", what);
      end
      env.wait_words(300);
    end

    finish_plans();
    check_all_registers("after the APB resets");
  endtask

  virtual task body();
    int undisturbed;

    measure_clocks();
    measure_access(undisturbed);
    $display("clocks: pclk_i %0t, clk_i %0t, undisturbed write %0d access edges", pclk_period,
             clk_period, undisturbed);

    held_reset_sweep();
    pulse_sweep();
    $display("core resets: %0d accesses refused, %0d completed before the flag", refused,
             completed);
    $display("core resets: latest refusal %0d rises after the fall, %0d polls refused",
             latest_refusal, refused_polls);
    $display("core resets: first good poll at most the %0d-th", most_polls);
    if (refused == 0 || refused_polls == 0) fail_test("no access was refused by a core reset");

    apb_reset_in_sector();
  endtask

endclass
