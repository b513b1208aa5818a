#!/usr/bin/env python3
# ============================================================================
# mutants.py  Draw and run one-line RTL mutants
# ============================================================================
import difflib
import json
import os
import re
import shutil
import subprocess
import sys
import tempfile
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

USAGE = """usage: mutants.py draw [--class control|data] UNIT COUNT TEST FILE...
       mutants.py run [ID|UNIT...]"""

root = Path(__file__).resolve().parent.parent
table = root / "dv/mutants/table.tsv"
waivers = root / "dv/mutants/waivers.tsv"
removed = root / "dv/mutants/removed.tsv"
work = Path(os.environ.get("BUILD", root / "build")).resolve() / "mutants"

MAX_WAIVERS = 2
HEADER = "# Deliberate test bugs: each row is a one-line fault applied to a copy of the RTL.\n" \
         "# id\tunit\tfile\tline\tclass\toperator\told\tnew\ttest\n"

# Fixed operator list, first match on a line wins
OPERATORS = [
    ("and_or",     r"&&", "||"),
    ("or_and",     r"\|\|", "&&"),
    ("eq_ne",      r"(?<![=!<>])==(?!=)", "!="),
    ("ne_eq",      r"!=(?!=)", "=="),
    ("lt_ge",      r"(?<![<\-=])<(?![<=])", ">="),
    ("gt_le",      r"(?<![\->=])>(?![>=])", "<="),
    ("bit_and_or", r"(?<![&])&(?![&=])", "|"),
    ("bit_or_and", r"(?<![|])\|(?![|=])", "&"),
    ("one_zero",   r"1'b1", "1'b0"),
    ("zero_one",   r"1'b0", "1'b1"),
    ("drop_not",   r"~(?=[A-Za-z_(])", ""),
    ("drop_lnot",  r"!(?=[A-Za-z_(])", ""),
    ("add_sub",    r"(?<![+])\+(?![+:=])", "-"),
    ("sub_add",    r"(?<![\-])-(?![\-:=>])", "+"),
    ("xor_or",     r"\^", "|"),
]

CONTROL = re.compile(r"\b(if|for|case|valid|ready|state|kill|flush|stall|hit|grant|en)\b|_valid|_ready|_en\b")
DECL = re.compile(r"^\s*[A-Za-z_][\w:]*(\s*\[[^\]]*\])*\s+[A-Za-z_]\w*(\s*\[[^\]]*\])*\s*(,\s*[A-Za-z_]\w*\s*)*;")
SKIP = re.compile(r"^\s*(//|import|module|endmodule|parameter|localparam|typedef|input|output|logic\s|`)")

# Runner output
VERDICT = re.compile(r"^TEST (\S+) (PASS|FAIL)(.*)$", re.M)
TIMEOUT = re.compile(r"no verdict, exit (124|137)\b")
BUILD_FAILED = re.compile(r"^BUILD ERROR|^build \d+ failed|FAIL build of \d+ failed", re.M)
FRONT_END = re.compile(r"^%Error(-[A-Z]+)?: (rtl|dv|\S*/rtl)/\S+:\d+", re.M)
TOP_RUN = "dv/tb/run.sh {build}"


def read_rows(path):
    if not path.exists():
        return []
    return [line.split("\t") for line in path.read_text().splitlines()
            if line and not line.startswith("#")]


def read_reasons(path):
    return {row[0]: "\t".join(row[1:]).strip() for row in read_rows(path) if row[0].strip()}


def run_shell(command, cwd, env):
    res = subprocess.run(command, shell=True, cwd=cwd, env=env, text=True,
                         stdout=subprocess.PIPE, stderr=subprocess.STDOUT)
    return res.returncode, f"$ {command}\n{res.stdout}"


# ----------------------------------------------------------------------------
# Drawing rows
# ----------------------------------------------------------------------------

def eligible(path):
    rows = []
    for num, text in enumerate(path.read_text().splitlines(), 1):
        code = text.split("//")[0]
        if not code.strip() or SKIP.match(code) or "assert" in code or "$" in code:
            continue
        if DECL.match(code):
            continue
        for name, pattern, replacement in OPERATORS:
            match = re.search(pattern, code)
            if match:
                new = text[:match.start()] + replacement + text[match.end():]
                rows.append((num, text, new, name, bool(CONTROL.search(code))))
                break
    return rows


