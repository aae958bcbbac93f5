#!/usr/bin/env bash
# ============================================================================
# run.sh : proves bkd_rxseq equal to its reference copy
# ============================================================================
#
# Usage: formal/rxseq_split/run.sh [OUTDIR]
#
# The reference is the five bkd_rxseq modules as they stood at commit
# REFERENCE, before the sequence compares were taken off the subtract.
# formal/equiv_reference.sh renames them with the suffix _reference.

set -uo pipefail

REFERENCE=b1ab546305de415ce3eb5ab4c70a078ddc12aa98

root=$(cd "$(dirname "$0")/../.." && pwd)
out=${1:-$root/build/formal/rxseq_split}

exec "$root/formal/equiv_reference.sh" rxseq_split "$REFERENCE" "$out" \
  rtl/rxseq/bkd_rxseq_lane.v \
  rtl/rxseq/bkd_rxseq_decide.v \
  rtl/rxseq/bkd_rxseq_ack.v \
  rtl/rxseq/bkd_rxseq_demux.v \
  rtl/rxseq/bkd_rxseq.v
