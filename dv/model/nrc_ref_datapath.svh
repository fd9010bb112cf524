// =============================================================================
// nrc_ref_datapath.svh : interpolator and equalizer reference classes
// =============================================================================

// =============================================================================
// Interpolator coefficients
// =============================================================================
class nrc_ref_coef;

  // Rows are phases 0 to 31, columns taps -3 to 4, as listed in the
  // specification.
  static const int table_q[Phases][8] = '{
      '{   3,   -5,   12,  235,   12,   -4,    2,    1},
      '{   2,   -3,    6,  234,   19,   -6,    3,    1},
      '{   1,    0,   -1,  234,   26,   -8,    3,    1},
      '{   1,    1,   -5,  231,   35,  -12,    5,    0},
      '{   1,    2,  -10,  228,   43,  -14,    6,    0},
      '{   0,    4,  -15,  225,   52,  -17,    7,    0},
      '{   0,    6,  -19,  221,   61,  -20,    8,   -1},
      '{  -1,    7,  -22,  216,   70,  -22,    9,   -1},
      '{  -1,    8,  -25,  211,   79,  -24,    9,   -1},
      '{  -1,    9,  -28,  205,   89,  -27,   11,   -2},
      '{  -2,   11,  -31,  200,   97,  -28,   11,   -2},
      '{  -2,   11,  -32,  192,  107,  -30,   12,   -2},
      '{  -2,   12,  -34,  186,  116,  -32,   12,   -2},
      '{  -2,   13,  -35,  178,  126,  -34,   13,   -3},
      '{  -3,   13,  -36,  170,  135,  -34,   13,   -2},
      '{  -3,   14,  -36,  161,  145,  -36,   14,   -3},
      '{  -3,   14,  -36,  153,  153,  -36,   14,   -3},
      '{  -3,   14,  -36,  145,  161,  -36,   14,   -3},
      '{  -2,   13,  -34,  135,  170,  -36,   13,   -3},
      '{  -3,   13,  -34,  126,  178,  -35,   13,   -2},
      '{  -2,   12,  -32,  116,  186,  -34,   12,   -2},
      '{  -2,   12,  -30,  107,  192,  -32,   11,   -2},
      '{  -2,   11,  -28,   97,  200,  -31,   11,   -2},
      '{  -2,   11,  -27,   89,  205,  -28,    9,   -1},
      '{  -1,    9,  -24,   79,  211,  -25,    8,   -1},
      '{  -1,    9,  -22,   70,  216,  -22,    7,   -1},
      '{  -1,    8,  -20,   61,  221,  -19,    6,    0},
      '{   0,    7,  -17,   52,  225,  -15,    4,    0},
      '{   0,    6,  -14,   43,  228,  -10,    2,    1},
      '{   0,    5,  -12,   35,  231,   -5,    1,    1},
      '{   1,    3,   -8,   26,  234,   -1,    0,    1},
      '{   1,    3,   -6,   19,  234,    6,   -3,    2}
  };

  static function int c(int phi, int t);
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
    return int'(nrc_sat(nrc_round(acc, 6), 8));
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
    return int'(nrc_sat(nrc_round(acc, 7), 7));
  endfunction

endclass
