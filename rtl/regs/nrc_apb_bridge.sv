// =============================================================================
// nrc_apb_bridge.sv : APB4 completer crossing into the word clock
// =============================================================================

`include "nrc_assert.svh"

// Both resets are also sampled as data by the core-in-reset flag
/* verilator lint_off SYNCASYNCNET */
module nrc_apb_bridge (
    // APB side
    input  logic        pclk_i,
    input  logic        preset_ni,
    input  logic        core_rst_ni,
    input  logic        apb_psel_i,
    input  logic        apb_penable_i,
    input  logic        apb_pwrite_i,
    input  logic [11:0] apb_paddr_i,
    input  logic [31:0] apb_pwdata_i,
    input  logic [ 3:0] apb_pstrb_i,
    input  logic [ 2:0] apb_pprot_i,
    output logic [31:0] apb_prdata_o,
    output logic        apb_pready_o,
    output logic        apb_pslverr_o,
    // word-clock side
    input  logic        clk_i,
    input  logic        rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    output logic        reg_req_o,
    output logic        reg_write_o,
    output logic [11:0] reg_addr_o,
    output logic [31:0] reg_wdata_o,
    output logic [ 3:0] reg_strb_o,
    input  logic [31:0] reg_rdata_i,
    input  logic        reg_err_i
);

  typedef struct packed {
    logic        write;
    logic [11:0] addr;
    logic [31:0] wdata;
    logic [3:0]  strb;
  } request_t;

  typedef enum logic [1:0] {
    Idle,
    Launch,
    Pending
  } state_e;

  // Handshake between the domains
  logic            req_q;
  logic            req_sync;
  logic            ack_q;
  logic            ack_sync;
  request_t        request_q;
  logic     [31:0] resp_rdata_q;
  logic            resp_err_q;

  // ===========================================================================
  // Core-in-reset flag
  // ===========================================================================
  // The flag is set asynchronously by the raw core reset and cleared on the
  // first pclk_i edge that samples the word-clock reset released, which makes
  // it the first stage of its own synchronizer. The synchronized flag is seen
  // on the second or third pclk_i edge after rst_ni falls, and it clears on
  // the third or fourth edge after the word-clock logic leaves reset.
  //
  // The flag is also held until the APB side has seen it, because a reset
  // pulse shorter than a pclk_i cycle must still abort the waiting access.
  // The access sequence drops its request on the edge where it sees the flag,
  // which is the edge that clears it, so the clear does not wait for req_q.
  // After a short pulse the synchronized flag is low again by the sixth edge
  // after rst_ni fell. The word-clock
  // side takes no access before it has seen both the request and the flag
  // low. While the APB side is in reset the flag clears without these
  // checks, since its synchronizer is held at zero.
  logic            core_in_reset_q;
  logic            core_in_reset;

  always_ff @(posedge pclk_i or negedge core_rst_ni) begin
    if (!core_rst_ni) begin
      core_in_reset_q <= 1'b1;
    end else if (rst_ni && (core_in_reset || !preset_ni)) begin
      core_in_reset_q <= 1'b0;
    end
  end

  nrc_sync #(
      .Width     (1),
      .ResetValue(1'b0)
  ) u_core_in_reset_sync (
      .clk_i (pclk_i),
      .rst_ni(preset_ni),
      .d_i   (core_in_reset_q),
      .q_o   (core_in_reset)
  );

  // ===========================================================================
  // APB side
  // ===========================================================================
  state_e        state_q;
  logic          pready_q;
  logic          pslverr_q;
  logic   [31:0] prdata_q;
  logic          start;

  assign start = apb_psel_i && !pready_q && (state_q == Idle);

  // The ack synchronizer resets high so that a fresh request waits for the
  // word-clock side to drop an acknowledge left over from before the reset.
  nrc_sync #(
      .Width     (1),
      .ResetValue(1'b1)
  ) u_ack_sync (
      .clk_i (pclk_i),
      .rst_ni(preset_ni),
      .d_i   (ack_q),
      .q_o   (ack_sync)
  );

  // Request payload, held stable while req_q is high. It has no reset, so an
  // access already seen by the word-clock side keeps consistent fields when
  // preset_ni asserts.
  always_ff @(posedge pclk_i) begin
    if (start && !core_in_reset) begin
      request_q.write <= apb_pwrite_i;
      request_q.addr  <= apb_paddr_i;
      request_q.wdata <= apb_pwdata_i;
      request_q.strb  <= apb_pstrb_i;
    end
  end

  // Access sequence
  always_ff @(posedge pclk_i or negedge preset_ni) begin
    if (!preset_ni) begin
      state_q   <= Idle;
      req_q     <= 1'b0;
      pready_q  <= 1'b0;
      pslverr_q <= 1'b0;
      prdata_q  <= '0;
    end else begin
      pready_q  <= 1'b0;
      pslverr_q <= 1'b0;
      prdata_q  <= '0;

      case (state_q)
        Idle: begin
          if (start) begin
            if (core_in_reset) begin
              pready_q  <= 1'b1;
              pslverr_q <= 1'b1;
            end else if (!ack_sync) begin
              req_q   <= 1'b1;
              state_q <= Pending;
            end else begin
              state_q <= Launch;
            end
          end
        end

        Launch: begin
          if (core_in_reset) begin
            pready_q  <= 1'b1;
            pslverr_q <= 1'b1;
            state_q   <= Idle;
          end else if (!ack_sync) begin
            req_q   <= 1'b1;
            state_q <= Pending;
          end
        end

        Pending: begin
          if (core_in_reset) begin
            pready_q  <= 1'b1;
            pslverr_q <= 1'b1;
            req_q     <= 1'b0;
            state_q   <= Idle;
          end else if (ack_sync) begin
            pready_q  <= 1'b1;
            pslverr_q <= resp_err_q;
            prdata_q  <= (resp_err_q || request_q.write) ? '0 : resp_rdata_q;
            req_q     <= 1'b0;
            state_q   <= Idle;
          end
        end

        // waiver illegal_state begin
        default: begin
          req_q   <= 1'b0;
          state_q <= Idle;
        end
        // waiver illegal_state end
      endcase
    end
  end

  assign apb_pready_o  = pready_q;
  assign apb_pslverr_o = pslverr_q;
  assign apb_prdata_o  = prdata_q;

  // ===========================================================================
  // Word-clock side
  // ===========================================================================
  logic core_in_reset_clk;
  logic armed_q;

  // Resetting high means a request still raised from before the reset is
  // never taken for a new one.
  nrc_sync #(
      .Width     (1),
      .ResetValue(1'b1)
  ) u_req_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (req_q),
      .q_o   (req_sync)
  );

  nrc_sync #(
      .Width     (1),
      .ResetValue(1'b1)
  ) u_core_in_reset_clk_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (core_in_reset_q),
      .q_o   (core_in_reset_clk)
  );

  assign reg_req_o   = req_sync && armed_q && !ack_q;
  assign reg_write_o = request_q.write;
  assign reg_addr_o  = request_q.addr;
  assign reg_wdata_o = request_q.wdata;
  assign reg_strb_o  = request_q.strb;

  // Handshake
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      armed_q <= 1'b0;
      ack_q   <= 1'b0;
    end else begin
      if (!req_sync && !core_in_reset_clk) begin
        armed_q <= 1'b1;
      end

      if (reg_req_o) begin
        ack_q <= 1'b1;
      end else if (!req_sync) begin
        ack_q <= 1'b0;
      end
    end
  end

  // Response is held while ack_q is high. It has no reset, so a core reset
  // racing the acknowledge cannot hand the APB side a cleared read value.
  always_ff @(posedge clk_i) begin
    if (reg_req_o) begin
      resp_rdata_q <= reg_rdata_i;
      resp_err_q   <= reg_err_i;
    end
  end

  // pprot carries no meaning for this completer
  logic unused_pprot;
  assign unused_pprot = ^apb_pprot_i;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  // APB side
  `NRC_ASSERT(ReqRiseAckLow_A, $rose(req_q) |-> !$past(ack_sync), pclk_i, preset_ni)
  `NRC_ASSERT(ReqOnlyPending_A, req_q |-> state_q == Pending, pclk_i, preset_ni)
  `NRC_ASSERT(ReqHeldUntilAck_A, req_q && !ack_sync && !core_in_reset |=> req_q, pclk_i, preset_ni)
  `NRC_ASSERT(ReqPayloadStable_A, req_q && $past(req_q) |-> $stable(request_q), pclk_i, preset_ni)
  `NRC_ASSERT(ReqLowInCoreReset_A, $past(core_in_reset) |-> !req_q, pclk_i, preset_ni)
  `NRC_ASSERT(ReadyOneCycle_A, pready_q |=> !pready_q, pclk_i, preset_ni)
  `NRC_ASSERT(ReadyInAccess_A, pready_q |-> apb_psel_i && apb_penable_i, pclk_i, preset_ni)
  `NRC_ASSERT(ErrorInCoreReset_A, pready_q && $past(core_in_reset)
                                  |-> pslverr_q && (prdata_q == '0), pclk_i, preset_ni)
  `NRC_ASSERT(ReadyFromAckOrReset_A, pready_q |-> $past(core_in_reset || (req_q && ack_sync)),
              pclk_i, preset_ni)
  `NRC_ASSERT(ErrorOnlyWithReady_A, pslverr_q |-> pready_q && (prdata_q == '0), pclk_i, preset_ni)
  `NRC_ASSERT(FlagHeldUntilSeen_A, core_in_reset_q && !core_in_reset |=> core_in_reset_q, pclk_i,
              preset_ni)

  // word-clock side

  `NRC_ASSERT(AccessOneCycle_A, reg_req_o |=> !reg_req_o && ack_q)
  `NRC_ASSERT(AccessOnlyArmed_A, reg_req_o |-> armed_q && req_sync)
  `NRC_ASSERT(AckFollowsAccess_A, $rose(ack_q) |-> $past(reg_req_o))
  `NRC_ASSERT(AckHeldWhileReq_A, ack_q && req_sync |=> ack_q)
  `NRC_ASSERT(AckFallsWithReq_A, !req_sync |=> !ack_q)
  `NRC_ASSERT(ArmedOutOfReset_A, armed_q |-> !core_in_reset_clk)
  `NRC_ASSERT(ArmedKept_A, armed_q |=> armed_q)
  `NRC_ASSERT(ResponseHeld_A, !reg_req_o |=> $stable({resp_rdata_q, resp_err_q}))

endmodule
