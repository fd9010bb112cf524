// =============================================================================
// nrc_skid_checker.sv : skid buffer beat order and overflow rule
// =============================================================================

`include "nrc_assert.svh"

module nrc_skid_checker
  import nrc_pkg::*;
(
    input logic         clk_i,
    input logic         rst_ni,
    // ports of the buffer
    input logic         beat_valid_i,
    input beat_t        beat_i,
    input logic         m_axis_tvalid_i,
    input logic         m_axis_tready_i,
    input logic  [63:0] m_axis_tdata_i,
    input logic  [ 7:0] m_axis_tkeep_i,
    input logic         m_axis_tlast_i,
    input logic  [ 4:0] m_axis_tuser_i,
    input logic         drop_i,
    // beats written into the buffer and its fill
    input logic         write_i,
    input logic         accept_i,
    input beat_t        write_beat_i,
    input logic  [ 3:0] fill_i,
    // start following the beat written in this cycle
    input logic         pick_i
);

  localparam int unsigned Depth = 8;
  localparam int unsigned HeldWidth = 4;
  localparam int unsigned OwedWidth = 9;
  localparam logic [OwedWidth-1:0] OwedLimit = OwedWidth'(255);

  // ===========================================================================
  // Beats held
  // ===========================================================================
  beat_t                 out_beat;
  logic                  leave;
  logic  [HeldWidth-1:0] held_q;
  logic  [HeldWidth-1:0] held_after;

  assign out_beat = '{
          data: m_axis_tdata_i,
          keep: m_axis_tkeep_i,
          last: m_axis_tlast_i,
          sop: m_axis_tuser_i[0],
          bad: m_axis_tuser_i[1],
          cause: cause_e'(m_axis_tuser_i[4:2])
      };
  assign leave = m_axis_tvalid_i && m_axis_tready_i;
  assign held_after = held_q - HeldWidth'(leave);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
    end else begin
      held_q <= held_after + HeldWidth'(write_i);
    end
  end

  // ===========================================================================
  // Input packets and overflow ends owed
  // ===========================================================================
  // Every packet that loses a beat owes one overflow end. Only the first end
  // owed can lack SOP, because every later one belongs to a packet that
  // arrived while an end was owed and lost all its beats.
  logic                  in_packet_q;
  logic                  in_lossy_q;
  logic                  in_delivered_q;
  logic  [OwedWidth-1:0] owed_q;
  logic                  head_sop_q;
  logic                  lossy_end;
  logic                  end_sop;
  logic                  end_written;
  logic                  expected_sop;
  beat_t                 expected_end;

  assign lossy_end = beat_valid_i && beat_i.last && (in_lossy_q || drop_i);
  assign end_sop = !in_delivered_q;
  assign end_written = write_i && !accept_i;
  assign expected_sop = (owed_q == '0) ? end_sop : head_sop_q;

  always_comb begin
    expected_end       = '0;
    expected_end.last  = 1'b1;
    expected_end.sop   = expected_sop;
    expected_end.bad   = 1'b1;
    expected_end.cause = CauseOverflow;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_packet_q    <= 1'b0;
      in_lossy_q     <= 1'b0;
      in_delivered_q <= 1'b0;
      owed_q         <= '0;
      head_sop_q     <= 1'b1;
    end else begin
      if (beat_valid_i) begin
        in_packet_q    <= !beat_i.last;
        in_lossy_q     <= !beat_i.last && (in_lossy_q || drop_i);
        in_delivered_q <= !beat_i.last && (in_delivered_q || accept_i);
      end
      owed_q <= owed_q + OwedWidth'(lossy_end) - OwedWidth'(end_written);
      if (end_written) begin
        head_sop_q <= 1'b1;
      end else if (lossy_end && (owed_q == '0)) begin
        head_sop_q <= end_sop;
      end
    end
  end

  // ===========================================================================
  // Followed beat
  // ===========================================================================
  // One written beat is followed to the port by the count of beats ahead of
  // it. In a proof the beat is chosen freely, so a lost, repeated or
  // reordered beat can always be made to disagree with it.
  logic                  track_busy_q;
  logic  [HeldWidth-1:0] track_position_q;
  beat_t                 track_beat_q;
  logic                  track_start;
  logic                  track_arrive;

  assign track_start  = !track_busy_q && pick_i && write_i;
  assign track_arrive = track_busy_q && leave && (track_position_q == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      track_busy_q     <= 1'b0;
      track_position_q <= '0;
      track_beat_q     <= '0;
    end else if (track_start) begin
      track_busy_q     <= 1'b1;
      track_position_q <= held_after;
      track_beat_q     <= write_beat_i;
    end else if (track_arrive) begin
      track_busy_q <= 1'b0;
    end else if (track_busy_q && leave) begin
      track_position_q <= track_position_q - 1'b1;
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================
  logic input_legal;
  logic owed_bounded;
  logic held_matches_fill;
  logic write_has_room;
  logic accepted_unchanged;
  logic drop_or_accept;
  logic drop_allowed;
  logic drop_required;
  logic end_owed;
  logic end_form;
  logic tracked_held;
  logic tracked_order;

  assign input_legal = !beat_valid_i || (beat_i.sop == !in_packet_q);
  assign owed_bounded = owed_q < OwedLimit;
  assign held_matches_fill = held_q == fill_i;
  assign write_has_room = !write_i || (held_q < HeldWidth'(Depth));
  assign accepted_unchanged = !accept_i || (beat_valid_i && write_i && (write_beat_i == beat_i));
  assign drop_or_accept = !beat_valid_i || (drop_i != accept_i);
  assign drop_allowed = !(beat_valid_i && drop_i) || (held_q == HeldWidth'(Depth)) ||
                        in_lossy_q || (owed_q != '0);
  assign drop_required = !(beat_valid_i && (in_lossy_q || (owed_q != '0))) || drop_i;
  assign end_owed = !end_written || (owed_q != '0) || lossy_end;
  assign end_form = !end_written || (write_beat_i == expected_end);
  assign tracked_held = !track_busy_q || (track_position_q < held_q);
  assign tracked_order = !track_arrive || (out_beat == track_beat_q);

`ifdef FORMAL

  always_comb begin
    assume (input_legal);
    assume (owed_bounded);
    if (rst_ni) begin
      assert (held_matches_fill);
      assert (write_has_room);
      assert (accepted_unchanged);
      assert (drop_or_accept);
      assert (drop_allowed);
      assert (drop_required);
      assert (end_owed);
      assert (end_form);
      assert (tracked_held);
      assert (tracked_order);
    end
  end

`else

  `NRC_ASSUME(InputLegal_M, input_legal)
  `NRC_ASSUME(OwedBounded_M, owed_bounded)
  `NRC_ASSERT(HeldMatchesFill_A, held_matches_fill)
  `NRC_ASSERT(WriteHasRoom_A, write_has_room)
  `NRC_ASSERT(AcceptedUnchanged_A, accepted_unchanged)
  `NRC_ASSERT(DropOrAccept_A, drop_or_accept)
  `NRC_ASSERT(DropAllowed_A, drop_allowed)
  `NRC_ASSERT(DropRequired_A, drop_required)
  `NRC_ASSERT(EndOwed_A, end_owed)
  `NRC_ASSERT(EndForm_A, end_form)
  `NRC_ASSERT(TrackedHeld_A, tracked_held)
  `NRC_ASSERT(TrackedOrder_A, tracked_order)

`endif

endmodule
