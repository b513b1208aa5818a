#!/usr/bin/env python3
# ============================================================================
# mutants.py  Draw and run one-line RTL mutants
# ============================================================================
import difflib, json, os, re, shutil, subprocess, sys, time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

USAGE = """usage: mutants.py draw [--class control|data] UNIT COUNT TEST FILE...
       mutants.py run [ID|UNIT...]"""
root = Path(__file__).resolve().parent.parent
folder = root / "dv/mutants"
work = Path(os.environ.get("BUILD", root / "build")).resolve() / "mutants"

# Fixed operator list, first match on a line wins
OPERATORS = [
    ("and_or",     r"&&", "||"),                       ("or_and",     r"\|\|", "&&"),
    ("eq_ne",      r"(?<![=!<>])==(?!=)", "!="),       ("ne_eq",      r"!=(?!=)", "=="),
    ("lt_ge",      r"(?<![<\-=])<(?![<=])", ">="),     ("gt_le",      r"(?<![\->=])>(?![>=])", "<="),
    ("bit_and_or", r"(?<![&])&(?![&=])", "|"),         ("bit_or_and", r"(?<![|])\|(?![|=])", "&"),
    ("one_zero",   r"1'b1", "1'b0"),                   ("zero_one",   r"1'b0", "1'b1"),
    ("drop_not",   r"~(?=[A-Za-z_(])", ""),            ("drop_lnot",  r"!(?=[A-Za-z_(])", ""),
    ("add_sub",    r"(?<![+])\+(?![+:=])", "-"),       ("sub_add",    r"(?<![\-])-(?![\-:=>])", "+"),
    ("xor_or",     r"\^", "|"),
]
CONTROL = re.compile(r"\b(if|for|case|valid|ready|state|kill|flush|stall|hit|grant|en)\b|_valid|_ready|_en\b")
DECL = re.compile(r"^\s*[A-Za-z_][\w:]*(\s*\[[^\]]*\])*\s+[A-Za-z_]\w*(\s*\[[^\]]*\])*\s*(,\s*[A-Za-z_]\w*\s*)*;")
SKIP = re.compile(r"^\s*(//|import|module|endmodule|parameter|localparam|typedef|input|output|logic\s|`)")

# Runner output
TIMEOUT = re.compile(r"no verdict, exit (124|137)\b")
BUILD_FAILED = re.compile(r"^BUILD ERROR|^build \d+ failed|FAIL build of \d+ failed", re.M)
FRONT_END = re.compile(r"^%Error(-[A-Z]+)?: (rtl|dv|\S*/rtl)/\S+:\d+", re.M)
UNIT_ERROR = re.compile(r"^(?:\[\d+\] )?(%Error: .*|ERROR .*)$", re.M)
TOP_RUN = "bash dv/tb/run.sh "

# Schema select and Verible node tags
SELECT = "wd_mutant_pkg::mutant_sel"
SELECT_PACKAGE = """package wd_mutant_pkg;
  function automatic int unsigned plusarg_select();
    int unsigned value = 0;
    void'($value$plusargs("MUTANT=%d", value));
    return value;
  endfunction
  int unsigned mutant_sel = plusarg_select();
endpackage
"""
EXPRESSION = set("""kExpression kBinaryExpression kUnaryPrefixExpression kConditionExpression kNumber
    kFunctionCall kReference kParenGroup kConcatenationExpression""".split())
CONSTANT = set("""kLoopGenerateConstruct kGenerateIf kConditionalGenerateConstruct kCaseGenerateConstruct
    kParamDeclaration kPackedDimensions kUnpackedDimensions kDeclarationDimensions kDimensionRange
    kDimensionSlice kDimensionScalar kTypeDeclaration kGenvarDeclaration""".split())
STATEMENT = set("""kBlockItemStatementList kGenerateItemList kModuleItemList kContinuousAssignmentStatement
    kAlwaysStatement kFunctionItemList""".split())

