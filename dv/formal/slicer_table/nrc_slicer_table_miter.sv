// =============================================================================
// nrc_slicer_table_miter.sv : slicer against a table_sorted mutant
// =============================================================================

module nrc_slicer_table_miter
  import nrc_pkg::*;
  import nrc_timing_pkg::*;
#(
    parameter bit UnitFromSpec = 1'b0
) (
    input logic                   clk_i,
    input logic                   rst_ni,
    input target_t                target_i,
    input eq_sample_t [Lanes-1:0] sample_i
);

  localparam int unsigned Values = 33;
  localparam int unsigned RankWidth = $clog2(Levels + 1);

  // ===========================================================================
  // Original and mutant
  // ===========================================================================
  level_t      [Lanes-1:0] gold_level;
  unit_level_t [Lanes-1:0] gold_unit_level;
  level_t      [Lanes-1:0] mutant_level;
  unit_level_t [Lanes-1:0] mutant_unit_level;

  nrc_slicer u_gold (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .target_i    (target_i),
      .sample_i    (sample_i),
      .level_o     (gold_level),
      .unit_level_o(gold_unit_level)
  );

  nrc_slicer_mutant u_mutant (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .target_i    (target_i),
      .sample_i    (sample_i),
      .level_o     (mutant_level),
      .unit_level_o(mutant_unit_level)
  );

  // ===========================================================================
  // Properties
  // ===========================================================================
  // table_sorted drives only TableSorted_A, so the two copies differ only if
  // the mutant's check can fail on a table the original builds.
  logic outputs_equal;
  logic state_equal;
  logic next_levels_sorted;
  logic unit_set;

  assign outputs_equal = (gold_level == mutant_level) && (gold_unit_level == mutant_unit_level);

  // Inductive strengthening. The registers agree, and the level table that
  // stage 2 forms already rises. This splits the step into the rank count
  // and the threshold product, which the solver does not close together.
  always_comb begin
    state_equal = (u_gold.present_q == u_mutant.present_q) &&
                  (u_gold.unit_q == u_mutant.unit_q) &&
                  (u_gold.level_count_q == u_mutant.level_count_q) &&
                  (u_gold.rank_present_q == u_mutant.rank_present_q) &&
                  (u_gold.rank_unit_q == u_mutant.rank_unit_q) &&
                  (u_gold.level_q == u_mutant.level_q) &&
                  (u_gold.unit_level_q == u_mutant.unit_level_q) &&
                  (u_gold.threshold_q == u_mutant.threshold_q);
    for (int v = 0; v < Values; v++) begin
      state_equal &= u_gold.rank_q[v] == u_mutant.rank_q[v];
    end

    next_levels_sorted = 1'b1;
    for (int i = 1; i < Levels; i++) begin
      if (RankWidth'(i) < u_gold.level_count_q) begin
        next_levels_sorted &= u_gold.level_d[i] > u_gold.level_d[i-1];
      end
    end
  end

  // A zero unit is outside the specification and gives equal thresholds
  assign unit_set = !UnitFromSpec ||
                    ((u_gold.unit_q != '0 || u_gold.present_q == '0) &&
                     (u_gold.rank_unit_q != '0 || u_gold.rank_present_q == '0));

  // Reset in the first cycle, free afterwards
  logic first_cycle_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_cycle_q <= 1'b0;
  end

  always_comb begin
    if (first_cycle_q) begin
      assume (!rst_ni);
    end
    if (UnitFromSpec && rst_ni) begin
      assume (target_i.unit != '0);
    end
    if (rst_ni) begin
      assert (outputs_equal);
      assert (u_mutant.table_sorted);
      assert (u_gold.table_sorted);
      assert (state_equal);
      assert (next_levels_sorted);
      assert (unit_set);
    end
  end

endmodule
