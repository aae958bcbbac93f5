#!/usr/bin/env bash
# ============================================================================
# draw.sh : draw mutant lines and faults into the mutant table
# ============================================================================
#
# Usage: draw.sh --table TSV --list TESTS [--flist F] [--check CMD]
#                [--add N] [--seed S] [--since REF] [--names REGEX]

set -euo pipefail

here=$(cd "$(dirname "$0")" && pwd)
mutate="python3 $here/mutate.py"

table=""
list=""
flist=rtl/bkd_adapter.f
check=""
add=""
seed=""
since=""
names=""
total=30

while [[ $# -gt 0 ]]; do
  case $1 in
    --table) table=$2; shift 2 ;;
    --list) list=$2; shift 2 ;;
    --flist) flist=$2; shift 2 ;;
    --check) check=$2; shift 2 ;;
    --add) add=$2; shift 2 ;;
    --seed) seed=$2; shift 2 ;;
    --since) since=$2; shift 2 ;;
    --names) names=$2; shift 2 ;;
    *) echo "draw.sh: unknown option $1" >&2; exit 2 ;;
  esac
done
[[ -n $table && -n $list ]] || { echo "draw.sh: --table and --list are needed" >&2; exit 2; }

# ----------------------------------------------------------------------------
# Table state
# ----------------------------------------------------------------------------
if [[ -e $table && -z $add ]]; then
  echo "draw.sh: $table exists. Later draws only add rows: use --add N (make mutants-draw ADD=N)." >&2
  exit 1
fi
if [[ ! -e $table && -n $add ]]; then
  echo "draw.sh: $table does not exist, draw it first without --add" >&2
  exit 1
fi
if [[ -n $add ]]; then
  [[ $add =~ ^[1-9][0-9]*$ ]] || { echo "draw.sh: --add takes a positive count" >&2; exit 2; }
  total=$add
  $mutate check --table "$table" > /dev/null || { echo "draw.sh: fix $table first" >&2; exit 1; }
fi
[[ -n $seed ]] || seed=$(od -An -N4 -tu4 /dev/urandom | tr -d ' ')

work=$(mktemp -d)
trap 'rm -rf "$work"' EXIT

# A seeded byte stream makes the shuffle repeatable from the seed that the
# table records.
random_source() {
  openssl enc -aes-256-ctr -pass pass:"$1" -nosalt < /dev/zero 2> /dev/null
}

# ----------------------------------------------------------------------------
# Candidates
# ----------------------------------------------------------------------------
$mutate candidates --flist "$flist" > "$work/candidates"

# With --since, only lines that the tree adds to REF are drawn
if [[ -n $since ]]; then
  git rev-parse --verify -q "$since^{commit}" > /dev/null \
    || { echo "draw.sh: $since is not a commit" >&2; exit 2; }
  git diff -U0 --no-color "$since" -- rtl | awk '
    /^\+\+\+ / {file = substr($2, 3); next}
    /^@@ / {
      split(substr($3, 2), span, ",")
      count = (span[2] == "") ? 1 : span[2]
      for (i = 0; i < count; i++) print file "\t" span[1] + i
    }' | sort -u > "$work/added"
  awk -F'\t' 'NR == FNR {added[$1 "\t" $2] = 1; next} (($3 "\t" $4) in added)' \
    "$work/added" "$work/candidates" > "$work/new"
  mv "$work/new" "$work/candidates"
  echo "$(wc -l < "$work/candidates") candidate lines added since $since" >&2
fi

next_id=1
if [[ -e $table ]]; then
  # Lines already drawn stay out of a later draw.
  awk -F'\t' '!/^#/ && NR > 1 && $1 ~ /^[0-9]+$/ {print $4 "\t" $5}' "$table" \
    | sort -u > "$work/taken"
  awk -F'\t' 'NR == FNR {taken[$1 "\t" $2] = 1; next} !(($3 "\t" $4) in taken)' \
    "$work/taken" "$work/candidates" > "$work/free"
  mv "$work/free" "$work/candidates"
  last=$(awk -F'\t' '!/^#/ && $1 ~ /^[0-9]+$/ {if ($1 > max) max = $1} END {print max + 0}' "$table")
  next_id=$((last + 1))
