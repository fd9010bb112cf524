// =============================================================================
// nrc_tests_guard.svh : held starts far off and the mark guard
// =============================================================================

// =============================================================================
// Shared helpers
// =============================================================================
// Use case one at 26 dB with the reset zone table and the reset FREQ_TOL
class nrc_guard_test extends nrc_loop_test;

  localparam int MarkGuard = 11;
  localparam int ShiftSpan = 40;

  // In this channel the bits after a load mostly read 0101 or 1010 and then
  // ones, within 0 to 5 bits of the found index. 0x5FDB matches them with
  // two errors in about four sectors of ten in zone 9, while it keeps a
  // distance of four from the preamble and from its own run-in.
  localparam logic [31:0] ProneMark = 32'h0000_5FDB;

  function new();
    snr_db = 26.0;
  endfunction

  // Offset of a rate in samples per bit against the zone step, in percent
  function real step_percent(real rate);
    return 100.0 * (rate - samples_per_bit) / samples_per_bit;
  endfunction

  function real freq_percent(longint freq);
    return step_percent(samples_per_bit + real'(freq) / real'(longint'(1) << 30));
  endfunction

  // Shift of delivered bits against written ones with the fewest errors. A
  // positive shift means the bits came that many bits early.
  function int best_fit(const ref bit got[$], const ref bit written[$], output int errors);
    int shift = 0;
    errors = -1;
    for (int s = -ShiftSpan; s <= ShiftSpan; s++) begin
      int count = 0;
      int compared = 0;
      foreach (got[k]) begin
        if (k - s < 0 || k - s >= written.size()) continue;
        count += got[k] != written[k-s];
        compared++;
      end
      if (compared > written.size() / 2 && (errors < 0 || count < errors)) begin
        errors = count;
        shift  = s;
      end
    end
    return shift;
  endfunction

  // Where the bits of one part landed, empty when every bit is in place
  function string part_fault(const ref bit got[$], const ref bit written[$]);
    int shift;
    int errors;
    int wrong = 0;
    foreach (written[k]) wrong += k >= got.size() || got[k] != written[k];
    if (wrong == 0) return "";
    shift = best_fit(got, written, errors);
    if (shift != 0)
      return $sformatf("mark accepted %0d bits %s the written one, %0d errors at that shift",
                       (shift > 0) ? shift : -shift, (shift > 0) ? "before" : "after", errors);
    return $sformatf("%0d data bits wrong", wrong);
  endfunction

  // Faults of the whole packet, part by part for a split sector
  function string packet_fault(nrc_packet packet, nrc_sector_plan plan);
    bit    got     [$];
    bit    second  [$];
    string first_fault;
    string second_fault;
    if (packet.bad) return $sformatf("packet %s", cause_name(packet.cause));
    if (packet.data.size() != plan.data.size())
      return $sformatf("%0d data bits for %0d", packet.data.size(), plan.data.size());
    if (plan.resync == null) begin
      got = packet.data;
      return part_fault(got, plan.writer.data);
    end
    foreach (packet.data[k]) begin
      if (k < plan.writer.data.size()) got.push_back(packet.data[k]);
      else second.push_back(packet.data[k]);
    end
    first_fault  = part_fault(got, plan.writer.data);
    second_fault = part_fault(second, plan.resync.data);
    if (first_fault != "" && second_fault != "")
      return {"first part ", first_fault, ", second part ", second_fault};
    if (first_fault != "") return {"first part ", first_fault};
    if (second_fault != "") return {"second part ", second_fault};
    return "";
  endfunction

  // Bit index at which the detector gives written bit `written` of the part
  // that words first to last sample, from the model's word log. The
  // equalizer delays every bit by the delay of its design.
  function longint written_bit_index(nrc_sector_plan plan, longint first, longint last,
                                     int written);
    longint first_bit;
    real    instants [$];
    instants_of(first, last, first_bit, instants);
    foreach (instants[i]) begin
      if (int'($floor(written_cell(plan, instants[i]) + 0.5)) == written)
        return first_bit + i + eq_case.delay;
    end
    return -1;
  endfunction

  // Mark start minus found index for each load of the sector, the start
  // load first and a resume load second
  function void mark_rooms(nrc_sector_plan plan, nrc_load_t found[$], string what,
                           output int rooms[$]);
    int expected = (plan.resync != null) ? 2 : 1;
    rooms = {};
    if (found.size() != expected)
      fail_test($sformatf("%s: %0d loads, expected %0d", what, found.size(), expected));
    foreach (found[i]) begin
      nrc_sector_writer part = found[i].resume ? plan.resync : plan.writer;
      longint           first = found[i].resume ? plan.servo_fall : plan.gate_rise;
      longint           last = (plan.resync != null && !found[i].resume) ?
          plan.servo_rise - 1 : plan.gate_end;
      longint           mark;
      if (found[i].resume != (i == 1))
        fail_test($sformatf("%s: load %0d has resume %0d", what, i, found[i].resume));
      mark = written_bit_index(plan, first, last, part.sync_start);
      if (mark < 0) fail_test($sformatf("%s: the written mark was not sampled", what));
      rooms.push_back(int'(mark - found[i].first_bit));
    end
  endfunction

  // Schedules one sector and judges where its data landed. A packet whose
  // data are shifted, or that is bad, or whose bits are wrong fails the test
  // at once, or with +keep_going is counted and the run goes on.
  task read_placed(nrc_sector_plan plan, string what, output int rooms[$],
                   input longint wedge_words = 32);
    nrc_packet packet;
    nrc_load_t found [$];
    string     line;
    string     fault;

    if (tolerate_errors) plan.expect_kind = ExpectAny;
    env.model.word_log.delete();
    if (plan.resync != null) schedule_split(plan, wedge_words);
    else schedule(plan);
    env.wait_packets(plans.size());
    packet = env.scoreboard.packets[$];

    // room ahead of each mark, and the data against the written sector
    loads_of(plan, found);
    mark_rooms(plan, found, what, rooms);
    fault = packet_fault(packet, plan);
    line  = $sformatf("%s: found index %0d", what, found[0].first_bit);
    foreach (rooms[i]) line = {line, $sformatf(", room %0d", rooms[i])};
    $display("%s: %s, %s", test_name, line, (fault == "") ? "data in place" : fault);
    if (fault != "") begin
      sectors_failed++;
      if (!tolerate_errors) fail_test($sformatf("%s: %s", what, fault));
    end

    finish_plans();
    check_loop_registers(what);
    env.model.word_log.delete();
  endtask

endclass

// =============================================================================
// Held starts whose sector lies far from the held frequency
// =============================================================================
// Each pair reads a sector after a zone change, which leaves its frequency
// held, and then a sector of the same zone whose own rate lies 1.1 to 1.7
// times 2^20 F units from the held one. That is just beyond what a tolerance
// of 4096 admits, so the measurement of the second sector, with its spread,
// often falls inside it.
class nrc_test_held_far extends nrc_guard_test;

  localparam real Admitted = 1.0 / 1024.0;
  localparam real NearLow  = 1.1;
  localparam real NearHigh = 1.7;
  localparam int  DataBits = 2000;

  int pairs = 8;
  int fixed_zone = -1;
  int upper_zones[4] = '{12, 13, 14, 15};

  // H = ((B - S_z) << 8) + F, from the idle step clamp(B + (F >>> 8)) and F
  // of the model
  function longint held_offset();
    longint step = longint'(env.model.reg_read(nrc_off_nco_step()) & 32'h00FF_FFFF);
    longint freq = longint'($signed(env.model.reg_read(nrc_off_freq_int())));
    return ((step - longint'(zone_step(zone))) <<< 8) + (freq & 255);
  endfunction

  // Written offset of the second sector, on the side that stays within 0.4 %
  function real far_offset(longint held);
    real held_rate = samples_per_bit + real'(held) / real'(longint'(1) << 30);
    real away = Admitted * (NearLow + (NearHigh - NearLow) * nrc_random::uniform());
    real sign = (nrc_random::uniform() < 0.5) ? -1.0 : 1.0;
    real offset = samples_per_bit / (held_rate + sign * away) - 1.0;
    if (magnitude(offset) > 0.004) offset = samples_per_bit / (held_rate - sign * away) - 1.0;
    return offset;
  endfunction

  task run_pair(int z, int index);
    nrc_sector_plan first;
    nrc_sector_plan second;
    nrc_load_t      load;
    longint         held;
    string          what;
    string          line;

    env.wait_quiet();
    if (zone == z) select_loop_zone((z + 1) % Zones);
    select_loop_zone(z);
    what = $sformatf("pair %0d, zone %0d", index, z);

    first = loop_plan(ExpectGood, random_offset(0.004), random_offset(8.0));
    first.writer = new_writer(DataBits);
    run_sector(first, $sformatf("%s, first at %.3f %%", what, 100.0 * first.frequency_offset),
               load);
    if (!env.expected_freq_valid()) begin
      $display("held_far: %s, the first sector left no held frequency", what);
      return;
    end

    held = held_offset();
    second = loop_plan(ExpectGood, far_offset(held), random_offset(8.0));
    second.writer = new_writer(DataBits);
    run_sector(second, $sformatf("%s, second at %.3f %%", what, 100.0 * second.frequency_offset),
               load);

    line = $sformatf("held_far: %s, step offsets: held %.3f %%, sector %.3f %%", what,
                     freq_percent(held), step_percent(second.samples_per_bit));
    line = {line, $sformatf(", measured %.3f %%", freq_percent(load.freq_add))};
    if (load.refined)
      line = {line, $sformatf(", refined %.3f %%", freq_percent(load.freq_refined))};
    line = {line, $sformatf(", load held %0d, STATUS.LOAD_HELD %0d", load.held,
                            env.model.last_load_held)};
    $display("%s", line);
  endtask

  virtual task body();
    void'($value$plusargs("held_pairs=%d", pairs));
    void'($value$plusargs("held_zone=%d", fixed_zone));
    if (fixed_zone >= Zones) fail_test($sformatf("+held_zone=%0d out of range", fixed_zone));
    tolerate_errors = $test$plusargs("keep_going");
    setup_loops();
    env.scoreboard.check_latency = 1'b1;
    preset_on_read = 1'b0;
    sector_bits    = DataBits;
    program_sync();

    // the upper zones first, then any zone
    for (int i = 0; i < pairs; i++) begin
      int z = (i < 4) ? upper_zones[i] : nrc_random::range(0, Zones - 1);
      if (fixed_zone >= 0) z = fixed_zone;
      run_pair(z, i);
    end

    $display("held_far: %0d pairs, %0d sectors failed", pairs, sectors_failed);
    report_latency();
    if (sectors_failed > 0) fail_test($sformatf("%0d sectors failed", sectors_failed));
  endtask

endclass

// =============================================================================
// False mark in the bits after the load
// =============================================================================
// The load repeats or skips a bit at the found index, and the equalizer
// reaches back across that jump for ten more bits. A pattern close to those
// bits followed by the postcoded preamble (all ones) can be matched there
// once the found index or the bits after it pass B + SYNC_WIN.LO. Every
// start loads the zone step (PRESET_ON_READ), so each sector is read as the
// first of its zone.
class nrc_test_mark_floor extends nrc_guard_test;

  localparam int          FloorZone    = 9;
  localparam real         SlowPeriod   = 1.28065;
  localparam real         LateGate     = 6.8;
  localparam int unsigned FloorBits    = 1961;
  localparam logic [31:0] FloorMark = 32'h0000_C6FD;

  int least_room = 1 << 30;

  // One whole sector, or a split one whose resync preamble starts
  // resync_offset bits before the servo gate falls
  task read_case(int z, real offset, real gate, bit split, real resync_offset, string what);
    nrc_sector_plan plan;
    int             rooms[$];

    env.wait_quiet();
    if (zone != z) select_loop_zone(z);
    plan = loop_plan(ExpectGood, offset, gate);
    if (split) begin
      plan.writer        = new_writer(split_bits);
      plan.resync        = new_writer(sector_bits - split_bits);
      plan.resync_offset = resync_offset;
    end else begin
      plan.writer = new_writer(sector_bits);
    end
    read_placed(plan, what, rooms);
    foreach (rooms[i]) if (rooms[i] < least_room) least_room = rooms[i];
  endtask

  task use_mark(logic [31:0] pattern, int unsigned split);
    env.wait_quiet();
    sync_pattern = pattern;
    split_bits   = split;
    program_sync();
  endtask

  virtual task body();
    int          exact = 4;
    int          drawn = 8;
    int          splits = 8;
    int          z = FloorZone;
    real         offset;
    real         fixed_offset;
    real         gate;
    real         resync;
    logic [31:0] pattern = ProneMark;
    bit          offset_given;
    bit          gate_given;
    bit          resync_given;

    void'($value$plusargs("floor_exact=%d", exact));
    void'($value$plusargs("floor_drawn=%d", drawn));
    void'($value$plusargs("floor_splits=%d", splits));
    void'($value$plusargs("floor_zone=%d", z));
    void'($value$plusargs("floor_pattern=%h", pattern));
    offset_given = $value$plusargs("floor_offset=%f", fixed_offset);
    gate_given   = $value$plusargs("floor_gate=%f", gate);
    resync_given = $value$plusargs("floor_resync=%f", resync);
    if (z < 0 || z >= Zones) fail_test($sformatf("+floor_zone=%0d out of range", z));
    tolerate_errors = $test$plusargs("keep_going");

    setup_loops();
    env.scoreboard.check_latency = 1'b1;
    preset_on_read = 1'b1;
    sector_bits    = FloorBits;

    // fixed sectors, zone 9 written 0.051 % slow with the gate 6.8 bits into
    // the preamble and the mark 0xC6FD
    use_mark(FloorMark, 0);
    select_loop_zone(FloorZone);
    offset = samples_per_bit / SlowPeriod - 1.0;
    for (int i = 0; i < exact; i++) begin
      read_case(FloorZone, offset, LateGate, 1'b0, 0.0, $sformatf(
                "fixed %0d, zone %0d, %.4f %%, gate %.2f bits", i, FloorZone,
                100.0 * offset, LateGate));
    end

    // drawn offsets and late gates
    use_mark(pattern, 0);
    for (int i = 0; i < drawn; i++) begin
      real this_offset = offset_given ? fixed_offset / 100.0 : random_offset(0.004);
      real this_gate = gate_given ? gate : 4.0 + 4.0 * nrc_random::uniform();
      read_case(z, this_offset, this_gate, 1'b0, 0.0, $sformatf(
                "drawn %0d, zone %0d, %.4f %%, gate %.2f bits", i, z,
                100.0 * this_offset, this_gate));
    end

    // split sectors, whose resume finds 90 to 96 bits after B', so the bits
    // after its load reach into the sync window of the second mark
    use_mark(pattern, FloorBits / 2);
    for (int i = 0; i < splits; i++) begin
      real this_offset = offset_given ? fixed_offset / 100.0 : random_offset(0.004);
      real this_gate = gate_given ? gate : random_offset(8.0);
      real this_resync = resync_given ? resync : random_offset(8.0);
      read_case(z, this_offset, this_gate, 1'b1, this_resync, $sformatf(
                "split %0d, zone %0d, %.4f %%, gate %.2f bits, resync %.2f bits", i,
                z, 100.0 * this_offset, this_gate, this_resync));
    end

    $display("mark_floor: %0d sectors failed, least room %0d bits", sectors_failed, least_room);
    report_latency();
    if (sectors_failed > 0) fail_test($sformatf("%0d sectors failed", sectors_failed));
  endtask

endclass

// =============================================================================
// Room between the found index and the written mark
// =============================================================================
// The read gate rises at its latest allowed placement, 8 bits into the
// preamble, which puts the load closest to the mark. The mark is one that
// the bits after the load resemble, so the data must also arrive in place.
class nrc_test_mark_room extends nrc_guard_test;

  localparam real LatestGate = 8.0;
  localparam real Offset     = 0.004;
  localparam int  RoomBits   = 512;

  virtual task body();
    int  repeats = 2;
    int  worst_room = 1 << 30;
    int  worst_zone = -1;
    real signs[2] = '{1.0, -1.0};

    void'($value$plusargs("room_repeats=%d", repeats));
    tolerate_errors = $test$plusargs("keep_going");
    setup_loops();
    env.scoreboard.check_latency = 1'b1;
    preset_on_read = 1'b1;
    sector_bits    = RoomBits;
    sync_pattern   = ProneMark;
    program_sync();

    for (int z = 0; z < Zones; z++) begin
      int least = 1 << 30;
      env.wait_quiet();
      select_loop_zone(z);
      foreach (signs[s]) begin
        for (int r = 0; r < repeats; r++) begin
          nrc_sector_plan plan;
          int             rooms[$];
          string          what;
          env.wait_quiet();
          plan = loop_plan(ExpectGood, signs[s] * Offset, LatestGate);
          plan.writer = new_writer(RoomBits);
          what = $sformatf("zone %0d, %.1f %%, sector %0d", z, 100.0 * signs[s] * Offset,
                           r);
          read_placed(plan, what, rooms);
          if (rooms[0] < least) least = rooms[0];
        end
      end
      $display("mark_room: zone %2d, least room %0d bits", z, least);
      if (least < worst_room) begin
        worst_room = least;
        worst_zone = z;
      end
      if (least < MarkGuard)
        fail_test($sformatf("zone %0d: mark %0d bits after the found index, below %0d", z, least,
                            MarkGuard));
    end

    $display("mark_room: least room %0d bits, in zone %0d", worst_room, worst_zone);
    report_latency();
    if (sectors_failed > 0) fail_test($sformatf("%0d sectors failed", sectors_failed));
  endtask

endclass

// =============================================================================
// Registry
// =============================================================================
function automatic nrc_test_base create_guard_test(string name);
  nrc_test_held_far   held_far;
  nrc_test_mark_floor mark_floor;
  nrc_test_mark_room  mark_room;
  case (name)
    "held_far": begin
      held_far = new();
      return held_far;
    end
    "mark_floor": begin
      mark_floor = new();
      return mark_floor;
    end
    "mark_room": begin
      mark_room = new();
      return mark_room;
    end
    default: return null;
  endcase
endfunction
