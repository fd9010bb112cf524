// =============================================================================
// nrc_nco_formal.sv : NCO phase range harness
// =============================================================================

module nrc_nco_formal
  import nrc_pkg::*;
(
    input logic                        clk_i,
    input logic                        rst_ni,
    input sideband_t                   sb_i,
    input loop_state_e                 loop_i,
    input logic                        hold_i,
    input logic                        load_i,
    input logic        [StepWidth-1:0] load_phase_i,
    input logic        [StepWidth-1:0] load_step_i,
    input logic        [StepWidth-1:0] step_i,
    input logic        [StepWidth-1:0] flywheel_step_i
);

  // ===========================================================================
  // Design under proof
  // ===========================================================================
  nco_word_t                  nco;
  bit_index_t                 bit_count;
  logic       [StepWidth-1:0] step;

  nrc_nco u_nco (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .sb_i           (sb_i),
      .loop_i         (loop_i),
      .hold_i         (hold_i),
      .load_i         (load_i),
      .load_phase_i   (load_phase_i),
      .load_step_i    (load_step_i),
      .step_i         (step_i),
      .flywheel_step_i(flywheel_step_i),
      .nco_o          (nco),
      .bit_count_o    (bit_count),
      .step_o         (step)
  );

  nrc_nco_checker u_checker (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .hold_i          (hold_i),
      .load_i          (load_i),
      .load_phase_i    (load_phase_i),
      .step_i          (step_i),
      .flywheel_step_i (flywheel_step_i),
      .running_i       (u_nco.running_q),
      .phase_i         (u_nco.phase_q),
      .step_held_i     (u_nco.step_q),
      .load_step_held_i(u_nco.load_step_q),
      .count_i         (u_nco.count)
  );

  // Reset in the first cycle, free afterwards
  logic first_cycle_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_cycle_q <= 1'b0;
  end

  always_comb begin
    if (first_cycle_q) begin
      assume (!rst_ni);
    end
  end

endmodule
