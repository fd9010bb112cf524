// =============================================================================
// nrc_ref_acq.svh : slicer, correlator, CORDIC and preamble fit
// =============================================================================

// =============================================================================
// Slicer
// =============================================================================
class nrc_ref_slicer;

  int levels[$];
  int unit;

  // Target starts at the register reset value (PR4, U = 16).
  function new();
    int f[4] = '{1, 0, -1, 0};
    set_target(f, 16);
  endfunction

  function void set_target(int f[4], int u);
    bit seen[int];
    for (int pattern = 0; pattern < 16; pattern++) begin
      int q = 0;
      for (int i = 0; i < 4; i++) q += pattern[i] ? f[i] : -f[i];
      seen[q] = 1;
    end
    // Ascending by value. Queue sort() in Verilator orders ints as unsigned.
    levels.delete();
    for (int q = -64; q <= 64; q++) if (seen.exists(q)) levels.push_back(q);
    unit = u;
  endfunction

  // A sample on the midpoint takes the upper level.
  function int decide(int z);
    int c = levels[0];
    for (int i = 1; i < levels.size(); i++) begin
      if (2 * z >= unit * (levels[i-1] + levels[i])) c = levels[i];
    end
    return c;
  endfunction

endclass

// =============================================================================
// Preamble arithmetic
// =============================================================================
class nrc_ref_acq;

  // ---------------------------------------------------------------------------
  // Reference tone table
  // ---------------------------------------------------------------------------
  static function int tone(int k);
    real pi = 3.14159265358979323846;
    return int'($floor(127.0 * $cos(2.0 * pi * real'(k & 255) / 256.0) + 0.5));
  endfunction

  // ---------------------------------------------------------------------------
  // Vectoring CORDIC
  // ---------------------------------------------------------------------------
  static function int cordic_step(int i);
    real pi = 3.14159265358979323846;
    return int'($floor(65536.0 * $atan($pow(2.0, -real'(i))) / (2.0 * pi) + 0.5));
  endfunction

  // Widths are unbounded here. Two guard bits give the same result, because
  // the growth is at most 1.647 times the square root of two.
  static function void cordic(longint x_in, longint y_in, output longint magnitude,
                              output int angle);
    longint x = x_in;
    longint y = y_in;
    int     a = 0;

    if (x < 0) begin
      x = -x;
      y = -y;
      a = 'h8000;
    end

    for (int i = 0; i < 16; i++) begin
      longint dx = y >>> i;
      longint dy = x >>> i;
      if (y >= 0) begin
        x += dx;
        y -= dy;
        a += cordic_step(i);
      end else begin
        x -= dx;
        y += dy;
        a -= cordic_step(i);
      end
    end

    magnitude = x;
    angle = a & 'hFFFF;
  endfunction

  static function int cordic_angle(longint x, longint y);
    longint magnitude;
    int     angle;
    cordic(x, y, magnitude, angle);
    return angle;
  endfunction

  // ---------------------------------------------------------------------------
  // Tone image removal
  // ---------------------------------------------------------------------------
  // Y = (127 N Z - J conj(Z)) >>> 12, each part clamped to 24 bits
  static function void remove_image(longint z_re, longint z_im, longint j_re, longint j_im, int n,
                                    output longint y_re, output longint y_im);
    longint scale = 127 * n;
    y_re = nrc_sat((scale * z_re - (j_re * z_re + j_im * z_im)) >>> 12, 24);
    y_im = nrc_sat((scale * z_im - (j_im * z_re - j_re * z_im)) >>> 12, 24);
  endfunction

  // ---------------------------------------------------------------------------
  // Least-squares fit over the last W windows
  // ---------------------------------------------------------------------------
  static function int log2_window(int n);
    return (n == 32) ? 5 : 4;
  endfunction

  static function longint fit_slope_weight(int w);
    longint d = longint'(w) * (w * w - 1);
    return (2 * 393216 + d) / (2 * d);
  endfunction

  static function longint fit_mean_weight(int w);
    return (2 * 65536 + w) / (2 * w);
  endfunction

  // Window 0 is left out when it opened its search and either its magnitude
  // is below 7/8 of the mean of windows 1 to W-2, or it is below that mean
  // and its angle lies more than 1/64 cycle above their least-squares line.
  // The last window enters neither test.
  static function int first_left_out(int psi[$], longint magnitude[$], bit first_of_search);
    int     w = psi.size();
    longint rest = 0;
    longint height = 0;
    if (!first_of_search || w < 3) return 0;
    for (int m = 1; m <= w - 2; m++) rest += magnitude[m];

    // magnitude test
    if (8 * (w - 2) * magnitude[0] < 7 * rest) return 1;

    // angle test
    if (w < 4 || (w - 2) * magnitude[0] >= rest) return 0;
    for (int m = 1; m <= w - 2; m++)
      height += (3 * m - 2 * w + 3) * nrc_sext(psi[m] - psi[0], AngleBits);
    return (height > 512 * (w - 2) * (w - 3)) ? 1 : 0;
  endfunction

  // psi[0] belongs to the window that starts at sample first_sample and stays
  // the angle origin when the fit starts at window skip.
  static function void fit(int psi[$], int n, longint first_sample, longint load_sample, int skip,
                           output longint sigma, output int psi_load);
    int     w = psi.size();
    int     v = w - skip;
    longint s1 = 0;
    longint s2 = 0;
    longint mean;
    longint centre = first_sample + n * skip + n * v / 2;
    longint angle;

    for (int m = skip; m < w; m++) begin
      int d = nrc_sext(psi[m] - psi[0], AngleBits);
      s1 += d;
      s2 += (2 * (m - skip) - v + 1) * d;
    end
    sigma = (s2 * fit_slope_weight(v)) >>> 16;
    mean = (s1 * fit_mean_weight(v)) >>> 16;
    angle = psi[0] + mean + ((sigma * (load_sample - centre)) >>> log2_window(n));
    psi_load = int'(angle & 'hFFFF);
  endfunction

  // ---------------------------------------------------------------------------
  // Load values
  // ---------------------------------------------------------------------------
  static function longint freq_add(int unsigned zone_step, longint sigma, int n);
    longint square = (longint'(zone_step) * zone_step) >> 20;
    return -((square * sigma) >>> (8 + log2_window(n)));
  endfunction

  // Step offset for one slot that moves the later bits by 4·dpsi/2^16 bit
  static function longint phase_kick(int unsigned zone_step, int dpsi);
    longint square = (longint'(zone_step) * zone_step) >> 20;
    return -((square * dpsi) >>> 19);
  endfunction

  static function int clamp_dpsi(int psi_refined, int psi_line);
    int dpsi = nrc_sext(psi_refined - psi_line, AngleBits);
    if (dpsi < -KickLimit) return -KickLimit;
    if (dpsi > KickLimit - 1) return KickLimit - 1;
    return dpsi;
  endfunction

  // Both vectors are scaled up before the CORDIC to keep their angles.
  static function int required_phase(int f[4], int g[10], int adjust);
    longint target_re = f[0] - f[2];
    longint target_im = -(f[1] - f[3]);
    longint eq_re = g[0] - g[2] + g[4] - g[6] + g[8];
    longint eq_im = -(g[1] - g[3] + g[5] - g[7] + g[9]);
    int     target_angle = cordic_angle(4096 * target_re, 4096 * target_im);
    int     eq_angle = cordic_angle(256 * eq_re, 256 * eq_im);
    int     angle = target_angle - eq_angle - 32'sh2000 + adjust;
    return angle & 'hFFFF;
  endfunction

  // Offset of the first bit of the load word, UQ0.16 of a bit.
  static function int bit_offset(int required, int psi_load, int unsigned theta_load);
    int distance = required - psi_load - int'(theta_load >> 8);
    return (4 * distance) & 'hFFFF;
  endfunction

endclass
