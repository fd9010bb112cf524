// =============================================================================
// nrc_sync_search.sv : sync mark correlator, eight offsets a word
// =============================================================================

`include "nrc_assert.svh"

module nrc_sync_search
  import nrc_pkg::*;
#(
    parameter int unsigned TagWidth      = 1,
    parameter int unsigned OffsetWidth   = WinWidth + 1,
    parameter int unsigned DistanceWidth = 8
) (
    input  logic                                             clk_i,
    input  logic                                             rst_ni,
    // detector word and its position
    input  logic                                             in_valid_i,
    input  det_word_t                                        in_i,
    input  nrc_framer_pkg::frame_index_t                     position_i,
    input  nrc_framer_pkg::frame_index_t                     nco_count_i,
    input  logic                         [     TagWidth-1:0] tag_i,
    // attempt that owns the word
    input  logic                         [    SyncWidth-1:0] pattern_i,
    input  logic                         [              5:0] length_i,
    input  logic                         [              5:0] tolerance_i,
    input  nrc_framer_pkg::frame_index_t                     start_i,
    input  logic                                             found_known_i,
    input  nrc_framer_pkg::frame_index_t                     found_i,
    input  logic                         [  OffsetWidth-1:0] data_lo_i,
    input  logic                         [  OffsetWidth-1:0] data_hi_i,
    input  logic                                             end_known_i,
    input  nrc_framer_pkg::frame_index_t                     end_i,
    input  logic                                             lock_known_i,
    input  nrc_framer_pkg::frame_index_t                     lock_i,
    // same word two cycles later
    output logic                                             out_valid_o,
    output det_word_t                                        out_o,
    output nrc_framer_pkg::frame_index_t                     position_o,
    output logic                         [     TagWidth-1:0] tag_o,
    output logic                         [        Lanes-1:0] mark_end_o,
    output logic                                             window_closed_o,
    output logic                         [DistanceWidth-1:0] end_distance_o,
    output logic                         [DistanceWidth-1:0] lock_distance_o,
    output logic                         [DistanceWidth-1:0] nco_distance_o
);

  localparam int unsigned HistoryWidth = SyncWidth - 1;
  localparam int unsigned StreamWidth = HistoryWidth + Lanes;
  localparam int unsigned Groups = SyncWidth / 8;
  localparam int unsigned GroupCountWidth = 4;
  localparam int unsigned MismatchWidth = 6;
  localparam int unsigned RelWidth = OffsetWidth + 3;
  localparam int RelLimit = 2 ** (OffsetWidth + 1);
  localparam int DistanceMax = 2 ** DistanceWidth - 1;

  function automatic logic [GroupCountWidth-1:0] popcount8(logic [7:0] bits);
    logic [GroupCountWidth-1:0] sum;
    sum = '0;
    for (int i = 0; i < 8; i++) begin
      sum = sum + GroupCountWidth'(bits[i]);
    end
    return sum;
  endfunction

  // Large offsets only need to stay beyond every window bound
  function automatic logic signed [RelWidth-1:0] clamp_offset(nrc_framer_pkg::frame_index_t diff);
    int value;
    value = int'(signed'(diff));
    if (value > RelLimit) begin
      return RelWidth'(RelLimit);
    end else if (value < -RelLimit) begin
      return -RelWidth'(RelLimit);
    end
    return value[RelWidth-1:0];
  endfunction

  function automatic logic [DistanceWidth-1:0] clamp_distance(nrc_framer_pkg::frame_index_t diff);
    int value;
    value = int'(signed'(diff));
    if (value <= 0) begin
      return '0;
    end else if (value >= DistanceMax) begin
      return '1;
    end
    return diff[DistanceWidth-1:0];
  endfunction

  // ===========================================================================
  // Stage A: compare and partial counts
  // ===========================================================================
  logic [HistoryWidth-1:0] history_q;
  logic [ StreamWidth-1:0] stream;
  logic [   SyncWidth-1:0] mask;
  logic [Lanes-1:0][Groups-1:0][GroupCountWidth-1:0] counts;

  // stream[0] is the newest bit (lane 7), stream[8] the newest bit of history
  always_comb begin
    stream[StreamWidth-1:Lanes] = history_q;
    for (int k = 0; k < Lanes; k++) begin
      stream[Lanes-1-k] = in_i.data[k];
    end
  end

  assign mask = (length_i >= 6'(SyncWidth)) ? '1 : ((SyncWidth'(1) << length_i) - 1'b1);

  // Lane k ends a mark at bit X + k, so pattern bit i meets stream[7 - k + i]
  always_comb begin
    for (int k = 0; k < Lanes; k++) begin
      logic [SyncWidth-1:0] diff;
      diff = (stream[Lanes-1-k+:SyncWidth] ^ pattern_i) & mask;
      for (int g = 0; g < Groups; g++) begin
        counts[k][g] = popcount8(diff[8*g+:8]);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      history_q <= '0;
    end else if (in_valid_i) begin
      history_q <= stream[HistoryWidth-1:0];
    end
  end

  logic                                                                              a_valid_q;
  det_word_t                                                                         a_word_q;
  nrc_framer_pkg::frame_index_t                                                      a_position_q;
  logic                         [     TagWidth-1:0]                                  a_tag_q;
  logic                         [        Lanes-1:0][Groups-1:0][GroupCountWidth-1:0] a_counts_q;
  logic                         [              5:0]                                  a_tolerance_q;
  logic signed                  [     RelWidth-1:0]                                  a_offset_q;
  logic signed                  [     RelWidth-1:0]                                  a_found_q;
  logic                         [              5:0]                                  a_length_q;
  logic                         [  OffsetWidth-1:0]                                  a_data_lo_q;
  logic                         [  OffsetWidth-1:0]                                  a_data_hi_q;
  logic                         [DistanceWidth-1:0]                                  a_end_q;
  logic                         [DistanceWidth-1:0]                                  a_lock_q;
  logic                         [DistanceWidth-1:0]                                  a_nco_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a_valid_q <= 1'b0;
    end else begin
      a_valid_q <= in_valid_i;
    end
  end

  nrc_framer_pkg::frame_index_t mark_floor;
  assign mark_floor = found_i + nrc_framer_pkg::frame_index_t'(nrc_framer_pkg::MarkGuard);

  always_ff @(posedge clk_i) begin
    a_word_q      <= in_i;
    a_position_q  <= position_i;
    a_tag_q       <= tag_i;
    a_counts_q    <= counts;
    a_tolerance_q <= tolerance_i;
    a_offset_q    <= clamp_offset(position_i - start_i);
    a_found_q     <= found_known_i ? clamp_offset(position_i - mark_floor) : -RelWidth'(RelLimit);
    a_length_q    <= length_i;
    a_data_lo_q   <= data_lo_i;
    a_data_hi_q   <= data_hi_i;
    a_end_q       <= end_known_i ? clamp_distance(end_i - position_i) : '1;
    a_lock_q      <= lock_known_i ? clamp_distance(lock_i - position_i) : '1;
    a_nco_q       <= clamp_distance(nco_count_i - position_i);
  end

  // ===========================================================================
  // Stage B: totals, window and end of attempt
  // ===========================================================================
  logic        [   Lanes-1:0] mark_end;
  logic signed [RelWidth-1:0] last_offset;
  logic                       window_closed;

  // Offsets are data starts (D - B) so that both bounds stay unsigned. A mark
  // counts only from MarkGuard bits after the found index on, and none counts
  // before that index is known.
  always_comb begin
    for (int k = 0; k < Lanes; k++) begin
      logic [MismatchWidth-1:0] mismatches;
      logic signed [RelWidth-1:0] data_offset;
      logic match;
      logic in_window;
      logic after_found;
      logic before_end;
      mismatches = '0;
      for (int g = 0; g < Groups; g++) begin
        mismatches = mismatches + MismatchWidth'(a_counts_q[k][g]);
      end
      match = mismatches <= a_tolerance_q;
      data_offset = a_offset_q + RelWidth'(k + 1);
      in_window   = (data_offset >= signed'(RelWidth'(a_data_lo_q))) &&
                    (data_offset <= signed'(RelWidth'(a_data_hi_q)));
      after_found = (a_found_q + RelWidth'(k + 1)) >= signed'(RelWidth'(a_length_q));
      before_end = DistanceWidth'(k) < a_end_q;
      mark_end[k] = match && in_window && after_found && before_end;
    end
    last_offset   = a_offset_q + RelWidth'(Lanes);
    window_closed = last_offset >= signed'(RelWidth'(a_data_hi_q));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_o <= 1'b0;
    end else begin
      out_valid_o <= a_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    out_o           <= a_word_q;
    position_o      <= a_position_q;
    tag_o           <= a_tag_q;
    mark_end_o      <= mark_end;
    window_closed_o <= window_closed;
    end_distance_o  <= a_end_q;
    lock_distance_o <= a_lock_q;
    nco_distance_o  <= a_nco_q;
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `NRC_ASSERT(PositionAdvancesByWord_A, position_i == $past(position_i) + ($past(in_valid_i)
              ? nrc_framer_pkg::FrameIndexWidth'(Lanes) : nrc_framer_pkg::FrameIndexWidth'(0)))

endmodule
