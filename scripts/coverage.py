#!/usr/bin/env python3
# ============================================================================
# coverage.py  Line, branch and cover-point coverage of the suite
# ============================================================================
"""Usage: coverage.py [BUILD_DIR] [COMBO...]

Collects the coverage databases of every top-level test that make test runs
(the default suite of dv/tb/run.sh, seed tests included) on every build, or
on the builds named (or listed in COVERAGE_COMBOS), from BUILD_DIR (default $BUILD/test/top, shared with make
test). A database that make test left behind is reused when it is newer than
its test binary and the binary is up to date; every other test is run through
dv/tb/run.sh, which rebuilds a stale binary first. The databases are merged
across tests and builds, and one table gives line and branch coverage of rtl/
per unit and the hit count of every cover point. The uncovered lines and the
exclusions go to $BUILD/coverage/report.txt. Exits non-zero when a unit is
below its target, a cover point is never hit, or a test wrote no database.
"""
import os
import re
import subprocess
import sys
import time
from collections import defaultdict
from pathlib import Path

root = Path(__file__).resolve().parent.parent
build = Path(os.environ.get("BUILD", root / "build")).resolve()
exclusions_file = root / "dv/coverage/exclusions.tsv"

LINE_TARGET = 90.0
BRANCH_TARGET = 90.0
ALL_COMBOS = ["111", "110", "101", "100", "011", "010", "001", "000"]
SOURCE_DIRS = ["rtl", "dv/tb", "dv/model", "dv/checkers"]


# ----------------------------------------------------------------------------
# Suite and builds
# ----------------------------------------------------------------------------

def suite_runs(combos):
    """Test name and build of every run of the runner's default suite on the builds given."""
    listing = subprocess.run(["bash", "dv/tb/run.sh", "--list"], cwd=root, stdout=subprocess.PIPE,
                             text=True)
    runs = []
    for spec in listing.stdout.split():
        name, _, combo = spec.partition("@")
        if (combo or "111") in combos:
            runs.append((name, combo or "111"))
    if listing.returncode != 0 or not runs:
        sys.exit("coverage: dv/tb/run.sh --list gave no tests")
    return runs


def binary_current(tb_dir, combo):
    """The runner's own rule: a binary is reused when no source is newer."""
    binary = tb_dir / f"tb_{combo}" / "tb"
    if not binary.exists():
        return False
    stamp = binary.stat().st_mtime
    for folder in SOURCE_DIRS:
        for path in (root / folder).rglob("*"):
            if path.is_file() and path.stat().st_mtime > stamp:
                return False
    return True


def label(name, combo):
    return name if combo == "111" else f"{name}@{combo}"


def data_file(tb_dir, name, combo):
    return tb_dir / f"tb_{combo}" / f"{name}.dat"


def log_verdict(tb_dir, name, combo):
    log = tb_dir / f"tb_{combo}" / f"{name}.log"
    verdict = "no verdict"
    if log.exists():
        for line in log.read_text(errors="replace").splitlines():
            if line.startswith(f"TEST {name.split('+')[0]} "):
                verdict = line.split()[2]
    return verdict


