#!/usr/bin/env python3
# ============================================================================
# coverage.py  Line, branch and cover-point coverage of the suite
# ============================================================================
# Usage: coverage.py [BUILD_DIR] [COMBO...]
import os, re, subprocess, sys, time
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
# Suite and databases
# ----------------------------------------------------------------------------

def label(name, combo):
    return name if combo == "111" else f"{name}@{combo}"

def data_file(tb_dir, name, combo):
    return tb_dir / f"tb_{combo}" / f"{name}.dat"

def binary_current(tb_dir, combo):
    # The runner's own rule: a binary is reused when no source is newer
    binary = tb_dir / f"tb_{combo}" / "tb"
    if not binary.exists():
        return False
    stamp = binary.stat().st_mtime
    return not any(path.is_file() and path.stat().st_mtime > stamp
                   for folder in SOURCE_DIRS for path in (root / folder).rglob("*"))

def log_verdict(tb_dir, name, combo):
    log = tb_dir / f"tb_{combo}" / f"{name}.log"
    lines = log.read_text(errors="replace").splitlines() if log.exists() else []
    verdicts = [line.split()[2] for line in lines if line.startswith(f"TEST {name.split('+')[0]} ")]
    return verdicts[-1] if verdicts else "no verdict"

def collect(tb_dir, combos):
    # Every run of the runner's default suite, running only what has no current database
    listing = subprocess.run(["bash", "dv/tb/run.sh", "--list"], cwd=root, stdout=subprocess.PIPE, text=True)
    suite = [(name, combo or "111") for name, _, combo in (spec.partition("@") for spec in listing.stdout.split())
             if (combo or "111") in combos]
    if listing.returncode != 0 or not suite:
        sys.exit("coverage: dv/tb/run.sh --list gave no tests")
    current = {combo: binary_current(tb_dir, combo) for combo in combos}
    stale = [(name, combo) for name, combo in suite
             if not (current[combo] and data_file(tb_dir, name, combo).exists() and
                     data_file(tb_dir, name, combo).stat().st_mtime > (tb_dir / f"tb_{combo}/tb").stat().st_mtime)]
    print(f"coverage: {len(suite) - len(stale)} databases reused, {len(stale)} tests to run")

    verdicts = {}
    if stale:
        for name, combo in stale:
            data_file(tb_dir, name, combo).unlink(missing_ok=True)
        run = subprocess.run(["bash", "dv/tb/run.sh", str(tb_dir)] + [label(n, c) for n, c in stale], cwd=root,
                             stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
        for line in run.stdout.splitlines():
            print(f"  {line}")
            fields = line.split()
            if len(fields) >= 3 and fields[0] == "TEST":
                verdicts[fields[1]] = fields[2]
    return [(label(name, combo), verdicts.get(label(name, combo)) or log_verdict(tb_dir, name, combo),
             data_file(tb_dir, name, combo)) for name, combo in suite]

# ----------------------------------------------------------------------------
# Coverage database and exclusions
# ----------------------------------------------------------------------------

def parse_lines(span):
    lines = set()
    for part in span.split(","):
        low, _, high = part.partition("-")
        lines.update(range(int(low), int(high or low) + 1) if part else ())
    return lines

def read_points(files):
    # Counts by point, summed over instances, tests and builds
    points = {}
    for path in files:
        for raw in path.read_text(errors="replace").splitlines():
            if not raw.startswith("C '"):
                continue
            body, count = raw[3:].rsplit("' ", 1)
            fields = dict(item.split("\x02", 1) for item in body.split("\x01") if "\x02" in item)
            if fields.get("t", "") == "user":
                key, lines = ("user", re.sub(r"^wd_tb_top\.", "", fields.get("h", "")), "", ""), set()
            elif fields.get("t", "") == "line":
                point = fields.get("l", "0") + ":" + fields.get("n", "0")
                key = ("line", fields.get("f", ""), point, fields.get("o", ""))
                lines = parse_lines(fields.get("S", fields.get("l", "")))
            else:
                continue
            points.setdefault(key, [0, lines])[0] += int(count)
    return points

def read_exclusions():
    # Each row names the text of its first line, so that an exclusion left
    # behind by an edit of the RTL stops the run
    rows = []
    raws = exclusions_file.read_text().splitlines() if exclusions_file.exists() else []
    for raw in [raw for raw in raws if raw.strip() and not raw.startswith("#")]:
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
    out = []
    for n in sorted(numbers):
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
    # A first argument that is no build name must be an existing build folder
    tb_dir = Path(args.pop(0)).resolve() if args and Path(args[0]).is_dir() else build / "test/top"
    combos = args or os.environ.get("COVERAGE_COMBOS", " ".join(ALL_COMBOS)).split()
    for combo in combos:
        if combo not in ALL_COMBOS:
            sys.exit(f"coverage: unknown build {combo}")
    out_dir = build / "coverage"
    out_dir.mkdir(parents=True, exist_ok=True)
    runs = collect(tb_dir, combos)

    # A listed known failure that stopped on an assertion writes no database.
    # It is reported here and does not fail the target. Its reason is judged
    # by make test.
    known = {line.split()[0] for line in (root / "dv/tests/known_failures.txt").read_text().splitlines()
             if line.strip() and not line.startswith("#")}
    failed = False
    for spec, verdict, data in runs:
        if not data.exists() and spec in known and verdict != "PASS":
            print(f"coverage: {spec} wrote no coverage ({verdict}), a listed known failure")
        elif not data.exists():
            print(f"coverage: {spec} wrote no coverage ({verdict})")
            failed = True
        elif verdict != "PASS":
            print(f"coverage: {spec} ran but did not pass ({verdict}), its counts are kept")
    files = [data for _, _, data in runs if data.exists()]
    points = read_points(files)
    exclusions = read_exclusions()

    # Lines and branches of rtl/ by unit
    line_hits, branch = defaultdict(int), {}
    for (kind, path, point, arm), (count, lines) in points.items():
        if kind != "line" or not path.startswith("rtl/"):
            continue
        for line in lines:
            if not excluded(exclusions, path, line):
                line_hits[(path, line)] = max(line_hits[(path, line)], count)
        if arm != "block" and not excluded(exclusions, path, int(point.split(":")[0])):
            branch[(path, point, arm)] = count
    units = sorted({key[0].split("/")[1] for key in list(line_hits) + list(branch)})
    cover = sorted((k[1], v[0]) for k, v in points.items() if k[0] == "user")
    never = [n for n, c in cover if c == 0]

    # One table: every unit's lines and branches, then every cover point
    width = max([40] + [len(n) for n, _ in cover])
    rule = f"{'-' * width}  {'-' * 15}  {'-' * 6}  {'-' * 6}  {'-' * 6}"
    table = [f"Coverage of rtl/ and cover points, merged over {len(files)} runs of builds {' '.join(combos)}",
             "", f"{'Item':{width}}  {'Covered':>15}  {'%':>6}  {'Target':>6}  Result", rule]
    below, holes = 0, []
    for unit in units:
        lines = {k: v for k, v in line_hits.items() if k[0].split("/")[1] == unit}
        arms = {k: v for k, v in branch.items() if k[0].split("/")[1] == unit}
        for kind, counts, target in (("lines", lines, LINE_TARGET), ("branches", arms, BRANCH_TARGET)):
            hit = sum(1 for v in counts.values() if v)
            if not counts:
                table.append(f"{unit + ' ' + kind:{width}}  {'0/0':>15}  {'none':>6}  {target:5.0f}%  pass")
                continue
            percent = 100.0 * hit / len(counts)
            below += percent < target
            table.append(f"{unit + ' ' + kind:{width}}  {f'{hit}/{len(counts)}':>15}  {percent:6.1f}  "
                         f"{target:5.0f}%  {'FAIL' if percent < target else 'pass'}")
        by_file = defaultdict(set)
        for (path, line), count in lines.items():
            by_file[path].update(() if count else (line,))
        for (path, point, _), count in arms.items():
            by_file[path].update(() if count else (int(point.split(":")[0]),))
        holes += [(len(missed), path, missed) for path, missed in by_file.items() if missed]
    table.append(rule)
    for name, count in cover:
        table.append(f"{name:{width}}  {f'{count} hits':>15}  {'':>6}  {1:>6}  {'FAIL' if count == 0 else 'pass'}")
    if not cover:
        table.append(f"{'cover points':{width}}  {'none found':>15}  {'':>6}  {'':>6}  FAIL")
    table.append(rule)
    failed |= below > 0 or bool(never) or not cover

    summary = [f"coverage: {below} unit figures below target, {len(never)} of {len(cover)} cover points "
               f"never hit, {time.time() - started:.0f} s",
               f"coverage: uncovered lines and branches and the exclusions are in {out_dir / 'report.txt'}"]
    detail = ["", "Uncovered lines and branch points (file, count, lines):"]
    detail += [f"  {path:32} {size:4}  " + " ".join(ranges(missed))
               for size, path, missed in sorted(holes, reverse=True)]
    detail += ["", "Exclusions:"]
    detail += [f"  {path}:{','.join(ranges(span))}  {reason}" for path, span, reason in exclusions]
    detail += [] if exclusions else ["  none"]
    (out_dir / "report.txt").write_text("\n".join(table + detail + [""] + summary) + "\n")
    print("\n".join(table + summary))
    return 1 if failed else 0

if __name__ == "__main__":
    sys.exit(main())
