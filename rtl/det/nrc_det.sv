// =============================================================================
// nrc_det.sv : sliding-block Viterbi detector with postcoder
// =============================================================================

`include "nrc_assert.svh"

module nrc_det
  import nrc_pkg::*;
  import nrc_det_pkg::*;
(
    input  logic        clk_i,
    input  logic        rst_ni,
    input  target_t     target_i,
    input  postcoder_e  postcoder_i,
    input  logic        in_valid_i,
    input  dense_word_t in_i,
    output logic        out_valid_o,
    output det_word_t   out_o
);

  // ===========================================================================
  // Target levels
  // ===========================================================================
  // U * q^2 of the eight patterns with the oldest bit clear, three stages after
  // the target register. A target change reaches the engines within a few
  // cycles and is not synchronized to a window.
  typedef logic signed [LevelWidth-1:0] level_t;
  typedef logic signed [2*LevelWidth-1:0] square_full_t;
  typedef logic [UnitWidth+SquareWidth-1:0] weight_full_t;

  target_coef_t [          3:0]                  coef_q;
  logic         [UnitWidth-1:0]                  unit_q;
  logic         [UnitWidth-1:0]                  unit_delay_q;
  level_t       [ Patterns-1:0]                  level_d;
  level_t       [ Patterns-1:0]                  level_q;
  logic         [ Patterns-1:0][SquareWidth-1:0] square_d;
  logic         [ Patterns-1:0][SquareWidth-1:0] square_q;
  weight_t      [ Patterns-1:0]                  weight_d;
  weight_t      [ Patterns-1:0]                  weight_q;

  always_comb begin
    for (int p = 0; p < Patterns; p++) begin
      level_d[p] = -LevelWidth'(target_i.coef[3]);
      for (int i = 0; i < 3; i++) begin
        if (p[i]) begin
          level_d[p] = level_d[p] + LevelWidth'(target_i.coef[i]);
        end else begin
          level_d[p] = level_d[p] - LevelWidth'(target_i.coef[i]);
        end
      end
      square_d[p] = SquareWidth'(square_full_t'(level_q[p]) * square_full_t'(level_q[p]));
      weight_d[p] = WeightWidth'(weight_full_t'(unit_delay_q) * weight_full_t'(square_q[p]));
    end
  end

  always_ff @(posedge clk_i) begin
    coef_q       <= target_i.coef;
    unit_q       <= target_i.unit;
    unit_delay_q <= unit_q;
    level_q      <= level_d;
    square_q     <= square_d;
    weight_q     <= weight_d;
  end

  // ===========================================================================
  // Dispatch
  // ===========================================================================
  logic        [Engines-1:0]                wr_en;
  logic        [Engines-1:0][SlotWidth-1:0] wr_slot;
  dense_word_t                              wr_word;
  logic        [Engines-1:0]                start;
  logic                                     zero_head;

  nrc_det_dispatch u_dispatch (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (in_valid_i),
      .in_i       (in_i),
      .wr_en_o    (wr_en),
      .wr_slot_o  (wr_slot),
      .wr_word_o  (wr_word),
      .start_o    (start),
      .zero_head_o(zero_head)
  );

  // ===========================================================================
  // Engines
  // ===========================================================================
  logic           [Engines-1:0] done;
  engine_result_t [Engines-1:0] result;

  for (genvar e = 0; e < Engines; e++) begin : g_engine
    nrc_det_engine u_engine (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .coef_i     (coef_q),
        .weight_i   (weight_q),
        .wr_en_i    (wr_en[e]),
        .wr_slot_i  (wr_slot[e]),
        .wr_word_i  (wr_word),
        .start_i    (start[e]),
        .zero_head_i(zero_head),
        .done_o     (done[e]),
        .result_o   (result[e])
    );
  end

  // finished window, at most one a cycle
  logic                             fin_valid;
  logic           [EngineWidth-1:0] fin_engine;
  engine_result_t                   fin;

  always_comb begin
    fin_valid  = (done != '0);
    fin_engine = '0;
    fin        = '0;
    for (int e = 0; e < Engines; e++) begin
      if (done[e]) begin
        fin_engine = EngineWidth'(e);
        fin        = fin | result[e];
      end
    end
  end

  // ===========================================================================
  // Decision and output
  // ===========================================================================
  logic                   emit_valid;
  logic       [Lanes-1:0] emit_bits;
  eq_sample_t [Lanes-1:0] emit_sample;

  nrc_det_merge u_merge (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .fin_valid_i  (fin_valid),
      .fin_engine_i (fin_engine),
      .fin_i        (fin),
      .emit_valid_o (emit_valid),
      .emit_bits_o  (emit_bits),
      .emit_sample_o(emit_sample)
  );

  nrc_det_postcoder u_postcoder (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .mode_i     (postcoder_i),
      .in_valid_i (emit_valid),
      .bits_i     (emit_bits),
      .sample_i   (emit_sample),
      .out_valid_o(out_valid_o),
      .out_o      (out_o)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `NRC_ASSERT(OneFinish_A, $onehot0(done))
  `NRC_ASSERT(OneStart_A, $onehot0(start))

endmodule
