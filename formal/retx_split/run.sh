#!/usr/bin/env bash
# ============================================================================
# run.sh : proves the split bkd_retx_ctl equal to its reference copy
# ============================================================================
#
# Usage: formal/retx_split/run.sh [REFERENCE [OUTDIR]]
#
# REFERENCE is the bkd_retx_ctl.v that held the handshake itself: a file, or
# a git revision whose rtl/retx/bkd_retx_ctl.v is taken. It defaults to
# commit 52d82c9, the last one with the handshake in bkd_retx_ctl. Its module is
# renamed bkd_retx_ctl_reference. Exits 0 only when every task of
# equiv.sby ends in PASS.

set -uo pipefail

reference=${1:-52d82c9433ac1a507ef214ecf5b84bec2872a789}

root=$(cd "$(dirname "$0")/../.." && pwd)
proof=$root/formal/retx_split
out=$(realpath -m "${2:-$root/build/formal/retx_split}")

for program in git sby yosys yosys-smtbmc bitwuzla; do
  if ! command -v "$program" > /dev/null; then
    echo "formal retx_split: $program not on PATH"
    exit 1
  fi
done

# ----------------------------------------------------------------------------
# Reference and current copies
# ----------------------------------------------------------------------------
rm -rf "$out"
mkdir -p "$out/work/reference"
cp -r "$root/rtl" "$out/work/rtl"
cp "$proof/equiv.sby" "$proof/equiv_retx_ctl.sv" "$out/work/"
if [[ -f $reference ]]; then
  cp "$reference" "$out/work/reference/bkd_retx_ctl.v.orig"
elif ! git -C "$root" show "$reference:rtl/retx/bkd_retx_ctl.v" > "$out/work/reference/bkd_retx_ctl.v.orig"; then
  echo "formal retx_split: rtl/retx/bkd_retx_ctl.v not found at $reference"
  exit 1
fi
if grep -q 'bkd_retx_hs\b' "$out/work/reference/bkd_retx_ctl.v.orig"; then
  echo "formal retx_split: the reference already instantiates bkd_retx_hs"
  exit 1
fi
sed -E 's/^(\s*module\s+)bkd_retx_ctl\b/\1bkd_retx_ctl_reference/' \
  "$out/work/reference/bkd_retx_ctl.v.orig" > "$out/work/reference/bkd_retx_ctl.v"
rm "$out/work/reference/bkd_retx_ctl.v.orig"
if [[ $(grep -cE '^\s*module\s+bkd_retx_ctl_reference\b' "$out/work/reference/bkd_retx_ctl.v") -ne 1 ]]; then
  echo "formal retx_split: reference module not renamed"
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
    echo "formal retx_split: $(basename "$(dirname "$status_file")") ${status:-no status}"
    failed=1
  fi
done
if [[ $rc -ne 0 || $failed -ne 0 || $tasks -ne 3 ]]; then
  echo "formal retx_split: FAIL ($tasks tasks, sby exit $rc, ${seconds} s), see $out/sby.log"
  exit 1
fi
echo "formal retx_split: PASS, $tasks tasks, equal at the unit ports in ${seconds} s"
