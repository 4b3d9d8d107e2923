#!/bin/bash
set -u -o pipefail

# A failed test still adds its data. The target fails on the figure, on a missed cover
# point that the verification notes do not allow, on a step that cannot run or on a
# failed test that is not a known failure.
tests=$1
top_dat=$2
build=$3
known=${4:-/dev/null}
exclusions=${COVERAGE_EXCLUSIONS:-dv/coverage_exclusions.txt}
notes=${COVERAGE_NOTES:-doc/verification.rst}
target=90
broken=0
tests_failed=0

step_failed() {
  echo "coverage: step failed: $*"
  broken=1
}

mkdir -p "$build"
rm -rf "$build/merged.dat"

# DATA OF THE TEST RUN
if [ ! -s "$tests/results.txt" ]; then
  step_failed "no test results in $tests/results.txt"
fi
for dir in dv/unit/*/; do
  unit=$(basename "$dir")
  [ -s "$tests/dat/unit_$unit.dat" ] || step_failed "no coverage data from unit/$unit"
done
if ! ls "$top_dat"/*/*.dat > /dev/null 2>&1; then
  step_failed "no coverage data from the top-level harness"
fi
dat=$(find "$tests/dat" "$top_dat" -name '*.dat' 2> /dev/null | sort)

# MERGE
if [ -z "$dat" ]; then
  step_failed "no coverage data"
elif ! verilator_coverage --write "$build/merged.dat" $dat > "$build/merge.log" 2>&1; then
  step_failed "verilator_coverage merge ($build/merge.log)"
else
  rm -rf "$build/annotated"
  verilator_coverage --annotate "$build/annotated" --annotate-all "$build/merged.dat" \
    > "$build/annotate.log" 2>&1 || step_failed "verilator_coverage annotate ($build/annotate.log)"
fi

