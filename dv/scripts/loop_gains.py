#!/usr/bin/env python3
# =============================================================================
# loop_gains.py : timing-loop gains per zone
# =============================================================================
"""Acquisition and tracking gains of the timing loop for every zone."""

import argparse
import math
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import eq_taps  # noqa: E402

ZONES = 16
STEP_FRAC = 22
FREQ_FRAC = 30
LOOP_DELAY = 9
MANTISSA_MAX = 255
EXPONENT_MAX = 31
EXPONENT_MIN = 0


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
    for j in np.nonzero(np.diff(levels))[0] + 1:
        centre = start + j * spb
        low = max(0, int(centre) - reach)
        high = min(length, int(centre) + reach)
        time = np.arange(low, high)
        step = (levels[j] - levels[j - 1]) / 2
        signal[low:high] += amplitude * step / (1.0 + (2.0 * (time - centre) / pw50) ** 2)
    if snr is not None:
        signal += rng.normal(0.0, amplitude / 10.0 ** (snr / 20.0) * math.sqrt(spb), length)
    adc = np.clip(np.floor(signal + 0.5), -32, 31).astype(np.int64)

    table = eq_taps.coefficient_table()
    positions = start + (np.arange(bits) + case["phase"] + late) * spb + 1.0 / 64.0
    index = np.floor(positions).astype(np.int64)
    phase = np.floor(32.0 * (positions - index)).astype(np.int64)
    window = adc[index[:, None] + np.arange(-3, 5)[None, :]]
    acc = np.sum(table[phase] * window, axis=1)
    interp = np.clip((acc + 8) >> 4, -2048, 2047)

    acc = np.convolve(interp, np.array(case["taps"], dtype=np.int64))[:bits]
    z = np.clip((acc + 256) >> 9, -64, 63)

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
    """Mantissa and exponent nearest to value, mantissa kept in [128, 255].
    A negative exponent, a left shift, exists only with --uncapped."""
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
        self.curve = None
        if curve is not None:
            lates, means = curve
            self.curve = np.interp(np.linspace(-0.5, 0.5, 1001), lates, means).tolist()

    def detect(self, phase):
        """Mean detector term per bit, linear or from the measured S-curve,
        which is taken as periodic in the bit."""
        if self.curve is None:
            return self.kd * phase
        wrapped = phase - math.floor(phase + 0.5)
        return self.curve[int((wrapped + 0.5) * (len(self.curve) - 1) + 0.5)]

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
        stable = np.all(np.abs(self.poles()) < 1.0)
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
        """Phase per word after a load that left both errors. With a tracking
        loop, words from `switch` on are scaled by its gains."""
        step_error = np.zeros(words)
        phase = np.zeros(words + 1)
        detected = np.zeros(words)
        integral = 0.0
        phase[0] = phase_error
        for w in range(words):
            if w >= LOOP_DELAY:
                used = self if track is None or w - LOOP_DELAY < switch else track
                integral += used.ki * self.n * detected[w - LOOP_DELAY]
                prop = used.kp * self.n * detected[w - LOOP_DELAY]
            else:
                prop = 0.0
            # the detector gain is negative, so these terms oppose the error
            step_error[w] = frequency_error * self.spb + integral + prop
            detected[w] = self.detect(phase[w] + (self.n - 1.0) / 2.0 * step_error[w] / self.spb)
            phase[w + 1] = phase[w] + self.n * step_error[w] / self.spb
        return phase[:-1], step_error / self.spb


# =============================================================================
# Design
# =============================================================================
def loop_from(zone, kd, k1, damping, curve):
    """Loop with the codes nearest to K1 and to the K2 of the damping, where
    K1 and K2 are the phase corrections per word per bit of phase error of
    the proportional and integral paths. Codes saturate at the field limits."""
    spb = samples_per_bit(zone)
    n = 8.0 / spb
    scale = n * abs(kd) * n / spb
    kp_code = quantize_gain(k1 / scale, STEP_FRAC)
    k1_real = gain_value(*kp_code, STEP_FRAC) * scale
    ki_code = quantize_gain((k1_real / (2.0 * damping)) ** 2 / scale, FREQ_FRAC)
    loop = Loop(zone, kd, gain_value(*kp_code, STEP_FRAC), gain_value(*ki_code, FREQ_FRAC), curve)
    return loop, kp_code, ki_code, k1_real


def recovers(loop, error, lever, track, switch, words=1200):
    phase, _ = loop.acquire(error, error * lever, words, track, switch)
    return np.max(np.abs(phase)) < 0.5 and abs(phase[-1]) < 0.02


def pull_in(loop, lever, track=None, switch=None):
    """Largest frequency error left by a load, with the phase error that its
    extrapolation over `lever` bits adds, from which the loop returns
    without passing half a bit. Both signs are tried."""
    low, high = 0.0, 0.008
    for _ in range(7):
        middle = 0.5 * (low + high)
        if all(recovers(loop, sign * middle, lever, track, switch) for sign in (1.0, -1.0)):
            low = middle
        else:
            high = middle
    return low


