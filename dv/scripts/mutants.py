#!/usr/bin/env python3
# =============================================================================
# mutants.py : draw and run one-line RTL faults
# =============================================================================
"""Draws mutant lines with shuf and runs each mutant against its test.

draw  adds rows to dv/mutants/mutants.tsv, half on control lines and half on
      datapath lines, each with a fault from a fixed operator list. With
      --only the lines are drawn from the named folders or files alone, and
      with --limits only from ordering comparisons, each moved by one.
apply writes a copy of the tree with one row applied, for an equivalence proof.
check lists the rows whose line is no longer in its file.
run   applies each enabled row to a copy of the tree, builds the row's bench
      and runs its test. A failing test kills the mutant. A build error or a
      wall-clock time-out is not a kill. A row whose bench is "formal" names a
      make target that applies the row itself: it proves the row equivalent
      when the note says "equivalent:", and otherwise it passes only when its
      check fails on the mutant. The output of each row is kept in m<id>.log
      in the build folder.
"""

import argparse
import concurrent.futures
import csv
import os
import random
import re
import shutil
import subprocess
import sys

TABLE = "dv/mutants/mutants.tsv"
ENABLED = "dv/mutants/enabled.txt"
FIELDS = ["id", "unit", "kind", "file", "line", "old", "new", "bench", "test", "seed", "note"]

# unit folder -> bench and test that should catch a fault there
UNIT_TESTS = {
    "frontend": ("tb_top", "preset_zones", "1"),
    "timing": ("tb_top", "loop_response", "1"),
    "interp": ("tb_interp", "random_positions", "1"),
    "eq": ("tb_top", "preset_zones", "1"),
    "det": ("tb_det", "noisy_vs_model", "1"),
    "seq": ("tb_top", "sync_window", "1"),
    "regs": ("tb_top", "regs_basic", "1"),
    "common": ("tb_top", "preset_zones", "1"),
    "servo": ("tb_servo", "random_windows", "1"),
}

# files whose unit test does not exercise them
FILE_TESTS = {
    "rtl/eq/nrc_eq_adapt.sv": ("tb_top", "lms_converge", "1"),
    "rtl/frontend/nrc_delay_line.sv": ("tb_top", "delay_change", "1"),
    "rtl/seq/nrc_correlator.sv": ("tb_top", "loop_response", "1"),
    "rtl/seq/nrc_acq_fit.sv": ("tb_top", "loop_response", "1"),
    "rtl/seq/nrc_acq_slot.sv": ("tb_top", "loss_of_lock", "1"),
}

# fixed operator list: (name, pattern, replacement)
OPERATORS = [
    ("eq-to-ne", r"==", "!="),
    ("ne-to-eq", r"!=", "=="),
    ("and-to-or", r"&&", "||"),
    ("or-to-and", r"\|\|", "&&"),
    ("lt-to-le", r"(?<![<>=!])<(?![<=])", "<="),
    ("gt-to-ge", r"(?<![<>=!-])>(?![>=])", ">="),
    ("ge-to-gt", r">=", ">"),
    ("le-to-lt", r"<=", "<"),
    ("plus-to-minus", r"(?<![+])\+(?![+:])", "-"),
    ("minus-to-plus", r"(?<![-:\[])-(?![-:>])", "+"),
    ("one-to-zero", r"1'b1", "1'b0"),
    ("zero-to-one", r"1'b0", "1'b1"),
    ("ashift-to-lshift", r">>>", ">>"),
    ("xor-to-or", r"(?<!\^)\^(?!\^)", "|"),
    ("not-removed", r"!(?!=)", ""),
]

