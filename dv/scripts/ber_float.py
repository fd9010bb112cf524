#!/usr/bin/env python3
# =============================================================================
# ber_float.py : floating-point equalizer and Viterbi on recorded sectors
# =============================================================================
"""Floating-point reference BER on the sectors that tb_top ber_point recorded.

The record holds, for every sector, the written NRZ bits, the data bits, the
data bits the block delivered and the unquantized AFE samples. The reference
interpolates the samples to the true bit instants, equalizes them with MMSE
taps designed for the same target and channel, runs a full-length Viterbi and
postcodes the decisions. Taps are designed twice, at the design SNR of the
fixed-point taps and at the SNR of the record, and the design with fewer
errors is the reference. It prints one line

    BER fixed E1/N float E2/N ratio R

and a verdict. N counts the data bits of the sectors the block framed
correctly. A sector delivered short (a missed mark, a late false one or a
cut attempt) or whose bits match the written data better at a shifted
position (a false mark that leaves the packet whole) failed acquisition or
framing, which is not a detection error, so it is left out of the ratio. Such sectors are reported
beside it in a SECTORS line with their written, delivered and wrong bits,
and that line also counts every delivered bit of every sector, at its
delivered position, for both receivers.

With --sectors the errors of both receivers in every sector go to a file, a
line a sector with the data-bit positions of the errors, for uc1_random
+float_check. Sectors of different lengths are detected in groups of one
length. With --breakdown the receiver is run again with one part of the
fixed-point chain at a time: shorter interpolators, 6-bit samples, the
coefficient table, the written taps with 7-bit equalized samples and the
block detector. With --widths the integer chain of the specification (6-bit
samples, coefficient table, written taps, 7-bit equalized samples) is run at
each interpolator output width. Both need sectors of one length.
"""

import argparse
import math
import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)
sys.path.insert(0, os.path.join(HERE, "..", "..", "rtl", "interp"))
from eq_taps import symbol_response  # noqa: E402
from gen_coef import build_table  # noqa: E402

TAPS = 10
SINC_HALF = 32
RATIO_LIMIT = 1.3
# A false mark can lie anywhere in the sync window, so the shift search
# covers more than its width
SHIFT_SPAN = 256
SHIFT_BITS = 512
COEF_SHIFT = 8
UNIT_TAP_SHIFT = 5
WIDTHS = [(7, 4), (7, 3), (7, 2), (7, 1), (7, 0), (6, 2), (5, 2), (4, 2), (5, 1)]


# =============================================================================
# Record
# =============================================================================
class Sector:
    def __init__(self, fields):
        self.index = int(fields["sector"])
        self.spb = float(fields["spb"])
        self.start = float(fields["start"])
        self.data_first = int(fields["data_first"])
        self.nrz = None
        self.data = None
        self.fixed = None
        self.first_sample = 0
        self.samples = None


def parse_bits(text):
    return np.frombuffer(text.encode(), dtype=np.uint8) - ord("0") if text else np.zeros(0, np.uint8)


def read_record(path):
    header = {}
    sectors = []
    with open(path) as handle:
        for line in handle:
            fields = line.split()
            if not fields:
                continue
            key = fields[0]
            if key == "channel":
                header = dict(zip(fields[1::2], fields[2::2]))
            elif key == "sector":
                sectors.append(Sector(dict(zip(fields[0::2], fields[1::2]))))
            elif key == "nrz":
                sectors[-1].nrz = parse_bits(fields[1] if len(fields) > 1 else "")
            elif key == "data":
                sectors[-1].data = parse_bits(fields[1] if len(fields) > 1 else "")
            elif key == "fixed":
                sectors[-1].fixed = parse_bits(fields[1] if len(fields) > 1 else "")
            elif key == "samples":
                sectors[-1].first_sample = int(fields[1])
                sectors[-1].samples = np.array(fields[2:], dtype=float)
    return header, sectors