def peak_error(loop, error, lever, track=None, switch=None):
    phase, _ = loop.acquire(error, error * lever, 1200, track, switch)
    return float(np.max(np.abs(phase)))


def design_acquisition(zone, kd, curve, args):
    """Widest pull-in over K1 and damping with the phase margin kept, then
    the narrower noise bandwidth."""
    best = None
    for damping in (0.5, 0.7, 1.0, 1.4):
        for k1 in np.geomspace(5e-3, 0.5, 24):
            loop, kp_code, ki_code, k1_real = loop_from(zone, kd, k1, damping, curve)
            figures = loop.figures()
            if not figures["stable"] or figures["margin"] < args.acq_margin:
                continue
            reach = pull_in(loop, args.lever)
            key = (round(reach, 4), -figures["bandwidth"])
            if best is None or key > best[0]:
                best = (key, loop, kp_code, ki_code, k1_real, figures, reach)
    return best[1:]


def design_tracking(zone, kd, curve, acq_loop, k1, reach, args):
    """Narrowest loop with the tracking margin that keeps the pull-in of the
    acquisition set when it takes over after ACQ_BITS, or else the one with
    the widest pull-in."""
    switch = int(args.acq_bits / acq_loop.n)
    best = None
    for damping in (0.7, 1.0, 1.4):
        for ratio in (1.0, 1.25, 1.5, 2.0, 2.5, 3.0, 4.0, 6.0, 8.0):
            loop, kp_code, ki_code, _ = loop_from(zone, kd, k1 / ratio, damping, curve)
            figures = loop.figures()
            if not figures["stable"] or figures["margin"] < args.trk_margin:
                continue
            kept = min(pull_in(acq_loop, args.lever, loop, switch), 0.95 * reach)
            key = (round(kept, 4), -figures["bandwidth"])
            if best is None or key > best[0]:
                best = (key, loop, kp_code, ki_code, figures)
    return best[1:]


# =============================================================================
# Replay of measured loads
# =============================================================================
def read_loads(path, zone, snr):
    """Phase (bits) and frequency error (fraction) of every load of a zone and
    SNR in an acq_stats log run with +acq_detail."""
    loads = []
    with open(path) as handle:
        for line in handle:
            fields = line.split()
            if len(fields) < 16 or fields[0] != "ACQ" or int(fields[2]) != zone:
                continue
            if abs(float(fields[4]) - snr) > 0.05:
                continue
            loads.append((float(fields[11]), float(fields[13]) / 100.0, fields[15]))
    return loads


