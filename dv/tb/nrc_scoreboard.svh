// =============================================================================
// nrc_scoreboard.svh : data-stream beats against the reference model
// =============================================================================

// One packet as delivered on the data stream
class nrc_packet;
  bit         data      [$];

  int         beats;
  logic [7:0] last_keep;
  bit         bad;
  int         cause;
  bit         overflow;
endclass

class nrc_scoreboard;

  nrc_model      model;

  // delivered, not yet compared
  nrc_dut_beat_t pending           [$];

  // rules in force, and beats left unchecked for a run against the written
  // data alone
  bit            model_off;
  bit            allow_overflow;
  // beats set aside for the test to compare, delivered and expected
  bit            collect_only;
  nrc_dut_beat_t collected         [$];
  nrc_exp_beat_t collected_model   [$];
  bit            check_latency;
  // words a sector read with the previous zone's larger delay may add
  int            latency_allowance;
  int            zone;

  // delivered packets
  nrc_packet     packets           [$];
  nrc_packet     open_packet;

  // beats of the model packet consumed, and whether the rest was replaced
  longint        beats_compared;
  int            model_beat_index;
  bit            skip_model_packet;
  int            latency_max[int];

  function new(nrc_model model);
    this.model = model;
  endfunction

  // Called at a core reset. Every beat delivered so far has been compared,
  // and the model of the old run is dropped with the packet cut short.
  function void restart(nrc_model model);
    if (pending.size() != 0) fail_test($sformatf("%0d beats ahead of the model", pending.size()));
    this.model        = model;
    open_packet       = null;
    model_beat_index  = 0;
    skip_model_packet = 1'b0;
  endfunction

  // ===========================================================================
  // Delivered beats
  // ===========================================================================
  function void add(nrc_dut_beat_t beat);
    if (open_packet == null) begin
      if (!beat.sop) fail_test($sformatf("no SOP on the first beat at word %0d", beat.word));
      open_packet = new();
    end else if (beat.sop) begin
      fail_test($sformatf("SOP inside a packet at word %0d", beat.word));
    end

    for (int lane = 0; lane < Lanes; lane++) begin
      if (beat.keep[lane]) begin
        open_packet.data.push_back(beat.data[8*lane+7]);
      end
    end
    open_packet.beats++;

    if (beat.last) begin
      open_packet.last_keep = beat.keep;
      open_packet.bad = beat.bad;
      open_packet.cause = int'(beat.cause);
      open_packet.overflow = is_overflow_end(beat);
      packets.push_back(open_packet);
      open_packet = null;
    end

    pending.push_back(beat);
    compare();
  endfunction

  // ===========================================================================
  // Comparison
  // ===========================================================================
  static function string describe(logic [63:0] data, logic [7:0] keep, bit sop, bit last, bit bad,
                                  logic [2:0] cause);
    string flags = $sformatf("sop %0d last %0d bad %0d cause %0d", sop, last, bad, cause);
    return $sformatf("keep %02x %s data %016x", keep, flags, data);
  endfunction

  function bit is_overflow_end(nrc_dut_beat_t beat);
    return beat.keep == 8'h00 && beat.last && beat.bad && beat.cause == 3'(nrc_pkg::CauseOverflow);
  endfunction

  function void check_beat(nrc_dut_beat_t got, nrc_exp_beat_t want);
    bit mismatch = got.keep != want.keep || got.last != want.last || got.sop != want.sop
        || got.bad != want.bad || got.cause != want.cause;
    for (int lane = 0; lane < Lanes; lane++) begin
      if (want.keep[lane] && got.data[8*lane+:8] !== want.data[8*lane+:8]) mismatch = 1'b1;
    end

    if (mismatch) begin
      string got_text = describe(got.data, got.keep, got.sop, got.last, got.bad, got.cause);
      string want_text = describe(want.data, want.keep, want.sop, want.last, want.bad, want.cause);
      string where = $sformatf("beat %0d at word %0d", beats_compared, got.word);
      fail_test($sformatf("%s: got %s, expected %s", where, got_text, want_text));
    end

    // latency from the ADC word that produced each bit, which the delay line
    // has held for D_u words
    for (int lane = 0; lane < Lanes; lane++) begin
      if (want.keep[lane]) begin
        int latency = int'(got.word - want.word[lane]);
        if (check_latency) begin
          if (!latency_max.exists(zone) || latency > latency_max[zone]) latency_max[zone] = latency;
          if (latency > LatencyLimit + latency_allowance)
            fail_test($sformatf(
                      "beat %0d lane %0d (keep %02x last %0d, word %0d): latency %0d",
                      beats_compared,
                      lane,
                      got.keep,
                      got.last,
                      got.word,
                      latency
                      ));
        end
      end
    end
  endfunction

  // Compare as far as both sides allow. The model packet of an overflowed
  // packet is consumed up to its last beat once the end beat is seen.
  function void compare();
    if (collect_only) begin
      while (pending.size() > 0) collected.push_back(pending.pop_front());
      while (model.beats.size() > 0) collected_model.push_back(model.beats.pop_front());
      return;
    end
    if (model_off) begin
      pending.delete();
      model.beats.delete();
      return;
    end
    forever begin
      if (skip_model_packet) begin
        nrc_exp_beat_t dropped;
        if (model.beats.size() == 0) return;
        dropped = model.beats.pop_front();
        if (dropped.last) begin
          skip_model_packet = 1'b0;
          model_beat_index  = 0;
        end
        continue;
      end

      if (pending.size() == 0) return;

      if (allow_overflow && is_overflow_end(pending[0])) begin
        nrc_dut_beat_t got = pending.pop_front();
        if (got.sop != (model_beat_index == 0))
          fail_test($sformatf("overflow end SOP %0d after %0d beats", got.sop, model_beat_index));
        beats_compared++;
        skip_model_packet = 1'b1;
        continue;
      end

      if (model.beats.size() == 0) return;
      begin
        nrc_dut_beat_t got = pending.pop_front();
        nrc_exp_beat_t want = model.beats.pop_front();
        check_beat(got, want);
        beats_compared++;
        model_beat_index = want.last ? 0 : model_beat_index + 1;
      end
    end
  endfunction

  // ===========================================================================
  // End of run
  // ===========================================================================
  function void final_check();
    compare();
    if (pending.size() != 0) fail_test($sformatf("%0d beats not in the model", pending.size()));
    if (skip_model_packet) fail_test("the model never ended the packet cut by an overflow");
    if (model.beats.size() != 0) fail_test($sformatf("%0d beats missing", model.beats.size()));
    if (open_packet != null) fail_test("a packet was left without TLAST");
  endfunction

endclass
