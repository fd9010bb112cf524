// =============================================================================
// tb_top.sv : top-level testbench of nrc_top
// =============================================================================

module tb_top;

  import nrc_tb_pkg::*;

  // ===========================================================================
  // Clocks
  // ===========================================================================
  localparam time ClkHalf = 1250ps;  // 400 MHz
  localparam time PclkHalf = 3650ps;  // 137 MHz, unrelated to clk

  logic clk;
  logic pclk;

  initial begin
    clk = 1'b0;
    forever #(ClkHalf) clk = ~clk;
  end

  // +pclk_on_clk runs pclk_i on the edges of clk_i, so that a step of one
  // word in an access start moves its landing edge by exactly one edge.
  initial begin
    pclk = 1'b0;
    if ($test$plusargs("pclk_on_clk")) begin
      forever #(ClkHalf) pclk = ~pclk;
    end
    #(1130ps);
    forever #(PclkHalf) pclk = ~pclk;
  end

  nrc_tb_if tb_if (
      .clk (clk),
      .pclk(pclk)
  );

  // ===========================================================================
  // Device under test
  // ===========================================================================
  nrc_top u_dut (
      .clk_i          (clk),
      .rst_ni         (tb_if.rst_n),
      .pclk_i         (pclk),
      .preset_ni      (tb_if.preset_n),
      .adc_data_i     (tb_if.adc_data),
      .vga_code_o     (tb_if.vga_code),
      .read_gate_i    (tb_if.read_gate),
      .servo_gate_i   (tb_if.servo_gate),
      .m_axis_tvalid_o(tb_if.tvalid),
      .m_axis_tready_i(tb_if.tready),
      .m_axis_tdata_o (tb_if.tdata),
      .m_axis_tkeep_o (tb_if.tkeep),
      .m_axis_tlast_o (tb_if.tlast),
      .m_axis_tuser_o (tb_if.tuser),
      .servo_tvalid_o (tb_if.servo_tvalid),
      .servo_tready_i (tb_if.servo_tready),
      .servo_tdata_o  (tb_if.servo_tdata),
      .apb_psel_i     (tb_if.psel),
      .apb_penable_i  (tb_if.penable),
      .apb_pwrite_i   (tb_if.pwrite),
      .apb_paddr_i    (tb_if.paddr),
      .apb_pwdata_i   (tb_if.pwdata),
      .apb_pstrb_i    (tb_if.pstrb),
      .apb_pprot_i    (tb_if.pprot),
      .apb_prdata_o   (tb_if.prdata),
      .apb_pready_o   (tb_if.pready),
      .apb_pslverr_o  (tb_if.pslverr),
      .irq_o          (tb_if.irq)
  );

  // ===========================================================================
  // Data stream protocol
  // ===========================================================================
  logic        tvalid;
  logic        tready;
  logic [ 7:0] tkeep;
  logic        tlast;
  logic [ 4:0] tuser;
  logic [77:0] beat;
  logic [48:0] request;
  logic        in_access;
  logic        stalled;

  assign tvalid    = tb_if.tvalid;
  assign tready    = tb_if.tready;
  assign tkeep     = tb_if.tkeep;
  assign tlast     = tb_if.tlast;
  assign tuser     = tb_if.tuser;
  assign beat      = {tb_if.tdata, tkeep, tlast, tuser};
  assign request   = {tb_if.paddr, tb_if.pwrite, tb_if.pwdata, tb_if.pstrb};
  assign in_access = tb_if.psel && tb_if.penable;
  assign stalled   = in_access && !tb_if.pready;

  // Checks start one edge into the first reset, counted in their own clock
  // domain. A flop whose reset input is already low at time zero sees no edge
  // and takes its reset value only at the first clock edge.
  logic reset_applied = 1'b0;
  logic apb_reset_applied = 1'b0;
  logic stream_off;
  logic bus_off;

  always @(posedge clk) if (!tb_if.rst_n) reset_applied <= 1'b1;
  always @(posedge pclk) if (!tb_if.preset_n) apb_reset_applied <= 1'b1;

  // APB checks stay off for two pclk rises after preset_ni was last low,
  // because the driver drops an access that a short pulse abandoned.
  logic [1:0] preset_rises;

  always @(posedge pclk or negedge tb_if.preset_n) begin
    if (!tb_if.preset_n) preset_rises <= 2'd0;
    else if (preset_rises != 2'd3) preset_rises <= preset_rises + 2'd1;
  end

  assign stream_off = !reset_applied || !tb_if.rst_n;
  assign bus_off    = !reset_applied || !tb_if.preset_n || preset_rises < 2'd2;

  AxisValidHeld_A :
  assert property (@(posedge clk) disable iff (stream_off) tvalid && !tready |=> tvalid)
  else fail_test("TVALID dropped before TREADY");

  AxisPayloadHeld_A :
  assert property (@(posedge clk) disable iff (stream_off) tvalid && !tready |=> $stable(beat))
  else fail_test("beat changed while TREADY was low");

  AxisKeepPrefix_A :
  assert property (@(posedge clk) disable iff (stream_off)
      tvalid |-> ((tkeep & (tkeep + 8'd1)) == 8'd0))
  else fail_test($sformatf("TKEEP 0x%02x is not a prefix", tkeep));

  // A beat before the last may be partial once in a packet, as the beat that
  // ends the part before the wedge of a split sector.
  logic partial_seen;

  always @(posedge clk) begin
    if (stream_off) partial_seen <= 1'b0;
    else if (tvalid && tready && tlast) partial_seen <= 1'b0;
    else if (tvalid && tready && tkeep != 8'hFF) partial_seen <= 1'b1;
  end

  AxisKeepFull_A :
  assert property (@(posedge clk) disable iff (stream_off)
      tvalid && !tlast && partial_seen |-> tkeep == 8'hFF)
  else fail_test($sformatf("second partial TKEEP 0x%02x before the last beat", tkeep));

  AxisBadOnLast_A :
  assert property (@(posedge clk) disable iff (stream_off) tvalid && tuser[1] |-> tlast)
  else fail_test("BAD set on a beat other than the last");

  AxisCauseOnBad_A :
  assert property (@(posedge clk) disable iff (stream_off)
      tvalid && !tuser[1] |-> tuser[4:2] == 3'd0)
  else fail_test("CAUSE set without BAD");

  AxisCauseKnown_A :
  assert property (@(posedge clk) disable iff (stream_off) tvalid |-> tuser[4:2] != 3'd7)
  else fail_test("reserved CAUSE 7 sent");

  // ===========================================================================
  // Idle outputs and reset
  // ===========================================================================
  StreamIdleInReset_A :
  assert property (@(posedge clk) reset_applied && !tb_if.rst_n |-> !tvalid)
  else fail_test("TVALID high during reset");

  VgaCodeInReset_A :
  assert property (@(posedge clk) reset_applied && !tb_if.rst_n |-> tb_if.vga_code == 8'd128)
  else fail_test($sformatf("vga_code_o is %0d during reset", tb_if.vga_code));

  ServoIdleInReset_A :
  assert property (@(posedge clk) reset_applied && !tb_if.rst_n |-> !tb_if.servo_tvalid)
  else fail_test("servo_tvalid_o high during reset");

  ServoValidHeld_A :
  assert property (@(posedge clk) disable iff (stream_off)
      tb_if.servo_tvalid && !tb_if.servo_tready |=> tb_if.servo_tvalid)
  else fail_test("servo TVALID dropped before TREADY");

  ServoDataHeld_A :
  assert property (@(posedge clk) disable iff (stream_off)
      tb_if.servo_tvalid && !tb_if.servo_tready |=> $stable(tb_if.servo_tdata))
  else fail_test("servo TDATA changed while TREADY was low");

  IrqIdle_A :
  assert property (@(posedge pclk) disable iff (!apb_reset_applied) !irq_allowed |-> !tb_if.irq)
  else fail_test("irq_o is high with every interrupt disabled");

  // ===========================================================================
  // APB requester rules, which check the driver itself
  // ===========================================================================
  ApbSetupThenAccess_A :
  assert property (@(posedge pclk) disable iff (bus_off)
      tb_if.psel && !tb_if.penable |=> tb_if.psel && tb_if.penable)
  else fail_test("APB setup phase not followed by an access phase");

  ApbAccessHeld_A :
  assert property (@(posedge pclk) disable iff (bus_off) stalled |=> in_access && $stable(request))
  else fail_test("APB access changed before PREADY");

  // ===========================================================================
  // APB completer outputs
  // ===========================================================================
  // The rising-edge time is stored in the active region, ahead of the
  // nonblocking updates that the same edge makes to the DUT flops.
  time pclk_rise = 0;

  always @(posedge pclk) pclk_rise = $time;

  always @(tb_if.pready or tb_if.pslverr) begin
    if (!bus_off && $time != pclk_rise)
      fail_test($sformatf("PREADY or PSLVERR changed %0t after a pclk_i rise", $time - pclk_rise));
  end

  ApbErrorWithReady_A :
  assert property (@(posedge pclk) disable iff (bus_off)
      tb_if.pslverr |-> tb_if.pready && in_access)
  else fail_test("PSLVERR high outside the completing edge of an access");

  // ===========================================================================
  // Watchdog
  // ===========================================================================
  longint unsigned cycles = 0;

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles >= watchdog_cycles)
      fail_test($sformatf("watchdog expired after %0d cycles", cycles));
  end

  // ===========================================================================
  // Test
  // ===========================================================================
  initial begin
    run_test(tb_if);
  end

  final begin
    if (!verdict_given) $display("TEST FAILED %s: simulation ended without a verdict", test_name);
  end

endmodule
