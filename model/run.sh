#!/usr/bin/env bash
# ============================================================================
# run.sh : Murphi model runs for make model
# ============================================================================
set -euo pipefail

model_dir=$(cd "$(dirname "$0")" && pwd)
build=${MODEL_BUILD:-$model_dir/../build/model}
time_limit=${MODEL_TIME_LIMIT:-600}

# ----------------------------------------------------------------------------
# Runs
# ----------------------------------------------------------------------------
# name | model | constant settings | threads | expected result
# The expected result is "pass" or the name of the property that must fail.
# Variants run on one thread so that the shortest counterexample, and so the
# property reported, is the same on every run.
pex="HOLD_BACK=true TIMERS=true EVENTS=0 RETRAINS=0 ERRORS=0"
error="EVENTS=1 ERRORS=1"
wake="EVENTS=3 RETRAINS=0 ERRORS=1"
runs=(
  "retry|retry.m||2|pass"
  "retry_dead|retry.m|DEAD_LINK=true FAULTS=1|2|pass"
  "retry_f6|retry.m|FORMAT2=false|2|pass"
  "retry_no_dr1|retry.m|FIX_DR1=false|1|handshake still running after the link stopped losing"
  "retry_no_dr2|retry.m|FIX_DR2=false|1|handshake still running after the link stopped losing"
  "retry_no_dr3|retry.m|FIX_DR3=false|1|more counted replays than lost flits"
  "retry_no_dr4|retry.m|FIX_DR4=false|1|more counted replays than lost flits"
  "retry_no_dr14|retry.m|DEAD_LINK=true FAULTS=1 FIX_DR14=false|1|a dead link ends in LinkError"
  "retry_no_r2|retry.m|FIX_R2=false|1|delivered stream is a prefix of the sent stream"
  "retry_no_r3|retry.m|FIX_R3=false|1|handshake still running after the link stopped losing"
  "retry_no_r6|retry.m|FIX_R6=false|1|more counted replays than lost flits"
  "retry_no_m1|retry.m|FIX_M1=false|1|duplicate discarded before delivery"
  "retry_no_m2|retry.m|FIX_M2=false|1|more counted replays than lost flits"
  "retry_no_m3|retry.m|FIX_M3=false|1|more counted replays than lost flits"
  "sideband|sideband.m||2|pass"
  "sideband_error|sideband.m|$error|2|pass"
  "sideband_pex|sideband.m|$pex|2|pass"
  "sideband_wake|sideband.m|$wake|2|pass"
  "sideband_no_dr14|sideband.m|$pex FIX_DR14=false|1|parameter exchange never times out"
  "sideband_no_active|sideband.m|RULE_ACTIVE=false|1|no LSM Active unless the RDI is Active"
  "sideband_no_exit|sideband.m|RULE_EXIT=false|1|Retrain exit with a parity request unanswered"
  "sideband_no_priority|sideband.m|ERRORS=1 RULE_PRIORITY=false|1|LinkError ahead of Disabled ahead of LinkReset"
  "sideband_no_stale|sideband.m|STALE_RESPONSES=false|1|PM response without a request"
  "sideband_no_count|sideband.m|RULE_COUNT=false|1|transmitter starts before the partner's receiver runs"
  "sideband_no_down|sideband.m|RULE_DOWN_SERVED=false|1|LinkReset or Disabled request served before the link falls quiet"
  "sideband_no_late|sideband.m|RULE_DOWN_LATE=false|1|LinkReset or Disabled response without a request"
  "sideband_no_late_active|sideband.m|RULE_LATE_ACTIVE=false|1|Active response without a request"
  "sideband_no_disabled_rsp|sideband.m|$wake RULE_DISABLED_RSP=false|1|both ends agree once the link is at rest"
  "sideband_no_pm_late|sideband.m|$wake RULE_PM_LATE=false|1|PM response without a request"
  "sideband_no_drop_kept|sideband.m|RULE_DROP_KEPT=false|1|Active response without a request"
)

# ----------------------------------------------------------------------------
# Tools
# ----------------------------------------------------------------------------
for tool in rumur cc timeout; do
  if ! command -v "$tool" > /dev/null; then
    echo "model: $tool not found" >&2
    exit 1
  fi
done

mkdir -p "$build"

# ----------------------------------------------------------------------------
# One run: settings applied to a copy, verifier built and run
# ----------------------------------------------------------------------------
# Prints "<result>|<states>|<seconds>", where result is "pass", "time-out",
# "no build" or the property that failed.
check() {
  local name=$1 model=$2 settings=$3 threads=$4
  local copy=$build/$name.m log=$build/$name.log
  local key value start rc message states

  cp "$model_dir/$model" "$copy"
  for setting in $settings; do
    key=${setting%%=*}
    value=${setting#*=}
    if [ "$(grep -cE "^  $key +: [^;]+;" "$copy")" != 1 ]; then
      echo "no constant $key|-|-"
      return
    fi
    sed -i -E "s/^(  $key +: )[^;]+;/\1$value;/" "$copy"
  done

  if ! rumur --quiet --deadlock-detection stuck --pack-state off --threads "$threads" \
         --output "$build/$name.c" "$copy" > "$build/$name.rumur.log" 2>&1 ||
     ! cc -std=c11 -O2 -mcx16 -o "$build/$name" "$build/$name.c" -lpthread \
         > "$build/$name.cc.log" 2>&1; then
    echo "no build|-|-"
    return
  fi

  start=$(date +%s)
  rc=0
  timeout "$time_limit" "$build/$name" > "$log" 2>&1 || rc=$?
  states=$(sed -nE 's/^\s*([0-9]+) states, .*/\1/p' "$log" | tail -n 1)
  states=${states:--}

  if [ "$rc" = 124 ]; then
    message="time-out"
  elif [ "$rc" = 0 ] && grep -q "No error found" "$log"; then
    message="pass"
  else
    message=$(grep -A 2 "error trace for the error" "$log" | sed -n '3p')
    if [ -z "$message" ]; then
      message=$(grep -m 1 -E '^\s*cover ".*" not hit' "$log" || true)
    fi
    if [ -z "$message" ]; then
      message=$(grep -m 1 -iE "violated|deadlock" "$log" || true)
    fi
    message=$(echo "$message" | sed -E \
      -e 's/^\s+//' \
      -e 's/^Assertion failed: [^:]+:[0-9.-]+: //' \
      -e 's/^invariant "(.*)" failed$/\1/')
    message=${message:-unparsed result, rc $rc}
  fi
  echo "$message|$states|$(( $(date +%s) - start ))"
}

# ----------------------------------------------------------------------------
# Summary
# ----------------------------------------------------------------------------
failures=0
printf '%-26s %10s %8s  %-7s %s\n' run states seconds verdict result
for entry in "${runs[@]}"; do
  IFS='|' read -r name model settings threads expected <<< "$entry"
  IFS='|' read -r result states seconds <<< "$(check "$name" "$model" "$settings" "$threads")"

  if [ "$result" = "$expected" ]; then
    verdict=ok
  else
    verdict=FAIL
    failures=$((failures + 1))
  fi
  printf '%-26s %10s %8s  %-7s %s\n' "$name" "$states" "$seconds" "$verdict" "$result"
  if [ "$verdict" = FAIL ]; then
    printf '%-26s %10s %8s  %-7s expected: %s\n' "" "" "" "" "$expected"
  fi
done

if [ "$failures" != 0 ]; then
  echo "model: $failures run(s) did not give the expected result" >&2
  exit 1
fi
