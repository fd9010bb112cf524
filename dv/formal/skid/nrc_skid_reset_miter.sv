// =============================================================================
// nrc_skid_reset_miter.sv : skid buffer against its delivered_q reset mutant
// =============================================================================

module nrc_skid_reset_miter
  import nrc_pkg::*;
(
    input logic  clk_i,
    input logic  rst_ni,
    input logic  beat_valid_i,
    input beat_t beat_i,
    input logic  m_axis_tready_i
);

  localparam int unsigned QueueDepth = 7;

  // ===========================================================================
  // Original and mutant
  // ===========================================================================
  logic        gold_tvalid;
  logic [63:0] gold_tdata;
  logic [ 7:0] gold_tkeep;
  logic        gold_tlast;
  logic [ 4:0] gold_tuser;
  logic        gold_hold;
  logic        gold_drop;
  logic        mutant_tvalid;
  logic [63:0] mutant_tdata;
  logic [ 7:0] mutant_tkeep;
  logic        mutant_tlast;
  logic [ 4:0] mutant_tuser;
  logic        mutant_hold;
  logic        mutant_drop;

  nrc_skid u_gold (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .beat_valid_i   (beat_valid_i),
      .beat_i         (beat_i),
      .m_axis_tvalid_o(gold_tvalid),
      .m_axis_tready_i(m_axis_tready_i),
      .m_axis_tdata_o (gold_tdata),
      .m_axis_tkeep_o (gold_tkeep),
      .m_axis_tlast_o (gold_tlast),
      .m_axis_tuser_o (gold_tuser),
      .hold_o         (gold_hold),
      .drop_o         (gold_drop)
  );

  nrc_skid_mutant u_mutant (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .beat_valid_i   (beat_valid_i),
      .beat_i         (beat_i),
      .m_axis_tvalid_o(mutant_tvalid),
      .m_axis_tready_i(m_axis_tready_i),
      .m_axis_tdata_o (mutant_tdata),
      .m_axis_tkeep_o (mutant_tkeep),
      .m_axis_tlast_o (mutant_tlast),
      .m_axis_tuser_o (mutant_tuser),
      .hold_o         (mutant_hold),
      .drop_o         (mutant_drop)
  );

  // ===========================================================================
  // Beat seen since reset
  // ===========================================================================
  logic seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seen_q <= 1'b0;
    end else if (beat_valid_i) begin
      seen_q <= 1'b1;
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================
  logic outputs_equal;
  logic state_equal;
  logic storage_equal;
  logic delivered_equal;
  logic pointers_in_range;
  logic idle_since_reset;

  assign outputs_equal = (gold_tvalid == mutant_tvalid) && (gold_tdata == mutant_tdata) &&
                         (gold_tkeep == mutant_tkeep) && (gold_tlast == mutant_tlast) &&
                         (gold_tuser == mutant_tuser) && (gold_hold == mutant_hold) &&
                         (gold_drop == mutant_drop);

  // Inductive strengthening. Every register other than delivered_q agrees in
  // the two copies, and delivered_q agrees once a beat has been offered.
  assign state_equal = (u_gold.dropping_q == u_mutant.dropping_q) &&
                       (u_gold.swallowing_q == u_mutant.swallowing_q) &&
                       (u_gold.hold_q == u_mutant.hold_q) &&
                       (u_gold.hold_sop_q == u_mutant.hold_sop_q) &&
                       (u_gold.waiting_q == u_mutant.waiting_q) &&
                       (u_gold.out_valid_q == u_mutant.out_valid_q) &&
                       (u_gold.out_q == u_mutant.out_q) &&
                       (u_gold.u_queue.wr_ptr_q == u_mutant.u_queue.wr_ptr_q) &&
                       (u_gold.u_queue.rd_ptr_q == u_mutant.u_queue.rd_ptr_q) &&
                       (u_gold.u_queue.count_q == u_mutant.u_queue.count_q);
  assign storage_equal = u_gold.u_queue.mem_q == u_mutant.u_queue.mem_q;
  assign delivered_equal = u_gold.delivered_q == u_mutant.delivered_q;

  // A pointer past the last entry would read undefined storage
  assign pointers_in_range = (32'(u_gold.u_queue.wr_ptr_q) < QueueDepth) &&
                             (32'(u_gold.u_queue.rd_ptr_q) < QueueDepth) &&
                             (32'(u_gold.u_queue.count_q) <= QueueDepth);

  // Until the first beat the buffer holds its reset state, in which the first
  // beat always takes the accepting branch and writes delivered_q.
  assign idle_since_reset = !u_gold.dropping_q && !u_gold.swallowing_q && !u_gold.hold_q &&
                            (u_gold.waiting_q == '0) && !u_gold.out_valid_q &&
                            (u_gold.u_queue.count_q == '0);

`ifdef FORMAL

  // Reset in the first cycle, free afterwards. Storage is not reset, so the
  // two copies start with the same contents. The checks also hold during a
  // reset, which keeps unreset storage in the induction hypothesis.
  logic first_cycle_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_cycle_q <= 1'b0;
  end

  always_comb begin
    if (first_cycle_q) begin
      assume (!rst_ni);
      assume (storage_equal);
    end
    assert (outputs_equal);
    assert (state_equal);
    assert (storage_equal);
    assert (pointers_in_range);
    assert (seen_q || idle_since_reset);
    assert (!seen_q || delivered_equal);
  end

`endif

endmodule