def read_rows(name):
    lines = (folder / name).read_text().splitlines()
    return [line.split("\t") for line in lines if line and not line.startswith("#")]

def run_shell(command, cwd, env=None):
    res = subprocess.run(command, shell=True, cwd=cwd, env=env, text=True,
                         stdout=subprocess.PIPE, stderr=subprocess.STDOUT)
    return res.returncode, res.stdout

# ----------------------------------------------------------------------------
# Drawing and applying rows
# ----------------------------------------------------------------------------

def eligible(path):
    for num, text in enumerate(path.read_text().splitlines(), 1):
        code = text.split("//")[0]
        if not code.strip() or SKIP.match(code) or DECL.match(code) or "assert" in code or "$" in code:
            continue
        for name, pattern, replacement in OPERATORS:
            if match := re.search(pattern, code):
                yield num, text, text[:match.start()] + replacement + text[match.end():], name, CONTROL.search(code)
                break

def draw(unit, count, test, files, only):
    rows = read_rows("table.tsv")
    taken = {(row[2], row[3]) for row in rows}
    pool = {True: {}, False: {}}
    for name in files:
        rel = str(Path(name).resolve().relative_to(root))
        for num, old, new, op, ctrl in eligible(root / rel):
            if (rel, str(num)) not in taken:
                pool[bool(ctrl)][f"{rel}\t{num}\t{op}"] = [rel, str(num), "control" if ctrl else "data", op, old, new]

    # Seeded as in the shuf manual, from the unit and the table length
    control = (count + 1) // 2 if only is None else count * (only == "control")
    text, number = (folder / "table.tsv").read_text(), len(rows)
    for ctrl, wanted in ((True, control), (False, count - control)):
        seeded = f"shuf --random-source=<(openssl enc -aes-256-ctr -pass pass:{unit}-{len(rows)}-{ctrl} " \
                 "-nosalt -pbkdf2 </dev/zero 2>/dev/null)"
        picks = subprocess.run(["bash", "-c", seeded], input="".join(p + "\n" for p in pool[ctrl]), text=True,
                               capture_output=True, check=True).stdout.splitlines() if wanted else []
        for pick in [p for p in picks if p][:wanted]:
            number += 1
            text += "\t".join([f"M{number:02d}", unit] + pool[ctrl][pick] + [test]) + "\n"
    (folder / "table.tsv").write_text(text)
    print(f"{number - len(rows)} rows added for {unit}")

def locate(row, lines):
    num, old = int(row[3]), row[6]
    if num <= len(lines) and lines[num - 1] == old:
        return num - 1
    found = [i for i, line in enumerate(lines) if line == old] or \
            [i for i, line in enumerate(lines) if line.strip() == old.strip()]
    if len(found) < 2:
        return found[0] if found else None

    # Several lines carry the text, so the drawn line is followed through a
    # diff from the file as it was when the row entered the table
    status, commits = run_shell(f"git log --reverse --format=%H -S '{row[0]}\t' -- dv/mutants/table.tsv", root)
    status, before = run_shell(f"git show {commits.split()[0]}:{row[2]}", root) if commits.strip() else (1, "")
    before = before.splitlines() if status == 0 else []
    if num <= len(before) and before[num - 1].strip() == old.strip():
        for a, b, size in difflib.SequenceMatcher(None, before, lines, autojunk=False).get_matching_blocks():
            if a <= num - 1 < a + size and b + num - 1 - a in found:
                return b + num - 1 - a
    return min(found, key=lambda i: abs(i - (num - 1)))

def mutate(row, line):
    return row[7] if line == row[6] else line.replace(row[6].strip(), row[7].strip(), 1)

def copy_tree(tree):
    # Coverage counters are left out, because no verdict reads them
    for name in ("rtl", "dv", "include"):
        shutil.copytree(root / name, tree / name, ignore=shutil.ignore_patterns("build", "obj_dir"))
    listing = tree / "dv/checkers/wd_checkers.f"
    listing.write_text("".join(line + "\n" for line in listing.read_text().splitlines() if line[:10] != "--coverage"))

