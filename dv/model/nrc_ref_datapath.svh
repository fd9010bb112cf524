// =============================================================================
// nrc_ref_datapath.svh : interpolator and equalizer reference classes
// =============================================================================

// =============================================================================
// Interpolator coefficients
// =============================================================================
class nrc_ref_coef;

  static int table_q[Phases][8];
  static bit built = 0;

  static function void build();
    real pi = 3.14159265358979323846;
    for (int phi = 0; phi < Phases; phi++) begin
      real h[8];
      real total = 0.0;
      int sum = 0;
      int nearest = (phi < Phases / 2) ? 3 : 4;

      // windowed sinc
      for (int i = 0; i < 8; i++) begin
        real u = real'(i - 3) - real'(phi) / 32.0;
        real sinc = (u == 0.0) ? 1.0 : $sin(pi * u) / (pi * u);
        h[i] = sinc * (0.54 + 0.46 * $cos(pi * u / 4.0));
        total += h[i];
      end

      // quantize and force unit DC gain
      for (int i = 0; i < 8; i++) begin
        table_q[phi][i] = int'($floor(256.0 * h[i] / total + 0.5));
        sum += table_q[phi][i];
      end
      table_q[phi][nearest] -= sum - 256;
    end
    built = 1;
  endfunction

  static function int c(int phi, int t);
    if (!built) build();
    if (phi < 0 || phi >= Phases || t < -3 || t > 4) return 0;
    return table_q[phi][t+3];
  endfunction

endclass

// =============================================================================
// Interpolator
// =============================================================================
class nrc_ref_interp;

  static function int y(int x[24], int m, int phi, int dc);
    longint acc = 0;
    for (int t = -3; t <= 4; t++) begin
      acc += longint'(nrc_ref_coef::c(phi, t)) * x[8+m+t];
    end
    acc -= dc >>> 2;
    return int'(nrc_sat(nrc_round(acc, 4), 12));
  endfunction

endclass

// =============================================================================
// Equalizer
// =============================================================================
class nrc_ref_eq;

  int taps[Taps];
  int history[Taps];

  // Taps start at the register reset values (unit gain on tap 3).
  function new();
    foreach (taps[i]) taps[i] = (i == 3) ? 32 : 0;
    foreach (history[i]) history[i] = 0;
  endfunction

  function void set_taps(int g[10]);
    foreach (taps[i]) taps[i] = g[i];
  endfunction

  function int push(int y);
    longint acc = 0;
    for (int i = Taps - 1; i > 0; i--) history[i] = history[i-1];
    history[0] = y;
    foreach (taps[i]) acc += longint'(taps[i]) * history[i];
    return int'(nrc_sat(nrc_round(acc, 9), 7));
  endfunction

endclass
