#!/usr/bin/env bash
# ============================================================================
# gl_test.sh : one test on the synthesized netlist
# ============================================================================
#
# Usage: gl_test.sh [--rtl FLIST] DIR NAME FLIST TOP SEED LIMIT [NAME=VALUE | +PLUSARG]...
#
# GL_SIM is the simulator command for the netlist and SIM the one for the RTL.
# With --rtl the same test also runs on the RTL file list, and the two logs
# must agree line by line from the testbench's first line on.

set -uo pipefail

rtl_flist=""
if [[ ${1:-} == --rtl ]]; then
  rtl_flist=$2
  shift 2
fi
if [[ $# -lt 6 ]]; then
  echo "usage: $0 [--rtl FLIST] DIR NAME FLIST TOP SEED LIMIT [NAME=VALUE | +PLUSARG]..." >&2
  exit 2
fi
: "${GL_SIM:?GL_SIM is not set, run through make}"
: "${SIM:?SIM is not set, run through make}"
: "${SIM_RUN:=tools/sim_run.sh}"

dir=$1
name=$2
flist=$3
top=$4
seed=$5
limit=$6
shift 6

here=$(dirname "$0")
lists=("$flist")
[[ -n $rtl_flist ]] && lists+=("$rtl_flist")

# ----------------------------------------------------------------------------
# Inputs
# ----------------------------------------------------------------------------
echo "== inputs of $name"
if ! python3 "$here/flist_check.py" --program "${GL_SIM%% *}" "${lists[@]}"; then
  echo "GL FAIL $name: inputs missing"
  exit 1
fi

# ----------------------------------------------------------------------------
# Runs
# ----------------------------------------------------------------------------
# Prints the outcome and fails unless the run ended by itself and passed
run_one() {
  local what=$1 run_dir=$2 run_flist=$3 run_sim=$4
  local start outcome seconds
  start=$(date +%s)
  SIM=$run_sim "$SIM_RUN" "$run_dir" "$run_flist" "$top" "$seed" "$limit" "${@:5}" "+NAME=$name" "+SEED=$seed"
  seconds=$(($(date +%s) - start))
  outcome=$(cat "$run_dir/outcome" 2> /dev/null || echo "none")
  echo "$what: outcome $outcome after $seconds s, log $run_dir/sim.log"
  if [[ $outcome != "ran 0" ]]; then
    tail -n 20 "$run_dir/sim.log"
    return 1
  fi
  if grep -q "^BKD_TEST FAIL" "$run_dir/sim.log" || ! grep -q "^BKD_TEST PASS $name\$" "$run_dir/sim.log"; then
    grep "^BKD_TEST\|^BKD_GL" "$run_dir/sim.log" | tail -n 20
    echo "$what: no BKD_TEST PASS $name line"
    return 1
  fi
  return 0
}

echo "== $name on the netlist"
if ! run_one netlist "$dir/netlist" "$flist" "$GL_SIM" "$@"; then
  echo "GL FAIL $name"
  exit 1
fi
grep "^BKD_GL" "$dir/netlist/sim.log" || true

if [[ -n $rtl_flist ]]; then
  echo "== $name on the RTL"
  if ! run_one rtl "$dir/rtl" "$rtl_flist" "$SIM" "$@"; then
    echo "GL FAIL $name: the RTL run failed"
    exit 1
  fi

  # Compiler messages differ between the two builds, so the logs are
  # compared from the testbench's first line on. The bound checkers sit in
  # the RTL only, so their own end-of-run lines are left out.
  for side in netlist rtl; do
    sed -n '/^BKD_TB /,$p' "$dir/$side/sim.log" | { grep -v '\.u_dut\..*_chk: ' || true; } > "$dir/$side.summary"
  done
  lines=$(wc -l < "$dir/rtl.summary")
  if [[ $lines -eq 0 ]] || ! diff "$dir/rtl.summary" "$dir/netlist.summary" > "$dir/summary.diff"; then
    head -n 40 "$dir/summary.diff"
    echo "GL FAIL $name: the netlist and RTL logs differ ($dir/summary.diff)"
    exit 1
  fi
  echo "netlist and RTL logs agree on all $lines lines"
fi

echo "GL PASS $name"