# ----------------------------------------------------------------------------
# Mutant schema
# ----------------------------------------------------------------------------

def syntax_nodes(text):
    res = subprocess.run(["verible-verilog-syntax", "--export_json", "--printtree", "-"],
                         input=text, capture_output=True, text=True)
    try:
        top = next(iter(json.loads(res.stdout).values()))["tree"]
    except (ValueError, TypeError, KeyError, StopIteration):
        return None
    nodes = []
    def walk(node, above):
        if node is None or "children" not in node:
            return node and (node["start"], node["end"])
        spans = [s for s in (walk(child, above + (node["tag"],)) for child in node["children"]) if s]
        if spans:
            nodes.append((spans[0][0], spans[-1][1], node["tag"], above))
        return spans and (spans[0][0], spans[-1][1])
    walk(top, ())
    return nodes

def guard(row, text, index):
    # Smallest expression around the fault that parses whole in both files
    lines = text.split("\n")
    old, new = lines[index], mutate(row, lines[index])
    head = len(os.path.commonprefix([old, new]))
    tail = len(os.path.commonprefix([old[head:][::-1], new[head:][::-1]]))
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
        if next((outer for outer in reversed(above) if outer in CONSTANT | STATEMENT), None) in CONSTANT:
            return "the fault is in a constant expression"
        if (start, end + shift) in after_spans:
            return start, end, text[start:end], mutant[start:end + shift]
    return "no whole expression holds the fault"

def build_schema(rows, tree):
    copy_tree(tree)
    home = tree / "rtl/common/wd_pkg.sv"
    home.write_text(SELECT_PACKAGE + "\n" + home.read_text())
    own, by_file, listing = {}, {}, []
    for row in rows:
        text = (tree / row[2]).read_text() if (tree / row[2]).exists() else ""
        index = locate(row, text.split("\n")) if text else None
        found = "old text not found" if index is None else guard(row, text, index)
        if isinstance(found, str):
            own[row[0]] = found
        else:
            by_file.setdefault(row[2], []).append((row, index) + found)

    for rel, entries in sorted(by_file.items()):
        original = text = (tree / rel).read_text()
        placed = []
        for row, index, start, end, old, new in sorted(entries, key=lambda e: -e[2]):
            if any(start < e and s < end for s, e, *_ in placed):
                own[row[0]] = "its expression holds another guarded row"
                continue
            wrapper = f"(({SELECT} == {int(row[0][1:])}) ? ({new}) : ({old}))"
            text = text[:start] + wrapper + text[end:]
            placed.append((start, end, row, index, wrapper, old, new))
            listing.append(f"{row[0]}\t{rel}:{index + 1}\t{' '.join(wrapper.split())}\n")

        # Resolved in text, the guards give the unmodified file and each mutant
        for selected in [None] + [p[2] for p in placed]:
            resolved, lines = text, original.split("\n")
            for _, _, row, index, wrapper, old, new in placed:
                resolved = resolved.replace(wrapper, new if row is selected else old, 1)
                lines[index] = mutate(row, lines[index]) if row is selected else lines[index]
            if resolved != "\n".join(lines):
                raise RuntimeError(f"{rel}: guard of {selected[0] if selected else 'no row'} does not resolve")
        (tree / rel).write_text(text)
    (tree.parent / "guards.txt").write_text("".join(sorted(listing)))
    return {row[0] for row in rows} - own.keys(), own

def link_schema(schema, mid):
    # Each guarded row runs the shared models from a build folder of its own
    for path in (schema / "build/mutant").rglob("*"):
        if path.is_file() and path.name in ("tb", "wd_rvt_tb", "rtl_dir", "stamp"):
            link = schema / "build" / mid / path.relative_to(schema / "build/mutant")
            link.parent.mkdir(parents=True, exist_ok=True)
            (os.link if path.name in ("tb", "wd_rvt_tb") else shutil.copy2)(path, link)

# ----------------------------------------------------------------------------
# Running
# ----------------------------------------------------------------------------

