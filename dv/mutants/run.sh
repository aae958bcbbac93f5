#!/usr/bin/env bash
# ============================================================================
# run.sh : run the mutants of the enabled units against their tests
# ============================================================================
#
# Usage: run.sh --table TSV --units "UNIT..." --out DIR [--jobs N]
#               [--limit SECONDS] [--ids "ID..."]

set -euo pipefail

here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../.." && pwd)
mutate="python3 $here/mutate.py"

table=""
units=""
out=""
ids=""
jobs=$(nproc)
limit=300

while [[ $# -gt 0 ]]; do
  case $1 in
    --table) table=$2; shift 2 ;;
    --units) units=$2; shift 2 ;;
    --out) out=$2; shift 2 ;;
    --jobs) jobs=$2; shift 2 ;;
    --limit) limit=$2; shift 2 ;;
    --ids) ids=$2; shift 2 ;;
    *) echo "run.sh: unknown option $1" >&2; exit 2 ;;
  esac
done
[[ -n $table && -n $out ]] || { echo "run.sh: --table and --out are needed" >&2; exit 2; }

# ----------------------------------------------------------------------------
# Table and selection
# ----------------------------------------------------------------------------
if [[ ! -f $table ]]; then
  echo "run.sh: $table not found, draw it with make mutants-draw" >&2
  exit 1
fi
table=$(cd "$(dirname "$table")" && pwd)/$(basename "$table")
$mutate check --table "$table"

mkdir -p "$out"
out=$(cd "$out" && pwd)
rm -rf "$out"/m[0-9]* "$out/baseline" "$out/summary.tsv"

# The copies of the tree leave out the output folder when it lies inside it.
excludes=(--exclude=./.git --exclude=./build)
if [[ $out == "$root"/* ]]; then
  excludes+=("--exclude=./${out#"$root"/}")
fi

all_rows=$($mutate rows --table "$table" --all | wc -l)
if [[ -z ${units// /} ]]; then
  echo "run.sh: no unit is enabled for mutants (MUTANT_UNITS), 0 of $all_rows rows would run" >&2
  exit 1
fi

$mutate rows --table "$table" --units "$units" > "$out/selected"
# A name that is neither a unit of the table nor an RTL folder is a slip
# that would otherwise pass with nothing run
for unit in $units; do
  if ! cut -f2 "$out/selected" | grep -qx "$unit"; then
    if [[ ! -d $root/rtl/$unit ]]; then
      echo "run.sh: $unit is not a unit" >&2
      exit 1
    fi
    echo "note: unit $unit has no rows in the table"
  fi
done
if [[ -n $ids ]]; then
  awk -F'\t' -v ids=" $ids " 'index(ids, " " $1 " ")' "$out/selected" > "$out/selected.ids"
  mv "$out/selected.ids" "$out/selected"
  for id in $ids; do
    cut -f1 "$out/selected" | grep -qx "$id" \
      || { echo "run.sh: row $id is not in the table or not of an enabled unit" >&2; exit 1; }
  done
fi
if [[ ! -s $out/selected ]]; then
  echo "run.sh: no row of $table is selected" >&2
  exit 1
fi
if [[ ! -s $out/selected ]]; then
  echo "run.sh: no mutant selected for units '$units'" >&2
  exit 1
fi

# ----------------------------------------------------------------------------
# Baseline
# ----------------------------------------------------------------------------
# Every test must pass on the unchanged tree, or a kill would mean nothing.
tests=$(cut -f3 "$out/selected" | grep -vx -- '-' | sort -u | paste -sd, || true)
if [[ -n $tests ]]; then
  echo "== baseline: $tests"
  make -s -C "$root" --no-print-directory test T="$tests" BUILD="$out/baseline" \
    JOBS="$jobs" TEST_LIMIT="$limit" || true
  for test in ${tests//,/ }; do
    verdict=$(awk -F'\t' -v name="$test" '$1 == name {print $2}' \
      "$out/baseline/test/results.tsv" 2> /dev/null)
    if [[ $verdict != pass ]]; then
      echo "run.sh: $test does not pass without a mutant (${verdict:-not run}), its mutants cannot be judged" >&2
      exit 1
    fi
  done
fi

# ----------------------------------------------------------------------------
# One mutant
# ----------------------------------------------------------------------------
run_mutant() {
  local id=$1 test=$2
  local dir="$out/m$id"
  local tree="$dir/tree"
  mkdir -p "$tree"

  if [[ $test == - ]]; then
    echo "no test" > "$dir/result"
    return
  fi

  local -a excludes
  read -ra excludes <<< "$excludes_text"
  tar -C "$root" "${excludes[@]}" -cf - . | tar -C "$tree" -xf -
  if ! $mutate apply --table "$table" --id "$id" --root "$tree" > "$dir/apply.log" 2>&1; then
    echo "line gone" > "$dir/result"
    return
  fi

  make -s -C "$tree" --no-print-directory test T="$test" BUILD="$dir/build" JOBS=1 \
    TEST_LIMIT="$limit" > "$dir/test.log" 2>&1 || true

  # Only a failing test kills. A build error, a time-out or a simulator fault
  # is no kill and fails the run.
  local verdict
  verdict=$(awk -F'\t' -v name="$test" '$1 == name {print $2}' "$dir/build/test/results.tsv" 2> /dev/null)
  case $verdict in
    fail) echo killed > "$dir/result" ;;
    pass) echo survived > "$dir/result" ;;
    nobuild) echo "no build" > "$dir/result" ;;
    timeout) echo timeout > "$dir/result" ;;
    *) echo "error" > "$dir/result" ;;
  esac
  rm -rf "$tree"
}
export -f run_mutant
export out root table mutate limit
export excludes_text="${excludes[*]}"

cut -f1,3 "$out/selected" | xargs -P "$jobs" -L 1 bash -c 'run_mutant "$1" "$2"' _

# ----------------------------------------------------------------------------
# Summary
# ----------------------------------------------------------------------------
summary="$out/summary.tsv"
printf 'id\tunit\ttest\tresult\twaiver\n' > "$summary"
failed=0
while IFS=$'\t' read -r id unit test waiver; do
  result=$(cat "$out/m$id/result" 2> /dev/null || echo "error")
  if [[ $result == survived && $waiver == "equivalent, proved by "* ]]; then
    result="survived (proved equivalent)"
  elif [[ $result == survived && $waiver != - && -n $waiver ]]; then
    result="survived (waived)"
  elif [[ $result != killed ]]; then
    failed=$((failed + 1))
  fi
  printf '%s\t%s\t%s\t%s\t%s\n' "$id" "$unit" "$test" "$result" "$waiver" >> "$summary"
done < "$out/selected"

echo
printf '%-4s %-10s %-30s %s\n' id unit test result
grep -v '^id' "$summary" | while IFS=$'\t' read -r id unit test result _; do
  printf '%-4s %-10s %-30s %s\n' "$id" "$unit" "$test" "$result"
done
echo
for result in killed survived "survived (proved equivalent)" "survived (waived)" "no build" timeout "no test" "line gone" error; do
  count=$(awk -F'\t' -v r="$result" 'NR > 1 && $4 == r' "$summary" | wc -l)
  [[ $count -eq 0 ]] || printf '%-18s %d\n' "$result" "$count"
done
total=$(($(wc -l < "$summary") - 1))
echo "$((total - failed)) of $total mutants killed or waived, $all_rows rows in the table"
[[ $failed -eq 0 ]]
