#!/usr/bin/env python3
# =============================================================================
# loop_gains.py : timing-loop gains per zone
# =============================================================================
"""Acquisition and tracking gains of the timing loop for every zone."""

import argparse
import math
import multiprocessing
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import eq_taps  # noqa: E402

# Interpolator and equalizer rounding as eq_taps.py gives it
IP_SHIFT = eq_taps.IP_SHIFT
IP_MIN = eq_taps.IP_MIN
IP_MAX = eq_taps.IP_MAX
EQ_SHIFT = eq_taps.EQ_SHIFT

ZONES = 16
STEP_FRAC = 22
FREQ_FRAC = 30
LOOP_DELAY = 9
MANTISSA_MAX = 255
EXPONENT_MAX = 15
EXPONENT_MIN = -16
EXPONENT_BITS = 5

# Worst frequency error (%) that the load, or its refinement where one was
# made, left in 256 attempts at 20 dB, from acq_stats +acq_zone=z
# +acq_count=1 +low_count=256 +acq_detail, linear in the zone between the
# measured zones
LOAD_ERROR_20DB = {0: 0.160, 7: 0.143, 11: 0.137, 15: 0.160}

# WIN_COUNT, DELAY and REFINE reset values, written with the gains for
# +loop_gains
WIN_COUNT_RESET = (10, 8, 8, 8, 8, 7, 7, 7, 7, 7, 6, 6, 6, 6, 6, 6)
DELAY_RESET = (5, 2, 4, 5, 6, 7, 7, 8, 9, 9, 10, 10, 11, 11, 12, 12)
REFINE_RESET = (4, 4, 4, 4, 3, 3, 3, 2, 2, 2, 2, 2, 2, 1, 1, 1)

# Acquisition set over the tracking proportional gain and the designed
# acquisition integral gain, in zones below ACQ_SCALE_SPLIT and from it on
ACQ_SCALE_SPLIT = 5
ACQ_SCALE_LOW = (1.5, 2.0)
ACQ_SCALE_HIGH = (1.25, 1.5)


# =============================================================================
# Case file and zones
# =============================================================================
def read_case(path):
    case = {"taps": [0] * eq_taps.TAPS}
    with open(path) as handle:
        for line in handle:
            fields = line.split()
            if not fields or fields[0].startswith("#"):
                continue
            if fields[0] == "target":
                case["target"] = tuple(int(v) for v in fields[1:5])
            elif fields[0] == "tap":
                case["taps"][int(fields[1])] = int(fields[2])
            elif fields[0] in ("unit", "delay"):
                case[fields[0]] = int(fields[1])
            elif fields[0] in ("density", "amplitude", "snr", "phase"):
                case[fields[0]] = float(fields[1])
    return case


def zone_step(zone):
    return math.floor(2.0**27 / (16 + zone) + 0.5)


def samples_per_bit(zone):
    return zone_step(zone) / 2.0**STEP_FRAC


# =============================================================================
# Phase detector through the bit-exact interpolator and equalizer
# =============================================================================
def slicer_levels(target):
    levels = set()
    for pattern in range(16):
        bits = [2 * ((pattern >> k) & 1) - 1 for k in range(4)]
        levels.add(sum(c * b for c, b in zip(target, bits)))
    return np.array(sorted(levels))


def slice_samples(z, levels, unit):
    decision = np.full(z.shape, levels[0])
    for i in range(1, len(levels)):
        decision = np.where(2 * z >= unit * (levels[i - 1] + levels[i]), levels[i], decision)
    return decision


