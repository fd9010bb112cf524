// =============================================================================
// nrc_compactor_formal.sv : sample conservation harness for the compactor
// =============================================================================

`include "nrc_assert.svh"

module nrc_compactor_formal #(
    parameter int unsigned Lanes = 2,
    parameter int unsigned Width = 3,
    localparam int unsigned CountWidth = $clog2(Lanes + 1),
    localparam int unsigned LaneWidth = $clog2(Lanes)
) (
    input logic                             clk_i,
    input logic                             rst_ni,
    input logic [CountWidth-1:0]            in_count_i,
    input logic [     Lanes-1:0][Width-1:0] in_data_i,
    input logic                             pick_i,
    input logic [ LaneWidth-1:0]            pick_lane_i
);

  localparam int unsigned HeldWidth = $clog2(4 * Lanes);
  localparam logic [HeldWidth-1:0] LanesHeld = HeldWidth'(Lanes);

  // ===========================================================================
  // Design under proof
  // ===========================================================================
  logic                        out_valid;
  logic [Lanes-1:0][Width-1:0] out_data;

  nrc_compactor #(
      .Lanes(Lanes),
      .Width(Width)
  ) u_compactor (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_count_i (in_count_i),
      .in_data_i  (in_data_i),
      .out_valid_o(out_valid),
      .out_data_o (out_data)
  );

  // ===========================================================================
  // Sample count
  // ===========================================================================
  // held_q counts samples taken in earlier cycles and not yet seen at the
  // output, and held_now also removes the word delivered in this cycle.
  logic [HeldWidth-1:0] delivered;
  logic [HeldWidth-1:0] held_now;
  logic [HeldWidth-1:0] held_q;

  assign delivered = out_valid ? LanesHeld : '0;
  assign held_now  = held_q - delivered;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
    end else begin
      held_q <= held_now + HeldWidth'(in_count_i);
    end
  end

  // ===========================================================================
  // Tracked sample
  // ===========================================================================
  // One sample, chosen freely by the solver, is followed from input to output
  // by its position in the stream of held samples. Because the chosen sample
  // and every other value are free, a lost, repeated or reordered sample can
  // always be made to disagree with it.
  logic                 track_busy_q;
  logic [HeldWidth-1:0] track_position_q;
  logic [    Width-1:0] track_value_q;
  logic                 track_start;
  logic                 track_arrive;

  assign track_start  = !track_busy_q && pick_i && (CountWidth'(pick_lane_i) < in_count_i);
  assign track_arrive = track_busy_q && out_valid && (track_position_q < LanesHeld);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      track_busy_q     <= 1'b0;
      track_position_q <= '0;
    end else if (track_start) begin
      track_busy_q     <= 1'b1;
      track_position_q <= held_now + HeldWidth'(pick_lane_i);
    end else if (track_arrive) begin
      track_busy_q <= 1'b0;
    end else if (track_busy_q && out_valid) begin
      track_position_q <= track_position_q - LanesHeld;
    end
  end

  always_ff @(posedge clk_i) begin
    if (track_start) begin
      track_value_q <= in_data_i[pick_lane_i];
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================
  logic input_legal;
  logic no_empty_output;
  logic prompt_output;
  logic residue_bound;
  logic occupancy_bound;
  logic tracked_held;
  logic tracked_order;

  assign input_legal = in_count_i <= CountWidth'(Lanes);
  assign no_empty_output = held_q >= delivered;
  assign prompt_output = out_valid == (held_q >= LanesHeld);
  assign residue_bound = held_now <= HeldWidth'(Lanes - 1);
  assign occupancy_bound = held_now + HeldWidth'(in_count_i) <= HeldWidth'(2 * Lanes - 1);
  assign tracked_held = !track_busy_q || (track_position_q < held_q);

  assign tracked_order =
      !track_arrive || (out_data[track_position_q[LaneWidth-1:0]] == track_value_q);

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
    assume (input_legal);
    if (rst_ni) begin
      assert (no_empty_output);
      assert (prompt_output);
      assert (residue_bound);
      assert (occupancy_bound);
      assert (tracked_held);
      assert (tracked_order);
    end
  end

`else

  `NRC_ASSUME(InputLegal_M, input_legal)
  `NRC_ASSERT(NoEmptyOutput_A, no_empty_output)
  `NRC_ASSERT(PromptOutput_A, prompt_output)
  `NRC_ASSERT(ResidueBound_A, residue_bound)
  `NRC_ASSERT(OccupancyBound_A, occupancy_bound)
  `NRC_ASSERT(TrackedHeld_A, tracked_held)
  `NRC_ASSERT(TrackedOrder_A, tracked_order)

`endif

endmodule
