// =============================================================================
// nrc_framer_pack.sv : framer stream alignment and beat assembly
// =============================================================================

`include "nrc_assert.svh"

module nrc_framer_pack
  import nrc_pkg::*;
  import nrc_framer_pkg::*;
(
    input  logic                              clk_i,
    input  logic                              rst_ni,
    // searched word
    input  logic                              word_valid_i,
    input  det_word_t                         word_i,
    input  frame_index_t                      word_position_i,
    input  tag_t                              tag_i,
    input  logic          [        Lanes-1:0] mark_end_i,
    input  logic                              window_closed_i,
    input  logic          [DistanceWidth-1:0] end_distance_i,
    input  logic          [DistanceWidth-1:0] lock_distance_i,
    input  logic          [DistanceWidth-1:0] nco_distance_i,
    input  frame_index_t                      nco_count_i,
    // record state
    input  record_array_t                     rec_i,
    input  logic          [      Records-1:0] bound_known_i,
    input  logic          [      Records-1:0] bound_suspend_i,
    // beats to the queue, or to the tail when badness is not yet known
    output logic                              push_a_o,
    output beat_t                             push_a_beat_o,
    output logic                              push_b_o,
    output beat_t                             push_b_beat_o,
    output logic                              tail_load_o,
    output logic                              tail_load_miss_o,
    output beat_t                             tail_load_beat_o,
    output frame_index_t                      tail_limit_o,
    // record updates
    output logic                              finish_o,
    output logic                              wedge_set_o,
    output logic          [    SlotWidth-1:0] finish_slot_o
);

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
  logic                                          split_pass;
  logic                                          split_hold;
  logic                                          final_beat;
  logic                                          beat_out;
  logic         [            3:0]                limit;
  logic         [            3:0]                word_bits;
  logic         [            4:0]                count;
  logic         [2*BeatWidth-1:0]                window_bytes;
  logic         [2*BeatWidth-1:0]                placed;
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

  always_comb begin
    for (int k = 0; k < Lanes; k++) begin
      lane_bytes[k] = {word_i.data[k], word_i.sample[k]};
    end
  end

  // Word context
  assign owned    = word_valid_i && tag_i.owned;
  assign fresh    = !cur_valid_q || (tag_i.ptr != cur_ptr_q);
  assign sent     = !fresh && sent_q;
  assign end_near = tag_i.end_known && (end_distance_i <= DistanceWidth'(Lanes));

  // A word searched with the resumed settings turns the wedge into a search
  always_comb begin
    if (fresh) begin
      state = FrSearch;
    end else if ((state_q == FrWedge) && tag_i.resumed) begin
      state = FrSearch;
    end else begin
      state = state_q;
    end
  end

  // ===========================================================================
  // Mark and word lanes
  // ===========================================================================
  // first accepted mark
  always_comb begin
    found = 1'b0;
    first = '0;
    for (int k = Lanes - 1; k >= 0; k--) begin
      if (mark_end_i[k]) begin
        found = 1'b1;
        first = 3'(k);
      end
    end
  end

  assign first_next = 4'(first) + 4'd1;
  assign match_word = owned && (state == FrSearch) && found;
  assign delivering = match_word || (owned && (state == FrData));
  assign give_up = owned && (state == FrSearch) && !found && (window_closed_i || end_near);

  // Lanes of this word up to the data limit, after the pending tail of the
  // previous word. On the mark word the data start at lane first + 1, and the
  // second part of a split sector starts a new beat.
  assign start_lane = match_word ? first_next : 4'd0;
  assign pending = match_word ? 4'd0 : {1'b0, 3'd0 - shift_q};
  assign offset = match_word ? first_next : ((shift_q == '0) ? 4'd8 : {1'b0, shift_q});

  // Bits left to the part limit, in full for the count and saturated at 31
  // for the compares that sit behind the mark priority encoder
  assign left = match_word ? (LeftWidth'(first_next) + LeftWidth'(tag_i.quota)) : left_q;
  assign sector_small = (tag_i.quota[SectorWidth-1:4] == '0);
  assign near = !match_word ? near_q : sector_small ? (5'(first_next) + 5'(tag_i.quota[3:0])) : '1;
  assign left_near = near <= 5'(Lanes);
  assign final_by_end = end_near && (end_distance_i < DistanceWidth'(near));

  // Sector badness needs the end index up to 16 bits past the last data bit
  assign sector_short = tag_i.end_known && (9'(end_distance_i) < (9'(near) + 9'(EndMargin)));
  assign nco_clear = 9'(nco_distance_i) >= (9'(near) + 9'(EndMargin + ClearMargin));
  assign lock_hit = lock_distance_i < DistanceWidth'(near);

  // At the split point the packet stays open only behind a bound that leaves
  // room for the pad. The beat of the split point leaves with TLAST low once
  // the bound is known to be late, and is held while it is not yet known.
  assign split_point = left_near && tag_i.split && !final_by_end;
  assign split_final = split_point && sector_short;
  assign split_pass = split_point && !sector_short && (tag_i.end_known || nco_clear);
  assign split_hold = delivering && split_point && !split_final && !split_pass;
  assign final_beat = final_by_end || (left_near && (!tag_i.split || split_final));
  assign beat_out = final_beat || split_pass;

  assign limit = final_by_end ? 4'(end_distance_i) : (left_near ? 4'(near) : 4'd8);
  assign word_bits = (limit > start_lane) ? (limit - start_lane) : 4'd0;
  assign count = 5'(pending) + 5'(word_bits);

  assign window_bytes = {lane_bytes, match_word ? lane_bytes : carry_q};
  assign placed = window_bytes >> (ByteWidth * offset);

  // A full beat at the split point is held as well, so that a packet ended
  // by a short bound still ends on a data beat
  assign emit_first = delivering &&
                      (beat_out || (split_hold ? (count > 5'(Lanes)) : (count >= 5'(Lanes))));
  assign emit_second = delivering && beat_out && (count > 5'(Lanes));
  assign keep_first = prefix_keep(count);
  assign keep_second = prefix_keep(count - 5'(Lanes));

  assign final_bad = final_by_end || sector_short || split_final;
  assign final_waits = !final_by_end && !tag_i.end_known && !nco_clear;

  always_comb begin
    first_beat      = '0;
    first_beat.keep = keep_first;
    first_beat.data = keep_lanes(placed[BeatWidth-1:0], keep_first);
    first_beat.sop  = !sent;
    first_beat.last = final_beat && !emit_second;
    if (first_beat.last && final_bad) begin
      first_beat.bad   = 1'b1;
      first_beat.cause = tag_i.cause;
    end else if (first_beat.last && lock_hit) begin
      first_beat.bad   = 1'b1;
      first_beat.cause = CauseLossOfLock;
    end

    second_beat      = '0;
    second_beat.keep = keep_second;
    second_beat.data = keep_lanes(placed[BeatWidth+:BeatWidth], keep_second);
    second_beat.last = final_beat;
    if (final_beat && final_bad) begin
      second_beat.bad   = 1'b1;
      second_beat.cause = tag_i.cause;
    end else if (final_beat && lock_hit) begin
      second_beat.bad   = 1'b1;
      second_beat.cause = CauseLossOfLock;
    end

    miss_beat = empty_end(!sent, miss_cause(tag_i.cause, tag_i.end_known && tag_i.cut_short));
  end

  // ===========================================================================
  // Held and wedge states
  // ===========================================================================
  // In Held the beat of the split point waits for its bound. The bound is
  // compared with the split end from registers, so a decision waits until the
  // compare has seen the split end of the current record.
  logic         [SlotWidth-1:0] cur_slot;
  logic                         held_valid_q;
  beat_t                        held_beat_q;
  frame_index_t                 split_end_q;
  frame_index_t                 held_bound;
  logic                         held_armed_q;
  logic                         held_known_q;
  logic                         held_short_q;
  logic                         held_clear_q;
  cause_e                       held_cause_q;
  logic                         held_ready;
  logic                         held_wedge;
  logic                         held_close;
  logic                         wedge_close;
  logic                         close_packet;
  beat_t                        held_beat;
  beat_t                        close_beat;

  assign cur_slot = cur_ptr_q[SlotWidth-1:0];
  assign held_bound = bound_suspend_i[cur_slot] ? rec_i[cur_slot].suspend_index :
                                                  rec_i[cur_slot].end_index;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_armed_q <= 1'b0;
      held_known_q <= 1'b0;
      held_short_q <= 1'b0;
      held_clear_q <= 1'b0;
      held_cause_q <= CauseNone;
    end else begin
      held_armed_q <= (state_q == FrHeld);
      held_known_q <= bound_known_i[cur_slot];
      held_short_q <= int'(signed'(held_bound - split_end_q)) < EndMargin;
      held_clear_q <= int'(signed'(nco_count_i - split_end_q)) >= (EndMargin + ClearMargin);
      held_cause_q <= bound_suspend_i[cur_slot] ? CauseServoEarly : rec_i[cur_slot].cause;
    end
  end

  // A bound that never comes leaves the split open once the NCO has passed
  // the pad, and a later end closes the packet from the wedge
  assign held_ready   = owned && (state == FrHeld) && held_armed_q;
  assign held_wedge   = held_ready && (held_known_q ? !held_short_q : held_clear_q);
  assign held_close   = held_ready && held_known_q && held_short_q;
  assign wedge_close  = owned && (state == FrWedge) && tag_i.ended;
  assign close_packet = held_close || wedge_close;

  always_comb begin
    held_beat = held_beat_q;
    if (held_close) begin
      held_beat.last  = 1'b1;
      held_beat.bad   = 1'b1;
      held_beat.cause = held_cause_q;
    end
    close_beat = held_close ? held_beat : empty_end(!sent, tag_i.end_cause);
  end

  // ===========================================================================
  // Hand-off to the beat queue, or to the tail
  // ===========================================================================
  // A missed mark waits for its bound, which may still turn out a preamble
  // timeout.
  logic miss_waits;

  assign miss_waits = !tag_i.end_known;

  always_comb begin
    push_a_o         = 1'b0;
    push_b_o         = 1'b0;
    push_a_beat_o    = first_beat;
    push_b_beat_o    = second_beat;
    tail_load_o      = 1'b0;
    tail_load_miss_o = 1'b0;
    tail_load_beat_o = first_beat;
    if (give_up) begin
      push_a_o         = !miss_waits;
      push_a_beat_o    = miss_beat;
      tail_load_o      = miss_waits;
      tail_load_miss_o = 1'b1;
      tail_load_beat_o = miss_beat;
    end else if (close_packet) begin
      push_a_o      = 1'b1;
      push_a_beat_o = close_beat;
    end else if (held_wedge) begin
      push_a_o      = 1'b1;
      push_a_beat_o = held_beat;
    end else if (emit_second) begin
      push_a_o         = 1'b1;
      push_b_o         = !(final_beat && final_waits);
      tail_load_o      = final_beat && final_waits;
      tail_load_beat_o = second_beat;
    end else if (emit_first) begin
      push_a_o    = !(final_beat && final_waits);
      tail_load_o = final_beat && final_waits;
    end
  end

  assign finish_o      = give_up || close_packet || (delivering && final_beat);
  assign finish_slot_o = tag_i.ptr[SlotWidth-1:0];
  assign wedge_set_o   = held_wedge || (delivering && split_pass);

  // The limit is D + SECTOR_BITS + 16, the first end index that is not short
  assign tail_limit_o  = word_position_i + FrameIndexWidth'(near) + FrameIndexWidth'(EndMargin);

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
      sent_d  = 1'b1;
    end else if (delivering) begin
      if (final_beat) begin
        state_d = FrDone;
      end else if (split_pass) begin
        state_d = FrWedge;
      end else if (split_hold) begin
        state_d = FrHeld;
      end else begin
        state_d = FrData;
      end
      shift_d = match_word ? 3'(first_next) : shift_q;
      left_d  = left - LeftWidth'(Lanes);
      near_d  = (left_d[LeftWidth-1:5] != '0) ? '1 : left_d[4:0];
      sent_d  = sent || emit_first;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= FrSearch;
      cur_valid_q  <= 1'b0;
      cur_ptr_q    <= '0;
      shift_q      <= '0;
      left_q       <= '0;
      near_q       <= '0;
      sent_q       <= 1'b0;
      held_valid_q <= 1'b0;
    end else if (owned) begin
      state_q     <= state_d;
      cur_valid_q <= 1'b1;
      cur_ptr_q   <= tag_i.ptr;
      shift_q     <= shift_d;
      left_q      <= left_d;
      near_q      <= near_d;
      sent_q      <= sent_d;
      if (split_hold) begin
        held_valid_q <= 1'b1;
      end else if (held_wedge || close_packet || fresh) begin
        held_valid_q <= 1'b0;
      end
    end
  end

  // The lanes beyond a full beat at the split point sit in the second beat
  always_ff @(posedge clk_i) begin
    if (word_valid_i) begin
      carry_q <= lane_bytes;
    end
    if (split_hold) begin
      held_beat_q <= (count > 5'(Lanes)) ? second_beat : first_beat;
      split_end_q <= word_position_i + FrameIndexWidth'(near);
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
  logic first_in_time;
  logic split_open;

  assign split_open = emit_second ? !(second_beat.last || second_beat.bad) :
                                    !(first_beat.last || first_beat.bad);
  assign first_in_time = signed'(rec_i[finish_slot_o].start + FrameIndexWidth'(rec_i[finish_slot_o].data_lo) -
                                 word_position_i) > 0;

  `NRC_ASSERT(
      WedgeOnlyInSplit_A,
      !(owned && !fresh && (state_q inside {FrHeld, FrWedge}) && !tag_i.split && !tag_i.resumed))
  `NRC_ASSERT(HeldKeepsItsWords_A, !(owned && fresh && cur_valid_q && (state_q == FrHeld)))
  `NRC_ASSERT(HeldBeatOnlyInHeld_A, held_valid_q == (cur_valid_q && (state_q == FrHeld)))
  `NRC_ASSERT(HeldBeatOpen_A, !held_valid_q || (!held_beat_q.last && !held_beat_q.bad))
  `NRC_ASSERT(FirstWordInTime_A, !(owned && fresh) || first_in_time)
  `NRC_ASSERT(SplitBeatOpen_A, !(delivering && split_pass) || split_open)
  `NRC_ASSERT(OneOutcomePerWord_A, $onehot0({give_up, close_packet, held_wedge, delivering}))

endmodule
