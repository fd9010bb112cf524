// =============================================================================
// nrc_det_merge.sv : pending windows, end-state decision and emission
// =============================================================================

`include "nrc_assert.svh"

module nrc_det_merge
  import nrc_pkg::*;
  import nrc_det_pkg::*;
(
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  logic                             fin_valid_i,
    input  logic           [EngineWidth-1:0] fin_engine_i,
    input  engine_result_t                   fin_i,
    output logic                             emit_valid_o,
    output logic           [      Lanes-1:0] emit_bits_o,
    output eq_sample_t     [      Lanes-1:0] emit_sample_o
);

  localparam int unsigned WordWidth = 2;
  localparam logic [WordWidth-1:0] LastWord = WordWidth'(BlockWords - 1);

  function automatic logic [EngineWidth-1:0] next_slot(logic [EngineWidth-1:0] slot);
    return (slot == EngineWidth'(Engines - 1)) ? '0 : slot + 1'b1;
  endfunction

  function automatic logic [EngineWidth-1:0] prev_slot(logic [EngineWidth-1:0] slot);
    return (slot == '0) ? EngineWidth'(Engines - 1) : slot - 1'b1;
  endfunction

  // ===========================================================================
  // Pending slots
  // ===========================================================================
  // An engine's registers are overwritten by its next window long before its
  // block can be decided, so every finished window is parked in the slot of
  // its engine until the block has been emitted.
  engine_result_t                   slot_q       [Engines];
  logic           [    Engines-1:0] full_q;
  logic           [    Engines-1:0] full_d;
  logic                             have_block_q;
  logic           [EngineWidth-1:0] fin_ptr_q;

  always_ff @(posedge clk_i) begin
    if (fin_valid_i) begin
      slot_q[fin_engine_i] <= fin_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      full_q       <= '0;
      have_block_q <= 1'b0;
      fin_ptr_q    <= '0;
    end else begin
      full_q <= full_d;
      if (fin_valid_i) begin
        have_block_q <= 1'b1;
        fin_ptr_q    <= next_slot(fin_ptr_q);
      end
    end
  end

  // ===========================================================================
  // Decision stage 1: metric order
  // ===========================================================================
  // Block k is decided when window k + 1 arrives. Its best states name the
  // end-state candidates, and the metrics of window k are ranked pairwise.
  logic                                  decide;
  logic    [EngineWidth-1:0]             block_slot;
  metric_t                               next_metric [States];
  metric_t                               block_metric[States];
  logic    [     States-1:0]             best;
  state_t  [     States-1:0]             end_state;
  state_t  [     States-1:0]             link;
  logic    [     States-1:0][States-1:0] order;

  assign decide     = fin_valid_i && have_block_q;
  assign block_slot = prev_slot(fin_engine_i);

  always_comb begin
    for (int s = 0; s < States; s++) begin
      next_metric[s]  = fin_i.metric[s];
      block_metric[s] = slot_q[block_slot].metric[s];
      end_state[s]    = fin_i.survivor[s][SurvivorBits-1-:StateWidth];
      link[s]         = slot_q[block_slot].survivor[s][SurvivorBits-1-:StateWidth];
    end
  end

  always_comb begin
    for (int s = 0; s < States; s++) begin
      best[s] = 1'b1;
      for (int t = 0; t < States; t++) begin
        if (next_metric[s] > next_metric[t]) begin
          best[s] = 1'b0;
        end
        order[s][t] = (block_metric[s] <= block_metric[t]);
      end
    end
  end

  logic                                 d1_valid_q;
  logic   [EngineWidth-1:0]             d1_slot_q;
  logic   [     States-1:0]             d1_best_q;
  state_t [     States-1:0]             d1_end_q;
  state_t [     States-1:0]             d1_link_q;
  logic   [     States-1:0][States-1:0] d1_order_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      d1_valid_q <= 1'b0;
    end else begin
      d1_valid_q <= decide;
    end
  end

  always_ff @(posedge clk_i) begin
    if (decide) begin
      d1_slot_q  <= block_slot;
      d1_best_q  <= best;
      d1_end_q   <= end_state;
      d1_link_q  <= link;
      d1_order_q <= order;
    end
  end

  // ===========================================================================
  // Decision stage 2: end state
  // ===========================================================================
  // Candidates with the lowest metric of window k, then the one that
  // continues the previous end state, then the lowest index.
  logic   [States-1:0] candidate;
  logic   [States-1:0] lowest;
  logic   [States-1:0] linked;
  logic   [States-1:0] chosen_set;
  state_t              chosen;
  state_t              prev_end_q;

  always_comb begin
    candidate = '0;
    for (int s = 0; s < States; s++) begin
      if (d1_best_q[s]) begin
        candidate[d1_end_q[s]] = 1'b1;
      end
    end
  end

  always_comb begin
    for (int e = 0; e < States; e++) begin
      lowest[e] = candidate[e] && ((~candidate | d1_order_q[e]) == '1);
      linked[e] = lowest[e] && (d1_link_q[e] == prev_end_q);
    end
    chosen_set = (linked != '0) ? linked : lowest;
    chosen     = '0;
    for (int e = States - 1; e >= 0; e--) begin
      if (chosen_set[e]) begin
        chosen = state_t'(e);
      end
    end
  end

  // ===========================================================================
  // Emission
  // ===========================================================================
  // Word 0 leaves in the decision cycle and words 1 to 3 follow back to back.
  logic                        emit_active_q;
  logic      [  WordWidth-1:0] emit_count_q;
  logic      [EngineWidth-1:0] emit_slot_q;
  state_t                      emit_end_q;
  logic      [EngineWidth-1:0] emit_ptr_q;
  logic      [EngineWidth-1:0] emit_slot;
  state_t                      emit_end;
  logic      [  WordWidth-1:0] emit_word;
  logic                        emit_last;
  survivor_t                   emit_path;

  assign emit_valid_o = d1_valid_q || emit_active_q;
  assign emit_slot    = d1_valid_q ? d1_slot_q : emit_slot_q;
  assign emit_end     = d1_valid_q ? chosen : emit_end_q;
  assign emit_word    = d1_valid_q ? '0 : emit_count_q;
  assign emit_last    = emit_valid_o && (emit_word == LastWord);
  assign emit_path    = slot_q[emit_slot].survivor[emit_end];

  // survivor bit 31 is window bit 16, the first bit of the block
  always_comb begin
    for (int l = 0; l < Lanes; l++) begin
      emit_bits_o[l]   = emit_path[BlockBits-1-Lanes*int'(emit_word)-l];
      emit_sample_o[l] = slot_q[emit_slot].sample[Lanes*int'(emit_word)+l];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      emit_active_q <= 1'b0;
      emit_count_q  <= '0;
      emit_slot_q   <= '0;
      emit_end_q    <= '0;
      emit_ptr_q    <= '0;
      prev_end_q    <= '0;
    end else begin
      if (d1_valid_q) begin
        emit_active_q <= 1'b1;
        emit_count_q  <= WordWidth'(1);
        emit_slot_q   <= d1_slot_q;
        emit_end_q    <= chosen;
        prev_end_q    <= chosen;
      end else if (emit_active_q) begin
        emit_count_q <= emit_count_q + 1'b1;
        if (emit_count_q == LastWord) begin
          emit_active_q <= 1'b0;
        end
      end
      if (emit_last) begin
        emit_ptr_q <= next_slot(emit_ptr_q);
      end
    end
  end

  // ===========================================================================
  // Slot occupancy
  // ===========================================================================
  always_comb begin
    full_d = full_q;
    if (emit_last) begin
      full_d[emit_slot] = 1'b0;
    end
    if (fin_valid_i) begin
      full_d[fin_engine_i] = 1'b1;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `NRC_ASSERT(FinishInOrder_A, !fin_valid_i || (fin_engine_i == fin_ptr_q))
  `NRC_ASSERT(OneSlotPerEngine_A, !fin_valid_i || !full_q[fin_engine_i])
  `NRC_ASSERT(DecideFromFullSlot_A, !decide || full_q[block_slot])
  `NRC_ASSERT(EmitInOrder_A, !emit_valid_o || (emit_slot == emit_ptr_q))
  `NRC_ASSERT(EmitFromFullSlot_A, !emit_valid_o || full_q[emit_slot])
  `NRC_ASSERT(NoDecisionWhileEmitting_A, !(d1_valid_q && emit_active_q))
  `NRC_ASSERT(EndStateFound_A, !d1_valid_q || (lowest != '0))

endmodule
