#!/usr/bin/env bash
# ============================================================================
# run.sh : proves the split bkd_rxseq equal to the single file
# ============================================================================
#
# Usage: formal/rxseq_split/run.sh [OUTDIR]
#
# The reference is bkd_rxseq and bkd_rxseq_lane as they stood at commit
# REFERENCE, the last one with bkd_rxseq in a single file. Both modules are
# renamed with the suffix _reference. Exits 0 only when every task of
# equiv.sby ends in PASS.

set -uo pipefail

REFERENCE=d5d6d4c54728005a9c4860b78df95cb6af6fcd0b
TASKS=2

root=$(cd "$(dirname "$0")/../.." && pwd)
proof=$root/formal/rxseq_split
out=$(realpath -m "${1:-$root/build/formal/rxseq_split}")

for program in git sby yosys yosys-smtbmc bitwuzla; do
  if ! command -v "$program" > /dev/null; then
    echo "formal rxseq_split: $program not on PATH"
    exit 1
  fi
done

# ----------------------------------------------------------------------------
# Reference and current copies
# ----------------------------------------------------------------------------
rm -rf "$out"
mkdir -p "$out/work/reference"
cp -r "$root/rtl" "$out/work/rtl"
cp "$proof/equiv.sby" "$proof/equiv_rxseq_split.sv" "$out/work/"

for name in bkd_rxseq bkd_rxseq_lane; do
  if ! git -C "$root" show "$REFERENCE:rtl/rxseq/$name.v" > "$out/work/reference/$name.orig"; then
    echo "formal rxseq_split: rtl/rxseq/$name.v not found at $REFERENCE"
    exit 1
  fi
  sed -E -e 's/^(\s*module\s+)(bkd_rxseq(_lane)?)\b/\1\2_reference/' \
    -e 's/^(\s*)bkd_rxseq_lane(\s)/\1bkd_rxseq_lane_reference\2/' \
    "$out/work/reference/$name.orig" > "$out/work/reference/$name.v"
  rm "$out/work/reference/$name.orig"
done

# Both module names and the lane instance must have been renamed
renamed=$(cat "$out"/work/reference/*.v | grep -cE \
  '^\s*(module\s+bkd_rxseq(_lane)?_reference\b|bkd_rxseq_lane_reference\s)')
if [[ $renamed -ne 3 ]]; then
  echo "formal rxseq_split: reference not renamed ($renamed of 3 lines)"
  exit 1
fi

# ----------------------------------------------------------------------------
# Proof
# ----------------------------------------------------------------------------
start=$(date +%s)
(cd "$out/work" && sby -f equiv.sby) > "$out/sby.log" 2>&1
rc=$?
seconds=$(($(date +%s) - start))

# Every task must have written PASS
failed=0
tasks=0
for status_file in "$out"/work/equiv_*/status; do
  [[ -f $status_file ]] || continue
  tasks=$((tasks + 1))
  status=$(awk '{print $1}' "$status_file")
  if [[ $status != PASS ]]; then
    echo "formal rxseq_split: $(basename "$(dirname "$status_file")") ${status:-no status}"
    failed=1
  fi
done
if [[ $rc -ne 0 || $failed -ne 0 || $tasks -ne $TASKS ]]; then
  echo "formal rxseq_split: FAIL ($tasks of $TASKS tasks, sby exit $rc, ${seconds} s), see $out/sby.log"
  exit 1
fi
echo "formal rxseq_split: PASS, $tasks tasks, equal at the unit ports in ${seconds} s"