def read_back(case, spb, late, snr, bits, rng):
    """Equalized samples, target outputs and word index of every bit.

    The bits are sampled late by `late` bits against the design phase.
    """
    amplitude = case["amplitude"]
    pw50 = case["density"] * spb
    data = rng.integers(0, 2, bits)
    levels = 2 * data - 1
    start = 16.0
    length = int(start + (bits + 8) * spb) + 16
    signal = np.zeros(length)
    reach = int(12 * pw50) + 1
    edges = np.nonzero(np.diff(levels))[0] + 1
    centres = start + edges * spb
    steps = (levels[edges] - levels[edges - 1]) / 2
    time = centres.astype(np.int64)[:, None] + np.arange(-reach, reach)[None, :]
    pulses = amplitude * steps[:, None] / (1.0 + (2.0 * (time - centres[:, None]) / pw50) ** 2)
    inside = (time >= 0) & (time < length)
    np.add.at(signal, time[inside], pulses[inside])
    if snr is not None:
        signal += rng.normal(0.0, amplitude / 10.0 ** (snr / 20.0) * math.sqrt(spb), length)
    adc = np.clip(np.floor(signal + 0.5), -32, 31).astype(np.int64)

    table = eq_taps.coefficient_table()
    positions = start + (np.arange(bits) + case["phase"] + late) * spb + 1.0 / 64.0
    index = np.floor(positions).astype(np.int64)
    phase = np.floor(32.0 * (positions - index)).astype(np.int64)
    window = adc[index[:, None] + np.arange(-3, 5)[None, :]]
    acc = np.sum(table[phase] * window, axis=1)
    interp = np.clip((acc + (1 << (IP_SHIFT - 1))) >> IP_SHIFT, IP_MIN, IP_MAX)

    acc = np.convolve(interp, np.array(case["taps"], dtype=np.int64))[:bits]
    z = np.clip((acc + (1 << (EQ_SHIFT - 1))) >> EQ_SHIFT, -64, 63)

    target = case["target"]
    q = np.zeros(bits, dtype=np.int64)
    for k, coef in enumerate(target):
        q[k:] += coef * levels[:bits - k]
    delay = case["delay"]
    q = np.concatenate([np.zeros(delay, dtype=np.int64), q[:bits - delay]])
    words = np.floor(positions / 8.0).astype(np.int64)
    first = eq_taps.TAPS + 16
    return z[first:], q[first:], words[first:]


def detector_terms(z, decisions):
    return z[1:] * decisions[:-1] - z[:-1] * decisions[1:]


def detector(case, spb, snr, bits, rng, delta=0.04):
    """Gain (per bit, per bit of phase) and word-sum noise of the detector."""
    levels = slicer_levels(case["target"])
    means = []
    for late in (-delta, delta):
        z, _, _ = read_back(case, spb, late, snr, bits, rng)
        means.append(np.mean(detector_terms(z, slice_samples(z, levels, case["unit"]))))
    gain = (means[1] - means[0]) / (2.0 * delta)

    z, _, words = read_back(case, spb, 0.0, snr, bits, rng)
    terms = detector_terms(z, slice_samples(z, levels, case["unit"]))
    sums = np.bincount(words[1:] - words[1], weights=terms)[1:-1]
    return gain, float(np.var(sums))


def s_curve(case, spb, snr, bits, rng, span=0.5, points=21):
    """Mean detector term per bit against the phase error, noise included."""
    lates = np.linspace(-span, span, points)
    levels = slicer_levels(case["target"])
    means = []
    for late in lates:
        z, _, _ = read_back(case, spb, late, snr, bits, rng)
        means.append(np.mean(detector_terms(z, slice_samples(z, levels, case["unit"]))))
    return lates, np.array(means)


# =============================================================================
# Loop model
# =============================================================================
def gain_value(mantissa, exponent, frac):
    return mantissa * 2.0**(-exponent - frac)


def quantize_gain(value, frac):
    """Mantissa and exponent nearest to value, with the mantissa kept in
    [128, 255] wherever the exponent range allows."""
    scaled = value * 2.0**frac
    if scaled <= 0.0:
        return 0, 0
    exponent = 0
    while exponent > EXPONENT_MIN and scaled * 2.0**exponent > MANTISSA_MAX + 0.5:
        exponent -= 1
    while exponent < EXPONENT_MAX and scaled * 2.0**(exponent + 1) <= MANTISSA_MAX + 0.5:
        exponent += 1
    mantissa = int(math.floor(scaled * 2.0**exponent + 0.5))
    return min(mantissa, MANTISSA_MAX), exponent