# TESTS
[ -d "$build/annotated" ] && echo "coverage: annotated sources in $build/annotated"
echo "coverage: tests run while collecting (a failed test still contributes its data)"
grep -E '^(unit|top)/' "$tests/results.txt" | sed 's/^/  /'
for folder in "$top_dat"/*/; do
  name=top/$(basename "$folder")
  ls "$folder"*.dat > /dev/null 2>&1 && continue
  if [ "$name" = top/selftest_stuck_bit ]; then
    echo "  no data from $name, which simulates only the copy with a stuck compare bit," \
      "built without coverage"
  else
    echo "  no data from $name"
  fi
done
if ! scripts/test_summary.sh "$tests/results.txt" "$known" > /dev/null; then
  echo "coverage: FAIL, a test failed that is not a known failure"
  tests_failed=1
fi

# REPORT
[ -s "$build/merged.dat" ] || exit 1
if [ ! -f "$exclusions" ]; then
  step_failed "no exclusion file $exclusions"
  exclusions=/dev/null
fi
python3 - "$build/merged.dat" "$exclusions" "$target" "$((broken | tests_failed))" \
  "$build/uncovered.txt" "$notes" << 'EOF'
import fnmatch
import re
import sys
from collections import defaultdict

merged, exclusion_file, target, broken, uncovered_file, notes_file = sys.argv[1:]
failed = broken == "1"

# Exclusion forms: file:line, file:first-last, file:/regex/ (lines that match) and
# file:/start/,/end/ (from a line matching start to the next line matching end)
rules = []
for number, text in enumerate(open(exclusion_file), 1):
    text = text.strip()
    if not text or text.startswith("#"):
        continue
    match = re.match(r"^(rtl/\S+\.sv):(?:(\d+)(?:-(\d+))?|/([^/]+)/(?:,/([^/]+)/)?)\s+(\S.*)$", text)
    if not match:
        print(f"coverage: {exclusion_file}:{number} not understood: {text}")
        failed = True
        continue
    rules.append(match.groups())

sources = {}
def source_line(path, line):
    if path not in sources:
        sources[path] = open(path).read().split("\n")
    lines = sources[path]
    return lines[line - 1] if 0 < line <= len(lines) else ""

def in_section(path, line, start, end):
    inside = False
    for number in range(1, line + 1):
        text = source_line(path, number)
        if not inside and re.search(start, text):
            inside = True
        elif inside and number < line and re.search(end, text):
            inside = False
    return inside

def excluded(path, line):
    for index, (pattern_path, first, last, pattern, end, reason) in enumerate(rules):
        if not fnmatch.fnmatch(path, pattern_path):
            continue
        if first and int(first) <= line <= int(last or first):
            return index
        if pattern and end and in_section(path, line, pattern, end):
            return index
        if pattern and not end and re.search(pattern, source_line(path, line)):
            return index
    return None

# Every instance and every testbench adds to the count of one source point.
points = defaultdict(int)
for text in open(merged, encoding="latin-1"):
    if text.startswith("#") or not text.strip():
        continue
    match = re.match(r"^C '(.*)' (\d+)$", text.rstrip("\n"))
    if not match:
        print(f"coverage: {merged} line not understood: {text[:80]}")
        failed = True
        continue
    fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01") if item)
    path = fields.get("f", "")
    kind = fields.get("t", "")
    if not path.startswith("rtl/") or kind not in ("line", "branch", "user"):
        continue
    key = (path, int(fields.get("l", 0)), int(fields.get("n", 0)), kind, fields.get("o", ""))
    points[key] += int(match.group(2))

stats = defaultdict(lambda: [0, 0, 0, 0])
missed = defaultdict(list)
covers = []
used = defaultdict(lambda: [0, 0])
for (path, line, column, kind, comment), count in sorted(points.items()):
    if kind == "user":
        covers.append((path, line, comment, count))
        continue
    rule = excluded(path, line)
    if rule is not None:
        used[rule][0] += 1
        used[rule][1] += count > 0
        continue
    row = stats[path]
    column = 0 if kind == "line" else 2
    row[column] += 1
    row[column + 1] += count > 0
    if count == 0:
        missed[path].append((line, comment))

def percent(hit, total):
    return 100.0 * hit / total if total else 100.0

print("coverage: points as Verilator places them. A line point is a statement block, a case")
print("  item or an elsif arm. A branch point is one arm of an if/else or of a ?: operator.")
print("  Each point counts once per source location over every instance and testbench, and")
print("  is hit when it ran at least once.")
print(f"  {'file':32} {'line':>16} {'branch':>16}")
total = [0, 0, 0, 0]
for path in sorted(stats):
    row = stats[path]
    total = [a + b for a, b in zip(total, row)]
    print(f"  {path[4:]:32} {row[1]:5}/{row[0]:<5} {percent(row[1], row[0]):5.1f} %"
          f" {row[3]:5}/{row[2]:<5} {percent(row[3], row[2]):5.1f} %")
print(f"  {'total':32} {total[1]:5}/{total[0]:<5} {percent(total[1], total[0]):5.1f} %"
      f" {total[3]:5}/{total[2]:<5} {percent(total[3], total[2]):5.1f} %")

# Uncovered areas, worst files first
with open(uncovered_file, "w") as out:
    for path in sorted(missed, key=lambda p: percent(stats[p][1], stats[p][0])):
        for line, comment in missed[path]:
            out.write(f"{path}:{line}: {comment}: {source_line(path, line).strip()}\n")
worst = sorted(missed, key=lambda p: percent(stats[p][1], stats[p][0]))[:5]
print(f"coverage: uncovered lines of the worst files (all in {uncovered_file})")
if not worst:
    print("  none")
for path in worst:
    lines = sorted({line for line, _ in missed[path]})
    print(f"  {path}: " + " ".join(str(line) for line in lines[:24])
          + (" ..." if len(lines) > 24 else ""))

print("coverage: exclusions")
for index, (path, first, last, pattern, end, reason) in enumerate(rules):
    where = first + ("-" + last if last else "") if first else f"/{pattern}/" + (f",/{end}/" if end else "")
    count, hit = used[index]
    print(f"  {path}:{where}: {count} points ({hit} hit), {reason}")

# Missed cover points that the verification notes allow: the items of the list in their
# section "Cover points", each "- ``rtl/file.sv`` ``label``, reason", wrapped lines indented
allowed = {}
cover_failed = False
try:
    notes = open(notes_file).read().split("\n")
except OSError:
    notes = []
start = next((i + 2 for i in range(len(notes) - 1) if notes[i] == "Cover points"
              and re.match(r"^[-=~^]{4,}$", notes[i + 1])), None)
if start is None:
    print(f"coverage: no section Cover points in {notes_file}")
    failed = True
    start = len(notes)
items = []
inside = False
for number in range(start, len(notes)):
    text = notes[number]
    if number + 1 < len(notes) and re.match(r"^[-=~^]{4,}$", notes[number + 1]):
        break
    if text.startswith("- "):
        items.append(text)
        inside = True
    elif inside and text.startswith("  "):
        items[-1] += " " + text.strip()
    elif text.strip():
        inside = False
for item in items:
    match = re.match(r"^- ``(rtl/\S+\.sv)`` ``(\w+)``(?:, *(\S.*))?$", item)
    if not match:
        print(f"coverage: {notes_file}: cover point item not understood: {item}")
        cover_failed = True
    elif not match.group(3):
        print(f"coverage: {notes_file}: {match.group(1)} {match.group(2)} is listed with no reason")
        cover_failed = True
    else:
        allowed[match.group(1, 2)] = match.group(3)

print("coverage: cover properties")
if not covers:
    print("  none found")
hits = defaultdict(int)
for path, line, comment, count in covers:
    hits[(path, comment)] += count
for (path, comment), count in sorted(hits.items()):
    if count:
        print(f"  {path} {comment}: hit {count}")
    elif (path, comment) in allowed:
        print(f"  {path} {comment}: missed, allowed because {allowed[(path, comment)]}")
    else:
        print(f"  {path} {comment}: MISSED")
        cover_failed = True
for path, comment in sorted(set(allowed) - set(hits)):
    print(f"coverage: {notes_file} allows {path} {comment}, which the RTL does not have")
    cover_failed = True
if cover_failed:
    print("coverage: FAIL, a cover point missed or listed wrongly")
    failed = True

line_figure = percent(total[1], total[0])
branch_figure = percent(total[3], total[2])
if total[0] == 0:
    print("coverage: no RTL coverage points found")
    failed = True
print(f"coverage: line {line_figure:.1f} %, branch {branch_figure:.1f} % (target {target} %)")
if line_figure < float(target) or branch_figure < float(target):
    print("coverage: FAIL, below the target")
    failed = True
sys.exit(1 if failed else 0)
EOF
status=$?
[ $broken -eq 0 ] || echo "coverage: FAIL, a step could not run"
exit $status
