#!/usr/bin/env python3
# ============================================================================
# mutants.py  Draw and run one-line RTL mutants
# ============================================================================
"""Usage:
  mutants.py draw [--class control|data] UNIT COUNT TEST FILE...
                                            add COUNT rows for UNIT to the table
  mutants.py run [ID|UNIT...]               run every row, or the rows given

Rows are drawn with shuf from the eligible lines of the files, half from lines
of control logic and half from the rest (or all from the class given), and
each row's fault is the first operator of the fixed list below that applies
to the line. Draws only add rows.

Every row whose fault is not in a constant expression is applied to one
schema copy of the tree, behind a select read from the plusarg +MUTANT=<row>,
and the schema models are built once. Each guard must resolve in text to the
unmodified line and to the row's new line. Any other row gets a copy and
build of its own. The line is found by its old text, so a row follows its
line when other edits move it. A mutant is killed when a test of its row
reports a failure (the cycle watchdog included) or an assertion fires. A
build error or a wall-clock time-out kills nothing. A row leaves the table
only when dv/mutants/removed.tsv names it with its reason (line gone, or no
build), and the run checks that the reason still holds. Any other row whose
text is not found, or whose mutant does not build, fails the run, as do a
survivor without a waiver and a row that cannot run. The row tests first run
on the schema models with no row selected, and a test that fails there, a
listed known failure included, fails its rows.

Mutant builds carry no coverage counters and compile at -O0. MUTANT_JOBS rows
run side by side (default nproc / JOBS).
"""
import difflib
import json
import os
import re
import shutil
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

root = Path(__file__).resolve().parent.parent
table = root / "dv/mutants/table.tsv"
waivers = root / "dv/mutants/waivers.tsv"
removed = root / "dv/mutants/removed.tsv"
known = root / "dv/tests/known_failures.txt"
work = Path(os.environ.get("BUILD", root / "build")).resolve() / "mutants"

MAX_WAIVERS = 2
COPY_DIRS = ("rtl", "dv", "include")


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

# Verdict lines of the two runners
VERDICT = re.compile(r"^TEST (\S+) (PASS|FAIL)(.*)$")
TIMEOUT = re.compile(r"no verdict, exit (124|137)\b")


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


def draw(unit, count, test, files, only=None):
    rows = read_table()
    taken = {(r[2], r[3]) for r in rows}
    pool = {True: [], False: []}
    for f in files:
        rel = str(Path(f).resolve().relative_to(root))
        for num, old, new, op, ctrl in eligible(root / rel):
            if (rel, str(num)) not in taken:
                pool[ctrl].append(f"{rel}\t{num}\t{op}")
    picks = []
    want_ctrl = (count + 1) // 2 if only is None else count * (only == "control")
    for ctrl, n in ((True, want_ctrl), (False, count - want_ctrl)):
        if n == 0:
            continue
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


# ----------------------------------------------------------------------------
# Finding a row's line
# ----------------------------------------------------------------------------

def drawn_text(row):
    """The file as it was when the row was drawn, from the table's history."""
    mid, rel = row[0], row[2]
    try:
        commit = subprocess.run(
            ["git", "log", "--reverse", "--format=%H", "-S", f"{mid}\t", "--",
             "dv/mutants/table.tsv"], cwd=root, capture_output=True, text=True,
            check=True).stdout.split()
        if not commit:
            return None
        return subprocess.run(["git", "show", f"{commit[0]}:{rel}"], cwd=root,
                              capture_output=True, text=True, check=True).stdout.splitlines()
    except (OSError, subprocess.CalledProcessError):
        return None


def locate(row, lines):
    """Index of the row's line in lines, or None when the line is gone."""
    num, old = int(row[3]), row[6]
    if num <= len(lines) and lines[num - 1] == old:
        return num - 1
    exact = [i for i, l in enumerate(lines) if l == old]
    loose = [i for i, l in enumerate(lines) if l.strip() == old.strip()]
    found = exact or loose
    if not found:
        return None
    if len(found) == 1:
        return found[0]

    # Several lines carry the text, so map the drawn line through a diff
    before = drawn_text(row)
    if before and num <= len(before) and before[num - 1].strip() == old.strip():
        matcher = difflib.SequenceMatcher(None, before, lines, autojunk=False)
        for tag, a0, a1, b0, b1 in matcher.get_opcodes():
            if tag == "equal" and a0 <= num - 1 < a1:
                target = b0 + (num - 1 - a0)
                if target in found:
                    return target
    return min(found, key=lambda i: abs(i - (num - 1)))


