#!/bin/bash
set -u

# Exit status 0 is a pass, 1 a test failure, 2 a build error and 3 a wall-clock time-out.
# Every testbench is built with line coverage and cover points, so the test target, the
# coverage report and the mutants share one build. A run writes its coverage to the data
# file given, or next to the build without one.
# A name such as comparator_seed7 runs that testbench at the seed in its name, on the
# objects of the testbench's own build when there is one.
name=$1
unit=${name%_seed[0-9]*}
seed=${2:-1}
build=${3:-build/unit}
coverage=${4:-}
limit=${UNIT_TIMEOUT:-900}
reuse=${UNIT_REUSE:-}
# A mutant run only has to fail, so it stops at the first FAIL line.
stop_at_fail=${UNIT_STOP_AT_FAIL:-}
# With UNIT_SAME_RUN set, a binary that is the same as the passed one in UNIT_REUSE at the
# same seed is not run again, and that run's result stands.
same_run=${UNIT_SAME_RUN:-}
if [ "$unit" != "$name" ]; then
  seed=${name##*_seed}
  [ -z "$reuse" ] && [ -x "$build/$unit/tb_$unit" ] && reuse=$build/$unit
fi
dir=$build/$name
mkdir -p "$dir"

coverage=${coverage:-$dir/coverage.dat}
rm -f "$coverage"

# UNIT SETTINGS
# They apply to every build of a testbench, so that its test, coverage and mutant builds
# keep sharing objects. The model is optimised lightly, with -O1 and -O0 for the code that
# runs once. It compiles faster than at the default -Os and runs no slower on these
# testbenches.
verilator_options=()
optimize=(OPT_FAST=-O1 OPT_SLOW=-O0)
case $unit in
  commit_buf)
    # Verilator's gate pass took nine tenths of this testbench's verilation (about 50 s of
    # CPU), which every mutant repeats. The run takes seconds, so the model is compiled
    # without optimisation, which takes a whole compile from about 290 s to 120 s of CPU.
    verilator_options=(-fno-gate)
    optimize=(OPT_FAST=-O0 OPT_SLOW=-O0)
    ;;
esac

# An earlier build of the same testbench in UNIT_REUSE lends its objects. Generated
# files that came out the same get its time stamps back, so only the changed ones
# are compiled again. The include and hook paths are relative, so that the generated
# makefile does not name the tree, because a changed makefile compiles the run-time
# library again. The generated files are not merged into groups, so a mutant compiles
# again only the files that its change alters.
build() {
  verilator --cc --exe --main --timing --assert -Wall -Wno-fatal "${verilator_options[@]}" \
    --coverage-line --coverage-user scripts/coverage_hook.cpp \
    -LDFLAGS "-Wl,--wrap=_ZN16VerilatedContext11commandArgsEiPPKc" --output-groups 0 \
    -CFLAGS "-I$(realpath --relative-to="$dir" include)" --Mdir "$dir" -o "tb_$unit" \
    --top-module "tb_$unit" rtl/lint_waivers.vlt -f "dv/unit/$unit/files.f" || return
  if [ -n "$reuse" ]; then
    for file in "$dir"/*.cpp "$dir"/*.h "$dir"/*.mk; do
      cmp -s "$file" "$reuse/${file##*/}" && touch -r "$reuse/${file##*/}" "$file"
    done
  fi
  # a parallel make's job slots, or two
  if [[ "${MAKEFLAGS:-}" == *jobserver* ]]; then
    make -C "$dir" -f "Vtb_$unit.mk" "${optimize[@]}"
  else
    make -C "$dir" -f "Vtb_$unit.mk" -j 2 "${optimize[@]}"
  fi
}

if [ -n "$reuse" ] && ! cp -a "$reuse/." "$dir/"; then
  echo "unit/$name: FAIL (no build to reuse in $reuse)"
  exit 2
fi
rm -f "$dir/result.txt"
if ! build > "$dir/build.log" 2>&1; then
  echo "unit/$name: FAIL (build error, $dir/build.log)"
  exit 2
fi

if [ -n "$same_run" ] && [ -n "$reuse" ] && cmp -s "$dir/tb_$unit" "$reuse/tb_$unit" &&
    [ "$(sed -n 1p "$reuse/result.txt" 2> /dev/null)" = "seed $seed" ] &&
    grep -q "^unit/$name: PASS" "$reuse/result.txt"; then
  cp "$reuse/result.txt" "$dir/result.txt"
  echo "$(sed -n 3p "$dir/result.txt"), the run of the same binary in $reuse"
  exit 0
fi

start=$SECONDS
if [ -n "$stop_at_fail" ]; then
  # The model dies on a broken pipe once awk has left at the first FAIL line.
  timeout "$limit" "$dir/tb_$unit" +seed="$seed" "+verilator+coverage+file+$coverage" 2>&1 |
    awk -v file="$dir/run.log" '{ print > file } /^([a-z_]+: )?FAIL/ { exit 1 }'
  statuses=("${PIPESTATUS[@]}")
  status=${statuses[0]}
  if [ "${statuses[1]}" -eq 1 ]; then
    echo "unit/$name: FAIL (first failure: $(grep -m1 -E '^([a-z_]+: )?FAIL' "$dir/run.log"))"
    exit 1
  fi
else
  timeout "$limit" "$dir/tb_$unit" +seed="$seed" "+verilator+coverage+file+$coverage" > "$dir/run.log" 2>&1
  status=$?
fi
if [ $status -eq 124 ]; then
  echo "unit/$name: FAIL (wall-clock time-out after $limit s)"
  exit 3
fi

line=$(grep -E "^$unit: [0-9]+ passed, [0-9]+ failed" "$dir/run.log" | tail -1)
if [ $status -eq 0 ] && [[ "$line" == *", 0 failed" ]]; then
  result="unit/$name: PASS ($line)"
  status=0
else
  result="unit/$name: FAIL (${line:-no result line}, exit status $status, $dir/run.log)"
  status=1
fi
printf 'seed %s\nseconds %s\n%s\n' "$seed" "$((SECONDS - start))" "$result" > "$dir/result.txt"
echo "$result"
exit $status