def field_word(prop, integ):
    """ZONE_ACQz or ZONE_TRKz word, exponents in two's complement"""
    mask = (1 << EXPONENT_BITS) - 1
    return prop[0] | ((prop[1] & mask) << 8) | (integ[0] << 16) | ((integ[1] & mask) << 24)


class Detector:
    """Gain, word-sum noise and S-curve of one target in one zone at one SNR"""

    def __init__(self, name, case, zone, snr, args, rng, curve=True):
        spb = samples_per_bit(zone)
        self.name = name
        self.snr = snr
        self.kd, self.noise = detector(case, spb, snr, args.bits, rng)
        self.curve = s_curve(case, spb, snr, args.curve_bits, rng) if curve else None


class Loop:
    """Second-order loop of one zone, per word, with phase in bits.

    M_w = n*Kd*(mean phase of the word's bits). The step of word v adds
    F_{v-8} and prop_{v-9}, and the mean phase of a word includes half a
    word of its own step.
    """

    def __init__(self, zone, kd, kp, ki, curve=None):
        self.spb = samples_per_bit(zone)
        self.n = 8.0 / self.spb
        self.kd = kd
        self.kp = kp
        self.ki = ki
        self.curve = curve

    def detect(self, phase):
        """Mean detector term per bit, linear or from the measured S-curve,
        which is taken as periodic in the bit."""
        if self.curve is None:
            return self.kd * phase
        wrapped = phase - np.floor(phase + 0.5)
        return np.interp(wrapped, self.curve[0], self.curve[1])

    def open_loop(self, omega):
        zi = np.exp(-1j * omega)
        control = zi**LOOP_DELAY * (self.kp + self.ki / (1.0 - zi))
        plant = (self.n * zi / (1.0 - zi) + (self.n - 1.0) / 2.0) / self.spb
        return self.n * abs(self.kd) * control * plant

    def figures(self):
        omega = np.linspace(1e-5, math.pi, 20000)
        loop = self.open_loop(omega)
        closed = loop / (1.0 + loop)
        magnitude = np.abs(loop)
        cross = np.nonzero(magnitude < 1.0)[0]
        if len(cross) == 0:
            margin = float("nan")
        else:
            angle = np.unwrap(np.angle(loop))
            margin = 180.0 + math.degrees(angle[cross[0]])
        power = np.abs(closed) ** 2
        noise_word = np.trapezoid(power, omega) / (2.0 * math.pi)
        bandwidth = noise_word / self.n
        k1 = self.n * abs(self.kd) * self.kp * self.n / self.spb
        k2 = self.n * abs(self.kd) * self.ki * self.n / self.spb
        damping = k1 / (2.0 * math.sqrt(k2)) if k2 > 0 else float("inf")
        stable = bool(np.all(np.abs(self.poles()) < 1.0))
        return {"margin": margin, "bandwidth": bandwidth, "damping": damping,
                "noise_gain": 2.0 * noise_word, "stable": stable}

    def poles(self):
        # 1 + L(z) = 0 multiplied by (z - 1)^2 z^D
        g = self.n * abs(self.kd) / self.spb
        a = self.n
        b = (self.n - 1.0) / 2.0
        control = np.array([self.kp + self.ki, -self.kp])
        plant = np.array([b, a - b])
        loop = g * np.polymul(control, plant)
        base = np.polymul(np.array([1.0, -2.0, 1.0]), np.concatenate([[1.0], np.zeros(LOOP_DELAY)]))
        poly = base.copy()
        poly[-len(loop):] += loop
        return np.roots(poly)

    def acquire(self, frequency_error, phase_error, words, track=None, switch=None):
        """Phase per word (rows) after loads that left the given errors
        (columns). With a tracking loop, words from `switch` on are scaled
        by its gains."""
        frequency_error = np.atleast_1d(np.asarray(frequency_error, dtype=float))
        phase = np.broadcast_to(np.asarray(phase_error, dtype=float),
                                frequency_error.shape).copy()
        trace = np.zeros((words, frequency_error.size))
        detected = np.zeros((words, frequency_error.size))
        integral = np.zeros(frequency_error.size)
        for w in range(words):
            prop = 0.0
            if w >= LOOP_DELAY:
                used = self if track is None or w - LOOP_DELAY < switch else track
                integral += used.ki * self.n * detected[w - LOOP_DELAY]
                prop = used.kp * self.n * detected[w - LOOP_DELAY]
            # the detector gain is negative, so these terms oppose the error
            step_error = frequency_error * self.spb + integral + prop
            trace[w] = phase
            detected[w] = self.detect(phase + (self.n - 1.0) / 2.0 * step_error / self.spb)
            phase = phase + self.n * step_error / self.spb
        return trace


