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
    input  status_t        status_i,
    output logic           irq_o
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
  localparam logic [11:0] AcqBitsOffset     = 12'h028;
  localparam logic [11:0] PreTimeoutOffset  = 12'h02C;
  localparam logic [11:0] AgcGainOffset     = 12'h030;
  localparam logic [11:0] LockWordsOffset   = 12'h034;
  localparam logic [11:0] LockThreshOffset  = 12'h038;
  localparam logic [11:0] PhaseAdjOffset    = 12'h03C;
  localparam logic [11:0] EqTapOffset       = 12'h040;
  localparam logic [11:0] FreqTolOffset     = 12'h068;
  localparam logic [11:0] EqCtrlOffset      = 12'h06C;
  localparam logic [11:0] StatusOffset      = 12'h080;
  localparam logic [11:0] NcoStepOffset     = 12'h084;
  localparam logic [11:0] VgaDcOffset       = 12'h088;
  localparam logic [11:0] FreqIntOffset     = 12'h08C;
  localparam logic [11:0] PacketsOffset     = 12'h090;
  localparam logic [11:0] BadPacketsOffset  = 12'h094;
  localparam logic [11:0] LoadPhaseOffset   = 12'h098;
  localparam logic [11:0] LoadMagOffset     = 12'h09C;
  localparam logic [11:0] IrqStatusOffset   = 12'h0A0;
  localparam logic [11:0] IrqEnableOffset   = 12'h0A4;
  localparam logic [11:0] CauseCountOffset  = 12'h0A8;
  localparam logic [11:0] ZoneOffset        = 12'h100;
  localparam logic [11:0] ZoneEndOffset     = 12'h300;

  // words of a 32-byte zone entry
  localparam logic [2:0]  ZoneStepWord      = 3'd0;
  localparam logic [2:0]  ZoneCfgWord       = 3'd1;
  localparam logic [2:0]  ZoneToneWord      = 3'd2;
  localparam logic [2:0]  ZoneAcqWord       = 3'd3;
  localparam logic [2:0]  ZoneTrkWord       = 3'd4;
  localparam logic [2:0]  ZoneThreshWord    = 3'd5;
  localparam logic [2:0]  ZoneTargetWord    = 3'd6;
  localparam logic [2:0]  ZoneUnmappedWord  = 3'd7;

  // interrupt flags in IRQ_STATUS order
  localparam int unsigned IrqFlags          = 6;
  localparam int unsigned IrqPacket         = 0;
  localparam int unsigned IrqBad            = 1;
  localparam int unsigned IrqOverflow       = 2;
  localparam int unsigned IrqLock           = 3;
  localparam int unsigned IrqSvResult       = 4;
  localparam int unsigned IrqSvDrop         = 5;

  // CAUSE_COUNT1 to CAUSE_COUNT6, the last for overflow
  localparam int unsigned CauseCounters     = 6;
  // verilog_format: on

  localparam logic [31:0] IdValue = 32'h4E52_4443;

  // ===========================================================================
  // Zone entry
  // ===========================================================================
  typedef struct packed {
    logic [StepWidth-1:0]     step;
    logic [VgaWidth-1:0]      vga;
    logic                     win32;
    logic [WinCountWidth-1:0] win_count;
    logic [WinCountWidth-1:0] res_count;
    logic [DelayWidth-1:0]    delay;
    logic [RefineWidth-1:0]   refine;
    logic [ToneWidth-1:0]     tone_inc;
    loop_gain_t               acq_gain;
    loop_gain_t               trk_gain;
    logic [MagWidth-1:0]      pre_thresh;
    logic [MagWidth-1:0]      tone_target;
  } zone_t;

  // Two gains share one register, the first in [12:0] and the second in [28:16]
  function automatic logic [31:0] gain_pair_read(gain_t low, gain_t high);
    return {3'b000, high.exp, high.mant, 3'b000, low.exp, low.mant};
  endfunction

  function automatic gain_t gain_write(logic [12:0] field);
    gain_t gain;
    gain.mant = field[7:0];
    gain.exp  = field[12:8];
    return gain;
  endfunction

  function automatic logic [31:0] zone_read(zone_t zone, logic [2:0] entry_word);
    logic [31:0] data = '0;
    unique case (entry_word)
      ZoneStepWord:   data[StepWidth-1:0] = zone.step;
      ZoneCfgWord: begin
        data[7:0]   = zone.vga;
        data[8]     = zone.win32;
        data[15:12] = zone.win_count;
        data[19:16] = zone.res_count;
        data[27:24] = zone.delay;
        data[30:28] = zone.refine;
      end
      ZoneToneWord:   data[ToneWidth-1:0] = zone.tone_inc;
      ZoneAcqWord:    data = gain_pair_read(zone.acq_gain.prop, zone.acq_gain.integ);
      ZoneTrkWord:    data = gain_pair_read(zone.trk_gain.prop, zone.trk_gain.integ);
      ZoneThreshWord: data[MagWidth-1:0] = zone.pre_thresh;
      ZoneTargetWord: data[MagWidth-1:0] = zone.tone_target;
      default:        ;
    endcase
    return data;
  endfunction

  function automatic zone_t zone_write(zone_t zone, logic [2:0] entry_word, logic [30:0] data);
    zone_t next = zone;
    unique case (entry_word)
      ZoneStepWord:   next.step = data[StepWidth-1:0];
      ZoneCfgWord: begin
        next.vga       = data[7:0];
        next.win32     = data[8];
        next.win_count = data[15:12];
        next.res_count = data[19:16];
        next.delay     = data[27:24];
        next.refine    = data[30:28];
      end
      ZoneToneWord:   next.tone_inc = data[ToneWidth-1:0];
      ZoneAcqWord: begin
        next.acq_gain.prop  = gain_write(data[12:0]);
        next.acq_gain.integ = gain_write(data[28:16]);
      end
      ZoneTrkWord: begin
        next.trk_gain.prop  = gain_write(data[12:0]);
        next.trk_gain.integ = gain_write(data[28:16]);
      end
      ZoneThreshWord: next.pre_thresh = data[MagWidth-1:0];
      ZoneTargetWord: next.tone_target = data[MagWidth-1:0];
      default:        ;
    endcase
    return next;
  endfunction

  // ===========================================================================
  // Reset values
  // ===========================================================================
  // Step of a 1.6 + 0.1z Gb/s zone, floor(2^27 / (16 + z) + 0.5) in integers
  function automatic logic [StepWidth-1:0] zone_step_reset(int unsigned zone);
    return StepWidth'(((1 << 28) + 16 + zone) / (32 + 2 * zone));
  endfunction

  // Per-zone defaults: window counts and delays that keep the load ahead of
  // the sync mark within the latency bound, and the derived loop gains
  // verilog_format: off
  localparam logic [WinCountWidth-1:0] ZoneWinCountReset [Zones] = '{
      4'd10, 4'd8, 4'd8, 4'd8,
      4'd8, 4'd7, 4'd7, 4'd7,
      4'd7, 4'd7, 4'd6, 4'd6,
      4'd6, 4'd6, 4'd6, 4'd6
  };

  localparam logic [DelayWidth-1:0] ZoneDelayReset [Zones] = '{
      4'd5, 4'd2, 4'd4, 4'd5,
      4'd6, 4'd7, 4'd7, 4'd8,
      4'd9, 4'd9, 4'd10, 4'd10,
      4'd11, 4'd11, 4'd12, 4'd12
  };

  localparam logic [RefineWidth-1:0] ZoneRefineReset [Zones] = '{
      3'd4, 3'd4, 3'd4, 3'd4,
      3'd3, 3'd3, 3'd3, 3'd2,
      3'd2, 3'd2, 3'd2, 3'd2,
      3'd2, 3'd1, 3'd1, 3'd1
  };

  // The acquisition set scales the tracking proportional gain by 1.5 (zones
  // 0 to 4) or 1.25 and the derived integral gain by 2 or 1.5, for a wider
  // frequency pull-in after a load
  localparam loop_gain_t ZoneAcqGainReset [Zones] = '{
      '{'{8'd170, -5'sd1}, '{8'd140, -5'sd3}}, '{'{8'd147, -5'sd1}, '{8'd198, -5'sd3}},
      '{'{8'd132, -5'sd1}, '{8'd201, -5'sd3}}, '{'{8'd224, 5'sd0}, '{8'd192, -5'sd3}},
      '{'{8'd191, 5'sd0}, '{8'd186, -5'sd3}}, '{'{8'd188, 5'sd0}, '{8'd246, -5'sd2}},
      '{'{8'd158, 5'sd0}, '{8'd234, -5'sd2}}, '{'{8'd142, 5'sd0}, '{8'd210, -5'sd2}},
      '{'{8'd253, 5'sd1}, '{8'd210, -5'sd2}}, '{'{8'd246, 5'sd1}, '{8'd152, -5'sd2}},
      '{'{8'd200, 5'sd1}, '{8'd167, -5'sd2}}, '{'{8'd179, 5'sd1}, '{8'd151, -5'sd2}},
      '{'{8'd175, 5'sd1}, '{8'd245, -5'sd1}}, '{'{8'd145, 5'sd1}, '{8'd243, -5'sd1}},
      '{'{8'd149, 5'sd1}, '{8'd207, -5'sd1}}, '{'{8'd244, 5'sd2}, '{8'd230, -5'sd1}}
  };

  localparam loop_gain_t ZoneTrkGainReset [Zones] = '{
      '{'{8'd227, 5'sd0}, '{8'd140, 5'sd0}}, '{'{8'd196, 5'sd0}, '{8'd198, 5'sd0}},
      '{'{8'd176, 5'sd0}, '{8'd201, 5'sd0}}, '{'{8'd149, 5'sd0}, '{8'd192, 5'sd0}},
      '{'{8'd255, 5'sd1}, '{8'd186, 5'sd0}}, '{'{8'd150, 5'sd0}, '{8'd146, -5'sd1}},
      '{'{8'd252, 5'sd1}, '{8'd138, -5'sd1}}, '{'{8'd227, 5'sd1}, '{8'd250, 5'sd0}},
      '{'{8'd202, 5'sd1}, '{8'd251, 5'sd0}}, '{'{8'd197, 5'sd1}, '{8'd130, -5'sd1}},
      '{'{8'd160, 5'sd1}, '{8'd199, 5'sd0}}, '{'{8'd143, 5'sd1}, '{8'd178, 5'sd0}},
      '{'{8'd140, 5'sd1}, '{8'd209, 5'sd0}}, '{'{8'd232, 5'sd2}, '{8'd144, 5'sd0}},
      '{'{8'd239, 5'sd2}, '{8'd178, 5'sd0}}, '{'{8'd195, 5'sd2}, '{8'd137, 5'sd0}}
  };
  // verilog_format: on


  // A quarter of the zone's bit rate, 2^22 (16 + z) / 32, needs no rounding
  function automatic zone_t zone_reset(int unsigned zone);
    zone_t entry = '0;
    entry.step      = zone_step_reset(zone);
    entry.vga       = 8'd128;
    entry.win_count = ZoneWinCountReset[zone];
    entry.res_count = WinCountWidth'(6);
    entry.delay     = ZoneDelayReset[zone];
    entry.refine    = ZoneRefineReset[zone];
    entry.tone_inc  = ToneWidth'((16 + zone) << 17);
    entry.acq_gain  = ZoneAcqGainReset[zone];
    entry.trk_gain  = ZoneTrkGainReset[zone];
    return entry;
  endfunction

  function automatic zone_t [Zones-1:0] zone_reset_table();
    for (int unsigned z = 0; z < Zones; z++) begin
      zone_reset_table[z] = zone_reset(z);
    end
  endfunction

  // Selected zone copied into the configuration
  function automatic cfg_t cfg_with_zone(cfg_t cfg, zone_t zone);
    cfg_t next = cfg;
    next.zone_step        = zone.step;
    next.zone_vga         = zone.vga;
    next.zone_win32       = zone.win32;
    next.zone_win_count   = zone.win_count;
    next.zone_res_count   = zone.res_count;
    next.zone_delay       = zone.delay;
    next.zone_refine      = zone.refine;
    next.zone_tone_inc    = zone.tone_inc;
    next.zone_acq_gain    = zone.acq_gain;
    next.zone_trk_gain    = zone.trk_gain;
    next.zone_pre_thresh  = zone.pre_thresh;
    next.zone_tone_target = zone.tone_target;
    return next;
  endfunction

  function automatic cfg_t cfg_reset();
    cfg_t cfg = '0;
    cfg.postcoder      = PostD2;
    cfg.dc_shift       = 4'd8;
    cfg.acq_bits       = 16'd256;
    cfg.pre_timeout    = 8'd32;
    cfg.lock_words     = 8'd32;
    cfg.lock_thresh    = 24'hFF_FFFF;
    cfg.freq_tol       = 16'd512;
    cfg.eq_tap[3]      = 10'sd32;
    cfg.eq_main_tap    = 4'd3;
    cfg.eq_step        = 4'd4;
    cfg.target.coef[0] = 3'sd1;
    cfg.target.coef[2] = -3'sd1;
    cfg.target.unit    = 5'd16;
    cfg.sync.length    = 6'd16;
    cfg.sync.win_lo    = 16'd96;
    cfg.sync.win_hi    = 16'd256;
    cfg.sector_bits    = 20'd32768;
    return cfg_with_zone(cfg, zone_reset(0));
  endfunction

  // Live taps read back their reset value before the equalizer reports them
  function automatic status_t status_reset();
    status_t status = '0;
    status.eq_tap[3] = 10'sd32;
    return status;
  endfunction

  localparam cfg_t CfgReset = cfg_reset();
  localparam status_t StatusReset = status_reset();
  localparam zone_t [Zones-1:0] ZoneReset = zone_reset_table();

  // ===========================================================================
  // Storage
  // ===========================================================================
  cfg_t                    cfg_d;
  cfg_t                    cfg_q;
  zone_t   [    Zones-1:0] zone_d;
  zone_t   [    Zones-1:0] zone_q;
  status_t                 status_q;
  logic    [         31:0] packets_q;
  logic    [         31:0] bad_packets_q;
  logic    [ IrqFlags-1:0] irq_status_q;
  logic    [ IrqFlags-1:0] irq_enable_q;
  logic    [         31:0] cause_count_q   [CauseCounters];

  // ===========================================================================
  // Address decode and read
  // ===========================================================================
  logic    [          9:0] word;
  logic    [          9:0] zone_word;
  logic                    tap_hit;
  logic    [          3:0] tap_index;
  logic                    zone_hit;
  logic    [ZoneWidth-1:0] zone_index;
  logic    [          2:0] zone_register;
  logic    [          9:0] cause_word;
  logic                    cause_hit;
  logic    [          2:0] cause_index;
  logic                    mapped;
  logic                    read_only;
  logic                    write_en;
  logic                    servo_hit;
  logic                    servo_read_only;
  logic                    servo_locked;
  logic    [         31:0] servo_rdata;

  assign word          = reg_addr_i[11:2];
  assign tap_index     = reg_addr_i[5:2];
  assign tap_hit       = (reg_addr_i[11:6] == EqTapOffset[11:6]) && (tap_index < 4'(Taps));

  // Zones span 0x100 to 0x2FF, which is not a power-of-two block
  assign zone_word     = word - ZoneOffset[11:2];
  assign zone_index    = zone_word[6:3];
  assign zone_register = zone_word[2:0];
  assign zone_hit      = (zone_word[9:7] == 3'd0) && (zone_register != ZoneUnmappedWord);

  assign cause_word    = word - CauseCountOffset[11:2];
  assign cause_index   = cause_word[2:0];
  assign cause_hit     = cause_word < 10'(CauseCounters);

  always_comb begin
    reg_rdata_o = '0;
    mapped      = 1'b1;
    read_only   = 1'b0;

    if (tap_hit) begin
      reg_rdata_o[TapWidth-1:0] = status_q.eq_tap[tap_index];
    end else if (servo_hit) begin
      reg_rdata_o = servo_rdata;
      read_only   = servo_read_only;
    end else if (zone_hit) begin
      reg_rdata_o = zone_read(zone_q[zone_index], zone_register);
    end else if (cause_hit) begin
      reg_rdata_o = cause_count_q[cause_index];
      read_only   = 1'b1;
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
        AcqBitsOffset[11:2]:     reg_rdata_o[15:0] = cfg_q.acq_bits;
        PreTimeoutOffset[11:2]:  reg_rdata_o[7:0] = cfg_q.pre_timeout;
        AgcGainOffset[11:2]:     reg_rdata_o = gain_pair_read(cfg_q.agc_gain, cfg_q.tone_gain);
        LockWordsOffset[11:2]:   reg_rdata_o[7:0] = cfg_q.lock_words;
        LockThreshOffset[11:2]:  reg_rdata_o[23:0] = cfg_q.lock_thresh;
        PhaseAdjOffset[11:2]:    reg_rdata_o[AngleWidth-1:0] = cfg_q.phase_adj;
        FreqTolOffset[11:2]:     reg_rdata_o[15:0] = cfg_q.freq_tol;
        EqCtrlOffset[11:2]: begin
          reg_rdata_o[3:0]  = cfg_q.eq_main_tap;
          reg_rdata_o[11:8] = cfg_q.eq_step;
        end
        StatusOffset[11:2]: begin
          reg_rdata_o[0]     = status_q.attempt;
          reg_rdata_o[1]     = status_q.packet;
          reg_rdata_o[2]     = status_q.hold;
          reg_rdata_o[6:4]   = status_q.acq_state;
          reg_rdata_o[7]     = status_q.freq_valid;
          reg_rdata_o[8]     = status_q.load_held;
          reg_rdata_o[9]     = status_q.load_refined;
          reg_rdata_o[15:12] = status_q.delay;
          read_only          = 1'b1;
        end
        NcoStepOffset[11:2]: begin
          reg_rdata_o[StepWidth-1:0] = status_q.nco_step;
          read_only                  = 1'b1;
        end
        VgaDcOffset[11:2]: begin
          reg_rdata_o[7:0]   = status_q.vga_code;
          reg_rdata_o[31:16] = status_q.dc;
          read_only          = 1'b1;
        end
        FreqIntOffset[11:2]: begin
          reg_rdata_o = status_q.freq;
          read_only   = 1'b1;
        end
        PacketsOffset[11:2]: begin
          reg_rdata_o = packets_q;
          read_only   = 1'b1;
        end
        BadPacketsOffset[11:2]: begin
          reg_rdata_o = bad_packets_q;
          read_only   = 1'b1;
        end
        LoadPhaseOffset[11:2]: begin
          reg_rdata_o[StepWidth-1:0] = status_q.load_phase;
          read_only                  = 1'b1;
        end
        LoadMagOffset[11:2]: begin
          reg_rdata_o[MagWidth-1:0] = status_q.load_mag;
          read_only                 = 1'b1;
        end
        IrqStatusOffset[11:2]:   reg_rdata_o[IrqFlags-1:0] = irq_status_q;
        IrqEnableOffset[11:2]:   reg_rdata_o[IrqFlags-1:0] = irq_enable_q;
        default:                 mapped = 1'b0;
      endcase
    end
  end

  assign reg_err_o = !mapped ||
      (reg_write_i && (read_only || servo_locked || (reg_strb_i != 4'hF)));
  assign write_en = reg_req_i && reg_write_i && !reg_err_o;

  // ===========================================================================
  // Servo registers
  // ===========================================================================
  // The bank swap takes the servo rise straight from the servo unit, because
  // it must land on the edge that ends the rise cycle.
  logic                            sv_en;
  servo_window_t [ ServoMarks-1:0] sv_mark;
  servo_window_t [ServoBursts-1:0] sv_burst;
  servo_bank_t                     sv_bank;

  nrc_servo_regs u_servo_regs (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .word_i      (word),
      .write_i     (write_en),
      .wdata_i     (reg_wdata_i),
      .hit_o       (servo_hit),
      .read_only_o (servo_read_only),
      .locked_o    (servo_locked),
      .rdata_o     (servo_rdata),
      .servo_rise_i(status_i.servo_rise),
      .drop_i      (status_q.sv_drop),
      .en_o        (sv_en),
      .mark_o      (sv_mark),
      .burst_o     (sv_burst),
      .bank_o      (sv_bank)
  );

  // ===========================================================================
  // Configuration registers
  // ===========================================================================
  always_comb begin
    cfg_d              = cfg_q;
    cfg_d.eq_tap_write = '0;
    zone_d             = zone_q;

    if (write_en) begin
      if (tap_hit) begin
        cfg_d.eq_tap[tap_index]       = reg_wdata_i[TapWidth-1:0];
        cfg_d.eq_tap_write[tap_index] = 1'b1;
      end else if (zone_hit) begin
        zone_d[zone_index] = zone_write(zone_q[zone_index], zone_register, reg_wdata_i[30:0]);
      end else begin
        case (word)
          CtrlOffset[11:2]: begin
            cfg_d.zone           = reg_wdata_i[3:0];
            cfg_d.preset_mode    = reg_wdata_i[4];
            cfg_d.preset_on_read = reg_wdata_i[5];
            cfg_d.dc_en          = reg_wdata_i[6];
            cfg_d.agc_en         = reg_wdata_i[7];
            cfg_d.adapt_en       = reg_wdata_i[8];
            cfg_d.postcoder      = postcoder_e'(reg_wdata_i[10:9]);
          end
          PhasePresetOffset[11:2]: cfg_d.phase_preset = reg_wdata_i[15:0];
          DcCtrlOffset[11:2]:      cfg_d.dc_shift = reg_wdata_i[3:0];
          TargetOffset[11:2]: begin
            cfg_d.target.coef[0] = reg_wdata_i[2:0];
            cfg_d.target.coef[1] = reg_wdata_i[6:4];
            cfg_d.target.coef[2] = reg_wdata_i[10:8];
            cfg_d.target.coef[3] = reg_wdata_i[14:12];
            cfg_d.target.unit    = reg_wdata_i[20:16];
          end
          SyncPatternOffset[11:2]: cfg_d.sync.pattern = reg_wdata_i;
          SyncCtrlOffset[11:2]: begin
            cfg_d.sync.length    = reg_wdata_i[5:0];
            cfg_d.sync.tolerance = reg_wdata_i[13:8];
          end
          SyncWinOffset[11:2]: begin
            cfg_d.sync.win_lo = reg_wdata_i[15:0];
            cfg_d.sync.win_hi = reg_wdata_i[31:16];
          end
          SectorBitsOffset[11:2]:  cfg_d.sector_bits = reg_wdata_i[19:0];
          SplitBitsOffset[11:2]:   cfg_d.split_bits = reg_wdata_i[19:0];
          AcqBitsOffset[11:2]:     cfg_d.acq_bits = reg_wdata_i[15:0];
          PreTimeoutOffset[11:2]:  cfg_d.pre_timeout = reg_wdata_i[7:0];
          AgcGainOffset[11:2]: begin
            cfg_d.agc_gain  = gain_write(reg_wdata_i[12:0]);
            cfg_d.tone_gain = gain_write(reg_wdata_i[28:16]);
          end
          LockWordsOffset[11:2]:   cfg_d.lock_words = reg_wdata_i[7:0];
          LockThreshOffset[11:2]:  cfg_d.lock_thresh = reg_wdata_i[23:0];
          PhaseAdjOffset[11:2]:    cfg_d.phase_adj = reg_wdata_i[AngleWidth-1:0];
          FreqTolOffset[11:2]:     cfg_d.freq_tol = reg_wdata_i[15:0];
          EqCtrlOffset[11:2]: begin
            cfg_d.eq_main_tap = reg_wdata_i[3:0];
            cfg_d.eq_step     = reg_wdata_i[11:8];
          end
          default:                 ;
        endcase
      end
    end

    // The selected zone is formed from the written values, so that a write
    // of CTRL.ZONE or of a zone field reaches every field on one edge. A
    // skew between the index and the fields reads as two changes.
    cfg_d = cfg_with_zone(cfg_d, zone_d[cfg_d.zone]);
  end

  // ===========================================================================
  // Start hold flag
  // ===========================================================================
  // Most fields of the argument are not read
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic cfg_t hold_fields(cfg_t cfg);
    /* verilator lint_on UNUSEDSIGNAL */
    cfg_t fields = '0;
    fields.zone             = cfg.zone;
    fields.phase_preset     = cfg.phase_preset;
    fields.zone_step        = cfg.zone_step;
    fields.zone_vga         = cfg.zone_vga;
    fields.zone_win32       = cfg.zone_win32;
    fields.zone_win_count   = cfg.zone_win_count;
    fields.zone_res_count   = cfg.zone_res_count;
    fields.zone_delay       = cfg.zone_delay;
    fields.zone_refine      = cfg.zone_refine;
    fields.zone_tone_inc    = cfg.zone_tone_inc;
    fields.zone_acq_gain    = cfg.zone_acq_gain;
    fields.zone_trk_gain    = cfg.zone_trk_gain;
    fields.zone_pre_thresh  = cfg.zone_pre_thresh;
    fields.zone_tone_target = cfg.zone_tone_target;
    fields.sector_bits      = cfg.sector_bits;
    fields.split_bits       = cfg.split_bits;
    return fields;
  endfunction

  // The acquisition front holds a start in the word in which a hold field
  // changes. The compare is made here on cfg_d and registered, because in
  // the front it would lie in series with the start.
  logic zone_change_d;
  logic zone_change_q;

  assign zone_change_d = (hold_fields(cfg_d) != hold_fields(cfg_q));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_q         <= CfgReset;
      zone_q        <= ZoneReset;
      zone_change_q <= 1'b0;
    end else begin
      cfg_q         <= cfg_d;
      zone_q        <= zone_d;
      zone_change_q <= zone_change_d;
    end
  end

  // The swap takes the servo rise unregistered
  logic unused_status;
  assign unused_status = status_q.servo_rise;

  // The servo fields and the zone-change flag of cfg_q stay at reset, since
  // they are registered apart
  always_comb begin
    cfg_o             = cfg_q;
    cfg_o.zone_change = zone_change_q;
    cfg_o.sv_en       = sv_en;
    cfg_o.sv_mark     = sv_mark;
    cfg_o.sv_burst    = sv_burst;
    cfg_o.sv_bank     = sv_bank;
  end

  // ===========================================================================
  // Status and packet counters
  // ===========================================================================
  // The counters take the registered pulses and trail the framer by a cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      status_q      <= StatusReset;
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
  // Interrupt flags and enables
  // ===========================================================================
  logic [IrqFlags-1:0] irq_set;
  logic [IrqFlags-1:0] irq_clear;
  logic [IrqFlags-1:0] irq_status_d;
  logic                irq_q;
  logic                enable_write;

  always_comb begin
    irq_set              = '0;
    irq_set[IrqPacket]   = status_q.packet_done;
    irq_set[IrqBad]      = status_q.packet_bad;
    irq_set[IrqOverflow] = status_q.overflow;
    irq_set[IrqLock]     = status_q.lock_lost;
    irq_set[IrqSvResult] = status_q.sv_result;
    irq_set[IrqSvDrop]   = status_q.sv_drop;
  end

  assign irq_clear = (write_en && (word == IrqStatusOffset[11:2])) ? reg_wdata_i[IrqFlags-1:0] : '0;
  assign irq_status_d = (irq_status_q & ~irq_clear) | irq_set;
  assign enable_write = write_en && (word == IrqEnableOffset[11:2]);

  // The OR is registered so that the pclk_i synchronizer samples a flop
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_status_q <= '0;
      irq_enable_q <= '0;
      irq_q        <= 1'b0;
    end else begin
      irq_status_q <= irq_status_d;
      if (enable_write) begin
        irq_enable_q <= reg_wdata_i[IrqFlags-1:0];
      end
      irq_q <= |(irq_status_q & irq_enable_q);
    end
  end

  assign irq_o = irq_q;

  // ===========================================================================
  // Cause counters
  // ===========================================================================
  // A packet is counted under OVERFLOW at its first dropped beat. Later drops
  // of the same packet, up to its last beat, are not counted again.
  logic [CauseCounters-1:0] cause_step;
  logic                     overflow_packet_q;

  always_comb begin
    for (int c = 0; c < CauseCounters - 1; c++) begin
      cause_step[c] = status_q.packet_done && (status_q.packet_cause == cause_e'(c + 1));
    end
    cause_step[CauseCounters-1] = status_q.overflow && !overflow_packet_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      overflow_packet_q <= 1'b0;
      for (int c = 0; c < CauseCounters; c++) begin
        cause_count_q[c] <= '0;
      end
    end else begin
      if (status_q.packet_done) begin
        overflow_packet_q <= 1'b0;
      end else if (status_q.overflow) begin
        overflow_packet_q <= 1'b1;
      end
      for (int c = 0; c < CauseCounters; c++) begin
        if (cause_step[c]) begin
          cause_count_q[c] <= cause_count_q[c] + 32'd1;
        end
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `NRC_ASSERT(BadWithDone_A, status_i.packet_bad |-> status_i.packet_done)
  `NRC_ASSERT(AcqStateLegal_A, status_i.acq_state != AcqRsvd)
  `NRC_ASSERT(ZoneSelected_A, !write_en && (cfg_q.eq_tap_write == '0) |-> cfg_q == cfg_d)
  `NRC_ASSERT(ZoneFieldsCurrent_A, cfg_q == cfg_with_zone(cfg_q, zone_q[cfg_q.zone]))
  `NRC_ASSERT(TapWriteOnePulse_A, $onehot0(cfg_q.eq_tap_write))
  `NRC_ASSERT(TapWriteFromAccess_A, cfg_q.eq_tap_write != '0 |-> $past(write_en && tap_hit))
  `NRC_ASSERT(OneBlockHit_A, $onehot0({tap_hit, servo_hit, zone_hit, cause_hit}))
  `NRC_ASSERT(LockedWriteRefused_A, reg_write_i && servo_locked |-> reg_err_o)
  `NRC_ASSERT(WriteOnlyWhenLegal_A, write_en |-> mapped && !read_only && (reg_strb_i == 4'hF))
  `NRC_ASSERT(PartialWriteRefused_A, reg_write_i && (reg_strb_i != 4'hF) |-> reg_err_o)
  `NRC_ASSERT(ReadOnlyWriteRefused_A, reg_write_i && read_only |-> reg_err_o)
  `NRC_ASSERT(UnmappedRefused_A, !mapped |-> reg_err_o && (reg_rdata_o == '0))
  `NRC_ASSERT(ZoneOnlyByWrite_A, !$past(write_en) |-> $stable(zone_q) && $stable(cfg_q.zone))
  `NRC_ASSERT(ZoneChangeByWrite_A, zone_change_q |-> $past(write_en))
  `NRC_ASSERT(HoldFlagApart_A, !cfg_q.zone_change)
  `NRC_ASSERT(ZoneHitInRange_A, zone_hit |-> reg_addr_i inside {[ZoneOffset : ZoneEndOffset - 1]})
  `NRC_ASSERT(ZoneHitMapped_A, zone_hit |-> reg_addr_i[4:2] != ZoneUnmappedWord)
  `NRC_ASSERT(FlagClearedByWrite_A, ($past(irq_status_q) & ~$past(irq_clear) & ~irq_status_q) == '0)
  `NRC_ASSERT(FlagSetByEvent_A, (irq_status_q & ~$past(irq_status_q) & ~$past(irq_set)) == '0)
  `NRC_ASSERT(FlagSetWins_A, (irq_status_q & $past(irq_set)) == $past(irq_set))
  `NRC_ASSERT(IrqFromFlop_A, irq_o == $past(|(irq_status_q & irq_enable_q)))
  `NRC_ASSERT(EnableOnlyByWrite_A, $changed(irq_enable_q) |-> $past(enable_write))
  `NRC_ASSERT(PacketCountStep_A, packets_q == $past(packets_q + 32'(status_q.packet_done)))
  `NRC_ASSERT(BadCountStep_A, bad_packets_q == $past(bad_packets_q + 32'(status_q.packet_bad)))
  `NRC_ASSERT(OneCausePerPacket_A, $onehot0(cause_step[CauseCounters-2:0]))
  `NRC_ASSERT(OverflowCountOnce_A, overflow_packet_q |-> !cause_step[CauseCounters-1])

  `NRC_ASSERT(CauseWithPacket_A,
              status_i.packet_bad || !status_i.packet_done || (status_i.packet_cause == CauseNone))

endmodule