def steps(test, build="build/mutant"):
    command = test.replace("{build}", build)
    prefix, _, names = command.partition(TOP_RUN + build + " ")
    return [f"{prefix}{TOP_RUN}{build} {name}" for name in names.split()] if names.strip() else [command]

def execute(commands, tree, build, env):
    log, timed_out = "", []
    for command in commands:
        status, output = run_shell(command, tree, env)
        log += f"$ {command}\n{output}"
        if BUILD_FAILED.search(output):
            built = "".join(path.read_text(errors="replace")[-4000:] for path in build.glob("*/build.log"))
            return ("no-build", "Verilator rejects the mutant") if FRONT_END.search(built) else \
                ("cannot-run", "build failed"), log + built

        # A test that stops with no verdict and no error message has crashed
        for name, reason in re.findall(r"^TEST (\S+) FAIL(.*)$", output, re.M):
            name, reason = name.split(":")[-1], reason.strip()
            crashed = reason.startswith("no verdict") and not re.search(r"%Error|Assertion failed", reason)
            if TIMEOUT.search(reason):
                timed_out.append(name)
            else:
                return ("cannot-run" if crashed else "killed", f"{name} {reason}".strip()[:160]), log

        # The unit testbench leaves its first error in its run log
        if re.search(r"^RUN \S+ FAIL", output, re.M):
            errors = [line for path in build.glob("*/run.log")
                      for line in UNIT_ERROR.findall(path.read_text(errors="replace"))]
            log += "".join(line + "\n" for line in errors)[:2000]
            return ("killed", "unit testbench: " + errors[0][:120]) if errors else \
                ("cannot-run", "unit testbench stopped without a verdict"), log
        if status and not re.search(r"^TEST \S+ FAIL", output, re.M):
            return ("cannot-run", f"exit {status} with no failing verdict"), log
    return ("time-out", "wall-clock time-out in " + " ".join(timed_out)) if timed_out else ("survived", ""), log

def baseline(rows, tree, env):
    # Row commands that fail on the schema models with no row selected
    commands = list(dict.fromkeys(step for row in rows for step in steps(row[8])))
    top = [c for c in commands if c.startswith(TOP_RUN)]
    failing, log = set(), ""
    for command in [c for c in commands if c not in top]:
        status, output = run_shell(command, tree, env)
        log += f"$ {command}\n{output}"
        failing |= {command} if status else set()
    if top:
        status, output = run_shell(" ".join(top[:1] + [c.split()[-1] for c in top[1:]]), tree, env)
        failed = set(re.findall(r"^TEST (\S+) FAIL", output, re.M))
        failing |= {c for c in top if c.split()[-1] in failed or (status and not failed)}
        log += output
    (work / "baseline.txt").write_text(log)
    return failing

def run_row(row, env, guarded, failing, schema):
    mid, rel, dest = row[0], row[2], work / row[0]
    tree, commands = dest / "tree", steps(row[8])
    shutil.rmtree(dest, ignore_errors=True)
    copy_tree(tree)
    lines = (tree / rel).read_text().splitlines() if (tree / rel).exists() else []
    index = locate(row, lines)
    if index is None:
        return "line-gone", f"{rel}: old text not found", None
    lines[index] = mutate(row, lines[index])
    (tree / rel).write_text("\n".join(lines) + "\n")

    # slang, the other front end of make lint, must accept the mutant
    slang = "slang --quiet --top wd_lsu -F rtl/wd_lsu.f"
    status, output = run_shell(slang, tree) if rel.startswith("rtl/") else (0, "")
    errors = [line for line in output.splitlines() if " error: " in line] + [f"exit {status}"]
    if status or len(errors) > 1:
        return "no-build", f"slang: {errors[0]}"[:160], index + 1
    if bad := [c.split()[-1] for c in commands if c in failing]:
        return "cannot-run", "fails unmodified: " + " ".join(bad), index + 1

    if mid in guarded:
        link_schema(schema, mid)
        verdict, log = execute(steps(row[8], f"build/{mid}"), schema, schema / "build" / mid,
                               dict(env, PLUSARGS=f"+MUTANT={int(mid[1:])}"))
    else:
        verdict, log = execute(commands, tree, tree / "build/mutant", env)
    (dest / "log.txt").write_text(log)
    return verdict + (index + 1,)

