// =============================================================================
// nrc_acq_front.sv : attempt starts and preamble search on captured words
// =============================================================================

`include "nrc_assert.svh"

module nrc_acq_front
  import nrc_pkg::*;
  import nrc_acq_pkg::*;
(
    input  logic                             clk_i,
    input  logic                             rst_ni,
    // captured word w in cycle c_w, its DC-free samples in c_w+1
    /* verilator lint_off UNUSEDSIGNAL */
    input  sideband_t                        sb_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  xd_word_t                         xd_word_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  cfg_t                             cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    // room for a whole attempt in the event queue, and for one that cannot split
    input  logic                             room_i,
    input  logic                             room_plain_i,
    // live equalizer taps
    input  tap_t        [          Taps-1:0] taps_i,
    // delay in use and the slot side taking a start
    input  logic        [    DelayWidth-1:0] delay_i,
    input  logic                             slot_start_i,
    input  logic        [AttemptIdWidth-1:0] slot_attempt_i,
    // loop state ahead of a load
    input  logic        [     StepWidth-1:0] base_step_i,
    input  logic signed [     FreqWidth-1:0] freq_i,
    // packets
    input  logic                             packet_done_i,
    input  logic                             packet_bad_i,
    // start on word w, the tag of every word and the settings for the slot side
    output logic                             start_o,
    output logic                             start_split_o,
    output word_tag_t                        tag_o,
    output attempt_t                         attempt_o,
    // gain
    output logic                             vga_load_o,
    output logic                             tone_err_valid_o,
    output logic signed [              15:0] tone_err_o,
    // search outcome and fit, in the cycle of the load slot
    output outcome_t                         outcome_o,
    output fit_result_t                      fit_o,
    output logic                             freq_valid_o
);

  localparam int unsigned ProductWidth = StepWidth + PresetWidth;
  localparam int unsigned StepSumWidth = StepWidth + 2;
  localparam int unsigned Epochs = 1 << EpochWidth;
  localparam int unsigned RunWidth = WinCountWidth;
  localparam int unsigned ToneErrWidth = 16;
  localparam int unsigned ToneDiffWidth = MagWidth + 1;
  localparam int unsigned ToneProductWidth = ToneDiffWidth + 9;
  localparam int unsigned OutcomeDelay = 3;  // window result in c_E+9, load slot E+12

  typedef enum logic [2:0] {
    FrontIdle   = 3'd0,
    FrontSearch = 3'd1,
    FrontWait   = 3'd2,  // last window fed, outcome pending
    FrontRun    = 3'd3,  // found, or preset mode
    FrontWedge  = 3'd4,
    FrontDone   = 3'd5   // timed out, waiting for the read gate to fall
  } front_state_e;

  typedef struct packed {
    logic [EpochWidth-1:0]     epoch;
    logic [AttemptIdWidth-1:0] attempt;
    logic                      lead;     // first window of its search
    logic                      timeout;
    logic [7:0]                index;    // window number in its search
  } window_tag_t;

  function automatic logic [StepWidth-1:0] clamp_step(logic signed [StepSumWidth-1:0] step);
    if (step < $signed(StepSumWidth'(StepMin))) begin
      return StepMin;
    end else if (step > $signed(StepSumWidth'(StepMax))) begin
      return StepMax;
    end
    return StepWidth'(step);
  endfunction

  function automatic logic [WinCountWidth-1:0] window_count(logic [WinCountWidth-1:0] count);
    return (count < WinCountWidth'(2)) ? WinCountWidth'(2) : count;
  endfunction

  function automatic logic [RefineWidth-1:0] refine_count(logic [RefineWidth-1:0] count);
    return (count > RefineWidth'(RefineMax)) ? RefineWidth'(RefineMax) : count;
  endfunction

  // ===========================================================================
  // Zone step and preset phase
  // ===========================================================================
  logic [  StepWidth-1:0] zone_step_q;
  logic [PresetWidth-1:0] phase_preset_q;
  logic [  StepWidth-1:0] load_phase_d;
  logic [  StepWidth-1:0] load_step_q;
  logic [  StepWidth-1:0] load_phase_q;

  // Clamp before the multiply so that the preset phase stays below the step
  assign load_phase_d = StepWidth'((ProductWidth'(phase_preset_q) * ProductWidth'(zone_step_q)) >>
                                   PresetWidth);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      zone_step_q    <= StepMin;
      phase_preset_q <= '0;
      load_step_q    <= StepMin;
      load_phase_q   <= '0;
    end else begin
      zone_step_q    <= clamp_step(StepSumWidth'(cfg_i.zone_step));
      phase_preset_q <= cfg_i.phase_preset;
      load_step_q    <= zone_step_q;
      load_phase_q   <= load_phase_d;
    end
  end

  // ===========================================================================
  // Zone changes
  // ===========================================================================
  // The load step and preset phase reach their registers two cycles after a
  // write, and the NCO needs the load step stable for the cycle before a
  // start without delay. A start therefore waits out the word of a change
  // and the two words after it. The change is taken from the register
  // file's flag, and the split test of a start reads the registered sector
  // fields, which keeps both comparators off the start path.
  localparam int unsigned HoldWords = 3;

  typedef struct packed {
    logic [ZoneWidth-1:0]     zone;
    logic [PresetWidth-1:0]   phase_preset;
    logic [StepWidth-1:0]     step;
    logic [VgaWidth-1:0]      vga;
    logic                     win32;
    logic [WinCountWidth-1:0] win_count;
    logic [WinCountWidth-1:0] res_count;
    logic [DelayWidth-1:0]    delay;
    logic [RefineWidth-1:0]   refine;
    logic [ToneWidth-1:0]     tone_inc;
    loop_gain_t               acq_gain;
    loop_gain_t               trk_gain;
    logic [MagWidth-1:0]      pre_thresh;
    logic [MagWidth-1:0]      tone_target;
    logic [SectorWidth-1:0]   sector_bits;
    logic [SectorWidth-1:0]   split_bits;
  } zone_fields_t;

  zone_fields_t                 zone_fields;
  zone_fields_t                 zone_fields_q;
  logic                         fields_seen_q;
  logic                         zone_change;
  logic         [HoldWords-2:0] zone_change_q;
  logic                         zone_hold;

  assign zone_fields = '{
          zone: cfg_i.zone,
          phase_preset: cfg_i.phase_preset,
          step: cfg_i.zone_step,
          vga: cfg_i.zone_vga,
          win32: cfg_i.zone_win32,
          win_count: cfg_i.zone_win_count,
          res_count: cfg_i.zone_res_count,
          delay: cfg_i.zone_delay,
          refine: cfg_i.zone_refine,
          tone_inc: cfg_i.zone_tone_inc,
          acq_gain: cfg_i.zone_acq_gain,
          trk_gain: cfg_i.zone_trk_gain,
          pre_thresh: cfg_i.zone_pre_thresh,
          tone_target: cfg_i.zone_tone_target,
          sector_bits: cfg_i.sector_bits,
          split_bits: cfg_i.split_bits
      };
  // The first cycle out of reset counts as a change
  assign zone_change = !fields_seen_q || cfg_i.zone_change;
  assign zone_hold = zone_change || (|zone_change_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      zone_fields_q <= '0;
      fields_seen_q <= 1'b0;
      zone_change_q <= '0;
    end else begin
      zone_fields_q <= zone_fields;
      fields_seen_q <= 1'b1;
      zone_change_q <= {zone_change_q[HoldWords-3:0], zone_change};
    end
  end

  // The copy of the fields is kept for this check only
  `NRC_ASSERT(ZoneChangeFlag_A,
              !fields_seen_q || (cfg_i.zone_change == (zone_fields != zone_fields_q)))

  // ===========================================================================
  // Frequency-valid flag
  // ===========================================================================
  // Packets complete one per attempt and in attempt order. A zone change
  // marks every attempt still waiting for its packet as stale, and the packet
  // of a stale attempt leaves the flag clear even when it is good.
  localparam int unsigned PendingWidth = $clog2(FlightLimit + 2);

  logic [   ZoneWidth-1:0] zone_q;
  logic                    zone_switch;
  logic [PendingWidth-1:0] pending_q;
  logic [PendingWidth-1:0] pending_left;
  logic [PendingWidth-1:0] stale_q;
  logic                    freq_valid_q;
  logic                    start;

  assign zone_switch  = (cfg_i.zone != zone_q);
  assign pending_left = pending_q - PendingWidth'(packet_done_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      zone_q       <= '0;
      pending_q    <= '0;
      stale_q      <= '0;
      freq_valid_q <= 1'b0;
    end else begin
      zone_q    <= cfg_i.zone;
      pending_q <= pending_left + PendingWidth'(start);

      if (zone_switch) begin
        stale_q <= pending_left;
      end else if (packet_done_i && (stale_q != '0)) begin
        stale_q <= stale_q - 1'b1;
      end

      if (zone_switch || (packet_done_i && packet_bad_i)) begin
        freq_valid_q <= 1'b0;
      end else if (packet_done_i && (stale_q == '0)) begin
        freq_valid_q <= 1'b1;
      end
    end
  end

  `NRC_ASSERT(PendingInRange_A, pending_q <= PendingWidth'(FlightLimit))
  `NRC_ASSERT(PacketOfPendingAttempt_A, packet_done_i |-> (pending_q != '0))
  `NRC_ASSERT(StaleWithinPending_A, stale_q <= pending_q)
  `NRC_ASSERT(NoStartOnZoneSwitch_A, !(start_o && zone_switch))
  `NRC_ASSERT(ValidWithoutStale_A, freq_valid_q |-> (stale_q == '0))

  assign freq_valid_o = freq_valid_q;

  // ===========================================================================
  // Window results
  // ===========================================================================
  logic                              window_valid;
  logic         [      MagWidth-1:0] window_mag;
  window_tag_t                       window_tag;
  front_state_e                      state_q;
  logic         [    EpochWidth-1:0] epoch_q;
  logic         [AttemptIdWidth-1:0] attempt_q;
  logic         [      RunWidth-1:0] run_q;
  logic         [      RunWidth-1:0] run_d;
  logic         [      RunWidth-1:0] run_prev_q;
  logic         [      RunWidth-1:0] run_prev_d;
  logic         [        Epochs-1:0] detected_q;
  logic         [ WinCountWidth-1:0] win_count_q;
  logic         [ WinCountWidth-1:0] win_count_prev_q;
  logic         [      MagWidth-1:0] pre_thresh_q;
  logic         [      MagWidth-1:0] tone_target_q;
  logic         [      MagWidth-1:0] search_thresh_q;
  logic         [      MagWidth-1:0] prev_thresh_q;
  logic         [      MagWidth-1:0] search_target_q;
  logic         [      MagWidth-1:0] prev_target_q;
  logic                              window_current;
  logic                              window_previous;
  logic                              window_live;
  logic         [      RunWidth-1:0] window_run;
  logic         [ WinCountWidth-1:0] window_need;
  logic                              hit;
  logic                              detect;
  logic                              timeout;
  logic         [   RefineWidth-1:0] search_refine_q;
  logic         [   RefineWidth-1:0] prev_refine_q;
  logic                              refine_feed;

  // A search entry leaves the windows of the previous search in flight. Their
  // run and window count are kept, so that a find still reaches its load slot
  // when the previous attempt has not ended there.
  assign window_current = window_valid && (window_tag.epoch == epoch_q);
  assign window_previous = window_valid && (window_tag.epoch == EpochWidth'(epoch_q - 1'b1));
  assign window_live = window_current || window_previous;
  assign window_run = window_previous ? run_prev_q : run_q;
  assign window_need = window_previous ? win_count_prev_q : win_count_q;
  // A window of the search before the previous one belongs to the attempt of
  // the previous search (see the late wedge below), so it takes its settings.
  assign hit = window_current ? (window_mag >= search_thresh_q) : (window_mag >= prev_thresh_q);
  assign detect      = window_live && hit && !detected_q[window_tag.epoch] &&
                       (window_run == RunWidth'(window_need - 1'b1));

  always_comb begin
    run_d      = run_q;
    run_prev_d = run_prev_q;
    if (window_current) begin
      run_d = !hit ? '0 : (run_q != '1) ? run_q + 1'b1 : run_q;
    end
    if (window_previous) begin
      run_prev_d = !hit ? '0 : (run_prev_q != '1) ? run_prev_q + 1'b1 : run_prev_q;
    end
  end

  assign timeout = window_valid && window_tag.timeout && !detect && !detected_q[window_tag.epoch];

  // ===========================================================================
  // Attempt decision
  // ===========================================================================
  logic                             armed_q;
  logic                             preset_q;
  logic                             split_used_q;
  logic                             win32_q;
  logic                             search_win32_q;
  logic                             prev_win32_q;
  logic         [    ToneWidth-1:0] tone_inc_q;
  logic         [WinCountWidth-1:0] res_count_q;
  attempt_t                         attempt_q_settings;
  logic                             read_low;
  logic                             servo_high;
  logic                             can_split;
  logic                             spaced;
  logic                             start_spaced;
  logic                             flight_full;
  logic                             cut;
  logic                             end_low;
  logic                             start_split_q;
  logic                             room;
  logic                             resume;
  logic                             tag_start;
  logic                             tag_resume;
  logic                             fresh;
  logic                             search_entry;
  logic                             feed;
  logic                             timeout_window;
  logic                             before_load;
  logic                             wedge_early_q;
  logic                             timeout_void;
  logic                             timeout_end;
  logic                             late_result;
  logic                             late_timeout;
  logic                             late_resume_q;
  logic                             late_resume_d;
  logic                             late_void;
  front_state_e                     state_d;
  attempt_t                         attempt_live;

  assign read_low = !sb_i.read_gate;
  assign servo_high = sb_i.servo_gate;
  assign end_low = read_low || cut;
  assign can_split  = !split_used_q && (attempt_q_settings.split_bits != '0) &&
                      (attempt_q_settings.split_bits < attempt_q_settings.sector_bits);
  assign room = start_split_q ? room_i : room_plain_i;

  // A read-gate fall ends any attempt, so a start needs only the armed flag
  assign start = armed_q && sb_i.read_gate && !servo_high && room && start_spaced && !zone_hold &&
                 !flight_full;
  assign fresh = cfg_i.preset_on_read || !freq_valid_q;

  // Split test of the next start, from the sector fields after this edge
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_split_q <= 1'b0;
    end else begin
      start_split_q <= (zone_fields.split_bits != '0) &&
                       (zone_fields.split_bits < zone_fields.sector_bits);
    end
  end

  always_comb begin
    state_d      = state_q;
    search_entry = 1'b0;
    resume       = 1'b0;
    timeout_void = 1'b0;
    timeout_end  = 1'b0;

    if (start) begin
      state_d      = cfg_i.preset_mode ? FrontRun : FrontSearch;
      search_entry = !cfg_i.preset_mode;
    end else begin
      unique case (state_q)
        FrontSearch, FrontWait, FrontRun: begin
          if (end_low) begin
            state_d = FrontIdle;
          end else if (servo_high) begin
            state_d = can_split ? FrontWedge : FrontIdle;
          end
        end
        FrontWedge: begin
          if (end_low) begin
            state_d = FrontIdle;
          end else if (!servo_high && spaced) begin
            state_d      = preset_q ? FrontRun : FrontSearch;
            search_entry = !preset_q;
            resume       = 1'b1;
          end
        end
        // A timeout is seen up to three words before its load slot. A wedge
        // that reaches the slots by then still suspends the attempt.
        FrontDone: begin
          if (read_low) begin
            state_d = FrontIdle;
          end else if (servo_high && can_split && before_load) begin
            state_d = FrontWedge;
          end
        end
        default: state_d = FrontIdle;
      endcase

      // A timeout is dropped when its search was suspended by a wedge whose
      // slot comes no later than the timeout's own.
      if ((state_q == FrontWedge) || window_previous || search_entry) begin
        timeout_void = wedge_early_q;
      end else begin
        timeout_void = (state_d == FrontWedge) && before_load;
      end
      timeout_end = timeout && (window_tag.attempt == attempt_q) && (state_d != FrontIdle) &&
                    !timeout_void;

      // search outcomes of this attempt
      if (detect && window_current && (state_d inside {FrontSearch, FrontWait}) && !search_entry)
      begin
        state_d = FrontRun;
      end else if (timeout_end) begin
        state_d = FrontDone;
      end
    end

    if (feed && timeout_window && (state_d == FrontSearch)) begin
      state_d = FrontWait;
    end
  end

  // ---------------------------------------------------------------------------
  // Late wedge
  // ---------------------------------------------------------------------------
  // A wedge that rises after the load word of the last window, before that
  // window's result, suspends the attempt only when the search finds. It is
  // taken as a wedge and may resume, but the resume holds no start until a
  // find confirms it. A timeout voids the resumed search and restores the
  // spacing, so such a wedge leaves no trace, as in the slot part, which
  // applies the timeout first. A start ahead of the result, not in its
  // cycle, also voids the resumed search, and the previous search then ends
  // by its timeout because its windows are two searches old.
  logic                  wedge_late_q;
  logic [EpochWidth-1:0] late_epoch_q;

  assign late_result   = wedge_late_q && window_valid && (window_tag.epoch == late_epoch_q) &&
                         (detect || timeout);
  assign late_timeout = late_result && timeout;
  assign late_void     = (late_timeout && (late_resume_q || tag_resume)) ||
                         (tag_start && late_resume_q && !late_result);
  assign late_resume_d = !tag_start && !late_result &&
                         (late_resume_q || (tag_resume && wedge_late_q));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wedge_late_q  <= 1'b0;
      late_epoch_q  <= '0;
      late_resume_q <= 1'b0;
    end else begin
      late_resume_q <= late_resume_d;
      if (tag_start || late_result) begin
        wedge_late_q <= 1'b0;
      end else if ((state_q == FrontWait) && (state_d == FrontWedge) && !before_load &&
                   !(detect && window_current)) begin
        wedge_late_q <= 1'b1;
        late_epoch_q <= epoch_q;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Spacing of starts and resumes
  // ---------------------------------------------------------------------------
  // The fit keeps the settings of one previous search only, so a search
  // begins at least EntrySpacing words after the one before it. A resume
  // after a late wedge holds no start until its wedge is confirmed.
  localparam int unsigned SpacingWidth = $clog2(EntrySpacing + 1);

  logic [SpacingWidth-1:0] since_entry_q;
  logic [SpacingWidth-1:0] since_entry_d;

  assign spaced       = (since_entry_q == SpacingWidth'(EntrySpacing));
  assign start_spaced = spaced || late_resume_q;

  always_comb begin
    since_entry_d = since_entry_q;
    if (tag_start) begin
      since_entry_d = SpacingWidth'(1);
    end else if (late_timeout && (late_resume_q || tag_resume)) begin
      since_entry_d = SpacingWidth'(EntrySpacing);
    end else if (tag_resume) begin
      since_entry_d = SpacingWidth'(1);
    end else if (!spaced) begin
      since_entry_d = since_entry_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      since_entry_q <= SpacingWidth'(EntrySpacing);
    end else begin
      since_entry_q <= since_entry_d;
    end
  end

  // ---------------------------------------------------------------------------
  // Attempt length
  // ---------------------------------------------------------------------------
  // An attempt that is still open 2^19 words after its start ends as if the
  // read gate had fallen, which bounds the spread of the framer's indices.
  localparam int unsigned AgeWidth = AttemptWordsLog2 + 1;
  localparam logic [AgeWidth-1:0] AgeLimit = AgeWidth'(1) << AttemptWordsLog2;

  logic [AgeWidth-1:0] age_q;

  assign cut = (age_q == AgeLimit) && (state_q inside {FrontSearch, FrontWait, FrontRun, FrontWedge});

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      age_q <= AgeLimit;
    end else if (start) begin
      age_q <= AgeWidth'(1);
    end else if (age_q != AgeLimit) begin
      age_q <= age_q + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Attempts in flight
  // ---------------------------------------------------------------------------
  // Each attempt leaves an entry at the first read-gate low after its start,
  // and the entry counts for FlightWords words. A start needs fewer than
  // FlightLimit entries, so the framer never runs out of records.
  localparam int unsigned ClockWidth = $clog2(FlightWords) + 1;
  localparam int unsigned FlightDepth = FlightLimit;
  localparam int unsigned FlightPtrWidth = $clog2(FlightDepth);
  localparam int unsigned FlightCountWidth = $clog2(FlightDepth + 1);

  logic [      ClockWidth-1:0] word_clock_q;
  logic [      ClockWidth-1:0] expiry_q       [FlightDepth];
  logic [  FlightPtrWidth-1:0] flight_head_q;
  logic [  FlightPtrWidth-1:0] flight_tail_q;
  logic [FlightCountWidth-1:0] flight_count_q;
  logic                        open_q;
  logic                        flight_push;
  logic                        flight_pop;

  logic [  FlightPtrWidth-1:0] flight_head_d;
  logic [FlightCountWidth-1:0] flight_count_d;
  logic [      ClockWidth-1:0] head_expiry_d;
  logic                        flight_full_d;

  assign flight_push = open_q && read_low;
  assign flight_pop = (flight_count_q != '0) && (expiry_q[flight_head_q] == word_clock_q);
  assign flight_full = (flight_count_q == FlightCountWidth'(FlightLimit)) && !flight_pop;

  // The same flag one word ahead, for the start copy below
  assign flight_head_d = flight_head_q + FlightPtrWidth'(flight_pop);
  assign flight_count_d = flight_count_q + FlightCountWidth'(flight_push) -
                          FlightCountWidth'(flight_pop);
  assign head_expiry_d  = (flight_push && (flight_tail_q == flight_head_d)) ?
                          word_clock_q + ClockWidth'(FlightWords + 1) : expiry_q[flight_head_d];
  assign flight_full_d  = (flight_count_d == FlightCountWidth'(FlightLimit)) &&
                          !((flight_count_d != '0) && (head_expiry_d == word_clock_q + 1'b1));

  always_ff @(posedge clk_i) begin
    if (flight_push) begin
      expiry_q[flight_tail_q] <= word_clock_q + ClockWidth'(FlightWords + 1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      word_clock_q   <= '0;
      flight_head_q  <= '0;
      flight_tail_q  <= '0;
      flight_count_q <= '0;
      open_q         <= 1'b0;
    end else begin
      word_clock_q   <= word_clock_q + 1'b1;
      flight_count_q <= flight_count_d;
      flight_head_q  <= flight_head_d;
      if (flight_push) begin
        flight_tail_q <= flight_tail_q + 1'b1;
      end
      if (start) begin
        open_q <= 1'b1;
      end else if (read_low) begin
        open_q <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Start for the tag and the ports
  // ---------------------------------------------------------------------------
  // The start enables several hundred flops, and its buffer tree would lie
  // on the path through the delay line and the slot part to the NCO. The tag
  // and the ports therefore take a copy whose terms known a word ahead come
  // from one flop, leaving the gates, the room and the zone-change flag of
  // the current word in series. The copy equals the start in every cycle.
  logic start_ready_q;
  logic tag_entry;

  assign tag_start  = start_ready_q && sb_i.read_gate && !servo_high && room && !zone_change;
  assign tag_resume = (state_q == FrontWedge) && !end_low && !servo_high && spaced;
  assign tag_entry  = (tag_start && !cfg_i.preset_mode) || (tag_resume && !preset_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_ready_q <= 1'b0;
    end else begin
      start_ready_q <= (armed_q || read_low) && !tag_start &&
                       ((since_entry_d == SpacingWidth'(EntrySpacing)) || late_resume_d) &&
                       !(|{zone_change_q[HoldWords-3:0], zone_change}) && !flight_full_d;
    end
  end

  // ---------------------------------------------------------------------------
  // Settings
  // ---------------------------------------------------------------------------
  // Settings for the slot side, latched while its start is still in the line
  always_comb begin
    attempt_live              = '0;
    attempt_live.sector_bits  = cfg_i.sector_bits;
    attempt_live.split_bits   = cfg_i.split_bits;
    attempt_live.sync         = cfg_i.sync;
    attempt_live.zone_step    = load_step_q;
    attempt_live.preset_phase = load_phase_q;
    attempt_live.acq_gain     = cfg_i.zone_acq_gain;
    attempt_live.trk_gain     = cfg_i.zone_trk_gain;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q            <= FrontIdle;
      armed_q            <= 1'b0;
      preset_q           <= 1'b0;
      split_used_q       <= 1'b0;
      wedge_early_q      <= 1'b0;
      win32_q            <= 1'b0;
      search_win32_q     <= 1'b0;
      prev_win32_q       <= 1'b0;
      tone_inc_q         <= '0;
      pre_thresh_q       <= '0;
      tone_target_q      <= '0;
      search_thresh_q    <= '0;
      prev_thresh_q      <= '0;
      search_target_q    <= '0;
      prev_target_q      <= '0;
      res_count_q        <= WinCountWidth'(2);
      win_count_q        <= WinCountWidth'(2);
      win_count_prev_q   <= WinCountWidth'(2);
      search_refine_q    <= '0;
      prev_refine_q      <= '0;
      attempt_q_settings <= '0;
      epoch_q            <= '0;
      attempt_q          <= '0;
    end else begin
      state_q <= state_d;
      armed_q <= (armed_q || read_low) && !start;

      // The correlator takes the tone in the start cycle
      if (armed_q || read_low) begin
        win32_q       <= cfg_i.zone_win32;
        tone_inc_q    <= cfg_i.zone_tone_inc;
        pre_thresh_q  <= cfg_i.zone_pre_thresh;
        tone_target_q <= cfg_i.zone_tone_target;
      end

      if (start) begin
        preset_q           <= cfg_i.preset_mode;
        split_used_q       <= 1'b0;
        res_count_q        <= window_count(cfg_i.zone_res_count);
        attempt_q_settings <= attempt_live;
        attempt_q          <= attempt_q + 1'b1;
        search_win32_q     <= win32_q;
        search_thresh_q    <= pre_thresh_q;
        search_target_q    <= tone_target_q;
      end
      if ((state_q != FrontWedge) && (state_d == FrontWedge)) begin
        split_used_q  <= 1'b1;
        wedge_early_q <= before_load;
      end

      // Windows of the previous search may still be in flight after an entry
      if (search_entry) begin
        epoch_q          <= epoch_q + 1'b1;
        win_count_q      <= start ? window_count(cfg_i.zone_win_count) : res_count_q;
        win_count_prev_q <= win_count_q;
        search_refine_q  <= start ? refine_count(cfg_i.zone_refine) : '0;
        prev_refine_q    <= search_refine_q;
        prev_win32_q     <= search_win32_q;
        prev_thresh_q    <= search_thresh_q;
        prev_target_q    <= search_target_q;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Hand-off to the slot side
  // ---------------------------------------------------------------------------
  // Starts come at least EntrySpacing words apart and the delay line holds at
  // most DelayMax words, so two starts can wait for the slot side at once.
  logic                          older_valid_q;
  attempt_t                      older_q;
  logic     [AttemptIdWidth-1:0] older_id_q;
  logic                          newer_valid_q;
  logic                          slot_takes;
  logic                          same_cycle;

  assign slot_takes = slot_start_i && (older_valid_q || newer_valid_q);
  assign same_cycle = start && slot_start_i && (slot_attempt_i == tag_o.attempt);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      older_valid_q <= 1'b0;
      older_q       <= '0;
      older_id_q    <= '0;
      newer_valid_q <= 1'b0;
    end else begin
      if (start && !same_cycle && newer_valid_q && !(slot_takes && !older_valid_q)) begin
        older_valid_q <= 1'b1;
        older_q       <= attempt_q_settings;
        older_id_q    <= attempt_q;
      end else if (slot_takes && older_valid_q) begin
        older_valid_q <= 1'b0;
      end

      if (start) begin
        newer_valid_q <= !same_cycle;
      end else if (slot_takes && !older_valid_q) begin
        newer_valid_q <= 1'b0;
      end
    end
  end

  assign start_o = tag_start;
  assign start_split_o = start_split_q;
  assign attempt_o = older_valid_q ? older_q : newer_valid_q ? attempt_q_settings : attempt_live;
  assign vga_load_o = tag_start && (fresh || !cfg_i.agc_en);

  always_comb begin
    tag_o         = '0;
    tag_o.start   = tag_start;
    tag_o.resume  = tag_resume;
    tag_o.cut     = cut;
    tag_o.fresh   = fresh;
    tag_o.preset  = cfg_i.preset_mode;
    tag_o.epoch   = tag_entry ? epoch_q + 1'b1 : epoch_q;
    tag_o.attempt = tag_start ? attempt_q + 1'b1 : attempt_q;
  end

  // ===========================================================================
  // Windows of the search
  // ===========================================================================
  // The entry word may hold samples from before the preamble, so the first
  // window starts with the word after it.
  logic [1:0] win_pos_q;
  logic [7:0] windows_done_q;
  logic [7:0] window_limit;
  logic       win_first;
  logic       win_last;
  logic       win_lead;

  assign feed = ((state_q == FrontSearch) || refine_feed) && !start && !search_entry && !end_low &&
                !servo_high;
  assign win_first = (win_pos_q == 2'd0);
  assign win_last = (win_pos_q == (search_win32_q ? 2'd3 : 2'd1));
  assign win_lead = (windows_done_q == '0);
  assign window_limit = (cfg_i.pre_timeout == '0) ? 8'd1 : cfg_i.pre_timeout;
  assign timeout_window = win_last && ((windows_done_q + 8'd1) == window_limit);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      win_pos_q      <= '0;
      windows_done_q <= '0;
      run_q          <= '0;
      run_prev_q     <= '0;
      detected_q     <= '0;
    end else begin
      if (search_entry) begin
        win_pos_q      <= '0;
        windows_done_q <= '0;
      end else if (feed) begin
        win_pos_q <= win_last ? 2'd0 : win_pos_q + 2'd1;
        if (win_last) begin
          windows_done_q <= windows_done_q + 8'd1;
        end
      end

      // A window counts only in the search phase that formed it
      if (search_entry) begin
        run_q                    <= '0;
        run_prev_q               <= run_d;
        detected_q[epoch_q+1'b1] <= 1'b0;
      end else begin
        run_q      <= run_d;
        run_prev_q <= run_prev_d;
      end
      if (detect) begin
        detected_q[window_tag.epoch] <= 1'b1;
      end
      if (late_void) begin
        detected_q[late_epoch_q+1'b1] <= 1'b1;
      end
    end
  end

  // ===========================================================================
  // Refinement windows
  // ===========================================================================
  // A find with K refinement windows arms the refinement, and the next K
  // windows of its search must each hit. Any other window result disarms it.
  // A find of the current search keeps the feed going in FrontRun up to
  // window K after the finding window, within PRE_TIMEOUT windows.
  logic [RefineWidth-1:0] window_refine;
  logic                   refine_arm;
  logic                   refine_window;
  logic                   refine_last;
  logic                   refine_armed_q;
  logic [ EpochWidth-1:0] refine_epoch_q;
  logic [RefineWidth-1:0] refine_left_q;
  logic                   refine_feed_q;
  logic [            8:0] refine_stop_q;

  assign window_refine = window_current ? search_refine_q : prev_refine_q;
  assign refine_arm = detect && (window_refine != '0);
  assign refine_window = window_valid && refine_armed_q && (window_tag.epoch == refine_epoch_q) && hit;
  assign refine_last = refine_window && (refine_left_q == RefineWidth'(1));
  assign refine_feed   = (state_q == FrontRun) && refine_feed_q &&
                         ({1'b0, windows_done_q} <= refine_stop_q) && (windows_done_q < window_limit);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      refine_armed_q <= 1'b0;
      refine_epoch_q <= '0;
      refine_left_q  <= '0;
      refine_feed_q  <= 1'b0;
      refine_stop_q  <= '0;
    end else begin
      if (window_valid && refine_arm) begin
        refine_armed_q <= 1'b1;
        refine_epoch_q <= window_tag.epoch;
        refine_left_q  <= window_refine;
      end else if (refine_window && !refine_last) begin
        refine_left_q <= refine_left_q - 1'b1;
      end else if (window_valid) begin
        refine_armed_q <= 1'b0;
      end

      if (refine_arm && window_current && (state_d == FrontRun)) begin
        refine_feed_q <= 1'b1;
        refine_stop_q <= {1'b0, window_tag.index} + 9'(window_refine);
      end else if (state_d != FrontRun) begin
        refine_feed_q <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // Correlator and fit
  // ===========================================================================
  logic                  aux_valid;
  logic [  MagWidth-1:0] aux_x;
  logic [  MagWidth-1:0] aux_y;
  logic                  aux_ready;
  logic                  aux_result;
  logic [AngleWidth-1:0] window_angle;
  logic [AngleWidth-1:0] window_delta;
  logic [AngleWidth-1:0] window_theta;
  logic [AngleWidth-1:0] origin;
  logic                  fit_load;
  logic [DelayWidth-1:0] load_lead;

  assign load_lead = DelayWidth'(LoadLead) - delay_i;

  // Words up to the load slot of the last window
  logic [DelayWidth-1:0] load_wait_q;

  assign before_load = (load_wait_q != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_wait_q <= '0;
    end else if (feed && timeout_window && (state_q == FrontSearch)) begin
      load_wait_q <= load_lead;
    end else if (before_load) begin
      load_wait_q <= load_wait_q - 1'b1;
    end
  end

  // The fit works on the previous search's last windows for eight cycles
  // after an entry and takes that search's window size with them.
  localparam int unsigned FitDrainCycles = 8;
  localparam int unsigned FitDrainWidth = $clog2(FitDrainCycles + 1);

  logic [FitDrainWidth-1:0] fit_drain_q;
  logic                     fit_win32;

  assign fit_win32 = (fit_drain_q != '0) ? prev_win32_q : search_win32_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fit_drain_q <= '0;
    end else if (search_entry) begin
      fit_drain_q <= FitDrainWidth'(FitDrainCycles);
    end else if (fit_drain_q != '0) begin
      fit_drain_q <= fit_drain_q - 1'b1;
    end
  end

  nrc_correlator #(
      .TagWidth($bits(window_tag_t))
  ) u_correlator (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .word_valid_i  (feed),
      .search_first_i(search_entry),
      .window_first_i(win_first),
      .window_last_i (win_last),
      .tag_i         ({epoch_q, attempt_q, win_lead, timeout_window, windows_done_q}),
      .win32_i       (search_win32_q),
      .tone_inc_i    (tone_inc_q),
      .load_lead_i   (load_lead),
      .xd_word_i     (xd_word_i),
      .aux_valid_i   (aux_valid),
      .aux_x_i       (aux_x),
      .aux_y_i       (aux_y),
      .aux_ready_o   (aux_ready),
      .origin_i      (origin),
      .window_valid_o(window_valid),
      .aux_valid_o   (aux_result),
      .mag_o         (window_mag),
      .angle_o       (window_angle),
      .delta_o       (window_delta),
      .load_theta_o  (window_theta),
      .tag_o         (window_tag)
  );

  nrc_acq_fit u_fit (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .start_i        (start && !cfg_i.preset_mode),
      .entry_i        (search_entry),
      .target_coef_i  (cfg_i.target.coef),
      .taps_i         (taps_i),
      .phase_adj_i    (cfg_i.phase_adj),
      .aux_valid_o    (aux_valid),
      .aux_x_o        (aux_x),
      .aux_y_o        (aux_y),
      .aux_ready_i    (aux_ready),
      .aux_result_i   (aux_result),
      .win32_i        (fit_win32),
      .win_count_i    (win_count_q),
      .delay_i        (delay_i),
      .zone_step_i    (attempt_q_settings.zone_step),
      .freq_tol_i     (cfg_i.freq_tol),
      .base_step_i    (base_step_i),
      .freq_i         (freq_i),
      .origin_o       (origin),
      .window_valid_i (window_valid),
      .lead_i         (window_tag.lead),
      .mag_i          (window_mag),
      .angle_i        (window_angle),
      .delta_i        (window_delta),
      .load_theta_i   (window_theta),
      .detect_i       (detect),
      .refine_count_i (window_refine),
      .refine_armed_i (refine_armed_q),
      .refine_window_i(refine_window),
      .refine_last_i  (refine_last),
      .load_o         (fit_load),
      .step_o         (fit_o.step),
      .phase_o        (fit_o.phase),
      .freq_o         (fit_o.freq),
      .in_tol_o       (fit_o.in_tol),
      .refine_words_o (fit_o.refine_words),
      .kick_o         (fit_o.kick),
      .refine_freq_o  (fit_o.refine_freq),
      .refine_in_tol_o(fit_o.refine_in_tol),
      .held_freq_o    (fit_o.held_freq)
  );

  // ===========================================================================
  // Outcome at the load slot
  // ===========================================================================
  outcome_t outcome_q[OutcomeDelay];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int stage = 0; stage < OutcomeDelay; stage++) begin
        outcome_q[stage] <= '0;
      end
    end else begin
      outcome_q[0] <= '{
          find: detect,
          timeout: timeout,
          refine: refine_last,
          epoch: window_tag.epoch,
          mag: window_mag
      };
      for (int stage = 1; stage < OutcomeDelay; stage++) begin
        outcome_q[stage] <= outcome_q[stage-1];
      end
    end
  end

  assign outcome_o = outcome_q[OutcomeDelay-1];

  // ===========================================================================
  // Tone gain in Search
  // ===========================================================================
  // A window updates the gain when its magnitude passes the threshold and no
  // earlier window of its search completed the preamble. The update is
  // presented in cycle c_E+11, so A takes it at the twelfth edge.
  logic                               tone_window;
  logic                               tone_1_q;
  logic                               tone_2_q;
  logic signed [ToneProductWidth-1:0] tone_product_q;
  logic signed [ToneProductWidth-1:0] tone_term;
  logic signed [    ToneErrWidth-1:0] tone_err_q;
  logic signed [   ToneDiffWidth-1:0] tone_diff;
  logic signed [                 8:0] tone_mant;

  localparam logic signed [ToneProductWidth-1:0] ToneErrMax = (1 <<< (ToneErrWidth - 1)) - 1;
  localparam logic signed [ToneProductWidth-1:0] ToneErrMin = -(1 <<< (ToneErrWidth - 1));

  assign tone_window = window_valid && hit && !detected_q[window_tag.epoch] && cfg_i.agc_en;
  assign tone_diff   = ToneDiffWidth'(window_current ? search_target_q : prev_target_q) -
                       ToneDiffWidth'(window_mag);
  assign tone_mant = {1'b0, cfg_i.tone_gain.mant};
  assign tone_term = tone_product_q >>> cfg_i.tone_gain.exp;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tone_1_q       <= 1'b0;
      tone_2_q       <= 1'b0;
      tone_product_q <= '0;
      tone_err_q     <= '0;
    end else begin
      tone_1_q       <= tone_window;
      tone_2_q       <= tone_1_q;
      tone_product_q <= ToneProductWidth'(tone_diff) * ToneProductWidth'(tone_mant);
      if (tone_term > ToneErrMax) begin
        tone_err_q <= ToneErrWidth'(ToneErrMax);
      end else if (tone_term < ToneErrMin) begin
        tone_err_q <= ToneErrWidth'(ToneErrMin);
      end else begin
        tone_err_q <= ToneErrWidth'(tone_term);
      end
    end
  end

  assign tone_err_valid_o = tone_2_q;
  assign tone_err_o       = tone_err_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  logic [ToneWidth+2*MagWidth:0] zone_settings;
  logic                          busy;

  assign zone_settings = {win32_q, tone_inc_q, pre_thresh_q, tone_target_q};
  assign busy          = (state_q != FrontIdle);

  `NRC_ASSERT(FitWithOutcome_A, fit_load == outcome_o.find)
  `NRC_ASSERT(FindOrTimeout_A, !(detect && timeout))
  `NRC_ASSERT(FeedOnlyInSearch_A, !feed || (state_q == FrontSearch) || refine_feed)
  `NRC_ASSERT(RefineFeedWithCount_A, !refine_feed || (search_refine_q != '0))
  `NRC_ASSERT(RefineNotOnFind_A, !(refine_window && detect))
  `NRC_ASSERT(RefineLeftInRange_A, !refine_armed_q || (refine_left_q != '0))
  `NRC_ASSERT(WindowCountInRange_A, (win_count_q >= WinCountWidth'(2)))
  `NRC_ASSERT(OneToneUpdatePerWindow_A, !(tone_2_q && $past(tone_2_q)))
  `NRC_ASSERT(ZoneHeldInAttempt_A, busy |=> !busy || $stable(zone_settings))
  `NRC_ASSERT(EpochChangesAtEntry_A, (epoch_q != $past(epoch_q)) |-> $past(search_entry))
  `NRC_ASSERT(StartsSpaced_A, start |-> start_spaced)
  `NRC_ASSERT(ResumesSpaced_A, resume |-> spaced)
  `NRC_ASSERT(TagStartIsStart_A, tag_start == start)
  `NRC_ASSERT(TagResumeIsResume_A, tag_resume == resume)
  `NRC_ASSERT(LateResumeAfterLateWedge_A, late_resume_q |-> wedge_late_q)
  `NRC_ASSERT(FlightCountInRange_A, flight_count_q <= FlightCountWidth'(FlightLimit))
  `NRC_ASSERT(NoPushWhenFlightFull_A,
              !(flight_push && (flight_count_q == FlightCountWidth'(FlightLimit)) && !flight_pop))
  `NRC_ASSERT(HandOffNeverOverfills_A,
              !(start && !same_cycle && older_valid_q && newer_valid_q && !slot_takes))
  `NRC_ASSERT(SlotTakesOlderFirst_A,
              !(slot_start_i && older_valid_q) || (slot_attempt_i == older_id_q))
  `NRC_ASSERT(SlotTakesNewer_A,
              !(slot_start_i && !older_valid_q && newer_valid_q) || (slot_attempt_i == attempt_q))
  `NRC_ASSERT(SlotTakesPendingOnly_A, !slot_start_i || older_valid_q || newer_valid_q || same_cycle)

endmodule
