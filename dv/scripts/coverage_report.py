#!/usr/bin/env python3
# =============================================================================
# coverage_report.py : RTL coverage table from merged Verilator data
# =============================================================================

import argparse
import collections
import re
import sys

POINT = re.compile(r"^C '(.*)' (\d+)$")
WAIVER = re.compile(
    r"^(rtl/\S+)\s+(function|cover|marker)\s+([\w,]+)(?:\s+([a-z_]+))?\s*:\s*(\S.*)$"
)


def unit_of(path):
    parts = path.split("/")
    return parts[1] if len(parts) > 2 else "top"


def span_lines(text, first):
    lines = set()
    for part in (text or str(first)).split(","):
        low, _, high = part.partition("-")
        lines.update(range(int(low), int(high or low) + 1))
    return lines


def read_points(path):
    # Sum every point over its instances, so a block counts as hit when any
    # instance of its module reached it.
    points = collections.defaultdict(int)
    spans = {}
    with open(path, encoding="latin-1") as handle:
        header = handle.readline()
        if not header.startswith("# SystemC::Coverage"):
            raise ValueError(f"{path}: not a Verilator coverage file")
        for number, line in enumerate(handle, 2):
            line = line.rstrip("\n")
            if not line or line.startswith("#"):
                continue
            match = POINT.match(line)
            if not match:
                raise ValueError(f"{path}:{number}: unreadable point")
            fields = dict(
                item.split("\x02", 1) for item in match.group(1).split("\x01") if item
            )
            source = fields.get("f", "")
            if not source.startswith("rtl/"):
                continue
            kind = fields.get("t") or fields.get("page", "").split("/")[0].removeprefix("v_")
            key = (source, int(fields["l"]), fields.get("n", ""), kind, fields.get("o", ""))
            points[key] += int(match.group(2))
            spans[key] = span_lines(fields.get("S"), fields["l"])
    return points, spans


def scope_lines(source, kind, name):
    # Lines of one named scope in the RTL file, or a reason why it is not there
    try:
        with open(source) as handle:
            text = handle.read().splitlines()
    except OSError as error:
        return None, str(error)
    if kind == "function":
        opening = re.compile(rf"^\s*function\b.*\b{name}\s*\(")
        closing = re.compile(r"^\s*endfunction\b")
    elif kind == "cover":
        opening = re.compile(rf"(`NRC_COVER\(\s*{name}\b|\b{name}\s*:\s*cover\b)")
        closing = None
    else:
        opening = re.compile(rf"^\s*//\s*waiver\s+{name}\s+begin\s*$")
        closing = re.compile(rf"^\s*//\s*waiver\s+{name}\s+end\s*$")
    starts = [n for n, line in enumerate(text, 1) if opening.search(line)]
    if len(starts) != 1:
        return None, f"{kind} {name} found {len(starts)} times in {source}"
    first = starts[0]
    if closing is None:
        return range(first, first + 1), ""
    ends = [n for n, line in enumerate(text[first:], first + 1) if closing.search(line)]
    if not ends:
        return None, f"{kind} {name} has no end in {source}"
    if kind == "marker":
        return range(first + 1, ends[0]), ""
    return range(first, ends[0] + 1), ""


def read_waivers(path):
    # Each waiver names functions, cover points or marker pairs, resolved here
    # to line ranges so that edits above them do not move the waived lines
    waivers = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            match = WAIVER.match(line)
            if not match:
                expected = "rtl/file function|cover|marker names [arm] : reason"
                raise ValueError(f"{path}:{number}: expected '{expected}'")
            source, kind, names, arm, _ = match.groups()
            for name in names.split(","):
                lines, problem = scope_lines(source, kind, name)
                if lines is None:
                    raise ValueError(f"{path}:{number}: unresolved waiver, {problem}")
                label = f"{source} {kind} {name}"
                waivers.append((source, lines.start, lines.stop - 1, arm, label))
    return waivers


def waived(waivers, key):
    source, line, _, _, label = key
    return any(
        source == w[0] and w[1] <= line <= w[2] and w[3] in (None, label) for w in waivers
    )