# =============================================================================
# Floating-point receiver
# =============================================================================
def misframed(sector):
    """True when the delivered bits fit the written data far better at a
    shifted position than at their own."""
    fixed = sector.fixed[:SHIFT_BITS].astype(int)
    data = sector.data.astype(int)
    errors = {}
    for shift in range(-SHIFT_SPAN, SHIFT_SPAN + 1):
        first = max(0, -shift)
        last = min(len(fixed), len(data) - shift)
        if last - first < SHIFT_BITS // 2:
            continue
        errors[shift] = np.count_nonzero(fixed[first:last] != data[first + shift:last + shift]) / (last - first)
    best = min(errors, key=errors.get)
    return best != 0 and errors[best] < 0.5 * errors[0]


def postcode(bits, mode):
    out = bits.astype(np.uint8).copy()
    if mode == 1:
        out[1:] ^= bits[:-1]
    elif mode == 2:
        out[2:] ^= bits[:-2]
    return out


def mmse_taps(target, unit, density, phase, amplitude, sigma, spb):
    """Wiener taps and delay for the bit-rate samples, noise correlated as
    white ADC noise seen through an ideal interpolator."""
    response = symbol_response(density, phase, amplitude, 64)
    lags = sorted(response)
    best = None
    for delay in range(TAPS):
        autocorr = np.zeros((TAPS, TAPS))
        cross = np.zeros(TAPS)
        for m in range(TAPS):
            for n in range(TAPS):
                autocorr[m, n] = sum(response[k] * response.get(k + n - m, 0.0) for k in lags)
                autocorr[m, n] += sigma * sigma * np.sinc((n - m) * spb)
            cross[m] = unit * sum(c * response.get(delay + lag - m, 0.0) for lag, c in enumerate(target))
        taps = np.linalg.solve(autocorr, cross)
        mse = unit * unit * sum(c * c for c in target) - cross @ taps
        if best is None or mse < best[2]:
            best = (taps, delay, mse)
    return best


def interpolate(sector, phase):
    """Samples at the written bit instants, Hamming-windowed sinc."""
    count = len(sector.nrz)
    instants = sector.start + (np.arange(count) + phase) * sector.spb - sector.first_sample
    offsets = np.arange(-SINC_HALF + 1, SINC_HALF + 1)
    base = np.floor(instants).astype(int)
    index = base[:, None] + offsets[None, :]
    u = instants[:, None] - index
    kernel = np.sinc(u) * (0.54 + 0.46 * np.cos(np.pi * u / SINC_HALF))
    kernel /= kernel.sum(axis=1, keepdims=True)
    inside = (index >= 0) & (index < len(sector.samples))
    values = np.where(inside, sector.samples[np.clip(index, 0, len(sector.samples) - 1)], 0.0)
    return (values * kernel).sum(axis=1)


def equalize(samples, taps):
    return np.convolve(samples, taps)[: len(samples)]


def viterbi(observed, target, unit):
    """Full-length Viterbi over rows of observed, each row one sector, with
    observed[:, j] the sample of NRZ bit j. State is (b_{j-1}, b_{j-2}, b_{j-3})
    as 4 b_{j-1} + 2 b_{j-2} + b_{j-3}; every start state is free."""
    rows, length = observed.shape
    states = np.arange(8)
    level = lambda b: 2.0 * b - 1.0  # noqa: E731

    # next state and branch output for each state and new bit
    nxt = np.zeros((8, 2), dtype=int)
    out = np.zeros((8, 2))
    for s in states:
        b1, b2, b3 = (s >> 2) & 1, (s >> 1) & 1, s & 1
        for b in (0, 1):
            nxt[s, b] = (b << 2) | (b1 << 1) | b2
            q = target[0] * level(b) + target[1] * level(b1) + target[2] * level(b2) + target[3] * level(b3)
            out[s, b] = unit * q

    # predecessors of each next state: (state, bit) pairs
    pred_state = np.zeros((8, 2), dtype=int)
    pred_out = np.zeros((8, 2))
    for t in states:
        found = [(s, b) for s in states for b in (0, 1) if nxt[s, b] == t]
        for k, (s, b) in enumerate(found):
            pred_state[t, k] = s
            pred_out[t, k] = out[s, b]

    metric = np.zeros((rows, 8))
    choice = np.zeros((length, rows, 8), dtype=np.uint8)
    for j in range(length):
        branch = (observed[:, j, None, None] - pred_out[None, :, :]) ** 2
        candidate = metric[:, pred_state] + branch
        pick = np.argmin(candidate, axis=2)
        metric = np.take_along_axis(candidate, pick[:, :, None], axis=2)[:, :, 0]
        choice[j] = pick

    decided = np.zeros((rows, length), dtype=np.uint8)
    state = np.argmin(metric, axis=1)
    for j in range(length - 1, -1, -1):
        decided[:, j] = state >> 2
        state = pred_state[state, choice[j, np.arange(rows), state]]
    return decided


