// =============================================================================
// nrc_skid_formal.sv : skid buffer order and overflow harness
// =============================================================================

module nrc_skid_formal
  import nrc_pkg::*;
(
    input logic  clk_i,
    input logic  rst_ni,
    input logic  beat_valid_i,
    input beat_t beat_i,
    input logic  m_axis_tready_i,
    input logic  pick_i
);

  // ===========================================================================
  // Design under proof
  // ===========================================================================
  logic        tvalid;
  logic [63:0] tdata;
  logic [ 7:0] tkeep;
  logic        tlast;
  logic [ 4:0] tuser;
  logic        hold;
  logic        drop;

  nrc_skid u_skid (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .beat_valid_i   (beat_valid_i),
      .beat_i         (beat_i),
      .m_axis_tvalid_o(tvalid),
      .m_axis_tready_i(m_axis_tready_i),
      .m_axis_tdata_o (tdata),
      .m_axis_tkeep_o (tkeep),
      .m_axis_tlast_o (tlast),
      .m_axis_tuser_o (tuser),
      .hold_o         (hold),
      .drop_o         (drop)
  );

  nrc_skid_checker u_checker (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .beat_valid_i   (beat_valid_i),
      .beat_i         (beat_i),
      .m_axis_tvalid_i(tvalid),
      .m_axis_tready_i(m_axis_tready_i),
      .m_axis_tdata_i (tdata),
      .m_axis_tkeep_i (tkeep),
      .m_axis_tlast_i (tlast),
      .m_axis_tuser_i (tuser),
      .drop_i         (drop),
      .write_i        (u_skid.write),
      .accept_i       (u_skid.accept),
      .write_beat_i   (u_skid.write_beat),
      .fill_i         (u_skid.fill),
      .pick_i         (pick_i)
  );

  // ===========================================================================
  // Inductive strengthening
  // ===========================================================================
  // The checker's packet and overflow bookkeeping matches the buffer's own
  // registers, the queue pointers agree with its count, and the followed
  // beat sits in the output register or in the queue entry its position
  // names.
  localparam int unsigned QueueDepth = 7;

  logic [ 2:0] track_index;
  logic [11:0] books_agree;
  logic        queue_consistent;
  logic        tracked_stored;

  assign books_agree[0] = u_checker.owed_q == 9'(u_skid.hold_q) + 9'(u_skid.waiting_q);
  assign books_agree[1] = u_checker.in_lossy_q == (u_skid.dropping_q || u_skid.swallowing_q);
  assign books_agree[2] = u_checker.in_packet_q == u_skid.in_packet_q;
  assign books_agree[3] = u_checker.in_delivered_q == u_skid.delivered_q;
  assign books_agree[4] = !u_skid.hold_q || (u_checker.head_sop_q == u_skid.hold_sop_q);
  assign books_agree[5] = u_skid.hold_q || (u_skid.waiting_q == '0) || u_checker.head_sop_q;
  assign books_agree[6] = !(u_skid.dropping_q || u_skid.swallowing_q) || u_skid.in_packet_q;
  assign books_agree[7] = !(u_skid.dropping_q && u_skid.swallowing_q);
  assign books_agree[8] = (u_checker.owed_q == '0) || !u_checker.in_packet_q || u_checker.in_lossy_q;
  assign books_agree[9] = !u_skid.dropping_q || (u_checker.owed_q == '0);
  assign books_agree[10] = !u_checker.in_delivered_q || u_checker.in_packet_q;
  assign books_agree[11] = !u_skid.swallowing_q || !u_skid.delivered_q;

  assign queue_consistent =
      (32'(u_skid.u_queue.wr_ptr_q) < QueueDepth) && (32'(u_skid.u_queue.rd_ptr_q) < QueueDepth) &&
      (32'(u_skid.u_queue.count_q) <= QueueDepth) &&
      ((32'(u_skid.u_queue.rd_ptr_q) + 32'(u_skid.u_queue.count_q)) % QueueDepth ==
       32'(u_skid.u_queue.wr_ptr_q)) &&
      (u_skid.out_valid_q || (u_skid.u_queue.count_q == '0));

  assign track_index = 3'((32'(u_skid.u_queue.rd_ptr_q) + 32'(u_checker.track_position_q) +
                           QueueDepth - 1) % QueueDepth);
  assign tracked_stored =
      !u_checker.track_busy_q ||
      ((u_checker.track_position_q == '0) ? (u_skid.out_q == u_checker.track_beat_q) :
                                            (u_skid.u_queue.mem_q[track_index] ==
                                             u_checker.track_beat_q));

  always_comb begin
    if (rst_ni) begin
      assert (books_agree[0]);
      assert (books_agree[1]);
      assert (books_agree[2]);
      assert (books_agree[3]);
      assert (books_agree[4]);
      assert (books_agree[5]);
      assert (books_agree[6]);
      assert (books_agree[7]);
      assert (books_agree[8]);
      assert (books_agree[9]);
      assert (books_agree[10]);
      assert (books_agree[11]);
      assert (queue_consistent);
      assert (tracked_stored);
    end
  end

  // Reset in the first cycle, free afterwards
  logic first_cycle_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_cycle_q <= 1'b0;
  end

  always_comb begin
    if (first_cycle_q) begin
      assume (!rst_ni);
    end
  end

endmodule
