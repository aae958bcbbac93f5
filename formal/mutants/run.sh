#!/usr/bin/env bash
# ============================================================================
# run.sh : equivalence proof of one mutant against its unit
# ============================================================================
#
# Usage: formal/mutants/run.sh ID [OUTDIR]
#
# Builds a copy of the tree with mutant ID applied, renames the mutated
# module to <module>_mutant, and proves formal/mutants/ID/equiv.sby, whose
# harness drives the original and the mutant from the same inputs and asserts
# that every output matches. Exits 0 only when the proof passes.

set -uo pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
id=${1:?usage: run.sh ID [OUTDIR]}
out=$(realpath -m "${2:-$root/build/formal/mutants/$id}")
table=$root/dv/mutants/mutants.tsv
proof=$root/formal/mutants/$id

for program in sby yosys yosys-abc python3; do
  if ! command -v "$program" > /dev/null; then
    echo "formal mutant $id: $program not on PATH"
    exit 1
  fi
done
if [[ ! -f $proof/equiv.sby ]]; then
  echo "formal mutant $id: $proof/equiv.sby not found"
  exit 1
fi

# ----------------------------------------------------------------------------
# Original and mutated copies
# ----------------------------------------------------------------------------
rm -rf "$out"
mkdir -p "$out/mutated" "$out/work"
tar -C "$root" --exclude=./.git --exclude=./build -cf - rtl dv/mutants | tar -C "$out/mutated" -xf -
if ! python3 "$root/dv/mutants/mutate.py" apply --table "$table" --id "$id" --root "$out/mutated" \
  > "$out/apply.log" 2>&1; then
  echo "formal mutant $id: the mutation does not apply, see $out/apply.log"
  exit 1
fi
file=$(awk -F'\t' -v id="$id" '$1 == id {print $4}' "$table")
if [[ -z $file ]] || cmp -s "$root/$file" "$out/mutated/$file"; then
  echo "formal mutant $id: no mutated file"
  exit 1
fi

cp -r "$root/rtl" "$out/work/rtl"
cp "$proof"/* "$out/work/"
sed -E 's/^(\s*module\s+)(bkd_[A-Za-z0-9_]+)/\1\2_mutant/' "$out/mutated/$file" > "$out/work/mutant.v"
if ! grep -qE '^\s*module\s+bkd_[A-Za-z0-9_]+_mutant' "$out/work/mutant.v"; then
  echo "formal mutant $id: module of $file not renamed"
  exit 1
fi

# ----------------------------------------------------------------------------
# Proof
# ----------------------------------------------------------------------------
start=$(date +%s)
(cd "$out/work" && sby -f equiv.sby) > "$out/sby.log" 2>&1
rc=$?
seconds=$(( $(date +%s) - start ))

# Every task of the proof must have written PASS.
failed=0
tasks=0
for status_file in "$out"/work/equiv*/status; do
  [[ -f $status_file ]] || continue
  tasks=$((tasks + 1))
  status=$(awk '{print $1}' "$status_file")
  if [[ $status != PASS ]]; then
    echo "formal mutant $id: $(basename "$(dirname "$status_file")") ${status:-no status}"
    failed=1
  fi
done
if [[ $rc -ne 0 || $failed -ne 0 || $tasks -eq 0 ]]; then
  echo "formal mutant $id: FAIL ($tasks tasks, sby exit $rc, ${seconds} s), see $out/sby.log"
  exit 1
fi
echo "formal mutant $id: PASS, $tasks tasks, equivalent at the unit ports in ${seconds} s"
