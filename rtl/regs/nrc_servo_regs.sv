// =============================================================================
// nrc_servo_regs.sv : servo windows, weight banks and drop count
// =============================================================================

`include "nrc_assert.svh"

module nrc_servo_regs
  import nrc_pkg::*;
(
    input  logic                            clk_i,
    input  logic                            rst_ni,
    // register access by word address, decoded here
    input  logic          [            9:0] word_i,
    input  logic                            write_i,
    input  logic          [           31:0] wdata_i,
    output logic                            hit_o,
    output logic                            read_only_o,
    output logic                            locked_o,
    output logic          [           31:0] rdata_o,
    // servo unit
    input  logic                            servo_rise_i,
    input  logic                            drop_i,
    output logic                            en_o,
    output servo_window_t [ ServoMarks-1:0] mark_o,
    output servo_window_t [ServoBursts-1:0] burst_o,
    output servo_bank_t                     bank_o
);

  // ===========================================================================
  // Register map
  // ===========================================================================
  // verilog_format: off
  localparam logic [11:0] SvCtrlOffset     = 12'h0C0;
  localparam logic [11:0] SvDropsOffset    = 12'h0C4;
  localparam logic [11:0] SvMarkOffset     = 12'h0D0;
  localparam logic [11:0] SvBurstOffset    = 12'h0E0;
  localparam logic [11:0] SvPeriodOffset   = 12'h0F0;
  localparam logic [11:0] SvPhaseKOffset   = 12'h0F4;
  localparam logic [11:0] SvBurstKOffset   = 12'h0F8;
  localparam logic [11:0] SvWeightOffset   = 12'h300;
  localparam logic [11:0] SvTemplateOffset = 12'h340;

  // SV_CTRL bits
  localparam int unsigned EnBit            = 0;
  localparam int unsigned SwapBit          = 1;
  localparam int unsigned ActiveBit        = 2;
  localparam int unsigned DropBit          = 3;

  // window fields
  localparam int unsigned LengthLsb        = 16;
  // verilog_format: on

  localparam int unsigned Banks = 2;

  // ===========================================================================
  // Address decode
  // ===========================================================================
  logic [3:0] index;
  logic [1:0] window_index;
  logic       ctrl_hit;
  logic       drops_hit;
  logic       mark_hit;
  logic       burst_hit;
  logic       period_hit;
  logic       phase_k_hit;
  logic       burst_k_hit;
  logic       weight_hit;
  logic       template_hit;
  logic       bank_hit;

  assign index        = word_i[3:0];
  assign window_index = word_i[1:0];

  assign ctrl_hit     = word_i == SvCtrlOffset[11:2];
  assign drops_hit    = word_i == SvDropsOffset[11:2];
  assign mark_hit     = word_i[9:2] == SvMarkOffset[11:4];
  assign burst_hit    = word_i[9:2] == SvBurstOffset[11:4];
  assign period_hit   = word_i == SvPeriodOffset[11:2];
  assign phase_k_hit  = word_i == SvPhaseKOffset[11:2];
  assign burst_k_hit  = word_i == SvBurstKOffset[11:2];
  assign weight_hit   = word_i[9:4] == SvWeightOffset[11:6];
  assign template_hit = word_i[9:4] == SvTemplateOffset[11:6];

  assign bank_hit     = period_hit || phase_k_hit || burst_k_hit || weight_hit || template_hit;
  assign hit_o        = ctrl_hit || drops_hit || mark_hit || burst_hit || bank_hit;
  assign read_only_o  = drops_hit;

  // ===========================================================================
  // State
  // ===========================================================================
  logic                            en_q;
  logic                            pending_q;
  logic                            active_q;
  logic                            drop_q;
  logic          [           31:0] drops_q;
  servo_window_t [ ServoMarks-1:0] mark_q;
  servo_window_t [ServoBursts-1:0] burst_q;
  servo_bank_t   [      Banks-1:0] bank_q;
  servo_bank_t                     shadow;

  logic                            swap_request;
  logic                            drop_clear;
  logic                            swap;

  assign shadow   = bank_q[!active_q];
  assign locked_o = bank_hit && pending_q;

  // ===========================================================================
  // Read
  // ===========================================================================
  always_comb begin
    rdata_o = '0;
    if (ctrl_hit) begin
      rdata_o[EnBit]     = en_q;
      rdata_o[SwapBit]   = pending_q;
      rdata_o[ActiveBit] = active_q;
      rdata_o[DropBit]   = drop_q;
    end else if (drops_hit) begin
      rdata_o = drops_q;
    end else if (mark_hit) begin
      rdata_o[ServoOffsetWidth-1:0] = mark_q[window_index].start;
      rdata_o[LengthLsb+:ServoMarkLenWidth] = mark_q[window_index].length[ServoMarkLenWidth-1:0];
    end else if (burst_hit) begin
      rdata_o[ServoOffsetWidth-1:0] = burst_q[window_index].start;
      rdata_o[LengthLsb+:ServoBurstLenWidth] = burst_q[window_index].length;
    end else if (period_hit) begin
      rdata_o[ServoPeriodWidth-1:0] = shadow.period;
    end else if (phase_k_hit) begin
      rdata_o[ServoScaleWidth-1:0] = shadow.phase_k;
    end else if (burst_k_hit) begin
      rdata_o[ServoScaleWidth-1:0] = shadow.burst_k;
    end else if (weight_hit) begin
      rdata_o[ServoWeightWidth-1:0] = shadow.weight[index];
    end else if (template_hit) begin
      rdata_o[7:0]   = shadow.tmpl_i[index];
      rdata_o[23:16] = shadow.tmpl_q[index];
    end
  end

  // ===========================================================================
  // Control, windows and drop count
  // ===========================================================================
  // A drop in the same cycle as a write clearing DROP leaves it set.
  assign swap_request = write_i && ctrl_hit && wdata_i[SwapBit];
  assign drop_clear   = write_i && ctrl_hit && wdata_i[DropBit];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      en_q    <= 1'b0;
      drop_q  <= 1'b0;
      drops_q <= '0;
      mark_q  <= '0;
      burst_q <= '0;
    end else begin
      if (write_i && ctrl_hit) begin
        en_q <= wdata_i[EnBit];
      end

      if (drop_i) begin
        drop_q  <= 1'b1;
        drops_q <= drops_q + 32'd1;
      end else if (drop_clear) begin
        drop_q <= 1'b0;
      end

      if (write_i && mark_hit) begin
        mark_q[window_index].start  <= wdata_i[ServoOffsetWidth-1:0];
        mark_q[window_index].length <= ServoBurstLenWidth'(wdata_i[LengthLsb+:ServoMarkLenWidth]);
      end

      if (write_i && burst_hit) begin
        burst_q[window_index].start  <= wdata_i[ServoOffsetWidth-1:0];
        burst_q[window_index].length <= wdata_i[LengthLsb+:ServoBurstLenWidth];
      end
    end
  end

  // ===========================================================================
  // Weight banks
  // ===========================================================================
  // The banks swap by flipping the active index, so a swap moves no data. A
  // request written in the cycle of the servo rise takes effect at once.
  assign swap = servo_rise_i && (pending_q || swap_request);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= 1'b0;
      active_q  <= 1'b0;
    end else begin
      if (swap) begin
        pending_q <= 1'b0;
        active_q  <= !active_q;
      end else if (swap_request) begin
        pending_q <= 1'b1;
      end
    end
  end

  // The register file refuses a bank write while a swap is pending, so
  // write_i never reaches the shadow bank then.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bank_q <= '0;
    end else if (write_i && bank_hit) begin
      if (period_hit) begin
        bank_q[!active_q].period <= wdata_i[ServoPeriodWidth-1:0];
      end
      if (phase_k_hit) begin
        bank_q[!active_q].phase_k <= wdata_i[ServoScaleWidth-1:0];
      end
      if (burst_k_hit) begin
        bank_q[!active_q].burst_k <= wdata_i[ServoScaleWidth-1:0];
      end
      if (weight_hit) begin
        bank_q[!active_q].weight[index] <= wdata_i[ServoWeightWidth-1:0];
      end
      if (template_hit) begin
        bank_q[!active_q].tmpl_i[index] <= wdata_i[7:0];
        bank_q[!active_q].tmpl_q[index] <= wdata_i[23:16];
      end
    end
  end

  assign en_o    = en_q;
  assign mark_o  = mark_q;
  assign burst_o = burst_q;
  assign bank_o  = bank_q[active_q];

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `NRC_ASSERT(OneRegisterHit_A, $onehot0({ctrl_hit, drops_hit, mark_hit, burst_hit, period_hit,
                                          phase_k_hit, burst_k_hit, weight_hit, template_hit}))
  `NRC_ASSERT(NoBankWriteWhilePending_A, write_i && bank_hit |-> !pending_q)
  `NRC_ASSERT(NoWriteToDrops_A, !(write_i && drops_hit))
  `NRC_ASSERT(ActiveFlipsOnlyAtRise_A, $changed(active_q) |-> $past(servo_rise_i))
  `NRC_ASSERT(ActiveBankHeldBetweenRises_A, !swap |=> $stable(bank_o))
  `NRC_ASSERT(SwapTakesRequest_A, swap |-> pending_q || swap_request)
  `NRC_ASSERT(SwapClearsPending_A, swap |=> !pending_q && (active_q != $past(active_q)))
  `NRC_ASSERT(RequestHeldUntilRise_A, pending_q && !servo_rise_i |=> pending_q)
  `NRC_ASSERT(DropSetWins_A, drop_i |=> drop_q)
  `NRC_ASSERT(DropClearedByWrite_A, $fell(drop_q) |-> $past(drop_clear))
  `NRC_ASSERT(DropCountStep_A, drops_q == $past(drops_q + 32'(drop_i)))
  `NRC_ASSERT(PendingFromRequest_A, $rose(pending_q) |-> $past(swap_request))
  `NRC_ASSERT(LockedOnlyBank_A, locked_o |-> bank_hit)

endmodule
