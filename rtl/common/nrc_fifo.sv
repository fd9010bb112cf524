// =============================================================================
// nrc_fifo.sv : synchronous first-in first-out queue
// =============================================================================

`include "nrc_assert.svh"

module nrc_fifo #(
    parameter int unsigned Width = 8,
    parameter int unsigned Depth = 4,
    localparam int unsigned PtrWidth = (Depth > 1) ? $clog2(Depth) : 1,
    localparam int unsigned CntWidth = $clog2(Depth + 1)
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic                push_i,
    input  logic [   Width-1:0] data_i,
    input  logic                pop_i,
    output logic [   Width-1:0] data_o,
    output logic                empty_o,
    output logic                full_o,
    output logic [CntWidth-1:0] count_o
);

  logic [Depth-1:0][Width-1:0] mem_q;
  logic [PtrWidth-1:0] wr_ptr_q;
  logic [PtrWidth-1:0] rd_ptr_q;
  logic [CntWidth-1:0] count_q;
  logic do_push;
  logic do_pop;

  assign do_push = push_i && !full_o;
  assign do_pop  = pop_i && !empty_o;

  // Storage is not reset; only valid entries are ever read
  always_ff @(posedge clk_i) begin
    if (do_push) begin
      mem_q[wr_ptr_q] <= data_i;
    end
  end

  // Pointers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
    end else begin
      if (do_push) begin
        wr_ptr_q <= (wr_ptr_q == PtrWidth'(Depth - 1)) ? '0 : wr_ptr_q + 1'b1;
      end
      if (do_pop) begin
        rd_ptr_q <= (rd_ptr_q == PtrWidth'(Depth - 1)) ? '0 : rd_ptr_q + 1'b1;
      end
      count_q <= count_q + CntWidth'(do_push) - CntWidth'(do_pop);
    end
  end

  assign data_o  = mem_q[rd_ptr_q];
  assign empty_o = (count_q == '0);
  assign full_o  = (count_q == CntWidth'(Depth));
  assign count_o = count_q;

  `NRC_ASSERT(NoPushWhenFull_A, !(push_i && full_o))
  `NRC_ASSERT(NoPopWhenEmpty_A, !(pop_i && empty_o))
  `NRC_ASSERT(CountInRange_A, count_q <= CntWidth'(Depth))

endmodule