def shuf(items, seed):
    stream = subprocess.run(["openssl", "enc", "-aes-256-ctr", "-pass", f"pass:{seed}",
                             "-nosalt", "-pbkdf2"], input=b"\0" * 65536,
                            capture_output=True, check=True).stdout
    with tempfile.NamedTemporaryFile() as source:
        source.write(stream)
        source.flush()
        out = subprocess.run(["shuf", f"--random-source={source.name}"],
                             input="\n".join(items) + "\n", text=True,
                             capture_output=True, check=True).stdout
    return [line for line in out.splitlines() if line]


def draw(unit, count, test, files, only):
    rows = read_rows(table)
    taken = {(row[2], row[3]) for row in rows}
    pool = {True: [], False: []}
    for name in files:
        rel = str(Path(name).resolve().relative_to(root))
        for num, _, _, op, ctrl in eligible(root / rel):
            if (rel, str(num)) not in taken:
                pool[ctrl].append(f"{rel}\t{num}\t{op}")

    control = (count + 1) // 2 if only is None else count * (only == "control")
    picks = []
    for ctrl, wanted in ((True, control), (False, count - control)):
        if wanted:
            picks += [(pick, ctrl) for pick in shuf(pool[ctrl], f"{unit}-{len(rows)}-{ctrl}")[:wanted]]

    text = table.read_text() if table.exists() else HEADER
    for number, (pick, ctrl) in enumerate(picks, len(rows) + 1):
        rel, num, op = pick.split("\t")
        _, old, new, _, _ = next(e for e in eligible(root / rel) if e[0] == int(num))
        text += "\t".join([f"M{number:02d}", unit, rel, num, "control" if ctrl else "data",
                           op, old, new, test]) + "\n"
    table.parent.mkdir(parents=True, exist_ok=True)
    table.write_text(text)
    print(f"{len(picks)} rows added for {unit}")


# ----------------------------------------------------------------------------
# Finding and applying a row
# ----------------------------------------------------------------------------

def drawn_lines(row):
    """The row's file as it was when the row entered the table."""
    try:
        commits = subprocess.run(["git", "log", "--reverse", "--format=%H", "-S", f"{row[0]}\t",
                                  "--", "dv/mutants/table.tsv"], cwd=root, capture_output=True,
                                 text=True, check=True).stdout.split()
        if commits:
            return subprocess.run(["git", "show", f"{commits[0]}:{row[2]}"], cwd=root,
                                  capture_output=True, text=True, check=True).stdout.splitlines()
    except (OSError, subprocess.CalledProcessError):
        pass
    return None


def locate(row, lines):
    """Index of the row's line, or None when the line is gone."""
    num, old = int(row[3]), row[6]
    if num <= len(lines) and lines[num - 1] == old:
        return num - 1
    found = [i for i, line in enumerate(lines) if line == old] or \
            [i for i, line in enumerate(lines) if line.strip() == old.strip()]
    if len(found) < 2:
        return found[0] if found else None

    # Several lines carry the text, so follow the drawn line through a diff
    before = drawn_lines(row)
    if before and num <= len(before) and before[num - 1].strip() == old.strip():
        matcher = difflib.SequenceMatcher(None, before, lines, autojunk=False)
        for tag, a0, a1, b0, _ in matcher.get_opcodes():
            if tag == "equal" and a0 <= num - 1 < a1 and b0 + num - 1 - a0 in found:
                return b0 + num - 1 - a0
    return min(found, key=lambda i: abs(i - (num - 1)))


def mutate(row, line):
    return row[7] if line == row[6] else line.replace(row[6].strip(), row[7].strip(), 1)


def copy_tree(tree):
    for name in ("rtl", "dv", "include"):
        if (root / name).is_dir():
            shutil.copytree(root / name, tree / name, ignore=shutil.ignore_patterns("build", "obj_dir"))

    # No verdict reads the coverage counters
    listing = tree / "dv/checkers/wd_checkers.f"
    if listing.exists():
        kept = [line for line in listing.read_text().splitlines() if not line.startswith("--coverage")]
        listing.write_text("\n".join(kept) + "\n")