def detect(rows, target, unit):
    """Viterbi decisions for rows of any lengths, each length in one batch."""
    decided = [None] * len(rows)
    for length in sorted({len(r) for r in rows}):
        members = [i for i, r in enumerate(rows) if len(r) == length]
        batch = viterbi(np.array([rows[i] for i in members]), target, unit)
        for i, nrz in zip(members, batch):
            decided[i] = nrz
    return decided


def positions_text(positions):
    return " ".join(str(p) for p in positions) if len(positions) else "none"


# =============================================================================
# Parts of the fixed-point chain
# =============================================================================
def coefficient_table():
    """Interpolator coefficients of the specification, 32 phases of 8 taps."""
    return np.array(build_table()) / 256.0


def adc(samples):
    return np.clip(np.floor(samples + 0.5), -32, 31)


def interpolate_short(sector, phase, half, quantize=False, phases=0, table=None):
    """Samples at the bit instants through a windowed sinc of 2 half taps, on
    6-bit samples when asked, with the phase truncated to 1/phases sample, or
    through the coefficient table."""
    samples = adc(sector.samples) if quantize else sector.samples
    instants = sector.start + (np.arange(len(sector.nrz)) + phase) * sector.spb - sector.first_sample
    base = np.floor(instants).astype(int)
    fraction = instants - base
    if phases:
        fraction = np.floor(phases * fraction) / phases
    offsets = np.arange(-half + 1, half + 1)
    index = base[:, None] + offsets[None, :]
    if table is not None:
        kernel = table[np.floor(32.0 * fraction).astype(int)]
    else:
        u = offsets[None, :] - fraction[:, None]
        kernel = np.sinc(u) * (0.54 + 0.46 * np.cos(np.pi * u / half))
        kernel /= kernel.sum(axis=1, keepdims=True)
    inside = (index >= 0) & (index < len(samples))
    values = np.where(inside, samples[np.clip(index, 0, len(samples) - 1)], 0.0)
    return (values * kernel).sum(axis=1)


