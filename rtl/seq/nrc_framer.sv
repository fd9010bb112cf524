// =============================================================================
// nrc_framer.sv : sector framer from sync mark to packet beats
// =============================================================================

`include "nrc_assert.svh"

module nrc_framer
  import nrc_pkg::*;
(
    input  logic       clk_i,
    input  logic       rst_ni,
    // detector words
    input  logic       in_valid_i,
    input  det_word_t  in_i,
    input  bit_index_t nco_count_i,
    // event queue
    input  logic       event_empty_i,
    input  seq_event_t event_i,
    output logic       event_pop_o,
    // beats to the skid buffer
    output logic       beat_valid_o,
    output beat_t      beat_o,
    // status
    output logic       packet_o,
    output logic       packet_done_o,
    output logic       packet_bad_o
);

  localparam int unsigned Records = 16;
  localparam int unsigned LockSlots = 2;
  localparam int unsigned SlotWidth = $clog2(Records);
  localparam int unsigned PtrWidth = SlotWidth + 1;
  localparam int unsigned OffsetWidth = WinWidth + 1;
  localparam int unsigned DistanceWidth = 8;
  localparam int unsigned LeftWidth = SectorWidth + 1;
  localparam int unsigned QueueDepth = 4;
  localparam int unsigned QueueSlotWidth = $clog2(QueueDepth);
  localparam int unsigned QueuePtrWidth = QueueSlotWidth + 1;
  localparam int unsigned ByteWidth = 8;
  localparam int unsigned MinMarkLength = 8;
  localparam int unsigned BeatWidth = Lanes * ByteWidth;

  // Margins in bits between the stream position and the NCO count or an event
  localparam int LaneBits = Lanes;
  localparam int EndMargin = 16;
  localparam int LeadMargin = 3 * Lanes + 1;
  localparam int StartMargin = 2 * Lanes + 1;
  localparam int ResumeMargin = Lanes + 1;
  localparam int PassMargin = 3 * Lanes;

  // An end found by the preamble timeout reaches the queue only after the last
  // window has passed the correlator and the CORDIC, well after its index. The
  // NCO must therefore pass a limit by this much more before the framer treats
  // the absence of an event as proof.
  localparam int EventLag = 64;
  localparam int ClearMargin = EndMargin + EventLag;

  typedef enum logic [2:0] {
    FrSearch,
    FrData,
    FrHeld,
    FrWedge,
    FrDone
  } frame_state_e;

  // The end is the attempt's end, or a suspend that ends it. A suspend that
  // may open a wedge bounds the first segment only and is kept apart.
  typedef struct packed {
    bit_index_t             start;
    logic [SyncWidth-1:0]   pattern;
    logic [5:0]             length;
    logic [5:0]             tolerance;
    logic [OffsetWidth-1:0] data_lo;
    logic [OffsetWidth-1:0] data_hi;
    logic [SectorWidth-1:0] quota;
    logic [SectorWidth-1:0] rest;
    bit_index_t             end_index;
    cause_e                 cause;
    bit_index_t             suspend_index;
    logic                   resumed;
    logic                   markless;
    logic                   cut_short;
  } record_t;

  // The bound of a word is the split suspend in the first segment, else the end
  typedef struct packed {
    logic                   owned;
    logic [PtrWidth-1:0]    ptr;
    logic                   end_known;
    logic                   suspend;
    logic                   split;
    logic                   resumed;
    cause_e                 cause;
    logic                   cut_short;
    logic                   ended;
    cause_e                 end_cause;
    logic [SectorWidth-1:0] quota;
  } tag_t;

  function automatic logic [Lanes-1:0] prefix_keep(logic [4:0] lanes);
    if (lanes >= 5'(Lanes)) begin
      return '1;
    end
    return Lanes'((9'd1 << lanes) - 9'd1);
  endfunction

  function automatic logic [BeatWidth-1:0] keep_lanes(logic [BeatWidth-1:0] data,
                                                      logic [Lanes-1:0] keep);
    logic [BeatWidth-1:0] kept;
    for (int i = 0; i < Lanes; i++) begin
      kept[ByteWidth*i+:ByteWidth] = keep[i] ? data[ByteWidth*i+:ByteWidth] : '0;
    end
    return kept;
  endfunction

  function automatic beat_t empty_end(logic sop, cause_e cause);
    beat_t beat;
    beat       = '0;
    beat.last  = 1'b1;
    beat.sop   = sop;
    beat.bad   = 1'b1;
    beat.cause = cause;
    return beat;
  endfunction

  // A preamble timeout outranks a missed mark
  function automatic cause_e miss_cause(cause_e bound_cause, logic cut_short);
    if (bound_cause == CauseNoPreamble) begin
      return CauseNoPreamble;
    end
    return cut_short ? bound_cause : CauseSyncMiss;
  endfunction

  function automatic cause_e end_cause_of(event_kind_e kind, cause_e cause);
    if (kind == EvSuspend) begin
      return CauseServoEarly;
    end else if ((cause == CauseServoEarly) || (cause == CauseNoPreamble)) begin
      return cause;
    end
    return CauseReadEarly;
  endfunction

  logic                       free_head;
  logic                       finish;
  logic       [SlotWidth-1:0] finish_slot;
  logic                       wedge_set;
  bit_index_t                 position_q;
  logic       [SlotWidth-1:0] owner_slot_q;
  logic       [SlotWidth-1:0] tail_slot_q;
  logic       [SlotWidth-1:0] head_slot;

  // ===========================================================================
  // Attempt records
  // ===========================================================================
  record_t                    rec_q           [Records];
  logic       [  Records-1:0] end_known_q;
  logic       [  Records-1:0] suspend_known_q;
  logic       [  Records-1:0] finished_q;
  logic       [  Records-1:0] wedge_q;
  logic       [  Records-1:0] judged;
  logic       [  Records-1:0] bound_known;
  logic       [  Records-1:0] bound_suspend;
  logic       [ PtrWidth-1:0] rd_ptr_q;
  logic       [ PtrWidth-1:0] wr_ptr_q;
  logic       [ PtrWidth-1:0] rec_count;
  logic       [SlotWidth-1:0] wr_slot;
  logic       [SlotWidth-1:0] newest_slot;
  logic                       awaiting_end_q;
  logic                       suspended_q;
  logic                       lock_seen_q;
  logic                       split_new;
  logic       [          5:0] mark_length;
  record_t                    new_record;
  logic                       take_start;
  logic                       take_end;
  logic                       to_record;

  assign rec_count = wr_ptr_q - rd_ptr_q;
  assign wr_slot = wr_ptr_q[SlotWidth-1:0];
  assign newest_slot = SlotWidth'(wr_ptr_q - 1'b1);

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
    new_record.start     = event_i.index;
    new_record.pattern   = event_i.sync.pattern;
    new_record.length    = mark_length;
    new_record.tolerance = event_i.sync.tolerance;
    new_record.data_lo   = OffsetWidth'(event_i.sync.win_lo) + OffsetWidth'(mark_length);
    new_record.data_hi   = OffsetWidth'(event_i.sync.win_hi) + OffsetWidth'(mark_length);
    new_record.quota     = split_new ? event_i.split_bits : event_i.sector_bits;
    new_record.rest      = split_new ? (event_i.sector_bits - event_i.split_bits) : '0;
  end

  // A suspend in the first segment of a split sector may open a wedge. Any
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
  logic       [LockSlots-1:0]                lock_valid_q;
  logic       [LockSlots-1:0][SlotWidth-1:0] lock_slot_q;
  bit_index_t [LockSlots-1:0]                lock_index_q;
  logic       [LockSlots-1:0]                lock_owner;
  logic       [LockSlots-1:0]                lock_tail;
  logic       [LockSlots-1:0]                lock_newest;
  logic                                      lock_full;
  logic                                      lock_pick;
  logic                                      owner_lock_known;
  bit_index_t                                owner_lock;
  logic                                      tail_lock_known;
  bit_index_t                                tail_lock_index;

  assign lock_full = &lock_valid_q;
  assign lock_pick = lock_valid_q[0];

  // ---------------------------------------------------------------------------
  // Parked resume
  // ---------------------------------------------------------------------------
  // The resume replaces the search settings of its record. When it arrives
  // before the packing stage has judged the suspend, those settings are still
  // in use, so the resume is parked here and replayed after the judgement.
  // A second record that needs the store meanwhile waits at the queue head.
  logic                         park_q;
  logic       [  SlotWidth-1:0] park_slot_q;
  bit_index_t                   park_index_q;
  logic       [  SyncWidth-1:0] park_pattern_q;
  logic       [            5:0] park_length_q;
  logic       [            5:0] park_tolerance_q;
  logic       [OffsetWidth-1:0] park_lo_q;
  logic       [OffsetWidth-1:0] park_hi_q;
  logic                         replay;
  logic                         must_park;
  logic                         park;
  logic                         hold_event;

  assign replay = park_q && judged[park_slot_q];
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

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      park_q      <= 1'b0;
      park_slot_q <= '0;
    end else if (park) begin
      park_q      <= 1'b1;
      park_slot_q <= newest_slot;
    end else if (replay) begin
      park_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (park) begin
      park_index_q     <= event_i.index;
      park_pattern_q   <= event_i.sync.pattern;
      park_length_q    <= mark_length;
      park_tolerance_q <= event_i.sync.tolerance;
      park_lo_q        <= new_record.data_lo;
      park_hi_q        <= new_record.data_hi;
    end
  end

  // ---------------------------------------------------------------------------
  // Record updates, from the queue head or from the store
  // ---------------------------------------------------------------------------
  // Queue events go straight to the newest record. Only a resume can come from
  // the store, so the slot multiplexer stays off the span compare.
  logic                         set_suspend;
  logic                         set_end;
  logic                         first_bound;
  logic                         set_lock;
  logic                         apply_resume;
  logic       [  SlotWidth-1:0] resume_slot;
  bit_index_t                   resume_index;
  logic       [  SyncWidth-1:0] resume_pattern;
  logic       [            5:0] resume_length;
  logic       [            5:0] resume_tolerance;
  logic       [OffsetWidth-1:0] resume_lo;
  logic       [OffsetWidth-1:0] resume_hi;
  bit_index_t                   span;
  logic       [OffsetWidth-1:0] span_low;
  logic                         span_far;
  logic       [OffsetWidth-1:0] first_offset;
  bit_index_t                   resume_span;
  logic                         resume_short;

  assign set_suspend = to_record && split_suspend;
  assign set_end = to_record && !end_known_q[newest_slot] && !split_suspend &&
                   ((event_i.kind == EvEnd) || (event_i.kind == EvSuspend));
  assign first_bound = set_suspend || (set_end && !bound_suspend[newest_slot]);
  assign set_lock = to_record && (event_i.kind == EvLock) && !(|lock_newest);

  // Span F - B against the earliest and the latest data start of the window
  assign span = event_i.index - rec_q[newest_slot].start;
  assign span_low = span[OffsetWidth-1:0];
  assign span_far = (span[IndexWidth-1:OffsetWidth] != '0);
  assign first_offset = (rec_q[newest_slot].data_lo < rec_q[newest_slot].data_hi) ?
                        rec_q[newest_slot].data_lo : rec_q[newest_slot].data_hi;

  // second segment
  always_comb begin
    resume_slot = newest_slot;
    resume_index = event_i.index;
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
                        (resume_span[IndexWidth-1:OffsetWidth] == '0) &&
                        (resume_span[OffsetWidth-1:0] < park_hi_q);

  always_ff @(posedge clk_i) begin
    if (take_start) begin
      rec_q[wr_slot] <= new_record;
    end

    if (set_suspend) begin
      rec_q[newest_slot].suspend_index <= event_i.index;
    end
    if (set_end) begin
      rec_q[newest_slot].end_index <= event_i.index;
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
  end

  // lock indices, released with the record
  always_comb begin
    for (int i = 0; i < LockSlots; i++) begin
      lock_owner[i]  = lock_valid_q[i] && (lock_slot_q[i] == owner_slot_q);
      lock_tail[i]   = lock_valid_q[i] && (lock_slot_q[i] == tail_slot_q);
      lock_newest[i] = lock_valid_q[i] && (lock_slot_q[i] == newest_slot);
    end
    owner_lock_known = |lock_owner;
    owner_lock       = lock_owner[1] ? lock_index_q[1] : lock_index_q[0];
    tail_lock_known  = |lock_tail;
    tail_lock_index  = lock_tail[1] ? lock_index_q[1] : lock_index_q[0];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lock_valid_q <= '0;
      lock_slot_q  <= '0;
    end else begin
      for (int i = 0; i < LockSlots; i++) begin
        if (free_head && (lock_slot_q[i] == head_slot)) begin
          lock_valid_q[i] <= 1'b0;
        end
      end
      if (set_lock && !(free_head && (head_slot == newest_slot))) begin
        lock_valid_q[lock_pick] <= 1'b1;
        lock_slot_q[lock_pick]  <= newest_slot;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (set_lock) begin
      lock_index_q[lock_pick] <= event_i.index;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_ptr_q        <= '0;
      wr_ptr_q        <= '0;
      awaiting_end_q  <= 1'b0;
      suspended_q     <= 1'b0;
      lock_seen_q     <= 1'b0;
      end_known_q     <= '0;
      suspend_known_q <= '0;
      finished_q      <= '0;
      wedge_q         <= '0;
    end else begin
      if (take_start) begin
        wr_ptr_q                 <= wr_ptr_q + 1'b1;
        awaiting_end_q           <= 1'b1;
        suspended_q              <= 1'b0;
        lock_seen_q              <= 1'b0;
        end_known_q[wr_slot]     <= 1'b0;
        suspend_known_q[wr_slot] <= 1'b0;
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
          EvResume:  suspended_q <= 1'b0;
          EvLock:    lock_seen_q <= 1'b1;
          default:   ;
        endcase
      end
      if (set_suspend) begin
        suspend_known_q[newest_slot] <= 1'b1;
      end
      if (set_end) begin
        end_known_q[newest_slot] <= 1'b1;
      end
      if (wedge_set) begin
        wedge_q[finish_slot] <= 1'b1;
      end
      if (finish) begin
        finished_q[finish_slot] <= 1'b1;
      end
      if (free_head) begin
        rd_ptr_q <= rd_ptr_q + 1'b1;
      end
    end
  end

  // ===========================================================================
  // Owner of the next word
  // ===========================================================================
  // A word belongs to the first record that has word-level work left and whose
  // end index lies beyond the word. Records without a possible mark are skipped
  // and answered by the emitter alone. A record with a wedge keeps its words
  // past the end until its packet is closed, because a replayed resume can
  // reach the packing stage only a few words before the end.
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
      logic signed [IndexWidth-1:0] ahead;
      logic passed;
      ptr = rd_ptr_q + PtrWidth'(i);
      slot = ptr[SlotWidth-1:0];
      ahead = signed'(rec_q[slot].end_index - position_q);
      passed = (bound_known[slot] && rec_q[slot].markless) ||
               (end_known_q[slot] && (ahead <= (in_valid_i ? LaneBits : 0)) &&
                (finished_q[slot] || !(bound_suspend[slot] || wedge_q[slot])));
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
      position_q <= position_q + 32'(Lanes);
    end
  end

  // ===========================================================================
  // Sync search
  // ===========================================================================
  tag_t                           owner_tag;
  logic       [ $bits(tag_t)-1:0] search_tag;
  tag_t                           tag;
  logic                           word_valid;
  det_word_t                      word;
  bit_index_t                     word_position;
  logic       [        Lanes-1:0] mark_end;
  logic                           window_closed;
  logic       [DistanceWidth-1:0] end_distance;
  logic       [DistanceWidth-1:0] lock_distance;
  logic       [DistanceWidth-1:0] nco_distance;

  // An end during the wedge counts only when no resume is parked before it
  always_comb begin
    owner_tag           = '0;
    owner_tag.owned     = owner_valid_q;
    owner_tag.ptr       = owner_ptr_q;
    owner_tag.end_known = owner_suspend || end_known_q[owner_slot_q];
    owner_tag.suspend   = owner_suspend;
    owner_tag.split     = (owner.rest != '0) && !owner.resumed;
    owner_tag.resumed   = owner.resumed;
    owner_tag.cause     = owner_suspend ? CauseServoEarly : owner.cause;
    owner_tag.cut_short = owner.cut_short;
    owner_tag.ended     = end_known_q[owner_slot_q] && !(park_q && (park_slot_q == owner_slot_q));
    owner_tag.end_cause = owner.cause;
    owner_tag.quota     = owner.quota;
  end

  nrc_sync_search #(
      .TagWidth     ($bits(tag_t)),
      .OffsetWidth  (OffsetWidth),
      .DistanceWidth(DistanceWidth)
  ) u_sync_search (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .in_valid_i     (in_valid_i),
      .in_i           (in_i),
      .position_i     (position_q),
      .nco_count_i    (nco_count_i),
      .tag_i          (owner_tag),
      .pattern_i      (owner.pattern),
      .length_i       (owner.length),
      .tolerance_i    (owner.tolerance),
      .start_i        (owner.start),
      .data_lo_i      (owner.data_lo),
      .data_hi_i      (owner.data_hi),
      .end_known_i    (owner_tag.end_known),
      .end_i          (owner_suspend ? owner.suspend_index : owner.end_index),
      .lock_known_i   (owner_lock_known),
      .lock_i         (owner_lock),
      .out_valid_o    (word_valid),
      .out_o          (word),
      .position_o     (word_position),
      .tag_o          (search_tag),
      .mark_end_o     (mark_end),
      .window_closed_o(window_closed),
      .end_distance_o (end_distance),
      .lock_distance_o(lock_distance),
      .nco_distance_o (nco_distance)
  );

  assign tag = tag_t'(search_tag);

  // ===========================================================================
  // Packing
  // ===========================================================================
  frame_state_e                                  state_q;
  frame_state_e                                  state_d;
  frame_state_e                                  state;
  logic                                          cur_valid_q;
  logic         [   PtrWidth-1:0]                cur_ptr_q;
  logic         [            2:0]                shift_q;
  logic         [            2:0]                shift_d;
  logic         [  LeftWidth-1:0]                left_q;
  logic         [  LeftWidth-1:0]                left_d;
  logic         [            4:0]                near_q;
  logic         [            4:0]                near_d;
  logic                                          sent_q;
  logic                                          sent_d;
  logic         [      Lanes-1:0][ByteWidth-1:0] carry_q;
  logic         [      Lanes-1:0][ByteWidth-1:0] lane_bytes;

  logic                                          owned;
  logic                                          fresh;
  logic                                          sent;
  logic                                          found;
  logic         [            2:0]                first;
  logic         [            3:0]                first_next;
  logic                                          match_word;
  logic                                          delivering;
  logic                                          end_near;
  logic                                          give_up;

  logic         [            3:0]                start_lane;
  logic         [            3:0]                pending;
  logic         [            3:0]                offset;
  logic         [  LeftWidth-1:0]                left;
  logic                                          sector_small;
  logic         [            4:0]                near;
  logic                                          left_near;
  logic                                          final_by_end;
  logic                                          split_point;
  logic                                          split_final;
  logic                                          split_hold;
  logic                                          final_beat;
  logic         [            3:0]                limit;
  logic         [            3:0]                word_bits;
  logic         [            4:0]                count;
  logic         [2*BeatWidth-1:0]                window_bytes;
  logic         [2*BeatWidth-1:0]                shifted;
  logic         [2*BeatWidth-1:0]                placed;
  logic         [  BeatWidth-1:0]                merged_low;
  logic                                          emit_first;
  logic                                          emit_second;
  logic         [      Lanes-1:0]                keep_first;
  logic         [      Lanes-1:0]                keep_second;

  logic                                          sector_short;
  logic                                          nco_clear;
  logic                                          lock_hit;
  logic                                          final_bad;
  logic                                          final_waits;
  beat_t                                         first_beat;
  beat_t                                         second_beat;
  beat_t                                         miss_beat;
  beat_t                                         close_beat;

  logic                                          push_a;
  logic                                          push_b;
  beat_t                                         push_a_beat;
  beat_t                                         push_b_beat;
  logic                                          tail_load;
  logic                                          tail_load_miss;
  logic                                          miss_waits;
  beat_t                                         tail_load_beat;

  always_comb begin
    for (int k = 0; k < Lanes; k++) begin
      lane_bytes[k] = {word.data[k], word.sample[k]};
    end
  end

  // Word context
  assign owned    = word_valid && tag.owned;
  assign fresh    = !cur_valid_q || (tag.ptr != cur_ptr_q);
  assign sent     = !fresh && sent_q;
  assign end_near = tag.end_known && (end_distance <= DistanceWidth'(Lanes));

  // A word searched with the resumed settings turns the wedge into a search
  always_comb begin
    if (fresh) begin
      state = FrSearch;
    end else if ((state_q == FrWedge) && tag.resumed) begin
      state = FrSearch;
    end else begin
      state = state_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Partial beat held across the wedge
  // ---------------------------------------------------------------------------
  logic                 patch_valid_q;
  logic [BeatWidth-1:0] patch_q;
  logic [BeatWidth-1:0] patch_d;
  logic [          3:0] patch_count_q;
  logic                 patch_on;
  logic [          3:0] patch_count;
  logic [    Lanes-1:0] patch_mask;

  assign patch_on    = patch_valid_q && !fresh;
  assign patch_count = patch_on ? patch_count_q : 4'd0;
  assign patch_mask  = prefix_keep(5'(patch_count));

  // First accepted mark
  always_comb begin
    found = 1'b0;
    first = '0;
    for (int k = Lanes - 1; k >= 0; k--) begin
      if (mark_end[k]) begin
        found = 1'b1;
        first = 3'(k);
      end
    end
  end

  assign first_next = 4'(first) + 4'd1;
  assign match_word = owned && (state == FrSearch) && found;
  assign delivering = match_word || (owned && (state == FrData));
  assign give_up = owned && (state == FrSearch) && !found && (window_closed || end_near);

  // Lanes of this word up to the data limit, after the pending tail of the
  // previous word. On the mark word the data start at lane first + 1, behind
  // any lanes held from before the wedge.
  assign start_lane = match_word ? first_next : 4'd0;
  assign pending = match_word ? patch_count : {1'b0, 3'd0 - shift_q};
  assign offset = match_word ? first_next : ((shift_q == '0) ? 4'd8 : {1'b0, shift_q});

  // Bits left to the segment limit, in full for the count and saturated at 31
  // for the compares that sit behind the mark priority encoder
  assign left = match_word ? (LeftWidth'(first_next) + LeftWidth'(tag.quota)) : left_q;
  assign sector_small = (tag.quota[SectorWidth-1:4] == '0);
  assign near = !match_word ? near_q : sector_small ? (5'(first_next) + 5'(tag.quota[3:0])) : '1;
  assign left_near = near <= 5'(Lanes);
  assign final_by_end = end_near && (end_distance < DistanceWidth'(near));

  // Sector badness needs the end index up to 16 bits past the last data bit
  assign sector_short = tag.end_known && (9'(end_distance) < (9'(near) + 9'(EndMargin)));
  assign nco_clear = 9'(nco_distance) >= (9'(near) + 9'(EndMargin + ClearMargin));
  assign lock_hit = lock_distance < DistanceWidth'(near);

  // At the split point the packet stays open only behind a suspend that
  // leaves room for the pad
  assign split_point = left_near && tag.split && !final_by_end;
  assign split_final = split_point && tag.end_known && (!tag.suspend || sector_short);
  assign split_hold = delivering && split_point && !split_final;
  assign final_beat = final_by_end || (left_near && (!tag.split || split_final));

  assign limit = final_by_end ? 4'(end_distance) : (left_near ? 4'(near) : 4'd8);
  assign word_bits = (limit > start_lane) ? (limit - start_lane) : 4'd0;
  assign count = 5'(pending) + 5'(word_bits);

  // On the mark word after a wedge the data move up behind the held lanes. The
  // shift amount is a register, so this second shifter stays off the path
  // from the mark encoder.
  assign window_bytes = {lane_bytes, match_word ? lane_bytes : carry_q};
  assign shifted = window_bytes >> (ByteWidth * offset);
  assign placed = match_word ? (shifted << (ByteWidth * patch_count)) : shifted;
  // A full beat at the split point is held as well, so that the last beat
  // of a packet ended in the wedge still carries data
  assign emit_first = delivering &&
                      (final_beat || (split_hold ? (count > 5'(Lanes)) : (count >= 5'(Lanes))));
  assign emit_second = delivering && final_beat && (count > 5'(Lanes));
  assign keep_first = prefix_keep(count);
  assign keep_second = prefix_keep(count - 5'(Lanes));

  always_comb begin
    for (int i = 0; i < Lanes; i++) begin
      merged_low[ByteWidth*i+:ByteWidth] = patch_mask[i] ? patch_q[ByteWidth*i+:ByteWidth] :
                                           placed[ByteWidth*i+:ByteWidth];
    end
  end

  assign final_bad   = final_by_end || sector_short || split_final;
  assign final_waits = !final_by_end && !tag.end_known && !nco_clear;

  always_comb begin
    first_beat      = '0;
    first_beat.keep = keep_first;
    first_beat.data = keep_lanes(merged_low, keep_first);
    first_beat.sop  = !sent;
    first_beat.last = final_beat && !emit_second;
    if (first_beat.last && final_bad) begin
      first_beat.bad   = 1'b1;
      first_beat.cause = tag.cause;
    end else if (first_beat.last && lock_hit) begin
      first_beat.bad   = 1'b1;
      first_beat.cause = CauseLossOfLock;
    end

    second_beat      = '0;
    second_beat.keep = keep_second;
    second_beat.data = keep_lanes(placed[BeatWidth+:BeatWidth], keep_second);
    second_beat.last = 1'b1;
    if (final_bad) begin
      second_beat.bad   = 1'b1;
      second_beat.cause = tag.cause;
    end else if (lock_hit) begin
      second_beat.bad   = 1'b1;
      second_beat.cause = CauseLossOfLock;
    end

    // A missed mark also ends any data held from before the wedge
    miss_beat      = empty_end(!sent, miss_cause(tag.cause, tag.end_known && tag.cut_short));
    miss_beat.keep = patch_mask;
    miss_beat.data = patch_on ? patch_q : '0;
  end

  // ---------------------------------------------------------------------------
  // Held and wedge states
  // ---------------------------------------------------------------------------
  // In Held the packet waits at the split point for its bound. The suspend is
  // compared with the split end from registers, so a decision waits until the
  // compare has seen the split end of the current record.
  logic       [SlotWidth-1:0] cur_slot;
  bit_index_t                 split_end_q;
  logic                       held_armed_q;
  logic                       held_known_q;
  logic                       held_suspend_q;
  logic                       held_short_q;
  cause_e                     held_cause_q;
  logic                       held_ready;
  logic                       held_wedge;
  logic                       held_close;
  logic                       wedge_close;
  logic                       close_packet;

  assign cur_slot = cur_ptr_q[SlotWidth-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_armed_q   <= 1'b0;
      held_known_q   <= 1'b0;
      held_suspend_q <= 1'b0;
      held_short_q   <= 1'b0;
      held_cause_q   <= CauseNone;
    end else begin
      held_armed_q   <= (state_q == FrHeld);
      held_known_q   <= bound_known[cur_slot];
      held_suspend_q <= bound_suspend[cur_slot];
      held_short_q   <= signed'(rec_q[cur_slot].suspend_index - split_end_q) < EndMargin;
      held_cause_q   <= bound_suspend[cur_slot] ? CauseServoEarly : rec_q[cur_slot].cause;
    end
  end

  assign held_ready   = owned && (state == FrHeld) && held_armed_q && held_known_q;
  assign held_wedge   = held_ready && held_suspend_q && !held_short_q;
  assign held_close   = held_ready && !(held_suspend_q && !held_short_q);
  assign wedge_close  = owned && (state == FrWedge) && tag.ended;
  assign close_packet = held_close || wedge_close;

  always_comb begin
    close_beat      = empty_end(!sent, held_close ? held_cause_q : tag.end_cause);
    close_beat.keep = patch_mask;
    close_beat.data = patch_on ? patch_q : '0;
  end

  // ---------------------------------------------------------------------------
  // Hand-off to the beat queue, or to the tail when badness is not yet known
  // ---------------------------------------------------------------------------
  // A missed mark waits for its bound, which may still turn out a preamble
  // timeout.
  assign miss_waits = !tag.end_known;

  always_comb begin
    push_a         = 1'b0;
    push_b         = 1'b0;
    push_a_beat    = first_beat;
    push_b_beat    = second_beat;
    tail_load      = 1'b0;
    tail_load_miss = 1'b0;
    tail_load_beat = first_beat;
    if (give_up) begin
      push_a         = !miss_waits;
      push_a_beat    = miss_beat;
      tail_load      = miss_waits;
      tail_load_miss = 1'b1;
      tail_load_beat = miss_beat;
    end else if (close_packet) begin
      push_a      = 1'b1;
      push_a_beat = close_beat;
    end else if (emit_second) begin
      push_a         = 1'b1;
      push_b         = !final_waits;
      tail_load      = final_waits;
      tail_load_beat = second_beat;
    end else if (emit_first) begin
      push_a    = !(final_beat && final_waits);
      tail_load = final_beat && final_waits;
    end
  end

  assign finish      = give_up || close_packet || (delivering && final_beat);
  assign finish_slot = tag.ptr[SlotWidth-1:0];
  assign wedge_set   = held_wedge || (split_hold && tag.end_known);

  always_comb begin
    state_d = state;
    shift_d = shift_q;
    left_d  = left_q;
    near_d  = near_q;
    sent_d  = sent;
    if (give_up || close_packet) begin
      state_d = FrDone;
    end else if (held_wedge) begin
      state_d = FrWedge;
    end else if (delivering) begin
      if (final_beat) begin
        state_d = FrDone;
      end else if (split_hold) begin
        state_d = tag.end_known ? FrWedge : FrHeld;
      end else begin
        state_d = FrData;
      end
      shift_d = match_word ? 3'(first_next - 4'(patch_count)) : shift_q;
      left_d  = left - LeftWidth'(Lanes);
      near_d  = (left_d[LeftWidth-1:5] != '0) ? '1 : left_d[4:0];
      sent_d  = sent || emit_first;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q       <= FrSearch;
      cur_valid_q   <= 1'b0;
      cur_ptr_q     <= '0;
      shift_q       <= '0;
      left_q        <= '0;
      near_q        <= '0;
      sent_q        <= 1'b0;
      patch_valid_q <= 1'b0;
      patch_count_q <= '0;
    end else if (owned) begin
      state_q     <= state_d;
      cur_valid_q <= 1'b1;
      cur_ptr_q   <= tag.ptr;
      shift_q     <= shift_d;
      left_q      <= left_d;
      near_q      <= near_d;
      sent_q      <= sent_d;
      if (split_hold) begin
        patch_valid_q <= 1'b1;
        patch_count_q <= (count > 5'(Lanes)) ? 4'(count - 5'(Lanes)) : 4'(count);
      end else if (emit_first || finish || fresh) begin
        patch_valid_q <= 1'b0;
      end
    end
  end

  // The lanes beyond a full beat at the split point sit in the second beat
  assign patch_d = (count > 5'(Lanes)) ? second_beat.data : first_beat.data;

  always_ff @(posedge clk_i) begin
    if (word_valid) begin
      carry_q <= lane_bytes;
    end
    if (split_hold) begin
      patch_q     <= patch_d;
      split_end_q <= word_position + 32'(near);
    end
  end

  // ===========================================================================
  // Tail beat awaiting the end index
  // ===========================================================================
  logic       tail_valid_q;
  logic       tail_miss_q;
  beat_t      tail_q;
  bit_index_t tail_limit_q;
  logic       tail_known;
  logic       tail_short;
  logic       tail_lock;
  logic       tail_clear;
  logic       tail_release;
  beat_t      tail_beat;

  assign tail_known   = tail_miss_q ? bound_known[tail_slot_q] : end_known_q[tail_slot_q];
  assign tail_short   = signed'(rec_q[tail_slot_q].end_index - tail_limit_q) < 0;
  assign tail_lock    = tail_lock_known && (signed'(tail_lock_index - tail_limit_q) < -EndMargin);
  assign tail_clear   = signed'(nco_count_i - tail_limit_q) >= ClearMargin;
  assign tail_release = tail_valid_q && (tail_known || (!tail_miss_q && tail_clear));

  always_comb begin
    tail_beat = tail_q;
    if (tail_miss_q) begin
      tail_beat.cause = miss_cause(
        bound_suspend[tail_slot_q] ? CauseServoEarly : rec_q[tail_slot_q].cause,
        rec_q[tail_slot_q].cut_short
      );
    end else if (tail_known && tail_short) begin
      tail_beat.bad   = 1'b1;
      tail_beat.cause = rec_q[tail_slot_q].cause;
    end else if (tail_lock) begin
      tail_beat.bad   = 1'b1;
      tail_beat.cause = CauseLossOfLock;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tail_valid_q <= 1'b0;
    end else if (tail_load) begin
      tail_valid_q <= 1'b1;
    end else if (tail_release) begin
      tail_valid_q <= 1'b0;
    end
  end

  // The limit is D + SECTOR_BITS + 16, the first end index that is not short
  always_ff @(posedge clk_i) begin
    if (tail_load) begin
      tail_q       <= tail_load_beat;
      tail_limit_q <= word_position + 32'(near) + 32'(EndMargin);
      tail_slot_q  <= finish_slot;
      tail_miss_q  <= tail_load_miss;
    end
  end

  // ===========================================================================
  // Beat queue
  // ===========================================================================
  beat_t                     queue_q      [QueueDepth];
  logic  [QueuePtrWidth-1:0] queue_rd_q;
  logic  [QueuePtrWidth-1:0] queue_wr_q;
  logic  [QueuePtrWidth-1:0] queue_count;
  logic                      queue_pop;
  beat_t                     queue_head;
  logic                      write_a;
  logic                      write_b;
  beat_t                     write_a_beat;
  beat_t                     write_b_beat;
  logic  [QueuePtrWidth-1:0] writes;

  always_comb begin
    if (tail_release) begin
      write_a      = 1'b1;
      write_a_beat = tail_beat;
      write_b      = push_a;
      write_b_beat = push_a_beat;
    end else begin
      write_a      = push_a;
      write_a_beat = push_a_beat;
      write_b      = push_b;
      write_b_beat = push_b_beat;
    end
  end

  assign writes      = QueuePtrWidth'(write_a) + QueuePtrWidth'(write_b);
  assign queue_count = queue_wr_q - queue_rd_q;
  assign queue_head  = queue_q[queue_rd_q[QueueSlotWidth-1:0]];

  always_ff @(posedge clk_i) begin
    if (write_a) begin
      queue_q[queue_wr_q[QueueSlotWidth-1:0]] <= write_a_beat;
    end
    if (write_b) begin
      queue_q[QueueSlotWidth'(queue_wr_q+1'b1)] <= write_b_beat;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queue_rd_q <= '0;
      queue_wr_q <= '0;
    end else begin
      queue_wr_q <= queue_wr_q + writes;
      if (queue_pop) begin
        queue_rd_q <= queue_rd_q + 1'b1;
      end
    end
  end

  // ===========================================================================
  // Emitter
  // ===========================================================================
  // Packets leave in attempt order. The head record either answers alone (no
  // possible mark) or forwards the beats that the packing stage queued for it.
  logic  head_live;
  logic  head_markless;
  logic  head_orphan;
  logic  head_sent_q;
  logic  forward;
  logic  emit;
  beat_t emit_beat;

  assign head_slot = rd_ptr_q[SlotWidth-1:0];
  assign head_live = (rec_count != '0);
  assign head_markless = head_live && bound_known[head_slot] && rec_q[head_slot].markless;

  // A record whose words all went by without an answer is closed here, so that
  // a late start event cannot stall the stream. It is asserted never to happen.
  assign head_orphan = head_live && end_known_q[head_slot] && !rec_q[head_slot].markless &&
                       !bound_suspend[head_slot] && !wedge_q[head_slot] &&
                       !finished_q[head_slot] &&
                       (signed'(position_q - rec_q[head_slot].end_index) >= PassMargin);

  assign forward = head_live && !head_markless && !head_orphan && (queue_count != '0);
  assign emit = head_markless || head_orphan || forward;
  assign queue_pop = forward;
  assign free_head = head_markless || head_orphan || (forward && queue_head.last);

  always_comb begin
    if (head_markless) begin
      emit_beat =
          empty_end(1'b1, bound_suspend[head_slot] ? CauseServoEarly : rec_q[head_slot].cause);
    end else if (head_orphan) begin
      emit_beat =
          empty_end(!head_sent_q, miss_cause(rec_q[head_slot].cause, rec_q[head_slot].cut_short));
    end else begin
      emit_beat = queue_head;
    end
  end

  logic  beat_valid_q;
  beat_t beat_q;
  logic  packet_q;
  logic  packet_done_q;
  logic  packet_bad_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_sent_q   <= 1'b0;
      beat_valid_q  <= 1'b0;
      beat_q        <= '0;
      packet_q      <= 1'b0;
      packet_done_q <= 1'b0;
      packet_bad_q  <= 1'b0;
    end else begin
      if (free_head) begin
        head_sent_q <= 1'b0;
      end else if (forward) begin
        head_sent_q <= 1'b1;
      end
      beat_valid_q  <= emit;
      packet_done_q <= emit && emit_beat.last;
      packet_bad_q  <= emit && emit_beat.last && emit_beat.bad;
      if (emit) begin
        beat_q   <= emit_beat;
        packet_q <= !emit_beat.last;
      end
    end
  end

  assign beat_valid_o  = beat_valid_q;
  assign beat_o        = beat_q;
  assign packet_o      = packet_q;
  assign packet_done_o = packet_done_q;
  assign packet_bad_o  = packet_bad_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  logic open_q;
  logic start_early;
  logic resume_early;
  logic nco_leads;
  logic first_in_time;
  logic event_ahead;
  logic streaming_q;

  assign start_early = signed'(event_i.index + 32'(new_record.data_lo) - position_q) >= StartMargin;
  assign resume_early = signed'(resume_index + 32'(resume_lo) - position_q) >= ResumeMargin;
  assign nco_leads = signed'(nco_count_i - position_q) >= LeadMargin;
  assign event_ahead = signed'(event_i.index - position_q) >= StartMargin;
  assign first_in_time = signed'(rec_q[finish_slot].start + 32'(rec_q[finish_slot].data_lo) -
                                 word_position) > 0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q      <= 1'b0;
      streaming_q <= 1'b0;
    end else begin
      if (beat_valid_o) begin
        open_q <= !beat_o.last;
      end
      if (in_valid_i) begin
        streaming_q <= 1'b1;
      end
    end
  end

  // event order within an attempt
  `NRC_ASSERT(EventKindKnown_A,
              event_empty_i || (event_i.kind inside {EvStart, EvEnd, EvSuspend, EvResume, EvLock}))
  `NRC_ASSERT(EndFollowsStart_A, !(take_end && (event_i.kind == EvEnd) && !awaiting_end_q))
  `NRC_ASSERT(StartFollowsEnd_A, !(take_start && awaiting_end_q))
  `NRC_ASSERT(EventInsideAttempt_A, !(take_end && !awaiting_end_q))
  `NRC_ASSERT(SuspendNotNested_A, !(take_end && (event_i.kind == EvSuspend) && suspended_q))
  `NRC_ASSERT(ResumeFollowsSuspend_A, !(take_end && (event_i.kind == EvResume) && !suspended_q))
  `NRC_ASSERT(OneLockPerAttempt_A, !(take_end && (event_i.kind == EvLock) && lock_seen_q))
  `NRC_ASSERT(HoldOnlyWhenStoreBusy_A, !(hold_event && !park_q && !lock_full))
  `NRC_ASSERT(LockStoreOneEntryPerRecord_A, !(set_lock && (|lock_newest)))

  // timing of events against the stream
  `NRC_ASSERT(StartInTime_A, !(take_start && streaming_q) || start_early)
  `NRC_ASSERT(ResumeInTime_A, !apply_resume || resume_early)
  `NRC_ASSERT(EndInTime_A, !(in_valid_i && owner_valid_q && !owner_end_known_q) || nco_leads)
  `NRC_ASSERT(EventAheadOfStream_A,
              !(take_end && streaming_q && (event_i.kind != EvResume)) || event_ahead)
  `NRC_ASSERT(OwnerHasMarkRoom_A, !(owner_valid_q && owner_end_known_q && owner.markless))
  `NRC_ASSERT(NoOrphan_A, !head_orphan)

  // split sectors
  `NRC_ASSERT(
      WedgeOnlyInSplit_A,
      !(owned && !fresh && (state_q inside {FrHeld, FrWedge}) && !tag.split && !tag.resumed))
  `NRC_ASSERT(PatchStaysWithRecord_A, !(owned && fresh && patch_valid_q))
  `NRC_ASSERT(FirstWordInTime_A, !(owned && fresh) || first_in_time)
  `NRC_ASSERT(ResumeOnlyAfterWedge_A, !(apply_resume && finished_q[resume_slot]))
  `NRC_ASSERT(ParkOnlyWhenFree_A, !(park && park_q))

  // beats
  `NRC_ASSERT(QueuedBeatHasRecord_A, (queue_count == '0) || head_live)
  `NRC_ASSERT(BeatQueueNoOverflow_A,
              (32'(queue_count) + 32'(writes)) <= (32'(QueueDepth) + 32'(queue_pop)))
  `NRC_ASSERT(OneTail_A, !(tail_load && tail_valid_q))
  `NRC_ASSERT(TailReleaseAlone_A, !(tail_release && (push_b || tail_load)))
  `NRC_ASSERT(PacketOrder_A, !beat_valid_o || (beat_o.sop == !open_q))
  `NRC_ASSERT(BadOnLastOnly_A, !beat_valid_o || beat_o.last || (!beat_o.bad && (beat_o.keep == '1)))

endmodule
