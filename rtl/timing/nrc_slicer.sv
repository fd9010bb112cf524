// =============================================================================
// nrc_slicer.sv : target level table and per-lane decisions
// =============================================================================

`include "nrc_assert.svh"

module nrc_slicer
  import nrc_pkg::*;
  import nrc_timing_pkg::*;
(
    input  logic                    clk_i,
    input  logic                    rst_ni,
    // target from the register file
    input  target_t                 target_i,
    // samples of the word, decided in the same cycle
    input  eq_sample_t  [Lanes-1:0] sample_i,
    output level_t      [Lanes-1:0] level_o,
    output unit_level_t [Lanes-1:0] unit_level_o
);

  localparam int unsigned Patterns = 16;
  localparam int unsigned TapCount = 4;
  localparam int Span = 16;
  localparam int unsigned Values = 2 * Span + 1;
  localparam int unsigned RankWidth = $clog2(Levels + 1);

  localparam thresh_t ThreshNever = {1'b0, {(ThreshWidth - 1) {1'b1}}};

  // ===========================================================================
  // Table stage 1: levels present among the 16 patterns
  // ===========================================================================
  // Bit v of the presence vector stands for q = v - Span, so the vector is
  // already in level order and needs no sort.
  level_t                 pattern_out[Patterns];
  logic   [   Values-1:0] present_d;
  logic   [   Values-1:0] present_q;
  logic   [UnitWidth-1:0] unit_q;

  always_comb begin
    for (int p = 0; p < Patterns; p++) begin
      pattern_out[p] = '0;
      for (int i = 0; i < TapCount; i++) begin
        if (p[i]) begin
          pattern_out[p] += level_t'(target_i.coef[i]);
        end else begin
          pattern_out[p] -= level_t'(target_i.coef[i]);
        end
      end
    end

    for (int v = 0; v < Values; v++) begin
      present_d[v] = 1'b0;
      for (int p = 0; p < Patterns; p++) begin
        present_d[v] |= pattern_out[p] == level_t'(v - Span);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      present_q <= '0;
      unit_q    <= '0;
    end else begin
      present_q <= present_d;
      unit_q    <= target_i.unit;
    end
  end

  // ===========================================================================
  // Table stage 2: rank of each present level
  // ===========================================================================
  logic [RankWidth-1:0] rank_d         [Values];
  logic [RankWidth-1:0] rank_q         [Values];
  logic [RankWidth-1:0] level_count_q;
  logic [   Values-1:0] rank_present_q;
  logic [UnitWidth-1:0] rank_unit_q;

  always_comb begin
    for (int v = 0; v < Values; v++) begin
      rank_d[v] = RankWidth'($countones(present_q & ((Values'(1) << v) - 1'b1)));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rank_q         <= '{default: '0};
      level_count_q  <= '0;
      rank_present_q <= '0;
      rank_unit_q    <= '0;
    end else begin
      rank_q         <= rank_d;
      level_count_q  <= RankWidth'($countones(present_q));
      rank_present_q <= present_q;
      rank_unit_q    <= unit_q;
    end
  end

  // ===========================================================================
  // Table stage 3: sorted levels, scaled levels and thresholds
  // ===========================================================================
  level_t      [Levels-1:0] level_d;
  unit_level_t [Levels-1:0] unit_level_d;
  thresh_t     [Levels-1:1] threshold_d;
  level_t      [Levels-1:0] level_q;
  unit_level_t [Levels-1:0] unit_level_q;
  thresh_t     [Levels-1:1] threshold_q;

  always_comb begin
    for (int i = 0; i < Levels; i++) begin
      level_d[i] = '0;
      for (int v = 0; v < Values; v++) begin
        if (rank_present_q[v] && rank_q[v] == RankWidth'(i)) begin
          level_d[i] |= level_t'(v - Span);
        end
      end
      unit_level_d[i] = unit_level_t'($signed({1'b0, rank_unit_q})) * unit_level_t'(level_d[i]);
    end

    // Unused entries get a threshold no sample reaches, which keeps the
    // comparisons a thermometer code.
    for (int i = 1; i < Levels; i++) begin
      if (RankWidth'(i) < level_count_q) begin
        threshold_d[i] = thresh_t'($signed({1'b0, rank_unit_q})) *
            (thresh_t'(level_d[i-1]) + thresh_t'(level_d[i]));
      end else begin
        threshold_d[i] = ThreshNever;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      level_q      <= '0;
      unit_level_q <= '0;
      threshold_q  <= '{default: ThreshNever};
    end else begin
      level_q      <= level_d;
      unit_level_q <= unit_level_d;
      threshold_q  <= threshold_d;
    end
  end

  // ===========================================================================
  // Decisions
  // ===========================================================================
  // A sample exactly on a threshold takes the upper level, as the comparison
  // is at or above.
  logic [Levels:0] above[Lanes];

  always_comb begin
    for (int j = 0; j < Lanes; j++) begin
      above[j][0]      = 1'b1;
      above[j][Levels] = 1'b0;
      for (int i = 1; i < Levels; i++) begin
        above[j][i] = (thresh_t'(sample_i[j]) <<< 1) >= threshold_q[i];
      end

      level_o[j]      = '0;
      unit_level_o[j] = '0;
      for (int i = 0; i < Levels; i++) begin
        if (above[j][i] && !above[j][i+1]) begin
          level_o[j] |= level_q[i];
          unit_level_o[j] |= unit_level_q[i];
        end
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
  logic table_sorted;

  always_comb begin
    table_sorted = 1'b1;
    for (int i = 1; i < Levels; i++) begin
      if (threshold_q[i] != ThreshNever) begin
        table_sorted &= level_q[i] > level_q[i-1];
        if (i > 1) begin
          table_sorted &= threshold_q[i] >= threshold_q[i-1];
        end
      end
    end
  end

  `NRC_ASSERT_INIT(SixteenPatterns_A, Patterns == (1 << TapCount))
  `NRC_ASSERT(TableSorted_A, table_sorted)
  `NRC_ASSERT(AtMostSixteenLevels_A, level_count_q <= RankWidth'(Levels))

endmodule