def block_detector(observed, target, unit, grid):
    """Sliding-block detector of the specification: blocks of 32 bits from
    bit grid on, windows of 48 bits from every start state at metric zero,
    end state of each block from the survivors of the next window."""
    rows, length = observed.shape
    level = lambda b: 2.0 * b - 1.0  # noqa: E731
    output = np.zeros((8, 2))
    for s in range(8):
        for b in (0, 1):
            output[s, b] = (target[0] * level(b) + target[1] * level(s & 1)
                            + target[2] * level((s >> 1) & 1) + target[3] * level((s >> 2) & 1))
    starts = grid + 32 * np.arange((length - grid) // 32) - 16
    index = starts[:, None] + np.arange(48)[None, :]
    blocks = len(starts)
    decided = np.zeros((rows, length), dtype=np.uint8)
    for r in range(rows):
        window = np.where((index >= 0) & (index < length), observed[r, np.clip(index, 0, length - 1)], 0.0)
        metric = np.zeros((blocks, 8))
        choice = np.zeros((48, blocks, 8), dtype=np.int8)
        for i in range(48):
            branch = unit * output[None] ** 2 - 2.0 * window[:, i, None, None] * output[None]
            best = np.full((blocks, 8), np.inf)
            pick = np.zeros((blocks, 8), dtype=np.int8)
            for s in range(8):
                for b in (0, 1):
                    t = ((s << 1) | b) & 7
                    value = metric[:, s] + branch[:, s, b]
                    better = value < best[:, t]
                    best[:, t] = np.where(better, value, best[:, t])
                    pick[:, t] = np.where(better, s, pick[:, t])
            metric = best
            choice[i] = pick
        survivor = np.zeros((blocks, 8, 48), dtype=np.uint8)
        for end in range(8):
            state = np.full(blocks, end)
            for i in range(47, -1, -1):
                survivor[:, end, i] = state & 1
                state = choice[i, np.arange(blocks), state]
        for k in range(blocks - 1):
            following = metric[k + 1]
            ends = {int(4 * survivor[k + 1, c, 13] + 2 * survivor[k + 1, c, 14] + survivor[k + 1, c, 15])
                    for c in np.flatnonzero(following == following.min())}
            end = min(ends, key=lambda e: (metric[k, e], e))
            decided[r, starts[k] + 16:starts[k] + 48] = survivor[k, end, 16:48]
    return decided


def breakdown(whole, header, taps, delay):
    """Errors of the floating-point receiver with one part of the fixed-point
    chain added at a time."""
    target = [int(c) for c in header["target"].split(",")]
    unit = int(header["unit"])
    phase = float(header["phase"])
    mode = int(header["postcoder"])
    table = coefficient_table()

    # The testbench presets the phase half a table step late, because the
    # block truncates the phase to 1/32 sample.
    centred = phase + 1.0 / (64.0 * whole[0].spb)

    def count(rows, detector=None):
        decided = detector(np.array(rows)) if detector else viterbi(np.array(rows), target, unit)
        errors = 0
        for sector, nrz in zip(whole, decided):
            span = slice(sector.data_first, sector.data_first + len(sector.data))
            errors += int(np.count_nonzero(postcode(nrz, mode)[span] != sector.data))
        return errors

    def equalized(samples, g, shift, rounded=False):
        rows = []
        for y in samples:
            z = equalize(y, g)
            if rounded:
                z = np.clip(np.floor(z + 0.5), -64, 63)
            aligned = np.zeros(len(z))
            aligned[: len(z) - shift] = z[shift:]
            rows.append(aligned)
        return rows

    steps = [
        ("sinc of 64 taps", [interpolate(s, phase) for s in whole]),
        ("sinc of 64 taps, 6-bit samples", [interpolate_short(s, phase, SINC_HALF, quantize=True) for s in whole]),
        ("sinc of 64 taps, 1/32 sample", [interpolate_short(s, phase, SINC_HALF, phases=32) for s in whole]),
        ("windowed sinc of 8 taps", [interpolate_short(s, phase, 4) for s in whole]),
        ("windowed sinc of 12 taps", [interpolate_short(s, phase, 6) for s in whole]),
        ("windowed sinc of 16 taps", [interpolate_short(s, phase, 8) for s in whole]),
        ("coefficient table", [interpolate_short(s, centred, 4, table=table) for s in whole]),
    ]
    for label, samples in steps:
        print(f"breakdown: {label}: {count(equalized(samples, taps, delay))} errors", flush=True)

    samples = [interpolate_short(s, centred, 4, quantize=True, table=table) for s in whole]
    print(f"breakdown: coefficient table, 6-bit samples: {count(equalized(samples, taps, delay))} errors")
    if "taps" not in header:
        return
    fixed_taps = np.array([int(g) for g in header["taps"].split(",")]) / 32.0
    fixed_delay = int(header["delay"])
    rows = equalized(samples, fixed_taps, fixed_delay, rounded=True)
    print(f"breakdown: written taps, 7-bit samples: {count(rows)} errors", flush=True)
    for grid in (0, 11):
        errors = count(rows, lambda observed: block_detector(observed, target, unit, grid))
        print(f"breakdown: block detector on grid {grid}: {errors} errors", flush=True)


def width_breakdown(whole, header):
    """Errors of the integer chain at each interpolator output width."""
    target = [int(c) for c in header["target"].split(",")]
    unit = int(header["unit"])
    mode = int(header["postcoder"])
    centred = float(header["phase"]) + 1.0 / (64.0 * whole[0].spb)
    for integer_bits, fraction_bits in WIDTHS:
        rows = integer_chain(whole, header, centred, integer_bits, fraction_bits)
        decided = viterbi(np.array(rows), target, unit)
        errors = 0
        for sector, nrz in zip(whole, decided):
            span = slice(sector.data_first, sector.data_first + len(sector.data))
            errors += int(np.count_nonzero(postcode(nrz, mode)[span] != sector.data))
        print(f"widths: S{integer_bits}.{fraction_bits} ({1 + integer_bits + fraction_bits} bits):"
              f" {errors} errors", flush=True)


def integer_chain(whole, header, phase, integer_bits, fraction_bits):
    """Equalized samples of the integer chain with the interpolator output
    y = sat(round(acc)) in S(integer_bits).(fraction_bits)."""
    table = np.array(build_table(), dtype=np.int64)
    taps = np.array([int(g) for g in header["taps"].split(",")], dtype=np.int64)
    delay = int(header["delay"])
    shift = COEF_SHIFT - fraction_bits
    limit = 1 << (integer_bits + fraction_bits)
    rows = []
    for sector in whole:
        samples = adc(sector.samples).astype(np.int64)
        instants = sector.start + (np.arange(len(sector.nrz)) + phase) * sector.spb - sector.first_sample
        base = np.floor(instants).astype(int)
        slot = np.floor(32.0 * (instants - base)).astype(int)
        index = base[:, None] + np.arange(-3, 5)[None, :]
        inside = (index >= 0) & (index < len(samples))
        values = np.where(inside, samples[np.clip(index, 0, len(samples) - 1)], 0)
        acc = (values * table[slot]).sum(axis=1)
        y = np.clip((acc + (1 << (shift - 1))) >> shift, -limit, limit - 1)

        z_shift = UNIT_TAP_SHIFT + fraction_bits
        z = (np.convolve(y, taps)[: len(y)] + (1 << (z_shift - 1))) >> z_shift
        z = np.clip(z, -64, 63).astype(float)
        aligned = np.zeros(len(z))
        aligned[: len(z) - delay] = z[delay:]
        rows.append(aligned)
    return rows


# =============================================================================
# Main
# =============================================================================
def main():
    parser = argparse.ArgumentParser(description=__doc__, formatter_class=argparse.RawDescriptionHelpFormatter)
    parser.add_argument("record")
    parser.add_argument("--result", help="file for the BER line and the verdict")
    parser.add_argument("--sectors", help="file for the errors of every sector with their positions")
    parser.add_argument("--breakdown", action="store_true",
                        help="also count the errors with parts of the fixed-point chain")
    parser.add_argument("--widths", action="store_true",
                        help="also count the errors of the integer chain at each interpolator output width")
    args = parser.parse_args()

    header, sectors = read_record(args.record)
    if not sectors:
        sys.exit("ber_float: no sector in the record")
    target = [int(c) for c in header["target"].split(",")]
    unit = int(header["unit"])
    density = float(header["density"])
    amplitude = float(header["amplitude"])
    snr = float(header["snr"])
    design_snr = float(header["design_snr"])
    phase = float(header["phase"])
    mode = int(header["postcoder"])

    lengths = {len(s.nrz) for s in sectors}
    if len(lengths) != 1 and (args.breakdown or args.widths):
        sys.exit("ber_float: --breakdown and --widths need sectors of one length")

    short = [s for s in sectors if len(s.fixed) < len(s.data)]
    shifted = [s for s in sectors if len(s.fixed) >= len(s.data) and misframed(s)]
    whole = [s for s in sectors if len(s.fixed) >= len(s.data) and not misframed(s)]

    for sector in sectors:
        span = slice(sector.data_first, sector.data_first + len(sector.data))
        if not np.array_equal(postcode(sector.nrz, mode)[span], sector.data):
            sys.exit(f"ber_float: sector {sector.index}: written NRZ does not give the data bits")

    # every delivered bit, at its delivered position
    def delivered(sector):
        return min(len(sector.fixed), len(sector.data))

    def wrong(sector, bits_out):
        count = delivered(sector)
        return int(np.count_nonzero(bits_out[:count] != sector.data[:count]))

    # data bits that are wrong or missing
    def wrong_positions(sector, bits_out):
        count = min(len(bits_out), len(sector.data))
        missing = np.arange(count, len(sector.data))
        return np.concatenate([np.flatnonzero(bits_out[:count] != sector.data[:count]), missing])

    fixed_errors = sum(wrong(s, s.fixed) for s in whole)
    bits = sum(len(s.data) for s in whole)
    all_fixed = sum(wrong(s, s.fixed) for s in sectors)
    all_bits = sum(delivered(s) for s in sectors)

    # each design equalizes every sector, then detects them together
    results = []
    float_positions = {}
    for label, noise_snr in (("design SNR", design_snr), ("record SNR", snr)):
        designs = {}
        rows = []
        for sector in sectors:
            if sector.spb not in designs:
                sigma = amplitude / 10.0 ** (noise_snr / 20.0) * math.sqrt(sector.spb)
                designs[sector.spb] = mmse_taps(target, unit, density, phase, amplitude, sigma, sector.spb)
            taps, delay, _ = designs[sector.spb]
            z = equalize(interpolate(sector, phase), taps)
            aligned = np.zeros(len(z))
            aligned[: len(z) - delay] = z[delay:]
            rows.append(aligned)
        decided = detect(rows, target, unit)
        errors = every = 0
        float_positions[label] = []
        for sector, nrz_float in zip(sectors, decided):
            first = sector.data_first
            bits_float = postcode(nrz_float, mode)[first:first + len(sector.data)]
            count = wrong(sector, bits_float)
            float_positions[label].append(wrong_positions(sector, bits_float))
            every += count
            if any(sector is w for w in whole):
                errors += count
        taps, delay, mse = designs[sectors[0].spb]
        print(f"float taps at {label} {noise_snr:g} dB: {' '.join(f'{t:.3f}' for t in taps)}"
              f" delay {delay} mse {mse:.3f} errors {errors}")
        results.append((errors, taps, delay, every))
    float_errors, best_taps, best_delay, all_float = min(results, key=lambda r: r[0])
    if args.breakdown and whole:
        breakdown(whole, header, best_taps, best_delay)
    if args.widths and whole:
        width_breakdown(whole, header)

    if args.sectors:
        with open(args.sectors, "w") as handle:
            for number, sector in enumerate(sectors):
                fixed_at = wrong_positions(sector, sector.fixed)
                record_at = float_positions["record SNR"][number]
                design_at = float_positions["design SNR"][number]
                handle.write(f"sector {sector.index} fixed {len(fixed_at)} float {len(record_at)}"
                             f" design {len(design_at)} | fixed {len(fixed_at)} at {positions_text(fixed_at)},"
                             f" float {len(record_at)} at {positions_text(record_at)} (taps at {snr:g} dB),"
                             f" {len(design_at)} at {positions_text(design_at)} (taps at {design_snr:g} dB)\n")

    written = sum(len(s.data) for s in sectors)
    short_written = sum(len(s.data) for s in short)
    short_delivered = sum(delivered(s) for s in short)
    shifted_bits = sum(delivered(s) for s in shifted)
    failed_errors = sum(wrong(s, s.fixed) for s in short + shifted)
    sectors_line = (f"SECTORS {len(sectors)} failed {len(short) + len(shifted)} short {len(short)}"
                    f" short_written {short_written} short_delivered {short_delivered}"
                    f" false_mark {len(shifted)} false_mark_bits {shifted_bits}"
                    f" failed_errors {failed_errors} written {written} delivered {all_bits}"
                    f" all_fixed {all_fixed} all_float {all_float}")
    print(sectors_line)
    if bits == 0:
        passed = False
        rule = "no data bit delivered"
        ratio_text = "none"
    elif float_errors > 0:
        ratio = fixed_errors / float_errors
        passed = ratio <= RATIO_LIMIT
        rule = f"ratio limit {RATIO_LIMIT}"
        ratio_text = f"{ratio:.3f}"
    else:
        allowed = math.floor(RATIO_LIMIT * 1)
        passed = fixed_errors <= allowed
        rule = f"no float error, bound of a one-error reference: fixed at most {allowed}"
        ratio_text = "inf" if fixed_errors else "0"
    line = f"BER fixed {fixed_errors}/{bits} float {float_errors}/{bits} ratio {ratio_text}"
    verdict = f"{'PASS' if passed else 'FAIL'} ({rule})"
    print(line)
    print(verdict)
    if args.result:
        with open(args.result, "w") as handle:
            handle.write(line + "\n" + verdict + "\n" + sectors_line + "\n")
    return 0 if passed else 1


if __name__ == "__main__":
    sys.exit(main())
