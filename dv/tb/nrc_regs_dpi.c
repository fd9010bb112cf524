/* =============================================================================
 * nrc_regs_dpi.c : register offsets and fields for the testbench
 * ============================================================================= */

/* The path is relative to this file so that the build folder does not matter. */
#include "../../sw/nrc_regs.h"

/* Verilator builds this file as C++, and DPI needs C linkage. */
#ifdef __cplusplus
extern "C" {
#endif

/* =============================================================================
 * Offsets
 * ============================================================================= */
int nrc_off_id(void)            { return NRC_ID; }
int nrc_off_ctrl(void)          { return NRC_CTRL; }
int nrc_off_phase_preset(void)  { return NRC_PHASE_PRESET; }
int nrc_off_dc_ctrl(void)       { return NRC_DC_CTRL; }
int nrc_off_target(void)        { return NRC_TARGET; }
int nrc_off_sync_pattern(void)  { return NRC_SYNC_PATTERN; }
int nrc_off_sync_ctrl(void)     { return NRC_SYNC_CTRL; }
int nrc_off_sync_win(void)      { return NRC_SYNC_WIN; }
int nrc_off_sector_bits(void)   { return NRC_SECTOR_BITS; }
int nrc_off_split_bits(void)    { return NRC_SPLIT_BITS; }
int nrc_off_acq_bits(void)      { return NRC_ACQ_BITS; }
int nrc_off_pre_timeout(void)   { return NRC_PRE_TIMEOUT; }
int nrc_off_agc_gain(void)      { return NRC_AGC_GAIN; }
int nrc_off_lock_words(void)    { return NRC_LOCK_WORDS; }
int nrc_off_lock_thresh(void)   { return NRC_LOCK_THRESH; }
int nrc_off_phase_adj(void)     { return NRC_PHASE_ADJ; }
int nrc_off_eq_tap(int i)       { return NRC_EQ_TAP(i); }
int nrc_off_freq_tol(void)      { return NRC_FREQ_TOL; }
int nrc_off_eq_ctrl(void)       { return NRC_EQ_CTRL; }
int nrc_off_status(void)        { return NRC_STATUS; }
int nrc_off_nco_step(void)      { return NRC_NCO_STEP; }
int nrc_off_vga_dc(void)        { return NRC_VGA_DC; }
int nrc_off_freq_int(void)      { return NRC_FREQ_INT; }
int nrc_off_packets(void)       { return NRC_PACKETS; }
int nrc_off_bad_packets(void)   { return NRC_BAD_PACKETS; }
int nrc_off_load_phase(void)    { return NRC_LOAD_PHASE; }
int nrc_off_load_mag(void)      { return NRC_LOAD_MAG; }
int nrc_off_irq_status(void)    { return NRC_IRQ_STATUS; }
int nrc_off_irq_enable(void)    { return NRC_IRQ_ENABLE; }
int nrc_off_cause_count(int c)  { return NRC_CAUSE_COUNT(c); }
int nrc_off_sv_ctrl(void)       { return NRC_SV_CTRL; }
int nrc_off_sv_drops(void)      { return NRC_SV_DROPS; }
int nrc_off_sv_mark(int k)      { return NRC_SV_MARK(k); }
int nrc_off_sv_burst(int k)     { return NRC_SV_BURST(k); }
int nrc_off_sv_period(void)     { return NRC_SV_PERIOD; }
int nrc_off_sv_phase_k(void)    { return NRC_SV_PHASE_K; }
int nrc_off_sv_burst_k(void)    { return NRC_SV_BURST_K; }
int nrc_off_zone_step(int z)    { return NRC_ZONE_STEP(z); }
int nrc_off_zone_cfg(int z)     { return NRC_ZONE_CFG(z); }
int nrc_off_zone_tone(int z)    { return NRC_ZONE_TONE(z); }
int nrc_off_zone_acq(int z)     { return NRC_ZONE_ACQ(z); }
int nrc_off_zone_trk(int z)     { return NRC_ZONE_TRK(z); }
int nrc_off_zone_thresh(int z)  { return NRC_ZONE_THRESH(z); }
int nrc_off_zone_target(int z)  { return NRC_ZONE_TARGET(z); }
int nrc_off_sv_weight(int n)    { return NRC_SV_WEIGHT(n); }
int nrc_off_sv_template(int n)  { return NRC_SV_TEMPLATE(n); }
int nrc_id_value(void)          { return (int)NRC_ID_VALUE; }
int nrc_sv_mark_count(void)     { return NRC_SV_MARK_COUNT; }
int nrc_sv_burst_count(void)    { return NRC_SV_BURST_COUNT; }
int nrc_sv_weight_count(void)   { return NRC_SV_WEIGHT_COUNT; }
int nrc_cause_count_first(void) { return NRC_CAUSE_COUNT_FIRST; }
int nrc_cause_count_last(void)  { return NRC_CAUSE_COUNT_LAST; }

/* =============================================================================
 * Field shifts
 * ============================================================================= */
int nrc_ctrl_zone_shift(void)             { return NRC_CTRL_ZONE_SHIFT; }
int nrc_ctrl_preset_mode_shift(void)      { return NRC_CTRL_PRESET_MODE_SHIFT; }
int nrc_ctrl_preset_on_read_shift(void)   { return NRC_CTRL_PRESET_ON_READ_SHIFT; }
int nrc_ctrl_dc_en_shift(void)            { return NRC_CTRL_DC_EN_SHIFT; }
int nrc_ctrl_agc_en_shift(void)           { return NRC_CTRL_AGC_EN_SHIFT; }
int nrc_ctrl_adapt_en_shift(void)         { return NRC_CTRL_ADAPT_EN_SHIFT; }
int nrc_ctrl_postcoder_shift(void)        { return NRC_CTRL_POSTCODER_SHIFT; }
int nrc_dc_ctrl_shift_shift(void)         { return NRC_DC_CTRL_SHIFT_SHIFT; }
int nrc_target_f0_shift(void)             { return NRC_TARGET_F0_SHIFT; }
int nrc_target_f1_shift(void)             { return NRC_TARGET_F1_SHIFT; }
int nrc_target_f2_shift(void)             { return NRC_TARGET_F2_SHIFT; }
int nrc_target_f3_shift(void)             { return NRC_TARGET_F3_SHIFT; }
int nrc_target_u_shift(void)              { return NRC_TARGET_U_SHIFT; }
int nrc_sync_ctrl_length_shift(void)      { return NRC_SYNC_CTRL_LENGTH_SHIFT; }
int nrc_sync_ctrl_tolerance_shift(void)   { return NRC_SYNC_CTRL_TOLERANCE_SHIFT; }
int nrc_sync_win_lo_shift(void)           { return NRC_SYNC_WIN_LO_SHIFT; }
int nrc_sync_win_hi_shift(void)           { return NRC_SYNC_WIN_HI_SHIFT; }
int nrc_agc_gain_kg_shift(void)           { return NRC_AGC_GAIN_KG_SHIFT; }
int nrc_agc_gain_eg_shift(void)           { return NRC_AGC_GAIN_EG_SHIFT; }
int nrc_agc_gain_kt_shift(void)           { return NRC_AGC_GAIN_KT_SHIFT; }
int nrc_agc_gain_et_shift(void)           { return NRC_AGC_GAIN_ET_SHIFT; }
int nrc_status_attempt_shift(void)        { return NRC_STATUS_ATTEMPT_SHIFT; }
int nrc_status_packet_shift(void)         { return NRC_STATUS_PACKET_SHIFT; }
int nrc_status_hold_shift(void)           { return NRC_STATUS_HOLD_SHIFT; }
int nrc_status_acq_state_shift(void)      { return NRC_STATUS_ACQ_STATE_SHIFT; }
int nrc_status_freq_valid_shift(void)     { return NRC_STATUS_FREQ_VALID_SHIFT; }
int nrc_status_load_held_shift(void)      { return NRC_STATUS_LOAD_HELD_SHIFT; }
int nrc_status_load_refined_shift(void)   { return NRC_STATUS_LOAD_REFINED_SHIFT; }
int nrc_status_delay_shift(void)          { return NRC_STATUS_DELAY_SHIFT; }
int nrc_eq_ctrl_main_shift(void)          { return NRC_EQ_CTRL_MAIN_SHIFT; }
int nrc_eq_ctrl_step_shift(void)          { return NRC_EQ_CTRL_STEP_SHIFT; }
int nrc_irq_packet_shift(void)            { return NRC_IRQ_PACKET_SHIFT; }
int nrc_irq_bad_shift(void)               { return NRC_IRQ_BAD_SHIFT; }
int nrc_irq_overflow_shift(void)          { return NRC_IRQ_OVERFLOW_SHIFT; }
int nrc_irq_lock_shift(void)              { return NRC_IRQ_LOCK_SHIFT; }
int nrc_irq_sv_result_shift(void)         { return NRC_IRQ_SV_RESULT_SHIFT; }
int nrc_irq_sv_drop_shift(void)           { return NRC_IRQ_SV_DROP_SHIFT; }
int nrc_sv_ctrl_en_shift(void)            { return NRC_SV_CTRL_EN_SHIFT; }
int nrc_sv_ctrl_swap_shift(void)          { return NRC_SV_CTRL_SWAP_SHIFT; }
int nrc_sv_ctrl_active_shift(void)        { return NRC_SV_CTRL_ACTIVE_SHIFT; }
int nrc_sv_ctrl_drop_shift(void)          { return NRC_SV_CTRL_DROP_SHIFT; }
int nrc_sv_mark_start_shift(void)         { return NRC_SV_MARK_START_SHIFT; }
int nrc_sv_mark_length_shift(void)        { return NRC_SV_MARK_LENGTH_SHIFT; }
int nrc_sv_burst_start_shift(void)        { return NRC_SV_BURST_START_SHIFT; }
int nrc_sv_burst_length_shift(void)       { return NRC_SV_BURST_LENGTH_SHIFT; }
int nrc_sv_template_ti_shift(void)        { return NRC_SV_TEMPLATE_TI_SHIFT; }
int nrc_sv_template_tq_shift(void)        { return NRC_SV_TEMPLATE_TQ_SHIFT; }
int nrc_vga_dc_vga_shift(void)            { return NRC_VGA_DC_VGA_SHIFT; }
int nrc_vga_dc_dc_shift(void)             { return NRC_VGA_DC_DC_SHIFT; }
int nrc_zone_cfg_vga_shift(void)          { return NRC_ZONE_CFG_VGA_SHIFT; }
int nrc_zone_cfg_win32_shift(void)        { return NRC_ZONE_CFG_WIN32_SHIFT; }
int nrc_zone_cfg_win_count_shift(void)    { return NRC_ZONE_CFG_WIN_COUNT_SHIFT; }
int nrc_zone_cfg_res_count_shift(void)    { return NRC_ZONE_CFG_RES_COUNT_SHIFT; }
int nrc_zone_cfg_delay_shift(void)        { return NRC_ZONE_CFG_DELAY_SHIFT; }
int nrc_zone_cfg_refine_shift(void)       { return NRC_ZONE_CFG_REFINE_SHIFT; }
int nrc_zone_acq_kp_shift(void)           { return NRC_ZONE_ACQ_KP_SHIFT; }
int nrc_zone_acq_ep_shift(void)           { return NRC_ZONE_ACQ_EP_SHIFT; }
int nrc_zone_acq_ki_shift(void)           { return NRC_ZONE_ACQ_KI_SHIFT; }
int nrc_zone_acq_ei_shift(void)           { return NRC_ZONE_ACQ_EI_SHIFT; }
int nrc_zone_trk_kp_shift(void)           { return NRC_ZONE_TRK_KP_SHIFT; }
int nrc_zone_trk_ep_shift(void)           { return NRC_ZONE_TRK_EP_SHIFT; }
int nrc_zone_trk_ki_shift(void)           { return NRC_ZONE_TRK_KI_SHIFT; }
int nrc_zone_trk_ei_shift(void)           { return NRC_ZONE_TRK_EI_SHIFT; }

/* =============================================================================
 * Field masks of the newer registers
 * ============================================================================= */
int nrc_zone_cfg_win_count_mask(void)     { return (int)NRC_ZONE_CFG_WIN_COUNT_MASK; }
int nrc_zone_cfg_res_count_mask(void)     { return (int)NRC_ZONE_CFG_RES_COUNT_MASK; }
int nrc_zone_cfg_delay_mask(void)         { return (int)NRC_ZONE_CFG_DELAY_MASK; }
int nrc_zone_cfg_refine_mask(void)        { return (int)NRC_ZONE_CFG_REFINE_MASK; }
int nrc_freq_tol_value_mask(void)         { return (int)NRC_FREQ_TOL_VALUE_MASK; }
int nrc_eq_ctrl_main_mask(void)           { return (int)NRC_EQ_CTRL_MAIN_MASK; }
int nrc_eq_ctrl_step_mask(void)           { return (int)NRC_EQ_CTRL_STEP_MASK; }
int nrc_status_load_held_mask(void)       { return (int)NRC_STATUS_LOAD_HELD_MASK; }
int nrc_status_load_refined_mask(void)    { return (int)NRC_STATUS_LOAD_REFINED_MASK; }
int nrc_status_delay_mask(void)           { return (int)NRC_STATUS_DELAY_MASK; }
int nrc_sv_ctrl_en_mask(void)             { return (int)NRC_SV_CTRL_EN_MASK; }
int nrc_sv_ctrl_swap_mask(void)           { return (int)NRC_SV_CTRL_SWAP_MASK; }
int nrc_sv_ctrl_active_mask(void)         { return (int)NRC_SV_CTRL_ACTIVE_MASK; }
int nrc_sv_ctrl_drop_mask(void)           { return (int)NRC_SV_CTRL_DROP_MASK; }
int nrc_sv_drops_value_mask(void)         { return (int)NRC_SV_DROPS_VALUE_MASK; }
int nrc_sv_mark_start_mask(void)          { return (int)NRC_SV_MARK_START_MASK; }
int nrc_sv_mark_length_mask(void)         { return (int)NRC_SV_MARK_LENGTH_MASK; }
int nrc_sv_burst_start_mask(void)         { return (int)NRC_SV_BURST_START_MASK; }
int nrc_sv_burst_length_mask(void)        { return (int)NRC_SV_BURST_LENGTH_MASK; }
int nrc_sv_period_value_mask(void)        { return (int)NRC_SV_PERIOD_VALUE_MASK; }
int nrc_sv_phase_k_value_mask(void)       { return (int)NRC_SV_PHASE_K_VALUE_MASK; }
int nrc_sv_burst_k_value_mask(void)       { return (int)NRC_SV_BURST_K_VALUE_MASK; }
int nrc_sv_weight_value_mask(void)        { return (int)NRC_SV_WEIGHT_VALUE_MASK; }
int nrc_sv_template_ti_mask(void)         { return (int)NRC_SV_TEMPLATE_TI_MASK; }
int nrc_sv_template_tq_mask(void)         { return (int)NRC_SV_TEMPLATE_TQ_MASK; }
int nrc_irq_all_mask(void)                { return (int)NRC_IRQ_ALL_MASK; }
int nrc_cause_count_value_mask(void)      { return (int)NRC_CAUSE_COUNT_VALUE_MASK; }

/* =============================================================================
 * Field values
 * ============================================================================= */
int nrc_acq_state_idle(void)      { return NRC_ACQ_STATE_IDLE; }
int nrc_acq_state_preset(void)    { return NRC_ACQ_STATE_PRESET; }
int nrc_acq_state_search(void)    { return NRC_ACQ_STATE_SEARCH; }
int nrc_acq_state_load(void)      { return NRC_ACQ_STATE_LOAD; }
int nrc_acq_state_acquire(void)   { return NRC_ACQ_STATE_ACQUIRE; }
int nrc_acq_state_track(void)     { return NRC_ACQ_STATE_TRACK; }
int nrc_acq_state_wedge(void)     { return NRC_ACQ_STATE_WEDGE; }

#ifdef __cplusplus
}
#endif
