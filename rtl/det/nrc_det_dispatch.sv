// =============================================================================
// nrc_det_dispatch.sv : dense words into engine windows
// =============================================================================

`include "nrc_assert.svh"

module nrc_det_dispatch
  import nrc_pkg::*;
  import nrc_det_pkg::*;
(
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
    input  logic                                     in_valid_i,
    input  dense_word_t                              in_i,
    output logic        [Engines-1:0]                wr_en_o,
    output logic        [Engines-1:0][SlotWidth-1:0] wr_slot_o,
    output dense_word_t                              wr_word_o,
    output logic        [Engines-1:0]                start_o,
    output logic                                     zero_head_o
);

  // ===========================================================================
  // Word position
  // ===========================================================================
  // Dense word d is word (d + 2) mod 4 of the window of block (d + 2) div 4,
  // and words 0 and 1 of a window are also words 4 and 5 of the one before.
  localparam logic [1:0] FirstPhase = 2'd2;
  localparam logic [1:0] LastPhase = 2'd3;
  localparam logic [1:0] EndPhase = 2'd1;

  logic [            1:0] phase_q;
  logic [EngineWidth-1:0] engine_q;
  logic [EngineWidth-1:0] engine_prev;
  logic [EngineWidth-1:0] engine_next;
  logic                   shared;

  assign engine_prev = (engine_q == '0) ? EngineWidth'(Engines - 1) : engine_q - 1'b1;
  assign engine_next = (engine_q == EngineWidth'(Engines - 1)) ? '0 : engine_q + 1'b1;
  assign shared      = (phase_q < 2'(HeadWords));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q  <= FirstPhase;
      engine_q <= '0;
    end else if (in_valid_i) begin
      phase_q <= phase_q + 1'b1;
      if (phase_q == LastPhase) begin
        engine_q <= engine_next;
      end
    end
  end

  // ===========================================================================
  // Window writes
  // ===========================================================================
  always_comb begin
    wr_en_o   = '0;
    wr_slot_o = '0;
    if (in_valid_i) begin
      wr_en_o[engine_q]   = 1'b1;
      wr_slot_o[engine_q] = SlotWidth'(phase_q);
      if (shared) begin
        wr_en_o[engine_prev]   = 1'b1;
        wr_slot_o[engine_prev] = SlotWidth'(phase_q) + SlotWidth'(BlockWords);
      end
    end
  end

  assign wr_word_o = in_i;

  // ===========================================================================
  // Engine start
  // ===========================================================================
  // The window of the previous block is complete with its sixth word, and its
  // engine starts in the next cycle. Block 0 has no words before bit 0, so its
  // start carries zero_head_o.
  logic [Engines-1:0] start_q;
  logic               zero_head_q;
  logic               first_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_q     <= '0;
      zero_head_q <= 1'b0;
      first_q     <= 1'b1;
    end else begin
      start_q     <= '0;
      zero_head_q <= 1'b0;
      if (in_valid_i && phase_q == EndPhase) begin
        start_q[engine_prev] <= 1'b1;
        zero_head_q          <= first_q;
        first_q              <= 1'b0;
      end
    end
  end

  assign start_o     = start_q;
  assign zero_head_o = zero_head_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `NRC_ASSERT(EngineInRange_A, engine_q < EngineWidth'(Engines))
  `NRC_ASSERT(OneStart_A, $onehot0(start_q))
  `NRC_ASSERT(HeadWithStart_A, !zero_head_q || (start_q != '0))

endmodule
