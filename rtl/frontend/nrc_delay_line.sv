// =============================================================================
// nrc_delay_line.sv : word delay ahead of the interpolator
// =============================================================================

`include "nrc_assert.svh"

module nrc_delay_line
  import nrc_pkg::*;
#(
    parameter int unsigned TagWidth = 1
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    // captured word w and its tag in cycle c_w, its estimate dc_w in c_w+2
    input  adc_word_t                    word_i,
    input  logic        [  TagWidth-1:0] tag_i,
    input  logic signed [   DcWidth-1:0] dc_i,
    // attempt start on the captured word and the zone delay
    input  logic                         start_i,
    input  logic        [DelayWidth-1:0] delay_i,
    // word of slot t in cycle c_t, its estimate in c_t+2
    output adc_word_t                    word_o,
    output logic        [  TagWidth-1:0] tag_o,
    output logic signed [   DcWidth-1:0] dc_o,
    output logic        [DelayWidth-1:0] delay_o
);

  localparam int unsigned Entries = DelayMax;
  localparam int unsigned RunWidth = $clog2(Entries + 1);

  typedef logic [DelayWidth-1:0] delay_t;

  typedef struct packed {
    adc_word_t           word;
    logic [TagWidth-1:0] tag;
  } entry_t;

  // ===========================================================================
  // Word and estimate history
  // ===========================================================================
  entry_t                    entry_q[Entries];
  logic signed [DcWidth-1:0] dc_q   [Entries];
  entry_t                    live;

  assign live = '{word: word_i, tag: tag_i};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int k = 0; k < Entries; k++) begin
        entry_q[k] <= '0;
        dc_q[k]    <= '0;
      end
    end else begin
      entry_q[0] <= live;
      dc_q[0]    <= dc_i;
      for (int k = 1; k < Entries; k++) begin
        entry_q[k] <= entry_q[k-1];
        dc_q[k]    <= dc_q[k-1];
      end
    end
  end

  function automatic entry_t entry_at(delay_t delay, entry_t now, entry_t past[Entries]);
    if (delay == '0) begin
      return now;
    end
    return past[delay-1'b1];
  endfunction

  // ===========================================================================
  // Delay in use
  // ===========================================================================
  // A start may change the delay only after 12 words with the read gate low,
  // so every word that is repeated or skipped lies outside a sector.
  logic   [RunWidth-1:0] low_run_q;
  delay_t                zone_delay_q;
  delay_t                zone_delay_next;
  delay_t                delay_q;
  delay_t                delay_now;
  delay_t                dc_delay_1_q;
  delay_t                dc_delay_2_q;
  logic                  quiet;
  logic                  change;

  assign zone_delay_next = (delay_i > delay_t'(DelayMax)) ? delay_t'(DelayMax) : delay_i;
  assign quiet           = (low_run_q == RunWidth'(Entries));
  assign change          = start_i && quiet && (zone_delay_q != delay_q);
  assign delay_now       = change ? zone_delay_q : delay_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      low_run_q    <= '0;
      zone_delay_q <= '0;
      delay_q      <= '0;
      dc_delay_1_q <= '0;
      dc_delay_2_q <= '0;
    end else begin
      if (word_i.sb.read_gate) begin
        low_run_q <= '0;
      end else if (!quiet) begin
        low_run_q <= low_run_q + 1'b1;
      end
      zone_delay_q <= zone_delay_next;
      delay_q      <= delay_now;
      dc_delay_1_q <= delay_now;
      dc_delay_2_q <= dc_delay_1_q;
    end
  end

  // ===========================================================================
  // Slot outputs
  // ===========================================================================
  // The word at delay d of the next cycle is the one at d - 1 now, so both
  // candidate words are picked a cycle ahead and registered. Only a delay
  // of zero passes the captured word through, which keeps the line's select
  // off the path from the slot word to the NCO. The start drives the final
  // select alone.
  entry_t held_next;
  entry_t zone_next;
  entry_t kept_d;
  entry_t moved_d;
  entry_t kept_q;
  entry_t moved_q;
  logic   kept_live_q;
  logic   moved_live_q;
  entry_t kept;
  entry_t moved;
  entry_t slot;

  function automatic entry_t entry_next(delay_t delay, entry_t now, entry_t past[Entries]);
    if (delay <= delay_t'(1)) begin
      return now;
    end
    return past[delay-delay_t'(2)];
  endfunction

  assign held_next = entry_next(delay_q, live, entry_q);
  assign zone_next = entry_next(zone_delay_q, live, entry_q);
  assign kept_d    = change ? zone_next : held_next;
  assign moved_d   = entry_next(zone_delay_next, live, entry_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      kept_q       <= '0;
      moved_q      <= '0;
      kept_live_q  <= 1'b1;
      moved_live_q <= 1'b1;
    end else begin
      kept_q       <= kept_d;
      moved_q      <= moved_d;
      kept_live_q  <= (delay_now == '0);
      moved_live_q <= (zone_delay_next == '0);
    end
  end

  assign kept  = kept_live_q ? live : kept_q;
  assign moved = moved_live_q ? live : moved_q;
  assign slot  = change ? moved : kept;

  assign word_o  = slot.word;
  assign tag_o   = slot.tag;
  assign dc_o    = (dc_delay_2_q == '0) ? dc_i : dc_q[dc_delay_2_q-1'b1];
  assign delay_o = delay_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  logic line_quiet;

  always_comb begin
    line_quiet = 1'b1;
    for (int k = 0; k < Entries; k++) begin
      if ((k < int'(delay_q)) && entry_q[k].word.sb.read_gate) begin
        line_quiet = 1'b0;
      end
    end
  end

  `NRC_ASSERT(DelayInRange_A, delay_q <= delay_t'(DelayMax))
  `NRC_ASSERT(ZoneDelayInRange_A, zone_delay_q <= delay_t'(DelayMax))
  `NRC_ASSERT(ChangeOnlyWhenLineQuiet_A, !change || line_quiet)
  `NRC_ASSERT(ChangeOnlyAtStart_A, (delay_now != delay_q) |-> start_i)
  `NRC_ASSERT(KeptAtDelay_A, kept == entry_at(delay_q, live, entry_q))
  `NRC_ASSERT(MovedAtZoneDelay_A, moved == entry_at(zone_delay_q, live, entry_q))
  `NRC_COVER(DelayGrows_C, change && (zone_delay_q > delay_q))
  `NRC_COVER(DelayShrinks_C, change && (zone_delay_q < delay_q))

endmodule