CONTROL_WORDS = re.compile(
    r"(\bif\s*\(|\bcase\b|valid|ready|count|state|ptr|full|empty|busy|last|sop|start|"
    r"end_|armed|hold|req|ack|done|keep|pending|slot|pop|push|emit|load)",
    re.IGNORECASE,
)
SKIP = re.compile(
    r"^\s*(//|`|\.|module|endmodule|input|output|logic|localparam|parameter|typedef|import|"
    r"begin|end\b|end$|else\s*$|default|generate|endgenerate|for\s*\(|genvar)"
    r"|rst_ni|rst_n\b"
)
STATEMENT = re.compile(r"(<=|[^=!<>]=[^=]|\bif\s*\(|\breturn\b|\?)")

# comparisons whose fault moves a limit by one
LIMIT_OPERATORS = ("lt-to-le", "le-to-lt", "gt-to-ge", "ge-to-gt")


def rtl_files():
    files = []
    for root, _, names in os.walk("rtl"):
        for name in sorted(names):
            path = os.path.join(root, name)
            if not name.endswith(".sv") or name in ("nrc_pkg.sv",) or "coef_pkg" in name:
                continue
            files.append(path)
    return sorted(files)


def candidates(only=None, limits=False):
    control, data = [], []
    for path in rtl_files():
        if only and not any(path == o.rstrip("/") or path.startswith(o.rstrip("/") + "/")
                            for o in only):
            continue
        unit = path.split(os.sep)[1] if path.count(os.sep) > 1 else "top"
        if unit not in UNIT_TESTS:
            continue
        macro_depth = 0
        with open(path) as handle:
            for number, text in enumerate(handle, 1):
                stripped = text.strip()
                # assertion macros can run over several lines
                if "NRC_" in stripped or macro_depth > 0:
                    macro_depth += stripped.count("(") - stripped.count(")")
                    continue
                if not stripped or SKIP.search(stripped) or not STATEMENT.search(stripped):
                    continue
                allowed = LIMIT_OPERATORS if limits else None
                if not any(matches_of(op[0], op[1], stripped) for op in OPERATORS
                           if allowed is None or op[0] in allowed):
                    continue
                entry = f"{path}\t{number}"
                (control if CONTROL_WORDS.search(stripped) else data).append(entry)
    return control, data


def shuf(lines, count):
    result = subprocess.run(["shuf", "-n", str(count)], input="\n".join(lines) + "\n",
                            capture_output=True, text=True, check=True)
    return [l for l in result.stdout.splitlines() if l]


def read_table():
    if not os.path.exists(TABLE):
        return []
    with open(TABLE) as handle:
        return list(csv.DictReader(handle, delimiter="\t"))


def write_table(rows):
    with open(TABLE, "w", newline="") as handle:
        writer = csv.DictWriter(handle, FIELDS, delimiter="\t", lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)


def comparison(text, match):
    # A "<=" is a comparison inside parentheses, after a blocking "=", or in
    # a continuous assignment or return; otherwise it is a nonblocking write.
    before = text[:match.start()]
    if match.group(0) != "<=":
        return True
    return (before.count("(") > before.count(")") or re.search(r"[^=!<>]=[^=]", before)
            or re.match(r"\s*(assign|return)\b", before) is not None)


def matches_of(name, pattern, text):
    found = list(re.finditer(pattern, text))
    if name == "le-to-lt":
        found = [m for m in found if comparison(text, m)]
    return found


def mutate(text, rng, allowed=None):
    options = [op for op in OPERATORS if matches_of(op[0], op[1], text)
               and (allowed is None or op[0] in allowed)]
    rng.shuffle(options)
    for name, pattern, replacement in options:
        matches = matches_of(name, pattern, text)
        match = matches[rng.randrange(len(matches))]
        new = text[:match.start()] + replacement + text[match.end():]
        if new != text:
            return name, new
    return None, None


