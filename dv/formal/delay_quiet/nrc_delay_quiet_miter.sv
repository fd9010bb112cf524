// =============================================================================
// nrc_delay_quiet_miter.sv : delay line against its line_quiet mutant
// =============================================================================

module nrc_delay_quiet_miter
  import nrc_pkg::*;
(
    input logic                         clk_i,
    input logic                         rst_ni,
    input adc_word_t                    word_i,
    input logic                         tag_i,
    input logic signed [   DcWidth-1:0] dc_i,
    input logic                         start_i,
    input logic        [DelayWidth-1:0] delay_i
);

  localparam int unsigned Entries = DelayMax;

  // ===========================================================================
  // Original and mutant
  // ===========================================================================
  adc_word_t                    gold_word;
  logic                         gold_tag;
  logic signed [   DcWidth-1:0] gold_dc;
  logic        [DelayWidth-1:0] gold_delay;
  adc_word_t                    mutant_word;
  logic                         mutant_tag;
  logic signed [   DcWidth-1:0] mutant_dc;
  logic        [DelayWidth-1:0] mutant_delay;

  nrc_delay_line u_gold (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .word_i (word_i),
      .tag_i  (tag_i),
      .dc_i   (dc_i),
      .start_i(start_i),
      .delay_i(delay_i),
      .word_o (gold_word),
      .tag_o  (gold_tag),
      .dc_o   (gold_dc),
      .delay_o(gold_delay)
  );

  nrc_delay_line_mutant u_mutant (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .word_i (word_i),
      .tag_i  (tag_i),
      .dc_i   (dc_i),
      .start_i(start_i),
      .delay_i(delay_i),
      .word_o (mutant_word),
      .tag_o  (mutant_tag),
      .dc_o   (mutant_dc),
      .delay_o(mutant_delay)
  );

  // ===========================================================================
  // Properties
  // ===========================================================================
  // line_quiet drives only ChangeOnlyWhenLineQuiet_A, so the two copies
  // differ only if the mutant's wider check can fail. A change needs 12
  // words with the read gate low, which are all the entries either check
  // can read.
  logic outputs_equal;
  logic mutant_check_holds;
  logic state_equal;
  logic run_gates_low;
  logic delays_in_range;

  assign outputs_equal = (gold_word == mutant_word) && (gold_tag == mutant_tag) &&
                         (gold_dc == mutant_dc) && (gold_delay == mutant_delay);
  assign mutant_check_holds = !u_mutant.change || u_mutant.line_quiet;

  // Inductive strengthening. The registers agree, every delay names an
  // entry, and the last low_run_q words held in the line had the read gate
  // low.
  assign delays_in_range = (32'(u_gold.zone_delay_q) <= Entries) &&
                           (32'(u_gold.delay_q) <= Entries) &&
                           (32'(u_gold.dc_delay_1_q) <= Entries) &&
                           (32'(u_gold.dc_delay_2_q) <= Entries);

  always_comb begin
    state_equal = (u_gold.low_run_q == u_mutant.low_run_q) &&
                  (u_gold.zone_delay_q == u_mutant.zone_delay_q) &&
                  (u_gold.delay_q == u_mutant.delay_q) &&
                  (u_gold.dc_delay_1_q == u_mutant.dc_delay_1_q) &&
                  (u_gold.dc_delay_2_q == u_mutant.dc_delay_2_q);
    run_gates_low = 32'(u_mutant.low_run_q) <= Entries;
    for (int k = 0; k < Entries; k++) begin
      state_equal &= (u_gold.entry_q[k] == u_mutant.entry_q[k]) &&
                     (u_gold.dc_q[k] == u_mutant.dc_q[k]);
      if (k < int'(u_mutant.low_run_q)) begin
        run_gates_low &= !u_mutant.entry_q[k].word.sb.read_gate;
      end
    end
  end

  // Reset in the first cycle, free afterwards
  logic first_cycle_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_cycle_q <= 1'b0;
  end

  always_comb begin
    if (first_cycle_q) begin
      assume (!rst_ni);
    end
    if (rst_ni) begin
      assert (outputs_equal);
      assert (mutant_check_holds);
      assert (state_equal);
      assert (run_gates_low);
      assert (delays_in_range);
    end
  end

endmodule