def run(selection):
    begin = time.time()
    rows = [r for r in read_rows("table.tsv") if not selection or r[0] in selection or r[1] in selection]
    waived, left = ({row[0]: "\t".join(row[1:]).strip() for row in read_rows(name) if row[0].strip()}
                    for name in ("waivers.tsv", "removed.tsv"))
    if not rows or len(waived) > 2:
        print(f"mutants: {len(rows)} rows selected, {len(waived)} waivers of at most 2")
        return 1

    # A removed row names its reason, a line gone or a mutant that does not build
    listed = {mid: "line-gone" if re.search(r"line (is )?gone", reason.lower()) else
              "no-build" if "build" in reason.lower() else None for mid, reason in left.items()}
    env = {k: v for k, v in os.environ.items() if k not in ("RTL_DIR", "BUILD_DIR")}
    env.update(JOBS=os.environ.get("JOBS", "2"), BUILD_PARALLEL="1", OPT_FAST="-O0", OPT_SLOW="-O0")

    # One copy holds every row that can be guarded, and the others get their own
    schema = work / "schema/tree"
    shutil.rmtree(schema.parent, ignore_errors=True)
    live = [r for r in rows if r[0] not in left]
    guarded, own = build_schema(live, schema)
    print("mutants: own copies: " + (", ".join(f"{mid} ({why})" for mid, why in sorted(own.items())) or "none"))
    failing = baseline(live, schema, env) if live else set()
    if failing:
        print("mutants: fails unmodified: " + " ".join(sorted(c.split()[-1] for c in failing)))

    def timed(row):
        start = time.time()
        verdict = run_row(row, env, guarded, failing, schema)
        shutil.rmtree(work / row[0] / "tree", ignore_errors=True)
        return verdict + (time.time() - start,)
    with ThreadPoolExecutor(max_workers=max(1, (os.cpu_count() or 2) // int(env["JOBS"]))) as pool:
        verdicts = list(pool.map(timed, rows))

    # A waiver or removal that holds passes its row, any other verdict but a kill fails
    counts = {}
    for (mid, unit, rel, number, *_), (verdict, detail, line, seconds) in zip(rows, verdicts):
        if verdict == "survived" and mid in waived:
            verdict, detail = "waived", waived[mid]
        elif verdict in ("line-gone", "no-build") and listed.get(mid) == verdict:
            verdict, detail = "left", left[mid]
        elif listed.get(mid):
            detail = f"listed as removed ({left[mid]}), but {verdict}: {detail}"
        label = verdict if verdict in ("killed", "waived", "left") else verdict.upper()
        counts[label] = counts.get(label, 0) + 1
        print(f"{mid} {unit:5} {label:10} {seconds:5.0f} s  {rel}:{line or number}  {detail}")
    failed = any(label.isupper() for label in counts)
    print("mutants: " + ", ".join(f"{count} {label}" for label, count in sorted(counts.items()))
          + f", of {len(rows)} rows in {time.time() - begin:.0f} s: {'FAIL' if failed else 'PASS'}")
    return int(failed)

if __name__ == "__main__":
    sys.setrecursionlimit(max(sys.getrecursionlimit(), 20000))
    args = sys.argv[1:]
    only = args[2] if args[:2] == ["draw", "--class"] and args[2:3] in (["control"], ["data"]) else None
    args = args[:1] + args[3:] if only else args
    if args[:1] == ["draw"] and len(args) >= 5:
        draw(args[1], int(args[2]), args[3], args[4:], only)
    elif args[:1] == ["run"]:
        sys.exit(run(args[1:]))
    else:
        print(USAGE)
        sys.exit(2)