# ----------------------------------------------------------------------------
# Mutant schema
# ----------------------------------------------------------------------------

SELECT = "wd_mutant_pkg::mutant_sel"
SELECT_HOME = "rtl/common/wd_pkg.sv"
SELECT_PACKAGE = """package wd_mutant_pkg;
  function automatic int unsigned plusarg_select();
    int unsigned value;
    value = 0;
    void'($value$plusargs("MUTANT=%d", value));
    return value;
  endfunction
  int unsigned mutant_sel = plusarg_select();
endpackage

"""

# Verible node tags: whole expressions, constant contexts, statement bounds
EXPRESSION = {"kExpression", "kBinaryExpression", "kUnaryPrefixExpression",
              "kConditionExpression", "kNumber", "kFunctionCall", "kReference",
              "kParenGroup", "kConcatenationExpression"}
CONSTANT = {"kLoopGenerateConstruct", "kGenerateIf", "kConditionalGenerateConstruct",
            "kCaseGenerateConstruct", "kParamDeclaration", "kPackedDimensions",
            "kUnpackedDimensions", "kDeclarationDimensions", "kDimensionRange",
            "kDimensionSlice", "kDimensionScalar", "kTypeDeclaration", "kGenvarDeclaration"}
STATEMENT = {"kBlockItemStatementList", "kGenerateItemList", "kModuleItemList",
             "kContinuousAssignmentStatement", "kAlwaysStatement", "kFunctionItemList"}


def syntax_nodes(text):
    """(start, end, tag, ancestor tags) of every node of Verible's parse."""
    sys.setrecursionlimit(max(sys.getrecursionlimit(), 20000))
    res = subprocess.run(["verible-verilog-syntax", "--export_json", "--printtree", "-"],
                         input=text, capture_output=True, text=True)
    try:
        top = next(iter(json.loads(res.stdout).values()))["tree"]
    except (ValueError, TypeError, KeyError, StopIteration):
        return None
    nodes = []

    def walk(node, above):
        if node is None:
            return None
        if "children" not in node:
            return node["start"], node["end"]
        spans = [s for s in (walk(child, above + (node["tag"],)) for child in node["children"]) if s]
        if not spans:
            return None
        nodes.append((spans[0][0], spans[-1][1], node["tag"], above))
        return spans[0][0], spans[-1][1]

    walk(top, ())
    return nodes


def guard(row, text, index):
    """(start, end, old, new) of the smallest node around the fault that is a
    whole expression in both parses, or the reason there is none."""
    lines = text.split("\n")
    old, new = lines[index], mutate(row, lines[index])
    head = 0
    while head < min(len(old), len(new)) and old[head] == new[head]:
        head += 1
    tail = 0
    while tail < min(len(old), len(new)) - head and old[-1 - tail] == new[-1 - tail]:
        tail += 1
    base = sum(len(line) + 1 for line in lines[:index])
    first, last, shift = base + head, base + len(old) - tail, len(new) - len(old)
    mutant = "\n".join(lines[:index] + [new] + lines[index + 1:])

    before, after = syntax_nodes(text), syntax_nodes(mutant)
    if before is None or after is None:
        return "Verible does not parse the file"
    after_spans = {(s, e) for s, e, tag, _ in after if tag in EXPRESSION}
    for start, end, tag, above in sorted(before, key=lambda n: n[1] - n[0]):
        if tag not in EXPRESSION or start > first or end < last or end == start:
            continue
        for outer in reversed(above):
            if outer in CONSTANT:
                return "the fault is in a constant expression"
            if outer in STATEMENT:
                break
        if (start, end + shift) in after_spans:
            return start, end, text[start:end], mutant[start:end + shift]
    return "no whole expression holds the fault"


