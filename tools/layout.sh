#!/usr/bin/env bash
# usage: layout.sh --unit TOP --config FILE --netlist FILE --sdc FILE --work DIR [--cores N] [--report FILE]
set -euo pipefail

pnr=${PNR_EXE:-laypnr}
hooks=$(dirname "$(realpath "$0")")
unit=""
config=""
netlist=""
sdc=""
work=""
cores=4
report=""

usage() {
  echo "usage: layout.sh --unit TOP --config FILE --netlist FILE --sdc FILE --work DIR [--cores N] [--report FILE]" >&2
  exit 2
}

while [ $# -gt 0 ]; do
  case "$1" in
    --unit) unit=$2; shift 2 ;;
    --config) config=$2; shift 2 ;;
    --netlist) netlist=$2; shift 2 ;;
    --sdc) sdc=$2; shift 2 ;;
    --work) work=$2; shift 2 ;;
    --cores) cores=$2; shift 2 ;;
    --report) report=$2; shift 2 ;;
    *) usage ;;
  esac
done
if [ -z "$unit" ] || [ -z "$config" ] || [ -z "$netlist" ] || [ -z "$sdc" ] || [ -z "$work" ]; then
  usage
fi
[ -n "${FLOW_HOME:-}" ] && [ -f "$FLOW_HOME/Makefile" ] || { echo "layout.sh: FLOW_HOME does not hold the flow" >&2; exit 2; }
exe=$(command -v "$pnr") || { echo "layout.sh: $pnr is not on PATH" >&2; exit 2; }
for file in "$config" "$netlist" "$sdc" ${report:+"$report"}; do
  [ -f "$file" ] || { echo "layout.sh: $file does not exist" >&2; exit 2; }
done

config=$(realpath "$config")
sdc=$(realpath "$sdc")
netlist=$(realpath "$netlist")
[ -z "$report" ] || report=$(realpath "$report")
rm -rf "$work"
mkdir -p "$work"
work=$(realpath "$work")
results=$work/results/asap7/$unit/base
mkdir -p "$results"

# the flow starts from the netlist: its own synthesis targets are marked as made
cp "$netlist" "$results/1_2_yosys.v"
cp "$sdc" "$results/1_2_yosys.sdc"
macros=$(grep -oE '^\s*fake(regfile|ram)[A-Za-z0-9_]*' "$netlist" | sed 's/^[[:space:]]*//' | sort -u | tr '\n' ' ' || true)

flow() {
  (
    cd "$work"
    make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$config" WORK_HOME="$work" \
      UNIT="$unit" PNR_NETLIST="$results/1_2_yosys.v" PNR_SDC="$sdc" PNR_MACROS="$macros" \
      OPENROAD_EXE="$exe" NUM_CORES="$cores" POST_SYNTH_TCL="$hooks/align_clocks.tcl" \
      -o "$results/1_2_yosys.v" -o "$results/1_2_yosys.sdc" "$@"
  )
}

start=$(date +%s)
status=0
flow > "$work/flow.log" 2>&1 || status=$?
seconds=$(($(date +%s) - start))
echo "$seconds" > "$work/run_time_s"
if [ "$status" != 0 ]; then
  grep -E '^(\[ERROR|Error)' "$work/flow.log" | head -10 >&2 || true
  echo "layout.sh: $unit: the flow exited with $status after $seconds s, see $work/flow.log" >&2
  exit 1
fi

# the project's report script runs on the routed design with the flow's settings
if [ -n "$report" ]; then
  flow run RUN_SCRIPT="$report" RUN_LOG_NAME_STEM=report > "$work/report.log" 2>&1 ||
    { echo "layout.sh: $unit: the report script failed, see $work/report.log" >&2; exit 1; }
fi
echo "layout.sh: $unit: routed in $seconds s"
