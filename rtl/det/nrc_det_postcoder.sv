// =============================================================================
// nrc_det_postcoder.sv : NRZ bits to data bits, output register
// =============================================================================

`include "nrc_assert.svh"

module nrc_det_postcoder
  import nrc_pkg::*;
(
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  postcoder_e             mode_i,
    input  logic                   in_valid_i,
    input  logic       [Lanes-1:0] bits_i,
    input  eq_sample_t [Lanes-1:0] sample_i,
    output logic                   out_valid_o,
    output det_word_t              out_o
);

  // ===========================================================================
  // Bit history
  // ===========================================================================
  // history[l + 2] is lane l, history[1] and history[0] the last two bits of
  // the previous word
  logic             last_q;
  logic             before_q;
  logic [Lanes+1:0] history;
  logic [Lanes-1:0] data;

  assign history = {bits_i, last_q, before_q};

  always_comb begin
    for (int l = 0; l < Lanes; l++) begin
      unique case (mode_i)
        PostD1:  data[l] = bits_i[l] ^ history[l+1];
        PostD2:  data[l] = bits_i[l] ^ history[l];
        default: data[l] = bits_i[l];
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_q   <= 1'b0;
      before_q <= 1'b0;
    end else if (in_valid_i) begin
      last_q   <= bits_i[Lanes-1];
      before_q <= bits_i[Lanes-2];
    end
  end

  // ===========================================================================
  // Output register
  // ===========================================================================
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_o <= 1'b0;
      out_o       <= '0;
    end else begin
      out_valid_o <= in_valid_i;
      if (in_valid_i) begin
        out_o.data   <= data;
        out_o.sample <= sample_i;
      end
    end
  end

  `NRC_ASSERT(HistoryKnown_A, !$isunknown({last_q, before_q}))

endmodule
