// =============================================================================
// binds.sv : proof checkers bound into the design for simulation
// =============================================================================

bind nrc_nco nrc_nco_checker u_nco_checker (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .hold_i          (hold_i),
    .load_i          (load_i),
    .load_phase_i    (load_phase_i),
    .step_i          (step_i),
    .flywheel_step_i (flywheel_step_i),
    .running_i       (running_q),
    .phase_i         (phase_q),
    .step_held_i     (step_q),
    .load_step_held_i(load_step_q),
    .count_i         (count)
);

// Every written beat is followed in turn, because nothing chooses one here
bind nrc_skid nrc_skid_checker u_skid_checker (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .beat_valid_i   (beat_valid_i),
    .beat_i         (beat_i),
    .m_axis_tvalid_i(m_axis_tvalid_o),
    .m_axis_tready_i(m_axis_tready_i),
    .m_axis_tdata_i (m_axis_tdata_o),
    .m_axis_tkeep_i (m_axis_tkeep_o),
    .m_axis_tlast_i (m_axis_tlast_o),
    .m_axis_tuser_i (m_axis_tuser_o),
    .drop_i         (drop_o),
    .write_i        (write),
    .accept_i       (accept),
    .write_beat_i   (write_beat),
    .fill_i         (fill),
    .pick_i         (1'b1)
);

bind nrc_loop_filter nrc_loop_step_checker u_loop_step_checker (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .base_step_i    (base_step_i),
    .kick_valid_i   (kick_valid_i),
    .kick_drop_i    (kick_drop_i),
    .kick_i         (kick_i),
    .prop_i         (prop_q),
    .step_i         (step_o),
    .flywheel_step_i(flywheel_step_o),
    .freq_i         (freq_o)
);

bind nrc_acq_fit nrc_load_step_checker u_load_step_checker (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .base_step_i(base_step_i),
    .freq_i     (freq_i),
    .stage_2_i  (stage_2_q),
    .step_i     (step_o)
);