def ranges(numbers):
    runs = []
    for number in sorted(numbers):
        if runs and number <= runs[-1][1] + 1:
            runs[-1][1] = number
        else:
            runs.append([number, number])
    return runs


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("data")
    parser.add_argument("--waivers", required=True)
    parser.add_argument("--min", type=float, default=90.0)
    parser.add_argument("--uncovered", default="")
    parser.add_argument("--show", type=int, default=3, help="largest gaps shown per unit")
    args = parser.parse_args()

    try:
        points, spans = read_points(args.data)
        waivers = read_waivers(args.waivers)
    except (OSError, ValueError, KeyError) as error:
        print(f"coverage: FAIL, {error}")
        return 1
    if not points:
        print(f"coverage: FAIL, no RTL points in {args.data}")
        return 1

    # A waiver that covers no point of the data is out of date
    stale = []
    for waiver in waivers:
        count = sum(waived([waiver], key) for key in points)
        arm = f" {waiver[3]}" if waiver[3] else ""
        print(f"waiver {waiver[4]}{arm}: lines {waiver[1]}-{waiver[2]}, {count} points")
        if count == 0:
            stale.append(f"{waiver[4]}{arm}")

    # Lines: a source line is hit when every block that holds it was reached
    line_hit = {}
    for key, count in points.items():
        source, line, _, kind, _ = key
        if kind != "line" or waived(waivers, key):
            continue
        for number in spans[key]:
            previous = line_hit.get((source, number), True)
            line_hit[(source, number)] = previous and count > 0

    stats = collections.defaultdict(lambda: [0, 0, 0, 0, 0, 0])
    for (source, _), hit in line_hit.items():
        stats[unit_of(source)][0] += hit
        stats[unit_of(source)][1] += 1
    missed_cover = []
    for key, count in points.items():
        source, line, _, kind, label = key
        if kind == "line" or waived(waivers, key):
            continue
        column = 2 if kind == "branch" else 4
        stats[unit_of(source)][column] += count > 0
        stats[unit_of(source)][column + 1] += 1
        if kind != "branch" and count == 0:
            missed_cover.append(f"{source}:{line} {label}")

    print(f"{'unit':<10} {'lines':^13} {'%':>6} {'branches':^13} {'%':>6} {'cover':^7}")
    total = [0] * 6
    for unit in sorted(stats):
        row = stats[unit]
        total = [a + b for a, b in zip(total, row)]
        print(
            f"{unit:<10} {row[0]:>6}/{row[1]:<6} {percent(row[0], row[1]):>6.1f}"
            f" {row[2]:>6}/{row[3]:<6} {percent(row[2], row[3]):>6.1f} {row[4]:>3}/{row[5]:<3}"
        )
    line_percent = percent(total[0], total[1])
    branch_percent = percent(total[2], total[3])
    print(
        f"{'total':<10} {total[0]:>6}/{total[1]:<6} {line_percent:>6.1f}"
        f" {total[2]:>6}/{total[3]:<6} {branch_percent:>6.1f} {total[4]:>3}/{total[5]:<3}"
    )

    # Uncovered blocks, largest first within each unit
    missed = collections.defaultdict(lambda: collections.defaultdict(set))
    for key, count in points.items():
        source, line, _, kind, label = key
        if count or kind == "user" or waived(waivers, key):
            continue
        for number in spans[key] if kind == "line" else [line]:
            if kind == "branch" or not line_hit[(source, number)]:
                missed[source][number].add(label if kind == "branch" else "block")
    gaps = collections.defaultdict(list)
    for source, numbers in missed.items():
        for low, high in ranges(numbers):
            labels = set().union(*(numbers[n] for n in range(low, high + 1) if n in numbers))
            gaps[unit_of(source)].append((high - low + 1, source, low, high, labels))
    report = []
    for unit in sorted(gaps):
        for size, source, low, high, labels in sorted(
            gaps[unit], key=lambda g: (-g[0], g[1], g[2])
        ):
            where = f"{source}:{low}" + (f"-{high}" if high > low else "")
            report.append(f"{unit:<10} {where:<42} {size:>3}  {','.join(sorted(labels))}")
    if args.uncovered:
        with open(args.uncovered, "w") as handle:
            handle.write("\n".join(report) + "\n")
    print("largest gaps:")
    for unit in sorted(gaps):
        for line in [r for r in report if r.startswith(f"{unit} ")][: args.show]:
            print(f"  {line}")
    for label in missed_cover:
        print(f"cover point never hit: {label}")
    for label in stale:
        print(f"waiver covers no point: {label}")

    failed = line_percent < args.min or branch_percent < args.min or missed_cover or stale
    verdict = "FAIL" if failed else "PASS"
    print(
        f"coverage: {verdict}, lines {line_percent:.1f} %, branches {branch_percent:.1f} %,"
        f" cover points {total[4]}/{total[5]}, minimum {args.min:g} %"
    )
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
