#!/usr/bin/env python3

import argparse
import csv
import hashlib
import os
import re
import shutil
import subprocess
import sys
import tempfile
from concurrent.futures import ThreadPoolExecutor

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
TABLE = os.path.join(ROOT, "dv", "mutants.tsv")
COLUMNS = ["id", "file", "line", "old", "new", "test", "waiver"]
SHARED = {"flm_pkg.sv", "flm_ram_1p.sv", "flm_ram_1r1w.sv", "flm_sync.sv", "flm_rst_sync.sv"}
TREE = ["Makefile", "rtl", "dv", "include", "scripts"]
TIMEOUT = int(os.environ.get("MUTANT_TIMEOUT", "1200"))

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


def candidates(path):
    """Logic lines of one RTL file with their applicable operators."""
    found = []
    skip_depth = 0
    with open(os.path.join(ROOT, path)) as handle:
        lines = handle.read().split("\n")
    for number, text in enumerate(lines, 1):
        code, _ = split_comment(text)
        directive = code.strip()
        if directive.startswith("`ifndef SYNTHESIS") or skip_depth and directive.startswith("`if"):
            skip_depth += 1
        elif skip_depth and directive.startswith("`endif"):
            skip_depth -= 1
        if skip_depth or SKIP.match(code) or NOT_LOGIC.search(code) or text.endswith("\\"):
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
        return [line.strip() for line in handle
                if line.strip().startswith("rtl/") and line.strip().endswith(".sv")
                and os.path.basename(line.strip()) not in SHARED]


def draw(args):
    rows = read_table()
    taken = {(row["file"], int(row["line"])) for row in rows}
    pool = [c for path in (args.files or unit_files(args.unit)) for c in candidates(path)
            if (c[0], c[1]) not in taken]
    control = [c for c in pool if c[4]]
    data = [c for c in pool if not c[4]]
    want_control = min(len(control), (args.count + 1) // 2)
    picked = shuffled(control, want_control, f"{args.seed}/{args.unit}/control")
    picked += shuffled(data, args.count - len(picked), f"{args.seed}/{args.unit}/data")
    if len(picked) < args.count:
        rest = [c for c in control if c not in picked]
        picked += shuffled(rest, args.count - len(picked), f"{args.seed}/{args.unit}/rest")
    next_id = 1 + max([int(row["id"][1:]) for row in rows] or [0])
    for path, number, text, ops, _ in picked:
        digest = hashlib.sha256(f"{args.seed}/{path}/{number}".encode()).digest()
        name = ops[digest[0] % len(ops)]
        code, comment = split_comment(text)
        new = dict(OPERATORS)[name](code) + comment
        rows.append({"id": f"M{next_id:03d}", "file": path, "line": number,
                     "old": text.strip(), "new": new.strip(),
                     "test": args.test or f"unit/{args.unit}", "waiver": ""})
        print(f"M{next_id:03d} {path}:{number} {name}")
        next_id += 1
    write_table(rows)


def apply(row, tree):
    path = os.path.join(tree, row["file"])
    with open(path) as handle:
        lines = handle.read().split("\n")
    number = int(row["line"]) - 1
    if number >= len(lines) or lines[number].strip() != row["old"]:
        return False
    indent = lines[number][:len(lines[number]) - len(lines[number].lstrip())]
    lines[number] = indent + row["new"]
    with open(path, "w") as handle:
        handle.write("\n".join(lines))
    return True


def run_one(row):
    tree = os.path.join(ROOT, "build", "mutants", row["id"])
    shutil.rmtree(tree, ignore_errors=True)
    os.makedirs(tree)
    for item in TREE:
        source = os.path.join(ROOT, item)
        if os.path.isdir(source):
            shutil.copytree(source, os.path.join(tree, item))
        elif os.path.exists(source):
            shutil.copy(source, tree)
    if not apply(row, tree):
        return row, "survived", "line gone"
    kind, name = row["test"].split("/", 1)
    if kind == "unit":
        command = ["scripts/unit_test.sh", name, "1", "build/unit"]
    else:
        command = ["make", "--no-print-directory", "top-test", f"TOP_TESTS={name}"]
    try:
        result = subprocess.run(command, cwd=tree, capture_output=True, text=True,
                                timeout=TIMEOUT)
    except subprocess.TimeoutExpired:
        return row, "survived", "wall-clock time-out"
    output = result.stdout + result.stderr
    if "build error" in output or (kind == "top" and f"top/{name}:" not in output):
        return row, "survived", "build error"
    if result.returncode == 3:
        return row, "survived", "wall-clock time-out"
    if result.returncode == 0:
        return row, "survived", "test passed"
    shutil.rmtree(tree, ignore_errors=True)
    return row, "killed", ""


def run(args):
    rows = [row for row in read_table() if not args.id or row["id"] in args.id]
    killed = survived = unwaived = 0
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for row, outcome, reason in pool.map(run_one, rows):
            note = f" ({reason})" if reason else ""
            if outcome == "killed":
                killed += 1
            else:
                survived += 1
                if row.get("waiver"):
                    note += f", waived: {row['waiver']}"
                else:
                    unwaived += 1
            print(f"{row['id']} {row['file']}:{row['line']} {row['test']}: {outcome}{note}")
    print(f"mutants: {killed} killed, {survived} survived")
    return 1 if unwaived or not rows else 0


def main():
    parser = argparse.ArgumentParser(
        description="Draws one-line RTL faults into dv/mutants.tsv and runs each against its test.")
    commands = parser.add_subparsers(dest="command", required=True)
    draw_parser = commands.add_parser("draw")
    draw_parser.add_argument("unit")
    draw_parser.add_argument("count", type=int)
    draw_parser.add_argument("--files", nargs="+")
    draw_parser.add_argument("--test")
    draw_parser.add_argument("--seed", default="fulmar")
    run_parser = commands.add_parser("run")
    run_parser.add_argument("--id", nargs="+")
    run_parser.add_argument("--jobs", type=int, default=1)
    args = parser.parse_args()
    os.chdir(ROOT)
    if args.command == "draw":
        draw(args)
        return 0
    return run(args)


if __name__ == "__main__":
    sys.exit(main())