def mutate(row, line):
    old, new = row[6], row[7]
    if line == old:
        return new
    return line.replace(old.strip(), new.strip(), 1)


# ----------------------------------------------------------------------------
# Preparing a copy
# ----------------------------------------------------------------------------

def prepare(tree):
    """Copy the tree and set up its build for mutants."""
    for name in COPY_DIRS:
        if (root / name).is_dir():
            shutil.copytree(root / name, tree / name,
                            ignore=shutil.ignore_patterns("build", "obj_dir"))

    # No verdict reads the coverage counters
    listing = tree / "dv/checkers/wd_checkers.f"
    if listing.exists():
        lines = listing.read_text().splitlines()
        listing.write_text("\n".join(l for l in lines if not l.startswith("--coverage")) + "\n")


# ----------------------------------------------------------------------------
# Mutant schema
# ----------------------------------------------------------------------------

SELECT = "wd_mutant_pkg::mutant_sel"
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
# Every file list of the copy starts with this package file
SELECT_HOME = "rtl/common/wd_pkg.sv"

# Nodes that are whole expressions, and nodes whose expressions must be constant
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
        tree = next(iter(json.loads(res.stdout).values()))["tree"]
    except (ValueError, TypeError, KeyError, StopIteration):
        return None
    nodes = []

    def walk(node, above):
        if node is None:
            return None
        if "children" not in node:
            return node["start"], node["end"]
        spans = [s for s in (walk(c, above + (node["tag"],)) for c in node["children"]) if s]
        if not spans:
            return None
        nodes.append((spans[0][0], spans[-1][1], node["tag"], above))
        return spans[0][0], spans[-1][1]

    walk(tree, ())
    return nodes


def guard(row, text, index):
    """The row's guard in text: (start, end, guarded text), or a reason why not.

    The guarded span is the smallest node that holds the fault and is a whole
    expression in the parse of both the old and the new file, so that the
    parentheses around either side change nothing.
    """
    lines = text.split("\n")
    old = lines[index]
    new = mutate(row, old)
    head = 0
    while head < min(len(old), len(new)) and old[head] == new[head]:
        head += 1
    tail = 0
    while tail < min(len(old), len(new)) - head and old[-1 - tail] == new[-1 - tail]:
        tail += 1
    base = sum(len(l) + 1 for l in lines[:index])
    first, last = base + head, base + len(old) - tail
    shift = len(new) - len(old)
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
            old_expr, new_expr = text[start:end], mutant[start:end + shift]
            return start, end, f"(({SELECT} == {int(row[0][1:])}) ? ({new_expr}) : ({old_expr}))"
    return "no whole expression holds the fault"


def build_schema(rows, tree):
    """Copy the tree with every row that can be guarded behind the select.

    Returns the guarded rows and, for each other row, its reason. Each guarded
    row is checked in text: with its guard resolved to the new side and every
    other guard to the old side, the file must equal the one-line mutant.
    """
    prepare(tree)
    home = tree / SELECT_HOME
    home.write_text(SELECT_PACKAGE + home.read_text())

    guards, skipped, by_file = {}, {}, {}
    for row in rows:
        path = tree / row[2]
        text = path.read_text() if path.exists() else ""
        index = locate(row, text.split("\n")) if text else None
        if index is None:
            skipped[row[0]] = "old text not found"
            continue
        found = guard(row, text, index)
        if isinstance(found, str):
            skipped[row[0]] = found
        else:
            by_file.setdefault(row[2], []).append((row, index, found))

    for rel, entries in by_file.items():
        path = tree / rel
        original = path.read_text()
        text, taken = original, []
        for row, index, (start, end, guarded) in sorted(entries, key=lambda e: -e[2][0]):
            if any(start < e and s < end for s, e in taken):
                skipped[row[0]] = "its expression holds another guarded row"
                continue
            text = text[:start] + guarded + text[end:]
            taken.append((start, end))
            guards[row[0]] = (row, index, guarded)
        path.write_text(text)
        with open(tree.parent / "guards.txt", "a") as listing:
            for row, index, guarded in sorted(g for g in guards.values() if g[0][2] == rel):
                listing.write(f"{row[0]}\t{rel}:{index + 1}\t{' '.join(guarded.split())}\n")

        # Resolving the guards must give the unmodified file and each mutant
        mine = [g for g in guards.values() if g[0][2] == rel]
        for row, index, guarded in [(None, None, None)] + mine:
            resolved = text
            for other, _, other_guarded in mine:
                side = 0 if other is row else 1
                new_expr, old_expr = split_guard(other_guarded)
                resolved = resolved.replace(other_guarded, (new_expr, old_expr)[side], 1)
            lines = original.split("\n")
            if row is not None:
                lines[index] = mutate(row, lines[index])
            if resolved != "\n".join(lines):
                raise RuntimeError(f"{rel}: guard of {row[0] if row else 'no row'} does not resolve")
    return guards, skipped


