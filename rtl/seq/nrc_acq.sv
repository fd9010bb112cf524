// =============================================================================
// nrc_acq.sv : acquisition machine and attempt events
// =============================================================================

`include "nrc_assert.svh"

module nrc_acq
  import nrc_pkg::*;
(
    input  logic                           clk_i,
    input  logic                           rst_ni,
    // word w in cycle c_w, its samples in c_w+1
    /* verilator lint_off UNUSEDSIGNAL */
    input  sideband_t                      sb_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  xd_word_t                       xd_word_i,
    input  bit_index_t                     bit_count_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  cfg_t                           cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    // event queue
    input  logic        [             3:0] event_count_i,
    output logic                           event_push_o,
    output seq_event_t                     event_o,
    // NCO
    output loop_state_e                    loop_o,
    output logic                           nco_load_o,
    output logic        [   StepWidth-1:0] nco_phase_o,
    output logic        [   StepWidth-1:0] nco_step_o,
    // timing loop
    input  logic signed [   FreqWidth-1:0] freq_i,
    output logic        [   StepWidth-1:0] base_step_o,
    output logic                           freq_clear_o,
    output logic                           freq_add_valid_o,
    output logic signed [   FreqWidth-1:0] freq_add_o,
    // gain
    output logic                           vga_load_o,
    output logic                           tone_err_valid_o,
    output logic signed [            15:0] tone_err_o,
    // loss of lock
    input  logic                           lock_valid_i,
    input  logic        [LockDetWidth-1:0] lock_err_i,
    // packets
    input  logic                           packet_done_i,
    input  logic                           packet_bad_i,
    // status
    output logic                           attempt_o,
    output acq_state_e                     state_o,
    output logic                           freq_valid_o,
    output logic        [   StepWidth-1:0] load_phase_o,
    output logic        [    MagWidth-1:0] load_mag_o
);

  localparam int unsigned EventDepth = 8;
  localparam int unsigned AttemptEvents = 5;  // start, suspend, resume, lock, end
  localparam int unsigned ProductWidth = StepWidth + PresetWidth;
  localparam int unsigned EpochWidth = 2;
  localparam int unsigned Epochs = 1 << EpochWidth;
  localparam int unsigned RunWidth = 3;
  localparam int unsigned LockDelay = 8;
  localparam int unsigned LockSumWidth = 24;
  localparam int unsigned ToneErrWidth = 16;
  localparam int unsigned ToneDiffWidth = MagWidth + 1;
  localparam int unsigned ToneProductWidth = ToneDiffWidth + 9;
  localparam int unsigned StepSumWidth = StepWidth + 2;

  localparam logic [StepWidth-1:0] StepReset = 24'h80_0000;

  typedef struct packed {
    logic [EpochWidth-1:0] epoch;
    logic                  timeout;
  } window_tag_t;

  function automatic logic [StepWidth-1:0] clamp_step(logic signed [StepSumWidth-1:0] step);
    if (step < $signed(StepSumWidth'(StepMin))) begin
      return StepMin;
    end else if (step > $signed(StepSumWidth'(StepMax))) begin
      return StepMax;
    end
    return StepWidth'(step);
  endfunction

  // ===========================================================================
  // Zone step and preset phase
  // ===========================================================================
  logic [  StepWidth-1:0] zone_step_q;
  logic [PresetWidth-1:0] phase_preset_q;
  logic [  StepWidth-1:0] load_phase_d;
  logic [  StepWidth-1:0] load_step_q;
  logic [PresetWidth-1:0] load_preset_q;
  logic [  StepWidth-1:0] load_phase_q;
  logic                   load_changed_q;

  // Clamp before the multiply so that the preset phase stays below the step
  assign load_phase_d = StepWidth'((ProductWidth'(phase_preset_q) * ProductWidth'(zone_step_q)) >>
                                   PresetWidth);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      zone_step_q    <= StepMin;
      phase_preset_q <= '0;
      load_step_q    <= StepMin;
      load_preset_q  <= '0;
      load_phase_q   <= '0;
      load_changed_q <= 1'b0;
    end else begin
      zone_step_q    <= clamp_step(StepSumWidth'(cfg_i.zone_step));
      phase_preset_q <= cfg_i.phase_preset;
      load_step_q    <= zone_step_q;
      load_preset_q  <= phase_preset_q;
      load_phase_q   <= load_phase_d;
      load_changed_q <= (zone_step_q != load_step_q) || (phase_preset_q != load_preset_q);
    end
  end

  // ===========================================================================
  // Frequency-valid flag
  // ===========================================================================
  logic [ZoneWidth-1:0] zone_q;
  logic                 freq_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      zone_q       <= '0;
      freq_valid_q <= 1'b0;
    end else begin
      zone_q <= cfg_i.zone;
      if (cfg_i.zone != zone_q) begin
        freq_valid_q <= 1'b0;
      end else if (packet_done_i) begin
        freq_valid_q <= !packet_bad_i;
      end
    end
  end

  assign freq_valid_o = freq_valid_q;

  // ===========================================================================
  // State and attempt registers
  // ===========================================================================
  acq_state_e                    state_q;
  acq_state_e                    state_d;
  logic                          armed_q;
  logic                          preset_mode_q;
  logic                          held_q;
  logic                          split_used_q;
  logic        [SectorWidth-1:0] sector_bits_q;
  logic        [SectorWidth-1:0] split_bits_q;
  sync_cfg_t                     sync_q;
  logic        [  StepWidth-1:0] base_q;
  logic                          win32_q;
  logic        [            2:0] win_count_q;
  logic        [  ToneWidth-1:0] tone_inc_q;
  bit_index_t                    acquire_end_q;
  logic                          acquire_left;
  logic        [            1:0] load_age_q;

  // timeout wait, with the first gate event held back during it
  logic                          pending_q;
  logic                          pending_first_q;
  bit_index_t                    timeout_index_q;
  logic                          record_valid_q;
  event_kind_e                   record_kind_q;
  cause_e                        record_cause_q;
  acq_state_e                    record_state_q;
  bit_index_t                    record_index_q;

  assign acquire_left = signed'(bit_count_i - acquire_end_q) < 0;

  // ===========================================================================
  // Window results
  // ===========================================================================
  logic                         corr_valid;
  logic        [  MagWidth-1:0] corr_mag;
  logic        [AngleWidth-1:0] corr_angle;
  logic        [AngleWidth-1:0] corr_delta;
  logic        [AngleWidth-1:0] corr_theta;
  logic        [AngleWidth-1:0] run_origin;
  window_tag_t                  corr_tag;
  logic        [EpochWidth-1:0] epoch_q;
  logic        [  RunWidth-1:0] run_q;
  logic        [    Epochs-1:0] detected_q;
  logic                         window_live;
  logic                         hit;
  logic                         detect;
  logic                         timeout;

  assign window_live = corr_valid && (corr_tag.epoch == epoch_q) && (state_q == AcqSearch);
  assign hit         = corr_mag >= cfg_i.zone_pre_thresh;
  assign detect      = window_live && hit && (run_q == RunWidth'(win_count_q - 3'd1));
  assign timeout     = window_live && corr_tag.timeout && !detect;

  // ===========================================================================
  // Word decision
  // ===========================================================================
  logic        read_low;
  logic        servo_high;
  logic        gate_event;
  logic        can_split;
  event_kind_e gate_kind;
  cause_e      gate_cause;
  acq_state_e  gate_state;
  logic        room;
  logic        fresh;
  logic        start;
  logic        search_entry;
  logic        record;
  logic        fit_load;
  logic        full_load;
  logic        machine_push;
  event_kind_e machine_kind;
  cause_e      machine_cause;
  bit_index_t  machine_index;
  logic        attempt_end;

  assign read_low   = !sb_i.read_gate;
  assign servo_high = sb_i.servo_gate;
  assign gate_event = read_low || servo_high;
  assign can_split  = !split_used_q && (split_bits_q != '0) && (split_bits_q < sector_bits_q);
  assign room       = event_count_i <= 4'(EventDepth - AttemptEvents);

  // the word's gate event, where a read-gate fall wins over a servo rise
  always_comb begin
    if (read_low) begin
      gate_kind  = EvEnd;
      gate_cause = CauseReadEarly;
      gate_state = AcqIdle;
    end else if (can_split) begin
      gate_kind  = EvSuspend;
      gate_cause = CauseNone;
      gate_state = AcqWedge;
    end else begin
      gate_kind  = EvEnd;
      gate_cause = CauseServoEarly;
      gate_state = AcqIdle;
    end
  end

  // zone step, VGA preset and a cleared integrator at this start
  assign fresh = cfg_i.preset_mode || cfg_i.preset_on_read || !freq_valid_q;

  assign attempt_end = machine_push && (machine_kind == EvEnd);

  always_comb begin
    state_d       = state_q;
    start         = 1'b0;
    search_entry  = 1'b0;
    record        = 1'b0;
    full_load     = 1'b0;
    machine_push  = 1'b0;
    machine_kind  = gate_kind;
    machine_cause = gate_cause;
    machine_index = bit_count_i;

    unique case (state_q)
      // The NCO registers the load step one cycle ahead, so a start waits
      // one word when the load values have just changed.
      AcqIdle: begin
        if (armed_q && sb_i.read_gate && !sb_i.servo_gate && room && !load_changed_q) begin
          start         = 1'b1;
          search_entry  = !cfg_i.preset_mode;
          machine_push  = 1'b1;
          machine_kind  = EvStart;
          machine_cause = CauseNone;
          state_d       = cfg_i.preset_mode ? AcqPreset : AcqSearch;
        end
      end

      AcqSearch: begin
        if (!pending_q) begin
          if (gate_event) begin
            machine_push = 1'b1;
            state_d      = gate_state;
          end else if (detect) begin
            state_d = AcqLoad;
          end
        end else if (detect) begin
          // The preamble was found after all, so a gate event held back
          // during the wait ends the attempt now, at its own index.
          if (record_valid_q) begin
            machine_push  = 1'b1;
            machine_kind  = record_kind_q;
            machine_cause = record_cause_q;
            machine_index = record_index_q;
            state_d       = record_state_q;
          end else if (gate_event) begin
            machine_push = 1'b1;
            state_d      = gate_state;
          end else begin
            state_d = AcqLoad;
          end
        end else if (timeout) begin
          machine_push  = 1'b1;
          machine_kind  = EvEnd;
          machine_cause = CauseNoPreamble;
          machine_index = timeout_index_q;
          state_d       = AcqIdle;
        end else begin
          record = gate_event && !record_valid_q;
        end
      end

      // The load word and the word after it stay in Load
      AcqLoad: begin
        if (gate_event) begin
          machine_push = 1'b1;
          state_d      = gate_state;
        end else if (fit_load) begin
          full_load = 1'b1;
        end else if (load_age_q[1]) begin
          state_d = acquire_left ? AcqAcquire : AcqTrack;
        end
      end

      AcqAcquire: begin
        if (gate_event) begin
          machine_push = 1'b1;
          state_d      = gate_state;
        end else if (!acquire_left) begin
          state_d = AcqTrack;
        end
      end

      AcqPreset, AcqTrack: begin
        if (gate_event) begin
          machine_push = 1'b1;
          state_d      = gate_state;
        end
      end

      AcqWedge: begin
        if (read_low) begin
          machine_push = 1'b1;
          state_d      = AcqIdle;
        end else if (!servo_high) begin
          search_entry  = !preset_mode_q;
          machine_push  = 1'b1;
          machine_kind  = EvResume;
          machine_cause = CauseNone;
          state_d       = preset_mode_q ? AcqPreset : AcqSearch;
        end
      end

      default: state_d = AcqIdle;
    endcase
  end

  always_comb begin
    unique case (state_d)
      AcqAcquire: loop_o = LoopAcquire;
      AcqTrack:   loop_o = LoopTrack;
      default:    loop_o = LoopOff;
    endcase
  end

  // ===========================================================================
  // Windows of the search
  // ===========================================================================
  logic [1:0] win_pos_q;
  logic [7:0] windows_done_q;
  logic [7:0] window_limit;
  logic       feed;
  logic       win_first;
  logic       win_last;
  logic       timeout_window;

  // The entry word may hold samples from before the preamble, so the first
  // window starts with the word after it.
  assign feed = (state_d == AcqSearch) && !pending_q && !search_entry;
  assign win_first = (win_pos_q == 2'd0);
  assign win_last = (win_pos_q == (win32_q ? 2'd3 : 2'd1));
  assign window_limit = (cfg_i.pre_timeout == '0) ? 8'd1 : cfg_i.pre_timeout;
  assign timeout_window = feed && win_last && ((windows_done_q + 8'd1) == window_limit);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      win_pos_q      <= '0;
      windows_done_q <= '0;
      epoch_q        <= '0;
      run_q          <= '0;
      detected_q     <= '0;
    end else begin
      if (search_entry) begin
        win_pos_q <= '0;
      end else if (feed) begin
        win_pos_q <= win_last ? 2'd0 : win_pos_q + 2'd1;
      end
      if (search_entry) begin
        windows_done_q <= '0;
      end else if (feed && win_last) begin
        windows_done_q <= windows_done_q + 8'd1;
      end

      // A window counts only in the search phase that formed it
      if (search_entry) begin
        epoch_q                  <= epoch_q + 1'b1;
        run_q                    <= '0;
        detected_q[epoch_q+1'b1] <= 1'b0;
      end else if (window_live) begin
        run_q <= hit ? run_q + 1'b1 : '0;
      end
      if (detect) begin
        detected_q[epoch_q] <= 1'b1;
      end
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
      .tag_i         ({epoch_q, timeout_window}),
      .win32_i       (win32_q),
      .tone_inc_i    (tone_inc_q),
      .xd_word_i     (xd_word_i),
      .origin_i      (run_origin),
      .window_valid_o(corr_valid),
      .mag_o         (corr_mag),
      .angle_o       (corr_angle),
      .delta_o       (corr_delta),
      .load_theta_o  (corr_theta),
      .tag_o         (corr_tag)
  );

  // ===========================================================================
  // Phase and frequency load
  // ===========================================================================
  logic signed [StepSumWidth-1:0] held_sum;
  logic        [   StepWidth-1:0] fit_step_q;
  logic        [   StepWidth-1:0] fit_phase;
  logic signed [   FreqWidth-1:0] fit_freq_add;
  logic        [    MagWidth-1:0] detect_mag_q;

  // S = clamp(B + (F >>> 8)), held through Load so that the NCO sees the step
  // of the fit in the cycle before the load. No active word moves F in Search.
  assign held_sum = StepSumWidth'(base_q) + StepSumWidth'(freq_i >>> 8);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fit_step_q   <= StepReset;
      detect_mag_q <= '0;
    end else begin
      if (state_q != AcqLoad) begin
        fit_step_q <= clamp_step(held_sum);
      end
      if (detect) begin
        detect_mag_q <= corr_mag;
      end
    end
  end

  nrc_acq_fit u_fit (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .start_i       (start && !cfg_i.preset_mode),
      .target_coef_i (cfg_i.target.coef),
      .taps_i        (cfg_i.eq_tap),
      .phase_adj_i   (cfg_i.phase_adj),
      .win32_i       (win32_q),
      .win_count_i   (win_count_q),
      .base_step_i   (base_q),
      .load_step_i   (fit_step_q),
      .origin_o      (run_origin),
      .window_valid_i(corr_valid),
      .angle_i       (corr_angle),
      .delta_i       (corr_delta),
      .load_theta_i  (corr_theta),
      .detect_i      (detect && (state_d == AcqLoad)),
      .load_o        (fit_load),
      .phase_o       (fit_phase),
      .freq_add_o    (fit_freq_add)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acquire_end_q <= '0;
      load_age_q    <= '0;
    end else begin
      if (full_load) begin
        acquire_end_q <= bit_count_i + IndexWidth'(cfg_i.acq_bits);
      end
      load_age_q <= {load_age_q[0], full_load};
    end
  end

  // NCO and timing loop
  assign nco_load_o       = (start && cfg_i.preset_mode) || full_load;
  assign nco_phase_o      = (state_q == AcqIdle) ? load_phase_q : fit_phase;
  assign nco_step_o       = ((state_q == AcqIdle) || preset_mode_q) ? load_step_q : fit_step_q;
  assign base_step_o      = (start && fresh) ? load_step_q : base_q;
  assign freq_clear_o     = start && fresh;
  assign freq_add_valid_o = full_load && !held_q;
  assign freq_add_o       = fit_freq_add;
  assign vga_load_o       = start && fresh;

  // ===========================================================================
  // Attempt register updates
  // ===========================================================================
  logic [2:0] win_count;

  always_comb begin
    win_count = cfg_i.zone_win_count;
    if (win_count < 3'd2) begin
      win_count = 3'd2;
    end else if (win_count > 3'd6) begin
      win_count = 3'd6;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q         <= AcqIdle;
      armed_q         <= 1'b0;
      preset_mode_q   <= 1'b0;
      held_q          <= 1'b0;
      split_used_q    <= 1'b0;
      sector_bits_q   <= '0;
      split_bits_q    <= '0;
      sync_q          <= '0;
      base_q          <= StepReset;
      win32_q         <= 1'b0;
      win_count_q     <= 3'd2;
      tone_inc_q      <= '0;
      pending_q       <= 1'b0;
      pending_first_q <= 1'b0;
      timeout_index_q <= '0;
      record_valid_q  <= 1'b0;
      record_kind_q   <= EvEnd;
      record_cause_q  <= CauseNone;
      record_state_q  <= AcqIdle;
      record_index_q  <= '0;
    end else begin
      state_q <= state_d;
      armed_q <= (armed_q || read_low) && !start;

      // zone settings, kept for the whole attempt
      if (state_q == AcqIdle) begin
        win32_q     <= cfg_i.zone_win32;
        win_count_q <= win_count;
        tone_inc_q  <= cfg_i.zone_tone_inc;
      end

      if (start) begin
        preset_mode_q <= cfg_i.preset_mode;
        held_q        <= !fresh;
        split_used_q  <= 1'b0;
        sector_bits_q <= cfg_i.sector_bits;
        split_bits_q  <= cfg_i.split_bits;
        sync_q        <= cfg_i.sync;
        if (fresh) begin
          base_q <= load_step_q;
        end
      end
      if (machine_push && (machine_kind == EvSuspend)) begin
        split_used_q <= 1'b1;
      end
      if (machine_push && (machine_kind == EvResume)) begin
        held_q <= 1'b1;
      end

      // timeout wait
      pending_first_q <= 1'b0;
      if (state_d != AcqSearch) begin
        pending_q      <= 1'b0;
        record_valid_q <= 1'b0;
      end else if (timeout_window) begin
        pending_q       <= 1'b1;
        pending_first_q <= 1'b1;
      end
      if (pending_first_q) begin
        timeout_index_q <= bit_count_i;
      end
      if (record) begin
        record_valid_q <= 1'b1;
        record_kind_q  <= gate_kind;
        record_cause_q <= gate_cause;
        record_state_q <= gate_state;
        record_index_q <= bit_count_i;
      end
    end
  end

  assign state_o   = state_q;
  assign attempt_o = (state_q != AcqIdle);

  // ===========================================================================
  // Tone gain in Search
  // ===========================================================================
  // A window updates the gain when its magnitude passes the threshold and no
  // earlier window of its search completed the preamble. The update is
  // presented eight cycles after the window's last word, so A takes it at
  // the ninth edge, as it takes the decision-directed term of a word.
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

  assign tone_window = corr_valid && hit && !detected_q[corr_tag.epoch] && cfg_i.agc_en;
  assign tone_diff   = ToneDiffWidth'(cfg_i.zone_tone_target) - ToneDiffWidth'(corr_mag);
  assign tone_mant   = {1'b0, cfg_i.tone_gain.mant};
  assign tone_term   = tone_product_q >>> cfg_i.tone_gain.exp;

  // sat_16 of the term, compared before the negation so that the two are not
  // on one path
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
      if (tone_term < -ToneErrMax) begin
        tone_err_q <= ToneErrWidth'(ToneErrMax);
      end else if (tone_term > -ToneErrMin) begin
        tone_err_q <= ToneErrWidth'(ToneErrMin);
      end else begin
        tone_err_q <= -ToneErrWidth'(tone_term);
      end
    end
  end

  assign tone_err_valid_o = tone_2_q;
  assign tone_err_o       = tone_err_q;

  // ===========================================================================
  // Loss of lock
  // ===========================================================================
  // A group starts with the first Track word of a search phase. Its marker is
  // delayed to meet that word's slicer error, eight cycles later.
  logic [   LockDelay-1:0] track_mark_q;
  logic                    track_entry;
  logic                    group_start;
  logic                    lock_active_q;
  logic [             7:0] group_words_q;
  logic [LockSumWidth-1:0] group_sum_q;
  logic [             7:0] group_words;
  logic [LockSumWidth-1:0] group_sum;
  logic                    group_full;
  logic                    lock_fail;
  logic                    lock_done_q;
  logic                    lock_pending_q;
  logic                    lock_push;

  assign track_entry = (state_d == AcqTrack) && (state_q != AcqTrack);
  assign group_start = track_mark_q[LockDelay-1];
  assign group_words = (group_start ? 8'd0 : group_words_q) + 8'd1;
  assign group_sum = (group_start ? '0 : group_sum_q) + LockSumWidth'(lock_err_i);
  assign group_full = (group_words == cfg_i.lock_words);
  assign lock_fail   = (lock_active_q || group_start) && lock_valid_i && group_full &&
                       (group_sum > cfg_i.lock_thresh);
  assign lock_push = lock_pending_q && !machine_push && (state_q != AcqIdle);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      track_mark_q   <= '0;
      lock_active_q  <= 1'b0;
      group_words_q  <= '0;
      group_sum_q    <= '0;
      lock_done_q    <= 1'b0;
      lock_pending_q <= 1'b0;
    end else begin
      if (attempt_end) begin
        track_mark_q <= '0;
      end else begin
        track_mark_q <= {track_mark_q[LockDelay-2:0], track_entry};
      end

      if (attempt_end || start) begin
        lock_active_q <= 1'b0;
      end else if (group_start) begin
        lock_active_q <= 1'b1;
      end

      if ((lock_active_q || group_start) && lock_valid_i && (cfg_i.lock_words != '0)) begin
        group_words_q <= group_full ? 8'd0 : group_words;
        group_sum_q   <= group_full ? '0 : group_sum;
      end

      if (start) begin
        lock_done_q <= 1'b0;
      end else if (lock_fail) begin
        lock_done_q <= 1'b1;
      end

      if (attempt_end || start || lock_push) begin
        lock_pending_q <= 1'b0;
      end else if (lock_fail && !lock_done_q) begin
        lock_pending_q <= 1'b1;
      end
    end
  end

  // ===========================================================================
  // Events
  // ===========================================================================
  always_comb begin
    event_o       = '0;
    event_o.kind  = machine_kind;
    event_o.index = machine_index;
    event_o.cause = machine_cause;
    if (machine_push && (machine_kind == EvStart)) begin
      event_o.sector_bits = cfg_i.sector_bits;
      event_o.split_bits  = cfg_i.split_bits;
      event_o.sync        = cfg_i.sync;
    end else if (machine_push && (machine_kind == EvResume)) begin
      event_o.sector_bits = sector_bits_q;
      event_o.split_bits  = split_bits_q;
      event_o.sync        = sync_q;
    end else if (!machine_push) begin
      event_o.kind  = EvLock;
      event_o.cause = CauseNone;
    end
  end

  assign event_push_o = machine_push || lock_push;

  // ===========================================================================
  // Load status
  // ===========================================================================
  logic [StepWidth-1:0] load_phase_status_q;
  logic [ MagWidth-1:0] load_mag_status_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_phase_status_q <= '0;
      load_mag_status_q   <= '0;
    end else begin
      if (nco_load_o) begin
        load_phase_status_q <= nco_phase_o;
      end
      if (full_load) begin
        load_mag_status_q <= detect_mag_q;
      end
    end
  end

  assign load_phase_o = load_phase_status_q;
  assign load_mag_o   = load_mag_status_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `NRC_ASSERT(EventQueueRoom_A, !event_push_o || (event_count_i < 4'(EventDepth)))
  `NRC_ASSERT(OpenAttemptHasRoom_A, !attempt_o || (event_count_i < 4'(EventDepth)))
  `NRC_ASSERT(LoadStepStable_A, nco_load_o |-> $stable(nco_step_o))
  `NRC_ASSERT(LoadPhaseBelowStep_A, !nco_load_o || (nco_phase_o < nco_step_o))
  `NRC_ASSERT(StepInRange_A, (nco_step_o >= StepMin) && (nco_step_o <= StepMax))
  `NRC_ASSERT(FitLoadOnlyInLoad_A, !full_load || (state_q == AcqLoad))
  `NRC_ASSERT(LoadEndsAfterLoadWord_A, (state_q == AcqLoad) |-> ##[0:5] (state_q != AcqLoad))
  `NRC_ASSERT(PendingOnlyInSearch_A, !pending_q || (state_q == AcqSearch))
  `NRC_ASSERT(OneToneUpdatePerWindow_A, !(tone_2_q && $past(tone_2_q)))
  `NRC_ASSERT(LockOnlyInAttempt_A, !lock_push || attempt_o)

endmodule