def draw(args):
    rows = read_table()
    taken = {(r["file"], r["old"]) for r in rows}
    control, data = candidates(args.only, args.limits)
    allowed = LIMIT_OPERATORS if args.limits else None
    rng = random.Random()
    next_id = max([int(r["id"]) for r in rows] + [0]) + 1
    for kind, pool, count in (("control", control, args.count // 2),
                              ("data", data, args.count - args.count // 2)):
        for entry in shuf(pool, count * 3):
            if count == 0:
                break
            path, number = entry.split("\t")
            with open(path) as handle:
                text = handle.readlines()[int(number) - 1].strip()
            if (path, text) in taken:
                continue
            name, new = mutate(text, rng, allowed)
            if new is None:
                continue
            unit = path.split(os.sep)[1]
            bench, test, seed = FILE_TESTS.get(path, UNIT_TESTS[unit])
            rows.append(dict(id=str(next_id), unit=unit, kind=kind, file=path, line=number,
                             old=text, new=new, bench=bench, test=test, seed=seed, note=name))
            taken.add((path, text))
            next_id += 1
            count -= 1
    write_table(rows)
    print(f"{len(rows)} rows in {TABLE}")


def locate(path, row):
    with open(path) as handle:
        lines = handle.readlines()
    hits = [i for i, l in enumerate(lines) if l.strip() == row["old"]]
    if not hits:
        return lines, None
    target = int(row["line"]) - 1
    return lines, min(hits, key=lambda i: abs(i - target))


def make_copy(row, work):
    shutil.rmtree(work, ignore_errors=True)
    os.makedirs(work)
    for item in ("rtl", "dv", "sw", "Makefile"):
        if os.path.isdir(item):
            shutil.copytree(item, os.path.join(work, item))
        elif os.path.exists(item):
            shutil.copy(item, os.path.join(work, item))
    path = os.path.join(work, row["file"])
    lines, index = locate(path, row)
    if index is None:
        return False
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    with open(path, "w") as handle:
        handle.writelines(lines)
    return True


def run_formal(row, build):
    work = os.path.join(build, f"m{row['id']}")
    shutil.rmtree(work, ignore_errors=True)
    try:
        result = subprocess.run(["make", "--no-print-directory", f"BUILD={work}", row["test"]],
                                capture_output=True, text=True, timeout=2400)
    except subprocess.TimeoutExpired:
        return row, "timeout"
    with open(os.path.join(build, f"m{row['id']}.log"), "w") as handle:
        handle.write(result.stdout + result.stderr)
    if result.returncode != 0:
        return row, "check failed"
    shutil.rmtree(work, ignore_errors=True)
    return row, "proved" if "equivalent:" in row["note"] else "killed"


def run_row(row, build, makefile_jobs):
    if row["bench"] == "formal":
        return run_formal(row, build)
    work = os.path.join(build, f"m{row['id']}")
    if not make_copy(row, work):
        return row, "line gone"
    # Mutant benches build without C++ optimization, which halves the build
    # time of these short runs.
    build_cmd = ["make", "-C", work, "BUILD=build", f"JOBS={makefile_jobs}", "OPT=-O0",
                 row["bench"]]
    # Most generated files are the same in every row, so a compiler cache
    # shared by the rows skips most of each build.
    env = dict(os.environ)
    if shutil.which("ccache"):
        env.update(OBJCACHE="ccache", CCACHE_DIR=os.path.join(build, "ccache"),
                   CCACHE_NOHASHDIR="1", CCACHE_BASEDIR=build)
    if subprocess.run(build_cmd, capture_output=True, env=env).returncode != 0:
        return row, "no build"
    binary = os.path.join(work, "build", "sim", row["bench"], "V" + row["bench"])
    try:
        result = subprocess.run([binary, f"+test={row['test']}", f"+seed={row['seed']}"],
                                capture_output=True, text=True, timeout=2400, cwd=work)
    except subprocess.TimeoutExpired:
        return row, "timeout"
    with open(os.path.join(build, f"m{row['id']}.log"), "w") as handle:
        handle.write(result.stdout + result.stderr)
    passed = result.returncode == 0 and f"TEST PASSED {row['test']}" in result.stdout
    shutil.rmtree(work, ignore_errors=True)
    return row, "survived" if passed else "killed"


def run(args):
    rows = read_table()
    if not rows:
        print("mutant table is empty")
        return 1
    enabled = set()
    if os.path.exists(ENABLED):
        with open(ENABLED) as handle:
            enabled = {l.split("#")[0].strip() for l in handle if l.split("#")[0].strip()}
    if args.rows:
        rows = [r for r in rows if r["id"] in args.rows]
    selected = [r for r in rows if r["unit"] in enabled]
    skipped = len(rows) - len(selected)
    os.makedirs(args.build, exist_ok=True)
    counts = dict(killed=0, formal=0, proved=0, waived=0, known=0, survived=0, errors=0)
    # One make job a row and one row a job keep the cores busy through the
    # serial parts of each row, which are verilation, linking and the test.
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        for row, outcome in pool.map(lambda r: run_row(r, os.path.abspath(args.build), 1), selected):
            tag = f"mutant {row['id']} {row['unit']} {row['file']}:{row['line']}"
            proof = "equivalent:" in row["note"]
            if outcome == "proved" and proof:
                counts["proved"] += 1
                print(f"PROVED   {tag} by make {row['test']}")
            elif outcome == "killed" and row["bench"] == "formal":
                counts["formal"] += 1
                print(f"KILLED   {tag} by make {row['test']}")
            elif outcome == "killed":
                counts["killed"] += 1
                print(f"KILLED   {tag} by {row['bench']} {row['test']} {row['seed']}")
            elif outcome == "survived" and "known:" in row["note"]:
                counts["known"] += 1
                print(f"KNOWN    {tag} ({row['note']})")
            elif outcome == "survived" and "waived:" in row["note"]:
                counts["waived"] += 1
                print(f"WAIVED   {tag} ({row['note']})")
            elif outcome == "survived":
                counts["survived"] += 1
                print(f"SURVIVED {tag}: '{row['old']}' -> '{row['new']}'")
            else:
                counts["errors"] += 1
                print(f"ERROR    {tag}: {outcome}")
    print(f"mutants: {len(selected)} rows run, {counts['killed']} killed by tests, "
          f"{counts['formal']} killed by formal checks, {counts['proved']} proved equivalent, "
          f"{counts['waived']} waived, {counts['known']} known survivors, "
          f"{counts['survived']} survived, {counts['errors']} not run or not proved, "
          f"{skipped} in units not yet enabled")
    return 1 if (counts["survived"] or counts["errors"] or not selected) else 0


def check(args):
    gone = 0
    for row in read_table():
        if not os.path.exists(row["file"]) or locate(row["file"], row)[1] is None:
            gone += 1
            print(f"line gone: mutant {row['id']} {row['file']}:{row['line']} '{row['old']}'")
    print(f"{gone} rows whose line is gone")
    return 1 if gone else 0


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)
    draw_parser = sub.add_parser("draw")
    draw_parser.add_argument("--count", type=int, default=30)
    draw_parser.add_argument("--only", nargs="+", help="rtl folders or files to draw from")
    draw_parser.add_argument("--limits", action="store_true",
                             help="ordering comparisons only, each moved by one")
    run_parser = sub.add_parser("run")
    run_parser.add_argument("--build", default="build/mutants")
    run_parser.add_argument("--jobs", type=int, default=os.cpu_count())
    run_parser.add_argument("--rows", nargs="+", help="row ids to run, every row by default")
    sub.add_parser("check")
    apply_parser = sub.add_parser("apply")
    apply_parser.add_argument("id")
    apply_parser.add_argument("folder")
    args = parser.parse_args()
    if args.command == "apply":
        row = {r["id"]: r for r in read_table()}[args.id]
        return 0 if make_copy(row, args.folder) else 1
    if args.command == "check":
        return check(args)
    return draw(args) if args.command == "draw" else run(args)


if __name__ == "__main__":
    sys.exit(main())
