// =============================================================================
// nrc_acq_queue.sv : in-order event queue to the framer
// =============================================================================

`include "nrc_assert.svh"

module nrc_acq_queue
  import nrc_pkg::*;
#(
    parameter  int unsigned Depth      = 16,
    parameter  int unsigned Ports      = 3,
    localparam int unsigned LevelWidth = $clog2(Depth + 1),
    localparam int unsigned PushWidth  = $clog2(Ports + 1)
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    // events 0 to push_count_i - 1 of one word, in order
    input  logic       [ PushWidth-1:0] push_count_i,
    input  seq_event_t [     Ports-1:0] event_i,
    // head
    input  logic                        pop_i,
    output seq_event_t                  event_o,
    output logic                        empty_o,
    output logic       [LevelWidth-1:0] count_o
);

  localparam int unsigned PtrWidth = $clog2(Depth);

  typedef logic [PtrWidth-1:0] ptr_t;

  seq_event_t [     Depth-1:0] entry_q;
  ptr_t                        write_q;
  ptr_t                        read_q;
  logic       [LevelWidth-1:0] count_q;
  logic                        pop;

  assign pop = pop_i && !empty_o;

  // Storage is not reset, only entries below the count are read
  always_ff @(posedge clk_i) begin
    for (int port = 0; port < Ports; port++) begin
      if (PushWidth'(port) < push_count_i) begin
        entry_q[write_q+ptr_t'(port)] <= event_i[port];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_q <= '0;
      read_q  <= '0;
      count_q <= '0;
    end else begin
      write_q <= write_q + ptr_t'(push_count_i);
      if (pop) begin
        read_q <= read_q + 1'b1;
      end
      count_q <= count_q + LevelWidth'(push_count_i) - LevelWidth'(pop);
    end
  end

  assign event_o = entry_q[read_q];
  assign empty_o = (count_q == '0);
  assign count_o = count_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `NRC_ASSERT_INIT(DepthPowerOfTwo_A, Depth == (1 << PtrWidth))
  `NRC_ASSERT(NoOverflow_A,
              (count_q + LevelWidth'(push_count_i)) <= LevelWidth'(Depth) + LevelWidth'(pop))
  `NRC_ASSERT(NoPopWhenEmpty_A, !(pop_i && empty_o))
  `NRC_ASSERT(CountInRange_A, count_q <= LevelWidth'(Depth))

endmodule
