#!/usr/bin/env bash
# ============================================================================
# run.sh : proves bkd_rxunpack_f2 equal to its reference copy
# ============================================================================
#
# Usage: formal/rxunpack_f2/run.sh [OUTDIR]
#
# The reference is bkd_rxunpack_f2 as it stood at commit REFERENCE, with
# run and the beat ahead of the fill arithmetic. formal/equiv_reference.sh
# renames it bkd_rxunpack_f2_reference.

set -uo pipefail

REFERENCE=b1ab546305de415ce3eb5ab4c70a078ddc12aa98

root=$(cd "$(dirname "$0")/../.." && pwd)
out=${1:-$root/build/formal/rxunpack_f2}

exec "$root/formal/equiv_reference.sh" rxunpack_f2 "$REFERENCE" "$out" \
  rtl/rxunpack/bkd_rxunpack_f2.v
