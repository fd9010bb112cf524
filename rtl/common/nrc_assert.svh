// =============================================================================
// nrc_assert.svh : assertion macros for every module
// =============================================================================

`ifndef NRC_ASSERT_SVH
`define NRC_ASSERT_SVH

// Concurrent checks are compiled out for synthesis. Formal harnesses use
// immediate assertions of their own, since the proof front end takes no
// implications.
`ifdef SYNTHESIS

`define NRC_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni)
`define NRC_ASSUME(name, prop, clk = clk_i, rst_n = rst_ni)
`define NRC_COVER(name, prop, clk = clk_i, rst_n = rst_ni)
`define NRC_ASSERT_INIT(name, prop)

`else

`define NRC_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni) \
  name : assert property (@(posedge clk) disable iff (!(rst_n)) (prop)) \
    else $error("[ASSERT] %m.%s", `"name`");

`define NRC_ASSUME(name, prop, clk = clk_i, rst_n = rst_ni) \
  name : assume property (@(posedge clk) disable iff (!(rst_n)) (prop)) \
    else $error("[ASSUME] %m.%s", `"name`");

`define NRC_COVER(name, prop, clk = clk_i, rst_n = rst_ni) \
  name : cover property (@(posedge clk) disable iff (!(rst_n)) (prop));

`define NRC_ASSERT_INIT(name, prop) \
  initial begin : name \
    assert (prop) else $error("[ASSERT] %m.%s", `"name`"); \
  end

`endif

`endif