fi

# Default test of a unit: the first test of the list that carries the unit's
# name as a tag and is not a known failure, and with --names the first such
# test whose name matches REGEX.
test_for_unit() {
  awk -v unit="$1" -v names="$names" '
    /^[[:space:]]*#/ || NF < 7 || /known:/ {next}
    names != "" && $1 !~ names {next}
    {n = split($4, tags, ","); for (i = 1; i <= n; i++) if (tags[i] == unit) {print $1; exit}}
  ' "$list"
}

# ----------------------------------------------------------------------------
# Draw
# ----------------------------------------------------------------------------
# Lines are taken in shuffled order. A line whose mutant fails the --check
# command is passed over for the next one, so that the table holds no row
# that cannot build.
control=$(((total + 1) / 2))
datapath=$((total - control))
rows="$work/rows"
: > "$rows"

draw_class() {
  local class=$1 wanted=$2 taken=0
  local unit file line operators operator new old test
  while IFS=$'\t' read -r _ unit file line operators; do
    [[ $taken -lt $wanted ]] || break
    operator=$(tr ',' '\n' <<< "$operators" \
      | shuf -n 1 --random-source=<(random_source "$seed-$file-$line"))
    new=$($mutate mutate --file "$file" --line "$line" --operator "$operator")
    old=$(sed -n "${line}p" "$file" | sed -e 's/^[[:space:]]*//' -e 's/[[:space:]]*$//')
    test=$(test_for_unit "$unit")
    local row
    row=$(printf '%s\t%s\t%s\t%s\t%s\t%s\t%s\t%s\t%s\t%s' \
      "$next_id" "$unit" "$class" "$file" "$line" "$operator" "$old" "$new" "${test:--}" "-")

    if [[ -n $check ]]; then
      rm -rf "$work/tree"
      mkdir -p "$work/tree"
      cp -r rtl "$work/tree/"
      printf '%s\n%s\n' "$(printf 'id\tunit\tclass\tfile\tline\toperator\told\tnew\ttest\twaiver')" "$row" \
        > "$work/one.tsv"
      $mutate apply --table "$work/one.tsv" --id "$next_id" --root "$work/tree" > /dev/null
      if ! (cd "$work/tree" && eval "$check") > "$work/check.log" 2>&1; then
        echo "passed over $file:$line ($operator), the mutant does not build" >&2
        continue
      fi
    fi

    echo "$row" >> "$rows"
    echo "drew $next_id $unit $file:$line $operator" >&2
    next_id=$((next_id + 1))
    taken=$((taken + 1))
  done < <(awk -F'\t' -v class="$class" '$1 == class' "$work/candidates" \
    | shuf --random-source=<(random_source "$seed-$class"))
  if [[ $taken -lt $wanted ]]; then
    echo "draw.sh: only $taken of $wanted $class lines could be drawn" >&2
    return 1
  fi
}

draw_class control "$control"
draw_class datapath "$datapath"

# ----------------------------------------------------------------------------
# Write
# ----------------------------------------------------------------------------
if [[ ! -e $table ]]; then
  {
    echo "# Generated by dv/mutants/draw.sh (seed $seed). Rows are added, never redrawn."
    echo "# test: the test that must kill the mutant. waiver: - or the reason a survivor"
    echo "# is accepted, at most two in the table. Every row is a deliberate test bug,"
    echo "# which dv/mutants/run.sh applies only to a copy of the tree."
    printf 'id\tunit\tclass\tfile\tline\toperator\told\tnew\ttest\twaiver\n'
  } > "$table"
else
  echo "# Rows added by dv/mutants/draw.sh --add $total (seed $seed${since:+, lines added since $since})" >> "$table"
fi
cat "$rows" >> "$table"
$mutate check --table "$table"
echo "$(wc -l < "$rows") rows written to $table (seed $seed)"
