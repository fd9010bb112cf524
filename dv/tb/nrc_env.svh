// =============================================================================
// nrc_env.svh : testbench environment around one DUT
// =============================================================================

class nrc_env;

  virtual nrc_tb_if       vif;
  nrc_apb_driver          apb;
  nrc_axis_agent          axis;
  nrc_word_source         source;
  nrc_model               model;
  nrc_scoreboard          scoreboard;

  // word count, word 0 is the first after reset and word the latest captured
  bit                     release_pending;
  int                     edges_since_release;
  longint                 word;

  // observations per word
  logic             [7:0] last_code;
  bit                     code_seen;

  // NCO bits per slot whose word has the read gate high
  int                     bits_per_word[int];

  // CTRL.ZONE as written, the packet count when the model was made, and the
  // number of packets whose attempts started before the last zone change
  int                     ctrl_zone;
  int                     packets_base;
  longint                 zone_changed_at;

  // per-word observables kept by every new model
  bit                     log_words;

  // one ADC sample of poke_word set to the extreme of the other sign, and
  // the AFE gain held while vga_code_o moves
  longint                 poke_word         = -1;
  int                     poke_lane;
  bit                     afe_held;

  function new(virtual nrc_tb_if vif);
    this.vif   = vif;
    apb        = new(vif);
    axis       = new(vif);
    source     = new();
    model      = new();
    scoreboard = new(model);
    word       = -1;
  endfunction

  // ===========================================================================
  // Word clock
  // ===========================================================================
  // Both resets fall before the first clock edge, as at power-on.
  task start();
    vif.rst_n        = 1'b1;
    vif.preset_n     = 1'b1;
    vif.adc_data     = '0;
    vif.read_gate    = 1'b0;
    vif.servo_gate   = 1'b0;
    vif.tready       = 1'b1;
    vif.servo_tready = 1'b1;
    apb.idle();
    #100ps;
    vif.rst_n    = 1'b0;
    vif.preset_n = 1'b0;
    fork
      word_loop();
    join_none
  endtask

  // Inputs for edge k are driven at the falling edge before it, in one
  // process, so that the beat seen here is the one edge k accepts.
  task word_loop();
    forever begin
      logic          [47:0] adc;
      bit                   read_gate;
      bit                   servo_gate;
      longint               bits_before;
      int                   produced;
      nrc_dut_beat_t        beat;

      @(negedge vif.clk);
      if (release_pending) begin
        vif.rst_n = 1'b1;
        release_pending = 1'b0;
        edges_since_release = -1;
      end

      if (!vif.rst_n) begin
        drive_quiet();
        if (vif.tvalid) fail_test("TVALID high while rst_ni is low");
        continue;
      end

      // the logic leaves reset after edge r + 1, word 0 is captured at r + 2
      edges_since_release++;
      if (edges_since_release < 2) begin
        drive_quiet();
        if (vif.tvalid) fail_test("TVALID high before the core left reset");
        if (vif.vga_code != 8'd128) fail_test("vga_code_o left 128 before the core left reset");
        continue;
      end
      word = edges_since_release - 2;

      // VGA code shown after edge word - 1
      if (!afe_held && (!code_seen || vif.vga_code != last_code)) begin
        source.afe.set_code(word - 1, vif.vga_code);
        last_code = vif.vga_code;
        code_seen = 1'b1;
      end

      source.next(word, adc, read_gate, servo_gate);
      if (word == poke_word) adc[6*poke_lane+:6] = adc[6*poke_lane+5] ? 6'sd31 : -6'sd32;
      vif.adc_data   = adc;
      vif.read_gate  = read_gate;
      vif.servo_gate = servo_gate;
      axis.drive();

      if (axis.sample(word, beat)) scoreboard.add(beat);

      bits_before = model.bit_count();
      model.step(adc, read_gate, servo_gate);
      produced = int'(model.bit_count() - bits_before);
      if (model.slot_read_gate()) bits_per_word[produced]++;
      scoreboard.compare();
    end
  endtask

  function void drive_quiet();
    vif.adc_data   = '0;
    vif.read_gate  = 1'b0;
    vif.servo_gate = 1'b0;
    axis.drive();
  endfunction

  task wait_words(longint count);
    repeat (count) @(negedge vif.clk);
    #1ps;
  endtask

  // ===========================================================================
  // Resets
  // ===========================================================================
  function void core_reset_assert();
    vif.rst_n = 1'b0;
  endfunction

  // Release at the next falling edge of clk, with a fresh model, medium and
  // word count. Returns once the release has happened.
  task core_reset_release();
    source.restart();
    model = new();
    model.log_words = log_words;
    scoreboard.restart(model);
    ctrl_zone       = 0;
    packets_base    = scoreboard.packets.size();
    zone_changed_at = packets_base;
    code_seen       = 1'b0;
    release_pending = 1'b1;
    while (release_pending) @(negedge vif.clk);
  endtask

  // Release at once, wherever clk is in its cycle. The edge r that the
  // release precedes is the next rising edge, so the word count restarts
  // one step further on when clk is low. The caller keeps the release away
  // from clk edges.
  function void core_reset_release_now();
    source.restart();
    model = new();
    model.log_words = log_words;
    scoreboard.restart(model);
    ctrl_zone           = 0;
    packets_base        = scoreboard.packets.size();
    zone_changed_at     = packets_base;
    code_seen           = 1'b0;
    release_pending     = 1'b0;
    edges_since_release = vif.clk ? -1 : 0;
    vif.rst_n           = 1'b1;
  endfunction

  // ===========================================================================
  // Registers
  // ===========================================================================
  task reg_write(int unsigned addr, logic [31:0] data);
    bit err;
    if (!source.idle() || word - source.last_active < QuietWords)
      fail_test($sformatf("register write to 0x%03x while the input is not quiet", addr));
    apb.write(12'(addr), data, err);
    if (err) fail_test($sformatf("write of 0x%08x to 0x%03x returned PSLVERR", data, addr));
    model.reg_write(addr, data);
    if ((addr & 'hFFC) == nrc_off_ctrl()) note_zone(int'((data >> nrc_ctrl_zone_shift()) & 'hF));
  endtask

  // The attempts in flight at a zone change are those the model has started,
  // because both start on the same word.
  function void note_zone(int zone);
    if (zone != ctrl_zone) zone_changed_at = packets_base + model.attempts_started;
    ctrl_zone = zone;
  endfunction

  // STATUS.FREQ_VALID once the pipeline has drained: set by a packet without
  // BAD whose attempt started after the last change of zone, cleared by a bad
  // one and by a change of zone
  function bit expected_freq_valid();
    int count = scoreboard.packets.size();
    if (count <= zone_changed_at) return 1'b0;
    return !scoreboard.packets[count-1].bad;
  endfunction

  task reg_read(int unsigned addr, output logic [31:0] data);
    bit err;
    apb.read(12'(addr), data, err);
    if (err) fail_test($sformatf("read of 0x%03x returned PSLVERR", addr));
  endtask

  task reg_check(int unsigned addr, logic [31:0] expected, string what);
    logic [31:0] data;
    reg_read(addr, data);
    if (data !== expected)
      fail_test($sformatf("%s at 0x%03x: 0x%08x, not 0x%08x", what, addr, data, expected));
  endtask

  // Poll ID until the core-in-reset flag has cleared.
  task wait_apb_ready(int unsigned limit = 64);
    for (int unsigned i = 0; i < limit; i++) begin
      logic [31:0] data;
      bit          err;
      apb.read(12'(nrc_off_id()), data, err);
      if (!err) begin
        if (data !== 32'(nrc_id_value())) fail_test($sformatf("ID reads 0x%08x", data));
        return;
      end
    end
    fail_test("APB accesses still return PSLVERR long after reset");
  endtask

  // ===========================================================================
  // Waiting for the stream
  // ===========================================================================
  task wait_quiet(longint words = QuietWords);
    while (!source.idle()) wait_words(1);
    while (word - source.last_active < words) wait_words(1);
  endtask

  // Packets arrive, every beat is compared and nothing more follows.
  task wait_packets(int count, longint limit = 20000);
    longint waited = 0;
    wait_quiet();
    while (scoreboard.packets.size() < count) begin
      wait_words(1);
      if (++waited > limit)
        fail_test($sformatf("%0d of %0d packets arrived", scoreboard.packets.size(), count));
    end
    wait_words(200);
    if (scoreboard.packets.size() != count)
      fail_test($sformatf("%0d packets for %0d attempts", scoreboard.packets.size(), count));
    scoreboard.final_check();
  endtask

endclass