# =============================================================================
# Design
# =============================================================================
def codes_for(zone, kd, k1, damping):
    """Codes nearest to the K1 and the K2 of the damping at detector gain
    kd, where K1 and K2 are the phase corrections per word per bit of phase
    error of the proportional and integral paths"""
    spb = samples_per_bit(zone)
    n = 8.0 / spb
    scale = n * abs(kd) * n / spb
    kp_code = quantize_gain(k1 / scale, STEP_FRAC)
    k1_real = gain_value(*kp_code, STEP_FRAC) * scale
    ki_code = quantize_gain((k1_real / (2.0 * damping)) ** 2 / scale, FREQ_FRAC)
    return kp_code, ki_code


def loops_for(zone, codes, detectors):
    kp = gain_value(*codes[0], STEP_FRAC)
    ki = gain_value(*codes[1], FREQ_FRAC)
    return [Loop(zone, d.kd, kp, ki, d.curve) for d in detectors]


def pull_in(loops, lever, tracks=None, switch=None, limit=0.008, points=160, words=1200):
    """Largest frequency error left by a load, with the phase error that its
    extrapolation over `lever` bits adds, from which every loop returns
    without passing half a bit. Both signs are tried."""
    errors = np.linspace(limit / points, limit, points)
    both = np.concatenate([errors, -errors])
    reach = limit
    for i, loop in enumerate(loops):
        track = None if tracks is None else tracks[i]
        trace = loop.acquire(both, both * lever, words, track, switch)
        good = (np.max(np.abs(trace), axis=0) < 0.5) & (np.abs(trace[-1]) < 0.02)
        good = good[:points] & good[points:]
        bad = np.nonzero(~good)[0]
        if len(bad):
            reach = min(reach, errors[bad[0] - 1] if bad[0] > 0 else 0.0)
    return reach


def worst_margin(zone, codes, detectors):
    margins = []
    for loop in loops_for(zone, codes, detectors):
        figures = loop.figures()
        margins.append(figures["margin"] if figures["stable"] else -180.0)
    return min(margins)


def design_acquisition(zone, low, span, required, args):
    """Narrowest loop at the design damping, with its margin kept over the
    span of detector gains, that pulls in the required error with every
    target at the low SNR, or else the one with the widest pull-in"""
    weakest = min(low, key=lambda d: abs(d.kd))
    best = None
    for k1 in np.geomspace(5e-3, 0.6, 40):
        codes = codes_for(zone, weakest.kd, k1, args.acq_damping)
        margin = worst_margin(zone, codes, span)
        if margin < args.acq_margin:
            continue
        reach = pull_in(loops_for(zone, codes, low), args.lever)
        key = (reach >= required, -k1 if reach >= required else reach)
        if best is None or key > best[0]:
            best = (key, codes, k1, reach, margin)
    return best[1:]


