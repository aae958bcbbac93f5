#!/usr/bin/env bash
# ============================================================================
# pnr_eq.sh : equivalence of a routed unit netlist with its RTL
# ============================================================================
set -euo pipefail

if [ $# -lt 6 ]; then
  echo "usage: pnr_eq.sh DIR TOP REF NETLIST STAGES LIB..." >&2
  exit 2
fi
dir=$1
top=$2
ref=$3
netlist=$4
stages=$5
shift 5

for input in "$ref" "$ref.boxes" "$netlist"; do
  if [ ! -f "$input" ]; then
    echo "pnr_eq.sh: $input not found" >&2
    exit 2
  fi
done
if [ ! -d "$stages" ]; then
  echo "pnr_eq.sh: $stages not found" >&2
  exit 2
fi

libs=""
for lib in "$@"; do
  if [ ! -f "$lib" ]; then
    echo "pnr_eq.sh: $lib not found" >&2
    exit 2
  fi
  libs="$libs${libs:+, }'$(realpath "$lib")'"
done

# The checker refuses inputs in its working folder and paths through links,
# so it runs in the real folder with copies one level down.
mkdir -p "$dir"
dir=$(realpath "$dir")
rm -rf "$dir/in" "$dir/report.json" "$dir/eq.log"
mkdir -p "$dir/in"
cp "$ref" "$dir/in/ref.v"
cp "$ref.boxes" "$dir/in/ref.v.boxes"
cp "$netlist" "$dir/in/net.v"
cp -r "$stages" "$dir/in/stages"

cat > "$dir/job.yaml" << JOB
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [$libs]
mode: replace
golden_x: free
coarse_cells: true
clock: ['lclk']
hints: ['in/stages']
report_json: 'report.json'
log_file: 'eq.log'
threads: ${EQ_THREADS:-3}
budget_wall_s: ${EQ_WALL:-3600}
JOB

cd "$dir"
status=0
eqcheck --config job.yaml || status=$?
case $status in
  0) echo "pnr_eq.sh: $top equivalent" ;;
  1) echo "pnr_eq.sh: $top not equivalent" ;;
  2) echo "pnr_eq.sh: $top no answer" ;;
  *) echo "pnr_eq.sh: $top check did not run (exit $status)" ;;
esac
exit $status