def build_schema(rows, tree):
    """Copy the tree with every guardable row behind the select. Returns the
    guarded rows and the reason each other row gets a copy of its own."""
    copy_tree(tree)
    home = tree / SELECT_HOME
    home.write_text(SELECT_PACKAGE + home.read_text())

    own, by_file = {}, {}
    for row in rows:
        path = tree / row[2]
        text = path.read_text() if path.exists() else ""
        index = locate(row, text.split("\n")) if text else None
        found = "old text not found" if index is None else guard(row, text, index)
        if isinstance(found, str):
            own[row[0]] = found
        else:
            by_file.setdefault(row[2], []).append((row, index) + found)

    guarded, listing = set(), []
    for rel, entries in sorted(by_file.items()):
        original = (tree / rel).read_text()
        text, placed = original, []
        for row, index, start, end, old, new in sorted(entries, key=lambda e: -e[2]):
            if any(start < e and s < end for s, e, *_ in placed):
                own[row[0]] = "its expression holds another guarded row"
                continue
            wrapper = f"(({SELECT} == {int(row[0][1:])}) ? ({new}) : ({old}))"
            text = text[:start] + wrapper + text[end:]
            placed.append((start, end, row, index, wrapper, old, new))
            listing.append(f"{row[0]}\t{rel}:{index + 1}\t{' '.join(wrapper.split())}")

        # Resolved in text, the guards give the unmodified file and each mutant
        for selected in [None] + [p[2] for p in placed]:
            resolved = text
            for _, _, row, _, wrapper, old, new in placed:
                resolved = resolved.replace(wrapper, new if row is selected else old, 1)
            lines = original.split("\n")
            for _, _, row, index, *_ in placed:
                if row is selected:
                    lines[index] = mutate(row, lines[index])
            if resolved != "\n".join(lines):
                raise RuntimeError(f"{rel}: guard of {selected[0] if selected else 'no row'} does not resolve")
        (tree / rel).write_text(text)
        guarded |= {p[2][0] for p in placed}
    (tree.parent / "guards.txt").write_text("".join(line + "\n" for line in sorted(listing)))
    return guarded, own


# ----------------------------------------------------------------------------
# Running
# ----------------------------------------------------------------------------

def steps(test, build="build/mutant"):
    """A row's command, one command per top-level test."""
    command = test.replace("{build}", build)
    split = re.match(rf"^(.*{re.escape(TOP_RUN.format(build=build))})\s+(\S.*)$", command)
    if split:
        return [f"{split.group(1)} {name}" for name in split.group(2).split()]
    return [command]


def judge(log):
    """killed, timeout, nobuild, error or survived, and a detail."""
    if BUILD_FAILED.search(log):
        return ("nobuild", "Verilator rejects the mutant") if FRONT_END.search(log) \
            else ("error", "build failed")
    # A run that stops with no verdict and no error message has crashed
    timed_out = []
    for match in VERDICT.finditer(log):
        name, verdict, reason = match.group(1).split(":")[-1], match.group(2), match.group(3).strip()
        if verdict == "PASS":
            continue
        if TIMEOUT.search(reason):
            timed_out.append(name)
        elif reason.startswith("no verdict") and not re.search(r"%Error|Assertion failed", reason):
            return "error", f"{name} stopped without a verdict: {reason}"[:160]
        else:
            return "killed", f"{name} {reason}"[:160]
    if re.search(r"^RUN \S+ FAIL", log, re.M):
        first = re.search(r"^(?:\[\d+\] )?(%Error: .*|ERROR .*)$", log, re.M)
        if not first:
            return "error", "unit testbench stopped without a verdict"
        return "killed", "unit testbench: " + first.group(1)[:120]
    if timed_out:
        return "timeout", "wall-clock time-out in " + " ".join(timed_out)
    return "survived", ""


def row_env(jobs, **extra):
    env = {k: v for k, v in os.environ.items() if k not in ("RTL_DIR", "BUILD_DIR")}
    env.update(JOBS=str(jobs), BUILD_PARALLEL="1", OPT_FAST=env.get("OPT_FAST", "-O0"),
               OPT_SLOW=env.get("OPT_SLOW", "-O0"), **extra)
    return env


