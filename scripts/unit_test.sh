#!/bin/bash
set -u

# Exit status 0 is a pass, 1 a test failure, 2 a build error and 3 a wall-clock time-out.
unit=$1
seed=${2:-1}
build=${3:-build/unit}
limit=${UNIT_TIMEOUT:-900}
dir=$build/$unit
mkdir -p "$dir"

if ! verilator --binary --timing --assert -Wall -Wno-fatal -j 2 \
    -CFLAGS "-I$PWD/include" --Mdir "$dir" -o "tb_$unit" --top-module "tb_$unit" \
    rtl/lint_waivers.vlt -f "dv/unit/$unit/files.f" > "$dir/build.log" 2>&1; then
  echo "unit/$unit: FAIL (build error, $dir/build.log)"
  exit 2
fi

timeout "$limit" "$dir/tb_$unit" +seed="$seed" > "$dir/run.log" 2>&1
status=$?
if [ $status -eq 124 ]; then
  echo "unit/$unit: FAIL (wall-clock time-out after $limit s)"
  exit 3
fi

line=$(grep -E "^$unit: [0-9]+ passed, [0-9]+ failed" "$dir/run.log" | tail -1)
if [ $status -eq 0 ] && [[ "$line" == *", 0 failed" ]]; then
  echo "unit/$unit: PASS ($line)"
  exit 0
fi
echo "unit/$unit: FAIL (${line:-no result line}, exit status $status, $dir/run.log)"
exit 1
