// =============================================================================
// nrc_zone_hold_miter.sv : acquisition front against its zone-hold reset mutant
// =============================================================================

module nrc_zone_hold_miter
  import nrc_pkg::*;
  import nrc_acq_pkg::*;
(
    input logic                             clk_i,
    input logic                             rst_ni,
    input sideband_t                        sb_i,
    input xd_word_t                         xd_word_i,
    input cfg_t                             cfg_i,
    input logic                             room_i,
    input logic                             room_plain_i,
    input tap_t        [          Taps-1:0] taps_i,
    input logic        [    DelayWidth-1:0] delay_i,
    input logic                             slot_start_i,
    input logic        [AttemptIdWidth-1:0] slot_attempt_i,
    input logic        [     StepWidth-1:0] base_step_i,
    input logic signed [     FreqWidth-1:0] freq_i,
    input logic                             packet_done_i,
    input logic                             packet_bad_i
);

  // ===========================================================================
  // Original and mutant
  // ===========================================================================
  // Both copies see the same inputs. Their outputs are left open, so the
  // proof keeps only the logic that feeds the properties below.
  nrc_acq_front u_gold (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .sb_i            (sb_i),
      .xd_word_i       (xd_word_i),
      .cfg_i           (cfg_i),
      .room_i          (room_i),
      .room_plain_i    (room_plain_i),
      .taps_i          (taps_i),
      .delay_i         (delay_i),
      .slot_start_i    (slot_start_i),
      .slot_attempt_i  (slot_attempt_i),
      .base_step_i     (base_step_i),
      .freq_i          (freq_i),
      .packet_done_i   (packet_done_i),
      .packet_bad_i    (packet_bad_i),
      .start_o         (),
      .start_split_o   (),
      .tag_o           (),
      .attempt_o       (),
      .vga_load_o      (),
      .tone_err_valid_o(),
      .tone_err_o      (),
      .outcome_o       (),
      .fit_o           (),
      .freq_valid_o    ()
  );

  nrc_acq_front_mutant u_mutant (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .sb_i            (sb_i),
      .xd_word_i       (xd_word_i),
      .cfg_i           (cfg_i),
      .room_i          (room_i),
      .room_plain_i    (room_plain_i),
      .taps_i          (taps_i),
      .delay_i         (delay_i),
      .slot_start_i    (slot_start_i),
      .slot_attempt_i  (slot_attempt_i),
      .base_step_i     (base_step_i),
      .freq_i          (freq_i),
      .packet_done_i   (packet_done_i),
      .packet_bad_i    (packet_bad_i),
      .start_o         (),
      .start_split_o   (),
      .tag_o           (),
      .attempt_o       (),
      .vga_load_o      (),
      .tone_err_valid_o(),
      .tone_err_o      (),
      .outcome_o       (),
      .fit_o           (),
      .freq_valid_o    ()
  );

  // ===========================================================================
  // Readers of the zone-change history
  // ===========================================================================
  // zone_change_q is read by zone_hold and by the next value of
  // start_ready_q, and by its own shift. The second reader is an
  // expression inside the flop process, so it is written out here as the
  // design has it with HoldWords at 3.
  logic gold_hold;
  logic mutant_hold;
  logic gold_ready_hold;
  logic mutant_ready_hold;

  assign gold_hold         = u_gold.zone_hold;
  assign mutant_hold       = u_mutant.zone_hold;
  assign gold_ready_hold   = |{u_gold.zone_change_q[0], u_gold.zone_change};
  assign mutant_ready_hold = |{u_mutant.zone_change_q[0], u_mutant.zone_change};

  // ===========================================================================
  // Properties
  // ===========================================================================
  // Reset in the first cycle, free afterwards
  logic first_cycle_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_cycle_q <= 1'b0;
  end

  // The readers are compared in reset cycles too, because the flops read
  // their reset values while rst_ni is low.
  always_comb begin
    if (first_cycle_q) begin
      assume (!rst_ni);
    end
    assert (gold_hold == mutant_hold);
    assert (gold_ready_hold == mutant_ready_hold);
  end

endmodule
