#!/bin/bash
set -u

# Runs every task of the named proofs, FORMAL_JOBS tasks at a time, and the Verilator
# build of each proof's concurrent assertions, and prints one result line a proof. An
# undecided task, a missing status and a time-out all fail.
build=$1
shift
jobs=${FORMAL_JOBS:-2}
# The commit buffer's write-side BMC at depth 21, with one flipped bit per held write,
# takes about 850 s of processor time and took 30 minutes on a busy 8-core machine.
limit=${FORMAL_TIMEOUT:-2700}
sby=${SBY:-sby}
verilator=${VERILATOR:-verilator}
here=$(cd "$(dirname "$0")" && pwd)
root=$(dirname "$here")
mkdir -p "$build"

section() {
  sed -n "/^\[$2\]/,/^\[/p" "$here/$1.sby" | grep -v '^\[' | grep -v '^$'
}

# TASKS
run_task() {
  rm -rf "$build/$1_$2"
  (cd "$here" && timeout "$limit" "$sby" -f -d "$build/$1_$2" "$1.sby" "$2") > "$build/$1_$2.log" 2>&1
}
export -f run_task
export here build limit sby
for name in "$@"; do
  for task in $(section "$name" tasks); do
    echo "$name $task"
  done
done | xargs -P "$jobs" -L 1 bash -c 'run_task "$@"' run_task

# RESULTS
failed=0
for name in "$@"; do
  kinds=()
  result=PASS
  for task in $(section "$name" tasks); do
    dir=$build/${name}_$task
    status=$(awk '{print $1}' "$dir/status" 2>/dev/null)
    if [ "$status" != PASS ]; then
      result=FAIL
      echo "formal/$name: task $task ${status:-ERROR}, see $dir.log"
    fi
    mode=$(sed -n "s/^$task: mode //p" "$here/$name.sby")
    depth=$(sed -n "s/^$task: depth //p" "$here/$name.sby")
    case $mode in
      prove) kinds+=("$task: proved") ;;
      bmc) kinds+=("$task: bounded $depth") ;;
    esac
  done

  # The same properties in their concurrent form, elaborated by Verilator with assertions on
  files=$(section "$name" files | sed "s#^#$here/#")
  if ! "$verilator" --lint-only -Wall --assert --top-module "flm_formal_$name" \
      "$root/rtl/lint_waivers.vlt" $files > "$build/${name}_verilator.log" 2>&1; then
    result=FAIL
    echo "formal/$name: Verilator build failed, see $build/${name}_verilator.log"
  fi

  if [ "$result" = PASS ] && [ ${#kinds[@]} -gt 0 ]; then
    summary=$(printf '%s, ' "${kinds[@]}")
    echo "formal/$name: PASS (${summary%, })"
  else
    echo "formal/$name: FAIL"
    failed=1
  fi
done
exit $failed
