// =============================================================================
// nrc_servo_mac.sv : servo window multiply-accumulate, eight lanes
// =============================================================================

`include "nrc_assert.svh"

module nrc_servo_mac
  import nrc_pkg::*;
  import nrc_servo_pkg::*;
(
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  xd_sample_t  [   Lanes-1:0] samples_i,
    input  word_ctl_t                  ctl_i,
    input  servo_bank_t                bank_i,
    // sums of the window that ended, valid with end_valid_o
    output logic                       end_valid_o,
    output end_tag_t                   end_tag_o,
    output logic signed [AccWidth-1:0] sum_a_o,
    output logic signed [AccWidth-1:0] sum_b_o
);

  typedef logic signed [ServoWeightWidth-1:0] coef_a_t;
  typedef logic signed [ServoTemplateWidth-1:0] coef_b_t;
  typedef logic signed [ProductAWidth-1:0] product_a_t;
  typedef logic signed [ProductBWidth-1:0] product_b_t;
  typedef logic signed [WordSumAWidth-1:0] word_sum_a_t;
  typedef logic signed [WordSumBWidth-1:0] word_sum_b_t;
  typedef logic signed [AccWidth-1:0] acc_t;

  // word tag carried beside the data
  typedef struct packed {
    lane_mask_t [LaneSets-1:0] lanes;
    logic [LaneSets-1:0]       start;
    end_tag_t                  last;
  } word_tag_t;

  // ===========================================================================
  // Stage 1: template index and coefficients
  // ===========================================================================
  coef_a_t   [Lanes-1:0] coef_a_d;
  coef_b_t   [Lanes-1:0] coef_b_d;
  word_tag_t             tag_d;

  always_comb begin
    for (int k = 0; k < Lanes; k++) begin
      logic                                    pick;
      logic                                    burst;
      logic           [TemplateIndexWidth-1:0] index;
      template_base_t [          LaneSets-1:0] set_index;

      for (int s = 0; s < LaneSets; s++) begin
        set_index[s] = wrap(ctl_i.sets[s].base + BaseWidth'(k), ctl_i.sets[s].period);
      end
      pick = ctl_i.sets[1].lanes[k];
      burst = ctl_i.sets[pick].burst;
      index = TemplateIndexWidth'(set_index[pick]);

      coef_a_d[k] = '0;
      coef_b_d[k] = '0;
      if (ctl_i.sets[0].lanes[k] || ctl_i.sets[1].lanes[k]) begin
        if (burst) begin
          coef_a_d[k] = coef_a_t'(bank_i.tmpl_i[index]);
          coef_b_d[k] = bank_i.tmpl_q[index];
        end else begin
          coef_a_d[k] = bank_i.weight[index];
        end
      end
    end

    for (int s = 0; s < LaneSets; s++) begin
      tag_d.lanes[s] = ctl_i.sets[s].lanes;
      tag_d.start[s] = ctl_i.sets[s].start;
    end
    tag_d.last.info  = ctl_i.last;
    tag_d.last.scale = (ctl_i.last.kind == ServoBurst) ? bank_i.burst_k : bank_i.phase_k;
  end

  xd_sample_t [Lanes-1:0] samples_q;
  coef_a_t    [Lanes-1:0] coef_a_q;
  coef_b_t    [Lanes-1:0] coef_b_q;
  word_tag_t              coef_tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      samples_q  <= '0;
      coef_a_q   <= '0;
      coef_b_q   <= '0;
      coef_tag_q <= '0;
    end else begin
      samples_q  <= samples_i;
      coef_a_q   <= coef_a_d;
      coef_b_q   <= coef_b_d;
      coef_tag_q <= tag_d;
    end
  end

  // ===========================================================================
  // Stage 2: products, two a lane
  // ===========================================================================
  product_a_t [Lanes-1:0] product_a_q;
  product_b_t [Lanes-1:0] product_b_q;
  word_tag_t              product_tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      product_a_q   <= '0;
      product_b_q   <= '0;
      product_tag_q <= '0;
    end else begin
      for (int k = 0; k < Lanes; k++) begin
        product_a_q[k] <= ProductAWidth'(samples_q[k]) * ProductAWidth'(coef_a_q[k]);
        product_b_q[k] <= ProductBWidth'(samples_q[k]) * ProductBWidth'(coef_b_q[k]);
      end
      product_tag_q <= coef_tag_q;
    end
  end

  // ===========================================================================
  // Stage 3: word sums of each lane set
  // ===========================================================================
  word_sum_a_t [LaneSets-1:0] word_sum_a_d;
  word_sum_b_t [LaneSets-1:0] word_sum_b_d;
  word_sum_a_t [LaneSets-1:0] word_sum_a_q;
  word_sum_b_t [LaneSets-1:0] word_sum_b_q;
  logic        [LaneSets-1:0] sum_start_q;
  end_tag_t                   sum_last_q;

  // three adder levels of a balanced tree over the lanes of each set
  always_comb begin
    for (int s = 0; s < LaneSets; s++) begin
      word_sum_a_t [Lanes-1:0] tree_a;
      word_sum_b_t [Lanes-1:0] tree_b;

      for (int k = 0; k < Lanes; k++) begin
        tree_a[k] = product_tag_q.lanes[s][k] ? WordSumAWidth'(product_a_q[k]) : '0;
        tree_b[k] = product_tag_q.lanes[s][k] ? WordSumBWidth'(product_b_q[k]) : '0;
      end
      for (int width = Lanes / 2; width >= 1; width /= 2) begin
        for (int k = 0; k < width; k++) begin
          tree_a[k] = tree_a[2*k] + tree_a[2*k+1];
          tree_b[k] = tree_b[2*k] + tree_b[2*k+1];
        end
      end
      word_sum_a_d[s] = tree_a[0];
      word_sum_b_d[s] = tree_b[0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      word_sum_a_q <= '0;
      word_sum_b_q <= '0;
      sum_start_q  <= '0;
      sum_last_q   <= '0;
    end else begin
      word_sum_a_q <= word_sum_a_d;
      word_sum_b_q <= word_sum_b_d;
      sum_start_q  <= product_tag_q.start;
      sum_last_q   <= product_tag_q.last;
    end
  end

  // ===========================================================================
  // Stage 4: window accumulators
  // ===========================================================================
  acc_t     [LaneSets-1:0] acc_a_d;
  acc_t     [LaneSets-1:0] acc_b_d;
  acc_t     [LaneSets-1:0] acc_a_q;
  acc_t     [LaneSets-1:0] acc_b_q;
  acc_t                    final_a_q;
  acc_t                    final_b_q;
  end_tag_t                final_tag_q;

  always_comb begin
    for (int s = 0; s < LaneSets; s++) begin
      acc_a_d[s] = (sum_start_q[s] ? '0 : acc_a_q[s]) + AccWidth'(word_sum_a_q[s]);
      acc_b_d[s] = (sum_start_q[s] ? '0 : acc_b_q[s]) + AccWidth'(word_sum_b_q[s]);
    end
  end

  // The finished sums get registers of their own, so the CORDIC starts from
  // a flop rather than from a choice between the two accumulators.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_a_q     <= '0;
      acc_b_q     <= '0;
      final_a_q   <= '0;
      final_b_q   <= '0;
      final_tag_q <= '0;
    end else begin
      acc_a_q     <= acc_a_d;
      acc_b_q     <= acc_b_d;
      final_a_q   <= acc_a_d[sum_last_q.info.lane_set];
      final_b_q   <= acc_b_d[sum_last_q.info.lane_set];
      final_tag_q <= sum_last_q;
    end
  end

  assign end_valid_o = final_tag_q.info.valid;
  assign end_tag_o   = final_tag_q;
  assign sum_a_o     = final_a_q;
  assign sum_b_o     = final_b_q;

  logic unused_period;
  assign unused_period = ^bank_i.period;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `NRC_ASSERT(EndingSetHasLanes_A,
              !ctl_i.last.valid || (ctl_i.sets[ctl_i.last.lane_set].lanes != '0))

endmodule
