// =============================================================================
// nrc_servo_scale_check.sv : range of the servo scale operands
// =============================================================================

module nrc_servo_scale_check
  import nrc_pkg::*;
  import nrc_servo_pkg::*;
(
    input logic                       clk_i,
    input logic                       rst_ni,
    input logic                       end_valid_i,
    input end_tag_t                   end_tag_i,
    input logic signed [AccWidth-1:0] sum_a_i,
    input logic signed [AccWidth-1:0] sum_b_i,
    input logic                       tready_i
);

  logic          result;
  logic          drop;
  logic          tvalid;
  servo_result_t tdata;

  nrc_servo_out u_out (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .end_valid_i(end_valid_i),
      .end_tag_i  (end_tag_i),
      .sum_a_i    (sum_a_i),
      .sum_b_i    (sum_b_i),
      .result_o   (result),
      .drop_o     (drop),
      .tvalid_o   (tvalid),
      .tready_i   (tready_i),
      .tdata_o    (tdata)
  );

`ifdef FORMAL

  // Reset in the first cycle. One window ends a word at most, so the pending
  // queue never overflows.
  logic first_cycle_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_cycle_q <= 1'b0;
  end

  always_comb begin
    if (first_cycle_q) begin
      assume (!rst_ni);
    end
    assume (!(end_valid_i && u_out.pending_full));
    if (u_out.mag_valid) begin
      assert (u_out.scale_high >= 0);
      assert (u_out.scale_low >= 0);
    end
  end

`endif

endmodule
