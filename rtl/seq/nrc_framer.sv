// =============================================================================
// nrc_framer.sv : sector framer from sync mark to packet beats
// =============================================================================

`include "nrc_assert.svh"

module nrc_framer
  import nrc_pkg::*;
  import nrc_framer_pkg::*;
(
    input  logic       clk_i,
    input  logic       rst_ni,
    // detector words
    input  logic       in_valid_i,
    input  det_word_t  in_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  bit_index_t nco_count_i,
    /* verilator lint_on UNUSEDSIGNAL */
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

  // ===========================================================================
  // Attempt records
  // ===========================================================================
  frame_index_t nco_count;

  assign nco_count = nco_count_i[FrameIndexWidth-1:0];

  frame_index_t                  position;
  record_array_t                 rec;
  logic          [  Records-1:0] end_known;
  logic          [  Records-1:0] bound_known;
  logic          [  Records-1:0] bound_suspend;
  logic          [  Records-1:0] finished;
  logic          [  Records-1:0] wedge;
  logic          [SlotWidth-1:0] head_slot;
  logic          [ PtrWidth-1:0] rec_count;
  tag_t                          owner_tag;
  search_t                       owner_search;
  logic                          owner_lock_known;
  frame_index_t                  owner_lock;
  logic                          tail_lock_known;
  frame_index_t                  tail_lock;
  logic                          finish;
  logic                          wedge_set;
  logic          [SlotWidth-1:0] finish_slot;
  logic                          free_head;
  logic          [SlotWidth-1:0] tail_slot;

  nrc_framer_records u_records (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .in_valid_i        (in_valid_i),
      .nco_count_i       (nco_count),
      .position_o        (position),
      .event_empty_i     (event_empty_i),
      .event_i           (event_i),
      .event_pop_o       (event_pop_o),
      .finish_i          (finish),
      .finish_slot_i     (finish_slot),
      .wedge_set_i       (wedge_set),
      .free_head_i       (free_head),
      .tail_slot_i       (tail_slot),
      .rec_o             (rec),
      .end_known_o       (end_known),
      .bound_known_o     (bound_known),
      .bound_suspend_o   (bound_suspend),
      .finished_o        (finished),
      .wedge_o           (wedge),
      .head_slot_o       (head_slot),
      .rec_count_o       (rec_count),
      .owner_tag_o       (owner_tag),
      .owner_search_o    (owner_search),
      .owner_lock_known_o(owner_lock_known),
      .owner_lock_o      (owner_lock),
      .tail_lock_known_o (tail_lock_known),
      .tail_lock_o       (tail_lock)
  );

  // ===========================================================================
  // Sync search
  // ===========================================================================
  logic                             word_valid;
  det_word_t                        word;
  frame_index_t                     word_position;
  logic         [ $bits(tag_t)-1:0] search_tag;
  logic         [        Lanes-1:0] mark_end;
  logic                             window_closed;
  logic         [DistanceWidth-1:0] end_distance;
  logic         [DistanceWidth-1:0] lock_distance;
  logic         [DistanceWidth-1:0] nco_distance;

  nrc_sync_search #(
      .TagWidth     ($bits(tag_t)),
      .OffsetWidth  (OffsetWidth),
      .DistanceWidth(DistanceWidth)
  ) u_sync_search (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .in_valid_i     (in_valid_i),
      .in_i           (in_i),
      .position_i     (position),
      .nco_count_i    (nco_count),
      .tag_i          (owner_tag),
      .pattern_i      (owner_search.pattern),
      .length_i       (owner_search.length),
      .tolerance_i    (owner_search.tolerance),
      .start_i        (owner_search.start),
      .found_known_i  (owner_search.found_known),
      .found_i        (owner_search.found),
      .data_lo_i      (owner_search.data_lo),
      .data_hi_i      (owner_search.data_hi),
      .end_known_i    (owner_tag.end_known),
      .end_i          (owner_search.bound),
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

  // ===========================================================================
  // Packing
  // ===========================================================================
  logic         push_a;
  beat_t        push_a_beat;
  logic         push_b;
  beat_t        push_b_beat;
  logic         tail_load;
  logic         tail_load_miss;
  beat_t        tail_load_beat;
  frame_index_t tail_limit;

  nrc_framer_pack u_pack (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .word_valid_i    (word_valid),
      .word_i          (word),
      .word_position_i (word_position),
      .tag_i           (tag_t'(search_tag)),
      .mark_end_i      (mark_end),
      .window_closed_i (window_closed),
      .end_distance_i  (end_distance),
      .lock_distance_i (lock_distance),
      .nco_distance_i  (nco_distance),
      .nco_count_i     (nco_count),
      .rec_i           (rec),
      .bound_known_i   (bound_known),
      .bound_suspend_i (bound_suspend),
      .push_a_o        (push_a),
      .push_a_beat_o   (push_a_beat),
      .push_b_o        (push_b),
      .push_b_beat_o   (push_b_beat),
      .tail_load_o     (tail_load),
      .tail_load_miss_o(tail_load_miss),
      .tail_load_beat_o(tail_load_beat),
      .tail_limit_o    (tail_limit),
      .finish_o        (finish),
      .wedge_set_o     (wedge_set),
      .finish_slot_o   (finish_slot)
  );

  // ===========================================================================
  // Tail, beat queue and emitter
  // ===========================================================================
  nrc_framer_emit u_emit (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .nco_count_i      (nco_count),
      .position_i       (position),
      .push_a_i         (push_a),
      .push_a_beat_i    (push_a_beat),
      .push_b_i         (push_b),
      .push_b_beat_i    (push_b_beat),
      .tail_load_i      (tail_load),
      .tail_load_miss_i (tail_load_miss),
      .tail_load_beat_i (tail_load_beat),
      .tail_limit_i     (tail_limit),
      .tail_load_slot_i (finish_slot),
      .rec_i            (rec),
      .end_known_i      (end_known),
      .bound_known_i    (bound_known),
      .bound_suspend_i  (bound_suspend),
      .finished_i       (finished),
      .wedge_i          (wedge),
      .head_slot_i      (head_slot),
      .rec_count_i      (rec_count),
      .tail_lock_known_i(tail_lock_known),
      .tail_lock_i      (tail_lock),
      .tail_slot_o      (tail_slot),
      .free_head_o      (free_head),
      .beat_valid_o     (beat_valid_o),
      .beat_o           (beat_o),
      .packet_o         (packet_o),
      .packet_done_o    (packet_done_o),
      .packet_bad_o     (packet_bad_o)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `NRC_ASSERT(
      FinishOnLiveRecord_A,
      !finish || (FrameIndexWidth'(SlotWidth'(finish_slot - head_slot)) < FrameIndexWidth'(rec_count)))

endmodule