def design_tracking(zone, low, mid, span, k1, args):
    """Widest loop below the acquisition set, at the tracking damping, whose
    margin reaches the tracking margin at every detector gain and whose
    linear jitter at the middle SNR stays within its budget"""
    weakest = min(low, key=lambda d: abs(d.kd))
    for ratio in (1.0, 1.25, 1.5, 2.0, 2.5, 3.0, 4.0, 5.0, 6.0, 8.0):
        codes = codes_for(zone, weakest.kd, k1 / ratio, args.trk_damping)
        margin = worst_margin(zone, codes, span)
        if margin >= args.trk_margin and jitter(zone, codes, mid) <= args.mid_jitter:
            return codes, margin
    return codes, margin


def acquisition_codes(zone, trk_codes, designed):
    """Acquisition codes from the tracking proportional gain and the designed
    acquisition integral gain, each scaled by the factor of its zone"""
    scale_p, scale_i = ACQ_SCALE_LOW if zone < ACQ_SCALE_SPLIT else ACQ_SCALE_HIGH
    kp = quantize_gain(scale_p * gain_value(*trk_codes[0], STEP_FRAC) * 2.0**STEP_FRAC, 0)
    ki = quantize_gain(scale_i * gain_value(*designed[1], FREQ_FRAC) * 2.0**FREQ_FRAC, 0)
    return kp, ki


def jitter(zone, codes, detectors):
    """Linear rms jitter in bits from the word-sum noise, worst target"""
    worst = 0.0
    for loop, d in zip(loops_for(zone, codes, detectors), detectors):
        phase_noise = d.noise / (loop.n * d.kd) ** 2
        worst = max(worst, math.sqrt(phase_noise * loop.figures()["noise_gain"]))
    return worst


# =============================================================================
# Load errors
# =============================================================================
def read_loads(paths, snr):
    """Worst |frequency error| (%) per zone that the loop is left with in
    acq_stats logs run with +acq_detail, and the worst |phase error| (bit)
    beside it. A refined load leaves the loop its ACQ_REFINE errors, which
    follow its ACQ line, and any other load its ACQ errors."""
    worst = {}
    phases = {}

    def keep(zone, frequency, phase):
        worst[zone] = max(worst.get(zone, 0.0), abs(frequency))
        phases[zone] = max(phases.get(zone, 0.0), abs(phase))

    for path in paths:
        pending = None
        with open(path) as handle:
            for line in handle:
                fields = line.split()
                if len(fields) >= 20 and fields[0] == "ACQ_REFINE" and pending:
                    if int(fields[2]) == pending[0] and abs(float(fields[4]) - snr) <= 0.05:
                        keep(pending[0], float(fields[16]), float(fields[11]))
                        pending = None
                    continue
                if len(fields) < 16 or fields[0] != "ACQ" or fields[1] != "zone":
                    continue
                if pending:
                    keep(*pending)
                    pending = None
                if abs(float(fields[4]) - snr) > 0.05:
                    continue
                pending = (int(fields[2]), float(fields[13]), float(fields[11]))
        if pending:
            keep(*pending)
    return worst, phases


def required_error(zone, measured):
    """Measured worst load error of the zone, linear between measured zones"""
    zones = sorted(measured)
    return float(np.interp(zone, zones, [measured[z] for z in zones])) / 100.0


# =============================================================================
# Check of given sets
# =============================================================================
def read_gains(path):
    """Acquisition and tracking codes per zone from a +loop_gains file, with
    exponents written as -16 to -1 or as their five-bit codes"""
    def exponent(text):
        value = int(text)
        return value - (1 << EXPONENT_BITS) if value > EXPONENT_MAX else value

    sets = {}
    with open(path) as handle:
        for line in handle:
            fields = line.split()
            if not fields or fields[0].startswith("#"):
                continue
            acq = ((int(fields[1]), exponent(fields[2])), (int(fields[3]), exponent(fields[4])))
            trk = ((int(fields[5]), exponent(fields[6])), (int(fields[7]), exponent(fields[8])))
            sets[int(fields[0])] = (acq, trk)
    return sets


