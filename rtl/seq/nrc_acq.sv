// =============================================================================
// nrc_acq.sv : acquisition machine, preset mode
// =============================================================================

`include "nrc_assert.svh"

module nrc_acq
  import nrc_pkg::*;
(
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  sideband_t                  sb_i,
    input  bit_index_t                 bit_count_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  cfg_t                       cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic       [          3:0] event_count_i,
    output logic                       event_push_o,
    output seq_event_t                 event_o,
    output logic                       nco_load_o,
    output logic       [StepWidth-1:0] nco_phase_o,
    output logic       [StepWidth-1:0] nco_step_o,
    output logic                       attempt_o
);

  localparam int unsigned EventDepth = 8;
  localparam int unsigned ProductWidth = StepWidth + PresetWidth;

  typedef enum logic [1:0] {
    AcqRearm,
    AcqArmed,
    AcqPreset
  } acq_state_e;

  // ===========================================================================
  // NCO load values
  // ===========================================================================
  logic [  StepWidth-1:0] zone_step;
  logic [  StepWidth-1:0] zone_step_q;
  logic [PresetWidth-1:0] phase_preset_q;
  logic [  StepWidth-1:0] load_phase_d;
  logic [  StepWidth-1:0] load_step_q;
  logic [PresetWidth-1:0] load_preset_q;
  logic [  StepWidth-1:0] load_phase_q;
  logic                   load_changed_q;

  // Clamp before the multiply so that the preset phase stays below the step
  always_comb begin
    zone_step = cfg_i.zone_step;
    if (cfg_i.zone_step < StepMin) begin
      zone_step = StepMin;
    end else if (cfg_i.zone_step > StepMax) begin
      zone_step = StepMax;
    end
  end

  assign load_phase_d = StepWidth'((ProductWidth'(phase_preset_q) * ProductWidth'(zone_step_q)) >>
                                   PresetWidth);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      zone_step_q    <= StepMin;
      phase_preset_q <= '0;
      load_step_q    <= StepMin;
      load_preset_q  <= '0;
      load_phase_q   <= '0;
      load_changed_q <= 1'b0;
    end else begin
      zone_step_q    <= zone_step;
      phase_preset_q <= cfg_i.phase_preset;
      load_step_q    <= zone_step_q;
      load_preset_q  <= phase_preset_q;
      load_phase_q   <= load_phase_d;
      load_changed_q <= (zone_step_q != load_step_q) || (phase_preset_q != load_preset_q);
    end
  end

  assign nco_step_o  = load_step_q;
  assign nco_phase_o = load_phase_q;

  // ===========================================================================
  // Attempt state
  // ===========================================================================
  acq_state_e state_q;
  acq_state_e state_d;
  logic       room;
  logic       load_ready;
  logic       start;
  logic       stop;

  assign room = event_count_i <= 4'(EventDepth - 2);

  // The NCO registers multiples of the load step one cycle ahead, so a start
  // waits one word when the load values have just changed.
  assign load_ready = !cfg_i.preset_mode || !load_changed_q;

  always_comb begin
    state_d = state_q;
    start   = 1'b0;
    stop    = 1'b0;
    unique case (state_q)
      AcqRearm: begin
        if (!sb_i.read_gate) begin
          state_d = AcqArmed;
        end
      end
      AcqArmed: begin
        if (sb_i.read_gate && !sb_i.servo_gate && room && load_ready) begin
          start   = 1'b1;
          state_d = AcqPreset;
        end
      end
      AcqPreset: begin
        if (!sb_i.read_gate) begin
          stop    = 1'b1;
          state_d = AcqArmed;
        end else if (sb_i.servo_gate) begin
          stop    = 1'b1;
          state_d = AcqRearm;
        end
      end
      default: state_d = AcqRearm;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= AcqRearm;
    end else begin
      state_q <= state_d;
    end
  end

  assign attempt_o  = (state_q == AcqPreset);
  assign nco_load_o = start && cfg_i.preset_mode;

  // ===========================================================================
  // Events
  // ===========================================================================
  always_comb begin
    event_o       = '0;
    event_o.index = bit_count_i;
    if (start) begin
      event_o.kind        = EvStart;
      event_o.cause       = CauseNone;
      event_o.sector_bits = cfg_i.sector_bits;
      event_o.split_bits  = cfg_i.split_bits;
      event_o.sync        = cfg_i.sync;
    end else begin
      event_o.kind  = EvEnd;
      event_o.cause = sb_i.read_gate ? CauseServoEarly : CauseReadEarly;
    end
  end

  assign event_push_o = start || stop;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `NRC_ASSERT(EventQueueRoom_A, !event_push_o || (event_count_i < 4'(EventDepth)))
  `NRC_ASSERT(OpenAttemptHasRoom_A, !attempt_o || (event_count_i < 4'(EventDepth)))
  `NRC_ASSERT(LoadStable_A, nco_load_o |-> ($stable(nco_step_o) && $stable(nco_phase_o)))
  `NRC_ASSERT(PhaseBelowStep_A, nco_phase_o < nco_step_o)
  `NRC_ASSERT(StepInRange_A, (nco_step_o >= StepMin) && (nco_step_o <= StepMax))

endmodule
