#!/bin/bash
set -u -o pipefail

# A failed test still adds its data. The target fails on the figure or on a step
# that cannot run.
build=${COVERAGE_BUILD:-build/coverage}
seed=${SEED:-1}
exclusions=${COVERAGE_EXCLUSIONS:-dv/coverage_exclusions.txt}
target=90
limit=${UNIT_TIMEOUT:-900}
top_build=$build/top
top_bin=$top_build/obj/tb_top
dat=$build/dat
broken=0

step_failed() {
  echo "coverage: step failed: $*"
  broken=1
}

mkdir -p "$build"
rm -rf "$dat" "$build/merged.dat"
mkdir -p "$dat"
: > "$build/tests.txt"
cov_flags=(--coverage-line --coverage-user)

# COVERAGE DUMP HOOK
# The top harness deletes its model without writing coverage, so the model's
# final() is wrapped at link time to write it while the counters still exist. A unit
# testbench that ends in $fatal skips the write of the generated main, so an
# exit callback writes it there. The callback is registered from the wrapped
# commandArgs because a static constructor runs before the runtime's own.
hook=$build/coverage_hook.cpp
cat > "$hook" << 'EOF'
#include <cstdlib>
#include <string>
#include <unistd.h>
#include "verilated.h"
#include "verilated_cov.h"

#ifdef COVERAGE_WRAP_FINAL
static int dumps = 0;
extern "C" void __real__ZN8Vflm_top5finalEv(VerilatedModel* model);
extern "C" void __wrap__ZN8Vflm_top5finalEv(VerilatedModel* model) {
  __real__ZN8Vflm_top5finalEv(model);
  const char* dir = std::getenv("COVERAGE_DAT");
  if (dir) {
    model->contextp()->coveragep()->write(std::string(dir) + "/top_" + std::to_string(getpid()) +
                                          "_" + std::to_string(dumps++) + ".dat");
  }
}
#else
static void write_at_exit(void*) { Verilated::threadContextp()->coveragep()->write(); }
extern "C" void __real__ZN16VerilatedContext11commandArgsEiPPKc(VerilatedContext* context,
                                                                int argc, const char** argv);
extern "C" void __wrap__ZN16VerilatedContext11commandArgsEiPPKc(VerilatedContext* context,
                                                                int argc, const char** argv) {
  Verilated::addExitCb(write_at_exit, nullptr);
  __real__ZN16VerilatedContext11commandArgsEiPPKc(context, argc, argv);
}
#endif
EOF

# TOP-LEVEL HARNESS
if ! make --no-print-directory TOP_BUILD="$top_build" top-progs "$top_build/pkg_regs.h" \
    > "$build/top-progs.log" 2>&1; then
  step_failed "top-level programs ($build/top-progs.log)"
elif ! verilator --cc --exe --build --assert --vpi -j 2 -Wno-fatal -O2 --x-assign unique \
    --x-initial unique "${cov_flags[@]}" --top-module flm_top --Mdir "$top_build/obj" -o tb_top \
    -f rtl/flm_top.f dv/top/top.vlt dv/top/*.cpp "$PWD/$hook" \
    -CFLAGS "-O2 -std=c++17 -DCOVERAGE_WRAP_FINAL -I$PWD/dv/top -I$PWD/$top_build -I$PWD/include" \
    -LDFLAGS "-lz -Wl,--wrap=_ZN8Vflm_top5finalEv" > "$build/top-build.log" 2>&1; then
  step_failed "top-level build ($build/top-build.log)"
else
  mkdir -p "$dat/top"
  slot0=${TOP_SLOT0:+"+slot0=$TOP_SLOT0"}
  slot1=${TOP_SLOT1:+"+slot1=$TOP_SLOT1"}
  command_store=${TOP_CMD:+"+cmd=$TOP_CMD"}

  # Two tests at a time, each writing its own data files
  printf '%s\n' ${TOP_TESTS:?TOP_TESTS is not set} | COVERAGE_DAT=$dat/top xargs -P 2 -I{} \
    sh -c 'timeout "$1" "$2" +test="$0" +progs="$3/progs" +out="$3" +seed="$4" "$5" "$6" "$7" \
      > "$3/$0.txt" 2>&1' {} "$limit" "./$top_bin" "$top_build" "${TOP_SEED:-$seed}" "$slot0" "$slot1" \
      "$command_store"
  for t in $TOP_TESTS; do
    line=$(grep "^top/$t:" "$top_build/$t.txt" | tail -1)
    echo "${line:-top/$t: FAIL no result line}" >> "$build/tests.txt"
  done
  if ! ls "$dat"/top/*.dat > /dev/null 2>&1; then
    step_failed "no coverage data from the top-level harness"
  fi
fi

# UNIT TESTBENCHES
for dir in dv/unit/*/; do
  unit=$(basename "$dir")
  out=$build/unit/$unit
  mkdir -p "$out"
  if ! verilator --binary --timing --assert -Wall -Wno-fatal -j 2 "${cov_flags[@]}" \
      -CFLAGS "-I$PWD/include" -LDFLAGS "-Wl,--wrap=_ZN16VerilatedContext11commandArgsEiPPKc" \
      --Mdir "$out" -o "tb_$unit" --top-module "tb_$unit" \
      rtl/lint_waivers.vlt -f "$dir/files.f" "$PWD/$hook" > "$out/build.log" 2>&1; then
    step_failed "unit/$unit build ($out/build.log)"
    continue
  fi
  timeout "$limit" "$out/tb_$unit" +seed="$seed" \
    "+verilator+coverage+file+$dat/unit_$unit.dat" > "$out/run.log" 2>&1
  status=$?
  line=$(grep -E "^$unit: [0-9]+ passed, [0-9]+ failed" "$out/run.log" | tail -1)
  if [ $status -eq 0 ] && [[ "$line" == *", 0 failed" ]]; then
    echo "unit/$unit: PASS ($line)" >> "$build/tests.txt"
  else
    echo "unit/$unit: FAIL (${line:-no result line}, exit status $status)" >> "$build/tests.txt"
  fi
  [ -s "$dat/unit_$unit.dat" ] || step_failed "no coverage data from unit/$unit"
done

# MERGE
dats=$(find "$dat" -name '*.dat' | sort)
if [ -z "$dats" ]; then
  step_failed "no coverage data"
elif ! verilator_coverage --write "$build/merged.dat" $dats > "$build/merge.log" 2>&1; then
  step_failed "verilator_coverage merge ($build/merge.log)"
else
  rm -rf "$build/annotated"
  verilator_coverage --annotate "$build/annotated" --annotate-all "$build/merged.dat" \
    > "$build/annotate.log" 2>&1 || step_failed "verilator_coverage annotate ($build/annotate.log)"
fi

# TESTS
[ -d "$build/annotated" ] && echo "coverage: annotated sources in $build/annotated"
echo "coverage: tests run while collecting (a failed test still contributes its data)"
sed 's/^/  /' "$build/tests.txt"

# REPORT
[ -s "$build/merged.dat" ] || exit 1
if [ ! -f "$exclusions" ]; then
  step_failed "no exclusion file $exclusions"
  exclusions=/dev/null
fi
python3 - "$build/merged.dat" "$exclusions" "$target" "$broken" "$build/uncovered.txt" << 'EOF'
import fnmatch
import re
import sys
from collections import defaultdict

merged, exclusion_file, target, broken, uncovered_file = sys.argv[1:]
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

print("coverage: cover properties")
if not covers:
    print("  none found")
for path, line, comment, count in covers:
    print(f"  {path}:{line} {comment}: {'hit ' + str(count) if count else 'MISSED'}")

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
