// =============================================================================
// nrc_framer_records.sv : framer attempt records and event intake
// =============================================================================

`include "nrc_assert.svh"

module nrc_framer_records
  import nrc_pkg::*;
  import nrc_framer_pkg::*;
(
    input  logic                          clk_i,
    input  logic                          rst_ni,
    // stream
    input  logic                          in_valid_i,
    input  frame_index_t                  nco_count_i,
    output frame_index_t                  position_o,
    // event queue
    input  logic                          event_empty_i,
    input  seq_event_t                    event_i,
    output logic                          event_pop_o,
    // packing stage and emitter
    input  logic                          finish_i,
    input  logic          [SlotWidth-1:0] finish_slot_i,
    input  logic                          wedge_set_i,
    input  logic                          free_head_i,
    input  logic          [SlotWidth-1:0] tail_slot_i,
    // record state
    output record_array_t                 rec_o,
    output logic          [  Records-1:0] end_known_o,
    output logic          [  Records-1:0] bound_known_o,
    output logic          [  Records-1:0] bound_suspend_o,
    output logic          [  Records-1:0] finished_o,
    output logic          [  Records-1:0] wedge_o,
    output logic          [SlotWidth-1:0] head_slot_o,
    output logic          [ PtrWidth-1:0] rec_count_o,
    // owner of the next word
    output tag_t                          owner_tag_o,
    output search_t                       owner_search_o,
    output logic                          owner_lock_known_o,
    output frame_index_t                  owner_lock_o,
    // loss of lock of the tail record
    output logic                          tail_lock_known_o,
    output frame_index_t                  tail_lock_o
);

  localparam int unsigned LockSlots = 2;

  // ===========================================================================
  // Attempt records
  // ===========================================================================
  record_array_t                 rec_q;
  logic          [  Records-1:0] end_known_q;
  logic          [  Records-1:0] suspend_known_q;
  logic          [  Records-1:0] found_known_q;
  logic          [  Records-1:0] finished_q;
  logic          [  Records-1:0] wedge_q;
  logic          [  Records-1:0] judged;
  logic          [  Records-1:0] bound_known;
  logic          [  Records-1:0] bound_suspend;
  logic          [ PtrWidth-1:0] rd_ptr_q;
  logic          [ PtrWidth-1:0] wr_ptr_q;
  logic          [ PtrWidth-1:0] rec_count;
  logic          [SlotWidth-1:0] wr_slot;
  logic          [SlotWidth-1:0] newest_slot;
  logic          [SlotWidth-1:0] head_slot;
  logic          [SlotWidth-1:0] owner_slot_q;
  frame_index_t                  position_q;
  logic                          awaiting_end_q;
  logic                          suspended_q;
  logic                          lock_seen_q;
  logic                          found_seen_q;
  logic                          split_new;
  logic          [          5:0] mark_length;
  record_t                       new_record;
  logic                          take_start;
  logic                          take_end;
  logic                          to_record;

  frame_index_t                  event_index;

  assign event_index = event_i.index[FrameIndexWidth-1:0];
  assign rec_count = wr_ptr_q - rd_ptr_q;
  assign wr_slot = wr_ptr_q[SlotWidth-1:0];
  assign newest_slot = SlotWidth'(wr_ptr_q - 1'b1);
  assign head_slot = rd_ptr_q[SlotWidth-1:0];

  // A record is judged once its suspend no longer matters to the packing stage
  always_comb begin
    for (int r = 0; r < Records; r++) begin
      bound_suspend[r] = suspend_known_q[r] && !rec_q[r].resumed;
      bound_known[r]   = bound_suspend[r] || end_known_q[r];
      judged[r]        = finished_q[r] || wedge_q[r] || rec_q[r].markless;
    end
  end

  // A mark length above 32 acts as 32, also for the data offsets. Lengths
  // below 8 are outside the field range and taken as 8.
  always_comb begin
    mark_length = event_i.sync.length;
    if (event_i.sync.length > 6'(SyncWidth)) begin
      mark_length = 6'(SyncWidth);
    end else if (event_i.sync.length < 6'(MinMarkLength)) begin
      mark_length = 6'(MinMarkLength);
    end
  end

  // A split point past the sector end is no split at all
  assign split_new = (event_i.split_bits != '0) && (event_i.split_bits < event_i.sector_bits);

  always_comb begin
    new_record           = '0;
    new_record.start     = event_index;
    new_record.pattern   = event_i.sync.pattern;
    new_record.length    = mark_length;
    new_record.tolerance = event_i.sync.tolerance;
    new_record.data_lo   = OffsetWidth'(event_i.sync.win_lo) + OffsetWidth'(mark_length);
    new_record.data_hi   = OffsetWidth'(event_i.sync.win_hi) + OffsetWidth'(mark_length);
    new_record.quota     = split_new ? event_i.split_bits : event_i.sector_bits;
    new_record.rest      = split_new ? (event_i.sector_bits - event_i.split_bits) : '0;
  end

  // A suspend in the first part of a split sector may open a wedge. Any
  // other suspend ends the attempt like a servo-gate rise.
  logic split_suspend;

  assign split_suspend = (event_i.kind == EvSuspend) && (rec_q[newest_slot].rest != '0) &&
                         !rec_q[newest_slot].resumed && !suspend_known_q[newest_slot] &&
                         !end_known_q[newest_slot];

  // ---------------------------------------------------------------------------
  // Loss-of-lock indices
  // ---------------------------------------------------------------------------
  // A lock index matters until the last beat of its packet has left, which
  // spans at most two records at a time in practice. A third one waits at the
  // queue head.
  logic         [LockSlots-1:0]                lock_valid_q;
  logic         [LockSlots-1:0][SlotWidth-1:0] lock_slot_q;
  frame_index_t [LockSlots-1:0]                lock_index_q;
  logic         [LockSlots-1:0]                lock_owner;
  logic         [LockSlots-1:0]                lock_tail;
  logic         [LockSlots-1:0]                lock_newest;
  logic                                        lock_full;
  logic                                        lock_pick;

  assign lock_full = &lock_valid_q;
  assign lock_pick = lock_valid_q[0];

  // ---------------------------------------------------------------------------
  // Parked resume
  // ---------------------------------------------------------------------------
  // The resume replaces the search settings of its record. When it arrives
  // before the packing stage has judged the suspend, those settings are still
  // in use, so the resume and the found index after it are parked here and
  // replayed after the judgement. A second record that needs the store
  // meanwhile waits at the queue head.
  logic                           park_q;
  logic         [  SlotWidth-1:0] park_slot_q;
  frame_index_t                   park_index_q;
  logic         [  SyncWidth-1:0] park_pattern_q;
  logic         [            5:0] park_length_q;
  logic         [            5:0] park_tolerance_q;
  logic         [OffsetWidth-1:0] park_lo_q;
  logic         [OffsetWidth-1:0] park_hi_q;
  logic                           park_found_q;
  frame_index_t                   park_found_index_q;
  logic                           replay;
  logic                           must_park;
  logic                           park;
  logic                           parked_newest;
  logic                           hold_event;

  assign replay = park_q && judged[park_slot_q];
  assign parked_newest = park_q && (park_slot_q == newest_slot);
  assign must_park = awaiting_end_q && (rec_count != '0) && (event_i.kind == EvResume) &&
                     bound_suspend[newest_slot] && !judged[newest_slot];
  assign hold_event = (must_park && park_q) ||
                      (awaiting_end_q && (rec_count != '0) && (event_i.kind == EvLock) &&
                       lock_full && !(|lock_newest));

  // The replay takes the record port for its cycle
  assign take_start  = !event_empty_i && !replay && (event_i.kind == EvStart) &&
                       (rec_count != PtrWidth'(Records));
  assign take_end = !event_empty_i && !replay && (event_i.kind != EvStart) && !hold_event;
  assign event_pop_o = take_start || take_end;
  assign park = take_end && must_park;

  // Events of an attempt whose packet has already been delivered are dropped
  assign to_record = take_end && awaiting_end_q && (rec_count != '0) && !must_park;

  logic set_found;
  logic park_found;

  // A found index after a resume that was not applied belongs to no part, so
  // it is dropped rather than written over the first part of a judged record
  assign set_found  = to_record && (event_i.kind == EvFound) && !parked_newest &&
                      !bound_suspend[newest_slot];
  assign park_found = to_record && (event_i.kind == EvFound) && parked_newest;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      park_q       <= 1'b0;
      park_slot_q  <= '0;
      park_found_q <= 1'b0;
    end else begin
      if (park) begin
        park_q       <= 1'b1;
        park_slot_q  <= newest_slot;
        park_found_q <= 1'b0;
      end else if (replay) begin
        park_q       <= 1'b0;
        park_found_q <= 1'b0;
      end
      if (park_found) begin
        park_found_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (park) begin
      park_index_q     <= event_index;
      park_pattern_q   <= event_i.sync.pattern;
      park_length_q    <= mark_length;
      park_tolerance_q <= event_i.sync.tolerance;
      park_lo_q        <= new_record.data_lo;
      park_hi_q        <= new_record.data_hi;
    end
    if (park_found) begin
      park_found_index_q <= event_index;
    end
  end

  // ---------------------------------------------------------------------------
  // Record updates, from the queue head or from the store
  // ---------------------------------------------------------------------------
  // Queue events go straight to the newest record. Only a resume and its found
  // index can come from the store, so the slot multiplexer stays off the span
  // compare.
  logic                           set_suspend;
  logic                           set_end;
  logic                           first_bound;
  logic                           set_lock;
  logic                           apply_resume;
  logic                           replay_found;
  logic         [  SlotWidth-1:0] resume_slot;
  frame_index_t                   resume_index;
  logic         [  SyncWidth-1:0] resume_pattern;
  logic         [            5:0] resume_length;
  logic         [            5:0] resume_tolerance;
  logic         [OffsetWidth-1:0] resume_lo;
  logic         [OffsetWidth-1:0] resume_hi;
  frame_index_t                   span;
  logic         [OffsetWidth-1:0] span_low;
  logic                           span_far;
  logic         [OffsetWidth-1:0] first_offset;
  frame_index_t                   resume_span;
  logic                           resume_short;

  assign set_suspend = to_record && split_suspend;
  assign set_end = to_record && !end_known_q[newest_slot] && !split_suspend &&
                   ((event_i.kind == EvEnd) || (event_i.kind == EvSuspend));
  assign first_bound = set_suspend || (set_end && !bound_suspend[newest_slot]);
  assign set_lock = to_record && (event_i.kind == EvLock) && !(|lock_newest);
  assign replay_found = replay && park_found_q && apply_resume;

  // Span F - B against the earliest and the latest data start of the window
  assign span = event_index - rec_q[newest_slot].start;
  assign span_low = span[OffsetWidth-1:0];
  assign span_far = (span[FrameIndexWidth-1:OffsetWidth] != '0);
  assign first_offset = (rec_q[newest_slot].data_lo < rec_q[newest_slot].data_hi) ?
                        rec_q[newest_slot].data_lo : rec_q[newest_slot].data_hi;

  // second part
  always_comb begin
    resume_slot = newest_slot;
    resume_index = event_index;
    resume_pattern = event_i.sync.pattern;
    resume_length = mark_length;
    resume_tolerance = event_i.sync.tolerance;
    resume_lo = new_record.data_lo;
    resume_hi = new_record.data_hi;
    apply_resume     = to_record && (event_i.kind == EvResume) && bound_suspend[newest_slot] &&
                       wedge_q[newest_slot];
    if (replay) begin
      resume_slot      = park_slot_q;
      resume_index     = park_index_q;
      resume_pattern   = park_pattern_q;
      resume_length    = park_length_q;
      resume_tolerance = park_tolerance_q;
      resume_lo        = park_lo_q;
      resume_hi        = park_hi_q;
      apply_resume     = bound_suspend[park_slot_q] && wedge_q[park_slot_q];
    end
  end

  // Only a parked resume can find its end already taken, so the end is
  // measured against the new start from the store alone
  assign resume_span = rec_q[park_slot_q].end_index - park_index_q;
  assign resume_short = replay && end_known_q[park_slot_q] &&
                        (resume_span[FrameIndexWidth-1:OffsetWidth] == '0) &&
                        (resume_span[OffsetWidth-1:0] < park_hi_q);

  always_ff @(posedge clk_i) begin
    if (take_start) begin
      rec_q[wr_slot] <= new_record;
    end

    if (set_found) begin
      rec_q[newest_slot].found <= event_index;
    end
    if (set_suspend) begin
      rec_q[newest_slot].suspend_index <= event_index;
    end
    if (set_end) begin
      rec_q[newest_slot].end_index <= event_index;
      rec_q[newest_slot].cause     <= end_cause_of(event_i.kind, event_i.cause);
    end
    if (first_bound) begin
      rec_q[newest_slot].markless  <= !rec_q[newest_slot].resumed && !span_far &&
                                      (span_low < first_offset);
      rec_q[newest_slot].cut_short <= !span_far && (span_low < rec_q[newest_slot].data_hi);
    end

    if (apply_resume) begin
      rec_q[resume_slot].start     <= resume_index;
      rec_q[resume_slot].pattern   <= resume_pattern;
      rec_q[resume_slot].length    <= resume_length;
      rec_q[resume_slot].tolerance <= resume_tolerance;
      rec_q[resume_slot].data_lo   <= resume_lo;
      rec_q[resume_slot].data_hi   <= resume_hi;
      rec_q[resume_slot].quota     <= rec_q[resume_slot].rest;
      rec_q[resume_slot].resumed   <= 1'b1;
      rec_q[resume_slot].cut_short <= resume_short;
    end
    if (replay_found) begin
      rec_q[park_slot_q].found <= park_found_index_q;
    end
  end

  // lock indices, released with the record
  always_comb begin
    for (int i = 0; i < LockSlots; i++) begin
      lock_owner[i]  = lock_valid_q[i] && (lock_slot_q[i] == owner_slot_q);
      lock_tail[i]   = lock_valid_q[i] && (lock_slot_q[i] == tail_slot_i);
      lock_newest[i] = lock_valid_q[i] && (lock_slot_q[i] == newest_slot);
    end
    owner_lock_known_o = |lock_owner;
    owner_lock_o       = lock_owner[1] ? lock_index_q[1] : lock_index_q[0];
    tail_lock_known_o  = |lock_tail;
    tail_lock_o        = lock_tail[1] ? lock_index_q[1] : lock_index_q[0];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lock_valid_q <= '0;
      lock_slot_q  <= '0;
    end else begin
      for (int i = 0; i < LockSlots; i++) begin
        if (free_head_i && (lock_slot_q[i] == head_slot)) begin
          lock_valid_q[i] <= 1'b0;
        end
      end
      if (set_lock && !(free_head_i && (head_slot == newest_slot))) begin
        lock_valid_q[lock_pick] <= 1'b1;
        lock_slot_q[lock_pick]  <= newest_slot;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (set_lock) begin
      lock_index_q[lock_pick] <= event_index;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_ptr_q        <= '0;
      wr_ptr_q        <= '0;
      awaiting_end_q  <= 1'b0;
      suspended_q     <= 1'b0;
      lock_seen_q     <= 1'b0;
      found_seen_q    <= 1'b0;
      end_known_q     <= '0;
      suspend_known_q <= '0;
      found_known_q   <= '0;
      finished_q      <= '0;
      wedge_q         <= '0;
    end else begin
      if (take_start) begin
        wr_ptr_q                 <= wr_ptr_q + 1'b1;
        awaiting_end_q           <= 1'b1;
        suspended_q              <= 1'b0;
        lock_seen_q              <= 1'b0;
        found_seen_q             <= 1'b0;
        end_known_q[wr_slot]     <= 1'b0;
        suspend_known_q[wr_slot] <= 1'b0;
        found_known_q[wr_slot]   <= 1'b0;
        finished_q[wr_slot]      <= 1'b0;
        wedge_q[wr_slot]         <= 1'b0;
      end
      if (take_end) begin
        unique case (event_i.kind)
          EvEnd: begin
            awaiting_end_q <= 1'b0;
            suspended_q    <= 1'b0;
          end
          EvSuspend: suspended_q <= 1'b1;
          EvResume: begin
            suspended_q  <= 1'b0;
            found_seen_q <= 1'b0;
          end
          EvLock: lock_seen_q <= 1'b1;
          EvFound: found_seen_q <= 1'b1;
          default: ;
        endcase
      end
      if (set_suspend) begin
        suspend_known_q[newest_slot] <= 1'b1;
      end
      if (set_end) begin
        end_known_q[newest_slot] <= 1'b1;
      end
      if (set_found) begin
        found_known_q[newest_slot] <= 1'b1;
      end
      if (apply_resume) begin
        found_known_q[resume_slot] <= 1'b0;
      end
      if (replay_found) begin
        found_known_q[park_slot_q] <= 1'b1;
      end
      if (wedge_set_i) begin
        wedge_q[finish_slot_i] <= 1'b1;
      end
      if (finish_i) begin
        finished_q[finish_slot_i] <= 1'b1;
      end
      if (free_head_i) begin
        rd_ptr_q <= rd_ptr_q + 1'b1;
      end
    end
  end

  // ===========================================================================
  // Owner of the next word
  // ===========================================================================
  // A word belongs to the first record that has word-level work left and whose
  // end index lies beyond the word. Records whose bound comes before the sync
  // window are skipped and answered by the emitter alone. A part without a
  // found index is searched like any other and gives up at its window end or
  // its bound, because the bound may arrive after the window has closed. A record with a wedge keeps its words
  // past the end until its packet is closed, because a replayed resume can
  // reach the packing stage only a few words before the end. So does the first
  // part of a split sector, whose split beat may leave before an end that
  // closes the packet from the wedge.
  logic                    owner_found;
  logic    [ PtrWidth-1:0] owner_ptr;
  logic    [SlotWidth-1:0] owner_slot;
  logic                    owner_valid_q;
  logic    [ PtrWidth-1:0] owner_ptr_q;
  logic                    owner_end_known_q;
  record_t                 owner;
  logic                    owner_suspend;

  always_comb begin
    owner_found = 1'b0;
    owner_ptr   = rd_ptr_q;
    for (int i = Records - 1; i >= 0; i--) begin
      logic [PtrWidth-1:0] ptr;
      logic [SlotWidth-1:0] slot;
      int ahead;
      logic kept;
      logic passed;
      ptr = rd_ptr_q + PtrWidth'(i);
      slot = ptr[SlotWidth-1:0];
      ahead = int'(signed'(rec_q[slot].end_index - position_q));
      kept = wedge_q[slot] || ((rec_q[slot].rest != '0) && !rec_q[slot].resumed);
      passed = (bound_known[slot] && rec_q[slot].markless) ||
               (end_known_q[slot] && (ahead <= (in_valid_i ? LaneBits : 0)) &&
                (finished_q[slot] || !kept));
      if ((PtrWidth'(i) < rec_count) && !passed) begin
        owner_found = 1'b1;
        owner_ptr   = ptr;
      end
    end
  end

  assign owner_slot = owner_ptr[SlotWidth-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owner_valid_q     <= 1'b0;
      owner_ptr_q       <= '0;
      owner_end_known_q <= 1'b0;
    end else begin
      owner_valid_q     <= owner_found;
      owner_ptr_q       <= owner_ptr;
      owner_end_known_q <= bound_known[owner_slot];
    end
  end

  // The record is read again with the word, so a resume or an end taken since
  // the selection is seen together with the fields it changed
  assign owner_slot_q = owner_ptr_q[SlotWidth-1:0];
  assign owner = rec_q[owner_slot_q];
  assign owner_suspend = bound_suspend[owner_slot_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      position_q <= '0;
    end else if (in_valid_i) begin
      position_q <= position_q + FrameIndexWidth'(Lanes);
    end
  end

  // An end during the wedge counts only when no resume is parked before it
  always_comb begin
    owner_tag_o           = '0;
    owner_tag_o.owned     = owner_valid_q;
    owner_tag_o.ptr       = owner_ptr_q;
    owner_tag_o.end_known = owner_suspend || end_known_q[owner_slot_q];
    owner_tag_o.split     = (owner.rest != '0) && !owner.resumed;
    owner_tag_o.resumed   = owner.resumed;
    owner_tag_o.cause     = owner_suspend ? CauseServoEarly : owner.cause;
    owner_tag_o.cut_short = owner.cut_short;
    owner_tag_o.ended     = end_known_q[owner_slot_q] && !(park_q && (park_slot_q == owner_slot_q));
    owner_tag_o.end_cause = owner.cause;
    owner_tag_o.quota     = owner.quota;
  end

  always_comb begin
    owner_search_o             = '0;
    owner_search_o.start       = owner.start;
    owner_search_o.found_known = found_known_q[owner_slot_q];
    owner_search_o.found       = owner.found;
    owner_search_o.pattern     = owner.pattern;
    owner_search_o.length      = owner.length;
    owner_search_o.tolerance   = owner.tolerance;
    owner_search_o.data_lo     = owner.data_lo;
    owner_search_o.data_hi     = owner.data_hi;
    owner_search_o.bound       = owner_suspend ? owner.suspend_index : owner.end_index;
  end

  assign position_o      = position_q;
  assign rec_o           = rec_q;
  assign end_known_o     = end_known_q;
  assign bound_known_o   = bound_known;
  assign bound_suspend_o = bound_suspend;
  assign finished_o      = finished_q;
  assign wedge_o         = wedge_q;
  assign head_slot_o     = head_slot;
  assign rec_count_o     = rec_count;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  logic start_early;
  logic resume_early;
  logic found_early;
  logic nco_leads;
  logic event_ahead;
  logic streaming_q;

  assign start_early = int'(signed'(event_index + FrameIndexWidth'(new_record.data_lo) - position_q)) >=
                       StartMargin;
  assign resume_early = int'(signed'(resume_index + FrameIndexWidth'(resume_lo) - position_q)) >=
                        ResumeMargin;
  assign found_early = int'(signed'(park_found_index_q - position_q)) >= 0;
  assign nco_leads = int'(signed'(nco_count_i - position_q)) >= LeadMargin;
  assign event_ahead = int'(signed'(event_index - position_q)) >= StartMargin;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      streaming_q <= 1'b0;
    end else if (in_valid_i) begin
      streaming_q <= 1'b1;
    end
  end

  // event order within an attempt
  `NRC_ASSERT(
      EventKindKnown_A,
      event_empty_i || (event_i.kind inside {EvStart, EvEnd, EvSuspend, EvResume, EvLock, EvFound}))
  `NRC_ASSERT(EndFollowsStart_A, !(take_end && (event_i.kind == EvEnd) && !awaiting_end_q))
  `NRC_ASSERT(StartFollowsEnd_A, !(take_start && awaiting_end_q))
  `NRC_ASSERT(EventInsideAttempt_A, !(take_end && !awaiting_end_q))
  `NRC_ASSERT(SuspendNotNested_A, !(take_end && (event_i.kind == EvSuspend) && suspended_q))
  `NRC_ASSERT(ResumeFollowsSuspend_A, !(take_end && (event_i.kind == EvResume) && !suspended_q))
  `NRC_ASSERT(OneLockPerAttempt_A, !(take_end && (event_i.kind == EvLock) && lock_seen_q))
  `NRC_ASSERT(OneFoundPerPart_A, !(take_end && (event_i.kind == EvFound) && found_seen_q))
  `NRC_ASSERT(FoundOutsideWedge_A, !(take_end && (event_i.kind == EvFound) && suspended_q))
  `NRC_ASSERT(HoldOnlyWhenStoreBusy_A, !(hold_event && !park_q && !lock_full))
  `NRC_ASSERT(LockStoreOneEntryPerRecord_A, !(set_lock && (|lock_newest)))

  // timing of events against the stream
  `NRC_ASSERT(StartInTime_A, !(take_start && streaming_q) || start_early)
  `NRC_ASSERT(ResumeInTime_A, !apply_resume || resume_early)
  `NRC_ASSERT(ParkedFoundInTime_A, !replay_found || found_early)
  `NRC_ASSERT(EndInTime_A, !(in_valid_i && owner_valid_q && !owner_end_known_q) || nco_leads)
  `NRC_ASSERT(EventAheadOfStream_A,
              !(take_end && streaming_q && (event_i.kind != EvResume)) || event_ahead)
  `NRC_ASSERT(OwnerHasMarkRoom_A, !(owner_valid_q && owner_end_known_q && owner.markless))

  // one record for every attempt in flight
  `NRC_ASSERT(RecordForEveryStart_A,
              event_empty_i || (event_i.kind != EvStart) || (rec_count != PtrWidth'(Records)))

  // split sectors
  `NRC_ASSERT(ResumeOnlyAfterWedge_A, !(apply_resume && finished_q[resume_slot]))
  `NRC_ASSERT(ParkOnlyWhenFree_A, !(park && park_q))

endmodule
