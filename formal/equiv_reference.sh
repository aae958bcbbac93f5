#!/usr/bin/env bash
# ============================================================================
# equiv_reference.sh : proves units equal to a reference copy
# ============================================================================
#
# Usage: formal/equiv_reference.sh PROOF REFERENCE OUTDIR FILE...
#
# PROOF names a folder of formal/ that holds equiv.sby and its harness.
# Each FILE is a path in the repository, such as rtl/rxseq/bkd_rxseq.v,
# that holds one module named as the file. The reference copy of each FILE
# is taken from REFERENCE, a git revision, or is REFERENCE itself when that
# is a file and one FILE is given. Every module of the list is renamed with
# the suffix _reference, at its declaration and at each instance in the
# reference copies. Exits 0 only when every task of equiv.sby ends in PASS.

set -uo pipefail

if [[ $# -lt 4 ]]; then
  echo "usage: $0 PROOF REFERENCE OUTDIR FILE..." >&2
  exit 2
fi

proof_name=$1
reference=$2
out=$(realpath -m "$3")
shift 3
files=("$@")

root=$(cd "$(dirname "$0")/.." && pwd)
proof=$root/formal/$proof_name
tag="formal $proof_name"

for program in git sby yosys yosys-smtbmc bitwuzla; do
  if ! command -v "$program" > /dev/null; then
    echo "$tag: $program not on PATH"
    exit 1
  fi
done
if [[ ! -f $proof/equiv.sby ]]; then
  echo "$tag: $proof/equiv.sby not found"
  exit 1
fi

# ----------------------------------------------------------------------------
# Reference and current copies
# ----------------------------------------------------------------------------
rm -rf "$out"
mkdir -p "$out/work/reference"
cp -r "$root/rtl" "$out/work/rtl"
cp "$proof"/equiv.sby "$proof"/*.sv "$out/work/"

names=()
for file in "${files[@]}"; do
  names+=("$(basename "$file" .v)")
done
alternatives=$(IFS='|' && echo "${names[*]}")

instances=0
for file in "${files[@]}"; do
  name=$(basename "$file" .v)
  copy=$out/work/reference/$name.orig
  if [[ -f $reference && ${#files[@]} -eq 1 ]]; then
    cp "$reference" "$copy"
  elif ! git -C "$root" show "$reference:$file" > "$copy" 2> /dev/null; then
    echo "$tag: $file not found at $reference"
    exit 1
  fi
  instances=$((instances + $(grep -cE "^\s*($alternatives)(\s|\(|$)" "$copy")))
  sed -E -e "s/^(\s*module\s+)($alternatives)\b/\1\2_reference/" \
    -e "s/^(\s*)($alternatives)(\s|\(|$)/\1\2_reference\3/" \
    "$copy" > "$out/work/reference/$name.v"
  rm "$copy"
done

# Every module and instance of the list must have been renamed, and no
# name of the current copy may be left in the reference
renamed=$(cat "$out"/work/reference/*.v | grep -cE \
  "^\s*(module\s+)?($alternatives)_reference(\s|\(|$)")
left=$(cat "$out"/work/reference/*.v | grep -cE \
  "^\s*(module\s+)?($alternatives)(\s|\(|$)")
expected=$((${#files[@]} + instances))
if [[ $renamed -ne $expected || $left -ne 0 ]]; then
  echo "$tag: reference not renamed ($renamed of $expected lines, $left left)"
  exit 1
fi

# ----------------------------------------------------------------------------
# Proof
# ----------------------------------------------------------------------------
mapfile -t tasks < <(cd "$out/work" && sby --dumptasks equiv.sby 2> /dev/null)
if [[ ${#tasks[@]} -eq 0 ]]; then
  echo "$tag: no task in equiv.sby"
  exit 1
fi

start=$(date +%s)
(cd "$out/work" && sby -f equiv.sby) > "$out/sby.log" 2>&1
rc=$?
seconds=$(($(date +%s) - start))

# Every task must have written PASS
failed=0
passed=0
for task in "${tasks[@]}"; do
  status_file=$out/work/equiv_$task/status
  status=""
  [[ -f $status_file ]] && status=$(awk '{print $1}' "$status_file")
  if [[ $status == PASS ]]; then
    passed=$((passed + 1))
  else
    echo "$tag: task $task ${status:-no status}"
    failed=1
  fi
done
if [[ $rc -ne 0 || $failed -ne 0 ]]; then
  echo "$tag: FAIL ($passed of ${#tasks[@]} tasks, sby exit $rc, ${seconds} s), see $out/sby.log"
  exit 1
fi
echo "$tag: PASS, $passed tasks, equal at the unit ports in ${seconds} s"