def split_guard(guarded):
    """New and old expressions of a guard."""
    body = guarded[guarded.index(" ? (") + 4:-1]
    depth = 0
    for i, ch in enumerate(body):
        depth += (ch == "(") - (ch == ")")
        if depth < 0 and body[i:].startswith(") : ("):
            return body[:i], body[i + 5:-1]
    raise RuntimeError(f"guard not understood: {guarded}")


# ----------------------------------------------------------------------------
# Running
# ----------------------------------------------------------------------------

def known_failures():
    if not known.exists():
        return set()
    return {l.strip() for l in known.read_text().splitlines()
            if l.strip() and not l.startswith("#")}


def read_reasons(path):
    reasons = {}
    if path.exists():
        for l in path.read_text().splitlines():
            if l.strip() and not l.startswith("#"):
                mid, reason = l.split("\t", 1)
                reasons[mid] = reason.strip()
    return reasons


def steps(test, build="build/mutant"):
    """Row command split into one command per top-level test."""
    command = test.replace("{build}", build)
    split = re.match(rf"^(.*dv/tb/run\.sh {build})\s+(\S.*)$", command)
    if split:
        return [f"{split.group(1)} {name}" for name in split.group(2).split()]
    return [command]


def front_end_error(log):
    """The mutant's own text was rejected, as opposed to a failed compile."""
    return re.search(r"^%Error(-[A-Z]+)?: (rtl|dv|\S*/rtl)/\S+:\d+", log, re.M) is not None


def judge(log, expected_fail):
    """killed, timeout, nobuild, error or survived, from the runner's output."""
    if "BUILD ERROR" in log or re.search(r"^build \d+ failed", log, re.M) or \
       re.search(r"FAIL build of \d+ failed", log):
        return ("nobuild", "Verilator rejects the mutant") if front_end_error(log) \
            else ("error", "build failed")
    timed_out = []
    for line in log.splitlines():
        m = VERDICT.match(line)
        if not m or m.group(2) != "FAIL":
            continue
        name, reason = m.group(1).split(":")[-1], m.group(3).strip()
        if name in expected_fail:
            continue
        if TIMEOUT.search(reason):
            timed_out.append(name)
            continue
        return "killed", f"{name} {reason}"[:160]
    if re.search(r"^RUN \S+ FAIL", log, re.M):
        first = re.search(r"^(?:\[\d+\] )?(%Error: \S+|ERROR .*)$", log, re.M)
        return "killed", "unit testbench: " + (first.group(1) if first else "run failed")[:120]
    if timed_out:
        return "timeout", "wall-clock time-out in " + " ".join(timed_out)
    return "survived", ""


def cache_env(env):
    """Compiler cache and optimization of a mutant build.

    The model is flattened into one root class, and a one-line fault changes
    the header that every generated file includes, so the model objects always
    recompile and the shared cache saves the Verilator runtime objects. The
    model is compiled at -O0.
    """
    extra = {"OPT_FAST": env.get("OPT_FAST", "-O0"), "OPT_SLOW": env.get("OPT_SLOW", "-O0")}
    if "OBJCACHE" not in env and shutil.which("ccache"):
        extra["OBJCACHE"] = "ccache"
    if extra.get("OBJCACHE", env.get("OBJCACHE")):
        extra["CCACHE_DIR"] = env.get("CCACHE_DIR", str(work.parent / "ccache"))
        extra["CCACHE_BASEDIR"] = str(work)
        extra["CCACHE_NOHASHDIR"] = "1"
        extra["CCACHE_SLOPPINESS"] = env.get(
            "CCACHE_SLOPPINESS", "include_file_mtime,include_file_ctime,pch_defines,time_macros")
    return extra


