#!/usr/bin/env python3
# ============================================================================
# mutants.py  Draw and run one-line RTL mutants
# ============================================================================
"""Usage:
  mutants.py draw UNIT COUNT TEST FILE...   add COUNT rows for UNIT to the table
  mutants.py run [UNIT...]                  run the rows whose unit is listed in
                                            dv/mutants/active.txt (or the units given)

Rows are drawn with shuf from the eligible lines of the files, half from lines
of control logic and half from the rest, and each row's fault is the first
operator of the fixed list below that applies to the line. Draws only add rows.
A mutant is killed when its test reports a failure or its cycle watchdog
fires; a build error or a wall-clock time-out kills nothing.
"""
import os
import re
import shutil
import subprocess
import sys
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

root = Path(__file__).resolve().parent.parent
table = root / "dv/mutants/table.tsv"
active = root / "dv/mutants/active.txt"
waivers = root / "dv/mutants/waivers.tsv"
work = root / "build/mutants"

# Fixed operator list: (name, pattern, replacement), applied to the first match
OPERATORS = [
    ("and_or",    r"&&", "||"),
    ("or_and",    r"\|\|", "&&"),
    ("eq_ne",     r"(?<![=!<>])==(?!=)", "!="),
    ("ne_eq",     r"!=(?!=)", "=="),
    ("lt_ge",     r"(?<![<\-=])<(?![<=])", ">="),
    ("gt_le",     r"(?<![\->=])>(?![>=])", "<="),
    ("bit_and_or", r"(?<![&])&(?![&=])", "|"),
    ("bit_or_and", r"(?<![|])\|(?![|=])", "&"),
    ("one_zero",  r"1'b1", "1'b0"),
    ("zero_one",  r"1'b0", "1'b1"),
    ("drop_not",  r"~(?=[A-Za-z_(])", ""),
    ("drop_lnot", r"!(?=[A-Za-z_(])", ""),
    ("add_sub",   r"(?<![+])\+(?![+:=])", "-"),
    ("sub_add",   r"(?<![\-])-(?![\-:=>])", "+"),
    ("xor_or",    r"\^", "|"),
]

CONTROL = re.compile(r"\b(if|for|case|valid|ready|state|kill|flush|stall|hit|grant|en)\b|_valid|_ready|_en\b")
DECL = re.compile(r"^\s*[A-Za-z_][\w:]*(\s*\[[^\]]*\])*\s+[A-Za-z_]\w*(\s*\[[^\]]*\])*\s*(,\s*[A-Za-z_]\w*\s*)*;")
SKIP = re.compile(r"^\s*(//|import|module|endmodule|parameter|localparam|typedef|input|output|logic\s|`)")


def eligible(path):
    rows = []
    for num, text in enumerate(path.read_text().splitlines(), 1):
        code = text.split("//")[0]
        if not code.strip() or SKIP.match(code) or "assert" in code or "$" in code:
            continue
        # Declarations carry no behaviour to mutate
        if DECL.match(code):
            continue
        for name, pat, rep in OPERATORS:
            m = re.search(pat, code)
            if m:
                new = text[:m.start()] + rep + text[m.end():]
                rows.append((num, text, new, name, bool(CONTROL.search(code))))
                break
    return rows


def read_table():
    if not table.exists():
        return []
    lines = table.read_text().splitlines()
    return [l.split("\t") for l in lines if l and not l.startswith("#")]


def shuf(items, seed):
    src = subprocess.run(["openssl", "enc", "-aes-256-ctr", "-pass", f"pass:{seed}",
                          "-nosalt", "-pbkdf2"], input=b"\0" * 65536,
                         capture_output=True, check=True).stdout
    seedfile = work / "seed.bin"
    seedfile.parent.mkdir(parents=True, exist_ok=True)
    seedfile.write_bytes(src)
    out = subprocess.run(["shuf", f"--random-source={seedfile}"],
                         input="\n".join(items) + "\n", text=True,
                         capture_output=True, check=True).stdout
    return [l for l in out.splitlines() if l]


