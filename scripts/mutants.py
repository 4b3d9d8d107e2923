#!/usr/bin/env python3

import argparse
import csv
import hashlib
import os
import resource
import re
import shutil
import subprocess
import sys
import tempfile
import time
from collections import Counter
from concurrent.futures import ThreadPoolExecutor

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
TABLE = os.path.join(ROOT, "dv", "mutants.tsv")
COLUMNS = ["id", "file", "line", "old", "new", "test", "waiver"]
SHARED = {"flm_pkg.sv", "flm_ram_1p.sv", "flm_ram_1r1w.sv", "flm_sync.sv", "flm_rst_sync.sv"}
TREE = ["Makefile", "rtl", "dv", "include", "scripts", "formal"]
TIMEOUT = int(os.environ.get("MUTANT_TIMEOUT", "1200"))
PROOF_TIMEOUT = int(os.environ.get("MUTANT_PROOF_TIMEOUT", "1800"))
# The requirements allow two survivors waived with a written reason and no proof.
WAIVED_LIMIT = 2
# Shares of the 30 mutants in proportion to each unit's lines of logic at the first draw
# (non-blank, non-comment lines outside the simulation-only sections).
SHARES = {"tcm_log": 3, "rollback": 7, "can_guardian": 3, "regs": 2, "commit_buf": 9,
          "comparator": 6}
# Files that more than one unit testbench compiles belong to one unit.
OWNER = {"rtl/flm_secded_enc.sv": "tcm_log", "rtl/flm_secded_dec.sv": "tcm_log"}
# Every mutant starts from the objects of its unit's base build and compiles again only
# the generated files that its change alters. The base build in turn starts from the
# test target's build of the same testbench when there is one. Both are set from the
# build folder in main().
MUTANTS = os.path.join(ROOT, "build", "mutants")
BASE = os.path.join(MUTANTS, "base")
TESTED = os.path.join(ROOT, "build", "unit")
# A copy builds in the same folder below its root as the tree does, so that the relative
# paths in the generated makefiles match those of the test build.
TREE_BUILD = "build"

SKIP = re.compile(
    r"^\s*($|`|\.|\)|end\s*(:\s*\w+)?$|end\s+else\s+begin|else\s+begin|end(case|module|function)|"
    r"begin|module|import|input|output|logic|localparam|parameter|typedef|genvar|for\s|function|"
    r"always|assert|cover|property|default\s+(disable|clocking)|[a-z]_\w+\s*:|[A-Z][A-Z0-9_]*\s*=)")
NOT_LOGIC = re.compile(r"begin\s*:\s*gen_\w+|if \(!rst_n")
CONTROL = re.compile(r"\b(if|case)\b|state|valid|ready|_req\b|_ack\b|busy|done|full|empty")


def invert_if(code):
    start = code.find("if (")
    if start < 0:
        return None
    depth = 0
    for pos in range(start + 3, len(code)):
        depth += {"(": 1, ")": -1}.get(code[pos], 0)
        if depth == 0:
            return code[:start + 4] + "!(" + code[start + 4:pos] + ")" + code[pos:]
    return None


def replace_first(pattern, replacement):
    def apply(code):
        new = re.sub(pattern, replacement, code, count=1)
        return new if new != code else None
    return apply


# Fixed operator list, in the order used to pick one.
OPERATORS = [
    ("eq-to-ne", replace_first(r" == ", " != ")),
    ("ne-to-eq", replace_first(r" != ", " == ")),
    ("and-to-or", replace_first(r" && ", " || ")),
    ("or-to-and", replace_first(r" \|\| ", " && ")),
    ("bitand-to-bitor", replace_first(r" & ", " | ")),
    ("bitor-to-bitand", replace_first(r" \| ", " & ")),
    ("plus-to-minus", replace_first(r" \+ ", " - ")),
    ("minus-to-plus", replace_first(r" - ", " + ")),
    ("lt-to-le", replace_first(r" < ", " <= ")),
    ("gt-to-ge", replace_first(r" > ", " >= ")),
    ("ge-to-gt", replace_first(r" >= ", " > ")),
    ("invert-if", invert_if),
    ("zero-to-one", replace_first(r"1'b0", "1'b1")),
    ("one-to-zero", replace_first(r"1'b1", "1'b0")),
    ("drop-term", replace_first(r" (&&|\|\||&|\|) !?~?[\w.\[\]:']+", "")),
    ("drop-not", replace_first(r"(?<![!=<>])[!~](?=[\w(])", "")),
]


