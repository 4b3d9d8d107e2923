#!/bin/bash
set -u

# Known failures are counted apart and do not fail the run.
results=$1
known=${2:-/dev/null}
[ -f "$known" ] || known=/dev/null

awk -v known="$known" '
  BEGIN {
    while ((getline line < known) > 0) {
      if (line ~ /^[ \t]*(#|$)/) continue
      split(line, field, /[ \t]+/)
      listed[field[1]] = 1
    }
  }
  /^[^ :]+: (PASS|FAIL)/ {
    name = $1
    sub(/:$/, "", name)
    if ($2 == "PASS") {
      passed++
      if (name in listed) print name ": PASS, but listed as a known failure"
    } else if (name in listed) {
      known_failed++
      print name ": KNOWN-FAIL"
    } else {
      failed++
    }
  }
  END {
    printf "known failures: %d\n", known_failed
    printf "test: %d passed, %d failed\n", passed, failed
    exit failed > 0
  }' "$results"
