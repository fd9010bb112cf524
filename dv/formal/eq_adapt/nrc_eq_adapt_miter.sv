// =============================================================================
// nrc_eq_adapt_miter.sv : LMS update stage against its sign_valid_q mutant
// =============================================================================

module nrc_eq_adapt_miter
  import nrc_pkg::*;
  import nrc_timing_pkg::*;
(
    input logic                      clk_i,
    input logic                      rst_ni,
    input target_t                   target_i,
    input logic                      adapt_en_i,
    input logic     [           3:0] main_tap_i,
    input logic     [           3:0] step_i,
    input eq_word_t                  eq_i,
    input logic     [Taps+Lanes-2:0] y_pos_i,
    input logic     [Taps+Lanes-2:0] y_neg_i
);

  localparam int unsigned SlicerValues = 33;

  // ===========================================================================
  // Original and mutant
  // ===========================================================================
  logic                              gold_update;
  logic [Taps-1:0][LiveTapWidth-1:0] gold_delta;
  logic                              mutant_update;
  logic [Taps-1:0][LiveTapWidth-1:0] mutant_delta;

  nrc_eq_adapt u_gold (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .target_i  (target_i),
      .adapt_en_i(adapt_en_i),
      .main_tap_i(main_tap_i),
      .step_i    (step_i),
      .eq_i      (eq_i),
      .y_pos_i   (y_pos_i),
      .y_neg_i   (y_neg_i),
      .update_o  (gold_update),
      .delta_o   (gold_delta)
  );

  nrc_eq_adapt_mutant u_mutant (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .target_i  (target_i),
      .adapt_en_i(adapt_en_i),
      .main_tap_i(main_tap_i),
      .step_i    (step_i),
      .eq_i      (eq_i),
      .y_pos_i   (y_pos_i),
      .y_neg_i   (y_neg_i),
      .update_o  (mutant_update),
      .delta_o   (mutant_delta)
  );

  // ===========================================================================
  // Properties
  // ===========================================================================
  // The equalizer subtracts delta from each live tap on an update, so an
  // extra update with every delta zero leaves the taps as they are.
  logic outputs_agree;
  logic slicer_equal;
  logic data_equal;
  logic signs_agree;
  logic sums_agree;
  logic deltas_agree;

  assign outputs_agree = (gold_delta == mutant_delta) &&
                         ((gold_update == mutant_update) || (mutant_delta == '0));

  always_comb begin
    slicer_equal = (u_gold.u_slicer.present_q == u_mutant.u_slicer.present_q) &&
                   (u_gold.u_slicer.unit_q == u_mutant.u_slicer.unit_q) &&
                   (u_gold.u_slicer.level_count_q == u_mutant.u_slicer.level_count_q) &&
                   (u_gold.u_slicer.rank_present_q == u_mutant.u_slicer.rank_present_q) &&
                   (u_gold.u_slicer.rank_unit_q == u_mutant.u_slicer.rank_unit_q) &&
                   (u_gold.u_slicer.level_q == u_mutant.u_slicer.level_q) &&
                   (u_gold.u_slicer.unit_level_q == u_mutant.u_slicer.unit_level_q) &&
                   (u_gold.u_slicer.threshold_q == u_mutant.u_slicer.threshold_q);
    for (int v = 0; v < SlicerValues; v++) begin
      slicer_equal &= u_gold.u_slicer.rank_q[v] == u_mutant.u_slicer.rank_q[v];
    end
  end

  // Inductive strengthening. The data registers agree, and where the valid
  // flags differ the data they qualify is zero.
  assign data_equal = (u_gold.err_pos_q == u_mutant.err_pos_q) &&
                      (u_gold.err_neg_q == u_mutant.err_neg_q) &&
                      (u_gold.y_pos_q == u_mutant.y_pos_q) && (u_gold.y_neg_q == u_mutant.y_neg_q) &&
                      (u_gold.sum_q == u_mutant.sum_q) && (u_gold.delta_q == u_mutant.delta_q);
  assign signs_agree = (u_gold.sign_valid_q == u_mutant.sign_valid_q) ||
                       ((u_gold.err_pos_q == '0) && (u_gold.err_neg_q == '0));
  assign sums_agree = (u_gold.sum_valid_q == u_mutant.sum_valid_q) || (u_gold.sum_q == '0);
  assign deltas_agree = (u_gold.update_q == u_mutant.update_q) || (u_gold.delta_q == '0);

`ifdef FORMAL

  // Reset in the first cycle, free afterwards
  logic first_cycle_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_cycle_q <= 1'b0;
  end

  always_comb begin
    if (first_cycle_q) begin
      assume (!rst_ni);
    end
    assert (outputs_agree);
    assert (slicer_equal);
    assert (data_equal);
    assert (signs_agree);
    assert (sums_agree);
    assert (deltas_agree);
  end

`endif

endmodule
