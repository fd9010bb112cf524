// =============================================================================
// nrc_servo_gate_miter.sv : servo estimator against its gate_q reset mutant
// =============================================================================

module nrc_servo_gate_miter
  import nrc_pkg::*;
  import nrc_servo_pkg::*;
(
    input logic                             clk_i,
    input logic                             rst_ni,
    // front-end inputs
    input logic        [Lanes*AdcWidth-1:0] adc_data_i,
    input logic                             read_gate_i,
    input logic                             servo_gate_i,
    input logic                             dc_en_i,
    input logic        [               3:0] dc_shift_i,
    input logic                             agc_en_i,
    input logic        [      VgaWidth-1:0] vga_preset_i,
    input logic                             vga_load_i,
    input logic                             gain_err_valid_i,
    input logic signed [              15:0] gain_err_i,
    input logic                             tone_err_valid_i,
    input logic signed [              15:0] tone_err_i,
    // estimator inputs other than the sideband
    input xd_word_t                         xd_i,
    input cfg_t                             cfg_i,
    input logic                             tready_i
);

  // ===========================================================================
  // Front end
  // ===========================================================================
  // One front end feeds both copies. The DC-free word and the configuration
  // stay free inputs, which covers every value the top level can give them.
  adc_word_t                  word;
  xd_word_t                   unused_xd_word;
  logic signed [ DcWidth-1:0] unused_dc;
  logic        [VgaWidth-1:0] unused_vga_code;

  nrc_frontend u_frontend (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .adc_data_i      (adc_data_i),
      .read_gate_i     (read_gate_i),
      .servo_gate_i    (servo_gate_i),
      .dc_en_i         (dc_en_i),
      .dc_shift_i      (dc_shift_i),
      .agc_en_i        (agc_en_i),
      .vga_preset_i    (vga_preset_i),
      .vga_load_i      (vga_load_i),
      .gain_err_valid_i(gain_err_valid_i),
      .gain_err_i      (gain_err_i),
      .tone_err_valid_i(tone_err_valid_i),
      .tone_err_i      (tone_err_i),
      .word_o          (word),
      .xd_word_o       (unused_xd_word),
      .dc_o            (unused_dc),
      .vga_code_o      (unused_vga_code)
  );

  // ===========================================================================
  // Original and mutant
  // ===========================================================================
  logic          gold_rise;
  logic          gold_result;
  logic          gold_drop;
  logic          gold_tvalid;
  servo_result_t gold_tdata;
  logic          mutant_rise;
  logic          mutant_result;
  logic          mutant_drop;
  logic          mutant_tvalid;
  servo_result_t mutant_tdata;

  nrc_servo u_gold (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .sb_i        (word.sb),
      .xd_i        (xd_i),
      .cfg_i       (cfg_i),
      .servo_rise_o(gold_rise),
      .sv_result_o (gold_result),
      .sv_drop_o   (gold_drop),
      .tvalid_o    (gold_tvalid),
      .tready_i    (tready_i),
      .tdata_o     (gold_tdata)
  );

  nrc_servo_mutant u_mutant (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .sb_i        (word.sb),
      .xd_i        (xd_i),
      .cfg_i       (cfg_i),
      .servo_rise_o(mutant_rise),
      .sv_result_o (mutant_result),
      .sv_drop_o   (mutant_drop),
      .tvalid_o    (mutant_tvalid),
      .tready_i    (tready_i),
      .tdata_o     (mutant_tdata)
  );

  // ===========================================================================
  // Properties
  // ===========================================================================
  // The MAC and the output stage are cut away by the proof script. They are
  // the same modules in both copies, reset together, and nothing they drive
  // returns to the window logic, so equal inputs from reset give equal
  // results at the ports.
  logic rise_equal;
  logic stages_fed_equal;
  logic gate_equal;
  logic windows_equal;

  assign rise_equal = gold_rise == mutant_rise;

  assign stages_fed_equal = (u_gold.samples_q == u_mutant.samples_q) &&
                            (u_gold.ctl_q == u_mutant.ctl_q);

  // The two gate_q differ only from a reset to the first edge after it, and
  // then the front-end word register still holds its reset value, so the
  // sideband gate is low and neither copy sees a wedge start.
  assign gate_equal = (u_gold.gate_q == u_mutant.gate_q) ||
                      (!u_gold.gate_q && u_mutant.gate_q && !word.sb.servo_gate);

  // Inductive strengthening. Every other register agrees in the two copies.
  assign windows_equal = (u_gold.rise_q == u_mutant.rise_q) &&
                         (u_gold.wedge_q == u_mutant.wedge_q) &&
                         (u_gold.offset_q == u_mutant.offset_q) &&
                         (u_gold.plan_q == u_mutant.plan_q) &&
                         (u_gold.open_q == u_mutant.open_q);

`ifdef FORMAL

  // Reset in the first cycle, free afterwards
  logic first_cycle_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_cycle_q <= 1'b0;
  end

  always_comb begin
    if (first_cycle_q) begin
      assume (!rst_ni);
    end
    assert (rise_equal);
    assert (stages_fed_equal);
    assert (gate_equal);
    assert (windows_equal);
  end

`endif

endmodule
