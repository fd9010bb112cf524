// =============================================================================
// nrc_framer_emit.sv : framer tail beat, beat queue and packet order
// =============================================================================

`include "nrc_assert.svh"

module nrc_framer_emit
  import nrc_pkg::*;
  import nrc_framer_pkg::*;
(
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  frame_index_t                  nco_count_i,
    input  frame_index_t                  position_i,
    // beats from the packing stage
    input  logic                          push_a_i,
    input  beat_t                         push_a_beat_i,
    input  logic                          push_b_i,
    input  beat_t                         push_b_beat_i,
    input  logic                          tail_load_i,
    input  logic                          tail_load_miss_i,
    input  beat_t                         tail_load_beat_i,
    input  frame_index_t                  tail_limit_i,
    input  logic          [SlotWidth-1:0] tail_load_slot_i,
    // record state
    input  record_array_t                 rec_i,
    input  logic          [  Records-1:0] end_known_i,
    input  logic          [  Records-1:0] bound_known_i,
    input  logic          [  Records-1:0] bound_suspend_i,
    input  logic          [  Records-1:0] finished_i,
    input  logic          [  Records-1:0] wedge_i,
    input  logic          [SlotWidth-1:0] head_slot_i,
    input  logic          [ PtrWidth-1:0] rec_count_i,
    input  logic                          tail_lock_known_i,
    input  frame_index_t                  tail_lock_i,
    output logic          [SlotWidth-1:0] tail_slot_o,
    output logic                          free_head_o,
    // beats to the skid buffer
    output logic                          beat_valid_o,
    output beat_t                         beat_o,
    // status
    output logic                          packet_o,
    output logic                          packet_done_o,
    output logic                          packet_bad_o
);

  localparam int unsigned QueueDepth = 4;
  localparam int unsigned QueueSlotWidth = $clog2(QueueDepth);
  localparam int unsigned QueuePtrWidth = QueueSlotWidth + 1;

  // ===========================================================================
  // Tail beat awaiting the end index
  // ===========================================================================
  logic                         tail_valid_q;
  logic                         tail_miss_q;
  beat_t                        tail_q;
  frame_index_t                 tail_limit_q;
  logic         [SlotWidth-1:0] tail_slot_q;
  logic                         tail_known;
  logic                         tail_short;
  logic                         tail_lock;
  logic                         tail_clear;
  logic                         tail_release;
  beat_t                        tail_beat;

  assign tail_known = tail_miss_q ? bound_known_i[tail_slot_q] : end_known_i[tail_slot_q];
  assign tail_short = int'(signed'(rec_i[tail_slot_q].end_index - tail_limit_q)) < 0;
  assign tail_lock = tail_lock_known_i && (int'(signed'(tail_lock_i - tail_limit_q)) < -EndMargin);
  assign tail_clear = int'(signed'(nco_count_i - tail_limit_q)) >= ClearMargin;
  assign tail_release = tail_valid_q && (tail_known || (!tail_miss_q && tail_clear));

  always_comb begin
    tail_beat = tail_q;
    if (tail_miss_q) begin
      tail_beat.cause = miss_cause(
        bound_suspend_i[tail_slot_q] ? CauseServoEarly : rec_i[tail_slot_q].cause,
        rec_i[tail_slot_q].cut_short
      );
    end else if (tail_known && tail_short) begin
      tail_beat.bad   = 1'b1;
      tail_beat.cause = rec_i[tail_slot_q].cause;
    end else if (tail_lock) begin
      tail_beat.bad   = 1'b1;
      tail_beat.cause = CauseLossOfLock;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tail_valid_q <= 1'b0;
    end else if (tail_load_i) begin
      tail_valid_q <= 1'b1;
    end else if (tail_release) begin
      tail_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (tail_load_i) begin
      tail_q       <= tail_load_beat_i;
      tail_limit_q <= tail_limit_i;
      tail_slot_q  <= tail_load_slot_i;
      tail_miss_q  <= tail_load_miss_i;
    end
  end

  assign tail_slot_o = tail_slot_q;

  // ===========================================================================
  // Beat queue
  // ===========================================================================
  beat_t                     queue_q          [QueueDepth];
  logic  [QueuePtrWidth-1:0] queue_rd_q;
  logic  [QueuePtrWidth-1:0] queue_wr_q;
  logic  [QueuePtrWidth-1:0] queue_count;
  logic  [QueuePtrWidth-1:0] queue_head_index;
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
      write_b      = push_a_i;
      write_b_beat = push_a_beat_i;
    end else begin
      write_a      = push_a_i;
      write_a_beat = push_a_beat_i;
      write_b      = push_b_i;
      write_b_beat = push_b_beat_i;
    end
  end

  // The head index is formed at pointer width, so that a select past the slot
  // bits shows as an index beyond the queue
  assign writes           = QueuePtrWidth'(write_a) + QueuePtrWidth'(write_b);
  assign queue_count      = queue_wr_q - queue_rd_q;
  assign queue_head_index = QueuePtrWidth'(queue_rd_q[QueueSlotWidth-1:0]);
  assign queue_head       = queue_q[queue_head_index[QueueSlotWidth-1:0]];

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
  logic                   head_live;
  logic                   head_markless;
  logic                   head_orphan;
  logic                   head_sent_q;
  logic   [SlotWidth-1:0] head_slot;
  cause_e                 head_cause;
  logic                   forward;
  logic                   emit;
  beat_t                  emit_beat;

  assign head_slot = head_slot_i;
  assign head_live = (rec_count_i != '0);
  assign head_markless = head_live && bound_known_i[head_slot] && rec_i[head_slot].markless;
  assign head_cause = bound_suspend_i[head_slot] ? CauseServoEarly : rec_i[head_slot].cause;

  // A record whose words all went by without an answer is closed here, so that
  // a late start event cannot stall the stream. It is asserted never to happen.
  assign head_orphan = head_live && end_known_i[head_slot] && !rec_i[head_slot].markless &&
                       !bound_suspend_i[head_slot] && !wedge_i[head_slot] &&
                       !finished_i[head_slot] &&
                       (int'(signed'(position_i - rec_i[head_slot].end_index)) >= PassMargin);

  assign forward = head_live && !head_markless && !head_orphan && (queue_count != '0);
  assign emit = head_markless || head_orphan || forward;
  assign queue_pop = forward;
  assign free_head_o = head_markless || head_orphan || (forward && queue_head.last);

  always_comb begin
    if (head_markless) begin
      emit_beat = empty_end(1'b1, miss_cause(head_cause, rec_i[head_slot].cut_short));
    end else if (head_orphan) begin
      emit_beat =
          empty_end(!head_sent_q, miss_cause(rec_i[head_slot].cause, rec_i[head_slot].cut_short));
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
      if (free_head_o) begin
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

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= 1'b0;
    end else if (beat_valid_o) begin
      open_q <= !beat_o.last;
    end
  end

  `NRC_ASSERT(NoOrphan_A, !head_orphan)
  `NRC_ASSERT(QueuedBeatHasRecord_A, (queue_count == '0) || head_live)
  `NRC_ASSERT(QueueHeadIndexInRange_A, queue_head_index < QueuePtrWidth'(QueueDepth))
  `NRC_ASSERT(
      BeatQueueNoOverflow_A,
      (FrameIndexWidth'(queue_count) + FrameIndexWidth'(writes)) <= (FrameIndexWidth'(QueueDepth) + FrameIndexWidth'(queue_pop)))
  `NRC_ASSERT(OneTail_A, !(tail_load_i && tail_valid_q))
  `NRC_ASSERT(TailReleaseAlone_A, !(tail_release && (push_b_i || tail_load_i)))
  `NRC_ASSERT(PacketOrder_A, !beat_valid_o || (beat_o.sop == !open_q))
  `NRC_ASSERT(BadOnLastOnly_A, !beat_valid_o || beat_o.last || !beat_o.bad)
  `NRC_ASSERT(FullBeatInsidePacket_A, !beat_valid_o || beat_o.last || (beat_o.keep != '0))
  `NRC_ASSERT(KeepIsPrefix_A, !beat_valid_o || ((beat_o.keep & (beat_o.keep + 1'b1)) == '0))

endmodule
