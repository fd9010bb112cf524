// =============================================================================
// nrc_acq_slot.sv : loop states, loads and events of words in slot order
// =============================================================================

`include "nrc_assert.svh"

module nrc_acq_slot
  import nrc_pkg::*;
  import nrc_acq_pkg::*;
(
    input  logic                              clk_i,
    input  logic                              rst_ni,
    // word of slot t in cycle c_t
    /* verilator lint_off UNUSEDSIGNAL */
    input  sideband_t                         sb_i,
    input  word_tag_t                         tag_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  bit_index_t                        bit_count_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  cfg_t                              cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    // settings of the attempt the slot side starts next, and a start in front
    input  attempt_t                          attempt_i,
    input  logic                              front_start_i,
    input  logic                              front_split_i,
    // search outcome and fit of the load slot
    input  outcome_t                          outcome_i,
    input  fit_result_t                       fit_i,
    // event queue
    input  logic        [EventCountWidth-1:0] event_count_i,
    input  logic                              event_pop_i,
    output logic                              room_o,
    output logic                              room_plain_o,
    output logic        [ EventPushWidth-1:0] push_count_o,
    output seq_event_t  [     EventPorts-1:0] event_o,
    // NCO
    output loop_state_e                       loop_o,
    output logic                              nco_load_o,
    output logic        [      StepWidth-1:0] nco_phase_o,
    output logic        [      StepWidth-1:0] nco_step_o,
    // timing loop
    output logic        [      StepWidth-1:0] base_step_o,
    output logic        [      StepWidth-1:0] base_last_o,
    output logic                              freq_clear_o,
    output logic                              freq_add_valid_o,
    output logic signed [      FreqWidth-1:0] freq_add_o,
    // refinement kick for the step of the next slot, dropped by this slot's word
    output logic                              kick_valid_o,
    output logic signed [      KickWidth-1:0] kick_o,
    output logic                              kick_drop_o,
    // start or resume in this slot
    output logic                              entry_o,
    // gain sets of the word whose sum reaches the loop filter
    output loop_gain_t                        acq_gain_o,
    output loop_gain_t                        trk_gain_o,
    // loss of lock
    input  logic                              lock_valid_i,
    input  logic        [   LockDetWidth-1:0] lock_err_i,
    // status
    output logic                              start_o,
    output logic                              attempt_o,
    output acq_state_e                        state_o,
    output logic        [      StepWidth-1:0] load_phase_o,
    output logic        [       MagWidth-1:0] load_mag_o,
    output logic                              load_held_o,
    output logic                              load_refined_o
);

  localparam int unsigned Candidates = 4;
  localparam int unsigned LockDelay = 8;
  localparam int unsigned LockSumWidth = 24;
  localparam int unsigned ReserveWidth = EventCountWidth + 2;
  localparam int unsigned PushedWidth = $clog2(AttemptEvents + 1);
  localparam int unsigned LoadWordsMax = RefineMax * 4 + 2;  // words after the load word in Load

  localparam logic [StepWidth-1:0] StepReset = 24'h80_0000;

  // ===========================================================================
  // Attempt registers
  // ===========================================================================
  acq_state_e                       state_q;
  acq_state_e                       state_d;
  logic                             preset_q;
  logic                             fresh_q;
  logic                             resumed_q;
  logic                             split_used_q;
  logic       [    SectorWidth-1:0] sector_bits_q;
  logic       [    SectorWidth-1:0] split_bits_q;
  sync_cfg_t                        sync_q;
  logic       [      StepWidth-1:0] zone_step_q;
  logic       [      StepWidth-1:0] base_q;
  bit_index_t                       acquire_end_q;
  logic                             load_exit_q;
  logic                             acquire_left;
  logic                             open;
  logic       [RefineWordWidth-1:0] load_count_q;
  logic                             refinable;
  logic                             refine_pending_q;
  logic       [     EpochWidth-1:0] load_epoch_q;
  logic                             kick_taken_q;
  logic                             refine_apply;
  logic                             refine_held;
  logic                             load_refined_q;

  assign open = (state_q != AcqIdle);

  // ===========================================================================
  // Word decision
  // ===========================================================================
  // Candidate events of one word, in queue order: loss of lock, the end of
  // the open attempt, the word's own event and the found event of a preset
  // start or resume.
  typedef enum logic [1:0] {
    SlotLock  = 2'd0,
    SlotEnd   = 2'd1,
    SlotMain  = 2'd2,
    SlotFound = 2'd3
  } candidate_e;

  logic                         read_low;
  logic                         servo_high;
  logic                         gate_event;
  logic                         can_split;
  logic                         find;
  logic                         timeout;
  logic                         lock_pending_q;
  logic        [Candidates-1:0] want;
  event_kind_e                  main_kind;
  cause_e                       end_cause;
  logic                         close;
  logic                         begin_attempt;
  logic                         resume;
  logic                         preset_load;
  logic                         find_load;
  logic                         held_load;

  assign read_low   = !sb_i.read_gate || tag_i.cut;
  assign servo_high = sb_i.servo_gate;
  assign gate_event = read_low || servo_high;
  assign can_split  = !split_used_q && (split_bits_q != '0) && (split_bits_q < sector_bits_q);
  assign find       = outcome_i.find && (outcome_i.epoch == tag_i.epoch);
  assign timeout    = outcome_i.timeout && (outcome_i.epoch == tag_i.epoch);

  // A start that kept the held frequency in a zone with refinement windows
  // loads dF, and its refinement makes the held decision with dF'.
  assign held_load  = resumed_q || (!fresh_q && fit_i.in_tol && (fit_i.refine_words == '0));

  always_comb begin
    state_d       = state_q;
    want          = '0;
    main_kind     = EvStart;
    end_cause     = CauseReadEarly;
    close         = 1'b0;
    begin_attempt = 1'b0;
    resume        = 1'b0;
    preset_load   = 1'b0;
    find_load     = 1'b0;

    if (tag_i.start) begin
      // The read-gate fall of an open attempt was skipped by a shorter delay
      if (open) begin
        want[SlotEnd] = 1'b1;
        close         = 1'b1;
      end
      want[SlotMain]  = 1'b1;
      want[SlotFound] = tag_i.preset;
      begin_attempt   = 1'b1;
      preset_load     = tag_i.preset;
      state_d         = tag_i.preset ? AcqPreset : AcqSearch;
    end else begin
      unique case (state_q)
        AcqIdle: ;

        // A find or timeout of the suspended search is dropped here
        AcqWedge: begin
          if (read_low) begin
            want[SlotEnd] = 1'b1;
            close         = 1'b1;
            state_d       = AcqIdle;
          end else if (tag_i.resume) begin
            want[SlotMain]  = 1'b1;
            want[SlotFound] = preset_q;
            main_kind       = EvResume;
            resume          = 1'b1;
            state_d         = preset_q ? AcqPreset : AcqSearch;
          end
        end

        AcqPreset, AcqSearch, AcqLoad, AcqAcquire, AcqTrack: begin
          if (gate_event && (read_low || !can_split)) begin
            want[SlotEnd] = 1'b1;
            end_cause     = read_low ? CauseReadEarly : CauseServoEarly;
            close         = 1'b1;
            state_d       = AcqIdle;
          end else if (gate_event) begin
            want[SlotMain] = 1'b1;
            main_kind      = EvSuspend;
            state_d        = AcqWedge;
          end else if ((state_q == AcqSearch) && find) begin
            want[SlotMain] = 1'b1;
            main_kind      = EvFound;
            find_load      = 1'b1;
            state_d        = AcqLoad;
          end else if ((state_q == AcqSearch) && timeout) begin
            want[SlotEnd] = 1'b1;
            end_cause     = CauseNoPreamble;
            close         = 1'b1;
            state_d       = AcqIdle;
          end else if ((state_q == AcqLoad) && load_exit_q) begin
            state_d = acquire_left ? AcqAcquire : AcqTrack;
          end else if ((state_q == AcqAcquire) && !acquire_left) begin
            state_d = AcqTrack;
          end
        end

        default: state_d = AcqIdle;
      endcase
    end

    // A loss of lock at the index of the end has no effect and is dropped
    want[SlotLock] = lock_pending_q && open && !close;
  end

  always_comb begin
    unique case (state_d)
      AcqAcquire: loop_o = LoopAcquire;
      AcqTrack:   loop_o = LoopTrack;
      default:    loop_o = LoopOff;
    endcase
  end

  // ===========================================================================
  // Events in queue order
  // ===========================================================================
  seq_event_t candidate[Candidates];

  always_comb begin
    for (int slot = 0; slot < Candidates; slot++) begin
      candidate[slot]       = '0;
      candidate[slot].index = bit_count_i;
    end
    candidate[SlotLock].kind  = EvLock;
    candidate[SlotEnd].kind   = EvEnd;
    candidate[SlotEnd].cause  = end_cause;
    candidate[SlotMain].kind  = main_kind;
    candidate[SlotFound].kind = EvFound;
    if (main_kind == EvStart) begin
      candidate[SlotMain].sector_bits = attempt_i.sector_bits;
      candidate[SlotMain].split_bits  = attempt_i.split_bits;
      candidate[SlotMain].sync        = attempt_i.sync;
    end else if (main_kind == EvResume) begin
      candidate[SlotMain].sector_bits = sector_bits_q;
      candidate[SlotMain].split_bits  = split_bits_q;
      candidate[SlotMain].sync        = sync_q;
    end
  end

  // the wanted candidates packed onto the ports in order
  always_comb begin
    logic [EventPushWidth-1:0] port;
    port    = '0;
    event_o = '0;
    for (int slot = 0; slot < Candidates; slot++) begin
      if (want[slot] && (port < EventPushWidth'(EventPorts))) begin
        event_o[port] = candidate[slot];
        port          = port + 1'b1;
      end
    end
    push_count_o = port;
  end

  // ===========================================================================
  // Event queue room
  // ===========================================================================
  // Each start in front reserves room for a whole attempt, and an attempt
  // that cannot split needs room for fewer events. An attempt that ends
  // gives back what it did not use. The room flags are formed a word ahead
  // from the queue count and the reservations after this edge, whose sum
  // the pushes leave unchanged, so that the start sees flops.
  logic [ReserveWidth-1:0] reserved_q;
  logic [ PushedWidth-1:0] pushed_q;
  logic [ PushedWidth-1:0] budget_q;
  logic [ReserveWidth-1:0] release_count;
  logic [ReserveWidth-1:0] front_budget;
  logic [ReserveWidth-1:0] used_d;
  logic                    room_q;
  logic                    room_plain_q;

  assign front_budget = front_split_i ? ReserveWidth'(AttemptEvents) : ReserveWidth'(PlainEvents);
  assign release_count = close ? ReserveWidth'(budget_q) - ReserveWidth'(pushed_q) - 1'b1 : '0;

  assign used_d = ReserveWidth'(event_count_i) + reserved_q + (front_start_i ? front_budget : '0) -
                  ReserveWidth'(event_pop_i) - release_count;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reserved_q   <= '0;
      pushed_q     <= '0;
      budget_q     <= PushedWidth'(AttemptEvents);
      room_q       <= 1'b1;
      room_plain_q <= 1'b1;
    end else begin
      reserved_q   <= reserved_q + (front_start_i ? front_budget : '0) -
                      ReserveWidth'(push_count_o) - release_count;
      room_q <= (used_d <= ReserveWidth'(EventDepth - AttemptEvents));
      room_plain_q <= (used_d <= ReserveWidth'(EventDepth - PlainEvents));
      if (begin_attempt) begin
        pushed_q <= PushedWidth'(push_count_o) - PushedWidth'(close);
        budget_q <= (attempt_i.split_bits != '0) && (attempt_i.split_bits < attempt_i.sector_bits) ?
                    PushedWidth'(AttemptEvents) : PushedWidth'(PlainEvents);
      end else if (close) begin
        pushed_q <= '0;
      end else begin
        pushed_q <= pushed_q + PushedWidth'(push_count_o);
      end
    end
  end

  assign room_o = room_q;
  assign room_plain_o = room_plain_q;

  // ===========================================================================
  // Loads, base step and integrator
  // ===========================================================================
  assign nco_load_o = preset_load || find_load;
  assign nco_phase_o = preset_load ? attempt_i.preset_phase : fit_i.phase;
  assign nco_step_o = (state_q == AcqSearch) ? fit_i.step : attempt_i.zone_step;
  assign freq_clear_o = (begin_attempt && tag_i.fresh) || (find_load && !held_load) || refine_apply;
  assign freq_add_valid_o = (find_load && !held_load) || refine_apply;
  assign freq_add_o = !kick_taken_q ? fit_i.freq : refine_held ? fit_i.held_freq : fit_i.refine_freq;
  assign entry_o = begin_attempt || resume;

  always_comb begin
    base_step_o = base_q;
    if (begin_attempt && tag_i.fresh) begin
      base_step_o = attempt_i.zone_step;
    end else if (find_load && !held_load) begin
      base_step_o = zone_step_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q       <= AcqIdle;
      preset_q      <= 1'b0;
      fresh_q       <= 1'b0;
      resumed_q     <= 1'b0;
      split_used_q  <= 1'b0;
      sector_bits_q <= '0;
      split_bits_q  <= '0;
      sync_q        <= '0;
      zone_step_q   <= StepReset;
      base_q        <= StepReset;
      acquire_end_q <= '0;
    end else begin
      state_q <= state_d;
      base_q  <= base_step_o;

      if (begin_attempt) begin
        preset_q      <= tag_i.preset;
        fresh_q       <= tag_i.fresh;
        resumed_q     <= 1'b0;
        split_used_q  <= 1'b0;
        sector_bits_q <= attempt_i.sector_bits;
        split_bits_q  <= attempt_i.split_bits;
        sync_q        <= attempt_i.sync;
        zone_step_q   <= attempt_i.zone_step;
      end
      if (want[SlotMain] && (main_kind == EvSuspend)) begin
        split_used_q <= 1'b1;
      end
      if (resume) begin
        resumed_q <= 1'b1;
      end
      if (find_load) begin
        acquire_end_q <= bit_count_i + IndexWidth'(cfg_i.acq_bits);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Load extension and refinement
  // ---------------------------------------------------------------------------
  // A load that sets F = dF with refinement windows keeps its words in Load
  // for K * N / 8 + 2 slots after the load slot, and otherwise for one. The
  // refinement of that load arrives in the cycle of slot s_R - 1, when the
  // kick enters the step of slot s_R, and sets F in slot s_R. Both take flops
  // only, apart from the gate and start of the slot's own word, which drop
  // them late. F becomes sat_32(H) after a start that kept the held frequency
  // when dF' lies within FREQ_TOL of H, and dF' otherwise.
  assign refinable = !held_load && (fit_i.refine_words != '0);
  assign refine_held = !fresh_q && fit_i.refine_in_tol;
  assign kick_valid_o = outcome_i.refine && (outcome_i.epoch == load_epoch_q) && refine_pending_q &&
                        (state_q == AcqLoad);
  assign kick_drop_o = kick_valid_o && (gate_event || tag_i.start);
  assign kick_o = fit_i.kick;
  assign refine_apply = kick_taken_q && !gate_event && !tag_i.start && (state_q == AcqLoad);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_count_q     <= '0;
      load_exit_q      <= 1'b0;
      refine_pending_q <= 1'b0;
      load_epoch_q     <= '0;
      kick_taken_q     <= 1'b0;
      load_refined_q   <= 1'b0;
    end else begin
      if (find_load) begin
        load_count_q <= refinable ? fit_i.refine_words + RefineWordWidth'(2) : RefineWordWidth'(1);
        load_exit_q  <= 1'b0;
      end else if ((state_q == AcqLoad) && !load_exit_q) begin
        load_count_q <= load_count_q - 1'b1;
        load_exit_q  <= (load_count_q == RefineWordWidth'(1));
      end

      if (find_load) begin
        refine_pending_q <= refinable;
        load_epoch_q     <= tag_i.epoch;
      end else if (kick_valid_o) begin
        refine_pending_q <= 1'b0;
      end
      kick_taken_q <= kick_valid_o && !kick_drop_o;

      if (find_load) begin
        load_refined_q <= 1'b0;
      end else if (refine_apply) begin
        load_refined_q <= 1'b1;
      end
    end
  end

  assign load_refined_o = load_refined_q;

  // ---------------------------------------------------------------------------
  // End of Acquire
  // ---------------------------------------------------------------------------
  // The bit count comes from the NCO register and returns to the NCO through
  // the loop state, so its full-width compare with the end index is formed a
  // word ahead. The word in between adds at most eight bits, which the low
  // four bits of the two counts give exactly.
  bit_index_t                  ahead_d;
  logic                        ahead_far_q;
  logic                        ahead_none_q;
  logic       [CountWidth-1:0] ahead_low_q;
  logic       [CountWidth-1:0] count_low_q;
  logic       [CountWidth-1:0] word_bits;

  assign ahead_d      = find_load ? IndexWidth'(cfg_i.acq_bits) : acquire_end_q - bit_count_i;
  assign word_bits    = bit_count_i[CountWidth-1:0] - count_low_q;
  assign acquire_left = ahead_far_q || (!ahead_none_q && (ahead_low_q > word_bits));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ahead_far_q  <= 1'b0;
      ahead_none_q <= 1'b1;
      ahead_low_q  <= '0;
      count_low_q  <= '0;
    end else begin
      ahead_far_q  <= signed'(ahead_d) > signed'(IndexWidth'(Lanes));
      ahead_none_q <= signed'(ahead_d) <= 0;
      ahead_low_q  <= ahead_d[CountWidth-1:0];
      count_low_q  <= bit_count_i[CountWidth-1:0];
    end
  end

  // The fit takes the base step of the previous slot, which keeps the start
  // decision off its step path. The base changes only at a start or a load,
  // never in the slots just before a load of the same search.
  assign base_last_o = base_q;

  assign start_o = begin_attempt;
  assign attempt_o = open;
  assign state_o = state_q;

  // ===========================================================================
  // Loop gains
  // ===========================================================================
  // The gains of an attempt apply from its start slot, while the loop filter
  // takes a word's gains with its phase sum GainLead cycles after the slot.
  // The sets therefore travel with the words, so that the last words of one
  // attempt keep its gains when the next one starts in another zone.
  loop_gain_t acq_gain_q;
  loop_gain_t trk_gain_q;
  loop_gain_t slot_acq_gain;
  loop_gain_t slot_trk_gain;
  loop_gain_t acq_gain_pipe_q[GainLead];
  loop_gain_t trk_gain_pipe_q[GainLead];

  assign slot_acq_gain = begin_attempt ? attempt_i.acq_gain : acq_gain_q;
  assign slot_trk_gain = begin_attempt ? attempt_i.trk_gain : trk_gain_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acq_gain_q <= '0;
      trk_gain_q <= '0;
      for (int stage = 0; stage < GainLead; stage++) begin
        acq_gain_pipe_q[stage] <= '0;
        trk_gain_pipe_q[stage] <= '0;
      end
    end else begin
      acq_gain_q         <= slot_acq_gain;
      trk_gain_q         <= slot_trk_gain;
      acq_gain_pipe_q[0] <= slot_acq_gain;
      trk_gain_pipe_q[0] <= slot_trk_gain;
      for (int stage = 1; stage < GainLead; stage++) begin
        acq_gain_pipe_q[stage] <= acq_gain_pipe_q[stage-1];
        trk_gain_pipe_q[stage] <= trk_gain_pipe_q[stage-1];
      end
    end
  end

  assign acq_gain_o = acq_gain_pipe_q[GainLead-1];
  assign trk_gain_o = trk_gain_pipe_q[GainLead-1];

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

  assign track_entry = (state_d == AcqTrack) && (state_q != AcqTrack);
  assign group_start = track_mark_q[LockDelay-1];
  assign group_words = (group_start ? 8'd0 : group_words_q) + 8'd1;
  assign group_sum = (group_start ? '0 : group_sum_q) + LockSumWidth'(lock_err_i);
  assign group_full = (group_words == cfg_i.lock_words);
  assign lock_fail   = (lock_active_q || group_start) && lock_valid_i && group_full &&
                       (group_sum > cfg_i.lock_thresh);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      track_mark_q   <= '0;
      lock_active_q  <= 1'b0;
      group_words_q  <= '0;
      group_sum_q    <= '0;
      lock_done_q    <= 1'b0;
      lock_pending_q <= 1'b0;
    end else begin
      if (close) begin
        track_mark_q <= '0;
      end else begin
        track_mark_q <= {track_mark_q[LockDelay-2:0], track_entry};
      end

      if (close || begin_attempt) begin
        lock_active_q <= 1'b0;
      end else if (group_start) begin
        lock_active_q <= 1'b1;
      end

      if ((lock_active_q || group_start) && lock_valid_i && (cfg_i.lock_words != '0)) begin
        group_words_q <= group_full ? 8'd0 : group_words;
        group_sum_q   <= group_full ? '0 : group_sum;
      end

      if (begin_attempt) begin
        lock_done_q <= 1'b0;
      end else if (lock_fail) begin
        lock_done_q <= 1'b1;
      end

      if (close || begin_attempt || want[SlotLock]) begin
        lock_pending_q <= 1'b0;
      end else if (lock_fail && !lock_done_q) begin
        lock_pending_q <= 1'b1;
      end
    end
  end

  // ===========================================================================
  // Load status
  // ===========================================================================
  logic [StepWidth-1:0] load_phase_q;
  logic [ MagWidth-1:0] load_mag_q;
  logic                 load_held_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_phase_q <= '0;
      load_mag_q   <= '0;
      load_held_q  <= 1'b0;
    end else begin
      if (nco_load_o) begin
        load_phase_q <= nco_phase_o;
      end
      if (find_load) begin
        load_mag_q <= outcome_i.mag;
      end
      if (find_load) begin
        load_held_q <= held_load;
      end else if (refine_apply && refine_held) begin
        load_held_q <= 1'b1;
      end
    end
  end

  assign load_phase_o = load_phase_q;
  assign load_mag_o   = load_mag_q;
  assign load_held_o  = load_held_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  logic [  Candidates-1:0] want_count;

  logic [ReserveWidth-1:0] pushed_total;
  logic [ReserveWidth-1:0] used;

  assign used = ReserveWidth'(event_count_i) + reserved_q;
  assign want_count = Candidates'(want[0]) + Candidates'(want[1]) + Candidates'(want[2]) +
                      Candidates'(want[3]);
  assign pushed_total = ReserveWidth'(pushed_q) + ReserveWidth'(push_count_o);

  // |sat_32(H) - dF'| of a refinement that took the held frequency back
  logic signed [FreqWidth+1:0] held_distance;
  logic        [  FreqWidth:0] held_gap;
  logic        [  FreqWidth:0] held_limit;
  logic        [         15:0] freq_tol_q    [2];

  assign held_distance = (FreqWidth + 2)'(fit_i.held_freq) - (FreqWidth + 2)'(fit_i.refine_freq);
  assign held_gap = (FreqWidth + 1)'(held_distance[FreqWidth+1] ? -held_distance : held_distance);
  assign held_limit = (FreqWidth + 1)'({freq_tol_q[1], 8'd0});

  // the fit compares with FREQ_TOL two cycles ahead of the refinement slot
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      freq_tol_q <= '{default: '0};
    end else begin
      freq_tol_q[0] <= cfg_i.freq_tol;
      freq_tol_q[1] <= freq_tol_q[0];
    end
  end

  `NRC_ASSERT(EventsFitPorts_A, want_count <= Candidates'(EventPorts))
  `NRC_ASSERT(AttemptWithinBudget_A, begin_attempt || (pushed_total <= ReserveWidth'(budget_q)))
  `NRC_ASSERT(RoomMatchesQueue_A, room_q == (used <= ReserveWidth'(EventDepth - AttemptEvents)))
  `NRC_ASSERT(RoomPlainMatchesQueue_A,
              room_plain_q == (used <= ReserveWidth'(EventDepth - PlainEvents)))
  `NRC_ASSERT(QueueNeverOverfills_A,
              (ReserveWidth'(event_count_i) + reserved_q) <= ReserveWidth'(EventDepth))
  `NRC_ASSERT(LoadStepStable_A, nco_load_o |-> $stable(nco_step_o))
  `NRC_ASSERT(LoadPhaseBelowStep_A, !nco_load_o || (nco_phase_o < nco_step_o))
  `NRC_ASSERT(FindLoadOnlyInSearch_A, !find_load || (state_q == AcqSearch))
  `NRC_ASSERT(LoadEndsAfterLoadWords_A,
              (state_q == AcqLoad) |-> ##[0:LoadWordsMax+2] (state_q != AcqLoad))
  `NRC_ASSERT(RefineAfterMeasuredLoad_A,
              !refine_apply || (refine_pending_q == 1'b0 && !load_held_q))
  `NRC_ASSERT(RefineOnInactiveWord_A, !refine_apply || (loop_o == LoopOff))
  `NRC_ASSERT(ResumeLoadNotRefined_A, !(find_load && resumed_q) || (fit_i.refine_words == '0))
  `NRC_ASSERT(HeldRefineAfterHeldStart_A,
              !(refine_apply && refine_held) || (!resumed_q && (base_q == zone_step_q)))
  `NRC_ASSERT(HeldRefineWithinTol_A, !(refine_apply && refine_held) || (held_gap <= held_limit))
  `NRC_COVER(HeldTakenBack_C, refine_apply && refine_held)
  `NRC_COVER(HeldRefinedToMeasure_C, refine_apply && !fresh_q && !refine_held)
  `NRC_ASSERT(RefineInsideLoad_A, !refine_apply || !load_exit_q)
  `NRC_ASSERT(KickOnlyBeforeRefineSlot_A,
              !kick_taken_q || refine_apply || gate_event || tag_i.start)
  `NRC_ASSERT(KickApartFromLoad_A, !(kick_valid_o && (find_load || preset_load || begin_attempt)))
  `NRC_ASSERT(LockOnlyInAttempt_A, !want[SlotLock] || open)
  `NRC_ASSERT(
      AcquireLeftExact_A,
      (state_q inside {AcqLoad, AcqAcquire}) |-> (acquire_left == (signed'(bit_count_i - acquire_end_q) < 0)))
  `NRC_ASSERT(WordBitsInRange_A, word_bits <= CountWidth'(Lanes))
  `NRC_ASSERT(BaseSettledBeforeLoad_A, find_load |-> (base_q == $past(base_q, 3)))
  `NRC_ASSERT(GainsChangeOnlyAtStart_A, !begin_attempt |=> $stable({acq_gain_q, trk_gain_q}))
  `NRC_ASSERT(AcqGainsFollowStart_A, !$past(begin_attempt, GainLead) |-> $stable(acq_gain_o))
  `NRC_ASSERT(TrkGainsFollowStart_A, !$past(begin_attempt, GainLead) |-> $stable(trk_gain_o))

endmodule
