#!/usr/bin/env bash
# ============================================================================
# run.sh : CRC-16 error detection proof
# ============================================================================
#
# Usage: formal/crc/run.sh [OUTDIR] [TASK...]
#
# Runs every task of bkd_crc_prop.sby (or the tasks named) from the
# repository root and exits 0 only when each of them has proved its property.

set -uo pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
out=$(realpath -m "${1:-build/formal/crc}")
shift $(( $# > 0 ? 1 : 0 ))
jobs=${JOBS:-$(nproc)}

for program in sby yosys yosys-smtbmc bitwuzla; do
  if ! command -v "$program" > /dev/null; then
    echo "formal crc: $program not on PATH"
    exit 1
  fi
done

cd "$root" || exit 1
mkdir -p "$out"
rm -rf "$out"/bkd_crc_prop_*

# ----------------------------------------------------------------------------
# Proof
# ----------------------------------------------------------------------------
start=$(date +%s)
sby -f -j "$jobs" --prefix "$out/bkd_crc_prop" formal/crc/bkd_crc_prop.sby "$@" \
  > "$out/sby.log" 2>&1
rc=$?
seconds=$(( $(date +%s) - start ))

# ----------------------------------------------------------------------------
# Verdict
# ----------------------------------------------------------------------------
# Each task must have written PASS. A task that did not run, failed or ended
# in an error leaves no such status, and the run fails.
tasks=("$@")
if [[ ${#tasks[@]} -eq 0 ]]; then
  mapfile -t tasks < <(sed -n '/^\[tasks\]/,/^\[/p' formal/crc/bkd_crc_prop.sby | grep -E '^[a-z0-9_]+$')
fi
failed=0
for task in "${tasks[@]}"; do
  status=$(cat "$out/bkd_crc_prop_$task/status" 2> /dev/null | awk '{print $1}')
  if [[ $status != PASS ]]; then
    echo "formal crc: task $task ${status:-did not run}"
    failed=1
  fi
done
if [[ ${#tasks[@]} -eq 0 ]]; then
  echo "formal crc: no tasks found"
  failed=1
fi
if [[ $rc -ne 0 || $failed -ne 0 ]]; then
  echo "formal crc: FAIL (sby exit $rc, ${seconds} s), see $out/sby.log"
  exit 1
fi
echo "formal crc: PASS, ${#tasks[@]} tasks in ${seconds} s"
