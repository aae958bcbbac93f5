#!/usr/bin/env bash
# ============================================================================
# run.sh : proves the split bkd_retx_ctl equal to its reference copy
# ============================================================================
#
# Usage: formal/retx_split/run.sh [REFERENCE [OUTDIR]]
#
# REFERENCE is the bkd_retx_ctl.v that held the handshake itself: a file, or
# a git revision whose rtl/retx/bkd_retx_ctl.v is taken. It defaults to
# commit 52d82c9, the last one with the handshake in bkd_retx_ctl. Its
# module is renamed bkd_retx_ctl_reference by formal/equiv_reference.sh.

set -uo pipefail

reference=${1:-52d82c9433ac1a507ef214ecf5b84bec2872a789}

root=$(cd "$(dirname "$0")/../.." && pwd)
out=${2:-$root/build/formal/retx_split}

# The reference must be the form without bkd_retx_hs
if [[ -f $reference ]]; then
  text=$(cat "$reference")
elif ! text=$(git -C "$root" show "$reference:rtl/retx/bkd_retx_ctl.v" 2> /dev/null); then
  echo "formal retx_split: rtl/retx/bkd_retx_ctl.v not found at $reference"
  exit 1
fi
if grep -q 'bkd_retx_hs\b' <<< "$text"; then
  echo "formal retx_split: the reference already instantiates bkd_retx_hs"
  exit 1
fi

exec "$root/formal/equiv_reference.sh" retx_split "$reference" "$out" rtl/retx/bkd_retx_ctl.v
