#!/usr/bin/env bash
# ============================================================================
# run.sh : proves bkd_rxseq equal to its reference copy
# ============================================================================
#
# Usage: formal/rxseq_equiv/run.sh [OUTDIR]
#
# The reference is bkd_rxseq as it stood at commit REFERENCE, with the lanes
# evaluated one after another. Its modules are renamed with the suffix
# _reference. Exits 0 only when every task of equiv.sby ends in PASS.

set -uo pipefail

REFERENCE=e031b7dc682715bbc63c5da00295a97d1556863f

root=$(cd "$(dirname "$0")/../.." && pwd)
proof=$root/formal/rxseq_equiv
out=$(realpath -m "${1:-$root/build/formal/rxseq_equiv}")

for program in git sby yosys yosys-smtbmc bitwuzla; do
  if ! command -v "$program" > /dev/null; then
    echo "formal rxseq_equiv: $program not on PATH"
    exit 1
  fi
done

# ----------------------------------------------------------------------------
# Reference and current copies
# ----------------------------------------------------------------------------
rm -rf "$out"
mkdir -p "$out/work/reference"
cp -r "$root/rtl" "$out/work/rtl"
cp "$proof/equiv.sby" "$proof/equiv_rxseq.sv" "$out/work/"
# The reference still includes its own arithmetic header
if ! git -C "$root" show "$REFERENCE:rtl/include/bkd_rxseq.vh" > "$out/work/reference/bkd_rxseq.vh"; then
  echo "formal rxseq_equiv: rtl/include/bkd_rxseq.vh not found at $REFERENCE"
  exit 1
fi
for name in bkd_rxseq bkd_rxseq_lane; do
  if ! git -C "$root" show "$REFERENCE:rtl/rxseq/$name.v" > "$out/work/reference/$name.v.orig"; then
    echo "formal rxseq_equiv: rtl/rxseq/$name.v not found at $REFERENCE"
    exit 1
  fi
  sed -E -e 's/^(\s*module\s+)(bkd_rxseq(_lane)?)\b/\1\2_reference/' \
    -e 's/^(\s*)bkd_rxseq_lane(\s)/\1bkd_rxseq_lane_reference\2/' \
    "$out/work/reference/$name.v.orig" > "$out/work/reference/$name.v"
  rm "$out/work/reference/$name.v.orig"
done
if [[ $(grep -cE '^\s*module\s+bkd_rxseq(_lane)?_reference' "$out"/work/reference/*.v | \
  awk -F: '{n += $2} END {print n}') -ne 2 ]]; then
  echo "formal rxseq_equiv: reference modules not renamed"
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
    echo "formal rxseq_equiv: $(basename "$(dirname "$status_file")") ${status:-no status}"
    failed=1
  fi
done
if [[ $rc -ne 0 || $failed -ne 0 || $tasks -ne 2 ]]; then
  echo "formal rxseq_equiv: FAIL ($tasks tasks, sby exit $rc, ${seconds} s), see $out/sby.log"
  exit 1
fi
echo "formal rxseq_equiv: PASS, $tasks tasks, equal at the unit ports in ${seconds} s"
