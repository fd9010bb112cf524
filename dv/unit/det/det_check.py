#!/usr/bin/env python3
# =============================================================================
# det_check.py : offline sliding-block detector for tb_det dumps
# =============================================================================
"""Decides a tb_det dump (+dump=<file>) by the detector rules of the interface
specification and lists the bits where the DUT differs."""

import sys

BLOCK = 32
LEAD = 16
STEPS = 24


# =============================================================================
# Dump
# =============================================================================
def read_dump(path):
    with open(path) as handle:
        header = handle.readline().split()
        coef = [int(value) for value in header[1:5]]
        unit = int(header[5])
        mode = int(header[7])
        samples = []
        dut = []
        for line in handle:
            if line.strip():
                sample, bit = line.split()
                samples.append(int(sample))
                dut.append(int(bit))
    return coef, unit, mode, samples, dut


# =============================================================================
# Detector
# =============================================================================
class Detector:
    def __init__(self, coef, unit, samples):
        self.coef = coef
        self.unit = unit
        self.samples = samples

    def sample(self, j):
        return self.samples[j] if 0 <= j < len(self.samples) else 0

    # bits are newest first: b[j], b[j-1], b[j-2], b[j-3]
    def branch(self, j, bits):
        q = sum(f * (2 * b - 1) for f, b in zip(self.coef, bits))
        return self.unit * q * q - 2 * self.sample(j) * q

    def engine(self, block):
        start = BLOCK * block - LEAD
        metric = [0] * 8
        survivor = [[] for _ in range(8)]
        for step in range(STEPS):
            j = start + 2 * step - 1
            next_metric = [0] * 8
            next_survivor = [None] * 8
            for state in range(8):
                bit_j = state >> 2
                first = (state >> 1) & 1
                second = state & 1
                best = None
                for old in range(8):
                    if old & 1 != bit_j:
                        continue
                    value = (metric[old]
                             + self.branch(j + 1, (first, bit_j, (old >> 1) & 1, old >> 2))
                             + self.branch(j + 2, (second, first, bit_j, (old >> 1) & 1)))
                    if best is None or value < best:
                        best = value
                        chosen = old
                next_metric[state] = best
                next_survivor[state] = survivor[chosen] + [first, second]
            metric = next_metric
            survivor = next_survivor
        return metric, survivor

    def decide(self):
        blocks = max(0, (len(self.samples) - BLOCK) // BLOCK)
        engines = [self.engine(k) for k in range(blocks + 1)]
        nrz = []
        previous = 0
        for k in range(blocks):
            metric, survivor = engines[k]
            next_metric, next_survivor = engines[k + 1]
            lowest = min(next_metric)
            ends = sorted({end_state(next_survivor[s]) for s in range(8) if next_metric[s] == lowest})
            best = min(metric[e] for e in ends)
            ends = [e for e in ends if metric[e] == best]
            joined = [e for e in ends if end_state(survivor[e]) == previous]
            chosen = min(joined) if joined else min(ends)
            nrz += survivor[chosen][LEAD:]
            previous = chosen
        return nrz


def end_state(bits):
    return 4 * bits[13] + 2 * bits[14] + bits[15]


def postcode(nrz, mode):
    span = mode if mode in (1, 2) else 0
    return [b ^ (nrz[j - span] if span and j >= span else 0) for j, b in enumerate(nrz)]


# =============================================================================
# Main
# =============================================================================
def main():
    status = 0
    for path in sys.argv[1:]:
        coef, unit, mode, samples, dut = read_dump(path)
        decided = postcode(Detector(coef, unit, samples).decide(), mode)
        delivered = [bit for bit in dut if bit >= 0]
        differ = [j for j, bit in enumerate(delivered) if j >= len(decided) or bit != decided[j]]
        print(f"{path}: {len(decided)} bits decided, {len(delivered)} from the DUT, "
              f"{len(differ)} differ, first {differ[:5]}")
        if differ or len(delivered) != len(decided):
            status = 1
    return status


if __name__ == "__main__":
    sys.exit(main())
