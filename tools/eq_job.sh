#!/usr/bin/env bash
# ============================================================================
# eq_job.sh : eqcheck job file for a netlist against its reference
# ============================================================================
#
# Usage: eq_job.sh JOB TOP CLOCK BUDGET_S RSS_GB THREADS REF NET STAGES LIB...
#
# REF, NET and STAGES are relative to the folder of JOB, where eqcheck runs.

set -euo pipefail

if [[ $# -lt 10 ]]; then
  echo "usage: $0 JOB TOP CLOCK BUDGET_S RSS_GB THREADS REF NET STAGES LIB..." >&2
  exit 2
fi
job=$1
top=$2
clock=$3
budget=$4
rss=$5
threads=$6
ref=$7
net=$8
stages=$9
shift 9

libs=""
for lib in "$@"; do
  [[ -f $lib ]] || { echo "$0: library $lib not found" >&2; exit 1; }
  libs+="${libs:+, }'$lib'"
done
for input in "$ref" "$ref.boxes" "$net" "$stages"; do
  [[ -e $(dirname "$job")/$input ]] || { echo "$0: $input not found beside $job" >&2; exit 1; }
done

# The reference holds x from case defaults (findings of gatesyn ref), so an x
# there may take any value.
#
# control_rule is off because the last flop of the reset synchronizer, which
# drives every clear, has no partner of its own in the reference, and the run
# then ends with no answer (control-hazard). Pulses on clocks and clears are not
# looked for, and with lclk the only clock no crossing goes unchecked.
cat > "$job" << JOB
input_paths:
  - ['$ref', '$ref.boxes']
  - ['$net', '$ref.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [$libs]
mode: replace
golden_x: dont_care
coarse_cells: true
clock: ['$clock']
hints: ['$stages']
budget_wall_s: $budget
budget_rss_gb: $rss
threads: $threads
control_rule: off
report_json: report.json
JOB
echo "wrote $job"
