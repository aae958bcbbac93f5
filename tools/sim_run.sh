#!/usr/bin/env bash
# ============================================================================
# sim_run.sh : one simulator run under a wall-clock limit
# ============================================================================
#
# Usage: sim_run.sh DIR FLIST TOP SEED LIMIT [NAME=VALUE | +PLUSARG | +RANDOM_INIT=MODULE]...
#
# Writes DIR/sim.log and DIR/outcome, which holds one line:
#   ran RC      the simulation ran and the simulator exited with RC
#   nobuild     the sources did not compile or elaborate
#   timeout     the wall-clock limit of LIMIT seconds was reached
#   fault RC    the simulator stopped the run on a fault of the design
#   error RC    the simulator ended without saying how (crash, signal)

set -uo pipefail

if [[ $# -lt 5 ]]; then
  echo "usage: $0 DIR FLIST TOP SEED LIMIT [NAME=VALUE | +PLUSARG]..." >&2
  exit 2
fi
: "${SIM:?SIM is not set, run through make}"
: "${SIM_THREADS:=1}"

dir=$1
flist=$2
top=$3
seed=$4
limit=$5
shift 5

# ----------------------------------------------------------------------------
# Arguments
# ----------------------------------------------------------------------------
# +RANDOM_INIT=MODULE starts every state element of MODULE from a random value
# drawn from the seed, in the simulator's two-state mode.
args=()
for word in "$@"; do
  case $word in
    +RANDOM_INIT=*) args+=(--two-state="random:$seed" --two-state-module "${word#+RANDOM_INIT=}") ;;
    +*) args+=("$word") ;;
    *=*) args+=(-G "$word") ;;
    *)
      echo "$0: neither a parameter nor a plusarg: $word" >&2
      exit 2
      ;;
  esac
done

mkdir -p "$dir"
rm -f "$dir/status" "$dir/outcome"

if [[ ! -f $flist ]]; then
  echo "file list $flist not found" > "$dir/sim.log"
  echo nobuild > "$dir/outcome"
  exit 0
fi

# ----------------------------------------------------------------------------
# Run
# ----------------------------------------------------------------------------
# shellcheck disable=SC2086
timeout --kill-after=10 "$limit" \
  $SIM -f "$flist" --top "$top" --seed "$seed" --threads "$SIM_THREADS" \
  --status "$dir/status" --status-ended "${args[@]}" \
  > "$dir/sim.log" 2>&1
rc=$?

# ----------------------------------------------------------------------------
# Outcome
# ----------------------------------------------------------------------------
# The status file starts with "ran" once the design has been built and with
# "refused" when it was not. A run that the simulator stopped itself, such as
# on a zero-delay loop, has "stopped" with "fault" on the second line.
state=$(head -n 1 "$dir/status" 2> /dev/null | awk '{print $1}')
ending=$(sed -n 2p "$dir/status" 2> /dev/null | awk '{print $1}')
if [[ $rc -eq 124 || $rc -eq 137 ]]; then
  echo timeout > "$dir/outcome"
elif [[ $state == refused ]]; then
  echo nobuild > "$dir/outcome"
elif [[ $state == ran ]]; then
  echo "ran $rc" > "$dir/outcome"
elif [[ $state == stopped && $ending == fault ]]; then
  echo "fault $rc" > "$dir/outcome"
else
  echo "error $rc" > "$dir/outcome"
fi
exit 0
