// =============================================================================
// nrc_ref_servo.svh : servo estimator, weight banks and registers
// =============================================================================

// verilog_format: off
localparam int ServoWindows    = 8;
localparam int ServoTaps       = 16;
localparam int ServoMarkMax    = 16;
localparam int ServoPeriodMin  = 4;
localparam int ServoPeriodMax  = 16;
localparam int ServoCordicBits = 26;
// verilog_format: on

// =============================================================================
// One weight bank
// =============================================================================
typedef struct {
  int          weight[ServoTaps];
  int          tmpl_i[ServoTaps];
  int          tmpl_q[ServoTaps];
  int unsigned period;
  int unsigned phase_k;
  int unsigned burst_k;
} nrc_servo_bank_t;

// Window k is a clock mark for k < 4 and burst k - 4 otherwise
typedef struct {
  int unsigned start;
  int unsigned length;
} nrc_servo_window_t;

// One result, before the FIFO
typedef struct {
  int unsigned value;
  int          window;
  bit          burst;
  int unsigned wedge;
  longint      last_word;
  longint      last_sample;
} nrc_servo_result_t;

class nrc_ref_servo;

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  bit                       enable;
  bit                       swap_pending;
  int                       active;
  bit                       drop_flag;
  int unsigned              drops;
  logic              [31:0] mark_reg     [           4];
  logic              [31:0] burst_reg    [           4];
  nrc_servo_bank_t          banks        [           2];

  // ---------------------------------------------------------------------------
  // Wedge in progress
  // ---------------------------------------------------------------------------
  bit                       last_gate;
  int                       dc_last;
  bit                       in_wedge;
  bit                       latched;
  longint                   rise_word;
  int unsigned              wedge_count;
  int unsigned              wedge_number;
  bit                       wedge_enable;
  nrc_servo_window_t        windows      [ServoWindows];
  bit                       done         [ServoWindows];
  nrc_servo_bank_t          bank;
  int                       samples      [           $];

  // results in the order of their last samples
  nrc_servo_result_t        results      [           $];

  function new();
    enable       = 0;
    swap_pending = 0;
    active       = 0;
    drop_flag    = 0;
    drops        = 0;
    foreach (mark_reg[k]) mark_reg[k] = '0;
    foreach (burst_reg[k]) burst_reg[k] = '0;
    foreach (banks[b]) banks[b] = empty_bank();
    last_gate   = 0;
    dc_last     = 0;
    in_wedge    = 0;
    latched     = 0;
    wedge_count = 0;
  endfunction

  static function nrc_servo_bank_t empty_bank();
    nrc_servo_bank_t empty;
    foreach (empty.weight[i]) begin
      empty.weight[i] = 0;
      empty.tmpl_i[i] = 0;
      empty.tmpl_q[i] = 0;
    end
    empty.period  = 0;
    empty.phase_k = 0;
    empty.burst_k = 0;
    return empty;
  endfunction

  // ===========================================================================
  // Arithmetic
  // ===========================================================================
  static function longint wrap(longint value, int bits);
    longint field = value & ((longint'(1) << bits) - 1);
    if (field[bits-1]) return field - (longint'(1) << bits);
    return field;
  endfunction

  static function int unsigned sat_u16(longint value);
    if (value < 0) return 0;
    if (value > 'hFFFF) return 'hFFFF;
    return int'(value);
  endfunction

  static function int atan_step(int i);
    real pi = 3.14159265358979323846;
    return int'($floor(65536.0 * $atan(2.0 ** (-real'(i))) / (2.0 * pi) + 0.5));
  endfunction

  // Vectoring CORDIC on 24-bit inputs, registers two bits wider
  static function void cordic(longint x_in, longint y_in, output longint magnitude,
                              output int angle);
    longint x = wrap(x_in, ServoCordicBits);
    longint y = wrap(y_in, ServoCordicBits);
    int     a = 0;

    if (x < 0) begin
      x = wrap(-x, ServoCordicBits);
      y = wrap(-y, ServoCordicBits);
      a = 'h8000;
    end

    for (int i = 0; i < 16; i++) begin
      longint x_shift = x >>> i;
      longint y_shift = y >>> i;
      if (y >= 0) begin
        x = wrap(x + y_shift, ServoCordicBits);
        y = wrap(y - x_shift, ServoCordicBits);
        a += atan_step(i);
      end else begin
        x = wrap(x - y_shift, ServoCordicBits);
        y = wrap(y + x_shift, ServoCordicBits);
        a -= atan_step(i);
      end
    end
    magnitude = x;
    angle = a & 'hFFFF;
  endfunction

  static function int unsigned clamp_period(int unsigned period);
    if (period < ServoPeriodMin) return ServoPeriodMin;
    if (period > ServoPeriodMax) return ServoPeriodMax;
    return period;
  endfunction

  static function int unsigned mark_length(int unsigned length);
    return (length > ServoMarkMax) ? ServoMarkMax : length;
  endfunction

  // ===========================================================================
  // Window values
  // ===========================================================================
  static function longint mark_sum(const ref int xd[$], input int unsigned start,
                                   input int unsigned length, input nrc_servo_bank_t b);
    longint sum = 0;
    for (int i = 0; i < int'(length); i++) sum += longint'(xd[start+i]) * b.weight[i];
    return sum;
  endfunction

  static function int unsigned mark_value(const ref int xd[$], input int unsigned start,
                                          input int unsigned length, input nrc_servo_bank_t b);
    longint sum = mark_sum(xd, start, mark_length(length), b);
    return int'(nrc_sat((-(sum * longint'(b.phase_k))) >>> 16, 16)) & 'hFFFF;
  endfunction

  static function void burst_sums(const ref int xd[$], input int unsigned start,
                                  input int unsigned length, input nrc_servo_bank_t b,
                                  output longint in_phase, output longint quadrature);
    int unsigned period = clamp_period(b.period);
    in_phase   = 0;
    quadrature = 0;
    for (int i = 0; i < int'(length); i++) begin
      in_phase += longint'(xd[start+i]) * b.tmpl_i[i%period];
      quadrature += longint'(xd[start+i]) * b.tmpl_q[i%period];
    end
  endfunction

  static function int unsigned burst_value(const ref int xd[$], input int unsigned start,
                                           input int unsigned length, input nrc_servo_bank_t b);
    longint in_phase;
    longint quadrature;
    longint magnitude;
    int     angle;
    burst_sums(xd, start, length, b, in_phase, quadrature);
    cordic(nrc_sat(in_phase >>> 4, 24), nrc_sat(quadrature >>> 4, 24), magnitude, angle);
    return sat_u16((magnitude * longint'(b.burst_k)) >> 16);
  endfunction

  static function int unsigned window_value(const ref int xd[$], input nrc_servo_window_t window,
                                            input bit burst, input nrc_servo_bank_t b);
    if (burst) return burst_value(xd, window.start, window.length, b);
    return mark_value(xd, window.start, window.length, b);
  endfunction

  // Samples a window covers, zero when it is off
  static function int unsigned span(nrc_servo_window_t window, bit burst);
    if (burst) return window.length;
    return mark_length(window.length);
  endfunction

  // ===========================================================================
  // Registers
  // ===========================================================================
  static function bit owns(int unsigned addr);
    int unsigned a = addr & 'hFFC;
    if (a >= AddrSvCtrl && a <= AddrSvBurstK) return is_mapped(a);
    return a >= AddrSvWeight && a < AddrSvTemplate + 4 * ServoTaps;
  endfunction

  static function bit is_mapped(int unsigned a);
    if (a == AddrSvCtrl || a == AddrSvDrops) return 1;
    if (a >= AddrSvMark && a < AddrSvMark + 16) return 1;
    if (a >= AddrSvBurst && a < AddrSvBurst + 16) return 1;
    if (a == AddrSvPeriod || a == AddrSvPhaseK || a == AddrSvBurstK) return 1;
    return a >= AddrSvWeight && a < AddrSvTemplate + 4 * ServoTaps;
  endfunction

  static function bit is_bank(int unsigned addr);
    int unsigned a = addr & 'hFFC;
    if (a == AddrSvPeriod || a == AddrSvPhaseK || a == AddrSvBurstK) return 1;
    return a >= AddrSvWeight && a < AddrSvTemplate + 4 * ServoTaps;
  endfunction

  // A write that completes with PSLVERR and no effect
  function bit write_error(int unsigned addr);
    int unsigned a = addr & 'hFFC;
    if (a == AddrSvDrops) return 1;
    return is_bank(a) && swap_pending;
  endfunction

  function void reg_write(int unsigned addr, logic [31:0] data);
    int unsigned a = addr & 'hFFC;
    int          shadow = 1 - active;
    if (write_error(a)) return;
    if (a == AddrSvCtrl) begin
      enable = data[0];
      if (data[1]) swap_pending = 1;
      if (data[3]) drop_flag = 0;
    end else if (a >= AddrSvMark && a < AddrSvMark + 16) begin
      mark_reg[(a-AddrSvMark)/4] = data & 32'h001F_1FFF;
    end else if (a >= AddrSvBurst && a < AddrSvBurst + 16) begin
      burst_reg[(a-AddrSvBurst)/4] = data & 32'h07FF_1FFF;
    end else if (a == AddrSvPeriod) begin
      banks[shadow].period = data[4:0];
    end else if (a == AddrSvPhaseK) begin
      banks[shadow].phase_k = data[15:0];
    end else if (a == AddrSvBurstK) begin
      banks[shadow].burst_k = data[15:0];
    end else if (a >= AddrSvTemplate) begin
      int n = int'((a - AddrSvTemplate) / 4);
      banks[shadow].tmpl_i[n] = nrc_sext(data[7:0], 8);
      banks[shadow].tmpl_q[n] = nrc_sext(data[23:16], 8);
    end else if (a >= AddrSvWeight) begin
      banks[shadow].weight[(a-AddrSvWeight)/4] = nrc_sext(data[9:0], 10);
    end
  endfunction

  function logic [31:0] reg_read(int unsigned addr);
    int unsigned a = addr & 'hFFC;
    int          shadow = 1 - active;
    if (a == AddrSvCtrl) return {28'd0, drop_flag, 1'(active), swap_pending, enable};
    if (a == AddrSvDrops) return drops;
    if (a >= AddrSvMark && a < AddrSvMark + 16) return mark_reg[(a-AddrSvMark)/4];
    if (a >= AddrSvBurst && a < AddrSvBurst + 16) return burst_reg[(a-AddrSvBurst)/4];
    if (a == AddrSvPeriod) return 32'(banks[shadow].period);
    if (a == AddrSvPhaseK) return 32'(banks[shadow].phase_k);
    if (a == AddrSvBurstK) return 32'(banks[shadow].burst_k);
    if (a >= AddrSvTemplate && a < AddrSvTemplate + 4 * ServoTaps) begin
      int n = int'((a - AddrSvTemplate) / 4);
      return {8'd0, 8'(banks[shadow].tmpl_q[n]), 8'd0, 8'(banks[shadow].tmpl_i[n])};
    end
    if (a >= AddrSvWeight && a < AddrSvTemplate) begin
      return 32'(banks[shadow].weight[(a-AddrSvWeight)/4]) & 32'h3FF;
    end
    return '0;
  endfunction

  // Drops seen at the port, which the model cannot time by itself
  function void note_drops(int unsigned count);
    if (count == 0) return;
    drops += count;
    drop_flag = 1;
  endfunction

  // ===========================================================================
  // Configuration as the register file hands it to the unit
  // ===========================================================================
  function void set_window(int k, int unsigned start, int unsigned length);
    if (k < 4) mark_reg[k] = (32'(length & 'h1F) << 16) | 32'(start & 'h1FFF);
    else burst_reg[k-4] = (32'(length & 'h7FF) << 16) | 32'(start & 'h1FFF);
  endfunction

  function nrc_servo_window_t window_reg(int k);
    nrc_servo_window_t window;
    logic [31:0] field = (k < 4) ? mark_reg[k] : burst_reg[k-4];
    window.start  = field[12:0];
    window.length = (k < 4) ? 32'(field[20:16]) : 32'(field[26:16]);
    return window;
  endfunction

  // ===========================================================================
  // One captured word of DC-free samples
  // ===========================================================================
  function void step_xd(longint w, const ref int xd[8], input bit gate);
    if (gate && !last_gate) begin
      in_wedge     = 1;
      latched      = 0;
      rise_word    = w;
      wedge_number = wedge_count & 'hFF;
      wedge_count++;
      samples.delete();
    end
    last_gate = gate;
    if (!in_wedge) return;

    // latch at edge w_r + 1, which the gate of word w_r + 1 does not affect
    if (!latched && w == rise_word + 1) latch();
    if (gate) for (int k = 0; k < 8; k++) samples.push_back(xd[k]);
    if (latched) finish_windows();
    if (!gate) in_wedge = 0;
  endfunction

  // Front end copy xd[n] = 4 x[n] - (dc_{w-2} >>> 8). Called before the DC
  // update of word w, so dc_now is dc_{w-1}.
  function void step(longint w, logic [47:0] adc, input int dc_now, input bit gate);
    int xd[8];
    foreach (xd[k]) xd[k] = 4 * nrc_sext(adc >> (6 * k), 6) - (dc_last >>> 8);
    dc_last = dc_now;
    step_xd(w, xd, gate);
  endfunction

  function void latch();
    latched = 1;
    if (swap_pending) begin
      active = 1 - active;
      swap_pending = 0;
    end
    bank = banks[active];
    wedge_enable = enable;
    foreach (windows[k]) begin
      windows[k] = window_reg(k);
      done[k] = !wedge_enable || span(windows[k], k >= 4) == 0;
    end
  endfunction

  // Windows whose last sample has been captured, in the order of that sample
  function void finish_windows();
    forever begin
      int     next = -1;
      longint next_last = 0;
      foreach (windows[k]) begin
        longint last;
        if (done[k]) continue;
        last = longint'(windows[k].start) + span(windows[k], k >= 4) - 1;
        if (last >= samples.size()) continue;
        if (next < 0 || last < next_last) begin
          next = k;
          next_last = last;
        end
      end
      if (next < 0) return;
      done[next] = 1;
      begin
        nrc_servo_result_t result;
        result.value       = window_value(samples, windows[next], next >= 4, bank);
        result.window      = next % 4;
        result.burst       = next >= 4;
        result.wedge       = wedge_number;
        result.last_sample = next_last;
        result.last_word   = rise_word + next_last / 8;
        results.push_back(result);
      end
    end
  endfunction

  // Beat of the servo stream for a result
  static function logic [31:0] beat_of(nrc_servo_result_t result, bit dropped);
    return {8'(result.wedge), 4'd0, dropped, result.burst, 2'(result.window), 16'(result.value)};
  endfunction

endclass
