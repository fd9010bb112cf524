// =============================================================================
// nrc_regfile.sv : configuration and status registers
// =============================================================================

`include "nrc_assert.svh"

module nrc_regfile
  import nrc_pkg::*;
(
    input  logic           clk_i,
    // The assertions also sample rst_ni through their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input  logic           rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic           reg_req_i,
    input  logic           reg_write_i,
    // Byte lanes of the address are ignored
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic    [11:0] reg_addr_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic    [31:0] reg_wdata_i,
    input  logic    [ 3:0] reg_strb_i,
    output logic    [31:0] reg_rdata_o,
    output logic           reg_err_o,
    output cfg_t           cfg_o,
    input  status_t        status_i
);

  // ===========================================================================
  // Register map
  // ===========================================================================
  // verilog_format: off
  localparam logic [11:0] IdOffset          = 12'h000;
  localparam logic [11:0] CtrlOffset        = 12'h004;
  localparam logic [11:0] PhasePresetOffset = 12'h008;
  localparam logic [11:0] DcCtrlOffset      = 12'h00C;
  localparam logic [11:0] TargetOffset      = 12'h010;
  localparam logic [11:0] SyncPatternOffset = 12'h014;
  localparam logic [11:0] SyncCtrlOffset    = 12'h018;
  localparam logic [11:0] SyncWinOffset     = 12'h01C;
  localparam logic [11:0] SectorBitsOffset  = 12'h020;
  localparam logic [11:0] SplitBitsOffset   = 12'h024;
  localparam logic [11:0] EqTapOffset       = 12'h040;
  localparam logic [11:0] StatusOffset      = 12'h080;
  localparam logic [11:0] NcoStepOffset     = 12'h084;
  localparam logic [11:0] VgaDcOffset       = 12'h088;
  localparam logic [11:0] PacketsOffset     = 12'h090;
  localparam logic [11:0] BadPacketsOffset  = 12'h094;
  localparam logic [11:0] ZoneOffset        = 12'h100;
  // verilog_format: on

  localparam logic [31:0] IdValue = 32'h4E52_4443;

  // ===========================================================================
  // Reset values
  // ===========================================================================
  // Step of a 1.6 + 0.1z Gb/s zone, floor(2^27 / (16 + z) + 0.5) in integers
  function automatic logic [StepWidth-1:0] zone_step_reset(int unsigned zone);
    return StepWidth'(((1 << 28) + 16 + zone) / (32 + 2 * zone));
  endfunction

  function automatic logic [Zones-1:0][StepWidth-1:0] zone_step_table();
    for (int unsigned z = 0; z < Zones; z++) begin
      zone_step_table[z] = zone_step_reset(z);
    end
  endfunction

  function automatic cfg_t cfg_reset();
    cfg_reset                = '0;
    cfg_reset.postcoder      = PostD2;
    cfg_reset.dc_shift       = 4'd8;
    cfg_reset.zone_step      = zone_step_reset(0);
    cfg_reset.zone_vga       = 8'd128;
    cfg_reset.eq_tap[3]      = 10'sd32;
    cfg_reset.target.coef[0] = 3'sd1;
    cfg_reset.target.coef[2] = -3'sd1;
    cfg_reset.target.unit    = 5'd16;
    cfg_reset.sync.length    = 6'd16;
    cfg_reset.sync.win_lo    = 16'd96;
    cfg_reset.sync.win_hi    = 16'd256;
    cfg_reset.sector_bits    = 20'd32768;
  endfunction

  localparam cfg_t CfgReset = cfg_reset();
  localparam logic [Zones-1:0][StepWidth-1:0] ZoneStepReset = zone_step_table();
  localparam logic [VgaWidth-1:0] ZoneVgaReset = 8'd128;

  // ===========================================================================
  // Storage
  // ===========================================================================
  cfg_t                                   cfg_q;
  logic    [    Zones-1:0][StepWidth-1:0] zone_step_q;
  logic    [    Zones-1:0][ VgaWidth-1:0] zone_vga_q;
  status_t                                status_q;
  logic    [         31:0]                packets_q;
  logic    [         31:0]                bad_packets_q;

  // ===========================================================================
  // Address decode and read
  // ===========================================================================
  logic    [          9:0]                word;
  logic                                   tap_hit;
  logic    [          3:0]                tap_index;
  logic                                   zone_hit;
  logic    [ZoneWidth-1:0]                zone_index;
  logic                                   mapped;
  logic                                   read_only;
  logic                                   write_en;

  assign word       = reg_addr_i[11:2];
  assign tap_index  = reg_addr_i[5:2];
  assign tap_hit    = (reg_addr_i[11:6] == EqTapOffset[11:6]) && (tap_index < 4'(Taps));
  assign zone_index = reg_addr_i[7:4];
  assign zone_hit   = (reg_addr_i[11:8] == ZoneOffset[11:8]) && !reg_addr_i[3];

  always_comb begin
    reg_rdata_o = '0;
    mapped      = 1'b1;
    read_only   = 1'b0;

    if (tap_hit) begin
      reg_rdata_o[TapWidth-1:0] = cfg_q.eq_tap[tap_index];
    end else if (zone_hit) begin
      if (!reg_addr_i[2]) begin
        reg_rdata_o[StepWidth-1:0] = zone_step_q[zone_index];
      end else begin
        reg_rdata_o[VgaWidth-1:0] = zone_vga_q[zone_index];
      end
    end else begin
      case (word)
        IdOffset[11:2]: begin
          reg_rdata_o = IdValue;
          read_only   = 1'b1;
        end
        CtrlOffset[11:2]: begin
          reg_rdata_o[3:0]  = cfg_q.zone;
          reg_rdata_o[4]    = cfg_q.preset_mode;
          reg_rdata_o[5]    = cfg_q.preset_on_read;
          reg_rdata_o[6]    = cfg_q.dc_en;
          reg_rdata_o[7]    = cfg_q.agc_en;
          reg_rdata_o[8]    = cfg_q.adapt_en;
          reg_rdata_o[10:9] = cfg_q.postcoder;
        end
        PhasePresetOffset[11:2]: reg_rdata_o[15:0] = cfg_q.phase_preset;
        DcCtrlOffset[11:2]:      reg_rdata_o[3:0] = cfg_q.dc_shift;
        TargetOffset[11:2]: begin
          reg_rdata_o[2:0]   = cfg_q.target.coef[0];
          reg_rdata_o[6:4]   = cfg_q.target.coef[1];
          reg_rdata_o[10:8]  = cfg_q.target.coef[2];
          reg_rdata_o[14:12] = cfg_q.target.coef[3];
          reg_rdata_o[20:16] = cfg_q.target.unit;
        end
        SyncPatternOffset[11:2]: reg_rdata_o = cfg_q.sync.pattern;
        SyncCtrlOffset[11:2]: begin
          reg_rdata_o[5:0]  = cfg_q.sync.length;
          reg_rdata_o[13:8] = cfg_q.sync.tolerance;
        end
        SyncWinOffset[11:2]: begin
          reg_rdata_o[15:0]  = cfg_q.sync.win_lo;
          reg_rdata_o[31:16] = cfg_q.sync.win_hi;
        end
        SectorBitsOffset[11:2]:  reg_rdata_o[19:0] = cfg_q.sector_bits;
        SplitBitsOffset[11:2]:   reg_rdata_o[19:0] = cfg_q.split_bits;
        StatusOffset[11:2]: begin
          reg_rdata_o[0] = status_q.attempt;
          reg_rdata_o[1] = status_q.packet;
          reg_rdata_o[2] = status_q.hold;
          read_only      = 1'b1;
        end
        NcoStepOffset[11:2]: begin
          reg_rdata_o[23:0] = status_q.nco_step;
          read_only         = 1'b1;
        end
        VgaDcOffset[11:2]: begin
          reg_rdata_o[7:0]   = status_q.vga_code;
          reg_rdata_o[31:16] = status_q.dc;
          read_only          = 1'b1;
        end
        PacketsOffset[11:2]: begin
          reg_rdata_o = packets_q;
          read_only   = 1'b1;
        end
        BadPacketsOffset[11:2]: begin
          reg_rdata_o = bad_packets_q;
          read_only   = 1'b1;
        end
        default:                 mapped = 1'b0;
      endcase
    end
  end

  assign reg_err_o = !mapped || (reg_write_i && (read_only || (reg_strb_i != 4'hF)));
  assign write_en  = reg_req_i && reg_write_i && !reg_err_o;

  // ===========================================================================
  // Configuration registers
  // ===========================================================================
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_q       <= CfgReset;
      zone_step_q <= ZoneStepReset;
      zone_vga_q  <= {Zones{ZoneVgaReset}};
    end else begin
      // Selected zone, one cycle behind CTRL.ZONE and the zone table
      cfg_q.zone_step <= zone_step_q[cfg_q.zone];
      cfg_q.zone_vga  <= zone_vga_q[cfg_q.zone];

      if (write_en) begin
        if (tap_hit) begin
          cfg_q.eq_tap[tap_index] <= reg_wdata_i[TapWidth-1:0];
        end else if (zone_hit) begin
          if (!reg_addr_i[2]) begin
            zone_step_q[zone_index] <= reg_wdata_i[StepWidth-1:0];
          end else begin
            zone_vga_q[zone_index] <= reg_wdata_i[VgaWidth-1:0];
          end
        end else begin
          case (word)
            CtrlOffset[11:2]: begin
              cfg_q.zone           <= reg_wdata_i[3:0];
              cfg_q.preset_mode    <= reg_wdata_i[4];
              cfg_q.preset_on_read <= reg_wdata_i[5];
              cfg_q.dc_en          <= reg_wdata_i[6];
              cfg_q.agc_en         <= reg_wdata_i[7];
              cfg_q.adapt_en       <= reg_wdata_i[8];
              cfg_q.postcoder      <= postcoder_e'(reg_wdata_i[10:9]);
            end
            PhasePresetOffset[11:2]: cfg_q.phase_preset <= reg_wdata_i[15:0];
            DcCtrlOffset[11:2]:      cfg_q.dc_shift <= reg_wdata_i[3:0];
            TargetOffset[11:2]: begin
              cfg_q.target.coef[0] <= reg_wdata_i[2:0];
              cfg_q.target.coef[1] <= reg_wdata_i[6:4];
              cfg_q.target.coef[2] <= reg_wdata_i[10:8];
              cfg_q.target.coef[3] <= reg_wdata_i[14:12];
              cfg_q.target.unit    <= reg_wdata_i[20:16];
            end
            SyncPatternOffset[11:2]: cfg_q.sync.pattern <= reg_wdata_i;
            SyncCtrlOffset[11:2]: begin
              cfg_q.sync.length    <= reg_wdata_i[5:0];
              cfg_q.sync.tolerance <= reg_wdata_i[13:8];
            end
            SyncWinOffset[11:2]: begin
              cfg_q.sync.win_lo <= reg_wdata_i[15:0];
              cfg_q.sync.win_hi <= reg_wdata_i[31:16];
            end
            SectorBitsOffset[11:2]:  cfg_q.sector_bits <= reg_wdata_i[19:0];
            SplitBitsOffset[11:2]:   cfg_q.split_bits <= reg_wdata_i[19:0];
            default:                 ;
          endcase
        end
      end
    end
  end

  assign cfg_o = cfg_q;

  // ===========================================================================
  // Status and packet counters
  // ===========================================================================
  // The counters take the registered pulses and trail the framer by a cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      status_q      <= '0;
      packets_q     <= '0;
      bad_packets_q <= '0;
    end else begin
      status_q <= status_i;
      if (status_q.packet_done) begin
        packets_q <= packets_q + 32'd1;
        if (status_q.packet_bad) begin
          bad_packets_q <= bad_packets_q + 32'd1;
        end
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `NRC_ASSERT(BadWithDone_A, status_i.packet_bad |-> status_i.packet_done)
  `NRC_ASSERT(ZoneStepSelected_A, $stable(cfg_q.zone) && $stable(zone_step_q)
                                  |-> cfg_q.zone_step == zone_step_q[cfg_q.zone])
  `NRC_ASSERT(ZoneVgaSelected_A, $stable(cfg_q.zone) && $stable(zone_vga_q)
                                 |-> cfg_q.zone_vga == zone_vga_q[cfg_q.zone])
  `NRC_ASSERT(WriteOnlyWhenLegal_A, write_en |-> mapped && !read_only && (reg_strb_i == 4'hF))

endmodule