def draw(unit, count, test, files):
    rows = read_table()
    taken = {(r[2], r[3]) for r in rows}
    pool = {True: [], False: []}
    for f in files:
        rel = str(Path(f).resolve().relative_to(root))
        for num, old, new, op, ctrl in eligible(root / rel):
            if (rel, str(num)) not in taken:
                pool[ctrl].append(f"{rel}\t{num}\t{op}")
    picks = []
    want_ctrl = (count + 1) // 2
    for ctrl, n in ((True, want_ctrl), (False, count - want_ctrl)):
        picks += [(p, ctrl) for p in shuf(pool[ctrl], f"{unit}-{len(rows)}-{ctrl}")[:n]]
    header = "# Deliberate test bugs: each row is a one-line fault applied to a copy of the RTL.\n" \
             "# id\tunit\tfile\tline\tclass\toperator\told\tnew\ttest\n"
    out = table.read_text() if table.exists() else header
    next_id = len(rows) + 1
    for p, ctrl in picks:
        rel, num, op = p.split("\t")
        src = (root / rel).read_text().splitlines()[int(num) - 1]
        new = [e for e in eligible(root / rel) if e[0] == int(num)][0][2]
        out += "\t".join([f"M{next_id:02d}", unit, rel, num,
                          "control" if ctrl else "data", op, src, new, test]) + "\n"
        next_id += 1
    table.parent.mkdir(parents=True, exist_ok=True)
    table.write_text(out)
    print(f"{len(picks)} rows added for {unit}")


def run(units):
    if not units:
        units = active.read_text().split() if active.exists() else []
    if not units:
        print("no unit is active for mutants")
        return 1
    waived = {}
    if waivers.exists():
        for l in waivers.read_text().splitlines():
            if l and not l.startswith("#"):
                mid, reason = l.split("\t", 1)
                waived[mid] = reason
    rows = [r for r in read_table() if r[1] in units]
    results = {}

    def one(row):
        mid, unit, rel, num, cls, op, old, new, test = row
        dest = work / mid
        if dest.exists():
            shutil.rmtree(dest)
        shutil.copytree(root / "rtl", dest / "rtl")
        path = dest / rel
        lines = path.read_text().splitlines()
        if len(lines) < int(num) or lines[int(num) - 1] != old:
            return "gone"
        lines[int(num) - 1] = new
        path.write_text("\n".join(lines) + "\n")
        env = dict(os.environ, RTL_DIR=str(dest / "rtl"), BUILD_DIR=str(dest / "build"))
        test_cmd = test.replace("{build}", str(dest / "build"))
        res = subprocess.run(test_cmd, shell=True, cwd=root, env=env,
                             capture_output=True, text=True)
        log = res.stdout + res.stderr
        (dest / "log.txt").write_text(log)
        if "BUILD ERROR" in log:
            return "broken"
        if res.returncode != 0 and ("FAIL" in log or "WATCHDOG" in log):
            return "killed"
        return "survived"

    with ThreadPoolExecutor(max_workers=int(os.environ.get("MUTANT_JOBS", "3"))) as pool:
        for row, verdict in zip(rows, pool.map(one, rows)):
            results[row[0]] = (row, verdict)

    killed = survived = broken = 0
    failures = []
    for mid, (row, verdict) in results.items():
        unit, rel, num, op = row[1], row[2], row[3], row[5]
        if verdict == "killed":
            killed += 1
            print(f"{mid} {unit} killed")
        elif verdict == "gone":
            print(f"{mid} {unit} line gone: {rel}:{num}")
            failures.append(mid)
        elif verdict == "broken":
            broken += 1
            print(f"{mid} {unit} build error (not killed)")
            failures.append(mid)
        elif mid in waived:
            print(f"{mid} {unit} survived, waived: {waived[mid]}")
        else:
            survived += 1
            print(f"{mid} {unit} SURVIVED: {rel}:{num} {op}")
            failures.append(mid)
    print(f"mutants: {killed} killed, {survived} survived, {broken} build errors, "
          f"{len(rows)} rows for {' '.join(units)}")
    return 1 if failures else 0


if __name__ == "__main__":
    if len(sys.argv) >= 5 and sys.argv[1] == "draw":
        draw(sys.argv[2], int(sys.argv[3]), sys.argv[4], sys.argv[5:])
    elif len(sys.argv) >= 2 and sys.argv[1] == "run":
        sys.exit(run(sys.argv[2:]))
    else:
        print(__doc__)
        sys.exit(2)