def read_kd_table(path):
    """Detector gains per zone from the design notes' table (EPR4 and PR4
    at 20, 26 and 30 dB)"""
    table = {}
    row = None
    inside = False
    with open(path) as handle:
        for line in handle:
            text = line.strip()
            if text == "- EPR4 20 dB":
                inside = True
            elif inside and text.startswith("* - "):
                row = int(text[4:])
                table[row] = []
            elif inside and row is not None and text.startswith("- "):
                table[row].append(float(text[2:]))
            elif inside and text and not text.startswith(("*", "-")) and table:
                break
    return table


class TableDetector:
    def __init__(self, kd):
        self.kd = kd
        self.curve = None


def zone_detectors(zone, args, cases):
    """Detectors of one zone at the low and mid SNR, and the span of margins"""
    rng = np.random.default_rng([args.seed, zone])
    low = [Detector(name, case, zone, args.snr_low, args, rng) for name, case in cases]
    mid = [Detector(name, case, zone, args.snr_mid, args, rng) for name, case in cases]
    high = [Detector(name, case, zone, args.snr_high, args, rng, curve=False)
            for name, case in cases]
    return low, mid, low + high


def check_zone(zone, args, cases, sets, table):
    """Smallest phase margins and pull-in of one zone's given sets"""
    acq_codes, trk_codes = sets[zone]
    if table:
        span = [TableDetector(table[zone][i]) for i in (0, 1, 4, 5)]
        return {"zone": zone, "acq_margin": worst_margin(zone, acq_codes, span),
                "trk_margin": worst_margin(zone, trk_codes, span)}
    low, mid, span = zone_detectors(zone, args, cases)
    switch = int(args.acq_bits / (8.0 / samples_per_bit(zone)))
    return {
        "zone": zone,
        "acq_margin": worst_margin(zone, acq_codes, span),
        "trk_margin": worst_margin(zone, trk_codes, span),
        "reach_low": pull_in(loops_for(zone, acq_codes, low), args.lever,
                             loops_for(zone, trk_codes, low), switch),
        "reach_mid": pull_in(loops_for(zone, acq_codes, mid), args.lever,
                             loops_for(zone, trk_codes, mid), switch),
    }


def check(args, cases):
    sets = read_gains(args.check)
    table = read_kd_table(args.kd_table) if args.kd_table else None
    zones = [zone for zone in args.zones if zone in sets]
    with multiprocessing.Pool(args.jobs) as pool:
        rows = pool.starmap(check_zone, [(zone, args, cases, sets, table) for zone in zones])
    failed = 0
    for row in rows:
        line = (f"{row['zone']:4d}  acq PM {row['acq_margin']:5.1f}"
                f"  trk PM {row['trk_margin']:5.1f}")
        if "reach_low" in row:
            line += f"  pull {100 * row['reach_low']:.3f} {100 * row['reach_mid']:.3f}"
        if row["acq_margin"] < args.acq_margin or row["trk_margin"] < args.trk_margin:
            line += "  below the margin"
            failed += 1
        print(line)
    print(f"check: {failed} of {len(rows)} zones below {args.acq_margin:.0f} degrees"
          f" (acquisition) or {args.trk_margin:.0f} degrees (tracking)")
    return 1 if failed else 0


# =============================================================================
# Report
# =============================================================================
def rst_detectors(rows):
    lines = [".. list-table::", "   :header-rows: 1", "   :widths: 10 15 15 15 15 15 15", "",
             "   * - Zone"]
    for snr in ("20", "26", "30"):
        lines += [f"     - EPR4 {snr} dB", f"     - PR4 {snr} dB"]
    for row in rows:
        lines.append(f"   * - {row['zone']}")
        lines += [f"     - {abs(kd):.1f}" for kd in row["kd"]]
    return "\n".join(lines)


