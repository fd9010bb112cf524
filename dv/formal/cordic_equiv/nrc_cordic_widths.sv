// =============================================================================
// nrc_cordic_widths.sv : CORDIC at each width the design instantiates
// =============================================================================

// The equivalence proof reads this file twice, the second time with the
// module name set to the renamed mutant copy.
`ifndef NRC_CORDIC_MODULE
`define NRC_CORDIC_MODULE nrc_cordic
`endif

module nrc_cordic_widths
  import nrc_pkg::*;
  import nrc_servo_pkg::CordicInWidth;
(
    input  logic                            clk_i,
    input  logic                            rst_ni,
    // servo burst magnitude
    input  logic                            servo_valid_i,
    input  logic signed [CordicInWidth-1:0] servo_x_i,
    input  logic signed [CordicInWidth-1:0] servo_y_i,
    input  logic        [   AngleWidth-1:0] servo_offset_i,
    output logic                            servo_valid_o,
    output logic        [CordicInWidth+1:0] servo_mag_o,
    output logic        [   AngleWidth-1:0] servo_angle_o,
    output logic        [   AngleWidth-1:0] servo_delta_o,
    // correlator magnitude and phase
    input  logic                            search_valid_i,
    input  logic signed [     MagWidth-1:0] search_x_i,
    input  logic signed [     MagWidth-1:0] search_y_i,
    input  logic        [   AngleWidth-1:0] search_offset_i,
    output logic                            search_valid_o,
    output logic        [     MagWidth+1:0] search_mag_o,
    output logic        [   AngleWidth-1:0] search_angle_o,
    output logic        [   AngleWidth-1:0] search_delta_o
);

  `NRC_CORDIC_MODULE #(
      .InWidth(CordicInWidth)
  ) u_servo (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .valid_i (servo_valid_i),
      .x_i     (servo_x_i),
      .y_i     (servo_y_i),
      .offset_i(servo_offset_i),
      .valid_o (servo_valid_o),
      .mag_o   (servo_mag_o),
      .angle_o (servo_angle_o),
      .delta_o (servo_delta_o)
  );

  `NRC_CORDIC_MODULE #(
      .InWidth(MagWidth)
  ) u_search (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .valid_i (search_valid_i),
      .x_i     (search_x_i),
      .y_i     (search_y_i),
      .offset_i(search_offset_i),
      .valid_o (search_valid_o),
      .mag_o   (search_mag_o),
      .angle_o (search_angle_o),
      .delta_o (search_delta_o)
  );

endmodule
