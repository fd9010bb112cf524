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
    /* verilator lint_off UNUSEDSIGNAL */
    input  seq_event_t event_i,
    /* verilator lint_on UNUSEDSIGNAL */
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
  localparam int unsigned SlotWidth = $clog2(Records);
  localparam int unsigned PtrWidth = SlotWidth + 1;
  localparam int unsigned OffsetWidth = WinWidth + 1;
  localparam int unsigned DistanceWidth = 6;
  localparam int unsigned LeftWidth = SectorWidth + 1;
  localparam int unsigned QueueDepth = 4;
  localparam int unsigned QueueSlotWidth = $clog2(QueueDepth);
  localparam int unsigned QueuePtrWidth = QueueSlotWidth + 1;
  localparam int unsigned ByteWidth = 8;
  localparam int unsigned BeatWidth = Lanes * ByteWidth;

  // Margins in bits between the stream position and the NCO count or an event
  localparam int LaneBits = Lanes;
  localparam int EndMargin = 16;
  localparam int LeadMargin = 3 * Lanes + 1;
  localparam int StartMargin = 2 * Lanes + 1;
  localparam int PassMargin = 3 * Lanes;

  typedef enum logic [1:0] {
    FrSearch,
    FrData,
    FrDone
  } frame_state_e;

  typedef struct packed {
    bit_index_t             start;
    logic [SyncWidth-1:0]   pattern;
    logic [5:0]             length;
    logic [5:0]             tolerance;
    logic [OffsetWidth-1:0] data_lo;
    logic [OffsetWidth-1:0] data_hi;
    logic [SectorWidth-1:0] sector_bits;
    bit_index_t             end_index;
    logic                   servo;
    logic                   markless;
    logic                   cut_short;
  } record_t;

  typedef struct packed {
    logic                   owned;
    logic [PtrWidth-1:0]    ptr;
    logic                   end_known;
    logic                   servo;
    logic                   cut_short;
    logic [SectorWidth-1:0] sector_bits;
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

  logic                         free_head;
  logic                         finish;
  logic       [  SlotWidth-1:0] finish_slot;
  bit_index_t                   position_q;

  // ===========================================================================
  // Attempt records
  // ===========================================================================
  record_t                      rec_q          [Records];
  logic       [    Records-1:0] end_known_q;
  logic       [    Records-1:0] finished_q;
  logic       [   PtrWidth-1:0] rd_ptr_q;
  logic       [   PtrWidth-1:0] wr_ptr_q;
  logic       [   PtrWidth-1:0] rec_count;
  logic       [  SlotWidth-1:0] wr_slot;
  logic       [  SlotWidth-1:0] newest_slot;
  logic                         awaiting_end_q;
  logic                         take_start;
  logic                         take_end;
  logic                         end_known_now;
  record_t                      new_record;
  bit_index_t                   span;
  logic       [OffsetWidth-1:0] span_low;
  logic                         span_far;
  logic       [OffsetWidth-1:0] first_offset;

  assign rec_count = wr_ptr_q - rd_ptr_q;
  assign wr_slot = wr_ptr_q[SlotWidth-1:0];
  assign newest_slot = SlotWidth'(wr_ptr_q - 1'b1);

  // Only start and end events are produced, so any other kind is skipped
  assign take_start  = !event_empty_i && (event_i.kind == EvStart) &&
                       (rec_count != PtrWidth'(Records));
  assign take_end = !event_empty_i && (event_i.kind != EvStart);
  assign event_pop_o = take_start || take_end;

  // An end whose attempt has already been delivered is dropped
  assign end_known_now = take_end && (event_i.kind == EvEnd) && awaiting_end_q && (rec_count != '0);

  always_comb begin
    new_record             = '0;
    new_record.start       = event_i.index;
    new_record.pattern     = event_i.sync.pattern;
    new_record.length      = event_i.sync.length;
    new_record.tolerance   = event_i.sync.tolerance;
    new_record.data_lo     = OffsetWidth'(event_i.sync.win_lo) + OffsetWidth'(event_i.sync.length);
    new_record.data_hi     = OffsetWidth'(event_i.sync.win_hi) + OffsetWidth'(event_i.sync.length);
    new_record.sector_bits = event_i.sector_bits;
  end

  // Span F - B against the earliest and the latest data start of the window
  assign span = event_i.index - rec_q[newest_slot].start;
  assign span_low = span[OffsetWidth-1:0];
  assign span_far = (span[IndexWidth-1:OffsetWidth] != '0);
  assign first_offset = (rec_q[newest_slot].data_lo < rec_q[newest_slot].data_hi) ?
                        rec_q[newest_slot].data_lo : rec_q[newest_slot].data_hi;

  always_ff @(posedge clk_i) begin
    if (take_start) begin
      rec_q[wr_slot] <= new_record;
    end
    if (end_known_now) begin
      rec_q[newest_slot].end_index <= event_i.index;
      rec_q[newest_slot].servo     <= (event_i.cause == CauseServoEarly);
      rec_q[newest_slot].markless  <= !span_far && (span_low < first_offset);
      rec_q[newest_slot].cut_short <= !span_far && (span_low < rec_q[newest_slot].data_hi);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_ptr_q       <= '0;
      wr_ptr_q       <= '0;
      awaiting_end_q <= 1'b0;
      end_known_q    <= '0;
      finished_q     <= '0;
    end else begin
      if (take_start) begin
        wr_ptr_q             <= wr_ptr_q + 1'b1;
        awaiting_end_q       <= 1'b1;
        end_known_q[wr_slot] <= 1'b0;
        finished_q[wr_slot]  <= 1'b0;
      end
      if (take_end && (event_i.kind == EvEnd)) begin
        awaiting_end_q <= 1'b0;
      end
      if (end_known_now) begin
        end_known_q[newest_slot] <= 1'b1;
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
  // and answered by the emitter alone.
  logic                    owner_found;
  logic    [ PtrWidth-1:0] owner_ptr;
  logic    [SlotWidth-1:0] owner_slot;
  logic                    owner_valid_q;
  logic    [ PtrWidth-1:0] owner_ptr_q;
  logic                    owner_end_known_q;
  record_t                 owner;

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
      passed = end_known_q[slot] &&
               (rec_q[slot].markless || (ahead <= (in_valid_i ? LaneBits : 0)));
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
      owner_end_known_q <= end_known_q[owner_slot];
    end
  end

  // Record fields other than the end never change while a record is live, so
  // only the end flag is sampled with the selection.
  assign owner = rec_q[owner_ptr_q[SlotWidth-1:0]];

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
  logic       [DistanceWidth-1:0] nco_distance;

  always_comb begin
    owner_tag             = '0;
    owner_tag.owned       = owner_valid_q;
    owner_tag.ptr         = owner_ptr_q;
    owner_tag.end_known   = owner_end_known_q;
    owner_tag.servo       = owner.servo;
    owner_tag.cut_short   = owner.cut_short;
    owner_tag.sector_bits = owner.sector_bits;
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
      .end_known_i    (owner_end_known_q),
      .end_i          (owner.end_index),
      .out_valid_o    (word_valid),
      .out_o          (word),
      .position_o     (word_position),
      .tag_o          (search_tag),
      .mark_end_o     (mark_end),
      .window_closed_o(window_closed),
      .end_distance_o (end_distance),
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
  cause_e                                        end_cause;

  logic         [            3:0]                start_lane;
  logic         [            3:0]                pending;
  logic         [            3:0]                offset;
  logic         [  LeftWidth-1:0]                left;
  logic                                          sector_small;
  logic         [            4:0]                near;
  logic                                          left_near;
  logic                                          final_by_end;
  logic                                          final_beat;
  logic         [            3:0]                limit;
  logic         [            3:0]                word_bits;
  logic         [            4:0]                count;
  logic         [2*BeatWidth-1:0]                window_bytes;
  logic         [  BeatWidth-1:0]                shifted_low;
  logic         [  BeatWidth-1:0]                shifted_high;
  logic                                          emit_first;
  logic                                          emit_second;
  logic         [      Lanes-1:0]                keep_first;
  logic         [      Lanes-1:0]                keep_second;

  logic                                          sector_short;
  logic                                          nco_clear;
  logic                                          final_bad;
  logic                                          final_waits;
  beat_t                                         first_beat;
  beat_t                                         second_beat;
  beat_t                                         result_beat;

  logic                                          push_a;
  logic                                          push_b;
  beat_t                                         push_a_beat;
  beat_t                                         push_b_beat;
  logic                                          tail_load;
  beat_t                                         tail_load_beat;

  always_comb begin
    for (int k = 0; k < Lanes; k++) begin
      lane_bytes[k] = {word.data[k], word.sample[k]};
    end
  end

  // Word context
  assign owned     = word_valid && tag.owned;
  assign fresh     = !cur_valid_q || (tag.ptr != cur_ptr_q);
  assign state     = fresh ? FrSearch : state_q;
  assign sent      = !fresh && sent_q;
  assign end_cause = tag.servo ? CauseServoEarly : CauseReadEarly;
  assign end_near  = tag.end_known && (end_distance <= DistanceWidth'(Lanes));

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
  // previous word. On the mark word the data start at lane first + 1.
  assign start_lane = match_word ? first_next : 4'd0;
  assign pending = match_word ? 4'd0 : {1'b0, 3'd0 - shift_q};
  assign offset = match_word ? first_next : ((shift_q == '0) ? 4'd8 : {1'b0, shift_q});

  // Bits left to the sector limit, in full for the count and saturated at 31
  // for the compares that sit behind the mark priority encoder
  assign left = match_word ? (LeftWidth'(first_next) + LeftWidth'(tag.sector_bits)) : left_q;
  assign sector_small = (tag.sector_bits[SectorWidth-1:4] == '0);
  assign near = !match_word ? near_q :
                sector_small ? (5'(first_next) + 5'(tag.sector_bits[3:0])) : '1;
  assign left_near = near <= 5'(Lanes);
  assign final_by_end = end_near && (end_distance < 6'(near));
  assign final_beat = final_by_end || left_near;
  assign limit = final_by_end ? 4'(end_distance) : (left_near ? 4'(near) : 4'd8);
  assign word_bits = (limit > start_lane) ? (limit - start_lane) : 4'd0;
  assign count = 5'(pending) + 5'(word_bits);

  assign window_bytes = {lane_bytes, match_word ? lane_bytes : carry_q};
  assign shifted_low = BeatWidth'(window_bytes >> (ByteWidth * offset));
  assign shifted_high = BeatWidth'({lane_bytes} >> (ByteWidth * offset));
  assign emit_first = delivering && (final_beat || (count >= 5'(Lanes)));
  assign emit_second = delivering && final_beat && (count > 5'(Lanes));
  assign keep_first = prefix_keep(count);
  assign keep_second = prefix_keep(count - 5'(Lanes));

  // Sector badness needs the end index up to 16 bits past the last data bit
  assign sector_short = tag.end_known && (7'(end_distance) < (7'(near) + 7'(EndMargin)));
  assign nco_clear = 7'(nco_distance) >= (7'(near) + 7'(2 * EndMargin));
  assign final_bad = final_by_end || sector_short;
  assign final_waits = !final_by_end && !tag.end_known && !nco_clear;

  always_comb begin
    first_beat      = '0;
    first_beat.keep = keep_first;
    first_beat.data = keep_lanes(shifted_low, keep_first);
    first_beat.sop  = !sent;
    first_beat.last = final_beat && !emit_second;
    if (first_beat.last && final_bad) begin
      first_beat.bad   = 1'b1;
      first_beat.cause = end_cause;
    end

    second_beat      = '0;
    second_beat.keep = keep_second;
    second_beat.data = keep_lanes(shifted_high, keep_second);
    second_beat.last = 1'b1;
    if (final_bad) begin
      second_beat.bad   = 1'b1;
      second_beat.cause = end_cause;
    end

    result_beat = empty_end(1'b1, (tag.end_known && tag.cut_short) ? end_cause : CauseSyncMiss);
  end

  // Hand-off to the beat queue, or to the tail when badness is not yet known
  always_comb begin
    push_a         = 1'b0;
    push_b         = 1'b0;
    push_a_beat    = first_beat;
    push_b_beat    = second_beat;
    tail_load      = 1'b0;
    tail_load_beat = first_beat;
    if (give_up) begin
      push_a      = 1'b1;
      push_a_beat = result_beat;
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

  assign finish      = give_up || (delivering && final_beat);
  assign finish_slot = tag.ptr[SlotWidth-1:0];

  always_comb begin
    state_d = state;
    shift_d = shift_q;
    left_d  = left_q;
    near_d  = near_q;
    sent_d  = sent;
    if (give_up) begin
      state_d = FrDone;
    end else if (delivering) begin
      state_d = final_beat ? FrDone : FrData;
      shift_d = match_word ? first_next[2:0] : shift_q;
      left_d  = left - LeftWidth'(Lanes);
      near_d  = (left_d[LeftWidth-1:5] != '0) ? '1 : left_d[4:0];
      sent_d  = sent || emit_first;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q     <= FrSearch;
      cur_valid_q <= 1'b0;
      cur_ptr_q   <= '0;
      shift_q     <= '0;
      left_q      <= '0;
      near_q      <= '0;
      sent_q      <= 1'b0;
    end else if (owned) begin
      state_q     <= state_d;
      cur_valid_q <= 1'b1;
      cur_ptr_q   <= tag.ptr;
      shift_q     <= shift_d;
      left_q      <= left_d;
      near_q      <= near_d;
      sent_q      <= sent_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (word_valid) begin
      carry_q <= lane_bytes;
    end
  end

  // ===========================================================================
  // Tail beat awaiting the end index
  // ===========================================================================
  logic                       tail_valid_q;
  beat_t                      tail_q;
  bit_index_t                 tail_limit_q;
  logic       [SlotWidth-1:0] tail_slot_q;
  logic                       tail_known;
  logic                       tail_short;
  logic                       tail_clear;
  logic                       tail_release;
  beat_t                      tail_beat;

  assign tail_known   = end_known_q[tail_slot_q];
  assign tail_short   = signed'(rec_q[tail_slot_q].end_index - tail_limit_q) < 0;
  assign tail_clear   = signed'(nco_count_i - tail_limit_q) >= EndMargin;
  assign tail_release = tail_valid_q && (tail_known || tail_clear);

  always_comb begin
    tail_beat = tail_q;
    if (tail_known && tail_short) begin
      tail_beat.bad   = 1'b1;
      tail_beat.cause = rec_q[tail_slot_q].servo ? CauseServoEarly : CauseReadEarly;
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
  logic   [SlotWidth-1:0] head_slot;
  logic                   head_live;
  logic                   head_markless;
  logic                   head_orphan;
  logic                   head_sent_q;
  cause_e                 head_cause;
  logic                   forward;
  logic                   emit;
  beat_t                  emit_beat;

  assign head_slot = rd_ptr_q[SlotWidth-1:0];
  assign head_live = (rec_count != '0);
  assign head_cause = rec_q[head_slot].servo ? CauseServoEarly : CauseReadEarly;
  assign head_markless = head_live && end_known_q[head_slot] && rec_q[head_slot].markless;

  // A record whose words all went by without an answer is closed here, so that
  // a late start event cannot stall the stream. It is asserted never to happen.
  assign head_orphan = head_live && end_known_q[head_slot] && !rec_q[head_slot].markless &&
                       !finished_q[head_slot] &&
                       (signed'(position_q - rec_q[head_slot].end_index) >= PassMargin);

  assign forward = head_live && !head_markless && !head_orphan && (queue_count != '0);
  assign emit = head_markless || head_orphan || forward;
  assign queue_pop = forward;
  assign free_head = head_markless || head_orphan || (forward && queue_head.last);

  always_comb begin
    if (head_markless) begin
      emit_beat = empty_end(1'b1, head_cause);
    end else if (head_orphan) begin
      emit_beat = empty_end(!head_sent_q, rec_q[head_slot].cut_short ? head_cause : CauseSyncMiss);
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
  logic nco_leads;

  assign start_early = signed'(event_i.index + 32'(new_record.data_lo) - position_q) >= StartMargin;
  assign nco_leads = signed'(nco_count_i - position_q) >= LeadMargin;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= 1'b0;
    end else if (beat_valid_o) begin
      open_q <= !beat_o.last;
    end
  end

  `NRC_ASSERT(EventKindKnown_A,
              event_empty_i || (event_i.kind == EvStart) || (event_i.kind == EvEnd))
  `NRC_ASSERT(EndFollowsStart_A, !(take_end && (event_i.kind == EvEnd) && !awaiting_end_q))
  `NRC_ASSERT(StartFollowsEnd_A, !(take_start && awaiting_end_q))
  `NRC_ASSERT(StartInTime_A, !take_start || start_early)
  `NRC_ASSERT(EndInTime_A, !(in_valid_i && owner_valid_q && !owner_end_known_q) || nco_leads)
  `NRC_ASSERT(OwnerHasMarkRoom_A, !(owner_valid_q && owner_end_known_q && owner.markless))
  `NRC_ASSERT(NoOrphan_A, !head_orphan)
  `NRC_ASSERT(QueuedBeatHasRecord_A, (queue_count == '0) || head_live)
  `NRC_ASSERT(BeatQueueNoOverflow_A,
              (32'(queue_count) + 32'(writes)) <= (32'(QueueDepth) + 32'(queue_pop)))
  `NRC_ASSERT(OneTail_A, !(tail_load && tail_valid_q))
  `NRC_ASSERT(TailReleaseAlone_A, !(tail_release && (push_b || tail_load)))
  `NRC_ASSERT(PacketOrder_A, !beat_valid_o || (beat_o.sop == !open_q))
  `NRC_ASSERT(BadOnLastOnly_A, !beat_valid_o || beat_o.last || (!beat_o.bad && (beat_o.keep == '1)))

endmodule
