#!/usr/bin/env bash
# ============================================================================
# run.sh : proves bkd_rxseq equal to its reference copy
# ============================================================================
#
# Usage: formal/rxseq_split/run.sh [OUTDIR]
#
# The reference is the five bkd_rxseq modules as they stood at commit
# REFERENCE, before the sequence compares were taken off the subtract, with
# the stack session bit of commit SESSION added to them and then
# reference.patch, which carries the receive drain and the removal of the
# cfg_run and dp_start ports. formal/equiv_reference.sh renames them with
# the suffix _reference.

set -uo pipefail

REFERENCE=b1ab546305de415ce3eb5ab4c70a078ddc12aa98
SESSION=87370eba169ef8330df9b42481e95a9330e5fbe8

root=$(cd "$(dirname "$0")/../.." && pwd)
out=$(realpath -m "${1:-$root/build/formal/rxseq_split}")
files=(
  rtl/rxseq/bkd_rxseq_lane.v
  rtl/rxseq/bkd_rxseq_decide.v
  rtl/rxseq/bkd_rxseq_ack.v
  rtl/rxseq/bkd_rxseq_demux.v
  rtl/rxseq/bkd_rxseq.v
)

# ----------------------------------------------------------------------------
# Reference with the later changes
# ----------------------------------------------------------------------------
# The change of SESSION to these files and then reference.patch are applied
# to the REFERENCE copies, and the result is stored as a tree in an object
# folder beside OUTDIR. The drain commit does not apply to the files before
# the split, so reference.patch states it on the reference copies.
# Git reaches the repository's own objects through the alternates variable,
# so the repository gets no new object and the tree id serves as REFERENCE.
store=$out.reference
rm -rf "$store"
mkdir -p "$store/objects" "$store/tree/rtl/rxseq"
for file in "${files[@]}"; do
  if ! git -C "$root" show "$REFERENCE:$file" > "$store/tree/$file" 2> /dev/null; then
    echo "formal rxseq_split: $file not found at $REFERENCE"
    exit 1
  fi
done
if ! git -C "$root" diff "$SESSION^" "$SESSION" -- "${files[@]}" > "$store/session.diff" ||
  [[ ! -s $store/session.diff ]]; then
  echo "formal rxseq_split: no change of $SESSION to the rxseq files"
  exit 1
fi
if ! patch -p1 -d "$store/tree" < "$store/session.diff" > "$store/apply.log" 2>&1; then
  echo "formal rxseq_split: the session change does not apply, see $store/apply.log"
  exit 1
fi
if ! patch -p1 -d "$store/tree" < "$root/formal/rxseq_split/reference.patch" \
  >> "$store/apply.log" 2>&1; then
  echo "formal rxseq_split: reference.patch does not apply, see $store/apply.log"
  exit 1
fi

common=$(git -C "$root" rev-parse --path-format=absolute --git-common-dir)
export GIT_OBJECT_DIRECTORY=$store/objects
export GIT_ALTERNATE_OBJECT_DIRECTORIES=$common/objects
export GIT_INDEX_FILE=$store/index
git -C "$root" read-tree "$REFERENCE"
for file in "${files[@]}"; do
  blob=$(git -C "$root" hash-object -w "$store/tree/$file")
  git -C "$root" update-index --cacheinfo "100644,$blob,$file"
done
tree=$(git -C "$root" write-tree)
unset GIT_INDEX_FILE

exec "$root/formal/equiv_reference.sh" rxseq_split "$tree" "$out" "${files[@]}"
