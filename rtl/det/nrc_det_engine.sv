// =============================================================================
// nrc_det_engine.sv : radix-4 Viterbi engine over one window
// =============================================================================

`include "nrc_assert.svh"

module nrc_det_engine
  import nrc_pkg::*;
  import nrc_det_pkg::*;
(
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  target_coef_t   [          3:0] coef_i,
    input  weight_t        [ Patterns-1:0] weight_i,
    input  logic                           wr_en_i,
    input  logic           [SlotWidth-1:0] wr_slot_i,
    input  dense_word_t                    wr_word_i,
    input  logic                           start_i,
    input  logic                           zero_head_i,
    output logic                           done_o,
    output engine_result_t                 result_o
);

  localparam logic [StepCountWidth-1:0] LastStep = StepCountWidth'(Steps - 1);
  localparam int unsigned Levels = 16;

  typedef logic signed [ProductWidth-1:0] product_t;
  typedef logic signed [PairWidth-1:0] pair_t;
  typedef logic signed [CorrWidth-1:0] corr_t;
  typedef logic signed [BranchWidth-1:0] branch_t;

  // coefficient products of one sample, summed in pairs
  typedef struct packed {
    pair_t sum_low;    // f0 z + f1 z
    pair_t diff_low;   // f0 z - f1 z
    pair_t sum_high;   // f2 z + f3 z
    pair_t diff_high;  // f2 z - f3 z
  } pair_set_t;

  // ===========================================================================
  // Window buffer
  // ===========================================================================
  // The dispatch refills a slot for the next window only after its last read
  // in this one, at any input rate, so one buffer per engine is enough.
  dense_word_t [WindowWords-1:0] window_q;

  always_ff @(posedge clk_i) begin
    if (wr_en_i) begin
      window_q[wr_slot_i] <= wr_word_i;
    end
  end

  // ===========================================================================
  // Step control
  // ===========================================================================
  logic                      active_q;
  logic [StepCountWidth-1:0] step_q;
  logic                      zero_head_q;
  logic                      reading;
  logic [StepCountWidth-1:0] read_step;
  logic                      read_head;

  assign reading   = start_i || active_q;
  assign read_step = start_i ? '0 : step_q;
  assign read_head = start_i ? zero_head_i : zero_head_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q    <= 1'b0;
      step_q      <= '0;
      zero_head_q <= 1'b0;
    end else if (reading) begin
      active_q    <= (read_step != LastStep);
      step_q      <= (read_step == LastStep) ? '0 : read_step + 1'b1;
      zero_head_q <= read_head;
    end
  end

  // ===========================================================================
  // Stage 1: sample pair and coefficient products
  // ===========================================================================
  logic       [SlotWidth-1:0] read_slot;
  logic       [          1:0] read_pair;
  eq_sample_t [          1:0] read_sample;
  pair_set_t  [          1:0] read_sums;

  assign read_slot = SlotWidth'(read_step >> 2);
  assign read_pair = read_step[1:0];

  // Block 0 has no samples before bit 0, and its first two slots hold stale
  // words, so they read as zero.
  always_comb begin
    for (int n = 0; n < 2; n++) begin
      read_sample[n] = window_q[read_slot].sample[{read_pair, 1'(n)}];
      if (read_head && (read_slot < SlotWidth'(HeadWords))) begin
        read_sample[n] = '0;
      end
    end
  end

  always_comb begin
    product_t [3:0] product;
    for (int n = 0; n < 2; n++) begin
      for (int i = 0; i < 4; i++) begin
        product[i] = ProductWidth'(coef_i[i]) * ProductWidth'(read_sample[n]);
      end
      read_sums[n].sum_low   = PairWidth'(product[0]) + PairWidth'(product[1]);
      read_sums[n].diff_low  = PairWidth'(product[0]) - PairWidth'(product[1]);
      read_sums[n].sum_high  = PairWidth'(product[2]) + PairWidth'(product[3]);
      read_sums[n].diff_high = PairWidth'(product[2]) - PairWidth'(product[3]);
    end
  end

  logic             s1_valid_q;
  logic             s1_first_q;
  logic             s1_last_q;
  eq_sample_t [1:0] s1_sample_q;
  pair_set_t  [1:0] s1_sums_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      s1_first_q <= 1'b0;
      s1_last_q  <= 1'b0;
    end else begin
      s1_valid_q <= reading;
      s1_first_q <= reading && (read_step == '0);
      s1_last_q  <= reading && (read_step == LastStep);
    end
  end

  always_ff @(posedge clk_i) begin
    s1_sample_q <= read_sample;
    s1_sums_q   <= read_sums;
  end

  // ===========================================================================
  // Stage 2: branch metrics and two-bit sums
  // ===========================================================================
  // z * q of a pattern with the oldest bit clear. The complementary pattern
  // has the same U * q^2 and the opposite z * q.
  function automatic corr_t correlate(pair_set_t sums, logic [2:0] pattern);
    corr_t low;
    corr_t high;
    unique case (pattern[1:0])
      2'b11:   low = CorrWidth'(sums.sum_low);
      2'b01:   low = CorrWidth'(sums.diff_low);
      2'b10:   low = -CorrWidth'(sums.diff_low);
      default: low = -CorrWidth'(sums.sum_low);
    endcase
    high = pattern[2] ? CorrWidth'(sums.diff_high) : -CorrWidth'(sums.sum_high);
    return low + high;
  endfunction

  branch_t [1:0][Levels-1:0] branch;
  joint_t  [Branches-1:0]    joint;

  always_comb begin
    branch_t weight;
    branch_t twice;
    for (int n = 0; n < 2; n++) begin
      for (int p = 0; p < Patterns; p++) begin
        weight                = branch_t'(weight_i[p]);
        twice                 = branch_t'(correlate(s1_sums_q[n], 3'(p))) <<< 1;
        branch[n][p]          = weight - twice;
        branch[n][Levels-1-p] = weight + twice;
      end
    end
  end

  // transition x = 8m + s' leaves state 2m + s'[2] with bits s'[1:0]
  always_comb begin
    logic [4:0] x;
    for (int t = 0; t < Branches; t++) begin
      x        = 5'(t);
      joint[t] = JointWidth'(branch[0][x[4:1]]) + JointWidth'(branch[1][x[3:0]]);
    end
  end

  logic                      s2_valid_q;
  logic                      s2_first_q;
  logic                      s2_last_q;
  eq_sample_t [         1:0] s2_sample_q;
  joint_t     [Branches-1:0] s2_joint_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
      s2_first_q <= 1'b0;
      s2_last_q  <= 1'b0;
    end else begin
      s2_valid_q <= s1_valid_q;
      s2_first_q <= s1_first_q;
      s2_last_q  <= s1_last_q;
    end
  end

  always_ff @(posedge clk_i) begin
    s2_sample_q <= s1_sample_q;
    s2_joint_q  <= joint;
  end

  // ===========================================================================
  // Add-compare-select
  // ===========================================================================
  // Lowest index wins a tie
  function automatic logic [1:0] pick_lowest(metric_t c0, metric_t c1, metric_t c2, metric_t c3);
    logic le01;
    logic le02;
    logic le03;
    logic le12;
    logic le13;
    logic le23;
    le01 = (c0 <= c1);
    le02 = (c0 <= c2);
    le03 = (c0 <= c3);
    le12 = (c1 <= c2);
    le13 = (c1 <= c3);
    le23 = (c2 <= c3);
    if (le01 && le02 && le03) begin
      return 2'd0;
    end
    if (!le01 && le12 && le13) begin
      return 2'd1;
    end
    if (!le02 && !le12 && le23) begin
      return 2'd2;
    end
    return 2'd3;
  endfunction

  metric_t    [   States-1:0] metric_q;
  metric_t    [   States-1:0] metric_d;
  survivor_t  [   States-1:0] survivor_q;
  survivor_t  [   States-1:0] survivor_d;
  eq_sample_t [BlockBits-1:0] block_sample_q;
  logic                       done_q;

  always_comb begin
    metric_t [3:0] cand;
    metric_t       base;
    logic    [1:0] win;
    state_t        pred;
    for (int s = 0; s < States; s++) begin
      for (int m = 0; m < 4; m++) begin
        pred    = state_t'(2 * m + s / 4);
        base    = s2_first_q ? metric_t'(0) : metric_q[pred];
        cand[m] = base + MetricWidth'(s2_joint_q[8*m+s]);
      end
      win           = pick_lowest(cand[0], cand[1], cand[2], cand[3]);
      pred          = state_t'(2 * int'(win) + s / 4);
      metric_d[s]   = cand[win];
      survivor_d[s] = {survivor_q[pred][SurvivorBits-3:0], 2'(s)};
    end
  end

  always_ff @(posedge clk_i) begin
    if (s2_valid_q) begin
      metric_q       <= metric_d;
      survivor_q     <= survivor_d;
      block_sample_q <= {s2_sample_q[1], s2_sample_q[0], block_sample_q[BlockBits-1:2]};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q <= 1'b0;
    end else begin
      done_q <= s2_valid_q && s2_last_q;
    end
  end

  assign done_o            = done_q;
  assign result_o.metric   = metric_q;
  assign result_o.survivor = survivor_q;
  assign result_o.sample   = block_sample_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `NRC_ASSERT(StartWhenIdle_A, !(start_i && active_q))
  `NRC_ASSERT(SlotInRange_A, !wr_en_i || (wr_slot_i < SlotWidth'(WindowWords)))
  `NRC_ASSERT(RefillAfterRead_A,
              !(wr_en_i && reading && ({read_slot, read_pair} < {wr_slot_i, 2'b11})))
  `NRC_ASSERT(FirstOnlyValid_A, !(s2_first_q || s2_last_q) || s2_valid_q)

endmodule
