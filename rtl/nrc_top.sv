// =============================================================================
// nrc_top.sv : Nuoro-RDC read-channel engine top level
// =============================================================================

`include "nrc_assert.svh"

module nrc_top
  import nrc_pkg::*;
  import nrc_acq_pkg::*;
(
    // clocks and resets
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic        pclk_i,
    input  logic        preset_ni,
    // ADC and AFE
    input  logic [47:0] adc_data_i,
    output logic [ 7:0] vga_code_o,
    // formatter gates
    input  logic        read_gate_i,
    input  logic        servo_gate_i,
    // data stream
    output logic        m_axis_tvalid_o,
    input  logic        m_axis_tready_i,
    output logic [63:0] m_axis_tdata_o,
    output logic [ 7:0] m_axis_tkeep_o,
    output logic        m_axis_tlast_o,
    output logic [ 4:0] m_axis_tuser_o,
    // servo stream
    output logic        servo_tvalid_o,
    input  logic        servo_tready_i,
    output logic [31:0] servo_tdata_o,
    // APB4
    input  logic        apb_psel_i,
    input  logic        apb_penable_i,
    input  logic        apb_pwrite_i,
    input  logic [11:0] apb_paddr_i,
    input  logic [31:0] apb_pwdata_i,
    input  logic [ 3:0] apb_pstrb_i,
    input  logic [ 2:0] apb_pprot_i,
    output logic [31:0] apb_prdata_o,
    output logic        apb_pready_o,
    output logic        apb_pslverr_o,
    // interrupt
    output logic        irq_o
);

  // ===========================================================================
  // Resets
  // ===========================================================================
  logic core_rst_n;
  logic apb_rst_n;

  nrc_reset_sync u_core_reset_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(core_rst_n)
  );

  nrc_reset_sync u_apb_reset_sync (
      .clk_i (pclk_i),
      .rst_ni(preset_ni),
      .rst_no(apb_rst_n)
  );

  // ===========================================================================
  // Registers
  // ===========================================================================
  cfg_t           cfg;
  status_t        status;
  logic           reg_req;
  logic           reg_write;
  logic    [11:0] reg_addr;
  logic    [31:0] reg_wdata;
  logic    [ 3:0] reg_strb;
  logic    [31:0] reg_rdata;
  logic           reg_err;
  logic           irq;

  nrc_apb_bridge u_apb_bridge (
      .pclk_i       (pclk_i),
      .preset_ni    (apb_rst_n),
      .core_rst_ni  (rst_ni),
      .apb_psel_i   (apb_psel_i),
      .apb_penable_i(apb_penable_i),
      .apb_pwrite_i (apb_pwrite_i),
      .apb_paddr_i  (apb_paddr_i),
      .apb_pwdata_i (apb_pwdata_i),
      .apb_pstrb_i  (apb_pstrb_i),
      .apb_pprot_i  (apb_pprot_i),
      .apb_prdata_o (apb_prdata_o),
      .apb_pready_o (apb_pready_o),
      .apb_pslverr_o(apb_pslverr_o),
      .clk_i        (clk_i),
      .rst_ni       (core_rst_n),
      .reg_req_o    (reg_req),
      .reg_write_o  (reg_write),
      .reg_addr_o   (reg_addr),
      .reg_wdata_o  (reg_wdata),
      .reg_strb_o   (reg_strb),
      .reg_rdata_i  (reg_rdata),
      .reg_err_i    (reg_err)
  );

  nrc_regfile u_regfile (
      .clk_i      (clk_i),
      .rst_ni     (core_rst_n),
      .reg_req_i  (reg_req),
      .reg_write_i(reg_write),
      .reg_addr_i (reg_addr),
      .reg_wdata_i(reg_wdata),
      .reg_strb_i (reg_strb),
      .reg_rdata_o(reg_rdata),
      .reg_err_o  (reg_err),
      .cfg_o      (cfg),
      .status_i   (status),
      .irq_o      (irq)
  );

  // ===========================================================================
  // Front end
  // ===========================================================================
  adc_word_t                 adc_word;
  xd_word_t                  xd_word;
  logic signed [DcWidth-1:0] dc;
  logic                      vga_load;
  logic                      loop_gain_valid;
  logic signed [       15:0] loop_gain_err;
  logic                      tone_gain_valid;
  logic signed [       15:0] tone_gain_err;

  nrc_frontend u_frontend (
      .clk_i           (clk_i),
      .rst_ni          (core_rst_n),
      .adc_data_i      (adc_data_i),
      .read_gate_i     (read_gate_i),
      .servo_gate_i    (servo_gate_i),
      .dc_en_i         (cfg.dc_en),
      .dc_shift_i      (cfg.dc_shift),
      .agc_en_i        (cfg.agc_en),
      .vga_preset_i    (cfg.zone_vga),
      .vga_load_i      (vga_load),
      .gain_err_valid_i(loop_gain_valid),
      .gain_err_i      (loop_gain_err),
      .tone_err_valid_i(tone_gain_valid),
      .tone_err_i      (tone_gain_err),
      .word_o          (adc_word),
      .xd_word_o       (xd_word),
      .dc_o            (dc),
      .vga_code_o      (vga_code_o)
  );

  // ===========================================================================
  // Delay line
  // ===========================================================================
  adc_word_t                    slot_word;
  word_tag_t                    slot_tag;
  logic signed [   DcWidth-1:0] slot_dc;
  logic        [DelayWidth-1:0] delay;
  logic                         acq_start;
  word_tag_t                    acq_tag;

  nrc_delay_line #(
      .TagWidth($bits(word_tag_t))
  ) u_delay_line (
      .clk_i  (clk_i),
      .rst_ni (core_rst_n),
      .word_i (adc_word),
      .tag_i  (acq_tag),
      .dc_i   (dc),
      .start_i(acq_start),
      .delay_i(cfg.zone_delay),
      .word_o (slot_word),
      .tag_o  (slot_tag),
      .dc_o   (slot_dc),
      .delay_o(delay)
  );

  // ===========================================================================
  // Acquisition and NCO
  // ===========================================================================
  logic                           nco_load;
  logic        [   StepWidth-1:0] nco_load_phase;
  logic        [   StepWidth-1:0] nco_load_step;
  loop_state_e                    nco_loop;
  logic        [   StepWidth-1:0] loop_step;
  logic        [   StepWidth-1:0] flywheel_step;
  logic        [   StepWidth-1:0] base_step;
  logic signed [   FreqWidth-1:0] loop_freq;
  logic                           freq_clear;
  logic                           freq_add_valid;
  logic signed [   FreqWidth-1:0] freq_add;
  logic                           kick_valid;
  logic signed [   KickWidth-1:0] kick;
  logic                           kick_drop;
  logic                           loop_entry;
  loop_gain_t                     acq_gain;
  loop_gain_t                     trk_gain;
  logic                           lock_valid;
  logic        [LockDetWidth-1:0] lock_err;
  acq_state_e                     acq_state;
  logic                           freq_valid;
  logic        [   StepWidth-1:0] load_phase;
  logic        [    MagWidth-1:0] load_mag;
  logic                           packet_done;
  logic                           packet_bad;
  nco_word_t                      nco_word;
  bit_index_t                     nco_bit_count;
  logic        [   StepWidth-1:0] nco_step;
  logic                           event_pop;
  seq_event_t                     event_out;
  logic                           event_empty;
  logic                           attempt;
  logic                           load_held;
  logic                           load_refined;
  tap_t        [        Taps-1:0] eq_tap;

  nrc_acq u_acq (
      .clk_i           (clk_i),
      .rst_ni          (core_rst_n),
      .sb_i            (adc_word.sb),
      .xd_word_i       (xd_word),
      .slot_sb_i       (slot_word.sb),
      .slot_tag_i      (slot_tag),
      .bit_count_i     (nco_bit_count),
      .delay_i         (delay),
      .cfg_i           (cfg),
      .taps_i          (eq_tap),
      .start_o         (acq_start),
      .tag_o           (acq_tag),
      .event_pop_i     (event_pop),
      .event_o         (event_out),
      .event_empty_o   (event_empty),
      .loop_o          (nco_loop),
      .nco_load_o      (nco_load),
      .nco_phase_o     (nco_load_phase),
      .nco_step_o      (nco_load_step),
      .freq_i          (loop_freq),
      .base_step_o     (base_step),
      .freq_clear_o    (freq_clear),
      .freq_add_valid_o(freq_add_valid),
      .freq_add_o      (freq_add),
      .kick_valid_o    (kick_valid),
      .kick_o          (kick),
      .kick_drop_o     (kick_drop),
      .entry_o         (loop_entry),
      .acq_gain_o      (acq_gain),
      .trk_gain_o      (trk_gain),
      .vga_load_o      (vga_load),
      .tone_err_valid_o(tone_gain_valid),
      .tone_err_o      (tone_gain_err),
      .lock_valid_i    (lock_valid),
      .lock_err_i      (lock_err),
      .packet_done_i   (packet_done),
      .packet_bad_i    (packet_bad),
      .attempt_o       (attempt),
      .state_o         (acq_state),
      .freq_valid_o    (freq_valid),
      .load_phase_o    (load_phase),
      .load_mag_o      (load_mag),
      .load_held_o     (load_held),
      .load_refined_o  (load_refined)
  );

  nrc_nco u_nco (
      .clk_i          (clk_i),
      .rst_ni         (core_rst_n),
      .sb_i           (slot_word.sb),
      .loop_i         (nco_loop),
      .hold_i         (cfg.preset_mode),
      .load_i         (nco_load),
      .load_phase_i   (nco_load_phase),
      .load_step_i    (nco_load_step),
      .step_i         (loop_step),
      .flywheel_step_i(flywheel_step),
      .nco_o          (nco_word),
      .bit_count_o    (nco_bit_count),
      .step_o         (nco_step)
  );

  // ===========================================================================
  // Interpolator, equalizer, compactor
  // ===========================================================================
  ip_word_t    ip_word;
  eq_word_t    eq_word;
  logic        dense_valid;
  dense_word_t dense_word;

  nrc_interp u_interp (
      .clk_i (clk_i),
      .rst_ni(core_rst_n),
      .word_i(slot_word),
      .nco_i (nco_word),
      .dc_i  (slot_dc),
      .ip_o  (ip_word)
  );

  nrc_equalizer u_equalizer (
      .clk_i      (clk_i),
      .rst_ni     (core_rst_n),
      .ip_i       (ip_word),
      .tap_i      (cfg.eq_tap),
      .tap_write_i(cfg.eq_tap_write),
      .adapt_en_i (cfg.adapt_en),
      .main_tap_i (cfg.eq_main_tap),
      .step_i     (cfg.eq_step),
      .target_i   (cfg.target),
      .eq_o       (eq_word),
      .tap_o      (eq_tap)
  );

  nrc_timing_loop u_timing_loop (
      .clk_i           (clk_i),
      .rst_ni          (core_rst_n),
      .eq_i            (eq_word),
      .target_i        (cfg.target),
      .acq_gain_i      (acq_gain),
      .trk_gain_i      (trk_gain),
      .agc_gain_i      (cfg.agc_gain),
      .agc_en_i        (cfg.agc_en),
      .base_step_i     (base_step),
      .freq_clear_i    (freq_clear),
      .freq_add_valid_i(freq_add_valid),
      .freq_add_i      (freq_add),
      .kick_valid_i    (kick_valid),
      .kick_i          (kick),
      .kick_drop_i     (kick_drop),
      .entry_i         (loop_entry),
      .step_o          (loop_step),
      .flywheel_step_o (flywheel_step),
      .freq_o          (loop_freq),
      .gain_err_valid_o(loop_gain_valid),
      .gain_err_o      (loop_gain_err),
      .lock_valid_o    (lock_valid),
      .lock_err_o      (lock_err)
  );

  nrc_compactor #(
      .Lanes(Lanes),
      .Width(EqWidth)
  ) u_compactor (
      .clk_i      (clk_i),
      .rst_ni     (core_rst_n),
      .in_count_i (eq_word.count),
      .in_data_i  (eq_word.sample),
      .out_valid_o(dense_valid),
      .out_data_o (dense_word.sample)
  );

  // ===========================================================================
  // Detector
  // ===========================================================================
  logic      det_valid;
  det_word_t det_word;

  nrc_det u_det (
      .clk_i      (clk_i),
      .rst_ni     (core_rst_n),
      .target_i   (cfg.target),
      .postcoder_i(cfg.postcoder),
      .in_valid_i (dense_valid),
      .in_i       (dense_word),
      .out_valid_o(det_valid),
      .out_o      (det_word)
  );

  // ===========================================================================
  // Framer and output buffer
  // ===========================================================================
  logic  beat_valid;
  beat_t beat;
  logic  packet;
  logic  hold;
  logic  drop;

  nrc_framer u_framer (
      .clk_i        (clk_i),
      .rst_ni       (core_rst_n),
      .in_valid_i   (det_valid),
      .in_i         (det_word),
      .nco_count_i  (nco_bit_count),
      .event_empty_i(event_empty),
      .event_i      (event_out),
      .event_pop_o  (event_pop),
      .beat_valid_o (beat_valid),
      .beat_o       (beat),
      .packet_o     (packet),
      .packet_done_o(packet_done),
      .packet_bad_o (packet_bad)
  );

  nrc_skid u_skid (
      .clk_i          (clk_i),
      .rst_ni         (core_rst_n),
      .beat_valid_i   (beat_valid),
      .beat_i         (beat),
      .m_axis_tvalid_o(m_axis_tvalid_o),
      .m_axis_tready_i(m_axis_tready_i),
      .m_axis_tdata_o (m_axis_tdata_o),
      .m_axis_tkeep_o (m_axis_tkeep_o),
      .m_axis_tlast_o (m_axis_tlast_o),
      .m_axis_tuser_o (m_axis_tuser_o),
      .hold_o         (hold),
      .drop_o         (drop)
  );

  // ===========================================================================
  // Servo estimator
  // ===========================================================================
  logic          servo_rise;
  logic          servo_result;
  logic          servo_drop;
  servo_result_t servo_tdata;

  nrc_servo u_servo (
      .clk_i       (clk_i),
      .rst_ni      (core_rst_n),
      .sb_i        (adc_word.sb),
      .xd_i        (xd_word),
      .cfg_i       (cfg),
      .servo_rise_o(servo_rise),
      .sv_result_o (servo_result),
      .sv_drop_o   (servo_drop),
      .tvalid_o    (servo_tvalid_o),
      .tready_i    (servo_tready_i),
      .tdata_o     (servo_tdata)
  );

  assign servo_tdata_o = servo_tdata;

  // ===========================================================================
  // Status
  // ===========================================================================
  // Loss of lock is taken from the event queue, where the framer pops its
  // event a few cycles after the acquisition unit declares it.
  logic lock_taken;

  assign lock_taken = event_pop && !event_empty && (event_out.kind == EvLock);

  always_comb begin
    status              = '0;
    status.servo_rise   = servo_rise;
    status.sv_result    = servo_result;
    status.sv_drop      = servo_drop;
    status.attempt      = attempt;
    status.packet       = packet;
    status.hold         = hold;
    status.nco_step     = nco_step;
    status.vga_code     = vga_code_o;
    status.dc           = dc;
    status.packet_done  = packet_done;
    status.packet_bad   = packet_bad;
    status.acq_state    = acq_state;
    status.freq_valid   = freq_valid;
    status.freq         = loop_freq;
    status.load_phase   = load_phase;
    status.load_mag     = load_mag;
    status.eq_tap       = eq_tap;
    status.load_held    = load_held;
    status.load_refined = load_refined;
    status.delay        = delay;
    status.packet_cause = beat.cause;
    status.overflow     = drop;
    status.lock_lost    = lock_taken;
  end

  // ===========================================================================
  // Interrupt
  // ===========================================================================
  nrc_sync #(
      .Width     (1),
      .ResetValue(1'b0)
  ) u_irq_sync (
      .clk_i (pclk_i),
      .rst_ni(apb_rst_n),
      .d_i   (irq),
      .q_o   (irq_o)
  );

  `NRC_ASSERT(SlotStartIsReadGate_A, !slot_tag.start || slot_word.sb.read_gate)
  `NRC_ASSERT(PacketDoneIsLastBeat_A, packet_done == (beat_valid && beat.last))
  `NRC_ASSERT(DropOnBeat_A, !drop || beat_valid)

endmodule
