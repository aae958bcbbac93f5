#!/usr/bin/env bash
# ============================================================================
# elab_modules.sh : synthesis read of every module of a file list
# ============================================================================
#
# Usage: elab_modules.sh OUTDIR FLIST [NAME=VALUE]...

set -euo pipefail

if [[ $# -lt 2 ]]; then
  echo "usage: $0 OUTDIR FLIST [NAME=VALUE]..." >&2
  exit 2
fi
: "${ELAB:?ELAB is not set, run through make}"

out=$1
flist=$2
shift 2
mkdir -p "$out"

mapfile -t sources < <(sed -e 's#//.*##' -e '/^[[:space:]]*#/d' "$flist" \
  | tr -s ' \t' '\n\n' | grep -v -e '^$' -e '^[-+]')

# The synthesis read checks only the logic that reaches an output of its top,
# so a loop or an undriven net in logic that the top leaves unread would pass.
# Each module is also read as a top of its own, with those of the given
# parameters that it declares.
failed=0
count=0
for source in "${sources[@]}"; do
  for module in $(sed -n 's/^[[:space:]]*module[[:space:]]\+\([A-Za-z0-9_]\+\).*/\1/p' "$source"); do
    if [[ " ${ELAB_SKIP:-} " == *" $module "* ]]; then
      continue
    fi
    params=()
    for param in "$@"; do
      if grep -qE "\bparameter\b[^;]*\b${param%%=*}\b" "$source"; then
        params+=(-G "$param")
      fi
    done
    count=$((count + 1))
    # shellcheck disable=SC2086
    if $ELAB ${ELAB_OPTIONS:-} --top "$module" "${params[@]}" -f "$flist" \
      > "$out/$module.log" 2>&1; then
      echo "ok     $module"
    else
      echo "FAILED $module (see $out/$module.log)"
      tail -n 20 "$out/$module.log" | sed 's/^/  /'
      failed=1
    fi
  done
done

if [[ $count -eq 0 ]]; then
  echo "no module found in $flist"
  exit 1
fi
exit $failed