def replay(case, args):
    """Runs the measured loads of one zone through the loop model with the
    gains of the field ranges and with left shifts allowed, and counts the
    loads from which the phase passes half a bit."""
    global EXPONENT_MIN
    loads = read_loads(args.replay, args.zone, args.snr)
    if not loads:
        print(f"no loads of zone {args.zone} at {args.snr:.1f} dB in {args.replay}")
        return 1
    rng = np.random.default_rng(args.seed)
    spb = samples_per_bit(args.zone)
    kd, _ = detector(case, spb, args.snr, args.bits, rng)
    curve = s_curve(case, spb, args.snr, args.curve_bits, rng)
    failed = sum(1 for load in loads if load[2] == "failed")
    print(f"# zone {args.zone}, {len(loads)} loads at {args.snr:.1f} dB from {args.replay},"
          f" {failed} failed in simulation")
    print("gains     acq KP EP  KI EI  trk KP EP  KI EI  pull   slips")
    for name, minimum in (("field", 0), ("shifted", -8)):
        EXPONENT_MIN = minimum
        acq_loop, acq_kp, acq_ki, k1, _, reach = design_acquisition(args.zone, kd, curve, args)
        trk_loop, trk_kp, trk_ki, _ = design_tracking(args.zone, kd, curve, acq_loop, k1, reach,
                                                      args)
        switch = int(args.acq_bits / acq_loop.n)
        slips = 0
        for phase, frequency, _ in loads:
            trace, _ = acq_loop.acquire(frequency, phase, 1200, trk_loop, switch)
            slips += np.max(np.abs(trace)) >= 0.5
        print(f"{name:8s}  {acq_kp[0]:3d} {acq_kp[1]:2d} {acq_ki[0]:3d} {acq_ki[1]:2d}  "
              f"{trk_kp[0]:3d} {trk_kp[1]:2d} {trk_ki[0]:3d} {trk_ki[1]:2d}  "
              f"{100 * pull_in(acq_loop, args.lever, trk_loop, switch):.3f}  {slips}")
    return 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--case", default="dv/tests/cases/eq_epr4_d20.txt")
    parser.add_argument("--snr", type=float, default=26.0)
    parser.add_argument("--bits", type=int, default=20000)
    parser.add_argument("--curve-bits", type=int, default=6000)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--acq-margin", type=float, default=20.0)
    parser.add_argument("--trk-margin", type=float, default=45.0)
    parser.add_argument("--acq-bits", type=int, default=256, help="ACQ_BITS")
    parser.add_argument("--lever", type=float, default=60.0,
                        help="bits from the fit centre to the load")
    parser.add_argument("--residual", type=float, default=0.001,
                        help="frequency error left by the load, for the peak column")
    parser.add_argument("--uncapped", action="store_true",
                        help="allow left shifts, to see what the field limits cost")
    parser.add_argument("--gains-out", help="write zone gains for +loop_gains")
    parser.add_argument("--replay", help="acq_stats log with +acq_detail whose loads to replay")
    parser.add_argument("--zone", type=int, default=0, help="zone of the replayed loads")
    args = parser.parse_args()
    if args.replay:
        return replay(read_case(args.case), args)
    if args.uncapped:
        global EXPONENT_MIN
        EXPONENT_MIN = -8

    case = read_case(args.case)
    rng = np.random.default_rng(args.seed)
    rows = []
    for zone in range(ZONES):
        spb = samples_per_bit(zone)
        n = 8.0 / spb
        kd, noise = detector(case, spb, args.snr, args.bits, rng)
        curve = s_curve(case, spb, args.snr, args.curve_bits, rng)
        phase_noise = noise / (n * kd) ** 2
        acq_loop, acq_kp, acq_ki, k1, acq_fig, reach = design_acquisition(zone, kd, curve, args)
        trk_loop, trk_kp, trk_ki, trk_fig = design_tracking(zone, kd, curve, acq_loop, k1, reach,
                                                            args)
        switch = int(args.acq_bits / acq_loop.n)
        rows.append({
            "zone": zone, "spb": spb, "kd": kd, "acq": (acq_kp, acq_ki), "trk": (trk_kp, trk_ki),
            "acq_fig": acq_fig, "trk_fig": trk_fig,
            "reach": pull_in(acq_loop, args.lever, trk_loop, switch),
            "peak": peak_error(acq_loop, args.residual, args.lever, trk_loop, switch),
            "acq_jitter": math.sqrt(phase_noise * acq_fig["noise_gain"]),
            "trk_jitter": math.sqrt(phase_noise * trk_fig["noise_gain"]),
        })

    print(f"# case {args.case}, detector measured at {args.snr:.1f} dB")
    print(f"# acquisition: widest pull-in with a margin of {args.acq_margin:.0f} deg or more;"
          f" tracking: narrowest loop with a margin of {args.trk_margin:.0f} deg or more that keeps"
          f" the pull-in when it takes over after {args.acq_bits} bits")
    print(f"# pull: largest load frequency error (%) recovered without a slip, with the phase its"
          f" extrapolation over {args.lever:.0f} bits adds; peak: phase error after"
          f" {100 * args.residual:.2f} %; jit: linear rms jitter, bits")
    print("zone  spb    Kd     acq KP EP  KI EI  BnT     zeta  PM    jit   | "
          "trk KP EP  KI EI  BnT     zeta  PM    jit   | pull   peak   | ZONE_ACQ   ZONE_TRK")
    for row in rows:
        (akp, aep), (aki, aei) = row["acq"]
        (tkp, tep), (tki, tei) = row["trk"]
        acq_word = akp | (aep << 8) | (aki << 16) | (aei << 24)
        trk_word = tkp | (tep << 8) | (tki << 16) | (tei << 24)
        a = row["acq_fig"]
        t = row["trk_fig"]
        print(f"{row['zone']:4d}  {row['spb']:.3f}  {row['kd']:6.1f}  "
              f"{akp:3d} {aep:2d} {aki:3d} {aei:2d}  {a['bandwidth']:.5f} {a['damping']:.2f}  "
              f"{a['margin']:4.1f}  {row['acq_jitter']:.3f} | "
              f"{tkp:3d} {tep:2d} {tki:3d} {tei:2d}  {t['bandwidth']:.5f} {t['damping']:.2f}  "
              f"{t['margin']:4.1f}  {row['trk_jitter']:.3f} | "
              f"{100 * row['reach']:.3f}  {row['peak']:.3f}  | 0x{acq_word:08X} 0x{trk_word:08X}")
    if args.gains_out:
        with open(args.gains_out, "w") as handle:
            for row in rows:
                (akp, aep), (aki, aei) = row["acq"]
                (tkp, tep), (tki, tei) = row["trk"]
                handle.write(f"{row['zone']} {akp} {aep} {aki} {aei} {tkp} {tep} {tki} {tei}\n")
    return 0


if __name__ == "__main__":
    sys.exit(main())