def row_env(jobs):
    env = {k: v for k, v in os.environ.items() if k not in ("RTL_DIR", "BUILD_DIR")}
    env.update(JOBS=str(jobs), BUILD_PARALLEL="1")
    env.update(cache_env(env))
    return env


def execute(commands, tree, env, expected_fail, stop, build):
    log = ""
    verdict, detail = "survived", ""
    for step in commands:
        res = subprocess.run(step, shell=True, cwd=tree, env=env,
                             stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
        log += f"$ {step}\n{res.stdout}"
        for build_log in build.glob("*/build.log"):
            if "%Error" in build_log.read_text(errors="replace"):
                log += build_log.read_text(errors="replace")[-4000:]
        if res.returncode:
            for run_log in build.glob("*/run.log"):
                log += "".join(l + "\n" for l in run_log.read_text(errors="replace").splitlines()
                               if re.match(r"^(ERROR|%Error|\[\d+\] %Error)", l))[:2000]
        verdict, detail = judge(log, expected_fail)
        if verdict in stop:
            break
    return verdict, detail, log


def baseline(rows, expected_fail, jobs, tree):
    """Row tests on the schema copy with no row selected: the tests that fail."""
    top, other = [], []
    for row in rows:
        for step in steps(row[8]):
            target = top if "dv/tb/run.sh build/mutant" in step else other
            if step not in target:
                target.append(step)
    commands = other[:]
    if top:
        names = " ".join(dict.fromkeys(s.split()[-1] for s in top))
        commands.append(f"bash dv/tb/run.sh build/mutant {names}")
    env = row_env(jobs)
    env["BUILD_PARALLEL"] = "1"
    failing = set()
    log = ""
    for step in commands:
        res = subprocess.run(step, shell=True, cwd=tree, env=env,
                             stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
        log += f"$ {step}\n{res.stdout}"
        verdict, _ = judge(f"$ {step}\n{res.stdout}", expected_fail)
        if verdict in ("nobuild", "error"):
            failing.add("*")
        failed = {m.group(1) for m in map(VERDICT.match, res.stdout.splitlines())
                  if m and m.group(2) == "FAIL"}
        failing |= failed
        if step in other and (failed or res.returncode):
            failing.add(step)
    (work / "baseline.txt").write_text(log)
    return failing


def link_models(source, target):
    """Hard links to the schema models, so that rows run side by side."""
    for path in source.rglob("*"):
        if path.name in ("tb", "wd_rvt_tb", "rtl_dir", "stamp") and path.is_file():
            link = target / path.relative_to(source)
            link.parent.mkdir(parents=True, exist_ok=True)
            if path.name in ("tb", "wd_rvt_tb"):
                os.link(path, link)
            else:
                shutil.copy2(path, link)


def run_row(row, expected_fail, jobs, failing, listed, schema):
    mid, rel, test = row[0], row[2], row[8]
    dest = work / mid
    start = time.time()
    if dest.exists():
        shutil.rmtree(dest)
    tree = dest / "tree"
    guarded = mid in schema["guards"]
    try:
        if guarded:
            shutil.copytree(root / "rtl", tree / "rtl")
        else:
            prepare(tree)
    except (OSError, RuntimeError) as err:
        return "error", str(err), None, time.time() - start
    path = tree / rel
    index = None
    if path.exists():
        lines = path.read_text().splitlines()
        index = locate(row, lines)
    if index is None:
        shutil.rmtree(tree, ignore_errors=True)
        return "gone", f"{rel}: old text not found", None, time.time() - start
    lines[index] = mutate(row, lines[index])
    path.write_text("\n".join(lines) + "\n")

    # The mutant must also pass slang, the other front end of make lint
    if rel.startswith("rtl/"):
        res = subprocess.run(["slang", "--quiet", "--top", "wd_lsu", "-F", "rtl/wd_lsu.f"],
                             cwd=tree, capture_output=True, text=True)
        errors = [l for l in (res.stdout + res.stderr).splitlines() if " error: " in l]
        if res.returncode or errors:
            shutil.rmtree(tree, ignore_errors=True)
            return "nobuild", ("slang: " + (errors[0] if errors else f"exit {res.returncode}"))[:160], \
                index + 1, time.time() - start

    # Tests that fail unmodified cannot judge the row
    commands = steps(test)
    bad = [c for c in commands if c in failing or c.split()[-1] in failing or "*" in failing]
    if bad:
        shutil.rmtree(tree, ignore_errors=True)
        return "error", "fails unmodified: " + " ".join(c.split()[-1] for c in bad), \
            index + 1, time.time() - start

    # A guarded row runs the schema models with its own select
    env = row_env(jobs)
    if guarded:
        shutil.rmtree(tree, ignore_errors=True)
        tree = schema["tree"]
        build = tree / "build" / mid
        shutil.rmtree(build, ignore_errors=True)
        link_models(tree / "build/mutant", build)
        commands = steps(test, f"build/{mid}")
        env["PLUSARGS"] = f"+MUTANT={int(mid[1:])}"

    # A row listed as not building only needs its build
    if listed == "nobuild":
        commands = commands[:1]
    verdict, detail, log = execute(commands, tree, env, expected_fail,
                                   ("killed", "nobuild", "error"),
                                   build if guarded else tree / "build/mutant")
    (dest / "log.txt").write_text(log)
    if not guarded:
        shutil.rmtree(tree, ignore_errors=True)
    return verdict, detail, index + 1, time.time() - start


def removal_kind(reason):
    text = reason.lower()
    if "line gone" in text or "line is gone" in text:
        return "gone"
    if "build" in text:
        return "nobuild"
    return None


def run(selection):
    begin = time.time()
    rows = read_table()
    if selection:
        rows = [r for r in rows if r[0] in selection or r[1] in selection]
    if not rows:
        print("mutants: no row selected")
        return 1

    waived = read_reasons(waivers)
    left = read_reasons(removed)
    if len(waived) > MAX_WAIVERS:
        print(f"mutants: {len(waived)} waivers, at most {MAX_WAIVERS} allowed")
        return 1

    cpus = os.cpu_count() or 2
    jobs = int(os.environ.get("JOBS", "2"))
    workers = int(os.environ.get("MUTANT_JOBS", str(max(1, cpus // jobs))))
    expected_fail = known_failures()
    work.mkdir(parents=True, exist_ok=True)

    # One copy holds every row that can be guarded, and the others get their own
    live = [r for r in rows if r[0] not in left]
    schema = {"tree": work / "schema/tree"}
    shutil.rmtree(work / "schema", ignore_errors=True)
    schema["guards"], own = build_schema(live, schema["tree"])
    print(f"mutants: {len(schema['guards'])} rows guarded in one copy, each resolving to "
          f"its own new line and the unmodified file; own copies: "
          + ", ".join(f"{mid} ({reason})" for mid, reason in sorted(own.items())))

    failing = baseline(live, expected_fail, jobs, schema["tree"]) if live else set()
    if failing:
        print("mutants: fails unmodified: " + " ".join(sorted(failing)))
    with ThreadPoolExecutor(max_workers=workers) as pool:
        verdicts = list(pool.map(
            lambda r: run_row(r, expected_fail, jobs, failing,
                              removal_kind(left.get(r[0], "")), schema),
            rows))

    counts = {}
    failures = 0
    report = []
    for row, (verdict, detail, line, seconds) in zip(rows, verdicts):
        mid, unit, rel, num = row[0], row[1], row[2], row[3]
        where = f"{rel}:{line or num}"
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
        text = {"killed": "killed", "survived": "SURVIVED", "waived": "survived, waived",
                "timeout": "SURVIVED (time-out, not a kill)", "nobuild": "NO-BUILD",
                "gone": "LINE-GONE", "left": "left the table", "error": "CANNOT RUN"}[verdict]
        print(f"{mid} {unit:5} {text:31} {seconds:5.0f} s  {where}  {detail}")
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
    args = sys.argv[2:]
    only = None
    if args[:1] == ["--class"] and len(args) > 1 and args[1] in ("control", "data"):
        only, args = args[1], args[2:]
    if len(args) >= 4 and sys.argv[1] == "draw":
        draw(args[0], int(args[1]), args[2], args[3:], only)
    elif len(sys.argv) >= 2 and sys.argv[1] == "run":
        sys.exit(run(sys.argv[2:]))
    else:
        print(__doc__)
        sys.exit(2)
