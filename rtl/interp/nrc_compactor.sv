// =============================================================================
// nrc_compactor.sv : packs prefix-lane words into dense words
// =============================================================================

`include "nrc_assert.svh"

module nrc_compactor #(
    parameter int unsigned Lanes = 8,
    parameter int unsigned Width = 7,
    localparam int unsigned CountWidth = $clog2(Lanes + 1),
    localparam int unsigned MergedDepth = 2 * Lanes - 1
) (
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  logic [CountWidth-1:0]            in_count_i,
    input  logic [     Lanes-1:0][Width-1:0] in_data_i,
    output logic                             out_valid_o,
    output logic [     Lanes-1:0][Width-1:0] out_data_o
);

  localparam int unsigned ResidueDepth = Lanes - 1;
  localparam int unsigned TotalWidth = $clog2(MergedDepth + 1);

  logic [ResidueDepth-1:0][Width-1:0] residue_d;
  logic [ResidueDepth-1:0][Width-1:0] residue_q;
  logic [  CountWidth-1:0]            residue_count_d;
  logic [  CountWidth-1:0]            residue_count_q;
  logic [ MergedDepth-1:0][Width-1:0] merged;
  logic [  TotalWidth-1:0]            total;
  logic                               emit;

  // ===========================================================================
  // Merge residue and input
  // ===========================================================================
  // Entries past the total hold stale lanes and are never emitted.
  always_comb begin
    for (int m = 0; m < MergedDepth; m++) begin
      if (m < ResidueDepth && m < int'(residue_count_q)) begin
        merged[m] = residue_q[m];
      end else if (m - int'(residue_count_q) < Lanes) begin
        merged[m] = in_data_i[m-int'(residue_count_q)];
      end else begin
        merged[m] = '0;
      end
    end
  end

  assign total = TotalWidth'(residue_count_q) + TotalWidth'(in_count_i);
  assign emit  = (total >= TotalWidth'(Lanes));

  // ===========================================================================
  // Residue
  // ===========================================================================
  always_comb begin
    for (int k = 0; k < ResidueDepth; k++) begin
      residue_d[k] = emit ? merged[Lanes+k] : merged[k];
    end
    residue_count_d = emit ? CountWidth'(total - TotalWidth'(Lanes)) : CountWidth'(total);
  end

  always_ff @(posedge clk_i) begin
    residue_q <= residue_d;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      residue_count_q <= '0;
    end else begin
      residue_count_q <= residue_count_d;
    end
  end

  // ===========================================================================
  // Dense output
  // ===========================================================================
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_o <= 1'b0;
    end else begin
      out_valid_o <= emit;
    end
  end

  always_ff @(posedge clk_i) begin
    if (emit) begin
      out_data_o <= merged[Lanes-1:0];
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `NRC_ASSERT_INIT(TwoLanesOrMore_A, Lanes >= 2)
  `NRC_ASSERT(InCountInRange_A, in_count_i <= CountWidth'(Lanes))
  `NRC_ASSERT(ResidueBelowWord_A, residue_count_q <= CountWidth'(ResidueDepth))
  `NRC_ASSERT(OccupancyBound_A, int'(residue_count_q) + int'(in_count_i) <= MergedDepth)

endmodule
