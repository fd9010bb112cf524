// =============================================================================
// nrc_acq.sv : acquisition machine, search in front and loads behind
// =============================================================================

`include "nrc_assert.svh"

module nrc_acq
  import nrc_pkg::*;
  import nrc_acq_pkg::*;
(
    input  logic                           clk_i,
    input  logic                           rst_ni,
    // captured word w in cycle c_w, its DC-free samples in c_w+1
    input  sideband_t                      sb_i,
    input  xd_word_t                       xd_word_i,
    // word of slot t in cycle c_t, its tag and the index of its first bit
    input  sideband_t                      slot_sb_i,
    input  word_tag_t                      slot_tag_i,
    input  bit_index_t                     bit_count_i,
    input  logic        [  DelayWidth-1:0] delay_i,
    input  cfg_t                           cfg_i,
    input  tap_t        [        Taps-1:0] taps_i,
    // start and tag of the captured word
    output logic                           start_o,
    output word_tag_t                      tag_o,
    // event queue to the framer
    input  logic                           event_pop_i,
    output seq_event_t                     event_o,
    output logic                           event_empty_o,
    // NCO
    output loop_state_e                    loop_o,
    output logic                           nco_load_o,
    output logic        [   StepWidth-1:0] nco_phase_o,
    output logic        [   StepWidth-1:0] nco_step_o,
    // timing loop
    input  logic signed [   FreqWidth-1:0] freq_i,
    output logic        [   StepWidth-1:0] base_step_o,
    output logic                           freq_clear_o,
    output logic                           freq_add_valid_o,
    output logic signed [   FreqWidth-1:0] freq_add_o,
    output logic                           kick_valid_o,
    output logic signed [   KickWidth-1:0] kick_o,
    output logic                           kick_drop_o,
    output logic                           entry_o,
    output loop_gain_t                     acq_gain_o,
    output loop_gain_t                     trk_gain_o,
    // gain
    output logic                           vga_load_o,
    output logic                           tone_err_valid_o,
    output logic signed [            15:0] tone_err_o,
    // loss of lock
    input  logic                           lock_valid_i,
    input  logic        [LockDetWidth-1:0] lock_err_i,
    // packets
    input  logic                           packet_done_i,
    input  logic                           packet_bad_i,
    // status
    output logic                           attempt_o,
    output acq_state_e                     state_o,
    output logic                           freq_valid_o,
    output logic        [   StepWidth-1:0] load_phase_o,
    output logic        [    MagWidth-1:0] load_mag_o,
    output logic                           load_held_o,
    output logic                           load_refined_o
);

  // ===========================================================================
  // Search on captured words
  // ===========================================================================
  logic                        room;
  logic                        room_plain;
  logic                        front_split;
  logic                        front_start;
  logic                        slot_start;
  attempt_t                    attempt;
  outcome_t                    outcome;
  fit_result_t                 fit;
  logic        [StepWidth-1:0] base_last;

  nrc_acq_front u_front (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .sb_i            (sb_i),
      .xd_word_i       (xd_word_i),
      .cfg_i           (cfg_i),
      .room_i          (room),
      .room_plain_i    (room_plain),
      .taps_i          (taps_i),
      .delay_i         (delay_i),
      .slot_start_i    (slot_start),
      .slot_attempt_i  (slot_tag_i.attempt),
      .base_step_i     (base_last),
      .freq_i          (freq_i),
      .packet_done_i   (packet_done_i),
      .packet_bad_i    (packet_bad_i),
      .start_o         (front_start),
      .start_split_o   (front_split),
      .tag_o           (tag_o),
      .attempt_o       (attempt),
      .vga_load_o      (vga_load_o),
      .tone_err_valid_o(tone_err_valid_o),
      .tone_err_o      (tone_err_o),
      .outcome_o       (outcome),
      .fit_o           (fit),
      .freq_valid_o    (freq_valid_o)
  );

  assign start_o = front_start;

  // ===========================================================================
  // Loop states, loads and events in slot order
  // ===========================================================================
  logic       [ EventPushWidth-1:0] push_count;
  seq_event_t [     EventPorts-1:0] events;
  logic       [EventCountWidth-1:0] event_count;

  nrc_acq_slot u_slot (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .sb_i            (slot_sb_i),
      .tag_i           (slot_tag_i),
      .bit_count_i     (bit_count_i),
      .cfg_i           (cfg_i),
      .attempt_i       (attempt),
      .front_start_i   (front_start),
      .front_split_i   (front_split),
      .outcome_i       (outcome),
      .fit_i           (fit),
      .event_count_i   (event_count),
      .event_pop_i     (event_pop_i && !event_empty_o),
      .room_o          (room),
      .room_plain_o    (room_plain),
      .push_count_o    (push_count),
      .event_o         (events),
      .loop_o          (loop_o),
      .nco_load_o      (nco_load_o),
      .nco_phase_o     (nco_phase_o),
      .nco_step_o      (nco_step_o),
      .base_step_o     (base_step_o),
      .base_last_o     (base_last),
      .freq_clear_o    (freq_clear_o),
      .freq_add_valid_o(freq_add_valid_o),
      .freq_add_o      (freq_add_o),
      .kick_valid_o    (kick_valid_o),
      .kick_o          (kick_o),
      .kick_drop_o     (kick_drop_o),
      .entry_o         (entry_o),
      .acq_gain_o      (acq_gain_o),
      .trk_gain_o      (trk_gain_o),
      .lock_valid_i    (lock_valid_i),
      .lock_err_i      (lock_err_i),
      .start_o         (slot_start),
      .attempt_o       (attempt_o),
      .state_o         (state_o),
      .load_phase_o    (load_phase_o),
      .load_mag_o      (load_mag_o),
      .load_held_o     (load_held_o),
      .load_refined_o  (load_refined_o)
  );

  // ===========================================================================
  // Event queue
  // ===========================================================================
  nrc_acq_queue #(
      .Depth(EventDepth),
      .Ports(EventPorts)
  ) u_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_count_i(push_count),
      .event_i     (events),
      .pop_i       (event_pop_i),
      .event_o     (event_o),
      .empty_o     (event_empty_o),
      .count_o     (event_count)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `NRC_ASSERT(SlotStartFollowsFront_A, !slot_tag_i.start || slot_start)
  `NRC_ASSERT(NoLoadWithoutAttempt_A, !nco_load_o || slot_start || attempt_o)
  `NRC_ASSERT(StartsOnReadGate_A, !front_start || (sb_i.read_gate && !sb_i.servo_gate))

endmodule
