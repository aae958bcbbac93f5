#!/usr/bin/env bash
# ============================================================================
# signoff.sh : run the release steps in order and tabulate them
# ============================================================================
#
# Usage: signoff.sh DIR STEP...
#
# MAKE is the make command that runs one STEP. Every step is run, in order,
# whatever the result of the one before.

set -uo pipefail

if [[ $# -lt 2 ]]; then
  echo "usage: $0 DIR STEP..." >&2
  exit 2
fi
: "${MAKE:?MAKE is not set, run through make}"

# Under -n, -t or -q a step returns 0 without running, and under -i a failing
# step returns 0 too, so none of them can give a result
flags=${MAKEFLAGS:-}
flags=${flags%% *}
if [[ $flags != -* && $flags =~ [ntqi] ]]; then
  echo "signoff: make -n, -t, -q and -i give no results, run it without them" >&2
  exit 2
fi

dir=$1
shift
steps=("$@")

mkdir -p "$dir"
summary=$dir/summary.txt
rm -f "$dir"/*.result "$summary"

# ----------------------------------------------------------------------------
# Summary
# ----------------------------------------------------------------------------
row() {
  printf '%-18s  %-20s  %8s\n' "$@" >> "$summary"
}
rule() {
  row "------------------" "--------------------" "--------"
}

finish() {
  local step result seconds failed=0 total=0
  rm -f "$summary"
  row "Step" "Result" "Seconds"
  rule
  for step in "${steps[@]}"; do
    if [[ -f $dir/$step.result ]]; then
      result=$(sed -n 1p "$dir/$step.result")
      seconds=$(sed -n 2p "$dir/$step.result")
      total=$((total + seconds))
    else
      result="not run"
      seconds="-"
    fi
    [[ $result == pass ]] || failed=$((failed + 1))
    row "$step" "$result" "$seconds"
  done
  rule
  row "all" "$((${#steps[@]} - failed)) of ${#steps[@]} passed" "$total"
  echo
  cat "$summary"
  if [[ $failed -ne 0 ]]; then
    echo "signoff: $failed of ${#steps[@]} steps failed or did not run"
    exit 1
  fi
  echo "signoff: every step passed"
  exit 0
}

# A run that is stopped still prints its table, with the rest not run
trap 'echo "signoff: stopped"; finish' INT TERM HUP

# ----------------------------------------------------------------------------
# Steps
# ----------------------------------------------------------------------------
# Each step gets its result file only once its make call has returned, so a
# step that was cut off or never started is reported as not run.
for step in "${steps[@]}"; do
  log=$dir/$step.log
  echo "== $step, log $log"
  start=$(date +%s)
  $MAKE --no-print-directory "$step" > "$log" 2>&1
  status=$?
  seconds=$(($(date +%s) - start))
  if [[ $status -eq 0 ]]; then
    result=pass
  else
    result="fail (exit $status)"
    tail -n 15 "$log" | sed 's/^/   /'
  fi
  printf '%s\n%s\n' "$result" "$seconds" > "$dir/$step.result"
  echo "== $step: $result after $seconds s"
done

finish
