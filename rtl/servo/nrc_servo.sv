// =============================================================================
// nrc_servo.sv : servo estimator, wedge windows and lane sets
// =============================================================================

`include "nrc_assert.svh"

module nrc_servo
  import nrc_pkg::*;
  import nrc_servo_pkg::*;
(
    input  logic          clk_i,
    input  logic          rst_ni,
    // captured word sideband, and the DC-free copy of that word one cycle later
    /* verilator lint_off UNUSEDSIGNAL */
    input  sideband_t     sb_i,
    input  xd_word_t      xd_i,
    input  cfg_t          cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    // status pulses
    output logic          servo_rise_o,
    output logic          sv_result_o,
    output logic          sv_drop_o,
    // servo stream
    output logic          tvalid_o,
    input  logic          tready_i,
    output servo_result_t tdata_o
);

  // ===========================================================================
  // Wedge start, word offset and wedge number
  // ===========================================================================
  logic                         gate_q;
  logic                         rise;
  logic                         rise_q;
  wedge_t                       wedge_q;
  logic   [WordOffsetWidth-1:0] offset_q;

  assign rise = sb_i.servo_gate && !gate_q;
  assign servo_rise_o = rise;

  // The offset stops at its top value, which lies past every window, so a
  // long wedge never wraps back onto a window.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gate_q   <= 1'b0;
      rise_q   <= 1'b0;
      wedge_q  <= '1;
      offset_q <= '1;
    end else begin
      gate_q <= sb_i.servo_gate;
      rise_q <= rise;
      if (rise) begin
        wedge_q  <= wedge_q + 1'b1;
        offset_q <= '0;
      end else if (offset_q != '1) begin
        offset_q <= offset_q + 1'b1;
      end
    end
  end

  // ===========================================================================
  // Window plan
  // ===========================================================================
  servo_window_t [Windows-1:0] window_cfg;
  window_plan_t  [Windows-1:0] plan_d;
  window_plan_t  [Windows-1:0] plan_q;
  logic          [Windows-1:0] window_on;

  assign window_cfg = {cfg_i.sv_burst, cfg_i.sv_mark};

  function automatic logic [ServoBurstLenWidth-1:0] window_length(
      logic [ServoBurstLenWidth-1:0] length, logic mark);
    if (mark && (length > ServoBurstLenWidth'(MarkMaxLength))) begin
      return ServoBurstLenWidth'(MarkMaxLength);
    end
    return length;
  endfunction

  // earlier START first, equal STARTs by index
  function automatic logic earlier(logic [ServoOffsetWidth-1:0] first,
                                   logic [ServoOffsetWidth-1:0] second, logic tie);
    return (first < second) || ((first == second) && tie);
  endfunction

  for (genvar j = 0; j < Windows; j++) begin : gen_window_on
    assign window_on[j] = cfg_i.sv_en && (window_cfg[j].length != '0);
  end

  always_comb begin
    for (int j = 0; j < Windows; j++) begin
      logic [ServoBurstLenWidth-1:0] length;
      logic [   LastSampleWidth-1:0] last;
      logic [       LaneIdWidth-1:0] start_lane;
      logic [       LaneIdWidth-1:0] last_lane;
      logic                          parity;

      length     = window_length(window_cfg[j].length, j < ServoMarks);
      last       = LastSampleWidth'(window_cfg[j].start) + LastSampleWidth'(length) - 1'b1;
      start_lane = window_cfg[j].start[LaneIdWidth-1:0];
      last_lane  = last[LaneIdWidth-1:0];

      // Windows alternate between the two lane sets in START order, so two
      // windows that share a word always use different accumulators.
      parity     = 1'b0;
      for (int i = 0; i < Windows; i++) begin
        if ((i != j) && window_on[i] && earlier(
                window_cfg[i].start, window_cfg[j].start, i < j
            )) begin
          parity = !parity;
        end
      end

      plan_d[j].on         = window_on[j];
      plan_d[j].lane_set   = parity;
      plan_d[j].start_word = window_cfg[j].start[ServoOffsetWidth-1:LaneIdWidth];
      plan_d[j].last_word  = last[LastSampleWidth-1:LaneIdWidth];
      plan_d[j].first_base = -BaseWidth'(start_lane);
      for (int k = 0; k < Lanes; k++) begin
        plan_d[j].start_lanes[k] = LaneIdWidth'(k) >= start_lane;
        plan_d[j].last_lanes[k]  = LaneIdWidth'(k) <= last_lane;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      plan_q <= '0;
    end else if (rise) begin
      plan_q <= plan_d;
    end
  end

  // ===========================================================================
  // Windows of the word in the DC-free copy
  // ===========================================================================
  logic                     gate;
  logic       [Windows-1:0] starts;
  logic       [Windows-1:0] covered;
  logic       [Windows-1:0] ends;
  logic       [Windows-1:0] open_q;
  lane_mask_t [Windows-1:0] lanes;

  assign gate = xd_i.sb.servo_gate;

  always_comb begin
    for (int j = 0; j < Windows; j++) begin
      starts[j] = gate && plan_q[j].on && (offset_q == WordOffsetWidth'(plan_q[j].start_word));
      covered[j] = starts[j] || (gate && open_q[j]);
      ends[j] = covered[j] && (offset_q == plan_q[j].last_word);
      lanes[j] = '0;
      if (covered[j]) begin
        lanes[j] = (starts[j] ? plan_q[j].start_lanes : '1) & (ends[j] ? plan_q[j].last_lanes : '1);
      end
    end
  end

  // A low gate closes every window, so a window that runs past its wedge
  // ends without a result.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= '0;
    end else begin
      open_q <= covered & ~ends;
    end
  end

  // ===========================================================================
  // Lane sets
  // ===========================================================================
  logic        [ServoPeriodWidth-1:0] period;
  lane_set_t   [        LaneSets-1:0] sets_d;
  window_end_t                        last_d;
  word_ctl_t                          ctl_d;
  word_ctl_t                          ctl_q;

  function automatic logic [ServoPeriodWidth-1:0] clamp_period(logic [ServoPeriodWidth-1:0] value);
    if (value < ServoPeriodWidth'(PeriodMin)) begin
      return ServoPeriodWidth'(PeriodMin);
    end else if (value > ServoPeriodWidth'(PeriodMax)) begin
      return ServoPeriodWidth'(PeriodMax);
    end
    return value;
  endfunction

  assign period = clamp_period(cfg_i.sv_bank.period);

  always_comb begin
    for (int s = 0; s < LaneSets; s++) begin
      logic           start;
      logic           burst;
      template_base_t first_base;

      start           = 1'b0;
      burst           = 1'b0;
      first_base      = '0;
      sets_d[s].lanes = '0;
      for (int j = 0; j < Windows; j++) begin
        if (plan_q[j].lane_set == s[0]) begin
          sets_d[s].lanes |= lanes[j];
          if (starts[j]) begin
            start = 1'b1;
            burst |= (j >= ServoMarks);
            first_base |= plan_q[j].first_base;
          end
        end
      end

      // Marks index their weights modulo 16, bursts their templates modulo P
      sets_d[s].start = start;
      if (start) begin
        sets_d[s].burst  = burst;
        sets_d[s].base   = first_base;
        sets_d[s].period = burst ? period : ServoPeriodWidth'(MarkMaxLength);
      end else begin
        sets_d[s].burst  = ctl_q.sets[s].burst;
        sets_d[s].base   = wrap(ctl_q.sets[s].base + BaseWidth'(Lanes), ctl_q.sets[s].period);
        sets_d[s].period = ctl_q.sets[s].period;
      end
    end
  end

  // ===========================================================================
  // Window end
  // ===========================================================================
  always_comb begin
    last_d = '0;
    for (int j = Windows - 1; j >= 0; j--) begin
      if (ends[j]) begin
        last_d.lane_set = plan_q[j].lane_set;
        last_d.kind     = (j >= ServoMarks) ? ServoBurst : ServoPhase;
        last_d.window   = 2'(j);
      end
    end
    last_d.valid = cfg_i.sv_en && (ends != '0);
    last_d.wedge = wedge_q;
  end

  assign ctl_d.sets = sets_d;
  assign ctl_d.last = last_d;

  xd_sample_t [Lanes-1:0] samples_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctl_q     <= '0;
      samples_q <= '0;
    end else begin
      ctl_q     <= ctl_d;
      samples_q <= xd_i.sample;
    end
  end

  // ===========================================================================
  // MAC and result path
  // ===========================================================================
  logic                       end_valid;
  end_tag_t                   end_tag;
  logic signed [AccWidth-1:0] sum_a;
  logic signed [AccWidth-1:0] sum_b;

  nrc_servo_mac u_mac (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .samples_i  (samples_q),
      .ctl_i      (ctl_q),
      .bank_i     (cfg_i.sv_bank),
      .end_valid_o(end_valid),
      .end_tag_o  (end_tag),
      .sum_a_o    (sum_a),
      .sum_b_o    (sum_b)
  );

  nrc_servo_out u_out (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .end_valid_i(end_valid),
      .end_tag_i  (end_tag),
      .sum_a_i    (sum_a),
      .sum_b_i    (sum_b),
      .result_o   (sv_result_o),
      .drop_o     (sv_drop_o),
      .tvalid_o   (tvalid_o),
      .tready_i   (tready_i),
      .tdata_o    (tdata_o)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================
  logic [Windows-1:0] ended_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ended_q <= '0;
    end else if (rise_q) begin
      ended_q <= ends;
    end else begin
      ended_q <= ended_q | ends;
    end
  end

  `NRC_ASSERT(OneEndPerWindow_A, rise_q || ((ends & ended_q) == '0))
  `NRC_ASSERT(GateLowNoWindow_A, gate || (ctl_d.sets[0].lanes == '0 && ctl_d.sets[1].lanes == '0))
  `NRC_ASSERT(GateLowNoEnd_A, gate || !last_d.valid)
  `NRC_ASSERT(WedgeStartsAtOffsetZero_A, !rise_q || (offset_q == '0))

endmodule
