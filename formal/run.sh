#!/usr/bin/env bash
# ============================================================================
# run.sh : runs the SymbiYosys proofs and reports each
# ============================================================================
#
# Usage: formal/run.sh OUTDIR PROOF...
#
# PROOF names a folder of formal/ that holds bkd_PROOF_prop.sby. Every task
# of each file must end in PASS within the proof's time limit. A failure, an
# error, an undecided result or a time-out fails the run.

set -uo pipefail

if [[ $# -lt 2 ]]; then
  echo "usage: $0 OUTDIR PROOF..." >&2
  exit 2
fi

root=$(cd "$(dirname "$0")/.." && pwd)
out=$(realpath -m "$1")
shift
jobs=${JOBS:-$(nproc)}

# Wall-clock limits in seconds
declare -A limit=(
  [crc]=2400
  [lsm]=300
  [throttle]=900
  [replay]=1200
  [stream]=2400
)

for program in sby yosys yosys-smtbmc bitwuzla timeout; do
  if ! command -v "$program" > /dev/null; then
    echo "formal: $program not on PATH"
    exit 1
  fi
done

cd "$root" || exit 1
mkdir -p "$out"

# ----------------------------------------------------------------------------
# Proofs
# ----------------------------------------------------------------------------
# The proofs run side by side, each with up to JOBS tasks at once, so the
# long CRC proof overlaps the others. Each writes one verdict line.
prove() {
  local proof=$1
  local sby_file=formal/$proof/bkd_${proof}_prop.sby
  local seconds_limit=${limit[$proof]:-600}
  local tasks bad status start seconds rc verdict task

  if [[ ! -f $sby_file ]]; then
    printf '%-9s %s\n' "$proof" "FAIL, $sby_file not found" > "$out/$proof.verdict"
    return
  fi
  mapfile -t tasks < <(sed -n '/^\[tasks\]/,/^\[/p' "$sby_file" | awk 'NF && $1 !~ /^\[/ {print $1}')
  rm -rf "$out/$proof"
  mkdir -p "$out/$proof"

  start=$(date +%s)
  timeout --kill-after=30 "$seconds_limit" \
    sby -f -j "$jobs" --prefix "$out/$proof/p" "$sby_file" > "$out/$proof/sby.log" 2>&1
  rc=$?
  seconds=$(( $(date +%s) - start ))

  # Each task must have written PASS
  bad=()
  for task in "${tasks[@]}"; do
    status=$(awk '{print $1; exit}' "$out/$proof/p_$task/status" 2> /dev/null)
    [[ $status == PASS ]] || bad+=("$task:${status:-none}")
  done
  if [[ ${#tasks[@]} -eq 0 ]]; then
    verdict="FAIL, no tasks in $sby_file"
  elif [[ $rc -eq 124 || $rc -eq 137 ]]; then
    verdict="FAIL, timed out after ${seconds_limit} s"
  elif [[ $rc -ne 0 || ${#bad[@]} -ne 0 ]]; then
    verdict="FAIL (sby exit $rc; ${bad[*]})"
  else
    verdict="PASS"
  fi
  printf '%-9s %-52s %6d s  %2d tasks\n' "$proof" "$verdict" "$seconds" "${#tasks[@]}" \
    | tee "$out/$proof.verdict"
}

total_start=$(date +%s)
rm -f "$out"/*.verdict
for proof in "$@"; do
  prove "$proof" &
done
wait

# ----------------------------------------------------------------------------
# Verdict
# ----------------------------------------------------------------------------
echo
failed=0
: > "$out/summary.txt"
for proof in "$@"; do
  if [[ -f $out/$proof.verdict ]]; then
    cat "$out/$proof.verdict" >> "$out/summary.txt"
  else
    printf '%-9s %s\n' "$proof" "FAIL, no verdict" >> "$out/summary.txt"
  fi
done
grep -qv ' PASS ' "$out/summary.txt" && failed=1
echo "total $(( $(date +%s) - total_start )) s" >> "$out/summary.txt"
cat "$out/summary.txt"
if [[ $failed -ne 0 ]]; then
  echo "formal: FAIL, logs in $out"
  exit 1
fi
echo "formal: PASS"
