// =============================================================================
// nrc_servo_out.sv : servo magnitude, scaling and result stream
// =============================================================================

`include "nrc_assert.svh"

module nrc_servo_out
  import nrc_pkg::*;
  import nrc_servo_pkg::*;
(
    input  logic                         clk_i,
    input  logic                         rst_ni,
    // sums of a finished window
    input  logic                         end_valid_i,
    input  end_tag_t                     end_tag_i,
    input  logic signed   [AccWidth-1:0] sum_a_i,
    input  logic signed   [AccWidth-1:0] sum_b_i,
    // status pulses
    output logic                         result_o,
    output logic                         drop_o,
    // servo stream
    output logic                         tvalid_o,
    input  logic                         tready_i,
    output servo_result_t                tdata_o
);

  // The output register is the fourth place of the result FIFO
  localparam int unsigned Depth = 4;
  localparam int unsigned QueueDepth = Depth - 1;
  localparam int unsigned QueueCountWidth = $clog2(QueueDepth + 1);
  localparam int unsigned FillWidth = $clog2(Depth + 1);
  // One window ends a word at most, so eight places cover a CORDIC of up to
  // eight stages, which is also the most the latency budget allows.
  localparam int unsigned PendingDepth = 8;
  localparam int unsigned PendingCountWidth = $clog2(PendingDepth + 1);

  typedef logic signed [AccWidth-1:0] acc_t;
  typedef logic signed [CordicInWidth-1:0] cordic_in_t;
  typedef logic signed [OperandWidth-1:0] operand_t;
  typedef logic signed [HalfProductWidth-1:0] half_product_t;
  typedef logic signed [ScaledWidth-1:0] scaled_t;

  // window waiting for its magnitude
  typedef struct packed {
    servo_kind_e                         kind;
    logic [1:0]                          window;
    wedge_t                              wedge;
    logic [ServoScaleWidth-1:0]          scale;
    logic signed [PhaseOperandWidth-1:0] neg_phase;
  } pending_t;

  // window on its way to the output
  typedef struct packed {
    servo_kind_e kind;
    logic [1:0]  window;
    wedge_t      wedge;
  } result_info_t;

  localparam scaled_t PhaseMax = scaled_t'(2 ** (ServoValueWidth - 1) - 1);
  localparam scaled_t PhaseMin = scaled_t'(-(2 ** (ServoValueWidth - 1)));
  localparam scaled_t BurstMax = scaled_t'(2 ** ServoValueWidth - 1);

  // A legal window sums to less than 2^26 in magnitude, so the shifted sum
  // always fits and sat_24 of the specification never acts.
  function automatic cordic_in_t cordic_input(acc_t sum);
    return CordicInWidth'(sum >>> CordicShift);
  endfunction

  // ===========================================================================
  // Burst magnitude
  // ===========================================================================
  // Every result passes the CORDIC, marks included, so that a mark never
  // overtakes a burst that ended before it, whatever the CORDIC latency.
  logic                   mag_valid;
  logic [MagOutWidth-1:0] mag;
  logic [ AngleWidth-1:0] unused_angle;
  logic [ AngleWidth-1:0] unused_delta;

  nrc_cordic #(
      .InWidth(CordicInWidth)
  ) u_cordic (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .valid_i (end_valid_i),
      .x_i     (cordic_input(sum_a_i)),
      .y_i     (cordic_input(sum_b_i)),
      .offset_i('0),
      .valid_o (mag_valid),
      .mag_o   (mag),
      .angle_o (unused_angle),
      .delta_o (unused_delta)
  );

  pending_t                         pending_in;
  pending_t                         pending_head;
  logic                             pending_empty;
  logic                             pending_full;
  logic     [PendingCountWidth-1:0] unused_pending_count;

  always_comb begin
    pending_in.kind      = end_tag_i.info.kind;
    pending_in.window    = end_tag_i.info.window;
    pending_in.wedge     = end_tag_i.info.wedge;
    pending_in.scale     = end_tag_i.scale;
    pending_in.neg_phase = PhaseOperandWidth'(-sum_a_i);
  end

  nrc_fifo #(
      .Width($bits(pending_t)),
      .Depth(PendingDepth)
  ) u_pending (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (end_valid_i),
      .data_i (pending_in),
      .pop_i  (mag_valid),
      .data_o (pending_head),
      .empty_o(pending_empty),
      .full_o (pending_full),
      .count_o(unused_pending_count)
  );

  // ===========================================================================
  // Scale, split in two byte products
  // ===========================================================================
  operand_t                         operand;
  logic signed   [ScaleHalfWidth:0] scale_high;
  logic signed   [ScaleHalfWidth:0] scale_low;
  logic                             product_valid_q;
  result_info_t                     product_info_q;
  half_product_t                    product_high_q;
  half_product_t                    product_low_q;

  assign operand = (pending_head.kind == ServoBurst) ? operand_t'({1'b0, mag}) :
      operand_t'(pending_head.neg_phase);
  assign scale_high = {1'b0, pending_head.scale[ServoScaleWidth-1:ScaleHalfWidth]};
  assign scale_low = {1'b0, pending_head.scale[ScaleHalfWidth-1:0]};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      product_valid_q <= 1'b0;
      product_info_q  <= '0;
      product_high_q  <= '0;
      product_low_q   <= '0;
    end else begin
      product_valid_q <= mag_valid;
      if (mag_valid) begin
        product_info_q <= '{
            kind: pending_head.kind,
            window: pending_head.window,
            wedge: pending_head.wedge
        };
        product_high_q <= HalfProductWidth'(operand) * HalfProductWidth'(scale_high);
        product_low_q <= HalfProductWidth'(operand) * HalfProductWidth'(scale_low);
      end
    end
  end

  // ===========================================================================
  // Result value
  // ===========================================================================
  scaled_t                             scaled;
  scaled_t                             shifted;
  logic          [ServoValueWidth-1:0] value;
  servo_result_t                       write_result;

  assign scaled = (ScaledWidth'(product_high_q) <<< ScaleHalfWidth) + ScaledWidth'(product_low_q);

  always_comb begin
    if (product_info_q.kind == ServoBurst) begin
      shifted = scaled >>> BurstShift;
      if (shifted < 0) begin
        value = '0;
      end else if (shifted > BurstMax) begin
        value = '1;
      end else begin
        value = ServoValueWidth'(shifted);
      end
    end else begin
      shifted = scaled >>> PhaseShift;
      if (shifted > PhaseMax) begin
        value = ServoValueWidth'(PhaseMax);
      end else if (shifted < PhaseMin) begin
        value = ServoValueWidth'(PhaseMin);
      end else begin
        value = ServoValueWidth'(shifted);
      end
    end
  end

  // ===========================================================================
  // Drop accounting
  // ===========================================================================
  logic                                out_valid_q;
  servo_result_t                       out_q;
  logic          [QueueCountWidth-1:0] queue_count;
  logic          [      FillWidth-1:0] fill;
  logic                                full;
  logic                                write;
  logic                                accept;
  logic                                dropped_q;

  assign fill   = FillWidth'(out_valid_q) + FillWidth'(queue_count);
  assign full   = fill == FillWidth'(Depth);
  assign write  = product_valid_q;
  assign accept = write && !full;

  always_comb begin
    write_result         = '0;
    write_result.wedge   = product_info_q.wedge;
    write_result.dropped = dropped_q;
    write_result.kind    = product_info_q.kind;
    write_result.window  = product_info_q.window;
    write_result.value   = value;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dropped_q <= 1'b0;
    end else if (write) begin
      dropped_q <= full;
    end
  end

  assign result_o = accept;
  assign drop_o   = write && full;

  // ===========================================================================
  // Result FIFO and output register
  // ===========================================================================
  logic          advance;
  logic          direct;
  logic          queue_push;
  logic          queue_pop;
  logic          queue_empty;
  logic          queue_full;
  servo_result_t queue_head;

  assign advance    = !out_valid_q || tready_i;
  assign direct     = accept && advance && queue_empty;
  assign queue_push = accept && !direct;
  assign queue_pop  = advance && !queue_empty;

  nrc_fifo #(
      .Width($bits(servo_result_t)),
      .Depth(QueueDepth)
  ) u_queue (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (queue_push),
      .data_i (write_result),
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
      out_q       <= write_result;
    end else if (advance) begin
      out_valid_q <= 1'b0;
    end
  end

  assign tvalid_o = out_valid_q;
  assign tdata_o  = out_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `NRC_ASSERT_INIT(CordicInputFits_A, AccWidth - CordicShift <= CordicInWidth)
  `NRC_ASSERT(PendingNoOverflow_A, !(end_valid_i && pending_full))
  `NRC_ASSERT(PendingNoUnderflow_A, !(mag_valid && pending_empty))
  `NRC_ASSERT(QueueNoOverflow_A, !(queue_push && queue_full))
  `NRC_ASSERT(QueueBehindOutput_A, queue_empty || out_valid_q)
  `NRC_ASSERT(StableWhileStalled_A, out_valid_q && !tready_i |=> out_valid_q && $stable(out_q))
  `NRC_ASSERT(ReservedZero_A, !out_valid_q || (out_q.rsvd == '0))
  `NRC_ASSERT(BurstNonNegative_A,
              !product_valid_q || (product_info_q.kind == ServoPhase) || (scaled >= 0))
  `NRC_ASSERT(ScaleHalvesNonNegative_A, !mag_valid || ((scale_high >= 0) && (scale_low >= 0)))

endmodule
