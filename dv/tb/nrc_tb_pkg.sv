// =============================================================================
// nrc_tb_pkg.sv : classes of the top-level testbench
// =============================================================================

package nrc_tb_pkg;

  import nrc_pkg::Lanes;
  import nrc_model_pkg::*;
  import nrc_channel_pkg::*;

  // ===========================================================================
  // Register offsets and fields from the C header
  // ===========================================================================
  import "DPI-C" function int nrc_off_id();
  import "DPI-C" function int nrc_off_ctrl();
  import "DPI-C" function int nrc_off_phase_preset();
  import "DPI-C" function int nrc_off_dc_ctrl();
  import "DPI-C" function int nrc_off_target();
  import "DPI-C" function int nrc_off_sync_pattern();
  import "DPI-C" function int nrc_off_sync_ctrl();
  import "DPI-C" function int nrc_off_sync_win();
  import "DPI-C" function int nrc_off_sector_bits();
  import "DPI-C" function int nrc_off_split_bits();
  import "DPI-C" function int nrc_off_acq_bits();
  import "DPI-C" function int nrc_off_pre_timeout();
  import "DPI-C" function int nrc_off_agc_gain();
  import "DPI-C" function int nrc_off_lock_words();
  import "DPI-C" function int nrc_off_lock_thresh();
  import "DPI-C" function int nrc_off_phase_adj();
  import "DPI-C" function int nrc_off_eq_tap(int i);
  import "DPI-C" function int nrc_off_freq_tol();
  import "DPI-C" function int nrc_off_eq_ctrl();
  import "DPI-C" function int nrc_off_status();
  import "DPI-C" function int nrc_off_nco_step();
  import "DPI-C" function int nrc_off_vga_dc();
  import "DPI-C" function int nrc_off_freq_int();
  import "DPI-C" function int nrc_off_packets();
  import "DPI-C" function int nrc_off_bad_packets();
  import "DPI-C" function int nrc_off_load_phase();
  import "DPI-C" function int nrc_off_load_mag();
  import "DPI-C" function int nrc_off_irq_status();
  import "DPI-C" function int nrc_off_irq_enable();
  import "DPI-C" function int nrc_off_cause_count(int c);
  import "DPI-C" function int nrc_off_zone_step(int z);
  import "DPI-C" function int nrc_off_zone_cfg(int z);
  import "DPI-C" function int nrc_off_zone_tone(int z);
  import "DPI-C" function int nrc_off_zone_acq(int z);
  import "DPI-C" function int nrc_off_zone_trk(int z);
  import "DPI-C" function int nrc_off_zone_thresh(int z);
  import "DPI-C" function int nrc_off_zone_target(int z);
  import "DPI-C" function int nrc_id_value();
  import "DPI-C" function int nrc_off_sv_ctrl();
  import "DPI-C" function int nrc_off_sv_drops();
  import "DPI-C" function int nrc_off_sv_mark(int k);
  import "DPI-C" function int nrc_off_sv_burst(int k);
  import "DPI-C" function int nrc_off_sv_period();
  import "DPI-C" function int nrc_off_sv_phase_k();
  import "DPI-C" function int nrc_off_sv_burst_k();
  import "DPI-C" function int nrc_off_sv_weight(int n);
  import "DPI-C" function int nrc_off_sv_template(int n);
  import "DPI-C" function int nrc_sv_mark_count();
  import "DPI-C" function int nrc_sv_burst_count();
  import "DPI-C" function int nrc_sv_weight_count();
  import "DPI-C" function int nrc_cause_count_first();
  import "DPI-C" function int nrc_cause_count_last();

  import "DPI-C" function int nrc_ctrl_zone_shift();
  import "DPI-C" function int nrc_ctrl_preset_mode_shift();
  import "DPI-C" function int nrc_ctrl_preset_on_read_shift();
  import "DPI-C" function int nrc_ctrl_dc_en_shift();
  import "DPI-C" function int nrc_ctrl_agc_en_shift();
  import "DPI-C" function int nrc_ctrl_adapt_en_shift();
  import "DPI-C" function int nrc_ctrl_postcoder_shift();
  import "DPI-C" function int nrc_dc_ctrl_shift_shift();
  import "DPI-C" function int nrc_target_f0_shift();
  import "DPI-C" function int nrc_target_f1_shift();
  import "DPI-C" function int nrc_target_f2_shift();
  import "DPI-C" function int nrc_target_f3_shift();
  import "DPI-C" function int nrc_target_u_shift();
  import "DPI-C" function int nrc_sync_ctrl_length_shift();
  import "DPI-C" function int nrc_sync_ctrl_tolerance_shift();
  import "DPI-C" function int nrc_sync_win_lo_shift();
  import "DPI-C" function int nrc_sync_win_hi_shift();
  import "DPI-C" function int nrc_agc_gain_kg_shift();
  import "DPI-C" function int nrc_agc_gain_eg_shift();
  import "DPI-C" function int nrc_agc_gain_kt_shift();
  import "DPI-C" function int nrc_agc_gain_et_shift();
  import "DPI-C" function int nrc_status_attempt_shift();
  import "DPI-C" function int nrc_status_packet_shift();
  import "DPI-C" function int nrc_status_hold_shift();
  import "DPI-C" function int nrc_status_acq_state_shift();
  import "DPI-C" function int nrc_status_freq_valid_shift();
  import "DPI-C" function int nrc_status_load_held_shift();
  import "DPI-C" function int nrc_status_load_refined_shift();
  import "DPI-C" function int nrc_status_delay_shift();
  import "DPI-C" function int nrc_vga_dc_vga_shift();
  import "DPI-C" function int nrc_vga_dc_dc_shift();
  import "DPI-C" function int nrc_zone_cfg_vga_shift();
  import "DPI-C" function int nrc_zone_cfg_win32_shift();
  import "DPI-C" function int nrc_zone_cfg_win_count_shift();
  import "DPI-C" function int nrc_zone_cfg_res_count_shift();
  import "DPI-C" function int nrc_zone_cfg_delay_shift();
  import "DPI-C" function int nrc_zone_cfg_refine_shift();
  import "DPI-C" function int nrc_zone_acq_kp_shift();
  import "DPI-C" function int nrc_zone_acq_ep_shift();
  import "DPI-C" function int nrc_zone_acq_ki_shift();
  import "DPI-C" function int nrc_zone_acq_ei_shift();
  import "DPI-C" function int nrc_zone_trk_kp_shift();
  import "DPI-C" function int nrc_zone_trk_ep_shift();
  import "DPI-C" function int nrc_zone_trk_ki_shift();
  import "DPI-C" function int nrc_zone_trk_ei_shift();
  import "DPI-C" function int nrc_irq_packet_shift();
  import "DPI-C" function int nrc_irq_bad_shift();
  import "DPI-C" function int nrc_irq_overflow_shift();
  import "DPI-C" function int nrc_irq_lock_shift();
  import "DPI-C" function int nrc_irq_sv_result_shift();
  import "DPI-C" function int nrc_irq_sv_drop_shift();
  import "DPI-C" function int nrc_eq_ctrl_main_shift();
  import "DPI-C" function int nrc_eq_ctrl_step_shift();
  import "DPI-C" function int nrc_sv_ctrl_en_shift();
  import "DPI-C" function int nrc_sv_ctrl_swap_shift();
  import "DPI-C" function int nrc_sv_ctrl_active_shift();
  import "DPI-C" function int nrc_sv_ctrl_drop_shift();
  import "DPI-C" function int nrc_sv_mark_start_shift();
  import "DPI-C" function int nrc_sv_mark_length_shift();
  import "DPI-C" function int nrc_sv_burst_start_shift();
  import "DPI-C" function int nrc_sv_burst_length_shift();
  import "DPI-C" function int nrc_sv_template_ti_shift();
  import "DPI-C" function int nrc_sv_template_tq_shift();

  import "DPI-C" function int nrc_zone_cfg_win_count_mask();
  import "DPI-C" function int nrc_zone_cfg_res_count_mask();
  import "DPI-C" function int nrc_zone_cfg_delay_mask();
  import "DPI-C" function int nrc_zone_cfg_refine_mask();
  import "DPI-C" function int nrc_freq_tol_value_mask();
  import "DPI-C" function int nrc_eq_ctrl_main_mask();
  import "DPI-C" function int nrc_eq_ctrl_step_mask();
  import "DPI-C" function int nrc_status_load_held_mask();
  import "DPI-C" function int nrc_status_load_refined_mask();
  import "DPI-C" function int nrc_status_delay_mask();
  import "DPI-C" function int nrc_sv_ctrl_en_mask();
  import "DPI-C" function int nrc_sv_ctrl_swap_mask();
  import "DPI-C" function int nrc_sv_ctrl_active_mask();
  import "DPI-C" function int nrc_sv_ctrl_drop_mask();
  import "DPI-C" function int nrc_sv_drops_value_mask();
  import "DPI-C" function int nrc_sv_mark_start_mask();
  import "DPI-C" function int nrc_sv_mark_length_mask();
  import "DPI-C" function int nrc_sv_burst_start_mask();
  import "DPI-C" function int nrc_sv_burst_length_mask();
  import "DPI-C" function int nrc_sv_period_value_mask();
  import "DPI-C" function int nrc_sv_phase_k_value_mask();
  import "DPI-C" function int nrc_sv_burst_k_value_mask();
  import "DPI-C" function int nrc_sv_weight_value_mask();
  import "DPI-C" function int nrc_sv_template_ti_mask();
  import "DPI-C" function int nrc_sv_template_tq_mask();
  import "DPI-C" function int nrc_irq_all_mask();
  import "DPI-C" function int nrc_cause_count_value_mask();

  import "DPI-C" function int nrc_acq_state_idle();
  import "DPI-C" function int nrc_acq_state_preset();
  import "DPI-C" function int nrc_acq_state_search();
  import "DPI-C" function int nrc_acq_state_load();
  import "DPI-C" function int nrc_acq_state_acquire();
  import "DPI-C" function int nrc_acq_state_track();
  import "DPI-C" function int nrc_acq_state_wedge();

  // ===========================================================================
  // Verdict
  // ===========================================================================
  import "DPI-C" function void nrc_tb_begin(string name);
  import "DPI-C" function void nrc_tb_verdict();

  string test_name = "none";
  bit verdict_given = 1'b0;
  longint unsigned watchdog_cycles = 64'd3_000_000;

  // irq_o may rise only in tests that enable interrupts
  bit irq_allowed = 1'b0;

  function automatic void fail_test(string reason);
    if (!verdict_given) begin
      verdict_given = 1'b1;
      nrc_tb_verdict();
      $display("TEST FAILED %s: %s", test_name, reason);
    end
    $fatal(1, "%s", reason);
  endfunction

  function automatic void pass_test();
    verdict_given = 1'b1;
    nrc_tb_verdict();
    $display("TEST PASSED %s", test_name);
    $finish;
  endfunction

  // ===========================================================================
  // Shared types
  // ===========================================================================
  localparam int LatencyLimit = 64;
  localparam int QuietWords = 150;
  localparam int StartSpacing = 8;

  // Delivered beat and the word whose capture edge accepted it
  typedef struct {
    logic [63:0] data;
    logic [7:0]  keep;
    bit          last;
    bit          sop;
    bit          bad;
    logic [2:0]  cause;
    longint      word;
  } nrc_dut_beat_t;

  typedef enum int {
    ReadyHigh,
    ReadyRandom,
    ReadyBursts,
    ReadyLow
  } nrc_ready_mode_e;

  typedef enum int {
    ExpectGood,
    ExpectReadEarly,
    ExpectServoEarly,
    ExpectSyncMiss,
    ExpectNoPreamble,
    ExpectLossOfLock,
    ExpectOverflow,
    ExpectAny
  } nrc_expect_e;

  `include "nrc_apb_driver.svh"
  `include "nrc_axis_agent.svh"
  `include "nrc_word_source.svh"
  `include "nrc_scoreboard.svh"
  `include "nrc_env.svh"
  `include "nrc_test_base.svh"
  `include "nrc_tests_reset.svh"
  `include "nrc_tests_flow.svh"
  `include "nrc_tests_loop.svh"
  `include "nrc_tests_edge.svh"
  `include "nrc_tests_servo.svh"
  `include "nrc_tests_diag.svh"
  `include "nrc_tests_acq.svh"
  `include "nrc_tests_restart.svh"
  `include "nrc_tests_order.svh"
  `include "nrc_tests_refine.svh"
  `include "nrc_tests_hold.svh"
  `include "nrc_tests_ber.svh"
  `include "nrc_tests_regs.svh"
  `include "nrc_tests_limits.svh"
  `include "nrc_tests_pullin.svh"
  `include "nrc_tests_guard.svh"
  `include "nrc_tests.svh"

endpackage
