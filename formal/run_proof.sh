#!/bin/bash
set -u

# Runs every task of one proof and the Verilator build of its concurrent assertions, and
# prints one result line. An undecided task, a missing status and a time-out all fail.
name=$1
build=$2
# The commit buffer bmc at depth 21 takes about 8 minutes on a busy 8-core machine.
limit=${FORMAL_TIMEOUT:-1200}
sby=${SBY:-sby}
verilator=${VERILATOR:-verilator}
here=$(cd "$(dirname "$0")" && pwd)
root=$(dirname "$here")
mkdir -p "$build"

section() {
  sed -n "/^\[$1\]/,/^\[/p" "$here/$name.sby" | grep -v '^\[' | grep -v '^$'
}

kinds=()
result=PASS
for task in $(section tasks); do
  dir=$build/${name}_$task
  (cd "$here" && timeout "$limit" "$sby" -f -d "$dir" "$name.sby" "$task") > "$dir.log" 2>&1
  status=$(awk '{print $1}' "$dir/status" 2>/dev/null)
  if [ "$status" != PASS ]; then
    result=FAIL
    echo "formal/$name: task $task ${status:-ERROR}, see $dir.log" >&2
  fi
  mode=$(sed -n "s/^$task: mode //p" "$here/$name.sby")
  depth=$(sed -n "s/^$task: depth //p" "$here/$name.sby")
  case $mode in
    prove) kinds+=("$task: proved") ;;
    bmc) kinds+=("$task: bounded $depth") ;;
  esac
done

# The same properties in their concurrent form, elaborated by Verilator with assertions on
files=$(section files | sed "s#^#$here/#")
if ! "$verilator" --lint-only -Wall --assert --top-module "flm_formal_$name" \
    "$root/rtl/lint_waivers.vlt" $files > "$build/${name}_verilator.log" 2>&1; then
  result=FAIL
  echo "formal/$name: Verilator build failed, see $build/${name}_verilator.log" >&2
fi

if [ "$result" = PASS ] && [ ${#kinds[@]} -gt 0 ]; then
  summary=$(printf '%s, ' "${kinds[@]}")
  echo "formal/$name: PASS (${summary%, })"
  exit 0
fi
echo "formal/$name: FAIL"
exit 1