def execute(commands, tree, build, env):
    """Run a row's commands until one kills the mutant or cannot run."""
    log, verdict, detail = "", "survived", ""
    for command in commands:
        status, output = run_shell(command, tree, env)
        log += output
        for build_log in build.glob("*/build.log"):
            if "%Error" in build_log.read_text(errors="replace"):
                log += build_log.read_text(errors="replace")[-4000:]
        if status:
            for run_log in build.glob("*/run.log"):
                errors = [line for line in run_log.read_text(errors="replace").splitlines()
                          if re.match(r"^(ERROR|%Error|\[\d+\] %Error)", line)]
                log += "".join(line + "\n" for line in errors)[:2000]
        verdict, detail = judge(log)
        if verdict in ("killed", "nobuild", "error"):
            break
    return verdict, detail, log


def baseline(rows, tree, env):
    """Build the schema models and run every row test with no row selected.
    Returns the commands that fail on the unmodified design."""
    commands = list(dict.fromkeys(step for row in rows for step in steps(row[8])))
    top = [c for c in commands if TOP_RUN.format(build="build/mutant") in c]
    failing, log = set(), ""
    for command in [c for c in commands if c not in top]:
        status, output = run_shell(command, tree, env)
        log += output
        if status:
            failing.add(command)
    if top:
        names = " ".join(c.split()[-1] for c in top)
        status, output = run_shell(f"bash {TOP_RUN.format(build='build/mutant')} {names}", tree, env)
        log += output
        failed = {m.group(1) for m in VERDICT.finditer(output) if m.group(2) == "FAIL"}
        failing |= {c for c in top if c.split()[-1] in failed or (status and not failed)}
    (work / "baseline.txt").write_text(log)
    return failing


def link_models(source, target):
    """The schema models under a row's own build folder."""
    for path in source.rglob("*"):
        if path.is_file() and path.name in ("tb", "wd_rvt_tb", "rtl_dir", "stamp"):
            link = target / path.relative_to(source)
            link.parent.mkdir(parents=True, exist_ok=True)
            if path.name in ("tb", "wd_rvt_tb"):
                os.link(path, link)
            else:
                shutil.copy2(path, link)


def run_row(row, listed, jobs, guarded, failing, schema):
    """Verdict, detail, line and seconds of one row."""
    mid, rel = row[0], row[2]
    start = time.time()
    dest = work / mid
    shutil.rmtree(dest, ignore_errors=True)
    tree = dest / "tree"
    if mid in guarded:
        shutil.copytree(root / "rtl", tree / "rtl")
    else:
        copy_tree(tree)
    lines = (tree / rel).read_text().splitlines() if (tree / rel).exists() else []
    index = locate(row, lines)
    if index is None:
        shutil.rmtree(tree, ignore_errors=True)
        return "gone", f"{rel}: old text not found", None, time.time() - start
    lines[index] = mutate(row, lines[index])
    (tree / rel).write_text("\n".join(lines) + "\n")

    # slang, the other front end of make lint, must accept the mutant
    if rel.startswith("rtl/"):
        res = subprocess.run(["slang", "--quiet", "--top", "wd_lsu", "-F", "rtl/wd_lsu.f"],
                             cwd=tree, capture_output=True, text=True)
        errors = [line for line in (res.stdout + res.stderr).splitlines() if " error: " in line]
        if res.returncode or errors:
            shutil.rmtree(tree, ignore_errors=True)
            return "nobuild", ("slang: " + (errors[0] if errors else f"exit {res.returncode}"))[:160], \
                index + 1, time.time() - start

    commands = steps(row[8])
    bad = [c.split()[-1] for c in commands if c in failing]
    if bad:
        shutil.rmtree(tree, ignore_errors=True)
        return "error", "fails unmodified: " + " ".join(bad), index + 1, time.time() - start

    # A guarded row runs the schema models with its own select
    if mid in guarded:
        shutil.rmtree(tree, ignore_errors=True)
        tree, build = schema, schema / "build" / mid
        shutil.rmtree(build, ignore_errors=True)
        link_models(schema / "build/mutant", build)
        commands = steps(row[8], f"build/{mid}")
        env = row_env(jobs, PLUSARGS=f"+MUTANT={int(mid[1:])}")
    else:
        build, env = tree / "build/mutant", row_env(jobs)

    # A row listed as not building needs only its build
    if listed == "nobuild":
        commands = commands[:1]
    verdict, detail, log = execute(commands, tree, build, env)
    (dest / "log.txt").write_text(log)
    if mid not in guarded:
        shutil.rmtree(tree, ignore_errors=True)
    return verdict, detail, index + 1, time.time() - start


