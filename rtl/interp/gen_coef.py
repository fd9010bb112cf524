#!/usr/bin/env python3
# =============================================================================
# gen_coef.py : interpolator coefficient table generator
# =============================================================================
"""Writes the interpolator coefficient package and, with --spec, the table of
section Interpolator of the interface specification.

Each phase is the least-squares fit, under the unit-sum constraint, that
minimizes the mean-square error at the output of an MMSE equalizer toward
EPR4, for the di-pulse channel at PW50/T 2.0 and 20 dB at the top rate.
"""

import argparse
import itertools
import os

import numpy as np

# -----------------------------------------------------------------------------
# Table shape
# -----------------------------------------------------------------------------
PHASES = 32
FIRST_TAP = -3
TAPS = 8
SCALE = 256
COEF_WIDTH = 10

# -----------------------------------------------------------------------------
# Design channel
# -----------------------------------------------------------------------------
SAMPLES_PER_BIT = 32.0 / 31.0
DENSITY = 2.0
AMPLITUDE = 24.0
SNR_DB = 20.0
TARGET = (1, 1, -1, -1)
GRID = 2001

PACKAGE = "nrc_interp_coef_pkg"
HERE = os.path.dirname(os.path.abspath(__file__))
OUTPUT = os.path.join(HERE, PACKAGE + ".sv")
SPEC_BEGIN = ".. coefficient table begin"
SPEC_END = ".. coefficient table end"

TAP_OFFSETS = np.arange(FIRST_TAP, FIRST_TAP + TAPS)
FREQUENCY = np.linspace(0.0, 0.5, GRID)


# =============================================================================
# Weights
# =============================================================================
def signal_spectrum(nu):
    """Power spectrum of the di-pulse response to random NRZ bits, per bit."""
    pulse = AMPLITUDE * np.pi * DENSITY / 2.0
    return pulse**2 * np.exp(-2.0 * np.pi * DENSITY * np.abs(nu)) * np.sin(np.pi * nu) ** 2


def weights():
    """Signal and noise weights over the sample-rate band, each the power seen
    through the MMSE equalizer that follows."""
    nu = FREQUENCY * SAMPLES_PER_BIT
    noise = AMPLITUDE**2 * 10.0 ** (-SNR_DB / 10.0) + 1.0 / (12.0 * SAMPLES_PER_BIT)

    # bit-rate equalizer response, periodic in the bit rate
    folded_nu = nu - np.round(nu)
    folded = sum(signal_spectrum(folded_nu + k) for k in (-1, 0, 1))
    target = np.abs(sum(c * np.exp(-2j * np.pi * folded_nu * lag) for lag, c in enumerate(TARGET))) ** 2
    equalizer = target * folded / (folded + noise) ** 2
    return equalizer * signal_spectrum(nu), equalizer * noise


# =============================================================================
# Least-squares fit
# =============================================================================
def normal_equations(signal_weight, noise_weight, mu):
    lag = TAP_OFFSETS[:, None] - TAP_OFFSETS[None, :]
    total = signal_weight + noise_weight
    gram = np.trapezoid(total[:, None, None] * np.cos(2 * np.pi * FREQUENCY[:, None, None] * lag), FREQUENCY, axis=0)
    cross = np.trapezoid(
        signal_weight[:, None] * np.cos(2 * np.pi * FREQUENCY[:, None] * (TAP_OFFSETS[None, :] - mu)), FREQUENCY, axis=0
    )
    return gram, cross


def fit(gram, cross):
    system = np.zeros((TAPS + 1, TAPS + 1))
    system[:TAPS, :TAPS] = gram
    system[:TAPS, TAPS] = 1.0
    system[TAPS, :TAPS] = 1.0
    return np.linalg.solve(system, np.append(cross, 1.0))[:TAPS]


def quantize(ideal, gram, symmetric):
    """Integer row summing to SCALE with the least weighted error, from the
    floor or ceiling of every scaled tap."""
    low = np.floor(SCALE * ideal).astype(int)
    best = None
    choices = itertools.product((0, 1), repeat=TAPS // 2 if symmetric else TAPS)
    for choice in choices:
        step = np.array(choice + tuple(reversed(choice)) if symmetric else choice)
        row = low + step
        if row.sum() != SCALE:
            continue
        error = row / SCALE - ideal
        cost = error @ gram @ error
        if best is None or cost < best[0]:
            best = (cost, row)
    return best[1]


def build_table():
    signal_weight, noise_weight = weights()
    half = {}
    for phase in range(PHASES // 2 + 1):
        gram, cross = normal_equations(signal_weight, noise_weight, phase / PHASES)
        half[phase] = quantize(fit(gram, cross), gram, phase == PHASES // 2)

    # phase 32 - p is phase p with its taps reversed
    table = [half[p] if p <= PHASES // 2 else half[PHASES - p][::-1] for p in range(PHASES)]

    limit = 1 << (COEF_WIDTH - 1)
    for row in table:
        if row.sum() != SCALE or row.min() < -limit or row.max() >= limit:
            raise ValueError(f"coefficient row out of range: {row}")
    return [[int(value) for value in row] for row in table]


# =============================================================================
# Output
# =============================================================================
def render_package(table):
    rule = "// " + "=" * 77
    lines = [
        rule,
        f"// {PACKAGE}.sv : interpolator taps generated by rtl/interp/gen_coef.py",
        rule,
        "",
        f"package {PACKAGE};",
        "",
        f"  // taps t = {FIRST_TAP} to {FIRST_TAP + TAPS - 1}, one row per phase",
        "  // verilog_format: off",
        f"  localparam logic signed [nrc_pkg::CoefWidth-1:0] Coef[{PHASES}][{TAPS}] = '{{",
    ]
    for phase, row in enumerate(table):
        cells = ", ".join(f"{value:4d}" for value in row)
        separator = "," if phase < PHASES - 1 else " "
        lines.append(f"      '{{{cells}}}{separator}  // {phase:2d}")
    lines += ["  };", "  // verilog_format: on", "", "endpackage", ""]
    return "\n".join(lines)


def render_spec(table):
    rule = "  ".join(["=" * 5] * (TAPS + 1))
    header = "  ".join(["phi".rjust(5)] + [f"t={t}".rjust(5) for t in TAP_OFFSETS])
    lines = [SPEC_BEGIN, "", rule, header, rule]
    for phase, row in enumerate(table):
        lines.append("  ".join(f"{value:5d}" for value in [phase] + row))
    lines += [rule, "", SPEC_END]
    return "\n".join(lines)


def update_spec(path, table):
    with open(path) as handle:
        text = handle.read()
    first = text.index(SPEC_BEGIN)
    last = text.index(SPEC_END) + len(SPEC_END)
    with open(path, "w", newline="\n") as handle:
        handle.write(text[:first] + render_spec(table) + text[last:])


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--spec", help="interface specification whose coefficient table is rewritten")
    args = parser.parse_args()

    table = build_table()
    with open(OUTPUT, "w", newline="\n") as handle:
        handle.write(render_package(table))
    if args.spec:
        update_spec(args.spec, table)


if __name__ == "__main__":
    main()
