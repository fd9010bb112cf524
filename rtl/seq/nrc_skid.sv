// =============================================================================
// nrc_skid.sv : output beat buffer with overflow handling
// =============================================================================

`include "nrc_assert.svh"

module nrc_skid
  import nrc_pkg::*;
(
    input  logic         clk_i,
    input  logic         rst_ni,
    input  logic         beat_valid_i,
    input  beat_t        beat_i,
    output logic         m_axis_tvalid_o,
    input  logic         m_axis_tready_i,
    output logic  [63:0] m_axis_tdata_o,
    output logic  [ 7:0] m_axis_tkeep_o,
    output logic         m_axis_tlast_o,
    output logic  [ 4:0] m_axis_tuser_o,
    output logic         hold_o,
    output logic         drop_o
);

  // The output register is the eighth place of the buffer
  localparam int unsigned Depth = 8;
  localparam int unsigned QueueDepth = Depth - 1;
  localparam int unsigned QueueCountWidth = $clog2(QueueDepth + 1);
  localparam int unsigned FillWidth = $clog2(Depth + 1);
  localparam int unsigned WaitWidth = 8;

  // ===========================================================================
  // Overflow bookkeeping
  // ===========================================================================
  logic                        out_valid_q;
  beat_t                       out_q;
  logic  [QueueCountWidth-1:0] queue_count;
  logic  [      FillWidth-1:0] fill;
  logic                        room;
  logic                        blocked;

  logic                        dropping_q;
  logic                        dropping_d;
  logic                        delivered_q;
  logic                        delivered_d;
  logic                        swallowing_q;
  logic                        swallowing_d;
  logic                        hold_q;
  logic                        hold_d;
  logic                        hold_sop_q;
  logic                        hold_sop_d;
  logic  [      WaitWidth-1:0] waiting_q;
  logic  [      WaitWidth-1:0] waiting_d;
  logic                        waiting_up;
  logic                        waiting_down;

  logic                        write;
  beat_t                       write_beat;
  logic                        accept;

  assign fill    = FillWidth'(out_valid_q) + FillWidth'(queue_count);
  assign room    = fill < FillWidth'(Depth);
  assign blocked = hold_q || (waiting_q != '0);

  function automatic beat_t overflow_end(logic sop);
    beat_t beat;
    beat       = '0;
    beat.last  = 1'b1;
    beat.sop   = sop;
    beat.bad   = 1'b1;
    beat.cause = CauseOverflow;
    return beat;
  endfunction

  always_comb begin
    dropping_d   = dropping_q;
    delivered_d  = delivered_q;
    swallowing_d = swallowing_q;
    hold_d       = hold_q;
    hold_sop_d   = hold_sop_q;
    waiting_up   = 1'b0;
    waiting_down = 1'b0;
    write        = 1'b0;
    write_beat   = beat_i;
    accept       = 1'b0;

    // Incoming beat
    if (beat_valid_i) begin
      if (swallowing_q || (blocked && beat_i.sop)) begin
        swallowing_d = !beat_i.last;
        waiting_up   = beat_i.last;
      end else if (dropping_q) begin
        if (beat_i.last) begin
          dropping_d  = 1'b0;
          delivered_d = 1'b0;
          if (room) begin
            write      = 1'b1;
            write_beat = overflow_end(!delivered_q);
          end else begin
            hold_d     = 1'b1;
            hold_sop_d = !delivered_q;
          end
        end
      end else if (!room) begin
        if (beat_i.last) begin
          delivered_d = 1'b0;
          hold_d      = 1'b1;
          hold_sop_d  = !delivered_q;
        end else begin
          dropping_d = 1'b1;
        end
      end else begin
        write       = 1'b1;
        accept      = 1'b1;
        delivered_d = !beat_i.last;
      end
    end

    // Held end beat, then one beat per counted attempt
    if (!write && room) begin
      if (hold_q) begin
        write      = 1'b1;
        write_beat = overflow_end(hold_sop_q);
        hold_d     = 1'b0;
      end else if (waiting_q != '0) begin
        write        = 1'b1;
        write_beat   = overflow_end(1'b1);
        waiting_down = 1'b1;
      end
    end

    // Saturating attempt counter
    waiting_d = waiting_q;
    if (waiting_up && !waiting_down && (waiting_q != '1)) begin
      waiting_d = waiting_q + 1'b1;
    end else if (waiting_down && !waiting_up) begin
      waiting_d = waiting_q - 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dropping_q   <= 1'b0;
      delivered_q  <= 1'b0;
      swallowing_q <= 1'b0;
      hold_q       <= 1'b0;
      hold_sop_q   <= 1'b0;
      waiting_q    <= '0;
    end else begin
      dropping_q   <= dropping_d;
      delivered_q  <= delivered_d;
      swallowing_q <= swallowing_d;
      hold_q       <= hold_d;
      hold_sop_q   <= hold_sop_d;
      waiting_q    <= waiting_d;
    end
  end

  assign hold_o = hold_q;
  assign drop_o = beat_valid_i && !accept;

  // ===========================================================================
  // Storage
  // ===========================================================================
  logic  advance;
  logic  direct;
  logic  queue_push;
  logic  queue_pop;
  logic  queue_empty;
  logic  queue_full;
  beat_t queue_head;

  assign advance    = !out_valid_q || m_axis_tready_i;
  assign direct     = write && advance && queue_empty;
  assign queue_push = write && !direct;
  assign queue_pop  = advance && !queue_empty;

  nrc_fifo #(
      .Width($bits(beat_t)),
      .Depth(QueueDepth)
  ) u_queue (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (queue_push),
      .data_i (write_beat),
      .pop_i  (queue_pop),
      .data_o (queue_head),
      .empty_o(queue_empty),
      .full_o (queue_full),
      .count_o(queue_count)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
      out_q       <= '0;
    end else if (queue_pop) begin
      out_valid_q <= 1'b1;
      out_q       <= queue_head;
    end else if (direct) begin
      out_valid_q <= 1'b1;
      out_q       <= write_beat;
    end else if (advance) begin
      out_valid_q <= 1'b0;
    end
  end

  assign m_axis_tvalid_o = out_valid_q;
  assign m_axis_tdata_o  = out_q.data;
  assign m_axis_tkeep_o  = out_q.keep;
  assign m_axis_tlast_o  = out_q.last;
  assign m_axis_tuser_o  = {out_q.cause, out_q.bad, out_q.sop};

  // ===========================================================================
  // Assertions
  // ===========================================================================
  logic in_packet_q;
  logic out_packet_q;
  logic plain_beat;

  assign plain_beat = !out_q.bad && (out_q.cause == CauseNone) && (out_q.keep != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_packet_q  <= 1'b0;
      out_packet_q <= 1'b0;
    end else begin
      if (beat_valid_i) begin
        in_packet_q <= !beat_i.last;
      end
      if (m_axis_tvalid_o && m_axis_tready_i) begin
        out_packet_q <= !m_axis_tlast_o;
      end
    end
  end

  `NRC_ASSERT(AxiStable_A, (m_axis_tvalid_o && !m_axis_tready_i) |=> (m_axis_tvalid_o && $stable
                           (m_axis_tdata_o) && $stable(m_axis_tkeep_o) && $stable(m_axis_tlast_o)
                           && $stable(m_axis_tuser_o)))
  `NRC_ASSERT(NoWriteWhenFull_A, !write || room)
  `NRC_ASSERT(QueueNeverFullOnPush_A, !(queue_push && queue_full))
  `NRC_ASSERT(QueueBehindOutput_A, out_valid_q || queue_empty)
  `NRC_ASSERT(InputPacketOrder_A, !beat_valid_i || (beat_i.sop == !in_packet_q))
  `NRC_ASSERT(OutputPacketOrder_A, !m_axis_tvalid_o || (m_axis_tuser_o[0] == !out_packet_q))
  `NRC_ASSERT(BadOnLastOnly_A, !m_axis_tvalid_o || m_axis_tlast_o || plain_beat)
  `NRC_ASSERT(KeepIsPrefix_A,
              !m_axis_tvalid_o || ((m_axis_tkeep_o & (m_axis_tkeep_o + 1'b1)) == '0))
  `NRC_ASSERT(NoHoldWhileDropping_A, !(hold_q && dropping_q))
  `NRC_ASSERT(DropMakesPacketBad_A, drop_o && !beat_i.last |=> dropping_q || swallowing_q)

endmodule
