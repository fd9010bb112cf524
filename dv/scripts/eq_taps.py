#!/usr/bin/env python3
# =============================================================================
# eq_taps.py : least-squares equalizer taps for test channels
# =============================================================================
"""Least-squares equalizer taps for the Lorentzian test channel."""

import argparse
import math
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "rtl", "interp"))
from gen_coef import build_table  # noqa: E402

TAPS = 10
TAP_MIN = -512
TAP_MAX = 511
UNIT_GAIN = 32

# interpolator output S5.2, equalizer rounding to output LSB
IP_SHIFT = 6
IP_MIN = -128
IP_MAX = 127
EQ_SHIFT = 7

TARGETS = {
    "pr4": (1, 0, -1, 0),
    "epr4": (1, 1, -1, -1),
    # no zero level, for the loop terms of a target with odd levels
    "odd": (1, 1, -1, 0),
}


# =============================================================================
# Channel
# =============================================================================
def lorentz(u, density):
    """Isolated pulse at time u (in bits) for PW50/T = density."""
    return 1.0 / (1.0 + (2.0 * u / density) ** 2)


def symbol_response(density, phase, amplitude, span):
    """Response p[k] of the sample k bits after bit j to a_j.

    A transition into bit j contributes (a_j - a_{j-1})/2 at the start of the
    bit, so a_j enters as half a pulse at t_j minus half a pulse at t_j + T.
    """
    lags = np.arange(-span, span + 1)
    response = 0.5 * amplitude * (lorentz(lags + phase, density) - lorentz(lags + phase - 1.0, density))
    return dict(zip(lags.tolist(), response.tolist()))


# =============================================================================
# Least-squares design
# =============================================================================
def design(target, unit, density, phase, amplitude, noise_var, delay):
    response = symbol_response(density, phase, amplitude, 64)
    lags = sorted(response)

    autocorr = np.zeros((TAPS, TAPS))
    cross = np.zeros(TAPS)
    for m in range(TAPS):
        for n in range(TAPS):
            autocorr[m, n] = sum(response[k] * response.get(k + n - m, 0.0) for k in lags)
            if m == n:
                autocorr[m, n] += noise_var
        cross[m] = unit * sum(coef * response.get(delay + lag - m, 0.0) for lag, coef in enumerate(target))

    taps = np.linalg.solve(autocorr, cross)
    mse = unit * unit * sum(c * c for c in target) - cross @ taps
    return taps, mse


def quantize(taps):
    codes = np.floor(taps * UNIT_GAIN + 0.5).astype(int)
    if codes.min() < TAP_MIN or codes.max() > TAP_MAX:
        sys.exit("eq_taps: a tap is outside S3.6, lower the amplitude or the unit")
    return codes


# =============================================================================
# Bit-exact check through the interpolator and equalizer
# =============================================================================
def coefficient_table():
    return np.array(build_table(), dtype=int)


def simulate(args, target, codes, delay, samples_per_bit, bits, rng):
    """Return (rms error, peak error) of z against U*q in output LSB."""
    data = rng.integers(0, 2, bits)
    levels = 2 * data - 1
    pw50 = args.density * samples_per_bit
    sigma = args.amplitude / 10.0 ** (args.snr / 20.0) * math.sqrt(samples_per_bit)

    start = 16.0
    length = int(start + (bits + 8) * samples_per_bit) + 16
    time = np.arange(length)
    signal = np.zeros(length)
    for j in range(1, bits):
        step = (levels[j] - levels[j - 1]) / 2
        if step:
            centre = start + j * samples_per_bit
            signal += args.amplitude * step / (1.0 + (2.0 * (time - centre) / pw50) ** 2)
    signal += rng.normal(0.0, sigma, length)
    adc = np.clip(np.floor(signal + 0.5), -32, 31).astype(int)

    table = coefficient_table()
    positions = start + (np.arange(bits) + args.phase) * samples_per_bit + 1.0 / 64.0
    interp = np.zeros(bits, dtype=int)
    for j, position in enumerate(positions):
        index = int(math.floor(position))
        phi = int(math.floor(32.0 * (position - index)))
        acc = int(np.dot(table[phi], adc[index - 3:index + 5]))
        interp[j] = max(IP_MIN, min(IP_MAX, (acc + (1 << (IP_SHIFT - 1))) >> IP_SHIFT))

    z = np.zeros(bits, dtype=int)
    for j in range(TAPS, bits):
        acc = int(np.dot(codes, interp[j - np.arange(TAPS)]))
        z[j] = max(-64, min(63, (acc + (1 << (EQ_SHIFT - 1))) >> EQ_SHIFT))

    q = np.zeros(bits, dtype=int)
    for j in range(4, bits):
        q[j] = sum(target[k] * levels[j - k] for k in range(4))

    first = TAPS + 8
    error = z[first:bits] - args.unit * q[first - delay:bits - delay]
    return float(np.sqrt(np.mean(error.astype(float) ** 2))), int(np.abs(error).max())


# =============================================================================
# Main
# =============================================================================
def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--target", choices=sorted(TARGETS), required=True)
    parser.add_argument("--unit", type=int, required=True)
    parser.add_argument("--density", type=float, default=2.0, help="PW50/T")
    parser.add_argument("--amplitude", type=float, default=24.0, help="isolated peak, ADC LSB")
    parser.add_argument("--snr", type=float, default=30.0, help="S0-p/Nrms, dB")
    parser.add_argument("--phase", type=float, default=0.5, help="sampling instant in the bit cell")
    parser.add_argument("--design-spb", type=float, default=2.0, help="samples per bit for the noise")
    parser.add_argument("--delay", type=int, default=-1, help="target delay, -1 picks the best")
    parser.add_argument("--check-bits", type=int, default=20000)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--output", required=True)
    args = parser.parse_args()

    target = TARGETS[args.target]
    if args.unit * sum(abs(c) for c in target) > 63:
        sys.exit("eq_taps: U*q exceeds the 7-bit output")

    noise_var = (args.amplitude / 10.0 ** (args.snr / 20.0)) ** 2 * args.design_spb + 1.0 / 12.0
    delays = range(TAPS) if args.delay < 0 else [args.delay]
    results = [design(target, args.unit, args.density, args.phase, args.amplitude, noise_var, d) + (d,)
               for d in delays]
    taps, mse, delay = min(results, key=lambda r: r[1])
    codes = quantize(taps)

    rng = np.random.default_rng(args.seed)
    checks = []
    for spb in (2.0, 32.0 / 24.0, 32.0 / 31.0):
        rms, peak = simulate(args, target, codes, delay, spb, args.check_bits, rng)
        checks.append((spb, rms, peak))
        print(f"{args.target}: {spb:.4f} samples/bit, rms error {rms:.2f}, peak {peak} (U = {args.unit})")

    command = " ".join(sys.argv[1:])
    with open(args.output, "w") as handle:
        handle.write(f"# Generated by dv/scripts/eq_taps.py {command}\n")
        handle.write(f"target {' '.join(str(c) for c in target)}\n")
        handle.write(f"unit {args.unit}\n")
        handle.write(f"density {args.density}\n")
        handle.write(f"amplitude {args.amplitude}\n")
        handle.write(f"snr {args.snr}\n")
        handle.write(f"phase {args.phase}\n")
        handle.write(f"delay {delay}\n")
        for index, code in enumerate(codes):
            handle.write(f"tap {index} {code}\n")
        handle.write(f"mse {mse:.3f}\n")
        for spb, rms, peak in checks:
            handle.write(f"check {spb:.4f} {rms:.3f} {peak}\n")
    return 0


if __name__ == "__main__":
    sys.exit(main())
