#!/usr/bin/env bash
# ============================================================================
# run.sh : runs the SymbiYosys proofs and reports each
# ============================================================================
#
# Usage: formal/run.sh OUTDIR PROOF...
#
# PROOF names a folder of formal/ that holds bkd_PROOF_prop.sby. Every task
# of each file must end in PASS within the proof's time limit, apart from the
# known failures listed below. A failure, an
# error, an undecided result, a time-out or a missing tool or file fails the
# run. JOBS sets how many tasks run at once over all proofs. JOBS_FILE, when
# set, names a file whose number replaces JOBS while the tasks start, so that
# a caller can hand over the cores of a target that has ended.

set -uo pipefail

if [[ $# -lt 2 ]]; then
  echo "usage: $0 OUTDIR PROOF..." >&2
  exit 2
fi

root=$(cd "$(dirname "$0")/.." && pwd)
out=$(realpath -m "$1")
shift
jobs=${JOBS:-$(nproc)}

# Wall-clock limit of one task in seconds
declare -A limit=(
  [crc]=900
  [lsm]=120
  [throttle]=300
  [replay]=3600
  [retx]=3600
  [stream]=1500
)

# What the method line cannot tell
declare -A note=(
  [crc]="depth 2 complete without state, flits to the first"
  [stream]="19 for the rule, 13 for the window invariants"
  [retx]="9 with the side table"
)

# Tasks known to fail, each listed in doc/known_issues.rst. Such a task runs
# and is reported, and only its passing is news; it does not fail the run.
declare -A known=()

for program in sby yosys yosys-smtbmc bitwuzla yices-smt2 timeout; do
  if ! command -v "$program" > /dev/null; then
    echo "formal: $program not on PATH"
    exit 1
  fi
done

cd "$root" || exit 1
mkdir -p "$out"
rm -f "$out"/*.verdict "$out/summary.txt"

# ----------------------------------------------------------------------------
# Task list
# ----------------------------------------------------------------------------
queue=()
declare -A tasks_of
declare -A method_of

for proof in "$@"; do
  sby_file=formal/$proof/bkd_${proof}_prop.sby
  rm -rf "${out:?}/$proof"
  mkdir -p "$out/$proof"
  if [[ ! -f $sby_file ]]; then
    tasks_of[$proof]=""
    continue
  fi
  mapfile -t names < <(sby --dumptasks "$sby_file" 2> /dev/null)
  tasks_of[$proof]="${names[*]}"

  # Mode and depth of the proof tasks, as the verdict states them
  depths=()
  mode=""
  for task in "${names[@]}"; do
    config=$(sby --dumpcfg "$sby_file" "$task" 2> /dev/null)
    task_mode=$(awk '$1 == "mode" {print $2}' <<< "$config")
    task_depth=$(awk '$1 == "depth" {print $2}' <<< "$config")
    [[ $task_mode == cover ]] && continue
    mode=$task_mode
    depths+=("${task_depth:-20}")
  done
  if [[ ${#depths[@]} -gt 0 ]]; then
    low=$(printf '%s\n' "${depths[@]}" | sort -n | head -1)
    high=$(printf '%s\n' "${depths[@]}" | sort -n | tail -1)
    depth=$low
    [[ $low != "$high" ]] && depth="$low to $high"
    case $mode in
      prove) method_of[$proof]="k-induction, depth $depth" ;;
      bmc) method_of[$proof]="bounded, depth $depth" ;;
      *) method_of[$proof]="$mode, depth $depth" ;;
    esac
    if [[ -n ${note[$proof]:-} ]]; then
      method_of[$proof]+=" (${note[$proof]})"
    fi
  fi

  for task in "${names[@]}"; do
    queue+=("$proof:$task")
  done
done

# Longest task first, by the processor times of dv/times.tsv. A task that the
# table lacks is placed by its proof's time limit, and ties keep the order of
# the command line.
declare -A measured=()
if [[ -f $root/dv/times.tsv ]]; then
  while read -r kind name seconds _; do
    [[ $kind == formal ]] && measured[$name]=$seconds
  done < "$root/dv/times.tsv"
fi
mapfile -t queue < <(
  for item in "${queue[@]}"; do
    printf '%s %s\n' "${measured[$item]:-${limit[${item%%:*}]:-600}}" "$item"
  done | sort -s -k1,1gr | cut -d' ' -f2
)

# ----------------------------------------------------------------------------
# Tasks
# ----------------------------------------------------------------------------
# Each task gets a work folder of its own with its own status database.
# With --prefix the tasks of one file share one database, and a task that
# starts with -f may clear it while another task still writes to it; the
# writer then stops without a status file.
run_task() {
  local proof=$1
  local task=$2
  local start rc

  start=$(date +%s)
  timeout --kill-after=30 "${limit[$proof]:-600}" \
    sby -f -d "$out/$proof/p_$task" "formal/$proof/bkd_${proof}_prop.sby" "$task" \
    > "$out/$proof/$task.log" 2>&1
  rc=$?
  echo "$rc" > "$out/$proof/$task.rc"
  echo "$start $(date +%s)" > "$out/$proof/$task.time"
}

# Cores this run may hold now
slots() {
  local count
  if [[ -n ${JOBS_FILE:-} ]] && read -r count < "$JOBS_FILE" 2> /dev/null &&
    [[ $count =~ ^[1-9][0-9]*$ ]]; then
    echo "$count"
  else
    echo "$jobs"
  fi
}

# With JOBS_FILE the loop polls, because wait -n would not see the count rise
total_start=$(date +%s)
most=0
for item in "${queue[@]}"; do
  while true; do
    allowed=$(slots)
    [[ $(jobs -rp | wc -l) -lt $allowed ]] && break
    if [[ -n ${JOBS_FILE:-} ]]; then
      sleep 2
    else
      wait -n
    fi
  done
  run_task "${item%%:*}" "${item#*:}" &
  running=$(jobs -rp | wc -l)
  [[ $running -gt $most ]] && most=$running
done
wait

# ----------------------------------------------------------------------------
# Verdict
# ----------------------------------------------------------------------------
# One line per proof: the result, the method of its proof tasks, the wall
# time from its first task's start to its last task's end, and the processor
# time of its tasks as SymbiYosys reports it. The processor time hardly
# depends on the load of the machine, so the summary also estimates the wall
# time on 8 idle cores from it, with the tasks started in the same order.
cpu_of() {
  sed -n 's/.*summary: Elapsed process time.*(\([0-9]*\)).*/\1/p' "$1" 2> /dev/null | tail -1
}

: > "$out/cpu.txt"
for proof in "$@"; do
  read -r -a names <<< "${tasks_of[$proof]}"
  bad=()
  first=0
  last=0
  cpu=0
  timed_out=0
  known_lines=()
  for task in "${names[@]}"; do
    rc=$(cat "$out/$proof/$task.rc" 2> /dev/null || echo none)
    status=$(awk '{print $1; exit}' "$out/$proof/p_$task/status" 2> /dev/null)
    if [[ -n ${known[$proof:$task]:-} ]]; then
      if [[ $rc == 0 && $status == PASS ]]; then
        known_lines+=("known task now passes: $task, take it off the known list")
      else
        [[ $rc == 124 || $rc == 137 ]] && status=TIMEOUT
        known_lines+=("known failure: $task:${status:-none} (${known[$proof:$task]})")
      fi
    else
      [[ $rc == 124 || $rc == 137 ]] && timed_out=1
      [[ $rc == 0 && $status == PASS ]] || bad+=("$task:${status:-none}")
    fi
    if read -r start end < "$out/$proof/$task.time" 2> /dev/null; then
      [[ $first -eq 0 || $start -lt $first ]] && first=$start
      [[ $end -gt $last ]] && last=$end
    fi
    task_cpu=$(cpu_of "$out/$proof/p_$task/logfile.txt")
    cpu=$((cpu + ${task_cpu:-0}))
    echo "$proof $task ${task_cpu:-0}" >> "$out/cpu.txt"
  done

  if [[ ! -f formal/$proof/bkd_${proof}_prop.sby ]]; then
    verdict="FAIL, formal/$proof/bkd_${proof}_prop.sby not found"
  elif [[ ${#names[@]} -eq 0 ]]; then
    verdict="FAIL, no tasks"
  elif [[ $timed_out -ne 0 ]]; then
    verdict="FAIL, time-out after ${limit[$proof]:-600} s (${bad[*]})"
  elif [[ ${#bad[@]} -ne 0 ]]; then
    verdict="FAIL (${bad[*]})"
  else
    verdict="PASS"
  fi
  result=PASS
  [[ $verdict != PASS ]] && result=FAIL
  printf '%-9s %-5s %-40s wall %5d s  cpu %5d s  %2d tasks\n' "$proof" "$result" \
    "${method_of[$proof]:-}" $((last - first)) "$cpu" "${#names[@]}" > "$out/$proof.verdict"
  if [[ $verdict != PASS ]]; then
    printf '%-9s %s\n' "" "$verdict" >> "$out/$proof.verdict"
  fi
  for line in "${known_lines[@]}"; do
    printf '%-9s %s\n' "" "$line" >> "$out/$proof.verdict"
  done
done

failed=0
for proof in "$@"; do
  cat "$out/$proof.verdict" >> "$out/summary.txt"
  grep -q '^[^ ]* *PASS ' "$out/$proof.verdict" || failed=1
done
for item in "${queue[@]}"; do
  awk -v proof="${item%%:*}" -v task="${item#*:}" '$1 == proof && $2 == task' "$out/cpu.txt"
done > "$out/cpu_started.txt"
awk -v wall=$(($(date +%s) - total_start)) -v jobs="$most" '
  { cpu[NR] = $3; sum += $3; if ($3 > longest) longest = $3 }
  END {
    for (slot = 1; slot <= 8; slot++) free[slot] = 0
    for (n = 1; n <= NR; n++) {
      best = 1
      for (slot = 2; slot <= 8; slot++) if (free[slot] < free[best]) best = slot
      free[best] += cpu[n]
    }
    span = 0
    for (slot = 1; slot <= 8; slot++) if (free[slot] > span) span = free[slot]
    printf "total     wall %d s with up to %d jobs, cpu %d s, longest task %d s, about %d s on 8 idle cores\n", wall, jobs, sum, longest, span
  }' "$out/cpu_started.txt" >> "$out/summary.txt"
echo
cat "$out/summary.txt"
if [[ $failed -ne 0 ]]; then
  echo "formal: FAIL, logs in $out"
  exit 1
fi
echo "formal: PASS"
