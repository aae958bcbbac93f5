#!/usr/bin/env bash
# ============================================================================
# format_check.sh : Verible format check of RTL and testbench files
# ============================================================================
#
# Usage: format_check.sh OUTDIR FILE...

set -euo pipefail

if [[ $# -lt 2 ]]; then
  echo "usage: $0 OUTDIR FILE..." >&2
  exit 2
fi
out=$1
shift
mkdir -p "$out"

# Each file is formatted to a copy and compared, because --verify exits 0 on a
# file that does not parse.
check() {
  local file=$1
  local copy
  copy="$out/$(echo "$file" | tr / _)"
  if ! verible-verilog-format --flagfile=.verible-format --failsafe_success=false \
    "$file" > "$copy" 2> "$copy.err"; then
    echo "FORMAT $file: does not parse"
    sed 's/^/  /' "$copy.err"
    return 1
  fi
  if ! cmp -s "$file" "$copy"; then
    echo "FORMAT $file: needs formatting (make format FILES=$file)"
    diff -u "$file" "$copy" | head -n 20 | sed 's/^/  /'
    return 1
  fi
}

failed=0
for file in "$@"; do
  check "$file" || failed=1
done

echo "$# files checked"
if [[ $failed -ne 0 ]]; then
  echo "format check failed"
  exit 1
fi
