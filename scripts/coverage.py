#!/usr/bin/env python3
# ============================================================================
# coverage.py  Line, branch and cover-point coverage of the suite
# ============================================================================
"""Usage: coverage.py [BUILD_DIR]

Runs every top-level test of the suite on the instrumented test builds in
BUILD_DIR (default $BUILD/test/top, shared with make test), merges the
coverage databases across tests and builds, and reports line and branch
coverage of rtl/ per unit and the hit count of every cover point. Exits
non-zero when a unit is below its target, a cover point is never hit, or a
test cannot run.
"""
import os
import re
import subprocess
import sys
from collections import defaultdict
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

root = Path(__file__).resolve().parent.parent
build = Path(os.environ.get("BUILD", root / "build")).resolve()
exclusions_file = root / "dv/coverage/exclusions.tsv"

LINE_TARGET = 90.0
BRANCH_TARGET = 90.0
HOLES_SHOWN = 8


# ----------------------------------------------------------------------------
# Suite and builds
# ----------------------------------------------------------------------------

def suite_tests():
    """The default suite of the top-level runner, as test@combo specs."""
    text = (root / "dv/tb/run.sh").read_text()
    specs = []
    for name in ("full_tests", "smoke_tests"):
        m = re.search(rf'^{name}="([^"]*)"', text, re.M)
        if not m:
            sys.exit(f"coverage: no {name} list in dv/tb/run.sh")
        specs += m.group(1).split()
    return [s if "@" in s else s + "@111" for s in specs]


def ensure_builds(tb_dir, specs):
    """Builds every combination that has no binary yet, through the runner."""
    first = {}
    for spec in specs:
        first.setdefault(spec.split("@")[1], spec)
    missing = [spec for combo, spec in first.items()
               if not (tb_dir / f"tb_{combo}" / "tb").exists()]
    if missing:
        print(f"coverage: building {' '.join(sorted(s.split('@')[1] for s in missing))}")
        subprocess.run(["bash", "dv/tb/run.sh", str(tb_dir)] + missing, cwd=root)
    for combo in first:
        if not (tb_dir / f"tb_{combo}" / "tb").exists():
            sys.exit(f"coverage: build {combo} failed")


def run_test(tb_dir, out_dir, spec):
    name, combo = spec.split("@")
    data = out_dir / f"{name}@{combo}.dat"
    data.unlink(missing_ok=True)
    log = out_dir / f"{name}@{combo}.log"
    with open(log, "w") as handle:
        status = subprocess.run(
            ["timeout", os.environ.get("TEST_TIMEOUT", "300"), str(tb_dir / f"tb_{combo}" / "tb"),
             f"+TEST={name}", f"+verilator+coverage+file+{data}"],
            cwd=root, stdout=handle, stderr=subprocess.STDOUT).returncode
    verdict = "no verdict"
    for line in log.read_text(errors="replace").splitlines():
        if line.startswith(f"TEST {name} "):
            verdict = line.split()[2]
    return spec, status, verdict, data.exists()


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
    rows = []
    if not exclusions_file.exists():
        return rows
    for raw in exclusions_file.read_text().splitlines():
        if not raw.strip() or raw.startswith("#"):
            continue
        path, span, reason = raw.split("\t", 2)
        rows.append((path, parse_lines(span), reason.strip()))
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
    tb_dir = Path(sys.argv[1]).resolve() if len(sys.argv) > 1 else build / "test/top"
    out_dir = build / "coverage"
    out_dir.mkdir(parents=True, exist_ok=True)
    specs = suite_tests()
    ensure_builds(tb_dir, specs)

    workers = int(os.environ.get("COVERAGE_JOBS", str(os.cpu_count() or 2)))
    with ThreadPoolExecutor(max_workers=workers) as pool:
        runs = list(pool.map(lambda s: run_test(tb_dir, out_dir, s), specs))
    failed = False
    for spec, status, verdict, written in runs:
        if not written:
            print(f"coverage: {spec} wrote no coverage (exit {status}, {verdict})")
            failed = True
        elif verdict != "PASS":
            print(f"coverage: {spec} ran but did not pass ({verdict}); its counts are kept")
    files = [out_dir / f"{s}.dat" for s, _, _, w in runs if w]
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
    report = ["Coverage of rtl/ by unit, merged over every test and build", "",
              f"{'unit':8} {'lines':>15} {'%':>6}   {'branches':>15} {'%':>6}"]
    holes = []
    for unit in units:
        lines = {k: v for k, v in line_hits.items() if k[0].split("/")[1] == unit}
        arms = {k: v for k, v in branch.items() if k[0].split("/")[1] == unit}
        line_cov = 100.0 * sum(1 for v in lines.values() if v) / max(1, len(lines))
        arm_cov = 100.0 * sum(1 for v in arms.values() if v) / max(1, len(arms))
        low = line_cov < LINE_TARGET or (arms and arm_cov < BRANCH_TARGET)
        failed |= bool(low)
        report.append(f"{unit:8} {sum(1 for v in lines.values() if v):>7}/{len(lines):<7} {line_cov:6.1f}   "
                      f"{sum(1 for v in arms.values() if v):>7}/{len(arms):<7} {arm_cov:6.1f}"
                      + ("   below target" if low else ""))
        by_file = defaultdict(set)
        for (path, line), count in lines.items():
            if not count:
                by_file[path].add(line)
        for path, missed in by_file.items():
            holes.append((len(missed), path, missed))

    report += ["", f"Targets: {LINE_TARGET:.0f} % of lines and {BRANCH_TARGET:.0f} % of branches in every unit.",
               "", "Largest holes (file, uncovered lines):"]
    for size, path, missed in sorted(holes, reverse=True)[:HOLES_SHOWN * 3]:
        report.append(f"  {path:32} {size:4}  " + " ".join(ranges(missed)[:12]))

    report += ["", "Cover points (hits):"]
    cover = sorted((k[1], v[0]) for k, v in points.items() if k[0] == "user")
    for name, count in cover:
        report.append(f"  {name:60} {count:>10}" + ("   NEVER HIT" if count == 0 else ""))
    never = [n for n, c in cover if c == 0]
    if not cover:
        report.append("  none found in the databases")
        failed = True
    failed |= bool(never)

    report += ["", "Exclusions:"]
    for path, span, reason in exclusions:
        report.append(f"  {path}:{','.join(ranges(span))}  {reason}")
    if not exclusions:
        report.append("  none")

    summary = (f"coverage: {sum(1 for u in report if u.endswith('below target'))} of {len(units)} units "
               f"below target, {len(never)} of {len(cover)} cover points never hit")
    report += ["", summary]
    (out_dir / "report.txt").write_text("\n".join(report) + "\n")
    print("\n".join(report))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