def rst_table(rows):
    lines = [".. list-table::", "   :header-rows: 1", "   :widths: 6 12 12 9 8 8 9 8 8 8 8", "",
             "   * - Zone", "     - ZONE_ACQ", "     - ZONE_TRK", "     - Acq. bandwidth",
             "     - Acq. damping", "     - Acq. margin (deg)", "     - Trk. bandwidth",
             "     - Trk. damping", "     - Trk. margin (deg)", "     - Pull-in 20 dB (%)",
             "     - Pull-in 26 dB (%)"]
    for row in rows:
        lines += [f"   * - {row['zone']}",
                  f"     - ``0x{row['acq_word']:08X}``",
                  f"     - ``0x{row['trk_word']:08X}``",
                  f"     - {row['acq_fig']['bandwidth']:.5f}",
                  f"     - {row['acq_fig']['damping']:.2f}",
                  f"     - {row['acq_margin']:.1f}",
                  f"     - {row['trk_fig']['bandwidth']:.5f}",
                  f"     - {row['trk_fig']['damping']:.2f}",
                  f"     - {row['trk_margin']:.1f}",
                  f"     - {100 * row['reach_low']:.3f}",
                  f"     - {100 * row['reach_mid']:.3f}"]
    return "\n".join(lines)


def design_zone(zone, args, cases, measured):
    """Both gain sets of one zone and their figures"""
    low, mid, span = zone_detectors(zone, args, cases)
    required = required_error(zone, measured)
    acq_codes, k1, reach, acq_margin = design_acquisition(zone, low, span, required, args)
    trk_codes, trk_margin = design_tracking(zone, low, mid, span, k1, args)

    # The designed acquisition proportional gain passes the detector noise of
    # every word into the step and lets the phase wander in Acquire at 26 dB,
    # so the acquisition set is scaled from the tracking one instead.
    acq_codes = acquisition_codes(zone, trk_codes, acq_codes)
    acq_margin = worst_margin(zone, acq_codes, span)
    switch = int(args.acq_bits / (8.0 / samples_per_bit(zone)))
    weakest = min(low, key=lambda d: abs(d.kd))
    return {
        "zone": zone, "spb": samples_per_bit(zone),
        "kd": [d.kd for d in low + mid + high],
        "acq": acq_codes, "trk": trk_codes,
        "acq_word": field_word(*acq_codes), "trk_word": field_word(*trk_codes),
        "acq_fig": loops_for(zone, acq_codes, [weakest])[0].figures(),
        "trk_fig": loops_for(zone, trk_codes, [weakest])[0].figures(),
        "acq_margin": acq_margin, "trk_margin": trk_margin,
        "required": required,
        "reach_low": pull_in(loops_for(zone, acq_codes, low), args.lever,
                             loops_for(zone, trk_codes, low), switch),
        "reach_mid": pull_in(loops_for(zone, acq_codes, mid), args.lever,
                             loops_for(zone, trk_codes, mid), switch),
        "trk_jitter": jitter(zone, trk_codes, low),
    }


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--case", default="dv/tests/cases/eq_epr4_d20.txt",
                        help="taps of the design target")
    parser.add_argument("--other-case", default="dv/tests/cases/eq_pr4_d20.txt",
                        help="taps of the other target, whose detector gain the margins cover")
    parser.add_argument("--snr-low", type=float, default=20.0,
                        help="SNR of the pull-in, damping and jitter")
    parser.add_argument("--snr-mid", type=float, default=26.0, help="SNR of the second pull-in")
    parser.add_argument("--snr-high", type=float, default=30.0,
                        help="SNR of the strongest detector, for the margins")
    parser.add_argument("--bits", type=int, default=20000)
    parser.add_argument("--curve-bits", type=int, default=6000)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--acq-damping", type=float, default=1.0)
    parser.add_argument("--trk-damping", type=float, default=1.0)
    parser.add_argument("--acq-margin", type=float, default=20.0)
    parser.add_argument("--trk-margin", type=float, default=35.0)
    parser.add_argument("--acq-bits", type=int, default=256, help="ACQ_BITS")
    parser.add_argument("--mid-jitter", type=float, default=0.015,
                        help="linear rms jitter of the tracking set at the middle SNR, bits")
    parser.add_argument("--lever", type=float, default=60.0,
                        help="bits from the fit centre to the load")
    parser.add_argument("--loads", nargs="+",
                        help="acq_stats logs with +acq_detail whose worst loads replace the"
                             " measured table")
    parser.add_argument("--zones", type=int, nargs="+", default=list(range(ZONES)))
    parser.add_argument("--jobs", type=int, default=3, help="zones designed at once")
    parser.add_argument("--gains-out",
                        help="write zone gains, WIN32, WIN_COUNT, DELAY and REFINE for +loop_gains")
    parser.add_argument("--rst", action="store_true", help="print the table of doc/design.rst")
    parser.add_argument("--check",
                        help="+loop_gains file whose sets are checked against the margins")
    parser.add_argument("--kd-table",
                        help="with --check, take the detector gains from this design-notes file")
    args = parser.parse_args()

    measured = dict(LOAD_ERROR_20DB)
    if args.loads:
        measured, phases = read_loads(args.loads, args.snr_low)
        if not measured:
            print(f"no loads at {args.snr_low:.1f} dB in {' '.join(args.loads)}")
            return 1
        if not args.rst:
            for zone in sorted(measured):
                print(f"loads zone {zone:2d}: worst {measured[zone]:.4f} %,"
                      f" worst phase {phases[zone]:.3f} bit")

    cases = [("EPR4", read_case(args.case)), ("PR4", read_case(args.other_case))]
    if args.check:
        return check(args, cases)
    with multiprocessing.Pool(args.jobs) as pool:
        rows = pool.starmap(design_zone, [(zone, args, cases, measured) for zone in args.zones])
    for row in rows:
        (akp, aep), (aki, aei) = row["acq"]
        (tkp, tep), (tki, tei) = row["trk"]
        if not args.rst:
            print(f"{row['zone']:4d}  {row['spb']:.3f}  Kd " +
                  " ".join(f"{k:6.1f}" for k in row["kd"]) +
                  f" | acq {akp:3d} {aep:3d} {aki:3d} {aei:3d} PM {row['acq_margin']:4.1f}"
                  f" | trk {tkp:3d} {tep:3d} {tki:3d} {tei:3d} PM {row['trk_margin']:4.1f}"
                  f" jit {row['trk_jitter']:.3f} | need {100 * row['required']:.3f}"
                  f" pull {100 * row['reach_low']:.3f} {100 * row['reach_mid']:.3f}"
                  f" | 0x{row['acq_word']:08X} 0x{row['trk_word']:08X}")

    if args.rst:
        print(rst_detectors(rows))
        print()
        print(rst_table(rows))
    if args.gains_out:
        mask = (1 << EXPONENT_BITS) - 1
        with open(args.gains_out, "w") as handle:
            for row in rows:
                (akp, aep), (aki, aei) = row["acq"]
                (tkp, tep), (tki, tei) = row["trk"]
                zone = row["zone"]
                handle.write(f"{zone} {akp} {aep & mask} {aki} {aei & mask}"
                             f" {tkp} {tep & mask} {tki} {tei & mask}"
                             f" 0 {WIN_COUNT_RESET[zone]} {DELAY_RESET[zone]}"
                             f" {REFINE_RESET[zone]}\n")
    return 0


if __name__ == "__main__":
    sys.exit(main())