def removal_kind(reason):
    text = reason.lower()
    if "line gone" in text or "line is gone" in text:
        return "gone"
    return "nobuild" if "build" in text else None


def run(selection):
    begin = time.time()
    rows = [r for r in read_rows(table) if not selection or r[0] in selection or r[1] in selection]
    if not rows:
        print("mutants: no row selected")
        return 1
    waived, left = read_reasons(waivers), read_reasons(removed)
    if len(waived) > MAX_WAIVERS:
        print(f"mutants: {len(waived)} waivers, at most {MAX_WAIVERS} allowed")
        return 1
    jobs = int(os.environ.get("JOBS", "2"))
    workers = int(os.environ.get("MUTANT_JOBS", str(max(1, (os.cpu_count() or 2) // jobs))))

    # One copy holds every row that can be guarded, and the others get their own
    schema = work / "schema/tree"
    shutil.rmtree(schema.parent, ignore_errors=True)
    work.mkdir(parents=True, exist_ok=True)
    live = [r for r in rows if r[0] not in left]
    guarded, own = build_schema(live, schema)
    print(f"mutants: {len(guarded)} rows guarded in one copy, each resolving to "
          f"its own new line and the unmodified file; own copies: "
          + ", ".join(f"{mid} ({reason})" for mid, reason in sorted(own.items())))

    failing = baseline(live, schema, row_env(jobs)) if live else set()
    if failing:
        print("mutants: fails unmodified: " + " ".join(sorted(c.split()[-1] for c in failing)))
    with ThreadPoolExecutor(max_workers=workers) as pool:
        verdicts = list(pool.map(lambda r: run_row(r, removal_kind(left.get(r[0], "")), jobs,
                                                   guarded, failing, schema), rows))

    # Verdicts
    names = {"killed": "killed", "survived": "SURVIVED", "waived": "survived, waived",
             "timeout": "SURVIVED (time-out, not a kill)", "nobuild": "NO-BUILD",
             "gone": "LINE-GONE", "left": "left the table", "error": "CANNOT RUN"}
    counts, failures, report = {}, 0, []
    for row, (verdict, detail, line, seconds) in zip(rows, verdicts):
        mid, unit = row[0], row[1]
        listed = removal_kind(left.get(mid, ""))
        ok = verdict == "killed"
        if verdict == "survived" and mid in waived:
            verdict, detail, ok = "waived", waived[mid], True
        elif verdict in ("gone", "nobuild") and listed == verdict:
            verdict, detail, ok = "left", left[mid], True
        elif listed:
            detail = f"listed as removed ({left[mid]}), but {verdict}: {detail}"
        failures += not ok
        counts[verdict] = counts.get(verdict, 0) + 1
        where = f"{row[2]}:{line or row[3]}"
        print(f"{mid} {unit:5} {names[verdict]:31} {seconds:5.0f} s  {where}  {detail}")
        report.append("\t".join([mid, unit, verdict, where, f"{seconds:.0f}", detail]))
    (work / "results.tsv").write_text("\n".join(report) + "\n")

    summary = ", ".join(f"{counts.get(key, 0)} {name}" for key, name in (
        ("killed", "killed"), ("survived", "survived"), ("timeout", "timed out"),
        ("waived", "waived"), ("left", "left the table"), ("gone", "line gone"),
        ("nobuild", "no build"), ("error", "cannot run")))
    print(f"mutants: {summary}, of {len(rows)} rows in {time.time() - begin:.0f} s: "
          f"{'FAIL' if failures else 'PASS'}")
    return 1 if failures else 0


if __name__ == "__main__":
    args = sys.argv[1:]
    if args[:1] == ["draw"]:
        only = None
        if args[1:2] == ["--class"] and len(args) > 2 and args[2] in ("control", "data"):
            only, args = args[2], args[2:]
        if len(args) >= 5:
            draw(args[1], int(args[2]), args[3], args[4:], only)
            sys.exit(0)
    elif args[:1] == ["run"]:
        sys.exit(run(args[1:]))
    print(USAGE)
    sys.exit(2)