def split_comment(text):
    pos = text.find("//")
    return (text, "") if pos < 0 else (text[:pos], text[pos:])


def logic_lines(path):
    """Numbered non-blank lines of one RTL file outside simulation-only sections."""
    skip_depth = 0
    with open(os.path.join(ROOT, path)) as handle:
        lines = handle.read().split("\n")
    for number, text in enumerate(lines, 1):
        directive = split_comment(text)[0].strip()
        if directive.startswith("`ifndef SYNTHESIS") or skip_depth and directive.startswith("`if"):
            skip_depth += 1
        elif skip_depth and directive.startswith("`endif"):
            skip_depth -= 1
        elif not skip_depth and directive:
            yield number, text


def candidates(path):
    """Logic lines of one RTL file with their applicable operators."""
    # A line that has moved is found again by its text, so only unique lines are drawn.
    with open(os.path.join(ROOT, path)) as handle:
        copies = Counter(line.strip() for line in handle)
    found = []
    for number, text in logic_lines(path):
        code, _ = split_comment(text)
        if (SKIP.match(code) or NOT_LOGIC.search(code) or text.endswith("\\")
                or copies[text.strip()] > 1):
            continue
        ops = [name for name, op in OPERATORS if op(code) is not None]
        if ops:
            found.append((path, number, text, ops, bool(CONTROL.search(code))))
    return found


def read_table():
    if not os.path.exists(TABLE):
        return []
    with open(TABLE, newline="") as handle:
        return list(csv.DictReader(handle, delimiter="\t"))


def write_table(rows):
    with open(TABLE, "w", newline="") as handle:
        writer = csv.DictWriter(handle, COLUMNS, delimiter="\t", lineterminator="\n")
        writer.writeheader()
        for row in rows:
            writer.writerow({key: row.get(key, "") for key in COLUMNS})


def shuffled(items, count, seed):
    """Picks count items with shuf, fed a byte stream derived from the seed."""
    if count <= 0 or not items:
        return []
    with tempfile.TemporaryDirectory() as tmp:
        source = os.path.join(tmp, "random")
        with open(source, "wb") as handle:
            for block in range(4096):
                handle.write(hashlib.sha256(f"{seed}/{block}".encode()).digest())
        listing = os.path.join(tmp, "lines")
        with open(listing, "w") as handle:
            handle.write("".join(f"{index}\n" for index in range(len(items))))
        out = subprocess.run(["shuf", "-n", str(count), f"--random-source={source}", listing],
                             check=True, capture_output=True, text=True).stdout
    return [items[int(index)] for index in out.split()]


def unit_files(unit):
    with open(os.path.join(ROOT, "dv", "unit", unit, "files.f")) as handle:
        paths = [line.strip() for line in handle]
    return [path for path in paths if path.startswith("rtl/") and path.endswith(".sv")
            and os.path.basename(path) not in SHARED and OWNER.get(path, unit) == unit]


