// =============================================================================
// nrc_flywheel_base_check.sv : base step of the acquisition machine in range
// =============================================================================

module nrc_flywheel_base_check
  import nrc_pkg::*;
  import nrc_acq_pkg::*;
(
    input logic                           clk_i,
    input logic                           rst_ni,
    input sideband_t                      sb_i,
    input xd_word_t                       xd_word_i,
    input sideband_t                      slot_sb_i,
    input word_tag_t                      slot_tag_i,
    input bit_index_t                     bit_count_i,
    input logic        [  DelayWidth-1:0] delay_i,
    input cfg_t                           cfg_i,
    input tap_t        [        Taps-1:0] taps_i,
    input logic                           event_pop_i,
    input logic signed [   FreqWidth-1:0] freq_i,
    input logic                           lock_valid_i,
    input logic        [LockDetWidth-1:0] lock_err_i,
    input logic                           packet_done_i,
    input logic                           packet_bad_i
);

  // ===========================================================================
  // Acquisition machine
  // ===========================================================================
  // Every input is free, the zone step of the configuration included. The
  // other outputs are left open, so the proof keeps only the logic that
  // feeds the base step.
  logic [StepWidth-1:0] base_step;

  nrc_acq u_acq (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .sb_i            (sb_i),
      .xd_word_i       (xd_word_i),
      .slot_sb_i       (slot_sb_i),
      .slot_tag_i      (slot_tag_i),
      .bit_count_i     (bit_count_i),
      .delay_i         (delay_i),
      .cfg_i           (cfg_i),
      .taps_i          (taps_i),
      .start_o         (),
      .tag_o           (),
      .event_pop_i     (event_pop_i),
      .event_o         (),
      .event_empty_o   (),
      .loop_o          (),
      .nco_load_o      (),
      .nco_phase_o     (),
      .nco_step_o      (),
      .freq_i          (freq_i),
      .base_step_o     (base_step),
      .freq_clear_o    (),
      .freq_add_valid_o(),
      .freq_add_o      (),
      .kick_valid_o    (),
      .kick_o          (),
      .kick_drop_o     (),
      .acq_gain_o      (),
      .trk_gain_o      (),
      .vga_load_o      (),
      .tone_err_valid_o(),
      .tone_err_o      (),
      .lock_valid_i    (lock_valid_i),
      .lock_err_i      (lock_err_i),
      .packet_done_i   (packet_done_i),
      .packet_bad_i    (packet_bad_i),
      .attempt_o       (),
      .state_o         (),
      .freq_valid_o    (),
      .load_phase_o    (),
      .load_mag_o      (),
      .load_held_o     (),
      .load_refined_o  ()
  );

  // ===========================================================================
  // Properties
  // ===========================================================================
  logic base_in_range;
  logic held_in_range;

  assign base_in_range = base_step <= StepMax;

  // Inductive strengthening, every register on the way from the clamp of
  // the zone step to the base step
  assign held_in_range = (u_acq.u_front.zone_step_q <= StepMax) &&
                         (u_acq.u_front.load_step_q <= StepMax) &&
                         (u_acq.u_front.attempt_q_settings.zone_step <= StepMax) &&
                         (u_acq.u_front.older_q.zone_step <= StepMax) &&
                         (u_acq.u_slot.zone_step_q <= StepMax) &&
                         (u_acq.u_slot.base_q <= StepMax);

  // Reset in the first cycle, free afterwards
  logic first_cycle_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_cycle_q <= 1'b0;
  end

  always_comb begin
    if (first_cycle_q) begin
      assume (!rst_ni);
    end
    assert (base_in_range);
    assert (held_in_range);
  end

endmodule