def collect(tb_dir, combos):
    """Databases of every run of the suite, running only what is missing."""
    suite = suite_runs(combos)
    current = {combo: binary_current(tb_dir, combo) for combo in combos}
    stale = []
    for name, combo in suite:
        binary = tb_dir / f"tb_{combo}" / "tb"
        data = data_file(tb_dir, name, combo)
        if not (current[combo] and data.exists() and data.stat().st_mtime > binary.stat().st_mtime):
            stale.append((name, combo))
    reused = len(suite) - len(stale)
    print(f"coverage: {reused} databases reused, {len(stale)} tests to run")

    verdicts = {}
    if stale:
        for name, combo in stale:
            data_file(tb_dir, name, combo).unlink(missing_ok=True)
        specs = [label(n, c) for n, c in stale]
        run = subprocess.run(["bash", "dv/tb/run.sh", str(tb_dir)] + specs, cwd=root,
                             stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
        for line in run.stdout.splitlines():
            print(f"  {line}")
            fields = line.split()
            if len(fields) >= 3 and fields[0] == "TEST":
                verdicts[fields[1]] = fields[2]

    runs = []
    for name, combo in suite:
        spec = label(name, combo)
        verdict = verdicts.get(spec) or log_verdict(tb_dir, name, combo)
        runs.append((spec, verdict, data_file(tb_dir, name, combo)))
    return runs


# ----------------------------------------------------------------------------
# Coverage database
# ----------------------------------------------------------------------------

def parse_lines(span):
    lines = set()
    for part in span.split(","):
        if "-" in part:
            low, high = part.split("-")
            lines.update(range(int(low), int(high) + 1))
        elif part:
            lines.add(int(part))
    return lines


def read_points(files):
    """Counts by point, summed over instances, tests and builds."""
    points = {}
    for path in files:
        for raw in path.read_text(errors="replace").splitlines():
            if not raw.startswith("C '"):
                continue
            body, count = raw[3:].rsplit("' ", 1)
            fields = dict(item.split("\x02", 1) for item in body.split("\x01") if "\x02" in item)
            kind = fields.get("t", "")
            if kind == "user":
                hier = fields.get("h", "")
                key = ("user", re.sub(r"^wd_tb_top\.", "", hier), "", "")
                lines = set()
            elif kind == "line":
                key = ("line", fields.get("f", ""), fields.get("l", "0") + ":" + fields.get("n", "0"),
                       fields.get("o", ""))
                lines = parse_lines(fields.get("S", fields.get("l", "")))
            else:
                continue
            entry = points.setdefault(key, [0, lines])
            entry[0] += int(count)
    return points


def read_exclusions():
    """Rows of file, lines and reason. Each row names the text of its first line,
    so that an exclusion left behind by an edit of the RTL stops the run."""
    rows = []
    if not exclusions_file.exists():
        return rows
    for raw in exclusions_file.read_text().splitlines():
        if not raw.strip() or raw.startswith("#"):
            continue
        fields = raw.split("\t", 3)
        if len(fields) != 4 or not fields[3].strip():
            sys.exit(f"coverage: exclusion without text or reason: {raw}")
        path, span, text, reason = fields
        lines = parse_lines(span)
        source = (root / path).read_text().splitlines() if (root / path).exists() else []
        if min(lines) > len(source) or source[min(lines) - 1].strip() != text.strip():
            sys.exit(f"coverage: exclusion {path}:{span} no longer matches its line ({text.strip()})")
        rows.append((path, lines, reason.strip()))
    return rows


def excluded(rows, path, line):
    return any(path == p and line in span for p, span, _ in rows)


def ranges(numbers):
    numbers = sorted(numbers)
    out = []
    for n in numbers:
        if out and n == out[-1][1] + 1:
            out[-1][1] = n
        else:
            out.append([n, n])
    return [f"{a}" if a == b else f"{a}-{b}" for a, b in out]


# ----------------------------------------------------------------------------
# Report
# ----------------------------------------------------------------------------

def main():
    started = time.time()
    args = sys.argv[1:]
    tb_dir = build / "test/top"
    if args and not re.fullmatch(r"[01]{3}", args[0]):
        tb_dir = Path(args.pop(0)).resolve()
    combos = args or os.environ.get("COVERAGE_COMBOS", " ".join(ALL_COMBOS)).split()
    for combo in combos:
        if combo not in ALL_COMBOS:
            sys.exit(f"coverage: unknown build {combo}")
    out_dir = build / "coverage"
    out_dir.mkdir(parents=True, exist_ok=True)
    runs = collect(tb_dir, combos)

    failed = False
    for spec, verdict, data in runs:
        if not data.exists():
            print(f"coverage: {spec} wrote no coverage ({verdict})")
            failed = True
        elif verdict != "PASS":
            print(f"coverage: {spec} ran but did not pass ({verdict}), its counts are kept")
    files = [data for _, _, data in runs if data.exists()]
    points = read_points(files)
    exclusions = read_exclusions()

    # Lines and branches of rtl/ by unit
    line_hits = defaultdict(int)
    branch = {}
    for key, (count, lines) in points.items():
        if key[0] != "line" or not key[1].startswith("rtl/"):
            continue
        path = key[1]
        for line in lines:
            if not excluded(exclusions, path, line):
                line_hits[(path, line)] = max(line_hits[(path, line)], count)
        if key[3] != "block" and not excluded(exclusions, path, int(key[2].split(":")[0])):
            branch[(path, key[2], key[3])] = count

    units = sorted({p.split("/")[1] for p, _ in line_hits} | {p.split("/")[1] for p, _, _ in branch})
    cover = sorted((k[1], v[0]) for k, v in points.items() if k[0] == "user")
    never = [n for n, c in cover if c == 0]
    if not cover:
        failed = True

    # One table: every unit's lines and branches, then every cover point
    width = max([40] + [len(n) for n, _ in cover])
    rule = f"{'-' * width}  {'-' * 15}  {'-' * 6}  {'-' * 6}  {'-' * 6}"
    table = [f"Coverage of rtl/ and cover points, merged over {len(files)} runs of builds {' '.join(combos)}",
             "", f"{'Item':{width}}  {'Covered':>15}  {'%':>6}  {'Target':>6}  Result", rule]
    below = 0
    holes = []
    for unit in units:
        lines = {k: v for k, v in line_hits.items() if k[0].split("/")[1] == unit}
        arms = {k: v for k, v in branch.items() if k[0].split("/")[1] == unit}
        for kind, counts, target in (("lines", lines, LINE_TARGET), ("branches", arms, BRANCH_TARGET)):
            hit = sum(1 for v in counts.values() if v)
            if not counts:
                table.append(f"{unit + ' ' + kind:{width}}  {'0/0':>15}  {'none':>6}  {target:5.0f}%  pass")
                continue
            percent = 100.0 * hit / len(counts)
            low = percent < target
            below += low
            table.append(f"{unit + ' ' + kind:{width}}  {f'{hit}/{len(counts)}':>15}  {percent:6.1f}  "
                         f"{target:5.0f}%  {'FAIL' if low else 'pass'}")
        by_file = defaultdict(set)
        for (path, line), count in lines.items():
            if not count:
                by_file[path].add(line)
        for (path, point, _), count in arms.items():
            if not count:
                by_file[path].add(int(point.split(":")[0]))
        for path, missed in by_file.items():
            holes.append((len(missed), path, missed))
    failed |= below > 0
    table.append(rule)
    for name, count in cover:
        table.append(f"{name:{width}}  {f'{count} hits':>15}  {'':>6}  {1:>6}  {'FAIL' if count == 0 else 'pass'}")
    if not cover:
        table.append(f"{'cover points':{width}}  {'none found':>15}  {'':>6}  {'':>6}  FAIL")
    failed |= bool(never)
    table.append(rule)

    summary = [f"coverage: {below} unit figures below target, {len(never)} of {len(cover)} cover points "
               f"never hit, {time.time() - started:.0f} s",
               f"coverage: uncovered lines and branches and the exclusions are in {out_dir / 'report.txt'}"]

    # Uncovered lines and branch points by file, and the exclusions, for the report file
    detail = ["", "Uncovered lines and branch points (file, count, lines):"]
    for size, path, missed in sorted(holes, reverse=True):
        detail.append(f"  {path:32} {size:4}  " + " ".join(ranges(missed)))
    detail += ["", "Exclusions:"]
    for path, span, reason in exclusions:
        detail.append(f"  {path}:{','.join(ranges(span))}  {reason}")
    if not exclusions:
        detail.append("  none")

    (out_dir / "report.txt").write_text("\n".join(table + detail + [""] + summary) + "\n")
    print("\n".join(table + summary))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
