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
  import "DPI-C" function int nrc_off_eq_tap(int i);
  import "DPI-C" function int nrc_off_status();
  import "DPI-C" function int nrc_off_nco_step();
  import "DPI-C" function int nrc_off_vga_dc();
  import "DPI-C" function int nrc_off_packets();
  import "DPI-C" function int nrc_off_bad_packets();
  import "DPI-C" function int nrc_off_zone_step(int z);
  import "DPI-C" function int nrc_off_zone_vga(int z);
  import "DPI-C" function int nrc_id_value();

  import "DPI-C" function int nrc_ctrl_zone_shift();
  import "DPI-C" function int nrc_ctrl_preset_mode_shift();
  import "DPI-C" function int nrc_ctrl_dc_en_shift();
  import "DPI-C" function int nrc_ctrl_postcoder_shift();
  import "DPI-C" function int nrc_target_f0_shift();
  import "DPI-C" function int nrc_target_f1_shift();
  import "DPI-C" function int nrc_target_f2_shift();
  import "DPI-C" function int nrc_target_f3_shift();
  import "DPI-C" function int nrc_target_u_shift();
  import "DPI-C" function int nrc_sync_ctrl_length_shift();
  import "DPI-C" function int nrc_sync_ctrl_tolerance_shift();
  import "DPI-C" function int nrc_sync_win_lo_shift();
  import "DPI-C" function int nrc_sync_win_hi_shift();
  import "DPI-C" function int nrc_dc_ctrl_shift_shift();
  import "DPI-C" function int nrc_vga_dc_dc_shift();

  // ===========================================================================
  // Verdict
  // ===========================================================================
  import "DPI-C" function void nrc_tb_begin(string name);
  import "DPI-C" function void nrc_tb_verdict();

  string test_name = "none";
  bit verdict_given = 1'b0;
  longint unsigned watchdog_cycles = 64'd3_000_000;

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
  `include "nrc_tests_edge.svh"
  `include "nrc_tests.svh"

endpackage