def added_lines(path, since):
    """Line numbers of path that were added or changed since the given revision."""
    diff = subprocess.run(["git", "-C", ROOT, "diff", "-U0", since, "--", path],
                          check=True, capture_output=True, text=True).stdout
    lines = set()
    for start, count in re.findall(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", diff, re.M):
        first = int(start)
        lines.update(range(first, first + int(count or "1")))
    return lines


def draw(args):
    rows = read_table()
    test = args.test or f"unit/{args.unit}"
    count = args.count
    if count is None:
        count = SHARES[args.unit] - sum(row["test"] == test for row in rows)
    taken = {(row["file"], row["old"]) for row in rows}
    pool = [c for path in (args.files or unit_files(args.unit)) for c in candidates(path)
            if (c[0], c[2].strip()) not in taken]
    if args.since:
        pool = [c for c in pool if c[1] in added_lines(c[0], args.since)]
    control = [c for c in pool if c[4]]
    data = [c for c in pool if not c[4]]
    # Half of the whole table is control logic, so this draw makes up the balance.
    drawn_control = sum(bool(CONTROL.search(split_comment(row["old"])[0])) for row in rows)
    want_control = min(len(control), count, max(0, (len(rows) + count + 1) // 2 - drawn_control))
    picked = shuffled(control, want_control, f"{args.seed}/{args.unit}/control")
    picked += shuffled(data, count - len(picked), f"{args.seed}/{args.unit}/data")
    if len(picked) < count:
        rest = [c for c in control if c not in picked]
        picked += shuffled(rest, count - len(picked), f"{args.seed}/{args.unit}/rest")
    next_id = 1 + max([int(row["id"][1:]) for row in rows] or [0])
    for path, number, text, ops, _ in picked:
        digest = hashlib.sha256(f"{args.seed}/{path}/{number}".encode()).digest()
        name = ops[digest[0] % len(ops)]
        code, comment = split_comment(text)
        new = dict(OPERATORS)[name](code) + comment
        rows.append({"id": f"M{next_id:03d}", "file": path, "line": number,
                     "old": text.strip(), "new": new.strip(), "test": test, "waiver": ""})
        print(f"M{next_id:03d} {path}:{number} {name}")
        next_id += 1
    write_table(rows)


def apply(row, tree):
    """Mutates the copy in tree and returns the line used, or None when the line is gone."""
    path = os.path.join(tree, row["file"])
    if not os.path.exists(path):
        return None
    with open(path) as handle:
        lines = handle.read().split("\n")
    number = int(row["line"]) - 1
    if number >= len(lines) or lines[number].strip() != row["old"]:
        # The line has moved. Only a unique exact match stands for it.
        matches = [index for index, text in enumerate(lines) if text.strip() == row["old"]]
        if len(matches) != 1:
            return None
        number = matches[0]
    indent = lines[number][:len(lines[number]) - len(lines[number].lstrip())]
    lines[number] = indent + row["new"]
    with open(path, "w") as handle:
        handle.write("\n".join(lines))
    return number + 1


# The shell's times after the test gives the processor time of everything it ran.
TIMES = re.compile(r"^(\d+)m([\d.]+)s (\d+)m([\d.]+)s$", re.M)


def test(tree, kind, name, limit, reuse="", stop_at_fail=False):
    """Runs one test in tree and returns its exit status (3 is a time-out), its output and
    the processor time it took in seconds (None after a time-out). A unit test run with
    stop_at_fail ends at its first failed check."""
    if kind == "unit":
        command = ["scripts/unit_test.sh", name, "1", f"{TREE_BUILD}/unit"]
    else:
        command = ["make", "--no-print-directory", "top-test", f"TOP_TESTS={name}"]
    command = ["bash", "-c", '"$@"; status=$?; times; exit $status', "bash"] + command
    env = dict(os.environ, UNIT_TIMEOUT=str(limit), UNIT_REUSE=reuse, UNIT_SAME_RUN="1",
               UNIT_STOP_AT_FAIL="1" if stop_at_fail else "")
    env.pop("MAKEFLAGS", None)
    try:
        result = subprocess.run(command, cwd=tree, env=env, capture_output=True, text=True,
                                timeout=TIMEOUT)
    except subprocess.TimeoutExpired:
        return 3, "wall-clock time-out", None
    times = TIMES.findall(result.stdout)
    output = TIMES.sub("", result.stdout).strip() + result.stderr
    cpu = sum(60 * int(m) + float(s) for m, s in zip(times[-1][::2], times[-1][1::2])) \
        if times else None
    if kind == "top":
        # Make ends with status 2 on a failed test as well as on a build error, so the
        # test's own result line decides.
        results = [line for line in output.splitlines() if line.startswith(f"top/{name}:")]
        if not results:
            return 2, output, cpu
        if "wall-clock time-out" in results[-1]:
            return 3, output, cpu
        passed = results[-1][len(name) + 5:].lstrip().startswith("PASS")
        return (0 if passed else 1), output, cpu
    if result.returncode == 2 or "build error" in output:
        return 2, output, cpu
    return result.returncode, output, cpu


def run_base(unit):
    """Builds and runs one unit testbench on the unmutated copy."""
    start = time.time()
    tested = os.path.join(TESTED, unit)
    reuse = tested if os.access(os.path.join(tested, f"tb_{unit}"), os.X_OK) else ""
    status, output, _ = test(BASE, "unit", unit, TIMEOUT, reuse=reuse)
    seconds = time.time() - start
    objects = os.path.join(BASE, TREE_BUILD, "unit", unit)
    # The limit is for the run alone. A base on reused objects builds almost nothing, so
    # its margin is wider than that of a base built anew. A base whose binary is that of
    # the test build is not run again, and takes the time of that run.
    try:
        with open(os.path.join(objects, "result.txt")) as handle:
            run_seconds = int(handle.read().split("\n")[1].split()[1])
    except (OSError, IndexError, ValueError):
        run_seconds = seconds
    setting = (max(300, int(10 * max(seconds, run_seconds))), objects)
    return unit, status == 0, setting, seconds, output.strip(), bool(reuse)


def proof_of(row):
    """The equivalence proof of one row, or None when it has none."""
    path = os.path.join("formal", f"mutant_{row['id'].lower()}.eqy")
    return path if os.path.exists(os.path.join(ROOT, path)) else None


def prove(row, source):
    """Runs the eqy proof of one row on gold and gate copies of the RTL in source.

    Returns True only for a proof that eqy finished with every partition proved, and the
    lines of its log that say so or say why not."""
    proof = proof_of(row)
    work = os.path.join(MUTANTS, f"proof_{row['id']}")
    shutil.rmtree(work, ignore_errors=True)
    for side in ("gold", "gate"):
        shutil.copytree(os.path.join(source, "rtl"), os.path.join(work, side, "rtl"))
    shutil.copytree(os.path.join(source, "formal"), os.path.join(work, "formal"))
    if apply(row, os.path.join(work, "gate")) is None:
        return False, ["line gone"]
    command = ["eqy", "-f", "-j", "1", "-d", "eqy", proof]
    env = dict(os.environ, TMPDIR="/tmp")
    env.pop("MAKEFLAGS", None)
    try:
        result = subprocess.run(command, cwd=work, env=env, capture_output=True, text=True,
                                timeout=PROOF_TIMEOUT)
    except subprocess.TimeoutExpired:
        return False, [f"eqy wall-clock time-out after {PROOF_TIMEOUT} s"]
    except OSError as error:
        return False, [f"eqy did not start: {error}"]
    output = result.stdout + result.stderr
    verdict = re.compile(r"(Successfully proved designs|Failed to prove|ERROR|DONE \()")
    lines = [line.strip() for line in output.splitlines() if verdict.search(line)]
    proved = (result.returncode == 0 and "DONE (PASS, rc=0)" in output
              and "Successfully proved designs equivalent" in output)
    return proved, lines or [f"no verdict from eqy, exit status {result.returncode}"]


def run_one(row, settings):
    start = time.time()
    tree = os.path.join(MUTANTS, row["id"])
    shutil.rmtree(tree, ignore_errors=True)
    shutil.copytree(BASE, tree, ignore=shutil.ignore_patterns("build"))
    line = apply(row, tree)
    if line is None:
        return row, "removed", "line gone"
    kind, name = row["test"].split("/", 1)
    if kind == "unit":
        limit, objects = settings[name]
        status, output, cpu = test(tree, kind, name, limit, reuse=objects, stop_at_fail=True)
    else:
        status, output, cpu = test(tree, kind, name, TIMEOUT)
    results = [text for text in output.splitlines() if text.startswith(f"{row['test']}:")]
    notes = [f"at line {line}"] if line != int(row["line"]) else []
    if results and status in (0, 1):
        notes.append(results[-1][len(row["test"]) + 2:][:160])
    notes.append(f"{time.time() - start:.0f} s" +
                 (f", {cpu:.0f} s of CPU" if cpu is not None else ""))
    outcome = "killed"
    if status == 2:
        outcome = "removed"
        notes.insert(0, "does not build")
    elif status == 3:
        outcome = "survived"
        notes.insert(0, "wall-clock time-out")
    elif status == 0:
        outcome = "survived"
        notes.insert(0, "test passed")
    else:
        shutil.rmtree(tree, ignore_errors=True)
    # A survivor with a proof is equivalent only where eqy proves it. An undecided or
    # failed proof leaves it a survivor without a waiver.
    if outcome == "survived" and proof_of(row):
        proof_start = time.time()
        proved, lines = prove(row, BASE)
        outcome = "proved" if proved else "unproved"
        notes.append(f"{proof_of(row)} {'passed' if proved else 'FAILED'} in "
                     f"{time.time() - proof_start:.0f} s: " + "; ".join(lines))
    return row, outcome, ", ".join(notes)


def run(args):
    start = time.time()
    rows = [row for row in read_table() if not args.id or row["id"] in args.id]
    shutil.rmtree(BASE, ignore_errors=True)
    os.makedirs(BASE)
    for item in TREE:
        source = os.path.join(ROOT, item)
        if os.path.isdir(source):
            shutil.copytree(source, os.path.join(BASE, item))
        elif os.path.exists(source):
            shutil.copy(source, BASE)
    units = sorted({row["test"][5:] for row in rows if row["test"].startswith("unit/")})
    settings = {}
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for unit, passed, setting, seconds, line, reused in pool.map(run_base, units):
            origin = "on the objects of the test build" if reused else "built anew"
            print(f"base {line} in {seconds:.0f} s, {origin}")
            if not passed:
                print(f"mutants: the unmutated unit/{unit} does not pass, no mutant was run")
                return 1
            settings[unit] = setting
        killed = survived = unwaived = proved = waived = 0
        removed = []
        # The mutants of the slowest units start first, and the lines come out in table order.
        slowest = sorted(rows, key=lambda row: -settings.get(row["test"][5:], (0,))[0])
        done = {row["id"]: result for row, *result in
                pool.map(lambda row: run_one(row, settings), slowest)}
        for row in rows:
            outcome, reason = done[row["id"]]
            note = f" ({reason})" if reason else ""
            if outcome == "killed":
                killed += 1
            elif outcome == "removed":
                removed.append(row["id"])
                outcome = "removed from the table"
            elif outcome == "proved":
                survived += 1
                proved += 1
                outcome = "survived, proved equivalent"
            elif outcome == "unproved":
                survived += 1
                unwaived += 1
                outcome = "survived, equivalence not proved"
            else:
                survived += 1
                if row.get("waiver"):
                    waived += 1
                    note += f", waived: {row['waiver']}"
                else:
                    unwaived += 1
            print(f"{row['id']} {row['file']}:{row['line']} {row['test']}: {outcome}{note}")
    if removed:
        write_table([row for row in read_table() if row["id"] not in removed])
    usage = resource.getrusage(resource.RUSAGE_CHILDREN)
    print(f"mutants: {killed} killed, {survived} survived ({proved} proved equivalent, "
          f"{waived} waived without a proof, {unwaived} neither), {len(removed)} removed "
          f"in {time.time() - start:.0f} s, {usage.ru_utime + usage.ru_stime:.0f} s of CPU")
    if waived > WAIVED_LIMIT:
        print(f"mutants: {waived} survivors waived without a proof, more than the "
              f"{WAIVED_LIMIT} allowed")
    return 1 if unwaived or waived > WAIVED_LIMIT or not rows else 0


def prove_rows(args):
    """Runs the proofs of the named rows on the working tree, without their tests."""
    rows = [row for row in read_table() if row["id"] in args.id]
    status = 0 if rows else 1
    for row in rows:
        if not proof_of(row):
            print(f"{row['id']}: no proof in formal/")
            status = 1
            continue
        proved, lines = prove(row, ROOT)
        for line in lines:
            print(f"{row['id']}: {line}")
        print(f"{row['id']}: {proof_of(row)} {'PASS' if proved else 'FAIL'}")
        status |= 0 if proved else 1
    return status


def main():
    parser = argparse.ArgumentParser(
        description="Draws one-line RTL faults into dv/mutants.tsv and runs each against its test.")
    commands = parser.add_subparsers(dest="command", required=True)
    draw_parser = commands.add_parser("draw")
    draw_parser.add_argument("unit")
    draw_parser.add_argument("count", type=int, nargs="?")
    draw_parser.add_argument("--files", nargs="+")
    draw_parser.add_argument("--test")
    draw_parser.add_argument("--seed", default="fulmar")
    draw_parser.add_argument("--since", help="draw only lines added or changed since this revision")
    run_parser = commands.add_parser("run")
    run_parser.add_argument("--id", nargs="+")
    run_parser.add_argument("--jobs", type=int, default=len(os.sched_getaffinity(0)))
    prove_parser = commands.add_parser("prove")
    prove_parser.add_argument("id", nargs="+")
    for sub in (run_parser, prove_parser):
        sub.add_argument("--build", default="build", help="build folder of the tree")
    args = parser.parse_args()
    os.chdir(ROOT)
    if args.command == "draw":
        draw(args)
        return 0
    global MUTANTS, BASE, TESTED, TREE_BUILD
    build = os.path.abspath(args.build)
    MUTANTS = os.path.join(build, "mutants")
    BASE = os.path.join(MUTANTS, "base")
    TESTED = os.path.join(build, "unit")
    inside = os.path.relpath(build, ROOT)
    TREE_BUILD = inside if not inside.startswith("..") else "build"
    if args.command == "prove":
        return prove_rows(args)
    return run(args)


if __name__ == "__main__":
    sys.exit(main())
